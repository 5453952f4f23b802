interface ppl_sys_if (
    input logic clk
);
  logic   rst_n;
  longint cycle;

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end
endinterface
