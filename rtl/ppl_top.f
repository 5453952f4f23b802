-F ppl_prim.f
