module ppl_blk_fv_top
  import ppl_pkg::*;
  import ppl_blk_pkg::*;
#(
    localparam ppl_cfg_t Cfg = PPL_CFG_FORMAL,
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
            (entry_is_ppa(delta.old_entry) && old_sb < SB_W'(SUPERBLOCKS) && holds_valid[old_sb]));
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
    assume (!lookup_valid || (mounted && lookup_sb < SB_W'(SUPERBLOCKS) && holds_valid[lookup_sb] &&
                              !delta_valid));

    assume (!adm_gnt || adm_req_valid);
  end

  // reachability: erases of data superblocks, and one that had held data
  logic [SUPERBLOCKS-1:0] used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (delta_valid && entry_is_ppa(delta.new_entry)) begin
      used_q[new_sb] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (erase_issue && mounted);
      cover (erase_issue && used_q[erase_header.block]);
    end
  end

endmodule
