module ppl_nrg_admit
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requests as registered at the unit's border
    input logic [REQUESTERS-1:0] req_valid,
    input nrg_step_t step[REQUESTERS],
    output logic [REQUESTERS-1:0] decide,
    output logic [REQUESTERS-1:0] req_gnt,
    output logic [REQUESTERS-1:0] held_event,

    // a grant whose request was gone in the cycle of its pulse
    output logic withdraw_valid,
    output nrg_step_t withdraw_step,

    // stripe close of the write buffer, registered at the border
    input logic close_valid,
    input logic [ppl_pkg::STREAM_W-1:0] close_stream,
    input logic [LIVE_W-1:0] close_live,
    input logic dump_active,
    input logic return_pending,
    output logic close_decide,
    output logic close_gnt,

    // new ceiling or cost values on their way to the limits
    input logic ceiling_change,
    input logic cap_write,

    input acc_t limit[LIMITS],
    input acc_t limit_next[LIMITS],
    input acc_t debt_base,
    input acc_t debt_base_next,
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

  // hold while a new value passes through to the limits
  logic [HOLD_W-1:0] hold_count_q;
  logic hold_start;
  logic hold;

  if (HOLD_CYCLES < 2 + SCALE_STAGES + ESTIMATE_STAGES + LIMIT_STAGES || HOLD_CYCLES >= 2 ** HOLD_W)
  begin : g_hold_check
    $error("ppl_nrg_admit holds admission for fewer cycles than a new value takes to the limits");
  end

  assign hold_start = ceiling_change || cap_write;
  assign hold = hold_start || hold_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q <= '0;
    end else if (hold_start) begin
      hold_count_q <= HOLD_W'(HOLD_CYCLES - 1);
    end else if (hold_count_q != '0) begin
      hold_count_q <= hold_count_q - 1'b1;
    end
  end

  // Each limit less the base is taken a cycle ahead from the next values of both, because the base
  // of a cycle comes from registers of the cycle before. The decision then subtracts only the two
  // pending parts, which lie within +/-2^35, so a room beyond +/-2^37 decides alone and the rest
  // needs a sign of NEAR_W bits: room + ~step + ~linear + 2, with the ones as the free low bit of
  // the carry word and as the carry in.
  localparam int unsigned ROOM_W_FULL = ACC_W + 1;
  localparam int unsigned NEAR_W = 39;
  localparam int unsigned FAR_SHIFT = 37;

  logic [LIMITS-1:0] fits;
  logic [LIMITS-1:0] far_above_q;
  logic [LIMITS-1:0] far_below_q;
  logic [LIMITS-1:0][NEAR_W-1:0] near_room_q;
  logic [NEAR_W-1:0] step_inverted;
  logic [NEAR_W-1:0] linear_inverted;

  assign step_inverted   = ~NEAR_W'(debt_pending_step);
  assign linear_inverted = ~NEAR_W'(debt_pending_linear);

  for (genvar k = 0; k < LIMITS; k++) begin : g_fits
    logic [ROOM_W_FULL-1:0] room_next;
    logic [ROOM_W_FULL-1:0] room_high;
    logic [NEAR_W-2:0] near_majority;
    logic [NEAR_W-1:0] near_sum;
    logic [NEAR_W-1:0] near_carry;
    logic [NEAR_W-1:0] near;

    ppl_nrg_fast_add #(
        .W(ROOM_W_FULL)
    ) u_room (
        .a(ROOM_W_FULL'(limit_next[k])),
        .b(~ROOM_W_FULL'(debt_base_next)),
        .carry_in(1'b1),
        .sum(room_next)
    );

    assign room_high = $signed(room_next) >>> FAR_SHIFT;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        far_above_q[k] <= 1'b0;
        far_below_q[k] <= 1'b1;
        near_room_q[k] <= '0;
      end else begin
        far_above_q[k] <= !room_next[ROOM_W_FULL-1] && room_high != '0;
        far_below_q[k] <= room_next[ROOM_W_FULL-1] && room_high != '1;
        near_room_q[k] <= NEAR_W'(room_next);
      end
    end

    assign near_majority = (NEAR_W - 1)'((near_room_q[k] & step_inverted)
        | (near_room_q[k] & linear_inverted) | (step_inverted & linear_inverted));
    assign near_sum = near_room_q[k] ^ step_inverted ^ linear_inverted;
    assign near_carry = {near_majority, 1'b1};

    ppl_nrg_fast_add #(
        .W(NEAR_W)
    ) u_near (
        .a(near_sum),
        .b(near_carry),
        .carry_in(1'b1),
        .sum(near)
    );

    assign fits[k] = far_above_q[k] || (!far_below_q[k] && !near[NEAR_W-1]);
  end

  a_pending_near :
  assert property (@(posedge clk) disable iff (!rst_n)
      debt_pending_step < (acc_t'(1) <<< 35) && debt_pending_step > -(acc_t'(1) <<< 35)
      && debt_pending_linear >= 0 && debt_pending_linear < (acc_t'(1) <<< 35));
  a_fits_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 fits[LIM_ZERO] == (
      debt_base + debt_pending_step + debt_pending_linear <= limit[LIM_ZERO]));

  // A request is seen for the first time in the cycle after it rises. Its grant pulse follows the
  // decision by one cycle, and the request is still raised in that cycle, so the two cycles after
  // a decision show the decided request and are skipped.
  logic [REQUESTERS-1:0] pulse_q;
  logic [REQUESTERS-1:0] after_pulse_q;
  logic [REQUESTERS-1:0] candidate;
  logic [REQUESTERS-1:0][2:0] limit_index;
  logic [REQUESTERS-1:0] page_inc;
  logic [REQUESTERS-1:0] stripe_inc;
  logic [REQUESTERS-1:0] eligible;
  logic open;

  assign open = alive_q && !energy_low && !hold;
  assign candidate = req_valid & ~pulse_q & ~after_pulse_q;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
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
      eligible[r] = candidate[r] && step[r].legal && fits[limit_index[r]] && open;
    end
  end

  // A close raises the debt by a stripe unless its live units take the stream below a stripe
  // boundary. One that does not, or any close in a dump, is granted whatever the debt. A close
  // waits while returned units are still in the event pipeline, because it may hold them and the
  // stream's count must not go below zero.
  logic close_pulse_q;
  logic close_after_pulse_q;
  logic close_candidate;
  logic [LIVE_W:0] close_room_sum;
  logic close_raise;

  assign close_candidate = alive_q && close_valid && !close_pulse_q && !close_after_pulse_q && !return_pending;
  assign close_room_sum = (LIVE_W + 1)'(buffer_room[close_stream]) + (LIVE_W + 1)'(close_live);
  assign close_raise = close_room_sum < (LIVE_W + 1)'(UNITS_PER_STRIPE);
  assign close_decide = close_candidate && (dump_active || !close_raise || (fits[LIM_STRIPE] && open));

  // round robin among the requests that fit, after a close
  logic [REQUESTERS-1:0] open_eligible;
  logic [REQUESTERS-1:0] grant;
  logic [$clog2(REQUESTERS)-1:0] grant_index;

  assign open_eligible = close_decide ? '0 : eligible;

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

  assign decide = grant & open_eligible;

  // grant pulses, and the step of each decision until its pulse has been checked
  nrg_step_t decided_step_q;
  nrg_step_t pulsed_step_q;
  nrg_step_t decided_step;

  always_comb begin
    decided_step = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (decide[r]) begin
        decided_step = step[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_q <= '0;
      after_pulse_q <= '0;
      close_pulse_q <= 1'b0;
      close_after_pulse_q <= 1'b0;
      decided_step_q <= '0;
      pulsed_step_q <= '0;
    end else begin
      pulse_q <= decide;
      after_pulse_q <= pulse_q;
      close_pulse_q <= close_decide;
      close_after_pulse_q <= close_pulse_q;
      decided_step_q <= decided_step;
      pulsed_step_q <= decided_step_q;
    end
  end

  assign req_gnt = pulse_q;
  assign close_gnt = close_pulse_q;

  // The registered request of the cycle after a pulse shows whether the requester still held it.
  // A dump or a fatal error may withdraw a request in that very cycle, and its step then leaves
  // the counts again through the event pipeline.
  assign withdraw_valid = (after_pulse_q & ~req_valid) != '0;
  assign withdraw_step = pulsed_step_q;

  // a request counts as held once, at its first decision without a grant
  logic [REQUESTERS-1:0] waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= candidate & ~decide;
    end
  end

  assign held_event = candidate & ~decide & ~waiting_q;

  // admission handshakes, seen through the border registers
  logic [REQUESTERS-1:0][$bits(nrg_step_t)-1:0] step_bits;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      step_bits[r] = step[r];
    end
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_handshake
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[r] && !after_pulse_q[r] |=> withdraw_allowed || (req_valid[r] && $stable(
        step_bits[r]
    )));
    a_decide_candidate :
    assert property (@(posedge clk) disable iff (!rst_n) decide[r] |-> candidate[r]);
    a_grant_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        decide[r] |-> debt_base + debt_pending_step + debt_pending_linear <= limit[limit_index[r]]
        && !energy_low && !hold);
    a_kind_legal :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[r] |-> step[r].legal);
    a_withdraw_only_allowed :
    assert property (@(posedge clk) disable iff (!rst_n)
        after_pulse_q[r] && !req_valid[r] |-> withdraw_allowed);
  end

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({decide, close_decide}));
  a_one_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(after_pulse_q & ~req_valid));
  a_close_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_decide && close_raise && !dump_active |-> debt_base + debt_pending_step + debt_pending_linear
      <= limit[LIM_STRIPE] && !energy_low && !hold);
  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid && !close_after_pulse_q |=> close_valid && $stable(
      {close_stream, close_live}
  ));
  a_close_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> close_live != '0 && close_live <= LIVE_W'(UNITS_PER_STRIPE));
  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) decide != '0 |-> decide[grant_index]);
  a_hold_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> decide == '0);

  // a decision leaves the debt within the ceiling, unless an event raised it in the same cycle
  acc_t ceiling_room;

  assign ceiling_room = limit[LIM_ZERO];

  a_debt_within_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide != '0 && !events_applied |=> debt_base + debt_pending_step + debt_pending_linear <= $past(
      ceiling_room
  ));

endmodule
