ppl_dump_progress_props.sv
ppl_dump_bind.sv
