ppl_cmd_pkg.sv
ppl_cmd_src.sv
ppl_cmd_hazard.sv
ppl_cmd_trim.sv
ppl_cmd_intake.sv
ppl_cmd_cpl.sv
ppl_cmd.sv
