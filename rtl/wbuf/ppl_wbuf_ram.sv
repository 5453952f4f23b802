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
  localparam int unsigned BANK_ROWS = 128;
  localparam int unsigned BANKS = (ROWS + BANK_ROWS - 1) / BANK_ROWS;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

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
  end else if (ROWS <= BANK_ROWS) begin : g_folded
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
        .wr_mask(LANES'(1'b1) << wr_addr[LANE_W-1:0])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_lane_q <= '0;
      end else if (rd_en) begin
        rd_lane_q <= rd_addr[LANE_W-1:0];
      end
    end

    assign rd_data = row_rd_data[rd_lane_q];
  end else begin : g_banked
    // Folded as above, in banks of one macro depth. Each bank's lane mask is gated with its own
    // select, so that a lane bit drives one gate per bank instead of the mask pins of every macro.
    typedef logic [LANES-1:0][DATA_W-1:0] row_t;
    typedef logic [BANK_ROW_W-1:0] bank_row_t;
    typedef logic [BANK_W-1:0] bank_t;

    row_t bank_rd_data[BANKS];
    bank_t rd_bank;
    bank_t wr_bank;
    bank_t rd_bank_q;
    logic [LANE_W-1:0] rd_lane_q;
    logic [LANES-1:0] wr_lanes;

    assign rd_bank  = bank_t'(rd_addr >> (LANE_W + BANK_ROW_W));
    assign wr_bank  = bank_t'(wr_addr >> (LANE_W + BANK_ROW_W));
    assign wr_lanes = LANES'(1'b1) << wr_addr[LANE_W-1:0];

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic rd_here;
      logic wr_here;

      assign rd_here = rd_bank == bank_t'(b);
      assign wr_here = wr_bank == bank_t'(b);

      ppl_ram_1r1w #(
          .WORDS (BANK_ROWS),
          .data_t(row_t),
          .MASK_W(LANES)
      ) u_ram (
          .clk(clk),
          .rst_n(rst_n),
          .rd_en(rd_en && rd_here),
          .rd_addr(bank_row_t'(rd_addr >> LANE_W)),
          .rd_data(bank_rd_data[b]),
          .wr_en(wr_en && wr_here),
          .wr_addr(bank_row_t'(wr_addr >> LANE_W)),
          .wr_data({LANES{wr_data}}),
          .wr_mask(wr_lanes & {LANES{wr_here}})
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_bank_q <= '0;
        rd_lane_q <= '0;
      end else if (rd_en) begin
        rd_bank_q <= rd_bank;
        rd_lane_q <= rd_addr[LANE_W-1:0];
      end
    end

    assign rd_data = bank_rd_data[rd_bank_q][rd_lane_q];
  end

  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_en, wr_en}));

endmodule
