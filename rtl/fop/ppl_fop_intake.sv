module ppl_fop_intake #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type req_hdr_t = ppl_pkg::fl_req_hdr_t,
    localparam int unsigned Requesters = ppl_fop_pkg::FOP_REQUESTERS,
    localparam int unsigned Channels = ppl_pkg::CHANNELS,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W,
    localparam int unsigned ReqW = ppl_fop_pkg::FOP_REQ_W,
    localparam int unsigned ClassW = ppl_fop_pkg::FOP_CLASS_W,
    localparam int unsigned DiesPerChannel = Cfg.dies_per_channel,
    localparam int unsigned LocalW = ppl_fop_pkg::fop_local_w(Cfg.dies_per_channel)
) (
    input logic clk,
    input logic rst_n,

    input logic [Requesters-1:0] req_valid,
    output logic [Requesters-1:0] req_ready,
    input logic [Requesters-1:0][DataW-1:0] req_data,
    input logic [Requesters-1:0] req_last,
    input logic [Requesters-1:0][ClassW-1:0] req_cls,
    input logic prg_retry,

    input logic [Channels-1:0][DiesPerChannel-1:0] log_intake_room,
    input logic [Channels-1:0][DiesPerChannel-1:0] data_intake_room,

    output logic [Channels-1:0] beat_valid,
    output logic [Channels-1:0] beat_start,
    output logic [Channels-1:0] beat_header,
    output logic [Channels-1:0][ReqW-1:0] beat_requester,
    output logic [Channels-1:0][ClassW-1:0] beat_cls,
    output logic [Channels-1:0][DataW-1:0] beat_data,
    output logic [Channels-1:0] beat_last,

    // operations taken in without admission, in the cycle of their header
    output logic [Channels-1:0] nrg_issue_valid,
    output ppl_fop_pkg::fop_cost_e [Channels-1:0] nrg_issue_class
);

  localparam int unsigned ChanW = ppl_pkg::CHAN_W;

  // ready stays low during reset and in the first cycle after it
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // header decode per requester
  logic [Requesters-1:0] req_retry;
  logic [Requesters-1:0] body_q;
  logic [Requesters-1:0][ChanW-1:0] body_channel_q;
  logic [Requesters-1:0][ChanW-1:0] header_channel;
  logic [Requesters-1:0] header_room;
  logic [Requesters-1:0] admitted;
  ppl_fop_pkg::fop_cost_e [Requesters-1:0] cost;

  for (genvar r = 0; r < Requesters; r++) begin : g_decode
    // only the die and the operation are decoded here
    /* verilator lint_off UNUSEDSIGNAL */
    req_hdr_t header;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [LocalW-1:0] header_local;

    assign header = req_hdr_t'(req_data[r]);
    assign header_channel[r] = ppl_pkg::die_channel(header.die);
    assign header_local = header.die[ChanW+:LocalW];
    assign header_room[r] = (req_cls[r] == ClassW'(ppl_pkg::FCLS_LOG)) ?
        log_intake_room[header_channel[r]][header_local] :
        data_intake_room[header_channel[r]][header_local];
    assign req_retry[r] = (r == int'(ppl_fop_pkg::FOP_REQ_PRG)) && prg_retry;
    assign admitted[r] = ppl_fop_pkg::fop_admitted(ReqW'(r), req_cls[r], req_retry[r]);
    assign cost[r] = ppl_fop_pkg::fop_cost(ReqW'(r), header.op);
  end

  // A channel is held by one requester from its header to its last beat. Headers are arbitrated
  // one cycle ahead on the requests of the cycle before, which hold still until they are taken. No
  // grant follows a cycle in which the channel took a header, so the room seen by the arbitration
  // can only have grown by the time the header is taken, and ready comes from registers alone.
  // A granted header is therefore always taken in the next cycle, so its take and its energy event
  // are registered with the grant and no port reaches them.
  logic [Channels-1:0][Requesters-1:0] grant_q;
  logic [Channels-1:0] issue_valid_q;
  ppl_fop_pkg::fop_cost_e [Channels-1:0] issue_class_q;
  logic [Channels-1:0][Requesters-1:0] take;
  logic [Channels-1:0][Requesters-1:0] header_take;
  logic [Channels-1:0] locked;
  logic [Channels-1:0][Requesters-1:0] select;
  logic [Requesters-1:0] header_ready;
  logic [Requesters-1:0] taken;

  for (genvar r = 0; r < Requesters; r++) begin : g_header_ready
    logic [Channels-1:0] granted;

    for (genvar c = 0; c < Channels; c++) begin : g_granted
      assign granted[c] = grant_q[c][r];
    end

    assign header_ready[r] = active_q && !body_q[r] && (granted != '0);
    assign req_ready[r] = body_q[r] || header_ready[r];
    assign taken[r] = req_valid[r] && req_ready[r];
  end

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    logic [Requesters-1:0] owner;
    logic [Requesters-1:0] request;
    logic [Requesters-1:0] grant;
    logic lock_next;
    logic hold_grant;

    for (genvar r = 0; r < Requesters; r++) begin : g_request
      assign owner[r] = body_q[r] && (body_channel_q[r] == ChanW'(c));
      assign take[c][r] = req_valid[r] && (owner[r] || (grant_q[c][r] && header_ready[r]));
      assign request[r] = active_q && req_valid[r] && !body_q[r] && !taken[r] &&
          (header_channel[r] == ChanW'(c)) && header_room[r];
    end

    assign locked[c] = owner != '0;

    // held next cycle unless the owner's last beat goes now, or held from now by a new header
    assign lock_next = ((owner & req_valid & ~req_last) != '0) ||
        ((take[c] & ~owner & ~req_last) != '0) || (locked[c] && ((owner & req_valid) == '0));

    assign header_take[c] = take[c] & ~owner;
    assign hold_grant = lock_next || (grant_q[c] != '0);

    ppl_rr_arb #(
        .N(Requesters)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(request),
        .accept(!hold_grant && (request != '0)),
        .grant(grant),
        .grant_index()
    );

    // energy event of the granted header
    logic grant_unadmitted;
    ppl_fop_pkg::fop_cost_e grant_cost;

    always_comb begin
      grant_unadmitted = 1'b0;
      grant_cost = ppl_fop_pkg::FOP_COST_TLC_PROG;
      for (int r = 0; r < Requesters; r++) begin
        if (grant[r]) begin
          grant_unadmitted = !admitted[r];
          grant_cost = cost[r];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grant_q[c] <= '0;
        issue_valid_q[c] <= 1'b0;
        issue_class_q[c] <= ppl_fop_pkg::FOP_COST_TLC_PROG;
      end else begin
        grant_q[c] <= hold_grant ? '0 : grant;
        issue_valid_q[c] <= !hold_grant && grant_unadmitted;
        if (!hold_grant) begin
          issue_class_q[c] <= grant_cost;
        end
      end
    end

    // the beat is selected by the registered owner or grant, so no port reaches the select lines
    assign select[c] = locked[c] ? owner : grant_q[c];

    always_comb begin
      beat_requester[c] = '0;
      beat_cls[c] = '0;
      beat_data[c] = '0;
      beat_last[c] = 1'b0;
      for (int r = 0; r < Requesters; r++) begin
        if (select[c][r]) begin
          beat_requester[c] = ReqW'(r);
          beat_cls[c] = req_cls[r];
          beat_data[c] = req_data[r];
          beat_last[c] = req_last[r];
        end
      end
    end

    assign beat_valid[c] = take[c] != '0;
    assign beat_start[c] = grant_q[c] != '0;
    assign beat_header[c] = !locked[c];
    assign nrg_issue_valid[c] = issue_valid_q[c];
    assign nrg_issue_class[c] = issue_class_q[c];
  end

  for (genvar r = 0; r < Requesters; r++) begin : g_body
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        body_q[r] <= 1'b0;
        body_channel_q[r] <= '0;
      end else if (taken[r]) begin
        if (!body_q[r]) begin
          body_channel_q[r] <= header_channel[r];
        end
        body_q[r] <= !req_last[r];
      end
    end
  end

  // checks
  for (genvar r = 0; r < Requesters; r++) begin : g_checks
    // the checks read only the routing fields
    /* verilator lint_off UNUSEDSIGNAL */
    req_hdr_t header;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ppl_pkg::UNIT_W:0] units_left_q;
    logic [Channels-1:0] takers;

    assign header = req_hdr_t'(req_data[r]);

    for (genvar c = 0; c < Channels; c++) begin : g_takers
      assign takers[c] = take[c][r];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        units_left_q <= '0;
      end else if (taken[r]) begin
        units_left_q <= body_q[r] ? units_left_q - 1'b1 : header.unit_count;
      end
    end

    ppl_handshake_check #(
        .payload_t(logic [DataW+ClassW+1:0])
    ) u_req_check (
        .clk(clk),
        .rst_n(rst_n),
        .valid(req_valid[r]),
        .ready(req_ready[r]),
        .payload({req_data[r], req_cls[r], req_last[r], req_retry[r]})
    );

    a_header_class :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[r] && !body_q[r] |-> req_cls[r] < ClassW'(ppl_fop_pkg::FOP_CLASSES));
    a_header_units :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[r] && !body_q[r] |->
        header.unit_count <= 5'(ppl_pkg::UNITS_PER_PAGE) &&
        (req_last[r] == (header.unit_count == 0)));
    a_header_die :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[r] && !body_q[r] |-> (header.die >> ChanW) < ppl_pkg::DIE_W'(DiesPerChannel));
    a_unit_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[r] && body_q[r] |-> req_last[r] == (units_left_q == 1));
    a_taken_once :
    assert property (@(posedge clk) disable iff (!rst_n) taken[r] |-> $onehot(takers));
  end

  for (genvar c = 0; c < Channels; c++) begin : g_channel_checks
    ppl_fop_pkg::fop_cost_e header_cost;

    always_comb begin
      header_cost = ppl_fop_pkg::FOP_COST_TLC_PROG;
      for (int r = 0; r < Requesters; r++) begin
        if (grant_q[c][r]) begin
          header_cost = cost[r];
        end
      end
    end

    a_one_take :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take[c]));
    a_grant_one :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_q[c]));
    a_grant_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_q[c] != '0 |-> !locked[c] && ((grant_q[c] & ~header_room) == '0));
    a_take_selected :
    assert property (@(posedge clk) disable iff (!rst_n) (take[c] & ~select[c]) == '0);
    a_grant_taken :
    assert property (@(posedge clk) disable iff (!rst_n) header_take[c] == grant_q[c]);
    a_start_header :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_start[c] == (beat_valid[c] && beat_header[c]));
    a_issue_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        nrg_issue_valid[c] == ((header_take[c] & ~admitted) != '0));
    a_issue_class :
    assert property (@(posedge clk) disable iff (!rst_n)
        nrg_issue_valid[c] |-> nrg_issue_class[c] == header_cost);
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> req_ready == '0);

endmodule
