module ppl_fifo #(
    parameter int unsigned DEPTH = 2,
    parameter type data_t = logic [7:0],
    parameter bit USE_RAM = 1'b0,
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

  if (DEPTH < 2) begin : g_depth_check
    $error("ppl_fifo needs a depth of at least two");
  end

  logic push;
  logic pop;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic in_ready_q;

  assign push = in_valid && in_ready_q;
  assign in_ready = in_ready_q;
  assign count = count_q;

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // ready is registered, so it is low during reset and in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      in_ready_q <= 1'b0;
    end else begin
      count_q <= count_next;
      in_ready_q <= count_next != FULL_COUNT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  if (!USE_RAM) begin : g_flops
    data_t memory[DEPTH];

    assign pop = out_valid && out_ready;
    assign out_valid = count_q != '0;
    assign out_data = memory[rd_ptr_q];

    always_ff @(posedge clk) begin
      if (push) begin
        memory[wr_ptr_q] <= in_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
      end
    end
  end else begin : g_ram
    // reads run ahead into a two-entry output buffer, which hides the read latency
    localparam int unsigned BUFFER_DEPTH = 2;
    localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
    localparam int unsigned FILL_W = BUFFER_COUNT_W + 1;

    logic ram_read;
    logic [FILL_W-1:0] buffer_fill;
    logic [COUNT_W-1:0] stored_q;
    logic pending_q;
    logic [BUFFER_COUNT_W-1:0] buffered_q;
    logic buffer_wr_q;
    logic buffer_rd_q;
    data_t buffer_q[BUFFER_DEPTH];
    data_t ram_rd_data;

    assign pop = out_valid && out_ready;
    assign out_valid = buffered_q != '0;
    assign out_data = buffer_q[buffer_rd_q];
    assign buffer_fill = FILL_W'(buffered_q) + FILL_W'(pending_q) - FILL_W'(pop);
    assign ram_read = (stored_q != '0) && (buffer_fill < FILL_W'(BUFFER_DEPTH));

    ppl_ram_1r1w #(
        .WORDS (DEPTH),
        .data_t(data_t),
        .MASK_W(1)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .rd_en(ram_read),
        .rd_addr(rd_ptr_q),
        .rd_data(ram_rd_data),
        .wr_en(push),
        .wr_addr(wr_ptr_q),
        .wr_data(in_data),
        .wr_mask(1'b1)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
        stored_q <= '0;
        pending_q <= 1'b0;
        buffered_q <= '0;
        buffer_wr_q <= 1'b0;
        buffer_rd_q <= 1'b0;
      end else begin
        if (ram_read) begin
          rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
        end
        stored_q <= stored_q + COUNT_W'(push) - COUNT_W'(ram_read);
        pending_q <= ram_read;
        buffered_q <= buffered_q + BUFFER_COUNT_W'(pending_q) - BUFFER_COUNT_W'(pop);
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
        FILL_W'(buffered_q) + FILL_W'(pending_q) <= FILL_W'(BUFFER_DEPTH));
    a_count_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_q == stored_q + COUNT_W'(pending_q) + COUNT_W'(buffered_q));
  end

  // verilog_format: off
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count_q < FULL_COUNT);
  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FULL_COUNT);
  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count_q != FULL_COUNT);
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}));
  // verilog_format: on

endmodule
