module ppl_blk_erase
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t,
    localparam int unsigned POOL_COUNT_W = $clog2(erased_depth(Cfg) + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic ahead_enable,
    input logic dump_active,
    input logic dump_request,
    input logic dump_quiet,
    input logic [POOL_COUNT_W-1:0] erased_count,
    input logic free_valid,
    output logic free_ready,
    input sb_t free_sb,
    input logic reserved_valid,
    output logic reserved_ready,
    input sb_t reserved_sb,
    input die_mask_t reserved_dies,
    output logic reserved_done,
    output die_mask_t reserved_failed,
    output logic erased_valid,
    input logic erased_ready,
    output sb_t erased_sb,
    output logic dump_valid,
    input logic dump_ready,
    output sb_t dump_sb,
    output logic start_op_valid,
    input logic start_op_ready,
    output table_op_t start_op,
    output logic done_op_valid,
    input logic done_op_ready,
    output table_op_t done_op,
    input logic table_rsp_valid,
    // the response is shared by every requester, and each reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input table_rsp_t table_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic adm_req_valid,
    output logic [ADM_KIND_W-1:0] adm_req_kind,
    output logic [ADM_AMOUNT_W-1:0] adm_req_amount,
    input logic adm_gnt,
    output logic ers_req_valid,
    input logic ers_req_ready,
    output logic [FOP_DATA_W-1:0] ers_req_data,
    output logic ers_req_last,
    input logic ers_sts_valid,
    input logic [FOP_DATA_W-1:0] ers_sts_data,
    input logic ers_sts_last,
    output logic evt_valid,
    input logic evt_ready,
    output blk_evt_t evt,
    output logic retired,
    output sb_t retired_sb
);

  localparam die_mask_t PRESENT = present_dies(Cfg);
  localparam int unsigned AHEAD = erase_ahead(Cfg);
  localparam int unsigned SLOT_COUNT_W = $clog2(ERASE_SLOTS + 1);

  typedef logic [ERASE_SLOT_W-1:0] slot_t;

  typedef enum logic [1:0] {
    KIND_DATA,
    KIND_DUMP,
    KIND_RESERVED
  } kind_e;

  // superblocks being erased
  logic [ERASE_SLOTS-1:0] busy_q;
  logic [ERASE_SLOTS-1:0] issued_q;
  logic [ERASE_SLOTS-1:0] quiet_q;
  kind_e kind_q[ERASE_SLOTS];
  sb_t sb_q[ERASE_SLOTS];
  die_mask_t target_q[ERASE_SLOTS];
  die_mask_t remaining_q[ERASE_SLOTS];
  die_mask_t outstanding_q[ERASE_SLOTS];
  die_mask_t failed_q[ERASE_SLOTS];
  ecount_t count_q[ERASE_SLOTS];
  logic dump_claimed_q;
  logic dump_held_q;
  sb_t dump_sb_q;

  // front: take a superblock, mark it, then admit and issue one die erase at a time
  typedef enum logic [2:0] {
    FRONT_IDLE,
    FRONT_START,
    FRONT_MASK,
    FRONT_ADMIT,
    FRONT_ISSUE
  } front_e;

  front_e front_q;
  slot_t front_slot_q;
  slot_t free_slot;
  logic [SLOT_COUNT_W-1:0] ahead_busy;
  logic slot_free;
  logic want_dump;
  logic room_ahead;
  logic take_allowed;
  logic take_reserved;
  logic take_dump;
  logic take_data;
  logic take;
  kind_e take_kind;
  sb_t take_sb;
  logic front_mask_rsp;
  die_mask_t erasable;
  die_t issue_die;
  logic issue_fire;
  logic issue_last;
  ppl_pkg::fl_req_hdr_t header;

  always_comb begin
    free_slot  = '0;
    ahead_busy = '0;
    for (int e = ERASE_SLOTS - 1; e >= 0; e--) begin
      if (!busy_q[e]) begin
        free_slot = slot_t'(e);
      end
    end
    for (int e = 0; e < ERASE_SLOTS; e++) begin
      ahead_busy += SLOT_COUNT_W'(busy_q[e] && kind_q[e] == KIND_DATA);
    end
  end

  assign slot_free = !(&busy_q);
  assign want_dump = dump_request && !dump_claimed_q;
  assign room_ahead = (32'(erased_count) + 32'(ahead_busy)) < AHEAD;
  assign take_allowed = front_q == FRONT_IDLE && slot_free && !dump_active;
  assign take_reserved = take_allowed && reserved_valid;
  assign take_dump = take_allowed && !reserved_valid && free_valid && want_dump;
  assign take_data = take_allowed && !reserved_valid && free_valid && !want_dump && ahead_enable && room_ahead;
  assign take = take_reserved || take_dump || take_data;
  assign take_kind = take_reserved ? KIND_RESERVED : (take_dump ? KIND_DUMP : KIND_DATA);
  assign take_sb = take_reserved ? reserved_sb : free_sb;
  assign reserved_ready = take_reserved;
  assign free_ready = take_dump || take_data;

  assign front_mask_rsp = front_q == FRONT_MASK && table_rsp_valid && table_rsp.src == TSRC_ERASE_START;
  assign erasable = target_q[front_slot_q] & ~table_rsp.entry.bad_dies & PRESENT;
  assign issue_die = first_die(remaining_q[front_slot_q]);
  assign issue_fire = ers_req_valid && ers_req_ready;
  assign issue_last = (remaining_q[front_slot_q] & ~die_bit(issue_die)) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_q <= FRONT_IDLE;
      front_slot_q <= '0;
    end else begin
      case (front_q)
        FRONT_IDLE: begin
          if (take) begin
            front_q <= FRONT_START;
            front_slot_q <= free_slot;
          end
        end
        FRONT_START: begin
          if (start_op_ready) begin
            front_q <= FRONT_MASK;
          end
        end
        FRONT_MASK: begin
          if (front_mask_rsp) begin
            front_q <= (erasable == '0) ? FRONT_IDLE : FRONT_ADMIT;
          end
        end
        FRONT_ADMIT: begin
          if (adm_gnt && adm_req_valid) begin
            front_q <= FRONT_ISSUE;
          end
        end
        FRONT_ISSUE: begin
          if (issue_fire) begin
            front_q <= issue_last ? FRONT_IDLE : FRONT_ADMIT;
          end
        end
        default: begin
          front_q <= FRONT_IDLE;
        end
      endcase
    end
  end

  // a reserved superblock keeps its state while it is erased
  always_comb begin
    start_op = '0;
    start_op.sb = sb_q[front_slot_q];
    start_op.state = ppl_pkg::SBS_ERASING;
    start_op.kind = (kind_q[front_slot_q] == KIND_RESERVED) ? TOP_READ : TOP_STATE;
  end

  assign start_op_valid = front_q == FRONT_START;

  // A dump withdraws the request, so a superblock whose erase was only partly issued stays erasing.
  // A grant that meets the withdrawn request is dropped, and the energy unit takes its cost back.
  assign adm_req_valid  = front_q == FRONT_ADMIT && !dump_active;
  assign adm_req_kind   = ADM_KIND_W'(ppl_pkg::ADM_ERASE);
  assign adm_req_amount = ADM_AMOUNT_W'(1);

  always_comb begin
    header = '0;
    header.op = ppl_pkg::FOP_ERASE;
    header.die = issue_die;
    header.block = sb_q[front_slot_q];
    header.op_id = ppl_pkg::OP_ID_W'({front_slot_q, issue_die});
  end

  assign ers_req_valid = front_q == FRONT_ISSUE;
  assign ers_req_data  = FOP_DATA_W'(header);
  assign ers_req_last  = 1'b1;

  // statuses
  // an erase status carries no unit beats and no erased-page flag
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::fl_sts_hdr_t status;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t status_slot;
  die_t status_die;
  logic status_fail;

  assign status = ppl_pkg::fl_sts_hdr_t'(ers_sts_data);
  assign status_slot = status.op_id[ppl_pkg::DIE_W+:ERASE_SLOT_W];
  assign status_die = status.op_id[ppl_pkg::DIE_W-1:0];
  assign status_fail = status.result != ppl_pkg::FRES_OK;

  // back: record the erase, report newly bad dies and hand the superblock on
  typedef enum logic [2:0] {
    BACK_IDLE,
    BACK_TABLE,
    BACK_RESPONSE,
    BACK_BAD,
    BACK_ERASED,
    BACK_HANDOFF
  } back_e;

  back_e back_q;
  slot_t back_slot_q;
  die_mask_t newly_q;
  logic [ERASE_SLOTS-1:0] finished;
  slot_t finished_first;
  logic back_retire;
  logic back_quiet;
  kind_e back_kind;
  logic handoff_fire;

  logic [ERASE_SLOTS-1:0] dump_busy;

  for (genvar e = 0; e < ERASE_SLOTS; e++) begin : g_finished
    assign finished[e]  = busy_q[e] && issued_q[e] && outstanding_q[e] == '0;
    assign dump_busy[e] = busy_q[e] && kind_q[e] == KIND_DUMP;
  end

  always_comb begin
    finished_first = '0;
    for (int e = ERASE_SLOTS - 1; e >= 0; e--) begin
      if (finished[e]) begin
        finished_first = slot_t'(e);
      end
    end
  end

  assign back_kind = kind_q[back_slot_q];
  assign back_quiet = quiet_q[back_slot_q];
  assign back_retire = back_kind != KIND_RESERVED && (target_q[back_slot_q] & ~failed_q[back_slot_q]) == '0;

  always_comb begin
    case (back_kind)
      KIND_DATA: handoff_fire = back_retire || erased_ready;
      KIND_DUMP: handoff_fire = back_retire || !dump_held_q;
      default:   handoff_fire = 1'b1;
    endcase
    handoff_fire = handoff_fire && back_q == BACK_HANDOFF;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_q <= BACK_IDLE;
      back_slot_q <= '0;
      newly_q <= '0;
    end else begin
      case (back_q)
        BACK_IDLE: begin
          if (finished != '0) begin
            back_q <= BACK_TABLE;
            back_slot_q <= finished_first;
          end
        end
        BACK_TABLE: begin
          if (done_op_ready) begin
            back_q <= BACK_RESPONSE;
          end
        end
        BACK_RESPONSE: begin
          if (table_rsp_valid && table_rsp.src == TSRC_ERASE_DONE) begin
            back_q  <= BACK_BAD;
            newly_q <= back_quiet ? '0 : failed_q[back_slot_q] & ~table_rsp.entry.bad_dies;
          end
        end
        BACK_BAD: begin
          if (newly_q == '0) begin
            back_q <= BACK_ERASED;
          end else if (evt_ready) begin
            newly_q <= newly_q & ~die_bit(first_die(newly_q));
          end
        end
        BACK_ERASED: begin
          if (back_kind != KIND_DATA || back_retire || back_quiet || evt_ready) begin
            back_q <= BACK_HANDOFF;
          end
        end
        BACK_HANDOFF: begin
          if (handoff_fire) begin
            back_q <= BACK_IDLE;
          end
        end
        default: begin
          back_q <= BACK_IDLE;
        end
      endcase
    end
  end

  always_comb begin
    // a superblock with no good die left to erase is not counted as erased
    done_op = '0;
    done_op.kind = (target_q[back_slot_q] == '0) ? TOP_STATE : TOP_ERASED;
    done_op.sb = sb_q[back_slot_q];
    done_op.dies = failed_q[back_slot_q];
    if (back_kind == KIND_RESERVED) begin
      done_op.state = ppl_pkg::SBS_RESERVED;
    end else begin
      done_op.state = back_retire ? ppl_pkg::SBS_RETIRED : ppl_pkg::SBS_ERASED;
    end
  end

  assign done_op_valid = back_q == BACK_TABLE;

  always_comb begin
    evt = '0;
    evt.sb = sb_q[back_slot_q];
    if (back_q == BACK_BAD) begin
      evt.rtype = ppl_pkg::REC_DIE_BAD;
      evt.die   = first_die(newly_q);
    end else begin
      evt.rtype = ppl_pkg::REC_SB_ERASED;
      evt.count = count_q[back_slot_q] + 1'b1;
    end
  end

  assign evt_valid = (back_q == BACK_BAD && newly_q != '0) ||
      (back_q == BACK_ERASED && back_kind == KIND_DATA && !back_retire && !back_quiet);

  assign erased_valid = back_q == BACK_HANDOFF && back_kind == KIND_DATA && !back_retire;
  assign erased_sb = sb_q[back_slot_q];
  // the dump superblock waits here until it is logged, so the slot is free for other erases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_held_q <= 1'b0;
      dump_sb_q   <= '0;
    end else if (handoff_fire && back_kind == KIND_DUMP && !back_retire) begin
      dump_held_q <= 1'b1;
      dump_sb_q   <= sb_q[back_slot_q];
    end else if (dump_ready) begin
      dump_held_q <= 1'b0;
    end
  end

  assign dump_valid = dump_held_q;
  assign dump_sb = dump_sb_q;
  assign reserved_done = back_q == BACK_HANDOFF && back_kind == KIND_RESERVED;
  assign reserved_failed = failed_q[back_slot_q];
  assign retired = back_q == BACK_HANDOFF && back_retire;
  assign retired_sb = sb_q[back_slot_q];

  // a dump superblock that retires is replaced by the next free one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_claimed_q <= 1'b0;
    end else if (take_dump) begin
      dump_claimed_q <= 1'b1;
    end else if (retired && back_kind == KIND_DUMP) begin
      dump_claimed_q <= 1'b0;
    end
  end

  // slot registers
  for (genvar e = 0; e < ERASE_SLOTS; e++) begin : g_slot
    logic front_here;
    logic back_here;
    logic status_here;
    die_mask_t issued_bit;
    die_mask_t answered_bit;

    assign front_here = front_slot_q == slot_t'(e);
    assign back_here = back_slot_q == slot_t'(e);
    assign status_here = ers_sts_valid && status_slot == slot_t'(e);
    assign issued_bit = (issue_fire && front_here) ? die_bit(issue_die) : '0;
    assign answered_bit = status_here ? die_bit(status_die) : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[e] <= 1'b0;
        issued_q[e] <= 1'b0;
        quiet_q[e] <= 1'b0;
        kind_q[e] <= KIND_DATA;
        sb_q[e] <= '0;
        target_q[e] <= '0;
        remaining_q[e] <= '0;
        outstanding_q[e] <= '0;
        failed_q[e] <= '0;
        count_q[e] <= '0;
      end else begin
        if (take && free_slot == slot_t'(e)) begin
          busy_q[e] <= 1'b1;
          issued_q[e] <= 1'b0;
          kind_q[e] <= take_kind;
          quiet_q[e] <= take_dump && dump_quiet;
          sb_q[e] <= take_sb;
          target_q[e] <= take_reserved ? reserved_dies : PRESENT;
          remaining_q[e] <= '0;
          failed_q[e] <= '0;
        end
        if (front_mask_rsp && front_here) begin
          target_q[e] <= erasable;
          remaining_q[e] <= erasable;
          count_q[e] <= table_rsp.entry.erase_count;
          if (erasable == '0) begin
            issued_q[e] <= 1'b1;
          end
        end
        if (issue_fire && front_here) begin
          remaining_q[e] <= remaining_q[e] & ~die_bit(issue_die);
          if (issue_last) begin
            issued_q[e] <= 1'b1;
          end
        end
        outstanding_q[e] <= (outstanding_q[e] | issued_bit) & ~answered_bit;
        if (status_here && status_fail) begin
          failed_q[e] <= failed_q[e] | die_bit(status_die);
        end
        if (back_here && handoff_fire) begin
          busy_q[e] <= 1'b0;
        end
      end
    end
  end

  logic request_waiting;
  logic admission_waiting;
  logic erased_waiting;

  assign request_waiting = ers_req_valid && !ers_req_ready;
  assign admission_waiting = adm_req_valid && !adm_gnt;
  assign erased_waiting = erased_valid && !erased_ready;

  a_status_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      ers_sts_valid |-> busy_q[status_slot] && outstanding_q[status_slot][status_die]);
  a_status_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ers_sts_valid |-> ers_sts_last);
  a_status_known_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      ers_sts_valid |-> status.result == ppl_pkg::FRES_OK || status.result == ppl_pkg::FRES_FAIL);
  a_issue_good_die :
  assert property (@(posedge clk) disable iff (!rst_n)
      ers_req_valid |-> remaining_q[front_slot_q][issue_die] && PRESENT[issue_die]);
  a_issue_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) adm_gnt && adm_req_valid |=> ers_req_valid);
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) request_waiting |=> ers_req_valid && $stable(
      ers_req_data
  ));
  a_adm_held :
  assert property (@(posedge clk) disable iff (!rst_n) admission_waiting |=> dump_active || (adm_req_valid && $stable(
      adm_req_amount
  )));
  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) adm_gnt |-> adm_req_valid || dump_active);
  a_evt_held :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ));
  a_erased_held :
  assert property (@(posedge clk) disable iff (!rst_n) erased_waiting |=> erased_valid && $stable(
      erased_sb
  ));
  a_dump_held :
  assert property (@(posedge clk) disable iff (!rst_n) dump_valid && !dump_ready |=> dump_valid && $stable(
      dump_sb
  ));
  a_one_dump :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(dump_busy));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ers_sts_valid, adm_gnt, ers_req_ready}
  ));

endmodule
