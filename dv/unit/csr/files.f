-F ../../../rtl/ppl_prim.f
-F ../../../rtl/csr/ppl_csr.f
tb_csr.sv
