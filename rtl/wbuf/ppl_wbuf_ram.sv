module ppl_wbuf_ram #(
    parameter int unsigned WORDS = 64,
    parameter type data_t = logic [31:0],
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    output data_t rd_data,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input data_t wr_data
);

  localparam int unsigned DATA_W = $bits(data_t);
  localparam int unsigned LANES = ppl_wbuf_pkg::ram_lanes(WORDS, DATA_W);
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned ROWS = WORDS / LANES;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (LANES == 1) begin : g_plain
    ppl_ram_1r1w #(
        .WORDS (WORDS),
        .data_t(data_t),
        .MASK_W(1)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en(wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .wr_mask(1'b1)
    );
  end else begin : g_folded
    // Several words share one row, written through the lane mask, so a narrow RAM fills the width
    // of its macros instead of taking one macro per 128 words.
    typedef logic [LANES-1:0][DATA_W-1:0] row_t;

    row_t row_rd_data;
    logic [LANE_W-1:0] rd_lane_q;

    ppl_ram_1r1w #(
        .WORDS (ROWS),
        .data_t(row_t),
        .MASK_W(LANES)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .rd_en(rd_en),
        .rd_addr(ROW_W'(rd_addr >> LANE_W)),
        .rd_data(row_rd_data),
        .wr_en(wr_en),
        .wr_addr(ROW_W'(wr_addr >> LANE_W)),
        .wr_data({LANES{wr_data}}),
        .wr_mask(LANES'(1) << wr_addr[LANE_W-1:0])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_lane_q <= '0;
      end else if (rd_en) begin
        rd_lane_q <= rd_addr[LANE_W-1:0];
      end
    end

    assign rd_data = row_rd_data[rd_lane_q];
  end

  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_en, wr_en}));

endmodule
