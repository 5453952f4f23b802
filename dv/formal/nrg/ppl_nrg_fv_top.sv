module ppl_nrg_fv_top
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input nrg_regs_t regs,
    input logic adc_valid,
    input logic [ppl_pkg::ADC_W-1:0] adc_code
);

  logic [SCALE_W-1:0] scale;
  logic rows_zero;

  ppl_nrg_fv_dut u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .adc_valid(adc_valid),
      .adc_code(adc_code),
      .scale(scale),
      .rows_zero(rows_zero)
  );

  ppl_nrg_code_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .scale(scale),
      .rows_zero(rows_zero)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // the checked cycle is reached, and the pipeline later runs with a live scale and rows
  always_comb begin
    if (rst_n) begin
      cover (u_props.reset_rows_q);
      cover (scale != '0 && !rows_zero);
    end
  end

endmodule
