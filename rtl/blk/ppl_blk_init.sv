module ppl_blk_init
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD
) (
    input logic clk,
    input logic rst_n,
    input logic init_start,
    output logic init_done,
    input logic dump_log,
    input logic close_start,
    output logic close_done,
    output logic walk_op_valid,
    input logic walk_op_ready,
    output table_op_t walk_op,
    output logic walk_step,
    output logic walk_push,
    output sb_t walk_sb,
    input logic pool_empty,
    output logic pool_drain,
    output logic import_enable,
    output logic close_enable,
    input logic close_walked,
    output logic dump_request,
    input logic dump_erased,
    output logic dump_enable,
    input logic dump_open,
    output logic mounted
);

  localparam int unsigned WORDS = Cfg.superblocks;
  localparam sb_t LOG_FIRST = sb_t'(Cfg.log_sb_first);
  localparam sb_t LOG_LAST = sb_t'(Cfg.log_sb_first + Cfg.log_sb_count - 1);

  typedef enum logic [3:0] {
    INIT_OFF,
    INIT_WALK,
    INIT_DONE,
    INIT_DRAIN,
    INIT_CLOSE,
    INIT_CLOSED,
    INIT_ERASE,
    INIT_LOG,
    INIT_READY
  } init_e;

  // Format and mount both walk the table first. The dump superblock is picked only on dump_log,
  // because at mount no superblock is known to be free before the close walk.
  init_e init_q;
  sb_t   walk_sb_q;
  logic  walk_reserved;

  assign walk_reserved = (walk_sb_q == '0) || (walk_sb_q >= LOG_FIRST && walk_sb_q <= LOG_LAST);
  assign walk_step = init_q == INIT_WALK && walk_op_ready;
  assign walk_push = walk_step && !walk_reserved;
  assign walk_sb = walk_sb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= INIT_OFF;
      walk_sb_q <= '0;
    end else begin
      case (init_q)
        INIT_OFF: begin
          if (init_start) begin
            init_q <= INIT_WALK;
            walk_sb_q <= '0;
          end
        end
        INIT_WALK: begin
          if (walk_step) begin
            walk_sb_q <= walk_sb_q + 1'b1;
            if (walk_sb_q == sb_t'(WORDS - 1)) begin
              init_q <= INIT_DONE;
            end
          end
        end
        INIT_DONE: begin
          // Superblock 0 and the log superblocks are erased by the format sequence of recovery,
          // which takes their bad dies from its own statuses, so only the dump superblock is erased here.
          if (close_start) begin
            init_q <= INIT_DRAIN;
          end else if (dump_log) begin
            init_q <= INIT_ERASE;
          end
        end
        INIT_DRAIN: begin
          if (pool_empty) begin
            init_q <= INIT_CLOSE;
          end
        end
        INIT_CLOSE: begin
          if (close_walked) begin
            init_q <= INIT_CLOSED;
          end
        end
        INIT_CLOSED: begin
          if (!close_start) begin
            init_q <= INIT_DONE;
          end
        end
        INIT_ERASE: begin
          if (dump_erased) begin
            init_q <= INIT_LOG;
          end
        end
        INIT_LOG: begin
          if (dump_open) begin
            init_q <= INIT_READY;
          end
        end
        default: begin
          init_q <= INIT_READY;
        end
      endcase
    end
  end

  always_comb begin
    walk_op = '0;
    walk_op.kind = TOP_INIT;
    walk_op.sb = walk_sb_q;
    walk_op.state = walk_reserved ? ppl_pkg::SBS_RESERVED : ppl_pkg::SBS_FREE;
  end

  assign walk_op_valid = init_q == INIT_WALK;
  assign mounted = init_q == INIT_READY;
  assign init_done = init_q != INIT_OFF && init_q != INIT_WALK;
  assign close_done = init_q == INIT_CLOSED;
  assign pool_drain = init_q == INIT_DRAIN;
  assign import_enable = init_q == INIT_DONE;
  assign close_enable = init_q == INIT_CLOSE;
  assign dump_request = init_q == INIT_ERASE;
  assign dump_enable = init_q == INIT_LOG;

  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n) close_start && !close_done |=> close_start);
  a_close_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) close_start |-> init_done && !mounted);
  a_walk_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) walk_op_valid |-> 32'(walk_sb_q) < WORDS);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {init_start, dump_log, close_start}
  ));

endmodule
