module ppl_blk_erase_props
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = PPL_CFG_FORMAL,
    localparam int unsigned SUPERBLOCKS = Cfg.superblocks,
    localparam int unsigned PEND_W = UNIT_W + 1,
    localparam int unsigned COUNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    // map deltas and pending programs and commits, as the block manager takes them
    input logic delta_valid,
    input delta_t delta,
    input logic pend_add_valid,
    input logic [SB_W-1:0] pend_add_sb,
    input logic [PEND_W-1:0] pend_add_count,
    input logic pend_sub_valid,
    input logic [SB_W-1:0] pend_sub_sb,
    input logic [PEND_W-1:0] pend_sub_count,
    input logic pend_dec_valid,
    input logic [SB_W-1:0] pend_dec_sb,

    // valid counts loaded at mount
    input logic import_valid,
    input logic [SB_W-1:0] import_sb,
    input logic [VCOUNT_W-1:0] import_count,

    // log writer
    input seq_t cur_seq,
    input seq_t durable_seq,
    input logic durable_valid,

    // host lookups that found a PPA, with its superblock, and the reads queued to the dies
    input logic lookup_valid,
    input logic [SB_W-1:0] lookup_sb,
    input logic [COUNT_W-1:0] rd_lookup_count,
    input logic [COUNT_W-1:0] rd_queued_count,

    input logic ers_req_valid,
    input logic ers_req_ready,
    input logic [FL_DATA_W-1:0] ers_req_data,

    // superblocks that hold valid units or pending work, for the environment
    output logic [SUPERBLOCKS-1:0] holds_valid,
    output logic [SUPERBLOCKS-1:0] holds_pending,
    output logic [SUPERBLOCKS-1:0][PEND_W+1:0] pending_count
);

  typedef logic [VCOUNT_W-1:0] vcount_t;
  typedef logic [PEND_W+1:0] pend_t;

  // the superblock of a mapped entry
  function automatic logic [SB_W-1:0] entry_sb(entry_t entry);
    return entry_ppa(entry).sb;
  endfunction

  // deltas are counted one cycle late, when the newest sequence already covers them
  logic moved_q;
  logic [SB_W-1:0] moved_old_sb_q;
  logic moved_old_q;
  logic [SB_W-1:0] moved_new_sb_q;
  logic moved_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved_q <= 1'b0;
      moved_old_q <= 1'b0;
      moved_new_q <= 1'b0;
    end else begin
      moved_q <= delta_valid;
      moved_old_q <= delta_valid && entry_is_ppa(delta.old_entry);
      moved_new_q <= delta_valid && entry_is_ppa(delta.new_entry);
    end
  end

  always_ff @(posedge clk) begin
    moved_old_sb_q <= entry_sb(delta.old_entry);
    moved_new_sb_q <= entry_sb(delta.new_entry);
  end

  // per superblock: valid units, pending units, sequence of the last delta out of it, and the
  // lookup count after the last host lookup that found a unit in it, with whether reads up to
  // that count are still owed to the dies
  vcount_t valid_q[SUPERBLOCKS];
  pend_t pending_q[SUPERBLOCKS];
  seq_t out_seq_q[SUPERBLOCKS];
  logic [SUPERBLOCKS-1:0] moved_out_q;
  logic [COUNT_W-1:0] lookup_mark_q[SUPERBLOCKS];
  logic [SUPERBLOCKS-1:0] reads_owed_q;
  logic [SUPERBLOCKS-1:0] sb_durable;
  logic [SUPERBLOCKS-1:0] sb_drained;

  for (genvar g = 0; g < SUPERBLOCKS; g++) begin : g_sb
    localparam logic [SB_W-1:0] SB = SB_W'(g);
    logic out_here;
    logic in_here;
    pend_t plus;
    pend_t minus;
    logic [COUNT_W-1:0] gap;

    assign out_here = moved_old_q && moved_old_sb_q == SB;
    assign in_here = moved_new_q && moved_new_sb_q == SB;
    assign plus = (pend_add_valid && pend_add_sb == SB) ? pend_t'(pend_add_count) : '0;
    assign minus = ((pend_sub_valid && pend_sub_sb == SB) ? pend_t'(pend_sub_count) : '0) +
        pend_t'(pend_dec_valid && pend_dec_sb == SB);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[g] <= '0;
        pending_q[g] <= '0;
        out_seq_q[g] <= '0;
        moved_out_q[g] <= 1'b0;
        lookup_mark_q[g] <= '0;
        reads_owed_q[g] <= 1'b0;
      end else begin
        if (import_valid && import_sb == SB) begin
          valid_q[g] <= import_count;
        end else begin
          valid_q[g] <= valid_q[g] + vcount_t'(in_here) - vcount_t'(out_here);
        end
        pending_q[g] <= pending_q[g] + plus - minus;
        if (out_here) begin
          out_seq_q[g] <= cur_seq;
          moved_out_q[g] <= 1'b1;
        end
        if (lookup_valid && lookup_sb == SB) begin
          lookup_mark_q[g] <= rd_lookup_count + 1'b1;
          reads_owed_q[g] <= 1'b1;
        end else if (!gap[COUNT_W-1]) begin
          reads_owed_q[g] <= 1'b0;
        end
      end
    end

    // the queued count has reached the mark once the gap is no longer negative
    assign gap = rd_queued_count - lookup_mark_q[g];
    assign sb_drained[g] = !reads_owed_q[g] || !gap[COUNT_W-1];
    assign sb_durable[g] = !moved_out_q[g] || (durable_valid && (durable_seq >= out_seq_q[g]));

    assign holds_valid[g] = valid_q[g] != '0;
    assign holds_pending[g] = pending_q[g] != '0;
    assign pending_count[g] = pending_q[g];
  end

  // the erase being issued and whether its superblock may go
  fl_req_hdr_t header;
  logic erase;
  logic [SB_W-1:0] erase_sb;
  logic unreferenced;
  logic durable;
  logic drained;

  assign header = fl_req_hdr_t'(ers_req_data);
  assign erase = ers_req_valid && ers_req_ready;
  assign erase_sb = header.block;
  assign unreferenced = (valid_q[erase_sb] == '0) && (pending_q[erase_sb] == '0);
  assign durable = sb_durable[erase_sb];
  assign drained = sb_drained[erase_sb];

  // no erase of a superblock that valid or pending units reference, whose last delta out is not
  // durable, or whose read drain has not finished
  a_erase_unreferenced :
  assert property (@(posedge clk) disable iff (!rst_n) !erase || unreferenced);
  a_erase_durable :
  assert property (@(posedge clk) disable iff (!rst_n) !erase || durable);
  a_erase_drained :
  assert property (@(posedge clk) disable iff (!rst_n) !erase || drained);

`ifndef FORMAL
  // the same rules as an implication, for simulation
  a_erase_safe_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase |-> unreferenced && durable && drained);
`endif

endmodule
