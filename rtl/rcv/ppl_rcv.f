ppl_rcv_pkg.sv
ppl_rcv_rdmux.sv
ppl_rcv_fill.sv
ppl_rcv_format.sv
ppl_rcv_anchor.sv
ppl_rcv_reader.sv
ppl_rcv_check.sv
ppl_rcv_apply.sv
ppl_rcv_scan.sv
ppl_rcv_mount.sv
ppl_rcv.sv
