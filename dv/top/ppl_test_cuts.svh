// directed cases of the power-cut chains; the run after each cut mounts and checks as top_powercut
virtual class ppl_test_cut extends ppl_test_powercut;
  function new(ppl_env env);
    super.new(env);
  endfunction

  // format, or mount and check what the run before left, with every LPA read back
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
      mount_and_check();
      env.read_back(0, span);
      env.scan_map();
    end else begin
      env.format();
      ppl_model_note_set("runs", runs + 1);
      check_free_pool(0);
    end
  endtask

  task writes(int count, int first = 0, int streams = 4);
    for (int k = 0; k < count; k++) begin
      write(first + int'(ppl_tb_random::below(span - first)), int'(ppl_tb_random::below(streams)));
    end
  endtask

  task cut();
    ppl_model_note_set("last_end", END_CUT);
    env.cut_power();
    env.cycles(int'(cfg.watchdog_cycles));
  endtask

  task dump_phase(output int phase);
    bit [31:0] value;
    env.reg_read(DUMP_STATUS, value);
    phase = int'(value[2:0]);
  endtask

  function int dump_superblock(bit [31:0] dump_status);
    return int'(dump_status[25:16]);
  endfunction
endclass

// a dump program that fails on a die in phase 2, where the slots go to the dump superblock
class ppl_test_dump_program_fail extends ppl_test_cut;
  int dump_sb;
  int planned = 2;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] value;
    cfg.idle_timeout = 0;
    start_run();
    writes(300);
    host.wait_idle(400_000);
    env.reg_read(DUMP_STATUS, value);
    dump_sb = dump_superblock(value);
    env.nand_array.fail_block_next[dump_sb] = planned;
    ppl_tb_report::info($sformatf("the next %0d programs into dump superblock %0d fail", planned,
                                  dump_sb));
    cut();
  endtask

  task dump_ended();
    bit [31:0] value;
    ppl_tb_report::check(env.nand_array.fail_block_next[dump_sb] == 0, $sformatf(
                         "%0d of %0d planned failures in the dump superblock were not reached",
                         env.nand_array.fail_block_next[dump_sb], planned));
    env.reg_read(CNT_PROG_FAILS, value);
    ppl_tb_report::check(value == env.nand_array.program_fails, $sformatf(
                         "CNT_PROG_FAILS %0d, the flash failed %0d programs", value,
                         env.nand_array.program_fails));
  endtask
endclass

// a host program in flight at the cut fails in phase 1, and its units must reach the dump
class ppl_test_dump_program_fail_phase1 extends ppl_test_cut;
  int host_sb;

  function new(ppl_env env);
    super.new(env);
  endfunction

  function bit program_in_flight(int blk);
    for (int c = 0; c < CHANNELS; c++) begin
      foreach (env.channels[c].busy[die]) begin
        if (env.channels[c].busy[die].hdr.op == FOP_PROGRAM &&
            int'(env.channels[c].busy[die].hdr.block) == blk) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  task body();
    longint start;
    cfg.idle_timeout = 0;
    start_run();
    for (int lpa = 0; lpa < 32; lpa++) begin
      write(lpa, 0);
    end
    env.drain(400_000);
    host_sb = env.nand_array.requested_block[0];
    for (int lpa = 32; lpa < 96; lpa++) begin
      write(lpa, 0);
    end
    writes(40, 100, 4);
    start = env.sys.cycle;
    while (!program_in_flight(host_sb) && env.sys.cycle - start < 100_000) begin
      env.cycles(1);
    end
    ppl_tb_report::check(program_in_flight(host_sb), $sformatf(
                         "no program of superblock %0d in flight", host_sb));
    env.nand_array.fail_block_next[host_sb] = 1;
    cut();
  endtask

  task dump_ended();
    bit [31:0] value;
    ppl_tb_report::check(env.nand_array.fail_block_next[host_sb] == 0,
                         "the program in flight at the cut did not fail");
    env.reg_read(CNT_PROG_FAILS, value);
    ppl_tb_report::check(value == env.nand_array.program_fails, $sformatf(
                         "CNT_PROG_FAILS %0d, the flash failed %0d programs", value,
                         env.nand_array.program_fails));
  endtask
endclass

// every log page of the dump fails once and is rewritten
class ppl_test_dump_log_fail extends ppl_test_cut;
  longint first_page;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] next_page;
    start_run();
    writes(300);
    host.wait_idle(400_000);
    env.reg_read(NEXT_PAGE_NO, next_page);
    first_page = longint'(next_page) - 1;
    for (longint page = first_page; page < first_page + 8; page++) begin
      env.nand_array.log_fail_page[page] = 1;
    end
    cut();
  endtask

  task dump_ended();
    bit [31:0] value;
    int failed = 0;
    for (longint page = first_page; page < first_page + 8; page++) begin
      if (env.nand_array.log_page_fails.exists(page)) begin
        failed++;
      end
    end
    ppl_tb_report::check(failed >= 2, $sformatf("only %0d log pages of the dump failed", failed));
    env.reg_read(CNT_LOG_REWRITES, value);
    ppl_tb_report::check(value == env.nand_array.log_program_fails, $sformatf(
                         "CNT_LOG_REWRITES %0d, the flash failed %0d log programs", value,
                         env.nand_array.log_program_fails));
    ppl_tb_report::info($sformatf("%0d log pages of the dump failed once", failed));
  endtask
endclass

