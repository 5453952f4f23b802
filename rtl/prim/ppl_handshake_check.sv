module ppl_handshake_check #(
    parameter type payload_t = logic [7:0]
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input payload_t payload
);

  // used once per channel instead of in a generate loop, because the coverage simulator
  // mixes up multi-cycle checks of different loop iterations
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);
  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid, ready}));

endmodule
