package ppl_gc_pkg;

  // score arithmetic
  localparam int unsigned CLOSE_W = 32;
  localparam int unsigned AGE_W = CLOSE_W;
  localparam int unsigned GOOD_W = $clog2(ppl_pkg::MAX_DIES + 1);
  localparam int unsigned PAGES_W = ppl_pkg::PAGE_W + 1;
  localparam int unsigned CAP_W = ppl_pkg::VCOUNT_W;
  localparam int unsigned BENEFIT_W = AGE_W + CAP_W;
  localparam int unsigned PRODUCT_W = BENEFIT_W + ppl_pkg::VCOUNT_W;
  localparam int unsigned MUL_STAGES = 3;

  // the best of the sweep is kept in more lanes than the compare takes cycles
  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = $clog2(LANES);

  localparam int unsigned SWEEP_OUTSTANDING = 4;
  localparam int unsigned SWEEP_COUNT_W = $clog2(SWEEP_OUTSTANDING + 1);
  localparam int unsigned EXCLUDE_ENTRIES = 4;

  // relocation
  localparam int unsigned READ_UNITS = ppl_pkg::UNITS_PER_PAGE;
  localparam int unsigned GROUP_UNITS = ppl_pkg::UNITS_PER_PAGE;
  localparam int unsigned GROUP_W = ppl_pkg::UNIT_W + 1;
  localparam int unsigned ADM_AMOUNT_W = 16;
  localparam int unsigned ADM_KIND_W = $bits(ppl_pkg::adm_kind_e);
  localparam int unsigned CLASS_W = $bits(ppl_pkg::fop_class_e);
  localparam int unsigned UNIT_COUNT_W = ppl_pkg::UNIT_W + 1;
  localparam int unsigned WATERMARK_W = 16;
  localparam int unsigned DROP_COUNT_W = 16;
  localparam int unsigned STREAMS = 2 ** ppl_pkg::STREAM_W;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef logic [ppl_pkg::GC_SLOT_W-1:0] gc_slot_t;

  // a unit can be counted as a check, a live unit and a relocation, one GC slot each
  localparam int unsigned RELOC_COUNT_W = ppl_pkg::GC_SLOT_W + 2;


  // a candidate unit held in a GC slot
  typedef struct packed {
    ppl_pkg::lpa_t lpa;
    ppl_pkg::ppa_t ppa;
  } unit_info_t;

  typedef struct packed {
    gc_slot_t slot;
    ppl_pkg::ppa_t ppa;
  } remap_t;

  typedef struct packed {
    logic [BENEFIT_W-1:0] benefit;
    logic [ppl_pkg::VCOUNT_W-1:0] valid_count;
    logic [ppl_pkg::SB_W-1:0] sb;
  } score_t;

  typedef enum logic [3:0] {
    SWEEP_START = 4'd0,
    SWEEP_WALK = 4'd1,
    SWEEP_DRAIN = 4'd2,
    SWEEP_REDUCE = 4'd3,
    SWEEP_SETTLE = 4'd4,
    SWEEP_QUIET = 4'd5,
    SWEEP_VERIFY_REQ = 4'd6,
    SWEEP_VERIFY_WAIT = 4'd7,
    SWEEP_STOPPED = 4'd8
  } sweep_state_e;

  typedef enum logic [1:0] {
    PASS_IDLE   = 2'd0,
    PASS_VERIFY = 2'd1,
    PASS_ACTIVE = 2'd2,
    PASS_FINISH = 2'd3
  } pass_state_e;

  typedef enum logic [1:0] {
    ADM_IDLE = 2'd0,
    ADM_READ = 2'd1,
    ADM_PROGRAM = 2'd2
  } adm_state_e;

  // frees of GC slots, one port per source
  localparam int unsigned FREE_PORTS = 6;
  localparam int unsigned FREE_STATUS = 0;
  localparam int unsigned FREE_CHECK_MISS = 1;
  localparam int unsigned FREE_REMAP = 2;
  localparam int unsigned FREE_CHECK_DROP = 3;
  localparam int unsigned FREE_LIVE_DROP = 4;
  localparam int unsigned FREE_WBUF_DROP = 5;

  // a larger superblock score wins, and the lower superblock breaks a tie
  function automatic logic score_wins(
      logic [PRODUCT_W-1:0] candidate_cross, logic [PRODUCT_W-1:0] best_cross,
      logic [ppl_pkg::SB_W-1:0] candidate_sb, logic [ppl_pkg::SB_W-1:0] best_sb);
    return (candidate_cross > best_cross) ||
        ((candidate_cross == best_cross) && (candidate_sb < best_sb));
  endfunction

endpackage
