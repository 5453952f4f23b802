module ppl_cmd_hazard #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    localparam int unsigned ENTRIES = Cfg.map_inflight,
    localparam int unsigned SEG_SHIFT = $clog2(Cfg.segment_entries),
    localparam int unsigned COUNT_W = ppl_pkg::HZ_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic host_valid,
    output logic host_ready,
    input map_req_t host_req,
    output logic host_empty,

    input logic trim_valid,
    output logic trim_ready,
    input map_req_t trim_req,
    output logic trim_issue,

    input logic cq_valid,
    output logic cq_ready,
    input map_req_t cq_req,

    input logic gq_valid,
    output logic gq_ready,
    input map_req_t gq_req,

    input logic rq_valid,
    output logic rq_ready,
    input map_req_t rq_req,

    input logic range_active,
    input ppl_pkg::lpa_t range_next,
    input logic [ppl_pkg::LPA_W:0] range_end,
    input logic range_load,
    input ppl_pkg::lpa_t range_load_next,
    input logic [ppl_pkg::LPA_W:0] range_load_end,

    input logic lock_req_valid,
    input logic [ppl_pkg::SEG_W-1:0] lock_req_seg,
    output logic lock_granted,
    input logic lock_release,

    output logic map_req_valid,
    input logic map_req_ready,
    output map_req_t map_req,

    input logic map_rsp_valid,
    // only some result fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input map_rsp_t map_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [COUNT_W-1:0] inflight_count
);

  import ppl_pkg::*;

  localparam int unsigned SOURCES = 5;
  localparam int unsigned SRC_HOST = 0;
  localparam int unsigned SRC_TRIM = 1;
  localparam int unsigned SRC_COMMIT = 2;
  localparam int unsigned SRC_GC = 3;
  localparam int unsigned SRC_REPLAY = 4;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  if (ENTRIES > (1 << HZ_W) || ENTRIES < 2) begin : g_entries_check
    $error("ppl_cmd_hazard needs between 2 and 2**HZ_W entries");
  end

  typedef enum logic [1:0] {
    LOCK_IDLE,
    LOCK_WAIT,
    LOCK_HELD
  } lock_state_e;

  // hazard entries
  logic [ENTRIES-1:0] cam_valid_q;
  lpa_t cam_lpa_q[ENTRIES];
  logic [ENTRIES-1:0] retire_mask;
  logic [ENTRIES-1:0] alloc_mask;
  logic [INDEX_W-1:0] alloc_index;
  logic free_available;

  // sources
  logic [SOURCES-1:0] src_in_valid;
  logic [SOURCES-1:0] src_in_ready;
  map_req_t src_in_req[SOURCES];
  logic [SOURCES-1:0] src_req_valid;
  map_req_t src_req[SOURCES];
  logic [SOURCES-1:0] src_empty;
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] grant;
  logic pick;
  map_req_t picked;

  // last pick, for the bypass compare
  logic last_valid_q;
  lpa_t last_lpa_q;
  logic [ENTRIES-1:0] last_mask_q;

  // segment lock
  lock_state_e lock_state_q;
  logic [SEG_W-1:0] lock_seg_q;
  logic lock_settled_q;
  logic lock_busy_q;
  logic lock_active;
  logic [ENTRIES-1:0] seg_match;

  // output register
  logic out_valid_q;
  map_req_t out_req_q;
  logic out_space;

  logic [COUNT_W-1:0] count_q;

  assign src_in_valid = {rq_valid, gq_valid, cq_valid, trim_valid, host_valid};
  assign src_in_req[SRC_HOST] = host_req;
  assign src_in_req[SRC_TRIM] = trim_req;
  assign src_in_req[SRC_COMMIT] = cq_req;
  assign src_in_req[SRC_GC] = gq_req;
  assign src_in_req[SRC_REPLAY] = rq_req;
  assign host_ready = src_in_ready[SRC_HOST];
  assign trim_ready = src_in_ready[SRC_TRIM];
  assign cq_ready = src_in_ready[SRC_COMMIT];
  assign gq_ready = src_in_ready[SRC_GC];
  assign rq_ready = src_in_ready[SRC_REPLAY];
  assign host_empty = src_empty[SRC_HOST];

  assign retire_mask = map_rsp_valid ? ENTRIES'(1) << map_rsp.hz : '0;
  assign lock_active = lock_state_q != LOCK_IDLE;

  for (genvar g = 0; g < SOURCES; g++) begin : g_src
    ppl_cmd_src #(
        .Cfg(Cfg),
        .map_req_t(map_req_t),
        .RANGE_EXEMPT(g == SRC_TRIM)
    ) u_src (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(src_in_valid[g]),
        .in_ready(src_in_ready[g]),
        .in_req(src_in_req[g]),
        .cam_valid(cam_valid_q),
        .cam_lpa(cam_lpa_q),
        .retire_mask(retire_mask),
        .last_valid(last_valid_q),
        .last_lpa(last_lpa_q),
        .last_mask(last_mask_q),
        .lock_active(lock_active),
        .lock_seg(lock_seg_q),
        .range_active(range_active),
        .range_next(range_next),
        .range_end(range_end),
        .range_step(grant[SRC_TRIM]),
        .range_load(range_load),
        .range_load_next(range_load_next),
        .range_load_end(range_load_end),
        .req_valid(src_req_valid[g]),
        .req(src_req[g]),
        .grant(grant[g]),
        .empty(src_empty[g])
    );
  end

  // entry allocation
  logic [ENTRIES-1:0] free;

  assign free = ~cam_valid_q;
  assign alloc_mask = free & (~free + 1'b1);
  assign free_available = free != '0;

  always_comb begin
    alloc_index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (alloc_mask[i]) begin
        alloc_index |= INDEX_W'(i);
      end
    end
  end

  // pick
  assign out_space = !out_valid_q || map_req_ready;
  assign request = (free_available && out_space) ? src_req_valid : '0;
  assign pick = request != '0;
  assign trim_issue = grant[SRC_TRIM];

  ppl_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .accept(pick),
      .grant(grant),
      .grant_index()
  );

  always_comb begin
    picked = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (grant[i]) begin
        picked = src_req[i];
      end
    end
    picked.hz = '0;
    picked.hz[INDEX_W-1:0] = alloc_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_valid_q <= '0;
    end else begin
      cam_valid_q <= (cam_valid_q & ~retire_mask) | (pick ? alloc_mask : '0);
    end
  end

  for (genvar g = 0; g < ENTRIES; g++) begin : g_cam_lpa
    always_ff @(posedge clk) begin
      if (pick && alloc_mask[g]) begin
        cam_lpa_q[g] <= picked.lpa;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_mask_q  <= '0;
    end else begin
      last_valid_q <= pick;
      last_mask_q  <= pick ? alloc_mask : '0;
    end
  end

  always_ff @(posedge clk) begin
    last_lpa_q <= picked.lpa;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(pick) - COUNT_W'(map_rsp_valid);
    end
  end

  assign inflight_count = count_q;

  // map request register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (pick) begin
      out_valid_q <= 1'b1;
    end else if (map_req_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      out_req_q <= picked;
    end
  end

  assign map_req_valid = out_valid_q;
  assign map_req = out_req_q;

  // segment lock
  for (genvar g = 0; g < ENTRIES; g++) begin : g_seg
    assign seg_match[g] = cam_valid_q[g] && ((cam_lpa_q[g] >> SEG_SHIFT) == LPA_W'(lock_seg_q));
  end

  // Picks in the cycle the request arrives are not yet in the entries, so the
  // grant waits one settling cycle before it trusts the registered busy flag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_state_q <= LOCK_IDLE;
      lock_seg_q <= '0;
      lock_settled_q <= 1'b0;
      lock_busy_q <= 1'b1;
    end else begin
      lock_busy_q <= seg_match != '0;
      case (lock_state_q)
        LOCK_IDLE: begin
          lock_settled_q <= 1'b0;
          if (lock_req_valid) begin
            lock_state_q <= LOCK_WAIT;
            lock_seg_q   <= lock_req_seg;
          end
        end
        LOCK_WAIT: begin
          lock_settled_q <= 1'b1;
          if (lock_settled_q && !lock_busy_q) begin
            lock_state_q <= LOCK_HELD;
          end
        end
        LOCK_HELD: begin
          if (lock_release) begin
            lock_state_q <= LOCK_IDLE;
          end
        end
        default: lock_state_q <= LOCK_IDLE;
      endcase
    end
  end

  assign lock_granted = lock_state_q == LOCK_HELD;

  // checks
  logic [ENTRIES-1:0] pick_conflict;

  for (genvar g = 0; g < ENTRIES; g++) begin : g_conflict
    assign pick_conflict[g] = cam_valid_q[g] && (cam_lpa_q[g] == picked.lpa);
  end

  a_one_op_per_lpa :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> pick_conflict == '0);
  a_no_pick_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick && lock_active |-> (picked.lpa >> SEG_SHIFT) != LPA_W'(lock_seg_q));
  a_lock_clear :
  assert property (@(posedge clk) disable iff (!rst_n) lock_granted |-> seg_match == '0);
  a_no_pick_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick && range_active && !grant[SRC_TRIM] && picked.src != MSRC_DUMP |->
      picked.lpa < range_next || {1'b0, picked.lpa} >= range_end);
  a_retire_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rsp_valid |-> {1'b0, map_rsp.hz} < COUNT_W'(ENTRIES) && (retire_mask & ~cam_valid_q) == '0);
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(ENTRIES));
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == COUNT_W'($countones(
      cam_valid_q
  )));
  a_map_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_req_valid && !map_req_ready |=> map_req_valid && $stable(
      map_req
  ));
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) lock_release |-> lock_granted);

endmodule
