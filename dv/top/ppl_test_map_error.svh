// a map write answered SLVERR, with or without the write landing in DRAM (+error_written), then a
// shutdown; the next run mounts, reads back every LPA of the span and checks the notes kept here
virtual class ppl_test_map_error extends ppl_test_cut;
  bit written;
  ppl_flash_tally tally;
  int held_at_shutdown = -1;

  function new(ppl_env env);
    super.new(env);
    void'($value$plusargs("error_written=%d", written));
    tally = new(env.cfg, env.nand_array, env.sys);
    tally.attach();
  endfunction

  pure virtual task error_run();

  task body();
    if (cfg.nand_load != "") begin
      start_run();
      check_notes();
      env.finish();
    end
    cfg.snap_interval = 16'hffff;
    cfg.idle_timeout = 400;
    start_run();
    host.keep_status = 1;
    error_run();
    shutdown();
  endtask

  function longint map_entry_addr(int lpa);
    return longint'(cfg.map_base) + 4 * longint'(lpa);
  endfunction

  function longint last_token();
    return longint'({host.run_tag, 48'(host.token_count)});
  endfunction

  function int status_of(int cmd_id);
    return host.status_of.exists(cmd_id) ? host.status_of[cmd_id] : -1;
  endfunction

  // writes on one stream, each waited for until durable and released
  task durable_writes(int lpas[$], int stream);
    foreach (lpas[i]) begin
      write(lpas[i], stream);
    end
    env.drain(1_000_000);
    settle();
  endtask

  // writes left in a partial stripe, every one acknowledged
  task buffered_writes(int lpas[$], int stream, output int ids[$], output longint tokens[$]);
    int programs;
    env.reg_write(IDLE_TIMEOUT, 0);
    programs = tally.requests[ppl_flash_tally::HOST_PROGRAM];
    foreach (lpas[i]) begin
      write(lpas[i], stream);
      ids.push_back(host.last_id);
      tokens.push_back(last_token());
    end
    host.wait_idle(200_000);
    env.cycles(3000);
    foreach (ids[i]) begin
      ppl_tb_report::check(status_of(ids[i]) == ST_OK, $sformatf(
                           "buffered write %0d of LPA %0d ended %0d", i, lpas[i], status_of(ids[i])));
    end
    ppl_tb_report::check(tally.requests[ppl_flash_tally::HOST_PROGRAM] == programs, $sformatf(
                         "%0d host programs after the writes meant to stay in a partial stripe",
                         tally.requests[ppl_flash_tally::HOST_PROGRAM] - programs));
    ppl_tb_report::check(ppl_model_block_slots() == lpas.size(), $sformatf(
                         "the block holds %0d slots, %0d buffered writes expected",
                         ppl_model_block_slots(), lpas.size()));
  endtask

  task settle();
    longint unsigned durable;
    longint unsigned last = 0;
    int quiet = 0;
    while (quiet < 4) begin
      env.cycles(2000);
      env.reg_read64(DURABLE_SEQ_LO, durable);
      quiet = durable == last ? quiet + 1 : 0;
      last = durable;
    end
  endtask

  function void arm(int lpa);
    env.dram.inject_write_error(DRAM_MAP, 0, ppl_dram_model::RESP_SLVERR, written,
                                map_entry_addr(lpa));
  endfunction

  // the error went to a single-beat map write of exactly this LPA's entry, which landed or not
  task wait_error(int lpa, string what, longint timeout = 400_000);
    longint start = env.sys.cycle;
    ppl_dram_burst burst;
    int entry = lpa % 8;
    int unsigned sent;
    int unsigned held;
    bit [31:0] status;
    while ((env.dram.error_bursts.size() == 0 || env.dram.error_bursts[0].answered < 0) &&
           env.sys.cycle - start < timeout) begin
      env.cycles(1);
    end
    if (env.dram.error_bursts.size() == 0 || env.dram.error_bursts[0].answered < 0) begin
      ppl_tb_report::error($sformatf("case not reached: no map write of LPA %0d (%s) in %0d cycles",
                                     lpa, what, timeout));
      return;
    end
    burst = env.dram.error_bursts[0];
    sent = burst.data[0][32*entry+:32];
    held = env.dram.read32(map_entry_addr(lpa));
    ppl_tb_report::info($sformatf(
                        "SLVERR at cycle %0d on the %s map write of LPA %0d, entry %h, %s",
                        burst.answered, what, lpa, sent, written ? "written" : "not written"));
    ppl_tb_report::check(env.dram.error_bursts.size() == 1 && burst.id == DRAM_MAP &&
                         burst.beats == 1 && burst.strb[0] == (32'hf << (4 * entry)), $sformatf(
                         "case not reached: the error went to a %0d-beat burst at %h, ID %0d, strobes %h",
                         burst.beats, burst.addr, burst.id, burst.strb[0]));
    ppl_tb_report::check((held == sent) == written, $sformatf(
                         "case not reached: entry of LPA %0d holds %h after the error, the write carried %h",
                         lpa, held, sent));
    env.cycles(8);
    env.reg_read(STATUS, status);
    ppl_tb_report::check((status & STATUS_FATAL_MASK) != 0, $sformatf(
                         "STATUS %h after the map write error, FATAL not set", status));
  endtask

  // every acknowledged slot that the block still holds goes to the dump superblock
  task shutdown();
    host.wait_idle(200_000);
    env.cycles(20_000);
    held_at_shutdown = ppl_model_block_slots();
    ppl_tb_report::info($sformatf("%0d acknowledged slots held by the block at the shutdown",
                                  held_at_shutdown));
    ppl_model_note_set("last_end", END_SHUTDOWN);
    env.shutdown();
    env.cycles(int'(cfg.watchdog_cycles));
  endtask

  task dump_ended();
    if (held_at_shutdown >= 0) begin
      ppl_tb_report::check(env.dump_units == held_at_shutdown, $sformatf(
                           "DUMP_UNITS %0d, %0d acknowledged slots were held at the shutdown",
                           env.dump_units, held_at_shutdown));
    end
  endtask

  // an LPA noted by the first run must read back exactly the noted token
  task check_notes();
    int lpa = int'(ppl_model_note("exact_lpa")) - 1;
    longint token = ppl_model_note("exact_token");
    if (lpa < 0) begin
      return;
    end
    ppl_tb_report::check(ppl_model_candidate_count(lpa) == 1 && ppl_model_candidate(lpa, 0) == token,
                         $sformatf("LPA %0d after the mount: %0d values left by the readback, the first %h, expected only %h",
                                   lpa, ppl_model_candidate_count(lpa), ppl_model_candidate(lpa, 0), token));
  endtask
endclass

// the install of a rewrite meets the error while the LPA's acknowledged write is still buffered
class ppl_test_map_error_install extends ppl_test_map_error;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task error_run();
    int lpas[$] = '{104, 107, 117, 122, 131, 137};
    int ids[$];
    longint tokens[$];
    int rewrite;
    durable_writes(lpas, 3);
    buffered_writes(lpas, 3, ids, tokens);
    arm(104);
    write(104, 3);
    rewrite = host.last_id;
    wait_error(104, "install");
    host.wait_idle(200_000);
    ppl_tb_report::check(status_of(rewrite) == ST_FATAL, $sformatf(
                         "the rewrite whose install met the error ended %0d, expected ST_FATAL",
                         status_of(rewrite)));
  endtask
endclass

// the commit of a programmed stripe meets the error
class ppl_test_map_error_commit extends ppl_test_map_error;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task error_run();
    int lpas[$] = '{100, 108, 118, 122, 130, 136};
    int ids[$];
    longint tokens[$];
    int programs;
    durable_writes(lpas, 1);
    buffered_writes(lpas, 1, ids, tokens);
    arm(100);
    programs = tally.passed[ppl_flash_tally::HOST_PROGRAM];
    env.reg_write(IDLE_TIMEOUT, 50);
    wait_error(100, "commit");
    ppl_tb_report::check(tally.passed[ppl_flash_tally::HOST_PROGRAM] > programs,
                         "case not reached: the partial stripe was not programmed before the error");
  endtask
endclass

// a TRIM of an LPA whose acknowledged rewrite is buffered meets the error
class ppl_test_map_error_trim extends ppl_test_map_error;
  localparam int LPA = 140;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task error_run();
    int ids[$];
    longint tokens[$];
    int trim_id;
    durable_writes('{LPA, LPA + 9}, 2);
    buffered_writes('{LPA, LPA + 9}, 2, ids, tokens);
    arm(LPA);
    host.trim(LPA, 1);
    trim_id = host.last_id;
    wait_error(LPA, "trim");
    host.wait_idle(200_000);

    // a trim that saw the error writes nothing, so the rewrite must survive it
    if (status_of(trim_id) == ST_FATAL) begin
      ppl_model_note_set("exact_lpa", LPA + 1);
      ppl_model_note_set("exact_token", tokens[0]);
    end else begin
      ppl_tb_report::error($sformatf("the TRIM whose map write met the error ended %0d",
                                     status_of(trim_id)));
    end
  endtask
endclass

// the install of a rewrite of a durable LPA meets the error while the snapshot of its segment
// waits for it, so the snapshot reads the entry after the error
class ppl_test_map_error_snapshot extends ppl_test_map_error;
  localparam int LPA = 900;
  localparam int ERROR_DELAY = 3000;
  localparam int TRAFFIC_FIRST = 1024;
  localparam int TRAFFIC_LPAS = 2048;
  longint entry_reads[$];
  int last_segment = -1;
  bit traffic_on;

  function new(ppl_env env);
    super.new(env);
  endfunction

  function int segment_of(longint unsigned addr);
    return int'((addr - cfg.map_base) / (4 * longint'(cfg.geometry.segment_entries)));
  endfunction

  // snapshot reads of the log writer, by segment and over the entry of the LPA
  task watch_snapshots();
    forever begin
      @(posedge env.sys.clk);
      if (env.dram.vif.arvalid && env.dram.vif.arready && env.dram.vif.arid == DRAM_JRNL &&
          env.dram.vif.araddr >= cfg.map_base &&
          env.dram.vif.araddr < map_entry_addr(int'(cfg.geometry.lpas))) begin
        longint unsigned first = env.dram.vif.araddr;
        longint unsigned last = first + 32 * longint'(env.dram.vif.arlen) + 31;
        last_segment = segment_of(first);
        if (map_entry_addr(LPA) >= first && map_entry_addr(LPA) <= last) begin
          entry_reads.push_back(env.sys.cycle);
        end
      end
    end
  endtask

  // every LPA written once, so no acknowledged slot is superseded before the shutdown
  task traffic();
    for (int n = 0; n < TRAFFIC_LPAS && traffic_on; n++) begin
      write(TRAFFIC_FIRST + n, n % 4);
    end
  endtask

  task error_run();
    int segment = LPA / int'(cfg.geometry.segment_entries);
    int segments = int'(cfg.geometry.lpas / cfg.geometry.segment_entries);
    int slot;
    int rewrite;
    longint start;
    longint error_cycle;
    int after = 0;
    fork
      watch_snapshots();
    join_none
    durable_writes('{LPA}, 1);
    slot = host.alloc_slot();

    // snapshots back to back, and the rewrite sent as the segment before the LPA's is read
    env.reg_write(SNAP_INTERVAL, 1);
    traffic_on = 1;
    fork
      traffic();
    join_none
    start = env.sys.cycle;
    while (last_segment != (segment + segments - 1) % segments && env.sys.cycle - start < 200_000) begin
      env.cycles(1);
    end
    ppl_tb_report::check(last_segment == (segment + segments - 1) % segments, $sformatf(
                         "case not reached: no snapshot of segment %0d in %0d cycles",
                         (segment + segments - 1) % segments, env.sys.cycle - start));
    entry_reads.delete();

    // Snapshots stop once map operations are dropped, so the error is answered late enough for the
    // snapshot that is due next to lock the segment and wait for the install.
    env.dram.error_delay = ERROR_DELAY;
    arm(LPA);
    host.write_slot(LPA, 1, slot);
    rewrite = host.last_id;
    wait_error(LPA, "install");
    error_cycle = env.dram.error_bursts.size() > 0 ? env.dram.error_bursts[0].answered : 0;
    traffic_on = 0;
    host.wait_idle(200_000);
    env.cycles(20_000);
    foreach (entry_reads[i]) begin
      after += entry_reads[i] > error_cycle;
    end
    ppl_tb_report::info($sformatf("%0d snapshot reads of the entry of LPA %0d since the rewrite, %0d after the error",
                                  entry_reads.size(), LPA, after));
    ppl_tb_report::check(after > 0, $sformatf(
                         "case not reached: no snapshot read of LPA %0d after the error at %0d",
                         LPA, error_cycle));
    ppl_tb_report::check(status_of(rewrite) == ST_FATAL, $sformatf(
                         "the rewrite whose install met the error ended %0d, expected ST_FATAL",
                         status_of(rewrite)));
  endtask
endclass
