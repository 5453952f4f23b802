package ppl_csr_pkg;

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned WORD_W = APB_ADDR_W - 2;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [DATA_W-1:0] data_t;

  // word addresses
  localparam word_t W_ID = word_t'(12'h000 >> 2);
  localparam word_t W_VERSION = word_t'(12'h004 >> 2);
  localparam word_t W_GEO_DIES = word_t'(12'h008 >> 2);
  localparam word_t W_GEO_PAGES = word_t'(12'h00C >> 2);
  localparam word_t W_GEO_SUPERBLOCKS = word_t'(12'h010 >> 2);
  localparam word_t W_GEO_LPAS = word_t'(12'h014 >> 2);
  localparam word_t W_GEO_SLOTS = word_t'(12'h018 >> 2);
  localparam word_t W_GEO_MAP = word_t'(12'h01C >> 2);

  localparam word_t W_CTRL = word_t'(12'h040 >> 2);
  localparam word_t W_STATUS = word_t'(12'h044 >> 2);
  localparam word_t W_IRQ_STATUS = word_t'(12'h048 >> 2);
  localparam word_t W_IRQ_ENABLE = word_t'(12'h04C >> 2);
  localparam word_t W_POWER_FAIL_FILTER = word_t'(12'h050 >> 2);

  localparam word_t W_MAP_BASE_LO = word_t'(12'h080 >> 2);
  localparam word_t W_MAP_BASE_HI = word_t'(12'h084 >> 2);
  localparam word_t W_SLOT_BASE_LO = word_t'(12'h088 >> 2);
  localparam word_t W_SLOT_BASE_HI = word_t'(12'h08C >> 2);
  localparam word_t W_GC_BASE_LO = word_t'(12'h090 >> 2);
  localparam word_t W_GC_BASE_HI = word_t'(12'h094 >> 2);
  localparam word_t W_LOG_BASE_LO = word_t'(12'h098 >> 2);
  localparam word_t W_LOG_BASE_HI = word_t'(12'h09C >> 2);
  localparam word_t W_STAGE_BASE_LO = word_t'(12'h0A0 >> 2);
  localparam word_t W_STAGE_BASE_HI = word_t'(12'h0A4 >> 2);
  localparam word_t W_PAD_ADDR_LO = word_t'(12'h0A8 >> 2);
  localparam word_t W_PAD_ADDR_HI = word_t'(12'h0AC >> 2);

  localparam word_t W_CAP = word_t'(12'h100 >> 2);
  localparam word_t W_ADC_LSB = word_t'(12'h104 >> 2);
  localparam word_t W_VMIN = word_t'(12'h108 >> 2);
  localparam word_t W_ADC_WINDOW = word_t'(12'h10C >> 2);
  localparam word_t W_HEADROOM = word_t'(12'h110 >> 2);
  localparam word_t W_ERASE_MARGIN = word_t'(12'h114 >> 2);
  localparam word_t W_ADC_CODE = word_t'(12'h118 >> 2);
  localparam word_t W_ESTIMATE_LO = word_t'(12'h120 >> 2);
  localparam word_t W_ESTIMATE_HI = word_t'(12'h124 >> 2);
  localparam word_t W_DEBT_LO = word_t'(12'h128 >> 2);
  localparam word_t W_DEBT_HI = word_t'(12'h12C >> 2);
  localparam word_t W_CEILING_LO = word_t'(12'h130 >> 2);
  localparam word_t W_CEILING_HI = word_t'(12'h134 >> 2);
  localparam word_t W_COST_TLC_PROG = word_t'(12'h140 >> 2);
  localparam word_t W_COST_SLC_PROG = word_t'(12'h144 >> 2);
  localparam word_t W_COST_READ = word_t'(12'h148 >> 2);
  localparam word_t W_COST_ERASE = word_t'(12'h14C >> 2);
  localparam word_t W_COST_LOG_PAGE = word_t'(12'h150 >> 2);
  localparam word_t W_COST_FIXED = word_t'(12'h154 >> 2);

  localparam word_t W_HT_THRESH_HIGH = word_t'(12'h180 >> 2);
  localparam word_t W_HT_THRESH_LOW = word_t'(12'h184 >> 2);
  localparam word_t W_HT_LOAD_CURRENT = word_t'(12'h188 >> 2);
  localparam word_t W_HT_MARGIN = word_t'(12'h18C >> 2);
  localparam word_t W_HT_TIMEOUT = word_t'(12'h190 >> 2);
  localparam word_t W_HT_STATUS = word_t'(12'h194 >> 2);
  localparam word_t W_HT_CAP_MEASURED = word_t'(12'h198 >> 2);
  localparam word_t W_HT_CYCLES = word_t'(12'h19C >> 2);

  localparam word_t W_SNAP_INTERVAL = word_t'(12'h200 >> 2);
  localparam word_t W_TRIM_CHUNK = word_t'(12'h204 >> 2);
  localparam word_t W_IDLE_TIMEOUT = word_t'(12'h208 >> 2);
  localparam word_t W_HOST_RESERVE = word_t'(12'h20C >> 2);
  localparam word_t W_GC_WATERMARK = word_t'(12'h210 >> 2);
  localparam word_t W_LOG_RESERVE = word_t'(12'h214 >> 2);
  localparam word_t W_FREE_SB = word_t'(12'h218 >> 2);
  localparam word_t W_LOG_FREE = word_t'(12'h21C >> 2);
  localparam word_t W_DURABLE_SEQ_LO = word_t'(12'h220 >> 2);
  localparam word_t W_DURABLE_SEQ_HI = word_t'(12'h224 >> 2);
  localparam word_t W_NEXT_PAGE_NO = word_t'(12'h228 >> 2);
  localparam word_t W_MOUNT_NO = word_t'(12'h22C >> 2);
  localparam word_t W_DUMP_STATUS = word_t'(12'h230 >> 2);
  localparam word_t W_DUMP_UNITS = word_t'(12'h234 >> 2);
  localparam word_t W_RCV_STATUS = word_t'(12'h238 >> 2);
  localparam word_t W_RCV_PAGES = word_t'(12'h23C >> 2);
  localparam word_t W_RCV_RECORDS = word_t'(12'h240 >> 2);
  localparam word_t W_RCV_CYCLES = word_t'(12'h244 >> 2);
  localparam word_t W_GC_STATUS = word_t'(12'h248 >> 2);
  localparam word_t W_MAP_INFLIGHT = word_t'(12'h24C >> 2);

  // event counters sit on consecutive words from here, in counter order
  localparam word_t W_CNT_FIRST = word_t'(12'h300 >> 2);

  typedef enum logic [4:0] {
    CNT_WRITES = 5'd0,
    CNT_READS = 5'd1,
    CNT_BUFFER_HITS = 5'd2,
    CNT_TRIMS = 5'd3,
    CNT_ERRORS = 5'd4,
    CNT_RELEASES = 5'd5,
    CNT_STRIPES = 5'd6,
    CNT_PAD_UNITS = 5'd7,
    CNT_PROG_FAILS = 5'd8,
    CNT_ERASE_FAILS = 5'd9,
    CNT_READ_UNCORR = 5'd10,
    CNT_LOG_PAGES = 5'd11,
    CNT_LOG_REWRITES = 5'd12,
    CNT_SNAPSHOTS = 5'd13,
    CNT_GC_VICTIMS = 5'd14,
    CNT_GC_RELOCATIONS = 5'd15,
    CNT_ERASES = 5'd16,
    CNT_ADMIT_HELD = 5'd17
  } counter_e;

  localparam int unsigned COUNTERS = 18;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNTER_INDEX_W = 5;

  // largest increment of one counter in one cycle: padding units of a program
  localparam int unsigned INCREMENT_W = 5;

  // fixed values
  localparam data_t ID_VALUE = 32'h5050_4C50;
  localparam data_t VERSION_VALUE = 32'h0001_0000;

  // CTRL bits
  localparam int unsigned CTRL_FORMAT = 0;
  localparam int unsigned CTRL_MOUNT = 1;
  localparam int unsigned CTRL_SHUTDOWN = 2;
  localparam int unsigned CTRL_HT_START = 3;
  localparam int unsigned CTRL_BITS = 4;

  // STATUS bits
  localparam int unsigned STATUS_MOUNTED = 0;
  localparam int unsigned STATUS_FORMATTING = 1;
  localparam int unsigned STATUS_MOUNTING = 2;
  localparam int unsigned STATUS_MOUNT_FAILED = 3;
  localparam int unsigned STATUS_DUMP_ACTIVE = 4;
  localparam int unsigned STATUS_DUMP_DONE = 5;
  localparam int unsigned STATUS_FATAL = 6;
  localparam int unsigned STATUS_PF_LATCHED = 7;
  localparam int unsigned STATUS_HT_BUSY = 8;
  localparam int unsigned STATUS_ENERGY_LOW = 9;
  localparam int unsigned STATUS_HOLD_BLK = 10;
  localparam int unsigned STATUS_HOLD_LOG = 11;
  localparam int unsigned STATUS_GC_ACTIVE = 12;
  localparam int unsigned STATUS_BITS = 13;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IRQ_MOUNT_DONE = 0;
  localparam int unsigned IRQ_MOUNT_FAILED = 1;
  localparam int unsigned IRQ_DUMP_DONE = 2;
  localparam int unsigned IRQ_FATAL = 3;
  localparam int unsigned IRQ_POWER_FAIL = 4;
  localparam int unsigned IRQ_ENERGY_LOW = 5;
  localparam int unsigned IRQ_HT_DONE = 6;
  localparam int unsigned IRQ_INTAKE_HELD = 7;
  localparam int unsigned IRQ_BITS = 8;

  // field widths
  localparam int unsigned BASE_HI_W = ppl_pkg::AXI_ADDR_W - DATA_W;
  localparam int unsigned BASE_LO_SHIFT = 12;
  localparam int unsigned FILTER_W = 16;
  localparam int unsigned CODE_W = ppl_pkg::ADC_W;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned FRACTION_W = 16;
  localparam int unsigned ENERGY_W = ppl_pkg::ENERGY_W;
  localparam int unsigned ENERGY_HI_W = ENERGY_W - DATA_W;
  localparam int unsigned SEQ_HI_W = ppl_pkg::SEQ_W - DATA_W;
  localparam int unsigned TRIM_CHUNK_W = 13;
  localparam int unsigned SB_COUNT_W = 16;
  localparam int unsigned LOG_PAGES_W = 24;
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned REASON_W = 4;
  localparam int unsigned RCV_STATE_W = 4;
  localparam int unsigned RCV_ERROR_W = 4;
  localparam int unsigned INFLIGHT_W = 8;

  // register access as the decoder sees it
  typedef enum logic [1:0] {
    ACC_RO  = 2'd0,
    ACC_RW  = 2'd1,
    ACC_W1C = 2'd2,
    ACC_WO  = 2'd3
  } access_e;

  typedef struct packed {
    logic mapped;
    access_e access;
    logic lockable;
  } reg_attr_t;

  function automatic reg_attr_t reg_attr(word_t word);
    reg_attr_t attr;
    attr = '{mapped: 1'b1, access : ACC_RO, lockable: 1'b0};
    case (word)
      W_ID, W_VERSION, W_GEO_DIES, W_GEO_PAGES, W_GEO_SUPERBLOCKS, W_GEO_LPAS, W_GEO_SLOTS,
          W_GEO_MAP, W_STATUS, W_ADC_CODE, W_ESTIMATE_LO, W_ESTIMATE_HI, W_DEBT_LO, W_DEBT_HI,
          W_CEILING_LO, W_CEILING_HI, W_HT_STATUS, W_HT_CAP_MEASURED, W_HT_CYCLES, W_FREE_SB,
          W_LOG_FREE, W_DURABLE_SEQ_LO, W_DURABLE_SEQ_HI, W_NEXT_PAGE_NO, W_MOUNT_NO,
          W_DUMP_STATUS, W_DUMP_UNITS, W_RCV_STATUS, W_RCV_PAGES, W_RCV_RECORDS, W_RCV_CYCLES,
          W_GC_STATUS, W_MAP_INFLIGHT: begin
        attr.access = ACC_RO;
      end
      W_CTRL: begin
        attr.access = ACC_WO;
      end
      W_IRQ_STATUS: begin
        attr.access = ACC_W1C;
      end
      W_IRQ_ENABLE, W_POWER_FAIL_FILTER, W_CAP, W_ADC_LSB, W_VMIN, W_ADC_WINDOW, W_HEADROOM,
          W_ERASE_MARGIN, W_HT_THRESH_HIGH, W_HT_THRESH_LOW, W_HT_LOAD_CURRENT, W_HT_MARGIN,
          W_HT_TIMEOUT, W_SNAP_INTERVAL, W_TRIM_CHUNK, W_IDLE_TIMEOUT, W_HOST_RESERVE,
          W_GC_WATERMARK, W_LOG_RESERVE: begin
        attr.access = ACC_RW;
      end
      W_MAP_BASE_LO, W_MAP_BASE_HI, W_SLOT_BASE_LO, W_SLOT_BASE_HI, W_GC_BASE_LO, W_GC_BASE_HI,
          W_LOG_BASE_LO, W_LOG_BASE_HI, W_STAGE_BASE_LO, W_STAGE_BASE_HI, W_PAD_ADDR_LO,
          W_PAD_ADDR_HI, W_COST_TLC_PROG, W_COST_SLC_PROG, W_COST_READ, W_COST_ERASE,
          W_COST_LOG_PAGE, W_COST_FIXED: begin
        attr.access   = ACC_RW;
        attr.lockable = 1'b1;
      end
      default: begin
        attr.mapped = (word >= W_CNT_FIRST) && (word < W_CNT_FIRST + word_t'(COUNTERS));
        attr.access = ACC_RW;
      end
    endcase
    return attr;
  endfunction

  // reset values of the writable registers
  localparam logic [FILTER_W-1:0] RESET_POWER_FAIL_FILTER = 16'h0010;
  localparam logic [WINDOW_W-1:0] RESET_ADC_WINDOW = 16'h0010;
  localparam data_t RESET_COST = 32'hFFFF_FFFF;
  localparam data_t RESET_HT_TIMEOUT = 32'hFFFF_FFFF;
  localparam data_t RESET_SNAP_INTERVAL = 32'h0000_0400;
  localparam logic [TRIM_CHUNK_W-1:0] RESET_TRIM_CHUNK = 13'h0FFC;
  localparam data_t RESET_IDLE_TIMEOUT = 32'h0000_7D00;
  localparam logic [SB_COUNT_W-1:0] RESET_HOST_RESERVE = 16'h0004;
  localparam logic [SB_COUNT_W-1:0] RESET_GC_WATERMARK = 16'h0008;

  // DRAM bases: six LO and HI pairs on consecutive words, LO first
  typedef enum logic [2:0] {
    BASE_MAP = 3'd0,
    BASE_SLOT = 3'd1,
    BASE_GC = 3'd2,
    BASE_LOG = 3'd3,
    BASE_STAGE = 3'd4,
    BASE_PAD = 3'd5
  } base_e;

  localparam int unsigned BASES = 6;
  localparam int unsigned BASE_LO_W = DATA_W - BASE_LO_SHIFT;

  // cost registers on consecutive words
  typedef enum logic [2:0] {
    COST_TLC_PROG = 3'd0,
    COST_SLC_PROG = 3'd1,
    COST_READ = 3'd2,
    COST_ERASE = 3'd3,
    COST_LOG_PAGE = 3'd4,
    COST_FIXED = 3'd5
  } cost_e;

  localparam int unsigned COSTS = 6;

  // register layouts
  typedef struct packed {
    logic [7:0] rewrite_limit;
    logic [7:0] host_streams;
    logic [7:0] dies_per_channel;
    logic [7:0] channels;
  } geo_dies_t;

  typedef struct packed {
    logic [15:0] slc_pages;
    logic [15:0] tlc_pages;
  } geo_pages_t;

  typedef struct packed {
    logic [7:0]  log_sb_count;
    logic [7:0]  log_sb_first;
    logic [15:0] superblocks;
  } geo_superblocks_t;

  typedef struct packed {
    logic [15:0] gc_slots;
    logic [15:0] slots;
  } geo_slots_t;

  typedef struct packed {
    logic [7:0]  fop_queue_depth;
    logic [7:0]  map_inflight;
    logic [15:0] segment_entries;
  } geo_map_t;

  typedef struct packed {
    logic [3:0] reserved1;
    logic [CODE_W-1:0] code;
    logic [3:0] reserved0;
    logic [CODE_W-1:0] last;
  } adc_code_t;

  typedef struct packed {
    logic [19:0] reserved2;
    logic [REASON_W-1:0] reason;
    logic reserved1;
    logic [PHASE_W-1:0] phase;
    logic reserved0;
    logic aborted;
    logic done;
    logic busy;
  } ht_status_t;

  typedef struct packed {
    logic [5:0] reserved1;
    logic [ppl_pkg::SB_W-1:0] dump_sb;
    logic [9:0] reserved0;
    logic summary_skipped;
    logic summary_written;
    logic cause;
    logic [PHASE_W-1:0] phase;
  } dump_status_t;

  typedef struct packed {
    logic [18:0] reserved1;
    logic summary_counts;
    logic [RCV_ERROR_W-1:0] error;
    logic [3:0] reserved0;
    logic [RCV_STATE_W-1:0] state;
  } rcv_status_t;

  typedef struct packed {
    logic [5:0] reserved1;
    logic [ppl_pkg::SB_W-1:0] victim;
    logic [14:0] reserved0;
    logic active;
  } gc_status_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [INFLIGHT_W-1:0] peak;
    logic [INFLIGHT_W-1:0] current;
  } map_inflight_t;

  // admission requesters reporting a held request
  localparam int unsigned ADMIT_REQUESTERS = 3;

endpackage
