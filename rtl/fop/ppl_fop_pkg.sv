package ppl_fop_pkg;

  // requester ports, one per source of flash operations
  localparam int unsigned FOP_REQUESTERS = 6;
  localparam int unsigned FOP_REQ_W = 3;

  typedef enum logic [FOP_REQ_W-1:0] {
    FOP_REQ_JRNL = 3'd0,
    FOP_REQ_HRD  = 3'd1,
    FOP_REQ_PRG  = 3'd2,
    FOP_REQ_GC   = 3'd3,
    FOP_REQ_ERS  = 3'd4,
    FOP_REQ_RCV  = 3'd5
  } fop_requester_e;

  localparam int unsigned FOP_CLASSES = 5;
  localparam int unsigned FOP_CLASS_W = 3;
  localparam int unsigned FL_OPS = 4;
  localparam int unsigned FL_OP_W = 3;

  // sequencer places per die: two for any class and one kept for log and dump pages
  localparam int unsigned FOP_PLACES = 3;
  localparam int unsigned FOP_DATA_PLACES = 2;
  localparam int unsigned FOP_PLACE_W = 2;

  // cost classes of the energy debt, encoded as the energy unit counts them
  localparam int unsigned FOP_COST_W = 3;

  typedef enum logic [FOP_COST_W-1:0] {
    FOP_COST_TLC_PROG = 3'd0,
    FOP_COST_SLC_PROG = 3'd1,
    FOP_COST_READ = 3'd2,
    FOP_COST_ERASE = 3'd3,
    FOP_COST_LOG_PAGE = 3'd4
  } fop_cost_e;

  localparam int unsigned FOP_EPOCH_W = 4;

  // the scheduler's own op id, sent to the sequencer in place of the requester's context
  typedef struct packed {
    logic [FOP_EPOCH_W-1:0] epoch;
    logic [ppl_pkg::OP_ID_W-FOP_EPOCH_W-ppl_pkg::DIE_W-FOP_PLACE_W-1:0] reserved;
    logic [ppl_pkg::DIE_W-1:0] die;
    logic [FOP_PLACE_W-1:0] place;
  } fop_op_id_t;

  function automatic int unsigned fop_local_w(int unsigned dies_per_channel);
    return (dies_per_channel > 1) ? $clog2(dies_per_channel) : 1;
  endfunction

  // descriptors per channel: a quarter of the channel's queue places, never less than one die's queue
  function automatic int unsigned fop_pool_depth(int unsigned dies_per_channel,
                                                 int unsigned queue_depth);
    int unsigned share;
    int unsigned depth;
    share = (dies_per_channel * queue_depth) >> 2;
    depth = (share > queue_depth) ? share : queue_depth;
    return 2 ** $clog2(depth);
  endfunction

  function automatic logic [ppl_pkg::DIE_W-1:0] fop_global_die(logic [ppl_pkg::DIE_W-1:0] local_die,
                                                               logic [ppl_pkg::CHAN_W-1:0] channel);
    return (local_die << ppl_pkg::CHAN_W) | ppl_pkg::DIE_W'(channel);
  endfunction

  function automatic logic fop_is_program(logic [FL_OP_W-1:0] op);
    return (op == ppl_pkg::FOP_PROGRAM) || (op == ppl_pkg::FOP_SLC_PROGRAM);
  endfunction

  // host reads, GC reads and programs and block-manager erases pass admission before they are sent,
  // but a GC program placed again after a failure does not
  function automatic logic fop_admitted(logic [FOP_REQ_W-1:0] requester,
                                        logic [FOP_CLASS_W-1:0] cls, logic retry);
    return (requester == FOP_REQ_HRD) || (requester == FOP_REQ_GC) || (requester == FOP_REQ_ERS) ||
        ((requester == FOP_REQ_PRG) && (cls == FOP_CLASS_W'(ppl_pkg::FCLS_GC)) && !retry);
  endfunction

  // log writer programs are log pages, every other operation is costed by its kind
  function automatic fop_cost_e fop_cost(logic [FOP_REQ_W-1:0] requester, logic [FL_OP_W-1:0] op);
    case (op)
      ppl_pkg::FOP_READ: return FOP_COST_READ;
      ppl_pkg::FOP_PROGRAM: return FOP_COST_TLC_PROG;
      ppl_pkg::FOP_SLC_PROGRAM:
      return (requester == FOP_REQ_JRNL) ? FOP_COST_LOG_PAGE : FOP_COST_SLC_PROG;
      default: return FOP_COST_ERASE;
    endcase
  endfunction

  // data programs come from the write buffer, for host, GC and dump stripes
  function automatic logic fop_is_data(logic [FOP_REQ_W-1:0] requester, logic [FL_OP_W-1:0] op);
    return (requester == FOP_REQ_PRG) && fop_is_program(op);
  endfunction

endpackage
