package ppl_blk_pkg;

  localparam int unsigned TIME_W = 32;
  localparam int unsigned ADDS_W = 8;
  localparam int unsigned TICKET_W = 8;
  localparam int unsigned RD_COUNT_W = 16;
  localparam int unsigned PEND_COUNT_W = ppl_pkg::UNIT_W + 1;
  localparam int unsigned ADM_AMOUNT_W = 16;
  localparam int unsigned ADM_KIND_W = $bits(ppl_pkg::adm_kind_e);
  localparam int unsigned FOP_DATA_W = ppl_pkg::FL_DATA_W;
  localparam int unsigned ERASE_SLOTS = 2;
  localparam int unsigned ERASE_SLOT_W = $clog2(ERASE_SLOTS);
  localparam int unsigned TABLE_SOURCES = 14;
  localparam int unsigned TABLE_SOURCE_W = $clog2(TABLE_SOURCES);
  localparam int unsigned RELOC_COUNT_W = ppl_pkg::GC_SLOT_W + 2;

  typedef logic [ppl_pkg::SB_W-1:0] sb_t;
  typedef logic [ppl_pkg::PAGE_W-1:0] page_t;
  typedef logic [ppl_pkg::DIE_W-1:0] die_t;
  typedef logic [ppl_pkg::DIE_W:0] die_ptr_t;
  typedef logic [ppl_pkg::MAX_DIES-1:0] die_mask_t;
  typedef logic [ppl_pkg::VCOUNT_W-1:0] vcount_t;
  typedef logic [ppl_pkg::ECOUNT_W-1:0] ecount_t;
  typedef logic [ppl_pkg::STREAM_W-1:0] stream_t;
  typedef logic [PEND_COUNT_W-1:0] pend_count_t;
  typedef logic [ADDS_W-1:0] adds_t;
  typedef logic [TICKET_W-1:0] ticket_t;
  typedef logic [RD_COUNT_W-1:0] rd_count_t;

  // one superblock apart from its valid count, with base the removal count at its last release
  typedef struct packed {
    die_mask_t bad_dies;
    ppl_pkg::seq_t release_seq;
    vcount_t base;
    logic [TIME_W-1:0] close_time;
    ecount_t erase_count;
    stream_t stream;
    logic slc;
    ppl_pkg::sb_state_e state;
  } table_entry_t;

  typedef enum logic [3:0] {
    TOP_INIT = 4'd0,
    TOP_READ = 4'd1,
    TOP_STATE = 4'd2,
    TOP_CLOSE = 4'd3,
    TOP_RELEASE = 4'd4,
    TOP_ERASED = 4'd5,
    TOP_USE = 4'd6,
    TOP_MARK_BAD = 4'd7,
    TOP_IMPORT = 4'd8,
    TOP_SET_ERASED = 4'd9,
    TOP_MOUNT_CLOSE = 4'd10
  } table_op_e;

  typedef struct packed {
    table_op_e kind;
    sb_t sb;
    ppl_pkg::sb_state_e state;
    stream_t stream;
    logic slc;
    die_mask_t dies;
    ppl_pkg::seq_t seq;
    vcount_t base;
    ecount_t erase_count;
    logic empty;
  } table_op_t;

  typedef enum logic [TABLE_SOURCE_W-1:0] {
    TSRC_INIT = 4'd0,
    TSRC_BAD = 4'd1,
    TSRC_CLOSE = 4'd2,
    TSRC_RELEASE = 4'd3,
    TSRC_DRAIN = 4'd4,
    TSRC_ERASE_START = 4'd5,
    TSRC_ERASE_DONE = 4'd6,
    TSRC_OPEN = 4'd7,
    TSRC_SUMMARY = 4'd8,
    TSRC_SWEEP = 4'd9,
    TSRC_RETIRE = 4'd10,
    TSRC_IMPORT = 4'd11,
    TSRC_APPLY = 4'd12,
    TSRC_MOUNT = 4'd13
  } table_src_e;

  // the entry is the contents before the op
  typedef struct packed {
    table_src_e src;
    table_op_e kind;
    sb_t sb;
    die_mask_t dies;
    table_entry_t entry;
  } table_rsp_t;

  typedef struct packed {
    sb_t sb;
    ppl_pkg::seq_t seq;
    vcount_t base;
  } release_t;

  typedef struct packed {
    sb_t  sb;
    die_t die;
  } die_event_t;


  typedef enum logic [2:0] {
    BANK_IDLE = 3'd0,
    BANK_OPENING = 3'd1,
    BANK_OPEN = 3'd2,
    BANK_DRAINING = 3'd3,
    BANK_CLOSING = 3'd4
  } bank_state_e;

  // each helper reads only the fields it needs from the whole configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned die_count(ppl_pkg::ppl_cfg_t cfg);
    return cfg.channels * cfg.dies_per_channel;
  endfunction

  // erased superblocks kept ready: one for each host stream and one for gc
  function automatic int unsigned erase_ahead(ppl_pkg::ppl_cfg_t cfg);
    return cfg.host_streams + 1;
  endfunction

  function automatic int unsigned erased_depth(ppl_pkg::ppl_cfg_t cfg);
    return 2 ** $clog2(cfg.host_streams + 1 + ERASE_SLOTS);
  endfunction

  function automatic die_mask_t present_dies(ppl_pkg::ppl_cfg_t cfg);
    return {ppl_pkg::MAX_DIES{1'b1}} >> (ppl_pkg::MAX_DIES - die_count(cfg));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic die_t first_die(die_mask_t dies);
    die_t index;
    index = '0;
    for (int i = ppl_pkg::MAX_DIES - 1; i >= 0; i--) begin
      if (dies[i]) begin
        index = die_t'(i);
      end
    end
    return index;
  endfunction

  // State after the mount walk, given whether the valid count is zero. A reserved data superblock
  // is the dump superblock of an earlier mount, and it is kept only if it still holds data.
  function automatic ppl_pkg::sb_state_e mount_state(ppl_pkg::sb_state_e state, logic empty,
                                                     logic metadata);
    case (state)
      ppl_pkg::SBS_OPEN, ppl_pkg::SBS_CLOSED, ppl_pkg::SBS_RELEASING: begin
        return empty ? ppl_pkg::SBS_FREE : ppl_pkg::SBS_CLOSED;
      end
      ppl_pkg::SBS_RESERVED: begin
        if (metadata) begin
          return state;
        end
        return empty ? ppl_pkg::SBS_FREE : ppl_pkg::SBS_CLOSED;
      end
      ppl_pkg::SBS_RETIRED: begin
        return state;
      end
      default: begin
        return ppl_pkg::SBS_FREE;
      end
    endcase
  endfunction

  function automatic die_mask_t die_bit(die_t die);
    return die_mask_t'(1) << die;
  endfunction

endpackage
