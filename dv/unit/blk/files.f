-F ../../../rtl/ppl_prim.f
-F ../../../rtl/blk/ppl_blk.f
tb_blk.sv
-F ../../formal/blk/bind.f
