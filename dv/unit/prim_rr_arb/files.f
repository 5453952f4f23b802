-F ../../../rtl/ppl_prim.f
tb_prim_rr_arb.sv
