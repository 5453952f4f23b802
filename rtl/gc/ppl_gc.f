ppl_gc_pkg.sv
ppl_gc_mul.sv
ppl_gc_sweep.sv
ppl_gc_slots.sv
ppl_gc_reads.sv
ppl_gc_reloc.sv
ppl_gc_hold.sv
ppl_gc.sv
