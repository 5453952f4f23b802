module ppl_cmd_intake #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type cmd_desc_t = ppl_pkg::cmd_desc_t,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type cpl_t = ppl_pkg::cpl_t
) (
    input logic clk,
    input logic rst_n,

    input logic s_cmd_tvalid,
    output logic s_cmd_tready,
    input logic [ppl_pkg::CMD_DATA_W-1:0] s_cmd_tdata,
    input logic credit_available,
    output logic accept,

    input logic mounted,
    input logic dump_active,
    input logic fatal,
    input logic hold_blk,
    input logic hold_log,

    input logic own_set_valid,
    input ppl_pkg::slot_t own_set_slot,

    output logic cpl_valid,
    input  logic cpl_ready,
    output cpl_t cpl,

    output logic adm_req_valid,
    output logic [ppl_cmd_pkg::ADM_KIND_W-1:0] adm_req_kind,
    output logic [ppl_cmd_pkg::ADM_AMOUNT_W-1:0] adm_req_amount,
    input logic adm_gnt,

    output logic wq_valid,
    output ppl_pkg::slot_t wq_slot,
    output logic [ppl_pkg::STREAM_W-1:0] wq_stream,

    output logic host_valid,
    input logic host_ready,
    output map_req_t host_req,
    input logic host_empty,

    output logic trim_start_valid,
    input logic trim_idle,
    output logic [ppl_pkg::CMD_ID_W-1:0] trim_cmd_id,
    output ppl_pkg::lpa_t trim_lpa,
    output logic [ppl_pkg::LPA_W:0] trim_end,

    output logic idle
);

  import ppl_pkg::*;
  import ppl_cmd_pkg::*;

  localparam int unsigned SLOT_INDEX_W = (Cfg.slots > 1) ? $clog2(Cfg.slots) : 1;
  localparam int unsigned QUEUE_DEPTH = 4;

  typedef struct packed {
    logic [OPCODE_W-1:0] opcode;
    logic [STREAM_W-1:0] stream;
    logic [CMD_ID_W-1:0] cmd_id;
    lpa_t lpa;
    logic [OPERAND_W-1:0] operand;
    logic [LPA_W:0] trim_end;
  } host_cmd_t;

  // slot ownership
  logic [Cfg.slots-1:0] owned_q;
  logic take_valid_q;
  logic [SLOT_INDEX_W-1:0] take_slot_q;
  logic [Cfg.slots-1:0] clear_mask;
  logic [Cfg.slots-1:0] set_mask;
  logic [Cfg.slots-1:0] restore_mask;

  // check stage
  logic s0_valid_q;
  // reserved fields of the descriptor are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_desc_t s0_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s0_advance;
  logic [STATUS_W-1:0] s0_status;
  logic s0_write;
  logic s0_read;
  logic s0_trim;
  logic [LPA_W+1:0] s0_trim_end;
  logic [SLOT_INDEX_W-1:0] s0_slot;
  logic s0_slot_owned;
  logic s0_lpa_bad;
  logic s0_stream_bad;
  logic s0_slot_bad;
  logic s0_take;

  // route stage
  logic s1_valid_q;
  host_cmd_t s1_cmd_q;
  logic [STATUS_W-1:0] s1_status_q;
  logic s1_advance;
  logic s1_fail_push;

  // host queue
  logic queue_in_ready;
  logic queue_valid;
  logic queue_pop;
  host_cmd_t head;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  // admission stage
  logic head_write;
  logic head_read;
  logic head_trim;
  logic head_held;
  logic adm_pending_q;
  logic adm_take;
  logic pf_drop;
  logic trim_go;

  // completions
  logic cpl_in_valid;
  logic cpl_in_ready;
  cpl_t cpl_in;

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // intake
  assign s_cmd_tready = active_q && credit_available && (!s0_valid_q || s0_advance);
  assign accept = s_cmd_tvalid && s_cmd_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
    end else if (accept) begin
      s0_valid_q <= 1'b1;
    end else if (s0_advance) begin
      s0_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s0_desc_q <= cmd_desc_t'(s_cmd_tdata);
    end
  end

  // checks, in priority order
  assign s0_write = s0_desc_q.opcode == HOP_WRITE;
  assign s0_read = s0_desc_q.opcode == HOP_READ;
  assign s0_trim = s0_desc_q.opcode == HOP_TRIM;
  assign s0_trim_end = (LPA_W + 2)'(s0_desc_q.lpa) + (LPA_W + 2)'(s0_desc_q.operand);
  assign s0_slot = s0_desc_q.operand[SLOT_INDEX_W-1:0];
  assign s0_lpa_bad = (LPA_W + 2)'(s0_desc_q.lpa) >= (LPA_W + 2)'(Cfg.lpas);
  assign s0_stream_bad = s0_desc_q.stream >= STREAM_W'(Cfg.host_streams);

  // The take of the write checked in the cycle before reaches owned_q only at the next
  // edge, so its slot is compared here to fail a second write to it right behind.
  assign s0_slot_owned = owned_q[s0_slot] && !(take_valid_q && take_slot_q == s0_slot);
  assign s0_slot_bad = s0_desc_q.operand >= Cfg.slots || !s0_slot_owned;

  always_comb begin
    s0_status = ST_OK;
    if (!(s0_write || s0_read || s0_trim)) begin
      s0_status = ST_BAD_OPCODE;
    end else if (!mounted) begin
      s0_status = ST_NOT_MOUNTED;
    end else if (dump_active) begin
      s0_status = ST_POWER_FAIL;
    end else if (fatal) begin
      s0_status = ST_FATAL;
    end else if (s0_lpa_bad || (s0_trim && s0_trim_end > (LPA_W + 2)'(Cfg.lpas))) begin
      s0_status = ST_LPA_RANGE;
    end else if ((s0_write && s0_stream_bad) ||
                 (s0_trim && s0_desc_q.operand == '0) ||
                 (s0_read && s0_desc_q.operand[31:UNIT_ADDR_W] != '0)) begin
      s0_status = ST_BAD_FIELD;
    end else if (s0_write && s0_slot_bad) begin
      s0_status = ST_BAD_SLOT;
    end
  end

  assign s0_advance = s0_valid_q && (!s1_valid_q || s1_advance);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (s0_advance) begin
      s1_valid_q <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_advance) begin
      s1_status_q <= s0_status;
      s1_cmd_q.opcode <= s0_desc_q.opcode;
      s1_cmd_q.stream <= s0_desc_q.stream;
      s1_cmd_q.cmd_id <= s0_desc_q.cmd_id;
      s1_cmd_q.lpa <= s0_desc_q.lpa;
      s1_cmd_q.operand <= s0_desc_q.operand;
      s1_cmd_q.trim_end <= s0_trim_end[LPA_W:0];
    end
  end

  // failed checks complete at once, behind any drop at a dump
  assign s1_fail_push = s1_valid_q && (s1_status_q != ST_OK) && !pf_drop && cpl_in_ready;
  assign s1_advance = s1_valid_q &&
      ((s1_status_q == ST_OK) ? queue_in_ready : (!pf_drop && cpl_in_ready));

  ppl_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(host_cmd_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s1_valid_q && (s1_status_q == ST_OK)),
      .in_ready(queue_in_ready),
      .in_data(s1_cmd_q),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(head),
      .count(queue_count)
  );

  // admission
  assign head_write = head.opcode == HOP_WRITE;
  assign head_read = head.opcode == HOP_READ;
  assign head_trim = head.opcode == HOP_TRIM;
  assign head_held = (head_write || head_trim) && (hold_blk || hold_log);

  // A request, once raised, stays up until granted. Only the start of a dump withdraws
  // it, and the descriptor then completes with ST_POWER_FAIL.
  assign adm_req_valid = queue_valid && (head_write || head_read) && !dump_active &&
      (adm_pending_q || (!head_held && host_ready));
  assign adm_req_kind = head_write ? ADM_HOST_WRITE : ADM_HOST_READ;
  assign adm_req_amount = ADM_AMOUNT_W'(1);
  // the grant only answers a raised request, so it alone admits the head
  assign adm_take = adm_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_pending_q <= 1'b0;
    end else begin
      adm_pending_q <= adm_req_valid && !adm_gnt;
    end
  end

  assign trim_go = queue_valid && head_trim && !head_held && !dump_active && host_empty &&
      trim_idle;
  assign pf_drop = queue_valid && dump_active && cpl_in_ready;
  assign queue_pop = adm_take || trim_go || pf_drop;

  assign host_valid = adm_take;

  always_comb begin
    host_req = '0;
    host_req.op = head_write ? MOP_INSTALL : MOP_LOOKUP;
    host_req.src = MSRC_HOST;
    host_req.lpa = head.lpa;
    host_req.slot = slot_t'(head.operand);
    host_req.dest = unit_addr_t'(head.operand);
    host_req.cmd_id = head.cmd_id;
  end

  assign wq_valid = adm_take && head_write;
  assign wq_slot = slot_t'(head.operand);
  assign wq_stream = head.stream;

  assign trim_start_valid = trim_go;
  assign trim_cmd_id = head.cmd_id;
  assign trim_lpa = head.lpa;
  // the end is summed at the check stage, so no adder follows the queue's read
  assign trim_end = head.trim_end;

  // completions of failed checks and dropped descriptors
  assign cpl_in_valid = pf_drop || s1_fail_push;

  always_comb begin
    cpl_in = '0;
    cpl_in.kind = CPL_HOST;
    if (pf_drop) begin
      cpl_in.status = ST_POWER_FAIL;
      cpl_in.cmd_id = head.cmd_id;
    end else begin
      cpl_in.status = s1_status_q;
      cpl_in.cmd_id = s1_cmd_q.cmd_id;
    end
  end

  ppl_fifo #(
      .DEPTH (2),
      .data_t(cpl_t)
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpl_in_valid),
      .in_ready(cpl_in_ready),
      .in_data(cpl_in),
      .out_valid(cpl_valid),
      .out_ready(cpl_ready),
      .out_data(cpl),
      .count()
  );

  // A write that passes its checks takes the slot from the host as it leaves the check
  // stage. The take is decided from the write's own checks, without the trim end, and
  // owned_q drops a cycle later. A drop at a dump gives the slot back.
  assign s0_take = s0_advance && s0_write && mounted && !dump_active && !fatal && !s0_lpa_bad &&
      !s0_stream_bad && !s0_slot_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
    end else begin
      take_valid_q <= s0_take;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_take) begin
      take_slot_q <= s0_slot;
    end
  end

  assign clear_mask = take_valid_q ? Cfg.slots'(1) << take_slot_q : '0;
  assign set_mask = own_set_valid ? Cfg.slots'(1) << own_set_slot[SLOT_INDEX_W-1:0] : '0;
  assign restore_mask = (pf_drop && head_write) ?
      Cfg.slots'(1) << head.operand[SLOT_INDEX_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '1;
    end else begin
      owned_q <= (owned_q & ~clear_mask) | set_mask | restore_mask;
    end
  end

  // In a dump every descriptor still in the check stages or the queue completes with a status
  // and admits nothing, so only admitted work counts there.
  assign idle = host_empty && trim_idle && (dump_active || (!s0_valid_q && !s1_valid_q && !queue_valid));

  a_nothing_admitted_in_dump :
  assert property (@(posedge clk) disable iff (!rst_n) dump_active |-> !adm_take && !trim_go && !wq_valid);
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_cmd_tready);
  a_adm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_req_valid && !adm_gnt |=>
      dump_active || (adm_req_valid && $stable(
      adm_req_kind
  ) && $stable(
      adm_req_amount
  )));
  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) adm_gnt |-> adm_req_valid);
  a_host_room :
  assert property (@(posedge clk) disable iff (!rst_n) host_valid |-> host_ready);
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_in_valid |-> cpl_in_ready);
  a_one_pop_reason :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({adm_take, trim_go, pf_drop}));
  a_take_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      s0_take == (s0_advance && s0_write && s0_status == ST_OK));
  a_clear_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (clear_mask & ~owned_q) == '0);
  a_set_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ((set_mask | restore_mask) & owned_q) == '0);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= $bits(
      queue_count
  )'(QUEUE_DEPTH));

endmodule
