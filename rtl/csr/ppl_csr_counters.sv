module ppl_csr_counters
  import ppl_csr_pkg::*;
#(
    parameter int unsigned COUNT = COUNTERS
) (
    input logic clk,
    input logic rst_n,
    input logic [COUNT-1:0][INCREMENT_W-1:0] increment,
    output logic [COUNT-1:0][COUNTER_W-1:0] count
);

  function automatic logic [COUNT-1:0][COUNTER_W-1:0] advance(
      logic [COUNT-1:0][COUNTER_W-1:0] value, logic [COUNT-1:0][INCREMENT_W-1:0] step);
    logic [COUNT-1:0][COUNTER_W-1:0] result;
    for (int unsigned c = 0; c < COUNT; c++) begin
      result[c] = value[c] + COUNTER_W'(step[c]);
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= advance(count, increment);
    end
  end

  // verilog_format: off
  a_increment_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(increment));
  a_counts_follow_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> count == advance($past(count), $past(increment)));
  // verilog_format: on

endmodule
