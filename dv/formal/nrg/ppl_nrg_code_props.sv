module ppl_nrg_code_props
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SCALE_W-1:0] scale,
    input logic rows_zero
);

  // The code register loads on every cycle out of reset, so only the squares made in the first
  // cycle after reset come from its reset value.
  logic code_loaded_q;
  logic reset_squares_q;
  logic reset_rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_loaded_q <= 1'b0;
      reset_squares_q <= 1'b0;
      reset_rows_q <= 1'b0;
    end else begin
      code_loaded_q <= 1'b1;
      reset_squares_q <= !code_loaded_q;
      reset_rows_q <= reset_squares_q;
    end
  end

  // those squares meet a scale that is still zero, and the rows made from them are zero, so the
  // reset value reaches no output
  a_code_reset_scale :
  assert property (@(posedge clk) disable iff (!rst_n) !reset_squares_q || scale == '0);
  a_code_reset_rows :
  assert property (@(posedge clk) disable iff (!rst_n) !reset_rows_q || rows_zero);

`ifndef FORMAL
  a_code_reset_scale_seq :
  assert property (@(posedge clk) disable iff (!rst_n) reset_squares_q |-> scale == '0);
  a_code_reset_rows_seq :
  assert property (@(posedge clk) disable iff (!rst_n) reset_squares_q |=> rows_zero);
`endif

endmodule
