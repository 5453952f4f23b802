// holdup energy at the top: health test, admission under GC, and the dump's use of the energy
virtual class ppl_holdup_test extends ppl_gc_test;
  localparam real Q48 = 281474976710656.0;
  localparam int THRESH_HIGH = 3495;
  localparam int THRESH_LOW = 3485;
  real load_amps = 2.0;

  function new(ppl_env env);
    super.new(env);
  endfunction

  function int unsigned load_current();
    return 32'(longint'($floor(load_amps * cfg.clock_period() * Q48)));
  endfunction

  function longint unsigned headroom_reg();
    return longint'(int'(cfg.headroom * 65536.0));
  endfunction

  // the ceiling the model expects for a capacitance register and an ADC code
  function longint unsigned model_ceiling(int unsigned cap_reg, int code);
    longint unsigned energy = ppl_energy_units(cap_reg, cfg.q32(cfg.lsb_volts), cfg.vmin_code, code);
    return (energy * headroom_reg()) >> 16;
  endfunction

  function int full_code();
    return int'($floor(cfg.v_full / cfg.lsb_volts));
  endfunction

  // charged to the supply voltage and held there for two estimator windows
  task wait_charged(longint timeout);
    longint start = env.sys.cycle;
    while (env.cap.volts() < cfg.v_full && env.sys.cycle - start < timeout) begin
      env.cycles(256);
    end
    ppl_tb_report::check(env.cap.volts() >= cfg.v_full, "the capacitor did not charge again");
    env.cycles(4 * cfg.adc_window * cfg.adc_period);
  endtask

  task program_health_test();
    env.cap.test_amps = load_amps;
    env.reg_write(HT_THRESH_HIGH, THRESH_HIGH);
    env.reg_write(HT_THRESH_LOW, THRESH_LOW);
    env.reg_write(HT_LOAD_CURRENT, load_current());
    env.reg_write(HT_MARGIN, cfg.cost_units(0.2e-3));
    env.reg_write(HT_TIMEOUT, 4_000_000);
  endtask

  // one health test; returns HT_STATUS
  task run_health_test(output bit [31:0] status);
    longint start = env.sys.cycle;
    env.reg_write(CTRL, CTRL_HT_START_MASK);
    do begin
      env.cycles(1000);
      env.reg_read(HT_STATUS, status);
    end while (status[0] && env.sys.cycle - start < 5_000_000);
  endtask

  // exact register arithmetic of the measurement from its own cycle count
  function longint unsigned divider(longint unsigned cycles);
    longint unsigned numerator = longint'(load_current()) * cycles * 65536;
    longint unsigned denominator = longint'(THRESH_HIGH - THRESH_LOW) *
        longint'(cfg.q32(cfg.lsb_volts));
    return numerator / denominator;
  endfunction

  // DEBT and CEILING sampled back to back until stopped
  bit sampling;
  int samples;
  int above_ceiling;
  int below_model;
  int ceiling_wrong;
  longint unsigned worst_debt;
  real worst_share;
  longint unsigned worst_share_ceiling;

  // the ceiling is only compared while the ADC is not forced and its windows have refilled
  longint ceiling_settle;

  function bit ceiling_steady();
    return env.cap.forced_code < 0 && env.sys.cycle >= ceiling_settle;
  endfunction

  function void release_code();
    env.cap.forced_code = -1;
    ceiling_settle = env.sys.cycle + 4 * cfg.adc_window * cfg.adc_period * 2;
  endfunction

  // the least debt the ports prove: fixed terms and every operation between request and status
  function longint unsigned port_debt();
    longint unsigned units = longint'(cfg.cost_units(cfg.cost_fixed));
    longint unsigned stripe = longint'(cfg.cost_units(
        cfg.cost_tlc_prog > cfg.cost_slc_prog ? cfg.cost_tlc_prog : cfg.cost_slc_prog));
    units += 2 * stripe + longint'(cfg.cost_units(cfg.cost_log_page));
    units += longint'(tally.outstanding[ppl_flash_tally::HOST_PROGRAM] +
                      tally.outstanding[ppl_flash_tally::GC_PROGRAM]) *
        longint'(cfg.cost_units(cfg.cost_tlc_prog));
    units += longint'(tally.outstanding[ppl_flash_tally::DUMP_PROGRAM]) *
        longint'(cfg.cost_units(cfg.cost_slc_prog));
    units += longint'(tally.outstanding[ppl_flash_tally::HOST_READ] +
                      tally.outstanding[ppl_flash_tally::GC_READ]) *
        longint'(cfg.cost_units(cfg.cost_read));
    units += longint'(tally.outstanding[ppl_flash_tally::ERASE]) *
        longint'(cfg.cost_units(cfg.cost_erase));
    units += longint'(tally.outstanding[ppl_flash_tally::LOG_PAGE] +
                      tally.outstanding[ppl_flash_tally::ANCHOR_PAGE]) *
        longint'(cfg.cost_units(cfg.cost_log_page));
    return units * 256;
  endfunction

  task sample_debt(bit check_ceiling_value);
    longint unsigned debt;
    longint unsigned ceiling;
    longint unsigned least;
    longint unsigned least_after;
    longint unsigned previous_debt = '1;
    longint unsigned previous_ceiling = 0;
    sampling = 1;
    while (sampling) begin
      least = port_debt();
      env.reg_read64(DEBT_LO, debt);
      least_after = port_debt();
      env.reg_read64(CEILING_LO, ceiling);
      samples++;
      if (debt > worst_debt) begin
        worst_debt = debt;
      end
      if (ceiling > 0 && ceiling_steady() && real'(debt) / real'(ceiling) > worst_share) begin
        worst_share = real'(debt) / real'(ceiling);
        worst_share_ceiling = ceiling;
      end
      // a lower CAP can leave earlier grants above a new ceiling; the debt must then not rise,
      // since a grant leaves it within the ceiling, except by a block event's share of a log page
      if (debt > ceiling && debt > previous_debt + 256 * longint'(cfg.cost_units(cfg.cost_log_page)) &&
          ceiling == previous_ceiling &&
          ceiling_steady() && tally.failed[ppl_flash_tally::HOST_PROGRAM] == 0 &&
          tally.failed[ppl_flash_tally::GC_PROGRAM] == 0) begin
        above_ceiling++;
        if (above_ceiling <= 5) begin
          ppl_tb_report::error($sformatf(
                               "DEBT rose from %0d to %0d above CEILING %0d", previous_debt, debt, ceiling));
        end
      end
      if (debt < (least < least_after ? least : least_after)) begin
        below_model++;
        if (below_model <= 5) begin
          ppl_tb_report::error($sformatf(
                               "DEBT %0d below the %0d that the operations on the flash streams prove",
                               debt,
                               least < least_after ? least : least_after
                               ));
        end
      end
      if (check_ceiling_value && ceiling_steady() && env.cap.volts() >= cfg.v_full) begin
        bit [31:0] cap_reg;
        env.reg_read(CAP, cap_reg);
        if (ceiling != model_ceiling(cap_reg, full_code())) begin
          ceiling_wrong++;
          if (ceiling_wrong <= 5) begin
            ppl_tb_report::error($sformatf(
                                 "CEILING %0d, the model gives %0d for CAP %0d at code %0d",
                                 ceiling,
                                 model_ceiling(
                                     cap_reg, full_code()
                                 ),
                                 cap_reg,
                                 full_code()
                                 ));
          end
        end
      end
      previous_debt = debt;
      previous_ceiling = ceiling;
      env.cycles(ppl_tb_random::range(0, 20));
    end
  endtask

  task stop_sampling();
    sampling = 0;
    env.cycles(64);
    ppl_tb_report::checks += samples;
  endtask

  // writes as fast as slots come back, with some reads, over a range, until stopped
  bit saturating;

  task saturate(int first, int span, int read_percent);
    saturating = 1;
    while (saturating) begin
      int lpa = first + int'(ppl_tb_random::below(span));
      if (ppl_tb_random::chance(read_percent)) begin
        host.read(lpa);
      end else begin
        write(lpa, int'(ppl_tb_random::below(cfg.geometry.host_streams)));
      end
    end
  endtask
endclass

// capacitance at 20% to 100% of nominal through the holdup load, under saturating writes, and
// the admission ceiling that follows each measurement
class ppl_test_health_test_aged extends ppl_holdup_test;
  localparam int LEVELS = 5;
  real levels[LEVELS] = '{1.0, 0.8, 0.6, 0.4, 0.2};

  function new(ppl_env env);
    super.new(env);
    if (!$test$plusargs("watchdog")) begin
      cfg.watchdog_cycles = 10_000_000;
    end
  endfunction

  task body();
    real nominal;
    real worst = 0.0;
    int writes_at[LEVELS];
    real low_ceiling;

    // a small capacitor and load, so that the 1% tolerance of a measurement is below one stripe
    // and a fixed cost can leave about six stripes of room at 20% only
    nominal = 47.0e-6;
    load_amps = 0.02;
    cfg.cap_farads = nominal;
    env.cap.set_capacitance(nominal);
    env.cap.energy = 0.5 * nominal * cfg.v_full * cfg.v_full;
    low_ceiling = 0.5 * 0.2 * nominal * cfg.lsb_volts * cfg.lsb_volts *
        (real'(full_code()) * real'(full_code()) - real'(cfg.vmin_code) * real'(cfg.vmin_code)) *
        cfg.headroom;
    cfg.cost_fixed = low_ceiling * 0.99 - 2 * cfg.cost_tlc_prog - cfg.cost_log_page - 6 * cfg.cost_tlc_prog;
    bring_up_quiet();
    program_health_test();
    wait_charged(2_000_000);

    for (int level = 0; level < LEVELS; level++) begin
      real truth = levels[level] * nominal;
      longint unsigned truth_q32 = longint'($floor(truth * 4294967296.0));
      bit [31:0] status;
      bit [31:0] measured;
      bit [31:0] cycles;
      bit [31:0] cap_reg;
      real error;
      int writes_start;
      bit [31:0] counted;

      env.cap.set_capacitance(truth);
      wait_charged(4_000_000);

      // started under saturating writes, so the test must first lower the ceiling and wait
      fork
        saturate(0, 4096, 10);
      join_none
      env.cycles(20000);
      run_health_test(status);
      env.reg_read(HT_CAP_MEASURED, measured);
      env.reg_read(HT_CYCLES, cycles);
      env.reg_read(CAP, cap_reg);
      error = (real'(truth_q32) - real'(measured)) / real'(truth_q32);
      if (error < 0.0 ? -error > worst : error > worst) begin
        worst = error < 0.0 ? -error : error;
      end
      ppl_tb_report::info($sformatf(
                          "capacitance %0.1f%% of nominal: HT_STATUS %h, measured %0d, model %0d, error %0.4f%%",
                          100.0 * levels[level],
                          status,
                          measured,
                          truth_q32,
                          100.0 * error
                          ));
      ppl_tb_report::check(status[1] && !status[2], $sformatf(
                           "health test under load ended with HT_STATUS %h", status));
      ppl_tb_report::check(error >= 0.0 && error <= 0.01, $sformatf(
                           "measured %0d against %0d: %0.4f%% off, allowed 1%% and never high",
                           measured,
                           truth_q32,
                           100.0 * error
                           ));
      ppl_tb_report::check(longint'(measured) == divider(longint'(cycles)), $sformatf(
                           "HT_CAP_MEASURED %0d, the register arithmetic gives %0d for %0d cycles",
                           measured,
                           divider(
                               longint'(cycles)
                           ),
                           cycles
                           ));
      ppl_tb_report::check(cap_reg == measured, $sformatf(
                           "CAP %0d after a measurement of %0d", cap_reg, measured));

      // the ceiling from the new CAP, and what it lets through, once the capacitor is full again
      wait_charged(4_000_000);
      fork
        sample_debt(1);
      join_none
      env.reg_read(CNT_WRITES, counted);
      writes_start = int'(counted);
      env.cycles(60_000);
      env.reg_read(CNT_WRITES, counted);
      writes_at[level] = int'(counted) - writes_start;
      stop_sampling();
      saturating = 0;
      host.wait_idle(500_000);
      env.drain(1_000_000);
      ppl_tb_report::info($sformatf(
                          "%0d writes admitted in 60,000 cycles at %0.1f%% of nominal",
                          writes_at[level],
                          100.0 * levels[level]
                          ));
    end
    ppl_tb_report::check(writes_at[LEVELS-1] < writes_at[0], $sformatf(
                         "%0d writes admitted at 20%%, %0d at 100%%, the ceiling did not bind",
                         writes_at[LEVELS-1],
                         writes_at[0]
                         ));
    ppl_tb_report::info($sformatf("health test: worst capacitance error %0.4f%%", 100.0 * worst));
    env.read_back(0, 4096);
    env.scan_map();
  endtask
