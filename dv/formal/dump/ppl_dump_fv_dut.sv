module ppl_dump_fv_dut
  import ppl_pkg::*;
  import ppl_dump_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic power_fail,
    input logic [FILTER_W-1:0] filter_cycles,
    input logic shutdown_req,
    input logic mounted,

    output logic pf_latched,
    output logic dump_active,
    output logic [PHASE_W-1:0] dump_phase,
    output logic dump_summary_skipped,

    input logic intake_idle,
    input logic [HZ_W:0] map_ops_in_flight,
    input logic data_busy,
    input logic gc_busy,
    input logic [SLOT_W:0] live_slots,
    input logic [SLOT_W:0] pending_commits,

    output logic dump_mode,
    output logic flush_req,

    output logic jrnl_flush_req,
    input logic jrnl_flush_done,
    output logic jrnl_summary_req,
    input logic jrnl_summary_done,
    output logic jrnl_commit_req,
    input logic jrnl_commit_done,
    input logic log_stopped,

    input logic [ENERGY_W-1:0] estimate,
    input logic [ENERGY_W-1:0] debt,

    input logic dram_error,
    input logic map_rsp_valid,
    input map_rsp_t map_rsp
);

  ppl_dump #(
      .Cfg(PPL_CFG_FORMAL)
  ) u_dump (
      .clk(clk),
      .rst_n(rst_n),
      .power_fail(power_fail),
      .filter_cycles(filter_cycles),
      .shutdown_req(shutdown_req),
      .mounted(mounted),
      .pf_latched(pf_latched),
      .dump_active(dump_active),
      .dump_phase(dump_phase),
      .dump_running(),
      .dump_done(),
      .dump_cause(),
      .dump_summary_written(),
      .dump_summary_skipped(dump_summary_skipped),
      .dump_units(),
      .intake_idle(intake_idle),
      .map_ops_in_flight(map_ops_in_flight),
      .data_busy(data_busy),
      .gc_busy(gc_busy),
      .live_slots(live_slots),
      .pending_commits(pending_commits),
      .dump_mode(dump_mode),
      .flush_req(flush_req),
      .flush_stream(),
      .jrnl_flush_req(jrnl_flush_req),
      .jrnl_flush_done(jrnl_flush_done),
      .jrnl_summary_req(jrnl_summary_req),
      .jrnl_summary_done(jrnl_summary_done),
      .jrnl_commit_req(jrnl_commit_req),
      .jrnl_commit_summary(),
      .jrnl_commit_reason(),
      .jrnl_commit_done(jrnl_commit_done),
      .log_stopped(log_stopped),
      .estimate(estimate),
      .debt(debt),
      .dram_error(dram_error),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp)
  );

endmodule
