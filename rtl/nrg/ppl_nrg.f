ppl_nrg_pkg.sv
ppl_nrg_fast_add.sv
ppl_nrg_fast_sum.sv
ppl_nrg_multiply.sv
ppl_nrg_scale.sv
ppl_nrg_estimate.sv
ppl_nrg_limit.sv
ppl_nrg_events.sv
ppl_nrg_debt.sv
ppl_nrg_admit.sv
ppl_nrg_health.sv
ppl_nrg.sv
