ppl_jrnl_pkg.sv
ppl_jrnl_counter.sv
ppl_jrnl_intake.sv
ppl_jrnl_stage.sv
ppl_jrnl_pager.sv
ppl_jrnl_snap.sv
ppl_jrnl_sumrd.sv
ppl_jrnl_lane.sv
ppl_jrnl_write.sv
ppl_jrnl_space.sv
ppl_jrnl_prog.sv
ppl_jrnl_anchor.sv
ppl_jrnl_start.sv
ppl_jrnl.sv
