module ppl_jrnl_stage
  import ppl_jrnl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic wr_en,
    input logic wr_bank,
    input logic [STAGE_ADDR_W-1:0] wr_addr,
    input beat_t wr_data,

    input logic [BANKS-1:0] rd_en,
    input logic [BANKS-1:0][STAGE_ADDR_W-1:0] rd_addr,
    output beat_t [BANKS-1:0] rd_data,

    input logic ext_en,
    input logic ext_write,
    input logic ext_bank,
    input logic [STAGE_ADDR_W-1:0] ext_addr,
    input beat_t ext_wr_data,
    input logic ext_rd_en,
    input logic ext_rd_bank,
    input logic [STAGE_ADDR_W-1:0] ext_rd_addr,
    output beat_t ext_rd_data
);

  logic ext_rd_bank_q;
  logic [BANKS-1:0] enable;
  logic [BANKS-1:0] write;
  logic [BANKS-1:0][STAGE_ADDR_W-1:0] addr;
  beat_t [BANKS-1:0] data;
  beat_t [BANKS-1:0] ram_rd_data;

  // recovery owns the banks while the log is not running
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    always_comb begin
      enable[b] = 1'b0;
      write[b]  = 1'b0;
      addr[b]   = rd_addr[b];
      data[b]   = wr_data;
      if (!running) begin
        data[b] = ext_wr_data;
        if (ext_rd_en && (ext_rd_bank == 1'(b))) begin
          enable[b] = 1'b1;
          addr[b]   = ext_rd_addr;
        end else begin
          enable[b] = ext_en && (ext_bank == 1'(b));
          write[b]  = ext_write;
          addr[b]   = ext_addr;
        end
      end else if (wr_en && (wr_bank == 1'(b))) begin
        enable[b] = 1'b1;
        write[b]  = 1'b1;
        addr[b]   = wr_addr;
      end else begin
        enable[b] = rd_en[b];
      end
    end

    ppl_ram_1p #(
        .WORDS (STAGE_WORDS),
        .data_t(beat_t)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .enable(enable[b]),
        .write(write[b]),
        .addr(addr[b]),
        .wr_data(data[b]),
        .rd_data(ram_rd_data[b])
    );

    assign rd_data[b] = ram_rd_data[b];
  end

  // bank of the last external read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_rd_bank_q <= 1'b0;
    end else if (ext_rd_en) begin
      ext_rd_bank_q <= ext_rd_bank;
    end else if (ext_en && !ext_write) begin
      ext_rd_bank_q <= ext_bank;
    end
  end

  assign ext_rd_data = ram_rd_data[ext_rd_bank_q];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    a_no_collision :
    assert property (@(posedge clk) disable iff (!rst_n) running && wr_en && (wr_bank == 1'(b)) |-> !rd_en[b]);
  end
  a_ext_idle_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> !ext_en && !ext_rd_en);
  a_ext_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) ext_en && ext_rd_en |-> ext_bank != ext_rd_bank);
  // the read data has one source, so the write port may not read while the read port is used
  a_ext_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ext_en && ext_rd_en |-> ext_write);

endmodule
