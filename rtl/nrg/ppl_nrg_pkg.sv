package ppl_nrg_pkg;

  // register fields
  localparam int unsigned COST_W = 32;
  localparam int unsigned Q32_W = 32;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned FRACTION_W = 16;
  localparam int unsigned CODE_W = ppl_pkg::ADC_W;
  localparam int unsigned ENERGY_W = ppl_pkg::ENERGY_W;

  // estimator widths, with code^2 - vmin^2 in 24 bits and cap * lsb^2 in Q0.96
  localparam int unsigned SQUARES_W = 2 * CODE_W;
  localparam int unsigned LSB_SQUARE_W = 2 * Q32_W;
  localparam int unsigned SCALE_W = Q32_W + LSB_SQUARE_W;
  localparam int unsigned ENERGY_SHIFT = 57;
  localparam int unsigned LIMB_W = 16;

  // debt arithmetic, kept in units of 2^-32 J and signed
  localparam int unsigned ACC_W = 58;
  localparam int unsigned CEILING_UNIT_SHIFT = 8;

  typedef logic signed [ACC_W-1:0] acc_t;

  typedef struct packed {
    acc_t sum;
    acc_t carry;
  } acc_pair_t;

  // three debt terms into two, modulo 2^ACC_W like the sum they stand for
  function automatic acc_pair_t carry_save(acc_t a, acc_t b, acc_t c);
    acc_pair_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) <<< 1;
    return result;
  endfunction
  localparam int unsigned CEILING_U_W = ENERGY_W - CEILING_UNIT_SHIFT;
  localparam int unsigned RECORDS_PER_PAGE = 4092;
  localparam int unsigned ROOM_W = 12;
  localparam int unsigned PAGES_W = 16;
  localparam int unsigned UNITS_PER_STRIPE = ppl_pkg::UNITS_PER_PAGE;
  localparam int unsigned BUF_ROOM_W = 4;
  localparam int unsigned BUF_STRIPES_W = 14;
  localparam int unsigned STREAMS = 2 ** ppl_pkg::STREAM_W;
  localparam int unsigned OP_COUNT_W = 16;
  localparam int unsigned AMOUNT_W = 16;
  localparam int unsigned GC_PROGRAM_RECORDS = ppl_pkg::UNITS_PER_PAGE;

  // event ports
  localparam int unsigned FLASH_LANES = ppl_pkg::CHANNELS;
  localparam int unsigned LIVE_W = ppl_pkg::UNIT_W + 1;
  localparam int unsigned PAGE_RECORDS_W = 13;
  localparam int unsigned DROP_COUNT_W = 16;
  localparam int unsigned DROP_SOURCES = 3;
  localparam int unsigned DEC_W = 18;
  localparam int unsigned PAGE_QUOTIENT_W = 6;

  // floor(x / 4092) for x below 2^18 as (x * 262401) >> 30, with 262401 = 2^18 + 2^8 + 1
  localparam int unsigned RECIPROCAL_SHIFT = 30;

  // Admission holds this long after a new ceiling or cost value, which must cover the path from
  // the unit's register copy through the scale, the estimate and the ceiling to the limits.
  localparam int unsigned HOLD_CYCLES = 24;
  localparam int unsigned HOLD_W = 5;
  localparam int unsigned SCALE_STAGES = 4;
  localparam int unsigned ESTIMATE_STAGES = 6;
  localparam int unsigned LIMIT_STAGES = 5;

  // admission requesters, in round-robin order
  localparam int unsigned REQUESTERS = 3;
  localparam int unsigned REQ_CMD = 0;
  localparam int unsigned REQ_GC = 1;
  localparam int unsigned REQ_BLK = 2;

  // cost classes of the operations counted in the debt
  typedef enum logic [2:0] {
    NCOST_TLC_PROG = 3'd0,
    NCOST_SLC_PROG = 3'd1,
    NCOST_READ = 3'd2,
    NCOST_ERASE = 3'd3,
    NCOST_LOG_PAGE = 3'd4
  } nrg_cost_e;

  localparam int unsigned COST_CLASSES = 5;
  localparam int unsigned CLASS_W = 3;

  // admission limits, one per distinct step cost
  typedef enum logic [2:0] {
    LIM_ZERO = 3'd0,
    LIM_LOG = 3'd1,
    LIM_STRIPE = 3'd2,
    LIM_LOG_STRIPE = 3'd3,
    LIM_READ = 3'd4,
    LIM_TLC = 3'd5,
    LIM_TLC_LOG = 3'd6,
    LIM_ERASE = 3'd7
  } nrg_limit_e;

  localparam int unsigned LIMITS = 8;

  // page and stripe count changes of one cycle, as table indices
  localparam int unsigned PAGE_STEPS = 4;
  localparam int unsigned PAGE_STEP_MIN = 1;
  localparam int unsigned STRIPE_STEPS = 5;
  localparam int unsigned STRIPE_STEP_MIN = 2;

  // health test
  typedef enum logic [2:0] {
    HT_IDLE = 3'd0,
    HT_WAIT_DEBT = 3'd1,
    HT_LOAD_ON = 3'd2,
    HT_TIMING = 3'd3,
    HT_DIVIDE = 3'd4
  } nrg_ht_phase_e;

  typedef enum logic [3:0] {
    HT_REASON_NONE = 4'd0,
    HT_REASON_DUMP = 4'd1,
    HT_REASON_MARGIN = 4'd2,
    HT_REASON_TIMEOUT = 4'd3,
    HT_REASON_HIGH_START = 4'd4
  } nrg_ht_reason_e;

  typedef struct packed {
    logic [3:0] reason;
    logic [2:0] phase;
    logic aborted;
    logic done;
    logic busy;
  } nrg_ht_status_t;

  // register values the unit reads
  typedef struct packed {
    logic [Q32_W-1:0] cap;
    logic [Q32_W-1:0] adc_lsb;
    logic [CODE_W-1:0] vmin;
    logic [WINDOW_W-1:0] adc_window;
    logic [FRACTION_W-1:0] headroom;
    logic [COST_W-1:0] erase_margin;
    logic [COST_W-1:0] cost_tlc_prog;
    logic [COST_W-1:0] cost_slc_prog;
    logic [COST_W-1:0] cost_read;
    logic [COST_W-1:0] cost_erase;
    logic [COST_W-1:0] cost_log_page;
    logic [COST_W-1:0] cost_fixed;
    logic [CODE_W-1:0] ht_thresh_high;
    logic [CODE_W-1:0] ht_thresh_low;
    logic [31:0] ht_load_current;
    logic [COST_W-1:0] ht_margin;
    logic [31:0] ht_timeout;
  } nrg_regs_t;

  // what one admission step adds to the counts
  typedef struct packed {
    logic legal;
    logic [AMOUNT_W-1:0] records;
    logic buffered;
    logic [ppl_pkg::STREAM_W-1:0] stream;
    logic counted;
    logic [CLASS_W-1:0] cost_class;
  } nrg_step_t;

  function automatic nrg_step_t step_of_request(logic [2:0] kind, logic [AMOUNT_W-1:0] amount,
                                                logic [ppl_pkg::STREAM_W-1:0] stream);
    nrg_step_t step;
    step = '0;
    step.legal = 1'b1;
    step.stream = stream;
    case (kind)
      ppl_pkg::ADM_HOST_WRITE: begin
        step.records  = AMOUNT_W'(1);
        step.buffered = 1'b1;
      end
      ppl_pkg::ADM_TRIM_CHUNK: begin
        step.records = amount;
      end
      ppl_pkg::ADM_HOST_READ, ppl_pkg::ADM_GC_READ: begin
        step.counted = 1'b1;
        step.cost_class = NCOST_READ;
      end
      ppl_pkg::ADM_GC_PROGRAM: begin
        step.records = AMOUNT_W'(GC_PROGRAM_RECORDS);
        step.counted = 1'b1;
        step.cost_class = NCOST_TLC_PROG;
      end
      ppl_pkg::ADM_ERASE: begin
        step.counted = 1'b1;
        step.cost_class = NCOST_ERASE;
      end
      default: begin
        step.legal = 1'b0;
      end
    endcase
    return step;
  endfunction

endpackage
