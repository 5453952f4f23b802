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
  int base_passes;

  // values loaded into the counters, and the events the last check counted after them
  bit [31:0] preload[int];
  int counted[int];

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
    base_passes = tally.passes;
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

  // value a counter was loaded with through APB, zero if never
  function bit [31:0] loaded(bit [11:0] addr);
    return preload.exists(addr) ? preload[addr] : 32'h0;
  endfunction

  // a counter reads its load plus the events counted since, modulo 2^32
  task expect_count(bit [11:0] addr, string name, int count);
    bit [31:0] value;
    counted[addr] = count;
    env.reg_read(addr, value);
    ppl_tb_report::check(value == loaded(addr) + 32'(count), $sformatf(
                         "%s reads %0d, the testbench counted %0d after a load of %0d",
                         name, value, count, loaded(addr)));
  endtask

  // a snapshot counts when taken, and its page may still be open, so one more is allowed
  // unless every page has been written out
  task check_all(string when, bit flushed);
    bit [31:0] value;
    int snapshots = tally.snapshot_pages.size() - base_snapshots;
    ppl_tb_report::info($sformatf("counters %s", when));
    expect_count(CNT_WRITES, {"CNT_WRITES ", when}, ok(HOP_WRITE));
    expect_count(CNT_READS, {"CNT_READS ", when}, ok(HOP_READ));
    expect_count(CNT_BUFFER_HITS, {"CNT_BUFFER_HITS ", when}, env.cpl.hits - base_hits);
    expect_count(CNT_TRIMS, {"CNT_TRIMS ", when}, ok(HOP_TRIM));
    expect_count(CNT_ERRORS, {"CNT_ERRORS ", when}, env.cpl.not_ok - base_not_ok);
    expect_count(CNT_RELEASES, {"CNT_RELEASES ", when}, env.cpl.release_beats - base_releases);
    expect_count(CNT_STRIPES, {"CNT_STRIPES ", when}, data(0));
    expect_count(CNT_PAD_UNITS, {"CNT_PAD_UNITS ", when}, tally.pad_units - base_pads);
    expect_count(CNT_PROG_FAILS, {"CNT_PROG_FAILS ", when}, data(1));
    expect_count(CNT_ERASE_FAILS, {"CNT_ERASE_FAILS ", when},
                 tally.failed[ppl_flash_tally::ERASE] - base_failed[ppl_flash_tally::ERASE]);
    expect_count(CNT_READ_UNCORR, {"CNT_READ_UNCORR ", when},
                 env.cpl.media_errors - base_uncorrectable);
    expect_count(CNT_LOG_PAGES, {"CNT_LOG_PAGES ", when},
                 tally.passed[ppl_flash_tally::LOG_PAGE] - base_passed[ppl_flash_tally::LOG_PAGE]);
    expect_count(CNT_LOG_REWRITES, {"CNT_LOG_REWRITES ", when},
                 tally.failed[ppl_flash_tally::LOG_PAGE] - base_failed[ppl_flash_tally::LOG_PAGE]);
    env.reg_read(CNT_SNAPSHOTS, value);
    counted[CNT_SNAPSHOTS] = snapshots;
    ppl_tb_report::check(value == loaded(CNT_SNAPSHOTS) + 32'(snapshots) ||
                             (!flushed && value == loaded(CNT_SNAPSHOTS) + 32'(snapshots + 1)),
                         $sformatf(
                         "CNT_SNAPSHOTS %s reads %0d, %0d snapshot pages were written after a load of %0d",
                         when,
                         value,
                         snapshots,
                         loaded(CNT_SNAPSHOTS)
                         ));
    expect_count(CNT_GC_VICTIMS, {"CNT_GC_VICTIMS ", when}, tally.passes - base_passes);
    expect_count(CNT_GC_RELOCATIONS, {"CNT_GC_RELOCATIONS ", when},
                 tally.live_units[ppl_flash_tally::GC_PROGRAM] - base_live[ppl_flash_tally::GC_PROGRAM]);
    expect_count(CNT_ERASES, {"CNT_ERASES ", when},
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
    ppl_tb_report::check(status[1] && !status[2] && !status[0] && status[6:4] == 3'd0, $sformatf(
                         "health test ended with HT_STATUS %h", status));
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
    tally.end_pass();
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

// every counter loaded a few counts below 2^32 before the events of top_event_counters, so that
// each one wraps, then held admissions of a known number, and loads in the cycle of a counted beat
class ppl_test_event_counters_wrap extends ppl_test_event_counters;
  localparam int ADMIT_EPISODES = 4;
  localparam bit [31:0] ADMIT_LOAD = 32'hffff_fffe;
  localparam bit [31:0] SAME_EDGE_LOAD = 32'hffff_ffff;

  int fresh_lpa;

  function new(ppl_env env);
    super.new(env);
  endfunction

  // counts below 2^32 each counter is loaded with, one where the stimulus makes a single event
  function int below_wrap(bit [11:0] addr);
    case (addr)
      CNT_PROG_FAILS, CNT_ERASE_FAILS, CNT_READ_UNCORR, CNT_LOG_REWRITES, CNT_GC_VICTIMS,
          CNT_BUFFER_HITS:
      return 1;
      default: return 3;
    endcase
  endfunction

  // no command, flash operation or log change for a while
  task quiet(string when);
    bit [31:0] next_page;
    bit [31:0] last_page = '1;
    longint unsigned durable;
    longint unsigned last_durable = 0;
    longint start = env.sys.cycle;
    longint still = env.sys.cycle;
    env.drain(2_000_000);
    forever begin
      env.reg_read(NEXT_PAGE_NO, next_page);
      env.reg_read64(DURABLE_SEQ_LO, durable);
      if (next_page != last_page || durable != last_durable || env.nand_array.op_ids.size() != 0 ||
          host.in_flight != 0) begin
        last_page = next_page;
        last_durable = durable;
        still = env.sys.cycle;
      end else if (env.sys.cycle - still >= 20_000) begin
        return;
      end
      if (env.sys.cycle - start > 1_000_000) begin
        ppl_tb_report::error($sformatf("%s: the block still busy after %0d cycles", when,
                                       env.sys.cycle - start));
        return;
      end
      env.cycles(256);
    end
  endtask

  // on a quiet block a counter reads what was written, and a partial strobe is refused
  task load_all();
    bit [31:0] value;
    bit [31:0] unused;
    bit slverr;
    quiet("before the loads");
    take_base();
    for (bit [11:0] addr = CNT_WRITES; addr < CNT_ADMIT_HELD; addr += 4) begin
      preload[addr] = 32'h0 - 32'(below_wrap(addr));
      env.reg_write(addr, preload[addr]);
    end
    for (bit [11:0] addr = CNT_WRITES; addr < CNT_ADMIT_HELD; addr += 4) begin
      env.reg_read(addr, value);
      ppl_tb_report::check(value == preload[addr], $sformatf(
                           "counter at %h reads %h after a load of %h on a quiet block", addr, value,
                           preload[addr]));
      env.reg_access(1, addr, 32'h1234_5678, 4'b0011, unused, slverr);
      env.reg_read(addr, value);
      ppl_tb_report::check(slverr && value == preload[addr], $sformatf(
                           "counter at %h: a write with strobes 0011 %s and left %h",
                           addr, slverr ? "got PSLVERR" : "got no PSLVERR", value));
    end
  endtask

  // with the ceiling at zero every request waits; intake raises one at a time, so each command
  // sent alone is one held request, and a command granted at once counts nothing
  task admission_episodes();
    bit [31:0] value;
    bit [31:0] expected = ADMIT_LOAD;
    longint unsigned ceiling;
    longint unsigned debt;
    longint lowered;
    int mapped[$];
    ppa_t ppa;
    quiet("before the held admissions");
    env.reg_write(IDLE_TIMEOUT, 0);
    for (int lpa = 0; lpa < capacity() && mapped.size() < ADMIT_EPISODES; lpa++) begin
      if (unit_of(lpa, ppa) && env.dram.read32(cfg.map_base + 4 * longint'(lpa)) != ENTRY_UNMAPPED) begin
        mapped.push_back(lpa);
      end
    end
    env.reg_write(CNT_ADMIT_HELD, ADMIT_LOAD);
    write(fresh_lpa++, 3);
    host.wait_idle(100_000);
    env.cycles(100);
    env.reg_read(CNT_ADMIT_HELD, value);
    ppl_tb_report::check(value == expected, $sformatf(
                         "CNT_ADMIT_HELD %h after a write granted at once, expected %h", value,
                         expected));
    for (int e = 0; e < ADMIT_EPISODES; e++) begin
      bit is_write = e % 2 == 0 || e / 2 >= mapped.size();
      // the ceiling follows HEADROOM through its pipeline, so the command waits until it reads 0
      env.reg_write(HEADROOM, 0);
      lowered = env.sys.cycle;
      do begin
        env.reg_read64(CEILING_LO, ceiling);
      end while (ceiling != 0 && env.sys.cycle - lowered < 20_000);
      ppl_tb_report::check(ceiling == 0, $sformatf("CEILING %0d 20000 cycles after HEADROOM 0",
                                                   ceiling));
      ppl_tb_report::info($sformatf("CEILING read 0 %0d cycles after the write of HEADROOM",
                                    env.sys.cycle - lowered));
      if (is_write) begin
        write(fresh_lpa++, 3);
      end else begin
        host.read(mapped[e/2]);
      end
      env.cycles(3000);
      expected++;
      env.reg_read(CNT_ADMIT_HELD, value);
      env.reg_read64(CEILING_LO, ceiling);
      env.reg_read64(DEBT_LO, debt);
      ppl_tb_report::check(host.in_flight == 1 && value == expected, $sformatf(
                           "%s held at a zero ceiling: %0d commands outstanding, CNT_ADMIT_HELD %h, expected %h, CEILING %0d, DEBT %0d",
                           is_write ? "write" : "read", host.in_flight, value, expected, ceiling,
                           debt));
      env.reg_write(HEADROOM, int'(cfg.headroom * 65536.0));
      host.wait_idle(100_000);
      env.cycles(100);
      env.reg_read(CNT_ADMIT_HELD, value);
      ppl_tb_report::check(value == expected, $sformatf(
                           "CNT_ADMIT_HELD %h once the held %s was granted, expected %h", value,
                           is_write ? "write" : "read", expected));
    end
    counted[CNT_ADMIT_HELD] = ADMIT_EPISODES;
    ppl_tb_report::check(value < ADMIT_LOAD, $sformatf(
                         "CNT_ADMIT_HELD %h after %0d held requests from %h did not wrap", value,
                         ADMIT_EPISODES, ADMIT_LOAD));

    // the episode writes are still buffered, so reads of them are hits
    for (int k = 1; k <= 2; k++) begin
      host.read(fresh_lpa - k);
    end
    host.wait_idle(100_000);
    env.reg_write(IDLE_TIMEOUT, cfg.idle_timeout);
  endtask

  // a load with a completion beat let through at the edge that completes the transfer, or at the
  // edge before it, which the load must overwrite
  task load_with_beat(bit [11:0] addr, bit [31:0] data, bit early, string what);
    virtual ppl_apb_if vif = env.apb.vif;
    int beats_a;
    int beats_b;
    int beats_c;
    int kind_a;
    int kind_c;
    bit ready_b;
    bit ready_c;
    bit slverr;
    bit [31:0] value;
    longint start = env.sys.cycle;
    while (env.cpl.vif.tvalid !== 1'b1 && env.sys.cycle - start < 200_000) begin
      @(posedge env.sys.clk);
    end
    ppl_tb_report::check(env.cpl.vif.tvalid === 1'b1, $sformatf("%s: no beat waiting", what));

    // setup, access with its wait state, and the completing edge
    env.apb_take();
    @(posedge env.sys.clk);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= 1;
    vif.paddr <= addr;
    vif.pwdata <= data;
    vif.pstrb <= 4'hf;
    vif.pprot <= 3'b000;
    @(negedge env.sys.clk);
    env.cpl.hold = !early;
    @(posedge env.sys.clk);
    vif.penable <= 1;
    @(negedge env.sys.clk);
    beats_a = env.cpl.host_beats + env.cpl.release_beats;
    kind_a = addr == CNT_WRITES ? env.cpl.host_beats : env.cpl.release_beats;
    env.cpl.hold = early;
    @(posedge env.sys.clk);
    ready_b = vif.pready;
    @(negedge env.sys.clk);
    beats_b = env.cpl.host_beats + env.cpl.release_beats;
    env.cpl.hold = 1;
    @(posedge env.sys.clk);
    ready_c = vif.pready;
    slverr = vif.pslverr;
    env.apb.drive_idle();
    env.apb_give();
    @(negedge env.sys.clk);
    beats_c = env.cpl.host_beats + env.cpl.release_beats;
    kind_c = addr == CNT_WRITES ? env.cpl.host_beats : env.cpl.release_beats;

    ppl_tb_report::check(!ready_b && ready_c && !slverr, $sformatf(
                         "%s: PREADY %0d then %0d, PSLVERR %0d on the load", what, ready_b, ready_c,
                         slverr));
    ppl_tb_report::check(beats_b - beats_a == int'(early) && beats_c - beats_b == int'(!early) &&
                             kind_c - kind_a == 1, $sformatf(
                         "%s: %0d beats at the edge before the load's and %0d at its own, %0d of them counted by %h",
                         what, beats_b - beats_a, beats_c - beats_b, kind_c - kind_a, addr));
    env.reg_read(addr, value);
    ppl_tb_report::check(value == data + 32'(!early), $sformatf(
                         "%s: counter reads %h after a load of %h, expected %h", what, value, data,
                         data + 32'(!early)));
  endtask

  // two writes, their completion beats and then their release beats, one of each kind at the edge
  // before a load and one at the edge of a load
  task same_edge_loads();
    int stall = env.cpl.stall;
    quiet("before the loads at a beat");
    env.cpl.stall = 0;
    env.cpl.hold = 1;
    env.cycles(4);
    write(fresh_lpa++, 1);
    write(fresh_lpa++, 2);
    load_with_beat(CNT_WRITES, SAME_EDGE_LOAD, 1, "WRITE completion at the edge before a load of CNT_WRITES");
    load_with_beat(CNT_WRITES, SAME_EDGE_LOAD, 0, "WRITE completion at the load of CNT_WRITES");
    load_with_beat(CNT_RELEASES, SAME_EDGE_LOAD, 1, "release beat at the edge before a load of CNT_RELEASES");
    load_with_beat(CNT_RELEASES, SAME_EDGE_LOAD, 0, "release beat at the load of CNT_RELEASES");
    env.cpl.hold = 0;
    env.cpl.stall = stall;
    env.drain();
  endtask

  task body();
    int victim;
    int size;
    ppa_t ppa;

    size = capacity();
    fresh_lpa = size + 1000;
    cfg.snap_interval = 256;
    bring_up_quiet();
    check_all("after format", 0);
    load_all();

    // the events of top_event_counters, from the loaded values on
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
    start_gc();
    wait_victims(1, 1_000_000);
    env.cycles(100_000);
    stop_gc();
    wait_gc_idle(1_000_000);
    env.drain();
    check_all("after GC", 0);

    admission_episodes();
    env.drain();
    check_all("after the held admissions", 0);
    for (bit [11:0] addr = CNT_WRITES; addr < CNT_ADMIT_HELD; addr += 4) begin
      ppl_tb_report::check(counted[addr] >= below_wrap(addr), $sformatf(
                           "counter at %h loaded %0d below 2^32 took only %0d events, so it did not wrap",
                           addr, below_wrap(addr), counted[addr]));
    end

    same_edge_loads();
  endtask
endclass
