module ppl_nrg_events
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [COST_W-1:0] cost_tlc_prog,
    input logic [COST_W-1:0] cost_slc_prog,
    input logic [COST_W-1:0] cost_read,
    input logic [COST_W-1:0] cost_erase,
    input logic [COST_W-1:0] cost_log_page,

    input logic stripe_valid,
    input logic [ppl_pkg::STREAM_W-1:0] stripe_stream,
    input logic [LIVE_W-1:0] stripe_live,
    input logic drop_valid,
    input logic [ppl_pkg::STREAM_W-1:0] drop_stream,
    input logic return_valid,
    input logic [ppl_pkg::STREAM_W-1:0] return_stream,
    input logic [LIVE_W-1:0] return_count,
    input logic [FLASH_LANES-1:0] issue_valid,
    input logic [FLASH_LANES-1:0][CLASS_W-1:0] issue_class,
    input logic [FLASH_LANES-1:0] done_valid,
    input logic [FLASH_LANES-1:0][CLASS_W-1:0] done_class,
    input logic rec_valid,
    input logic page_valid,
    input logic [PAGE_RECORDS_W-1:0] page_records,
    input logic [DROP_SOURCES-1:0] rec_drop_valid,
    input logic [DROP_SOURCES-1:0][DROP_COUNT_W-1:0] rec_drop_count,
    input logic read_skip_valid,
    input logic gc_drop_valid,
    input logic withdraw_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input nrg_step_t withdraw_step,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic applied_valid,
    output acc_t applied_linear,
    output logic [COST_CLASSES-1:0][3:0] applied_class_add,
    output logic [COST_CLASSES-1:0][3:0] applied_class_remove,
    output logic applied_record_add,
    output logic [ROOM_W-1:0] applied_record_remainder,
    output logic [PAGE_QUOTIENT_W-1:0] applied_record_pages,
    output logic [STREAMS-1:0][LIVE_W:0] applied_buffer_remove,
    output logic [STREAMS-1:0][LIVE_W-1:0] applied_buffer_add,
    output logic applied_closed_remove,
    output logic return_pending
);

  localparam int unsigned LANE_COUNT_W = 4;
  localparam int unsigned CLASS_PRODUCT_W = COST_W + LANE_COUNT_W + 2;
  localparam int unsigned SCALED_W = DEC_W + 19;

  typedef struct packed {
    logic stripe_valid;
    logic drop_valid;
    logic [ppl_pkg::STREAM_W-1:0] drop_stream;
    logic return_valid;
    logic [ppl_pkg::STREAM_W-1:0] return_stream;
    logic [LIVE_W-1:0] return_count;
    logic withdraw_valid;
    logic [ppl_pkg::STREAM_W-1:0] withdraw_stream;
  } buffer_event_t;

  // capture
  buffer_event_t buffer1_q;
  logic [FLASH_LANES-1:0] issue1_q;
  logic [FLASH_LANES-1:0][CLASS_W-1:0] issue_class1_q;
  logic [FLASH_LANES-1:0] done1_q;
  logic [FLASH_LANES-1:0][CLASS_W-1:0] done_class1_q;
  logic rec1_q;
  logic [PAGE_RECORDS_W-1:0] page_records1_q;
  logic [DROP_SOURCES-1:0][DROP_COUNT_W-1:0] rec_drop1_q;
  logic read_skip1_q;
  logic gc_drop1_q;
  logic withdraw_class1_q;
  logic [CLASS_W-1:0] withdraw_cost_class1_q;
  logic [AMOUNT_W-1:0] withdraw_records1_q;
  logic any1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer1_q <= '0;
      issue1_q <= '0;
      issue_class1_q <= '0;
      done1_q <= '0;
      done_class1_q <= '0;
      rec1_q <= 1'b0;
      page_records1_q <= '0;
      rec_drop1_q <= '0;
      read_skip1_q <= 1'b0;
      gc_drop1_q <= 1'b0;
      withdraw_class1_q <= 1'b0;
      withdraw_cost_class1_q <= '0;
      withdraw_records1_q <= '0;
      any1_q <= 1'b0;
    end else begin
      buffer1_q.stripe_valid <= stripe_valid;
      buffer1_q.drop_valid <= drop_valid;
      buffer1_q.drop_stream <= drop_stream;
      buffer1_q.return_valid <= return_valid;
      buffer1_q.return_stream <= return_stream;
      buffer1_q.return_count <= return_valid ? return_count : '0;
      buffer1_q.withdraw_valid <= withdraw_valid && withdraw_step.buffered;
      buffer1_q.withdraw_stream <= withdraw_step.stream;
      issue1_q <= issue_valid;
      issue_class1_q <= issue_class;
      done1_q <= done_valid;
      done_class1_q <= done_class;
      rec1_q <= rec_valid;
      page_records1_q <= page_valid ? page_records : '0;
      for (int s = 0; s < DROP_SOURCES; s++) begin
        rec_drop1_q[s] <= rec_drop_valid[s] ? rec_drop_count[s] : '0;
      end
      read_skip1_q <= read_skip_valid;
      gc_drop1_q <= gc_drop_valid;
      withdraw_class1_q <= withdraw_valid && withdraw_step.counted;
      withdraw_cost_class1_q <= withdraw_step.cost_class;
      withdraw_records1_q <= withdraw_valid ? withdraw_step.records : '0;
      any1_q <= stripe_valid || drop_valid || return_valid || (issue_valid != '0)
          || (done_valid != '0) || rec_valid || page_valid || (rec_drop_valid != '0)
          || read_skip_valid || gc_drop_valid || withdraw_valid;
    end
  end

  if (PAGE_QUOTIENT_W <= 3) begin : g_quotient_check
    $error("ppl_nrg_events splits the page count after its third bit");
  end

  // counts per cost class, and the records leaving
  logic [COST_CLASSES-1:0][LANE_COUNT_W-1:0] class_add;
  logic [COST_CLASSES-1:0][LANE_COUNT_W-1:0] class_remove;
  logic [DEC_W-1:0] record_remove;
  logic [COST_CLASSES-1:0][LANE_COUNT_W-1:0] class_add2_q;
  logic [COST_CLASSES-1:0][LANE_COUNT_W-1:0] class_remove2_q;
  logic [DEC_W-1:0] record_remove2_q;
  logic rec2_q;
  buffer_event_t buffer2_q;
  logic any2_q;

  always_comb begin
    for (int k = 0; k < COST_CLASSES; k++) begin
      class_add[k] = '0;
      class_remove[k] = '0;
      for (int lane = 0; lane < FLASH_LANES; lane++) begin
        class_add[k] = class_add[k]
            + LANE_COUNT_W'(issue1_q[lane] && issue_class1_q[lane] == CLASS_W'(k));
        class_remove[k] = class_remove[k]
            + LANE_COUNT_W'(done1_q[lane] && done_class1_q[lane] == CLASS_W'(k));
      end
    end
    class_remove[NCOST_READ] = class_remove[NCOST_READ] + LANE_COUNT_W'(read_skip1_q);
    // an admitted GC program let go in a dump never reaches the scheduler
    class_remove[NCOST_TLC_PROG] = class_remove[NCOST_TLC_PROG] + LANE_COUNT_W'(gc_drop1_q);
    for (int k = 0; k < COST_CLASSES; k++) begin
      class_remove[k] = class_remove[k]
          + LANE_COUNT_W'(withdraw_class1_q && withdraw_cost_class1_q == CLASS_W'(k));
    end
  end

  always_comb begin
    record_remove = DEC_W'(page_records1_q) + DEC_W'(buffer1_q.drop_valid) + DEC_W'(withdraw_records1_q);
    for (int s = 0; s < DROP_SOURCES; s++) begin
      record_remove = record_remove + DEC_W'(rec_drop1_q[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_add2_q <= '0;
      class_remove2_q <= '0;
      record_remove2_q <= '0;
      rec2_q <= 1'b0;
      buffer2_q <= '0;
      any2_q <= 1'b0;
    end else begin
      class_add2_q <= class_add;
      class_remove2_q <= class_remove;
      record_remove2_q <= record_remove;
      rec2_q <= rec1_q;
      buffer2_q <= buffer1_q;
      any2_q <= any1_q;
    end
  end

  // cost of each class, and whole log pages leaving
  logic [COST_CLASSES-1:0][COST_W-1:0] class_cost;
  logic [COST_CLASSES-1:0][CLASS_PRODUCT_W-1:0] class_product3_q;
  logic [SCALED_W-1:0] record_scaled;
  logic [PAGE_QUOTIENT_W-1:0] record_pages3_q;
  logic [DEC_W-1:0] record_remove3_q;
  logic [COST_CLASSES-1:0][LANE_COUNT_W-1:0] class_add3_q;
  logic [COST_CLASSES-1:0][LANE_COUNT_W-1:0] class_remove3_q;
  logic rec3_q;
  buffer_event_t buffer3_q;
  logic any3_q;

  assign class_cost[NCOST_TLC_PROG] = cost_tlc_prog;
  assign class_cost[NCOST_SLC_PROG] = cost_slc_prog;
  assign class_cost[NCOST_READ] = cost_read;
  assign class_cost[NCOST_ERASE] = cost_erase;
  assign class_cost[NCOST_LOG_PAGE] = cost_log_page;


  // each class count times its cost, as the added less the removed product
  localparam int unsigned COUNT_PRODUCT_W = COST_W + LANE_COUNT_W;

  logic [COST_CLASSES-1:0][CLASS_PRODUCT_W-1:0] class_product;

  for (genvar k = 0; k < COST_CLASSES; k++) begin : g_class_product
    logic [COUNT_PRODUCT_W-1:0] added;
    logic [COUNT_PRODUCT_W-1:0] removed;

    ppl_nrg_multiply #(
        .A_W(COST_W),
        .B_W(LANE_COUNT_W)
    ) u_added (
        .a(class_cost[k]),
        .b(class_add2_q[k]),
        .product(added)
    );

    ppl_nrg_multiply #(
        .A_W(COST_W),
        .B_W(LANE_COUNT_W)
    ) u_removed (
        .a(class_cost[k]),
        .b(class_remove2_q[k]),
        .product(removed)
    );

    ppl_nrg_fast_add #(
        .W(CLASS_PRODUCT_W)
    ) u_difference (
        .a(CLASS_PRODUCT_W'(added)),
        .b(~CLASS_PRODUCT_W'(removed)),
        .carry_in(1'b1),
        .sum(class_product[k])
    );
  end

  ppl_nrg_fast_sum #(
      .W(SCALED_W),
      .N(3)
  ) u_record_scaled (
      .term({
        SCALED_W'(record_remove2_q) << 18,
        SCALED_W'(record_remove2_q) << 8,
        SCALED_W'(record_remove2_q)
      }),
      .sum(record_scaled)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_product3_q <= '0;
      record_pages3_q <= '0;
      record_remove3_q <= '0;
      class_add3_q <= '0;
      class_remove3_q <= '0;
      rec3_q <= 1'b0;
      buffer3_q <= '0;
      any3_q <= 1'b0;
    end else begin
      for (int k = 0; k < COST_CLASSES; k++) begin
        class_product3_q[k] <= class_product[k];
      end
      record_pages3_q <= PAGE_QUOTIENT_W'(record_scaled >> RECIPROCAL_SHIFT);
      record_remove3_q <= record_remove2_q;
      class_add3_q <= class_add2_q;
      class_remove3_q <= class_remove2_q;
      rec3_q <= rec2_q;
      buffer3_q <= buffer2_q;
      any3_q <= any2_q;
    end
  end

  // sum over the classes, remainder of the records, and the pages they free
  acc_t class_sum;
  acc_t class_sum4_q;
  acc_t page_cost_low4_q;
  acc_t page_cost_high4_q;
  logic [ROOM_W-1:0] record_remainder4_q;
  logic [PAGE_QUOTIENT_W-1:0] record_pages4_q;
  logic [COST_CLASSES-1:0][LANE_COUNT_W-1:0] class_add4_q;
  logic [COST_CLASSES-1:0][LANE_COUNT_W-1:0] class_remove4_q;
  logic rec4_q;
  buffer_event_t buffer4_q;
  logic any4_q;

  logic [COST_CLASSES-1:0][ACC_W-1:0] class_terms;
  logic [PAGE_QUOTIENT_W-4:0] pages_high;
  acc_t page_cost_low;
  acc_t page_cost_high;

  for (genvar k = 0; k < COST_CLASSES; k++) begin : g_class_term
    assign class_terms[k] = ACC_W'($signed(class_product3_q[k]));
  end

  ppl_nrg_fast_sum #(
      .W(ACC_W),
      .N(COST_CLASSES)
  ) u_class_sum (
      .term(class_terms),
      .sum (class_sum)
  );

  // the page count is multiplied in two parts of three bits, which stage 5 adds
  assign pages_high = record_pages3_q[PAGE_QUOTIENT_W-1:3];

  ppl_nrg_multiply #(
      .A_W(COST_W),
      .B_W(3)
  ) u_page_cost_low (
      .a(cost_log_page),
      .b(record_pages3_q[2:0]),
      .product(page_cost_low[COST_W+2:0])
  );

  ppl_nrg_multiply #(
      .A_W(COST_W),
      .B_W(PAGE_QUOTIENT_W - 3)
  ) u_page_cost_high (
      .a(cost_log_page),
      .b(pages_high),
      .product(page_cost_high[COST_W+PAGE_QUOTIENT_W-4:0])
  );

  assign page_cost_low[ACC_W-1:COST_W+3] = '0;
  assign page_cost_high[ACC_W-1:COST_W+PAGE_QUOTIENT_W-3] = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_sum4_q <= '0;
      page_cost_low4_q <= '0;
      page_cost_high4_q <= '0;
      record_remainder4_q <= '0;
      record_pages4_q <= '0;
      class_add4_q <= '0;
      class_remove4_q <= '0;
      rec4_q <= 1'b0;
      buffer4_q <= '0;
      any4_q <= 1'b0;
    end else begin
      class_sum4_q <= class_sum;
      page_cost_low4_q <= page_cost_low;
      page_cost_high4_q <= page_cost_high;
      record_remainder4_q <= ROOM_W'(record_remove3_q - DEC_W'(record_pages3_q) * DEC_W'(RECORDS_PER_PAGE));
      record_pages4_q <= record_pages3_q;
      class_add4_q <= class_add3_q;
      class_remove4_q <= class_remove3_q;
      rec4_q <= rec3_q;
      buffer4_q <= buffer3_q;
      any4_q <= any3_q;
    end
  end

  // class costs less the page costs, as class + ~low + ~(high << 3) + 2
  acc_t linear;

  ppl_nrg_fast_sum #(
      .W(ACC_W),
      .N(4)
  ) u_linear (
      .term({class_sum4_q, ~page_cost_low4_q, ~(page_cost_high4_q <<< 3), ACC_W'(2)}),
      .sum (linear)
  );

  // linear part of the change, and the per-stream counts
  acc_t linear5_q;
  logic [ROOM_W-1:0] record_remainder5_q;
  logic [PAGE_QUOTIENT_W-1:0] record_pages5_q;
  logic [COST_CLASSES-1:0][LANE_COUNT_W-1:0] class_add5_q;
  logic [COST_CLASSES-1:0][LANE_COUNT_W-1:0] class_remove5_q;
  logic rec5_q;
  logic [STREAMS-1:0][LIVE_W:0] buffer_remove5_q;
  logic [STREAMS-1:0][LIVE_W-1:0] buffer_add5_q;
  logic closed_remove5_q;
  logic return5_q;
  logic any5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linear5_q <= '0;
      record_remainder5_q <= '0;
      record_pages5_q <= '0;
      class_add5_q <= '0;
      class_remove5_q <= '0;
      rec5_q <= 1'b0;
      buffer_remove5_q <= '0;
      buffer_add5_q <= '0;
      closed_remove5_q <= 1'b0;
      return5_q <= 1'b0;
      any5_q <= 1'b0;
    end else begin
      linear5_q <= linear;
      record_remainder5_q <= record_remainder4_q;
      record_pages5_q <= record_pages4_q;
      class_add5_q <= class_add4_q;
      class_remove5_q <= class_remove4_q;
      rec5_q <= rec4_q;
      for (int s = 0; s < STREAMS; s++) begin
        buffer_remove5_q[s] <= (LIVE_W + 1)'(
            buffer4_q.drop_valid && buffer4_q.drop_stream == ppl_pkg::STREAM_W'(s))
            + (LIVE_W + 1)'(buffer4_q.withdraw_valid && buffer4_q.withdraw_stream == ppl_pkg::STREAM_W'(s));
        buffer_add5_q[s] <= (buffer4_q.return_valid && buffer4_q.return_stream == ppl_pkg::STREAM_W'(s))
            ? buffer4_q.return_count : '0;
      end
      closed_remove5_q <= buffer4_q.stripe_valid;
      return5_q <= buffer4_q.return_valid;
      any5_q <= any4_q;
    end
  end

  assign applied_valid = any5_q;
  assign applied_linear = linear5_q;
  assign applied_class_add = class_add5_q;
  assign applied_class_remove = class_remove5_q;
  assign applied_record_add = rec5_q;
  assign applied_record_remainder = record_remainder5_q;
  assign applied_record_pages = record_pages5_q;
  assign applied_buffer_remove = buffer_remove5_q;
  assign applied_buffer_add = buffer_add5_q;
  assign applied_closed_remove = closed_remove5_q;

  // units of a failed program on their way into the buffered counts
  assign return_pending = buffer1_q.return_valid || buffer2_q.return_valid
      || buffer3_q.return_valid || buffer4_q.return_valid || return5_q;

  a_remainder_in_page :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(record_remainder4_q) < RECORDS_PER_PAGE);
  a_pages_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(record_pages4_q) * RECORDS_PER_PAGE + 32'(record_remainder4_q) == 32'($past(
      record_remove3_q
  )));
  a_live_in_stripe :
  assert property (@(posedge clk) disable iff (!rst_n)
      stripe_valid |-> stripe_live <= LIVE_W'(UNITS_PER_STRIPE));
  a_stripe_not_gc :
  assert property (@(posedge clk) disable iff (!rst_n)
      stripe_valid |-> stripe_stream != ppl_pkg::STREAM_GC);
  a_return_in_stripe :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_valid |-> return_count <= LIVE_W'(UNITS_PER_STRIPE));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        stripe_valid,
        drop_valid,
        return_valid,
        issue_valid,
        done_valid,
        rec_valid,
        page_valid,
        rec_drop_valid,
        read_skip_valid,
        gc_drop_valid
      }
  ));

endmodule
