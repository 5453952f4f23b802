module ppl_map_fv_dram
  import ppl_pkg::*;
#(
    parameter int unsigned READS = 8,
    parameter int unsigned WRITES = 4,
    localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES),
    localparam int unsigned BEAT_W = AXI_ADDR_W - BEAT_SHIFT,
    localparam int unsigned WORD_W = $clog2(BEAT_BYTES / (ENTRY_W / 8)),
    localparam int unsigned READ_PTR_W = $clog2(READS),
    localparam int unsigned WRITE_PTR_W = $clog2(WRITES)
) (
    input logic clk,
    input logic rst_n,

    input logic [BEAT_W-1:0] watched_beat,
    input logic [WORD_W-1:0] watched_word,
    input entry_t init_entry,
    output entry_t entry,

    input axi_req_t dram_req,
    output axi_rsp_t dram_rsp,

    // free choices of the memory: readiness, latency, landing time and responses
    input logic ar_free,
    input logic aw_free,
    input logic w_free,
    input logic r_free,
    input entry_t r_data_free,
    input logic [1:0] r_resp_free,
    input logic land_free,
    input logic b_free,
    input logic [1:0] b_resp_free
);

  // reads in flight, in order, each marked when it reads the watched beat
  logic [READ_PTR_W:0] read_count_q;
  logic [READ_PTR_W-1:0] read_head_q;
  logic [READ_PTR_W-1:0] read_tail_q;
  logic read_watched_q[READS];
  logic ar_take;
  logic r_take;

  assign ar_take = dram_req.ar_valid && dram_rsp.ar_ready;
  assign r_take  = dram_rsp.r_valid && dram_req.r_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q <= '0;
      read_head_q  <= '0;
      read_tail_q  <= '0;
    end else begin
      read_count_q <= read_count_q + (READ_PTR_W + 1)'(ar_take) - (READ_PTR_W + 1)'(r_take);
      if (ar_take) begin
        read_tail_q <= read_tail_q + 1'b1;
      end
      if (r_take) begin
        read_head_q <= read_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      read_watched_q[read_tail_q] <= dram_req.ar.addr[AXI_ADDR_W-1:BEAT_SHIFT] == watched_beat;
    end
  end

  // writes, address and data queued apart, land in order at a free time before their response
  logic [WRITE_PTR_W:0] aw_count_q;
  logic [WRITE_PTR_W-1:0] aw_head_q;
  logic [WRITE_PTR_W-1:0] aw_tail_q;
  logic aw_watched_q[WRITES];
  logic [WRITE_PTR_W:0] w_count_q;
  logic [WRITE_PTR_W-1:0] w_head_q;
  logic [WRITE_PTR_W-1:0] w_tail_q;
  logic w_hit_q[WRITES];
  entry_t w_value_q[WRITES];
  logic [WRITE_PTR_W+1:0] landed_q;
  logic aw_take;
  logic w_take;
  logic land;
  logic b_take;

  assign aw_take = dram_req.aw_valid && dram_rsp.aw_ready;
  assign w_take = dram_req.w_valid && dram_rsp.w_ready;
  assign land = land_free && (aw_count_q != '0) && (w_count_q != '0);
  assign b_take = dram_rsp.b_valid && dram_req.b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      aw_head_q <= '0;
      aw_tail_q <= '0;
      w_count_q <= '0;
      w_head_q <= '0;
      w_tail_q <= '0;
      landed_q <= '0;
    end else begin
      aw_count_q <= aw_count_q + (WRITE_PTR_W + 1)'(aw_take) - (WRITE_PTR_W + 1)'(land);
      w_count_q <= w_count_q + (WRITE_PTR_W + 1)'(w_take) - (WRITE_PTR_W + 1)'(land);
      landed_q <= landed_q + (WRITE_PTR_W + 2)'(land) - (WRITE_PTR_W + 2)'(b_take);
      if (aw_take) begin
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      if (w_take) begin
        w_tail_q <= w_tail_q + 1'b1;
      end
      if (land) begin
        aw_head_q <= aw_head_q + 1'b1;
        w_head_q  <= w_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_watched_q[aw_tail_q] <= dram_req.aw.addr[AXI_ADDR_W-1:BEAT_SHIFT] == watched_beat;
    end
    if (w_take) begin
      w_hit_q[w_tail_q]   <= dram_req.w.strb[watched_word*4+:4] != '0;
      w_value_q[w_tail_q] <= dram_req.w.data[watched_word*ENTRY_W+:ENTRY_W];
    end
  end

  // the watched entry
  entry_t entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= init_entry;
    end else if (land && aw_watched_q[aw_head_q] && w_hit_q[w_head_q]) begin
      entry_q <= w_value_q[w_head_q];
    end
  end

  assign entry = entry_q;

  // responses, offered only while taken so that nothing has to be held
  logic [AXI_DATA_W-1:0] r_data;

  always_comb begin
    r_data = {(AXI_DATA_W / ENTRY_W) {r_data_free}};
    if (read_watched_q[read_head_q]) begin
      r_data[watched_word*ENTRY_W+:ENTRY_W] = entry_q;
    end
  end

  always_comb begin
    dram_rsp = '0;
    dram_rsp.ar_ready = ar_free && (read_count_q < (READ_PTR_W + 1)'(READS));
    dram_rsp.aw_ready = aw_free && (aw_count_q < (WRITE_PTR_W + 1)'(WRITES));
    dram_rsp.w_ready = w_free && (w_count_q < (WRITE_PTR_W + 1)'(WRITES));
    dram_rsp.r_valid = r_free && (read_count_q != '0) && dram_req.r_ready;
    dram_rsp.r.data = r_data;
    dram_rsp.r.resp = r_resp_free;
    dram_rsp.r.last = 1'b1;
    dram_rsp.b_valid = b_free && (landed_q != '0) && dram_req.b_ready;
    dram_rsp.b.resp = b_resp_free;
  end

endmodule
