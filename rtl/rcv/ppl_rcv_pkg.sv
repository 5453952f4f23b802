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
    RERR_MOUNT_UNSUPPORTED = 4'd7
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

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value > 1) ? $clog2(value) : 1;
  endfunction

endpackage
