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

  function longint beat_addr(int lpa);
    return map_entry_addr(lpa) & ~longint'(31);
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

// segments in the order their snapshot reads begin at the port
class ppl_snapshot_order;
  ppl_env env;
  int order[$];
  longint started[$];

  function new(ppl_env env);
    this.env = env;
  endfunction

  function int segment_of(longint unsigned addr);
    return int'((addr - env.cfg.map_base) / (4 * longint'(env.cfg.geometry.segment_entries)));
  endfunction

  function int segments();
    return int'(env.cfg.geometry.lpas / env.cfg.geometry.segment_entries);
  endfunction

  function bit in_map(longint unsigned addr);
    return addr >= env.cfg.map_base &&
        addr < env.cfg.map_base + 4 * longint'(env.cfg.geometry.lpas);
  endfunction

  task watch();
    forever begin
      @(posedge env.sys.clk);
      if (env.dram.vif.arvalid && env.dram.vif.arready && env.dram.vif.arid == DRAM_JRNL &&
          in_map(env.dram.vif.araddr)) begin
        int read_segment = segment_of(env.dram.vif.araddr);
        if (order.size() == 0 || order[$] != read_segment) begin
          order.push_back(read_segment);
          started.push_back(env.sys.cycle);
        end
      end
    end
  endtask

  // snapshot reads of the segment beginning after the given cycle
  function bit begun(int segment, longint after);
    return order.size() > 0 && order[$] == segment && started[$] > after;
  endfunction

  task wait_for(int segment, longint after, longint timeout, output bit seen);
    longint start = env.sys.cycle;
    while (!begun(segment, after) && env.sys.cycle - start < timeout) begin
      env.cycles(1);
    end
    seen = begun(segment, after);
  endtask

  // commits among the kept single-beat map writes, answered OKAY from first to last
  function int commits_between(longint first, longint last);
    int count = 0;
    foreach (env.dram.kept_writes[i]) begin
      ppl_dram_burst burst = env.dram.kept_writes[i];
      for (int e = 0; e < 8; e++) begin
        bit [31:0] carried = burst.data[0][32*e+:32];
        if (!burst.error && burst.strb[0] == (32'hf << (4 * e)) && !carried[ENTRY_TAG_BIT] &&
            burst.answered >= first && burst.answered <= last) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // The snapshot of the segment begins and enough commits are answered soon after it, tried over
  // several rounds. Once a request of the next segment blocks the map's ID, no commit can stage a
  // record, so the request must wait for these to make the snapshot of the next segment due.
  task wait_due(int segment, int records, int window, int rounds, output longint begun_at);
    bit seen;
    longint after = -1;
    begun_at = -1;
    env.dram.keep_id = DRAM_MAP;
    for (int round = 0; round < rounds; round++) begin
      wait_for(segment, after, 400_000, seen);
      if (!seen) begin
        return;
      end
      after = started[$];
      env.dram.kept_writes.delete();
      while (commits_between(after, env.sys.cycle) < records &&
             env.sys.cycle - after < window) begin
        env.cycles(1);
      end
      if (commits_between(after, env.sys.cycle) >= records) begin
        begun_at = after;
        return;
      end
    end
  endtask

  function int index_of(longint cycle);
    foreach (started[i]) begin
      if (started[i] == cycle) begin
        return i;
      end
    end
    return -1;
  endfunction

  // segment@cycle from four snapshots before the one given on
  function string listed(int from);
    string text = "";
    foreach (order[i]) begin
      if (i + 4 >= from) begin
        text = {text, $sformatf(" %0d@%0d", order[i], started[i])};
      end
    end
    return text;
  endfunction
endclass

// the install of a rewrite of a durable LPA meets the error while the snapshot of its segment is
// due and waits for it, and the fatal error keeps that snapshot from reading the entry
class ppl_test_map_error_snapshot extends ppl_test_map_error;
  localparam int LPA = 900;
  localparam int ERROR_DELAY = 3000;
  localparam int TRAFFIC_FIRST = 1024;
  localparam int TRAFFIC_LPAS = 2048;
  localparam int SNAPSHOT_EVERY = 1;
  localparam int ROUNDS = 8;

  // records need time from a commit's write response to the log writer, so only commits answered
  // this long before the install's answer are counted towards the snapshot that falls due
  localparam int RECORD_MARGIN = 1000;

  // a commit answered this soon after the snapshot of the segment before the LPA's begins leaves
  // time to take the install before that snapshot ends and the next one locks the segment
  localparam int COMMIT_WAIT = 1200;

  ppl_snapshot_order snapshots;
  longint entry_reads[$];
  longint install_taken = -1;
  bit install_sent;
  bit traffic_on;

  function new(ppl_env env);
    super.new(env);
    snapshots = new(env);
  endfunction

  // snapshot reads over the entry of the LPA, and the AW of the install
  task watch_entry();
    forever begin
      @(posedge env.sys.clk);
      if (env.dram.vif.arvalid && env.dram.vif.arready && env.dram.vif.arid == DRAM_JRNL &&
          map_entry_addr(LPA) >= env.dram.vif.araddr &&
          map_entry_addr(LPA) <= env.dram.vif.araddr + 32 * longint'(env.dram.vif.arlen) + 31) begin
        entry_reads.push_back(env.sys.cycle);
      end
      if (install_sent && install_taken < 0 && env.dram.vif.awvalid && env.dram.vif.awready &&
          env.dram.vif.awid == DRAM_MAP && longint'(env.dram.vif.awaddr) == beat_addr(LPA)) begin
        install_taken = env.sys.cycle;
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
    int segments = snapshots.segments();
    int prior = (segment + segments - 1) % segments;
    int ahead = (prior + segments - 1) % segments;
    int slot;
    int rewrite;
    int at;
    int commits;
    int after = 0;
    longint before_read;
    longint error_cycle;
    fork
      snapshots.watch();
      watch_entry();
    join_none
    durable_writes('{LPA}, 1);
    slot = host.alloc_slot();

    // snapshots back to back, and the rewrite sent as the segment before the LPA's is read, once a
    // commit has made the next snapshot due
    env.reg_write(SNAP_INTERVAL, SNAPSHOT_EVERY);
    traffic_on = 1;
    fork
      traffic();
    join_none
    snapshots.wait_due(prior, SNAPSHOT_EVERY, COMMIT_WAIT, ROUNDS, before_read);
    ppl_tb_report::check(before_read >= 0, $sformatf(
                         "case not reached: no commit answered within %0d cycles of a snapshot of segment %0d in %0d rounds",
                         COMMIT_WAIT, prior, ROUNDS));
    entry_reads.delete();

    // the error is answered late, so that the snapshot that falls due next locks the segment and
    // waits for the install
    env.dram.error_delay = ERROR_DELAY;
    arm(LPA);
    install_sent = 1;
    host.write_slot(LPA, 1, slot);
    rewrite = host.last_id;
    wait_error(LPA, "install");
    error_cycle = env.dram.error_bursts.size() > 0 ? env.dram.error_bursts[0].answered : 0;
    traffic_on = 0;
    host.wait_idle(200_000);
    env.cycles(20_000);
    env.dram.keep_id = -1;

    // case reached: the snapshot of the segment before the LPA's was read just ahead of the install,
    // in round-robin order, and enough records followed it before the install's answer, while no
    // snapshot read of the LPA's segment came before the answer
    at = snapshots.index_of(before_read);
    commits = snapshots.commits_between(before_read, error_cycle - RECORD_MARGIN);
    ppl_tb_report::info($sformatf(
                        "snapshot reads (segment@cycle):%s; install taken at %0d, answered at %0d; %0d commits answered from the snapshot of segment %0d to %0d cycles before the answer",
                        snapshots.listed(at), install_taken, error_cycle, commits, prior, RECORD_MARGIN));
    ppl_tb_report::check(at >= 1 && snapshots.order[at-1] == ahead && install_taken > before_read,
                         $sformatf(
                         "case not reached: the snapshot of segment %0d at %0d did not follow segment %0d ahead of the install at %0d",
                         prior, before_read, ahead, install_taken));
    ppl_tb_report::check(commits >= SNAPSHOT_EVERY, $sformatf(
                         "case not reached: %0d commits answered between the snapshot of segment %0d and %0d cycles before the install's answer, so the snapshot of segment %0d was not due",
                         commits, prior, RECORD_MARGIN, segment));
    foreach (snapshots.order[i]) begin
      if (snapshots.order[i] == segment && snapshots.started[i] > before_read &&
          snapshots.started[i] <= error_cycle) begin
        ppl_tb_report::error($sformatf(
                             "case not reached: snapshot of segment %0d read at cycle %0d, before the install's answer at %0d",
                             segment, snapshots.started[i], error_cycle));
      end
    end

    // a snapshot waiting for its segment lock at the fatal error hands it back unread
    foreach (entry_reads[i]) begin
      after += entry_reads[i] > error_cycle;
    end
    ppl_tb_report::info($sformatf("%0d snapshot reads of the entry of LPA %0d since the rewrite, %0d after the error",
                                  entry_reads.size(), LPA, after));
    ppl_tb_report::check(after == 0, $sformatf(
                         "%0d snapshot reads of the entry of LPA %0d after the error at %0d, none expected once the block is fatal",
                         after, LPA, error_cycle));
    ppl_tb_report::check(status_of(rewrite) == ST_FATAL, $sformatf(
                         "the rewrite whose install met the error ended %0d, expected ST_FATAL",
                         status_of(rewrite)));
  endtask
endclass

// a map beat that refuses every write of the map's ID for good, met by the install of a WRITE of an
// LPA never written while six acknowledged rewrites wait in a partial stripe; 100,000 cycles later a
// shutdown, and the next run mounts and reads every LPA back
class ppl_test_map_error_refused extends ppl_test_map_error;
  localparam int LPA = 5516;
  localparam int STREAM = 2;
  localparam int WRITE_BACKS = 4;
  localparam longint SHUTDOWN_AFTER = 100_000;
  int lpas[$] = '{104, 112, 121, 131, 139, 146};
  bit [1:0] resp;
  int slot;
  int rewrite = -1;
  longint sent_at;
  longint request_taken = -1;
  longint gave_up = -1;
  longint fatal_seen = -1;
  int commit_pages_at_shutdown;

  function new(ppl_env env);
    string name = "";
    super.new(env);
    void'($value$plusargs("refuse_resp=%s", name));
    if (name == "slverr" || name == "decerr") begin
      resp = name == "slverr" ? ppl_dram_model::RESP_SLVERR : ppl_dram_model::RESP_DECERR;
    end else begin
      resp = ppl_tb_random::chance(50) ? ppl_dram_model::RESP_SLVERR : ppl_dram_model::RESP_DECERR;
    end
  endfunction

  function string resp_name(bit [1:0] value);
    return value == ppl_dram_model::RESP_SLVERR ? "SLVERR" : "DECERR";
  endfunction

  task body();
    if (cfg.nand_load != "") begin
      start_run();
      check_read_back();
      env.finish();
    end
    cfg.snap_interval = 16'hffff;
    cfg.idle_timeout = 400;
    start_run();
    host.keep_status = 1;
    error_run();
    refused_shutdown();
  endtask

  // the written variant makes a snapshot of the LPA's segment due here
  virtual task before_install();
  endtask

  virtual task after_install();
  endtask

  // AW of the install's own write, seen at the port
  task watch_install();
    forever begin
      @(posedge env.sys.clk);
      if (request_taken < 0 && env.dram.vif.awvalid && env.dram.vif.awready &&
          env.dram.vif.awid == DRAM_MAP && longint'(env.dram.vif.awaddr) == beat_addr(LPA)) begin
        request_taken = env.sys.cycle;
      end
    end
  endtask

  task error_run();
    int ids[$];
    longint tokens[$];
    durable_writes(lpas, STREAM);
    buffered_writes(lpas, STREAM, ids, tokens);
    note_rewrites(tokens);

    before_install();
    fork
      watch_install();
    join_none
    env.dram.refuse_writes(DRAM_MAP, map_entry_addr(LPA), resp, written);
    host.write(LPA, STREAM, slot);
    rewrite = host.last_id;
    sent_at = env.sys.cycle;
    wait_install_refused();
    after_install();

    while (!host.status_of.exists(rewrite) && env.sys.cycle - sent_at < SHUTDOWN_AFTER) begin
      env.cycles(1);
    end
    if (env.dram.refused_bursts.size() > WRITE_BACKS) begin
      gave_up = env.dram.refused_bursts[WRITE_BACKS].answered;
    end
    check_write_backs();
    env.cycles(int'(SHUTDOWN_AFTER - (env.sys.cycle - sent_at)));
  endtask

  // notes for the next run: the buffered rewrites, and the LPA of the refused beat, never written
  function void note_rewrites(longint tokens[$]);
    foreach (lpas[i]) begin
      ppl_model_note_set($sformatf("refused_lpa%0d", i), lpas[i] + 1);
      ppl_model_note_set($sformatf("refused_token%0d", i), tokens[i]);
    end
    ppl_model_note_set("refused_unwritten", LPA + 1);
    ppl_tb_report::check(ppl_model_candidate_count(LPA) == 1 && ppl_model_candidate(LPA, 0) == 0,
                         $sformatf("case not reached: LPA %0d has been written before", LPA));
  endfunction

  // the first refused write must be the install's own single-beat write of the tag
  task wait_install_refused();
    ppl_dram_burst burst;
    int entry = LPA % 8;
    int unsigned sent;
    int unsigned held;
    bit [31:0] status;
    while ((env.dram.refused_bursts.size() == 0 || env.dram.refused_bursts[0].answered < 0) &&
           env.sys.cycle - sent_at < 400_000) begin
      env.cycles(1);
    end
    if (env.dram.refused_bursts.size() == 0 || env.dram.refused_bursts[0].answered < 0) begin
      ppl_tb_report::error($sformatf("case not reached: no write of the map beat of LPA %0d in %0d cycles",
                                     LPA, env.sys.cycle - sent_at));
      return;
    end
    burst = env.dram.refused_bursts[0];
    sent = burst.data[0][32*entry+:32];
    held = env.dram.read32(map_entry_addr(LPA));
    ppl_tb_report::info($sformatf("%s at cycle %0d on the install of LPA %0d, entry %h, %s",
                                  resp_name(resp), burst.answered, LPA, sent,
                                  written ? "written" : "not written"));
    ppl_tb_report::check(burst.id == DRAM_MAP && burst.beats == 1 && burst.addr == beat_addr(LPA) &&
                         burst.strb[0] == (32'hf << (4 * entry)) && sent == entry_from_tag(SLOT_W'(slot)),
                         $sformatf(
                         "case not reached: the first refused write was a %0d-beat burst at %h, ID %0d, strobes %h, entry %h, not the install of slot %0d",
                         burst.beats, burst.addr, burst.id, burst.strb[0], sent, slot));
    ppl_tb_report::check((held == sent) == written, $sformatf(
                         "case not reached: entry of LPA %0d holds %h after the refusal, the write carried %h",
                         LPA, held, sent));
    env.cycles(8);
    env.reg_read(STATUS, status);
    if ((status & STATUS_FATAL_MASK) != 0) begin
      fatal_seen = env.sys.cycle;
    end
    ppl_tb_report::check((status & STATUS_FATAL_MASK) != 0, $sformatf(
                         "STATUS %h after the refused map write, FATAL not set", status));
  endtask

  // each write-back repeats the install's address and strobe with the entry's earlier value, and
  // the WRITE completes ST_FATAL only once the fourth is refused
  virtual task check_write_backs();
    int entry = LPA % 8;
    int refused = env.dram.refused_bursts.size();
    longint done = host.done_at.exists(rewrite) ? host.done_at[rewrite] : -1;
    ppl_tb_report::info($sformatf(
                        "%0d writes refused on the map beat of LPA %0d (%0d seen over it), the WRITE ended %0d at cycle %0d",
                        env.dram.refused_taken, LPA, env.dram.refuse_covering, status_of(rewrite), done));
    for (int i = 1; i < refused; i++) begin
      ppl_dram_burst burst = env.dram.refused_bursts[i];
      int unsigned carried = burst.data[0][32*entry+:32];
      ppl_tb_report::check(burst.id == DRAM_MAP && burst.beats == 1 && burst.addr == beat_addr(LPA) &&
                           burst.strb[0] == (32'hf << (4 * entry)) && carried == ENTRY_UNMAPPED,
                           $sformatf(
                           "write-back %0d of LPA %0d: %0d beats at %h, ID %0d, strobes %h, entry %h, expected the unmapped entry it held",
                           i, LPA, burst.beats, burst.addr, burst.id, burst.strb[0], carried));
    end
    ppl_tb_report::check(status_of(rewrite) == ST_FATAL, $sformatf(
                         "the WRITE whose install was refused ended %0d (-1: no completion in %0d cycles), expected ST_FATAL",
                         status_of(rewrite), SHUTDOWN_AFTER));
    ppl_tb_report::check(env.dram.refuse_covering <= 1 + WRITE_BACKS, $sformatf(
                         "%0d writes reached the map beat of LPA %0d, at most %0d expected",
                         env.dram.refuse_covering, LPA, 1 + WRITE_BACKS));
    if (done >= 0) begin
      ppl_tb_report::check(gave_up >= 0 && gave_up < done, $sformatf(
                           "the WRITE completed at cycle %0d, before its fourth write-back was refused (%0d refused)",
                           done, refused));
    end
  endtask

  task refused_shutdown();
    held_at_shutdown = ppl_model_block_slots();
    ppl_tb_report::info($sformatf("%0d acknowledged slots held by the block at the shutdown",
                                  held_at_shutdown));
    before_shutdown();
    commit_pages_at_shutdown = tally.commit_pages;
    ppl_model_note_set("last_end", END_SHUTDOWN);
    env.shutdown();
    env.cycles(int'(cfg.watchdog_cycles));
  endtask

  virtual function void before_shutdown();
    ppl_tb_report::check(held_at_shutdown == lpas.size(), $sformatf(
                         "the block holds %0d acknowledged slots at the shutdown, %0d rewrites expected",
                         held_at_shutdown, lpas.size()));
  endfunction

  task dump_ended();
    super.dump_ended();
    ppl_tb_report::check(tally.commit_pages == commit_pages_at_shutdown + 1, $sformatf(
                         "%0d commit pages programmed by the dump, one expected",
                         tally.commit_pages - commit_pages_at_shutdown));
    ppl_tb_report::check(env.dram.refuse_covering <= 1 + WRITE_BACKS, $sformatf(
                         "%0d writes reached the map beat of LPA %0d by the end of the dump, at most %0d expected",
                         env.dram.refuse_covering, LPA, 1 + WRITE_BACKS));
  endtask

  // after the readback each rewrite has exactly its token left, and the LPA refused reads unmapped
  task check_read_back();
    int unwritten = int'(ppl_model_note("refused_unwritten")) - 1;
    for (int i = 0; i < 6; i++) begin
      int lpa = int'(ppl_model_note($sformatf("refused_lpa%0d", i))) - 1;
      longint token = ppl_model_note($sformatf("refused_token%0d", i));
      if (lpa < 0) begin
        ppl_tb_report::error($sformatf("no note of rewrite %0d from the run before", i));
        continue;
      end
      ppl_tb_report::check(ppl_model_candidate_count(lpa) == 1 && ppl_model_candidate(lpa, 0) == token,
                           $sformatf("LPA %0d after the mount: %0d values left by the readback, the first %h, expected only %h",
                                     lpa, ppl_model_candidate_count(lpa), ppl_model_candidate(lpa, 0), token));
    end
    ppl_tb_report::check(unwritten >= 0 && ppl_model_candidate_count(unwritten) == 1 &&
                         ppl_model_candidate(unwritten, 0) == 0, $sformatf(
                         "LPA %0d after the mount: %0d values left by the readback, the first %h, expected only unmapped",
                         unwritten, ppl_model_candidate_count(unwritten), ppl_model_candidate(unwritten, 0)));
  endtask
endclass

// the same with the first refused write stored, and the snapshot of the LPA's segment made due
// while the install waits for its answer, so that a snapshot started after the error would read
// the tag
class ppl_test_map_error_refused_written extends ppl_test_map_error_refused;
  localparam int ERROR_DELAY = 3000;
  localparam int TRAFFIC_FIRST = 6144;
  localparam int TRAFFIC_LPAS = 4096;
  localparam int SNAPSHOT_EVERY = 1;
  localparam int TRAFFIC_OUTSTANDING = 8;

  // records need time from a commit's write response to the log writer, so only commits answered
  // this long before the request's answer are counted towards the snapshot that falls due
  localparam int RECORD_MARGIN = 1000;

  // a snapshot that had started before the fatal error may still issue its first read a little later
  localparam int START_MARGIN = 1000;

  ppl_snapshot_order snapshots;
  int segment;
  int segments;
  longint before_read = -1;
  bit traffic_on;
  bit traffic_held;

  function new(ppl_env env);
    super.new(env);
    snapshots = new(env);
    segment = LPA / int'(cfg.geometry.segment_entries);
    segments = snapshots.segments();
  endfunction

  // writes outside the refused segment on the other streams, each LPA once, a few at a time and
  // held from the trigger until the request is taken, so that the request is not queued behind them
  task traffic();
    int streams[3] = '{0, 1, 3};
    for (int n = 0; n < TRAFFIC_LPAS && traffic_on; n++) begin
      while (host.in_flight >= TRAFFIC_OUTSTANDING || (traffic_held && request_taken < 0)) begin
        env.cycles(1);
      end
      if (traffic_on) begin
        write(TRAFFIC_FIRST + n, streams[n%3]);
      end
    end
  endtask

  // the request is sent as the snapshot of the segment before the LPA's is read
  task before_install();
    int prior = (segment + segments - 1) % segments;
    bit reached;
    fork
      snapshots.watch();
    join_none
    env.reg_write(SNAP_INTERVAL, SNAPSHOT_EVERY);
    traffic_on = 1;
    fork
      traffic();
    join_none
    snapshots.wait_for(prior, -1, 400_000, reached);
    if (!reached) begin
      ppl_tb_report::error($sformatf("case not reached: no snapshot of segment %0d in %0d cycles",
                                     prior, 400_000));
      return;
    end
    before_read = snapshots.started[$];
    traffic_held = 1;
    env.dram.kept_writes.delete();
    env.dram.keep_id = DRAM_MAP;
    env.dram.error_delay = ERROR_DELAY;
  endtask

  task after_install();
    traffic_on = 0;
  endtask

  task check_write_backs();
    longint answered = env.dram.refused_bursts.size() > 0 ? env.dram.refused_bursts[0].answered : -1;
    super.check_write_backs();
    check_snapshot_due("install", answered);
  endtask

  // case reached: the snapshot of the segment before the LPA's was read just ahead of the request,
  // in round-robin order, and enough records followed it before the request's answer
  task check_snapshot_due(string what, longint answered);
    int prior = (segment + segments - 1) % segments;
    int ahead = (prior + segments - 1) % segments;
    int at = snapshots.index_of(before_read);
    int commits = snapshots.commits_between(before_read, answered - RECORD_MARGIN);
    string given_up = gave_up >= 0 ? $sformatf(", fifth refused write answered at %0d", gave_up) : "";
    env.dram.keep_id = -1;
    ppl_tb_report::info($sformatf(
                        "snapshot reads (segment@cycle):%s; %s taken at %0d, answered at %0d%s; %0d commits answered from the snapshot of segment %0d to %0d cycles before the answer",
                        snapshots.listed(at), what, request_taken, answered, given_up, commits, prior,
                        RECORD_MARGIN));
    ppl_tb_report::check(at >= 1 && snapshots.order[at-1] == ahead && request_taken > before_read,
                         $sformatf(
                         "case not reached: the snapshot of segment %0d at %0d did not follow segment %0d ahead of the %s at %0d",
                         prior, before_read, ahead, what, request_taken));
    ppl_tb_report::check(commits >= SNAPSHOT_EVERY, $sformatf(
                         "case not reached: %0d commits answered between the snapshot of segment %0d and %0d cycles before the %s's answer, so the snapshot of segment %0d was not due",
                         commits, prior, RECORD_MARGIN, what, segment));
  endtask

  // no read of the refused segment after the request, and no snapshot started once the block is fatal
  function void before_shutdown();
    ppl_tb_report::check(held_at_shutdown >= lpas.size(), $sformatf(
                         "the block holds %0d acknowledged slots at the shutdown, at least the %0d rewrites expected",
                         held_at_shutdown, lpas.size()));
    foreach (snapshots.order[i]) begin
      longint started = snapshots.started[i];
      if (started > before_read && snapshots.order[i] == segment) begin
        ppl_tb_report::error($sformatf(
                             "%ssnapshot of segment %0d read at cycle %0d, the request of LPA %0d was taken at %0d",
                             request_taken < 0 || started < request_taken ? "case not reached: " : "",
                             segment, started, LPA, request_taken));
      end
      if (fatal_seen >= 0 && started > fatal_seen + START_MARGIN) begin
        ppl_tb_report::error($sformatf(
                             "snapshot of segment %0d read at cycle %0d, after STATUS.FATAL was seen at %0d",
                             snapshots.order[i], started, fatal_seen));
      end
    end
  endfunction
endclass

// a map beat that refuses every read and write of any ID for good, met by the lookup of a READ while
// the snapshot of its segment is due and waits for it, with the same six rewrites in a partial
// stripe; the snapshot must not read the beat once the block is fatal, so the shutdown dump commits
class ppl_test_map_error_read_refused extends ppl_test_map_error_refused_written;
  localparam int ROUNDS = 8;

  // a commit answered this soon after the snapshot of the segment before the LPA's begins leaves
  // time to take the lookup before that snapshot ends and the next one locks the segment
  localparam int COMMIT_WAIT = 1200;

  int read_id = -1;
  longint lookup_answered = -1;
  bit read_sent;

  function new(ppl_env env);
    super.new(env);
  endfunction

  // the READ is sent once a commit has made the snapshot of the LPA's segment due
  task before_install();
    int prior = (segment + segments - 1) % segments;
    fork
      snapshots.watch();
    join_none
    env.reg_write(SNAP_INTERVAL, SNAPSHOT_EVERY);
    traffic_on = 1;
    fork
      traffic();
    join_none
    snapshots.wait_due(prior, SNAPSHOT_EVERY, COMMIT_WAIT, ROUNDS, before_read);
    ppl_tb_report::check(before_read >= 0, $sformatf(
                         "case not reached: no commit answered within %0d cycles of a snapshot of segment %0d in %0d rounds",
                         COMMIT_WAIT, prior, ROUNDS));
    traffic_held = 1;
  endtask

  // AR of the READ's lookup, seen at the port
  task watch_lookup();
    forever begin
      @(posedge env.sys.clk);
      if (read_sent && request_taken < 0 && env.dram.vif.arvalid && env.dram.vif.arready &&
          env.dram.vif.arid == DRAM_MAP && longint'(env.dram.vif.araddr) == beat_addr(LPA)) begin
        request_taken = env.sys.cycle;
      end
    end
  endtask

  task error_run();
    int ids[$];
    longint tokens[$];
    durable_writes(lpas, STREAM);
    buffered_writes(lpas, STREAM, ids, tokens);
    note_rewrites(tokens);

    // the refused read is answered late, so that the snapshot that falls due locks the segment and
    // waits for the lookup
    before_install();
    env.dram.refuse_reads(-1, map_entry_addr(LPA), resp, ERROR_DELAY);
    env.dram.refuse_writes(-1, map_entry_addr(LPA), resp, 0);
    fork
      watch_lookup();
    join_none
    read_sent = 1;
    host.read(LPA);
    read_id = host.last_id;
    sent_at = env.sys.cycle;
    wait_lookup_refused();
    after_install();

    while (!host.status_of.exists(read_id) && env.sys.cycle - sent_at < SHUTDOWN_AFTER) begin
      env.cycles(1);
    end
    check_lookup();
    env.cycles(int'(SHUTDOWN_AFTER - (env.sys.cycle - sent_at)));
  endtask

  // the first refused read must be the READ's own single-beat lookup
  task wait_lookup_refused();
    ppl_dram_burst burst;
    bit [31:0] status;
    while ((env.dram.refused_read_bursts.size() == 0 ||
            env.dram.refused_read_bursts[0].answered < 0) && env.sys.cycle - sent_at < 400_000) begin
      env.cycles(1);
    end
    if (env.dram.refused_read_bursts.size() == 0 || env.dram.refused_read_bursts[0].answered < 0) begin
      ppl_tb_report::error($sformatf("case not reached: no read of the map beat of LPA %0d in %0d cycles",
                                     LPA, env.sys.cycle - sent_at));
      return;
    end
    burst = env.dram.refused_read_bursts[0];
    lookup_answered = burst.answered;
    ppl_tb_report::info($sformatf("%s at cycle %0d on a read of the map beat of LPA %0d taken at %0d, ID %0d",
                                  resp_name(resp), burst.answered, LPA, burst.taken, burst.id));
    ppl_tb_report::check(burst.id == DRAM_MAP && burst.beats == 1 && burst.addr == beat_addr(LPA),
                         $sformatf(
                         "case not reached: the first refused read was a %0d-beat burst at %h, ID %0d, not the lookup of the READ",
                         burst.beats, burst.addr, burst.id));
    env.cycles(8);
    env.reg_read(STATUS, status);
    if ((status & STATUS_FATAL_MASK) != 0) begin
      fatal_seen = env.sys.cycle;
    end
    ppl_tb_report::check((status & STATUS_FATAL_MASK) != 0, $sformatf(
                         "STATUS %h after the refused map read, FATAL not set", status));
  endtask

  function string reads_by_id();
    string text = "";
    for (int id = 0; id < 4; id++) begin
      text = {text, $sformatf(" ID %0d: %0d", id, env.dram.refused_reads[id])};
    end
    return text;
  endfunction

  // the lookup that saw the error writes nothing, and no later map operation reads the beat
  task check_lookup();
    longint done = host.done_at.exists(read_id) ? host.done_at[read_id] : -1;
    ppl_tb_report::info($sformatf(
                        "reads refused on the map beat of LPA %0d by ID:%s; %0d writes over it; the READ ended %0d at cycle %0d",
                        LPA, reads_by_id(), env.dram.refuse_covering, status_of(read_id), done));
    ppl_tb_report::check(status_of(read_id) == ST_FATAL, $sformatf(
                         "the READ whose lookup was refused ended %0d (-1: no completion in %0d cycles), expected ST_FATAL",
                         status_of(read_id), SHUTDOWN_AFTER));
    ppl_tb_report::check(env.dram.refused_reads[DRAM_MAP] == 1, $sformatf(
                         "%0d reads of the map's ID reached the beat of LPA %0d, only the READ's lookup expected",
                         env.dram.refused_reads[DRAM_MAP], LPA));
    ppl_tb_report::check(env.dram.refuse_covering == 0, $sformatf(
                         "%0d writes reached the map beat of LPA %0d, none expected", env.dram.refuse_covering,
                         LPA));
    check_snapshot_due("lookup", lookup_answered);
  endtask

  function void before_shutdown();
    super.before_shutdown();
    ppl_tb_report::check(env.dram.refused_reads[DRAM_JRNL] == 0, $sformatf(
                         "%0d snapshot reads of the log writer reached the map beat of LPA %0d, none expected once the block is fatal",
                         env.dram.refused_reads[DRAM_JRNL], LPA));
  endfunction

  task dump_ended();
    super.dump_ended();
    ppl_tb_report::info($sformatf("at the end of the dump, reads refused on the map beat of LPA %0d by ID:%s",
                                  LPA, reads_by_id()));
    ppl_tb_report::check(env.dram.refused_reads[DRAM_JRNL] == 0 && env.dram.refuse_covering == 0,
                         $sformatf(
                         "by the end of the dump %0d snapshot reads and %0d writes reached the map beat of LPA %0d, none expected",
                         env.dram.refused_reads[DRAM_JRNL], env.dram.refuse_covering, LPA));
  endtask
endclass

// seven acknowledged rewrites wait in a partial stripe, and a map beat that refuses every write of
// the map's ID is met by one more WRITE of one of them, which ends ST_FATAL; the shutdown dump must
// still make all seven durable, because the next mount rebuilds the map from flash
class ppl_test_map_error_refused_acked extends ppl_test_map_error;
  localparam int WRITE_BACKS = 4;
  localparam longint COMPLETION_TIMEOUT = 20_000;
  localparam int SHUTDOWN_AFTER = 2000;
  int lpas[$] = '{104, 109, 3586, 120, 127, 138, 147};
  int stream = 0;
  int refused_index = 2;
  int acked_slot = 31;
  int fatal_slot = 119;
  bit [1:0] resp;
  int lpa;
  longint tokens[$];
  int rewrite = -1;
  longint sent_at;
  longint fatal_set = -1;
  longint gave_up = -1;
  int commit_pages_at_shutdown;
  int covering_at_shutdown;

  function new(ppl_env env);
    string name = "";
    super.new(env);
    env.cpl.stall = 0;
    void'($value$plusargs("refuse_resp=%s", name));
    if (name == "slverr" || name == "decerr") begin
      resp = name == "slverr" ? ppl_dram_model::RESP_SLVERR : ppl_dram_model::RESP_DECERR;
    end else begin
      resp = ppl_tb_random::chance(50) ? ppl_dram_model::RESP_SLVERR : ppl_dram_model::RESP_DECERR;
    end
  endfunction

  function string resp_name(bit [1:0] value);
    return value == ppl_dram_model::RESP_SLVERR ? "SLVERR" : "DECERR";
  endfunction

  function int unsigned tag_of(int slot);
    return int'(entry_from_tag(SLOT_W'(slot)));
  endfunction

  // writes are numbered in the order sent, so that a token read back names the write it came from
  function string named(longint token);
    foreach (tokens[n]) begin
      if (tokens[n] == token) begin
        return $sformatf("write #%0d", n);
      end
    end
    return token == 0 ? "unmapped" : $sformatf("token %h", token);
  endfunction

  task body();
    if (cfg.nand_load != "") begin
      env.cpl.keep_reads = 1;
      start_run();
      check_read_back();
      env.finish();
    end
    cfg.snap_interval = 16'hffff;
    cfg.idle_timeout = 400;
    start_run();
    host.keep_status = 1;
    error_run();
    acked_shutdown();
  endtask

  task error_run();
    lpa = lpas[refused_index];
    foreach (lpas[i]) begin
      if (i != refused_index && beat_addr(lpas[i]) == beat_addr(lpa)) begin
        ppl_tb_report::error($sformatf("case not reached: LPA %0d shares the map beat of LPA %0d",
                                       lpas[i], lpa));
      end
    end

    // first round, durable with every slot back
    foreach (lpas[i]) begin
      write(lpas[i], stream);
      tokens.push_back(last_token());
    end
    env.drain(1_000_000);
    settle();

    rewrites();
    env.dram.refuse_writes(DRAM_MAP, map_entry_addr(lpa), resp, written);
    host.write_slot(lpa, stream, fatal_slot);
    rewrite = host.last_id;
    tokens.push_back(last_token());
    sent_at = env.sys.cycle;
    wait_install_refused();

    while (!host.status_of.exists(rewrite) && env.sys.cycle - sent_at < COMPLETION_TIMEOUT) begin
      env.cycles(1);
    end
    if (env.dram.refused_bursts.size() > WRITE_BACKS) begin
      gave_up = env.dram.refused_bursts[WRITE_BACKS].answered;
    end
    check_write_backs();
    note_expected();
  endtask

  task reserve(int slot);
    ppl_tb_report::check(!host.slot_reserved[slot] && ppl_model_slot_owner(slot) == 0, $sformatf(
                         "case not reached: slot %0d is not free for the host", slot));
    host.slot_reserved[slot] = 1;
  endtask

  // second round, left in a partial stripe, with the refused LPA's write in its given slot
  task rewrites();
    int ids[$];
    int programs;
    int unsigned entry;
    env.reg_write(IDLE_TIMEOUT, 0);
    programs = tally.requests[ppl_flash_tally::HOST_PROGRAM];
    reserve(acked_slot);
    reserve(fatal_slot);
    foreach (lpas[i]) begin
      if (i == refused_index) begin
        host.write_slot(lpas[i], stream, acked_slot);
      end else begin
        write(lpas[i], stream);
      end
      ids.push_back(host.last_id);
      tokens.push_back(last_token());
    end
    host.wait_idle(200_000);
    env.cycles(3000);

    foreach (ids[i]) begin
      ppl_tb_report::check(status_of(ids[i]) == ST_OK, $sformatf(
                           "case not reached: write #%0d of LPA %0d ended %0d, expected ST_OK",
                           lpas.size() + i, lpas[i], status_of(ids[i])));
    end
    ppl_tb_report::check(tally.requests[ppl_flash_tally::HOST_PROGRAM] == programs, $sformatf(
                         "case not reached: %0d host programs after the writes meant to stay in a partial stripe",
                         tally.requests[ppl_flash_tally::HOST_PROGRAM] - programs));
    ppl_tb_report::check(ppl_model_block_slots() == lpas.size(), $sformatf(
                         "case not reached: the block holds %0d slots, %0d buffered writes expected",
                         ppl_model_block_slots(), lpas.size()));
    entry = env.dram.read32(map_entry_addr(lpa));
    ppl_tb_report::check(entry == tag_of(acked_slot), $sformatf(
                         "case not reached: the entry of LPA %0d holds %h, not the tag of slot %0d",
                         lpa, entry, acked_slot));
  endtask

  // the first refused write must be the install's own single-beat write of the tag
  task wait_install_refused();
    ppl_dram_burst burst;
    int entry = lpa % 8;
    int unsigned sent;
    int unsigned held;
    int unsigned kept;
    bit [31:0] status;
    while ((env.dram.refused_bursts.size() == 0 || env.dram.refused_bursts[0].answered < 0) &&
           env.sys.cycle - sent_at < 400_000) begin
      env.cycles(1);
    end
    if (env.dram.refused_bursts.size() == 0 || env.dram.refused_bursts[0].answered < 0) begin
      ppl_tb_report::error($sformatf("case not reached: no write of the map beat of LPA %0d in %0d cycles",
                                     lpa, env.sys.cycle - sent_at));
      return;
    end
    burst = env.dram.refused_bursts[0];
    sent = burst.data[0][32*entry+:32];
    held = env.dram.read32(map_entry_addr(lpa));
    kept = written ? tag_of(fatal_slot) : tag_of(acked_slot);
    fatal_set = burst.answered + 2;
    ppl_tb_report::info($sformatf("%s at cycle %0d on the install of write #%0d of LPA %0d, entry %h, %s",
                                  resp_name(resp), burst.answered, tokens.size() - 1, lpa, sent,
                                  written ? "written" : "not written"));
    ppl_tb_report::check(burst.id == DRAM_MAP && burst.beats == 1 && burst.addr == beat_addr(lpa) &&
                         burst.strb[0] == (32'hf << (4 * entry)) && sent == tag_of(fatal_slot),
                         $sformatf(
                         "case not reached: the first refused write was a %0d-beat burst at %h, ID %0d, strobes %h, entry %h, not the install of slot %0d",
                         burst.beats, burst.addr, burst.id, burst.strb[0], sent, fatal_slot));
    ppl_tb_report::check(held == kept, $sformatf(
                         "case not reached: entry of LPA %0d holds %h after the refusal, %h expected",
                         lpa, held, kept));
    env.cycles(8);
    env.reg_read(STATUS, status);
    ppl_tb_report::check((status & STATUS_FATAL_MASK) != 0, $sformatf(
                         "STATUS %h after the refused map write, FATAL not set", status));
  endtask

  // each write-back repeats the install's address and strobe with the tag the entry held, and the
  // WRITE completes ST_FATAL only once the fourth is refused
  task check_write_backs();
    int entry = lpa % 8;
    int refused = env.dram.refused_bursts.size();
    longint done = host.done_at.exists(rewrite) ? host.done_at[rewrite] : -1;
    int unsigned held = env.dram.read32(map_entry_addr(lpa));
    int unsigned kept = written ? tag_of(fatal_slot) : tag_of(acked_slot);
    ppl_tb_report::info($sformatf(
                        "%0d writes refused on the map beat of LPA %0d (%0d seen over it), write #%0d ended %0d at cycle %0d, %0d cycles after STATUS.FATAL set and %0d after the fourth write-back was refused",
                        refused, lpa, env.dram.refuse_covering, tokens.size() - 1, status_of(rewrite),
                        done, done - fatal_set, done - gave_up));
    for (int i = 1; i < refused; i++) begin
      ppl_dram_burst burst = env.dram.refused_bursts[i];
      int unsigned carried = burst.data[0][32*entry+:32];
      ppl_tb_report::check(burst.id == DRAM_MAP && burst.beats == 1 && burst.addr == beat_addr(lpa) &&
                           burst.strb[0] == (32'hf << (4 * entry)) && carried == tag_of(acked_slot),
                           $sformatf(
                           "write-back %0d of LPA %0d: %0d beats at %h, ID %0d, strobes %h, entry %h, expected the tag of slot %0d",
                           i, lpa, burst.beats, burst.addr, burst.id, burst.strb[0], carried, acked_slot));
    end
    ppl_tb_report::check(status_of(rewrite) == ST_FATAL, $sformatf(
                         "write #%0d, whose install was refused, ended %0d (-1: no completion in %0d cycles), expected ST_FATAL",
                         tokens.size() - 1, status_of(rewrite), COMPLETION_TIMEOUT));
    ppl_tb_report::check(refused == 1 + WRITE_BACKS && env.dram.refuse_covering == 1 + WRITE_BACKS,
                         $sformatf(
                         "%0d writes refused and %0d seen over the map beat of LPA %0d by the WRITE's completion, the install and %0d write-backs expected",
                         refused, env.dram.refuse_covering, lpa, WRITE_BACKS));
    if (done >= 0) begin
      ppl_tb_report::check(gave_up >= 0 && gave_up < done, $sformatf(
                           "the WRITE completed at cycle %0d, before its fourth write-back was refused (%0d refused)",
                           done, refused));
    end
    ppl_tb_report::check(held == kept, $sformatf(
                         "case not reached: entry of LPA %0d holds %h after the write-backs, %h expected",
                         lpa, held, kept));
  endtask

  // the model's content of each LPA goes to the next run, and must be its write of the second round
  function void note_expected();
    foreach (tokens[n]) begin
      ppl_model_note_set($sformatf("acked_write%0d", n), tokens[n]);
    end
    foreach (lpas[i]) begin
      longint expected = ppl_model_candidate(lpas[i], 0);
      ppl_model_note_set($sformatf("acked_lpa%0d", i), lpas[i] + 1);
      ppl_model_note_set($sformatf("acked_expected%0d", i), expected);
      ppl_tb_report::check(ppl_model_candidate_count(lpas[i]) == 1 &&
                           expected == tokens[lpas.size()+i], $sformatf(
                           "the model holds %0d values for LPA %0d, the first %s, its last acknowledged write is #%0d",
                           ppl_model_candidate_count(lpas[i]), lpas[i], named(expected),
                           lpas.size() + i));
    end
  endfunction

  task acked_shutdown();
    host.wait_idle(200_000);
    env.cycles(SHUTDOWN_AFTER);
    held_at_shutdown = ppl_model_block_slots();
    ppl_tb_report::info($sformatf("%0d acknowledged slots held by the block at the shutdown",
                                  held_at_shutdown));
    ppl_tb_report::check(held_at_shutdown == lpas.size(), $sformatf(
                         "the block holds %0d acknowledged slots at the shutdown, %0d rewrites expected",
                         held_at_shutdown, lpas.size()));
    commit_pages_at_shutdown = tally.commit_pages;
    covering_at_shutdown = env.dram.refuse_covering;
    ppl_model_note_set("last_end", END_SHUTDOWN);
    env.shutdown();
    env.cycles(int'(cfg.watchdog_cycles));
  endtask

  // every acknowledged slot goes to the dump superblock and is committed under the commit page
  task dump_ended();
    int pages = tally.commit_pages - commit_pages_at_shutdown;
    ppl_tb_report::info($sformatf("%0d writes over the map beat of LPA %0d during the dump",
                                  env.dram.refuse_covering - covering_at_shutdown, lpa));
    ppl_tb_report::check(env.dump_status[2:0] == 3'd6 && env.dump_status[3] && pages == 1, $sformatf(
                         "DUMP_STATUS %h with %0d commit pages at the end of the shutdown dump, phase 6 and one commit page expected",
                         env.dump_status, pages));
    ppl_tb_report::check(env.dump_units == held_at_shutdown, $sformatf(
                         "DUMP_UNITS %0d, %0d acknowledged slots were held at the shutdown",
                         env.dump_units, held_at_shutdown));
  endtask

  // every LPA must read back the content the model noted, its last acknowledged write
  task check_read_back();
    int lost = 0;
    for (int n = 0; n < 2 * lpas.size() + 1; n++) begin
      tokens.push_back(ppl_model_note($sformatf("acked_write%0d", n)));
    end
    foreach (lpas[i]) begin
      int noted = int'(ppl_model_note($sformatf("acked_lpa%0d", i))) - 1;
      longint expected = ppl_model_note($sformatf("acked_expected%0d", i));
      bit seen;
      longint token;
      if (noted < 0) begin
        ppl_tb_report::error($sformatf("no note of LPA %0d from the run before", lpas[i]));
        continue;
      end
      seen = env.cpl.read_of.exists(noted);
      token = seen ? env.cpl.read_of[noted] : 0;
      lost += !seen || token != expected;
      ppl_tb_report::check(seen && token == expected, $sformatf(
                           "LPA %0d reads %s after the mount, its last acknowledged write is %s",
                           noted, seen ? named(token) : "nothing", named(expected)));
    end
    ppl_tb_report::info($sformatf("%0d of %0d LPAs lost their last acknowledged write", lost,
                                  lpas.size()));
  endtask
endclass

// the same on stream 1, with DRAM storing the first refused write, so that the entry keeps the tag
// of the WRITE that ended ST_FATAL once its write-backs are refused
class ppl_test_map_error_refused_acked_written extends ppl_test_map_error_refused_acked;
  function new(ppl_env env);
    super.new(env);
    lpas = '{102, 112, 119, 128, 3370, 137, 146};
    stream = 1;
    refused_index = 4;
    acked_slot = 114;
    fatal_slot = 101;
    written = 1;
    resp = ppl_dram_model::RESP_SLVERR;
  endfunction
endclass
