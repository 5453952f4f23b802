module ppl_jrnl
  import ppl_jrnl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t,
    parameter type delta_t = ppl_pkg::delta_t,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t,
    parameter type summary_t = ppl_pkg::summary_entry_t,
    parameter int unsigned DELTA_CREDITS = 64,
    parameter int unsigned IDLE_CLOSE = 4096,
    localparam int unsigned LOG_SBS = Cfg.log_sb_count,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // registers
    input logic [SNAP_INTERVAL_W-1:0] snap_interval,
    input logic [LOG_PAGES_W-1:0] log_reserve,
    input logic [ppl_pkg::AXI_ADDR_W-1:0] map_base,
    input ppl_pkg::unit_addr_t log_base,
    input ppl_pkg::unit_addr_t pad_addr,

    // start of the log after format or mount
    input logic resume_valid,
    input logic resume_format,
    input page_no_t resume_page_no,
    input ppl_pkg::seq_t resume_seq,
    input logic [MOUNT_W-1:0] resume_mount,
    input flash_pos_t resume_position,
    input page_no_t resume_start_page_no,
    input ppl_pkg::seq_t resume_start_seq,
    input flash_pos_t resume_start_position,
    input ppl_pkg::seq_t resume_anchor_no,
    input logic [PAIR_W-1:0] resume_anchor_pair,
    input logic [ppl_pkg::PAGE_W-1:0] resume_anchor_page,
    input die_mask_t resume_anchor_bad,
    input die_mask_t [LOG_SBS-1:0] resume_log_bad,
    input die_mask_t [LOG_SBS-1:0] resume_lap_bad,
    output logic running,
    output logic anchor_durable,

    // pages a mount replays, in page order, before the log runs
    input logic track_valid,
    input logic track_first,
    input page_no_t track_page_no,
    input ppl_pkg::seq_t track_first_seq,
    input flash_pos_t track_position,
    input logic track_has_segment,
    input logic [ppl_pkg::SEG_W-1:0] track_segment,
    input logic track_summary,

    // staging access for recovery while the log is not running
    input logic stage_en,
    input logic stage_write,
    input logic stage_bank,
    input logic [STAGE_ADDR_W-1:0] stage_addr,
    input beat_t stage_wr_data,
    input logic stage_rd_en,
    input logic stage_rd_bank,
    input logic [STAGE_ADDR_W-1:0] stage_rd_addr,
    output beat_t stage_rd_data,

    // records
    input logic delta_valid,
    input delta_t delta,
    output logic delta_credit,
    input logic bevt_valid,
    output logic bevt_ready,
    input blk_evt_t bevt,

    // DRAM, client 1
    output axi_req_t dram_req,
    input  axi_rsp_t dram_rsp,

    // flash scheduler
    output logic fop_req_valid,
    input logic fop_req_ready,
    output logic [DataW-1:0] fop_req_data,
    output logic fop_req_last,
    output logic [CLASS_W-1:0] fop_req_cls,
    input logic fop_sts_valid,
    input logic [DataW-1:0] fop_sts_data,
    input logic fop_sts_last,

    // segment lock
    output logic lock_req_valid,
    output logic [ppl_pkg::SEG_W-1:0] lock_req_seg,
    input logic lock_granted,
    output logic lock_release,
    input logic snap_stop,

    // durable values of slots for snapshots
    output logic snap_dur_rd_valid,
    output ppl_pkg::slot_t snap_dur_rd_slot,
    input ppl_pkg::entry_t snap_dur_rd_data,

    // block manager
    output logic sum_rd_valid,
    input logic sum_rd_ready,
    output logic [ppl_pkg::SB_W-1:0] sum_rd_sb,
    input logic sum_rd_rsp_valid,
    input summary_t sum_rd_rsp,
    output logic log_erase_valid,
    input logic log_erase_ready,
    output logic [ppl_pkg::SB_W-1:0] log_erase_sb,
    output die_mask_t log_erase_dies,
    input logic log_erase_done,
    input die_mask_t log_erase_failed,
    input logic [ppl_pkg::SB_W-1:0] dump_sb,

    // durable state
    output ppl_pkg::seq_t durable_seq,
    output logic durable_valid,
    output ppl_pkg::seq_t cur_seq,
    output page_no_t next_page_no,
    output logic [MOUNT_W-1:0] mount_no,
    output logic hold_log,
    output logic hold_relocation,
    output logic [LOG_PAGES_W-1:0] log_free,
    output logic fatal,

    // dump
    input logic dump_active,
    input logic flush_req,
    output logic flush_done,
    input logic summary_req,
    output logic summary_done,
    input logic commit_req,
    input logic commit_summary,
    input logic [REASON_W-1:0] commit_reason,
    output logic commit_done,

    // energy and counters
    output logic   nrg_rec_valid,
    output logic   nrg_page_valid,
    output count_t nrg_page_records,
    output logic   evt_page_ok,
    output logic   evt_rewrite,
    output logic   evt_snapshot
);

  localparam int unsigned INDEX_W = clog2_min1(LOG_SBS);

  // the log holds a round of snapshots, its records at the reset interval, a superblock and the reserve
  if (ppl_pkg::log_snap_interval_max(Cfg) < ppl_pkg::SNAP_INTERVAL_RESET) begin : g_log_too_short
    $error(
        "the log superblocks cannot hold a checkpoint round, its records, a log superblock and the reserve"
    );
  end

  // register values, held in flops here so no path starts at the register block
  logic [SNAP_INTERVAL_W-1:0] snap_interval_q;
  logic [LOG_PAGES_W-1:0] log_reserve_q;
  logic [ppl_pkg::AXI_ADDR_W-1:0] map_base_q;
  ppl_pkg::unit_addr_t log_base_q;
  ppl_pkg::unit_addr_t pad_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_interval_q <= '0;
      log_reserve_q <= '0;
      map_base_q <= '0;
      log_base_q <= '0;
      pad_addr_q <= '0;
    end else begin
      snap_interval_q <= snap_interval;
      log_reserve_q <= log_reserve;
      map_base_q <= map_base;
      log_base_q <= log_base;
      pad_addr_q <= pad_addr;
    end
  end

  // statuses from the scheduler are registered before they are routed
  logic sts_valid_q;
  logic [DataW-1:0] sts_data_q;
  logic sts_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_valid_q <= 1'b0;
      sts_data_q  <= '0;
      sts_last_q  <= 1'b0;
    end else begin
      sts_valid_q <= fop_sts_valid;
      sts_last_q  <= fop_sts_last;
      if (fop_sts_valid) begin
        sts_data_q <= fop_sts_data;
      end
    end
  end

  function automatic log_pos_t to_log_pos(flash_pos_t value);
    log_pos_t result;
    result.index = value.sb - ppl_pkg::SB_W'(Cfg.log_sb_first);
    result.page  = value.page;
    result.die   = value.die;
    return result;
  endfunction

  // Resume values are held in registers, and the sequence before the first one is taken over two
  // cycles, low half first, before the units start.
  logic [2:0] start_pipe_q;
  logic start;
  logic format_q;
  page_no_t page_no_q;
  ppl_pkg::seq_t seq_q;
  ppl_pkg::seq_t last_seq_q;
  logic borrow_q;
  logic [MOUNT_W-1:0] mount_q;
  log_pos_t pos_q;
  page_no_t replay_page_no_q;
  ppl_pkg::seq_t replay_seq_q;
  log_pos_t replay_pos_q;
  ppl_pkg::seq_t anchor_no_q;
  logic [PAIR_W-1:0] anchor_pair_q;
  logic [ppl_pkg::PAGE_W-1:0] anchor_page_q;
  die_mask_t anchor_bad_q;
  die_mask_t [LOG_SBS-1:0] log_bad_q;
  die_mask_t [LOG_SBS-1:0] lap_bad_q;
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pipe_q <= '0;
      format_q <= 1'b0;
      page_no_q <= '0;
      seq_q <= '0;
      last_seq_q <= '0;
      borrow_q <= 1'b0;
      mount_q <= '0;
      pos_q <= '0;
      replay_page_no_q <= '0;
      replay_seq_q <= '0;
      replay_pos_q <= '0;
      anchor_no_q <= '0;
      anchor_pair_q <= '0;
      anchor_page_q <= '0;
      anchor_bad_q <= '0;
      log_bad_q <= '0;
      lap_bad_q <= '0;
      running_q <= 1'b0;
    end else begin
      start_pipe_q <= {start_pipe_q[1:0], resume_valid && !running_q && (start_pipe_q == '0)};
      if (resume_valid && !running_q && (start_pipe_q == '0)) begin
        format_q <= resume_format;
        page_no_q <= resume_page_no;
        seq_q <= resume_seq;
        mount_q <= resume_mount;
        pos_q <= to_log_pos(resume_position);
        replay_page_no_q <= resume_start_page_no;
        replay_seq_q <= resume_start_seq;
        replay_pos_q <= to_log_pos(resume_start_position);
        anchor_no_q <= resume_anchor_no;
        anchor_pair_q <= resume_anchor_pair;
        anchor_page_q <= resume_anchor_page;
        anchor_bad_q <= resume_anchor_bad;
        log_bad_q <= resume_log_bad;
        lap_bad_q <= resume_lap_bad;
      end
      if (start_pipe_q[0]) begin
        last_seq_q[SEQ_HALF_W-1:0] <= seq_q[SEQ_HALF_W-1:0] - 1'b1;
        borrow_q <= seq_q[SEQ_HALF_W-1:0] == '0;
      end
      if (start_pipe_q[1]) begin
        last_seq_q[ppl_pkg::SEQ_W-1:SEQ_HALF_W] <= seq_q[ppl_pkg::SEQ_W-1:SEQ_HALF_W] - SEQ_HALF_W'(borrow_q);
      end
      if (start) begin
        running_q <= 1'b1;
      end
    end
  end

  assign start = start_pipe_q[2];
  assign running = running_q;
  assign mount_no = mount_q;

  // records into staging
  logic open_valid;
  logic open_bank;
  logic open_seg;
  logic switch_page;
  count_t open_count;
  logic open_full;
  logic seg_fits;
  logic rec_taken;
  ppl_pkg::seq_t next_seq;
  ppl_pkg::seq_t open_first_seq;
  ppl_pkg::seq_t open_prev_last_seq;
  logic closed_valid;
  count_t closed_count;
  ppl_pkg::seq_t closed_first_seq;
  ppl_pkg::seq_t closed_last_seq;
  logic stage_wr_en;
  logic stage_wr_bank;
  logic [STAGE_ADDR_W-1:0] stage_wr_addr;
  beat_t stage_wr_beat;
  logic evt_bad_valid;
  logic [ppl_pkg::SB_W-1:0] evt_bad_sb;
  logic [ppl_pkg::DIE_W-1:0] evt_bad_die;

  ppl_jrnl_intake #(
      .Cfg(Cfg),
      .delta_t(delta_t),
      .blk_evt_t(blk_evt_t),
      .DELTA_CREDITS(DELTA_CREDITS)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_seq(seq_q),
      .start_last_seq(last_seq_q),
      .delta_valid(delta_valid),
      .delta(delta),
      .delta_credit(delta_credit),
      .bevt_valid(bevt_valid),
      .bevt_ready(bevt_ready),
      .bevt(bevt),
      .open_valid(open_valid),
      .open_bank(open_bank),
      .open_seg(open_seg),
      .switch_page(switch_page),
      .count(open_count),
      .full(open_full),
      .seg_fits(seg_fits),
      .rec_taken(rec_taken),
      .next_seq(next_seq),
      .last_seq(cur_seq),
      .open_first_seq(open_first_seq),
      .open_prev_last_seq(open_prev_last_seq),
      .closed_valid(closed_valid),
      .closed_count(closed_count),
      .closed_first_seq(closed_first_seq),
      .closed_last_seq(closed_last_seq),
      .stage_wr_en(stage_wr_en),
      .stage_wr_bank(stage_wr_bank),
      .stage_wr_addr(stage_wr_addr),
      .stage_wr_data(stage_wr_beat),
      .evt_bad_valid(evt_bad_valid),
      .evt_bad_sb(evt_bad_sb),
      .evt_bad_die(evt_bad_die),
      .nrg_rec_valid(nrg_rec_valid)
  );

  // staging banks
  logic [BANKS-1:0] bank_rd_en;
  logic [BANKS-1:0][STAGE_ADDR_W-1:0] bank_rd_addr;
  beat_t [BANKS-1:0] bank_rd_data;

  ppl_jrnl_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .running(running_q),
      .wr_en(stage_wr_en),
      .wr_bank(stage_wr_bank),
      .wr_addr(stage_wr_addr),
      .wr_data(stage_wr_beat),
      .rd_en(bank_rd_en),
      .rd_addr(bank_rd_addr),
      .rd_data(bank_rd_data),
      .ext_en(stage_en),
      .ext_write(stage_write),
      .ext_bank(stage_bank),
      .ext_addr(stage_addr),
      .ext_wr_data(stage_wr_data),
      .ext_rd_en(stage_rd_en),
      .ext_rd_bank(stage_rd_bank),
      .ext_rd_addr(stage_rd_addr),
      .ext_rd_data(stage_rd_data)
  );

  // page sequencing
  logic [LANES-1:0] job_valid;
  page_info_t [LANES-1:0] job_info;
  logic [BANKS-1:0] seg_open_valid;
  buf_t seg_open_buf;
  ppl_pkg::commit_rec_t commit_rec;
  logic [LANES-1:0] lane_done;
  page_info_t [LANES-1:0] lane_info;
  logic snap_start_valid;
  logic [ppl_pkg::SEG_W-1:0] snap_start_seg;
  logic snap_start_lane;
  logic snap_busy;
  page_no_t page_limit;
  page_no_t durable_page;
  page_no_t issue_page_no;
  logic [$clog2(LOG_BUFFERS + 1)-1:0] rewrites_waiting;
  logic snap_hold;
  logic [LOG_PAGES_W-1:0] dump_pages_q;
  logic snaps_wanted;
  logic summary_wanted;
  logic [LOG_PAGES_W-1:0] unsnapped;
  logic [ppl_pkg::SEG_W-1:0] resume_segment;

  // Pages a dump could still need: those numbered without a position, rewrites, the pages of
  // records still to come, the summary and the commit page. The records of an unnumbered open page
  // start the part-full page that the records still to come already count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_pages_q <= '0;
    end else begin
      dump_pages_q <= LOG_PAGES_W'(next_page_no - issue_page_no) + LOG_PAGES_W'(rewrites_waiting) +
          LOG_PAGES_W'(dump_record_pages(Cfg) + 2);
    end
  end

  // After a fatal error no snapshot reads the map again before reset. A read of the entry that
  // failed would be the log writer's own DRAM error and stop the log, which the dump still needs.
  logic snap_stop_q;
  logic snap_withdraw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_stop_q <= 1'b0;
    end else if (snap_stop) begin
      snap_stop_q <= 1'b1;
    end
  end

  ppl_jrnl_pager #(
      .Cfg(Cfg),
      .IDLE_CLOSE(IDLE_CLOSE)
  ) u_pager (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_page_no(page_no_q),
      .start_segment(format_q ? '0 : resume_segment),
      .dump_active(dump_active),
      .snap_interval(snap_interval_q),
      .mount(mount_q),
      .dump_sb(dump_sb),
      .log_short(hold_log),
      .snap_hold(snap_hold),
      .snaps_wanted(snaps_wanted),
      .summary_wanted(summary_wanted),
      .open_valid(open_valid),
      .open_bank(open_bank),
      .open_seg(open_seg),
      .switch_page(switch_page),
      .count(open_count),
      .full(open_full),
      .seg_fits(seg_fits),
      .rec_taken(rec_taken),
      .open_first_seq(open_first_seq),
      .open_prev_last_seq(open_prev_last_seq),
      .closed_valid(closed_valid),
      .closed_count(closed_count),
      .closed_first_seq(closed_first_seq),
      .closed_last_seq(closed_last_seq),
      .bevt_valid(bevt_valid),
      .job_valid(job_valid),
      .job_info(job_info),
      .seg_open_valid(seg_open_valid),
      .seg_open_buf(seg_open_buf),
      .commit_rec(commit_rec),
      .lane_done(lane_done),
      .snap_start_valid(snap_start_valid),
      .snap_start_seg(snap_start_seg),
      .snap_start_lane(snap_start_lane),
      .snap_busy(snap_busy),
      .snap_stop(snap_stop_q),
      .page_limit(page_limit),
      .durable_page(durable_page),
      .next_page_no(next_page_no),
      .flush_req(flush_req),
      .flush_done(flush_done),
      .summary_req(summary_req),
      .summary_done(summary_done),
      .commit_req(commit_req),
      .commit_summary(commit_summary),
      .commit_reason(commit_reason),
      .commit_done(commit_done)
  );

  // snapshots
  logic snap_valid;
  logic snap_ready;
  beat_t snap_data;
  logic snap_lane;
  ppl_pkg::seq_t snap_seq;
  logic snap_error;
  logic snap_ar_valid;
  ppl_pkg::axi_ax_t snap_ar;
  logic snap_r_ready;
  logic read_error;

  ppl_jrnl_snap #(
      .Cfg(Cfg)
  ) u_snap (
      .clk(clk),
      .rst_n(rst_n),
      .map_base(map_base_q),
      .next_seq(next_seq),
      .start_valid(snap_start_valid),
      .start_seg(snap_start_seg),
      .start_lane(snap_start_lane),
      .stop(snap_stop_q),
      .busy(snap_busy),
      .withdraw(snap_withdraw),
      .evt_snapshot(evt_snapshot),
      .lock_req_valid(lock_req_valid),
      .lock_req_seg(lock_req_seg),
      .lock_granted(lock_granted),
      .lock_release(lock_release),
      .snap_dur_rd_valid(snap_dur_rd_valid),
      .snap_dur_rd_slot(snap_dur_rd_slot),
      .snap_dur_rd_data(snap_dur_rd_data),
      .ar_valid(snap_ar_valid),
      .ar_ready(dram_rsp.ar_ready),
      .ar(snap_ar),
      .r_valid(dram_rsp.r_valid),
      .r_ready(snap_r_ready),
      .r(dram_rsp.r),
      .dram_error(read_error),
      .out_valid(snap_valid),
      .out_ready(snap_ready),
      .out_data(snap_data),
      .out_lane(snap_lane),
      .out_seq(snap_seq),
      .out_error(snap_error)
  );


  // summary entries for the summary lane
  logic  sum_start;
  logic  sum_valid;
  logic  sum_ready;
  beat_t sum_data;

  ppl_jrnl_sumrd #(
      .Cfg(Cfg),
      .summary_t(summary_t)
  ) u_sumrd (
      .clk(clk),
      .rst_n(rst_n),
      .start(sum_start),
      .sum_rd_valid(sum_rd_valid),
      .sum_rd_ready(sum_rd_ready),
      .sum_rd_sb(sum_rd_sb),
      .sum_rd_rsp_valid(sum_rd_rsp_valid),
      .sum_rd_rsp(sum_rd_rsp),
      .out_valid(sum_valid),
      .out_ready(sum_ready),
      .out_data(sum_data)
  );

  // assembly lanes
  logic [WRITE_SOURCES-1:0] burst_req;
  logic [WRITE_SOURCES-1:0][ppl_pkg::AXI_ADDR_W-1:0] burst_addr;
  logic [WRITE_SOURCES-1:0] burst_gnt;
  logic [WRITE_SOURCES-1:0] src_w_valid;
  logic [WRITE_SOURCES-1:0] src_w_ready;
  beat_t [WRITE_SOURCES-1:0] src_w_data;
  logic [WRITE_SOURCES-1:0] b_done;
  logic [LANES-1:0] lane_seg_ready;
  logic [LANES-1:0] lane_sum_start;
  logic [LANES-1:0] lane_sum_ready;
  // the summary lane never reads staging, so its read port is left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] lane_stage_rd_en;
  logic [LANES-1:0][STAGE_ADDR_W-1:0] lane_stage_rd_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam bit STAGED = l < BANKS;

    ppl_jrnl_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .log_base(log_base_q),
        .mount(mount_q),
        .seg_open_valid(STAGED ? seg_open_valid[l%BANKS] : 1'b0),
        .seg_open_buf(seg_open_buf),
        .job_valid(job_valid[l]),
        .job_info(job_info[l]),
        .seg_valid(STAGED && snap_valid && (snap_lane == 1'(l))),
        .seg_ready(lane_seg_ready[l]),
        .seg_data(snap_data),
        .seg_seq(snap_seq),
        .seg_error(snap_error),
        .seg_withdraw(STAGED && snap_withdraw && (snap_lane == 1'(l))),
        .stage_rd_en(lane_stage_rd_en[l]),
        .stage_rd_addr(lane_stage_rd_addr[l]),
        .stage_rd_data(bank_rd_data[l%BANKS]),
        .sum_start(lane_sum_start[l]),
        .sum_valid(!STAGED && sum_valid),
        .sum_ready(lane_sum_ready[l]),
        .sum_data(sum_data),
        .commit_rec(commit_rec),
        .burst_req(burst_req[l]),
        .burst_addr(burst_addr[l]),
        .burst_gnt(burst_gnt[l]),
        .w_valid(src_w_valid[l]),
        .w_ready(src_w_ready[l]),
        .w_data(src_w_data[l]),
        .b_done(b_done[l]),
        .done(lane_done[l]),
        .done_info(lane_info[l])
    );
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_read
    assign bank_rd_en[b]   = lane_stage_rd_en[b];
    assign bank_rd_addr[b] = lane_stage_rd_addr[b];
  end

  assign snap_ready = lane_seg_ready[LANE_W'(snap_lane)];
  assign sum_start  = lane_sum_start[SUMMARY_LANE];
  assign sum_ready  = lane_sum_ready[SUMMARY_LANE];

  // page buffer writes
  logic write_error;
  logic write_aw_valid;
  ppl_pkg::axi_ax_t write_aw;
  logic write_w_valid;
  ppl_pkg::axi_w_t write_w;
  logic write_b_ready;

  ppl_jrnl_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .burst_req(burst_req),
      .burst_addr(burst_addr),
      .burst_gnt(burst_gnt),
      .src_w_valid(src_w_valid),
      .src_w_ready(src_w_ready),
      .src_w_data(src_w_data),
      .b_done(b_done),
      .aw_valid(write_aw_valid),
      .aw_ready(dram_rsp.aw_ready),
      .aw(write_aw),
      .w_valid(write_w_valid),
      .w_ready(dram_rsp.w_ready),
      .w(write_w),
      .b_valid(dram_rsp.b_valid),
      .b_ready(write_b_ready),
      .b(dram_rsp.b),
      .dram_error(write_error)
  );

  // response readies rise at the first edge after reset, so nothing transfers in reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_comb begin
    dram_req = '0;
    dram_req.aw = write_aw;
    dram_req.aw_valid = write_aw_valid;
    dram_req.w = write_w;
    dram_req.w_valid = write_w_valid;
    dram_req.b_ready = write_b_ready && live_q;
    dram_req.ar = snap_ar;
    dram_req.ar_valid = snap_ar_valid;
    dram_req.r_ready = snap_r_ready && live_q;
  end

  // log positions and space
  log_pos_t pos;
  logic pos_valid;
  logic pos_take;
  logic fail_valid;
  // a failed page marks its die bad in its superblock, whatever the page
  /* verilator lint_off UNUSEDSIGNAL */
  log_pos_t fail_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  die_mask_t [LOG_SBS-1:0] log_bad;
  logic log_bad_changed;
  die_mask_t [LOG_SBS-1:0] known_bad;
  logic known_bad_grew;
  logic anchored_valid;
  logic [INDEX_W-1:0] anchored_index;
  logic space_erase_valid;
  logic space_erase_ready;
  logic [ppl_pkg::SB_W-1:0] space_erase_sb;
  logic space_erase_done;

  ppl_jrnl_space #(
      .Cfg(Cfg)
  ) u_space (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_format(format_q),
      .start_pos(pos_q),
      .start_anchored(replay_pos_q.index[INDEX_W-1:0]),
      .start_bad(log_bad_q),
      .start_lap_bad(lap_bad_q),
      .dump_active(dump_active),
      .pos(pos),
      .pos_valid(pos_valid),
      .pos_take(pos_take),
      .fail_valid(fail_valid),
      .fail_index(fail_pos.index),
      .fail_die(fail_pos.die),
      .evt_bad_valid(evt_bad_valid),
      .evt_bad_sb(evt_bad_sb),
      .evt_bad_die(evt_bad_die),
      .lap_dies(log_bad),
      .lap_changed(log_bad_changed),
      .bad_dies(known_bad),
      .bad_grew(known_bad_grew),
      .anchored_valid(anchored_valid),
      .anchored_index(anchored_index),
      .erase_valid(space_erase_valid),
      .erase_ready(space_erase_ready),
      .erase_sb(space_erase_sb),
      .erase_done(space_erase_done),
      .erase_failed(log_erase_failed),
      .log_reserve(log_reserve_q),
      .unsnapped(unsnapped),
      .dump_pages(dump_pages_q),
      .log_free(log_free),
      .hold_log(hold_log),
      .hold_relocation(hold_relocation),
      .snap_hold(snap_hold)
  );

  // programs and the durable sequence
  logic anc_req_valid;
  logic anc_req_ready;
  logic [ppl_pkg::DIE_W-1:0] anc_req_die;
  logic [ppl_pkg::PAGE_W-1:0] anc_req_page;
  logic anc_req_mirror;
  logic anc_sts_valid;
  logic anc_sts_mirror;
  logic anc_sts_ok;
  logic front_valid;
  page_no_t front_page_no;
  ppl_pkg::seq_t front_first_seq;
  log_pos_t front_pos;
  logic front_has_segment;
  logic [ppl_pkg::SEG_W-1:0] front_segment;
  logic front_summary;
  logic [INDEX_W-1:0] pending_index;
  logic prog_fatal;
  logic dram_error_q;

  ppl_jrnl_prog #(
      .Cfg(Cfg)
  ) u_prog (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_page_no(page_no_q),
      .start_last_seq(last_seq_q),
      .log_base(log_base_q),
      .pad_addr(pad_addr_q),
      .halt(dram_error_q),
      .asm_valid(lane_done),
      .asm_info(lane_info),
      .pos(pos),
      .pos_valid(pos_valid),
      .pos_take(pos_take),
      .fail_valid(fail_valid),
      .fail_pos(fail_pos),
      .anc_req_valid(anc_req_valid),
      .anc_req_ready(anc_req_ready),
      .anc_req_die(anc_req_die),
      .anc_req_page(anc_req_page),
      .anc_req_mirror(anc_req_mirror),
      .anc_sts_valid(anc_sts_valid),
      .anc_sts_mirror(anc_sts_mirror),
      .anc_sts_ok(anc_sts_ok),
      .fop_req_valid(fop_req_valid),
      .fop_req_ready(fop_req_ready),
      .fop_req_data(fop_req_data),
      .fop_req_last(fop_req_last),
      .fop_req_cls(fop_req_cls),
      .fop_sts_valid(sts_valid_q),
      .fop_sts_data(sts_data_q),
      .fop_sts_last(sts_last_q),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .durable_page(durable_page),
      .page_limit(page_limit),
      .issue_page_no(issue_page_no),
      .rewrites_waiting(rewrites_waiting),
      .front_valid(front_valid),
      .front_page_no(front_page_no),
      .front_first_seq(front_first_seq),
      .front_pos(front_pos),
      .front_has_segment(front_has_segment),
      .front_segment(front_segment),
      .front_summary(front_summary),
      .pending_index(pending_index),
      .fatal(prog_fatal),
      .evt_page_ok(evt_page_ok),
      .evt_rewrite(evt_rewrite),
      .nrg_page_valid(nrg_page_valid),
      .nrg_page_records(nrg_page_records)
  );

  // replay start: replayed pages before the log runs, then durable pages
  logic track_q;
  logic track_init;
  page_no_t track_page_no_q;
  ppl_pkg::seq_t track_first_seq_q;
  log_pos_t track_pos_q;
  logic track_has_segment_q;
  logic [ppl_pkg::SEG_W-1:0] track_segment_q;
  logic track_summary_q;
  logic feed_valid;
  logic replay_valid;
  page_no_t replay_page_no;
  ppl_pkg::seq_t replay_seq;
  log_pos_t replay_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
      track_page_no_q <= '0;
      track_first_seq_q <= '0;
      track_pos_q <= '0;
      track_has_segment_q <= 1'b0;
      track_segment_q <= '0;
      track_summary_q <= 1'b0;
    end else begin
      track_q <= track_valid && !running_q;
      if (track_valid) begin
        track_page_no_q <= track_page_no;
        track_first_seq_q <= track_first_seq;
        track_pos_q <= to_log_pos(track_position);
        track_has_segment_q <= track_has_segment;
        track_segment_q <= track_segment;
        track_summary_q <= track_summary;
      end
    end
  end

  assign track_init = (track_valid && track_first && !running_q) || (start && format_q);
  assign feed_valid = running_q ? front_valid : track_q;

  ppl_jrnl_start #(
      .Cfg(Cfg)
  ) u_start (
      .clk(clk),
      .rst_n(rst_n),
      .init(track_init),
      .feed_valid(feed_valid),
      .feed_page_no(running_q ? front_page_no : track_page_no_q),
      .feed_first_seq(running_q ? front_first_seq : track_first_seq_q),
      .feed_pos(running_q ? front_pos : track_pos_q),
      .feed_has_segment(running_q ? front_has_segment : track_has_segment_q),
      .feed_segment(running_q ? front_segment : track_segment_q),
      .feed_summary(running_q ? front_summary : track_summary_q),
      .announce(start && !format_q),
      .live(running_q),
      .pending_index(pending_index),
      .replay_valid(replay_valid),
      .replay_page_no(replay_page_no),
      .replay_seq(replay_seq),
      .replay_pos(replay_pos),
      .snaps_wanted(snaps_wanted),
      .summary_wanted(summary_wanted),
      .unsnapped(unsnapped),
      .next_segment(resume_segment)
  );

  // anchors
  logic anchor_erase_valid;
  logic anchor_erase_ready;
  die_mask_t anchor_erase_dies;
  logic anchor_erase_done;
  logic anchor_stuck;

  ppl_jrnl_anchor #(
      .Cfg(Cfg)
  ) u_anchor (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_format(format_q),
      .start_anchor_no(anchor_no_q),
      .start_pair(anchor_pair_q),
      .start_page(anchor_page_q),
      .start_bad(anchor_bad_q),
      .start_replay_page_no(replay_page_no_q),
      .start_replay_seq(replay_seq_q),
      .start_replay_pos(replay_pos_q),
      .log_base(log_base_q),
      .mount(mount_q),
      .dump_sb(dump_sb),
      .dump_active(dump_active),
      .log_bad(log_bad),
      .log_bad_changed(log_bad_changed),
      .known_bad(known_bad),
      .known_bad_grew(known_bad_grew),
      .evt_bad_valid(evt_bad_valid),
      .evt_bad_sb(evt_bad_sb),
      .evt_bad_die(evt_bad_die),
      .replay_valid(replay_valid),
      .replay_page_no(replay_page_no),
      .replay_seq(replay_seq),
      .replay_pos(replay_pos),
      .req_valid(anc_req_valid),
      .req_ready(anc_req_ready),
      .req_die(anc_req_die),
      .req_page(anc_req_page),
      .req_mirror(anc_req_mirror),
      .sts_valid(anc_sts_valid),
      .sts_mirror(anc_sts_mirror),
      .sts_ok(anc_sts_ok),
      .erase_valid(anchor_erase_valid),
      .erase_ready(anchor_erase_ready),
      .erase_dies(anchor_erase_dies),
      .erase_done(anchor_erase_done),
      .erase_failed(log_erase_failed),
      .burst_req(burst_req[ANCHOR_SOURCE]),
      .burst_addr(burst_addr[ANCHOR_SOURCE]),
      .burst_gnt(burst_gnt[ANCHOR_SOURCE]),
      .w_valid(src_w_valid[ANCHOR_SOURCE]),
      .w_ready(src_w_ready[ANCHOR_SOURCE]),
      .w_data(src_w_data[ANCHOR_SOURCE]),
      .b_done(b_done[ANCHOR_SOURCE]),
      .anchored_valid(anchored_valid),
      .anchored_index(anchored_index),
      .durable(anchor_durable),
      .stuck(anchor_stuck)
  );

  // erases through the block manager, one at a time
  logic erase_busy_q;
  logic erase_owner_q;
  logic erase_pick_anchor;

  assign erase_pick_anchor = anchor_erase_valid;
  assign log_erase_valid = !erase_busy_q && (anchor_erase_valid || space_erase_valid);
  assign log_erase_sb = erase_pick_anchor ? '0 : space_erase_sb;
  assign log_erase_dies = erase_pick_anchor ? anchor_erase_dies : present_dies(Cfg);
  assign anchor_erase_ready = !erase_busy_q && log_erase_ready;
  assign space_erase_ready = !erase_busy_q && log_erase_ready && !anchor_erase_valid;
  assign anchor_erase_done = log_erase_done && erase_owner_q;
  assign space_erase_done = log_erase_done && !erase_owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_busy_q  <= 1'b0;
      erase_owner_q <= 1'b0;
    end else begin
      if (log_erase_valid && log_erase_ready) begin
        erase_busy_q  <= 1'b1;
        erase_owner_q <= erase_pick_anchor;
      end else if (log_erase_done) begin
        erase_busy_q <= 1'b0;
      end
    end
  end

  // fatal conditions of the log writer
  // A DRAM error stops every later program, so a page buffer that may hold wrong data is never programmed.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_error_q <= 1'b0;
    end else if (read_error || write_error) begin
      dram_error_q <= 1'b1;
    end
  end

  assign fatal = prog_fatal || dram_error_q || anchor_stuck;

  // Once the log has had room since its start, a stop always finds positions for every page it
  // writes. Right after a mount the erased space may still be short of that.
  logic room_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_seen_q <= 1'b0;
    end else if (start) begin
      room_seen_q <= 1'b0;
    end else if (running_q && !hold_log) begin
      room_seen_q <= 1'b1;
    end
  end

  a_dump_finds_room :
  assert property (@(posedge clk) disable iff (!rst_n) room_seen_q && dump_active && !$past(
      dump_active
  ) |-> log_free >= dump_pages_q);
  a_erase_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) log_erase_done |-> erase_busy_q);
  a_erase_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_erase_valid && !log_erase_ready |=> log_erase_valid || dump_active);
  a_records_only_running :
  assert property (@(posedge clk) disable iff (!rst_n) delta_valid || (bevt_valid && bevt_ready) |-> running_q);
  // recovery may hold resume_valid until it sees running, so one cycle of overlap is allowed
  a_resume_once :
  assert property (@(posedge clk) disable iff (!rst_n) resume_valid && running_q |-> !$past(
      running_q
  ));

endmodule
