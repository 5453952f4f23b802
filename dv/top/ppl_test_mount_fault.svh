// DRAM error responses while a format or mount runs, and a format requested while fatal
virtual class ppl_test_mount_fault extends ppl_test;
  localparam longint FATAL_BOUND = 2_000;
  localparam longint END_BOUND = 100_000;
  localparam longint AT_ONCE_BOUND = 100;
  localparam longint QUIET_CYCLES = 20_000;

  ppl_flash_tally tally;
  int error_skip;
  bit [1:0] error_resp;
  longint error_cycle;
  longint aw_count;

  function new(ppl_env env);
    super.new(env);
    tally = new(env.cfg, env.nand_array, env.sys);
    tally.attach();
    if (!$test$plusargs("watchdog")) begin
      cfg.watchdog_cycles = 800_000;
    end
  endfunction

  // eight seeds in a row give every pair of response number and error
  function void draw_error(int responses);
    error_skip = int'(cfg.seed % longint'(responses));
    error_resp = (cfg.seed + cfg.seed / longint'(responses)) % 2 == 1 ?
        ppl_dram_model::RESP_DECERR : ppl_dram_model::RESP_SLVERR;
  endfunction

  function string resp_name(bit [1:0] resp);
    return resp == ppl_dram_model::RESP_DECERR ? "DECERR" : "SLVERR";
  endfunction

  task count_writes();
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.rst_n === 1'b1 && env.dram.vif.awvalid && env.dram.vif.awready) begin
        aw_count++;
      end
    end
  endtask

  function int sum(int counts[ppl_flash_tally::KINDS]);
    int total = 0;
    foreach (counts[k]) begin
      total += counts[k];
    end
    return total;
  endfunction

  function int flash_requests();
    return sum(tally.requests);
  endfunction

  function int issued(int earlier[ppl_flash_tally::KINDS], int kind);
    return tally.requests[kind] - earlier[kind];
  endfunction

  function int flash_owed();
    int total = 0;
    foreach (tally.outstanding[k]) begin
      total += tally.outstanding[k];
    end
    return total;
  endfunction

  // blank volume, programmed, then the command with an error armed on one client
  task start_with_error(bit [31:0] command, int id, string what, output bit given);
    longint start;
    draw_error(4);
    env.cycles(4);
    env.check_identity();
    env.configure();
    env.dram.inject_write_error(id, error_skip, error_resp);
    ppl_tb_report::info($sformatf("%s: %s on write response %0d of ID %0d", what,
                                  resp_name(error_resp), error_skip + 1, id));
    start = env.sys.cycle;
    env.reg_write(CTRL, command);

    while (env.dram.error_cycles.size() == 0 && env.sys.cycle - start < END_BOUND) begin
      env.cycles(1);
    end
    given = env.dram.error_cycles.size() > 0;
    ppl_tb_report::check(given, $sformatf("%s: the injected error was never given", what));
    if (given) begin
      error_cycle = env.dram.error_cycles[0];
      ppl_tb_report::info($sformatf("%s: error response at cycle %0d, %0d cycles after the command",
                                    what, error_cycle, error_cycle - start));
    end
  endtask

  // findings of one stage, reported as one line so that a known failure has one text
  string findings;

  function void note(bit condition, string text);
    ppl_tb_report::checks++;
    if (!condition) begin
      findings = findings == "" ? text : {findings, ", ", text};
    end
  endfunction

  function bit stage_failed(string what, string stage);
    bit failed = findings != "";
    if (failed) begin
      ppl_tb_report::error($sformatf("%s %s: %s", what, stage, findings));
    end
    findings = "";
    return failed;
  endfunction

  // STATUS is read back to back, so the delay is exact to within one APB read
  task measure_fatal_delay(string what);
    bit [31:0] status;
    do begin
      env.reg_read(STATUS, status);
    end while ((status & STATUS_FATAL_MASK) == 0 && env.sys.cycle - error_cycle <= FATAL_BOUND);
    if ((status & STATUS_FATAL_MASK) != 0) begin
      ppl_tb_report::info($sformatf("%s: fatal state read %0d cycles after the error response",
                                    what, env.sys.cycle - error_cycle));
    end
    note((status & STATUS_FATAL_MASK) != 0, $sformatf(
         "STATUS %h without FATAL %0d cycles after the error response", status, FATAL_BOUND));
  endtask

  task wait_end(string what, output bit [31:0] status);
    bit [31:0] busy = STATUS_FORMATTING_MASK | STATUS_MOUNTING_MASK;
    bit [31:0] ended = STATUS_MOUNTED_MASK | STATUS_MOUNT_FAILED_MASK;
    forever begin
      env.reg_read(STATUS, status);
      if ((status & busy) == 0 && (status & ended) != 0) begin
        ppl_tb_report::info($sformatf("%s: STATUS %h %0d cycles after the error response", what,
                                      status, env.sys.cycle - error_cycle));
        return;
      end
      if (env.sys.cycle - error_cycle > END_BOUND) begin
        note(0, $sformatf("no end %0d cycles after the error response", END_BOUND));
        return;
      end
      env.cycles(8);
    end
  endtask

  // the end state of a format or mount that a fatal fault stopped
  task note_failed(bit [31:0] status, int error_a, int error_b);
    string errors = error_a == error_b ? $sformatf("%0d", error_a) :
        $sformatf("%0d or %0d", error_a, error_b);
    bit [31:0] progress;
    bit [31:0] events;
    env.reg_read(RCV_STATUS, progress);
    env.reg_read(IRQ_STATUS, events);
    note((status & (STATUS_MOUNTED_MASK | STATUS_FORMATTING_MASK | STATUS_MOUNTING_MASK |
                    STATUS_MOUNT_FAILED_MASK | STATUS_FATAL_MASK)) ==
         (STATUS_MOUNT_FAILED_MASK | STATUS_FATAL_MASK), $sformatf(
         "STATUS %h where MOUNT_FAILED and FATAL alone are expected", status));
    note(progress[3:0] == 4'd8 && (int'(progress[11:8]) == error_a ||
                                   int'(progress[11:8]) == error_b), $sformatf(
         "RCV_STATUS %h where STATE 8 and ERROR %s are expected", progress, errors));
    note((events & (IRQ_STATUS_MOUNT_DONE_MASK | IRQ_STATUS_MOUNT_FAILED_MASK |
                    IRQ_STATUS_FATAL_MASK)) ==
         (IRQ_STATUS_MOUNT_FAILED_MASK | IRQ_STATUS_FATAL_MASK), $sformatf(
         "IRQ_STATUS %h where MOUNT_FAILED and FATAL are expected", events));
    note(env.power.irq === 1'b1, "irq low");
  endtask

  task note_nothing_owed();
    note(env.dram.waiting() == 0, $sformatf("%0d DRAM bursts unanswered", env.dram.waiting()));
    note(flash_owed() == 0, $sformatf("%0d flash operations outstanding", flash_owed()));
  endtask

  task fail_by_error(bit [31:0] command, int id, int error_a, int error_b, string what);
    bit [31:0] status;
    bit given;
    start_with_error(command, id, what, given);
    if (!given) begin
      return;
    end

    measure_fatal_delay(what);
    wait_end(what, status);
    if ((status & (STATUS_FORMATTING_MASK | STATUS_MOUNTING_MASK)) == 0) begin
      note_nothing_owed();
    end
    note_failed(status, error_a, error_b);
    if (stage_failed(what, "did not end with MOUNT_FAILED and FATAL")) begin
      return;
    end

    // a format or mount that failed stays failed
    env.cycles(5_000);
    env.reg_read(STATUS, status);
    note((status & (STATUS_MOUNTED_MASK | STATUS_FORMATTING_MASK | STATUS_MOUNTING_MASK)) == 0,
         $sformatf("STATUS %h 5,000 cycles after the failure", status));
    void'(stage_failed(what, "did not stay failed"));
  endtask
endclass

// an error response to one of the first log writer writes of a format on a blank volume
class ppl_test_format_log_write_error extends ppl_test_mount_fault;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    fail_by_error(CTRL_FORMAT_MASK, DRAM_JRNL, 2, 7, "format with a failed log writer write");
  endtask
endclass

// an error response to one of the first map fill writes of a mount on a blank volume
class ppl_test_mount_fill_error extends ppl_test_mount_fault;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    // the anchor search of a blank volume can end with error 1 before the error response comes
    fail_by_error(CTRL_MOUNT_MASK, DRAM_RCV, 1, 2, "mount with a failed map fill write");
  endtask
endclass

// a format that failed on a DRAM error, then a format and a mount while fatal
class ppl_test_format_while_fatal extends ppl_test_mount_fault;
  function new(ppl_env env);
    super.new(env);
  endfunction

  // the command must fail without waiting on DRAM or flash, whose round trips exceed the bound
  task request_while_fatal(bit [31:0] command, string what);
    bit [31:0] status;
    bit [31:0] events;
    bit [31:0] rdata;
    bit slverr;
    int requests_before[ppl_flash_tally::KINDS] = tally.requests;
    longint writes_before = aw_count;
    longint start;

    env.reg_write(IRQ_STATUS, IRQ_STATUS_MOUNT_DONE_MASK | IRQ_STATUS_MOUNT_FAILED_MASK);
    env.reg_read(IRQ_STATUS, events);
    ppl_tb_report::check((events & IRQ_STATUS_MOUNT_FAILED_MASK) == 0, $sformatf(
                         "%s: IRQ_STATUS %h after clearing", what, events));
    env.reg_access(1, CTRL, command, 4'hf, rdata, slverr);
    note(!slverr, "PSLVERR on the CTRL write");
    start = env.sys.cycle;

    do begin
      env.reg_read(IRQ_STATUS, events);
    end while ((events & IRQ_STATUS_MOUNT_FAILED_MASK) == 0 &&
               env.sys.cycle - start <= AT_ONCE_BOUND);
    env.reg_read(STATUS, status);
    ppl_tb_report::info($sformatf("%s: IRQ_STATUS %h, STATUS %h %0d cycles after the command",
                                  what, events, status, env.sys.cycle - start));
    note((events & IRQ_STATUS_MOUNT_FAILED_MASK) != 0, $sformatf(
         "no MOUNT_FAILED interrupt %0d cycles after the command", AT_ONCE_BOUND));
    note_failed(status, 7, 7);

    env.cycles(QUIET_CYCLES);
    env.reg_read(STATUS, status);
    note((status & (STATUS_MOUNTED_MASK | STATUS_FORMATTING_MASK | STATUS_MOUNTING_MASK)) == 0,
         $sformatf("STATUS %h %0d cycles after the command", status, QUIET_CYCLES));
    note(flash_requests() == sum(requests_before), $sformatf(
         "%0d flash operations issued, %0d of them erases", flash_requests() - sum(
         requests_before), issued(requests_before, ppl_flash_tally::ERASE)));
    note(aw_count == writes_before, $sformatf("%0d DRAM writes issued", aw_count - writes_before));
    void'(stage_failed(what, "did not fail at once without touching flash or DRAM"));
  endtask

  task body();
    bit [31:0] status;
    bit given;
    string what = "format with a failed map fill write";

    fork
      count_writes();
    join_none
    start_with_error(CTRL_FORMAT_MASK, DRAM_RCV, what, given);
    if (!given) begin
      return;
    end
    wait_end(what, status);
    if ((status & (STATUS_FORMATTING_MASK | STATUS_MOUNTING_MASK)) == 0) begin
      note_nothing_owed();
    end
    note_failed(status, 2, 2);
    if (stage_failed(what, "did not end with MOUNT_FAILED and FATAL")) begin
      return;
    end

    request_while_fatal(CTRL_FORMAT_MASK, "format in the fatal state");

    // CTRL refuses the mount while the format runs or after it has mounted
    env.reg_read(STATUS, status);
    if ((status & (STATUS_MOUNTED_MASK | STATUS_FORMATTING_MASK)) != 0) begin
      ppl_tb_report::info($sformatf("mount in the fatal state not run, STATUS %h", status));
      return;
    end
    request_while_fatal(CTRL_MOUNT_MASK, "mount in the fatal state");
  endtask
endclass
