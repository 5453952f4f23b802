-F ../../../rtl/ppl_prim.f
-F ../../../rtl/gc/ppl_gc.f
tb_gc_ref_pkg.sv
tb_gc.sv
