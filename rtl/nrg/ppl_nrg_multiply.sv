module ppl_nrg_multiply #(
    parameter  int unsigned A_W = 16,
    parameter  int unsigned B_W = 16,
    localparam int unsigned P_W = A_W + B_W
) (
    input  logic [A_W-1:0] a,
    input  logic [B_W-1:0] b,
    output logic [P_W-1:0] product
);

  // one shifted row of a for each bit of b
  logic [B_W-1:0][P_W-1:0] partial;

  for (genvar i = 0; i < B_W; i++) begin : g_row
    assign partial[i] = b[i] ? (P_W'(a) << i) : '0;
  end

  ppl_nrg_fast_sum #(
      .W(P_W),
      .N(B_W)
  ) u_sum (
      .term(partial),
      .sum (product)
  );

endmodule
