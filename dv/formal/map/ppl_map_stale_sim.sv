module ppl_map_stale_sim
  import ppl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [AXI_ADDR_W-1:0] map_base,
    input logic map_req_valid,
    input logic map_req_ready,
    input map_req_t map_req,
    input logic map_rsp_valid,
    input map_rsp_t map_rsp,
    input axi_req_t dram_req,
    input axi_rsp_t dram_rsp,
    input logic dur_rd_valid,
    input slot_t dur_rd_slot,
    input logic dur_rd_superseded
);

  // The watched LPA is the one named by +stale_watch_lpa, or else the LPA of the first install.
  // Its entry before the first write is not known here, so the checks start with that write.
  lpa_t plusarg_lpa;
  logic plusarg_given;
  logic watch_set_q;
  lpa_t watch_q;
  lpa_t watched_lpa;
  logic first_install;

  initial begin
    int unsigned value;
    plusarg_given = $value$plusargs("stale_watch_lpa=%d", value);
    plusarg_lpa = lpa_t'(value);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_set_q <= 1'b0;
      watch_q <= '0;
    end else if (!watch_set_q && first_install) begin
      watch_set_q <= 1'b1;
      watch_q <= map_req.lpa;
    end
  end

  // The first install arms the checks in its own cycle. Until then the watched LPA is one that
  // no op names, and no write to the LPA it picks can be waiting, because the install is the only
  // op on it in flight.
  assign first_install = map_req_valid && map_req_ready && map_req.op == MOP_INSTALL;
  assign watched_lpa = plusarg_given ? plusarg_lpa : (watch_set_q ? watch_q : (first_install ? map_req.lpa : '1));

  ppl_map_stale_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .watched_lpa(watched_lpa),
      .init_valid(1'b0),
      .init_entry('0),
      .map_base(map_base),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_superseded(dur_rd_superseded),
      .watched_issued(),
      .watched_busy(),
      .watched_record(),
      .pairing_idle()
  );

endmodule
