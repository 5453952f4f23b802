module ppl_nrg_limit
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [COST_W-1:0] cost_tlc_prog,
    input logic [COST_W-1:0] cost_slc_prog,
    input logic [COST_W-1:0] cost_read,
    input logic [COST_W-1:0] cost_erase,
    input logic [COST_W-1:0] cost_log_page,
    input logic [COST_W-1:0] cost_fixed,
    input logic [COST_W-1:0] erase_margin,
    input logic [FRACTION_W-1:0] headroom,
    input logic [COST_W-1:0] ht_margin,
    input logic ht_active,
    input logic [ENERGY_W-1:0] estimate,
    input logic [ENERGY_W-1:0] low_energy,

    output acc_t fixed_debt,
    output acc_t page_stripe_cost[PAGE_STEPS][STRIPE_STEPS],
    output acc_t limit[LIMITS],
    output acc_t limit_next[LIMITS],
    output logic [ENERGY_W-1:0] ceiling,
    output logic ceiling_lowered
);

  localparam int unsigned PP_W = 2 * LIMB_W;
  localparam int unsigned ESTIMATE_LIMBS = ENERGY_W / LIMB_W;
  localparam int unsigned MARGIN_W = COST_W + CEILING_UNIT_SHIFT;

  // cost constants, which lag the cost registers by three cycles while those are unlocked
  logic [COST_W-1:0] stripe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stripe_q <= '0;
    end else begin
      stripe_q <= (cost_tlc_prog > cost_slc_prog) ? cost_tlc_prog : cost_slc_prog;
    end
  end

  acc_t log_cost;
  acc_t stripe_cost;
  acc_t step_cost[LIMITS];
  acc_t fixed_q;
  acc_t step_cost_q[LIMITS];
  acc_t page_stripe_q[PAGE_STEPS][STRIPE_STEPS];

  assign log_cost = acc_t'(cost_log_page);
  assign stripe_cost = acc_t'(stripe_q);

  always_comb begin
    step_cost[LIM_ZERO] = '0;
    step_cost[LIM_LOG] = log_cost;
    step_cost[LIM_STRIPE] = stripe_cost;
    step_cost[LIM_LOG_STRIPE] = log_cost + stripe_cost;
    step_cost[LIM_READ] = acc_t'(cost_read);
    step_cost[LIM_TLC] = acc_t'(cost_tlc_prog);
    step_cost[LIM_TLC_LOG] = acc_t'(cost_tlc_prog) + log_cost;
    step_cost[LIM_ERASE] = acc_t'(cost_erase) + acc_t'(erase_margin);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixed_q <= '0;
      for (int k = 0; k < LIMITS; k++) begin
        step_cost_q[k] <= '0;
      end
      for (int p = 0; p < PAGE_STEPS; p++) begin
        for (int b = 0; b < STRIPE_STEPS; b++) begin
          page_stripe_q[p][b] <= '0;
        end
      end
    end else begin
      fixed_q <= acc_t'(cost_fixed) + (stripe_cost <<< 1) + log_cost;
      step_cost_q <= step_cost;
      for (int p = 0; p < PAGE_STEPS; p++) begin
        for (int b = 0; b < STRIPE_STEPS; b++) begin
          page_stripe_q[p][b] <= (acc_t'(p) - acc_t'(PAGE_STEP_MIN)) * log_cost
              + (acc_t'(b) - acc_t'(STRIPE_STEP_MIN)) * stripe_cost;
        end
      end
    end
  end

  assign fixed_debt = fixed_q;
  assign page_stripe_cost = page_stripe_q;

  acc_t reserve_q[LIMITS];
  acc_t reserve  [LIMITS];

  for (genvar k = 0; k < LIMITS; k++) begin : g_reserve
    ppl_nrg_fast_add #(
        .W(ACC_W)
    ) u_reserve (
        .a(fixed_q),
        .b(step_cost_q[k]),
        .carry_in(1'b0),
        .sum(reserve[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LIMITS; k++) begin
        reserve_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < LIMITS; k++) begin
        reserve_q[k] <= reserve[k];
      end
    end
  end

  // estimate times headroom, each limb by the two bytes of the headroom, and the health test bound
  localparam int unsigned BYTE_W = LIMB_W / 2;
  localparam int unsigned HALF_PP_W = LIMB_W + BYTE_W;

  logic [ESTIMATE_LIMBS-1:0][LIMB_W-1:0] estimate_limb;
  logic [ESTIMATE_LIMBS-1:0][HALF_PP_W-1:0] headroom_low;
  logic [ESTIMATE_LIMBS-1:0][HALF_PP_W-1:0] headroom_high;
  logic [ESTIMATE_LIMBS-1:0][PP_W-1:0] headroom_product;
  logic [ESTIMATE_LIMBS-1:0][HALF_PP_W-1:0] headroom_low_q;
  logic [ESTIMATE_LIMBS-1:0][HALF_PP_W-1:0] headroom_high_q;
  logic [MARGIN_W-1:0] margin_energy;
  logic [ENERGY_W-1:0] test_bound0_q;
  logic active0_q;

  assign estimate_limb = estimate;

  for (genvar i = 0; i < ESTIMATE_LIMBS; i++) begin : g_headroom
    ppl_nrg_multiply #(
        .A_W(LIMB_W),
        .B_W(BYTE_W)
    ) u_low (
        .a(estimate_limb[i]),
        .b(headroom[BYTE_W-1:0]),
        .product(headroom_low[i])
    );

    ppl_nrg_multiply #(
        .A_W(LIMB_W),
        .B_W(BYTE_W)
    ) u_high (
        .a(estimate_limb[i]),
        .b(headroom[LIMB_W-1:BYTE_W]),
        .product(headroom_high[i])
    );

    ppl_nrg_fast_add #(
        .W(PP_W)
    ) u_product (
        .a(PP_W'(headroom_low_q[i])),
        .b(PP_W'(headroom_high_q[i]) << BYTE_W),
        .carry_in(1'b0),
        .sum(headroom_product[i])
    );
  end

  assign margin_energy = {ht_margin, {(CEILING_UNIT_SHIFT) {1'b0}}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headroom_low_q <= '0;
      headroom_high_q <= '0;
      test_bound0_q <= '0;
      active0_q <= 1'b0;
    end else begin
      headroom_low_q <= headroom_low;
      headroom_high_q <= headroom_high;
      test_bound0_q <= (low_energy > ENERGY_W'(margin_energy))
          ? low_energy - ENERGY_W'(margin_energy) : '0;
      active0_q <= ht_active;
    end
  end

  logic [ESTIMATE_LIMBS-1:0][PP_W-1:0] headroom_product_q;
  logic [ENERGY_W-1:0] test_bound_q;
  logic active1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headroom_product_q <= '0;
      test_bound_q <= '0;
      active1_q <= 1'b0;
    end else begin
      headroom_product_q <= headroom_product;
      test_bound_q <= test_bound0_q;
      active1_q <= active0_q;
    end
  end

  // floor(estimate * headroom / 2^16), to which the lowest product adds no carry
  logic [ENERGY_W-1:0] headroom_sum;
  logic [ENERGY_W-1:0] headroom_ceiling_q;
  logic [ENERGY_W-1:0] test_bound2_q;
  logic active2_q;

  ppl_nrg_fast_add #(
      .W(ENERGY_W)
  ) u_headroom_sum (
      .a({headroom_product_q[2], headroom_product_q[0][PP_W-1:LIMB_W]}),
      .b(ENERGY_W'(headroom_product_q[1])),
      .carry_in(1'b0),
      .sum(headroom_sum)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headroom_ceiling_q <= '0;
      test_bound2_q <= '0;
      active2_q <= 1'b0;
    end else begin
      headroom_ceiling_q <= headroom_sum;
      test_bound2_q <= test_bound_q;
      active2_q <= active1_q;
    end
  end

  // the smaller bound while a health test runs
  logic [ENERGY_W-1:0] ceiling3_q;
  logic lowered3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ceiling3_q <= '0;
      lowered3_q <= 1'b0;
    end else begin
      ceiling3_q <= (active2_q && test_bound2_q < headroom_ceiling_q)
          ? test_bound2_q : headroom_ceiling_q;
      lowered3_q <= active2_q;
    end
  end

  // one limit per step cost, and the ceiling they came from
  // after reset nothing fits until the cost constants have passed their three stages
  localparam acc_t LIMIT_NONE = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam int unsigned CONSTANT_STAGES = 3;

  acc_t limit_q[LIMITS];
  logic [ENERGY_W-1:0] ceiling_q;
  logic lowered_q;
  logic [CONSTANT_STAGES-1:0] settled_q;
  acc_t ceiling_units;

  assign ceiling_units = acc_t'(ceiling3_q[ENERGY_W-1:CEILING_UNIT_SHIFT]);

  acc_t limit_room[LIMITS];
  acc_t limit_d[LIMITS];

  for (genvar k = 0; k < LIMITS; k++) begin : g_limit
    ppl_nrg_fast_add #(
        .W(ACC_W)
    ) u_limit (
        .a(ceiling_units),
        .b(~reserve_q[k]),
        .carry_in(1'b1),
        .sum(limit_room[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LIMITS; k++) begin
        limit_q[k] <= LIMIT_NONE;
      end
      ceiling_q <= '0;
      lowered_q <= 1'b0;
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[CONSTANT_STAGES-2:0], 1'b1};
      for (int k = 0; k < LIMITS; k++) begin
        limit_q[k] <= limit_d[k];
      end
      ceiling_q <= ceiling3_q;
      lowered_q <= lowered3_q;
    end
  end

  for (genvar k = 0; k < LIMITS; k++) begin : g_limit_d
    assign limit_d[k] = settled_q[CONSTANT_STAGES-1] ? limit_room[k] : LIMIT_NONE;
  end

  assign limit = limit_q;
  assign limit_next = limit_d;
  assign ceiling = ceiling_q;
  assign ceiling_lowered = lowered_q;

  a_ceiling_below_estimate :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      estimate
  ) && $past(
      $stable(estimate), 1
  ) && $past(
      $stable(estimate), 2
  ) && $past(
      $stable(estimate), 3
  ) && $past(
      $stable(estimate), 4
  ) |-> ceiling_q <= estimate);
  a_reserve_positive :
  assert property (@(posedge clk) disable iff (!rst_n) reserve_q[LIM_ZERO] >= 0);

endmodule
