class ppl_host;
  localparam int CMD_IDS = 65536;
  localparam int DUT_OUTSTANDING_LIMIT = 256;

  ppl_tb_config cfg;
  ppl_dram_model dram;
  ppl_cmd_driver driver;
  virtual ppl_sys_if sys;

  bit id_busy[CMD_IDS];
  int next_id;
  bit slot_reserved[];
  bit dest_busy[];
  int dest_of[int];
  int status_of[int];
  longint done_at[int];
  bit keep_status;
  bit stop_traffic;
  int last_id;
  bit [15:0] run_tag;
  longint unsigned token_count;

  int in_flight;
  int taken;
  int completed_count;
  int writes;
  int reads;
  int trims;
  int refused;
  int limit;

  // writes and trims answered with ST_OK, by the opcode each command id was sent with
  bit [3:0] opcode_of[CMD_IDS];
  int acked_writes;
  int acked_trims;

  function new(ppl_tb_config cfg, ppl_dram_model dram, ppl_cmd_driver driver,
               virtual ppl_sys_if sys);
    this.cfg = cfg;
    this.dram = dram;
    this.driver = driver;
    this.sys = sys;
    slot_reserved = new[cfg.geometry.slots];
    dest_busy = new[cfg.dest_units];
    run_tag = 16'(ppl_tb_random::next());
    limit = cfg.max_outstanding;
  endfunction

  // allocation

  function int alloc_id();
    for (int i = 0; i < CMD_IDS; i++) begin
      int id = (next_id + i) % CMD_IDS;
      if (!id_busy[id]) begin
        id_busy[id] = 1;
        next_id = (id + 1) % CMD_IDS;
        return id;
      end
    end
    return -1;
  endfunction

  function int alloc_slot();
    int slots = int'(cfg.geometry.slots);
    int start = int'(ppl_tb_random::below(slots));
    for (int i = 0; i < slots; i++) begin
      int slot = (start + i) % slots;
      if (!slot_reserved[slot] && ppl_model_slot_owner(slot) == 0) begin
        slot_reserved[slot] = 1;
        return slot;
      end
    end
    return -1;
  endfunction

  function int alloc_dest();
    int start = int'(ppl_tb_random::below(cfg.dest_units));
    for (int i = 0; i < cfg.dest_units; i++) begin
      int dest = (start + i) % cfg.dest_units;
      if (!dest_busy[dest]) begin
        dest_busy[dest] = 1;
        return dest;
      end
    end
    return -1;
  endfunction

  function int dest_unit(int dest);
    return int'(cfg.dest_base >> 12) + dest;
  endfunction

  function bit [AXI_DATA_W-1:0] poison(int unit);
    return {4{64'hdead_0000_0000_0000 | 64'(unit)}};
  endfunction

  function longint next_token();
    token_count++;
    return longint'({run_tag, 48'(token_count)});
  endfunction

  static function bit [CMD_DATA_W-1:0] descriptor(int opcode, int cmd_id, int stream, int lpa,
                                                  int unsigned operand);
    cmd_desc_t desc = '0;
    desc.opcode = 4'(opcode);
    desc.stream = 3'(stream);
    desc.cmd_id = 16'(cmd_id);
    desc.lpa = 31'(lpa);
    desc.operand = operand;
    return CMD_DATA_W'(desc);
  endfunction

  // issue

  task wait_room();
    while (in_flight >= limit) begin
      @(posedge sys.clk);
    end
  endtask

  task write(int lpa, int stream = 0, output int slot);
    wait_room();
    slot = alloc_slot();
    while (slot < 0) begin
      @(posedge sys.clk);
      slot = alloc_slot();
    end
    write_slot(lpa, stream, slot);
  endtask

  // a write through a slot the caller has reserved
  task write_slot(int lpa, int stream, int slot);
    ppl_cmd_item item = new();
    item.cmd_id = alloc_id();
    item.opcode = HOP_WRITE;
    item.lpa = lpa;
    item.slot = slot;
    item.token = next_token();
    dram.write_beat(cfg.slot_base + 4096 * longint'(slot), {
                    64'h534c_4f54_5050_4c50, ~item.token, 64'(lpa), item.token});
    item.desc = descriptor(HOP_WRITE, item.cmd_id, stream, lpa, slot);
    submit(item);
    writes++;
  endtask

  task read(int lpa);
    ppl_cmd_item item = new();
    int dest;
    wait_room();
    dest = alloc_dest();
    while (dest < 0) begin
      @(posedge sys.clk);
      dest = alloc_dest();
    end
    item.cmd_id = alloc_id();
    item.opcode = HOP_READ;
    item.lpa = lpa;
    item.dest = dest_unit(dest);
    dram.write_beat(longint'(item.dest) << 12, poison(item.dest));
    item.desc = descriptor(HOP_READ, item.cmd_id, 0, lpa, item.dest);
    submit(item);
    reads++;
  endtask

  task trim(int lpa, int unsigned count);
    ppl_cmd_item item = new();
    wait_room();
    item.cmd_id = alloc_id();
    item.opcode = HOP_TRIM;
    item.lpa = lpa;
    item.desc = descriptor(HOP_TRIM, item.cmd_id, 0, lpa, count);
    submit(item);
    trims++;
  endtask

  // any descriptor as given, with its own command id
  task raw(bit [CMD_DATA_W-1:0] desc, longint token = 0, output int cmd_id);
    ppl_cmd_item item = new();
    cmd_desc_t   fields = cmd_desc_t'(desc);
    wait_room();
    item.cmd_id = alloc_id();
    fields.cmd_id = 16'(item.cmd_id);
    item.opcode = int'(fields.opcode);
    item.lpa = int'(fields.lpa);
    item.token = token;
    if (fields.opcode == HOP_READ && fields.operand < 32'h1000_0000) begin
      item.dest = int'(fields.operand);
      dram.write_beat(longint'(item.dest) << 12, poison(item.dest));
    end
    item.desc = CMD_DATA_W'(fields);
    cmd_id = item.cmd_id;
    submit(item);
  endtask

  function void submit(ppl_cmd_item item);
    last_id = item.cmd_id;
    opcode_of[item.cmd_id] = 4'(item.opcode);
    in_flight++;
    driver.pending.push_back(item);
  endfunction

  // events from the ports

  function void sent(ppl_cmd_item item);
    int rc;
    taken++;
    if (item.dest >= 0) begin
      dest_of[item.cmd_id] = item.dest;
    end
    rc = ppl_model_command(sys.cycle, item.desc, item.token);
    if (rc < 0) begin
      ppl_tb_report::model_error(ppl_model_message());
    end
    if (item.slot >= 0) begin
      slot_reserved[item.slot] = 0;
    end
    if (taken - completed_count > DUT_OUTSTANDING_LIMIT) begin
      ppl_tb_report::error(
          $sformatf("block took %0d descriptors without completing them", taken - completed_count));
    end
  endfunction

  function void completed(int cmd_id, int status);
    int dest;
    completed_count++;
    in_flight--;
    if (status != ST_OK) begin
      refused++;
    end else if (opcode_of[cmd_id] == HOP_WRITE) begin
      acked_writes++;
    end else if (opcode_of[cmd_id] == HOP_TRIM) begin
      acked_trims++;
    end
    if (keep_status) begin
      status_of[cmd_id] = status;
      done_at[cmd_id]   = sys.cycle;
    end
    if (dest_of.exists(cmd_id)) begin
      dest = dest_of[cmd_id] - int'(cfg.dest_base >> 12);
      if (dest >= 0 && dest < cfg.dest_units) begin
        dest_busy[dest] = 0;
      end
      dest_of.delete(cmd_id);
    end
    id_busy[cmd_id] = 0;
  endfunction

  // a reset drops every status owed, and descriptors not yet taken stay queued
  function void reset_dropped();
    int queued = driver.queued();
    foreach (dest_of[id]) begin
      int dest = dest_of[id] - int'(cfg.dest_base >> 12);
      if (dest >= 0 && dest < cfg.dest_units) begin
        dest_busy[dest] = 0;
      end
    end
    dest_of.delete();
    for (int id = 0; id < CMD_IDS; id++) begin
      id_busy[id] = 0;
    end
    foreach (driver.pending[i]) begin
      id_busy[driver.pending[i].cmd_id] = 1;
    end
    if (driver.current != null) begin
      id_busy[driver.current.cmd_id] = 1;
    end
    completed_count = taken;
    in_flight = queued;
  endfunction

  task wait_idle(longint timeout);
    longint start = sys.cycle;
    while (in_flight > 0) begin
      @(posedge sys.clk);
      if (sys.cycle - start > timeout) begin
        ppl_tb_report::error(
            $sformatf("%0d commands still outstanding after %0d cycles", in_flight, timeout));
        return;
      end
    end
  endtask

  // random traffic over [first, first + span) with a hot set that forces collisions
  task random_traffic(int count, int first, int span, int write_weight, int read_weight,
                      int trim_weight, int hot_percent = 30, int max_trim = 8);
    int hot  [8];
    int slot;
    foreach (hot[i]) begin
      hot[i] = first + int'(ppl_tb_random::below(span));
    end
    for (int n = 0; n < count && !stop_traffic; n++) begin
      int pick = int'(ppl_tb_random::below(write_weight + read_weight + trim_weight));
      int lpa = ppl_tb_random::chance(
          hot_percent
      ) ? hot[ppl_tb_random::below(
          8
      )] : first + int'(ppl_tb_random::below(
          span
      ));
      if (pick < write_weight) begin
        write(lpa, int'(ppl_tb_random::below(cfg.geometry.host_streams)), slot);
      end else if (pick < write_weight + read_weight) begin
        read(lpa);
      end else begin
        int count_left = first + span - lpa;
        trim(lpa, 1 + ppl_tb_random::below(count_left < max_trim ? count_left : max_trim));
      end
    end
  endtask
endclass
