// reset at random points of random traffic, then recovery by format, or by mount once it exists
class ppl_test_reset_mid_traffic extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task recover();
    env.configure();
    if (cfg.reset_recovery == "mount") begin
      env.mount();
    end else begin
      env.format();
    end
  endtask

  task body();
    bit [31:0] value;
    env.bring_up();
    for (int round = 0; round < 3; round++) begin
      host.stop_traffic = 0;
      fork
        host.random_traffic(600, 0, 1024, 50, 35, 15);
      join_none
      env.cycles(ppl_tb_random::range(500, 6000));
      host.stop_traffic = 1;
      env.reset_dut(ppl_tb_random::range(1, 20));

      host.read(0);
      env.reg_read(STATUS, value);
      ppl_tb_report::check(
          (value & (STATUS_MOUNTED_MASK | STATUS_FATAL_MASK | STATUS_PF_LATCHED_MASK)) == 0,
          $sformatf("STATUS %h after reset", value));
      host.wait_idle(100_000);
      recover();
      if (cfg.reset_recovery == "mount") begin
        env.read_back(0, 1024);
      end
    end
    host.stop_traffic = 0;
    host.random_traffic(600, 0, 1024, 50, 35, 15);
    env.drain();
    env.read_back(0, 1024);
    env.scan_map();
  endtask
endclass

// the first edges after reset
class ppl_test_first_cycle_after_reset extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  // hold reset, queue a descriptor and an APB read so both start in the first cycle they may
  task one_reset(int length);
    bit [31:0] status;
    bit slverr;
    longint edge0;
    longint apb_done;

    @(negedge env.sys.clk);
    env.sys.rst_n = 0;
    ppl_model_dut_reset(env.sys.cycle, 0);
    host.read(0);
    for (int c = 0; c < CHANNELS; c++) begin
      env.channels[c].stray_op_id = 16'hf000 + c;
    end
    env.cycles(length);
    host.reset_dropped();
    @(posedge env.sys.clk);
    env.sys.rst_n <= 1;

    @(posedge env.sys.clk);
    edge0 = env.sys.cycle;
    ppl_tb_report::check(env.cmd.vif.tready === 1'b0, "s_cmd_tready high at E0");
    fork
      begin
        env.reg_access(0, STATUS, 0, 4'h0, status, slverr);
        apb_done = env.sys.cycle;
      end
    join_none
    @(posedge env.sys.clk);
    ppl_tb_report::check(env.cmd.vif.tready === 1'b1, "s_cmd_tready low in the cycle after E0");
    ppl_tb_report::check(env.dram.vif.bready === 1'b1 && env.dram.vif.rready === 1'b1,
                         "m_axi_bready or m_axi_rready low in the cycle after E0");
    for (int c = 0; c < CHANNELS; c++) begin
      ppl_tb_report::check(env.channels[c].vif.sts_tready === 1'b1, $sformatf(
                           "s_fl_sts_tready[%0d] low in the cycle after E0", c));
    end
    env.cycles(4);
    ppl_tb_report::check(apb_done - edge0 == 3, $sformatf(
                         "APB read set up after E0 completed %0d edges after E0", apb_done - edge0
                         ));
    ppl_tb_report::check(!slverr && (status & STATUS_MOUNTED_MASK) == 0, $sformatf(
                         "STATUS %h, PSLVERR %0d after reset", status, slverr));
    host.wait_idle(10_000);
  endtask

  task body();
    bit [31:0] value;
    bit [31:0] unused;
    bit slverr;
    env.cpl.stall = 0;
    env.apb.idle_max = 0;
    one_reset(1);
    one_reset(2);
    one_reset(5);
    one_reset(13);

    // power-fail in the first cycle after reset, while unmounted, refuses format
    @(negedge env.sys.clk);
    env.sys.rst_n = 0;
    ppl_model_dut_reset(env.sys.cycle, 0);
    env.cycles(3);
    @(posedge env.sys.clk);
    env.sys.rst_n <= 1;
    @(posedge env.sys.clk);
    env.power.power_fail <= 1;
    env.cycles(cfg.pf_filter + 8);
    env.reg_read(STATUS, value);
    ppl_tb_report::check((value & STATUS_PF_LATCHED_MASK) != 0, $sformatf(
                         "STATUS %h, power-fail not latched", value));
    env.configure();
    env.reg_access(1, CTRL, CTRL_FORMAT_MASK, 4'hf, unused, slverr);
    ppl_tb_report::check(slverr, "FORMAT accepted with power-fail latched");
    env.power.power_fail <= 0;
    env.reset_dut(4);
    env.reg_read(STATUS, value);
    ppl_tb_report::check((value & STATUS_PF_LATCHED_MASK) == 0, "power-fail latch survived reset");

    // format started right after reset, then ordinary traffic
    env.configure();
    env.format();
    env.cpl.stall = cfg.cpl_stall;
    env.apb.idle_max = cfg.apb_idle_max;
    host.random_traffic(300, 0, 256, 50, 40, 10);
    env.drain();
    env.read_back(0, 256);
    env.scan_map();
  endtask
endclass

// power-fail pulses just below and above the filter length, and the latch held until reset
class ppl_test_power_fail_filter extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task pulse(int cycles);
    @(posedge env.sys.clk);
    env.power.power_fail <= 1;
    env.cycles(cycles);
    env.power.power_fail <= 0;
    env.cycles(8);
  endtask

  task body();
    int filters[3] = '{16, 5, 40};
    bit [31:0] status;
    env.cycles(4);
    foreach (filters[i]) begin
      int filter = filters[i];
      env.reg_write(POWER_FAIL_FILTER, filter);
      pulse(filter - 2);
      env.reg_read(STATUS, status);
      ppl_tb_report::check((status & STATUS_PF_LATCHED_MASK) == 0, $sformatf(
                           "pulse of %0d cycles latched with a filter of %0d", filter - 2, filter));
      pulse(filter + 3);
      env.cycles(100);
      env.reg_read(STATUS, status);
      ppl_tb_report::check(
          (status & STATUS_PF_LATCHED_MASK) != 0, $sformatf(
          "pulse of %0d cycles not latched with a filter of %0d", filter + 3, filter));
      env.reset_dut(4);
      env.reg_read(STATUS, status);
      ppl_tb_report::check((status & STATUS_PF_LATCHED_MASK) == 0, "latch survived reset");
    end
  endtask
endclass
