module ppl_blk_table
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD
) (
    input logic clk,
    input logic rst_n,
    input logic [TABLE_SOURCES-1:0] op_valid,
    output logic [TABLE_SOURCES-1:0] op_ready,
    input table_op_t op[TABLE_SOURCES],
    output logic rsp_valid,
    output table_rsp_t rsp,
    output logic wr_valid,
    output sb_t wr_sb,
    output table_op_e wr_kind,
    output ppl_pkg::sb_state_e wr_state
);

  localparam int unsigned WORDS = Cfg.superblocks;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam sb_t LOG_FIRST = sb_t'(Cfg.log_sb_first);
  localparam sb_t LOG_LAST = sb_t'(Cfg.log_sb_first + Cfg.log_sb_count - 1);

  // source arbitration
  logic [TABLE_SOURCES-1:0] grant;
  logic [TABLE_SOURCE_W-1:0] grant_index;
  logic take;
  table_op_t chosen;

  ppl_rr_arb #(
      .N(TABLE_SOURCES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(op_valid),
      .accept(take),
      .grant(grant),
      .grant_index(grant_index)
  );

  assign take = op_valid != '0;
  assign op_ready = grant;

  always_comb begin
    chosen = '0;
    for (int s = 0; s < TABLE_SOURCES; s++) begin
      chosen |= grant[s] ? op[s] : '0;
    end
  end

  // Arbitration stage. The memory address comes from this register, because every address bit
  // drives each of the memory's macros and an arbiter in front of that load misses the clock.
  logic arb_valid_q;
  table_src_e arb_src_q;
  table_op_t arb_op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_valid_q <= 1'b0;
      arb_src_q <= TSRC_INIT;
      arb_op_q <= '0;
    end else begin
      arb_valid_q <= take;
      if (take) begin
        arb_src_q <= table_src_e'(grant_index);
        arb_op_q  <= chosen;
      end
    end
  end

  // read stage
  logic stage_valid_q;
  table_src_e stage_src_q;
  table_op_t stage_op_q;
  logic forward_q;

  // The memory reads first, so an op reads without the write of the op ahead of it, which is
  // forwarded instead. The match is decided a stage early to keep it off the wide entry mux.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_src_q <= TSRC_INIT;
      stage_op_q <= '0;
      forward_q <= 1'b0;
    end else begin
      stage_valid_q <= arb_valid_q;
      forward_q <= arb_valid_q && stage_valid_q && (stage_op_q.sb == arb_op_q.sb);
      if (arb_valid_q) begin
        stage_src_q <= arb_src_q;
        stage_op_q  <= arb_op_q;
      end
    end
  end

  // modify and write stage
  table_entry_t ram_rd_data;
  table_entry_t current;
  table_entry_t updated;
  logic write;
  logic retired;
  table_entry_t last_entry_q;

  ppl_ram_1r1w #(
      .WORDS (WORDS),
      .data_t(table_entry_t),
      .MASK_W(1)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(arb_valid_q),
      .rd_addr(arb_op_q.sb[ADDR_W-1:0]),
      .rd_data(ram_rd_data),
      .wr_en(write),
      .wr_addr(stage_op_q.sb[ADDR_W-1:0]),
      .wr_data(updated),
      .wr_mask(1'b1)
  );

  assign current = forward_q ? last_entry_q : ram_rd_data;
  assign retired = current.state == ppl_pkg::SBS_RETIRED;

  // superblock 0 and the log superblocks stay reserved through a mount
  logic stage_metadata;

  assign stage_metadata = (stage_op_q.sb == '0) || (stage_op_q.sb >= LOG_FIRST && stage_op_q.sb <= LOG_LAST);

  // updated is the entry after the op even where nothing is written, so it can be forwarded
  always_comb begin
    updated = current;
    write   = stage_valid_q;
    case (stage_op_q.kind)
      TOP_INIT: begin
        updated = '0;
        updated.state = stage_op_q.state;
      end
      TOP_READ: begin
        write = 1'b0;
      end
      TOP_STATE: begin
        updated.state = stage_op_q.state;
      end
      TOP_CLOSE: begin
        updated.state = ppl_pkg::SBS_CLOSED;
        updated.close_time = stage_op_q.seq[TIME_W-1:0];
      end
      TOP_RELEASE: begin
        // a retired superblock keeps its state, and its releaser drops it on the response
        write = stage_valid_q && !retired;
        if (!retired) begin
          updated.state = ppl_pkg::SBS_RELEASING;
          updated.release_seq = stage_op_q.seq;
          updated.base = stage_op_q.base;
        end
      end
      TOP_ERASED: begin
        updated.state = stage_op_q.state;
        updated.erase_count = current.erase_count + 1'b1;
        updated.bad_dies = current.bad_dies | stage_op_q.dies;
      end
      TOP_USE: begin
        updated.state = stage_op_q.state;
        updated.stream = stage_op_q.stream;
        updated.slc = stage_op_q.slc;
      end
      TOP_IMPORT: begin
        updated = '0;
        updated.state = stage_op_q.state;
        updated.stream = stage_op_q.stream;
        updated.slc = stage_op_q.slc;
        updated.erase_count = stage_op_q.erase_count;
        updated.bad_dies = stage_op_q.dies;
      end
      TOP_SET_ERASED: begin
        updated.state = stage_op_q.state;
        updated.erase_count = stage_op_q.erase_count;
      end
      TOP_MOUNT_CLOSE: begin
        updated.state = mount_state(current.state, stage_op_q.empty, stage_metadata);
        if (current.state == ppl_pkg::SBS_OPEN || (current.state == ppl_pkg::SBS_RESERVED && !stage_metadata)) begin
          updated.close_time = stage_op_q.seq[TIME_W-1:0];
        end
      end
      default: begin
        updated.bad_dies = current.bad_dies | stage_op_q.dies;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_entry_q <= '0;
    end else if (stage_valid_q) begin
      last_entry_q <= updated;
    end
  end

  assign wr_valid = write;
  assign wr_sb = stage_op_q.sb;
  assign wr_kind = stage_op_q.kind;
  assign wr_state = updated.state;

  // response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp <= '0;
    end else begin
      rsp_valid <= stage_valid_q;
      if (stage_valid_q) begin
        rsp.src <= stage_src_q;
        rsp.kind <= stage_op_q.kind;
        rsp.sb <= stage_op_q.sb;
        rsp.dies <= stage_op_q.dies;
        rsp.entry <= current;
      end
    end
  end

  a_op_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> 32'(chosen.sb) < WORDS);
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      op_ready
  ) && (take -> $onehot(
      op_ready
  )));
  a_erase_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      write && stage_op_q.kind == TOP_ERASED |-> current.erase_count != '1);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {op_valid, arb_valid_q, stage_valid_q, rsp_valid}
  ));

endmodule
