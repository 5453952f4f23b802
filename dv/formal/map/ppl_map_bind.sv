bind ppl_map ppl_map_stale_sim u_stale_sim (
    .clk(clk),
    .rst_n(rst_n),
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
    .dur_rd_superseded(dur_rd_superseded)
);
