module tb_blk;

  import ppl_pkg::*;

  localparam ppl_cfg_t CFG = PPL_CFG_TEST;
  localparam int SBS = CFG.superblocks;
  localparam int DIES = CFG.channels * CFG.dies_per_channel;
  localparam int TLC_PAGES = CFG.tlc_pages;
  localparam int SLC_PAGES = CFG.slc_pages;
  localparam int HOSTS = CFG.host_streams;
  localparam int STREAMS = HOSTS + 2;
  localparam int GC = HOSTS;
  localparam int DUMP = HOSTS + 1;
  localparam int LPAS = 40960;
  localparam int COLD_LPAS = 30720;
  localparam int UNITS = UNITS_PER_PAGE;
  localparam int BAD_WINDOW = 24;
  localparam int WATCHDOG = 2_000_000;
  localparam logic [63:0] PRESENT = {64{1'b1}} >> (64 - DIES);

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #2 clk = ~clk;

  // dut ports
  logic init_start = 1'b0;
  logic init_done;
  logic dump_log = 1'b0;
  logic dump_active = 1'b0;
  logic delta_valid = 1'b0;
  delta_t delta = '0;
  logic pend_add_valid = 1'b0;
  logic [SB_W-1:0] pend_add_sb = '0;
  logic [UNIT_W:0] pend_add_count = '0;
  logic pend_sub_valid = 1'b0;
  logic [SB_W-1:0] pend_sub_sb = '0;
  logic [UNIT_W:0] pend_sub_count = '0;
  logic pend_dec_valid = 1'b0;
  logic [SB_W-1:0] pend_dec_sb = '0;
  logic place_req_valid = 1'b0;
  logic place_req_ready;
  place_req_t place_req = '0;
  logic place_rsp_valid;
  place_rsp_t place_rsp;
  seq_t durable_seq = '0;
  logic durable_valid = 1'b0;
  seq_t cur_seq = '0;
  logic bevt_valid;
  logic bevt_ready = 1'b0;
  blk_evt_t bevt;
  logic [15:0] rd_lookup_count = '0;
  logic [15:0] rd_queued_count = '0;
  logic adm_req_valid;
  logic [2:0] adm_req_kind;
  logic [15:0] adm_req_amount;
  logic adm_gnt = 1'b0;
  logic ers_req_valid;
  logic ers_req_ready = 1'b0;
  logic [63:0] ers_req_data;
  logic ers_req_last;
  logic ers_sts_valid = 1'b0;
  logic [63:0] ers_sts_data = '0;
  logic ers_sts_last = 1'b0;
  logic log_erase_valid = 1'b0;
  logic log_erase_ready;
  logic [SB_W-1:0] log_erase_sb = '0;
  logic [MAX_DIES-1:0] log_erase_dies = '0;
  logic log_erase_done;
  logic bad_valid = 1'b0;
  logic [SB_W-1:0] bad_sb = '0;
  logic [DIE_W-1:0] bad_die = '0;
  logic [SB_W:0] host_reserve = 11'd4;
  logic hold_blk;
  logic [SB_W:0] free_count;
  logic dump_sb_valid;
  logic [SB_W-1:0] dump_sb;
  logic tbl_rd_valid = 1'b0;
  logic tbl_rd_ready;
  logic [SB_W-1:0] tbl_rd_sb = '0;
  logic tbl_rd_rsp_valid;
  summary_entry_t tbl_rd_rsp;
  logic sweep_req_valid = 1'b0;
  logic sweep_req_ready;
  logic [SB_W-1:0] sweep_req_sb = '0;
  logic sweep_rsp_valid;
  ppl_pkg::sweep_entry_t sweep_rsp;
  logic victim_valid = 1'b0;
  logic [SB_W-1:0] victim_sb = '0;
  logic victim_done = 1'b0;
  logic victim_retire = 1'b0;
  logic [GC_SLOT_W+1:0] victim_relocs = '0;
  logic close_start = 1'b0;
  logic close_done;
  logic sum_wr_valid = 1'b0;
  logic sum_wr_ready;
  logic [SB_W-1:0] sum_wr_sb = '0;
  summary_entry_t sum_wr_entry = '0;
  logic sum_wr_count_only = 1'b0;
  logic bevt_apply_valid = 1'b0;
  logic bevt_apply_ready;
  blk_evt_t bevt_apply = '0;

  ppl_blk #(
    .Cfg(CFG)
  ) dut (
    .clk(clk),
    .rst_n(rst_n),
    .init_start(init_start),
    .init_done(init_done),
    .dump_log(dump_log),
    .dump_active(dump_active),
    .delta_valid(delta_valid),
    .delta(delta),
    .pend_add_valid(pend_add_valid),
    .pend_add_sb(pend_add_sb),
    .pend_add_count(pend_add_count),
    .pend_sub_valid(pend_sub_valid),
    .pend_sub_sb(pend_sub_sb),
    .pend_sub_count(pend_sub_count),
    .pend_dec_valid(pend_dec_valid),
    .pend_dec_sb(pend_dec_sb),
    .place_req_valid(place_req_valid),
    .place_req_ready(place_req_ready),
    .place_req(place_req),
    .place_rsp_valid(place_rsp_valid),
    .place_rsp(place_rsp),
    .durable_seq(durable_seq),
    .durable_valid(durable_valid),
    .cur_seq(cur_seq),
    .bevt_valid(bevt_valid),
    .bevt_ready(bevt_ready),
    .bevt(bevt),
    .rd_lookup_count(rd_lookup_count),
    .rd_queued_count(rd_queued_count),
    .adm_req_valid(adm_req_valid),
    .adm_req_kind(adm_req_kind),
    .adm_req_amount(adm_req_amount),
    .adm_gnt(adm_gnt),
    .ers_req_valid(ers_req_valid),
    .ers_req_ready(ers_req_ready),
    .ers_req_data(ers_req_data),
    .ers_req_last(ers_req_last),
    .ers_sts_valid(ers_sts_valid),
    .ers_sts_data(ers_sts_data),
    .ers_sts_last(ers_sts_last),
    .bad_valid(bad_valid),
    .bad_sb(bad_sb),
    .bad_die(bad_die),
    .log_erase_valid(log_erase_valid),
    .log_erase_ready(log_erase_ready),
    .log_erase_sb(log_erase_sb),
    .log_erase_dies(log_erase_dies),
    .log_erase_done(log_erase_done),
    .host_reserve(host_reserve),
    .hold_blk(hold_blk),
    .free_count(free_count),
    .dump_sb_valid(dump_sb_valid),
    .dump_sb(dump_sb),
    .tbl_rd_valid(tbl_rd_valid),
    .tbl_rd_ready(tbl_rd_ready),
    .tbl_rd_sb(tbl_rd_sb),
    .tbl_rd_rsp_valid(tbl_rd_rsp_valid),
    .tbl_rd_rsp(tbl_rd_rsp),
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
    .close_start(close_start),
    .close_done(close_done),
    .sum_wr_valid(sum_wr_valid),
    .sum_wr_ready(sum_wr_ready),
    .sum_wr_sb(sum_wr_sb),
    .sum_wr_entry(sum_wr_entry),
    .sum_wr_count_only(sum_wr_count_only),
    .bevt_apply_valid(bevt_apply_valid),
    .bevt_apply_ready(bevt_apply_ready),
    .bevt_apply(bevt_apply)
  );

  // knobs, set by the scenario
  bit traffic = 1'b0;
  int place_percent = 60;
  int trim_percent = 20;
  int partial_percent = 10;
  int prog_min = 20;
  int prog_max = 300;
  int prog_fail_permille = 0;
  int erase_min = 50;
  int erase_max = 600;
  int erase_fail_permille = 0;
  int erase_ready_percent = 70;
  int gnt_max = 20;
  int bevt_ready_percent = 80;
  int durable_lag = 200;
  bit durable_frozen = 1'b0;
  int lookup_percent = 30;
  int queued_lag = 100;
  bit queued_frozen = 1'b0;
  int lpa_base = 0;
  int lpa_span = 2048;
  bit cold_fill = 1'b0;
  int cold_next = 0;
  int add_delay = 1;
  int dec_delay = 0;
  int dump_stripes_left = 0;
  int inflight_limit = 4;
  bit delta_first = 1'b1;
  int only_stream = -1;
  bit miss_stream[STREAMS];
  int trim_target = -1;
  int trim_scan = 0;
  int hold_sb = -1;
  int hold_page = 0;
  int sweep_percent = 50;
  int pass_permille = 0;
  int retires_left = 0;

  // checker state
  longint cycle = 0;
  int errors = 0;
  int placements = 0;
  int commits_done = 0;
  int trims_done = 0;
  int erases_issued = 0;
  int erases_failed = 0;
  int releases_seen = 0;
  int events_seen = 0;
  int quick_reuse = 0;
  int grants_open = 0;
  int log_erases_asked = 0;
  int log_erases_done = 0;
  int log_erase_percent = 0;
  bit formatting = 1'b0;
  bit poll = 1'b0;
  int poll_sb = -1;
  int polls_done = 0;
  int events_at_reset = 0;
  int min_free = 1 << 20;
  int cycles_since_reset = 0;
  int sweeps_done = 0;
  int sweep_wait = 0;
  int sweep_wait_max = 0;
  int passes_done = 0;
  int retires_done = 0;
  int dump_erases_allowed = 0;
  int dump_erases = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("FAIL tb_blk: cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int stream_code(int index);
    if (index == GC) return int'(STREAM_GC);
    if (index == DUMP) return int'(STREAM_DUMP);
    return index;
  endfunction

  function automatic int stream_index(int code);
    if (code == int'(STREAM_GC)) return GC;
    if (code == int'(STREAM_DUMP)) return DUMP;
    return code;
  endfunction

  function automatic int ppa_entry(int sb, int page, int die, int unit);
    return {1'b0, sb[SB_W-1:0], page[PAGE_W-1:0], die[DIE_W-1:0], unit[UNIT_W-1:0]};
  endfunction

  function automatic int entry_sb(int entry);
    return int'(entry[PPA_W-1-:SB_W]);
  endfunction

  // map model: durable value and the tag of the newest write per lpa
  int durable_map[LPAS];
  int tag_of[LPAS];
  int next_tag = 1;

  // stripes between placement and program status
  typedef struct {
    int sb;
    int page;
    int die;
    int stream;
    int live;
    int lpa[UNITS];
    int tag[UNITS];
    longint due;
  } stripe_t;

  stripe_t inflight[$];
  int stream_inflight[STREAMS];
  int retry_lpa[STREAMS][$];
  int retry_tag[STREAMS][$];

  typedef struct {
    int lpa;
    int tag;
    int entry;
  } commit_t;

  commit_t commit_queue[$];

  typedef struct {
    longint due;
    int sb;
    int count;
  } pend_t;

  pend_t add_queue[$];
  pend_t dec_queue[$];
  pend_t sub_queue[$];

  typedef struct {
    int sb;
    int die;
  } bad_t;

  bad_t bad_queue[$];

  // erase statuses from the scheduler model
  typedef struct {
    longint due;
    int sb;
    int die;
    logic [15:0] op_id;
    bit fail;
  } status_t;

  status_t status_queue[$];
  int grant_wait = -1;

  // journal model
  seq_t seq_next;
  typedef struct {
    seq_t seq;
    longint at;
  } record_t;

  record_t records[$];
  longint lookups_at[$];

  // reference model of the superblock rules
  typedef enum int {
    M_RESERVED,
    M_FREE,
    M_ERASING,
    M_ERASED,
    M_OPEN,
    M_FULL,
    M_CLOSED,
    M_RELEASABLE,
    M_RELEASED,
    M_RETIRED
  } mstate_e;

  mstate_e mstate[SBS];
  int mvalid[SBS];
  int mpend[SBS];
  int madds[SBS];
  seq_t mrelseq[SBS];
  logic [15:0] mlookup[SBS];
  bit mdrained[SBS];
  logic [63:0] mbad[SBS];
  logic [63:0] mreport[SBS];
  logic [63:0] merase_good[SBS];
  logic [63:0] merase_issued[SBS];
  logic [63:0] merase_done[SBS];
  int merase_count[SBS];
  int mstream[SBS];
  int mpage[SBS];
  int mdie[SBS];
  bit mslc[SBS];
  bit mdump[SBS];
  longint mbad_at[SBS][DIES];
  longint mclosed_at[SBS];
  int open_sb[STREAMS];
  int dump_count;
  int pending_rsp_stream = -1;
  bit mclosed_empty[SBS];
  bit erase_seen[SBS];
  bit merase_quiet[SBS];
  logic [63:0] mreserve_dies[SBS];
  int reserve_wanted = -1;

  // sweep reads and garbage collector passes
  localparam int TABLE_LAG = 64;
  localparam int SWEEP_OUTSTANDING = 4;
  localparam int SWEEP_WAIT_LIMIT = 64;

  typedef struct {
    int sb;
    longint at;
    int valid;
  } sweep_t;

  sweep_t sweep_expect[$];
  seq_t mfull_seq[SBS];
  mstate_e mlast[SBS];
  mstate_e mhist_state[SBS][$];
  longint mhist_end[SBS][$];
  longint merase_at[SBS];
  bit mretired_gc[SBS];
  bit mretire_logged[SBS];
  bit mdeferred[SBS];
  int victim = -1;
  int deferrals = 0;

  // a victim's empty test is taken where the block manager takes it, a few cycles after the delta
  localparam int EMPTY_LAG = 3;

  typedef struct {
    int sb;
    seq_t seq;
    longint due;
  } empty_t;

  empty_t empty_wait[$];
  int sweep_next = 0;
  int resets = 0;

  function automatic bit reserved_sb(int sb);
    return sb == 0 || (sb >= int'(CFG.log_sb_first) && sb < int'(CFG.log_sb_first + CFG.log_sb_count));
  endfunction

  function automatic logic [63:0] recent_bad(int sb);
    logic [63:0] recent = '0;
    for (int d = 0; d < DIES; d++) begin
      if (mbad[sb][d] && cycle - mbad_at[sb][d] <= BAD_WINDOW) recent[d] = 1'b1;
    end
    return recent;
  endfunction

  function automatic bit next_position(int sb, logic [63:0] bad, output int page, output int die);
    int pages = mslc[sb] ? SLC_PAGES : TLC_PAGES;
    for (int d = mdie[sb]; d < DIES; d++) begin
      if (!bad[d]) begin
        page = mpage[sb];
        die = d;
        return 1'b1;
      end
    end
    if (mpage[sb] + 1 < pages) begin
      for (int d = 0; d < DIES; d++) begin
        if (!bad[d]) begin
          page = mpage[sb] + 1;
          die = d;
          return 1'b1;
        end
      end
    end
    page = 0;
    die = 0;
    return 1'b0;
  endfunction

  function automatic void model_reset();
    for (int sb = 0; sb < SBS; sb++) begin
      mstate[sb] = reserved_sb(sb) ? M_RESERVED : M_FREE;
      mvalid[sb] = 0;
      mpend[sb] = 0;
      madds[sb] = 0;
      mrelseq[sb] = '0;
      mlookup[sb] = '0;
      mdrained[sb] = 1'b0;
      mbad[sb] = '0;
      mreport[sb] = '0;
      merase_good[sb] = '0;
      merase_issued[sb] = '0;
      merase_done[sb] = '0;
      merase_count[sb] = 0;
      mstream[sb] = -1;
      mpage[sb] = 0;
      mdie[sb] = 0;
      mslc[sb] = 1'b0;
      mdump[sb] = 1'b0;
      mclosed_at[sb] = 0;
      mclosed_empty[sb] = 1'b0;
      erase_seen[sb] = 1'b0;
      merase_quiet[sb] = 1'b0;
      mreserve_dies[sb] = '0;
      for (int d = 0; d < DIES; d++) mbad_at[sb][d] = 0;
      mfull_seq[sb] = '0;
      mlast[sb] = mstate[sb];
      mhist_state[sb].delete();
      mhist_end[sb].delete();
      merase_at[sb] = 0;
      mretired_gc[sb] = 1'b0;
      mretire_logged[sb] = 1'b0;
      mdeferred[sb] = 1'b0;
    end
    empty_wait.delete();
    for (int s = 0; s < STREAMS; s++) begin
      open_sb[s] = -1;
      stream_inflight[s] = 0;
      retry_lpa[s].delete();
      retry_tag[s].delete();
    end
    for (int l = 0; l < LPAS; l++) begin
      durable_map[l] = -1;
      tag_of[l] = 0;
    end
    inflight.delete();
    commit_queue.delete();
    add_queue.delete();
    dec_queue.delete();
    sub_queue.delete();
    bad_queue.delete();
    status_queue.delete();
    records.delete();
    lookups_at.delete();
    grant_wait = -1;
    grants_open = 0;
    reserve_wanted = -1;
    dump_count = 0;
    pending_rsp_stream = -1;
    sweep_expect.delete();
    victim = -1;
  endfunction

  // table states that a model state allows, including those the table reaches ahead of the model
  function automatic logic [7:0] table_states(int sb, mstate_e state);
    logic [7:0] allowed = '0;
    case (state)
      M_RESERVED: allowed[SBS_RESERVED] = 1'b1;
      M_FREE: begin
        allowed[SBS_FREE] = 1'b1;
        allowed[SBS_ERASING] = 1'b1;
      end
      M_ERASING: begin
        allowed[SBS_ERASING] = 1'b1;
        allowed[SBS_ERASED] = 1'b1;
        // The open engine writes the table before its record and may take a superblock whose
        // erased record still waits in the event queue. Placements wait for both records.
        if (merase_good[sb] == '0) begin
          allowed[SBS_OPEN] = 1'b1;
          allowed[SBS_RESERVED] = 1'b1;
        end
      end
      M_ERASED: begin
        allowed[SBS_ERASED] = 1'b1;
        allowed[SBS_OPEN] = 1'b1;
        allowed[SBS_RESERVED] = 1'b1;
      end
      M_OPEN: allowed[mdump[sb] ? SBS_RESERVED : SBS_OPEN] = 1'b1;
      M_FULL: begin
        allowed[mdump[sb] ? SBS_RESERVED : SBS_OPEN] = 1'b1;
        allowed[SBS_CLOSED] = !mdump[sb];
      end
      M_CLOSED, M_RELEASABLE: allowed[SBS_CLOSED] = 1'b1;
      M_RELEASED: begin
        allowed[SBS_CLOSED] = 1'b1;
        allowed[SBS_RELEASING] = 1'b1;
        allowed[SBS_FREE] = 1'b1;
        allowed[SBS_ERASING] = 1'b1;
      end
      default: allowed[SBS_RETIRED] = 1'b1;
    endcase
    return allowed;
  endfunction

  // A sweep response shows the count of every delta up to the edge after the one that took the
  // request. The other fields follow the block events and may trail a change of the model by TABLE_LAG cycles.
  function automatic void check_sweep(sweep_t request, ppl_pkg::sweep_entry_t entry);
    int sb = request.sb;
    logic [7:0] allowed;
    bit steady;
    seq_t seq_now;
    sweeps_done++;
    if (int'(entry.sb) != sb) begin
      fail($sformatf("sweep response for superblock %0d, requested %0d", entry.sb, sb));
      return;
    end
    allowed = table_states(sb, mstate[sb]);
    foreach (mhist_state[sb, i]) allowed |= table_states(sb, mhist_state[sb][i]);
    if (!allowed[entry.state]) begin
      fail($sformatf("sweep: superblock %0d state %s, model %s", sb, sb_state_e'(entry.state), mstate[sb].name()));
    end
    if (int'(entry.valid_count) != request.valid) begin
      fail($sformatf(
           "sweep: superblock %0d valid count %0d, model %0d at cycle %0d", sb, entry.valid_count, request.valid,
           request.at));
    end
    steady = mhist_end[sb].size() == 0 && cycle - merase_at[sb] > TABLE_LAG;
    // a die is marked in the table before its event is logged
    if ((entry.bad_dies & ~mbad[sb]) != '0 ||
        (steady && mstate[sb] != M_ERASING && (mreport[sb] & ~entry.bad_dies) != '0)) begin
      fail($sformatf("sweep: superblock %0d bad dies %h, model %h reported %h (%s)", sb, entry.bad_dies, mbad[sb],
                     mreport[sb], mstate[sb].name()));
    end
    if (steady && mstate[sb] inside {M_OPEN, M_FULL, M_CLOSED, M_RELEASABLE} && bit'(entry.slc) != mslc[sb]) begin
      fail($sformatf("sweep: superblock %0d slc %0b, model %0b", sb, entry.slc, mslc[sb]));
    end
    // the close sequence is taken between the last placement and now
    seq_now = seq_next - 1;
    if (steady && (mstate[sb] inside {M_CLOSED, M_RELEASABLE} || mretired_gc[sb]) &&
        (entry.close_seq < mfull_seq[sb][31:0] || entry.close_seq > seq_now[31:0])) begin
      fail($sformatf(
           "sweep: superblock %0d close sequence %0d outside %0d to %0d", sb, entry.close_seq, mfull_seq[sb], seq_now));
    end
  endfunction

  // the model state of every superblock, with the states it left in the last TABLE_LAG cycles
  function automatic void model_history();
    for (int sb = 0; sb < SBS; sb++) begin
      if (mstate[sb] != mlast[sb]) begin
        mhist_state[sb].push_back(mlast[sb]);
        mhist_end[sb].push_back(cycle);
        mlast[sb] = mstate[sb];
      end
      while (mhist_end[sb].size() != 0 && mhist_end[sb][0] + TABLE_LAG < cycle) begin
        void'(mhist_state[sb].pop_front());
        void'(mhist_end[sb].pop_front());
      end
    end
  endfunction

  // a delta as the journal numbers it
  function automatic void model_delta(delta_t value, seq_t seq);
    if (entry_is_ppa(value.old_entry)) begin
      int sb = entry_sb(value.old_entry);
      if (mvalid[sb] == 0) fail($sformatf("model count of superblock %0d below zero", sb));
      mvalid[sb]--;
      if (mvalid[sb] == 0 && mstate[sb] == M_CLOSED && sb == victim) begin
        empty_wait.push_back('{sb, seq, cycle + EMPTY_LAG});
      end else if (mvalid[sb] == 0 && mstate[sb] == M_CLOSED) begin
        mstate[sb] = M_RELEASABLE;
        mrelseq[sb] = seq;
      end
    end
    if (entry_is_ppa(value.new_entry)) begin
      int sb = entry_sb(value.new_entry);
      if (!(mstate[sb] inside {M_OPEN, M_FULL})) begin
        fail($sformatf("commit into superblock %0d in model state %s", sb, mstate[sb].name()));
      end
      mvalid[sb]++;
    end
  endfunction

  function automatic void model_bad(int sb, int die);
    if (!mbad[sb][die]) begin
      mbad[sb][die] = 1'b1;
      mbad_at[sb][die] = cycle;
    end
  endfunction

  function automatic void check_event(blk_evt_t event_in);
    int sb = int'(event_in.sb);
    events_seen++;
    case (event_in.rtype)
      REC_DIE_BAD: begin
        if (!mbad[sb][event_in.die] || mreport[sb][event_in.die]) begin
          fail($sformatf("die bad event for superblock %0d die %0d not expected", sb, event_in.die));
        end
        mreport[sb][event_in.die] = 1'b1;
      end
      REC_SB_ERASED: begin
        if (mstate[sb] != M_ERASING || merase_good[sb] != '0) begin
          fail($sformatf(
               "erased event for superblock %0d in model state %s, dies %h issued, %h done",
               sb,
               mstate[sb].name(),
               merase_issued[sb],
               merase_done[sb]
               ));
        end
        if (int'(event_in.count) != merase_count[sb]) begin
          fail($sformatf("superblock %0d erased with count %0d, model %0d", sb, event_in.count, merase_count[sb]));
        end
        if ((mbad[sb] & ~mreport[sb]) != '0) begin
          fail($sformatf("superblock %0d erased before its bad dies %h were reported", sb, mbad[sb] & ~mreport[sb]));
        end
        mstate[sb] = M_ERASED;
      end
      REC_SB_OPEN: begin
        int s = stream_index(int'(event_in.stream));
        if (mstate[sb] != M_ERASED) begin
          fail($sformatf("open event for superblock %0d in model state %s", sb, mstate[sb].name()));
        end
        if (s < 0 || s >= DUMP || event_in.slc) begin
          fail($sformatf("open event for superblock %0d with stream %0d slc %0b", sb, event_in.stream, event_in.slc));
        end else begin
          if (open_sb[s] >= 0) fail($sformatf("stream %0d opened %0d while %0d has room", s, sb, open_sb[s]));
          open_sb[s] = sb;
        end
        mstate[sb] = M_OPEN;
        erase_seen[sb] = 1'b0;
        mstream[sb] = s;
        if (merase_good[sb] != '0) fail($sformatf("superblock %0d opened with its erase unfinished", sb));
        mpage[sb] = 0;
        mdie[sb] = 0;
        mslc[sb] = 1'b0;
        mvalid[sb] = 0;
      end
      REC_DUMP_RESERVED: begin
        bit wrong_stream;

        wrong_stream = !event_in.slc || int'(event_in.stream) != int'(STREAM_DUMP);
        if (mstate[sb] != M_ERASED || dump_count != 0 || formatting || wrong_stream) begin
          fail($sformatf("dump reservation of superblock %0d not expected", sb));
        end
        dump_count++;
        open_sb[DUMP] = sb;
        mstate[sb] = M_OPEN;
        mstream[sb] = DUMP;
        mpage[sb] = 0;
        mdie[sb] = 0;
        mslc[sb] = 1'b1;
        mdump[sb] = 1'b1;
      end
      REC_SB_RETIRED: begin
        if (!mretired_gc[sb] || mretire_logged[sb]) fail($sformatf("retire event for superblock %0d not expected", sb));
        mretire_logged[sb] = 1'b1;
      end
      default: fail($sformatf("unknown block event type %0h", event_in.rtype));
    endcase
  endfunction

  function automatic void check_placement(place_rsp_t rsp, int s);
    int sb = int'(rsp.sb);
    int page_now;
    int die_now;
    int page_old;
    int die_old;
    bit room_now;
    bit room_old;
    if (s < 0) begin
      fail("placement response without a request");
      return;
    end
    if (open_sb[s] != sb && !(mstream[sb] == s && mstate[sb] inside {M_FULL, M_CLOSED, M_RELEASABLE} && recent_bad(
            sb
        ) != '0)) begin
      fail($sformatf("stream %0d placed in superblock %0d, open is %0d (state %s)", s, sb, open_sb[s], mstate[sb].name()
           ));
      return;
    end
    if (bit'(rsp.slc) != mslc[sb]) fail($sformatf("placement in superblock %0d with slc %0b", sb, rsp.slc));
    room_now = next_position(sb, mbad[sb], page_now, die_now);
    room_old = next_position(sb, mbad[sb] & ~recent_bad(sb), page_old, die_old);
    if (!((room_now && int'(rsp.page) == page_now && int'(rsp.die) == die_now) ||
          (room_old && int'(rsp.page) == page_old && int'(rsp.die) == die_old))) begin
      fail($sformatf(
           "superblock %0d placed at page %0d die %0d, expected page %0d die %0d",
           sb,
           rsp.page,
           rsp.die,
           page_now,
           die_now
           ));
    end
    mpage[sb] = int'(rsp.page);
    mdie[sb] = int'(rsp.die) + 1;
    madds[sb]++;
    if (mstate[sb] inside {M_CLOSED, M_RELEASABLE}) mstate[sb] = M_FULL;
    placements++;
  endfunction

  // a superblock is full once no good die is left ahead of its pointer
  function automatic void update_full(int sb);
    int page;
    int die;
    if (mstate[sb] == M_OPEN && !next_position(sb, mbad[sb], page, die)) begin
      mstate[sb] = M_FULL;
      mfull_seq[sb] = seq_next - 1;
      if (open_sb[mstream[sb]] == sb) open_sb[mstream[sb]] = -1;
    end
  endfunction

  function automatic int free_in_model();
    int count = 0;
    for (int sb = 0; sb < SBS; sb++) count += (mstate[sb] inside {M_FREE, M_RELEASED}) ? 1 : 0;
    return count;
  endfunction

  function automatic void check_erase(int sb, int die);
    erases_issued++;
    if (grants_open == 0) fail($sformatf("erase of superblock %0d die %0d without an admission", sb, die));
    else grants_open--;
    if (mstate[sb] == M_RESERVED) begin
      // reserved superblocks are erased only at format or on request, on the dies asked for
      if (merase_good[sb] == '0) begin
        if (formatting || reserve_wanted != sb) begin
          fail($sformatf("erase of reserved superblock %0d not requested", sb));
          return;
        end
        merase_good[sb] = (formatting ? PRESENT : mreserve_dies[sb]) & ~mbad[sb] & PRESENT;
        merase_issued[sb] = '0;
        merase_done[sb] = '0;
        merase_quiet[sb] = formatting;
      end
    end else if (mstate[sb] == M_FREE || mstate[sb] == M_RELEASED) begin
      if (mstate[sb] == M_RELEASED && !mdrained[sb]) begin
        fail($sformatf("superblock %0d erased before reads looked up at release were queued", sb));
      end
      // reused at once: no other superblock was free when this one's erase began
      if (mstate[sb] == M_RELEASED && free_in_model() == 1) quick_reuse++;
      mstate[sb] = M_ERASING;
      merase_good[sb] = ~mbad[sb] & PRESENT;
      merase_issued[sb] = '0;
      merase_done[sb] = '0;
      merase_quiet[sb] = formatting || dump_count == 0;
      mpage[sb] = 0;
      mdie[sb] = 0;
    end else if (mstate[sb] != M_ERASING) begin
      fail($sformatf(
           "erase of superblock %0d die %0d in model state %s (valid %0d pending %0d)",
           sb,
           die,
           mstate[sb].name(),
           mvalid[sb],
           mpend[sb]
           ));
      return;
    end
    if (!merase_good[sb][die] || merase_issued[sb][die]) begin
      fail($sformatf("erase of superblock %0d die %0d not expected", sb, die));
    end
    merase_issued[sb][die] = 1'b1;
    erase_seen[sb] = 1'b1;
  endfunction

  // rules that move with time: close, release at a durable sequence
  function automatic void model_tick();
    // A victim that empties with relocations outstanding takes the sequence at which they end,
    // as the block manager sees it.
    while (empty_wait.size() != 0 && empty_wait[0].due <= cycle) begin
      empty_t waiting = empty_wait.pop_front();
      int sb = waiting.sb;
      if (mstate[sb] != M_CLOSED) continue;
      if (sb == victim && victim_relocs != '0) begin
        mdeferred[sb] = 1'b1;
        deferrals++;
      end else begin
        mstate[sb] = M_RELEASABLE;
        mrelseq[sb] = waiting.seq;
      end
    end
    for (int sb = 0; sb < SBS; sb++) begin
      if (mdeferred[sb] && mstate[sb] != M_CLOSED) mdeferred[sb] = 1'b0;
      if (mdeferred[sb] && victim_relocs == '0) begin
        mdeferred[sb] = 1'b0;
        mstate[sb] = M_RELEASABLE;
        mrelseq[sb] = cur_seq;
      end
    end
    for (int sb = 0; sb < SBS; sb++) begin
      if (mstate[sb] == M_FULL && mpend[sb] == 0 && madds[sb] == 0) begin
        mclosed_at[sb] = cycle;
        if (mvalid[sb] == 0) begin
          mstate[sb] = M_RELEASABLE;
          mclosed_empty[sb] = 1'b1;
          mrelseq[sb] = seq_next - 1;
        end else begin
          mstate[sb] = M_CLOSED;
        end
      end
      if (mstate[sb] == M_RELEASABLE && durable_valid && durable_seq >= mrelseq[sb] && sb != victim) begin
        mstate[sb] = M_RELEASED;
        mlookup[sb] = rd_lookup_count;
        mdrained[sb] = 1'b0;
        releases_seen++;
      end
      if (mstate[sb] == M_RELEASED && !mdrained[sb]) begin
        logic [15:0] gap;
        gap = rd_queued_count - mlookup[sb];
        mdrained[sb] = !gap[15];
      end
    end
  endfunction

  // stripe contents, chosen when the placement comes back
  function automatic void build_stripe(int s, place_rsp_t rsp);
    stripe_t stripe;
    int live;
    stripe.sb = int'(rsp.sb);
    stripe.page = int'(rsp.page);
    stripe.die = int'(rsp.die);
    stripe.stream = s;
    live = ($urandom_range(99) < partial_percent) ? $urandom_range(UNITS - 1, 1) : UNITS;
    for (int u = 0; u < live; u++) begin
      if (retry_lpa[s].size() != 0) begin
        stripe.lpa[u] = retry_lpa[s].pop_front();
        stripe.tag[u] = retry_tag[s].pop_front();
      end else begin
        int lpa = lpa_base + $urandom_range(lpa_span - 1);
        if (cold_fill) begin
          lpa = cold_next;
          cold_next = (cold_next + 1) % COLD_LPAS;
        end
        stripe.lpa[u] = lpa;
        stripe.tag[u] = next_tag;
        tag_of[lpa] = next_tag;
        next_tag++;
      end
    end
    stripe.live = live;
    stripe.due = cycle + $urandom_range(prog_max, prog_min);
    if (stripe.sb == hold_sb && stripe.page >= hold_page) stripe.due = 64'h7fff_ffff_ffff;
    inflight.push_back(stripe);
    add_queue.push_back('{cycle + add_delay, stripe.sb, live});
    stream_inflight[s]++;
    if (miss_stream[s]) begin
      // the write is trimmed before it commits, so its commit misses
      for (int u = 0; u < live; u++) tag_of[stripe.lpa[u]] = 0;
    end
  endfunction

  // one program status per cycle
  function automatic void finish_program();
    for (int i = 0; i < inflight.size(); i++) begin
      if (inflight[i].due <= cycle) begin
        stripe_t stripe = inflight[i];
        bit failed = mbad[stripe.sb][stripe.die] || ($urandom_range(999) < prog_fail_permille);
        inflight.delete(i);
        stream_inflight[stripe.stream]--;
        if (failed) begin
          sub_queue.push_back('{cycle, stripe.sb, stripe.live});
          bad_queue.push_back('{stripe.sb, stripe.die});
          for (int u = 0; u < stripe.live; u++) begin
            retry_lpa[stripe.stream].push_back(stripe.lpa[u]);
            retry_tag[stripe.stream].push_back(stripe.tag[u]);
          end
        end else begin
          for (int u = 0; u < stripe.live; u++) begin
            commit_queue.push_back('{stripe.lpa[u], stripe.tag[u], ppa_entry(stripe.sb, stripe.page, stripe.die, u)});
          end
        end
        return;
      end
    end
  endfunction

  // scenario helpers
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_dut(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    dump_active = 1'b0;
    traffic = 1'b0;
    model_reset();
    delta_valid = 1'b0;
    pend_add_valid = 1'b0;
    pend_sub_valid = 1'b0;
    pend_dec_valid = 1'b0;
    bad_valid = 1'b0;
    ers_sts_valid = 1'b0;
    adm_gnt = 1'b0;
    tbl_rd_valid = 1'b0;
    poll_sb = -1;
    sweep_req_valid = 1'b0;
    victim_valid = 1'b0;
    victim_done = 1'b0;
    victim_retire = 1'b0;
    victim_relocs = '0;
    resets++;
    durable_valid = 1'b0;
    durable_seq = '0;
    rd_lookup_count = '0;
    rd_queued_count = '0;
    place_req_valid = 1'b1;
    place_req.stream = '0;
    repeat (hold) @(negedge clk);
    log_erase_valid = 1'b0;
    dump_log = 1'b0;
    cur_seq = '0;
    formatting = 1'b1;
    events_at_reset = events_seen;
    // offered while reset is still on, so they meet the first cycle after it
    init_start = 1'b1;
    rst_n = 1'b1;
    @(posedge clk);
    @(negedge clk);
    init_start = 1'b0;
    seq_next = 1;
  endtask

  // the summary would be written here, before the dump reservation is logged
  task automatic wait_format();
    int waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) begin
        fail("format did not finish");
        return;
      end
    end
    for (int sb = 0; sb < SBS; sb++) begin
      if (reserved_sb(sb) && merase_count[sb] != 0) fail($sformatf("format erased reserved superblock %0d", sb));
    end
    if (events_seen != events_at_reset) fail("block events logged during format");
    reserve_dump();
  endtask

  // the dump superblock is picked, erased and logged on dump_log
  task automatic reserve_dump();
    int waited = 0;
    wait_cycles($urandom_range(20));
    @(negedge clk);
    dump_log = 1'b1;
    formatting = 1'b0;
    @(negedge clk);
    dump_log = 1'b0;
    while (dump_count == 0 && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (dump_count != 1) fail("no dump superblock reserved at format");
    wait_cycles(2);
    if (!dump_sb_valid || int'(dump_sb) != open_sb[DUMP]) fail("dump superblock not reported after format");
  endtask

  function automatic bit settled();
    return inflight.size() == 0 && commit_queue.size() == 0 && add_queue.size() == 0 && dec_queue.size() == 0 &&
        sub_queue.size() == 0 && bad_queue.size() == 0 && status_queue.size() == 0 && !delta_valid &&
        !place_req_valid && !place_rsp_valid && !ers_req_valid && !adm_req_valid && !bevt_valid &&
        !log_erase_valid && reserve_wanted == -1 && !sweep_req_valid && sweep_expect.size() == 0;
  endfunction

  task automatic quiesce_and_check(string label);
    int waited = 0;
    int quiet = 0;
    traffic = 1'b0;
    durable_lag = 0;
    durable_frozen = 1'b0;
    queued_frozen = 1'b0;
    queued_lag = 0;
    while (quiet < 3000) begin
      @(posedge clk);
      waited++;
      quiet = settled() ? quiet + 1 : 0;
      if (waited > 100000) begin
        fail($sformatf("%s: traffic did not settle", label));
        return;
      end
    end
    check_summary(label);
  endtask

  task automatic check_summary(string label);
    int free_model = 0;
    poll = 1'b0;
    while (poll_sb >= 0 || tbl_rd_valid) @(negedge clk);
    for (int sb = 0; sb < SBS; sb++) begin
      sb_state_e expected[$];
      @(negedge clk);
      tbl_rd_valid = 1'b1;
      tbl_rd_sb = SB_W'(sb);
      do @(posedge clk); while (!tbl_rd_ready);
      @(negedge clk);
      tbl_rd_valid = 1'b0;
      while (!tbl_rd_rsp_valid) @(negedge clk);
      case (mstate[sb])
        M_RESERVED: expected = '{SBS_RESERVED};
        M_FREE, M_RELEASED, M_RELEASABLE: expected = '{SBS_FREE, SBS_ERASING, SBS_ERASED};
        M_ERASING: expected = '{SBS_ERASING, SBS_ERASED};
        M_ERASED: expected = mdump[sb] ? '{SBS_RESERVED} : '{SBS_ERASED};
        M_OPEN, M_FULL: expected = mdump[sb] ? '{SBS_RESERVED} : '{SBS_OPEN};
        M_CLOSED: expected = '{SBS_CLOSED};
        default: expected = '{SBS_RETIRED};
      endcase
      if (mstate[sb] inside {M_FREE, M_RELEASED, M_RELEASABLE, M_ERASING, M_ERASED}) free_model++;
      if ((mbad[sb] & PRESENT) == PRESENT && !reserved_sb(sb)) expected.push_back(SBS_RETIRED);
      if (!(sb_state_e'(tbl_rd_rsp.state) inside {expected})) begin
        fail($sformatf(
             "%s: superblock %0d state %s, model %s", label, sb, sb_state_e'(tbl_rd_rsp.state), mstate[sb].name()));
      end
      if (int'(tbl_rd_rsp.valid_count) != mvalid[sb]) begin
        fail($sformatf("%s: superblock %0d valid count %0d, model %0d", label, sb, tbl_rd_rsp.valid_count, mvalid[sb]));
      end
      if (int'(tbl_rd_rsp.erase_count) != merase_count[sb]) begin
        fail($sformatf(
             "%s: superblock %0d erase count %0d, model %0d", label, sb, tbl_rd_rsp.erase_count, merase_count[sb]));
      end
      if (tbl_rd_rsp.bad_dies != mbad[sb]) begin
        fail($sformatf("%s: superblock %0d bad dies %h, model %h", label, sb, tbl_rd_rsp.bad_dies, mbad[sb]));
      end
      // reserved fields of a summary entry are written as zero
      if (tbl_rd_rsp.reserved != '0 || tbl_rd_rsp.reserved1 != '0) begin
        fail($sformatf("%s: superblock %0d summary entry with reserved bits set", label, sb));
      end
      if (mpend[sb] != 0) fail($sformatf("%s: model pending %0d on superblock %0d", label, mpend[sb], sb));
      if (mretired_gc[sb] && !mretire_logged[sb]) fail($sformatf("%s: retire of superblock %0d never logged", label, sb));
      if ((mbad[sb] & ~mreport[sb]) != '0) begin
        fail($sformatf("%s: superblock %0d bad dies %h never reported", label, sb, mbad[sb] & ~mreport[sb]));
      end
    end
    if (grants_open != 0) fail($sformatf("%s: %0d admissions granted and not used", label, grants_open));
    if (int'(free_count) != free_model) begin
      fail($sformatf("%s: free count %0d, model %0d", label, free_count, free_model));
    end
    if (hold_blk != (free_model <= int'(host_reserve))) begin
      fail($sformatf("%s: hold %0b with %0d free and reserve %0d", label, hold_blk, free_model, host_reserve));
    end
    $display("tb_blk: %s checked at cycle %0d: %0d free, %0d placements, %0d commits, %0d trims, %0d erases", label,
             cycle, free_model, placements, commits_done, trims_done, erases_issued);
  endtask

  // the cycle: observe every transfer, update the model, then drive the next cycle
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      cycles_since_reset = 0;
      if (place_req_ready || place_rsp_valid || bevt_valid || ers_req_valid || adm_req_valid || tbl_rd_ready ||
          init_done || tbl_rd_rsp_valid || log_erase_ready || log_erase_done || dump_sb_valid || sweep_req_ready ||
          sweep_rsp_valid) begin
        fail("port active during reset");
      end
    end else begin
      bit event_fire;
      bit delta_fire;

      if (cycles_since_reset == 0 && (place_req_ready || init_done || bevt_valid || ers_req_valid ||
                                      log_erase_ready || tbl_rd_ready)) begin
        fail("port active in the first cycle after reset");
      end
      cycles_since_reset++;
      if (init_done && int'(free_count) < min_free) min_free = int'(free_count);
      event_fire = bevt_valid && bevt_ready;
      delta_fire = delta_valid;

      // A sweep read counts the deltas up to the edge after the one that took it, because its
      // count query waits a cycle behind the table's arbitration stage.
      foreach (sweep_expect[i]) begin
        if (sweep_expect[i].at == cycle - 1) sweep_expect[i].valid = mvalid[sweep_expect[i].sb];
      end
      if (sweep_req_valid && sweep_req_ready) begin
        sweep_expect.push_back('{int'(sweep_req_sb), cycle, -1});
      end
      if (sweep_rsp_valid) begin
        if (sweep_expect.size() == 0) fail("sweep response without a request");
        else check_sweep(sweep_expect.pop_front(), sweep_rsp);
      end
      if (sweep_req_valid && !sweep_req_ready) begin
        sweep_wait++;
        if (sweep_wait > sweep_wait_max) sweep_wait_max = sweep_wait;
        if (sweep_wait == SWEEP_WAIT_LIMIT) fail($sformatf("sweep read waited %0d cycles", sweep_wait));
      end else begin
        sweep_wait = 0;
      end
      if (sweep_expect.size() > SWEEP_OUTSTANDING) fail("more sweep reads outstanding than allowed");

      // passes: the victim is not released while read, and a retired one never again
      if (victim_valid) begin
        if (victim >= 0) fail("victim named during a pass");
        victim = int'(victim_sb);
        passes_done++;
      end
      if (victim_done) begin
        if (victim != int'(victim_sb)) fail($sformatf("pass of superblock %0d ended as %0d", victim, victim_sb));
        if (victim_retire) begin
          if (!(mstate[victim_sb] inside {M_CLOSED, M_RELEASABLE})) begin
            fail($sformatf("retire of superblock %0d in model state %s", victim_sb, mstate[victim_sb].name()));
          end
          mstate[victim_sb] = M_RETIRED;
          mretired_gc[victim_sb] = 1'b1;
          retires_done++;
        end
        victim = -1;
      end

      // journal numbering; the order of a delta and an event in one cycle is the journal's choice
      if (delta_fire && event_fire && !delta_first) begin
        records.push_back('{seq_next, cycle});
        seq_next++;
        check_event(bevt);
        event_fire = 1'b0;
      end
      if (delta_fire) begin
        model_delta(delta, seq_next);
        records.push_back('{seq_next, cycle});
        seq_next++;
      end
      if (event_fire) begin
        records.push_back('{seq_next, cycle});
        seq_next++;
        check_event(bevt);
      end
      cur_seq <= seq_next - 1;

      // pending commits and bad dies
      if (pend_add_valid) begin
        mpend[pend_add_sb] += int'(pend_add_count);
        madds[pend_add_sb]--;
      end
      if (pend_sub_valid) mpend[pend_sub_sb] -= int'(pend_sub_count);
      if (pend_dec_valid) mpend[pend_dec_sb]--;
      if (bad_valid) model_bad(int'(bad_sb), int'(bad_die));

      // placement
      if (place_rsp_valid) begin
        check_placement(place_rsp, pending_rsp_stream);
        build_stripe(pending_rsp_stream, place_rsp);
        update_full(int'(place_rsp.sb));
        pending_rsp_stream = -1;
      end
      if (place_req_valid && place_req_ready) begin
        pending_rsp_stream = stream_index(int'(place_req.stream));
      end
      for (int sb = 0; sb < SBS; sb++) update_full(sb);

      // a dump starts no erase, and only an erase granted before it may still be handed over
      if (dump_active) begin
        if (adm_req_valid) fail("erase admission asked in a dump");
        if (log_erase_valid && log_erase_ready) fail("log erase taken in a dump");
        if (ers_req_valid && ers_req_ready) begin
          dump_erases++;
          if (dump_erases > dump_erases_allowed) fail("erase handed over in a dump without an earlier grant");
        end
      end

      // erases
      if (ers_req_valid && ers_req_ready) begin
        fl_req_hdr_t header;
        status_t status;

        header = fl_req_hdr_t'(ers_req_data);
        if (header.op != FOP_ERASE || header.unit_count != 0 || !ers_req_last) fail("malformed erase request");
        check_erase(int'(header.block), int'(header.die));
        status.due = cycle + $urandom_range(erase_max, erase_min);
        status.sb = int'(header.block);
        status.die = int'(header.die);
        status.op_id = header.op_id;
        status.fail = $urandom_range(999) < erase_fail_permille;
        status_queue.push_back(status);
      end
      if (ers_sts_valid) begin
        status_t status;
        int sb;

        status = status_queue.pop_front();
        sb = status.sb;
        merase_done[sb][status.die] = 1'b1;
        if (status.fail) begin
          model_bad(sb, status.die);
          if (merase_quiet[sb]) mreport[sb][status.die] = 1'b1;
          erases_failed++;
        end
        if (merase_done[sb] == merase_good[sb]) begin
          // every good die has answered: the round is over and counted
          merase_count[sb]++;
          merase_at[sb] = cycle;
          merase_good[sb] = '0;
          merase_issued[sb] = '0;
          merase_done[sb] = '0;
          if (mstate[sb] == M_ERASING && (~mbad[sb] & PRESENT) == '0) mstate[sb] = M_RETIRED;
          else if (mstate[sb] == M_ERASING && merase_quiet[sb]) mstate[sb] = M_ERASED;
          if (mstate[sb] == M_RESERVED && reserve_wanted == sb) reserve_wanted = -2;
        end
      end
      if (log_erase_done) begin
        if (reserve_wanted != -2) fail("log erase done before its erases finished");
        reserve_wanted = -1;
        log_erases_done++;
      end
      if (log_erase_valid && log_erase_ready) log_erases_asked++;

      // admission
      if (adm_req_valid && adm_gnt) begin
        if (adm_req_kind != 3'(ADM_ERASE) || adm_req_amount != 16'd1) fail("admission is not one die erase");
        grant_wait = -1;
        grants_open++;
      end

      if (tbl_rd_rsp_valid && poll_sb >= 0) begin
        if (sb_state_e'(tbl_rd_rsp.state) inside {SBS_RELEASING, SBS_FREE, SBS_ERASING, SBS_ERASED} &&
            mstate[poll_sb] inside {M_FULL, M_CLOSED, M_RELEASABLE}) begin
          fail($sformatf(
               "superblock %0d released in state %s before its release sequence was durable",
               poll_sb,
               mstate[poll_sb].name()
               ));
        end
        poll_sb = -1;
        polls_done++;
      end

      model_tick();
      model_history();
      drive();
    end
  end

  task automatic drive();
    bit delta_used;

    // durable sequence, a lag behind the records
    if (!durable_frozen) begin
      while (records.size() != 0 && records[0].at + durable_lag <= cycle) begin
        durable_seq <= records[0].seq;
        durable_valid <= 1'b1;
        records.pop_front();
      end
    end

    // reads that look up a ppa, queued to their dies a lag later
    if (traffic && $urandom_range(99) < lookup_percent) begin
      rd_lookup_count <= rd_lookup_count + 1'b1;
      lookups_at.push_back(cycle);
    end
    if (!queued_frozen && lookups_at.size() != 0 && lookups_at[0] + queued_lag <= cycle) begin
      rd_queued_count <= rd_queued_count + 1'b1;
      void'(lookups_at.pop_front());
    end

    // journal and scheduler readiness
    bevt_ready <= $urandom_range(99) < bevt_ready_percent;
    ers_req_ready <= $urandom_range(99) < erase_ready_percent;

    // admission grant after a wait
    adm_gnt <= 1'b0;
    if (adm_req_valid && !adm_gnt) begin
      if (grant_wait < 0) grant_wait = $urandom_range(gnt_max);
      if (grant_wait == 0) adm_gnt <= 1'b1;
      else grant_wait--;
    end

    // erase statuses, one per cycle, in due order
    ers_sts_valid <= 1'b0;
    for (int i = 0; i < status_queue.size(); i++) begin
      if (status_queue[i].due <= cycle) begin
        fl_sts_hdr_t header = '0;
        status_t status = status_queue[i];
        status_queue.delete(i);
        status_queue.push_front(status);
        header.op_id = status.op_id;
        header.result = status.fail ? FRES_FAIL : FRES_OK;
        ers_sts_valid <= 1'b1;
        ers_sts_data <= 64'(header);
        ers_sts_last <= 1'b1;
        break;
      end
    end

    // pending commit reports
    pend_add_valid <= 1'b0;
    if (add_queue.size() != 0 && add_queue[0].due <= cycle) begin
      pend_add_valid <= 1'b1;
      pend_add_sb <= SB_W'(add_queue[0].sb);
      pend_add_count <= (UNIT_W + 1)'(add_queue[0].count);
      add_queue.pop_front();
    end
    pend_dec_valid <= 1'b0;
    if (dec_queue.size() != 0 && dec_queue[0].due <= cycle) begin
      pend_dec_valid <= 1'b1;
      pend_dec_sb <= SB_W'(dec_queue[0].sb);
      dec_queue.pop_front();
    end
    pend_sub_valid <= 1'b0;
    bad_valid <= 1'b0;
    if (sub_queue.size() != 0) begin
      pend_sub_valid <= 1'b1;
      pend_sub_sb <= SB_W'(sub_queue[0].sb);
      pend_sub_count <= (UNIT_W + 1)'(sub_queue[0].count);
      sub_queue.pop_front();
    end
    if (bad_queue.size() != 0) begin
      bad_valid <= 1'b1;
      bad_sb <= SB_W'(bad_queue[0].sb);
      bad_die <= DIE_W'(bad_queue[0].die);
      bad_queue.pop_front();
    end

    // program statuses
    finish_program();

    // one delta per cycle: a commit, or a trim
    delta_valid <= 1'b0;
    delta_used = 1'b0;
    if (commit_queue.size() != 0 && (!traffic || $urandom_range(99) >= trim_percent)) begin
      commit_t commit = commit_queue.pop_front();
      if (tag_of[commit.lpa] == commit.tag) begin
        delta_t value;
        value.reason = 3'(DR_COMMIT);
        value.lpa = LPA_W'(commit.lpa);
        value.old_entry = (durable_map[commit.lpa] < 0) ? ENTRY_UNMAPPED : entry_t'(durable_map[commit.lpa]);
        value.new_entry = entry_t'(commit.entry);
        durable_map[commit.lpa] = commit.entry;
        tag_of[commit.lpa] = 0;
        delta_valid <= 1'b1;
        delta <= value;
        delta_used = 1'b1;
      end
      dec_queue.push_back('{cycle + dec_delay, entry_sb(commit.entry), 1});
      commits_done++;
    end else if (traffic && $urandom_range(99) < trim_percent) begin
      int lpa = lpa_base + $urandom_range(lpa_span - 1);
      tag_of[lpa] = 0;
      if (durable_map[lpa] >= 0) begin
        delta_t value;
        value.reason = 3'(DR_TRIM);
        value.lpa = LPA_W'(lpa);
        value.old_entry = entry_t'(durable_map[lpa]);
        value.new_entry = ENTRY_UNMAPPED;
        durable_map[lpa] = -1;
        delta_valid <= 1'b1;
        delta <= value;
        delta_used = 1'b1;
        trims_done++;
      end
    end
    if (!delta_used && trim_target >= 0) begin
      // trim whatever still maps into the superblock being emptied
      for (int step = 0; step < 512; step++) begin
        int lpa = trim_scan;
        trim_scan = (trim_scan + 1) % LPAS;
        if (durable_map[lpa] >= 0 && entry_sb(durable_map[lpa]) == trim_target) begin
          delta_t value;
          value.reason = 3'(DR_TRIM);
          value.lpa = LPA_W'(lpa);
          value.old_entry = entry_t'(durable_map[lpa]);
          value.new_entry = ENTRY_UNMAPPED;
          durable_map[lpa] = -1;
          tag_of[lpa] = 0;
          delta_valid <= 1'b1;
          delta <= value;
          trims_done++;
          break;
        end
      end
    end

    // sweep reads, walking the table with random jumps, at most four outstanding
    if (!sweep_req_valid || sweep_req_ready) begin
      sweep_req_valid <= 1'b0;
      if (traffic && sweep_expect.size() < SWEEP_OUTSTANDING && $urandom_range(99) < sweep_percent) begin
        sweep_next = ($urandom_range(3) == 0) ? $urandom_range(SBS - 1) : (sweep_next + 1) % SBS;
        sweep_req_valid <= 1'b1;
        sweep_req_sb <= SB_W'(sweep_next);
      end
    end

    // table reads in mid-traffic: a superblock the rules keep closed must not be released yet
    if (tbl_rd_valid && tbl_rd_ready) begin
      tbl_rd_valid <= 1'b0;
    end else if (poll && !tbl_rd_valid && poll_sb < 0 && $urandom_range(15) == 0) begin
      int sb = $urandom_range(SBS - 1);
      if (mstate[sb] inside {M_FULL, M_CLOSED, M_RELEASABLE}) begin
        poll_sb = sb;
        tbl_rd_valid <= 1'b1;
        tbl_rd_sb <= SB_W'(sb);
      end
    end

    // log superblock and anchor pair erases, as the log writer asks for them
    if (log_erase_valid && log_erase_ready) begin
      log_erase_valid <= 1'b0;
    end else if (!log_erase_valid && reserve_wanted == -1 && traffic && $urandom_range(9999) < log_erase_percent) begin
      int sb = $urandom_range(CFG.log_sb_count);
      int pair = $urandom_range(DIES / 2 - 1);
      logic [63:0] dies;
      sb = (sb == 0) ? 0 : int'(CFG.log_sb_first) + sb - 1;
      dies = (sb == 0) ? (64'b11 << (2 * pair)) : PRESENT;
      // with every asked die already bad there is nothing to erase, and the request is done at once
      reserve_wanted = ((dies & ~mbad[sb] & PRESENT) == '0) ? -2 : sb;
      mreserve_dies[sb] = dies;
      log_erase_valid <= 1'b1;
      log_erase_sb <= SB_W'(sb);
      log_erase_dies <= dies;
    end

    // placement requests
    if (place_req_valid && place_req_ready) begin
      place_req_valid <= 1'b0;
    end else if (!place_req_valid && traffic && pending_rsp_stream < 0 && $urandom_range(99) < place_percent) begin
      int s = (only_stream >= 0) ? only_stream : $urandom_range(STREAMS - 1);
      bit allowed = stream_inflight[s] < inflight_limit;
      if (s == DUMP) allowed = allowed && dump_stripes_left > 0;
      if (allowed) begin
        if (s == DUMP) dump_stripes_left--;
        place_req_valid <= 1'b1;
        place_req.stream <= STREAM_W'(stream_code(s));
      end
    end
  endtask

  task automatic finish();
    if (errors == 0) begin
      $display("PASS tb_blk: %0d cycles, %0d placements, %0d commits, %0d trims, %0d releases, %0d erases (%0d failed)",
               cycle, placements, commits_done, trims_done, releases_seen, erases_issued, erases_failed);
      $display("tb_blk: %0d events, %0d log erases, %0d table reads in traffic", events_seen, log_erases_done,
               polls_done);
      $display("tb_blk: %0d sweep reads, longest wait %0d cycles, %0d passes, %0d retired", sweeps_done,
               sweep_wait_max, passes_done, retires_done);
      $display("tb_blk: %0d victims emptied with relocations outstanding", deferrals);
      $finish;
    end else begin
      $display("FAIL tb_blk: %0d errors", errors);
      $fatal(1, "tb_blk failed");
    end
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_blk: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  task automatic read_summary(int sb, output summary_entry_t entry);
    poll = 1'b0;
    while (poll_sb >= 0 || tbl_rd_valid) @(negedge clk);
    @(negedge clk);
    tbl_rd_valid = 1'b1;
    tbl_rd_sb = SB_W'(sb);
    do @(posedge clk); while (!tbl_rd_ready);
    @(negedge clk);
    tbl_rd_valid = 1'b0;
    while (!tbl_rd_rsp_valid) @(negedge clk);
    entry = tbl_rd_rsp;
  endtask

  task automatic defaults();
    place_percent = 60;
    trim_percent = 20;
    partial_percent = 10;
    prog_min = 20;
    prog_max = 300;
    prog_fail_permille = 0;
    erase_min = 50;
    erase_max = 600;
    erase_fail_permille = 0;
    erase_ready_percent = 70;
    gnt_max = 20;
    bevt_ready_percent = 80;
    durable_lag = 200;
    durable_frozen = 1'b0;
    lookup_percent = 30;
    queued_lag = 100;
    queued_frozen = 1'b0;
    lpa_base = 0;
    lpa_span = 2048;
    cold_fill = 1'b0;
    add_delay = $urandom_range(3, 1);
    dec_delay = $urandom_range(2);
    inflight_limit = 4;
    delta_first = $urandom_range(1);
    only_stream = -1;
    trim_target = -1;
    log_erase_percent = 5;
    hold_sb = -1;
    for (int s = 0; s < STREAMS; s++) miss_stream[s] = 1'b0;
    poll = 1'b1;
    sweep_percent = $urandom_range(100, 20);
    pass_permille = 0;
    retires_left = 0;
  endtask

  // One pass of the garbage collector, dropped without its end if a reset comes first. Its
  // relocations start after the victim is named and end before the pass does.
  task automatic run_pass(int target, bit retire, int length);
    int reset_count = resets;
    int relocs_end = $urandom_range(length - 4, length / 2);
    @(negedge clk);
    victim_valid = 1'b1;
    victim_sb = SB_W'(target);
    @(negedge clk);
    victim_valid = 1'b0;
    for (int step = 0; step < length; step++) begin
      @(negedge clk);
      if (resets != reset_count) return;
      if (step == 2 || (step > 2 && step < relocs_end && $urandom_range(63) == 0)) begin
        victim_relocs = (GC_SLOT_W + 2)'($urandom_range(40, 1));
      end
      if (step >= relocs_end) victim_relocs = '0;
    end
    victim_done = 1'b1;
    victim_retire = retire;
    @(negedge clk);
    victim_done = 1'b0;
    victim_retire = 1'b0;
  endtask

  function automatic int closed_victim();
    int candidates[$];
    for (int sb = 0; sb < SBS; sb++) begin
      if (mstate[sb] == M_CLOSED && mvalid[sb] != 0 && !mdump[sb]) candidates.push_back(sb);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // passes in random traffic, spaced as the sweep between them would space them
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && traffic && victim < 0 && $urandom_range(999) < pass_permille) begin
        int target;
        target = closed_victim();
        if (target >= 0) begin
          bit retire;
          retire = retires_left > 0 && $urandom_range(3) == 0;
          if (retire) retires_left--;
          run_pass(target, retire, $urandom_range(3000, 50));
          repeat (64) @(negedge clk);
        end
      end
    end
  end

  // random traffic, with the durable sequence and the read queue stalled now and then
  task automatic run_random(int length);
    int done = 0;
    traffic = 1'b1;
    pass_permille = 2;
    while (done < length) begin
      int stretch = $urandom_range(4000, 1000);
      durable_lag = $urandom_range(1500);
      queued_lag = $urandom_range(3000);
      durable_frozen = $urandom_range(5) == 0;
      queued_frozen = $urandom_range(5) == 0;
      bevt_ready_percent = $urandom_range(100, 20);
      erase_ready_percent = $urandom_range(100, 20);
      wait_cycles(stretch);
      done += stretch;
    end
    durable_frozen = 1'b0;
    queued_frozen = 1'b0;
    pass_permille = 0;
    while (victim >= 0) @(posedge clk);
  endtask

  task automatic wait_empty(int target);
    int waited = 0;
    trim_target = target;
    while (mvalid[target] != 0 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    trim_target = -1;
    if (mvalid[target] != 0) fail($sformatf("retire: superblock %0d not emptied", target));
  endtask

  task automatic expect_state(string label, int target, sb_state_e state);
    summary_entry_t entry;
    read_summary(target, entry);
    if (sb_state_e'(entry.state) != state) begin
      fail($sformatf("retire: %s: superblock %0d state %s, expected %s", label, target, sb_state_e'(entry.state), state));
    end
    poll = 1'b1;
  endtask

  // a victim is held while read, a retired one is never released, a kept one is released after its pass
  // mount: reference table written from the recovery rules
  sb_state_e rstate[SBS];
  bit rslc[SBS];
  int rstream[SBS];
  int recount[SBS];
  logic [63:0] rbad[SBS];
  int rcount[SBS];

  function automatic sb_state_e random_state(int sb);
    sb_state_e states[$] = '{
        SBS_FREE,
        SBS_ERASING,
        SBS_ERASED,
        SBS_OPEN,
        SBS_CLOSED,
        SBS_CLOSED,
        SBS_RELEASING,
        SBS_RESERVED,
        SBS_RETIRED
    };
    if (reserved_sb(sb)) return SBS_RESERVED;
    return states[$urandom_range(states.size() - 1)];
  endfunction

  function automatic logic [63:0] random_bad();
    logic [63:0] bad = '0;
    for (int d = 0; d < DIES; d++) bad[d] = $urandom_range(15) == 0;
    if (bad == PRESENT) bad[0] = 1'b0;
    return bad;
  endfunction

  // the rcv side offers one transfer at a time, held until taken
  task automatic send_summary(int sb, summary_entry_t entry, bit count_only);
    @(negedge clk);
    sum_wr_valid = 1'b1;
    sum_wr_sb = SB_W'(sb);
    sum_wr_entry = entry;
    sum_wr_count_only = count_only;
    #1;
    while (!sum_wr_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    if (count_only) begin
      rcount[sb] = int'(entry.valid_count);
    end else begin
      rstate[sb] = sb_state_e'(entry.state);
      rslc[sb] = entry.slc;
      rstream[sb] = int'(entry.stream);
      recount[sb] = int'(entry.erase_count);
      rbad[sb] = entry.bad_dies;
      rcount[sb] = int'(entry.valid_count);
    end
    if ($urandom_range(2) != 0) begin
      @(negedge clk);
      sum_wr_valid = 1'b0;
    end
  endtask

  task automatic send_apply(blk_evt_t event_in);
    int sb = int'(event_in.sb);
    @(negedge clk);
    sum_wr_valid = 1'b0;
    bevt_apply_valid = 1'b1;
    bevt_apply = event_in;
    #1;
    while (!bevt_apply_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    case (record_type_e'(event_in.rtype))
      REC_SB_OPEN: begin
        rstate[sb] = SBS_OPEN;
        rstream[sb] = int'(event_in.stream);
        rslc[sb] = event_in.slc;
      end
      REC_SB_ERASED: begin
        rstate[sb] = SBS_ERASED;
        recount[sb] = int'(event_in.count);
      end
      REC_DIE_BAD: rbad[sb][event_in.die] = 1'b1;
      REC_DUMP_RESERVED: begin
        rstate[sb] = SBS_RESERVED;
        rstream[sb] = int'(STREAM_DUMP);
        rslc[sb] = 1'b1;
      end
      REC_SB_RETIRED: rstate[sb] = SBS_RETIRED;
      default: ;
    endcase
    @(negedge clk);
    bevt_apply_valid = 1'b0;
  endtask

  task automatic directed_mount();
    int erases_before;
    int waited = 0;
    int lpa_next = 0;
    summary_entry_t entry;

    reset_dut($urandom_range(4, 1));
    erases_before = erases_issued;
    while (!init_done && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (!init_done) fail("mount: table walk did not finish");
    for (int sb = 0; sb < SBS; sb++) begin
      rstate[sb] = reserved_sb(sb) ? SBS_RESERVED : SBS_FREE;
      rslc[sb] = 1'b0;
      rstream[sb] = 0;
      recount[sb] = 0;
      rbad[sb] = '0;
      rcount[sb] = 0;
    end

    // summary and events in replay order
    for (int sb = 0; sb < SBS; sb++) begin
      if ($urandom_range(7) != 0) begin
        entry = '0;
        entry.state = 3'(random_state(sb));
        entry.slc = 1'($urandom_range(1));
        entry.stream = STREAM_W'($urandom_range(STREAMS - 1));
        entry.erase_count = ECOUNT_W'($urandom_range(1000));
        entry.bad_dies = random_bad();
        entry.valid_count = VCOUNT_W'($urandom_range(500));
        send_summary(sb, entry, 1'b0);
      end
    end
    repeat (2 * SBS) begin
      blk_evt_t event_in = '0;
      int pick = $urandom_range(10);
      event_in.sb = SB_W'($urandom_range(SBS - 1));
      while (reserved_sb(int'(event_in.sb))) event_in.sb = SB_W'($urandom_range(SBS - 1));
      event_in.die = DIE_W'($urandom_range(DIES - 1));
      event_in.stream = STREAM_W'($urandom_range(STREAMS - 1));
      event_in.slc = 1'($urandom_range(1));
      event_in.count = ECOUNT_W'($urandom_range(1000));
      if (pick < 3) event_in.rtype = 8'(REC_SB_OPEN);
      else if (pick < 6) event_in.rtype = 8'(REC_SB_ERASED);
      else if (pick < 8) event_in.rtype = 8'(REC_DIE_BAD);
      else if (pick < 9) event_in.rtype = 8'(REC_DUMP_RESERVED);
      else if (pick < 10) event_in.rtype = 8'(REC_SB_RETIRED);
      else event_in.rtype = 8'(REC_PAD);
      if (rbad[event_in.sb] == (PRESENT & ~die_mask(int'(event_in.die))) && event_in.rtype == 8'(REC_DIE_BAD)) begin
        event_in.rtype = 8'(REC_PAD);
      end
      send_apply(event_in);
      if ($urandom_range(3) == 0) begin
        entry = '0;
        entry.state = 3'(random_state(int'(event_in.sb)));
        entry.erase_count = ECOUNT_W'($urandom_range(1000));
        entry.bad_dies = random_bad();
        send_summary(int'(event_in.sb), entry, 1'b0);
      end
    end
    @(negedge clk);
    sum_wr_valid = 1'b0;

    // counts of the map scan, zero wherever no data can be
    for (int sb = 0; sb < SBS; sb++) begin
      entry = '0;
      if ((rstate[sb] inside {SBS_OPEN, SBS_CLOSED, SBS_RELEASING} ||
           (rstate[sb] == SBS_RESERVED && !reserved_sb(sb))) && $urandom_range(3) != 0) begin
        entry.valid_count = VCOUNT_W'($urandom_range(40, 1));
      end
      send_summary(sb, entry, 1'b1);
    end
    @(negedge clk);
    sum_wr_valid = 1'b0;
    sum_wr_count_only = 1'b0;

    // close walk
    @(negedge clk);
    close_start = 1'b1;
    waited = 0;
    while (!close_done && waited < 4 * SBS + 100) begin
      @(posedge clk);
      waited++;
    end
    if (!close_done) fail("mount: close walk did not finish");
    @(negedge clk);
    close_start = 1'b0;
    wait_cycles(2);
    if (close_done) fail("mount: close done held after close start fell");
    if (erases_issued != erases_before) fail("mount: erase before the dump superblock was asked for");
    if (events_seen != events_at_reset) fail("mount: block events logged before the dump superblock");

    // a reserved data superblock is the dump superblock of an earlier mount
    for (int sb = 0; sb < SBS; sb++) begin
      case (rstate[sb])
        SBS_OPEN, SBS_CLOSED, SBS_RELEASING: rstate[sb] = rcount[sb] == 0 ? SBS_FREE : SBS_CLOSED;
        SBS_ERASING, SBS_ERASED: rstate[sb] = SBS_FREE;
        SBS_RESERVED: if (!reserved_sb(sb)) rstate[sb] = rcount[sb] == 0 ? SBS_FREE : SBS_CLOSED;
        default: ;
      endcase
    end

    // hand the result to the traffic model, with a map that holds the counted units
    for (int sb = 0; sb < SBS; sb++) begin
      case (rstate[sb])
        SBS_FREE: mstate[sb] = M_FREE;
        SBS_CLOSED: mstate[sb] = M_CLOSED;
        SBS_RETIRED: mstate[sb] = M_RETIRED;
        default: mstate[sb] = M_RESERVED;
      endcase
      mlast[sb] = mstate[sb];
      mbad[sb] = rbad[sb];
      mreport[sb] = rbad[sb];
      mslc[sb] = rslc[sb];
      merase_count[sb] = recount[sb];
      mclosed_at[sb] = cycle;
      mvalid[sb] = rstate[sb] == SBS_CLOSED ? rcount[sb] : 0;
      for (int u = 0; u < mvalid[sb]; u++) begin
        durable_map[lpa_next] = ppa_entry(sb, u / (UNITS * DIES), (u / UNITS) % DIES, u % UNITS);
        lpa_next++;
      end
    end
    formatting = 1'b0;
    reserve_dump();
    quiesce_and_check("mount");
    for (int sb = 0; sb < SBS; sb++) begin
      if (rstate[sb] == SBS_CLOSED) begin
        read_summary(sb, entry);
        if (entry.slc != rslc[sb] || int'(entry.stream) != rstream[sb]) begin
          fail($sformatf(
               "mount: superblock %0d mode %0b stream %0d, model %0b %0d",
               sb,
               entry.slc,
               entry.stream,
               rslc[sb],
               rstream[sb]
               ));
        end
      end
    end
  endtask

  function automatic logic [63:0] die_mask(int die);
    return 64'(1) << die;
  endfunction

  task automatic directed_retire();
    int target;
    int waited = 0;
    summary_entry_t entry;
    defaults();
    durable_lag = 0;
    queued_lag = 0;
    traffic = 1'b1;

    // emptied during its pass, then retired
    while ((target = closed_victim()) < 0 && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (target < 0) begin
      fail("retire: no closed superblock");
      return;
    end
    fork
      run_pass(target, 1'b1, 6000);
    join_none
    wait_cycles(4);
    wait_empty(target);
    wait_cycles(1500);
    expect_state("emptied in its pass", target, SBS_CLOSED);
    while (victim >= 0) @(posedge clk);
    wait_cycles(100);
    expect_state("retired empty", target, SBS_RETIRED);
    $display("tb_blk: retire: superblock %0d emptied in its pass and retired at cycle %0d", target, cycle);

    // retired with data, then emptied
    waited = 0;
    while ((target = closed_victim()) < 0 && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    run_pass(target, 1'b1, $urandom_range(500, 20));
    wait_cycles(100);
    expect_state("retired with data", target, SBS_RETIRED);
    wait_empty(target);
    wait_cycles(2000);
    read_summary(target, entry);
    poll = 1'b1;
    if (sb_state_e'(entry.state) != SBS_RETIRED || entry.valid_count != 0) begin
      fail($sformatf("retire: superblock %0d emptied after retire shows %s with %0d valid", target,
                     sb_state_e'(entry.state), entry.valid_count));
    end
    $display("tb_blk: retire: superblock %0d retired with data and emptied at cycle %0d", target, cycle);

    // emptied during its pass and kept: released once the pass ends
    waited = 0;
    while ((target = closed_victim()) < 0 && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    fork
      run_pass(target, 1'b0, 6000);
    join_none
    wait_cycles(4);
    wait_empty(target);
    wait_cycles(1500);
    expect_state("kept, in its pass", target, SBS_CLOSED);
    while (victim >= 0) @(posedge clk);
    waited = 0;
    do begin
      wait_cycles(100);
      waited += 100;
      read_summary(target, entry);
    end while (sb_state_e'(entry.state) == SBS_CLOSED && waited < 20000);
    poll = 1'b1;
    if (sb_state_e'(entry.state) == SBS_CLOSED) fail($sformatf("retire: kept superblock %0d never released", target));
    $display("tb_blk: retire: superblock %0d kept and released after its pass at cycle %0d", target, cycle);
    defaults();
  endtask

  // A victim emptied while relocations from it are outstanding takes its release sequence only
  // when the last of them ends. The durable sequence is stopped between the emptying trim and that
  // point, so a release sequence taken at the trim would free the superblock.
  task automatic directed_relocation();
    int target;
    int waited = 0;
    seq_t ended;
    summary_entry_t entry;
    defaults();
    durable_lag = 0;
    queued_lag = 0;
    traffic = 1'b1;
    while ((target = closed_victim()) < 0 && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (target < 0) begin
      fail("relocation: no closed superblock");
      return;
    end
    @(negedge clk);
    victim_valid = 1'b1;
    victim_sb = SB_W'(target);
    @(negedge clk);
    victim_valid = 1'b0;
    wait_cycles(2);
    @(negedge clk);
    victim_relocs = (GC_SLOT_W + 2)'(7);
    wait_empty(target);
    wait_cycles(1500);
    expect_state("emptied with relocations outstanding", target, SBS_CLOSED);
    if (!mdeferred[target]) fail($sformatf("relocation: superblock %0d emptied but not deferred", target));

    // the emptying trims are durable, later records are not
    durable_frozen = 1'b1;
    waited = 0;
    while (seq_next - 1 <= durable_seq + 8 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    victim_relocs = '0;
    ended = cur_seq;
    if (ended <= durable_seq) fail("relocation: the sequence did not move past the durable one");
    wait_cycles(4);
    @(negedge clk);
    victim_done = 1'b1;
    @(negedge clk);
    victim_done = 1'b0;
    wait_cycles(2000);
    read_summary(target, entry);
    poll = 1'b1;
    if (sb_state_e'(entry.state) != SBS_CLOSED || erase_seen[target]) begin
      fail($sformatf("relocation: superblock %0d released at durable %0d, before its release sequence %0d (%s)",
                     target, durable_seq, ended, sb_state_e'(entry.state)));
    end

    // released once the sequence at which the relocations ended is durable
    durable_frozen = 1'b0;
    waited = 0;
    do begin
      wait_cycles(100);
      waited += 100;
      read_summary(target, entry);
    end while (sb_state_e'(entry.state) == SBS_CLOSED && waited < 20000);
    poll = 1'b1;
    if (sb_state_e'(entry.state) == SBS_CLOSED) fail($sformatf("relocation: superblock %0d never released", target));
    $display("tb_blk: relocation: superblock %0d emptied with relocations outstanding, released at sequence %0d",
             target, ended);
    defaults();
  endtask

  task automatic wait_until(string what, int limit, ref bit flag);
    int waited = 0;
    while (!flag && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!flag) fail($sformatf("%s did not happen within %0d cycles", what, limit));
  endtask

  // a whole open superblock trimmed before it closes is released at its close
  task automatic directed_trim_open();
    int target;
    int waited = 0;
    defaults();
    only_stream = 0;
    trim_percent = 0;
    traffic = 1'b1;
    while (!(open_sb[0] >= 0 && mvalid[open_sb[0]] >= 64) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    target = open_sb[0];
    if (target < 0) begin
      fail("trim open: stream 0 never held data");
      return;
    end
    // placements pause while everything in it is trimmed, then fill it with writes that miss
    place_percent = 0;
    miss_stream[0] = 1'b1;
    trim_target = target;
    for (int i = 0; i < inflight.size(); i++) begin
      for (int u = 0; u < inflight[i].live; u++) begin
        if (inflight[i].stream == 0 && tag_of[inflight[i].lpa[u]] == inflight[i].tag[u]) tag_of[inflight[i].lpa[u]] = 0;
      end
    end
    foreach (commit_queue[i]) begin
      if (entry_sb(commit_queue[i].entry) == target && tag_of[commit_queue[i].lpa] == commit_queue[i].tag) begin
        tag_of[commit_queue[i].lpa] = 0;
      end
    end
    waited = 0;
    while (mvalid[target] != 0 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (mstate[target] != M_OPEN) fail($sformatf("trim open: superblock %0d closed before it was trimmed", target));
    place_percent = 60;
    waited = 0;
    while (mstate[target] inside {M_OPEN, M_FULL} && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    if (!mclosed_empty[target]) fail($sformatf("trim open: superblock %0d did not close empty", target));
    $display("tb_blk: trim open: superblock %0d closed empty at cycle %0d", target, mclosed_at[target]);
    defaults();
  endtask

  // the count reaches zero while the last stripes still wait for their commits
  task automatic directed_pending_last();
    int target;
    int waited = 0;
    summary_entry_t entry;
    defaults();
    only_stream = 1;
    trim_percent = 0;
    traffic = 1'b1;
    while (!(open_sb[1] >= 0 && mvalid[open_sb[1]] >= 64) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    target = open_sb[1];
    if (target < 0) begin
      fail("pending last: stream 1 never held data");
      return;
    end

    // fill it with writes that will miss, holding the stripes of its last page
    miss_stream[1] = 1'b1;
    hold_sb = target;
    hold_page = TLC_PAGES - 1;
    inflight_limit = DIES + 4;
    durable_lag = 0;
    queued_lag = 0;
    waited = 0;
    while (!(mstate[target] == M_FULL && commit_queue.size() == 0 && dec_queue.size() == 0 && madds[target] == 0 &&
             records.size() == 0) && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    traffic = 1'b0;
    if (mstate[target] != M_FULL || mpend[target] == 0 || mvalid[target] == 0) begin
      fail($sformatf(
           "pending last: superblock %0d in state %s with %0d valid and %0d pending",
           target,
           mstate[target].name(),
           mvalid[target],
           mpend[target]
           ));
    end

    // the trims that empty it stay short of durable until the end
    wait_cycles(10);
    durable_frozen = 1'b1;
    trim_target = target;
    waited = 0;
    while (mvalid[target] != 0 && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(2000);
    read_summary(target, entry);
    if (erase_seen[target] || entry.valid_count != 0 || sb_state_e'(entry.state) != SBS_CLOSED) begin
      fail($sformatf(
           "pending last: superblock %0d released with %0d commits pending (state %s)",
           target,
           mpend[target],
           sb_state_e'(entry.state)
           ));
    end
    $display("tb_blk: pending last: superblock %0d empty with %0d pending at cycle %0d", target, mpend[target], cycle);

    // the held commits miss, and the release must still wait for the trims to be durable
    for (int i = 0; i < inflight.size(); i++) begin
      if (inflight[i].sb == target) inflight[i].due = cycle + $urandom_range(50);
    end
    hold_sb = -1;
    waited = 0;
    while (mstate[target] == M_FULL && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    if (!mclosed_empty[target]) fail($sformatf("pending last: superblock %0d did not close empty", target));
    wait_cycles(2000);
    read_summary(target, entry);
    if (sb_state_e'(entry.state) != SBS_CLOSED) begin
      fail($sformatf(
           "pending last: superblock %0d released before its emptying trims were durable (state %s)",
           target,
           sb_state_e'(entry.state)
           ));
    end
    durable_frozen = 1'b0;
    defaults();
  endtask

  // The dump starts while a superblock is erased die by die: in the cycle of a grant for a data
  // superblock, which must then be dropped, and while a log superblock's admission waits. The
  // erases already handed over return, and the superblock stays erasing or reserved for good.
  task automatic directed_dump(bit reserved);
    int target = -1;
    int waited = 0;
    summary_entry_t entry;
    sb_state_e state;
    defaults();
    gnt_max = 200;
    log_erase_percent = reserved ? 10000 : 5;
    traffic = 1'b1;
    while (target < 0 && waited < 400000) begin
      @(negedge clk);
      waited++;
      if (adm_req_valid && (reserved ? !adm_gnt : adm_gnt)) begin
        for (int sb = 0; sb < SBS; sb++) begin
          bit partial = merase_issued[sb] != '0 && merase_issued[sb] != merase_good[sb];
          if (partial && (mstate[sb] == M_RESERVED) == reserved) target = sb;
        end
      end
    end
    if (target < 0) begin
      fail($sformatf("dump: no %s superblock caught between two die erases", reserved ? "log" : "data"));
      return;
    end
    dump_active = 1'b1;
    dump_erases = 0;
    dump_erases_allowed = grants_open;
    $display("tb_blk: dump: started at cycle %0d with superblock %0d erased on dies %h of %h", cycle, target,
             merase_issued[target], merase_good[target]);

    // traffic goes on, so released superblocks reach the free pool and log erases are asked for
    wait_cycles(2 * erase_max + 4000);
    traffic = 1'b0;
    waited = 0;
    while (status_queue.size() != 0 && waited < 10000) begin
      @(posedge clk);
      waited++;
    end
    if (status_queue.size() != 0) fail("dump: erase statuses still owed");
    if (merase_issued[target] == merase_good[target]) begin
      fail($sformatf("dump: superblock %0d erased on every die %h", target, merase_good[target]));
    end
    read_summary(target, entry);
    state = sb_state_e'(entry.state);
    if (state != (reserved ? SBS_RESERVED : SBS_ERASING)) begin
      fail($sformatf("dump: superblock %0d left %s", target, state.name()));
    end
    $display("tb_blk: dump: %0d erases handed over in the dump, superblock %0d left %s, erased on dies %h", dump_erases,
             target, state.name(), merase_done[target]);

    // a dump ends in reset
    reset_dut($urandom_range(4, 1));
    wait_format();
    defaults();
  endtask

  initial begin
    model_reset();
    seq_next = 1;
    defaults();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    reset_dut(2);
    wait_format();

    // mixed traffic
    dump_stripes_left = 20;
    run_random(60000);
    quiesce_and_check("random");

    directed_trim_open();
    quiesce_and_check("trim open");

    directed_pending_last();
    quiesce_and_check("pending last");

    directed_retire();
    quiesce_and_check("retire");

    directed_relocation();
    quiesce_and_check("relocation");

    // passes in random traffic, one of them may retire its victim
    defaults();
    retires_left = 1;
    run_random(40000);
    quiesce_and_check("passes");

    // program and erase failures
    defaults();
    prog_fail_permille = 20;
    erase_fail_permille = 120;
    run_random(40000);
    quiesce_and_check("failures");

    // reset in mid-traffic, then mount from a random summary and replay
    defaults();
    traffic = 1'b1;
    wait_cycles($urandom_range(15000, 3000));
    directed_mount();
    defaults();
    run_random(30000);
    quiesce_and_check("after mount");

    // dumps in mid-erase
    directed_dump(1'b0);
    directed_dump(1'b1);

    // reset in mid-traffic, then format again
    defaults();
    traffic = 1'b1;
    wait_cycles($urandom_range(15000, 3000));
    reset_dut($urandom_range(4, 1));
    wait_format();

    // cold data written once fills most superblocks, so the few left are reused as soon as they free
    defaults();
    only_stream = 0;
    trim_percent = 0;
    cold_fill = 1'b1;
    cold_next = 0;
    traffic = 1'b1;
    while (cold_next < COLD_LPAS - 4 * UNITS) @(posedge clk);
    defaults();
    lpa_base = COLD_LPAS;
    lpa_span = 1000;
    trim_percent = 30;
    erase_min = 3000;
    erase_max = 6000;
    host_reserve = 11'd6;
    dump_stripes_left = 20;
    min_free = 1 << 20;
    quick_reuse = 0;
    traffic = 1'b1;
    wait_cycles(80000);
    quiesce_and_check("reuse after reset");
    $display("tb_blk: reuse: %0d free at least, %0d erases of the only free superblock", min_free, quick_reuse);
    if (quick_reuse == 0) fail("reuse: no superblock was erased right after its release");
    finish();
  end

endmodule
