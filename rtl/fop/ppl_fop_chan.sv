module ppl_fop_chan #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type req_hdr_t = ppl_pkg::fl_req_hdr_t,
    parameter type sts_hdr_t = ppl_pkg::fl_sts_hdr_t,
    parameter int unsigned Channel = 0,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W,
    localparam int unsigned ReqW = ppl_fop_pkg::FOP_REQ_W,
    localparam int unsigned ClassW = ppl_fop_pkg::FOP_CLASS_W,
    localparam int unsigned EpochW = ppl_fop_pkg::FOP_EPOCH_W,
    localparam int unsigned Places = ppl_fop_pkg::FOP_PLACES,
    localparam int unsigned BlockW = ppl_pkg::SB_W,
    localparam int unsigned DieW = ppl_pkg::DIE_W,
    localparam int unsigned DiesPerChannel = Cfg.dies_per_channel
) (
    input logic clk,
    input logic rst_n,
    input logic [EpochW-1:0] epoch,
    input logic dump_active,

    // intake
    input logic in_valid,
    input logic in_start,
    input logic in_header,
    input logic [ReqW-1:0] in_requester,
    input logic [ClassW-1:0] in_cls,
    input logic [DataW-1:0] in_data,
    input logic in_last,
    output logic [DiesPerChannel-1:0] log_intake_room,
    output logic [DiesPerChannel-1:0] data_intake_room,

    output logic m_fl_req_tvalid,
    input logic m_fl_req_tready,
    output logic [DataW-1:0] m_fl_req_tdata,
    output logic m_fl_req_tlast,

    input logic s_fl_sts_tvalid,
    output logic s_fl_sts_tready,
    input logic [DataW-1:0] s_fl_sts_tdata,
    input logic s_fl_sts_tlast,

    output logic msg_valid,
    input logic msg_ready,
    output logic [ReqW-1:0] msg_requester,
    output logic [DataW-1:0] msg_data,
    output logic msg_last,

    output logic bad_valid,
    input logic bad_ready,
    output logic [BlockW-1:0] bad_block,
    output logic [DieW-1:0] bad_die,

    output logic nrg_done_valid,
    output ppl_fop_pkg::fop_cost_e nrg_done_class,

    output logic busy,
    output logic data_busy
);

  localparam int unsigned OpW = ppl_fop_pkg::FL_OP_W;
  localparam int unsigned PlaceW = ppl_fop_pkg::FOP_PLACE_W;
  localparam int unsigned CtxW = ppl_pkg::CTX_W;
  localparam int unsigned UnitW = ppl_pkg::UNIT_W;
  localparam int unsigned LocalW = ppl_fop_pkg::fop_local_w(Cfg.dies_per_channel);
  localparam int unsigned QueueDepth = Cfg.fop_queue_depth;
  localparam int unsigned Pool = ppl_fop_pkg::fop_pool_depth(DiesPerChannel, QueueDepth);
  localparam int unsigned DescW = $clog2(Pool);
  localparam int unsigned RamWords = Pool * (ppl_pkg::UNITS_PER_PAGE + 1);
  localparam int unsigned RamAddrW = 1 + UnitW + DescW;

  // descriptor RAM, the units of each descriptor and then one header per descriptor
  logic ram_wr_en;
  logic [RamAddrW-1:0] ram_wr_addr;
  logic [DataW-1:0] ram_wr_data;
  logic ram_rd_en;
  logic [RamAddrW-1:0] ram_rd_addr;
  logic [DataW-1:0] ram_rd_data;

  ppl_ram_1r1w #(
      .WORDS (RamWords),
      .data_t(logic [DataW-1:0]),
      .MASK_W(1)
  ) u_desc_ram (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(1'b1)
  );

  // queues and pick
  logic [DiesPerChannel-1:0] log_room;
  logic [DiesPerChannel-1:0] data_room;
  logic [DiesPerChannel-1:0][Places-1:0] erase_inflight;
  logic [DiesPerChannel-1:0][Places-1:0][BlockW-1:0] inflight_block;
  logic issue_idle;
  logic commit_valid;
  logic [LocalW-1:0] commit_die;
  logic [DescW-1:0] commit_desc;
  logic [ReqW-1:0] commit_requester;
  logic [ClassW-1:0] commit_cls;
  logic [OpW-1:0] commit_op;
  logic [BlockW-1:0] commit_block;
  logic commit_data;
  logic data_queued;
  logic [PlaceW-1:0] commit_place;
  logic free_valid;
  logic [DescW-1:0] free_desc;

  ppl_fop_queue #(
      .Cfg(Cfg),
      .req_hdr_t(req_hdr_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .dump_active(dump_active),
      .in_valid(in_valid),
      .in_start(in_start),
      .in_header(in_header),
      .in_requester(in_requester),
      .in_cls(in_cls),
      .in_data(in_data),
      .in_last(in_last),
      .log_intake_room(log_intake_room),
      .data_intake_room(data_intake_room),
      .ram_wr_en(ram_wr_en),
      .ram_wr_addr(ram_wr_addr),
      .ram_wr_data(ram_wr_data),
      .log_room(log_room),
      .data_room(data_room),
      .erase_inflight(erase_inflight),
      .inflight_block(inflight_block),
      .issue_idle(issue_idle),
      .commit_valid(commit_valid),
      .commit_die(commit_die),
      .commit_desc(commit_desc),
      .commit_requester(commit_requester),
      .commit_cls(commit_cls),
      .commit_op(commit_op),
      .commit_block(commit_block),
      .commit_data(commit_data),
      .data_queued(data_queued),
      .free_valid(free_valid),
      .free_desc(free_desc)
  );

  // issue to the channel
  logic record_valid;
  logic [LocalW-1:0] record_die;
  logic [PlaceW-1:0] record_place;
  logic [ReqW-1:0] record_requester;
  logic [CtxW-1:0] record_ctx;

  ppl_fop_issue #(
      .Cfg(Cfg),
      .req_hdr_t(req_hdr_t),
      .Channel(Channel)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .epoch(epoch),
      .commit_valid(commit_valid),
      .commit_die(commit_die),
      .commit_desc(commit_desc),
      .commit_place(commit_place),
      .commit_requester(commit_requester),
      .issue_idle(issue_idle),
      .ram_rd_en(ram_rd_en),
      .ram_rd_addr(ram_rd_addr),
      .ram_rd_data(ram_rd_data),
      .free_valid(free_valid),
      .free_desc(free_desc),
      .record_valid(record_valid),
      .record_die(record_die),
      .record_place(record_place),
      .record_requester(record_requester),
      .record_ctx(record_ctx),
      .m_fl_req_tvalid(m_fl_req_tvalid),
      .m_fl_req_tready(m_fl_req_tready),
      .m_fl_req_tdata(m_fl_req_tdata),
      .m_fl_req_tlast(m_fl_req_tlast)
  );

  // sequencer places
  logic [LocalW-1:0] lookup_die;
  logic [PlaceW-1:0] lookup_place;
  logic lookup_valid;
  logic [ReqW-1:0] lookup_requester;
  logic [CtxW-1:0] lookup_ctx;
  logic [OpW-1:0] lookup_op;
  logic [BlockW-1:0] lookup_block;
  logic release_valid;
  logic [LocalW-1:0] release_die;
  logic [PlaceW-1:0] release_place;
  logic places_busy;
  logic places_data_busy;

  ppl_fop_place #(
      .Cfg(Cfg)
  ) u_place (
      .clk(clk),
      .rst_n(rst_n),
      .commit_valid(commit_valid),
      .commit_die(commit_die),
      .commit_cls(commit_cls),
      .commit_op(commit_op),
      .commit_block(commit_block),
      .commit_data(commit_data),
      .commit_place(commit_place),
      .record_valid(record_valid),
      .record_die(record_die),
      .record_place(record_place),
      .record_requester(record_requester),
      .record_ctx(record_ctx),
      .log_room(log_room),
      .data_room(data_room),
      .erase_inflight(erase_inflight),
      .inflight_block(inflight_block),
      .lookup_die(lookup_die),
      .lookup_place(lookup_place),
      .lookup_valid(lookup_valid),
      .lookup_requester(lookup_requester),
      .lookup_ctx(lookup_ctx),
      .lookup_op(lookup_op),
      .lookup_block(lookup_block),
      .release_valid(release_valid),
      .release_die(release_die),
      .release_place(release_place),
      .busy(places_busy),
      .data_busy(places_data_busy)
  );

  // statuses
  ppl_fop_status #(
      .Cfg(Cfg),
      .sts_hdr_t(sts_hdr_t),
      .Channel(Channel)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .epoch(epoch),
      .s_fl_sts_tvalid(s_fl_sts_tvalid),
      .s_fl_sts_tready(s_fl_sts_tready),
      .s_fl_sts_tdata(s_fl_sts_tdata),
      .s_fl_sts_tlast(s_fl_sts_tlast),
      .lookup_die(lookup_die),
      .lookup_place(lookup_place),
      .lookup_valid(lookup_valid),
      .lookup_requester(lookup_requester),
      .lookup_ctx(lookup_ctx),
      .lookup_op(lookup_op),
      .lookup_block(lookup_block),
      .release_valid(release_valid),
      .release_die(release_die),
      .release_place(release_place),
      .nrg_done_valid(nrg_done_valid),
      .nrg_done_class(nrg_done_class),
      .msg_valid(msg_valid),
      .msg_ready(msg_ready),
      .msg_requester(msg_requester),
      .msg_data(msg_data),
      .msg_last(msg_last),
      .bad_valid(bad_valid),
      .bad_ready(bad_ready),
      .bad_block(bad_block),
      .bad_die(bad_die)
  );

  assign busy = places_busy || !issue_idle;
  assign data_busy = data_queued || places_data_busy;

  // checks
  a_record_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |=> record_valid);

endmodule
