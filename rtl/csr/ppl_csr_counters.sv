module ppl_csr_counters
  import ppl_csr_pkg::*;
#(
    parameter int unsigned COUNT = COUNTERS
) (
    input logic clk,
    input logic rst_n,
    input logic [COUNT-1:0][INCREMENT_W-1:0] increment,
    input logic load_valid,
    input logic [COUNTER_INDEX_W-1:0] load_index,
    input logic [COUNTER_W-1:0] load_value,
    output logic [COUNT-1:0][COUNTER_W-1:0] count
);

  // a loaded counter takes the written value plus the events of the same edge
  function automatic logic [COUNT-1:0][COUNTER_W-1:0] advance(
      logic [COUNT-1:0][COUNTER_W-1:0] value, logic [COUNT-1:0][INCREMENT_W-1:0] step, logic load,
      logic [COUNTER_INDEX_W-1:0] index, logic [COUNTER_W-1:0] loaded);
    logic [COUNT-1:0][COUNTER_W-1:0] result;
    for (int unsigned c = 0; c < COUNT; c++) begin
      result[c] = ((load && index == COUNTER_INDEX_W'(c)) ? loaded : value[c]) + COUNTER_W'(step[c]);
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= advance(count, increment, load_valid, load_index, load_value);
    end
  end

  // verilog_format: off
  a_increment_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(increment));
  a_load_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(load_valid) && (!load_valid || !$isunknown({load_index, load_value})));
  a_load_index :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> 32'(load_index) < COUNT);
  a_counts_follow_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> count == advance($past(count), $past(increment), $past(load_valid),
      $past(load_index), $past(load_value)));
  // verilog_format: on

endmodule
