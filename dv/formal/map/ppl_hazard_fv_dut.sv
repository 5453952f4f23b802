module ppl_hazard_fv_dut
  import ppl_pkg::*;
#(
    localparam int unsigned ENTRIES = PPL_CFG_FORMAL.map_inflight,
    localparam int unsigned SOURCES = 5
) (
    input logic clk,
    input logic rst_n,

    input logic host_valid,
    output logic host_ready,
    input map_req_t host_req,
    input logic trim_valid,
    output logic trim_ready,
    input map_req_t trim_req,
    input logic cq_valid,
    output logic cq_ready,
    input map_req_t cq_req,
    input logic gq_valid,
    output logic gq_ready,
    input map_req_t gq_req,
    input logic rq_valid,
    output logic rq_ready,
    input map_req_t rq_req,

    input logic range_active,
    input lpa_t range_next,
    input logic [LPA_W:0] range_end,

    input logic lock_req_valid,
    input logic [SEG_W-1:0] lock_req_seg,
    output logic lock_granted,
    input logic lock_release,

    output logic map_req_valid,
    input logic map_req_ready,
    output map_req_t map_req,
    input logic map_rsp_valid,
    input map_rsp_t map_rsp,

    // tracker state for the inductive lemmas
    output logic [ENTRIES-1:0] cam_valid,
    output logic [ENTRIES-1:0][LPA_W-1:0] cam_lpa,
    output logic last_valid,
    output logic [ENTRIES-1:0] last_mask,
    output lpa_t last_lpa,
    output logic [SOURCES-1:0] issue_valid,
    output logic [SOURCES-1:0][LPA_W-1:0] issue_lpa,
    output logic [SOURCES-1:0][ENTRIES-1:0] issue_match
);

  ppl_cmd_hazard #(
      .Cfg(PPL_CFG_FORMAL)
  ) u_hazard (
      .clk(clk),
      .rst_n(rst_n),
      .host_valid(host_valid),
      .host_ready(host_ready),
      .host_req(host_req),
      .host_empty(),
      .trim_valid(trim_valid),
      .trim_ready(trim_ready),
      .trim_req(trim_req),
      .trim_issue(),
      .cq_valid(cq_valid),
      .cq_ready(cq_ready),
      .cq_req(cq_req),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_req(gq_req),
      .rq_valid(rq_valid),
      .rq_ready(rq_ready),
      .rq_req(rq_req),
      .range_active(range_active),
      .range_next(range_next),
      .range_end(range_end),
      .lock_req_valid(lock_req_valid),
      .lock_req_seg(lock_req_seg),
      .lock_granted(lock_granted),
      .lock_release(lock_release),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .inflight_count()
  );

  assign cam_valid = u_hazard.cam_valid_q;
  assign last_valid = u_hazard.last_valid_q;
  assign last_mask = u_hazard.last_mask_q;
  assign last_lpa = u_hazard.last_lpa_q;

  for (genvar g = 0; g < ENTRIES; g++) begin : g_entry
    assign cam_lpa[g] = u_hazard.cam_lpa_q[g];
  end

  for (genvar g = 0; g < SOURCES; g++) begin : g_source
    assign issue_valid[g] = u_hazard.g_src[g].u_src.i_valid_q;
    assign issue_lpa[g] = u_hazard.g_src[g].u_src.i_req_q.lpa;
    assign issue_match[g] = u_hazard.g_src[g].u_src.i_match_q;
  end

endmodule
