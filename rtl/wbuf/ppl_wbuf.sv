module ppl_wbuf
  import ppl_pkg::*;
  import ppl_wbuf_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type slot_evt_t = ppl_pkg::slot_evt_t,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    parameter type place_req_t = ppl_pkg::place_req_t,
    parameter type place_rsp_t = ppl_pkg::place_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input unit_addr_t slot_base,
    input unit_addr_t gc_base,
    input unit_addr_t pad_addr,
    input logic [31:0] idle_timeout,
    input logic flush_req,
    input logic [STREAMS-1:0] flush_stream,
    input logic dump_mode,
    output logic ledger_ready,

    input logic sevt_valid,
    input slot_evt_t sevt,
    input logic map_rsp_valid,
    input map_rsp_t map_rsp,
    input logic unpin_valid,
    input slot_t unpin_slot,
    input logic wq_valid,
    input slot_t wq_slot,
    input stream_t wq_stream,

    input  logic   dur_rd_valid,
    input  slot_t  dur_rd_slot,
    output entry_t dur_rd_data,
    output logic   dur_rd_superseded,
    input  logic   snap_dur_rd_valid,
    input  slot_t  snap_dur_rd_slot,
    output entry_t snap_dur_rd_data,

    output logic  rel_valid,
    output slot_t rel_slot,

    input logic gcu_valid,
    output logic gcu_ready,
    input logic [GC_SLOT_W-1:0] gcu_gc_slot,
    input lpa_t gcu_lpa,
    // ppl_gc issues the remap and keeps the old address itself
    /* verilator lint_off UNUSEDSIGNAL */
    input ppa_t gcu_old_ppa,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic gcu_last,
    output logic gcd_valid,
    output logic [GC_SLOT_W-1:0] gcd_gc_slot,
    output ppa_t gcd_ppa,
    // gc units let go in a dump, never programmed
    output logic gcx_valid,
    output logic [GC_SLOT_W-1:0] gcx_gc_slot,
    // a gc program let go in a dump whose admitted cost is still in the debt
    output logic nrg_gc_drop_valid,

    output logic place_req_valid,
    input logic place_req_ready,
    output place_req_t place_req,
    input logic place_rsp_valid,
    input place_rsp_t place_rsp,

    output logic prg_req_valid,
    input logic prg_req_ready,
    output logic [FL_DATA_W-1:0] prg_req_data,
    output logic prg_req_last,
    output logic [2:0] prg_req_cls,
    // a gc program placed again after a failure, which passed no admission of its own
    output logic prg_req_retry,
    input logic prg_sts_valid,
    input logic [FL_DATA_W-1:0] prg_sts_data,
    input logic prg_sts_last,

    output logic cq_valid,
    input logic cq_ready,
    output map_req_t cq_req,

    output logic pend_add_valid,
    output logic [SB_W-1:0] pend_add_sb,
    output logic [UNIT_W:0] pend_add_count,
    output logic pend_sub_valid,
    output logic [SB_W-1:0] pend_sub_sb,
    output logic [UNIT_W:0] pend_sub_count,
    output logic pend_dec_valid,
    output logic [SB_W-1:0] pend_dec_sb,

    output logic [SLOT_W:0] live_slots,
    output logic [SLOT_W:0] pending_commits,

    output logic nrg_stripe_valid,
    output stream_t nrg_stripe_stream,
    output logic [UNIT_W:0] nrg_stripe_live,
    output logic nrg_drop_valid,
    output stream_t nrg_drop_stream,
    output logic nrg_return_valid,
    output stream_t nrg_return_stream,
    output logic [UNIT_W:0] nrg_return_count,

    // every close of a host or dump stripe, taken by ppl_nrg out of the buffered count first
    output logic close_req_valid,
    output stream_t close_req_stream,
    output logic [UNIT_W:0] close_req_live,
    input logic close_gnt,

    // every data program handed to the flash scheduler, with its live units
    output logic stripe_valid,
    output logic [UNIT_W:0] stripe_live
);

  localparam queue_t DUMP_QUEUE = queue_t'(Cfg.host_streams);
  localparam int unsigned QUEUES = Cfg.host_streams + 1;
  localparam int unsigned LENGTH_W = $clog2(Cfg.slots) + 1;
  localparam int unsigned OWNER_EMIT = 0;
  localparam int unsigned OWNER_COMMIT = 1;
  localparam int unsigned OWNER_RETURN = 2;

  logic push_valid;
  queue_t push_queue;
  slot_t push_slot;
  logic pop_ready;
  logic pop_valid;
  queue_t pop_queue;
  slot_t pop_slot;
  logic pop_done_valid;
  logic pop_done_live;
  queue_t pop_done_queue;
  slot_t pop_done_slot;
  logic sb_wr_valid;
  slot_t sb_wr_slot;
  logic [SB_W-1:0] sb_wr_sb;
  logic gc_sb_wr_valid;
  logic [GC_SLOT_W-1:0] gc_sb_wr_slot;
  logic [SB_W-1:0] gc_sb_wr_sb;
  logic lpa_rd_valid;
  slot_t lpa_rd_slot;
  lpa_t lpa_rd_data;
  logic [QUEUES-1:0][LENGTH_W-1:0] length;
  logic [QUEUES-1:0] head_pending;
  logic requeue_valid;
  logic requeue_ready;
  queue_t requeue_queue;
  slot_t requeue_slot;
  logic replace_valid;
  logic replace_ready;
  stripe_job_t replace_job;
  logic unit_wr_valid;
  logic [STRIPE_UNIT_W-1:0] unit_wr_addr;
  slot_t unit_wr_slot;
  logic free_valid;
  logic free_ready;
  stripe_t free_stripe;
  logic emit_valid;
  logic emit_ready;
  stripe_job_t emit_job;
  logic drop_valid;
  logic drop_ready;
  stripe_job_t drop_job;
  logic drop_placed;
  logic [2:0] fetch_req_valid;
  logic [2:0] fetch_req_ready;
  logic [2:0][STRIPE_UNIT_W-1:0] fetch_req_addr;
  logic [2:0] fetch_req_gc;
  logic [2:0] fetch_res_valid;
  logic [2:0] fetch_res_ready;
  unit_fetch_t [2:0] fetch_res;
  logic done_valid;
  logic done_ready;
  logic done_fail;
  stripe_job_t done_job;
  logic error_valid;
  slot_t error_slot;
  logic commit_sent;
  logic dropped;
  logic install_error;
  logic lost_valid;
  queue_t lost_queue;
  logic returning;
  queue_t returning_queue;

  assign commit_sent = cq_valid && cq_ready;
  assign dropped = pop_done_valid && !pop_done_live;
  assign install_error = map_rsp_valid && (map_rsp.op == MOP_INSTALL) && map_rsp.error;

  ppl_wbuf_ledger #(
      .Cfg(Cfg),
      .slot_evt_t(slot_evt_t)
  ) u_ledger (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ledger_ready),
      .sevt_valid(sevt_valid),
      .sevt(sevt),
      .install_error(install_error),
      .unpin_valid(unpin_valid),
      .unpin_slot(unpin_slot),
      .wq_valid(wq_valid),
      .wq_slot(wq_slot),
      .wq_stream(wq_stream),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_data(dur_rd_data),
      .dur_rd_superseded(dur_rd_superseded),
      .snap_dur_rd_valid(snap_dur_rd_valid),
      .snap_dur_rd_slot(snap_dur_rd_slot),
      .snap_dur_rd_data(snap_dur_rd_data),
      .push_valid(push_valid),
      .push_queue(push_queue),
      .push_slot(push_slot),
      .lost_valid(lost_valid),
      .lost_queue(lost_queue),
      .pop_ready(pop_ready),
      .pop_valid(pop_valid),
      .pop_queue(pop_queue),
      .pop_slot(pop_slot),
      .pop_done_valid(pop_done_valid),
      .pop_done_live(pop_done_live),
      .pop_done_queue(pop_done_queue),
      .pop_done_slot(pop_done_slot),
      .lpa_rd_valid(lpa_rd_valid),
      .lpa_rd_slot(lpa_rd_slot),
      .lpa_rd_data(lpa_rd_data),
      .rel_valid(rel_valid),
      .rel_slot(rel_slot)
  );

  ppl_wbuf_queues #(
      .Cfg(Cfg)
  ) u_queues (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_queue(push_queue),
      .push_slot(push_slot),
      .requeue_valid(requeue_valid),
      .requeue_ready(requeue_ready),
      .requeue_queue(requeue_queue),
      .requeue_slot(requeue_slot),
      .pop_valid(pop_valid),
      .pop_queue(pop_queue),
      .pop_slot(pop_slot),
      .length(length),
      .head_pending(head_pending)
  );

  ppl_wbuf_assembler #(
      .Cfg(Cfg),
      .place_req_t(place_req_t),
      .place_rsp_t(place_rsp_t)
  ) u_assembler (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ledger_ready),
      .idle_timeout(idle_timeout),
      .flush_req(flush_req),
      .flush_stream(flush_stream),
      .dump_mode(dump_mode),
      .length(length),
      .wq_valid(wq_valid),
      .wq_stream(wq_stream),
      .push_valid(push_valid),
      .push_queue(push_queue),
      .head_pending(head_pending),
      .requeue_valid(requeue_valid),
      .requeue_queue(requeue_queue),
      .lost_valid(lost_valid),
      .lost_queue(lost_queue),
      .returning(returning),
      .returning_queue(returning_queue),
      .pop_ready(pop_ready),
      .pop_valid(pop_valid),
      .pop_queue(pop_queue),
      .pop_done_valid(pop_done_valid),
      .pop_done_live(pop_done_live),
      .pop_done_queue(pop_done_queue),
      .pop_done_slot(pop_done_slot),
      .gcu_valid(gcu_valid),
      .gcu_ready(gcu_ready),
      .gcu_gc_slot(gcu_gc_slot),
      .gcu_last(gcu_last),
      .unit_wr_valid(unit_wr_valid),
      .unit_wr_addr(unit_wr_addr),
      .unit_wr_slot(unit_wr_slot),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_stripe(free_stripe),
      .replace_valid(replace_valid),
      .replace_ready(replace_ready),
      .replace_job(replace_job),
      .place_req_valid(place_req_valid),
      .place_req_ready(place_req_ready),
      .place_req(place_req),
      .place_rsp_valid(place_rsp_valid),
      .place_rsp(place_rsp),
      .emit_valid(emit_valid),
      .emit_ready(emit_ready),
      .emit_job(emit_job),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_job(drop_job),
      .drop_placed(drop_placed),
      .pend_add_valid(pend_add_valid),
      .pend_add_sb(pend_add_sb),
      .pend_add_count(pend_add_count),
      .close_req_valid(close_req_valid),
      .close_req_stream(close_req_stream),
      .close_req_live(close_req_live),
      .close_gnt(close_gnt)
  );

  ppl_wbuf_fetch #(
      .Cfg(Cfg),
      .OWNERS(3)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .unit_wr_valid(unit_wr_valid),
      .unit_wr_addr(unit_wr_addr),
      .unit_wr_slot(unit_wr_slot),
      .gc_wr_valid(gcu_valid && gcu_ready),
      .gc_wr_slot(gcu_gc_slot),
      .gc_wr_lpa(gcu_lpa),
      .req_valid(fetch_req_valid),
      .req_ready(fetch_req_ready),
      .req_addr(fetch_req_addr),
      .req_gc(fetch_req_gc),
      .res_valid(fetch_res_valid),
      .res_ready(fetch_res_ready),
      .res_data(fetch_res),
      .lpa_rd_valid(lpa_rd_valid),
      .lpa_rd_slot(lpa_rd_slot),
      .lpa_rd_data(lpa_rd_data)
  );

  ppl_wbuf_program #(
      .Cfg(Cfg)
  ) u_program (
      .clk(clk),
      .rst_n(rst_n),
      .slot_base(slot_base),
      .gc_base(gc_base),
      .pad_addr(pad_addr),
      .emit_valid(emit_valid),
      .emit_ready(emit_ready),
      .emit_job(emit_job),
      .fetch_req_valid(fetch_req_valid[OWNER_EMIT]),
      .fetch_req_ready(fetch_req_ready[OWNER_EMIT]),
      .fetch_req_addr(fetch_req_addr[OWNER_EMIT]),
      .fetch_req_gc(fetch_req_gc[OWNER_EMIT]),
      .fetch_res_valid(fetch_res_valid[OWNER_EMIT]),
      .fetch_res_ready(fetch_res_ready[OWNER_EMIT]),
      .fetch_res(fetch_res[OWNER_EMIT]),
      .prg_req_valid(prg_req_valid),
      .prg_req_ready(prg_req_ready),
      .prg_req_data(prg_req_data),
      .prg_req_last(prg_req_last),
      .prg_req_cls(prg_req_cls),
      .prg_req_retry(prg_req_retry),
      .prg_sts_valid(prg_sts_valid),
      .prg_sts_data(prg_sts_data),
      .prg_sts_last(prg_sts_last),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_fail(done_fail),
      .done_job(done_job),
      .nrg_stripe_valid(nrg_stripe_valid),
      .nrg_stripe_stream(nrg_stripe_stream),
      .nrg_stripe_live(nrg_stripe_live),
      .stripe_valid(stripe_valid),
      .stripe_live(stripe_live)
  );

  ppl_wbuf_retire #(
      .Cfg(Cfg),
      .map_req_t(map_req_t)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_fail(done_fail),
      .done_job(done_job),
      .commit_fetch_valid(fetch_req_valid[OWNER_COMMIT]),
      .commit_fetch_ready(fetch_req_ready[OWNER_COMMIT]),
      .commit_fetch_addr(fetch_req_addr[OWNER_COMMIT]),
      .commit_fetch_gc(fetch_req_gc[OWNER_COMMIT]),
      .commit_res_valid(fetch_res_valid[OWNER_COMMIT]),
      .commit_res_ready(fetch_res_ready[OWNER_COMMIT]),
      .commit_res(fetch_res[OWNER_COMMIT]),
      .return_fetch_valid(fetch_req_valid[OWNER_RETURN]),
      .return_fetch_ready(fetch_req_ready[OWNER_RETURN]),
      .return_fetch_addr(fetch_req_addr[OWNER_RETURN]),
      .return_fetch_gc(fetch_req_gc[OWNER_RETURN]),
      .return_res_valid(fetch_res_valid[OWNER_RETURN]),
      .return_res_ready(fetch_res_ready[OWNER_RETURN]),
      .return_res(fetch_res[OWNER_RETURN]),
      .cq_valid(cq_valid),
      .cq_ready(cq_ready),
      .cq_req(cq_req),
      .sb_wr_valid(sb_wr_valid),
      .sb_wr_slot(sb_wr_slot),
      .sb_wr_sb(sb_wr_sb),
      .gcd_valid(gcd_valid),
      .gcd_gc_slot(gcd_gc_slot),
      .gcd_ppa(gcd_ppa),
      .gc_sb_wr_valid(gc_sb_wr_valid),
      .gc_sb_wr_slot(gc_sb_wr_slot),
      .gc_sb_wr_sb(gc_sb_wr_sb),
      .error_valid(error_valid),
      .error_slot(error_slot),
      .requeue_valid(requeue_valid),
      .requeue_ready(requeue_ready),
      .requeue_queue(requeue_queue),
      .requeue_slot(requeue_slot),
      .returning(returning),
      .returning_queue(returning_queue),
      .replace_valid(replace_valid),
      .replace_ready(replace_ready),
      .replace_job(replace_job),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_job(drop_job),
      .drop_placed(drop_placed),
      .gcx_valid(gcx_valid),
      .gcx_gc_slot(gcx_gc_slot),
      .nrg_gc_drop_valid(nrg_gc_drop_valid),
      .pend_sub_valid(pend_sub_valid),
      .pend_sub_sb(pend_sub_sb),
      .pend_sub_count(pend_sub_count),
      .nrg_return_valid(nrg_return_valid),
      .nrg_return_stream(nrg_return_stream),
      .nrg_return_count(nrg_return_count),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_stripe(free_stripe)
  );

  ppl_wbuf_account #(
      .Cfg(Cfg),
      .map_rsp_t(map_rsp_t)
  ) u_account (
      .clk(clk),
      .rst_n(rst_n),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .sb_wr_valid(sb_wr_valid),
      .sb_wr_slot(sb_wr_slot),
      .sb_wr_sb(sb_wr_sb),
      .gc_sb_wr_valid(gc_sb_wr_valid),
      .gc_sb_wr_slot(gc_sb_wr_slot),
      .gc_sb_wr_sb(gc_sb_wr_sb),
      .installed(push_valid),
      .dropped(dropped),
      .commit_sent(commit_sent),
      .pend_dec_valid(pend_dec_valid),
      .pend_dec_sb(pend_dec_sb),
      .error_valid(error_valid),
      .error_slot(error_slot),
      .live_slots(live_slots),
      .pending_commits(pending_commits)
  );

  // drops for the energy estimator
  logic nrg_drop_valid_q;
  stream_t nrg_drop_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrg_drop_valid_q  <= 1'b0;
      nrg_drop_stream_q <= '0;
    end else begin
      nrg_drop_valid_q <= dropped;
      if (dropped) begin
        nrg_drop_stream_q <= stream_of_queue(pop_done_queue, DUMP_QUEUE);
      end
    end
  end

  assign nrg_drop_valid  = nrg_drop_valid_q;
  assign nrg_drop_stream = nrg_drop_stream_q;

  a_cq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_valid && !cq_ready |=> cq_valid && $stable(
      cq_req
  ));
  a_prg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      prg_req_valid && !prg_req_ready |=> prg_req_valid && $stable(
      prg_req_data
  ) && $stable(
      prg_req_last
  ) && $stable(
      prg_req_cls
  ) && $stable(
      prg_req_retry
  ));
  a_place_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_req_valid && !place_req_ready |=> place_req_valid && $stable(
      place_req
  ));
  a_install_error_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_error |-> sevt_valid && (sevt.slot == map_rsp.slot));
  a_gcu_not_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !ledger_ready |-> !gcu_ready);
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rel_valid,
        gcu_ready,
        gcd_valid,
        place_req_valid,
        prg_req_valid,
        cq_valid,
        pend_add_valid,
        pend_sub_valid,
        pend_dec_valid,
        ledger_ready,
        nrg_stripe_valid,
        nrg_drop_valid,
        nrg_return_valid,
        stripe_valid,
        gcx_valid,
        nrg_gc_drop_valid,
        close_req_valid,
        close_gnt
      }
  ));

  // release gate shadow
