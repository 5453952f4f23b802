ppl_map_pkg.sv
ppl_map_frd.sv
ppl_map_eval.sv
ppl_map_write.sv
ppl_map.sv
