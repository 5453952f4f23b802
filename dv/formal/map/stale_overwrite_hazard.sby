[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_verilog -formal ppl_fv_anyconst.v
read_slang --ignore-assertions ppl_pkg.sv ppl_rr_arb.sv ppl_fifo.sv ppl_ram_1r1w.sv ppl_cmd_src.sv ppl_cmd_hazard.sv ppl_hazard_fv_dut.sv --top ppl_hazard_fv_dut
read_slang -D FORMAL ppl_pkg.sv ppl_map_stale_props.sv ppl_hazard_fv_top.sv --top ppl_hazard_fv_top
prep -top ppl_hazard_fv_top
flatten

[files]
../ppl_fv_anyconst.v
../../../rtl/ppl_pkg.sv
../../../rtl/prim/ppl_rr_arb.sv
../../../rtl/prim/ppl_fifo.sv
../../../rtl/prim/ppl_ram_1r1w.sv
../../../rtl/cmd/ppl_cmd_src.sv
../../../rtl/cmd/ppl_cmd_hazard.sv
ppl_hazard_fv_dut.sv
ppl_map_stale_props.sv
ppl_hazard_fv_top.sv
