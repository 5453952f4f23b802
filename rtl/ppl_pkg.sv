package ppl_pkg;

  // configuration
  typedef struct packed {
    int unsigned channels;
    int unsigned dies_per_channel;
    int unsigned tlc_pages;
    int unsigned slc_pages;
    int unsigned superblocks;
    int unsigned lpas;
    int unsigned slots;
    int unsigned gc_slots;
    int unsigned segment_entries;
    int unsigned host_streams;
    int unsigned map_inflight;
    int unsigned log_sb_first;
    int unsigned log_sb_count;
    int unsigned fop_queue_depth;
    int unsigned rewrite_limit;
  } ppl_cfg_t;

  localparam ppl_cfg_t PPL_CFG_PROD = '{
      channels: 8,
      dies_per_channel: 8,
      tlc_pages: 2048,
      slc_pages: 682,
      superblocks: 1024,
      lpas: 1875000000,
      slots: 2048,
      gc_slots: 256,
      segment_entries: 8192,
      host_streams: 4,
      map_inflight: 64,
      log_sb_first: 1,
      log_sb_count: 12,
      fop_queue_depth: 16,
      rewrite_limit: 3
  };

  // small geometry for simulation: one die per channel, short blocks
  localparam ppl_cfg_t PPL_CFG_TEST = '{
      channels: 8,
      dies_per_channel: 1,
      tlc_pages: 16,
      slc_pages: 8,
      superblocks: 32,
      lpas: 12288,
      slots: 128,
      gc_slots: 32,
      segment_entries: 1024,
      host_streams: 4,
      map_inflight: 64,
      log_sb_first: 1,
      log_sb_count: 4,
      fop_queue_depth: 8,
      rewrite_limit: 3
  };

  // the test geometry with a full write buffer and a dump superblock of 4,096 SLC units
  localparam ppl_cfg_t PPL_CFG_DUMP8M = '{
      channels: 8,
      dies_per_channel: 1,
      tlc_pages: 192,
      slc_pages: 64,
      superblocks: 64,
      lpas: 12288,
      slots: 2048,
      gc_slots: 32,
      segment_entries: 1024,
      host_streams: 4,
      map_inflight: 64,
      log_sb_first: 1,
      log_sb_count: 4,
      fop_queue_depth: 8,
      rewrite_limit: 3
  };

  // 1,024 superblocks of 768 units at 7% overprovisioning, so the free-pool reserves are a small
  // share of the spare space as in production; 64 slots fit the dump superblock of 2 SLC pages,
  // and 16 log superblocks hold two checkpoint rounds of 89 segments
  localparam ppl_cfg_t PPL_CFG_STEADY = '{
      channels: 8,
      dies_per_channel: 1,
      tlc_pages: 6,
      slc_pages: 2,
      superblocks: 1024,
      lpas: 722063,
      slots: 64,
      gc_slots: 32,
      segment_entries: 8192,
      host_streams: 4,
      map_inflight: 64,
      log_sb_first: 1,
      log_sb_count: 16,
      fop_queue_depth: 8,
      rewrite_limit: 3
  };

  // the test geometry with superblocks of 768 units, so the short steady-state run closes
  // superblocks and runs GC within a few thousand writes. 64 slots fit the dump superblock of
  // 2 SLC pages, and 8 log superblocks hold two checkpoint rounds, a dump and LOG_RESERVE.
  localparam ppl_cfg_t PPL_CFG_STEADY_SHORT = '{
      channels: 8,
      dies_per_channel: 1,
      tlc_pages: 6,
      slc_pages: 2,
      superblocks: 32,
      lpas: 12288,
      slots: 64,
      gc_slots: 32,
      segment_entries: 1024,
      host_streams: 4,
      map_inflight: 64,
      log_sb_first: 1,
      log_sb_count: 8,
      fop_queue_depth: 8,
      rewrite_limit: 3
  };

  // 256 superblocks of 768 units at 7% overprovisioning, small enough for three writes of the
  // logical space in a couple of simulator hours; 32 GC slots per die, against 4 in production,
  // keep relocation on eight dies from limiting the host rate
  localparam ppl_cfg_t PPL_CFG_STEADY_MID = '{
      channels: 8,
      dies_per_channel: 1,
      tlc_pages: 6,
      slc_pages: 2,
      superblocks: 256,
      lpas: 176568,
      slots: 64,
      gc_slots: 256,
      segment_entries: 8192,
      host_streams: 4,
      map_inflight: 64,
      log_sb_first: 1,
      log_sb_count: 8,
      fop_queue_depth: 8,
      rewrite_limit: 3
  };

  // smallest geometry at which requests still collide, for proofs
  localparam ppl_cfg_t PPL_CFG_FORMAL = '{
      channels: 8,
      dies_per_channel: 1,
      tlc_pages: 4,
      slc_pages: 2,
      superblocks: 8,
      lpas: 64,
      slots: 8,
      gc_slots: 4,
      segment_entries: 32,
      host_streams: 2,
      map_inflight: 4,
      log_sb_first: 1,
      log_sb_count: 2,
      fop_queue_depth: 4,
      rewrite_limit: 2
  };

  // reduced geometry for layout of the largest units: one die per channel, a quarter of the slots and superblocks
  localparam ppl_cfg_t PPL_CFG_LAYOUT = '{
      channels: 8,
      dies_per_channel: 1,
      tlc_pages: 2048,
      slc_pages: 682,
      superblocks: 256,
      lpas: 58593750,
      slots: 512,
      gc_slots: 256,
      segment_entries: 8192,
      host_streams: 4,
      map_inflight: 64,
      log_sb_first: 1,
      log_sb_count: 8,
      fop_queue_depth: 16,
      rewrite_limit: 3
  };

  // fixed field widths, sized for the production geometry
  localparam int unsigned CHANNELS = 8;
  localparam int unsigned MAX_DIES = 64;
  localparam int unsigned UNITS_PER_PAGE = 16;
  localparam int unsigned LPA_W = 31;
  localparam int unsigned SB_W = 10;
  localparam int unsigned PAGE_W = 11;
  localparam int unsigned DIE_W = 6;
  localparam int unsigned CHAN_W = 3;
  localparam int unsigned UNIT_W = 4;
  localparam int unsigned PPA_W = SB_W + PAGE_W + DIE_W + UNIT_W;
  localparam int unsigned ENTRY_W = 32;
  localparam int unsigned SLOT_W = 11;
  localparam int unsigned GC_SLOT_W = 8;
  localparam int unsigned STREAM_W = 3;
  localparam int unsigned CMD_ID_W = 16;
  localparam int unsigned HZ_W = 6;
  localparam int unsigned VCOUNT_W = 22;
  localparam int unsigned ECOUNT_W = 20;
  localparam int unsigned SEQ_W = 64;
  localparam int unsigned PAGENO_W = 32;
  localparam int unsigned SEG_W = 18;
  localparam int unsigned TRIM_COUNT_W = 32;
  localparam int unsigned OP_ID_W = 16;
  localparam int unsigned CTX_W = 16;
  localparam int unsigned ADC_W = 12;
  localparam int unsigned ENERGY_W = 48;
  localparam int unsigned STATUS_W = 4;

  // DRAM port
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_CLIENT_ID_W = 2;
  localparam int unsigned UNIT_ADDR_W = AXI_ADDR_W - 12;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  // host streams and internal streams share one stream number space
  localparam logic [STREAM_W-1:0] STREAM_GC = 3'd6;
  localparam logic [STREAM_W-1:0] STREAM_DUMP = 3'd7;

  // map entries
  localparam logic [ENTRY_W-1:0] ENTRY_UNMAPPED = '1;
  localparam int unsigned ENTRY_TAG_BIT = 31;

  typedef struct packed {
    logic [SB_W-1:0]   sb;
    logic [PAGE_W-1:0] page;
    logic [DIE_W-1:0]  die;
    logic [UNIT_W-1:0] unit;
  } ppa_t;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [LPA_W-1:0] lpa_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [UNIT_ADDR_W-1:0] unit_addr_t;

  function automatic logic entry_is_unmapped(entry_t entry);
    return entry == ENTRY_UNMAPPED;
  endfunction

  function automatic logic entry_is_tag(entry_t entry);
    return entry[ENTRY_TAG_BIT] && (entry != ENTRY_UNMAPPED);
  endfunction

  function automatic logic entry_is_ppa(entry_t entry);
    return !entry[ENTRY_TAG_BIT];
  endfunction

  function automatic entry_t entry_from_tag(slot_t slot);
    return {1'b1, {(ENTRY_W - 1 - SLOT_W) {1'b0}}, slot};
  endfunction

  function automatic entry_t entry_from_ppa(ppa_t ppa);
    return {1'b0, ppa};
  endfunction

  function automatic slot_t entry_slot(entry_t entry);
    return entry[SLOT_W-1:0];
  endfunction

  function automatic ppa_t entry_ppa(entry_t entry);
    return ppa_t'(entry[PPA_W-1:0]);
  endfunction

  // the channel number is the low bits of the die number, so consecutive dies sit on different channels
  function automatic logic [CHAN_W-1:0] die_channel(logic [DIE_W-1:0] die);
    return die[CHAN_W-1:0];
  endfunction

  // host command descriptor, one per 128-bit beat
  typedef enum logic [3:0] {
    HOP_WRITE = 4'd1,
    HOP_READ  = 4'd2,
    HOP_TRIM  = 4'd3
  } host_op_e;

  localparam int unsigned CMD_DATA_W = 128;

  typedef struct packed {
    logic [31:0] reserved3;
    logic [31:0] operand;
    logic reserved2;
    logic [LPA_W-1:0] lpa;
    logic [CMD_ID_W-1:0] cmd_id;
    logic [4:0] reserved1;
    logic [STREAM_W-1:0] stream;
    logic [3:0] reserved0;
    logic [3:0] opcode;
  } cmd_desc_t;

  // completion stream, one per 64-bit beat
  localparam int unsigned CPL_DATA_W = 64;

  typedef enum logic [1:0] {
    CPL_HOST = 2'd0,
    CPL_RELEASE = 2'd1
  } cpl_kind_e;

  typedef enum logic [STATUS_W-1:0] {
    ST_OK = 4'd0,
    ST_BAD_OPCODE = 4'd1,
    ST_LPA_RANGE = 4'd2,
    ST_BAD_SLOT = 4'd3,
    ST_BAD_FIELD = 4'd4,
    ST_NOT_MOUNTED = 4'd5,
    ST_POWER_FAIL = 4'd6,
    ST_MEDIA_ERROR = 4'd7,
    ST_FATAL = 4'd8
  } status_e;

  typedef struct packed {
    logic [20:0] reserved2;
    logic [SLOT_W-1:0] slot;
    logic [CMD_ID_W-1:0] cmd_id;
    logic [5:0] reserved1;
    logic unmapped;
    logic buffer_hit;
    logic [STATUS_W-1:0] status;
    logic [1:0] reserved0;
    logic [1:0] kind;
  } cpl_t;

  // flash channel request: a header beat, then one beat per unit
  localparam int unsigned FL_DATA_W = 64;

  typedef enum logic [2:0] {
    FOP_READ = 3'd0,
    FOP_PROGRAM = 3'd1,
    FOP_SLC_PROGRAM = 3'd2,
    FOP_ERASE = 3'd3
  } fl_op_e;

  typedef struct packed {
    logic [10:0] reserved1;
    logic [4:0] unit_count;
    logic [OP_ID_W-1:0] op_id;
    logic reserved0;
    logic [PAGE_W-1:0] page;
    logic [SB_W-1:0] block;
    logic [DIE_W-1:0] die;
    logic slc;
    logic [2:0] op;
  } fl_req_hdr_t;

  typedef struct packed {
    logic spare_valid;
    logic [LPA_W-1:0] spare_lpa;
    logic [UNIT_W-1:0] unit;
    unit_addr_t addr;
  } fl_req_unit_t;

  // flash channel status: a header beat, then one beat per unit of a read
  typedef enum logic [1:0] {
    FRES_OK = 2'd0,
    FRES_FAIL = 2'd1,
    FRES_UNCORRECTABLE = 2'd2
  } fl_result_e;

  typedef struct packed {
    logic [39:0] reserved;
    logic [4:0] unit_count;
    logic erased;
    logic [1:0] result;
    logic [OP_ID_W-1:0] op_id;
  } fl_sts_hdr_t;

  typedef struct packed {
    logic [25:0] reserved;
    logic spare_valid;
    logic [LPA_W-1:0] spare_lpa;
    logic erased;
    logic uncorrectable;
    logic [UNIT_W-1:0] unit;
  } fl_sts_unit_t;

  // AXI4 channels, used as the request and response structs of every DRAM client
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  // DRAM clients, each with its own ID
  typedef enum logic [AXI_CLIENT_ID_W-1:0] {
    DRAM_MAP  = 2'd0,
    DRAM_JRNL = 2'd1,
    DRAM_BLK  = 2'd2,
    DRAM_RCV  = 2'd3
  } dram_client_e;

  // map pipeline operations
  typedef enum logic [2:0] {
    MOP_LOOKUP = 3'd0,
    MOP_INSTALL = 3'd1,
    MOP_COMMIT = 3'd2,
    MOP_REMAP = 3'd3,
    MOP_TRIM = 3'd4,
    MOP_GC_CHECK = 3'd5,
    MOP_REPLAY = 3'd6
  } map_op_e;

  typedef enum logic [2:0] {
    MSRC_HOST = 3'd0,
    MSRC_TRIM = 3'd1,
    MSRC_COMMIT = 3'd2,
    MSRC_GC = 3'd3,
    MSRC_DUMP = 3'd4,
    MSRC_REPLAY = 3'd5
  } map_src_e;

  // one map operation; ppa is the new value, expected the value a remap or gc check needs to find
  typedef struct packed {
    logic [2:0] op;
    logic [2:0] src;
    logic [HZ_W-1:0] hz;
    lpa_t lpa;
    slot_t slot;
    logic [GC_SLOT_W-1:0] gc_slot;
    entry_t ppa;
    entry_t expected;
    unit_addr_t dest;
    logic [CMD_ID_W-1:0] cmd_id;
    logic trim_last;
  } map_req_t;

  // result of one retired map operation
  typedef struct packed {
    logic [2:0] op;
    logic [2:0] src;
    logic [HZ_W-1:0] hz;
    lpa_t lpa;
    slot_t slot;
    logic [GC_SLOT_W-1:0] gc_slot;
    entry_t found;
    logic applied;
    logic error;
    logic [CMD_ID_W-1:0] cmd_id;
    logic trim_last;
  } map_rsp_t;

  // ledger events from the map pipeline to the write buffer, in pipeline order
  typedef enum logic [2:0] {
    SEV_INSTALL = 3'd0,
    SEV_COMMIT_HIT = 3'd1,
    SEV_COMMIT_MISS = 3'd2,
    SEV_TRIM_TAG = 3'd3,
    SEV_PIN = 3'd4,
    SEV_ERROR = 3'd5
  } slot_evt_e;

  // install: slot takes lpa; durable is the old value unless inherit is set, then it comes from superseded
  typedef struct packed {
    logic [2:0] kind;
    slot_t slot;
    lpa_t lpa;
    entry_t durable;
    logic inherit;
    slot_t superseded;
  } slot_evt_t;

  // map delta, the history record of one map change
  typedef enum logic [2:0] {
    DR_COMMIT = 3'd0,
    DR_TRIM   = 3'd1,
    DR_REMAP  = 3'd2,
    DR_DUMP   = 3'd3,
    DR_REPLAY = 3'd4
  } delta_reason_e;

  typedef struct packed {
    logic [2:0] reason;
    lpa_t lpa;
    entry_t old_entry;
    entry_t new_entry;
  } delta_t;

  // log record, 16 bytes
  localparam int unsigned RECORD_W = 128;
  localparam int unsigned REC_TYPE_W = 8;
  localparam int unsigned REC_REASON_W = 8;
  localparam int unsigned REC_LPA_W = 32;
  localparam int unsigned REC_SB_W = 16;
  localparam int unsigned REC_BYTE_W = 8;
  localparam int unsigned REC_COUNT_W = 32;
  localparam int unsigned SEQ_LOW_W = 16;

  typedef enum logic [7:0] {
    REC_PAD = 8'h00,
    REC_MAP_DELTA = 8'h01,
    REC_SB_OPEN = 8'h02,
    REC_SB_ERASED = 8'h03,
    REC_DIE_BAD = 8'h04,
    REC_DUMP_RESERVED = 8'h05,
    REC_SB_RETIRED = 8'h06
  } record_type_e;

  typedef struct packed {
    logic [SEQ_LOW_W-1:0] seq_low;
    entry_t new_entry;
    entry_t old_entry;
    logic [REC_LPA_W-1:0] lpa;
    logic [REC_REASON_W-1:0] reason;
    logic [REC_TYPE_W-1:0] rtype;
  } rec_delta_t;

  // block events share one layout: superblock, die, stream, mode and a count
  typedef struct packed {
    logic [SEQ_LOW_W-1:0] seq_low;
    logic [31:0] reserved;
    logic [REC_COUNT_W-1:0] count;
    logic [REC_BYTE_W-1:0] mode;
    logic [REC_BYTE_W-1:0] stream;
    logic [REC_BYTE_W-1:0] die;
    logic [REC_SB_W-1:0] sb;
    logic [REC_TYPE_W-1:0] rtype;
  } rec_block_t;

  // block events from the block manager to the log writer
  typedef struct packed {
    logic [7:0] rtype;
    logic [SB_W-1:0] sb;
    logic [DIE_W-1:0] die;
    logic [STREAM_W-1:0] stream;
    logic slc;
    logic [ECOUNT_W-1:0] count;
  } blk_evt_t;

  // log page, 64 KiB: optional segment at offset 0, records after it, trailer in the last 64 bytes
  localparam int unsigned LOG_PAGE_BYTES = 65536;
  localparam int unsigned TRAILER_BYTES = 64;
  localparam int unsigned VERSION_W = 16;
  localparam int unsigned TRAILER_COUNT_W = 16;
  localparam int unsigned PAGE_SEGMENT_W = 32;
  localparam int unsigned FORMAT_SB_W = 16;
  localparam int unsigned FORMAT_POS_W = 16;
  localparam int unsigned FORMAT_FLAG_W = 8;
  localparam logic [31:0] PAGE_MAGIC = 32'h474c_5050;

  typedef enum logic [7:0] {
    PG_LOG = 8'h01,
    PG_SUMMARY = 8'h02,
    PG_COMMIT = 8'h03,
    PG_ANCHOR = 8'h04
  } page_type_e;

  // packed from the high end, so the crc sits in the last four bytes of the page
  typedef struct packed {
    logic [31:0] crc;
    logic [159:0] reserved1;
    seq_t snapshot_seq;
    logic [PAGE_SEGMENT_W-1:0] segment;
    logic [15:0] reserved0;
    logic [TRAILER_COUNT_W-1:0] record_count;
    seq_t first_seq;
    logic [PAGENO_W-1:0] page_no;
    logic [31:0] mount;
    logic [VERSION_W-1:0] version;
    logic [7:0] flags;
    logic [7:0] ptype;
    logic [31:0] magic;
  } page_trailer_t;

  localparam int unsigned TRAILER_FLAG_SEGMENT = 0;
  localparam int unsigned TRAILER_FLAG_LAST_OF_DUMP = 1;

  // anchor body, at offset 0 of an anchor page
  typedef struct packed {
    logic [31:0] crc;
    logic [127:0] reserved;
    logic [FORMAT_SB_W-1:0] dump_sb;
    logic [FORMAT_SB_W-1:0] log_sb_count;
    logic [FORMAT_SB_W-1:0] log_sb_first;
    logic [FORMAT_POS_W-1:0] start_die;
    logic [FORMAT_POS_W-1:0] start_page;
    logic [FORMAT_SB_W-1:0] start_sb;
    seq_t start_seq;
    logic [PAGENO_W-1:0] start_page_no;
    logic [31:0] mount;
    seq_t anchor_no;
    logic [VERSION_W-1:0] version;
    logic [7:0] flags;
    logic [7:0] ptype;
    logic [31:0] magic;
  } anchor_t;

  // commit record body, at offset 0 of the last page of a dump
  typedef struct packed {
    logic [63:0] reserved1;
    logic [31:0] summary_page_no;
    logic [FORMAT_SB_W-1:0] dump_sb;
    logic [7:0] reason;
    logic [FORMAT_FLAG_W-1:0] summary_written;
    seq_t last_seq;
    logic [31:0] dump_no;
    logic [31:0] reserved0;
  } commit_rec_t;

  // block summary entry, 16 bytes per superblock
  typedef enum logic [2:0] {
    SBS_FREE = 3'd0,
    SBS_ERASING = 3'd1,
    SBS_ERASED = 3'd2,
    SBS_OPEN = 3'd3,
    SBS_CLOSED = 3'd4,
    SBS_RELEASING = 3'd5,
    SBS_RESERVED = 3'd6,
    SBS_RETIRED = 3'd7
  } sb_state_e;

  typedef struct packed {
    logic [MAX_DIES-1:0] bad_dies;
    logic [5:0] reserved;
    logic [2:0] state;
    logic slc;
    logic [STREAM_W-1:0] stream;
    logic [ECOUNT_W-1:0] erase_count;
    logic [8:0] reserved1;
    logic [VCOUNT_W-1:0] valid_count;
  } summary_entry_t;

  // one superblock as the block manager shows it to the GC sweep
  typedef struct packed {
    logic [SB_W-1:0] sb;
    logic [2:0] state;
    logic slc;
    logic [MAX_DIES-1:0] bad_dies;
    logic [VCOUNT_W-1:0] valid_count;
    logic [31:0] close_seq;
  } sweep_entry_t;

  // flash operation requests into the scheduler, in priority order of the class
  typedef enum logic [2:0] {
    FCLS_LOG = 3'd0,
    FCLS_HOST_READ = 3'd1,
    FCLS_HOST_PROG = 3'd2,
    FCLS_GC = 3'd3,
    FCLS_ERASE = 3'd4
  } fop_class_e;

  // the requester's context rides in place of the op id and comes back with the status
  typedef struct packed {
    logic [2:0]  cls;
    fl_req_hdr_t hdr;
  } fop_req_t;

  typedef struct packed {fl_sts_hdr_t hdr;} fop_sts_t;

  // placement of one stripe by the block manager
  typedef struct packed {logic [STREAM_W-1:0] stream;} place_req_t;

  typedef struct packed {
    logic [SB_W-1:0] sb;
    logic [PAGE_W-1:0] page;
    logic [DIE_W-1:0] die;
    logic slc;
  } place_rsp_t;

  // energy admission
  typedef enum logic [2:0] {
    ADM_HOST_WRITE = 3'd0,
    ADM_TRIM_CHUNK = 3'd1,
    ADM_HOST_READ = 3'd2,
    ADM_GC_READ = 3'd3,
    ADM_GC_PROGRAM = 3'd4,
    ADM_ERASE = 3'd5
  } adm_kind_e;

  localparam int unsigned ADM_KINDS = 6;

  // log space: the reserve and the longest snapshot interval that the log superblocks hold
  // each function reads only the sizes it needs from the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  localparam int unsigned LOG_STOPS = 2;
  localparam int unsigned LOG_FULL_RECORDS = (LOG_PAGE_BYTES - TRAILER_BYTES) / (RECORD_W / 8);
  localparam int unsigned SNAP_INTERVAL_RESET = 1024;

  function automatic int unsigned log_sb_positions(ppl_cfg_t cfg);
    return cfg.slc_pages * cfg.channels * cfg.dies_per_channel;
  endfunction

  function automatic int unsigned log_segments(ppl_cfg_t cfg);
    return (cfg.lpas + cfg.segment_entries - 1) / cfg.segment_entries;
  endfunction

  function automatic int unsigned log_segment_records(ppl_cfg_t cfg);
    return (LOG_PAGE_BYTES - TRAILER_BYTES - cfg.segment_entries * (ENTRY_W / 8)) / (RECORD_W / 8);
  endfunction

  // pages of a dump with nothing pending: the records still to come, packed at segment-page
  // capacity, the page they may start part full, the summary and the commit page
  function automatic int unsigned log_dump_pages(ppl_cfg_t cfg);
    int unsigned records;
    records = cfg.slots + cfg.map_inflight + cfg.gc_slots + LOG_FULL_RECORDS +
        2 * cfg.channels * cfg.dies_per_channel;
    return (records + log_segment_records(cfg) - 1) / log_segment_records(cfg) + 3;
  endfunction

  // a stop: the dump, one torn position per channel, the mount's summary and block events
  function automatic int unsigned log_stop_pages(ppl_cfg_t cfg);
    return log_dump_pages(cfg) + cfg.channels + 2;
  endfunction

  function automatic int unsigned log_reserve_pages(ppl_cfg_t cfg);
    int unsigned snapshots;
    snapshots = (log_sb_positions(cfg) < log_segments(cfg)) ? log_sb_positions(cfg) :
        log_segments(cfg);
    return snapshots + 1 + log_dump_pages(
        cfg
    ) + 3 + LOG_STOPS * log_stop_pages(
        cfg
    ) + cfg.rewrite_limit + cfg.slc_pages;
  endfunction

  // positions left for records once a round of snapshot pages, one log superblock and the reserve
  // are taken, or zero where they do not fit
  function automatic int unsigned log_record_room(ppl_cfg_t cfg);
    int unsigned taken;
    taken = log_segments(cfg) + 1 + log_sb_positions(cfg) + log_reserve_pages(cfg);
    return (cfg.log_sb_count * log_sb_positions(
        cfg
    ) > taken) ? cfg.log_sb_count * log_sb_positions(
        cfg
    ) - taken : 0;
  endfunction

  function automatic int unsigned log_snap_interval_max(ppl_cfg_t cfg);
    return int'((longint'(log_record_room(cfg)) * longint'(LOG_FULL_RECORDS)) /
                longint'(log_segments(cfg)));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
