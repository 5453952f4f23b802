module ppl_cmd_src #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter bit RANGE_EXEMPT = 1'b0,
    localparam int unsigned ENTRIES = Cfg.map_inflight,
    localparam int unsigned SEG_SHIFT = $clog2(Cfg.segment_entries)
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    output logic in_ready,
    input map_req_t in_req,

    input logic [ENTRIES-1:0] cam_valid,
    input ppl_pkg::lpa_t cam_lpa[ENTRIES],
    input logic [ENTRIES-1:0] retire_mask,
    input logic last_valid,
    input ppl_pkg::lpa_t last_lpa,
    input logic [ENTRIES-1:0] last_mask,

    input logic lock_active,
    input logic [ppl_pkg::SEG_W-1:0] lock_seg,
    input logic range_active,
    input ppl_pkg::lpa_t range_next,
    input logic [ppl_pkg::LPA_W:0] range_end,
    input logic range_step,
    input logic range_load,
    input ppl_pkg::lpa_t range_load_next,
    input logic [ppl_pkg::LPA_W:0] range_load_end,

    output logic req_valid,
    output map_req_t req,
    input logic grant,
    output logic empty
);

  import ppl_pkg::*;

  // input skid
  logic skid_valid;
  logic skid_pop;
  map_req_t skid_req;

  ppl_fifo #(
      .DEPTH (2),
      .data_t(map_req_t)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_req),
      .out_valid(skid_valid),
      .out_ready(skid_pop),
      .out_data(skid_req),
      .count()
  );

  // compare stage
  logic c_valid_q;
  map_req_t c_req_q;
  logic c_to_i;
  logic [ENTRIES-1:0] c_match;

  // issue stage
  logic i_valid_q;
  map_req_t i_req_q;
  logic [ENTRIES-1:0] i_match_q;
  logic last_hit;
  logic lock_hit;
  logic [1:0] in_range_q;
  logic loaded_q;
  logic range_in;
  logic range_hit;
  logic blocked;

  assign c_to_i   = c_valid_q && (!i_valid_q || grant);
  assign skid_pop = skid_valid && (!c_valid_q || c_to_i);

  for (genvar g = 0; g < ENTRIES; g++) begin : g_compare
    assign c_match[g] = cam_valid[g] && (cam_lpa[g] == c_req_q.lpa);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else if (skid_pop) begin
      c_valid_q <= 1'b1;
    end else if (c_to_i) begin
      c_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_pop) begin
      c_req_q <= skid_req;
    end
  end

  // The range test of the op in the issue stage is registered, so no magnitude compare lies
  // on the grant's path. Both ops that may sit there next cycle are tested a cycle ahead
  // against that cycle's bounds, where a trim issue needs only an equality compare. Both
  // results are kept, because one compare shared behind a select would put the grant ahead.
  lpa_t stage_lpa[2];
  logic [1:0] in_next_range;

  assign stage_lpa[0] = c_req_q.lpa;
  assign stage_lpa[1] = i_req_q.lpa;

  for (genvar s = 0; s < 2; s++) begin : g_range
    logic at_next;
    logic on_next;
    logic below_end;
    logic at_load;
    logic below_load;

    assign at_next = stage_lpa[s] >= range_next;
    assign on_next = stage_lpa[s] == range_next;
    assign below_end = {1'b0, stage_lpa[s]} < range_end;
    assign at_load = stage_lpa[s] >= range_load_next;
    assign below_load = {1'b0, stage_lpa[s]} < range_load_end;
    assign in_next_range[s] = range_load ? at_load && below_load :
        at_next && below_end && !(range_step && on_next);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= c_to_i;
    end
  end

  always_ff @(posedge clk) begin
    in_range_q <= in_next_range;
  end

  assign range_in  = loaded_q ? in_range_q[0] : in_range_q[1];

  // The op picked in the previous cycle is not yet in the compare result, so it is
  // checked here directly and folded into the match vector one cycle later.
  assign last_hit  = last_valid && (last_lpa == i_req_q.lpa);
  assign lock_hit  = lock_active && ((i_req_q.lpa >> SEG_SHIFT) == LPA_W'(lock_seg));
  // the trim's own ops and the dump's commits are never held by the range
  assign range_hit = !RANGE_EXEMPT && (i_req_q.src != MSRC_DUMP) && range_active && range_in;
  assign blocked   = (i_match_q != '0) || last_hit || lock_hit || range_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_valid_q <= 1'b0;
      i_match_q <= '0;
    end else if (c_to_i) begin
      i_valid_q <= 1'b1;
      i_match_q <= c_match & ~retire_mask;
    end else begin
      if (grant) begin
        i_valid_q <= 1'b0;
      end
      i_match_q <= (i_match_q | (last_hit ? last_mask : '0)) & ~retire_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (c_to_i) begin
      i_req_q <= c_req_q;
    end
  end

  assign req_valid = i_valid_q && !blocked;
  assign req = i_req_q;
  assign empty = !skid_valid && !c_valid_q && !i_valid_q;

  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> req_valid);
  a_match_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) i_valid_q |-> (i_match_q & ~cam_valid) == '0);
  a_range_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_valid_q && range_active |->
      range_in == ((i_req_q.lpa >= range_next) && ({1'b0, i_req_q.lpa} < range_end)));
  a_stage_order :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid_q && !i_valid_q |=> i_valid_q);

endmodule
