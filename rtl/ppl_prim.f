ppl_pkg.sv
prim/ppl_handshake_check.sv
prim/ppl_sync.sv
prim/ppl_rr_arb.sv
prim/ppl_ram_1p.sv
prim/ppl_ram_1r1w.sv
prim/ppl_fifo.sv
prim/ppl_crc32c.sv
prim/ppl_axi_arb.sv
