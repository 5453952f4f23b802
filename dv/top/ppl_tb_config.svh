class ppl_tb_config;
  ppl_cfg_t geometry;
  int dies;
  string test_name = "top_smoke";
  longint unsigned seed;
  longint watchdog_cycles = 3_000_000;
  int commands = 2000;

  // dram layout, byte addresses
  longint unsigned map_base;
  longint unsigned slot_base;
  longint unsigned gc_base;
  longint unsigned log_base;
  longint unsigned stage_base;
  longint unsigned pad_addr;
  longint unsigned dest_base;
  int dest_units = 256;
  longint unsigned log_bytes = 64'h20_0000;
  longint unsigned stage_bytes = 64'h20_0000;

  // latencies and operation times, in cycles
  int dram_latency = 120;
  int t_read = 120;
  int t_read_slc = 60;
  int t_prog_tlc = 2400;
  int t_prog_slc = 400;
  int t_erase = 4800;

  // percent of cycles in which a testbench ready or valid is held low
  int axi_stall = 20;
  int fl_req_stall = 20;
  int fl_sts_stall = 20;
  int cpl_stall = 20;
  int cmd_gap = 10;
  int apb_idle_max = 2;
  bit axi_interleave = 1;

  // flash faults
  int factory_bad_permille = 0;
  int program_fail_permille = 0;
  int data_program_fail_permille = 0;
  int erase_fail_permille = 0;
  bit strict_page_order = 1;

  // block settings written at bring-up
  int idle_timeout = 1500;
  int trim_chunk = 4092;
  int host_reserve = 4;
  int gc_watermark = 8;
  int log_reserve = 32;
  int snap_interval = 1024;
  int pf_filter = 16;
  int max_outstanding = 200;

  // capacitor, ADC and costs (joules per operation)
  real cap_farads = 4.7e-3;
  real lsb_volts = 0.01;
  real v_full = 35.0;
  int vmin_code = 2000;
  int adc_period = 32;
  int adc_window = 16;
  real headroom = 0.85;
  real static_watts = 2.0;
  real cost_tlc_prog = 60.0e-6;
  real cost_slc_prog = 20.0e-6;
  real cost_read = 5.0e-6;
  real cost_erase = 30.0e-6;
  real cost_log_page = 25.0e-6;
  real cost_fixed = 0.2;
  real cost_erase_margin = 1.0e-3;

  // persistence across simulator runs
  string nand_load = "";
  string nand_save = "";
  string model_load = "";
  string model_save = "";
  string reset_recovery = "format";
  longint cut_cycle = 0;

  function new();
    geometry = `PPL_TB_CFG;
    dies = geometry.channels * geometry.dies_per_channel;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = $urandom();
    end
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("commands=%d", commands));
    void'($value$plusargs("axi_stall=%d", axi_stall));
    void'($value$plusargs("fl_req_stall=%d", fl_req_stall));
    void'($value$plusargs("fl_sts_stall=%d", fl_sts_stall));
    void'($value$plusargs("cpl_stall=%d", cpl_stall));
    void'($value$plusargs("axi_interleave=%d", axi_interleave));
    void'($value$plusargs("t_read=%d", t_read));
    void'($value$plusargs("t_read_slc=%d", t_read_slc));
    void'($value$plusargs("cut_cycle=%d", cut_cycle));
    void'($value$plusargs("t_prog_tlc=%d", t_prog_tlc));
    void'($value$plusargs("t_prog_slc=%d", t_prog_slc));
    void'($value$plusargs("t_erase=%d", t_erase));
    void'($value$plusargs("factory_bad_permille=%d", factory_bad_permille));
    void'($value$plusargs("program_fail_permille=%d", program_fail_permille));
    void'($value$plusargs("data_program_fail_permille=%d", data_program_fail_permille));
    void'($value$plusargs("erase_fail_permille=%d", erase_fail_permille));
    void'($value$plusargs("nand_load=%s", nand_load));
    void'($value$plusargs("nand_save=%s", nand_save));
    void'($value$plusargs("model_load=%s", model_load));
    void'($value$plusargs("model_save=%s", model_save));
    void'($value$plusargs("reset_recovery=%s", reset_recovery));
    read_energy_plusargs();
    ppl_tb_random::seed(seed);
    place_regions();
  endfunction

  // a power-cut run needs a holdup of thousands of cycles, not of a real second
  function void read_energy_plusargs();
    int value;
    if ($value$plusargs("cap_uf=%d", value)) begin
      cap_farads = real'(value) * 1.0e-6;
    end
    if ($value$plusargs("static_mw=%d", value)) begin
      static_watts = real'(value) * 1.0e-3;
    end
    if ($value$plusargs("cost_fixed_uj=%d", value)) begin
      cost_fixed = real'(value) * 1.0e-6;
    end
    if ($value$plusargs("headroom_pct=%d", value)) begin
      headroom = real'(value) / 100.0;
    end
    void'($value$plusargs("vmin_code=%d", vmin_code));
  endfunction

  // regions in a random part of the 40-bit space, with random gaps, so a block that ignores a base fails
  function void place_regions();
    longint unsigned next = longint'(ppl_tb_random::range(1, 200)) << 28;
    map_base = next;
    next = align(map_base + 4 * longint'(geometry.lpas));
    slot_base = next;
    next = align(slot_base + 4096 * longint'(geometry.slots));
    gc_base = next;
    next = align(gc_base + 4096 * longint'(geometry.gc_slots));
    log_base = next;
    next = align(log_base + log_bytes);
    stage_base = next;
    next = align(stage_base + stage_bytes);
    pad_addr = next;
    next = align(pad_addr + 4096);
    dest_base = next;
  endfunction

  function longint unsigned align(longint unsigned address);
    longint unsigned gap = 4096 * longint'(ppl_tb_random::range(0, 15));
    return ((address + 4095) & ~64'hfff) + gap;
  endfunction

  function real clock_period();
    return 3.125e-9;
  endfunction

  function int unsigned q32(real value);
    return int'(longint'(value * 4294967296.0));
  endfunction

  function int unsigned cost_units(real joules);
    return int'(longint'(joules * 4294967296.0));
  endfunction
endclass
