module ppl_cmd #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type cmd_desc_t = ppl_pkg::cmd_desc_t,
    parameter type cpl_t = ppl_pkg::cpl_t,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input logic s_cmd_tvalid,
    output logic s_cmd_tready,
    input logic [ppl_pkg::CMD_DATA_W-1:0] s_cmd_tdata,

    output logic m_cpl_tvalid,
    input logic m_cpl_tready,
    output logic [ppl_pkg::CPL_DATA_W-1:0] m_cpl_tdata,

    output logic adm_req_valid,
    output logic [ppl_cmd_pkg::ADM_KIND_W-1:0] adm_req_kind,
    output logic [ppl_cmd_pkg::ADM_AMOUNT_W-1:0] adm_req_amount,
    output logic [ppl_pkg::STREAM_W-1:0] adm_req_stream,
    input logic adm_gnt,

    input logic hold_blk,
    input logic hold_log,
    input logic [ppl_cmd_pkg::CHUNK_W-1:0] trim_chunk,

    input logic cq_valid,
    output logic cq_ready,
    input map_req_t cq_req,

    input logic gq_valid,
    output logic gq_ready,
    input map_req_t gq_req,

    input logic rq_valid,
    output logic rq_ready,
    input map_req_t rq_req,

    input logic lock_req_valid,
    input logic [ppl_pkg::SEG_W-1:0] lock_req_seg,
    output logic lock_granted,
    input logic lock_release,

    output logic map_req_valid,
    input logic map_req_ready,
    output map_req_t map_req,

    input logic map_rsp_valid,
    input map_rsp_t map_rsp,

    input logic hrd_sts_valid,
    input logic [ppl_pkg::CMD_ID_W-1:0] hrd_sts_cmd_id,
    input logic hrd_sts_ok,

    output logic unpin_valid,
    output ppl_pkg::slot_t unpin_slot,

    input logic rel_valid,
    input ppl_pkg::slot_t rel_slot,

    output logic wq_valid,
    output ppl_pkg::slot_t wq_slot,
    output logic [ppl_pkg::STREAM_W-1:0] wq_stream,

    input logic mounted,
    input logic dump_active,
    input logic fatal,

    output logic evt_write_ok,
    output logic evt_read_ok,
    output logic evt_trim_ok,

    output logic intake_idle,
    output logic [ppl_pkg::HZ_W:0] map_ops_in_flight
);

  import ppl_pkg::*;
  import ppl_cmd_pkg::*;

  // intake to completion
  logic credit_available;
  logic accept;
  logic own_set_valid;
  slot_t own_set_slot;
  logic intake_cpl_valid;
  logic intake_cpl_ready;
  cpl_t intake_cpl;

  // admission
  logic host_adm_valid;
  logic [ADM_KIND_W-1:0] host_adm_kind;
  logic [ADM_AMOUNT_W-1:0] host_adm_amount;
  logic host_adm_gnt;
  logic trim_adm_valid;
  logic [ADM_AMOUNT_W-1:0] trim_adm_amount;
  logic trim_adm_gnt;

  // host and trim sources
  logic host_valid;
  logic host_ready;
  map_req_t host_req;
  logic host_empty;
  logic trim_start_valid;
  logic trim_idle;
  logic [CMD_ID_W-1:0] trim_cmd_id;
  lpa_t trim_lpa;
  logic [LPA_W:0] trim_end;
  logic trim_op_valid;
  logic trim_op_ready;
  map_req_t trim_op_req;
  logic trim_issue;
  logic range_active;
  lpa_t range_next;
  logic [LPA_W:0] range_end;
  logic trim_cpl_valid;
  logic trim_cpl_ready;
  cpl_t trim_cpl;
  logic host_idle;

  ppl_cmd_intake #(
      .Cfg(Cfg),
      .cmd_desc_t(cmd_desc_t),
      .map_req_t(map_req_t),
      .cpl_t(cpl_t)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata(s_cmd_tdata),
      .credit_available(credit_available),
      .accept(accept),
      .mounted(mounted),
      .dump_active(dump_active),
      .fatal(fatal),
      .hold_blk(hold_blk),
      .hold_log(hold_log),
      .own_set_valid(own_set_valid),
      .own_set_slot(own_set_slot),
      .cpl_valid(intake_cpl_valid),
      .cpl_ready(intake_cpl_ready),
      .cpl(intake_cpl),
      .adm_req_valid(host_adm_valid),
      .adm_req_kind(host_adm_kind),
      .adm_req_amount(host_adm_amount),
      .adm_gnt(host_adm_gnt),
      .wq_valid(wq_valid),
      .wq_slot(wq_slot),
      .wq_stream(wq_stream),
      .host_valid(host_valid),
      .host_ready(host_ready),
      .host_req(host_req),
      .host_empty(host_empty),
      .trim_start_valid(trim_start_valid),
      .trim_idle(trim_idle),
      .trim_cmd_id(trim_cmd_id),
      .trim_lpa(trim_lpa),
      .trim_end(trim_end),
      .idle(host_idle)
  );

  ppl_cmd_trim #(
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t),
      .cpl_t(cpl_t)
  ) u_trim (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(trim_start_valid),
      .idle(trim_idle),
      .start_cmd_id(trim_cmd_id),
      .start_lpa(trim_lpa),
      .start_end(trim_end),
      .chunk_limit(trim_chunk),
      .dump_active(dump_active),
      .fatal(fatal),
      .adm_req_valid(trim_adm_valid),
      .adm_req_amount(trim_adm_amount),
      .adm_gnt(trim_adm_gnt),
      .op_valid(trim_op_valid),
      .op_ready(trim_op_ready),
      .op_req(trim_op_req),
      .op_issue(trim_issue),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .range_active(range_active),
      .range_next(range_next),
      .range_end(range_end),
      .cpl_valid(trim_cpl_valid),
      .cpl_ready(trim_cpl_ready),
      .cpl(trim_cpl)
  );

  // admission port, held by one requester until its grant
  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_HOST,
    OWNER_TRIM
  } adm_owner_e;

  adm_owner_e owner_q;
  adm_owner_e owner;

  always_comb begin
    owner = owner_q;
    if (owner_q == OWNER_NONE) begin
      if (trim_adm_valid) begin
        owner = OWNER_TRIM;
      end else if (host_adm_valid) begin
        owner = OWNER_HOST;
      end
    end
  end

  assign adm_req_valid = (owner == OWNER_TRIM) ? trim_adm_valid :
      (owner == OWNER_HOST) ? host_adm_valid : 1'b0;
  assign adm_req_kind = (owner == OWNER_TRIM) ? ADM_TRIM_CHUNK : host_adm_kind;
  assign adm_req_amount = (owner == OWNER_TRIM) ? trim_adm_amount : host_adm_amount;
  assign adm_req_stream = (owner == OWNER_TRIM) ? '0 : wq_stream;
  // A grant only ever answers a raised request, so it goes to the host unless the trim
  // holds or takes the port. That keeps the holds and the host's checks off the grant's path.
  assign trim_adm_gnt = adm_gnt && (owner_q == OWNER_TRIM || owner_q == OWNER_NONE) && trim_adm_valid;
  assign host_adm_gnt = adm_gnt && !trim_adm_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= OWNER_NONE;
    end else begin
      owner_q <= (adm_req_valid && !adm_gnt) ? owner : OWNER_NONE;
    end
  end

  ppl_cmd_hazard #(
      .Cfg(Cfg),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t)
  ) u_hazard (
      .clk(clk),
      .rst_n(rst_n),
      .host_valid(host_valid),
      .host_ready(host_ready),
      .host_req(host_req),
      .host_empty(host_empty),
      .trim_valid(trim_op_valid),
      .trim_ready(trim_op_ready),
      .trim_req(trim_op_req),
      .trim_issue(trim_issue),
      .cq_valid(cq_valid),
      .cq_ready(cq_ready),
      .cq_req(cq_req),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_req(gq_req),
      .rq_valid(rq_valid),
      .rq_ready(rq_ready),
      .rq_req(rq_req),
      .range_active(range_active),
      .range_next(range_next),
      .range_end(range_end),
      .range_load(trim_idle),
      .range_load_next(trim_lpa),
      .range_load_end(trim_end),
      .lock_req_valid(lock_req_valid),
      .lock_req_seg(lock_req_seg),
      .lock_granted(lock_granted),
      .lock_release(lock_release),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .inflight_count(map_ops_in_flight)
  );

  ppl_cmd_cpl #(
      .Cfg(Cfg),
      .map_rsp_t(map_rsp_t),
      .cpl_t(cpl_t)
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .m_cpl_tvalid(m_cpl_tvalid),
      .m_cpl_tready(m_cpl_tready),
      .m_cpl_tdata(m_cpl_tdata),
      .accept(accept),
      .credit_available(credit_available),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .hrd_sts_valid(hrd_sts_valid),
      .hrd_sts_cmd_id(hrd_sts_cmd_id),
      .hrd_sts_ok(hrd_sts_ok),
      .intake_valid(intake_cpl_valid),
      .intake_ready(intake_cpl_ready),
      .intake_cpl(intake_cpl),
      .trim_valid(trim_cpl_valid),
      .trim_ready(trim_cpl_ready),
      .trim_cpl(trim_cpl),
      .rel_valid(rel_valid),
      .rel_slot(rel_slot),
      .unpin_valid(unpin_valid),
      .unpin_slot(unpin_slot),
      .own_set_valid(own_set_valid),
      .own_set_slot(own_set_slot),
      .evt_write_ok(evt_write_ok),
      .evt_read_ok(evt_read_ok),
      .evt_trim_ok(evt_trim_ok)
  );

  assign intake_idle = host_idle;

  a_no_intake_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_cmd_tready && !cq_ready && !gq_ready && !rq_ready);
  a_cq_held :
  assert property (@(posedge clk) disable iff (!rst_n) cq_valid && !cq_ready |=> cq_valid && $stable(
      cq_req
  ));
  a_gq_held :
  assert property (@(posedge clk) disable iff (!rst_n) gq_valid && !gq_ready |=> gq_valid && $stable(
      gq_req
  ));
  a_rq_held :
  assert property (@(posedge clk) disable iff (!rst_n) rq_valid && !rq_ready |=> rq_valid && $stable(
      rq_req
  ));
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_tvalid && !s_cmd_tready |=> s_cmd_tvalid && $stable(
      s_cmd_tdata
  ));
  a_adm_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(trim_adm_gnt && host_adm_gnt));
  a_adm_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) adm_gnt |-> adm_req_valid);
  a_adm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_req_valid && !adm_gnt |=>
      dump_active || fatal || (adm_req_valid && $stable(
      adm_req_kind
  ) && $stable(
      adm_req_amount
  )));

endmodule
