package ppl_dump_pkg;

  // field widths shared with the register block
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned FILTER_W = 16;
  localparam int unsigned UNITS_W = 32;
  localparam int unsigned REASON_W = 8;
  localparam int unsigned STREAMS = 2 ** ppl_pkg::STREAM_W;

  // DUMP_STATUS.PHASE
  typedef enum logic [PHASE_W-1:0] {
    PHASE_IDLE = 3'd0,
    PHASE_DRAIN = 3'd1,
    PHASE_SLOTS = 3'd2,
    PHASE_LOG = 3'd3,
    PHASE_SUMMARY = 3'd4,
    PHASE_COMMIT = 3'd5,
    PHASE_DONE = 3'd6,
    PHASE_FAILED = 3'd7
  } dump_phase_e;

  // DUMP_STATUS.CAUSE
  localparam logic CAUSE_POWER_FAIL = 1'b0;
  localparam logic CAUSE_SHUTDOWN = 1'b1;

  // reason field of the commit record
  localparam logic [REASON_W-1:0] REASON_POWER_FAIL = 8'd1;
  localparam logic [REASON_W-1:0] REASON_SHUTDOWN = 8'd2;

endpackage
