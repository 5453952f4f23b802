[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: timeout 300
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 19

[engines]
prove: abc scorr; pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal ppl_fv_anyconst.v
read_slang -D PPL_FV_MAP_SMALL --ignore-assertions ppl_pkg.sv ppl_ram_1r1w.sv ppl_fifo.sv ppl_map_pkg.sv ppl_map_frd.sv ppl_map_eval.sv ppl_map_write.sv ppl_map.sv ppl_fv_pkg.sv ppl_map_fv_dut.sv --top ppl_map_fv_dut
read_slang -D FORMAL -D PPL_FV_MAP_SMALL ppl_pkg.sv ppl_fv_pkg.sv ppl_map_stale_props.sv ppl_map_fv_dram.sv ppl_map_fv_top.sv --top ppl_map_fv_top
prep -top ppl_map_fv_top
flatten
memory_map
opt -fast
prove: techmap
prove: opt -fast
prove: setundef -undriven -anyseq
prove: setundef -anyseq

[files]
../ppl_fv_anyconst.v
../ppl_fv_pkg.sv
../../../rtl/ppl_pkg.sv
../../../rtl/prim/ppl_ram_1r1w.sv
../../../rtl/prim/ppl_fifo.sv
../../../rtl/map/ppl_map_pkg.sv
../../../rtl/map/ppl_map_frd.sv
../../../rtl/map/ppl_map_eval.sv
../../../rtl/map/ppl_map_write.sv
../../../rtl/map/ppl_map.sv
ppl_map_fv_dut.sv
ppl_map_stale_props.sv
ppl_map_fv_dram.sv
ppl_map_fv_top.sv
