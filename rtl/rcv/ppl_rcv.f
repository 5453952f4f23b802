ppl_rcv_pkg.sv
ppl_rcv_fill.sv
ppl_rcv_format.sv
ppl_rcv.sv
