module ppl_rcv_reader
  import ppl_rcv_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter int unsigned PROBES_IN_FLIGHT = 16,
    parameter int unsigned PROBE_LEAD = 16,
    localparam int unsigned LOG_SBS = Cfg.log_sb_count,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic stop,
    input ppl_pkg::unit_addr_t stage_base,
    input flash_pos_t start_position,
    input logic [ppl_pkg::PAGENO_W-1:0] start_page_no,
    input die_mask_t [LOG_SBS-1:0] walk_bad,
    input die_mask_t [LOG_SBS-1:0] resume_bad,
    input logic applied,

    // probe and page reads
    output logic req_valid,
    input logic req_ready,
    output logic [DataW-1:0] req_data,
    output logic req_last,
    input logic sts_valid,
    input logic sts_fetch,
    // an index is a table entry or a slot, narrower than the context
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CTX_INDEX_W-1:0] sts_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic sts_ok,
    input logic sts_erased,

    // trailer reads
    output logic ar_valid,
    input logic ar_ready,
    output logic [ppl_pkg::AXI_ADDR_W-1:0] ar_addr,
    output logic [7:0] ar_len,
    input logic r_valid,
    output logic r_ready,
    input logic [ppl_pkg::AXI_DATA_W-1:0] r_data,
    input logic r_error,

    // chosen pages in page number order, each held until its check ends, and a later one
    output logic fetch_valid,
    output fetch_entry_t fetch_entry,
    output logic fetch_ok,
    input logic [FETCH_SLOT_W-1:0] next_offset,
    output logic next_valid,
    output fetch_entry_t next_entry,
    output logic next_ok,
    input logic check_done,
    input logic check_pass,

    // end of the log
    output logic end_valid,
    output logic start_missing,
    output logic [ppl_pkg::PAGENO_W-1:0] end_page_no,
    output flash_pos_t end_position,
    output logic [31:0] max_mount,
    output logic dram_error,
    output logic quiet
);

  localparam int unsigned DIES = die_count(Cfg);
  localparam int unsigned PAGES = Cfg.slc_pages;
  localparam int unsigned WINDOW = window(Cfg);
  localparam int unsigned TABLE = probe_table(WINDOW);
  localparam int unsigned INDEX_W = $clog2(TABLE);
  localparam int unsigned LOG_INDEX_W = clog2_min1(LOG_SBS);
  localparam int unsigned FLIGHT_W = $clog2(PROBES_IN_FLIGHT + 1);
  localparam int unsigned SLOT_SPACE = 1 << FETCH_SLOT_W;
  localparam int unsigned SLOT_COUNT_W = $clog2(FETCH_SLOTS + 1);
  localparam logic [ppl_pkg::SB_W-1:0] LOG_FIRST = ppl_pkg::SB_W'(Cfg.log_sb_first);
  localparam pos_seq_t SEQ_WINDOW = POS_SEQ_W'(WINDOW);
  localparam pos_seq_t SEQ_BACK = POS_SEQ_W'(2 * WINDOW + 2);

  if (TABLE > (1 << CTX_INDEX_W) || PROBES_IN_FLIGHT > PROBE_UNITS) begin : g_size_check
    $error("the probe table must fit the read context and the probe area");
  end

  typedef struct packed {
    logic [LOG_INDEX_W-1:0] index;
    logic [ppl_pkg::PAGE_W-1:0] page;
    logic [ppl_pkg::DIE_W-1:0] die;
  } walk_pos_t;

  typedef logic [INDEX_W-1:0] index_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t table_index(pos_seq_t seq);
    return index_t'(seq);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic walk_pos_t step_forward(walk_pos_t pos);
    walk_pos_t next;
    next = pos;
    if (32'(pos.die) == DIES - 1) begin
      next.die = '0;
      if (32'(pos.page) == PAGES - 1) begin
        next.page  = '0;
        next.index = (32'(pos.index) == LOG_SBS - 1) ? '0 : pos.index + 1'b1;
      end else begin
        next.page = pos.page + 1'b1;
      end
    end else begin
      next.die = pos.die + 1'b1;
    end
    return next;
  endfunction

  function automatic walk_pos_t step_back(walk_pos_t pos);
    walk_pos_t next;
    next = pos;
    if (pos.die == '0) begin
      next.die = ppl_pkg::DIE_W'(DIES - 1);
      if (pos.page == '0) begin
        next.page  = ppl_pkg::PAGE_W'(PAGES - 1);
        next.index = (pos.index == '0) ? LOG_INDEX_W'(LOG_SBS - 1) : pos.index - 1'b1;
      end else begin
        next.page = pos.page - 1'b1;
      end
    end else begin
      next.die = pos.die - 1'b1;
    end
    return next;
  endfunction

  function automatic flash_pos_t absolute(walk_pos_t pos);
    return '{sb: LOG_FIRST + ppl_pkg::SB_W'(pos.index), page: pos.page, die: pos.die};
  endfunction

  function automatic pos_seq_t floor_at(pos_seq_t seq, pos_seq_t back);
    return (seq > back) ? seq - back : '0;
  endfunction

  typedef enum logic [2:0] {
    RD_IDLE,
    RD_BACK,
    RD_RUN,
    RD_LAST,
    RD_POSITION,
    RD_ADVANCE,
    RD_END
  } reader_state_e;

  reader_state_e state_q;
  walk_pos_t walk_q;
  pos_seq_t back_q;
  pos_seq_t next_seq_q;
  pos_seq_t done_ptr_q;
  logic walk_good;

  assign walk_good = !walk_bad[walk_q.index][walk_q.die];

  // probe flags, one set per table entry
  logic [TABLE-1:0] done_q;
  logic [TABLE-1:0] programmed_q;
  logic [TABLE-1:0] valid_q;
  logic [TABLE-1:0] rejected_q;

  // choice state: the page to choose next and the page chosen before it
  logic [ppl_pkg::PAGENO_W-1:0] choose_page_q;
  pos_seq_t prev_seq_q;
  logic [31:0] prev_mount_q;
  logic prev_any_q;
  logic chain_end_q;
  logic accepted_q;
  pos_seq_t accepted_seq_q;
  logic [31:0] accepted_mount_q;
  logic [EPOCH_W-1:0] epoch_q;
  pos_seq_t floor_seq;

  assign floor_seq = accepted_q ? floor_at(accepted_seq_q, SEQ_BACK) : '0;

  // probe issue: one unit, the one holding the trailer
  logic probe_pending_q;
  pos_seq_t probe_seq_q;
  walk_pos_t probe_pos_q;
  logic probe_room;
  logic probe_room_q;
  logic room_stale_q;
  logic probe_take;
  logic [FLIGHT_W-1:0] probes_owed_q;

  assign probe_room = (next_seq_q - done_ptr_q < POS_SEQ_W'(PROBES_IN_FLIGHT)) &&
      (next_seq_q < floor_seq + POS_SEQ_W'(TABLE)) &&
      (next_seq_q <= prev_seq_q + SEQ_WINDOW + POS_SEQ_W'(2 + PROBE_LEAD));

  // The room is registered, so that its compares stay off the walk's enable. Room found in a cycle
  // that moved the next probe, the page chosen last or the page accepted last is not used, and
  // statuses that arrive meanwhile only add room.
  assign probe_take = (state_q == RD_RUN) && !stop && walk_good && !probe_pending_q &&
      probe_room_q && !room_stale_q;

  // The writer cannot come back into the superblock of the replay start before that one has been
  // erased, so a position there after a full turn of the log is taken as empty without a read.
  // Its old pages would otherwise end the log in the wrong place.
  logic [LOG_INDEX_W-1:0] start_index_q;
  logic left_start_q;
  logic wrapped;

  // A log superblock ahead of the writer can still hold pages of the pass before the replay start
  // until it is erased, and the writer enters it only after its erase. The end of the log is
  // therefore searched only in superblocks where a page numbered from the replay start on was
  // found.
  logic [LOG_INDEX_W-1:0] probe_sb_q[TABLE];
  logic [LOG_SBS-1:0] entered_q;

  // A die that a mask or record names bad in a log superblock is not erased with it, so it can
  // hold pages of an earlier pass above the log end. The end search skips it, as the writer does.
  logic [ppl_pkg::DIE_W-1:0] probe_die_q[TABLE];

  assign wrapped = left_start_q && (walk_q.index == start_index_q);

  // page fetch issue: the content units and the trailer unit into a staging slot
  localparam int unsigned UNIT_BEATS = UNIT_BYTES / ppl_pkg::BEAT_BYTES;
  localparam int unsigned UNIT_COUNT_W = $clog2(PAGE_UNITS + 1);
  localparam int unsigned UNIT_SHIFT = $clog2(UNIT_BEATS);

  logic fetch_pending_q;
  logic [FETCH_SLOT_W-1:0] fetch_slot_q;
  flash_pos_t fetch_pos_q;
  logic [PAGE_BEAT_W:0] fetch_used_q;
  logic [UNIT_COUNT_W-1:0] content_units;
  logic [UNIT_COUNT_W-1:0] content_units_q;
  logic [UNIT_COUNT_W-1:0] fetch_units;
  logic [PAGE_BEAT_W:0] fetch_content;

  assign fetch_content = (fetch_used_q < (PAGE_BEAT_W + 1)'(TRAILER_BEAT)) ? fetch_used_q :
      (PAGE_BEAT_W + 1)'(TRAILER_BEAT);
  assign content_units = UNIT_COUNT_W'((fetch_content + (PAGE_BEAT_W + 1)'(UNIT_BEATS - 1)) >>
                                       UNIT_SHIFT);
  assign fetch_units = (32'(content_units_q) > TRAILER_UNIT) ? content_units_q :
      content_units_q + 1'b1;

  logic [FETCH_SLOTS-1:0] slot_busy_q;
  // flags cover every slot number, so no read falls past their end
  logic [SLOT_SPACE-1:0] slot_arrived_q;
  logic [SLOT_SPACE-1:0] slot_ok_q;
  logic free_found;
  logic [FETCH_SLOT_W-1:0] free_slot;

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = FETCH_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        free_found = 1'b1;
        free_slot  = FETCH_SLOT_W'(s);
      end
    end
  end

  // request port: whole packets, a fetch ahead of a probe
  typedef enum logic [1:0] {
    OWN_NONE,
    OWN_PROBE,
    OWN_FETCH
  } owner_e;

  owner_e owner_q;
  logic [ppl_pkg::UNIT_W:0] beat_q;
  logic req_fire;
  logic packet_end;
  read_ctx_t probe_ctx;
  read_ctx_t fetch_ctx;
  ppl_pkg::fl_req_hdr_t probe_hdr;
  ppl_pkg::fl_req_hdr_t fetch_hdr;
  ppl_pkg::fl_req_unit_t probe_unit;
  ppl_pkg::fl_req_unit_t fetch_unit;
  flash_pos_t probe_abs;
  ppl_pkg::unit_addr_t next_probe_addr;
  ppl_pkg::unit_addr_t probe_addr_q;
  logic [ppl_pkg::UNIT_W-1:0] next_unit;
  ppl_pkg::unit_addr_t next_unit_addr;
  logic [ppl_pkg::UNIT_W-1:0] unit_q;
  ppl_pkg::unit_addr_t unit_addr_q;

  assign probe_abs = absolute(probe_pos_q);

  always_comb begin
    probe_ctx = '{read: 1'b1, kind: READ_PROBE, index: CTX_INDEX_W'(table_index(probe_seq_q))};
    fetch_ctx = '{read: 1'b1, kind: READ_FETCH, index: CTX_INDEX_W'(fetch_slot_q)};
    probe_hdr = '0;
    probe_hdr.op = ppl_pkg::FOP_READ;
    probe_hdr.die = probe_abs.die;
    probe_hdr.block = probe_abs.sb;
    probe_hdr.page = probe_abs.page;
    probe_hdr.op_id = probe_ctx;
    probe_hdr.unit_count = 5'd1;
    probe_unit = '0;
    probe_unit.unit = ppl_pkg::UNIT_W'(TRAILER_UNIT);
    probe_unit.addr = probe_addr_q;
    fetch_hdr = '0;
    fetch_hdr.op = ppl_pkg::FOP_READ;
    fetch_hdr.die = fetch_pos_q.die;
    fetch_hdr.block = fetch_pos_q.sb;
    fetch_hdr.page = fetch_pos_q.page;
    fetch_hdr.op_id = fetch_ctx;
    fetch_hdr.unit_count = fetch_units;
    fetch_unit = '0;
    fetch_unit.unit = unit_q;
    fetch_unit.addr = unit_addr_q;
  end

  // Unit beats are shown from registers to keep the slot and unit adds off the path to the flash
  // request port. A fetch's next unit is built as each beat is taken, and a probe's address the
  // cycle after its sequence is set.
  always_comb begin
    next_unit = (beat_q < content_units_q) ?
        ppl_pkg::UNIT_W'(beat_q) : ppl_pkg::UNIT_W'(TRAILER_UNIT);
    next_unit_addr = stage_base + ppl_pkg::unit_addr_t'({fetch_slot_q, ppl_pkg::UNIT_W'(0)}) +
        ppl_pkg::unit_addr_t'(next_unit);
    next_probe_addr = stage_base + ppl_pkg::unit_addr_t'(PROBE_BASE_UNIT) +
        ppl_pkg::unit_addr_t'(PROBE_UNIT_W'(table_index(probe_seq_q)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_addr_q <= '0;
      unit_q <= '0;
      unit_addr_q <= '0;
    end else begin
      probe_addr_q <= next_probe_addr;
      if (req_fire) begin
        unit_q <= next_unit;
        unit_addr_q <= next_unit_addr;
      end
    end
  end

  always_comb begin
    req_valid = owner_q != OWN_NONE;
    req_data  = '0;
    req_last  = 1'b0;
    if (owner_q == OWN_PROBE) begin
      req_data = (beat_q == '0) ? DataW'(probe_hdr) : DataW'(probe_unit);
      req_last = beat_q != '0;
    end else if (owner_q == OWN_FETCH) begin
      req_data = (beat_q == '0) ? DataW'(fetch_hdr) : DataW'(fetch_unit);
      req_last = beat_q == fetch_units;
    end
  end

  assign req_fire   = req_valid && req_ready;
  assign packet_end = req_fire && req_last;

  // statuses
  logic probe_sts;
  logic fetch_sts;
  index_t sts_entry;
  logic [FETCH_SLOT_W-1:0] sts_slot;

  assign probe_sts = sts_valid && !sts_fetch;
  assign fetch_sts = sts_valid && sts_fetch;
  assign sts_entry = index_t'(sts_index);
  assign sts_slot  = FETCH_SLOT_W'(sts_index);

  // trailer reads of landed probes, in order
  logic   trailer_in_ready;
  logic   trailer_head_valid;
  index_t trailer_head;
  logic   trailer_issue;
  logic   flight_in_ready;
  logic   flight_head_valid;
  index_t flight_head;
  logic   r_fire;

  ppl_fifo #(
      .DEPTH (PROBES_IN_FLIGHT),
      .data_t(index_t)
  ) u_trailers (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(probe_sts && sts_ok && !sts_erased),
      .in_ready(trailer_in_ready),
      .in_data(sts_entry),
      .out_valid(trailer_head_valid),
      .out_ready(trailer_issue),
      .out_data(trailer_head),
      .count()
  );

  assign ar_valid = trailer_head_valid && flight_in_ready;
  assign trailer_issue = ar_valid && ar_ready;
  assign ar_addr = {
    stage_base + ppl_pkg::unit_addr_t'(PROBE_BASE_UNIT) +
        ppl_pkg::unit_addr_t'(PROBE_UNIT_W'(trailer_head)),
    12'(TRAILER_UNIT_OFFSET)
  };
  assign ar_len = '0;

  ppl_fifo #(
      .DEPTH (PROBES_IN_FLIGHT),
      .data_t(index_t)
  ) u_flight (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(trailer_issue),
      .in_ready(flight_in_ready),
      .in_data(trailer_head),
      .out_valid(flight_head_valid),
      .out_ready(r_fire),
      .out_data(flight_head),
      .count()
  );

  assign r_ready = flight_head_valid;
  assign r_fire  = r_valid && r_ready;

  // A trailer beat is registered before its fields are compared, since the compares and the
  // table writes after them missed the clock from the port.
  logic landed_q;
  index_t landed_index_q;
  logic [ppl_pkg::AXI_DATA_W-1:0] landed_data_q;
  logic landed_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q <= 1'b0;
    end else begin
      landed_q <= r_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      landed_index_q <= flight_head;
      landed_data_q  <= r_data;
      landed_error_q <= r_error;
    end
  end

  // trailer fields, from the first 32 bytes of the trailer
  // a probe reads the first half of the trailer, up to the segment number
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::page_trailer_t trailer;
  /* verilator lint_on UNUSEDSIGNAL */
  probe_info_t trailer_info;
  logic trailer_good;

  assign trailer = ppl_pkg::page_trailer_t'({256'b0, landed_data_q});
  assign trailer_good = !landed_error_q && (trailer.magic == ppl_pkg::PAGE_MAGIC) &&
      (trailer.version == PAGE_VERSION) && (trailer.ptype >= 8'(ppl_pkg::PG_LOG)) &&
      (trailer.ptype <= 8'(ppl_pkg::PG_COMMIT));

  always_comb begin
    trailer_info = '0;
    trailer_info.page_no = trailer.page_no;
    trailer_info.mount = trailer.mount;
    trailer_info.seq_low = trailer.first_seq[15:0];
    trailer_info.record_count = trailer.record_count;
    trailer_info.segment = trailer.flags[ppl_pkg::TRAILER_FLAG_SEGMENT];
    trailer_info.ptype = trailer.ptype[1:0];
  end

  // probe table: trailer fields written when the trailer lands, positions when the probe issues
  // The trailer fields are split into banks by the low bits of the index, so that a scan reads a
  // group of LANES neighbouring entries each cycle. Only the chosen page's position is read.
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned ROW_W = INDEX_W - LANE_W;

  typedef logic [ROW_W-1:0] row_t;

  logic info_rd_en;
  row_t info_rd_row;
  probe_info_t table_info[LANES];
  logic pos_rd_en;
  index_t pos_rd_index;
  flash_pos_t table_pos;
  index_t info_wr_index;

  assign info_wr_index = landed_index_q;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    ppl_ram_1r1w #(
        .WORDS (TABLE / LANES),
        .data_t(probe_info_t),
        .MASK_W(1)
    ) u_info (
        .clk(clk),
        .rst_n(rst_n),
        .rd_en(info_rd_en),
        .rd_addr(info_rd_row),
        .rd_data(table_info[l]),
        .wr_en(landed_q && (info_wr_index[LANE_W-1:0] == LANE_W'(l))),
        .wr_addr(info_wr_index[INDEX_W-1:LANE_W]),
        .wr_data(trailer_info),
        .wr_mask(1'b1)
    );
  end

  ppl_ram_1r1w #(
      .WORDS (TABLE),
      .data_t(flash_pos_t),
      .MASK_W(1)
  ) u_positions (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(pos_rd_en),
      .rd_addr(pos_rd_index),
      .rd_data(table_pos),
      .wr_en(probe_take),
      .wr_addr(table_index(next_seq_q)),
      .wr_data(absolute(walk_q)),
      .wr_mask(1'b1)
  );

  // choice: a scan of the window around the page chosen before, a group of entries a cycle
  typedef enum logic [2:0] {
    CH_IDLE,
    CH_SCAN,
    CH_DRAIN,
    CH_POSITION,
    CH_ISSUE,
    CH_END
  } choose_state_e;

  choose_state_e choose_q;
  typedef struct packed {
    logic valid;
    pos_seq_t seq;
    probe_info_t info;
  } pick_t;

  // later positions win a tie of mount numbers, because a rewrite lands after its failed copy
  function automatic pick_t later_best(pick_t early, pick_t late);
    return (late.valid && (!early.valid || (late.info.mount >= early.info.mount))) ? late : early;
  endfunction

  pos_seq_t scan_seq_q;
  pos_seq_t scan_low_q;
  pos_seq_t scan_high_q;
  logic scan_last;
  logic read_valid_q;
  logic read_last_q;
  pos_seq_t read_seq_q;
  logic [LANES-1:0] read_flags_q;
  logic lane_valid_q;
  logic lane_last_q;
  pick_t lane_q[LANES];
  logic pair_valid_q;
  logic pair_last_q;
  pick_t pair_q[2];
  logic group_valid_q;
  logic group_last_q;
  pick_t group_q;
  pick_t best_q;
  logic choose_ready;
  logic fetch_room;
  logic fetch_push;
  logic fetch_in_ready;
  logic [SLOT_COUNT_W-1:0] fetch_count;
  fetch_entry_t fetch_in;
  fetch_entry_t head;
  logic head_valid;
  logic head_stale;
  logic head_pop;
  logic check_reject;
  pos_seq_t scan_low;

  assign scan_low = (floor_at(
      prev_seq_q, SEQ_WINDOW
  ) > floor_seq) ? floor_at(
      prev_seq_q, SEQ_WINDOW
  ) : floor_seq;
  assign fetch_room = free_found && fetch_in_ready && !fetch_pending_q;
  assign choose_ready = (state_q == RD_RUN) && !stop && !chain_end_q && fetch_room &&
      (done_ptr_q > prev_seq_q + SEQ_WINDOW + POS_SEQ_W'(2));
  assign scan_last = scan_seq_q[POS_SEQ_W-1:LANE_W] == scan_high_q[POS_SEQ_W-1:LANE_W];
  assign check_reject = check_done && !check_pass;

  // the last-programmed search at the end shares the position read port
  pos_seq_t last_seq_q;
  index_t last_next_index;

  logic last_stop;

  assign last_next_index = table_index(last_seq_q + 1'b1);

  assign info_rd_en = choose_q == CH_SCAN;
  assign info_rd_row = table_index(scan_seq_q) [INDEX_W-1:LANE_W];

  // The last-programmed search reads every cycle, so that its stop condition stays out of the
  // read address.
  always_comb begin
    pos_rd_en = state_q == RD_LAST;
    pos_rd_index = last_next_index;
    if (choose_q == CH_POSITION) begin
      pos_rd_en = 1'b1;
      pos_rd_index = table_index(best_q.seq);
    end
  end

  // lanes of the group read, the best of each pair, then of the group
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      lane_q[l] <= '{
          valid: read_flags_q[l] && (table_info[l].page_no == choose_page_q),
          seq: read_seq_q + POS_SEQ_W'(l),
          info: table_info[l]
      };
    end
    pair_q[0] <= later_best(lane_q[0], lane_q[1]);
    pair_q[1] <= later_best(lane_q[2], lane_q[3]);
    group_q   <= later_best(pair_q[0], pair_q[1]);
  end

  // entries of the group that the scan takes
  logic [TABLE-1:0] eligible;
  logic [LANES-1:0] group_flags;

  assign eligible = done_q & programmed_q & valid_q & ~rejected_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      group_flags[l] = eligible[table_index(scan_seq_q+POS_SEQ_W'(l))] &&
          (scan_seq_q + POS_SEQ_W'(l) >= scan_low_q) && (scan_seq_q + POS_SEQ_W'(l) <= scan_high_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choose_q <= CH_IDLE;
      scan_seq_q <= '0;
      scan_low_q <= '0;
      scan_high_q <= '0;
      read_valid_q <= 1'b0;
      read_last_q <= 1'b0;
      read_seq_q <= '0;
      read_flags_q <= '0;
      lane_valid_q <= 1'b0;
      lane_last_q <= 1'b0;
      pair_valid_q <= 1'b0;
      pair_last_q <= 1'b0;
      group_valid_q <= 1'b0;
      group_last_q <= 1'b0;
      best_q <= '0;
    end else begin
      read_valid_q <= choose_q == CH_SCAN;
      read_last_q <= (choose_q == CH_SCAN) && scan_last;
      read_seq_q <= scan_seq_q;
      read_flags_q <= group_flags;
      lane_valid_q <= read_valid_q;
      lane_last_q <= read_last_q;
      pair_valid_q <= lane_valid_q;
      pair_last_q <= lane_last_q;
      group_valid_q <= pair_valid_q;
      group_last_q <= pair_last_q;
      if (group_valid_q) begin
        best_q <= later_best(best_q, group_q);
      end

      if (start || check_reject) begin
        choose_q <= CH_IDLE;
        read_valid_q <= 1'b0;
        read_last_q <= 1'b0;
        lane_valid_q <= 1'b0;
        lane_last_q <= 1'b0;
        pair_valid_q <= 1'b0;
        pair_last_q <= 1'b0;
        group_valid_q <= 1'b0;
        group_last_q <= 1'b0;
      end else begin
        case (choose_q)
          CH_IDLE: begin
            if (choose_ready) begin
              choose_q <= CH_SCAN;
              scan_seq_q <= {scan_low[POS_SEQ_W-1:LANE_W], LANE_W'(0)};
              scan_low_q <= scan_low;
              scan_high_q <= prev_seq_q + SEQ_WINDOW + 1'b1;
              best_q.valid <= 1'b0;
            end
          end
          CH_SCAN: begin
            if (scan_last) begin
              choose_q <= CH_DRAIN;
            end else begin
              scan_seq_q <= scan_seq_q + POS_SEQ_W'(LANES);
            end
          end
          CH_DRAIN: begin
            if (group_valid_q && group_last_q) begin
              choose_q <= CH_POSITION;
            end
          end
          CH_POSITION: begin
            choose_q <= CH_ISSUE;
          end
          CH_ISSUE: begin
            choose_q <= CH_IDLE;
          end
          default: choose_q <= CH_IDLE;
        endcase
      end
    end
  end

  // the best candidate is taken unless its mount number is below that of the page chosen before
  logic take_best;
  logic chain_stops;

  assign take_best = (choose_q == CH_ISSUE) && best_q.valid &&
      (!prev_any_q || best_q.info.mount >= prev_mount_q);
  assign chain_stops = (choose_q == CH_ISSUE) && !take_best;
  assign fetch_push = take_best;

  always_comb begin
    fetch_in = '0;
    fetch_in.epoch = epoch_q;
    fetch_in.slot = free_slot;
    fetch_in.seq = best_q.seq;
    fetch_in.pos = table_pos;
    fetch_in.info = best_q.info;
  end

  // chosen pages, the head and the one the check asks for next both shown to it
  fetch_entry_t chosen_q[FETCH_SLOTS];
  logic [FETCH_SLOT_W-1:0] chosen_head_q;
  logic [FETCH_SLOT_W-1:0] chosen_tail_q;
  logic [FETCH_SLOT_W-1:0] chosen_second;
  logic [FETCH_SLOT_W:0] chosen_later;
  logic [SLOT_COUNT_W-1:0] chosen_count_q;
  fetch_entry_t second;
  fetch_entry_t head_q;
  fetch_entry_t head_next;

  function automatic logic [FETCH_SLOT_W-1:0] chosen_step(logic [FETCH_SLOT_W-1:0] index);
    return (32'(index) == FETCH_SLOTS - 1) ? '0 : index + 1'b1;
  endfunction

  assign chosen_second = chosen_step(chosen_head_q);
  assign chosen_later = {1'b0, chosen_head_q} + {1'b0, next_offset};
  assign head = head_q;
  assign second = chosen_q[(32'(chosen_later) >= FETCH_SLOTS) ?
      FETCH_SLOT_W'(32'(chosen_later) - FETCH_SLOTS) : FETCH_SLOT_W'(chosen_later)];
  assign head_valid = chosen_count_q != '0;
  assign fetch_count = chosen_count_q;
  assign fetch_in_ready = 32'(chosen_count_q) < FETCH_SLOTS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_head_q  <= '0;
      chosen_tail_q  <= '0;
      chosen_count_q <= '0;
    end else begin
      if (fetch_push) begin
        chosen_tail_q <= chosen_step(chosen_tail_q);
      end
      if (head_pop) begin
        chosen_head_q <= chosen_second;
      end
      chosen_count_q <= chosen_count_q + SLOT_COUNT_W'(fetch_push) - SLOT_COUNT_W'(head_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_push) begin
      chosen_q[chosen_tail_q] <= fetch_in;
    end
  end

  // The head entry is a register of its own, a copy of the entry at the head pointer, so that no
  // read of the chosen pages lies in front of the check.
  always_comb begin
    head_next = head_q;
    if (head_pop) begin
      head_next = chosen_q[chosen_second];
    end
    if (fetch_push && (chosen_tail_q == (head_pop ? chosen_second : chosen_head_q))) begin
      head_next = fetch_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      head_q <= head_next;
    end
  end

  // a page chosen before a failed check is dropped once its read has returned
  assign head_stale = head_valid && (head.epoch != epoch_q);
  assign head_pop = (head_stale && slot_arrived_q[head.slot]) || check_done;
  assign fetch_valid = (state_q == RD_RUN) && head_valid && !head_stale && slot_arrived_q[head.slot];
  assign fetch_entry = head;
  assign fetch_ok = slot_ok_q[head.slot];
  assign next_valid = fetch_valid && (32'(chosen_count_q) > 32'(next_offset)) &&
      (32'(next_offset) < FETCH_SLOTS) && (second.epoch == epoch_q) &&
      slot_arrived_q[second.slot];
  assign next_entry = second;
  assign next_ok = slot_ok_q[second.slot];

  // end of the log: the last programmed position of the final window, then the position after it
  pos_seq_t last_low;
  pos_seq_t last_low_q;
  logic last_found;
  index_t last_index;
  flash_pos_t end_pos_q;
  logic [LOG_INDEX_W-1:0] end_index;
  logic end_pos_good;

  assign last_low = (floor_at(
      accepted_seq_q, SEQ_WINDOW
  ) > floor_seq) ? floor_at(
      accepted_seq_q, SEQ_WINDOW
  ) : floor_seq;
  assign last_index = table_index(last_seq_q);
  assign last_found = done_q[last_index] && programmed_q[last_index] &&
      entered_q[probe_sb_q[last_index]] &&
      !resume_bad[probe_sb_q[last_index]][probe_die_q[last_index]];
  assign last_stop = applied && (last_found || (last_seq_q == last_low_q));
  assign end_index = LOG_INDEX_W'(end_pos_q.sb - LOG_FIRST);
  assign end_pos_good = !resume_bad[end_index][end_pos_q.die];

  // The low end of the search is registered, as its compares and the stop in series missed the
  // clock in the top. The page accepted last no longer moves once the chain has ended.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_low_q <= '0;
    end else begin
      last_low_q <= last_low;
    end
  end

  // superblock and die of each probed position, read only for positions whose probe is done
  always_ff @(posedge clk) begin
    if (probe_take) begin
      probe_sb_q[table_index(next_seq_q)]  <= walk_q.index;
      probe_die_q[table_index(next_seq_q)] <= walk_q.die;
    end
  end

  // walker, probe bookkeeping and the chain of chosen pages
  logic chain_end_seen;

  assign chain_end_seen = chain_end_q && (fetch_count == '0) && !fetch_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RD_IDLE;
      walk_q <= '0;
      back_q <= '0;
      next_seq_q <= '0;
      done_ptr_q <= '0;
      done_q <= '0;
      programmed_q <= '0;
      valid_q <= '0;
      rejected_q <= '0;
      choose_page_q <= '0;
      prev_seq_q <= '0;
      prev_mount_q <= '0;
      prev_any_q <= 1'b0;
      chain_end_q <= 1'b0;
      accepted_q <= 1'b0;
      accepted_seq_q <= '0;
      accepted_mount_q <= '0;
      epoch_q <= '0;
      probe_pending_q <= 1'b0;
      probe_room_q <= 1'b0;
      room_stale_q <= 1'b1;
      probe_seq_q <= '0;
      probe_pos_q <= '0;
      probes_owed_q <= '0;
      fetch_pending_q <= 1'b0;
      fetch_slot_q <= '0;
      fetch_pos_q <= '0;
      fetch_used_q <= '0;
      content_units_q <= '0;
      slot_busy_q <= '0;
      slot_arrived_q <= '0;
      slot_ok_q <= '0;
      owner_q <= OWN_NONE;
      beat_q <= '0;
      last_seq_q <= '0;
      entered_q <= '0;
      start_index_q <= '0;
      left_start_q <= 1'b0;
      end_pos_q <= '0;
      start_missing <= 1'b0;
      end_valid <= 1'b0;
      max_mount <= '0;
      dram_error <= 1'b0;
    end else begin
      // request packets: the owner is taken before the header is shown, and kept to the last beat
      if (req_fire) begin
        beat_q <= packet_end ? '0 : beat_q + 1'b1;
      end
      if (packet_end) begin
        owner_q <= OWN_NONE;
      end else if (owner_q == OWN_NONE) begin
        owner_q <= fetch_pending_q ? OWN_FETCH : probe_pending_q ? OWN_PROBE : OWN_NONE;
      end
      if (packet_end && owner_q == OWN_PROBE) begin
        probe_pending_q <= 1'b0;
      end
      if (packet_end && owner_q == OWN_FETCH) begin
        fetch_pending_q <= 1'b0;
      end

      // probe statuses and trailers
      probes_owed_q <= probes_owed_q + FLIGHT_W'(packet_end && owner_q == OWN_PROBE) -
          FLIGHT_W'(probe_sts);
      if (probe_sts && !(sts_ok && !sts_erased)) begin
        done_q[sts_entry] <= 1'b1;
        programmed_q[sts_entry] <= !(sts_ok && sts_erased);
        valid_q[sts_entry] <= 1'b0;
      end
      if (landed_q) begin
        done_q[landed_index_q] <= 1'b1;
        programmed_q[landed_index_q] <= 1'b1;
        valid_q[landed_index_q] <= trailer_good;
        if (trailer_good && trailer.mount > max_mount) begin
          max_mount <= trailer.mount;
        end
        if (trailer_good && (trailer.page_no >= start_page_no)) begin
          entered_q[probe_sb_q[landed_index_q]] <= 1'b1;
        end
      end
      if (r_fire && r_error) begin
        dram_error <= 1'b1;
      end
      if ((done_ptr_q != next_seq_q) && done_q[table_index(done_ptr_q)]) begin
        done_ptr_q <= done_ptr_q + 1'b1;
      end
      probe_room_q <= probe_room;
      room_stale_q <= probe_take || fetch_push || check_done || start;

      // probe issue
      if (probe_take) begin
        probe_pending_q <= !wrapped;
        probe_seq_q <= next_seq_q;
        probe_pos_q <= walk_q;
        next_seq_q <= next_seq_q + 1'b1;
        done_q[table_index(next_seq_q)] <= wrapped;
        programmed_q[table_index(next_seq_q)] <= 1'b0;
        valid_q[table_index(next_seq_q)] <= 1'b0;
        rejected_q[table_index(next_seq_q)] <= 1'b0;
        if ((next_seq_q >= SEQ_WINDOW) && (walk_q.index != start_index_q)) begin
          left_start_q <= 1'b1;
        end
      end
      if ((state_q == RD_RUN) && (!walk_good || probe_take)) begin
        walk_q <= step_forward(walk_q);
      end

      // page statuses
      if (fetch_sts) begin
        slot_arrived_q[sts_slot] <= 1'b1;
        slot_ok_q[sts_slot] <= sts_ok && !sts_erased;
      end
      if (head_pop) begin
        slot_busy_q[head.slot] <= 1'b0;
      end

      // a chosen page goes to a free slot, and its unit list is ready before the owner is taken
      content_units_q <= content_units;
      if (fetch_push) begin
        fetch_pending_q <= 1'b1;
        fetch_slot_q <= free_slot;
        fetch_pos_q <= table_pos;
        fetch_used_q <= used_beats(
            Cfg, best_q.info.ptype, best_q.info.segment, best_q.info.record_count
        );
        slot_busy_q[free_slot] <= 1'b1;
        slot_arrived_q[free_slot] <= 1'b0;
        choose_page_q <= choose_page_q + 1'b1;
        prev_seq_q <= best_q.seq;
        prev_mount_q <= best_q.info.mount;
        prev_any_q <= 1'b1;
      end
      if (chain_stops) begin
        chain_end_q <= 1'b1;
      end

      // checks: a pass moves the accepted page, a failure rejects the copy and chooses again
      if (check_done && check_pass) begin
        accepted_q <= 1'b1;
        accepted_seq_q <= head.seq;
        accepted_mount_q <= head.info.mount;
      end
      if (check_reject) begin
        rejected_q[table_index(head.seq)] <= 1'b1;
        epoch_q <= epoch_q + 1'b1;
        choose_page_q <= head.info.page_no;
        prev_seq_q <= accepted_q ? accepted_seq_q : SEQ_WINDOW;
        prev_mount_q <= accepted_q ? accepted_mount_q : '0;
        prev_any_q <= accepted_q;
        chain_end_q <= 1'b0;
      end

      if (start) begin
        state_q <= RD_BACK;
        walk_q <= '{
            index: LOG_INDEX_W'(start_position.sb - LOG_FIRST),
            page: start_position.page,
            die: start_position.die
        };
        back_q <= '0;
        next_seq_q <= '0;
        done_ptr_q <= '0;
        done_q <= '0;
        programmed_q <= '0;
        valid_q <= '0;
        rejected_q <= '0;
        choose_page_q <= start_page_no;
        start_index_q <= LOG_INDEX_W'(start_position.sb - LOG_FIRST);
        left_start_q <= 1'b0;
        entered_q <= '0;
        prev_seq_q <= SEQ_WINDOW;
        prev_mount_q <= '0;
        prev_any_q <= 1'b0;
        chain_end_q <= 1'b0;
        accepted_q <= 1'b0;
        // pages chosen by a stopped mount may still sit in the queue, and drop out as stale
        epoch_q <= epoch_q + 1'b1;
        start_missing <= 1'b0;
        end_valid <= 1'b0;
        max_mount <= '0;
        dram_error <= 1'b0;
      end else if (stop) begin
        state_q <= RD_IDLE;
      end else begin
        case (state_q)
          // the walk starts a window of good positions before the replay start
          RD_BACK: begin
            if (back_q == SEQ_WINDOW) begin
              state_q <= RD_RUN;
            end else begin
              walk_q <= step_back(walk_q);
              if (!walk_bad[step_back(walk_q).index][step_back(walk_q).die]) begin
                back_q <= back_q + 1'b1;
              end
            end
          end

          RD_RUN: begin
            if (chain_end_seen && !accepted_q) begin
              state_q <= RD_END;
              start_missing <= 1'b1;
            end else if (chain_end_seen) begin
              state_q <= RD_LAST;
              last_seq_q <= accepted_seq_q + SEQ_WINDOW + 1'b1;
            end
          end

          // positions are read back from the top of the final window until one was programmed,
          // once every page is applied and the bad dies are known
          RD_LAST: begin
            if (last_stop) begin
              state_q <= RD_POSITION;
            end else if (applied) begin
              last_seq_q <= last_seq_q - 1'b1;
            end
          end

          RD_POSITION: begin
            state_q   <= RD_ADVANCE;
            end_pos_q <= table_pos;
          end

          // a die that went bad after the anchor is skipped by the log writer too, and the bad
          // dies are known once every page is applied
          RD_ADVANCE: begin
            if (applied && !end_pos_good) begin
              end_pos_q <= absolute(
                  step_forward('{index: end_index, page: end_pos_q.page, die: end_pos_q.die}));
            end else if (applied) begin
              state_q   <= RD_END;
              end_valid <= 1'b1;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  assign end_page_no = choose_page_q;
  assign end_position = end_pos_q;

  assign quiet = (owner_q == OWN_NONE) && !probe_pending_q && !fetch_pending_q &&
      (probes_owed_q == '0) && !trailer_head_valid && !flight_head_valid && !landed_q &&
      ((slot_busy_q & ~slot_arrived_q[FETCH_SLOTS-1:0]) == '0);

  ppl_handshake_check #(
      .payload_t(logic [DataW:0])
  ) u_req_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(req_valid),
      .ready(req_ready),
      .payload({req_last, req_data})
  );

  // verilog_format: off
  a_probe_owed :
  assert property (@(posedge clk) disable iff (!rst_n) probe_sts |-> probes_owed_q != '0);
  a_fetch_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_sts |-> 32'(sts_slot) < FETCH_SLOTS && !slot_arrived_q[sts_slot]);
  a_trailer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_sts && sts_ok && !sts_erased |-> trailer_in_ready);
  a_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_push |-> free_found && fetch_in_ready);
  a_pop_chosen :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);
  a_last_low_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RD_LAST |-> last_low_q == last_low);
  a_probe_room :
  assert property (@(posedge clk) disable iff (!rst_n) probe_take |-> probe_room);
  a_done_behind_issue :
  assert property (@(posedge clk) disable iff (!rst_n) done_ptr_q <= next_seq_q);
  a_table_holds_window :
  assert property (@(posedge clk) disable iff (!rst_n) next_seq_q - floor_seq <= POS_SEQ_W'(TABLE));
  a_scan_probed :
  assert property (@(posedge clk) disable iff (!rst_n)
      choose_q == CH_SCAN |-> scan_high_q < done_ptr_q && scan_low_q >= floor_seq &&
      scan_seq_q <= scan_high_q);
  a_check_of_head :
  assert property (@(posedge clk) disable iff (!rst_n) check_done |-> fetch_valid);
  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_q == chosen_q[chosen_head_q]);
  a_fetch_unit_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      owner_q == OWN_FETCH && beat_q != '0 |->
      unit_q == ((beat_q <= content_units_q) ?
          ppl_pkg::UNIT_W'(beat_q - 1'b1) : ppl_pkg::UNIT_W'(TRAILER_UNIT)) &&
      unit_addr_q == stage_base + ppl_pkg::unit_addr_t'({fetch_slot_q, unit_q}));
  a_probe_unit_built :
  assert property (@(posedge clk) disable iff (!rst_n)
      owner_q == OWN_PROBE |-> probe_addr_q == stage_base + ppl_pkg::unit_addr_t'(PROBE_BASE_UNIT) +
      ppl_pkg::unit_addr_t'(PROBE_UNIT_W'(table_index(probe_seq_q))));
  a_start_walk_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> !walk_bad[start_position.sb - LOG_FIRST][start_position.die]);
  // verilog_format: on

endmodule
