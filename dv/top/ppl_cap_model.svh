class ppl_cap_model;
  virtual ppl_power_if vif;
  virtual ppl_sys_if sys;
  ppl_tb_config cfg;

  real capacitance;
  real energy;
  real test_amps = 0.5;
  real charge_amps = 2.0;
  bit supply_lost;
  int forced_code = -1;
  int noise_lsb;
  int last_code;
  real energy_at_cut;
  real used_since_cut;
  longint load_cycles;

  function new(virtual ppl_power_if vif, virtual ppl_sys_if sys, ppl_tb_config cfg);
    this.vif = vif;
    this.sys = sys;
    this.cfg = cfg;
    capacitance = cfg.cap_farads;
    energy = 0.5 * capacitance * cfg.v_full * cfg.v_full;
  endfunction

  function real volts();
    return energy > 0.0 ? $sqrt(2.0 * energy / capacitance) : 0.0;
  endfunction

  // flash work runs from the capacitor only once the supply is gone
  function void consume(real joules);
    if (supply_lost) begin
      energy -= joules;
      used_since_cut += joules;
    end
  endfunction

  function void cut_supply();
    supply_lost = 1;
    energy_at_cut = energy;
    used_since_cut = 0.0;
  endfunction

  // a capacitor that aged keeps its voltage and loses stored energy
  function void set_capacitance(real farads);
    real v = volts();
    capacitance = farads;
    energy = 0.5 * farads * v * v;
  endfunction

  function int code_of(real v);
    int code = int'($floor(v / cfg.lsb_volts));
    if (noise_lsb > 0) begin
      code += ppl_tb_random::range(-noise_lsb, noise_lsb);
    end
    return code < 0 ? 0 : code > 4095 ? 4095 : code;
  endfunction

  // samples arrive at a random rate around the configured period
  function int next_gap();
    return cfg.adc_period <= 1 ? 1 :
        ppl_tb_random::range(cfg.adc_period / 2, cfg.adc_period * 3 / 2);
  endfunction

  function bit below_vmin();
    return volts() <= real'(cfg.vmin_code) * cfg.lsb_volts;
  endfunction

  task run();
    int phase = 0;
    int gap = next_gap();
    vif.adc_valid <= 0;
    vif.adc_code  <= 0;
    forever begin
      real dt = cfg.clock_period();
      real v;
      @(posedge vif.clk);
      v = volts();

      // the test load draws a constant current while the charger is off
      if (vif.holdup_load_en === 1'b1) begin
        energy -= v * test_amps * dt;
        if (supply_lost) begin
          used_since_cut += v * test_amps * dt;
        end
        load_cycles++;
      end else if (!supply_lost && v < cfg.v_full) begin
        energy += v * charge_amps * dt;
        if (volts() > cfg.v_full) begin
          energy = 0.5 * capacitance * cfg.v_full * cfg.v_full;
        end
      end
      if (supply_lost) begin
        energy -= cfg.static_watts * dt;
        used_since_cut += cfg.static_watts * dt;
      end
      if (energy < 0.0) begin
        energy = 0.0;
      end

      phase++;
      if (phase >= gap) begin
        phase = 0;
        gap = next_gap();
        last_code = forced_code >= 0 ? forced_code : code_of(volts());
        vif.adc_valid <= 1;
        vif.adc_code  <= last_code[ADC_W-1:0];
      end else begin
        vif.adc_valid <= 0;
      end
    end
  endtask
endclass
