module ppl_fop_place #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned ReqW = ppl_fop_pkg::FOP_REQ_W,
    localparam int unsigned ClassW = ppl_fop_pkg::FOP_CLASS_W,
    localparam int unsigned OpW = ppl_fop_pkg::FL_OP_W,
    localparam int unsigned Places = ppl_fop_pkg::FOP_PLACES,
    localparam int unsigned PlaceW = ppl_fop_pkg::FOP_PLACE_W,
    localparam int unsigned Classes = ppl_fop_pkg::FOP_CLASSES,
    localparam int unsigned Ops = ppl_fop_pkg::FL_OPS,
    localparam int unsigned BlockW = ppl_pkg::SB_W,
    localparam int unsigned CtxW = ppl_pkg::CTX_W,
    localparam int unsigned DiesPerChannel = Cfg.dies_per_channel,
    localparam int unsigned LocalW = ppl_fop_pkg::fop_local_w(Cfg.dies_per_channel),
    localparam int unsigned CountW = $clog2(DiesPerChannel * Places + 1)
) (
    input logic clk,
    input logic rst_n,

    // a place is taken when the pick commits
    input logic commit_valid,
    input logic [LocalW-1:0] commit_die,
    input logic [ClassW-1:0] commit_cls,
    input logic [OpW-1:0] commit_op,
    input logic [BlockW-1:0] commit_block,
    input logic commit_data,
    output logic [PlaceW-1:0] commit_place,

    // routing record, written once the header has been read
    input logic record_valid,
    input logic [LocalW-1:0] record_die,
    input logic [PlaceW-1:0] record_place,
    input logic [ReqW-1:0] record_requester,
    input logic [CtxW-1:0] record_ctx,

    output logic [DiesPerChannel-1:0] log_room,
    output logic [DiesPerChannel-1:0] data_room,
    output logic [DiesPerChannel-1:0][Places-1:0] erase_inflight,
    output logic [DiesPerChannel-1:0][Places-1:0][BlockW-1:0] inflight_block,

    // status lookup and release
    input logic [LocalW-1:0] lookup_die,
    input logic [PlaceW-1:0] lookup_place,
    output logic lookup_valid,
    output logic [ReqW-1:0] lookup_requester,
    output logic [CtxW-1:0] lookup_ctx,
    output logic [OpW-1:0] lookup_op,
    output logic [BlockW-1:0] lookup_block,
    input logic release_valid,
    input logic [LocalW-1:0] release_die,
    input logic [PlaceW-1:0] release_place,

    output logic busy,
    output logic data_busy
);

  localparam logic [ClassW-1:0] LogClass = ClassW'(ppl_pkg::FCLS_LOG);
  localparam int unsigned DataCountW = $clog2(Places + 1);

  logic [DiesPerChannel-1:0][Places-1:0] valid_q;
  logic [DiesPerChannel-1:0][Places-1:0][ClassW-1:0] cls_q;
  logic [DiesPerChannel-1:0][Places-1:0][OpW-1:0] op_q;
  logic [DiesPerChannel-1:0][Places-1:0][BlockW-1:0] block_q;
  logic [DiesPerChannel-1:0][Places-1:0] data_q;
  logic [DiesPerChannel-1:0][Places-1:0][ReqW-1:0] requester_q;
  logic [DiesPerChannel-1:0][Places-1:0][CtxW-1:0] ctx_q;
  logic [DiesPerChannel-1:0][DataCountW-1:0] data_count;
  logic [DiesPerChannel-1:0][PlaceW-1:0] first_free;

  // room per die
  for (genvar d = 0; d < DiesPerChannel; d++) begin : g_room
    always_comb begin
      data_count[d] = '0;
      first_free[d] = '0;
      for (int p = Places - 1; p >= 0; p--) begin
        if (valid_q[d][p] && (cls_q[d][p] != LogClass)) begin
          data_count[d] = data_count[d] + 1'b1;
        end
        if (!valid_q[d][p]) begin
          first_free[d] = PlaceW'(p);
        end
      end
    end

    assign log_room[d] = valid_q[d] != '1;
    assign data_room[d] = log_room[d] &&
        (data_count[d] < DataCountW'(ppl_fop_pkg::FOP_DATA_PLACES));

    for (genvar p = 0; p < Places; p++) begin : g_erase
      assign erase_inflight[d][p] = valid_q[d][p] && (op_q[d][p] == ppl_pkg::FOP_ERASE);
      assign inflight_block[d][p] = block_q[d][p];
    end
  end

  assign commit_place = first_free[commit_die];

  // place table
  for (genvar d = 0; d < DiesPerChannel; d++) begin : g_die
    for (genvar p = 0; p < Places; p++) begin : g_place
      logic take;
      logic give;

      assign take = commit_valid && (commit_die == LocalW'(d)) && (commit_place == PlaceW'(p));
      assign give = release_valid && (release_die == LocalW'(d)) && (release_place == PlaceW'(p));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[d][p] <= 1'b0;
          cls_q[d][p] <= '0;
          op_q[d][p] <= '0;
          block_q[d][p] <= '0;
          data_q[d][p] <= 1'b0;
          requester_q[d][p] <= '0;
          ctx_q[d][p] <= '0;
        end else begin
          if (take) begin
            valid_q[d][p] <= 1'b1;
            cls_q[d][p] <= commit_cls;
            op_q[d][p] <= commit_op;
            block_q[d][p] <= commit_block;
            data_q[d][p] <= commit_data;
          end else if (give) begin
            valid_q[d][p] <= 1'b0;
          end
          if (record_valid && (record_die == LocalW'(d)) && (record_place == PlaceW'(p))) begin
            requester_q[d][p] <= record_requester;
            ctx_q[d][p] <= record_ctx;
          end
        end
      end
    end
  end

  // lookup, where a place number past the last matches nothing
  always_comb begin
    lookup_valid = 1'b0;
    lookup_requester = '0;
    lookup_ctx = '0;
    lookup_op = '0;
    lookup_block = '0;
    for (int p = 0; p < Places; p++) begin
      if (lookup_place == PlaceW'(p)) begin
        lookup_valid = valid_q[lookup_die][p];
        lookup_requester = requester_q[lookup_die][p];
        lookup_ctx = ctx_q[lookup_die][p];
        lookup_op = op_q[lookup_die][p];
        lookup_block = block_q[lookup_die][p];
      end
    end
  end

  // operations at the sequencer, per class and per operation
  logic [ClassW-1:0] release_cls;
  logic [OpW-1:0] release_op;

  always_comb begin
    release_cls = '0;
    release_op  = '0;
    for (int p = 0; p < Places; p++) begin
      if (release_place == PlaceW'(p)) begin
        release_cls = cls_q[release_die][p];
        release_op  = op_q[release_die][p];
      end
    end
  end
  assign busy = valid_q != '0;
  assign data_busy = (valid_q & data_q) != '0;

  // places held per class and operation
  logic [Classes-1:0][CountW-1:0] class_count;
  logic [Ops-1:0][CountW-1:0] op_count;

  for (genvar k = 0; k < Classes; k++) begin : g_class_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_count[k] <= '0;
      end else begin
        class_count[k] <= class_count[k] + CountW'(commit_valid && (commit_cls == ClassW'(k))) -
            CountW'(release_valid && (release_cls == ClassW'(k)));
      end
    end
  end

  for (genvar o = 0; o < Ops; o++) begin : g_op_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        op_count[o] <= '0;
      end else begin
        op_count[o] <= op_count[o] + CountW'(commit_valid && (commit_op == OpW'(o))) -
            CountW'(release_valid && (release_op == OpW'(o)));
      end
    end
  end

  // checks
  logic [CountW-1:0] total_places;
  logic [CountW-1:0] class_total;
  logic [CountW-1:0] op_total;

  always_comb begin
    total_places = '0;
    class_total = '0;
    op_total = '0;
    for (int d = 0; d < DiesPerChannel; d++) begin
      for (int p = 0; p < Places; p++) begin
        total_places = total_places + CountW'(valid_q[d][p]);
      end
    end
    for (int k = 0; k < Classes; k++) begin
      class_total = class_total + class_count[k];
    end
    for (int o = 0; o < Ops; o++) begin
      op_total = op_total + op_count[o];
    end
  end

  for (genvar d = 0; d < DiesPerChannel; d++) begin : g_checks
    a_data_places :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_count[d] <= DataCountW'(ppl_fop_pkg::FOP_DATA_PLACES));
  end

  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> ((commit_cls == LogClass) ? log_room[commit_die] : data_room[commit_die]));
  a_commit_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> !valid_q[commit_die][commit_place]);
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> release_place < PlaceW'(Places) && valid_q[release_die][release_place]);
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> valid_q[record_die][record_place]);
  a_class_total :
  assert property (@(posedge clk) disable iff (!rst_n) class_total == total_places);
  a_op_total :
  assert property (@(posedge clk) disable iff (!rst_n) op_total == total_places);

endmodule
