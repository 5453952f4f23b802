module ppl_jrnl_sumrd
  import ppl_jrnl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type summary_t = ppl_pkg::summary_entry_t,
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start,

    output logic sum_rd_valid,
    input logic sum_rd_ready,
    output logic [ppl_pkg::SB_W-1:0] sum_rd_sb,
    input logic sum_rd_rsp_valid,
    input summary_t sum_rd_rsp,

    output logic  out_valid,
    input  logic  out_ready,
    output beat_t out_data
);

  localparam int unsigned ENTRIES = Cfg.superblocks;
  localparam int unsigned ENTRY_COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(DEPTH + 1);

  if ($bits(summary_t) * RECORDS_PER_BEAT != ppl_pkg::AXI_DATA_W) begin : g_width_check
    $error("two summary entries must fill one beat");
  end

  // requests, each against a place in the response buffer
  logic [ENTRY_COUNT_W-1:0] requested_q;
  logic [ENTRY_COUNT_W-1:0] popped_q;
  logic [FIFO_COUNT_W-1:0] reserved_q;
  logic req_fire;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  summary_t fifo_out_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  assign sum_rd_valid = (requested_q != ENTRY_COUNT_W'(ENTRIES)) && (reserved_q != FIFO_COUNT_W'(DEPTH));
  assign sum_rd_sb = ppl_pkg::SB_W'(requested_q);
  assign req_fire = sum_rd_valid && sum_rd_ready;

  ppl_fifo #(
      .DEPTH (DEPTH),
      .data_t(summary_t)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sum_rd_rsp_valid),
      .in_ready(fifo_in_ready),
      .in_data(sum_rd_rsp),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out_data),
      .count(fifo_count)
  );

  // pairing: the even entry waits for its odd neighbour
  logic low_valid_q;
  summary_t low_q;
  logic odd_tail;
  logic take_low;
  logic take_high;

  assign odd_tail = low_valid_q && (popped_q == ENTRY_COUNT_W'(ENTRIES));
  assign take_low = !low_valid_q && fifo_out_valid;
  assign take_high = low_valid_q && fifo_out_valid && out_ready;
  assign fifo_out_ready = take_low || take_high;
  assign out_valid = low_valid_q && (fifo_out_valid || odd_tail);
  assign out_data = odd_tail ? {summary_t'(0), low_q} : {fifo_out_data, low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q <= ENTRY_COUNT_W'(ENTRIES);
      popped_q <= ENTRY_COUNT_W'(ENTRIES);
      reserved_q <= '0;
      low_valid_q <= 1'b0;
      low_q <= '0;
    end else begin
      reserved_q <= reserved_q + FIFO_COUNT_W'(req_fire) - FIFO_COUNT_W'(fifo_out_ready);
      if (req_fire) begin
        requested_q <= requested_q + 1'b1;
      end
      if (fifo_out_ready) begin
        popped_q <= popped_q + 1'b1;
      end
      if (take_low) begin
        low_valid_q <= 1'b1;
        low_q <= fifo_out_data;
      end else if (out_valid && out_ready) begin
        low_valid_q <= 1'b0;
      end
      if (start) begin
        requested_q <= '0;
        popped_q <= '0;
      end
    end
  end

  logic request_waiting;

  assign request_waiting = sum_rd_valid && !sum_rd_ready;

  a_response_room :
  assert property (@(posedge clk) disable iff (!rst_n) sum_rd_rsp_valid |-> fifo_in_ready);
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= reserved_q);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) request_waiting |=> sum_rd_valid && $stable(
      sum_rd_sb
  ));
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (popped_q == ENTRY_COUNT_W'(ENTRIES)) && !low_valid_q);

endmodule
