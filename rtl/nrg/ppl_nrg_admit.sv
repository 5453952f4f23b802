module ppl_nrg_admit
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [REQUESTERS-1:0] req_valid,
    input logic [REQUESTERS-1:0][2:0] req_kind,
    input logic [REQUESTERS-1:0][AMOUNT_W-1:0] req_amount,
    input logic [REQUESTERS-1:0][ppl_pkg::STREAM_W-1:0] req_stream,
    output logic [REQUESTERS-1:0] req_gnt,
    output nrg_step_t step[REQUESTERS],
    output logic [REQUESTERS-1:0] held_event,

    // stripe close of the write buffer
    input logic close_valid,
    input logic [ppl_pkg::STREAM_W-1:0] close_stream,
    input logic [LIVE_W-1:0] close_live,
    input logic dump_active,
    input logic return_pending,
    output logic close_gnt,

    input acc_t limit[LIMITS],
    input acc_t debt_base,
    input acc_t debt_pending_step,
    input acc_t debt_pending_linear,
    input logic [ROOM_W-1:0] record_room,
    input logic [STREAMS-1:0][BUF_ROOM_W-1:0] buffer_room,
    input logic energy_low,
    input logic withdraw_allowed,
    input logic events_applied
);

  // grants start one cycle after reset, so none completes at the first edge
  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // debt against every limit
  acc_t debt_now;
  logic [LIMITS-1:0] fits;

  assign debt_now = debt_base + debt_pending_step + debt_pending_linear;

  for (genvar k = 0; k < LIMITS; k++) begin : g_fits
    assign fits[k] = debt_now <= limit[k];
  end

  // the limit of each request, from the counts before this cycle's events
  logic [REQUESTERS-1:0][2:0] limit_index;
  logic [REQUESTERS-1:0] page_inc;
  logic [REQUESTERS-1:0] stripe_inc;
  logic [REQUESTERS-1:0] eligible;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      step[r] = step_of_request(req_kind[r], req_amount[r], req_stream[r]);
      page_inc[r] = step[r].records > AMOUNT_W'(record_room);
      stripe_inc[r] = step[r].buffered && buffer_room[step[r].stream] == '0;
      limit_index[r] = {1'b0, stripe_inc[r], page_inc[r]};
      if (step[r].counted) begin
        case (step[r].cost_class)
          NCOST_READ: limit_index[r] = LIM_READ;
          NCOST_TLC_PROG: limit_index[r] = page_inc[r] ? LIM_TLC_LOG : LIM_TLC;
          default: limit_index[r] = LIM_ERASE;
        endcase
      end
      eligible[r] = alive_q && req_valid[r] && step[r].legal && fits[limit_index[r]] && !energy_low;
    end
  end

  // A close raises the debt by a stripe unless its live units take the stream below a stripe
  // boundary. One that does not, or any close in a dump, is granted whatever the debt. A close
  // waits while returned units are still in the event pipeline, because it may hold them and the
  // stream's count must not go below zero.
  logic [LIVE_W:0] close_room_sum;
  logic close_raise;
  logic close_eligible;

  assign close_room_sum = (LIVE_W + 1)'(buffer_room[close_stream]) + (LIVE_W + 1)'(close_live);
  assign close_raise = close_room_sum < (LIVE_W + 1)'(UNITS_PER_STRIPE);
  assign close_eligible = alive_q && close_valid && !return_pending &&
      (dump_active || !close_raise || (fits[LIM_STRIPE] && !energy_low));
  assign close_gnt = close_eligible;

  // round robin among the requests that fit, after a close
  logic [REQUESTERS-1:0] open_eligible;
  logic [REQUESTERS-1:0] grant;
  logic [$clog2(REQUESTERS)-1:0] grant_index;

  assign open_eligible = close_eligible ? '0 : eligible;

  ppl_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(open_eligible),
      .accept(open_eligible != '0),
      .grant(grant),
      .grant_index(grant_index)
  );

  assign req_gnt = grant & open_eligible;

  // a request counts as held once, in its first cycle without a grant
  logic [REQUESTERS-1:0] waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= req_valid & ~req_gnt;
    end
  end

  assign held_event = req_valid & ~req_gnt & ~waiting_q;

  // admission handshakes
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_handshake
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[r] && !req_gnt[r] |=> withdraw_allowed || (req_valid[r] && $stable(
        {req_kind[r], req_amount[r], req_stream[r]}
    )));
    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) req_gnt[r] |-> req_valid[r]);
    a_grant_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_gnt[r] |-> debt_now <= limit[limit_index[r]] && !energy_low);
    a_kind_legal :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[r] |-> step[r].legal);
  end

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_gnt));
  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n) close_gnt |-> req_gnt == '0);
  a_close_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_gnt && close_raise && !dump_active |-> debt_now <= limit[LIM_STRIPE] && !energy_low);
  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && !close_gnt |=> close_valid && $stable(
      {close_stream, close_live}
  ));
  a_close_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> close_live != '0 && close_live <= LIVE_W'(UNITS_PER_STRIPE));
  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) req_gnt != '0 |-> req_gnt[grant_index]);

  // a grant leaves the debt within the ceiling, unless an event raised it in the same cycle
  acc_t ceiling_room;

  assign ceiling_room = limit[LIM_ZERO];

  a_debt_within_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_gnt != '0 && !events_applied |=> debt_now <= $past(
      ceiling_room
  ));

endmodule
