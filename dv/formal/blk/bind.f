ppl_blk_erase_props.sv
ppl_blk_bind.sv
