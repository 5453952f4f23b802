// where each cold LPA has been programmed, and which dies failed in a superblock after earlier
// pages there had been programmed, from the flash streams alone
class ppl_failed_die_tally extends ppl_flash_tally;
  int cold_first;
  int cold_place[int];
  int cold_copies[int][$];
  bit die_failed[int];
  int data_failures;
  int failures_after_pages;
  int victims_holding;
  int victims_counted;
  int relocated_off_failed;
  int lost;
  int holding_most;

  function new(ppl_tb_config cfg, ppl_nand_array nand_array, virtual ppl_sys_if sys);
    super.new(cfg, nand_array, sys);
  endfunction

  function int block_of(int place);
    return place % int'(cfg.geometry.superblocks);
  endfunction

  // cold units last programmed on a die that has since failed in their superblock, by superblock
  function void stranded(output int units[int]);
    units.delete();
    foreach (cold_place[lpa]) begin
      int place = cold_place[lpa];
      if (die_failed.exists(place)) begin
        int blk = block_of(place);
        units[blk] = units.exists(blk) ? units[blk] + 1 : 1;
      end
    end
  endfunction

  function int stranded_in(int blk);
    int units[int];
    stranded(units);
    return units.exists(blk) ? units[blk] : 0;
  endfunction

  // A copy left behind by an abandoned relocation is kept with the others, so only an LPA whose
  // every copy sat in the erased superblock counts as lost.
  function void erased(int blk, int die);
    int gone[$];
    foreach (cold_copies[lpa]) begin
      int copies[$] = cold_copies[lpa];
      int kept[$];
      foreach (copies[i]) begin
        if (block_of(copies[i]) != blk) begin
          kept.push_back(copies[i]);
        end
      end
      if (kept.size() == copies.size()) begin
        continue;
      end
      cold_copies[lpa] = kept;
      if (kept.size() > 0) begin
        cold_place[lpa] = kept[$];
        continue;
      end
      lost++;
      if (lost <= 5) begin
        ppl_tb_report::error($sformatf(
                             "superblock %0d erased on die %0d while it held every copy of cold LPA %0d, last on die %0d",
                             blk,
                             die,
                             lpa,
                             cold_place[lpa] / int'(cfg.geometry.superblocks)
                             ));
      end
      gone.push_back(lpa);
    end
    foreach (gone[i]) begin
      cold_copies.delete(gone[i]);
      cold_place.delete(gone[i]);
    end
    for (int d = 0; d < cfg.dies; d++) begin
      die_failed.delete(key(d, blk));
    end
  endfunction

  virtual function void noted(ppl_flash_record record);
    int blk = int'(record.hdr.block);
    if (record.kind == ERASE) begin
      erased(blk, int'(record.hdr.die));
    end
    if (record.kind == GC_READ && victims.size() > victims_counted) begin
      int units = stranded_in(blk);
      victims_counted = victims.size();
      if (units > 0) begin
        victims_holding++;
        if (victims_holding <= 10) begin
          ppl_tb_report::info($sformatf(
                              "GC victim %0d holds %0d cold units on dies that failed there", blk, units));
        end
      end
    end
  endfunction

  virtual function void finished(ppl_flash_record record);
    int place = key(int'(record.hdr.die), int'(record.hdr.block));
    if (!(record.kind inside {HOST_PROGRAM, GC_PROGRAM, DUMP_PROGRAM})) begin
      return;
    end
    if (record.result == FRES_OK) begin
      foreach (record.unit_list[u]) begin
        int lpa = int'(record.unit_list[u].spare_lpa);
        if (!record.unit_list[u].spare_valid || lpa < cold_first) begin
          continue;
        end
        if (record.kind == GC_PROGRAM && cold_place.exists(lpa) &&
            die_failed.exists(cold_place[lpa])) begin
          relocated_off_failed++;
        end
        cold_place[lpa] = place;
        cold_copies[lpa].push_back(place);
      end
      return;
    end

    // the first failure on a die in this use of the superblock, after pages that hold data
    data_failures++;
    if (!die_failed.exists(place)) begin
      ppl_nand_block target = nand_array.block(int'(record.hdr.die), int'(record.hdr.block));
      int written = 0;
      int units[int];
      for (int page = 0; page < int'(record.hdr.page); page++) begin
        written += int'(target.pages.exists(page) && !target.pages[page].torn);
      end
      die_failed[place] = 1;
      failures_after_pages += int'(written > 0);
      stranded(units);
      if (units.size() > holding_most) begin
        holding_most = units.size();
      end
    end
  endfunction
endclass

// random WRITEs with data program failures until many superblocks hold cold units on a die that
// failed there; GC must still empty them so that writes keep completing
class ppl_test_gc_failed_die extends ppl_gc_test;
  localparam longint STALL_CYCLES = 30_000;

  int writes_target;
  int hot_span = 1500;
  int hot_percent = 92;
  int offer_percent = 30;
  int waiting = 8;
  int superblocks_used;
  int min_failures_after_pages = 8;
  int min_holding = 4;
  int min_victims_holding = 1;

  ppl_failed_die_tally failures;
  int cold_next;
  bit wanting;
  bit traffic_done;
  bit stalled;
  longint last_ack_cycle;

  function new(ppl_env env);
    super.new(env);
    failures = new(env.cfg, env.nand_array, env.sys);
    tally = failures;
    if (!$test$plusargs("watchdog")) begin
      cfg.watchdog_cycles = 12_000_000;
    end
    if (!$test$plusargs("data_program_fail_permille")) begin
      cfg.data_program_fail_permille = 40;
    end

    // the CI run keeps superblocks 5 to 23 for data, the long run every superblock
    superblocks_used = int'(cfg.geometry.superblocks);
    writes_target = 34000;
    if (cfg.test_name == "top_gc_failed_die") begin
      superblocks_used = 24;
      writes_target = 19000;
    end
    void'($value$plusargs("failed_die_writes=%d", writes_target));
    void'($value$plusargs("failed_die_superblocks=%d", superblocks_used));
    failures.cold_first = hot_span;
    cold_next = hot_span;
  endfunction

  // one write offered in offer_percent of cycles, with at most waiting outstanding
  task traffic();
    for (int n = 0; n < writes_target && !stalled; n++) begin
      int lpa;
      do begin
        env.cycles(1);
      end while (!ppl_tb_random::chance(offer_percent));
      if (ppl_tb_random::chance(hot_percent)) begin
        lpa = int'(ppl_tb_random::below(hot_span));
      end else begin
        lpa = cold_next;
        cold_next++;
      end
      wanting = 1;
      write(lpa, int'(ppl_tb_random::below(cfg.geometry.host_streams)));
      wanting = 0;
    end
    traffic_done = 1;
  endtask

  // no WRITE may wait for more than STALL_CYCLES without one completing
  task watch_progress();
    int acked = host.acked_writes;
    last_ack_cycle = env.sys.cycle;
    while (!traffic_done || host.in_flight > 0) begin
      env.cycles(1);
      if (host.acked_writes != acked) begin
        acked = host.acked_writes;
        last_ack_cycle = env.sys.cycle;
      end else if (host.in_flight == 0 && !wanting) begin
        last_ack_cycle = env.sys.cycle;
      end
      if (env.sys.cycle - last_ack_cycle >= STALL_CYCLES) begin
        stalled = 1;
        return;
      end
    end
  endtask

  task report_pool(string when);
    bit [31:0] free_sb;
    bit [31:0] status;
    bit [31:0] gc_status;
    int units[int];
    string listed = "";
    failures.stranded(units);
    foreach (units[blk]) begin
      listed = {listed, $sformatf(" %0d:%0d", blk, units[blk])};
    end
    env.reg_read(FREE_SB, free_sb);
    env.reg_read(STATUS, status);
    env.reg_read(GC_STATUS, gc_status);
    ppl_tb_report::info($sformatf(
                        "%s: %0d WRITEs acknowledged, FREE_SB %0d, STATUS %h, GC_STATUS %h, %0d data program failures",
                        when,
                        host.acked_writes,
                        free_sb,
                        status,
                        gc_status,
                        failures.data_failures
                        ));
    ppl_tb_report::info($sformatf(
                        "%s: %0d superblocks hold cold units on a die that failed there (superblock:units)%s",
                        when,
                        units.size(),
                        listed
                        ));
  endtask

  task body();
    int lpas[$];
    bit [31:0] free_sb;

    // superblocks past the pool are bad on every die, so they retire at their first erase
    for (int sb = superblocks_used; sb < int'(cfg.geometry.superblocks); sb++) begin
      for (int die = 0; die < cfg.dies; die++) begin
        ppl_nand_block target = env.nand_array.block(die, sb);
        target.factory_bad = 1;
      end
    end
    tally.attach();
    env.bring_up();
    env.reg_write(GC_WATERMARK, 26);
    env.reg_write(HOST_RESERVE, 4);
    env.cmd.gap = 0;
    env.cpl.stall = 0;
    host.limit = waiting;
    env.reg_read(FREE_SB, free_sb);
    ppl_tb_report::info($sformatf(
                        "FREE_SB %0d after format; %0d WRITEs, %0d%% over LPAs 0 to %0d and the rest once each from LPA %0d, %0d permille of data programs failing",
                        free_sb,
                        writes_target,
                        hot_percent,
                        hot_span - 1,
                        hot_span,
                        cfg.data_program_fail_permille
                        ));

    fork
      traffic();
    join_none
    watch_progress();
    report_pool(stalled ? "writes stalled" : "writes done");
    if (stalled) begin
      env.report_ports();
    end

    // a stall ends the traffic, so it is reported once with what GC had relocated by then
    ppl_tb_report::check(!stalled, $sformatf(
                         "no WRITE completed for %0d cycles while %0d waited, after %0d of %0d WRITEs, with %0d cold units relocated off dies that failed in their superblock",
                         STALL_CYCLES,
                         host.in_flight,
                         host.acked_writes,
                         writes_target,
                         failures.relocated_off_failed
                         ));
    if (!stalled) begin
      ppl_tb_report::check(host.acked_writes >= writes_target, $sformatf(
                           "%0d WRITEs acknowledged, the run needs %0d", host.acked_writes, writes_target));
      ppl_tb_report::check(failures.relocated_off_failed > 0,
                           "GC relocated no cold unit off a die that failed in its superblock");
    end
    ppl_tb_report::check(failures.failures_after_pages >= min_failures_after_pages, $sformatf(
                         "case not reached: %0d data programs failed on a die after earlier pages of their superblock, %0d needed",
                         failures.failures_after_pages,
                         min_failures_after_pages
                         ));
    ppl_tb_report::check(failures.holding_most >= min_holding, $sformatf(
                         "case not reached: at most %0d superblocks held cold units on a die that failed there, %0d needed",
                         failures.holding_most,
                         min_holding
                         ));
    ppl_tb_report::check(failures.victims_holding >= min_victims_holding, $sformatf(
                         "case not reached: %0d GC victims held cold units on a die that failed there",
                         failures.victims_holding
                         ));
    ppl_tb_report::info($sformatf(
                        "%0d data program failures, %0d of them first on a die after earlier pages, %0d GC victims holding cold units on such dies, %0d cold units relocated off them, at most %0d superblocks holding such units",
                        failures.data_failures,
                        failures.failures_after_pages,
                        failures.victims_holding,
                        failures.relocated_off_failed,
                        failures.holding_most
                        ));

    // intake stays held behind a waiting WRITE, so nothing can be read back after a stall
    if (stalled) begin
      ppl_tb_report::info("read-back skipped, intake is held");
      return;
    end
    env.drain(2_000_000);
    host.limit = cfg.max_outstanding;
    for (int lpa = 0; lpa < cold_next; lpa++) begin
      lpas.push_back(lpa);
    end
    read_back_list(lpas);
    env.scan_map();
  endtask
endclass
