module ppl_rcv
  import ppl_rcv_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t,
    localparam int unsigned LOG_SBS = Cfg.log_sb_count,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    // commands and state
    input logic format_req,
    input logic mount_req,
    input logic pf_latched,
    input ppl_pkg::unit_addr_t map_base,
    output logic mounted,
    output logic formatting,
    output logic mounting,
    output logic mount_failed,
    output rcv_state_e rcv_state,
    output rcv_error_e rcv_error,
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

    // block manager
    output logic blk_init_start,
    input  logic blk_init_done,
    output logic blk_dump_log,
    input  logic blk_dump_sb_valid,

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
    input logic jrnl_running,
    input ppl_pkg::seq_t durable_seq,
    input logic durable_valid,
    input ppl_pkg::seq_t cur_seq,
    input logic anchor_durable
);

  // a format starts the log at page 0 with sequence 1 and mount number 1
  localparam ppl_pkg::seq_t FORMAT_SEQ = 64'd1;
  localparam logic [31:0] FORMAT_MOUNT = 32'd1;

  // map fill
  logic fill_start;
  logic fill_stop;
  logic fill_busy;
  logic fill_done;
  logic fill_ok;

  ppl_rcv_fill #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .start(fill_start),
      .stop(fill_stop),
      .map_base(map_base),
      .busy(fill_busy),
      .done(fill_done),
      .ok(fill_ok),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp)
  );

  // flash statuses: an erase status is one header beat, read for its context and result
  logic sts_in_body_q;
  logic sts_header;
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::fl_sts_hdr_t sts_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sts_hdr = ppl_pkg::fl_sts_hdr_t'(rcv_sts_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_in_body_q <= 1'b0;
    end else if (rcv_sts_valid) begin
      sts_in_body_q <= !rcv_sts_last;
    end
  end

  assign sts_header = rcv_sts_valid && !sts_in_body_q;

  // format
  logic format_start;
  logic format_done;
  logic format_failed;
  rcv_error_e format_error;
  ppl_pkg::fl_req_hdr_t erase_hdr;
  flash_pos_t format_position;

  ppl_rcv_format #(
      .Cfg(Cfg)
  ) u_format (
      .clk(clk),
      .rst_n(rst_n),
      .start(format_start),
      .pf_latched(pf_latched),
      .done(format_done),
      .failed(format_failed),
      .error(format_error),
      .fill_start(fill_start),
      .fill_stop(fill_stop),
      .fill_busy(fill_busy),
      .fill_done(fill_done),
      .fill_ok(fill_ok),
      .blk_init_start(blk_init_start),
      .blk_init_done(blk_init_done),
      .blk_dump_log(blk_dump_log),
      .blk_dump_sb_valid(blk_dump_sb_valid),
      .erase_valid(rcv_req_valid),
      .erase_ready(rcv_req_ready),
      .erase_hdr(erase_hdr),
      .sts_valid(sts_header),
      .sts_context(sts_hdr.op_id),
      .sts_ok(sts_hdr.result == ppl_pkg::FRES_OK),
      .resume_valid(resume_valid),
      .resume_position(format_position),
      .resume_anchor_pair(resume_anchor_pair),
      .resume_anchor_bad(resume_anchor_bad),
      .resume_log_bad(resume_log_bad),
      .jrnl_running(jrnl_running),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .cur_seq(cur_seq),
      .anchor_durable(anchor_durable)
  );

  assign rcv_req_data = DataW'(erase_hdr);
  assign rcv_req_last = 1'b1;
  assign rcv_req_cls = 3'(ppl_pkg::FCLS_ERASE);

  assign resume_format = 1'b1;
  assign resume_page_no = '0;
  assign resume_seq = FORMAT_SEQ;
  assign resume_mount = FORMAT_MOUNT;
  assign resume_position = format_position;
  assign resume_start_page_no = '0;
  assign resume_start_seq = FORMAT_SEQ;
  assign resume_start_position = format_position;
  assign resume_anchor_no = '0;
  assign resume_anchor_page = '0;

  // commands and state. Mount with replay is not built, so a mount is refused through RCV_STATUS
  // at once and changes nothing.
  rcv_state_e state_q;
  rcv_error_e error_q;
  logic mounted_q;
  logic failed_q;
  logic dram_error_q;
  logic live_q;
  logic accept;

  // commands are taken from the cycle after the first edge out of reset
  assign accept = live_q && ((state_q == RCV_IDLE) || (state_q == RCV_FAILED));
  assign format_start = accept && format_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      state_q <= RCV_IDLE;
      error_q <= RERR_NONE;
      mounted_q <= 1'b0;
      failed_q <= 1'b0;
      dram_error_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (format_start) begin
        state_q  <= RCV_FORMAT;
        error_q  <= RERR_NONE;
        failed_q <= 1'b0;
      end else if (accept && mount_req) begin
        state_q  <= RCV_FAILED;
        error_q  <= RERR_MOUNT_UNSUPPORTED;
        failed_q <= 1'b1;
      end
      if (format_done) begin
        state_q   <= RCV_DONE;
        mounted_q <= 1'b1;
      end
      if (format_failed) begin
        state_q  <= RCV_FAILED;
        error_q  <= format_error;
        failed_q <= 1'b1;
      end
      if (format_failed && format_error == RERR_DRAM) begin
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
  assign dram_error = dram_error_q;

  // verilog_format: off
  a_mounted_stays :
  assert property (@(posedge clk) disable iff (!rst_n) mounted |=> mounted);
  a_format_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) format_start |-> !mounted);
  a_mount_never_succeeds :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && mount_req && !format_req |=> !mounted && mount_failed);
  a_outcome_while_formatting :
  assert property (@(posedge clk) disable iff (!rst_n)
      (format_done || format_failed) |-> state_q == RCV_FORMAT);
  a_statuses_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rcv_sts_valid, rcv_req_ready}));
  // verilog_format: on

endmodule
