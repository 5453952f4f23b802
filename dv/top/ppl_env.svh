class ppl_env;
  ppl_tb_config cfg;
  virtual ppl_sys_if sys;
  virtual ppl_power_if power;
  ppl_dram_model dram;
  ppl_nand_array nand_array;
  ppl_flash_channel channels[CHANNELS];
  ppl_cap_model cap;
  ppl_apb_driver apb;
  ppl_cmd_driver cmd;
  ppl_cpl_monitor cpl;
  ppl_host host;
  bit apb_busy;
  int apb_next_ticket;
  int apb_serving;
  bit finished;
  int fatal_seen;
  bit flash_powered = 1;
  bit dump_done;
  bit dump_expected;
  longint pf_cycle;
  longint unsigned granted;
  longint unsigned debt_at_cut;
  bit [31:0] dump_status;
  bit [31:0] dump_units;
  int writes_at_cut;
  int trims_at_cut;
  ppl_test test;
  bit [11:0] report_regs[] = '{
      STATUS, DUMP_STATUS, MAP_INFLIGHT, GC_STATUS, FREE_SB, LOG_FREE, NEXT_PAGE_NO,
      DURABLE_SEQ_LO, DEBT_LO, ESTIMATE_LO, CNT_WRITES, CNT_RELEASES, CNT_STRIPES, CNT_LOG_PAGES
  };

  function new(ppl_tb_config cfg, virtual ppl_sys_if sys, virtual ppl_cmd_if cmd_vif,
               virtual ppl_cpl_if cpl_vif, virtual ppl_axi_if axi_vif,
               virtual ppl_flash_if flash_vif[CHANNELS], virtual ppl_apb_if apb_vif,
               virtual ppl_power_if power_vif);
    this.cfg = cfg;
    this.sys = sys;
    this.power = power_vif;
    dram = new(axi_vif, sys, cfg);
    nand_array = new(cfg, dram);
    cap = new(power_vif, sys, cfg);
    for (int c = 0; c < CHANNELS; c++) begin
      channels[c] = new(c, flash_vif[c], sys, cfg, nand_array, dram, cap);
    end
    apb = new(apb_vif, cfg.apb_idle_max);
    cmd = new(cmd_vif, sys, cfg.cmd_gap);
    cpl = new(cpl_vif, sys, cfg, dram);
    host = new(cfg, dram, cmd, sys);
    cmd.host = host;
    cpl.host = host;
    model_init();
    if (cfg.nand_load != "") begin
      nand_array.load(cfg.nand_load);
    end
  endfunction

  function void model_init();
    if (ppl_model_init(
            int'(cfg.geometry.lpas),
            int'(cfg.geometry.slots),
            int'(cfg.geometry.host_streams),
            int'(cfg.geometry.superblocks),
            cfg.dies,
            int'(cfg.geometry.tlc_pages),
            int'(cfg.geometry.slc_pages),
            int'(cfg.geometry.segment_entries)
        ) != 0) begin
      ppl_tb_report::error("reference model did not initialize");
    end
    ppl_model_set_window(cfg.pf_filter + 3 + 16);
    if (cfg.model_load != "" && ppl_model_load(cfg.model_load) != 0) begin
      ppl_tb_report::model_error(ppl_model_message());
    end
  endfunction

  // threads

  task start();
    apb.drive_idle();
    power.power_fail <= 0;
    fork
      dram.run();
      cap.run();
      cmd.run();
      cpl.run();
      watch();
    join_none
    for (int c = 0; c < CHANNELS; c++) begin
      automatic int channel = c;
      fork
        channels[channel].run();
      join_none
    end
  endtask

  // cycle stamp for messages, watchdog, and the fatal state after a DRAM error response
  task watch();
    forever begin
      @(posedge sys.clk);
      ppl_tb_report::cycle = sys.cycle;
      if (dram.error_cycles.size() > fatal_seen) begin
        ppl_model_fatal(dram.error_cycles[fatal_seen]);
        fatal_seen = dram.error_cycles.size();
      end
      if (cfg.cut_cycle > 0 && sys.cycle == cfg.cut_cycle) begin
        cut_power();
      end
      if (cap.supply_lost && flash_powered && cap.below_vmin()) begin
        if (dump_expected && !dump_done) begin
          ppl_tb_report::error($sformatf(
                               "the capacitor reached Vmin before the dump ended, %g J used of %g J",
                               cap.used_since_cut,
                               cap.energy_at_cut
                               ));
          report_ports();
        end
        power_down();
      end
      if (sys.cycle >= cfg.watchdog_cycles && !finished) begin
        ppl_tb_report::error($sformatf(
                             "watchdog: test still running after %0d cycles", cfg.watchdog_cycles));
        report_ports();
        finish();
      end
    end
  endtask

  // power cut, after which the dump runs on the capacitor
  function void cut_power();
    writes_at_cut = host.acked_writes;
    trims_at_cut = host.acked_trims;
    cap.cut_supply();
    power.power_fail <= 1;
    ppl_model_power_fail(sys.cycle);
    ppl_tb_report::info($sformatf("power cut at cycle %0d", sys.cycle));
    fork
      watch_dump(0);
    join_none
  endfunction

  // a planned stop: the dump runs on the supply, which is switched off when it has ended
  task shutdown();
    writes_at_cut = host.acked_writes;
    trims_at_cut = host.acked_trims;
    reg_write(CTRL, CTRL_SHUTDOWN_MASK);
    ppl_model_power_fail(sys.cycle);
    ppl_tb_report::info($sformatf("shutdown requested at cycle %0d", sys.cycle));
    fork
      watch_dump(1);
    join_none
  endtask

  // what the ports and registers show, for a run that stopped making progress
  task report_ports();
    bit [31:0] value;
    int flash_ops = 0;
    string queued = "";
    foreach (nand_array.die_outstanding[die]) begin
      if (nand_array.die_outstanding[die] > 0) begin
        queued = {queued, $sformatf(" die %0d:%0d", die, nand_array.die_outstanding[die])};
        flash_ops += nand_array.die_outstanding[die];
      end
    end
    ppl_tb_report::info($sformatf("flash operations outstanding: %0d%s", flash_ops, queued));
    ppl_tb_report::info($sformatf("DRAM: %0d bursts waiting, last completion beat at cycle %0d",
                                  dram.waiting(), cpl.last_beat_cycle));
    ppl_tb_report::info($sformatf(
                        "host: %0d commands in flight, %0d outstanding in the model, %0d slots held, %0d queued at the port",
                        host.in_flight,
                        ppl_model_outstanding(),
                        ppl_model_block_slots(),
                        cmd.queued()
                        ));
    for (int id = 0, shown = 0; id < 65536 && shown < 8; id++) begin
      if (ppl_model_cmd_busy(id)) begin
        ppl_tb_report::info($sformatf("command %0d outstanding: opcode %0d, LPA %0d, operand %0d",
                                      id, ppl_model_cmd_opcode(id), ppl_model_cmd_lpa(id),
                                      ppl_model_cmd_operand(id)));
        shown++;
      end
    end
    foreach (report_regs[i]) begin
      reg_read(report_regs[i], value);
      ppl_tb_report::info($sformatf("register %03h reads %h", report_regs[i], value));
    end
  endtask

  // a shutdown runs on the supply, so a dump that does not end is caught by time instead of by Vmin
  localparam longint PLANNED_DUMP_LIMIT = 400_000;

  // the flash and DRAM lose power when the dump ends or at Vmin, whichever comes first
  task watch_dump(bit planned);
    bit [31:0] status;
    bit [31:0] started = planned ? STATUS_DUMP_ACTIVE_MASK | STATUS_DUMP_DONE_MASK :
        STATUS_PF_LATCHED_MASK;
    do begin
      cycles(1);
      reg_read(STATUS, status);
    end while (flash_powered && (status & started) == 0);
    if (!flash_powered) begin
      return;
    end
    pf_cycle = sys.cycle;
    reg_read64(ESTIMATE_LO, granted);
    reg_read64(DEBT_LO, debt_at_cut);
    dump_expected = (status & STATUS_MOUNTED_MASK) != 0;

    // unmounted, the latch stops a format or mount and no dump runs
    if (!dump_expected) begin
      while (flash_powered && (status & (STATUS_FORMATTING_MASK | STATUS_MOUNTING_MASK)) != 0) begin
        cycles(8);
        reg_read(STATUS, status);
      end
      if (flash_powered) begin
        ppl_tb_report::info($sformatf("power-fail while unmounted, STATUS %h", status));
        power_down();
      end
      return;
    end

    while (flash_powered && !dump_done) begin
      bit [31:0] phase;
      if (planned && sys.cycle - pf_cycle > PLANNED_DUMP_LIMIT) begin
        ppl_tb_report::error($sformatf("shutdown dump still running after %0d cycles",
                                       PLANNED_DUMP_LIMIT));
        report_ports();
        power_down();
        return;
      end
      reg_read(STATUS, status);
      dump_done = (status & STATUS_DUMP_DONE_MASK) != 0;
      reg_read(DUMP_STATUS, phase);
      if (phase != dump_status) begin
        ppl_tb_report::info($sformatf("DUMP_STATUS %h, %g J used", phase, cap.used_since_cut));
        dump_status = phase;
      end
      if (!dump_done) begin
        cycles(8);
      end
    end
    if (!flash_powered) begin
      return;
    end
    reg_read(DUMP_STATUS, dump_status);
    reg_read(DUMP_UNITS, dump_units);
    ppl_tb_report::info($sformatf(
                        "dump ended after %0d cycles, DUMP_STATUS %h, %0d units, %g J of %g J granted (estimate at the latch), debt %g J",
                        sys.cycle - pf_cycle,
                        dump_status,
                        dump_units,
                        cap.used_since_cut,
                        real'(granted) / 1099511627776.0,
                        real'(debt_at_cut) / 1099511627776.0
                        ));
    ppl_tb_report::check(dump_status[2:0] == 3'd6, $sformatf(
                         "DUMP_STATUS %h at the end of a dump, phase not done", dump_status));
    if (test != null) begin
      test.dump_ended();
    end
    if (flash_powered) begin
      power_down();
    end
  endtask

  // every acknowledged write must be durable, so the next run expects each LPA's last one
  function void power_down();
    lose_power();
    if (test != null) begin
      test.power_lost();
    end
    ppl_model_dut_reset(sys.cycle, 1);
    finish();
  endfunction

  // at Vmin the flash tears what is in progress and DRAM forgets everything
  function void lose_power();
    flash_powered = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      channels[c].power_off();
    end
    dram.discard();
    ppl_tb_report::info($sformatf(
                        "flash and DRAM lost power, %g J used since the cut of %g J",
                        cap.used_since_cut,
                        cap.energy_at_cut
                        ));
  endfunction

  task cycles(int count);
    repeat (count) @(posedge sys.clk);
  endtask

  // reset asserted between edges and released at an edge

  task reset_dut(int length = 8, bit clean = 0);
    @(negedge sys.clk);
    sys.rst_n = 0;
    ppl_model_dut_reset(sys.cycle, clean);
    cycles(length);
    host.reset_dropped();
    fatal_seen = dram.error_cycles.size();
    @(posedge sys.clk);
    sys.rst_n <= 1;
  endtask

  // registers

  // register accesses from several threads take turns in the order they asked
  task apb_take();
    int ticket = apb_next_ticket++;
    while (apb_busy || ticket != apb_serving) @(posedge sys.clk);
    apb_busy = 1;
  endtask

  function void apb_give();
    apb_busy = 0;
    apb_serving++;
  endfunction

  task reg_write(bit [11:0] addr, bit [31:0] data);
    apb_take();
    apb.write(addr, data);
    apb_give();
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    apb_take();
    apb.read(addr, data);
    apb_give();
  endtask

  task reg_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                  output bit [31:0] rdata, output bit slverr);
    apb_take();
    apb.transfer(write, addr, wdata, strb, rdata, slverr);
    apb_give();
  endtask

  task write_base(bit [11:0] low, longint unsigned address);
    reg_write(low, 32'(address) & 32'hffff_f000);
    reg_write(low + 12'h4, 32'((address >> 32) & 64'hff));
  endtask

  task reg_read64(bit [11:0] low, output longint unsigned value);
    bit [31:0] lo;
    bit [31:0] hi;
    reg_read(low, lo);
    reg_read(low + 12'h4, hi);
    value = {hi, lo};
  endtask

  task check_identity();
    bit [31:0] value;
    ppl_cfg_t g = cfg.geometry;
    ppl_tb_report::check(check_against_header() == 0,
                         "register offsets differ from the software header");
    reg_read(ID, value);
    ppl_tb_report::check(value == ID_VALUE, $sformatf("ID reads %h", value));
    reg_read(VERSION, value);
    ppl_tb_report::check(value == VERSION_VALUE, $sformatf("VERSION reads %h", value));
    reg_read(GEO_DIES, value);
    ppl_tb_report::check(
        value == {8'(g.rewrite_limit), 8'(g.host_streams), 8'(g.dies_per_channel), 8'(g.channels)},
        $sformatf("GEO_DIES reads %h", value));
    reg_read(GEO_PAGES, value);
    ppl_tb_report::check(value == {16'(g.slc_pages), 16'(g.tlc_pages)}, $sformatf(
                         "GEO_PAGES reads %h", value));
    reg_read(GEO_SUPERBLOCKS, value);
    ppl_tb_report::check(value == {8'(g.log_sb_count), 8'(g.log_sb_first), 16'(g.superblocks)},
                         $sformatf("GEO_SUPERBLOCKS reads %h", value));
    reg_read(GEO_LPAS, value);
    ppl_tb_report::check(value == g.lpas, $sformatf("GEO_LPAS reads %h", value));
    reg_read(GEO_SLOTS, value);
    ppl_tb_report::check(value == {16'(g.gc_slots), 16'(g.slots)}, $sformatf(
                         "GEO_SLOTS reads %h", value));
    reg_read(GEO_MAP, value);
    ppl_tb_report::check(
        value == {8'(g.fop_queue_depth), 8'(g.map_inflight), 16'(g.segment_entries)}, $sformatf(
        "GEO_MAP reads %h", value));
  endtask

  // firmware set-up before format or mount
  task configure();
    dram.fill_unit(cfg.pad_addr >> 12, '0);
    write_base(MAP_BASE_LO, cfg.map_base);
    write_base(SLOT_BASE_LO, cfg.slot_base);
    write_base(GC_BASE_LO, cfg.gc_base);
    write_base(LOG_BASE_LO, cfg.log_base);
    write_base(STAGE_BASE_LO, cfg.stage_base);
    write_base(PAD_ADDR_LO, cfg.pad_addr);
    dram.regions_set = 1;
    reg_write(POWER_FAIL_FILTER, cfg.pf_filter);
    reg_write(CAP, cfg.q32(cfg.cap_farads));
    reg_write(ADC_LSB, cfg.q32(cfg.lsb_volts));
    reg_write(VMIN, cfg.vmin_code);
    reg_write(ADC_WINDOW, cfg.adc_window);
    reg_write(HEADROOM, int'(cfg.headroom * 65536.0));
    reg_write(ERASE_MARGIN, cfg.cost_units(cfg.cost_erase_margin));
    reg_write(COST_TLC_PROG, cfg.cost_units(cfg.cost_tlc_prog));
    reg_write(COST_SLC_PROG, cfg.cost_units(cfg.cost_slc_prog));
    reg_write(COST_READ, cfg.cost_units(cfg.cost_read));
    reg_write(COST_ERASE, cfg.cost_units(cfg.cost_erase));
    reg_write(COST_LOG_PAGE, cfg.cost_units(cfg.cost_log_page));
    reg_write(COST_FIXED, cfg.cost_units(cfg.cost_fixed));
    reg_write(SNAP_INTERVAL, cfg.snap_interval);
    reg_write(TRIM_CHUNK, cfg.trim_chunk);
    reg_write(IDLE_TIMEOUT, cfg.idle_timeout);
    reg_write(HOST_RESERVE, cfg.host_reserve);
    reg_write(GC_WATERMARK, cfg.gc_watermark);
    reg_write(LOG_RESERVE, cfg.log_reserve);
    reg_write(IRQ_ENABLE, 32'hff);
  endtask

  task wait_status(bit [31:0] mask, longint timeout, output bit [31:0] value);
    longint start = sys.cycle;
    forever begin
      reg_read(STATUS, value);
      if ((value & mask) != 0) begin
        return;
      end
      if (sys.cycle - start > timeout) begin
        ppl_tb_report::error($sformatf(
                             "STATUS %h after %0d cycles, waited for %h", value, timeout, mask));
        return;
      end
      cycles(64);
    end
  endtask

  task format(longint timeout = 2_000_000);
    bit [31:0] status;
    reg_write(CTRL, CTRL_FORMAT_MASK);
    wait_status(STATUS_MOUNTED_MASK | STATUS_MOUNT_FAILED_MASK, timeout, status);
    ppl_tb_report::check((status & STATUS_MOUNTED_MASK) != 0, $sformatf(
                         "format did not mount, STATUS %h", status));
    model_init();
    ppl_model_set_mounted((status & STATUS_MOUNTED_MASK) != 0);
  endtask

  task mount(longint timeout = 2_000_000);
    bit [31:0] status;
    reg_write(CTRL, CTRL_MOUNT_MASK);
    wait_status(STATUS_MOUNTED_MASK | STATUS_MOUNT_FAILED_MASK, timeout, status);
    ppl_tb_report::check((status & STATUS_MOUNTED_MASK) != 0, $sformatf(
                         "mount did not complete, STATUS %h", status));
    ppl_model_set_mounted((status & STATUS_MOUNTED_MASK) != 0);
  endtask

  task bring_up();
    cycles(4);
    check_identity();
    configure();
    format();
  endtask

  // every command completed and every acknowledged slot back with the host

  task drain(longint timeout = 400_000);
    longint start = sys.cycle;
    host.wait_idle(timeout);
    while (ppl_model_block_slots() > 0) begin
      cycles(16);
      if (sys.cycle - start > timeout) begin
        ppl_tb_report::error(
            $sformatf("%0d slots not released after %0d cycles", ppl_model_block_slots(), timeout));
        return;
      end
    end
    ppl_tb_report::check(ppl_model_outstanding() == 0, "model still holds outstanding commands");
  endtask

  // read every LPA in a range and let the model check each
  task read_back(int first, int count);
    for (int lpa = first; lpa < first + count; lpa++) begin
      host.read(lpa);
    end
    host.wait_idle(400_000);
  endtask

  // the block's map, recomputed from its own addresses and the spare areas in flash
  task scan_map();
    int errors;
    ppl_model_scan_begin();
    for (int lpa = 0; lpa < int'(cfg.geometry.lpas); lpa++) begin
      int unsigned entry = dram.read32(cfg.map_base + 4 * longint'(lpa));
      int state = PPL_UNIT_MISSING;
      bit spare_valid;
      int spare_lpa;
      longint token;
      if (!entry[ENTRY_TAG_BIT]) begin
        ppa_t ppa = entry_ppa(entry);
        state = nand_array.unit_state(
            int'(ppa.die),
            int'(ppa.sb),
            int'(ppa.page),
            int'(ppa.unit),
            spare_valid,
            spare_lpa,
            token
        );
      end
      if (ppl_model_scan_entry(lpa, entry, state, spare_valid, spare_lpa, token) != 0) begin
        ppl_tb_report::model_error(ppl_model_message());
      end
      if (lpa % 4096 == 4095) begin
        cycles(1);
      end
    end
    errors = ppl_model_scan_end();
    ppl_tb_report::checks++;
    ppl_tb_report::info($sformatf("map scan: %0d errors, %0d tags", errors, ppl_model_scan_tags()));
  endtask

  // the log as flash holds it, through the model's own parser and replay

  function int load_log();
    ppl_cfg_t g = cfg.geometry;
    int position = 0;
    int pages = 0;
    ppl_log_reset(int'(g.lpas), int'(g.segment_entries), int'(g.superblocks),
                  int'(g.log_sb_count * g.slc_pages) * cfg.dies);
    for (int sb = int'(g.log_sb_first); sb < int'(g.log_sb_first + g.log_sb_count); sb++) begin
      for (int page = 0; page < int'(g.slc_pages); page++) begin
        for (int die = 0; die < cfg.dies; die++) begin
          ppl_nand_page held = nand_array.readable_page(die, sb, page);
          if (held != null) begin
            ppl_log_page_begin(position);
            for (int u = 0; u < UNITS_PER_PAGE; u++) begin
              for (int b = 0; b < 128; b++) begin
                ppl_log_page_beat(u * 128 + b, nand_array.unit_beat(held.unit_list[u], b));
              end
            end
            void'(ppl_log_page_end());
            pages++;
          end
          position++;
        end
      end
    end
    return pages;
  endfunction

  // start page of the newest anchor in superblock 0 that passes its CRC, or -1
  function longint newest_anchor();
    longint start = -1;
    for (int die = 0; die < cfg.dies; die++) begin
      for (int page = 0; page < int'(cfg.geometry.slc_pages); page++) begin
        ppl_nand_page held = nand_array.readable_page(die, 0, page);
        if (held != null && ppl_log_anchor(
                {nand_array.unit_beat(
                    held.unit_list[0], 1
                ), nand_array.unit_beat(
                    held.unit_list[0], 0)}
            ) != 0) begin
          start = longint'(ppl_log_anchor_start_page_no());
        end
      end
    end
    return start;
  endfunction

  // the log replays to an empty map after format, and every logged PPA holds its LPA
  task check_log(bit after_format);
    int window = int'(cfg.geometry.channels * (cfg.geometry.rewrite_limit + 2));
    int pages = load_log();
    int start = ppl_log_position_of(0);
    int applied;
    int wrong = 0;
    ppl_tb_report::check(newest_anchor() >= 0, "no valid anchor in superblock 0");
    ppl_tb_report::check(start >= 0, $sformatf("no log page 0 among %0d log pages", pages));
    if (start < 0) begin
      return;
    end
    applied = ppl_log_replay(0, start, window, 1);
    ppl_tb_report::check(
        ppl_log_history_errors() == 0, $sformatf(
        "log replay: %0d inconsistencies, last: %s", ppl_log_history_errors(), ppl_log_message()));
    if (after_format) begin
      ppl_tb_report::check(
          applied >= 2 && ppl_log_summary_seen() != 0, $sformatf(
          "formatted log replays %0d pages, summary %0d", applied, ppl_log_summary_seen()));
    end
    for (int lpa = 0; lpa < int'(cfg.geometry.lpas); lpa++) begin
      int unsigned entry = ppl_log_entry(lpa);
      bit spare_valid;
      int spare_lpa;
      longint token;
      if (after_format && entry != ENTRY_UNMAPPED) begin
        wrong++;
      end else if (!entry[ENTRY_TAG_BIT]) begin
        ppa_t ppa = entry_ppa(entry);
        if (nand_array.unit_state(
                int'(ppa.die),
                int'(ppa.sb),
                int'(ppa.page),
                int'(ppa.unit),
                spare_valid,
                spare_lpa,
                token
            ) != 0 || !spare_valid || spare_lpa != lpa) begin
          wrong++;
        end
      end
    end
    ppl_tb_report::check(wrong == 0, $sformatf(
                         "%0d LPAs replay to an entry that flash does not back", wrong));
    ppl_tb_report::info(
        $sformatf(
        "log: %0d pages read, %0d applied, %0d rejected", pages, applied, ppl_log_rejected()));
  endtask

  // end of test

  function void finish();
    int errors;
    if (finished) begin
      return;
    end
    finished = 1;
    if (ppl_model_errors() != ppl_tb_report::model_errors) begin
      ppl_tb_report::error($sformatf(
                           "model counted %0d errors, %0d were reported",
                           ppl_model_errors(),
                           ppl_tb_report::model_errors
                           ));
    end
    if (cfg.nand_save != "") begin
      nand_array.save(cfg.nand_save);
    end
    if (cfg.model_save != "" && ppl_model_save(cfg.model_save) != 0) begin
      ppl_tb_report::error(ppl_model_message());
    end
    errors = ppl_tb_report::errors;
    $display(
        "%s: %s seed %0d, %0d cycles, %0d checks, %0d errors, %0d commands, %0d hits, %0d flash reads, %0d unmapped, %0d releases",
        errors == 0 ? "PASS" : "FAIL", cfg.test_name, cfg.seed, sys.cycle,
        ppl_tb_report::checks + cpl.host_beats + cpl.release_beats, errors, host.taken, cpl.hits,
        cpl.flash_reads, cpl.unmapped, cpl.release_beats);
    if (errors != 0) begin
      $fatal(1, "%s failed", cfg.test_name);
    end
    $finish;
  endfunction
endclass
