module ppl_blk_release
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD
) (
    input logic clk,
    input logic rst_n,
    input logic empty_valid,
    input release_t empty,
    input logic close_valid,
    output logic close_ready,
    input release_t close_rec,
    input ppl_pkg::seq_t durable_seq,
    input logic durable_valid,
    input ppl_pkg::seq_t cur_seq,
    input rd_count_t rd_lookup_count,
    input rd_count_t rd_queued_count,
    input logic hold_valid,
    input sb_t hold_sb,
    input logic relocating,
    output logic release_op_valid,
    input logic release_op_ready,
    output table_op_t release_op,
    input logic table_rsp_valid,
    // the response is shared by every requester, and the releaser reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input table_rsp_t table_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic free_op_valid,
    input logic free_op_ready,
    output table_op_t free_op,
    output logic free_valid,
    output sb_t free_sb
);

  localparam int unsigned QUEUE_DEPTH = Cfg.superblocks;
  localparam bit QUEUE_IN_RAM = QUEUE_DEPTH > 64;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DRAIN_DEPTH = 4;
  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_DEPTH + 1);
  localparam int unsigned FLIGHT_W = 2;

  typedef struct packed {
    sb_t sb;
    rd_count_t lookups;
  } drain_t;

  // A victim that empties while relocations from it are outstanding takes its release sequence
  // only when the last of them has retired, so that no remap can land once it is reused.
  logic defer_take;
  logic empty_queued;
  logic deferred_push;
  logic deferred_q;
  sb_t deferred_sb_q;
  vcount_t deferred_base_q;
  release_t deferred_rec;

  assign defer_take = empty_valid && relocating && hold_valid && (empty.sb == hold_sb);
  assign empty_queued = empty_valid && !defer_take;
  assign deferred_push = deferred_q && !relocating && !empty_queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deferred_q <= 1'b0;
      deferred_sb_q <= '0;
      deferred_base_q <= '0;
    end else begin
      if (defer_take) begin
        deferred_q <= 1'b1;
        deferred_sb_q <= empty.sb;
        deferred_base_q <= empty.base;
      end else if (deferred_push) begin
        deferred_q <= 1'b0;
      end
    end
  end

  assign deferred_rec.sb   = deferred_sb_q;
  assign deferred_rec.seq  = cur_seq;
  assign deferred_rec.base = deferred_base_q;

  // release queue, in the order the superblocks emptied
  logic queue_in_valid;
  logic queue_in_ready;
  release_t queue_in;
  logic queue_out_valid;
  logic queue_pop;
  release_t queue_head;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  assign queue_in_valid = empty_queued || deferred_push || close_valid;
  assign close_ready = !empty_queued && !deferred_push && queue_in_ready;

  always_comb begin
    if (empty_queued) begin
      queue_in = empty;
    end else if (deferred_push) begin
      queue_in = deferred_rec;
    end else begin
      queue_in = close_rec;
    end
  end

  ppl_fifo #(
      .DEPTH  (QUEUE_DEPTH),
      .data_t (release_t),
      .USE_RAM(QUEUE_IN_RAM)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_in_valid),
      .in_ready(queue_in_ready),
      .in_data(queue_in),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data(queue_head),
      .count(queue_count)
  );

  // the sequence compare is registered and is void for one cycle after a pop
  logic head_durable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_durable_q <= 1'b0;
    end else begin
      head_durable_q <= queue_out_valid && !queue_pop && durable_valid && (durable_seq >= queue_head.seq);
    end
  end

  // read drain guard
  logic drain_in_valid;
  logic drain_in_ready;
  drain_t drain_in;
  logic drain_out_valid;
  logic drain_pop;
  drain_t drain_head;
  logic [DRAIN_COUNT_W-1:0] drain_count;
  rd_count_t drain_gap;
  logic head_held;
  logic release_rsp;
  logic [FLIGHT_W-1:0] flight_q;
  logic drain_room;
  logic release_wait_q;

  // The victim of a pass keeps its place at the head until the pass ends, so that a retire
  // reaches the table before the release does. A request already made stays up.
  assign head_held = hold_valid && (queue_head.sb == hold_sb);
  assign drain_room = 32'(drain_count) + 32'(flight_q) < DRAIN_DEPTH;
  assign release_op_valid = release_wait_q || (head_durable_q && queue_out_valid && !head_held && drain_room);
  assign queue_pop = release_op_valid && release_op_ready;

  always_comb begin
    release_op = '0;
    release_op.kind = TOP_RELEASE;
    release_op.sb = queue_head.sb;
    release_op.seq = queue_head.seq;
    release_op.base = queue_head.base;
  end

  // the drain entry is made from the response, which tells whether the superblock was retired
  assign release_rsp = table_rsp_valid && table_rsp.src == TSRC_RELEASE;
  assign drain_in_valid = release_rsp && table_rsp.entry.state != ppl_pkg::SBS_RETIRED;
  assign drain_in.sb = table_rsp.sb;
  assign drain_in.lookups = rd_lookup_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
      release_wait_q <= 1'b0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(queue_pop) - FLIGHT_W'(release_rsp);
      release_wait_q <= release_op_valid && !release_op_ready;
    end
  end

  ppl_fifo #(
      .DEPTH  (DRAIN_DEPTH),
      .data_t (drain_t),
      .USE_RAM(1'b0)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(drain_in_valid),
      .in_ready(drain_in_ready),
      .in_data(drain_in),
      .out_valid(drain_out_valid),
      .out_ready(drain_pop),
      .out_data(drain_head),
      .count(drain_count)
  );

  // every read that looked up a ppa before the release has been queued to its die
  assign drain_gap = rd_queued_count - drain_head.lookups;

  // the drain compare is registered and is void for one cycle after a pop
  logic drain_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_passed_q <= 1'b0;
    end else begin
      drain_passed_q <= drain_out_valid && !drain_pop && !drain_gap[RD_COUNT_W-1];
    end
  end

  // the free pool holds every superblock at once, so it always takes the push
  assign free_op_valid = drain_out_valid && drain_passed_q;
  assign drain_pop = free_op_valid && free_op_ready;
  assign free_valid = drain_pop;
  assign free_sb = drain_head.sb;

  always_comb begin
    free_op = '0;
    free_op.kind = TOP_STATE;
    free_op.sb = drain_head.sb;
    free_op.state = ppl_pkg::SBS_FREE;
  end

  logic release_waiting;
  logic free_waiting;

  assign release_waiting = release_op_valid && !release_op_ready;
  assign free_waiting = free_op_valid && !free_op_ready;

  a_empty_taken :
  assert property (@(posedge clk) disable iff (!rst_n) empty_queued || deferred_push |-> queue_in_ready);
  a_one_deferred :
  assert property (@(posedge clk) disable iff (!rst_n) defer_take |-> !deferred_q);
  a_victim_queued_unrelocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_in_valid && queue_in_ready && hold_valid && (queue_in.sb == hold_sb) |-> !relocating);
  a_victim_released_unrelocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop && hold_valid && (queue_head.sb == hold_sb) |-> !relocating);
  a_release_durable :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> durable_valid && durable_seq >= queue_head.seq);
  a_release_op_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_waiting |=> release_op_valid && $stable(
      release_op
  ));
  a_free_op_held :
  assert property (@(posedge clk) disable iff (!rst_n) free_waiting |=> free_op_valid && $stable(
      free_op
  ));
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH));
  a_drain_taken :
  assert property (@(posedge clk) disable iff (!rst_n) drain_in_valid |-> drain_in_ready);
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q <= FLIGHT_W'(2));
  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n) release_op_valid |-> queue_out_valid && drain_room);
  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drain_count <= DRAIN_COUNT_W'(DRAIN_DEPTH));
  a_durable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(durable_valid));

endmodule
