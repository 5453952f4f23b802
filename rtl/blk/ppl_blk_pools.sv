module ppl_blk_pools
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned ERASED_COUNT_W = $clog2(erased_depth(Cfg) + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic mounted,
    input logic walk_push,
    input sb_t walk_sb,
    input logic close_push,
    input sb_t close_sb,
    input logic release_valid,
    input sb_t release_sb,
    input logic drain,
    output logic drain_pop,
    output logic pool_empty,
    output logic free_valid,
    input logic free_ready,
    output sb_t free_sb,
    input logic erased_in_valid,
    output logic erased_in_ready,
    input sb_t erased_in_sb,
    output logic erased_valid,
    input logic erased_ready,
    output sb_t erased_sb,
    output logic [ERASED_COUNT_W-1:0] erased_count,
    input logic opened,
    input logic retired,
    input logic [ppl_pkg::SB_W:0] host_reserve,
    output logic hold_blk,
    output logic [ppl_pkg::SB_W:0] free_count,
    output logic pushed,
    output sb_t pushed_sb
);

  localparam int unsigned WORDS = Cfg.superblocks;
  localparam int unsigned FREE_W = ppl_pkg::SB_W + 1;
  localparam bit POOL_IN_RAM = WORDS > 64;
  localparam int unsigned POOL_COUNT_W = $clog2(WORDS + 1);
  localparam int unsigned ERASED_DEPTH = erased_depth(Cfg);

  // Free pool, filled by the table walk, the mount close walk and releases. A push is registered
  // first, because the close walk and the release decide it from the table's write stage.
  logic push_q;
  sb_t push_sb_q;
  logic free_in_ready;
  logic free_pool_ready;
  logic [POOL_COUNT_W-1:0] free_pool_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
      push_sb_q <= '0;
    end else begin
      push_q <= walk_push || close_push || release_valid;
      if (walk_push) begin
        push_sb_q <= walk_sb;
      end else if (close_push) begin
        push_sb_q <= close_sb;
      end else if (release_valid) begin
        push_sb_q <= release_sb;
      end
    end
  end

  // At mount the pool filled by the table walk is emptied, and the close walk fills it again.
  logic free_out_valid;

  assign drain_pop = drain && free_out_valid;
  assign free_pool_ready = free_ready || drain_pop;
  assign free_valid = free_out_valid && !drain;
  assign pool_empty = (free_pool_count == '0) && !push_q;
  assign pushed = push_q;
  assign pushed_sb = push_sb_q;

  ppl_fifo #(
      .DEPTH  (WORDS),
      .data_t (sb_t),
      .USE_RAM(POOL_IN_RAM)
  ) u_free_pool (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_q),
      .in_ready(free_in_ready),
      .in_data(push_sb_q),
      .out_valid(free_out_valid),
      .out_ready(free_pool_ready),
      .out_data(free_sb),
      .count(free_pool_count)
  );

  ppl_fifo #(
      .DEPTH  (ERASED_DEPTH),
      .data_t (sb_t),
      .USE_RAM(1'b0)
  ) u_erased_pool (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(erased_in_valid),
      .in_ready(erased_in_ready),
      .in_data(erased_in_sb),
      .out_valid(erased_valid),
      .out_ready(erased_ready),
      .out_data(erased_sb),
      .count(erased_count)
  );

  // Free data superblocks: in the free pool, being erased or erased. The count takes its events a
  // cycle late, so no table or arbiter path reaches its adder.
  logic [FREE_W-1:0] free_total_q;
  logic opened_q;
  logic retired_q;
  logic drained_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_total_q <= '0;
      opened_q <= 1'b0;
      retired_q <= 1'b0;
      drained_q <= 1'b0;
      hold_blk <= 1'b1;
    end else begin
      opened_q <= opened;
      retired_q <= retired;
      drained_q <= drain_pop;
      free_total_q <= free_total_q + FREE_W'(push_q) - FREE_W'(opened_q) - FREE_W'(retired_q) - FREE_W'(drained_q);
      hold_blk <= free_total_q <= host_reserve;
    end
  end

  assign free_count = free_total_q;

  a_free_pool_taken :
  assert property (@(posedge clk) disable iff (!rst_n) push_q |-> free_in_ready);
  a_one_free_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {walk_push, close_push, release_valid}
  ));
  a_free_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      mounted |-> 32'(free_total_q) >= 32'(free_pool_count) + 32'(erased_count));
  a_drain_only_unmounted :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> !mounted);

endmodule
