// counts over a part of the steady-state run
class ppl_steady_counts;
  longint cycles;
  longint writes;
  longint units;
  longint gc_units;
  longint records;
  longint tlc_cycles;
  longint slc_cycles;
  longint read_cycles;
  longint erase_cycles;

  // adds later minus earlier
  function void add(ppl_steady_counts later, ppl_steady_counts earlier);
    cycles += later.cycles - earlier.cycles;
    writes += later.writes - earlier.writes;
    units += later.units - earlier.units;
    gc_units += later.gc_units - earlier.gc_units;
    records += later.records - earlier.records;
    tlc_cycles += later.tlc_cycles - earlier.tlc_cycles;
    slc_cycles += later.slc_cycles - earlier.slc_cycles;
    read_cycles += later.read_cycles - earlier.read_cycles;
    erase_cycles += later.erase_cycles - earlier.erase_cycles;
  endfunction
endclass

// seeded random writes at 7% overprovisioning until GC runs without pause, with the map and the
// block states rebuilt from flash by the model at every checkpoint
class ppl_test_steady_state_op7 extends ppl_gc_test;
  // host writes, with reads and trims on top
  longint writes_total = 16000;
  int span = 16384;
  int gc_watermark = -1;
  int checkpoints = 2;
  int trim_percent = 5;
  int read_percent = 10;
  int min_victims = 1;
  int trims_from = -1;
  real min_passes = 0.0;

  int hold_log_samples;
  int status_samples;
  int gc_active_samples;
  int steady_samples;
  int log_free_low = -1;
  bit watching;
  bit pausing;
  longint pause_start;

  // steady window: from the first victim on, with the checkpoints left out
  longint steady_start = -1;
  ppl_steady_counts steady_base;
  ppl_steady_counts pause_base;
  ppl_steady_counts paused = new();

  function new(ppl_env env);
    super.new(env);
    tally.keep = 0;
    if (!$test$plusargs("watchdog")) begin
      cfg.watchdog_cycles = 20_000_000;
    end

    // the short runs of CI, on superblocks of 768 units, write four superblocks' worth of LPAs
    // three times over with short programs and erases and a watermark above the whole pool, so
    // GC runs without pause from the first closed superblock on
    if (cfg.test_name inside {"top_steady_state_short", "top_steady_state_short_trim"}) begin
      span = 4 * capacity();
      writes_total = 10000;
      min_passes = 3.0;
      gc_watermark = int'(cfg.geometry.superblocks);
      min_victims = 4;
      if (!$test$plusargs("t_prog_tlc")) begin
        cfg.t_prog_tlc = 300;
      end
      if (!$test$plusargs("t_erase")) begin
        cfg.t_erase = 1200;
      end
    end
    if (cfg.test_name == "top_steady_state_short_trim") begin
      trims_from = 0;
    end

    // the long runs take the die times of a production TLC die at one cycle per microsecond
    if (cfg.test_name inside {"top_steady_state_mid", "top_steady_state_op7"}) begin
      production_times();
    end
    if ($test$plusargs("steady_full")) begin
      span = int'(cfg.geometry.lpas);
      gc_watermark = -1;
    end
    void'($value$plusargs("steady_writes=%d", writes_total));
    void'($value$plusargs("steady_checkpoints=%d", checkpoints));
    void'($value$plusargs("steady_min_victims=%d", min_victims));
    void'($value$plusargs("steady_min_passes=%f", min_passes));
    if (trims_from < 0) begin
      trims_from = checkpoints / 2;
    end
  endfunction

  // a plusarg still overrides each time
  function void production_times();
    if (!$test$plusargs("t_prog_tlc")) begin
      cfg.t_prog_tlc = 700;
    end
    if (!$test$plusargs("t_prog_slc")) begin
      cfg.t_prog_slc = 200;
    end
    if (!$test$plusargs("t_read=")) begin
      cfg.t_read = 60;
    end
    if (!$test$plusargs("t_read_slc")) begin
      cfg.t_read_slc = 30;
    end
    if (!$test$plusargs("t_erase")) begin
      cfg.t_erase = 5000;
    end
  endfunction

  function int data_units();
    return (tally.passed[ppl_flash_tally::HOST_PROGRAM] + tally.passed[ppl_flash_tally::GC_PROGRAM]) *
        UNITS_PER_PAGE;
  endfunction

  function ppl_steady_counts counts_now();
    ppl_steady_counts now = new();
    now.cycles = env.sys.cycle;
    now.writes = host.acked_writes;
    now.units = data_units();
    now.gc_units = tally.live_units[ppl_flash_tally::GC_PROGRAM];
    now.records = tally.log_records;
    foreach (env.channels[c]) begin
      now.tlc_cycles += env.channels[c].busy_cycles[FOP_PROGRAM];
      now.slc_cycles += env.channels[c].busy_cycles[FOP_SLC_PROGRAM];
      now.read_cycles += env.channels[c].busy_cycles[FOP_READ];
      now.erase_cycles += env.channels[c].busy_cycles[FOP_ERASE];
    end
    return now;
  endfunction

  // a checkpoint pause ends; only its part after the first victim leaves the window
  function void pause_ended();
    if (steady_start < 0) begin
      return;
    end
    paused.add(counts_now(), pause_start >= steady_start ? pause_base : steady_base);
  endfunction

  // the window so far, less the pauses and the pause in progress
  function ppl_steady_counts window();
    ppl_steady_counts result = new();
    ppl_steady_counts empty = new();
    result.add(counts_now(), steady_base);
    result.add(empty, paused);
    if (pausing) begin
      ppl_steady_counts open_pause = new();
      open_pause.add(counts_now(), pause_start >= steady_start ? pause_base : steady_base);
      result.add(empty, open_pause);
    end
    return result;
  endfunction

  // intake must never wait for log pages
  task watch_log();
    bit [31:0] status;
    bit [31:0] log_free;
    watching = 1;
    while (watching) begin
      env.reg_read(STATUS, status);
      env.reg_read(LOG_FREE, log_free);
      status_samples++;
      if ((status & STATUS_HOLD_LOG_MASK) != 0) begin
        hold_log_samples++;
      end
      if (steady_start >= 0 && !pausing) begin
        bit [31:0] gc_status;
        env.reg_read(GC_STATUS, gc_status);
        steady_samples++;
        gc_active_samples += int'(gc_status[0]);
      end
      if (log_free_low < 0 || int'(log_free) < log_free_low) begin
        log_free_low = int'(log_free);
      end
      if (status_samples % 20000 == 0) begin
        bit [31:0] counted;
        bit [31:0] free_sb;
        bit [31:0] relocations;
        env.reg_read(CNT_WRITES, counted);
        env.reg_read(FREE_SB, free_sb);
        env.reg_read(CNT_GC_RELOCATIONS, relocations);
        ppl_tb_report::info($sformatf(
                            "steady state: %0d host writes (%0.2f passes), FREE_SB %0d, STATUS %h, %0d GC victims, %0d GC relocations, GC active in %0d of %0d samples",
                            counted,
                            real'(counted) / real'(cfg.geometry.lpas),
                            free_sb,
                            status,
                            tally.victims.size(),
                            relocations,
                            gc_active_samples,
                            steady_samples
                            ));
        figures("so far");
      end
      if (steady_start < 0 && tally.victims.size() > 0) begin
        steady_start = env.sys.cycle;
        steady_base = counts_now();
      end
      env.cycles(100);
    end
  endtask

  // no traffic, GC stopped, no erase in flight, and every record durable, by snapshots that
  // close the open page
  longint flush_cycle;
  bit [31:0] watermark;

  task quiesce();
    bit [31:0] durable;
    bit [31:0] previous;
    longint quiet;
    env.drain(4_000_000);
    env.reg_read(GC_WATERMARK, watermark);
    stop_gc();
    wait_gc_idle(8_000_000);
    env.drain(1_000_000);
    quiet = env.sys.cycle;
    while (env.sys.cycle - quiet < 20000) begin
      env.cycles(500);
      if (tally.outstanding[ppl_flash_tally::ERASE] > 0) begin
        quiet = env.sys.cycle;
      end
    end
    flush_cycle = env.sys.cycle;
    env.reg_write(SNAP_INTERVAL, 1);
    for (int k = 0; k < UNITS_PER_PAGE; k++) begin
      write(int'(cfg.geometry.lpas) - UNITS_PER_PAGE + k, 0);
    end
    env.drain(1_000_000);
    previous = 0;
    for (int k = 0; k < 40; k++) begin
      env.cycles(5000);
      env.reg_read(DURABLE_SEQ_LO, durable);
      if (k > 4 && durable == previous) begin
        break;
      end
      previous = durable;
    end
    env.reg_write(SNAP_INTERVAL, cfg.snap_interval);
  endtask

  task resume_gc();
    env.reg_write(GC_WATERMARK, watermark);
  endtask

  // an erase that started after the log was flushed may not be logged yet
  function bit erased_late(int sb);
    return tally.last_erase_request.exists(sb) && tally.last_erase_request[sb] > flush_cycle;
  endfunction

  // start page of the anchor with the highest number in superblock 0, or -1
  function longint newest_anchor();
    longint start = -1;
    longint number = -1;
    for (int die = 0; die < cfg.dies; die++) begin
      for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
        ppl_nand_page held = env.nand_array.readable_page(die, 0, page);
        if (held != null && ppl_log_anchor(
                {env.nand_array.unit_beat(held.unit_list[0], 1),
                 env.nand_array.unit_beat(held.unit_list[0], 0)}
            ) != 0 && ppl_log_anchor_number() > number) begin
          number = ppl_log_anchor_number();
          start = longint'(ppl_log_anchor_start_page_no());
        end
      end
    end
    return start;
  endfunction

  // the newest anchor, its replay start and the log from there, rebuilt by the model
  function bit replay_from_anchor();
    int window = int'(cfg.geometry.channels * (cfg.geometry.rewrite_limit + 2));
    longint start_page;
    int pages;
    int position;
    int applied;
    pages = env.load_log();
    start_page = newest_anchor();
    if (start_page < 0) begin
      ppl_tb_report::error("no valid anchor in superblock 0");
      return 0;
    end
    position = ppl_log_position_of(int'(start_page));
    if (position < 0) begin
      ppl_tb_report::error($sformatf("replay start page %0d is not in flash", start_page));
      return 0;
    end
    applied = ppl_log_replay(int'(start_page), position, window, 0);
    ppl_tb_report::check(ppl_log_history_errors() == 0, $sformatf(
                         "log replay: %0d inconsistencies, last: %s",
                         ppl_log_history_errors(),
                         ppl_log_message()
                         ));
    ppl_tb_report::info($sformatf(
                        "log: %0d pages in flash, %0d applied from page %0d, %0d rejected",
                        pages,
                        applied,
                        start_page,
                        ppl_log_rejected()
                        ));
    return 1;
  endfunction

  // the reserved dump superblock, from DUMP_STATUS, else from the replayed records
  int dump_sb = -1;

  function bit data_superblock(int sb);
    return sb > 0 && !tally.is_log_block(sb) && sb != ppl_log_dump_sb() && sb != dump_sb;
  endfunction

  // erases of one superblock on a good die of the flash model; format erases no data superblock
  function int physical_erases(int sb);
    for (int die = 0; die < cfg.dies; die++) begin
      if (!env.nand_array.is_bad(die, sb)) begin
        return env.nand_array.block(die, sb).erase_count;
      end
    end
    return -1;
  endfunction

  // victims and their mean valid count since the last checkpoint, against the closed data
  // superblocks that hold valid units, to show how far the choice is from the emptiest one
  int victims_seen;
  longint relocations_seen;

  // the last page of the last good die is programmed, so no stream holds the superblock open
  function bit written_out(int sb);
    for (int die = cfg.dies - 1; die >= 0; die--) begin
      if (!env.nand_array.is_bad(die, sb)) begin
        return env.nand_array.readable_page(die, sb, int'(cfg.geometry.tlc_pages) - 1) != null;
      end
    end
    return 0;
  endfunction

  // valid counts of the closed data superblocks at the last checkpoint, -1 for the others
  int checkpoint_valid[];
  int checkpoints_seen;

  task victim_figures(string when);
    bit [31:0] relocations;
    int holding = 0;
    int lowest = -1;
    longint total = 0;
    int victims = tally.victims.size() - victims_seen;
    env.reg_read(CNT_GC_RELOCATIONS, relocations);
    checkpoint_valid = new[cfg.geometry.superblocks];
    checkpoints_seen++;
    for (int sb = 0; sb < int'(cfg.geometry.superblocks); sb++) begin
      int valid = int'(ppl_log_valid_count(sb));
      checkpoint_valid[sb] = -1;
      if (!data_superblock(sb) || valid == 0 || !written_out(sb)) begin
        continue;
      end
      checkpoint_valid[sb] = valid;
      holding++;
      total += valid;
      if (lowest < 0 || valid < lowest) begin
        lowest = valid;
      end
    end
    ppl_tb_report::info($sformatf(
                        "%s: %0d GC victims and %0d relocations since the last checkpoint, %0.1f per victim; %0d closed data superblocks hold valid units, fewest %0d, mean %0.1f",
                        when,
                        victims,
                        longint'(relocations) - relocations_seen,
                        victims > 0 ? real'(longint'(relocations) - relocations_seen) / real'(victims) : 0.0,
                        holding,
                        lowest,
                        holding > 0 ? real'(total) / real'(holding) : 0.0
                        ));
    victims_seen = tally.victims.size();
    relocations_seen = longint'(relocations);
  endtask

  // map, valid counts, erase counts and states against the DUT's map and block table
  task checkpoint(string when, bit with_summary);
    int map_wrong = 0;
    int count_wrong = 0;
    int erase_wrong = 0;
    int state_wrong = 0;
    int summary_wrong = 0;
    bit [31:0] dump_status;
    ppl_tb_report::info($sformatf("checkpoint %s", when));
    env.reg_read(DUMP_STATUS, dump_status);
    dump_sb = int'(dump_status[25:16]);
    env.scan_map();
    if (!replay_from_anchor()) begin
      return;
    end
    for (int lpa = 0; lpa < int'(cfg.geometry.lpas); lpa++) begin
      int unsigned dut = env.dram.read32(cfg.map_base + 4 * longint'(lpa));
      int unsigned replayed = ppl_log_entry(lpa);
      if (dut != replayed) begin
        map_wrong++;
        if (map_wrong <= 5) begin
          ppl_tb_report::error($sformatf(
                               "%s: LPA %0d is %08h in the DUT's map, %08h in the replayed log",
                               when,
                               lpa,
                               dut,
                               replayed
                               ));
        end
      end
    end
    for (int sb = 0; sb < int'(cfg.geometry.superblocks); sb++) begin
      int unsigned replayed = ppl_log_valid_count(sb);
      if (replayed != ppl_model_scan_valid_count(sb)) begin
        count_wrong++;
      end
      if (!data_superblock(sb)) begin
        continue;
      end
      if (ppl_log_sb_erase_count(sb) != physical_erases(sb) &&
          !(erased_late(sb) && ppl_log_sb_erase_count(sb) + 1 == physical_erases(sb))) begin
        erase_wrong++;
        if (erase_wrong <= 5) begin
          ppl_tb_report::error($sformatf(
                               "%s: superblock %0d erased %0d times by the log, %0d by the flash",
                               when,
                               sb,
                               ppl_log_sb_erase_count(
                                   sb
                               ),
                               physical_erases(
                                   sb
                               )));
        end
      end
      if (replayed > 0 && ppl_log_sb_open(sb) != 1) begin
        state_wrong++;
      end
      if (with_summary) begin
        int state = ppl_log_summary_state(sb);
        bit state_ok = replayed > 0 ? state inside {SBS_OPEN, SBS_CLOSED} : state != SBS_RESERVED;
        if (ppl_log_summary_valid(sb) != replayed || !state_ok) begin
          summary_wrong++;
          if (summary_wrong <= 5) begin
            ppl_tb_report::error($sformatf(
                                 "%s: summary entry of superblock %0d: %0d valid, state %0d; replayed %0d valid",
                                 when,
                                 sb,
                                 ppl_log_summary_valid(
                                     sb
                                 ),
                                 state,
                                 replayed
                                 ));
          end
        end
      end
    end
    ppl_tb_report::check(map_wrong == 0, $sformatf(
                         "%s: %0d LPAs differ between the DUT's map and the replayed log", when, map_wrong));
    ppl_tb_report::check(count_wrong == 0, $sformatf(
                         "%s: %0d superblocks differ in valid count between the replay and the scan",
                         when,
                         count_wrong
                         ));
    ppl_tb_report::check(erase_wrong == 0, $sformatf(
                         "%s: %0d superblocks differ in erase count", when, erase_wrong));
    ppl_tb_report::check(state_wrong == 0, $sformatf(
                         "%s: %0d superblocks hold valid units but were not opened since their erase",
                         when,
                         state_wrong
                         ));
    if (with_summary) begin
      ppl_tb_report::check(summary_wrong == 0, $sformatf(
                           "%s: %0d summary entries differ from the replay", when, summary_wrong));
    end
  endtask

  // the first victim after a checkpoint against the valid counts the checkpoint saw; under
  // uniform writes the emptiest superblocks are also the oldest, so cost-benefit should pick
  // one of the few with the fewest valid units
  task first_victim();
    int earlier = tally.victims.size();
    int seen = checkpoints_seen;
    int sb;
    int fewer = 0;
    int closed = 0;
    int lowest = -1;
    while (tally.victims.size() <= earlier && watching && !pausing) begin
      env.cycles(100);
    end
    if (tally.victims.size() <= earlier || checkpoints_seen != seen) begin
      return;
    end
    sb = tally.victims[earlier];
    foreach (checkpoint_valid[i]) begin
      if (checkpoint_valid[i] < 0) begin
        continue;
      end
      closed++;
      if (lowest < 0 || checkpoint_valid[i] < lowest) begin
        lowest = checkpoint_valid[i];
      end
    end
    if (sb < checkpoint_valid.size() && checkpoint_valid[sb] >= 0) begin
      foreach (checkpoint_valid[i]) begin
        fewer += int'(checkpoint_valid[i] >= 0 && checkpoint_valid[i] < checkpoint_valid[sb]);
      end
    end
    ppl_tb_report::info($sformatf(
                        "first GC victim after checkpoint %0d: superblock %0d with %0d valid units at the checkpoint, %0d of %0d closed superblocks held fewer, fewest %0d",
                        seen,
                        sb,
                        sb < checkpoint_valid.size() ? checkpoint_valid[sb] : -1,
                        fewer,
                        closed,
                        lowest
                        ));
  endtask

  longint span_writes;

  // the first pass writes every LPA of the span once, in a random order, so that uniform random
  // writes after it meet the overprovisioning of the geometry and not the LPAs still unmapped
  int fill_order[];

  function void shuffle_fill();
    fill_order = new[span];
    foreach (fill_order[i]) begin
      fill_order[i] = i;
    end
    for (int i = span - 1; i > 0; i--) begin
      int j = int'(ppl_tb_random::below(i + 1));
      int held = fill_order[i];
      fill_order[i] = fill_order[j];
      fill_order[j] = held;
    end
  endfunction

  task traffic(longint count, bit with_trims);
    int lpas = span;
    longint written = 0;
    while (written < count) begin
      int lpa = int'(ppl_tb_random::below(lpas));
      int pick = int'(ppl_tb_random::below(100));
      if (pick < read_percent) begin
        host.read(lpa);
      end else if (with_trims && pick < read_percent + trim_percent) begin
        int room = lpas - lpa;
        host.trim(lpa, 1 + ppl_tb_random::below(room < 8 ? room : 8));
      end else begin
        if (span_writes < longint'(fill_order.size())) begin
          lpa = fill_order[span_writes];
        end
        write(lpa, int'(ppl_tb_random::below(cfg.geometry.host_streams)));
        written++;
        span_writes++;
      end
    end
  endtask

  // rates from the first victim on, the checkpoints left out; the die shares are of every die's
  // cycles, from the flash channel models
  task figures(string when);
    ppl_steady_counts part;
    real die_cycles;
    if (steady_start < 0) begin
      ppl_tb_report::info($sformatf("steady state %s: %0d host writes, GC has chosen no victim yet",
                                    when, host.acked_writes));
      return;
    end
    part = window();
    die_cycles = real'(part.cycles) * real'(cfg.dies);
    ppl_tb_report::info($sformatf(
                        "steady state %s: %0d cycles, %0d host writes, %0.5f host writes per cycle, %0d GC units relocated, %0.5f per cycle, write amplification %0.3f (%0d units programmed, padding included)",
                        when,
                        part.cycles,
                        part.writes,
                        real'(part.writes) / real'(part.cycles),
                        part.gc_units,
                        real'(part.gc_units) / real'(part.cycles),
                        part.writes > 0 ? real'(part.units) / real'(part.writes) : 0.0,
                        part.units
                        ));
    ppl_tb_report::info($sformatf(
                        "steady state %s: dies programming %0.1f%% of the time (TLC %0.1f%%, SLC %0.1f%%), reading %0.1f%%, erasing %0.1f%%; %0.5f log records per cycle",
                        when,
                        100.0 * real'(part.tlc_cycles + part.slc_cycles) / die_cycles,
                        100.0 * real'(part.tlc_cycles) / die_cycles,
                        100.0 * real'(part.slc_cycles) / die_cycles,
                        100.0 * real'(part.read_cycles) / die_cycles,
                        100.0 * real'(part.erase_cycles) / die_cycles,
                        real'(part.records) / real'(part.cycles)
                        ));
  endtask

  task body();
    bit [31:0] status;
    bit [31:0] counted;
    bit [31:0] victims;
    bit [31:0] relocations;
    longint chunk;

    tally.attach();
    shuffle_fill();
    env.bring_up();
    if (gc_watermark >= 0) begin
      env.reg_write(GC_WATERMARK, gc_watermark);
    end
    ppl_tb_report::info($sformatf("steady state: %0d writes, the first %0d in a random order of the LPAs, with reads and trims, over %0d of %0d LPAs",
                                  writes_total, span, span, cfg.geometry.lpas));
    fork
      watch_log();
    join_none

    // writes only up to trims_from, then trims as well
    chunk = writes_total / checkpoints;
    for (int c = 0; c < checkpoints; c++) begin
      traffic(chunk, c >= trims_from);
      pausing = 1;
      pause_start = env.sys.cycle;
      pause_base = counts_now();
      quiesce();
      checkpoint($sformatf("%0d of %0d", c + 1, checkpoints), 0);
      victim_figures($sformatf("checkpoint %0d", c + 1));
      figures($sformatf("at checkpoint %0d", c + 1));
      resume_gc();
      pause_ended();
      pausing = 0;
      fork
        first_victim();
      join_none
    end
    watching = 0;
    pausing = 1;
    pause_start = env.sys.cycle;
    pause_base = counts_now();

    // the dump writes an exact summary of the block table
    env.reg_write(CTRL, CTRL_SHUTDOWN_MASK);
    env.wait_status(STATUS_DUMP_DONE_MASK, 4_000_000, status);
    env.reg_read(DUMP_STATUS, status);
    ppl_tb_report::check(status[4], $sformatf("the shutdown dump skipped its summary, DUMP_STATUS %h",
                                              status));
    checkpoint("after the shutdown", 1);

    // figures over the part of the run in which GC was active
    figures("at the end");
    env.reg_read(CNT_WRITES, counted);
    env.reg_read(CNT_GC_VICTIMS, victims);
    env.reg_read(CNT_GC_RELOCATIONS, relocations);
    ppl_tb_report::info($sformatf(
                        "steady state: %0d host writes over %0d LPAs, %0.2f passes over the logical space, %0d GC victims, %0d GC relocations",
                        counted,
                        cfg.geometry.lpas,
                        real'(counted) / real'(cfg.geometry.lpas),
                        victims,
                        relocations
                        ));
    ppl_tb_report::info($sformatf(
                        "steady state: lowest LOG_FREE %0d, HOLD_LOG in %0d of %0d samples, GC active in %0d of %0d samples after the first victim outside checkpoints",
                        log_free_low,
                        hold_log_samples,
                        status_samples,
                        gc_active_samples,
                        steady_samples
                        ));
    ppl_tb_report::check(counted == host.writes, $sformatf(
                         "CNT_WRITES reads %0d, the test wrote %0d", counted, host.writes));
    ppl_tb_report::check(int'(victims) >= min_victims && tally.victims.size() >= min_victims, $sformatf(
                         "GC chose %0d victims (%0d seen at the flash), fewer than the %0d the run needs for a steady state",
                         victims,
                         tally.victims.size(),
                         min_victims
                         ));
    ppl_tb_report::info($sformatf("steady state: %0d host writes over the %0d LPAs written, %0.2f passes",
                                  span_writes,
                                  span,
                                  real'(span_writes) / real'(span)));
    ppl_tb_report::check(real'(span_writes) >= min_passes * real'(span), $sformatf(
                         "%0d host writes are fewer than %0.2f passes over the %0d LPAs written",
                         span_writes,
                         min_passes,
                         span
                         ));
    ppl_tb_report::check(hold_log_samples == 0, $sformatf(
                         "intake was held for log pages in %0d of %0d samples",
                         hold_log_samples,
                         status_samples
                         ));
  endtask
endclass
