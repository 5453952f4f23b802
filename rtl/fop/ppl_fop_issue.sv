module ppl_fop_issue #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type req_hdr_t = ppl_pkg::fl_req_hdr_t,
    parameter int unsigned Channel = 0,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W,
    localparam int unsigned ReqW = ppl_fop_pkg::FOP_REQ_W,
    localparam int unsigned PlaceW = ppl_fop_pkg::FOP_PLACE_W,
    localparam int unsigned EpochW = ppl_fop_pkg::FOP_EPOCH_W,
    localparam int unsigned CtxW = ppl_pkg::CTX_W,
    localparam int unsigned UnitW = ppl_pkg::UNIT_W,
    localparam int unsigned LocalW = ppl_fop_pkg::fop_local_w(Cfg.dies_per_channel),
    localparam int unsigned DiesPerChannel = Cfg.dies_per_channel,
    localparam int unsigned QueueDepth = Cfg.fop_queue_depth,
    localparam int unsigned Pool = ppl_fop_pkg::fop_pool_depth(DiesPerChannel, QueueDepth),
    localparam int unsigned DescW = $clog2(Pool),
    localparam int unsigned RamAddrW = 1 + UnitW + DescW
) (
    input logic clk,
    input logic rst_n,
    input logic [EpochW-1:0] epoch,

    input logic commit_valid,
    input logic [LocalW-1:0] commit_die,
    input logic [DescW-1:0] commit_desc,
    input logic [PlaceW-1:0] commit_place,
    input logic [ReqW-1:0] commit_requester,
    output logic issue_idle,

    // descriptor RAM reads
    output logic ram_rd_en,
    output logic [RamAddrW-1:0] ram_rd_addr,
    input logic [DataW-1:0] ram_rd_data,
    output logic free_valid,
    output logic [DescW-1:0] free_desc,

    // routing record for the status
    output logic record_valid,
    output logic [LocalW-1:0] record_die,
    output logic [PlaceW-1:0] record_place,
    output logic [ReqW-1:0] record_requester,
    output logic [CtxW-1:0] record_ctx,

    output logic m_fl_req_tvalid,
    input logic m_fl_req_tready,
    output logic [DataW-1:0] m_fl_req_tdata,
    output logic m_fl_req_tlast
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned UnitCountW = UnitW + 1;

  typedef struct packed {
    logic last;
    logic [DataW-1:0] data;
  } out_beat_t;

  // operation being issued
  logic busy_q;
  logic [DescW-1:0] desc_q;
  logic [ReqW-1:0] requester_q;
  logic [LocalW-1:0] die_q;
  logic [PlaceW-1:0] place_q;
  logic header_pending_q;
  logic unit_pending_q;
  logic unit_pending_last_q;
  logic units_known_q;
  logic [UnitCountW-1:0] units_left_q;
  logic [UnitW-1:0] unit_next_q;

  logic out_push;
  logic out_ready;
  out_beat_t out_beat;
  logic [OutCountW-1:0] out_count;
  logic out_valid;
  out_beat_t out_head;
  logic out_room;
  logic unit_read;
  logic done;

  // header with the scheduler's own op id
  req_hdr_t stored_header;
  req_hdr_t header;
  ppl_fop_pkg::fop_op_id_t op_id;
  logic [ppl_pkg::DIE_W-1:0] die_wide;

  assign die_wide = ppl_pkg::DIE_W'(die_q);

  always_comb begin
    op_id = '0;
    op_id.epoch = epoch;
    op_id.die = ppl_fop_pkg::fop_global_die(die_wide, ppl_pkg::CHAN_W'(Channel));
    op_id.place = place_q;
    header = stored_header;
    header.op_id = op_id;
  end

  // header read at commit, unit reads while the output buffer has room
  assign stored_header = req_hdr_t'(ram_rd_data);
  assign ram_rd_en = commit_valid || unit_read;
  assign ram_rd_addr = commit_valid ? {1'b1, UnitW'(0), commit_desc} : {1'b0, desc_q, unit_next_q};
  assign out_room = ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(header_pending_q) +
      (OutCountW + 1)'(unit_pending_q)) < (OutCountW + 1)'(OutDepth);
  assign unit_read = units_known_q && (units_left_q != '0) && out_room;

  // the descriptor is free once its last word has been read
  assign free_valid = (header_pending_q && (stored_header.unit_count == '0)) ||
      (unit_read && (units_left_q == UnitCountW'(1)));
  assign free_desc = desc_q;

  assign record_valid = header_pending_q;
  assign record_die = die_q;
  assign record_place = place_q;
  assign record_requester = requester_q;
  assign record_ctx = stored_header.op_id;

  assign out_push = header_pending_q || unit_pending_q;
  assign out_beat.last = header_pending_q ? (stored_header.unit_count == '0) : unit_pending_last_q;
  assign out_beat.data = header_pending_q ? DataW'(header) : ram_rd_data;

  // a new pick starts only when the channel output is empty, so each request goes out whole
  assign done = units_known_q && (units_left_q == '0) && !unit_pending_q && (out_count == '0);
  assign issue_idle = !busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      desc_q <= '0;
      requester_q <= '0;
      die_q <= '0;
      place_q <= '0;
      header_pending_q <= 1'b0;
      unit_pending_q <= 1'b0;
      unit_pending_last_q <= 1'b0;
      units_known_q <= 1'b0;
      units_left_q <= '0;
      unit_next_q <= '0;
    end else begin
      header_pending_q <= commit_valid;
      unit_pending_q <= unit_read;
      unit_pending_last_q <= units_left_q == UnitCountW'(1);
      if (commit_valid) begin
        busy_q <= 1'b1;
        desc_q <= commit_desc;
        requester_q <= commit_requester;
        die_q <= commit_die;
        place_q <= commit_place;
        units_known_q <= 1'b0;
      end else if (busy_q && done) begin
        busy_q <= 1'b0;
        units_known_q <= 1'b0;
      end
      if (header_pending_q) begin
        units_known_q <= 1'b1;
        units_left_q  <= stored_header.unit_count;
        unit_next_q   <= '0;
      end else if (unit_read) begin
        units_left_q <= units_left_q - 1'b1;
        unit_next_q  <= unit_next_q + 1'b1;
      end
    end
  end

  ppl_fifo #(
      .DEPTH (OutDepth),
      .data_t(out_beat_t)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_push),
      .in_ready(out_ready),
      .in_data(out_beat),
      .out_valid(out_valid),
      .out_ready(m_fl_req_tready),
      .out_data(out_head),
      .count(out_count)
  );

  assign m_fl_req_tvalid = out_valid;
  assign m_fl_req_tdata  = out_head.data;
  assign m_fl_req_tlast  = out_head.last;

  // checks
  logic [ppl_pkg::CHAN_W-1:0] header_channel;

  assign header_channel = ppl_pkg::die_channel(header.die);

  ppl_handshake_check #(
      .payload_t(out_beat_t)
  ) u_channel_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_fl_req_tvalid),
      .ready(m_fl_req_tready),
      .payload(out_head)
  );

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_valid && unit_read));
  a_commit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> issue_idle);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);
  a_units_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_pending_q |-> stored_header.unit_count <= 5'(ppl_pkg::UNITS_PER_PAGE));
  a_channel_die :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_pending_q |-> header_channel == ppl_pkg::CHAN_W'(Channel));

endmodule
