module ppl_fop_status #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type sts_hdr_t = ppl_pkg::fl_sts_hdr_t,
    parameter int unsigned Channel = 0,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W,
    localparam int unsigned ReqW = ppl_fop_pkg::FOP_REQ_W,
    localparam int unsigned OpW = ppl_fop_pkg::FL_OP_W,
    localparam int unsigned PlaceW = ppl_fop_pkg::FOP_PLACE_W,
    localparam int unsigned EpochW = ppl_fop_pkg::FOP_EPOCH_W,
    localparam int unsigned BlockW = ppl_pkg::SB_W,
    localparam int unsigned DieW = ppl_pkg::DIE_W,
    localparam int unsigned CtxW = ppl_pkg::CTX_W,
    localparam int unsigned DiesPerChannel = Cfg.dies_per_channel,
    localparam int unsigned LocalW = ppl_fop_pkg::fop_local_w(Cfg.dies_per_channel)
) (
    input logic clk,
    input logic rst_n,
    input logic [EpochW-1:0] epoch,

    input logic s_fl_sts_tvalid,
    output logic s_fl_sts_tready,
    input logic [DataW-1:0] s_fl_sts_tdata,
    input logic s_fl_sts_tlast,

    // place lookup and release
    output logic [LocalW-1:0] lookup_die,
    output logic [PlaceW-1:0] lookup_place,
    input logic lookup_valid,
    input logic [ReqW-1:0] lookup_requester,
    input logic [CtxW-1:0] lookup_ctx,
    input logic [OpW-1:0] lookup_op,
    input logic [BlockW-1:0] lookup_block,
    output logic release_valid,
    output logic [LocalW-1:0] release_die,
    output logic [PlaceW-1:0] release_place,
    output logic nrg_done_valid,
    output ppl_fop_pkg::fop_cost_e nrg_done_class,

    // statuses toward the requesters
    output logic msg_valid,
    input logic msg_ready,
    output logic [ReqW-1:0] msg_requester,
    output logic [DataW-1:0] msg_data,
    output logic msg_last,

    // failed programs and erases toward the block manager
    output logic bad_valid,
    input logic bad_ready,
    output logic [BlockW-1:0] bad_block,
    output logic [DieW-1:0] bad_die
);

  localparam int unsigned ChanW = ppl_pkg::CHAN_W;
  localparam int unsigned MsgDepth = 2;
  localparam int unsigned BadDepth = 2;

  typedef struct packed {
    logic [ReqW-1:0] requester;
    logic last;
    logic [DataW-1:0] data;
  } msg_t;

  typedef struct packed {
    logic [BlockW-1:0] block;
    logic [DieW-1:0]   die;
  } bad_t;

  logic msg_in_ready;
  logic bad_in_ready;
  logic beat;
  logic header_beat;
  logic in_message_q;
  logic keep_q;
  logic [ReqW-1:0] requester_q;
  logic [LocalW-1:0] die_q;
  logic [PlaceW-1:0] place_q;

  assign s_fl_sts_tready = msg_in_ready && bad_in_ready;
  assign beat = s_fl_sts_tvalid && s_fl_sts_tready;
  assign header_beat = beat && !in_message_q;

  // header decode
  sts_hdr_t header;
  ppl_fop_pkg::fop_op_id_t op_id;
  logic [DieW-1:0] local_wide;
  logic [ChanW-1:0] die_channel;
  logic channel_match;
  logic epoch_match;
  logic keep;

  assign header = sts_hdr_t'(s_fl_sts_tdata);
  assign op_id = ppl_fop_pkg::fop_op_id_t'(header.op_id);
  assign local_wide = op_id.die >> ChanW;
  assign lookup_die = local_wide[LocalW-1:0];
  assign lookup_place = op_id.place;
  assign die_channel = ppl_pkg::die_channel(op_id.die);
  assign channel_match = (die_channel == ChanW'(Channel)) && (local_wide < DieW'(DiesPerChannel)) &&
      (op_id.reserved == '0);
  assign epoch_match = op_id.epoch == epoch;

  // a status for no outstanding operation, such as one from before the last reset, is dropped with
  // its unit beats
  assign keep = epoch_match && channel_match && lookup_valid;

  // The place is freed with the last beat of the status, because the sequencer holds the op id
  // until its unit beats have gone.
  assign release_valid = beat && s_fl_sts_tlast && (header_beat ? keep : keep_q);
  assign release_die = header_beat ? lookup_die : die_q;
  assign release_place = header_beat ? lookup_place : place_q;

  // the energy unit hears of a status one cycle late, which only keeps the debt high a cycle longer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrg_done_valid <= 1'b0;
      nrg_done_class <= ppl_fop_pkg::FOP_COST_TLC_PROG;
    end else begin
      nrg_done_valid <= release_valid;
      if (header_beat) begin
        nrg_done_class <= ppl_fop_pkg::fop_cost(lookup_requester, lookup_op);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_message_q <= 1'b0;
      keep_q <= 1'b0;
      requester_q <= '0;
      die_q <= '0;
      place_q <= '0;
    end else if (beat) begin
      in_message_q <= !s_fl_sts_tlast;
      if (!in_message_q) begin
        keep_q <= keep;
        requester_q <= lookup_requester;
        die_q <= lookup_die;
        place_q <= lookup_place;
      end
    end
  end

  // statuses with the requester's context restored
  sts_hdr_t routed_header;
  logic msg_push;
  msg_t msg_in;
  msg_t msg_out;

  always_comb begin
    routed_header = header;
    routed_header.op_id = lookup_ctx;
  end

  assign msg_push = beat && (in_message_q ? keep_q : keep);
  assign msg_in.requester = in_message_q ? requester_q : lookup_requester;
  assign msg_in.last = s_fl_sts_tlast;
  assign msg_in.data = in_message_q ? s_fl_sts_tdata : DataW'(routed_header);

  ppl_fifo #(
      .DEPTH (MsgDepth),
      .data_t(msg_t)
  ) u_msg (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(msg_push),
      .in_ready(msg_in_ready),
      .in_data(msg_in),
      .out_valid(msg_valid),
      .out_ready(msg_ready),
      .out_data(msg_out),
      .count()
  );

  assign msg_requester = msg_out.requester;
  assign msg_data = msg_out.data;
  assign msg_last = msg_out.last;

  // bad events
  logic lookup_program;
  logic failed;
  logic bad_push;
  bad_t bad_in;
  bad_t bad_out;

  assign lookup_program = ppl_fop_pkg::fop_is_program(lookup_op);
  assign failed = (header.result == ppl_pkg::FRES_FAIL) &&
      (lookup_program || (lookup_op == ppl_pkg::FOP_ERASE));
  assign bad_push = header_beat && keep && failed;
  assign bad_in.block = lookup_block;
  assign bad_in.die = op_id.die;

  ppl_fifo #(
      .DEPTH (BadDepth),
      .data_t(bad_t)
  ) u_bad (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bad_push),
      .in_ready(bad_in_ready),
      .in_data(bad_in),
      .out_valid(bad_valid),
      .out_ready(bad_ready),
      .out_data(bad_out),
      .count()
  );

  assign bad_block = bad_out.block;
  assign bad_die   = bad_out.die;

  // checks
  ppl_handshake_check #(
      .payload_t(logic [DataW:0])
  ) u_status_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(s_fl_sts_tvalid),
      .ready(s_fl_sts_tready),
      .payload({s_fl_sts_tdata, s_fl_sts_tlast})
  );

  c_stray_status :
  cover property (@(posedge clk) disable iff (!rst_n) header_beat && !keep);
  a_units_only_for_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_beat && keep && (lookup_op != ppl_pkg::FOP_READ) |-> s_fl_sts_tlast);
  a_msg_room :
  assert property (@(posedge clk) disable iff (!rst_n) msg_push |-> msg_in_ready);
  a_bad_room :
  assert property (@(posedge clk) disable iff (!rst_n) bad_push |-> bad_in_ready);

endmodule
