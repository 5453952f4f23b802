module ppl_rcv
  import ppl_rcv_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    parameter type summary_t = ppl_pkg::summary_entry_t,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t,
    localparam int unsigned LOG_SBS = Cfg.log_sb_count,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // commands and state
    input logic format_req,
    input logic mount_req,
    input logic pf_latched,
    input logic fatal,
    input logic nothing_owed,
    input ppl_pkg::unit_addr_t map_base,
    input ppl_pkg::unit_addr_t stage_base,
    output logic mounted,
    output logic formatting,
    output logic mounting,
    output logic mount_failed,
    output rcv_state_e rcv_state,
    output rcv_error_e rcv_error,
    output logic rcv_summary_counts,
    output logic [31:0] rcv_pages,
    output logic [31:0] rcv_records,
    output logic [31:0] rcv_cycles,
    output logic dram_error,

    // DRAM, client 3
    output axi_req_t dram_req,
    input  axi_rsp_t dram_rsp,

    // flash scheduler
    output logic rcv_req_valid,
    input logic rcv_req_ready,
    output logic [DataW-1:0] rcv_req_data,
    output logic rcv_req_last,
    output logic [2:0] rcv_req_cls,
    input logic rcv_sts_valid,
    input logic [DataW-1:0] rcv_sts_data,
    input logic rcv_sts_last,

    // staging SRAM of the log writer: writes on one bank while the other is read
    output logic stage_en,
    output logic stage_write,
    output logic stage_bank,
    output logic [PAGE_BEAT_W-1:0] stage_addr,
    output logic [ppl_pkg::AXI_DATA_W-1:0] stage_wr_data,
    output logic stage_rd_en,
    output logic stage_rd_bank,
    output logic [PAGE_BEAT_W-1:0] stage_rd_addr,
    input logic [ppl_pkg::AXI_DATA_W-1:0] stage_rd_data,

    // replay writes
    output logic rq_valid,
    input logic rq_ready,
    output map_req_t rq_req,
    input logic map_rsp_valid,
    input map_rsp_t map_rsp,
    input logic replay_written,

    // block manager
    output logic blk_init_start,
    input logic blk_init_done,
    output logic blk_dump_log,
    input logic blk_dump_sb_valid,
    output logic blk_close_start,
    input logic blk_close_done,
    output logic sum_wr_valid,
    input logic sum_wr_ready,
    output logic [ppl_pkg::SB_W-1:0] sum_wr_sb,
    output summary_t sum_wr_entry,
    output logic sum_wr_count_only,
    output logic bevt_apply_valid,
    input logic bevt_apply_ready,
    output blk_evt_t bevt_apply,

    // log writer
    output logic resume_valid,
    output logic resume_format,
    output logic [ppl_pkg::PAGENO_W-1:0] resume_page_no,
    output ppl_pkg::seq_t resume_seq,
    output logic [31:0] resume_mount,
    output flash_pos_t resume_position,
    output logic [ppl_pkg::PAGENO_W-1:0] resume_start_page_no,
    output ppl_pkg::seq_t resume_start_seq,
    output flash_pos_t resume_start_position,
    output ppl_pkg::seq_t resume_anchor_no,
    output logic [PAIR_W-1:0] resume_anchor_pair,
    output logic [ppl_pkg::PAGE_W-1:0] resume_anchor_page,
    output die_mask_t resume_anchor_bad,
    output die_mask_t [LOG_SBS-1:0] resume_log_bad,
    output die_mask_t [LOG_SBS-1:0] resume_lap_bad,
    output logic track_valid,
    output logic track_first,
    output logic [ppl_pkg::PAGENO_W-1:0] track_page_no,
    output ppl_pkg::seq_t track_first_seq,
    output flash_pos_t track_position,
    output logic track_has_segment,
    output logic [ppl_pkg::SEG_W-1:0] track_segment,
    output logic track_summary,
    input logic jrnl_running,
    input ppl_pkg::seq_t durable_seq,
    input logic durable_valid,
    input ppl_pkg::seq_t cur_seq,
    input logic hold_log,
    input logic anchor_durable
);

  // a format starts the log at page 0 with sequence 1 and mount number 1
  localparam ppl_pkg::seq_t FORMAT_SEQ = 64'd1;
  localparam logic [31:0] FORMAT_MOUNT = 32'd1;

  // read sources of the DRAM client
  localparam int unsigned RD_ANCHOR = 0;
  localparam int unsigned RD_TRAILER = 1;
  localparam int unsigned RD_CHECK = 2;
  localparam int unsigned RD_SCAN = 3;
  localparam int unsigned RD_SOURCES = 4;

  // commands: taken from the cycle after the first edge out of reset
  rcv_state_e state_q;
  rcv_error_e error_q;
  logic mounted_q;
  logic failed_q;
  logic dram_error_q;
  logic live_q;
  logic accept;
  logic format_start;
  logic mount_start;
  logic mount_mode_q;

  assign accept = live_q && ((state_q == RCV_IDLE) || (state_q == RCV_FAILED));
  assign format_start = accept && format_req;
  assign mount_start = accept && mount_req && !format_req;

  // staging and map bases
  // The bases are registered here so that no path runs from these ports to the flash request port
  // or to the DRAM port. Their registers are locked while a format or mount runs, and a write to
  // one lands at least one register transfer ahead of the command, so the accesses built from them
  // never see the delay.
  ppl_pkg::unit_addr_t stage_base_q;
  ppl_pkg::unit_addr_t map_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_base_q <= '0;
      map_base_q   <= '0;
    end else begin
      stage_base_q <= stage_base;
      map_base_q   <= map_base;
    end
  end

  // map fill, shared by format and mount
  logic fill_start;
  logic fill_stop;
  logic fill_busy;
  logic fill_done;
  logic fill_ok;
  logic fill_error;
  logic format_fill_start;
  logic format_fill_stop;
  logic mount_fill_start;
  logic mount_fill_stop;
  axi_req_t fill_req;
  axi_rsp_t fill_rsp;

  // write responses of the segment copies are not the fill's
  always_comb begin
    fill_rsp = dram_rsp;
    fill_rsp.b_valid = dram_rsp.b_valid && fill_busy;
  end

  assign fill_start = format_fill_start || mount_fill_start;
  assign fill_stop  = mount_mode_q ? mount_fill_stop : format_fill_stop;

  ppl_rcv_fill #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .start(fill_start),
      .stop(fill_stop),
      .map_base(map_base_q),
      .busy(fill_busy),
      .done(fill_done),
      .ok(fill_ok),
      .error(fill_error),
      .dram_req(fill_req),
      .dram_rsp(fill_rsp)
  );

  // flash statuses: the header carries the context, the unit beats of a read are not needed
  logic sts_in_body_q;
  logic sts_header;
  // the unit count and reserved bits of a status header are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::fl_sts_hdr_t sts_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  read_ctx_t sts_ctx;
  logic sts_ok;
  logic erase_sts;
  logic anchor_sts;
  logic reader_sts;

  assign sts_hdr = ppl_pkg::fl_sts_hdr_t'(rcv_sts_data);
  assign sts_ctx = read_ctx_t'(sts_hdr.op_id);
  assign sts_ok  = sts_hdr.result == ppl_pkg::FRES_OK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_in_body_q <= 1'b0;
    end else if (rcv_sts_valid) begin
      sts_in_body_q <= !rcv_sts_last;
    end
  end

  assign sts_header = rcv_sts_valid && !sts_in_body_q;
  assign erase_sts  = sts_header && !sts_ctx.read;
  assign anchor_sts = sts_header && sts_ctx.read && (sts_ctx.kind == READ_ANCHOR);
  assign reader_sts = sts_header && sts_ctx.read && (sts_ctx.kind != READ_ANCHOR);

  // format
  logic format_done;
  logic format_failed;
  rcv_error_e format_error;
  logic erase_valid;
  ppl_pkg::fl_req_hdr_t erase_hdr;
  flash_pos_t format_position;
  logic format_resume_valid;
  logic format_init_start;
  logic format_dump_log;
  logic [PAIR_W-1:0] format_pair;
  die_mask_t format_anchor_bad;
  die_mask_t [LOG_SBS-1:0] format_log_bad;

  ppl_rcv_format #(
      .Cfg(Cfg)
  ) u_format (
      .clk(clk),
      .rst_n(rst_n),
      .start(format_start),
      .pf_latched(pf_latched),
      .fatal(fatal),
      .nothing_owed(nothing_owed),
      .done(format_done),
      .failed(format_failed),
      .error(format_error),
      .fill_start(format_fill_start),
      .fill_stop(format_fill_stop),
      .fill_busy(fill_busy),
      .fill_done(fill_done),
      .fill_ok(fill_ok),
      .fill_error(fill_error),
      .blk_init_start(format_init_start),
      .blk_init_done(blk_init_done),
      .blk_dump_log(format_dump_log),
      .blk_dump_sb_valid(blk_dump_sb_valid),
      .erase_valid(erase_valid),
      .erase_ready(rcv_req_ready && erase_valid),
      .erase_hdr(erase_hdr),
      .sts_valid(erase_sts),
      .sts_context(sts_hdr.op_id),
      .sts_ok(sts_ok),
      .resume_valid(format_resume_valid),
      .resume_position(format_position),
      .resume_anchor_pair(format_pair),
      .resume_anchor_bad(format_anchor_bad),
      .resume_log_bad(format_log_bad),
      .jrnl_running(jrnl_running),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .cur_seq(cur_seq),
      .anchor_durable(anchor_durable)
  );

  // DRAM reads of the mount
  logic [RD_SOURCES-1:0] rd_ar_valid;
  logic [RD_SOURCES-1:0] rd_ar_ready;
  logic [RD_SOURCES-1:0][ppl_pkg::AXI_ADDR_W-1:0] rd_ar_addr;
  logic [RD_SOURCES-1:0][7:0] rd_ar_len;
  logic [RD_SOURCES-1:0] rd_r_valid;
  logic [RD_SOURCES-1:0] rd_r_ready;
  logic [ppl_pkg::AXI_DATA_W-1:0] rd_r_data;
  logic rd_r_last;
  logic rd_r_error;
  logic rd_ar_out_valid;
  ppl_pkg::axi_ax_t rd_ar_out;
  logic rd_r_out_ready;
  logic rd_idle;

  ppl_rcv_rdmux #(
      .SOURCES(RD_SOURCES)
  ) u_rdmux (
      .clk(clk),
      .rst_n(rst_n),
      .ar_valid(rd_ar_valid),
      .ar_ready(rd_ar_ready),
      .ar_addr(rd_ar_addr),
      .ar_len(rd_ar_len),
      .r_valid(rd_r_valid),
      .r_ready(rd_r_ready),
      .r_data(rd_r_data),
      .r_last(rd_r_last),
      .r_error(rd_r_error),
      .dram_ar_valid(rd_ar_out_valid),
      .dram_ar_ready(dram_rsp.ar_ready),
      .dram_ar(rd_ar_out),
      .dram_r_valid(dram_rsp.r_valid),
      .dram_r_ready(rd_r_out_ready),
      .dram_r(dram_rsp.r),
      .idle(rd_idle)
  );

  // mount sequence
  logic mount_done;
  logic mount_failed_pulse;
  rcv_error_e mount_error;
  rcv_state_e mount_state;
  logic mount_counts;
  logic anchor_start;
  logic anchor_stop;
  logic anchor_done;
  logic anchor_found;
  logic anchor_dram_error;
  logic anchor_busy;
  logic replay_start;
  logic replay_stop;
  logic end_valid;
  logic start_missing;
  logic reader_quiet;
  logic reader_dram_error;
  logic check_quiet;
  logic page_valid;
  logic check_dram_error;
  logic apply_idle;
  logic apply_dram_error;
  logic apply_counts;
  logic scan_start;
  logic scan_stop;
  logic scan_done;
  logic scan_quiet;
  logic scan_dram_error;
  logic mount_init_start;
  logic mount_dump_log;
  logic mount_resume_valid;

  ppl_rcv_mount #(
      .Cfg(Cfg)
  ) u_mount (
      .clk(clk),
      .rst_n(rst_n),
      .start(mount_start),
      .pf_latched(pf_latched),
      .fatal(fatal),
      .nothing_owed(nothing_owed),
      .done(mount_done),
      .failed(mount_failed_pulse),
      .error(mount_error),
      .state(mount_state),
      .summary_counts(mount_counts),
      .fill_start(mount_fill_start),
      .fill_stop(mount_fill_stop),
      .fill_busy(fill_busy),
      .fill_done(fill_done),
      .fill_ok(fill_ok),
      .fill_error(fill_error),
      .anchor_start(anchor_start),
      .anchor_stop(anchor_stop),
      .anchor_done(anchor_done),
      .anchor_found(anchor_found),
      .anchor_dram_error(anchor_dram_error),
      .anchor_busy(anchor_busy),
      .replay_start(replay_start),
      .replay_stop(replay_stop),
      .end_valid(end_valid),
      .start_missing(start_missing),
      .reader_quiet(reader_quiet && rd_idle),
      .reader_dram_error(reader_dram_error),
      .check_quiet(check_quiet),
      .check_page_valid(page_valid),
      .check_dram_error(check_dram_error),
      .apply_idle(apply_idle),
      .apply_dram_error(apply_dram_error),
      .apply_summary_counts(apply_counts),
      .scan_start(scan_start),
      .scan_stop(scan_stop),
      .scan_done(scan_done),
      .scan_quiet(scan_quiet),
      .scan_dram_error(scan_dram_error),
      .blk_init_start(mount_init_start),
      .blk_init_done(blk_init_done),
      .blk_close_start(blk_close_start),
      .blk_close_done(blk_close_done),
      .blk_dump_log(mount_dump_log),
      .blk_dump_sb_valid(blk_dump_sb_valid),
      .resume_valid(mount_resume_valid),
      .jrnl_running(jrnl_running),
      .resume_seq(resume_seq),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .cur_seq(cur_seq),
      .hold_log(hold_log)
  );

  // anchor search
  logic anchor_req_valid;
  logic [DataW-1:0] anchor_req_data;
  logic anchor_req_last;
  // the header fields of the anchor were checked by the search
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::anchor_t anchor;
  /* verilator lint_on UNUSEDSIGNAL */
  die_mask_t [LOG_SBS-1:0] anchor_log_bad;
  die_mask_t [LOG_SBS-1:0] anchor_known_bad;
  logic [PAIR_W-1:0] anchor_pair;
  logic [ppl_pkg::PAGE_W-1:0] anchor_next_page;

  ppl_rcv_anchor #(
      .Cfg(Cfg)
  ) u_anchor (
      .clk(clk),
      .rst_n(rst_n),
      .start(anchor_start),
      .stop(anchor_stop),
      .stage_base(stage_base_q),
      .req_valid(anchor_req_valid),
      .req_ready(rcv_req_ready && anchor_req_valid),
      .req_data(anchor_req_data),
      .req_last(anchor_req_last),
      .sts_valid(anchor_sts),
      .sts_index(sts_ctx.index),
      .sts_ok(sts_ok),
      .sts_erased(sts_hdr.erased),
      .ar_valid(rd_ar_valid[RD_ANCHOR]),
      .ar_ready(rd_ar_ready[RD_ANCHOR]),
      .ar_addr(rd_ar_addr[RD_ANCHOR]),
      .ar_len(rd_ar_len[RD_ANCHOR]),
      .r_valid(rd_r_valid[RD_ANCHOR]),
      .r_ready(rd_r_ready[RD_ANCHOR]),
      .r_data(rd_r_data),
      .r_last(rd_r_last),
      .r_error(rd_r_error),
      .done(anchor_done),
      .found(anchor_found),
      .dram_error(anchor_dram_error),
      .anchor(anchor),
      .log_bad(anchor_log_bad),
      .known_bad(anchor_known_bad),
      .pair(anchor_pair),
      .next_page(anchor_next_page),
      .busy(anchor_busy)
  );

  // log reads: probes of the window and the chosen pages
  logic reader_req_valid;
  logic [DataW-1:0] reader_req_data;
  logic reader_req_last;
  logic fetch_valid;
  fetch_entry_t fetch_entry;
  logic fetch_ok;
  logic [FETCH_SLOT_W-1:0] next_offset;
  logic next_valid;
  fetch_entry_t next_entry;
  logic next_ok;
  logic check_done;
  logic check_pass;
  logic [ppl_pkg::PAGENO_W-1:0] end_page_no;
  flash_pos_t end_position;
  logic [31:0] max_mount;
  flash_pos_t start_position;
  die_mask_t [LOG_SBS-1:0] merged_bad;
  die_mask_t sb0_bad;
  die_mask_t [LOG_SBS-1:0] seen_bad;

  assign start_position = '{
          sb: ppl_pkg::SB_W'(anchor.start_sb),
          page: ppl_pkg::PAGE_W'(anchor.start_page),
          die: ppl_pkg::DIE_W'(anchor.start_die)
      };
  assign merged_bad = anchor_log_bad | anchor_known_bad | seen_bad;

  ppl_rcv_reader #(
      .Cfg(Cfg)
  ) u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .start(replay_start),
      .stop(replay_stop),
      .stage_base(stage_base_q),
      .start_position(start_position),
      .start_page_no(anchor.start_page_no),
      .walk_bad(anchor_log_bad),
      .resume_bad(merged_bad),
      .applied(check_quiet && !page_valid && apply_idle),
      .req_valid(reader_req_valid),
      .req_ready(rcv_req_ready && reader_req_valid),
      .req_data(reader_req_data),
      .req_last(reader_req_last),
      .sts_valid(reader_sts),
      .sts_fetch(sts_ctx.kind == READ_FETCH),
      .sts_index(sts_ctx.index),
      .sts_ok(sts_ok),
      .sts_erased(sts_hdr.erased),
      .ar_valid(rd_ar_valid[RD_TRAILER]),
      .ar_ready(rd_ar_ready[RD_TRAILER]),
      .ar_addr(rd_ar_addr[RD_TRAILER]),
      .ar_len(rd_ar_len[RD_TRAILER]),
      .r_valid(rd_r_valid[RD_TRAILER]),
      .r_ready(rd_r_ready[RD_TRAILER]),
      .r_data(rd_r_data),
      .r_error(rd_r_error),
      .fetch_valid(fetch_valid),
      .fetch_entry(fetch_entry),
      .fetch_ok(fetch_ok),
      .next_offset(next_offset),
      .next_valid(next_valid),
      .next_entry(next_entry),
      .next_ok(next_ok),
      .check_done(check_done),
      .check_pass(check_pass),
      .end_valid(end_valid),
      .start_missing(start_missing),
      .end_page_no(end_page_no),
      .end_position(end_position),
      .max_mount(max_mount),
      .dram_error(reader_dram_error),
      .quiet(reader_quiet)
  );

  // page check, from the staging region into the staging SRAM
  checked_page_t page;
  logic page_done;
  logic hold_valid;
  ring_pos_t hold_pos;

  ppl_rcv_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .clear(replay_start),
      .stop(replay_stop),
      .stage_base(stage_base_q),
      .fetch_valid(fetch_valid),
      .fetch_entry(fetch_entry),
      .fetch_ok(fetch_ok),
      .next_offset(next_offset),
      .next_valid(next_valid),
      .next_entry(next_entry),
      .next_ok(next_ok),
      .check_done(check_done),
      .check_pass(check_pass),
      .ar_valid(rd_ar_valid[RD_CHECK]),
      .ar_ready(rd_ar_ready[RD_CHECK]),
      .ar_addr(rd_ar_addr[RD_CHECK]),
      .ar_len(rd_ar_len[RD_CHECK]),
      .r_valid(rd_r_valid[RD_CHECK]),
      .r_ready(rd_r_ready[RD_CHECK]),
      .r_data(rd_r_data),
      .r_last(rd_r_last),
      .r_error(rd_r_error),
      .stage_wr_en(stage_en),
      .stage_wr_bank(stage_bank),
      .stage_wr_addr(stage_addr),
      .stage_wr_data(stage_wr_data),
      .stage_rd_en(stage_rd_en),
      .stage_rd_bank(stage_rd_bank),
      .page_valid(page_valid),
      .page(page),
      .page_done(page_done),
      .hold_valid(hold_valid),
      .hold_pos(hold_pos),
      .dram_error(check_dram_error),
      .quiet(check_quiet)
  );

  assign stage_write = stage_en;

  // apply: segment copies, replay writes, block events and summary entries
  logic [31:0] cycle_q;
  logic apply_aw_valid;
  logic [ppl_pkg::AXI_ADDR_W-1:0] apply_aw_addr;
  logic [7:0] apply_aw_len;
  logic apply_w_valid;
  logic [ppl_pkg::AXI_DATA_W-1:0] apply_w_data;
  logic apply_w_last;
  logic imp_valid;
  logic [ppl_pkg::SB_W-1:0] imp_sb;
  summary_t imp_entry;
  logic b_error;
  logic scan_active;
  ppl_pkg::seq_t resume_seq_mount;

  assign b_error = dram_rsp.b.resp != ppl_pkg::AXI_RESP_OKAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // each page as replay takes it, so the log writer finds the replay start again
  logic tap_valid;
  logic tap_first;
  logic tap_valid_q;
  logic tap_first_q;
  logic [ppl_pkg::PAGENO_W-1:0] tap_page_no_q;
  ppl_pkg::seq_t tap_first_seq_q;
  flash_pos_t tap_position_q;
  logic tap_has_segment_q;
  logic [ppl_pkg::SEG_W-1:0] tap_segment_q;
  logic tap_summary_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q <= 1'b0;
      tap_first_q <= 1'b0;
      tap_page_no_q <= '0;
      tap_first_seq_q <= '0;
      tap_position_q <= '0;
      tap_has_segment_q <= 1'b0;
      tap_segment_q <= '0;
      tap_summary_q <= 1'b0;
    end else begin
      tap_valid_q <= tap_valid;
      if (tap_valid) begin
        tap_first_q <= tap_first;
        tap_page_no_q <= page.page_no;
        tap_first_seq_q <= page.first_seq;
        tap_position_q <= page.pos;
        tap_has_segment_q <= page.segment_valid;
        tap_segment_q <= ppl_pkg::SEG_W'(page.segment);
        tap_summary_q <= page.ptype == 2'(ppl_pkg::PG_SUMMARY);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid <= 1'b0;
      track_first <= 1'b0;
      track_page_no <= '0;
      track_first_seq <= '0;
      track_position <= '0;
      track_has_segment <= 1'b0;
      track_segment <= '0;
      track_summary <= 1'b0;
    end else begin
      track_valid <= tap_valid_q;
      if (tap_valid_q) begin
        track_first <= tap_first_q;
        track_page_no <= tap_page_no_q;
        track_first_seq <= tap_first_seq_q;
        track_position <= tap_position_q;
        track_has_segment <= tap_has_segment_q;
        track_segment <= tap_segment_q;
        track_summary <= tap_summary_q;
      end
    end
  end

  ppl_rcv_apply #(
      .Cfg(Cfg),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t),
      .summary_t(summary_t),
      .blk_evt_t(blk_evt_t)
  ) u_apply (
      .clk(clk),
      .rst_n(rst_n),
      .clear(replay_start),
      .stop(replay_stop),
      .map_base(map_base_q),
      .cycle(cycle_q),
      .page_valid(page_valid),
      .page(page),
      .page_done(page_done),
      .hold_valid(hold_valid),
      .hold_pos(hold_pos),
      .tap_valid(tap_valid),
      .tap_first(tap_first),
      .stage_rd_en(stage_rd_en),
      .stage_rd_bank(stage_rd_bank),
      .stage_rd_addr(stage_rd_addr),
      .stage_rd_data(stage_rd_data),
      .aw_valid(apply_aw_valid),
      .aw_ready(dram_rsp.aw_ready && !fill_busy),
      .aw_addr(apply_aw_addr),
      .aw_len(apply_aw_len),
      .w_valid(apply_w_valid),
      .w_ready(dram_rsp.w_ready && !fill_busy),
      .w_data(apply_w_data),
      .w_last(apply_w_last),
      .b_valid(dram_rsp.b_valid && !fill_busy),
      .b_error(b_error),
      .rq_valid(rq_valid),
      .rq_ready(rq_ready),
      .rq_req(rq_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .replay_written(replay_written),
      .imp_valid(imp_valid),
      .imp_ready(sum_wr_ready && !scan_active),
      .imp_sb(imp_sb),
      .imp_entry(imp_entry),
      .bevt_apply_valid(bevt_apply_valid),
      .bevt_apply_ready(bevt_apply_ready),
      .bevt_apply(bevt_apply),
      .pages(rcv_pages),
      .records(rcv_records),
      .cycles(rcv_cycles),
      .next_seq(resume_seq_mount),
      .summary_counts(apply_counts),
      .sb0_bad(sb0_bad),
      .log_bad(seen_bad),
      .dram_error(apply_dram_error),
      .idle(apply_idle)
  );

  // valid count rebuild
  logic count_valid;
  logic [ppl_pkg::SB_W-1:0] count_sb;
  logic [ppl_pkg::VCOUNT_W-1:0] count_value;

  assign scan_active = !scan_quiet;

  ppl_rcv_scan #(
      .Cfg(Cfg)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .start(scan_start),
      .stop(scan_stop),
      .map_base(map_base_q),
      .ar_valid(rd_ar_valid[RD_SCAN]),
      .ar_ready(rd_ar_ready[RD_SCAN]),
      .ar_addr(rd_ar_addr[RD_SCAN]),
      .ar_len(rd_ar_len[RD_SCAN]),
      .r_valid(rd_r_valid[RD_SCAN]),
      .r_ready(rd_r_ready[RD_SCAN]),
      .r_data(rd_r_data),
      .r_last(rd_r_last),
      .r_error(rd_r_error),
      .count_valid(count_valid),
      .count_ready(sum_wr_ready && scan_active),
      .count_sb(count_sb),
      .count_value(count_value),
      .done(scan_done),
      .dram_error(scan_dram_error),
      .quiet(scan_quiet)
  );

  // the summary port carries imported entries during replay and the counts of the scan after it
  always_comb begin
    sum_wr_valid = imp_valid;
    sum_wr_sb = imp_sb;
    sum_wr_entry = imp_entry;
    sum_wr_count_only = 1'b0;
    if (scan_active) begin
      sum_wr_valid = count_valid;
      sum_wr_sb = count_sb;
      sum_wr_entry = '0;
      sum_wr_entry.valid_count = count_value;
      sum_wr_count_only = 1'b1;
    end
  end

  // flash requests: one requester at a time, by the step that runs
  always_comb begin
    rcv_req_valid = erase_valid || anchor_req_valid || reader_req_valid;
    rcv_req_data  = DataW'(erase_hdr);
    rcv_req_last  = 1'b1;
    rcv_req_cls   = 3'(ppl_pkg::FCLS_ERASE);
    if (anchor_req_valid) begin
      rcv_req_data = anchor_req_data;
      rcv_req_last = anchor_req_last;
      rcv_req_cls  = 3'(ppl_pkg::FCLS_LOG);
    end else if (reader_req_valid) begin
      rcv_req_data = reader_req_data;
      rcv_req_last = reader_req_last;
      rcv_req_cls  = 3'(ppl_pkg::FCLS_LOG);
    end
  end

  // DRAM: the fill owns the write channels while it runs, the segment copies otherwise
  always_comb begin
    dram_req = fill_req;
    if (!fill_busy) begin
      dram_req.aw = '0;
      dram_req.aw.addr = apply_aw_addr;
      dram_req.aw.len = apply_aw_len;
      dram_req.aw.size = ppl_pkg::AXI_SIZE_32B;
      dram_req.aw.burst = ppl_pkg::AXI_BURST_INCR;
      dram_req.aw_valid = apply_aw_valid;
      dram_req.w.data = apply_w_data;
      dram_req.w.strb = '1;
      dram_req.w.last = apply_w_last;
      dram_req.w_valid = apply_w_valid;
      dram_req.b_ready = live_q;
    end
    dram_req.ar = rd_ar_out;
    dram_req.ar_valid = rd_ar_out_valid;
    dram_req.r_ready = rd_r_out_ready;
  end

  // log writer: the format start, or where the recovered log continues
  // The new mount number takes two register stages, the compare and both increments in the first
  // and the choice in the second, since in series they missed the clock. Both inputs are final
  // long before the log resumes.
  logic anchor_mount_ahead;
  logic [31:0] mount_base;
  logic anchor_ahead_q;
  logic [31:0] anchor_next_q;
  logic [31:0] max_next_q;
  logic [31:0] new_mount_q;

  assign anchor_mount_ahead = anchor.mount > max_mount;
  assign mount_base = anchor_mount_ahead ? anchor.mount : max_mount;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      anchor_ahead_q <= 1'b0;
      anchor_next_q <= '0;
      max_next_q <= '0;
      new_mount_q <= '0;
    end else begin
      anchor_ahead_q <= anchor_mount_ahead;
      anchor_next_q <= anchor.mount + 1'b1;
      max_next_q <= max_mount + 1'b1;
      new_mount_q <= anchor_ahead_q ? anchor_next_q : max_next_q;
    end
  end

  always_comb begin
    resume_valid = format_resume_valid;
    resume_format = 1'b1;
    resume_page_no = '0;
    resume_seq = FORMAT_SEQ;
    resume_mount = FORMAT_MOUNT;
    resume_position = format_position;
    resume_start_page_no = '0;
    resume_start_seq = FORMAT_SEQ;
    resume_start_position = format_position;
    resume_anchor_no = '0;
    resume_anchor_pair = format_pair;
    resume_anchor_page = '0;
    resume_anchor_bad = format_anchor_bad;
    resume_log_bad = format_log_bad;
    resume_lap_bad = format_log_bad;
    if (mount_mode_q) begin
      resume_valid = mount_resume_valid;
      resume_format = 1'b0;
      resume_page_no = end_page_no;
      resume_seq = resume_seq_mount;
      resume_mount = new_mount_q;
      resume_position = end_position;
      resume_start_page_no = anchor.start_page_no;
      resume_start_seq = anchor.start_seq;
      resume_start_position = start_position;
      resume_anchor_no = anchor.anchor_no;
      resume_anchor_pair = anchor_pair;
      resume_anchor_page = anchor_next_page;
      resume_anchor_bad = sb0_bad;
      resume_log_bad = merged_bad;
      resume_lap_bad = anchor_log_bad;
    end
  end

  assign blk_init_start = mount_mode_q ? mount_init_start : format_init_start;
  assign blk_dump_log   = mount_mode_q ? mount_dump_log : format_dump_log;

  // Every error response to an access of recovery is fatal at once, whatever step runs and
  // whatever later ends the format or mount.
  logic response_error;

  assign response_error = (dram_rsp.r_valid && dram_req.r_ready &&
                           (dram_rsp.r.resp != ppl_pkg::AXI_RESP_OKAY)) ||
      (dram_rsp.b_valid && dram_req.b_ready && b_error);

  // state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      state_q <= RCV_IDLE;
      error_q <= RERR_NONE;
      mounted_q <= 1'b0;
      failed_q <= 1'b0;
      dram_error_q <= 1'b0;
      mount_mode_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (format_start) begin
        state_q <= RCV_FORMAT;
        error_q <= RERR_NONE;
        failed_q <= 1'b0;
        mount_mode_q <= 1'b0;
      end else if (mount_start && (pf_latched || fatal)) begin
        // A refused mount fails in the next cycle, so that MOUNT_FAILED rises again and raises
        // its interrupt even when an earlier failure left it set. No step is shown meanwhile.
        state_q <= RCV_IDLE;
        error_q <= RERR_NONE;
        failed_q <= 1'b0;
        mount_mode_q <= 1'b1;
      end else if (mount_start) begin
        state_q <= RCV_ANCHOR_SEARCH;
        error_q <= RERR_NONE;
        failed_q <= 1'b0;
        mount_mode_q <= 1'b1;
      end else if (mount_mode_q && (state_q != RCV_DONE) && (state_q != RCV_FAILED) &&
                   (mount_state != RCV_IDLE)) begin
        state_q <= mount_state;
      end
      if (format_done || mount_done) begin
        state_q   <= RCV_DONE;
        mounted_q <= 1'b1;
      end
      if (format_failed) begin
        state_q  <= RCV_FAILED;
        error_q  <= format_error;
        failed_q <= 1'b1;
      end
      if (mount_failed_pulse) begin
        state_q  <= RCV_FAILED;
        error_q  <= mount_error;
        failed_q <= 1'b1;
      end
      if (response_error) begin
        dram_error_q <= 1'b1;
      end
    end
  end

  assign mounted = mounted_q;
  assign formatting = state_q == RCV_FORMAT;
  assign mounting = (state_q >= RCV_ANCHOR_SEARCH) && (state_q <= RCV_DUMP_RESERVE);
  assign mount_failed = failed_q;
  assign rcv_state = state_q;
  assign rcv_error = error_q;
  assign rcv_summary_counts = mount_counts;
  assign dram_error = dram_error_q;

  // verilog_format: off
  a_mount_number_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      resume_valid && mount_mode_q |-> new_mount_q == mount_base + 1'b1);
  a_mounted_stays :
  assert property (@(posedge clk) disable iff (!rst_n) mounted |=> mounted);
  a_command_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (format_start || mount_start) |-> !mounted);
  a_outcome_while_formatting :
  assert property (@(posedge clk) disable iff (!rst_n)
      (format_done || format_failed) |-> state_q == RCV_FORMAT);
  a_no_command_as_mount_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mount_done || mount_failed_pulse) |-> !format_start && !mount_start);
  a_one_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({erase_valid, anchor_req_valid, reader_req_valid}));
  a_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_busy |-> !apply_aw_valid && !apply_w_valid);
  a_no_flash_write_in_mount :
  assert property (@(posedge clk) disable iff (!rst_n)
      mount_mode_q && rcv_req_valid |-> rcv_req_cls == 3'(ppl_pkg::FCLS_LOG));
  a_stage_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_en && stage_rd_en |-> stage_bank != stage_rd_bank);
  a_stage_while_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_en || stage_rd_en) |-> !jrnl_running);
  a_statuses_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rcv_sts_valid, rcv_req_ready}));
  // verilog_format: on

endmodule
