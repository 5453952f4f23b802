module tb_map;

  import ppl_pkg::*;
  import tb_map_ref_pkg::*;

  localparam ppl_cfg_t CFG = PPL_CFG_TEST;
  localparam int unsigned LATENCY = 120;
  localparam int unsigned DELTA_CREDITS = 64;
  localparam logic [AXI_ADDR_W-1:0] MAP_BASE = 40'h00_4000_0000;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned LPAS = CFG.lpas;
  localparam int unsigned CYCLE_LIMIT = 1_500_000;
  localparam int unsigned DRAIN_LIMIT = 60_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // command unit ports
  logic s_cmd_tvalid = 1'b0;
  logic s_cmd_tready;
  logic [CMD_DATA_W-1:0] s_cmd_tdata = '0;
  logic m_cpl_tvalid;
  logic m_cpl_tready = 1'b0;
  logic [CPL_DATA_W-1:0] m_cpl_tdata;
  logic adm_req_valid;
  logic [2:0] adm_req_kind;
  logic [15:0] adm_req_amount;
  logic adm_gnt;
  logic hold_blk = 1'b0;
  logic hold_log = 1'b0;
  logic [15:0] trim_chunk = '0;
  logic cq_valid = 1'b0;
  logic cq_ready;
  map_req_t cq_req = '0;
  logic gq_valid = 1'b0;
  logic gq_ready;
  map_req_t gq_req = '0;
  logic rq_valid = 1'b0;
  logic rq_ready;
  map_req_t rq_req = '0;
  logic lock_req_valid = 1'b0;
  logic [SEG_W-1:0] lock_req_seg = '0;
  logic lock_granted;
  logic lock_release = 1'b0;
  logic unpin_valid;
  slot_t unpin_slot;
  logic rel_valid = 1'b0;
  slot_t rel_slot = '0;
  logic wq_valid;
  slot_t wq_slot;
  logic [STREAM_W-1:0] wq_stream;
  logic mounted = 1'b1;
  logic dump_active = 1'b0;
  logic intake_idle;
  logic [HZ_W:0] cmd_in_flight;

  // between the two units
  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic hrd_sts_valid;
  logic [CMD_ID_W-1:0] hrd_sts_cmd_id;
  logic hrd_sts_ok;
  logic fatal;
  logic replay_written;
  logic op_error;

  // map unit ports
  axi_req_t dram_req;
  axi_rsp_t dram_rsp;
  logic dur_rd_valid;
  slot_t dur_rd_slot;
  entry_t dur_rd_data;
  logic dur_rd_superseded;
  logic frd_req_valid;
  logic frd_req_ready = 1'b0;
  logic [FL_DATA_W-1:0] frd_req_data;
  logic frd_req_last;
  logic frd_sts_valid = 1'b0;
  logic [FL_DATA_W-1:0] frd_sts_data = '0;
  logic frd_sts_last = 1'b0;
  logic sevt_valid;
  slot_evt_t sevt;
  logic delta_valid;
  delta_t delta;
  logic delta_credit = 1'b0;
  logic [15:0] rd_lookup_count;
  logic [15:0] rd_queued_count;
  logic [HZ_W:0] map_in_flight;
  logic rec_drop_valid;
  logic [15:0] rec_drop_count;
  logic read_skip_valid;

  ppl_cmd #(
      .Cfg(CFG)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata(s_cmd_tdata),
      .m_cpl_tvalid(m_cpl_tvalid),
      .m_cpl_tready(m_cpl_tready),
      .m_cpl_tdata(m_cpl_tdata),
      .adm_req_valid(adm_req_valid),
      .adm_req_kind(adm_req_kind),
      .adm_req_amount(adm_req_amount),
      .adm_req_stream(),
      .adm_gnt(adm_gnt),
      .hold_blk(hold_blk),
      .hold_log(hold_log),
      .trim_chunk(trim_chunk),
      .cq_valid(cq_valid),
      .cq_ready(cq_ready),
      .cq_req(cq_req),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_req(gq_req),
      .rq_valid(rq_valid),
      .rq_ready(rq_ready),
      .rq_req(rq_req),
      .lock_req_valid(lock_req_valid),
      .lock_req_seg(lock_req_seg),
      .lock_granted(lock_granted),
      .lock_release(lock_release),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .hrd_sts_valid(hrd_sts_valid),
      .hrd_sts_cmd_id(hrd_sts_cmd_id),
      .hrd_sts_ok(hrd_sts_ok),
      .unpin_valid(unpin_valid),
      .unpin_slot(unpin_slot),
      .rel_valid(rel_valid),
      .rel_slot(rel_slot),
      .wq_valid(wq_valid),
      .wq_slot(wq_slot),
      .wq_stream(wq_stream),
      .mounted(mounted),
      .dump_active(dump_active),
      .fatal(fatal),
      .intake_idle(intake_idle),
      .map_ops_in_flight(cmd_in_flight)
  );

  ppl_map #(
      .Cfg(CFG),
      .DELTA_CREDITS(DELTA_CREDITS)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp),
      .map_base(MAP_BASE),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_data(dur_rd_data),
      .dur_rd_superseded(dur_rd_superseded),
      .frd_req_valid(frd_req_valid),
      .frd_req_ready(frd_req_ready),
      .frd_req_data(frd_req_data),
      .frd_req_last(frd_req_last),
      .frd_sts_valid(frd_sts_valid),
      .frd_sts_data(frd_sts_data),
      .frd_sts_last(frd_sts_last),
      .hrd_sts_valid(hrd_sts_valid),
      .hrd_sts_cmd_id(hrd_sts_cmd_id),
      .hrd_sts_ok(hrd_sts_ok),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .sevt_valid(sevt_valid),
      .sevt(sevt),
      .delta_valid(delta_valid),
      .delta(delta),
      .delta_credit(delta_credit),
      .rd_lookup_count(rd_lookup_count),
      .rd_queued_count(rd_queued_count),
      .rec_drop_valid(rec_drop_valid),
      .rec_drop_count(rec_drop_count),
      .read_skip_valid(read_skip_valid),
      .fatal(fatal),
      .op_error(op_error),
      .inflight_count(map_in_flight),
      .replay_written(replay_written)
  );

  // testbench state

  map_ref model;
  int unsigned cycle = 0;
  int unsigned since_reset = 0;
  int unsigned first_cmd_take = 0;
  int unsigned first_gc_take = 0;
  int unsigned tb_errors = 0;
  string phase = "start";
  int unsigned replays_sent = 0;
  int unsigned dump_idle_cycle = 0;
  int unsigned replay_writes_seen = 0;

  task automatic fail(string message);
    tb_errors++;
    if (tb_errors <= 20) $display("ERROR tb [%s]: %s at cycle %0d", phase, message, cycle);
  endtask

  // each phase in the log, with the errors found before it
  string phase_logged = "";

  always @(posedge clk) begin
    if (phase != phase_logged) begin
      $display("phase %s at cycle %0d, %0d model and %0d testbench errors before it", phase, cycle,
               model.errors, tb_errors);
      phase_logged = phase;
    end
  end

  // once intake reports idle in a dump, no host operation may still reach the map
  always @(posedge clk) begin
    if (rst_n && dump_active && intake_idle && dump_idle_cycle == 0) dump_idle_cycle = cycle;
    if (!dump_active) dump_idle_cycle = 0;
    if (rst_n && dump_idle_cycle != 0 && map_req_valid && map_req_ready && map_req.src == MSRC_HOST) begin
      fail("host operation issued after intake reported idle in a dump");
    end
  end

  always @(posedge clk) begin
    if (rst_n && replay_written) begin
      replay_writes_seen++;
      // after the fatal a dropped replay is reported without a write
      if (!(dram_rsp.b_valid && dram_req.b_ready) && !fatal) begin
        fail("replay write reported without a write response");
      end
    end
  end

  function automatic int unsigned chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // traffic knobs, set by each phase
  int unsigned p_cmd_valid = 100;
  int unsigned p_cpl_ready = 100;
  int unsigned p_adm = 100;
  int unsigned p_ar_ready = 100;
  int unsigned p_aw_ready = 100;
  int unsigned p_w_ready = 100;
  int unsigned dram_jitter = 0;
  int unsigned p_frd_ready = 100;
  int unsigned p_media_error = 0;
  int unsigned flash_delay = 300;
  int unsigned p_int_valid = 100;
  int unsigned p_rel = 100;
  int unsigned credit_delay = 0;
  int unsigned commit_delay_min = 20;
  int unsigned commit_delay_max = 400;
  bit commits_on = 1'b1;
  bit lock_on = 1'b0;
  int unsigned hold_mode = 0;
  logic adm_ok_q = 1'b0;

  assign adm_gnt = adm_req_valid && adm_ok_q;
  int unsigned gen_rate = 0;
  int unsigned mix_write = 40;
  int unsigned mix_read = 35;
  int unsigned mix_trim = 5;
  int unsigned mix_bad = 5;
  int unsigned mix_commit_dump = 10;
  int unsigned gc_rate = 0;
  int unsigned replay_rate = 0;
  int unsigned trim_max = 8;
  int unsigned window_base = 0;
  int unsigned window_size = 256;
  int unsigned replay_base = 0;

  // DRAM slave

  entry_t dram[];

  typedef struct {
    int unsigned due;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    op_rec op;
  } r_beat_t;

  typedef struct {
    int unsigned due;
    logic [1:0]  resp;
    op_rec       op;
    bit          restore;
  } b_beat_t;

  r_beat_t r_pend[$];
  b_beat_t b_pend[$];
  axi_ax_t aw_pend[$];
  axi_w_t w_pend[$];
  int unsigned last_r_due = 0;
  int unsigned last_b_due = 0;
  logic ar_ready_q = 1'b0;
  logic aw_ready_q = 1'b0;
  logic w_ready_q = 1'b0;
  logic r_valid_q = 1'b0;
  axi_r_t r_q = '0;
  logic b_valid_q = 1'b0;
  axi_b_t b_q = '0;

  typedef enum int {
    ERR_NONE,
    ERR_READ,
    ERR_WRITE
  } err_mode_e;

  err_mode_e err_mode = ERR_NONE;
  bit err_injected = 1'b0;
  bit op_error_taken_q = 1'b0;
  int unsigned op_errors_taken = 0;
  int unsigned op_error_pulses = 0;
  int unsigned dump_write_answers = 0;
  int unsigned read_errors = 0;

  // ops whose read was refused and whose op_error pulse is still owed
  op_rec read_faults[$];
  int unsigned read_fault_cycle[$];

  // Read or write errors go to the first err_left reads or writes of ops of kind err_op (and
  // source err_src unless err_any_src) on LPAs from err_lpa_min up. err_performed says whether
  // DRAM still takes such a write. The first restore_err_left write-backs are answered with an
  // error too, and every other one of them is taken. With restore_refuse_all every write-back is
  // refused and not taken.
  map_op_e err_op = MOP_COMMIT;
  map_src_e err_src = MSRC_COMMIT;
  bit err_any_src = 1'b1;
  int unsigned err_lpa_min = 0;
  bit err_performed = 1'b1;
  int unsigned err_left = 0;
  int unsigned restore_err_left = 0;
  bit restore_refuse_all = 1'b0;
  int unsigned write_errors = 0;
  int unsigned restore_errors = 0;
  int unsigned restores_seen = 0;

  function automatic bit err_target(op_rec o, int unsigned lpa);
    return err_mode == ERR_WRITE && err_left != 0 && lpa >= err_lpa_min && !o.written &&
        o.req.op == err_op && (err_any_src || o.req.src == err_src);
  endfunction

  function automatic bit read_err_target(op_rec o);
    return err_mode == ERR_READ && err_left != 0 && o != null && o.req.lpa >= err_lpa_min &&
        o.req.op == err_op && (err_any_src || o.req.src == err_src);
  endfunction

  always_comb begin
    dram_rsp = '0;
    dram_rsp.ar_ready = ar_ready_q;
    dram_rsp.aw_ready = aw_ready_q;
    dram_rsp.w_ready = w_ready_q;
    dram_rsp.r_valid = r_valid_q;
    dram_rsp.r = r_q;
    dram_rsp.b_valid = b_valid_q;
    dram_rsp.b = b_q;
  end

  function automatic entry_t random_ppa();
    ppa_t p;
    p.sb   = SB_W'($urandom_range(CFG.superblocks - 1, 0));
    p.page = PAGE_W'($urandom_range(CFG.tlc_pages - 1, 0));
    p.die  = DIE_W'($urandom_range(CFG.channels * CFG.dies_per_channel - 1, 0));
    p.unit = UNIT_W'($urandom_range(UNITS_PER_PAGE - 1, 0));
    return entry_from_ppa(p);
  endfunction

  function automatic int unsigned beat_lpa(logic [AXI_ADDR_W-1:0] addr);
    return int'((addr - MAP_BASE) >> 2);
  endfunction

  function automatic bit addr_ok(axi_ax_t ax);
    return ax.len == 8'd0 && ax.size == AXI_SIZE_32B && ax.burst == AXI_BURST_INCR &&
        ax.addr[4:0] == '0 && ax.addr >= MAP_BASE && beat_lpa(ax.addr) + 8 <= LPAS;
  endfunction

  task automatic dram_sample();
    // read address
    if (dram_req.ar_valid && ar_ready_q) begin
      r_beat_t beat;
      int unsigned base;
      op_rec reader;
      if (!addr_ok(dram_req.ar)) begin
        fail($sformatf(
             "bad read address %h len %0d size %0d",
             dram_req.ar.addr,
             dram_req.ar.len,
             dram_req.ar.size
             ));
      end
      base = beat_lpa(dram_req.ar.addr);
      for (int k = 0; k < 8; k++) beat.data[k*32+:32] = (base + k < LPAS) ? dram[base+k] : '0;
      beat.resp = AXI_RESP_OKAY;
      beat.op = null;
      reader = model.dram_read(base);
      if (read_err_target(reader)) begin
        beat.resp = 2'b10;
        for (int k = 0; k < 8; k++) beat.data[k*32+:32] = $urandom();
        beat.op = reader;
        err_injected = 1'b1;
        err_left--;
        read_errors++;
        model.read_refused(reader, beat.data[(reader.req.lpa-base)*32+:32]);
        model.enter_fatal();
        $display("  read error injected at lpa %0d op %0d src %0d, cycle %0d", reader.req.lpa,
                 reader.req.op, reader.req.src, cycle);
      end
      beat.due = cycle + LATENCY - 1 + $urandom_range(dram_jitter, 0);
      if (beat.due < last_r_due) beat.due = last_r_due;
      last_r_due = beat.due;
      r_pend.push_back(beat);
    end

    // write address and data
    if (dram_req.aw_valid && aw_ready_q) begin
      if (!addr_ok(dram_req.aw)) fail($sformatf("bad write address %h", dram_req.aw.addr));
      aw_pend.push_back(dram_req.aw);
    end
    if (dram_req.w_valid && w_ready_q) begin
      if (!dram_req.w.last) fail("write data without last");
      w_pend.push_back(dram_req.w);
    end
    while (aw_pend.size() != 0 && w_pend.size() != 0) begin
      axi_ax_t aw;
      axi_w_t w;
      int k;
      int unsigned lpa;
      b_beat_t b;
      aw = aw_pend.pop_front();
      w  = w_pend.pop_front();
      k  = -1;
      for (int i = 0; i < 8; i++) begin
        if (w.strb == (32'hf << (4 * i))) k = i;
      end
      b.resp = AXI_RESP_OKAY;
      b.op = null;
      b.restore = 1'b0;
      if (k < 0) begin
        fail($sformatf("write strobe %h is not one whole entry", w.strb));
      end else begin
        lpa = beat_lpa(aw.addr) + k;
        if (lpa >= LPAS) begin
          fail("write beyond the map");
        end else if (model.by_lpa.exists(lpa) && model.by_lpa[lpa].written &&
                     model.by_lpa[lpa].write_error) begin
          bit taken;
          b.op = model.by_lpa[lpa];
          b.restore = 1'b1;
          restores_seen++;
          model.dram_write(lpa, w.data[k*32+:32]);
          taken = 1'b1;
          if (restore_refuse_all) begin
            b.resp = 2'b10;
            taken = 1'b0;
            restore_errors++;
            $display("  write-back refused at lpa %0d, cycle %0d", lpa, cycle);
          end else if (restore_err_left != 0) begin
            b.resp = 2'b10;
            taken = restore_err_left % 2 == 0;
            restore_err_left--;
            restore_errors++;
            $display("  write-back error injected at lpa %0d (%s), cycle %0d", lpa,
                     taken ? "taken" : "not taken", cycle);
          end
          if (taken) dram[lpa] = w.data[k*32+:32];
        end else if (model.by_lpa.exists(lpa) && err_target(model.by_lpa[lpa], lpa)) begin
          b.resp = 2'b10;
          b.op = model.by_lpa[lpa];
          err_injected = 1'b1;
          err_left--;
          write_errors++;
          model.err_seq = model.by_lpa[lpa].seq;
          model.enter_fatal();
          model.dram_write(lpa, w.data[k*32+:32]);
          model.by_lpa[lpa].write_error = 1'b1;
          model.by_lpa[lpa].write_taken = err_performed;
          if (err_performed) dram[lpa] = w.data[k*32+:32];
          $display("  write error injected at lpa %0d op %0d (%s), cycle %0d", lpa,
                   model.by_lpa[lpa].req.op, err_performed ? "taken" : "not taken", cycle);
        end else begin
          model.dram_write(lpa, w.data[k*32+:32]);
          dram[lpa] = w.data[k*32+:32];
        end
      end
      b.due = cycle + LATENCY - 1 + $urandom_range(dram_jitter, 0);
      if (b.due < last_b_due) b.due = last_b_due;
      last_b_due = b.due;
      b_pend.push_back(b);
    end

    // The map pulses op_error a cycle after an error answer to an op's own write, and after one to
    // an op's own read before the op retires. Write-backs and dump commits never pulse it.
    if (op_error) op_error_pulses++;
    if (op_error && !op_error_taken_q) begin
      if (read_faults.size() != 0 && read_fault_cycle[0] < cycle) begin
        void'(read_faults.pop_front());
        void'(read_fault_cycle.pop_front());
      end else begin
        fail("op_error pulse with no error answer to an op's own read or write to explain it");
      end
    end
    if (!op_error && op_error_taken_q) begin
      fail("no op_error pulse the cycle after an error answer to an op's own write");
    end
    op_error_taken_q = 1'b0;

    // responses taken
    if (r_valid_q && dram_req.r_ready) begin
      r_beat_t beat;
      beat = r_pend.pop_front();
      if (beat.op != null && !beat.op.dump_commit()) begin
        read_faults.push_back(beat.op);
        read_fault_cycle.push_back(cycle);
      end
    end
    if (b_valid_q && dram_req.b_ready) begin
      b_beat_t b;
      b = b_pend.pop_front();
      if (b.restore && b.resp == AXI_RESP_OKAY) b.op.restore_ok = 1'b1;
      if (b.restore && b.resp != AXI_RESP_OKAY) b.op.restores_refused++;
      if (!b.restore && b.resp != AXI_RESP_OKAY) begin
        if (b.op != null && b.op.dump_commit()) begin
          dump_write_answers++;
        end else begin
          op_error_taken_q = 1'b1;
          op_errors_taken++;
        end
      end
    end
  endtask

  task automatic dram_drive();
    ar_ready_q <= chance(p_ar_ready);
    aw_ready_q <= chance(p_aw_ready);
    w_ready_q  <= chance(p_w_ready);
    if (r_pend.size() != 0 && r_pend[0].due <= cycle) begin
      r_valid_q <= 1'b1;
      r_q.id <= '0;
      r_q.data <= r_pend[0].data;
      r_q.resp <= r_pend[0].resp;
      r_q.last <= 1'b1;
    end else begin
      r_valid_q <= 1'b0;
    end
    if (b_pend.size() != 0 && b_pend[0].due <= cycle) begin
      b_valid_q <= 1'b1;
      b_q.id <= '0;
      b_q.resp <= b_pend[0].resp;
    end else begin
      b_valid_q <= 1'b0;
    end
  endtask

  // host

  typedef struct {
    cmd_desc_t desc;
    bit owned;
  } host_item_t;

  host_item_t host_q[$];
  bit host_owned[];
  bit write_open[];
  int unsigned next_cmd_id = 1;
  int unsigned accepted = 0;
  int unsigned completed = 0;
  logic [CMD_DATA_W-1:0] cmd_data_q = '0;
  logic cmd_valid_q = 1'b0;

  function automatic cmd_desc_t make_desc(logic [3:0] opcode, int unsigned lpa,
                                          logic [31:0] operand, int unsigned stream = 0);
    cmd_desc_t d;
    d = '0;
    d.opcode = opcode;
    d.lpa = LPA_W'(lpa);
    d.operand = operand;
    d.stream = STREAM_W'(stream);
    d.cmd_id = CMD_ID_W'(next_cmd_id);
    next_cmd_id = (next_cmd_id == 16'hffff) ? 1 : next_cmd_id + 1;
    return d;
  endfunction

  function automatic int pick_owned_slot();
    int candidates[$];
    for (int s = 0; s < SLOTS; s++) begin
      if (host_owned[s]) candidates.push_back(s);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function automatic bit push_write(int unsigned lpa, int unsigned stream = 0);
    int s;
    host_item_t item;
    s = pick_owned_slot();
    if (s < 0) return 1'b0;
    host_owned[s] = 1'b0;
    item.desc = make_desc(HOP_WRITE, lpa, s, stream);
    item.owned = 1'b1;
    host_q.push_back(item);
    return 1'b1;
  endfunction

  function automatic void push_read(int unsigned lpa);
    host_item_t item;
    item.desc  = make_desc(HOP_READ, lpa, $urandom_range(32'h0fff_ffff, 0));
    item.owned = 1'b0;
    host_q.push_back(item);
  endfunction

  function automatic void push_trim(int unsigned lpa, int unsigned count);
    host_item_t item;
    item.desc  = make_desc(HOP_TRIM, lpa, count);
    item.owned = 1'b0;
    host_q.push_back(item);
  endfunction

  function automatic void push_raw(cmd_desc_t d, bit owned);
    host_item_t item;
    item.desc  = d;
    item.owned = owned;
    host_q.push_back(item);
  endfunction

  // descriptors that fail a check, one of each kind
  function automatic void push_bad();
    cmd_desc_t d;
    case ($urandom_range(
        8, 0
    ))
      0: d = make_desc(4'(($urandom_range(1, 0) == 0) ? 0 : $urandom_range(15, 4)), 0, 0);
      1: d = make_desc(HOP_WRITE, LPAS + $urandom_range(100, 0), 0);
      2: d = make_desc(HOP_READ, LPAS + $urandom_range(100, 0), 0);
      3: d = make_desc(HOP_TRIM, LPAS - 4, 5 + $urandom_range(50, 0));
      4: d = make_desc(HOP_WRITE, 7, 0, CFG.host_streams + $urandom_range(1, 0));
      5: d = make_desc(HOP_TRIM, 7, 0);
      6: d = make_desc(HOP_READ, 7, 32'h1000_0000 << $urandom_range(3, 0));
      7: d = make_desc(HOP_WRITE, 7, SLOTS + $urandom_range(1000, 0));
      default: d = make_desc(HOP_TRIM, LPAS - 1, 2);
    endcase
    push_raw(d, 1'b0);
  endfunction

  function automatic int unsigned window_lpa();
    return window_base + $urandom_range(window_size - 1, 0);
  endfunction

  function automatic void generate_host();
    int unsigned pick;
    pick = $urandom_range(mix_write + mix_read + mix_trim + mix_bad - 1, 0);
    if (pick < mix_write) begin
      void'(push_write(window_lpa(), $urandom_range(CFG.host_streams - 1, 0)));
    end else if (pick < mix_write + mix_read) begin
      push_read(window_lpa());
    end else if (pick < mix_write + mix_read + mix_trim) begin
      int unsigned lpa;
      int unsigned count;
      lpa   = window_lpa();
      count = $urandom_range(trim_max, 1);
      if (lpa + count > LPAS) count = LPAS - lpa;
      push_trim(lpa, count);
    end else begin
      push_bad();
    end
  endfunction

  // write buffer stand-in

  typedef enum int {
    WB_FREE,
    WB_QUEUED,
    WB_LIVE,
    WB_DEAD,
    WB_DONE,
    WB_STUCK
  } wb_state_e;

  wb_state_e wb_state[];
  int unsigned wb_pins[];
  entry_t wb_ledger[];
  bit wb_superseded[];
  int unsigned wb_lpa[];
  int wb_commit_due[];
  bit wb_commit_sent[];
  bit wb_hold[];
  bit wb_release_sent[];
  bit wb_install_failed[];
  int unsigned rel_q[$];
  slot_t rel_pending[$];
  map_req_t cq_q[$];
  map_req_t gq_q[$];
  map_req_t rq_q[$];
  logic dur_stage1_valid = 1'b0;
  slot_t dur_stage1_slot = '0;
  entry_t dur_stage2 = '0;
  logic dur_sup_stage2 = 1'b0;

  assign dur_rd_data = dur_stage2;
  assign dur_rd_superseded = dur_sup_stage2;

  task automatic wbuf_event(slot_evt_t ev);
    int unsigned s;
    s = ev.slot;
    case (ev.kind)
      SEV_INSTALL: begin
        if (wb_state[s] != WB_QUEUED)
          fail($sformatf("install of slot %0d that was never queued", s));
        wb_ledger[s] = ev.inherit ? wb_ledger[ev.superseded] : ev.durable;
        wb_superseded[s] = 1'b0;
        if (ev.inherit) wb_superseded[ev.superseded] = 1'b1;
        wb_state[s]  = WB_LIVE;
        wb_pins[s]++;
        wb_lpa[s] = ev.lpa;
        wb_commit_due[s] = cycle + $urandom_range(commit_delay_max, commit_delay_min);
        if (ev.inherit && wb_state[ev.superseded] == WB_LIVE) wb_state[ev.superseded] = WB_DEAD;
      end
      SEV_COMMIT_HIT, SEV_COMMIT_MISS: begin
        if (!wb_commit_sent[s])
          fail($sformatf("commit result for slot %0d with no commit sent", s));
        wb_commit_sent[s] = 1'b0;
        wb_state[s] = WB_DONE;
      end
      SEV_TRIM_TAG: begin
        wb_superseded[s] = 1'b1;
        if (wb_state[s] == WB_LIVE) wb_state[s] = WB_DEAD;
      end
      SEV_PIN: begin
        wb_pins[s]++;
      end
      SEV_ERROR: begin
        if (wb_state[s] == WB_QUEUED) wb_install_failed[s] = 1'b1;
        wb_state[s] = WB_STUCK;
        wb_commit_sent[s] = 1'b0;
      end
      default: fail($sformatf("slot event kind %0d", ev.kind));
    endcase
  endtask

  function automatic map_req_t commit_req(int unsigned s);
    map_req_t r;
    r = '0;
    r.op = MOP_COMMIT;
    r.src = chance(mix_commit_dump) ? MSRC_DUMP : MSRC_COMMIT;
    r.lpa = LPA_W'(wb_lpa[s]);
    r.slot = slot_t'(s);
    r.ppa = random_ppa();
    return r;
  endfunction

  task automatic wbuf_step();
    for (int s = 0; s < SLOTS; s++) begin
      if (commits_on && wb_commit_due[s] >= 0 && cycle >= wb_commit_due[s]) begin
        wb_commit_due[s] = -1;
        if (wb_state[s] == WB_LIVE || (wb_state[s] == WB_DEAD && chance(50))) begin
          cq_q.push_back(commit_req(s));
          wb_commit_sent[s] = 1'b1;
        end
      end
      if ((wb_state[s] == WB_DONE || (wb_state[s] == WB_DEAD && wb_commit_due[s] < 0 && !wb_commit_sent[s])) &&
          wb_pins[s] == 0 && !wb_hold[s] && !wb_release_sent[s]) begin
        rel_q.push_back(s);
        wb_release_sent[s] = 1'b1;
      end
    end
  endtask

  // flash read stand-in

  typedef struct {
    int unsigned due;
    logic [CMD_ID_W-1:0] id;
    bit ok;
    int unsigned how;
  } fsts_t;

  fsts_t fsts_q[$];
  fl_req_hdr_t frd_hdr;
  bit fsts_body = 1'b0;

  // journal credits and segment lock stand-ins

  int unsigned credit_due[$];
  int unsigned deltas_out = 0;

  typedef enum int {
    LOCK_IDLE,
    LOCK_ASK,
    LOCK_HOLD,
    LOCK_REST
  } lock_state_e;

  lock_state_e lock_state = LOCK_IDLE;
  int unsigned lock_until = 0;
  int unsigned lock_asked = 0;
  int unsigned locks_granted = 0;

  // measurement

  int unsigned inflight_max = 0;
  bit measuring = 1'b0;
  int unsigned measure_rsp = 0;
  int unsigned measure_cycles = 0;
  int unsigned holds_seen = 0;
  int unsigned rec_drops = 0;
  int unsigned read_skips = 0;
  int unsigned reads_queued = 0;
  bit hold_prev = 1'b0;
  bit adm_prev = 1'b0;

  // sample, then drive the next cycle

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (s_cmd_tvalid && s_cmd_tready) fail("command accepted in reset");
      if (m_cpl_tvalid || map_req_valid || cq_ready || gq_ready || rq_ready || map_req_ready ||
          dram_req.ar_valid || dram_req.aw_valid || dram_req.w_valid || frd_req_valid) begin
        fail("a port is active in reset");
      end
      reset_drive();
    end else begin
      since_reset++;
      sample ();
      drive();
    end
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL watchdog: cycle limit reached in phase %s", phase);
      $fatal(1, "watchdog");
    end
  end

  task automatic host_drive();
    if (!cmd_valid_q || (s_cmd_tvalid && s_cmd_tready)) begin
      if (host_q.size() != 0 && chance(p_cmd_valid)) begin
        cmd_valid_q = 1'b1;
        cmd_data_q  = CMD_DATA_W'(host_q[0].desc);
      end else begin
        cmd_valid_q = 1'b0;
      end
    end
    s_cmd_tvalid <= cmd_valid_q;
    s_cmd_tdata  <= cmd_data_q;
  endtask

  // in reset only what is queued for the first cycle after it is presented
  task automatic reset_drive();
    host_drive();
    cq_valid <= cq_q.size() != 0;
    if (cq_q.size() != 0) cq_req <= cq_q[0];
    gq_valid <= gq_q.size() != 0;
    if (gq_q.size() != 0) gq_req <= gq_q[0];
    rq_valid <= rq_q.size() != 0;
    if (rq_q.size() != 0) rq_req <= rq_q[0];
    rel_valid <= 1'b0;
    ar_ready_q <= 1'b0;
    aw_ready_q <= 1'b0;
    w_ready_q <= 1'b0;
    r_valid_q <= 1'b0;
    b_valid_q <= 1'b0;
    frd_req_ready <= 1'b0;
    frd_sts_valid <= 1'b0;
    frd_sts_last <= 1'b0;
    delta_credit <= 1'b0;
    lock_req_valid <= 1'b0;
    lock_release <= 1'b0;
    m_cpl_tready <= 1'b0;
    adm_ok_q <= 1'b0;
    dur_stage1_valid <= 1'b0;
  endtask

  task automatic sample ();
    cpl_t cpl;

    if (fatal && !err_injected) fail("fatal raised with no DRAM error");
    if (map_in_flight > inflight_max) inflight_max = map_in_flight;
    if (cmd_in_flight != map_in_flight + map_req_valid + map_rsp_valid) begin
      fail($sformatf("hazard entries %0d, map ops %0d", cmd_in_flight, map_in_flight));
    end
    model.lock_held = lock_granted;

    // admission
    if (adm_req_valid && adm_gnt) model.adm_grant(adm_req_kind, adm_req_amount);
    // a write request that appears on an idle port must have started with no hold up
    if (adm_req_valid && !adm_prev && adm_req_kind == ADM_HOST_WRITE && hold_prev && (hold_blk || hold_log)) begin
      fail("write admission started while a hold was up");
    end
    adm_prev  = adm_req_valid;
    hold_prev = hold_blk || hold_log;
    if (hold_prev) holds_seen++;

    // first transfers after reset, counted in edges with reset high
    if (s_cmd_tvalid && s_cmd_tready && first_cmd_take == 0) first_cmd_take = since_reset;
    if (gq_valid && gq_ready && first_gc_take == 0) first_gc_take = since_reset;

    // command port
    if (s_cmd_tvalid && s_cmd_tready) begin
      host_item_t item;
      logic [STATUS_W-1:0] status;
      item = host_q.pop_front();
      if (CMD_DATA_W'(item.desc) != s_cmd_tdata)
        fail("command port data is not the queued descriptor");
      status = model.host_accept(item.desc, mounted, item.owned, fatal);
      if (item.desc.opcode == HOP_WRITE && status != ST_OK && item.owned) begin
        host_owned[item.desc.operand] = 1'b1;
      end
      accepted++;
      cmd_valid_q = 1'b0;
    end

    // internal sources
    if (cq_valid && cq_ready) begin
      model.sent_commit.push_back(cq_req);
      void'(cq_q.pop_front());
    end
    if (gq_valid && gq_ready) begin
      model.sent_gc.push_back(gq_req);
      void'(gq_q.pop_front());
    end
    if (rq_valid && rq_ready) begin
      replays_sent++;
      model.sent_replay.push_back(rq_req);
      void'(rq_q.pop_front());
    end

    // map issue, DRAM, results
    if (map_req_valid && map_req_ready) model.issue(map_req);
    dram_sample();
    if (map_rsp_valid) begin
      foreach (read_faults[i]) begin
        if (model.rsp_q.size() != 0 && read_faults[i] == model.rsp_q[0]) begin
          fail($sformatf("op %0d on lpa %0d retired before op_error reported its refused read",
                         read_faults[i].req.op, read_faults[i].req.lpa));
          read_faults.delete(i);
          read_fault_cycle.delete(i);
          break;
        end
      end
      model.retire(map_rsp);
      if (measuring) measure_rsp++;
    end
    if (sevt_valid) begin
      model.slot_event(sevt);
      wbuf_event(sevt);
    end
    if (delta_valid) begin
      model.delta_out(delta);
      deltas_out++;
      if (deltas_out > DELTA_CREDITS) fail("more deltas outstanding than credits");
      credit_due.push_back(cycle + $urandom_range(credit_delay, 0));
    end
    if (rec_drop_valid) rec_drops += rec_drop_count;
    if (read_skip_valid) read_skips++;
    if (frd_req_valid && frd_req_ready && frd_req_last) reads_queued++;
    if (wq_valid) begin
      if (wb_state[wq_slot] != WB_FREE) fail($sformatf("slot %0d queued while in use", wq_slot));
      write_open[wq_slot] = 1'b1;
      wb_state[wq_slot]   = WB_QUEUED;
      if (wq_stream >= CFG.host_streams) fail("write queued with a bad stream");
    end
    if (unpin_valid) begin
      if (wb_pins[unpin_slot] == 0) fail($sformatf("unpin of slot %0d with no pin", unpin_slot));
      else wb_pins[unpin_slot]--;
    end

    // flash reads
    if (frd_req_valid && frd_req_ready) begin
      if (!frd_req_last) begin
        frd_hdr = fl_req_hdr_t'(frd_req_data);
      end else begin
        fsts_t st;
        model.flash_read(frd_hdr, fl_req_unit_t'(frd_req_data));
        st.due = cycle + $urandom_range(flash_delay, 10);
        st.id  = frd_hdr.op_id;
        st.ok  = !chance(p_media_error);
        st.how = $urandom_range(3, 0);
        model.flash_status(frd_hdr.op_id, st.ok);
        fsts_q.push_back(st);
      end
    end

    // completions
    if (m_cpl_tvalid && m_cpl_tready) begin
      cpl = cpl_t'(m_cpl_tdata);
      if (cpl.kind == CPL_RELEASE) begin
        if (!wb_release_sent[cpl.slot])
          fail($sformatf("release of slot %0d that was not released", cpl.slot));
        if (write_open[cpl.slot])
          fail($sformatf("release of slot %0d before its write completed", cpl.slot));
        if (rel_pending.size() == 0 || rel_pending[0] != cpl.slot) fail("releases out of order");
        else void'(rel_pending.pop_front());
        wb_release_sent[cpl.slot] = 1'b0;
        wb_state[cpl.slot] = WB_FREE;
        if (host_owned[cpl.slot])
          fail($sformatf("slot %0d released while the host owns it", cpl.slot));
        host_owned[cpl.slot] = 1'b1;
        if (unpin_valid) fail("unpin with a release beat");
      end else if (cpl.kind == CPL_HOST) begin
        bit slot_back;
        bit want_unpin;
        int unsigned id;
        int unsigned want_slot;
        id = cpl.cmd_id;
        want_unpin = cpl.buffer_hit;
        want_slot = cpl.slot;
        if (model.cmds.exists(id) && model.cmds[id].desc.opcode == HOP_WRITE) begin
          int unsigned s;
          s = model.cmds[id].desc.operand;
          void'(model.host_complete(cpl, slot_back));
          if (slot_back && s < SLOTS) host_owned[s] = 1'b1;
          if (s < SLOTS && cpl.status == ST_OK) begin
            want_unpin = 1'b1;
            want_slot = s;
            write_open[s] = 1'b0;
          end
        end else begin
          void'(model.host_complete(cpl, slot_back));
        end
        if (unpin_valid != want_unpin || (want_unpin && unpin_slot != want_slot)) begin
          fail($sformatf(
               "unpin %0d slot %0d for a completion that needs %0d slot %0d",
               unpin_valid,
               unpin_slot,
               want_unpin,
               want_slot
               ));
        end
        completed++;
      end else begin
        fail($sformatf("completion kind %0d", cpl.kind));
      end
    end
  endtask

  task automatic drive();
    host_drive();
    m_cpl_tready <= chance(p_cpl_ready);

    // admission and holds
    adm_ok_q <= chance(p_adm);
    case (hold_mode)
      0: begin
        hold_blk <= 1'b0;
        hold_log <= 1'b0;
      end
      1: begin
        if (chance(1)) begin
          hold_blk <= chance(30);
          hold_log <= chance(20);
        end
      end
      default: begin
        hold_blk <= 1'b1;
        hold_log <= 1'b0;
      end
    endcase

    // internal sources, each holding its request until taken
    if (!cq_valid || cq_ready) begin
      cq_valid <= cq_q.size() != 0 && chance(p_int_valid);
      if (cq_q.size() != 0) cq_req <= cq_q[0];
    end
    if (!gq_valid || gq_ready) begin
      gq_valid <= gq_q.size() != 0 && chance(p_int_valid);
      if (gq_q.size() != 0) gq_req <= gq_q[0];
    end
    if (!rq_valid || rq_ready) begin
      rq_valid <= rq_q.size() != 0 && chance(p_int_valid);
      if (rq_q.size() != 0) rq_req <= rq_q[0];
    end

    dram_drive();

    // ledger port, two cycles
    dur_stage1_valid <= dur_rd_valid;
    dur_stage1_slot <= dur_rd_slot;
    dur_stage2 <= dur_stage1_valid ? wb_ledger[dur_stage1_slot] : $urandom();
    dur_sup_stage2 <= dur_stage1_valid ? wb_superseded[dur_stage1_slot] : 1'($urandom());

    // write buffer
    wbuf_step();
    if (rel_q.size() != 0 && chance(p_rel)) begin
      rel_valid <= 1'b1;
      rel_slot  <= slot_t'(rel_q[0]);
      rel_pending.push_back(slot_t'(rel_q[0]));
      void'(rel_q.pop_front());
    end else begin
      rel_valid <= 1'b0;
    end

    // flash status, a header and one unit beat
    frd_req_ready <= chance(p_frd_ready);
    if (fsts_body) begin
      fl_sts_unit_t u;
      u = '0;
      u.unit = '0;
      u.uncorrectable = !fsts_q[0].ok && fsts_q[0].how == 1;
      u.erased = !fsts_q[0].ok && fsts_q[0].how == 3;
      frd_sts_valid <= 1'b1;
      frd_sts_data  <= FL_DATA_W'(u);
      frd_sts_last  <= 1'b1;
      void'(fsts_q.pop_front());
      fsts_body = 1'b0;
    end else if (fsts_q.size() != 0 && fsts_q[0].due <= cycle && chance(70)) begin
      fl_sts_hdr_t h;
      h = '0;
      h.op_id = fsts_q[0].id;
      h.unit_count = 5'd1;
      h.result = (!fsts_q[0].ok && fsts_q[0].how == 0) ? FRES_UNCORRECTABLE : FRES_OK;
      h.erased = !fsts_q[0].ok && fsts_q[0].how == 2;
      frd_sts_valid <= 1'b1;
      frd_sts_data  <= FL_DATA_W'(h);
      frd_sts_last  <= 1'b0;
      fsts_body = 1'b1;
    end else begin
      frd_sts_valid <= 1'b0;
      frd_sts_last  <= 1'b0;
    end

    // journal credits
    if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
      delta_credit <= 1'b1;
      void'(credit_due.pop_front());
      deltas_out--;
    end else begin
      delta_credit <= 1'b0;
    end

    // segment lock
    lock_req_valid <= 1'b0;
    lock_release   <= 1'b0;
    case (lock_state)
      LOCK_IDLE: begin
        if (lock_on && chance(1)) begin
          int unsigned seg;
          seg = model.seg_of(window_lpa());
          lock_req_valid <= 1'b1;
          lock_req_seg   <= SEG_W'(seg);
          model.lock_seg = seg;
          lock_state = LOCK_ASK;
          lock_asked = cycle;
        end
      end
      LOCK_ASK: begin
        if (lock_granted) begin
          foreach (model.by_lpa[l]) begin
            if (model.seg_of(l) == lock_req_seg)
              fail($sformatf("lock granted with lpa %0d in flight", l));
          end
          locks_granted++;
          lock_until = cycle + $urandom_range(300, 20);
          lock_state = LOCK_HOLD;
        end else if (cycle - lock_asked > 20000) begin
          fail("segment lock not granted");
          lock_state = LOCK_IDLE;
        end
      end
      LOCK_HOLD: begin
        if (cycle >= lock_until) begin
          lock_release <= 1'b1;
          lock_state = LOCK_REST;
          lock_until = cycle + 2 + $urandom_range(200, 0);
        end
      end
      default: begin
        if (cycle >= lock_until) lock_state = LOCK_IDLE;
      end
    endcase

    // background traffic
    if (gen_rate != 0 && host_q.size() < 8 && chance(gen_rate)) generate_host();
    if (gc_rate != 0 && gq_q.size() < 4 && chance(gc_rate)) generate_gc();
    if (replay_rate != 0 && rq_q.size() < 4 && chance(replay_rate)) generate_replay();
  endtask

  function automatic void generate_gc();
    map_req_t r;
    int unsigned lpa;
    lpa = window_lpa();
    r = '0;
    r.src = MSRC_GC;
    r.lpa = LPA_W'(lpa);
    r.gc_slot = GC_SLOT_W'($urandom_range(CFG.gc_slots - 1, 0));
    r.expected = chance(80) ? model.map[lpa] : random_ppa();
    if (!entry_is_ppa(r.expected)) r.expected = random_ppa();
    r.op  = chance(50) ? MOP_REMAP : MOP_GC_CHECK;
    r.ppa = (r.op == MOP_REMAP) ? random_ppa() : '0;
    gq_q.push_back(r);
  endfunction

  function automatic void generate_replay();
    map_req_t r;
    r = '0;
    r.op = MOP_REPLAY;
    r.src = MSRC_REPLAY;
    r.lpa = LPA_W'(replay_base + $urandom_range(window_size - 1, 0));
    r.ppa = chance(80) ? random_ppa() : ENTRY_UNMAPPED;
    rq_q.push_back(r);
  endfunction

  // phases

  function automatic bit quiet(bit need_releases);
    bit stub_quiet;
    stub_quiet = host_q.size() == 0 && !s_cmd_tvalid && cq_q.size() == 0 && !cq_valid && gq_q.size() == 0 &&
        !gq_valid && rq_q.size() == 0 && !rq_valid && fsts_q.size() == 0 && !fsts_body &&
        model.sent_commit.size() == 0 && model.sent_gc.size() == 0 && model.sent_replay.size() == 0;
    if (need_releases) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (wb_state[s] != WB_FREE && wb_state[s] != WB_STUCK) stub_quiet = 1'b0;
      end
      stub_quiet = stub_quiet && rel_q.size() == 0 && rel_pending.size() == 0;
    end
    return stub_quiet && model.idle() && intake_idle && !map_req_valid && map_in_flight == 0;
  endfunction

  task automatic drain(bit need_releases = 1'b1);
    int unsigned start;
    start = cycle;
    gen_rate = 0;
    gc_rate = 0;
    replay_rate = 0;
    lock_on = 1'b0;
    while (!(quiet(
        need_releases
    ) && lock_state == LOCK_IDLE)) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) begin
        fail("did not drain");
        model.report_idle();
        $display(
            "  host queue %0d, commit queue %0d, gc %0d, replay %0d, releases %0d/%0d, flash %0d, in flight %0d, intake idle %0d",
            host_q.size(), cq_q.size(), gq_q.size(), rq_q.size(), rel_q.size(), rel_pending.size(),
            fsts_q.size(), map_in_flight, intake_idle);
        for (int s = 0; s < SLOTS; s++) begin
          if (wb_state[s] != WB_FREE && wb_state[s] != WB_STUCK) begin
            $display("    slot %0d state %0d pins %0d due %0d sent %0d", s, wb_state[s],
                     wb_pins[s], wb_commit_due[s], wb_commit_sent[s]);
          end
        end
        break;
      end
    end
    repeat (4) @(posedge clk);
    if (rec_drops != model.rec_drops)
      fail($sformatf("%0d record drops, model %0d", rec_drops, model.rec_drops));
    if (read_skips != model.read_skips)
      fail($sformatf("%0d read skips, model %0d", read_skips, model.read_skips));
    if (rd_queued_count != 16'(reads_queued)) fail("queued read count");
    if (rd_lookup_count != rd_queued_count)
      fail("lookups that found a PPA and queued reads differ when idle");
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic calm();
    p_cmd_valid = 100;
    p_cpl_ready = 100;
    p_adm = 100;
    p_ar_ready = 100;
    p_aw_ready = 100;
    p_w_ready = 100;
    dram_jitter = 0;
    p_frd_ready = 100;
    p_media_error = 0;
    p_int_valid = 100;
    p_rel = 100;
    credit_delay = 0;
    hold_mode = 0;
    commit_delay_min = 20;
    commit_delay_max = 400;
  endtask

  task automatic rough();
    p_cmd_valid = $urandom_range(90, 40);
    p_cpl_ready = $urandom_range(90, 30);
    p_adm = $urandom_range(90, 30);
    p_ar_ready = $urandom_range(90, 30);
    p_aw_ready = $urandom_range(90, 30);
    p_w_ready = $urandom_range(90, 30);
    dram_jitter = $urandom_range(40, 0);
    p_frd_ready = $urandom_range(90, 30);
    p_media_error = 10;
    p_int_valid = $urandom_range(90, 40);
    p_rel = $urandom_range(90, 30);
    credit_delay = $urandom_range(200, 0);
  endtask

  function automatic void stubs_reset();
    host_q.delete();
    cmd_valid_q = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      host_owned[s] = 1'b1;
      write_open[s] = 1'b0;
      wb_state[s] = WB_FREE;
      wb_pins[s] = 0;
      wb_ledger[s] = ENTRY_UNMAPPED;
      wb_superseded[s] = 1'b0;
      wb_commit_due[s] = -1;
      wb_commit_sent[s] = 1'b0;
      wb_hold[s] = 1'b0;
      wb_release_sent[s] = 1'b0;
      wb_install_failed[s] = 1'b0;
    end
    rel_q.delete();
    rel_pending.delete();
    cq_q.delete();
    gq_q.delete();
    rq_q.delete();
    r_pend.delete();
    b_pend.delete();
    aw_pend.delete();
    w_pend.delete();
    last_r_due = 0;
    last_b_due = 0;
    fsts_q.delete();
    fsts_body = 1'b0;
    credit_due.delete();
    deltas_out = 0;
    lock_state = LOCK_IDLE;
    err_mode = ERR_NONE;
    err_injected = 1'b0;
    err_left = 0;
    restore_err_left = 0;
    restore_refuse_all = 1'b0;
    op_error_taken_q = 1'b0;
    read_faults.delete();
    read_fault_cycle.delete();
  endfunction

  // Reset lands at a random point inside a cycle. The map is then recovered the way a
  // mount would, so tags left by writes that were never made durable fall back to their
  // slot's durable value.
  task automatic reset_dut(int unsigned hold_cycles);
    #($urandom_range(9, 1));
    rst_n = 1'b0;
    model.reset(dram);
    for (int unsigned l = 0; l < LPAS; l++) begin
      if (entry_is_tag(dram[l])) dram[l] = model.ledger[entry_slot(dram[l])];
      model.map[l] = dram[l];
    end
    foreach (model.ledger[s]) model.ledger[s] = ENTRY_UNMAPPED;
    stubs_reset();
    reads_queued = 0;
    dump_active <= 1'b0;
    repeat (hold_cycles) @(posedge clk);
  endtask

  task automatic release_reset();
    @(posedge clk);
    rst_n <= 1'b1;
    since_reset = 0;
    first_cmd_take = 0;
    first_gc_take = 0;
  endtask

  // a burst the ports must take in the first cycles after reset
  task automatic first_cycle_access();
    map_req_t r;
    push_read(window_lpa());
    r = '0;
    r.op = MOP_GC_CHECK;
    r.src = MSRC_GC;
    r.lpa = LPA_W'(window_lpa());
    r.expected = random_ppa();
    gq_q.push_back(r);
    cmd_valid_q = 1'b1;
    cmd_data_q  = CMD_DATA_W'(host_q[0].desc);
  endtask

  // The first edge with reset high (E0) takes nothing, and the next one (E1) takes the
  // access that was held through reset.
  task automatic check_first_access();
    repeat (4) @(posedge clk);
    if (first_cmd_take != 2 || first_gc_take != 2) begin
      fail($sformatf(
           "first access after reset taken at edges %0d and %0d, not at E1",
           first_cmd_take,
           first_gc_take
           ));
    end
  endtask

  // error statuses, each on its own
  task automatic directed_statuses();
    int s;
    cmd_desc_t d;
    phase = "statuses";
    calm();
    for (int i = 0; i < 9; i++) begin
      case (i)
        0: d = make_desc(4'd0, 5, 0);
        1: d = make_desc(4'd4, 5, 0);
        2: d = make_desc(4'd15, 5, 0);
        3: d = make_desc(HOP_WRITE, LPAS, 0);
        4: d = make_desc(HOP_READ, 32'h7fff_ffff, 0);
        5: d = make_desc(HOP_TRIM, LPAS - 2, 3);
        6: d = make_desc(HOP_WRITE, 5, 1, CFG.host_streams);
        7: d = make_desc(HOP_TRIM, 5, 0);
        default: d = make_desc(HOP_READ, 5, 32'h8000_0000);
      endcase
      push_raw(d, 1'b0);
    end
    push_raw(make_desc(HOP_WRITE, 5, SLOTS), 1'b0);
    push_raw(make_desc(HOP_WRITE, 5, 2047), 1'b0);
    push_raw(make_desc(HOP_TRIM, LPAS - 3, 3), 1'b0);

    // a slot the host does not own, taken by the write just ahead
    s = pick_owned_slot();
    host_owned[s] = 1'b0;
    wb_hold[s] = 1'b1;
    push_raw(make_desc(HOP_WRITE, 9, s), 1'b1);
    push_raw(make_desc(HOP_WRITE, 10, s), 1'b0);
    drain(1'b0);
    push_raw(make_desc(HOP_WRITE, 11, s), 1'b0);
    wait_cycles(200);
    wb_hold[s] = 1'b0;
    drain();

    // not mounted
    mounted <= 1'b0;
    wait_cycles(2);
    void'(push_write(20));
    push_read(20);
    push_trim(20, 4);
    drain();
    mounted <= 1'b1;
    wait_cycles(2);

    for (int st = ST_BAD_OPCODE; st <= ST_NOT_MOUNTED; st++) begin
      if (model.status_seen[st] == 0) fail($sformatf("status %0d never seen", st));
    end
  endtask

  // write-write, write-read, write-trim on one lpa
  task automatic directed_same_lpa();
    int unsigned l;
    phase = "same lpa";
    calm();
    for (int i = 0; i < 6; i++) begin
      l = 100 + 16 * i;
      void'(push_write(l));
      void'(push_write(l));
      push_read(l);
      void'(push_write(l));
      push_read(l);
      push_trim(l, 3);
      push_read(l);
      void'(push_write(l + 1));
      push_trim(l, 2);
      void'(push_write(l + 1));
      push_read(l + 1);
    end
    drain();
    if (model.inherits == 0) fail("no write ever superseded a buffered write");
    if (model.trim_tags == 0) fail("no trim ever found a tag");
    if (model.commit_misses == 0) fail("no commit ever missed");
  endtask

  // a commit that races a rewrite or a trim of its lpa
  task automatic directed_commit_races();
    int unsigned l;
    int unsigned misses;
    phase = "commit races";
    calm();
    commit_delay_min = 1_000_000;
    commit_delay_max = 1_000_000;
    for (int i = 0; i < 8; i++) begin
      l = 400 + 3 * i;
      void'(push_write(l));
    end
    drain(1'b0);
    misses = model.commit_misses;
    for (int i = 0; i < 8; i++) begin
      l = 400 + 3 * i;
      for (int s = 0; s < SLOTS; s++) begin
        if (wb_state[s] == WB_LIVE && wb_lpa[s] == l) wb_commit_due[s] = cycle;
      end
      if (i % 2 == 0) void'(push_write(l));
      else push_trim(l, 1);
    end
    commit_delay_min = 20;
    commit_delay_max = 400;
    wait_cycles(50);
    for (int s = 0; s < SLOTS; s++) begin
      if (wb_commit_due[s] > int'(cycle + 1000)) wb_commit_due[s] = cycle;
    end
    drain();
    $display("  commit races: %0d misses", model.commit_misses - misses);
  endtask

  // The write buffer's record of a slot, set in the stand-in and in the model at once. Only called
  // with nothing in flight, because the two take supersede events at different times.
  function automatic void set_record(int unsigned s, bit superseded);
    wb_superseded[s] = superseded;
    model.superseded[s] = superseded;
  endfunction

  function automatic int live_slot(int unsigned lpa);
    for (int s = 0; s < SLOTS; s++) begin
      if (wb_state[s] == WB_LIVE && wb_lpa[s] == lpa) return s;
    end
    return -1;
  endfunction

  function automatic void send_commit(int unsigned s, bit dump);
    map_req_t r;
    r = commit_req(s);
    r.src = dump ? MSRC_DUMP : MSRC_COMMIT;
    cq_q.push_back(r);
    wb_commit_sent[s] = 1'b1;
    wb_commit_due[s]  = -1;
  endfunction

  // Dump commits decided by the record of their slot, whatever the entry holds, and host commits
  // decided by the entry, whatever the record says. Each LPA gets one case: a slot superseded by
  // a later write or by a trim, a record superseded over the slot's own tag, a record not
  // superseded over another slot's tag, and the last two for a host commit.
  task automatic directed_dump_rule();
    int unsigned base;
    int first[6];
    int dump_hits;
    int dump_misses;
    int foreign;
    int deltas;
    int host_sup;
    int misses;
    phase = "dump commit rule";
    calm();
    commit_delay_min = 1_000_000;
    commit_delay_max = 1_000_000;
    base = 1200;
    for (int i = 0; i < 6; i++) void'(push_write(base + 4 * i));
    drain(1'b0);
    for (int i = 0; i < 6; i++) begin
      first[i] = live_slot(base + 4 * i);
      if (first[i] < 0) fail($sformatf("no live slot at lpa %0d", base + 4 * i));
    end
    void'(push_write(base));
    push_trim(base + 4, 1);
    void'(push_write(base + 12));
    void'(push_write(base + 20));
    drain(1'b0);
    if (!wb_superseded[first[0]] || !wb_superseded[first[1]] || !wb_superseded[first[3]] ||
        !wb_superseded[first[5]]) begin
      fail("a rewrite or a trim did not supersede its slot in the stand-in");
    end
    set_record(first[2], 1'b1);
    set_record(first[3], 1'b0);
    set_record(first[4], 1'b1);
    set_record(first[5], 1'b0);

    dump_hits = model.dump_hits;
    dump_misses = model.dump_misses;
    foreign = model.dump_foreign_hits;
    deltas = model.dump_deltas;
    host_sup = model.host_commit_sup_hits;
    misses = model.commit_misses;
    for (int i = 0; i < 4; i++) send_commit(first[i], 1'b1);
    send_commit(first[4], 1'b0);
    send_commit(first[5], 1'b0);
    drain(1'b0);
    if (model.dump_misses - dump_misses != 3 || model.dump_hits - dump_hits != 1 ||
        model.dump_foreign_hits - foreign != 1 || model.dump_deltas - deltas != 1) begin
      fail($sformatf(
           "dump commits: %0d missed, %0d applied, %0d over another tag, %0d deltas; 3, 1, 1, 1 wanted",
           model.dump_misses - dump_misses, model.dump_hits - dump_hits,
           model.dump_foreign_hits - foreign, model.dump_deltas - deltas));
    end
    if (model.host_commit_sup_hits - host_sup != 1 || model.commit_misses - misses != 4) begin
      fail($sformatf("host commits: %0d applied on a superseded record, %0d misses in all",
                     model.host_commit_sup_hits - host_sup, model.commit_misses - misses));
    end

    commit_delay_min = 20;
    commit_delay_max = 400;
    for (int s = 0; s < SLOTS; s++) begin
      if (wb_commit_due[s] > int'(cycle + 1000)) wb_commit_due[s] = cycle;
    end
    drain();
  endtask

  // An error answer to the map read of one op: a dump commit, whose slot the record holds
  // superseded or not, or a host read. The dump commit keeps its outcome and does not pulse
  // op_error, the host read fails and pulses it once.
  int unsigned read_error_cases = 0;

  task automatic read_error_case(map_op_e op, bit superseded);
    int unsigned lpa;
    int s;
    int unsigned pulses_before;
    int unsigned errors_before;
    int unsigned hits_before;
    int unsigned misses_before;
    int unsigned deltas_before;
    int unsigned refused_before;
    map_req_t r;
    phase = $sformatf("read error on %s%s", op.name(),
                      (op == MOP_COMMIT) ? (superseded ? " of the dump, superseded" : " of the dump") : "");
    calm();
    commit_delay_min = 1_000_000;
    commit_delay_max = 1_000_000;
    lpa = 12000 + 16 * read_error_cases;
    read_error_cases++;
    s = -1;
    if (op == MOP_COMMIT) begin
      void'(push_write(lpa));
      drain(1'b0);
      s = live_slot(lpa);
      if (s < 0) fail($sformatf("no live slot at lpa %0d", lpa));
      else set_record(s, superseded);
    end

    pulses_before = op_error_pulses;
    errors_before = read_errors;
    hits_before = model.dump_hits;
    misses_before = model.dump_misses;
    deltas_before = model.dump_deltas;
    refused_before = model.dump_read_refused;
    err_op = op;
    err_src = (op == MOP_COMMIT) ? MSRC_DUMP : MSRC_HOST;
    err_any_src = 1'b0;
    err_lpa_min = lpa;
    err_left = 1;
    err_mode = ERR_READ;
    if (op == MOP_COMMIT && s >= 0) begin
      r = commit_req(s);
      r.src = MSRC_DUMP;
      cq_q.push_back(r);
      wb_commit_sent[s] = 1'b1;
      wb_commit_due[s]  = -1;
    end else begin
      push_read(lpa);
    end
    drain(1'b0);
    if (!fatal) fail("no fatal after a read error");
    if (read_errors - errors_before != 1) fail("no read error injected");
    if (op_error_pulses - pulses_before != ((op == MOP_COMMIT) ? 0 : 1)) begin
      fail($sformatf("%0d op_error pulses for the refused read", op_error_pulses - pulses_before));
    end
    if (op == MOP_COMMIT) begin
      if (model.dump_read_refused - refused_before != 1 ||
          model.dump_hits - hits_before != !superseded ||
          model.dump_misses - misses_before != superseded ||
          model.dump_deltas - deltas_before != !superseded) begin
        fail($sformatf("dump commit with a refused read: %0d applied, %0d missed, %0d deltas",
                       model.dump_hits - hits_before, model.dump_misses - misses_before,
                       model.dump_deltas - deltas_before));
      end
      if (dram[lpa] != (superseded ? entry_from_tag(slot_t'(s)) : r.ppa)) begin
        fail($sformatf("lpa %0d holds %h after a dump commit with a refused read", lpa, dram[lpa]));
      end
    end

    calm();
    reset_dut(2);
    release_reset();
    push_read(lpa);
    drain();
  endtask

  // a relocation that races a host write
  task automatic directed_remap();
    int unsigned l;
    map_req_t r;
    phase = "remap";
    calm();
    for (int i = 0; i < 16; i++) begin
      l = 600 + i;
      if (!entry_is_ppa(model.map[l])) begin
        r = '0;
        r.op = MOP_REPLAY;
        r.src = MSRC_REPLAY;
        r.lpa = LPA_W'(l);
        r.ppa = random_ppa();
        rq_q.push_back(r);
      end
    end
    drain();
    for (int i = 0; i < 16; i++) begin
      l = 600 + i;
      r = '0;
      r.op = MOP_REMAP;
      r.src = MSRC_GC;
      r.lpa = LPA_W'(l);
      r.expected = (i % 4 == 3) ? random_ppa() : model.map[l];
      r.ppa = random_ppa();
      gq_q.push_back(r);
      r.op  = MOP_GC_CHECK;
      r.ppa = '0;
      gq_q.push_back(r);
      if (i % 2 == 0) void'(push_write(l));
      push_read(l);
    end
    drain();
    if (model.remap_hits == 0 || model.remap_misses == 0) begin
      fail($sformatf("remap hits %0d misses %0d", model.remap_hits, model.remap_misses));
    end
  endtask

  // a long trim with writes and reads inside and outside its range
  task automatic directed_long_trim();
    int unsigned base;
    phase = "long trim";
    calm();
    p_cpl_ready = 70;
    trim_chunk <= 16'd37;
    model.chunk_limit = 37;
    base = 2000;
    commit_delay_min = 1_000_000;
    commit_delay_max = 1_000_000;
    for (int i = 0; i < 40; i++) void'(push_write(base + 37 * i));
    drain(1'b0);
    p_adm = 20;
    push_trim(base, 1500);
    // once the trim has started, the buffered slots inside its range commit as the dump
    // would, ahead of the trim
    while (model.trims.size() == 0 || model.trims[0].issued == 0) @(posedge clk);
    mix_commit_dump = 100;
    for (int s = 0; s < SLOTS; s++) begin
      if (wb_state[s] == WB_LIVE) wb_commit_due[s] = cycle;
    end
    commit_delay_min = 20;
    commit_delay_max = 400;
    wait_cycles(20);
    mix_commit_dump = 10;
    // a snapshot's lock on a segment in the remaining range waits only for operations issued
    begin
      int unsigned waited;
      bit in_range;
      window_base = base + 1450;
      window_size = 40;
      lock_on = 1'b1;
      waited = 0;
      while (!lock_granted && waited < 20_000) begin
        @(posedge clk);
        waited++;
      end
      in_range = model.trims.size() != 0 && model.in_trim_range(model.trims[0], window_base + window_size - 1);
      lock_on = 1'b0;
      if (!lock_granted) fail("segment lock in the remaining range of a trim not granted");
      else if (!in_range) fail("the trim passed the locked segment before the lock was granted");
      while (lock_state != LOCK_IDLE) @(posedge clk);
    end
    for (int i = 0; i < 120; i++) begin
      if (i % 3 == 0) void'(push_write(base + $urandom_range(1499, 0)));
      else if (i % 3 == 1) void'(push_write(base + 1500 + $urandom_range(400, 0)));
      else push_read(base + $urandom_range(1600, 0));
    end
    push_trim(base + 100, 300);
    void'(push_write(base + 150));
    drain();
    if (model.dump_in_range == 0) fail("no dump commit went ahead of a trim range");
    trim_chunk <= 16'd0;
    model.chunk_limit = 0;
  endtask

  // host reads of flash with media errors
  task automatic directed_reads();
    phase = "reads";
    calm();
    p_media_error = 40;
    for (int i = 0; i < 200; i++) push_read(3000 + i);
    drain();
  endtask

  // replays, then reads of what they wrote
  task automatic directed_replay();
    int unsigned sent_before;
    int unsigned seen_before;
    phase = "replay";
    calm();
    window_base = 5000;
    window_size = 200;
    replay_base = 5000;
    sent_before = replays_sent;
    seen_before = replay_writes_seen;
    for (int i = 0; i < 300; i++) generate_replay();
    drain();
    // replays retire before their responses, which come one DRAM latency later
    repeat (4 * LATENCY) @(posedge clk);
    // every replay write reports its response once, and nothing else does
    if (replays_sent - sent_before != 300 || replay_writes_seen - seen_before != 300) begin
      fail($sformatf(
           "%0d replays sent, %0d replay write responses reported",
           replays_sent - sent_before,
           replay_writes_seen - seen_before
           ));
    end
    // nothing reads the map while replay runs, so the reads come after it
    for (int i = 0; i < 100; i++) push_read(window_lpa());
    drain();
  endtask

  // segment lock under traffic in that segment
  task automatic directed_lock();
    phase = "lock";
    calm();
    window_base = 1024 * 3;
    window_size = 1024;
    mix_write = 40;
    mix_read = 40;
    mix_trim = 5;
    mix_bad = 0;
    gen_rate = 60;
    lock_on = 1'b1;
    wait_cycles(6000);
    drain();
    if (locks_granted == 0) fail("no segment lock was granted");
  endtask

  // holds on the block and log reserve
  task automatic directed_hold();
    phase = "hold";
    calm();
    hold_mode = 2;
    wait_cycles(2);
    for (int i = 0; i < 10; i++) begin
      void'(push_write(700 + i));
      push_read(700 + i);
    end
    // the writes and the reads behind them wait while the hold is up
    wait_cycles(300);
    if (model.cmds.num() == 0) fail("hold did not hold writes");
    hold_mode = 0;
    drain();
  endtask

  task automatic random_traffic(int unsigned cycles);
    int unsigned chunk;
    phase = "random";
    rough();
    hold_mode = 1;
    window_base = $urandom_range(LPAS - 300, 0);
    window_size = 256;
    replay_base = (window_base + 4096) % (LPAS - 256);
    mix_write = 40;
    mix_read = 30;
    mix_trim = 6;
    mix_bad = 4;
    trim_max = 12;
    gen_rate = 70;
    gc_rate = 10;
    replay_rate = 3;
    lock_on = 1'b1;
    chunk = $urandom_range(8, 0);
    trim_chunk <= 16'(chunk);
    model.chunk_limit = chunk;
    wait_cycles(cycles);
    drain();
    hold_mode = 0;
    trim_chunk <= 16'd0;
    model.chunk_limit = 0;
  endtask

  real ops_per_cycle_lookup;
  real ops_per_cycle_rmw;
  real ops_per_cycle_replay;

  task automatic measure();
    int unsigned n;
    phase = "measure";
    calm();
    commit_delay_min = 50;
    commit_delay_max = 60;

    // lookups of distinct lpas, with flash answering quickly so reads of flash do not
    // hold completion credits for long
    flash_delay = 20;
    for (int i = 0; i < 4000; i++) push_read(8000 + i);
    wait_cycles(1000);
    measure_rsp = 0;
    measuring   = 1'b1;
    wait_cycles(4000);
    measuring = 1'b0;
    ops_per_cycle_lookup = real'(measure_rsp) / 4000.0;
    drain();

    // read, modify and write, as a trim over mapped entries
    n = 0;
    for (int l = 4000; l < 8000; l++) begin
      if (entry_is_unmapped(model.map[l])) begin
        map_req_t r;
        r = '0;
        r.op = MOP_REPLAY;
        r.src = MSRC_REPLAY;
        r.lpa = LPA_W'(l);
        r.ppa = random_ppa();
        rq_q.push_back(r);
        n++;
      end
    end
    drain();
    push_trim(4000, 4000);
    wait_cycles(1000);
    measure_rsp = 0;
    measuring   = 1'b1;
    wait_cycles(4000);
    measuring = 1'b0;
    ops_per_cycle_rmw = real'(measure_rsp) / 4000.0;
    drain();

    // replay writes, which leave the hazard tracker once DRAM has taken them
    for (int i = 0; i < 6000; i++) begin
      map_req_t r;
      r = '0;
      r.op = MOP_REPLAY;
      r.src = MSRC_REPLAY;
      r.lpa = LPA_W'(4000 + (i % 4000));
      r.ppa = random_ppa();
      rq_q.push_back(r);
    end
    wait_cycles(500);
    measure_rsp = 0;
    measuring   = 1'b1;
    wait_cycles(4000);
    measuring = 1'b0;
    ops_per_cycle_replay = real'(measure_rsp) / 4000.0;
    drain();
    flash_delay = 300;
  endtask

  // power-fail with a long trim and writes in flight
  task automatic power_fail_test();
    phase = "power fail";
    rough();
    p_media_error = 0;
    trim_chunk <= 16'd50;
    model.chunk_limit = 50;
    window_base = 6000;
    window_size = 2000;
    push_trim(6000, 3000);
    mix_write = 50;
    mix_read  = 35;
    mix_trim  = 5;
    mix_bad   = 3;
    trim_max  = 30;
    gen_rate  = 60;
    gc_rate   = 5;
    wait_cycles($urandom_range(3000, 500));
    dump_active <= 1'b1;
    model.power_fail();
    $display("  power-fail at cycle %0d", cycle);
    // descriptors keep coming back to back, and intake still goes idle once its admitted work has left
    gen_rate = 100;
    mix_bad = 0;
    dump_idle_cycle = 0;
    wait_cycles(2000);
    begin
      int unsigned busy_cycles;
      busy_cycles = 0;
      for (int i = 0; i < 1000; i++) begin
        @(posedge clk);
        if (!intake_idle) busy_cycles++;
      end
      if (busy_cycles != 0) begin
        fail($sformatf(
             "intake busy in %0d of 1000 cycles late in a dump with refused descriptors only",
             busy_cycles
             ));
      end
    end
    gen_rate = 0;
    gc_rate  = 0;
    drain(1'b0);
    trim_chunk <= 16'd0;
    model.chunk_limit = 0;
    reset_dut(3);
    release_reset();
  endtask

  // DRAM error response on a host commit's read, or on any commit's write
  task automatic dram_error_test(err_mode_e mode);
    int unsigned start;
    int unsigned sent_before;
    int unsigned seen_before;
    int unsigned pulses_before;
    phase = (mode == ERR_READ) ? "read error" : "write error";
    rough();
    p_media_error = 0;
    commit_delay_min = 10;
    commit_delay_max = 1000;
    window_base = 9000;
    window_size = 300;
    mix_write = 60;
    mix_read = 25;
    mix_trim = 5;
    mix_bad = 0;
    gen_rate = 60;
    wait_cycles(1500);
    err_op = MOP_COMMIT;
    err_src = MSRC_COMMIT;
    err_any_src = mode == ERR_WRITE;
    err_lpa_min = 0;
    err_performed = 1'b1;
    err_left = 1;
    pulses_before = op_error_pulses;
    err_mode = mode;
    start = cycle;
    while (!err_injected && cycle - start < 20000) @(posedge clk);
    if (!err_injected) fail("no commit access to inject an error on");
    mix_commit_dump = 100;
    // lookups that reach the pipeline after the error must neither read flash nor pin
    for (int unsigned l = 9000; l < 9300 && host_q.size() < 20; l++) begin
      if (!model.by_lpa.exists(l) && entry_is_tag(model.map[l])) push_read(l);
    end
    for (int unsigned l = 9000; l < 12000 && host_q.size() < 40; l++) begin
      if (!model.by_lpa.exists(l) && entry_is_ppa(model.map[l])) push_read(l);
    end
    push_trim(9000, 300);
    wait_cycles(2000);
    if (!fatal) fail("no fatal after a DRAM error");
    gen_rate = 0;
    // replays after the fatal are dropped, and each still reports once, so recovery's count meets
    sent_before = replays_sent;
    seen_before = replay_writes_seen;
    replay_base = 11500;
    for (int i = 0; i < 40; i++) generate_replay();
    drain(1'b0);
    repeat (4 * LATENCY) @(posedge clk);
    if (replays_sent - sent_before != 40 || replay_writes_seen - seen_before != 40) begin
      fail($sformatf(
           "%0d replays sent after the fatal, %0d reported",
           replays_sent - sent_before,
           replay_writes_seen - seen_before
           ));
    end
    if (model.dump_after_fatal == 0) fail("no dump commit ran after the fatal error");
    if (mode == ERR_READ && op_error_pulses - pulses_before != 1) begin
      fail($sformatf("%0d op_error pulses for one refused host commit read",
                     op_error_pulses - pulses_before));
    end
    // a tag left in the map by an install reported as failed names a slot nobody will dump
    for (int unsigned l = 0; l < LPAS; l++) begin
      slot_t held_slot;
      held_slot = entry_slot(dram[l]);
      if (entry_is_tag(dram[l]) && wb_install_failed[held_slot]) begin
        fail($sformatf(
             "lpa %0d holds the tag of slot %0d, whose install was reported failed", l, held_slot));
      end
    end
    $display("  %0d ops retired by their own write after the fatal error",
             model.written_after_fatal);
    mix_commit_dump = 10;
    reset_dut(2);
    release_reset();
  endtask

  // An error answer to the map writes of count ops of one kind, each taken by DRAM or not, then
  // a later op of each LPA, a reset and a read. The earlier values come from the model. With
  // refuse_all DRAM refuses every write-back, so each op must give up after RESTORE_TRIES of them.
  // A dump commit keeps its outcome instead, with no write-back and no op_error pulse.
  int unsigned write_error_cases = 0;

  task automatic write_error_case(map_op_e op, bit dump_src, bit performed, int unsigned count,
                                  int unsigned restore_fails, bit refuse_all = 1'b0);
    int unsigned base;
    int unsigned lpas[$];
    entry_t earlier[$];
    int unsigned hits;
    int unsigned errors_before;
    int unsigned restores_before;
    int unsigned answers_before;
    int unsigned lost_before;
    int unsigned restores_wanted;
    int unsigned dump_answers_before;
    int unsigned dump_hits_before;
    int unsigned dump_deltas_before;
    int unsigned foreign_before;
    int unsigned foreign_wanted;
    bit dump_commit;
    map_req_t r;
    phase = $sformatf("write error on %s%s, %s%s", op.name(), dump_src ? " of the dump" : "",
                      performed ? "taken" : "not taken", refuse_all ? ", write-backs refused" : "");
    calm();
    commit_delay_min = 1_000_000;
    commit_delay_max = 1_000_000;
    mix_commit_dump = dump_src ? 100 : 0;
    base = 10000 + 64 * write_error_cases;
    write_error_cases++;
    for (int i = 0; i < count; i++) lpas.push_back(base + 3 * i);

    // an earlier value in every entry: a buffered write, or a PPA for a remap
    foreach (lpas[i]) begin
      if (op == MOP_REMAP) begin
        r = '0;
        r.op = MOP_REPLAY;
        r.src = MSRC_REPLAY;
        r.lpa = LPA_W'(lpas[i]);
        r.ppa = random_ppa();
        rq_q.push_back(r);
      end else begin
        void'(push_write(lpas[i]));
      end
    end
    drain(1'b0);
    foreach (lpas[i]) earlier.push_back(model.map[lpas[i]]);

    // the ops whose writes are answered with an error
    dump_commit = op == MOP_COMMIT && dump_src;
    errors_before = write_errors;
    restores_before = restores_seen;
    answers_before = op_errors_taken;
    lost_before = model.lost_ops;
    dump_answers_before = dump_write_answers;
    dump_hits_before = model.dump_hits;
    dump_deltas_before = model.dump_deltas;
    err_op = op;
    err_src = dump_src ? MSRC_DUMP : MSRC_COMMIT;
    err_any_src = op != MOP_COMMIT;
    err_lpa_min = base;
    err_performed = performed;
    err_left = count;
    restore_err_left = restore_fails;
    restore_refuse_all = refuse_all;
    err_mode = ERR_WRITE;
    foreach (lpas[i]) begin
      case (op)
        MOP_INSTALL: void'(push_write(lpas[i]));
        MOP_TRIM: push_trim(lpas[i], 1);
        MOP_REMAP: begin
          r = '0;
          r.op = MOP_REMAP;
          r.src = MSRC_GC;
          r.lpa = LPA_W'(lpas[i]);
          r.expected = earlier[i];
          r.ppa = random_ppa();
          gq_q.push_back(r);
        end
        default: begin
          for (int s = 0; s < SLOTS; s++) begin
            if (wb_state[s] == WB_LIVE && wb_lpa[s] == lpas[i]) begin
              cq_q.push_back(commit_req(s));
              wb_commit_sent[s] = 1'b1;
              wb_commit_due[s]  = -1;
            end
          end
        end
      endcase
    end
    // ops behind the failed ones still retire
    if (refuse_all) begin
      foreach (lpas[i]) push_read(lpas[i] + 1);
    end
    drain(1'b0);
    if (!fatal) fail("no fatal after a write error");
    if (write_errors - errors_before != count) begin
      fail($sformatf("%0d write errors injected, %0d wanted", write_errors - errors_before, count));
    end
    if (op_errors_taken - answers_before != (dump_commit ? 0 : count) ||
        dump_write_answers - dump_answers_before != (dump_commit ? count : 0)) begin
      fail($sformatf("%0d error answers to op writes and %0d to dump commit writes, %0d wanted",
                     op_errors_taken - answers_before, dump_write_answers - dump_answers_before,
                     count));
    end
    restores_wanted = dump_commit ? 0 : refuse_all ? count * RESTORE_TRIES : count + restore_fails;
    if (restores_seen - restores_before != restores_wanted) begin
      fail($sformatf(
           "%0d write-backs for %0d write errors and %0d failed write-backs, %0d wanted",
           restores_seen - restores_before,
           count,
           restore_fails,
           restores_wanted
           ));
    end
    if (model.lost_ops - lost_before != ((refuse_all && !dump_commit) ? count : 0)) begin
      fail($sformatf("%0d ops retired with their entry lost", model.lost_ops - lost_before));
    end
    if (dump_commit && (model.dump_hits - dump_hits_before != count ||
                        model.dump_deltas - dump_deltas_before != count)) begin
      fail($sformatf("%0d dump commits applied and %0d dump deltas for %0d refused writes",
                     model.dump_hits - dump_hits_before, model.dump_deltas - dump_deltas_before,
                     count));
    end
    foreach (lpas[i]) begin
      // a refused write-back is not taken, so the entry keeps whatever the op's own write left
      if ((refuse_all || dump_commit) ? ((dram[lpas[i]] == earlier[i]) == performed) :
          (dram[lpas[i]] != earlier[i])) begin
        fail($sformatf("lpa %0d holds %h after its failed op, the earlier value %h", lpas[i],
                       dram[lpas[i]], earlier[i]));
      end
    end
    restore_refuse_all = 1'b0;

    // The dump commits every earlier slot, and each commit applies, over the tag that a failed
    // install left in the entry too. A dump commit that failed its write has applied already.
    if (op != MOP_REMAP && !dump_commit) begin
      hits = model.commit_hits;
      dump_deltas_before = model.dump_deltas;
      foreign_before = model.dump_foreign_hits;
      foreach (lpas[i]) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (entry_from_tag(slot_t'(s)) == earlier[i] && wb_lpa[s] == lpas[i]) begin
            r = commit_req(s);
            r.src = MSRC_DUMP;
            cq_q.push_back(r);
            wb_commit_sent[s] = 1'b1;
          end
        end
      end
      drain(1'b0);
      if (model.commit_hits - hits != count || model.dump_deltas - dump_deltas_before != count) begin
        fail($sformatf("%0d of %0d dump commits of the earlier slots hit, %0d dump deltas",
                       model.commit_hits - hits, count, model.dump_deltas - dump_deltas_before));
      end
      foreign_wanted = (op == MOP_INSTALL && refuse_all && performed) ? count : 0;
      if (model.dump_foreign_hits - foreign_before != foreign_wanted) begin
        fail($sformatf("%0d dump commits applied over the tag of a failed install, %0d wanted",
                       model.dump_foreign_hits - foreign_before, foreign_wanted));
      end
    end

    // after a reset the map holds what the model holds, and reads of the LPAs see it
    mix_commit_dump = 10;
    calm();
    reset_dut(2);
    release_reset();
    foreach (lpas[i]) push_read(lpas[i]);
    drain();
  endtask

  // reset in the middle of traffic, then an access in the first cycle after it
  task automatic reset_test();
    phase = "reset";
    rough();
    window_base = 200;
    window_size = 400;
    mix_write = 45;
    mix_read = 35;
    mix_trim = 5;
    mix_bad = 2;
    gen_rate = 70;
    gc_rate = 5;
    wait_cycles($urandom_range(4000, 1000));
    gen_rate = 0;
    gc_rate  = 0;
    reset_dut($urandom_range(5, 1));
    first_cycle_access();
    release_reset();
    check_first_access();
    random_traffic(3000);
  endtask

  initial begin
    model = new(CFG);
    dram = new[LPAS];
    host_owned = new[SLOTS];
    write_open = new[SLOTS];
    wb_state = new[SLOTS];
    wb_pins = new[SLOTS];
    wb_ledger = new[SLOTS];
    wb_superseded = new[SLOTS];
    wb_lpa = new[SLOTS];
    wb_commit_due = new[SLOTS];
    wb_commit_sent = new[SLOTS];
    wb_hold = new[SLOTS];
    wb_release_sent = new[SLOTS];
    wb_install_failed = new[SLOTS];
    for (int unsigned l = 0; l < LPAS; l++) begin
      dram[l] = chance(40) ? ENTRY_UNMAPPED : random_ppa();
      model.map[l] = dram[l];
    end
    stubs_reset();

    // access held from the reset on, so it is taken in the first cycle the ports allow
    phase = "reset start";
    #1;
    rst_n = 1'b0;
    first_cycle_access();
    repeat (5) @(posedge clk);
    release_reset();
    check_first_access();
    drain();

    directed_statuses();
    directed_same_lpa();
    directed_commit_races();
    directed_dump_rule();
    directed_remap();
    directed_long_trim();
    directed_reads();
    directed_replay();
    directed_lock();
    directed_hold();
    random_traffic(20000);
    measure();
    phase = "final compare";
    model.compare_dram(dram);
    power_fail_test();
    dram_error_test(ERR_READ);
    dram_error_test(ERR_WRITE);
    write_error_case(MOP_INSTALL, 1'b0, 1'b1, 1, 0);
    write_error_case(MOP_INSTALL, 1'b0, 1'b0, 1, 0);
    write_error_case(MOP_INSTALL, 1'b0, 1'b1, 3, 1);
    write_error_case(MOP_INSTALL, 1'b0, 1'b0, 8, 0);
    write_error_case(MOP_COMMIT, 1'b0, 1'b1, 1, 1);
    write_error_case(MOP_COMMIT, 1'b0, 1'b0, 1, 0);
    write_error_case(MOP_COMMIT, 1'b1, 1'b1, 1, 0);
    write_error_case(MOP_COMMIT, 1'b1, 1'b0, 1, 2);
    write_error_case(MOP_TRIM, 1'b0, 1'b1, 1, 0);
    write_error_case(MOP_TRIM, 1'b0, 1'b0, 1, 1);
    write_error_case(MOP_REMAP, 1'b0, 1'b1, 1, 2);
    write_error_case(MOP_REMAP, 1'b0, 1'b0, 2, 0);
    write_error_case(MOP_INSTALL, 1'b0, 1'b1, 1, RESTORE_TRIES - 1);
    write_error_case(MOP_INSTALL, 1'b0, 1'b1, 2, 0, 1'b1);
    write_error_case(MOP_INSTALL, 1'b0, 1'b0, 1, 0, 1'b1);
    write_error_case(MOP_COMMIT, 1'b1, 1'b1, 1, 0, 1'b1);
    write_error_case(MOP_TRIM, 1'b0, 1'b0, 1, 0, 1'b1);
    read_error_case(MOP_COMMIT, 1'b0);
    read_error_case(MOP_COMMIT, 1'b1);
    read_error_case(MOP_LOOKUP, 1'b0);
    reset_test();
    phase = "end";
    drain();
    model.compare_dram(dram);

    $display(
        "ops issued %0d, retired %0d, commands %0d accepted %0d completed, %0d slot events, %0d deltas",
        model.ops_issued, model.ops_retired, accepted, completed, model.sevts_seen,
        model.deltas_seen);
    $display(
        "commit hits %0d misses %0d, remap hits %0d misses %0d, trims of tags %0d, inherits %0d, locks %0d, hold cycles %0d",
        model.commit_hits, model.commit_misses, model.remap_hits, model.remap_misses,
        model.trim_tags, model.inherits, locks_granted, holds_seen);
    for (int st = ST_BAD_OPCODE; st <= ST_FATAL; st++) begin
      if (model.status_seen[st] == 0) fail($sformatf("status %0d never seen", st));
    end
    $display("MEASURE map_inflight_max=%0d", inflight_max);
    $display("MEASURE map_ops_per_cycle=%0.3f", ops_per_cycle_lookup);
    $display("MEASURE map_rmw_ops_per_cycle=%0.3f", ops_per_cycle_rmw);
    $display("MEASURE map_replay_ops_per_cycle=%0.3f", ops_per_cycle_replay);
    if (inflight_max != CFG.map_inflight)
      fail($sformatf("map ops in flight peaked at %0d", inflight_max));
    if (model.errors + tb_errors == 0 && model.checks > 1000) begin
      $display("PASS tb_map: %0d checks", model.checks);
      $finish;
    end else begin
      $display("FAIL tb_map: %0d model errors, %0d testbench errors, %0d checks", model.errors,
               tb_errors, model.checks);
      $fatal(1, "tb_map failed");
    end
  end

endmodule
