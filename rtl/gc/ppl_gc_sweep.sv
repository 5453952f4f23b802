module ppl_gc_sweep
  import ppl_pkg::*;
  import ppl_gc_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type sweep_entry_t = ppl_pkg::sweep_entry_t
) (
    input logic clk,
    input logic rst_n,

    input logic run,
    input logic [CLOSE_W-1:0] seq_now,
    input logic pass_active,
    input logic [SB_W-1:0] pass_sb,
    input logic [EXCLUDE_ENTRIES-1:0] exclude_valid,
    input logic [EXCLUDE_ENTRIES-1:0][SB_W-1:0] exclude_sb,

    output logic sweep_req_valid,
    input logic sweep_req_ready,
    output logic [SB_W-1:0] sweep_req_sb,
    input logic sweep_rsp_valid,
    input sweep_entry_t sweep_rsp,

    input logic verify_req,
    input logic [SB_W-1:0] verify_sb,
    output logic verify_done,
    output sweep_entry_t verify_entry,

    output logic result_valid,
    output logic [SB_W-1:0] result_sb
);

  localparam int unsigned SUPERBLOCKS = Cfg.superblocks;
  localparam int unsigned DIES = Cfg.channels * Cfg.dies_per_channel;
  localparam logic [MAX_DIES-1:0] PRESENT_DIES = {MAX_DIES{1'b1}} >> (MAX_DIES - DIES);
  localparam logic [PAGES_W-1:0] TLC_PAGES = PAGES_W'(Cfg.tlc_pages);
  localparam logic [PAGES_W-1:0] SLC_PAGES = PAGES_W'(Cfg.slc_pages);
  localparam logic [SB_W:0] LAST_SB = (SB_W + 1)'(SUPERBLOCKS);
  localparam int unsigned CMP_STAGES = MUL_STAGES + 2;

  sweep_state_e state_q;
  sweep_state_e state_d;
  logic [SB_W:0] walk_sb_q;
  logic [CLOSE_W-1:0] seq_now_q;
  logic [SWEEP_COUNT_W-1:0] inflight_q;
  logic req_valid_q;
  logic [SB_W-1:0] req_sb_q;
  logic req_accept;
  logic req_load;
  logic load_walk;
  logic load_verify;
  logic verify_pending_q;
  logic [SB_W-1:0] verify_sb_q;
  logic stop_walk;
  logic pipe_busy;

  logic [LANE_W-1:0] lane_q;
  logic [LANE_W-1:0] reduce_lane_q;
  logic inject;
  logic [LANES-1:0] best_valid_q;
  score_t best_q[LANES];


  logic result_valid_q;
  logic [SB_W-1:0] result_sb_q;

  // stage 1: entry as read
  logic s1_valid_q;
  sweep_entry_t s1_entry_q;
  logic s1_excluded;
  logic s1_eligible;
  logic [GOOD_W-1:0] s1_good;
  logic [MAX_DIES-1:0] s1_good_dies;

  // stage 2: age and good dies
  logic s2_valid_q;
  logic [SB_W-1:0] s2_sb_q;
  logic [VCOUNT_W-1:0] s2_valid_count_q;
  logic [AGE_W-1:0] s2_age_q;
  logic [GOOD_W-1:0] s2_good_q;
  logic s2_slc_q;
  logic [PAGES_W-1:0] s2_pages;
  logic [CAP_W-1:0] s2_capacity;

  // stage 3: free units
  logic s3_valid_q;
  logic [SB_W-1:0] s3_sb_q;
  logic [VCOUNT_W-1:0] s3_valid_count_q;
  logic [AGE_W-1:0] s3_age_q;
  logic [CAP_W-1:0] s3_free_q;

  // benefit multiply, then the cross multiplies against the lane best
  logic [BENEFIT_W-1:0] benefit;
  logic [MUL_STAGES-1:0] ben_valid_q;
  logic [SB_W-1:0] ben_sb_q[MUL_STAGES];
  logic [VCOUNT_W-1:0] ben_count_q[MUL_STAGES];

  logic cand_valid;
  score_t cand;
  score_t best;
  logic [PRODUCT_W-1:0] cand_cross;
  logic [PRODUCT_W-1:0] best_cross;
  logic [CMP_STAGES-1:0] cmp_valid_q;
  logic [LANE_W-1:0] cmp_lane_q[CMP_STAGES];
  score_t cmp_cand_q[CMP_STAGES];
  logic [BENEFIT_W-1:0] cmp_best_benefit_q;
  logic [VCOUNT_W-1:0] cmp_best_count_q;
  logic [CMP_STAGES-1:0] cmp_best_valid_q;
  logic [SB_W-1:0] cmp_best_sb_q[CMP_STAGES];
  logic cmp_wins;
  logic cross_wins_q;

  // walk requests
  assign req_accept = req_valid_q && sweep_req_ready;
  assign stop_walk = verify_pending_q || !run;
  assign load_walk = (state_q == SWEEP_WALK) && !stop_walk && (walk_sb_q != LAST_SB) &&
      (inflight_q != SWEEP_COUNT_W'(SWEEP_OUTSTANDING)) && (!req_valid_q || req_accept);
  assign load_verify = (state_q == SWEEP_VERIFY_REQ) && !req_valid_q;
  assign req_load = load_walk || load_verify;

  assign sweep_req_valid = req_valid_q;
  assign sweep_req_sb = req_sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_sb_q <= '0;
      inflight_q <= '0;
      walk_sb_q <= '0;
    end else begin
      if (req_load) begin
        req_valid_q <= 1'b1;
        req_sb_q <= load_verify ? verify_sb_q : walk_sb_q[SB_W-1:0];
      end else if (req_accept) begin
        req_valid_q <= 1'b0;
      end
      inflight_q <= inflight_q + SWEEP_COUNT_W'(req_load) - SWEEP_COUNT_W'(sweep_rsp_valid);
      if (state_q == SWEEP_START) begin
        walk_sb_q <= '0;
      end else if (load_walk) begin
        walk_sb_q <= walk_sb_q + 1'b1;
      end
    end
  end

  // walk control
  always_comb begin
    state_d = state_q;
    case (state_q)
      SWEEP_START: state_d = SWEEP_WALK;
      SWEEP_WALK: begin
        if (stop_walk) begin
          state_d = SWEEP_QUIET;
        end else if ((walk_sb_q == LAST_SB) && !req_valid_q) begin
          state_d = SWEEP_DRAIN;
        end
      end
      SWEEP_DRAIN: begin
        if (stop_walk) begin
          state_d = SWEEP_QUIET;
        end else if ((inflight_q == '0) && !pipe_busy) begin
          state_d = SWEEP_REDUCE;
        end
      end
      SWEEP_REDUCE: begin
        if (stop_walk) begin
          state_d = SWEEP_QUIET;
        end else if (inject && (reduce_lane_q == LANE_W'(LANES - 1))) begin
          state_d = SWEEP_SETTLE;
        end
      end
      SWEEP_SETTLE: begin
        if (stop_walk) begin
          state_d = SWEEP_QUIET;
        end else if (!pipe_busy) begin
          state_d = SWEEP_START;
        end
      end
      SWEEP_QUIET: begin
        if ((inflight_q == '0) && !req_valid_q && !pipe_busy) begin
          if (verify_pending_q) begin
            state_d = SWEEP_VERIFY_REQ;
          end else if (run) begin
            state_d = SWEEP_START;
          end else begin
            state_d = SWEEP_STOPPED;
          end
        end
      end
      SWEEP_STOPPED: begin
        if (verify_pending_q) begin
          state_d = SWEEP_VERIFY_REQ;
        end else if (run) begin
          state_d = SWEEP_START;
        end
      end
      SWEEP_VERIFY_REQ: begin
        if (load_verify) begin
          state_d = SWEEP_VERIFY_WAIT;
        end
      end
      SWEEP_VERIFY_WAIT: begin
        if (sweep_rsp_valid) begin
          state_d = run ? SWEEP_START : SWEEP_STOPPED;
        end
      end
      default: state_d = SWEEP_STOPPED;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SWEEP_STOPPED;
      seq_now_q <= '0;
      verify_pending_q <= 1'b0;
      verify_sb_q <= '0;
      reduce_lane_q <= '0;
    end else begin
      state_q   <= state_d;
      seq_now_q <= seq_now;
      if (verify_req) begin
        verify_pending_q <= 1'b1;
        verify_sb_q <= verify_sb;
      end else if (verify_done) begin
        verify_pending_q <= 1'b0;
      end
      if (state_q != SWEEP_REDUCE) begin
        reduce_lane_q <= LANE_W'(1);
      end else if (inject) begin
        reduce_lane_q <= reduce_lane_q + 1'b1;
      end
    end
  end

  assign verify_done  = (state_q == SWEEP_VERIFY_WAIT) && sweep_rsp_valid;
  assign verify_entry = sweep_rsp;

  // stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= sweep_rsp_valid && ((state_q == SWEEP_WALK) || (state_q == SWEEP_DRAIN));
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_rsp_valid) begin
      s1_entry_q <= sweep_rsp;
    end
  end

  always_comb begin
    s1_excluded = pass_active && (s1_entry_q.sb == pass_sb);
    for (int e = 0; e < EXCLUDE_ENTRIES; e++) begin
      if (exclude_valid[e] && (exclude_sb[e] == s1_entry_q.sb)) begin
        s1_excluded = 1'b1;
      end
    end
  end

  assign s1_eligible = (s1_entry_q.state == SBS_CLOSED) && (s1_entry_q.valid_count != '0) &&
      !s1_excluded;
  assign s1_good_dies = ~s1_entry_q.bad_dies & PRESENT_DIES;

  always_comb begin
    s1_good = '0;
    for (int d = 0; d < MAX_DIES; d++) begin
      s1_good = s1_good + GOOD_W'(s1_good_dies[d]);
    end
  end

  // stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && s1_eligible;
    end
  end

  always_ff @(posedge clk) begin
    s2_sb_q <= s1_entry_q.sb;
    s2_valid_count_q <= s1_entry_q.valid_count;
    // Age is taken against the sequence at the read, registered once for timing. A superblock
    // that closed after the walk began would otherwise wrap to the largest age and win the walk.
    s2_age_q <= seq_now_q - s1_entry_q.close_seq;
    s2_good_q <= s1_good;
    s2_slc_q <= s1_entry_q.slc;
  end

  assign s2_pages = s2_slc_q ? SLC_PAGES : TLC_PAGES;
  assign s2_capacity = (CAP_W'(s2_good_q) * CAP_W'(s2_pages)) << UNIT_W;

  // stage 3: a full superblock is no candidate, because relocating it frees nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && (s2_capacity > s2_valid_count_q);
    end
  end

  always_ff @(posedge clk) begin
    s3_sb_q <= s2_sb_q;
    s3_valid_count_q <= s2_valid_count_q;
    s3_age_q <= s2_age_q;
    s3_free_q <= (s2_capacity > s2_valid_count_q) ? s2_capacity - s2_valid_count_q : '0;
  end

  // benefit = age x (capacity - valid), the score times 2 x valid
  ppl_gc_mul #(
      .A_W(AGE_W),
      .B_W(CAP_W)
  ) u_benefit (
      .clk(clk),
      .rst_n(rst_n),
      .a(s3_age_q),
      .b(s3_free_q),
      .product(benefit)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ben_valid_q <= '0;
    end else begin
      ben_valid_q <= {ben_valid_q[MUL_STAGES-2:0], s3_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    ben_sb_q[0] <= s3_sb_q;
    ben_count_q[0] <= s3_valid_count_q;
    for (int i = 1; i < MUL_STAGES; i++) begin
      ben_sb_q[i] <= ben_sb_q[i-1];
      ben_count_q[i] <= ben_count_q[i-1];
    end
  end

  // A lane is read here and written CMP_STAGES cycles later, so a free-running lane counter
  // over LANES > CMP_STAGES lanes never reads a lane with a write in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else begin
      lane_q <= lane_q + 1'b1;
    end
  end

  assign inject = (state_q == SWEEP_REDUCE) && (lane_q == '0);

  always_comb begin
    if (inject) begin
      cand_valid = best_valid_q[reduce_lane_q];
      cand = best_q[reduce_lane_q];
    end else begin
      cand_valid = ben_valid_q[MUL_STAGES-1];
      cand.benefit = benefit;
      cand.valid_count = ben_count_q[MUL_STAGES-1];
      cand.sb = ben_sb_q[MUL_STAGES-1];
    end
    best = best_q[lane_q];
  end

  // score a beats score b when benefit_a x valid_b > benefit_b x valid_a
  ppl_gc_mul #(
      .A_W(BENEFIT_W),
      .B_W(VCOUNT_W)
  ) u_cand_cross (
      .clk(clk),
      .rst_n(rst_n),
      .a(cmp_cand_q[0].benefit),
      .b(cmp_best_count_q),
      .product(cand_cross)
  );

  ppl_gc_mul #(
      .A_W(BENEFIT_W),
      .B_W(VCOUNT_W)
  ) u_best_cross (
      .clk(clk),
      .rst_n(rst_n),
      .a(cmp_best_benefit_q),
      .b(cmp_cand_q[0].valid_count),
      .product(best_cross)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= '0;
    end else begin
      cmp_valid_q <= {cmp_valid_q[CMP_STAGES-2:0], cand_valid};
    end
  end

  always_ff @(posedge clk) begin
    cmp_lane_q[0] <= lane_q;
    cmp_cand_q[0] <= cand;
    cmp_best_valid_q[0] <= best_valid_q[lane_q];
    cmp_best_sb_q[0] <= best.sb;
    cmp_best_benefit_q <= best.benefit;
    cmp_best_count_q <= best.valid_count;
    for (int i = 1; i < CMP_STAGES; i++) begin
      cmp_lane_q[i] <= cmp_lane_q[i-1];
      cmp_cand_q[i] <= cmp_cand_q[i-1];
      cmp_best_valid_q[i] <= cmp_best_valid_q[i-1];
      cmp_best_sb_q[i] <= cmp_best_sb_q[i-1];
    end
  end

  // The product compare is registered a stage ahead of the lane write, because the compare
  // and the write enable of every lane field did not fit one cycle.
  always_ff @(posedge clk) begin
    cross_wins_q <=
        score_wins(cand_cross, best_cross, cmp_cand_q[MUL_STAGES].sb, cmp_best_sb_q[MUL_STAGES]);
  end

  assign cmp_wins = cmp_valid_q[CMP_STAGES-1] && (!cmp_best_valid_q[CMP_STAGES-1] || cross_wins_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= '0;
    end else if (state_q == SWEEP_START) begin
      best_valid_q <= '0;
    end else if (cmp_wins) begin
      best_valid_q[cmp_lane_q[CMP_STAGES-1]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmp_wins) begin
      best_q[cmp_lane_q[CMP_STAGES-1]] <= cmp_cand_q[CMP_STAGES-1];
    end
  end

  assign pipe_busy = s1_valid_q || s2_valid_q || s3_valid_q || (ben_valid_q != '0) ||
      (cmp_valid_q != '0);

  // results of the last complete sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_sb_q <= '0;
    end else begin
      if (!run || verify_req) begin
        result_valid_q <= 1'b0;
      end else if ((state_q == SWEEP_SETTLE) && !stop_walk && !pipe_busy) begin
        result_valid_q <= best_valid_q[0];
        result_sb_q <= best_q[0].sb;
      end
    end
  end

  assign result_valid = result_valid_q;
  assign result_sb = result_sb_q;

  if (LANES < CMP_STAGES + 1) begin : g_lanes_check
    $error("ppl_gc_sweep needs a lane for every cycle of the compare");
  end

  ppl_handshake_check #(
      .payload_t(logic [SB_W-1:0])
  ) u_req_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(sweep_req_valid),
      .ready(sweep_req_ready),
      .payload(sweep_req_sb)
  );

  // verilog_format: off
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_rsp_valid |-> inflight_q != '0);
  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      inflight_q <= SWEEP_COUNT_W'(SWEEP_OUTSTANDING));
  a_walk_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) load_walk |-> walk_sb_q < LAST_SB);
  a_verify_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == SWEEP_VERIFY_WAIT |-> inflight_q <= SWEEP_COUNT_W'(1));
  a_verify_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      verify_done |-> sweep_rsp.sb == verify_sb_q);
  a_no_verify_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) verify_req |-> !verify_pending_q);
  a_lane_write_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_wins |-> cmp_cand_q[CMP_STAGES-1].valid_count != '0);
  a_result_sb_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (SB_W + 1)'(result_sb) < LAST_SB);
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({sweep_req_valid, verify_done, result_valid}));
  // verilog_format: on

endmodule
