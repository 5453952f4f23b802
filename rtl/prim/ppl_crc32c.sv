module ppl_crc32c #(
    parameter int unsigned DATA_W = 256,
    localparam int unsigned BEAT_BYTES = DATA_W / 8,
    localparam int unsigned BYTES_W = $clog2(BEAT_BYTES + 1),
    localparam int unsigned CRC_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic [DATA_W-1:0] in_data,
    input logic [BYTES_W-1:0] in_bytes,
    input logic in_last,
    output logic out_valid,
    output logic [CRC_W-1:0] out_crc
);

  localparam logic [CRC_W-1:0] POLY = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [CRC_W-1:0] CRC_XOR_OUT = 32'hFFFF_FFFF;
  localparam int unsigned SHIFT_W = $clog2(DATA_W + 1);
  localparam int unsigned LOW_POWERS = BYTES_W / 2;

  if (DATA_W % 32 != 0) begin : g_width_check
    $error("ppl_crc32c needs a data width that is a multiple of 32");
  end

  // row j of a matrix lists the input bits that feed crc bit j
  typedef logic [CRC_W-1:0][DATA_W-1:0] data_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;
  typedef state_matrix_t [BYTES_W-1:0] power_table_t;

  // one step of the reflected register with a zero input bit
  function automatic logic [CRC_W-1:0] step_zero(logic [CRC_W-1:0] value);
    return (value >> 1) ^ (value[0] ? POLY : '0);
  endfunction

  // a data bit alone loads the polynomial, then steps over the bits after it
  function automatic data_matrix_t data_matrix();
    data_matrix_t rows;
    logic [CRC_W-1:0] column;
    rows   = '0;
    column = POLY;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      for (int j = 0; j < CRC_W; j++) begin
        rows[j][i] = column[j];
      end
      column = step_zero(column);
    end
    return rows;
  endfunction

  // the register after a number of zero bits
  function automatic state_matrix_t advance_matrix(int unsigned bits);
    state_matrix_t rows;
    logic [CRC_W-1:0] column;
    rows = '0;
    for (int j = 0; j < CRC_W; j++) begin
      column = '0;
      column[j] = 1'b1;
      for (int unsigned n = 0; n < bits; n++) begin
        column = step_zero(column);
      end
      for (int k = 0; k < CRC_W; k++) begin
        rows[k][j] = column[k];
      end
    end
    return rows;
  endfunction

  // advance by 8, 16, 32 ... bits, one per bit of a byte count
  function automatic power_table_t power_table();
    power_table_t table_rows;
    for (int p = 0; p < BYTES_W; p++) begin
      table_rows[p] = advance_matrix(8 << p);
    end
    return table_rows;
  endfunction

  localparam data_matrix_t DATA_ROWS = data_matrix();
  localparam state_matrix_t BEAT_ROWS = advance_matrix(DATA_W);
  localparam power_table_t POWER_ROWS = power_table();

  function automatic logic [CRC_W-1:0] apply_data(logic [DATA_W-1:0] value);
    logic [CRC_W-1:0] result;
    for (int j = 0; j < CRC_W; j++) begin
      result[j] = ^(DATA_ROWS[j] & value);
    end
    return result;
  endfunction

  function automatic logic [CRC_W-1:0] apply_state(state_matrix_t rows, logic [CRC_W-1:0] value);
    logic [CRC_W-1:0] result;
    for (int j = 0; j < CRC_W; j++) begin
      result[j] = ^(rows[j] & value);
    end
    return result;
  endfunction

  // align: valid bytes move to the top of the beat, so the zero bytes below them add nothing
  logic align_valid_q;
  logic align_last_q;
  logic [BYTES_W-1:0] align_bytes_q;
  logic [DATA_W-1:0] align_data_q;
  logic [SHIFT_W-1:0] align_shift;

  assign align_shift = SHIFT_W'(BEAT_BYTES - in_bytes) << 3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_valid_q <= 1'b0;
      align_last_q  <= 1'b0;
      align_bytes_q <= '0;
    end else begin
      align_valid_q <= in_valid && !clear;
      if (in_valid) begin
        align_last_q  <= in_last;
        align_bytes_q <= in_bytes;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      align_data_q <= in_data << align_shift;
    end
  end

  // beat contribution from a zero register
  logic part_valid_q;
  logic part_last_q;
  logic [BYTES_W-1:0] part_bytes_q;
  logic [CRC_W-1:0] part_crc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_q <= 1'b0;
      part_last_q  <= 1'b0;
      part_bytes_q <= '0;
      part_crc_q   <= '0;
    end else begin
      part_valid_q <= align_valid_q && !clear;
      if (align_valid_q) begin
        part_last_q  <= align_last_q;
        part_bytes_q <= align_bytes_q;
        part_crc_q   <= apply_data(align_data_q);
      end
    end
  end

  // running value over the full beats of a message
  logic [CRC_W-1:0] running_q;
  logic fold_last;

  assign fold_last = part_valid_q && part_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= CRC_INIT;
    end else if (clear || fold_last) begin
      running_q <= CRC_INIT;
    end else if (part_valid_q) begin
      running_q <= apply_state(BEAT_ROWS, running_q) ^ part_crc_q;
    end
  end

  // finish: advance the running value over the last beat's bytes, in two halves
  logic low_valid_q;
  logic [BYTES_W-1:0] low_bytes_q;
  logic [CRC_W-1:0] low_state_q;
  logic [CRC_W-1:0] low_part_q;
  logic [CRC_W-1:0] low_state;

  always_comb begin
    low_state = running_q;
    for (int p = 0; p < LOW_POWERS; p++) begin
      if (part_bytes_q[p]) begin
        low_state = apply_state(POWER_ROWS[p], low_state);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid_q <= 1'b0;
      low_bytes_q <= '0;
      low_state_q <= '0;
      low_part_q  <= '0;
    end else begin
      low_valid_q <= fold_last && !clear;
      if (fold_last) begin
        low_bytes_q <= part_bytes_q;
        low_state_q <= low_state;
        low_part_q  <= part_crc_q;
      end
    end
  end

  logic [CRC_W-1:0] high_state;

  always_comb begin
    high_state = low_state_q;
    for (int p = LOW_POWERS; p < BYTES_W; p++) begin
      if (low_bytes_q[p]) begin
        high_state = apply_state(POWER_ROWS[p], high_state);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_crc   <= '0;
    end else begin
      out_valid <= low_valid_q && !clear;
      if (low_valid_q) begin
        out_crc <= high_state ^ low_part_q ^ CRC_XOR_OUT;
      end
    end
  end

  // verilog_format: off
  a_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_bytes <= BYTES_W'(BEAT_BYTES));
  a_partial_only_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_last |-> in_bytes == BYTES_W'(BEAT_BYTES));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({clear, in_valid}) && (in_valid -> !$isunknown({in_last, in_bytes})));
  // verilog_format: on

endmodule
