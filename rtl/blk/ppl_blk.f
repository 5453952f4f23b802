ppl_blk_pkg.sv
ppl_blk_table.sv
ppl_blk_count.sv
ppl_blk_bank.sv
ppl_blk_open_engine.sv
ppl_blk_close_engine.sv
ppl_blk_open.sv
ppl_blk_erase.sv
ppl_blk_release.sv
ppl_blk_events.sv
ppl_blk_sweep.sv
ppl_blk_mount.sv
ppl_blk_init.sv
ppl_blk_updates.sv
ppl_blk_pools.sv
ppl_blk_check.sv
ppl_blk.sv
