module ppl_ram_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter type data_t = logic [31:0],
    parameter int unsigned MASK_W = 1,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    output data_t rd_data,
    input logic wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input data_t wr_data,
    input logic [MASK_W-1:0] wr_mask
);

  localparam int unsigned DATA_W = $bits(data_t);
  localparam int unsigned MASK_BITS = DATA_W / MASK_W;
`ifdef PPL_SRAM_MACROS
  localparam int unsigned MEMORY_BITS = WORDS * DATA_W;
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACROS = MEMORY_BITS > MACRO_MIN_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (WORDS < 2) begin : g_words_check
    $error("ppl_ram_1r1w needs at least two words");
  end

  if (MASK_W * MASK_BITS != DATA_W) begin : g_mask_check
    $error("ppl_ram_1r1w mask width must divide the data width");
  end

  // mask bits to data bits
  logic [DATA_W-1:0] wr_bit_mask;

  for (genvar g = 0; g < MASK_W; g++) begin : g_mask
    assign wr_bit_mask[g*MASK_BITS+:MASK_BITS] = {MASK_BITS{wr_mask[g]}};
  end

  logic [DATA_W-1:0] wr_bits;

  assign wr_bits = wr_data;

  if (!USE_MACROS) begin : g_array
    // The words sit in arrays of power-of-two depth, one for each bit set in WORDS, the largest
    // at address zero, so that no address can leave an array. An address past the depth falls
    // in none of them, reads zero and writes nothing.
    logic [ADDR_W:0][DATA_W-1:0] segment_word;
    logic [DATA_W-1:0] read_q;

    for (genvar k = 0; k <= ADDR_W; k++) begin : g_segment
      localparam int unsigned OFFSET = (WORDS >> (k + 1)) << (k + 1);

      if (((WORDS >> k) & 1) == 0) begin : g_none
        assign segment_word[k] = '0;
      end else if (k == 0) begin : g_word
        logic [DATA_W-1:0] memory;
        logic rd_hit;
        logic wr_hit;

        assign rd_hit = rd_addr == ADDR_W'(OFFSET);
        assign wr_hit = wr_addr == ADDR_W'(OFFSET);

        always_ff @(posedge clk) begin
          if (wr_en && wr_hit) begin
            memory <= (memory & ~wr_bit_mask) | (wr_bits & wr_bit_mask);
          end
        end

        assign segment_word[k] = rd_hit ? memory : '0;
      end else begin : g_words
        localparam int unsigned TOP_W = (k < ADDR_W) ? ADDR_W - k : 1;

        logic [DATA_W-1:0] memory[2**k];
        logic [k-1:0] rd_index;
        logic [k-1:0] wr_index;
        logic rd_hit;
        logic wr_hit;

        assign rd_index = rd_addr[k-1:0];
        assign wr_index = wr_addr[k-1:0];

        if (k < ADDR_W) begin : g_part
          assign rd_hit = rd_addr[ADDR_W-1:ADDR_W-TOP_W] == TOP_W'(OFFSET >> k);
          assign wr_hit = wr_addr[ADDR_W-1:ADDR_W-TOP_W] == TOP_W'(OFFSET >> k);
        end else begin : g_whole
          assign rd_hit = 1'b1;
          assign wr_hit = 1'b1;
        end

        always_ff @(posedge clk) begin
          if (wr_en && wr_hit) begin
            memory[wr_index] <= (memory[wr_index] & ~wr_bit_mask) | (wr_bits & wr_bit_mask);
          end
        end

        assign segment_word[k] = rd_hit ? memory[rd_index] : '0;
      end
    end

    // the word under the read address, also for the read-first check
    logic [DATA_W-1:0] addressed_word;

    always_comb begin
      addressed_word = '0;
      for (int unsigned k = 0; k <= ADDR_W; k++) begin
        addressed_word |= segment_word[k];
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_q <= addressed_word;
      end
    end

    assign rd_data = read_q;
  end else begin : g_macros
    localparam int unsigned MACRO_WORDS = (WORDS <= 64) ? 64 : 128;
    localparam int unsigned MACRO_BITS = 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned COLUMNS = (DATA_W + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_W;
    localparam int unsigned WIDE_ADDR_W = (ROWS > 1) ? ROW_W + MACRO_ADDR_W : MACRO_ADDR_W;
    localparam int unsigned WIDE_DATA_W = COLUMNS * MACRO_BITS;

    logic [WIDE_ADDR_W-1:0] rd_wide_addr;
    logic [WIDE_ADDR_W-1:0] wr_wide_addr;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [WIDE_DATA_W-1:0] wide_wr_data;
    logic [WIDE_DATA_W-1:0] wide_wr_mask;
    logic [WIDE_DATA_W-1:0] row_rd_data[ROW_SLOTS];
    // the padding columns above the data width are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_DATA_W-1:0] wide_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      rd_wide_addr = '0;
      rd_wide_addr[ADDR_W-1:0] = rd_addr;
      wr_wide_addr = '0;
      wr_wide_addr[ADDR_W-1:0] = wr_addr;
      wide_wr_data = '0;
      wide_wr_data[DATA_W-1:0] = wr_bits;
      wide_wr_mask = '0;
      wide_wr_mask[DATA_W-1:0] = wr_bit_mask;
    end

    if (ROWS > 1) begin : g_rows
      assign rd_row = rd_wide_addr[WIDE_ADDR_W-1:MACRO_ADDR_W];
      assign wr_row = wr_wide_addr[WIDE_ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_row_q <= '0;
      end else if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_rd_en;
      logic row_wr_en;

      assign row_rd_en = rd_en && (rd_row == ROW_W'(row));
      assign row_wr_en = wr_en && (wr_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_WORDS == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(rd_wide_addr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rd_data[row][column*MACRO_BITS+:MACRO_BITS]),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(wr_wide_addr[MACRO_ADDR_W-1:0]),
              .wdata_in(wide_wr_data[column*MACRO_BITS+:MACRO_BITS]),
              .wmask_in(wide_wr_mask[column*MACRO_BITS+:MACRO_BITS])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(row_rd_en),
              .raddr_in(rd_wide_addr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rd_data[row][column*MACRO_BITS+:MACRO_BITS]),
              .wclk(clk),
              .wen_in(row_wr_en),
              .waddr_in(wr_wide_addr[MACRO_ADDR_W-1:0]),
              .wdata_in(wide_wr_data[column*MACRO_BITS+:MACRO_BITS]),
              .wmask_in(wide_wr_mask[column*MACRO_BITS+:MACRO_BITS])
          );
        end
      end
    end

    // rows past the last macro read as zero
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_empty_row
      assign row_rd_data[row] = '0;
    end

    assign wide_rd_data = row_rd_data[rd_row_q];
    assign rd_data = wide_rd_data[DATA_W-1:0];
  end

  // verilog_format: off
  if (WORDS != 2 ** ADDR_W) begin : g_range_checks
    a_rd_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_addr <= ADDR_W'(WORDS - 1));
    a_wr_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_addr <= ADDR_W'(WORDS - 1));
  end
  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_en, wr_en}));

  // a read of the word being written returns its old contents, in both views
  if (!USE_MACROS) begin : g_array_checks
    a_read_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_en |=> rd_data === $past(g_array.addressed_word));
  end
  // verilog_format: on

endmodule
