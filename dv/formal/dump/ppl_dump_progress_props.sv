module ppl_dump_progress_props
  import ppl_pkg::*;
  import ppl_dump_pkg::*;
#(
    parameter int unsigned UNIT_BOUND = 16,
    parameter int unsigned PHASE_BOUND = 32,
    parameter int unsigned COMMIT_BOUND = 160,
    localparam int unsigned AGE_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic dump_active,
    input logic [PHASE_W-1:0] dump_phase,
    input logic dump_summary_skipped,

    input logic intake_idle,
    input logic [HZ_W:0] map_ops_in_flight,
    input logic data_busy,
    input logic gc_busy,
    input logic [SLOT_W:0] live_slots,
    input logic [SLOT_W:0] pending_commits,

    input logic jrnl_flush_req,
    input logic jrnl_flush_done,
    input logic jrnl_summary_req,
    input logic jrnl_summary_done,
    input logic jrnl_commit_req,
    input logic log_stopped,
    input logic dram_error,

    // the log has kept running, with at most one DRAM error, and the units have answered every
    // phase within UNIT_BOUND cycles so far
    output logic units_prompt
);

  // end conditions of the phases
  logic drain_clear;
  logic slots_clear;
  logic flush_event;
  logic summary_event;

  assign drain_clear = !data_busy && !gc_busy && intake_idle && (map_ops_in_flight == '0) &&
      (pending_commits == '0);
  assign slots_clear = !data_busy && (live_slots == '0) && (pending_commits == '0);
  assign flush_event = (dump_phase == PHASE_LOG) && jrnl_flush_done;
  assign summary_event = (dump_phase == PHASE_SUMMARY) &&
      ((jrnl_summary_req && jrnl_summary_done) || dump_summary_skipped);

  // age in the phase
  logic [PHASE_W-1:0] last_phase_q;
  logic same_phase;
  logic [AGE_W-1:0] phase_age_q;
  logic [AGE_W-1:0] phase_age;

  assign same_phase = dump_phase == last_phase_q;
  assign phase_age  = same_phase ? phase_age_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_phase_q <= PHASE_IDLE;
      phase_age_q  <= '0;
    end else begin
      last_phase_q <= dump_phase;
      phase_age_q  <= (phase_age == '1) ? phase_age : phase_age + 1'b1;
    end
  end

  // the log phases end at an event, the drain phases at a level that must last
  logic done_seen_q;
  logic done_seen;
  logic finished;

  assign done_seen = (same_phase && done_seen_q) || flush_event || summary_event;

  always_comb begin
    case (dump_phase)
      PHASE_DRAIN: finished = drain_clear;
      PHASE_SLOTS: finished = slots_clear;
      PHASE_LOG, PHASE_SUMMARY: finished = done_seen;
      default: finished = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_seen_q <= 1'b0;
    end else begin
      done_seen_q <= done_seen;
    end
  end

  // cycles the running phase has been finished without the next one starting
  logic [AGE_W-1:0] wait_q;
  logic [AGE_W-1:0] wait_now;

  assign wait_now = (same_phase && finished) ? wait_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!finished) begin
      wait_q <= '0;
    end else begin
      wait_q <= (wait_now == '1) ? wait_now : wait_now + 1'b1;
    end
  end

  // cycles since the dump started, until the commit page is requested
  logic [AGE_W-1:0] dump_age_q;
  logic commit_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_age_q <= '0;
      commit_seen_q <= 1'b0;
    end else if (dump_active) begin
      dump_age_q <= (dump_age_q == '1) ? dump_age_q : dump_age_q + 1'b1;
      commit_seen_q <= commit_seen_q || jrnl_commit_req;
    end
  end

  // the units answer within UNIT_BOUND cycles of each request
  logic late_now;
  logic late_q;
  logic error_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen_q <= 1'b0;
    end else if (dram_error) begin
      error_seen_q <= 1'b1;
    end
  end

  always_comb begin
    late_now = 1'b0;
    if (phase_age >= AGE_W'(UNIT_BOUND)) begin
      case (dump_phase)
        PHASE_DRAIN: late_now = !drain_clear;
        PHASE_SLOTS: late_now = !slots_clear;
        PHASE_LOG: late_now = !done_seen;
        PHASE_SUMMARY: late_now = jrnl_summary_req && !done_seen;
        default: late_now = 1'b0;
      endcase
    end
    if (log_stopped || (dram_error && error_seen_q)) begin
      late_now = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= 1'b0;
    end else if (late_now) begin
      late_q <= 1'b1;
    end
  end

  assign units_prompt = !late_q && !late_now;

  // phase started within PHASE_BOUND cycles of the previous phase finishing
  a_phase_follows :
  assert property (@(posedge clk) disable iff (!rst_n) wait_now < AGE_W'(PHASE_BOUND));

  // commit page requested within COMMIT_BOUND cycles of the start
  a_commit_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dump_active || !units_prompt || commit_seen_q || jrnl_commit_req ||
      (dump_age_q < AGE_W'(COMMIT_BOUND)));

`ifndef FORMAL
  // the same two properties as sequences, for simulation
  a_drain_follows_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dump_phase == PHASE_DRAIN && drain_clear) [* PHASE_BOUND] |=> dump_phase != PHASE_DRAIN);
  a_slots_follow_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dump_phase == PHASE_SLOTS && slots_clear) [* PHASE_BOUND] |=> dump_phase != PHASE_SLOTS);
  a_log_follows_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_event |-> ##[1:PHASE_BOUND] dump_phase != PHASE_LOG);
  a_summary_follows_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      summary_event |-> ##[1:PHASE_BOUND] dump_phase != PHASE_SUMMARY);
  a_commit_in_time_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(dump_active) |-> ##[0:COMMIT_BOUND] (jrnl_commit_req || !units_prompt));
`endif

endmodule
