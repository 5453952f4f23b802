package ppl_rcv_pkg;

  // RCV_STATUS.STATE
  typedef enum logic [3:0] {
    RCV_IDLE = 4'd0,
    RCV_FORMAT = 4'd1,
    RCV_ANCHOR_SEARCH = 4'd2,
    RCV_MAP_FILL = 4'd3,
    RCV_REPLAY = 4'd4,
    RCV_COUNT_REBUILD = 4'd5,
    RCV_DUMP_RESERVE = 4'd6,
    RCV_DONE = 4'd7,
    RCV_FAILED = 4'd8
  } rcv_state_e;

  // RCV_STATUS.ERROR
  typedef enum logic [3:0] {
    RERR_NONE = 4'd0,
    RERR_NO_ANCHOR = 4'd1,
    RERR_DRAM = 4'd2,
    RERR_START_PAGE = 4'd3,
    RERR_POWER_FAIL = 4'd4,
    RERR_NO_DUMP_SB = 4'd5,
    RERR_NO_ANCHOR_PAIR = 4'd6,
    RERR_FATAL = 4'd7
  } rcv_error_e;

  localparam int unsigned PAIR_W = ppl_pkg::DIE_W - 1;
  localparam int unsigned DIE_MASK_W = ppl_pkg::MAX_DIES;

  typedef logic [DIE_MASK_W-1:0] die_mask_t;

  // a flash position (superblock, SLC page, die), laid out as the log writer takes it
  typedef struct packed {
    logic [ppl_pkg::SB_W-1:0]   sb;
    logic [ppl_pkg::PAGE_W-1:0] page;
    logic [ppl_pkg::DIE_W-1:0]  die;
  } flash_pos_t;

  // flash context of a recovery operation: kind, then superblock and die of a format erase
  localparam int unsigned CTX_SB_W = ppl_pkg::CTX_W - 1 - ppl_pkg::DIE_W;

  typedef struct packed {
    logic read;
    logic [CTX_SB_W-1:0] sb;
    logic [ppl_pkg::DIE_W-1:0] die;
  } rcv_ctx_t;

  // flash read contexts of a mount: kind, then an index of the reader that issued it
  typedef enum logic [1:0] {
    READ_ANCHOR = 2'd0,
    READ_PROBE  = 2'd1,
    READ_FETCH  = 2'd2
  } read_kind_e;

  localparam int unsigned CTX_INDEX_W = ppl_pkg::CTX_W - 3;

  typedef struct packed {
    logic read;
    logic [1:0] kind;
    logic [CTX_INDEX_W-1:0] index;
  } read_ctx_t;

  // staging region: whole pages in the fetch slots, single units in the probe area after them
  localparam int unsigned STAGE_PAGES = 32;
  localparam int unsigned FETCH_SLOTS = 24;
  localparam int unsigned FETCH_SLOT_W = 5;
  localparam int unsigned PAGE_UNITS = ppl_pkg::UNITS_PER_PAGE;
  localparam int unsigned PROBE_UNITS = (STAGE_PAGES - FETCH_SLOTS) * PAGE_UNITS;
  localparam int unsigned PROBE_UNIT_W = $clog2(PROBE_UNITS);
  localparam int unsigned PROBE_BASE_UNIT = FETCH_SLOTS * PAGE_UNITS;
  localparam int unsigned UNIT_BYTES = 4096;

  // log page layout in beats
  localparam int unsigned PAGE_BEATS = ppl_pkg::LOG_PAGE_BYTES / ppl_pkg::BEAT_BYTES;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned TRAILER_OFFSET = ppl_pkg::LOG_PAGE_BYTES - ppl_pkg::TRAILER_BYTES;
  localparam int unsigned TRAILER_BEAT = TRAILER_OFFSET / ppl_pkg::BEAT_BYTES;
  localparam int unsigned TRAILER_UNIT = TRAILER_OFFSET / UNIT_BYTES;
  localparam int unsigned TRAILER_UNIT_OFFSET = TRAILER_OFFSET % UNIT_BYTES;
  localparam int unsigned CRC_BYTES_W = $clog2(ppl_pkg::BEAT_BYTES + 1);
  localparam int unsigned CRC_LAST_BYTES = ppl_pkg::BEAT_BYTES - 4;
  localparam int unsigned RECORDS_PER_BEAT = ppl_pkg::AXI_DATA_W / ppl_pkg::RECORD_W;
  localparam int unsigned SUMMARY_W = 128;
  localparam int unsigned SUMMARY_PER_BEAT = ppl_pkg::AXI_DATA_W / SUMMARY_W;
  localparam logic [15:0] PAGE_VERSION = 16'd1;
  localparam int unsigned ANCHOR_BYTES = 64;
  localparam int unsigned RECORD_COUNT_W = 16;

  // a log position counted from the first position a mount probes
  localparam int unsigned POS_SEQ_W = 24;

  typedef logic [POS_SEQ_W-1:0] pos_seq_t;

  // trailer fields of a probed page that the choice and the check need
  typedef struct packed {
    logic [ppl_pkg::PAGENO_W-1:0] page_no;
    logic [31:0] mount;
    logic [15:0] seq_low;
    logic [RECORD_COUNT_W-1:0] record_count;
    logic segment;
    logic [1:0] ptype;
  } probe_info_t;

  // a page chosen for a check, in page number order
  localparam int unsigned EPOCH_W = 2;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [FETCH_SLOT_W-1:0] slot;
    pos_seq_t seq;
    flash_pos_t pos;
    probe_info_t info;
  } fetch_entry_t;

  // the two staging banks as one ring of beats, with a lap bit
  localparam int unsigned RING_W = PAGE_BEAT_W + 2;

  typedef logic [RING_W-1:0] ring_pos_t;

  // a checked page, as the apply stage needs it
  typedef struct packed {
    ring_pos_t base;
    logic [1:0] ptype;
    logic segment_valid;
    logic [31:0] segment;
    logic [RECORD_COUNT_W-1:0] record_count;
    ppl_pkg::seq_t first_seq;
    logic [ppl_pkg::PAGENO_W-1:0] page_no;
    logic [31:0] mount;
    flash_pos_t pos;
  } checked_page_t;

  // map fill bursts
  localparam int unsigned FILL_BURST_BEATS = 16;
  localparam int unsigned ENTRIES_PER_BEAT = ppl_pkg::BEAT_BYTES / (ppl_pkg::ENTRY_W / 8);

  // each function reads only the sizes it needs from the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned fill_beats(ppl_pkg::ppl_cfg_t cfg);
    return (cfg.lpas + ENTRIES_PER_BEAT - 1) / ENTRIES_PER_BEAT;
  endfunction

  function automatic int unsigned fill_bursts(ppl_pkg::ppl_cfg_t cfg);
    return (fill_beats(cfg) + FILL_BURST_BEATS - 1) / FILL_BURST_BEATS;
  endfunction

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

  // log window of a mount: the pages in flight at a cut and their rewrites, on every channel
  // Every stop before a durable page of its mount can leave one more position per channel
  // without a page, so the window covers the stops of the log reserve.
  function automatic int unsigned window(ppl_pkg::ppl_cfg_t cfg);
    return cfg.channels * (cfg.rewrite_limit + ppl_pkg::LOG_STOPS) + 1;
  endfunction

  function automatic int unsigned segment_beats(ppl_pkg::ppl_cfg_t cfg);
    return cfg.segment_entries * (ppl_pkg::ENTRY_W / 8) / ppl_pkg::BEAT_BYTES;
  endfunction

  function automatic int unsigned segment_bytes(ppl_pkg::ppl_cfg_t cfg);
    return cfg.segment_entries * (ppl_pkg::ENTRY_W / 8);
  endfunction

  function automatic int unsigned summary_beats(ppl_pkg::ppl_cfg_t cfg);
    return (cfg.superblocks + SUMMARY_PER_BEAT - 1) / SUMMARY_PER_BEAT;
  endfunction

  // beats of a page that the apply stage reads: segment, records, summary or commit record
  function automatic logic [PAGE_BEAT_W:0] used_beats(ppl_pkg::ppl_cfg_t cfg, logic [1:0] ptype,
                                                      logic segment,
                                                      logic [RECORD_COUNT_W-1:0] record_count);
    logic [RECORD_COUNT_W:0] beats;
    beats = ({1'b0, record_count} + 1'b1) >> 1;
    if (segment) begin
      beats = beats + (RECORD_COUNT_W + 1)'(segment_beats(cfg));
    end
    if (ptype == 2'(ppl_pkg::PG_SUMMARY)) begin
      beats = (RECORD_COUNT_W + 1)'(summary_beats(cfg));
    end else if (ptype == 2'(ppl_pkg::PG_COMMIT)) begin
      beats = (RECORD_COUNT_W + 1)'(1);
    end
    return (beats > (RECORD_COUNT_W + 1)'(PAGE_BEATS)) ? (PAGE_BEAT_W + 1)'(PAGE_BEATS) :
        (PAGE_BEAT_W + 1)'(beats);
  endfunction

  // anchor body, then two mask sets of the log superblocks, each followed by its crc
  function automatic int unsigned mask_bytes(ppl_pkg::ppl_cfg_t cfg);
    return cfg.log_sb_count * (DIE_MASK_W / 8);
  endfunction

  function automatic int unsigned anchor_beats(ppl_pkg::ppl_cfg_t cfg);
    return (ANCHOR_BYTES + 2 * (mask_bytes(cfg) + 4) + ppl_pkg::BEAT_BYTES - 1) /
        ppl_pkg::BEAT_BYTES;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value > 1) ? $clog2(value) : 1;
  endfunction

  // probe table of a mount, a power of two that holds the window on both sides of the pages
  // fetched ahead
  function automatic int unsigned probe_table(int unsigned window_positions);
    return 1 << $clog2(4 * window_positions + 2 * FETCH_SLOTS);
  endfunction

endpackage
