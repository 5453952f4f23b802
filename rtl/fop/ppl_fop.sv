module ppl_fop #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type req_hdr_t = ppl_pkg::fl_req_hdr_t,
    parameter type req_unit_t = ppl_pkg::fl_req_unit_t,
    parameter type sts_hdr_t = ppl_pkg::fl_sts_hdr_t,
    parameter type sts_unit_t = ppl_pkg::fl_sts_unit_t,
    localparam int unsigned Requesters = ppl_fop_pkg::FOP_REQUESTERS,
    localparam int unsigned Channels = ppl_pkg::CHANNELS,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W,
    localparam int unsigned ClassW = ppl_fop_pkg::FOP_CLASS_W,
    localparam int unsigned EpochW = ppl_fop_pkg::FOP_EPOCH_W
) (
    input logic clk,
    input logic rst_n,

    // advanced by firmware across a warm reset, so late statuses of older operations are dropped
    input logic [EpochW-1:0] op_epoch,

    // no erase is issued from the first cycle of a dump
    input logic dump_active,

    // requesters, indexed as in ppl_fop_pkg
    input logic [Requesters-1:0] req_valid,
    output logic [Requesters-1:0] req_ready,
    input logic [Requesters-1:0][DataW-1:0] req_data,
    input logic [Requesters-1:0] req_last,
    input logic [Requesters-1:0][ClassW-1:0] req_cls,
    // a write-buffer GC program placed again after a failure, held with its header
    input logic prg_retry,
    output logic [Requesters-1:0] sts_valid,
    output logic [Requesters-1:0][DataW-1:0] sts_data,
    output logic [Requesters-1:0] sts_last,

    // channel sequencers
    output logic [Channels-1:0] m_fl_req_tvalid,
    input logic [Channels-1:0] m_fl_req_tready,
    output logic [Channels-1:0][DataW-1:0] m_fl_req_tdata,
    output logic [Channels-1:0] m_fl_req_tlast,
    input logic [Channels-1:0] s_fl_sts_tvalid,
    output logic [Channels-1:0] s_fl_sts_tready,
    input logic [Channels-1:0][DataW-1:0] s_fl_sts_tdata,
    input logic [Channels-1:0] s_fl_sts_tlast,

    // failed programs and erases
    output logic bad_valid,
    output logic [ppl_pkg::SB_W-1:0] bad_sb,
    output logic [ppl_pkg::DIE_W-1:0] bad_die,

    // energy debt events, per channel: an operation without admission taken in, a status returned
    output logic [Channels-1:0] nrg_issue_valid,
    output ppl_fop_pkg::fop_cost_e [Channels-1:0] nrg_issue_class,
    output logic [Channels-1:0] nrg_done_valid,
    output ppl_fop_pkg::fop_cost_e [Channels-1:0] nrg_done_class,

    // a data program is queued or at a sequencer
    output logic data_busy
);

  localparam int unsigned ReqW = ppl_fop_pkg::FOP_REQ_W;
  localparam int unsigned BlockW = ppl_pkg::SB_W;
  localparam int unsigned DieW = ppl_pkg::DIE_W;
  localparam int unsigned ChanW = ppl_pkg::CHAN_W;
  localparam int unsigned DiesPerChannel = Cfg.dies_per_channel;

  if (Cfg.channels != Channels) begin : g_channels_check
    $error("ppl_fop takes the die's channel from its low bits, so it needs exactly eight channels");
  end

  if (Cfg.channels * Cfg.dies_per_channel > ppl_pkg::MAX_DIES) begin : g_dies_check
    $error("ppl_fop op ids hold at most MAX_DIES dies");
  end

  localparam int unsigned ReqHdrW = $bits(req_hdr_t);
  localparam int unsigned ReqUnitW = $bits(req_unit_t);
  localparam int unsigned StsHdrW = $bits(sts_hdr_t);
  localparam int unsigned StsUnitW = $bits(sts_unit_t);

  if (ReqHdrW != DataW || ReqUnitW != DataW || StsHdrW != DataW || StsUnitW != DataW)
  begin : g_beat_check
    $error("ppl_fop carries every header and unit in one channel beat");
  end

  // epoch, taken while nothing is at a sequencer
  logic [Channels-1:0] channel_busy;
  logic [Channels-1:0] channel_data_busy;
  logic [  EpochW-1:0] epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (channel_busy == '0) begin
      epoch_q <= op_epoch;
    end
  end

  // intake
  logic [Channels-1:0][DiesPerChannel-1:0] log_intake_room;
  logic [Channels-1:0][DiesPerChannel-1:0] data_intake_room;
  logic [Channels-1:0] beat_valid;
  logic [Channels-1:0] beat_start;
  logic [Channels-1:0] beat_header;
  logic [Channels-1:0][ReqW-1:0] beat_requester;
  logic [Channels-1:0][ClassW-1:0] beat_cls;
  logic [Channels-1:0][DataW-1:0] beat_data;
  logic [Channels-1:0] beat_last;

  ppl_fop_intake #(
      .Cfg(Cfg),
      .req_hdr_t(req_hdr_t)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_data(req_data),
      .req_last(req_last),
      .req_cls(req_cls),
      .prg_retry(prg_retry),
      .log_intake_room(log_intake_room),
      .data_intake_room(data_intake_room),
      .beat_valid(beat_valid),
      .beat_start(beat_start),
      .beat_header(beat_header),
      .beat_requester(beat_requester),
      .beat_cls(beat_cls),
      .beat_data(beat_data),
      .beat_last(beat_last),
      .nrg_issue_valid(nrg_issue_valid),
      .nrg_issue_class(nrg_issue_class)
  );

  // channels
  logic [Channels-1:0] msg_valid;
  logic [Channels-1:0] msg_ready;
  logic [Channels-1:0][ReqW-1:0] msg_requester;
  logic [Channels-1:0][DataW-1:0] msg_data;
  logic [Channels-1:0] msg_last;
  logic [Channels-1:0] channel_bad_valid;
  logic [Channels-1:0] channel_bad_ready;
  logic [Channels-1:0][BlockW-1:0] channel_bad_block;
  logic [Channels-1:0][DieW-1:0] channel_bad_die;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    ppl_fop_chan #(
        .Cfg(Cfg),
        .req_hdr_t(req_hdr_t),
        .sts_hdr_t(sts_hdr_t),
        .Channel(c)
    ) u_chan (
        .clk(clk),
        .rst_n(rst_n),
        .epoch(epoch_q),
        .dump_active(dump_active),
        .in_valid(beat_valid[c]),
        .in_start(beat_start[c]),
        .in_header(beat_header[c]),
        .in_requester(beat_requester[c]),
        .in_cls(beat_cls[c]),
        .in_data(beat_data[c]),
        .in_last(beat_last[c]),
        .log_intake_room(log_intake_room[c]),
        .data_intake_room(data_intake_room[c]),
        .m_fl_req_tvalid(m_fl_req_tvalid[c]),
        .m_fl_req_tready(m_fl_req_tready[c]),
        .m_fl_req_tdata(m_fl_req_tdata[c]),
        .m_fl_req_tlast(m_fl_req_tlast[c]),
        .s_fl_sts_tvalid(s_fl_sts_tvalid[c]),
        .s_fl_sts_tready(s_fl_sts_tready[c]),
        .s_fl_sts_tdata(s_fl_sts_tdata[c]),
        .s_fl_sts_tlast(s_fl_sts_tlast[c]),
        .msg_valid(msg_valid[c]),
        .msg_ready(msg_ready[c]),
        .msg_requester(msg_requester[c]),
        .msg_data(msg_data[c]),
        .msg_last(msg_last[c]),
        .bad_valid(channel_bad_valid[c]),
        .bad_ready(channel_bad_ready[c]),
        .bad_block(channel_bad_block[c]),
        .bad_die(channel_bad_die[c]),
        .nrg_done_valid(nrg_done_valid[c]),
        .nrg_done_class(nrg_done_class[c]),
        .busy(channel_busy[c]),
        .data_busy(channel_data_busy[c])
    );
  end

  assign data_busy = channel_data_busy != '0;

  // status routing
  ppl_fop_router u_router (
      .clk(clk),
      .rst_n(rst_n),
      .msg_valid(msg_valid),
      .msg_ready(msg_ready),
      .msg_requester(msg_requester),
      .msg_data(msg_data),
      .msg_last(msg_last),
      .sts_valid(sts_valid),
      .sts_data(sts_data),
      .sts_last(sts_last)
  );

  // bad events, one per cycle
  logic [ChanW-1:0] bad_index;

  ppl_rr_arb #(
      .N(Channels)
  ) u_bad_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(channel_bad_valid),
      .accept(channel_bad_valid != '0),
      .grant(channel_bad_ready),
      .grant_index(bad_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_valid <= 1'b0;
      bad_sb <= '0;
      bad_die <= '0;
    end else begin
      bad_valid <= channel_bad_valid != '0;
      bad_sb <= channel_bad_block[bad_index];
      bad_die <= channel_bad_die[bad_index];
    end
  end

  // checks
  a_bad_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(bad_valid));
  a_sts_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sts_valid));
  a_channel_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_fl_req_tvalid));
  a_epoch_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) channel_busy != '0 |=> $stable(epoch_q));
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |->
      m_fl_req_tvalid == '0 && sts_valid == '0 && !bad_valid && s_fl_sts_tready == '0 &&
      req_ready == '0 && nrg_issue_valid == '0 && nrg_done_valid == '0);

endmodule
