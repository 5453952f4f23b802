module ppl_rcv_fill
  import ppl_rcv_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t,
    parameter int unsigned AHEAD = 4,
    localparam int unsigned BEATS = fill_beats(Cfg),
    localparam int unsigned BURSTS = fill_bursts(Cfg),
    localparam int unsigned BURST_W = clog2_min1(BURSTS + 1),
    localparam int unsigned AHEAD_W = clog2_min1(AHEAD + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic stop,
    input ppl_pkg::unit_addr_t map_base,
    output logic busy,
    output logic done,
    output logic ok,
    output logic error,

    output axi_req_t dram_req,
    // only the write channels are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_rsp_t dram_rsp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BEAT_W = $clog2(FILL_BURST_BEATS);
  localparam int unsigned BURST_BYTES = FILL_BURST_BEATS * ppl_pkg::BEAT_BYTES;
  localparam int unsigned LAST_BEATS = BEATS - (BURSTS - 1) * FILL_BURST_BEATS;
  localparam logic [7:0] FULL_LEN = 8'(FILL_BURST_BEATS - 1);
  localparam logic [7:0] LAST_LEN = 8'(LAST_BEATS - 1);
  localparam logic [BURST_W-1:0] TOTAL = BURST_W'(BURSTS);
  localparam logic [BURST_W-1:0] FINAL = BURST_W'(BURSTS - 1);

  typedef logic [BURST_W-1:0] burst_t;

  logic live_q;
  logic run_q;
  logic stop_q;
  logic error_q;
  logic aw_valid_q;
  logic [ppl_pkg::AXI_ADDR_W-1:0] aw_addr_q;
  logic [7:0] aw_len_q;
  burst_t raised_q;
  logic [AHEAD_W-1:0] w_pending_q;
  burst_t written_q;
  logic [BEAT_W-1:0] w_beat_q;
  burst_t b_pending_q;

  logic raise;
  logic aw_fire;
  logic w_valid;
  logic w_last;
  logic w_fire;
  logic b_fire;
  logic b_error;
  logic finish;
  burst_t pending_up_q;
  burst_t pending_down_q;

  // addresses run at most AHEAD bursts in front of the data
  assign raise = run_q && !stop_q && !aw_valid_q && (raised_q != TOTAL) &&
      (w_pending_q != AHEAD_W'(AHEAD));
  assign aw_fire = aw_valid_q && dram_rsp.aw_ready;
  assign w_valid = w_pending_q != '0;
  assign w_last = w_beat_q == ((written_q == FINAL) ? LAST_LEN[BEAT_W-1:0] : FULL_LEN[BEAT_W-1:0]);
  assign w_fire = w_valid && dram_rsp.w_ready;
  assign b_fire = live_q && dram_rsp.b_valid;
  assign b_error = b_fire && (dram_rsp.b.resp != ppl_pkg::AXI_RESP_OKAY);
  assign finish = run_q && (stop_q || (raised_q == TOTAL)) && !aw_valid_q && (w_pending_q == '0) &&
      (b_pending_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      run_q <= 1'b0;
      stop_q <= 1'b0;
      error_q <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      aw_len_q <= '0;
      raised_q <= '0;
      w_pending_q <= '0;
      written_q <= '0;
      w_beat_q <= '0;
      b_pending_q <= '0;
      pending_up_q <= burst_t'(1);
      pending_down_q <= '1;
      done <= 1'b0;
      ok <= 1'b0;
    end else begin
      live_q <= 1'b1;
      done   <= finish;
      if (start) begin
        run_q <= 1'b1;
        stop_q <= stop;
        error_q <= 1'b0;
        aw_addr_q <= {map_base, 12'b0};
        raised_q <= '0;
        written_q <= '0;
        w_beat_q <= '0;
        ok <= 1'b0;
      end else begin
        if (stop || b_error) begin
          stop_q <= 1'b1;
        end
        if (b_error) begin
          error_q <= 1'b1;
        end
        if (finish) begin
          run_q <= 1'b0;
          ok <= !error_q && !stop_q && (raised_q == TOTAL);
        end
        if (raise) begin
          aw_valid_q <= 1'b1;
          aw_len_q   <= (raised_q == FINAL) ? LAST_LEN : FULL_LEN;
          raised_q   <= raised_q + 1'b1;
        end else if (aw_fire) begin
          aw_valid_q <= 1'b0;
          aw_addr_q  <= aw_addr_q + ppl_pkg::AXI_ADDR_W'(BURST_BYTES);
        end
        if (w_fire) begin
          w_beat_q <= w_last ? '0 : w_beat_q + 1'b1;
          if (w_last) begin
            written_q <= written_q + 1'b1;
          end
        end
        w_pending_q <= w_pending_q + AHEAD_W'(raise) - AHEAD_W'(w_fire && w_last);
      end

      // The response count also keeps its neighbours one above and one below, each a cycle
      // ahead. The handshake inputs arrive late in the cycle, so they only pick a neighbour and
      // never enter a carry chain. The count is left out of the start above, because no address
      // or response can be in flight while the fill is idle.
      if (aw_fire && !b_fire) begin
        b_pending_q <= pending_up_q;
        pending_up_q <= pending_up_q + 1'b1;
        pending_down_q <= b_pending_q;
      end else if (b_fire && !aw_fire) begin
        b_pending_q <= pending_down_q;
        pending_up_q <= b_pending_q;
        pending_down_q <= pending_down_q - 1'b1;
      end
    end
  end

  assign busy  = run_q;
  assign error = error_q;

  always_comb begin
    dram_req = '0;
    dram_req.aw.addr = aw_addr_q;
    dram_req.aw.len = aw_len_q;
    dram_req.aw.size = ppl_pkg::AXI_SIZE_32B;
    dram_req.aw.burst = ppl_pkg::AXI_BURST_INCR;
    dram_req.aw_valid = aw_valid_q;
    dram_req.w.data = '1;
    dram_req.w.strb = '1;
    dram_req.w.last = w_last;
    dram_req.w_valid = w_valid;
    dram_req.b_ready = live_q;
  end

  ppl_handshake_check #(
      .payload_t(ppl_pkg::axi_ax_t)
  ) u_aw_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dram_req.aw_valid),
      .ready(dram_rsp.aw_ready),
      .payload(dram_req.aw)
  );

  ppl_handshake_check #(
      .payload_t(ppl_pkg::axi_w_t)
  ) u_w_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dram_req.w_valid),
      .ready(dram_rsp.w_ready),
      .payload(dram_req.w)
  );

  // verilog_format: off
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !run_q);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run_q |-> !aw_valid_q && (w_pending_q == '0) && (b_pending_q == '0));
  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid_q |-> (aw_addr_q[4:0] == '0) &&
      (14'(aw_addr_q[11:0]) + ((14'(aw_len_q) + 14'd1) << 5) <= 14'd4096));
  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_pending_q != '0);
  a_pending_neighbours :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_up_q == b_pending_q + 1'b1 && pending_down_q == b_pending_q - 1'b1);
  a_data_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> raised_q > written_q);
  a_no_reads :
  assert property (@(posedge clk) disable iff (!rst_n) !dram_req.ar_valid);
  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) w_pending_q <= AHEAD_W'(AHEAD));
  // verilog_format: on

endmodule
