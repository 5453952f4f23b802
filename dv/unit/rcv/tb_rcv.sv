module tb_rcv;

  import ppl_pkg::*;

  localparam ppl_cfg_t Cfg = PPL_CFG_TEST;
  localparam int unsigned DIES = Cfg.channels * Cfg.dies_per_channel;
  localparam int unsigned LOG_SBS = Cfg.log_sb_count;
  localparam int unsigned MAP_BYTES = Cfg.lpas * 4;
  localparam int unsigned MAP_BEATS = (MAP_BYTES + 31) / 32;
  localparam int unsigned MAX_CYCLES = 2_000_000;

  // RCV_STATUS codes, as the register documentation lists them
  localparam logic [3:0] STATE_IDLE = 4'd0;
  localparam logic [3:0] STATE_FORMAT = 4'd1;
  localparam logic [3:0] STATE_DONE = 4'd7;
  localparam logic [3:0] STATE_FAILED = 4'd8;
  localparam logic [3:0] ERROR_NONE = 4'd0;
  localparam logic [3:0] ERROR_DRAM = 4'd2;
  localparam logic [3:0] ERROR_POWER_FAIL = 4'd4;
  localparam logic [3:0] ERROR_NO_PAIR = 4'd6;
  localparam logic [3:0] ERROR_FATAL = 4'd7;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL tb_rcv: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(input string message);
    $display("FAIL tb_rcv: %s (cycle %0d)", message, cycle);
    $fatal(1, message);
  endfunction

  function automatic void expect_true(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // dut
  logic format_req;
  logic mount_req;
  logic pf_latched;
  logic fatal;
  logic outside_fatal;
  logic nothing_owed;
  unit_addr_t map_base;
  logic mounted;
  logic formatting;
  logic mounting;
  logic mount_failed;
  logic [3:0] rcv_state;
  logic [3:0] rcv_error;
  logic dram_error;
  axi_req_t dram_req;
  axi_rsp_t dram_rsp;
  logic rcv_req_valid;
  logic rcv_req_ready;
  logic [63:0] rcv_req_data;
  logic rcv_req_last;
  logic [2:0] rcv_req_cls;
  logic rcv_sts_valid;
  logic [63:0] rcv_sts_data;
  logic rcv_sts_last;
  logic blk_init_start;
  logic blk_init_done;
  logic blk_dump_log;
  logic blk_dump_sb_valid;
  logic resume_valid;
  logic resume_format;
  logic [31:0] resume_page_no;
  seq_t resume_seq;
  logic [31:0] resume_mount;
  logic [SB_W+PAGE_W+DIE_W-1:0] resume_position;
  logic [31:0] resume_start_page_no;
  seq_t resume_start_seq;
  logic [SB_W+PAGE_W+DIE_W-1:0] resume_start_position;
  seq_t resume_anchor_no;
  logic [DIE_W-2:0] resume_anchor_pair;
  logic [PAGE_W-1:0] resume_anchor_page;
  logic [MAX_DIES-1:0] resume_anchor_bad;
  logic [LOG_SBS-1:0][MAX_DIES-1:0] resume_log_bad;
  logic jrnl_running;
  seq_t durable_seq;
  logic durable_valid;
  seq_t cur_seq;
  logic anchor_durable;
  logic rcv_summary_counts;
  logic [31:0] rcv_pages;
  logic [31:0] rcv_records;
  logic [31:0] rcv_cycles;
  logic stage_en;
  logic stage_write;
  logic stage_bank;
  logic [10:0] stage_addr;
  logic [255:0] stage_wr_data;
  logic stage_rd_en;
  logic stage_rd_bank;
  logic [10:0] stage_rd_addr;
  logic rq_valid;
  map_req_t rq_req;
  logic blk_close_start;
  logic sum_wr_valid;
  logic [SB_W-1:0] sum_wr_sb;
  summary_entry_t sum_wr_entry;
  logic sum_wr_count_only;
  logic bevt_apply_valid;
  blk_evt_t bevt_apply;

  // as in the block, recovery's own DRAM error is fatal until reset, as is a fault elsewhere
  assign fatal = dram_error || outside_fatal;

  // the interrupt of a failure comes from a rising edge of MOUNT_FAILED, so every failure needs one
  int failed_edges;
  logic mount_failed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mount_failed_q <= 1'b0;
    end else begin
      if (mount_failed && !mount_failed_q) failed_edges++;
      mount_failed_q <= mount_failed;
    end
  end

  // a format uses none of the mount ports, which are tied off here and checked below
  ppl_rcv #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .format_req(format_req),
      .mount_req(mount_req),
      .pf_latched(pf_latched),
      .fatal(fatal),
      .nothing_owed(nothing_owed),
      .map_base(map_base),
      .stage_base(unit_addr_t'(0)),
      .mounted(mounted),
      .formatting(formatting),
      .mounting(mounting),
      .mount_failed(mount_failed),
      .rcv_state(rcv_state),
      .rcv_error(rcv_error),
      .rcv_summary_counts(rcv_summary_counts),
      .rcv_pages(rcv_pages),
      .rcv_records(rcv_records),
      .rcv_cycles(rcv_cycles),
      .dram_error(dram_error),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp),
      .rcv_req_valid(rcv_req_valid),
      .rcv_req_ready(rcv_req_ready),
      .rcv_req_data(rcv_req_data),
      .rcv_req_last(rcv_req_last),
      .rcv_req_cls(rcv_req_cls),
      .rcv_sts_valid(rcv_sts_valid),
      .rcv_sts_data(rcv_sts_data),
      .rcv_sts_last(rcv_sts_last),
      .stage_en(stage_en),
      .stage_write(stage_write),
      .stage_bank(stage_bank),
      .stage_addr(stage_addr),
      .stage_wr_data(stage_wr_data),
      .stage_rd_en(stage_rd_en),
      .stage_rd_bank(stage_rd_bank),
      .stage_rd_addr(stage_rd_addr),
      .stage_rd_data('0),
      .rq_valid(rq_valid),
      .rq_ready(1'b1),
      .rq_req(rq_req),
      .map_rsp_valid(1'b0),
      .map_rsp('0),
      .replay_written(1'b0),
      .blk_init_start(blk_init_start),
      .blk_init_done(blk_init_done),
      .blk_dump_log(blk_dump_log),
      .blk_dump_sb_valid(blk_dump_sb_valid),
      .blk_close_start(blk_close_start),
      .blk_close_done(1'b0),
      .sum_wr_valid(sum_wr_valid),
      .sum_wr_ready(1'b1),
      .sum_wr_sb(sum_wr_sb),
      .sum_wr_entry(sum_wr_entry),
      .sum_wr_count_only(sum_wr_count_only),
      .bevt_apply_valid(bevt_apply_valid),
      .bevt_apply_ready(1'b1),
      .bevt_apply(bevt_apply),
      .resume_valid(resume_valid),
      .resume_format(resume_format),
      .resume_page_no(resume_page_no),
      .resume_seq(resume_seq),
      .resume_mount(resume_mount),
      .resume_position(resume_position),
      .resume_start_page_no(resume_start_page_no),
      .resume_start_seq(resume_start_seq),
      .resume_start_position(resume_start_position),
      .resume_anchor_no(resume_anchor_no),
      .resume_anchor_pair(resume_anchor_pair),
      .resume_anchor_page(resume_anchor_page),
      .resume_anchor_bad(resume_anchor_bad),
      .resume_log_bad(resume_log_bad),
      .jrnl_running(jrnl_running),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .cur_seq(cur_seq),
      .hold_log(1'b0),
      .anchor_durable(anchor_durable)
  );

  // knobs of the current test
  int dram_latency_min;
  int dram_latency_max;
  int erase_latency_min;
  int erase_latency_max;
  int ready_percent;
  int error_burst;
  int unsigned flash_fail[int];
  logic [MAX_DIES-1:0] expect_bad0;
  logic [LOG_SBS-1:0][MAX_DIES-1:0] expect_log_bad;

  // DRAM: write slave with latency, backpressure, an optional error response and a check of the
  // burst rules
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    int index;
  } burst_t;

  logic [31:0] memory[longint unsigned];
  logic [AXI_ADDR_W-1:0] map_addr;
  burst_t aw_queue[$];
  int b_due[$];
  logic [1:0] b_resp[$];
  int w_beat;
  int bursts_seen;
  int beats_seen;
  int first_beat_cycle;
  int last_beat_cycle;
  int outstanding;
  logic aw_ready_q;
  logic w_ready_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic aw_hold;
  axi_ax_t aw_held;

  always_comb begin
    dram_rsp = '0;
    dram_rsp.aw_ready = aw_ready_q;
    dram_rsp.w_ready = w_ready_q;
    dram_rsp.b_valid = b_valid_q;
    dram_rsp.b.resp = b_resp_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_due.delete();
      b_resp.delete();
      w_beat = 0;
      outstanding = 0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= '0;
      aw_hold = 1'b0;
    end else begin
      if (dram_req.ar_valid) fail("recovery read DRAM during format");
      if (aw_hold && !(dram_req.aw_valid && dram_req.aw == aw_held))
        fail("write address withdrawn or changed");
      aw_hold = dram_req.aw_valid && !aw_ready_q;
      aw_held = dram_req.aw;
      if (dram_req.aw_valid && aw_ready_q) begin
        burst_t  burst;
        axi_ax_t aw;
        aw = dram_req.aw;
        expect_true(aw.id == '0 && aw.size == 3'd5 && aw.burst == 2'b01, "burst type, size or id");
        expect_true(aw.len <= 8'd15 && aw.addr[4:0] == '0, "burst length or alignment");
        expect_true(int'(aw.addr[11:0]) + (int'(aw.len) + 1) * 32 <= 4096, "burst crosses 4 KiB");
        burst.addr  = aw.addr;
        burst.beats = int'(aw.len) + 1;
        burst.index = bursts_seen;
        bursts_seen++;
        outstanding++;
        aw_queue.push_back(burst);
      end
      if (dram_req.w_valid && w_ready_q) begin
        logic [AXI_ADDR_W-1:0] addr;
        if (aw_queue.size() == 0) fail("write data taken before its address in this model");
        addr = aw_queue[0].addr + AXI_ADDR_W'(w_beat * 32);
        expect_true(dram_req.w.strb == '1, "write strobes not all ones");
        expect_true(dram_req.w.last == (w_beat == aw_queue[0].beats - 1), "wlast misplaced");
        expect_true(addr >= map_addr && addr + 32 <= map_addr + MAP_BYTES,
                    "write outside the map region");
        for (int e = 0; e < 8; e++) begin
          memory[longint'(addr)/4+e] = dram_req.w.data[e*32+:32];
        end
        if (beats_seen == 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        beats_seen++;
        w_beat++;
        if (dram_req.w.last) begin
          w_beat = 0;
          b_due.push_back(cycle + $urandom_range(dram_latency_min, dram_latency_max));
          b_resp.push_back((aw_queue[0].index == error_burst) ? 2'b10 : 2'b00);
          void'(aw_queue.pop_front());
        end
      end
      if (b_valid_q && dram_req.b_ready) begin
        outstanding--;
        b_valid_q <= 1'b0;
      end else if (!b_valid_q && b_due.size() != 0 && int'(cycle) >= b_due[0]) begin
        void'(b_due.pop_front());
        b_valid_q <= 1'b1;
        b_resp_q  <= b_resp.pop_front();
      end
      aw_ready_q <= $urandom_range(0, 99) < ready_percent;
      // like the arbiter, data is taken only for an address already taken
      w_ready_q  <= ($urandom_range(0, 99) < ready_percent) && (aw_queue.size() != 0);
    end
  end

  // recovery reports its own DRAM error in the cycle after it takes the error response
  logic response_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_error_q <= 1'b0;
    end else begin
      if (response_error_q) begin
        expect_true(dram_error, "DRAM error not reported in the cycle after its response");
      end
      response_error_q <= b_valid_q && dram_req.b_ready && b_resp_q != 2'b00;
    end
  end

  // flash scheduler port: one status per erase after a delay, failures from the test's list
  typedef struct {
    int due;
    logic [63:0] header;
  } status_t;

  status_t pending[$];
  int erases[int];
  int erase_count;
  int statuses_sent;
  bit erase_before_table;

  function automatic int flash_key(input int sb, input int die);
    return sb * 64 + die;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      rcv_req_ready <= 1'b0;
      rcv_sts_valid <= 1'b0;
      rcv_sts_data  <= '0;
      rcv_sts_last  <= 1'b0;
    end else begin
      rcv_sts_valid <= 1'b0;
      if (rcv_req_valid && rcv_req_ready) begin
        fl_req_hdr_t header;
        fl_sts_hdr_t status;
        status_t entry;
        header = fl_req_hdr_t'(rcv_req_data);
        expect_true(rcv_req_last && rcv_req_cls == 3'(FCLS_ERASE),
                    "erase not one beat of the erase class");
        expect_true(
            header.op == 3'(FOP_ERASE) && !header.slc && header.page == '0 &&
                    header.unit_count == '0,
            "erase header fields");
        expect_true(header.die < DIES, "erase of a missing die");
        expect_true(
            header.block == '0 || (header.block >= SB_W'(Cfg.log_sb_first) &&
                    header.block < SB_W'(Cfg.log_sb_first + LOG_SBS)),
            "erase outside the reserved superblocks");
        if (!blk_init_done) erase_before_table = 1'b1;
        erases[flash_key(int'(header.block), int'(header.die))]++;
        erase_count++;
        status = '0;
        status.op_id = header.op_id;
        status.result = flash_fail.exists(flash_key(int'(header.block), int'(header.die))) ?
            2'(FRES_FAIL) : 2'(FRES_OK);
        entry.due = cycle + $urandom_range(erase_latency_min, erase_latency_max);
        entry.header = 64'(status);
        pending.push_back(entry);
      end
      for (int p = 0; p < pending.size(); p++) begin
        if (int'(cycle) >= pending[p].due) begin
          rcv_sts_valid <= 1'b1;
          rcv_sts_data  <= pending[p].header;
          rcv_sts_last  <= 1'b1;
          statuses_sent++;
          pending.delete(p);
          break;
        end
      end
      rcv_req_ready <= $urandom_range(0, 99) < ready_percent;
    end
  end

  // block manager: table walk and dump superblock, then REC_DUMP_RESERVED once asked
  int init_delay;
  int init_start_cycle;
  int init_done_cycle;
  int dump_log_cycle;
  int dump_sb_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_init_done <= 1'b0;
      blk_dump_sb_valid <= 1'b0;
      init_start_cycle = -1;
      dump_log_cycle   = -1;
    end else begin
      if (blk_init_start && init_start_cycle < 0) init_start_cycle = cycle;
      if (init_start_cycle >= 0 && !blk_init_done && int'(cycle) >= init_start_cycle + init_delay) begin
        blk_init_done <= 1'b1;
        init_done_cycle = cycle;
      end
      if (blk_dump_log && dump_log_cycle < 0) begin
        dump_log_cycle = cycle;
        if (!jrnl_running) fail("REC_DUMP_RESERVED requested before the log runs");
      end
      if (dump_log_cycle >= 0 && !blk_dump_sb_valid && int'(cycle) >= dump_log_cycle + 30) begin
        blk_dump_sb_valid <= 1'b1;
        dump_sb_cycle = cycle;
      end
    end
  end

  // log writer: resume, summary page 0, the reserved record, and the first anchor
  int resume_cycle;
  int record_cycle;
  int anchor_delay;
  int durable_delay;
  int resumes;
  int ready_cycle;
  logic [31:0] resume_fields[16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jrnl_running <= 1'b0;
      durable_seq <= '0;
      durable_valid <= 1'b0;
      cur_seq <= '0;
      anchor_durable <= 1'b0;
      resume_cycle = -1;
      record_cycle = -1;
      ready_cycle  = -1;
    end else begin
      if (resume_valid && resume_cycle < 0) begin
        resume_cycle = cycle;
        resumes++;
        check_resume();
      end
      if (resume_cycle >= 0 && int'(cycle) == resume_cycle + 3) jrnl_running <= 1'b1;
      if (jrnl_running && int'(cycle) == resume_cycle + anchor_delay) anchor_durable <= 1'b1;
      if (blk_dump_sb_valid && record_cycle < 0) begin
        record_cycle = cycle;
        cur_seq <= 64'd1;
      end
      if (record_cycle >= 0 && int'(cycle) == record_cycle + durable_delay) begin
        durable_seq   <= 64'd1;
        durable_valid <= 1'b1;
      end
      if (durable_valid && anchor_durable && ready_cycle < 0) ready_cycle = cycle;
    end
  end

  function automatic void check_resume();
    logic [SB_W-1:0] sb;
    logic [PAGE_W-1:0] page;
    logic [DIE_W-1:0] die;
    int pair;
    int first_die;
    pair = -1;
    for (int k = DIES / 2 - 1; k >= 0; k--) begin
      if (!expect_bad0[2*k] && !expect_bad0[2*k+1]) pair = k;
    end
    first_die = 0;
    for (int d = DIES - 1; d >= 0; d--) begin
      if (!expect_log_bad[0][d]) first_die = d;
    end
    {sb, page, die} = resume_position;
    expect_true(
        resume_format && resume_page_no == '0 && resume_seq == 64'd1 && resume_mount == 32'd1,
        "format resume: page 0, sequence 1, mount 1");
    expect_true(sb == SB_W'(Cfg.log_sb_first) && page == '0 && die == DIE_W'(first_die), $sformatf(
                "log start position sb %0d page %0d die %0d", sb, page, die));
    expect_true(
        resume_start_position == resume_position && resume_start_page_no == '0 &&
                resume_start_seq == 64'd1,
        "replay start is page 0");
    expect_true(resume_anchor_no == '0 && resume_anchor_page == '0, "first anchor number and page");
    expect_true(int'(resume_anchor_pair) == pair, $sformatf(
                "anchor pair %0d, expected %0d", resume_anchor_pair, pair));
    expect_true(resume_anchor_bad == expect_bad0, "bad dies of superblock 0");
    expect_true(resume_log_bad == expect_log_bad, "bad dies of the log superblocks");
    expect_true(init_done_cycle <= int'(cycle), "resume before the block table was laid out");
    expect_true(
        erase_count == (1 + LOG_SBS) * DIES && statuses_sent == erase_count && pending.size() == 0,
        "resume before every erase status returned");
    expect_true(
        bursts_seen != 0 && outstanding == 0 && aw_queue.size() == 0 && beats_seen == MAP_BEATS,
        "resume before the map fill completed");
  endfunction

  // state outputs: formatting only while the sequence runs, mounted for good once set
  logic mounted_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mounted_seen <= 1'b0;
    end else begin
      if (mounted_seen && !mounted) fail("MOUNTED fell without reset");
      if (mounted) mounted_seen <= 1'b1;
      if (mounting) fail("MOUNTING set, but no mount runs");
      if (stage_en || stage_rd_en || rq_valid || blk_close_start || sum_wr_valid ||
          bevt_apply_valid)
        fail("a mount port moved during format");
      if (formatting != (rcv_state == STATE_FORMAT))
        fail("FORMATTING and RCV_STATUS.STATE disagree");
      if (mounted && (rcv_state != STATE_DONE)) fail("MOUNTED without RCV_STATUS done");
    end
  end

  // test steps
  task automatic reset_all(input int low_cycles);
    rst_n = 1'b0;
    format_req = 1'b0;
    mount_req = 1'b0;
    pf_latched = 1'b0;
    outside_fatal = 1'b0;
    nothing_owed = 1'b1;
    failed_edges = 0;
    repeat (low_cycles) begin
      @(negedge clk);
      expect_true(
          !dram_req.aw_valid && !dram_req.w_valid && !rcv_req_valid && !resume_valid &&
                  !blk_init_start && !blk_dump_log && !mounted,
          "output active in reset");
    end
    memory.delete();
    erases.delete();
    flash_fail.delete();
    bursts_seen = 0;
    beats_seen = 0;
    erase_count = 0;
    statuses_sent = 0;
    resumes = 0;
    erase_before_table = 1'b0;
    error_burst = -1;
    first_beat_cycle = 0;
    last_beat_cycle = 0;
    init_done_cycle = -1;
    dump_sb_cycle = -1;
    rst_n = 1'b1;
  endtask

  task automatic setup(input int fail_percent, input bit keep_a_pair);
    map_base = unit_addr_t'({$urandom, $urandom}) & ~unit_addr_t'(0) >> 2;
    map_addr = {map_base, 12'b0};
    dram_latency_min = $urandom_range(1, 20);
    dram_latency_max = dram_latency_min + $urandom_range(0, 100);
    ready_percent = $urandom_range(40, 100);
    erase_latency_min = 5;
    erase_latency_max = 150;
    init_delay = $urandom_range(5, 400);
    anchor_delay = $urandom_range(10, 300);
    durable_delay = $urandom_range(10, 300);
    expect_bad0 = '0;
    expect_log_bad = '0;
    for (int sb = 0; sb <= LOG_SBS; sb++) begin
      for (int d = 0; d < DIES; d++) begin
        if ($urandom_range(0, 99) < fail_percent) begin
          int block;
          block = (sb == 0) ? 0 : Cfg.log_sb_first + sb - 1;
          flash_fail[flash_key(block, d)] = 1;
          if (sb == 0) expect_bad0[d] = 1'b1;
          else expect_log_bad[sb-1][d] = 1'b1;
        end
      end
    end
    if (keep_a_pair) begin
      int k;
      k = $urandom_range(0, DIES / 2 - 1);
      flash_fail.delete(flash_key(0, 2 * k));
      flash_fail.delete(flash_key(0, 2 * k + 1));
      expect_bad0[2*k]   = 1'b0;
      expect_bad0[2*k+1] = 1'b0;
    end
    // garbage in the map region and just around it
    for (
        longint unsigned w = longint'(map_addr) / 4 - 64;
        w < longint'(map_addr) / 4 + MAP_BYTES / 4 + 64;
        w++
    ) begin
      memory[w] = $urandom | 32'h1;
    end
  endtask

  task automatic pulse_format();
    @(negedge clk);
    format_req = 1'b1;
    @(negedge clk);
    format_req = 1'b0;
  endtask

  task automatic wait_outcome(output bit succeeded);
    while (!mounted && !mount_failed) @(negedge clk);
    succeeded = mounted;
  endtask

  task automatic check_map_unmapped();
    for (
        longint unsigned w = longint'(map_addr) / 4 - 64;
        w < longint'(map_addr) / 4 + MAP_BYTES / 4 + 64;
        w++
    ) begin
      bit in_map;
      in_map = (w >= longint'(map_addr) / 4) && (w < longint'(map_addr) / 4 + MAP_BYTES / 4);
      checks++;
      if (in_map && memory[w] !== 32'hFFFF_FFFF)
        fail($sformatf("map word 0x%0x not unmapped", w * 4));
      if (!in_map && memory[w] === 32'hFFFF_FFFF)
        fail($sformatf("word 0x%0x outside the map written", w * 4));
    end
  endtask

  task automatic check_erases_once();
    for (int sb = 0; sb <= LOG_SBS; sb++) begin
      for (int d = 0; d < DIES; d++) begin
        int block;
        block = (sb == 0) ? 0 : Cfg.log_sb_first + sb - 1;
        expect_true(erases.exists(flash_key(block, d)) && erases[flash_key(block, d)] == 1,
                    $sformatf("superblock %0d die %0d not erased exactly once", block, d));
      end
    end
    expect_true(!erase_before_table, "erase issued before the block table was laid out");
  endtask

  task automatic test_format(input string name, input int fail_percent, input bit fast_dram,
                             input bit slow_erases);
    bit succeeded;
    int start_cycle;
    reset_all(3);
    setup(fail_percent, 1'b1);
    if (fast_dram) ready_percent = 100;
    if (slow_erases) begin
      init_delay = 5;
      erase_latency_min = 2000;
      erase_latency_max = 4000;
    end
    pulse_format();
    start_cycle = cycle;
    @(negedge clk);
    expect_true(formatting && rcv_state == STATE_FORMAT && !mounted,
                "FORMATTING after the command");
    wait_outcome(succeeded);
    expect_true(succeeded, $sformatf("%s: format failed with error %0d", name, rcv_error));
    expect_true(rcv_state == STATE_DONE && rcv_error == ERROR_NONE && !mount_failed && !dram_error,
                "RCV_STATUS after format");
    expect_true(resumes == 1, "log resumed once");
    expect_true(dump_log_cycle > resume_cycle && dump_sb_cycle >= 0,
                "REC_DUMP_RESERVED after the resume");
    expect_true(int'(cycle) > ready_cycle && ready_cycle >= dump_sb_cycle,
                "MOUNTED before the first anchor and record were durable");
    check_erases_once();
    check_map_unmapped();
    if (fast_dram) begin
      // one beat per cycle, with only the DRAM latency of the last burst on top
      expect_true(
          last_beat_cycle - first_beat_cycle < MAP_BEATS + 64, $sformatf(
          "map fill took %0d cycles for %0d beats", last_beat_cycle - first_beat_cycle, MAP_BEATS));
    end
    $display("tb_rcv: %s passed in %0d cycles, fill %0d beats in %0d cycles", name,
             cycle - start_cycle, beats_seen, last_beat_cycle - first_beat_cycle + 1);
  endtask

  task automatic expect_failure(input string name, input logic [3:0] error);
    bit succeeded;
    wait_outcome(succeeded);
    expect_true(!succeeded && mount_failed && rcv_state == STATE_FAILED, $sformatf(
                "%s: expected failure, got state %0d", name, rcv_state));
    expect_true(rcv_error == error, $sformatf("%s: error %0d, expected %0d", name, rcv_error, error
                ));
    expect_true(outstanding == 0 && aw_queue.size() == 0 && !dram_req.aw_valid && !dram_req.w_valid,
                $sformatf("%s: DRAM traffic left over at the failure", name));
    expect_true(pending.size() == 0 && statuses_sent == erase_count && !rcv_req_valid, $sformatf(
                "%s: erase statuses left over at the failure", name));
    repeat (50) @(negedge clk);
    expect_true(!mounted && mount_failed && !formatting && !resume_valid, $sformatf(
                "%s: state after the failure", name));
    $display("tb_rcv: %s passed", name);
  endtask

  // Once the log runs, other units can still owe DRAM or flash work when the format stops. It
  // must not end before they are done, and must end soon after.
  task automatic expect_failure_after_owed(input string name, input logic [3:0] error);
    repeat ($urandom_range(100, 3000)) begin
      @(negedge clk);
      expect_true(formatting && !mount_failed && !mounted, $sformatf(
                  "%s: ended while other units still owed work", name));
    end
    nothing_owed = 1'b1;
    repeat (5) @(negedge clk);
    expect_true(mount_failed, $sformatf("%s: no failure 5 cycles after nothing was owed", name));
    expect_failure(name, error);
  endtask

  task automatic test_no_pair();
    reset_all(2);
    setup(0, 1'b0);
    for (int k = 0; k < DIES / 2; k++) begin
      int d;
      d = 2 * k + $urandom_range(0, 1);
      flash_fail[flash_key(0, d)] = 1;
      expect_bad0[d] = 1'b1;
    end
    pulse_format();
    expect_failure("no good anchor pair", ERROR_NO_PAIR);
    expect_true(resumes == 0 && !dram_error, "no resume and no DRAM error without an anchor pair");
  endtask

  task automatic test_dram_error();
    reset_all(2);
    setup(10, 1'b1);
    error_burst = $urandom_range(0, MAP_BEATS / 16 - 1);
    pulse_format();
    expect_failure("DRAM error", ERROR_DRAM);
    expect_true(resumes == 0 && dram_error, "DRAM error reported and no resume");
  endtask

  // A format asked for after a DRAM error fails at once, because the block stays fatal until reset.
  // It must touch nothing.
  task automatic test_format_while_fatal();
    int bursts_before;
    int erases_before;
    reset_all(2);
    setup(0, 1'b1);
    error_burst = $urandom_range(0, 3);
    pulse_format();
    expect_failure("DRAM error early in the fill", ERROR_DRAM);
    expect_true(dram_error && fatal, "block fatal after the DRAM error");
    bursts_before = bursts_seen;
    erases_before = erase_count;
    pulse_format();
    @(negedge clk);
    expect_true(mount_failed && !mounted && rcv_state == STATE_FAILED && rcv_error == ERROR_FATAL,
                $sformatf("format while fatal: state %0d error %0d", rcv_state, rcv_error));
    repeat (200) begin
      @(negedge clk);
      expect_true(
          !dram_req.aw_valid && !dram_req.w_valid && !rcv_req_valid && !resume_valid &&
                  !blk_init_start && !blk_dump_log && !formatting,
          "activity after a format refused in the fatal state");
    end
    expect_true(bursts_seen == bursts_before && erase_count == erases_before && resumes == 0 &&
                    !mounted && mount_failed && rcv_error == ERROR_FATAL,
                "a format refused in the fatal state touched nothing");
    expect_true(failed_edges == 2, $sformatf(
                "%0d rising edges of MOUNT_FAILED for two failed formats", failed_edges));
    // a mount asked for while fatal fails at once as well, with an edge of its own
    @(negedge clk);
    mount_req = 1'b1;
    @(negedge clk);
    mount_req = 1'b0;
    @(negedge clk);
    expect_true(mount_failed && !mounted && rcv_state == STATE_FAILED && rcv_error == ERROR_FATAL,
                $sformatf("mount while fatal: state %0d error %0d", rcv_state, rcv_error));
    // the edge is counted at the next clock edge
    @(negedge clk);
    expect_true(failed_edges == 3, "no rising edge of MOUNT_FAILED for a mount refused while fatal");
    repeat (100) @(negedge clk);
    expect_true(bursts_seen == bursts_before && erase_count == erases_before && resumes == 0 &&
                    !mounted && mount_failed && rcv_error == ERROR_FATAL && failed_edges == 3,
                "a mount refused in the fatal state touched nothing");
    $display("tb_rcv: format and mount while fatal passed");
  endtask

  // a fatal fault of another unit while the fill and the erases run
  task automatic test_fatal_during_erases();
    int erases_before_fault;
    reset_all(2);
    setup(10, 1'b1);
    init_delay = 5;
    ready_percent = 60;
    erase_latency_min = 500;
    erase_latency_max = 2000;
    erases_before_fault = $urandom_range(2, 20);
    pulse_format();
    while (erase_count < erases_before_fault || beats_seen < 16) @(negedge clk);
    outside_fatal = 1'b1;
    expect_failure("fatal fault during the fill and the erases", ERROR_FATAL);
    expect_true(resumes == 0 && !dram_error, "no resume, and no DRAM error of recovery's own");
  endtask

  // Once the log runs, a fatal fault such as a DRAM error of the log writer ends the format when
  // nothing is owed. The writer stops, so the first records never become durable.
  task automatic test_fatal_log_running();
    reset_all(2);
    setup(5, 1'b1);
    durable_delay = 1_000_000;
    pulse_format();
    while (!jrnl_running) @(negedge clk);
    repeat ($urandom_range(0, 60)) @(negedge clk);
    nothing_owed = 1'b0;
    outside_fatal = 1'b1;
    expect_failure_after_owed("fatal fault once the log runs", ERROR_FATAL);
    expect_true(resumes == 1 && !mounted && !dram_error, "state after a fatal fault in the log");
  endtask

  task automatic test_power_fail_fill();
    reset_all(2);
    setup(10, 1'b1);
    ready_percent = 50;
    pulse_format();
    while (beats_seen < 16 * $urandom_range(1, 20)) @(negedge clk);
    pf_latched = 1'b1;
    expect_failure("power-fail during the map fill", ERROR_POWER_FAIL);
    expect_true(beats_seen < MAP_BEATS && resumes == 0 && !dram_error,
                "fill stopped by power-fail");
  endtask

  task automatic test_power_fail_erases();
    reset_all(2);
    setup(10, 1'b1);
    init_delay = 5;
    erase_latency_min = 1000;
    erase_latency_max = 3000;
    pulse_format();
    while (erase_count < 3) @(negedge clk);
    pf_latched = 1'b1;
    expect_failure("power-fail with erases outstanding", ERROR_POWER_FAIL);
    expect_true(resumes == 0, "no resume after power-fail");
  endtask

  task automatic test_power_fail_durable();
    reset_all(2);
    setup(5, 1'b1);
    durable_delay = 100_000;
    pulse_format();
    while (!blk_dump_sb_valid) @(negedge clk);
    repeat ($urandom_range(1, 50)) @(negedge clk);
    nothing_owed = 1'b0;
    pf_latched = 1'b1;
    expect_failure_after_owed("power-fail before the format was durable", ERROR_POWER_FAIL);
  endtask

  task automatic test_power_fail_at_start();
    reset_all(2);
    setup(0, 1'b1);
    @(negedge clk);
    pf_latched = 1'b1;
    pulse_format();
    expect_failure("format with power-fail latched", ERROR_POWER_FAIL);
    expect_true(bursts_seen == 0 && erase_count == 0 && init_start_cycle < 0,
                "nothing started after power-fail");
  endtask

  // a mount with power-fail latched fails at once, changes nothing, and a format still runs after it
  task automatic test_mount_refused();
    reset_all(2);
    setup(0, 1'b1);
    pf_latched = 1'b1;
    @(negedge clk);
    mount_req = 1'b1;
    @(negedge clk);
    mount_req = 1'b0;
    @(negedge clk);
    expect_true(
        mount_failed && !mounted && rcv_state == STATE_FAILED && rcv_error == ERROR_POWER_FAIL,
        "mount with power-fail latched refused through RCV_STATUS");
    // the edge is counted at the next clock edge
    @(negedge clk);
    expect_true(failed_edges == 1, "no rising edge of MOUNT_FAILED for the refused mount");
    repeat (100) @(negedge clk);
    expect_true(
        bursts_seen == 0 && erase_count == 0 && resumes == 0 && init_start_cycle < 0 && !mounted,
        "a refused mount touched nothing");
    // the same with the block fatal
    pf_latched = 1'b0;
    outside_fatal = 1'b1;
    @(negedge clk);
    mount_req = 1'b1;
    @(negedge clk);
    mount_req = 1'b0;
    @(negedge clk);
    expect_true(mount_failed && !mounted && rcv_state == STATE_FAILED && rcv_error == ERROR_FATAL,
                "mount with the block fatal refused through RCV_STATUS");
    // the edge is counted at the next clock edge
    @(negedge clk);
    expect_true(failed_edges == 2, "no rising edge of MOUNT_FAILED for the second refused mount");
    repeat (100) @(negedge clk);
    expect_true(
        bursts_seen == 0 && erase_count == 0 && resumes == 0 && init_start_cycle < 0 && !mounted,
        "a mount refused for a fatal fault touched nothing");
    outside_fatal = 1'b0;
    $display("tb_rcv: mount refusal passed");
    pulse_format();
    begin
      bit succeeded;
      wait_outcome(succeeded);
      expect_true(succeeded && !mount_failed, "format after a refused mount");
    end
    check_map_unmapped();
    $display("tb_rcv: format after mount refusal passed");
  endtask

  // reset in the middle of the fill and the erases, then a command in the first cycle after reset
  task automatic test_reset_mid_format();
    bit succeeded;
    reset_all(2);
    setup(10, 1'b1);
    pulse_format();
    while (beats_seen < MAP_BEATS / 2 || erase_count < 4) @(negedge clk);
    #2;
    reset_all(2);
    setup(10, 1'b1);
    // rst_n rose at a falling edge; the next rising edge is the first one out of reset
    format_req = 1'b1;
    @(posedge clk);
    #1;
    expect_true(!dram_req.aw_valid && !rcv_req_valid && !formatting,
                "nothing started at the first edge after reset");
    @(negedge clk);
    format_req = 1'b1;
    @(negedge clk);
    format_req = 1'b0;
    expect_true(formatting, "format taken in the first cycle after reset");
    wait_outcome(succeeded);
    expect_true(succeeded, "format after a reset in mid-format");
    check_erases_once();
    check_map_unmapped();
    $display("tb_rcv: reset in mid-format passed");
  endtask

  initial begin
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    format_req = 1'b0;
    mount_req = 1'b0;
    pf_latched = 1'b0;
    outside_fatal = 1'b0;
    map_base = '0;
    map_addr = '0;
    error_burst = -1;
    ready_percent = 100;
    dram_latency_min = 1;
    dram_latency_max = 2;
    init_delay = 10;
    anchor_delay = 10;
    durable_delay = 10;
    resumes = 0;

    test_format("format, fast DRAM", 15, 1'b1, 1'b0);
    test_format("format, DRAM backpressure", 25, 1'b0, 1'b0);
    test_format("format, no failures", 0, 1'b0, 1'b0);
    test_format("format, erases slower than the fill", 20, 1'b1, 1'b1);
    test_no_pair();
    test_dram_error();
    test_format_while_fatal();
    test_fatal_during_erases();
    test_fatal_log_running();
    test_power_fail_fill();
    test_power_fail_erases();
    test_power_fail_durable();
    test_power_fail_at_start();
    test_mount_refused();
    test_reset_mid_format();
    $display("PASS tb_rcv: %0d checks in %0d cycles", checks, cycle);
    $finish;
  end

endmodule
