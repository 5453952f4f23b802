module ppl_blk_check
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type place_rsp_t = ppl_pkg::place_rsp_t,
    localparam int unsigned BANKS = 2 * (Cfg.host_streams + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic old_valid,
    input sb_t old_sb,
    input logic new_valid,
    input sb_t new_sb,
    input logic pend_add_valid,
    input sb_t pend_add_sb,
    input pend_count_t pend_add_count,
    input logic pend_sub_valid,
    input sb_t pend_sub_sb,
    input pend_count_t pend_sub_count,
    input logic pend_dec_valid,
    input sb_t pend_dec_sb,
    input logic import_set_valid,
    input sb_t import_set_sb,
    input vcount_t import_set_added,
    input ppl_pkg::seq_t cur_seq,
    input ppl_pkg::seq_t durable_seq,
    input logic durable_valid,
    input logic free_in_valid,
    input sb_t free_in,
    input logic opened,
    input sb_t opened_sb,
    input logic retired,
    input sb_t retired_sb,
    input logic drain_pop,
    input sb_t free_out,
    input logic table_wr_valid,
    input sb_t table_wr_sb,
    input ppl_pkg::sb_state_e table_wr_state,
    input logic ers_req_valid,
    input logic ers_req_ready,
    input logic [FOP_DATA_W-1:0] ers_req_data,
    input logic place_rsp_valid,
    // only the superblock of a placement is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input place_rsp_t place_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [BANKS-1:0] bank_held,
    input logic [BANKS-1:0] bank_member,
    input sb_t bank_sb[BANKS],
    input logic hold_valid,
    input sb_t hold_sb,
    input logic relocating
);

  localparam int unsigned WORDS = Cfg.superblocks;

  // Reference counts for the superblock checks. The module is instantiated for simulation only,
  // because it would cost a register file in synthesis.
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::fl_req_hdr_t erase_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic erase_issue;

  assign erase_header = ppl_pkg::fl_req_hdr_t'(ers_req_data);
  assign erase_issue  = ers_req_valid && ers_req_ready;

  for (genvar g = 0; g < WORDS; g++) begin : g_check
    localparam sb_t SB = sb_t'(g);
    localparam int unsigned MAX_UNITS = Cfg.tlc_pages * die_count(Cfg) * ppl_pkg::UNITS_PER_PAGE;

    int unsigned valid_q;
    int unsigned pend_q;
    ppl_pkg::seq_t last_old_q;
    logic used_q;
    logic pooled_q;
    ppl_pkg::sb_state_e state_q;
    logic held;
    logic pending_in_bank;
    int unsigned pend_plus;
    int unsigned pend_minus;

    always_comb begin
      held = 1'b0;
      pending_in_bank = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        held |= bank_held[b] && bank_sb[b] == SB;
        pending_in_bank |= bank_member[b] && bank_sb[b] == SB;
      end
    end

    assign pend_plus = (pend_add_valid && pend_add_sb == SB) ? 32'(pend_add_count) : 0;
    assign pend_minus = ((pend_sub_valid && pend_sub_sb == SB) ? 32'(pend_sub_count) : 0) +
        ((pend_dec_valid && pend_dec_sb == SB) ? 1 : 0);

    // the newest sequence one cycle after a delta is at least the delta's own
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 0;
        pend_q <= 0;
        last_old_q <= '0;
        used_q <= 1'b0;
        pooled_q <= 1'b0;
        state_q <= ppl_pkg::SBS_FREE;
      end else begin
        if (import_set_valid && import_set_sb == SB) begin
          valid_q <= 32'(import_set_added);
        end else begin
          valid_q <= valid_q + ((new_valid && new_sb == SB) ? 1 : 0) - ((old_valid && old_sb == SB) ? 1 : 0);
        end
        pend_q <= pend_q + pend_plus - pend_minus;
        if (old_valid && old_sb == SB) begin
          last_old_q <= cur_seq;
          used_q <= 1'b1;
        end
        if (free_in_valid && free_in == SB) begin
          pooled_q <= 1'b1;
        end else if ((opened && opened_sb == SB) || (retired && retired_sb == SB) || (drain_pop && free_out == SB)) begin
          pooled_q <= 1'b0;
        end
        if (table_wr_valid && table_wr_sb == SB) begin
          state_q <= table_wr_state;
        end
      end
    end

    a_count_not_below_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      old_valid && old_sb == SB && !(new_valid && new_sb == SB) |-> valid_q > 0);
    a_count_within_capacity :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q <= MAX_UNITS);
    a_pend_not_below_zero :
    assert property (@(posedge clk) disable iff (!rst_n) pend_q + pend_plus >= pend_minus);
    a_erase_released :
    assert property (@(posedge clk) disable iff (!rst_n)
      erase_issue && erase_header.block == SB |->
        valid_q == 0 && pend_q == 0 && !pending_in_bank && !(hold_valid && hold_sb == SB && relocating) &&
        (state_q == ppl_pkg::SBS_ERASING || state_q == ppl_pkg::SBS_RESERVED) &&
        (!used_q || (durable_valid && durable_seq >= last_old_q)));
    a_place_open :
    assert property (@(posedge clk) disable iff (!rst_n)
      place_rsp_valid && place_rsp.sb == SB |->
        state_q == ppl_pkg::SBS_OPEN || state_q == ppl_pkg::SBS_RESERVED);
    a_free_never_open :
    assert property (@(posedge clk) disable iff (!rst_n) !(pooled_q && held));
  end

endmodule