// a cut while the health test draws its load, with the capacitor partly drained
class ppl_test_cut_during_health_test extends ppl_test_cut;
  localparam real Q48 = 281474976710656.0;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] value;
    longint start;
    start_run();
    writes(200);
    host.wait_idle(400_000);
    env.cap.test_amps = 2.0;
    env.reg_write(HT_THRESH_HIGH, 3490);
    env.reg_write(HT_THRESH_LOW, 3470);
    env.reg_write(HT_LOAD_CURRENT, 32'(longint'($floor(2.0 * cfg.clock_period() * Q48))));
    env.reg_write(HT_MARGIN, cfg.cost_units(0.2e-3));
    env.reg_write(HT_TIMEOUT, 4_000_000);
    env.reg_write(CTRL, CTRL_HT_START_MASK);
    start = env.sys.cycle;
    do begin
      env.cycles(4);
      env.reg_read(HT_STATUS, value);
    end while (!(value[0] && value[6:4] >= 3'd2) && env.sys.cycle - start < 400_000);
    ppl_tb_report::check(value[0] && value[6:4] >= 3'd2, $sformatf(
                         "the health test never drew its load, HT_STATUS %h", value));
    // the cut comes while the load has drained the capacitor part of the way to the lower threshold
    start = env.sys.cycle;
    while (env.cap.volts() > cfg.lsb_volts * (3480.0 + real'(ppl_tb_random::range(0, 8))) &&
           env.sys.cycle - start < 100_000) begin
      env.cycles(1);
    end
    env.reg_read(HT_STATUS, value);
    ppl_tb_report::check(value[0], $sformatf("the health test ended before the cut, HT_STATUS %h",
                                             value));
    ppl_tb_report::info($sformatf("cut with the capacitor at %g V during the health test, HT_STATUS %h",
                                  env.cap.volts(), value));
    cut();
  endtask

  task dump_ended();
    bit [31:0] value;
    env.reg_read(HT_STATUS, value);
    ppl_tb_report::check(value == 32'h0000_0104, $sformatf(
                         "HT_STATUS %h after the dump, expected 00000104: idle, aborted by the dump and no measurement",
                         value));
    ppl_tb_report::check(env.power.holdup_load_en === 1'b0, "holdup_load_en high after the dump");
  endtask
endclass

// a long trim expanding at the cut finishes its admitted chunk, drops the rest and ends
// ST_POWER_FAIL, and the dump's commits inside its range are never held
class ppl_test_trim_long_power_fail extends ppl_test_cut;
  localparam int FIRST = 1000;
  localparam int COUNT = 1792;
  localparam int CHUNK = 16;
  int trim_id;

  function new(ppl_env env);
    super.new(env);
  endfunction

  // after the mount the range holds an unmapped prefix of whole chunks and mapped LPAs after it
  task check_prefix();
    int unmapped = 0;
    int wrong = 0;
    for (int lpa = FIRST; lpa < FIRST + COUNT; lpa++) begin
      int unsigned entry = env.dram.read32(cfg.map_base + 4 * longint'(lpa));
      if (entry == ENTRY_UNMAPPED && unmapped == lpa - FIRST) begin
        unmapped++;
      end else if (entry == ENTRY_UNMAPPED) begin
        wrong++;
      end
    end
    ppl_tb_report::check(wrong == 0 && (unmapped % CHUNK == 0 || unmapped == COUNT), $sformatf(
                         "trim cut short: %0d LPAs unmapped from %0d on, %0d more unmapped after them",
                         unmapped, FIRST, wrong));
    ppl_tb_report::check(unmapped < COUNT, "the whole trim range is unmapped after a cut");
    ppl_tb_report::info($sformatf("the trim cut short unmapped %0d of %0d LPAs", unmapped, COUNT));
  endtask

  task body();
    if (cfg.nand_load != "") begin
      start_run();
      check_prefix();
      env.finish();
    end
    cfg.idle_timeout = 0;
    cfg.trim_chunk = CHUNK;
    start_run();
    for (int lpa = FIRST; lpa < FIRST + COUNT; lpa++) begin
      write(lpa, 0);
    end
    env.drain(2_000_000);

    // buffered rewrites at the far end of the range, whose commits the dump must make
    for (int lpa = FIRST + COUNT - 24; lpa < FIRST + COUNT; lpa++) begin
      write(lpa, 1);
    end
    host.wait_idle(200_000);
    host.keep_status = 1;
    host.trim(FIRST, COUNT);
    trim_id = host.last_id;
    env.cycles(ppl_tb_random::range(200, 1500));
    cut();
  endtask

  task dump_ended();
    host.wait_idle(50_000);
    ppl_tb_report::check(host.status_of.exists(trim_id) && host.status_of[trim_id] == ST_POWER_FAIL,
                         $sformatf("the TRIM cut by the dump ended %0d, expected ST_POWER_FAIL",
                                   host.status_of.exists(trim_id) ? host.status_of[trim_id] : -1));
  endtask
endclass

// two log pages fail back to back up to the rewrite limit just before the cut
class ppl_test_log_rewrite_window extends ppl_test_cut;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] next_page;
    int limit = int'(cfg.geometry.rewrite_limit);
    longint targets[2];
    longint start;
    cfg.snap_interval = 8;
    start_run();
    host.stop_traffic = 0;
    fork
      host.random_traffic(100_000, 0, span, 70, 20, 10);
    join_none
    env.cycles(ppl_tb_random::range(3000, 8000));
    env.reg_read(NEXT_PAGE_NO, next_page);
    targets[0] = longint'(next_page) + 2;
    targets[1] = longint'(next_page) + 3;
    foreach (targets[i]) begin
      env.nand_array.log_fail_page[targets[i]] = limit;
    end
    start = env.sys.cycle;
    while (!(env.nand_array.log_page_fails.exists(targets[1]) &&
             env.nand_array.log_page_fails[targets[1]] == limit &&
             env.nand_array.log_page_fails.exists(targets[0]) &&
             env.nand_array.log_page_fails[targets[0]] == limit) &&
           env.sys.cycle - start < 1_000_000) begin
      env.cycles(16);
    end
    ppl_tb_report::check(env.sys.cycle - start < 1_000_000, $sformatf(
                         "pages %0d and %0d did not fail %0d times each", targets[0], targets[1], limit));
    env.cycles(ppl_tb_random::range(0, 2000));
    cut();
  endtask
endclass

// a DRAM error on a commit, then the shutdown, whose dump writes every slot not yet durable
class ppl_test_dram_error_shutdown extends ppl_test_cut;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int errors_before;
    longint start;
    bit [31:0] value;
    start_run();
    host.stop_traffic = 0;
    fork
      host.random_traffic(2000, 0, span, 70, 20, 10);
    join_none
    env.cycles(3000);
    errors_before = env.dram.error_cycles.size();
    env.dram.inject_write_error(DRAM_MAP);
    start = env.sys.cycle;
    while (env.dram.error_cycles.size() == errors_before && env.sys.cycle - start < 200_000) begin
      env.cycles(1);
    end
    ppl_tb_report::check(env.dram.error_cycles.size() > errors_before,
                         "the injected write error was never given");
    env.cycles(500);
    host.stop_traffic = 1;
    host.wait_idle(400_000);
    env.reg_read(STATUS, value);
    ppl_tb_report::check((value & STATUS_FATAL_MASK) != 0, $sformatf(
                         "STATUS %h after a DRAM write error, FATAL not set", value));
    ppl_model_note_set("last_end", END_SHUTDOWN);
    env.shutdown();
    env.cycles(int'(cfg.watchdog_cycles));
  endtask
endclass

// a superblock closes empty while its last stripe still programs, and the cut comes before the
// stripe commits; the last die is bad in every log superblock, so holding its program never
// holds the log
class ppl_test_close_pending_commit extends ppl_test_cut;
  function new(ppl_env env);
    super.new(env);
  endfunction

  function int held_programs();
    int count = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      count += env.channels[c].held.size();
    end
    return count;
  endfunction

  task body();
    int units = int'(cfg.geometry.tlc_pages) * cfg.dies * UNITS_PER_PAGE;
    int last = units - UNITS_PER_PAGE;
    int held_die = cfg.dies - 1;
    int target;
    bit [31:0] free;
    bit [31:0] value;
    longint start;

    for (int sb = int'(cfg.geometry.log_sb_first); sb < int'(cfg.geometry.log_sb_first + cfg.geometry.log_sb_count); sb++) begin
      ppl_nand_block bad = env.nand_array.block(held_die, sb);
      bad.factory_bad = 1;
    end
    cfg.idle_timeout = 0;
    cfg.snap_interval = 4;
    start_run();

    // A takes every stripe but its last on stream 0, and every one of them is rewritten on stream 1
    for (int lpa = 0; lpa < last; lpa++) begin
      write(lpa, 0);
    end
    env.drain(2_000_000);
    target = env.nand_array.requested_block[0];
    for (int lpa = 0; lpa < last; lpa++) begin
      write(lpa, 1);
    end
    for (int lpa = 2100; lpa < 2356; lpa++) begin
      write(lpa, 2);
    end
    env.drain(2_000_000);
    env.reg_read(FREE_SB, free);

    // the last stripe of A is held, while trims move the durable sequence on
    env.nand_array.hold_die = held_die;
    env.nand_array.hold_block = target;
    env.nand_array.hold_from_gc = 0;
    for (int lpa = last; lpa < units; lpa++) begin
      write(lpa, 0);
    end
    start = env.sys.cycle;
    while (held_programs() == 0 && env.sys.cycle - start < 100_000) begin
      env.cycles(100);
    end
    ppl_tb_report::check(held_programs() > 0, "the last stripe of A was never programmed");
    for (int lpa = 2100; lpa < 2164; lpa++) begin
      host.trim(lpa, 1);
      env.cycles(500);
    end
    env.reg_read(FREE_SB, value);
    ppl_tb_report::check(value <= free, $sformatf(
                         "FREE_SB %0d, above %0d, while superblock %0d had its last stripe programming",
                         value, free, target));

    // the cut, after which the held program completes in the dump's first phase
    ppl_model_note_set("last_end", END_CUT);
    env.cut_power();
    env.cycles(200);
    for (int c = 0; c < CHANNELS; c++) begin
      env.channels[c].release_held();
    end
    env.nand_array.hold_die = -1;
    env.cycles(int'(cfg.watchdog_cycles));
  endtask
endclass

// a cut while an anchor block is being erased for reuse, with a factory-bad block in superblock 0
class ppl_test_anchor_rollover_cut extends ppl_test_log;
  bit cut_done;

  function new(ppl_env env);
    super.new(env);
  endfunction

  // the cut comes as a die starts to erase an anchor block that holds anchors
  virtual function void erase_started(int die, int blk);
    int reuse_before = anchor_reuse_erases;
    super.erase_started(die, blk);
    if (anchor_reuse_erases > reuse_before && !cut_done) begin
      cut_done = 1;
      ppl_model_note_set("last_end", 1);
      ppl_tb_report::info($sformatf("cut during the erase of die %0d block 0", die));
      env.cut_power();
    end
  endfunction

  task body();
    ppl_nand_block target;
    longint start;
    bad_anchor_die = int'(ppl_tb_random::below(cfg.dies));
    target = env.nand_array.block(bad_anchor_die, 0);
    target.factory_bad = 1;
    cfg.snap_interval = 4;
    env.dram.stall = 5;
    env.bring_up();
    ppl_model_note_set("runs", 1);
    start_watch();
    log_failures_wanted = cfg.dies - 2;
    env.reg_write(LOG_RESERVE, 8);
    host.stop_traffic = 0;
    fork
      host.random_traffic(100_000, 0, 3072, 70, 20, 10);
    join_none
    start = env.sys.cycle;
    while (!cut_done && env.sys.cycle - start < 2_500_000) begin
      env.cycles(1000);
    end
    ppl_tb_report::check(cut_done, $sformatf(
                         "no anchor block was erased for reuse, %0d anchor programs", anchor_programs));
    env.cycles(int'(cfg.watchdog_cycles));
  endtask
endclass

// a first cut writes its summary; after the mount a free superblock of that summary fills, and a
// second cut skips its summary, so the next mount must scan the map for its counts
class ppl_test_two_cuts_summary_skipped extends ppl_test_cut;
  localparam real ENERGY_UNIT = 1099511627776.0;

  function new(ppl_env env);
    super.new(env);
  endfunction

  // once phase 3 runs, the capacitor keeps less than the debt above Vmin, so phase 4 skips the
  // summary while phase 5 still has the energy for its page
  task drain_before_summary();
    bit [31:0] value;
    longint unsigned debt;
    real vmin = real'(cfg.vmin_code) * cfg.lsb_volts;
    real keep;
    do begin
      env.cycles(2);
      env.reg_read(DUMP_STATUS, value);
    end while (value[2:0] < 3'd3 && env.flash_powered);
    env.reg_read64(DEBT_LO, debt);
    keep = 0.7 * real'(debt) / ENERGY_UNIT;
    ppl_tb_report::info($sformatf("phase %0d: debt %g J, the capacitor keeps %g J above Vmin",
                                  value[2:0], real'(debt) / ENERGY_UNIT, keep));
    if (env.cap.energy > 0.5 * env.cap.capacitance * vmin * vmin + keep) begin
      env.cap.consume(env.cap.energy - 0.5 * env.cap.capacitance * vmin * vmin - keep);
    end
  endtask

  task body();
    runs = int'(ppl_model_note("runs"));
    if (runs >= 2) begin
      super.body();
      return;
    end
    start_run();
    if (!mounted_run) begin
      writes(400);
      host.wait_idle(400_000);
      cut();
    end

    // more than a superblock of writes, so superblocks free in the first summary fill
    for (int k = 0; k < int'(cfg.geometry.tlc_pages) * cfg.dies * UNITS_PER_PAGE + 256; k++) begin
      write(int'(ppl_tb_random::below(span)), int'(ppl_tb_random::below(2)));
    end
    host.wait_idle(2_000_000);
    fork
      drain_before_summary();
    join_none
    cut();
  endtask

  task dump_ended();
    ppl_tb_report::check(env.dump_status[4] == (runs == 0) && env.dump_status[5] == (runs == 1),
                         $sformatf("DUMP_STATUS %h after cut %0d: the summary must be %s", env.dump_status,
                                   runs + 1, runs == 0 ? "written" : "skipped"));
  endtask
endclass

// a shutdown with a summary, a mount with its counts and durable traffic, a reset without a dump
// and a mount that must scan the map
class ppl_test_remount_unclean_reset extends ppl_test_cut;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task settle();
    longint unsigned durable;
    longint unsigned last = 0;
    int quiet = 0;
    while (quiet < 8) begin
      env.cycles(2000);
      env.reg_read64(DURABLE_SEQ_LO, durable);
      quiet = durable == last ? quiet + 1 : 0;
      last = durable;
    end
  endtask

  task body();
    bit [31:0] value;
    runs = int'(ppl_model_note("runs"));
    if (runs >= 2) begin
      super.body();
      return;
    end
    cfg.snap_interval = 4;
    start_run();
    if (!mounted_run) begin
      writes(400);
      host.wait_idle(400_000);
      ppl_model_note_set("last_end", END_SHUTDOWN);
      env.shutdown();
      env.cycles(int'(cfg.watchdog_cycles));
    end

    // counts came from the summary; now writes into new superblocks, durable and read back
    writes(1500);
    env.drain(2_000_000);
    settle();
    env.read_back(0, span);

    // reset without a dump, and a mount whose counts must come from the scan
    env.reset_dut(8, 0);
    env.configure();
    env.mount();
    env.reg_read(RCV_STATUS, value);
    ppl_tb_report::check(value[3:0] == 4'd7 && !value[12], $sformatf(
                         "RCV_STATUS %h after a reset without a dump, counts must come from the scan",
                         value));
    env.read_back(0, span);
    env.scan_map();
    writes(200);
    host.wait_idle(400_000);
    cut();
  endtask
endclass

// a GC victim retired by an uncorrectable read, its record made durable, then a cut, after which
// the mount must keep the superblock retired with its units in place
class ppl_test_gc_uncorrectable_cut extends ppl_test_cut;
  ppl_flash_tally tally;

  function new(ppl_env env);
    super.new(env);
    tally = new(env.cfg, env.nand_array, env.sys);
    tally.keep = 1;
    tally.attach();

    // the first run collects its log pages as they are programmed, so that the retirement can
    // be found durable before the cut
    if (cfg.nand_load == "") begin
      tally.collect_log = 1;
      ppl_log_reset(int'(cfg.geometry.lpas), int'(cfg.geometry.segment_entries),
                    int'(cfg.geometry.superblocks),
                    int'(cfg.geometry.log_sb_count * cfg.geometry.slc_pages) * cfg.dies);
    end
  endfunction

  function int capacity();
    return cfg.dies * int'(cfg.geometry.tlc_pages) * UNITS_PER_PAGE;
  endfunction

  // superblock of an LPA in the block's map, or -1 for a tag or an unmapped entry
  function int sb_of(int lpa);
    int unsigned entry = env.dram.read32(cfg.map_base + 4 * longint'(lpa));
    ppa_t ppa = entry_ppa(entry);
    return entry[ENTRY_TAG_BIT] ? -1 : int'(ppa.sb);
  endfunction

  task set_watermark(int value);
    env.reg_write(GC_WATERMARK, value);
  endtask

  task wait_gc_idle(longint timeout);
    bit [31:0] value;
    longint start = env.sys.cycle;
    forever begin
      env.reg_read(GC_STATUS, value);
      if (!value[0] && tally.outstanding[ppl_flash_tally::GC_READ] == 0 &&
          tally.outstanding[ppl_flash_tally::GC_PROGRAM] == 0) begin
        return;
      end
      if (env.sys.cycle - start > timeout) begin
        ppl_tb_report::error($sformatf("GC still active after %0d cycles", timeout));
        return;
      end
      env.cycles(256);
    end
  endtask

  // durable sequence unchanged over eight reads 2,000 cycles apart
  task settle();
    longint unsigned durable;
    longint unsigned last = 0;
    int quiet = 0;
    while (quiet < 8) begin
      env.cycles(2000);
      env.reg_read64(DURABLE_SEQ_LO, durable);
      quiet = durable == last ? quiet + 1 : 0;
      last = durable;
    end
  endtask

  task retire_and_cut();
    int size = capacity();
    int victim;
    int broken = size / 2 + UNITS_PER_PAGE + 3;
    ppa_t ppa;
    bit [31:0] free_sb;
    longint start;

    // one superblock of stream 0, every other stripe trimmed, one live unit uncorrectable
    for (int k = 0; k < size; k++) begin
      write(k, 0);
      if (k == size - UNITS_PER_PAGE - 1) begin
        env.drain(2_000_000);
      end
    end
    env.drain(2_000_000);
    victim = sb_of(0);
    for (int k = 0; k < size; k++) begin
      if (sb_of(k) != victim) begin
        ppl_tb_report::error($sformatf("LPA %0d is in superblock %0d, not in %0d with LPA 0", k,
                                       sb_of(k), victim));
        return;
      end
    end
    for (int k = 0; k < size; k += 2 * UNITS_PER_PAGE) begin
      host.trim(k, UNITS_PER_PAGE);
    end
    env.drain();
    ppa = entry_ppa(env.dram.read32(cfg.map_base + 4 * longint'(broken)));
    env.nand_array.make_uncorrectable(int'(ppa.die), int'(ppa.sb), int'(ppa.page), int'(ppa.unit));

    // the only closed superblock is the victim, and its pass ends at the uncorrectable unit
    env.reg_read(FREE_SB, free_sb);
    set_watermark(int'(free_sb) + 1);
    start = env.sys.cycle;
    while (tally.victims.size() == 0 && env.sys.cycle - start < 1_000_000) begin
      env.cycles(256);
    end
    env.cycles(100_000);
    set_watermark(0);
    wait_gc_idle(1_000_000);
    env.drain();
    ppl_tb_report::check(tally.victims.size() == 1 && tally.victims[0] == victim, $sformatf(
                         "%0d victims, the first %0d; expected superblock %0d only",
                         tally.victims.size(),
                         tally.victims.size() > 0 ? tally.victims[0] : -1,
                         victim
                         ));
    ppl_tb_report::check(tally.uncorrectable_reads > 0, "no GC read met the uncorrectable unit");
    env.scan_map();
    ppl_tb_report::info($sformatf("superblock %0d retired with %0d valid units, LPA %0d uncorrectable",
                                  victim, ppl_model_scan_valid_count(victim), broken));
    ppl_tb_report::check(ppl_model_scan_valid_count(victim) > 0, $sformatf(
                         "superblock %0d kept no unit after its uncorrectable read", victim));

    // more records after the retirement, all durable before the cut
    for (int k = 0; k < 64; k++) begin
      write(2 * size + k, 1);
    end
    env.drain();
    settle();
    ppl_tb_report::check(tally.replay_collected() > 0 && ppl_log_sb_retired(victim) == 1, $sformatf(
                         "the log programmed before the cut does not retire superblock %0d: %s",
                         victim, ppl_log_message()));
    ppl_model_note_set("retired_sb", victim);
    ppl_model_note_set("broken_lpa", broken);
    cut();
  endtask

  task check_after_mount();
    int size = capacity();
    int retired = int'(ppl_model_note("retired_sb"));
    int broken = int'(ppl_model_note("broken_lpa"));
    int control;
    string victims = "";
    bit [31:0] free_before;
    bit [31:0] free_after;
    int trims = 0;

    // the mount read every LPA back, with a media error only for the broken unit left in place
    ppl_tb_report::check(ppl_log_sb_retired(retired) == 1 || ppl_log_summary_state(retired) == SBS_RETIRED,
                         $sformatf("the log read at the mount does not retire superblock %0d", retired));
    ppl_tb_report::check(ppl_model_scan_valid_count(retired) > 0, $sformatf(
                         "superblock %0d holds no valid unit after the mount", retired));
    ppl_tb_report::check(sb_of(broken) == retired && env.cpl.media_errors > 0, $sformatf(
                         "LPA %0d maps to superblock %0d, %0d media errors on the read back",
                         broken, sb_of(broken), env.cpl.media_errors));

    // GC running long enough to take every other closed superblock never takes the retired one
    env.reg_read(FREE_SB, free_before);
    set_watermark(int'(free_before) + 1);
    env.cycles(400_000);
    set_watermark(0);
    wait_gc_idle(1_000_000);
    env.drain();
    foreach (tally.victims[i]) begin
      victims = {victims, $sformatf(" %0d", tally.victims[i])};
    end
    ppl_tb_report::info($sformatf("GC victims after the mount:%s", victims));
    ppl_tb_report::check(tally.victims.size() > 0, "GC took no victim after the mount");
    ppl_tb_report::check(!tally.gc_reads_of.exists(retired), $sformatf(
                         "GC read the retired superblock %0d %0d times after the mount",
                         retired, tally.gc_reads_of.exists(retired) ? tally.gc_reads_of[retired] : 0));

    // a control superblock filled on a stream of its own, and a stream with room for the writes
    // below, so nothing opens while the pool is counted
    for (int k = 0; k < size; k++) begin
      write(2 * size + k, 2);
    end
    env.drain(2_000_000);
    control = sb_of(2 * size);
    for (int k = 0; k < size; k++) begin
      if (sb_of(2 * size + k) != control) begin
        ppl_tb_report::error($sformatf("LPA %0d is in superblock %0d, not in the control superblock %0d",
                                       2 * size + k, sb_of(2 * size + k), control));
        return;
      end
    end
    for (int k = 0; k < 64; k++) begin
      write(3 * size + k, 1);
    end
    env.drain();
    settle();
    env.cycles(20_000);

    // both emptied by trims, after which the control must be freed and the retired one must not
    env.reg_read(FREE_SB, free_before);
    for (int k = 0; k < size; k += UNITS_PER_PAGE) begin
      host.trim(2 * size + k, UNITS_PER_PAGE);
    end
    for (int lpa = 0; lpa < span; lpa++) begin
      if (sb_of(lpa) == retired) begin
        host.trim(lpa, 1);
        trims++;
      end
    end
    for (int k = 0; k < 64; k++) begin
      write(3 * size + 64 + k, 1);
    end
    env.drain();
    settle();
    env.cycles(100_000);
    env.reg_read(FREE_SB, free_after);
    env.scan_map();
    ppl_tb_report::info($sformatf(
                        "%0d LPAs trimmed in the retired superblock %0d and %0d in the control %0d, FREE_SB %0d before, %0d after",
                        trims, retired, size, control, free_before, free_after));
    ppl_tb_report::check(ppl_model_scan_valid_count(retired) == 0 && ppl_model_scan_valid_count(control) == 0,
                         $sformatf("after the trims superblock %0d holds %0d valid units and %0d holds %0d",
                                   retired, ppl_model_scan_valid_count(retired), control,
                                   ppl_model_scan_valid_count(control)));
    ppl_tb_report::check(free_after == free_before + 1, $sformatf(
                         "FREE_SB rose from %0d to %0d; only the control superblock %0d may be freed",
                         free_before, free_after, control));
    ppl_tb_report::check(!tally.last_erase_request.exists(retired), $sformatf(
                         "the retired superblock %0d was erased after the mount", retired));
    env.read_back(0, span);
    env.finish();
  endtask

  task body();
    start_run();
    if (mounted_run) begin
      check_after_mount();
    end else begin
      retire_and_cut();
    end
  endtask
endclass

// records counted by full pages: after a cut and a mount, writes whose commits each close a log
// page of their own bring the free pages down to the reserve; intake must hold there, the held
// writes must complete once pages free, and a cut during a second hold must find room for the
// dump's pages, its commit page last
class ppl_test_log_space_single_records extends ppl_test_cut;
  // the log reserve bound of the test configuration, which covers k stops
  localparam int RESERVE = 62;
  localparam int HELD_WRITES = 16;
  localparam longint HOLD_LIMIT = 1_500_000;
  localparam logic [7:0] PAGE_COMMIT = 8'd3;
  // D, the dump's pages with nothing pending in the test configuration
  localparam int DUMP_PAGES = 5;

  // the lowest free count of a hold without a stop: the reserve less the snapshot pages that free
  // the oldest log superblock, the dump's pages and two
  localparam int HOLD_FLOOR = RESERVE - 12 - DUMP_PAGES - 2;

  // late writes take LPAs of their own, above those written and trimmed one at a time
  localparam int LATE_WRITES = 9;
  localparam int LATE_FIRST = 3000;

  int lowest_free = 1 << 30;
  int lowest_in_holds = 1 << 30;
  int written[$];
  int late_before;
  int late_acknowledged = -1;
  longint unsigned page_at_cut;
  int unsigned mount_no;

  function new(ppl_env env);
    super.new(env);
  endfunction

  // STATUS is read first, because an erase ending between the two reads raises the free count
  task sample_free(output bit [31:0] free, output bit [31:0] status);
    env.reg_read(STATUS, status);
    env.reg_read(LOG_FREE, free);
    if (int'(free) < lowest_free) begin
      lowest_free = int'(free);
    end
    ppl_tb_report::check(free > 0, "the log filled up");
    ppl_tb_report::check((status & STATUS_HOLD_LOG_MASK) != 0 || int'(free) >= RESERVE - 1,
                         $sformatf("LOG_FREE %0d below LOG_RESERVE %0d without HOLD_LOG, STATUS %h",
                                   free, RESERVE, status));
  endtask

  // log pages of one mount numbered in [first, last), and those of them holding a single record
  function void count_pages(int unsigned mount, longint first, longint last, output int pages,
                             output int singles);
    bit seen[longint];
    pages = 0;
    singles = 0;
    for (int sb = int'(cfg.geometry.log_sb_first); sb < int'(cfg.geometry.log_sb_first + cfg.geometry.log_sb_count); sb++) begin
      for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
        for (int die = 0; die < cfg.dies; die++) begin
          ppl_nand_page held = env.nand_array.readable_page(die, sb, page);
          if (held != null && held.unit_list[UNITS_PER_PAGE-1] != null) begin
            bit [AXI_DATA_W-1:0] trailer = env.nand_array.unit_beat(
                held.unit_list[UNITS_PER_PAGE-1], 126
            );
            longint number = longint'(trailer[127:96]);
            if (trailer[31:0] == 32'h474c_5050 && trailer[95:64] == mount && trailer[39:32] == 8'd1 &&
                number >= first && number < last && !seen.exists(number)) begin
              seen[number] = 1;
              pages++;
              singles += trailer[207:192] == 16'd1;
            end
          end
        end
      end
    end
  endfunction

  // one write at a time, each waiting until the page its commit went to has closed on the page
  // timer. Near the reserve, writes on the other streams follow: with a long pad timeout their
  // commits come in the hold, and with none they stay buffered for the dump, while single trims
  // of written LPAs, one page each, bring the log the rest of the way
  task approach_reserve(string when, bit keep_buffered);
    bit [31:0] free;
    bit [31:0] status;
    bit [31:0] next_page;
    bit [31:0] closed;
    bit [31:0] first_page;
    bit [31:0] mount;
    longint start = env.sys.cycle;
    longint waited;
    int pages = 0;
    int late = 0;
    int numbered;
    int singles;
    env.reg_read(NEXT_PAGE_NO, first_page);
    env.reg_read(MOUNT_NO, mount);
    env.reg_write(IDLE_TIMEOUT, 64);
    forever begin
      sample_free(free, status);
      if ((status & STATUS_HOLD_LOG_MASK) != 0) begin
        break;
      end
      if (env.sys.cycle - start > 3_000_000) begin
        ppl_tb_report::error($sformatf("%s: LOG_FREE %0d after %0d cycles, the reserve %0d not reached",
                                       when, free, env.sys.cycle - start, RESERVE));
        return;
      end
      env.reg_read(NEXT_PAGE_NO, next_page);
      if (int'(free) <= RESERVE + 3 && late < LATE_WRITES) begin
        if (late == 0) begin
          env.reg_write(IDLE_TIMEOUT, keep_buffered ? 0 : 12_000);
          late_before = env.cpl.ok_of.exists(HOP_WRITE) ? env.cpl.ok_of[HOP_WRITE] : 0;
        end
        write(LATE_FIRST + late, 1 + late % 3);
        late++;
        if (!keep_buffered) begin
          env.cycles(5000);
          continue;
        end
      end
      if (late > 0 && keep_buffered) begin
        host.trim(written.pop_front(), 1);
      end else begin
        written.push_back(int'(ppl_tb_random::below(LATE_FIRST)));
        write(written[$], 0);
      end
      waited = env.sys.cycle;
      do begin
        env.cycles(200);
        env.reg_read(NEXT_PAGE_NO, closed);
        env.reg_read(STATUS, status);
      end while (closed == next_page && (status & STATUS_HOLD_LOG_MASK) == 0 &&
                 env.sys.cycle - waited < 40_000);
      pages++;
    end
    ppl_tb_report::info($sformatf(
                        "%s: HOLD_LOG at LOG_FREE %0d after %0d single-record pages and %0d late writes, %0d cycles",
                        when, free, pages, late, env.sys.cycle - start));
    ppl_tb_report::check(int'(free) <= RESERVE + 1, $sformatf(
                         "%s: intake held at LOG_FREE %0d, above LOG_RESERVE %0d and its one page of lag",
                         when, free, RESERVE));
    ppl_tb_report::check(late > 0, $sformatf("%s: no write was sent near the reserve", when));

    // the pages of the approach, as flash holds them
    env.reg_read(NEXT_PAGE_NO, next_page);
    count_pages(mount, longint'(first_page), longint'(next_page), numbered, singles);
    ppl_tb_report::info($sformatf("%s: %0d of the %0d log pages numbered %0d to %0d hold one record",
                                  when, singles, numbered, first_page, next_page - 1));
    ppl_tb_report::check(singles * 10 >= numbered * 9, $sformatf(
                         "%s: only %0d of %0d log pages hold a single record, so the log was not filled by them",
                         when, singles, numbered));
  endtask

  // while a segment has no snapshot since the format, intake holds one page above the reserve for
  // it, so a short interval first gives every segment one
  task snapshot_every_segment();
    bit [31:0] first;
    bit [31:0] taken;
    int segments = int'((cfg.geometry.lpas + cfg.geometry.segment_entries - 1) /
                        cfg.geometry.segment_entries);
    longint start = env.sys.cycle;
    env.reg_read(CNT_SNAPSHOTS, first);
    env.reg_write(SNAP_INTERVAL, 2);
    do begin
      writes(16, 0, 2);
      host.wait_idle(200_000);
      env.reg_read(CNT_SNAPSHOTS, taken);
    end while (int'(taken - first) < 2 * segments && env.sys.cycle - start < 1_000_000);
    env.reg_write(SNAP_INTERVAL, cfg.snap_interval);
    ppl_tb_report::check(int'(taken - first) >= 2 * segments, $sformatf(
                         "%0d snapshots in %0d cycles of writes at SNAP_INTERVAL 2", taken - first,
                         env.sys.cycle - start));
  endtask

  // writes sent into the hold; none may complete while it lasts
  task send_held(output bit [31:0] writes_held, output int outstanding);
    for (int k = 0; k < HELD_WRITES; k++) begin
      write(int'(ppl_tb_random::below(span)), k % 4);
    end
    env.cycles(2000);
    env.reg_read(CNT_WRITES, writes_held);
    outstanding = host.in_flight;
  endtask

  task hold_and_release();
    bit [31:0] free;
    bit [31:0] status;
    bit [31:0] writes_held;
    bit [31:0] writes;
    int outstanding;
    longint start = env.sys.cycle;
    send_held(writes_held, outstanding);
    lowest_free = 1 << 30;
    do begin
      env.reg_read(CNT_WRITES, writes);
      sample_free(free, status);
      if ((status & STATUS_HOLD_LOG_MASK) != 0) begin
        ppl_tb_report::check(writes == writes_held, $sformatf(
                             "CNT_WRITES rose from %0d to %0d while HOLD_LOG stayed high",
                             writes_held, writes));
      end
      env.cycles(200);
    end while ((status & STATUS_HOLD_LOG_MASK) != 0 && env.sys.cycle - start < HOLD_LIMIT);
    lowest_in_holds = lowest_free;
    ppl_tb_report::check((status & STATUS_HOLD_LOG_MASK) == 0, $sformatf(
                         "HOLD_LOG still high %0d cycles after it rose, LOG_FREE %0d",
                         HOLD_LIMIT, free));
    host.wait_idle(400_000);
    env.reg_read(CNT_WRITES, writes);
    ppl_tb_report::check(outstanding >= HELD_WRITES && writes == writes_held + outstanding,
                         $sformatf("CNT_WRITES %0d after the hold, %0d before it and %0d writes held",
                                   writes, writes_held, outstanding));
    ppl_tb_report::info($sformatf(
                        "hold lasted %0d cycles, LOG_FREE fell to %0d in it and reads %0d after it",
                        env.sys.cycle - start, lowest_in_holds, free));
  endtask

  // a cut while the hold lasts, once the free pages are within a few of the lowest a hold reaches,
  // where the records still to come must not take a page each
  task hold_and_cut();
    bit [31:0] free;
    bit [31:0] status;
    bit [31:0] writes_held;
    bit [31:0] next_page;
    int outstanding;
    longint start = env.sys.cycle;
    int threshold = ppl_tb_random::range(HOLD_FLOOR + 2, HOLD_FLOOR + 4);
    send_held(writes_held, outstanding);
    lowest_free = 1 << 30;
    do begin
      sample_free(free, status);
      env.cycles(50);
    end while ((status & STATUS_HOLD_LOG_MASK) != 0 && int'(free) > threshold &&
               env.sys.cycle - start < HOLD_LIMIT);
    env.cycles(ppl_tb_random::range(0, 400));
    env.reg_read(NEXT_PAGE_NO, next_page);
    page_at_cut = next_page;
    late_acknowledged = (env.cpl.ok_of.exists(HOP_WRITE) ? env.cpl.ok_of[HOP_WRITE] : 0) - late_before;
    ppl_tb_report::info($sformatf(
                        "cut %0d cycles into the hold, LOG_FREE %0d (lowest %0d, aimed at %0d), STATUS %h, NEXT_PAGE_NO %0d",
                        env.sys.cycle - start, free, lowest_free, threshold, status, next_page));
    if ((status & STATUS_HOLD_LOG_MASK) == 0) begin
      ppl_tb_report::info($sformatf("the hold ended before LOG_FREE reached %0d", threshold));
    end
    ppl_tb_report::check(lowest_in_holds <= HOLD_FLOOR + 4 || lowest_free <= HOLD_FLOOR + 4,
                         $sformatf(
                         "LOG_FREE fell only to %0d and %0d in the two holds, never within 4 pages of the lowest a hold reaches (%0d)",
                         lowest_in_holds, lowest_free, HOLD_FLOOR));
    ppl_tb_report::check(lowest_in_holds >= HOLD_FLOOR && lowest_free >= HOLD_FLOOR, $sformatf(
                         "LOG_FREE fell to %0d and %0d in the two holds, below the lowest a hold reaches (%0d)",
                         lowest_in_holds, lowest_free, HOLD_FLOOR));
    cut();
  endtask

  // the newest log page of this mount must be the dump's commit page
  task dump_ended();
    bit [31:0] free;
    longint newest = -1;
    bit [7:0] newest_type = 0;
    int commits = 0;
    env.reg_read(MOUNT_NO, mount_no);
    for (int sb = int'(cfg.geometry.log_sb_first); sb < int'(cfg.geometry.log_sb_first + cfg.geometry.log_sb_count); sb++) begin
      for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
        for (int die = 0; die < cfg.dies; die++) begin
          ppl_nand_page held = env.nand_array.readable_page(die, sb, page);
          if (held != null && held.unit_list[UNITS_PER_PAGE-1] != null) begin
            bit [AXI_DATA_W-1:0] trailer = env.nand_array.unit_beat(
                held.unit_list[UNITS_PER_PAGE-1], 126
            );
            if (trailer[31:0] == 32'h474c_5050 && trailer[95:64] == mount_no) begin
              if (longint'(trailer[127:96]) > newest) begin
                newest = longint'(trailer[127:96]);
                newest_type = trailer[39:32];
              end
              if (trailer[39:32] == PAGE_COMMIT && longint'(trailer[127:96]) + 1 >= page_at_cut) begin
                commits++;
              end
            end
          end
        end
      end
    end
    env.reg_read(LOG_FREE, free);
    ppl_tb_report::info($sformatf(
                        "dump ended with LOG_FREE %0d, newest page %0d of mount %0d has type %0d",
                        free, newest, mount_no, newest_type));
    ppl_tb_report::check(commits == 1 && newest_type == PAGE_COMMIT, $sformatf(
                         "%0d commit pages of the dump in flash, the newest page of mount %0d (%0d) has type %0d",
                         commits, mount_no, newest, newest_type));
    ppl_tb_report::check(free > 0, "the dump left no free log page");
    // writes admitted just before the cut complete during the dump and are dumped with the rest
    if (late_acknowledged >= 0) begin
      late_acknowledged = (env.cpl.ok_of.exists(HOP_WRITE) ? env.cpl.ok_of[HOP_WRITE] : 0) - late_before;
      ppl_tb_report::check(late_acknowledged > 0 && env.dump_units == late_acknowledged, $sformatf(
                           "DUMP_UNITS %0d, %0d writes were acknowledged and left buffered for the dump",
                           env.dump_units, late_acknowledged));
    end
  endtask

  task body();
    runs = int'(ppl_model_note("runs"));
    if (runs >= 2) begin
      super.body();
      return;
    end
    start_run();
    if (!mounted_run) begin
      writes(200, 0, 4);
      host.wait_idle(400_000);
      cut();
    end
    env.reg_write(LOG_RESERVE, RESERVE);
    snapshot_every_segment();
    approach_reserve("first approach", 0);
    hold_and_release();
    approach_reserve("second approach", 1);
    hold_and_cut();
  endtask
endclass

// a log of part-full pages: bursts of writes, each followed by a quiet spell in which the page
// timer closes the open page, then a shutdown; the mount must replay the log at the target rate
class ppl_test_replay_rate_partial extends ppl_test_cut;
  localparam int BURSTS = 20;
  localparam int BURST_MIN = 200;
  localparam int BURST_MAX = 400;
  localparam int QUIET_CYCLES = 6000;
  localparam int FULL_RECORDS = 1024;
  localparam int TARGET_PERMILLE = 500;
  localparam int DRAM_LATENCY = 120;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    start_run();
    if (mounted_run) begin
      check_rate();
      env.finish();
      return;
    end

    // no snapshot in the whole log
    env.reg_write(SNAP_INTERVAL, 32'hffff_ffff);

    for (int burst = 0; burst < BURSTS; burst++) begin
      writes(ppl_tb_random::range(BURST_MIN, BURST_MAX));
      host.wait_idle(400_000);
      env.cycles(QUIET_CYCLES);
    end
    ppl_tb_report::info($sformatf("%0d writes in %0d bursts", host.acked_writes, BURSTS));

    ppl_model_note_set("last_end", END_SHUTDOWN);
    env.shutdown();
    env.cycles(int'(cfg.watchdog_cycles));
  endtask

  // the rate in RCV_RECORDS over RCV_CYCLES, on pages as the model decodes them from the flash
  task check_rate();
    bit [31:0] pages;
    bit [31:0] records;
    bit [31:0] cycles;
    int log_pages = 0;
    int part_full = 0;
    longint total = 0;
    string fill = "";
    real mean;
    real records_rate;
    real deltas_rate;

    // every read and write answered after the latency, with no stall on any channel
    ppl_tb_report::check(env.dram.stall == 0 && cfg.dram_latency == DRAM_LATENCY, $sformatf(
                         "DRAM at %0d cycles with %0d%% stalls, the rate is measured at %0d cycles without",
                         cfg.dram_latency,
                         env.dram.stall,
                         DRAM_LATENCY
                         ));

    for (int i = 0; i < ppl_log_applied_pages(); i++) begin
      int count = ppl_log_applied_records(i);
      if (count >= 0) begin
        log_pages++;
        total += count;
        part_full += count < FULL_RECORDS;
        fill = {fill, $sformatf(" %0d", count)};
      end
    end
    mean = log_pages > 0 ? real'(total) / real'(log_pages) : 0.0;

    env.reg_read(RCV_PAGES, pages);
    env.reg_read(RCV_RECORDS, records);
    env.reg_read(RCV_CYCLES, cycles);
    records_rate = cycles > 0 ? real'(records) / real'(cycles) : 0.0;
    deltas_rate = cycles > 0 ? real'(ppl_log_deltas()) / real'(cycles) : 0.0;
    ppl_tb_report::info($sformatf("records of each log page replayed:%s", fill));
    ppl_tb_report::info($sformatf(
                        "part-full replay rate: %0d pages replayed (RCV_PAGES %0d), %0d log pages, %0d with a segment, %0d below %0d records, %.1f records a page; RCV_RECORDS %0d (%0d records, %0d deltas in the log) in RCV_CYCLES %0d: %.3f records and %.3f deltas per cycle, %.0f cycles a page replayed; mount %0d cycles",
                        ppl_log_applied_pages(),
                        pages,
                        log_pages,
                        ppl_log_segment_pages(),
                        part_full,
                        FULL_RECORDS,
                        mean,
                        records,
                        ppl_log_records(),
                        ppl_log_deltas(),
                        cycles,
                        records_rate,
                        deltas_rate,
                        ppl_log_applied_pages() > 0 ?
                            real'(cycles) / real'(ppl_log_applied_pages()) : 0.0,
                        mount_cycles
                        ));

    // the case: most pages part full, none with a segment
    ppl_tb_report::check(log_pages > 0 && 2 * part_full > log_pages && mean < real'(FULL_RECORDS) &&
                             ppl_log_segment_pages() == 0, $sformatf(
                         "the case did not arise: %0d log pages, %0d below %0d records, %.1f records a page, %0d with a segment",
                         log_pages,
                         part_full,
                         FULL_RECORDS,
                         mean,
                         ppl_log_segment_pages()
                         ));

    // the count must lie inside the mount as seen at the ports
    ppl_tb_report::check(cycles > 0 && longint'(cycles) <= mount_cycles, $sformatf(
                         "RCV_CYCLES %0d, the mount took %0d cycles", cycles, mount_cycles));

    ppl_tb_report::check(1000.0 * records_rate >= real'(TARGET_PERMILLE), $sformatf(
                         "replay below the target of %.3f: %.3f records per cycle, RCV_RECORDS %0d in RCV_CYCLES %0d",
                         real'(TARGET_PERMILLE) / 1000.0,
                         records_rate,
                         records,
                         cycles
                         ));
    ppl_tb_report::check(1000.0 * deltas_rate >= real'(TARGET_PERMILLE), $sformatf(
                         "replay below the target of %.3f: %.3f deltas per cycle, %0d deltas in RCV_CYCLES %0d",
                         real'(TARGET_PERMILLE) / 1000.0,
                         deltas_rate,
                         ppl_log_deltas(),
                         cycles
                         ));
  endtask
endclass
