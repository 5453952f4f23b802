-F ../../../rtl/ppl_prim.f
-F ../../../rtl/nrg/ppl_nrg.f
../../model/ppl_energy.c
tb_nrg.sv
