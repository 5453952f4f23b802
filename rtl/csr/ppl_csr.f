ppl_csr_pkg.sv
ppl_csr_counters.sv
ppl_csr_irq.sv
ppl_csr_read.sv
ppl_csr.sv
