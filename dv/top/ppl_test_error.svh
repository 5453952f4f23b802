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

// slot ownership at the command port: a second WRITE on a slot in the cycle after the first, a
// slot named again as soon as its release is seen, and a slot the block holds for a long time
class ppl_test_slot_take extends ppl_test;
  localparam int PAIRS = 48;
  localparam int REUSES = 24;
  localparam int HOLD_CYCLES = 150_000;
  localparam int HELD_STREAM = 3;
  localparam int SLOT_HOST = 0;
  localparam int SLOT_BLOCK = 1;

  int expected_of[int];
  int writes_ok;
  int writes_refused;
  int used_lpas[$];

  function new(ppl_env env);
    super.new(env);
  endfunction

  // a write the host may make, with its data in the slot
  task owned_write(int lpa, int stream, int slot, output ppl_cmd_item item);
    host.write_slot(lpa, stream, slot);
    item = env.cmd.pending[$];
    expected_of[item.cmd_id] = ST_OK;
    used_lpas.push_back(lpa);
  endtask

  // a write naming a slot the block holds; its data is left alone
  task refused_write(int lpa, int stream, int slot, output ppl_cmd_item item);
    int cmd_id;
    host.raw(ppl_host::descriptor(HOP_WRITE, 0, stream, lpa, slot), host.next_token(), cmd_id);
    item = env.cmd.pending[$];
    expected_of[cmd_id] = ST_BAD_SLOT;
  endtask

  task wait_sent(ppl_cmd_item item, longint timeout = 100_000);
    longint start = env.sys.cycle;
    while (item.sent_cycle == 0 && env.sys.cycle - start < timeout) begin
      @(posedge env.sys.clk);
    end
    ppl_tb_report::check(item.sent_cycle != 0, $sformatf(
                         "command %0d not taken within %0d cycles", item.cmd_id, timeout));
  endtask

  function int free_slot();
    int slot = host.alloc_slot();
    ppl_tb_report::check(slot >= 0, "no slot with the host");
    return slot;
  endfunction

  task wait_released(int slot, longint timeout);
    longint start = env.sys.cycle;
    while (ppl_model_slot_owner(slot) != SLOT_HOST && env.sys.cycle - start < timeout) begin
      @(posedge env.sys.clk);
    end
    ppl_tb_report::check(ppl_model_slot_owner(slot) == SLOT_HOST, $sformatf(
                         "slot %0d not released within %0d cycles", slot, timeout));
  endtask

  // same slot in back-to-back beats, the pairs queued in bursts so that they also follow each other
  task back_to_back();
    ppl_cmd_item first[PAIRS];
    ppl_cmd_item second[PAIRS];
    int adjacent = 0;
    int streams = int'(cfg.geometry.host_streams);
    for (int pair = 0; pair < PAIRS; pair++) begin
      int slot = free_slot();
      owned_write(200 + pair, pair % streams, slot, first[pair]);
      refused_write(300 + pair, (pair + 1) % streams, slot, second[pair]);
      if (pair % 4 == 3) begin
        env.cycles(ppl_tb_random::range(0, 3000));
      end
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      wait_sent(second[pair]);
      if (second[pair].sent_cycle == first[pair].sent_cycle + 1) begin
        adjacent++;
      end
    end
    ppl_tb_report::info($sformatf("%0d of %0d pairs taken in consecutive cycles", adjacent, PAIRS));
    ppl_tb_report::check(adjacent >= PAIRS / 2, $sformatf(
                         "only %0d of %0d pairs taken in consecutive cycles", adjacent, PAIRS));
    host.wait_idle(400_000);
  endtask

  // named again once the release beat has transferred, with a refused write right behind
  task reuse_on_release();
    int prompt = 0;
    int streams = int'(cfg.geometry.host_streams);
    for (int round = 0; round < REUSES; round++) begin
      ppl_cmd_item item;
      int slot = free_slot();
      owned_write(400 + round, round % streams, slot, item);
      wait_sent(item);
      wait_released(slot, 200_000);
      if (ppl_model_slot_owner(slot) == SLOT_HOST && !host.slot_reserved[slot]) begin
        ppl_cmd_item again;
        ppl_cmd_item behind;
        longint released = env.sys.cycle;
        host.slot_reserved[slot] = 1;
        owned_write(440 + round, (round + 1) % streams, slot, again);
        refused_write(480 + round, (round + 2) % streams, slot, behind);
        wait_sent(behind);
        if (again.sent_cycle - released <= 4) begin
          prompt++;
        end
      end
    end
    ppl_tb_report::info($sformatf("%0d of %0d reused slots taken within 4 cycles of the release",
                                  prompt, REUSES));
    ppl_tb_report::check(prompt >= REUSES / 2, $sformatf(
                         "only %0d of %0d reused slots taken within 4 cycles of the release", prompt, REUSES));
    host.wait_idle(400_000);
  endtask

  // one write left alone in a partial stripe keeps its slot while the other streams run
  task long_hold();
    ppl_cmd_item held_item;
    ppl_cmd_item item;
    int held_slot;
    int named = 0;
    longint start;
    env.reg_write(IDLE_TIMEOUT, 0);
    held_slot = free_slot();
    owned_write(900, HELD_STREAM, held_slot, held_item);
    wait_sent(held_item);
    start = env.sys.cycle;
    while (env.sys.cycle - start < HOLD_CYCLES) begin
      int slot;
      int lpa = 1000 + int'(ppl_tb_random::below(256));
      host.write(lpa, int'(ppl_tb_random::below(HELD_STREAM)), slot);
      used_lpas.push_back(lpa);
      if (ppl_tb_random::chance(20)) begin
        host.read(lpa);
      end
      if (ppl_tb_random::chance(5)) begin
        ppl_tb_report::check(ppl_model_slot_owner(held_slot) == SLOT_BLOCK, $sformatf(
                             "slot %0d left the block while its stripe was open", held_slot));
        refused_write(920 + named % 16, int'(ppl_tb_random::below(4)), held_slot, item);
        named++;
      end
      env.cycles(ppl_tb_random::range(20, 400));
    end
    ppl_tb_report::info($sformatf("slot %0d named %0d times while held for %0d cycles",
                                  held_slot, named, env.sys.cycle - start));
    ppl_tb_report::check(named >= 10, $sformatf("the held slot was named only %0d times", named));
    host.wait_idle(400_000);

    // fill the held stripe, then take the slot back
    for (int unit = 1; unit < UNITS_PER_PAGE; unit++) begin
      write(940 + unit, HELD_STREAM);
      used_lpas.push_back(940 + unit);
    end
    env.reg_write(IDLE_TIMEOUT, cfg.idle_timeout);
    wait_released(held_slot, 400_000);
    if (ppl_model_slot_owner(held_slot) == SLOT_HOST && !host.slot_reserved[held_slot]) begin
      host.slot_reserved[held_slot] = 1;
      owned_write(901, HELD_STREAM, held_slot, item);
    end
    host.wait_idle(400_000);
  endtask

  task body();
    int checked = 0;
    cfg.cmd_gap = 0;
    env.cmd.gap = 0;
    host.keep_status = 1;
    env.bring_up();

    back_to_back();
    reuse_on_release();
    long_hold();

    env.drain();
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
      checked++;
    end
    ppl_tb_report::info($sformatf("%0d write statuses checked", checked));

    used_lpas.sort();
    env.read_back(used_lpas[0], used_lpas[$] - used_lpas[0] + 1);
    env.scan_map();
  endtask
endclass
