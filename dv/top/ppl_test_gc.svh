// common steps of the GC tests: superblocks filled in order, valid counts set by trims, GC
// started by raising the watermark, and everything seen on the flash streams
virtual class ppl_gc_test extends ppl_test;
  ppl_flash_tally tally;

  function new(ppl_env env);
    super.new(env);
    tally = new(env.cfg, env.nand_array, env.sys);
    tally.keep = 1;
  endfunction

  function int capacity();
    return cfg.dies * int'(cfg.geometry.tlc_pages) * UNITS_PER_PAGE;
  endfunction

  // the unit behind an LPA, read from the block's map only to aim the stimulus
  function bit unit_of(int lpa, output ppa_t ppa);
    int unsigned entry = env.dram.read32(cfg.map_base + 4 * longint'(lpa));
    ppa = entry_ppa(entry);
    return !entry[ENTRY_TAG_BIT];
  endfunction

  // LPA held by a unit of the testbench's own flash model, or -1
  function int lpa_at(int die, int blk, int page, int unit);
    bit spare_valid;
    int spare_lpa;
    longint token;
    if (env.nand_array.unit_state(die, blk, page, unit, spare_valid, spare_lpa, token) != 0 ||
        !spare_valid) begin
      return -1;
    end
    return spare_lpa;
  endfunction

  task bring_up_quiet();
    cfg.gc_watermark = 0;
    tally.attach();
    ppl_log_reset(int'(cfg.geometry.lpas), int'(cfg.geometry.segment_entries),
                  int'(cfg.geometry.superblocks),
                  int'(cfg.geometry.log_sb_count * cfg.geometry.slc_pages) * cfg.dies);
    env.bring_up();
  endtask

  // one superblock of one stream, its last stripe written alone after a drain so that the
  // records around its close are known; returns the superblock, or -1
  task fill_superblock(int first, int stream, output int sb);
    ppa_t ppa;
    int size = capacity();
    for (int k = 0; k < size - UNITS_PER_PAGE; k++) begin
      write(first + k, stream);
    end
    env.drain(2_000_000);
    for (int k = size - UNITS_PER_PAGE; k < size; k++) begin
      write(first + k, stream);
    end
    env.drain(2_000_000);
    sb = -1;
    for (int k = 0; k < size; k++) begin
      if (!unit_of(first + k, ppa)) begin
        ppl_tb_report::error($sformatf("LPA %0d holds no PPA after its fill", first + k));
        sb = -1;
        return;
      end
      if (k == 0) begin
        sb = int'(ppa.sb);
      end else if (int'(ppa.sb) != sb) begin
        ppl_tb_report::error($sformatf(
                             "LPAs %0d to %0d did not fill one superblock: LPA %0d is in %0d, not %0d",
                             first,
                             first + size - 1,
                             first + k,
                             ppa.sb,
                             sb
                             ));
        sb = -1;
        return;
      end
    end
  endtask

  // every other stripe of a filled range trimmed, so the valid units spread over every page
  task trim_alternate(int first, int count);
    for (int k = 0; k < count; k += 2 * UNITS_PER_PAGE) begin
      host.trim(first + k, UNITS_PER_PAGE);
    end
  endtask

  task start_gc();
    bit [31:0] free_sb;
    env.reg_read(FREE_SB, free_sb);
    env.reg_write(GC_WATERMARK, free_sb + 1);
  endtask

  task stop_gc();
    env.reg_write(GC_WATERMARK, 0);
  endtask

  task wait_victims(int count, longint timeout);
    longint start = env.sys.cycle;
    while (tally.victims.size() < count) begin
      env.cycles(64);
      if (env.sys.cycle - start > timeout) begin
        ppl_tb_report::error($sformatf(
                             "%0d GC victims after %0d cycles, expected %0d",
                             tally.victims.size(),
                             timeout,
                             count
                             ));
        return;
      end
    end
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

  // first erase request of a block on any die after a cycle, or -1
  function longint erased_after(int blk, longint after);
    foreach (tally.records[i]) begin
      if (tally.records[i].kind == ppl_flash_tally::ERASE && int'(tally.records[i].hdr.block) == blk
          && tally.records[i].requested > after) begin
        return tally.records[i].requested;
      end
    end
    return -1;
  endfunction

  task expect_gc_counters();
    expect_counter(CNT_GC_VICTIMS, "CNT_GC_VICTIMS", tally.passes);
    expect_counter(CNT_PROG_FAILS, "CNT_PROG_FAILS", tally.failed[ppl_flash_tally::HOST_PROGRAM] +
                   tally.failed[ppl_flash_tally::GC_PROGRAM] +
                   tally.failed[ppl_flash_tally::DUMP_PROGRAM]);
    expect_counter(CNT_READ_UNCORR, "CNT_READ_UNCORR", env.cpl.media_errors);
  endtask

  // all valid units of the victims, read back through the model
  task read_back_list(int lpas[$]);
    foreach (lpas[i]) begin
      host.read(lpas[i]);
    end
    host.wait_idle(1_000_000);
  endtask
endclass

// the sweep's cost-benefit choice against the model's, on superblocks of known age and valid count
class ppl_test_gc_victim_choice extends ppl_gc_test;
  localparam int CANDIDATES = 3;

  function new(ppl_env env);
    super.new(env);
    tally.collect_log = 1;
  endfunction

  // a beats b for these ages: a higher score, or an equal one and a lower superblock number
  function bit wins(int a, int b, int sbs[CANDIDATES], int valid[CANDIDATES], longint age_a,
                    longint age_b);
    int order = ppl_gc_compare(age_a, valid[a], capacity(), age_b, valid[b], capacity());
    return order > 0 || (order == 0 && sbs[a] < sbs[b]);
  endfunction

  // a full superblock is never a victim, since relocating it frees nothing
  // ages and valid counts as intervals; may holds every superblock that could score highest,
  // and the result is the one that scores highest in every case, or -1
  function int decide(int sbs[CANDIDATES], int valid[CANDIDATES], longint age_low[CANDIDATES],
                      longint age_high[CANDIDATES], bit usable[CANDIDATES], output bit may[CANDIDATES]);
    int must = -1;
    for (int i = 0; i < CANDIDATES; i++) begin
      bit beats_all;
      usable[i] &= valid[i] < capacity();
      beats_all = usable[i];
      may[i] = usable[i];
      for (int j = 0; j < CANDIDATES; j++) begin
        if (j == i || !usable[j] || !usable[i]) begin
          continue;
        end
        if (wins(j, i, sbs, valid, age_low[j], age_high[i])) begin
          may[i] = 0;
        end
        if (!wins(i, j, sbs, valid, age_low[i], age_high[j])) begin
          beats_all = 0;
        end
      end
      if (beats_all) begin
        must = i;
      end
    end
    return must;
  endfunction

  task body();
    int size;
    int firsts[CANDIDATES];
    int trimmed[CANDIDATES];
    int sbs[CANDIDATES];
    int valid[CANDIDATES];
    longint close_low[CANDIDATES];
    longint close_high[CANDIDATES];
    longint age_low[CANDIDATES];
    longint age_high[CANDIDATES];
    bit usable[CANDIDATES];
    bit may[CANDIDATES];
    longint now_low;
    longint now_high;
    longint first_remap;
    int must;
    int greedy;
    int chosen = -1;
    int relocated[$];

    cfg.idle_timeout = 0;
    cfg.snap_interval = 64;
    size = capacity();

    // oldest with a quarter valid, middle with half, youngest with three sixteenths, so the
    // lowest valid count is not the best score
    firsts = '{0, size, 2 * size};
    trimmed = '{size * 3 / 4, size / 2, size * 13 / 16};
    bring_up_quiet();
    for (int i = 0; i < CANDIDATES; i++) begin
      fill_superblock(firsts[i], 0, sbs[i]);
      if (sbs[i] < 0) begin
        return;
      end
    end
    for (int i = 0; i < CANDIDATES; i++) begin
      host.trim(firsts[i], trimmed[i]);
      for (int k = firsts[i] + trimmed[i]; k < firsts[i] + size; k++) begin
        relocated.push_back(k);
      end
    end
    env.drain();
    env.cycles(20000);
    env.scan_map();
    for (int i = 0; i < CANDIDATES; i++) begin
      valid[i] = int'(ppl_model_scan_valid_count(sbs[i]));
      ppl_tb_report::check(valid[i] == size - trimmed[i], $sformatf(
                           "superblock %0d holds %0d valid units after its trim, expected %0d",
                           sbs[i],
                           valid[i],
                           size - trimmed[i]
                           ));
    end

    start_gc();
    wait_victims(2, 2_000_000);
    stop_gc();
    wait_gc_idle(2_000_000);
    env.drain();

    // close and sweep sequences from the log, once later records have made it durable
    for (int k = 0; k < 12 * UNITS_PER_PAGE; k++) begin
      write(3 * size + k, 1);
    end
    env.drain();
    env.cycles(20000);
    if (tally.replay_collected() < 0) begin
      ppl_tb_report::error("log page 0 was not collected");
      return;
    end
    ppl_tb_report::check(ppl_log_history_errors() == 0, $sformatf(
                         "collected log: %0d inconsistencies, last: %s",
                         ppl_log_history_errors(),
                         ppl_log_message()
                         ));
    now_low = ppl_log_last_trim_seq();
    first_remap = ppl_log_first_remap_after(now_low);
    now_high = first_remap - 1;
    ppl_tb_report::check(now_low > 0 && first_remap > now_low, $sformatf(
                         "last trim record %0d, first GC remap %0d", now_low, first_remap));
    for (int i = 0; i < CANDIDATES; i++) begin
      longint upper = ppl_log_first_delta_into(sbs[i], int'(cfg.geometry.tlc_pages) - 1,
                                               cfg.dies - 1);
      longint lower = ppl_log_last_record_before(upper, 1);
      ppl_tb_report::check(upper > 0 && lower > 0, $sformatf(
                           "no records around the close of superblock %0d", sbs[i]));
      close_low[i] = lower;
      close_high[i] = upper - 1;
      age_low[i] = now_low - close_high[i];
      age_high[i] = now_high - close_low[i];
      usable[i] = 1;
      ppl_tb_report::info($sformatf(
                          "superblock %0d: %0d valid, closed at sequence %0d to %0d, age %0d to %0d",
                          sbs[i],
                          valid[i],
                          close_low[i],
                          close_high[i],
                          age_low[i],
                          age_high[i]
                          ));
    end

    // first victim among all three
    must = decide(sbs, valid, age_low, age_high, usable, may);
    greedy = 0;
    for (int i = 1; i < CANDIDATES; i++) begin
      if (valid[i] < valid[greedy]) begin
        greedy = i;
      end
    end
    ppl_tb_report::check(must >= 0 && must != greedy, $sformatf(
                         "the set-up does not separate the score from the lowest valid count (%0d, %0d)",
                         must,
                         greedy
                         ));
    for (int i = 0; i < CANDIDATES; i++) begin
      if (tally.victims.size() > 0 && tally.victims[0] == sbs[i]) begin
        chosen = i;
      end
    end
    ppl_tb_report::check(
        tally.victims.size() > 0 && chosen >= 0 && may[chosen] && (must < 0 || chosen == must),
        $sformatf(
        "first victim %0d, the model chose superblock %0d",
        tally.victims.size() > 0 ? tally.victims[0] : -1,
        must >= 0 ? sbs[must] : -1
        ));

    // second victim among the other two, ages taken when the first pass started
    if (chosen >= 0) begin
      usable[chosen] = 0;
      for (int i = 0; i < CANDIDATES; i++) begin
        age_high[i] = ppl_log_last_seq() - close_low[i];
      end
      must = decide(sbs, valid, age_low, age_high, usable, may);
      chosen = -1;
      for (int i = 0; i < CANDIDATES; i++) begin
        if (tally.victims.size() > 1 && tally.victims[1] == sbs[i]) begin
          chosen = i;
        end
      end
      ppl_tb_report::check(
          tally.victims.size() > 1 && chosen >= 0 && may[chosen] && (must < 0 || chosen == must),
          $sformatf(
          "second victim %0d, the model chose superblock %0d",
          tally.victims.size() > 1 ? tally.victims[1] : -1,
          must >= 0 ? sbs[must] : -1
          ));
    end

    ppl_tb_report::check(tally.victims.size() == 2, $sformatf(
                         "%0d victims chosen while the watermark was up, expected 2",
                         tally.victims.size()
                         ));
    ppl_tb_report::check(tally.failed[ppl_flash_tally::GC_PROGRAM] == 0, "a GC program failed");
    expect_counter(CNT_GC_RELOCATIONS, "CNT_GC_RELOCATIONS",
                   tally.live_units[ppl_flash_tally::GC_PROGRAM]);
    expect_gc_counters();
    read_back_list(relocated);
    env.scan_map();
  endtask
endclass

// reacts to the steps of a relocation on the flash streams with host work on the same LPAs
class ppl_race_tally extends ppl_flash_tally;
  int victim = -1;
  int queued_lpa[$];
  int queued_delay[$];
  int queued_step[$];
  int raced[3];
  int limit = 24;

  function new(ppl_tb_config cfg, ppl_nand_array nand_array, virtual ppl_sys_if sys);
    super.new(cfg, nand_array, sys);
  endfunction

  function void push(int lpa, int delay, int step);
    if (lpa < 0 || raced[step] >= limit) begin
      return;
    end
    raced[step]++;
    queued_lpa.push_back(lpa);
    queued_delay.push_back(delay);
    queued_step.push_back(step);
  endfunction

  function int spare_lpa_of(int die, int blk, int page, int unit);
    bit spare_valid;
    int spare_lpa;
    longint token;
    if (nand_array.unit_state(die, blk, page, unit, spare_valid, spare_lpa, token) != 0 ||
        !spare_valid) begin
      return -1;
    end
    return spare_lpa;
  endfunction

  // victim read in flight, GC program in flight, and the remap just after the program status
  virtual function void noted(ppl_flash_record record);
    if (record.kind == GC_READ && int'(record.hdr.block) == victim &&
        ppl_tb_random::chance(50) && record.unit_list.size() > 0) begin
      int pick = int'(ppl_tb_random::below(record.unit_list.size()));
      push(spare_lpa_of(int'(record.hdr.die), int'(record.hdr.block), int'(record.hdr.page), int'(
           record.unit_list[pick].unit)), ppl_tb_random::range(0, 300), 0);
    end
    if (record.kind == GC_PROGRAM && ppl_tb_random::chance(60)) begin
      int pick = int'(ppl_tb_random::below(UNITS_PER_PAGE));
      if (record.unit_list[pick].spare_valid) begin
        push(int'(record.unit_list[pick].spare_lpa), ppl_tb_random::range(0, cfg.t_prog_tlc), 1);
      end
    end
  endfunction

  virtual function void finished(ppl_flash_record record);
    if (record.kind == GC_PROGRAM && record.result == FRES_OK && ppl_tb_random::chance(60)) begin
      int pick = int'(ppl_tb_random::below(UNITS_PER_PAGE));
      if (record.unit_list[pick].spare_valid) begin
        push(int'(record.unit_list[pick].spare_lpa), ppl_tb_random::range(0, 40), 2);
      end
    end
  endfunction
endclass

// host rewrites and trims aimed at the victim read, the GC program and the remap of one relocation
class ppl_test_gc_relocation_race extends ppl_gc_test;
  ppl_race_tally race;

  function new(ppl_env env);
    super.new(env);
    race = new(env.cfg, env.nand_array, env.sys);
    race.keep = 1;
    tally = race;
  endfunction

  task issue(int lpa, int delay, int step);
    env.cycles(delay);
    if (step == 1 && ppl_tb_random::chance(25)) begin
      host.trim(lpa, 1);
    end else begin
      write(lpa, 1);
    end
  endtask

  task body();
    int size;
    int victim;
    size = capacity();
    cfg.idle_timeout = 2000;
    bring_up_quiet();
    fill_superblock(0, 0, victim);
    if (victim < 0) begin
      return;
    end
    trim_alternate(0, size);
    env.drain();
    env.cycles(20000);
    race.victim = victim;
    start_gc();
    fork
      begin
        while (tally.victims.size() == 0 || env.sys.cycle < tally.victim_started[0] + 400_000) begin
          if (race.queued_lpa.size() > 0) begin
            automatic int lpa = race.queued_lpa.pop_front();
            automatic int delay = race.queued_delay.pop_front();
            automatic int step = race.queued_step.pop_front();
            fork
              issue(lpa, delay, step);
            join_none
          end
          env.cycles(1);
          if (env.sys.cycle > 3_000_000) begin
            break;
          end
        end
      end
    join
    stop_gc();
    wait_gc_idle(1_000_000);
    env.drain();
    ppl_tb_report::check(tally.victims.size() > 0 && tally.victims[0] == victim, $sformatf(
                         "the only closed superblock %0d was not chosen", victim));
    ppl_tb_report::info($sformatf(
                        "host work aimed at %0d victim reads, %0d GC programs and %0d remaps",
                        race.raced[0],
                        race.raced[1],
                        race.raced[2]
                        ));
    for (int step = 0; step < 3; step++) begin
      ppl_tb_report::check(race.raced[step] > 0, $sformatf(
                           "no host work was aimed at step %0d of a relocation", step));
    end
    begin
      bit [31:0] relocations;
      env.reg_read(CNT_GC_RELOCATIONS, relocations);
      ppl_tb_report::check(
          int'(relocations) <= tally.live_units[ppl_flash_tally::GC_PROGRAM] &&
          int'(relocations) >= tally.live_units[ppl_flash_tally::GC_PROGRAM] -
          race.raced[1] - race.raced[2],
          $sformatf(
          "CNT_GC_RELOCATIONS %0d for %0d units programmed by GC and %0d raced",
          relocations,
          tally.live_units[ppl_flash_tally::GC_PROGRAM],
          race.raced[1] + race.raced[2]
          ));
    end
    expect_gc_counters();
    env.read_back(0, size);
    env.scan_map();
    env.check_log(0);
  endtask
endclass

// one idle partial stripe holds tags for LPAs of the victim, with the idle timeout off and on
class ppl_test_idle_partial_stripe_gc extends ppl_gc_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  // a padded program of the stream's slots after a cycle: the first with these LPAs live
  function longint flushed_after(int lpas[$], longint after);
    foreach (tally.records[i]) begin
      ppl_flash_record record = tally.records[i];
      int found = 0;
      if (record.kind != ppl_flash_tally::HOST_PROGRAM || record.requested <= after) begin
        continue;
      end
      foreach (record.unit_list[u]) begin
        if (record.unit_list[u].spare_valid && int'(record.unit_list[u].spare_lpa) inside {lpas})
        begin
          found++;
        end
      end
      if (found == lpas.size() && record.pads == UNITS_PER_PAGE - lpas.size()) begin
        return record.requested;
      end
    end
    return -1;
  endfunction

  // stream of the rewrites that wait in a partial stripe, by LPA
  int held_stream[int];

  // stream of a data program, which is GC, the stream of the rewrites when every live unit is
  // one of them, the background stream, or else the stream of the fills
  function int stream_of(ppl_flash_record record);
    int held = 0;
    int live = 0;
    int lpa = -1;
    if (record.kind == ppl_flash_tally::GC_PROGRAM) begin
      return int'(cfg.geometry.host_streams);
    end
    foreach (record.unit_list[u]) begin
      if (record.unit_list[u].spare_valid) begin
        lpa = int'(record.unit_list[u].spare_lpa);
        live++;
        held += int'(held_stream.exists(lpa));
      end
    end
    if (live > 0 && held == live) begin
      return held_stream[lpa];
    end
    return lpa >= background_lpa(0) ? 1 : 0;
  endfunction

  // superblocks opened in a window. A stream opens its first superblock with its first stripe,
  // and its next one as soon as the last fills, before anything is programmed there, so every
  // fill in the window counts as an open and the first program of that next superblock does not
  function int opened_between(longint from, longint to);
    bit fresh[int];
    int programs[int];
    bit successor[int];
    int opened = 0;
    int full = cfg.dies * int'(cfg.geometry.tlc_pages);
    foreach (tally.records[i]) begin
      ppl_flash_record record = tally.records[i];
      int blk = int'(record.hdr.block);
      int stream;
      bit inside_window = record.requested > from;
      if (record.requested > to) begin
        break;
      end
      if (record.kind == ppl_flash_tally::ERASE) begin
        fresh[blk] = 1;
        programs[blk] = 0;
        continue;
      end
      if (!(record.kind inside {ppl_flash_tally::HOST_PROGRAM, ppl_flash_tally::GC_PROGRAM}) ||
          !programs.exists(blk)) begin
        continue;
      end
      stream = stream_of(record);
      if (fresh[blk]) begin
        fresh[blk] = 0;
        if (successor.exists(stream) && successor[stream]) begin
          successor[stream] = 0;
        end else if (inside_window) begin
          opened++;
        end
      end
      programs[blk]++;
      if (programs[blk] == full) begin
        successor[stream] = 1;
        if (inside_window) begin
          opened++;
        end
      end
    end
    return opened;
  endfunction

  int still_held;

  task phase(int first, int stream, int background, int idle_timeout, output bit done);
    int size = capacity();
    int victim;
    int held[$];
    longint started;
    longint flushed;
    bit [31:0] free_start;
    bit [31:0] free_end;
    longint free_cycle;
    int opened;
    int freed;
    int victims_before = tally.victims.size();

    done = 0;
    env.reg_write(IDLE_TIMEOUT, idle_timeout);
    fill_superblock(first, 0, victim);
    if (victim < 0) begin
      return;
    end
    trim_alternate(first, size);
    env.drain();

    // five live LPAs of the victim rewritten into a partial stripe that nothing else fills
    for (int k = 0; k < 5; k++) begin
      held.push_back(first + 2 * UNITS_PER_PAGE * (3 + 7 * k) + UNITS_PER_PAGE + k);
    end
    foreach (held[i]) begin
      held_stream[held[i]] = stream;
      write(held[i], stream);
    end
    host.wait_idle(100_000);
    env.cycles(20000);

    env.reg_read(FREE_SB, free_start);
    free_cycle = env.sys.cycle;
    start_gc();
    wait_victims(victims_before + 1, 1_000_000);
    if (tally.victims.size() <= victims_before) begin
      return;
    end
    started = tally.victim_started[victims_before];

    // one pass only, so that no later victim opens or frees a superblock inside the count
    stop_gc();
    ppl_tb_report::check(tally.victims[victims_before] == victim, $sformatf(
                         "victim %0d chosen, expected superblock %0d", tally.victims[
                         victims_before], victim));

    // light traffic elsewhere keeps records flowing, so the durable sequence passes the release
    fork
      for (int k = 0; k < background; k++) begin
        write(background_lpa(k), 1);
        env.cycles(200);
      end
    join_none
    flushed = -1;
    while (env.sys.cycle < started + 300_000 && flushed < 0) begin
      env.cycles(512);
      flushed = flushed_after(held, started);
    end
    env.cycles(200_000);
    ppl_tb_report::check(flushed > 0, $sformatf(
                         "the partial stripe of stream %0d holding the victim's LPAs was not padded and issued",
                         stream));
    if (idle_timeout > 0 && flushed > 0) begin
      ppl_tb_report::check(flushed - started < idle_timeout, $sformatf(
                           "the partial stripe was issued %0d cycles after the victim was chosen, the idle timeout is %0d",
                           flushed - started,
                           idle_timeout
                           ));
    end
    wait_gc_idle(1_000_000);

    // background writes that arrive after the pass has flushed the host streams wait in a partial
    // stripe while the idle timeout is off
    if (idle_timeout == 0) begin
      env.reg_write(IDLE_TIMEOUT, cfg.idle_timeout);
    end
    env.drain();

    // freed superblocks are erased only when needed, so FREE_SB shows the release: it must
    // count this victim, and an earlier one that was still held, beside those opened since
    env.reg_read(FREE_SB, free_end);
    opened = opened_between(free_cycle, env.sys.cycle);
    freed = int'(free_end) - int'(free_start) + opened;
    ppl_tb_report::info($sformatf(
                        "FREE_SB %0d before GC, %0d after, %0d superblocks opened since", free_start, free_end, opened));
    ppl_tb_report::check(freed == 1 + still_held, $sformatf(
                         "%0d superblocks freed while victim %0d and %0d held earlier should be",
                         freed,
                         victim,
                         still_held
                         ));
    still_held = freed >= 1 + still_held ? 0 : 1 + still_held - freed;
    env.scan_map();
    ppl_tb_report::check(ppl_model_scan_valid_count(victim) == 0, $sformatf(
                         "victim %0d still holds %0d valid units",
                         victim,
                         ppl_model_scan_valid_count(
                             victim
                         )));
    env.read_back(first, size);
    done = 1;
  endtask

  function int background_lpa(int k);
    return 5 * capacity() + k;
  endfunction

  task body();
    bit done;
    cfg.snap_interval = 64;
    bring_up_quiet();
    phase(0, 3, 300, 0, done);
    if (done) begin
      phase(2 * capacity(), 2, 300, 200_000, done);
    end
    expect_gc_counters();
  endtask
endclass

// an uncorrectable unit in the victim ends the pass with its remaining units in place
class ppl_test_gc_victim_uncorrectable extends ppl_gc_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int size;
    int victim;
    ppa_t ppa;
    int broken;
    int count_victim = 0;
    size = capacity();
    bring_up_quiet();
    fill_superblock(0, 0, victim);
    if (victim < 0) begin
      return;
    end
    trim_alternate(0, size);
    env.drain();

    // a live unit in the middle of the victim
    broken = size / 2 + UNITS_PER_PAGE + 3;
    if (!unit_of(broken, ppa)) begin
      ppl_tb_report::error($sformatf("LPA %0d holds no PPA", broken));
      return;
    end
    env.nand_array.make_uncorrectable(int'(ppa.die), int'(ppa.sb), int'(ppa.page), int'(ppa.unit));
    env.cycles(20000);

    start_gc();
    wait_victims(1, 1_000_000);
    env.cycles(200_000);
    stop_gc();
    wait_gc_idle(1_000_000);
    env.drain();

    foreach (tally.victims[i]) begin
      if (tally.victims[i] == victim) begin
        count_victim++;
      end
    end
    env.scan_map();
    ppl_tb_report::info($sformatf(
                        "after the pass: LPA %0d maps to %08h, superblock %0d holds %0d valid units, erased after its choice at %0d",
                        broken,
                        env.dram.read32(
                            cfg.map_base + 4 * longint'(broken)
                        ),
                        victim,
                        ppl_model_scan_valid_count(
                            victim
                        ),
                        tally.victims.size() > 0 ? erased_after(
                            victim, tally.victim_started[0]
                        ) : -1));
    ppl_tb_report::check(tally.victims.size() > 0 && tally.victims[0] == victim, $sformatf(
                         "the only closed superblock %0d was not chosen", victim));
    ppl_tb_report::check(tally.uncorrectable_reads > 0, "no GC read met the uncorrectable unit");
    ppl_tb_report::check(count_victim == 1, $sformatf(
                         "superblock %0d was chosen %0d times after its uncorrectable read",
                         victim,
                         count_victim
                         ));
    ppl_tb_report::check(tally.victims.size() == 0 ||
                         erased_after(victim, tally.victim_started[0]) < 0, $sformatf(
                         "superblock %0d was erased with units left in it", victim));
    expect_gc_counters();

    // every LPA but the broken one reads its last content, from the victim or its new place
    env.read_back(0, size);
    env.scan_map();
    write(broken, 1);
    env.drain();
    env.read_back(broken, 1);
  endtask
endclass

// GC stripes that fail their program are placed again and remapped from the new place
class ppl_test_gc_program_fail extends ppl_gc_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int size;
    int victim;
    size = capacity();
    bring_up_quiet();
    fill_superblock(0, 0, victim);
    if (victim < 0) begin
      return;
    end
    trim_alternate(0, size);
    env.drain();
    env.cycles(20000);
    env.nand_array.gc_program_fail_next = 2;
    start_gc();
    wait_victims(1, 1_000_000);
    if (tally.victims.size() == 0) begin
      return;
    end
    while (tally.passed[ppl_flash_tally::GC_PROGRAM] * UNITS_PER_PAGE < size / 2 &&
           env.sys.cycle < tally.victim_started[0] + 1_000_000) begin
      env.cycles(1000);
    end
    stop_gc();
    wait_gc_idle(1_000_000);
    env.drain();

    // a GC stripe already queued on a die when the block there fails fails as well
    ppl_tb_report::check(env.nand_array.gc_program_fail_next == 0 &&
                         tally.failed[ppl_flash_tally::GC_PROGRAM] ==
                         2 + env.nand_array.gc_programs_after_failure, $sformatf(
                         "%0d GC programs failed, 2 were injected and %0d reached a failed block",
                         tally.failed[ppl_flash_tally::GC_PROGRAM],
                         env.nand_array.gc_programs_after_failure
                         ));
    ppl_tb_report::check(tally.live_units[ppl_flash_tally::GC_PROGRAM] == size / 2, $sformatf(
                         "%0d live units in successful GC programs, the victim held %0d",
                         tally.live_units[ppl_flash_tally::GC_PROGRAM],
                         size / 2
                         ));
    expect_counter(CNT_GC_RELOCATIONS, "CNT_GC_RELOCATIONS",
                   tally.live_units[ppl_flash_tally::GC_PROGRAM]);
    expect_gc_counters();
    env.read_back(0, size);
    env.scan_map();
    env.check_log(0);
  endtask
endclass

// writes held at the host reserve until GC has freed superblocks, then resumed
class ppl_test_gc_host_reserve extends ppl_gc_test;
  function new(ppl_env env);
    super.new(env);
    if (!$test$plusargs("watchdog")) begin
      cfg.watchdog_cycles = 2_000_000;
    end
  endfunction

  task body();
    bit [31:0] free_sb;
    bit [31:0] status;
    bit [31:0] irq;
    int reserve;
    int span;
    int held_samples = 0;
    int writes_while_held = 0;
    int stuck = 0;
    bit watching = 1;
    int writes_before;
    int erases_before;
    bit [31:0] counted;

    span = capacity();
    bring_up_quiet();
    erases_before = tally.passed[ppl_flash_tally::ERASE];
    // the reserve leaves room for the live data, an open superblock of the host stream and of
    // GC, and one to gain, so GC can free superblocks while intake is held
    env.reg_read(FREE_SB, free_sb);
    reserve = int'(free_sb) - 5;
    env.reg_write(HOST_RESERVE, reserve);
    env.reg_write(GC_WATERMARK, reserve + 2);
    env.reg_write(IRQ_STATUS, 32'hff);

    // while HOLD_BLK reads high, no write may be admitted that was not already
    fork
      while (watching) begin
        env.reg_read(STATUS, status);
        env.reg_read(CNT_WRITES, counted);
        if ((status & STATUS_HOLD_BLK_MASK) != 0) begin
          if (held_samples > 0 && int'(counted) > writes_before + 2 * int'(cfg.geometry.slots)) begin
            writes_while_held++;
          end
          if (held_samples == 0) begin
            writes_before = int'(counted);
          end
          held_samples++;
        end else begin
          held_samples = 0;
        end
        env.cycles(200);
      end
    join_none

    for (int pass = 0; pass < 6; pass++) begin
      for (int k = 0; k < span; k++) begin
        write(int'(ppl_tb_random::below(span)), 0);
      end
    end
    host.wait_idle(1_500_000);
    watching = 0;
    env.drain(1_000_000);

    // GC keeps running below the watermark, so the hold must clear without host work
    begin
      longint start = env.sys.cycle;
      do begin
        env.cycles(2000);
        env.reg_read(STATUS, status);
      end while ((status & STATUS_HOLD_BLK_MASK) != 0 && env.sys.cycle - start < 500_000);
    end
    env.reg_read(IRQ_STATUS, irq);
    env.reg_read(STATUS, status);
    ppl_tb_report::check((irq & IRQ_STATUS_INTAKE_HELD_MASK) != 0,
                         "intake was never held at the host reserve");
    ppl_tb_report::check((status & STATUS_HOLD_BLK_MASK) == 0, $sformatf(
                         "STATUS %h still holds intake 500,000 cycles after the writes completed", status));
    ppl_tb_report::check(writes_while_held == 0, $sformatf(
                         "%0d samples saw writes admitted long after HOLD_BLK rose",
                         writes_while_held
                         ));
    ppl_tb_report::check(tally.victims.size() > 0, "GC chose no victim at the reserve");
    ppl_tb_report::check(tally.passed[ppl_flash_tally::ERASE] > erases_before,
                         "no superblock was erased for reuse");
    expect_gc_counters();
    env.read_back(0, span);
    env.scan_map();
  endtask
endclass
