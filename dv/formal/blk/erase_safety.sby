[tasks]
prove
bmc
reach

[options]
prove: mode prove
prove: timeout 120
bmc: mode bmc
bmc: depth 24
reach: mode bmc
reach: depth 90

[engines]
prove: abc scorr; pdr
bmc: abc bmc3
reach: abc bmc3

[script]
read_slang --ignore-assertions ppl_pkg.sv ppl_handshake_check.sv ppl_fifo.sv ppl_ram_1p.sv ppl_ram_1r1w.sv ppl_rr_arb.sv ppl_blk_pkg.sv ppl_blk_table.sv ppl_blk_count.sv ppl_blk_bank.sv ppl_blk_open_engine.sv ppl_blk_close_engine.sv ppl_blk_open.sv ppl_blk_erase.sv ppl_blk_release.sv ppl_blk_events.sv ppl_blk_sweep.sv ppl_blk_mount.sv ppl_blk_init.sv ppl_blk_updates.sv ppl_blk_pools.sv ppl_blk_check.sv ppl_blk.sv ppl_fv_pkg.sv ppl_blk_fv_dut.sv --top ppl_blk_fv_dut
~reach: read_slang -D FORMAL ppl_pkg.sv ppl_blk_pkg.sv ppl_fv_pkg.sv ppl_blk_erase_props.sv ppl_blk_fv_top.sv --top ppl_blk_fv_top
reach: read_slang -D FORMAL -D PPL_FV_REACH ppl_pkg.sv ppl_blk_pkg.sv ppl_fv_pkg.sv ppl_blk_erase_props.sv ppl_blk_fv_top.sv --top ppl_blk_fv_top
prep -top ppl_blk_fv_top
flatten
memory_map
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../../rtl/ppl_pkg.sv
../../../rtl/prim/ppl_handshake_check.sv
../../../rtl/prim/ppl_fifo.sv
../../../rtl/prim/ppl_ram_1p.sv
../../../rtl/prim/ppl_ram_1r1w.sv
../../../rtl/prim/ppl_rr_arb.sv
../../../rtl/blk/ppl_blk_pkg.sv
../../../rtl/blk/ppl_blk_table.sv
../../../rtl/blk/ppl_blk_count.sv
../../../rtl/blk/ppl_blk_bank.sv
../../../rtl/blk/ppl_blk_open_engine.sv
../../../rtl/blk/ppl_blk_close_engine.sv
../../../rtl/blk/ppl_blk_open.sv
../../../rtl/blk/ppl_blk_erase.sv
../../../rtl/blk/ppl_blk_release.sv
../../../rtl/blk/ppl_blk_events.sv
../../../rtl/blk/ppl_blk_sweep.sv
../../../rtl/blk/ppl_blk_mount.sv
../../../rtl/blk/ppl_blk_init.sv
../../../rtl/blk/ppl_blk_updates.sv
../../../rtl/blk/ppl_blk_pools.sv
../../../rtl/blk/ppl_blk_check.sv
../../../rtl/blk/ppl_blk.sv
../ppl_fv_pkg.sv
ppl_blk_fv_dut.sv
ppl_blk_erase_props.sv
ppl_blk_fv_top.sv
