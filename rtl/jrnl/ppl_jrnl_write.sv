module ppl_jrnl_write
  import ppl_jrnl_pkg::*;
#(
    parameter type axi_ax_t = ppl_pkg::axi_ax_t,
    parameter type axi_w_t = ppl_pkg::axi_w_t,
    parameter type axi_b_t = ppl_pkg::axi_b_t,
    parameter int unsigned SOURCES = WRITE_SOURCES,
    parameter int unsigned OUTSTANDING = 16,
    localparam int unsigned SOURCE_W = clog2_min1(SOURCES)
) (
    input logic clk,
    input logic rst_n,

    input logic [SOURCES-1:0] burst_req,
    input logic [SOURCES-1:0][ppl_pkg::AXI_ADDR_W-1:0] burst_addr,
    output logic [SOURCES-1:0] burst_gnt,
    input logic [SOURCES-1:0] src_w_valid,
    output logic [SOURCES-1:0] src_w_ready,
    input beat_t [SOURCES-1:0] src_w_data,
    output logic [SOURCES-1:0] b_done,

    output logic aw_valid,
    input logic aw_ready,
    output axi_ax_t aw,
    output logic w_valid,
    input logic w_ready,
    output axi_w_t w,
    input logic b_valid,
    output logic b_ready,
    // every burst of the log writer uses one id, so only the response code is read
    /* verilator lint_off UNUSEDSIGNAL */
    input axi_b_t b,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic dram_error
);

  localparam int unsigned ORDER_COUNT_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned BEAT_COUNT_W = $clog2(BURST_BEATS);

  typedef logic [SOURCE_W-1:0] source_t;

  // bursts are granted whole, so write data follows address order
  logic [SOURCES-1:0] grant;
  source_t grant_index;
  logic can_grant;
  logic accept;
  logic w_order_ready;
  logic b_order_ready;

  assign can_grant = (!aw_valid || aw_ready) && w_order_ready && b_order_ready;
  assign accept = can_grant && (burst_req != '0);
  assign burst_gnt = accept ? grant : '0;

  ppl_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(burst_req),
      .accept(accept),
      .grant(grant),
      .grant_index(grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      aw <= '0;
    end else if (accept) begin
      aw_valid <= 1'b1;
      aw <= '0;
      aw.addr <= burst_addr[grant_index];
      aw.len <= AXI_LEN_W'(BURST_BEATS - 1);
      aw.size <= ppl_pkg::AXI_SIZE_32B;
      aw.burst <= ppl_pkg::AXI_BURST_INCR;
    end else if (aw_ready) begin
      aw_valid <= 1'b0;
    end
  end

  // write data, from the source at the head of the order
  logic w_head_valid;
  source_t w_head;
  logic [BEAT_COUNT_W-1:0] beat_q;
  logic w_fire;
  logic w_last;
  logic [ORDER_COUNT_W-1:0] w_order_count;

  ppl_fifo #(
      .DEPTH (OUTSTANDING),
      .data_t(source_t)
  ) u_w_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(w_order_ready),
      .in_data(grant_index),
      .out_valid(w_head_valid),
      .out_ready(w_fire && w_last),
      .out_data(w_head),
      .count(w_order_count)
  );

  assign w_last  = beat_q == BEAT_COUNT_W'(BURST_BEATS - 1);
  assign w_valid = w_head_valid && src_w_valid[w_head];
  assign w_fire  = w_valid && w_ready;

  always_comb begin
    w = '0;
    w.data = src_w_data[w_head];
    w.strb = '1;
    w.last = w_last;
    src_w_ready = '0;
    src_w_ready[w_head] = w_head_valid && w_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (w_fire) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // write responses, in order on the one id
  logic b_head_valid;
  source_t b_head;
  logic [ORDER_COUNT_W-1:0] b_order_count;

  ppl_fifo #(
      .DEPTH (OUTSTANDING),
      .data_t(source_t)
  ) u_b_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(b_order_ready),
      .in_data(grant_index),
      .out_valid(b_head_valid),
      .out_ready(b_valid),
      .out_data(b_head),
      .count(b_order_count)
  );

  assign b_ready = 1'b1;

  always_comb begin
    b_done = '0;
    b_done[b_head] = b_valid;
  end

  assign dram_error = b_valid && (b.resp != ppl_pkg::AXI_RESP_OKAY);

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w
  ));
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_head_valid);
  a_w_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) w_order_count <= b_order_count);
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(burst_gnt));

endmodule
