module tb_rcv_mount;

  import ppl_pkg::*;

  localparam ppl_cfg_t Cfg = PPL_CFG_TEST;
  localparam int DIES = Cfg.channels * Cfg.dies_per_channel;
  localparam int PAIRS = DIES / 2;
  localparam int LOG_SBS = Cfg.log_sb_count;
  localparam int LOG_FIRST = Cfg.log_sb_first;
  localparam int SLC = Cfg.slc_pages;
  localparam int SBS = Cfg.superblocks;
  localparam int LPAS = Cfg.lpas;
  localparam int SEG_ENTRIES = Cfg.segment_entries;
  localparam int SEGMENTS = (LPAS + SEG_ENTRIES - 1) / SEG_ENTRIES;
  localparam int WINDOW = Cfg.channels * (Cfg.rewrite_limit + ppl_pkg::LOG_STOPS) + 1;
  localparam int PAGE_BEATS = 2048;
  localparam int SEG_BEATS = SEG_ENTRIES * 4 / 32;
  localparam int RECORDS_SEG = (65472 - SEG_ENTRIES * 4) / 16;
  localparam int RECORDS_FULL = 65472 / 16;
  localparam int MAP_BEATS = (LPAS + 7) / 8;
  localparam int STAGE_UNITS = 512;
  // 24 fetch slots of a page each, then the probe area
  localparam int FETCH_UNITS = 24 * 16;
  localparam int MAX_CYCLES = 6_000_000;
  localparam real RATE_TARGET = 0.5;

  // RCV_STATUS codes
  localparam logic [3:0] STATE_DONE = 4'd7;
  localparam logic [3:0] STATE_FAILED = 4'd8;
  localparam logic [3:0] ERROR_NONE = 4'd0;
  localparam logic [3:0] ERROR_NO_ANCHOR = 4'd1;
  localparam logic [3:0] ERROR_DRAM = 4'd2;
  localparam logic [3:0] ERROR_START_PAGE = 4'd3;
  localparam logic [3:0] ERROR_POWER_FAIL = 4'd4;
  localparam logic [3:0] ERROR_FATAL = 4'd7;

  typedef logic [255:0] beat_t;
  typedef logic [63:0] mask_t;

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
      $display("FAIL tb_rcv_mount: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(input string message);
    $display("FAIL tb_rcv_mount: %s (cycle %0d)", message, cycle);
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
  unit_addr_t map_base;
  unit_addr_t stage_base;
  logic mounted;
  logic formatting;
  logic mounting;
  logic mount_failed;
  logic [3:0] rcv_state;
  logic [3:0] rcv_error;
  logic rcv_summary_counts;
  logic [31:0] rcv_pages;
  logic [31:0] rcv_records;
  logic [31:0] rcv_cycles;
  logic dram_error;
  logic fatal;
  logic outside_fatal;
  logic nothing_owed;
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
  logic stage_en;
  logic stage_write;
  logic stage_bank;
  logic [10:0] stage_addr;
  beat_t stage_wr_data;
  logic stage_rd_en;
  logic stage_rd_bank;
  logic [10:0] stage_rd_addr;
  beat_t stage_rd_data;
  logic rq_valid;
  logic rq_ready;
  map_req_t rq_req;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic replay_written;
  logic blk_init_start;
  logic blk_init_done;
  logic blk_dump_log;
  logic blk_dump_sb_valid;
  logic blk_close_start;
  logic blk_close_done;
  logic sum_wr_valid;
  logic sum_wr_ready;
  logic [SB_W-1:0] sum_wr_sb;
  summary_entry_t sum_wr_entry;
  logic sum_wr_count_only;
  logic bevt_apply_valid;
  logic bevt_apply_ready;
  blk_evt_t bevt_apply;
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
  mask_t resume_anchor_bad;
  logic [LOG_SBS-1:0][MAX_DIES-1:0] resume_log_bad;
  logic [LOG_SBS-1:0][MAX_DIES-1:0] resume_lap_bad;
  logic jrnl_running;
  seq_t durable_seq;
  logic durable_valid;
  seq_t cur_seq;
  logic hold_log;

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
      .stage_base(stage_base),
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
      .stage_rd_data(stage_rd_data),
      .rq_valid(rq_valid),
      .rq_ready(rq_ready),
      .rq_req(rq_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .replay_written(replay_written),
      .blk_init_start(blk_init_start),
      .blk_init_done(blk_init_done),
      .blk_dump_log(blk_dump_log),
      .blk_dump_sb_valid(blk_dump_sb_valid),
      .blk_close_start(blk_close_start),
      .blk_close_done(blk_close_done),
      .sum_wr_valid(sum_wr_valid),
      .sum_wr_ready(sum_wr_ready),
      .sum_wr_sb(sum_wr_sb),
      .sum_wr_entry(sum_wr_entry),
      .sum_wr_count_only(sum_wr_count_only),
      .bevt_apply_valid(bevt_apply_valid),
      .bevt_apply_ready(bevt_apply_ready),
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
      .resume_lap_bad(resume_lap_bad),
      .jrnl_running(jrnl_running),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .cur_seq(cur_seq),
      .hold_log(hold_log),
      .anchor_durable(1'b0)
  );

  // reference crc-32c
  logic [31:0] crc_table[256];

  function automatic void crc_init();
    for (int i = 0; i < 256; i++) begin
      logic [31:0] c;
      c = 32'(i);
      for (int k = 0; k < 8; k++) c = c[0] ? (c >> 1) ^ 32'h82F6_3B78 : c >> 1;
      crc_table[i] = c;
    end
  endfunction

  function automatic logic [31:0] crc_step(logic [31:0] crc, logic [7:0] data);
    return (crc >> 8) ^ crc_table[crc[7:0]^data];
  endfunction

  function automatic logic [31:0] crc_page(input beat_t img[]);
    logic [31:0] crc;
    crc = '1;
    for (int b = 0; b < PAGE_BEATS; b++) begin
      for (int j = 0; j < 32; j++) begin
        if (b == PAGE_BEATS - 1 && j >= 28) break;
        crc = crc_step(crc, img[b][8*j+:8]);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] crc_range(input beat_t img[], input int first, input int count);
    logic [31:0] crc;
    crc = '1;
    for (int i = first; i < first + count; i++) crc = crc_step(crc, img[i/32][8*(i%32)+:8]);
    return ~crc;
  endfunction

  // flash contents
  typedef struct {
    bit programmed;
    bit uncorrectable;
  } nand_state_t;

  nand_state_t nand_state[int];
  beat_t nand_page[int][];
  int nand_writes;

  function automatic int fkey(int sb, int page, int die);
    return sb * 65536 + page * 64 + die;
  endfunction

  // log positions: superblock index, page, die, skipping dies bad in the anchor's masks
  typedef struct {
    int index;
    int page;
    int die;
  } wpos_t;

  mask_t log_mask  [LOG_SBS];
  mask_t known_mask[LOG_SBS];
  localparam int KNOWN_AT = 64 + 8 * LOG_SBS + 4;

  // dies the writer of the history skips although the anchor's walk masks do not name them
  mask_t skip_mask[LOG_SBS];
  bit history_skip;

  function automatic bit wgood(wpos_t p);
    return !log_mask[p.index][p.die] && !(history_skip && skip_mask[p.index][p.die]);
  endfunction

  function automatic wpos_t wnext(wpos_t p);
    do begin
      p.die++;
      if (p.die == DIES) begin
        p.die = 0;
        p.page++;
        if (p.page == SLC) begin
          p.page  = 0;
          p.index = (p.index + 1) % LOG_SBS;
        end
      end
    end while (!wgood(
        p
    ));
    return p;
  endfunction

  function automatic wpos_t wprev(wpos_t p);
    do begin
      p.die--;
      if (p.die < 0) begin
        p.die = DIES - 1;
        p.page--;
        if (p.page < 0) begin
          p.page  = SLC - 1;
          p.index = (p.index + LOG_SBS - 1) % LOG_SBS;
        end
      end
    end while (!wgood(
        p
    ));
    return p;
  endfunction

  function automatic int wkey(wpos_t p);
    return fkey(LOG_FIRST + p.index, p.page, p.die);
  endfunction

  // page builder
  typedef logic [127:0] rec_t;

  typedef struct {
    int ptype;
    int page_no;
    int mount;
    seq_t first_seq;
    int segment;
    logic [31:0] seg_entries[];
    rec_t recs[$];
    summary_entry_t sums[$];
    commit_rec_t commit;
    bit last_of_dump;
  } page_desc_t;

  function automatic void build_page(input page_desc_t d, output beat_t img[]);
    page_trailer_t t;
    int base;
    img = new[PAGE_BEATS];
    foreach (img[i]) img[i] = '0;
    base = 0;
    if (d.segment >= 0) begin
      for (int e = 0; e < SEG_ENTRIES; e++) img[e/8][(e%8)*32+:32] = d.seg_entries[e];
      base = SEG_ENTRIES * 4;
    end
    foreach (d.recs[i]) img[(base+16*i)/32][((base+16*i)%32)*8+:128] = d.recs[i];
    foreach (d.sums[i]) img[i/2][(i%2)*128+:128] = rec_t'(d.sums[i]);
    if (d.ptype == 3) img[0] = beat_t'(d.commit);
    t = '0;
    t.magic = PAGE_MAGIC;
    t.ptype = 8'(d.ptype);
    t.flags = {6'b0, d.last_of_dump, d.segment >= 0};
    t.version = 16'd1;
    t.mount = 32'(d.mount);
    t.page_no = 32'(d.page_no);
    t.first_seq = d.first_seq;
    t.record_count = 16'(d.recs.size());
    t.segment = (d.segment >= 0) ? 32'(d.segment) : '0;
    t.snapshot_seq = d.first_seq;
    img[2046] = t[255:0];
    img[2047] = t[511:256];
    t.crc = crc_page(img);
    img[2047] = t[511:256];
  endfunction

  // beats before the trailer that the check reads: segment and records, summary entries or the
  // commit record, as the trailer sizes them
  function automatic int content_beats(input page_trailer_t t);
    int beats;
    beats = (int'(t.record_count) + 1) / 2 + (t.flags[0] ? SEG_BEATS : 0);
    if (t.ptype == 8'd2) beats = (SBS + 1) / 2;
    if (t.ptype == 8'd3) beats = 1;
    return (beats < 2046) ? beats : 2046;
  endfunction

  function automatic void place(int key, input beat_t img[], input bit corrupt,
                                input bit uncorrectable);
    nand_state[key] = '{programmed: 1'b1, uncorrectable: uncorrectable};
    nand_page[key]  = img;
    if (corrupt) begin
      // a torn program: the body is damaged, in the content and anywhere else, and the trailer
      // unit still reads
      int content;
      content = content_beats({img[2047], img[2046]});
      if (content > 0) nand_page[key][$urandom_range(0, content-1)] ^= {8{$urandom}} | 256'(1);
      else nand_page[key][2047][63:0] ^= {$urandom, $urandom} | 64'(1);
      for (int k = 0; k < 3; k++) nand_page[key][$urandom_range(0, 2040)] ^= {8{$urandom}};
    end
  endfunction

  // one byte of a page changed: 0 in a record, 1 in a trailer field that the probe does not
  // read, 2 in the segment, 3 in the zeros between the content and the trailer
  function automatic void damage(inout beat_t img[], input int kind);
    page_trailer_t t;
    int base;
    int records;
    int at;
    t = {img[2047], img[2046]};
    records = int'(t.record_count);
    base = t.flags[0] ? SEG_ENTRIES * 4 : 0;
    case (kind)
      0: at = base + 16 * $urandom_range(0, records - 1) + $urandom_range(0, 13);
      1: begin
        int field;
        field = $urandom_range(0, 29);
        at = 65472 + ((field < 2) ? 26 + field : 30 + field);
      end
      2: at = $urandom_range(0, SEG_ENTRIES * 4 - 1);
      default: at = $urandom_range(32 * content_beats(t), 65471);
    endcase
    img[at/32][(at%32)*8+:8] ^= 8'($urandom_range(1, 255));
  endfunction

  // anchors: body, then one mask per log superblock and the crc of the masks
  typedef struct {
    seq_t anchor_no;
    int mount;
    int start_page_no;
    seq_t start_seq;
    wpos_t start;
  } anchor_desc_t;

  function automatic void build_anchor(input anchor_desc_t a, output beat_t img[]);
    anchor_t body;
    img = new[PAGE_BEATS];
    foreach (img[i]) img[i] = '0;
    body = '0;
    body.magic = PAGE_MAGIC;
    body.ptype = 8'd4;
    body.version = 16'd1;
    body.anchor_no = a.anchor_no;
    body.mount = 32'(a.mount);
    body.start_page_no = 32'(a.start_page_no);
    body.start_seq = a.start_seq;
    body.start_sb = 16'(LOG_FIRST + a.start.index);
    body.start_page = 16'(a.start.page);
    body.start_die = 16'(a.start.die);
    body.log_sb_first = 16'(LOG_FIRST);
    body.log_sb_count = 16'(LOG_SBS);
    img[0] = body[255:0];
    img[1] = body[511:256];
    body.crc = crc_range(img, 0, 60);
    img[1] = body[511:256];
    for (int s = 0; s < LOG_SBS; s++) img[(64+8*s)/32][((64+8*s)%32)*8+:64] = log_mask[s];
    begin
      logic [31:0] mcrc;
      int at;
      mcrc = crc_range(img, 64, 8 * LOG_SBS);
      at = 64 + 8 * LOG_SBS;
      img[at/32][(at%32)*8+:32] = mcrc;
    end
    // the dies the writer knew bad, and their crc
    for (int s = 0; s < LOG_SBS; s++) begin
      int at;
      at = KNOWN_AT + 8 * s;
      img[at/32][(at%32)*8+:64] = known_mask[s];
    end
    begin
      logic [31:0] kcrc;
      int at;
      kcrc = crc_range(img, KNOWN_AT, 8 * LOG_SBS);
      at = KNOWN_AT + 8 * LOG_SBS;
      img[at/32][(at%32)*8+:32] = kcrc;
    end
  endfunction

  // log writer model
  logic [31:0] wmap[LPAS];
  logic [31:0] wmap_saved[LPAS];
  seq_t next_seq;
  int page_no_next;
  int write_mount;
  int events_percent;
  int seg_round;
  int anchor_mount;
  int recent_window;
  int recent_lpas[$];
  bit recent_set[int];
  wpos_t wpos;
  wpos_t start_pos;
  int start_page_no;
  seq_t start_seq_value;

  typedef struct {
    page_desc_t desc;
    int copies_left;
    int gap;
    bit uncorrectable;
  } deferred_t;

  deferred_t deferred[$];

  function automatic logic [31:0] random_ppa();
    ppa_t p;
    p.sb   = SB_W'($urandom_range(LOG_FIRST + LOG_SBS, SBS - 1));
    p.page = PAGE_W'($urandom_range(0, Cfg.tlc_pages - 1));
    p.die  = DIE_W'($urandom_range(0, DIES - 1));
    p.unit = UNIT_W'($urandom_range(0, 15));
    return {1'b0, p};
  endfunction

  function automatic rec_t make_delta(int lpa, logic [31:0] value, seq_t seq);
    rec_delta_t r;
    r = '0;
    r.rtype = 8'(REC_MAP_DELTA);
    r.reason = 8'($urandom_range(0, 3));
    r.lpa = 32'(lpa);
    r.old_entry = wmap[lpa];
    r.new_entry = value;
    r.seq_low = seq[15:0];
    return rec_t'(r);
  endfunction

  function automatic rec_t make_event(seq_t seq);
    rec_block_t r;
    r = '0;
    r.rtype = 8'($urandom_range(REC_SB_OPEN, REC_SB_RETIRED));
    r.sb = 16'($urandom_range(0, SBS - 1));
    if (r.rtype == 8'(REC_DIE_BAD)) r.die = 8'($urandom_range(0, DIES - 1));
    if (r.rtype == 8'(REC_SB_OPEN)) begin
      r.stream = 8'($urandom_range(0, 7));
      r.mode   = 8'($urandom_range(0, 1));
    end
    if (r.rtype == 8'(REC_SB_ERASED)) r.count = $urandom_range(1, 3000);
    r.seq_low = seq[15:0];
    return rec_t'(r);
  endfunction

  function automatic void log_page_desc(output page_desc_t d, input int records, input bit segment);
    d.commit = '0;
    d.ptype = 1;
    d.page_no = page_no_next;
    d.mount = write_mount;
    d.first_seq = next_seq;
    d.segment = -1;
    d.last_of_dump = 1'b0;
    if (segment) begin
      d.segment = seg_round;
      seg_round = (seg_round + 1) % SEGMENTS;
      d.seg_entries = new[SEG_ENTRIES];
      for (int e = 0; e < SEG_ENTRIES; e++) begin
        int lpa;
        lpa = d.segment * SEG_ENTRIES + e;
        d.seg_entries[e] = (lpa < LPAS) ? wmap[lpa] : 32'hFFFF_FFFF;
      end
    end
    for (int i = 0; i < records; i++) begin
      if ($urandom_range(0, 99) < events_percent) begin
        d.recs.push_back(make_event(next_seq));
      end else begin
        int lpa;
        logic [31:0] value;
        // a production volume has so many LPAs that a random delta almost never repeats one of
        // the last few, which a knob of the generator stands in for
        do lpa = $urandom_range(0, LPAS - 1); while (recent_window != 0 && recent_set.exists(lpa));
        if (recent_window != 0) begin
          recent_lpas.push_back(lpa);
          recent_set[lpa] = 1;
          if (recent_lpas.size() > recent_window) recent_set.delete(recent_lpas.pop_front());
        end
        value = ($urandom_range(0, 9) == 0) ? 32'hFFFF_FFFF : random_ppa();
        d.recs.push_back(make_delta(lpa, value, next_seq));
        wmap[lpa] = value;
      end
      next_seq++;
    end
    page_no_next++;
  endfunction

  function automatic void summary_desc(output page_desc_t d);
    d.commit = '0;
    d.ptype = 2;
    d.page_no = page_no_next;
    d.mount = write_mount;
    d.first_seq = next_seq;
    d.segment = -1;
    d.last_of_dump = 1'b0;
    for (int s = 0; s < SBS; s++) begin
      summary_entry_t e;
      e = '0;
      e.valid_count = VCOUNT_W'($urandom_range(0, 5000));
      e.erase_count = ECOUNT_W'($urandom_range(0, 3000));
      e.stream = STREAM_W'($urandom_range(0, 7));
      e.slc = 1'($urandom_range(0, 1));
      e.state = 3'($urandom_range(0, 7));
      e.bad_dies = ($urandom_range(0, 3) == 0) ? mask_t'(1) << $urandom_range(0, DIES - 1) : '0;
      d.sums.push_back(e);
    end
    page_no_next++;
  endfunction

  function automatic void commit_desc(output page_desc_t d, input bit written,
                                      input int names_page);
    d.commit = '0;
    d.ptype = 3;
    d.page_no = page_no_next;
    d.mount = write_mount;
    d.first_seq = next_seq;
    d.segment = -1;
    d.last_of_dump = 1'b1;
    d.commit.dump_no = 32'(write_mount);
    d.commit.last_seq = next_seq - 1;
    d.commit.summary_written = 8'(written);
    d.commit.reason = 8'd1;
    d.commit.dump_sb = 16'(SBS - 1);
    d.commit.summary_page_no = written ? 32'(names_page) : '0;
    page_no_next++;
  endfunction

  // writes one page at the next position, with failed copies first when asked
  function automatic void emit(input page_desc_t d, input int failures, input bit uncorrectable);
    beat_t img[];
    build_page(d, img);
    if (failures > 0) begin
      place(wkey(wpos), img, !uncorrectable, uncorrectable);
      deferred.push_back('{desc: d, copies_left: failures - 1, gap: $urandom_range(0, 5),
                         uncorrectable: uncorrectable});
    end else begin
      place(wkey(wpos), img, 1'b0, 1'b0);
    end
    wpos = wnext(wpos);
    // rewrites of failed pages land behind the pages written since
    for (int i = 0; i < deferred.size(); i++) begin
      if (deferred[i].gap == 0) begin
        beat_t again[];
        build_page(deferred[i].desc, again);
        place(wkey(wpos), again, deferred[i].copies_left > 0 && !deferred[i].uncorrectable,
              deferred[i].copies_left > 0 && deferred[i].uncorrectable);
        wpos = wnext(wpos);
        if (deferred[i].copies_left > 0) begin
          deferred[i].copies_left--;
          deferred[i].gap = $urandom_range(0, 5);
        end else begin
          deferred.delete(i);
          i--;
        end
      end else begin
        deferred[i].gap--;
      end
    end
  endfunction

  // the rewrites still owed land at the next positions
  function automatic void flush_deferred();
    while (deferred.size() != 0) begin
      for (int i = 0; i < deferred.size(); i++) begin
        beat_t again[];
        build_page(deferred[i].desc, again);
        place(wkey(wpos), again, deferred[i].copies_left > 0 && !deferred[i].uncorrectable,
              deferred[i].copies_left > 0 && deferred[i].uncorrectable);
        wpos = wnext(wpos);
        if (deferred[i].copies_left > 0) begin
          deferred[i].copies_left--;
        end else begin
          deferred.delete(i);
          i--;
        end
      end
    end
  endfunction

  // anchors in superblock 0
  anchor_desc_t anchor_expect;
  int anchor_pair_expect;
  int anchor_page_expect;

  function automatic void put_anchor(int die, int page, anchor_desc_t a, int damage);
    beat_t img[];
    build_anchor(a, img);
    if (damage == 1) img[0][40+:8] ^= 8'h5A;
    if (damage == 2) img[(KNOWN_AT+3)/32][((KNOWN_AT+3)%32)*8+:8] ^= 8'h24;
    nand_state[fkey(0, page, die)] = '{programmed: 1'b1, uncorrectable: 1'b0};
    nand_page[fkey(0, page, die)]  = img;
  endfunction

  // anchor_mode: 0 newest valid on both mirrors, 1 newest page torn on both mirrors,
  // 2 newest pair's page 0 damaged so the previous pair holds the newest anchor, 3 one mirror lost,
  // 4 newest page's known-bad masks damaged on both mirrors
  function automatic void write_anchors(int anchor_mode);
    anchor_desc_t a;
    int pair;
    int older;
    int top;
    int newest_damage;
    newest_damage = (anchor_mode == 1) ? 1 : (anchor_mode == 4) ? 2 : 0;
    a.mount = anchor_mount;
    a.start_page_no = start_page_no;
    a.start_seq = start_seq_value;
    a.start = start_pos;
    pair = $urandom_range(1, PAIRS - 1);
    older = pair - 1;
    // an older pair, full of older anchors
    for (int p = 0; p < SLC; p++) begin
      a.anchor_no = 64'(10 + p);
      put_anchor(2 * older, p, a, 0);
      put_anchor(2 * older + 1, p, a, 0);
    end
    top = $urandom_range(1, SLC - 1);
    for (int p = 0; p <= top; p++) begin
      a.anchor_no = 64'(10 + SLC + p);
      put_anchor(2 * pair, p, a, (p == top) ? newest_damage : 0);
      if (!(anchor_mode == 3 && p == top))
        put_anchor(2 * pair + 1, p, a, (p == top) ? newest_damage : 0);
    end
    anchor_expect = a;
    anchor_pair_expect = pair;
    anchor_page_expect = top + 1;
    anchor_expect.anchor_no = 64'(10 + SLC + top - (newest_damage != 0));
    if (anchor_mode == 2) begin
      // the newer pair's first anchor is damaged, so its pair is never chosen
      beat_t img[];
      for (int p = 0; p <= top; p++) begin
        nand_state.delete(fkey(0, p, 2 * pair));
        nand_state.delete(fkey(0, p, 2 * pair + 1));
      end
      a.anchor_no = 64'(10 + SLC + 5);
      build_anchor(a, img);
      img[0][8+:8] ^= 8'h11;
      nand_state[fkey(0, 0, 2*pair)] = '{programmed: 1'b1, uncorrectable: 1'b0};
      nand_page[fkey(0, 0, 2*pair)] = img;
      anchor_pair_expect = older;
      anchor_page_expect = SLC;
      anchor_expect.anchor_no = 64'(10 + SLC - 1);
    end
  endfunction

  // reference replay
  typedef struct {
    int   key;
    int   ptype;
    int   page_no;
    int   mount;
    seq_t first_seq;
    int   record_count;
    int   segment;
  } trailer_t;

  wpos_t rwalk[$];
  int ref_accepted[$];
  int ref_end_page;
  int ref_last_chosen;
  int ref_wrap_at;
  bit ref_entered[LOG_SBS];
  wpos_t ref_cont;
  seq_t ref_next_seq;
  int ref_mount;
  logic [31:0] ref_map[LPAS];
  int ref_records;
  bit ref_summary_counts;
  mask_t ref_sb0_bad;
  mask_t ref_log_bad[LOG_SBS];
  summary_entry_t ref_last_summary[$];
  int ref_counts[SBS];

  typedef struct {
    bit is_event;
    int sb;
    summary_entry_t entry;
    blk_evt_t evt;
  } blk_op_t;

  blk_op_t ref_ops[$];

  function automatic bit trailer_of(int key, output trailer_t t);
    page_trailer_t raw;
    t = '{default: 0};
    t.key = key;
    if (!nand_state.exists(key) || nand_state[key].uncorrectable) return 0;
    raw = {nand_page[key][2047], nand_page[key][2046]};
    if (raw.magic != PAGE_MAGIC || raw.version != 16'd1 || raw.ptype < 8'd1 || raw.ptype > 8'd3)
      return 0;
    t.ptype = int'(raw.ptype);
    t.page_no = int'(raw.page_no);
    t.mount = int'(raw.mount);
    t.first_seq = raw.first_seq;
    t.record_count = int'(raw.record_count);
    t.segment = raw.flags[0] ? int'(raw.segment) : -1;
    return 1;
  endfunction

  function automatic bit page_sound(int key, trailer_t t);
    page_trailer_t raw;
    int base;
    int limit;
    beat_t read[];
    raw = {nand_page[key][2047], nand_page[key][2046]};
    // the beats between the content and the trailer are not read, and count as the zeros that
    // the writer leaves there
    read = nand_page[key];
    for (int b = content_beats(raw); b < 2046; b++) read[b] = '0;
    if (crc_page(read) != raw.crc) return 0;
    base  = (t.segment >= 0) ? SEG_ENTRIES * 4 : 0;
    limit = (t.segment >= 0) ? RECORDS_SEG : RECORDS_FULL;
    if (t.record_count > limit) return 0;
    if (t.ptype == 1) begin
      for (int i = 0; i < t.record_count; i++) begin
        rec_t r;
        r = nand_page[key][(base+16*i)/32][((base+16*i)%32)*8+:128];
        if (r[127:112] != 16'(t.first_seq + 64'(i))) return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit programmed(int key);
    return nand_state.exists(key);
  endfunction

  function automatic void reference_replay();
    int expected;
    int prev;
    int prev_mount;
    bit first;
    bit rejected[int];
    int wrap_at;
    bit left_start;
    bit entered[LOG_SBS];
    wpos_t p;
    // walk from a window before the start
    rwalk.delete();
    p = start_pos;
    for (int i = 0; i < WINDOW; i++) p = wprev(p);
    for (int i = 0; i < 2000; i++) begin
      rwalk.push_back(p);
      p = wnext(p);
    end
    // after a full turn of the log, the superblock of the start holds no page of this log
    wrap_at = rwalk.size();
    left_start = 0;
    for (int s = WINDOW; s < rwalk.size(); s++) begin
      if (rwalk[s].index != start_pos.index) left_start = 1;
      else if (left_start) begin
        wrap_at = s;
        break;
      end
    end
    ref_accepted.delete();
    expected = start_page_no;
    prev = WINDOW;
    prev_mount = 0;
    first = 1;
    forever begin
      int best;
      trailer_t bt;
      best = -1;
      for (int s = (prev > WINDOW ? prev - WINDOW : 0); s <= prev + WINDOW + 1; s++) begin
        trailer_t t;
        if (s < wrap_at && trailer_of(
                wkey(rwalk[s]), t
            ) && t.page_no == expected && !rejected.exists(
                s
            )) begin
          if (best < 0 || t.mount >= bt.mount) begin
            best = s;
            bt   = t;
          end
        end
      end
      if (best < 0) break;
      if (!first && bt.mount < prev_mount) break;
      if (!page_sound(wkey(rwalk[best]), bt)) begin
        rejected[best] = 1;
        continue;
      end
      ref_accepted.push_back(best);
      expected++;
      prev = best;
      prev_mount = bt.mount;
      first = 0;
    end
    ref_end_page = expected;
    // superblocks the writer entered: those holding a page numbered from the replay start on
    for (int i = 0; i < LOG_SBS; i++) entered[i] = 0;
    for (int s = 0; s <= prev + WINDOW + 1 && s < wrap_at; s++) begin
      trailer_t t;
      if (trailer_of(wkey(rwalk[s]), t) && t.page_no >= start_page_no) entered[rwalk[s].index] = 1;
    end
    ref_last_chosen = prev;
    ref_wrap_at = wrap_at;
    ref_entered = entered;
    // mount numbers: the anchor, and every trailer up to the end of the final window
    ref_mount = anchor_expect.mount;
    for (int s = 0; s <= prev + WINDOW + 2; s++) begin
      trailer_t t;
      if (s < wrap_at && trailer_of(wkey(rwalk[s]), t) && t.mount > ref_mount) ref_mount = t.mount;
    end
    ref_mount++;
  endfunction

  // reference apply of the accepted pages
  function automatic void reference_apply();
    bit summary_seen;
    int summary_page;
    int summary_mount;
    bit last_commit;
    commit_rec_t commit;
    int commit_mount;
    int last_top;
    foreach (ref_map[l]) ref_map[l] = 32'hFFFF_FFFF;
    ref_ops.delete();
    ref_records = 0;
    ref_sb0_bad = '0;
    for (int s = 0; s < LOG_SBS; s++) ref_log_bad[s] = '0;
    summary_seen = 0;
    last_commit  = 0;
    foreach (ref_accepted[i]) begin
      int key;
      trailer_t t;
      key = wkey(rwalk[ref_accepted[i]]);
      void'(trailer_of(key, t));
      ref_next_seq = t.first_seq + 64'(t.record_count);
      last_commit  = t.ptype == 3;
      if (t.ptype == 1) begin
        int base;
        base = 0;
        if (t.segment >= 0) begin
          for (int e = 0; e < SEG_ENTRIES; e++) begin
            int lpa;
            lpa = t.segment * SEG_ENTRIES + e;
            if (lpa < LPAS) ref_map[lpa] = nand_page[key][e/8][(e%8)*32+:32];
          end
          base = SEG_ENTRIES * 4;
        end
        for (int r = 0; r < t.record_count; r++) begin
          rec_t raw;
          rec_delta_t d;
          rec_block_t b;
          raw = nand_page[key][(base+16*r)/32][((base+16*r)%32)*8+:128];
          d   = rec_delta_t'(raw);
          b   = rec_block_t'(raw);
          if (d.rtype == 8'(REC_MAP_DELTA)) begin
            ref_map[d.lpa] = d.new_entry;
            ref_records++;
          end else if (b.rtype >= 8'(REC_SB_OPEN) && b.rtype <= 8'(REC_SB_RETIRED)) begin
            blk_op_t op;
            op = '{default: 0};
            op.is_event = 1;
            op.evt.rtype = b.rtype;
            op.evt.sb = SB_W'(b.sb);
            op.evt.die = DIE_W'(b.die);
            op.evt.stream = STREAM_W'(b.stream);
            op.evt.slc = b.mode[0];
            op.evt.count = ECOUNT_W'(b.count);
            ref_ops.push_back(op);
            ref_records++;
            if (b.rtype == 8'(REC_DIE_BAD) && b.sb == 0) ref_sb0_bad[b.die] = 1'b1;
            if (b.rtype == 8'(REC_DIE_BAD) && b.sb >= LOG_FIRST && b.sb < LOG_FIRST + LOG_SBS)
              ref_log_bad[b.sb-LOG_FIRST][b.die] = 1'b1;
          end
        end
      end else if (t.ptype == 2) begin
        ref_last_summary.delete();
        for (int s = 0; s < SBS; s++) begin
          blk_op_t op;
          summary_entry_t e;
          e = summary_entry_t'(nand_page[key][s/2][(s%2)*128+:128]);
          op = '{default: 0};
          op.is_event = 0;
          op.sb = s;
          op.entry = e;
          ref_ops.push_back(op);
          ref_last_summary.push_back(e);
          if (s == 0) ref_sb0_bad = e.bad_dies;
          if (s >= LOG_FIRST && s < LOG_FIRST + LOG_SBS) ref_log_bad[s-LOG_FIRST] = e.bad_dies;
        end
        summary_seen  = 1;
        summary_page  = t.page_no;
        summary_mount = t.mount;
      end else begin
        commit = commit_rec_t'(nand_page[key][0]);
        commit_mount = t.mount;
      end
    end
    ref_summary_counts = last_commit && commit.summary_written != 0 && summary_seen &&
        int'(commit.summary_page_no) == summary_page && commit_mount == summary_mount;
    for (int s = 0; s < SBS; s++) ref_counts[s] = 0;
    if (ref_summary_counts) begin
      for (int s = 0; s < SBS; s++) ref_counts[s] = int'(ref_last_summary[s].valid_count);
    end else begin
      for (int l = 0; l < LPAS; l++) begin
        if (!ref_map[l][31] && int'(ref_map[l][30:21]) < SBS) ref_counts[ref_map[l][30:21]]++;
      end
    end
    // the log continues after the last programmed position of the final window on a die that no
    // mask or record names bad, and skips those dies
    for (int s = 0; s < LOG_SBS; s++) ref_log_bad[s] |= log_mask[s] | known_mask[s];
    last_top = ref_last_chosen;
    for (int s = ref_last_chosen + WINDOW + 1; s >= ref_last_chosen - WINDOW && s >= 0; s--) begin
      if (s < ref_wrap_at && ref_entered[rwalk[s].index] && programmed(
              wkey(rwalk[s])
          ) && !ref_log_bad[rwalk[s].index][rwalk[s].die]) begin
        last_top = s;
        break;
      end
    end
    ref_cont = rwalk[last_top+1];
    while (ref_log_bad[ref_cont.index][ref_cont.die]) begin
      ref_cont.die++;
      if (ref_cont.die == DIES) begin
        ref_cont.die = 0;
        ref_cont.page++;
        if (ref_cont.page == SLC) begin
          ref_cont.page  = 0;
          ref_cont.index = (ref_cont.index + 1) % LOG_SBS;
        end
      end
    end
  endfunction

  // DRAM model
  int dram_latency_min;
  int dram_latency_max;
  int ready_percent;
  int read_error_burst;
  bit read_error_trailer;
  int read_bursts;
  int write_error_burst;
  int write_error_delay;
  int write_bursts;
  int error_response_cycle;
  beat_t mem[longint];
  longint map_addr;

  function automatic beat_t mem_read(longint beat);
    return mem.exists(beat) ? mem[beat] : {8{32'hDEAD_BEEF}};
  endfunction

  function automatic int latency();
    return $urandom_range(dram_latency_min, dram_latency_max);
  endfunction

  typedef struct {
    longint addr;
    int beats;
    int sent;
    int due;
    bit error;
  } rd_burst_t;

  rd_burst_t rd_q[$];
  logic r_valid_q;
  beat_t r_data_q;
  logic r_last_q;
  logic [1:0] r_resp_q;
  logic ar_ready_q;

  typedef struct {
    longint addr;
    int beats;
    beat_t data[$];
    int due;
    bit error;
  } wr_burst_t;

  wr_burst_t aw_q[$];
  wr_burst_t b_wait[$];
  logic aw_ready_q;
  logic w_ready_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  int w_turn;

  // map writes of the replay model, sharing the write data channel with the copies
  typedef struct {
    int lpa;
    logic [31:0] value;
    bit granted;
    int due;
    bit landed;
  } map_op_t;

  // as in the map, a replay retires when its write is taken and answers later, in order
  map_op_t map_ops[$];
  map_op_t unanswered[$];
  logic written_q;
  map_req_t rq_q[$];
  logic rq_ready_q;
  int map_ready_percent;
  logic rsp_valid_q;
  map_rsp_t rsp_q;
  int map_issued;
  int map_retired;
  int first_rq_cycle;
  int last_retire_cycle;
  int rq_count;
  int map_inflight_peak;
  int cycles_full;
  int cycles_hazard;
  int cycles_starved;

  always_comb begin
    dram_rsp = '0;
    dram_rsp.ar_ready = ar_ready_q;
    dram_rsp.r_valid = r_valid_q;
    dram_rsp.r.data = r_data_q;
    dram_rsp.r.last = r_last_q;
    dram_rsp.r.resp = r_resp_q;
    dram_rsp.aw_ready = aw_ready_q;
    dram_rsp.w_ready = w_ready_q;
    dram_rsp.b_valid = b_valid_q;
    dram_rsp.b.resp = b_resp_q;
  end

  function automatic bit lpa_in_copies(int lpa);
    foreach (aw_q[i]) begin
      if (lpa >= (aw_q[i].addr - map_addr) / 4 && lpa < (aw_q[i].addr - map_addr) / 4 + 8 * aw_q[i].beats)
        return 1;
    end
    foreach (b_wait[i]) begin
      if (lpa >= (b_wait[i].addr - map_addr) / 4 &&
          lpa < (b_wait[i].addr - map_addr) / 4 + 8 * b_wait[i].beats)
        return 1;
    end
    return 0;
  endfunction

  function automatic int unanswered_in(longint addr, int beats);
    foreach (unanswered[i]) begin
      longint entry_addr;
      entry_addr = map_addr + 4 * unanswered[i].lpa;
      if (entry_addr >= addr && entry_addr < addr + 32 * beats) return unanswered[i].lpa;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q.delete();
      aw_q.delete();
      b_wait.delete();
      map_ops.delete();
      unanswered.delete();
      written_q <= 1'b0;
      rq_q.delete();
      r_valid_q <= 1'b0;
      r_last_q <= 1'b0;
      r_resp_q <= '0;
      r_data_q <= '0;
      ar_ready_q <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q <= '0;
      rq_ready_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      // reads
      if (dram_req.ar_valid && ar_ready_q) begin
        rd_burst_t rb;
        expect_true(dram_req.ar.id == '0 && dram_req.ar.size == 3'd5 && dram_req.ar.burst == 2'b01,
                    "read burst type");
        expect_true(
            int'(dram_req.ar.addr[11:0]) + (int'(dram_req.ar.len) + 1) * 32 <= 4096 &&
                        dram_req.ar.addr[4:0] == '0,
            "read burst crosses 4 KiB");
        rb.addr  = longint'(dram_req.ar.addr);
        rb.beats = int'(dram_req.ar.len) + 1;
        if (unanswered_in(rb.addr, rb.beats) >= 0)
          fail($sformatf(
               "map read of LPA %0d before the response of its replay write",
               unanswered_in(
                   rb.addr, rb.beats
               )
               ));
        rb.sent  = 0;
        rb.due   = cycle + latency();
        rb.error = read_bursts == read_error_burst;
        // a probe's trailer is the only single-beat read of a replay
        if (read_error_trailer && dram_req.ar.len == '0) begin
          rb.error = 1'b1;
          read_error_trailer = 1'b0;
        end
        read_bursts++;
        rd_q.push_back(rb);
      end
      if (r_valid_q && dram_req.r_ready) r_valid_q <= 1'b0;
      if ((!r_valid_q || dram_req.r_ready) && rd_q.size() != 0 && int'(cycle) >= rd_q[0].due) begin
        r_valid_q <= 1'b1;
        r_data_q  <= mem_read((rd_q[0].addr >> 5) + rd_q[0].sent);
        r_last_q  <= rd_q[0].sent == rd_q[0].beats - 1;
        r_resp_q  <= rd_q[0].error ? 2'b10 : 2'b00;
        rd_q[0].sent++;
        if (rd_q[0].sent == rd_q[0].beats) void'(rd_q.pop_front());
      end
      ar_ready_q <= $urandom_range(0, 99) < ready_percent;

      // segment copies
      if (dram_req.aw_valid && aw_ready_q) begin
        wr_burst_t wb;
        longint first_lpa;
        expect_true(dram_req.aw.id == '0 && dram_req.aw.size == 3'd5 && dram_req.aw.burst == 2'b01,
                    "write burst type");
        expect_true(int'(dram_req.aw.addr[11:0]) + (int'(dram_req.aw.len) + 1) * 32 <= 4096,
                    "write burst crosses 4 KiB");
        wb.addr  = longint'(dram_req.aw.addr);
        wb.beats = int'(dram_req.aw.len) + 1;
        wb.due   = 0;
        wb.error = write_bursts == write_error_burst;
        write_bursts++;
        expect_true(wb.addr >= map_addr && wb.addr + 32 * wb.beats <= map_addr + 32 * MAP_BEATS,
                    "write outside the map region");
        first_lpa = (wb.addr - map_addr) / 4;
        foreach (map_ops[i]) begin
          if (!map_ops[i].landed && map_ops[i].lpa >= first_lpa && map_ops[i].lpa < first_lpa + 8 * wb.beats)
            fail($sformatf(
                 "segment copy over LPA %0d while its replay write is in flight", map_ops[i].lpa));
        end
        if (unanswered_in(wb.addr, wb.beats) >= 0)
          fail($sformatf(
               "segment copy over LPA %0d before the response of its replay write",
               unanswered_in(
                   wb.addr, wb.beats
               )
               ));
        aw_q.push_back(wb);
      end
      if (dram_req.w_valid && w_ready_q) begin
        if (aw_q.size() == 0) fail("write data before its address");
        expect_true(dram_req.w.strb == '1, "copy strobes");
        aw_q[0].data.push_back(dram_req.w.data);
        expect_true(dram_req.w.last == (aw_q[0].data.size() == aw_q[0].beats), "wlast misplaced");
        if (dram_req.w.last) begin
          wr_burst_t done_burst;
          done_burst = aw_q.pop_front();
          done_burst.due = cycle + (done_burst.error ? write_error_delay : latency());
          b_wait.push_back(done_burst);
        end
      end
      if (b_valid_q && dram_req.b_ready) b_valid_q <= 1'b0;
      if ((!b_valid_q || dram_req.b_ready) && b_wait.size() != 0 && int'(cycle) >= b_wait[0].due) begin
        // the data is visible from the response on, and a failed write leaves memory as it was
        if (!b_wait[0].error)
          for (int i = 0; i < b_wait[0].beats; i++) mem[(b_wait[0].addr>>5)+i] = b_wait[0].data[i];
        b_resp_q <= b_wait[0].error ? 2'b10 : 2'b00;
        void'(b_wait.pop_front());
        b_valid_q <= 1'b1;
      end
      aw_ready_q <= $urandom_range(0, 99) < ready_percent;

      // replay writes: in order into the map pipeline, no two on one LPA, at most 64 in flight
      if (rq_valid && rq_ready_q) begin
        expect_true(rq_req.op == MOP_REPLAY && rq_req.src == MSRC_REPLAY, "replay request kind");
        expect_true(int'(rq_req.lpa) < LPAS && !entry_is_tag(rq_req.ppa), "replay request fields");
        if (lpa_in_copies(int'(rq_req.lpa)))
          fail($sformatf(
               "replay write of LPA %0d before the copy of its segment responded", rq_req.lpa));
        if (rq_count == 0) first_rq_cycle = cycle;
        rq_count++;
        rq_q.push_back(rq_req);
      end
      if (rq_count != 0 && map_retired != rq_count) begin
        if (map_ops.size() == 64) cycles_full++;
        else if (rq_q.size() == 0) cycles_starved++;
      end
      if (rq_q.size() != 0 && map_ops.size() < 64) begin
        bit busy;
        busy = 0;
        foreach (map_ops[i]) if (map_ops[i].lpa == int'(rq_q[0].lpa)) busy = 1;
        if (busy) cycles_hazard++;
        if (!busy) begin
          map_op_t op;
          op.lpa = int'(rq_q[0].lpa);
          op.value = rq_q[0].ppa;
          op.granted = 0;
          op.landed = 0;
          op.due = 0;
          map_ops.push_back(op);
          void'(rq_q.pop_front());
          map_issued++;
          if (map_ops.size() > map_inflight_peak) map_inflight_peak = map_ops.size();
        end
      end
      rq_ready_q <= (rq_q.size() < 3) && ($urandom_range(0, 99) < map_ready_percent);
      // write data slot of the next cycle: the copies and the map take turns
      begin
        int waiting;
        waiting = -1;
        foreach (map_ops[i]) begin
          if (!map_ops[i].granted && waiting < 0) waiting = i;
        end
        if (!w_ready_q && waiting >= 0 && (aw_q.size() == 0 || w_turn == 1)) begin
          map_ops[waiting].granted = 1;
          map_ops[waiting].due = cycle + latency();
          w_ready_q <= 1'b0;
          w_turn = 0;
        end else begin
          w_ready_q <= (aw_q.size() != 0) && ($urandom_range(0, 99) < ready_percent);
          w_turn = 1;
        end
      end
      // the write lands and answers at its due cycle, in issue order
      written_q <= 1'b0;
      if (unanswered.size() != 0 && int'(cycle) >= unanswered[0].due) begin
        longint addr;
        addr = map_addr + 4 * unanswered[0].lpa;
        if (!mem.exists(addr >> 5)) mem[addr>>5] = {8{32'hDEAD_BEEF}};
        mem[addr>>5][(addr%32)*8+:32] = unanswered[0].value;
        void'(unanswered.pop_front());
        written_q <= 1'b1;
        last_retire_cycle = cycle;
      end
      rsp_valid_q <= 1'b0;
      if (map_ops.size() != 0 && map_ops[0].granted) begin
        rsp_valid_q <= 1'b1;
        rsp_q <= '0;
        rsp_q.op <= MOP_REPLAY;
        rsp_q.src <= MSRC_REPLAY;
        rsp_q.lpa <= LPA_W'(map_ops[0].lpa);
        rsp_q.applied <= 1'b1;
        unanswered.push_back(map_ops[0]);
        void'(map_ops.pop_front());
        map_retired++;
      end
    end
  end

  assign rq_ready = rq_ready_q;
  assign map_rsp_valid = rsp_valid_q;
  assign map_rsp = rsp_q;
  assign replay_written = written_q;

  // recovery reports its own DRAM error in the cycle after it takes the error response
  logic response_error_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_error_q <= 1'b0;
    end else begin
      if (response_error_q) begin
        expect_true(dram_error, "DRAM error not reported in the cycle after its response");
      end
      response_error_q <= (r_valid_q && dram_req.r_ready && r_resp_q != 2'b00) ||
          (b_valid_q && dram_req.b_ready && b_resp_q != 2'b00);
      if ((r_valid_q && dram_req.r_ready && r_resp_q != 2'b00) ||
          (b_valid_q && dram_req.b_ready && b_resp_q != 2'b00)) begin
        if (error_response_cycle < 0) error_response_cycle = cycle;
      end
    end
  end

  // flash scheduler model
  int flash_latency_min;
  int flash_latency_max;
  int die_free[DIES];
  int reads_in_flight;
  int page_reads_chan[8];
  int max_page_reads;
  int max_page_channels;
  int flash_reads;
  int page_fetches;
  int fetch_units_read;

  // units a page fetch must ask for: those that hold the content, as its trailer in flash sizes
  // it, and the trailer unit
  function automatic void expected_units(int key, ref int units[$]);
    page_trailer_t t;
    int content;
    units.delete();
    content = 0;
    if (nand_state.exists(key) && nand_page[key].size() == 2048) begin
      t = {nand_page[key][2047], nand_page[key][2046]};
      content = content_beats(t);
    end
    for (int u = 0; u < (content + 127) / 128; u++) units.push_back(u);
    if (units.size() < 16) units.push_back(15);
  endfunction

  typedef struct {
    int die;
    int block;
    int page;
    int op_id;
    int unit_list[$];
    longint addrs[$];
    int done;
  } fop_t;

  fop_t fops[$];
  fop_t building;
  int build_units;
  logic [64:0] sts_beats[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fops.delete();
      sts_beats.delete();
      build_units = -1;
      rcv_req_ready <= 1'b0;
      rcv_sts_valid <= 1'b0;
      rcv_sts_data  <= '0;
      rcv_sts_last  <= 1'b0;
      reads_in_flight = 0;
      foreach (die_free[d]) die_free[d] = 0;
      foreach (page_reads_chan[c]) page_reads_chan[c] = 0;
    end else begin
      if (rcv_req_valid && rcv_req_ready) begin
        if (build_units < 0) begin
          fl_req_hdr_t h;
          h = fl_req_hdr_t'(rcv_req_data);
          if (h.op != 3'(FOP_READ)) fail("recovery wrote or erased flash during a mount");
          expect_true(rcv_req_cls == 3'(FCLS_LOG), "read class");
          expect_true(int'(h.die) < DIES && int'(h.page) < SLC && !h.slc, "read address");
          expect_true(
              h.block == 0 || (int'(h.block) >= LOG_FIRST && int'(h.block) < LOG_FIRST + LOG_SBS),
              "read outside superblock 0 and the log");
          expect_true(h.unit_count >= 1 && h.unit_count <= 16 && !rcv_req_last, "read unit count");
          building.unit_list.delete();
          building.addrs.delete();
          building.die = int'(h.die);
          building.block = int'(h.block);
          building.page = int'(h.page);
          building.op_id = int'(h.op_id);
          build_units = int'(h.unit_count);
        end else begin
          fl_req_unit_t u;
          u = fl_req_unit_t'(rcv_req_data);
          expect_true(u.addr >= stage_base && u.addr < stage_base + STAGE_UNITS && !u.spare_valid,
                      "read lands outside the staging region");
          if (building.unit_list.size() != 0)
            expect_true(int'(u.unit) > building.unit_list[$], "units in rising order");
          building.unit_list.push_back(int'(u.unit));
          building.addrs.push_back(longint'(u.addr));
          expect_true(rcv_req_last == (building.unit_list.size() == build_units), "read tlast");
          if (rcv_req_last) begin
            int start;
            start = (die_free[building.die] > int'(cycle)) ? die_free[building.die] : int'(cycle);
            building.done = start + $urandom_range(flash_latency_min, flash_latency_max);
            die_free[building.die] = building.done;
            fops.push_back(building);
            build_units = -1;
            reads_in_flight++;
            flash_reads++;
            if (building.block != 0) begin
              int key;
              int need[$];
              key = fkey(building.block, building.page, building.die);
              if (building.addrs[0] >= longint'(stage_base + FETCH_UNITS)) begin
                expect_true(building.unit_list.size() == 1 && building.unit_list[0] == 15,
                            "a probe reads the trailer unit alone");
              end else begin
                expected_units(key, need);
                expect_true(building.unit_list == need, $sformatf(
                            "page fetch of %0d units, %0d needed", building.unit_list.size(),
                            need.size()));
                page_fetches++;
                fetch_units_read += building.unit_list.size();
              end
            end
            if (building.block != 0 && building.unit_list.size() != 1) begin
              int chans;
              int total;
              page_reads_chan[building.die%8]++;
              chans = 0;
              total = 0;
              foreach (page_reads_chan[c]) begin
                if (page_reads_chan[c] != 0) chans++;
                total += page_reads_chan[c];
              end
              if (total > max_page_reads) max_page_reads = total;
              if (chans > max_page_channels) max_page_channels = chans;
            end
          end
        end
      end
      for (int i = 0; i < fops.size(); i++) begin
        if (int'(cycle) >= fops[i].done) begin
          fl_sts_hdr_t h;
          int key;
          bit is_programmed;
          bit uncorrectable;
          key = fkey(fops[i].block, fops[i].page, fops[i].die);
          is_programmed = nand_state.exists(key);
          uncorrectable = is_programmed && nand_state[key].uncorrectable;
          foreach (fops[i].unit_list[u]) begin
            for (int b = 0; b < 128; b++) begin
              beat_t data;
              if (!is_programmed) data = '1;
              else if (nand_page[key].size() > 128 * fops[i].unit_list[u] + b)
                data = nand_page[key][128*fops[i].unit_list[u]+b];
              else data = '0;
              if (uncorrectable) data = {8{$urandom}};
              mem[(fops[i].addrs[u]<<7)+b] = data;
            end
          end
          h = '0;
          h.op_id = OP_ID_W'(fops[i].op_id);
          h.result = uncorrectable ? 2'(FRES_UNCORRECTABLE) : 2'(FRES_OK);
          h.erased = !is_programmed;
          h.unit_count = 5'(fops[i].unit_list.size());
          sts_beats.push_back({1'b0, 64'(h)});
          foreach (fops[i].unit_list[u]) begin
            fl_sts_unit_t su;
            su = '0;
            su.unit = UNIT_W'(fops[i].unit_list[u]);
            su.erased = !is_programmed;
            su.uncorrectable = uncorrectable;
            sts_beats.push_back({u == fops[i].unit_list.size() - 1, 64'(su)});
          end
          if (fops[i].block != 0 && fops[i].unit_list.size() != 1)
            page_reads_chan[fops[i].die%8]--;
          fops.delete(i);
          reads_in_flight--;
          break;
        end
      end
      rcv_sts_valid <= 1'b0;
      rcv_sts_last  <= 1'b0;
      if (sts_beats.size() != 0) begin
        logic [64:0] beat;
        beat = sts_beats.pop_front();
        rcv_sts_valid <= 1'b1;
        rcv_sts_data  <= beat[63:0];
        rcv_sts_last  <= beat[64];
      end
      rcv_req_ready <= $urandom_range(0, 99) < ready_percent;
    end
  end

  // staging SRAM of the log writer
  beat_t stage_mem[2][PAGE_BEATS];

  always @(posedge clk) begin
    if (rst_n) begin
      if ((stage_en || stage_rd_en) && jrnl_running) fail("staging SRAM used while the log runs");
      if (stage_en && stage_rd_en && stage_bank == stage_rd_bank)
        fail("staging write and read on one bank");
      if (stage_en) begin
        expect_true(stage_write, "staging access without write");
        stage_mem[stage_bank][stage_addr] <= stage_wr_data;
      end
      if (stage_rd_en) begin
        stage_rd_data <= stage_mem[stage_rd_bank][stage_rd_addr];
      end
    end
  end

  // block manager model
  blk_op_t blk_ops[$];
  int blk_counts[SBS];
  bit blk_count_seen[SBS];
  int count_writes;
  int close_cycle;
  int init_delay;
  int blk_ready_percent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_init_done <= 1'b0;
      blk_close_done <= 1'b0;
      blk_dump_sb_valid <= 1'b0;
      sum_wr_ready <= 1'b0;
      bevt_apply_ready <= 1'b0;
    end else begin
      if (blk_init_start && !blk_init_done && $urandom_range(0, init_delay) == 0)
        blk_init_done <= 1'b1;
      if (sum_wr_valid && sum_wr_ready) begin
        if (sum_wr_count_only) begin
          expect_true(map_ops.size() == 0 && rq_q.size() == 0,
                      "counts written before replay ended");
          expect_true(!blk_count_seen[sum_wr_sb], "a count written twice");
          blk_count_seen[sum_wr_sb] = 1;
          blk_counts[sum_wr_sb] = int'(sum_wr_entry.valid_count);
          count_writes++;
        end else begin
          blk_op_t op;
          expect_true(count_writes == 0, "summary import after the counts");
          op = '{default: 0};
          op.is_event = 0;
          op.sb = int'(sum_wr_sb);
          op.entry = sum_wr_entry;
          blk_ops.push_back(op);
          blk_counts[sum_wr_sb] = int'(sum_wr_entry.valid_count);
        end
      end
      if (bevt_apply_valid && bevt_apply_ready) begin
        blk_op_t op;
        op = '{default: 0};
        op.is_event = 1;
        op.evt = bevt_apply;
        blk_ops.push_back(op);
      end
      sum_wr_ready <= $urandom_range(0, 99) < blk_ready_percent;
      bevt_apply_ready <= $urandom_range(0, 99) < blk_ready_percent;
      if (blk_close_start && !blk_close_done) begin
        expect_true(map_ops.size() == 0 && rq_q.size() == 0 && !rq_valid,
                    "superblocks closed before every replay write completed");
        if (close_cycle < 0) close_cycle = cycle;
        if (int'(cycle) > close_cycle + 20) blk_close_done <= 1'b1;
      end
      if (!blk_close_start) blk_close_done <= 1'b0;
      if (blk_dump_log && !blk_dump_sb_valid) begin
        expect_true(jrnl_running, "dump superblock reserved before the log runs");
        if ($urandom_range(0, 30) == 0) blk_dump_sb_valid <= 1'b1;
      end
    end
  end

  // log writer model
  int resumes;
  int resume_cycle;
  bit resume_checked;
  int hold_cycles;
  int hold_low_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jrnl_running <= 1'b0;
      durable_seq <= '0;
      durable_valid <= 1'b0;
      cur_seq <= '0;
      hold_log <= 1'b1;
      resume_cycle = -1;
      hold_low_cycle = -1;
      hold_cycles = ($urandom_range(0, 3) == 0) ? $urandom_range(500, 3000) : $urandom_range(0, 40);
    end else begin
      if (resume_valid && resume_cycle < 0) begin
        resume_cycle = cycle;
        resumes++;
        check_resume();
      end
      if (resume_cycle >= 0 && int'(cycle) == resume_cycle + 3) begin
        jrnl_running <= 1'b1;
        cur_seq <= resume_seq - 1;
        durable_seq <= resume_seq - 1;
        durable_valid <= 1'b1;
      end
      if (blk_dump_sb_valid && cur_seq == resume_seq - 1) cur_seq <= resume_seq;
      if (cur_seq == resume_seq && $urandom_range(0, 40) == 0) durable_seq <= resume_seq;

      // log space held for a while after the log starts
      if (jrnl_running && hold_log && int'(cycle) >= resume_cycle + 3 + hold_cycles) begin
        hold_log <= 1'b0;
        hold_low_cycle = cycle + 1;
      end
    end
  end

  // the testbench resets within a cycle of MOUNTED, so the check takes the edge itself
  always @(posedge mounted) begin
    if (rst_n) begin
      expect_true(!hold_log && hold_low_cycle >= 0, $sformatf(
                  "MOUNTED at cycle %0d while the log is held (held %0d cycles after it started)",
                  cycle,
                  hold_cycles
                  ));
    end
  end

  function automatic void check_resume();
    logic [  SB_W-1:0] sb;
    logic [PAGE_W-1:0] page;
    logic [ DIE_W-1:0] die;
    {sb, page, die} = resume_position;
    expect_true(!resume_format, "mount resume without the format flag");
    expect_true(int'(resume_page_no) == ref_end_page, $sformatf(
                "resume page number %0d, expected %0d", resume_page_no, ref_end_page));
    expect_true(resume_seq == ref_next_seq, $sformatf(
                "resume sequence %0d, expected %0d", resume_seq, ref_next_seq));
    expect_true(int'(resume_mount) == ref_mount, $sformatf(
                "resume mount %0d, expected %0d", resume_mount, ref_mount));
    expect_true(
        int'(sb) == LOG_FIRST + ref_cont.index && int'(page) == ref_cont.page &&
                    int'(die) == ref_cont.die,
        $sformatf(
        "log continues at sb %0d page %0d die %0d, expected %0d %0d %0d",
        sb,
        page,
        die,
        LOG_FIRST + ref_cont.index,
        ref_cont.page,
        ref_cont.die
        ));
    {sb, page, die} = resume_start_position;
    expect_true(
        int'(sb) == LOG_FIRST + start_pos.index && int'(page) == start_pos.page &&
                    int'(die) == start_pos.die && int'(resume_start_page_no) == start_page_no &&
                    resume_start_seq == start_seq_value,
        "replay start of the resume");
    expect_true(resume_anchor_no == anchor_expect.anchor_no, $sformatf(
                "anchor number %0d, expected %0d", resume_anchor_no, anchor_expect.anchor_no));
    expect_true(
        int'(resume_anchor_pair) == anchor_pair_expect &&
                    int'(resume_anchor_page) == anchor_page_expect,
        $sformatf(
        "anchor pair %0d page %0d, expected %0d %0d",
        resume_anchor_pair,
        resume_anchor_page,
        anchor_pair_expect,
        anchor_page_expect
        ));
    expect_true(resume_anchor_bad == ref_sb0_bad, "bad dies of superblock 0");
    for (int s = 0; s < LOG_SBS; s++)
    expect_true(resume_log_bad[s] == ref_log_bad[s], "bad dies of the log");
    // the writer's anchors go on with the masks this mount walked with
    for (int s = 0; s < LOG_SBS; s++)
    expect_true(resume_lap_bad[s] == log_mask[s], "bad dies of the anchor's masks");
    expect_true(map_ops.size() == 0 && rq_q.size() == 0,
                "log resumed before replay writes completed");
    resume_checked = 1;
  endfunction

  // scenario set-up and checks
  typedef struct {
    int pages;
    int records_min;
    int records_max;
    int seg_every;
    int events;
    int torn_at;
    int torn_tail;
    bit torn_uncorrectable;
    int rewrite_page[$];
    int rewrite_failures[$];
    bit rewrite_uncorrectable;
    bit second_era;
    int era2_pages;
    int recent_window;
    int commit_mode;
    bit bad_log_dies;
    bit known_dies;
    int anchor_mode;
    int bad_seq_at;
    int damage_at;
    int damage_kind;
    int flash_latency;
    bit start_first;
    bit stale_ahead;
    bit stale_known;
    int map_ready_percent;
  } knobs_t;

  function automatic void clear_flash();
    nand_state.delete();
    nand_page.delete();
    deferred.delete();
  endfunction

  function automatic void default_knobs(output knobs_t k);
    k.pages = 0;
    k.records_min = 0;
    k.records_max = 0;
    k.seg_every = 0;
    k.events = 0;
    k.torn_at = -1;
    k.torn_tail = 0;
    k.torn_uncorrectable = 0;
    k.rewrite_page.delete();
    k.rewrite_failures.delete();
    k.rewrite_uncorrectable = 0;
    k.second_era = 0;
    k.era2_pages = 0;
    k.commit_mode = 0;
    k.bad_log_dies = 0;
    k.known_dies = 0;
    k.anchor_mode = 0;
    k.recent_window = 0;
    k.bad_seq_at = -1;
    k.damage_at = -1;
    k.damage_kind = 0;
    k.flash_latency = 0;
    k.start_first = 0;
    k.stale_ahead = 0;
    k.stale_known = 0;
    k.map_ready_percent = 100;
    k.pages = 12;
    k.records_min = 20;
    k.records_max = 200;
    k.seg_every = 3;
    k.events = 5;
    k.torn_at = -1;
  endfunction

  function automatic void build_history(input knobs_t k);
    int era1_end_page;
    wpos_t torn_window_base;
    bit saved;
    int summary_page;
    int summary_mount;
    clear_flash();
    for (int s = 0; s < LOG_SBS; s++) begin
      log_mask[s] = '0;
      if (k.bad_log_dies) log_mask[s][$urandom_range(0, DIES-1)] = 1'b1;
      // dies that went bad in the current pass, which only the anchor's second set names
      known_mask[s] = log_mask[s];
      if (k.known_dies) begin
        repeat (3) known_mask[s][$urandom_range(0, DIES-1)] = 1'b1;
      end
      // a die that went bad in the pass before, which the writer skipped since the erase
      skip_mask[s] = '0;
      if (k.stale_known) begin
        int die;
        die = $urandom_range(0, DIES - 1);
        if (log_mask[s][die]) die = (die + 1) % DIES;
        skip_mask[s][die]  = 1'b1;
        known_mask[s][die] = 1'b1;
      end
    end
    history_skip = k.stale_known;
    // the map before the replay start holds data, which only the segments bring back
    foreach (wmap[l]) wmap[l] = ($urandom_range(0, 1) == 0) ? random_ppa() : 32'hFFFF_FFFF;
    write_mount  = $urandom_range(2, 40);
    anchor_mount = $urandom_range(1, write_mount);
    page_no_next = $urandom_range(0, 100000);
    if (k.stale_known) page_no_next += 10000;
    next_seq = 64'($urandom_range(1, 1 << 20)) + 64'h1_0000_0000;
    events_percent = k.events;
    recent_window = k.recent_window;
    recent_lpas.delete();
    recent_set.delete();
    seg_round = $urandom_range(0, SEGMENTS - 1);
    start_pos = '{
        index: $urandom_range(0, LOG_SBS - 1),
        page: $urandom_range(0, SLC - 1),
        die: $urandom_range(0, DIES - 1)
    };
    if (k.start_first) start_pos = '{index: start_pos.index, page: 0, die: 0};
    if (!wgood(start_pos)) start_pos = wnext(start_pos);
    wpos = start_pos;
    start_page_no = page_no_next;
    start_seq_value = next_seq;
    saved = 0;
    // a summary starts the replay window
    begin
      page_desc_t d;
      summary_desc(d);
      summary_page  = d.page_no;
      summary_mount = d.mount;
      emit(d, 0, 0);
    end
    for (int i = 1; i < k.pages; i++) begin
      page_desc_t d;
      int failures;
      if (i == k.torn_at) begin
        wmap_saved = wmap;
        saved = 1;
      end
      log_page_desc(d, $urandom_range(k.records_min, k.records_max),
                    (k.seg_every != 0 && i % k.seg_every == 0) ||
                        (i == k.damage_at && k.damage_kind == 2));
      failures = 0;
      foreach (k.rewrite_page[j]) if (k.rewrite_page[j] == i) failures = k.rewrite_failures[j];
      // a page whose records do not follow its first sequence, with a good crc
      if (i == k.bad_seq_at) d.recs[$urandom_range(0, d.recs.size()-1)][127:112] ^= 16'h0100;
      if (i == k.damage_at) begin
        beat_t img[];
        build_page(d, img);
        damage(img, k.damage_kind);
        place(wkey(wpos), img, 1'b0, 1'b0);
        wpos = wnext(wpos);
      end else if (i == k.torn_at) begin
        beat_t img[];
        build_page(d, img);
        place(wkey(wpos), img, !k.torn_uncorrectable, k.torn_uncorrectable);
        wpos = wnext(wpos);
        era1_end_page = d.page_no;
      end else begin
        emit(d, failures, k.rewrite_uncorrectable);
      end
      if (k.torn_at >= 0 && i >= k.torn_at + k.torn_tail) break;
    end
    flush_deferred();
    if (k.commit_mode == 1 || k.commit_mode == 4) begin
      page_desc_t s;
      page_desc_t c;
      summary_desc(s);
      emit(s, 0, 0);
      commit_desc(c, 1, s.page_no);
      emit(c, 0, 0);
    end
    if (k.commit_mode == 2) begin
      page_desc_t c;
      commit_desc(c, 0, 0);
      emit(c, 0, 0);
    end
    // pages of the pass before the replay start, still in the superblocks ahead of the writer
    if (k.stale_ahead) begin
      wpos_t q;
      int n;
      q = wpos;
      while (q.index == wpos.index) q = wnext(q);
      n = 0;
      while (q.index != start_pos.index) begin
        page_desc_t d;
        beat_t img[];
        d.commit = '0;
        d.ptype = 1;
        d.page_no = start_page_no - 1000 + n;
        d.mount = anchor_mount;
        d.first_seq = 64'(n + 1);
        d.segment = -1;
        d.last_of_dump = 1'b0;
        d.recs.delete();
        build_page(d, img);
        place(wkey(q), img, 1'b0, 1'b0);
        q = wnext(q);
        n++;
      end
    end
    // that die still holds the pages of the pass before, at every row, as it was not erased
    history_skip = 0;
    if (k.stale_known) begin
      int n;
      n = 0;
      for (int s = 0; s < LOG_SBS; s++) begin
        for (int row = 0; row < SLC; row++) begin
          for (int die = 0; die < DIES; die++) begin
            int key;
            page_desc_t d;
            beat_t img[];
            key = fkey(LOG_FIRST + s, row, die);
            if (!skip_mask[s][die] || programmed(key)) continue;
            d.commit = '0;
            d.ptype = 1;
            d.page_no = start_page_no - 5000 + n;
            d.mount = anchor_mount;
            d.first_seq = 64'(n + 1);
            d.segment = -1;
            d.last_of_dump = 1'b0;
            d.recs.delete();
            build_page(d, img);
            place(key, img, 1'b0, 1'b0);
            n++;
          end
        end
      end
    end
    // a later mount: the log went on after a recovery that ended at the torn page, or after a dump
    if (k.second_era) begin
      if (saved) begin
        int last;
        wpos_t p;
        wmap = wmap_saved;
        page_no_next = era1_end_page;
        // the previous recovery continued after the last programmed position of its final window
        p = start_pos;
        last = 0;
        for (int s = 0; s < 2000; s++) begin
          if (nand_state.exists(wkey(p))) last = s;
          p = wnext(p);
          if (s > 1500) break;
        end
        p = start_pos;
        for (int s = 0; s <= last; s++) p = wnext(p);
        wpos = p;
        next_seq = 0;
        begin
          trailer_t t;
          wpos_t q;
          q = start_pos;
          // the sequence goes on from the page before the torn one
          for (int s = 0; s <= last; s++) begin
            if (trailer_of(wkey(q), t) && t.page_no == era1_end_page - 1)
              next_seq = t.first_seq + 64'(t.record_count);
            q = wnext(q);
          end
        end
      end
      write_mount++;
      for (int i = 0; i < k.era2_pages; i++) begin
        page_desc_t d;
        log_page_desc(d, $urandom_range(k.records_min, k.records_max),
                      k.seg_every != 0 && i % k.seg_every == 1);
        emit(d, 0, 0);
      end
      if (k.commit_mode == 3) begin
        page_desc_t c;
        commit_desc(c, 1, summary_page);
        emit(c, 0, 0);
      end
    end
    write_anchors(k.anchor_mode);
    reference_replay();
    reference_apply();
  endfunction

  // Every scenario builds its history in this one process. The Verilator build copies a function
  // into each call site, and with a call per scenario the builders took it past ten minutes.
  knobs_t history_knobs;
  bit history_wanted;

  initial begin
    history_wanted = 1'b0;
    forever begin
      wait (history_wanted);
      build_history(history_knobs);
      history_wanted = 1'b0;
    end
  end

  task automatic make_history(input knobs_t k);
    history_knobs  = k;
    history_wanted = 1'b1;
    wait (!history_wanted);
  endtask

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
          !dram_req.aw_valid && !dram_req.w_valid && !dram_req.ar_valid && !rcv_req_valid &&
                      !resume_valid && !rq_valid && !sum_wr_valid && !bevt_apply_valid &&
                      !stage_en && !stage_rd_en && !blk_init_start && !mounted,
          "output active in reset");
    end
    blk_ops.delete();
    foreach (blk_counts[s]) begin
      blk_counts[s] = -1;
      blk_count_seen[s] = 0;
    end
    count_writes = 0;
    close_cycle = -1;
    resumes = 0;
    resume_checked = 0;
    read_bursts = 0;
    read_error_burst = -1;
    read_error_trailer = 1'b0;
    write_bursts = 0;
    write_error_burst = -1;
    write_error_delay = 0;
    error_response_cycle = -1;
    map_issued = 0;
    map_retired = 0;
    rq_count = 0;
    max_page_reads = 0;
    max_page_channels = 0;
    flash_reads = 0;
    page_fetches = 0;
    fetch_units_read = 0;
    map_inflight_peak = 0;
    cycles_full = 0;
    cycles_hazard = 0;
    cycles_starved = 0;
    rst_n = 1'b1;
  endtask

  task automatic setup_models(input bit fast);
    map_base   = unit_addr_t'($urandom_range(1, 1 << 16)) << 4;
    stage_base = map_base + unit_addr_t'(MAP_BEATS * 32 / 4096 + 64);
    map_addr   = longint'(map_base) << 12;
    if (fast) begin
      dram_latency_min = 120;
      dram_latency_max = 120;
      ready_percent = 100;
      blk_ready_percent = 100;
      flash_latency_min = 3000;
      flash_latency_max = 6000;
    end else begin
      dram_latency_min = $urandom_range(5, 60);
      dram_latency_max = dram_latency_min + $urandom_range(0, 100);
      ready_percent = $urandom_range(50, 100);
      blk_ready_percent = $urandom_range(30, 100);
      flash_latency_min = $urandom_range(20, 200);
      flash_latency_max = flash_latency_min + $urandom_range(0, 600);
    end
    init_delay = $urandom_range(0, 20);
    // garbage in the map before the fill
    for (int b = 0; b < MAP_BEATS; b++) mem[(map_addr>>5)+b] = {8{$urandom}};
  endtask

  task automatic pulse_mount();
    @(negedge clk);
    mount_req = 1'b1;
    @(negedge clk);
    mount_req = 1'b0;
  endtask

  task automatic wait_outcome(output bit succeeded);
    while (!mounted && !mount_failed) @(negedge clk);
    succeeded = mounted;
  endtask

  function automatic bit same_op(blk_op_t a, blk_op_t b);
    if (a.is_event != b.is_event) return 0;
    if (a.is_event) return a.evt == b.evt;
    return a.sb == b.sb && a.entry == b.entry;
  endfunction

  task automatic check_mount(input string name, input bit fatal_before = 0);
    int mismatches;
    expect_true(rcv_state == STATE_DONE && rcv_error == ERROR_NONE && !mount_failed, $sformatf(
                "%s: RCV_STATUS after mount", name));
    expect_true(dram_error == fatal_before, $sformatf("%s: DRAM error flag", name));
    expect_true(resumes == 1 && resume_checked, $sformatf("%s: log resumed once", name));
    expect_true(int'(rcv_pages) == ref_accepted.size(), $sformatf(
                "%s: %0d pages applied, expected %0d", name, rcv_pages, ref_accepted.size()));
    expect_true(int'(rcv_records) == ref_records, $sformatf(
                "%s: %0d records applied, expected %0d", name, rcv_records, ref_records));
    expect_true(rcv_summary_counts == ref_summary_counts, $sformatf(
                "%s: counts from the summary %0d, expected %0d",
                name,
                rcv_summary_counts,
                ref_summary_counts
                ));
    mismatches = 0;
    for (int l = 0; l < LPAS; l++) begin
      longint addr;
      logic [31:0] got;
      addr = map_addr + 4 * l;
      got  = mem_read(addr >> 5) [(addr%32)*8+:32];
      checks++;
      if (got !== ref_map[l]) begin
        if (mismatches < 5)
          $display("tb_rcv_mount: %s: LPA %0d holds %08x, expected %08x", name, l, got, ref_map[l]);
        mismatches++;
      end
    end
    expect_true(mismatches == 0, $sformatf(
                "%s: %0d map entries differ from the reference replay", name, mismatches));
    expect_true(blk_ops.size() == ref_ops.size(), $sformatf(
                "%s: %0d block manager updates, expected %0d", name, blk_ops.size(), ref_ops.size()
                ));
    foreach (ref_ops[i]) begin
      if (i < blk_ops.size())
        expect_true(same_op(blk_ops[i], ref_ops[i]), $sformatf(
                    "%s: block update %0d differs", name, i));
    end
    for (int s = 0; s < SBS; s++) begin
      expect_true(blk_counts[s] == ref_counts[s], $sformatf(
                  "%s: valid count of superblock %0d is %0d, expected %0d",
                  name,
                  s,
                  blk_counts[s],
                  ref_counts[s]
                  ));
    end
    expect_true(ref_summary_counts ? count_writes == 0 : count_writes == SBS, $sformatf(
                "%s: %0d count writes", name, count_writes));
  endtask

  task automatic run_mount(input string name, input knobs_t k, input bit fast);
    bit succeeded;
    int start_cycle;
    reset_all(3);
    setup_models(fast);
    if (k.flash_latency != 0) begin
      flash_latency_min = k.flash_latency;
      flash_latency_max = k.flash_latency;
    end
    map_ready_percent = k.map_ready_percent;
    make_history(k);
    expect_true(ref_accepted.size() > 0, "scenario without a recoverable log");
    pulse_mount();
    start_cycle = cycle;
    @(negedge clk);
    expect_true(mounting && !mounted, $sformatf("%s: MOUNTING after the command", name));
    wait_outcome(succeeded);
    expect_true(succeeded, $sformatf("%s: mount failed with error %0d", name, rcv_error));
    check_mount(name);
    $display("tb_rcv_mount: %s passed in %0d cycles, %0d pages, %0d records, end at page %0d%s",
             name, cycle - start_cycle, rcv_pages, rcv_records, ref_end_page,
             ref_summary_counts ? ", counts from the summary" : "");
    map_ready_percent = 100;
  endtask

  // scenarios
  task automatic test_basic();
    knobs_t k;
    default_knobs(k);
    run_mount("clean log", k, 0);
    default_knobs(k);
    k.bad_log_dies = 1;
    k.pages = 20;
    k.events = 20;
    run_mount("bad log dies and many block events", k, 0);
    default_knobs(k);
    k.bad_log_dies = 1;
    k.known_dies   = 1;
    run_mount("dies gone bad in the current pass, named by the anchor", k, 0);
    // a replay longer than the probe table, so its entries are reused
    default_knobs(k);
    k.pages = 200;
    k.records_min = 1;
    k.records_max = 20;
    k.seg_every = 7;
    run_mount("long log", k, 0);
    // a log that nearly fills the ring from the first position of its superblock, so the final
    // window reaches round into the log's own first pages, which must not end it
    default_knobs(k);
    k.pages = LOG_SBS * SLC * DIES - WINDOW / 2;
    k.records_min = 1;
    k.records_max = 4;
    k.seg_every = 0;
    k.start_first = 1;
    run_mount("log round the ring", k, 0);
    // the superblocks ahead of the writer still hold pages of the pass before the replay start
    default_knobs(k);
    k.pages = SLC * DIES - 12;
    k.records_min = 1;
    k.records_max = 8;
    k.seg_every = 0;
    k.start_first = 1;
    k.stale_ahead = 1;
    run_mount("pages of the last pass ahead", k, 0);
    // the continuation superblock keeps pages of the pass before on a die that went bad in it,
    // above the log end, and the anchor's walk masks predate that superblock's erase
    default_knobs(k);
    k.pages = 2 * DIES;
    k.records_min = 1;
    k.records_max = 8;
    k.seg_every = 0;
    k.start_first = 1;
    k.stale_known = 1;
    run_mount("pages of the last pass on a bad die above the end", k, 0);
    // long pages among short ones, applied slower than they are checked, so that checked pages
    // wait in the staging ring and later checks reuse the beats already applied
    default_knobs(k);
    k.pages = 16;
    k.records_min = 1;
    k.records_max = RECORDS_SEG;
    k.seg_every = 2;
    k.map_ready_percent = 25;
    run_mount("checks ahead of a slow apply", k, 0);
  endtask

  task automatic test_torn();
    knobs_t k;
    default_knobs(k);
    k.pages = 14;
    k.torn_at = 8;
    k.torn_tail = 5;
    run_mount("torn page with later pages", k, 0);
    expect_true(ref_end_page == start_page_no + 8, "torn page ends the log");
    default_knobs(k);
    k.torn_at = 5;
    k.torn_tail = 3;
    k.torn_uncorrectable = 1;
    run_mount("uncorrectable torn page", k, 0);
    expect_true(ref_end_page == start_page_no + 5, "uncorrectable page ends the log");
    default_knobs(k);
    k.bad_seq_at = 6;
    run_mount("records out of sequence", k, 0);
    expect_true(ref_end_page == start_page_no + 6, "a page out of sequence ends the log");
  endtask

  // the check reads the content and the trailer, and takes the beats between them as zeros
  task automatic test_damage();
    knobs_t k;
    string names[4];
    names = '{"record byte", "trailer byte", "segment byte", "byte between content and trailer"};
    for (int kind = 0; kind < 4; kind++) begin
      default_knobs(k);
      k.pages = 14;
      k.records_min = 1;
      k.records_max = 320;
      k.damage_at = $urandom_range(2, 11);
      k.damage_kind = kind;
      run_mount($sformatf("%s changed", names[kind]), k, 0);
      if (kind == 3) begin
        expect_true(ref_end_page == start_page_no + k.pages,
                    "a change between content and trailer ends the log");
      end else begin
        expect_true(ref_end_page == start_page_no + k.damage_at, $sformatf(
                    "a %s changed does not end the log", names[kind]));
      end
    end
    // empty pages, one-beat pages and odd record counts
    default_knobs(k);
    k.pages = 40;
    k.records_min = 0;
    k.records_max = 3;
    run_mount("pages of up to three records", k, 0);
  endtask

  task automatic test_rewrites();
    knobs_t k;
    default_knobs(k);
    k.pages = 16;
    k.rewrite_page = '{4};
    k.rewrite_failures = '{1};
    run_mount("one failed page rewritten", k, 0);
    default_knobs(k);
    k.pages = 18;
    k.rewrite_page = '{5, 6};
    k.rewrite_failures = '{2, 1};
    run_mount("back-to-back failures", k, 0);
    default_knobs(k);
    k.pages = 18;
    k.rewrite_page = '{7};
    k.rewrite_failures = '{Cfg.rewrite_limit};
    k.rewrite_uncorrectable = 1;
    run_mount("failures up to the rewrite limit", k, 0);
    expect_true(ref_end_page == start_page_no + 18, "rewritten pages all recovered");
  endtask

  task automatic test_stale_mount();
    knobs_t k;
    default_knobs(k);
    k.pages = 16;
    k.torn_at = 6;
    k.torn_tail = 6;
    k.second_era = 1;
    k.era2_pages = 3;
    run_mount("stale pages of an earlier mount", k, 0);
    expect_true(ref_end_page == start_page_no + 9,
                "newer mount's pages replace the discarded ones");
  endtask

  task automatic test_summary_counts();
    knobs_t k;
    default_knobs(k);
    k.commit_mode = 1;
    run_mount("commit naming its own summary", k, 0);
    expect_true(ref_summary_counts, "scenario should take counts from the summary");
    default_knobs(k);
    k.commit_mode = 2;
    run_mount("commit with the summary skipped", k, 0);
    default_knobs(k);
    k.commit_mode = 4;
    k.second_era  = 1;
    k.era2_pages  = 2;
    run_mount("commit not the last page", k, 0);
    default_knobs(k);
    k.commit_mode = 3;
    k.second_era  = 1;
    k.era2_pages  = 2;
    run_mount("commit naming a summary of another mount", k, 0);
    expect_true(!ref_summary_counts, "scenarios with a scan");
  endtask

  task automatic test_anchors();
    knobs_t k;
    default_knobs(k);
    k.anchor_mode = 1;
    run_mount("newest anchor page torn", k, 0);
    default_knobs(k);
    k.anchor_mode = 2;
    run_mount("newest pair unusable", k, 0);
    default_knobs(k);
    k.anchor_mode = 3;
    run_mount("one mirror missing", k, 0);
    default_knobs(k);
    k.anchor_mode = 4;
    k.known_dies  = 1;
    run_mount("newest anchor's known-bad masks damaged", k, 0);
  endtask

  task automatic expect_failure(input string name, input logic [3:0] error);
    bit succeeded;
    wait_outcome(succeeded);
    expect_true(!succeeded && mount_failed && rcv_state == STATE_FAILED, $sformatf(
                "%s: expected a failure, got state %0d", name, rcv_state));
    expect_true(rcv_error == error, $sformatf("%s: error %0d, expected %0d", name, rcv_error, error
                ));
    expect_true(
        rd_q.size() == 0 && aw_q.size() == 0 && b_wait.size() == 0 && fops.size() == 0 &&
                    map_ops.size() == 0 && unanswered.size() == 0 && rq_q.size() == 0,
        $sformatf("%s: traffic left over at the failure", name));
    repeat (200) begin
      @(negedge clk);
      expect_true(
          !rq_valid && !sum_wr_valid && !bevt_apply_valid && !rcv_req_valid &&
                      !dram_req.ar_valid && !dram_req.aw_valid && !stage_rd_en && !stage_en,
          $sformatf("%s: activity after the failure", name));
    end
    expect_true(!mounted && mount_failed && !resume_valid && resumes == 0, $sformatf(
                "%s: state after the failure", name));
    $display("tb_rcv_mount: %s passed", name);
  endtask

  task automatic test_failures();
    knobs_t k;
    // no anchor at all
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    make_history(k);
    for (int d = 0; d < DIES; d++) for (int p = 0; p < SLC; p++) nand_state.delete(fkey(0, p, d));
    pulse_mount();
    expect_failure("no valid anchor", ERROR_NO_ANCHOR);
    // the start page is gone
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    make_history(k);
    nand_state[wkey(start_pos)].uncorrectable = 1'b1;
    pulse_mount();
    expect_failure("replay start page not found", ERROR_START_PAGE);
    // a DRAM read error
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    make_history(k);
    pulse_mount();
    // the error comes in the middle of replay, with pages checked and chosen ahead
    while (map_issued < 100) @(negedge clk);
    read_error_burst = read_bursts + $urandom_range(1, 20);
    expect_failure("DRAM read error", ERROR_DRAM);
    expect_true(dram_error, "DRAM error reported");
    // the DRAM error is fatal until reset, so a new mount is refused at once and touches nothing
    read_error_burst = -1;
    flash_reads = 0;
    expect_true(failed_edges == 1, "no rising edge of MOUNT_FAILED for the DRAM error");
    pulse_mount();
    @(negedge clk);
    expect_true(mount_failed && !mounted && rcv_state == STATE_FAILED && rcv_error == ERROR_FATAL,
                $sformatf("mount in the fatal state: state %0d error %0d", rcv_state, rcv_error));
    // the edge is counted at the next clock edge
    @(negedge clk);
    expect_true(failed_edges == 2, "no rising edge of MOUNT_FAILED for a mount refused while fatal");
    repeat (200) begin
      @(negedge clk);
      expect_true(
          !rq_valid && !rcv_req_valid && !dram_req.ar_valid && !dram_req.aw_valid && !resume_valid,
          "activity after a mount refused in the fatal state");
    end
    expect_true(flash_reads == 0 && resumes == 0, "a refused mount read the flash");
    $display("tb_rcv_mount: mount refused in the fatal state passed");
    // a DRAM read error on a probe's trailer, which the log reader alone sees
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    make_history(k);
    read_error_trailer = 1'b1;
    pulse_mount();
    expect_failure("DRAM read error on a trailer", ERROR_DRAM);
    expect_true(dram_error && !read_error_trailer, "DRAM error on a trailer reported");
    // a DRAM read error on the first anchor unit that the search reads back from staging
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    make_history(k);
    read_error_burst = 0;
    pulse_mount();
    expect_failure("DRAM read error in the anchor search", ERROR_DRAM);
    expect_true(dram_error && error_response_cycle >= 0, "anchor read error made the block fatal");
    // An error response to the first map fill burst on a blank volume, answered after the anchor
    // search has ended without an anchor. The mount fails for want of an anchor, and the DRAM
    // error must still make the block fatal.
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    make_history(k);
    for (int d = 0; d < DIES; d++) for (int p = 0; p < SLC; p++) nand_state.delete(fkey(0, p, d));
    write_error_burst = 0;
    write_error_delay = 6000;
    pulse_mount();
    expect_failure("fill error answered after the anchor search", ERROR_NO_ANCHOR);
    expect_true(dram_error && error_response_cycle >= 0,
                "fill error answered after the anchor search made the block fatal");
    // the same error answered while the anchor search still runs
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    make_history(k);
    write_error_burst = $urandom_range(0, 3);
    write_error_delay = latency();
    pulse_mount();
    expect_failure("fill error during the anchor search", ERROR_DRAM);
    expect_true(dram_error && error_response_cycle >= 0, "fill error made the block fatal");
    // a fatal fault of another unit in the middle of replay
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    k.pages = 20;
    make_history(k);
    pulse_mount();
    while (map_issued < 200) @(negedge clk);
    outside_fatal = 1'b1;
    expect_failure("fatal fault during replay", ERROR_FATAL);
    expect_true(!dram_error, "fault of another unit reported as recovery's own");
    // A fatal fault or a power-fail once the log runs ends the mount when the log writer and the
    // block manager owe nothing more, and soon after.
    for (int cause = 0; cause < 2; cause++) begin
      string name;
      name = cause == 0 ? "fatal fault in the last step" : "power-fail in the last step";
      reset_all(2);
      setup_models(0);
      default_knobs(k);
      make_history(k);
      pulse_mount();
      while (!jrnl_running) @(negedge clk);
      repeat ($urandom_range(0, 3)) @(negedge clk);
      expect_true(!mounted && rcv_state == 4'd6, $sformatf("%s: the fault falls in the last step",
                                                           name));
      nothing_owed = 1'b0;
      if (cause == 0) outside_fatal = 1'b1;
      else pf_latched = 1'b1;
      repeat ($urandom_range(100, 3000)) begin
        @(negedge clk);
        expect_true(mounting && !mount_failed && !mounted && rcv_state == 4'd6, $sformatf(
                    "%s: ended while other units still owed work", name));
      end
      nothing_owed = 1'b1;
      repeat (5) @(negedge clk);
      expect_true(
          mount_failed && !mounted && !mounting && rcv_state == STATE_FAILED &&
                      rcv_error == (cause == 0 ? ERROR_FATAL : ERROR_POWER_FAIL),
          $sformatf("%s: state %0d error %0d", name, rcv_state, rcv_error));
      expect_true(failed_edges == 1, $sformatf("%s: no rising edge of MOUNT_FAILED", name));
      repeat (2000) @(negedge clk);
      expect_true(!mounted && mount_failed, $sformatf("%s: MOUNTED after the failure", name));
      $display("tb_rcv_mount: %s passed", name);
    end
    // power-fail in the middle of replay
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    k.pages = 20;
    make_history(k);
    pulse_mount();
    while (map_issued < 300) @(negedge clk);
    pf_latched = 1'b1;
    expect_failure("power-fail during replay", ERROR_POWER_FAIL);
  endtask

  // a second cut during replay: nothing was written to flash, so the next mount finds the same log
  task automatic test_second_cut();
    knobs_t k;
    bit succeeded;
    int stop_at;
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    k.pages = 16;
    k.torn_at = 12;
    k.torn_tail = 2;
    make_history(k);
    pulse_mount();
    stop_at = $urandom_range(50, 600);
    while (map_issued < stop_at) @(negedge clk);
    expect_true(!mounted && rcv_state == 4'd4, "the cut falls in replay");
    #2;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    // the block goes on from scratch: DRAM keeps its contents, the models forget every operation
    reset_all(2);
    mount_req = 1'b1;
    @(posedge clk);
    #1;
    expect_true(!rcv_req_valid && !dram_req.ar_valid && !dram_req.aw_valid && !mounting,
                "nothing started at the first edge after reset");
    @(negedge clk);
    mount_req = 1'b1;
    @(negedge clk);
    mount_req = 1'b0;
    expect_true(mounting, "mount taken in the first cycle after reset");
    wait_outcome(succeeded);
    expect_true(succeeded, "mount after a cut during replay");
    check_mount("second cut during replay");
    $display("tb_rcv_mount: second cut during replay passed");
  endtask

  // reset in the middle of the anchor search, then a mount at once
  task automatic test_reset_mid_mount();
    knobs_t k;
    bit succeeded;
    reset_all(2);
    setup_models(0);
    default_knobs(k);
    make_history(k);
    pulse_mount();
    while (flash_reads < 5) @(negedge clk);
    #3;
    reset_all(2);
    pulse_mount();
    wait_outcome(succeeded);
    expect_true(succeeded, "mount after a reset in the anchor search");
    check_mount("reset in the anchor search");
    $display("tb_rcv_mount: reset in mid-mount passed");
  endtask

  // Replay rate against a DRAM with 120 cycles of latency, on the given number of pages of the
  // given fill. A flash read takes 3,000 to 6,000 cycles, one at a time on a die, unless a read
  // time is given. The probe and the fetch of a page each take one read, so with those times the
  // eight dies supply a page about every 1,100 cycles, which bounds the rate of part-full pages.
  // Those are measured with the top-level testbench's SLC read time of 60 cycles as well. The
  // model charges no time per unit transferred, so fetching fewer units does not show here.
  task automatic measure_rate(input string name, input string label, input int pages,
                              input int records_min, input int records_max, input int seg_every,
                              input int recent, input int flash_latency, input bit target);
    knobs_t k;
    real rate;
    real register_rate;
    default_knobs(k);
    k.pages = pages;
    k.records_min = records_min;
    k.records_max = records_max;
    k.seg_every = seg_every;
    k.events = 0;
    k.recent_window = recent;
    k.flash_latency = flash_latency;
    run_mount(name, k, 1);
    rate = real'(rq_count) / real'(last_retire_cycle - first_rq_cycle);
    register_rate = real'(rcv_records) / real'(rcv_cycles);
    $display(
        "tb_rcv_mount: %0d deltas in %0d cycles, RCV_CYCLES %0d, peak %0d map writes in flight",
        rq_count, last_retire_cycle - first_rq_cycle, rcv_cycles, map_inflight_peak);
    $display("tb_rcv_mount: map pipeline full %0d cycles, head held by a hazard %0d, starved %0d",
             cycles_full, cycles_hazard, cycles_starved);
    $display("tb_rcv_mount: peak %0d page reads in flight on %0d channels", max_page_reads,
             max_page_channels);
    $display("tb_rcv_mount: %0d page fetches of %0d units", page_fetches, fetch_units_read);
    expect_true(page_fetches >= k.pages, "fewer page fetches than pages");
    $display("MEASURE rcv_replay_deltas_per_cycle%s=%0.4f", label, rate);
    $display("MEASURE rcv_replay_records_per_rcv_cycle%s=%0.4f", label, register_rate);
    if (flash_latency == 0)
      expect_true(max_page_reads >= 8 && max_page_channels >= 8,
                  "fewer than eight page reads in flight on different channels");
    if (target)
      expect_true(rate >= RATE_TARGET && register_rate >= RATE_TARGET, $sformatf(
                  "%s: replay rate %0.4f, RCV_RECORDS over RCV_CYCLES %0.4f, below %0.2f",
                  name,
                  rate,
                  register_rate,
                  RATE_TARGET
                  ));
  endtask

  task automatic test_rate();
    measure_rate("replay rate, full pages with a segment, every LPA of the test geometry",
                 "_dense_lpas", 24, RECORDS_SEG, RECORDS_SEG, 1, 0, 0, 0);
    measure_rate("replay rate, full pages with a segment", "", 24, RECORDS_SEG, RECORDS_SEG, 1, 256,
                 0, 1);
    measure_rate("replay rate, full pages without a segment", "_full", 24, RECORDS_FULL,
                 RECORDS_FULL, 0, 256, 0, 1);
    measure_rate("replay rate, pages of 230 to 310 records, slow flash", "_part_slow_flash", 24,
                 230, 310, 0, 256, 0, 0);
    measure_rate("replay rate, pages of 230 to 310 records", "_part", 96, 230, 310, 0, 256, 60, 1);
    measure_rate("replay rate, pages of 60 records", "_60", 96, 60, 60, 0, 256, 60, 1);
    measure_rate("replay rate, pages of 20 records", "_20", 96, 20, 20, 0, 256, 60, 1);
    // every page with a segment, whose copy into the map bounds the rate
    measure_rate("replay rate, pages of 230 to 310 records with a segment", "_part_segments", 96,
                 230, 310, 1, 256, 60, 0);
    measure_rate("replay rate, pages of 60 records with a segment", "_60_segments", 96, 60, 60, 1,
                 256, 60, 0);
    measure_rate("replay rate, pages of 20 records with a segment", "_20_segments", 96, 20, 20, 1,
                 256, 60, 0);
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
    stage_base = '0;
    ready_percent = 100;
    map_ready_percent = 100;
    dram_latency_min = 1;
    dram_latency_max = 2;
    flash_latency_min = 10;
    flash_latency_max = 20;
    blk_ready_percent = 100;
    init_delay = 2;
    w_turn = 0;
    crc_init();
    begin
      beat_t check[];
      check = new[1];
      check[0] = '0;
      check[0][71:0] = 72'h39_38_37_36_35_34_33_32_31;
      expect_true(crc_range(check, 0, 9) == 32'hE306_9283, "reference crc of 123456789");
    end
    test_basic();
    test_torn();
    test_damage();
    test_rewrites();
    test_stale_mount();
    test_summary_counts();
    test_anchors();
    test_failures();
    test_second_cut();
    test_reset_mid_mount();
    test_rate();
    $display("PASS tb_rcv_mount: %0d checks in %0d cycles", checks, cycle);
    $finish;
  end

endmodule
