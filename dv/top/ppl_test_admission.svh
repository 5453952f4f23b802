// one host write at each cycle offset after the admission ceiling changes, on an idle block
// whose debt the model knows
class ppl_test_admission_change extends ppl_holdup_test;
  localparam int WINDOW = 1200;
  localparam int SETTLE_LIMIT = 200_000;
  localparam real AGED = 0.75;

  string kind;
  int first_offset = 0;
  int last_offset = 44;

  // register values the model takes, as last written
  int unsigned cap_reg;
  int unsigned lsb_reg;
  int unsigned headroom;
  int unsigned tlc_cost;
  int unsigned slc_cost;
  int unsigned log_cost;
  int unsigned fixed_cost;
  int unsigned margin;

  // lags of the stimulus, measured on every trial
  int apb_lag = 3;
  int cmd_lag = 2;
  int done_lag = 60;
  int done_before_cap = 0;

  int trials;
  int judged;
  int wrong;
  int next_lpa;
  bit held_at[int];
  bit granted_at[int];

  function new(ppl_env env);
    super.new(env);
    kind = cfg.test_name == "top_admission_cost_change" ? "cost" :
        cfg.test_name == "top_admission_health_test" ? "health" : "headroom";
    if (!$test$plusargs("watchdog")) begin
      cfg.watchdog_cycles = 30_000_000;
    end
    void'($value$plusargs("offset_first=%d", first_offset));
    void'($value$plusargs("offset_last=%d", last_offset));

    // every trial waits for the debt to return to its fixed terms, so stripes pad early
    cfg.idle_timeout = 64;
    env.cmd.gap = 0;
    env.apb.idle_max = 0;

    // a small capacitor that ages to 75%, and a fixed cost that puts one write at 70% of its energy
    cfg.cap_farads = 47.0e-6;
    env.cap.set_capacitance(cfg.cap_farads);
    env.cap.energy = 0.5 * cfg.cap_farads * cfg.v_full * cfg.v_full;
    load_amps = 0.14;
    cap_reg = cfg.q32(cfg.cap_farads);
    lsb_reg = cfg.q32(cfg.lsb_volts);
    headroom = int'(headroom_reg());
    tlc_cost = cfg.cost_units(cfg.cost_tlc_prog);
    slc_cost = cfg.cost_units(cfg.cost_slc_prog);
    log_cost = cfg.cost_units(cfg.cost_log_page);
    fixed_cost = int'((longint'(0.70 * real'(estimate_at(cap_reg, full_code()))) - write_cost()) / 256) -
        2 * (tlc_cost > slc_cost ? tlc_cost : slc_cost) - log_cost;
    cfg.cost_fixed = real'(fixed_cost) / 4294967296.0;
  endfunction

  // model arithmetic

  function longint unsigned estimate_at(int unsigned cap, int code);
    return ppl_energy_units(cap, lsb_reg, cfg.vmin_code, code);
  endfunction

  function longint unsigned ceiling_at(int unsigned cap, int code);
    return ppl_nrg_ceiling(estimate_at(cap, code), headroom);
  endfunction

  function longint unsigned debt();
    return ppl_nrg_fixed_debt(tlc_cost, slc_cost, log_cost, fixed_cost);
  endfunction

  function longint unsigned write_cost();
    return ppl_nrg_write_cost(tlc_cost, slc_cost, log_cost, 0, 0);
  endfunction

  // the ceiling a health test sets while it runs, before CAP changes
  function longint unsigned test_ceiling();
    longint unsigned low = estimate_at(cap_reg, THRESH_LOW);
    return low > 256 * longint'(margin) ? low - 256 * longint'(margin) : 0;
  endfunction

  task at_cycle(longint cycle);
    while (env.sys.cycle < cycle) begin
      @(posedge env.sys.clk);
    end
  endtask

  // no command in flight, every slot back and DEBT at the fixed terms that the model gives
  task settle();
    longint unsigned value;
    longint start;
    env.drain(SETTLE_LIMIT);
    start = env.sys.cycle;
    forever begin
      env.reg_read64(DEBT_LO, value);
      if (value == debt()) begin
        return;
      end
      if (env.sys.cycle - start > SETTLE_LIMIT) begin
        ppl_tb_report::error($sformatf(
                             "idle block: DEBT %0d, the model's fixed terms are %0d", value, debt()));
        return;
      end
      env.cycles(256);
    end
  endtask

  // one write at a planned cycle; returns its descriptor once queued
  task write_at(longint cycle, output ppl_cmd_item item, output longint issued);
    at_cycle(cycle);
    issued = env.sys.cycle;
    write(next_lpa, 0);
    next_lpa = (next_lpa + 1) % 4096;
    item = env.cmd.pending[$];
  endtask

  task wait_sent(ppl_cmd_item item);
    longint start = env.sys.cycle;
    while (item.sent_cycle == 0 && env.sys.cycle - start < WINDOW) begin
      @(posedge env.sys.clk);
    end
    ppl_tb_report::check(item.sent_cycle != 0, "the command port did not take the write");
  endtask

  // a write that reached the port at a given offset after the change, against the model's rule
  task judge(string what, int offset, bit expected, ppl_cmd_item item, longint unsigned debt_after);
    bit granted = host.status_of.exists(item.cmd_id);
    longint unsigned value;
    trials++;
    if (offset < 0) begin
      ppl_tb_report::info($sformatf("%s: write arrived %0d cycles before the change, not judged",
                                    what, -offset));
      return;
    end
    judged++;
    if (expected) begin
      granted_at[offset] = 1;
    end else begin
      held_at[offset] = 1;
    end
    env.reg_read64(DEBT_LO, value);
    expect_status_bits(STATUS_ENERGY_LOW_MASK, 0, $sformatf("%s at offset %0d", what, offset));
    if (granted != expected || (!expected && value != debt_after)) begin
      wrong++;
      ppl_tb_report::error($sformatf(
                           "%s: write at offset %0d %s within %0d cycles, DEBT %0d; the model %s it (debt %0d, cost %0d)",
                           what,
                           offset,
                           granted ? "acknowledged" : "not acknowledged",
                           WINDOW,
                           value,
                           expected ? "admits" : "does not admit",
                           debt_after,
                           write_cost()
                           ));
    end
    ppl_tb_report::checks++;
  endtask

  task expect_done(ppl_cmd_item item);
    host.wait_idle(50_000);
    ppl_tb_report::check(host.status_of.exists(item.cmd_id) && host.status_of[item.cmd_id] == ST_OK,
                         $sformatf("write %0d did not complete once admission allowed it", item.cmd_id));
  endtask

  // a write of a register that is locked while mounted must be refused
  task locked_write(string what, bit [11:0] addr, int unsigned value);
    bit [31:0] unused;
    bit slverr;
    env.reg_access(1, addr, value, 4'hf, unused, slverr);
    ppl_tb_report::check(slverr, $sformatf("%s: write of %0d while mounted got no PSLVERR", what,
                                           value));
  endtask

  // a register write and a host write planned at an offset after it, then the old value again
  task register_trial(string what, bit [11:0] addr, int unsigned value, int unsigned restore,
                      int offset, bit expected, longint unsigned debt_after, bit locked = 0);
    longint apb_at;
    longint cmd_at;
    longint issued;
    longint change;
    bit [31:0] held;
    ppl_cmd_item item;
    settle();
    apb_at = env.sys.cycle + 16;
    cmd_at = apb_at + apb_lag + offset - cmd_lag;
    fork
      begin
        at_cycle(apb_at);
        if (locked) begin
          locked_write(what, addr, value);
        end else begin
          env.reg_write(addr, value);
        end
        change = env.sys.cycle;
      end
      write_at(cmd_at, item, issued);
    join
    wait_sent(item);
    apb_lag = int'(change - apb_at);
    cmd_lag = int'(item.sent_cycle - issued);
    at_cycle(change + WINDOW);
    judge(what, int'(item.sent_cycle - change), expected, item, debt_after);
    if (locked) begin
      locked_write(what, addr, restore);
      env.reg_read(addr, held);
      ppl_tb_report::check(held == restore, $sformatf(
                           "%s: register reads %0d after the refused writes, not %0d", what, held, restore));
    end else begin
      env.reg_write(addr, restore);
    end
    expect_done(item);
  endtask

  // HEADROOM just below and at the value where the write fits
  task headroom_sweep();
    longint unsigned estimate = estimate_at(cap_reg, full_code());
    int unsigned below = int'((((debt() + write_cost()) << 16) - 1) / estimate);
    int unsigned old = headroom;
    env.cap.forced_code = full_code();
    env.cycles(4 * cfg.adc_window * cfg.adc_period);
    ppl_tb_report::check(ppl_nrg_admits(debt(), write_cost(), ceiling_at(cap_reg, full_code())) != 0 &&
                         ppl_nrg_ceiling(estimate, below) >= debt() &&
                         ppl_nrg_admits(debt(), write_cost(), ppl_nrg_ceiling(estimate, below)) == 0 &&
                         ppl_nrg_admits(debt(), write_cost(), ppl_nrg_ceiling(estimate, below + 1)) != 0,
                         "HEADROOM values of the sweep do not bracket the write");
    ppl_tb_report::info($sformatf(
                        "HEADROOM %0d to %0d and %0d: estimate %0d, ceilings %0d and %0d, debt %0d, write cost %0d",
                        old,
                        below,
                        below + 1,
                        estimate,
                        ppl_nrg_ceiling(estimate, below),
                        ppl_nrg_ceiling(estimate, below + 1),
                        debt(),
                        write_cost()
                        ));
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      for (int tries = 0; tries < 3 && !held_at.exists(offset); tries++) begin
        register_trial("HEADROOM lowered", HEADROOM, below, old, offset, 0, debt());
      end
      for (int tries = 0; tries < 3 && !granted_at.exists(offset); tries++) begin
        register_trial("HEADROOM lowered to fit", HEADROOM, below + 1, old, offset, 1, debt());
      end
    end
  endtask

  // COST_TLC_PROG raised to the least value at which the write no longer fits, with HEADROOM
  // leaving room for one and a half. The cost registers are locked while mounted, so the raised
  // value is refused and every write must be admitted under the old cost.
  task cost_sweep();
    longint unsigned estimate = estimate_at(cap_reg, full_code());
    int unsigned room = int'((((debt() + write_cost() + write_cost() / 2) << 16) / estimate) + 1);
    int unsigned old = tlc_cost;
    int unsigned raised;
    longint unsigned ceiling;
    longint unsigned raised_debt;
    longint unsigned fitting_debt;
    bit raised_admits;
    bit fitting_admits;
    env.cap.forced_code = full_code();
    env.reg_write(HEADROOM, room);
    headroom = room;
    env.cycles(4 * cfg.adc_window * cfg.adc_period);
    ceiling = ceiling_at(cap_reg, full_code());
    raised = int'((ceiling - 256 * (longint'(fixed_cost) + 2 * longint'(log_cost))) / 768) + 1;
    tlc_cost = raised;
    raised_debt = debt();
    raised_admits = ppl_nrg_admits(debt(), write_cost(), ceiling) != 0;
    tlc_cost = raised - 1;
    fitting_debt = debt();
    fitting_admits = ppl_nrg_admits(debt(), write_cost(), ceiling) != 0;
    tlc_cost = old;
    ppl_tb_report::check(ppl_nrg_admits(debt(), write_cost(), ceiling) != 0 && !raised_admits &&
                         raised_debt <= ceiling && fitting_admits && raised - 1 > old,
                         "COST_TLC_PROG values of the sweep do not bracket the write");
    ppl_tb_report::info($sformatf(
                        "COST_TLC_PROG %0d to %0d and %0d under ceiling %0d (HEADROOM %0d): debt %0d and %0d",
                        old,
                        raised,
                        raised - 1,
                        ceiling,
                        room,
                        raised_debt,
                        fitting_debt
                        ));
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      for (int tries = 0; tries < 3 && !granted_at.exists(offset); tries++) begin
        register_trial("COST_TLC_PROG raised while mounted", COST_TLC_PROG, raised, old, offset, 1,
                       debt(), 1);
      end
    end
  endtask

  // health tests

  task wait_load(bit level, longint timeout);
    longint start = env.sys.cycle;
    while (env.power.holdup_load_en !== level && env.sys.cycle - start < timeout) begin
      @(posedge env.sys.clk);
    end
    ppl_tb_report::check(env.power.holdup_load_en === level, $sformatf(
                         "holdup_load_en did not go to %0d", level));
  endtask

  task wait_irq(output longint cycle);
    longint start = env.sys.cycle;
    while (env.power.irq !== 1'b1 && env.sys.cycle - start < 4 * WINDOW) begin
      @(posedge env.sys.clk);
    end
    cycle = env.sys.cycle;
    ppl_tb_report::check(env.power.irq === 1'b1, "no HT_DONE interrupt after the health test");
  endtask

  // first APB read of CAP that shows the result, read back to back from the load's fall
  task read_cap_change(output longint cycle);
    bit [31:0] value;
    int reads = 0;
    longint start = env.sys.cycle;
    do begin
      env.reg_read(CAP, value);
      reads++;
    end while (value == cap_reg && env.sys.cycle - start < 4 * WINDOW);
    cycle = env.sys.cycle;
    ppl_tb_report::check(reads > 1 && value != cap_reg, $sformatf(
                         "CAP read %0d times after the load fell, last %0d", reads, value));
  endtask

  // one health test on the aged capacitor, with a write planned at an offset after HT_DONE; the
  // first one only measures the lags
  task health_trial(int offset, bit calibrate);
    longint fall;
    longint done;
    longint shown;
    longint issued;
    longint unsigned measured_ceiling;
    bit [31:0] status;
    bit [31:0] measured;
    bit [31:0] cap_now;
    ppl_cmd_item item;
    settle();
    wait_charged(1_000_000);
    env.reg_write(IRQ_STATUS, IRQ_STATUS_HT_DONE_MASK);
    env.reg_write(CTRL, CTRL_HT_START_MASK);
    wait_load(1, 100_000);
    wait_load(0, 1_000_000);
    fall = env.sys.cycle;
    if (calibrate) begin
      fork
        read_cap_change(shown);
        wait_irq(done);
      join
      done_lag = int'(done - fall);
      done_before_cap = int'(shown - done);
      ppl_tb_report::info($sformatf(
                          "health test: HT_DONE %0d cycles after the load fell, CAP read changed %0d cycles after HT_DONE",
                          done_lag,
                          done_before_cap
                          ));
    end else begin
      fork
        wait_irq(done);
        write_at(fall + done_lag + done_before_cap - 2 + offset - cmd_lag, item, issued);
      join
      wait_sent(item);
      cmd_lag = int'(item.sent_cycle - issued);
      done_lag = int'(done - fall);
    end
    at_cycle(done + WINDOW);
    env.reg_read(HT_STATUS, status);
    env.reg_read(HT_CAP_MEASURED, measured);
    env.reg_read(CAP, cap_now);
    ppl_tb_report::check(status[1] && !status[2] && cap_now == measured &&
                         real'(measured) <= AGED * real'(cap_reg), $sformatf(
                         "health test: HT_STATUS %h, HT_CAP_MEASURED %0d, CAP %0d, aged capacitor %0d",
                         status,
                         measured,
                         cap_now,
                         longint'(AGED * real'(cap_reg))
                         ));

    // offsets count from the earliest cycle in which CAP can have taken the result, and the
    // write is judged against the new ceiling at the highest code the capacitor reaches, or the
    // test's own ceiling should CAP change later
    measured_ceiling = ceiling_at(measured, full_code());
    if (!calibrate) begin
      bit expected = ppl_nrg_admits(debt(), write_cost(), measured_ceiling) != 0 ||
          ppl_nrg_admits(debt(), write_cost(), test_ceiling()) != 0;
      judge("health test", int'(item.sent_cycle - (done + done_before_cap - 2)), expected, item, debt());
    end
    env.reg_write(CAP, cap_reg);
    if (!calibrate) begin
      expect_done(item);
    end
  endtask

  task health_sweep();
    longint unsigned low = estimate_at(cap_reg, THRESH_LOW);
    longint unsigned aged_ceiling = ceiling_at(int'(AGED * real'(cap_reg)), full_code());
    margin = int'((low - debt() - write_cost() + 256) / 256);
    program_health_test();
    env.reg_write(HT_MARGIN, margin);
    env.reg_write(IRQ_ENABLE, IRQ_STATUS_HT_DONE_MASK);
    env.cap.set_capacitance(AGED * cfg.cap_farads);
    ppl_tb_report::check(ppl_nrg_admits(debt(), write_cost(), ceiling_at(cap_reg, THRESH_LOW - 1)) != 0 &&
                         test_ceiling() >= debt() &&
                         ppl_nrg_admits(debt(), write_cost(), test_ceiling()) == 0 &&
                         ppl_nrg_admits(debt(), write_cost(), aged_ceiling) == 0,
                         "health test settings do not put the write between the ceilings");
    ppl_tb_report::info($sformatf(
                        "health test: ceiling %0d before, %0d during the test, at most %0d after; debt %0d, write cost %0d",
                        ceiling_at(cap_reg, full_code()),
                        test_ceiling(),
                        aged_ceiling,
                        debt(),
                        write_cost()
                        ));
    health_trial(0, 1);
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      for (int tries = 0; tries < 3 && !held_at.exists(offset); tries++) begin
        health_trial(offset, 0);
      end
    end
  endtask

  task body();
    int missing = 0;
    host.keep_status = 1;
    bring_up_quiet();
    wait_charged(1_000_000);
    case (kind)
      "cost": cost_sweep();
      "health": health_sweep();
      default: headroom_sweep();
    endcase

    // every offset of the range must have been judged both ways, held for the health test and
    // granted for the refused cost
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      if ((kind != "cost" && !held_at.exists(offset)) ||
          (kind != "health" && !granted_at.exists(offset))) begin
        missing++;
      end
    end
    ppl_tb_report::check(missing == 0, $sformatf(
                         "%0d offsets from %0d to %0d were not judged", missing, first_offset, last_offset));
    ppl_tb_report::info($sformatf(
                        "admission after a %s change: %0d trials, %0d judged, %0d wrong, offsets %0d to %0d",
                        kind,
                        trials,
                        judged,
                        wrong,
                        first_offset,
                        last_offset
                        ));
    env.read_back(0, next_lpa);
  endtask
endclass

// DEBT against the formula at quiet points, with buffered writes that stay in partial stripes,
// and the admission of single trim chunks that take R to either side of a multiple of RPP
class ppl_test_debt_log_page extends ppl_gc_test;
  localparam int RPP = 4092;
  localparam int SETTLE_LIMIT = 400_000;
  localparam int STABLE_CYCLES = 20_000;
  localparam int WINDOW = 100;
  localparam int TRIM_BASE = 4096;

  int unsigned tlc_cost;
  int unsigned slc_cost;
  int unsigned log_cost;
  int unsigned fixed_cost;

  // admitted writes of each stream left in its partial stripe
  int buffered[];
  int next_lpa;

  function new(ppl_env env);
    super.new(env);
    buffered = new[cfg.geometry.host_streams];
    cfg.idle_timeout = 0;
    cfg.snap_interval = -1;
    cfg.trim_chunk = RPP;

    // distinct costs, so that each term shows in DEBT on its own
    cfg.cost_tlc_prog = 61.7e-6;
    cfg.cost_slc_prog = 19.3e-6;
    cfg.cost_read = 5.3e-6;
    cfg.cost_erase = 31.1e-6;
    cfg.cost_log_page = 27.9e-6;
    cfg.cost_fixed = 0.2;
    tlc_cost = cfg.cost_units(cfg.cost_tlc_prog);
    slc_cost = cfg.cost_units(cfg.cost_slc_prog);
    log_cost = cfg.cost_units(cfg.cost_log_page);
    fixed_cost = cfg.cost_units(cfg.cost_fixed);
  endfunction

  static function longint unsigned pages(longint unsigned count, longint unsigned size);
    return (count + size - 1) / size;
  endfunction

  // the debt formula with no flash operation, closed stripe or GC work outstanding
  function longint unsigned formula(longint unsigned records);
    longint unsigned stripe = tlc_cost > slc_cost ? tlc_cost : slc_cost;
    longint unsigned units = longint'(fixed_cost) + 2 * stripe + longint'(log_cost);
    foreach (buffered[s]) begin
      units += pages(buffered[s], UNITS_PER_PAGE) * stripe;
    end
    units += pages(records, RPP) * longint'(log_cost);
    return 256 * units;
  endfunction

  function int buffered_total();
    int total = 0;
    foreach (buffered[s]) begin
      total += buffered[s];
    end
    return total;
  endfunction

  function bit flash_idle();
    foreach (tally.outstanding[kind]) begin
      if (tally.outstanding[kind] != 0) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function longint log_units(longint unsigned value, longint unsigned expected);
    return (longint'(value) - longint'(expected)) / (256 * longint'(log_cost));
  endfunction

  // at a quiet point the only records are the expected ones of the buffered writes, so DEBT must
  // reach the formula once the open log page has been written, and stay there
  task quiet(string what);
    longint unsigned expected = formula(buffered_total());
    longint unsigned value;
    longint start;
    bit reached = 0;
    host.wait_idle(SETTLE_LIMIT);
    start = env.sys.cycle;
    while (!reached && env.sys.cycle - start < SETTLE_LIMIT) begin
      env.cycles(256);
      env.reg_read64(DEBT_LO, value);
      reached = value == expected && flash_idle();
    end
    if (reached) begin
      env.cycles(STABLE_CYCLES);
      env.reg_read64(DEBT_LO, value);
    end
    ppl_tb_report::check(reached && value == expected && flash_idle(), $sformatf(
                         "%s: DEBT %0d, the formula gives %0d for %0d buffered writes (%0d log page units off)",
                         what,
                         value,
                         expected,
                         buffered_total(),
                         log_units(value, expected)
                         ));
  endtask

  task buffered_write(int stream);
    write(next_lpa, stream);
    next_lpa++;
    buffered[stream]++;
  endtask

  // in the WINDOW cycles after the descriptor DEBT holds the quiet value until the chunk is
  // admitted, and the value after it from then on; no map operation retires that soon
  task trim_chunk(int count);
    longint unsigned records = buffered_total();
    longint unsigned quiet_debt = formula(records);
    longint unsigned admitted_debt = formula(records + count);
    longint unsigned value;
    ppl_cmd_item item;
    bit [31:0] inflight;
    int samples = 0;
    int wrong = 0;
    bit admitted = 0;
    bit raised = 0;
    longint last_sample;

    host.trim(TRIM_BASE, count);
    item = env.cmd.pending[$];
    while (item.sent_cycle == 0) begin
      @(posedge env.sys.clk);
    end
    while (env.sys.cycle - item.sent_cycle < WINDOW) begin
      env.reg_read(MAP_INFLIGHT, inflight);
      env.reg_read64(DEBT_LO, value);
      last_sample = env.sys.cycle;
      samples++;
      if (raised && value != admitted_debt || value != quiet_debt && value != admitted_debt) begin
        wrong++;
        if (wrong <= 5) begin
          ppl_tb_report::error($sformatf(
                               "trim of %0d, R %0d: DEBT %0d at %0d cycles, the formula gives %0d before and %0d after",
                               count,
                               records + count,
                               value,
                               last_sample - item.sent_cycle,
                               quiet_debt,
                               admitted_debt
                               ));
        end
      end
      raised |= value == admitted_debt && admitted_debt != quiet_debt;
      admitted |= inflight != 0 || raised;
    end
    ppl_tb_report::check(admitted && value == admitted_debt, $sformatf(
                         "trim of %0d, R %0d: DEBT %0d %0d cycles after the descriptor, admitted %0d, expected %0d",
                         count,
                         records + count,
                         value,
                         last_sample - item.sent_cycle,
                         admitted,
                         admitted_debt
                         ));
    ppl_tb_report::checks += samples;
    ppl_tb_report::info($sformatf(
                        "trim of %0d LPAs: R %0d, DEBT %0d to %0d (%0d log page units), %0d samples",
                        count,
                        records + count,
                        quiet_debt,
                        value,
                        log_units(value, quiet_debt),
                        samples
                        ));
    host.wait_idle(SETTLE_LIMIT);
    quiet($sformatf("after the trim of %0d", count));
  endtask

  task body();
    int crossings[3] = '{RPP - 1, RPP, RPP + 1};
    host.keep_status = 1;
    bring_up_quiet();
    quiet("after format");

    // the first write adds one stripe and one log page, the next ones nothing
    for (int k = 0; k < 3; k++) begin
      buffered_write(0);
      quiet($sformatf("%0d writes on stream 0", k + 1));
    end
    foreach (crossings[i]) begin
      trim_chunk(crossings[i] - buffered_total());
    end

    // a write on another stream moves the stripe term only
    buffered_write(1);
    quiet("a write on stream 1");
    foreach (crossings[i]) begin
      trim_chunk(crossings[i] - buffered_total());
    end

    // pad the partial stripes, then single chunks from no records at all
    env.reg_write(IDLE_TIMEOUT, 1500);
    env.drain(SETTLE_LIMIT);
    foreach (buffered[s]) begin
      buffered[s] = 0;
    end
    quiet("after the partial stripes were padded");
    trim_chunk(RPP);
    trim_chunk(1);

    // every LPA used reads back
    env.read_back(0, next_lpa);
    env.read_back(TRIM_BASE, 64);
    env.read_back(TRIM_BASE + RPP - 64, 64);
    env.scan_map();
    foreach (host.status_of[id]) begin
      ppl_tb_report::check(host.status_of[id] == ST_OK, $sformatf(
                           "command %0d ended %0d", id, host.status_of[id]));
    end
  endtask
endclass
