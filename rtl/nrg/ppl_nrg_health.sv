module ppl_nrg_health
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ht_start,
    input logic dump_active,
    input logic pf_latched,

    input logic adc_valid,
    input logic [CODE_W-1:0] adc_code,

    input logic [CODE_W-1:0] thresh_high,
    input logic [CODE_W-1:0] thresh_low,
    input logic [31:0] load_current,
    input logic [COST_W-1:0] margin,
    input logic [31:0] timeout,
    input logic [Q32_W-1:0] adc_lsb,

    input logic [ENERGY_W-1:0] estimate,
    input logic [ENERGY_W-1:0] debt,
    input logic [ENERGY_W-1:0] ceiling,
    input logic ceiling_lowered,

    output logic active,
    output logic holdup_load_en,
    output nrg_ht_status_t status,
    output logic [Q32_W-1:0] cap_measured,
    output logic [31:0] cycles,
    output logic done_event,
    output logic cap_write
);

  localparam int unsigned TIME_W = 32;
  localparam int unsigned NUMERATOR_W = 2 * TIME_W;
  localparam int unsigned DENOMINATOR_W = CODE_W + Q32_W;
  localparam int unsigned QUOTIENT_W = Q32_W;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned FRACTION_SHIFT = 16;

  typedef enum logic [1:0] {
    CALC_MULTIPLY = 2'd0,
    CALC_CHECK = 2'd1,
    CALC_DIVIDE = 2'd2,
    CALC_LOAD = 2'd3
  } calc_e;

  nrg_ht_phase_e phase_q;
  nrg_ht_phase_e phase_next;
  nrg_ht_reason_e reason_q;
  nrg_ht_reason_e abort_reason;
  logic done_q;
  logic aborted_q;
  logic load_q;
  logic [TIME_W-1:0] timer_q;
  logic [1:0] settle_q;
  logic first_sample_q;
  logic [TIME_W-1:0] elapsed_q;
  logic [TIME_W-1:0] gap_q;
  logic [TIME_W-1:0] longest_gap_q;
  logic [TIME_W-1:0] cycles_q;
  logic timed_q;
  logic [Q32_W-1:0] cap_measured_q;
  logic done_event_q;
  logic cap_write_q;

  // divider state
  calc_e calc_q;
  logic [COUNT_W-1:0] calc_count_q;
  logic [NUMERATOR_W-1:0] product_q;
  logic [NUMERATOR_W-1:0] multiplicand_q;
  logic [TIME_W-1:0] multiplier_q;
  logic [DENOMINATOR_W-1:0] divisor_q;
  logic [DENOMINATOR_W-1:0] divisor_addend_q;
  logic [CODE_W-1:0] divisor_multiplier_q;
  logic [DENOMINATOR_W-1:0] remainder_q;
  logic [TIME_W-1:0] dividend_low_q;
  logic [QUOTIENT_W-2:0] quotient_q;

  // abort conditions, the lowest reason number first
  logic busy;
  logic load_phase;
  logic [ENERGY_W:0] margin_debt;
  logic sample_high;
  logic sample_low;

  assign busy = phase_q != HT_IDLE;
  assign load_phase = phase_q == HT_LOAD_ON || phase_q == HT_TIMING;
  assign margin_debt = (ENERGY_W + 1)'(debt) + (ENERGY_W + 1)'({margin, {(CEILING_UNIT_SHIFT) {1'b0}}});

  // the sample compares as signs of threshold less code, since the code arrives late from its port
  logic [CODE_W:0] high_difference;
  logic [CODE_W:0] low_difference;

  ppl_nrg_fast_add #(
      .W(CODE_W + 1)
  ) u_high_compare (
      .a((CODE_W + 1)'(thresh_high)),
      .b(~(CODE_W + 1)'(adc_code)),
      .carry_in(1'b1),
      .sum(high_difference)
  );

  ppl_nrg_fast_add #(
      .W(CODE_W + 1)
  ) u_low_compare (
      .a((CODE_W + 1)'(thresh_low)),
      .b(~(CODE_W + 1)'(adc_code)),
      .carry_in(1'b1),
      .sum(low_difference)
  );

  assign sample_high = adc_valid && !high_difference[CODE_W];
  assign sample_low  = adc_valid && !low_difference[CODE_W];

  // The margin sum and its compare take a register stage each, so the abort follows a fall below
  // the margin two cycles later.
  logic [ENERGY_W:0] margin_debt_q;
  logic margin_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_debt_q <= '0;
      margin_low_q  <= 1'b0;
    end else begin
      margin_debt_q <= margin_debt;
      margin_low_q  <= (ENERGY_W + 1)'(estimate) < margin_debt_q;
    end
  end

  always_comb begin
    abort_reason = HT_REASON_NONE;
    if (busy && (dump_active || pf_latched)) begin
      abort_reason = HT_REASON_DUMP;
    end else if (load_phase && margin_low_q) begin
      abort_reason = HT_REASON_MARGIN;
    end else if (busy && timer_q >= timeout) begin
      abort_reason = HT_REASON_TIMEOUT;
    end else if (phase_q == HT_LOAD_ON && first_sample_q && sample_high) begin
      abort_reason = HT_REASON_HIGH_START;
    end
  end

  // Timed interval less the longest gap between samples, the last gap included. The last sample
  // has already moved both into their registers, so the difference is taken in the cycle after it.
  logic [TIME_W-1:0] timed_interval;
  logic [TIME_W-1:0] sample_gap;
  logic [TIME_W-1:0] longest_gap;
  logic [  TIME_W:0] gap_difference;
  logic [TIME_W-1:0] elapsed_next;

  assign sample_gap = (gap_q == '1) ? gap_q : gap_q + 1'b1;

  // gap + 1 > longest is gap >= longest, which leaves the increment out of the compare; at a
  // saturated gap both choices give the same value
  ppl_nrg_fast_add #(
      .W(TIME_W + 1)
  ) u_gap_compare (
      .a((TIME_W + 1)'(gap_q)),
      .b(~(TIME_W + 1)'(longest_gap_q)),
      .carry_in(1'b1),
      .sum(gap_difference)
  );

  assign longest_gap = gap_difference[TIME_W] ? longest_gap_q : sample_gap;
  assign elapsed_next = (elapsed_q == '1) ? elapsed_q : elapsed_q + 1'b1;
  assign timed_interval = timed_q ? elapsed_q - longest_gap_q : '0;

  logic calc_finish;

  always_comb begin
    phase_next = phase_q;
    if (abort_reason != HT_REASON_NONE) begin
      phase_next = HT_IDLE;
    end else begin
      case (phase_q)
        HT_IDLE: begin
          if (ht_start) begin
            phase_next = HT_WAIT_DEBT;
          end
        end
        HT_WAIT_DEBT: begin
          if (settle_q == 2'(SETTLE_CYCLES) && debt <= ceiling) begin
            phase_next = HT_LOAD_ON;
          end
        end
        HT_LOAD_ON: begin
          if (sample_low) begin
            phase_next = HT_DIVIDE;
          end else if (sample_high) begin
            phase_next = HT_TIMING;
          end
        end
        HT_TIMING: begin
          if (sample_low) begin
            phase_next = HT_DIVIDE;
          end
        end
        HT_DIVIDE: begin
          if (calc_finish) begin
            phase_next = HT_IDLE;
          end
        end
        default: begin
          phase_next = HT_IDLE;
        end
      endcase
    end
  end

  // test control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= HT_IDLE;
      reason_q <= HT_REASON_NONE;
      done_q <= 1'b0;
      aborted_q <= 1'b0;
      load_q <= 1'b0;
      timer_q <= '0;
      settle_q <= '0;
      first_sample_q <= 1'b0;
      elapsed_q <= '0;
      gap_q <= '0;
      longest_gap_q <= '0;
      cycles_q <= '0;
      timed_q <= 1'b0;
      done_event_q <= 1'b0;
    end else begin
      phase_q <= phase_next;
      load_q <= phase_next == HT_LOAD_ON || phase_next == HT_TIMING;
      done_event_q <= busy && phase_next == HT_IDLE;
      timer_q <= (timer_q == '1) ? timer_q : timer_q + 1'b1;

      if (abort_reason != HT_REASON_NONE) begin
        aborted_q <= 1'b1;
        reason_q  <= abort_reason;
      end

      case (phase_q)
        HT_IDLE: begin
          if (ht_start) begin
            done_q <= 1'b0;
            aborted_q <= 1'b0;
            reason_q <= HT_REASON_NONE;
            timer_q <= '0;
            settle_q <= '0;
          end
        end
        HT_WAIT_DEBT: begin
          if (ceiling_lowered && settle_q != 2'(SETTLE_CYCLES)) begin
            settle_q <= settle_q + 1'b1;
          end
          first_sample_q <= 1'b1;
        end
        HT_LOAD_ON: begin
          if (adc_valid) begin
            first_sample_q <= 1'b0;
          end
          elapsed_q <= '0;
          gap_q <= '0;
          longest_gap_q <= '0;
          timed_q <= 1'b0;
        end
        HT_TIMING: begin
          elapsed_q <= elapsed_next;
          if (adc_valid) begin
            gap_q <= '0;
            longest_gap_q <= longest_gap;
          end else begin
            gap_q <= sample_gap;
          end
          timed_q <= 1'b1;
        end
        HT_DIVIDE: begin
          if (calc_q == CALC_LOAD) begin
            cycles_q <= timed_interval;
          end
          if (calc_finish && abort_reason == HT_REASON_NONE) begin
            done_q <= 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // capacitance by shift and add, an overflow check and a restoring division
  // a kept or reduced remainder is below the divisor, so the top bits of both words are zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DENOMINATOR_W:0] remainder_shifted;
  logic [DENOMINATOR_W+1:0] remainder_difference;
  /* verilator lint_on UNUSEDSIGNAL */
  logic remainder_fits;
  logic overflow;
  logic calc_start;

  assign calc_start = phase_q != HT_DIVIDE && phase_next == HT_DIVIDE;

  // shift-and-add steps of the product and the divisor
  logic [  NUMERATOR_W-1:0] product_sum;
  logic [DENOMINATOR_W-1:0] divisor_sum;

  ppl_nrg_fast_add #(
      .W(NUMERATOR_W)
  ) u_product_add (
      .a(product_q),
      .b(multiplicand_q),
      .carry_in(1'b0),
      .sum(product_sum)
  );

  ppl_nrg_fast_add #(
      .W(DENOMINATOR_W)
  ) u_divisor_add (
      .a(divisor_q),
      .b(divisor_addend_q),
      .carry_in(1'b0),
      .sum(divisor_sum)
  );
  assign remainder_shifted = {remainder_q, dividend_low_q[TIME_W-1]};

  // The difference of each step is taken a step ahead for both outcomes of the step before, so
  // its borrow comes from a register and picks the quotient bit, the remainder and the next
  // difference, where one subtraction in the step left a carry tree and a wide choice in a loop.
  logic [DENOMINATOR_W+1:0] difference_q;
  logic [DENOMINATOR_W+1:0] fit_difference;
  logic [DENOMINATOR_W+1:0] keep_difference;
  logic [DENOMINATOR_W+1:0] first_difference;
  logic next_bit;

  assign next_bit = dividend_low_q[TIME_W-2];

  ppl_nrg_fast_add #(
      .W(DENOMINATOR_W + 2)
  ) u_fit_sub (
      .a((DENOMINATOR_W + 2)'({difference_q[DENOMINATOR_W-1:0], next_bit})),
      .b(~(DENOMINATOR_W + 2)'(divisor_q)),
      .carry_in(1'b1),
      .sum(fit_difference)
  );

  ppl_nrg_fast_add #(
      .W(DENOMINATOR_W + 2)
  ) u_keep_sub (
      .a((DENOMINATOR_W + 2)'({remainder_shifted[DENOMINATOR_W-1:0], next_bit})),
      .b(~(DENOMINATOR_W + 2)'(divisor_q)),
      .carry_in(1'b1),
      .sum(keep_difference)
  );

  ppl_nrg_fast_add #(
      .W(DENOMINATOR_W + 2)
  ) u_first_sub (
      .a((DENOMINATOR_W + 2)'({
        DENOMINATOR_W'(product_q >> FRACTION_SHIFT), product_q[FRACTION_SHIFT-1]
      })),
      .b(~(DENOMINATOR_W + 2)'(divisor_q)),
      .carry_in(1'b1),
      .sum(first_difference)
  );

  assign remainder_difference = difference_q;
  assign remainder_fits = !difference_q[DENOMINATOR_W+1];

  // product >= divisor << 16 compares as product >> 16 >= divisor
  localparam int unsigned OVERFLOW_W = NUMERATOR_W - FRACTION_SHIFT + 1;

  logic [OVERFLOW_W-1:0] overflow_difference;

  ppl_nrg_fast_add #(
      .W(OVERFLOW_W)
  ) u_overflow_compare (
      .a(OVERFLOW_W'(product_q >> FRACTION_SHIFT)),
      .b(~OVERFLOW_W'(divisor_q)),
      .carry_in(1'b1),
      .sum(overflow_difference)
  );

  assign overflow = !overflow_difference[OVERFLOW_W-1];
  assign calc_finish = phase_q == HT_DIVIDE && ((calc_q == CALC_DIVIDE && calc_count_q == COUNT_W'(QUOTIENT_W - 1))
      || (calc_q == CALC_CHECK && (divisor_q == '0 || overflow)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calc_q <= CALC_MULTIPLY;
      calc_count_q <= '0;
      product_q <= '0;
      multiplicand_q <= '0;
      multiplier_q <= '0;
      divisor_q <= '0;
      divisor_addend_q <= '0;
      divisor_multiplier_q <= '0;
      remainder_q <= '0;
      difference_q <= '0;
      dividend_low_q <= '0;
      quotient_q <= '0;
    end else if (calc_start) begin
      calc_q <= CALC_LOAD;
      calc_count_q <= '0;
      product_q <= '0;
      multiplicand_q <= NUMERATOR_W'(load_current);
      divisor_q <= '0;
      divisor_addend_q <= DENOMINATOR_W'(adc_lsb);
      divisor_multiplier_q <= thresh_high - thresh_low;
      quotient_q <= '0;
    end else if (phase_q == HT_DIVIDE) begin
      case (calc_q)
        CALC_LOAD: begin
          multiplier_q <= timed_interval;
          calc_q <= CALC_MULTIPLY;
        end
        CALC_MULTIPLY: begin
          if (multiplier_q[0]) begin
            product_q <= product_sum;
          end
          multiplicand_q <= multiplicand_q << 1;
          multiplier_q   <= multiplier_q >> 1;
          if (divisor_multiplier_q[0]) begin
            divisor_q <= divisor_sum;
          end
          divisor_addend_q <= divisor_addend_q << 1;
          divisor_multiplier_q <= divisor_multiplier_q >> 1;
          calc_count_q <= calc_count_q + 1'b1;
          if (calc_count_q == COUNT_W'(TIME_W - 1)) begin
            calc_q <= CALC_CHECK;
          end
        end
        CALC_CHECK: begin
          calc_count_q <= '0;
          remainder_q <= DENOMINATOR_W'(product_q >> FRACTION_SHIFT);
          difference_q <= first_difference;
          dividend_low_q <= {product_q[FRACTION_SHIFT-1:0], {(FRACTION_SHIFT) {1'b0}}};
          calc_q <= CALC_DIVIDE;
        end
        default: begin
          remainder_q <= remainder_fits ? DENOMINATOR_W'(remainder_difference)
              : DENOMINATOR_W'(remainder_shifted);
          difference_q <= remainder_fits ? fit_difference : keep_difference;
          dividend_low_q <= dividend_low_q << 1;
          quotient_q <= {quotient_q[QUOTIENT_W-3:0], remainder_fits};
          calc_count_q <= calc_count_q + 1'b1;
        end
      endcase
    end
  end

  // result
  logic [QUOTIENT_W-1:0] quotient_final;

  always_comb begin
    quotient_final = {quotient_q, remainder_fits};
    if (calc_q == CALC_CHECK) begin
      quotient_final = (divisor_q == '0) ? '0 : '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_measured_q <= '0;
      cap_write_q <= 1'b0;
    end else begin
      cap_write_q <= calc_finish && abort_reason == HT_REASON_NONE;
      if (calc_finish && abort_reason == HT_REASON_NONE) begin
        cap_measured_q <= quotient_final;
      end
    end
  end

  assign active = busy;
  assign holdup_load_en = load_q;
  assign status = '{
          reason: reason_q,
          phase: phase_q,
          aborted: aborted_q,
          done: done_q,
          busy: busy
      };
  assign cap_measured = cap_measured_q;
  assign cycles = cycles_q;
  assign done_event = done_event_q;
  assign cap_write = cap_write_q;

  a_phase_legal :
  assert property (@(posedge clk) disable iff (!rst_n) phase_q inside {HT_IDLE, HT_WAIT_DEBT, HT_LOAD_ON,
      HT_TIMING, HT_DIVIDE});
  a_load_only_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      holdup_load_en |-> phase_q == HT_LOAD_ON || phase_q == HT_TIMING);
  a_load_off_after_dump :
  assert property (@(posedge clk) disable iff (!rst_n) dump_active || pf_latched |=> !holdup_load_en);
  a_start_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      ht_start && !busy |-> thresh_high > thresh_low);
  a_remainder_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_q == HT_DIVIDE && calc_q == CALC_DIVIDE |-> remainder_q < divisor_q);
  a_done_or_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) !(done_q && aborted_q));
  a_write_on_success :
  assert property (@(posedge clk) disable iff (!rst_n) cap_write |-> done_q && !busy);

endmodule
