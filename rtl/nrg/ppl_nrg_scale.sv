module ppl_nrg_scale
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [Q32_W-1:0] cap,
    input logic [Q32_W-1:0] adc_lsb,
    output logic [SCALE_W-1:0] scale
);

  localparam int unsigned CAP_LIMBS = Q32_W / LIMB_W;
  localparam int unsigned PP_W = 2 * LIMB_W;

  // lsb partial products
  logic [LIMB_W-1:0] lsb_low;
  logic [LIMB_W-1:0] lsb_high;
  logic [  PP_W-1:0] square_ll_q;
  logic [  PP_W-1:0] square_lh_q;
  logic [  PP_W-1:0] square_hl_q;
  logic [  PP_W-1:0] square_hh_q;
  logic [ Q32_W-1:0] cap1_q;

  logic [  PP_W-1:0] square_ll;
  logic [  PP_W-1:0] square_lh;
  logic [  PP_W-1:0] square_hh;

  assign lsb_low  = adc_lsb[LIMB_W-1:0];
  assign lsb_high = adc_lsb[Q32_W-1:LIMB_W];

  ppl_nrg_multiply #(
      .A_W(LIMB_W),
      .B_W(LIMB_W)
  ) u_square_ll (
      .a(lsb_low),
      .b(lsb_low),
      .product(square_ll)
  );

  ppl_nrg_multiply #(
      .A_W(LIMB_W),
      .B_W(LIMB_W)
  ) u_square_lh (
      .a(lsb_low),
      .b(lsb_high),
      .product(square_lh)
  );

  ppl_nrg_multiply #(
      .A_W(LIMB_W),
      .B_W(LIMB_W)
  ) u_square_hh (
      .a(lsb_high),
      .b(lsb_high),
      .product(square_hh)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_ll_q <= '0;
      square_lh_q <= '0;
      square_hl_q <= '0;
      square_hh_q <= '0;
      cap1_q <= '0;
    end else begin
      square_ll_q <= square_ll;
      square_lh_q <= square_lh;
      square_hl_q <= square_lh;
      square_hh_q <= square_hh;
      cap1_q <= cap;
    end
  end

  // lsb squared
  logic [LSB_SQUARE_W-1:0] lsb_square_q;
  logic [Q32_W-1:0] cap2_q;

  logic [LSB_SQUARE_W-1:0] lsb_square;

  ppl_nrg_fast_sum #(
      .W(LSB_SQUARE_W),
      .N(3)
  ) u_lsb_square (
      .term({
        {square_hh_q, square_ll_q},
        {{(LIMB_W) {1'b0}}, square_lh_q, {(LIMB_W) {1'b0}}},
        {{(LIMB_W) {1'b0}}, square_hl_q, {(LIMB_W) {1'b0}}}
      }),
      .sum(lsb_square)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lsb_square_q <= '0;
      cap2_q <= '0;
    end else begin
      lsb_square_q <= lsb_square;
      cap2_q <= cap1_q;
    end
  end

  // cap times lsb squared, in rows without overlap
  logic [CAP_LIMBS-1:0][LIMB_W-1:0] cap_limb;
  logic [3:0][LIMB_W-1:0] square_limb;
  logic [CAP_LIMBS-1:0][LSB_SQUARE_W-1:0] row_even_q;
  logic [CAP_LIMBS-1:0][LSB_SQUARE_W-1:0] row_odd_q;

  assign cap_limb = cap2_q;
  assign square_limb = lsb_square_q;

  for (genvar i = 0; i < CAP_LIMBS; i++) begin : g_row
    logic [3:0][PP_W-1:0] limb_products;

    for (genvar j = 0; j < 4; j++) begin : g_limb
      ppl_nrg_multiply #(
          .A_W(LIMB_W),
          .B_W(LIMB_W)
      ) u_product (
          .a(cap_limb[i]),
          .b(square_limb[j]),
          .product(limb_products[j])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_even_q[i] <= '0;
        row_odd_q[i]  <= '0;
      end else begin
        row_even_q[i] <= {limb_products[2], limb_products[0]};
        row_odd_q[i]  <= {limb_products[3], limb_products[1]};
      end
    end
  end

  // sum of the rows
  logic [SCALE_W-1:0] scale_q;

  logic [SCALE_W-1:0] scale_sum;

  ppl_nrg_fast_sum #(
      .W(SCALE_W),
      .N(4)
  ) u_scale_sum (
      .term({
        SCALE_W'(row_even_q[0]),
        SCALE_W'(row_odd_q[0]) << LIMB_W,
        SCALE_W'(row_even_q[1]) << LIMB_W,
        SCALE_W'(row_odd_q[1]) << (2 * LIMB_W)
      }),
      .sum(scale_sum)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_q <= '0;
    end else begin
      scale_q <= scale_sum;
    end
  end

  assign scale = scale_q;

  // scale follows the registers after four cycles
`ifndef SYNTHESIS
  logic [3:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[2:0], 1'b1};
    end
  end

  a_scale_exact :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q[3] |-> scale_q == SCALE_W'($past(
      cap, 4
  )) * SCALE_W'($past(
      adc_lsb, 4
  )) * SCALE_W'($past(
      adc_lsb, 4
  )));
`endif

endmodule
