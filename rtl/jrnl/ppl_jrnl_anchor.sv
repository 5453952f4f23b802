module ppl_jrnl_anchor
  import ppl_jrnl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned LOG_SBS = Cfg.log_sb_count,
    localparam int unsigned INDEX_W = clog2_min1(LOG_SBS)
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic start_format,
    input ppl_pkg::seq_t start_anchor_no,
    input logic [PAIR_W-1:0] start_pair,
    input logic [ppl_pkg::PAGE_W-1:0] start_page,
    input die_mask_t start_bad,
    input page_no_t start_replay_page_no,
    input ppl_pkg::seq_t start_replay_seq,
    input log_pos_t start_replay_pos,

    input ppl_pkg::unit_addr_t log_base,
    input logic [MOUNT_W-1:0] mount,
    input logic [ppl_pkg::SB_W-1:0] dump_sb,
    input logic dump_active,
    input die_mask_t [LOG_SBS-1:0] log_bad,
    input logic log_bad_changed,
    input die_mask_t [LOG_SBS-1:0] known_bad,
    input logic known_bad_grew,
    input logic evt_bad_valid,
    input logic [ppl_pkg::SB_W-1:0] evt_bad_sb,
    input logic [ppl_pkg::DIE_W-1:0] evt_bad_die,

    input logic replay_valid,
    input page_no_t replay_page_no,
    input ppl_pkg::seq_t replay_seq,
    input log_pos_t replay_pos,

    output logic req_valid,
    input logic req_ready,
    output logic [ppl_pkg::DIE_W-1:0] req_die,
    output logic [ppl_pkg::PAGE_W-1:0] req_page,
    output logic req_mirror,
    input logic sts_valid,
    input logic sts_mirror,
    input logic sts_ok,

    output logic erase_valid,
    input logic erase_ready,
    output die_mask_t erase_dies,
    input logic erase_done,
    input die_mask_t erase_failed,

    output logic burst_req,
    output logic [ppl_pkg::AXI_ADDR_W-1:0] burst_addr,
    input logic burst_gnt,
    output logic w_valid,
    input logic w_ready,
    output beat_t w_data,
    input logic b_done,

    output logic anchored_valid,
    output logic [INDEX_W-1:0] anchored_index,
    output logic durable,
    output logic stuck
);

  localparam int unsigned PAIRS = die_count(Cfg) / 2;
  localparam die_mask_t PRESENT = present_dies(Cfg);
  localparam int unsigned MASK_BYTES = LOG_SBS * DIE_MASK_W / 8;
  localparam int unsigned KNOWN_OFFSET = MASK_BYTES + CRC_W / 8;
  localparam int unsigned AREA_BYTES = 2 * KNOWN_OFFSET;
  localparam int unsigned AREA_BEATS = (AREA_BYTES + ppl_pkg::BEAT_BYTES - 1) / ppl_pkg::BEAT_BYTES;
  localparam int unsigned MASK_BEATS = (MASK_BYTES + ppl_pkg::BEAT_BYTES - 1) / ppl_pkg::BEAT_BYTES;
  localparam int unsigned MASK_LAST_BYTES = MASK_BYTES - (MASK_BEATS - 1) * ppl_pkg::BEAT_BYTES;
  localparam int unsigned AREA_W = AREA_BEATS * ppl_pkg::AXI_DATA_W;
  localparam int unsigned FEED_BEATS = 2 + 2 * MASK_BEATS;
  localparam int unsigned FEED_W = $clog2(FEED_BEATS + 1);
  localparam int unsigned UNIT_BEAT_W = $clog2(UNIT_BEATS + 1);
  localparam int unsigned UNIT_BURST_W = $clog2(UNIT_BURSTS + 1);
  localparam logic [ppl_pkg::PAGE_W-1:0] PAGES = ppl_pkg::PAGE_W'(Cfg.slc_pages);
  localparam logic [PAIR_W-1:0] LAST_PAIR = PAIR_W'(PAIRS - 1);
  localparam int unsigned BURST_SHIFT = $clog2(BURST_BYTES);
  localparam int unsigned BEATS_SHIFT = $clog2(BURST_BEATS);

  if (die_count(Cfg) < 4) begin : g_pair_check
    $error("anchors need at least two mirror pairs");
  end

  typedef enum logic [3:0] {
    ANC_IDLE,
    ANC_FEED,
    ANC_CRC,
    ANC_WRITE,
    ANC_ROLL,
    ANC_ERASE,
    ANC_ERASE_WAIT,
    ANC_PROGRAM,
    ANC_PROGRAM_WAIT
  } anchor_e;

  function automatic die_mask_t pair_dies(logic [PAIR_W-1:0] pair);
    die_mask_t mask;
    mask = '0;
    mask[{pair, 1'b0}] = 1'b1;
    mask[{pair, 1'b1}] = 1'b1;
    return mask;
  endfunction

  anchor_e state_q;
  logic running_q;

  // superblock 0 and the pair in use
  die_mask_t bad0_q;
  logic [PAIR_W-1:0] pair_q;
  logic [ppl_pkg::PAGE_W-1:0] page_q;
  logic [PAIR_W-1:0] durable_pair_q;
  logic has_durable_q;
  logic pair_bad;

  // latest replay start, and the one of the newest durable anchor
  page_no_t start_page_no_q;
  ppl_pkg::seq_t start_seq_q;
  log_pos_t start_pos_q;
  logic [INDEX_W-1:0] anchored_q;
  logic [INDEX_W-1:0] body_index_q;
  logic due_q;
  logic has_start_q;

  // content of the anchor being written
  ppl_pkg::anchor_t body_q;
  logic [AREA_W-1:0] area_q;
  ppl_pkg::seq_t anchor_no;
  ppl_pkg::seq_t anchor_no_next;
  logic capture;

  ppl_jrnl_counter #(
      .WIDTH(ppl_pkg::SEQ_W)
  ) u_number (
      .clk(clk),
      .rst_n(rst_n),
      .load(start),
      .load_value(start_anchor_no),
      .increment(capture),
      .value(anchor_no),
      .value_next(anchor_no_next)
  );

  // after a format there is no replay start until the first summary is durable
  assign capture = (state_q == ANC_IDLE) && running_q && due_q && has_start_q && !dump_active;

  // crc of the anchor body, then of each mask set
  logic [FEED_W-1:0] feed_q;
  logic feed_valid;
  beat_t feed_data;
  logic [CRC_BYTES_W-1:0] feed_bytes;
  logic feed_last;
  logic crc_out_valid;
  logic [CRC_W-1:0] crc_out;
  logic [1:0] crc_seen_q;

  always_comb begin
    feed_valid = state_q == ANC_FEED;
    feed_data  = '0;
    feed_bytes = CRC_BYTES_W'(ppl_pkg::BEAT_BYTES);
    feed_last  = 1'b0;
    if (feed_q == '0) begin
      feed_data = beat_t'(body_q);
    end else if (feed_q == FEED_W'(1)) begin
      feed_data  = beat_t'(body_q >> ppl_pkg::AXI_DATA_W);
      feed_bytes = CRC_BYTES_W'(CRC_LAST_BYTES);
      feed_last  = 1'b1;
    end else if (feed_q < FEED_W'(2 + MASK_BEATS)) begin
      feed_data = beat_t'(area_q >> (32'(feed_q - FEED_W'(2)) * ppl_pkg::AXI_DATA_W));
      if (feed_q == FEED_W'(1 + MASK_BEATS)) begin
        feed_bytes = CRC_BYTES_W'(MASK_LAST_BYTES);
        feed_last  = 1'b1;
      end
    end else begin
      feed_data = beat_t'(area_q >> (KNOWN_OFFSET * 8 + 32'(feed_q - FEED_W'(2 + MASK_BEATS)) *
          ppl_pkg::AXI_DATA_W));
      if (feed_q == FEED_W'(FEED_BEATS - 1)) begin
        feed_bytes = CRC_BYTES_W'(MASK_LAST_BYTES);
        feed_last  = 1'b1;
      end
    end
  end

  ppl_crc32c #(
      .DATA_W(ppl_pkg::AXI_DATA_W)
  ) u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(feed_valid),
      .in_data(feed_data),
      .in_bytes(feed_bytes),
      .in_last(feed_last),
      .out_valid(crc_out_valid),
      .out_crc(crc_out)
  );

  // the anchor unit, written in bursts straight from the registers
  logic [UNIT_BURST_W-1:0] granted_q;
  logic [UNIT_BURST_W-1:0] written_q;
  logic [ UNIT_BEAT_W-1:0] sent_q;
  logic [ UNIT_BEAT_W-1:0] area_beat;

  assign burst_req = (state_q == ANC_WRITE) && (granted_q != UNIT_BURST_W'(UNIT_BURSTS));
  assign burst_addr = {log_base, UNIT_SHIFT'(0)} + ppl_pkg::AXI_ADDR_W'(ANCHOR_BUFFER * ppl_pkg::LOG_PAGE_BYTES) +
      (ppl_pkg::AXI_ADDR_W'(granted_q) << BURST_SHIFT);
  assign w_valid = (state_q == ANC_WRITE) && ((UNIT_BEAT_W + 1)'(sent_q) <
      ((UNIT_BEAT_W + 1)'(granted_q) << BEATS_SHIFT));
  assign area_beat = sent_q - UNIT_BEAT_W'(2);

  always_comb begin
    if (sent_q == '0) begin
      w_data = beat_t'(body_q);
    end else if (sent_q == UNIT_BEAT_W'(1)) begin
      w_data = beat_t'(body_q >> ppl_pkg::AXI_DATA_W);
    end else if (sent_q < UNIT_BEAT_W'(2 + AREA_BEATS)) begin
      w_data = beat_t'(area_q >> (32'(area_beat) * ppl_pkg::AXI_DATA_W));
    end else begin
      w_data = '0;
    end
  end

  // next good pair, one candidate per cycle
  logic [PAIR_W-1:0] cand_q;
  logic [PAIR_W-1:0] cand_next;
  logic [PAIR_W:0] tried_q;
  logic cand_good;
  die_mask_t cand_dies;

  assign cand_next = (cand_q == LAST_PAIR) ? '0 : cand_q + 1'b1;
  assign cand_dies = pair_dies(cand_q);
  assign cand_good = ((cand_dies & (bad0_q | ~PRESENT)) == '0) && !(has_durable_q && (cand_q == durable_pair_q));
  assign pair_bad = (pair_dies(pair_q) & (bad0_q | ~PRESENT)) != '0;

  // requests for the two mirrors
  logic [MIRRORS-1:0] issued_q;
  logic [MIRRORS-1:0] returned_q;
  logic [MIRRORS-1:0] failed_q;

  assign req_valid = (state_q == ANC_PROGRAM) && (issued_q != '1) && !pair_bad;
  assign req_mirror = issued_q[0];
  assign req_die = {pair_q, req_mirror};
  assign req_page = page_q;

  assign erase_valid = (state_q == ANC_ERASE) && !dump_active;
  assign erase_dies = cand_dies;

  assign durable = running_q && has_durable_q;

  // state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ANC_IDLE;
      running_q <= 1'b0;
      bad0_q <= '0;
      pair_q <= '0;
      page_q <= '0;
      durable_pair_q <= '0;
      has_durable_q <= 1'b0;
      has_start_q <= 1'b0;
      body_index_q <= '0;
      start_page_no_q <= '0;
      start_seq_q <= '0;
      start_pos_q <= '0;
      anchored_q <= '0;
      due_q <= 1'b0;
      body_q <= '0;
      area_q <= '0;
      feed_q <= '0;
      crc_seen_q <= '0;
      granted_q <= '0;
      written_q <= '0;
      sent_q <= '0;
      cand_q <= '0;
      tried_q <= '0;
      issued_q <= '0;
      returned_q <= '0;
      failed_q <= '0;
      anchored_valid <= 1'b0;
      anchored_index <= '0;
      stuck <= 1'b0;
    end else if (start) begin
      state_q <= ANC_IDLE;
      running_q <= 1'b1;
      bad0_q <= start_bad;
      pair_q <= start_pair;
      page_q <= start_page;
      durable_pair_q <= start_pair;
      has_durable_q <= !start_format;
      has_start_q <= !start_format;
      start_page_no_q <= start_replay_page_no;
      start_seq_q <= start_replay_seq;
      start_pos_q <= start_replay_pos;
      anchored_q <= start_replay_pos.index[INDEX_W-1:0];
      due_q <= 1'b0;
    end else begin
      anchored_valid <= 1'b0;
      if (evt_bad_valid && (evt_bad_sb == '0)) begin
        bad0_q[evt_bad_die] <= 1'b1;
      end
      if (replay_valid) begin
        has_start_q <= 1'b1;
        start_page_no_q <= replay_page_no;
        start_seq_q <= replay_seq;
        start_pos_q <= replay_pos;
        if ((replay_pos.index[INDEX_W-1:0] != anchored_q) || !has_durable_q) begin
          due_q <= 1'b1;
        end
      end
      if (log_bad_changed || known_bad_grew) begin
        due_q <= 1'b1;
      end
      if (b_done) begin
        written_q <= written_q + 1'b1;
      end
      if (burst_gnt) begin
        granted_q <= granted_q + 1'b1;
      end
      if (w_valid && w_ready) begin
        sent_q <= sent_q + 1'b1;
      end
      if (crc_out_valid) begin
        crc_seen_q <= crc_seen_q + 1'b1;
        if (crc_seen_q == '0) begin
          body_q.crc <= crc_out;
        end else if (crc_seen_q == 2'd1) begin
          area_q[MASK_BYTES*8+:32] <= crc_out;
        end else begin
          area_q[(KNOWN_OFFSET+MASK_BYTES)*8+:32] <= crc_out;
        end
      end
      if (req_valid && req_ready) begin
        issued_q[req_mirror] <= 1'b1;
      end
      if (sts_valid) begin
        returned_q[sts_mirror] <= 1'b1;
        if (!sts_ok) begin
          failed_q[sts_mirror] <= 1'b1;
          bad0_q[{pair_q, sts_mirror}] <= 1'b1;
        end
      end
      case (state_q)
        ANC_IDLE: begin
          if (capture) begin
            state_q <= ANC_FEED;
            due_q <= 1'b0;
            feed_q <= '0;
            crc_seen_q <= '0;
            body_q <= '0;
            body_q.magic <= ppl_pkg::PAGE_MAGIC;
            body_q.ptype <= ppl_pkg::PG_ANCHOR;
            body_q.version <= 16'(PAGE_VERSION);
            body_q.anchor_no <= anchor_no_next;
            body_q.mount <= mount;
            body_q.start_page_no <= start_page_no_q;
            body_q.start_seq <= start_seq_q;
            body_q.start_sb <= 16'(start_pos_q.index) + 16'(Cfg.log_sb_first);
            body_q.start_page <= 16'(start_pos_q.page);
            body_q.start_die <= 16'(start_pos_q.die);
            body_q.log_sb_first <= 16'(Cfg.log_sb_first);
            body_q.log_sb_count <= 16'(Cfg.log_sb_count);
            body_q.dump_sb <= 16'(dump_sb);
            area_q <= '0;
            area_q[MASK_BYTES*8-1:0] <= log_bad;
            area_q[KNOWN_OFFSET*8+:MASK_BYTES*8] <= known_bad;
            body_index_q <= start_pos_q.index[INDEX_W-1:0];
          end
        end
        ANC_FEED: begin
          feed_q <= feed_q + 1'b1;
          if (feed_q == FEED_W'(FEED_BEATS - 1)) begin
            state_q <= ANC_CRC;
          end
        end
        ANC_CRC: begin
          if (crc_out_valid && crc_seen_q == 2'd2) begin
            state_q <= ANC_WRITE;
            granted_q <= '0;
            written_q <= '0;
            sent_q <= '0;
          end
        end
        ANC_WRITE: begin
          if (written_q == UNIT_BURST_W'(UNIT_BURSTS)) begin
            if ((page_q == PAGES) || pair_bad) begin
              state_q <= ANC_ROLL;
              cand_q  <= pair_q;
              tried_q <= '0;
            end else begin
              state_q <= ANC_PROGRAM;
              issued_q <= '0;
              returned_q <= '0;
              failed_q <= '0;
            end
          end
        end
        ANC_ROLL: begin
          // a pair is tried only once per roll, and the one holding the newest durable anchor never
          if (tried_q != '0 && cand_good) begin
            state_q <= ANC_ERASE;
          end else if (tried_q == (PAIR_W + 1)'(PAIRS)) begin
            stuck <= 1'b1;
          end else begin
            cand_q  <= cand_next;
            tried_q <= tried_q + 1'b1;
          end
        end
        ANC_ERASE: begin
          if (erase_valid && erase_ready) begin
            state_q <= ANC_ERASE_WAIT;
          end
        end
        ANC_ERASE_WAIT: begin
          if (erase_done) begin
            bad0_q <= bad0_q | (erase_failed & cand_dies);
            if ((erase_failed & cand_dies) != '0) begin
              state_q <= ANC_ROLL;
              tried_q <= '0;
            end else begin
              state_q <= ANC_PROGRAM;
              pair_q <= cand_q;
              page_q <= '0;
              issued_q <= '0;
              returned_q <= '0;
              failed_q <= '0;
            end
          end
        end
        ANC_PROGRAM: begin
          // a die reported bad after the erase stops the pair before its remaining mirror is issued
          if ((issued_q == '1) || pair_bad) begin
            state_q <= ANC_PROGRAM_WAIT;
          end
        end
        ANC_PROGRAM_WAIT: begin
          if (returned_q == issued_q) begin
            if ((issued_q == '1) && (failed_q == '0)) begin
              state_q <= ANC_IDLE;
              page_q <= page_q + 1'b1;
              durable_pair_q <= pair_q;
              has_durable_q <= 1'b1;
              anchored_q <= body_index_q;
              anchored_valid <= 1'b1;
              anchored_index <= body_index_q;
            end else begin
              state_q <= ANC_ROLL;
              cand_q  <= pair_q;
              tried_q <= '0;
            end
          end
        end
        default: state_q <= ANC_IDLE;
      endcase
    end
  end

  logic req_waiting;

  assign req_waiting = req_valid && !req_ready;

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_waiting |=> req_valid && $stable(
      {req_die, req_page}
  ));
  a_erase_held :
  assert property (@(posedge clk) disable iff (!rst_n) erase_valid && !erase_ready |=> $stable(
      erase_dies
  ));
  a_never_erase_durable :
  assert property (@(posedge clk) disable iff (!rst_n) erase_valid |-> !(has_durable_q && cand_q == durable_pair_q));
  a_number_steps :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> anchor_no_next == anchor_no + 1'b1);
  a_pair_good :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !bad0_q[req_die] && PRESENT[req_die]);
  a_page_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> page_q < PAGES);
  a_crc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) crc_out_valid |-> state_q inside {ANC_FEED, ANC_CRC});
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ));
  a_status_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sts_valid |-> issued_q[sts_mirror] && !returned_q[sts_mirror]);

endmodule
