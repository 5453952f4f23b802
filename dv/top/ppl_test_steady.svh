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

  int hold_log_samples;
  int status_samples;
  int gc_active_samples;
  int steady_samples;
  int log_free_low = -1;
  bit watching;

  // steady window: from the first victim on
  longint steady_start = -1;
  int steady_writes_start;
  int steady_units_start;
  longint steady_records_start;

  function new(ppl_env env);
    super.new(env);
    tally.keep = 0;
    if (!$test$plusargs("watchdog")) begin
      cfg.watchdog_cycles = 20_000_000;
    end

    // the short run of CI, on superblocks of 768 units, writes four superblocks' worth of LPAs
    // with short programs and erases and a watermark above the whole pool, so GC runs without
    // pause from the first closed superblock on
    if (cfg.test_name == "top_steady_state_short") begin
      span = 4 * capacity();
      writes_total = 6000;
      gc_watermark = int'(cfg.geometry.superblocks);
      min_victims = 4;
      if (!$test$plusargs("t_prog_tlc")) begin
        cfg.t_prog_tlc = 300;
      end
      if (!$test$plusargs("t_erase")) begin
        cfg.t_erase = 1200;
      end
    end
    if ($test$plusargs("steady_full")) begin
      span = int'(cfg.geometry.lpas);
      gc_watermark = -1;
    end
    void'($value$plusargs("steady_writes=%d", writes_total));
    void'($value$plusargs("steady_checkpoints=%d", checkpoints));
    void'($value$plusargs("steady_min_victims=%d", min_victims));
  endfunction

  function int data_units();
    return (tally.passed[ppl_flash_tally::HOST_PROGRAM] + tally.passed[ppl_flash_tally::GC_PROGRAM]) *
        UNITS_PER_PAGE;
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
      if (steady_start >= 0) begin
        bit [31:0] gc_status;
        env.reg_read(GC_STATUS, gc_status);
        steady_samples++;
        gc_active_samples += int'(gc_status[0]);
      end
      if (log_free_low < 0 || int'(log_free) < log_free_low) begin
        log_free_low = int'(log_free);
      end
      if (status_samples % 4000 == 0) begin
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
      end
      if (steady_start < 0 && tally.victims.size() > 0) begin
        bit [31:0] counted;
        env.reg_read(CNT_WRITES, counted);
        steady_start = env.sys.cycle;
        steady_writes_start = int'(counted);
        steady_units_start = data_units();
        steady_records_start = tally.log_records;
      end
      env.cycles(500);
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
        write(lpa, int'(ppl_tb_random::below(cfg.geometry.host_streams)));
        written++;
      end
    end
  endtask

  // write amplification, host writes and log records per cycle since GC first chose a victim
  task figures(string when);
    bit [31:0] counted;
    longint steady_cycles;
    int steady_writes;
    int steady_units;
    env.reg_read(CNT_WRITES, counted);
    if (steady_start < 0) begin
      ppl_tb_report::info($sformatf("steady state %s: %0d host writes, GC has chosen no victim yet",
                                    when, counted));
      return;
    end
    steady_cycles = env.sys.cycle - steady_start;
    steady_writes = int'(counted) - steady_writes_start;
    steady_units = data_units() - steady_units_start;
    ppl_tb_report::info($sformatf(
                        "steady state %s: %0d host writes in %0d cycles, %0.5f writes per cycle, write amplification %0.3f (%0d units programmed, padding included)",
                        when,
                        steady_writes,
                        steady_cycles,
                        real'(steady_writes) / real'(steady_cycles),
                        steady_writes > 0 ? real'(steady_units) / real'(steady_writes) : 0.0,
                        steady_units
                        ));
    ppl_tb_report::info($sformatf(
                        "steady state %s: %0d log records in %0d cycles, %0.5f records per cycle, %0d host writes in all",
                        when,
                        tally.log_records - steady_records_start,
                        steady_cycles,
                        real'(tally.log_records - steady_records_start) / real'(steady_cycles),
                        counted
                        ));
  endtask

  task body();
    bit [31:0] status;
    bit [31:0] counted;
    bit [31:0] victims;
    bit [31:0] relocations;
    longint chunk;

    tally.attach();
    env.bring_up();
    if (gc_watermark >= 0) begin
      env.reg_write(GC_WATERMARK, gc_watermark);
    end
    ppl_tb_report::info($sformatf("steady state: %0d writes, with reads and trims, over %0d of %0d LPAs",
                                  writes_total, span, cfg.geometry.lpas));
    fork
      watch_log();
    join_none

    // the first half writes only, the second half also trims
    chunk = writes_total / checkpoints;
    for (int c = 0; c < checkpoints; c++) begin
      traffic(chunk, c >= checkpoints / 2);
      quiesce();
      checkpoint($sformatf("%0d of %0d", c + 1, checkpoints), 0);
      figures($sformatf("at checkpoint %0d", c + 1));
      resume_gc();
    end
    watching = 0;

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
                        "steady state: lowest LOG_FREE %0d, HOLD_LOG in %0d of %0d samples, GC active in %0d of %0d samples after the first victim",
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
    ppl_tb_report::check(hold_log_samples == 0, $sformatf(
                         "intake was held for log pages in %0d of %0d samples",
                         hold_log_samples,
                         status_samples
                         ));
  endtask
endclass
