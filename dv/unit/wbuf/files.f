-F ../../../rtl/wbuf/ppl_wbuf.f
tb_wbuf.sv
