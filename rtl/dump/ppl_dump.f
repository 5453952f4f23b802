ppl_dump_pkg.sv
ppl_dump_pf.sv
ppl_dump.sv
