package ppl_map_pkg;

  import ppl_pkg::*;

  // DRAM beats and entries within them
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int unsigned ENTRY_BYTES = ENTRY_W / 8;
  localparam int unsigned ENTRY_SHIFT = $clog2(ENTRY_BYTES);
  localparam int unsigned WORD_W = $clog2(BEAT_BYTES / ENTRY_BYTES);
  localparam int unsigned ORDER_W = HZ_W + 1;

  // field widths of the shared formats
  localparam int unsigned OP_W = $bits(map_op_e);
  localparam int unsigned SRC_W = $bits(map_src_e);
  localparam int unsigned REASON_W = $bits(delta_reason_e);
  localparam int unsigned SEVT_KIND_W = $bits(slot_evt_e);
  localparam int unsigned AXI_RESP_W = $bits(AXI_RESP_OKAY);
  localparam int unsigned UNIT_COUNT_W = UNIT_W + 1;

  // write-backs of an entry after an error answer to its op's own map write
  localparam int unsigned RESTORE_TRIES = 4;
  localparam int unsigned RESTORE_TRY_W = $clog2(RESTORE_TRIES + 1);

  // event counts towards the block manager and the energy unit
  localparam int unsigned RD_COUNT_W = 16;
  localparam int unsigned DROP_COUNT_W = 16;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [WORD_W-1:0] word_t;

  typedef struct packed {
    word_t  word;
    entry_t value;
  } write_data_t;

  // the error answer to a dump commit's write is not reported to the dump
  typedef struct packed {
    logic early;
    logic dump_commit;
    beat_t beat;
    write_data_t data;
  } write_t;

  // an evaluated op, waiting to retire
  typedef struct packed {
    logic [ORDER_W-1:0] order;
    logic [OP_W-1:0] op;
    logic [SRC_W-1:0] src;
    logic [HZ_W-1:0] hz;
    lpa_t lpa;
    slot_t slot;
    logic [GC_SLOT_W-1:0] gc_slot;
    logic [CMD_ID_W-1:0] cmd_id;
    logic trim_last;
    unit_addr_t dest;
    entry_t found;
    logic applied;
    logic error;
    logic write;
    logic early;
    logic credit;
    logic delta_valid;
    logic [REASON_W-1:0] delta_reason;
    entry_t delta_old;
    entry_t delta_new;
    logic sevt_valid;
    logic [SEVT_KIND_W-1:0] sevt_kind;
    slot_t sevt_slot;
    logic sevt_inherit;
    logic flash_read;
  } retire_t;

endpackage
