module ppl_blk_updates
  import ppl_blk_pkg::*;
#(
    parameter type delta_t = ppl_pkg::delta_t
) (
    input logic clk,
    input logic rst_n,
    input logic delta_valid,
    // the counts need only the old and new entries of a delta
    /* verilator lint_off UNUSEDSIGNAL */
    input delta_t delta,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pend_add_valid,
    input sb_t pend_add_sb,
    input pend_count_t pend_add_count,
    input logic pend_sub_valid,
    input sb_t pend_sub_sb,
    input pend_count_t pend_sub_count,
    input logic pend_dec_valid,
    input sb_t pend_dec_sb,
    output logic old_valid,
    output sb_t old_sb,
    output logic new_valid,
    output sb_t new_sb,
    output logic add_valid,
    output sb_t add_sb,
    output pend_count_t add_count,
    output logic sub_valid,
    output sb_t sub_sb,
    output pend_count_t sub_count,
    output logic done_valid,
    output sb_t done_sb
);

  // only the superblock field of each address is needed
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::ppa_t old_ppa;
  ppl_pkg::ppa_t new_ppa;
  /* verilator lint_on UNUSEDSIGNAL */

  assign old_ppa = ppl_pkg::entry_ppa(delta.old_entry);
  assign new_ppa = ppl_pkg::entry_ppa(delta.new_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_valid <= 1'b0;
      old_sb <= '0;
      new_valid <= 1'b0;
      new_sb <= '0;
      add_valid <= 1'b0;
      add_sb <= '0;
      add_count <= '0;
      sub_valid <= 1'b0;
      sub_sb <= '0;
      sub_count <= '0;
      done_valid <= 1'b0;
      done_sb <= '0;
    end else begin
      old_valid  <= delta_valid && ppl_pkg::entry_is_ppa(delta.old_entry);
      new_valid  <= delta_valid && ppl_pkg::entry_is_ppa(delta.new_entry);
      add_valid  <= pend_add_valid;
      sub_valid  <= pend_sub_valid;
      done_valid <= pend_dec_valid;
      if (delta_valid) begin
        old_sb <= old_ppa.sb;
        new_sb <= new_ppa.sb;
      end
      if (pend_add_valid) begin
        add_sb <= pend_add_sb;
        add_count <= pend_add_count;
      end
      if (pend_sub_valid) begin
        sub_sb <= pend_sub_sb;
        sub_count <= pend_sub_count;
      end
      if (pend_dec_valid) begin
        done_sb <= pend_dec_sb;
      end
    end
  end

  a_updates_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {delta_valid, pend_add_valid, pend_sub_valid, pend_dec_valid}
  ));

endmodule
