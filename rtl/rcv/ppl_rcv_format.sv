module ppl_rcv_format
  import ppl_rcv_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned LOG_SBS = Cfg.log_sb_count
) (
    input logic clk,
    input logic rst_n,

    // sequence
    input logic start,
    input logic pf_latched,
    input logic fatal,
    input logic nothing_owed,
    output logic done,
    output logic failed,
    output rcv_error_e error,

    // map fill
    output logic fill_start,
    output logic fill_stop,
    input  logic fill_busy,
    input  logic fill_done,
    input  logic fill_ok,
    input  logic fill_error,

    // block manager
    output logic blk_init_start,
    input  logic blk_init_done,
    output logic blk_dump_log,
    input  logic blk_dump_sb_valid,

    // erases of superblock 0 and the log superblocks
    output logic erase_valid,
    input logic erase_ready,
    output ppl_pkg::fl_req_hdr_t erase_hdr,
    input logic sts_valid,
    input logic [ppl_pkg::CTX_W-1:0] sts_context,
    input logic sts_ok,

    // log writer
    output logic resume_valid,
    output flash_pos_t resume_position,
    output logic [PAIR_W-1:0] resume_anchor_pair,
    output die_mask_t resume_anchor_bad,
    output die_mask_t [LOG_SBS-1:0] resume_log_bad,
    input logic jrnl_running,
    input ppl_pkg::seq_t durable_seq,
    input logic durable_valid,
    input ppl_pkg::seq_t cur_seq,
    input logic anchor_durable
);

  localparam int unsigned DIES = die_count(Cfg);
  localparam int unsigned PAIRS = DIES / 2;
  localparam int unsigned ERASE_SBS = LOG_SBS + 1;
  localparam int unsigned ERASES = ERASE_SBS * DIES;
  localparam int unsigned ERASE_COUNT_W = $clog2(ERASES + 1);
  localparam int unsigned SB_INDEX_W = clog2_min1(ERASE_SBS);
  localparam int unsigned LOG_INDEX_W = clog2_min1(LOG_SBS);
  localparam die_mask_t PRESENT = present_dies(Cfg);
  localparam logic [ppl_pkg::SB_W-1:0] LOG_FIRST = ppl_pkg::SB_W'(Cfg.log_sb_first);
  localparam logic [ppl_pkg::SB_W-1:0] LOG_END = ppl_pkg::SB_W'(Cfg.log_sb_first + Cfg.log_sb_count);

  if (DIES % 2 != 0 || DIES > ppl_pkg::MAX_DIES) begin : g_dies_check
    $error("format needs an even die count for the anchor mirror pairs");
  end
  if (LOG_END > (1 << CTX_SB_W)) begin : g_context_check
    $error("the log superblocks must fit the erase context");
  end

  typedef enum logic [2:0] {
    FMT_IDLE,
    FMT_INIT,
    FMT_ERASE,
    FMT_SELECT,
    FMT_RESUME,
    FMT_RESERVE,
    FMT_DURABLE,
    FMT_ABORT
  } fmt_e;

  fmt_e state_q;
  rcv_error_e error_q;
  logic fill_done_q;
  logic fill_ok_q;
  logic erase_valid_q;
  logic [SB_INDEX_W-1:0] issue_sb_q;
  logic [ppl_pkg::DIE_W-1:0] issue_die_q;
  logic [ERASE_COUNT_W-1:0] issued_q;
  logic [ERASE_COUNT_W-1:0] returned_q;
  die_mask_t bad0_q;
  die_mask_t [LOG_SBS-1:0] log_bad_q;
  logic [PAIR_W-1:0] pair_q;
  logic [ppl_pkg::DIE_W-1:0] log_die_q;

  // erase requests, one per cycle, superblock by superblock
  logic erase_fire;
  logic issue_last;
  logic [ppl_pkg::SB_W-1:0] issue_sb;
  rcv_ctx_t issue_ctx;

  assign erase_fire = erase_valid_q && erase_ready;
  assign issue_last = (issue_sb_q == SB_INDEX_W'(ERASE_SBS - 1)) &&
      (issue_die_q == ppl_pkg::DIE_W'(DIES - 1));
  assign issue_sb = (issue_sb_q == '0) ? '0 : LOG_FIRST + ppl_pkg::SB_W'(issue_sb_q) - 1'b1;

  always_comb begin
    issue_ctx = '0;
    issue_ctx.sb = CTX_SB_W'(issue_sb);
    issue_ctx.die = issue_die_q;
    erase_hdr = '0;
    erase_hdr.op = ppl_pkg::FOP_ERASE;
    erase_hdr.die = issue_die_q;
    erase_hdr.block = issue_sb;
    erase_hdr.op_id = issue_ctx;
  end

  assign erase_valid = erase_valid_q;

  // erase statuses: a failed die is bad in that superblock
  rcv_ctx_t sts_ctx;
  logic sts_fail;
  logic sts_in_log;
  logic [LOG_INDEX_W-1:0] sts_log_index;
  logic [ppl_pkg::SB_W-1:0] sts_sb;

  assign sts_ctx = rcv_ctx_t'(sts_context);
  assign sts_sb = ppl_pkg::SB_W'(sts_ctx.sb);
  assign sts_fail = sts_valid && !sts_ok;
  assign sts_in_log = (sts_sb >= LOG_FIRST) && (sts_sb < LOG_END);
  assign sts_log_index = LOG_INDEX_W'(sts_sb - LOG_FIRST);

  // first good mirror pair of superblock 0, first good die of the first log superblock
  die_mask_t good0;
  die_mask_t good_log;
  logic pair_found;
  logic [PAIR_W-1:0] pair_index;
  logic [ppl_pkg::DIE_W-1:0] log_die;

  assign good0 = PRESENT & ~bad0_q;
  assign good_log = PRESENT & ~log_bad_q[0];

  always_comb begin
    pair_found = 1'b0;
    pair_index = '0;
    for (int k = PAIRS - 1; k >= 0; k--) begin
      if (good0[2*k] && good0[2*k+1]) begin
        pair_found = 1'b1;
        pair_index = PAIR_W'(k);
      end
    end
    log_die = '0;
    for (int d = DIES - 1; d >= 0; d--) begin
      if (good_log[d]) begin
        log_die = ppl_pkg::DIE_W'(d);
      end
    end
  end

  // sequence
  logic all_returned;
  logic durable;
  logic abort_now;
  rcv_error_e abort_error;

  assign all_returned = !erase_valid_q && (returned_q == issued_q);
  assign durable = durable_valid && (durable_seq == cur_seq) && anchor_durable;
  assign abort_now = pf_latched || fill_error || fatal;
  assign abort_error = pf_latched ? RERR_POWER_FAIL : fill_error ? RERR_DRAM : RERR_FATAL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FMT_IDLE;
      error_q <= RERR_NONE;
      fill_done_q <= 1'b0;
      fill_ok_q <= 1'b0;
      erase_valid_q <= 1'b0;
      issue_sb_q <= '0;
      issue_die_q <= '0;
      issued_q <= '0;
      returned_q <= '0;
      bad0_q <= '0;
      log_bad_q <= '0;
      pair_q <= '0;
      log_die_q <= '0;
      done <= 1'b0;
      failed <= 1'b0;
    end else begin
      done   <= 1'b0;
      failed <= 1'b0;

      if (fill_done) begin
        fill_done_q <= 1'b1;
        fill_ok_q   <= fill_ok;
      end

      if (erase_fire) begin
        issued_q <= issued_q + 1'b1;
        if (issue_die_q == ppl_pkg::DIE_W'(DIES - 1)) begin
          issue_die_q <= '0;
          issue_sb_q  <= issue_sb_q + 1'b1;
        end else begin
          issue_die_q <= issue_die_q + 1'b1;
        end
        if (issue_last || state_q == FMT_ABORT) begin
          erase_valid_q <= 1'b0;
        end
      end

      if (sts_valid) begin
        returned_q <= returned_q + 1'b1;
      end
      if (sts_fail && sts_sb == '0) begin
        bad0_q[sts_ctx.die] <= 1'b1;
      end
      if (sts_fail && sts_in_log) begin
        log_bad_q[sts_log_index][sts_ctx.die] <= 1'b1;
      end

      case (state_q)
        FMT_IDLE: begin
          if (start) begin
            fill_done_q <= 1'b0;
            fill_ok_q <= 1'b0;
            issue_sb_q <= '0;
            issue_die_q <= '0;
            issued_q <= '0;
            returned_q <= '0;
            bad0_q <= '0;
            log_bad_q <= '0;
            if (pf_latched || fatal) begin
              failed  <= 1'b1;
              error_q <= pf_latched ? RERR_POWER_FAIL : RERR_FATAL;
            end else begin
              state_q <= FMT_INIT;
              error_q <= RERR_NONE;
            end
          end
        end

        // erases of the reserved superblocks start once the block table is laid out, so that
        // no die marked bad by them can be cleared by the table walk
        FMT_INIT: begin
          if (abort_now) begin
            state_q <= FMT_ABORT;
            error_q <= abort_error;
          end else if (blk_init_done) begin
            state_q <= FMT_ERASE;
            erase_valid_q <= 1'b1;
          end
        end

        FMT_ERASE: begin
          if (abort_now) begin
            state_q <= FMT_ABORT;
            error_q <= abort_error;
          end else if (all_returned && issued_q == ERASE_COUNT_W'(ERASES) && fill_done_q) begin
            state_q <= FMT_SELECT;
          end
        end

        FMT_SELECT: begin
          pair_q <= pair_index;
          log_die_q <= log_die;
          if (pair_found) begin
            state_q <= FMT_RESUME;
          end else begin
            state_q <= FMT_IDLE;
            failed  <= 1'b1;
            error_q <= RERR_NO_ANCHOR_PAIR;
          end
        end

        FMT_RESUME, FMT_RESERVE, FMT_DURABLE: begin
          if (pf_latched || fatal) begin
            state_q <= FMT_ABORT;
            error_q <= pf_latched ? RERR_POWER_FAIL : RERR_FATAL;
          end else if (state_q == FMT_RESUME && jrnl_running) begin
            state_q <= FMT_RESERVE;
          end else if (state_q == FMT_RESERVE && blk_dump_sb_valid) begin
            state_q <= FMT_DURABLE;
          end else if (state_q == FMT_DURABLE && durable) begin
            state_q <= FMT_IDLE;
            done <= 1'b1;
          end
        end

        // Nothing is left owed by DRAM or flash when the failure is reported. Once the log has
        // resumed, that includes the log writer's page writes and programs and the block
        // manager's erases, which recovery does not see.
        FMT_ABORT: begin
          if (!fill_busy && all_returned && nothing_owed) begin
            state_q <= FMT_IDLE;
            failed  <= 1'b1;
          end
        end

        default: state_q <= FMT_IDLE;
      endcase
    end
  end

  assign error = error_q;
  assign fill_start = (state_q == FMT_IDLE) && start && !pf_latched && !fatal;
  assign fill_stop = state_q == FMT_ABORT;
  assign blk_init_start = state_q == FMT_INIT;
  assign blk_dump_log = state_q == FMT_RESERVE;
  assign resume_valid = state_q == FMT_RESUME;
  assign resume_position = '{sb: LOG_FIRST, page: '0, die: log_die_q};
  assign resume_anchor_pair = pair_q;
  assign resume_anchor_bad = bad0_q;
  assign resume_log_bad = log_bad_q;

  ppl_handshake_check #(
      .payload_t(ppl_pkg::fl_req_hdr_t)
  ) u_erase_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(erase_valid),
      .ready(erase_ready),
      .payload(erase_hdr)
  );

  // verilog_format: off
  a_status_owed :
  assert property (@(posedge clk) disable iff (!rst_n) sts_valid |-> returned_q < issued_q);
  a_status_of_erase :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_valid |-> !sts_ctx.read && ((sts_sb == '0) || sts_in_log) && (32'(sts_ctx.die) < DIES));
  a_erases_after_table :
  assert property (@(posedge clk) disable iff (!rst_n) erase_valid |-> blk_init_done);
  a_resume_after_erases :
  assert property (@(posedge clk) disable iff (!rst_n)
      resume_valid |-> fill_ok_q && all_returned && (issued_q == ERASE_COUNT_W'(ERASES)));
  a_pair_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      resume_valid |-> good0[2*pair_q] && good0[2*pair_q+1]);
  a_reserve_after_resume :
  assert property (@(posedge clk) disable iff (!rst_n) blk_dump_log |-> jrnl_running);
  a_done_when_durable :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(durable && !pf_latched && !fatal));
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && failed));
  // verilog_format: on

endmodule
