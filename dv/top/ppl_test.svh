virtual class ppl_test;
  ppl_env env;
  ppl_tb_config cfg;
  ppl_host host;

  function new(ppl_env env);
    this.env  = env;
    this.cfg  = env.cfg;
    this.host = env.host;
    env.test  = this;
  endfunction

  pure virtual task body();

  // called after a dump has ended and before the flash loses power
  virtual task dump_ended();
  endtask

  // called as the flash and DRAM lose power, at the end of a dump or at Vmin
  virtual function void power_lost();
  endfunction

  task write(int lpa, int stream = 0);
    int slot;
    host.write(lpa, stream, slot);
  endtask

  task expect_counter(bit [11:0] addr, string name, int expected);
    bit [31:0] value;
    env.reg_read(addr, value);
    ppl_tb_report::check(value == expected, $sformatf(
                         "%s reads %0d, the testbench counted %0d", name, value, expected));
  endtask

  task expect_status_bits(bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    env.reg_read(STATUS, value);
    ppl_tb_report::check((value & mask) == expected, $sformatf(
                         "%s: STATUS %h, expected %h under mask %h", what, value, expected, mask));
  endtask
endclass
