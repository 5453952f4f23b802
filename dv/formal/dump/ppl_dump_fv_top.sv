module ppl_dump_fv_top
  import ppl_pkg::*;
  import ppl_dump_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic power_fail,
    input logic [FILTER_W-1:0] filter_cycles,
    input logic shutdown_req,
    input logic mounted,

    input logic intake_idle,
    input logic [HZ_W:0] map_ops_in_flight,
    input logic data_busy,
    input logic gc_busy,
    input logic [SLOT_W:0] live_slots,
    input logic [SLOT_W:0] pending_commits,

    input logic jrnl_flush_done,
    input logic jrnl_summary_done,
    input logic jrnl_commit_done,
    input logic log_stopped,

    input logic [ENERGY_W-1:0] estimate,
    input logic [ENERGY_W-1:0] debt,

    input logic dram_error,
    input logic map_rsp_valid,
    input map_rsp_t map_rsp
);

  logic pf_latched;
  logic dump_active;
  logic [PHASE_W-1:0] dump_phase;
  logic dump_summary_skipped;
  logic dump_mode;
  logic flush_req;
  logic jrnl_flush_req;
  logic jrnl_summary_req;
  logic jrnl_commit_req;
  logic units_prompt;

  ppl_dump_fv_dut u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .power_fail(power_fail),
      .filter_cycles(filter_cycles),
      .shutdown_req(shutdown_req),
      .mounted(mounted),
      .pf_latched(pf_latched),
      .dump_active(dump_active),
      .dump_phase(dump_phase),
      .dump_summary_skipped(dump_summary_skipped),
      .intake_idle(intake_idle),
      .map_ops_in_flight(map_ops_in_flight),
      .data_busy(data_busy),
      .gc_busy(gc_busy),
      .live_slots(live_slots),
      .pending_commits(pending_commits),
      .dump_mode(dump_mode),
      .flush_req(flush_req),
      .jrnl_flush_req(jrnl_flush_req),
      .jrnl_flush_done(jrnl_flush_done),
      .jrnl_summary_req(jrnl_summary_req),
      .jrnl_summary_done(jrnl_summary_done),
      .jrnl_commit_req(jrnl_commit_req),
      .jrnl_commit_done(jrnl_commit_done),
      .log_stopped(log_stopped),
      .estimate(estimate),
      .debt(debt),
      .dram_error(dram_error),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp)
  );

  ppl_dump_progress_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .dump_active(dump_active),
      .dump_phase(dump_phase),
      .dump_summary_skipped(dump_summary_skipped),
      .intake_idle(intake_idle),
      .map_ops_in_flight(map_ops_in_flight),
      .data_busy(data_busy),
      .gc_busy(gc_busy),
      .live_slots(live_slots),
      .pending_commits(pending_commits),
      .jrnl_flush_req(jrnl_flush_req),
      .jrnl_flush_done(jrnl_flush_done),
      .jrnl_summary_req(jrnl_summary_req),
      .jrnl_summary_done(jrnl_summary_done),
      .jrnl_commit_req(jrnl_commit_req),
      .log_stopped(log_stopped),
      .dram_error(dram_error),
      .units_prompt(units_prompt)
  );

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
    assume (live_slots <= (SLOT_W + 1)'(PPL_CFG_FORMAL.slots));
    assume (pending_commits <= (SLOT_W + 1)'(PPL_CFG_FORMAL.slots));
    assume (units_prompt);
  end

  // reachability of the end of a dump, with and without a summary
  always_comb begin
    if (rst_n) begin
      cover (jrnl_commit_req && jrnl_summary_req == 1'b0 && !dump_summary_skipped);
      cover (jrnl_commit_req && dump_summary_skipped);
    end
  end

endmodule
