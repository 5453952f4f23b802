-F ../../../rtl/ppl_prim.f
-F ../../../rtl/jrnl/ppl_jrnl.f
tb_jrnl.sv
