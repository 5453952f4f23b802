class ppl_dram_burst;
  bit [AXI_ID_W-1:0] id;
  longint unsigned addr;
  int beats;
  longint due;
  bit error;
  bit performed;
  bit [1:0] resp;
  bit refused;
  longint taken;
  bit kept;
  int beat;
  bit [AXI_DATA_W-1:0] data[$];
  bit [AXI_STRB_W-1:0] strb[$];
  longint answered = -1;
endclass

class ppl_dram_model;
  localparam int AXI_IDS = 16;
  localparam int CLIENTS = 4;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  virtual ppl_axi_if vif;
  virtual ppl_sys_if sys;
  ppl_tb_config cfg;

  // storage by beat index, where an unwritten beat reads as a seeded background
  bit [AXI_DATA_W-1:0] mem[longint unsigned];
  longint unsigned background_seed;

  // units read from flash, whose unwritten beats read as the background of the unit they were
  // programmed from, so that a copy stores only the beats written before
  longint unsigned origin_unit[longint unsigned];
  longint unsigned origin_seed[longint unsigned];

  bit regions_set;
  int stall;
  int error_reads;
  int error_writes;
  int error_id = -1;
  int error_skip;
  bit [1:0] error_resp = RESP_SLVERR;
  longint signed error_address = -1;
  bit error_performs;
  int error_delay;
  longint error_cycles[$];

  // write bursts answered with an error, with the data and strobes they carried
  ppl_dram_burst error_bursts[$];

  // a location that refuses every write burst of one ID or of any ID (-1), for good, apart from
  // inject_write_error
  int refuse_id = -1;
  longint signed refuse_address = -1;
  bit [1:0] refuse_resp = RESP_SLVERR;
  bit refuse_stores_first;
  int refused_taken;
  ppl_dram_burst refused_bursts[$];

  // every write burst over the refused address, refused or not
  int refuse_covering;

  // a location that refuses every read burst of one ID or of any ID (-1), for good, apart from
  // inject_read_error, with refused reads counted by ID
  int refuse_read_id = -1;
  longint signed refuse_read_address = -1;
  bit [1:0] refuse_read_resp = RESP_SLVERR;
  int refuse_read_delay;
  int refused_reads[AXI_IDS];
  ppl_dram_burst refused_read_bursts[$];

  // single-beat writes of one ID kept with their data and answer, while keep_id is set
  int keep_id = -1;
  ppl_dram_burst kept_writes[$];
  int reads;
  int writes;

  // beats per channel, cycles with a beat on both data channels, and read data the block held off
  longint r_beats;
  longint w_beats;
  longint rw_beats;
  longint r_held;

  ppl_dram_burst aw_wait[$];
  bit [AXI_DATA_W-1:0] w_data[$];
  bit [AXI_STRB_W-1:0] w_strb[$];
  bit w_last[$];
  ppl_dram_burst b_wait[AXI_IDS][$];
  ppl_dram_burst r_wait[AXI_IDS][$];
  int pending_writes[longint unsigned];

  ppl_dram_burst b_now;
  ppl_dram_burst r_now;
  bit r_shown;
  bit interleave = 1;

  function new(virtual ppl_axi_if vif, virtual ppl_sys_if sys, ppl_tb_config cfg);
    this.vif = vif;
    this.sys = sys;
    this.cfg = cfg;
    stall = cfg.axi_stall;
    interleave = cfg.axi_interleave;
    background_seed = ppl_tb_random::next();
  endfunction

  // backdoor

  static function longint unsigned mix(longint unsigned value);
    value ^= value >> 30;
    value *= 64'hbf58_476d_1ce4_e5b9;
    value ^= value >> 27;
    value *= 64'h94d0_49bb_1331_11eb;
    value ^= value >> 31;
    return value;
  endfunction

  static function bit [AXI_DATA_W-1:0] background_of(longint unsigned seed, longint unsigned beat);
    bit [AXI_DATA_W-1:0] data;
    for (int word = 0; word < 4; word++) begin
      data[64*word+:64] = mix(seed ^ ((beat * 4 + longint'(word)) * 64'h9e37_79b9_7f4a_7c15));
    end
    return data;
  endfunction

  function bit [AXI_DATA_W-1:0] read_beat(longint unsigned addr);
    longint unsigned beat = addr >> 5;
    longint unsigned unit = beat >> 7;
    if (mem.exists(beat)) begin
      return mem[beat];
    end
    if (origin_unit.exists(unit)) begin
      return background_of(origin_seed[unit], (origin_unit[unit] << 7) + (beat & 127));
    end
    return background_of(background_seed, beat);
  endfunction

  // a unit as flash returns it: its written beats, and the background of its origin elsewhere
  function void load_unit(longint unsigned unit_addr, bit [AXI_DATA_W-1:0] beats[int],
                          longint unsigned source_unit, longint unsigned source_seed);
    for (int b = 0; b < 128; b++) begin
      mem.delete((unit_addr << 7) + longint'(b));
    end
    foreach (beats[b]) begin
      mem[(unit_addr<<7)+longint'(b)] = beats[b];
    end
    origin_unit[unit_addr] = source_unit;
    origin_seed[unit_addr] = source_seed;
  endfunction

  function void write_beat(longint unsigned addr, bit [AXI_DATA_W-1:0] data,
                           bit [AXI_STRB_W-1:0] strb = '1);
    bit [AXI_DATA_W-1:0] merged = read_beat(addr);
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (strb[b]) begin
        merged[8*b+:8] = data[8*b+:8];
      end
    end
    mem[addr>>5] = merged;
  endfunction

  function longint unsigned read64(longint unsigned addr);
    bit [AXI_DATA_W-1:0] data = read_beat(addr);
    return data[64*((addr>>3)&3)+:64];
  endfunction

  function int unsigned read32(longint unsigned addr);
    bit [AXI_DATA_W-1:0] data = read_beat(addr);
    return data[32*((addr>>2)&7)+:32];
  endfunction

  function void fill_unit(longint unsigned unit_addr, bit [AXI_DATA_W-1:0] data);
    for (int b = 0; b < 128; b++) begin
      mem[(unit_addr<<7)+longint'(b)] = data;
    end
    origin_unit.delete(unit_addr);
    origin_seed.delete(unit_addr);
  endfunction

  // a power cut loses every write and changes the background
  function void discard();
    mem.delete();
    origin_unit.delete();
    origin_seed.delete();
    background_seed = ppl_tb_random::next();
  endfunction

  // skip lets that many bursts of the ID through first
  function void inject_read_error(int id = -1, int skip = 0, bit [1:0] resp = RESP_SLVERR);
    error_reads++;
    error_id = id;
    error_skip = skip;
    error_resp = resp;
    error_address = -1;
  endfunction

  // perform stores the burst's data all the same, which AXI allows for a write answered SLVERR;
  // address, when given, picks only a burst whose beats cover it, and error_delay holds back
  // the answer of an errored write
  function void inject_write_error(int id = -1, int skip = 0, bit [1:0] resp = RESP_SLVERR,
                                   bit perform = 0, longint signed address = -1);
    error_writes++;
    error_id = id;
    error_skip = skip;
    error_resp = resp;
    error_performs = perform;
    error_address = address;
  endfunction

  // every later write burst of the ID whose beats cover the address is answered resp and not
  // performed, except the first one when store_first is set
  function void refuse_writes(int id, longint unsigned address, bit [1:0] resp, bit store_first);
    refuse_id = id;
    refuse_address = longint'(address);
    refuse_resp = resp;
    refuse_stores_first = store_first;
  endfunction

  // every later read burst of the ID (any ID for -1) whose beats cover the address is answered resp
  // on every beat, delay cycles late
  function void refuse_reads(int id, longint unsigned address, bit [1:0] resp, int delay = 0);
    refuse_read_id = id;
    refuse_read_address = longint'(address);
    refuse_read_resp = resp;
    refuse_read_delay = delay;
  endfunction

  function bit covers(longint unsigned addr, int beats, longint signed address);
    return address >= 0 && longint'(address) >= longint'(addr) &&
        longint'(address) < longint'(addr) + 32 * beats;
  endfunction

  function bit take_error(int id, longint unsigned addr = 0, int beats = 1);
    if (error_id >= 0 && error_id != id) begin
      return 0;
    end
    if (error_address >= 0 && !(longint'(error_address) >= longint'(addr) &&
                                longint'(error_address) < longint'(addr) + 32 * beats)) begin
      return 0;
    end
    if (error_skip > 0) begin
      error_skip--;
      return 0;
    end
    return 1;
  endfunction

  // burst and region rules

  function bit inside_region(longint unsigned addr, longint unsigned base, longint unsigned size);
    return addr >= base && addr < base + size;
  endfunction

  function bit readable(longint unsigned addr);
    return inside_region(addr, cfg.map_base, 4 * longint'(cfg.geometry.lpas)) || inside_region(
        addr, cfg.log_base, cfg.log_bytes) || inside_region(addr, cfg.stage_base, cfg.stage_bytes);
  endfunction

  function bit writable(longint unsigned addr);
    return inside_region(addr, cfg.map_base, 4 * longint'(cfg.geometry.lpas)) ||
        inside_region(addr, cfg.log_base, cfg.log_bytes);
  endfunction

  function void check_burst(string channel, bit [AXI_ID_W-1:0] id, longint unsigned addr,
                            bit [7:0] len, bit [2:0] size, bit [1:0] burst, bit is_write);
    longint unsigned last = addr + 32 * longint'(len);
    if (id >= CLIENTS) begin
      ppl_tb_report::error($sformatf("%s id %0d is not a client id", channel, id));
    end
    if (burst != AXI_BURST_INCR || size != AXI_SIZE_32B) begin
      ppl_tb_report::error($sformatf("%s burst type %0d size %0d", channel, burst, size));
    end
    if (len > 15) begin
      ppl_tb_report::error($sformatf("%s burst of %0d beats", channel, len + 1));
    end
    if (addr[4:0] != 0) begin
      ppl_tb_report::error($sformatf("%s address %h not on a 32-byte boundary", channel, addr));
    end
    if ((addr >> 12) != (last >> 12)) begin
      ppl_tb_report::error($sformatf("%s burst at %h crosses 4 KiB", channel, addr));
    end
    if (regions_set) begin
      for (longint unsigned a = addr; a <= last; a += 32) begin
        if (is_write ? !writable(a) : !readable(a)) begin
          ppl_tb_report::error($sformatf(
                               "%s to %h, outside the regions the block may use", channel, a));
          break;
        end
      end
    end
  endfunction

  function void check_strobe(longint unsigned addr, bit [AXI_STRB_W-1:0] strb, int beats);
    bit map_entry = 0;
    if (strb == '1) begin
      return;
    end
    if (beats == 1 && inside_region(addr, cfg.map_base, 4 * longint'(cfg.geometry.lpas))) begin
      for (int e = 0; e < 8; e++) begin
        if (strb == (32'hf << (4 * e))) begin
          map_entry = 1;
        end
      end
    end
    if (!map_entry) begin
      ppl_tb_report::error($sformatf("write at %h with strobes %h", addr, strb));
    end
  endfunction

  // slave engine, one step per clock

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n !== 1'b1) begin
        flush();
        drive_idle();
        continue;
      end
      sample ();
      complete_writes();
      drive();
    end
  endtask

  function void drive_idle();
    vif.awready <= 0;
    vif.wready <= 0;
    vif.bvalid <= 0;
    vif.arready <= 0;
    vif.rvalid <= 0;
    vif.bid <= 0;
    vif.bresp <= 0;
    vif.rid <= 0;
    vif.rdata <= 0;
    vif.rresp <= 0;
    vif.rlast <= 0;
  endfunction

  // requests taken and not yet answered
  function int waiting();
    int count = aw_wait.size() + w_data.size() + (b_now != null) + (r_now != null);
    for (int id = 0; id < AXI_IDS; id++) begin
      count += b_wait[id].size() + r_wait[id].size();
    end
    return count;
  endfunction

  // the slave is reset with the block, so nothing issued before the reset is answered
  function void flush();
    aw_wait.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    for (int id = 0; id < AXI_IDS; id++) begin
      b_wait[id].delete();
      r_wait[id].delete();
    end
    pending_writes.delete();
    b_now   = null;
    r_now   = null;
    r_shown = 0;
  endfunction

  function void sample ();
    if (vif.awvalid && vif.awready) begin
      ppl_dram_burst burst = new();
      check_burst("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, 1);
      burst.id = vif.awid;
      burst.addr = vif.awaddr;
      burst.beats = int'(vif.awlen) + 1;
      burst.kept = keep_id >= 0 && int'(vif.awid) == keep_id && burst.beats == 1;
      refuse_covering += covers(burst.addr, burst.beats, refuse_address);
      if (refuse_address >= 0 && (refuse_id < 0 || int'(vif.awid) == refuse_id) &&
          covers(burst.addr, burst.beats, refuse_address)) begin
        burst.error = 1;
        burst.refused = 1;
        burst.performed = refuse_stores_first && refused_taken == 0;
        burst.resp = refuse_resp;
        refused_taken++;
      end else if (error_writes > 0 && take_error(int'(vif.awid), burst.addr, burst.beats)) begin
        burst.error = 1;
        burst.performed = error_performs;
        burst.resp = error_resp;
        error_writes--;
      end
      for (int b = 0; b < burst.beats; b++) begin
        longint unsigned beat = (burst.addr >> 5) + longint'(b);
        pending_writes[beat] = pending_writes.exists(beat) ? pending_writes[beat] + 1 : 1;
      end
      aw_wait.push_back(burst);
    end

    r_beats += vif.rvalid && vif.rready;
    w_beats += vif.wvalid && vif.wready;
    rw_beats += vif.rvalid && vif.rready && vif.wvalid && vif.wready;
    r_held += vif.rvalid && !vif.rready;

    if (vif.wvalid && vif.wready) begin
      w_data.push_back(vif.wdata);
      w_strb.push_back(vif.wstrb);
      w_last.push_back(vif.wlast);
    end

    if (b_now != null && vif.bvalid && vif.bready) begin
      for (int b = 0; b < b_now.beats; b++) begin
        longint unsigned beat = (b_now.addr >> 5) + longint'(b);
        if (pending_writes.exists(beat)) begin
          pending_writes[beat] = pending_writes[beat] - 1;
          if (pending_writes[beat] == 0) begin
            pending_writes.delete(beat);
          end
        end
      end
      if (b_now.error) begin
        error_cycles.push_back(sys.cycle);
      end
      if (b_now.error || b_now.kept) begin
        b_now.answered = sys.cycle;
      end
      b_now = null;
    end

    if (vif.arvalid && vif.arready) begin
      ppl_dram_burst burst = new();
      check_burst("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, 0);
      burst.id = vif.arid;
      burst.addr = vif.araddr;
      burst.beats = int'(vif.arlen) + 1;
      burst.due = sys.cycle + cfg.dram_latency;
      burst.taken = sys.cycle;
      if (refuse_read_address >= 0 && (refuse_read_id < 0 || int'(vif.arid) == refuse_read_id) &&
          covers(burst.addr, burst.beats, refuse_read_address)) begin
        burst.error = 1;
        burst.refused = 1;
        burst.resp = refuse_read_resp;
        burst.due += refuse_read_delay;
        refused_reads[burst.id]++;
        refused_read_bursts.push_back(burst);
      end else if (error_reads > 0 && take_error(int'(vif.arid))) begin
        burst.error = 1;
        burst.resp = error_resp;
        error_reads--;
      end
      // A single-beat map read may share its beat with an outstanding strobed write of another
      // entry; a stale neighbour is not used, and a stale own entry shows up in the map checks.
      for (int b = 0; b < burst.beats && !(burst.beats == 1 && inside_region(
               burst.addr, cfg.map_base, 4 * longint'(cfg.geometry.lpas)
           )); b++) begin
        if (pending_writes.exists((burst.addr >> 5) + longint'(b))) begin
          ppl_tb_report::error($sformatf(
                               "read of %h issued before the response of a write to it",
                               burst.addr + 32 * longint'(b)
                               ));
          break;
        end
      end
      r_wait[burst.id].push_back(burst);
      reads++;
    end

    if (r_now != null && vif.rvalid && vif.rready) begin
      r_shown = 0;
      // the client sees the error with the first beat, so the model hears of it then
      if (r_now.error && r_now.beat == 0) begin
        error_cycles.push_back(sys.cycle);
        r_now.answered = sys.cycle;
      end
      r_now.beat++;
      if (r_now.beat == r_now.beats) begin
        void'(r_wait[r_now.id].pop_front());
        r_now = null;
      end else if (interleave) begin
        r_now = null;
      end
    end
  endfunction

  // a write lands once its address and all its data are in, and is answered a latency later
  function void complete_writes();
    while (aw_wait.size() > 0 && w_data.size() >= aw_wait[0].beats) begin
      ppl_dram_burst burst = aw_wait.pop_front();
      for (int b = 0; b < burst.beats; b++) begin
        bit [AXI_DATA_W-1:0] data = w_data.pop_front();
        bit [AXI_STRB_W-1:0] strb = w_strb.pop_front();
        bit last = w_last.pop_front();
        longint unsigned addr = burst.addr + 32 * longint'(b);
        if (last != (b == burst.beats - 1)) begin
          ppl_tb_report::error(
              $sformatf(
              "WLAST %0d on beat %0d of a %0d-beat burst at %h", last, b, burst.beats, burst.addr));
        end
        check_strobe(addr, strb, burst.beats);
        if (!burst.error || burst.performed) begin
          write_beat(addr, data, strb);
        end
        if (burst.error || burst.kept) begin
          burst.data.push_back(data);
          burst.strb.push_back(strb);
        end
      end
      if (burst.refused) begin
        refused_bursts.push_back(burst);
      end else if (burst.error) begin
        error_bursts.push_back(burst);
      end
      if (burst.kept && keep_id >= 0) begin
        kept_writes.push_back(burst);
      end
      burst.due = sys.cycle + cfg.dram_latency + (burst.error ? error_delay : 0);
      b_wait[burst.id].push_back(burst);
      writes++;
    end
  endfunction

  function ppl_dram_burst pick(bit read);
    int ready_ids[$];
    int id;
    for (int i = 0; i < AXI_IDS; i++) begin
      ppl_dram_burst head = null;
      if (read && r_wait[i].size() > 0) begin
        head = r_wait[i][0];
      end else if (!read && b_wait[i].size() > 0) begin
        head = b_wait[i][0];
      end
      if (head != null && head.due <= sys.cycle) begin
        ready_ids.push_back(i);
      end
    end
    if (ready_ids.size() == 0) begin
      return null;
    end
    id = ready_ids[ppl_tb_random::below(ready_ids.size())];
    return read ? r_wait[id][0] : b_wait[id].pop_front();
  endfunction

  function void drive();
    vif.awready <= !ppl_tb_random::chance(stall);
    vif.wready  <= !ppl_tb_random::chance(stall);
    vif.arready <= !ppl_tb_random::chance(stall);

    if (b_now == null && !ppl_tb_random::chance(stall)) begin
      b_now = pick(0);
    end
    vif.bvalid <= b_now != null;
    if (b_now != null) begin
      vif.bid   <= b_now.id;
      vif.bresp <= b_now.error ? b_now.resp : AXI_RESP_OKAY;
    end

    // read data is taken when a burst starts, and bursts of different IDs interleave
    if (r_now == null && !ppl_tb_random::chance(stall)) begin
      r_now = pick(1);
      if (r_now != null && r_now.data.size() == 0) begin
        for (int b = 0; b < r_now.beats; b++) begin
          r_now.data.push_back(read_beat(r_now.addr + 32 * longint'(b)));
        end
      end
    end
    if (r_now != null && !r_shown && !ppl_tb_random::chance(stall)) begin
      r_shown = 1;
    end
    vif.rvalid <= r_shown;
    if (r_shown) begin
      vif.rid   <= r_now.id;
      vif.rdata <= r_now.error ? ~r_now.data[r_now.beat] : r_now.data[r_now.beat];
      vif.rresp <= r_now.error ? r_now.resp : AXI_RESP_OKAY;
      vif.rlast <= r_now.beat == r_now.beats - 1;
    end
  endfunction
endclass
