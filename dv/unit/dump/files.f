-F ../../../rtl/ppl_prim.f
-F ../../../rtl/dump/ppl_dump.f
tb_dump.sv
-F ../../formal/dump/bind.f
