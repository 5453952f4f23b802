module ppl_jrnl_counter #(
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned HALF_W = WIDTH / 2
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic [WIDTH-1:0] load_value,
    input logic increment,
    output logic [WIDTH-1:0] value,
    output logic [WIDTH-1:0] value_next
);

  // The upper half takes a precomputed successor when the lower half wraps, so the carry never
  // crosses the full width in one cycle.
  logic [HALF_W-1:0] low_q;
  logic [HALF_W-1:0] high_q;
  logic [HALF_W-1:0] high_plus_q;
  logic [HALF_W-1:0] low_next;
  logic [HALF_W-1:0] high_next;
  logic wrap;

  assign wrap = increment && (low_q == '1);
  assign low_next = increment ? low_q + 1'b1 : low_q;
  assign high_next = wrap ? high_plus_q : high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= '0;
      high_q <= '0;
      high_plus_q <= {{(HALF_W - 1) {1'b0}}, 1'b1};
    end else if (load) begin
      low_q <= load_value[HALF_W-1:0];
      high_q <= load_value[WIDTH-1:HALF_W];
      high_plus_q <= load_value[WIDTH-1:HALF_W] + 1'b1;
    end else begin
      low_q  <= low_next;
      high_q <= high_next;
      if (wrap) begin
        high_plus_q <= high_plus_q + 1'b1;
      end
    end
  end

  assign value = {high_q, low_q};
  assign value_next = {high_next, low_next};

  a_successor :
  assert property (@(posedge clk) disable iff (!rst_n) high_plus_q == high_q + 1'b1);

endmodule
