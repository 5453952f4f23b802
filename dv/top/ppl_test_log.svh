// one copy of an anchor found in superblock 0
class ppl_anchor_copy;
  int die;
  int page;
  longint number;
  int unsigned mount;
  int unsigned start_page_no;
  int unsigned start_sb;
  bit masks_valid;
  bit [63:0] masks[];
endclass

// the metadata log seen from the ports and from flash, through the model's own parser
virtual class ppl_test_log extends ppl_test;
  bit watching;
  int anchor_erases;
  int anchor_reuse_erases;
  int erases_of[int];
  int log_erases[int];
  int anchor_programs;
  int log_programs_after;
  longint newest_seen = -1;
  longint fatal_cycle = -1;
  ppl_flash_op last_started[int];
  int bad_anchor_die = -1;
  int log_failures_wanted;
  int log_failures_made[int];
  bit log_failed_page[longint];

  function new(ppl_env env);
    super.new(env);
  endfunction

  function int window();
    return int'(cfg.geometry.channels * (cfg.geometry.rewrite_limit + 2));
  endfunction

  function bit is_log_sb(int blk);
    return blk >= int'(cfg.geometry.log_sb_first) &&
        blk < int'(cfg.geometry.log_sb_first + cfg.geometry.log_sb_count);
  endfunction

  // anchors

  function void read_anchors(output ppl_anchor_copy copies[$]);
    copies.delete();
    for (int die = 0; die < cfg.dies; die++) begin
      for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
        ppl_nand_page held = env.nand_array.readable_page(die, 0, page);
        if (held != null && held.unit_list[0] != null && ppl_log_anchor(
                {env.nand_array.unit_beat(
                    held.unit_list[0], 1
                ), env.nand_array.unit_beat(
                    held.unit_list[0], 0)}
            ) != 0) begin
          ppl_anchor_copy copy = new();
          copy.die = die;
          copy.page = page;
          copy.number = ppl_log_anchor_number();
          copy.mount = ppl_log_anchor_mount();
          copy.start_page_no = ppl_log_anchor_start_page_no();
          copy.start_sb = ppl_log_anchor_start_sb();
          copy.masks = new[cfg.geometry.log_sb_count];
          copy.masks_valid = ppl_log_anchor_masks(
              {env.nand_array.unit_beat(
                  held.unit_list[0], 3
              ), env.nand_array.unit_beat(
                  held.unit_list[0], 2)},
              int'(cfg.geometry.log_sb_count)
          ) != 0;
          foreach (copy.masks[i]) begin
            copy.masks[i] = ppl_log_anchor_mask(i);
          end
          copies.push_back(copy);
        end
      end
    end
  endfunction

  function ppl_anchor_copy newest(ppl_anchor_copy copies[$]);
    ppl_anchor_copy best = null;
    foreach (copies[i]) begin
      if (best == null || copies[i].number > best.number) begin
        best = copies[i];
      end
    end
    return best;
  endfunction

  function int copies_of(ppl_anchor_copy copies[$], longint number);
    int count = 0;
    foreach (copies[i]) begin
      if (copies[i].number == number) begin
        count++;
      end
    end
    return count;
  endfunction

  // highest page number among the readable log pages of one block, or -1
  function longint highest_page_no(int die, int blk);
    longint highest = -1;
    for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
      ppl_nand_page held = env.nand_array.readable_page(die, blk, page);
      if (held != null && held.unit_list[UNITS_PER_PAGE-1] != null) begin
        bit [AXI_DATA_W-1:0] trailer = env.nand_array.unit_beat(
            held.unit_list[UNITS_PER_PAGE-1], 126
        );
        if (trailer[31:0] == 32'h474c_5050 && longint'(trailer[127:96]) > highest) begin
          highest = longint'(trailer[127:96]);
        end
      end
    end
    return highest;
  endfunction

  // an erase is checked when its die starts it, before any page is lost
  virtual function void erase_started(int die, int blk);
    ppl_anchor_copy copies[$];
    ppl_anchor_copy best;
    read_anchors(copies);
    best = newest(copies);
    erases_of[blk] = erases_of.exists(blk) ? erases_of[blk] + 1 : 1;
    if (blk == 0) begin
      anchor_erases++;
      foreach (copies[i]) begin
        if (copies[i].die == die) begin
          anchor_reuse_erases++;
          break;
        end
      end
      if (best != null) begin
        foreach (copies[i]) begin
          if (copies[i].number == best.number && copies[i].die == die) begin
            ppl_tb_report::error($sformatf(
                                 "erase of die %0d block 0, which holds the newest anchor %0d",
                                 die,
                                 best.number
                                 ));
          end
        end
      end
    end else if (is_log_sb(blk)) begin
      longint highest = highest_page_no(die, blk);
      bit mirrored = 0;
      log_erases[blk] = log_erases.exists(blk) ? log_erases[blk] + 1 : 1;
      if (highest >= 0) begin
        ppl_tb_report::check(best != null, $sformatf(
                             "log superblock %0d erased on die %0d with no anchor in flash", blk, die));
        if (best != null) begin
          ppl_tb_report::check(longint'(best.start_page_no) > highest, $sformatf(
                               "erase of log superblock %0d on die %0d, which holds page %0d, while the newest anchor %0d starts replay at page %0d",
                               blk,
                               die,
                               highest,
                               best.number,
                               best.start_page_no
                               ));
        end
        foreach (copies[i]) begin
          if (longint'(copies[i].start_page_no) > highest && copies_of(
                  copies, copies[i].number
              ) >= 2) begin
            mirrored = 1;
          end
        end
        ppl_tb_report::check(mirrored, $sformatf(
                             "erase of log superblock %0d on die %0d before an anchor starting beyond page %0d is on both mirrors",
                             blk,
                             die,
                             highest
                             ));
      end
    end
  endfunction

  function void program_started(ppl_flash_op op);
    int blk = int'(op.hdr.block);
    int die = int'(op.hdr.die);
    if (blk == 0) begin
      anchor_programs++;
      ppl_tb_report::check(die != bad_anchor_die, $sformatf(
                           "anchor programmed on die %0d, whose block 0 is factory bad", die));
    end else if (is_log_sb(blk)) begin
      if (fatal_cycle >= 0 && op.received > fatal_cycle) begin
        log_programs_after++;
      end
      fail_log_program(op);
    end
  endfunction

  // failures spread over the log superblocks, at most one per page number and die
  function void fail_log_program(ppl_flash_op op);
    int blk = int'(op.hdr.block);
    int die = int'(op.hdr.die);
    longint page_no = env.nand_array.log_page_no(op.unit_list);
    int made = log_failures_made.exists(blk) ? log_failures_made[blk] : 0;
    if (made >= log_failures_wanted || page_no < 0 || log_failed_page.exists(page_no) ||
        env.nand_array.is_bad(die, blk) || ppl_tb_random::chance(50)) begin
      return;
    end
    env.nand_array.log_fail_next[die] = 1;
    log_failed_page[page_no] = 1;
    log_failures_made[blk] = made + 1;
  endfunction

  // erases and programs as each die starts them, and a valid anchor at all times
  task watch_flash();
    longint last_anchor_check = 0;
    ppl_anchor_copy copies[$];
    forever begin
      @(posedge env.sys.clk);
      if (!watching || !env.flash_powered) begin
        continue;
      end
      for (int c = 0; c < CHANNELS; c++) begin
        foreach (env.channels[c].busy[die]) begin
          ppl_flash_op op = env.channels[c].busy[die];
          int key = c * 64 + die;
          if (!last_started.exists(key) || last_started[key] != op) begin
            last_started[key] = op;
            if (op.hdr.op == FOP_ERASE) begin
              erase_started(int'(op.hdr.die), int'(op.hdr.block));
            end else if (op.hdr.op == FOP_SLC_PROGRAM) begin
              program_started(op);
            end
          end
        end
      end
      if (env.sys.cycle - last_anchor_check >= 2000) begin
        ppl_anchor_copy best;
        last_anchor_check = env.sys.cycle;
        read_anchors(copies);
        best = newest(copies);
        ppl_tb_report::check(best != null, "no valid anchor in superblock 0");
        if (best != null) begin
          ppl_tb_report::check(best.number >= newest_seen, $sformatf(
                               "newest anchor went back from %0d to %0d", newest_seen, best.number));
          newest_seen = best.number;
        end
      end
    end
  endtask

  task start_watch();
    ppl_log_reset(int'(cfg.geometry.lpas), int'(cfg.geometry.segment_entries),
                  int'(cfg.geometry.superblocks), int'(cfg.geometry.log_sb_count *
                                                       cfg.geometry.slc_pages) * cfg.dies);
    watching = 1;
    fork
      watch_flash();
    join_none
  endtask

  // the fatal state, timed by the interrupt with only FATAL enabled, told to the model
  task watch_fatal();
    env.reg_write(IRQ_STATUS, 32'hffff_ffff);
    env.reg_write(IRQ_ENABLE, IRQ_STATUS_FATAL_MASK);
    fork
      begin
        while (env.power.irq !== 1'b1) begin
          @(posedge env.sys.clk);
        end
        fatal_cycle = env.sys.cycle;
        ppl_model_fatal(fatal_cycle - 2);
        ppl_tb_report::info("block fatal");
      end
    join_none
  endtask

  // no log page programming and no register change for a while
  task settle_log(longint quiet = 20_000, longint timeout = 1_000_000);
    bit [31:0] next_page;
    bit [31:0] last_page = '1;
    longint unsigned durable;
    longint unsigned last_durable = 0;
    longint stable_since = env.sys.cycle;
    longint start = env.sys.cycle;
    forever begin
      env.reg_read(NEXT_PAGE_NO, next_page);
      env.reg_read64(DURABLE_SEQ_LO, durable);
      if (next_page != last_page || durable != last_durable || env.nand_array.op_ids.size() != 0) begin
        last_page = next_page;
        last_durable = durable;
        stable_since = env.sys.cycle;
      end else if (env.sys.cycle - stable_since >= quiet) begin
        return;
      end
      if (env.sys.cycle - start > timeout) begin
        ppl_tb_report::error($sformatf("log still changing after %0d cycles", timeout));
        return;
      end
      env.cycles(256);
    end
  endtask

  // log pages into the parser, numbered in log position order without the dies the anchor marks
  // bad, which are bad since the superblock's last erase and so hold no page of the current pass
  function int load_log_masked(ppl_anchor_copy anchor);
    int positions = 0;
    int position = 0;
    int pages = 0;
    for (int sb = 0; sb < int'(cfg.geometry.log_sb_count); sb++) begin
      for (int die = 0; die < cfg.dies; die++) begin
        if (!anchor.masks[sb][die]) begin
          positions += int'(cfg.geometry.slc_pages);
        end
      end
    end
    ppl_log_reset(int'(cfg.geometry.lpas), int'(cfg.geometry.segment_entries),
                  int'(cfg.geometry.superblocks), positions);
    for (int sb = 0; sb < int'(cfg.geometry.log_sb_count); sb++) begin
      for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
        for (int die = 0; die < cfg.dies; die++) begin
          ppl_nand_page held = env.nand_array.readable_page(
              die, int'(cfg.geometry.log_sb_first) + sb, page
          );
          if (held != null && !anchor.masks[sb][die]) begin
            ppl_log_page_begin(position);
            for (int u = 0; u < UNITS_PER_PAGE; u++) begin
              for (int b = 0; b < 128; b++) begin
                ppl_log_page_beat(u * 128 + b, env.nand_array.unit_beat(held.unit_list[u], b));
              end
            end
            void'(ppl_log_page_end());
            pages++;
          end
          if (!anchor.masks[sb][die]) begin
            position++;
          end
        end
      end
    end
    return pages;
  endfunction

  // the log replayed by the parser from the newest anchor reaches the last page and equals the map
  task check_replay_equals_map(string when);
    ppl_anchor_copy copies[$];
    ppl_anchor_copy best;
    bit [31:0] next_page;
    longint unsigned durable;
    int pages;
    int position;
    int applied;
    int wrong = 0;
    int first_wrong = -1;

    read_anchors(copies);
    best = newest(copies);
    ppl_tb_report::check(best != null, $sformatf("%s: no valid anchor in superblock 0", when));
    if (best == null) begin
      return;
    end
    ppl_tb_report::check(best.masks_valid, $sformatf(
                         "%s: bad-die masks of anchor %0d fail their CRC", when, best.number));
    pages = load_log_masked(best);
    position = ppl_log_position_of(best.start_page_no);
    ppl_tb_report::check(position >= 0, $sformatf(
                         "%s: replay start page %0d of anchor %0d not in flash",
                         when,
                         best.start_page_no,
                         best.number
                         ));
    if (position < 0) begin
      return;
    end
    applied = ppl_log_replay(best.start_page_no, position, window(), best.start_page_no == 0);
    // the page number of an open page without records is already taken
    env.reg_read(NEXT_PAGE_NO, next_page);
    env.reg_read64(DURABLE_SEQ_LO, durable);
    if (ppl_log_last_page_no() + 2 < next_page || ppl_log_last_page_no() >= next_page ||
        longint'(durable) != ppl_log_last_seq()) begin
      show_log_pages();
    end
    ppl_tb_report::check(
        ppl_log_last_page_no() + 2 >= next_page && ppl_log_last_page_no() < next_page, $sformatf(
        "%s: replay from page %0d ends at page %0d, the block's next page is %0d",
        when,
        best.start_page_no,
        ppl_log_last_page_no(),
        next_page
        ));
    ppl_tb_report::check(longint'(durable) == ppl_log_last_seq(), $sformatf(
                         "%s: DURABLE_SEQ %0d, the last record replayed is %0d",
                         when,
                         durable,
                         ppl_log_last_seq()
                         ));
    ppl_tb_report::check(ppl_log_history_errors() == 0, $sformatf(
                         "%s: replay found %0d inconsistencies, last: %s",
                         when,
                         ppl_log_history_errors(),
                         ppl_log_message()
                         ));
    for (int lpa = 0; lpa < int'(cfg.geometry.lpas); lpa++) begin
      if (ppl_log_entry(lpa) != env.dram.read32(cfg.map_base + 4 * longint'(lpa))) begin
        if (first_wrong < 0) begin
          first_wrong = lpa;
        end
        wrong++;
      end
    end
    ppl_tb_report::check(wrong == 0, $sformatf(
                         "%s: %0d map entries differ from the replayed log, first LPA %0d: map %h, log %h",
                         when,
                         wrong,
                         first_wrong,
                         first_wrong < 0 ? 0 : env.dram.read32(
                             cfg.map_base + 4 * longint'(first_wrong)
                         ),
                         first_wrong < 0 ? 0 : ppl_log_entry(
                             first_wrong
                         )
                         ));
    ppl_tb_report::info($sformatf(
                        "%s: %0d log pages, replay of %0d from page %0d (anchor %0d), %0d rejected",
                        when,
                        pages,
                        applied,
                        best.start_page_no,
                        best.number,
                        ppl_log_rejected()
                        ));
  endtask

  // every readable log page with its trailer, to explain a replay that ends early
  function void show_log_pages();
    int position = 0;
    for (int sb = int'(cfg.geometry.log_sb_first); sb < int'(cfg.geometry.log_sb_first + cfg.geometry.log_sb_count); sb++) begin
      for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
        for (int die = 0; die < cfg.dies; die++) begin
          ppl_nand_block target = env.nand_array.blocks.exists(
              env.nand_array.key(die, sb)
          ) ? env.nand_array.blocks[env.nand_array.key(die, sb)] : null;
          if (target != null && target.pages.exists(page)) begin
            ppl_nand_page held = target.pages[page];
            if (held.torn) begin
              $display("  position %0d (sb %0d page %0d die %0d): torn or failed", position, sb,
                       page, die);
            end else begin
              bit [AXI_DATA_W-1:0] trailer = env.nand_array.unit_beat(
                  held.unit_list[UNITS_PER_PAGE-1], 126
              );
              $display(
                  "  position %0d (sb %0d page %0d die %0d): type %0d flags %0d mount %0d page %0d first_seq %0d records %0d",
                  position, sb, page, die, trailer[39:32], trailer[47:40], trailer[95:64],
                  trailer[127:96], trailer[191:128], trailer[207:192]);
            end
          end
          position++;
        end
      end
    end
  endfunction

  // the durable log stays consistent while it grows
  task check_durable_log(string when);
    ppl_anchor_copy copies[$];
    ppl_anchor_copy best;
    int position;
    read_anchors(copies);
    best = newest(copies);
    if (best == null) begin
      ppl_tb_report::error($sformatf("%s: no valid anchor", when));
      return;
    end
    void'(load_log_masked(best));
    position = ppl_log_position_of(best.start_page_no);
    ppl_tb_report::check(position >= 0, $sformatf("%s: replay start page %0d not in flash", when,
                                                  best.start_page_no));
    if (position >= 0) begin
      void'(ppl_log_replay(best.start_page_no, position, window(), best.start_page_no == 0));
      ppl_tb_report::check(ppl_log_history_errors() == 0, $sformatf(
                           "%s: replay found %0d inconsistencies, last: %s",
                           when,
                           ppl_log_history_errors(),
                           ppl_log_message()
                           ));
    end
  endtask

  task expect_not_fatal(string when);
    expect_status_bits(STATUS_FATAL_MASK, 0, when);
  endtask

  function int log_program_count();
    int count = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      count += env.channels[c].log_pages_sent;
    end
    return count;
  endfunction
endclass

// pages that fail as often as the rewrite limit allows, back to back, are still found by replay
class ppl_test_log_rewrite_back_to_back extends ppl_test_log;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] next_page;
    int limit = int'(cfg.geometry.rewrite_limit);
    longint targets[$];
    longint start;

    cfg.snap_interval = 8;
    env.bring_up();
    start_watch();
    fork
      host.random_traffic(2500, 0, 2048, 70, 20, 10);
    join_none

    // two pages back to back, then one in a later log superblock, each failing the limit
    env.cycles(ppl_tb_random::range(3000, 8000));
    env.reg_read(NEXT_PAGE_NO, next_page);
    targets.push_back(longint'(next_page) + 2);
    targets.push_back(longint'(next_page) + 3);
    env.nand_array.log_fail_page[targets[0]] = limit;
    env.nand_array.log_fail_page[targets[1]] = limit;
    start = env.sys.cycle;
    while (longint'(next_page) < targets[1] + 24 && env.sys.cycle - start < 1_000_000) begin
      env.cycles(1000);
      env.reg_read(NEXT_PAGE_NO, next_page);
    end
    ppl_tb_report::check(longint'(next_page) >= targets[1] + 24, $sformatf(
                         "log reached only page %0d", next_page));
    targets.push_back(longint'(next_page) + 2);
    env.nand_array.log_fail_page[targets[2]] = limit;
    host.wait_idle(2_000_000);
    env.drain(1_000_000);
    settle_log();

    foreach (targets[i]) begin
      int fails = env.nand_array.log_page_fails.exists(
          targets[i]
      ) ? env.nand_array.log_page_fails[targets[i]] : 0;
      ppl_tb_report::check(fails == limit, $sformatf(
                           "page %0d failed %0d times, %0d were planned", targets[i], fails, limit));
    end
    expect_not_fatal("after failures within the rewrite limit");
    check_replay_equals_map("after back-to-back rewrites");

    // later records continue the log with no gap after the rewritten pages
    for (int k = 0; k < 64; k++) begin
      write(3000 + k, 0);
    end
    env.drain(1_000_000);
    settle_log();
    check_replay_equals_map("after later writes");
    expect_counter(CNT_LOG_REWRITES, "CNT_LOG_REWRITES", env.nand_array.log_program_fails);
    env.read_back(0, 2048);
    env.scan_map();
  endtask
endclass

// one failure more than the rewrite limit stops the writer and makes the block fatal
class ppl_test_log_rewrite_limit extends ppl_test_log;
  bit shutdown_after_fatal;
  bit fail_in_mount;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    bit [31:0] next_page;
    bit [31:0] value;
    int limit = int'(cfg.geometry.rewrite_limit);
    longint target;
    longint start;
    int fatal_ends = 0;
    int ids[$];

    cfg.snap_interval = 64;
    env.bring_up();
    start_watch();
    watch_fatal();
    host.stop_traffic = 0;
    fork
      host.random_traffic(3000, 0, 2048, 70, 20, 10);
    join_none
    env.cycles(ppl_tb_random::range(4000, 12000));
    env.reg_read(NEXT_PAGE_NO, next_page);
    target = longint'(next_page) + 2;
    env.nand_array.log_fail_page[target] = limit + 1;

    start = env.sys.cycle;
    while ((!env.nand_array.log_page_fails.exists(
        target
    ) || env.nand_array.log_page_fails[target] < limit + 1) && env.sys.cycle - start < 400_000) begin
      env.cycles(16);
    end
    ppl_tb_report::check(env.nand_array.log_page_fails.exists(target) &&
                             env.nand_array.log_page_fails[target] == limit + 1, $sformatf(
                         "page %0d was not programmed %0d times", target, limit + 1));
    start = env.sys.cycle;
    while (fatal_cycle < 0 && env.sys.cycle - start < 20_000) begin
      env.cycles(1);
    end
    ppl_tb_report::check(fatal_cycle >= 0, $sformatf(
                         "irq with only FATAL enabled did not rise within %0d cycles of the last failure of page %0d",
                         20_000,
                         target
                         ));
    host.stop_traffic = 1;
    env.reg_read(STATUS, value);
    ppl_tb_report::check((value & STATUS_FATAL_MASK) != 0, $sformatf(
                         "STATUS %h, FATAL not set after the rewrite limit", value));
    env.reg_read(IRQ_STATUS, value);
    ppl_tb_report::check((value & IRQ_STATUS_FATAL_MASK) != 0, $sformatf(
                         "IRQ_STATUS %h, FATAL not set after the rewrite limit", value));

    // later descriptors end fatal and no log page is handed out any more
    host.wait_idle(400_000);
    host.keep_status = 1;
    for (int k = 0; k < 4; k++) begin
      write(100 + k, k);
      ids.push_back(host.last_id);
    end
    host.read(200);
    ids.push_back(host.last_id);
    host.trim(300, 4);
    ids.push_back(host.last_id);
    host.wait_idle(400_000);
    foreach (ids[i]) begin
      if (host.status_of.exists(ids[i]) && host.status_of[ids[i]] == ST_FATAL) begin
        fatal_ends++;
      end
    end
    ppl_tb_report::check(fatal_ends == ids.size(), $sformatf(
                         "%0d of %0d descriptors after the rewrite limit ended ST_FATAL",
                         fatal_ends,
                         ids.size()
                         ));
    host.keep_status = 0;
    env.cycles(30_000);
    ppl_tb_report::check(log_programs_after == 0, $sformatf(
                         "%0d log pages handed to a sequencer after the block became fatal",
                         log_programs_after
                         ));
    expect_counter(CNT_LOG_REWRITES, "CNT_LOG_REWRITES", env.nand_array.log_program_fails - 1);

    // a shutdown can write no log page, so its dump ends at once as failed
    if (shutdown_after_fatal) begin
      longint asked;
      ppl_model_power_fail(env.sys.cycle);
      env.reg_write(CTRL, CTRL_SHUTDOWN_MASK);
      asked = env.sys.cycle;
      do begin
        env.cycles(16);
        env.reg_read(DUMP_STATUS, value);
      end while (value[2:0] != 3'd7 && env.sys.cycle - asked < 5000);
      ppl_tb_report::check(value[2:0] == 3'd7, $sformatf(
                           "DUMP_STATUS %h 5000 cycles after SHUTDOWN in the fatal state, PHASE not 7",
                           value));
      env.reg_read(STATUS, value);
      ppl_tb_report::check((value & STATUS_DUMP_DONE_MASK) != 0, $sformatf(
                           "STATUS %h, DUMP_DONE not set by the failed dump", value));
      env.cycles(20_000);
      ppl_tb_report::check(log_programs_after == 0, $sformatf(
                           "%0d log pages handed to a sequencer by the dump in the fatal state",
                           log_programs_after
                           ));
    end

    // a stop without a dump, then the log recovered up to the failed page
    watching = 0;
    env.reset_dut(8);
    env.configure();
    if (fail_in_mount) begin
      mount_ends_fatal();
      return;
    end
    env.mount();
    check_replay_equals_map("after the mount");
    env.read_back(0, 2048);
    host.random_traffic(400, 0, 2048, 70, 20, 10);
    env.drain(1_000_000);
    env.read_back(0, 2048);
    env.scan_map();
  endtask

  // the first pages that the mount writes fail past the rewrite limit, so the block turns fatal
  // while the mount runs; the mount must then fail and never set MOUNTED
  task mount_ends_fatal();
    int limit = int'(cfg.geometry.rewrite_limit);
    ppl_anchor_copy copies[$];
    ppl_anchor_copy best;
    longint first;
    int position;
    bit [31:0] status;
    bit [31:0] rcv_status;
    longint start;

    read_anchors(copies);
    best = newest(copies);
    void'(load_log_masked(best));
    position = ppl_log_position_of(best.start_page_no);
    void'(ppl_log_replay(best.start_page_no, position, window(), best.start_page_no == 0));
    first = longint'(ppl_log_last_page_no()) + 1;
    for (longint page_no = first; page_no < first + 4; page_no++) begin
      env.nand_array.log_fail_page[page_no] = limit + 1;
    end
    fatal_cycle = -1;
    log_programs_after = 0;
    watch_fatal();
    watching = 1;

    env.reg_write(CTRL, CTRL_MOUNT_MASK);
    start = env.sys.cycle;
    do begin
      env.cycles(64);
      env.reg_read(STATUS, status);
    end while ((status & (STATUS_MOUNTED_MASK | STATUS_MOUNT_FAILED_MASK)) == 0 &&
               env.sys.cycle - start < 2_000_000);
    env.reg_read(RCV_STATUS, rcv_status);
    ppl_tb_report::info($sformatf(
                        "mount with pages %0d to %0d failing: STATUS %h, RCV_STATUS %h after %0d cycles",
                        first, first + 3, status, rcv_status, env.sys.cycle - start));
    ppl_tb_report::check(fatal_cycle >= 0, $sformatf(
                         "no page from %0d failed past the rewrite limit during the mount, nothing tested",
                         first));
    ppl_tb_report::check((status & STATUS_MOUNT_FAILED_MASK) != 0 &&
                             (status & STATUS_MOUNTED_MASK) == 0 &&
                             (status & STATUS_FATAL_MASK) != 0, $sformatf(
                         "STATUS %h after a fatal during the mount, MOUNT_FAILED and FATAL expected without MOUNTED",
                         status));
    ppl_tb_report::check(rcv_status[3:0] == 4'd8 && rcv_status[11:8] == 4'd7, $sformatf(
                         "RCV_STATUS %h after a fatal during the mount, STATE 8 and ERROR 7 expected",
                         rcv_status));
    env.cycles(30_000);
    env.reg_read(STATUS, status);
    ppl_tb_report::check((status & STATUS_MOUNTED_MASK) == 0, $sformatf(
                         "STATUS %h, MOUNTED set after the mount failed", status));
    ppl_tb_report::check(log_programs_after == 0, $sformatf(
                         "%0d log pages handed to a sequencer after the block turned fatal in the mount",
                         log_programs_after));
    watching = 0;
  endtask
endclass

// the same, then a shutdown whose dump must end at once
class ppl_test_log_rewrite_limit_shutdown extends ppl_test_log_rewrite_limit;
  function new(ppl_env env);
    super.new(env);
    shutdown_after_fatal = 1;
  endfunction
endclass

// the same, with the first pages of the mount failing past the rewrite limit
class ppl_test_log_rewrite_limit_mount extends ppl_test_log_rewrite_limit;
  function new(ppl_env env);
    super.new(env);
    fail_in_mount = 1;
  endfunction
endclass

// anchors fill their mirror pairs and roll over while superblock 0 has a factory-bad block
class ppl_test_anchor_rollover extends ppl_test_log;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int pairs = cfg.dies / 2;
    longint start;
    ppl_nand_block target;
    ppl_anchor_copy copies[$];
    ppl_anchor_copy best;

    bad_anchor_die = int'(ppl_tb_random::below(cfg.dies));
    target = env.nand_array.block(bad_anchor_die, 0);
    target.factory_bad = 1;
    cfg.snap_interval = 4;
    env.dram.stall = 5;
    env.bring_up();
    start_watch();

    // each log superblock keeps two good dies, and each new bad die brings an anchor; the log
    // reserve is lowered to fit the smaller log
    log_failures_wanted = cfg.dies - 2;
    env.reg_write(LOG_RESERVE, 8);
    host.stop_traffic = 0;
    fork
      host.random_traffic(100_000, 0, 4096, 70, 20, 10);
    join_none
    start = env.sys.cycle;
    while (anchor_reuse_erases < 2 && env.sys.cycle - start < 2_500_000) begin
      env.cycles(1000);
    end
    env.cycles(20_000);
    host.stop_traffic = 1;
    host.wait_idle(1_000_000);
    env.drain(1_000_000);
    settle_log();

    read_anchors(copies);
    best = newest(copies);
    ppl_tb_report::check(anchor_reuse_erases >= 2, $sformatf(
                         "no anchor pair was erased for reuse, %0d anchor programs", anchor_programs));
    ppl_tb_report::check(best != null && best.number > longint'(cfg.geometry.slc_pages * (pairs - 1)),
                         $sformatf("newest anchor %0d, not enough to fill the pairs",
                         best == null ? -1 : best.number));
    ppl_tb_report::info($sformatf(
                        "factory-bad anchor die %0d, %0d anchor programs, %0d anchor block erases, %0d of them for reuse, newest anchor %0d",
                        bad_anchor_die,
                        anchor_programs,
                        anchor_erases,
                        anchor_reuse_erases,
                        best == null ? -1 : best.number
                        ));
    expect_not_fatal("after the anchor rollover");
    check_replay_equals_map("after the anchor rollover");
    env.read_back(0, 4096);
    env.scan_map();
  endtask
endclass

// the log wraps: log superblocks are erased for reuse only once a mirrored anchor starts beyond them
class ppl_test_log_reclaim extends ppl_test_log;
  function new(ppl_env env);
    super.new(env);
  endfunction

  function bit every_log_sb_erased();
    for (int sb = int'(cfg.geometry.log_sb_first); sb < int'(cfg.geometry.log_sb_first + cfg.geometry.log_sb_count); sb++) begin
      if (!log_erases.exists(sb)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task body();
    longint start;
    bit [31:0] value;
    cfg.snap_interval = 4;
    env.dram.stall = 5;
    env.bring_up();
    start_watch();
    host.stop_traffic = 0;
    fork
      host.random_traffic(100_000, 0, 6144, 60, 25, 15);
    join_none
    start = env.sys.cycle;
    while (!every_log_sb_erased() && env.sys.cycle - start < 2_500_000) begin
      env.cycles(1000);
    end
    env.cycles(20_000);
    host.stop_traffic = 1;
    host.wait_idle(1_000_000);
    env.drain(1_000_000);
    settle_log();

    ppl_tb_report::check(every_log_sb_erased(), $sformatf(
                         "log superblocks erased for reuse: %0d of %0d",
                         log_erases.size(),
                         cfg.geometry.log_sb_count
                         ));
    env.reg_read(NEXT_PAGE_NO, value);
    ppl_tb_report::info($sformatf("log reclaim: %0d pages written, %0d log superblocks erased",
                                  value, log_erases.size()));
    expect_not_fatal("after the log wrapped");
    check_replay_equals_map("after the log wrapped");
    env.read_back(0, 6144);
    env.scan_map();
  endtask
endclass

// WRITE and TRIM held at the log reserve, READ ahead of them not, and intake resuming
class ppl_test_log_hold extends ppl_test_log;
  function new(ppl_env env);
    super.new(env);
  endfunction

  function bit done(int id);
    return host.status_of.exists(id);
  endfunction

  task wait_hold(bit held, longint timeout, output bit seen);
    bit [31:0] value;
    longint start = env.sys.cycle;
    forever begin
      env.reg_read(STATUS, value);
      seen = ((value & STATUS_HOLD_LOG_MASK) != 0) == held;
      if (seen || env.sys.cycle - start > timeout) begin
        return;
      end
      env.cycles(64);
    end
  endtask

  task body();
    bit [31:0] free;
    bit [31:0] value;
    bit [31:0] next_page;
    bit seen;
    int read_ahead;
    int held_write;
    int read_behind;
    int held_trims[$];
    int trims = 0;

    env.bring_up();
    start_watch();
    for (int lpa = 0; lpa < 512; lpa++) begin
      write(lpa, lpa % 4);
    end
    env.drain(1_000_000);
    host.keep_status = 1;

    // the reserve raised above the free pages by firmware
    env.reg_write(IRQ_STATUS, 32'hffff_ffff);
    env.reg_read(LOG_FREE, free);
    env.reg_write(LOG_RESERVE, free);
    wait_hold(1, 1000, seen);
    ppl_tb_report::check(seen, $sformatf("HOLD_LOG not set with LOG_RESERVE at LOG_FREE %0d", free));
    env.reg_read(IRQ_STATUS, value);
    ppl_tb_report::check((value & IRQ_STATUS_INTAKE_HELD_MASK) != 0, $sformatf(
                         "IRQ_STATUS %h, INTAKE_HELD not set", value));
    host.read(10);
    read_ahead = host.last_id;
    write(600, 0);
    held_write = host.last_id;
    host.read(11);
    read_behind = host.last_id;
    env.cycles(8000);
    ppl_tb_report::check(done(read_ahead), "READ ahead of a held WRITE did not complete");
    ppl_tb_report::check(!done(held_write), "WRITE completed while HOLD_LOG was set");
    ppl_tb_report::check(!done(read_behind), "READ behind a held WRITE completed first");
    env.reg_write(LOG_RESERVE, cfg.log_reserve);
    host.wait_idle(100_000);
    ppl_tb_report::check(done(held_write) && host.status_of[held_write] == ST_OK,
                         "held WRITE did not complete with ST_OK after the reserve was lowered");
    wait_hold(0, 1000, seen);
    ppl_tb_report::check(seen, "HOLD_LOG still set after the reserve was lowered");

    // the reserve reached by log pages of single trims, and left again with no register change
    env.reg_read(LOG_FREE, free);
    env.reg_write(LOG_RESERVE, free - 24);
    env.reg_write(IRQ_STATUS, 32'hffff_ffff);
    seen = 0;
    while (!seen && trims < 200) begin
      longint start = env.sys.cycle;
      bit [31:0] page_now;
      env.reg_read(NEXT_PAGE_NO, next_page);
      host.trim(trims, 1);
      trims++;
      page_now = next_page;
      while (page_now == next_page && env.sys.cycle - start < 20_000) begin
        env.cycles(64);
        env.reg_read(NEXT_PAGE_NO, page_now);
      end
      env.reg_read(STATUS, value);
      seen = (value & STATUS_HOLD_LOG_MASK) != 0;
    end
    ppl_tb_report::check(seen, $sformatf("HOLD_LOG never set after %0d single trims", trims));
    env.reg_read(IRQ_STATUS, value);
    ppl_tb_report::check((value & IRQ_STATUS_INTAKE_HELD_MASK) != 0, $sformatf(
                         "IRQ_STATUS %h, INTAKE_HELD not set by the log reserve", value));
    for (int k = 0; k < 4; k++) begin
      host.trim(trims + k, 1);
      held_trims.push_back(host.last_id);
    end
    wait_hold(0, 150_000, seen);
    env.reg_read(LOG_FREE, free);
    ppl_tb_report::check(seen, $sformatf(
                         "intake still held at the log reserve %0d cycles later, LOG_FREE %0d",
                         150_000,
                         free
                         ));
    if (!seen) begin
      env.reg_write(LOG_RESERVE, cfg.log_reserve);
    end
    host.wait_idle(200_000);
    foreach (held_trims[i]) begin
      ppl_tb_report::check(done(held_trims[i]) && host.status_of[held_trims[i]] == ST_OK,
                           "a TRIM held at the log reserve did not complete with ST_OK");
    end
    ppl_tb_report::info($sformatf("log reserve reached after %0d single trims", trims));
    host.keep_status = 0;

    env.drain(1_000_000);
    settle_log();
    check_replay_equals_map("after the log reserve");
    env.read_back(0, 512);
    env.read_back(600, 1);
    env.scan_map();
  endtask
endclass

// snapshots of two hot segments while their LPAs are rewritten, committed and trimmed
class ppl_test_snapshot_collisions extends ppl_test_log;
  int snapshot_reads;
  int tags_seen;
  int reads_with_tags;

  function new(ppl_env env);
    super.new(env);
  endfunction

  // every burst the log writer reads from the map, with the tags DRAM holds in it at that edge
  task watch_snapshot_reads();
    longint unsigned map_bytes = 4 * longint'(cfg.geometry.lpas);
    forever begin
      @(posedge env.sys.clk);
      if (env.dram.vif.arvalid && env.dram.vif.arready && env.dram.vif.arid == DRAM_JRNL &&
          env.dram.vif.araddr >= cfg.map_base && env.dram.vif.araddr < cfg.map_base + map_bytes) begin
        int tags = 0;
        for (int e = 0; e < 8 * (int'(env.dram.vif.arlen) + 1); e++) begin
          int unsigned entry = env.dram.read32(env.dram.vif.araddr + 4 * longint'(e));
          if (entry[ENTRY_TAG_BIT] && entry != ENTRY_UNMAPPED) begin
            tags++;
          end
        end
        snapshot_reads++;
        tags_seen += tags;
        if (tags > 0) begin
          reads_with_tags++;
        end
      end
    end
  endtask

  task body();
    int segment = int'(cfg.geometry.segment_entries);
    bit [31:0] snapshots;
    cfg.snap_interval = 2;
    cfg.t_prog_tlc = 6000;
    cfg.idle_timeout = 4000;
    env.bring_up();
    start_watch();
    fork
      watch_snapshot_reads();
    join_none
    host.stop_traffic = 0;
    fork
      host.random_traffic(3000, 0, 2 * segment, 60, 20, 20, 50, 64);
    join_none
    for (int round = 0; round < 6 && host.in_flight + env.cmd.queued() > 0; round++) begin
      env.cycles(40_000);
      check_durable_log($sformatf("durable log, round %0d", round));
    end
    host.wait_idle(2_000_000);
    env.drain(1_000_000);
    settle_log();
    check_replay_equals_map("after the snapshot collisions");
    env.reg_read(CNT_SNAPSHOTS, snapshots);
    ppl_tb_report::check(reads_with_tags > 0, $sformatf(
                         "no snapshot read of the map found a tag in %0d reads", snapshot_reads));
    ppl_tb_report::info($sformatf(
                        "%0d snapshots, %0d map reads by the log writer, %0d with tags, %0d tags",
                        snapshots,
                        snapshot_reads,
                        reads_with_tags,
                        tags_seen
                        ));
    env.read_back(0, 2 * segment);
    env.scan_map();
  endtask
endclass
