package ppl_jrnl_pkg;

  // page buffers of the log region, with the anchor unit after the ring
  localparam int unsigned LOG_BUFFERS = 16;
  localparam int unsigned BUF_W = $clog2(LOG_BUFFERS);
  localparam int unsigned ANCHOR_BUFFER = LOG_BUFFERS;

  // page layout in 32-byte beats
  localparam int unsigned PAGE_BEATS = ppl_pkg::LOG_PAGE_BYTES / ppl_pkg::BEAT_BYTES;
  localparam int unsigned BEAT_IDX_W = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_LEN_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BURST_BYTES = BURST_BEATS * ppl_pkg::BEAT_BYTES;
  localparam int unsigned PAGE_BURSTS = PAGE_BEATS / BURST_BEATS;
  localparam int unsigned BURST_IDX_W = $clog2(PAGE_BURSTS);
  localparam int unsigned TRAILER_BEAT = PAGE_BEATS - 2;
  localparam int unsigned LAST_BEAT = PAGE_BEATS - 1;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned CRC_LAST_BYTES = ppl_pkg::BEAT_BYTES - CRC_W / 8;
  localparam int unsigned CRC_BYTES_W = $clog2(ppl_pkg::BEAT_BYTES + 1);
  localparam int unsigned UNIT_BYTES = 4096;
  localparam int unsigned UNIT_SHIFT = $clog2(UNIT_BYTES);
  localparam int unsigned PAGE_SHIFT = $clog2(ppl_pkg::LOG_PAGE_BYTES);
  localparam int unsigned UNIT_BEATS = UNIT_BYTES / ppl_pkg::BEAT_BYTES;
  localparam int unsigned UNIT_BURSTS = UNIT_BEATS / BURST_BEATS;

  // records
  localparam int unsigned RECORD_BYTES = ppl_pkg::RECORD_W / 8;
  localparam int unsigned BODY_BYTES = ppl_pkg::LOG_PAGE_BYTES - ppl_pkg::TRAILER_BYTES;
  localparam int unsigned FULL_RECORDS = BODY_BYTES / RECORD_BYTES;
  localparam int unsigned COUNT_W = 13;
  localparam int unsigned RECORDS_PER_BEAT = ppl_pkg::AXI_DATA_W / ppl_pkg::RECORD_W;

  // staging: one bank per page, two records per word
  localparam int unsigned BANKS = 2;
  localparam int unsigned STAGE_WORDS = ppl_pkg::LOG_PAGE_BYTES / ppl_pkg::BEAT_BYTES;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_WORDS);

  // assembly lanes: one per staging bank, one for summary and commit pages
  localparam int unsigned LANES = 3;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SUMMARY_LANE = 2;
  localparam int unsigned WRITE_SOURCES = LANES + 1;
  localparam int unsigned ANCHOR_SOURCE = LANES;

  localparam int unsigned PAGE_VERSION = 1;
  localparam int unsigned DIE_MASK_W = ppl_pkg::MAX_DIES;
  localparam int unsigned MIRRORS = 2;
  localparam int unsigned ANCHOR_COUNT_W = $clog2(MIRRORS + 1);
  localparam int unsigned PAIR_W = ppl_pkg::DIE_W - 1;
  localparam int unsigned REWRITE_W = 3;

  // register and port widths
  localparam int unsigned SNAP_INTERVAL_W = 32;
  localparam int unsigned LOG_PAGES_W = 24;
  localparam int unsigned MOUNT_W = 32;
  localparam int unsigned REASON_W = 8;
  localparam int unsigned SEQ_HALF_W = ppl_pkg::SEQ_W / 2;
  localparam int unsigned CLASS_W = $bits(ppl_pkg::fop_class_e);
  localparam int unsigned PAGE_TYPE_W = $bits(ppl_pkg::page_type_e);
  localparam int unsigned UNIT_COUNT_W = ppl_pkg::UNIT_W + 1;

  typedef logic [BUF_W-1:0] buf_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [ppl_pkg::PAGENO_W-1:0] page_no_t;
  typedef logic [DIE_MASK_W-1:0] die_mask_t;
  typedef logic [ppl_pkg::AXI_DATA_W-1:0] beat_t;
  typedef logic [ppl_pkg::RECORD_W-1:0] record_t;

  // a log position, with index counting log superblocks from the first one
  typedef struct packed {
    logic [ppl_pkg::SB_W-1:0]   index;
    logic [ppl_pkg::PAGE_W-1:0] page;
    logic [ppl_pkg::DIE_W-1:0]  die;
  } log_pos_t;

  // a flash position as other units name it
  typedef struct packed {
    logic [ppl_pkg::SB_W-1:0]   sb;
    logic [ppl_pkg::PAGE_W-1:0] page;
    logic [ppl_pkg::DIE_W-1:0]  die;
  } flash_pos_t;

  typedef enum logic [1:0] {
    BODY_STAGE   = 2'd0,
    BODY_SUMMARY = 2'd1,
    BODY_COMMIT  = 2'd2
  } body_e;

  // everything the trailer and the program scheduler need to know of a page
  typedef struct packed {
    page_no_t page_no;
    logic [PAGE_TYPE_W-1:0] ptype;
    logic last_of_dump;
    logic has_segment;
    logic [ppl_pkg::SEG_W-1:0] segment;
    ppl_pkg::seq_t first_seq;
    ppl_pkg::seq_t last_seq;
    count_t record_count;
    body_e body;
  } page_info_t;

  // op id context of a journal program: kind, then the channel or the mirror
  localparam int unsigned CTX_KIND_BIT = 15;

  function automatic logic [ppl_pkg::CTX_W-1:0] ctx_log(logic [ppl_pkg::CHAN_W-1:0] channel);
    return ppl_pkg::CTX_W'(channel);
  endfunction

  function automatic logic [ppl_pkg::CTX_W-1:0] ctx_anchor(logic mirror);
    return {1'b1, (ppl_pkg::CTX_W - 2)'(0), mirror};
  endfunction

  // each helper reads only the sizes it needs from the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned die_count(ppl_pkg::ppl_cfg_t cfg);
    return cfg.channels * cfg.dies_per_channel;
  endfunction

  function automatic die_mask_t present_dies(ppl_pkg::ppl_cfg_t cfg);
    die_mask_t mask;
    mask = '0;
    for (int unsigned d = 0; d < DIE_MASK_W; d++) begin
      mask[d] = d < die_count(cfg);
    end
    return mask;
  endfunction

  function automatic int unsigned segment_beats(ppl_pkg::ppl_cfg_t cfg);
    return cfg.segment_entries * (ppl_pkg::ENTRY_W / 8) / ppl_pkg::BEAT_BYTES;
  endfunction

  function automatic int unsigned segment_records(ppl_pkg::ppl_cfg_t cfg);
    return (BODY_BYTES - cfg.segment_entries * (ppl_pkg::ENTRY_W / 8)) / RECORD_BYTES;
  endfunction

  function automatic int unsigned segment_count(ppl_pkg::ppl_cfg_t cfg);
    return (cfg.lpas + cfg.segment_entries - 1) / cfg.segment_entries;
  endfunction

  // entries of the last segment that name an LPA, and the beats that hold them
  function automatic int unsigned last_segment_entries(ppl_pkg::ppl_cfg_t cfg);
    return cfg.lpas - (segment_count(cfg) - 1) * cfg.segment_entries;
  endfunction

  function automatic int unsigned summary_beats(ppl_pkg::ppl_cfg_t cfg);
    return (cfg.superblocks + RECORDS_PER_BEAT - 1) / RECORDS_PER_BEAT;
  endfunction

  // pages that records still to come can fill, packed at segment-page capacity: one per admitted
  // write, map operation in flight, GC unit and trim chunk record, two block events per die, and
  // the page they may start part full
  function automatic int unsigned dump_record_pages(ppl_pkg::ppl_cfg_t cfg);
    int unsigned records;
    records = cfg.slots + cfg.map_inflight + cfg.gc_slots + FULL_RECORDS + 2 * die_count(cfg);
    return (records + segment_records(cfg) - 1) / segment_records(cfg) + 1;
  endfunction

  // log positions over the log superblocks, and the pages of one checkpoint round
  function automatic int unsigned log_positions(ppl_pkg::ppl_cfg_t cfg);
    return cfg.log_sb_count * cfg.slc_pages * die_count(cfg);
  endfunction

  function automatic int unsigned round_pages(ppl_pkg::ppl_cfg_t cfg);
    return (cfg.lpas + cfg.segment_entries - 1) / cfg.segment_entries + 1;
  endfunction

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value > 1) ? $clog2(value) : 1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
