module tb_jrnl;
  import ppl_pkg::*;

  // geometry of the test configuration
  localparam ppl_cfg_t CFG = PPL_CFG_TEST;
  localparam int DIES = CFG.channels * CFG.dies_per_channel;
  localparam int PAIRS = DIES / 2;
  localparam int LOG_SBS = CFG.log_sb_count;
  localparam int LOG_FIRST = CFG.log_sb_first;
  localparam int SLC_PAGES = CFG.slc_pages;
  localparam int SEG_ENTRIES = CFG.segment_entries;
  localparam int SEGMENTS = (CFG.lpas + SEG_ENTRIES - 1) / SEG_ENTRIES;
  localparam int SEG_BYTES = SEG_ENTRIES * 4;
  localparam int BODY_END = 65472;
  localparam int FULL_CAP = 4092;
  localparam int SEG_CAP = (BODY_END - SEG_BYTES) / 16;
  localparam int REWRITE_LIMIT = CFG.rewrite_limit;
  localparam int LATENCY = 120;
  localparam int CREDITS = 64;
  localparam int POSITIONS = LOG_SBS * SLC_PAGES * DIES;
  localparam int WATCHDOG = 3_000_000;
  localparam int IDLE_CLOSE = 3000;
  localparam int DUMP_SB = 21;
  localparam int STAGE_WORDS = ppl_jrnl_pkg::STAGE_WORDS;
  localparam int STAGE_ADDR_W = ppl_jrnl_pkg::STAGE_ADDR_W;
  localparam int STAGE_CYCLES = 6000;

  localparam logic [39:0] MAP_BASE = 40'h01_0000_0000;
  localparam logic [39:0] LOG_BASE = 40'h02_0000_0000;
  localparam logic [39:0] PAD_BASE = 40'h03_0000_0000;
  localparam logic [39:0] LOG_END = LOG_BASE + 40'(17 * 65536);
  localparam logic [39:0] MAP_END = MAP_BASE + 40'(((CFG.lpas * 4 + 31) / 32) * 32);

  typedef struct packed {
    logic [SB_W-1:0]   sb;
    logic [PAGE_W-1:0] page;
    logic [DIE_W-1:0]  die;
  } pos_t;

  typedef logic [MAX_DIES-1:0] mask_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("FAIL tb_jrnl: %s (cycle %0d)", message, cycle);
    end
  endfunction

  // reference crc, bit by bit
  function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] data);
    crc = crc ^ 32'(data);
    for (int b = 0; b < 8; b++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
    end
    return crc;
  endfunction

  // device under test
  logic [31:0] snap_interval;
  logic [23:0] log_reserve;
  logic resume_valid = 1'b0;
  logic resume_format = 1'b0;
  logic [31:0] resume_page_no = '0;
  logic [63:0] resume_seq = '0;
  logic [31:0] resume_mount = '0;
  pos_t resume_position = '0;
  logic [31:0] resume_start_page_no = '0;
  logic [63:0] resume_start_seq = '0;
  pos_t resume_start_position = '0;
  logic [63:0] resume_anchor_no = '0;
  logic [DIE_W-2:0] resume_anchor_pair = '0;
  logic [PAGE_W-1:0] resume_anchor_page = '0;
  logic track_valid = 1'b0;
  logic track_first = 1'b0;
  logic [31:0] track_page_no = '0;
  logic [63:0] track_first_seq = '0;
  pos_t track_position = '0;
  logic track_has_segment = 1'b0;
  logic [SEG_W-1:0] track_segment = '0;
  logic track_summary = 1'b0;
  mask_t resume_anchor_bad = '0;
  mask_t [LOG_SBS-1:0] resume_log_bad = '0;
  mask_t [LOG_SBS-1:0] resume_lap_bad = '0;
  logic running;
  logic delta_valid = 1'b0;
  delta_t delta = '0;
  logic delta_credit;
  logic bevt_valid = 1'b0;
  logic bevt_ready;
  blk_evt_t bevt = '0;
  axi_req_t dram_req;
  axi_rsp_t dram_rsp;
  logic fop_req_valid;
  logic fop_req_ready = 1'b0;
  logic [63:0] fop_req_data;
  logic fop_req_last;
  logic [2:0] fop_req_cls;
  logic fop_sts_valid = 1'b0;
  logic [63:0] fop_sts_data = '0;
  logic lock_req_valid;
  logic [SEG_W-1:0] lock_req_seg;
  logic lock_granted = 1'b0;
  logic snap_stop = 1'b0;
  logic lock_release;
  logic snap_dur_rd_valid;
  slot_t snap_dur_rd_slot;
  entry_t snap_dur_rd_data = '0;
  logic sum_rd_valid;
  logic sum_rd_ready = 1'b0;
  logic [SB_W-1:0] sum_rd_sb;
  logic sum_rd_rsp_valid = 1'b0;
  summary_entry_t sum_rd_rsp = '0;
  logic log_erase_valid;
  logic log_erase_ready = 1'b0;
  logic [SB_W-1:0] log_erase_sb;
  mask_t log_erase_dies;
  logic log_erase_done = 1'b0;
  mask_t log_erase_failed = '0;
  logic [63:0] durable_seq;
  logic durable_valid;
  logic [63:0] cur_seq;
  logic [31:0] next_page_no;
  logic [31:0] mount_no;
  logic hold_log;
  logic hold_relocation;
  logic [23:0] log_free;
  logic fatal;
  logic dump_active = 1'b0;
  logic flush_req = 1'b0;
  logic flush_done;
  logic summary_req = 1'b0;
  logic summary_done;
  logic commit_req = 1'b0;
  logic commit_summary = 1'b0;
  logic [7:0] commit_reason = '0;
  logic commit_done;
  logic nrg_rec_valid;
  logic nrg_page_valid;
  logic [12:0] nrg_page_records;
  logic evt_page_ok;
  logic evt_rewrite;
  logic evt_snapshot;
  logic stage_en = 1'b0;
  logic stage_write = 1'b0;
  logic stage_bank = 1'b0;
  logic [STAGE_ADDR_W-1:0] stage_addr = '0;
  logic [255:0] stage_wr_data = '0;
  logic stage_rd_en = 1'b0;
  logic stage_rd_bank = 1'b0;
  logic [STAGE_ADDR_W-1:0] stage_rd_addr = '0;
  logic [255:0] stage_rd_data;

  ppl_jrnl #(
      .Cfg(CFG),
      .IDLE_CLOSE(IDLE_CLOSE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .snap_interval(snap_interval),
      .log_reserve(log_reserve),
      .map_base(MAP_BASE),
      .log_base(LOG_BASE[39:12]),
      .pad_addr(PAD_BASE[39:12]),
      .resume_valid(resume_valid),
      .resume_format(resume_format),
      .resume_page_no(resume_page_no),
      .resume_seq(resume_seq),
      .resume_mount(resume_mount),
      .resume_position(resume_position),
      .resume_start_page_no(resume_start_page_no),
      .resume_start_seq(resume_start_seq),
      .resume_start_position(resume_start_position),
      .resume_anchor_no(resume_anchor_no),
      .resume_anchor_pair(resume_anchor_pair),
      .resume_anchor_page(resume_anchor_page),
      .track_valid(track_valid),
      .track_first(track_first),
      .track_page_no(track_page_no),
      .track_first_seq(track_first_seq),
      .track_position(track_position),
      .track_has_segment(track_has_segment),
      .track_segment(track_segment),
      .track_summary(track_summary),
      .resume_anchor_bad(resume_anchor_bad),
      .resume_log_bad(resume_log_bad),
      .resume_lap_bad(resume_lap_bad),
      .running(running),
      .stage_en(stage_en),
      .stage_write(stage_write),
      .stage_bank(stage_bank),
      .stage_addr(stage_addr),
      .stage_wr_data(stage_wr_data),
      .stage_rd_en(stage_rd_en),
      .stage_rd_bank(stage_rd_bank),
      .stage_rd_addr(stage_rd_addr),
      .stage_rd_data(stage_rd_data),
      .delta_valid(delta_valid),
      .delta(delta),
      .delta_credit(delta_credit),
      .bevt_valid(bevt_valid),
      .bevt_ready(bevt_ready),
      .bevt(bevt),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp),
      .fop_req_valid(fop_req_valid),
      .fop_req_ready(fop_req_ready),
      .fop_req_data(fop_req_data),
      .fop_req_last(fop_req_last),
      .fop_req_cls(fop_req_cls),
      .fop_sts_valid(fop_sts_valid),
      .fop_sts_data(fop_sts_data),
      .fop_sts_last(fop_sts_valid),
      .lock_req_valid(lock_req_valid),
      .lock_req_seg(lock_req_seg),
      .lock_granted(lock_granted),
      .snap_stop(snap_stop),
      .lock_release(lock_release),
      .snap_dur_rd_valid(snap_dur_rd_valid),
      .snap_dur_rd_slot(snap_dur_rd_slot),
      .snap_dur_rd_data(snap_dur_rd_data),
      .sum_rd_valid(sum_rd_valid),
      .sum_rd_ready(sum_rd_ready),
      .sum_rd_sb(sum_rd_sb),
      .sum_rd_rsp_valid(sum_rd_rsp_valid),
      .sum_rd_rsp(sum_rd_rsp),
      .log_erase_valid(log_erase_valid),
      .log_erase_ready(log_erase_ready),
      .log_erase_sb(log_erase_sb),
      .log_erase_dies(log_erase_dies),
      .log_erase_done(log_erase_done),
      .log_erase_failed(log_erase_failed),
      .dump_sb(SB_W'(DUMP_SB)),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .cur_seq(cur_seq),
      .next_page_no(next_page_no),
      .mount_no(mount_no),
      .hold_log(hold_log),
      .hold_relocation(hold_relocation),
      .log_free(log_free),
      .fatal(fatal),
      .dump_active(dump_active),
      .flush_req(flush_req),
      .flush_done(flush_done),
      .summary_req(summary_req),
      .summary_done(summary_done),
      .commit_req(commit_req),
      .commit_summary(commit_summary),
      .commit_reason(commit_reason),
      .commit_done(commit_done),
      .nrg_rec_valid(nrg_rec_valid),
      .nrg_page_valid(nrg_page_valid),
      .nrg_page_records(nrg_page_records),
      .evt_page_ok(evt_page_ok),
      .evt_rewrite(evt_rewrite),
      .evt_snapshot(evt_snapshot)
  );

  // test state
  int unsigned mount = 0;
  logic [63:0] seq_base = 0;
  logic traffic_on = 1'b0;
  logic limit_mode = 1'b0;
  int unsigned fail_percent = 2;
  int unsigned anchor_fail_percent = 5;
  int unsigned erase_fail_percent = 10;
  bit erase_blocked = 0;
  bit space_mode = 0;
  bit no_failures = 0;
  bit slow_all = 0;
  int max_log_inflight = 0;
  int min_good_channels = CFG.channels;
  int unsigned held_budget = 0;
  int unsigned held_first = 0;
  int unsigned relocation_free_cycles = 0;
  int unsigned delta_percent = 60;
  int unsigned bevt_percent = 4;
  int unsigned ready_percent = 85;

  // flash state that survives every reset
  bit programmed[int];
  mask_t log_bad[LOG_SBS];
  int unsigned log_bad_cycle[LOG_SBS][MAX_DIES];
  int unsigned last_bad_cycle = 0;
  // bad dies of each log superblock when its last erase completed, and the first anchor captured after it
  mask_t erased_masks[LOG_SBS];
  logic [63:0] erased_floor[LOG_SBS];
  bit erased_valid[LOG_SBS];
  mask_t bad0;

  function automatic int flash_key(int sb, int page, int die);
    return (sb * 4096 + page) * 64 + die;
  endfunction

  function automatic bit log_die_bad(pos_t p);
    return log_bad[int'(p.sb)-LOG_FIRST][p.die];
  endfunction

  // a die reported bad by a block event may still be used by a page picked in the same cycles
  function automatic bit log_die_recently_bad(pos_t p);
    return log_die_bad(p) && (cycle - log_bad_cycle[int'(p.sb)-LOG_FIRST][p.die] < 4);
  endfunction

  function automatic void mark_log_bad(int sb, int die, bit from_event);
    if (!log_bad[sb-LOG_FIRST][die]) begin
      log_bad[sb-LOG_FIRST][die] = 1'b1;
      log_bad_cycle[sb-LOG_FIRST][die] = from_event ? cycle : 0;
      last_bad_cycle = cycle;
    end
  endfunction

  function automatic pos_t pos_step(pos_t p);
    pos_t n;
    n = p;
    if (int'(p.die) + 1 < DIES) begin
      n.die = p.die + 1'b1;
    end else if (int'(p.page) + 1 < SLC_PAGES) begin
      n.die  = '0;
      n.page = p.page + 1'b1;
    end else begin
      n.die  = '0;
      n.page = '0;
      n.sb   = (int'(p.sb) + 1 < LOG_FIRST + LOG_SBS) ? p.sb + 1'b1 : SB_W'(LOG_FIRST);
    end
    return n;
  endfunction

  function automatic int pos_key(pos_t p);
    return flash_key(int'(p.sb), int'(p.page), int'(p.die));
  endfunction

  // DRAM slave
  logic [255:0] mem[longint];

  function automatic logic [255:0] mem_beat(logic [39:0] addr);
    longint key;
    key = longint'(addr >> 5);
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  function automatic logic [7:0] mem_byte(logic [39:0] addr);
    logic [255:0] beat;
    beat = mem_beat(addr);
    return beat[8*addr[4:0]+:8];
  endfunction

  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
  } burst_t;

  typedef struct {
    int unsigned due;
    logic [255:0] data;
    logic last;
    bit error;
  } rbeat_t;

  burst_t aw_q[$];
  logic [255:0] w_data_q[$];
  logic w_last_q[$];
  int unsigned b_due_q[$];
  bit b_error_q[$];
  bit write_error_armed = 0;
  int unsigned write_errors = 0;
  rbeat_t r_q[$];
  bit read_error_armed = 0;
  int read_error_beat = 0;
  int unsigned read_errors = 0;
  bit read_error_pending = 0;

  // a snapshot stopped before its grant hands the lock back with no read and no slot lookup
  int unsigned snap_reads = 0;
  int unsigned snap_lookups = 0;
  int unsigned reads_at_grant;
  int unsigned lookups_at_grant;
  bit stopped_at_grant;
  int unsigned withdrawals = 0;
  int unsigned lock_requests = 0;
  int unsigned w_beat = 0;
  bit inflight_buffer[int];
  int unsigned anchor_inflight = 0;

  function automatic void check_burst(string kind, axi_ax_t ax, logic [39:0] low,
                                      logic [39:0] high);
    if (ax.burst != AXI_BURST_INCR || ax.size != AXI_SIZE_32B)
      fail($sformatf("%s burst type or size", kind));
    if (ax.addr[4:0] != 0) fail($sformatf("%s burst not beat aligned", kind));
    if (ax.len > 15) fail($sformatf("%s burst longer than 16 beats", kind));
    if ((ax.addr[11:0] + (ax.len + 1) * 32) > 4096) fail($sformatf("%s burst crosses 4 KiB", kind));
    if (ax.addr < low || ax.addr + (ax.len + 1) * 32 > high) begin
      fail($sformatf("%s burst at %h outside its region", kind, ax.addr));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dram_rsp <= '0;
      aw_q.delete();
      w_data_q.delete();
      w_last_q.delete();
      b_due_q.delete();
      b_error_q.delete();
      r_q.delete();
      w_beat = 0;
    end else begin
      // write address and data
      if (dram_req.aw_valid && dram_rsp.aw_ready) begin
        burst_t burst;
        check_burst("write", dram_req.aw, LOG_BASE, LOG_END);
        burst.addr  = dram_req.aw.addr;
        burst.beats = dram_req.aw.len + 1;
        aw_q.push_back(burst);
      end
      if (dram_req.w_valid && dram_rsp.w_ready) begin
        if (dram_req.w.strb != '1) fail("write strobes not all ones");
        w_data_q.push_back(dram_req.w.data);
        w_last_q.push_back(dram_req.w.last);
      end
      while (aw_q.size() != 0 && w_data_q.size() != 0) begin
        logic [39:0] addr;
        int buffer;
        bit busy;
        addr   = aw_q[0].addr + 40'(w_beat * 32);
        buffer = int'((addr - LOG_BASE) >> 16);
        busy   = inflight_buffer.exists(buffer) ? inflight_buffer[buffer] : 1'b0;
        if (busy || (buffer == 16 && anchor_inflight != 0)) begin
          fail($sformatf("page buffer %0d written while its program is at a sequencer", buffer));
        end
        mem[longint'(addr>>5)] = w_data_q.pop_front();
        w_beat++;
        if (w_last_q.pop_front() != (w_beat == aw_q[0].beats)) fail("wlast out of place");
        if (w_beat == aw_q[0].beats) begin
          void'(aw_q.pop_front());
          w_beat = 0;
          b_due_q.push_back(cycle + LATENCY);
          b_error_q.push_back(write_error_armed);
          if (write_error_armed) write_errors++;
          write_error_armed = 0;
        end
      end
      // write responses, in order
      if (dram_rsp.b_valid && dram_req.b_ready) begin
        void'(b_due_q.pop_front());
        void'(b_error_q.pop_front());
      end
      if (!(dram_rsp.b_valid && !dram_req.b_ready)) begin
        dram_rsp.b_valid <= b_due_q.size() != 0 && b_due_q[0] <= cycle && $urandom_range(99) < 80;
        dram_rsp.b <= '0;
        if (b_error_q.size() != 0 && b_error_q[0]) dram_rsp.b.resp <= 2'b10;
      end
      // reads, sampled when the address is taken
      if (dram_req.ar_valid && dram_rsp.ar_ready) begin
        check_burst("read", dram_req.ar, MAP_BASE, MAP_END);
        if (read_error_armed) read_error_beat = $urandom_range(int'(dram_req.ar.len));
        for (int b = 0; b <= int'(dram_req.ar.len); b++) begin
          rbeat_t beat;
          beat.due   = cycle + LATENCY;
          beat.data  = mem_beat(dram_req.ar.addr + 40'(b * 32));
          beat.last  = b == int'(dram_req.ar.len);
          beat.error = read_error_armed && b == read_error_beat;
          r_q.push_back(beat);
        end
      end
      if (dram_req.ar_valid && dram_rsp.ar_ready) snap_reads++;
      if (dram_req.ar_valid && dram_rsp.ar_ready && read_error_armed) begin
        read_error_armed = 0;
        read_errors++;
        read_error_pending = 1;
      end
      if (dram_rsp.r_valid && dram_req.r_ready) begin
        void'(r_q.pop_front());
      end
      if (!(dram_rsp.r_valid && !dram_req.r_ready)) begin
        dram_rsp.r_valid <= 1'b0;
        if (r_q.size() != 0 && r_q[0].due <= cycle && $urandom_range(99) < 85) begin
          dram_rsp.r_valid <= 1'b1;
          dram_rsp.r.data <= r_q[0].data;
          dram_rsp.r.last <= r_q[0].last;
          dram_rsp.r.resp <= r_q[0].error ? 2'b10 : AXI_RESP_OKAY;
          dram_rsp.r.id <= '0;
        end
      end
      dram_rsp.aw_ready <= $urandom_range(99) < ready_percent;
      dram_rsp.w_ready  <= $urandom_range(99) < ready_percent;
      dram_rsp.ar_ready <= $urandom_range(99) < ready_percent;
    end
  end

  // map, write buffer and lock
  entry_t map_entry[CFG.lpas];
  entry_t durable[CFG.slots];
  int slot_lpa[CFG.slots];
  int unsigned credits = CREDITS;

  typedef enum {
    LOCK_FREE,
    LOCK_WAIT,
    LOCK_HELD
  } lock_e;

  typedef struct {
    int seg;
    entry_t content[SEG_ENTRIES];
    longint unsigned taken_before;
    longint unsigned at_release;
    bit released;
    bit errored;
  } snap_expect_t;

  lock_e lock_state = LOCK_FREE;
  int lock_seg = -1;
  int unsigned lock_delay = 0;

  snap_expect_t snap_expect[$];
  snap_expect_t snap_current;

  // records handed to the journal, in arrival order per source
  typedef struct {
    logic [127:0] bits;
    int unsigned  cycle;
  } rec_expect_t;

  rec_expect_t delta_expect[$];
  rec_expect_t bevt_expect[$];
  longint unsigned delivered = 0;
  blk_evt_t inject_q[$];

  function automatic void map_write(int lpa, entry_t value);
    logic [ 39:0] addr;
    logic [255:0] beat;
    map_entry[lpa] = value;
    addr = MAP_BASE + 40'(lpa * 4);
    beat = mem_beat(addr);
    beat[32*addr[4:2]+:32] = value;
    mem[longint'(addr>>5)] = beat;
  endfunction

  function automatic entry_t random_ppa();
    ppa_t ppa;
    ppa.sb   = SB_W'($urandom_range(CFG.superblocks - 1, LOG_FIRST + LOG_SBS));
    ppa.page = PAGE_W'($urandom_range(CFG.tlc_pages - 1));
    ppa.die  = DIE_W'($urandom_range(DIES - 1));
    ppa.unit = UNIT_W'($urandom_range(15));
    return entry_from_ppa(ppa);
  endfunction

  function automatic bit lpa_locked(int lpa);
    return (lock_state != LOCK_FREE) && (lpa / SEG_ENTRIES == lock_seg);
  endfunction

  function automatic logic [127:0] delta_bits(delta_t value);
    rec_delta_t rec;
    rec = '0;
    rec.rtype = REC_MAP_DELTA;
    rec.reason = 8'(value.reason);
    rec.lpa = 32'(value.lpa);
    rec.old_entry = value.old_entry;
    rec.new_entry = value.new_entry;
    return rec;
  endfunction

  function automatic logic [127:0] bevt_bits(blk_evt_t value);
    rec_block_t rec;
    rec = '0;
    rec.rtype = value.rtype;
    rec.sb = 16'(value.sb);
    if (value.rtype == REC_DIE_BAD) rec.die = 8'(value.die);
    if (value.rtype == REC_SB_OPEN) begin
      rec.stream = 8'(value.stream);
      rec.mode   = 8'(value.slc);
    end
    if (value.rtype == REC_SB_ERASED) rec.count = 32'(value.count);
    return rec;
  endfunction

  function automatic blk_evt_t random_bevt();
    blk_evt_t value;
    int kind;
    value.sb = SB_W'($urandom_range(CFG.superblocks - 1, LOG_FIRST + LOG_SBS));
    value.die = DIE_W'($urandom);
    value.stream = STREAM_W'($urandom);
    value.slc = 1'($urandom);
    value.count = ECOUNT_W'($urandom);
    kind = $urandom_range(3);
    case (kind)
      0: value.rtype = REC_SB_OPEN;
      1: value.rtype = REC_SB_ERASED;
      2: value.rtype = REC_DIE_BAD;
      default: value.rtype = REC_DUMP_RESERVED;
    endcase
    return value;
  endfunction

  function automatic void reset_sources();
    credits = CREDITS;
    lock_state = LOCK_FREE;
    lock_seg = -1;
    snap_expect.delete();
    delta_expect.delete();
    bevt_expect.delete();
    inject_q.delete();
    delivered = 0;
  endfunction

  logic [SEG_W-1:0] dur_slot_q;
  logic dur_valid_q;
  int unsigned delta_roll;
  int unsigned trickle_roll;
  int unsigned bevt_roll;
  bit held_back;

  always @(posedge clk) begin
    if (!rst_n) begin
      delta_valid  <= 1'b0;
      bevt_valid   <= 1'b0;
      lock_granted <= 1'b0;
      dur_valid_q  <= 1'b0;
    end else begin
      // credits and deltas
      if (delta_credit) credits++;
      delta_valid <= 1'b0;
      // with the log short, only the records of work admitted before the hold still come
      // with the log short the records still to come trickle in, slower than the page timer
      delta_roll = $urandom_range(99);
      trickle_roll = $urandom_range(IDLE_CLOSE * 3 / 2);
      held_back = space_mode && hold_log && (held_budget == 0 || trickle_roll != 0);
      if (traffic_on && running && credits != 0 && delta_roll < delta_percent && !held_back) begin
        int lpa;
        entry_t current;
        delta_t value;
        lpa = $urandom_range(CFG.lpas - 1);
        if (!lpa_locked(lpa)) begin
          current   = map_entry[lpa];
          value.lpa = lpa_t'(lpa);
          if (entry_is_tag(current)) begin
            value.old_entry = durable[entry_slot(current)];
            slot_lpa[entry_slot(current)] = -1;
            value.reason = ($urandom_range(9) < 7) ? 3'(DR_COMMIT) : 3'(DR_TRIM);
          end else begin
            value.old_entry = current;
            value.reason = 3'($urandom_range(3));
          end
          value.new_entry = (value.reason == 3'(DR_TRIM)) ? ENTRY_UNMAPPED : random_ppa();
          map_write(lpa, value.new_entry);
          delta_valid <= 1'b1;
          delta <= value;
          credits--;
          delta_expect.push_back('{bits: delta_bits(value), cycle: cycle + 1});
          delivered++;
          if (space_mode && hold_log) held_budget--;
        end
      end
      // a write installs a tag now and then, outside the locked segment
      if (traffic_on && running && $urandom_range(99) < 10) begin
        int lpa;
        int slot;
        lpa  = $urandom_range(CFG.lpas - 1);
        slot = $urandom_range(CFG.slots - 1);
        if (!lpa_locked(lpa) && slot_lpa[slot] < 0 && !entry_is_tag(map_entry[lpa])) begin
          durable[slot]  = map_entry[lpa];
          slot_lpa[slot] = lpa;
          map_write(lpa, entry_from_tag(slot_t'(slot)));
        end
      end
      // block events, held until taken
      if (bevt_valid && bevt_ready) begin
        bevt_expect.push_back('{bits: bevt_bits(bevt), cycle: cycle});
        delivered++;
        if (bevt.rtype == REC_DIE_BAD && int'(bevt.sb) >= LOG_FIRST && int'(bevt.sb) < LOG_FIRST + LOG_SBS) begin
          mark_log_bad(int'(bevt.sb), int'(bevt.die), 1'b1);
        end
      end
      if (!bevt_valid || bevt_ready) begin
        bevt_valid <= 1'b0;
        bevt_roll = $urandom_range(99);
        if (running && inject_q.size() != 0) begin
          bevt_valid <= 1'b1;
          bevt <= inject_q.pop_front();
        end else if (traffic_on && running && !space_mode && $urandom_range(25_000) == 0) begin
          // a die of a log superblock goes bad through an erase elsewhere, as the block manager logs it
          blk_evt_t value;
          int sb;
          sb = $urandom_range(LOG_SBS - 1);
          value = random_bevt();
          value.rtype = REC_DIE_BAD;
          value.sb = SB_W'(LOG_FIRST + sb);
          value.die = DIE_W'($urandom_range(DIES - 1));
          if ($countones(log_bad[sb]) < 2) begin
            bevt_valid <= 1'b1;
            bevt <= value;
          end
        end else if (traffic_on && running && bevt_roll < bevt_percent && !(space_mode && hold_log)) begin
          bevt_valid <= 1'b1;
          bevt <= random_bevt();
        end
      end
      // segment lock
      case (lock_state)
        LOCK_FREE: begin
          if (lock_release) fail("lock released while not held");
          if (lock_req_valid) begin
            if (int'(lock_req_seg) >= SEGMENTS) fail("lock of a segment past the last");
            lock_state = LOCK_WAIT;
            lock_seg = int'(lock_req_seg);
            lock_delay = $urandom_range(30);
            snap_current.seg = lock_seg;
            snap_current.taken_before = delivered;
            snap_current.released = 0;
            snap_current.errored = 0;
            lock_requests++;
          end
        end
        LOCK_WAIT: begin
          if (lock_release) fail("lock released before it was granted");
          if (lock_delay == 0) begin
            for (int e = 0; e < SEG_ENTRIES; e++) begin
              int lpa;
              entry_t value;
              lpa   = lock_seg * SEG_ENTRIES + e;
              value = (lpa < CFG.lpas) ? map_entry[lpa] : ENTRY_UNMAPPED;
              if (entry_is_tag(value)) value = durable[entry_slot(value)];
              snap_current.content[e] = value;
            end
            lock_state = LOCK_HELD;
            lock_granted <= 1'b1;
            reads_at_grant = snap_reads;
            lookups_at_grant = snap_lookups;
            stopped_at_grant = snap_stop;
          end else begin
            lock_delay--;
          end
        end
        default: begin
          if (lock_req_valid && !lock_granted) fail("lock requested while held");
          if (lock_release) begin
            lock_state = LOCK_FREE;
            lock_granted <= 1'b0;
            snap_current.at_release = delivered;
            snap_current.released = 1;
            snap_current.errored = read_error_pending;
            read_error_pending = 0;
            if (stopped_at_grant) begin
              if (snap_reads != reads_at_grant || snap_lookups != lookups_at_grant) begin
                fail($sformatf("a stopped snapshot made %0d reads and %0d slot lookups in its lock",
                               snap_reads - reads_at_grant, snap_lookups - lookups_at_grant));
              end
              withdrawals++;
            end else begin
              snap_expect.push_back(snap_current);
            end
            lock_seg = -1;
          end
        end
      endcase
      // durable values, two cycles after the request
      if (snap_dur_rd_valid && lock_state != LOCK_HELD) fail("slot lookup outside the lock");
      if (snap_dur_rd_valid) snap_lookups++;
      dur_valid_q <= snap_dur_rd_valid;
      dur_slot_q  <= SEG_W'(snap_dur_rd_slot);
      if (dur_valid_q) begin
        snap_dur_rd_data <= durable[dur_slot_q];
      end else begin
        snap_dur_rd_data <= entry_t'($urandom);
      end
    end
  end

  // block manager: summary and erases
  summary_entry_t summary_table[CFG.superblocks];
  int unsigned sum_due_q[$];
  logic [SB_W-1:0] sum_sb_q[$];

  typedef struct {
    int sb;
    mask_t dies;
    mask_t failed;
    int unsigned due;
  } erase_t;

  erase_t erase_q[$];

  // newest anchor made durable on both mirrors
  bit anchor_durable = 0;
  logic [63:0] anchor_durable_no = 0;
  logic [31:0] anchor_durable_start = 0;
  pos_t anchor_durable_pos;
  int anchor_durable_pair = -1;
  int anchor_durable_page = 0;

  typedef struct {
    bit ok;
    int unsigned page_no;
    int unsigned mount;
    logic [63:0] first_seq;
    logic [7:0] ptype;
  } slot_content_t;

  slot_content_t content[int];

  // each mount numbers its pages on from the durable end of the one before, so a page that a mount
  // wrote at or after its own end stays out of the log even once a later mount reaches that number
  int unsigned mount_end[int unsigned];

  function automatic bit content_ok(int key);
    return content.exists(key) && content[key].ok;
  endfunction

  function automatic bit content_left_behind(int key);
    return content[key].mount < mount && mount_end.exists(content[key].mount) &&
        content[key].page_no >= mount_end[content[key].mount];
  endfunction

  function automatic bit is_programmed(int key);
    return programmed.exists(key) && programmed[key];
  endfunction

  function automatic void check_log_erase(int sb);
    if (!anchor_durable) begin
      fail($sformatf("log superblock %0d erased before any anchor is durable", sb));
      return;
    end
    for (int p = 0; p < SLC_PAGES; p++) begin
      for (int d = 0; d < DIES; d++) begin
        int key;
        key = flash_key(sb, p, d);
        if (content_ok(key)) begin
          if (content[key].page_no >= anchor_durable_start && !content_left_behind(key)) begin
            fail($sformatf(
                 "log superblock %0d erased while page %0d in it is at or after the replay start %0d",
                 sb,
                 content[key].page_no,
                 anchor_durable_start
                 ));
          end
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_rd_ready <= 1'b0;
      sum_rd_rsp_valid <= 1'b0;
      log_erase_ready <= 1'b0;
      log_erase_done <= 1'b0;
      sum_due_q.delete();
      sum_sb_q.delete();
      erase_q.delete();
    end else begin
      if (sum_rd_valid && sum_rd_ready) begin
        int unsigned due;
        due = cycle + $urandom_range(5, 1);
        if (sum_due_q.size() != 0 && sum_due_q[$] >= due) due = sum_due_q[$] + 1;
        sum_due_q.push_back(due);
        sum_sb_q.push_back(sum_rd_sb);
      end
      sum_rd_ready <= $urandom_range(99) < 70;
      sum_rd_rsp_valid <= 1'b0;
      if (sum_due_q.size() != 0 && sum_due_q[0] <= cycle) begin
        void'(sum_due_q.pop_front());
        sum_rd_rsp_valid <= 1'b1;
        sum_rd_rsp <= summary_table[sum_sb_q.pop_front()];
      end
      // erases
      log_erase_done <= 1'b0;
      if (log_erase_valid && log_erase_ready) begin
        erase_t op;
        op.sb = int'(log_erase_sb);
        op.dies = log_erase_dies;
        op.failed = '0;
        op.due = cycle + $urandom_range(400, 100);
        if (op.sb == 0) begin
          for (int d = 0; d < DIES; d++) begin
            if (op.dies[d] && anchor_durable && (d / 2 == anchor_durable_pair)) begin
              fail($sformatf(
                   "anchor block on die %0d erased while it holds the newest durable anchor", d));
            end
          end
          if ($countones(op.dies) != 2) fail("anchor erase of other than two dies");
          if ($urandom_range(99) < erase_fail_percent && good_pairs() >= 3) begin
            for (int d = 0; d < DIES; d++) begin
              if (op.dies[d] && op.failed == '0) op.failed[d] = 1'b1;
            end
          end
        end else if (op.sb >= LOG_FIRST && op.sb < LOG_FIRST + LOG_SBS) begin
          check_log_erase(op.sb);
        end else begin
          fail($sformatf("erase of superblock %0d, which the log does not own", op.sb));
        end
        erase_q.push_back(op);
      end
      log_erase_ready <= erase_q.size() == 0 && $urandom_range(99) < 60 && !erase_blocked;
      if (erase_q.size() != 0 && erase_q[0].due <= cycle) begin
        erase_t op;
        op = erase_q.pop_front();
        for (int d = 0; d < DIES; d++) begin
          bit bad;
          bad = (op.sb == 0) ? bad0[d] : log_bad[op.sb-LOG_FIRST][d];
          if (op.dies[d] && !op.failed[d] && !bad) begin
            for (int p = 0; p < SLC_PAGES; p++) begin
              programmed[flash_key(op.sb, p, d)] = 0;
              void'(content.delete(flash_key(op.sb, p, d)));
            end
          end
          if (op.failed[d]) begin
            if (op.sb == 0) bad0[d] = 1'b1;
            else mark_log_bad(op.sb, d, 1'b0);
            inject_q.push_back('{rtype: REC_DIE_BAD, sb: SB_W'(op.sb), die: DIE_W'(d),
                               stream: '0, slc: 1'b0, count: '0});
          end
        end
        if (op.sb >= LOG_FIRST && op.sb < LOG_FIRST + LOG_SBS) begin
          // an anchor already captured may still be programmed with the next number
          erased_masks[op.sb-LOG_FIRST] = log_bad[op.sb-LOG_FIRST];
          erased_floor[op.sb-LOG_FIRST] = anchor_max_no + 2;
          erased_valid[op.sb-LOG_FIRST] = 1;
        end
        log_erase_done   <= 1'b1;
        log_erase_failed <= op.failed;
      end
    end
  end

  // page checker
  typedef struct {
    logic [31:0]  crc;
    logic [511:0] trailer;
    int unsigned  fails;
  } page_seen_t;

  page_seen_t page_seen[int unsigned];
  bit page_ok[int unsigned];
  logic [63:0] page_last_seq[int unsigned];
  bit page_summary[int unsigned];
  int page_segment[int unsigned];
  pos_t page_pos[int unsigned];
  int unsigned expect_page_no = 0;
  logic [63:0] expect_seq = 1;
  int unsigned tb_durable_page = 0;
  logic [63:0] tb_durable_seq = 0;
  int latest_snap[SEGMENTS];
  int newest_summary = -1;
  int unsigned format_point = 0;
  int dump_summary_page = -1;
  bit commit_seen = 0;
  int unsigned commit_pages = 0;
  int unsigned dump_summaries = 0;
  bit dump_summary_asked = 0;
  int unsigned dump_summary_from = 0;
  logic [7:0] commit_reason_sent = 0;
  bit commit_summary_sent = 0;
  int unsigned pages_checked = 0;
  int unsigned segments_checked = 0;
  int unsigned records_checked = 0;
  int unsigned summaries_checked = 0;

  function automatic bit take_record(logic [127:0] bits, logic [63:0] seq);
    logic [127:0] body;
    bit from_delta;
    bit from_bevt;
    body = bits;
    body[127:112] = '0;
    if (bits[127:112] != seq[15:0]) begin
      fail($sformatf("record of sequence %0d carries seq_low %h", seq, bits[127:112]));
    end
    from_delta = delta_expect.size() != 0 && delta_expect[0].bits == body;
    from_bevt  = bevt_expect.size() != 0 && bevt_expect[0].bits == body;
    if (from_delta && (bevt_expect.size() == 0 || delta_expect[0].cycle <= bevt_expect[0].cycle + 1)) begin
      void'(delta_expect.pop_front());
      return 1;
    end
    if (from_bevt && (delta_expect.size() == 0 || bevt_expect[0].cycle <= delta_expect[0].cycle + 1)) begin
      void'(bevt_expect.pop_front());
      return 1;
    end
    fail($sformatf(
         "record %0d is %h, expected delta %h or block event %h",
         seq,
         bits,
         delta_expect.size() != 0 ? delta_expect[0].bits : 128'd0,
         bevt_expect.size() != 0 ? bevt_expect[0].bits : 128'd0
         ));
    return 0;
  endfunction

  function automatic void check_log_page(logic [39:0] base, pos_t pos);
    int key = pos_key(pos);
    logic [255:0] beats[2048];
    logic [31:0] crc;
    page_trailer_t trailer;
    int unsigned page_no;
    int unsigned count;
    int unsigned record_base;
    bit has_seg;
    int unsigned capacity;
    for (int b = 0; b < 2048; b++) beats[b] = mem_beat(base + 40'(b * 32));
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < 2048; b++) begin
      for (int i = 0; i < 32; i++) begin
        if (b * 32 + i < 65532) crc = crc_byte(crc, beats[b][8*i+:8]);
      end
    end
    crc = crc ^ 32'hFFFF_FFFF;
    trailer = {beats[2047], beats[2046]};
    page_no = trailer.page_no;
    if (trailer.crc != crc)
      fail($sformatf("page %0d crc %h, computed %h", page_no, trailer.crc, crc));
    if (trailer.magic != PAGE_MAGIC || trailer.version != 16'd1)
      fail($sformatf("page %0d magic or version", page_no));
    if (trailer.mount != mount)
      fail($sformatf("page %0d mount %0d, expected %0d", page_no, trailer.mount, mount));
    if (trailer.reserved0 != 0 || trailer.reserved1 != 0)
      fail($sformatf("page %0d reserved trailer bits", page_no));
    // a rewrite carries the same content
    if (page_seen.exists(page_no)) begin
      if (page_seen[page_no].crc != crc || page_seen[page_no].trailer != 512'(trailer)) begin
        fail($sformatf("rewrite of page %0d differs from the first program", page_no));
      end
      content[key] = '{
          ok: 0,
          page_no: page_no,
          mount: mount,
          first_seq: trailer.first_seq,
          ptype: trailer.ptype
      };
      return;
    end
    if (page_no != expect_page_no)
      fail($sformatf("page %0d programmed first, expected page %0d", page_no, expect_page_no));
    expect_page_no = page_no + 1;
    page_seen[page_no] = '{crc: crc, trailer: 512'(trailer), fails: 0};
    content[key] = '{
        ok: 0,
        page_no: page_no,
        mount: mount,
        first_seq: trailer.first_seq,
        ptype: trailer.ptype
    };
    if (trailer.first_seq != expect_seq) begin
      fail($sformatf("page %0d first_seq %0d, expected %0d", page_no, trailer.first_seq, expect_seq
           ));
    end
    count = trailer.record_count;
    has_seg = trailer.flags[TRAILER_FLAG_SEGMENT];
    page_summary[page_no] = trailer.ptype == PG_SUMMARY;
    page_segment[page_no] = has_seg ? int'(trailer.segment) : -1;
    pages_checked++;
    case (trailer.ptype)
      PG_LOG: begin
        if (trailer.flags[7:1] != 0)
          fail($sformatf("log page %0d flags %h", page_no, trailer.flags));
        capacity = has_seg ? SEG_CAP : FULL_CAP;
        record_base = has_seg ? SEG_BYTES : 0;
        if (count > capacity) fail($sformatf("page %0d holds %0d records", page_no, count));
        if (count == capacity) full_pages++;
        if (count == 0 && !has_seg) fail($sformatf("page %0d holds nothing", page_no));
        if (has_seg) begin
          if (snap_expect.size() == 0) begin
            fail($sformatf("page %0d carries a segment that no snapshot took", page_no));
          end else begin
            snap_expect_t wanted;
            logic [63:0] snap_low;
            logic [63:0] snap_high;
            wanted = snap_expect.pop_front();
            if (wanted.errored)
              fail($sformatf("page %0d holds a segment read with a DRAM error", page_no));
            if (trailer.segment != wanted.seg)
              fail($sformatf(
                   "page %0d segment %0d, expected %0d", page_no, trailer.segment, wanted.seg));
            snap_low  = seq_base + wanted.taken_before;
            snap_high = seq_base + wanted.at_release;
            if (trailer.snapshot_seq < snap_low || trailer.snapshot_seq > snap_high) begin
              fail($sformatf(
                   "page %0d snapshot sequence %0d outside %0d..%0d",
                   page_no,
                   trailer.snapshot_seq,
                   seq_base + wanted.taken_before,
                   seq_base + wanted.at_release
                   ));
            end
            for (int e = 0; e < SEG_ENTRIES; e++) begin
              entry_t value;
              value = beats[e/8][32*(e%8)+:32];
              if (value != wanted.content[e]) begin
                fail($sformatf(
                     "page %0d segment %0d entry %0d is %h, expected %h",
                     page_no,
                     wanted.seg,
                     e,
                     value,
                     wanted.content[e]
                     ));
                break;
              end
            end
            segments_checked++;
          end
        end else if (trailer.segment != 0 || trailer.snapshot_seq != 0) begin
          fail($sformatf("page %0d names a segment without the flag", page_no));
        end
        for (int r = 0; r < count; r++) begin
          int unsigned byte_at;
          logic [127:0] bits;
          byte_at = record_base + 16 * r;
          bits = beats[byte_at/32][128*((byte_at/16)%2)+:128];
          if (take_record(bits, trailer.first_seq + 64'(r))) records_checked++;
        end
        for (int unsigned at = record_base + 16 * count; at < BODY_END; at += 16) begin
          if (beats[at/32][128*((at/16)%2)+:128] != 0) begin
            fail($sformatf("page %0d not zero at byte %0d", page_no, at));
            break;
          end
        end
      end
      PG_SUMMARY: begin
        if (count != 0 || trailer.flags != 0)
          fail($sformatf("summary page %0d count or flags", page_no));
        for (int s = 0; s < BODY_END / 16; s++) begin
          logic [127:0] bits;
          bits = beats[s/2][128*(s%2)+:128];
          if (bits != ((s < CFG.superblocks) ? 128'(summary_table[s]) : 128'd0)) begin
            fail($sformatf("summary page %0d entry %0d is %h", page_no, s, bits));
            break;
          end
        end
        // a round summary begun before the dump may still be programmed during it
        if (dump_summary_asked && page_no >= dump_summary_from) begin
          dump_summary_page = int'(page_no);
          dump_summaries++;
        end
        summaries_checked++;
      end
      PG_COMMIT: begin
        commit_rec_t record;
        record = beats[0];
        if (count != 0 || trailer.flags != 8'h02)
          fail($sformatf("commit page %0d count or flags", page_no));
        if (record.dump_no != mount || record.last_seq != expect_seq - 1 || record.reason != commit_reason_sent ||
            record.summary_written != 8'(commit_summary_sent) || record.dump_sb != 16'(DUMP_SB) ||
            record.summary_page_no != (commit_summary_sent ? 32'(dump_summary_page) : 32'd0) ||
            record.reserved0 != 0 || record.reserved1 != 0) begin
          fail($sformatf("commit record %p", record));
        end
        for (int b = 1; b < 2046; b++) begin
          if (beats[b] != 0) begin
            fail("commit page not zero after the record");
            break;
          end
        end
        commit_seen = 1;
        commit_pages++;
      end
      default: fail($sformatf("page %0d of type %0d", page_no, trailer.ptype));
    endcase
    page_last_seq[page_no] = trailer.first_seq + 64'(count) - 1;
    expect_seq = trailer.first_seq + 64'(count);
  endfunction

  function automatic bit page_is_ok(int unsigned page_no);
    return page_ok.exists(page_no) && page_ok[page_no];
  endfunction

  // durable run, in page number order
  function automatic void page_durable(int unsigned page_no);
    page_ok[page_no] = 1;
    forever begin
      if (!page_is_ok(tb_durable_page)) break;
      tb_durable_seq = page_last_seq[tb_durable_page];
      if (page_summary[tb_durable_page]) newest_summary = int'(tb_durable_page);
      if (page_segment[tb_durable_page] >= 0)
        latest_snap[page_segment[tb_durable_page]] = int'(tb_durable_page);
      tb_durable_page++;
    end
  endfunction

  // anchors
  logic [63:0] anchor_max_no = 0;
  logic [4095*8+7:0] anchor_last_content;
  int anchor_pair = -1;
  int anchor_page = 0;
  bit anchor_pair_full = 0;
  int unsigned anchors_checked = 0;
  int unsigned rollovers = 0;
  int unsigned full_rollovers = 0;

  typedef struct {
    bit first;
    logic [63:0] number;
    logic [31:0] start;
    pos_t start_pos;
    int dies[2];
    bit ok[2];
    bit done[2];
    int page;
  } anchor_try_t;

  anchor_try_t anchor_try;
  bit anchor_try_valid = 0;
  mask_t anchor_try_masks[LOG_SBS];
  mask_t anchor_durable_masks[LOG_SBS];
  mask_t anchor_last_known[LOG_SBS];
  mask_t anchor_ok_known[LOG_SBS];

  function automatic bit anchor_durable_pair_bad();
    return bad0[2*anchor_durable_pair] || bad0[2*anchor_durable_pair+1];
  endfunction

  function automatic int good_pairs();
    int count;
    count = 0;
    for (int p = 0; p < PAIRS; p++) if (!bad0[2*p] && !bad0[2*p+1]) count++;
    return count;
  endfunction

  function automatic int next_good_pair(int from, int skip);
    for (int i = 1; i <= PAIRS; i++) begin
      int pair;
      pair = (from + i) % PAIRS;
      if (!bad0[2*pair] && !bad0[2*pair+1] && pair != skip) return pair;
    end
    return -1;
  endfunction

  localparam int KNOWN_AT = 64 + 8 * LOG_SBS + 4;

  function automatic void check_anchor(logic [39:0] base, int die, int page);
    anchor_t body;
    logic [63:0] masks[LOG_SBS];
    logic [63:0] known[LOG_SBS];
    logic [31:0] crc;
    logic [31:0] mask_crc;
    logic [31:0] stored_crc;
    int start_limit;
    body = {mem_beat(base + 32), mem_beat(base)};
    crc  = 32'hFFFF_FFFF;
    for (int i = 0; i < 60; i++) crc = crc_byte(crc, mem_byte(base + 40'(i)));
    crc = crc ^ 32'hFFFF_FFFF;
    mask_crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 8 * LOG_SBS; i++)
    mask_crc = crc_byte(mask_crc, mem_byte(base + 40'(64 + i)));
    mask_crc = mask_crc ^ 32'hFFFF_FFFF;
    for (int i = 0; i < 4; i++) stored_crc[8*i+:8] = mem_byte(base + 40'(64 + 8 * LOG_SBS + i));
    if (body.crc != crc) fail($sformatf("anchor crc %h, computed %h", body.crc, crc));
    if (stored_crc != mask_crc)
      fail($sformatf("anchor mask crc %h, computed %h", stored_crc, mask_crc));
    // the second set, every die the writer knows bad, follows the first set's crc
    mask_crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 8 * LOG_SBS; i++)
    mask_crc = crc_byte(mask_crc, mem_byte(base + 40'(KNOWN_AT + i)));
    mask_crc = mask_crc ^ 32'hFFFF_FFFF;
    for (int i = 0; i < 4; i++)
    stored_crc[8*i+:8] = mem_byte(base + 40'(KNOWN_AT + 8 * LOG_SBS + i));
    if (stored_crc != mask_crc)
      fail($sformatf("anchor known-bad crc %h, computed %h", stored_crc, mask_crc));
    if (body.magic != PAGE_MAGIC || body.ptype != PG_ANCHOR || body.flags != 0 || body.version != 1)
      fail("anchor header");
    if (body.mount != mount || body.log_sb_first != LOG_FIRST || body.log_sb_count != LOG_SBS ||
        body.dump_sb != DUMP_SB || body.reserved != 0)
      fail("anchor fields");
    for (int s = 0; s < LOG_SBS; s++) begin
      for (int i = 0; i < 8; i++) masks[s][8*i+:8] = mem_byte(base + 40'(64 + 8 * s + i));
      if ((masks[s] & ~log_bad[s]) != 0)
        fail($sformatf("anchor marks a good die bad in log superblock %0d", s));
      for (int i = 0; i < 8; i++) known[s][8*i+:8] = mem_byte(base + 40'(KNOWN_AT + 8 * s + i));
      if ((known[s] & ~log_bad[s]) != 0)
        fail($sformatf("anchor knows a good die as bad in log superblock %0d", s));
      if ((masks[s] & ~known[s]) != 0)
        fail($sformatf("anchor walks without a die it knows bad in log superblock %0d", s));
      anchor_last_known[s] = known[s];
      if (erased_valid[s] && body.anchor_no >= erased_floor[s] && (erased_masks[s] & ~masks[s]) != 0)
        fail($sformatf(
             "anchor %0d walks log superblock %0d without the dies bad at its erase",
             body.anchor_no,
             s
             ));
    end
    // recovery walks positions with these masks, so a masked die must hold no page of the log after the start
    for (int s = 0; s < LOG_SBS; s++) begin
      for (int d = 0; d < DIES; d++) begin
        if (masks[s][d]) begin
          for (int p = 0; p < SLC_PAGES; p++) begin
            int key;
            key = flash_key(LOG_FIRST + s, p, d);
            if (!content_ok(key)) continue;
            if (content[key].ptype != PG_ANCHOR && content[key].page_no >= body.start_page_no &&
                content[key].page_no < tb_durable_page && !content_left_behind(key)) begin
              fail($sformatf(
                   "anchor masks die %0d of log superblock %0d, which holds durable page %0d",
                   d,
                   s,
                   content[key].page_no
                   ));
            end
          end
        end
      end
    end
    for (int i = KNOWN_AT + 8 * LOG_SBS + 4; i < 4096; i++) begin
      if (mem_byte(base + 40'(i)) != 0) begin
        fail("anchor unit not zero after the masks");
        break;
      end
    end
    // the replay start is a durable page at the named position, no later than any latest snapshot or summary
    begin
      pos_t start_pos;
      int   key;
      bit   start_found;
      start_pos.sb = SB_W'(body.start_sb);
      start_pos.page = PAGE_W'(body.start_page);
      start_pos.die = DIE_W'(body.start_die);
      key = pos_key(start_pos);
      start_found = content_ok(key);
      if (!start_found || content[key].page_no != body.start_page_no || content[key].first_seq != body.start_seq) begin
        fail($sformatf("anchor start page %0d is not durable at its position", body.start_page_no));
      end
      if (body.start_page_no >= tb_durable_page) fail("anchor start is not durable");
      start_limit = (newest_summary >= 0) ? newest_summary : int'(format_point);
      for (int s = 0; s < SEGMENTS; s++) begin
        int snap;
        snap = (latest_snap[s] >= 0) ? latest_snap[s] : int'(format_point);
        if (snap < start_limit) start_limit = snap;
      end
      if (int'(body.start_page_no) > start_limit) begin
        fail($sformatf(
             "anchor start %0d after the oldest needed page %0d", body.start_page_no, start_limit));
      end
      if (anchor_durable && body.start_page_no < anchor_durable_start)
        fail("anchor start moved back");
    end
    if (body.anchor_no > anchor_max_no) begin
      if (body.anchor_no != anchor_max_no + 1)
        fail($sformatf("anchor number %0d after %0d", body.anchor_no, anchor_max_no));
      anchor_max_no = body.anchor_no;
      anchors_checked++;
    end else if (!(anchor_try_valid && body.anchor_no == anchor_try.number)) begin
      fail($sformatf("anchor number %0d repeated", body.anchor_no));
    end
    if (!(anchor_try_valid && anchor_try.number == body.anchor_no && !(anchor_try.done[0] && anchor_try.done[1]))) begin
      for (int s = 0; s < LOG_SBS; s++) anchor_try_masks[s] = masks[s];
      anchor_try = '{
          first: body.anchor_no > anchor_durable_no,
          number: body.anchor_no,
          start: body.start_page_no,
          start_pos: '0,
          dies: '{-1, -1},
          ok: '{0, 0},
          done: '{0, 0},
          page: page
      };
      anchor_try.start_pos.sb = SB_W'(body.start_sb);
      anchor_try.start_pos.page = PAGE_W'(body.start_page);
      anchor_try.start_pos.die = DIE_W'(body.start_die);
      anchor_try_valid = 1;
    end
  endfunction

  // sequencer
  typedef struct {
    bit anchor;
    int unsigned page_no;
    pos_t pos;
    int buffer;
    int unsigned due;
    bit ok;
    logic [15:0] op_id;
    int mirror;
  } op_t;

  op_t die_ops[DIES][$];
  int log_inflight[CFG.channels];
  logic [63:0] req_beats[$];
  pos_t tb_next_pos;
  int unsigned fail_burst = 0;
  int unsigned limit_fails[int unsigned];
  int limit_page = -1;
  int unsigned programs_after_fatal = 0;
  int unsigned log_programs_after_fatal = 0;
  mask_t limit_dies[LOG_SBS];
  int unsigned log_programs = 0;
  int unsigned log_failures = 0;
  int unsigned anchor_programs = 0;
  int unsigned limit_pages = 0;
  int unsigned full_pages = 0;
  int unsigned channel_waits = 0;
  int unsigned last_status[CFG.channels];
  int unsigned last_log_request = 0;
  int unsigned bursts = 0;
  bit force_limit = 0;
  bit force_burst = 0;

  function automatic bit limit_dies_known();
    for (int s = 0; s < LOG_SBS; s++) begin
      if ((limit_dies[s] & ~anchor_ok_known[s]) != 0) return 0;
    end
    return 1;
  endfunction

  function automatic bit decide_fail(int unsigned page_no, pos_t pos, bit slow);
    int fails;
    fails = page_seen.exists(page_no) ? page_seen[page_no].fails : 0;
    if (limit_mode && int'(page_no) == limit_page) begin
      limit_dies[int'(pos.sb)-LOG_FIRST][pos.die] = 1'b1;
      return 1;
    end
    if (no_failures) return 0;
    if (fails >= REWRITE_LIMIT) return 0;
    if (limit_fails.exists(page_no)) return 1;
    // new failures stop once a superblock has lost half its dies, to keep the log usable
    if ($countones(log_bad[int'(pos.sb)-LOG_FIRST]) >= DIES / 2) return 0;
    if (fail_burst != 0) begin
      fail_burst--;
      return 1;
    end
    if (force_limit || $urandom_range(999) < 3) begin
      force_limit = 0;
      limit_fails[page_no] = 1;
      return 1;
    end
    if (force_burst || $urandom_range(199) == 0) begin
      force_burst = 0;
      fail_burst  = $urandom_range(3, 1);
      bursts++;
      return 1;
    end
    // a slow program that fails leaves its die bad under a position that may already wait for it
    return $urandom_range(99) < (slow ? 40 : fail_percent);
  endfunction

  function automatic void take_request();
    fl_req_hdr_t hdr;
    fl_req_unit_t unit_beats[16];
    op_t op;
    int die;
    int channel;
    bit slow;
    int expected_pair;
    hdr = req_beats[0];
    if (req_beats.size() != 17) begin
      fail($sformatf("request of %0d beats", req_beats.size()));
      return;
    end
    for (int u = 0; u < 16; u++) begin
      unit_beats[u] = req_beats[u+1];
      if (unit_beats[u].unit != UNIT_W'(u) || unit_beats[u].spare_valid || unit_beats[u].spare_lpa != 0)
        fail("unit beat fields");
    end
    if (hdr.op != FOP_SLC_PROGRAM || !hdr.slc || hdr.unit_count != 16 || hdr.reserved0 != 0 || hdr.reserved1 != 0) begin
      fail($sformatf("request header %h", hdr));
    end
    die = int'(hdr.die);
    channel = die % CFG.channels;
    if (die >= DIES) begin
      fail("request to a die that does not exist");
      return;
    end
    if (die_ops[die].size() >= 3) fail($sformatf("more than three operations on die %0d", die));
    // now and then a slow program, so every channel can be busy at once
    slow   = $urandom_range(99) < 5;
    op.due = cycle + (slow ? $urandom_range(24_000, 12_000) : $urandom_range(600, 60));
    if (slow_all) op.due = cycle + $urandom_range(30_000, 20_000);
    if (die_ops[die].size() != 0 && die_ops[die][$].due >= op.due) op.due = die_ops[die][$].due + 1;
    op.op_id = hdr.op_id;
    op.pos.sb = hdr.block;
    op.pos.page = hdr.page;
    op.pos.die = hdr.die;
    if (is_programmed(pos_key(op.pos))) begin
      fail($sformatf(
           "program of superblock %0d page %0d die %0d without an erase", hdr.block, hdr.page, die
           ));
    end
    programmed[pos_key(op.pos)] = 1;
    if (fatal) programs_after_fatal++;
    if (fatal && hdr.block != 0) log_programs_after_fatal++;
    if (hdr.block == 0) begin
      // anchor: the first unit holds the anchor, the rest pad
      for (int u = 1; u < 16; u++) begin
        if (unit_beats[u].addr != PAD_BASE[39:12]) fail("anchor unit not padded");
      end
      if (bad0[die]) fail($sformatf("anchor on die %0d, which is bad in superblock 0", die));
      check_anchor({unit_beats[0].addr, 12'd0}, die, int'(hdr.page));
      op.anchor = 1;
      op.mirror = (anchor_try.dies[0] < 0) ? 0 : 1;
      anchor_try.dies[op.mirror] = die;
      if (op.mirror == 1) begin
        if (anchor_try.dies[0] / 2 != die / 2 || anchor_try.dies[0] == die)
          fail("anchor mirrors not a pair");
        if (anchor_try.dies[0] % CFG.channels == die % CFG.channels)
          fail("anchor mirrors on one channel");
        if (anchor_try.page != int'(hdr.page)) fail("anchor mirrors on different pages");
      end else if (anchor_durable) begin
        // the pair in use goes on, a full pair rolls to the next good one, a new pair starts at page 0
        if (die / 2 == anchor_durable_pair) begin
          if (int'(hdr.page) <= anchor_durable_page) fail("anchor page not after the durable one");
        end else begin
          if (hdr.page != 0)
            fail($sformatf("anchor pair %0d entered at page %0d", die / 2, hdr.page));
          expected_pair = next_good_pair(anchor_durable_pair, anchor_durable_pair);
          if (anchor_try.first && anchor_durable_page == SLC_PAGES - 1 && !anchor_durable_pair_bad() &&
              die / 2 != expected_pair) begin
            fail($sformatf("full anchor pair %0d rolled to pair %0d", anchor_durable_pair, die / 2
                 ));
          end
        end
      end
      // mirror failures start once a full pair has rolled over, so every run sees both
      op.ok = $urandom_range(99) >= anchor_fail_percent || good_pairs() < 3 || full_rollovers == 0;
      anchor_inflight++;
      anchor_programs++;
      if ($test$plusargs("trace"))
        $display(
            "tb_jrnl: anchor %0d die %0d page %0d ok %0d at %0d",
            anchor_try.number,
            die,
            hdr.page,
            op.ok,
            cycle
        );
    end else begin
      logic [39:0] base;
      int buffer;
      if (int'(hdr.block) < LOG_FIRST || int'(hdr.block) >= LOG_FIRST + LOG_SBS)
        fail("log page outside the log");
      if (log_inflight[channel] != 0)
        fail($sformatf("second log page in flight on channel %0d", channel));
      log_inflight[channel]++;
      begin
        int total;
        total = 0;
        for (int c = 0; c < CFG.channels; c++) total += log_inflight[c];
        if (slow_all && total > max_log_inflight) max_log_inflight = total;
        if (slow_all) begin
          bit [CFG.channels-1:0] usable;
          usable = '0;
          for (int d = 0; d < DIES; d++)
          if (!log_bad[int'(op.pos.sb)-LOG_FIRST][d]) usable[d%CFG.channels] = 1'b1;
          if ($countones(usable) < min_good_channels) min_good_channels = $countones(usable);
        end
      end
      // a page that waited for its channel comes right after that channel's status, long after the last one
      if (cycle - last_status[channel] < 60 && cycle - last_log_request > 1000) channel_waits++;
      last_log_request = cycle;
      // position order, skipping dies bad in the superblock
      begin
        int walk;
        walk = 0;
        while (tb_next_pos != op.pos && walk < POSITIONS) begin
          if (!log_die_bad(tb_next_pos)) begin
            fail($sformatf(
                 "log position sb %0d page %0d die %0d skipped",
                 tb_next_pos.sb,
                 tb_next_pos.page,
                 tb_next_pos.die
                 ));
          end
          tb_next_pos = pos_step(tb_next_pos);
          walk++;
        end
        if (log_die_bad(op.pos) && !log_die_recently_bad(op.pos)) fail("log page on a bad die");
        tb_next_pos = pos_step(op.pos);
      end
      base = {unit_beats[0].addr, 12'd0};
      for (int u = 0; u < 16; u++) begin
        if (unit_beats[u].addr != unit_beats[0].addr + UNIT_ADDR_W'(u))
          fail("log page units not contiguous");
      end
      if (base < LOG_BASE || base >= LOG_BASE + 40'(16 * 65536) || base[15:0] != 0)
        fail("log page buffer address");
      buffer = int'((base - LOG_BASE) >> 16);
      op.buffer = buffer;
      check_log_page(base, op.pos);
      op.page_no = content[pos_key(op.pos)].page_no;
      op.ok = !decide_fail(op.page_no, op.pos, slow);
      op.anchor = 0;
      inflight_buffer[buffer] = 1;
      log_programs++;
    end
    die_ops[die].push_back(op);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fop_req_ready <= 1'b0;
      fop_sts_valid <= 1'b0;
      req_beats.delete();
      for (int d = 0; d < DIES; d++) die_ops[d].delete();
      for (int c = 0; c < CFG.channels; c++) log_inflight[c] = 0;
      inflight_buffer.delete();
      anchor_inflight = 0;
    end else begin
      if (fop_req_valid && fop_req_ready) begin
        if (fop_req_cls != 3'(FCLS_LOG)) fail("journal request outside the log class");
        req_beats.push_back(fop_req_data);
        if (fop_req_last) begin
          take_request();
          req_beats.delete();
        end
      end
      fop_req_ready <= $urandom_range(99) < 70;
      // one status per cycle, oldest due first
      fop_sts_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int d = 0; d < DIES; d++) begin
          if (die_ops[d].size() != 0 && die_ops[d][0].due <= cycle) begin
            if (pick < 0 || die_ops[d][0].due < die_ops[pick][0].due) pick = d;
          end
        end
        if (pick >= 0 && $urandom_range(99) < 80) begin
          op_t op;
          fl_sts_hdr_t sts;
          bit at_limit;
          op = die_ops[pick].pop_front();
          sts = '0;
          sts.op_id = op.op_id;
          sts.result = op.ok ? FRES_OK : FRES_FAIL;
          fop_sts_valid <= 1'b1;
          fop_sts_data  <= sts;
          if (op.anchor) begin
            anchor_inflight--;
            anchor_try.done[op.mirror] = 1;
            anchor_try.ok[op.mirror]   = op.ok;
            if (op.ok) begin
              for (int s = 0; s < LOG_SBS; s++) anchor_ok_known[s] = anchor_last_known[s];
              content[pos_key(op.pos)] = '{ok: 1, page_no: 0, mount: mount, first_seq: 0,
                                           ptype: PG_ANCHOR};
            end else begin
              bad0[op.pos.die] = 1'b1;
              inject_q.push_back('{rtype: REC_DIE_BAD, sb: '0, die: op.pos.die, stream: '0,
                                 slc: 1'b0, count: '0});
            end
            if (anchor_try.done[0] && anchor_try.done[1] && anchor_try.ok[0] && anchor_try.ok[1]) begin
              int pair;
              pair = anchor_try.dies[0] / 2;
              if (anchor_durable && pair != anchor_durable_pair) begin
                rollovers++;
                if (anchor_durable_page == SLC_PAGES - 1) full_rollovers++;
              end
              anchor_durable = 1;
              anchor_durable_no = anchor_try.number;
              anchor_durable_start = anchor_try.start;
              anchor_durable_pos = anchor_try.start_pos;
              anchor_durable_pair = pair;
              anchor_durable_page = anchor_try.page;
              for (int s = 0; s < LOG_SBS; s++) anchor_durable_masks[s] = anchor_try_masks[s];
            end
          end else begin
            log_inflight[op.pos.die%CFG.channels]--;
            last_status[op.pos.die%CFG.channels] = cycle;
            inflight_buffer[op.buffer] = 0;
            if (op.ok) begin
              content[pos_key(op.pos)].ok = 1;
              page_pos[op.page_no] = op.pos;
              page_durable(op.page_no);
            end else begin
              log_failures++;
              page_seen[op.page_no].fails++;
              at_limit = page_seen[op.page_no].fails >= REWRITE_LIMIT;
              if (at_limit && limit_fails.exists(op.page_no)) begin
                void'(limit_fails.delete(op.page_no));
                limit_pages++;
              end
              mark_log_bad(int'(op.pos.sb), int'(op.pos.die), 1'b0);
              inject_q.push_back('{rtype: REC_DIE_BAD, sb: op.pos.sb, die: op.pos.die,
                                 stream: '0, slc: 1'b0, count: '0});
            end
          end
        end
      end
    end
  end

  // running checks
  logic [63:0] durable_prev = 0;
  int unsigned durable_lag = 0;
  int unsigned hold_lag = 0;

  function automatic int unsigned free_positions_upper();
    pos_t p;
    int unsigned count;
    p = tb_next_pos;
    count = 0;
    for (int i = 0; i < POSITIONS; i++) begin
      if (p.sb == anchor_durable_pos.sb && p.page == anchor_durable_pos.page && p.die == anchor_durable_pos.die)
        break;
      if (!log_die_bad(p)) count++;
      p = pos_step(p);
    end
    return count;
  endfunction

  int unsigned reset_edges = 0;
  bit quiet;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n) begin
      durable_prev <= 0;
      durable_lag = 0;
      quiet = !(delta_credit || bevt_ready || fop_req_valid || lock_req_valid || lock_release || sum_rd_valid);
      quiet &= !(log_erase_valid || dram_req.aw_valid || dram_req.w_valid || dram_req.ar_valid);
      quiet &= !(dram_req.b_ready || dram_req.r_ready);
      if (reset_edges != 0 && !quiet) begin
        fail("a valid or ready output is high in reset");
      end
    end else if (running) begin
      if (durable_seq < durable_prev) fail("durable sequence went back");
      if (durable_seq > tb_durable_seq)
        fail($sformatf("durable sequence %0d ahead of the log %0d", durable_seq, tb_durable_seq));
      durable_lag = (durable_seq != tb_durable_seq) ? durable_lag + 1 : 0;
      if (durable_lag > 64)
        fail($sformatf("durable sequence %0d stuck behind %0d", durable_seq, tb_durable_seq));
      durable_prev <= durable_seq;
      if (durable_valid != (durable_seq != 0))
        fail("durable_valid does not follow the durable sequence");
      hold_lag = (log_free <= log_reserve && !hold_log) ? hold_lag + 1 : 0;
      if (hold_lag > 4) fail("hold_log low with the log at its reserve");
      // the free count sees a die marked bad only after its next pass over the log superblocks
      if (anchor_durable && !dump_active && cycle - last_bad_cycle > LOG_SBS + 4 &&
          int'(log_free) > int'(free_positions_upper()) + DIES) begin
        fail($sformatf(
             "free log space %0d above the %0d positions before the replay start",
             log_free,
             free_positions_upper()
             ));
      end
      if (fatal && !limit_mode && read_errors == 0 && write_errors == 0)
        fail("fatal without cause");
      if (!hold_relocation) relocation_free_cycles++;
      if (hold_relocation && !hold_log) fail("GC relocations held while intake is not");
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_jrnl: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  // a format erases superblock 0 and the log superblocks, and the log and its anchors start anew
  function automatic void format_flash();
    for (int s = 0; s < LOG_FIRST + LOG_SBS; s++) begin
      for (int p = 0; p < SLC_PAGES; p++) begin
        for (int d = 0; d < DIES; d++) begin
          programmed[flash_key(s, p, d)] = 0;
          void'(content.delete(flash_key(s, p, d)));
        end
      end
    end
    page_seen.delete();
    page_ok.delete();
    page_last_seq.delete();
    page_summary.delete();
    page_segment.delete();
    limit_fails.delete();
    for (int s = 0; s < SEGMENTS; s++) latest_snap[s] = -1;
    newest_summary = -1;
    anchor_durable = 0;
    anchor_durable_no = 0;
    anchor_durable_start = 0;
    anchor_durable_pair = -1;
    anchor_durable_page = 0;
    anchor_max_no = 0;
    anchor_try_valid = 0;
  endfunction

  // sequence
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // reset is asserted between edges and released half a cycle before the first edge that sees it high
  task automatic apply_reset(int unsigned hold);
    #0.3 rst_n = 1'b0;
    traffic_on = 1'b0;
    repeat (hold) @(posedge clk);
    @(negedge clk);
    reset_sources();
    rst_n = 1'b1;
  endtask

  // the cycle before the first edge with reset high offers a block event and the log start together
  task automatic first_cycle_after_reset(bit format);
    bevt_valid <= 1'b1;
    bevt <= random_bevt();
    start_log(format);
    if (bevt_ready) fail("block event ready at the first edge after reset");
    if (delta_credit) fail("delta credit at the first edge after reset");
  endtask

  task automatic start_log(bit format);
    mount++;
    resume_format <= format;
    resume_mount <= mount;
    resume_anchor_bad <= bad0;
    // recovery walks the log with the masks of the newest durable anchor, and a format with every bad die
    for (int s = 0; s < LOG_SBS; s++) begin
      resume_log_bad[s] <= log_bad[s];
      resume_lap_bad[s] <= format ? log_bad[s] : anchor_durable_masks[s];
      erased_valid[s] = 0;
    end
    if (format) begin
      pos_t first;
      int   pair;
      first.sb   = SB_W'(LOG_FIRST);
      first.page = '0;
      first.die  = '0;
      while (log_die_bad(first)) first = pos_step(first);
      pair = next_good_pair(PAIRS - 1, -1);
      resume_page_no <= 0;
      resume_seq <= 1;
      resume_position <= first;
      resume_start_page_no <= 0;
      resume_start_seq <= 1;
      resume_start_position <= first;
      resume_anchor_no <= 0;
      resume_anchor_pair <= (DIE_W - 1)'(pair);
      resume_anchor_page <= 0;
      tb_next_pos = first;
      expect_page_no = 0;
      expect_seq = 1;
      seq_base = 1;
      tb_durable_page = 0;
      tb_durable_seq = 0;
      format_point = 0;
      mount_end.delete();
    end else begin
      int top;
      int unsigned stale[$];
      // recovery: the durable run, continued after the last position used
      mount_end[mount-1] = tb_durable_page;
      foreach (page_seen[p]) if (p >= tb_durable_page) stale.push_back(p);
      foreach (page_ok[p]) if (p >= tb_durable_page) stale.push_back(p);
      foreach (stale[i]) begin
        if (page_seen.exists(stale[i])) page_seen.delete(stale[i]);
        if (page_ok.exists(stale[i])) page_ok.delete(stale[i]);
      end
      for (int s = 0; s < SEGMENTS; s++)
      if (latest_snap[s] >= int'(tb_durable_page)) latest_snap[s] = -1;
      resume_page_no <= tb_durable_page;
      resume_seq <= tb_durable_seq + 1;
      resume_position <= tb_next_pos;
      resume_start_page_no <= anchor_durable_start;
      resume_start_seq <= content[pos_key(anchor_durable_pos)].first_seq;
      resume_start_position <= anchor_durable_pos;
      resume_anchor_no <= anchor_max_no;
      resume_anchor_pair <= (DIE_W - 1)'(anchor_durable_pair);
      top = -1;
      for (int p = 0; p < SLC_PAGES; p++) begin
        int mirror0;
        int mirror1;
        mirror0 = flash_key(0, p, 2 * anchor_durable_pair);
        mirror1 = flash_key(0, p, 2 * anchor_durable_pair + 1);
        if (is_programmed(mirror0) || is_programmed(mirror1)) top = p;
      end
      resume_anchor_page <= PAGE_W'(top + 1);
      expect_page_no = tb_durable_page;
      expect_seq = tb_durable_seq + 1;
      seq_base = tb_durable_seq + 1;
      replay_headers(anchor_durable_start, tb_durable_page);
    end
    anchor_try_valid = 0;
    resume_valid <= 1'b1;
    @(posedge clk);
    resume_valid <= 1'b0;
  endtask


  // recovery hands the writer the header of every page it replays, in page order, a few cycles apart
  task automatic replay_headers(int unsigned first, int unsigned last);
    for (int unsigned p = first; p < last; p++) begin
      track_valid <= 1'b1;
      track_first <= p == first;
      track_page_no <= p;
      track_first_seq <= content[pos_key(page_pos[p])].first_seq;
      track_position <= page_pos[p];
      track_has_segment <= page_segment[p] >= 0;
      track_segment <= (page_segment[p] >= 0) ? SEG_W'(page_segment[p]) : '0;
      track_summary <= page_summary[p];
      @(posedge clk);
      track_valid <= 1'b0;
      repeat ($urandom_range(3)) @(posedge clk);
    end
  endtask

  // staging ports for recovery
  // half the writes land in the first 64 words, so that words are overwritten and read again
  function automatic logic [STAGE_ADDR_W-1:0] stage_pick_addr();
    if ($urandom_range(1) == 0) return STAGE_ADDR_W'($urandom_range(63));
    return STAGE_ADDR_W'($urandom_range(STAGE_WORDS - 1));
  endfunction

  task automatic check_stage_ports(int unsigned cycles);
    logic [255:0] copy[int];
    int unsigned written[2][$];
    logic [255:0] expect_data;
    int expect_key;
    logic expect_valid;
    int unsigned reads;
    int unsigned pairs;
    int unsigned port_reads;

    expect_valid = 1'b0;
    expect_data = '0;
    expect_key = 0;
    reads = 0;
    pairs = 0;
    port_reads = 0;
    for (int unsigned i = 0; i <= cycles; i++) begin
      logic write_bank;
      logic do_write;
      logic do_read;

      @(negedge clk);
      if (running) fail("log running during the staging port check");
      if (expect_valid && stage_rd_data !== expect_data) begin
        fail($sformatf(
             "staging read of bank %0d word %0d gave %h, expected %h",
             expect_key / STAGE_WORDS,
             expect_key % STAGE_WORDS,
             stage_rd_data,
             expect_data
             ));
      end

      stage_en = 1'b0;
      stage_write = 1'b0;
      stage_rd_en = 1'b0;
      expect_valid = 1'b0;
      if (i == cycles) break;

      write_bank = 1'($urandom_range(1));
      do_write = $urandom_range(99) < 70;
      do_read = $urandom_range(99) < 70 && written[!write_bank].size() != 0;

      // read port on the other bank
      if (do_read) begin
        int unsigned addr;
        addr = written[!write_bank][$urandom_range(written[!write_bank].size()-1)];
        stage_rd_en = 1'b1;
        stage_rd_bank = !write_bank;
        stage_rd_addr = STAGE_ADDR_W'(addr);
        expect_key = int'({!write_bank, STAGE_ADDR_W'(addr)});
        expect_data = copy[expect_key];
        expect_valid = 1'b1;
        reads++;
      end

      // write port, which can still read when the read port is idle
      if (do_write) begin
        int key;
        stage_en = 1'b1;
        stage_write = 1'b1;
        stage_bank = write_bank;
        stage_addr = stage_pick_addr();
        stage_wr_data = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        key = int'({write_bank, stage_addr});
        if (!copy.exists(key)) written[write_bank].push_back(int'(stage_addr));
        copy[key] = stage_wr_data;
        if (do_read) pairs++;
      end else if (!do_read && written[write_bank].size() != 0 && $urandom_range(99) < 30) begin
        stage_en = 1'b1;
        stage_bank = write_bank;
        stage_addr =
            STAGE_ADDR_W'(written[write_bank][$urandom_range(written[write_bank].size()-1)]);
        expect_key = int'({write_bank, stage_addr});
        expect_data = copy[expect_key];
        expect_valid = 1'b1;
        port_reads++;
      end
    end
    $display("tb_jrnl: staging ports, %0d reads, %0d beside a write, %0d reads on the write port",
             reads, pairs, port_reads);
    if (pairs < cycles / 4) fail("too few staging reads beside a write");
  endtask

  task automatic drain_traffic();
    traffic_on = 1'b0;
    wait_cycles(200);
    while (bevt_valid || inject_q.size() != 0) @(posedge clk);
    wait_cycles(50);
  endtask

  initial begin
    int unsigned phase1;
    int unsigned reset_at;
    int unsigned phase2;
    logic [31:0] check;
    string check_text;
    int unsigned waited;

    // the reference crc against its published check value
    check_text = "123456789";
    check = 32'hFFFF_FFFF;
    for (int i = 0; i < check_text.len(); i++) check = crc_byte(check, check_text[i]);
    check = check ^ 32'hFFFF_FFFF;
    if (check != 32'hE306_9283) fail($sformatf("reference crc of 123456789 is %h", check));

    snap_interval = 32'($urandom_range(260, 120));
    // the dump's pages (at most 22 here) plus 3, a page per channel that a stop can tear and a checkpoint round
    log_reserve = 24'(48);
    fail_percent = $urandom_range(3, 1);
    phase1 = $urandom_range(260_000, 200_000);
    reset_at = $urandom_range(phase1 - 20_000, phase1 / 2);
    phase2 = $urandom_range(300_000, 240_000);
    for (int l = 0; l < CFG.lpas; l++) begin
      int kind;
      kind = $urandom_range(9);
      map_entry[l] = (kind < 2) ? ENTRY_UNMAPPED : random_ppa();
    end
    for (int s = 0; s < CFG.slots; s++) begin
      durable[s]  = random_ppa();
      slot_lpa[s] = -1;
    end
    for (int l = 0; l < CFG.lpas; l++) begin
      map_write(l, map_entry[l]);
      if ($urandom_range(9) == 0) begin
        int slot;
        slot = $urandom_range(CFG.slots - 1);
        if (slot_lpa[slot] < 0 && !entry_is_tag(map_entry[l])) begin
          durable[slot]  = map_entry[l];
          slot_lpa[slot] = l;
          map_write(l, entry_from_tag(slot_t'(slot)));
        end
      end
    end
    for (int s = 0; s < CFG.superblocks; s++) begin
      summary_table[s] = {$urandom, $urandom, $urandom, $urandom};
      summary_table[s].reserved = '0;
      summary_table[s].reserved1 = '0;
    end
    for (int s = 0; s < SEGMENTS; s++) latest_snap[s] = -1;
    // factory bad blocks: one die in superblock 0 and one in a log superblock
    bad0 = '0;
    bad0[$urandom_range(DIES-1)] = 1'b1;
    for (int s = 0; s < LOG_SBS; s++) log_bad[s] = '0;
    log_bad[$urandom_range(LOG_SBS-1)][$urandom_range(DIES-1)] = 1'b1;

    // staging ports while the log is not running, then a fresh reset for the format
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    check_stage_ports(STAGE_CYCLES);
    apply_reset($urandom_range(6, 3));

    // format, then every program slow while snapshots close pages fast: a page on every usable channel at once
    first_cycle_after_reset(1'b1);
    slow_all = 1;
    snap_interval = 32'($urandom_range(30, 10));
    traffic_on = 1'b1;
    wait_cycles(60_000);
    slow_all = 0;
    // short rounds, so the replay start moves often and the anchor pairs fill and roll over
    snap_interval = 32'($urandom_range(60, 20));
    $display(
        "tb_jrnl: with every program slow, %0d log pages in flight at most, %0d channels with a good die",
        max_log_inflight, min_good_channels);
    if (max_log_inflight < min_good_channels) begin
      fail($sformatf(
           "at most %0d log pages in flight with %0d channels usable",
           max_log_inflight,
           min_good_channels
           ));
    end

    // traffic with a reset in the middle of it
    wait_cycles(reset_at / 2);
    force_limit = 1;
    wait_cycles(reset_at / 4);
    force_burst = 1;
    wait_cycles(reset_at - reset_at / 2 - reset_at / 4);
    while (!anchor_durable) @(posedge clk);
    $display("tb_jrnl: reset in traffic at cycle %0d, durable page %0d", cycle, tb_durable_page);
    apply_reset($urandom_range(20, 3));
    first_cycle_after_reset(1'b0);
    // long snapshot interval first, so pages fill to capacity
    snap_interval = 32'($urandom_range(9000, 6000));
    traffic_on = 1'b1;
    wait_cycles(phase2 / 3);
    force_burst   = 1;
    // short rounds, so the replay start moves often and the anchor pairs fill and roll over
    snap_interval = 32'($urandom_range(60, 20));
    wait_cycles(phase2 / 3);
    force_limit = 1;
    wait_cycles(phase2 - 2 * (phase2 / 3));

    // a mount while the newest anchor is on a later pair, so the writer must go on with the pair it is given
    waited = 0;
    while (!(anchor_durable && anchor_durable_pair != 0) && waited < 400_000) begin
      @(posedge clk);
      waited++;
    end
    if (anchor_durable_pair == 0) fail("the newest anchor never left the first pair");
    apply_reset(4);
    first_cycle_after_reset(1'b0);
    traffic_on = 1'b1;
    wait_cycles(20_000);

    // a quiet spell: the open page closes by itself and every record becomes durable
    drain_traffic();
    wait_cycles(IDLE_CLOSE + 40_000);
    if (tb_durable_seq != delivered + seq_base - 1 || durable_seq != tb_durable_seq) begin
      fail($sformatf(
           "after a quiet spell the log is durable to %0d (%0d in the log writer) of %0d",
           tb_durable_seq,
           durable_seq,
           delivered + seq_base - 1
           ));
    end
    traffic_on = 1'b1;
    wait_cycles(20_000);

    // dump: flush the staged records, a summary, then the commit page
    drain_traffic();
    dump_active <= 1'b1;
    @(posedge clk);
    flush_req <= 1'b1;
    waited = 0;
    while (!flush_done && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    if (!flush_done) fail("no flush_done");
    // the request is a level, dropped the cycle after done as the dump sequencer does
    flush_req <= 1'b0;
    @(posedge clk);
    if (tb_durable_seq != delivered + seq_base - 1) begin
      fail($sformatf(
           "after the flush the log is durable to %0d of %0d",
           tb_durable_seq,
           delivered + seq_base - 1
           ));
    end
    if (durable_seq != tb_durable_seq) fail("durable sequence after the flush");
    summary_req <= 1'b1;
    dump_summary_asked = 1;
    dump_summary_from = next_page_no;
    waited = 0;
    while (!summary_done && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    if (!summary_done) fail("no summary_done");
    // the request is a level, dropped the cycle after done as the dump sequencer does
    summary_req <= 1'b0;
    @(posedge clk);
    if (dump_summary_page < 0) fail("no summary page in the dump");
    commit_summary_sent = 1;
    commit_reason_sent  = 8'd2;
    commit_summary <= 1'b1;
    commit_reason <= 8'd2;
    commit_req <= 1'b1;
    waited = 0;
    while (!commit_done && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    if (!commit_done) fail("no commit_done");
    // the request is a level, dropped the cycle after done as the dump sequencer does
    commit_req <= 1'b0;
    @(posedge clk);
    // requests held as levels must give one page each
    wait_cycles(5_000);
    if (commit_pages != 1 || dump_summaries != 1) begin
      fail($sformatf("dump wrote %0d commit and %0d summary pages", commit_pages, dump_summaries));
    end
    dump_active <= 1'b0;

    // The map loses an entry while a snapshot waits for its lock. The snapshot hands the lock back
    // unread, no snapshot starts again, and its page, the later pages and a whole dump are written.
    apply_reset(4);
    read_errors = 0;
    first_cycle_after_reset(1'b0);
    traffic_on = 1'b1;
    wait_cycles($urandom_range(20_000, 5_000));
    waited = 0;
    while (!(lock_state == LOCK_WAIT && lock_delay > 4) && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    if (lock_state != LOCK_WAIT) fail("case not reached: no snapshot waiting for its lock");
    lock_delay = 200;
    snap_stop <= 1'b1;
    $display("tb_jrnl: snapshot stop at cycle %0d, segment %0d waiting, next page %0d", cycle,
             lock_seg, next_page_no);
    waited = 0;
    while (lock_state != LOCK_FREE && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    if (lock_state != LOCK_FREE) fail("segment lock kept by a stopped snapshot");
    if (withdrawals != 1) fail($sformatf("%0d snapshots withdrawn, one expected", withdrawals));
    phase1 = lock_requests;
    phase2 = pages_checked;
    wait_cycles(40_000);
    if (lock_requests != phase1) fail("snapshot started after the stop");
    if (pages_checked < phase2 + 4) begin
      fail($sformatf("%0d log pages in 40,000 cycles after the stop", pages_checked - phase2));
    end
    drain_traffic();
    commit_pages = 0;
    dump_summaries = 0;
    dump_active <= 1'b1;
    @(posedge clk);
    flush_req <= 1'b1;
    waited = 0;
    while (!flush_done && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    if (!flush_done) fail("no flush_done after the stop");
    flush_req <= 1'b0;
    @(posedge clk);
    if (tb_durable_seq != delivered + seq_base - 1 || durable_seq != tb_durable_seq) begin
      fail($sformatf("after the flush the log is durable to %0d of %0d", tb_durable_seq,
                     delivered + seq_base - 1));
    end
    summary_req <= 1'b1;
    dump_summary_asked = 1;
    dump_summary_from = next_page_no;
    waited = 0;
    while (!summary_done && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    if (!summary_done) fail("no summary_done after the stop");
    summary_req <= 1'b0;
    @(posedge clk);
    commit_summary_sent = 1;
    commit_reason_sent  = 8'd2;
    commit_summary <= 1'b1;
    commit_reason <= 8'd2;
    commit_req <= 1'b1;
    waited = 0;
    while (!commit_done && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    if (!commit_done) fail("no commit_done after the stop");
    commit_req <= 1'b0;
    wait_cycles(5_000);
    if (commit_pages != 1 || dump_summaries != 1) begin
      fail($sformatf("dump after the stop wrote %0d commit and %0d summary pages", commit_pages,
                     dump_summaries));
    end
    if (lock_requests != phase1) fail("snapshot started after the stop");
    dump_active <= 1'b0;
    snap_stop <= 1'b0;

    $display("tb_jrnl: dump after the stop done at cycle %0d", cycle);

    // a full log: erases never complete and intake has no reserve of its own, so only the writer's
    // own limits keep room for the dump, which must still write every page
    apply_reset(4);
    write_errors = 0;
    read_errors  = 0;
    first_cycle_after_reset(1'b0);
    no_failures = 1;
    snap_interval = 32'($urandom_range(60, 20));
    traffic_on = 1'b1;
    // the superblocks behind the replay start are erased again after the mount before the block
    waited = 0;
    while (log_free <= 48 && waited < 400_000) begin
      @(posedge clk);
      waited++;
    end
    if (log_free <= 48) fail("the log was not reclaimed after the mount");
    log_reserve   = 24'(0);
    erase_blocked = 1;
    // the reserve reaches the hold through two registers
    wait_cycles(4);
    space_mode = 1;
    held_budget = $urandom_range(20, 5);
    held_first = held_budget;
    waited = 0;
    while (!hold_log && waited < 1_000_000) begin
      @(posedge clk);
      waited++;
    end
    if (!hold_log) fail("the log never filled with its erases blocked");
    if (!hold_relocation) fail("GC relocations not held with the log full and no reserve");
    // snapshots go on without records until only the dump's pages are left
    begin
      int unsigned quiet_cycles;
      int unsigned locks_at_hold;
      locks_at_hold = lock_requests;
      quiet_cycles = 0;
      waited = 0;
      while (quiet_cycles < 30_000 && waited < 1_000_000) begin
        @(posedge clk);
        waited++;
        quiet_cycles = (lock_req_valid || fop_req_valid || delta_valid || held_budget != 0) ? 0 : quiet_cycles + 1;
      end
      if (quiet_cycles < 30_000) fail("the writer did not come to rest with the log full");
      $display("tb_jrnl: log full, %0d free pages, %0d snapshots and %0d records after the hold",
               log_free, lock_requests - locks_at_hold, held_first);
    end
    traffic_on = 1'b0;
    wait_cycles(200);
    while (bevt_valid || inject_q.size() != 0) @(posedge clk);
    dump_active <= 1'b1;
    @(posedge clk);
    flush_req <= 1'b1;
    waited = 0;
    while (!flush_done && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    if (!flush_done) fail("no flush_done with the log full");
    flush_req <= 1'b0;
    @(posedge clk);
    if (tb_durable_seq != delivered + seq_base - 1)
      fail("records left behind by the flush of a full log");
    dump_summary_asked = 1;
    dump_summary_from  = next_page_no;
    summary_req <= 1'b1;
    waited = 0;
    while (!summary_done && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    if (!summary_done) fail("no summary_done with the log full");
    summary_req <= 1'b0;
    @(posedge clk);
    commit_summary_sent = 1;
    commit_reason_sent  = 8'd1;
    commit_summary <= 1'b1;
    commit_reason <= 8'd1;
    commit_req <= 1'b1;
    waited = 0;
    while (!commit_done && waited < 100_000) begin
      @(posedge clk);
      waited++;
    end
    if (!commit_done) fail("no commit_done with the log full");
    commit_req <= 1'b0;
    @(posedge clk);
    dump_active <= 1'b0;

    // a format starts the later phases on an empty log, since the full one cannot move its replay start
    apply_reset(4);
    format_flash();
    erase_blocked = 0;
    no_failures = 0;
    space_mode = 0;
    log_reserve = 24'(48);
    first_cycle_after_reset(1'b1);
    traffic_on = 1'b1;
    while (!anchor_durable) @(posedge clk);
    wait_cycles(20_000);

    // rewrite limit: the next page fails every time and the writer stops
    apply_reset(4);
    first_cycle_after_reset(1'b0);
    traffic_on = 1'b1;
    wait_cycles(20_000);
    limit_page = int'(expect_page_no);
    for (int s = 0; s < LOG_SBS; s++) begin
      limit_dies[s] = '0;
      anchor_ok_known[s] = '0;
    end
    limit_mode = 1'b1;
    waited = 0;
    while (!fatal && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    if (!fatal) fail("the rewrite limit did not make the writer fatal");
    // a request already being handed over when the limit is hit still completes
    wait_cycles(40);
    log_programs_after_fatal = 0;
    wait_cycles(5_000);
    if (log_programs_after_fatal != 0) fail("log programs after the rewrite limit");
    // the dies that failed the page reach an anchor, since no later log page can carry their records
    waited = 0;
    while (waited < 100_000 && !(anchor_inflight == 0 && limit_dies_known())) begin
      @(posedge clk);
      waited++;
    end
    if (!limit_dies_known())
      fail("no anchor after the rewrite limit names every die the page failed on");
    if (page_seen.exists(limit_page) && page_seen[limit_page].fails != REWRITE_LIMIT + 1) begin
      fail($sformatf(
           "page %0d failed %0d times before the writer stopped",
           limit_page,
           page_seen[limit_page].fails
           ));
    end

    // DRAM error on a snapshot read: the segment's page is never programmed and no later page follows it
    apply_reset(4);
    limit_mode = 1'b0;
    first_cycle_after_reset(1'b0);
    traffic_on = 1'b1;
    wait_cycles($urandom_range(20_000, 5_000));
    while (lock_state != LOCK_HELD) @(posedge clk);
    read_error_armed = 1;
    waited = 0;
    while (!fatal && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    if (!fatal) fail("a DRAM error on a snapshot read did not make the writer fatal");
    if (read_error_armed) fail("no snapshot read after the error was armed");
    waited = 0;
    while (lock_state != LOCK_FREE && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    if (lock_state != LOCK_FREE) fail("segment lock kept after a snapshot read error");
    waited = lock_requests;
    wait_cycles(40_000);
    if (lock_requests != waited) fail("snapshot started after a snapshot read error");
    if (snap_expect.size() == 0 || !snap_expect[snap_expect.size()-1].errored) begin
      fail("the snapshot with the read error was not the last one");
    end

    // DRAM error on a page buffer write: nothing is programmed after it
    apply_reset(4);
    read_errors = 0;
    first_cycle_after_reset(1'b0);
    traffic_on = 1'b1;
    wait_cycles($urandom_range(20_000, 5_000));
    write_error_armed = 1;
    waited = 0;
    while (!fatal && waited < 20_000) begin
      @(posedge clk);
      waited++;
    end
    if (!fatal) fail("a DRAM error on a page buffer write did not make the writer fatal");
    if (write_errors != 1) fail("no page buffer write after the error was armed");
    // a request already being handed over when the error returns still completes
    wait_cycles(40);
    programs_after_fatal = 0;
    wait_cycles(20_000);
    if (programs_after_fatal != 0) fail("log or anchor programs after a page buffer write error");

    $display(
        "tb_jrnl: %0d pages, %0d records, %0d segments, %0d summaries, %0d anchors (%0d pair changes, %0d full)",
        pages_checked, records_checked, segments_checked, summaries_checked, anchors_checked,
        rollovers, full_rollovers);
    $display("tb_jrnl: %0d pages failed at the rewrite limit, %0d failure bursts", limit_pages,
             bursts);
    $display("tb_jrnl: %0d full pages, %0d pages waited for their channel", full_pages,
             channel_waits);
    $display("tb_jrnl: %0d log programs, %0d failed, %0d anchor programs, %0d cycles",
             log_programs, log_failures, anchor_programs, cycle);
    if (full_rollovers == 0) fail("no rollover of a full anchor pair");
    if (relocation_free_cycles == 0) fail("GC relocations never free to start");
    if (full_pages == 0 || channel_waits == 0)
      fail("no full page or no page waited for its channel");
    if (limit_pages == 0 || bursts == 0)
      fail("no page failed at the rewrite limit or no back-to-back failures");
    if (segments_checked < 10 || records_checked < 1000) fail("too little traffic checked");
    if (errors == 0) begin
      $display("PASS tb_jrnl");
      $finish;
    end else begin
      $display("FAIL tb_jrnl: %0d errors", errors);
      $fatal(1, "tb_jrnl failed");
    end
  end

endmodule
