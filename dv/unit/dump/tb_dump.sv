module tb_dump;
  import ppl_pkg::*;
  import ppl_dump_pkg::*;

  localparam ppl_cfg_t Cfg = PPL_CFG_TEST;
  localparam realtime HALF = 1.563;
  localparam realtime PERIOD = 2 * HALF;
  localparam realtime NEVER = 1.0e15;
  localparam int KINDS = 11;
  // design.rst, Dump: the end condition of phase 1 or 2 holds for 8 cycles in a row
  localparam int QUIET = 8;
  localparam int ROUNDS = 6;
  localparam int TRIALS = KINDS * ROUNDS;
  localparam longint WATCHDOG = 3_000_000;
  localparam int TRIAL_CYCLES = 40_000;
  localparam int PROGRESS_LIMIT = 64;
  localparam int RESPONSE_LIMIT = 4;
  localparam int MAX_ERRORS = 20;
  localparam int MAX_PROGRAMS = 8;
  localparam int LIVE_LIMIT = 112;
  localparam int STRIPE_UNITS = UNITS_PER_PAGE;
  localparam int PULSE_WINDOW = 8;

  typedef enum int {
    K_POWER_FAIL,
    K_SHUTDOWN,
    K_CUT,
    K_RESET,
    K_FILTER,
    K_UNMOUNTED,
    K_SECOND_ERROR,
    K_FIRST_ERROR,
    K_LOG_STOP,
    K_PROGRAM_FAIL,
    K_LOG_STOPPED_BEFORE
  } kind_e;

  typedef enum int {
    EST_CLOSE,
    EST_EQUAL,
    EST_FAR,
    EST_COVERED,
    EST_SHORT
  } est_mode_e;

  typedef enum int {
    CH_IDLE,
    CH_WAIT,
    CH_DONE,
    CH_SPENT
  } channel_state_e;

  typedef struct {
    int delay;
    int unit_count;
    bit dump;
  } program_t;

  typedef struct {
    int delay;
    int unit_count;
    bit dump;
    bit ok;
  } status_t;

  typedef struct {
    int delay;
    bit dump;
  } commit_t;

  typedef struct {
    realtime rise;
    realtime fall;
  } pulse_t;

  // one clock edge as the checker sees it
  typedef struct {
    bit valid;
    logic mounted;
    logic shutdown;
    logic latched;
    logic active;
    logic [PHASE_W-1:0] phase;
    logic running;
    logic done;
    logic cause;
    logic written;
    logic skipped;
    logic mode;
    logic flush;
    logic [STREAMS-1:0] flush_stream;
    logic log_flush;
    logic log_flush_done;
    logic log_summary;
    logic log_summary_done;
    logic log_commit;
    logic log_commit_done;
    logic commit_summary;
    logic [REASON_W-1:0] commit_reason;
    logic dram_error;
    logic log_stopped;
    logic [ENERGY_W-1:0] estimate;
    logic [ENERGY_W-1:0] debt;
    bit drain_inputs_clear;
    bit slots_inputs_clear;
    bit drain_truth;
    bit slots_truth;
  } sample_t;

  // clock and the unit
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HALF) clk = !clk;

  logic power_fail = 1'b0;
  logic [FILTER_W-1:0] filter_cycles = 16'd16;
  logic shutdown_req = 1'b0;
  logic mounted = 1'b0;
  logic pf_latched;
  logic dump_active;
  logic [PHASE_W-1:0] dump_phase;
  logic dump_running;
  logic dump_done;
  logic dump_cause;
  logic dump_summary_written;
  logic dump_summary_skipped;
  logic [UNITS_W-1:0] dump_units;
  logic intake_idle;
  logic [HZ_W:0] map_ops_in_flight;
  logic data_busy;
  logic gc_busy;
  logic [SLOT_W:0] live_slots;
  logic [SLOT_W:0] pending_commits;
  logic dump_mode;
  logic flush_req;
  logic [STREAMS-1:0] flush_stream;
  logic jrnl_flush_req;
  logic jrnl_flush_done;
  logic jrnl_summary_req;
  logic jrnl_summary_done;
  logic jrnl_commit_req;
  logic jrnl_commit_summary;
  logic [REASON_W-1:0] jrnl_commit_reason;
  logic jrnl_commit_done;
  logic log_stopped = 1'b0;
  logic [ENERGY_W-1:0] estimate;
  logic [ENERGY_W-1:0] debt;
  logic dram_error = 1'b0;
  logic map_rsp_valid;
  map_rsp_t map_rsp;

  ppl_dump #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .power_fail(power_fail),
      .filter_cycles(filter_cycles),
      .shutdown_req(shutdown_req),
      .mounted(mounted),
      .pf_latched(pf_latched),
      .dump_active(dump_active),
      .dump_phase(dump_phase),
      .dump_running(dump_running),
      .dump_done(dump_done),
      .dump_cause(dump_cause),
      .dump_summary_written(dump_summary_written),
      .dump_summary_skipped(dump_summary_skipped),
      .dump_units(dump_units),
      .intake_idle(intake_idle),
      .map_ops_in_flight(map_ops_in_flight),
      .data_busy(data_busy),
      .gc_busy(gc_busy),
      .live_slots(live_slots),
      .pending_commits(pending_commits),
      .dump_mode(dump_mode),
      .flush_req(flush_req),
      .flush_stream(flush_stream),
      .jrnl_flush_req(jrnl_flush_req),
      .jrnl_flush_done(jrnl_flush_done),
      .jrnl_summary_req(jrnl_summary_req),
      .jrnl_summary_done(jrnl_summary_done),
      .jrnl_commit_req(jrnl_commit_req),
      .jrnl_commit_summary(jrnl_commit_summary),
      .jrnl_commit_reason(jrnl_commit_reason),
      .jrnl_commit_done(jrnl_commit_done),
      .log_stopped(log_stopped),
      .estimate(estimate),
      .debt(debt),
      .dram_error(dram_error),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp)
  );

  // failures
  int errors = 0;

  function automatic void error(string message);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("FAIL tb_dump: %s at %0t", message, $time);
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [ENERGY_W-1:0] random_energy(int bits);
    logic [63:0] value;
    value = {$urandom, $urandom};
    return ENERGY_W'(value & ((64'd1 << bits) - 1));
  endfunction

  // knobs of one trial
  bit traffic_on = 1'b0;
  int fail_percent = 0;
  bit eager_stripes = 1'b0;
  bit level_done = 1'b0;
  bit tail_done = 1'b0;
  int log_delay_min = 0;
  int log_delay_max = 40;
  int gc_drain_percent = 10;
  est_mode_e est_mode = EST_CLOSE;

  // peers: intake, map pipeline, GC, flash scheduler and write buffer
  int cmd_pending;
  int cmd_inflight;
  int gc_remaps;
  int queued_slots;
  program_t programs[$];
  status_t statuses[$];
  commit_t commits[$];
  int dump_program_fails;

  function automatic int live_count();
    int live;
    live = queued_slots + commits.size();
    foreach (programs[i]) live += programs[i].unit_count;
    foreach (statuses[i]) live += statuses[i].unit_count;
    return live;
  endfunction

  function automatic bit drain_truth();
    return cmd_pending == 0 && cmd_inflight == 0 && gc_remaps == 0 && programs.size() == 0 &&
        statuses.size() == 0 && commits.size() == 0;
  endfunction

  function automatic bit slots_truth();
    return drain_truth() && queued_slots == 0;
  endfunction

  function automatic void add_program(int unit_count, bit dump);
    programs.push_back('{delay: $urandom_range(dump ? 100 : 200, 10), unit_count: unit_count,
                       dump: dump});
    queued_slots -= unit_count;
  endfunction

  function automatic void clear_peers();
    cmd_pending = 0;
    cmd_inflight = 0;
    gc_remaps = 0;
    queued_slots = 0;
    programs.delete();
    statuses.delete();
    commits.delete();
    intake_idle = 1'b1;
    map_ops_in_flight = '0;
    data_busy = 1'b0;
    gc_busy = 1'b0;
    live_slots = '0;
    pending_commits = '0;
    map_rsp_valid = 1'b0;
    map_rsp = '0;
  endfunction

  function automatic void step_peers();
    program_t next_programs[$];
    status_t next_statuses[$];
    int retire;

    // intake and installs
    if (traffic_on && !dump_active && cmd_pending < 8 &&
        live_count() + cmd_pending + cmd_inflight < LIVE_LIMIT && chance(
            20
        )) begin
      cmd_pending++;
    end
    if (cmd_pending > 0 && chance(40)) begin
      cmd_pending--;
      cmd_inflight++;
    end
    if (cmd_inflight > 0 && chance(15)) begin
      cmd_inflight--;
      if (chance(70)) begin
        queued_slots++;
      end
    end

    // GC remaps
    if (traffic_on && !dump_active && gc_remaps < 6 && chance(4)) begin
      gc_remaps++;
    end
    if (gc_remaps > 0 && chance(gc_drain_percent)) begin
      gc_remaps--;
    end

    // commits retire one per cycle
    map_rsp_valid = 1'b0;
    map_rsp = '0;
    retire = -1;
    foreach (commits[i]) begin
      if (commits[i].delay > 0) begin
        commits[i].delay--;
      end else if (retire < 0) begin
        retire = i;
      end
    end
    if (retire >= 0) begin
      map_rsp_valid = 1'b1;
      map_rsp.op = MOP_COMMIT;
      map_rsp.src = commits[retire].dump ? MSRC_DUMP : MSRC_COMMIT;
      map_rsp.lpa = lpa_t'($urandom_range(Cfg.lpas - 1));
      map_rsp.slot = slot_t'($urandom_range(Cfg.slots - 1));
      map_rsp.applied = chance(85);
      commits.delete(retire);
    end else if (chance(10)) begin
      map_rsp_valid = 1'b1;
      map_rsp.op = chance(50) ? MOP_LOOKUP : MOP_REMAP;
      map_rsp.src = chance(50) ? MSRC_HOST : MSRC_GC;
      map_rsp.lpa = lpa_t'($urandom_range(Cfg.lpas - 1));
      map_rsp.applied = chance(50);
    end

    // program statuses reach the write buffer a few cycles after the scheduler lets go
    foreach (statuses[i]) begin
      if (statuses[i].delay > 0) begin
        statuses[i].delay--;
        next_statuses.push_back(statuses[i]);
      end else if (statuses[i].ok) begin
        for (int u = 0; u < statuses[i].unit_count; u++) begin
          commits.push_back('{delay: $urandom_range(20), dump: statuses[i].dump});
        end
      end else begin
        queued_slots += statuses[i].unit_count;
        if (dump_active) begin
          dump_program_fails++;
        end
      end
    end
    statuses = next_statuses;

    foreach (programs[i]) begin
      if (programs[i].delay > 0) begin
        programs[i].delay--;
        next_programs.push_back(programs[i]);
      end else begin
        statuses.push_back('{delay: $urandom_range(3, 1), unit_count: programs[i].unit_count,
                           dump: programs[i].dump, ok: !chance(dump_active ? fail_percent : 2)});
      end
    end
    programs = next_programs;

    // stripes: TLC before the dump, SLC dump stripes only when flushed or, if eager, when full
    if (programs.size() < MAX_PROGRAMS && queued_slots > 0) begin
      if (!dump_mode) begin
        if (queued_slots >= STRIPE_UNITS && chance(10)) begin
          add_program(STRIPE_UNITS, 1'b0);
        end else if (queued_slots < STRIPE_UNITS && chance(1)) begin
          add_program(queued_slots, 1'b0);
        end
      end else if (flush_req && chance(30)) begin
        add_program((queued_slots < STRIPE_UNITS) ? queued_slots : STRIPE_UNITS, 1'b1);
      end else if (eager_stripes && queued_slots >= STRIPE_UNITS && chance(20)) begin
        add_program(STRIPE_UNITS, 1'b1);
      end
    end

    data_busy = programs.size() != 0;
    live_slots = (SLOT_W + 1)'(live_count());
    pending_commits = (SLOT_W + 1)'(commits.size());
    intake_idle = (cmd_pending == 0) && !(dump_active && chance(2));
    map_ops_in_flight = (HZ_W + 1)'(cmd_inflight);
    gc_busy = gc_remaps != 0;
  endfunction

  // log writer: one channel each for the flush, the summary and the commit page
  channel_state_e channel_state[3];
  int channel_timer[3];
  logic channel_done[3];
  bit channel_tail[3];
  logic [2:0] channel_req;

  assign channel_req = {jrnl_commit_req, jrnl_summary_req, jrnl_flush_req};
  assign jrnl_flush_done = channel_done[0];
  assign jrnl_summary_done = channel_done[1];
  assign jrnl_commit_done = channel_done[2];

  function automatic void clear_log();
    for (int c = 0; c < 3; c++) begin
      channel_state[c] = CH_IDLE;
      channel_timer[c] = 0;
      channel_done[c]  = 1'b0;
      channel_tail[c]  = 1'b0;
    end
  endfunction

  function automatic void step_log();
    for (int c = 0; c < 3; c++) begin
      if (channel_req[c]) begin
        channel_tail[c] = 1'b0;
        case (channel_state[c])
          CH_IDLE: begin
            channel_timer[c] = $urandom_range(log_delay_max, log_delay_min);
            channel_state[c] = CH_WAIT;
          end
          CH_WAIT: begin
            if (log_stopped) begin
              channel_state[c] = CH_SPENT;
            end else if (channel_timer[c] == 0) begin
              channel_done[c]  = 1'b1;
              channel_state[c] = CH_DONE;
            end else begin
              channel_timer[c]--;
            end
          end
          CH_DONE: begin
            if (!level_done) begin
              channel_done[c]  = 1'b0;
              channel_state[c] = CH_SPENT;
            end
          end
          default: begin
          end
        endcase
      end else begin
        // a done that outlives its request by a cycle must not be taken for the next phase
        if (channel_done[c] && tail_done && !channel_tail[c]) begin
          channel_tail[c] = 1'b1;
        end else begin
          channel_done[c] = 1'b0;
        end
        channel_state[c] = CH_IDLE;
      end
    end
  endfunction

  // energy
  function automatic void step_energy();
    if (!chance(25)) begin
      return;
    end
    case (est_mode)
      EST_CLOSE: begin
        debt = random_energy(40) | (ENERGY_W'(1) << 30);
        estimate = debt + ENERGY_W'($urandom_range(6)) - ENERGY_W'(3);
      end
      EST_EQUAL: begin
        debt = random_energy(40);
        estimate = debt;
      end
      EST_FAR: begin
        estimate = random_energy(ENERGY_W);
        debt = random_energy(ENERGY_W);
      end
      EST_COVERED: begin
        debt = random_energy(40);
        estimate = debt + random_energy(40);
      end
      default: begin
        estimate = random_energy(40);
        debt = estimate + 1'b1 + random_energy(40);
      end
    endcase
  endfunction

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_peers();
      clear_log();
    end else begin
      step_peers();
      step_log();
      step_energy();
    end
  end

  initial begin
    estimate = '0;
    debt = '0;
  end

  // power-fail input history for the filter rule
  pulse_t pulses[$];
  realtime pf_rise_time = 0;
  realtime last_release = 0;
  realtime filter_change = 0;

  always @(power_fail) begin
    if (power_fail) begin
      pf_rise_time = $realtime;
      pulses.push_back('{rise: $realtime, fall: NEVER});
      if (pulses.size() > 16) begin
        void'(pulses.pop_front());
      end
    end else if (pulses.size() != 0) begin
      pulses[pulses.size()-1].fall = $realtime;
    end
  end

  function automatic int filter_length();
    return (filter_cycles == 0) ? 1 : int'(filter_cycles);
  endfunction

  function automatic realtime latest(realtime a, realtime b);
    return (a > b) ? a : b;
  endfunction

  function automatic realtime earliest(realtime a, realtime b);
    return (a < b) ? a : b;
  endfunction

  // longest high input in the last few periods, counted from reset release or a filter change
  function automatic realtime recent_high();
    realtime best;
    realtime now;
    realtime start;
    realtime stop;
    best = 0;
    now  = $realtime;
    foreach (pulses[i]) begin
      start = latest(pulses[i].rise, latest(last_release, filter_change));
      stop  = earliest(pulses[i].fall, now);
      if (stop > now - PULSE_WINDOW * PERIOD && stop - start > best) begin
        best = stop - start;
      end
    end
    return best;
  endfunction

  // reference model of the rules
  sample_t prev;
  sample_t cur;
  bit errors_before;
  bit decided;
  bit decision;
  logic expected_cause;
  int units_expected;
  int drain_run;
  int drain_inputs_run;
  int slots_inputs_run;
  int slots_run;
  int phase_cycles;
  bit commit_requested;
  bit work_requested;

  // coverage of the checks
  int cov_start_power_fail;
  int cov_start_shutdown;
  int cov_written;
  int cov_skipped;
  int cov_equal;
  int cov_failed;
  int cov_stopped_before;
  int cov_done;
  int cov_latches;
  int cov_units;
  int cov_same_edge;
  int cov_level_checks;
  int cov_first_cycle;
  int cov_short_pulses;
  int cov_long_levels;
  int cov_cut[8];
  int cov_reset[8];

  function automatic sample_t take_sample();
    sample_t s;
    s.valid = 1'b1;
    s.mounted = mounted;
    s.shutdown = shutdown_req;
    s.latched = pf_latched;
    s.active = dump_active;
    s.phase = dump_phase;
    s.running = dump_running;
    s.done = dump_done;
    s.cause = dump_cause;
    s.written = dump_summary_written;
    s.skipped = dump_summary_skipped;
    s.mode = dump_mode;
    s.flush = flush_req;
    s.flush_stream = flush_stream;
    s.log_flush = jrnl_flush_req;
    s.log_flush_done = jrnl_flush_done;
    s.log_summary = jrnl_summary_req;
    s.log_summary_done = jrnl_summary_done;
    s.log_commit = jrnl_commit_req;
    s.log_commit_done = jrnl_commit_done;
    s.commit_summary = jrnl_commit_summary;
    s.commit_reason = jrnl_commit_reason;
    s.dram_error = dram_error;
    s.log_stopped = log_stopped;
    s.estimate = estimate;
    s.debt = debt;
    s.drain_inputs_clear = intake_idle && map_ops_in_flight == 0 && !data_busy && !gc_busy &&
        pending_commits == 0;
    s.slots_inputs_clear = !data_busy && live_slots == 0 && pending_commits == 0;
    s.drain_truth = drain_truth();
    s.slots_truth = slots_truth();
    return s;
  endfunction

  function automatic void clear_checker();
    prev = '{default: '0};
    errors_before = 1'b0;
    decided = 1'b0;
    decision = 1'b0;
    expected_cause = CAUSE_POWER_FAIL;
    units_expected = 0;
    drain_run = 0;
    slots_run = 0;
    drain_inputs_run = 0;
    slots_inputs_run = 0;
    phase_cycles = 0;
    commit_requested = 1'b0;
    work_requested = 1'b0;
  endfunction

  function automatic void check_reset_values(string where);
    if (pf_latched !== 1'b0 || dump_active !== 1'b0 || dump_phase !== '0 ||
        dump_running !== 1'b0 || dump_done !== 1'b0 || dump_cause !== 1'b0 ||
        dump_summary_written !== 1'b0 || dump_summary_skipped !== 1'b0 || dump_units !== '0 ||
        dump_mode !== 1'b0 || flush_req !== 1'b0 || jrnl_flush_req !== 1'b0 ||
        jrnl_summary_req !== 1'b0 || jrnl_commit_req !== 1'b0) begin
      error($sformatf("outputs not at their reset values %s", where));
    end
  endfunction

  // the end of a phase against the peers' real state one edge earlier
  function automatic void check_phase_end(sample_t p, sample_t c);
    case (c.phase)
      PHASE_SLOTS: begin
        if (!p.drain_truth) begin
          error("phase 1 ended with a program, status, commit, remap or admitted command left");
        end
        if (!p.drain_inputs_clear) begin
          error("phase 1 ended while a peer reported work");
        end
      end
      PHASE_LOG: begin
        if (!p.slots_truth) begin
          error("phase 2 ended with a live slot, program, status or commit left");
        end
        if (!p.slots_inputs_clear) begin
          error("phase 2 ended while the write buffer or scheduler reported work");
        end
      end
      PHASE_SUMMARY: begin
        if (!(p.log_flush && p.log_flush_done)) begin
          error("phase 3 ended without a flush done");
        end
      end
      PHASE_COMMIT: begin
        if (!decided) begin
          error("phase 4 ended without a decision");
        end else if (decision && !(p.log_summary && p.log_summary_done)) begin
          error("phase 4 ended without the summary written");
        end
      end
      PHASE_DONE: begin
        if (!(p.log_commit && p.log_commit_done)) begin
          error("phase 5 ended without a commit done");
        end
      end
      default: begin
      end
    endcase
  endfunction

  function automatic void check_edge(sample_t p, sample_t c);
    bit fail_event;
    bit expect_start;

    // a dump that starts with the log already stopped ends at once
    fail_event = ((p.phase inside {[PHASE_DRAIN : PHASE_COMMIT]}) &&
                  (p.log_stopped || (p.dram_error && errors_before))) ||
        ((p.phase == PHASE_IDLE) && !p.active && p.mounted && (p.shutdown || c.latched) &&
         p.log_stopped);

    // latch and start
    if (p.latched && !c.latched) begin
      error("power-fail latch cleared without reset");
    end
    if (p.active && !c.active) begin
      error("dump_active fell without reset");
    end
    expect_start = !p.active && p.mounted && (p.shutdown || c.latched);
    if (!p.active && (c.active !== expect_start)) begin
      error($sformatf(
            "dump_active %b, expected %b (mounted %b, shutdown %b, latched %b)",
            c.active,
            expect_start,
            p.mounted,
            p.shutdown,
            c.latched
            ));
    end
    if (!p.active && c.active) begin
      expected_cause = c.latched ? CAUSE_POWER_FAIL : CAUSE_SHUTDOWN;
      if (c.latched) begin
        cov_start_power_fail++;
      end else begin
        cov_start_shutdown++;
      end
    end
    if (c.active && c.cause !== expected_cause) begin
      error($sformatf("dump cause %b, expected %b", c.cause, expected_cause));
    end

    // status consistency
    if (c.active !== (c.phase != PHASE_IDLE)) begin
      error("dump_active does not match the phase");
    end
    if (c.running !== (c.phase inside {[PHASE_DRAIN : PHASE_COMMIT]})) begin
      error("dump_running does not match the phase");
    end
    if (c.done !== (c.phase inside {PHASE_DONE, PHASE_FAILED})) begin
      error("dump_done does not match the phase");
    end
    if (c.mode !== c.active) begin
      error("dump_mode does not follow dump_active");
    end

    // phase order
    if (c.phase != p.phase) begin
      if (c.phase == PHASE_FAILED) begin
        if (!fail_event) begin
          error($sformatf("phase %0d failed without a log stop or a second DRAM error", p.phase));
        end
      end else if (c.phase != p.phase + 1) begin
        error($sformatf("phase %0d followed phase %0d", c.phase, p.phase));
      end else begin
        check_phase_end(p, c);
      end
      phase_cycles = 0;
    end
    phase_cycles++;
    if (fail_event && c.phase != PHASE_FAILED) begin
      error("dump went on after a log stop or a second DRAM error");
    end
    if (c.phase == PHASE_FAILED && p.phase != PHASE_FAILED) begin
      cov_failed++;
    end
    if (c.phase == PHASE_DONE && p.phase != PHASE_DONE) begin
      cov_done++;
    end

    // requests
    if (c.flush && c.phase != PHASE_SLOTS) begin
      error("write buffer flush outside phase 2");
    end
    if (c.flush && c.flush_stream != '1) begin
      error("flush does not name every stream");
    end
    if (c.log_flush && c.phase != PHASE_LOG) begin
      error("log flush outside phase 3");
    end
    if (c.log_summary && c.phase != PHASE_SUMMARY) begin
      error("summary request outside phase 4");
    end
    if (c.log_commit && c.phase != PHASE_COMMIT) begin
      error("commit request outside phase 5");
    end
    if (c.flush || c.log_flush || c.log_summary || c.log_commit) begin
      work_requested = 1'b1;
    end
    if ($countones({c.flush, c.log_flush, c.log_summary, c.log_commit}) > 1) begin
      error("more than one request at a time");
    end
    if (p.log_flush && !p.log_flush_done && !fail_event && !c.log_flush) begin
      error("log flush request dropped before its done");
    end
    if (p.log_summary && !p.log_summary_done && !fail_event && !c.log_summary) begin
      error("summary request dropped before its done");
    end
    if (p.log_commit && !p.log_commit_done && !fail_event && !c.log_commit) begin
      error("commit request dropped before its done");
    end
    if (p.log_flush && p.log_flush_done && !fail_event && c.phase != PHASE_SUMMARY) begin
      error("flush done not taken");
    end
    if (p.log_summary && p.log_summary_done && !fail_event && c.phase != PHASE_COMMIT) begin
      error("summary done not taken");
    end
    if (p.log_commit && p.log_commit_done && !fail_event && c.phase != PHASE_DONE) begin
      error("commit done not taken");
    end
    if (c.phase == PHASE_LOG && phase_cycles > RESPONSE_LIMIT && !c.log_flush) begin
      error("phase 3 without a log flush request");
    end
    if (c.phase == PHASE_COMMIT && phase_cycles > RESPONSE_LIMIT && !c.log_commit) begin
      error("phase 5 without a commit request");
    end

    // summary decision from the first cycle of phase 4
    if (c.phase == PHASE_SUMMARY && p.phase != PHASE_SUMMARY) begin
      decided  = 1'b1;
      decision = c.estimate >= c.debt;
      if (c.estimate == c.debt) begin
        cov_equal++;
      end
      if (decision) begin
        cov_written++;
      end else begin
        cov_skipped++;
      end
    end
    if (!decided || (c.phase == PHASE_SUMMARY && p.phase != PHASE_SUMMARY)) begin
      if (c.written || c.skipped) begin
        error("summary decision shown before phase 4 took it");
      end
    end else if (c.written !== decision || c.skipped !== !decision) begin
      error($sformatf(
            "summary written %b skipped %b, expected written %b", c.written, c.skipped, decision));
    end
    if (c.log_summary && !(decided && decision)) begin
      error("summary requested although the estimate was below the debt");
    end
    if (c.phase == PHASE_SUMMARY && decided) begin
      if (decision && phase_cycles > RESPONSE_LIMIT && !c.log_summary) begin
        error("summary not requested");
      end
      if (!decision && phase_cycles > RESPONSE_LIMIT) begin
        error("skipped summary held phase 4");
      end
    end
    if (c.log_commit) begin
      commit_requested = 1'b1;
      if (c.commit_summary !== decision) begin
        error($sformatf("commit names summary %b, expected %b", c.commit_summary, decision));
      end
      if (c.commit_reason !== ((expected_cause == CAUSE_SHUTDOWN) ? 8'd2 : 8'd1)) begin
        error($sformatf("commit reason %0d for cause %b", c.commit_reason, expected_cause));
      end
    end

    // phases 1 and 2 end exactly when their condition has held for QUIET cycles in a row
    if (!fail_event && p.phase == PHASE_DRAIN) begin
      if (drain_inputs_run >= QUIET && c.phase == PHASE_DRAIN) begin
        error($sformatf("phase 1 went on after its condition held for %0d cycles", QUIET));
      end
      if (drain_inputs_run < QUIET && c.phase == PHASE_SLOTS) begin
        error($sformatf("phase 1 ended after its condition held for %0d cycles", drain_inputs_run));
      end
    end
    if (!fail_event && p.phase == PHASE_SLOTS) begin
      if (slots_inputs_run >= QUIET && c.phase == PHASE_SLOTS) begin
        error($sformatf("phase 2 went on after its condition held for %0d cycles", QUIET));
      end
      if (slots_inputs_run < QUIET && c.phase == PHASE_LOG) begin
        error($sformatf("phase 2 ended after its condition held for %0d cycles", slots_inputs_run));
      end
    end
    drain_inputs_run = (c.phase == PHASE_DRAIN && c.drain_inputs_clear) ? drain_inputs_run + 1 : 0;
    slots_inputs_run = (c.phase == PHASE_SLOTS && c.slots_inputs_clear) ? slots_inputs_run + 1 : 0;

    // phases 1 and 2 end once their work is gone
    if (c.phase == PHASE_DRAIN && c.drain_truth && c.drain_inputs_clear) begin
      drain_run++;
    end else begin
      drain_run = 0;
    end
    if (c.phase == PHASE_SLOTS && c.slots_truth && c.slots_inputs_clear) begin
      slots_run++;
    end else begin
      slots_run = 0;
    end
    if (drain_run > PROGRESS_LIMIT) begin
      error("phase 1 did not end with nothing left to drain");
      drain_run = 0;
    end
    if (slots_run > PROGRESS_LIMIT) begin
      error("phase 2 did not end with every slot durable");
      slots_run = 0;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_checker();
    end else begin
      cur = take_sample();

      if (!prev.valid) begin
        check_reset_values("in the first cycle after reset");
      end else begin
        check_edge(prev, cur);
        errors_before = errors_before || prev.dram_error;
      end

      // filter rule, both ways
      if (power_fail && rst_n && $realtime - latest(
              pf_rise_time, latest(last_release, filter_change)
          ) >= (filter_length() + 3) * PERIOD) begin
        cov_level_checks++;
        if (!pf_latched) begin
          error($sformatf(
                "power-fail held for %0d periods did not latch (filter %0d)",
                filter_length() + 3,
                filter_length()
                ));
        end
      end
      if (prev.valid && !prev.latched && cur.latched) begin
        cov_latches++;
        if (recent_high() < (filter_length() - 1) * PERIOD - 0.01) begin
          error($sformatf(
                "latched after a high input of %0.3f periods (filter %0d)",
                recent_high() / PERIOD,
                filter_length()
                ));
        end
      end

      // units committed by the dump
      if (map_rsp_valid && map_rsp.op == MOP_COMMIT && map_rsp.src == MSRC_DUMP &&
          map_rsp.applied && !map_rsp.error) begin
        units_expected++;
        cov_units++;
      end

      prev = cur;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      check_reset_values("in reset");
    end
  end

  always @(negedge rst_n) begin
    #0.05;
    if (!rst_n) begin
      check_reset_values("just after reset was asserted");
    end
  end

  // scenario steps
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic enter_reset();
    #(0.1 * $urandom_range(29, 1));
    rst_n = 1'b0;
    repeat ($urandom_range(4, 1)) @(negedge clk);
  endtask

  // called in reset; reset is released before the next rising edge
  task automatic leave_reset();
    @(negedge clk);
    #(0.1 * $urandom_range(14, 1));
    rst_n = 1'b1;
    last_release = $realtime;
  endtask

  task automatic set_filter(int value);
    filter_cycles = FILTER_W'(value);
    filter_change = $realtime;
  endtask

  function automatic int random_filter();
    case ($urandom_range(
        7
    ))
      0: return 0;
      1: return 1;
      2: return 2;
      3: return 3;
      4: return 16;
      default: return $urandom_range(24, 2);
    endcase
  endfunction

  task automatic start_trial(bit mount);
    enter_reset();
    traffic_on = 1'b0;
    fail_percent = chance(50) ? 10 : 0;
    eager_stripes = chance(50);
    level_done = chance(50);
    tail_done = chance(50);
    log_delay_min = 0;
    log_delay_max = 40;
    gc_drain_percent = chance(50) ? 10 : 1;
    est_mode = chance(50) ? EST_CLOSE : est_mode_e'($urandom_range(4));
    power_fail = 1'b0;
    shutdown_req = 1'b0;
    dram_error = 1'b0;
    log_stopped = 1'b0;
    mounted = mount;
    set_filter(random_filter());
    leave_reset();
  endtask

  // waits about the given time but ends clear of every clock edge, so the synchronizer never sees
  // its input move in the same step as its clock
  task automatic edge_clear_delay(realtime duration);
    realtime stop;
    realtime offset;
    stop   = $realtime + duration;
    offset = stop - HALF * $floor(stop / HALF);
    if (offset < 0.02) begin
      stop += 0.03;
    end else if (offset > HALF - 0.02) begin
      stop += 0.05;
    end
    #(stop - $realtime);
  endtask

  task automatic cut_power();
    #(0.1 * $urandom_range(14, 1));
    power_fail = 1'b1;
  endtask

  task automatic request_shutdown();
    shutdown_req = 1'b1;
    @(negedge clk);
    shutdown_req = 1'b0;
  endtask

  task automatic pulse_dram_error();
    dram_error = 1'b1;
    @(negedge clk);
    dram_error = 1'b0;
  endtask

  task automatic run_traffic();
    traffic_on = 1'b1;
    cycles($urandom_range(600, 50));
  endtask

  task automatic begin_dump(bit by_power_fail);
    @(negedge clk);
    if (by_power_fail) begin
      cut_power();
    end else begin
      request_shutdown();
    end
  endtask

  // returns at a falling edge inside the target phase, a few cycles in when the phase lasts
  task automatic wait_phase(int target, output int seen);
    int linger;
    int count;
    linger = $urandom_range(3);
    count  = 0;
    seen   = -1;
    forever begin
      @(negedge clk);
      if (++count > TRIAL_CYCLES) begin
        error($sformatf("phase %0d never came", target));
        return;
      end
      if (dump_phase == target) begin
        if (linger == 0) begin
          seen = target;
          return;
        end
        linger--;
      end else if (dump_phase > target || dump_phase == PHASE_FAILED) begin
        seen = dump_phase;
        return;
      end
    end
  endtask

  task automatic finish_dump(output int final_phase);
    int count;
    count = 0;
    while (!dump_done) begin
      @(negedge clk);
      if (++count > TRIAL_CYCLES) begin
        error($sformatf("dump stuck in phase %0d", dump_phase));
        break;
      end
    end
    final_phase = dump_phase;
    traffic_on = 1'b0;
    count = 0;
    while (!drain_truth() && count < TRIAL_CYCLES) begin
      @(negedge clk);
      count++;
    end
    cycles(4);
    if (dump_units !== UNITS_W'(units_expected)) begin
      error($sformatf("DUMP_UNITS %0d, expected %0d", dump_units, units_expected));
    end

    // a later shutdown or power-fail changes nothing
    if (chance(50)) begin
      request_shutdown();
    end
    if (!power_fail && chance(50)) begin
      cut_power();
    end
    cycles(filter_length() + 8);
    if (dump_phase != final_phase) begin
      error("a finished dump moved on");
    end
  endtask

  task automatic expect_final(int final_phase, int expected);
    if (final_phase != expected) begin
      error($sformatf("dump ended in phase %0d, expected %0d", final_phase, expected));
    end
  endtask

  // one trial of each kind per round; round r aims its cut or reset at phase r + 1
  task automatic run_trial(int index);
    kind_e kind;
    int target;
    int seen;
    int final_phase;
    bit by_power_fail;

    kind = kind_e'(index % KINDS);
    target = index / KINDS + 1;
    by_power_fail = chance(50);

    case (kind)
      K_POWER_FAIL, K_PROGRAM_FAIL: begin
        start_trial(1'b1);
        if (kind == K_PROGRAM_FAIL) begin
          fail_percent = 30;
        end else if (target == 1) begin
          est_mode = EST_EQUAL;
        end
        run_traffic();
        begin_dump(1'b1);
        finish_dump(final_phase);
        expect_final(final_phase, PHASE_DONE);
      end

      K_SHUTDOWN: begin
        start_trial(1'b1);
        run_traffic();
        if (target % 2 == 0) begin
          // the shutdown meets the edge at which the latch sets
          @(negedge clk);
          cut_power();
          while (!dut.pf_set) begin
            @(negedge clk);
          end
          cov_same_edge++;
          request_shutdown();
        end else begin
          begin_dump(1'b0);
        end
        finish_dump(final_phase);
        expect_final(final_phase, PHASE_DONE);
      end

      K_CUT: begin
        start_trial(1'b1);
        log_delay_min = 6;
        if (target == PHASE_SUMMARY) begin
          est_mode = EST_COVERED;
        end
        run_traffic();
        begin_dump(1'b0);
        if (target == PHASE_DONE) begin
          finish_dump(final_phase);
          cut_power();
          cov_cut[PHASE_DONE]++;
          cycles(filter_length() + 8);
        end else begin
          wait_phase(target, seen);
          if (seen >= 0) begin
            cut_power();
            cov_cut[seen]++;
          end
          finish_dump(final_phase);
          expect_final(final_phase, PHASE_DONE);
        end
        if (!pf_latched) begin
          error("power-fail during a shutdown dump did not latch");
        end
      end

      K_RESET: begin
        start_trial(1'b1);
        log_delay_min = 6;
        if (target == PHASE_SUMMARY) begin
          est_mode = EST_COVERED;
        end
        run_traffic();
        begin_dump(by_power_fail);
        wait_phase((target > PHASE_DONE) ? PHASE_DONE : target, seen);
        if (seen >= 0) begin
          cov_reset[seen]++;
        end
        enter_reset();
        mounted = 1'b0;
        if (index % 2 == 0) begin
          // a shutdown in the first cycle after reset
          power_fail = 1'b0;
          mounted = 1'b1;
          leave_reset();
          @(posedge clk);
          @(negedge clk);
          cov_first_cycle++;
          request_shutdown();
          if (!dump_active) begin
            error("shutdown in the first cycle after reset did not start a dump");
          end
          finish_dump(final_phase);
          expect_final(final_phase, PHASE_DONE);
        end else begin
          // power-fail held across reset latches again and, unmounted, starts nothing
          power_fail = 1'b1;
          leave_reset();
          @(posedge clk);
          @(negedge clk);
          cov_first_cycle++;
          cycles(filter_length() + 4);
          if (!pf_latched || dump_active) begin
            error($sformatf(
                  "power-fail across reset: latched %b, dump_active %b (unmounted)",
                  pf_latched,
                  dump_active
                  ));
          end
        end
      end

      K_FILTER: begin
        int length;
        int shorts;
        realtime width;
        start_trial(chance(50));
        length = filter_length();
        // short pulses first, then in even rounds pulses between the two limits, which may latch
        shorts = (length >= 2) ? 6 : 0;
        for (int k = 0; k < shorts + ((target % 2 == 0) ? 4 : 0) && !pf_latched; k++) begin
          bit is_short;
          is_short = k < shorts;
          if (is_short) begin
            width = (length - 1) * PERIOD * ($urandom_range(97, 3) / 100.0);
          end else begin
            width = ((length - 1) + $urandom_range(400) / 100.0) * PERIOD;
          end
          @(negedge clk);
          cut_power();
          edge_clear_delay(width);
          power_fail = 1'b0;
          cycles(length + PULSE_WINDOW);
          if (is_short && !pf_latched) begin
            cov_short_pulses++;
          end
        end
        if (!pf_latched) begin
          @(negedge clk);
          cut_power();
          #((length + 3 + $urandom_range(5)) * PERIOD + 0.5);
          cycles(2);
          if (!pf_latched) begin
            error($sformatf("long level did not latch (filter %0d)", length));
          end
          cov_long_levels++;
        end
        if (mounted) begin
          finish_dump(final_phase);
          expect_final(final_phase, PHASE_DONE);
        end else if (dump_active) begin
          error("power-fail while unmounted started a dump");
        end
      end

      K_UNMOUNTED: begin
        start_trial(1'b0);
        run_traffic();
        @(negedge clk);
        cut_power();
        cycles(filter_length() + 8);
        request_shutdown();
        cycles(8);
        if (!pf_latched || dump_active || dump_phase != PHASE_IDLE) begin
          error("power-fail while unmounted: expected a latch and no dump");
        end
      end

      K_SECOND_ERROR: begin
        start_trial(1'b1);
        log_delay_min = 6;
        run_traffic();
        @(negedge clk);
        pulse_dram_error();
        cycles($urandom_range(40, 2));
        begin_dump(1'b0);
        wait_phase((target > PHASE_COMMIT) ? $urandom_range(PHASE_COMMIT, PHASE_DRAIN) : target,
                   seen);
        if (seen >= PHASE_DRAIN && seen <= PHASE_COMMIT) begin
          pulse_dram_error();
          finish_dump(final_phase);
          expect_final(final_phase, PHASE_FAILED);
        end else begin
          finish_dump(final_phase);
        end
      end

      K_FIRST_ERROR: begin
        start_trial(1'b1);
        log_delay_min = 6;
        run_traffic();
        begin_dump(by_power_fail);
        wait_phase((target > PHASE_COMMIT) ? PHASE_DRAIN : target, seen);
        if (seen >= PHASE_DRAIN && seen <= PHASE_COMMIT) begin
          pulse_dram_error();
          if (index % 2 == 1 && dump_phase < PHASE_COMMIT) begin
            wait_phase(dump_phase + 1, seen);
            if (seen >= PHASE_DRAIN && seen <= PHASE_COMMIT) begin
              pulse_dram_error();
              finish_dump(final_phase);
              expect_final(final_phase, PHASE_FAILED);
            end else begin
              finish_dump(final_phase);
            end
          end else begin
            finish_dump(final_phase);
            expect_final(final_phase, PHASE_DONE);
          end
        end else begin
          finish_dump(final_phase);
        end
      end

      K_LOG_STOP: begin
        start_trial(1'b1);
        log_delay_min = 6;
        run_traffic();
        begin_dump(by_power_fail);
        wait_phase((target > PHASE_COMMIT) ? $urandom_range(PHASE_COMMIT, PHASE_DRAIN) : target,
                   seen);
        if (seen >= PHASE_DRAIN && seen <= PHASE_COMMIT) begin
          log_stopped = 1'b1;
          finish_dump(final_phase);
          expect_final(final_phase, PHASE_FAILED);
          if (seen < PHASE_COMMIT && commit_requested) begin
            error("commit requested after the log stopped");
          end
        end else begin
          finish_dump(final_phase);
        end
      end

      K_LOG_STOPPED_BEFORE: begin
        start_trial(1'b1);
        run_traffic();
        log_stopped = 1'b1;
        cycles($urandom_range(1, 20));
        begin_dump(by_power_fail);
        finish_dump(final_phase);
        expect_final(final_phase, PHASE_FAILED);
        if (work_requested) begin
          error("a dump that started with the log stopped asked for work");
        end
        cov_stopped_before++;
      end

      default: begin
      end
    endcase
  endtask

  function automatic void require(int count, string what);
    if (count == 0) begin
      error($sformatf("never covered: %s", what));
    end
  endfunction

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_dump: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  initial begin
    clear_checker();
    cycles(3);
    for (int i = 0; i < TRIALS && errors <= MAX_ERRORS; i++) begin
      run_trial(i);
    end
    enter_reset();

    require(cov_start_power_fail, "dump started by power-fail");
    require(cov_latches, "power-fail latch set");
    require(cov_start_shutdown, "dump started by shutdown");
    require(cov_written, "summary written");
    require(cov_skipped, "summary skipped");
    require(cov_equal, "summary decision at equal estimate and debt");
    require(cov_failed, "failed dump");
    require(cov_stopped_before, "dump started with the log already stopped");
    require(cov_done, "finished dump");
    require(cov_level_checks, "power-fail level held past the filter");
    require(cov_short_pulses, "power-fail pulse shorter than the filter");
    require(cov_long_levels, "filter trial ending in a long level");
    require(cov_first_cycle, "access in the first cycle after reset");
    require(cov_same_edge, "shutdown at the edge that sets the latch");
    require(dump_program_fails, "program failure during a dump");
    require(cov_units, "units committed by a dump");
    for (int p = PHASE_DRAIN; p <= PHASE_DONE; p++) begin
      require(cov_cut[p], $sformatf("power-fail during a shutdown dump in phase %0d", p));
    end
    for (int p = PHASE_DRAIN; p <= PHASE_DONE; p++) begin
      require(cov_reset[p], $sformatf("reset in phase %0d", p));
    end

    if (errors == 0) begin
      $display("PASS tb_dump: %0d trials, %0d dumps done, %0d failed", TRIALS, cov_done,
               cov_failed);
      $display("  summary %0d written, %0d skipped (%0d at equal values)", cov_written,
               cov_skipped, cov_equal);
      $display("  %0d short power-fail pulses, %0d program failures in dumps", cov_short_pulses,
               dump_program_fails);
      $finish;
    end else begin
      $display("FAIL tb_dump: %0d errors", errors);
      $fatal(1, "tb_dump failed");
    end
  end

endmodule
