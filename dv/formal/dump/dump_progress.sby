[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 200
cover: mode cover
cover: depth 60

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --ignore-assertions ppl_pkg.sv ppl_sync.sv ppl_dump_pkg.sv ppl_dump_pf.sv ppl_dump.sv ppl_dump_fv_dut.sv --top ppl_dump_fv_dut
read_slang -D FORMAL ppl_pkg.sv ppl_dump_pkg.sv ppl_dump_progress_props.sv ppl_dump_fv_top.sv --top ppl_dump_fv_top
prep -top ppl_dump_fv_top
bmc: flatten
bmc: memory_map
bmc: opt -fast
bmc: techmap
bmc: opt -fast
bmc: setundef -undriven -anyseq
bmc: setundef -anyseq

[files]
../../../rtl/ppl_pkg.sv
../../../rtl/prim/ppl_sync.sv
../../../rtl/dump/ppl_dump_pkg.sv
../../../rtl/dump/ppl_dump_pf.sv
../../../rtl/dump/ppl_dump.sv
ppl_dump_fv_dut.sv
ppl_dump_progress_props.sv
ppl_dump_fv_top.sv
