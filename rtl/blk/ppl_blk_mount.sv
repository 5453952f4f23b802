module ppl_blk_mount
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t,
    parameter type summary_t = ppl_pkg::summary_entry_t
) (
    input logic clk,
    input logic rst_n,
    input logic import_enable,
    input logic close_enable,
    input ppl_pkg::seq_t cur_seq,
    input logic sum_wr_valid,
    output logic sum_wr_ready,
    input sb_t sum_wr_sb,
    // the reserved fields of a summary entry are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input summary_t sum_wr_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic sum_wr_count_only,
    input logic bevt_apply_valid,
    output logic bevt_apply_ready,
    input blk_evt_t bevt_apply,
    output logic import_op_valid,
    input logic import_op_ready,
    output table_op_t import_op,
    output logic apply_op_valid,
    input logic apply_op_ready,
    output table_op_t apply_op,
    output logic close_op_valid,
    input logic close_op_ready,
    output table_op_t close_op,
    input logic close_written,
    output logic close_walked,
    output logic set_valid,
    output sb_t set_sb,
    output vcount_t set_added,
    output logic query_valid,
    output sb_t query_sb,
    input logic query_rsp_valid,
    input vcount_t query_count
);

  localparam int unsigned WORDS = Cfg.superblocks;
  localparam int unsigned COUNT_W = ppl_pkg::SB_W + 1;
  localparam int unsigned LINE_DEPTH = 4;
  localparam int unsigned LINE_COUNT_W = $clog2(LINE_DEPTH + 1);
  localparam sb_t LAST = sb_t'(WORDS - 1);

  typedef struct packed {
    sb_t  sb;
    logic empty;
  } walk_entry_t;

  // summary import
  logic import_take;

  assign import_op_valid = import_enable && sum_wr_valid && !sum_wr_count_only;
  assign sum_wr_ready = import_enable && (sum_wr_count_only || import_op_ready);
  assign import_take = sum_wr_valid && sum_wr_ready;

  always_comb begin
    import_op = '0;
    import_op.kind = TOP_IMPORT;
    import_op.sb = sum_wr_sb;
    import_op.state = ppl_pkg::sb_state_e'(sum_wr_entry.state);
    import_op.stream = sum_wr_entry.stream;
    import_op.slc = sum_wr_entry.slc;
    import_op.dies = sum_wr_entry.bad_dies;
    import_op.erase_count = sum_wr_entry.erase_count;
  end

  // Removals are cleared by the table walk and none come before the mount ends, so the
  // imported count is written as the added count alone.
  assign set_valid = import_take;
  assign set_sb = sum_wr_sb;
  assign set_added = sum_wr_entry.valid_count;

  // block events, applied without logging
  logic apply_known;

  always_comb begin
    apply_known = 1'b1;
    apply_op = '0;
    apply_op.sb = bevt_apply.sb;
    case (ppl_pkg::record_type_e'(bevt_apply.rtype))
      ppl_pkg::REC_SB_OPEN: begin
        apply_op.kind = TOP_USE;
        apply_op.state = ppl_pkg::SBS_OPEN;
        apply_op.stream = bevt_apply.stream;
        apply_op.slc = bevt_apply.slc;
      end
      ppl_pkg::REC_SB_ERASED: begin
        apply_op.kind = TOP_SET_ERASED;
        apply_op.state = ppl_pkg::SBS_ERASED;
        apply_op.erase_count = bevt_apply.count;
      end
      ppl_pkg::REC_DIE_BAD: begin
        apply_op.kind = TOP_MARK_BAD;
        apply_op.dies = die_bit(bevt_apply.die);
      end
      ppl_pkg::REC_SB_RETIRED: begin
        apply_op.kind  = TOP_STATE;
        apply_op.state = ppl_pkg::SBS_RETIRED;
      end
      // the record carries no stream or mode, so the dump superblock's own are set
      ppl_pkg::REC_DUMP_RESERVED: begin
        apply_op.kind = TOP_USE;
        apply_op.state = ppl_pkg::SBS_RESERVED;
        apply_op.stream = ppl_pkg::STREAM_DUMP;
        apply_op.slc = 1'b1;
      end
      default: begin
        apply_known = 1'b0;
      end
    endcase
  end

  assign apply_op_valid   = import_enable && bevt_apply_valid && apply_known;
  assign bevt_apply_ready = import_enable && (!apply_known || apply_op_ready);

  // close walk: count query, then a table op that carries whether the count is zero
  sb_t query_sb_q;
  logic queried_all_q;
  sb_t answer_sb_q;
  logic [LINE_COUNT_W-1:0] in_line_q;
  logic [COUNT_W-1:0] written_q;
  logic line_in_ready;
  logic line_out_valid;
  walk_entry_t line_in;
  walk_entry_t line_out;
  logic [LINE_COUNT_W-1:0] line_count;
  logic line_pop;

  // a query is sent only when its answer has a place in the line
  assign query_valid = close_enable && !queried_all_q && in_line_q < LINE_COUNT_W'(LINE_DEPTH);
  assign query_sb = query_sb_q;
  assign line_in.sb = answer_sb_q;
  assign line_in.empty = query_count == '0;
  assign line_pop = close_op_valid && close_op_ready;

  ppl_fifo #(
      .DEPTH  (LINE_DEPTH),
      .data_t (walk_entry_t),
      .USE_RAM(1'b0)
  ) u_line (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(query_rsp_valid),
      .in_ready(line_in_ready),
      .in_data(line_in),
      .out_valid(line_out_valid),
      .out_ready(close_op_ready),
      .out_data(line_out),
      .count(line_count)
  );

  assign close_op_valid = line_out_valid;

  always_comb begin
    close_op = '0;
    close_op.kind = TOP_MOUNT_CLOSE;
    close_op.sb = line_out.sb;
    close_op.empty = line_out.empty;
    close_op.seq = cur_seq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_sb_q <= '0;
      queried_all_q <= 1'b0;
      answer_sb_q <= '0;
      in_line_q <= '0;
      written_q <= '0;
    end else if (!close_enable) begin
      query_sb_q <= '0;
      queried_all_q <= 1'b0;
      answer_sb_q <= '0;
      in_line_q <= '0;
      written_q <= '0;
    end else begin
      in_line_q <= in_line_q + LINE_COUNT_W'(query_valid) - LINE_COUNT_W'(line_pop);
      if (query_valid) begin
        query_sb_q <= query_sb_q + 1'b1;
        queried_all_q <= query_sb_q == LAST;
      end
      if (query_rsp_valid) begin
        answer_sb_q <= answer_sb_q + 1'b1;
      end
      if (close_written) begin
        written_q <= written_q + 1'b1;
      end
    end
  end

  assign close_walked = written_q == COUNT_W'(WORDS);

  ppl_handshake_check #(
      .payload_t(summary_t)
  ) u_sum_wr_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(sum_wr_valid),
      .ready(sum_wr_ready),
      .payload(sum_wr_entry)
  );

  ppl_handshake_check #(
      .payload_t(blk_evt_t)
  ) u_apply_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bevt_apply_valid),
      .ready(bevt_apply_ready),
      .payload(bevt_apply)
  );

  a_line_taken :
  assert property (@(posedge clk) disable iff (!rst_n) query_rsp_valid |-> line_in_ready && close_enable);
  a_line_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(line_count) <= 32'(in_line_q));
  a_sum_wr_sb_held :
  assert property (@(posedge clk) disable iff (!rst_n) sum_wr_valid && !sum_wr_ready |=> $stable(
      sum_wr_sb
  ));
  a_sum_wr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) sum_wr_valid |-> 32'(sum_wr_sb) < WORDS);
  a_apply_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) bevt_apply_valid |-> 32'(bevt_apply.sb) < WORDS);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sum_wr_valid, bevt_apply_valid, close_enable}
  ));

endmodule