`ifndef SYNTHESIS
  typedef struct packed {
    logic owned;
    logic queued;
    logic striped;
    logic committing;
    logic [PIN_W-1:0] pins;
  } shadow_t;

  localparam int unsigned ADDR_W = $clog2(Cfg.slots);

  shadow_t shadow_q[Cfg.slots];
  logic install;
  logic pin;
  logic pop;
  logic requeue;
  logic commit_answer;
  logic commit_error;
  logic pinned;
  slot_t pinned_slot;

  assign install = sevt_valid && (sevt.kind == SEV_INSTALL);
  assign pin = sevt_valid && (sevt.kind == SEV_PIN);
  assign pop = pop_valid && pop_ready;
  assign requeue = requeue_valid && requeue_ready;
  assign commit_answer = sevt_valid && ((sevt.kind == SEV_COMMIT_HIT)
      || (sevt.kind == SEV_COMMIT_MISS));
  assign commit_error = map_rsp_valid && (map_rsp.op == MOP_COMMIT) && map_rsp.error;
  // an install holds a pin until its write completion transfers
  assign pinned = install || pin;
  assign pinned_slot = sevt.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Cfg.slots; s++) begin
        shadow_q[s] <= '0;
      end
    end else begin
      if (install) begin
        shadow_q[ADDR_W'(sevt.slot)].owned <= 1'b1;
      end
      if (push_valid) begin
        shadow_q[ADDR_W'(push_slot)].queued <= 1'b1;
      end
      if (pop) begin
        shadow_q[ADDR_W'(pop_slot)].queued <= 1'b0;
      end
      if (pop_done_valid && pop_done_live) begin
        shadow_q[ADDR_W'(pop_done_slot)].striped <= 1'b1;
      end
      if (requeue) begin
        shadow_q[ADDR_W'(requeue_slot)].queued  <= 1'b1;
        shadow_q[ADDR_W'(requeue_slot)].striped <= 1'b0;
      end
      if (commit_sent) begin
        shadow_q[ADDR_W'(cq_req.slot)].striped <= 1'b0;
        shadow_q[ADDR_W'(cq_req.slot)].committing <= 1'b1;
      end
      if (commit_answer) begin
        shadow_q[ADDR_W'(sevt.slot)].committing <= 1'b0;
      end
      if (commit_error) begin
        shadow_q[ADDR_W'(map_rsp.slot)].committing <= 1'b0;
        shadow_q[ADDR_W'(map_rsp.slot)].striped <= 1'b1;
      end
      if (rel_valid) begin
        shadow_q[ADDR_W'(rel_slot)].owned <= 1'b0;
      end
      if (pinned && !(unpin_valid && (unpin_slot == pinned_slot))) begin
        shadow_q[ADDR_W'(pinned_slot)].pins <= shadow_q[ADDR_W'(pinned_slot)].pins + 1'b1;
      end
      if (unpin_valid && !(pinned && (unpin_slot == pinned_slot))) begin
        shadow_q[ADDR_W'(unpin_slot)].pins <= shadow_q[ADDR_W'(unpin_slot)].pins - 1'b1;
      end
    end
  end

  a_release_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> shadow_q[ADDR_W'(rel_slot)].owned && !shadow_q[ADDR_W'(rel_slot)].queued
      && !shadow_q[ADDR_W'(rel_slot)].striped && !shadow_q[ADDR_W'(rel_slot)].committing
      && (shadow_q[ADDR_W'(rel_slot)].pins == '0));
  a_install_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      install |-> !shadow_q[ADDR_W'(sevt.slot)].owned && !(rel_valid && (rel_slot == sevt.slot)));
  a_push_single_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> !shadow_q[ADDR_W'(push_slot)].queued && !shadow_q[ADDR_W'(push_slot)].striped
      && !shadow_q[ADDR_W'(push_slot)].committing);
  a_requeue_from_stripe :
  assert property (@(posedge clk) disable iff (!rst_n)
      requeue |-> shadow_q[ADDR_W'(requeue_slot)].striped
      && !shadow_q[ADDR_W'(requeue_slot)].queued);
  a_commit_from_stripe :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_sent |-> shadow_q[ADDR_W'(cq_req.slot)].striped);
  a_answer_committing :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_answer |-> shadow_q[ADDR_W'(sevt.slot)].committing);
  a_pin_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pin |-> shadow_q[ADDR_W'(sevt.slot)].owned);
  a_unpin_pinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      unpin_valid |-> shadow_q[ADDR_W'(unpin_slot)].pins != '0);
`endif

endmodule
