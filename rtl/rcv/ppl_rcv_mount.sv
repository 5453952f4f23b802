module ppl_rcv_mount
  import ppl_rcv_pkg::*;
#(
    // the sequence is the same for every geometry
    /* verilator lint_off UNUSEDPARAM */
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD
    /* verilator lint_on UNUSEDPARAM */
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
    output rcv_state_e state,
    output logic summary_counts,

    // map fill
    output logic fill_start,
    output logic fill_stop,
    input  logic fill_busy,
    input  logic fill_done,
    input  logic fill_ok,
    input  logic fill_error,

    // anchor search
    output logic anchor_start,
    output logic anchor_stop,
    input  logic anchor_done,
    input  logic anchor_found,
    input  logic anchor_dram_error,
    input  logic anchor_busy,

    // replay
    output logic replay_start,
    output logic replay_stop,
    input  logic end_valid,
    input  logic start_missing,
    input  logic reader_quiet,
    input  logic reader_dram_error,
    input  logic check_quiet,
    input  logic check_page_valid,
    input  logic check_dram_error,
    input  logic apply_idle,
    input  logic apply_dram_error,
    input  logic apply_summary_counts,

    // valid count rebuild
    output logic scan_start,
    output logic scan_stop,
    input  logic scan_done,
    input  logic scan_quiet,
    input  logic scan_dram_error,

    // block manager
    output logic blk_init_start,
    input  logic blk_init_done,
    output logic blk_close_start,
    input  logic blk_close_done,
    output logic blk_dump_log,
    input  logic blk_dump_sb_valid,

    // log writer
    output logic resume_valid,
    input logic jrnl_running,
    input ppl_pkg::seq_t resume_seq,
    input ppl_pkg::seq_t durable_seq,
    input logic durable_valid,
    input ppl_pkg::seq_t cur_seq,
    input logic hold_log
);

  typedef enum logic [3:0] {
    MT_IDLE,
    MT_ANCHOR,
    MT_FILL,
    MT_REPLAY,
    MT_SCAN,
    MT_CLOSE,
    MT_RESUME,
    MT_RESERVE,
    MT_DURABLE,
    MT_ABORT
  } mount_state_e;

  mount_state_e state_q;
  rcv_state_e shown_q;
  rcv_error_e error_q;
  logic fill_done_q;
  logic fill_ok_q;
  logic init_done_q;
  logic anchor_done_q;
  logic counts_q;

  // step conditions
  logic dram_fault;
  logic replay_end;
  logic all_quiet;
  logic durable_valid_q;
  ppl_pkg::seq_t durable_seq_q;
  ppl_pkg::seq_t cur_seq_q;
  logic durable_q;
  logic hold_log_q;

  // each step's error flags are kept until that step starts again, so only the running ones count
  always_comb begin
    case (state_q)
      MT_ANCHOR, MT_FILL: dram_fault = fill_error || anchor_dram_error;
      MT_REPLAY: dram_fault = reader_dram_error || check_dram_error || apply_dram_error;
      MT_SCAN: dram_fault = scan_dram_error;
      default: dram_fault = 1'b0;
    endcase
  end

  // a fault of the block outside recovery (the map or the log writer) stops the mount as well
  rcv_error_e stop_reason;

  assign stop_reason = pf_latched ? RERR_POWER_FAIL : dram_fault ? RERR_DRAM : RERR_FATAL;

  assign replay_end = end_valid && check_quiet && !check_page_valid && apply_idle;
  assign all_quiet = !fill_busy && !anchor_busy && reader_quiet && check_quiet && apply_idle &&
      scan_quiet;

  // The sequences of the log writer are registered before the 64-bit compares, and the result
  // after them, so the test runs two cycles late. It only ever waits longer for a record that is
  // already durable.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      durable_valid_q <= 1'b0;
      durable_seq_q <= '0;
      cur_seq_q <= '0;
      durable_q <= 1'b0;
      hold_log_q <= 1'b1;
    end else begin
      durable_valid_q <= durable_valid;
      durable_seq_q <= durable_seq;
      cur_seq_q <= cur_seq;
      durable_q <= durable_valid_q && (durable_seq_q == cur_seq_q) && (cur_seq_q >= resume_seq);
      hold_log_q <= hold_log;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MT_IDLE;
      error_q <= RERR_NONE;
      fill_done_q <= 1'b0;
      fill_ok_q <= 1'b0;
      init_done_q <= 1'b0;
      anchor_done_q <= 1'b0;
      counts_q <= 1'b0;
      done <= 1'b0;
      failed <= 1'b0;
    end else begin
      done   <= 1'b0;
      failed <= 1'b0;

      if (fill_done) begin
        fill_done_q <= 1'b1;
        fill_ok_q   <= fill_ok;
      end
      if (blk_init_start && blk_init_done) begin
        init_done_q <= 1'b1;
      end

      case (state_q)
        MT_IDLE: begin
          if (start) begin
            fill_done_q <= 1'b0;
            fill_ok_q <= 1'b0;
            init_done_q <= 1'b0;
            anchor_done_q <= 1'b0;
            counts_q <= 1'b0;
            if (pf_latched || fatal) begin
              failed  <= 1'b1;
              error_q <= pf_latched ? RERR_POWER_FAIL : RERR_FATAL;
            end else begin
              state_q <= MT_ANCHOR;
              error_q <= RERR_NONE;
            end
          end
        end

        // the map fill and the table walk run beside the anchor search
        MT_ANCHOR, MT_FILL: begin
          if (pf_latched || dram_fault || fatal) begin
            state_q <= MT_ABORT;
            error_q <= stop_reason;
          end else if (anchor_done && !anchor_found) begin
            state_q <= MT_ABORT;
            error_q <= RERR_NO_ANCHOR;
          end else begin
            if (anchor_done) begin
              anchor_done_q <= 1'b1;
              state_q <= MT_FILL;
            end
            if ((anchor_done_q || anchor_done) && fill_done_q && fill_ok_q && init_done_q) begin
              state_q <= MT_REPLAY;
            end
          end
        end

        MT_REPLAY: begin
          if (pf_latched || dram_fault || fatal) begin
            state_q <= MT_ABORT;
            error_q <= stop_reason;
          end else if (start_missing) begin
            state_q <= MT_ABORT;
            error_q <= RERR_START_PAGE;
          end else if (replay_end) begin
            counts_q <= apply_summary_counts;
            state_q  <= apply_summary_counts ? MT_CLOSE : MT_SCAN;
          end
        end

        MT_SCAN: begin
          if (pf_latched || dram_fault || fatal) begin
            state_q <= MT_ABORT;
            error_q <= stop_reason;
          end else if (scan_done) begin
            state_q <= MT_CLOSE;
          end
        end

        MT_CLOSE: begin
          if (pf_latched || fatal) begin
            state_q <= MT_ABORT;
            error_q <= stop_reason;
          end else if (blk_close_done) begin
            state_q <= MT_RESUME;
          end
        end

        MT_RESUME, MT_RESERVE, MT_DURABLE: begin
          if (pf_latched || fatal) begin
            state_q <= MT_ABORT;
            error_q <= stop_reason;
          end else if (state_q == MT_RESUME && jrnl_running) begin
            state_q <= MT_RESERVE;
          end else if (state_q == MT_RESERVE && blk_dump_sb_valid) begin
            state_q <= MT_DURABLE;
          end else if (state_q == MT_DURABLE && durable_q && !hold_log_q) begin
            state_q <= MT_IDLE;
            done <= 1'b1;
          end
        end

        // Nothing is left owed by DRAM, flash or the map when the failure is reported, including
        // the log writer's and the block manager's work once the log has resumed.
        MT_ABORT: begin
          if (all_quiet && nothing_owed) begin
            state_q <= MT_IDLE;
            failed  <= 1'b1;
          end
        end

        default: state_q <= MT_IDLE;
      endcase
    end
  end

  // an abort keeps showing the step it stopped
  rcv_state_e step;

  always_comb begin
    case (state_q)
      MT_ANCHOR: step = RCV_ANCHOR_SEARCH;
      MT_FILL: step = RCV_MAP_FILL;
      MT_REPLAY: step = RCV_REPLAY;
      MT_SCAN, MT_CLOSE: step = RCV_COUNT_REBUILD;
      MT_RESUME, MT_RESERVE, MT_DURABLE: step = RCV_DUMP_RESERVE;
      MT_ABORT: step = shown_q;
      default: step = RCV_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_q <= RCV_IDLE;
    end else begin
      shown_q <= step;
    end
  end

  assign state = step;

  assign error = error_q;
  assign summary_counts = counts_q;
  assign fill_start = (state_q == MT_IDLE) && start && !pf_latched && !fatal;
  assign fill_stop = state_q == MT_ABORT;
  assign anchor_start = fill_start;
  assign anchor_stop = state_q == MT_ABORT;
  assign replay_start = ((state_q == MT_ANCHOR) || (state_q == MT_FILL)) && !pf_latched &&
      !dram_fault && !fatal && !(anchor_done && !anchor_found) && (anchor_done_q || anchor_done) &&
      fill_done_q && fill_ok_q && init_done_q;
  assign replay_stop = state_q == MT_ABORT;
  assign scan_start = (state_q == MT_REPLAY) && !pf_latched && !dram_fault && !fatal &&
      !start_missing && replay_end && !apply_summary_counts;
  assign scan_stop = state_q == MT_ABORT;
  assign blk_init_start = ((state_q == MT_ANCHOR) || (state_q == MT_FILL)) && !init_done_q;
  assign blk_close_start = state_q == MT_CLOSE;
  assign blk_dump_log = state_q == MT_RESERVE;
  assign resume_valid = state_q == MT_RESUME;

  // verilog_format: off
  a_replay_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) replay_start |-> fill_ok_q && init_done_q);
  a_close_after_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_close_start |-> apply_idle && reader_quiet && check_quiet);
  a_reserve_after_resume :
  assert property (@(posedge clk) disable iff (!rst_n) blk_dump_log |-> jrnl_running);
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(done && failed));
  a_mounted_with_log_room :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !hold_log_q);
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == MT_IDLE);
  // verilog_format: on

endmodule
