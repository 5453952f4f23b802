-F ppl_prim.f
-F cmd/ppl_cmd.f
-F map/ppl_map.f
-F wbuf/ppl_wbuf.f
-F blk/ppl_blk.f
-F fop/ppl_fop.f
-F jrnl/ppl_jrnl.f
-F nrg/ppl_nrg.f
-F dump/ppl_dump.f
-F csr/ppl_csr.f
-F rcv/ppl_rcv.f
-F gc/ppl_gc.f
ppl_top.sv
