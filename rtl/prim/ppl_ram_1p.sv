module ppl_ram_1p #(
    parameter int unsigned WORDS = 64,
    parameter type data_t = logic [31:0],
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic write,
    input logic [ADDR_W-1:0] addr,
    input data_t wr_data,
    output data_t rd_data
);

  localparam int unsigned DATA_W = $bits(data_t);
`ifdef PPL_SRAM_MACROS
  localparam int unsigned MEMORY_BITS = WORDS * DATA_W;
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACROS = MEMORY_BITS > MACRO_MIN_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (WORDS < 2) begin : g_words_check
    $error("ppl_ram_1p needs at least two words");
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
        logic hit;

        assign hit = addr == ADDR_W'(OFFSET);

        always_ff @(posedge clk) begin
          if (enable && write && hit) begin
            memory <= wr_bits;
          end
        end

        assign segment_word[k] = hit ? memory : '0;
      end else begin : g_words
        localparam int unsigned TOP_W = (k < ADDR_W) ? ADDR_W - k : 1;

        logic [DATA_W-1:0] memory[2**k];
        logic [k-1:0] index;
        logic hit;

        assign index = addr[k-1:0];

        if (k < ADDR_W) begin : g_part
          assign hit = addr[ADDR_W-1:ADDR_W-TOP_W] == TOP_W'(OFFSET >> k);
        end else begin : g_whole
          assign hit = 1'b1;
        end

        always_ff @(posedge clk) begin
          if (enable && write && hit) begin
            memory[index] <= wr_bits;
          end
        end

        assign segment_word[k] = hit ? memory[index] : '0;
      end
    end

    // the word under the address, also for the read-first check
    logic [DATA_W-1:0] addressed_word;

    always_comb begin
      addressed_word = '0;
      for (int unsigned k = 0; k <= ADDR_W; k++) begin
        addressed_word |= segment_word[k];
      end
    end

    always_ff @(posedge clk) begin
      if (enable) begin
        read_q <= addressed_word;
      end
    end

    assign rd_data = read_q;
  end else begin : g_macros
    // macro shape by width and depth
    typedef enum int unsigned {
      MACRO_256X32,
      MACRO_2048X39,
      MACRO_128X64,
      MACRO_64X256,
      MACRO_256X256
    } macro_e;

    localparam macro_e MACRO =
        (DATA_W <= 32 && WORDS <= 256) ? MACRO_256X32 :
        (DATA_W <= 39) ? MACRO_2048X39 :
        (DATA_W <= 64) ? MACRO_128X64 :
        (WORDS <= 64) ? MACRO_64X256 : MACRO_256X256;
    localparam int unsigned MACRO_WORDS =
        (MACRO == MACRO_2048X39) ? 2048 :
        (MACRO == MACRO_128X64) ? 128 :
        (MACRO == MACRO_64X256) ? 64 : 256;
    localparam int unsigned MACRO_BITS =
        (MACRO == MACRO_256X32) ? 32 :
        (MACRO == MACRO_2048X39) ? 39 :
        (MACRO == MACRO_128X64) ? 64 : 256;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned COLUMNS = (DATA_W + MACRO_BITS - 1) / MACRO_BITS;
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_W;
    localparam int unsigned WIDE_ADDR_W = (ROWS > 1) ? ROW_W + MACRO_ADDR_W : MACRO_ADDR_W;
    localparam int unsigned WIDE_DATA_W = COLUMNS * MACRO_BITS;

    logic [WIDE_ADDR_W-1:0] wide_addr;
    logic [ROW_W-1:0] row_select;
    logic [ROW_W-1:0] row_q;
    logic [WIDE_DATA_W-1:0] wide_wr_data;
    logic [WIDE_DATA_W-1:0] row_rd_data[ROW_SLOTS];
    // the padding columns above the data width are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_DATA_W-1:0] wide_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      wide_addr = '0;
      wide_addr[ADDR_W-1:0] = addr;
      wide_wr_data = '0;
      wide_wr_data[DATA_W-1:0] = wr_bits;
    end

    if (ROWS > 1) begin : g_rows
      assign row_select = wide_addr[WIDE_ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row_select = '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_q <= '0;
      end else if (enable) begin
        row_q <= row_select;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = enable && (row_select == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO == MACRO_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(write),
              .addr_in(wide_addr[MACRO_ADDR_W-1:0]),
              .wd_in(wide_wr_data[column*MACRO_BITS+:MACRO_BITS]),
              .rd_out(row_rd_data[row][column*MACRO_BITS+:MACRO_BITS])
          );
        end else if (MACRO == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(write),
              .addr_in(wide_addr[MACRO_ADDR_W-1:0]),
              .wd_in(wide_wr_data[column*MACRO_BITS+:MACRO_BITS]),
              .rd_out(row_rd_data[row][column*MACRO_BITS+:MACRO_BITS])
          );
        end else if (MACRO == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(write),
              .addr_in(wide_addr[MACRO_ADDR_W-1:0]),
              .wd_in(wide_wr_data[column*MACRO_BITS+:MACRO_BITS]),
              .rd_out(row_rd_data[row][column*MACRO_BITS+:MACRO_BITS])
          );
        end else if (MACRO == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(write),
              .addr_in(wide_addr[MACRO_ADDR_W-1:0]),
              .wd_in(wide_wr_data[column*MACRO_BITS+:MACRO_BITS]),
              .rd_out(row_rd_data[row][column*MACRO_BITS+:MACRO_BITS])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(row_enable),
              .we_in(write),
              .addr_in(wide_addr[MACRO_ADDR_W-1:0]),
              .wd_in(wide_wr_data[column*MACRO_BITS+:MACRO_BITS]),
              .rd_out(row_rd_data[row][column*MACRO_BITS+:MACRO_BITS])
          );
        end
      end
    end

    // rows past the last macro read as zero
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_empty_row
      assign row_rd_data[row] = '0;
    end

    assign wide_rd_data = row_rd_data[row_q];
    assign rd_data = wide_rd_data[DATA_W-1:0];
  end

  // verilog_format: off
  if (WORDS != 2 ** ADDR_W) begin : g_range_checks
    a_addr_range :
    assert property (@(posedge clk) disable iff (!rst_n) enable |-> addr <= ADDR_W'(WORDS - 1));
  end
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(enable) && (enable -> !$isunknown(write)));

  // a write also reads, so the read data after a write is the old word, in both views
  if (!USE_MACROS) begin : g_array_checks
    a_read_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        enable |=> rd_data === $past(g_array.addressed_word));
  end
  // verilog_format: on

endmodule
