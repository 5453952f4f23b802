ppl_wbuf_pkg.sv
ppl_wbuf_ram.sv
ppl_wbuf_fifo.sv
ppl_wbuf_relq.sv
ppl_wbuf_durable.sv
ppl_wbuf_ledger.sv
ppl_wbuf_queues.sv
ppl_wbuf_assembler.sv
ppl_wbuf_fetch.sv
ppl_wbuf_program.sv
ppl_wbuf_retire.sv
ppl_wbuf_account.sv
ppl_wbuf.sv
