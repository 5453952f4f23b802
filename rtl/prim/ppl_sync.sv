module ppl_sync #(
    parameter int unsigned STAGES = 2,
    parameter bit RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic sync_in,
    output logic sync_out
);

  if (STAGES < 2) begin : g_stages_check
    $error("ppl_sync needs at least two stages");
  end

  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], sync_in};
    end
  end

  assign sync_out = stage_q[STAGES-1];

  // cycles since reset, for the latency check
  logic [STAGES-1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[STAGES-2:0], 1'b1};
    end
  end

  // verilog_format: off
  a_reset_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      !settled_q[STAGES-1] |-> sync_out == RESET_VALUE);
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q[STAGES-1] |-> sync_out == $past(sync_in, STAGES));
  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sync_out));
  // verilog_format: on

endmodule
