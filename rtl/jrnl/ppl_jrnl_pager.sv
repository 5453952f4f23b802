module ppl_jrnl_pager
  import ppl_jrnl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter int unsigned IDLE_CLOSE = 4096,
    localparam int unsigned IDLE_W = $clog2(IDLE_CLOSE + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input page_no_t start_page_no,
    input logic [ppl_pkg::SEG_W-1:0] start_segment,
    input logic dump_active,
    input logic [SNAP_INTERVAL_W-1:0] snap_interval,
    input logic [MOUNT_W-1:0] mount,
    input logic [ppl_pkg::SB_W-1:0] dump_sb,
    input logic log_short,
    input logic snap_hold,
    input logic snaps_wanted,
    input logic summary_wanted,

    // intake
    output logic open_valid,
    output logic open_bank,
    output logic open_seg,
    output logic switch_page,
    input count_t count,
    input logic full,
    input logic seg_fits,
    input logic rec_taken,
    input ppl_pkg::seq_t open_first_seq,
    input ppl_pkg::seq_t open_prev_last_seq,
    input logic closed_valid,
    input count_t closed_count,
    input ppl_pkg::seq_t closed_first_seq,
    input ppl_pkg::seq_t closed_last_seq,
    input logic bevt_valid,

    // lanes
    output logic [LANES-1:0] job_valid,
    output page_info_t [LANES-1:0] job_info,
    output logic [BANKS-1:0] seg_open_valid,
    output buf_t seg_open_buf,
    output ppl_pkg::commit_rec_t commit_rec,
    input logic [LANES-1:0] lane_done,

    // snapshots
    output logic snap_start_valid,
    output logic [ppl_pkg::SEG_W-1:0] snap_start_seg,
    output logic snap_start_lane,
    input logic snap_busy,
    input logic snap_stop,

    // program side
    input  page_no_t page_limit,
    input  page_no_t durable_page,
    output page_no_t next_page_no,

    // dump phases
    input logic flush_req,
    output logic flush_done,
    input logic summary_req,
    output logic summary_done,
    input logic commit_req,
    input logic commit_summary,
    input logic [REASON_W-1:0] commit_reason,
    output logic commit_done
);

  localparam int unsigned SEGMENTS = segment_count(Cfg);
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam logic [ppl_pkg::SEG_W-1:0] LAST_SEGMENT = ppl_pkg::SEG_W'(SEGMENTS - 1);
  localparam logic [SNAP_INTERVAL_W-1:0] INTERVAL_MAX = ppl_pkg::log_snap_interval_max(Cfg);

  typedef enum logic [1:0] {
    EXTRA_SUMMARY_ROUND,
    EXTRA_SUMMARY_DUMP,
    EXTRA_COMMIT
  } extra_e;

  logic running_q;

  // open page
  logic open_bank_q;
  logic [BANKS-1:0] closed_busy_q;
  logic numbered_q;
  page_no_t open_page_no_q;
  logic has_seg_q;
  logic [ppl_pkg::SEG_W-1:0] seg_no_q;
  logic force_close_q;
  page_no_t next_page_no_q;
  logic room;
  logic other_free;

  assign room = next_page_no_q != page_limit;
  assign other_free = !closed_busy_q[!open_bank_q];

  // snapshot schedule
  logic [ppl_pkg::SEG_W-1:0] rr_q;
  logic [SNAP_INTERVAL_W-1:0] since_snap_q;
  logic [SNAP_INTERVAL_W-1:0] interval_q;
  logic round_summary_done_q;
  logic snap_due_q;
  logic snap_due;

  // the due flag lags the count by a cycle, which only delays a snapshot start
  assign snap_due = snap_due_q;

  // summary and commit pages
  logic round_pending_q;
  logic dump_summary_pending_q;
  logic commit_pending_q;
  logic lane2_busy_q;
  logic summary_wait_q;
  page_no_t summary_page_q;
  logic commit_wait_q;
  page_no_t commit_page_q;
  logic commit_summary_q;
  logic [REASON_W-1:0] commit_reason_q;
  logic flush_pending_q;
  logic [IDLE_W-1:0] idle_q;

  // A new page number reaches the snapshot hold three cycles later, through the count of the
  // dump's pages. Round summaries and snapshots wait for it, so two of them never start on one margin.
  logic [SETTLE_CYCLES-1:0] settle_q;
  logic count_settled;

  assign count_settled = settle_q == '0;

  // one page action per cycle, in priority order
  logic   close_wanted;
  logic   do_switch;
  logic   extra_wanted;
  extra_e extra_kind;
  logic   do_extra;
  logic   attach_wanted;
  logic   do_attach;
  logic   attach_blocked;

  assign close_wanted = full || force_close_q;
  assign do_switch = running_q && close_wanted && other_free && (numbered_q || room);

  always_comb begin
    extra_wanted = 1'b0;
    extra_kind   = EXTRA_SUMMARY_ROUND;
    if (commit_pending_q) begin
      extra_wanted = 1'b1;
      extra_kind   = EXTRA_COMMIT;
    end else if (dump_summary_pending_q) begin
      extra_wanted = 1'b1;
      extra_kind   = EXTRA_SUMMARY_DUMP;
    end else if (round_pending_q && !dump_active && !snap_hold && count_settled) begin
      extra_wanted = 1'b1;
    end
  end

  assign do_extra = running_q && !do_switch && extra_wanted && !numbered_q && !lane2_busy_q && room;

  assign attach_wanted = running_q && snap_due && !dump_active && !snap_busy && !snap_stop && !snap_hold &&
      count_settled && round_summary_done_q && !round_pending_q;
  assign attach_blocked = has_seg_q || !seg_fits;
  assign do_attach = attach_wanted && !do_switch && !do_extra && !attach_blocked && (numbered_q || room);

  // page numbers
  logic take_number;

  assign take_number = (do_switch && !numbered_q) || do_extra || (do_attach && !numbered_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_page_no_q <= '0;
    end else if (start) begin
      next_page_no_q <= start_page_no;
    end else if (take_number) begin
      next_page_no_q <= next_page_no_q + 1'b1;
    end
  end

  assign next_page_no = next_page_no_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[SETTLE_CYCLES-2:0], take_number};
    end
  end

  // open page state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      open_bank_q <= 1'b0;
      closed_busy_q <= '0;
      numbered_q <= 1'b0;
      open_page_no_q <= '0;
      has_seg_q <= 1'b0;
      seg_no_q <= '0;
      force_close_q <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
      open_bank_q <= 1'b0;
      closed_busy_q <= '0;
      numbered_q <= 1'b0;
      has_seg_q <= 1'b0;
      force_close_q <= 1'b0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (lane_done[b]) begin
          closed_busy_q[b] <= 1'b0;
        end
      end
      if (do_switch) begin
        closed_busy_q[open_bank_q] <= 1'b1;
        open_bank_q <= !open_bank_q;
        numbered_q <= 1'b0;
        has_seg_q <= 1'b0;
        force_close_q <= 1'b0;
      end else begin
        if (do_attach) begin
          numbered_q <= 1'b1;
          has_seg_q  <= 1'b1;
          seg_no_q   <= rr_q;
          if (!numbered_q) begin
            open_page_no_q <= next_page_no_q;
          end
        end
        if ((extra_wanted && numbered_q) || (attach_wanted && attach_blocked)) begin
          force_close_q <= 1'b1;
        end
        if (flush_pending_q && ((count != '0) || numbered_q)) begin
          force_close_q <= 1'b1;
        end
        // While the log is short, records fill their page instead, so the pages that a dump
        // needs stay within the count that holds intake.
        if ((idle_q == IDLE_W'(IDLE_CLOSE)) && !log_short) begin
          force_close_q <= 1'b1;
        end
      end
    end
  end

  assign open_valid = running_q;
  assign open_bank = open_bank_q;
  assign open_seg = has_seg_q;
  assign switch_page = do_switch;

  // idle pages close after a quiet spell
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (rec_taken || (count == '0) || do_switch) begin
      idle_q <= '0;
    end else if (idle_q != IDLE_W'(IDLE_CLOSE)) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // the closed page goes to its lane with the counts from intake
  logic closing_bank_q;
  page_info_t closing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_bank_q <= 1'b0;
      closing_q <= '0;
    end else if (do_switch) begin
      closing_bank_q <= open_bank_q;
      closing_q <= '0;
      closing_q.page_no <= numbered_q ? open_page_no_q : next_page_no_q;
      closing_q.ptype <= ppl_pkg::PG_LOG;
      closing_q.has_segment <= has_seg_q;
      closing_q.segment <= seg_no_q;
      closing_q.body <= BODY_STAGE;
    end
  end

  // lane jobs
  page_info_t extra_info;

  always_comb begin
    extra_info = '0;
    extra_info.page_no = next_page_no_q;
    extra_info.ptype = (extra_kind == EXTRA_COMMIT) ? ppl_pkg::PG_COMMIT : ppl_pkg::PG_SUMMARY;
    extra_info.last_of_dump = extra_kind == EXTRA_COMMIT;
    extra_info.first_seq = open_first_seq;
    extra_info.last_seq = open_prev_last_seq;
    extra_info.body = (extra_kind == EXTRA_COMMIT) ? BODY_COMMIT : BODY_SUMMARY;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid  <= '0;
      job_info   <= '0;
      commit_rec <= '0;
    end else begin
      job_valid <= '0;
      if (closed_valid) begin
        job_valid[LANE_W'(closing_bank_q)] <= 1'b1;
        job_info[LANE_W'(closing_bank_q)] <= closing_q;
        job_info[LANE_W'(closing_bank_q)].first_seq <= closed_first_seq;
        job_info[LANE_W'(closing_bank_q)].last_seq <= closed_last_seq;
        job_info[LANE_W'(closing_bank_q)].record_count <= closed_count;
      end
      if (do_extra) begin
        job_valid[SUMMARY_LANE] <= 1'b1;
        job_info[SUMMARY_LANE] <= extra_info;
        commit_rec <= '0;
        commit_rec.dump_no <= mount;
        commit_rec.last_seq <= open_prev_last_seq;
        commit_rec.summary_written <= ppl_pkg::FORMAT_FLAG_W'(commit_summary_q);
        commit_rec.reason <= commit_reason_q;
        commit_rec.dump_sb <= ppl_pkg::FORMAT_SB_W'(dump_sb);
        commit_rec.summary_page_no <= commit_summary_q ? summary_page_q : '0;
      end
    end
  end

  // segment start, to the lane of the open bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_open_valid <= '0;
      seg_open_buf <= '0;
      snap_start_valid <= 1'b0;
      snap_start_seg <= '0;
      snap_start_lane <= 1'b0;
    end else begin
      seg_open_valid   <= '0;
      snap_start_valid <= do_attach;
      if (do_attach) begin
        seg_open_valid[open_bank_q] <= 1'b1;
        seg_open_buf <= numbered_q ? open_page_no_q[BUF_W-1:0] : next_page_no_q[BUF_W-1:0];
        snap_start_seg <= rr_q;
        snap_start_lane <= open_bank_q;
      end
    end
  end

  // snapshot schedule and checkpoint rounds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_q <= SNAP_INTERVAL_W'(1'b1);
      snap_due_q <= 1'b0;
    end else begin
      if (snap_interval == '0) begin
        interval_q <= SNAP_INTERVAL_W'(1'b1);
      end else if (snap_interval > INTERVAL_MAX) begin
        interval_q <= INTERVAL_MAX;
      end else begin
        interval_q <= snap_interval;
      end
      // A short log takes snapshots back to back while the oldest log superblock still holds a
      // needed one, so the replay start moves without records.
      snap_due_q <= !do_attach && ((since_snap_q >= interval_q) || (log_short && snaps_wanted));
    end
  end

  // A short log also takes a summary when the newest one holds the replay start in the oldest log
  // superblock, one at a time.
  logic round_wait_q;
  page_no_t round_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_wait_q <= 1'b0;
      round_page_q <= '0;
    end else if (start) begin
      round_wait_q <= 1'b0;
    end else if (do_extra && (extra_kind == EXTRA_SUMMARY_ROUND)) begin
      round_wait_q <= 1'b1;
      round_page_q <= next_page_no_q;
    end else if (durable_page > round_page_q) begin
      round_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
      since_snap_q <= '0;
      round_summary_done_q <= 1'b0;
      round_pending_q <= 1'b0;
    end else if (start) begin
      rr_q <= start_segment;
      since_snap_q <= '0;
      round_summary_done_q <= 1'b0;
      round_pending_q <= 1'b1;
    end else begin
      if (do_attach) begin
        since_snap_q <= '0;
        if (rr_q == LAST_SEGMENT) begin
          rr_q <= '0;
          round_summary_done_q <= 1'b0;
        end else begin
          rr_q <= rr_q + 1'b1;
        end
      end else if (rec_taken && !snap_due) begin
        since_snap_q <= since_snap_q + 1'b1;
      end
      if (snap_due && !round_summary_done_q && !round_pending_q && !snap_busy) begin
        round_pending_q <= 1'b1;
      end
      if (log_short && summary_wanted && !round_pending_q && !round_wait_q && !dump_active) begin
        round_pending_q <= 1'b1;
      end
      if (do_extra && (extra_kind == EXTRA_SUMMARY_ROUND)) begin
        round_pending_q <= 1'b0;
        round_summary_done_q <= 1'b1;
      end
    end
  end

  // dump requests
  logic durable_past_summary;
  logic durable_past_commit;
  logic flush_idle;
  logic flush_seen_q;
  logic summary_seen_q;
  logic commit_seen_q;
  logic flush_start;
  logic summary_start;
  logic commit_start;

  // a request may be a pulse or a level held until its done, so only its rising edge counts
  assign flush_start = flush_req && !flush_seen_q;
  assign summary_start = summary_req && !summary_seen_q;
  assign commit_start = commit_req && !commit_seen_q;

  assign durable_past_summary = durable_page > summary_page_q;
  assign durable_past_commit = durable_page > commit_page_q;
  assign flush_idle = (count == '0) && !numbered_q && !rec_taken && (closed_busy_q == '0) && !lane2_busy_q &&
      !snap_busy && !bevt_valid && (durable_page == next_page_no_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_summary_pending_q <= 1'b0;
      commit_pending_q <= 1'b0;
      lane2_busy_q <= 1'b0;
      summary_wait_q <= 1'b0;
      summary_page_q <= '0;
      commit_wait_q <= 1'b0;
      commit_page_q <= '0;
      commit_summary_q <= 1'b0;
      commit_reason_q <= '0;
      flush_pending_q <= 1'b0;
      flush_done <= 1'b0;
      summary_done <= 1'b0;
      commit_done <= 1'b0;
      flush_seen_q <= 1'b0;
      summary_seen_q <= 1'b0;
      commit_seen_q <= 1'b0;
    end else begin
      flush_done <= 1'b0;
      summary_done <= 1'b0;
      commit_done <= 1'b0;
      flush_seen_q <= flush_req;
      summary_seen_q <= summary_req;
      commit_seen_q <= commit_req;
      if (flush_start) begin
        flush_pending_q <= 1'b1;
      end else if (flush_pending_q && flush_idle) begin
        flush_pending_q <= 1'b0;
        flush_done <= 1'b1;
      end
      if (summary_start) begin
        dump_summary_pending_q <= 1'b1;
      end
      if (commit_start) begin
        commit_pending_q <= 1'b1;
        commit_summary_q <= commit_summary;
        commit_reason_q  <= commit_reason;
      end
      if (lane_done[SUMMARY_LANE]) begin
        lane2_busy_q <= 1'b0;
      end
      if (do_extra) begin
        lane2_busy_q <= 1'b1;
        case (extra_kind)
          EXTRA_COMMIT: begin
            commit_pending_q <= 1'b0;
            commit_wait_q <= 1'b1;
            commit_page_q <= next_page_no_q;
          end
          EXTRA_SUMMARY_DUMP: begin
            dump_summary_pending_q <= 1'b0;
            summary_wait_q <= 1'b1;
            summary_page_q <= next_page_no_q;
          end
          default: ;
        endcase
      end else begin
        if (summary_wait_q && durable_past_summary) begin
          summary_wait_q <= 1'b0;
          summary_done   <= 1'b1;
        end
        if (commit_wait_q && durable_past_commit) begin
          commit_wait_q <= 1'b0;
          commit_done   <= 1'b1;
        end
      end
    end
  end

  a_one_number :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({do_switch, do_extra, do_attach}));
  a_number_has_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) take_number |-> room);
  a_switch_to_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) do_switch |-> !closed_busy_q[!open_bank_q]);
  a_segment_lane_idle :
  assert property (@(posedge clk) disable iff (!rst_n) do_attach |-> !closed_busy_q[open_bank_q]);
  a_closed_after_switch :
  assert property (@(posedge clk) disable iff (!rst_n) closed_valid |-> $past(do_switch));
  a_extra_lane_free :
  assert property (@(posedge clk) disable iff (!rst_n) do_extra |-> !lane2_busy_q);
  a_no_snapshot_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) snap_stop |-> !do_attach);
  a_snapshot_held :
  assert property (@(posedge clk) disable iff (!rst_n) do_attach |-> !snap_hold);
  a_round_summary_held :
  assert property (@(posedge clk) disable iff (!rst_n) do_extra && (extra_kind == EXTRA_SUMMARY_ROUND) |-> !snap_hold);
  a_pages_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> next_page_no_q - durable_page <=
      page_no_t'(LOG_BUFFERS));

endmodule
