module ppl_map_fv_top
  import ppl_pkg::*;
#(
    localparam ppl_cfg_t Cfg = ppl_fv_pkg::PPL_CFG_MAP_PROOF,
    localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES),
    localparam int unsigned BEAT_W = AXI_ADDR_W - BEAT_SHIFT,
    localparam int unsigned WORD_W = $clog2(BEAT_BYTES / (ENTRY_W / 8))
) (
    input logic clk,
    input logic rst_n,

    input logic map_req_valid,
    input map_req_t map_req,
    input logic mounted,
    input logic dump_active,
    input entry_t dur_rd_data,
    input logic dur_rd_superseded,
    input logic record_free,
    input logic frd_req_ready,
    input logic delta_credit,

    input logic ar_free,
    input logic aw_free,
    input logic w_free,
    input logic r_free,
    input entry_t r_data_free,
    input logic [1:0] r_resp_free,
    input logic land_free,
    input logic b_free,
    input logic [1:0] b_resp_free
);

  // constants of one run: the watched LPA, the map base and the entry in memory at reset
  lpa_t watched_lpa;
  logic [AXI_ADDR_W-1:0] map_base;
  entry_t init_entry;
  logic [63:0] const_a;
  logic [63:0] const_b;

  ppl_fv_anyconst u_const_a (.value(const_a));
  ppl_fv_anyconst u_const_b (.value(const_b));

  assign watched_lpa = const_a[LPA_W-1:0];
  assign init_entry = const_a[63:32];
  assign map_base = const_b[AXI_ADDR_W-1:0];

  logic map_req_ready;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  axi_req_t dram_req;
  axi_rsp_t dram_rsp;
  logic delta_valid;
  logic replay_written;
  logic dur_rd_valid;
  slot_t dur_rd_slot;

  ppl_map_fv_dut u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp),
      .map_base(map_base),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_data(dur_rd_data),
      .dur_rd_superseded(dur_rd_superseded),
      .frd_req_ready(frd_req_ready),
      .delta_valid(delta_valid),
      .delta_credit(delta_credit),
      .replay_written(replay_written)
  );

  // memory
  logic [BEAT_W-1:0] watched_beat;
  logic [WORD_W-1:0] watched_word;
  entry_t memory_entry;

  assign watched_beat = map_base[AXI_ADDR_W-1:BEAT_SHIFT] + BEAT_W'(watched_lpa >> WORD_W);
  assign watched_word = watched_lpa[WORD_W-1:0];

  ppl_map_fv_dram #(
      .READS (ppl_fv_pkg::MAP_DRAM_READS),
      .WRITES(ppl_fv_pkg::MAP_DRAM_WRITES)
  ) u_dram (
      .clk(clk),
      .rst_n(rst_n),
      .watched_beat(watched_beat),
      .watched_word(watched_word),
      .init_entry(init_entry),
      .entry(memory_entry),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp),
      .ar_free(ar_free),
      .aw_free(aw_free),
      .w_free(w_free),
      .r_free(r_free),
      .r_data_free(r_data_free),
      .r_resp_free(r_resp_free),
      .land_free(land_free),
      .b_free(b_free),
      .b_resp_free(b_resp_free)
  );

  // property
  logic watched_busy;
  logic watched_record;

  ppl_map_stale_props #(
      .WRITES_AHEAD(ppl_fv_pkg::MAP_WRITES_AHEAD)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .watched_lpa(watched_lpa),
      .init_valid(1'b1),
      .init_entry(init_entry),
      .map_base(map_base),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_superseded(dur_rd_superseded),
      .watched_issued(),
      .pairing_idle(),
      .watched_busy(watched_busy),
      .watched_record(watched_record)
  );

  // The write buffer's record of the watched commit's slot is one free value for the whole op,
  // drawn at its issue, because the hazard tracker holds every op that could supersede the slot
  // until the commit retires. Records of other slots are free in every cycle.
  logic watched_take;
  logic record_q;

  assign watched_take = map_req_valid && map_req_ready && map_req.lpa == watched_lpa;

  always_ff @(posedge clk) begin
    if (watched_take) begin
      record_q <= record_free;
    end
  end

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // a request is held with a stable payload until taken
  logic req_wait_q;
  map_req_t req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q <= 1'b0;
    end else begin
      req_wait_q <= map_req_valid && !map_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    req_q <= map_req;
  end

  // replays run before the mount, every other op after it; the mount waits for every replay
  // write, and the dump and mount states never fall
  logic mounted_q;
  logic dump_active_q;
  logic [HZ_W+1:0] replays_q;
  logic replay_take;

  assign replay_take = map_req_valid && map_req_ready && map_req.op == MOP_REPLAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mounted_q <= 1'b0;
      dump_active_q <= 1'b0;
      replays_q <= '0;
    end else begin
      mounted_q <= mounted;
      dump_active_q <= dump_active;
      replays_q <= replays_q + (HZ_W + 2)'(replay_take) - (HZ_W + 2)'(replay_written);
    end
  end

  // deltas taken by the log writer and not yet credited back
  logic [7:0] deltas_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deltas_q <= '0;
    end else begin
      deltas_q <= deltas_q + 8'(delta_valid) - 8'(delta_credit);
    end
  end

  // the op and source pairs that the sources of the hazard tracker send
  logic op_known;

  always_comb begin
    case (map_req.op)
      MOP_LOOKUP, MOP_INSTALL: op_known = map_req.src == MSRC_HOST;
      MOP_TRIM: op_known = map_req.src == MSRC_TRIM;
      MOP_COMMIT: op_known = map_req.src == MSRC_COMMIT || (map_req.src == MSRC_DUMP && dump_active);
      MOP_GC_CHECK, MOP_REMAP: op_known = map_req.src == MSRC_GC;
      MOP_REPLAY: op_known = map_req.src == MSRC_REPLAY;
      default: op_known = 1'b0;
    endcase
  end

  // entries are drawn from tags of the configured slots, unmapped, and PPAs of one small
  // superblock range, which keeps every kind of match and mismatch
  function automatic logic small_entry(entry_t entry);
    return entry_is_unmapped(entry) || (entry[30:4] == '0);
  endfunction

  always_comb begin
    assume (rst_n == !first_q);
    assume (watched_lpa < LPA_W'(Cfg.lpas));
    assume (map_base[11:0] == '0);
    assume (small_entry(init_entry) && small_entry(r_data_free) && small_entry(dur_rd_data));
    assume (small_entry(map_req.ppa) && small_entry(map_req.expected));

    if (req_wait_q) begin
      assume (map_req_valid && map_req == req_q);
    end

    // requests as the hazard tracker sends them; the payload that only rides along is zero
    assume (op_known);
    assume (map_req.lpa < LPA_W'(Cfg.lpas));
    assume (map_req.slot < SLOT_W'(Cfg.slots));
    assume (map_req.hz < HZ_W'(Cfg.map_inflight));
    assume (map_req.gc_slot == '0 && map_req.dest == '0 && map_req.cmd_id == '0 && !map_req.trim_last);

    // the hazard tracker holds an op on the watched LPA while another is in flight, which the
    // hazard proof shows
    assume (!(map_req_valid && map_req_ready && map_req.lpa == watched_lpa && watched_busy));

    assume (!map_req_valid || (map_req.op == MOP_REPLAY) == !mounted);
    assume (!mounted_q || mounted);
    assume (mounted_q || !mounted || replays_q == '0);
    assume (!dump_active_q || dump_active);

    assume (!delta_credit || deltas_q != '0);

    assume (!watched_record || dur_rd_superseded == record_q);
  end

  // reachability: a commit and a remap that write the watched entry, a commit that misses it,
  // an install over a tag, and a dump commit that writes over the tag of another slot
  logic watched_rsp;

  assign watched_rsp = map_rsp_valid && map_rsp.lpa == watched_lpa && !map_rsp.error;

  always_comb begin
    if (rst_n) begin
      cover (watched_rsp && map_rsp.op == MOP_COMMIT && map_rsp.applied);
      cover (watched_rsp && map_rsp.op == MOP_COMMIT && !map_rsp.applied &&
             entry_is_tag(map_rsp.found));
      cover (watched_rsp && map_rsp.op == MOP_REMAP && map_rsp.applied);
      cover (watched_rsp && map_rsp.op == MOP_INSTALL && entry_is_tag(map_rsp.found));
      cover (watched_rsp && map_rsp.op == MOP_COMMIT && map_rsp.src == MSRC_DUMP &&
             map_rsp.applied && entry_is_tag(map_rsp.found) &&
             map_rsp.found != entry_from_tag(map_rsp.slot));
    end
  end

endmodule
