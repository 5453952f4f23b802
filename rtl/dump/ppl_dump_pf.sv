module ppl_dump_pf
  import ppl_dump_pkg::*;
#(
    parameter int unsigned SYNC_STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic power_fail,
    input logic [FILTER_W-1:0] filter_cycles,
    output logic pf_set,
    output logic pf_latched
);

  logic sampled;
  logic [FILTER_W-1:0] run_q;
  logic [FILTER_W-1:0] threshold;
  logic latched_q;

  // synchronizer
  ppl_sync #(
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(power_fail),
      .sync_out(sampled)
  );

  // filter
  // run_q counts the high samples before this one, so the sample that completes the run sets the
  // latch in its own cycle. The latch sets before run_q can reach its top value, which is why the
  // count needs no saturation.
  assign threshold = (filter_cycles == '0) ? FILTER_W'(1) : filter_cycles;
  assign pf_set = sampled && !latched_q && (run_q >= threshold - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (!sampled || latched_q) begin
      run_q <= '0;
    end else begin
      run_q <= run_q + 1'b1;
    end
  end

  // latch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latched_q <= 1'b0;
    end else if (pf_set) begin
      latched_q <= 1'b1;
    end
  end

  assign pf_latched = latched_q;

  // verilog_format: off
  a_latch_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) latched_q |=> latched_q);
  a_latch_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(latched_q) |-> $past(sampled) && ($past(run_q) >= $past(threshold) - 1'b1));
  a_run_only_high :
  assert property (@(posedge clk) disable iff (!rst_n) !sampled |=> run_q == '0);
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pf_set, latched_q}));
  // verilog_format: on

endmodule
