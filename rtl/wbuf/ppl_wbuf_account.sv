module ppl_wbuf_account
  import ppl_pkg::*;
  import ppl_wbuf_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    localparam int unsigned ADDR_W = $clog2(Cfg.slots),
    localparam int unsigned GC_ADDR_W = $clog2(Cfg.gc_slots)
) (
    input logic clk,
    input logic rst_n,

    // only commits and remaps are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic map_rsp_valid,
    input map_rsp_t map_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic sb_wr_valid,
    input slot_t sb_wr_slot,
    input logic [SB_W-1:0] sb_wr_sb,
    input logic gc_sb_wr_valid,
    input logic [GC_SLOT_W-1:0] gc_sb_wr_slot,
    input logic [SB_W-1:0] gc_sb_wr_sb,

    input logic installed,
    input logic dropped,
    input logic commit_sent,

    output logic pend_dec_valid,
    output logic [SB_W-1:0] pend_dec_sb,
    output logic error_valid,
    output slot_t error_slot,
    output logic [SLOT_W:0] live_slots,
    output logic [SLOT_W:0] pending_commits
);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [GC_ADDR_W-1:0] gc_addr_t;

  // slot numbers stay below the configured counts
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_t slot_addr(slot_t slot);
    return addr_t'(slot);
  endfunction

  function automatic gc_addr_t gc_addr(logic [GC_SLOT_W-1:0] gc_slot);
    return gc_addr_t'(gc_slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic commit_retired;
  logic commit_done;
  logic remap_done;

  assign commit_retired = map_rsp_valid && (map_rsp.op == MOP_COMMIT);
  assign commit_done = commit_retired && !map_rsp.error;
  assign remap_done = map_rsp_valid && (map_rsp.op == MOP_REMAP) && !map_rsp.error;

  // program superblock per unit
  logic [SB_W-1:0] slot_sb_rd;
  logic [SB_W-1:0] gc_sb_rd;

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(logic [SB_W-1:0])
  ) u_slot_sb (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(commit_done),
      .rd_addr(slot_addr(map_rsp.slot)),
      .rd_data(slot_sb_rd),
      .wr_en(sb_wr_valid),
      .wr_addr(slot_addr(sb_wr_slot)),
      .wr_data(sb_wr_sb)
  );

  ppl_wbuf_ram #(
      .WORDS (Cfg.gc_slots),
      .data_t(logic [SB_W-1:0])
  ) u_gc_sb (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(remap_done),
      .rd_addr(gc_addr(map_rsp.gc_slot)),
      .rd_data(gc_sb_rd),
      .wr_en(gc_sb_wr_valid),
      .wr_addr(gc_addr(gc_sb_wr_slot)),
      .wr_data(gc_sb_wr_sb)
  );

  // pending decrements
  logic commit_q;
  logic remap_q;
  logic pend_dec_valid_q;
  logic [SB_W-1:0] pend_dec_sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      remap_q <= 1'b0;
      pend_dec_valid_q <= 1'b0;
      pend_dec_sb_q <= '0;
    end else begin
      commit_q <= commit_done;
      remap_q <= remap_done;
      pend_dec_valid_q <= commit_q || remap_q;
      if (commit_q || remap_q) begin
        pend_dec_sb_q <= commit_q ? slot_sb_rd : gc_sb_rd;
      end
    end
  end

  // Failed commits. Only a commit of a host stream can fail, and its slot goes to the dump queue,
  // whose commits keep their outcome whatever DRAM answers, so a slot is committed at most twice.
  logic  commit_failed;
  logic  error_valid_q;
  slot_t error_slot_q;

  assign commit_failed = commit_retired && map_rsp.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
      error_slot_q  <= '0;
    end else begin
      error_valid_q <= commit_failed;
      if (commit_failed) begin
        error_slot_q <= map_rsp.slot;
      end
    end
  end

  assign pend_dec_valid = pend_dec_valid_q;
  assign pend_dec_sb = pend_dec_sb_q;
  assign error_valid = error_valid_q;
  assign error_slot = error_slot_q;

  // live slots and pending commits
  logic [SLOT_W:0] live_q;
  logic [SLOT_W:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      pending_q <= '0;
    end else begin
      live_q <= live_q + (SLOT_W + 1)'(installed) - (SLOT_W + 1)'(dropped)
          - (SLOT_W + 1)'(commit_done);
      pending_q <= pending_q + (SLOT_W + 1)'(commit_sent) - (SLOT_W + 1)'(commit_retired);
    end
  end

  assign live_slots = live_q;
  assign pending_commits = pending_q;

  a_dump_commit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_retired && (map_rsp.src == MSRC_DUMP) |-> !map_rsp.error);
  a_one_decrement :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_q && remap_q));
  a_live_bound :
  assert property (@(posedge clk) disable iff (!rst_n) live_q <= (SLOT_W + 1)'(Cfg.slots));
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q <= live_q);
  a_commit_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_retired |-> 32'(map_rsp.slot) < Cfg.slots);
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {map_rsp_valid, sb_wr_valid, gc_sb_wr_valid, installed, dropped, commit_sent}
  ));

endmodule
