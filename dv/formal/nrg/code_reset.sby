[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions ppl_pkg.sv ppl_rr_arb.sv ppl_nrg_pkg.sv ppl_nrg_fast_add.sv ppl_nrg_fast_sum.sv ppl_nrg_multiply.sv ppl_nrg_scale.sv ppl_nrg_estimate.sv ppl_nrg_limit.sv ppl_nrg_events.sv ppl_nrg_debt.sv ppl_nrg_admit.sv ppl_nrg_health.sv ppl_nrg.sv ppl_nrg_fv_dut.sv --top ppl_nrg_fv_dut
read_slang -D FORMAL ppl_pkg.sv ppl_nrg_pkg.sv ppl_nrg_code_props.sv ppl_nrg_fv_top.sv --top ppl_nrg_fv_top
prep -top ppl_nrg_fv_top
flatten
opt_clean

[files]
../../../rtl/ppl_pkg.sv
../../../rtl/prim/ppl_rr_arb.sv
../../../rtl/nrg/ppl_nrg_pkg.sv
../../../rtl/nrg/ppl_nrg_fast_add.sv
../../../rtl/nrg/ppl_nrg_fast_sum.sv
../../../rtl/nrg/ppl_nrg_multiply.sv
../../../rtl/nrg/ppl_nrg_scale.sv
../../../rtl/nrg/ppl_nrg_estimate.sv
../../../rtl/nrg/ppl_nrg_limit.sv
../../../rtl/nrg/ppl_nrg_events.sv
../../../rtl/nrg/ppl_nrg_debt.sv
../../../rtl/nrg/ppl_nrg_admit.sv
../../../rtl/nrg/ppl_nrg_health.sv
../../../rtl/nrg/ppl_nrg.sv
ppl_nrg_fv_dut.sv
ppl_nrg_code_props.sv
ppl_nrg_fv_top.sv
