module ppl_wbuf_queues
  import ppl_pkg::*;
  import ppl_wbuf_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned QUEUES = Cfg.host_streams + 1,
    localparam int unsigned ADDR_W = $clog2(Cfg.slots),
    localparam int unsigned LENGTH_W = ADDR_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic   push_valid,
    input queue_t push_queue,
    input slot_t  push_slot,

    input  logic   requeue_valid,
    output logic   requeue_ready,
    input  queue_t requeue_queue,
    input  slot_t  requeue_slot,

    input  logic   pop_valid,
    input  queue_t pop_queue,
    output slot_t  pop_slot,

    output logic [QUEUES-1:0][LENGTH_W-1:0] length,
    output logic [QUEUES-1:0] head_pending
);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LENGTH_W-1:0] length_t;

  // slot numbers stay below the configured count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_t slot_addr(slot_t slot);
    return addr_t'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


  addr_t head_q[QUEUES];
  addr_t tail_q[QUEUES];
  length_t length_q[QUEUES];
  logic [QUEUES-1:0] head_pending_q;
  addr_t next_rd;

  // addressed queues
  addr_t pop_head;
  length_t pop_length;
  addr_t push_tail;
  length_t push_length;
  addr_t requeue_head;
  length_t requeue_length;
  logic requeue_pending;

  always_comb begin
    pop_head = '0;
    pop_length = '0;
    push_tail = '0;
    push_length = '0;
    requeue_head = '0;
    requeue_length = '0;
    requeue_pending = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      if (pop_queue == queue_t'(q)) begin
        pop_head   = head_q[q];
        pop_length = length_q[q];
      end
      if (push_queue == queue_t'(q)) begin
        push_tail   = tail_q[q];
        push_length = length_q[q];
      end
      if (requeue_queue == queue_t'(q)) begin
        requeue_head = head_q[q];
        requeue_length = length_q[q];
        requeue_pending = head_pending_q[q];
      end
    end
  end

  // link reads and writes
  logic  pop_link;
  logic  requeue;
  logic  link_wr;
  addr_t link_wr_addr;
  addr_t link_wr_data;

  assign pop_slot = slot_t'(pop_head);
  assign pop_link = pop_valid && (pop_length >= length_t'(2));

  // a head push waits for a tail push and for a pending head
  assign requeue_ready = !push_valid && !requeue_pending
      && !(pop_valid && (pop_queue == requeue_queue));
  assign requeue = requeue_valid && requeue_ready;

  // The address and data follow push_valid alone and not the requeue grant, which comes late
  // through the pop arbiter, because the address drives the lane mask of every link macro.
  always_comb begin
    if (push_valid) begin
      link_wr = push_length != '0;
      link_wr_addr = push_tail;
      link_wr_data = slot_addr(push_slot);
    end else begin
      link_wr = requeue && (requeue_length != '0);
      link_wr_addr = slot_addr(requeue_slot);
      link_wr_data = requeue_head;
    end
  end

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(addr_t)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(pop_link),
      .rd_addr(pop_head),
      .rd_data(next_rd),
      .wr_en(link_wr),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data)
  );

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    logic push_here;
    logic requeue_here;
    logic pop_here;

    assign push_here = push_valid && (push_queue == queue_t'(q));
    assign requeue_here = requeue && (requeue_queue == queue_t'(q));
    assign pop_here = pop_valid && (pop_queue == queue_t'(q));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        length_q[q] <= '0;
        head_pending_q[q] <= 1'b0;
      end else begin
        length_q[q] <= length_q[q] + length_t'(push_here) + length_t'(requeue_here)
            - length_t'(pop_here);
        head_pending_q[q] <= pop_here && (length_q[q] >= length_t'(2));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[q] <= '0;
        tail_q[q] <= '0;
      end else begin
        if (requeue_here) begin
          head_q[q] <= slot_addr(requeue_slot);
        end else if (head_pending_q[q]) begin
          head_q[q] <= next_rd;
        end else if (push_here && (length_q[q] <= length_t'(pop_here))) begin
          head_q[q] <= slot_addr(push_slot);
        end

        if (push_here) begin
          tail_q[q] <= slot_addr(push_slot);
        end else if (requeue_here && (length_q[q] == '0)) begin
          tail_q[q] <= slot_addr(requeue_slot);
        end
      end
    end

    assign length[q] = length_q[q];

    a_no_pop_empty :
    assert property (@(posedge clk) disable iff (!rst_n) pop_here |-> length_q[q] != '0);
    a_no_pop_pending :
    assert property (@(posedge clk) disable iff (!rst_n) pop_here |-> !head_pending_q[q]);
    a_length_bound :
    assert property (@(posedge clk) disable iff (!rst_n) length_q[q] <= length_t'(Cfg.slots));
  end

  assign head_pending = head_pending_q;

  a_queues_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!push_valid || (push_queue < queue_t'(QUEUES)))
      && (!requeue_valid || (requeue_queue < queue_t'(QUEUES)))
      && (!pop_valid || (pop_queue < queue_t'(QUEUES))));
  a_requeue_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      requeue_valid && !requeue_ready |=> requeue_valid && $stable(
      {requeue_queue, requeue_slot}
  ));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {push_valid, requeue_valid, pop_valid}
  ));

  // queue membership shadow
`ifndef SYNTHESIS
  logic [Cfg.slots-1:0] queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      if (pop_valid) begin
        queued_q[pop_head] <= 1'b0;
      end
      if (push_valid) begin
        queued_q[slot_addr(push_slot)] <= 1'b1;
      end
      if (requeue) begin
        queued_q[slot_addr(requeue_slot)] <= 1'b1;
      end
    end
  end

  a_push_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !queued_q[slot_addr(
      push_slot
  )]);
  a_requeue_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) requeue |-> !queued_q[slot_addr(
      requeue_slot
  )] && !(push_valid && (push_slot == requeue_slot)));
  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> queued_q[pop_head]);
`endif

endmodule
