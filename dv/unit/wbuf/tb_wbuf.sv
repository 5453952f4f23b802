module tb_wbuf;
  import ppl_pkg::*;

  localparam ppl_cfg_t Cfg = PPL_CFG_TEST;
  localparam int SLOTS = Cfg.slots;
  localparam int GC_SLOTS = Cfg.gc_slots;
  localparam int HOST_STREAMS = Cfg.host_streams;
  localparam int LPAS = 48;
  localparam int UNITS = UNITS_PER_PAGE;
  localparam longint WATCHDOG = 900000;
  localparam unit_addr_t SLOT_BASE = 28'h0010000;
  localparam unit_addr_t GC_BASE = 28'h0020000;
  localparam unit_addr_t PAD_ADDR = 28'h0fff000;
  localparam int DUMP = int'(STREAM_DUMP);
  localparam int GC = int'(STREAM_GC);
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  typedef enum int {
    P_FREE,
    P_WQ,
    P_QUEUED,
    P_STRIPED,
    P_COMMIT_PENDING,
    P_COMMIT_SENT,
    P_COMMITTED
  } phase_e;

  typedef enum int {
    G_FREE,
    G_SENT,
    G_AT_FLASH,
    G_PROGRAMMED,
    G_REMAPPING
  } gc_phase_e;

  typedef enum int {
    OP_WRITE,
    OP_READ,
    OP_TRIM
  } op_e;

  typedef struct {
    op_e kind;
    int  lpa;
    int  stream;
    int  slot;
  } op_t;

  typedef struct {
    int slot;
    int lpa;
    longint due;
    bit lost;
  } install_t;

  typedef struct {
    int slot;
    longint due;
  } unpin_t;

  typedef struct {
    int stream;
    longint due;
  } place_t;

  typedef struct {
    int stripe;
    int sb;
    int page;
    int die;
    bit slc;
    bit gc;
    int stream;
    int count;
    int slots[UNITS];
    longint due;
    bit fail;
  } stripe_t;

  typedef struct {
    longint due;
    entry_t expected;
    bit snap;
    int slot;
    longint read_at;
  } dur_check_t;

  // a commit or a trim that found a tag, from its ledger read to its retire
  typedef struct {
    bit trim;
    map_req_t req;
    int lpa;
    int slot;
    longint read_at;
    bit superseded;
  } map_op_t;

  typedef struct {
    int slot;
    longint due;
  } follow_t;

  typedef struct {
    int gc_slot;
    longint due;
  } remap_t;

  // clock, reset and the unit
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic [31:0] idle_timeout;
  logic flush_req;
  logic [7:0] flush_stream;
  logic dump_mode;
  logic ledger_ready;
  logic sevt_valid;
  slot_evt_t sevt;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic unpin_valid;
  slot_t unpin_slot;
  logic wq_valid;
  slot_t wq_slot;
  logic [STREAM_W-1:0] wq_stream;
  logic dur_rd_valid;
  slot_t dur_rd_slot;
  entry_t dur_rd_data;
  logic dur_rd_superseded;
  logic snap_dur_rd_valid;
  slot_t snap_dur_rd_slot;
  entry_t snap_dur_rd_data;
  logic rel_valid;
  slot_t rel_slot;
  logic gcu_valid;
  logic gcu_ready;
  logic [GC_SLOT_W-1:0] gcu_gc_slot;
  lpa_t gcu_lpa;
  ppa_t gcu_old_ppa;
  logic gcu_last;
  logic gcd_valid;
  logic gcx_valid;
  logic [GC_SLOT_W-1:0] gcx_gc_slot;
  logic nrg_gc_drop_valid;
  logic close_req_valid;
  logic [STREAM_W-1:0] close_req_stream;
  logic [UNIT_W:0] close_req_live;
  logic close_gnt;
  logic [GC_SLOT_W-1:0] gcd_gc_slot;
  ppa_t gcd_ppa;
  logic place_req_valid;
  logic place_req_ready;
  place_req_t place_req;
  logic place_rsp_valid;
  place_rsp_t place_rsp;
  logic prg_req_valid;
  logic prg_req_ready;
  logic [FL_DATA_W-1:0] prg_req_data;
  logic prg_req_last;
  logic [2:0] prg_req_cls;
  logic prg_req_retry;
  logic prg_sts_valid;
  logic [FL_DATA_W-1:0] prg_sts_data;
  logic prg_sts_last;
  logic cq_valid;
  logic cq_ready;
  map_req_t cq_req;
  logic pend_add_valid;
  logic [SB_W-1:0] pend_add_sb;
  logic [UNIT_W:0] pend_add_count;
  logic pend_sub_valid;
  logic [SB_W-1:0] pend_sub_sb;
  logic [UNIT_W:0] pend_sub_count;
  logic pend_dec_valid;
  logic [SB_W-1:0] pend_dec_sb;
  logic [SLOT_W:0] live_slots;
  logic [SLOT_W:0] pending_commits;
  logic nrg_stripe_valid;
  logic [STREAM_W-1:0] nrg_stripe_stream;
  logic [UNIT_W:0] nrg_stripe_live;
  logic nrg_drop_valid;
  logic [STREAM_W-1:0] nrg_drop_stream;
  logic nrg_return_valid;
  logic [STREAM_W-1:0] nrg_return_stream;
  logic [UNIT_W:0] nrg_return_count;
  logic stripe_valid;
  logic [UNIT_W:0] stripe_live;

  ppl_wbuf #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .slot_base(SLOT_BASE),
      .gc_base(GC_BASE),
      .pad_addr(PAD_ADDR),
      .idle_timeout(idle_timeout),
      .flush_req(flush_req),
      .flush_stream(flush_stream),
      .dump_mode(dump_mode),
      .ledger_ready(ledger_ready),
      .sevt_valid(sevt_valid),
      .sevt(sevt),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .unpin_valid(unpin_valid),
      .unpin_slot(unpin_slot),
      .wq_valid(wq_valid),
      .wq_slot(wq_slot),
      .wq_stream(wq_stream),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_data(dur_rd_data),
      .dur_rd_superseded(dur_rd_superseded),
      .snap_dur_rd_valid(snap_dur_rd_valid),
      .snap_dur_rd_slot(snap_dur_rd_slot),
      .snap_dur_rd_data(snap_dur_rd_data),
      .rel_valid(rel_valid),
      .rel_slot(rel_slot),
      .gcu_valid(gcu_valid),
      .gcu_ready(gcu_ready),
      .gcu_gc_slot(gcu_gc_slot),
      .gcu_lpa(gcu_lpa),
      .gcu_old_ppa(gcu_old_ppa),
      .gcu_last(gcu_last),
      .gcd_valid(gcd_valid),
      .gcd_gc_slot(gcd_gc_slot),
      .gcd_ppa(gcd_ppa),
      .gcx_valid(gcx_valid),
      .gcx_gc_slot(gcx_gc_slot),
      .nrg_gc_drop_valid(nrg_gc_drop_valid),
      .close_req_valid(close_req_valid),
      .close_req_stream(close_req_stream),
      .close_req_live(close_req_live),
      .close_gnt(close_gnt),
      .place_req_valid(place_req_valid),
      .place_req_ready(place_req_ready),
      .place_req(place_req),
      .place_rsp_valid(place_rsp_valid),
      .place_rsp(place_rsp),
      .prg_req_valid(prg_req_valid),
      .prg_req_ready(prg_req_ready),
      .prg_req_data(prg_req_data),
      .prg_req_last(prg_req_last),
      .prg_req_cls(prg_req_cls),
      .prg_req_retry(prg_req_retry),
      .prg_sts_valid(prg_sts_valid),
      .prg_sts_data(prg_sts_data),
      .prg_sts_last(prg_sts_last),
      .cq_valid(cq_valid),
      .cq_ready(cq_ready),
      .cq_req(cq_req),
      .pend_add_valid(pend_add_valid),
      .pend_add_sb(pend_add_sb),
      .pend_add_count(pend_add_count),
      .pend_sub_valid(pend_sub_valid),
      .pend_sub_sb(pend_sub_sb),
      .pend_sub_count(pend_sub_count),
      .pend_dec_valid(pend_dec_valid),
      .pend_dec_sb(pend_dec_sb),
      .live_slots(live_slots),
      .pending_commits(pending_commits),
      .nrg_stripe_valid(nrg_stripe_valid),
      .nrg_stripe_stream(nrg_stripe_stream),
      .nrg_stripe_live(nrg_stripe_live),
      .nrg_drop_valid(nrg_drop_valid),
      .nrg_drop_stream(nrg_drop_stream),
      .nrg_return_valid(nrg_return_valid),
      .nrg_return_stream(nrg_return_stream),
      .nrg_return_count(nrg_return_count),
      .stripe_valid(stripe_valid),
      .stripe_live(stripe_live)
  );

  // run state
  int errors = 0;
  longint cycle = 0;
  bit running = 1'b0;

  function automatic void fail(string what);
    errors++;
    $display("ERROR @%0d: %s", cycle, what);
    if (errors > 20) begin
      $fatal(1, "tb_wbuf: too many errors");
    end
  endfunction

  // reference model of every slot, written from the ledger rules
  phase_e phase[SLOTS];
  int lpa_of[SLOTS];
  entry_t durable_of[SLOTS];
  int queue_stream[SLOTS];
  bit superseded[SLOTS];
  int pins[SLOTS];
  longint installed_at[SLOTS];
  entry_t expect_ppa[SLOTS];
  bit expect_dump[SLOTS];
  int expect_sb[SLOTS];
  int commit_count[SLOTS];
  entry_t lpa_map[LPAS];
  int pool[$];
  int buffered[8];
  int closed_live[8];
  int lost_units[8];
  int buffered_seen[8];

  // The ledger's superseded flag of each slot, set by an inherit or a trim and cleared by the
  // commit or the drop, each stamped with the cycle of its event. A read checked after its slot
  // was written again takes the record of the slot's previous write.
  longint sup_set_at[SLOTS];
  longint sup_clear_at[SLOTS];
  bit sup_dropped[SLOTS];
  longint fresh_at[SLOTS];
  longint last_set_at[SLOTS];
  longint last_clear_at[SLOTS];
  bit last_dropped[SLOTS];

  // reference model of the gc units
  gc_phase_e gc_phase[GC_SLOTS];
  int gc_lpa[GC_SLOTS];
  int gc_first[GC_SLOTS];
  int gc_index[GC_SLOTS];
  int gc_size[GC_SLOTS];
  bit gc_failed[GC_SLOTS];
  bit gc_sent_in_dump[GC_SLOTS];
  ppa_t gc_expect_ppa[GC_SLOTS];
  int gc_sb[GC_SLOTS];
  int gc_pool[$];
  int gc_sending[$];

  // stimulus knobs, changed by the sequence on the falling edge
  bit random_writes;
  bit random_reads;
  bit random_trims;
  bit gc_on;
  bit commit_errors;
  bit failing_lpa[LPAS];
  int write_pct;
  int read_pct;
  int trim_pct;
  int commit_pct;
  int cq_ready_pct;
  int place_ready_pct;
  int close_gnt_pct = 40;
  int close_grants[$];
  int n_close_grants;
  int prg_ready_pct;
  int fail_pct;
  int force_fail;
  int hold_slot;
  bit lose_next_write;
  int commit_gap;
  op_t directed[$];
  int last_write_slot;

  // model queues
  install_t installs[$];
  unpin_t unpins[$];
  map_req_t commits[$];
  remap_t remaps[$];
  place_t placing[$];
  stripe_t at_flash[$];
  dur_check_t dur_checks[$];
  map_op_t in_map[$];
  follow_t follow_reads[$];
  int urgent_slot;
  longint urgent_set_at;
  longint urgent_from;
  longint urgent_to;
  longint urgent_gap;
  int place_stream[int];
  int place_total;
  int pending_sb[int];
  int added_sb[int];
  int programmed_sb[int];
  int expect_dec[int];
  int error_pending[int];
  int expect_sub[$];
  int expect_return[$];
  bit stripe_busy[256];
  longint dump_since;
  bit first_access;
  bit close_req_before;
  bit dump_mode_before;

  // flash request being received
  bit receiving;
  bit receiving_before;
  int beat;
  fl_req_hdr_t header;
  logic header_retry;
  logic header_nrg_valid;
  int header_nrg_stream;
  int header_nrg_live;
  fl_req_unit_t unit_beats[UNITS];

  // counters
  int n_installs;
  int n_releases;
  int n_stripes;
  int n_gc_stripes;
  int n_gc_retries;
  int n_gc_dropped;
  int install_hold = 0;
  int gc_drop_pulses;
  int gc_drop_expected;
  int gc_dropped_of[GC_SLOTS];
  int gc_drop_claims[int];
  longint dump_ended = -1;
  int n_fails;
  int n_hits;
  int n_misses;
  int n_errors;
  int n_dump_hits;
  int n_dump_misses;
  int n_twice;
  int n_drops_seen;
  int n_flag_checks;
  int n_reused_reads;
  int n_urgent;
  int n_event_last;
  int n_event_prior;
  int n_unpin_last;
  int n_unpin_prior;
  int n_remaps;
  int n_pads;
  int n_dur_checks;
  int n_lost;
  int n_dump_closes;
  int last_installed;
  longint last_stripe_at;
  int last_stripe_count;
  int last_stripe_stream;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic int key_of(int sb, int page, int die);
    return (sb << 20) | (page << 8) | die;
  endfunction

  function automatic void count_change(ref int counts[int], input int key, input int delta);
    if (counts.exists(key)) begin
      counts[key] += delta;
    end else begin
      counts[key] = delta;
    end
  endfunction

  function automatic void model_reset();
    close_grants.delete();
    for (int s = 0; s < SLOTS; s++) begin
      phase[s] = P_FREE;
      superseded[s] = 1'b0;
      pins[s] = 0;
      commit_count[s] = 0;
      sup_set_at[s] = NEVER;
      sup_clear_at[s] = NEVER;
      sup_dropped[s] = 1'b0;
      fresh_at[s] = 0;
      last_set_at[s] = NEVER;
      last_clear_at[s] = NEVER;
      last_dropped[s] = 1'b0;
    end
    pool.delete();
    for (int s = 0; s < SLOTS; s++) begin
      pool.push_back(s);
    end
    pool.shuffle();
    gc_pool.delete();
    for (int g = 0; g < GC_SLOTS; g++) begin
      gc_phase[g] = G_FREE;
      gc_pool.push_back(g);
    end
    gc_sending.delete();
    for (int l = 0; l < LPAS; l++) begin
      lpa_map[l] = chance(50) ? entry_from_ppa(ppa_t'($urandom_range(32'h3fff_ffff))) :
          ENTRY_UNMAPPED;
    end
    for (int s = 0; s < 8; s++) begin
      buffered[s] = 0;
      closed_live[s] = 0;
      lost_units[s] = 0;
    end
    installs.delete();
    unpins.delete();
    commits.delete();
    remaps.delete();
    placing.delete();
    at_flash.delete();
    dur_checks.delete();
    in_map.delete();
    follow_reads.delete();
    urgent_slot = -1;
    place_stream.delete();
    gc_drop_claims.delete();
    pending_sb.delete();
    added_sb.delete();
    programmed_sb.delete();
    expect_dec.delete();
    error_pending.delete();
    expect_sub.delete();
    expect_return.delete();
    for (int k = 0; k < 256; k++) begin
      stripe_busy[k] = 1'b0;
    end
    directed.delete();
    receiving = 1'b0;
    beat = 0;
  endfunction

  // drive defaults for every pushed input
  task automatic drive_idle();
    sevt_valid <= 1'b0;
    map_rsp_valid <= 1'b0;
    unpin_valid <= 1'b0;
    wq_valid <= 1'b0;
    dur_rd_valid <= 1'b0;
    snap_dur_rd_valid <= 1'b0;
    place_rsp_valid <= 1'b0;
    prg_sts_valid <= 1'b0;
    prg_sts_last <= 1'b0;
  endtask

  // superseded flag as seen by a ledger read issued in the cycle after the given one
  function automatic bit flag_at(int n, longint when);
    return sup_set_at[n] <= when && !(sup_clear_at[n] <= when);
  endfunction

  function automatic void flag_set(int n);
    if (sup_set_at[n] == NEVER) begin
      sup_set_at[n] = cycle;
    end
  endfunction

  // only a flag that was set changes when it is cleared
  function automatic void flag_clear(int n, longint when, bit by_drop);
    if (sup_set_at[n] != NEVER && sup_clear_at[n] == NEVER) begin
      sup_clear_at[n] = when;
      sup_dropped[n]  = by_drop;
    end
  endfunction

  function automatic string stamp(longint at);
    return (at == NEVER) ? "never" : $sformatf("%0d", at);
  endfunction

  function automatic void follow_read(int n, int low, int high);
    follow_reads.push_back('{slot: n, due: cycle + longint'(rand_range(low, high))});
  endfunction

  // one install, read, trim or commit per cycle, as the map pipeline would retire them
  function automatic void map_install(output slot_evt_t event_out, input install_t item);
    entry_t found;
    int n;
    n = item.slot;
    found = lpa_map[item.lpa];
    event_out = '0;
    event_out.kind = SEV_INSTALL;
    event_out.slot = slot_t'(n);
    event_out.lpa = lpa_t'(item.lpa);
    if (entry_is_tag(found)) begin
      int s;
      s = int'(entry_slot(found));
      event_out.inherit = 1'b1;
      event_out.superseded = slot_t'(s);
      durable_of[n] = durable_of[s];
      superseded[s] = 1'b1;
      flag_set(s);
      follow_read(s, 1, 2);
      // the waiting commit of the slot reads its flag as soon after the install as the map can
      if (commits.size() != 0 && int'(commits[0].slot) == s && (commit_gap > 0 || chance(70))) begin
        urgent_slot = s;
        urgent_set_at = cycle;
        urgent_from = cycle + longint'((commit_gap > 0) ? commit_gap : rand_range(1, 2));
        urgent_to = urgent_from + 1;
      end
    end else begin
      event_out.durable = found;
      durable_of[n] = found;
    end
    lpa_map[item.lpa] = entry_from_tag(slot_t'(n));
    lpa_of[n] = item.lpa;
    phase[n] = P_QUEUED;
    commit_count[n] = 0;
    installed_at[n] = cycle;
    last_installed = n;
    n_installs++;
    // the write completion holds a pin until it transfers
    pins[n] = 1;
    unpins.push_back('{slot: n, due: cycle + longint'(rand_range(1, 40))});
  endfunction

  // An install dropped after a fatal DRAM error writes nothing and completes without a pin. Its
  // slot stays out of the pool, because the block then waits for reset.
  function automatic void map_install_lost(output slot_evt_t event_out, output map_rsp_t rsp,
                                           input install_t item);
    int n;
    n = item.slot;
    event_out = '0;
    event_out.kind = SEV_ERROR;
    event_out.slot = slot_t'(n);
    event_out.lpa = lpa_t'(item.lpa);
    rsp = '0;
    rsp.op = MOP_INSTALL;
    rsp.src = MSRC_HOST;
    rsp.lpa = lpa_t'(item.lpa);
    rsp.slot = slot_t'(n);
    rsp.error = 1'b1;
    phase[n] = P_FREE;
    lost_units[queue_stream[n]]++;
    n_lost++;
  endfunction

  function automatic bit map_read(output slot_evt_t event_out, input int lpa);
    entry_t found;
    found = lpa_map[lpa];
    event_out = '0;
    if (!entry_is_tag(found)) begin
      return 1'b0;
    end
    event_out.kind = SEV_PIN;
    event_out.slot = entry_slot(found);
    pins[int'(entry_slot(found))]++;
    unpins.push_back('{slot: int'(entry_slot(found)), due: cycle + longint'(rand_range(1, 60))});
    return 1'b1;
  endfunction

  // A trim that finds a tag reads the slot's durable entry first and retires three cycles later.
  // One that finds none only clears the entry.
  function automatic bit map_trim_start(output map_op_t op, input int lpa);
    entry_t found;
    found = lpa_map[lpa];
    op = '{trim: 1'b1, req: '0, lpa: lpa, slot: 0, read_at: cycle, superseded: 1'b0};
    if (!entry_is_tag(found)) begin
      lpa_map[lpa] = ENTRY_UNMAPPED;
      return 1'b0;
    end
    op.slot = int'(entry_slot(found));
    return 1'b1;
  endfunction

  function automatic void map_trim_retire(output slot_evt_t event_out, input map_op_t op);
    lpa_map[op.lpa] = ENTRY_UNMAPPED;
    event_out = '0;
    event_out.kind = SEV_TRIM_TAG;
    event_out.slot = slot_t'(op.slot);
    superseded[op.slot] = 1'b1;
    flag_set(op.slot);
    follow_read(op.slot, 1, 2);
  endfunction

  // Only a host commit can be answered with a DRAM error, and its slot goes to the dump queue. A
  // dump commit is decided by the slot's superseded flag, read with its durable entry, and a host
  // commit by the map entry.
  function automatic void map_commit(output slot_evt_t event_out, output map_rsp_t rsp,
                                     input map_op_t op);
    map_req_t req;
    int n;
    bit dump;
    bit hit;
    req = op.req;
    n = int'(req.slot);
    dump = req.src == MSRC_DUMP;
    event_out = '0;
    event_out.slot = req.slot;
    rsp = '0;
    rsp.op = MOP_COMMIT;
    rsp.src = req.src;
    rsp.lpa = req.lpa;
    rsp.slot = req.slot;
    if (phase[n] != P_COMMIT_SENT) begin
      fail($sformatf("commit answered for slot %0d in phase %s", n, phase[n].name()));
    end
    commit_count[n]++;
    if (commit_count[n] > 2) begin
      fail($sformatf("slot %0d committed %0d times", n, commit_count[n]));
    end
    n_twice += int'(commit_count[n] == 2);
    if (!dump && (commit_errors || failing_lpa[int'(req.lpa)])) begin
      event_out.kind = SEV_ERROR;
      rsp.error = 1'b1;
      // a commit that saw an error is neither a hit nor a miss, so its superblock stays pending
      count_change(error_pending, expect_sb[n], 1);
      n_errors++;
      phase[n] = P_QUEUED;
      queue_stream[n] = DUMP;
      expect_return.push_back((DUMP << 8) | 1);
      return;
    end
    if ((lpa_map[int'(req.lpa)] == entry_from_tag(req.slot)) == flag_at(n, op.read_at - 1)) begin
      fail($sformatf("testbench map and flag record of slot %0d disagree", n));
    end
    hit = dump ? !op.superseded : lpa_map[int'(req.lpa)] == entry_from_tag(req.slot);
    if (hit) begin
      lpa_map[int'(req.lpa)] = req.ppa;
      event_out.kind = SEV_COMMIT_HIT;
      rsp.applied = 1'b1;
      n_hits++;
      n_dump_hits += int'(dump);
    end else begin
      event_out.kind = SEV_COMMIT_MISS;
      n_misses++;
      n_dump_misses += int'(dump);
    end
    phase[n] = P_COMMITTED;
    count_change(expect_dec, expect_sb[n], 1);
    flag_clear(n, cycle, 1'b0);
    follow_read(n, 1, 2);
  endfunction

  // checks of a complete program request against the model
  function automatic void flash_request_done(input logic [2:0] cls);
    stripe_t stripe;
    int key;
    int stream;
    bit padding;
    key = key_of(int'(header.block), int'(header.page), int'(header.die));
    if (!place_stream.exists(key)) begin
      fail($sformatf(
           "program to a position that was never placed: sb %0d page %0d die %0d",
           header.block,
           header.page,
           header.die
           ));
      return;
    end
    stream = place_stream[key];
    place_stream.delete(key);
    stripe.stripe = int'(header.op_id);
    stripe.sb = int'(header.block);
    stripe.page = int'(header.page);
    stripe.die = int'(header.die);
    stripe.slc = header.slc;
    stripe.gc = stream == GC;
    stripe.stream = stream;
    stripe.count = 0;
    if (header.unit_count != 5'(UNITS)) begin
      fail("program header does not carry sixteen units");
    end
    if (header.op != (header.slc ? FOP_SLC_PROGRAM : FOP_PROGRAM)) begin
      fail("program op does not match its mode");
    end
    if (header.slc != (stream == DUMP)) begin
      fail("program mode does not follow the placement");
    end
    if (cls != ((stream == DUMP) ? FCLS_LOG : (stream == GC) ? FCLS_GC : FCLS_HOST_PROG)) begin
      fail($sformatf("program class %0d for stream %0d", cls, stream));
    end
    if (int'(header.op_id) >= 256 || stripe_busy[int'(header.op_id)]) begin
      fail($sformatf("stripe %0d reused while at the flash", header.op_id));
    end
    padding = 1'b0;
    for (int i = 0; i < UNITS; i++) begin
      if (int'(unit_beats[i].unit) != i) begin
        fail($sformatf("unit beat %0d carries unit %0d", i, unit_beats[i].unit));
      end
      if (!unit_beats[i].spare_valid) begin
        padding = 1'b1;
        n_pads++;
        if (unit_beats[i].addr != PAD_ADDR) begin
          fail($sformatf("pad unit address %0h", unit_beats[i].addr));
        end
      end else if (padding) begin
        fail("data unit after a pad unit");
      end else if (stripe.gc) begin
        int g;
        g = int'(unit_beats[i].addr) - int'(GC_BASE);
        if (g < 0 || g >= GC_SLOTS) begin
          fail($sformatf("unit address %0h is not a gc slot", unit_beats[i].addr));
          continue;
        end
        if (gc_phase[g] != G_SENT || gc_index[g] != i
            || (i > 0 && gc_first[g] != stripe.slots[0])) begin
          fail($sformatf("gc slot %0d out of its group as unit %0d", g, i));
        end
        if (int'(unit_beats[i].spare_lpa) != gc_lpa[g]) begin
          fail($sformatf(
               "gc slot %0d spare lpa %0d, model %0d", g, unit_beats[i].spare_lpa, gc_lpa[g]));
        end
        if (dump_mode && gc_sent_in_dump[g]) begin
          fail($sformatf("gc slot %0d sent in dump mode formed a stripe", g));
        end
        gc_phase[g] = G_AT_FLASH;
        stripe.slots[stripe.count] = g;
        stripe.count++;
      end else begin
        int n;
        n = int'(unit_beats[i].addr) - int'(SLOT_BASE);
        if (n < 0 || n >= SLOTS) begin
          fail($sformatf("unit address %0h is not a slot", unit_beats[i].addr));
          continue;
        end
        if (phase[n] != P_QUEUED) begin
          fail($sformatf("slot %0d programmed in phase %s", n, phase[n].name()));
        end
        if (int'(unit_beats[i].spare_lpa) != lpa_of[n]) begin
          fail($sformatf("slot %0d spare lpa %0d, model %0d", n, unit_beats[i].spare_lpa, lpa_of[n]
               ));
        end
        if (stream != DUMP && queue_stream[n] != stream) begin
          fail($sformatf(
               "slot %0d of stream %0d in a stripe of stream %0d", n, queue_stream[n], stream));
        end
        if (stripe.count > 0 && queue_stream[n] != queue_stream[stripe.slots[0]]) begin
          fail("one stripe holds slots of two queues");
        end
        phase[n] = P_STRIPED;
        stripe.slots[stripe.count] = n;
        stripe.count++;
      end
    end
    if (stripe.count == 0) begin
      fail("program with no data unit");
    end
    if (stripe.gc && stripe.count != gc_size[stripe.slots[0]]) begin
      fail("gc stripe does not hold exactly its group");
    end

    // every host or dump stripe was granted its close, with the stream of its slots and its units
    if (!stripe.gc && stripe.count != 0) begin
      int found;
      int key;
      found = -1;
      key   = (queue_stream[stripe.slots[0]] << 8) | stripe.count;
      foreach (close_grants[i]) begin
        if (found < 0 && close_grants[i] == key) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "stripe of stream %0d with %0d units programmed without a granted close",
             queue_stream[stripe.slots[0]],
             stripe.count
             ));
      end else begin
        close_grants.delete(found);
      end
    end
    count_change(programmed_sb, stripe.sb, stripe.count);
    if (!added_sb.exists(stripe.sb) || added_sb[stripe.sb] < programmed_sb[stripe.sb]) begin
      fail($sformatf("superblock %0d programmed beyond its pending add", stripe.sb));
    end
    stripe_busy[stripe.stripe] = 1'b1;
    stripe.due = cycle + longint'(rand_range(4, 90));
    if (force_fail > 0) begin
      stripe.fail = 1'b1;
      force_fail--;
    end else begin
      stripe.fail = chance(fail_pct);
    end
    at_flash.push_back(stripe);
    n_stripes++;
    n_gc_stripes += int'(stripe.gc);

    // a failed gc program comes back as a retry, which the scheduler charges to the debt again
    if (header_retry != (stripe.gc && stripe.count > 0 && gc_failed[stripe.slots[0]])) begin
      fail($sformatf(
           "program retry flag %0d for a %s stripe", header_retry, stripe.gc ? "gc" : "host"));
    end
    n_gc_retries += int'(header_retry);
    last_stripe_at = cycle;
    last_stripe_count = stripe.count;
    last_stripe_stream = stream;
  endfunction

  function automatic void flash_status(input stripe_t stripe);
    stripe_busy[stripe.stripe] = 1'b0;
    if (stripe.fail) begin
      n_fails++;
      expect_sub.push_back((stripe.sb << 8) | stripe.count);
      if (!stripe.gc) begin
        expect_return.push_back((stripe.stream << 8) | stripe.count);
      end
    end
    for (int i = 0; i < stripe.count; i++) begin
      int   n;
      ppa_t ppa;
      n = stripe.slots[i];
      ppa.sb = SB_W'(stripe.sb);
      ppa.page = PAGE_W'(stripe.page);
      ppa.die = DIE_W'(stripe.die);
      ppa.unit = UNIT_W'(i);
      if (stripe.gc) begin
        gc_phase[n] = stripe.fail ? G_SENT : G_PROGRAMMED;
        gc_failed[n] = gc_failed[n] || stripe.fail;
        gc_expect_ppa[n] = ppa;
        gc_sb[n] = stripe.sb;
      end else if (stripe.fail) begin
        phase[n] = P_QUEUED;
        queue_stream[n] = stripe.stream;
      end else begin
        phase[n] = P_COMMIT_PENDING;
        expect_ppa[n] = entry_from_ppa(ppa);
        expect_dump[n] = stripe.stream == DUMP;
        expect_sb[n] = stripe.sb;
      end
    end
  endfunction

  function automatic void check_commit(input map_req_t req);
    int n;
    n = int'(req.slot);
    if (n >= SLOTS) begin
      fail($sformatf("commit for slot %0d", n));
      return;
    end
    if (phase[n] != P_COMMIT_PENDING) begin
      fail($sformatf("commit for slot %0d in phase %s", n, phase[n].name()));
    end
    if (req.op != MOP_COMMIT || req.src != (expect_dump[n] ? MSRC_DUMP : MSRC_COMMIT)) begin
      fail($sformatf("commit for slot %0d has op %0d src %0d", n, req.op, req.src));
    end
    if (int'(req.lpa) != lpa_of[n] || req.ppa != expect_ppa[n]) begin
      fail($sformatf(
           "commit for slot %0d: lpa %0d ppa %h, model lpa %0d ppa %h",
           n,
           req.lpa,
           req.ppa,
           lpa_of[n],
           expect_ppa[n]
           ));
    end
    phase[n] = P_COMMIT_SENT;
  endfunction

  function automatic void check_programmed_gc(int g, ppa_t ppa);
    if (g >= GC_SLOTS || gc_phase[g] != G_PROGRAMMED) begin
      fail($sformatf("gc slot %0d reported programmed out of turn", g));
      return;
    end
    if (ppa != gc_expect_ppa[g]) begin
      fail($sformatf("gc slot %0d programmed at %h, model %h", g, ppa, gc_expect_ppa[g]));
    end
    gc_phase[g] = G_REMAPPING;
    remaps.push_back('{gc_slot: g, due: cycle + longint'(rand_range(2, 40))});
  endfunction

  function automatic void check_release(input int n);
    if (n >= SLOTS) begin
      fail($sformatf("release of slot %0d", n));
      return;
    end
    n_releases++;
    if (pins[n] != 0) begin
      fail($sformatf("slot %0d released with %0d pins", n, pins[n]));
    end
    if (!(phase[n] == P_COMMITTED || (phase[n] == P_QUEUED && superseded[n]))) begin
      fail($sformatf(
           "slot %0d released in phase %s, superseded %0d", n, phase[n].name(), superseded[n]));
    end
    phase[n] = P_FREE;
    superseded[n] = 1'b0;
    pool.push_back(n);
  endfunction

  function automatic void pend_change(int sb, int delta);
    count_change(pending_sb, sb, delta);
    if (pending_sb[sb] < 0) begin
      fail($sformatf("superblock %0d pending count below zero", sb));
    end
  endfunction

  function automatic void buffered_change(int stream, int delta, string why);
    buffered[stream] += delta;
    if (buffered[stream] < 0) begin
      fail($sformatf("stream %0d buffered count below zero after %s", stream, why));
    end
  endfunction

  // map port state of the current edge
  int event_lpa;
  int event_sup_slot;

  function automatic bit lpa_busy(int lpa);
    foreach (in_map[i]) begin
      if (in_map[i].lpa == lpa) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // an installed slot that no event of this edge supersedes
  function automatic bit readable(int n);
    return phase[n] != P_FREE && phase[n] != P_WQ && installed_at[n] < cycle && n != event_sup_slot;
  endfunction

  task automatic map_port_read(int n);
    dur_rd_valid <= 1'b1;
    dur_rd_slot  <= slot_t'(n);
    dur_checks.push_back('{due: cycle + 3, expected: durable_of[n], snap: 1'b0, slot: n,
                         read_at: cycle});
  endtask

  // all models, sampled and driven on the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_wbuf: watchdog expired at cycle %0d", cycle);
    end
    if (!rst_n || !running) begin
      drive_idle();
      place_req_ready <= 1'b0;
      close_gnt <= 1'b0;
      prg_req_ready <= 1'b0;
      cq_ready <= 1'b0;
      gcu_valid <= 1'b0;
      // reads in the first cycle after reset; they are always accepted
      if (first_access) begin
        dur_rd_valid <= 1'b1;
        dur_rd_slot <= '0;
        snap_dur_rd_valid <= 1'b1;
        snap_dur_rd_slot <= slot_t'(SLOTS - 1);
      end
    end else begin
      slot_evt_t event_out;
      map_rsp_t rsp_out;
      bit have_event;
      bit have_rsp;
      drive_idle();
      have_event = 1'b0;
      have_rsp   = 1'b0;

      // units still to reach a stripe, before this edge's reports
      for (int s = 0; s < 8; s++) begin
        buffered_seen[s] = buffered[s] - closed_live[s] - lost_units[s];
      end

      // drops, whose pop was two cycles ago, and pops, which are followed by reads of their slot
      if (dut.u_ledger.pop_done_valid && !dut.u_ledger.pop_done_live) begin
        int n;
        n = int'(dut.u_ledger.pop_done_slot);
        n_drops_seen++;
        if (n >= SLOTS || phase[n] != P_QUEUED || !superseded[n]) begin
          fail($sformatf("slot %0d dropped at its pop, though not superseded", n));
        end else begin
          flag_clear(n, cycle - 2, 1'b1);
        end
      end
      if (dut.u_ledger.u_pop && int'(dut.u_ledger.pop_slot) < SLOTS) begin
        int n;
        n = int'(dut.u_ledger.pop_slot);
        if (superseded[n] || chance(10)) begin
          follow_read(n, 0, 1);
        end
      end

      // durable reads due now, with the superseded flag as the record had it a cycle before
      for (int i = dur_checks.size() - 1; i >= 0; i--) begin
        if (dur_checks[i].due == cycle) begin
          entry_t seen;
          int n;
          n = dur_checks[i].slot;
          seen = dur_checks[i].snap ? snap_dur_rd_data : dur_rd_data;
          n_dur_checks++;
          if (seen !== dur_checks[i].expected) begin
            fail($sformatf(
                 "durable of slot %0d read %h, model %h (%s port)",
                 n,
                 seen,
                 dur_checks[i].expected,
                 dur_checks[i].snap ? "snapshot" : "map"
                 ));
          end
          if (!dur_checks[i].snap) begin
            longint prior_cycle;
            longint set_at;
            longint clear_at;
            bit dropped;
            bit expected;
            prior_cycle = dur_checks[i].read_at - 1;
            n_flag_checks++;
            if (dur_checks[i].read_at <= fresh_at[n]) begin
              set_at = last_set_at[n];
              clear_at = last_clear_at[n];
              dropped = last_dropped[n];
              n_reused_reads++;
            end else begin
              set_at = sup_set_at[n];
              clear_at = sup_clear_at[n];
              dropped = sup_dropped[n];
            end
            expected = set_at <= prior_cycle && !(clear_at <= prior_cycle);
            if (dur_rd_superseded !== expected) begin
              fail($sformatf(
                   "flag of slot %0d read %b, model %b (set %s, cleared %s, read at %0d)",
                   n,
                   dur_rd_superseded,
                   expected,
                   stamp(set_at),
                   stamp(clear_at),
                   dur_checks[i].read_at
                   ));
            end
            // reads that only a bypass of the newest two writes of a half can answer
            n_event_last += int'(set_at == prior_cycle || (clear_at == prior_cycle && !dropped));
            n_event_prior += int'(set_at == prior_cycle - 1
                || (clear_at == prior_cycle - 1 && !dropped));
            n_unpin_last += int'(clear_at == prior_cycle && dropped);
            n_unpin_prior += int'(clear_at == prior_cycle - 1 && dropped);
          end
          dur_checks.delete(i);
        end
      end

      // the flag of each commit read three cycles ago, which decides a dump commit
      foreach (in_map[i]) begin
        if (in_map[i].read_at + 3 == cycle) begin
          in_map[i].superseded = dur_rd_superseded;
        end
      end

      // releases
      if (rel_valid) begin
        check_release(int'(rel_slot));
      end

      // commit queue
      if (cq_valid && cq_ready) begin
        check_commit(cq_req);
        commits.push_back(cq_req);
      end
      cq_ready <= chance(cq_ready_pct);

      // gc units in, programmed gc units out
      if (gcu_valid && gcu_ready) begin
        gc_sent_in_dump[int'(gcu_gc_slot)] = dump_mode;
        void'(gc_sending.pop_front());
      end
      if (gcd_valid) begin
        check_programmed_gc(int'(gcd_gc_slot), gcd_ppa);
      end

      gc_drop_pulses += int'(nrg_gc_drop_valid);

      // a dump lets go of every gc stripe not yet handed to the scheduler, unit by unit
      if (gcx_valid) begin
        int g;
        int first;
        g = int'(gcx_gc_slot);
        first = gc_first[g];
        if (!dump_mode && !(dump_ended >= 0 && cycle < dump_ended + 200)) begin
          fail($sformatf("gc slot %0d let go outside a dump", g));
        end
        if (gc_phase[g] != G_SENT) begin
          fail($sformatf("gc slot %0d let go in phase %s", g, gc_phase[g].name()));
        end
        gc_dropped_of[first]++;
        if (gc_dropped_of[first] == gc_size[first]) begin
          gc_dropped_of[first] = 0;
          // its program cost leaves the debt here, unless a failure already took it out
          gc_drop_expected += int'(!gc_failed[first]);
        end
        gc_phase[g] = G_FREE;
        gc_pool.push_back(g);
        n_gc_dropped++;
      end
      if (gc_sending.size() == 0 && gc_on && chance(5)) begin
        int size;
        size = rand_range(1, UNITS);
        if (gc_pool.size() >= size) begin
          int first;
          first = gc_pool[0];
          for (int i = 0; i < size; i++) begin
            int g;
            g = gc_pool.pop_front();
            gc_phase[g] = G_SENT;
            gc_lpa[g] = rand_range(0, 32'h7fff_ffff);
            gc_first[g] = first;
            gc_index[g] = i;
            gc_size[g] = size;
            gc_failed[g] = 1'b0;
            gc_sending.push_back(g);
          end
        end
      end
      if (gc_sending.size() != 0 && chance(70)) begin
        int g;
        g = gc_sending[0];
        gcu_valid <= 1'b1;
        gcu_gc_slot <= GC_SLOT_W'(g);
        gcu_lpa <= lpa_t'(gc_lpa[g]);
        gcu_old_ppa <= ppa_t'($urandom_range(32'h3fff_ffff));
        gcu_last <= gc_index[g] == gc_size[g] - 1;
      end else if (!(gcu_valid && !gcu_ready)) begin
        gcu_valid <= 1'b0;
      end

      // pending accounting
      if (pend_add_valid) begin
        pend_change(int'(pend_add_sb), int'(pend_add_count));
        count_change(added_sb, int'(pend_add_sb), int'(pend_add_count));
      end
      if (pend_sub_valid) begin
        int found;
        found = -1;
        foreach (expect_sub[i]) begin
          if (expect_sub[i] == ((int'(pend_sub_sb) << 8) | int'(pend_sub_count))) begin
            found = i;
          end
        end
        // A placed gc stripe let go in a dump gives back its pending count. Its position is never
        // programmed, so the subs of a superblock stay below its gc positions left unprogrammed.
        if (found < 0 && dump_mode) begin
          int open_positions;
          open_positions = 0;
          foreach (place_stream[key]) begin
            open_positions += int'((key >> 20) == int'(pend_sub_sb) && place_stream[key] == GC);
          end
          if (!gc_drop_claims.exists(int'(pend_sub_sb))) begin
            gc_drop_claims[int'(pend_sub_sb)] = 0;
          end
          if (open_positions > gc_drop_claims[int'(pend_sub_sb)]) begin
            gc_drop_claims[int'(pend_sub_sb)]++;
            found = -2;
          end
        end
        if (found == -1) begin
          fail($sformatf("unexpected pending sub sb %0d count %0d", pend_sub_sb, pend_sub_count));
        end else if (found >= 0) begin
          expect_sub.delete(found);
        end
        pend_change(int'(pend_sub_sb), -int'(pend_sub_count));
      end
      if (pend_dec_valid) begin
        if (!expect_dec.exists(int'(pend_dec_sb)) || expect_dec[int'(pend_dec_sb)] == 0) begin
          fail($sformatf("unexpected pending decrement for superblock %0d", pend_dec_sb));
        end else begin
          expect_dec[int'(pend_dec_sb)]--;
        end
        pend_change(int'(pend_dec_sb), -1);
      end

      // buffered slots per stream, as the energy estimator keeps them
      if (nrg_drop_valid) begin
        buffered_change(int'(nrg_drop_stream), -1, "a drop");
      end
      if (nrg_return_valid) begin
        int found;
        found = -1;
        foreach (expect_return[i]) begin
          if (expect_return[i] == ((int'(nrg_return_stream) << 8) | int'(nrg_return_count))) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf(
               "unexpected return of %0d to stream %0d", nrg_return_count, nrg_return_stream));
        end else begin
          expect_return.delete(found);
        end
        buffered_change(int'(nrg_return_stream), int'(nrg_return_count), "a return");
      end

      // placement
      if (place_req_valid && place_req_ready) begin
        if (!dump_mode && place_req.stream == STREAM_DUMP) begin
          fail("a dump stripe placed outside dump mode");
        end
        if (dump_mode && cycle > dump_since + 50 && place_req.stream != STREAM_DUMP
            && place_req.stream != STREAM_GC) begin
          fail($sformatf("stream %0d placed in dump mode", place_req.stream));
        end
        placing.push_back('{stream: int'(place_req.stream),
                          due: cycle + longint'(rand_range(1, 12))});
      end
      place_req_ready <= chance(place_ready_pct);

      // A partial stripe closed in a dump must take the stream's buffered count down by a whole
      // stripe, counted as the unit saw it when it raised the request.
      if (close_req_valid && !close_req_before && dump_mode_before && int'(close_req_live) < UNITS)
      begin
        int stream;
        int live;
        int held;
        stream = int'(close_req_stream);
        live   = int'(close_req_live);
        held   = buffered_seen[stream];
        n_dump_closes++;
        if (held < live || (held - live + UNITS - 1) / UNITS >= (held + UNITS - 1) / UNITS) begin
          fail($sformatf(
               "dump closed %0d units of stream %0d while %0d were buffered or on their way",
               live,
               stream,
               held
               ));
        end
      end
      close_req_before = close_req_valid;
      dump_mode_before = dump_mode;

      // stripe closes, granted at random as the energy unit would
      if (close_req_valid && close_gnt) begin
        if (close_req_live == '0 || int'(close_req_live) > UNITS) begin
          fail($sformatf("close asked for %0d units", close_req_live));
        end
        close_grants.push_back((int'(close_req_stream) << 8) | int'(close_req_live));
        closed_live[int'(close_req_stream)] += int'(close_req_live);
        n_close_grants++;
      end
      close_gnt <= chance(close_gnt_pct);
      if (placing.size() != 0 && placing[0].due <= cycle) begin
        place_rsp_t rsp;
        int p;
        p = place_total++;
        rsp.die = DIE_W'(p % 8);
        rsp.page = PAGE_W'((p / 8) % 16);
        rsp.sb = SB_W'(1 + (p / 128) % 1000);
        rsp.slc = placing[0].stream == DUMP;
        place_stream[key_of(int'(rsp.sb), int'(rsp.page), int'(rsp.die))] = placing[0].stream;
        place_rsp_valid <= 1'b1;
        place_rsp <= rsp;
        void'(placing.pop_front());
      end

      // flash requests
      receiving_before = receiving;
      if (prg_req_valid && prg_req_ready) begin
        if (!receiving) begin
          header = fl_req_hdr_t'(prg_req_data);
          header_retry = prg_req_retry;
          header_nrg_valid = nrg_stripe_valid;
          header_nrg_stream = int'(nrg_stripe_stream);
          header_nrg_live = int'(nrg_stripe_live);
          receiving = 1'b1;
          beat = 0;
          if (prg_req_last) begin
            fail("program request ends at its header");
          end
        end else begin
          unit_beats[beat] = fl_req_unit_t'(prg_req_data);
          beat++;
          if (prg_req_last != (beat == UNITS)) begin
            fail($sformatf("program last flag on beat %0d", beat));
          end
          if (beat == UNITS) begin
            receiving = 1'b0;
            flash_request_done(prg_req_cls);
            if (!stripe_valid || int'(stripe_live) != last_stripe_count) begin
              fail("data program not reported to the counters with its live units");
            end
            // the energy report comes with the header, when the scheduler adds the program cost
            if (last_stripe_stream == GC) begin
              if (header_nrg_valid) begin
                fail("a gc stripe was reported as buffered slots");
              end
            end else if (!header_nrg_valid || header_nrg_live != last_stripe_count
                         || header_nrg_stream != queue_stream[at_flash[$].slots[0]]) begin
              fail("stripe not reported to the energy estimator with its origin and live units");
            end else begin
              buffered_change(header_nrg_stream, -last_stripe_count, "a stripe");
              closed_live[header_nrg_stream] -= last_stripe_count;
            end
          end
        end
      end
      if (nrg_stripe_valid && !(prg_req_valid && prg_req_ready && !receiving_before)) begin
        fail("stripe reported to the energy estimator outside its header beat");
      end
      if (stripe_valid && !(prg_req_valid && prg_req_ready && prg_req_last)) begin
        fail("data program reported to the counters outside its last beat");
      end
      prg_req_ready <= chance(prg_ready_pct);

      // flash statuses, one per cycle in any order
      foreach (at_flash[i]) begin
        if (at_flash[i].due <= cycle) begin
          fl_sts_hdr_t status;
          status = '0;
          status.op_id = OP_ID_W'(at_flash[i].stripe);
          status.result = at_flash[i].fail ? FRES_FAIL : FRES_OK;
          prg_sts_valid <= 1'b1;
          prg_sts_data  <= FL_DATA_W'(status);
          prg_sts_last  <= 1'b1;
          flash_status(at_flash[i]);
          at_flash.delete(i);
          break;
        end
      end

      // slot events and retired operations, none on an lpa whose commit or trim is in flight
      event_lpa = -1;
      event_sup_slot = -1;
      if (ledger_ready) begin
        if (in_map.size() != 0 && in_map[0].read_at + 3 <= cycle) begin
          map_op_t op;
          op = in_map.pop_front();
          event_lpa = op.lpa;
          if (op.trim) begin
            map_trim_retire(event_out, op);
            event_sup_slot = op.slot;
          end else begin
            map_commit(event_out, rsp_out, op);
            have_rsp = 1'b1;
          end
          have_event = 1'b1;
        end else if (installs.size() != 0 && installs[0].due <= cycle && !lpa_busy(installs[0].lpa))
        begin
          event_lpa = installs[0].lpa;
          if (installs[0].lost) begin
            map_install_lost(event_out, rsp_out, installs.pop_front());
            have_rsp = 1'b1;
          end else begin
            map_install(event_out, installs.pop_front());
            if (event_out.inherit) begin
              event_sup_slot = int'(event_out.superseded);
            end
          end
          have_event = 1'b1;
        end else if (directed.size() != 0 && directed[0].kind == OP_READ
                     && !lpa_busy(directed[0].lpa)) begin
          event_lpa  = directed[0].lpa;
          have_event = map_read(event_out, directed[0].lpa);
          void'(directed.pop_front());
        end else if (random_reads && chance(read_pct)) begin
          int lpa;
          lpa = rand_range(0, LPAS - 1);
          if (!lpa_busy(lpa)) begin
            event_lpa  = lpa;
            have_event = map_read(event_out, lpa);
          end
        end
        if (!have_rsp && remaps.size() != 0 && remaps[0].due <= cycle) begin
          int g;
          g = remaps[0].gc_slot;
          void'(remaps.pop_front());
          rsp_out = '0;
          rsp_out.op = MOP_REMAP;
          rsp_out.src = MSRC_GC;
          rsp_out.gc_slot = GC_SLOT_W'(g);
          rsp_out.applied = chance(50);
          have_rsp = 1'b1;
          count_change(expect_dec, gc_sb[g], 1);
          gc_phase[g] = G_FREE;
          gc_pool.push_back(g);
          n_remaps++;
        end
        if (have_event) begin
          sevt_valid <= 1'b1;
          sevt <= event_out;
        end
        if (have_rsp) begin
          map_rsp_valid <= 1'b1;
          map_rsp <= rsp_out;
        end
      end

      // host writes, each named to the write buffer before its install
      if (ledger_ready) begin
        int want_slot;
        int lpa;
        int stream;
        bit go;
        bit from_directed;
        go = 1'b0;
        from_directed = 1'b0;
        want_slot = -1;
        if (directed.size() != 0 && directed[0].kind == OP_WRITE) begin
          go = 1'b1;
          from_directed = 1'b1;
          want_slot = directed[0].slot;
          lpa = directed[0].lpa;
          stream = directed[0].stream;
        end else if (directed.size() == 0 && random_writes && chance(write_pct)) begin
          go = 1'b1;
          lpa = rand_range(0, LPAS - 1);
          stream = rand_range(0, HOST_STREAMS - 1);
        end
        if (go && pool.size() != 0) begin
          int n;
          int index;
          index = -1;
          if (want_slot >= 0) begin
            foreach (pool[i]) begin
              if (pool[i] == want_slot) begin
                index = i;
              end
            end
          end else begin
            index = 0;
          end
          if (index >= 0) begin
            n = pool[index];
            pool.delete(index);
            if (from_directed) begin
              void'(directed.pop_front());
            end
            phase[n] = P_WQ;
            queue_stream[n] = stream;
            pins[n] = 0;
            superseded[n] = 1'b0;
            if (flag_at(n, cycle)) begin
              fail($sformatf("slot %0d written again with its superseded flag still set", n));
            end
            last_set_at[n] = sup_set_at[n];
            last_clear_at[n] = sup_clear_at[n];
            last_dropped[n] = sup_dropped[n];
            sup_set_at[n] = NEVER;
            sup_clear_at[n] = NEVER;
            sup_dropped[n] = 1'b0;
            fresh_at[n] = cycle;
            last_write_slot = n;
            buffered_change(stream, 1, "a write");
            wq_valid  <= 1'b1;
            wq_slot   <= slot_t'(n);
            wq_stream <= STREAM_W'(stream);
            installs.push_back('{slot: n, lpa: lpa,
                               due: cycle + longint'(rand_range(1, 6) + install_hold),
                               lost: from_directed && lose_next_write});
            if (from_directed) begin
              lose_next_write = 1'b0;
            end
          end
        end
      end

      // unpins when a held completion is finally transferred
      foreach (unpins[i]) begin
        if (unpins[i].due <= cycle && unpins[i].slot != hold_slot) begin
          unpin_valid <= 1'b1;
          unpin_slot  <= slot_t'(unpins[i].slot);
          pins[unpins[i].slot]--;
          unpins.delete(i);
          break;
        end
      end

      // map port reads: a commit or a trim starts with its read, then come reads right after a
      // change of a slot's flag, then reads of the newest install
      if (urgent_slot >= 0 && (cycle > urgent_to || commits.size() == 0
                               || int'(commits[0].slot) != urgent_slot)) begin
        urgent_slot = -1;
      end
      if (ledger_ready) begin
        map_op_t op;
        bit go;
        go = 1'b0;
        if (directed.size() != 0 && directed[0].kind == OP_TRIM && !lpa_busy(directed[0].lpa)
            && directed[0].lpa != event_lpa) begin
          go = map_trim_start(op, directed[0].lpa);
          void'(directed.pop_front());
        end else if (commits.size() != 0 && !lpa_busy(int'(commits[0].lpa))
                     && int'(commits[0].lpa) != event_lpa
                     && (urgent_slot >= 0 ? cycle >= urgent_from : chance(commit_pct))) begin
          map_req_t req;
          req = commits.pop_front();
          if (urgent_slot >= 0) begin
            n_urgent++;
            urgent_gap = cycle - urgent_set_at;
          end
          urgent_slot = -1;
          op = '{trim: 1'b0, req: req, lpa: int'(req.lpa), slot: int'(req.slot), read_at: cycle,
                 superseded: 1'b0};
          go = 1'b1;
        end else if (random_trims && chance(trim_pct)) begin
          int lpa;
          lpa = rand_range(0, LPAS - 1);
          if (!lpa_busy(lpa) && lpa != event_lpa) begin
            go = map_trim_start(op, lpa);
          end
        end

        if (go) begin
          map_port_read(op.slot);
          in_map.push_back(op);
        end else begin
          int pick;
          pick = -1;
          for (int i = follow_reads.size() - 1; i >= 0; i--) begin
            if (follow_reads[i].due < cycle - 1) begin
              follow_reads.delete(i);
            end
          end
          foreach (follow_reads[i]) begin
            if (pick < 0 && follow_reads[i].due <= cycle && readable(follow_reads[i].slot)) begin
              pick = i;
            end
          end
          if (pick >= 0) begin
            map_port_read(follow_reads[pick].slot);
            follow_reads.delete(pick);
          end else if (chance(30) && readable(last_installed)) begin
            map_port_read(last_installed);
          end
        end
      end

      // snapshot reads of installed slots
      if (ledger_ready && chance(20)) begin
        int n;
        n = chance(50) ? last_installed : rand_range(0, SLOTS - 1);
        if (phase[n] != P_FREE && phase[n] != P_WQ && installed_at[n] < cycle) begin
          snap_dur_rd_valid <= 1'b1;
          snap_dur_rd_slot  <= slot_t'(n);
          dur_checks.push_back('{due: cycle + 3, expected: durable_of[n], snap: 1'b1, slot: n,
                               read_at: cycle});
        end
      end
    end
  end

  // corner cases of the ledger lanes, counted from inside the unit
  int c_joint;
  int c_two_releases;
  int c_drops;
  int c_requeues;
  int c_both_lanes;
  int c_bypass_reads;
  int c_flag_paths[4];

  always @(posedge clk) begin
    if (rst_n && running) begin
      c_joint <= c_joint + int'(dut.u_ledger.joint);
      c_two_releases <= c_two_releases + int'(dut.u_ledger.e_release && dut.u_ledger.u_release);
      c_drops <= c_drops + int'(dut.u_ledger.pop_done_valid && !dut.u_ledger.pop_done_live);
      c_requeues <= c_requeues + int'(dut.requeue_valid && dut.requeue_ready);
      c_both_lanes <= c_both_lanes + int'(sevt_valid && unpin_valid);
      c_bypass_reads <= c_bypass_reads + int'(snap_dur_rd_valid && dut.u_ledger.e1_install_q
          && (dut.u_ledger.e1_new_slot_q == snap_dur_rd_slot));
      if (dut.u_ledger.sup_read_q) begin
        c_flag_paths[0] <= c_flag_paths[0] + int'(dut.u_ledger.sup_event_last_q);
        c_flag_paths[1] <= c_flag_paths[1] + int'(dut.u_ledger.sup_event_prior_q);
        c_flag_paths[2] <= c_flag_paths[2] + int'(dut.u_ledger.sup_unpin_last_q);
        c_flag_paths[3] <= c_flag_paths[3] + int'(dut.u_ledger.sup_unpin_prior_q);
      end
    end
  end

  // sequence helpers, all acting on the falling edge
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic write_lpa(int lpa, int stream, int slot = -1);
    directed.push_back('{kind: OP_WRITE, lpa: lpa, stream: stream, slot: slot});
    while (directed.size() != 0) begin
      @(negedge clk);
    end
    while (phase[last_write_slot] == P_WQ) begin
      @(negedge clk);
    end
  endtask

  task automatic read_lpa(int lpa);
    directed.push_back('{kind: OP_READ, lpa: lpa, stream: 0, slot: -1});
    while (directed.size() != 0) begin
      @(negedge clk);
    end
  endtask

  task automatic trim_lpa(int lpa);
    directed.push_back('{kind: OP_TRIM, lpa: lpa, stream: 0, slot: -1});
    while (directed.size() != 0) begin
      @(negedge clk);
    end
  endtask

  // intake admits no write from the first cycle of a dump
  task automatic start_dump();
    random_writes = 1'b0;
    @(negedge clk);
    dump_mode  = 1'b1;
    dump_since = cycle;
  endtask

  task automatic traffic(bit on);
    random_writes = on;
    random_reads  = on;
    random_trims  = on;
  endtask

  task automatic defaults();
    traffic(1'b0);
    gc_on = 1'b0;
    commit_errors = 1'b0;
    for (int l = 0; l < LPAS; l++) begin
      failing_lpa[l] = 1'b0;
    end
    write_pct = 30;
    read_pct = 15;
    trim_pct = 3;
    commit_pct = 60;
    cq_ready_pct = 70;
    place_ready_pct = 70;
    prg_ready_pct = 70;
    fail_pct = 0;
    force_fail = 0;
    hold_slot = -1;
    lose_next_write = 1'b0;
    commit_gap = 0;
    idle_timeout = 32'd0;
    flush_req = 1'b0;
    flush_stream = '0;
  endtask

  function automatic bit model_idle();
    for (int s = 0; s < SLOTS; s++) begin
      if (phase[s] != P_FREE) begin
        return 1'b0;
      end
    end
    for (int g = 0; g < GC_SLOTS; g++) begin
      if (gc_phase[g] != G_FREE) begin
        return 1'b0;
      end
    end
    return installs.size() == 0 && unpins.size() == 0 && commits.size() == 0 && in_map.size() == 0
        && remaps.size() == 0 && at_flash.size() == 0 && placing.size() == 0;
  endfunction

  // stop new work, flush, and wait until every slot and gc unit has come back
  task automatic drain(string name);
    longint start;
    string  summary;
    traffic(1'b0);
    gc_on = 1'b0;
    hold_slot = -1;
    flush_req = 1'b1;
    flush_stream = '1;
    start = cycle;
    while (!(model_idle() && live_slots == '0 && pending_commits == '0)) begin
      if (cycle > start + 40000) begin
        int stuck;
        stuck = 0;
        for (int s = 0; s < SLOTS; s++) begin
          if (phase[s] != P_FREE && stuck < 8) begin
            $display("  slot %0d phase %s pins %0d superseded %0d", s, phase[s].name(), pins[s],
                     superseded[s]);
            stuck++;
          end
        end
        fail($sformatf(
             "%s: buffer did not drain (live %0d, pending %0d)", name, live_slots, pending_commits
             ));
        break;
      end
      @(negedge clk);
    end
    wait_cycles(8);
    flush_req = 1'b0;
    flush_stream = '0;
    foreach (pending_sb[sb]) begin
      if (pending_sb[sb] != (error_pending.exists(sb) ? error_pending[sb] : 0)) begin
        fail($sformatf("%s: superblock %0d left with %0d pending", name, sb, pending_sb[sb]));
      end
    end
    foreach (expect_dec[sb]) begin
      if (expect_dec[sb] != 0) begin
        fail($sformatf("%s: superblock %0d missed %0d pending decrements", name, sb, expect_dec[sb]
             ));
      end
    end
    if (gc_drop_pulses != gc_drop_expected) begin
      fail($sformatf(
           "%s: %0d gc programs let go with their cost, %0d reported to the energy unit",
           name,
           gc_drop_expected,
           gc_drop_pulses
           ));
    end
    if (close_grants.size() != 0) begin
      fail($sformatf("%s: %0d granted closes never programmed", name, close_grants.size()));
    end
    if (expect_sub.size() != 0 || expect_return.size() != 0) begin
      fail($sformatf(
           "%s: %0d pending subs and %0d returns never seen",
           name,
           expect_sub.size(),
           expect_return.size()
           ));
    end
    for (int s = 0; s < 8; s++) begin
      if (buffered[s] != 0) begin
        fail($sformatf("%s: stream %0d still counts %0d buffered slots", name, s, buffered[s]));
      end
    end
    summary = $sformatf(
        "%s: drained at cycle %0d (installs %0d releases %0d stripes %0d",
        name,
        cycle,
        n_installs,
        n_releases,
        n_stripes
    );
    summary = {
      summary,
      $sformatf(
          " gc stripes %0d retried %0d fails %0d hits %0d misses %0d errors %0d",
          n_gc_stripes,
          n_gc_retries,
          n_fails,
          n_hits,
          n_misses,
          n_errors
      )
    };
    $display("%s remaps %0d pads %0d)", summary, n_remaps, n_pads);
  endtask

  // with gc units held by a dump, wait until every host slot has come back
  task automatic drain_slots(string name);
    longint start;
    traffic(1'b0);
    hold_slot = -1;
    flush_req = 1'b1;
    flush_stream = '1;
    start = cycle;
    while (!(live_slots == '0 && pending_commits == '0 && installs.size() == 0
             && commits.size() == 0 && in_map.size() == 0 && pool.size() == SLOTS)) begin
      if (cycle > start + 40000) begin
        fail($sformatf(
             "%s: slots did not drain (live %0d, pending %0d)", name, live_slots, pending_commits));
        break;
      end
      @(negedge clk);
    end
    $display("%s: every slot back at cycle %0d", name, cycle);
  endtask

  task automatic start_after_reset();
    first_access = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    first_access = 1'b0;
    @(negedge clk);
    if (rel_valid || place_req_valid || prg_req_valid || cq_valid || pend_add_valid
        || pend_sub_valid || pend_dec_valid || gcd_valid || gcu_ready || ledger_ready) begin
      fail("output active in the first cycle after reset");
    end
    while (!ledger_ready) begin
      if (rel_valid || place_req_valid || prg_req_valid || cq_valid || gcu_ready) begin
        fail("output active before the ledger is ready");
      end
      @(negedge clk);
    end
    running = 1'b1;
  endtask

  // test sequence
  int slot_a;
  int slot_b;
  int slot_x;
  int failed_before;
  longint started;

  initial begin
    int seed;
    // a seed given as a plusarg replaces the simulator's own
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      $display("tb_wbuf: seed %0d", seed);
    end else begin
      $display("tb_wbuf: seed from the simulator");
    end
    rst_n = 1'b0;
    dump_mode = 1'b0;
    dump_since = 0;
    first_access = 1'b0;
    last_installed = 0;
    gcu_valid = 1'b0;
    defaults();
    model_reset();
    drive_idle();
    wait_cycles(4);
    start_after_reset();

    // a read hit held by backpressure while a rewrite supersedes its slot, then the slot is reused
    write_lpa(5, 0);
    slot_a = last_write_slot;
    wait_cycles(3);
    hold_slot = slot_a;
    read_lpa(5);
    wait_cycles(3);
    write_lpa(5, 0);
    slot_b = last_write_slot;
    flush_req = 1'b1;
    flush_stream = '1;
    wait_cycles(3000);
    if (phase[slot_a] == P_FREE) begin
      fail("pinned slot released before its unpin");
    end
    if (phase[slot_b] != P_FREE) begin
      fail("rewrite of a pinned lpa was not released");
    end
    hold_slot = -1;
    started   = cycle;
    while (phase[slot_a] != P_FREE && cycle < started + 500) begin
      @(negedge clk);
    end
    if (phase[slot_a] != P_FREE) begin
      fail("slot not released after its unpin");
    end
    flush_req = 1'b0;
    write_lpa(6, 1, slot_a);
    read_lpa(6);
    drain("pin, supersede and reuse");

    // trim of a buffered slot
    write_lpa(9, 2);
    wait_cycles(2);
    trim_lpa(9);
    drain("trim of a buffered slot");
    if (lpa_map[9] != ENTRY_UNMAPPED) begin
      fail("a trimmed lpa was committed");
    end

    // program failure and return to the head of the queue
    failed_before = n_fails;
    force_fail = 1;
    for (int i = 0; i < UNITS; i++) begin
      write_lpa(10 + i, 1);
    end
    drain("program failure");
    if (n_fails != failed_before + 1) begin
      fail("the forced program failure did not happen");
    end
    for (int i = 0; i < UNITS; i++) begin
      if (!entry_is_ppa(lpa_map[10+i])) begin
        fail($sformatf("lpa %0d not committed after the failed program was redone", 10 + i));
      end
    end

    // idle timeout pads a partial stripe
    idle_timeout = 32'd200;
    for (int i = 0; i < 5; i++) begin
      write_lpa(30 + i, 2);
    end
    started = cycle;
    while (cycle < started + 600 && !(last_stripe_at > started - 10 && last_stripe_count == 5))
    begin
      @(negedge clk);
    end
    if (!(last_stripe_at > started - 10 && last_stripe_count == 5)) begin
      fail("no padded stripe after the idle timeout");
    end else if (last_stripe_at < started + 190) begin
      fail($sformatf("padded stripe issued %0d cycles after its last slot", last_stripe_at - started
           ));
    end
    idle_timeout = 32'd0;
    drain("idle timeout");

    // no idle pad while an admitted write of the stream is still on its way to the queue
    begin
      int stripes_before;
      idle_timeout = 32'd200;
      for (int i = 0; i < 3; i++) begin
        write_lpa(30 + i, 2);
      end
      install_hold = 800;
      directed.push_back('{kind: OP_WRITE, lpa: 35, stream: 2, slot: -1});
      while (directed.size() != 0) begin
        @(negedge clk);
      end
      install_hold = 0;
      stripes_before = n_stripes;
      started = cycle;
      wait_cycles(700);
      if (n_stripes != stripes_before) begin
        fail("idle timeout padded a stream with an admitted write still on its way");
      end
      while (cycle < started + 1400 && n_stripes == stripes_before) begin
        @(negedge clk);
      end
      if (!(n_stripes == stripes_before + 1 && last_stripe_count == 4)) begin
        fail("no padded stripe of four after the held write arrived");
      end
      idle_timeout = 32'd0;
      drain("idle timeout with a write on its way");
    end

    // flush pads the partial stripe of the streams it names, and only those
    for (int i = 0; i < 3; i++) begin
      write_lpa(40 + i, 3);
    end
    for (int i = 0; i < 2; i++) begin
      write_lpa(44 + i, 2);
    end
    started = cycle;
    wait_cycles(1500);
    if (last_stripe_at > started - 10) begin
      fail("partial stripe issued with neither timeout nor flush");
    end
    flush_req = 1'b1;
    flush_stream = 8'b0000_1000;
    started = cycle;
    while (cycle < started + 300 && !(last_stripe_at >= started && last_stripe_count == 3)) begin
      @(negedge clk);
    end
    if (!(last_stripe_at >= started && last_stripe_count == 3 && last_stripe_stream == 3)) begin
      fail("flush did not issue the partial stripe of its stream");
    end
    wait_cycles(300);
    if (last_stripe_stream != 3) begin
      fail("flush of one stream issued the partial stripe of another");
    end
    drain("flush");

    // a flush of one cycle still pads every stream it names, though a close serves one stream a cycle
    begin
      int stripes_before;
      for (int i = 0; i < 3; i++) begin
        write_lpa(30 + i, 3);
      end
      for (int i = 0; i < 2; i++) begin
        write_lpa(34 + i, 1);
      end
      wait_cycles(200);
      stripes_before = n_stripes;
      flush_req = 1'b1;
      flush_stream = 8'b0000_1010;
      @(negedge clk);
      flush_req = 1'b0;
      flush_stream = '0;
      wait_cycles(300);
      if (n_stripes != stripes_before + 2) begin
        fail($sformatf(
             "a one-cycle flush of two streams issued %0d stripes", n_stripes - stripes_before));
      end
      drain("flush pulse");
    end

    // a slot reused on another stream, held in its queue, while its old queue is empty
    write_lpa(20, 0);
    slot_x = last_write_slot;
    drain("stale tail");
    place_ready_pct = 0;
    for (int i = 0; i < 5 * UNITS; i++) begin
      write_lpa(i % 20, 1);
    end
    write_lpa(21, 1, slot_x);
    write_lpa(22, 1);
    wait_cycles(50);
    if (phase[slot_x] != P_QUEUED) begin
      fail("the reused slot was not held in its queue");
    end
    write_lpa(23, 0);
    place_ready_pct = 70;
    drain("slot reused across streams");

    // random traffic with gc units, failures and backpressure
    fail_pct = 10;
    idle_timeout = 32'd100;
    gc_on = 1'b1;
    traffic(1'b1);
    wait_cycles(25000);
    drain("random traffic");

    // an event nearly every cycle on both lanes
    write_pct = 100;
    read_pct = 100;
    commit_pct = 50;
    cq_ready_pct = 90;
    place_ready_pct = 90;
    prg_ready_pct = 90;
    gc_on = 1'b1;
    traffic(1'b1);
    wait_cycles(10000);
    drain("saturation");

    // long backpressure from the commit queue, then from the flash scheduler
    defaults();
    fail_pct = 10;
    idle_timeout = 32'd100;
    cq_ready_pct = 3;
    gc_on = 1'b1;
    traffic(1'b1);
    wait_cycles(6000);
    cq_ready_pct = 70;
    prg_ready_pct = 4;
    place_ready_pct = 20;
    wait_cycles(6000);
    drain("backpressure");
    defaults();
    fail_pct = 10;
    idle_timeout = 32'd100;

    // reset in mid traffic, then traffic again
    gc_on = 1'b1;
    traffic(1'b1);
    wait_cycles(rand_range(2000, 4000));
    rst_n   = 1'b0;
    running = 1'b0;
    wait_cycles(3);
    model_reset();
    start_after_reset();
    write_lpa(1, 0);
    gc_on = 1'b1;
    traffic(1'b1);
    wait_cycles(12000);
    drain("reset in mid traffic");

    // dump mode: everything queued goes to the dump stream
    gc_on = 1'b1;
    traffic(1'b1);
    wait_cycles(3000);
    start_dump();
    random_reads = 1'b0;
    random_trims = 1'b0;
    wait_cycles(500);
    drain_slots("dump mode");
    dump_mode  = 1'b0;
    dump_ended = cycle;
    drain("dump mode, then gc");

    // commits that meet a DRAM error keep their slots for the dump
    gc_on = 1'b1;
    traffic(1'b1);
    wait_cycles(3000);
    commit_errors = 1'b1;
    wait_cycles(200);
    traffic(1'b0);
    gc_on = 1'b0;
    wait_cycles(2000);
    if (live_slots == '0) begin
      fail("no slot was left live by the commit errors");
    end
    start_dump();
    drain_slots("commit errors, then dump");
    dump_mode = 1'b0;
    dump_ended = cycle;
    commit_errors = 1'b0;
    drain("commit errors, then gc");

    // a dump, or a flush in a dump, pads no stripe while a write of its stream is on its way
    for (int with_flush = 0; with_flush < 2; with_flush++) begin
      int stripes_before;
      defaults();
      for (int i = 0; i < 3; i++) begin
        write_lpa(30 + i, 2);
      end
      wait_cycles(50);
      install_hold = 400;
      directed.push_back('{kind: OP_WRITE, lpa: 35, stream: 2, slot: -1});
      while (directed.size() != 0) begin
        @(negedge clk);
      end
      install_hold   = 0;
      stripes_before = n_stripes;
      start_dump();
      if (with_flush != 0) begin
        flush_req = 1'b1;
        flush_stream = '1;
      end
      started = cycle;
      while (cycle < started + 1500 && n_stripes == stripes_before) begin
        @(negedge clk);
      end
      wait_cycles(300);
      if (!(n_stripes == stripes_before + 1 && last_stripe_count == 4)) begin
        fail($sformatf(
             "dump%s programmed %0d stripes for four writes of one stream, the last with %0d units",
             (with_flush != 0) ? " with a flush" : "",
             n_stripes - stripes_before,
             last_stripe_count
             ));
      end
      drain_slots("dump with a write on its way");
      dump_mode  = 1'b0;
      dump_ended = cycle;
      drain("dump with a write on its way, then idle");
    end

    // The units of a program that fails in a dump go back to their queue and form one stripe, while
    // the programs and commits of other stripes share the unit fetch with their return.
    for (int round = 0; round < 16; round++) begin
      int stripes_before;
      int fails_before;
      defaults();
      place_ready_pct = 0;
      for (int i = 0; i < 3 * UNITS; i++) begin
        write_lpa(i, (i / UNITS + round) % HOST_STREAMS);
      end
      wait_cycles(100);
      stripes_before = n_stripes;
      fails_before = n_fails;
      force_fail = 1;
      start_dump();
      place_ready_pct = 70;
      cq_ready_pct = 100;
      commit_pct = 100;
      drain_slots("failed program in a dump");
      if (n_fails != fails_before + 1) begin
        fail("the forced program failure in the dump did not happen");
      end
      if (n_stripes != stripes_before + 4) begin
        fail($sformatf(
             "a dump of three full stripes with one failed program took %0d programs, not 4",
             n_stripes - stripes_before
             ));
      end
      dump_mode  = 1'b0;
      dump_ended = cycle;
      drain("failed program in a dump, then idle");
    end

    // A host commit, held until its slot is superseded by a rewrite, reads the slot's flag one, two
    // or three cycles after the install that inherits the slot, so the newest write of the event
    // half, the one before it and the RAM answer in turn.
    for (int round = 0; round < 12; round++) begin
      int n;
      int lpa;
      int misses_before;
      defaults();
      cq_ready_pct = 100;
      commit_pct = 0;
      commit_gap = 1 + round % 3;
      lpa = 36 + round % 4;
      write_lpa(lpa, round % HOST_STREAMS);
      n = last_write_slot;
      flush_req = 1'b1;
      flush_stream = '1;
      started = cycle;
      while (cycle < started + 3000 && !(commits.size() != 0 && int'(commits[0].slot) == n)) begin
        @(negedge clk);
      end
      flush_req = 1'b0;
      flush_stream = '0;
      if (!(commits.size() != 0 && int'(commits[0].slot) == n)) begin
        fail($sformatf("the commit of slot %0d never reached the map", n));
        drain("commit read after a supersede");
        continue;
      end
      misses_before = n_misses;
      urgent_gap = -1;
      write_lpa(lpa, round % HOST_STREAMS);
      started = cycle;
      while (cycle < started + 100 && phase[n] == P_COMMIT_SENT) begin
        @(negedge clk);
      end
      if (urgent_gap != longint'(commit_gap) || n_misses != misses_before + 1) begin
        fail($sformatf("commit of slot %0d read %0d cycles after its supersede, not %0d, or hit",
                       n, urgent_gap, commit_gap));
      end
      commit_pct = 60;
      drain("commit read after a supersede");
    end

    // The same in a dump, where the flag decides the commit. The rewrite is admitted before the
    // dump, and its install is held until the dump commit of the old slot waits at the map.
    for (int round = 0; round < 6; round++) begin
      int n;
      int lpa;
      int misses_before;
      int hits_before;
      defaults();
      cq_ready_pct = 100;
      commit_pct = 0;
      commit_gap = 1 + round % 3;
      lpa = 36 + round % 4;
      write_lpa(lpa, 0);
      n = last_write_slot;
      wait_cycles(20);
      install_hold = 800;
      directed.push_back('{kind: OP_WRITE, lpa: lpa, stream: 1, slot: -1});
      while (directed.size() != 0) begin
        @(negedge clk);
      end
      install_hold = 0;
      start_dump();
      flush_req = 1'b1;
      flush_stream = '1;
      started = cycle;
      while (cycle < started + 700 && !(commits.size() != 0 && int'(commits[0].slot) == n)) begin
        @(negedge clk);
      end
      if (!(commits.size() != 0 && int'(commits[0].slot) == n && commits[0].src == MSRC_DUMP
            && superseded[n] == 1'b0)) begin
        fail($sformatf("dump commit of slot %0d did not wait at the map before the rewrite", n));
      end
      misses_before = n_dump_misses;
      hits_before = n_dump_hits;
      urgent_gap = -1;
      started = cycle;
      while (cycle < started + 1000 && phase[n] == P_COMMIT_SENT) begin
        @(negedge clk);
      end
      if (urgent_gap != longint'(commit_gap) || n_dump_misses != misses_before + 1
          || n_dump_hits != hits_before) begin
        fail($sformatf(
             "dump commit of slot %0d read %0d cycles after its supersede, not %0d, or applied",
             n, urgent_gap, commit_gap));
      end
      commit_pct = 100;
      drain_slots("dump commit read after a supersede");
      dump_mode  = 1'b0;
      dump_ended = cycle;
      drain("dump commit read after a supersede, then idle");
    end

    // A write whose install was dropped after a fatal error never reaches its queue, and the
    // dump closes its stream's stripe once the drop is seen. The block then waits for reset.
    begin
      int stripes_before;
      longint lost_at;
      defaults();
      for (int i = 0; i < 3; i++) begin
        write_lpa(30 + i, 1);
      end
      wait_cycles(50);
      install_hold = 300;
      lose_next_write = 1'b1;
      directed.push_back('{kind: OP_WRITE, lpa: 35, stream: 1, slot: -1});
      while (directed.size() != 0) begin
        @(negedge clk);
      end
      install_hold   = 0;
      stripes_before = n_stripes;
      start_dump();
      flush_req = 1'b1;
      flush_stream = '1;
      started = cycle;
      while (cycle < started + 1000 && n_lost == 0) begin
        @(negedge clk);
      end
      lost_at = cycle;
      if (n_lost != 1) begin
        fail("the dropped install was never answered");
      end else if (n_stripes != stripes_before) begin
        fail("a dump padded a stripe before the write on its way was dropped");
      end
      while (cycle < lost_at + 5000 && !(live_slots == '0 && pending_commits == '0
             && commits.size() == 0 && in_map.size() == 0 && at_flash.size() == 0
             && placing.size() == 0)) begin
        @(negedge clk);
      end
      if (live_slots != '0 || pending_commits != '0) begin
        fail($sformatf(
             "a dropped write held the dump (live %0d, pending %0d)", live_slots, pending_commits));
      end else if (!(n_stripes == stripes_before + 1 && last_stripe_count == 3)) begin
        fail($sformatf(
             "dump after a dropped write programmed %0d stripes, the last with %0d units",
             n_stripes - stripes_before,
             last_stripe_count
             ));
      end
      $display("dump after a dropped write: every slot back at cycle %0d", cycle);
    end

    // Commits of two LPAs whose map entries refuse every access, one of a stripe programmed before
    // the dump and one still buffered at its start. The host commit of the first is answered with
    // an error, which sends its slot to the dump queue. In the dump both slots are programmed in
    // dump stripes and committed with the dump source, which keeps its outcome, and both are
    // released.
    begin
      int failing_slots[$];
      int stripes_at;
      longint quiet_since;
      rst_n   = 1'b0;
      running = 1'b0;
      dump_mode = 1'b0;
      wait_cycles(3);
      model_reset();
      defaults();
      start_after_reset();
      failing_lpa[21] = 1'b1;
      failing_lpa[31] = 1'b1;
      cq_ready_pct = 100;
      commit_pct = 100;
      for (int i = 0; i < 3; i++) begin
        write_lpa(20 + i, 1);
        if (20 + i == 21) begin
          failing_slots.push_back(last_write_slot);
        end
      end
      flush_req = 1'b1;
      flush_stream = '1;
      started = cycle;
      while (cycle < started + 5000 && commit_count[failing_slots[0]] == 0) begin
        @(negedge clk);
      end
      wait_cycles(300);
      flush_req = 1'b0;
      flush_stream = '0;
      if (commit_count[failing_slots[0]] != 1 || phase[failing_slots[0]] != P_QUEUED
          || queue_stream[failing_slots[0]] != DUMP) begin
        fail($sformatf("the commit of LPA 21 before the dump: %0d commits, slot in phase %s",
                       commit_count[failing_slots[0]], phase[failing_slots[0]].name()));
      end
      if (live_slots != (SLOT_W + 1)'(1)) begin
        fail($sformatf("%0d slots live after the failed host commit, expected 1", live_slots));
      end
      for (int i = 0; i < 2; i++) begin
        write_lpa(30 + i, 2);
        if (30 + i == 31) begin
          failing_slots.push_back(last_write_slot);
        end
      end
      wait_cycles(200);
      start_dump();
      flush_req = 1'b1;
      flush_stream = '1;

      // the run ends once the stripe count has stood still for 3000 cycles, or after 30000
      started = cycle;
      stripes_at = n_stripes;
      quiet_since = cycle;
      while (cycle < started + 30000 && cycle < quiet_since + 3000) begin
        @(negedge clk);
        if (n_stripes != stripes_at) begin
          stripes_at = n_stripes;
          quiet_since = cycle;
        end
      end
      flush_req = 1'b0;
      flush_stream = '0;
      foreach (failing_slots[k]) begin
        int n;
        int lpa;
        int expected;
        n = failing_slots[k];
        lpa = (k == 0) ? 21 : 31;
        expected = (k == 0) ? 2 : 1;
        if (commit_count[n] != expected || phase[n] != P_FREE) begin
          fail($sformatf("slot %0d of LPA %0d: %0d commits, phase %s, expected %0d and released",
                         n, lpa, commit_count[n], phase[n].name(), expected));
        end
        if (!expect_dump[n] || lpa_map[lpa] != expect_ppa[n]) begin
          fail($sformatf("LPA %0d maps to %h after the dump, not to its dump stripe at %h", lpa,
                         lpa_map[lpa], expect_ppa[n]));
        end
      end
      if (cycle >= started + 30000) begin
        fail($sformatf("programs still went on %0d cycles into the dump (%0d stripes)",
                       cycle - started, n_stripes));
      end
      if (live_slots != '0 || pending_commits != '0 || pool.size() != SLOTS) begin
        fail($sformatf("after the failing commits: live %0d, pending %0d, %0d slots back",
                       live_slots, pending_commits, pool.size()));
      end
      if (commits.size() != 0 || in_map.size() != 0 || at_flash.size() != 0
          || placing.size() != 0 || expect_return.size() != 0) begin
        fail($sformatf(
             "after the failing commits: %0d commits, %0d programs, %0d placements, %0d returns",
             commits.size() + in_map.size(), at_flash.size(), placing.size(),
             expect_return.size()));
      end
      $display("failing map entries: slots %0d and %0d committed %0d and %0d times, %0d stripes",
               failing_slots[0], failing_slots[1], commit_count[failing_slots[0]],
               commit_count[failing_slots[1]], n_stripes);
    end

    wait_cycles(20);
    $display("corner cases: joint %0d, two releases %0d, drops %0d, requeues %0d", c_joint,
             c_two_releases, c_drops, c_requeues);
    $display("corner cases: both lanes %0d, bypass reads %0d, gc units let go in a dump %0d",
             c_both_lanes, c_bypass_reads, n_gc_dropped);
    $display("corner cases: partial closes checked in a dump %0d, installs dropped %0d",
             n_dump_closes, n_lost);
    $display("corner cases: dump commits hit %0d missed %0d, slots committed twice %0d",
             n_dump_hits, n_dump_misses, n_twice);
    $display("corner cases: flags checked %0d (%0d after a reuse), drops %0d", n_flag_checks,
             n_reused_reads, n_drops_seen);
    $display("corner cases: commits read right after a supersede %0d", n_urgent);
    $display("corner cases: flag bypass reads, event half %0d and %0d, unpin half %0d and %0d",
             n_event_last, n_event_prior, n_unpin_last, n_unpin_prior);
    $display("corner cases: flag bypass selects, event half %0d and %0d, unpin half %0d and %0d",
             c_flag_paths[0], c_flag_paths[1], c_flag_paths[2], c_flag_paths[3]);
    if (n_dur_checks == 0 || n_hits == 0 || n_fails == 0 || n_pads == 0 || n_errors == 0
        || n_lost == 0 || n_dump_closes == 0 || n_twice == 0 || n_dump_hits == 0
        || n_dump_misses == 0 || n_flag_checks == 0 || n_drops_seen == 0 || n_urgent == 0
        || n_event_last == 0 || n_event_prior == 0 || n_unpin_last == 0 || n_unpin_prior == 0
        || c_flag_paths[0] == 0 || c_flag_paths[1] == 0 || c_flag_paths[2] == 0
        || c_flag_paths[3] == 0
        || n_remaps == 0 || n_gc_stripes == 0 || n_gc_dropped == 0 || n_close_grants == 0
        || c_joint == 0
        || c_two_releases == 0
        || c_drops == 0 || c_requeues == 0 || c_both_lanes == 0 || c_bypass_reads == 0) begin
      fail("a check or corner case never ran");
    end
    if (errors == 0) begin
      $display("PASS tb_wbuf (%0d cycles, %0d durable reads checked)", cycle, n_dur_checks);
      $finish;
    end else begin
      $display("FAIL tb_wbuf: %0d errors", errors);
      $fatal(1, "tb_wbuf failed");
    end
  end

endmodule
