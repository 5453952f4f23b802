module ppl_gc_mul #(
    parameter  int unsigned A_W = 32,
    parameter  int unsigned B_W = 22,
    localparam int unsigned P_W = A_W + B_W
) (
    input logic clk,
    input logic rst_n,
    input logic [A_W-1:0] a,
    input logic [B_W-1:0] b,
    output logic [P_W-1:0] product
);

  // operands split into equal limbs of at most 16 bits
  localparam int unsigned LIMB_MAX = 16;
  localparam int unsigned A_LIMBS = (A_W + LIMB_MAX - 1) / LIMB_MAX;
  localparam int unsigned B_LIMBS = (B_W + LIMB_MAX - 1) / LIMB_MAX;
  localparam int unsigned A_LIMB_W = (A_W + A_LIMBS - 1) / A_LIMBS;
  localparam int unsigned B_LIMB_W = (B_W + B_LIMBS - 1) / B_LIMBS;
  localparam int unsigned A_PAD_W = A_LIMBS * A_LIMB_W;
  localparam int unsigned B_PAD_W = B_LIMBS * B_LIMB_W;
  localparam int unsigned PARTIAL_W = A_LIMB_W + B_LIMB_W;
  localparam int unsigned SUM_W = A_PAD_W + B_PAD_W;
  localparam int unsigned LOW_W = SUM_W / 2;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned CARRY_W = $clog2(A_LIMBS * B_LIMBS) + 1;

  logic [A_PAD_W-1:0] a_pad;
  logic [B_PAD_W-1:0] b_pad;
  logic [PARTIAL_W-1:0] partial_q[B_LIMBS][A_LIMBS];
  logic [SUM_W-1:0] shifted;
  logic [LOW_W+CARRY_W-1:0] low_d;
  logic [HIGH_W-1:0] high_d;
  logic [LOW_W+CARRY_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  // the limbs are padded, so the top bits of the sum are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [P_W-1:0] product_q;

  always_comb begin
    a_pad = '0;
    a_pad[A_W-1:0] = a;
    b_pad = '0;
    b_pad[B_W-1:0] = b;
  end

  // stage 1: limb products
  always_ff @(posedge clk) begin
    for (int j = 0; j < B_LIMBS; j++) begin
      for (int i = 0; i < A_LIMBS; i++) begin
        partial_q[j][i] <= PARTIAL_W'(a_pad[i*A_LIMB_W+:A_LIMB_W]) *
            PARTIAL_W'(b_pad[j*B_LIMB_W+:B_LIMB_W]);
      end
    end
  end

  // stage 2: the two halves of the sum apart, the low one with its carries
  always_comb begin
    low_d   = '0;
    high_d  = '0;
    shifted = '0;
    for (int j = 0; j < B_LIMBS; j++) begin
      for (int i = 0; i < A_LIMBS; i++) begin
        shifted = SUM_W'(partial_q[j][i]) << (i * A_LIMB_W + j * B_LIMB_W);
        low_d   = low_d + (LOW_W + CARRY_W)'(shifted[LOW_W-1:0]);
        high_d  = high_d + shifted[SUM_W-1:LOW_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    low_q  <= low_d;
    high_q <= high_d;
  end

  // stage 3: the low carries into the high half
  assign sum = {high_q + HIGH_W'(low_q[LOW_W+CARRY_W-1:LOW_W]), low_q[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    product_q <= sum[P_W-1:0];
  end

  assign product = product_q;

  // verilog_format: off
  a_product :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n, 3) && !$isunknown({$past(a, 3), $past(b, 3)}) |->
      product == P_W'($past(a, 3)) * P_W'($past(b, 3)));
  // verilog_format: on

endmodule
