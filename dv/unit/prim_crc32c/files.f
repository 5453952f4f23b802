-F ../../../rtl/ppl_prim.f
tb_prim_crc32c.sv
