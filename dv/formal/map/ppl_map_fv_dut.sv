module ppl_map_fv_dut
  import ppl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic map_req_valid,
    output logic map_req_ready,
    input map_req_t map_req,
    output logic map_rsp_valid,
    output map_rsp_t map_rsp,

    output axi_req_t dram_req,
    input axi_rsp_t dram_rsp,
    input logic [AXI_ADDR_W-1:0] map_base,
    output logic dur_rd_valid,
    output slot_t dur_rd_slot,
    input entry_t dur_rd_data,
    input logic dur_rd_superseded,
    input logic frd_req_ready,
    output logic delta_valid,
    input logic delta_credit,
    output logic replay_written
);

  ppl_map #(
      .Cfg(ppl_fv_pkg::PPL_CFG_MAP_PROOF)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp),
      .map_base(map_base),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_data(dur_rd_data),
      .dur_rd_superseded(dur_rd_superseded),
      .frd_req_valid(),
      .frd_req_ready(frd_req_ready),
      .frd_req_data(),
      .frd_req_last(),
      .frd_sts_valid(1'b0),
      .frd_sts_data('0),
      .frd_sts_last(1'b0),
      .hrd_sts_valid(),
      .hrd_sts_cmd_id(),
      .hrd_sts_ok(),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .sevt_valid(),
      .sevt(),
      .delta_valid(delta_valid),
      .delta(),
      .delta_credit(delta_credit),
      .rd_lookup_count(),
      .rd_queued_count(),
      .rec_drop_valid(),
      .rec_drop_count(),
      .read_skip_valid(),
      .fatal(),
      .op_error(),
      .inflight_count(),
      .replay_written(replay_written)
  );

endmodule
