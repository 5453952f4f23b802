module ppl_axi_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned WRITE_DEPTH = 4,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t,
    parameter type axi_ax_t = ppl_pkg::axi_ax_t,
    parameter type axi_w_t = ppl_pkg::axi_w_t,
    parameter type axi_b_t = ppl_pkg::axi_b_t,
    parameter type axi_r_t = ppl_pkg::axi_r_t
) (
    input logic clk,
    input logic rst_n,
    input axi_req_t client_req[N],
    output axi_rsp_t client_rsp[N],
    output axi_req_t dram_req,
    input axi_rsp_t dram_rsp
);

  localparam int unsigned CLIENT_W = ppl_pkg::AXI_CLIENT_ID_W;
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned SKID_DEPTH = 2;

  typedef logic [CLIENT_W-1:0] client_t;

  if (N < 1 || N > (1 << CLIENT_W)) begin : g_clients_check
    $error("ppl_axi_arb serves at most one client per value of the client id field");
  end

  // dram port
  logic dram_aw_valid;
  logic dram_w_valid;
  logic dram_ar_valid;
  logic dram_b_ready;
  logic dram_r_ready;
  axi_ax_t dram_aw;
  axi_w_t dram_w;
  axi_ax_t dram_ar;

  always_comb begin
    dram_req = '0;
    dram_req.aw_valid = dram_aw_valid;
    dram_req.aw = dram_aw;
    dram_req.w_valid = dram_w_valid;
    dram_req.w = dram_w;
    dram_req.ar_valid = dram_ar_valid;
    dram_req.ar = dram_ar;
    dram_req.b_ready = dram_b_ready;
    dram_req.r_ready = dram_r_ready;
  end

  // write address arbitration
  logic [N-1:0] aw_request;
  logic [N-1:0] aw_grant;
  logic [INDEX_W-1:0] aw_index;
  logic aw_take;
  logic aw_skid_ready;
  logic write_order_ready;
  axi_ax_t aw_granted;

  for (genvar g = 0; g < N; g++) begin : g_aw_request
    assign aw_request[g] = client_req[g].aw_valid;
  end

  ppl_rr_arb #(
      .N(N)
  ) u_aw_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(aw_request),
      .accept(aw_take),
      .grant(aw_grant),
      .grant_index(aw_index)
  );

  assign aw_take = (aw_request != '0) && aw_skid_ready && write_order_ready;

  always_comb begin
    aw_granted = client_req[aw_index].aw;
    aw_granted.id[CLIENT_W-1:0] = client_t'(aw_index);
  end

  ppl_fifo #(
      .DEPTH (SKID_DEPTH),
      .data_t(axi_ax_t)
  ) u_aw_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_take),
      .in_ready(aw_skid_ready),
      .in_data(aw_granted),
      .out_valid(dram_aw_valid),
      .out_ready(dram_rsp.aw_ready),
      .out_data(dram_aw),
      .count()
  );

  // granted writers in order, so write data follows the address order
  logic write_order_valid;
  logic [INDEX_W-1:0] write_client;
  logic w_take;
  logic w_skid_ready;
  axi_w_t w_selected;

  ppl_fifo #(
      .DEPTH (WRITE_DEPTH),
      .data_t(logic [INDEX_W-1:0])
  ) u_write_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_take),
      .in_ready(write_order_ready),
      .in_data(aw_index),
      .out_valid(write_order_valid),
      .out_ready(w_take && w_selected.last),
      .out_data(write_client),
      .count()
  );

  assign w_selected = client_req[write_client].w;
  assign w_take = write_order_valid && client_req[write_client].w_valid && w_skid_ready;

  ppl_fifo #(
      .DEPTH (SKID_DEPTH),
      .data_t(axi_w_t)
  ) u_w_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_take),
      .in_ready(w_skid_ready),
      .in_data(w_selected),
      .out_valid(dram_w_valid),
      .out_ready(dram_rsp.w_ready),
      .out_data(dram_w),
      .count()
  );

  // read address arbitration
  logic [N-1:0] ar_request;
  logic [N-1:0] ar_grant;
  logic [INDEX_W-1:0] ar_index;
  logic ar_take;
  logic ar_skid_ready;
  axi_ax_t ar_granted;

  for (genvar g = 0; g < N; g++) begin : g_ar_request
    assign ar_request[g] = client_req[g].ar_valid;
  end

  ppl_rr_arb #(
      .N(N)
  ) u_ar_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(ar_request),
      .accept(ar_take),
      .grant(ar_grant),
      .grant_index(ar_index)
  );

  assign ar_take = (ar_request != '0) && ar_skid_ready;

  always_comb begin
    ar_granted = client_req[ar_index].ar;
    ar_granted.id[CLIENT_W-1:0] = client_t'(ar_index);
  end

  ppl_fifo #(
      .DEPTH (SKID_DEPTH),
      .data_t(axi_ax_t)
  ) u_ar_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_take),
      .in_ready(ar_skid_ready),
      .in_data(ar_granted),
      .out_valid(dram_ar_valid),
      .out_ready(dram_rsp.ar_ready),
      .out_data(dram_ar),
      .count()
  );

  // write responses, routed by the client field of the id
  logic b_valid;
  logic b_ready;
  axi_b_t b_head;
  client_t b_client;
  axi_b_t b_client_view;

  ppl_fifo #(
      .DEPTH (SKID_DEPTH),
      .data_t(axi_b_t)
  ) u_b_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dram_rsp.b_valid),
      .in_ready(dram_b_ready),
      .in_data(dram_rsp.b),
      .out_valid(b_valid),
      .out_ready(b_ready),
      .out_data(b_head),
      .count()
  );

  assign b_client = b_head.id[CLIENT_W-1:0];

  always_comb begin
    b_client_view = b_head;
    b_client_view.id[CLIENT_W-1:0] = '0;
  end

  // read data, routed the same way
  logic r_valid;
  logic r_ready;
  axi_r_t r_head;
  client_t r_client;
  axi_r_t r_client_view;

  ppl_fifo #(
      .DEPTH (SKID_DEPTH),
      .data_t(axi_r_t)
  ) u_r_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dram_rsp.r_valid),
      .in_ready(dram_r_ready),
      .in_data(dram_rsp.r),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data(r_head),
      .count()
  );

  assign r_client = r_head.id[CLIENT_W-1:0];

  always_comb begin
    r_client_view = r_head;
    r_client_view.id[CLIENT_W-1:0] = '0;
  end

  // client ports
  always_comb begin
    b_ready = 1'b0;
    r_ready = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (b_client == client_t'(i)) begin
        b_ready = client_req[i].b_ready;
      end
      if (r_client == client_t'(i)) begin
        r_ready = client_req[i].r_ready;
      end
    end
  end

  logic [N-1:0] client_aw_ready;
  logic [N-1:0] client_w_ready;
  logic [N-1:0] client_ar_ready;
  logic [N-1:0] client_b_valid;
  logic [N-1:0] client_r_valid;

  for (genvar g = 0; g < N; g++) begin : g_client
    assign client_aw_ready[g] = aw_grant[g] && aw_skid_ready && write_order_ready;
    assign client_w_ready[g]  = write_order_valid && (write_client == INDEX_W'(g)) && w_skid_ready;
    assign client_ar_ready[g] = ar_grant[g] && ar_skid_ready;
    assign client_b_valid[g]  = b_valid && (b_client == client_t'(g));
    assign client_r_valid[g]  = r_valid && (r_client == client_t'(g));
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      client_rsp[i] = '0;
      client_rsp[i].aw_ready = client_aw_ready[i];
      client_rsp[i].w_ready = client_w_ready[i];
      client_rsp[i].ar_ready = client_ar_ready[i];
      client_rsp[i].b_valid = client_b_valid[i];
      client_rsp[i].b = b_client_view;
      client_rsp[i].r_valid = client_r_valid[i];
      client_rsp[i].r = r_client_view;
    end
  end

  // verilog_format: off
  // handshakes on the client side
  for (genvar g = 0; g < N; g++) begin : g_client_checks
    ppl_handshake_check #(
        .payload_t(axi_ax_t)
    ) u_aw_check (
        .clk(clk),
        .rst_n(rst_n),
        .valid(client_req[g].aw_valid),
        .ready(client_aw_ready[g]),
        .payload(client_req[g].aw)
    );

    ppl_handshake_check #(
        .payload_t(axi_w_t)
    ) u_w_check (
        .clk(clk),
        .rst_n(rst_n),
        .valid(client_req[g].w_valid),
        .ready(client_w_ready[g]),
        .payload(client_req[g].w)
    );

    ppl_handshake_check #(
        .payload_t(axi_ax_t)
    ) u_ar_check (
        .clk(clk),
        .rst_n(rst_n),
        .valid(client_req[g].ar_valid),
        .ready(client_ar_ready[g]),
        .payload(client_req[g].ar)
    );

    ppl_handshake_check #(
        .payload_t(axi_b_t)
    ) u_b_check (
        .clk(clk),
        .rst_n(rst_n),
        .valid(client_b_valid[g]),
        .ready(client_req[g].b_ready),
        .payload(b_client_view)
    );

    ppl_handshake_check #(
        .payload_t(axi_r_t)
    ) u_r_check (
        .clk(clk),
        .rst_n(rst_n),
        .valid(client_r_valid[g]),
        .ready(client_req[g].r_ready),
        .payload(r_client_view)
    );

    a_client_aw_id :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_req[g].aw_valid |-> client_req[g].aw.id[CLIENT_W-1:0] == '0);
    a_client_ar_id :
    assert property (@(posedge clk) disable iff (!rst_n)
        client_req[g].ar_valid |-> client_req[g].ar.id[CLIENT_W-1:0] == '0);
  end

  // handshakes on the dram side
  ppl_handshake_check #(
      .payload_t(axi_ax_t)
  ) u_dram_aw_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dram_aw_valid),
      .ready(dram_rsp.aw_ready),
      .payload(dram_aw)
  );

  ppl_handshake_check #(
      .payload_t(axi_w_t)
  ) u_dram_w_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dram_w_valid),
      .ready(dram_rsp.w_ready),
      .payload(dram_w)
  );

  ppl_handshake_check #(
      .payload_t(axi_ax_t)
  ) u_dram_ar_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dram_ar_valid),
      .ready(dram_rsp.ar_ready),
      .payload(dram_ar)
  );

  ppl_handshake_check #(
      .payload_t(axi_b_t)
  ) u_dram_b_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dram_rsp.b_valid),
      .ready(dram_b_ready),
      .payload(dram_rsp.b)
  );

  ppl_handshake_check #(
      .payload_t(axi_r_t)
  ) u_dram_r_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dram_rsp.r_valid),
      .ready(dram_r_ready),
      .payload(dram_rsp.r)
  );

  if (N < (1 << CLIENT_W)) begin : g_client_range_checks
    a_b_client_range :
    assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_client <= client_t'(N - 1));
    a_r_client_range :
    assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r_client <= client_t'(N - 1));
  end
  // verilog_format: on

endmodule
