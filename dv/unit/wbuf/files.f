-F ../../../rtl/ppl_prim.f
-F ../../../rtl/wbuf/ppl_wbuf.f
tb_wbuf.sv
