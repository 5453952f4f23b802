// log operations of interest to the log-space chains, as they reach and leave the channels
class ppl_log_space_tally extends ppl_flash_tally;
  int anchor_requests;
  int log_erase_requests;
  int log_erases_done;
  int log_programs_done;
  int edge_summary_page_no = -1;
  int newest_summary_requested = -1;
  int round_end_page_no = -1;
  int done_page_numbers[int];
  int fail_next_log_erase;
  int fail_next_log_page;
  int log_erase_fails;
  int hold_summary_after = -1;
  int held_summary = -1;

  int last_segment;

  function new(ppl_tb_config cfg, ppl_nand_array nand_array, virtual ppl_sys_if sys);
    super.new(cfg, nand_array, sys);
    last_segment = int'((cfg.geometry.lpas + cfg.geometry.segment_entries - 1) /
                        cfg.geometry.segment_entries) - 1;
  endfunction

  // pages first to last programmed
  function bit pages_done(int first, int last);
    for (int page_no = first; page_no <= last; page_no++) begin
      if (!done_page_numbers.exists(page_no)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  virtual function void noted(ppl_flash_record record);
    if (record.kind == LOG_PAGE && record.unit_list.size() == UNITS_PER_PAGE) begin
      bit [AXI_DATA_W-1:0] trailer = nand_array.dram.read_beat(
          (longint'(record.unit_list[UNITS_PER_PAGE-1].addr) << 12) + 126 * 32);
      if (trailer[31:0] == 32'h474c_5050 && trailer[39:32] == PG_SUMMARY &&
          int'(trailer[127:96]) > newest_summary_requested) begin
        newest_summary_requested = int'(trailer[127:96]);

        // the next summary is held at its channel, which the channel checks when it starts the program
        if (hold_summary_after >= 0 && held_summary < 0 &&
            newest_summary_requested > hold_summary_after) begin
          held_summary = newest_summary_requested;
          nand_array.hold_log_page = held_summary;
        end
      end
    end
    if (record.kind == LOG_PAGE && fail_next_log_page > 0) begin
      int die = int'(record.hdr.die);
      nand_array.log_fail_next[die] = nand_array.log_fail_next.exists(die) ?
          nand_array.log_fail_next[die] + 1 : 1;
      fail_next_log_page--;
      ppl_tb_report::info($sformatf("the log page program on die %0d, block %0d, page %0d will fail",
                                    die, record.hdr.block, record.hdr.page));
    end
    if (record.kind == ANCHOR_PAGE) begin
      anchor_requests++;
    end
    if (record.kind == ERASE && is_log_block(int'(record.hdr.block))) begin
      log_erase_requests++;

      // the die goes bad in the log superblock being reclaimed
      if (fail_next_log_erase > 0) begin
        int die = int'(record.hdr.die);
        nand_array.erase_fail_next[die] = nand_array.erase_fail_next.exists(die) ?
            nand_array.erase_fail_next[die] + 1 : 1;
        fail_next_log_erase--;
        ppl_tb_report::info($sformatf("the erase of log superblock %0d on die %0d will fail",
                                      record.hdr.block, die));
      end
    end
  endfunction

  virtual function void finished(ppl_flash_record record);
    if (record.kind == ERASE && is_log_block(int'(record.hdr.block))) begin
      log_erases_done++;
      log_erase_fails += record.result == FRES_FAIL;
    end
    if (record.kind == LOG_PAGE && record.result != FRES_FAIL) begin
      ppl_nand_page held = nand_array.readable_page(int'(record.hdr.die), int'(record.hdr.block),
                                                    int'(record.hdr.page));
      log_programs_done++;
      if (held != null) begin
        bit [AXI_DATA_W-1:0] beat = nand_array.unit_beat(held.unit_list[UNITS_PER_PAGE-1], 126);
        int page_no = int'(beat[127:96]);
        int segment = int'(beat[255:224]);
        done_page_numbers[page_no] = 1;
        if (beat[39:32] == PG_SUMMARY && int'(record.hdr.page) == int'(cfg.geometry.slc_pages) - 1) begin
          edge_summary_page_no = page_no;
        end
        if (beat[40] && segment == last_segment && page_no > edge_summary_page_no &&
            edge_summary_page_no >= 0) begin
          round_end_page_no = page_no;
        end
      end
    end
  endfunction
endclass

// power-cut chains of the log-space rule: each run formats or mounts, checks the replay window
// that the saved flash gives against the rule, and ends in a cut
virtual class ppl_test_log_space extends ppl_test_cut;
  localparam longint HOLD_LIMIT = 1_500_000;
  localparam longint FILL_LIMIT = 3_000_000;
  localparam int SNAP_RESET = 1024;

  // pages that may hold numbers beyond the durable page, one per page buffer
  localparam int NUMBERED_AHEAD = 16;

  ppl_log_space_tally tally;
  int log_reserve;
  int dump_pages = 5;
  int segments;
  int round_pages;
  int sb_positions;
  int window_limit;
  int widest_window;
  int lowest_free = 1 << 30;
  bit [31:0] snapshots_at_mount;

  function new(ppl_env env);
    super.new(env);
    log_reserve = cfg.log_reserve;
    void'($value$plusargs("log_reserve=%d", log_reserve));
    void'($value$plusargs("dump_pages=%d", dump_pages));
    segments = int'((cfg.geometry.lpas + cfg.geometry.segment_entries - 1) /
                    cfg.geometry.segment_entries);
    round_pages = segments + 1;
    sb_positions = int'(cfg.geometry.slc_pages) * cfg.dies;
    window_limit = round_pages + sb_positions;
    if (!$test$plusargs("watchdog=")) begin
      cfg.watchdog_cycles = 8_000_000;
    end
    tally = new(env.cfg, env.nand_array, env.sys);
    tally.attach();
  endfunction

  // window of the replayed flash
  function void check_window(string when);
    int unsigned start = ppl_log_anchor_start_page_no();
    int unsigned last = ppl_log_last_page_no();
    int window = int'(last - start) + 1;
    int unsnapped = ppl_log_segments_unsnapped();
    ppl_tb_report::info($sformatf(
                        "%s: replay window pages %0d to %0d (%0d pages), rule start %0d, newest summary %0d, %0d segments without a snapshot",
                        when,
                        start,
                        last,
                        window,
                        ppl_log_rule_start(start),
                        ppl_log_summary_page_no(),
                        unsnapped
                        ));
    ppl_tb_report::check(ppl_log_summary_seen() != 0, $sformatf(
                         "%s: no block summary in the replay window from page %0d", when, start));
    ppl_tb_report::check(start == 0 || unsnapped == 0, $sformatf(
                         "%s: %0d segments have no snapshot in the window from page %0d, which is not the format point",
                         when,
                         unsnapped,
                         start
                         ));
    if (window > widest_window) begin
      widest_window = window;
    end
  endfunction

  // snapshots since the mount began
  task snapshots_since(output int taken);
    bit [31:0] value;
    env.reg_read(CNT_SNAPSHOTS, value);
    taken = int'(value - snapshots_at_mount);
  endtask

  // format, or mount and check
  task start_log_run();
    bit [31:0] status;
    bit [31:0] free;
    int taken;
    runs = int'(ppl_model_note("runs"));
    ppl_model_note_set("runs", runs + 1);
    mounted_run = cfg.nand_load != "";
    host.run_tag = 16'(runs + 1);
    choose_energy();
    cfg.gc_watermark = 0;
    env.cycles(4);
    env.check_identity();
    env.configure();
    env.reg_write(LOG_RESERVE, log_reserve);
    if (snap_interval > 0) begin
      env.reg_write(SNAP_INTERVAL, snap_interval);
    end
    env.reg_read(CNT_SNAPSHOTS, snapshots_at_mount);
    if (!mounted_run) begin
      env.format();
      ppl_model_note_set("runs", runs + 1);
      check_free_pool(0);
      return;
    end
    mount_and_check();
    check_window($sformatf("run %0d", runs));
    if (env.cap.supply_lost) begin
      env.cycles(int'(cfg.watchdog_cycles));
    end

    // a mount sets MOUNTED only once the hold is low, after the snapshots at the reserve and the
    // erase that they allow
    env.reg_read(STATUS, status);
    env.reg_read(LOG_FREE, free);
    snapshots_since(taken);
    ppl_tb_report::info($sformatf("at MOUNTED LOG_FREE %0d, LOG_RESERVE %0d, STATUS %h, %0d snapshots",
                                  free, log_reserve, status, taken));
    ppl_tb_report::check((status & STATUS_HOLD_LOG_MASK) == 0 && int'(free) > log_reserve,
                         $sformatf("MOUNTED with LOG_FREE %0d at LOG_RESERVE %0d, STATUS %h", free,
                                   log_reserve, status));

    // the anchors that the mount wrote must keep a summary and every snapshot in the window
    replay_flash_now("flash after the mount");
  endtask

  // in a hold the snapshots that bring the oldest log superblock out of the window take the free
  // pages below the reserve, by the snapshot pages and summary, the records still to come and the
  // page of lag
  task sample_free(output bit [31:0] free, output bit [31:0] status, input bit in_hold = 0);
    int floor = in_hold ? log_reserve - (sb_positions < segments ? sb_positions : segments) -
        dump_pages - 2 : log_reserve - dump_pages;
    env.reg_read(LOG_FREE, free);
    env.reg_read(STATUS, status);
    if (int'(free) < lowest_free) begin
      lowest_free = int'(free);
    end
    ppl_tb_report::check(free > 0, "the log filled up");
    ppl_tb_report::check(int'(free) >= floor, $sformatf(
                         "LOG_FREE %0d, below %0d (LOG_RESERVE %0d less %s)",
                         free,
                         floor,
                         log_reserve,
                         in_hold ? "the snapshot pages of a hold, one dump and a page" : "one dump"
                         ));
  endtask

  // a snapshot of every segment
  task complete_round();
    bit [31:0] first;
    bit [31:0] taken;
    longint start = env.sys.cycle;
    env.reg_read(CNT_SNAPSHOTS, first);
    env.reg_write(SNAP_INTERVAL, 2);
    do begin
      writes(16, 0, 2);
      host.wait_idle(200_000);
      env.reg_read(CNT_SNAPSHOTS, taken);
    end while (int'(taken - first) < 2 * round_pages && env.sys.cycle - start < 1_000_000);
    env.reg_write(SNAP_INTERVAL, SNAP_RESET);
    ppl_tb_report::check(int'(taken - first) >= 2 * round_pages, $sformatf(
                         "%0d snapshots in %0d cycles of writes at SNAP_INTERVAL 2", taken - first,
                         env.sys.cycle - start));
  endtask

  // writes one at a time, each waiting until the page timer has closed the page of its commit,
  // until intake holds; at the reset interval no snapshot falls due, so the start stays put
  task fill_log(int stop_above, output bit [31:0] free);
    bit [31:0] status;
    bit [31:0] next_page;
    bit [31:0] closed;
    longint start = env.sys.cycle;
    longint waited;
    int pages = 0;
    env.reg_write(IDLE_TIMEOUT, 64);
    forever begin
      env.reg_read(LOG_FREE, free);
      env.reg_read(STATUS, status);
      if ((status & STATUS_HOLD_LOG_MASK) != 0 || int'(free) <= stop_above) begin
        break;
      end
      if (env.sys.cycle - start > FILL_LIMIT) begin
        ppl_tb_report::error($sformatf("LOG_FREE %0d after %0d cycles of single-record pages",
                                       free, env.sys.cycle - start));
        return;
      end
      env.reg_read(NEXT_PAGE_NO, next_page);
      write(int'(ppl_tb_random::below(span)), 0);
      waited = env.sys.cycle;
      do begin
        env.cycles(200);
        env.reg_read(NEXT_PAGE_NO, closed);
        env.reg_read(STATUS, status);
      end while (closed == next_page && (status & STATUS_HOLD_LOG_MASK) == 0 &&
                 env.sys.cycle - waited < 40_000);
      pages++;
    end
    env.reg_write(IDLE_TIMEOUT, cfg.idle_timeout);
    ppl_tb_report::info($sformatf("log filled to LOG_FREE %0d, STATUS %h, after %0d pages in %0d cycles",
                                  free, status, pages, env.sys.cycle - start));
  endtask

  // cut in the hold
  task cut_in_hold(int delay_max);
    bit [31:0] status;
    bit [31:0] free;
    bit [31:0] writes_before;
    bit [31:0] writes_now;
    env.reg_read(CNT_WRITES, writes_before);
    for (int k = 0; k < 8; k++) begin
      write(int'(ppl_tb_random::below(span)), k % 4);
    end
    env.cycles(ppl_tb_random::range(0, delay_max));
    sample_free(free, status, 1);
    env.reg_read(CNT_WRITES, writes_now);
    ppl_tb_report::info($sformatf("cut in the hold: LOG_FREE %0d, STATUS %h, %0d writes acknowledged since it began",
                                  free, status, writes_now - writes_before));
    if ((status & STATUS_HOLD_LOG_MASK) != 0) begin
      ppl_tb_report::check(writes_now == writes_before, $sformatf(
                           "CNT_WRITES rose from %0d to %0d while HOLD_LOG stayed high",
                           writes_before, writes_now));
    end
    cut();
  endtask

  // the anchor of highest number in superblock 0, parsed last so that the model holds its fields
  function bit newest_anchor();
    longint best = -1;
    bit [511:0] best_words;
    for (int die = 0; die < cfg.dies; die++) begin
      for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
        ppl_nand_page held = env.nand_array.readable_page(die, 0, page);
        bit [511:0] words;
        if (held == null || held.unit_list[0] == null) begin
          continue;
        end
        words = {env.nand_array.unit_beat(held.unit_list[0], 1),
                 env.nand_array.unit_beat(held.unit_list[0], 0)};
        if (ppl_log_anchor(words) != 0 && ppl_log_anchor_number() > best) begin
          best = ppl_log_anchor_number();
          best_words = words;
        end
      end
    end
    if (best < 0) begin
      return 0;
    end
    void'(ppl_log_anchor(best_words));
    return 1;
  endfunction

  // replay of the flash as it stands
  function void replay_flash_now(string when);
    ppl_cfg_t g = cfg.geometry;
    int window = int'(g.channels * (g.rewrite_limit + LOG_STOPS)) + 1;
    int start;
    void'(env.load_log());
    if (!newest_anchor()) begin
      ppl_tb_report::error($sformatf("%s: no valid anchor in flash", when));
      return;
    end
    start = ppl_log_anchor_start_position(int'(g.log_sb_first), int'(g.slc_pages), cfg.dies);
    void'(ppl_log_replay(ppl_log_anchor_start_page_no(), start, window,
                         ppl_log_anchor_start_page_no() == 0));
    check_window(when);
  endfunction

  // last run of a chain
  task final_run();
    env.read_back(0, span);
    for (int i = 0; i < OUTSIDE_READS; i++) begin
      host.read(span + int'(ppl_tb_random::below(int'(cfg.geometry.lpas) - span)));
    end
    host.wait_idle(400_000);
    env.scan_map();
    ppl_tb_report::info($sformatf("widest replay window seen: %0d pages, the limit is %0d",
                                  widest_window, window_limit));
    env.finish();
  endtask
endclass

// stops in a row: a format whose log is brought to the reserve and cut in the hold, then
// stops_before mounts each cut at the next mount step, stops_after mounts each cut after MOUNTED
// with no host command, and a last mount that reads back every LPA
class ppl_test_log_space_stop_run extends ppl_test_log_space;
  int stops_before = 7;
  int stops_after = 3;
  string steps[7] = '{"anchor", "fill", "pages", "replay", "counts", "reserve", "log_pages"};

  function new(ppl_env env);
    super.new(env);
    void'($value$plusargs("stops_before=%d", stops_before));
    void'($value$plusargs("stops_after=%d", stops_after));
  endfunction

  task body();
    bit [31:0] free;
    runs = int'(ppl_model_note("runs"));
    if (runs >= 1 && runs <= stops_before) begin
      mount_cut = steps[(runs-1)%7];
      mount_cut_delay = ppl_tb_random::range(0, 400);
    end
    start_log_run();
    if (!mounted_run) begin
      writes(200, 0, 4);
      host.wait_idle(400_000);
      complete_round();
      fill_log(0, free);
      cut_in_hold(4000);
    end
    if (runs <= stops_before + stops_after) begin
      env.cycles(ppl_tb_random::range(0, 2000));
      cut();
    end
    final_run();
  endtask
endclass

// stops during the snapshots that a mount takes at the reserve, one of them with a failed log page
// and one with a die that goes bad at the erase of a log superblock; the last mount completes
class ppl_test_log_space_snapshot_stops extends ppl_test_log_space;
  int stops = 2;
  int page_fail_run = 1;
  int erase_fail_run = 2;

  function new(ppl_env env);
    super.new(env);
    void'($value$plusargs("stops=%d", stops));
  endfunction

  // cut in the mount's snapshots
  task cut_in_mount_snapshots(longint start);
    bit [31:0] value;
    int pages = ppl_tb_random::range(1, 6);
    int first = tally.requests[ppl_flash_tally::LOG_PAGE];
    int taken;
    do begin
      env.cycles(4);
      snapshots_since(taken);
      env.reg_read(STATUS, value);
    end while ((taken == 0 || tally.requests[ppl_flash_tally::LOG_PAGE] - first < pages ||
                (runs == page_fail_run && tally.failed[ppl_flash_tally::LOG_PAGE] == 0) ||
                (runs == erase_fail_run && tally.log_erase_fails == 0)) &&
               (value & STATUS_MOUNTED_MASK) == 0 && env.sys.cycle - start < 4_000_000);
    if (runs == page_fail_run) begin
      ppl_tb_report::check(tally.failed[ppl_flash_tally::LOG_PAGE] > 0, $sformatf(
                           "no log page failed before the cut, STATUS %h", value));
    end
    if (runs == erase_fail_run) begin
      ppl_tb_report::check(tally.log_erase_fails > 0, $sformatf(
                           "no erase of a log superblock failed before the cut, STATUS %h", value));
    end
    ppl_tb_report::info($sformatf(
                        "cut %0d cycles into the mount after %0d log page requests and %0d snapshots, STATUS %h",
                        env.sys.cycle - start,
                        tally.requests[ppl_flash_tally::LOG_PAGE] - first,
                        taken,
                        value
                        ));
    if ((value & STATUS_MOUNTED_MASK) == 0 && taken > 0) begin
      ppl_model_note_set("snapshot_cuts", ppl_model_note("snapshot_cuts") + 1);
    end
    ppl_model_note_set("last_end", END_MOUNT_CUT);
    env.cut_power();
  endtask

  task body();
    bit [31:0] free;
    runs = int'(ppl_model_note("runs"));
    if (runs == 0) begin
      start_log_run();
      writes(200, 0, 4);
      host.wait_idle(400_000);
      complete_round();
      fill_log(0, free);
      cut_in_hold(4000);
    end
    if (runs == page_fail_run) begin
      tally.fail_next_log_page = 1;
    end
    if (runs == erase_fail_run) begin
      tally.fail_next_log_erase = 1;
    end
    if (runs <= stops) begin
      fork
        cut_in_mount_snapshots(env.sys.cycle);
      join_none
    end
    start_log_run();
    ppl_tb_report::check(ppl_model_note("snapshot_cuts") > 0, $sformatf(
                         "none of the %0d stops fell in the snapshots of a mount", stops));
    final_run();
  endtask
endclass

// a trim of every LPA, sent with the log a few pages above the reserve: the snapshots must go on
// through its range, so it completes and the hold ends; the next run cuts while a second one runs
class ppl_test_log_space_trim_span extends ppl_test_log_space;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task trim_everything(bit cut_inside);
    bit [31:0] status;
    bit [31:0] free;
    bit [31:0] first_snapshots;
    bit [31:0] snapshots;
    bit [31:0] trims;
    bit saw_hold = 0;
    longint start;
    for (int lpa = 0; lpa < span; lpa++) begin
      write(lpa, lpa % 4);
    end
    host.wait_idle(1_000_000);
    fill_log(log_reserve + 4, free);
    env.reg_read(CNT_SNAPSHOTS, first_snapshots);
    env.reg_write(TRIM_CHUNK, 256);
    host.trim(0, cfg.geometry.lpas);
    start = env.sys.cycle;
    do begin
      env.cycles(200);
      sample_free(free, status, 1);
      saw_hold |= (status & STATUS_HOLD_LOG_MASK) != 0;
      if (cut_inside && saw_hold && ppl_tb_random::chance(5)) begin
        ppl_tb_report::info($sformatf("cut inside the trim, LOG_FREE %0d", free));
        cut();
      end
    end while (host.in_flight > 0 && env.sys.cycle - start < HOLD_LIMIT);
    env.reg_read(CNT_SNAPSHOTS, snapshots);
    ppl_tb_report::info($sformatf(
                        "trim of %0d LPAs took %0d cycles, %0d snapshots, HOLD_LOG seen %0d, lowest LOG_FREE %0d",
                        cfg.geometry.lpas,
                        env.sys.cycle - start,
                        snapshots - first_snapshots,
                        saw_hold,
                        lowest_free
                        ));
    ppl_tb_report::check(host.in_flight == 0, $sformatf(
                         "the trim of every LPA has not completed after %0d cycles, LOG_FREE %0d, STATUS %h",
                         HOLD_LIMIT,
                         free,
                         status
                         ));
    ppl_tb_report::check(saw_hold, "the log never reached the reserve during the trim");
    ppl_tb_report::check(snapshots != first_snapshots, "no snapshot during the trim");
    env.reg_write(TRIM_CHUNK, cfg.trim_chunk);
  endtask

  task body();
    start_log_run();
    if (!mounted_run) begin
      complete_round();
      trim_everything(0);
      writes(64, 0, 4);
      host.wait_idle(400_000);
      cut();
    end
    if (runs == 1) begin
      env.read_back(0, span);
      trim_everything(1);
      cut();
    end
    final_run();
  endtask
endclass

// a snapshot page held at its channel while later snapshot pages complete: no anchor may start
// past the older snapshot of its segment, which the flash is replayed for before the cut
class ppl_test_log_space_snapshot_in_flight extends ppl_test_log_space;
  function new(ppl_env env);
    super.new(env);
  endfunction

  function int held_programs();
    int held = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      held += env.channels[c].held.size();
    end
    return held;
  endfunction

  task body();
    bit [31:0] next_page;
    bit [31:0] free;
    bit [31:0] status;
    longint start;
    int target;
    start_log_run();
    if (mounted_run) begin
      final_run();
      return;
    end
    complete_round();
    env.reg_write(SNAP_INTERVAL, 16);
    stream_count = 2;
    write_percent = 100;
    read_percent = 0;
    fork
      traffic();
    join_none
    // past the first log superblock, where a start that moves too early takes an anchor with it
    start = env.sys.cycle;
    target = sb_positions + round_pages + int'(ppl_tb_random::below(sb_positions));
    do begin
      env.cycles(64);
      env.reg_read(NEXT_PAGE_NO, next_page);
    end while (int'(next_page) < target && env.sys.cycle - start < 2_000_000);
    target = int'(next_page) + 2;
    env.nand_array.hold_log_page = target;
    start = env.sys.cycle;
    while (held_programs() == 0 && env.sys.cycle - start < 200_000) begin
      env.cycles(16);
    end
    ppl_tb_report::check(held_programs() > 0, $sformatf("log page %0d never reached a channel",
                                                        target));

    // later pages complete while the held one waits, until the writer runs out of page numbers
    env.cycles(ppl_tb_random::range(5_000, 40_000));
    sample_free(free, status);
    ppl_tb_report::info($sformatf(
                        "page %0d held for %0d cycles, %0d log pages done, %0d anchors requested, LOG_FREE %0d",
                        target,
                        env.sys.cycle - start,
                        tally.log_programs_done,
                        tally.anchor_requests,
                        free
                        ));
    replay_flash_now("with the snapshot page held");
    ppl_tb_report::check(ppl_log_last_page_no() < target, $sformatf(
                         "the log replays to page %0d past the held page %0d", ppl_log_last_page_no(),
                         target));

    // the dump must finish the held program, so it is let go at the cut
    env.nand_array.hold_log_page = -1;
    ppl_model_note_set("last_end", END_CUT);
    env.cut_power();
    for (int c = 0; c < CHANNELS; c++) begin
      env.channels[c].release_held();
    end
    env.cycles(int'(cfg.watchdog_cycles));
  endtask
endclass

// the first round after format: the reset interval keeps every segment without a snapshot, so
// intake must hold at the reserve plus one page per such segment; cuts follow in the hold and in
// the mount's snapshots, and the last mount reads back
class ppl_test_log_space_first_round extends ppl_test_log_space;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] free;
    bit [31:0] status;
    runs = int'(ppl_model_note("runs"));
    if (runs == 1) begin
      mount_cut = "log_pages";
    end
    start_log_run();
    if (!mounted_run) begin
      writes(100, 0, 4);
      host.wait_idle(400_000);
      fill_log(0, free);
      env.reg_read(STATUS, status);
      ppl_tb_report::check((status & STATUS_HOLD_LOG_MASK) != 0 &&
                           int'(free) <= log_reserve + segments + 1 &&
                           int'(free) >= log_reserve + segments - 1, $sformatf(
                           "first round: intake held at LOG_FREE %0d, STATUS %h; the reserve %0d plus %0d segments without a snapshot gives %0d",
                           free,
                           status,
                           log_reserve,
                           segments,
                           log_reserve + segments
                           ));
      cut_in_hold(20_000);
    end
    if (runs <= 2) begin
      env.cycles(ppl_tb_random::range(0, 2000));
      cut();
    end
    final_run();
  endtask
endclass

// a summary page in the last row of a log superblock, and the next summary held at its channel
// while the round after the first one completes: the durable log from the newest anchor must still
// hold a summary, before the cut and after the next mount
class ppl_test_log_space_summary_edge extends ppl_test_log_space;
  localparam longint EDGE_LIMIT = 3_000_000;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    longint start;
    int summary;
    start_log_run();
    if (mounted_run) begin
      final_run();
      return;
    end
    env.reg_write(SNAP_INTERVAL, 8);
    stream_count = 2;
    write_percent = 100;
    read_percent = 0;
    fork
      traffic();
    join_none
    start = env.sys.cycle;
    while (tally.edge_summary_page_no < sb_positions + round_pages &&
           env.sys.cycle - start < EDGE_LIMIT) begin
      env.cycles(16);
    end
    summary = tally.edge_summary_page_no;
    ppl_tb_report::check(summary >= sb_positions + round_pages, $sformatf(
                         "no summary page past the first log superblock landed in the last row of one in %0d cycles",
                         EDGE_LIMIT));
    tally.hold_summary_after = summary;
    while (tally.held_summary < 0 && env.sys.cycle - start < EDGE_LIMIT) begin
      env.cycles(16);
    end
    ppl_tb_report::check(tally.held_summary >= 0, $sformatf(
                         "no summary after page %0d was requested", summary));

    // pages before the held summary done
    while (!tally.pages_done(summary, tally.held_summary - 1) && env.sys.cycle - start < EDGE_LIMIT) begin
      env.cycles(16);
    end
    env.cycles(ppl_tb_random::range(10_000, 40_000));
    ppl_tb_report::info($sformatf(
                        "summary page %0d in the last row, summary page %0d held, %0d anchors and %0d log erases requested",
                        summary, tally.held_summary, tally.anchor_requests, tally.log_erase_requests));
    replay_flash_now("with the next summary held");
    ppl_tb_report::check(ppl_log_summary_page_no() == summary, $sformatf(
                         "the newest summary replayed is page %0d, not the last-row summary %0d",
                         ppl_log_summary_page_no(), summary));

    // the dump must finish the held program, so it is let go at the cut
    env.nand_array.hold_log_page = -1;
    ppl_model_note_set("last_end", END_CUT);
    env.cut_power();
    for (int c = 0; c < CHANNELS; c++) begin
      env.channels[c].release_held();
    end
    env.cycles(int'(cfg.watchdog_cycles));
  endtask
endclass

// a cut while an anchor program is at a channel, then one while a log superblock that left the
// window is being erased; the last mount reads back
class ppl_test_log_space_anchor_cut extends ppl_test_log_space;
  localparam longint EVENT_LIMIT = 3_000_000;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    longint start;
    int anchors;
    int erases;
    start_log_run();
    if (runs >= 2) begin
      final_run();
      return;
    end
    env.reg_write(SNAP_INTERVAL, 8);
    stream_count = 2;
    write_percent = 100;
    read_percent = 0;
    env.cycles(1000);
    anchors = tally.anchor_requests;
    erases = tally.log_erase_requests;
    fork
      traffic();
    join_none
    start = env.sys.cycle;
    if (runs == 0) begin
      while (tally.anchor_requests == anchors && env.sys.cycle - start < EVENT_LIMIT) begin
        env.cycles(1);
      end
      ppl_tb_report::check(tally.anchor_requests > anchors, "no anchor was written");
      env.cycles(ppl_tb_random::range(0, cfg.t_prog_slc));
      ppl_tb_report::info($sformatf("cut with an anchor program %0d at the channels",
                                    tally.outstanding[ppl_flash_tally::ANCHOR_PAGE]));
    end else begin
      while (tally.log_erase_requests == erases && env.sys.cycle - start < EVENT_LIMIT) begin
        env.cycles(1);
      end
      ppl_tb_report::check(tally.log_erase_requests > erases, "no log superblock was erased");
      env.cycles(ppl_tb_random::range(0, cfg.t_erase));
      ppl_tb_report::info($sformatf("cut with %0d erases at the channels",
                                    tally.outstanding[ppl_flash_tally::ERASE]));
    end
    cut();
  endtask
endclass

// traffic with a snapshot in every page: the free pages never fall below the reserve less one
// dump, and the window from the newest anchor never exceeds one round and one log superblock,
// with the pages numbered ahead of the durable page while it runs
class ppl_test_log_space_window extends ppl_test_log_space;
  int window_cycles = 300_000;
  int sample_cycles = 5_000;

  function new(ppl_env env);
    super.new(env);
    void'($value$plusargs("window_cycles=%d", window_cycles));
  endfunction

  task body();
    bit [31:0] next_page;
    bit [31:0] free;
    bit [31:0] status;
    longint start;
    int running;
    int widest_running = 0;
    start_log_run();
    if (mounted_run) begin
      ppl_tb_report::check(widest_window <= window_limit, $sformatf(
                           "replay window of %0d pages, above one round and one log superblock (%0d)",
                           widest_window, window_limit));
      final_run();
      return;
    end
    env.reg_write(SNAP_INTERVAL, 16);
    stream_count = 4;
    write_percent = 100;
    read_percent = 0;
    fork
      traffic();
    join_none
    start = env.sys.cycle;
    while (env.sys.cycle - start < window_cycles) begin
      env.cycles(sample_cycles);
      sample_free(free, status);
      env.reg_read(NEXT_PAGE_NO, next_page);
      ppl_log_reset(int'(cfg.geometry.lpas), int'(cfg.geometry.segment_entries),
                    int'(cfg.geometry.superblocks), int'(cfg.geometry.log_sb_count) * sb_positions);
      if (newest_anchor()) begin
        running = int'(next_page) - int'(ppl_log_anchor_start_page_no());
        if (running > widest_running) begin
          widest_running = running;
        end
        ppl_tb_report::check(running <= window_limit + NUMBERED_AHEAD, $sformatf(
                             "NEXT_PAGE_NO %0d, the newest anchor starts at page %0d: %0d pages, above one round, one log superblock and %0d numbered ahead",
                             next_page,
                             ppl_log_anchor_start_page_no(),
                             running,
                             NUMBERED_AHEAD
                             ));
      end
    end
    ppl_tb_report::info($sformatf(
                        "log window while running: widest %0d pages from the newest anchor to NEXT_PAGE_NO, limit %0d plus %0d; lowest LOG_FREE %0d, LOG_RESERVE %0d; %0d log pages, %0d with a segment, %0d anchors",
                        widest_running,
                        window_limit,
                        NUMBERED_AHEAD,
                        lowest_free,
                        log_reserve,
                        tally.log_programs_done,
                        tally.snapshot_pages.size(),
                        tally.anchor_requests
                        ));
    cut();
  endtask
endclass

// log pages by number and position, with the failures and holds that the model cases put on them
class ppl_log_case_tally extends ppl_flash_tally;
  int fail_page_no = -1;
  int failed_page_no = -1;
  int failed_block = -1;
  int failed_position = -1;
  int hold_on_failure;
  bit hold_after_next;
  int next_held_from = -1;
  bit fail_at_edge;
  int edge_die;
  int edge_after;
  int block_of_page[int];
  int rewrite_position = -1;
  int held_position = -1;
  bit fail_after_summary;
  bit summary_seen;
  int highest_requested = -1;
  int pages_done;
  int page_of_record[ppl_flash_record];

  function new(ppl_tb_config cfg, ppl_nand_array nand_array, virtual ppl_sys_if sys);
    super.new(cfg, nand_array, sys);
  endfunction

  function int position(fl_req_hdr_t hdr);
    return ((int'(hdr.block) - int'(cfg.geometry.log_sb_first)) * int'(cfg.geometry.slc_pages) +
            int'(hdr.page)) * cfg.dies + int'(hdr.die);
  endfunction

  virtual function void noted(ppl_flash_record record);
    bit [AXI_DATA_W-1:0] trailer;
    int page_no;
    if (record.kind != LOG_PAGE || record.unit_list.size() != UNITS_PER_PAGE) begin
      return;
    end
    trailer = nand_array.dram.read_beat(
        (longint'(record.unit_list[UNITS_PER_PAGE-1].addr) << 12) + 126 * 32);
    if (trailer[31:0] != 32'h474c_5050) begin
      return;
    end
    page_no = int'(trailer[127:96]);
    page_of_record[record] = page_no;
    if (page_no > highest_requested) begin
      highest_requested = page_no;
    end

    if (page_no == nand_array.hold_log_page && held_position < 0) begin
      held_position = position(record.hdr);
    end
    if (page_no == failed_page_no && rewrite_position < 0) begin
      rewrite_position = position(record.hdr);
    end

    // the snapshot right after a summary
    if (fail_after_summary && summary_seen && trailer[40]) begin
      fail_after_summary = 0;
      fail_page_no = page_no;
      nand_array.log_fail_page[page_no] = 1;
      ppl_tb_report::info($sformatf("snapshot page %0d, after the summary, will fail", page_no));
    end
    summary_seen = trailer[39:32] == PG_SUMMARY;

    // the first log page goes through and every later one is held
    if (hold_after_next) begin
      hold_after_next = 0;
      next_held_from = page_no + 1;
      nand_array.hold_log_from = page_no + 1;
      ppl_tb_report::info($sformatf("log page %0d goes through, pages from %0d on are held", page_no,
                                    page_no + 1));
    end

    // a snapshot page in the last row of a log superblock, with later positions left in that row
    if (fail_at_edge && trailer[40] && page_no > edge_after && is_log_block(int'(record.hdr.block)) &&
        int'(record.hdr.page) == int'(cfg.geometry.slc_pages) - 1 && int'(record.hdr.die) == edge_die) begin
      fail_at_edge = 0;
      fail_page_no = page_no;
      nand_array.log_fail_page[page_no] = 1;
      nand_array.hold_log_page = page_no;
      ppl_tb_report::info($sformatf("snapshot page %0d at die %0d, row %0d of log superblock %0d is held and will fail",
                                    page_no, record.hdr.die, record.hdr.page, record.hdr.block));
    end
  endfunction

  virtual function void finished(ppl_flash_record record);
    int page_no;
    if (record.kind != LOG_PAGE || !page_of_record.exists(record)) begin
      return;
    end
    page_no = page_of_record[record];
    page_of_record.delete(record);
    if (record.result == FRES_FAIL) begin
      if (page_no == fail_page_no && failed_page_no < 0) begin
        failed_page_no = page_no;
        failed_block = int'(record.hdr.block);
        failed_position = position(record.hdr);

        // the hold is in place before the block sees the failed status, so its rewrite is caught
        if (hold_on_failure == 1) begin
          nand_array.hold_log_page = page_no;
        end else if (hold_on_failure == 2) begin
          nand_array.hold_log_from = page_no;
        end
        ppl_tb_report::info($sformatf("log page %0d failed at position %0d", page_no,
                                      failed_position));
      end
      return;
    end
    pages_done++;
    block_of_page[page_no] = int'(record.hdr.block);
  endfunction
endclass

// the model cases of the log-space rule, each with stops that are resets without a dump, so that
// the pages in flight are torn
virtual class ppl_test_log_case extends ppl_test_discarded_page_later_mount;
  ppl_log_case_tally tally;
  int lpas;
  int log_positions;

  function new(ppl_env env);
    super.new(env);
    lpas = int'(cfg.geometry.lpas);
    log_positions = int'(cfg.geometry.log_sb_count * cfg.geometry.slc_pages) * cfg.dies;
    if (!$test$plusargs("watchdog=")) begin
      cfg.watchdog_cycles = 6_000_000;
    end
    tally = new(env.cfg, env.nand_array, env.sys);
    tally.attach();
  endfunction

  // log page fields of a flash page, or 0 if it holds none
  function bit page_fields(ppl_nand_page held, output int unsigned mount, output int page_no);
    bit [AXI_DATA_W-1:0] trailer;
    if (held == null || held.unit_list[UNITS_PER_PAGE-1] == null) begin
      return 0;
    end
    trailer = env.nand_array.unit_beat(held.unit_list[UNITS_PER_PAGE-1], 126);
    if (trailer[31:0] != 32'h474c_5050) begin
      return 0;
    end
    mount = int'(trailer[95:64]);
    page_no = int'(trailer[127:96]);
    return 1;
  endfunction

  // log position of a readable page, or -1
  function int position_of(int unsigned mount, int page_no);
    for (int sb = 0; sb < int'(cfg.geometry.log_sb_count); sb++) begin
      for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
        for (int die = 0; die < cfg.dies; die++) begin
          int unsigned held_mount;
          int held_no;
          if (page_fields(env.nand_array.readable_page(die, int'(cfg.geometry.log_sb_first) + sb, page),
                          held_mount, held_no) && held_mount == mount && held_no == page_no) begin
            return (sb * int'(cfg.geometry.slc_pages) + page) * cfg.dies + die;
          end
        end
      end
    end
    return -1;
  endfunction

  // single-record pages at the reset snapshot interval until intake holds
  task fill_to_hold(output bit [31:0] free);
    bit [31:0] status;
    bit [31:0] next_page;
    bit [31:0] closed;
    longint start = env.sys.cycle;
    longint waited;
    env.reg_write(SNAP_INTERVAL, 1024);
    env.reg_write(IDLE_TIMEOUT, 64);
    forever begin
      env.reg_read(LOG_FREE, free);
      env.reg_read(STATUS, status);
      if ((status & STATUS_HOLD_LOG_MASK) != 0) begin
        break;
      end
      if (env.sys.cycle - start > 3_000_000) begin
        ppl_tb_report::error($sformatf("intake not held after %0d cycles, LOG_FREE %0d",
                                       env.sys.cycle - start, free));
        return;
      end
      env.reg_read(NEXT_PAGE_NO, next_page);
      write(32 * int'(ppl_tb_random::below(lpas / 32)), 0);
      waited = env.sys.cycle;
      do begin
        env.cycles(200);
        env.reg_read(NEXT_PAGE_NO, closed);
        env.reg_read(STATUS, status);
      end while (closed == next_page && (status & STATUS_HOLD_LOG_MASK) == 0 &&
                 env.sys.cycle - waited < 40_000);
    end
    env.reg_write(IDLE_TIMEOUT, cfg.idle_timeout);
    ppl_tb_report::info($sformatf("intake held at LOG_FREE %0d after %0d cycles", free,
                                  env.sys.cycle - start));
  endtask

  // snapshots of every segment, twice
  task snapshot_round();
    bit [31:0] first;
    bit [31:0] taken;
    int round = int'(cfg.geometry.lpas / cfg.geometry.segment_entries) + 1;
    longint start = env.sys.cycle;
    env.reg_read(CNT_SNAPSHOTS, first);
    env.reg_write(SNAP_INTERVAL, 2);
    do begin
      for (int k = 0; k < 16; k++) begin
        write(32 * int'(ppl_tb_random::below(lpas / 32)), k % 4);
      end
      host.wait_idle(200_000);
      env.reg_read(CNT_SNAPSHOTS, taken);
    end while (int'(taken - first) < 2 * round && env.sys.cycle - start < 1_000_000);
    ppl_tb_report::check(int'(taken - first) >= 2 * round, $sformatf(
                         "%0d snapshots in %0d cycles at SNAP_INTERVAL 2", taken - first,
                         env.sys.cycle - start));
  endtask

  // a reset with the held pages torn and the holds lifted
  task stop(string when);
    int held = held_programs();
    tear_held();
    env.nand_array.hold_log_page = -1;
    env.nand_array.hold_log_from = -1;
    ppl_tb_report::info($sformatf("%s: reset with %0d log pages torn", when, held));
    watching = 0;
    env.reset_dut(8, 0);
    env.configure();
  endtask

  // the mount's view at MOUNTED
  task check_mounted(string when);
    bit [31:0] status;
    bit [31:0] free;
    bit [31:0] reserve;
    env.reg_read(STATUS, status);
    env.reg_read(LOG_FREE, free);
    env.reg_read(LOG_RESERVE, reserve);
    ppl_tb_report::info($sformatf("%s: STATUS %h, LOG_FREE %0d, LOG_RESERVE %0d", when, status, free,
                                  reserve));
    ppl_tb_report::check((status & STATUS_MOUNTED_MASK) != 0 && (status & STATUS_HOLD_LOG_MASK) == 0 &&
                         free > reserve, $sformatf(
                         "%s: STATUS %h, LOG_FREE %0d at LOG_RESERVE %0d", when, status, free, reserve));
  endtask
endclass

// a snapshot page that fails in the last row of a log superblock, held until the later pages of
// that row are issued, so its rewrite lands in the next superblock after a page numbered later; no anchor
// may start past a page numbered at or after its start while the start moves on past both
// superblocks, and a reset and a mount recover every LPA
class ppl_test_log_space_rewrite_behind_start extends ppl_test_log_case;
  int anchors_checked;

  function new(ppl_env env);
    super.new(env);
  endfunction

  // the newest anchor's start position against the pages behind it: going back from the start up to
  // the first position not programmed since its erase, no page may be numbered at or after the start
  function void check_anchor_start(string when);
    ppl_anchor_copy copies[$];
    ppl_anchor_copy best;
    ppl_nand_page held;
    int start_position;
    read_anchors(copies);
    best = newest(copies);
    if (best == null) begin
      ppl_tb_report::error($sformatf("%s: no anchor in flash", when));
      return;
    end
    held = env.nand_array.readable_page(best.die, 0, best.page);
    void'(ppl_log_anchor({env.nand_array.unit_beat(held.unit_list[0], 1),
                          env.nand_array.unit_beat(held.unit_list[0], 0)}));
    start_position = ppl_log_anchor_start_position(int'(cfg.geometry.log_sb_first),
                                                   int'(cfg.geometry.slc_pages), cfg.dies);
    for (int back = 1; back < log_positions; back++) begin
      int position = (start_position - back + log_positions) % log_positions;
      int blk = int'(cfg.geometry.log_sb_first) + position / (int'(cfg.geometry.slc_pages) * cfg.dies);
      int page = (position / cfg.dies) % int'(cfg.geometry.slc_pages);
      int die = position % cfg.dies;
      int unsigned mount;
      int page_no;
      if (!env.nand_array.blocks.exists(env.nand_array.key(die, blk)) ||
          !env.nand_array.blocks[env.nand_array.key(die, blk)].pages.exists(page)) begin
        break;
      end
      if (page_fields(env.nand_array.readable_page(die, blk, page), mount, page_no)) begin
        ppl_tb_report::check(page_no < int'(best.start_page_no), $sformatf(
                             "%s: anchor %0d starts at page %0d, position %0d, but page %0d lies behind it at position %0d",
                             when,
                             best.number,
                             best.start_page_no,
                             start_position,
                             page_no,
                             position
                             ));
      end
    end
    anchors_checked++;
  endfunction

  // the failing page is let go once the rest of its row is issued, so that its rewrite has to
  // open the next superblock
  task release_at_edge();
    longint held_since;
    while (tally.fail_page_no < 0 || held_programs() == 0) begin
      env.cycles(16);
    end
    held_since = env.sys.cycle;
    while (tally.highest_requested < tally.fail_page_no + 2 && env.sys.cycle - held_since < 100_000) begin
      env.cycles(16);
    end
    ppl_tb_report::info($sformatf("page %0d let go after %0d cycles, page %0d requested",
                                  tally.fail_page_no, env.sys.cycle - held_since,
                                  tally.highest_requested));
    env.nand_array.hold_log_page = -1;
    release_programs();
  endtask

  function int newest_anchor_start();
    ppl_anchor_copy copies[$];
    ppl_anchor_copy best;
    read_anchors(copies);
    best = newest(copies);
    return best == null ? -1 : int'(best.start_page_no);
  endfunction

  task body();
    longint start;
    int n;
    int anchor;
    int round = int'(cfg.geometry.lpas / cfg.geometry.segment_entries) + 1;

    env.bring_up();
    start_protocol_watch();
    for (int k = 0; k < lpas / 32; k++) begin
      write(32 * k, k % 4);
    end
    env.drain(1_000_000);
    snapshot_round();

    // snapshots back to back until the failure and two rounds past it
    tally.edge_die = cfg.dies - 3;
    tally.edge_after = round;
    tally.fail_at_edge = 1;
    fork
      release_at_edge();
    join_none
    start = env.sys.cycle;
    do begin
      for (int k = 0; k < 16; k++) begin
        write(32 * int'(ppl_tb_random::below(lpas / 32)), k % 4);
      end
      host.wait_idle(200_000);
      check_anchor_start("while writing");
    end while ((tally.failed_page_no < 0 || !tally.block_of_page.exists(tally.failed_page_no)) &&
               env.sys.cycle - start < 2_000_000);
    n = tally.failed_page_no;
    ppl_tb_report::check(n >= 0 && tally.block_of_page.exists(n), $sformatf(
                         "no snapshot page failed and was rewritten at the edge of a log superblock in %0d cycles",
                         env.sys.cycle - start));
    if (n < 0 || !tally.block_of_page.exists(n)) begin
      finish_checks("after the writes", 0, lpas);
      return;
    end
    ppl_tb_report::info($sformatf("page %0d failed in superblock %0d and was rewritten in superblock %0d; page %0d is in superblock %0d",
                                  n, tally.failed_block, tally.block_of_page[n], n + 1,
                                  tally.block_of_page.exists(n + 1) ? tally.block_of_page[n + 1] : -1));
    ppl_tb_report::check(tally.block_of_page[n] != tally.failed_block &&
                         tally.block_of_page.exists(n + 1) &&
                         tally.block_of_page[n + 1] == tally.failed_block, $sformatf(
                         "the rewrite of page %0d did not land in the next superblock behind page %0d",
                         n, n + 1));
    start = env.sys.cycle;
    do begin
      for (int k = 0; k < 16; k++) begin
        write(32 * int'(ppl_tb_random::below(lpas / 32)), k % 4);
      end
      host.wait_idle(200_000);
      check_anchor_start("after the rewrite");
      anchor = newest_anchor_start();
    end while (anchor <= n + 1 && env.sys.cycle - start < 2_000_000);
    ppl_tb_report::info($sformatf("the newest anchor starts at page %0d after %0d cycles, %0d log pages requested",
                                  anchor, env.sys.cycle - start, tally.highest_requested));
    ppl_tb_report::check(anchor > n + 1, $sformatf(
                         "the anchors' start stayed at page %0d, not past page %0d", anchor, n + 1));
    env.reg_write(SNAP_INTERVAL, 1024);
    env.drain(1_000_000);
    settle_log();
    check_anchor_start("with the log settled");
    ppl_tb_report::info($sformatf("%0d anchor checks", anchors_checked));

    remount("mount after the rewrite behind the start");
    finish_checks("after the mount", 0, lpas);
  endtask
endclass

// page n fails and its rewrite is torn by a reset while later pages complete; the first mount ends
// the log before n and writes its pages past every discarded position, and a second reset's mount
// must still find them
class ppl_test_remount_lookahead_discarded_pages extends ppl_test_log_case;
  localparam int LPAS_WRITTEN = 256;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] next_page;
    bit [31:0] mount_end;
    int unsigned first_mount;
    int unsigned old_mount;
    int n;
    int gap;
    int old_end;
    int new_first;
    int lookahead = int'(cfg.geometry.channels * (LOG_STOPS + cfg.geometry.rewrite_limit)) + 1;
    longint start;

    cfg.snap_interval = 2;
    env.bring_up();
    start_protocol_watch();
    for (int lpa = 0; lpa < LPAS_WRITTEN; lpa++) begin
      write(lpa, 0);
    end
    env.drain(1_000_000);
    settle_log();

    // page n fails once and its rewrite is held, while the writer goes on over the other channels
    env.reg_read(NEXT_PAGE_NO, next_page);
    n = int'(next_page) - 1;
    env.nand_array.log_fail_page[n] = 1;
    tally.fail_page_no = n;
    tally.hold_on_failure = 1;
    for (int lpa = 0; lpa < LPAS_WRITTEN; lpa++) begin
      write(lpa, 1);
    end
    host.wait_idle(400_000);
    start = env.sys.cycle;
    while ((held_programs() == 0 || pages_of_mount(1, n + 2) < 2) && env.sys.cycle - start < 200_000) begin
      env.cycles(500);
    end
    ppl_tb_report::check(tally.failed_page_no == n && held_programs() > 0, $sformatf(
                         "page %0d: failed %0d, %0d programs held", n, tally.failed_page_no == n,
                         held_programs()));
    ppl_tb_report::info($sformatf("page %0d failed, its rewrite held, %0d later pages in flash", n,
                                  pages_of_mount(1, n + 1)));
    ppl_tb_report::check(pages_of_mount(1, n + 1) > 0, $sformatf(
                         "no page past page %0d in flash at the reset", n));

    // the writer waits at the held channel, so one page at most on each other channel
    if (tally.rewrite_position >= 0) begin
      int next_position = tally.rewrite_position + cfg.dies;
      int blk = int'(cfg.geometry.log_sb_first) + next_position / (int'(cfg.geometry.slc_pages) * cfg.dies);
      int page = (next_position / cfg.dies) % int'(cfg.geometry.slc_pages);
      int die = next_position % cfg.dies;
      ppl_tb_report::check(!env.nand_array.blocks.exists(env.nand_array.key(die, blk)) ||
                           !env.nand_array.blocks[env.nand_array.key(die, blk)].pages.exists(page),
                           $sformatf("position %0d, next on the channel of the held rewrite at %0d, was programmed",
                                     next_position, tally.rewrite_position));
    end
    ppl_tb_report::check(tally.rewrite_position >= 0 && pages_of_mount(1, n + 1) <= int'(cfg.geometry.channels) - 1,
                         $sformatf("rewrite of page %0d at position %0d, %0d pages numbered past it",
                                   n, tally.rewrite_position, pages_of_mount(1, n + 1)));
    stop("rewrite torn");

    // the first mount ends the log at n - 1 and its pages become durable
    env.mount();
    settle_log();
    check_replay_equals_map("first mount");
    watching = 1;
    for (int lpa = 0; lpa < 32; lpa++) begin
      write(lpa, 2);
    end
    env.drain(1_000_000);
    settle_log();
    env.reg_read(NEXT_PAGE_NO, mount_end);
    old_mount = 1;
    first_mount = 2;
    old_end = position_of(old_mount, n - 1);
    new_first = position_of(first_mount, n);
    gap = (new_first - old_end - 1 + log_positions) % log_positions;
    ppl_tb_report::info($sformatf(
                        "page %0d at position %0d, the first mount's page %0d at position %0d: %0d positions between, lookahead %0d; the first mount's log ends at page %0d",
                        n - 1, old_end, n, new_first, gap, lookahead, mount_end - 1));
    ppl_tb_report::check(old_end >= 0 && new_first >= 0, $sformatf(
                         "page %0d of the format at position %0d, page %0d of the first mount at position %0d",
                         n - 1, old_end, n, new_first));

    // a reset with the log quiet; the mount must replay the first mount's pages
    watching = 0;
    env.reset_dut(8, 0);
    env.configure();
    env.mount();
    settle_log();
    env.reg_read(NEXT_PAGE_NO, next_page);
    ppl_tb_report::check(next_page > mount_end - 1, $sformatf(
                         "the second mount continues at page %0d, below the first mount's last page %0d",
                         next_page - 1, mount_end - 1));
    check_replay_equals_map("second mount");
    watching = 1;
    finish_checks("after the second mount", 0, LPAS_WRITTEN);
  endtask
endclass

// intake at the hold with the reset LOG_RESERVE; a log page fails, its rewrite and the next pages
// are torn by a reset, the mount's pages after its first are torn by a second reset, and the last
// mount must set MOUNTED above the reserve and read back every LPA
class ppl_test_log_space_two_resets_after_bad_die extends ppl_test_log_case;
  localparam int RESERVE_AT_RESET = 62;
  int resets = 2;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] reserve;
    bit [31:0] free;
    bit [31:0] status;
    bit [31:0] next_page;
    int n = -1;
    int done_before;
    longint start;

    env.cycles(4);
    env.reg_read(LOG_RESERVE, reserve);
    ppl_tb_report::check(reserve == RESERVE_AT_RESET, $sformatf(
                         "LOG_RESERVE resets to %0d, the registers document gives %0d", reserve,
                         RESERVE_AT_RESET));
    cfg.log_reserve = int'(reserve);
    env.bring_up();
    start_protocol_watch();
    for (int k = 0; k < lpas / 32; k++) begin
      write(32 * k, k % 4);
    end
    env.drain(1_000_000);
    snapshot_round();
    fill_to_hold(free);

    // the next page of the snapshots at the hold fails and marks its die bad in that superblock
    env.reg_read(STATUS, status);
    env.reg_read(NEXT_PAGE_NO, next_page);
    ppl_tb_report::check((status & STATUS_HOLD_LOG_MASK) != 0, $sformatf(
                         "intake not held when the failure is placed, STATUS %h, LOG_FREE %0d",
                         status, free));
    tally.hold_on_failure = 2;
    if (resets == 2) begin
      n = int'(next_page) + 1;
      env.nand_array.log_fail_page[n] = 1;
      tally.fail_page_no = n;
    end else begin
      tally.fail_after_summary = 1;
    end
    start = env.sys.cycle;
    while ((tally.failed_page_no < 0 || held_programs() < resets) && env.sys.cycle - start < 400_000) begin
      env.cycles(100);
    end
    env.cycles(2000);
    n = tally.fail_page_no;
    ppl_tb_report::check(n >= 0 && tally.failed_page_no == n && held_programs() >= resets, $sformatf(
                         "page %0d: failed %0d, %0d pages in flight at the first reset", n,
                         tally.failed_page_no == n, held_programs()));
    stop("first reset");
    if (resets == 1) begin
      last_mount();
      return;
    end

    // the mount's first log page completes and the next ones are torn
    done_before = tally.pages_done;
    tally.hold_after_next = 1;
    env.reg_write(CTRL, CTRL_MOUNT_MASK);
    start = env.sys.cycle;
    do begin
      env.cycles(100);
      env.reg_read(STATUS, status);
    end while ((held_programs() < 2 || tally.pages_done == done_before) &&
               (status & STATUS_MOUNTED_MASK) == 0 && env.sys.cycle - start < 1_000_000);
    env.cycles(2000);
    ppl_tb_report::check(tally.pages_done > done_before && held_programs() >= 1 &&
                         (status & STATUS_MOUNTED_MASK) == 0, $sformatf(
                         "first mount: %0d log pages done, %0d in flight, STATUS %h at the second reset",
                         tally.pages_done - done_before, held_programs(), status));
    tally.hold_after_next = 0;
    stop("second reset");
    last_mount();
  endtask

  task last_mount();
    bit [31:0] first;
    bit [31:0] last;
    env.reg_read(CNT_SNAPSHOTS, first);
    env.mount(4_000_000);
    env.reg_read(CNT_SNAPSHOTS, last);
    ppl_tb_report::info($sformatf("%0d snapshots in the last mount", last - first));
    check_mounted("last mount");
    settle_log();
    check_replay_equals_map("last mount");
    watching = 1;
    finish_checks("after the last mount", 0, lpas);
  endtask
endclass

// intake at the hold; the snapshot after the round's summary fails and its rewrite is torn by a
// reset; the mount must take its snapshots and set MOUNTED above the reserve
class ppl_test_log_space_stop_after_failed_snapshot extends ppl_test_log_space_two_resets_after_bad_die;
  function new(ppl_env env);
    super.new(env);
    resets = 1;
  endfunction
endclass

// a log page held on its channel while the writer has more pages: the next position on that
// channel stays unprogrammed, at most one page per other channel is numbered past the held one,
// and after a reset that tears it the mount skips at most one position per channel
class ppl_test_log_space_held_page_channel_order extends ppl_test_log_case;
  localparam int LPAS_WRITTEN = 256;

  function new(ppl_env env);
    super.new(env);
  endfunction

  function bit programmed(int position);
    int blk = int'(cfg.geometry.log_sb_first) + position / (int'(cfg.geometry.slc_pages) * cfg.dies);
    int page = (position / cfg.dies) % int'(cfg.geometry.slc_pages);
    int die = position % cfg.dies;
    return env.nand_array.blocks.exists(env.nand_array.key(die, blk)) &&
        env.nand_array.blocks[env.nand_array.key(die, blk)].pages.exists(page);
  endfunction

  task body();
    bit [31:0] next_page;
    int n;
    int later;
    int old_end;
    int new_first;
    int skipped;
    longint start;

    cfg.snap_interval = 2;
    env.bring_up();
    start_protocol_watch();
    for (int lpa = 0; lpa < LPAS_WRITTEN; lpa++) begin
      write(lpa, 0);
    end
    env.drain(1_000_000);
    settle_log();

    // page n held while snapshots and records keep coming
    env.reg_read(NEXT_PAGE_NO, next_page);
    n = int'(next_page) - 1;
    env.nand_array.hold_log_page = n;
    fork
      for (int lpa = 0; lpa < LPAS_WRITTEN; lpa++) begin
        write(lpa, 1);
      end
    join_none
    start = env.sys.cycle;
    do begin
      env.cycles(500);
      env.reg_read(NEXT_PAGE_NO, next_page);
    end while ((held_programs() == 0 || int'(next_page) < n + 2 * int'(cfg.geometry.channels)) &&
               env.sys.cycle - start < 100_000);
    env.cycles(20_000);
    env.reg_read(NEXT_PAGE_NO, next_page);
    later = pages_of_mount(1, n + 1);
    ppl_tb_report::info($sformatf(
                        "page %0d held at position %0d, NEXT_PAGE_NO %0d, %0d later pages in flash",
                        n, tally.held_position, next_page, later));
    ppl_tb_report::check(held_programs() > 0 && tally.held_position >= 0, $sformatf(
                         "log page %0d was never held", n));
    ppl_tb_report::check(int'(next_page) > n + 1, $sformatf(
                         "the writer numbered no page past the held page %0d", n));
    ppl_tb_report::check(!programmed((tally.held_position + cfg.dies) % log_positions), $sformatf(
                         "position %0d, next on the held page's channel, was programmed",
                         (tally.held_position + cfg.dies) % log_positions));
    ppl_tb_report::check(later <= int'(cfg.geometry.channels) - 1, $sformatf(
                         "%0d pages numbered past the held page %0d, more than one per other channel",
                         later, n));

    // the reset tears the held page, and the mount's first page follows the discarded ones
    stop("held page torn");
    env.mount();
    settle_log();
    check_replay_equals_map("mount after the torn page");
    watching = 1;
    old_end = position_of(1, n - 1);
    new_first = position_of(2, n);
    skipped = (new_first - old_end - 1 + log_positions) % log_positions;
    ppl_tb_report::info($sformatf("page %0d at position %0d, the mount's page %0d at position %0d",
                                  n - 1, old_end, n, new_first));
    ppl_tb_report::check(old_end >= 0 && new_first >= 0 && skipped <= int'(cfg.geometry.channels),
                         $sformatf("the mount skipped %0d positions, more than one per channel",
                                   skipped));
    finish_checks("after the mount", 0, LPAS_WRITTEN);
  endtask
endclass
