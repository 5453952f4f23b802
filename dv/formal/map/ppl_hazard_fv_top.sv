module ppl_hazard_fv_top
  import ppl_pkg::*;
#(
    localparam ppl_cfg_t Cfg = PPL_CFG_FORMAL,
    localparam int unsigned ENTRIES = Cfg.map_inflight,
    localparam int unsigned PTR_W = $clog2(ENTRIES),
    localparam int unsigned SOURCES = 5
) (
    input logic clk,
    input logic rst_n,

    input logic host_valid,
    input map_req_t host_req,
    input logic trim_valid,
    input map_req_t trim_req,
    input logic cq_valid,
    input map_req_t cq_req,
    input logic gq_valid,
    input map_req_t gq_req,
    input logic rq_valid,
    input map_req_t rq_req,
    input logic range_active,
    input lpa_t range_next,
    input logic [LPA_W:0] range_end,
    input logic lock_req_valid,
    input logic [SEG_W-1:0] lock_req_seg,
    input logic lock_release,
    input logic mounted,
    input logic dump_active,

    input logic map_ready_free,
    input logic map_retire_free
);

  // the watched LPA, constant for the run
  lpa_t watched_lpa;
  logic [63:0] const_a;

  ppl_fv_anyconst u_const_a (.value(const_a));

  assign watched_lpa = const_a[LPA_W-1:0];

  logic host_ready;
  logic trim_ready;
  logic cq_ready;
  logic gq_ready;
  logic rq_ready;
  logic lock_granted;
  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic [ENTRIES-1:0] cam_valid;
  logic [ENTRIES-1:0][LPA_W-1:0] cam_lpa;
  logic last_valid;
  logic [ENTRIES-1:0] last_mask;
  lpa_t last_lpa;
  logic [SOURCES-1:0] issue_valid;
  logic [SOURCES-1:0][LPA_W-1:0] issue_lpa;
  logic [SOURCES-1:0][ENTRIES-1:0] issue_match;

  ppl_hazard_fv_dut u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .host_valid(host_valid),
      .host_ready(host_ready),
      .host_req(host_req),
      .trim_valid(trim_valid),
      .trim_ready(trim_ready),
      .trim_req(trim_req),
      .cq_valid(cq_valid),
      .cq_ready(cq_ready),
      .cq_req(cq_req),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_req(gq_req),
      .rq_valid(rq_valid),
      .rq_ready(rq_ready),
      .rq_req(rq_req),
      .range_active(range_active),
      .range_next(range_next),
      .range_end(range_end),
      .lock_req_valid(lock_req_valid),
      .lock_req_seg(lock_req_seg),
      .lock_granted(lock_granted),
      .lock_release(lock_release),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .cam_valid(cam_valid),
      .cam_lpa(cam_lpa),
      .last_valid(last_valid),
      .last_mask(last_mask),
      .last_lpa(last_lpa),
      .issue_valid(issue_valid),
      .issue_lpa(issue_lpa),
      .issue_match(issue_match)
  );

  // abstract map: takes up to ENTRIES ops and retires them in order at free times, one per cycle
  logic [PTR_W:0] count_q;
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  map_req_t held_q[ENTRIES];
  logic take;
  logic retire;

  assign map_req_ready = map_ready_free && (count_q < (PTR_W + 1)'(ENTRIES));
  assign take = map_req_valid && map_req_ready;
  assign retire = map_retire_free && (count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      map_rsp_valid <= 1'b0;
    end else begin
      count_q <= count_q + (PTR_W + 1)'(take) - (PTR_W + 1)'(retire);
      if (take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (retire) begin
        head_q <= head_q + 1'b1;
      end
      map_rsp_valid <= retire;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      held_q[tail_q] <= map_req;
    end
    if (retire) begin
      map_rsp <= '0;
      map_rsp.op <= held_q[head_q].op;
      map_rsp.src <= held_q[head_q].src;
      map_rsp.hz <= held_q[head_q].hz;
      map_rsp.lpa <= held_q[head_q].lpa;
      map_rsp.slot <= held_q[head_q].slot;
    end
  end

  // property, with no DRAM traffic in this proof
  logic watched_issued;
  logic watched_busy;
  logic pairing_idle;

  ppl_map_stale_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .watched_lpa(watched_lpa),
      .init_valid(1'b0),
      .init_entry('0),
      .map_base('0),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .dram_req('0),
      .dram_rsp('0),
      .dur_rd_valid(1'b0),
      .dur_rd_slot('0),
      .dur_rd_superseded(1'b0),
      .watched_issued(watched_issued),
      .watched_busy(watched_busy),
      .watched_record(),
      .pairing_idle(pairing_idle)
  );

  // Lemmas that make the property inductive. Every op between the tracker's output register
  // and the end of its retire holds its own entry, no two entries hold one LPA, and an op waiting
  // to issue has marked every entry of its LPA, or sees it as the last pick.
  typedef logic [HZ_W-1:0] hz_t;

  logic [ENTRIES+1:0] owner_valid;
  hz_t owner_hz[ENTRIES+2];
  lpa_t owner_lpa[ENTRIES+2];
  logic owners_placed;
  logic owners_apart;
  logic entries_apart;
  logic issue_marked;
  logic last_placed;
  logic watched_held;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [PTR_W-1:0] at;
      at = head_q + PTR_W'(i);
      owner_valid[i] = (PTR_W + 1)'(i) < count_q;
      owner_hz[i] = held_q[at].hz;
      owner_lpa[i] = held_q[at].lpa;
    end
    owner_valid[ENTRIES] = map_req_valid;
    owner_hz[ENTRIES] = map_req.hz;
    owner_lpa[ENTRIES] = map_req.lpa;
    owner_valid[ENTRIES+1] = map_rsp_valid;
    owner_hz[ENTRIES+1] = map_rsp.hz;
    owner_lpa[ENTRIES+1] = map_rsp.lpa;

    owners_placed = 1'b1;
    owners_apart = 1'b1;
    watched_held = map_rsp_valid && map_rsp.lpa == watched_lpa;
    for (int i = 0; i < ENTRIES + 2; i++) begin
      if (owner_valid[i]) begin
        owners_placed &= (owner_hz[i] < hz_t'(ENTRIES)) && cam_valid[owner_hz[i][PTR_W-1:0]] &&
            (cam_lpa[owner_hz[i][PTR_W-1:0]] == owner_lpa[i]);
        for (int j = i + 1; j < ENTRIES + 2; j++) begin
          owners_apart &= !owner_valid[j] || (owner_hz[i] != owner_hz[j]);
        end
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      watched_held |= owner_valid[i] && (owner_lpa[i] == watched_lpa);
    end

    entries_apart = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = e + 1; f < ENTRIES; f++) begin
        entries_apart &= !(cam_valid[e] && cam_valid[f] && cam_lpa[e] == cam_lpa[f]);
      end
    end

    issue_marked = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        issue_marked &= !(issue_valid[s] && cam_valid[e] && cam_lpa[e] == issue_lpa[s]) ||
            issue_match[s][e] || (last_valid && last_mask[e]);
      end
    end

    last_placed = last_valid ? ((last_mask & (last_mask - 1'b1)) == '0 && last_mask != '0 && (last_mask & ~cam_valid) == '0) : (last_mask == '0);
    for (int e = 0; e < ENTRIES; e++) begin
      last_placed &= !(last_valid && last_mask[e]) || (cam_lpa[e] == last_lpa);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (count_q <= (PTR_W + 1)'(ENTRIES));
      assert (tail_q == head_q + PTR_W'(count_q));
      assert (owners_placed);
      assert (owners_apart);
      assert (entries_apart);
      assert (issue_marked);
      assert (last_placed);
      assert (watched_issued == watched_held);
      assert (pairing_idle);
    end
  end

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // requests held with a stable payload until taken
  logic trim_wait_q;
  logic cq_wait_q;
  logic gq_wait_q;
  logic rq_wait_q;
  map_req_t trim_req_q;
  map_req_t cq_req_q;
  map_req_t gq_req_q;
  map_req_t rq_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_wait_q <= 1'b0;
      cq_wait_q <= 1'b0;
      gq_wait_q <= 1'b0;
      rq_wait_q <= 1'b0;
    end else begin
      trim_wait_q <= trim_valid && !trim_ready;
      cq_wait_q <= cq_valid && !cq_ready;
      gq_wait_q <= gq_valid && !gq_ready;
      rq_wait_q <= rq_valid && !rq_ready;
    end
  end

  always_ff @(posedge clk) begin
    trim_req_q <= trim_req;
    cq_req_q <= cq_req;
    gq_req_q <= gq_req;
    rq_req_q <= rq_req;
  end

  // replays run before the mount, every other source after it
  logic mounted_q;
  logic dump_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mounted_q <= 1'b0;
      dump_active_q <= 1'b0;
    end else begin
      mounted_q <= mounted;
      dump_active_q <= dump_active;
    end
  end

  // the tracker reads only the op, source and LPA of a request, so the rest is zero
  function automatic logic bare(map_req_t req);
    return req.hz == '0 && req.slot == '0 && req.gc_slot == '0 && req.ppa == '0 &&
        req.expected == '0 && req.dest == '0 && req.cmd_id == '0 && !req.trim_last;
  endfunction

  always_comb begin
    assume (rst_n == !first_q);
    assume (watched_lpa < LPA_W'(Cfg.lpas));
    assume (bare(host_req) && bare(trim_req) && bare(cq_req) && bare(gq_req) && bare(rq_req));

    if (trim_wait_q) begin
      assume (trim_valid && trim_req == trim_req_q);
    end
    if (cq_wait_q) begin
      assume (cq_valid && cq_req == cq_req_q);
    end
    if (gq_wait_q) begin
      assume (gq_valid && gq_req == gq_req_q);
    end
    if (rq_wait_q) begin
      assume (rq_valid && rq_req == rq_req_q);
    end

    // intake pushes an admitted host op only while the tracker takes it
    assume (!host_valid || host_ready);
    assume (host_req.op == MOP_INSTALL || host_req.op == MOP_LOOKUP);
    assume (host_req.src == MSRC_HOST);
    assume (trim_req.op == MOP_TRIM && trim_req.src == MSRC_TRIM);
    assume (cq_req.op == MOP_COMMIT);
    assume (cq_req.src == MSRC_COMMIT || (cq_req.src == MSRC_DUMP && dump_active));
    assume (gq_req.op == MOP_GC_CHECK || gq_req.op == MOP_REMAP);
    assume (gq_req.src == MSRC_GC);
    assume (rq_req.op == MOP_REPLAY && rq_req.src == MSRC_REPLAY);
    assume (host_req.lpa < LPA_W'(Cfg.lpas) && trim_req.lpa < LPA_W'(Cfg.lpas) &&
            cq_req.lpa < LPA_W'(Cfg.lpas) && gq_req.lpa < LPA_W'(Cfg.lpas) &&
            rq_req.lpa < LPA_W'(Cfg.lpas));
    assume (range_next < LPA_W'(Cfg.lpas));
    assume (range_end <= (LPA_W + 1)'(Cfg.lpas));
    assume (lock_req_seg < SEG_W'(Cfg.lpas / Cfg.segment_entries));
    assume (!lock_release || lock_granted);

    assume (!rq_valid || !mounted);
    assume (!(cq_valid || gq_valid) || mounted);
    assume (!(host_valid || trim_valid) || (mounted && !dump_active));
    assume (!mounted_q || mounted);
    assume (!dump_active_q || dump_active);
  end

  // reachability: two ops on the watched LPA one after the other, and a second op waiting
  logic second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
    end else if (map_rsp_valid && map_rsp.lpa == watched_lpa) begin
      second_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (second_q && map_req_valid && map_req_ready && map_req.lpa == watched_lpa);
      cover (watched_busy && map_req_valid && map_req.lpa != watched_lpa && cq_valid && !cq_ready &&
             cq_req.lpa == watched_lpa);
    end
  end

endmodule
