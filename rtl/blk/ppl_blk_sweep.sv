module ppl_blk_sweep
  import ppl_blk_pkg::*;
#(
    parameter type sweep_entry_t = ppl_pkg::sweep_entry_t,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t
) (
    input logic clk,
    input logic rst_n,
    input logic mounted,
    input logic sweep_req_valid,
    output logic sweep_req_ready,
    input sb_t sweep_req_sb,
    output logic sweep_rsp_valid,
    output sweep_entry_t sweep_rsp,
    input logic victim_valid,
    input sb_t victim_sb,
    input logic victim_done,
    input logic victim_retire,
    output logic read_op_valid,
    input logic read_op_ready,
    output table_op_t read_op,
    output logic retire_op_valid,
    input logic retire_op_ready,
    output table_op_t retire_op,
    input logic table_rsp_valid,
    // the response is shared by every requester, and the sweep reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input table_rsp_t table_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input vcount_t read_count,
    output logic hold_valid,
    output sb_t hold_sb,
    output logic evt_valid,
    input logic evt_ready,
    output blk_evt_t evt
);

  // victim of the current pass
  logic hold_q;
  logic retire_q;
  sb_t  victim_q;
  logic victim_take;
  logic retire_take;

  assign victim_take = victim_valid || (victim_done && victim_retire);
  assign retire_take = retire_op_valid && retire_op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q   <= 1'b0;
      retire_q <= 1'b0;
      victim_q <= '0;
    end else begin
      if (victim_take) begin
        victim_q <= victim_sb;
      end
      if (victim_take) begin
        hold_q <= 1'b1;
      end else if (victim_done || retire_take) begin
        hold_q <= 1'b0;
      end
      retire_q <= (victim_done && victim_retire) || (retire_q && !retire_take);
    end
  end

  assign hold_valid = hold_q;
  assign hold_sb = victim_q;

  always_comb begin
    retire_op = '0;
    retire_op.kind = TOP_STATE;
    retire_op.sb = victim_q;
    retire_op.state = ppl_pkg::SBS_RETIRED;
  end

  assign retire_op_valid = retire_q;

  // the retire is logged once the table holds it, so that a mount after a cut finds it retired
  logic evt_q;
  sb_t  evt_sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= 1'b0;
      evt_sb_q <= '0;
    end else begin
      evt_q <= retire_take || (evt_q && !evt_ready);
      if (retire_take) begin
        evt_sb_q <= victim_q;
      end
    end
  end

  always_comb begin
    evt = '0;
    evt.rtype = ppl_pkg::REC_SB_RETIRED;
    evt.sb = evt_sb_q;
  end

  assign evt_valid = evt_q;

  // sweep reads stop while a retire is pending, so that the next verify read finds the superblock retired
  assign read_op_valid = sweep_req_valid && mounted && !retire_q;
  assign sweep_req_ready = read_op_ready;

  always_comb begin
    read_op = '0;
    read_op.kind = TOP_READ;
    read_op.sb = sweep_req_sb;
  end

  // responses
  assign sweep_rsp_valid = table_rsp_valid && table_rsp.src == TSRC_SWEEP;

  always_comb begin
    sweep_rsp = '0;
    sweep_rsp.sb = table_rsp.sb;
    sweep_rsp.state = table_rsp.entry.state;
    sweep_rsp.slc = table_rsp.entry.slc;
    sweep_rsp.bad_dies = table_rsp.entry.bad_dies;
    sweep_rsp.valid_count = read_count;
    sweep_rsp.close_seq = table_rsp.entry.close_time;
  end

  logic sweep_waiting;
  logic retire_rsp;

  assign sweep_waiting = sweep_req_valid && !sweep_req_ready;
  assign retire_rsp = table_rsp_valid && table_rsp.src == TSRC_RETIRE;

  a_sweep_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_waiting |=> sweep_req_valid && $stable(
      sweep_req_sb
  ));
  a_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_req_ready |-> sweep_req_valid);
  a_victim_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) victim_valid |=> !victim_valid);
  a_victim_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n) victim_valid |-> !retire_q && !victim_done);
  a_retire_logged_once :
  assert property (@(posedge clk) disable iff (!rst_n) retire_take |-> !evt_q);
  a_retire_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) victim_retire |-> victim_done);
  a_done_names_victim :
  assert property (@(posedge clk) disable iff (!rst_n) victim_done && hold_q |-> victim_sb == victim_q);
  a_retire_closed :
  assert property (@(posedge clk) disable iff (!rst_n) retire_rsp |-> table_rsp.entry.state == ppl_pkg::SBS_CLOSED);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sweep_req_valid, victim_valid, victim_done, victim_retire}
  ));

endmodule
