module ppl_gc_hold
  import ppl_pkg::*;
  import ppl_gc_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    localparam int unsigned INDEX_W = (EXCLUDE_ENTRIES > 1) ? $clog2(EXCLUDE_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic map_rsp_valid,
    // only the operation, source, slot and found entry of a result are read
    /* verilator lint_off UNUSEDSIGNAL */
    input map_rsp_t map_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic ready,
    output logic entry_free,
    input logic pass_start,
    input logic pass_finish,
    input logic pass_keep,
    input logic [SB_W-1:0] pass_sb,
    output logic pass_held,
    output logic busy,

    output logic [EXCLUDE_ENTRIES-1:0] exclude_valid,
    output logic [EXCLUDE_ENTRIES-1:0][SB_W-1:0] exclude_sb
);

  localparam int unsigned SLOTS = Cfg.slots;
  localparam int unsigned LANES_PER_WORD = 16;
  localparam int unsigned LANE_SHIFT = $clog2(LANES_PER_WORD);
  localparam int unsigned WORDS = (SLOTS + LANES_PER_WORD - 1) / LANES_PER_WORD;
  localparam int unsigned WORD_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned HELD_W = $clog2(SLOTS + 1);

  typedef logic [EXCLUDE_ENTRIES-1:0] owners_t;
  typedef logic [LANES_PER_WORD-1:0][EXCLUDE_ENTRIES-1:0] word_t;

  typedef enum logic [1:0] {
    ENTRY_FREE = 2'd0,
    ENTRY_PASS = 2'd1,
    ENTRY_EXCLUDE = 2'd2,
    ENTRY_DRAIN = 2'd3
  } entry_state_e;

  // owner table init
  logic init_q;
  logic [WORD_W-1:0] init_word_q;

  // events: a GC operation that found a tag, or a slot that left the map
  logic found_tag;
  logic event_set;
  logic event_clear;
  slot_t event_slot;
  logic s1_valid_q;
  logic s1_set_q;
  slot_t s1_slot_q;
  logic [INDEX_W-1:0] s1_entry_q;
  logic s2_valid_q;
  logic s2_set_q;
  slot_t s2_slot_q;
  logic [INDEX_W-1:0] s2_entry_q;
  word_t read_word;
  owners_t old_owners;
  owners_t new_owners;
  logic last_write_q;
  slot_t last_slot_q;
  owners_t last_owners_q;

  logic table_write;
  logic [WORD_W-1:0] table_addr;
  word_t table_data;
  logic [LANES_PER_WORD-1:0] table_mask;

  // entries
  entry_state_e state_q[EXCLUDE_ENTRIES];
  logic [SB_W-1:0] sb_q[EXCLUDE_ENTRIES];
  logic [HELD_W-1:0] count_q[EXCLUDE_ENTRIES];
  logic [INDEX_W-1:0] pass_entry_q;
  logic [INDEX_W-1:0] free_entry;
  logic [EXCLUDE_ENTRIES-1:0] free_mask;

  // events, registered off the map port
  assign found_tag = entry_is_tag(map_rsp.found) && !map_rsp.error;
  assign event_set = map_rsp_valid && (map_rsp.src == MSRC_GC) && found_tag &&
      ((map_rsp.op == MOP_GC_CHECK) || (map_rsp.op == MOP_REMAP));
  assign event_clear = map_rsp_valid && ((map_rsp.op == MOP_COMMIT) ||
      (found_tag && ((map_rsp.op == MOP_INSTALL) || (map_rsp.op == MOP_TRIM))));
  assign event_slot = (map_rsp.op == MOP_COMMIT) ? map_rsp.slot : entry_slot(map_rsp.found);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_set_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_set_q <= 1'b0;
      last_write_q <= 1'b0;
    end else begin
      s1_valid_q <= !init_q && (event_set || event_clear);
      s1_set_q <= event_set;
      s2_valid_q <= s1_valid_q;
      s2_set_q <= s1_set_q;
      last_write_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_slot_q <= event_slot;
    s1_entry_q <= pass_entry_q;
    s2_slot_q <= s1_slot_q;
    s2_entry_q <= s1_entry_q;
    last_slot_q <= s2_slot_q;
    last_owners_q <= new_owners;
  end

  // Owners of a slot, 16 slots to a word. The read of an event does not see the write of
  // the event just before it, so that write is forwarded.
  ppl_ram_1r1w #(
      .WORDS (WORDS),
      .data_t(word_t),
      .MASK_W(LANES_PER_WORD)
  ) u_owners (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(s1_valid_q),
      .rd_addr(WORD_W'(s1_slot_q >> LANE_SHIFT)),
      .rd_data(read_word),
      .wr_en(table_write),
      .wr_addr(table_addr),
      .wr_data(table_data),
      .wr_mask(table_mask)
  );

  always_comb begin
    if (last_write_q && (last_slot_q == s2_slot_q)) begin
      old_owners = last_owners_q;
    end else begin
      old_owners = read_word[s2_slot_q[LANE_SHIFT-1:0]];
    end
    if (s2_set_q) begin
      new_owners = old_owners;
      new_owners[s2_entry_q] = 1'b1;
    end else begin
      new_owners = '0;
    end
  end

  always_comb begin
    if (init_q) begin
      table_write = 1'b1;
      table_addr  = init_word_q;
      table_data  = '0;
      table_mask  = '1;
    end else begin
      table_write = s2_valid_q;
      table_addr = WORD_W'(s2_slot_q >> LANE_SHIFT);
      table_data = '0;
      table_data[s2_slot_q[LANE_SHIFT-1:0]] = new_owners;
      table_mask = '0;
      table_mask[s2_slot_q[LANE_SHIFT-1:0]] = 1'b1;
    end
  end

  // the table is cleared once after reset, and no pass starts before that
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_word_q <= '0;
    end else if (init_q) begin
      init_word_q <= init_word_q + 1'b1;
      if (init_word_q == WORD_W'(WORDS - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign ready = !init_q;

  // entries, each counting the slots that hold units of its own victim
  always_comb begin
    free_entry = '0;
    for (int e = EXCLUDE_ENTRIES - 1; e >= 0; e--) begin
      free_mask[e] = state_q[e] == ENTRY_FREE;
      if (state_q[e] == ENTRY_FREE) begin
        free_entry = INDEX_W'(e);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_entry_q <= '0;
      for (int e = 0; e < EXCLUDE_ENTRIES; e++) begin
        state_q[e] <= ENTRY_FREE;
        count_q[e] <= '0;
      end
    end else begin
      if (pass_start) begin
        pass_entry_q <= free_entry;
      end
      for (int e = 0; e < EXCLUDE_ENTRIES; e++) begin
        if (s2_valid_q && s2_set_q && (s2_entry_q == INDEX_W'(e)) && !old_owners[e]) begin
          count_q[e] <= count_q[e] + 1'b1;
        end else if (s2_valid_q && !s2_set_q && old_owners[e]) begin
          count_q[e] <= count_q[e] - 1'b1;
        end
        unique case (state_q[e])
          ENTRY_FREE: begin
            if (pass_start && (free_entry == INDEX_W'(e))) begin
              state_q[e] <= ENTRY_PASS;
            end
          end
          ENTRY_PASS: begin
            if (pass_finish) begin
              state_q[e] <= (pass_keep && (count_q[e] != '0)) ? ENTRY_EXCLUDE : ENTRY_DRAIN;
            end
          end
          ENTRY_EXCLUDE, ENTRY_DRAIN: begin
            if (count_q[e] == '0) begin
              state_q[e] <= ENTRY_FREE;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_finish) begin
      sb_q[pass_entry_q] <= pass_sb;
    end
  end

  assign entry_free = free_mask != '0;
  assign pass_held = count_q[pass_entry_q] != '0;
  assign busy = (s1_valid_q && s1_set_q) || (s2_valid_q && s2_set_q);

  always_comb begin
    for (int e = 0; e < EXCLUDE_ENTRIES; e++) begin
      exclude_valid[e] = state_q[e] == ENTRY_EXCLUDE;
      exclude_sb[e] = sb_q[e];
    end
  end

  // verilog_format: off
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(event_set && event_clear));
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> entry_free && ready);
  a_set_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && s2_set_q |-> state_q[s2_entry_q] == ENTRY_PASS);
  a_finish_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_finish |-> state_q[pass_entry_q] == ENTRY_PASS && !busy);
  a_set_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_set |-> {1'b0, entry_slot(map_rsp.found)} < (SLOT_W + 1)'(SLOTS));
  // verilog_format: on

  for (genvar e = 0; e < EXCLUDE_ENTRIES; e++) begin : g_entry_checks
    a_free_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_q[e] == ENTRY_FREE |-> count_q[e] == '0);
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count_q[e] <= HELD_W'(SLOTS));
  end

endmodule
