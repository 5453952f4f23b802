-F ../../../rtl/ppl_prim.f
-F ../../../rtl/rcv/ppl_rcv.f
tb_rcv_mount.sv
