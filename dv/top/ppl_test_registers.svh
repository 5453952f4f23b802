// reset values, access types, field widths, locks, refusals and 64-bit latching of the register map
class ppl_test_registers extends ppl_test;
  typedef enum int {
    RO,
    RW,
    WO,
    W1C
  } access_e;

  typedef struct {
    bit [11:0] offset;
    access_e kind;
    bit [31:0] reset;
    bit [31:0] mask;
    bit locked;
  } reg_t;

  reg_t regs[$];

  function new(ppl_env env);
    super.new(env);
  endfunction

  function void add(bit [11:0] offset, access_e kind, bit [31:0] reset, bit [31:0] mask = '1,
                    bit locked = 0);
    reg_t entry;
    entry.offset = offset;
    entry.kind   = kind;
    entry.reset  = reset;
    entry.mask   = mask;
    entry.locked = locked;
    regs.push_back(entry);
  endfunction

  // the geometry registers report the configuration the block was built with
  function void build_table();
    ppl_cfg_t g = cfg.geometry;
    add(ID, RO, ID_VALUE);
    add(VERSION, RO, VERSION_VALUE);
    add(GEO_DIES, RO, {
        8'(g.rewrite_limit), 8'(g.host_streams), 8'(g.dies_per_channel), 8'(g.channels)});
    add(GEO_PAGES, RO, {16'(g.slc_pages), 16'(g.tlc_pages)});
    add(GEO_SUPERBLOCKS, RO, {8'(g.log_sb_count), 8'(g.log_sb_first), 16'(g.superblocks)});
    add(GEO_LPAS, RO, g.lpas);
    add(GEO_SLOTS, RO, {16'(g.gc_slots), 16'(g.slots)});
    add(GEO_MAP, RO, {8'(g.fop_queue_depth), 8'(g.map_inflight), 16'(g.segment_entries)});
    add(CTRL, WO, 0, '0);
    add(IRQ_ENABLE, RW, 0, 32'hff);
    add(POWER_FAIL_FILTER, RW, 32'h10, 32'hffff);
    for (bit [11:0] base = MAP_BASE_LO; base <= PAD_ADDR_LO; base += 8) begin
      add(base, RW, 0, 32'hffff_f000, 1);
      add(base + 12'h4, RW, 0, 32'hff, 1);
    end
    add(CAP, RW, 0);
    add(ADC_LSB, RW, 0);
    add(VMIN, RW, 0, 32'hfff);
    add(ADC_WINDOW, RW, 32'h10, 32'hffff);
    add(HEADROOM, RW, 0, 32'hffff);
    add(ERASE_MARGIN, RW, 0);
    for (bit [11:0] cost = COST_TLC_PROG; cost <= COST_FIXED; cost += 4) begin
      add(cost, RW, '1, '1, 1);
    end
    add(HT_THRESH_HIGH, RW, 0, 32'hfff);
    add(HT_THRESH_LOW, RW, 0, 32'hfff);
    add(HT_LOAD_CURRENT, RW, 0);
    add(HT_MARGIN, RW, 0);
    add(HT_TIMEOUT, RW, '1);
    add(HT_STATUS, RO, 0);
    add(HT_CAP_MEASURED, RO, 0);
    add(HT_CYCLES, RO, 0);
    add(SNAP_INTERVAL, RW, 32'h400);
    add(TRIM_CHUNK, RW, 32'hffc, 32'h1fff);
    add(IDLE_TIMEOUT, RW, 32'h7d00);
    add(HOST_RESERVE, RW, 4, 32'hffff);
    add(GC_WATERMARK, RW, 8, 32'hffff);
    // the log-space bound of the test configuration, registers document
    add(LOG_RESERVE, RW, 32'h3e, 32'hff_ffff);
    add(FREE_SB, RO, 0);
    add(LOG_FREE, RO, 0);
    add(DURABLE_SEQ_HI, RO, 0);
    add(DURABLE_SEQ_LO, RO, 0);
    add(NEXT_PAGE_NO, RO, 0);
    add(MOUNT_NO, RO, 0);
    add(DUMP_STATUS, RO, 0);
    add(DUMP_UNITS, RO, 0);
    add(RCV_STATUS, RO, 0);
    add(RCV_PAGES, RO, 0);
    add(RCV_RECORDS, RO, 0);
    add(RCV_CYCLES, RO, 0);
    add(GC_STATUS, RO, 0);
    add(MAP_INFLIGHT, RO, 0);
    // counters are loaded by a write, and nothing counts before the format
    for (bit [11:0] counter = CNT_WRITES; counter <= CNT_ADMIT_HELD; counter += 4) begin
      add(counter, RW, 0);
    end
  endfunction

  task expect_read(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] value;
    bit slverr;
    env.reg_access(0, addr, 0, 4'h0, value, slverr);
    ppl_tb_report::check(!slverr && (value & mask) == (expected & mask), $sformatf(
                         "%s: %h reads %h (PSLVERR %0d), expected %h under %h",
                         what,
                         addr,
                         value,
                         slverr,
                         expected,
                         mask
                         ));
  endtask

  // the register read starts a few cycles after the sample, well within the shortest sample gap
  task wait_samples(int count);
    for (int k = 0; k < count; k++) begin
      do begin
        @(posedge env.sys.clk);
      end while (env.power.adc_valid !== 1'b1);
    end
    env.cycles(4);
  endtask

  // ENERGY_LOW, HOLD_BLK and HOLD_LOG against their comparisons, from the registers read before
  // and after STATUS with no change between; the dump's part of the log hold is known only to
  // hold below 8 free pages and never at 25 or more
  task check_conditions(string when);
    bit [31:0] earlier[4];
    bit [31:0] later[4];
    bit [11:0] compared[4] = '{FREE_SB, HOST_RESERVE, LOG_FREE, LOG_RESERVE};
    longint unsigned estimate[2];
    longint unsigned debt[2];
    bit [31:0] status;
    for (int attempt = 0; attempt < 20; attempt++) begin
      foreach (compared[i]) begin
        env.reg_read(compared[i], earlier[i]);
      end
      env.reg_read64(ESTIMATE_LO, estimate[0]);
      env.reg_read64(DEBT_LO, debt[0]);
      env.reg_read(STATUS, status);
      env.reg_read64(DEBT_LO, debt[1]);
      env.reg_read64(ESTIMATE_LO, estimate[1]);
      foreach (compared[i]) begin
        env.reg_read(compared[i], later[i]);
      end
      if (earlier == later && estimate[0] == estimate[1] && debt[0] == debt[1]) begin
        ppl_tb_report::check(status[9] == (estimate[0] < debt[0]), $sformatf(
                             "%s: STATUS %h with ESTIMATE %0d and DEBT %0d", when, status,
                             estimate[0], debt[0]));
        ppl_tb_report::check(status[10] == (earlier[0] <= earlier[1]), $sformatf(
                             "%s: STATUS %h with FREE_SB %0d and HOST_RESERVE %0d", when, status,
                             earlier[0], earlier[1]));
        if (earlier[2] <= earlier[3] || earlier[2] < 8) begin
          ppl_tb_report::check(status[11], $sformatf(
                               "%s: STATUS %h with LOG_FREE %0d and LOG_RESERVE %0d", when, status,
                               earlier[2], earlier[3]));
        end else if (earlier[2] >= 25) begin
          ppl_tb_report::check(!status[11], $sformatf(
                               "%s: STATUS %h with LOG_FREE %0d and LOG_RESERVE %0d", when, status,
                               earlier[2], earlier[3]));
        end
        return;
      end
    end
    ppl_tb_report::error($sformatf("%s: the registers behind STATUS never held still", when));
  endtask

  task expect_refused(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, string what);
    bit [31:0] value;
    bit slverr;
    env.reg_access(write, addr, data, strb, value, slverr);
    ppl_tb_report::check(slverr, $sformatf("%s at %h was not refused", what, addr));
  endtask

  task body();
    bit [11:0] unmapped[$] = '{
        12'h020,
        12'h03c,
        12'h054,
        12'h07c,
        12'h0b0,
        12'h11c,
        12'h138,
        12'h158,
        12'h1a0,
        12'h250,
        12'h348,
        12'hffc
    };
    bit [31:0] status;
    longint unsigned estimate;
    int unsigned cap_q32 = cfg.q32(0.02);
    int unsigned lsb_q32 = cfg.q32(0.01);

    build_table();
    env.cycles(4);
    expect_read(STATUS, 32'h0000_0e00, 32'h1fff, "STATUS in the first read after reset");

    // reset values, previous anything is written
    foreach (regs[i]) begin
      expect_read(regs[i].offset, regs[i].kind == WO ? 0 : regs[i].reset, '1, "reset value");
    end
    expect_read(STATUS, 0, 32'h11ff, "STATUS after reset");
    check_conditions("after reset");
    expect_read(IRQ_STATUS, 0, 32'h5f, "IRQ_STATUS after reset");

    // writable fields and read-only registers
    foreach (regs[i]) begin
      bit [31:0] pattern = 32'(ppl_tb_random::next());
      if (regs[i].kind == RW) begin
        env.reg_write(regs[i].offset, pattern);
        expect_read(regs[i].offset, pattern & regs[i].mask, '1, "written value");
        env.reg_write(regs[i].offset, regs[i].reset);
      end else if (regs[i].kind == RO) begin
        expect_refused(1, regs[i].offset, pattern, 4'hf, "write of a read-only register");
        if (regs[i].offset < CTRL) begin
          expect_read(regs[i].offset, regs[i].reset, '1, "read-only after a refused write");
        end
      end
    end

    // refusals of the port
    foreach (unmapped[i]) begin
      expect_refused(0, unmapped[i], 0, 4'h0, "read of an unmapped address");
      expect_refused(1, unmapped[i], 0, 4'hf, "write of an unmapped address");
    end
    expect_refused(0, ID + 12'h1, 0, 4'h0, "unaligned read");
    expect_refused(1, IDLE_TIMEOUT + 12'h2, 0, 4'hf, "unaligned write");
    expect_refused(1, IDLE_TIMEOUT, 32'h1234, 4'h7, "write with three strobes");
    expect_read(IDLE_TIMEOUT, 32'h7d00, '1, "value after a refused partial write");
    expect_refused(1, CTRL, CTRL_FORMAT_MASK | CTRL_MOUNT_MASK, 4'hf, "two command bits");
    expect_refused(1, CTRL, CTRL_SHUTDOWN_MASK, 4'hf, "SHUTDOWN while unmounted");
    expect_refused(1, CTRL, CTRL_HT_START_MASK, 4'hf, "HT_START while unmounted");

    // 64-bit value latched by its low half
    env.reg_write(CAP, cap_q32);
    env.reg_write(ADC_LSB, lsb_q32);
    env.reg_write(VMIN, 0);
    env.reg_write(ADC_WINDOW, 1);
    env.cap.forced_code = 4000;
    env.cycles(10 * cfg.adc_period + 20);
    env.reg_read64(ESTIMATE_LO, estimate);
    ppl_tb_report::check(
        ppl_energy_check(estimate, cap_q32, lsb_q32, 0, 4000) == 0 && estimate > 64'hffff_ffff,
        $sformatf(
        "ESTIMATE read as %h, exact floor %h", estimate, ppl_energy_units(cap_q32, lsb_q32, 0, 4000)
        ));
    expect_read(ADC_CODE, {4'h0, 12'd4000, 4'h0, 12'd4000}, '1, "ADC_CODE with every sample at 4000");
    check_conditions("with the estimate at code 4000");

    // LAST follows each sample, CODE the minimum of the last complete window and the current one
    env.reg_write(ADC_WINDOW, 4);
    env.cycles(60 * cfg.adc_period);
    env.cap.forced_code = 3900;
    wait_samples(1);
    expect_read(ADC_CODE, {4'h0, 12'd3900, 4'h0, 12'd3900}, '1, "ADC_CODE after a lower sample");
    env.cap.forced_code = 4050;
    wait_samples(1);
    expect_read(ADC_CODE, {4'h0, 12'd3900, 4'h0, 12'd4050}, '1,
                "ADC_CODE after a higher sample, within a window of the lower one");
    wait_samples(9);
    expect_read(ADC_CODE, {4'h0, 12'd4050, 4'h0, 12'd4050}, '1,
                "ADC_CODE once two whole windows have passed the lower sample");
    env.reg_write(ADC_WINDOW, 1);
    env.cap.forced_code = -1;

    // locks while mounted, and the write-one-to-clear interrupt status
    env.configure();
    env.format();
    foreach (regs[i]) begin
      if (regs[i].locked) begin
        bit [31:0] previous;
        env.reg_read(regs[i].offset, previous);
        expect_refused(1, regs[i].offset, ~previous, 4'hf, "write of a locked register");
        expect_read(regs[i].offset, previous, '1, "locked register after a refused write");
      end
    end
    expect_refused(1, CTRL, CTRL_FORMAT_MASK, 4'hf, "FORMAT while mounted");
    expect_refused(1, CTRL, CTRL_MOUNT_MASK, 4'hf, "MOUNT while mounted");
    expect_read(IRQ_STATUS, IRQ_STATUS_MOUNT_DONE_MASK, IRQ_STATUS_MOUNT_DONE_MASK,
                "MOUNT_DONE after format");
    env.reg_write(IRQ_STATUS, IRQ_STATUS_MOUNT_DONE_MASK);
    expect_read(IRQ_STATUS, 0, IRQ_STATUS_MOUNT_DONE_MASK, "MOUNT_DONE after its clear");
    env.reg_read(STATUS, status);
    ppl_tb_report::check((status & STATUS_MOUNTED_MASK) != 0, "not mounted after format");
    env.drain();
    check_conditions("after format");
  endtask
endclass
