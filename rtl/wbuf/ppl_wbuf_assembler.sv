module ppl_wbuf_assembler
  import ppl_pkg::*;
  import ppl_wbuf_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type place_req_t = ppl_pkg::place_req_t,
    parameter type place_rsp_t = ppl_pkg::place_rsp_t,
    localparam int unsigned QUEUES = Cfg.host_streams + 1,
    localparam int unsigned STRIPES = stripe_count(Cfg.slots, Cfg.gc_slots, Cfg.host_streams),
    localparam int unsigned LENGTH_W = $clog2(Cfg.slots) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic [31:0] idle_timeout,
    input logic flush_req,
    input logic [STREAMS-1:0] flush_stream,
    input logic dump_mode,

    input logic [QUEUES-1:0][LENGTH_W-1:0] length,
    input logic [QUEUES-1:0] head_pending,

    // admitted writes announced with their stream, and their installs into the queues
    input logic wq_valid,
    input stream_t wq_stream,
    input logic push_valid,
    input queue_t push_queue,
    input logic requeue_valid,
    input queue_t requeue_queue,

    // installs the map pipeline dropped, and units on their way back to a queue
    input logic   lost_valid,
    input queue_t lost_queue,
    input logic   returning,
    input queue_t returning_queue,

    input  logic   pop_ready,
    output logic   pop_valid,
    output queue_t pop_queue,
    input  logic   pop_done_valid,
    input  logic   pop_done_live,
    input  queue_t pop_done_queue,
    input  slot_t  pop_done_slot,

    input logic gcu_valid,
    output logic gcu_ready,
    input logic [GC_SLOT_W-1:0] gcu_gc_slot,
    input logic gcu_last,

    output logic unit_wr_valid,
    output logic [STRIPE_UNIT_W-1:0] unit_wr_addr,
    output slot_t unit_wr_slot,

    input logic free_valid,
    output logic free_ready,
    input stripe_t free_stripe,
    input logic replace_valid,
    output logic replace_ready,
    input stripe_job_t replace_job,

    output logic place_req_valid,
    input logic place_req_ready,
    output place_req_t place_req,
    input logic place_rsp_valid,
    input place_rsp_t place_rsp,

    output logic emit_valid,
    input logic emit_ready,
    output stripe_job_t emit_job,

    // gc stripes let go in a dump, with whether they were placed
    output logic drop_valid,
    input logic drop_ready,
    output stripe_job_t drop_job,
    output logic drop_placed,

    output logic pend_add_valid,
    output logic [SB_W-1:0] pend_add_sb,
    output unit_count_t pend_add_count,

    // stripe closes, each taken by ppl_nrg out of the buffered count before it happens
    output logic close_req_valid,
    output stream_t close_req_stream,
    output unit_count_t close_req_live,
    input logic close_gnt
);

  localparam unit_count_t FULL = unit_count_t'(UNITS_PER_PAGE);
  localparam int unsigned PLACE_DEPTH = 4;
  localparam int unsigned PLACE_COUNT_W = $clog2(PLACE_DEPTH + 1);
  localparam int unsigned CLOSERS = QUEUES + 1;
  localparam int unsigned CLOSER_W = $clog2(CLOSERS);
  localparam int unsigned QUEUE_INDEX_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;
  localparam queue_t DUMP_QUEUE = queue_t'(Cfg.host_streams);

  if (STRIPES > 2 ** STRIPE_W) begin : g_stripe_check
    $error("ppl_wbuf_assembler has more stripes than its stripe number holds");
  end

  typedef struct packed {
    logic [GC_SLOT_W-1:0] gc_slot;
    logic last;
  } gc_unit_t;

  // stripe number allocation
  logic [STRIPE_W:0] fresh_q;
  logic fresh_left;
  logic recycled_valid;
  stripe_t recycled_stripe;
  logic host_allocate;
  logic gc_allocate;
  logic allocate;
  logic alloc_available;
  stripe_t alloc_stripe;

  assign fresh_left = fresh_q < (STRIPE_W + 1)'(STRIPES);
  assign alloc_available = fresh_left || recycled_valid;
  assign alloc_stripe = fresh_left ? stripe_t'(fresh_q) : recycled_stripe;
  assign allocate = host_allocate || gc_allocate;

  // kept in flops, so that an allocation reaches only the read pointer and the count
  ppl_fifo #(
      .DEPTH  (STRIPES),
      .data_t (stripe_t),
      .USE_RAM(1'b0)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(free_valid),
      .in_ready(free_ready),
      .in_data(free_stripe),
      .out_valid(recycled_valid),
      .out_ready(allocate && !fresh_left),
      .out_data(recycled_stripe),
      .count()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (allocate && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // open stripe per queue
  logic [QUEUES-1:0] open_q;
  stripe_t open_stripe_q[QUEUES];
  unit_count_t open_count_q[QUEUES];
  logic [QUEUES-1:0] inflight_q;
  logic [QUEUES-1:0][31:0] idle_q;
  logic [QUEUES-1:0] flush_pending_q;
  logic [QUEUES-1:0] timed_out_q;
  logic [QUEUES-1:0][LENGTH_W-1:0] arriving_q;
  logic [QUEUES-1:0] close_wanted;
  logic [QUEUES-1:0] close_granted_q;
  logic close_req_q;
  queue_t close_queue_q;
  unit_count_t close_live_q;
  logic [QUEUES-1:0] eligible;
  logic [CLOSERS-1:0] closable;
  logic [QUEUES-1:0] pop_grant;
  logic [CLOSERS-1:0] close_grant;
  logic [QUEUE_INDEX_W-1:0] pop_index;
  logic [CLOSER_W-1:0] close_index;
  logic close;
  logic close_space;
  logic gc_open_q;
  logic gc_full_q;
  stripe_t gc_stripe_q;
  unit_count_t gc_count_q;

  for (genvar q = 0; q < QUEUES; q++) begin : g_eligible
    logic timed_out;
    logic flush_hit;
    logic flushed;
    logic drained;
    logic serve;

    // the dump queue is served only in dump mode, where slots of failed commits wait
    assign serve = (queue_t'(q) != DUMP_QUEUE) || dump_mode;

    // the timeout compare is registered, so no register port reaches the close arbiter, and a
    // stripe that has just taken a slot restarts its count before the stale compare can act
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timed_out_q[q] <= 1'b0;
      end else begin
        timed_out_q[q] <= (idle_timeout != '0) && (idle_q[q] >= idle_timeout);
      end
    end

    // The idle timeout pads only a stream with no admitted write still on its way to the queue.
    // Such a write stays in the stream's buffered count, so a stripe padded before it arrives would
    // leave that count's stripe in the debt and add the program cost on top.
    // The announcement is registered before it is counted, since it comes late through the
    // energy unit's admission, and the registered one already holds the pad.
    logic announced_q;
    logic arrived;
    logic lost;

    assign arrived = push_valid && (push_queue == queue_t'(q));
    assign lost = lost_valid && (lost_queue == queue_t'(q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        announced_q   <= 1'b0;
        arriving_q[q] <= '0;
      end else begin
        announced_q <= wq_valid && (queue_of_stream(wq_stream, DUMP_QUEUE) == queue_t'(q));
        arriving_q[q] <= arriving_q[q] + LENGTH_W'(announced_q)
            - LENGTH_W'((arrived || lost) && (arriving_q[q] != '0));
      end
    end

    assign timed_out = timed_out_q[q] && (idle_q[q] != '0) && (arriving_q[q] == '0) && !announced_q;

    a_arrival_announced :
    assert property (@(posedge clk) disable iff (!rst_n)
        arrived && (queue_t'(q) != DUMP_QUEUE) |-> (arriving_q[q] != '0) || announced_q);
    a_loss_announced :
    assert property (@(posedge clk) disable iff (!rst_n)
        lost && (queue_t'(q) != DUMP_QUEUE) |-> (arriving_q[q] != '0) || announced_q);

    // A flush is kept until the queue holds no slot, because it can come as a one-cycle pulse and
    // a close serves one queue per cycle.
    assign flush_hit = flush_req && flush_stream[stream_of_queue(queue_t'(q), DUMP_QUEUE)];
    assign flushed = flush_hit || flush_pending_q[q];
    assign drained = (length[q] == '0) && !inflight_q[q] && !(open_q[q] && (open_count_q[q] != '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_pending_q[q] <= 1'b0;
      end else begin
        flush_pending_q[q] <= flush_hit || (flush_pending_q[q] && !drained);
      end
    end

    // A dump grants every close at once, so a partial stripe in a dump closes only when no
    // admitted write and no unit of a failed program is still on its way to the queue. Closed
    // earlier, each late unit would open a padded stripe of its own that the buffered count
    // never charged.
    logic expecting;
    logic close_held;

    assign expecting = (arriving_q[q] != '0) || announced_q
        || (returning && (returning_queue == queue_t'(q)));

    // Every stripe of a host or the dump stream closes only after ppl_nrg has taken it out of
    // the buffered count, and takes no slot from its request until it closes.
    assign close_held = (close_req_q && (close_queue_q == queue_t'(q))) || close_granted_q[q];
    assign close_wanted[q] = open_q[q] && !inflight_q[q] && !close_held && ((open_count_q[q] == FULL)
        || ((open_count_q[q] != '0) && (length[q] == '0) && (flushed || dump_mode || timed_out)
        && !(dump_mode && expecting)));

    assign eligible[q] = ready && serve && (length[q] != '0) && !head_pending[q] && !inflight_q[q]
        && !(requeue_valid && (requeue_queue == queue_t'(q))) && !close_held
        && (open_q[q] ? (open_count_q[q] < FULL) : alloc_available);
    assign closable[q] = close_granted_q[q];
  end

  // close requests, one at a time
  logic [QUEUE_INDEX_W-1:0] close_pick_index;
  logic close_take;

  ppl_rr_arb #(
      .N(QUEUES)
  ) u_close_request_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(close_wanted & {QUEUES{!close_req_q}}),
      .accept(!close_req_q && (close_wanted != '0)),
      .grant(),
      .grant_index(close_pick_index)
  );

  assign close_take = close_req_q && close_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_req_q   <= 1'b0;
      close_queue_q <= '0;
      close_live_q  <= '0;
    end else if (close_req_q) begin
      if (close_take) begin
        close_req_q <= 1'b0;
      end
    end else if (close_wanted != '0) begin
      close_req_q   <= 1'b1;
      close_queue_q <= queue_t'(close_pick_index);
      close_live_q  <= open_count_q[close_pick_index];
    end
  end

  assign close_req_valid  = close_req_q;
  assign close_req_stream = stream_of_queue(close_queue_q, DUMP_QUEUE);
  assign close_req_live   = close_live_q;

  // a gc group still closes in a dump, and is then let go instead of placed
  assign closable[QUEUES] = gc_open_q && gc_full_q;

  ppl_rr_arb #(
      .N(QUEUES)
  ) u_pop_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible),
      .accept(pop_valid),
      .grant(pop_grant),
      .grant_index(pop_index)
  );

  ppl_rr_arb #(
      .N(CLOSERS)
  ) u_close_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(closable),
      .accept(close),
      .grant(close_grant),
      .grant_index(close_index)
  );

  assign pop_valid = (eligible != '0) && pop_ready;
  assign pop_queue = queue_t'(pop_index);
  assign host_allocate = pop_valid && ((pop_grant & ~open_q) != '0);

  // a re-placed stripe goes ahead of a closing one
  assign close = (closable != '0) && close_space && !replace_valid;
  assign replace_ready = close_space;

  // unit writes
  stripe_t done_stripe;
  logic [UNIT_W-1:0] done_index;
  logic host_unit;

  always_comb begin
    done_stripe = '0;
    done_index  = '0;
    for (int q = 0; q < QUEUES; q++) begin
      if (pop_done_queue == queue_t'(q)) begin
        done_stripe = open_stripe_q[q];
        done_index  = open_count_q[q][UNIT_W-1:0];
      end
    end
  end

  assign host_unit = pop_done_valid && pop_done_live;

  for (genvar q = 0; q < QUEUES; q++) begin : g_open
    logic pop_here;
    logic done_here;
    logic added;
    logic close_here;

    assign pop_here = pop_valid && pop_grant[q];
    assign done_here = pop_done_valid && (pop_done_queue == queue_t'(q));
    assign added = done_here && pop_done_live;
    assign close_here = close && close_grant[q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        open_q[q] <= 1'b0;
        open_stripe_q[q] <= '0;
        open_count_q[q] <= '0;
        inflight_q[q] <= 1'b0;
        idle_q[q] <= '0;
        close_granted_q[q] <= 1'b0;
      end else begin
        if (pop_here && !open_q[q]) begin
          open_q[q] <= 1'b1;
          open_stripe_q[q] <= alloc_stripe;
          open_count_q[q] <= '0;
        end else if (close_here) begin
          open_q[q] <= 1'b0;
          open_count_q[q] <= '0;
        end else if (added) begin
          open_count_q[q] <= open_count_q[q] + 1'b1;
        end

        if (pop_here) begin
          inflight_q[q] <= 1'b1;
        end else if (done_here) begin
          inflight_q[q] <= 1'b0;
        end

        if (close_here) begin
          close_granted_q[q] <= 1'b0;
        end else if (close_take && (close_queue_q == queue_t'(q))) begin
          close_granted_q[q] <= 1'b1;
        end

        if (!open_q[q] || (open_count_q[q] == '0) || added || close_here) begin
          idle_q[q] <= '0;
        end else if (idle_q[q] != '1) begin
          idle_q[q] <= idle_q[q] + 1'b1;
        end
      end
    end

    a_close_not_popping :
    assert property (@(posedge clk) disable iff (!rst_n) close_here |-> !pop_here && !done_here);
    a_done_after_pop :
    assert property (@(posedge clk) disable iff (!rst_n) done_here |-> inflight_q[q]);
  end

  // gc groups, one stripe each
  logic gc_queued;
  gc_unit_t gc_in;
  gc_unit_t gc_head;
  logic gc_take;
  logic gc_room;

  assign gc_in.gc_slot = gcu_gc_slot;
  assign gc_in.last = gcu_last;
  assign gcu_ready = ready && gc_room;

  // two groups of gc units wait here, and ppl_gc holds the rest behind its ready
  ppl_fifo #(
      .DEPTH  (2 * UNITS_PER_PAGE),
      .data_t (gc_unit_t),
      .USE_RAM(1'b0)
  ) u_gc_units (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gcu_valid && ready),
      .in_ready(gc_room),
      .in_data(gc_in),
      .out_valid(gc_queued),
      .out_ready(gc_take),
      .out_data(gc_head),
      .count()
  );

  // GC units take the unit write port only in a cycle with no popped slot. A popped slot holds the
  // port even when it turns out superseded, because its late drop decision must not select the
  // address that drives the lane mask of every unit macro.
  assign gc_take = gc_queued && !gc_full_q && !pop_done_valid
      && (gc_open_q || (alloc_available && !host_allocate));
  assign gc_allocate = gc_take && !gc_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gc_open_q   <= 1'b0;
      gc_full_q   <= 1'b0;
      gc_stripe_q <= '0;
      gc_count_q  <= '0;
    end else begin
      if (close && close_grant[QUEUES]) begin
        gc_open_q  <= 1'b0;
        gc_full_q  <= 1'b0;
        gc_count_q <= '0;
      end else if (gc_take) begin
        gc_open_q  <= 1'b1;
        gc_full_q  <= gc_head.last;
        gc_count_q <= (gc_open_q ? gc_count_q : '0) + 1'b1;
        if (!gc_open_q) begin
          gc_stripe_q <= alloc_stripe;
        end
      end
    end
  end

  always_comb begin
    if (pop_done_valid) begin
      unit_wr_valid = host_unit;
      unit_wr_addr  = {done_stripe, done_index};
      unit_wr_slot  = pop_done_slot;
    end else begin
      unit_wr_valid = gc_take;
      unit_wr_addr = {
        gc_open_q ? gc_stripe_q : alloc_stripe, gc_open_q ? gc_count_q[UNIT_W-1:0] : UNIT_W'(0)
      };
      unit_wr_slot = slot_t'(gc_head.gc_slot);
    end
  end

  // placement
  stripe_job_t closed_job;
  stripe_job_t waiting_job;
  stripe_job_t requested_job;
  stripe_job_t placed_job;
  stripe_job_t request_job;
  logic waiting_valid;
  logic requested_valid;
  logic [PLACE_COUNT_W-1:0] requested_count;
  logic [PLACE_COUNT_W-1:0] placed_count;
  logic place_credit;
  logic place_handshake;
  logic placed_ready;
  logic placed_valid;
  stripe_job_t placed_head;
  logic held_q;
  stream_t held_stream_q;
  logic wait_drop;
  logic emit_drop;
  logic wait_drop_take;
  logic emit_drop_take;

  always_comb begin
    closed_job = '0;
    if (close_grant[QUEUES]) begin
      closed_job.stripe = gc_stripe_q;
      closed_job.origin = DUMP_QUEUE + 1'b1;
      closed_job.stream = STREAM_GC;
      closed_job.count  = gc_count_q;
    end else begin
      closed_job.origin = queue_t'(close_index);
      closed_job.stream = stream_of_queue(queue_t'(close_index), DUMP_QUEUE);
      for (int q = 0; q < QUEUES; q++) begin
        if (close_grant[q]) begin
          closed_job.stripe = open_stripe_q[q];
          closed_job.count  = open_count_q[q];
        end
      end
    end
  end

  ppl_fifo #(
      .DEPTH (PLACE_DEPTH),
      .data_t(stripe_job_t)
  ) u_closed (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(close || replace_valid),
      .in_ready(close_space),
      .in_data(replace_valid ? replace_job : closed_job),
      .out_valid(waiting_valid),
      .out_ready(place_handshake || wait_drop_take),
      .out_data(waiting_job),
      .count()
  );

  // No gc stripe is handed to the scheduler in a dump. One that waits for placement is let go at
  // once, unless its request is already held out, and one already placed is let go at the emit.
  assign wait_drop = waiting_valid && dump_mode && (waiting_job.stream == STREAM_GC) && !held_q;
  assign emit_drop = placed_valid && dump_mode && (placed_head.stream == STREAM_GC);
  assign emit_drop_take = emit_drop && drop_ready;
  assign wait_drop_take = wait_drop && !emit_drop && drop_ready;
  assign drop_valid = emit_drop || wait_drop;
  assign drop_job = emit_drop ? placed_head : waiting_job;
  assign drop_placed = emit_drop;

  // responses return in request order, and the emit queue keeps room for every one in flight
  assign place_credit = 32'(requested_count) + 32'(placed_count) < PLACE_DEPTH;
  assign place_req_valid = waiting_valid && place_credit && !wait_drop;
  assign place_handshake = place_req_valid && place_req_ready;

  always_comb begin
    request_job = waiting_job;
    if (held_q) begin
      request_job.stream = held_stream_q;
    end else if (dump_mode && (waiting_job.stream != STREAM_GC)) begin
      request_job.stream = STREAM_DUMP;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_stream_q <= '0;
    end else begin
      held_q <= place_req_valid && !place_req_ready;
      held_stream_q <= request_job.stream;
    end
  end

  always_comb begin
    place_req = '0;
    place_req.stream = request_job.stream;
  end

  ppl_fifo #(
      .DEPTH (PLACE_DEPTH),
      .data_t(stripe_job_t)
  ) u_requested (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(place_handshake),
      .in_ready(),
      .in_data(request_job),
      .out_valid(requested_valid),
      .out_ready(place_rsp_valid),
      .out_data(requested_job),
      .count(requested_count)
  );

  always_comb begin
    placed_job = requested_job;
    placed_job.sb = place_rsp.sb;
    placed_job.page = place_rsp.page;
    placed_job.die = place_rsp.die;
    placed_job.slc = place_rsp.slc;
  end

  ppl_fifo #(
      .DEPTH (PLACE_DEPTH),
      .data_t(stripe_job_t)
  ) u_placed (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(place_rsp_valid),
      .in_ready(placed_ready),
      .in_data(placed_job),
      .out_valid(placed_valid),
      .out_ready((emit_valid && emit_ready) || emit_drop_take),
      .out_data(placed_head),
      .count(placed_count)
  );

  assign emit_valid = placed_valid && !emit_drop;
  assign emit_job   = placed_head;

  logic pend_add_valid_q;
  logic [SB_W-1:0] pend_add_sb_q;
  unit_count_t pend_add_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_add_valid_q <= 1'b0;
      pend_add_sb_q <= '0;
      pend_add_count_q <= '0;
    end else begin
      pend_add_valid_q <= place_rsp_valid;
      if (place_rsp_valid) begin
        pend_add_sb_q <= place_rsp.sb;
        pend_add_count_q <= requested_job.count;
      end
    end
  end

  assign pend_add_valid = pend_add_valid_q;
  assign pend_add_sb = pend_add_sb_q;
  assign pend_add_count = pend_add_count_q;

  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) place_rsp_valid |-> requested_valid);
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) place_rsp_valid |-> placed_ready);
  a_place_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_req_valid && !place_req_ready |=> place_req_valid && $stable(
      place_req
  ));
  a_gc_group_fits :
  assert property (@(posedge clk) disable iff (!rst_n) gc_take && gc_open_q |-> gc_count_q < FULL);
  a_gc_group_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_take && gc_open_q && (gc_count_q == FULL - 1'b1) |-> gc_head.last);
  a_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> free_ready);
  a_close_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_req_valid && !close_gnt |=> close_req_valid && $stable(
      {close_req_stream, close_req_live}
  ));
  a_close_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_req_valid |-> (close_req_live != '0) && (close_req_live <= FULL));
  a_close_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      close && !close_grant[QUEUES] |-> (close_grant[QUEUES-1:0] & ~close_granted_q) == '0);
  a_drop_in_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> dump_mode && (drop_job.stream == STREAM_GC));
  a_no_gc_emit_in_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_valid && dump_mode |-> emit_job.stream != STREAM_GC);
  a_replace_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      replace_valid && !replace_ready |=> replace_valid && $stable(
      replace_job
  ));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        pop_ready,
        pop_done_valid,
        gcu_valid,
        free_valid,
        replace_valid,
        place_req_ready,
        place_rsp_valid,
        emit_ready
      }
  ));

endmodule
