module ppl_gc
  import ppl_pkg::*;
  import ppl_gc_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    parameter type req_hdr_t = ppl_pkg::fl_req_hdr_t,
    parameter type req_unit_t = ppl_pkg::fl_req_unit_t,
    parameter type sts_hdr_t = ppl_pkg::fl_sts_hdr_t,
    parameter type sts_unit_t = ppl_pkg::fl_sts_unit_t,
    parameter type sweep_entry_t = ppl_pkg::sweep_entry_t
) (
    input logic clk,
    input logic rst_n,

    // block state and registers
    input logic mounted,
    input logic dump_active,
    // free log space is short of what the remaps of a new relocation could need
    input logic hold_relocation,
    input logic [SB_W:0] free_count,
    input logic [WATERMARK_W-1:0] gc_watermark,
    // the age of a superblock is taken modulo 2^32 records
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_t cur_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input unit_addr_t gc_base,

    // block manager
    output logic sweep_req_valid,
    input logic sweep_req_ready,
    output logic [SB_W-1:0] sweep_req_sb,
    input logic sweep_rsp_valid,
    input sweep_entry_t sweep_rsp,
    output logic victim_valid,
    output logic [SB_W-1:0] victim_sb,
    output logic victim_done,
    output logic victim_retire,
    output logic [RELOC_COUNT_W-1:0] victim_relocs,

    // command unit, GC queue
    output logic gq_valid,
    input logic gq_ready,
    output map_req_t gq_req,

    // map results
    input logic map_rsp_valid,
    input map_rsp_t map_rsp,

    // flash scheduler, GC reads
    output logic gc_req_valid,
    input logic gc_req_ready,
    output logic [FL_DATA_W-1:0] gc_req_data,
    output logic gc_req_last,
    output logic [CLASS_W-1:0] gc_req_cls,
    input logic gc_sts_valid,
    input logic [FL_DATA_W-1:0] gc_sts_data,
    input logic gc_sts_last,

    // flash scheduler, failed programs and erases
    input logic bad_valid,
    input logic [SB_W-1:0] bad_sb,
    input logic [DIE_W-1:0] bad_die,

    // energy
    output logic adm_req_valid,
    output logic [ADM_KIND_W-1:0] adm_req_kind,
    output logic [ADM_AMOUNT_W-1:0] adm_req_amount,
    input logic adm_gnt,
    output logic rec_drop_valid,
    output logic [DROP_COUNT_W-1:0] rec_drop_count,

    // write buffer, GC stream
    output logic gcu_valid,
    input logic gcu_ready,
    output logic [GC_SLOT_W-1:0] gcu_gc_slot,
    output lpa_t gcu_lpa,
    output ppa_t gcu_old_ppa,
    output logic gcu_last,
    input logic gcd_valid,
    input logic [GC_SLOT_W-1:0] gcd_gc_slot,
    input ppa_t gcd_ppa,
    input logic gcx_valid,
    input logic [GC_SLOT_W-1:0] gcx_gc_slot,
    output logic flush_req,
    output logic [STREAMS-1:0] flush_stream,

    // registers and dump
    output logic gc_active,
    output logic [SB_W-1:0] gc_victim,
    output logic evt_gc_victim,
    output logic evt_gc_relocation,
    output logic gc_busy
);

  localparam int unsigned GC_SLOTS = Cfg.gc_slots;
  localparam int unsigned SLOT_COUNT_W = $clog2(GC_SLOTS + 1);
  localparam logic [STREAMS-1:0] HOST_STREAMS = STREAMS'((1 << Cfg.host_streams) - 1);
  localparam int unsigned DIES = Cfg.channels * Cfg.dies_per_channel;
  localparam logic [MAX_DIES-1:0] PRESENT_DIES = {MAX_DIES{1'b1}} >> (MAX_DIES - DIES);

  pass_state_e pass_q;
  logic run;
  logic trigger;
  logic verify_req;
  logic verify_done;
  // the pass needs the state, mode, bad dies and count of its victim
  /* verilator lint_off UNUSEDSIGNAL */
  sweep_entry_t verify_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic verify_excluded;
  logic verify_ok;
  logic pass_start;
  logic pass_active;
  logic pass_end;
  logic [SB_W-1:0] victim_sb_q;
  logic [SB_W-1:0] watch_sb;
  logic [MAX_DIES-1:0] late_bad_q;
  logic [MAX_DIES-1:0] late_bad;
  logic victim_valid_q;
  logic victim_done_q;
  logic victim_retire_q;
  logic flush_q;

  logic rsp_valid_q;
  map_rsp_t rsp_q;

  logic result_valid;
  logic [SB_W-1:0] result_sb;

  adm_state_e adm_q;
  logic want_read;
  logic want_program;
  logic read_pick;
  logic program_pick;
  logic read_gnt;
  logic program_gnt;
  logic program_pending;

  logic slot_reserve;
  logic reserve_ok;
  logic slot_alloc;
  gc_slot_t alloc_slot;
  logic [FREE_PORTS-1:0] free_valid;
  gc_slot_t [FREE_PORTS-1:0] free_slot;
  logic [SLOT_COUNT_W-1:0] slots_free;

  logic cand_valid;
  gc_slot_t cand_slot;
  unit_info_t cand_info;
  logic reads_flying;
  logic reads_left;
  logic reads_done;
  logic uncorrectable;
  logic reloc_busy;
  logic drain_busy;

  logic hold_ready;
  logic entry_free;
  logic pass_finish;
  logic pass_keep;
  logic pass_held;
  logic hold_busy;
  logic [EXCLUDE_ENTRIES-1:0] exclude_valid;
  logic [EXCLUDE_ENTRIES-1:0][SB_W-1:0] exclude_sb;

  assign run = mounted && !dump_active;

  // map results are taken a cycle late, off the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= map_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (map_rsp_valid) begin
      rsp_q <= map_rsp;
    end
  end

  // passes
  assign trigger = (pass_q == PASS_IDLE) && run && !hold_relocation && result_valid && hold_ready && entry_free &&
      (WATERMARK_W'(free_count) < gc_watermark);
  assign verify_req = trigger;

  always_comb begin
    verify_excluded = 1'b0;
    for (int e = 0; e < EXCLUDE_ENTRIES; e++) begin
      if (exclude_valid[e] && (exclude_sb[e] == verify_entry.sb)) begin
        verify_excluded = 1'b1;
      end
    end
  end

  assign verify_ok = (verify_entry.state == SBS_CLOSED) && (verify_entry.valid_count != '0) &&
      !verify_excluded && run;
  assign pass_start = (pass_q == PASS_VERIFY) && verify_done && verify_ok;

  // A program of a superblock that is already closed can fail after its verify read, and the
  // block table may take the mark later still. Such dies are collected from the flash
  // scheduler's own events, from the verify request to the end of the pass.
  assign watch_sb = (pass_q == PASS_VERIFY) ? result_sb : victim_sb_q;
  assign late_bad = late_bad_q | ((bad_valid && (bad_sb == watch_sb)) ? MAX_DIES'(1) << bad_die : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_bad_q <= '0;
    end else if (trigger) begin
      late_bad_q <= '0;
    end else if ((pass_q == PASS_VERIFY) || pass_active) begin
      late_bad_q <= late_bad;
    end
  end
  assign pass_active = (pass_q == PASS_ACTIVE) || (pass_q == PASS_FINISH);
  assign pass_end = (pass_q == PASS_ACTIVE) && reads_done && !reloc_busy && !hold_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= PASS_IDLE;
    end else begin
      unique case (pass_q)
        PASS_IDLE: begin
          if (trigger) begin
            pass_q <= PASS_VERIFY;
          end
        end
        PASS_VERIFY: begin
          if (verify_done) begin
            pass_q <= verify_ok ? PASS_ACTIVE : PASS_IDLE;
          end
        end
        PASS_ACTIVE: begin
          if (pass_end) begin
            pass_q <= PASS_FINISH;
          end
        end
        PASS_FINISH: pass_q <= PASS_IDLE;
      endcase
    end
  end

  // A pass that leaves units behind buffer tags pads the host streams, so those slots
  // commit, and keeps its victim out of the sweep until they have. A retired victim is not
  // excluded, but its slots are still padded so that its entry drains.
  assign pass_finish = pass_q == PASS_FINISH;
  assign pass_keep   = !uncorrectable && !dump_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_sb_q <= '0;
      victim_valid_q <= 1'b0;
      victim_done_q <= 1'b0;
      victim_retire_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      victim_valid_q <= pass_start;
      if (pass_start) begin
        victim_sb_q <= verify_entry.sb;
      end
      victim_done_q <= pass_q == PASS_FINISH;
      victim_retire_q <= (pass_q == PASS_FINISH) && uncorrectable;
      flush_q <= pass_finish && !dump_active && pass_held;
    end
  end

  assign victim_valid = victim_valid_q;
  assign victim_sb = victim_sb_q;
  assign victim_done = victim_done_q;
  assign victim_retire = victim_retire_q;
  assign flush_req = flush_q;
  assign flush_stream = flush_q ? HOST_STREAMS : '0;
  assign gc_active = pass_active;
  assign gc_victim = victim_sb_q;
  assign evt_gc_victim = victim_valid_q;
  assign gc_busy = drain_busy;

  // one admission request at a time, programs first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_q <= ADM_IDLE;
    end else begin
      case (adm_q)
        ADM_IDLE: begin
          if (program_pick) begin
            adm_q <= ADM_PROGRAM;
          end else if (read_pick) begin
            adm_q <= ADM_READ;
          end
        end
        ADM_READ, ADM_PROGRAM: begin
          if (adm_gnt) begin
            adm_q <= ADM_IDLE;
          end
        end
        default: adm_q <= ADM_IDLE;
      endcase
    end
  end

  assign program_pick = (adm_q == ADM_IDLE) && want_program;
  assign read_pick = (adm_q == ADM_IDLE) && !want_program && want_read && !hold_relocation;
  assign program_pending = adm_q == ADM_PROGRAM;
  assign program_gnt = program_pending && adm_gnt;
  assign read_gnt = (adm_q == ADM_READ) && adm_gnt;

  assign adm_req_valid = adm_q != ADM_IDLE;
  assign adm_req_kind = (adm_q == ADM_PROGRAM) ? ADM_KIND_W'(ADM_GC_PROGRAM) : ADM_KIND_W'(ADM_GC_READ);
  assign adm_req_amount = (adm_q == ADM_PROGRAM) ? ADM_AMOUNT_W'(GROUP_UNITS) : ADM_AMOUNT_W'(1);

  ppl_gc_sweep #(
      .Cfg(Cfg),
      .sweep_entry_t(sweep_entry_t)
  ) u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .seq_now(cur_seq[CLOSE_W-1:0]),
      .pass_active(pass_active),
      .pass_sb(victim_sb_q),
      .exclude_valid(exclude_valid),
      .exclude_sb(exclude_sb),
      .sweep_req_valid(sweep_req_valid),
      .sweep_req_ready(sweep_req_ready),
      .sweep_req_sb(sweep_req_sb),
      .sweep_rsp_valid(sweep_rsp_valid),
      .sweep_rsp(sweep_rsp),
      .verify_req(verify_req),
      .verify_sb(result_sb),
      .verify_done(verify_done),
      .verify_entry(verify_entry),
      .result_valid(result_valid),
      .result_sb(result_sb)
  );

  ppl_gc_slots #(
      .Cfg(Cfg)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .reserve(slot_reserve),
      .reserve_ok(reserve_ok),
      .alloc(slot_alloc),
      .alloc_slot(alloc_slot),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .free_count(slots_free)
  );

  ppl_gc_reads #(
      .Cfg(Cfg),
      .req_hdr_t(req_hdr_t),
      .req_unit_t(req_unit_t),
      .sts_hdr_t(sts_hdr_t),
      .sts_unit_t(sts_unit_t)
  ) u_reads (
      .clk(clk),
      .rst_n(rst_n),
      .pass_start(pass_start),
      .pass_active(pass_active),
      .victim_sb(verify_entry.sb),
      .victim_slc(verify_entry.slc),
      .victim_bad_dies(verify_entry.bad_dies & PRESENT_DIES),
      .late_bad_dies(late_bad_q),
      .stop(dump_active),
      .gc_base(gc_base),
      .want_read(want_read),
      .read_pick(read_pick),
      .read_gnt(read_gnt),
      .slot_reserve(slot_reserve),
      .reserve_ok(reserve_ok),
      .slot_alloc(slot_alloc),
      .alloc_slot(alloc_slot),
      .free_valid(free_valid[FREE_STATUS]),
      .free_slot(free_slot[FREE_STATUS]),
      .cand_valid(cand_valid),
      .cand_slot(cand_slot),
      .cand_info(cand_info),
      .gc_req_valid(gc_req_valid),
      .gc_req_ready(gc_req_ready),
      .gc_req_data(gc_req_data),
      .gc_req_last(gc_req_last),
      .gc_req_cls(gc_req_cls),
      .gc_sts_valid(gc_sts_valid),
      .gc_sts_data(gc_sts_data),
      .gc_sts_last(gc_sts_last),
      .reads_flying(reads_flying),
      .reads_left(reads_left),
      .reads_done(reads_done),
      .uncorrectable(uncorrectable)
  );

  ppl_gc_reloc #(
      .Cfg(Cfg),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t)
  ) u_reloc (
      .clk(clk),
      .rst_n(rst_n),
      .dump_active(dump_active),
      .cand_valid(cand_valid),
      .cand_slot(cand_slot),
      .cand_info(cand_info),
      .reads_flying(reads_flying),
      .reads_left(reads_left),
      .check_miss_free(free_valid[FREE_CHECK_MISS]),
      .check_miss_slot(free_slot[FREE_CHECK_MISS]),
      .remap_free(free_valid[FREE_REMAP]),
      .remap_slot(free_slot[FREE_REMAP]),
      .check_drop_free(free_valid[FREE_CHECK_DROP]),
      .check_drop_slot(free_slot[FREE_CHECK_DROP]),
      .live_drop_free(free_valid[FREE_LIVE_DROP]),
      .live_drop_slot(free_slot[FREE_LIVE_DROP]),
      .wbuf_drop_free(free_valid[FREE_WBUF_DROP]),
      .wbuf_drop_slot(free_slot[FREE_WBUF_DROP]),
      .want_program(want_program),
      .program_pending(program_pending),
      .program_gnt(program_gnt),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_req(gq_req),
      .map_rsp_valid(rsp_valid_q),
      .map_rsp(rsp_q),
      .gcu_valid(gcu_valid),
      .gcu_ready(gcu_ready),
      .gcu_gc_slot(gcu_gc_slot),
      .gcu_lpa(gcu_lpa),
      .gcu_old_ppa(gcu_old_ppa),
      .gcu_last(gcu_last),
      .gcd_valid(gcd_valid),
      .gcd_gc_slot(gcd_gc_slot),
      .gcd_ppa(gcd_ppa),
      .gcx_valid(gcx_valid),
      .gcx_gc_slot(gcx_gc_slot),
      .rec_drop_valid(rec_drop_valid),
      .rec_drop_count(rec_drop_count),
      .evt_relocation(evt_gc_relocation),
      .pending(victim_relocs),
      .busy(reloc_busy),
      .drain_busy(drain_busy)
  );

  ppl_gc_hold #(
      .Cfg(Cfg),
      .map_rsp_t(map_rsp_t)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .map_rsp_valid(rsp_valid_q),
      .map_rsp(rsp_q),
      .ready(hold_ready),
      .entry_free(entry_free),
      .pass_start(pass_start),
      .pass_finish(pass_finish),
      .pass_keep(pass_keep),
      .pass_sb(victim_sb_q),
      .pass_held(pass_held),
      .busy(hold_busy),
      .exclude_valid(exclude_valid),
      .exclude_sb(exclude_sb)
  );

  ppl_handshake_check #(
      .payload_t(logic [ADM_KIND_W + ADM_AMOUNT_W - 1:0])
  ) u_adm_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(adm_req_valid),
      .ready(adm_gnt),
      .payload({adm_req_kind, adm_req_amount})
  );

  // verilog_format: off
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) adm_gnt |-> adm_req_valid);
  a_victim_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) victim_valid |=> !victim_valid);
  a_done_after_victim :
  assert property (@(posedge clk) disable iff (!rst_n) victim_done |-> !pass_active);
  a_retire_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) victim_retire |-> victim_done);
  a_relocs_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) victim_relocs != '0 |-> pass_active);
  a_no_read_held :
  assert property (@(posedge clk) disable iff (!rst_n) read_pick |-> !hold_relocation);
  a_no_start_in_dump :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !dump_active);
  a_no_program_request_in_dump :
  assert property (@(posedge clk) disable iff (!rst_n) program_pick |-> !dump_active);
  a_slots_back_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_end |-> slots_free == SLOT_COUNT_W'(GC_SLOTS));
  a_flush_host_only :
  assert property (@(posedge clk) disable iff (!rst_n) flush_req |-> flush_stream == HOST_STREAMS);
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({sweep_req_valid, gq_valid, gc_req_valid, adm_req_valid, gcu_valid, flush_req,
                   victim_valid, victim_done, gc_busy, gc_active}));
  // verilog_format: on

endmodule
