// one run of a power-cut chain: format, or mount and check everything the chain left in flash, then
// mixed traffic with GC until a cut at a seeded cycle, the dump on the capacitor and the loss of power
class ppl_test_powercut extends ppl_test;
  localparam int OUTSIDE_READS = 64;
  localparam int HOT_LPAS = 8;

  // how the run before ended, kept in the model's notes
  localparam int END_CUT = 1;
  localparam int END_SHUTDOWN = 2;
  localparam int END_MOUNT_CUT = 3;

  // the longest dump that COST_FIXED pays static power for
  localparam longint LONGEST_DUMP_CYCLES = 100_000;

  // how long writes may stay held at a reserve after a mount before the run fails
  localparam longint INTAKE_LIMIT = 1_500_000;

  // how long a run may take to reach its drawn number of acknowledged writes
  localparam longint WRITES_LIMIT = 2_000_000;

  int span = 3072;
  int runs;
  bit mounted_run;
  bit wait_for_gc;
  int hot[HOT_LPAS];
  longint traffic_start;
  longint mount_cycles;
  bit [31:0] free_at_mount;
  string mount_cuts = "";
  string mount_cut = "";
  int mount_cut_percent = 10;
  bit idle_run;
  int write_percent = 60;
  int hot_percent = 30;
  int read_percent = 25;
  int trim_max;
  int stream_count;
  int progress_cycles;
  longint traffic_cycles;
  int snap_interval;
  bit end_after_mount;
  int replay_target_permille;
  bit traffic_after_cut = 1;
  int gap_after_cut = 50;
  bit cut_with_gc = 1;
  int shutdown_percent = 15;
  string cut_on = "";
  bit shutdown;
  int mount_cut_delay;
  int cut_writes_min = 32;
  int cut_writes_max = 480;
  int cut_writes;

  function new(ppl_env env);
    super.new(env);
    void'($value$plusargs("span=%d", span));
    void'($value$plusargs("mount_cut=%s", mount_cuts));
    void'($value$plusargs("mount_cut_percent=%d", mount_cut_percent));
    void'($value$plusargs("idle_run=%d", idle_run));
    void'($value$plusargs("write_percent=%d", write_percent));
    void'($value$plusargs("hot_percent=%d", hot_percent));
    void'($value$plusargs("read_percent=%d", read_percent));
    void'($value$plusargs("trim_max=%d", trim_max));
    void'($value$plusargs("stream_count=%d", stream_count));
    void'($value$plusargs("progress=%d", progress_cycles));
    if (!$test$plusargs("watchdog=")) begin
      cfg.watchdog_cycles = 6_000_000;
    end
    void'($value$plusargs("traffic_cycles=%d", traffic_cycles));
    void'($value$plusargs("snap_interval=%d", snap_interval));
    void'($value$plusargs("end_after_mount=%d", end_after_mount));
    void'($value$plusargs("replay_target_permille=%d", replay_target_permille));
    void'($value$plusargs("traffic_after_cut=%d", traffic_after_cut));
    void'($value$plusargs("gap_after_cut=%d", gap_after_cut));
    void'($value$plusargs("cut_with_gc=%d", cut_with_gc));
    void'($value$plusargs("shutdown_percent=%d", shutdown_percent));
    void'($value$plusargs("cut_on=%s", cut_on));
    void'($value$plusargs("cut_writes_min=%d", cut_writes_min));
    void'($value$plusargs("cut_writes_max=%d", cut_writes_max));
  endfunction

  function int data_superblocks();
    return int'(cfg.geometry.superblocks) - 1 - int'(cfg.geometry.log_sb_count);
  endfunction

  // a capacitor small enough that admission matters, and costs that bound what the models draw
  function void choose_energy();
    if (!$test$plusargs("cap_uf=")) begin
      cfg.cap_farads = real'(ppl_tb_random::range(10, 40)) * 1.0e-6;
    end
    if (!$test$plusargs("static_mw=")) begin
      cfg.static_watts = 4.0;
    end
    if (!$test$plusargs("cost_fixed_uj=")) begin
      cfg.cost_fixed = cfg.static_watts * real'(LONGEST_DUMP_CYCLES) * cfg.clock_period() +
          4.0 * cfg.cost_log_page;
    end
    env.cap.set_capacitance(cfg.cap_farads);
    ppl_tb_report::info($sformatf(
                        "capacitor %g F, static load %g W, COST_FIXED %g J",
                        cfg.cap_farads,
                        cfg.static_watts,
                        cfg.cost_fixed
                        ));
  endfunction

  // traffic

  task traffic();
    foreach (hot[i]) begin
      hot[i] = int'(ppl_tb_random::below(span));
    end

    // every mount closes the open superblock of each stream in use, so runs draw how many
    if (!$test$plusargs("stream_count=")) begin
      stream_count = ppl_tb_random::range(2, int'(cfg.geometry.host_streams));
    end
    while (!host.stop_traffic && (traffic_after_cut || !env.cap.supply_lost)) begin
      if (env.cap.supply_lost && gap_after_cut >= 0) begin
        env.cmd.gap = gap_after_cut;
      end
      begin
      int pick = int'(ppl_tb_random::below(100));
      int lpa = ppl_tb_random::chance(
          hot_percent
      ) ? hot[ppl_tb_random::below(
          HOT_LPAS
      )] : int'(ppl_tb_random::below(
          span
      ));
      if (pick < write_percent) begin
        int stream = stream_count > 0 ? int'(ppl_tb_random::below(stream_count)) :
            ppl_tb_random::chance(50) ? 0 :
            int'(ppl_tb_random::range(1, int'(cfg.geometry.host_streams) - 1));
        write(lpa, stream);
      end else if (pick < write_percent + read_percent) begin
        host.read(lpa);
      end else begin
        int left = span - lpa;
        int count = trim_max > 0 ? ppl_tb_random::range(1, trim_max) :
            ppl_tb_random::chance(5) ? ppl_tb_random::range(16, 256) : ppl_tb_random::range(1, 8);
        host.trim(lpa, count < left ? count : left);
      end
      end
    end
  endtask

  // GC runs once the free pool falls a little below where this run found it, and well above the
  // host reserve, because every mount closes the open superblocks and GC must win them back; a
  // run that cuts only after a victim starts GC at once
  task start_gc(int free_sb, bit at_once = 0);
    int watermark = at_once ? free_sb + 1 : free_sb - 2;
    if (watermark < cfg.host_reserve + 12) begin
      watermark = cfg.host_reserve + 12;
    end
    void'($value$plusargs("gc_watermark=%d", watermark));
    env.reg_write(GC_WATERMARK, watermark);
    ppl_tb_report::info($sformatf("GC_WATERMARK %0d with %0d superblocks free", watermark, free_sb));
  endtask

  // the log as the flash file holds it, replayed by the model from the newest anchor
  function int replay_log(output int applied);
    ppl_cfg_t g = cfg.geometry;
    int window = int'(g.channels * (g.rewrite_limit + LOG_STOPS)) + 1;
    int start_position;
    int unsigned start_page_no;
    int pages;
    ppl_log_reset(int'(g.lpas), int'(g.segment_entries), int'(g.superblocks),
                  int'(g.log_sb_count * g.slc_pages) * cfg.dies);
    pages = ppl_log_load_file(cfg.nand_load, int'(g.log_sb_first), int'(g.log_sb_count),
                              int'(g.slc_pages));
    if (pages < 0 || ppl_log_anchor_found() == 0) begin
      ppl_tb_report::error($sformatf("no log or no valid anchor in %s: %s", cfg.nand_load,
                                     ppl_log_message()));
      applied = 0;
      return -1;
    end
    start_page_no = ppl_log_anchor_start_page_no();
    start_position = ppl_log_anchor_start_position(int'(g.log_sb_first), int'(g.slc_pages),
                                                   cfg.dies);
    applied = ppl_log_replay(start_page_no, start_position, window, start_page_no == 0);
    ppl_tb_report::check(ppl_log_history_errors() == 0, $sformatf(
                         "log replay: %0d inconsistencies, last: %s",
                         ppl_log_history_errors(),
                         ppl_log_message()
                         ));
    ppl_tb_report::info($sformatf(
                        "log: %0d pages read, anchor %0d starts at page %0d, %0d pages applied up to page %0d, %0d records, %0d deltas, %0d pages with a segment",
                        pages,
                        ppl_log_anchor_number(),
                        start_page_no,
                        applied,
                        ppl_log_last_page_no(),
                        ppl_log_records(),
                        ppl_log_deltas(),
                        ppl_log_segment_pages()
                        ));
    return start_position;
  endfunction

  // superblocks that hold a unit of the replayed map
  function int used_superblocks();
    int used = 0;
    for (int sb = 0; sb < int'(cfg.geometry.superblocks); sb++) begin
      if (ppl_log_valid_count(sb) > 0) begin
        used++;
      end
    end
    return used;
  endfunction

  // mount and what it must show at the ports
  task mount_and_check();
    bit [31:0] status;
    bit [31:0] value;
    int applied;
    int used;
    int unsigned mount_low;
    int unsigned mount_high;
    int wrong = 0;
    longint start;
    bit [3:0] step = 0;
    string steps = "";
    longint replay_start;
    longint replay_end;
    longint beats_at_start[4];
    longint beats_at_end[4];
    bit [31:0] rcv_cycles;
    bit [31:0] rcv_records;

    void'(replay_log(applied));
    used = used_superblocks();
    mount_low = ppl_log_max_mount() + 1;
    mount_high = ppl_log_max_mount_read() + 1;

    env.reg_write(CTRL, CTRL_MOUNT_MASK);
    start = env.sys.cycle;
    if (mount_cut != "") begin
      fork
        cut_during_mount(start);
      join_none
    end
    do begin
      env.reg_read(STATUS, status);
      env.reg_read(RCV_STATUS, value);
      if (value[3:0] != step) begin
        if (step == 4'd4) begin
          replay_end = env.sys.cycle;
        end
        step = value[3:0];
        if (step == 4'd4) begin
          replay_start = env.sys.cycle;
          beats_at_start = '{env.dram.r_beats, env.dram.w_beats, env.dram.rw_beats,
                             env.dram.r_held};
        end
        if (step == 4'd5) begin
          beats_at_end = '{env.dram.r_beats, env.dram.w_beats, env.dram.rw_beats,
                           env.dram.r_held};
        end
        steps = {steps, $sformatf(" %0d@%0d", step, env.sys.cycle - start)};
      end
      if (env.sys.cycle - start > 4_000_000) begin
        ppl_tb_report::error($sformatf("mount still running after 4000000 cycles, STATUS %h",
                                       status));
        return;
      end
    end while ((status & (STATUS_MOUNTED_MASK | STATUS_MOUNT_FAILED_MASK)) == 0);
    mount_cycles = env.sys.cycle - start;
    ppl_tb_report::info($sformatf("mount steps (RCV_STATUS state at cycle):%s", steps));
    if (env.cap.supply_lost && (status & STATUS_MOUNTED_MASK) == 0) begin
      env.reg_read(RCV_STATUS, value);
      ppl_tb_report::check(value[3:0] == 4'd8 && value[11:8] == 4'd4, $sformatf(
                           "RCV_STATUS %h after a cut during the mount", value));
      return;
    end
    ppl_tb_report::check((status & STATUS_MOUNTED_MASK) != 0, $sformatf(
                         "mount did not complete, STATUS %h", status));
    ppl_model_set_mounted((status & STATUS_MOUNTED_MASK) != 0);
    if ((status & STATUS_MOUNTED_MASK) == 0) begin
      env.reg_read(RCV_STATUS, value);
      ppl_tb_report::error($sformatf("RCV_STATUS %h after the failed mount", value));
      return;
    end

    env.reg_read(MOUNT_NO, value);
    ppl_tb_report::check(value >= mount_low && value <= mount_high, $sformatf(
                         "MOUNT_NO %0d, the log read back holds mount numbers up to %0d (%0d applied)",
                         value,
                         mount_high - 1,
                         mount_low - 1
                         ));
    ppl_model_note_set("mount_no", value);
    env.reg_read(RCV_STATUS, value);
    ppl_tb_report::check(value[3:0] == 4'd7 && value[11:8] == 0, $sformatf(
                         "RCV_STATUS %h after the mount", value));
    if (ppl_model_note("last_end") == END_SHUTDOWN) begin
      ppl_tb_report::check(value[12], $sformatf(
                           "RCV_STATUS %h: valid counts not from the summary after a shutdown",
                           value));
    end
    ppl_tb_report::check(value[12] == ppl_log_counts_from_summary(), $sformatf(
                         "RCV_STATUS %h: valid counts from the summary %0d, the log says %0d",
                         value,
                         value[12],
                         ppl_log_counts_from_summary()
                         ));
    env.reg_read(RCV_RECORDS, rcv_records);
    value = rcv_records;
    ppl_tb_report::check(value == ppl_log_records(), $sformatf(
                         "RCV_RECORDS %0d, the log from the anchor holds %0d records",
                         value,
                         ppl_log_records()
                         ));
    env.reg_read(RCV_PAGES, value);
    ppl_tb_report::check(int'(value) == applied, $sformatf(
                         "RCV_PAGES %0d, the log from the anchor has %0d pages to apply", value,
                         applied));
    ppl_tb_report::info($sformatf(
                        "mounted after %0d cycles, %0d deltas replayed, %0d superblocks hold data",
                        mount_cycles,
                        ppl_log_deltas(),
                        used
                        ));
    env.reg_read(RCV_CYCLES, rcv_cycles);
    ppl_tb_report::info($sformatf(
                        "replay rate: %0d deltas in %0d pages (%0d log pages, %0d with a segment), %0d cycles from the CTRL.MOUNT write to MOUNTED seen in STATUS: %.3f deltas per cycle; replay step (RCV_STATUS 4 to 5, polled) %0d cycles: %.3f deltas per cycle; RCV_RECORDS %0d in RCV_CYCLES %0d",
                        ppl_log_deltas(),
                        applied,
                        ppl_log_log_pages(),
                        ppl_log_segment_pages(),
                        mount_cycles,
                        real'(ppl_log_deltas()) / real'(mount_cycles),
                        replay_end - replay_start,
                        replay_end > replay_start ?
                            real'(ppl_log_deltas()) / real'(replay_end - replay_start) : 0.0,
                        rcv_records,
                        rcv_cycles
                        ));
    ppl_tb_report::info($sformatf("log pages replayed hold %0d to %0d records",
                                  ppl_log_fewest_records(), ppl_log_most_records()));
    ppl_tb_report::info($sformatf(
                        "DRAM in the replay step: %0d read beats, %0d write beats, %0d cycles with both, %0d cycles of read data held off by the block",
                        beats_at_end[0] - beats_at_start[0],
                        beats_at_end[1] - beats_at_start[1],
                        beats_at_end[2] - beats_at_start[2],
                        beats_at_end[3] - beats_at_start[3]
                        ));
    if (replay_target_permille > 0) begin
      ppl_tb_report::check(
          replay_end > replay_start &&
              1000.0 * real'(ppl_log_deltas()) / real'(replay_end - replay_start) >=
              real'(replay_target_permille), $sformatf(
          "replay step at %.3f deltas per cycle, the target is %.3f",
          replay_end > replay_start ? real'(ppl_log_deltas()) / real'(replay_end - replay_start) :
              0.0,
          real'(replay_target_permille) / 1000.0
          ));
    end

    // the block's map against the replayed log, before any traffic
    for (int lpa = 0; lpa < int'(cfg.geometry.lpas); lpa++) begin
      int unsigned entry = env.dram.read32(cfg.map_base + 4 * longint'(lpa));
      if (entry != ppl_log_entry(lpa)) begin
        wrong++;
        if (wrong <= 5) begin
          ppl_tb_report::error($sformatf(
                               "LPA %0d: map entry %h after the mount, the log replays to %h",
                               lpa,
                               entry,
                               ppl_log_entry(lpa)
                               ));
        end
      end
    end
    ppl_tb_report::check(wrong == 0, $sformatf("%0d map entries differ from the replayed log",
                                               wrong));

    // every superblock without data is back in the pool, less the new dump superblock
    check_free_pool(used);
  endtask

  task check_free_pool(int used);
    int expected = data_superblocks() - 1 - used;
    longint start = env.sys.cycle;
    do begin
      env.reg_read(FREE_SB, free_at_mount);
      if (free_at_mount == expected) begin
        break;
      end
      env.cycles(64);
    end while (env.sys.cycle - start < 20_000);
    ppl_tb_report::check(free_at_mount == expected, $sformatf(
                         "FREE_SB %0d after the mount, expected %0d: %0d data superblocks less %0d holding data and the dump superblock",
                         free_at_mount,
                         expected,
                         data_superblocks(),
                         used
                         ));
  endtask

  // the mount step cut in this run: entry k-1 of the list for run k, or a random one
  function void choose_mount_cut();
    string steps[$];
    string word = "";
    string names[6] = '{"anchor", "fill", "pages", "replay", "counts", "reserve"};
    for (int i = 0; i <= mount_cuts.len(); i++) begin
      if (i == mount_cuts.len() || mount_cuts[i] == ",") begin
        steps.push_back(word);
        word = "";
      end else begin
        word = {word, mount_cuts.substr(i, i)};
      end
    end
    if (mount_cuts != "" && runs >= 1 && runs - 1 < steps.size()) begin
      mount_cut = steps[runs-1];
    end
    if (mount_cut == "" && ppl_tb_random::chance(mount_cut_percent)) begin
      mount_cut = names[ppl_tb_random::below(6)];
    end
    if (mount_cut == "none") begin
      mount_cut = "";
    end
    if (mount_cut == "random") begin
      mount_cut = names[ppl_tb_random::below(6)];
    end
    if (mount_cut != "" && mount_cut_delay == 0 &&
        !$value$plusargs("mount_cut_delay=%d", mount_cut_delay)) begin
      mount_cut_delay = ppl_tb_random::range(0, 400);
    end
  endfunction

  // a second cut while the mount runs, at a step seen in RCV_STATUS, or after a number of flash
  // page reads in the replay step
  task cut_during_mount(longint start);
    int state;
    int reads;
    bit [31:0] value;
    bit [31:0] status;
    case (mount_cut)
      "anchor": state = 2;
      "fill": state = 3;
      "pages", "replay": state = 4;
      "counts": state = 5;
      "reserve": state = 6;
      "log_pages": state = 2;
      default: begin
        ppl_tb_report::error($sformatf("unknown mount cut point %s", mount_cut));
        return;
      end
    endcase
    do begin
      env.cycles(1);
      env.reg_read(RCV_STATUS, value);
    end while (int'(value[3:0]) < state);
    if (int'(value[3:0]) != state) begin
      ppl_tb_report::info($sformatf("the mount passed step %0d unseen, RCV_STATUS %h", state,
                                    value));
    end
    if (mount_cut == "log_pages") begin
      // a drawn number of the programs that the mount makes, its log pages and anchors
      reads = env.nand_array.programs + ppl_tb_random::range(1, 8);
      status = 0;
      while (env.nand_array.programs < reads && (status & STATUS_MOUNTED_MASK) == 0 &&
             env.sys.cycle - start < 4_000_000) begin
        env.cycles(1);
        env.reg_read(STATUS, status);
      end
      env.reg_read(RCV_STATUS, value);
    end else if (mount_cut == "pages") begin
      // a random number of the log page reads that this replay needs, counted at the channels
      reads = env.nand_array.reads + ppl_tb_random::range(1, ppl_log_last_page_no() -
                                                         ppl_log_anchor_start_page_no() + 1);
      while (env.nand_array.reads < reads && int'(value[3:0]) == state) begin
        env.cycles(1);
        env.reg_read(RCV_STATUS, value);
      end
    end else begin
      env.cycles(mount_cut_delay);
    end
    ppl_model_note_set("last_end", END_MOUNT_CUT);
    ppl_tb_report::info($sformatf("cut %0d cycles into the mount, RCV_STATUS %h",
                                  env.sys.cycle - start, value));
    env.cut_power();
  endtask

  // format, or mount with its checks and the readback, as every run of a chain starts
  task start_run();
    runs = int'(ppl_model_note("runs"));
    ppl_model_note_set("runs", runs + 1);
    mounted_run = cfg.nand_load != "";
    host.run_tag = 16'(runs + 1);
    choose_energy();
    cfg.gc_watermark = 0;
    env.cycles(4);
    env.check_identity();
    env.configure();
    if (mounted_run) begin
      choose_mount_cut();
    end

    // every mount starts a checkpoint round, so with the reset interval a chain of short runs
    // never completes one and each mount replays the log from the format; most runs draw an
    // interval short enough to finish a round and move the replay start
    if (!$test$plusargs("snap_interval=") && ppl_tb_random::chance(75)) begin
      snap_interval = ppl_tb_random::range(4, 24);
    end
    if (snap_interval > 0) begin
      env.reg_write(SNAP_INTERVAL, snap_interval);
      ppl_tb_report::info($sformatf("SNAP_INTERVAL %0d", snap_interval));
    end
    if (mounted_run) begin
      mount_and_check();
    end else begin
      env.format();
      ppl_model_note_set("runs", runs + 1);
      check_free_pool(0);
    end
    if (mount_cut != "") begin
      // the cut ends the run
      env.cycles(int'(cfg.watchdog_cycles));
    end

    // a run without writes ends with a shutdown, so its mount must leave the pool as it found it
    if (mounted_run && ppl_model_note("idle") != 0) begin
      ppl_tb_report::check(free_at_mount == ppl_model_note("free_at_mount"), $sformatf(
                           "FREE_SB %0d after this mount, %0d after the last, with no write between",
                           free_at_mount,
                           ppl_model_note("free_at_mount")
                           ));
    end
    ppl_model_note_set("free_at_mount", free_at_mount);
    ppl_model_note_set("idle", idle_run);

    if (mounted_run) begin
      env.read_back(0, span);
      for (int i = 0; i < OUTSIDE_READS; i++) begin
        host.read(span + int'(ppl_tb_random::below(int'(cfg.geometry.lpas) - span)));
      end
      host.wait_idle(400_000);
      env.scan_map();
      if (end_after_mount) begin
        env.finish();
      end
    end

  endtask

  // a cut now, after which the environment ends the run
  task cut_now();
    ppl_model_note_set("last_end", END_CUT);
    env.cut_power();
    env.cycles(int'(cfg.watchdog_cycles));
  endtask

  task body();
    start_run();
    if (idle_run) begin
      ppl_model_note_set("last_end", END_SHUTDOWN);
      env.shutdown();
      env.cycles(int'(cfg.watchdog_cycles));
    end

    // after format no superblock has closed yet, while every mount closes the open ones
    wait_for_gc = mounted_run && ppl_tb_random::chance(80);
    start_gc(int'(free_at_mount), wait_for_gc);
    traffic_start = env.sys.cycle;
    fork
      traffic();
    join_none
    if (progress_cycles > 0) begin
      fork
        report_progress();
      join_none
    end
    if (cfg.cut_cycle > 0) begin
      // the cycle was given, and the testbench cuts there
      env.cycles(int'(cfg.watchdog_cycles));
    end
    if (mounted_run) begin
      wait_intake();
    end
    if (traffic_cycles > 0) begin
      env.cycles(int'(traffic_cycles));
    end else if (mounted_run && cut_on == "gc_active") begin
      wait_gc_active();
      shutdown_percent = 0;
    end else begin
      wait_writes();
      if (wait_for_gc) begin
        wait_gc();
      end
      env.cycles(ppl_tb_random::range(0, 4_000));
    end
    if (!cut_with_gc) begin
      stop_gc();
    end
    shutdown = ppl_tb_random::chance(shutdown_percent);
    if (shutdown) begin
      ppl_tb_report::info($sformatf("shutdown after %0d cycles of traffic",
                                    env.sys.cycle - traffic_start));
      ppl_model_note_set("last_end", END_SHUTDOWN);
      host.stop_traffic = 1;
      env.shutdown();
    end else begin
      ppl_tb_report::info($sformatf("cut after %0d cycles of traffic",
                                    env.sys.cycle - traffic_start));
      ppl_model_note_set("last_end", END_CUT);
      host.stop_traffic = !traffic_after_cut;
      env.cut_power();
    end
    env.cycles(int'(cfg.watchdog_cycles));
  endtask

  // every cut leaves the open superblocks closed and partly filled, so a mount can find the pool at
  // the host reserve; GC must then free superblocks until writes flow again, and only then is the
  // cut timed, so that every run writes
  task wait_intake();
    bit [31:0] status;
    bit [31:0] writes;
    bit [31:0] free_sb;
    longint start = env.sys.cycle;
    do begin
      env.cycles(1000);
      env.reg_read(STATUS, status);
      env.reg_read(CNT_WRITES, writes);
    end while (((status & (STATUS_HOLD_BLK_MASK | STATUS_HOLD_LOG_MASK)) != 0 || writes == 0) &&
               env.sys.cycle - start < INTAKE_LIMIT);
    env.reg_read(FREE_SB, free_sb);
    ppl_tb_report::check(writes > 0, $sformatf(
                         "no write acknowledged in %0d cycles of traffic after the mount, STATUS %h, FREE_SB %0d",
                         env.sys.cycle - start,
                         status,
                         free_sb
                         ));
    if (env.sys.cycle - start > 2000) begin
      ppl_tb_report::info($sformatf("writes held for %0d cycles after the mount, FREE_SB %0d",
                                    env.sys.cycle - start, free_sb));
    end
  endtask

  // a drawn number of writes acknowledged in this run before the cut is timed
  task wait_writes();
    bit [31:0] status;
    bit [31:0] free_sb;
    longint start = env.sys.cycle;
    cut_writes = ppl_tb_random::range(cut_writes_min, cut_writes_max);
    while (host.acked_writes < cut_writes && env.sys.cycle - start < WRITES_LIMIT) begin
      env.cycles(256);
    end
    env.reg_read(STATUS, status);
    env.reg_read(FREE_SB, free_sb);
    ppl_tb_report::check(host.acked_writes >= cut_writes, $sformatf(
                         "%0d of %0d writes acknowledged in %0d cycles of traffic, STATUS %h, FREE_SB %0d",
                         host.acked_writes,
                         cut_writes,
                         env.sys.cycle - start,
                         status,
                         free_sb
                         ));
  endtask

  // the pool, the log and GC every few cycles of traffic
  task report_progress();
    bit [31:0] value[7];
    bit [11:0] watched[7] = '{FREE_SB, CNT_WRITES, CNT_GC_VICTIMS, CNT_GC_RELOCATIONS, GC_STATUS, LOG_FREE,
                              STATUS};
    while (!env.cap.supply_lost) begin
      env.cycles(progress_cycles);
      foreach (watched[i]) begin
        env.reg_read(watched[i], value[i]);
      end
      ppl_tb_report::info($sformatf(
                          "FREE_SB %0d, %0d writes, %0d GC victims, %0d relocations, GC_STATUS %h, LOG_FREE %0d, STATUS %h",
                          value[0], value[1], value[2], value[3], value[4], value[5], value[6]));
    end
  endtask

  // GC stopped and its pass finished before the cut, for runs that must not cut a relocation
  task stop_gc();
    bit [31:0] value;
    longint start = env.sys.cycle;
    env.reg_write(GC_WATERMARK, 0);
    do begin
      env.cycles(16);
      env.reg_read(GC_STATUS, value);
    end while (value[0] && env.sys.cycle - start < 400_000);
    ppl_tb_report::check(!value[0], "GC still active 400000 cycles after its watermark was cleared");
  endtask

  // a cut while a GC pass is relocating: after a read of its victim has been seen at a channel
  task wait_gc_active();
    bit [31:0] value;
    int victim;
    int reads_before;
    longint start = env.sys.cycle;
    do begin
      env.cycles(16);
      env.reg_read(GC_STATUS, value);
    end while (!value[0] && env.sys.cycle - start < 1_500_000);
    ppl_tb_report::check(value[0], $sformatf("GC did not start within %0d cycles of traffic",
                                             env.sys.cycle - start));
    victim = int'(value[25:16]);
    reads_before = env.nand_array.block_reads.exists(victim) ?
        env.nand_array.block_reads[victim] : 0;
    start = env.sys.cycle;
    while (!(env.nand_array.block_reads.exists(victim) &&
             env.nand_array.block_reads[victim] > reads_before) && env.sys.cycle - start < 200_000) begin
      env.cycles(1);
    end
    env.cycles(ppl_tb_random::range(0, 600));
    env.reg_read(GC_STATUS, value);
    ppl_tb_report::info($sformatf("GC read its victim %0d, GC_STATUS %h at the cut", victim, value));
  endtask

  // GC must choose a victim in this run
  task wait_gc();
    bit [31:0] victims;
    longint start = env.sys.cycle;
    do begin
      env.cycles(1000);
      env.reg_read(CNT_GC_VICTIMS, victims);
    end while (victims == 0 && env.sys.cycle - start < 1_500_000);
    ppl_tb_report::check(victims > 0, $sformatf(
                         "GC chose no victim in %0d cycles of traffic", env.sys.cycle - start));
    ppl_tb_report::info($sformatf("GC chose its first victim within %0d cycles of traffic",
                                  env.sys.cycle - start));
  endtask

  task dump_ended();
    bit [31:0] victims;
    bit [31:0] relocations;
    bit [31:0] writes;
    bit [31:0] free_sb;
    host.stop_traffic = 1;
    env.reg_read(CNT_GC_VICTIMS, victims);
    env.reg_read(CNT_GC_RELOCATIONS, relocations);
    env.reg_read(CNT_WRITES, writes);
    env.reg_read(FREE_SB, free_sb);
    ppl_model_note_set("summary_written", env.dump_status[4]);
    ppl_tb_report::info($sformatf(
                        "cut summary: %0d writes and %0d trims acknowledged before the dump, %0d GC victims, dump phase %0d",
                        env.writes_at_cut,
                        env.trims_at_cut,
                        victims,
                        env.dump_status[2:0]
                        ));
    ppl_tb_report::info($sformatf(
                        "run %0d: %0d writes, %0d GC victims, %0d GC relocations, FREE_SB %0d at the end of the dump",
                        runs,
                        writes,
                        victims,
                        relocations,
                        free_sb
                        ));
  endtask
endclass

// a cut while GC relocates LPAs that the host rewrites during the pass: each remap that finds the
// host's tag misses, and the host's data must survive the cut
class ppl_test_gc_host_rewrite_cut extends ppl_test_powercut;
  localparam int REWRITES = 48;
  typedef int lpa_list_t[$];

  function new(ppl_env env);
    super.new(env);
  endfunction

  // LPAs of the span that the block's map places in a superblock, found only to aim the writes
  function void lpas_by_superblock(ref lpa_list_t found[int]);
    found.delete();
    for (int lpa = 0; lpa < span; lpa++) begin
      int unsigned entry = env.dram.read32(cfg.map_base + 4 * longint'(lpa));
      ppa_t ppa = entry_ppa(entry);
      if (!entry[ENTRY_TAG_BIT]) begin
        found[int'(ppa.sb)].push_back(lpa);
      end
    end
  endfunction

  task body();
    bit [31:0] gc_status;
    bit [31:0] relocations;
    int victim_lpas[$];
    lpa_list_t by_superblock[int];
    int programs_before[int];
    longint start;
    int rewritten = 0;

    // only the second run of a chain is directed, the others are plain chain runs
    if (int'(ppl_model_note("runs")) != 1) begin
      super.body();
      return;
    end
    start_run();

    // where every LPA sits before GC starts, so the victim's LPAs are known when it is named
    lpas_by_superblock(by_superblock);
    env.reg_write(GC_WATERMARK, free_at_mount + 4);
    start = env.sys.cycle;
    do begin
      env.cycles(4);
      env.reg_read(GC_STATUS, gc_status);
    end while (!(gc_status[0] && by_superblock.exists(int'(gc_status[25:16]))) &&
               env.sys.cycle - start < 1_000_000);
    ppl_tb_report::check(gc_status[0], "GC did not start after the mount");
    if (by_superblock.exists(int'(gc_status[25:16]))) begin
      victim_lpas = by_superblock[int'(gc_status[25:16])];
    end
    ppl_tb_report::info($sformatf("GC relocates superblock %0d, which holds %0d LPAs of the span",
                                  gc_status[25:16], victim_lpas.size()));

    // a GC program that carries an LPA of the victim is seen at a flash channel, and the host
    // rewrites that LPA while the program runs, so its remap must miss
    foreach (victim_lpas[i]) begin
      programs_before[victim_lpas[i]] = env.nand_array.program_requests.exists(victim_lpas[i]) ?
          env.nand_array.program_requests[victim_lpas[i]] : 0;
    end
    start = env.sys.cycle;
    while (rewritten < REWRITES && rewritten < victim_lpas.size() &&
           env.sys.cycle - start < 300_000) begin
      env.cycles(1);
      foreach (victim_lpas[i]) begin
        int lpa = victim_lpas[i];
        if (!programs_before.exists(lpa)) begin
          continue;
        end
        if (env.nand_array.program_requests.exists(lpa) &&
            env.nand_array.program_requests[lpa] > programs_before[lpa]) begin
          programs_before.delete(lpa);
          write(lpa, rewritten % int'(cfg.geometry.host_streams));
          rewritten++;
        end
      end
    end
    env.cycles(ppl_tb_random::range(0, 1500));
    env.reg_read(GC_STATUS, gc_status);
    env.reg_read(CNT_GC_RELOCATIONS, relocations);
    ppl_tb_report::info($sformatf(
                        "%0d LPAs rewritten by the host while GC programmed them, GC_STATUS %h and %0d relocations at the cut",
                        rewritten,
                        gc_status,
                        relocations
                        ));
    ppl_tb_report::check(rewritten > 0, "no GC program of a victim LPA was seen to rewrite behind");
    cut_now();
  endtask
endclass

// trims of LPAs whose writes are still buffered, then a cut: the next mount must read them unmapped
class ppl_test_trim_buffered_cut extends ppl_test_powercut;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int base;
    if (cfg.nand_load != "") begin
      super.body();
      return;
    end
    start_run();
    base = int'(ppl_tb_random::below(span - 64));

    // a full stripe on stream 0 makes the first 16 LPAs durable in flash
    for (int i = 0; i < 16; i++) begin
      write(base + i, 0);
    end
    env.drain();

    // partial stripes are never padded, so these writes stay buffered until the dump
    env.reg_write(IDLE_TIMEOUT, 0);
    for (int i = 0; i < 8; i++) begin
      write(base + i, 1);
    end
    for (int i = 32; i < 40; i++) begin
      write(base + i, 2);
    end
    write(base + 33, 2);
    host.wait_idle(100_000);

    // buffered over a durable PPA, buffered over unmapped, written twice, and a range
    host.trim(base, 1);
    host.trim(base + 2, 2);
    host.trim(base + 32, 1);
    host.trim(base + 33, 1);
    host.trim(base + 36, 3);
    host.wait_idle(100_000);
    ppl_tb_report::info($sformatf("buffered LPAs from %0d trimmed, cut follows", base));
    env.cycles(ppl_tb_random::range(0, 200));
    cut_now();
  endtask
endclass
