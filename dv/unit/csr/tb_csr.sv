module tb_csr;

  import "DPI-C" function int tb_regs_load();
  import "DPI-C" function int tb_regs_count();
  import "DPI-C" function string tb_regs_name(input int index);
  import "DPI-C" function int tb_regs_offset(input int index);
  import "DPI-C" function int tb_regs_access(input int index);
  import "DPI-C" function int tb_regs_reset(input int index);
  import "DPI-C" function int tb_regs_lock(input int index);
  import "DPI-C" function int tb_regs_mask(input int index);

  localparam ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD;
  localparam int unsigned MAX_CYCLES = 3_000_000;
  localparam int unsigned WORDS = 1024;

  localparam int ACCESS_RO = 0;
  localparam int ACCESS_RW = 1;
  localparam int ACCESS_W1C = 2;
  localparam int ACCESS_WO = 3;

  // clock, reset, watchdog
  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL tb_csr: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    $display("FAIL tb_csr: %s (cycle %0d)", message, cycle);
    $fatal(1, message);
  endtask

  task automatic expect_equal(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) begin
      fail($sformatf("%s: got 0x%08x, expected 0x%08x", what, got, want));
    end
  endtask

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  // commands
  logic format_req;
  logic mount_req;
  logic shutdown_req;
  logic ht_start;

  // state inputs
  logic mounted;
  logic formatting;
  logic mounting;
  logic mount_failed;
  logic dump_active;
  logic dump_done;
  logic fatal;
  logic pf_latched;
  logic ht_busy;
  logic energy_low;
  logic hold_blk;
  logic hold_log;
  logic gc_active;
  logic ht_done_event;

  // register outputs
  logic [15:0] power_fail_filter;
  logic [27:0] map_base;
  logic [27:0] slot_base;
  logic [27:0] gc_base;
  logic [27:0] log_base;
  logic [27:0] stage_base;
  logic [27:0] pad_addr;
  logic [31:0] cap;
  logic [31:0] adc_lsb;
  logic [11:0] vmin;
  logic [15:0] adc_window;
  logic [15:0] headroom;
  logic [31:0] erase_margin;
  logic [31:0] cost_tlc_prog;
  logic [31:0] cost_slc_prog;
  logic [31:0] cost_read;
  logic [31:0] cost_erase;
  logic [31:0] cost_log_page;
  logic [31:0] cost_fixed;
  logic [11:0] ht_thresh_high;
  logic [11:0] ht_thresh_low;
  logic [31:0] ht_load_current;
  logic [31:0] ht_margin;
  logic [31:0] ht_timeout;
  logic [31:0] snap_interval;
  logic [12:0] trim_chunk;
  logic [31:0] idle_timeout;
  logic [15:0] host_reserve;
  logic [15:0] gc_watermark;
  logic [23:0] log_reserve;

  // value inputs
  logic cap_write;
  logic [31:0] cap_measured;
  logic [11:0] adc_last;
  logic [11:0] adc_code_used;
  logic [47:0] estimate;
  logic [47:0] debt;
  logic [47:0] ceiling;
  logic ht_status_done;
  logic ht_status_aborted;
  logic [2:0] ht_status_phase;
  logic [3:0] ht_status_reason;
  logic [31:0] ht_cap_measured;
  logic [31:0] ht_cycles;
  logic [15:0] free_sb;
  logic [23:0] log_free;
  logic [63:0] durable_seq;
  logic [31:0] next_page_no;
  logic [31:0] mount_no;
  logic [2:0] dump_phase;
  logic dump_cause;
  logic dump_summary_written;
  logic dump_summary_skipped;
  logic [9:0] dump_sb;
  logic [31:0] dump_units;
  logic [3:0] rcv_state;
  logic [3:0] rcv_error;
  logic rcv_summary_counts;
  logic [31:0] rcv_pages;
  logic [31:0] rcv_records;
  logic [31:0] rcv_cycles;
  logic [9:0] gc_victim;
  logic [7:0] map_inflight;

  // counter events, in the order of the counters in the register map
  localparam int EVENTS = 18;
  localparam int EV_PAD_UNITS = 7;
  localparam int EV_ADMIT_HELD = 17;
  logic [EVENTS-1:0] event_pulse;
  logic [4:0] pad_units;
  logic [2:0] admit_held;

  ppl_csr #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(psel),
      .apb_penable(penable),
      .apb_pwrite(pwrite),
      .apb_paddr(paddr),
      .apb_pwdata(pwdata),
      .apb_pstrb(pstrb),
      .apb_pprot(pprot),
      .apb_pready(pready),
      .apb_prdata(prdata),
      .apb_pslverr(pslverr),
      .irq(irq),
      .format_req(format_req),
      .mount_req(mount_req),
      .shutdown_req(shutdown_req),
      .ht_start(ht_start),
      .mounted(mounted),
      .formatting(formatting),
      .mounting(mounting),
      .mount_failed(mount_failed),
      .dump_active(dump_active),
      .dump_done(dump_done),
      .fatal(fatal),
      .pf_latched(pf_latched),
      .ht_busy(ht_busy),
      .energy_low(energy_low),
      .hold_blk(hold_blk),
      .hold_log(hold_log),
      .gc_active(gc_active),
      .ht_done_event(ht_done_event),
      .power_fail_filter(power_fail_filter),
      .map_base(map_base),
      .slot_base(slot_base),
      .gc_base(gc_base),
      .log_base(log_base),
      .stage_base(stage_base),
      .pad_addr(pad_addr),
      .cap(cap),
      .adc_lsb(adc_lsb),
      .vmin(vmin),
      .adc_window(adc_window),
      .headroom(headroom),
      .erase_margin(erase_margin),
      .cost_tlc_prog(cost_tlc_prog),
      .cost_slc_prog(cost_slc_prog),
      .cost_read(cost_read),
      .cost_erase(cost_erase),
      .cost_log_page(cost_log_page),
      .cost_fixed(cost_fixed),
      .ht_thresh_high(ht_thresh_high),
      .ht_thresh_low(ht_thresh_low),
      .ht_load_current(ht_load_current),
      .ht_margin(ht_margin),
      .ht_timeout(ht_timeout),
      .snap_interval(snap_interval),
      .trim_chunk(trim_chunk),
      .idle_timeout(idle_timeout),
      .host_reserve(host_reserve),
      .gc_watermark(gc_watermark),
      .log_reserve(log_reserve),
      .cap_write(cap_write),
      .cap_measured(cap_measured),
      .adc_last(adc_last),
      .adc_code_used(adc_code_used),
      .estimate(estimate),
      .debt(debt),
      .ceiling(ceiling),
      .ht_status_done(ht_status_done),
      .ht_status_aborted(ht_status_aborted),
      .ht_status_phase(ht_status_phase),
      .ht_status_reason(ht_status_reason),
      .ht_cap_measured(ht_cap_measured),
      .ht_cycles(ht_cycles),
      .free_sb(free_sb),
      .log_free(log_free),
      .durable_seq(durable_seq),
      .next_page_no(next_page_no),
      .mount_no(mount_no),
      .dump_phase(dump_phase),
      .dump_cause(dump_cause),
      .dump_summary_written(dump_summary_written),
      .dump_summary_skipped(dump_summary_skipped),
      .dump_sb(dump_sb),
      .dump_units(dump_units),
      .rcv_state(rcv_state),
      .rcv_error(rcv_error),
      .rcv_summary_counts(rcv_summary_counts),
      .rcv_pages(rcv_pages),
      .rcv_records(rcv_records),
      .rcv_cycles(rcv_cycles),
      .gc_victim(gc_victim),
      .map_inflight(map_inflight),
      .evt_write_ok(event_pulse[0]),
      .evt_read_ok(event_pulse[1]),
      .evt_buffer_hit(event_pulse[2]),
      .evt_trim_ok(event_pulse[3]),
      .evt_host_error(event_pulse[4]),
      .evt_release(event_pulse[5]),
      .evt_stripe(event_pulse[6]),
      .evt_pad_units(pad_units),
      .evt_prog_fail(event_pulse[8]),
      .evt_erase_fail(event_pulse[9]),
      .evt_read_uncorr(event_pulse[10]),
      .evt_log_page(event_pulse[11]),
      .evt_log_rewrite(event_pulse[12]),
      .evt_snapshot(event_pulse[13]),
      .evt_gc_victim(event_pulse[14]),
      .evt_gc_relocation(event_pulse[15]),
      .evt_erase(event_pulse[16]),
      .evt_admit_held(admit_held)
  );

  // register table from the documentation and the header
  int reg_count;
  string reg_name[$];
  int reg_offset[$];
  int reg_access[$];
  logic [31:0] reg_reset[$];
  bit reg_lock[$];
  logic [31:0] reg_mask[$];
  int word_index[WORDS];

  function automatic int find(input string name);
    for (int i = 0; i < reg_count; i++) begin
      if (reg_name[i] == name) return i;
    end
    return -1;
  endfunction

  function automatic int must_find(input string name);
    int index;
    index = find(name);
    if (index < 0) begin
      $display("FAIL tb_csr: register %s is not in the documentation", name);
      $fatal(1, "missing register");
    end
    return index;
  endfunction

  // the unit input or output behind each register, as the register documentation places it
  function automatic logic [31:0] port_value(input string name, output bit has_port);
    has_port = 1'b1;
    case (name)
      "POWER_FAIL_FILTER": return {16'b0, power_fail_filter};
      "MAP_BASE_LO": return {map_base[19:0], 12'b0};
      "MAP_BASE_HI": return {24'b0, map_base[27:20]};
      "SLOT_BASE_LO": return {slot_base[19:0], 12'b0};
      "SLOT_BASE_HI": return {24'b0, slot_base[27:20]};
      "GC_BASE_LO": return {gc_base[19:0], 12'b0};
      "GC_BASE_HI": return {24'b0, gc_base[27:20]};
      "LOG_BASE_LO": return {log_base[19:0], 12'b0};
      "LOG_BASE_HI": return {24'b0, log_base[27:20]};
      "STAGE_BASE_LO": return {stage_base[19:0], 12'b0};
      "STAGE_BASE_HI": return {24'b0, stage_base[27:20]};
      "PAD_ADDR_LO": return {pad_addr[19:0], 12'b0};
      "PAD_ADDR_HI": return {24'b0, pad_addr[27:20]};
      "CAP": return cap;
      "ADC_LSB": return adc_lsb;
      "VMIN": return {20'b0, vmin};
      "ADC_WINDOW": return {16'b0, adc_window};
      "HEADROOM": return {16'b0, headroom};
      "ERASE_MARGIN": return erase_margin;
      "COST_TLC_PROG": return cost_tlc_prog;
      "COST_SLC_PROG": return cost_slc_prog;
      "COST_READ": return cost_read;
      "COST_ERASE": return cost_erase;
      "COST_LOG_PAGE": return cost_log_page;
      "COST_FIXED": return cost_fixed;
      "HT_THRESH_HIGH": return {20'b0, ht_thresh_high};
      "HT_THRESH_LOW": return {20'b0, ht_thresh_low};
      "HT_LOAD_CURRENT": return ht_load_current;
      "HT_MARGIN": return ht_margin;
      "HT_TIMEOUT": return ht_timeout;
      "SNAP_INTERVAL": return snap_interval;
      "TRIM_CHUNK": return {19'b0, trim_chunk};
      "IDLE_TIMEOUT": return idle_timeout;
      "HOST_RESERVE": return {16'b0, host_reserve};
      "GC_WATERMARK": return {16'b0, gc_watermark};
      "LOG_RESERVE": return {8'b0, log_reserve};
      default: begin
        has_port = 1'b0;
        return '0;
      end
    endcase
  endfunction

  // the value of a read-only register from the inputs the testbench drives
  logic [7:0] inflight_peak;
  logic [15:0] estimate_latched;
  logic [15:0] debt_latched;
  logic [15:0] ceiling_latched;
  logic [31:0] seq_latched;
  logic [31:0] expected_count[EVENTS];

  function automatic logic [31:0] ro_value(input string name, output bit known);
    known = 1'b1;
    case (name)
      "ID": return 32'h5050_4C50;
      "VERSION": return 32'h0001_0000;
      "GEO_DIES": begin
        return {
          8'(Cfg.rewrite_limit), 8'(Cfg.host_streams), 8'(Cfg.dies_per_channel), 8'(Cfg.channels)
        };
      end
      "GEO_PAGES": return {16'(Cfg.slc_pages), 16'(Cfg.tlc_pages)};
      "GEO_SUPERBLOCKS": return {8'(Cfg.log_sb_count), 8'(Cfg.log_sb_first), 16'(Cfg.superblocks)};
      "GEO_LPAS": return 32'(Cfg.lpas);
      "GEO_SLOTS": return {16'(Cfg.gc_slots), 16'(Cfg.slots)};
      "GEO_MAP": return {8'(Cfg.fop_queue_depth), 8'(Cfg.map_inflight), 16'(Cfg.segment_entries)};
      "STATUS": begin
        return {
          19'b0,
          gc_active,
          hold_log,
          hold_blk,
          energy_low,
          ht_busy,
          pf_latched,
          fatal,
          dump_done,
          dump_active,
          mount_failed,
          mounting,
          formatting,
          mounted
        };
      end
      "ADC_CODE": return {4'b0, adc_code_used, 4'b0, adc_last};
      "ESTIMATE_LO": return estimate[31:0];
      "ESTIMATE_HI": return {16'b0, estimate_latched};
      "DEBT_LO": return debt[31:0];
      "DEBT_HI": return {16'b0, debt_latched};
      "CEILING_LO": return ceiling[31:0];
      "CEILING_HI": return {16'b0, ceiling_latched};
      "HT_STATUS": begin
        return {
          20'b0,
          ht_status_reason,
          1'b0,
          ht_status_phase,
          1'b0,
          ht_status_aborted,
          ht_status_done,
          ht_busy
        };
      end
      "HT_CAP_MEASURED": return ht_cap_measured;
      "HT_CYCLES": return ht_cycles;
      "FREE_SB": return {16'b0, free_sb};
      "LOG_FREE": return {8'b0, log_free};
      "DURABLE_SEQ_LO": return durable_seq[31:0];
      "DURABLE_SEQ_HI": return seq_latched;
      "NEXT_PAGE_NO": return next_page_no;
      "MOUNT_NO": return mount_no;
      "DUMP_STATUS": begin
        return {
          6'b0, dump_sb, 10'b0, dump_summary_skipped, dump_summary_written, dump_cause, dump_phase
        };
      end
      "DUMP_UNITS": return dump_units;
      "RCV_STATUS": return {19'b0, rcv_summary_counts, rcv_error, 4'b0, rcv_state};
      "RCV_PAGES": return rcv_pages;
      "RCV_RECORDS": return rcv_records;
      "RCV_CYCLES": return rcv_cycles;
      "GC_STATUS": return {6'b0, gc_victim, 15'b0, gc_active};
      "MAP_INFLIGHT": return {16'b0, inflight_peak, map_inflight};
      "CNT_WRITES": return expected_count[0];
      "CNT_READS": return expected_count[1];
      "CNT_BUFFER_HITS": return expected_count[2];
      "CNT_TRIMS": return expected_count[3];
      "CNT_ERRORS": return expected_count[4];
      "CNT_RELEASES": return expected_count[5];
      "CNT_STRIPES": return expected_count[6];
      "CNT_PAD_UNITS": return expected_count[7];
      "CNT_PROG_FAILS": return expected_count[8];
      "CNT_ERASE_FAILS": return expected_count[9];
      "CNT_READ_UNCORR": return expected_count[10];
      "CNT_LOG_PAGES": return expected_count[11];
      "CNT_LOG_REWRITES": return expected_count[12];
      "CNT_SNAPSHOTS": return expected_count[13];
      "CNT_GC_VICTIMS": return expected_count[14];
      "CNT_GC_RELOCATIONS": return expected_count[15];
      "CNT_ERASES": return expected_count[16];
      "CNT_ADMIT_HELD": return expected_count[17];
      default: begin
        known = 1'b0;
        return '0;
      end
    endcase
  endfunction

  // peak of map operations in flight, as the testbench drives them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_peak <= '0;
    end else if (map_inflight > inflight_peak) begin
      inflight_peak <= map_inflight;
    end
  end

  // command pulses seen
  int format_pulses;
  int mount_pulses;
  int shutdown_pulses;
  int ht_pulses;
  int last_command_cycle;

  always @(negedge clk) begin
    if (rst_n) begin
      if (format_req) format_pulses++;
      if (mount_req) mount_pulses++;
      if (shutdown_req) shutdown_pulses++;
      if (ht_start) ht_pulses++;
      if (format_req || mount_req || shutdown_req || ht_start) last_command_cycle = cycle;
    end
  end

  // IRQ_STATUS as the random traffic expects it
  logic [7:0] irq_status_model;

  // a write to a counter loads it; the tests that write around events add those themselves
  function automatic int counter_of(input logic [11:0] addr);
    if (addr < 12'h300 || addr >= 12'h300 + 12'(4 * EVENTS) || addr[1:0] != 2'b00) return -1;
    return int'(addr - 12'h300) / 4;
  endfunction

  function automatic void note_counter_write(input logic [11:0] addr, input logic [31:0] data);
    if (counter_of(addr) >= 0) expected_count[counter_of(addr)] = data;
  endfunction

  // apb master: setup at a falling edge, then the access phase; values sampled at falling edges
  int last_complete_cycle;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = 3'($urandom);
    if (pready !== 1'b0) fail("pready high in the setup phase");
    @(negedge clk);
    penable = 1'b1;
    if (pready !== 1'b0) fail("pready high in the first access cycle");
    @(negedge clk);
    if (pready !== 1'b1) fail("pready low in the second access cycle");
    rdata = prdata;
    error = pslverr;
    last_complete_cycle = cycle;
    if (write && !error) note_counter_write(addr, data);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = 32'($urandom);
    paddr = 12'($urandom);
    pstrb = 4'($urandom);
    if (pready !== 1'b0) fail("pready high outside an access");
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] value, output bit error);
    apb(1'b0, addr, 32'($urandom), 4'($urandom), value, error);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] value, output bit error);
    logic [31:0] unused;
    apb(1'b1, addr, value, 4'hF, unused, error);
  endtask

  // a LO read of a 64-bit value keeps its upper bits
  task automatic note_latch(input string name);
    if (name == "ESTIMATE_LO") estimate_latched = estimate[47:32];
    if (name == "DEBT_LO") debt_latched = debt[47:32];
    if (name == "CEILING_LO") ceiling_latched = ceiling[47:32];
    if (name == "DURABLE_SEQ_LO") seq_latched = durable_seq[63:32];
  endtask

  task automatic check_read(input string name, input logic [31:0] want);
    logic [31:0] value;
    bit error;
    read_reg(12'(reg_offset[must_find(name)]), value, error);
    if (error) fail($sformatf("read of %s refused", name));
    expect_equal($sformatf("read of %s", name), value, want);
    note_latch(name);
  endtask

  task automatic check_write(input string name, input logic [31:0] value, input bit want_error);
    bit error;
    write_reg(12'(reg_offset[must_find(name)]), value, error);
    checks++;
    if (error != want_error) begin
      fail($sformatf(
           "write of 0x%08x to %s: pslverr %0d, expected %0d", value, name, error, want_error));
    end
  endtask

  // every writable register, as seen at the outputs
  function automatic logic [1023:0] outputs_snapshot();
    return {
      power_fail_filter,
      map_base,
      slot_base,
      gc_base,
      log_base,
      stage_base,
      pad_addr,
      cap,
      adc_lsb,
      vmin,
      adc_window,
      headroom,
      erase_margin,
      cost_tlc_prog,
      cost_slc_prog,
      cost_read,
      cost_erase,
      cost_log_page,
      cost_fixed,
      ht_thresh_high,
      ht_thresh_low,
      ht_load_current,
      ht_margin,
      ht_timeout,
      snap_interval,
      trim_chunk,
      idle_timeout,
      host_reserve,
      gc_watermark,
      log_reserve
    };
  endfunction

  // inputs
  task automatic clear_inputs();
    {mounted, formatting, mounting, mount_failed, dump_active, dump_done, fatal, pf_latched} = '0;
    {ht_busy, energy_low, hold_blk, hold_log, gc_active, ht_done_event} = '0;
    cap_write = 1'b0;
    cap_measured = '0;
    {adc_last, adc_code_used} = '0;
    {estimate, debt, ceiling} = '0;
    {ht_status_done, ht_status_aborted, ht_status_phase, ht_status_reason} = '0;
    {ht_cap_measured, ht_cycles} = '0;
    {free_sb, log_free, durable_seq, next_page_no, mount_no} = '0;
    {dump_phase, dump_cause, dump_summary_written, dump_summary_skipped, dump_sb, dump_units} = '0;
    {rcv_state, rcv_error, rcv_summary_counts, rcv_pages, rcv_records, rcv_cycles} = '0;
    {gc_victim, map_inflight} = '0;
    event_pulse = '0;
    pad_units = '0;
    admit_held = '0;
  endtask

  task automatic randomize_values();
    cap_measured = $urandom;
    adc_last = 12'($urandom);
    adc_code_used = 12'($urandom);
    estimate = {16'($urandom), 32'($urandom)};
    debt = {16'($urandom), 32'($urandom)};
    ceiling = {16'($urandom), 32'($urandom)};
    {ht_status_done, ht_status_aborted, ht_status_phase, ht_status_reason} = 9'($urandom);
    ht_cap_measured = $urandom;
    ht_cycles = $urandom;
    free_sb = 16'($urandom);
    log_free = 24'($urandom);
    durable_seq = {$urandom, $urandom};
    next_page_no = $urandom;
    mount_no = $urandom;
    {dump_phase, dump_cause, dump_summary_written, dump_summary_skipped} = 6'($urandom);
    dump_sb = 10'($urandom);
    dump_units = $urandom;
    {rcv_state, rcv_error, rcv_summary_counts} = 9'($urandom);
    rcv_pages = $urandom;
    rcv_records = $urandom;
    rcv_cycles = $urandom;
    gc_victim = 10'($urandom);
    map_inflight = 8'($urandom_range(0, 64));
  endtask

  task automatic apply_reset(input int low_cycles);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    for (int e = 0; e < EVENTS; e++) expected_count[e] = '0;
    estimate_latched = '0;
    debt_latched = '0;
    ceiling_latched = '0;
    seq_latched = '0;
    irq_status_model = '0;
    repeat (low_cycles) begin
      @(negedge clk);
      if (pready !== 1'b0 || irq !== 1'b0 || format_req || mount_req || shutdown_req || ht_start) begin
        fail("output active in reset");
      end
    end
    clear_inputs();
    rst_n = 1'b1;
  endtask

  // tests
  task automatic test_reset_values();
    logic [31:0] value;
    bit error;
    bit has_port;
    for (int i = 0; i < reg_count; i++) begin
      read_reg(12'(reg_offset[i]), value, error);
      if (error) fail($sformatf("reset read of %s refused", reg_name[i]));
      if (reg_access[i] == ACCESS_WO) begin
        expect_equal($sformatf("%s reads as zero", reg_name[i]), value, '0);
      end else if (reg_name[i] == "STATUS") begin
        // bits 9 to 11 follow the comparison inputs, which this testbench holds low
        expect_equal("reset value of STATUS", value,
                     (reg_reset[i] & ~32'h0000_0e00) | {20'b0, hold_log, hold_blk, energy_low, 9'b0});
      end else begin
        expect_equal($sformatf("reset value of %s", reg_name[i]), value, reg_reset[i]);
      end
      value = port_value(reg_name[i], has_port);
      if (has_port) begin
        expect_equal($sformatf("reset output of %s", reg_name[i]), value, reg_reset[i]);
      end
    end
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    logic [31:0] previous;
    logic [1023:0] snapshot;
    bit error;
    bit has_port;
    bit known;
    for (int i = 0; i < reg_count; i++) begin
      value = $urandom;
      case (reg_access[i])
        ACCESS_RW: begin
          check_write(reg_name[i], value, 1'b0);
          check_read(reg_name[i], value & reg_mask[i]);
          previous = port_value(reg_name[i], has_port);
          if (has_port)
            expect_equal($sformatf("output of %s", reg_name[i]), previous, value & reg_mask[i]);
        end
        ACCESS_RO: begin
          snapshot = outputs_snapshot();
          check_write(reg_name[i], value, 1'b1);
          previous = ro_value(reg_name[i], known);
          if (!known) fail($sformatf("no expected value for %s", reg_name[i]));
          check_read(reg_name[i], previous);
          if (outputs_snapshot() !== snapshot)
            fail($sformatf("refused write to %s changed a register", reg_name[i]));
        end
        default: ;
      endcase
    end
  endtask

  task automatic test_refusals();
    logic [31:0] value;
    logic [1023:0] snapshot;
    bit error;
    // unmapped words
    for (int w = 0; w < WORDS; w++) begin
      if (word_index[w] < 0) begin
        snapshot = outputs_snapshot();
        read_reg(12'(w * 4), value, error);
        if (!error) fail($sformatf("read of unmapped 0x%03x not refused", w * 4));
        write_reg(12'(w * 4), $urandom, error);
        if (!error) fail($sformatf("write of unmapped 0x%03x not refused", w * 4));
        if (outputs_snapshot() !== snapshot) fail("refused write changed a register");
        checks += 2;
      end
    end
    // unaligned addresses and partial strobes on every register
    for (int i = 0; i < reg_count; i++) begin
      for (int low = 1; low < 4; low++) begin
        snapshot = outputs_snapshot();
        read_reg(12'(reg_offset[i] + low), value, error);
        if (!error) fail($sformatf("unaligned read of %s not refused", reg_name[i]));
        write_reg(12'(reg_offset[i] + low), $urandom, error);
        if (!error) fail($sformatf("unaligned write of %s not refused", reg_name[i]));
        if (outputs_snapshot() !== snapshot) fail("refused write changed a register");
        checks += 2;
      end
      if (reg_access[i] != ACCESS_RO) begin
        logic [ 3:0] strobe;
        logic [31:0] unused;
        snapshot = outputs_snapshot();
        strobe   = 4'($urandom_range(0, 14));
        apb(1'b1, 12'(reg_offset[i]), 32'hFFFF_FFFF, strobe, unused, error);
        if (!error) fail($sformatf("partial strobe 0x%x to %s not refused", strobe, reg_name[i]));
        if (outputs_snapshot() !== snapshot) fail("refused strobe write changed a register");
        checks++;
      end
    end
  endtask

  task automatic test_locks();
    logic [31:0] previous;
    logic [31:0] value;
    logic [1023:0] snapshot;
    bit has_port;
    for (int state = 0; state < 3; state++) begin
      @(negedge clk);
      {mounting, formatting, mounted} = 3'(1 << state);
      for (int i = 0; i < reg_count; i++) begin
        if (reg_access[i] != ACCESS_RW) continue;
        previous = port_value(reg_name[i], has_port);
        value = $urandom;
        if (reg_lock[i]) begin
          snapshot = outputs_snapshot();
          check_write(reg_name[i], value, 1'b1);
          check_read(reg_name[i], previous);
          if (outputs_snapshot() !== snapshot) fail($sformatf("locked %s changed", reg_name[i]));
        end else begin
          check_write(reg_name[i], value, 1'b0);
          check_read(reg_name[i], value & reg_mask[i]);
        end
      end
    end
    @(negedge clk);
    {mounting, formatting, mounted} = '0;
    for (int i = 0; i < reg_count; i++) begin
      if (reg_access[i] == ACCESS_RW && reg_lock[i]) begin
        value = $urandom;
        check_write(reg_name[i], value, 1'b0);
        check_read(reg_name[i], value & reg_mask[i]);
      end
    end
  endtask

  // the command rules of the CTRL table
  function automatic bit command_allowed(input int command);
    case (command)
      0, 1: return !mounted && !formatting && !mounting && !pf_latched;
      2: return mounted && !dump_active && !dump_done;
      3:
      return mounted && !dump_active && !dump_done && !ht_busy && !fatal && (ht_thresh_high > ht_thresh_low);
      default: return 1'b0;
    endcase
  endfunction

  task automatic test_ctrl();
    int pulses_before[4];
    int pulses_after[4];
    logic [31:0] value;
    bit want_error;
    bit allowed;
    check_read("CTRL", '0);
    for (int round = 0; round < 400; round++) begin
      int command;
      @(negedge clk);
      {mounted, formatting, mounting, pf_latched, dump_active, dump_done, ht_busy, fatal} = 8'($urandom);
      if ($urandom_range(0, 1))
        {formatting, mounting, pf_latched, dump_active, dump_done, ht_busy, fatal} = '0;
      if ($urandom_range(0, 3) == 0) check_write("HT_THRESH_HIGH", 32'($urandom_range(0, 7)), 1'b0);
      if ($urandom_range(0, 3) == 0) check_write("HT_THRESH_LOW", 32'($urandom_range(0, 7)), 1'b0);
      command = $urandom_range(0, 5);
      if (command < 4) begin
        value   = 32'(1 << command) | (32'($urandom) & 32'hFFFF_FFF0);
        allowed = command_allowed(command);
      end else if (command == 4) begin
        value   = 32'($urandom) & 32'hFFFF_FFF0;
        allowed = 1'b1;
      end else begin
        value = $urandom;
        value[3:0] = 4'($urandom) | 4'(3 << $urandom_range(0, 2));
        allowed = 1'b0;
      end
      want_error = !allowed;
      pulses_before = '{format_pulses, mount_pulses, shutdown_pulses, ht_pulses};
      check_write("CTRL", value, want_error);
      @(negedge clk);
      pulses_after = '{format_pulses, mount_pulses, shutdown_pulses, ht_pulses};
      for (int c = 0; c < 4; c++) begin
        int want;
        want = (allowed && command == c) ? 1 : 0;
        checks++;
        if (pulses_after[c] - pulses_before[c] != want) begin
          fail($sformatf(
               "CTRL 0x%08x: command %0d pulsed %0d times, expected %0d",
               value,
               c,
               pulses_after[c] - pulses_before[c],
               want
               ));
        end
      end
      if (allowed && command < 4 && last_command_cycle != last_complete_cycle + 1) begin
        fail("command pulse not in the cycle after the transfer");
      end
    end
    @(negedge clk);
    {mounted, formatting, mounting, pf_latched, dump_active, dump_done, ht_busy, fatal} = '0;
  endtask

  // drive one interrupt event in the current cycle; level sources rise and stay high
  task automatic raise_event(input int bit_index);
    case (bit_index)
      0: mounted = 1'b1;
      1: mount_failed = 1'b1;
      2: dump_done = 1'b1;
      3: fatal = 1'b1;
      4: pf_latched = 1'b1;
      5: energy_low = 1'b1;
      6: ht_done_event = 1'b1;
      default: begin
        if ($urandom_range(0, 1)) hold_blk = 1'b1;
        else hold_log = 1'b1;
      end
    endcase
  endtask

  task automatic drop_levels();
    {mounted, mount_failed, dump_done, fatal, pf_latched, energy_low, hold_blk, hold_log} = '0;
    ht_done_event = 1'b0;
  endtask

  task automatic check_irq_registers(input logic [7:0] status_want, input logic [7:0] enable_want);
    check_read("IRQ_STATUS", {24'b0, status_want});
    check_read("IRQ_ENABLE", {24'b0, enable_want});
    checks++;
    if (irq !== ((status_want & enable_want) != 0))
      fail("irq does not follow IRQ_STATUS and IRQ_ENABLE");
  endtask

  task automatic test_irq();
    logic [7:0] status_want;
    logic [7:0] enable_want;
    logic [31:0] unused;
    bit error;
    status_want = '0;
    enable_want = '0;
    check_write("IRQ_ENABLE", 32'h0, 1'b0);
    check_write("IRQ_STATUS", 32'hFF, 1'b0);
    // each event sets its bit, pulses and levels alike
    for (int b = 0; b < 8; b++) begin
      @(negedge clk);
      raise_event(b);
      @(negedge clk);
      ht_done_event  = 1'b0;
      status_want[b] = 1'b1;
      check_irq_registers(status_want, enable_want);
    end
    // a level that stays high sets its bit once
    check_write("IRQ_STATUS", 32'hFF, 1'b0);
    status_want = '0;
    idle(3);
    check_irq_registers(status_want, enable_want);
    drop_levels();
    // enables and the level output
    for (int round = 0; round < 60; round++) begin
      int b;
      b = $urandom_range(0, 7);
      @(negedge clk);
      drop_levels();
      @(negedge clk);
      raise_event(b);
      @(negedge clk);
      ht_done_event = 1'b0;
      status_want[b] = 1'b1;
      enable_want = 8'($urandom);
      check_write("IRQ_ENABLE", {24'($urandom), enable_want}, 1'b0);
      checks++;
      if (irq !== ((status_want & enable_want) != 0))
        fail("irq not high in the cycle after the enable write");
      if ($urandom_range(0, 1)) begin
        logic [7:0] clear;
        clear = 8'($urandom);
        check_write("IRQ_STATUS", {24'($urandom), clear}, 1'b0);
        status_want = status_want & ~clear;
      end
      check_irq_registers(status_want, enable_want);
    end
    drop_levels();
    // an event in the cycle of the clearing write keeps its bit
    for (int b = 0; b < 8; b++) begin
      check_write("IRQ_STATUS", 32'hFF, 1'b0);
      @(negedge clk);
      drop_levels();
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = 12'(reg_offset[must_find("IRQ_STATUS")]);
      pwdata = 32'h0000_00FF;
      pstrb = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      @(negedge clk);
      if (pready !== 1'b1 || pslverr !== 1'b0) fail("clearing write not completed");
      raise_event(b);
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      ht_done_event = 1'b0;
      read_reg(12'(reg_offset[must_find("IRQ_STATUS")]), unused, error);
      expect_equal($sformatf("event %0d in the cycle of its clearing write", b), unused,
                   32'(1 << b));
    end
    drop_levels();
    check_write("IRQ_STATUS", 32'hFF, 1'b0);
    check_write("IRQ_ENABLE", 32'h0, 1'b0);
  endtask

  task automatic test_latches();
    logic [47:0] first;
    logic [47:0] second;
    logic [63:0] first_seq;
    logic [63:0] second_seq;
    for (int round = 0; round < 20; round++) begin
      @(negedge clk);
      first = {16'($urandom), 32'($urandom)};
      first_seq = {$urandom, $urandom};
      estimate = first;
      debt = first ^ 48'h5A5A_5A5A_5A5A;
      ceiling = ~first;
      durable_seq = first_seq;
      check_read("ESTIMATE_LO", first[31:0]);
      check_read("DEBT_LO", debt[31:0]);
      check_read("CEILING_LO", ceiling[31:0]);
      check_read("DURABLE_SEQ_LO", first_seq[31:0]);
      estimate_latched = first[47:32];
      debt_latched = debt[47:32];
      ceiling_latched = ceiling[47:32];
      seq_latched = first_seq[63:32];
      @(negedge clk);
      second = {16'($urandom), 32'($urandom)};
      second_seq = {$urandom, $urandom};
      estimate = second;
      debt = second;
      ceiling = second;
      durable_seq = second_seq;
      check_read("ESTIMATE_HI", {16'b0, first[47:32]});
      check_read("DEBT_HI", {16'b0, debt_latched});
      check_read("CEILING_HI", {16'b0, ceiling_latched});
      check_read("DURABLE_SEQ_HI", first_seq[63:32]);
      // the HI word stays with the latched value until the next LO read
      check_read("ESTIMATE_HI", {16'b0, first[47:32]});
    end
    check_read("ESTIMATE_LO", estimate[31:0]);
    estimate_latched = estimate[47:32];
    check_read("ESTIMATE_HI", {16'b0, estimate_latched});
  endtask

  task automatic test_values();
    bit known;
    logic [31:0] want;
    for (int round = 0; round < 10; round++) begin
      @(negedge clk);
      randomize_values();
      {mounted, formatting, mounting, mount_failed, dump_active, dump_done, fatal, pf_latched} = 8'($urandom);
      {ht_busy, energy_low, hold_blk, hold_log, gc_active} = 5'($urandom);
      for (int i = 0; i < reg_count; i++) begin
        if (reg_access[i] != ACCESS_RO) continue;
        want = ro_value(reg_name[i], known);
        if (!known) fail($sformatf("no expected value for %s", reg_name[i]));
        check_read(reg_name[i], want);
      end
    end
    @(negedge clk);
    drop_levels();
    {formatting, mounting, dump_active, ht_busy, gc_active} = '0;
    check_write("IRQ_STATUS", 32'hFF, 1'b0);
  endtask

  task automatic test_cap_write();
    logic [31:0] value;
    value = $urandom;
    @(negedge clk);
    cap_write = 1'b1;
    cap_measured = value;
    @(negedge clk);
    cap_write = 1'b0;
    cap_measured = $urandom;
    check_read("CAP", value);
    expect_equal("CAP output after a measurement", cap, value);
  endtask

  // events are driven at falling edges and counted at the next rising edge
  task automatic run_events(input int cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      event_pulse = EVENTS'({$urandom, $urandom}) & EVENTS'({$urandom, $urandom});
      event_pulse[EV_PAD_UNITS] = 1'b0;
      event_pulse[EV_ADMIT_HELD] = 1'b0;
      pad_units = ($urandom_range(0, 3) == 0) ? 5'($urandom_range(1, 15)) : 5'd0;
      admit_held = 3'($urandom);
      for (int e = 0; e < EVENTS; e++) begin
        if (e == EV_PAD_UNITS) expected_count[e] += 32'(pad_units);
        else if (e == EV_ADMIT_HELD) expected_count[e] += 32'($countones(admit_held));
        else expected_count[e] += 32'(event_pulse[e]);
      end
    end
    @(negedge clk);
    event_pulse = '0;
    pad_units   = '0;
    admit_held  = '0;
  endtask

  task automatic check_counters();
    bit known;
    for (int i = 0; i < reg_count; i++) begin
      if (reg_name[i].substr(0, 3) == "CNT_") check_read(reg_name[i], ro_value(reg_name[i], known));
    end
  endtask

  task automatic test_counters();
    run_events(2000);
    check_counters();
    run_events(500);
    check_counters();
  endtask

  // the increments that the counters take at the next rising edge, for events driven now
  function automatic void drive_counted_events(bit active, ref logic [31:0] increment[EVENTS]);
    if (active) begin
      event_pulse = EVENTS'({$urandom, $urandom}) & EVENTS'({$urandom, $urandom});
      event_pulse[EV_PAD_UNITS] = 1'b0;
      event_pulse[EV_ADMIT_HELD] = 1'b0;
      pad_units = ($urandom_range(0, 1) == 0) ? 5'($urandom_range(1, 15)) : 5'd0;
    end else begin
      event_pulse = '0;
      pad_units   = '0;
    end
    for (int e = 0; e < EVENTS; e++) increment[e] = 32'(event_pulse[e]);
    increment[EV_PAD_UNITS] = 32'(pad_units);
    // held admissions are registered once before they are counted
    increment[EV_ADMIT_HELD] = 32'($countones(admit_held));
    admit_held = active ? 3'($urandom) : 3'd0;
  endfunction

  // A write to each counter, with events at every edge around it. The counter takes the written
  // value plus the events of the edge that completes the transfer, and counts on from there.
  task automatic test_counter_loads();
    logic [31:0] increment[EVENTS];
    for (int round = 0; round < 4 * EVENTS; round++) begin
      int target;
      logic [31:0] value;
      target = round % EVENTS;
      case (round / EVENTS)
        0: value = '0;
        1: value = 32'hFFFF_FFFF - 32'($urandom_range(0, 20));
        default: value = $urandom;
      endcase
      idle(3);
      // setup phase, access phase, completion edge, then one edge more
      for (int edge_index = 0; edge_index < 5; edge_index++) begin
        case (edge_index)
          0: begin
            psel = 1'b1;
            penable = 1'b0;
            pwrite = 1'b1;
            paddr = 12'h300 + 12'(4 * target);
            pwdata = value;
            pstrb = 4'hF;
          end
          1: penable = 1'b1;
          2: begin
            if (pready !== 1'b1 || pslverr !== 1'b0)
              fail("counter write not completed without error");
          end
          3: begin
            psel = 1'b0;
            penable = 1'b0;
            pwrite = 1'b0;
          end
          default: ;
        endcase
        drive_counted_events(edge_index < 4, increment);
        @(negedge clk);
        for (int e = 0; e < EVENTS; e++) begin
          if (edge_index == 2 && e == target) expected_count[e] = value + increment[e];
          else expected_count[e] += increment[e];
        end
      end
      if (pready !== 1'b0) fail("pready high after the counter write");
      drive_counted_events(1'b0, increment);
      @(negedge clk);
      for (int e = 0; e < EVENTS; e++) expected_count[e] += increment[e];
      checks++;
      check_counters();
    end
  endtask

  task automatic test_inflight_peak();
    for (int round = 0; round < 50; round++) begin
      @(negedge clk);
      map_inflight = 8'($urandom_range(0, 64));
      @(negedge clk);
      check_read("MAP_INFLIGHT", {16'b0, inflight_peak, map_inflight});
    end
  endtask

  // random accesses against the documented behaviour, with idle gaps
  task automatic test_random_traffic(input int transfers);
    logic [31:0] shadow[$];
    logic [31:0] value;
    logic [31:0] want;
    bit error;
    bit has_port;
    bit known;
    for (int i = 0; i < reg_count; i++) begin
      bit dummy;
      if (reg_access[i] == ACCESS_RW) begin
        read_reg(12'(reg_offset[i]), value, dummy);
        shadow.push_back(value);
      end else begin
        shadow.push_back('0);
      end
    end
    read_reg(12'(reg_offset[must_find("IRQ_STATUS")]), value, error);
    irq_status_model = value[7:0];
    for (int t = 0; t < transfers; t++) begin
      logic [11:0] addr;
      logic [3:0] strobe;
      bit write;
      int index;
      bit want_error;
      if ($urandom_range(0, 7) == 0) begin
        logic was_mounted;
        was_mounted = mounted;
        @(negedge clk);
        {mounted, formatting, mounting} = 3'($urandom) & 3'($urandom);
        if (mounted && !was_mounted) irq_status_model[0] = 1'b1;
      end
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 4));
      case ($urandom_range(
          0, 9
      ))
        0: addr = 12'($urandom);
        1: addr = 12'($urandom) & 12'hFFC;
        default: addr = 12'(reg_offset[$urandom_range(0, reg_count-1)]);
      endcase
      write  = $urandom_range(0, 1);
      strobe = ($urandom_range(0, 7) == 0) ? 4'($urandom) : 4'hF;
      value  = $urandom;
      index  = (addr[1:0] == 2'b00) ? word_index[addr[11:2]] : -1;
      if (index >= 0 && reg_name[index] == "CTRL" && write) begin
        value = 32'($urandom) & 32'hFFFF_FFF0;
      end
      want_error = (index < 0) || (write && ((strobe != 4'hF) || (reg_access[index] == ACCESS_RO) ||
          (reg_lock[index] && (mounted || formatting || mounting))));
      apb(write, addr, value, strobe, want, error);
      checks++;
      if (error != want_error) begin
        fail($sformatf(
             "random %s of 0x%03x strobe %x: pslverr %0d, expected %0d",
             write ? "write" : "read",
             addr,
             strobe,
             error,
             want_error
             ));
      end
      if (!want_error) begin
        if (write && reg_access[index] == ACCESS_W1C) begin
          irq_status_model = irq_status_model & ~value[7:0];
        end else if (write && reg_access[index] == ACCESS_RW) begin
          shadow[index] = value & reg_mask[index];
          want = port_value(reg_name[index], has_port);
          if (has_port)
            expect_equal($sformatf("output of %s", reg_name[index]), want, shadow[index]);
        end else if (!write) begin
          case (reg_access[index])
            ACCESS_RW:
            expect_equal($sformatf("random read of %s", reg_name[index]), want, shadow[index]);
            ACCESS_WO: expect_equal($sformatf("random read of %s", reg_name[index]), want, '0);
            ACCESS_W1C:
            expect_equal($sformatf("random read of %s", reg_name[index]), want, {
                         24'b0, irq_status_model});
            default: begin
              logic [31:0] ro;
              ro = ro_value(reg_name[index], known);
              if (reg_name[index].substr(
                      reg_name[index].len() - 3, reg_name[index].len() - 1
                  ) == "_HI") begin
                // the latches are covered by their own test
              end else begin
                if (!known) fail($sformatf("no expected value for %s", reg_name[index]));
                expect_equal($sformatf("random read of %s", reg_name[index]), want, ro);
              end
            end
          endcase
        end
      end
      if (!want_error && !write) note_latch(reg_name[index]);
    end
    @(negedge clk);
    {mounted, formatting, mounting} = '0;
  endtask

  // reset in the middle of an access and of event traffic, then a transfer right after reset
  task automatic test_reset_mid_traffic();
    logic [31:0] value;
    bit error;
    check_write("SNAP_INTERVAL", 32'h1234_5678, 1'b0);
    check_write("MAP_BASE_LO", 32'hABCD_E000, 1'b0);
    run_events(50);
    check_read("ESTIMATE_LO", estimate[31:0]);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 12'(reg_offset[must_find("IDLE_TIMEOUT")]);
    pwdata = 32'h0000_0001;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    event_pulse = '1;
    #2;
    apply_reset(3);
    // setup phase in the cycle after the first edge out of reset
    @(posedge clk);
    #1;
    if (pready !== 1'b0) fail("pready high at the first edge after reset");
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'(reg_offset[must_find("SNAP_INTERVAL")]);
    @(negedge clk);
    penable = 1'b1;
    if (pready !== 1'b0) fail("pready high one edge after reset");
    @(negedge clk);
    if (pready !== 1'b1) fail("first transfer after reset did not complete at the third edge");
    expect_equal("SNAP_INTERVAL after reset", prdata, reg_reset[must_find("SNAP_INTERVAL")]);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    test_reset_values();
    // an access phase already running when reset ends completes at the second edge, never the first
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    rst_n = 1'b0;
    paddr = 12'(reg_offset[must_find("ID")]);
    pwrite = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b1;
    @(negedge clk);
    if (pready !== 1'b0) fail("transfer completed at the first edge after reset");
    @(negedge clk);
    if (pready !== 1'b1) fail("held access not completed after reset");
    expect_equal("ID after reset", prdata, reg_reset[must_find("ID")]);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read_reg(12'(reg_offset[must_find("CNT_WRITES")]), value, error);
    expect_equal("counter after reset", value, '0);
  endtask

  initial begin
    int loaded;
    checks = 0;
    cycle = 0;
    format_pulses = 0;
    mount_pulses = 0;
    shutdown_pulses = 0;
    ht_pulses = 0;
    last_command_cycle = 0;
    last_complete_cycle = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    clear_inputs();

    loaded = tb_regs_load();
    if (loaded <= 0) begin
      $display(
          "FAIL tb_csr: the register documentation and the C header could not be read or disagree");
      $fatal(1, "register table");
    end
    reg_count = tb_regs_count();
    for (int w = 0; w < WORDS; w++) word_index[w] = -1;
    for (int i = 0; i < reg_count; i++) begin
      reg_name.push_back(tb_regs_name(i));
      reg_offset.push_back(tb_regs_offset(i));
      reg_access.push_back(tb_regs_access(i));
      reg_reset.push_back(32'(tb_regs_reset(i)));
      reg_lock.push_back(tb_regs_lock(i) != 0);
      reg_mask.push_back(32'(tb_regs_mask(i)));
      word_index[tb_regs_offset(i)/4] = i;
    end
    $display("tb_csr: %0d registers from the documentation", reg_count);

    apply_reset(5);
    @(negedge clk);
    test_reset_values();
    test_read_write();
    test_refusals();
    test_locks();
    test_ctrl();
    test_irq();
    test_latches();
    test_values();
    test_cap_write();
    test_counters();
    test_counter_loads();
    test_inflight_peak();
    test_random_traffic(4000);
    test_reset_mid_traffic();
    idle(5);
    $display("PASS tb_csr: %0d checks in %0d cycles", checks, cycle);
    $finish;
  end

endmodule
