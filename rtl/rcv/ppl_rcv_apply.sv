module ppl_rcv_apply
  import ppl_rcv_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    parameter type summary_t = ppl_pkg::summary_entry_t,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t,
    parameter int unsigned SIDE_DEPTH = 32,
    parameter int unsigned GATE_ENTRIES = 64,
    localparam int unsigned LOG_SBS = Cfg.log_sb_count
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic stop,
    input ppl_pkg::unit_addr_t map_base,
    input logic [31:0] cycle,

    // checked pages, and the oldest beat still needed of the one being applied
    input logic page_valid,
    input checked_page_t page,
    output logic page_done,
    output logic hold_valid,
    output ring_pos_t hold_pos,
    output logic tap_valid,
    output logic tap_first,

    // staging SRAM, read side
    output logic stage_rd_en,
    output logic stage_rd_bank,
    output logic [PAGE_BEAT_W-1:0] stage_rd_addr,
    input logic [ppl_pkg::AXI_DATA_W-1:0] stage_rd_data,

    // segment copies into the map
    output logic aw_valid,
    input logic aw_ready,
    output logic [ppl_pkg::AXI_ADDR_W-1:0] aw_addr,
    output logic [7:0] aw_len,
    output logic w_valid,
    input logic w_ready,
    output logic [ppl_pkg::AXI_DATA_W-1:0] w_data,
    output logic w_last,
    input logic b_valid,
    input logic b_error,

    // replay writes
    output logic rq_valid,
    input logic rq_ready,
    output map_req_t rq_req,
    input logic map_rsp_valid,
    // only the source of a retired operation is needed
    /* verilator lint_off UNUSEDSIGNAL */
    input map_rsp_t map_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic replay_written,

    // block manager
    output logic imp_valid,
    input logic imp_ready,
    output logic [ppl_pkg::SB_W-1:0] imp_sb,
    output summary_t imp_entry,
    output logic bevt_apply_valid,
    input logic bevt_apply_ready,
    output blk_evt_t bevt_apply,

    // what replay found
    output logic [31:0] pages,
    output logic [31:0] records,
    output logic [31:0] cycles,
    output ppl_pkg::seq_t next_seq,
    output logic summary_counts,
    output die_mask_t sb0_bad,
    output die_mask_t [LOG_SBS-1:0] log_bad,
    output logic dram_error,
    output logic idle
);

  localparam int unsigned SEG_BEATS = segment_beats(Cfg);
  localparam int unsigned SEG_ENTRIES = Cfg.segment_entries;
  localparam int unsigned SEG_SHIFT = $clog2(SEG_ENTRIES);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned GATE_W = $clog2(GATE_ENTRIES);
  localparam int unsigned ISSUE_W = 16;
  localparam int unsigned BEAT_FIFO = 4;
  localparam int unsigned W_FIFO = 4;
  localparam int unsigned LOG_INDEX_W = clog2_min1(LOG_SBS);
  localparam int unsigned BEAT_COUNT_W = PAGE_BEAT_W + 1;
  localparam logic [ppl_pkg::SB_W-1:0] LOG_FIRST = ppl_pkg::SB_W'(Cfg.log_sb_first);
  localparam int unsigned LOG_LAST = Cfg.log_sb_first + Cfg.log_sb_count;
  localparam logic [ppl_pkg::SB_W-1:0] LOG_END = ppl_pkg::SB_W'(LOG_LAST);
  localparam logic [63:0] LPAS = 64'(Cfg.lpas);
  localparam int unsigned SEQ_LOW_W = 32;
  localparam int unsigned SEQ_HIGH_W = ppl_pkg::SEQ_W - SEQ_LOW_W;
  localparam int unsigned SEQ_SUM_W = SEQ_LOW_W + 1;

  if ((1 << SEG_SHIFT) != SEG_ENTRIES || GATE_ENTRIES != (1 << GATE_W)) begin : g_shift_check
    $error("segment entries and gate entries must be powers of two");
  end

  typedef logic [ISSUE_W-1:0] issue_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;

  // a replay write waiting in a queue
  typedef struct packed {
    ppl_pkg::lpa_t   lpa;
    ppl_pkg::entry_t entry;
  } replay_t;

  typedef enum logic [1:0] {
    AP_IDLE,
    AP_PREP,
    AP_BODY,
    AP_FINISH
  } apply_state_e;

  typedef enum logic [1:0] {
    CP_IDLE,
    CP_GATE,
    CP_RUN
  } copy_state_e;

  apply_state_e state_q;
  copy_state_e copy_q;
  // the first sequence and the record count of a page are used when it starts
  /* verilator lint_off UNUSEDSIGNAL */
  checked_page_t page_q;
  /* verilator lint_on UNUSEDSIGNAL */
  ring_pos_t base_q;
  beat_count_t copy_beats_q;
  beat_count_t page_seg_beats_q;
  beat_count_t body_end_q;
  beat_count_t read_q;
  beat_count_t copy_read_q;
  ring_pos_t read_pos_q;
  ring_pos_t copy_pos_q;
  logic [RECORD_COUNT_W-1:0] item_limit_q;

  // page layout: entries past the last LPA are not copied
  logic [63:0] seg_first_lpa;
  logic [63:0] seg_left;
  beat_count_t seg_beats;
  beat_count_t body_first;
  beat_count_t body_end;
  logic [RECORD_COUNT_W-1:0] item_limit;

  assign seg_first_lpa = 64'(page.segment) << SEG_SHIFT;
  assign seg_left = LPAS - seg_first_lpa;

  always_comb begin
    seg_beats = '0;
    if (page.segment_valid && (seg_first_lpa < LPAS)) begin
      if (seg_left >= 64'(SEG_ENTRIES)) begin
        seg_beats = BEAT_COUNT_W'(SEG_BEATS);
      end else begin
        seg_beats =
            BEAT_COUNT_W'((seg_left + 64'(ENTRIES_PER_BEAT - 1)) >> $clog2(ENTRIES_PER_BEAT));
      end
    end
    if (page.ptype == 2'(ppl_pkg::PG_SUMMARY)) begin
      body_first = '0;
      item_limit = RECORD_COUNT_W'(Cfg.superblocks);
    end else if (page.ptype == 2'(ppl_pkg::PG_COMMIT)) begin
      body_first = '0;
      item_limit = '0;
    end else begin
      body_first = page.segment_valid ? BEAT_COUNT_W'(SEG_BEATS) : '0;
      item_limit = page.record_count;
    end
  end

  // the check stored exactly these beats of the page, from its base in the ring
  assign body_end = used_beats(Cfg, page.ptype, page.segment_valid, page.record_count);

  // Replay writes issued, retired and answered, and the newest one of each class of segments.
  // The map retires a replay when its write is taken, before the response, so only the count of
  // responses tells which writes have landed. Responses of one ID come in issue order.
  issue_t issued_q;
  issue_t retired_q;
  issue_t landed_q;
  logic [GATE_ENTRIES-1:0] gate_valid_q;
  issue_t gate_issue_q[GATE_ENTRIES];
  logic gate_need_valid_q;
  issue_t gate_need_q;
  logic rq_fire;
  logic replay_retire;
  logic gate_open;
  logic [GATE_W-1:0] page_class;
  logic [GATE_W-1:0] out_class;

  assign rq_fire = rq_valid && rq_ready;
  assign replay_retire = map_rsp_valid && (map_rsp.src == ppl_pkg::MSRC_REPLAY);
  assign page_class = GATE_W'(page_q.segment);
  assign gate_open = !gate_need_valid_q ||
      !(landed_q - gate_need_q >= issue_t'(1 << (ISSUE_W - 1)));

  // staging reads: the copy takes the port when its data queue has room, the records otherwise
  logic read_pending_q;
  logic read_to_w_q;
  beat_count_t read_index_q;
  logic [$clog2(W_FIFO+1)-1:0] w_count;
  logic [$clog2(BEAT_FIFO+1)-1:0] beat_count;
  logic w_in_ready;
  logic beat_in_ready;
  logic read_segment;
  logic read_body;

  assign read_segment = (copy_q == CP_RUN) && (copy_read_q != copy_beats_q) &&
      (32'(w_count) + 32'(read_pending_q && read_to_w_q) < W_FIFO);
  assign read_body = (state_q == AP_BODY) && !read_segment && (read_q != body_end_q) &&
      (32'(beat_count) + 32'(read_pending_q && !read_to_w_q) < BEAT_FIFO);
  assign stage_rd_en = read_segment || read_body;
  assign stage_rd_bank = read_segment ? copy_pos_q[PAGE_BEAT_W] : read_pos_q[PAGE_BEAT_W];
  assign stage_rd_addr = read_segment ? copy_pos_q[PAGE_BEAT_W-1:0] : read_pos_q[PAGE_BEAT_W-1:0];

  // segment writes: addresses run ahead of the data
  // The address and length of the next burst are kept in registers, so that no sum runs to the
  // DRAM port.
  logic aw_valid_q;
  beat_count_t aw_beat_q;
  beat_count_t w_beat_q;
  logic [15:0] b_owed_q;
  logic [ppl_pkg::AXI_ADDR_W-1:0] aw_addr_q;
  logic [7:0] aw_len_q;
  beat_count_t aw_beat_next;
  logic aw_fire;
  logic w_fire;
  logic w_fifo_valid;
  logic w_fifo_last;
  logic seg_owed_q;
  logic [31:0] side_segment_q;
  logic copy_end;

  function automatic logic [7:0] burst_len(beat_count_t left);
    return (left >= BEAT_COUNT_W'(BURST_BEATS)) ? 8'(BURST_BEATS - 1) : 8'(left - 1'b1);
  endfunction

  assign aw_beat_next = aw_beat_q + BEAT_COUNT_W'(aw_len_q) + 1'b1;
  assign aw_valid = aw_valid_q;
  assign aw_addr = aw_addr_q;
  assign aw_len = aw_len_q;
  assign aw_fire = aw_valid_q && aw_ready;
  assign copy_end = (copy_q == CP_RUN) && !aw_valid_q && (aw_beat_q == copy_beats_q) &&
      (w_beat_q == copy_beats_q) && (b_owed_q == '0);

  ppl_fifo #(
      .DEPTH (W_FIFO),
      .data_t(logic [ppl_pkg::AXI_DATA_W:0])
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending_q && read_to_w_q),
      .in_ready(w_in_ready),
      .in_data({read_index_q + 1'b1 == copy_beats_q || read_index_q[3:0] == 4'hF, stage_rd_data}),
      .out_valid(w_fifo_valid),
      .out_ready(w_fire),
      .out_data({w_fifo_last, w_data}),
      .count(w_count)
  );

  // data is shown only for a burst whose address has transferred, as the arbiter takes it
  assign w_valid = w_fifo_valid && (w_beat_q < aw_beat_q);
  assign w_last  = w_fifo_last;
  assign w_fire  = w_valid && w_ready;

  // body beats, split into items of 16 bytes
  logic beat_valid;
  logic [ppl_pkg::AXI_DATA_W-1:0] beat_data;
  logic beat_pop;
  logic half_q;
  logic [RECORD_COUNT_W-1:0] item_q;
  logic item_valid;
  logic [ppl_pkg::RECORD_W-1:0] item;
  logic item_take;

  ppl_fifo #(
      .DEPTH (BEAT_FIFO),
      .data_t(logic [ppl_pkg::AXI_DATA_W-1:0])
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending_q && !read_to_w_q),
      .in_ready(beat_in_ready),
      .in_data(stage_rd_data),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data(beat_data),
      .count(beat_count)
  );

  assign item_valid = beat_valid && (item_q < item_limit_q);
  assign item = half_q ? beat_data[ppl_pkg::AXI_DATA_W-1:ppl_pkg::RECORD_W] :
      beat_data[ppl_pkg::RECORD_W-1:0];
  assign beat_pop = beat_valid && ((item_take && (half_q || (item_q + 1'b1 == item_limit_q))) ||
                                   (item_q >= item_limit_q));

  // items: map deltas to the replay queue, block events and summary entries to the block manager
  // sequence numbers were checked, and replay writes only the new entry
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::rec_delta_t delta_record;
  ppl_pkg::rec_block_t block_record;
  /* verilator lint_on UNUSEDSIGNAL */
  summary_t summary_item;
  logic is_log;
  logic is_summary;
  logic is_delta;
  logic is_event;
  logic [31:0] item_segment;
  logic delta_in_range;
  logic to_side;
  logic direct_in_ready;
  logic side_in_ready;
  logic blk_in_ready;
  logic side_valid;
  logic direct_valid;
  logic blk_push;
  logic delta_push;
  replay_t delta_item;

  assign delta_record = ppl_pkg::rec_delta_t'(item);
  assign block_record = ppl_pkg::rec_block_t'(item);
  assign summary_item = summary_t'(item);
  assign is_log = page_q.ptype == 2'(ppl_pkg::PG_LOG);
  assign is_summary = page_q.ptype == 2'(ppl_pkg::PG_SUMMARY);
  assign is_delta = is_log && (delta_record.rtype == ppl_pkg::REC_MAP_DELTA);
  assign is_event = is_log && (block_record.rtype >= ppl_pkg::REC_SB_OPEN) &&
      (block_record.rtype <= ppl_pkg::REC_SB_RETIRED);
  assign delta_in_range = 64'(delta_record.lpa) < LPAS;
  assign item_segment = delta_record.lpa >> SEG_SHIFT;
  assign to_side = (seg_owed_q || side_valid) && (item_segment == side_segment_q);
  assign delta_item = '{lpa: ppl_pkg::LPA_W'(delta_record.lpa), entry: delta_record.new_entry};
  assign delta_push = item_valid && is_delta && delta_in_range && !stop &&
      (to_side ? side_in_ready : direct_in_ready);
  assign blk_push = item_valid && (is_event || is_summary) && !stop && blk_in_ready;
  assign item_take = item_valid && (stop || delta_push || blk_push ||
                                    !((is_delta && delta_in_range) || is_event || is_summary));

  // replay requests: records in the segment still to be copied wait in the side queue
  replay_t side_head;
  replay_t direct_head;
  logic side_pop;
  logic direct_pop;
  logic out_valid_q;
  replay_t out_q;
  logic out_load;

  ppl_fifo #(
      .DEPTH (SIDE_DEPTH),
      .data_t(replay_t)
  ) u_side (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(delta_push && to_side),
      .in_ready(side_in_ready),
      .in_data(delta_item),
      .out_valid(side_valid),
      .out_ready(side_pop),
      .out_data(side_head),
      .count()
  );

  ppl_fifo #(
      .DEPTH (4),
      .data_t(replay_t)
  ) u_direct (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(delta_push && !to_side),
      .in_ready(direct_in_ready),
      .in_data(delta_item),
      .out_valid(direct_valid),
      .out_ready(direct_pop),
      .out_data(direct_head),
      .count()
  );

  assign out_load   = !out_valid_q || rq_fire;
  assign side_pop   = out_load && side_valid && !seg_owed_q;
  assign direct_pop = out_load && direct_valid && !side_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else if (out_load) begin
      out_valid_q <= side_pop || direct_pop;
      out_q <= side_pop ? side_head : direct_head;
    end
  end

  always_comb begin
    rq_req = '0;
    rq_req.op = ppl_pkg::MOP_REPLAY;
    rq_req.src = ppl_pkg::MSRC_REPLAY;
    rq_req.lpa = out_q.lpa;
    rq_req.ppa = out_q.entry;
  end

  assign rq_valid  = out_valid_q;
  assign out_class = GATE_W'(out_q.lpa >> SEG_SHIFT);

  // block manager queue, kept in log order across imports and events
  typedef struct packed {
    logic is_event;
    logic [ppl_pkg::SB_W-1:0] sb;
    summary_t entry;
    blk_evt_t evt;
  } blk_item_t;

  blk_item_t blk_in;
  blk_item_t blk_head;
  logic blk_valid;
  logic blk_pop;

  always_comb begin
    blk_in = '0;
    blk_in.is_event = is_event;
    blk_in.sb = ppl_pkg::SB_W'(item_q);
    blk_in.entry = summary_item;
    blk_in.evt.rtype = block_record.rtype;
    blk_in.evt.sb = ppl_pkg::SB_W'(block_record.sb);
    blk_in.evt.die = ppl_pkg::DIE_W'(block_record.die);
    blk_in.evt.stream = ppl_pkg::STREAM_W'(block_record.stream);
    blk_in.evt.slc = block_record.mode[0];
    blk_in.evt.count = ppl_pkg::ECOUNT_W'(block_record.count);
  end

  ppl_fifo #(
      .DEPTH (4),
      .data_t(blk_item_t)
  ) u_blk (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(blk_push),
      .in_ready(blk_in_ready),
      .in_data(blk_in),
      .out_valid(blk_valid),
      .out_ready(blk_pop),
      .out_data(blk_head),
      .count()
  );

  assign imp_valid = blk_valid && !blk_head.is_event;
  assign imp_sb = blk_head.sb;
  assign imp_entry = blk_head.entry;
  assign bevt_apply_valid = blk_valid && blk_head.is_event;
  assign bevt_apply = blk_head.evt;
  assign blk_pop = blk_head.is_event ? bevt_apply_valid && bevt_apply_ready :
      imp_valid && imp_ready;

  // page sequence
  logic page_start;
  logic prep_clear;
  logic body_end_seen;

  assign page_start = page_valid && (state_q == AP_IDLE) && !stop && !clear;
  assign tap_valid = page_start;
  assign prep_clear = !seg_owed_q && !side_valid && !direct_valid && !out_valid_q;
  assign body_end_seen = (state_q == AP_BODY) && (read_q == body_end_q) && !read_pending_q &&
      !beat_valid && (copy_q != CP_GATE) && (copy_read_q == copy_beats_q);

  // commit page and summary of this recovery
  // only the summary fields of the commit record decide the counts
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::commit_rec_t commit_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic last_commit_q;
  logic summary_seen_q;
  logic [ppl_pkg::PAGENO_W-1:0] summary_page_q;
  logic [31:0] summary_mount_q;
  logic [31:0] commit_mount_q;
  logic [31:0] first_cycle_q;
  logic any_page_q;
  logic b_error_q;

  assign tap_first = !any_page_q;

  // The sequence after a page is added in two register stages, the low half with its carry
  // first, since the whole 64-bit add in one cycle missed the clock.
  logic [SEQ_SUM_W-1:0] next_low_q;
  logic [SEQ_HIGH_W-1:0] next_high_q;
  logic next_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_low_q <= '0;
      next_high_q <= '0;
      next_owed_q <= 1'b0;
      next_seq <= '0;
    end else begin
      next_owed_q <= page_start;
      if (page_start) begin
        next_low_q  <= SEQ_SUM_W'(page.first_seq[SEQ_LOW_W-1:0]) + SEQ_SUM_W'(page.record_count);
        next_high_q <= page.first_seq[ppl_pkg::SEQ_W-1:SEQ_LOW_W];
      end
      if (next_owed_q) begin
        next_seq <= {next_high_q + SEQ_HIGH_W'(next_low_q[SEQ_LOW_W]), next_low_q[SEQ_LOW_W-1:0]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AP_IDLE;
      copy_q <= CP_IDLE;
      page_q <= '0;
      base_q <= '0;
      copy_beats_q <= '0;
      page_seg_beats_q <= '0;
      body_end_q <= '0;
      read_q <= '0;
      copy_read_q <= '0;
      read_pos_q <= '0;
      copy_pos_q <= '0;
      item_limit_q <= '0;
      read_pending_q <= 1'b0;
      read_to_w_q <= 1'b0;
      read_index_q <= '0;
      aw_valid_q <= 1'b0;
      aw_beat_q <= '0;
      w_beat_q <= '0;
      b_owed_q <= '0;
      aw_addr_q <= '0;
      aw_len_q <= burst_len('0);
      seg_owed_q <= 1'b0;
      side_segment_q <= '0;
      half_q <= 1'b0;
      item_q <= '0;
      issued_q <= '0;
      retired_q <= '0;
      landed_q <= '0;
      gate_valid_q <= '0;
      gate_need_valid_q <= 1'b0;
      gate_need_q <= '0;
      commit_q <= '0;
      last_commit_q <= 1'b0;
      summary_seen_q <= 1'b0;
      summary_page_q <= '0;
      summary_mount_q <= '0;
      commit_mount_q <= '0;
      first_cycle_q <= '0;
      any_page_q <= 1'b0;
      b_error_q <= 1'b0;
      pages <= '0;
      records <= '0;
      cycles <= '0;
      sb0_bad <= '0;
      log_bad <= '0;
    end else begin
      read_pending_q <= stage_rd_en;
      read_to_w_q <= read_segment;
      read_index_q <= copy_read_q;
      if (read_segment) begin
        copy_read_q <= copy_read_q + 1'b1;
        copy_pos_q  <= copy_pos_q + 1'b1;
      end
      if (read_body) begin
        read_q <= read_q + 1'b1;
        read_pos_q <= read_pos_q + 1'b1;
      end

      // segment copy: it waits for older replay writes of its class, then runs beside the records
      if (aw_fire) begin
        aw_beat_q  <= aw_beat_next;
        aw_valid_q <= aw_beat_next != copy_beats_q;
        aw_addr_q  <= aw_addr_q + ppl_pkg::AXI_ADDR_W'({BEAT_COUNT_W'(aw_len_q) + 1'b1, 5'b0});
        aw_len_q   <= burst_len(copy_beats_q - aw_beat_next);
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      b_owed_q <= b_owed_q + 16'(aw_fire) - 16'(b_valid);
      if (b_valid && b_error) begin
        b_error_q <= 1'b1;
      end
      case (copy_q)
        CP_GATE: begin
          if (stop) begin
            copy_q <= CP_IDLE;
            seg_owed_q <= 1'b0;
            copy_read_q <= copy_beats_q;
          end else if (gate_open) begin
            copy_q <= CP_RUN;
            aw_valid_q <= 1'b1;
          end
        end
        CP_RUN: begin
          if (copy_end) begin
            copy_q <= CP_IDLE;
            seg_owed_q <= 1'b0;
          end
        end
        default: begin
        end
      endcase

      // replay writes
      if (rq_fire) begin
        issued_q <= issued_q + 1'b1;
        gate_valid_q[out_class] <= 1'b1;
      end
      if (replay_retire) begin
        retired_q <= retired_q + 1'b1;
      end
      if (replay_written) begin
        landed_q <= landed_q + 1'b1;
      end

      // items
      if (item_take) begin
        item_q <= item_q + 1'b1;
        half_q <= !half_q;
        if (is_log && (is_delta || is_event)) begin
          records <= records + 1'b1;
        end
      end
      if (beat_pop) begin
        half_q <= 1'b0;
      end
      if (blk_push && is_summary) begin
        if (blk_in.sb == '0) begin
          sb0_bad <= summary_item.bad_dies;
        end
        if ((blk_in.sb >= LOG_FIRST) && (blk_in.sb < LOG_END)) begin
          log_bad[LOG_INDEX_W'(blk_in.sb-LOG_FIRST)] <= summary_item.bad_dies;
        end
      end
      if (blk_push && is_event && (block_record.rtype == ppl_pkg::REC_DIE_BAD)) begin
        if (blk_in.evt.sb == '0) begin
          sb0_bad[blk_in.evt.die] <= 1'b1;
        end
        if ((blk_in.evt.sb >= LOG_FIRST) && (blk_in.evt.sb < LOG_END)) begin
          log_bad[LOG_INDEX_W'(blk_in.evt.sb-LOG_FIRST)][blk_in.evt.die] <= 1'b1;
        end
      end
      if (read_pending_q && !read_to_w_q && (page_q.ptype == 2'(ppl_pkg::PG_COMMIT))) begin
        commit_q <= ppl_pkg::commit_rec_t'(stage_rd_data);
      end

      case (state_q)
        AP_IDLE: begin
          if (clear) begin
            pages <= '0;
            records <= '0;
            cycles <= '0;
            any_page_q <= 1'b0;
            last_commit_q <= 1'b0;
            summary_seen_q <= 1'b0;
            gate_valid_q <= '0;
            issued_q <= '0;
            retired_q <= '0;
            landed_q <= '0;
            b_error_q <= 1'b0;
            sb0_bad <= '0;
            log_bad <= '0;
          end else if (page_start) begin
            page_q <= page;
            base_q <= page.base;
            page_seg_beats_q <= seg_beats;
            body_end_q <= body_end;
            item_limit_q <= item_limit;
            read_q <= body_first;
            read_pos_q <= page.base + ring_pos_t'(body_first);
            item_q <= '0;
            half_q <= 1'b0;
            if (!any_page_q) begin
              first_cycle_q <= cycle;
            end
            any_page_q <= 1'b1;
            state_q <= (seg_beats != '0) ? AP_PREP : AP_BODY;
          end
        end

        // a copy starts behind the one before it, once older records are all in the map
        // pipeline, so the class table names the last replay write it must wait for
        AP_PREP: begin
          if (stop) begin
            state_q <= AP_BODY;
          end else if (prep_clear) begin
            state_q <= AP_BODY;
            copy_q <= CP_GATE;
            copy_beats_q <= page_seg_beats_q;
            copy_read_q <= '0;
            copy_pos_q <= base_q;
            aw_beat_q <= '0;
            w_beat_q <= '0;
            seg_owed_q <= 1'b1;
            side_segment_q <= page_q.segment;
            gate_need_valid_q <= gate_valid_q[page_class];
            gate_need_q <= gate_issue_q[page_class];
            aw_addr_q <= {map_base, 12'b0} +
                ppl_pkg::AXI_ADDR_W'(64'(page_q.segment) * 64'(segment_bytes(
                Cfg
            )));
            aw_len_q <= burst_len(page_seg_beats_q);
          end
        end

        AP_BODY: begin
          if (body_end_seen) begin
            state_q <= AP_FINISH;
          end
        end

        // the bank is released after its last read, and the page counts once applied
        AP_FINISH: begin
          state_q <= AP_IDLE;
          pages <= pages + 1'b1;
          cycles <= cycle - first_cycle_q;
          last_commit_q <= page_q.ptype == 2'(ppl_pkg::PG_COMMIT);
          if (page_q.ptype == 2'(ppl_pkg::PG_SUMMARY)) begin
            summary_seen_q  <= 1'b1;
            summary_page_q  <= page_q.page_no;
            summary_mount_q <= page_q.mount;
          end
          if (page_q.ptype == 2'(ppl_pkg::PG_COMMIT)) begin
            commit_mount_q <= page_q.mount;
          end
        end

        default: state_q <= AP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rq_fire) begin
      gate_issue_q[out_class] <= issued_q + 1'b1;
    end
  end

  assign page_done = state_q == AP_FINISH;

  // Beats of the page below the reads still to come are free for the next pages. The position
  // is registered, and one cycle old it can only be lower, which the check takes as less room.
  beat_count_t read_done;

  assign read_done = (copy_read_q != copy_beats_q) ? copy_read_q : read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_pos   <= '0;
    end else begin
      hold_valid <= state_q != AP_IDLE;
      hold_pos   <= base_q + ((state_q == AP_FINISH) ? ring_pos_t'(body_end_q) :
          (state_q == AP_BODY) ? ring_pos_t'(read_done) : '0);
    end
  end
  assign summary_counts = last_commit_q && (commit_q.summary_written != '0) && summary_seen_q &&
      (commit_q.summary_page_no == summary_page_q) && (commit_mount_q == summary_mount_q);
  assign dram_error = b_error_q;
  assign idle = (state_q == AP_IDLE) && !next_owed_q && (copy_q == CP_IDLE) && !side_valid &&
      !direct_valid && !out_valid_q && !blk_valid && !w_fifo_valid && (b_owed_q == '0) &&
      (issued_q == retired_q) && (issued_q == landed_q);

  ppl_handshake_check #(
      .payload_t(map_req_t)
  ) u_rq_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rq_valid),
      .ready(rq_ready),
      .payload(rq_req)
  );

  ppl_handshake_check #(
      .payload_t(blk_item_t)
  ) u_blk_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(blk_valid),
      .ready(blk_pop),
      .payload(blk_head)
  );

  ppl_handshake_check #(
      .payload_t(logic [ppl_pkg::AXI_ADDR_W+7:0])
  ) u_aw_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(aw_valid),
      .ready(aw_ready),
      .payload({aw_addr, aw_len})
  );

  // verilog_format: off
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_pending_q |-> (read_to_w_q ? w_in_ready : beat_in_ready)));
  a_retire_owed :
  assert property (@(posedge clk) disable iff (!rst_n) replay_retire |-> issued_q != retired_q);
  a_response_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n) replay_written |-> retired_q != landed_q);
  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_owed_q != '0);
  a_data_after_address :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_beat_q < aw_beat_q);
  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> (aw_addr[4:0] == '0) &&
      (14'(aw_addr[11:0]) + ((14'(aw_len) + 14'd1) << 5) <= 14'd4096));
  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> aw_len == burst_len(copy_beats_q - aw_beat_q));
  a_side_in_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      side_pop |-> (32'(side_head.lpa) >> SEG_SHIFT) == side_segment_q);
  a_copy_behind_older_writes :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> gate_open);
  a_next_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_owed_q |=> next_seq == page_q.first_seq + ppl_pkg::seq_t'(page_q.record_count));
  a_owed_segment_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_fire && seg_owed_q |-> (32'(out_q.lpa) >> SEG_SHIFT) != side_segment_q);
  // verilog_format: on

endmodule
