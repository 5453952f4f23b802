module ppl_blk_events
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t
) (
    input logic clk,
    input logic rst_n,
    input logic bad_valid,
    input sb_t bad_sb,
    input die_t bad_die,
    output logic mark_op_valid,
    input logic mark_op_ready,
    output table_op_t mark_op,
    input logic table_rsp_valid,
    // the response is shared by every requester, and each reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input table_rsp_t table_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic bad_applied,
    input logic erase_evt_valid,
    output logic erase_evt_ready,
    input blk_evt_t erase_evt,
    input logic open_evt_valid,
    output logic open_evt_ready,
    input blk_evt_t open_evt,
    input logic retire_evt_valid,
    output logic retire_evt_ready,
    input blk_evt_t retire_evt,
    output logic bevt_valid,
    input logic bevt_ready,
    output blk_evt_t bevt,
    output ticket_t evt_pushed,
    output ticket_t evt_sent
);

  // the bad-die queue covers every operation that can be at the sequencers at once
  localparam int unsigned BAD_DEPTH = 4 * die_count(Cfg);
  localparam bit BAD_IN_RAM = BAD_DEPTH > 64;
  localparam int unsigned NOTE_DEPTH = 4;
  localparam int unsigned NOTE_COUNT_W = $clog2(NOTE_DEPTH + 1);
  localparam int unsigned MARK_COUNT_W = $clog2(NOTE_DEPTH);
  localparam int unsigned EVT_DEPTH = 4;
  localparam int unsigned EVT_COUNT_W = $clog2(EVT_DEPTH + 1);
  localparam int unsigned SOURCES = 4;

  // die-bad reports from the scheduler, applied through the table
  logic bad_in_ready;
  die_event_t bad_in;
  logic bad_head_valid;
  die_event_t bad_head;
  logic mark_issue;
  logic [MARK_COUNT_W-1:0] marks_inflight_q;
  logic note_in_valid;
  logic note_in_ready;
  die_event_t note_in;
  logic note_out_valid;
  logic note_out_ready;
  die_event_t note_out;
  logic [NOTE_COUNT_W-1:0] note_count;
  die_mask_t newly;

  assign bad_in.sb  = bad_sb;
  assign bad_in.die = bad_die;

  ppl_fifo #(
      .DEPTH  (BAD_DEPTH),
      .data_t (die_event_t),
      .USE_RAM(BAD_IN_RAM)
  ) u_bad (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bad_valid),
      .in_ready(bad_in_ready),
      .in_data(bad_in),
      .out_valid(bad_head_valid),
      .out_ready(mark_issue),
      .out_data(bad_head),
      .count()
  );

  // a mark goes to the table only when its event, if it makes one, has a place waiting
  assign mark_op_valid = bad_head_valid && (32'(note_count) + 32'(marks_inflight_q)) < NOTE_DEPTH;
  assign mark_issue = mark_op_valid && mark_op_ready;
  assign bad_applied = table_rsp_valid && table_rsp.src == TSRC_BAD;
  assign newly = table_rsp.dies & ~table_rsp.entry.bad_dies;
  assign note_in_valid = bad_applied && newly != '0;
  assign note_in.sb = table_rsp.sb;
  assign note_in.die = first_die(newly);

  always_comb begin
    mark_op = '0;
    mark_op.kind = TOP_MARK_BAD;
    mark_op.sb = bad_head.sb;
    mark_op.dies = die_bit(bad_head.die);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marks_inflight_q <= '0;
    end else begin
      marks_inflight_q <= marks_inflight_q + MARK_COUNT_W'(mark_issue) - MARK_COUNT_W'(bad_applied);
    end
  end

  ppl_fifo #(
      .DEPTH  (NOTE_DEPTH),
      .data_t (die_event_t),
      .USE_RAM(1'b0)
  ) u_note (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(note_in_valid),
      .in_ready(note_in_ready),
      .in_data(note_in),
      .out_valid(note_out_valid),
      .out_ready(note_out_ready),
      .out_data(note_out),
      .count(note_count)
  );

  // events to the log writer
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] grant;
  blk_evt_t source[SOURCES];
  blk_evt_t chosen;
  logic evt_in_ready;
  logic push;
  logic [EVT_COUNT_W-1:0] evt_count;
  ticket_t pushed_q;
  ticket_t sent_q;

  always_comb begin
    source[0] = '0;
    source[0].rtype = ppl_pkg::REC_DIE_BAD;
    source[0].sb = note_out.sb;
    source[0].die = note_out.die;
    source[1] = erase_evt;
    source[2] = open_evt;
    source[3] = retire_evt;
  end

  assign request = {retire_evt_valid, open_evt_valid, erase_evt_valid, note_out_valid};
  assign push = request != '0 && evt_in_ready;
  assign note_out_ready = grant[0] && evt_in_ready;
  assign erase_evt_ready = grant[1] && evt_in_ready;
  assign open_evt_ready = grant[2] && evt_in_ready;
  assign retire_evt_ready = grant[3] && evt_in_ready;

  ppl_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .accept(push),
      .grant(grant),
      .grant_index()
  );

  always_comb begin
    chosen = '0;
    for (int s = 0; s < SOURCES; s++) begin
      chosen |= grant[s] ? source[s] : '0;
    end
  end

  ppl_fifo #(
      .DEPTH  (EVT_DEPTH),
      .data_t (blk_evt_t),
      .USE_RAM(1'b0)
  ) u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(evt_in_ready),
      .in_data(chosen),
      .out_valid(bevt_valid),
      .out_ready(bevt_ready),
      .out_data(bevt),
      .count(evt_count)
  );

  // tickets let a requester tell when its own event has left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      sent_q   <= '0;
    end else begin
      pushed_q <= pushed_q + ticket_t'(push);
      sent_q   <= sent_q + ticket_t'(bevt_valid && bevt_ready);
    end
  end

  assign evt_pushed = pushed_q;
  assign evt_sent   = sent_q;

  // the difference wraps with the tickets
  ticket_t evt_held;

  assign evt_held = pushed_q - sent_q;

  a_bad_taken :
  assert property (@(posedge clk) disable iff (!rst_n) bad_valid |-> bad_in_ready);
  a_note_taken :
  assert property (@(posedge clk) disable iff (!rst_n) note_in_valid |-> note_in_ready);
  a_marks_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(note_count) + 32'(marks_inflight_q) <= NOTE_DEPTH);
  a_bevt_held :
  assert property (@(posedge clk) disable iff (!rst_n) bevt_valid && !bevt_ready |=> bevt_valid && $stable(
      bevt
  ));
  a_tickets :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(evt_held) == 32'(evt_count));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({bad_valid, bevt_ready}));

endmodule
