module ppl_blk_bank
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD
) (
    input logic clk,
    input logic rst_n,
    input logic open_start,
    input sb_t open_sb,
    input logic open_slc,
    input logic open_load,
    input die_mask_t open_bad,
    input vcount_t open_base,
    input logic open_done,
    input logic place,
    input logic close_start,
    input logic close_done,
    input logic old_valid,
    input sb_t old_sb,
    input logic new_valid,
    input sb_t new_sb,
    input logic add_valid,
    input sb_t add_sb,
    input pend_count_t add_count,
    input logic sub_valid,
    input sb_t sub_sb,
    input pend_count_t sub_count,
    input logic done_valid,
    input sb_t done_sb,
    input logic bad_valid,
    input sb_t bad_sb,
    input die_mask_t bad_dies,
    input sb_t query_sb,
    output logic old_hit,
    output logic new_hit,
    output logic add_hit,
    output logic sub_hit,
    output logic done_hit,
    output logic query_hit,
    output bank_state_e state,
    output sb_t sb,
    output logic slc,
    output logic drained,
    output vcount_t valid_count,
    output vcount_t base,
    output vcount_t added,
    output logic position_valid,
    output page_t position_page,
    output die_t position_die
);

  localparam die_mask_t PRESENT = present_dies(Cfg);
  localparam int unsigned PAGE_COUNT_W = ppl_pkg::PAGE_W + 1;
  localparam int unsigned TLC_UNITS = Cfg.tlc_pages * die_count(Cfg) * ppl_pkg::UNITS_PER_PAGE;
  localparam int unsigned SLC_UNITS = Cfg.slc_pages * die_count(Cfg) * ppl_pkg::UNITS_PER_PAGE;

  bank_state_e state_q;
  sb_t sb_q;
  logic slc_q;
  die_mask_t bad_q;
  page_t page_q;
  die_ptr_t die_q;
  vcount_t valid_q;
  vcount_t pend_q;
  adds_t adds_q;
  vcount_t base_q;
  vcount_t added_q;

  // matches against the registered updates
  logic member;
  logic known;
  logic bad_hit;

  assign member = (state_q == BANK_OPEN) || (state_q == BANK_DRAINING);
  assign known = member || (state_q == BANK_OPENING);

  assign old_hit = member && old_valid && (old_sb == sb_q);
  assign new_hit = member && new_valid && (new_sb == sb_q);
  assign add_hit = member && add_valid && (add_sb == sb_q);
  assign sub_hit = member && sub_valid && (sub_sb == sb_q);
  assign done_hit = member && done_valid && (done_sb == sb_q);
  assign bad_hit = known && bad_valid && (bad_sb == sb_q);
  assign query_hit = (known || state_q == BANK_CLOSING) && (query_sb == sb_q);

  // next position, die-major within a page
  die_mask_t good;
  die_mask_t ahead;
  logic [PAGE_COUNT_W-1:0] pages;
  logic last_page;

  assign good = ~bad_q & PRESENT;
  assign ahead = good & ({ppl_pkg::MAX_DIES{1'b1}} << die_q);
  assign pages = slc_q ? PAGE_COUNT_W'(Cfg.slc_pages) : PAGE_COUNT_W'(Cfg.tlc_pages);
  assign last_page = ({1'b0, page_q} + 1'b1) >= pages;

  always_comb begin
    position_valid = 1'b0;
    position_page  = page_q;
    position_die   = first_die(ahead);
    if (ahead != '0) begin
      position_valid = 1'b1;
    end else if (!last_page && good != '0) begin
      position_valid = 1'b1;
      position_page  = page_q + 1'b1;
      position_die   = first_die(good);
    end
  end

  // lifecycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BANK_IDLE;
    end else begin
      case (state_q)
        BANK_IDLE: begin
          if (open_start) begin
            state_q <= BANK_OPENING;
          end
        end
        BANK_OPENING: begin
          if (open_done) begin
            state_q <= BANK_OPEN;
          end
        end
        BANK_OPEN: begin
          if (!position_valid) begin
            state_q <= BANK_DRAINING;
          end
        end
        BANK_DRAINING: begin
          if (close_start) begin
            state_q <= BANK_CLOSING;
          end
        end
        BANK_CLOSING: begin
          if (close_done) begin
            state_q <= BANK_IDLE;
          end
        end
        default: begin
          state_q <= BANK_IDLE;
        end
      endcase
    end
  end

  // superblock, mode and bad dies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_q   <= '0;
      slc_q  <= 1'b0;
      bad_q  <= '0;
      base_q <= '0;
    end else begin
      if (open_start) begin
        sb_q   <= open_sb;
        slc_q  <= open_slc;
        bad_q  <= '0;
        base_q <= '0;
      end else begin
        bad_q <= (open_load ? open_bad : bad_q) | (bad_hit ? bad_dies : '0);
        if (open_load) begin
          base_q <= open_base;
        end
      end
    end
  end

  // write pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_q <= '0;
      die_q  <= '0;
    end else if (open_start) begin
      page_q <= '0;
      die_q  <= '0;
    end else if (place) begin
      page_q <= position_page;
      die_q  <= {1'b0, position_die} + 1'b1;
    end
  end

  // accumulators
  vcount_t add_amount;
  vcount_t sub_amount;
  vcount_t valid_up;
  vcount_t valid_down;
  vcount_t valid_next;

  // A delta moves the count by one at most. Both neighbours are formed from the register alone
  // and the hits only select, so the compares against the delta's superblocks stay off the carry.
  assign valid_up   = valid_q + 1'b1;
  assign valid_down = valid_q - 1'b1;

  // The added count of the count memories (base plus valid count) has a register of its own,
  // so the close writes it and a query of a closing bank reads it with no adder behind the bank select.
  vcount_t added_up;
  vcount_t added_down;
  vcount_t added_next;

  assign added_up   = added_q + 1'b1;
  assign added_down = added_q - 1'b1;

  logic valid_rise;
  logic valid_fall;
  logic valid_hold;

  // and-or select, which synthesis does not fold back into one adder with the hits as carry
  assign valid_rise = new_hit && !old_hit;
  assign valid_fall = old_hit && !new_hit;
  assign valid_hold = !valid_rise && !valid_fall;
  assign valid_next = (valid_up & {ppl_pkg::VCOUNT_W{valid_rise}}) |
      (valid_down & {ppl_pkg::VCOUNT_W{valid_fall}}) | (valid_q & {ppl_pkg::VCOUNT_W{valid_hold}});
  assign added_next = (added_up & {ppl_pkg::VCOUNT_W{valid_rise}}) |
      (added_down & {ppl_pkg::VCOUNT_W{valid_fall}}) | (added_q & {ppl_pkg::VCOUNT_W{valid_hold}});

  assign add_amount = add_hit ? vcount_t'(add_count) : '0;
  assign sub_amount = sub_hit ? vcount_t'(sub_count) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      added_q <= '0;
      pend_q  <= '0;
      adds_q  <= '0;
    end else if (open_start) begin
      valid_q <= '0;
      added_q <= '0;
      pend_q  <= '0;
      adds_q  <= '0;
    end else begin
      valid_q <= valid_next;
      added_q <= open_load ? open_base : added_next;
      pend_q  <= pend_q + add_amount - sub_amount - vcount_t'(done_hit);
      adds_q  <= adds_q + adds_t'(place) - adds_t'(add_hit);
    end
  end

  assign state = state_q;
  assign sb = sb_q;
  assign slc = slc_q;
  assign drained = (state_q == BANK_DRAINING) && (pend_q == '0) && (adds_q == '0);
  assign valid_count = valid_q;
  assign base = base_q;
  assign added = added_q;

  a_open_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) open_start |-> state_q == BANK_IDLE);
  a_load_while_opening :
  assert property (@(posedge clk) disable iff (!rst_n) open_load |-> state_q == BANK_OPENING);
  a_done_while_opening :
  assert property (@(posedge clk) disable iff (!rst_n) open_done |-> state_q == BANK_OPENING);
  a_place_only_open :
  assert property (@(posedge clk) disable iff (!rst_n) place |-> state_q == BANK_OPEN && position_valid);
  a_close_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) close_start |-> drained);
  a_close_done_while_closing :
  assert property (@(posedge clk) disable iff (!rst_n) close_done |-> state_q == BANK_CLOSING);
  a_added_is_sum :
  assert property (@(posedge clk) disable iff (!rst_n) added_q == base_q + valid_q);
  a_valid_not_below_zero :
  assert property (@(posedge clk) disable iff (!rst_n) old_hit && !new_hit |-> valid_q != '0);
  a_valid_within_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q <= (slc_q ? ppl_pkg::VCOUNT_W'(SLC_UNITS) : ppl_pkg::VCOUNT_W'(TLC_UNITS)));
  a_pend_not_below_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, pend_q} + {1'b0, add_amount} >= {1'b0, sub_amount} + (ppl_pkg::VCOUNT_W + 1)'(done_hit));
  a_add_expected :
  assert property (@(posedge clk) disable iff (!rst_n) add_hit |-> adds_q != '0);
  a_adds_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) place |-> adds_q != '1);
  a_updates_need_member :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == BANK_OPENING |-> !(new_valid && new_sb == sb_q) && !(add_valid && add_sb == sb_q));

endmodule
