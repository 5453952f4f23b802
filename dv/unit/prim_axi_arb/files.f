-F ../../../rtl/ppl_prim.f
tb_prim_axi_arb.sv
