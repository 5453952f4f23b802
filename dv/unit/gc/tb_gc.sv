module tb_gc;
  import ppl_pkg::*;
  import tb_gc_ref_pkg::*;

  // test geometry with a GC slot count that is not a power of two
  localparam ppl_cfg_t Cfg = '{
      channels: 8,
      dies_per_channel: 1,
      tlc_pages: 16,
      slc_pages: 8,
      superblocks: 32,
      lpas: 12288,
      slots: 128,
      gc_slots: 48,
      segment_entries: 1024,
      host_streams: 4,
      map_inflight: 64,
      log_sb_first: 1,
      log_sb_count: 4,
      fop_queue_depth: 8,
      rewrite_limit: 3
  };
  localparam int DIES = 8;
  localparam int SBS = 32;
  localparam int MAXP = 16;
  localparam int UNITS = UNITS_PER_PAGE;
  localparam int LPAS = 12288;
  localparam int HSLOTS = 128;
  localparam int GSLOTS = 48;
  localparam int HOST_STREAMS = 4;
  localparam int WATERMARK = 8;
  localparam int OUT_DEPTH = 4;
  localparam int EXCLUDE_ENTRIES = 4;
  localparam unit_addr_t GC_BASE = 28'h0030000;
  localparam int SB_HOST_OPEN = 29;
  localparam int SB_DUMP = 30;
  localparam int SB_GC_OPEN = 31;
  localparam int FLASH_UNITS = SBS * MAXP * DIES * UNITS;
  localparam longint WATCHDOG = 4_000_000;
  localparam int SETTLE = 800;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  typedef enum int {
    MODE_NORMAL,
    MODE_DUMP,
    MODE_RESET,
    MODE_UNCORR
  } mode_e;

  typedef struct {
    bit   valid;
    int   lpa;
    ppa_t ppa;
  } unit_t;

  typedef struct {
    bit   valid;
    int   lpa;
    ppa_t old_ppa;
    ppa_t new_ppa;
  } remap_exp_t;

  typedef struct {
    bit used;
    bit installed;
    int lpa;
    entry_t durable;
    int stream;
    bit superseded;
    bit commit_queued;
    bit flushed;
    bit late;
    longint commit_at;
  } hslot_t;

  typedef struct {
    int op_id;
    int sb;
    int page;
    int die;
    int slots[UNITS];
    longint ready;
  } read_t;

  typedef struct {
    int n;
    int slot[UNITS];
    int lpa[UNITS];
    ppa_t ppa[UNITS];
    longint ready;
  } group_t;

  typedef struct {
    int   slot;
    ppa_t ppa;
  } gcd_t;

  typedef struct {
    map_req_t req;
    longint   due;
  } mop_t;

  typedef struct {
    int sb;
    longint due;
  } sweep_t;

  typedef struct {
    int sb;
    bit exclude;
    int count;
    bit owned[HSLOTS];
  } exclusion_t;

  // clock, reset and DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic mounted;
  logic dump_active;
  logic hold_relocation;
  logic [SB_W:0] free_count;
  logic [15:0] gc_watermark;
  seq_t cur_seq;
  unit_addr_t gc_base;
  logic sweep_req_valid;
  logic sweep_req_ready;
  logic [SB_W-1:0] sweep_req_sb;
  logic sweep_rsp_valid;
  ppl_pkg::sweep_entry_t sweep_rsp;
  logic victim_valid;
  logic [SB_W-1:0] victim_sb;
  logic victim_done;
  logic victim_retire;
  logic [GC_SLOT_W+1:0] victim_relocs;
  logic gq_valid;
  logic gq_ready;
  map_req_t gq_req;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic gc_req_valid;
  logic gc_req_ready;
  logic [FL_DATA_W-1:0] gc_req_data;
  logic gc_req_last;
  logic [2:0] gc_req_cls;
  logic gc_sts_valid;
  logic [FL_DATA_W-1:0] gc_sts_data;
  logic gc_sts_last;
  logic bad_valid;
  logic [SB_W-1:0] bad_sb;
  logic [DIE_W-1:0] bad_die;
  logic adm_req_valid;
  logic [2:0] adm_req_kind;
  logic [15:0] adm_req_amount;
  logic adm_gnt;
  logic rec_drop_valid;
  logic [15:0] rec_drop_count;
  logic gcu_valid;
  logic gcu_ready;
  logic [GC_SLOT_W-1:0] gcu_gc_slot;
  lpa_t gcu_lpa;
  ppa_t gcu_old_ppa;
  logic gcu_last;
  logic gcd_valid;
  logic [GC_SLOT_W-1:0] gcd_gc_slot;
  ppa_t gcd_ppa;
  logic gcx_valid;
  logic [GC_SLOT_W-1:0] gcx_gc_slot;
  logic flush_req;
  logic [7:0] flush_stream;
  logic gc_active;
  logic [SB_W-1:0] gc_victim;
  logic evt_gc_victim;
  logic evt_gc_relocation;
  logic gc_busy;

  ppl_gc #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .mounted(mounted),
      .dump_active(dump_active),
      .hold_relocation(hold_relocation),
      .free_count(free_count),
      .gc_watermark(gc_watermark),
      .cur_seq(cur_seq),
      .gc_base(gc_base),
      .sweep_req_valid(sweep_req_valid),
      .sweep_req_ready(sweep_req_ready),
      .sweep_req_sb(sweep_req_sb),
      .sweep_rsp_valid(sweep_rsp_valid),
      .sweep_rsp(sweep_rsp),
      .victim_valid(victim_valid),
      .victim_sb(victim_sb),
      .victim_done(victim_done),
      .victim_retire(victim_retire),
      .victim_relocs(victim_relocs),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_req(gq_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .gc_req_valid(gc_req_valid),
      .gc_req_ready(gc_req_ready),
      .gc_req_data(gc_req_data),
      .gc_req_last(gc_req_last),
      .gc_req_cls(gc_req_cls),
      .gc_sts_valid(gc_sts_valid),
      .gc_sts_data(gc_sts_data),
      .gc_sts_last(gc_sts_last),
      .bad_valid(bad_valid),
      .bad_sb(bad_sb),
      .bad_die(bad_die),
      .adm_req_valid(adm_req_valid),
      .adm_req_kind(adm_req_kind),
      .adm_req_amount(adm_req_amount),
      .adm_gnt(adm_gnt),
      .rec_drop_valid(rec_drop_valid),
      .rec_drop_count(rec_drop_count),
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
      .flush_req(flush_req),
      .flush_stream(flush_stream),
      .gc_active(gc_active),
      .gc_victim(gc_victim),
      .evt_gc_victim(evt_gc_victim),
      .evt_gc_relocation(evt_gc_relocation),
      .gc_busy(gc_busy)
  );

  // stand-alone multipliers at full width against the reference product
  logic [53:0] mul_a;
  logic [21:0] mul_b;
  logic [75:0] mul_product;
  logic [53:0] mul_a_pipe[4];
  logic [21:0] mul_b_pipe[4];
  longint n_mul_checks;

  ppl_gc_mul #(
      .A_W(54),
      .B_W(22)
  ) u_mul_check (
      .clk(clk),
      .rst_n(rst_n),
      .a(mul_a),
      .b(mul_b),
      .product(mul_product)
  );

  // world
  geometry_t geo;
  sb_model_t tbl[SBS];
  // a bad die either failed a program in the superblock's own use or was bad before it opened
  bit failed_in_use[SBS][DIES];
  bit fl_valid[FLASH_UNITS];
  bit fl_erased[FLASH_UNITS];
  bit fl_uncorr[FLASH_UNITS];
  int fl_lpa[FLASH_UNITS];
  entry_t map_mem[LPAS];
  hslot_t hs[HSLOTS];
  bit stream_idle[HOST_STREAMS];
  int host_next;
  int gc_next;

  // GC bookkeeping by GC slot
  unit_t exp_check[GSLOTS];
  unit_t live[GSLOTS];
  unit_t at_wbuf[GSLOTS];
  remap_exp_t exp_remap[GSLOTS];
  bit slot_needed[GSLOTS];
  bit slot_reading[GSLOTS];
  bit gc_mem_valid[GSLOTS];
  ppa_t gc_mem[GSLOTS];
  int gc_ops_out;
  int relocs_out;
  int checks_out;

  // flash scheduler model
  read_t reads_q[$];
  longint die_ready[DIES];
  int req_beat;
  fl_req_hdr_t req_hdr;
  read_t req_cur;
  bit sending;
  read_t sts_cur;
  int sts_beat;

  // energy model
  bit gnt_last;
  longint adm_wait;
  longint adm_age;
  int adm_kind_now;
  int read_grants;
  int reads_issued;
  int prog_grants;
  int prog_abandoned;
  int groups_started;
  int new_requests_in_dump;
  bit hold_in_dump;
  bit hold_reloc_on;
  int batch_left;
  int batch_skip;
  int batch_units;
  int batch_groups;
  longint n_batches;
  bit hold_reloc_d1;
  longint n_reloc_held;
  bit drop_in_dump;
  int drop_index;
  longint n_units_dropped;

  // write buffer model
  bit tb_group_open;
  group_t group_cur;
  group_t programs_q[$];
  gcd_t gcd_q[$];
  int exp_drops;
  int got_drops;

  // map pipeline and hold model
  mop_t mq[$];
  longint mq_last_due;
  // slots whose tags hold units of the running pass, and of each earlier victim still excluded
  bit pass_owned[HSLOTS];
  int pass_count;
  int pass_hist[16];
  bit pass_found_tag;
  exclusion_t entries[$];
  int recent_lpa[$];

  // block manager model
  sweep_t sweep_q[$];
  longint sweep_last_due;

  // pass state
  mode_e mode;
  bit pass_on;
  int cur_victim;
  int exp_victim;
  bit exp_victim_checked;
  bit pass_uncorr_seen;
  longint uncorr_cycle;
  int late_reads;
  bit read_done_map[MAXP][DIES];
  int reloc_hits;
  int evt_reloc_count;
  int n_victims;
  int n_dones;
  bit host_on;
  bit commits_on;
  bit dump_d1;
  longint dump_cycle;
  int checks_after_dump;
  longint busy_low_cycle;
  bit late_policy;
  int ready_gq_pct;
  int ready_req_pct;
  int ready_gcu_pct;
  int ready_sweep_pct;
  int grant_max;

  // counters
  longint cycle;
  int errors;
  longint n_checks;
  longint n_relocated;
  longint n_host_wins;
  longint n_exclusions;
  longint n_flushes;
  longint n_victim_checks;
  longint n_resets;
  longint n_dumps;
  longint n_retires;
  longint n_ties;
  longint n_late_closes;
  longint n_excluded_choices;
  longint n_rechosen;
  longint n_reloc_checks;
  longint n_full_worlds;
  longint n_bad_die_relocs;
  longint n_small_victims;
  longint n_end_batches;
  longint n_bad_die_uncorr;
  longint n_failed_die_freed;
  longint n_bad_uncorr_kept;
  int pass_bad_uncorr;
  int victim_failed_live;

  // a program of the next victim that fails late, reported in its verify or in its pass
  typedef enum int {
    LATE_NONE,
    LATE_IN_PASS,
    LATE_IN_VERIFY
  } late_e;
  late_e late_kind;
  int late_sb;
  int late_die;
  bit late_sent;
  int pass_late_uncorr;
  bit [MAX_DIES-1:0] known_bad;
  longint n_late_events;
  longint n_late_kept;
  longint n_noise_events;
  int worlds_made;
  int max_relocs;
  bit was_excluded[SBS];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR tb_gc @%0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL tb_gc: too many errors");
      $fatal(1, "tb_gc: too many errors");
    end
  endfunction

  function automatic int rnd(int lo, int hi);
    return int'($urandom_range(hi, lo));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int flash_index(int sb, int page, int die, int unit);
    return ((sb * MAXP + page) * DIES + die) * UNITS + unit;
  endfunction

  function automatic ppa_t make_ppa(int sb, int page, int die, int unit);
    ppa_t p;
    p.sb   = SB_W'(sb);
    p.page = PAGE_W'(page);
    p.die  = DIE_W'(die);
    p.unit = UNIT_W'(unit);
    return p;
  endfunction

  function automatic int pages_of(int sb);
    return tbl[sb].slc ? Cfg.slc_pages : Cfg.tlc_pages;
  endfunction

  function automatic void count_sub(entry_t e);
    ppa_t p;
    if (!entry_is_ppa(e)) return;
    p = entry_ppa(e);
    if (tbl[p.sb].valid == 0) fail($sformatf("valid count of superblock %0d below zero", p.sb));
    else tbl[p.sb].valid--;
  endfunction

  function automatic void count_add(entry_t e);
    ppa_t p;
    if (!entry_is_ppa(e)) return;
    p = entry_ppa(e);
    tbl[p.sb].valid++;
  endfunction

  function automatic bit in_excl(int sb);
    foreach (entries[i]) if (entries[i].exclude && entries[i].sb == sb) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int reference_victim();
    bit excluded[] = new[SBS];
    foreach (excluded[i]) excluded[i] = in_excl(i);
    if (entries.size() >= EXCLUDE_ENTRIES) return -1;
    return best_victim(tbl, geo, cur_seq[31:0], excluded);
  endfunction

  // the host slot is free again once nothing refers to it
  function automatic void host_release(int s);
    hs[s].used = 1'b0;
    hs[s].installed = 1'b0;
    hs[s].commit_queued = 1'b0;
    hs[s].superseded = 1'b0;
    hs[s].flushed = 1'b0;
    hs[s].late = 1'b0;
    hs[s].commit_at = NEVER;
  endfunction

  function automatic void host_supersede(int s);
    hs[s].superseded = 1'b1;
    held_clear(s);
    if (!hs[s].commit_queued) host_release(s);
  endfunction

  function automatic void held_set(int s);
    if (!pass_owned[s]) pass_count++;
    pass_owned[s]  = 1'b1;
    pass_found_tag = 1'b1;
  endfunction

  // a slot that commits or leaves the map no longer holds any victim's unit
  function automatic void held_clear(int s);
    if (pass_owned[s]) pass_count--;
    pass_owned[s] = 1'b0;
    for (int i = entries.size() - 1; i >= 0; i--) begin
      if (entries[i].owned[s]) begin
        entries[i].owned[s] = 1'b0;
        entries[i].count--;
      end
      if (entries[i].count == 0) entries.delete(i);
    end
  endfunction

  function automatic void push_mop(map_req_t req, int delay);
    mop_t   m;
    longint due;
    due = cycle + delay;
    if (due < mq_last_due) due = mq_last_due;
    mq_last_due = due;
    m.req = req;
    m.due = due;
    mq.push_back(m);
  endfunction

  // one written page, a share of its units live in the map and some stale
  function automatic void fill_page(int sb, int page, int die, int pct, ref int lpa_next);
    for (int unit = 0; unit < UNITS; unit++) begin
      int idx;
      idx = flash_index(sb, page, die, unit);
      fl_erased[idx] = 1'b0;
      if (chance(pct) && lpa_next < LPAS) begin
        fl_valid[idx] = 1'b1;
        fl_lpa[idx] = lpa_next;
        map_mem[lpa_next] = entry_from_ppa(make_ppa(sb, page, die, unit));
        lpa_next++;
      end else if (chance(55)) begin
        fl_valid[idx] = 1'b1;
        fl_lpa[idx]   = chance(2) ? rnd(LPAS, LPAS + 500) : rnd(0, LPAS - 1);
      end
    end
  endfunction

  // a page whose program failed, every unit uncorrectable
  function automatic void tear_page(int sb, int page, int die);
    for (int unit = 0; unit < UNITS; unit++) begin
      int idx;
      idx = flash_index(sb, page, die, unit);
      fl_erased[idx] = 1'b0;
      fl_uncorr[idx] = 1'b1;
      fl_valid[idx] = chance(50);
      fl_lpa[idx] = rnd(0, LPAS - 1);
    end
  endfunction

  // world setup, while the DUT is in reset
  function automatic void setup_world();
    int lpa_next;
    int order[$];
    bit all_full;
    for (int sb = 0; sb < SBS; sb++) begin
      int r;
      tbl[sb].state = int'(SBS_FREE);
      tbl[sb].slc = 1'b0;
      tbl[sb].bad = '0;
      tbl[sb].valid = 0;
      tbl[sb].erase = rnd(0, 7);
      tbl[sb].close_seq = $urandom();
      for (int d = 0; d < DIES; d++) failed_in_use[sb][d] = 1'b0;
      if (chance(25)) begin
        tbl[sb].bad[rnd(0, DIES-1)] = 1'b1;
        if (chance(40)) tbl[sb].bad[rnd(0, DIES-1)] = 1'b1;
      end
      if (chance(35)) begin
        int d;
        d = rnd(0, DIES - 1);
        failed_in_use[sb][d] = !tbl[sb].bad[d];
        tbl[sb].bad[d] = 1'b1;
      end
      r = rnd(0, 99);
      if (sb == 0 || (sb >= 1 && sb <= 4) || sb == SB_DUMP) tbl[sb].state = int'(SBS_RESERVED);
      else if (sb == SB_GC_OPEN || sb == SB_HOST_OPEN) tbl[sb].state = int'(SBS_OPEN);
      else if (r < 62) tbl[sb].state = int'(SBS_CLOSED);
      else if (r < 76) tbl[sb].state = int'(SBS_FREE);
      else if (r < 84) tbl[sb].state = int'(SBS_ERASED);
      else if (r < 90) tbl[sb].state = int'(SBS_OPEN);
      else if (r < 95) tbl[sb].state = int'(SBS_RELEASING);
      else tbl[sb].state = int'(SBS_RETIRED);
      if (tbl[sb].state == int'(SBS_CLOSED) && chance(20)) tbl[sb].slc = 1'b1;
    end
    if (chance(30)) begin
      // a score tie between two superblocks
      int a;
      int b;
      a = rnd(5, 14);
      b = rnd(15, 28);
      tbl[a].state = int'(SBS_CLOSED);
      tbl[b].state = int'(SBS_CLOSED);
      tbl[b].slc = tbl[a].slc;
      tbl[b].bad = tbl[a].bad;
      failed_in_use[b] = failed_in_use[a];
      tbl[b].close_seq = tbl[a].close_seq;
    end
    for (int i = 0; i < FLASH_UNITS; i++) begin
      fl_valid[i] = 1'b0;
      fl_erased[i] = 1'b1;
      fl_uncorr[i] = 1'b0;
      fl_lpa[i] = 0;
    end
    foreach (map_mem[l]) map_mem[l] = ENTRY_UNMAPPED;

    // closed superblocks get data, some with every unit stale and some full
    for (int sb = 0; sb < SBS; sb++) if (tbl[sb].state == int'(SBS_CLOSED)) order.push_back(sb);
    order.shuffle();
    lpa_next = 0;
    // every fourth world has only full closed superblocks, none of which may become a victim
    worlds_made++;
    all_full = worlds_made % 4 == 3;
    if (all_full) n_full_worlds++;
    foreach (order[k]) begin
      int sb;
      int pct;
      int written;
      int fracs[8] = '{0, 1, 4, 10, 25, 50, 90, 100};
      sb = order[k];
      if (all_full && lpa_next + capacity(tbl[sb], geo) > LPAS) begin
        tbl[sb].state = int'(SBS_FREE);
        continue;
      end
      pct = all_full ? 100 : fracs[rnd(0, 7)];
      written = (all_full || chance(85)) ? pages_of(sb) : rnd(1, pages_of(sb) - 1);
      for (int die = 0; die < DIES; die++) begin
        if (!tbl[sb].bad[die]) begin
          for (int page = 0; page < written; page++) fill_page(sb, page, die, pct, lpa_next);
        end else if (failed_in_use[sb][die] && !all_full) begin
          int failed;
          int torn;
          // pages before the failed program hold data, the failed one and those queued behind
          // it read back uncorrectable, and a queued program may still have succeeded
          failed = rnd(0, written - 1);
          torn = rnd(0, 2);
          for (int page = 0; page < failed; page++) fill_page(sb, page, die, pct, lpa_next);
          for (int page = failed; page <= failed + torn && page < written; page++) begin
            tear_page(sb, page, die);
          end
          if (chance(25) && failed + torn + 1 < written) begin
            fill_page(sb, failed + torn + 1, die, pct, lpa_next);
          end
        end else begin
          failed_in_use[sb][die] = 1'b0;
          // a die bad before the superblock opened may hold an earlier use's pages
          if (chance(50)) begin
            int stale;
            stale = rnd(1, pages_of(sb));
            for (int page = 0; page < stale; page++) begin
              if (chance(10)) tear_page(sb, page, die);
              else fill_page(sb, page, die, 0, lpa_next);
            end
          end
        end
      end
    end
    foreach (map_mem[l]) count_add(map_mem[l]);

    // host slots, some of them holding victim units behind their tags
    for (int s = 0; s < HSLOTS; s++) begin
      host_release(s);
      pass_owned[s] = 1'b0;
    end
    pass_count = 0;
    foreach (pass_hist[i]) pass_hist[i] = 0;
    for (int st = 0; st < HOST_STREAMS; st++) stream_idle[st] = chance(60);
    for (int s = 0; s < 24; s++) begin
      int l;
      l = rnd(0, LPAS - 1);
      if (!entry_is_ppa(map_mem[l]) || !chance(70)) continue;
      hs[s].used = 1'b1;
      hs[s].installed = 1'b1;
      hs[s].lpa = l;
      hs[s].durable = map_mem[l];
      hs[s].stream = rnd(0, HOST_STREAMS - 1);
      hs[s].commit_at = stream_idle[hs[s].stream] ? NEVER : longint'(rnd(200, 3000));
      map_mem[l] = entry_from_tag(slot_t'(s));
    end
    host_next = 0;
    gc_next   = 0;
    entries.delete();
    foreach (was_excluded[i]) was_excluded[i] = 1'b0;
    recent_lpa.delete();
    cur_seq = {$urandom(), $urandom()};
    late_policy = chance(40);
    ready_gq_pct = rnd(30, 100);
    ready_req_pct = rnd(30, 100);
    ready_gcu_pct = rnd(30, 100);
    ready_sweep_pct = rnd(20, 100);
    grant_max = chance(30) ? 60 : 6;
  endfunction

  // everything in flight is forgotten at a reset
  function automatic void clear_flight();
    foreach (exp_check[i]) begin
      exp_check[i].valid = 1'b0;
      live[i].valid = 1'b0;
      at_wbuf[i].valid = 1'b0;
      exp_remap[i].valid = 1'b0;
      slot_needed[i] = 1'b0;
      slot_reading[i] = 1'b0;
      gc_mem_valid[i] = 1'b0;
    end
    gc_ops_out = 0;
    batch_left = 0;
    batch_skip = 0;
    relocs_out = 0;
    checks_out = 0;
    reads_q.delete();
    foreach (die_ready[d]) die_ready[d] = 0;
    req_beat = 0;
    sending = 1'b0;
    sts_beat = 0;
    gnt_last = 1'b0;
    adm_age = 0;
    adm_wait = 0;
    read_grants = 0;
    reads_issued = 0;
    prog_grants = 0;
    prog_abandoned = 0;
    groups_started = 0;
    tb_group_open = 1'b0;
    group_cur.n = 0;
    programs_q.delete();
    gcd_q.delete();
    exp_drops = 0;
    got_drops = 0;
    mq.delete();
    mq_last_due = 0;
    sweep_q.delete();
    sweep_last_due = 0;
    pass_on = 1'b0;
    pass_found_tag = 1'b0;
    sweep_last_due = 0;
  endfunction

  function automatic void start_pass_tracking();
    foreach (read_done_map[p, d]) read_done_map[p][d] = 1'b0;
    pass_found_tag = 1'b0;
    pass_uncorr_seen = 1'b0;
    pass_bad_uncorr = 0;
    pass_late_uncorr = 0;
    uncorr_cycle = NEVER;
    late_reads = 0;
    reloc_hits = 0;
    evt_reloc_count = 0;
    read_grants = 0;
    reads_issued = 0;
    prog_grants = 0;
    prog_abandoned = 0;
    groups_started = 0;
    exp_drops = 0;
    got_drops = 0;
    checks_after_dump = 0;
  endfunction

  // checks at the end of a pass, against what the rules require of it
  function automatic void end_of_pass();
    bit keep;
    bit settled;
    exclusion_t e;
    int pages;
    int unread;
    pages = pages_of(cur_victim);
    unread = 0;
    for (int p = 0; p < pages; p++) begin
      for (int d = 0; d < DIES; d++) begin
        if (!read_done_map[p][d] && !pass_uncorr_seen && !dump_active) begin
          if (unread == 0) fail($sformatf("victim %0d page %0d die %0d never read", cur_victim, p, d));
          unread++;
        end
      end
    end
    if (unread > 1) fail($sformatf("victim %0d has %0d pages never read", cur_victim, unread));
    foreach (exp_check[i]) begin
      if (exp_check[i].valid && !dump_active) fail($sformatf("slot %0d never checked", i));
      if (live[i].valid && !dump_active)
        fail($sformatf("live unit in slot %0d never relocated", i));
      if (at_wbuf[i].valid) fail($sformatf("unit in slot %0d never programmed", i));
      if (exp_remap[i].valid) fail($sformatf("unit in slot %0d never remapped", i));
    end
    if (gc_ops_out != 0)
      fail($sformatf("%0d GC map operations outstanding at pass end", gc_ops_out));
    if (relocs_out != 0) fail($sformatf("%0d relocations outstanding at pass end", relocs_out));
    if (read_grants != reads_issued) begin
      fail($sformatf("%0d read grants, %0d reads", read_grants, reads_issued));
    end
    // a program granted in a dump carries no units, and its records are given back
    if (prog_grants - prog_abandoned != groups_started) begin
      fail($sformatf("%0d program grants, %0d groups", prog_grants, groups_started));
    end
    if (tb_group_open) fail("a GC group is still open at pass end");
    if (exp_drops != got_drops)
      fail($sformatf("record drops %0d, expected %0d", got_drops, exp_drops));
    if (evt_reloc_count != reloc_hits) begin
      fail($sformatf("relocation events %0d, remap hits %0d", evt_reloc_count, reloc_hits));
    end
    if (victim_retire != pass_uncorr_seen)
      fail("victim retire does not follow the uncorrectable read");

    // A pass that is not retired or cut by a dump leaves no unit of its victim in the map,
    // those on its bad dies included. Units behind buffer tags wait for their commits.
    if (!pass_uncorr_seen && !dump_active) begin
      int left;
      left = 0;
      foreach (map_mem[l]) if (entry_is_ppa(map_mem[l]) && int'(entry_ppa(map_mem[l]).sb) == cur_victim) left++;
      if (left != 0) fail($sformatf("victim %0d ended its pass with %0d units still mapped", cur_victim, left));
      else if (victim_failed_live > 0) n_failed_die_freed++;
      if (pass_bad_uncorr > 0) n_bad_uncorr_kept++;
      if (pass_late_uncorr > 0) n_late_kept++;
    end
    late_kind = LATE_NONE;
    // Slots only leave the set at the end of a pass, so a set still held now was held when
    // the pass ended, and one empty for the last 16 cycles was empty then.
    keep = !pass_uncorr_seen && !dump_active;
    settled = 1'b1;
    foreach (pass_hist[i]) if (pass_hist[i] != 0) settled = 1'b0;
    if (!dump_active && pass_count > 0 && !flush_req) begin
      fail("no flush for a victim held behind buffer tags");
    end
    if (settled && flush_req) fail("flush with no unit held behind a buffer tag");
    if (dump_active && flush_req) fail("flush from GC in a dump");
    if (flush_req || pass_count > 0) begin
      e.sb = cur_victim;
      e.exclude = keep;
      e.count = pass_count;
      e.owned = pass_owned;
      if (e.count > 0) entries.push_back(e);
      if (keep && e.count > 0) begin
        n_exclusions++;
        was_excluded[cur_victim] = 1'b1;
      end
    end
    foreach (pass_owned[i]) pass_owned[i] = 1'b0;
    pass_count = 0;
    if (pass_uncorr_seen) begin
      tbl[cur_victim].state = int'(SBS_RETIRED);
      n_retires++;
    end
  endfunction

  // checks the DUT outputs that must be idle in reset
  function automatic void check_reset_outputs();
    if (sweep_req_valid || gq_valid || gc_req_valid || adm_req_valid || gcu_valid || flush_req ||
        victim_valid || victim_done || rec_drop_valid || gc_active || evt_gc_relocation) begin
      fail("an output is active in reset");
    end
  endfunction

  // all models, one step per clock edge
  always @(posedge clk) begin : models
    bit tb_busy_prev;
    bit pass_on_prev;
    int relocs_known;
    // in a dump only checks in the map keep GC busy, since units handed over may never be programmed
    tb_busy_prev = dump_d1 ? checks_out > 0 : gc_ops_out > 0 || relocs_out > 0;
    pass_on_prev = pass_on;
    relocs_known = checks_out + relocs_out;
    foreach (live[i]) relocs_known += live[i].valid ? 1 : 0;
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_gc: watchdog expired at cycle %0d", cycle);
      $fatal(1, "tb_gc: watchdog");
    end

    // full-width multiplier check
    mul_a_pipe[3] = mul_a_pipe[2];
    mul_b_pipe[3] = mul_b_pipe[2];
    mul_a_pipe[2] = mul_a_pipe[1];
    mul_b_pipe[2] = mul_b_pipe[1];
    mul_a_pipe[1] = mul_a_pipe[0];
    mul_b_pipe[1] = mul_b_pipe[0];
    mul_a_pipe[0] = mul_a;
    mul_b_pipe[0] = mul_b;
    if (cycle > 5 && !$isunknown(mul_a_pipe[3])) begin
      if (mul_product != 76'(mul_a_pipe[3]) * 76'(mul_b_pipe[3])) fail("multiplier product");
      n_mul_checks++;
    end
    mul_a <= {$urandom(), $urandom()};
    mul_b <= chance(10) ? '1 : 22'($urandom());

    if (!rst_n) begin
      check_reset_outputs();
      clear_flight();
      adm_gnt <= 1'b0;
      sweep_rsp_valid <= 1'b0;
      map_rsp_valid <= 1'b0;
      gc_sts_valid <= 1'b0;
      gc_sts_last <= 1'b0;
      gcd_valid <= 1'b0;
      gcx_valid <= 1'b0;
      bad_valid <= 1'b0;
      late_kind = LATE_NONE;
      drop_index = 0;
      dump_d1 = 1'b0;
    end else begin
      // gc_active follows the pass
      if (gc_active != (victim_valid || (pass_on_prev && !victim_done)))
        fail("gc_active does not follow the pass");
      if (evt_gc_victim != victim_valid) fail("victim event does not match victim_valid");
      if (tb_busy_prev && !gc_busy) fail("gc_busy low with GC work outstanding");

      // Every unit from its check to the result of its remap counts on the victim. A dump lets
      // live units go without a result, so the bound holds only before one.
      if (!dump_active && !dump_d1 && int'(victim_relocs) < relocs_known) begin
        fail($sformatf("victim relocation count %0d, at least %0d outstanding", victim_relocs, relocs_known));
      end
      if (!pass_on_prev && !victim_valid && victim_relocs != '0) begin
        fail($sformatf("victim relocation count %0d outside a pass", victim_relocs));
      end
      if (victim_done && victim_relocs != '0) fail($sformatf("pass ended with %0d relocations counted", victim_relocs));
      if (relocs_known > 0) n_reloc_checks++;
      if (int'(victim_relocs) > max_relocs) max_relocs = int'(victim_relocs);
      if (evt_gc_relocation) evt_reloc_count++;

      // failed programs reported by the flash scheduler, the planned one and others of
      // superblocks that cannot be a victim
      bad_valid <= 1'b0;
      if (late_kind == LATE_IN_VERIFY && !late_sent && dut.pass_q == ppl_gc_pkg::PASS_VERIFY ||
          late_kind == LATE_IN_PASS && !late_sent && pass_on && cur_victim == late_sb) begin
        bad_valid <= 1'b1;
        bad_sb <= SB_W'(late_sb);
        bad_die <= DIE_W'(late_die);
        late_sent = 1'b1;
        n_late_events++;
      end else if (chance(1)) begin
        int sb;
        sb = rnd(0, SBS - 1);
        if (tbl[sb].state != int'(SBS_CLOSED)) begin
          bad_valid <= 1'b1;
          bad_sb <= SB_W'(sb);
          bad_die <= DIE_W'(rnd(0, DIES - 1));
          n_noise_events++;
        end
      end

      // sweep port
      if (sweep_req_valid && sweep_req_ready) begin
        sweep_t s;
        if (sweep_req_sb >= SBS) fail($sformatf("sweep of superblock %0d", sweep_req_sb));
        s.sb  = int'(sweep_req_sb);
        s.due = cycle + rnd(1, 4);
        if (s.due < sweep_last_due) s.due = sweep_last_due;
        sweep_last_due = s.due;
        sweep_q.push_back(s);
      end
      if (sweep_q.size() > 0 && sweep_q[0].due <= cycle) begin
        sweep_t s;
        ppl_pkg::sweep_entry_t e;
        s = sweep_q.pop_front();
        e.sb = SB_W'(s.sb);
        e.state = 3'(tbl[s.sb].state);
        e.slc = tbl[s.sb].slc;
        e.bad_dies = tbl[s.sb].bad;
        e.valid_count = VCOUNT_W'(tbl[s.sb].valid);
        e.close_seq = tbl[s.sb].close_seq;
        sweep_rsp <= e;
        sweep_rsp_valid <= 1'b1;
      end else begin
        sweep_rsp_valid <= 1'b0;
        sweep_rsp <= 'x;
      end
      sweep_req_ready <= chance(ready_sweep_pct);

      // admission
      if (adm_req_valid) begin
        if ((adm_req_kind == 3'(ADM_GC_READ) && adm_req_amount != 16'd1) ||
            (adm_req_kind == 3'(ADM_GC_PROGRAM) && adm_req_amount != 16'(UNITS)) ||
            (adm_req_kind != 3'(ADM_GC_READ) && adm_req_kind != 3'(ADM_GC_PROGRAM))) begin
          fail($sformatf("admission kind %0d amount %0d", adm_req_kind, adm_req_amount));
        end
        if (adm_age == 0) begin
          if (adm_req_kind == 3'(ADM_GC_READ) && hold_reloc_d1) fail("GC read requested while relocation was held");
          if (dump_d1) begin
            new_requests_in_dump++;
            fail("admission request raised in a dump");
          end
          if (adm_req_kind == 3'(ADM_GC_READ) && uncorr_cycle != NEVER &&
              cycle - 1 > uncorr_cycle + 2) begin
            late_reads++;
            fail("read requested after an uncorrectable read");
          end
          adm_wait = rnd(0, grant_max);
          adm_kind_now = int'(adm_req_kind);
        end
        if (adm_kind_now != int'(adm_req_kind)) fail("admission request changed while waiting");
        adm_age++;
      end
      if (adm_req_valid && adm_gnt) begin
        if (adm_req_kind == 3'(ADM_GC_READ)) read_grants++;
        else prog_grants++;
        if (adm_req_kind == 3'(ADM_GC_PROGRAM) && dump_active) begin
          prog_abandoned++;
          exp_drops += UNITS;
        end
        adm_age = 0;
      end
      if (!adm_req_valid) adm_age = 0;
      if (adm_req_valid && !adm_gnt && adm_age > adm_wait && !(dump_active && hold_in_dump)) begin
        adm_gnt <= 1'b1;
      end else adm_gnt <= 1'b0;

      // read requests
      if (gc_req_valid && gc_req_ready) begin
        if (gc_req_cls != 3'(FCLS_GC)) fail("GC read not in class GC");
        if (req_beat == 0) begin
          req_hdr = fl_req_hdr_t'(gc_req_data);
          if (req_hdr.op != 3'(FOP_READ) || req_hdr.slc || req_hdr.unit_count != 5'(UNITS))
            fail("bad read header");
          if (!pass_on || int'(req_hdr.block) != cur_victim)
            fail($sformatf("read of block %0d outside the victim", req_hdr.block));
          if (req_hdr.die >= DIES) fail($sformatf("read of die %0d", req_hdr.die));
          if (req_hdr.page >= pages_of(cur_victim))
            fail($sformatf("read of page %0d", req_hdr.page));
          else if (read_done_map[req_hdr.page][req_hdr.die]) fail("page read twice in one pass");
          else read_done_map[req_hdr.page][req_hdr.die] = 1'b1;
          reads_issued++;
          if (reads_issued > read_grants) fail("read issued without admission");
          if (gc_req_last) fail("read header without units");
          req_cur.op_id = int'(req_hdr.op_id);
          req_cur.sb = int'(req_hdr.block);
          req_cur.page = int'(req_hdr.page);
          req_cur.die = int'(req_hdr.die);
          req_beat = 1;
        end else begin
          fl_req_unit_t u;
          int slot;
          u = fl_req_unit_t'(gc_req_data);
          slot = int'(u.addr - GC_BASE);
          // the spare fields of a read are zero
          if (int'(u.unit) != req_beat - 1 || u.spare_valid || u.spare_lpa != '0) fail("bad read unit beat");
          if (slot < 0 || slot >= GSLOTS) fail($sformatf("read into GC slot %0d", slot));
          else begin
            if ((slot_needed[slot] || slot_reading[slot]) && !dump_active) begin
              fail($sformatf("GC slot %0d taken while still needed", slot));
            end
            slot_reading[slot] = 1'b1;
            req_cur.slots[req_beat-1] = slot;
          end
          if (gc_req_last != (req_beat == UNITS)) fail("read length");
          if (req_beat == UNITS) begin
            longint r;
            r = cycle + rnd(10, 120);
            if (r <= die_ready[req_cur.die]) r = die_ready[req_cur.die] + 1;
            die_ready[req_cur.die] = r;
            req_cur.ready = r;
            reads_q.push_back(req_cur);
            req_beat = 0;
          end else begin
            req_beat++;
          end
        end
      end
      gc_req_ready <= chance(ready_req_pct);

      // read statuses, one beat per cycle
      if (!sending && reads_q.size() > 0) begin
        int pick;
        pick = -1;
        foreach (reads_q[i]) begin
          if (reads_q[i].ready <= cycle && (pick < 0 || reads_q[i].ready < reads_q[pick].ready))
            pick = i;
        end
        if (pick >= 0) begin
          sts_cur = reads_q[pick];
          reads_q.delete(pick);
          sending  = 1'b1;
          sts_beat = 0;
        end
      end
      if (sending) begin
        if (sts_beat == 0) begin
          fl_sts_hdr_t h;
          bit any_uncorr;
          bit all_erased;
          any_uncorr = 1'b0;
          all_erased = 1'b1;
          for (int u = 0; u < UNITS; u++) begin
            int idx;
            int slot;
            idx  = flash_index(sts_cur.sb, sts_cur.page, sts_cur.die, u);
            slot = sts_cur.slots[u];
            any_uncorr |= fl_uncorr[idx];
            all_erased &= fl_erased[idx];
            gc_mem[slot] = make_ppa(sts_cur.sb, sts_cur.page, sts_cur.die, u);
            gc_mem_valid[slot] = 1'b1;
            slot_reading[slot] = 1'b0;
            if (candidate(fl_valid[idx], fl_erased[idx], fl_uncorr[idx], fl_lpa[idx], LPAS)) begin
              exp_check[slot].valid = 1'b1;
              exp_check[slot].lpa = fl_lpa[idx];
              exp_check[slot].ppa = make_ppa(sts_cur.sb, sts_cur.page, sts_cur.die, u);
              slot_needed[slot] = 1'b1;
            end else begin
              slot_needed[slot] = 1'b0;
            end
          end
          h = '0;
          h.op_id = OP_ID_W'(sts_cur.op_id);
          h.result = any_uncorr ? 2'(FRES_UNCORRECTABLE) : 2'(FRES_OK);
          h.erased = all_erased;
          h.unit_count = 5'(UNITS);
          gc_sts_data <= FL_DATA_W'(h);
          gc_sts_last <= 1'b0;
        end else begin
          fl_sts_unit_t su;
          int idx;
          idx = flash_index(sts_cur.sb, sts_cur.page, sts_cur.die, sts_beat - 1);
          su = '0;
          su.unit = UNIT_W'(sts_beat - 1);
          su.uncorrectable = fl_uncorr[idx];
          su.erased = fl_erased[idx];
          su.spare_valid = fl_valid[idx];
          su.spare_lpa = LPA_W'(fl_lpa[idx]);
          if (fl_uncorr[idx] && known_bad[sts_cur.die]) begin
            pass_bad_uncorr++;
            n_bad_die_uncorr++;
            if (late_kind != LATE_NONE && sts_cur.die == late_die) pass_late_uncorr++;
          end else if (fl_uncorr[idx] && !pass_uncorr_seen) begin
            pass_uncorr_seen = 1'b1;
            uncorr_cycle = cycle;
          end
          gc_sts_data <= FL_DATA_W'(su);
          gc_sts_last <= sts_beat == UNITS;
        end
        gc_sts_valid <= 1'b1;
        if (sts_beat == UNITS) sending = 1'b0;
        sts_beat++;
      end else begin
        gc_sts_valid <= 1'b0;
        gc_sts_last  <= 1'b0;
        gc_sts_data  <= 'x;
      end

      // GC queue into the map
      if (gq_valid && gq_ready) begin
        int s;
        s = int'(gq_req.gc_slot);
        if (gq_req.src != 3'(MSRC_GC)) fail("GC queue entry without the GC source");
        if (s >= GSLOTS) fail($sformatf("GC slot %0d out of range", s));
        else if (gq_req.op == 3'(MOP_GC_CHECK)) begin
          if (!exp_check[s].valid || int'(gq_req.lpa) != exp_check[s].lpa ||
              gq_req.expected != entry_from_ppa(
                  exp_check[s].ppa
              )) begin
            fail($sformatf("unexpected GC check slot %0d lpa %0d", s, gq_req.lpa));
          end
          exp_check[s].valid = 1'b0;
          if (dump_d1) checks_after_dump++;
          n_checks++;
          checks_out++;
        end else if (gq_req.op == 3'(MOP_REMAP)) begin
          if (!exp_remap[s].valid || int'(gq_req.lpa) != exp_remap[s].lpa ||
              gq_req.expected != entry_from_ppa(
                  exp_remap[s].old_ppa
              ) || gq_req.ppa != entry_from_ppa(
                  exp_remap[s].new_ppa
              )) begin
            fail($sformatf("unexpected remap slot %0d lpa %0d", s, gq_req.lpa));
          end
          exp_remap[s].valid = 1'b0;
        end else begin
          fail($sformatf("GC queue operation %0d", gq_req.op));
        end
        gc_ops_out++;
        push_mop(gq_req, rnd(2, 14));
      end
      gq_ready <= chance(ready_gq_pct);

      // host traffic through the same map pipeline
      if (host_on && mq.size() < 12) begin
        int r;
        r = rnd(0, 99);
        if (r < 5) begin
          int s;
          s = -1;
          for (int i = 0; i < HSLOTS; i++) begin
            if (!hs[(host_next+i)%HSLOTS].used) begin
              s = (host_next + i) % HSLOTS;
              break;
            end
          end
          if (s >= 0) begin
            map_req_t q;
            host_next = s + 1;
            hs[s].used = 1'b1;
            hs[s].installed = 1'b0;
            hs[s].lpa = (recent_lpa.size() > 0 && chance(60)) ?
                recent_lpa[rnd(0, recent_lpa.size()-1)] : rnd(0, LPAS - 1);
            hs[s].stream = rnd(0, HOST_STREAMS - 1);
            hs[s].commit_at = stream_idle[hs[s].stream] ? NEVER : cycle + rnd(50, 1500);
            q = '0;
            q.op = 3'(MOP_INSTALL);
            q.src = 3'(MSRC_HOST);
            q.lpa = LPA_W'(hs[s].lpa);
            q.slot = SLOT_W'(s);
            push_mop(q, rnd(1, 6));
          end
        end else if (r < 7) begin
          map_req_t q;
          q = '0;
          q.op = 3'(MOP_TRIM);
          q.src = 3'(MSRC_TRIM);
          q.lpa = LPA_W'((recent_lpa.size() > 0 && chance(60)) ?
                         recent_lpa[rnd(0, recent_lpa.size()-1)] : rnd(0, LPAS - 1));
          push_mop(q, rnd(1, 6));
        end
      end
      if (commits_on) begin
        for (int i = 0; i < HSLOTS; i++) begin
          if (hs[i].used && hs[i].installed && !hs[i].superseded && !hs[i].commit_queued &&
              hs[i].commit_at <= cycle && (host_on || hs[i].flushed)) begin
            map_req_t q;
            q = '0;
            q.op = 3'(MOP_COMMIT);
            q.src = 3'(MSRC_COMMIT);
            q.lpa = LPA_W'(hs[i].lpa);
            q.slot = SLOT_W'(i);
            q.ppa = entry_from_ppa(
              make_ppa(
                SB_HOST_OPEN, (host_next / 128) % MAXP, (host_next / 16) % DIES, host_next % 16)
            );
            host_next++;
            hs[i].commit_queued = 1'b1;
            push_mop(q, rnd(1, 6));
            break;
          end
        end
      end

      // map pipeline, one result per cycle
      if (mq.size() > 0 && mq[0].due <= cycle) begin
        mop_t m;
        map_rsp_t r;
        entry_t found;
        int lpa;
        m = mq.pop_front();
        lpa = int'(m.req.lpa);
        found = map_mem[lpa];
        r = '0;
        r.op = m.req.op;
        r.src = m.req.src;
        r.lpa = m.req.lpa;
        r.slot = m.req.slot;
        r.gc_slot = m.req.gc_slot;
        r.found = found;
        case (m.req.op)
          3'(MOP_GC_CHECK): begin
            int s;
            s = int'(m.req.gc_slot);
            gc_ops_out--;
            checks_out--;
            r.applied = found == m.req.expected;
            if (r.applied) begin
              live[s].valid = 1'b1;
              live[s].lpa   = lpa;
              live[s].ppa   = entry_ppa(m.req.expected);
              recent_lpa.push_back(lpa);
              if (recent_lpa.size() > 48) void'(recent_lpa.pop_front());
            end else begin
              slot_needed[s] = 1'b0;
              if (entry_is_tag(found)) begin
                held_set(int'(entry_slot(found)));
              end
            end
          end
          3'(MOP_REMAP): begin
            gc_ops_out--;
            relocs_out--;
            r.applied = found == m.req.expected;
            if (r.applied) begin
              ppa_t old;
              old = entry_ppa(m.req.expected);
              if (tbl[old.sb].bad[old.die]) n_bad_die_relocs++;
              map_mem[lpa] = m.req.ppa;
              count_sub(m.req.expected);
              count_add(m.req.ppa);
              reloc_hits++;
              n_relocated++;
            end else begin
              n_host_wins++;
              if (entry_is_tag(found)) begin
                held_set(int'(entry_slot(found)));
              end
            end
          end
          3'(MOP_INSTALL): begin
            int s;
            s = int'(m.req.slot);
            if (entry_is_tag(found)) begin
              hs[s].durable = hs[int'(entry_slot(found))].durable;
              host_supersede(int'(entry_slot(found)));
            end else begin
              hs[s].durable = found;
            end
            hs[s].installed = 1'b1;
            map_mem[lpa] = entry_from_tag(slot_t'(s));
          end
          3'(MOP_COMMIT): begin
            int s;
            s = int'(m.req.slot);
            if (found == entry_from_tag(slot_t'(s))) begin
              map_mem[lpa] = m.req.ppa;
              count_sub(hs[s].durable);
              count_add(m.req.ppa);
              r.applied = 1'b1;
            end
            held_clear(s);
            host_release(s);
          end
          3'(MOP_TRIM): begin
            if (entry_is_tag(found)) begin
              count_sub(hs[int'(entry_slot(found))].durable);
              host_supersede(int'(entry_slot(found)));
            end else begin
              count_sub(found);
            end
            map_mem[lpa] = ENTRY_UNMAPPED;
          end
          default: fail("map operation");
        endcase
        map_rsp <= r;
        map_rsp_valid <= 1'b1;
      end else begin
        map_rsp_valid <= 1'b0;
        map_rsp <= 'x;
      end
      pass_hist[cycle%16] = pass_count;

      // GC stream of the write buffer
      if (gcu_valid && gcu_ready) begin
        int s;
        s = int'(gcu_gc_slot);
        if (s >= GSLOTS || !live[s].valid || int'(gcu_lpa) != live[s].lpa ||
            gcu_old_ppa != live[s].ppa) begin
          fail($sformatf("unit slot %0d lpa %0d not a live unit", s, gcu_lpa));
        end else begin
          live[s].valid = 1'b0;
          at_wbuf[s].valid = 1'b1;
          at_wbuf[s].lpa = int'(gcu_lpa);
          at_wbuf[s].ppa = gcu_old_ppa;
        end
        if (!tb_group_open) begin
          groups_started++;
          if (groups_started > prog_grants - prog_abandoned) fail("GC group without admission");
          tb_group_open = 1'b1;
          group_cur.n   = 0;
        end
        if (group_cur.n >= UNITS) fail("GC group over 16 units");
        else begin
          group_cur.slot[group_cur.n] = s;
          group_cur.lpa[group_cur.n]  = int'(gcu_lpa);
          group_cur.ppa[group_cur.n]  = gcu_old_ppa;
          group_cur.n++;
        end
        relocs_out++;
        if (batch_skip > 0) begin
          batch_skip--;
        end else if (batch_left > 0) begin
          batch_units++;
          batch_left--;
          if (gcu_last) batch_groups++;
        end
        if (gcu_last) begin
          group_cur.ready = cycle + rnd(20, 300);
          exp_drops += UNITS - group_cur.n;
          programs_q.push_back(group_cur);
          tb_group_open = 1'b0;
        end
      end
      gcu_ready <= chance(ready_gcu_pct);
      if (rec_drop_valid) got_drops += int'(rec_drop_count);

      // a dump may drop the groups not yet programmed, one unit per cycle back to GC
      gcx_valid <= 1'b0;
      if (programs_q.size() > 0 && dump_active && drop_in_dump) begin
        int s;
        s = programs_q[0].slot[drop_index];
        gcx_valid <= 1'b1;
        gcx_gc_slot <= GC_SLOT_W'(s);
        at_wbuf[s].valid = 1'b0;
        slot_needed[s] = 1'b0;
        relocs_out--;
        exp_drops++;
        n_units_dropped++;
        drop_index++;
        if (drop_index == programs_q[0].n) begin
          void'(programs_q.pop_front());
          drop_index = 0;
        end
      end

      // program of a closed group, from the GC slots
      if (programs_q.size() > 0 && programs_q[0].ready <= cycle && !(dump_active && drop_in_dump)) begin
        group_t g;
        g = programs_q.pop_front();
        for (int i = 0; i < g.n; i++) begin
          gcd_t d;
          int   s;
          s = g.slot[i];
          if (!gc_mem_valid[s] || gc_mem[s] != g.ppa[i])
            fail($sformatf("GC slot %0d overwritten before its program", s));
          else if (fl_lpa[flash_index(
                  g.ppa[i].sb, g.ppa[i].page, g.ppa[i].die, g.ppa[i].unit
              )] != g.lpa[i])
            fail("GC unit LPA does not match its spare area");
          d.slot = s;
          d.ppa = make_ppa(SB_GC_OPEN, (gc_next / 128) % MAXP, (gc_next / 16) % DIES, gc_next % 16);
          gc_next++;
          gcd_q.push_back(d);
        end
      end
      if (gcd_q.size() > 0) begin
        gcd_t d;
        d = gcd_q.pop_front();
        exp_remap[d.slot].valid = 1'b1;
        exp_remap[d.slot].lpa = at_wbuf[d.slot].lpa;
        exp_remap[d.slot].old_ppa = at_wbuf[d.slot].ppa;
        exp_remap[d.slot].new_ppa = d.ppa;
        at_wbuf[d.slot].valid = 1'b0;
        slot_needed[d.slot] = 1'b0;
        gcd_valid <= 1'b1;
        gcd_gc_slot <= GC_SLOT_W'(d.slot);
        gcd_ppa <= d.ppa;
      end else begin
        gcd_valid <= 1'b0;
        gcd_gc_slot <= 'x;
        gcd_ppa <= 'x;
      end

      // victims and pass ends
      if (flush_req && !victim_done) fail("flush outside a pass end");
      if (flush_req) begin
        n_flushes++;
        if (flush_stream != 8'h0f) fail($sformatf("flush of streams %h", flush_stream));
        for (int i = 0; i < HSLOTS; i++) begin
          if (hs[i].used && !hs[i].superseded && !hs[i].commit_queued &&
              flush_stream[hs[i].stream]) begin
            hs[i].flushed = 1'b1;
            hs[i].late = late_policy;
            hs[i].commit_at = late_policy ? NEVER : cycle + rnd(2, 60);
          end
        end
      end
      if (victim_valid) begin
        n_victims++;
        if (pass_on) fail("victim while a pass is active");
        cur_victim = int'(victim_sb);
        if (exp_victim_checked && cur_victim != exp_victim) begin
          fail($sformatf("victim %0d, reference %0d", cur_victim, exp_victim));
        end else if (exp_victim_checked) begin
          n_victim_checks++;
        end
        if (was_excluded[cur_victim]) n_rechosen++;
        if (!eligible(tbl[cur_victim], geo, in_excl(cur_victim)))
          fail($sformatf("victim %0d not eligible", cur_victim));
        pass_on = 1'b1;
        start_pass_tracking();
        known_bad = tbl[cur_victim].bad;
        if (late_kind != LATE_NONE && late_sb != cur_victim) late_kind = LATE_NONE;
        if (late_kind != LATE_NONE) begin
          // the block table takes the mark some time after the event
          known_bad[late_die] = 1'b1;
          tbl[cur_victim].bad[late_die] = 1'b1;
        end
        victim_failed_live = 0;
        foreach (map_mem[l]) begin
          if (entry_is_ppa(map_mem[l])) begin
            ppa_t p;
            p = entry_ppa(map_mem[l]);
            if (int'(p.sb) == cur_victim && failed_in_use[cur_victim][p.die]) victim_failed_live++;
          end
        end
        for (int i = 0; i < HSLOTS; i++) begin
          if (hs[i].used && hs[i].late) begin
            hs[i].late = 1'b0;
            hs[i].commit_at = cycle + rnd(100, 600);
          end
        end
      end
      if (pass_on && gc_victim != SB_W'(cur_victim)) fail("gc_victim does not name the victim");
      if (victim_done) begin
        n_dones++;
        if (!pass_on) fail("victim done without a pass");
        else end_of_pass();
        pass_on = 1'b0;
      end else if (victim_retire) begin
        fail("victim retire without victim done");
      end

      dump_d1 = dump_active;
    end
  end

  function automatic int pending_flush_commits();
    int n;
    n = 0;
    foreach (hs[i]) if (hs[i].used && hs[i].flushed && !hs[i].late && !hs[i].commit_queued) n++;
    return n;
  endfunction

  // Two eligible superblocks get ages that give them equal scores above every other one,
  // so the choice rests on the tie rule.
  function automatic void make_tie();
    int cands[$];
    int a;
    int b;
    longint ca;
    longint cb;
    longint ka;
    longint kb;
    longint m;
    for (int sb = 0; sb < SBS; sb++) begin
      if (eligible(tbl[sb], geo, in_excl(sb)))
        cands.push_back(sb);
    end
    if (cands.size() < 2) return;
    cands.shuffle();
    a  = cands[0];
    b  = cands[1];
    ca = capacity(tbl[a], geo) - tbl[a].valid;
    cb = capacity(tbl[b], geo) - tbl[b].valid;
    ka = cb * tbl[a].valid;
    kb = ca * tbl[b].valid;
    m  = 64'hffff_ffff / ((ka > kb) ? ka : kb);
    for (int sb = 0; sb < SBS; sb++) tbl[sb].close_seq = cur_seq[31:0] - 32'(rnd(0, 3));
    tbl[a].close_seq = cur_seq[31:0] - 32'(ka * m);
    tbl[b].close_seq = cur_seq[31:0] - 32'(kb * m);
    n_ties++;
  endfunction

  function automatic int mapped_units(int sb);
    int mapped;
    mapped = 0;
    foreach (map_mem[l]) if (entry_is_ppa(map_mem[l]) && int'(entry_ppa(map_mem[l]).sb) == sb) mapped++;
    return mapped;
  endfunction

  // The reference victim, or else an eligible superblock given an old close, keeps between 16
  // and 26 mapped units. Its units then all fit in the GC slots and wait together after its
  // last read. Dropping units only raises its score.
  function automatic void make_small_victim();
    int cands[$];
    int sb;
    int keep;
    sb = reference_victim();
    if (sb < 0 || mapped_units(sb) < 16) begin
      for (int s = 5; s < SBS; s++) begin
        if (eligible(tbl[s], geo, in_excl(s)) && mapped_units(s) >= 16) cands.push_back(s);
      end
      if (cands.size() == 0) return;
      sb = cands[rnd(0, cands.size() - 1)];
      tbl[sb].close_seq = cur_seq[31:0] - 32'hf000_0000;
    end
    keep = rnd(16, 26);
    foreach (map_mem[l]) begin
      if (entry_is_ppa(map_mem[l]) && int'(entry_ppa(map_mem[l]).sb) == sb) begin
        if (keep > 0) keep--;
        else begin
          count_sub(map_mem[l]);
          map_mem[l] = ENTRY_UNMAPPED;
        end
      end
    end
    n_small_victims++;
  endfunction

  // A good die of the victim fails a program on a page that holds no mapped unit, as the
  // last stripes of a superblock just closed can, and its event comes after the table read.
  function automatic void plan_late_failure(int sb, int avoid_die);
    int die;
    int page;
    bit used[MAXP][DIES];
    foreach (used[p, d]) used[p][d] = 1'b0;
    foreach (map_mem[l]) begin
      entry_t e;
      e = entry_is_tag(map_mem[l]) ? hs[int'(entry_slot(map_mem[l]))].durable : map_mem[l];
      if (entry_is_ppa(e) && int'(entry_ppa(e).sb) == sb) used[entry_ppa(e).page][entry_ppa(e).die] = 1'b1;
    end
    die = -1;
    for (int i = 0; i < 32 && die < 0; i++) begin
      int d;
      d = rnd(0, DIES - 1);
      page = rnd(0, pages_of(sb) - 1);
      if (!tbl[sb].bad[d] && d != avoid_die && !used[page][d]) die = d;
    end
    if (die < 0) return;
    tear_page(sb, page, die);
    late_kind = chance(50) ? LATE_IN_VERIFY : LATE_IN_PASS;
    late_sb = sb;
    late_die = die;
    late_sent = 1'b0;
  endfunction

  // the reference victim of a frozen table
  task automatic check_selection();
    exp_victim = reference_victim();
    exp_victim_checked = 1'b1;
    foreach (entries[i])
      if (entries[i].exclude) begin
        n_excluded_choices++;
        break;
      end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // quiet the world, let every commit after a flush land, then let two sweeps finish
  task automatic freeze(input bit small_victim);
    int guard;
    host_on = 1'b0;
    guard   = 0;
    while (mq.size() > 0 || pending_flush_commits() > 0) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        fail("flush commits never finished");
        break;
      end
    end
    for (int sb = 0; sb < SBS; sb++) begin
      if (tbl[sb].state == int'(SBS_CLOSED) && tbl[sb].valid == 0) tbl[sb].state = int'(SBS_FREE);
    end
    if (small_victim) make_small_victim();
    else if (chance(35)) make_tie();
    wait_cycles(SETTLE);
  endtask

  // reset, with a new world laid out while the DUT is held
  task automatic reset_dut(int cycles, bit trigger_at_release);
    @(posedge clk);
    rst_n <= 1'b0;
    n_resets++;
    host_on = 1'b0;
    wait_cycles(cycles);
    setup_world();
    mounted <= 1'b1;
    dump_active <= 1'b0;
    hold_relocation <= 1'b0;
    hold_reloc_on = chance(40);
    free_count <= (SB_W + 1)'(trigger_at_release ? WATERMARK - 1 : WATERMARK + 2);
    exp_victim_checked = 1'b0;
    if (trigger_at_release) check_selection();
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_victim(output bit seen, input int limit);
    int start;
    start = n_victims;
    seen  = 1'b0;
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (n_victims != start) begin
        seen = 1'b1;
        break;
      end
    end
  endtask

  // a pass whose checks all miss can end while its caller still waits on the batch
  task automatic wait_done(input int limit, input int start);
    if (n_dones != start) return;
    for (int i = 0; i < limit; i++) begin
      @(posedge clk);
      if (n_dones != start) return;
    end
    fail("pass never ended");
  endtask

  task automatic wait_walk_start();
    for (int i = 0; i < 20000; i++) begin
      @(posedge clk);
      if (sweep_req_valid && sweep_req_ready && sweep_req_sb == '0) return;
    end
    fail("no sweep walk started");
  endtask

  // A closed superblock takes a close sequence after the start of a walk that reads it later,
  // and the pass starts from that walk's result. Its age is then near zero, never a wrapped one.
  task automatic close_during_walk(output bit done);
    int late;
    done = 1'b0;
    late = -1;
    for (int sb = SBS - 1; sb > 4 && late < 0; sb--) begin
      if (eligible(tbl[sb], geo, in_excl(sb))) late = sb;
    end
    if (late < 0) return;
    wait_walk_start();
    tbl[late].close_seq = cur_seq[31:0] + 32'd3;
    cur_seq <= cur_seq + 64'd5;
    wait_walk_start();
    done = 1'b1;
    n_late_closes++;
  endtask

  // one victim pass: the trigger, the choice, traffic during the pass and its end
  task automatic run_pass(input bit settled, input int pass_no, output bit more);
    bit seen;
    bit batch;
    int saved_gcu;
    int dones_before;
    int uncorr_die;
    more = 1'b1;
    uncorr_die = -1;
    // In some passes the write buffer takes no GC unit until every candidate read so far is
    // checked, so the live units wait together and must leave in full groups.
    batch = (mode == MODE_NORMAL || (mode == MODE_RESET && pass_no == 0)) && chance(60);
    if (settled) begin
      bit late_close;
      longint ties;
      ties = n_ties;
      // until one batch has waited after the victim's last read, batches get small victims
      freeze(batch && mode == MODE_NORMAL && n_end_batches == 0);
      late_close = 1'b0;
      if (mode == MODE_NORMAL && n_ties == ties && chance(30)) close_during_walk(late_close);
      if (late_close) @(posedge clk);
      check_selection();
      free_count <= (SB_W + 1)'(rnd(0, WATERMARK - 1));
    end
    if (mode == MODE_UNCORR && pass_no == 0 && exp_victim >= 0) begin
      int page;
      int die;
      page = rnd(0, pages_of(exp_victim) - 1);
      do die = rnd(0, DIES - 1); while (tbl[exp_victim].bad[die]);
      fl_uncorr[flash_index(exp_victim, page, die, rnd(0, UNITS-1))] = 1'b1;
      uncorr_die = die;
    end
    if (settled && exp_victim >= 0 && (mode == MODE_NORMAL || mode == MODE_UNCORR) &&
        (n_late_kept == 0 || chance(35))) begin
      plan_late_failure(exp_victim, uncorr_die);
    end
    if (batch) begin
      saved_gcu = ready_gcu_pct;
      ready_gcu_pct = 0;
    end
    wait_victim(seen, 6000);
    if (!seen) begin
      if (batch) ready_gcu_pct = saved_gcu;
      if (exp_victim >= 0) fail($sformatf("no victim, reference %0d", exp_victim));
      more = 1'b0;
      foreach (hs[i]) begin
        if (hs[i].used && hs[i].late) begin
          hs[i].late = 1'b0;
          hs[i].commit_at = cycle + rnd(10, 100);
          more = 1'b1;
        end
      end
      free_count <= (SB_W + 1)'(WATERMARK + 2);
      return;
    end
    dones_before = n_dones;
    exp_victim_checked = 1'b0;
    free_count <= (SB_W + 1)'(WATERMARK + rnd(0, 3));
    host_on = 1'b1;
    if (batch) begin
      int quiet = 0;
      int live_now = 0;
      bit all_read;
      for (int i = 0; i < 40000 && quiet < 200; i++) begin
        bit pending = gc_ops_out > 0 || reads_q.size() > 0 || sending;
        foreach (exp_check[s]) pending |= exp_check[s].valid;
        quiet = pending ? 0 : quiet + 1;
        @(posedge clk);
      end
      foreach (live[s]) live_now += live[s].valid ? 1 : 0;
      all_read = 1'b1;
      foreach (read_done_map[p, d]) if (p < pages_of(cur_victim) && !read_done_map[p][d]) all_read = 1'b0;
      // The first units taken may have been sent, and their groups closed, before the release: as
      // many as the output queue and the read stage hold. They are not counted.
      batch_skip = OUT_DEPTH + 1;
      batch_units = 0;
      batch_groups = 0;
      batch_left = live_now - batch_skip;
      ready_gcu_pct = saved_gcu;
      if (live_now >= 12) begin
        n_batches++;
        for (int i = 0; i < 40000 && batch_left > 0; i++) @(posedge clk);
        // the group open at the first counted unit and the last one may be short, every other one is full
        if (batch_left == 0 && batch_groups > (batch_units + UNITS - 1) / UNITS + 2) begin
          fail($sformatf("%0d live units waiting together left in %0d groups", batch_units, batch_groups));
        end
        if (batch_left == 0 && all_read) n_end_batches++;
      end
      batch_left = 0;
      batch_skip = 0;
    end
    if (mode == MODE_DUMP && pass_no == 1) begin
      int saved;
      wait_cycles(rnd(20, 1500));
      // a held GC queue leaves checks waiting when the dump starts
      saved = ready_gq_pct;
      // the energy unit may grant nothing once the dump has started
      hold_in_dump = chance(25);
      // and the write buffer may drop the GC units not yet at a sequencer
      drop_in_dump = chance(50);
      if (chance(50)) begin
        ready_gq_pct = 0;
        wait_cycles(rnd(20, 300));
      end else begin
        hold_in_dump = chance(70);
        // or the dump meets a program admission still waiting for its grant
        grant_max = 60;
        for (
            int i = 0; i < 3000 && !(adm_req_valid && adm_req_kind == 3'(ADM_GC_PROGRAM)); i++
        ) begin
          @(posedge clk);
        end
      end
      ready_gq_pct = saved;
      if (pass_on) begin
        dump_active <= 1'b1;
        dump_cycle = cycle;
        n_dumps++;
        host_on = 1'b0;
        check_dump(dones_before);
        more = 1'b0;
        return;
      end
    end
    if (mode == MODE_RESET && pass_no == 1) begin
      wait_cycles(rnd(10, 2500));
      more = 1'b0;
      return;
    end
    wait_done(200000, dones_before);
  endtask

  // after the dump starts: GC work drains and nothing new starts
  task automatic check_dump(input int dones_before);
    int guard;
    guard = 0;
    while (gc_busy || gc_ops_out > 0 || relocs_out > 0) begin
      @(posedge clk);
      guard++;
      if (guard > 5000) begin
        fail("gc_busy never fell in the dump");
        break;
      end
    end
    if (checks_after_dump > OUT_DEPTH + 1) begin
      fail($sformatf("%0d checks issued in the dump", checks_after_dump));
    end
    // with every admission held the pass may wait for its read grant, but GC is idle
    if (!hold_in_dump) wait_done(20000, dones_before);
    // a request raised just before the dump still takes its grant, at most grant_max cycles on
    if (!hold_in_dump) begin
      for (int i = 0; i <= grant_max + 2 && adm_req_valid; i++) @(posedge clk);
    end
    for (int i = 0; i < 300; i++) begin
      @(posedge clk);
      if (gc_busy || gcu_valid || gq_valid || (adm_req_valid && !hold_in_dump)) begin
        fail("GC active after its dump drained");
        break;
      end
    end
    hold_in_dump = 1'b0;
    drop_in_dump = 1'b0;
  endtask

  task automatic run_epoch(int epoch, int last_epoch);
    bit immediate;
    bit more;
    int r;
    r = rnd(0, 99);
    if (r < 40) mode = MODE_NORMAL;
    else if (r < 60) mode = MODE_DUMP;
    else if (r < 80) mode = MODE_RESET;
    else mode = MODE_UNCORR;
    // a retire is forced late in the run, over three epochs since some worlds hold only full superblocks
    if (epoch >= last_epoch - 2 && n_retires == 0) mode = MODE_UNCORR;
    immediate = chance(50);
    $display("tb_gc: epoch %0d mode %s%s", epoch, mode.name(), immediate ? " first cycle" : "");
    reset_dut(rnd(1, 4), immediate);
    commits_on = 1'b1;
    for (int p = 0; p < 6; p++) begin
      run_pass(!(immediate && p == 0), p, more);
      if (!more) break;
    end
  endtask

  initial begin
    int epochs;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 10;
    #1 rst_n = 1'b0;
    geo.dies = DIES;
    geo.tlc_pages = Cfg.tlc_pages;
    geo.slc_pages = Cfg.slc_pages;
    cycle = 0;
    errors = 0;
    mounted = 1'b0;
    dump_active = 1'b0;
    hold_relocation = 1'b0;
    free_count = '1;
    gc_watermark = 16'(WATERMARK);
    cur_seq = '0;
    gc_base = GC_BASE;
    sweep_req_ready = 1'b0;
    sweep_rsp_valid = 1'b0;
    gq_ready = 1'b0;
    map_rsp_valid = 1'b0;
    gc_req_ready = 1'b0;
    gc_sts_valid = 1'b0;
    gc_sts_last = 1'b0;
    adm_gnt = 1'b0;
    gcu_ready = 1'b0;
    gcd_valid = 1'b0;
    gcx_valid = 1'b0;
    bad_valid = 1'b0;
    bad_sb = '0;
    bad_die = '0;
    late_kind = LATE_NONE;
    known_bad = '0;
    mul_a = '0;
    mul_b = '0;
    host_on = 1'b0;
    commits_on = 1'b0;
    exp_victim_checked = 1'b0;
    exp_victim = -1;
    hold_in_dump = 1'b0;
    drop_in_dump = 1'b0;
    uncorr_cycle = NEVER;
    clear_flight();
    setup_world();
    for (int e = 0; e < epochs; e++) run_epoch(e, epochs - 1);
    wait_cycles(10);
    $display("tb_gc: %0d victims (%0d against the reference, %0d with a victim excluded),",
             n_victims, n_victim_checks, n_excluded_choices);
    $display("tb_gc: %0d victims chosen again after an exclusion,", n_rechosen);
    $display("tb_gc: %0d checks, %0d relocations, %0d host wins, %0d flushes, %0d exclusions,",
             n_checks, n_relocated, n_host_wins, n_flushes, n_exclusions);
    $display("tb_gc: %0d retires, %0d dumps, %0d resets, %0d ties, %0d multiplier checks",
             n_retires, n_dumps, n_resets, n_ties, n_mul_checks);
    $display("tb_gc: %0d cycles with relocations counted on the victim, at most %0d at once",
             n_reloc_checks, max_relocs);
    $display("tb_gc: %0d worlds whose closed superblocks were all full", n_full_worlds);
    $display("tb_gc: %0d GC units dropped by the write buffer in a dump", n_units_dropped);
    $display("tb_gc: %0d cycles with relocation held by the log writer", n_reloc_held);
    $display("tb_gc: %0d passes whose live units waited together, %0d of them after the last read",
             n_batches, n_end_batches);
    $display("tb_gc: %0d superblocks cut down to a few live units to become victims", n_small_victims);
    $display("tb_gc: %0d passes chosen from a walk during which a superblock closed", n_late_closes);
    $display("tb_gc: %0d units relocated from bad dies, %0d victims emptied of live units on a failed die",
             n_bad_die_relocs, n_failed_die_freed);
    $display("tb_gc: %0d uncorrectable units read on bad dies, %0d passes that read some and kept their victim",
             n_bad_die_uncorr, n_bad_uncorr_kept);
    $display("tb_gc: %0d late program failures of a victim, %0d passes that read one and kept their victim, %0d other failures",
             n_late_events, n_late_kept, n_noise_events);
    if (n_victim_checks == 0 || n_relocated == 0 || n_host_wins == 0 || n_flushes == 0 || n_reloc_checks == 0) begin
      fail("the run did not reach victim choice, relocation, host wins and flushes");
    end
    if (n_end_batches == 0) fail("no live units waited together after their victim's last read");
    if (n_late_kept == 0) fail("no pass read a page whose program failed after the victim's table read");
    if (n_bad_die_relocs == 0 || n_failed_die_freed == 0 || n_bad_uncorr_kept == 0 || n_retires == 0) begin
      fail("the run did not reach relocation from failed dies, uncorrectable reads on bad and good dies");
    end
    if (errors == 0) begin
      $display("PASS tb_gc (%0d cycles)", cycle);
      $finish;
    end else begin
      $display("FAIL tb_gc: %0d errors", errors);
      $fatal(1, "tb_gc failed");
    end
  end

  // the sequence advances while a pass runs
  always @(posedge clk) begin
    if (rst_n && host_on && chance(30)) cur_seq <= cur_seq + 64'(rnd(1, 3));
  end

  // the log writer holds new relocations now and then, in runs of up to a few hundred cycles
  always @(posedge clk) begin
    hold_reloc_d1 <= hold_relocation;
    if (hold_relocation) n_reloc_held++;
    if (rst_n && hold_reloc_on && chance(1)) hold_relocation <= !hold_relocation;
    else if (!hold_reloc_on) hold_relocation <= 1'b0;
  end

endmodule
