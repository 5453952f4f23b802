// every event counter against counts the testbench keeps from the ports, through GC, faults,
// a health test, a held admission, a dump, a reset and a mount
class ppl_test_event_counters extends ppl_gc_test;
  localparam int COUNTERS = 18;

  // testbench counts at the last reset of the block
  int base_ok[int];
  int base_not_ok;
  int base_hits;
  int base_releases;
  int base_requests[ppl_flash_tally::KINDS];
  int base_passed[ppl_flash_tally::KINDS];
  int base_failed[ppl_flash_tally::KINDS];
  int base_live[ppl_flash_tally::KINDS];
  int base_pads;
  int base_uncorrectable;
  int base_snapshots;
  int base_victims;

  function new(ppl_env env);
    super.new(env);
  endfunction

  function void take_base();
    base_ok = env.cpl.ok_of;
    base_not_ok = env.cpl.not_ok;
    base_hits = env.cpl.hits;
    base_releases = env.cpl.release_beats;
    base_requests = tally.requests;
    base_passed = tally.passed;
    base_failed = tally.failed;
    base_live = tally.live_units;
    base_pads = tally.pad_units;
    base_uncorrectable = env.cpl.media_errors;
    base_snapshots = tally.snapshot_pages.size();
    base_victims = tally.victims.size();
  endfunction

  function int ok(int opcode);
    return (env.cpl.ok_of.exists(opcode) ? env.cpl.ok_of[opcode] : 0) -
        (base_ok.exists(opcode) ? base_ok[opcode] : 0);
  endfunction

  function int data(bit failures);
    int total = 0;
    foreach (tally.requests[k]) begin
      if (k inside {ppl_flash_tally::HOST_PROGRAM, ppl_flash_tally::GC_PROGRAM,
                    ppl_flash_tally::DUMP_PROGRAM}) begin
        total += failures ? tally.failed[k] - base_failed[k] : tally.requests[k] - base_requests[k];
      end
    end
    return total;
  endfunction

  // a snapshot counts when taken, and its page may still be open, so one more is allowed
  // unless every page has been written out
  task check_all(string when, bit flushed);
    bit [31:0] value;
    int snapshots = tally.snapshot_pages.size() - base_snapshots;
    ppl_tb_report::info($sformatf("counters %s", when));
    expect_counter(CNT_WRITES, {"CNT_WRITES ", when}, ok(HOP_WRITE));
    expect_counter(CNT_READS, {"CNT_READS ", when}, ok(HOP_READ));
    expect_counter(CNT_BUFFER_HITS, {"CNT_BUFFER_HITS ", when}, env.cpl.hits - base_hits);
    expect_counter(CNT_TRIMS, {"CNT_TRIMS ", when}, ok(HOP_TRIM));
    expect_counter(CNT_ERRORS, {"CNT_ERRORS ", when}, env.cpl.not_ok - base_not_ok);
    expect_counter(CNT_RELEASES, {"CNT_RELEASES ", when}, env.cpl.release_beats - base_releases);
    expect_counter(CNT_STRIPES, {"CNT_STRIPES ", when}, data(0));
    expect_counter(CNT_PAD_UNITS, {"CNT_PAD_UNITS ", when}, tally.pad_units - base_pads);
    expect_counter(CNT_PROG_FAILS, {"CNT_PROG_FAILS ", when}, data(1));
    expect_counter(CNT_ERASE_FAILS, {"CNT_ERASE_FAILS ", when},
                   tally.failed[ppl_flash_tally::ERASE] - base_failed[ppl_flash_tally::ERASE]);
    expect_counter(CNT_READ_UNCORR, {"CNT_READ_UNCORR ", when},
                   env.cpl.media_errors - base_uncorrectable);
    expect_counter(CNT_LOG_PAGES, {"CNT_LOG_PAGES ", when},
                   tally.passed[ppl_flash_tally::LOG_PAGE] - base_passed[ppl_flash_tally::LOG_PAGE]);
    expect_counter(CNT_LOG_REWRITES, {"CNT_LOG_REWRITES ", when},
                   tally.failed[ppl_flash_tally::LOG_PAGE] - base_failed[ppl_flash_tally::LOG_PAGE]);
    env.reg_read(CNT_SNAPSHOTS, value);
    ppl_tb_report::check(int'(value) == snapshots || (!flushed && int'(value) == snapshots + 1),
                         $sformatf(
                         "CNT_SNAPSHOTS %s reads %0d, %0d snapshot pages were written",
                         when,
                         value,
                         snapshots
                         ));
    expect_counter(CNT_GC_VICTIMS, {"CNT_GC_VICTIMS ", when}, tally.victims.size() - base_victims);
    expect_counter(CNT_GC_RELOCATIONS, {"CNT_GC_RELOCATIONS ", when},
                   tally.live_units[ppl_flash_tally::GC_PROGRAM] - base_live[ppl_flash_tally::GC_PROGRAM]);
    expect_counter(CNT_ERASES, {"CNT_ERASES ", when},
                   tally.passed[ppl_flash_tally::ERASE] - base_passed[ppl_flash_tally::ERASE]);
  endtask

  task admit_held(output int value);
    bit [31:0] word;
    env.reg_read(CNT_ADMIT_HELD, word);
    value = int'(word);
  endtask

  task counters_zero(string when);
    bit [31:0] value;
    for (int k = 0; k < COUNTERS; k++) begin
      env.reg_read(CNT_WRITES + 12'(4 * k), value);
      ppl_tb_report::check(value == 0, $sformatf(
                           "counter at %h reads %0d %s", CNT_WRITES + 12'(4 * k), value, when));
    end
  endtask

  // descriptors that fail each check
  task refused_commands();
    int id;
    host.raw(ppl_host::descriptor(4'hf, 0, 0, 1, 0), 0, id);
    host.raw(ppl_host::descriptor(HOP_READ, 0, 0, int'(cfg.geometry.lpas), 0), 0, id);
    host.raw(ppl_host::descriptor(HOP_TRIM, 0, 0, 5, 0), 0, id);
    host.raw(ppl_host::descriptor(HOP_WRITE, 0, 0, 5, cfg.geometry.slots), 0, id);
    host.raw(ppl_host::descriptor(HOP_WRITE, 0, 7, 5, 0), 0, id);
    host.wait_idle(100_000);
  endtask

  task health_test();
    bit [31:0] status;
    longint start = env.sys.cycle;
    env.cap.test_amps = 2.0;
    env.reg_write(HT_THRESH_HIGH, 3490);
    env.reg_write(HT_THRESH_LOW, 3470);
    env.reg_write(HT_LOAD_CURRENT, 32'(longint'($floor(2.0 * cfg.clock_period() * 281474976710656.0))));
    env.reg_write(HT_MARGIN, cfg.cost_units(1.0e-3));
    env.reg_write(HT_TIMEOUT, 2_000_000);
    env.reg_write(CTRL, CTRL_HT_START_MASK);
    do begin
      env.cycles(1000);
      env.reg_read(HT_STATUS, status);
    end while (status[0] && env.sys.cycle - start < 3_000_000);
    ppl_tb_report::check(status[1] && !status[2], $sformatf("health test ended with HT_STATUS %h",
                                                            status));
  endtask

  task body();
    int victim;
    int size;
    int held_before;
    int held_after;
    int held_end;
    ppa_t ppa;
    bit [31:0] status;

    size = capacity();
    cfg.snap_interval = 256;
    bring_up_quiet();
    check_all("after format", 0);

    // host traffic with every refusal, a hit, an uncorrectable read and flash faults
    refused_commands();
    fill_superblock(0, 0, victim);
    if (victim < 0) begin
      return;
    end
    trim_alternate(0, size);
    env.nand_array.program_fail_next[1] = 1;
    env.nand_array.log_fail_next[2] = 1;
    env.nand_array.erase_fail_next[3] = 1;
    for (int k = 0; k < 160; k++) begin
      write(size + 400 + k, 1);
    end
    write(size + 1, 2);
    host.read(size + 1);
    env.drain();
    if (unit_of(size + 1, ppa)) begin
      env.nand_array.make_uncorrectable(int'(ppa.die), int'(ppa.sb), int'(ppa.page), int'(ppa.unit));
      host.read(size + 1);
      host.wait_idle(100_000);
    end else begin
      ppl_tb_report::error("the LPA aimed at for an uncorrectable read holds no PPA");
    end
    check_all("after traffic", 0);

    // a GC pass, then the counts again
    start_gc();
    wait_victims(1, 1_000_000);
    env.cycles(100_000);
    stop_gc();
    wait_gc_idle(1_000_000);
    env.drain();
    check_all("after GC", 0);

    // a health test changes no count but the admission count
    health_test();
    check_all("after the health test", 0);

    // admission held by an estimate below the debt
    admit_held(held_before);
    env.cap.forced_code = int'(cfg.vmin_code) + 1;
    env.cycles(200);
    env.reg_read(STATUS, status);
    ppl_tb_report::check((status & STATUS_ENERGY_LOW_MASK) != 0, $sformatf(
                         "STATUS %h with the estimate forced below the debt", status));
    for (int k = 0; k < 8; k++) begin
      write(size + 100 + k, 1);
    end
    env.cycles(5000);
    admit_held(held_after);
    env.cap.forced_code = -1;
    host.wait_idle(200_000);
    env.drain();
    admit_held(held_end);
    ppl_tb_report::check(held_after > held_before && held_end >= held_after, $sformatf(
                         "CNT_ADMIT_HELD %0d, %0d while held, %0d after",
                         held_before,
                         held_after,
                         held_end
                         ));
    check_all("after a held admission", 0);

    // dump by shutdown, whose stripes and pages count as well
    for (int k = 0; k < 40; k++) begin
      write(size + 200 + k, k % 4);
    end
    host.wait_idle(100_000);
    env.reg_write(CTRL, CTRL_SHUTDOWN_MASK);
    env.wait_status(STATUS_DUMP_DONE_MASK, 2_000_000, status);
    env.cycles(2000);
    check_all("after the dump", 1);

    // zero after reset, then the mount's own work
    env.reset_dut(8, 1);
    tally.open_ops.delete();
    take_base();
    env.cycles(4);
    counters_zero("after reset");
    env.configure();
    env.mount();
    env.cycles(2000);
    check_all("after mount", 0);
    for (int k = 0; k < 64; k++) begin
      write(size + 300 + k, k % 4);
    end
    env.drain();
    env.read_back(size + 200, 40);
    check_all("after traffic on the new mount", 0);
  endtask
endclass