endclass

// saturating writes and host reads with GC relocating, the debt sampled against the ceiling and
// against what the flash streams prove, then an estimate below the debt
class ppl_test_admission_saturate_gc extends ppl_holdup_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int size;
    int victim;
    bit [31:0] status;
    bit [31:0] irq;
    longint unsigned debt_start;
    longint unsigned debt_now;
    int reads_before;
    int gc_reads_before;
    int erases_before;
    int writes_before;
    bit [31:0] counted;
    real room;

    // a capacitor for one erase with its margin and about twelve stripes above the fixed terms,
    // so admission binds and erases wait once writes hold more than six stripes
    size = capacity();
    cfg.cost_fixed = 1.0e-3;
    room = cfg.cost_fixed + 2 * cfg.cost_tlc_prog + cfg.cost_log_page + cfg.cost_erase +
        cfg.cost_erase_margin + 6 * cfg.cost_tlc_prog;
    cfg.cap_farads = 2.0 * room / cfg.headroom / (cfg.lsb_volts * cfg.lsb_volts *
        (real'(full_code()) * real'(full_code()) - real'(cfg.vmin_code) * real'(cfg.vmin_code)));
    env.cap.set_capacitance(cfg.cap_farads);
    env.cap.energy = 0.5 * cfg.cap_farads * cfg.v_full * cfg.v_full;
    bring_up_quiet();
    fill_superblock(0, 0, victim);
    if (victim < 0) begin
      return;
    end
    trim_alternate(0, size);
    env.drain();
    wait_charged(1_000_000);

    fork
      sample_debt(1);
    join_none
    start_gc();
    fork
      saturate(size, 2 * size, 20);
    join_none
    wait_victims(1, 1_000_000);
    env.cycles(150_000);

    // an estimate below the debt holds every step that raises it
    env.reg_write(IRQ_STATUS, IRQ_STATUS_ENERGY_LOW_MASK);
    env.cap.forced_code = cfg.vmin_code + 1;
    env.cycles(30_000);
    env.reg_read(STATUS, status);
    env.reg_read(IRQ_STATUS, irq);
    ppl_tb_report::check((status & STATUS_ENERGY_LOW_MASK) != 0 &&
                         (irq & IRQ_STATUS_ENERGY_LOW_MASK) != 0 && env.power.irq === 1'b1,
                         $sformatf(
                         "estimate below the debt: STATUS %h, IRQ_STATUS %h, irq %b",
                         status,
                         irq,
                         env.power.irq
                         ));
    env.reg_read64(DEBT_LO, debt_start);
    env.reg_read(CNT_WRITES, counted);
    writes_before = int'(counted);
    reads_before = tally.requests[ppl_flash_tally::HOST_READ];
    gc_reads_before = tally.requests[ppl_flash_tally::GC_READ];
    erases_before = tally.requests[ppl_flash_tally::ERASE];
    for (int k = 0; k < 40; k++) begin
      env.cycles(1000);
      env.reg_read64(DEBT_LO, debt_now);
      ppl_tb_report::check(debt_now <= debt_start, $sformatf(
                           "DEBT rose from %0d to %0d while the estimate was below it",
                           debt_start,
                           debt_now
                           ));
    end
    env.reg_read(CNT_WRITES, counted);
    ppl_tb_report::check(int'(counted) == writes_before, $sformatf(
                         "%0d writes completed while admission was held",
                         int'(counted) - writes_before
                         ));
    ppl_tb_report::check(tally.requests[ppl_flash_tally::HOST_READ] == reads_before &&
                         tally.requests[ppl_flash_tally::GC_READ] == gc_reads_before &&
                         tally.requests[ppl_flash_tally::ERASE] == erases_before,
                         $sformatf(
                         "while held: %0d host reads, %0d GC reads and %0d erases issued",
                         tally.requests[ppl_flash_tally::HOST_READ] - reads_before,
                         tally.requests[ppl_flash_tally::GC_READ] - gc_reads_before,
                         tally.requests[ppl_flash_tally::ERASE] - erases_before
                         ));

    // and everything resumes
    release_code();
    env.cycles(50_000);
    env.reg_read(CNT_WRITES, counted);
    ppl_tb_report::check(int'(counted) > writes_before, "writes did not resume after the estimate rose");
    saturating = 0;
    stop_gc();
    host.wait_idle(1_000_000);
    stop_sampling();
    wait_gc_idle(1_000_000);
    env.drain(1_000_000);
    erases_held_first(size);
    ppl_tb_report::info($sformatf(
                        "admission: %0d samples, highest DEBT %0d, %0d above the ceiling, %0d below the flash streams",
                        samples,
                        worst_debt,
                        above_ceiling,
                        below_model
                        ));
    ppl_tb_report::info($sformatf(
                        "admission: highest DEBT over ESTIMATE x HEADROOM (CEILING) %0.4f, at CEILING %0d, sampled every 0 to 20 cycles outside the forced estimate",
                        worst_share,
                        worst_share_ceiling
                        ));
    ppl_tb_report::check(tally.victims.size() > 0, "GC never ran under the saturating writes");
    env.read_back(0, 3 * size);
    env.scan_map();
  endtask

  // an erase margin that no erase can meet even at the fixed debt, while a write still fits:
  // writes go on, no erase starts, and erases come back with the margin
  task erases_held_first(int size);
    longint unsigned ceiling;
    longint fixed_units;
    longint margin;
    int erases_before;
    int writes_before;
    bit [31:0] counted;
    longint start;
    env.reg_read64(CEILING_LO, ceiling);
    fixed_units = longint'(cfg.cost_units(cfg.cost_fixed)) + 2 * longint'(cfg.cost_units(cfg.cost_tlc_prog)) +
        longint'(cfg.cost_units(cfg.cost_log_page));
    margin = longint'(ceiling / 256) - fixed_units - longint'(cfg.cost_units(cfg.cost_erase)) + 16;
    env.reg_write(ERASE_MARGIN, 32'(margin));
    env.cycles(60_000);
    erases_before = tally.requests[ppl_flash_tally::ERASE];
    env.reg_read(CNT_WRITES, counted);
    writes_before = int'(counted);
    for (int k = 0; k < 3000; k++) begin
      write(3 * size + (k % 2048), 2);
    end
    start = env.sys.cycle;
    while (env.sys.cycle - start < 200_000 && int'(counted) - writes_before < 3000) begin
      env.cycles(1000);
      env.reg_read(CNT_WRITES, counted);
    end
    ppl_tb_report::info($sformatf(
                        "erase margin %0d: %0d writes admitted, %0d erases issued",
                        margin,
                        int'(counted) - writes_before,
                        tally.requests[ppl_flash_tally::ERASE] - erases_before
                        ));
    ppl_tb_report::check(int'(counted) - writes_before >= 1000 &&
                         tally.requests[ppl_flash_tally::ERASE] == erases_before, $sformatf(
                         "with no room for an erase: %0d writes admitted and %0d erases issued",
                         int'(counted) - writes_before,
                         tally.requests[ppl_flash_tally::ERASE] - erases_before
                         ));
    // erases must follow once they fit, or none was wanted and the check above proved nothing
    env.reg_write(ERASE_MARGIN, cfg.cost_units(cfg.cost_erase_margin));
    start = env.sys.cycle;
    while (env.sys.cycle - start < 200_000 && tally.requests[ppl_flash_tally::ERASE] == erases_before) begin
      env.cycles(1000);
    end
    ppl_tb_report::check(tally.requests[ppl_flash_tally::ERASE] > erases_before,
                         "no erase was issued after the margin came back, so none was held");
    host.wait_idle(1_000_000);
    env.drain(1_000_000);
  endtask
endclass

// 2,048 acknowledged slots, with GC relocating in the long run, a cut, and the energy the dump
// drew against the estimate at the cut
class ppl_test_dump_energy_8mib extends ppl_holdup_test;
  bit with_gc;

  function new(ppl_env env);
    super.new(env);
    with_gc = $test$plusargs("dump_gc");
    if (!$test$plusargs("watchdog")) begin
      cfg.watchdog_cycles = 6_000_000;
    end
  endfunction

  function void hold_statuses(bit hold);
    foreach (env.channels[c]) begin
      env.channels[c].sts_stall = hold ? 100 : cfg.fl_sts_stall;
    end
  endfunction

  task body();
    int size;
    int lpas;
    bit [31:0] status;
    bit [31:0] gc_status;
    longint unsigned estimate;
    longint unsigned debt;
    int code;
    real granted;
    real used;
    real percent;
    longint start;
    int slots = int'(cfg.geometry.slots);

    // the fixed cost covers the summary, the commit page, their retries and static power over
    // the longest dump of this geometry, and the ceiling of 10 mJ is a little above the debt of
    // 2,048 held slots, so the granted energy is close to what admission let in
    size = capacity();
    lpas = int'(cfg.geometry.lpas);
    cfg.cost_fixed = 1.0e-3;
    cfg.cap_farads = 2.0 * (10.0e-3 / cfg.headroom) / (cfg.lsb_volts * cfg.lsb_volts *
        (real'(full_code()) * real'(full_code()) - real'(cfg.vmin_code) * real'(cfg.vmin_code)));
    env.cap.set_capacitance(cfg.cap_farads);
    env.cap.energy = 0.5 * cfg.cap_farads * cfg.v_full * cfg.v_full;
    cfg.idle_timeout = 1500;
    bring_up_quiet();

    // one closed superblock with part of its units valid, written with short programs
    if (with_gc) begin
      cfg.t_prog_tlc = 300;
      for (int pass = 0; pass * lpas < size + 2048; pass++) begin
        for (int lpa = 0; lpa < lpas && pass * lpas + lpa < size + 2048; lpa++) begin
          write(lpa, 0);
        end
      end
      env.drain(4_000_000);
      cfg.t_prog_tlc = 2400;
      wait_charged(1_000_000);
      start_gc();
    end

    // writes until GC has flash work in flight, then statuses held so that every slot stays
    // acknowledged and not durable
    fork
      saturate(0, lpas, 0);
    join_none
    if (with_gc) begin
      wait_victims(1, 2_000_000);
      start = env.sys.cycle;
      while (tally.outstanding[ppl_flash_tally::GC_PROGRAM] +
             tally.outstanding[ppl_flash_tally::GC_READ] == 0 && env.sys.cycle - start < 1_000_000) begin
        env.cycles(16);
      end
    end else begin
      env.cycles(20000);
    end
    hold_statuses(1);
    start = env.sys.cycle;
    while ((ppl_model_block_slots() < slots || host.in_flight > 0) &&
           env.sys.cycle - start < 1_000_000) begin
      env.cycles(16);
    end
    env.reg_read(GC_STATUS, gc_status);
    ppl_tb_report::check(ppl_model_block_slots() == slots && host.in_flight == 0, $sformatf(
                         "%0d of %0d slots held by the block and %0d commands outstanding at the cut",
                         ppl_model_block_slots(),
                         slots,
                         host.in_flight
                         ));
    if (with_gc) begin
      ppl_tb_report::check(gc_status[0] && tally.outstanding[ppl_flash_tally::GC_PROGRAM] +
                           tally.outstanding[ppl_flash_tally::GC_READ] > 0, $sformatf(
                           "GC_STATUS %h and %0d GC operations in flight at the cut",
                           gc_status,
                           tally.outstanding[ppl_flash_tally::GC_PROGRAM] +
                           tally.outstanding[ppl_flash_tally::GC_READ]
                           ));
    end
    env.reg_read64(ESTIMATE_LO, estimate);
    env.reg_read64(DEBT_LO, debt);
    code = env.cap.code_of(env.cap.volts());
    granted = ppl_energy_joules(cfg.cap_farads, cfg.lsb_volts, cfg.vmin_code, code);
    ppl_tb_report::info($sformatf(
                        "cut with %0d slots held, GC_STATUS %h, %0d GC operations in flight, ESTIMATE %g J, DEBT %g J, model %g J",
                        ppl_model_block_slots(),
                        gc_status,
                        tally.outstanding[ppl_flash_tally::GC_PROGRAM] +
                        tally.outstanding[ppl_flash_tally::GC_READ],
                        real'(estimate) / 1099511627776.0,
                        real'(debt) / 1099511627776.0,
                        granted
                        ));
    saturating = 0;
    env.cut_power();
    foreach (env.channels[c]) begin
      env.channels[c].charge_in_progress();
    end
    hold_statuses(0);

    // the energy drawn from the cut to the end of the dump
    start = env.sys.cycle;
    do begin
      env.reg_read(STATUS, status);
    end while ((status & STATUS_DUMP_DONE_MASK) == 0 && env.flash_powered &&
               env.sys.cycle - start < 2_000_000);
    used = env.cap.used_since_cut;
    ppl_tb_report::check((status & STATUS_DUMP_DONE_MASK) != 0, $sformatf(
                         "dump did not finish: STATUS %h, flash powered %0d",
                         status,
                         env.flash_powered
                         ));
    percent = 100.0 * used / granted;
    ppl_tb_report::info($sformatf(
                        "dump energy: %g J used of %g J granted at the cut, %0.2f%% (limit 85%%), %0d cycles",
                        used,
                        granted,
                        percent,
                        env.sys.cycle - start
                        ));
    ppl_tb_report::check(percent <= 85.0, $sformatf("the dump used %0.2f%% of the granted energy",
                                                    percent));
  endtask
endclass
