-F ../../../rtl/ppl_prim.f
tb_prim_fifo.sv
