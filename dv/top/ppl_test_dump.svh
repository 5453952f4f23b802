// one write sent by a dump test, with the cycle of the TLC program that carries its slot
class ppl_sent_write;
  int cmd_id;
  int slot;
  int stream;
  int lpa;
  longint sent;
  longint programmed = -1;
endclass

// saturated admission with costs equal to what the models draw, then a cut: the SLC stripes of the
// dump against the buffered units the debt charged, and the energy against the estimate at the cut
class ppl_test_dump_stripe_debt extends ppl_test_cut;
  localparam int LPAS = 4000;
  localparam int OUTSTANDING = 8;
  localparam int READ_PERCENT = 5;

  // room above the fixed terms, in TLC stripes
  localparam int ROOM_STRIPES = 12;

  ppl_flash_tally tally;
  ppl_sent_write sent_writes[$];
  ppl_sent_write slot_writes[int][$];
  bit sending;
  longint cut_cycle;
  longint unsigned estimate_at_cut;
  real held_at_cut;
  int commits_at_cut;
  bit judged;

  function new(ppl_env env);
    super.new(env);
    tally = new(env.cfg, env.nand_array, env.sys);
    tally.keep = 1;
  endfunction

  // energy the flash model draws for one operation
  function real drawn(int op);
    ppl_flash_op probe = new();
    probe.hdr = '0;
    probe.hdr.op = 3'(op);
    return env.channels[0].energy(probe);
  endfunction

  function int unsigned units_above(real joules);
    return int'(longint'($ceil(joules * 4294967296.0)));
  endfunction

  function real usable_joules();
    real vmin = real'(cfg.vmin_code) * cfg.lsb_volts;
    return env.cap.energy - 0.5 * env.cap.capacitance * vmin * vmin;
  endfunction

  // the capacitance and the ADC step are whole Q0.32 values and the supply sits just above code
  // 3500, so the estimate equals the energy the capacitor model holds above Vmin
  function void choose_energy_exact();
    real per_code;
    real room;

    // the flash model draws 0.9 of these: 200, 120, 5 and 100 uJ
    cfg.cost_tlc_prog = 200.0e-6 / 0.9;
    cfg.cost_slc_prog = 120.0e-6 / 0.9;
    cfg.cost_read = 5.0e-6 / 0.9;
    cfg.cost_erase = 100.0e-6 / 0.9;
    cfg.cost_erase_margin = drawn(FOP_PROGRAM);
    cfg.static_watts = 0.0;
    cfg.headroom = 65535.0 / 65536.0;
    cfg.pf_filter = 4;
    cfg.idle_timeout = 0;
    cfg.lsb_volts = real'(cfg.q32(0.01)) / 4294967296.0;
    cfg.v_full = (3500.0 + 1.0e-6) * cfg.lsb_volts;
    room = 4.0 * drawn(FOP_SLC_PROGRAM) + 2.0 * drawn(FOP_PROGRAM) + drawn(FOP_SLC_PROGRAM) +
        real'(ROOM_STRIPES) * drawn(FOP_PROGRAM);
    per_code = 0.5 * cfg.lsb_volts * cfg.lsb_volts *
        (real'(3500) * real'(3500) - real'(cfg.vmin_code) * real'(cfg.vmin_code));
    cfg.cap_farads = real'(cfg.q32(room / per_code)) / 4294967296.0;
    env.cap.set_capacitance(cfg.cap_farads);
    env.cap.energy = 0.5 * cfg.cap_farads * cfg.v_full * cfg.v_full;
  endfunction

  // log pages are SLC programs in the flash model, and with no static load the fixed part is
  // the summary, the commit page and one retry of each
  task program_costs();
    env.reg_write(COST_TLC_PROG, units_above(drawn(FOP_PROGRAM)));
    env.reg_write(COST_SLC_PROG, units_above(drawn(FOP_SLC_PROGRAM)));
    env.reg_write(COST_LOG_PAGE, units_above(drawn(FOP_SLC_PROGRAM)));
    env.reg_write(COST_READ, units_above(drawn(FOP_READ)));
    env.reg_write(COST_ERASE, units_above(drawn(FOP_ERASE)));
    env.reg_write(COST_FIXED, units_above(4.0 * drawn(FOP_SLC_PROGRAM)));
    ppl_tb_report::info($sformatf(
                        "costs in 2^-32 J: TLC %0d, SLC %0d, log page %0d, read %0d, erase %0d, fixed %0d; capacitor %g F",
                        units_above(drawn(FOP_PROGRAM)),
                        units_above(drawn(FOP_SLC_PROGRAM)),
                        units_above(drawn(FOP_SLC_PROGRAM)),
                        units_above(drawn(FOP_READ)),
                        units_above(drawn(FOP_ERASE)),
                        units_above(4.0 * drawn(FOP_SLC_PROGRAM)),
                        cfg.cap_farads
                        ));
  endtask

  task send_write(int lpa, int stream);
    ppl_sent_write item = new();
    int slot;
    host.write(lpa, stream, slot);
    item.cmd_id = host.last_id;
    item.slot = slot;
    item.stream = stream;
    item.lpa = lpa;
    item.sent = env.sys.cycle;
    sent_writes.push_back(item);
    slot_writes[slot].push_back(item);
  endtask

  task saturate();
    while (sending) begin
      int lpa = int'(ppl_tb_random::below(LPAS));
      if (ppl_tb_random::chance(READ_PERCENT)) begin
        host.read(lpa);
      end else begin
        send_write(lpa, int'(ppl_tb_random::below(cfg.geometry.host_streams)));
      end
    end
  endtask

  task body();
    bit [31:0] held;
    int length;
    int code;
    if (cfg.nand_load != "") begin
      ppl_tb_report::error("this test starts a chain and formats, it loads no flash");
      env.finish();
    end
    runs = int'(ppl_model_note("runs"));
    ppl_model_note_set("runs", runs + 1);
    host.run_tag = 16'(runs + 1);
    choose_energy_exact();
    cfg.gc_watermark = 0;
    host.limit = OUTSTANDING;
    host.keep_status = 1;
    env.cpl.stall = 10;
    tally.attach();
    env.cycles(4);
    env.check_identity();
    env.configure();
    program_costs();
    env.format();
    ppl_model_note_set("runs", runs + 1);
    check_free_pool(0);

    // saturating traffic for a drawn time
    length = ppl_tb_random::range(6000, 12000);
    sending = 1;
    fork
      saturate();
    join_none
    env.cycles(length);

    // a program status lowers the debt and admits a burst of writes, which the cut then meets in flight
    begin
      int returned = tally.passed[ppl_flash_tally::HOST_PROGRAM];
      longint start = env.sys.cycle;
      while (tally.passed[ppl_flash_tally::HOST_PROGRAM] == returned && env.sys.cycle - start < 20_000) begin
        env.cycles(1);
      end
    end

    env.reg_read64(ESTIMATE_LO, estimate_at_cut);
    env.reg_read(CNT_ADMIT_HELD, held);
    code = env.cap.code_of(env.cap.volts());
    held_at_cut = usable_joules();
    ppl_tb_report::info($sformatf(
                        "cut after %0d cycles of traffic, %0d writes sent, %0d admissions held, ESTIMATE %0d at code %0d (model %0d), capacitor holds %g J above Vmin",
                        length,
                        sent_writes.size(),
                        held,
                        estimate_at_cut,
                        code,
                        ppl_energy_units(cfg.q32(cfg.cap_farads), cfg.q32(cfg.lsb_volts), cfg.vmin_code,
                                         code),
                        held_at_cut
                        ));
    ppl_tb_report::check(
        held_at_cut >= real'(estimate_at_cut) / 1099511627776.0 &&
            held_at_cut - real'(estimate_at_cut) / 1099511627776.0 <= 1.0e-6 * held_at_cut,
        $sformatf("the capacitor holds %g J above Vmin, the estimate is %g J", held_at_cut,
                  real'(estimate_at_cut) / 1099511627776.0));
    commits_at_cut = tally.commit_pages;
    cut_cycle = env.sys.cycle;
    ppl_model_note_set("last_end", END_CUT);
    env.cut_power();
    foreach (env.channels[c]) begin
      env.channels[c].charge_in_progress();
    end
    sending = 0;
    env.cycles(int'(cfg.watchdog_cycles));
  endtask

  // the write that held a slot when a program named it
  function ppl_sent_write write_in_slot(int slot, longint cycle);
    ppl_sent_write found = null;
    if (!slot_writes.exists(slot)) begin
      return null;
    end
    for (int i = 0; i < slot_writes[slot].size(); i++) begin
      if (slot_writes[slot][i].sent <= cycle) begin
        found = slot_writes[slot][i];
      end
    end
    return found;
  endfunction

  function int slot_of(fl_req_unit_t unit);
    longint first = longint'(cfg.slot_base >> 12);
    longint addr = longint'(unit.addr);
    return addr >= first && addr < first + longint'(cfg.geometry.slots) ? int'(addr - first) : -1;
  endfunction

  function void power_lost();
    int streams = int'(cfg.geometry.host_streams);
    int buffered[] = new[streams];
    int dump_live[] = new[streams];
    int dump_stripes[] = new[streams];
    int no_status = 0;
    int dump_programs = 0;
    int dump_failed = 0;
    int charged = 0;
    int allowed;
    int other_units = 0;
    real used = env.cap.used_since_cut;
    real granted = real'(estimate_at_cut) / 1099511627776.0;
    string per_stream = "";
    if (judged || cut_cycle == 0) begin
      return;
    end
    judged = 1;

    // slots that a TLC program carries, whether handed over before the cut or finished in phase 1
    foreach (tally.records[i]) begin
      ppl_flash_record record = tally.records[i];
      if (record.hdr.op != FOP_PROGRAM || record.result == FRES_FAIL) begin
        continue;
      end
      foreach (record.unit_list[u]) begin
        int slot = slot_of(record.unit_list[u]);
        ppl_sent_write item;
        if (slot < 0 || !record.unit_list[u].spare_valid) begin
          continue;
        end
        item = write_in_slot(slot, record.requested);
        if (item != null && item.programmed < 0) begin
          item.programmed = record.requested;
        end
      end
    end

    // acknowledged writes that no TLC program carries; a write without a status counts as one
    foreach (sent_writes[i]) begin
      ppl_sent_write item = sent_writes[i];
      bit acked;
      if (!host.status_of.exists(item.cmd_id)) begin
        no_status++;
        acked = 1;
      end else begin
        acked = host.status_of[item.cmd_id] == ST_OK;
      end
      if (acked && item.programmed < 0) begin
        buffered[item.stream]++;
      end
    end

    // SLC programs of the dump and whose units they carry
    foreach (tally.records[i]) begin
      ppl_flash_record record = tally.records[i];
      bit [7:0] seen = 0;
      if (record.kind != ppl_flash_tally::DUMP_PROGRAM || record.requested < cut_cycle) begin
        continue;
      end
      dump_programs++;
      if (record.result == FRES_FAIL) begin
        dump_failed++;
      end
      foreach (record.unit_list[u]) begin
        int slot = slot_of(record.unit_list[u]);
        ppl_sent_write item;
        if (!record.unit_list[u].spare_valid) begin
          continue;
        end
        item = slot < 0 ? null : write_in_slot(slot, record.requested);
        if (item == null) begin
          other_units++;
          continue;
        end
        dump_live[item.stream]++;
        seen[item.stream] = 1;
      end
      for (int s = 0; s < streams; s++) begin
        dump_stripes[s] += int'(seen[s]);
      end
    end

    for (int s = 0; s < streams; s++) begin
      charged += (buffered[s] + UNITS_PER_PAGE - 1) / UNITS_PER_PAGE;
      per_stream = {per_stream, $sformatf(" stream %0d: %0d buffered, %0d live in %0d SLC programs;",
                                          s, buffered[s], dump_live[s], dump_stripes[s])};
    end

    // the debt keeps one retry for phase 2, and a failed program is placed again
    allowed = charged + (dump_failed > 1 ? dump_failed : 1);
    ppl_tb_report::info($sformatf("dump units by stream:%s %0d live units of no write sent", per_stream,
                                  other_units));
    ppl_tb_report::info($sformatf(
                        "dump SLC programs: %0d, %0d failed; the buffered units of the streams make %0d stripes, with the retry of phase 2 %0d allowed; %0d writes had no status",
                        dump_programs,
                        dump_failed,
                        charged,
                        allowed,
                        no_status
                        ));
    ppl_tb_report::check(dump_programs <= allowed, $sformatf(
                         "the dump programmed %0d SLC stripes, the buffered units of the streams pay for %0d",
                         dump_programs,
                         allowed
                         ));
    ppl_tb_report::check(dump_programs > 0, "the dump programmed no SLC stripe, so the cut found nothing buffered");

    ppl_tb_report::info($sformatf(
                        "dump energy: %0d of %0d granted, in 2^-40 J (%0.2f%%)",
                        longint'(used * 1099511627776.0),
                        estimate_at_cut,
                        100.0 * used / granted
                        ));
    ppl_tb_report::check(used <= granted, $sformatf(
                         "the dump used %g J, the estimate at the cut granted %g J", used, granted));
    ppl_tb_report::check(tally.commit_pages > commits_at_cut,
                         "no commit page of the dump was programmed before the flash lost power");
  endfunction
endclass

// a cut after a few writes, and no erase handed to a sequencer while the dump runs
class ppl_test_dump_erase_stop extends ppl_test;
  localparam int WRITES = 100;
  localparam int LPAS = 4000;

  ppl_flash_tally tally;
  longint cut_cycle;
  longint phase_two_seen = -1;
  bit judged;

  function new(ppl_env env);
    super.new(env);
    tally = new(env.cfg, env.nand_array, env.sys);
    tally.keep = 1;
  endfunction

  // no erase reaches a channel from the first cycle of the dump, so an erase requested after the
  // latest cycle at which the power-fail can latch and still outstanding once phase 2 shows was
  // started by the dump; the scheduler may still issue erases between the cut and the latch
  task watch_phase();
    bit [31:0] value;
    do begin
      env.reg_read(DUMP_STATUS, value);
    end while (value[2:0] < 3'd2 && env.flash_powered);
    if (value[2:0] >= 3'd2) begin
      phase_two_seen = env.sys.cycle;
      ppl_tb_report::info($sformatf("DUMP_STATUS %h at cycle %0d", value, phase_two_seen));
    end
  endtask

  task body();
    tally.attach();
    env.bring_up();
    for (int k = 0; k < WRITES; k++) begin
      write(int'(ppl_tb_random::below(LPAS)), int'(ppl_tb_random::below(cfg.geometry.host_streams)));
    end
    host.wait_idle(400_000);
    env.cycles(ppl_tb_random::range(0, 200));
    cut_cycle = env.sys.cycle;
    env.cut_power();
    fork
      watch_phase();
    join_none
    env.cycles(int'(cfg.watchdog_cycles));
  endtask

  function void power_lost();
    int early = 0;
    int late = 0;
    longint latch_bound = cut_cycle + cfg.pf_filter + 3;
    if (judged || cut_cycle == 0) begin
      return;
    end
    judged = 1;
    ppl_tb_report::check(phase_two_seen >= 0, "DUMP_STATUS never showed phase 2 or later");
    foreach (tally.records[i]) begin
      ppl_flash_record record = tally.records[i];
      if (record.kind != ppl_flash_tally::ERASE || record.requested <= latch_bound) begin
        continue;
      end
      if (phase_two_seen >= 0 && (record.returned < 0 || record.returned >= phase_two_seen)) begin
        late++;
        if (late <= 8) begin
          ppl_tb_report::error($sformatf(
                               "erase of die %0d block %0d requested at cycle %0d and returned at %0d, dump phase 2 was seen at cycle %0d",
                               record.hdr.die,
                               record.hdr.block,
                               record.requested,
                               record.returned,
                               phase_two_seen
                               ));
        end
      end else begin
        early++;
        ppl_tb_report::info($sformatf("erase of die %0d block %0d requested at cycle %0d in phase 1",
                                      record.hdr.die, record.hdr.block, record.requested));
      end
    end
    ppl_tb_report::checks++;
    ppl_tb_report::info($sformatf(
                        "erases requested after the latest latch at cycle %0d: %0d that ended in phase 1, %0d outstanding at phase 2 or later",
                        latch_bound,
                        early,
                        late
                        ));
  endfunction
endclass
