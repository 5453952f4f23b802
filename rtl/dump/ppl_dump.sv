module ppl_dump
  import ppl_pkg::*;
  import ppl_dump_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    parameter int unsigned QUIET_CYCLES = 8,
    localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1)
) (
    input logic clk,
    input logic rst_n,

    // power-fail comparator, registers and mount state
    input logic power_fail,
    input logic [FILTER_W-1:0] filter_cycles,
    input logic shutdown_req,
    input logic mounted,

    // dump state for every unit
    output logic pf_latched,
    output logic dump_active,
    output logic [PHASE_W-1:0] dump_phase,

    // status registers
    output logic dump_running,
    output logic dump_done,
    output logic dump_cause,
    output logic dump_summary_written,
    output logic dump_summary_skipped,
    output logic [UNITS_W-1:0] dump_units,

    // phase 1 and 2 end conditions
    input logic intake_idle,
    input logic [HZ_W:0] map_ops_in_flight,
    input logic data_busy,
    input logic gc_busy,
    input logic [SLOT_W:0] live_slots,
    input logic [SLOT_W:0] pending_commits,

    // write buffer
    output logic dump_mode,
    output logic flush_req,
    output logic [STREAMS-1:0] flush_stream,

    // log writer, phases 3 to 5
    output logic jrnl_flush_req,
    input logic jrnl_flush_done,
    output logic jrnl_summary_req,
    input logic jrnl_summary_done,
    output logic jrnl_commit_req,
    output logic jrnl_commit_summary,
    output logic [REASON_W-1:0] jrnl_commit_reason,
    input logic jrnl_commit_done,
    input logic log_stopped,

    // phase 4 decision
    input logic [ENERGY_W-1:0] estimate,
    input logic [ENERGY_W-1:0] debt,

    // DRAM errors and retired map operations
    input logic dram_error,
    input logic map_rsp_valid,
    // only the operation, source and outcome of a retired operation are counted
    /* verilator lint_off UNUSEDSIGNAL */
    input map_rsp_t map_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  if (QUIET_CYCLES < 2) begin : g_quiet_check
    $error("ppl_dump needs QUIET_CYCLES of at least two");
  end

  dump_phase_e phase_q;
  dump_phase_e phase_d;
  logic started_q;
  logic cause_q;
  logic pf_set;
  logic power_cut;
  logic start;
  logic running;
  logic drain_clear;
  logic slots_clear;
  logic counting;
  logic quiet_done;
  logic [QUIET_W-1:0] quiet_q;
  logic decide;
  logic covered;
  logic decided_q;
  logic written_q;
  logic skipped_q;
  logic error_seen_q;
  logic fail;
  logic dump_commit;
  logic [UNITS_W-1:0] units_q;

  // power-fail input
  ppl_dump_pf u_pf (
      .clk(clk),
      .rst_n(rst_n),
      .power_fail(power_fail),
      .filter_cycles(filter_cycles),
      .pf_set(pf_set),
      .pf_latched(pf_latched)
  );

  // start
  // the start flop takes the same edge as the latch, so intake is already frozen in the first
  // cycle of PF_LATCHED
  assign power_cut = pf_set || pf_latched;
  assign start = !started_q && mounted && (power_cut || shutdown_req);
  assign running = (phase_q != PHASE_IDLE) && (phase_q != PHASE_DONE) && (phase_q != PHASE_FAILED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      cause_q   <= CAUSE_POWER_FAIL;
    end else if (start) begin
      started_q <= 1'b1;
      cause_q   <= power_cut ? CAUSE_POWER_FAIL : CAUSE_SHUTDOWN;
    end
  end

  // drain conditions
  assign drain_clear = !data_busy && !gc_busy && intake_idle && (map_ops_in_flight == '0) &&
      (pending_commits == '0);
  assign slots_clear = !data_busy && (live_slots == '0) && (pending_commits == '0);
  assign counting = ((phase_q == PHASE_DRAIN) && drain_clear) ||
      ((phase_q == PHASE_SLOTS) && slots_clear);

  // A condition must hold for QUIET_CYCLES cycles in a row before its phase ends. A program status
  // reaches the write buffer a few cycles after the scheduler has dropped data_busy, and the
  // commits it starts show up in pending_commits only then.
  assign quiet_done = counting && (quiet_q == QUIET_W'(QUIET_CYCLES - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (!counting || quiet_done) begin
      quiet_q <= '0;
    end else begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // summary decision, taken once in the first cycle of phase 4
  assign decide  = (phase_q == PHASE_SUMMARY) && !decided_q;
  assign covered = estimate >= debt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q <= 1'b0;
      written_q <= 1'b0;
      skipped_q <= 1'b0;
    end else if (decide) begin
      decided_q <= 1'b1;
      written_q <= covered;
      skipped_q <= !covered;
    end
  end

  // failure
  // the first DRAM error leaves the dump running, because its later map operations still pass
  assign fail = running && (log_stopped || (dram_error && error_seen_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen_q <= 1'b0;
    end else if (dram_error) begin
      error_seen_q <= 1'b1;
    end
  end

  // phases
  always_comb begin
    phase_d = phase_q;
    if (fail) begin
      phase_d = PHASE_FAILED;
    end else begin
      case (phase_q)
        // with the log already stopped no page can be written, so the dump ends at its start
        PHASE_IDLE: begin
          if (start) begin
            phase_d = log_stopped ? PHASE_FAILED : PHASE_DRAIN;
          end
        end
        PHASE_DRAIN: begin
          if (quiet_done) begin
            phase_d = PHASE_SLOTS;
          end
        end
        PHASE_SLOTS: begin
          if (quiet_done) begin
            phase_d = PHASE_LOG;
          end
        end
        PHASE_LOG: begin
          if (jrnl_flush_done) begin
            phase_d = PHASE_SUMMARY;
          end
        end
        PHASE_SUMMARY: begin
          if ((decide && !covered) || (written_q && jrnl_summary_done)) begin
            phase_d = PHASE_COMMIT;
          end
        end
        PHASE_COMMIT: begin
          if (jrnl_commit_done) begin
            phase_d = PHASE_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else begin
      phase_q <= phase_d;
    end
  end

  // units committed by the dump
  assign dump_commit = map_rsp_valid && (map_rsp.op == MOP_COMMIT) && (map_rsp.src == MSRC_DUMP) &&
      map_rsp.applied && !map_rsp.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      units_q <= '0;
    end else if (dump_commit) begin
      units_q <= units_q + 1'b1;
    end
  end

  // outputs
  assign dump_active = started_q;
  assign dump_phase = phase_q;
  assign dump_running = running;
  assign dump_done = (phase_q == PHASE_DONE) || (phase_q == PHASE_FAILED);
  assign dump_cause = cause_q;
  assign dump_summary_written = written_q;
  assign dump_summary_skipped = skipped_q;
  assign dump_units = units_q;

  assign dump_mode = started_q;
  assign flush_req = phase_q == PHASE_SLOTS;
  assign flush_stream = {STREAMS{flush_req}};

  assign jrnl_flush_req = phase_q == PHASE_LOG;
  assign jrnl_summary_req = (phase_q == PHASE_SUMMARY) && written_q;
  assign jrnl_commit_req = phase_q == PHASE_COMMIT;
  assign jrnl_commit_summary = written_q;
  assign jrnl_commit_reason = (cause_q == CAUSE_SHUTDOWN) ? REASON_SHUTDOWN : REASON_POWER_FAIL;

  // verilog_format: off
  a_started_with_phase :
  assert property (@(posedge clk) disable iff (!rst_n) started_q == (phase_q != PHASE_IDLE));
  a_active_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |=> started_q);
  a_intake_frozen_at_latch :
  assert property (@(posedge clk) disable iff (!rst_n) pf_latched && $past(mounted) |-> started_q);
  a_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_q != $past(phase_q) |->
          (phase_q == $past(phase_q) + 1'b1) ||
          ((phase_q == PHASE_FAILED) && ($past(phase_q) != PHASE_DONE) &&
           (($past(phase_q) != PHASE_IDLE) || $past(log_stopped))));
  a_drain_before_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_q == PHASE_SLOTS && $past(phase_q) == PHASE_DRAIN |->
          $past(drain_clear) && $past(drain_clear, QUIET_CYCLES));
  a_slots_before_log :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_q == PHASE_LOG && $past(phase_q) == PHASE_SLOTS |->
          $past(slots_clear) && $past(slots_clear, QUIET_CYCLES));
  a_flush_before_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_q == PHASE_SUMMARY && $past(phase_q) == PHASE_LOG |-> $past(jrnl_flush_done));
  a_summary_before_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_q == PHASE_COMMIT && $past(phase_q) == PHASE_SUMMARY |->
          $past(jrnl_summary_done && written_q) || ($past(decide) && skipped_q));
  a_commit_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_q == PHASE_DONE && $past(phase_q) == PHASE_COMMIT |-> $past(jrnl_commit_done));
  a_end_is_final :
  assert property (@(posedge clk) disable iff (!rst_n) dump_done |=> $stable(phase_q));
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({flush_req, jrnl_flush_req, jrnl_summary_req, jrnl_commit_req}));
  a_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jrnl_flush_req && !jrnl_flush_done && !fail |=> jrnl_flush_req);
  a_summary_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jrnl_summary_req && !jrnl_summary_done && !fail |=> jrnl_summary_req);
  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jrnl_commit_req && !jrnl_commit_done && !fail |=> jrnl_commit_req);
  a_commit_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      jrnl_commit_req |=> $stable({jrnl_commit_summary, jrnl_commit_reason}));
  a_decided_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(written_q && skipped_q));
  a_decision_in_phase_four :
  assert property (@(posedge clk) disable iff (!rst_n)
      (written_q || skipped_q) |-> phase_q >= PHASE_SUMMARY);
  a_mode_with_dump :
  assert property (@(posedge clk) disable iff (!rst_n) dump_mode == started_q);
  a_live_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) live_slots <= (SLOT_W + 1)'(Cfg.slots));
  a_pending_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) pending_commits <= (SLOT_W + 1)'(Cfg.slots));
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({pf_latched, started_q, phase_q, flush_req, jrnl_flush_req, jrnl_summary_req,
                   jrnl_commit_req, jrnl_commit_summary, cause_q, units_q}));
  // verilog_format: on

endmodule
