-F ../../../rtl/ppl_prim.f
-F ../../../rtl/fop/ppl_fop.f
tb_fop.sv
