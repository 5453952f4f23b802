module ppl_blk_count
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD
) (
    input logic clk,
    input logic rst_n,
    input logic dec_valid,
    input sb_t dec_sb,
    input ppl_pkg::seq_t cur_seq,
    input logic set_valid,
    input sb_t set_sb,
    input vcount_t set_added,
    input logic clear_valid,
    input sb_t clear_sb,
    input logic query_valid,
    input sb_t query_sb,
    input logic query_bank_hit,
    input logic query_bank_closing,
    input vcount_t query_bank_count,
    input vcount_t query_bank_added,
    output logic query_rsp_valid,
    output vcount_t query_count,
    output logic empty_valid,
    output release_t empty
);

  localparam int unsigned WORDS = Cfg.superblocks;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned MAX_UNITS = Cfg.tlc_pages * die_count(Cfg) * ppl_pkg::UNITS_PER_PAGE;

  // The count of a closed superblock is added minus removed. Removals are counted in their own
  // memory so that a superblock closing can write its added count on a port the decrements never use.
  // Table reads have a copy of both memories, so that a run of decrements never holds them off.
  logic read;
  sb_t read_sb;
  vcount_t added_rd_data;
  vcount_t removed_rd_data;
  vcount_t query_added_rd_data;
  vcount_t query_removed_rd_data;
  logic added_wr;
  sb_t added_wr_sb;
  vcount_t added_wr_data;
  logic removed_wr;
  sb_t removed_wr_sb;
  vcount_t removed_wr_data;

  assign read = dec_valid;
  assign read_sb = dec_sb;

  ppl_ram_1r1w #(
      .WORDS (WORDS),
      .data_t(vcount_t),
      .MASK_W(1)
  ) u_added (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(read),
      .rd_addr(read_sb[ADDR_W-1:0]),
      .rd_data(added_rd_data),
      .wr_en(added_wr),
      .wr_addr(added_wr_sb[ADDR_W-1:0]),
      .wr_data(added_wr_data),
      .wr_mask(1'b1)
  );

  ppl_ram_1r1w #(
      .WORDS (WORDS),
      .data_t(vcount_t),
      .MASK_W(1)
  ) u_removed (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(read),
      .rd_addr(read_sb[ADDR_W-1:0]),
      .rd_data(removed_rd_data),
      .wr_en(removed_wr),
      .wr_addr(removed_wr_sb[ADDR_W-1:0]),
      .wr_data(removed_wr_data),
      .wr_mask(1'b1)
  );

  ppl_ram_1r1w #(
      .WORDS (WORDS),
      .data_t(vcount_t),
      .MASK_W(1)
  ) u_query_added (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(query_valid),
      .rd_addr(query_sb[ADDR_W-1:0]),
      .rd_data(query_added_rd_data),
      .wr_en(added_wr),
      .wr_addr(added_wr_sb[ADDR_W-1:0]),
      .wr_data(added_wr_data),
      .wr_mask(1'b1)
  );

  ppl_ram_1r1w #(
      .WORDS (WORDS),
      .data_t(vcount_t),
      .MASK_W(1)
  ) u_query_removed (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(query_valid),
      .rd_addr(query_sb[ADDR_W-1:0]),
      .rd_data(query_removed_rd_data),
      .wr_en(removed_wr),
      .wr_addr(removed_wr_sb[ADDR_W-1:0]),
      .wr_data(removed_wr_data),
      .wr_mask(1'b1)
  );

  // read stage
  logic stage_dec_q;
  logic stage_query_q;
  sb_t  stage_sb_q;
  sb_t  stage_query_sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_dec_q <= 1'b0;
      stage_query_q <= 1'b0;
      stage_sb_q <= '0;
      stage_query_sb_q <= '0;
    end else begin
      stage_dec_q   <= dec_valid;
      stage_query_q <= query_valid;
      if (read) begin
        stage_sb_q <= read_sb;
      end
      if (query_valid) begin
        stage_query_sb_q <= query_sb;
      end
    end
  end

  // update stage, forwarding the writes made in the cycle of the read
  logic last_added_valid_q;
  sb_t last_added_sb_q;
  vcount_t last_added_q;
  logic last_removed_valid_q;
  sb_t last_removed_sb_q;
  vcount_t last_removed_q;
  vcount_t added_now;
  vcount_t removed_now;
  vcount_t removed_next;

  assign added_now = (last_added_valid_q && last_added_sb_q == stage_sb_q) ? last_added_q : added_rd_data;
  assign removed_now = (last_removed_valid_q && last_removed_sb_q == stage_sb_q) ? last_removed_q : removed_rd_data;
  assign removed_next = removed_now + 1'b1;

  // A query counts the decrement in the update stage beside it, as the memories will after this cycle.
  vcount_t query_added_now;
  vcount_t query_removed_now;
  vcount_t query_removed;
  logic query_dec_hit;

  assign query_added_now = (last_added_valid_q && last_added_sb_q == stage_query_sb_q) ? last_added_q :
      query_added_rd_data;
  assign query_removed_now = (last_removed_valid_q && last_removed_sb_q == stage_query_sb_q) ? last_removed_q :
      query_removed_rd_data;
  assign query_dec_hit = stage_dec_q && stage_sb_q == stage_query_sb_q;
  assign query_removed = query_removed_now + vcount_t'(query_dec_hit);

  // A banked superblock holds its own count. One that is closing has stopped taking updates and
  // sends its decrements here before its added count is written, so its count is rebuilt from the bank.
  vcount_t query_added;
  vcount_t query_now;

  assign query_added = query_bank_closing ? query_bank_added : query_added_now;
  assign query_now = (query_bank_hit && !query_bank_closing) ? query_bank_count : query_added - query_removed;

  assign added_wr = set_valid || clear_valid;
  assign added_wr_sb = set_valid ? set_sb : clear_sb;
  assign added_wr_data = set_valid ? set_added : '0;
  assign removed_wr = stage_dec_q || clear_valid;
  assign removed_wr_sb = stage_dec_q ? stage_sb_q : clear_sb;
  assign removed_wr_data = stage_dec_q ? removed_next : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_added_valid_q <= 1'b0;
      last_added_sb_q <= '0;
      last_added_q <= '0;
      last_removed_valid_q <= 1'b0;
      last_removed_sb_q <= '0;
      last_removed_q <= '0;
    end else begin
      last_added_valid_q   <= added_wr;
      last_removed_valid_q <= removed_wr;
      if (added_wr) begin
        last_added_sb_q <= added_wr_sb;
        last_added_q <= added_wr_data;
      end
      if (removed_wr) begin
        last_removed_sb_q <= removed_wr_sb;
        last_removed_q <= removed_wr_data;
      end
    end
  end

  // results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_valid <= 1'b0;
      empty <= '0;
      query_rsp_valid <= 1'b0;
      query_count <= '0;
    end else begin
      empty_valid <= stage_dec_q && (added_now == removed_next);
      // the newest sequence is taken two cycles after the delta, when the log writer has numbered it
      if (stage_dec_q) begin
        empty.sb   <= stage_sb_q;
        empty.seq  <= cur_seq;
        empty.base <= removed_next;
      end
      query_rsp_valid <= stage_query_q;
      if (stage_query_q) begin
        query_count <= query_now;
      end
    end
  end

  a_dec_not_below_zero :
  assert property (@(posedge clk) disable iff (!rst_n) stage_dec_q |-> added_now != removed_now);
  a_dec_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_dec_q |-> added_now - removed_now <= ppl_pkg::VCOUNT_W'(MAX_UNITS));
  a_one_added_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(set_valid && clear_valid));
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> !dec_valid && !stage_dec_q && !query_valid);
  a_closing_is_banked :
  assert property (@(posedge clk) disable iff (!rst_n) query_bank_closing |-> query_bank_hit);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dec_valid, set_valid, clear_valid, query_valid}
  ));

endmodule
