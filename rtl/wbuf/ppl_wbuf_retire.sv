module ppl_wbuf_retire
  import ppl_pkg::*;
  import ppl_wbuf_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_req_t = ppl_pkg::map_req_t
) (
    input logic clk,
    input logic rst_n,

    input logic done_valid,
    output logic done_ready,
    input logic done_fail,
    input stripe_job_t done_job,

    output logic commit_fetch_valid,
    input logic commit_fetch_ready,
    output logic [STRIPE_UNIT_W-1:0] commit_fetch_addr,
    output logic commit_fetch_gc,
    input logic commit_res_valid,
    output logic commit_res_ready,
    input unit_fetch_t commit_res,

    output logic return_fetch_valid,
    input logic return_fetch_ready,
    output logic [STRIPE_UNIT_W-1:0] return_fetch_addr,
    output logic return_fetch_gc,
    input logic return_res_valid,
    output logic return_res_ready,
    // a returned unit needs only its slot
    /* verilator lint_off UNUSEDSIGNAL */
    input unit_fetch_t return_res,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic cq_valid,
    input logic cq_ready,
    output map_req_t cq_req,
    output logic sb_wr_valid,
    output slot_t sb_wr_slot,
    output logic [SB_W-1:0] sb_wr_sb,

    output logic gcd_valid,
    output logic [GC_SLOT_W-1:0] gcd_gc_slot,
    output ppa_t gcd_ppa,
    output logic gc_sb_wr_valid,
    output logic [GC_SLOT_W-1:0] gc_sb_wr_slot,
    output logic [SB_W-1:0] gc_sb_wr_sb,

    input logic  error_valid,
    input slot_t error_slot,

    output logic requeue_valid,
    input logic requeue_ready,
    output queue_t requeue_queue,
    output slot_t requeue_slot,
    // a failed program whose units are not all back in their queue
    output logic returning,
    output queue_t returning_queue,
    output logic replace_valid,
    input logic replace_ready,
    output stripe_job_t replace_job,

    // gc stripes let go in a dump, and their units back to ppl_gc
    input logic drop_valid,
    output logic drop_ready,
    // a stripe let go needs only its number, unit count and superblock
    /* verilator lint_off UNUSEDSIGNAL */
    input stripe_job_t drop_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic drop_placed,
    output logic gcx_valid,
    output logic [GC_SLOT_W-1:0] gcx_gc_slot,
    output logic nrg_gc_drop_valid,

    output logic pend_sub_valid,
    output logic [SB_W-1:0] pend_sub_sb,
    output unit_count_t pend_sub_count,
    output logic nrg_return_valid,
    output stream_t nrg_return_stream,
    output unit_count_t nrg_return_count,

    output logic free_valid,
    input logic free_ready,
    output stripe_t free_stripe
);

  localparam queue_t DUMP_QUEUE = queue_t'(Cfg.host_streams);

  logic done_gc;
  logic commit_start;
  logic host_return;
  logic return_start;
  logic drop_start;
  logic replace_take;
  logic commit_free_take;
  logic return_free_take;
  logic error_take;
  logic error_presented;

  assign done_gc = done_job.stream == STREAM_GC;

  // commits, or new addresses of gc units
  logic commit_active_q;
  logic commit_free_q;
  logic commit_gc_q;
  stripe_t commit_stripe_q;
  logic commit_dump_q;
  unit_count_t commit_count_q;
  logic [SB_W-1:0] commit_sb_q;
  logic [PAGE_W-1:0] commit_page_q;
  logic [DIE_W-1:0] commit_die_q;
  unit_count_t commit_fetched_q;
  unit_count_t commit_issued_q;
  logic commit_step;
  ppa_t commit_ppa;

  assign commit_start = done_valid && !done_fail && !commit_active_q;
  assign commit_fetch_valid = commit_active_q && !commit_free_q
      && (commit_fetched_q < commit_count_q);
  assign commit_fetch_addr = {commit_stripe_q, commit_fetched_q[UNIT_W-1:0]};
  assign commit_fetch_gc = commit_gc_q;

  always_comb begin
    commit_ppa.sb   = commit_sb_q;
    commit_ppa.page = commit_page_q;
    commit_ppa.die  = commit_die_q;
    commit_ppa.unit = commit_issued_q[UNIT_W-1:0];
  end

  always_comb begin
    cq_req = '0;
    cq_req.op = MOP_COMMIT;
    cq_req.src = commit_dump_q ? MSRC_DUMP : MSRC_COMMIT;
    cq_req.lpa = commit_res.lpa;
    cq_req.slot = commit_res.slot;
    cq_req.ppa = entry_from_ppa(commit_ppa);
    cq_req.expected = entry_from_tag(commit_res.slot);
  end

  // gc results are pushed
  assign cq_valid = commit_active_q && !commit_free_q && !commit_gc_q && commit_res_valid;
  assign gcd_valid = commit_active_q && !commit_free_q && commit_gc_q && commit_res_valid;
  assign commit_step = gcd_valid || (cq_valid && cq_ready);
  assign commit_res_ready = commit_step;
  assign gcd_gc_slot = GC_SLOT_W'(commit_res.slot);
  assign gcd_ppa = commit_ppa;
  assign sb_wr_valid = cq_valid && cq_ready;
  assign sb_wr_slot = commit_res.slot;
  assign sb_wr_sb = commit_sb_q;
  assign gc_sb_wr_valid = gcd_valid;
  assign gc_sb_wr_slot = gcd_gc_slot;
  assign gc_sb_wr_sb = commit_sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_active_q <= 1'b0;
      commit_free_q <= 1'b0;
      commit_gc_q <= 1'b0;
      commit_stripe_q <= '0;
      commit_dump_q <= 1'b0;
      commit_count_q <= '0;
      commit_sb_q <= '0;
      commit_page_q <= '0;
      commit_die_q <= '0;
      commit_fetched_q <= '0;
      commit_issued_q <= '0;
    end else begin
      if (commit_start) begin
        commit_active_q <= 1'b1;
        commit_gc_q <= done_gc;
        commit_stripe_q <= done_job.stripe;
        commit_dump_q <= done_job.stream == STREAM_DUMP;
        commit_count_q <= done_job.count;
        commit_sb_q <= done_job.sb;
        commit_page_q <= done_job.page;
        commit_die_q <= done_job.die;
        commit_fetched_q <= '0;
        commit_issued_q <= '0;
      end else if (commit_free_take) begin
        commit_active_q <= 1'b0;
        commit_free_q   <= 1'b0;
      end else begin
        if (commit_fetch_valid && commit_fetch_ready) begin
          commit_fetched_q <= commit_fetched_q + 1'b1;
        end
        if (commit_step) begin
          commit_issued_q <= commit_issued_q + 1'b1;
          if (commit_issued_q + 1'b1 == commit_count_q) begin
            commit_free_q <= 1'b1;
          end
        end
      end
    end
  end

  // Failed program, units back to the queue head, last unit first. A gc stripe let go in a dump
  // takes the same walk, and each of its units goes back to ppl_gc instead.
  logic return_active_q;
  logic return_drop_q;
  logic return_free_q;
  stripe_t return_stripe_q;
  queue_t return_queue_q;
  unit_count_t return_count_q;
  unit_count_t return_fetched_q;
  unit_count_t return_pushed_q;
  logic [UNIT_W-1:0] return_index;
  logic return_step;

  assign return_index = UNIT_W'(return_count_q - return_fetched_q - 1'b1);
  assign return_fetch_valid = return_active_q && !return_free_q
      && (return_fetched_q < return_count_q);
  assign return_fetch_addr = {return_stripe_q, return_index};
  assign return_fetch_gc = return_drop_q;
  assign return_step = return_active_q && !return_free_q && return_res_valid &&
      (return_drop_q || requeue_ready);
  assign return_res_ready = return_step;

  assign gcx_valid = return_active_q && return_drop_q && !return_free_q && return_res_valid;
  assign gcx_gc_slot = GC_SLOT_W'(return_res.slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_active_q <= 1'b0;
      return_drop_q <= 1'b0;
      return_free_q <= 1'b0;
      return_stripe_q <= '0;
      return_queue_q <= '0;
      return_count_q <= '0;
      return_fetched_q <= '0;
      return_pushed_q <= '0;
    end else begin
      if (return_start || drop_start) begin
        return_active_q  <= 1'b1;
        return_drop_q    <= drop_start;
        return_stripe_q  <= drop_start ? drop_job.stripe : done_job.stripe;
        return_queue_q   <= queue_of_stream(done_job.stream, DUMP_QUEUE);
        return_count_q   <= drop_start ? drop_job.count : done_job.count;
        return_fetched_q <= '0;
        return_pushed_q  <= '0;
      end else if (return_free_take) begin
        return_active_q <= 1'b0;
        return_free_q   <= 1'b0;
      end else begin
        if (return_fetch_valid && return_fetch_ready) begin
          return_fetched_q <= return_fetched_q + 1'b1;
        end
        if (return_step) begin
          return_pushed_q <= return_pushed_q + 1'b1;
          if (return_pushed_q + 1'b1 == return_count_q) begin
            return_free_q <= 1'b1;
          end
        end
      end
    end
  end

  assign returning = return_active_q && !return_drop_q && !return_free_q;
  assign returning_queue = return_queue_q;

  // slots of commits that met a DRAM error
  logic  error_queued;
  slot_t error_head;
  logic  error_room;

  ppl_wbuf_fifo #(
      .DEPTH (Cfg.slots),
      .data_t(slot_t)
  ) u_errors (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(error_valid),
      .in_ready(error_room),
      .in_data(error_slot),
      .out_valid(error_queued),
      .out_ready(error_take),
      .out_data(error_head),
      .count()
  );

  assign error_presented = !return_active_q && error_queued;
  assign error_take = error_presented && requeue_ready;

  always_comb begin
    if (return_active_q) begin
      requeue_valid = !return_drop_q && !return_free_q && return_res_valid;
      requeue_queue = return_queue_q;
      requeue_slot  = return_res.slot;
    end else begin
      requeue_valid = error_queued;
      requeue_queue = DUMP_QUEUE;
      requeue_slot  = error_head;
    end
  end

  // A failed gc program is placed again as it is, since its group was admitted as one program. Its
  // failure took the program cost out of the debt, so the retry is marked to bring it back.
  assign replace_valid = done_valid && done_fail && done_gc;
  assign replace_take = replace_valid && replace_ready;
  assign host_return = done_valid && done_fail && !done_gc;
  assign return_start = host_return && !return_active_q && !error_presented;
  assign drop_start = drop_valid && !host_return && !return_active_q && !error_presented &&
      !(drop_placed && replace_take);
  assign drop_ready = drop_start;

  always_comb begin
    replace_job = done_job;
    replace_job.sb = '0;
    replace_job.page = '0;
    replace_job.die = '0;
    replace_job.slc = 1'b0;
    replace_job.retry = 1'b1;
  end

  always_comb begin
    if (!done_fail) begin
      done_ready = !commit_active_q;
    end else if (done_gc) begin
      done_ready = replace_ready;
    end else begin
      done_ready = !return_active_q && !error_presented;
    end
  end

  // pending and energy events
  logic pend_sub_valid_q;
  logic [SB_W-1:0] pend_sub_sb_q;
  unit_count_t pend_sub_count_q;
  logic nrg_return_valid_q;
  stream_t nrg_return_stream_q;
  unit_count_t nrg_return_count_q;
  logic nrg_gc_drop_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_sub_valid_q <= 1'b0;
      pend_sub_sb_q <= '0;
      pend_sub_count_q <= '0;
      nrg_return_valid_q <= 1'b0;
      nrg_return_stream_q <= '0;
      nrg_return_count_q <= '0;
      nrg_gc_drop_valid_q <= 1'b0;
    end else begin
      pend_sub_valid_q <= return_start || replace_take || (drop_start && drop_placed);
      if (return_start || replace_take) begin
        pend_sub_sb_q <= done_job.sb;
        pend_sub_count_q <= done_job.count;
      end else if (drop_start) begin
        pend_sub_sb_q <= drop_job.sb;
        pend_sub_count_q <= drop_job.count;
      end
      nrg_return_valid_q  <= return_start || error_take;

      // A gc stripe let go still holds its admitted program cost, unless it failed before, when
      // its failure took the cost out.
      nrg_gc_drop_valid_q <= drop_start && !drop_job.retry;
      if (return_start) begin
        nrg_return_stream_q <= done_job.stream;
        nrg_return_count_q  <= done_job.count;
      end else if (error_take) begin
        nrg_return_stream_q <= STREAM_DUMP;
        nrg_return_count_q  <= unit_count_t'(1);
      end
    end
  end

  assign pend_sub_valid = pend_sub_valid_q;
  assign pend_sub_sb = pend_sub_sb_q;
  assign pend_sub_count = pend_sub_count_q;
  assign nrg_return_valid = nrg_return_valid_q;
  assign nrg_return_stream = nrg_return_stream_q;
  assign nrg_return_count = nrg_return_count_q;
  assign nrg_gc_drop_valid = nrg_gc_drop_valid_q;

  // stripe number release
  assign free_valid = commit_free_q || return_free_q;
  assign free_stripe = commit_free_q ? commit_stripe_q : return_stripe_q;
  assign commit_free_take = commit_free_q && free_ready;
  assign return_free_take = return_free_q && !commit_free_q && free_ready;

  a_cq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_valid && !cq_ready |=> cq_valid && $stable(
      cq_req
  ));
  a_requeue_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      requeue_valid && !requeue_ready |=> requeue_valid
      && $stable(
      requeue_queue
  ) && $stable(
      requeue_slot
  ));
  a_drop_gc :
  assert property (@(posedge clk) disable iff (!rst_n) drop_start |-> drop_job.stream == STREAM_GC);
  a_one_pending_sub :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(replace_take && drop_start && drop_placed) && !(return_start && drop_start));
  a_error_room :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> error_room);
  a_jobs_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> (done_job.count != '0) && (done_job.count <= unit_count_t'(UNITS_PER_PAGE)));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {done_valid, cq_ready, requeue_ready, replace_ready, free_ready, error_valid}
  ));

endmodule
