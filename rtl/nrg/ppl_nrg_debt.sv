module ppl_nrg_debt
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [COST_CLASSES-1:0][COST_W-1:0] class_cost,
    input acc_t fixed_debt,
    input acc_t page_stripe_cost[PAGE_STEPS][STRIPE_STEPS],

    input logic [REQUESTERS-1:0] grant,
    input nrg_step_t step[REQUESTERS],
    input logic close_grant,
    input logic [ppl_pkg::STREAM_W-1:0] close_stream,
    input logic [LIVE_W-1:0] close_live,

    input acc_t applied_linear,
    input logic [COST_CLASSES-1:0][3:0] applied_class_add,
    input logic [COST_CLASSES-1:0][3:0] applied_class_remove,
    input logic applied_record_add,
    input logic [ROOM_W-1:0] applied_record_remainder,
    input logic [PAGE_QUOTIENT_W-1:0] applied_record_pages,
    input logic [STREAMS-1:0][LIVE_W:0] applied_buffer_remove,
    input logic [STREAMS-1:0][LIVE_W-1:0] applied_buffer_add,
    input logic applied_closed_remove,

    output acc_t debt_base,
    output acc_t debt_base_next,
    output acc_t debt_pending_step,
    output acc_t debt_pending_linear,
    output logic [ROOM_W-1:0] record_room,
    output logic [STREAMS-1:0][BUF_ROOM_W-1:0] buffer_room,
    output logic [ENERGY_W-1:0] debt
);

  localparam int unsigned ROOM_SUM_W = AMOUNT_W + 2;
  localparam int unsigned BUF_SUM_W = LIVE_W + 2;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned SLOTS = REQUESTERS + 1;
  localparam int unsigned SLOT_EVENTS = REQUESTERS;

  // debt in units of 2^-32 J, as base plus pending parts plus fixed part
  // the pending parts are picked late in a cycle, so they join the base one cycle later
  acc_t base_q;
  acc_t pending_step_q;
  acc_t pending_linear_q;
  logic [ROOM_W-1:0] record_room_q;
  logic [PAGES_W-1:0] pages_q;
  logic [STREAMS-1:0][BUF_ROOM_W-1:0] buffer_room_q;
  logic [STREAMS-1:0][BUF_STRIPES_W-1:0] stripes_q;
  logic [BUF_STRIPES_W-1:0] closed_q;
  logic [COST_CLASSES-1:0][OP_COUNT_W-1:0] op_count_q;

  // records after the events of this cycle and each requester's step
  // Every page step from -1 to +2 has its own candidate room, summed from registers, and the
  // lowest step whose room is not negative is taken. Wrapping the events first and the step after
  // them put two adders and two compares in a row ahead of the grant.
  logic [SLOTS-1:0][AMOUNT_W-1:0] slot_records;
  logic [SLOTS-1:0][PAGE_STEPS-1:0][ROOM_SUM_W-1:0] candidate_room;
  logic [SLOTS-1:0][ROOM_W-1:0] slot_room;
  logic [SLOTS-1:0][1:0] slot_page_index;

  for (genvar j = 0; j < SLOTS; j++) begin : g_slot
    logic [ROOM_SUM_W-1:0] room;
    logic [ROOM_SUM_W-1:0] remainder;
    logic [ROOM_SUM_W-1:0] records_inverted;
    logic [ROOM_SUM_W-1:0] partial_sum;
    logic [ROOM_SUM_W-1:0] partial_carry;

    if (j == SLOT_EVENTS) begin : g_events
      assign slot_records[j] = '0;
    end else begin : g_step
      assign slot_records[j] = step[j].records;
    end

    // room + remainder - records - add, with the add taken as the carry in of ~records + 1
    assign room = ROOM_SUM_W'(record_room_q);
    assign remainder = ROOM_SUM_W'(applied_record_remainder);
    assign records_inverted = ~ROOM_SUM_W'(slot_records[j]);
    assign partial_sum = room ^ remainder ^ records_inverted;
    assign partial_carry = ((room & remainder) | (room & records_inverted)
        | (remainder & records_inverted)) << 1;

    for (genvar p = 0; p < PAGE_STEPS; p++) begin : g_page_step
      localparam logic [ROOM_SUM_W-1:0] OFFSET = ROOM_SUM_W'(p * RECORDS_PER_PAGE)
          - ROOM_SUM_W'(PAGE_STEP_MIN * RECORDS_PER_PAGE);

      logic [ROOM_SUM_W-1:0] reduced_sum;
      logic [ROOM_SUM_W-1:0] reduced_carry;

      assign reduced_sum = partial_sum ^ partial_carry ^ OFFSET;
      assign reduced_carry = ((partial_sum & partial_carry) | (partial_sum & OFFSET)
          | (partial_carry & OFFSET)) << 1;

      ppl_nrg_fast_add #(
          .W(ROOM_SUM_W)
      ) u_room_add (
          .a(reduced_sum),
          .b(reduced_carry),
          .carry_in(!applied_record_add),
          .sum(candidate_room[j][p])
      );
    end
  end

  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      slot_page_index[j] = 2'(PAGE_STEPS - 1);
      slot_room[j] = ROOM_W'(candidate_room[j][PAGE_STEPS-1]);
      for (int p = PAGE_STEPS - 2; p >= 0; p--) begin
        if (!candidate_room[j][p][ROOM_SUM_W-1]) begin
          slot_page_index[j] = 2'(p);
          slot_room[j] = ROOM_W'(candidate_room[j][p]);
        end
      end
    end
  end

  // buffered units after the events of this cycle
  // a stripe is 16 units, so the stripe count changes by the arithmetic shift of the room sum
  logic [STREAMS-1:0][BUF_ROOM_W-1:0] event_buffer_room;
  logic signed [STREAMS-1:0][STEP_W-1:0] event_stripe_step;
  logic signed [STEP_W-1:0] event_stripe_total;
  logic signed [BUF_SUM_W-1:0] buffer_sum[STREAMS];

  always_comb begin
    event_stripe_total = -$signed(STEP_W'(applied_closed_remove));
    for (int s = 0; s < STREAMS; s++) begin
      buffer_sum[s] = $signed(BUF_SUM_W'(buffer_room_q[s])) + $signed(
          BUF_SUM_W'(applied_buffer_remove[s])) - $signed(BUF_SUM_W'(applied_buffer_add[s]));
      event_buffer_room[s] = buffer_sum[s][BUF_ROOM_W-1:0];
      event_stripe_step[s] = -STEP_W'(buffer_sum[s] >>> BUF_ROOM_W);
      event_stripe_total = event_stripe_total + $signed(event_stripe_step[s]);
    end
  end

  // a close on top of the events: its stream may drop below a stripe boundary, and one closed
  // stripe is counted
  logic [BUF_SUM_W-1:0] close_sum;
  logic close_drop;
  logic [BUF_ROOM_W-1:0] close_room;

  assign close_sum  = BUF_SUM_W'(event_buffer_room[close_stream]) + BUF_SUM_W'(close_live);
  assign close_drop = close_sum >= BUF_SUM_W'(UNITS_PER_STRIPE);
  assign close_room = close_sum[BUF_ROOM_W-1:0];

  // each requester's step on top of the events, and the table indices it would give, all before
  // the grant is known
  logic [REQUESTERS-1:0] stripe_inc;
  logic [REQUESTERS-1:0][2:0] step_stripe_index;
  logic [REQUESTERS-1:0][COST_W-1:0] step_cost;
  logic [1:0] event_page_index;
  logic [2:0] event_stripe_index;
  logic [2:0] close_stripe_index;

  assign event_page_index = slot_page_index[SLOT_EVENTS];
  assign event_stripe_index = 3'(event_stripe_total + STEP_W'(STRIPE_STEP_MIN));
  assign close_stripe_index = 3'(event_stripe_total + STEP_W'(!close_drop) + STEP_W'(STRIPE_STEP_MIN));

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      stripe_inc[r] = step[r].buffered && event_buffer_room[step[r].stream] == '0;
      step_stripe_index[r] = event_stripe_index + 3'(stripe_inc[r]);
      step_cost[r] = '0;
      for (int k = 0; k < COST_CLASSES; k++) begin
        if (step[r].counted && step[r].cost_class == CLASS_W'(k)) begin
          step_cost[r] = class_cost[k];
        end
      end
    end
  end

  // The table entry of every candidate is looked up before the decision, so that the decision
  // only picks one of them. A lookup after it put a wide multiplexer at the end of the loop.
  function automatic acc_t table_entry(logic [1:0] page, logic [2:0] stripe);
    return (32'(stripe) < STRIPE_STEPS) ? page_stripe_cost[page][stripe] : '0;
  endfunction

  acc_t [REQUESTERS-1:0] step_entry;
  acc_t event_entry;
  acc_t close_entry;

  assign event_entry = table_entry(event_page_index, event_stripe_index);
  assign close_entry = table_entry(event_page_index, close_stripe_index);

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_entry
    assign step_entry[r] = table_entry(slot_page_index[r], step_stripe_index[r]);
  end

  // the granted step, picked late by the one-hot grant
  logic granted;
  nrg_step_t granted_step;
  logic granted_stripe_inc;
  logic [ROOM_W-1:0] granted_room;
  logic [1:0] page_index;
  logic [COST_W-1:0] granted_cost;
  acc_t granted_entry;
  logic signed [STEP_W-1:0] page_step;

  always_comb begin
    granted = 1'b0;
    granted_step = '0;
    granted_stripe_inc = 1'b0;
    granted_room = slot_room[SLOT_EVENTS];
    page_index = event_page_index;
    granted_entry = close_grant ? close_entry : event_entry;
    granted_cost = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (grant[r]) begin
        granted = 1'b1;
        granted_step = step[r];
        granted_stripe_inc = stripe_inc[r];
        granted_room = slot_room[r];
        page_index = slot_page_index[r];
        granted_entry = step_entry[r];
        granted_cost = step_cost[r];
      end
    end
  end

  assign page_step = STEP_W'(page_index) - STEP_W'(PAGE_STEP_MIN);

  // the whole stripe change, for the range check only
  logic signed [STEP_W-1:0] stripe_step;

  assign stripe_step = event_stripe_total + STEP_W'(granted_stripe_inc) + STEP_W'(close_grant && !close_drop);

  // base plus the parts picked last cycle and the applied events, in carry-save form ahead of one
  // carry-propagate add; every term comes from a register
  acc_pair_t base_partial;
  acc_pair_t base_reduced;
  acc_t base_sum;

  assign base_partial = carry_save(base_q, pending_step_q, pending_linear_q);
  assign base_reduced = carry_save(base_partial.sum, base_partial.carry, applied_linear);

  ppl_nrg_fast_add #(
      .W(ACC_W)
  ) u_base_add (
      .a(base_reduced.sum),
      .b(base_reduced.carry),
      .carry_in(1'b0),
      .sum(base_sum)
  );

  logic [STREAMS-1:0] stream_inc;

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_inc
    assign stream_inc[s] = granted && granted_step.buffered
        && granted_step.stream == ppl_pkg::STREAM_W'(s);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
      pending_step_q <= '0;
      pending_linear_q <= '0;
      record_room_q <= '0;
      pages_q <= '0;
      buffer_room_q <= '0;
      stripes_q <= '0;
      closed_q <= '0;
      op_count_q <= '0;
    end else begin
      base_q <= base_sum;
      pending_step_q <= granted_entry;
      pending_linear_q <= acc_t'(granted_cost);
      record_room_q <= granted_room;
      pages_q <= pages_q - PAGES_W'(applied_record_pages) + PAGES_W'($signed(page_step));
      for (int s = 0; s < STREAMS; s++) begin
        buffer_room_q[s] <= event_buffer_room[s] - BUF_ROOM_W'(stream_inc[s]);
        stripes_q[s] <= stripes_q[s] + BUF_STRIPES_W'($signed(
            event_stripe_step[s]
        )) + BUF_STRIPES_W'(stream_inc[s] && event_buffer_room[s] == '0);
        if (close_grant && close_stream == ppl_pkg::STREAM_W'(s)) begin
          buffer_room_q[s] <= close_room;
          stripes_q[s] <= stripes_q[s] + BUF_STRIPES_W'($signed(
              event_stripe_step[s]
          )) - BUF_STRIPES_W'(close_drop);
        end
      end
      closed_q <= closed_q + BUF_STRIPES_W'(close_grant) - BUF_STRIPES_W'(applied_closed_remove);
      for (int k = 0; k < COST_CLASSES; k++) begin
        op_count_q[k] <= op_count_q[k] + OP_COUNT_W'(applied_class_add[k]) - OP_COUNT_W'(applied_class_remove[k])
            + OP_COUNT_W'(granted && granted_step.counted && granted_step.cost_class == CLASS_W'(k));
      end
    end
  end

  assign debt_base = base_q;
  assign debt_base_next = base_sum;
  assign debt_pending_step = pending_step_q;
  assign debt_pending_linear = pending_linear_q;
  assign record_room = record_room_q;
  assign buffer_room = buffer_room_q;

  // visible debt, two cycles after the value the comparisons use, in units of 2^-40 J
  // The four terms are summed like the base and registered whole, then saturated in a second
  // stage, so every user of the visible debt starts from a register.
  acc_pair_t debt_partial;
  acc_pair_t debt_reduced;
  acc_t debt_units;
  acc_t debt_sum_q;
  logic [ENERGY_W-1:0] debt_q;

  assign debt_partial = carry_save(base_q, pending_step_q, pending_linear_q);
  assign debt_reduced = carry_save(debt_partial.sum, debt_partial.carry, fixed_debt);

  ppl_nrg_fast_add #(
      .W(ACC_W)
  ) u_debt_add (
      .a(debt_reduced.sum),
      .b(debt_reduced.carry),
      .carry_in(1'b0),
      .sum(debt_units)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_sum_q <= '0;
      debt_q <= '0;
    end else begin
      debt_sum_q <= debt_units;
      debt_q <= (debt_sum_q[ACC_W-1:CEILING_U_W] != '0) ? '1
          : {debt_sum_q[CEILING_U_W-1:0], {(CEILING_UNIT_SHIFT) {1'b0}}};
    end
  end

  assign debt = debt_q;

  a_records_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(record_room_q) < RECORDS_PER_PAGE);
  a_room_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(granted_room) < RECORDS_PER_PAGE && int'(granted_room) == int'(record_room_q)
      + int'(applied_record_remainder) - int'(applied_record_add)
      - (granted ? int'(granted_step.records) : 0) + int'(page_step) * int'(RECORDS_PER_PAGE));
  a_records_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pages_q[PAGES_W-1] && (pages_q != '0 || record_room_q == '0));
  a_debt_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) debt_units >= 0);
  a_step_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted |-> 32'(granted_step.records) <= RECORDS_PER_PAGE);
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) page_step >= -$signed(
      STEP_W'(PAGE_STEP_MIN)
  ) && page_step < $signed(
      STEP_W'(PAGE_STEPS - PAGE_STEP_MIN)
  ) && stripe_step >= -$signed(
      STEP_W'(STRIPE_STEP_MIN)
  ) && stripe_step < $signed(
      STEP_W'(STRIPE_STEPS - STRIPE_STEP_MIN)
  ));
  a_granted_legal :
  assert property (@(posedge clk) disable iff (!rst_n) granted |-> granted_step.legal);
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n) close_grant |-> grant == '0);
  a_closed_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) !closed_q[BUF_STRIPES_W-1]);

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_check
    a_buffered_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
        !stripes_q[s][BUF_STRIPES_W-1] && (stripes_q[s] != '0 || buffer_room_q[s] == '0));
  end

  for (genvar k = 0; k < COST_CLASSES; k++) begin : g_class_check
    a_ops_not_negative :
    assert property (@(posedge clk) disable iff (!rst_n)
        {1'b0, op_count_q[k]} + (OP_COUNT_W + 1)'(applied_class_add[k])
        >= (OP_COUNT_W + 1)'(applied_class_remove[k]));
  end

endmodule
