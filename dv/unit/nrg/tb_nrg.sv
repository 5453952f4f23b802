module tb_nrg;
  import ppl_pkg::*;
  import ppl_nrg_pkg::*;

  localparam ppl_cfg_t Cfg = PPL_CFG_TEST;
  localparam int unsigned ENERGY_W = ppl_nrg_pkg::ENERGY_W;
  localparam real CLOCK_NS = 3.125;
  localparam real CLOCK_S = CLOCK_NS * 1.0e-9;
  localparam real Q32 = 4294967296.0;
  localparam real Q48 = 281474976710656.0;
  localparam longint WATCHDOG = 4000000;
  localparam int EVENT_LATENCY = 6;
  localparam int CLASSES = 5;
  localparam int BUFFER_STREAMS = 8;
  localparam int PAGE_RECORDS = 4092;
  localparam int MAX_ERRORS = 20;
  localparam int HOLD = 24;

  // the health test and every-code settings
  localparam real NOMINAL_CAP = 2.2e-3;
  localparam int unsigned LSB_35V = 32'd36700160;
  localparam int unsigned LSB_12V = 32'd12582912;
  localparam int VMIN_35V = 1404;
  localparam int VMIN_12V = 1707;
  localparam int THRESH_HIGH = 3900;
  localparam int THRESH_LOW = 3840;
  localparam real LOAD_AMPS = 4.0;

  import "DPI-C" function longint unsigned ppl_energy_units(
    input int unsigned cap_q32,
    input int unsigned lsb_q32,
    input int vmin_code,
    input int code
  );
  import "DPI-C" function int ppl_energy_check(
    input longint unsigned estimate,
    input int unsigned cap_q32,
    input int unsigned lsb_q32,
    input int vmin_code,
    input int code
  );
  import "DPI-C" function real ppl_energy_error(
    input longint unsigned estimate,
    input int unsigned cap_q32,
    input int unsigned lsb_q32,
    input int vmin_code,
    input int code
  );
  import "DPI-C" function real ppl_cap_measured(
    input real current_amps,
    input real seconds,
    input real volts_high,
    input real volts_low
  );

  // clock, reset and the unit
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(CLOCK_NS / 2.0) clk = !clk;

  nrg_regs_t regs;
  logic adc_valid;
  logic [ADC_W-1:0] adc_code;
  logic [REQUESTERS-1:0] req_valid;
  logic [REQUESTERS-1:0][2:0] req_kind;
  logic [REQUESTERS-1:0][AMOUNT_W-1:0] req_amount;
  logic [STREAM_W-1:0] cmd_stream;
  logic [REQUESTERS-1:0] req_gnt;
  logic stripe_valid;
  logic [STREAM_W-1:0] stripe_stream;
  logic [LIVE_W-1:0] stripe_live;
  logic drop_valid;
  logic [STREAM_W-1:0] drop_stream;
  logic return_valid;
  logic [STREAM_W-1:0] return_stream;
  logic [LIVE_W-1:0] return_count;
  logic close_req_valid;
  logic [STREAM_W-1:0] close_req_stream;
  logic [LIVE_W-1:0] close_req_live;
  logic close_gnt;
  logic [FLASH_LANES-1:0] issue_valid;
  logic [FLASH_LANES-1:0][CLASS_W-1:0] issue_class;
  logic [FLASH_LANES-1:0] done_valid;
  logic [FLASH_LANES-1:0][CLASS_W-1:0] done_class;
  logic rec_valid;
  logic page_valid;
  logic [PAGE_RECORDS_W-1:0] page_records;
  logic [DROP_SOURCES-1:0] rec_drop_valid;
  logic [DROP_SOURCES-1:0][DROP_COUNT_W-1:0] rec_drop_count;
  logic read_skip_valid;
  logic gc_drop_valid;
  logic ht_start;
  logic dump_active;
  logic pf_latched;
  logic [ENERGY_W-1:0] estimate;
  logic [ENERGY_W-1:0] debt;
  logic [ENERGY_W-1:0] ceiling;
  logic energy_low;
  logic energy_low_before = 1'b0;
  logic [ADC_W-1:0] adc_last;
  logic [ADC_W-1:0] adc_code_used;
  logic [REQUESTERS-1:0] adm_held_event;
  nrg_ht_status_t ht_status;
  logic [31:0] ht_cap_measured;
  logic [31:0] ht_cycles;
  logic ht_done_event;
  logic cap_write;
  logic holdup_load_en;

  ppl_nrg #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .adc_valid(adc_valid),
      .adc_code(adc_code),
      .cmd_adm_req_valid(req_valid[REQ_CMD]),
      .cmd_adm_req_kind(req_kind[REQ_CMD]),
      .cmd_adm_req_amount(req_amount[REQ_CMD]),
      .cmd_adm_req_stream(cmd_stream),
      .cmd_adm_gnt(req_gnt[REQ_CMD]),
      .gc_adm_req_valid(req_valid[REQ_GC]),
      .gc_adm_req_kind(req_kind[REQ_GC]),
      .gc_adm_req_amount(req_amount[REQ_GC]),
      .gc_adm_gnt(req_gnt[REQ_GC]),
      .blk_adm_req_valid(req_valid[REQ_BLK]),
      .blk_adm_req_kind(req_kind[REQ_BLK]),
      .blk_adm_req_amount(req_amount[REQ_BLK]),
      .blk_adm_gnt(req_gnt[REQ_BLK]),
      .nrg_stripe_valid(stripe_valid),
      .nrg_stripe_stream(stripe_stream),
      .nrg_stripe_live(stripe_live),
      .nrg_drop_valid(drop_valid),
      .nrg_drop_stream(drop_stream),
      .nrg_return_valid(return_valid),
      .nrg_return_stream(return_stream),
      .nrg_return_count(return_count),
      .close_req_valid(close_req_valid),
      .close_req_stream(close_req_stream),
      .close_req_live(close_req_live),
      .close_gnt(close_gnt),
      .nrg_issue_valid(issue_valid),
      .nrg_issue_class(issue_class),
      .nrg_done_valid(done_valid),
      .nrg_done_class(done_class),
      .nrg_rec_valid(rec_valid),
      .nrg_page_valid(page_valid),
      .nrg_page_records(page_records),
      .rec_drop_valid(rec_drop_valid),
      .rec_drop_count(rec_drop_count),
      .read_skip_valid(read_skip_valid),
      .gc_drop_valid(gc_drop_valid),
      .ht_start(ht_start),
      .dump_active(dump_active),
      .pf_latched(pf_latched),
      .estimate(estimate),
      .debt(debt),
      .ceiling(ceiling),
      .energy_low(energy_low),
      .adc_last(adc_last),
      .adc_code_used(adc_code_used),
      .adm_held_event(adm_held_event),
      .ht_status(ht_status),
      .ht_cap_measured(ht_cap_measured),
      .ht_cycles(ht_cycles),
      .ht_done_event(ht_done_event),
      .cap_write(cap_write),
      .holdup_load_en(holdup_load_en)
  );

  // bookkeeping
  longint cycle = 0;
  int errors = 0;
  longint checks = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "tb_nrg: too many errors");
    end
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // reference counts of the debt, written from the debt formula of the specification
  typedef struct {
    longint ops[CLASSES];
    longint buffered[BUFFER_STREAMS];
    longint closed;
    longint records;
  } counts_t;

  typedef struct {
    longint stamp;
    longint ops_add[CLASSES];
    longint ops_remove[CLASSES];
    longint buffered_add[BUFFER_STREAMS];
    longint buffered_remove[BUFFER_STREAMS];
    longint closed_add;
    longint closed_remove;
    longint records_add;
    longint records_remove;
  } change_t;

  counts_t applied;
  counts_t promised;
  change_t pending  [$];

  function automatic longint ceil_div(longint value, longint divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic longint class_cost_of(nrg_regs_t r, int k);
    case (k)
      NCOST_TLC_PROG: return longint'(r.cost_tlc_prog);
      NCOST_SLC_PROG: return longint'(r.cost_slc_prog);
      NCOST_READ: return longint'(r.cost_read);
      NCOST_ERASE: return longint'(r.cost_erase);
      default: return longint'(r.cost_log_page);
    endcase
  endfunction

  function automatic longint stripe_cost_of(nrg_regs_t r);
    return (r.cost_tlc_prog > r.cost_slc_prog) ? longint'(r.cost_tlc_prog) : longint'(r.cost_slc_prog);
  endfunction

  // DEBT / 256, in units of 2^-32 J, with the costs of a register set
  function automatic longint debt_units_of(counts_t c, nrg_regs_t r);
    longint stripe;
    longint total;
    stripe = stripe_cost_of(r);
    total  = longint'(r.cost_fixed) + 2 * stripe + longint'(r.cost_log_page);
    for (int k = 0; k < CLASSES; k++) begin
      total += c.ops[k] * class_cost_of(r, k);
    end
    for (int s = 0; s < BUFFER_STREAMS; s++) begin
      total += ceil_div(c.buffered[s], 16) * stripe;
    end
    total += c.closed * stripe;
    total += ceil_div(c.records, PAGE_RECORDS) * longint'(r.cost_log_page);
    return total;
  endfunction

  function automatic longint class_cost(int k);
    return class_cost_of(regs, k);
  endfunction

  function automatic longint stripe_cost();
    return stripe_cost_of(regs);
  endfunction

  function automatic longint debt_units(counts_t c);
    return debt_units_of(c, regs);
  endfunction

  function automatic longint debt_register(longint value);
    if (value >= (longint'(1) << 40)) begin
      return (longint'(1) << 48) - 1;
    end
    return value * 256;
  endfunction

  function automatic void clear_counts(ref counts_t c);
    for (int k = 0; k < CLASSES; k++) c.ops[k] = 0;
    for (int s = 0; s < BUFFER_STREAMS; s++) c.buffered[s] = 0;
    c.closed  = 0;
    c.records = 0;
  endfunction

  function automatic void clear_change(ref change_t c);
    c.stamp = 0;
    for (int k = 0; k < CLASSES; k++) begin
      c.ops_add[k] = 0;
      c.ops_remove[k] = 0;
    end
    for (int s = 0; s < BUFFER_STREAMS; s++) begin
      c.buffered_add[s] = 0;
      c.buffered_remove[s] = 0;
    end
    c.closed_add = 0;
    c.closed_remove = 0;
    c.records_add = 0;
    c.records_remove = 0;
  endfunction

  function automatic void apply_change(ref counts_t c, input change_t d);
    for (int k = 0; k < CLASSES; k++) c.ops[k] += d.ops_add[k] - d.ops_remove[k];
    for (int s = 0; s < BUFFER_STREAMS; s++)
    c.buffered[s] += d.buffered_add[s] - d.buffered_remove[s];
    c.closed += d.closed_add - d.closed_remove;
    c.records += d.records_add - d.records_remove;
  endfunction

  // what a granted step adds, from the cost table of the specification
  function automatic change_t step_change(int kind, int amount, int stream);
    change_t d;
    clear_change(d);
    case (kind)
      ADM_HOST_WRITE: begin
        d.buffered_add[stream] = 1;
        d.records_add = 1;
      end
      ADM_TRIM_CHUNK: d.records_add = amount;
      ADM_HOST_READ, ADM_GC_READ: d.ops_add[NCOST_READ] = 1;
      ADM_GC_PROGRAM: begin
        d.ops_add[NCOST_TLC_PROG] = 1;
        d.records_add = 16;
      end
      default: d.ops_add[NCOST_ERASE] = 1;
    endcase
    return d;
  endfunction

  // a grant withdrawn at its pulse takes out again what the step added
  function automatic change_t withdraw_change(int kind, int amount, int stream);
    change_t added;
    change_t d;
    added = step_change(kind, amount, stream);
    clear_change(d);
    for (int k = 0; k < CLASSES; k++) d.ops_remove[k] = added.ops_add[k];
    for (int s = 0; s < BUFFER_STREAMS; s++) d.buffered_remove[s] = added.buffered_add[s];
    d.records_remove = added.records_add;
    return d;
  endfunction

  // a stripe close takes its live units out of the stream and counts one closed stripe
  function automatic change_t close_change(int stream, int live);
    change_t d;
    clear_change(d);
    d.buffered_remove[stream] = live;
    d.closed_add = 1;
    return d;
  endfunction

  // requesters
  typedef struct {
    bit active;
    int kind;
    int amount;
    int stream;
    longint since;
  } request_t;

  request_t requests[REQUESTERS];

  // stripe close requests of the write buffer, and the closed stripes whose header may follow
  bit close_active = 1'b0;
  int close_stream = 0;
  int close_live = 0;
  bit close_granted = 1'b0;
  longint headers_owed = 0;
  longint close_grants = 0;
  longint close_raising_grants = 0;
  longint close_dump_grants = 0;
  longint close_held_cycles = 0;
  longint last_return = -100;
  longint return_before = -100;
  longint close_return_waits = 0;
  int rr_next = 0;
  bit alive = 1'b0;
  int granted = -1;

  // The unit registers every request and close as it arrives, decides on the registered copy and
  // sends the grant one cycle after the decision. These mirror the registers.
  request_t seen[REQUESTERS];
  bit seen_close = 1'b0;
  int seen_close_stream = 0;
  int seen_close_live = 0;
  bit seen_dump = 1'b0;
  bit [REQUESTERS-1:0] pulse_expected = '0;
  bit [REQUESTERS-1:0] pulse_expected_next = '0;
  bit close_pulse_next = 1'b0;
  bit [REQUESTERS-1:0] after_pulse = '0;
  bit close_pulse_expected = 1'b0;
  bit close_after_pulse = 1'b0;
  bit [REQUESTERS-1:0] waiting = '0;
  bit [REQUESTERS-1:0] held_expected = '0;
  bit [ADC_W-1:0] code_expected = '0;
  bit load_seen = 1'b0;
  bit low_expected = 1'b0;

  // admission holds after a new ceiling or cost value, over the decision cycles in this range
  longint hold_begin = -1;
  longint hold_end = -1;
  longint hold_cycles = 0;
  longint fresh_checks = 0;

  function automatic void add_hold(longint first, longint last);
    if (first <= hold_end + 1 && last >= hold_begin) begin
      if (first < hold_begin) hold_begin = first;
      if (last > hold_end) hold_end = last;
    end else begin
      hold_begin = first;
      hold_end   = last;
    end
  endfunction

  function automatic bit held_now();
    return cycle >= hold_begin && cycle <= hold_end;
  endfunction

  // requests that a dump withdraws in the cycle of their pulse
  bit [REQUESTERS-1:0] withdrawn = '0;
  request_t withdrawn_request[REQUESTERS];
  int withdraw_percent = 0;
  longint withdraws = 0;

  // the registers whose change holds admission
  function automatic bit ceiling_fields_differ(nrg_regs_t a, nrg_regs_t b);
    return a.cap != b.cap || a.adc_lsb != b.adc_lsb || a.vmin != b.vmin || a.headroom != b.headroom
        || a.erase_margin != b.erase_margin || a.ht_thresh_low != b.ht_thresh_low
        || a.ht_margin != b.ht_margin || a.cost_tlc_prog != b.cost_tlc_prog
        || a.cost_slc_prog != b.cost_slc_prog || a.cost_read != b.cost_read
        || a.cost_erase != b.cost_erase || a.cost_log_page != b.cost_log_page
        || a.cost_fixed != b.cost_fixed;
  endfunction
  longint grants[REQUESTERS];
  longint held_cycles = 0;
  longint low_cycles = 0;
  longint low_events = 0;
  longint held_events = 0;

  // window reference, and the unit's copy of the registers
  nrg_regs_t regs_seen = '0;
  int window_count = 0;
  int window_min = 0;
  int last_min = 0;
  bit last_valid = 1'b0;
  int last_sample = 0;
  longint code_changed = 0;
  longint regs_changed = 0;
  longint reset_released = 0;

  function automatic void window_reset();
    window_count = 0;
    window_min = 0;
    last_min = 0;
    last_valid = 1'b0;
    last_sample = 0;
  endfunction

  function automatic int window_code();
    int code;
    if (!last_valid) return 0;
    code = last_min;
    if (window_count != 0 && window_min < code) code = window_min;
    return code;
  endfunction

  function automatic void window_sample(int code);
    int size;
    int smallest;
    size = (regs_seen.adc_window == 0) ? 1 : int'(regs_seen.adc_window);
    smallest = (window_count == 0 || code < window_min) ? code : window_min;
    last_sample = code;
    if (window_count + 1 >= size) begin
      window_count = 0;
      last_min = smallest;
      last_valid = 1'b1;
    end else begin
      window_count++;
      window_min = smallest;
    end
  endfunction

  // stimulus state
  bit traffic = 1'b0;
  bit raising_events = 1'b1;
  int falling_percent = 6;
  int request_percent = 20;
  int forced_code = 0;
  bit forced_adc = 1'b1;
  int forced_gap = 1;
  int gap_left = 0;
  bit cap_model = 1'b0;
  real cap_farads = NOMINAL_CAP;
  real volts = 0.0;
  real true_amps = LOAD_AMPS;
  int sample_gap_min = 16;
  int sample_gap_max = 40;
  int reset_cycles = 0;
  bit start_pulse = 1'b0;
  int burst_cycles = 0;
  bit cap_written = 1'b0;
  bit in_reset = 1'b1;
  bit keep_requests = 1'b0;

  // history of outputs for the delayed checks
  longint estimate_history[8];
  longint exact_history[16];
  int reset_samples = 0;
  bit busy_history[8];
  longint debt_model_before = 0;
  longint debt_model_older = 0;

  // health test reference
  bit ht_timing = 1'b0;
  bit ht_timed = 1'b0;
  longint ht_high_cycle = 0;
  longint ht_last_sample = 0;
  longint ht_longest_gap = 0;
  longint ht_expected_cycles = 0;
  int ht_done_count = 0;
  int cap_write_count = 0;

  function automatic void drive_idle();
    adc_valid = 1'b0;
    adc_code = '0;
    req_valid = '0;
    req_kind = '0;
    req_amount = '0;
    cmd_stream = '0;
    stripe_valid = 1'b0;
    stripe_stream = '0;
    stripe_live = '0;
    drop_valid = 1'b0;
    drop_stream = '0;
    return_valid = 1'b0;
    return_stream = '0;
    return_count = '0;
    close_req_valid = 1'b0;
    close_req_stream = '0;
    close_req_live = '0;
    issue_valid = '0;
    issue_class = '0;
    done_valid = '0;
    done_class = '0;
    rec_valid = 1'b0;
    page_valid = 1'b0;
    page_records = '0;
    rec_drop_valid = '0;
    rec_drop_count = '0;
    read_skip_valid = 1'b0;
    gc_drop_valid = 1'b0;
    ht_start = 1'b0;
  endfunction

  // checks of one cycle, made in its second half
  function automatic void check_cycle();
    longint ceiling_units;
    longint debt_now;
    bit hold;
    bit [REQUESTERS-1:0] eligible;
    bit [REQUESTERS-1:0] expected;
    bit [REQUESTERS-1:0] candidate;
    int code_now;

    // a measured capacitance holds admission from the cycle of its write
    if (cap_write) add_hold(cycle, cycle + HOLD - 1);

    code_now = window_code();
    expect_true(
        adc_code_used == code_expected, $sformatf(
        "code used %0d, window reference of the cycle before %0d", adc_code_used, code_expected));
    code_expected = ADC_W'(code_now);
    expect_true(adc_last == ADC_W'(last_sample), $sformatf(
                "last sample %0d, expected %0d", adc_last, last_sample));

    // estimate exact once the code and registers have been steady for eight cycles
    if (cycle - code_changed >= 8 && cycle - regs_changed >= 10 && cycle - reset_released >= 10) begin
      longint unsigned exact;
      exact = ppl_energy_units(regs.cap, regs.adc_lsb, int'(regs.vmin), code_now);
      expect_true(estimate == ENERGY_W'(exact), $sformatf(
                  "estimate %0d, exact %0d at code %0d", estimate, exact, code_now));
    end

    // With the registers steady, the estimate is never above the exact value of a code it may
    // still show, those of the last twelve cycles. After reset the code is 0 until a window
    // completes, so the estimate is zero from the first cycle.
    exact_history[cycle%16] =
        longint'(ppl_energy_units(regs.cap, regs.adc_lsb, int'(regs.vmin), code_now));
    if (cycle - regs_changed >= 12) begin
      longint bound;
      bound = 0;
      for (int back = 0; back < 12; back++) begin
        int slot;
        slot = int'(((cycle - back) % 16 + 16) % 16);
        if (exact_history[slot] > bound) bound = exact_history[slot];
      end
      expect_true(longint'(estimate) <= bound, $sformatf(
                  "estimate %0d above every exact value of the last 12 cycles (%0d), %0d after reset",
                  estimate,
                  bound,
                  cycle - reset_released
                  ));
    end

    // debt two cycles after the counts
    if (cycle - regs_changed >= 6 && cycle - reset_released >= 6) begin
      expect_true(longint'(debt) == debt_register(debt_model_older), $sformatf(
                  "debt %0d, reference %0d", debt, debt_register(debt_model_older)));
    end

    // right after reset the debt rises from zero to the value of the registers, never above it
    if (cycle - reset_released < 6 && regs_changed < reset_released) begin
      expect_true(longint'(debt) <= debt_register(debt_model_older), $sformatf(
                  "debt %0d above its reference %0d %0d cycles after reset",
                  debt,
                  debt_register(
                      debt_model_older
                  ),
                  cycle - reset_released
                  ));
    end

    // ceiling five cycles after the estimate
    if (cycle - regs_changed >= 16 && cycle - reset_released >= 9) begin
      longint past_estimate;
      longint expected_ceiling;
      past_estimate = estimate_history[(cycle-5)%8];
      expected_ceiling = (past_estimate * longint'(regs.headroom)) >> 16;
      if (busy_history[(cycle-4)%8]) begin
        longint low_energy;
        longint bound;
        low_energy = longint
            '(ppl_energy_units(regs.cap, regs.adc_lsb, int'(regs.vmin), int'(regs.ht_thresh_low)));
        bound = low_energy - longint'(regs.ht_margin) * 256;
        if (bound < 0) bound = 0;
        if (bound < expected_ceiling) expected_ceiling = bound;
      end
      expect_true(longint'(ceiling) == expected_ceiling, $sformatf(
                  "ceiling %0d, expected %0d", ceiling, expected_ceiling));
    end
    estimate_history[cycle%8] = longint'(estimate);
    busy_history[cycle%8] = ht_status.busy;

    // low energy is the comparison of the two registers, one cycle later
    expect_true(energy_low == low_expected,
                "energy_low differs from ESTIMATE < DEBT of the cycle before");
    low_expected = estimate < debt;
    hold = energy_low;
    if (energy_low && !energy_low_before) low_events++;
    energy_low_before = energy_low;
    if (hold) low_cycles++;

    // the pulses of this cycle are the decisions of the cycle before
    if (cycle >= 497085 && cycle <= 497097)
      $display(
          cycle,
          dut.u_admit.hold,
          dut.u_admit.hold_count_q,
          dut.u_admit.ceiling_change,
          dut.u_admit.cap_write,
          dut.u_admit.fits,
          dut.u_admit.eligible,
          dut.u_admit.candidate,
          dut.u_admit.energy_low,
          dut.u_admit.limit_index[1],
          dut.u_admit.debt_base,
          dut.u_admit.debt_pending_step,
          dut.u_admit.debt_pending_linear,
          dut.u_admit.limit[dut.u_admit.limit_index[1]],
          ceiling,
          held_now(),
          hold_begin,
          hold_end,
          pulse_expected,
          req_gnt,
          regs_changed,
          debt_units_of(
              applied, regs_seen
          ),
          longint'(ceiling) >> 8,
          seen[1].kind,
          seen[1].active
      );
    expect_true(req_gnt == pulse_expected, $sformatf(
                "grant pulses %b, decided the cycle before %b", req_gnt, pulse_expected));
    expect_true(close_gnt == close_pulse_expected, $sformatf(
                "close pulse %0d, decided the cycle before %0d", close_gnt, close_pulse_expected));
    expect_true(adm_held_event == held_expected, $sformatf(
                "held events %b, expected %b", adm_held_event, held_expected));
    for (int r = 0; r < REQUESTERS; r++) begin
      if (adm_held_event[r]) held_events++;
    end

    // each decision against the rule, on the requests as the unit registered them
    // a decision in the cycle of a register write still uses the values of the cycle before
    ceiling_units = longint'(ceiling) >> 8;
    debt_now = debt_units_of(applied, regs_seen);
    if (held_now()) hold_cycles++;
    for (int r = 0; r < REQUESTERS; r++) begin
      eligible[r]  = 1'b0;
      candidate[r] = seen[r].active && !pulse_expected[r] && !after_pulse[r];
      if (candidate[r] && alive && !hold && !held_now()) begin
        counts_t after;
        longint  cost;
        longint  margin;
        after = applied;
        apply_change(after, step_change(seen[r].kind, seen[r].amount, seen[r].stream));
        cost = debt_units_of(after, regs_seen) - debt_now;
        margin = (seen[r].kind == ADM_ERASE) ? longint'(regs_seen.erase_margin) : 0;
        eligible[r] = debt_now + cost + margin <= ceiling_units;
      end
    end
    // a close that raises the debt passes admission outside a dump, and goes ahead of the others
    close_granted = 1'b0;
    if (seen_close && !close_pulse_expected && !close_after_pulse && alive) begin
      counts_t after;
      longint  cost;
      bit      returning;
      longint  returned;
      after = applied;
      apply_change(after, close_change(seen_close_stream, seen_close_live));
      cost = debt_units_of(after, regs_seen) - debt_now;
      expect_true(cost == 0 || cost == stripe_cost_of(regs_seen), $sformatf(
                  "a close costs %0d, neither nothing nor a stripe", cost));
      // returned units still on their way in hold the close, since it may take them
      returned = (last_return < cycle) ? last_return : return_before;
      returning = cycle - returned >= 1 && cycle - returned < EVENT_LATENCY;
      close_granted = !returning && (seen_dump || cost == 0
          || (!hold && !held_now() && debt_now + cost <= ceiling_units));
      if (returning) close_return_waits++;
      if (close_granted && cost != 0 && !seen_dump) close_raising_grants++;
      if (close_granted && seen_dump) close_dump_grants++;
    end
    if (close_active && !close_granted) close_held_cycles++;
    expected = '0;
    for (int i = 0; i < REQUESTERS; i++) begin
      int r;
      r = (rr_next + i) % REQUESTERS;
      if (expected == '0 && eligible[r] && !close_granted) expected[r] = 1'b1;
    end
    // With the code steady, a decision after a register write is judged against the ceiling of
    // the new registers, computed here from the model.
    if (expected != '0 && cycle - code_changed >= 16 && cycle > regs_changed
        && cycle - reset_released >= 30) begin
      longint fresh;
      counts_t after;
      int r;
      r = 0;
      for (int i = 0; i < REQUESTERS; i++) if (expected[i]) r = i;
      fresh = (longint'(ppl_energy_units(regs.cap, regs.adc_lsb, int'(regs.vmin), code_now)) *
               longint'(regs.headroom)) >> 16;
      after = applied;
      apply_change(after, step_change(seen[r].kind, seen[r].amount, seen[r].stream));
      expect_true(debt_units(after) <= fresh >> 8, $sformatf(
                  "grant to %0d takes the debt to %0d, above the ceiling %0d of the registers",
                  r,
                  debt_units(
                      after
                  ),
                  fresh >> 8
                  ));
      fresh_checks++;
    end
    granted = -1;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (expected[r]) granted = r;
      if (requests[r].active && !req_gnt[r]) held_cycles++;
    end
    held_expected = candidate & ~expected & ~waiting;
    waiting = candidate & ~expected;
    pulse_expected_next = expected;
    close_pulse_next = close_granted;

    // health test load
    // HT_STATUS is registered once more than the load
    expect_true(!load_seen || ht_status.phase inside {3'd2, 3'd3},
                "holdup_load_en outside the timed phases");
    load_seen = holdup_load_en;
    if (ht_done_event) ht_done_count++;
    if (cap_write) begin
      cap_write_count++;
      cap_written = 1'b1;
    end
  endfunction

  // model update at a clock edge, for the cycle that just ended
  function automatic void update_model();
    debt_model_older  = debt_model_before;
    debt_model_before = debt_units(applied);
    // a decision changes the counts at once, and its requester lets go after the pulse
    if (close_granted) begin
      apply_change(applied, close_change(seen_close_stream, seen_close_live));
      close_granted = 1'b0;
      headers_owed++;
      close_grants++;
    end
    if (close_pulse_expected) begin
      close_active = 1'b0;
    end
    if (granted >= 0) begin
      apply_change(applied, step_change(
                   seen[granted].kind, seen[granted].amount, seen[granted].stream));
      apply_change(promised, step_change(
                   seen[granted].kind, seen[granted].amount, seen[granted].stream));
      grants[granted]++;
      rr_next = (granted + 1) % REQUESTERS;
      granted = -1;
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      if (pulse_expected[r]) requests[r].active = 1'b0;
    end
    after_pulse = pulse_expected;
    pulse_expected = pulse_expected_next;
    close_after_pulse = close_pulse_expected;
    close_pulse_expected = close_pulse_next;
    pulse_expected_next = '0;
    close_pulse_next = 1'b0;
    while (pending.size() > 0 && pending[0].stamp <= cycle - EVENT_LATENCY) begin
      apply_change(applied, pending.pop_front());
    end
    for (int k = 0; k < CLASSES; k++) begin
      if (applied.ops[k] < 0) fail($sformatf("reference count of class %0d below zero", k));
    end
    if (!in_reset) alive = 1'b1;
  endfunction

  // stimulus of one cycle
  function automatic int pick(int low, int high);
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic void start_requests();
    if (!close_active && chance(falling_percent * 2 / 3)) begin
      int s;
      s = pick(0, BUFFER_STREAMS - 1);
      if (promised.buffered[s] > 0) begin
        close_active = 1'b1;
        close_stream = s;
        close_live   = pick(1, (promised.buffered[s] < 16) ? int'(promised.buffered[s]) : 16);
        promised.buffered[s] -= close_live;
      end
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      if (!requests[r].active && !withdrawn[r] && chance(request_percent)) begin
        requests[r].active = 1'b1;
        requests[r].since  = cycle;
        requests[r].stream = 0;
        requests[r].amount = 1;
        case (r)
          REQ_CMD: begin
            int choice;
            choice = pick(0, 9);
            if (choice < 6) begin
              requests[r].kind   = ADM_HOST_WRITE;
              requests[r].stream = pick(0, Cfg.host_streams - 1);
            end else if (choice < 8) begin
              requests[r].kind = ADM_HOST_READ;
            end else begin
              requests[r].kind   = ADM_TRIM_CHUNK;
              requests[r].amount = chance(70) ? pick(1, 64) : pick(1, PAGE_RECORDS);
            end
          end
          REQ_GC: begin
            requests[r].kind   = chance(60) ? ADM_GC_READ : ADM_GC_PROGRAM;
            requests[r].amount = pick(1, 16);
            requests[r].stream = STREAM_GC;
          end
          default: begin
            requests[r].kind = ADM_ERASE;
          end
        endcase
      end
    end
  endfunction

  function automatic void drive_requests();
    for (int r = 0; r < REQUESTERS; r++) begin
      req_valid[r]  = requests[r].active;
      req_kind[r]   = 3'(requests[r].kind);
      req_amount[r] = AMOUNT_W'(requests[r].amount);
    end
    cmd_stream = STREAM_W'(requests[REQ_CMD].stream);
    close_req_valid = close_active;
    close_req_stream = close_active ? STREAM_W'(close_stream) : '0;
    close_req_live = close_active ? LIVE_W'(close_live) : '0;
  endfunction

  function automatic void drive_events();
    change_t d;
    clear_change(d);
    d.stamp = cycle;

    // work reaching the flash scheduler without admission, and statuses returning
    for (int lane = 0; lane < FLASH_LANES; lane++) begin
      if (raising_events && chance(3)) begin
        int k;
        case (pick(
            0, 5
        ))
          0, 1: k = NCOST_TLC_PROG;
          2: k = NCOST_SLC_PROG;
          3, 4: k = NCOST_LOG_PAGE;
          default: k = pick(0, CLASSES - 1);
        endcase
        issue_valid[lane] = 1'b1;
        issue_class[lane] = CLASS_W'(k);
        d.ops_add[k]++;
        promised.ops[k]++;
      end
      if (chance(falling_percent)) begin
        int k;
        k = pick(0, CLASSES - 1);
        if (promised.ops[k] > 0) begin
          done_valid[lane] = 1'b1;
          done_class[lane] = CLASS_W'(k);
          d.ops_remove[k]++;
          promised.ops[k]--;
        end
      end
    end
    if (chance(falling_percent / 3) && promised.ops[NCOST_READ] > 0) begin
      read_skip_valid = 1'b1;
      d.ops_remove[NCOST_READ]++;
      promised.ops[NCOST_READ]--;
    end
    // a GC program let go in a dump
    if (chance(falling_percent / 4) && promised.ops[NCOST_TLC_PROG] > 0) begin
      gc_drop_valid = 1'b1;
      d.ops_remove[NCOST_TLC_PROG]++;
      promised.ops[NCOST_TLC_PROG]--;
    end

    // buffered units, and the headers of closed stripes
    if (chance(falling_percent * 2 / 3) && headers_owed > 0) begin
      stripe_valid = 1'b1;
      stripe_stream = STREAM_W'(pick(0, Cfg.host_streams - 1));
      stripe_live = LIVE_W'(pick(1, 16));
      d.closed_remove = 1;
      headers_owed--;
    end
    if (chance(falling_percent / 3)) begin
      int s;
      s = pick(0, BUFFER_STREAMS - 1);
      if (promised.buffered[s] > 0 && promised.records > 0) begin
        drop_valid  = 1'b1;
        drop_stream = STREAM_W'(s);
        d.buffered_remove[s]++;
        d.records_remove++;
        promised.buffered[s]--;
        promised.records--;
      end
    end
    if (raising_events && chance(1)) begin
      int s;
      int count;
      s = pick(0, BUFFER_STREAMS - 1);
      count = pick(1, 16);
      return_valid = 1'b1;
      return_before = last_return;
      last_return = cycle;
      return_stream = STREAM_W'(s);
      return_count = LIVE_W'(count);
      d.buffered_add[s] += count;
      promised.buffered[s] += count;
    end

    // records
    if (raising_events && chance(4)) begin
      rec_valid = 1'b1;
      d.records_add++;
      promised.records++;
    end
    if (chance(falling_percent / 2) && promised.records > 0) begin
      int count;
      count = pick(1, (promised.records < PAGE_RECORDS) ? int'(promised.records) : PAGE_RECORDS);
      page_valid = 1'b1;
      page_records = PAGE_RECORDS_W'(count);
      d.records_remove += count;
      promised.records -= count;
    end
    for (int source = 0; source < DROP_SOURCES; source++) begin
      if (chance(falling_percent / 3) && promised.records > 0) begin
        int limit;
        int count;
        limit = chance(90) ? 20 : 20000;
        if (promised.records < limit) limit = int'(promised.records);
        count = pick(1, limit);
        rec_drop_valid[source] = 1'b1;
        rec_drop_count[source] = DROP_COUNT_W'(count);
        d.records_remove += count;
        promised.records -= count;
      end
    end
    pending.push_back(d);
  endfunction

  function automatic void drive_adc();
    if (cap_model) begin
      if (gap_left <= 0) begin
        int code;
        code = int'($floor(volts / (real'(regs.adc_lsb) / Q32)));
        if (code < 0) code = 0;
        if (code > 4095) code = 4095;
        adc_valid = 1'b1;
        adc_code  = ADC_W'(code);
        gap_left  = pick(sample_gap_min, sample_gap_max);
      end
      gap_left--;
    end else if (forced_adc) begin
      if (gap_left <= 0) begin
        adc_valid = 1'b1;
        adc_code  = ADC_W'(forced_code);
        gap_left  = forced_gap;
      end
      gap_left--;
    end
  endfunction

  // the reference of the health test timing, from the samples the unit sees
  function automatic void health_reference();
    if (!adc_valid) return;
    if (ht_timing) begin
      longint gap;
      gap = cycle - ht_last_sample;
      if (gap > ht_longest_gap) ht_longest_gap = gap;
      ht_last_sample = cycle;
      if (int'(adc_code) <= THRESH_LOW) begin
        ht_expected_cycles = (cycle - ht_high_cycle) - ht_longest_gap;
        ht_timing = 1'b0;
        ht_timed = 1'b1;
      end
    end else if (holdup_load_en && !ht_timed && int'(adc_code) <= THRESH_HIGH) begin
      ht_high_cycle  = cycle;
      ht_last_sample = cycle;
      ht_longest_gap = 0;
      if (int'(adc_code) <= THRESH_LOW) begin
        ht_expected_cycles = 0;
        ht_timed = 1'b1;
      end else begin
        ht_timing = 1'b1;
      end
    end
  endfunction

  // one clock cycle, with checks in its second half, then the edge, then new stimulus
  task automatic step();
    bit load_before;
    bit sample_valid;
    int sample_code;
    @(negedge clk);
    if (rst_n) begin
      check_cycle();
    end else begin
      expect_true(req_gnt == '0 && !holdup_load_en && !cap_write && !ht_done_event,
                  "outputs active in reset");
    end
    load_before  = holdup_load_en;
    sample_valid = adc_valid && rst_n;
    if (sample_valid) reset_samples++;
    sample_code = int'(adc_code);
    @(posedge clk);
    cycle++;

    // the unit takes the sample at this edge, with its copy of the registers of the cycle before
    if (sample_valid) begin
      int code_before;
      code_before = window_code();
      window_sample(sample_code);
      if (window_code() != code_before) code_changed = cycle;
    end
    regs_seen = rst_n ? regs : '0;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_nrg: watchdog expired at cycle %0d", cycle);
    end

    // the unit's border registers take what was driven in the cycle that ended
    for (int r = 0; r < REQUESTERS; r++) begin
      seen[r].active = rst_n && req_valid[r];
      seen[r].kind   = int'(req_kind[r]);
      seen[r].amount = int'(req_amount[r]);
      seen[r].stream = (r == REQ_CMD) ? int'(cmd_stream) : (r == REQ_GC) ? int'(STREAM_GC) : 0;
    end
    seen_close = rst_n && close_req_valid;
    seen_close_stream = int'(close_req_stream);
    seen_close_live = int'(close_req_live);
    seen_dump = rst_n && dump_active;
    #(0.2);
    if (!in_reset) begin
      update_model();
    end
    if (cap_model && load_before) begin
      volts -= true_amps * CLOCK_S / cap_farads;
    end

    // reset requests
    if (reset_cycles > 0) begin
      reset_cycles--;
      if (!in_reset) begin
        #(0.5);
        rst_n = 1'b0;
        in_reset = 1'b1;
        alive = 1'b0;
        clear_counts(applied);
        clear_counts(promised);
        pending.delete();
        withdrawn = '0;
        headers_owed = 0;
        last_return = -100;
        return_before = -100;
        close_granted = 1'b0;
        close_active = 1'b0;
        rr_next = 0;
        granted = -1;
        pulse_expected = '0;
        pulse_expected_next = '0;
        after_pulse = '0;
        close_pulse_expected = 1'b0;
        close_pulse_next = 1'b0;
        close_after_pulse = 1'b0;
        waiting = '0;
        held_expected = '0;
        code_expected = '0;
        low_expected = 1'b0;
        window_reset();
        code_changed = cycle;
        for (int i = 0; i < 16; i++) exact_history[i] = 0;
        if (!keep_requests) begin
          for (int r = 0; r < REQUESTERS; r++) requests[r].active = 1'b0;
        end
      end
    end else if (in_reset) begin
      rst_n = 1'b1;
      in_reset = 1'b0;
      reset_released = cycle;
      // the unit's copy of the registers leaves reset at zero, so the first edge sees a change
      if (ceiling_fields_differ(regs, '0)) add_hold(cycle + 1, cycle + HOLD);
      for (int r = 0; r < REQUESTERS; r++) requests[r].since = cycle;
      debt_model_before = debt_units(applied);
      debt_model_older  = debt_model_before;
    end

    // the register file takes a measured capacitance at the edge after the write
    if (cap_written) begin
      nrg_regs_t value;
      value = regs;
      value.cap = ht_cap_measured;
      set_regs(value);
      cap_written = 1'b0;
    end

    drive_idle();
    if (!in_reset) begin
      // the unit sees a withdrawn request one cycle after its pulse, as an event of this cycle
      for (int r = 0; r < REQUESTERS; r++) begin
        if (withdrawn[r]) begin
          change_t d;
          d = withdraw_change(withdrawn_request[r].kind, withdrawn_request[r].amount,
                              withdrawn_request[r].stream);
          d.stamp = cycle;
          pending.push_back(d);
          withdrawn[r] = 1'b0;
        end
      end
      for (int r = 0; r < REQUESTERS; r++) begin
        if (dump_active && pulse_expected[r] && requests[r].active && chance(
                withdraw_percent
            )) begin
          withdrawn_request[r] = requests[r];
          requests[r].active = 1'b0;
          withdrawn[r] = 1'b1;
          withdraws++;
          apply_change(promised, withdraw_change(
                       requests[r].kind, requests[r].amount, requests[r].stream));
        end
      end

      if (traffic) begin
        start_requests();
        drive_events();
      end
      if (burst_cycles > 0) begin
        change_t d;
        clear_change(d);
        d.stamp = cycle;
        issue_valid = '1;
        for (int lane = 0; lane < FLASH_LANES; lane++) issue_class[lane] = CLASS_W'(NCOST_TLC_PROG);
        d.ops_add[NCOST_TLC_PROG] = FLASH_LANES;
        promised.ops[NCOST_TLC_PROG] += FLASH_LANES;
        pending.push_back(d);
        burst_cycles--;
      end
      drive_adc();
      ht_start = start_pulse;
      start_pulse = 1'b0;
    end
    drive_requests();
    if (adc_valid) begin
      health_reference();
    end
  endtask

  // One process steps the model every cycle and the test waits for a number of steps. With a
  // single call site the step and everything it calls are compiled once, where a copy at each of
  // the test's calls made the C++ build of the testbench take over ten minutes.
  int steps_done = 0;

  initial begin : stepper
    forever begin
      step();
      steps_done++;
    end
  end

  task automatic run(int count);
    int target;
    target = steps_done + count;
    wait (steps_done >= target);
  endtask

  task automatic set_regs(nrg_regs_t value);
    if (!in_reset && ceiling_fields_differ(regs, value)) add_hold(cycle + 1, cycle + HOLD);
    regs = value;
    regs_changed = cycle;
  endtask

  function automatic nrg_regs_t default_regs();
    nrg_regs_t value;
    value = '0;
    value.cap = 32'(longint'(NOMINAL_CAP * Q32));
    value.adc_lsb = LSB_35V;
    value.vmin = 12'(VMIN_35V);
    value.adc_window = 16'd1;
    value.headroom = 16'(int'(0.8 * 65536.0));
    value.erase_margin = 32'(longint'(0.02 * Q32));
    value.cost_tlc_prog = 32'(longint'(0.010 * Q32));
    value.cost_slc_prog = 32'(longint'(0.004 * Q32));
    value.cost_read = 32'(longint'(0.001 * Q32));
    value.cost_erase = 32'(longint'(0.008 * Q32));
    value.cost_log_page = 32'(longint'(0.003 * Q32));
    value.cost_fixed = 32'(longint'(0.150 * Q32));
    value.ht_thresh_high = 12'(THRESH_HIGH);
    value.ht_thresh_low = 12'(THRESH_LOW);
    value.ht_load_current = 32'(longint'($floor(LOAD_AMPS * CLOCK_S * Q48)));
    value.ht_margin = 32'(longint'(0.005 * Q32));
    value.ht_timeout = 32'hFFFF_FFFF;
    return value;
  endfunction

  // every ADC code against the double model
  real   worst_estimate_error = 0.0;
  string worst_estimate_setting = "none";

  task automatic every_code(int unsigned cap_q32, int unsigned lsb_q32, int vmin, string name);
    nrg_regs_t value;
    longint above;
    longint low;
    value = regs;
    value.cap = cap_q32;
    value.adc_lsb = lsb_q32;
    value.vmin = 12'(vmin);
    value.adc_window = 16'd1;
    set_regs(value);
    run(2);
    forced_adc = 1'b1;
    forced_gap = 8;
    gap_left = 0;
    above = 0;
    low = 0;
    for (int code = 0; code < 4096; code++) begin
      longint unsigned exact;
      int result;
      real error;
      forced_code = code;
      gap_left = 0;

      // the sample is taken at the edge ending its cycle, and ESTIMATE is read 7 cycles later
      run(8);
      exact  = ppl_energy_units(cap_q32, lsb_q32, vmin, code);
      result = ppl_energy_check(longint'(estimate), cap_q32, lsb_q32, vmin, code);
      error  = ppl_energy_error(longint'(estimate), cap_q32, lsb_q32, vmin, code);
      expect_true(estimate == ENERGY_W'(exact), $sformatf(
                  "%s code %0d: estimate %0d, exact floor %0d", name, code, estimate, exact));
      if (result == 1) above++;
      if (result == 2) low++;
      if (code > vmin && exact != 64'hFFFF_FFFF_FFFF && error > worst_estimate_error) begin
        worst_estimate_error   = error;
        worst_estimate_setting = $sformatf("%s code %0d", name, code);
      end
      checks++;
    end
    expect_true(above == 0, $sformatf("%s: %0d codes above the model", name, above));
    expect_true(low == 0, $sformatf("%s: %0d codes more than 0.25%% below the model", name, low));
    $display("every code %s: above %0d, low %0d", name, above, low);
  endtask

  // ESTIMATE follows a register write within 9 cycles, whichever slot the pipeline is in
  task automatic register_latency();
    nrg_regs_t value;
    forced_adc = 1'b1;
    forced_gap = 1;
    forced_code = 3000;
    gap_left = 0;
    run(20);
    for (int i = 0; i < 12; i++) begin
      value = regs;
      case (i % 3)
        0:
        value.cap = 32'(longint'(NOMINAL_CAP * Q32 * (0.2 + 0.8 * real'(pick(0, 1000)) / 1000.0)));
        1: value.adc_lsb = $urandom_range(LSB_35V, LSB_12V);
        default: value.vmin = 12'(pick(0, 2500));
      endcase
      set_regs(value);
      run(9);
      expect_true(longint'(estimate) == longint'(ppl_energy_units(
                  regs.cap, regs.adc_lsb, int'(regs.vmin), 3000)), $sformatf(
                  "estimate %0d is not the new value 9 cycles after a register write", estimate));
      run(i % 2);
    end
    set_regs(default_regs());
    run(20);
  endtask

  // a request whose cost reaches the ceiling exactly is granted, and one unit more is held
  // the cost registers change only with no request waiting, as they are locked while in use
  task automatic boundary(int kind, int requester);
    nrg_regs_t value;
    longint ceiling_units;
    longint base;
    longint entered;
    longint extra;
    longint grants_before;
    reset_cycles = 2;
    run(60);
    ceiling_units = longint'(ceiling) >> 8;
    base = 2 * ((regs.cost_tlc_prog > regs.cost_slc_prog) ? longint'(regs.cost_tlc_prog)
        : longint'(regs.cost_slc_prog)) + longint'(regs.cost_log_page);
    entered = (kind == ADM_ERASE) ? longint'(regs.cost_erase) : longint'(regs.cost_read);
    extra = (kind == ADM_ERASE) ? entered + longint'(regs.erase_margin) : entered;

    value = regs;
    value.cost_fixed = 32'(ceiling_units - base - extra);
    set_regs(value);
    run(8);
    grants_before = grants[requester];
    requests[requester] = '{active: 1'b1, kind: kind, amount: 1, stream: 0, since: cycle + 1};
    run(30);
    expect_true(grants[requester] == grants_before + 1, $sformatf(
                "kind %0d held at exactly the ceiling", kind));

    // the request rises in the cycle after the write that raises the cost over the ceiling
    value = regs;
    value.cost_fixed = 32'(ceiling_units - base - entered - extra + 1);
    set_regs(value);
    requests[requester] = '{active: 1'b1, kind: kind, amount: 1, stream: 0, since: cycle + 1};
    run(40);
    expect_true(grants[requester] == grants_before + 1 && requests[requester].active, $sformatf(
                "kind %0d granted one unit above the ceiling", kind));

    reset_cycles = 2;
    run(2);
    set_regs(default_regs());
    run(40);
  endtask

  // a fall timed on set samples, so the quotient is exact and odd and the divider's last step
  // meets a remainder equal to the divisor
  task automatic health_exact();
    nrg_regs_t value;
    longint expected;
    value = regs;
    value.ht_load_current = 32'd3518437;
    set_regs(value);
    cap_model = 1'b0;
    forced_adc = 1'b1;
    forced_gap = 100;
    forced_code = THRESH_HIGH + 10;
    gap_left = 0;
    run(300);
    health_start();
    while (!holdup_load_en && ht_status.busy) run(1);
    while (!(adc_valid && holdup_load_en)) run(1);
    forced_code = THRESH_HIGH;
    while (!ht_timing) run(1);
    for (int i = 0; i < 336; i++) begin
      run(1);
      while (!adc_valid) run(1);
    end
    forced_code = THRESH_LOW;
    wait_health_done(10000);
    run(4);
    expect_true(
        longint'(ht_cycles) == ht_expected_cycles && ht_expected_cycles == 33600, $sformatf(
        "set samples: HT_CYCLES %0d, reference %0d, planned 33600", ht_cycles, ht_expected_cycles));
    expected = 3518437;
    expect_true(ht_status.done && longint'(ht_cap_measured) == expected, $sformatf(
                "set samples: HT_CAP_MEASURED %0d, exact quotient %0d", ht_cap_measured, expected));
    forced_gap = 1;
    gap_left = 0;
    value = regs;
    value.ht_load_current = default_regs().ht_load_current;
    set_regs(value);
    run(20);
  endtask

  // one health test against the discharging capacitor
  real worst_cap_error = 0.0;
  string worst_cap_setting = "none";

  int done_expected = 0;

  task automatic health_start();
    done_expected = ht_done_count + 1;
    ht_timing = 1'b0;
    ht_timed = 1'b0;
    start_pulse = 1'b1;
    run(1);
    run(3);
    expect_true(ht_status.busy || ht_done_count == done_expected, "the health test did not start");
  endtask

  task automatic wait_health_done(longint limit);
    longint start;
    start = cycle;
    while (ht_done_count < done_expected && cycle - start < limit) begin
      run(1);
    end
    expect_true(ht_done_count == done_expected, "health test did not end exactly once");
  endtask

  task automatic health_measure(real fraction, bit with_traffic);
    real truth_q32;
    real error;
    int writes_before;
    logic [127:0] numerator;
    logic [127:0] denominator;
    logic [127:0] quotient;
    real model_farads;
    real volts_high;
    real volts_low;

    cap_farads = NOMINAL_CAP * fraction;
    truth_q32 = cap_farads * Q32;
    volts = (real'(THRESH_HIGH) + 4.5) * real'(regs.adc_lsb) / Q32;
    cap_model = 1'b1;
    writes_before = cap_write_count;
    run(64);

    // under load, the debt is first driven up to the ceiling, above what the test allows
    if (with_traffic) begin
      longint low_bound;
      longint grants_before;
      longint wait_cycles;
      longint over_cycles;
      low_bound = longint'(ppl_energy_units(regs.cap, regs.adc_lsb, int'(regs.vmin), THRESH_LOW)) -
          256 * longint'(regs.ht_margin);
      traffic = 1'b1;
      raising_events = 1'b1;
      for (int i = 0; i < 40000 && 2 * longint'(debt) <= low_bound + longint'(ceiling); i++) run(1);
      expect_true(2 * longint'(debt) > low_bound + longint'(ceiling),
                  "traffic did not raise the debt well above the test bound");
      $display("health test under load: debt %0d, test bound %0d, ceiling %0d", debt, low_bound,
               ceiling);
      raising_events  = 1'b0;
      falling_percent = 1;
      grants_before   = grants[0] + grants[1] + grants[2];
      health_start();
      wait_cycles = 0;
      over_cycles = 0;
      while (ht_status.busy && ht_status.phase == 3'(HT_WAIT_DEBT)) begin
        wait_cycles++;
        if (longint'(ceiling) <= low_bound && debt > ceiling) over_cycles++;
        run(1);
      end
      falling_percent = 6;
      wait_health_done(2000000);
      expect_true(over_cycles > 0, $sformatf(
                  "the debt was never above the lowered ceiling in %0d waiting cycles", wait_cycles
                  ));
      expect_true(grants[0] + grants[1] + grants[2] > grants_before,
                  "no step granted during the test");
      $display(
          "health test under load: waited %0d cycles, %0d of them with the debt above the lowered ceiling, %0d grants during the test",
          wait_cycles, over_cycles, grants[0] + grants[1] + grants[2] - grants_before);
    end else begin
      traffic = 1'b0;
      health_start();
      wait_health_done(2000000);
    end
    traffic = 1'b0;
    run(4);

    expect_true(ht_status.done && !ht_status.aborted && !ht_status.busy, $sformatf(
                "health test at %0.0f%%: done %0d aborted %0d reason %0d",
                fraction * 100.0,
                ht_status.done,
                ht_status.aborted,
                ht_status.reason
                ));
    expect_true(ht_timed, "health test reference saw no timed fall");
    expect_true(longint'(ht_cycles) == ht_expected_cycles, $sformatf(
                "HT_CYCLES %0d, reference %0d", ht_cycles, ht_expected_cycles));

    // the formula of the specification, by a wide division here
    numerator = (128'(regs.ht_load_current) * 128'(ht_cycles)) << 16;
    denominator = 128'(THRESH_HIGH - THRESH_LOW) * 128'(regs.adc_lsb);
    quotient = numerator / denominator;
    if (quotient > 128'hFFFF_FFFF) quotient = 128'hFFFF_FFFF;
    expect_true(ht_cap_measured == quotient[31:0], $sformatf(
                "HT_CAP_MEASURED %0d, formula %0d", ht_cap_measured, quotient[31:0]));

    // the double model of the same quantities
    volts_high = real'(THRESH_HIGH + 1) * real'(regs.adc_lsb) / Q32;
    volts_low = real'(THRESH_LOW + 1) * real'(regs.adc_lsb) / Q32;
    model_farads = ppl_cap_measured(
        real'(regs.ht_load_current) / (CLOCK_S * Q48),
        real'(ht_cycles) * CLOCK_S,
        volts_high,
        volts_low
    );
    expect_true(
        real'(ht_cap_measured) <= model_farads * Q32 + 1.0
                && real'(ht_cap_measured) >= model_farads * Q32 * (1.0 - 1.0e-6) - 1.0,
        $sformatf("HT_CAP_MEASURED %0d, double model %f", ht_cap_measured, model_farads * Q32));

    // against the capacitor itself
    error = (truth_q32 - real'(ht_cap_measured)) / truth_q32;
    expect_true(real'(ht_cap_measured) <= truth_q32, $sformatf(
                "measured %0d above the true %f", ht_cap_measured, truth_q32));
    expect_true(error <= 0.01, $sformatf(
                "measured %0d is %f%% below the true %f", ht_cap_measured, error * 100.0, truth_q32
                ));
    if (error > worst_cap_error || worst_cap_setting == "none") begin
      worst_cap_error   = error;
      worst_cap_setting = $sformatf("%0.0f%% of nominal", fraction * 100.0);
    end
    $display(
        "health test at %0.0f%% of nominal: cycles %0d, measured %0d, true %0.1f, error %0.4f%%",
        fraction * 100.0, ht_cycles, ht_cap_measured, truth_q32, error * 100.0);

    // the register takes the result, and the estimate follows it
    expect_true(cap_write_count == writes_before + 1, "no CAP write after a successful test");
    expect_true(regs.cap == ht_cap_measured, "CAP does not hold the measured value");
    cap_model = 1'b0;
    forced_adc = 1'b1;
    forced_gap = 1;
    forced_code = 4000;
    gap_left = 0;
    run(24);
    expect_true(longint'(estimate) == longint'(ppl_energy_units(
                regs.cap, regs.adc_lsb, int'(regs.vmin), 4000)),
                "estimate does not follow the measured capacitance");
  endtask

  task automatic health_abort(int reason);
    int unsigned cap_before;
    int writes_before;
    longint start;
    cap_before = regs.cap;
    writes_before = cap_write_count;
    cap_farads = NOMINAL_CAP * 0.6;
    cap_model = 1'b1;
    volts = (real'(THRESH_HIGH) + 4.5) * real'(regs.adc_lsb) / Q32;
    if (reason == HT_REASON_HIGH_START) begin
      volts = (real'(THRESH_HIGH) - 5.5) * real'(regs.adc_lsb) / Q32;
    end
    run(64);
    start = cycle;
    health_start();
    case (reason)
      HT_REASON_DUMP: begin
        while (ht_status.phase != 3'(HT_TIMING) && cycle - start < 200000) run(1);
        run(pick(10, 500));
        expect_true(holdup_load_en, "load off while timing");
        pf_latched = 1'b1;
        run(1);
        run(1);
        expect_true(!holdup_load_en, "load still on two cycles after PF_LATCHED");
      end
      HT_REASON_MARGIN: begin
        while (ht_status.phase != 3'(HT_TIMING) && cycle - start < 200000) run(1);
        burst_cycles = 12;
      end
      default: begin
      end
    endcase
    wait_health_done(400000);
    if (reason == HT_REASON_TIMEOUT) begin
      expect_true(
          cycle - start >= longint'(regs.ht_timeout) && cycle - start <= longint'(regs.ht_timeout) + 5,
          $sformatf(
          "timeout abort after %0d cycles for HT_TIMEOUT %0d", cycle - start, regs.ht_timeout));
    end
    run(4);
    expect_true(ht_status.aborted && !ht_status.done && ht_status.reason == 4'(reason), $sformatf(
                "abort expected with reason %0d: done %0d aborted %0d reason %0d",
                reason,
                ht_status.done,
                ht_status.aborted,
                ht_status.reason
                ));
    expect_true(regs.cap == cap_before && cap_write_count == writes_before,
                "an aborted test changed CAP");
    expect_true(!holdup_load_en, "load on after an abort");
    cap_model = 1'b0;
    gap_left  = 0;
  endtask

  initial begin
    nrg_regs_t value;
    drive_idle();
    dump_active = 1'b0;
    pf_latched  = 1'b0;
    for (int r = 0; r < REQUESTERS; r++) begin
      requests[r].active = 1'b0;
      grants[r] = 0;
    end
    clear_counts(applied);
    clear_counts(promised);
    set_regs(default_regs());
    for (int i = 0; i < 8; i++) begin
      estimate_history[i] = 0;
      busy_history[i] = 1'b0;
    end
    for (int i = 0; i < 16; i++) exact_history[i] = 0;

    // requests waiting through reset are not granted at the first edge
    requests[REQ_CMD] = '{active: 1'b1, kind: ADM_HOST_WRITE, amount: 1, stream: 0, since: 0};
    requests[REQ_BLK] = '{active: 1'b1, kind: ADM_ERASE, amount: 1, stream: 0, since: 0};
    keep_requests = 1'b1;
    reset_cycles = 3;
    forced_adc = 1'b1;
    forced_code = 4095;
    forced_gap = 1;
    run(6);
    run(40);
    expect_true(grants[REQ_CMD] == 1 && grants[REQ_BLK] == 1,
                "requests held through reset were not granted after the estimate settled");
    keep_requests = 1'b0;

    // no sample for the first 60 cycles after a reset: the estimate stays at zero from the first
    // cycle, whatever the code before the reset
    reset_cycles  = 2;
    run(2);
    gap_left = 62;
    forced_gap = 62;
    reset_samples = 0;
    run(50);
    expect_true(reset_samples == 0 && estimate == '0, $sformatf(
                "%0d samples and estimate %0d in the 50 cycles after reset", reset_samples, estimate
                ));
    forced_gap = 1;
    gap_left   = 0;
    run(20);

    // window minimum over several samples
    value = regs;
    value.adc_window = 16'd5;
    set_regs(value);
    forced_gap = 3;
    for (int i = 0; i < 400; i++) begin
      if (i % 7 == 0) forced_code = pick(1000, 4095);
      run(1);
    end
    value = regs;
    value.adc_window = 16'd0;
    set_regs(value);
    forced_gap = 1;
    for (int i = 0; i < 100; i++) begin
      if (i % 3 == 0) forced_code = pick(0, 4095);
      run(1);
    end

    // every code for several capacitances, steps and minimum voltages
    every_code(32'(longint'(NOMINAL_CAP * 0.2 * Q32)), LSB_35V, 0, "cap 20% lsb 35V/4096 vmin 0");
    every_code(32'(longint'(NOMINAL_CAP * 0.2 * Q32)), LSB_35V, VMIN_35V,
               "cap 20% lsb 35V/4096 vmin 1404");
    every_code(32'(longint'(NOMINAL_CAP * Q32)), LSB_35V, 0, "cap 100% lsb 35V/4096 vmin 0");
    every_code(32'(longint'(NOMINAL_CAP * Q32)), LSB_35V, VMIN_35V,
               "cap 100% lsb 35V/4096 vmin 1404");
    every_code(32'(longint'(NOMINAL_CAP * 0.2 * Q32)), LSB_12V, 0, "cap 20% lsb 12V/4096 vmin 0");
    every_code(32'(longint'(NOMINAL_CAP * 0.6 * Q32)), LSB_12V, VMIN_12V,
               "cap 60% lsb 12V/4096 vmin 1707");
    every_code(32'(longint'(NOMINAL_CAP * Q32)), LSB_12V, VMIN_12V,
               "cap 100% lsb 12V/4096 vmin 1707");
    every_code(32'hFFFF_FFFF, 32'hFFFF_FFFF, 0, "cap and lsb all ones, saturating");
    every_code(32'(longint'(NOMINAL_CAP * Q32 * (0.2 + 0.8 * real'(pick(0, 1000)) / 1000.0))),
               $urandom_range(LSB_35V, LSB_12V), pick(0, 2000), "random setting");
    register_latency();
    $display("MEASURE nrg_estimate_worst_error_pct=%0.6f", worst_estimate_error * 100.0);
    $display("worst estimator error at %s", worst_estimate_setting);
    expect_true(worst_estimate_error <= 0.0025, "estimator error above 0.25%");

    // admission under random traffic with debt events
    set_regs(default_regs());
    forced_adc  = 1'b1;
    forced_gap  = 1;
    forced_code = 4095;
    run(20);
    traffic = 1'b1;
    raising_events = 1'b1;
    // in a dump a third of the grants meet a withdrawn request, never in the dump's last cycle
    for (int block = 0; block < 40; block++) begin
      forced_code = pick(3000, 4095);
      dump_active = (block % 8 == 7);
      withdraw_percent = dump_active ? 30 : 0;
      run(999);
      withdraw_percent = 0;
      run(1);
    end
    dump_active = 1'b0;
    run(20);
    expect_true(withdraws > 10, $sformatf("only %0d grants withdrawn at their pulse", withdraws));
    $display("withdrawn at the pulse: %0d grants", withdraws);

    // new headroom, capacitance and erase margin values under traffic, each judged at once
    for (int i = 0; i < 30; i++) begin
      forced_code = 4000;
      run(pick(60, 400));
      value = regs;
      case (i % 3)
        0: value.headroom = 16'(pick(int'(0.3 * 65536.0), int'(0.95 * 65536.0)));
        1:
        value.cap = 32'(longint'(NOMINAL_CAP * Q32 * (0.3 + 0.7 * real'(pick(0, 1000)) / 1000.0)));
        default: value.erase_margin = 32'(longint'(Q32 * 0.01 * real'(pick(0, 8))));
      endcase
      set_regs(value);
    end
    run(400);
    set_regs(default_regs());
    run(40);
    expect_true(hold_cycles > 30 * HOLD && fresh_checks > 1000, $sformatf(
                "hold: %0d held cycles, %0d grants checked against fresh registers",
                hold_cycles,
                fresh_checks
                ));
    $display("hold: %0d held cycles, %0d grants checked against fresh registers", hold_cycles,
             fresh_checks);

    // the estimate falls below the debt, and every step waits until it recovers
    begin
      longint low_before;
      longint events_before;
      longint grants_before;
      forced_code = 4095;
      run(300);
      expect_true(!energy_low, "energy_low set before the fall");
      low_before = low_cycles;
      events_before = low_events;
      forced_code = VMIN_35V;
      run(200);
      expect_true(low_cycles - low_before >= 150, "estimate at VMIN did not raise energy_low");
      expect_true(low_events == events_before + 1, $sformatf(
                  "energy_low rose %0d times for one fall", low_events - events_before));
      grants_before = grants[0] + grants[1] + grants[2];
      run(100);
      expect_true(grants[0] + grants[1] + grants[2] == grants_before,
                  "a step was granted while energy_low");
      forced_code = 4095;
      run(2000);
      expect_true(grants[0] + grants[1] + grants[2] > grants_before, "grants did not resume");
    end

    // reset in mid-traffic, and traffic again after it
    for (int i = 0; i < 3; i++) begin
      run(pick(100, 3000));
      keep_requests = (i == 1);
      reset_cycles  = pick(1, 5);
      run(3000);
    end
    keep_requests = 1'b0;
    traffic = 1'b0;
    for (
        int i = 0;
        i < 20000 && (requests[0].active || requests[1].active || requests[2].active || close_active);
        i++
    ) begin
      run(1);
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      expect_true(grants[r] > 50, $sformatf("requester %0d granted only %0d times", r, grants[r]));
    end
    expect_true(held_cycles > 1000, $sformatf("only %0d held request cycles", held_cycles));
    expect_true(
        close_grants > 50 && close_raising_grants > 10 && close_dump_grants > 10 &&
                    close_held_cycles > 100 && close_return_waits > 10,
        $sformatf(
        "closes: %0d granted, %0d raising the debt, %0d in a dump, %0d held cycles, %0d behind a return",
        close_grants,
        close_raising_grants,
        close_dump_grants,
        close_held_cycles,
        close_return_waits
        ));
    $display(
        "closes: %0d granted, %0d raising the debt, %0d in a dump, %0d held cycles, %0d behind a return",
        close_grants, close_raising_grants, close_dump_grants, close_held_cycles,
        close_return_waits);
    $display(
        "admission: grants cmd %0d gc %0d blk %0d, held request cycles %0d, held events %0d, low cycles %0d",
        grants[0], grants[1], grants[2], held_cycles, held_events, low_cycles);

    // equality with the ceiling
    boundary(ADM_GC_READ, REQ_GC);
    boundary(ADM_ERASE, REQ_BLK);

    // health tests from 20% to 100% of nominal, from a clean debt
    reset_cycles = 2;
    run(40);
    value = default_regs();
    value.headroom = 16'(int'(0.99 * 65536.0));
    value.ht_margin = 32'(longint'(0.02 * Q32));
    set_regs(value);
    raising_events = 1'b0;
    health_measure(0.2, 1'b0);
    health_measure(0.4, 1'b0);
    health_measure(0.6, 1'b1);
    reset_cycles = 2;
    run(40);
    health_measure(0.8, 1'b0);
    health_measure(1.0, 1'b0);
    health_measure(0.2 + 0.8 * real'($urandom_range(1000, 0)) / 1000.0, 1'b0);
    health_exact();
    $display("MEASURE nrg_cap_worst_error_pct=%0.6f", worst_cap_error * 100.0);
    $display("worst capacitance error at %s", worst_cap_setting);

    // health test aborts
    value = regs;
    value.cap = 32'(longint'(NOMINAL_CAP * 0.6 * Q32));
    set_regs(value);
    health_abort(HT_REASON_HIGH_START);
    value = regs;
    value.ht_timeout = 32'd3000;
    set_regs(value);
    health_abort(HT_REASON_TIMEOUT);
    value = regs;
    value.ht_timeout = 32'hFFFF_FFFF;
    set_regs(value);
    health_abort(HT_REASON_DUMP);

    // reset clears the latch and the test can run again
    pf_latched   = 1'b0;
    reset_cycles = 2;
    run(40);
    health_abort(HT_REASON_MARGIN);
    reset_cycles = 2;
    run(40);
    health_measure(0.5, 1'b0);

    run(20);
    if (errors == 0) begin
      $display("PASS tb_nrg (%0d cycles, %0d checks)", cycle, checks);
      $finish;
    end else begin
      $display("FAIL tb_nrg (%0d errors)", errors);
      $fatal(1, "tb_nrg failed");
    end
  end

endmodule
