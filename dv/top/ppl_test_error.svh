// a DRAM error response makes the block fatal, once on a read and once on a write
class ppl_test_dram_error extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task one_error(bit on_write, int client);
    bit [31:0] value;
    longint start;
    int fatal_ends = 0;
    int ids[$];
    int errors_before;

    env.bring_up();
    host.stop_traffic = 0;
    fork
      host.random_traffic(600, 0, 1024, 60, 30, 10);
    join_none
    env.cycles(3000);
    errors_before = env.dram.error_cycles.size();
    if (on_write) begin
      env.dram.inject_write_error(client);
    end else begin
      env.dram.inject_read_error(client);
    end
    start = env.sys.cycle;
    while (env.dram.error_cycles.size() == errors_before && env.sys.cycle - start < 200_000) begin
      env.cycles(1);
    end
    ppl_tb_report::check(
        env.sys.cycle - start < 200_000, $sformatf(
        "the injected error (write %0d) for client %0d was never given", on_write, client));
    env.cycles(300);
    host.stop_traffic = 1;

    env.reg_read(STATUS, value);
    ppl_tb_report::check((value & STATUS_FATAL_MASK) != 0, $sformatf(
                         "STATUS %h, FATAL not set", value));
    env.reg_read(IRQ_STATUS, value);
    ppl_tb_report::check((value & IRQ_STATUS_FATAL_MASK) != 0, $sformatf(
                         "IRQ_STATUS %h, FATAL not set", value));
    ppl_tb_report::check(env.power.irq === 1'b1, "irq low with FATAL set and enabled");

    // later descriptors all end fatal
    host.keep_status = 1;
    write(100, 0);
    ids.push_back(host.last_id);
    host.read(101);
    ids.push_back(host.last_id);
    host.trim(102, 3);
    ids.push_back(host.last_id);
    host.wait_idle(400_000);
    foreach (ids[i]) begin
      if (host.status_of.exists(ids[i]) && host.status_of[ids[i]] == ST_FATAL) begin
        fatal_ends++;
      end
    end
    ppl_tb_report::check(fatal_ends == 3, "descriptors after the error did not end ST_FATAL");
    host.keep_status = 0;

    env.reset_dut(8);
    env.reg_read(STATUS, value);
    ppl_tb_report::check((value & STATUS_FATAL_MASK) == 0, "FATAL survived reset");
    ppl_tb_report::check(env.power.irq === 1'b0, "irq high after reset");
  endtask

  // the log writer reads the map for snapshots, so a short interval keeps its client busy
  task body();
    cfg.snap_interval = 32;
    one_error(0, DRAM_MAP);
    one_error(1, DRAM_MAP);
    one_error(0, DRAM_JRNL);
    one_error(1, DRAM_JRNL);
  endtask
endclass

// every completion status a check can give, and the order of the checks
class ppl_test_error_status extends ppl_test;
  int expected_of[int];
  int slots_named[$];

  function new(ppl_env env);
    super.new(env);
  endfunction

  task send(int opcode, int stream, int lpa, int unsigned operand, int expected,
            bit [31:0] reserved3 = 0, bit [3:0] reserved0 = 0);
    cmd_desc_t desc = '0;
    int cmd_id;
    desc.opcode = 4'(opcode);
    desc.stream = 3'(stream);
    desc.lpa = 31'(lpa);
    desc.operand = operand;
    desc.reserved3 = reserved3;
    desc.reserved0 = reserved0;
    host.raw(CMD_DATA_W'(desc), opcode == HOP_WRITE ? host.next_token() : 0, cmd_id);
    expected_of[cmd_id] = expected;
    if (opcode == HOP_WRITE && operand < cfg.geometry.slots && expected != ST_OK) begin
      slots_named.push_back(int'(operand));
    end
  endtask

  task apb_expect(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit slverr,
                  string what);
    bit [31:0] rdata;
    bit got;
    env.reg_access(write, addr, data, strb, rdata, got);
    ppl_tb_report::check(got == slverr, $sformatf("%s: PSLVERR %0d", what, got));
  endtask

  task body();
    int lpas = int'(cfg.geometry.lpas);
    int slots = int'(cfg.geometry.slots);
    int held_slot;
    bit [31:0] value;

    host.keep_status = 1;
    env.cycles(4);
    env.configure();

    // before mount only the opcode check comes first
    send(HOP_READ, 0, 0, host.dest_unit(0), ST_NOT_MOUNTED);
    send(HOP_WRITE, 0, 0, 0, ST_NOT_MOUNTED);
    send(0, 0, 0, 0, ST_BAD_OPCODE);
    send(9, 0, lpas, 0, ST_BAD_OPCODE);
    host.wait_idle(10_000);
    apb_expect(1, CTRL, 32'h3, 4'hf, 1, "CTRL with two command bits");
    env.format();

    write(10, 0);
    write(11, 1);
    host.wait_idle(100_000);

    for (int opcode = 0; opcode < 16; opcode++) begin
      if (opcode < HOP_WRITE || opcode > HOP_TRIM) begin
        send(opcode, 0, 10, 1, ST_BAD_OPCODE);
      end
    end
    send(HOP_READ, 0, lpas, host.dest_unit(1), ST_LPA_RANGE);
    send(HOP_READ, 0, 32'h7fff_ffff, host.dest_unit(1), ST_LPA_RANGE);
    send(HOP_WRITE, 7, lpas, 5, ST_LPA_RANGE);
    send(HOP_TRIM, 0, lpas, 0, ST_LPA_RANGE);
    send(HOP_TRIM, 0, lpas - 1, 2, ST_LPA_RANGE);
    send(HOP_TRIM, 0, 10, 32'hffff_ffff, ST_LPA_RANGE);
    send(HOP_TRIM, 0, 10, 0, ST_BAD_FIELD);
    for (int stream = int'(cfg.geometry.host_streams); stream < 8; stream++) begin
      send(HOP_WRITE, stream, 12, 6, ST_BAD_FIELD);
    end
    send(HOP_WRITE, 4, 12, 999, ST_BAD_FIELD);
    for (int bit_index = 28; bit_index < 32; bit_index++) begin
      send(HOP_READ, 0, 10, host.dest_unit(2) | (1 << bit_index), ST_BAD_FIELD);
    end
    send(HOP_WRITE, 0, 12, slots, ST_BAD_SLOT);
    send(HOP_WRITE, 0, 12, 32'hffff_ffff, ST_BAD_SLOT);
    send(HOP_WRITE, 0, 12, 32'h0001_0000 + 6, ST_BAD_SLOT);
    host.wait_idle(100_000);

    // a slot the block still holds
    env.cpl.hold = 1;
    env.cycles(4);
    write(14, 2);
    env.cycles(400);
    held_slot = -1;
    for (int s = 0; s < slots && held_slot < 0; s++) begin
      if (ppl_model_slot_owner(s) == 1 && ppl_model_slot_lpa(s) == 14) begin
        held_slot = s;
      end
    end
    ppl_tb_report::check(held_slot >= 0, "no slot held by the block to name");
    if (held_slot >= 0) begin
      send(HOP_WRITE, 0, 13, held_slot, ST_BAD_SLOT);
    end
    env.cycles(200);
    env.cpl.hold = 0;

    // reserved bits without a check are ignored
    send(HOP_READ, 7, 10, host.dest_unit(3), ST_OK, 32'hffff_ffff, 4'hf);
    send(HOP_TRIM, 5, 20, 2, ST_OK, 32'h1234_5678, 4'h3);
    host.wait_idle(100_000);

    // content unchanged, and every slot named by a refused write still with the host
    env.read_back(10, 4);
    foreach (slots_named[i]) begin
      int slot = slots_named[i];
      if (slot != held_slot && ppl_model_slot_owner(slot) == 0 && !host.slot_reserved[slot]) begin
        host.slot_reserved[slot] = 1;
        host.write_slot(40 + i, 0, slot);
        expected_of[host.last_id] = ST_OK;
      end
    end
    host.wait_idle(100_000);
    foreach (expected_of[id]) begin
      ppl_tb_report::check(host.status_of.exists(id) && host.status_of[id] == expected_of[id],
                           $sformatf(
                           "command %0d ended %0d, expected %0d",
                           id,
                           host.status_of.exists(
                               id
                           ) ? host.status_of[id] : -1,
                           expected_of[id]
                           ));
    end

    // register port refusals
    apb_expect(0, 12'h3f0, 0, 4'h0, 1, "read of an unmapped address");
    apb_expect(0, ID + 12'h2, 0, 4'h0, 1, "read of an unaligned address");
    apb_expect(1, ID, 32'h1, 4'hf, 1, "write of a read-only register");
    apb_expect(1, MAP_BASE_LO, 32'h0, 4'hf, 1, "write of a base while mounted");
    apb_expect(1, IDLE_TIMEOUT, 32'h7, 4'h3, 1, "write with partial strobes");
    apb_expect(1, CTRL, CTRL_FORMAT_MASK, 4'hf, 1, "FORMAT while mounted");
    apb_expect(1, CTRL, 32'h0, 4'hf, 0, "CTRL write of zero");
    env.reg_read(IDLE_TIMEOUT, value);
    ppl_tb_report::check(value == cfg.idle_timeout, $sformatf("IDLE_TIMEOUT reads %0d", value));
    env.reg_read(MAP_BASE_LO, value);
    ppl_tb_report::check(value == (32'(cfg.map_base) & 32'hffff_f000), $sformatf(
                         "MAP_BASE_LO reads %h after a refused write", value));

    env.drain();
    env.scan_map();
  endtask
endclass
