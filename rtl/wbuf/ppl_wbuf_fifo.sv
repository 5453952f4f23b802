module ppl_wbuf_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic [7:0],
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input data_t in_data,
    output logic out_valid,
    input logic out_ready,
    output data_t out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  if (DEPTH < 4) begin : g_depth_check
    $error("ppl_wbuf_fifo needs a depth of at least four");
  end

  logic push;
  logic pop;
  logic ram_read;
  logic [2:0] buffer_fill;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic [COUNT_W-1:0] stored_q;
  logic in_ready_q;
  logic pending_q;
  logic [1:0] buffered_q;
  logic buffer_wr_q;
  logic buffer_rd_q;
  data_t buffer_q[2];
  data_t ram_rd_data;

  assign push = in_valid && in_ready_q;
  assign pop = out_valid && out_ready;
  assign in_ready = in_ready_q;
  assign count = count_q;
  assign count_next = count_q + COUNT_W'(push) - COUNT_W'(pop);

  // reads run ahead into a two-entry output buffer, which hides the read latency
  assign out_valid = buffered_q != 2'd0;
  assign out_data = buffer_q[buffer_rd_q];
  assign buffer_fill = {1'b0, buffered_q} + {2'b00, pending_q} - {2'b00, pop};
  assign ram_read = (stored_q != '0) && (buffer_fill < 3'd2);

  ppl_wbuf_ram #(
      .WORDS (DEPTH),
      .data_t(data_t)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data),
      .wr_en(push),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data)
  );

  // ready is registered, so it is low during reset and in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      in_ready_q <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      pending_q <= 1'b0;
      buffered_q <= 2'd0;
      buffer_wr_q <= 1'b0;
      buffer_rd_q <= 1'b0;
    end else begin
      count_q <= count_next;
      in_ready_q <= count_next != FULL_COUNT;
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + COUNT_W'(push) - COUNT_W'(ram_read);
      pending_q <= ram_read;
      buffered_q <= buffered_q + 2'(pending_q) - 2'(pop);
      buffer_wr_q <= buffer_wr_q ^ pending_q;
      buffer_rd_q <= buffer_rd_q ^ pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pending_q) begin
      buffer_q[buffer_wr_q] <= ram_rd_data;
    end
  end

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, buffered_q} + {2'b00, pending_q} <= 3'd2);
  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q == stored_q + COUNT_W'(pending_q) + COUNT_W'(buffered_q));
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count_q < FULL_COUNT);
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}));

endmodule
