module ppl_rcv_rdmux #(
    parameter int unsigned SOURCES = 4,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1,
    localparam int unsigned DataW = ppl_pkg::AXI_DATA_W,
    localparam int unsigned AddrW = ppl_pkg::AXI_ADDR_W
) (
    input logic clk,
    input logic rst_n,

    // read sources
    input logic [SOURCES-1:0] ar_valid,
    output logic [SOURCES-1:0] ar_ready,
    input logic [SOURCES-1:0][AddrW-1:0] ar_addr,
    input logic [SOURCES-1:0][7:0] ar_len,
    output logic [SOURCES-1:0] r_valid,
    input logic [SOURCES-1:0] r_ready,
    output logic [DataW-1:0] r_data,
    output logic r_last,
    output logic r_error,

    // DRAM read channels
    output logic dram_ar_valid,
    input logic dram_ar_ready,
    output ppl_pkg::axi_ax_t dram_ar,
    input logic dram_r_valid,
    output logic dram_r_ready,
    // the id of a beat is the arbiter's, and every beat here is this client's
    /* verilator lint_off UNUSEDSIGNAL */
    input ppl_pkg::axi_r_t dram_r,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic idle
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // address stage: one source at a time, its index kept for the data beats
  logic [SOURCES-1:0] grant;
  logic [SOURCE_W-1:0] grant_index;
  logic tag_ready;
  logic ar_take;
  logic ar_valid_q;
  ppl_pkg::axi_ax_t ar_q;
  logic [SOURCE_W-1:0] ar_source_q;

  ppl_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(ar_valid & {SOURCES{!ar_valid_q && tag_ready}}),
      .accept(ar_take),
      .grant(grant),
      .grant_index(grant_index)
  );

  assign ar_take  = !ar_valid_q && tag_ready && (ar_valid != '0);
  assign ar_ready = ar_take ? grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      ar_source_q <= '0;
    end else if (ar_take) begin
      ar_valid_q <= 1'b1;
      ar_q.id <= '0;
      ar_q.addr <= ar_addr[grant_index];
      ar_q.len <= ar_len[grant_index];
      ar_q.size <= ppl_pkg::AXI_SIZE_32B;
      ar_q.burst <= ppl_pkg::AXI_BURST_INCR;
      ar_source_q <= grant_index;
    end else if (dram_ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign dram_ar_valid = ar_valid_q;
  assign dram_ar = ar_q;

  // data stage: beats of one id return in address order
  logic tag_valid;
  logic [SOURCE_W-1:0] tag_source;
  logic tag_pop;
  logic ar_fire;
  logic [COUNT_W-1:0] tag_count;

  assign ar_fire = ar_valid_q && dram_ar_ready;

  ppl_fifo #(
      .DEPTH (DEPTH),
      .data_t(logic [SOURCE_W-1:0])
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_fire),
      .in_ready(tag_ready),
      .in_data(ar_source_q),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data(tag_source),
      .count(tag_count)
  );

  always_comb begin
    r_valid = '0;
    r_valid[tag_source] = dram_r_valid && tag_valid;
  end

  assign dram_r_ready = tag_valid && r_ready[tag_source];
  assign tag_pop = dram_r_valid && dram_r_ready && dram_r.last;
  assign r_data = dram_r.data;
  assign r_last = dram_r.last;
  assign r_error = dram_r.resp != ppl_pkg::AXI_RESP_OKAY;
  assign idle = !ar_valid_q && (tag_count == '0);

  ppl_handshake_check #(
      .payload_t(ppl_pkg::axi_ax_t)
  ) u_ar_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dram_ar_valid),
      .ready(dram_ar_ready),
      .payload(dram_ar)
  );

  // verilog_format: off
  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> tag_ready);
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dram_r_valid |-> tag_valid);
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ar_ready));
  // verilog_format: on

endmodule
