module ppl_blk_fv_top
  import ppl_pkg::*;
  import ppl_blk_pkg::*;
#(
    localparam ppl_cfg_t Cfg = ppl_fv_pkg::PPL_CFG_BLK_PROOF,
    localparam int unsigned SUPERBLOCKS = Cfg.superblocks,
    localparam int unsigned ERASES = ERASE_SLOTS * CHANNELS,
    localparam int unsigned ERASE_PTR_W = $clog2(ERASES),
    localparam int unsigned SEQ_LIMIT_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic init_start,
    input logic dump_log,
    input logic delta_free,
    input entry_t delta_old_free,
    input entry_t delta_new_free,
    input logic [PEND_COUNT_W-1:0] pend_add_count_free,
    input logic pend_sub_valid,
    input logic [SB_W-1:0] pend_sub_sb,
    input logic [PEND_COUNT_W-1:0] pend_sub_count,
    input logic pend_dec_valid,
    input logic [SB_W-1:0] pend_dec_sb,
    input logic place_req_valid,
    input place_req_t place_req,
    input logic durable_step,
    input logic durable_valid,
    input logic bevt_ready,
    input logic lookup_valid,
    input logic [SB_W-1:0] lookup_sb,
    input logic queued_step,
    input logic adm_gnt,
    input logic ers_req_ready,
    input logic status_free,
    input logic status_fail_free,
    input logic log_erase_valid,
    input logic [SB_W-1:0] log_erase_sb,
    input logic [MAX_DIES-1:0] log_erase_dies,
    input logic [SB_W:0] host_reserve
);

  logic init_done;
  logic dump_sb_valid;
  logic place_req_ready;
  logic place_rsp_valid;
  place_rsp_t place_rsp;
  logic bevt_valid;
  logic adm_req_valid;
  logic ers_req_valid;
  logic [FOP_DATA_W-1:0] ers_req_data;
  logic ers_sts_valid;
  logic [FOP_DATA_W-1:0] ers_sts_data;
  logic log_erase_ready;
  logic mounted;

  // abstract log writer: numbers deltas and block events in arrival order, and makes a prefix
  // of them durable at free times
  logic [SEQ_LIMIT_W-1:0] cur_q;
  logic [SEQ_LIMIT_W-1:0] durable_q;
  logic bevt_take;
  logic delta_valid;
  delta_t delta;

  assign bevt_take = bevt_valid && bevt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= '0;
      durable_q <= '0;
    end else begin
      cur_q <= cur_q + SEQ_LIMIT_W'(delta_valid) + SEQ_LIMIT_W'(bevt_take);
      if (durable_step && durable_q != cur_q) begin
        durable_q <= durable_q + 1'b1;
      end
    end
  end

  // abstract map: deltas, and the pending count that follows each placement one cycle later
  logic pend_add_valid;
  logic [SB_W-1:0] pend_add_sb;
  logic [PEND_COUNT_W-1:0] pend_add_count;

  assign delta_valid = delta_free && mounted;

  always_comb begin
    delta = '0;
    delta.reason = DR_COMMIT;
    delta.old_entry = delta_old_free;
    delta.new_entry = delta_new_free;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_add_valid <= 1'b0;
      pend_add_sb <= '0;
    end else begin
      pend_add_valid <= place_rsp_valid;
      pend_add_sb <= place_rsp.sb;
    end
  end

  assign pend_add_count = pend_add_count_free;

  // lookups and the reads queued after them
  logic [RD_COUNT_W-1:0] lookups_q;
  logic [RD_COUNT_W-1:0] queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookups_q <= '0;
      queued_q <= '0;
    end else begin
      lookups_q <= lookups_q + RD_COUNT_W'(lookup_valid);
      if (queued_step && queued_q != lookups_q) begin
        queued_q <= queued_q + 1'b1;
      end
    end
  end

  // abstract scheduler: every erase issued gets one status, in issue order, at a free time
  logic [ERASE_PTR_W:0] erases_q;
  logic [ERASE_PTR_W-1:0] erase_head_q;
  logic [ERASE_PTR_W-1:0] erase_tail_q;
  logic [OP_ID_W-1:0] erase_id_q[ERASES];
  logic erase_issue;
  fl_req_hdr_t erase_header;
  fl_sts_hdr_t status;

  assign erase_header = fl_req_hdr_t'(ers_req_data);
  assign erase_issue = ers_req_valid && ers_req_ready;
  assign ers_sts_valid = status_free && (erases_q != '0);

  always_comb begin
    status = '0;
    status.op_id = erase_id_q[erase_head_q];
    status.result = status_fail_free ? FRES_FAIL : FRES_OK;
  end

  assign ers_sts_data = FOP_DATA_W'(status);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erases_q <= '0;
      erase_head_q <= '0;
      erase_tail_q <= '0;
    end else begin
      erases_q <= erases_q + (ERASE_PTR_W + 1)'(erase_issue) - (ERASE_PTR_W + 1)'(ers_sts_valid);
      if (erase_issue) begin
        erase_tail_q <= erase_tail_q + 1'b1;
      end
      if (ers_sts_valid) begin
        erase_head_q <= erase_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (erase_issue) begin
      erase_id_q[erase_tail_q] <= erase_header.op_id;
    end
  end

  ppl_blk_fv_dut u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(init_start),
      .init_done(init_done),
      .dump_log(dump_log),
      .dump_sb_valid(dump_sb_valid),
      .delta_valid(delta_valid),
      .delta(delta),
      .pend_add_valid(pend_add_valid),
      .pend_add_sb(pend_add_sb),
      .pend_add_count(pend_add_count),
      .pend_sub_valid(pend_sub_valid),
      .pend_sub_sb(pend_sub_sb),
      .pend_sub_count(pend_sub_count),
      .pend_dec_valid(pend_dec_valid),
      .pend_dec_sb(pend_dec_sb),
      .place_req_valid(place_req_valid),
      .place_req_ready(place_req_ready),
      .place_req(place_req),
      .place_rsp_valid(place_rsp_valid),
      .place_rsp(place_rsp),
      .durable_seq(seq_t'(durable_q)),
      .durable_valid(durable_valid),
      .cur_seq(seq_t'(cur_q)),
      .bevt_valid(bevt_valid),
      .bevt_ready(bevt_ready),
      .rd_lookup_count(lookups_q),
      .rd_queued_count(queued_q),
      .adm_req_valid(adm_req_valid),
      .adm_gnt(adm_gnt),
      .ers_req_valid(ers_req_valid),
      .ers_req_ready(ers_req_ready),
      .ers_req_data(ers_req_data),
      .ers_sts_valid(ers_sts_valid),
      .ers_sts_data(ers_sts_data),
      .log_erase_valid(log_erase_valid),
      .log_erase_ready(log_erase_ready),
      .log_erase_sb(log_erase_sb),
      .log_erase_dies(log_erase_dies),
      .host_reserve(host_reserve),
      .mounted(mounted)
  );

  // property
  logic [SUPERBLOCKS-1:0] holds_valid;
  logic [SUPERBLOCKS-1:0] holds_pending;
  logic [SUPERBLOCKS-1:0][PEND_COUNT_W+1:0] pending_count;

  ppl_blk_erase_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .delta_valid(delta_valid),
      .delta(delta),
      .pend_add_valid(pend_add_valid),
      .pend_add_sb(pend_add_sb),
      .pend_add_count(pend_add_count),
      .pend_sub_valid(pend_sub_valid),
      .pend_sub_sb(pend_sub_sb),
      .pend_sub_count(pend_sub_count),
      .pend_dec_valid(pend_dec_valid),
      .pend_dec_sb(pend_dec_sb),
      .import_valid(1'b0),
      .import_sb('0),
      .import_count('0),
      .cur_seq(seq_t'(cur_q)),
      .durable_seq(seq_t'(durable_q)),
      .durable_valid(durable_valid),
      .lookup_valid(lookup_valid),
      .lookup_sb(lookup_sb),
      .rd_lookup_count(lookups_q),
      .rd_queued_count(queued_q),
      .ers_req_valid(ers_req_valid),
      .ers_req_ready(ers_req_ready),
      .ers_req_data(ers_req_data),
      .holds_valid(holds_valid),
      .holds_pending(holds_pending),
      .pending_count(pending_count)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // requests held until taken
  logic place_wait_q;
  place_req_t place_req_q;
  logic log_wait_q;
  logic [SB_W-1:0] log_sb_q;
  logic [MAX_DIES-1:0] log_dies_q;
  logic durable_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_wait_q <= 1'b0;
      log_wait_q <= 1'b0;
      durable_valid_q <= 1'b0;
    end else begin
      place_wait_q <= place_req_valid && !place_req_ready;
      log_wait_q <= log_erase_valid && !log_erase_ready;
      durable_valid_q <= durable_valid;
    end
  end

  always_ff @(posedge clk) begin
    place_req_q <= place_req;
    log_sb_q <= log_erase_sb;
    log_dies_q <= log_erase_dies;
  end

  // what the map and write buffer can send: a delta moves a unit out of a superblock that holds
  // it and into one with a stripe pending, and a pending count never falls below zero
  logic [SB_W-1:0] old_sb;
  logic [SB_W-1:0] new_sb;

  assign old_sb = entry_ppa(delta.old_entry).sb;
  assign new_sb = entry_ppa(delta.new_entry).sb;

  // The checker counts a delta two cycles late, so the map's own count of units is kept here
  // without that delay, to avoid moving one unit out twice.
  logic [VCOUNT_W-1:0] units_q[SUPERBLOCKS];
  logic [SUPERBLOCKS-1:0] holds_units;

  for (genvar g = 0; g < SUPERBLOCKS; g++) begin : g_units
    logic unit_in;
    logic unit_out;

    assign unit_in = delta_valid && entry_is_ppa(delta.new_entry) && new_sb == SB_W'(g);
    assign unit_out = delta_valid && entry_is_ppa(delta.old_entry) && old_sb == SB_W'(g);
    assign holds_units[g] = units_q[g] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        units_q[g] <= '0;
      end else begin
        units_q[g] <= units_q[g] + VCOUNT_W'(unit_in) - VCOUNT_W'(unit_out);
      end
    end
  end

  always_comb begin
    assume (rst_n == !first_q);
    assume (host_reserve <= (SB_W + 1)'(SUPERBLOCKS));

    if (place_wait_q) begin
      assume (place_req_valid && place_req == place_req_q);
    end
    if (log_wait_q) begin
      assume (log_erase_valid && log_erase_sb == log_sb_q && log_erase_dies == log_dies_q);
    end
    assume (place_req.stream < STREAM_W'(Cfg.host_streams) || place_req.stream == STREAM_GC);
    assume (log_erase_sb < SB_W'(Cfg.log_sb_first + Cfg.log_sb_count));
    assume (!durable_valid_q || durable_valid);

    assume (entry_is_unmapped(delta.old_entry) ||
            (entry_is_ppa(delta.old_entry) && old_sb < SB_W'(SUPERBLOCKS) && holds_units[old_sb]));
    assume (entry_is_unmapped(delta.new_entry) ||
            (entry_is_ppa(delta.new_entry) && new_sb < SB_W'(SUPERBLOCKS) && holds_pending[new_sb]));
    assume (!(pend_sub_valid || pend_dec_valid) || mounted);
    assume (pend_add_count != '0 && pend_add_count <= (PEND_COUNT_W)'(UNITS_PER_PAGE));
    assume (!pend_sub_valid || (pend_sub_sb < SB_W'(SUPERBLOCKS) &&
                                pending_count[pend_sub_sb] >= (PEND_COUNT_W + 2)'(pend_sub_count)));
    assume (!pend_dec_valid || (pend_dec_sb < SB_W'(SUPERBLOCKS) && holds_pending[pend_dec_sb]));
    assume (!(pend_sub_valid && pend_dec_valid && pend_sub_sb == pend_dec_sb));
    assume (!(pend_add_valid && pend_sub_valid && pend_add_sb == pend_sub_sb));
    assume (!(pend_add_valid && pend_dec_valid && pend_add_sb == pend_dec_sb));

    // a host lookup finds a unit only where the map holds one, and one op retires a cycle
    assume (!lookup_valid || (mounted && lookup_sb < SB_W'(SUPERBLOCKS) && holds_units[lookup_sb] &&
                              !delta_valid));

    // reads in flight stay within the map's operations, and sequences do not wrap
    assume (!lookup_valid || RD_COUNT_W'(lookups_q - queued_q) < RD_COUNT_W'(Cfg.map_inflight));
    assume ((SEQ_LIMIT_W + 1)'(cur_q) + (SEQ_LIMIT_W + 1)'(delta_valid) + (SEQ_LIMIT_W + 1)'(bevt_take) <
            (SEQ_LIMIT_W + 1)'(2 ** SEQ_LIMIT_W));

    assume (!adm_gnt || adm_req_valid);
  end

`ifdef PPL_FV_REACH
  // One host stream writes, and each superblock it opens gets one unit that is moved out again
  // at once, after which its pending units resolve. Every handshake completes at once and the log
  // is durable at once. A witness found under these tighter rules is one of the full environment.
  logic [SUPERBLOCKS-1:0] used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (delta_valid && entry_is_ppa(delta.new_entry)) begin
      used_q[new_sb] <= 1'b1;
    end
  end

  // the superblock being written, and the unit moved in and out of it
  logic [SB_W-1:0] target_q;
  ppa_t target_ppa;
  logic move_in;
  logic move_out;
  logic resolve;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= '0;
    end else if (pend_add_valid) begin
      target_q <= pend_add_sb;
    end
  end

  always_comb begin
    target_ppa = '0;
    target_ppa.sb = target_q;
  end

  assign move_in = mounted && holds_pending[target_q] && !used_q[target_q];
  assign move_out = mounted && holds_units[target_q];
  assign resolve = mounted && used_q[target_q] && !holds_units[target_q] && holds_pending[target_q] &&
      !(pend_add_valid && pend_add_sb == target_q);

  always_comb begin
    assume (init_start && dump_log);
    assume (adm_gnt == adm_req_valid && ers_req_ready && bevt_ready);
    assume (status_free && !status_fail_free);
    assume (durable_step && durable_valid && queued_step);
    assume (!log_erase_valid && !lookup_valid && !pend_dec_valid);
    assume (place_req_valid && place_req.stream == '0);
    assume (pend_add_count == PEND_COUNT_W'(1));
    assume (delta_free == (move_in || move_out));
    assume (delta_old_free == (move_out ? entry_from_ppa(target_ppa) : ENTRY_UNMAPPED));
    assume (delta_new_free == ((move_in && !move_out) ? entry_from_ppa(target_ppa) : ENTRY_UNMAPPED));
    assume (pend_sub_valid == resolve);
    assume (pend_sub_sb == target_q && pend_sub_count == PEND_COUNT_W'(pending_count[target_q]));
  end

  // the reach task's cover, an erase of a superblock that has held data, as the assertion that
  // fails on its witness
  always_comb begin
    if (rst_n) begin
      reach_used_erase :
      assert (!(erase_issue && used_q[erase_header.block]));
    end
  end
`endif

endmodule
