module ppl_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] request,
    input logic accept,
    output logic [N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index
);

  // requesters at or above the pointer go first
  logic [N-1:0] priority_q;
  logic [N-1:0] masked;
  logic [N-1:0] masked_first;
  logic [N-1:0] request_first;

  assign masked = request & priority_q;
  assign masked_first = masked & (~masked + 1'b1);
  assign request_first = request & (~request + 1'b1);
  assign grant = (masked != '0) ? masked_first : request_first;

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index |= INDEX_W'(i);
      end
    end
  end

  // after an accept the pointer moves just past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= '1;
    end else if (accept) begin
      priority_q <= ~((grant << 1) - 1'b1);
    end
  end

  // passes over each waiting requester, for the fairness check
  logic [N-1:0][INDEX_W:0] passed_q;

  for (genvar g = 0; g < N; g++) begin : g_fairness
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q[g] <= '0;
      end else if (!request[g] || (accept && grant[g])) begin
        passed_q[g] <= '0;
      end else if (accept) begin
        passed_q[g] <= passed_q[g] + 1'b1;
      end
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[g] < (INDEX_W + 1)'(N));
  end

  // verilog_format: off
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) request != '0 |-> grant != '0);
  a_accept_granted :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> grant != '0);
  a_grant_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      !accept ##1 $stable(request) |-> $stable(grant));
  // verilog_format: on

endmodule
