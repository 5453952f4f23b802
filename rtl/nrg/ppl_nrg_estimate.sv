module ppl_nrg_estimate
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic adc_valid,
    input logic [CODE_W-1:0] adc_code,
    input logic [WINDOW_W-1:0] adc_window,
    input logic [CODE_W-1:0] vmin,
    input logic [CODE_W-1:0] low_code,
    input logic [SCALE_W-1:0] scale,

    output logic [  CODE_W-1:0] adc_last,
    output logic [  CODE_W-1:0] code_used,
    output logic [ENERGY_W-1:0] estimate,
    output logic [ENERGY_W-1:0] low_energy
);

  localparam int unsigned SCALE_LIMBS = SCALE_W / LIMB_W;
  localparam int unsigned HALF_LIMBS = SCALE_LIMBS / 2;
  localparam int unsigned PP_W = 2 * LIMB_W;
  localparam int unsigned ROW_W = HALF_LIMBS * PP_W;
  localparam int unsigned LOW_W = 64;
  localparam int unsigned HIGH_W = 64;
  localparam int unsigned WIDE_W = HIGH_W + LOW_W - ENERGY_SHIFT;

  // window minimum
  logic [WINDOW_W-1:0] window_count_q;
  logic [CODE_W-1:0] window_min_q;
  logic [CODE_W-1:0] last_min_q;
  logic last_valid_q;
  logic [CODE_W-1:0] adc_last_q;
  logic [CODE_W-1:0] sample_min;
  logic window_full;

  assign sample_min  = (window_count_q == '0 || adc_code < window_min_q) ? adc_code : window_min_q;
  assign window_full = (WINDOW_W + 1)'(window_count_q) + 1'b1 >= (WINDOW_W + 1)'(adc_window);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      window_min_q <= '0;
      last_min_q <= '0;
      last_valid_q <= 1'b0;
      adc_last_q <= '0;
    end else if (adc_valid) begin
      adc_last_q <= adc_code;
      if (window_full) begin
        window_count_q <= '0;
        last_min_q <= sample_min;
        last_valid_q <= 1'b1;
      end else begin
        window_count_q <= window_count_q + 1'b1;
        window_min_q   <= sample_min;
      end
    end
  end

  always_comb begin
    code_used = '0;
    if (last_valid_q) begin
      code_used = last_min_q;
      if (window_count_q != '0 && window_min_q < last_min_q) begin
        code_used = window_min_q;
      end
    end
  end

  assign adc_last = adc_last_q;

  // the pipeline alternates between the live code and the low threshold of the health test
  logic slot_low_q;
  logic [CODE_W-1:0] code_q;
  logic tag1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_low_q <= 1'b0;
      code_q <= '0;
      tag1_q <= 1'b0;
    end else begin
      slot_low_q <= !slot_low_q;
      code_q <= slot_low_q ? low_code : code_used;
      tag1_q <= slot_low_q;
    end
  end

  // VMIN comes straight from the register file, so it is registered here next to the code. Its
  // path to the estimate is still shorter than that of CAP and ADC_LSB through the scale.
  logic [CODE_W-1:0] vmin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vmin_q <= '0;
    end else begin
      vmin_q <= vmin;
    end
  end

  // difference of squares
  logic [SQUARES_W-1:0] squares_q;
  logic tag2_q;
  logic [CODE_W:0] code_minus;
  logic [CODE_W:0] code_plus;

  // the difference of squares always fits SQUARES_W, so the top two product bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*CODE_W+1:0] squares;
  /* verilator lint_on UNUSEDSIGNAL */

  assign code_minus = (CODE_W + 1)'(code_q) - (CODE_W + 1)'(vmin_q);
  assign code_plus  = (CODE_W + 1)'(code_q) + (CODE_W + 1)'(vmin_q);

  ppl_nrg_multiply #(
      .A_W(CODE_W + 1),
      .B_W(CODE_W + 1)
  ) u_squares (
      .a(code_minus),
      .b(code_plus),
      .product(squares)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      squares_q <= '0;
      tag2_q <= 1'b0;
    end else begin
      squares_q <= (code_q > vmin_q) ? SQUARES_W'(squares) : '0;
      tag2_q <= tag1_q;
    end
  end

  // partial products, grouped into four rows without overlap inside a row
  logic [SCALE_LIMBS-1:0][LIMB_W-1:0] scale_limb;
  logic [LIMB_W-1:0] squares_low;
  logic [LIMB_W-1:0] squares_high;
  logic [ROW_W-1:0] row_low_even_q;
  logic [ROW_W-1:0] row_low_odd_q;
  logic [ROW_W-1:0] row_high_even_q;
  logic [ROW_W-1:0] row_high_odd_q;
  logic [ROW_W-1:0] row_low_even;
  logic [ROW_W-1:0] row_low_odd;
  logic [ROW_W-1:0] row_high_even;
  logic [ROW_W-1:0] row_high_odd;
  logic tag3_q;

  assign scale_limb   = scale;
  assign squares_low  = squares_q[LIMB_W-1:0];
  assign squares_high = LIMB_W'(squares_q[SQUARES_W-1:LIMB_W]);

  for (genvar i = 0; i < HALF_LIMBS; i++) begin : g_product
    ppl_nrg_multiply #(
        .A_W(LIMB_W),
        .B_W(LIMB_W)
    ) u_low_even (
        .a(scale_limb[2*i]),
        .b(squares_low),
        .product(row_low_even[i*PP_W+:PP_W])
    );

    ppl_nrg_multiply #(
        .A_W(LIMB_W),
        .B_W(LIMB_W)
    ) u_low_odd (
        .a(scale_limb[2*i+1]),
        .b(squares_low),
        .product(row_low_odd[i*PP_W+:PP_W])
    );

    ppl_nrg_multiply #(
        .A_W(LIMB_W),
        .B_W(LIMB_W)
    ) u_high_even (
        .a(scale_limb[2*i]),
        .b(squares_high),
        .product(row_high_even[i*PP_W+:PP_W])
    );

    ppl_nrg_multiply #(
        .A_W(LIMB_W),
        .B_W(LIMB_W)
    ) u_high_odd (
        .a(scale_limb[2*i+1]),
        .b(squares_high),
        .product(row_high_odd[i*PP_W+:PP_W])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_low_even_q <= '0;
      row_low_odd_q <= '0;
      row_high_even_q <= '0;
      row_high_odd_q <= '0;
      tag3_q <= 1'b0;
    end else begin
      row_low_even_q <= row_low_even;
      row_low_odd_q <= row_low_odd;
      row_high_even_q <= row_high_even;
      row_high_odd_q <= row_high_odd;
      tag3_q <= tag2_q;
    end
  end

  // low 64 product bits, from rows at offsets 0, 16, 16 and 32
  // the bits below the shift matter only through the carries they make
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LOW_W+1:0] low_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LOW_W-1:ENERGY_SHIFT] low_q;
  logic [1:0] low_carry_q;
  logic [HIGH_W-1:0] high_sum_q;
  logic [HIGH_W-1:0] high_carry_q;
  logic tag4_q;

  // the four high parts of the rows, taken to two words in carry-save form here so that the last
  // stage holds one carry tree and the saturation
  logic [3:0][HIGH_W-1:0] high_term;
  logic [HIGH_W-1:0] high_partial;
  logic [HIGH_W-1:0] high_partial_carry;
  logic [HIGH_W-1:0] high_sum;
  logic [HIGH_W-1:0] high_carry;

  assign high_term[0] = HIGH_W'(row_low_even_q[ROW_W-1:LOW_W]);
  assign high_term[1] = HIGH_W'(row_low_odd_q[ROW_W-1:LOW_W-LIMB_W]);
  assign high_term[2] = HIGH_W'(row_high_even_q[ROW_W-1:LOW_W-LIMB_W]);
  assign high_term[3] = row_high_odd_q[ROW_W-1:LOW_W-2*LIMB_W];
  assign high_partial = high_term[0] ^ high_term[1] ^ high_term[2];
  assign high_partial_carry = ((high_term[0] & high_term[1]) | (high_term[0] & high_term[2])
      | (high_term[1] & high_term[2])) << 1;
  assign high_sum = high_partial ^ high_partial_carry ^ high_term[3];
  assign high_carry = ((high_partial & high_partial_carry) | (high_partial & high_term[3])
      | (high_partial_carry & high_term[3])) << 1;

  ppl_nrg_fast_sum #(
      .W(LOW_W + 2),
      .N(4)
  ) u_low_sum (
      .term({
        (LOW_W + 2)'(row_low_even_q[LOW_W-1:0]),
        (LOW_W + 2)'({row_low_odd_q[LOW_W-LIMB_W-1:0], {(LIMB_W) {1'b0}}}),
        (LOW_W + 2)'({row_high_even_q[LOW_W-LIMB_W-1:0], {(LIMB_W) {1'b0}}}),
        (LOW_W + 2)'({row_high_odd_q[LOW_W-2*LIMB_W-1:0], {(2 * LIMB_W) {1'b0}}})
      }),
      .sum(low_sum)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
      low_carry_q <= '0;
      high_sum_q <= '0;
      high_carry_q <= '0;
      tag4_q <= 1'b0;
    end else begin
      low_q <= low_sum[LOW_W-1:ENERGY_SHIFT];
      low_carry_q <= low_sum[LOW_W+1:LOW_W];
      high_sum_q <= high_sum;
      high_carry_q <= high_carry;
      tag4_q <= tag3_q;
    end
  end

  // high product bits, shift and saturate
  logic [HIGH_W-1:0] high_total;
  logic [WIDE_W-1:0] energy_wide;
  logic [ENERGY_W-1:0] energy;
  logic [ENERGY_W-1:0] estimate_q;
  logic [ENERGY_W-1:0] low_energy_q;
  logic tag5_q;

  ppl_nrg_fast_sum #(
      .W(HIGH_W),
      .N(3)
  ) u_high_sum (
      .term({high_sum_q, high_carry_q, HIGH_W'(low_carry_q)}),
      .sum (high_total)
  );

  assign energy_wide = {high_total, low_q};
  assign energy = (energy_wide[WIDE_W-1:ENERGY_W] != '0) ? '1 : energy_wide[ENERGY_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_q <= '0;
      low_energy_q <= '0;
      tag5_q <= 1'b0;
    end else begin
      if (tag4_q) begin
        low_energy_q <= energy;
      end else begin
        estimate_q <= energy;
      end
      tag5_q <= tag4_q;
    end
  end

  assign estimate   = estimate_q;
  assign low_energy = low_energy_q;

  a_live_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n) tag4_q |=> $stable(estimate_q));
  a_low_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !tag4_q |=> $stable(low_energy_q));

  // the slots alternate once the pipeline has filled, and each result lands in its own register
`ifndef SYNTHESIS
  logic [4:0] filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else begin
      filled_q <= {filled_q[3:0], 1'b1};
    end
  end

  a_slots_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      filled_q[4] |-> tag1_q != tag2_q && tag2_q != tag3_q && tag3_q != tag4_q && tag4_q != tag5_q);
`endif

  // a code and registers held for eight cycles give the exact floor
`ifndef SYNTHESIS
  localparam int unsigned EXACT_W = 128;

  logic [3:0] stable_cycles_q;
  logic [SCALE_W-1:0] scale_seen_q;
  logic [CODE_W-1:0] vmin_seen_q;
  logic [CODE_W-1:0] code_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stable_cycles_q <= '0;
      scale_seen_q <= '0;
      vmin_seen_q <= '0;
      code_seen_q <= '0;
    end else begin
      scale_seen_q <= scale;
      vmin_seen_q  <= vmin;
      code_seen_q  <= code_used;
      if (scale != scale_seen_q || vmin != vmin_seen_q || code_used != code_seen_q) begin
        stable_cycles_q <= '0;
      end else if (stable_cycles_q != '1) begin
        stable_cycles_q <= stable_cycles_q + 1'b1;
      end
    end
  end

  function automatic logic [ENERGY_W-1:0] scaled_energy(logic [SCALE_W-1:0] scale_value,
                                                        logic [CODE_W-1:0] vmin_value,
                                                        logic [CODE_W-1:0] code_value);
    logic [EXACT_W-1:0] product;
    if (code_value <= vmin_value) begin
      return '0;
    end
    product = EXACT_W'(scale_value) *
        (EXACT_W'(code_value) * EXACT_W'(code_value) - EXACT_W'(vmin_value) * EXACT_W'(vmin_value));
    product = product >> ENERGY_SHIFT;
    return (product[EXACT_W-1:ENERGY_W] != '0) ? '1 : product[ENERGY_W-1:0];
  endfunction

  logic [ENERGY_W-1:0] estimate_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_expected_q <= '0;
    end else begin
      estimate_expected_q <= scaled_energy(scale, vmin, code_used);
    end
  end

  a_estimate_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      stable_cycles_q >= 4'd8 |-> estimate_q == estimate_expected_q);
`endif

endmodule
