module ppl_blk_open_engine
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t,
    localparam int unsigned SLOTS = Cfg.host_streams + 2,
    localparam int unsigned BANKS = 2 * SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic mounted,

    // streams, where the dump stream is opened by the reservation alone
    input logic [SLOTS-2:0] place_asks,
    input logic [SLOTS-2:0] active,
    input logic [SLOTS-1:0] current,
    input logic [SLOTS-1:0] current_idle,

    // superblocks to open
    input  logic erased_valid,
    output logic erased_ready,
    input  sb_t  erased_sb,
    input  logic dump_enable,
    input  logic dump_valid,
    output logic dump_ready,
    input  sb_t  dump_candidate,

    // table and log
    output logic open_op_valid,
    input logic open_op_ready,
    output table_op_t open_op,
    input logic open_loaded,
    output logic evt_valid,
    input logic evt_ready,
    output blk_evt_t evt,
    input ticket_t evt_pushed,
    input ticket_t evt_sent,

    // banks
    output logic [BANKS-1:0] open_start,
    output logic [BANKS-1:0] open_load,
    output logic [BANKS-1:0] open_done,
    output sb_t open_sb,
    output logic open_slc,
    output logic opened,
    output sb_t opened_sb
);

  localparam int unsigned HOSTS = Cfg.host_streams;
  localparam int unsigned GC_SLOT = HOSTS;
  localparam int unsigned DUMP_SLOT = HOSTS + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BANK_W = $clog2(BANKS);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BANK_W-1:0] bank_t;

  typedef enum logic [2:0] {
    OPEN_IDLE,
    OPEN_TABLE,
    OPEN_LOAD,
    OPEN_EVENT,
    OPEN_WAIT
  } open_phase_e;

  function automatic stream_t slot_stream(slot_t slot);
    stream_t stream;
    if (slot == slot_t'(GC_SLOT)) begin
      stream = ppl_pkg::STREAM_GC;
    end else if (slot == slot_t'(DUMP_SLOT)) begin
      stream = ppl_pkg::STREAM_DUMP;
    end else begin
      stream = stream_t'(slot);
    end
    return stream;
  endfunction

  function automatic bank_t bank_of(slot_t slot, logic which);
    return bank_t'({slot, which});
  endfunction

  open_phase_e open_phase_q;
  bank_t open_bank_q;
  slot_t open_slot_q;
  sb_t open_sb_q;
  logic open_dump_q;
  ticket_t ticket_q;
  logic open_started_q;
  logic [SLOTS-1:0] need;
  logic take_dump;
  logic take_erased;
  slot_t pick_slot;
  logic pick_current;
  ticket_t since_ticket;
  logic logged;

  // streams that want a superblock
  for (genvar s = 0; s < DUMP_SLOT; s++) begin : g_need
    assign need[s] = mounted && current_idle[s] && (active[s] || place_asks[s]);
  end

  assign need[DUMP_SLOT] = 1'b0;

  // gc goes first, because the space it frees is what the host streams wait for
  always_comb begin
    pick_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (need[s]) begin
        pick_slot = slot_t'(s);
      end
    end
    if (need[GC_SLOT]) begin
      pick_slot = slot_t'(GC_SLOT);
    end
  end

  always_comb begin
    pick_current = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      pick_current |= current[s] && pick_slot == slot_t'(s);
    end
  end

  assign take_dump = open_phase_q == OPEN_IDLE && dump_enable && dump_valid && current_idle[DUMP_SLOT];
  assign take_erased = open_phase_q == OPEN_IDLE && !take_dump && erased_valid && need != '0;
  assign dump_ready = take_dump;
  assign erased_ready = take_erased;
  assign since_ticket = evt_sent - ticket_q;
  assign logged = since_ticket != '0 && !since_ticket[TICKET_W-1];

  // phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_phase_q <= OPEN_IDLE;
      open_bank_q <= '0;
      open_slot_q <= '0;
      open_sb_q <= '0;
      open_dump_q <= 1'b0;
      ticket_q <= '0;
    end else begin
      case (open_phase_q)
        OPEN_IDLE: begin
          if (take_dump) begin
            open_phase_q <= OPEN_TABLE;
            open_slot_q <= slot_t'(DUMP_SLOT);
            open_bank_q <= bank_of(slot_t'(DUMP_SLOT), current[DUMP_SLOT]);
            open_sb_q <= dump_candidate;
            open_dump_q <= 1'b1;
          end else if (take_erased) begin
            open_phase_q <= OPEN_TABLE;
            open_slot_q <= pick_slot;
            open_bank_q <= bank_of(pick_slot, pick_current);
            open_sb_q <= erased_sb;
            open_dump_q <= 1'b0;
          end
        end
        OPEN_TABLE: begin
          if (open_op_ready) begin
            open_phase_q <= OPEN_LOAD;
          end
        end
        OPEN_LOAD: begin
          if (open_loaded) begin
            open_phase_q <= OPEN_EVENT;
          end
        end
        OPEN_EVENT: begin
          if (evt_ready) begin
            open_phase_q <= OPEN_WAIT;
            ticket_q <= evt_pushed;
          end
        end
        OPEN_WAIT: begin
          if (logged) begin
            open_phase_q <= OPEN_IDLE;
          end
        end
        default: begin
          open_phase_q <= OPEN_IDLE;
        end
      endcase
    end
  end

  // the bank is named in the cycle after the take, when the superblock number is registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_started_q <= 1'b0;
    end else begin
      open_started_q <= take_dump || take_erased;
    end
  end

  always_comb begin
    open_start = '0;
    open_load = '0;
    open_done = '0;
    open_start[open_bank_q] = open_started_q;
    open_load[open_bank_q] = open_phase_q == OPEN_LOAD && open_loaded;
    open_done[open_bank_q] = open_phase_q == OPEN_WAIT && logged;
  end

  assign open_sb = open_sb_q;
  assign open_slc = open_dump_q;
  assign opened = take_dump || take_erased;
  assign opened_sb = take_dump ? dump_candidate : erased_sb;

  // table entry and log record
  always_comb begin
    open_op = '0;
    open_op.kind = TOP_USE;
    open_op.sb = open_sb_q;
    open_op.state = open_dump_q ? ppl_pkg::SBS_RESERVED : ppl_pkg::SBS_OPEN;
    open_op.stream = slot_stream(open_slot_q);
    open_op.slc = open_dump_q;
  end

  assign open_op_valid = open_phase_q == OPEN_TABLE && !open_started_q;

  always_comb begin
    evt = '0;
    evt.rtype = open_dump_q ? ppl_pkg::REC_DUMP_RESERVED : ppl_pkg::REC_SB_OPEN;
    evt.sb = open_sb_q;
    evt.stream = slot_stream(open_slot_q);
    evt.slc = open_dump_q;
  end

  assign evt_valid = open_phase_q == OPEN_EVENT;

  a_open_op_held :
  assert property (@(posedge clk) disable iff (!rst_n) open_op_valid && !open_op_ready |=> open_op_valid && $stable(
      open_op
  ));
  a_evt_held :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ));
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) !(dump_ready && erased_ready));

endmodule
