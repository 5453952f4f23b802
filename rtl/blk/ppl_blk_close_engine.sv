module ppl_blk_close_engine
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned BANKS = 2 * (Cfg.host_streams + 2)
) (
    input logic clk,
    input logic rst_n,
    input ppl_pkg::seq_t cur_seq,

    // banks
    input logic [BANKS-1:0] open_start,
    input logic [BANKS-1:0] bank_draining,
    input logic [BANKS-1:0] bank_closing,
    input logic [BANKS-1:0] drained,
    input sb_t bank_sb[BANKS],
    input vcount_t bank_count[BANKS],
    input vcount_t bank_base[BANKS],
    input vcount_t bank_added[BANKS],
    output logic [BANKS-1:0] close_start,
    output logic [BANKS-1:0] close_done,

    // table, counts and release
    output logic close_op_valid,
    input logic close_op_ready,
    output table_op_t close_op,
    output logic set_valid,
    output sb_t set_sb,
    output vcount_t set_added,
    output logic release_valid,
    input logic release_ready,
    output release_t release_rec
);

  localparam int unsigned BANK_W = $clog2(BANKS);

  typedef logic [BANK_W-1:0] bank_t;

  // a full superblock is logged closed at once and merges its counts when drained
  typedef enum logic [1:0] {
    CLOSE_IDLE,
    CLOSE_LOG,
    CLOSE_WRITE,
    CLOSE_RELEASE
  } close_phase_e;

  close_phase_e close_phase_q;
  bank_t close_bank_q;
  ppl_pkg::seq_t close_seq_q;
  logic [BANKS-1:0] logged_q;
  logic [BANKS-1:0] need_log;
  logic [BANKS-1:0] need_merge;
  bank_t log_first;
  bank_t merge_first;
  logic merge_take;
  sb_t close_sb;
  vcount_t close_count;
  vcount_t close_base;
  vcount_t close_added;
  logic close_closing;

  for (genvar b = 0; b < BANKS; b++) begin : g_need
    assign need_log[b]   = bank_draining[b] && !logged_q[b];
    assign need_merge[b] = drained[b] && logged_q[b];
  end

  always_comb begin
    close_sb = '0;
    close_count = '0;
    close_base = '0;
    close_added = '0;
    close_closing = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (close_bank_q == bank_t'(b)) begin
        close_sb = bank_sb[b];
        close_count = bank_count[b];
        close_base = bank_base[b];
        close_added = bank_added[b];
        close_closing = bank_closing[b];
      end
    end
  end

  always_comb begin
    log_first   = '0;
    merge_first = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (need_log[b]) begin
        log_first = bank_t'(b);
      end
      if (need_merge[b]) begin
        merge_first = bank_t'(b);
      end
    end
  end

  assign merge_take = close_phase_q == CLOSE_IDLE && need_log == '0 && need_merge != '0;

  // phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_phase_q <= CLOSE_IDLE;
      close_bank_q  <= '0;
      close_seq_q   <= '0;
    end else begin
      case (close_phase_q)
        CLOSE_IDLE: begin
          if (need_log != '0) begin
            close_phase_q <= CLOSE_LOG;
            close_bank_q  <= log_first;
            close_seq_q   <= cur_seq;
          end else if (merge_take) begin
            close_phase_q <= CLOSE_WRITE;
            close_bank_q  <= merge_first;
          end
        end
        CLOSE_LOG: begin
          if (close_op_ready) begin
            close_phase_q <= CLOSE_IDLE;
          end
        end
        CLOSE_WRITE: begin
          close_phase_q <= (close_count == '0) ? CLOSE_RELEASE : CLOSE_IDLE;
          close_seq_q   <= cur_seq;
        end
        CLOSE_RELEASE: begin
          if (release_ready) begin
            close_phase_q <= CLOSE_IDLE;
          end
        end
        default: begin
          close_phase_q <= CLOSE_IDLE;
        end
      endcase
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_logged
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        logged_q[b] <= 1'b0;
      end else if (open_start[b]) begin
        logged_q[b] <= 1'b0;
      end else if (close_phase_q == CLOSE_LOG && close_op_ready && close_bank_q == bank_t'(b)) begin
        logged_q[b] <= 1'b1;
      end
    end
  end

  // closed record
  always_comb begin
    close_op = '0;
    close_op.kind = TOP_CLOSE;
    close_op.sb = close_sb;
    close_op.seq = close_seq_q;
  end

  assign close_op_valid = close_phase_q == CLOSE_LOG;

  // The added count is written once the bank has stopped taking updates, so a decrement that
  // follows reads it from the count memories with the write forwarded.
  assign set_valid = close_phase_q == CLOSE_WRITE;
  assign set_sb = close_sb;
  assign set_added = close_added;

  // a superblock that is empty when its last commit resolves is released at the newest sequence
  assign release_valid = close_phase_q == CLOSE_RELEASE;
  assign release_rec.sb = close_sb;
  assign release_rec.seq = close_seq_q;
  assign release_rec.base = close_base;

  always_comb begin
    close_start = '0;
    close_done = '0;
    close_start[merge_first] = merge_take;
    close_done[close_bank_q] = (close_phase_q == CLOSE_WRITE && close_count != '0) ||
        (close_phase_q == CLOSE_RELEASE && release_ready);
  end

  a_close_op_held :
  assert property (@(posedge clk) disable iff (!rst_n) close_op_valid && !close_op_ready |=> close_op_valid && $stable(
      close_op
  ));
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid && !release_ready |=> release_valid && $stable(
      release_rec
  ));
  a_set_after_member :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> close_closing);

endmodule
