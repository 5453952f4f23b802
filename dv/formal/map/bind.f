ppl_map_stale_props.sv
ppl_map_stale_sim.sv
ppl_map_bind.sv
