module ppl_wbuf_fetch
  import ppl_pkg::*;
  import ppl_wbuf_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter int unsigned OWNERS = 3,
    localparam int unsigned STRIPES = stripe_count(Cfg.slots, Cfg.gc_slots, Cfg.host_streams),
    localparam int unsigned OWNER_W = (OWNERS > 1) ? $clog2(OWNERS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic unit_wr_valid,
    input logic [STRIPE_UNIT_W-1:0] unit_wr_addr,
    input slot_t unit_wr_slot,

    input logic gc_wr_valid,
    input logic [GC_SLOT_W-1:0] gc_wr_slot,
    input lpa_t gc_wr_lpa,

    input logic [OWNERS-1:0] req_valid,
    output logic [OWNERS-1:0] req_ready,
    input logic [OWNERS-1:0][STRIPE_UNIT_W-1:0] req_addr,
    input logic [OWNERS-1:0] req_gc,

    output logic [OWNERS-1:0] res_valid,
    input logic [OWNERS-1:0] res_ready,
    output unit_fetch_t [OWNERS-1:0] res_data,

    output logic  lpa_rd_valid,
    output slot_t lpa_rd_slot,
    input  lpa_t  lpa_rd_data
);

  localparam int unsigned RESULT_DEPTH = 4;
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned UNIT_WORDS = STRIPES * UNITS_PER_PAGE;
  localparam int unsigned GC_ADDR_W = $clog2(Cfg.gc_slots);

  typedef logic [$clog2(UNIT_WORDS)-1:0] unit_index_t;
  typedef logic [GC_ADDR_W-1:0] gc_addr_t;

  // gc slot numbers stay below the configured count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gc_addr_t gc_addr(slot_t slot);
    return gc_addr_t'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // credit per owner
  logic [OWNERS-1:0] allowed;
  logic [OWNERS-1:0] grant;
  logic [OWNER_W-1:0] grant_index;
  logic issue;
  logic [OWNERS-1:0][RESULT_COUNT_W-1:0] result_count;
  logic [OWNERS-1:0][RESULT_COUNT_W-1:0] inflight_q;
  logic [OWNERS-1:0] result_push;
  logic [OWNERS-1:0] result_room;

  for (genvar r = 0; r < OWNERS; r++) begin : g_credit
    assign allowed[r] = req_valid[r] && (32'(result_count[r]) + 32'(inflight_q[r]) < RESULT_DEPTH);
  end

  ppl_rr_arb #(
      .N(OWNERS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(allowed),
      .accept(issue),
      .grant(grant),
      .grant_index(grant_index)
  );

  assign issue = allowed != '0;
  assign req_ready = grant;

  logic [STRIPE_UNIT_W-1:0] granted_addr;
  logic granted_gc;

  always_comb begin
    granted_addr = '0;
    granted_gc   = 1'b0;
    for (int r = 0; r < OWNERS; r++) begin
      if (grant[r]) begin
        granted_addr = req_addr[r];
        granted_gc   = req_gc[r];
      end
    end
  end

  // unit slot, then its lpa
  slot_t unit_rd;
  lpa_t gc_lpa_rd;
  logic f1_valid_q;
  logic f1_gc_q;
  logic [OWNER_W-1:0] f1_owner_q;
  logic f2_valid_q;
  logic f2_gc_q;
  logic [OWNER_W-1:0] f2_owner_q;
  slot_t f2_slot_q;
  logic f3_valid_q;
  logic f3_gc_q;
  logic [OWNER_W-1:0] f3_owner_q;
  slot_t f3_slot_q;

  ppl_wbuf_ram #(
      .WORDS (UNIT_WORDS),
      .data_t(slot_t)
  ) u_units (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(issue),
      .rd_addr(unit_index_t'(granted_addr)),
      .rd_data(unit_rd),
      .wr_en(unit_wr_valid),
      .wr_addr(unit_index_t'(unit_wr_addr)),
      .wr_data(unit_wr_slot)
  );

  // The gc lpa write is registered first, so that no port reaches a RAM write pin. Its data
  // flops load every cycle, because a hold mux would hang on their wide fan-out.
  logic gc_lpa_wr_q;
  logic [GC_SLOT_W-1:0] gc_lpa_wr_slot_q;
  lpa_t gc_lpa_wr_lpa_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gc_lpa_wr_q <= 1'b0;
    end else begin
      gc_lpa_wr_q <= gc_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    gc_lpa_wr_slot_q <= gc_wr_slot;
    gc_lpa_wr_lpa_q  <= gc_wr_lpa;
  end

  ppl_wbuf_ram #(
      .WORDS (Cfg.gc_slots),
      .data_t(lpa_t)
  ) u_gc_lpa (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(f2_valid_q && f2_gc_q),
      .rd_addr(gc_addr(f2_slot_q)),
      .rd_data(gc_lpa_rd),
      .wr_en(gc_lpa_wr_q),
      .wr_addr(gc_addr_t'(gc_lpa_wr_slot_q)),
      .wr_data(gc_lpa_wr_lpa_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f1_gc_q <= 1'b0;
      f1_owner_q <= '0;
      f2_valid_q <= 1'b0;
      f2_gc_q <= 1'b0;
      f2_owner_q <= '0;
      f2_slot_q <= '0;
      f3_valid_q <= 1'b0;
      f3_gc_q <= 1'b0;
      f3_owner_q <= '0;
      f3_slot_q <= '0;
    end else begin
      f1_valid_q <= issue;
      f1_gc_q <= granted_gc;
      f1_owner_q <= grant_index;
      f2_valid_q <= f1_valid_q;
      f2_gc_q <= f1_gc_q;
      f2_owner_q <= f1_owner_q;
      f2_slot_q <= f1_valid_q ? unit_rd : f2_slot_q;
      f3_valid_q <= f2_valid_q;
      f3_gc_q <= f2_gc_q;
      f3_owner_q <= f2_owner_q;
      f3_slot_q <= f2_slot_q;
    end
  end

  assign lpa_rd_valid = f2_valid_q && !f2_gc_q;
  assign lpa_rd_slot  = f2_slot_q;

  for (genvar r = 0; r < OWNERS; r++) begin : g_result
    unit_fetch_t fetched;

    assign result_push[r] = f3_valid_q && (f3_owner_q == OWNER_W'(r));
    assign fetched.slot = f3_slot_q;
    assign fetched.lpa = f3_gc_q ? gc_lpa_rd : lpa_rd_data;

    ppl_fifo #(
        .DEPTH (RESULT_DEPTH),
        .data_t(unit_fetch_t)
    ) u_result (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(result_push[r]),
        .in_ready(result_room[r]),
        .in_data(fetched),
        .out_valid(res_valid[r]),
        .out_ready(res_ready[r]),
        .out_data(res_data[r]),
        .count(result_count[r])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        inflight_q[r] <= '0;
      end else begin
        inflight_q[r] <= inflight_q[r] + RESULT_COUNT_W'(grant[r] && issue)
            - RESULT_COUNT_W'(result_push[r]);
      end
    end

    a_result_room :
    assert property (@(posedge clk) disable iff (!rst_n) result_push[r] |-> result_room[r]);
    a_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[r] && !req_ready[r] |=> req_valid[r] && $stable(
        {req_addr[r], req_gc[r]}
    ));
  end

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!issue || (32'(granted_addr) < UNIT_WORDS))
      && (!unit_wr_valid || (32'(unit_wr_addr) < UNIT_WORDS)));
  a_gc_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!gc_wr_valid || (32'(gc_wr_slot) < Cfg.gc_slots))
      && (!(f2_valid_q && f2_gc_q) || (32'(f2_slot_q) < Cfg.gc_slots)));
  a_gc_lpa_before_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      f2_valid_q && f2_gc_q |-> !(gc_lpa_wr_q && (GC_SLOT_W'(f2_slot_q) == gc_lpa_wr_slot_q)));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_valid, res_ready, unit_wr_valid, gc_wr_valid}
  ));

endmodule
