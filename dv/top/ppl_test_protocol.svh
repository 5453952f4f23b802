// the counterexamples of the protocol models, driven through the ports
virtual class ppl_test_protocol extends ppl_test_log;
  int map_writes;
  int map_write_errors;
  int map_writes_shared_beat;
  int open_beats[longint unsigned];
  longint unsigned open_order[$];

  function new(ppl_env env);
    super.new(env);
  endfunction

  // map writes while mounted: the map's own ID, and one entry's strobe in a single beat
  function void check_map_write(longint unsigned addr, int id, int beats, bit [AXI_STRB_W-1:0] strb);
    longint unsigned map_bytes = 4 * longint'(cfg.geometry.lpas);
    bit one_entry = 0;
    if (!watching || addr < cfg.map_base || addr >= cfg.map_base + map_bytes) begin
      return;
    end
    for (int e = 0; e < 8; e++) begin
      if (strb == (32'hf << (4 * e))) begin
        one_entry = 1;
      end
    end
    map_writes++;
    if (id != DRAM_MAP || beats != 1 || !one_entry) begin
      map_write_errors++;
      ppl_tb_report::error($sformatf("map write at %h with ID %0d, %0d beats, strobes %h while mounted",
                                     addr, id, beats, strb));
    end
  endfunction

  // write data may come ahead of its address, so both are queued and paired in order
  task watch_map_writes();
    longint unsigned aw_addr[$];
    int aw_id[$];
    int aw_beats[$];
    bit [AXI_STRB_W-1:0] w_strb[$];
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) begin
        aw_addr.delete();
        aw_id.delete();
        aw_beats.delete();
        w_strb.delete();
        open_beats.delete();
        open_order.delete();
        continue;
      end
      if (env.dram.vif.awvalid && env.dram.vif.awready) begin
        longint unsigned beat_index = env.dram.vif.awaddr >> 5;
        aw_addr.push_back(env.dram.vif.awaddr);
        aw_id.push_back(int'(env.dram.vif.awid));
        aw_beats.push_back(int'(env.dram.vif.awlen) + 1);
        if (env.dram.vif.awid == DRAM_MAP) begin
          if (watching && open_beats.exists(beat_index) && open_beats[beat_index] > 0) begin
            map_writes_shared_beat++;
          end
          open_beats[beat_index] = open_beats.exists(beat_index) ? open_beats[beat_index] + 1 : 1;
          open_order.push_back(beat_index);
        end
      end
      if (env.dram.vif.wvalid && env.dram.vif.wready) begin
        w_strb.push_back(env.dram.vif.wstrb);
      end
      while (aw_addr.size() > 0 && w_strb.size() >= aw_beats[0]) begin
        for (int b = 0; b < aw_beats[0]; b++) begin
          check_map_write(aw_addr[0] + 32 * longint'(b), aw_id[0], aw_beats[0], w_strb.pop_front());
        end
        void'(aw_addr.pop_front());
        void'(aw_id.pop_front());
        void'(aw_beats.pop_front());
      end
      if (env.dram.vif.bvalid && env.dram.vif.bready && env.dram.vif.bid == DRAM_MAP &&
          open_order.size() > 0) begin
        longint unsigned beat_index = open_order.pop_front();
        open_beats[beat_index] = open_beats[beat_index] - 1;
      end
    end
  endtask

  task start_protocol_watch();
    start_watch();
    fork
      watch_map_writes();
    join_none
  endtask

  // the map and the log agree once everything is durable, and every LPA reads back
  task finish_checks(string when, int first, int count);
    host.wait_idle(2_000_000);
    env.drain(1_000_000);
    settle_log();
    check_replay_equals_map(when);
    env.read_back(first, count);
    env.scan_map();
    ppl_tb_report::check(map_writes > 0, "no map write seen while mounted");
    ppl_tb_report::info($sformatf("%0d map writes, %0d while another of the same beat was open",
                                  map_writes, map_writes_shared_beat));
  endtask
endclass

// rule 10: a WRITE right behind a TRIM of its LPA must not be overtaken by the trim
class ppl_test_trim_range_dropped_early extends ppl_test_protocol;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int base = 4000;
    env.cmd.gap = 0;
    cfg.trim_chunk = 16;
    env.bring_up();
    start_protocol_watch();
    for (int lpa = base; lpa < base + 1024; lpa++) begin
      write(lpa, lpa % 4);
    end
    host.wait_idle(400_000);

    // TRIM over L1, then WRITE L1 and READ L1 at once, with L1 at every place of the range
    for (int round = 0; round < 96; round++) begin
      int first = base + 8 * round;
      int count = ppl_tb_random::range(1, 80);
      int target_lpa = first + int'(ppl_tb_random::below(count));
      if (round % 3 == 1) begin
        write(target_lpa, 1);
      end
      host.trim(first, count);
      write(target_lpa, round % 4);
      host.read(target_lpa);
      if (round % 4 == 0) begin
        write(first + count - 1, 2);
      end
      if (round % 8 == 7) begin
        host.wait_idle(400_000);
      end
    end
    finish_checks("after trims overtaken by writes", base, 1024);
  endtask
endclass

// rule 11: installs on one beat from several streams, with the DRAM answering IDs in any order
class ppl_test_writes_from_different_ids extends ppl_test_protocol;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    env.cmd.gap = 0;
    env.dram.interleave = 1;
    env.bring_up();
    start_protocol_watch();
    fork
      host.random_traffic(600, 0, 4096, 30, 30, 0);
    join_none
    for (int round = 0; round < 150; round++) begin
      int beat_first = 8 * int'(ppl_tb_random::below(16));
      for (int k = 7; k >= 0; k--) begin
        write(beat_first + k, k % 4);
      end
      host.read(beat_first + int'(ppl_tb_random::below(8)));
    end
    finish_checks("after installs on shared beats", 0, 4096);
    ppl_tb_report::check(map_writes_shared_beat > 0,
                         "no map write met an open write of the same beat");
  endtask
endclass

// rule 12: entry writes of one beat land one over the other, each with its own strobe
class ppl_test_full_beat_writes extends ppl_test_protocol;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    env.cmd.gap = 0;
    env.dram.stall = 40;
    env.bring_up();
    start_protocol_watch();
    for (int round = 0; round < 200; round++) begin
      int beat_first = 8 * int'(ppl_tb_random::below(4));
      int order[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
      for (int k = 7; k > 0; k--) begin
        int pick = int'(ppl_tb_random::below(k + 1));
        int held = order[k];
        order[k] = order[pick];
        order[pick] = held;
      end
      foreach (order[k]) begin
        if (round % 5 == 4 && k % 2 == 1) begin
          host.trim(beat_first + order[k], 1);
        end else begin
          write(beat_first + order[k], order[k] % 4);
        end
      end
    end
    finish_checks("after entry writes of shared beats", 0, 32);
    ppl_tb_report::check(map_writes_shared_beat > 0,
                         "no map write met an open write of the same beat");
  endtask
endclass

// rule 13: snapshots of a segment whose entries are being written, with slow write responses
class ppl_test_retirement_before_write_response extends ppl_test_protocol;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int segment = int'(cfg.geometry.segment_entries);
    cfg.snap_interval = 1;
    env.cmd.gap = 0;
    env.bring_up();
    start_protocol_watch();
    cfg.dram_latency = 400;
    fork
      host.random_traffic(1500, segment, segment, 70, 10, 20, 60, 16);
    join_none
    for (int round = 0; round < 5 && host.in_flight + env.cmd.queued() > 0; round++) begin
      env.cycles(50_000);
      check_durable_log($sformatf("durable log, round %0d", round));
    end
    finish_checks("after snapshots against slow write responses", segment, segment);
  endtask
endclass

// message model tests: helpers for superblocks and held programs
virtual class ppl_test_messages extends ppl_test_protocol;
  function new(ppl_env env);
    super.new(env);
  endfunction

  function int erases(int blk);
    return erases_of.exists(blk) ? erases_of[blk] : 0;
  endfunction

  function int held_programs();
    int count = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      count += env.channels[c].held.size();
    end
    return count;
  endfunction

  function void release_programs();
    for (int c = 0; c < CHANNELS; c++) begin
      env.channels[c].release_held();
    end
  endfunction

  // superblock that every listed LPA was programmed to, or -1
  function int block_of(int first, int count);
    int blk = -1;
    for (int lpa = first; lpa < first + count; lpa++) begin
      if (!env.nand_array.requested_block.exists(lpa)) begin
        return -1;
      end
      if (blk < 0) begin
        blk = env.nand_array.requested_block[lpa];
      end else if (env.nand_array.requested_block[lpa] != blk) begin
        return -1;
      end
    end
    return blk;
  endfunction

  // LPAs written and made durable, to be trimmed one at a time while a program is held
  task premap(int first, int count);
    for (int lpa = first; lpa < first + count; lpa++) begin
      write(lpa, 2);
    end
    env.drain(1_000_000);
  endtask

  // die d is bad in every log superblock, so a program held there never holds up the log
  function void keep_log_off_die(int die);
    for (int sb = int'(cfg.geometry.log_sb_first); sb < int'(cfg.geometry.log_sb_first + cfg.geometry.log_sb_count); sb++) begin
      ppl_nand_block target = env.nand_array.block(die, sb);
      target.factory_bad = 1;
    end
  endfunction

  // trims make records while a program is held, so the durable sequence moves on; the superblock
  // must neither return to the free pool nor be erased in that time
  task hold_and_watch(int blk, int free_before, int cycles, int lpa_first, int lpa_count,
                      string what);
    bit [31:0] free;
    bit [31:0] durable_before;
    bit [31:0] durable_after;
    int rose = 0;
    int erased_before = erases(blk);
    longint start = env.sys.cycle;
    int n = 0;
    env.reg_read(DURABLE_SEQ_LO, durable_before);
    while (env.sys.cycle - start < cycles) begin
      if (n < lpa_count) begin
        host.trim(lpa_first + n, 1);
        n++;
      end
      env.cycles(1000);
      env.reg_read(FREE_SB, free);
      if (int'(free) > free_before) begin
        rose++;
      end
    end
    env.reg_read(DURABLE_SEQ_LO, durable_after);
    begin
      bit [31:0] next_page;
      bit [31:0] trims;
      bit [31:0] status;
      env.reg_read(NEXT_PAGE_NO, next_page);
      env.reg_read(CNT_TRIMS, trims);
      env.reg_read(STATUS, status);
      ppl_tb_report::info($sformatf(
                          "%s: %0d trims sent, CNT_TRIMS %0d, %0d commands in flight, NEXT_PAGE_NO %0d, DURABLE_SEQ %0d to %0d, STATUS %h",
                          what, n, trims, host.in_flight, next_page, durable_before, durable_after,
                          status));
    end
    ppl_tb_report::check(held_programs() > 0, $sformatf("%s: the held program was not held", what));
    ppl_tb_report::check(durable_after > durable_before, $sformatf(
                         "%s: DURABLE_SEQ stayed at %0d while the program was held", what,
                         durable_before));
    ppl_tb_report::check(rose == 0, $sformatf(
                         "%s: FREE_SB rose above %0d while superblock %0d still had a program outstanding",
                         what,
                         free_before,
                         blk
                         ));
    ppl_tb_report::check(erases(blk) == erased_before, $sformatf(
                         "%s: superblock %0d erased while it still had a program outstanding", what, blk
                         ));
  endtask
endclass

// rule 1: a GC relocation out of a superblock keeps it from being released until its remap retires
class ppl_test_relocation_reused_ppa extends ppl_test_messages;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int units = int'(cfg.geometry.tlc_pages) * cfg.dies * UNITS_PER_PAGE;
    int held_die = cfg.dies - 1;
    int victim;
    int kept[$];
    bit [31:0] free;
    bit [31:0] value;
    longint start;

    keep_log_off_die(held_die);
    cfg.idle_timeout = 0;
    cfg.snap_interval = 4;
    env.bring_up();
    start_protocol_watch();

    // victim A full on stream 0, then all but one LPA of each stripe rewritten elsewhere
    for (int lpa = 0; lpa < units; lpa++) begin
      write(lpa, 0);
    end
    env.drain(2_000_000);
    victim = block_of(0, units);
    ppl_tb_report::check(victim > 0, "the first superblock of stream 0 is not one superblock");
    for (int lpa = 0; lpa < units; lpa++) begin
      if (lpa % UNITS_PER_PAGE == 5) begin
        kept.push_back(lpa);
      end else begin
        write(lpa, 1);
      end
    end
    env.drain(2_000_000);
    premap(6000, 256);

    // GC of A, with its relocation program on the last die held, as a remap waiting in the GC queue
    env.nand_array.hold_die = held_die;
    env.nand_array.hold_block = -1;
    env.nand_array.hold_from_gc = 1;
    env.reg_read(FREE_SB, free);
    ppl_tb_report::info($sformatf("victim %0d filled, GC started", victim));
    env.reg_write(GC_WATERMARK, free + 1);
    start = env.sys.cycle;
    while (held_programs() == 0 && env.sys.cycle - start < 600_000) begin
      env.cycles(100);
    end
    ppl_tb_report::check(held_programs() > 0, $sformatf(
                         "no GC program out of superblock %0d on die %0d", victim, held_die));
    env.cycles(40_000);
    env.reg_write(GC_WATERMARK, 0);

    // every LPA still in A trimmed, so A's valid count falls to zero
    foreach (kept[i]) begin
      host.trim(kept[i], 1);
    end
    host.wait_idle(200_000);
    env.reg_read(FREE_SB, free);
    hold_and_watch(victim, int'(free), 120_000, 6000, 256, "relocation held");

    // the remap misses, then A empties and is freed
    ppl_tb_report::info("relocation released");
    release_programs();
    env.nand_array.hold_die = -1;
    env.reg_write(IDLE_TIMEOUT, 1500);
    host.wait_idle(400_000);
    env.drain(1_000_000);
    start = env.sys.cycle;
    do begin
      env.cycles(1000);
      env.reg_read(FREE_SB, value);
    end while (value <= free && env.sys.cycle - start < 200_000);
    ppl_tb_report::check(value > free, $sformatf(
                         "superblock %0d not freed after its relocation ended, FREE_SB %0d", victim,
                         value));
    foreach (kept[i]) begin
      write(kept[i], 3);
    end
    finish_checks("after the held relocation", 0, units);
  endtask
endclass

// rule 3: a superblock that closes empty with its last stripe still programming is not released
class ppl_test_last_stripe_empty_superblock extends ppl_test_messages;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int units = int'(cfg.geometry.tlc_pages) * cfg.dies * UNITS_PER_PAGE;
    int last = units - UNITS_PER_PAGE;
    int held_die = cfg.dies - 1;
    int target;
    bit [31:0] free;
    longint start;

    keep_log_off_die(held_die);
    cfg.idle_timeout = 0;
    cfg.snap_interval = 4;
    env.bring_up();
    start_protocol_watch();

    // A takes every stripe but its last on stream 0, and all of them are rewritten on stream 1
    for (int lpa = 0; lpa < last; lpa++) begin
      write(lpa, 0);
    end
    env.drain(2_000_000);
    target = block_of(0, last);
    ppl_tb_report::check(target > 0, "the first stripes of stream 0 are not in one superblock");
    for (int lpa = 0; lpa < last; lpa++) begin
      write(lpa, 1);
    end
    env.drain(2_000_000);
    premap(6000, 256);
    env.reg_read(FREE_SB, free);

    // L1 into S1, then L1 into S0, which supersedes S1; the last stripe of A, on the last die, is held
    env.nand_array.hold_die = held_die;
    env.nand_array.hold_block = target;
    env.nand_array.hold_from_gc = 0;
    write(last + 8, 0);
    for (int lpa = last; lpa < units; lpa++) begin
      write(lpa, 0);
    end
    start = env.sys.cycle;
    while (held_programs() == 0 && env.sys.cycle - start < 100_000) begin
      env.cycles(100);
    end
    ppl_tb_report::check(held_programs() > 0, "the last stripe of A was never programmed");
    hold_and_watch(target, int'(free), 120_000, 6000, 256, "last stripe held");

    ppl_tb_report::info("last stripe released");
    release_programs();
    env.nand_array.hold_die = -1;
    env.reg_write(IDLE_TIMEOUT, 1500);
    finish_checks("after the held last stripe", 0, units);
  endtask
endclass

// a shutdown's summary supplies counts to the next mount only; after traffic and a reset
// without a dump, counts must come from the scan, so no superblock holding data is freed
class ppl_test_summary_earlier_dump_reset extends ppl_test_messages;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task shutdown();
    bit [31:0] value;
    ppl_model_power_fail(env.sys.cycle);
    env.reg_write(CTRL, CTRL_SHUTDOWN_MASK);
    env.wait_status(STATUS_DUMP_DONE_MASK, 400_000, value);
    env.reg_read(DUMP_STATUS, value);
    ppl_tb_report::check(value[2:0] == 3'd6 && value[4], $sformatf(
                         "DUMP_STATUS %h after the shutdown, expected done with the summary written",
                         value));
  endtask

  // the open page, whose number a mount may take again, holds NEXT_PAGE_NO - 1
  task remount(bit clean, bit summary_counts, string when, output bit [31:0] old_end);
    bit [31:0] value;
    env.reg_read(NEXT_PAGE_NO, old_end);
    old_end = old_end - 1;
    watching = 0;
    env.reset_dut(8, clean);
    env.configure();
    env.mount();
    env.reg_read(RCV_STATUS, value);
    ppl_tb_report::check(value[12] == summary_counts, $sformatf(
                         "%s: RCV_STATUS %h, valid counts %s expected from a summary", when, value,
                         summary_counts ? "were" : "were not"));
    check_replay_equals_map(when);
    watching = 1;
  endtask

  // the summary the mount writes shows no superblock that holds mapped units as free
  task check_states(int unsigned after_page, string when);
    int wrong = 0;
    int first_wrong = -1;
    settle_log();
    check_replay_equals_map(when);
    if (ppl_log_summary_seen() == 0 || ppl_log_summary_page_no() < after_page) begin
      show_log_pages();
    end
    ppl_tb_report::check(ppl_log_summary_seen() != 0 && ppl_log_summary_page_no() >= after_page,
                         $sformatf("%s: no summary page from page %0d on", when, after_page));
    for (int sb = 1; sb < int'(cfg.geometry.superblocks); sb++) begin
      int state = ppl_log_summary_state(sb);
      if (!is_log_sb(sb) && ppl_log_valid_count(sb) > 0 && state != 3 && state != 4 && state != 6) begin
        wrong++;
        if (first_wrong < 0) begin
          first_wrong = sb;
        end
      end
    end
    ppl_tb_report::check(wrong == 0, $sformatf(
                         "%s: %0d superblocks with mapped units in a state other than open, closed or reserved, first %0d in state %0d with %0d units mapped",
                         when,
                         wrong,
                         first_wrong,
                         ppl_log_summary_state(first_wrong),
                         ppl_log_valid_count(first_wrong)
                         ));
  endtask

  task body();
    int units = int'(cfg.geometry.tlc_pages) * cfg.dies * UNITS_PER_PAGE;
    bit [31:0] old_end;
    int filled;

    cfg.snap_interval = 4;
    env.bring_up();
    start_protocol_watch();

    // WRITE L1, a dump with its summary, and a mount whose counts come from that summary
    for (int lpa = 0; lpa < 64; lpa++) begin
      write(lpa, 0);
    end
    host.wait_idle(200_000);
    shutdown();
    remount(1, 1, "mount after the shutdown", old_end);
    check_states(old_end, "summary of the first mount");
    env.read_back(0, 64);

    // WRITE L0 into a superblock A, durable and read back, then a reset without a dump
    for (int lpa = 1000; lpa < 1000 + units / 4; lpa++) begin
      write(lpa, 1);
    end
    env.drain(2_000_000);
    filled = block_of(1000, units / 4);
    settle_log();
    env.read_back(1000, units / 4);
    remount(0, 0, "mount after the reset without a dump", old_end);
    check_states(old_end, "summary of the second mount");
    for (int k = 0; k < 96; k++) begin
      write((k * 131) % int'(cfg.geometry.lpas), 2);
    end
    ppl_tb_report::info($sformatf("superblock A %0d", filled));
    env.read_back(1000, units / 4);
    env.read_back(0, 64);
    finish_checks("after the second mount", 0, 64);
  endtask
endclass

// pages beyond a torn page, discarded by one mount, must not be replayed by the next one
class ppl_test_discarded_page_later_mount extends ppl_test_messages;
  function new(ppl_env env);
    super.new(env);
  endfunction

  // a stop without a dump tears the held page, the way a program in flight can tear
  function void tear_held();
    for (int c = 0; c < CHANNELS; c++) begin
      foreach (env.channels[c].held[i]) begin
        ppl_flash_op op = env.channels[c].held[i];
        int die = int'(op.hdr.die);
        env.nand_array.cut(die, int'(op.hdr.block), int'(op.hdr.page), int'(op.hdr.op));
        if (env.channels[c].busy.exists(die) && env.channels[c].busy[die] == op) begin
          env.channels[c].busy.delete(die);
        end
        env.nand_array.op_ids.delete(int'(op.hdr.op_id));
      end
      env.channels[c].held.delete();
    end
  endfunction

  // readable log pages of one mount number from a page number on
  function int pages_of_mount(int unsigned mount, longint from_page);
    int count = 0;
    for (int sb = int'(cfg.geometry.log_sb_first); sb < int'(cfg.geometry.log_sb_first + cfg.geometry.log_sb_count); sb++) begin
      for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
        for (int die = 0; die < cfg.dies; die++) begin
          ppl_nand_page held = env.nand_array.readable_page(die, sb, page);
          if (held != null && held.unit_list[UNITS_PER_PAGE-1] != null) begin
            bit [AXI_DATA_W-1:0] trailer = env.nand_array.unit_beat(
                held.unit_list[UNITS_PER_PAGE-1], 126
            );
            if (trailer[31:0] == 32'h474c_5050 && trailer[95:64] == mount &&
                longint'(trailer[127:96]) >= from_page) begin
              count++;
            end
          end
        end
      end
    end
    return count;
  endfunction

  task remount(string when);
    watching = 0;
    env.reset_dut(8, 0);
    env.configure();
    env.mount();
    check_replay_equals_map(when);
    watching = 1;
  endtask

  task body();
    bit [31:0] next_page;
    longint torn_page;
    longint start;
    int stale;
    int beyond;

    cfg.snap_interval = 2;
    env.bring_up();
    start_protocol_watch();
    for (int lpa = 0; lpa < 256; lpa++) begin
      write(lpa, 0);
    end
    env.drain(1_000_000);
    settle_log();

    // the next page is held while the writer goes on past it
    env.reg_read(NEXT_PAGE_NO, next_page);
    torn_page = longint'(next_page) - 1;
    env.nand_array.hold_log_page = torn_page;
    for (int lpa = 0; lpa < 256; lpa++) begin
      write(lpa, 1);
    end
    host.wait_idle(400_000);
    start = env.sys.cycle;
    do begin
      env.cycles(500);
      stale = pages_of_mount(1, torn_page + 1);
    end while ((held_programs() == 0 || stale < 6) && env.sys.cycle - start < 200_000);
    ppl_tb_report::check(held_programs() > 0, $sformatf("log page %0d was never programmed",
                                                        torn_page));
    ppl_tb_report::info($sformatf("page %0d held, %0d later pages of mount 1 in flash", torn_page,
                                  stale));

    // a reset tears the held page; the mount ends the log before it
    tear_held();
    env.nand_array.hold_log_page = -1;
    remount("mount after the torn page");
    env.read_back(0, 256);

    // a few writes made durable, so the new log ends before the discarded pages' numbers
    for (int lpa = 0; lpa < 32; lpa++) begin
      write(lpa, 2);
    end
    env.drain(1_000_000);
    settle_log();
    env.reg_read(NEXT_PAGE_NO, next_page);
    stale = pages_of_mount(1, torn_page + 1);
    beyond = pages_of_mount(1, longint'(next_page) - 1);
    ppl_tb_report::info($sformatf(
                        "%0d discarded pages of mount 1 left from page %0d on, %0d of them past the new log end %0d",
                        stale, torn_page + 1, beyond, next_page - 2));
    ppl_tb_report::check(stale > 0, "no discarded page is left beside the new pages, nothing tested");
    env.read_back(0, 256);

    // a second reset without a dump; every LPA must come back as read before it
    remount("mount after the second reset");
    finish_checks("after the second mount", 0, 256);
  endtask
endclass

// GC relocations add a remap record each; at the log reserve they must stop like host writes, so
// that the log never fills and the hold clears once the replay start moves on
class ppl_test_log_space_gc_relocations extends ppl_test_messages;
  localparam logic [31:0] STATUS_GC_ACTIVE = 32'h0000_1000;
  // log pages that the pass must take before it reaches the reserve
  localparam int RESERVE_BELOW_FREE = 8;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int units = int'(cfg.geometry.tlc_pages) * cfg.dies * UNITS_PER_PAGE;
    bit [31:0] free;
    bit [31:0] status;
    bit [31:0] relocations;
    int lowest;
    int reserve;
    int holds = 0;
    bit was_held = 0;
    longint start;

    cfg.snap_interval = 4;
    env.bring_up();
    start_protocol_watch();
    for (int lpa = 0; lpa < units; lpa++) begin
      write(lpa, 0);
    end
    for (int lpa = 0; lpa < units; lpa += 4) begin
      write(lpa, 1);
    end
    env.drain(2_000_000);

    // GC of the first superblock with every snapshot making a page, and the reserve in reach. A
    // pass takes fewer log pages the faster it relocates, so the reserve is set from the free
    // pages when it starts.
    env.reg_read(LOG_FREE, free);
    lowest = int'(free);
    reserve = int'(free) - RESERVE_BELOW_FREE;
    env.reg_write(LOG_RESERVE, reserve);
    env.reg_read(FREE_SB, free);
    env.reg_write(GC_WATERMARK, free + 1);
    start = env.sys.cycle;
    do begin
      env.cycles(200);
      env.reg_read(CNT_GC_RELOCATIONS, relocations);
    end while (relocations == 0 && env.sys.cycle - start < 400_000);
    env.reg_write(GC_WATERMARK, 0);
    do begin
      env.cycles(250);
      env.reg_read(LOG_FREE, free);
      env.reg_read(STATUS, status);
      if (int'(free) < lowest) begin
        lowest = int'(free);
      end
      if ((status & STATUS_HOLD_LOG_MASK) != 0 && !was_held) begin
        holds++;
      end
      was_held = (status & STATUS_HOLD_LOG_MASK) != 0;
    end while (((status & (STATUS_GC_ACTIVE | STATUS_HOLD_LOG_MASK)) != 0 || holds == 0) &&
               env.sys.cycle - start < 1_000_000);
    env.reg_read(CNT_GC_RELOCATIONS, relocations);
    ppl_tb_report::info($sformatf(
                        "LOG_RESERVE %0d, lowest LOG_FREE %0d, %0d holds, %0d relocations, STATUS %h at the end",
                        reserve, lowest, holds, relocations, status));
    ppl_tb_report::check(relocations > 0 && holds > 0, $sformatf(
                         "%0d relocations, %0d holds at the log reserve: nothing was tested",
                         relocations, holds));
    ppl_tb_report::check(lowest > 0, "the log filled up");
    ppl_tb_report::check((status & (STATUS_HOLD_LOG_MASK | STATUS_GC_ACTIVE)) == 0, $sformatf(
                         "STATUS %h %0d cycles after GC started: still held at the log reserve or in GC",
                         status, env.sys.cycle - start));
    env.reg_write(LOG_RESERVE, cfg.log_reserve);
    finish_checks("after GC at the log reserve", 0, units);
  endtask
endclass

// stops without a dump that tear a log page each time, one after the other; a mount that finds
// the free log pages at the reserve must move the replay start before it sets MOUNTED
class ppl_test_log_space_stops extends ppl_test_discarded_page_later_mount;
  localparam int STOPS = 4;

  function new(ppl_env env);
    super.new(env);
  endfunction

  function longint newest_anchor_number();
    ppl_anchor_copy copies[$];
    ppl_anchor_copy best;
    read_anchors(copies);
    best = newest(copies);
    return best == null ? -1 : best.number;
  endfunction

  task body();
    bit [31:0] next_page;
    bit [31:0] free;
    bit [31:0] status;
    bit [31:0] free_before;
    int round_mounts = 0;
    longint start;
    longint anchor_before;
    longint anchor_after;
    string text = "";

    cfg.snap_interval = 2;
    env.bring_up();
    start_protocol_watch();

    // a reserve that the stops reach after one or two of them; every mount writes it again
    env.reg_read(LOG_FREE, free);
    cfg.log_reserve = int'(free) - 25;
    env.reg_write(LOG_RESERVE, cfg.log_reserve);
    for (int stop = 0; stop < STOPS; stop++) begin
      // a few records, the first page of them held and torn by the reset
      env.reg_read(NEXT_PAGE_NO, next_page);
      env.nand_array.hold_log_page = longint'(next_page) - 1;
      for (int lpa = 0; lpa < 8; lpa++) begin
        write(16 * stop + lpa, stop % 4);
      end
      host.wait_idle(200_000);
      start = env.sys.cycle;
      while (held_programs() == 0 && env.sys.cycle - start < 50_000) begin
        env.cycles(100);
      end
      env.cycles(2000);
      tear_held();
      env.nand_array.hold_log_page = -1;

      // a mount that completes a round writes an anchor before MOUNTED
      watching = 0;
      env.reg_read(LOG_FREE, free_before);
      anchor_before = newest_anchor_number();
      env.reset_dut(8, 0);
      env.configure();
      env.mount();
      env.reg_read(STATUS, status);
      env.reg_read(LOG_FREE, free);
      anchor_after = newest_anchor_number();
      round_mounts += anchor_after > anchor_before;
      text = {text, $sformatf(" %0d to %0d (anchor %0d to %0d)", free_before, free, anchor_before,
                              anchor_after)};
      ppl_tb_report::check(int'(free) > cfg.log_reserve && (status & STATUS_HOLD_LOG_MASK) == 0,
                           $sformatf(
                           "mount after stop %0d set MOUNTED with LOG_FREE %0d at or below LOG_RESERVE %0d, STATUS %h",
                           stop + 1, free, cfg.log_reserve, status));

      // the round that the mount completed may still be writing its last pages
      settle_log();
      check_replay_equals_map($sformatf("mount after stop %0d", stop + 1));
      watching = 1;
    end
    ppl_tb_report::info($sformatf("LOG_RESERVE %0d, LOG_FREE before each stop to LOG_FREE at MOUNTED:%s",
                                  cfg.log_reserve, text));
    ppl_tb_report::check(round_mounts > 0, $sformatf(
                         "no mount of the %0d moved the replay start, so the stops never brought the log to its reserve",
                         STOPS));

    // traffic is taken after the last stop
    host.random_traffic(300, 0, 512, 60, 30, 10);
    host.wait_idle(400_000);
    finish_checks("after the stops", 0, 512);
  endtask
endclass

// pages discarded behind a torn page, then a mount whose own pages end the log just below one of
// their numbers; the next mount must reject that page by its older mount number
class ppl_test_discarded_pages_remount extends ppl_test_discarded_page_later_mount;
  function new(ppl_env env);
    super.new(env);
  endfunction

  // readable log pages of one mount number with exactly this page number
  function int pages_numbered(int unsigned mount, longint page_no);
    return pages_of_mount(mount, page_no) - pages_of_mount(mount, page_no + 1);
  endfunction

  task body();
    bit [31:0] next_page;
    longint torn_page;
    longint last_page;
    longint start;
    int stale;
    int following;

    cfg.snap_interval = 2;
    env.bring_up();
    start_protocol_watch();
    for (int lpa = 0; lpa < 256; lpa++) begin
      write(lpa, 0);
    end
    env.drain(1_000_000);
    settle_log();

    // as many pages as the writer may number past the held one
    env.reg_read(NEXT_PAGE_NO, next_page);
    torn_page = longint'(next_page) - 1;
    env.nand_array.hold_log_page = torn_page;
    for (int lpa = 0; lpa < 256; lpa++) begin
      write(lpa, 1);
    end
    host.wait_idle(400_000);
    start = env.sys.cycle;
    do begin
      env.cycles(500);
      stale = pages_of_mount(1, torn_page + 1);
    end while ((held_programs() == 0 || stale < 12) && env.sys.cycle - start < 200_000);
    ppl_tb_report::check(held_programs() > 0, $sformatf("log page %0d was never programmed",
                                                        torn_page));
    tear_held();
    env.nand_array.hold_log_page = -1;

    // the first mount ends the log before the torn page and writes its own pages from there; with
    // snapshots rare again they stay fewer than the discarded pages
    cfg.snap_interval = 1024;
    watching = 0;
    env.reset_dut(8, 0);
    env.configure();
    env.mount();
    settle_log();
    check_replay_equals_map("mount after the torn page");
    last_page = ppl_log_last_page_no();
    following = pages_numbered(1, last_page + 1);
    ppl_tb_report::info($sformatf(
                        "page %0d torn with %0d later pages of mount 1; the new log ends at page %0d, and %0d page(s) of mount 1 carry number %0d",
                        torn_page, stale, last_page, following, last_page + 1));
    // a case that does not arise fails the test with its own message, and the data checks below
    // still run
    if (following == 0) begin
      show_log_pages();
    end
    ppl_tb_report::check(following > 0, $sformatf(
                         "case not reached: no discarded page carries the number after the new log end %0d",
                         last_page));
    env.read_back(0, 256);
    watching = 1;

    // a reset with the log quiet; the discarded page must end the next log, not extend it
    watching = 0;
    env.reset_dut(8, 0);
    env.configure();
    env.mount();
    settle_log();
    check_replay_equals_map("mount after the second reset");
    ppl_tb_report::check(ppl_log_rejected() > 0, "the testbench's replay rejected no page of mount 1");
    watching = 1;
    finish_checks("after the second mount", 0, 256);
  endtask
endclass
