ppl_nrg_code_props.sv
ppl_nrg_bind.sv
