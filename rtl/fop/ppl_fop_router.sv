module ppl_fop_router #(
    localparam int unsigned Requesters = ppl_fop_pkg::FOP_REQUESTERS,
    localparam int unsigned Channels = ppl_pkg::CHANNELS,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W,
    localparam int unsigned ReqW = ppl_fop_pkg::FOP_REQ_W
) (
    input logic clk,
    input logic rst_n,

    input logic [Channels-1:0] msg_valid,
    output logic [Channels-1:0] msg_ready,
    input logic [Channels-1:0][ReqW-1:0] msg_requester,
    input logic [Channels-1:0][DataW-1:0] msg_data,
    input logic [Channels-1:0] msg_last,

    output logic [Requesters-1:0] sts_valid,
    output logic [Requesters-1:0][DataW-1:0] sts_data,
    output logic [Requesters-1:0] sts_last
);

  localparam int unsigned ChanW = ppl_pkg::CHAN_W;

  logic [Requesters-1:0][Channels-1:0] grant;
  logic [Requesters-1:0] lock_q;
  logic [Requesters-1:0][ChanW-1:0] lock_channel_q;

  // one arbiter per requester, held by a channel until the last beat of its status
  for (genvar r = 0; r < Requesters; r++) begin : g_requester
    logic [Channels-1:0] want;
    logic [Channels-1:0] rr_grant;
    logic [ChanW-1:0] rr_index;
    logic [ChanW-1:0] index;
    logic take;

    for (genvar c = 0; c < Channels; c++) begin : g_want
      assign want[c] = msg_valid[c] && (msg_requester[c] == ReqW'(r));
    end

    ppl_rr_arb #(
        .N(Channels)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(want),
        .accept(!lock_q[r] && (want != '0)),
        .grant(rr_grant),
        .grant_index(rr_index)
    );

    assign grant[r] = lock_q[r] ? (want & (Channels'(1) << lock_channel_q[r])) : rr_grant;
    assign index = lock_q[r] ? lock_channel_q[r] : rr_index;
    assign take = grant[r] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_q[r] <= 1'b0;
        lock_channel_q[r] <= '0;
        sts_valid[r] <= 1'b0;
        sts_data[r] <= '0;
        sts_last[r] <= 1'b0;
      end else begin
        sts_valid[r] <= take;
        if (take) begin
          sts_data[r] <= msg_data[index];
          sts_last[r] <= msg_last[index];
          lock_q[r] <= !msg_last[index];
          lock_channel_q[r] <= index;
        end
      end
    end

    a_lock_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        lock_q[r] && msg_valid[lock_channel_q[r]] |-> msg_requester[lock_channel_q[r]] == ReqW'(r));
  end

  always_comb begin
    msg_ready = '0;
    for (int r = 0; r < Requesters; r++) begin
      msg_ready |= grant[r];
    end
  end

  // checks
  for (genvar c = 0; c < Channels; c++) begin : g_checks
    logic [Requesters-1:0] takers;

    for (genvar r = 0; r < Requesters; r++) begin : g_takers
      assign takers[r] = grant[r][c];
    end

    a_one_taker :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(takers));
    a_msg_valid :
    assert property (@(posedge clk) disable iff (!rst_n) msg_ready[c] |-> msg_valid[c]);
  end

endmodule
