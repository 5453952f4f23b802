module ppl_rcv_scan
  import ppl_rcv_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter int unsigned BURSTS_IN_FLIGHT = 4
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic stop,
    input ppl_pkg::unit_addr_t map_base,

    // map reads
    output logic ar_valid,
    input logic ar_ready,
    output logic [ppl_pkg::AXI_ADDR_W-1:0] ar_addr,
    output logic [7:0] ar_len,
    input logic r_valid,
    output logic r_ready,
    input logic [ppl_pkg::AXI_DATA_W-1:0] r_data,
    input logic r_last,
    input logic r_error,

    // valid counts, one superblock at a time
    output logic count_valid,
    input logic count_ready,
    output logic [ppl_pkg::SB_W-1:0] count_sb,
    output logic [ppl_pkg::VCOUNT_W-1:0] count_value,

    output logic done,
    output logic dram_error,
    output logic quiet
);

  localparam int unsigned SBS = Cfg.superblocks;
  localparam int unsigned SB_INDEX_W = clog2_min1(SBS);
  localparam int unsigned BEATS = fill_beats(Cfg);
  localparam int unsigned BURSTS = fill_bursts(Cfg);
  localparam int unsigned LAST_BEATS = BEATS - (BURSTS - 1) * FILL_BURST_BEATS;
  localparam int unsigned LAST_ENTRIES = Cfg.lpas - (BEATS - 1) * ENTRIES_PER_BEAT;
  localparam int unsigned BURST_W = clog2_min1(BURSTS + 1);
  localparam int unsigned BEAT_W = clog2_min1(BEATS + 1);
  localparam int unsigned FLIGHT_W = $clog2(BURSTS_IN_FLIGHT + 1);
  localparam int unsigned ENTRY_INDEX_W = $clog2(ENTRIES_PER_BEAT);

  typedef enum logic [2:0] {
    SC_IDLE,
    SC_CLEAR,
    SC_READ,
    SC_SETTLE,
    SC_OUT,
    SC_DRAIN
  } scan_state_e;

  typedef logic [ppl_pkg::VCOUNT_W-1:0] count_t;

  scan_state_e state_q;
  logic [SB_INDEX_W:0] sb_q;

  // burst reads of the map, ahead of the counting
  logic ar_valid_q;
  logic [BURST_W-1:0] bursts_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic [BEAT_W-1:0] beats_q;
  logic ar_fire;
  logic r_fire;
  logic stopping;

  assign stopping = stop && (state_q != SC_IDLE);
  assign ar_valid = ar_valid_q;
  assign ar_fire  = ar_valid_q && ar_ready;
  assign ar_addr  = {map_base, 12'b0} + ppl_pkg::AXI_ADDR_W'({bursts_q, 9'b0});
  assign ar_len   = (32'(bursts_q) == BURSTS - 1) ? 8'(LAST_BEATS - 1) : 8'(FILL_BURST_BEATS - 1);

  // one entry a cycle from the held beat
  logic held_q;
  logic [ppl_pkg::AXI_DATA_W-1:0] beat_q;
  logic [ENTRY_INDEX_W-1:0] entry_q;
  logic held_last_beat_q;
  logic [ppl_pkg::ENTRY_W-1:0] entry;
  // a count needs only the superblock of a PPA
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::ppa_t entry_ppa;
  /* verilator lint_on UNUSEDSIGNAL */
  logic entry_live;
  logic entry_counts;
  logic entry_done;

  assign entry = beat_q[entry_q*ppl_pkg::ENTRY_W+:ppl_pkg::ENTRY_W];
  assign entry_ppa = ppl_pkg::entry_ppa(entry);
  assign entry_live = !held_last_beat_q || (32'(entry_q) < LAST_ENTRIES);
  assign entry_counts = held_q && entry_live && ppl_pkg::entry_is_ppa(
      entry
  ) && (32'(entry_ppa.sb) < SBS);
  assign entry_done = held_q && (&entry_q);
  assign r_ready = (state_q == SC_READ || state_q == SC_DRAIN) && (!held_q || entry_done);
  assign r_fire = r_valid && r_ready;

  logic out_read_q;

  // count RAM: read in one cycle, add and write in the next, the write forwarded to a
  // read of the same superblock in that cycle
  logic add_valid_q;
  logic [SB_INDEX_W-1:0] add_sb_q;
  logic wrote_valid_q;
  logic [SB_INDEX_W-1:0] wrote_sb_q;
  count_t wrote_value_q;
  count_t ram_value;
  count_t sum;
  logic ram_rd_en;
  logic [SB_INDEX_W-1:0] ram_rd_addr;
  logic ram_wr_en;
  logic [SB_INDEX_W-1:0] ram_wr_addr;
  count_t ram_wr_data;

  assign sum = ((wrote_valid_q && wrote_sb_q == add_sb_q) ? wrote_value_q : ram_value) + 1'b1;

  always_comb begin
    ram_rd_en   = 1'b0;
    ram_rd_addr = entry_ppa.sb[SB_INDEX_W-1:0];
    ram_wr_en   = 1'b0;
    ram_wr_addr = add_sb_q;
    ram_wr_data = sum;
    if (state_q == SC_CLEAR) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = SB_INDEX_W'(sb_q);
      ram_wr_data = '0;
    end else if (state_q == SC_OUT) begin
      ram_rd_en   = (32'(sb_q) < SBS) && !count_valid && !out_read_q;
      ram_rd_addr = SB_INDEX_W'(sb_q);
    end else begin
      ram_rd_en = entry_counts && !stopping;
      ram_wr_en = add_valid_q;
    end
  end

  ppl_ram_1r1w #(
      .WORDS (SBS),
      .data_t(count_t),
      .MASK_W(1)
  ) u_counts (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_value),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(1'b1)
  );

  // results: a count shows the cycle after its read, and the next read waits for its transfer

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SC_IDLE;
      sb_q <= '0;
      ar_valid_q <= 1'b0;
      bursts_q <= '0;
      flight_q <= '0;
      beats_q <= '0;
      held_q <= 1'b0;
      entry_q <= '0;
      held_last_beat_q <= 1'b0;
      add_valid_q <= 1'b0;
      add_sb_q <= '0;
      wrote_valid_q <= 1'b0;
      wrote_sb_q <= '0;
      wrote_value_q <= '0;
      out_read_q <= 1'b0;
      count_valid <= 1'b0;
      count_sb <= '0;
      count_value <= '0;
      dram_error <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;

      if (ar_fire) begin
        ar_valid_q <= 1'b0;
        bursts_q   <= bursts_q + 1'b1;
      end else if ((state_q == SC_READ) && !ar_valid_q && !stopping && (32'(bursts_q) < BURSTS) &&
                   (32'(flight_q) < BURSTS_IN_FLIGHT)) begin
        ar_valid_q <= 1'b1;
      end
      flight_q <= flight_q + FLIGHT_W'(ar_fire) - FLIGHT_W'(r_fire && r_last);

      if (held_q) begin
        entry_q <= entry_q + 1'b1;
        if (entry_done) begin
          held_q <= 1'b0;
        end
      end
      if (r_fire) begin
        held_q <= !stopping;
        beat_q <= r_data;
        entry_q <= '0;
        beats_q <= beats_q + 1'b1;
        held_last_beat_q <= 32'(beats_q) == BEATS - 1;
        if (r_error) begin
          dram_error <= 1'b1;
        end
      end

      add_valid_q <= ram_rd_en && (state_q == SC_READ || state_q == SC_SETTLE);
      add_sb_q <= entry_ppa.sb[SB_INDEX_W-1:0];
      wrote_valid_q <= ram_wr_en && (state_q != SC_CLEAR);
      wrote_sb_q <= ram_wr_addr;
      wrote_value_q <= sum;

      if (count_valid && count_ready) begin
        count_valid <= 1'b0;
      end
      out_read_q <= (state_q == SC_OUT) && ram_rd_en;
      if (out_read_q) begin
        count_valid <= 1'b1;
        count_sb <= ppl_pkg::SB_W'(sb_q - 1'b1);
        count_value <= ram_value;
      end

      case (state_q)
        SC_IDLE: begin
          if (start) begin
            state_q <= SC_CLEAR;
            sb_q <= '0;
            bursts_q <= '0;
            beats_q <= '0;
            dram_error <= 1'b0;
          end
        end

        SC_CLEAR: begin
          if (32'(sb_q) == SBS - 1) begin
            state_q <= SC_READ;
          end
          sb_q <= sb_q + 1'b1;
        end

        SC_READ: begin
          if (stopping) begin
            state_q <= SC_DRAIN;
          end else if ((32'(beats_q) == BEATS) && !held_q) begin
            state_q <= SC_SETTLE;
            sb_q <= '0;
          end
        end

        SC_SETTLE: begin
          if (!add_valid_q) begin
            state_q <= SC_OUT;
          end
        end

        SC_OUT: begin
          if (stopping) begin
            state_q <= SC_DRAIN;
          end else if (ram_rd_en) begin
            sb_q <= sb_q + 1'b1;
          end
          if ((32'(sb_q) == SBS) && count_valid && count_ready) begin
            state_q <= SC_IDLE;
            done <= 1'b1;
          end
        end

        // bursts already asked for still land, then the scan ends without a result
        SC_DRAIN: begin
          if (!ar_valid_q && (flight_q == '0) && !held_q && !count_valid) begin
            state_q <= SC_IDLE;
          end
        end

        default: state_q <= SC_IDLE;
      endcase
    end
  end

  assign quiet = (state_q == SC_IDLE) && !ar_valid_q && (flight_q == '0);

  ppl_handshake_check #(
      .payload_t(logic [ppl_pkg::SB_W+ppl_pkg::VCOUNT_W-1:0])
  ) u_count_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(count_valid),
      .ready(count_ready),
      .payload({count_sb, count_value})
  );

  // verilog_format: off
  a_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> flight_q != '0);
  a_hold_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> !held_q || entry_done);
  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rd_en && state_q == SC_OUT |-> 32'(sb_q) < SBS);
  // verilog_format: on

endmodule
