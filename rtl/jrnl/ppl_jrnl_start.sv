module ppl_jrnl_start
  import ppl_jrnl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned LOG_SBS = Cfg.log_sb_count,
    localparam int unsigned INDEX_W = clog2_min1(LOG_SBS)
) (
    input logic clk,
    input logic rst_n,

    // pages in page number order: replayed by a mount, then durable in the writer
    input logic init,
    input logic feed_valid,
    input page_no_t feed_page_no,
    input ppl_pkg::seq_t feed_first_seq,
    input log_pos_t feed_pos,
    input logic feed_has_segment,
    input logic [ppl_pkg::SEG_W-1:0] feed_segment,
    input logic feed_summary,
    input logic announce,
    input logic live,
    input logic [INDEX_W-1:0] pending_index,

    output logic replay_valid,
    output page_no_t replay_page_no,
    output ppl_pkg::seq_t replay_seq,
    output log_pos_t replay_pos,
    output logic snaps_wanted,
    output logic summary_wanted,
    output logic [LOG_PAGES_W-1:0] unsnapped,
    output logic [ppl_pkg::SEG_W-1:0] next_segment
);

  localparam int unsigned SEGMENTS = segment_count(Cfg);
  localparam int unsigned ORD_W = 32;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(LOG_SBS - 1);
  localparam logic [ppl_pkg::SEG_W-1:0] LAST_SEGMENT = ppl_pkg::SEG_W'(SEGMENTS - 1);

  typedef logic [ORD_W-1:0] ord_t;

  function automatic logic [INDEX_W-1:0] next_index(logic [INDEX_W-1:0] index);
    return (index == LAST_INDEX) ? '0 : index + 1'b1;
  endfunction

  function automatic logic in_ring(logic [INDEX_W-1:0] index, logic [INDEX_W-1:0] from,
                                   logic [INDEX_W-1:0] to);
    return (from <= to) ? ((index >= from) && (index <= to)) : ((index >= from) || (index <= to));
  endfunction

  // Snapshots go round robin in log order, so ordinals count them and a superblock holds a needed
  // snapshot until the ordinal of its last one plus the segment count is durable. The format point
  // counts as ordinal zero of every segment in its superblock.
  ord_t ord_q;
  logic started_q;
  logic first_round_q;
  logic [INDEX_W-1:0] start_q;
  logic [INDEX_W-1:0] scan_q;
  page_no_t carry_q;
  logic [INDEX_W-1:0] last_index_q;
  logic summary_valid_q;
  logic [INDEX_W-1:0] summary_index_q;
  logic seg_seen_q;
  logic [ppl_pkg::SEG_W-1:0] last_segment_q;
  logic fed_q;

  logic [LOG_SBS-1:0] has_snap_q;
  ord_t [LOG_SBS-1:0] last_ord_q;
  logic [LOG_SBS-1:0] needed_q;

  // first and last durable page of each superblock; the first becomes the replay start
  logic [LOG_SBS-1:0] first_valid_q;
  page_no_t [LOG_SBS-1:0] first_page_no_q;
  page_no_t [LOG_SBS-1:0] last_page_no_q;
  ppl_pkg::seq_t [LOG_SBS-1:0] first_seq_q;
  log_pos_t [LOG_SBS-1:0] first_pos_q;

  logic [INDEX_W-1:0] feed_index;
  logic format_point;
  logic advance;
  logic commit;
  logic report_q;

  assign feed_index = feed_pos.index[INDEX_W-1:0];
  assign format_point = !started_q && (feed_page_no == '0);

  // The scan passes superblocks that hold nothing needed and no page still in flight. A rewrite
  // can leave a page in a superblock numbered above the first page of the next one, so the start
  // follows the scan only to a superblock whose first page is above every page behind it.
  assign advance = live && started_q && !fed_q && summary_valid_q && (scan_q != summary_index_q) &&
      !needed_q[scan_q] && first_valid_q[next_index(
      scan_q
  )] && !in_ring(
      pending_index, start_q, scan_q
  );
  assign commit = live && (start_q != scan_q) && (carry_q < first_page_no_q[scan_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_q <= '0;
      started_q <= 1'b0;
      first_round_q <= 1'b0;
      start_q <= '0;
      scan_q <= '0;
      carry_q <= '0;
      last_index_q <= '0;
      summary_valid_q <= 1'b0;
      summary_index_q <= '0;
      seg_seen_q <= 1'b0;
      last_segment_q <= '0;
      fed_q <= 1'b0;
      has_snap_q <= '0;
      last_ord_q <= '0;
      first_valid_q <= '0;
      first_page_no_q <= '0;
      last_page_no_q <= '0;
      first_seq_q <= '0;
      first_pos_q <= '0;
      report_q <= 1'b0;
    end else if (init) begin
      ord_q <= '0;
      started_q <= 1'b0;
      first_round_q <= 1'b0;
      summary_valid_q <= 1'b0;
      seg_seen_q <= 1'b0;
      fed_q <= 1'b0;
      has_snap_q <= '0;
      first_valid_q <= '0;
      report_q <= 1'b0;
    end else begin
      fed_q <= feed_valid;
      report_q <= commit || announce || (feed_valid && !started_q);

      // leave superblocks that hold nothing needed
      if (advance) begin
        scan_q <= next_index(scan_q);
        first_valid_q[scan_q] <= 1'b0;
        has_snap_q[scan_q] <= 1'b0;
        if (commit || (start_q == scan_q) || (last_page_no_q[scan_q] > carry_q)) begin
          carry_q <= last_page_no_q[scan_q];
        end
      end
      if (commit) begin
        start_q <= scan_q;
      end

      if (feed_valid) begin
        last_index_q <= feed_index;
        last_page_no_q[feed_index] <= feed_page_no;
        if (!started_q) begin
          started_q <= 1'b1;
          start_q <= feed_index;
          scan_q <= feed_index;
          first_round_q <= format_point;
        end
        if (!first_valid_q[feed_index] || !started_q) begin
          first_valid_q[feed_index] <= 1'b1;
          first_page_no_q[feed_index] <= feed_page_no;
          first_seq_q[feed_index] <= feed_first_seq;
          first_pos_q[feed_index] <= feed_pos;
          has_snap_q[feed_index] <= format_point;
          last_ord_q[feed_index] <= '0;
        end
        if (feed_has_segment) begin
          ord_q <= ord_q + 1'b1;
          has_snap_q[feed_index] <= 1'b1;
          last_ord_q[feed_index] <= ord_q + 1'b1;
          seg_seen_q <= 1'b1;
          last_segment_q <= feed_segment;
        end
        if (feed_summary) begin
          summary_valid_q <= 1'b1;
          summary_index_q <= feed_index;
        end
      end

      if (started_q && (ord_q >= ord_t'(SEGMENTS))) begin
        first_round_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      needed_q <= '0;
    end else begin
      for (int i = 0; i < LOG_SBS; i++) begin
        needed_q[i] <= has_snap_q[i] && ((ord_q - last_ord_q[i]) < ord_t'(SEGMENTS));
      end
    end
  end

  // the start, reported after each move and when the writer starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid <= 1'b0;
      replay_page_no <= '0;
      replay_seq <= '0;
      replay_pos <= '0;
    end else begin
      replay_valid <= report_q && started_q && !init;
      replay_page_no <= first_page_no_q[start_q];
      replay_seq <= first_seq_q[start_q];
      replay_pos <= first_pos_q[start_q];
    end
  end

  // demands on the writer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snaps_wanted <= 1'b0;
      summary_wanted <= 1'b0;
      unsnapped <= '0;
      next_segment <= '0;
    end else begin
      snaps_wanted <= started_q && needed_q[scan_q];
      summary_wanted <= started_q && summary_valid_q && (summary_index_q == scan_q) &&
          (last_index_q != scan_q);
      unsnapped <= first_round_q ? LOG_PAGES_W'(ord_t'(SEGMENTS) - ord_q) : '0;
      next_segment <= (!seg_seen_q || (last_segment_q == LAST_SEGMENT)) ? '0 : last_segment_q + 1'b1;
    end
  end

  a_scan_behind_frontier :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> scan_q != last_index_q);
  a_commit_to_first_page :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> first_valid_q[scan_q]);
  a_ordinals_in_round :
  assert property (@(posedge clk) disable iff (!rst_n) first_round_q |-> ord_q <= ord_t'(SEGMENTS));

endmodule
