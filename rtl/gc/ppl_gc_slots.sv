module ppl_gc_slots
  import ppl_gc_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned GC_SLOTS = Cfg.gc_slots,
    localparam int unsigned COUNT_W = $clog2(GC_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic reserve,
    output logic reserve_ok,
    input logic alloc,
    output gc_slot_t alloc_slot,

    input logic [FREE_PORTS-1:0] free_valid,
    input gc_slot_t [FREE_PORTS-1:0] free_slot,

    output logic [COUNT_W-1:0] free_count
);

  localparam logic [COUNT_W-1:0] READ_SLOTS = COUNT_W'(READ_UNITS);
  localparam int unsigned FREES_W = $clog2(FREE_PORTS + 1);
  localparam int unsigned INDEX_W = (GC_SLOTS > 1) ? $clog2(GC_SLOTS) : 1;
  localparam logic [ppl_pkg::GC_SLOT_W:0] SLOT_LIMIT = (ppl_pkg::GC_SLOT_W + 1)'(GC_SLOTS);

  localparam int unsigned LEVELS = (GC_SLOTS > 1) ? $clog2(GC_SLOTS) : 1;
  localparam int unsigned PADDED = 2 ** LEVELS;
  localparam int unsigned LOW_W = INDEX_W / 2;
  localparam int unsigned HIGH_W = INDEX_W - LOW_W;
  localparam int unsigned LOW_WAYS = 2 ** LOW_W;
  localparam int unsigned HIGH_WAYS = 2 ** HIGH_W;

  // lowest free slot by a tree of pairs, each level halving the candidates
  function automatic gc_slot_t lowest_free(logic [GC_SLOTS-1:0] map);
    logic [PADDED-1:0] found;
    gc_slot_t [PADDED-1:0] index;
    found = '0;
    found[GC_SLOTS-1:0] = map;
    for (int s = 0; s < PADDED; s++) begin
      index[s] = gc_slot_t'(s);
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int pair = 0; pair < (PADDED >> (level + 1)); pair++) begin
        index[pair] = found[2*pair] ? index[2*pair] : index[2*pair+1];
        found[pair] = found[2*pair] || found[2*pair+1];
      end
    end
    return index[0];
  endfunction

  logic [GC_SLOTS-1:0] free_map_q;
  logic [GC_SLOTS-1:0] free_map_d;
  logic [GC_SLOTS-1:0] find_map;
  gc_slot_t next_slot_q;
  logic next_found_q;
  gc_slot_t next_slot_d;
  logic [LOW_WAYS-1:0] offer_low_q;
  logic [HIGH_WAYS-1:0] offer_high_q;
  logic [GC_SLOTS-1:0] offer_map;
  logic [GC_SLOTS-1:0] search_map;
  gc_slot_t search_slot;
  logic search_found;
  logic [FREE_PORTS-1:0] freed_valid_q;
  gc_slot_t [FREE_PORTS-1:0] freed_slot_q;
  logic lower_freed;
  logic keep_offer;
  logic [GC_SLOTS-1:0] free_set;
  logic [GC_SLOTS-1:0] alloc_clear;
  logic [COUNT_W-1:0] free_count_q;
  logic [COUNT_W-1:0] reserved_q;
  logic [FREES_W-1:0] frees;

  // the next slot to hand out is found a cycle ahead
  assign alloc_slot = next_slot_q;

  always_comb begin
    free_set = '0;
    frees = '0;
    for (int p = 0; p < FREE_PORTS; p++) begin
      if (free_valid[p]) begin
        free_set[free_slot[p][INDEX_W-1:0]] = 1'b1;
        frees = frees + 1'b1;
      end
    end
    alloc_clear = '0;
    if (alloc) begin
      alloc_clear[alloc_slot[INDEX_W-1:0]] = 1'b1;
    end
  end

  assign reserve_ok = (free_count_q - reserved_q) >= READ_SLOTS;
  assign free_map_d = (free_map_q & ~(alloc ? offer_map : '0)) | free_set;

  // The next slot is the lowest of find_map, which skips the slots freed in this cycle so that
  // the free ports stay off its path. A reservation leaves at least the reserved slots in it,
  // so an allocation never finds it empty.
  assign find_map   = free_map_q & ~alloc_clear;

  // The search always leaves out the slot on offer, so that alloc only picks its result at the
  // end. Without an allocation the offer stays unless a lower slot came free, and below the
  // offer only the slots freed in the cycle before can be free. The offer is also kept decoded
  // in two halves, because decoding it at the start of the search cost more than the tree.
  always_comb begin
    for (int s = 0; s < GC_SLOTS; s++) begin
      offer_map[s] = offer_high_q[s/LOW_WAYS] && offer_low_q[s%LOW_WAYS];
    end
  end

  assign search_map   = free_map_q & ~offer_map;
  assign search_slot  = lowest_free(search_map);
  assign search_found = search_map != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_valid_q <= '0;
    end else begin
      freed_valid_q <= free_valid;
    end
  end

  always_ff @(posedge clk) begin
    freed_slot_q <= free_slot;
  end

  always_comb begin
    lower_freed = 1'b0;
    for (int p = 0; p < FREE_PORTS; p++) begin
      if (freed_valid_q[p] && (freed_slot_q[p] < next_slot_q)) begin
        lower_freed = 1'b1;
      end
    end
  end

  assign keep_offer  = !alloc && next_found_q && !lower_freed;
  assign next_slot_d = keep_offer ? next_slot_q : search_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map_q   <= '1;
      next_slot_q  <= '0;
      next_found_q <= 1'b1;
      offer_low_q  <= LOW_WAYS'(1'b1);
      offer_high_q <= HIGH_WAYS'(1'b1);
      free_count_q <= COUNT_W'(GC_SLOTS);
      reserved_q   <= '0;
    end else begin
      free_map_q   <= free_map_d;
      next_slot_q  <= next_slot_d;
      next_found_q <= search_found || (!alloc && next_found_q);
      offer_low_q  <= LOW_WAYS'(1'b1) << next_slot_d[LOW_W-1:0];
      offer_high_q <= HIGH_WAYS'(1'b1) << next_slot_d[INDEX_W-1:LOW_W];
      free_count_q <= free_count_q + COUNT_W'(frees) - COUNT_W'(alloc);
      reserved_q   <= reserved_q + (reserve ? READ_SLOTS : '0) - COUNT_W'(alloc);
    end
  end

  assign free_count = free_count_q;

  // verilog_format: off
  a_alloc_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> reserved_q != '0);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_map_q[alloc_slot[INDEX_W-1:0]]);
  a_next_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      find_map != '0 |=> next_slot_q == lowest_free($past(find_map)));
  a_offer_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_low_q == LOW_WAYS'(1'b1) << next_slot_q[LOW_W-1:0] &&
      offer_high_q == HIGH_WAYS'(1'b1) << next_slot_q[INDEX_W-1:LOW_W]);
  a_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n) next_found_q |-> free_map_q[next_slot_q[INDEX_W-1:0]]);
  a_reserve_ok :
  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> reserve_ok);
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count_q == COUNT_W'($countones(free_map_q)));
  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= free_count_q);
  // verilog_format: on

  for (genvar p = 0; p < FREE_PORTS; p++) begin : g_free_checks
    a_no_double_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[p] |-> !free_map_q[free_slot[p][INDEX_W-1:0]] && ({1'b0, free_slot[p]} < SLOT_LIMIT));
    for (genvar q = p + 1; q < FREE_PORTS; q++) begin : g_pairs
      a_distinct_frees :
      assert property (@(posedge clk) disable iff (!rst_n)
          free_valid[p] && free_valid[q] |-> free_slot[p] != free_slot[q]);
    end
  end

endmodule
