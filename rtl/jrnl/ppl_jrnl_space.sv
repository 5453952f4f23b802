module ppl_jrnl_space
  import ppl_jrnl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned LOG_SBS = Cfg.log_sb_count,
    localparam int unsigned INDEX_W = clog2_min1(LOG_SBS),
    localparam int unsigned FREE_W = LOG_PAGES_W
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic start_format,
    input log_pos_t start_pos,
    input logic [INDEX_W-1:0] start_anchored,
    input die_mask_t [LOG_SBS-1:0] start_bad,
    input die_mask_t [LOG_SBS-1:0] start_lap_bad,
    input logic dump_active,

    output log_pos_t pos,
    output logic pos_valid,
    input logic pos_take,

    input logic fail_valid,
    input logic [ppl_pkg::SB_W-1:0] fail_index,
    input logic [ppl_pkg::DIE_W-1:0] fail_die,
    input logic evt_bad_valid,
    input logic [ppl_pkg::SB_W-1:0] evt_bad_sb,
    input logic [ppl_pkg::DIE_W-1:0] evt_bad_die,
    output die_mask_t [LOG_SBS-1:0] lap_dies,
    output logic lap_changed,
    output die_mask_t [LOG_SBS-1:0] bad_dies,
    output logic bad_grew,

    input logic anchored_valid,
    input logic [INDEX_W-1:0] anchored_index,

    output logic erase_valid,
    input logic erase_ready,
    output logic [ppl_pkg::SB_W-1:0] erase_sb,
    input logic erase_done,
    input die_mask_t erase_failed,

    input logic [FREE_W-1:0] log_reserve,
    input logic [FREE_W-1:0] unsnapped,
    input logic [FREE_W-1:0] dump_pages,
    output logic [FREE_W-1:0] log_free,
    output logic hold_log,
    output logic hold_relocation,
    output logic snap_hold
);

  localparam die_mask_t PRESENT = present_dies(Cfg);
  localparam logic [ppl_pkg::PAGE_W-1:0] LAST_PAGE = ppl_pkg::PAGE_W'(Cfg.slc_pages - 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(LOG_SBS - 1);
  localparam int unsigned GOOD_W = ppl_pkg::DIE_W + 1;

  function automatic logic [ppl_pkg::DIE_W-1:0] first_die(die_mask_t mask);
    logic [ppl_pkg::DIE_W-1:0] die;
    die = '0;
    for (int d = DIE_MASK_W - 1; d >= 0; d--) begin
      if (mask[d]) begin
        die = ppl_pkg::DIE_W'(d);
      end
    end
    return die;
  endfunction

  function automatic logic [GOOD_W-1:0] popcount(die_mask_t mask);
    logic [GOOD_W-1:0] total;
    total = '0;
    for (int d = 0; d < DIE_MASK_W; d++) begin
      total = total + GOOD_W'(mask[d]);
    end
    return total;
  endfunction

  function automatic logic [INDEX_W-1:0] next_index(logic [INDEX_W-1:0] index);
    return (index == LAST_INDEX) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [INDEX_W-1:0] prev_index(logic [INDEX_W-1:0] index);
    return (index == '0) ? LAST_INDEX : index - 1'b1;
  endfunction

  // ring position of an index relative to the oldest superblock still needed
  function automatic logic in_ring(logic [INDEX_W-1:0] index, logic [INDEX_W-1:0] from,
                                   logic [INDEX_W-1:0] to);
    return (from <= to) ? ((index >= from) && (index <= to)) : ((index >= from) || (index <= to));
  endfunction

  // bad dies of the log superblocks
  die_mask_t [LOG_SBS-1:0] bad_q;
  die_mask_t [LOG_SBS-1:0] bad_set;
  logic [ppl_pkg::SB_W-1:0] evt_index;
  logic [ppl_pkg::SB_W-1:0] erase_index_wide;
  logic [INDEX_W-1:0] erasing_index_q;

  assign evt_index = evt_bad_sb - ppl_pkg::SB_W'(Cfg.log_sb_first);

  always_comb begin
    bad_set = '0;
    for (int i = 0; i < LOG_SBS; i++) begin
      if (fail_valid && (fail_index == ppl_pkg::SB_W'(i))) begin
        bad_set[i][fail_die] = 1'b1;
      end
      if (evt_bad_valid && (evt_index == ppl_pkg::SB_W'(i)) && (evt_bad_sb >= ppl_pkg::SB_W'(Cfg.log_sb_first))) begin
        bad_set[i][evt_bad_die] = 1'b1;
      end
      if (erase_done && (erasing_index_q == INDEX_W'(i))) begin
        bad_set[i] = bad_set[i] | erase_failed;
      end
      bad_set[i] = bad_set[i] & PRESENT;
    end
  end

  logic bad_new;

  always_comb begin
    bad_new = 1'b0;
    for (int i = 0; i < LOG_SBS; i++) begin
      bad_new = bad_new || ((bad_set[i] & ~bad_q[i]) != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q <= '0;
      bad_grew <= 1'b0;
    end else if (start) begin
      bad_q <= start_bad;
      bad_grew <= 1'b0;
    end else begin
      for (int i = 0; i < LOG_SBS; i++) begin
        bad_q[i] <= bad_q[i] | bad_set[i];
      end
      bad_grew <= bad_new;
    end
  end

  assign bad_dies = bad_q;

  // superblock states: ready to write, and the ring from the anchored start to the writer
  logic [LOG_SBS-1:0] ready_q;
  logic [INDEX_W-1:0] head_q;
  logic [INDEX_W-1:0] tail_q;
  logic [INDEX_W-1:0] anchored_q;
  logic running_q;

  // write position
  log_pos_t pos_q;
  logic entered_q;
  die_mask_t good_here;
  die_mask_t good_above;
  die_mask_t good_from;
  die_mask_t good_next;
  logic bad_here;
  logic step;
  logic enter;
  logic start_fresh;
  die_mask_t start_below;

  assign good_here = ~bad_q[pos_q.index[INDEX_W-1:0]] & PRESENT;
  assign good_above = good_here & (die_mask_t'('1) << ({1'b0, pos_q.die} + 1'b1));
  assign good_from = good_here & (die_mask_t'('1) << pos_q.die);
  assign good_next = ~bad_q[next_index(pos_q.index[INDEX_W-1:0])] & PRESENT;
  assign bad_here = !good_here[pos_q.die];
  assign pos_valid = running_q && entered_q && !bad_here;
  assign step = running_q && entered_q && (pos_take || bad_here);
  assign enter = running_q && !entered_q && ready_q[pos_q.index[INDEX_W-1:0]];
  assign pos = pos_q;

  // A mount that resumes at the first position of a superblock cannot know that block is erased, so
  // the superblock is erased like any other behind the writer before it is entered.
  assign start_below = ~start_bad[start_pos.index[INDEX_W-1:0]] & PRESENT & ~(die_mask_t'('1) << start_pos.die);
  assign start_fresh = !start_format && (start_pos.page == '0) && (start_below == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
      entered_q <= 1'b0;
      head_q <= '0;
    end else if (start) begin
      pos_q <= start_pos;
      entered_q <= !start_format && !start_fresh;
      head_q <= start_fresh ? prev_index(
          start_pos.index[INDEX_W-1:0]
      ) : start_pos.index[INDEX_W-1:0];
    end else if (enter) begin
      entered_q <= 1'b1;
      head_q <= pos_q.index[INDEX_W-1:0];
    end else if (step) begin
      if (good_above != '0) begin
        pos_q.die <= first_die(good_above);
      end else if (pos_q.page != LAST_PAGE) begin
        pos_q.page <= pos_q.page + 1'b1;
        pos_q.die  <= first_die(good_here);
      end else begin
        pos_q.index <= ppl_pkg::SB_W'(next_index(pos_q.index[INDEX_W-1:0]));
        pos_q.page  <= '0;
        pos_q.die   <= first_die(good_next);
        entered_q   <= 1'b0;
      end
    end
  end

  // Dies bad when the writer entered each superblock, which anchors carry. Recovery walks the
  // positions with these, so a die that goes bad later in a pass must not hide the pages written on
  // it before. The positions skipped after it are left empty.
  // The mask is also taken when the erase of a superblock completes, and a changed one starts an
  // anchor then, because a dump that enters the superblock later starts none.
  die_mask_t [LOG_SBS-1:0] lap_q;
  die_mask_t entry_bad;
  die_mask_t erased_bad;

  assign entry_bad  = bad_q[pos_q.index[INDEX_W-1:0]] | bad_set[pos_q.index[INDEX_W-1:0]];
  assign erased_bad = bad_q[erasing_index_q] | bad_set[erasing_index_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lap_q <= '0;
      lap_changed <= 1'b0;
    end else if (start) begin
      lap_q <= start_lap_bad;
      lap_changed <= 1'b0;
    end else begin
      lap_changed <= (erase_done && (erased_bad != lap_q[erasing_index_q])) ||
          (enter && (entry_bad != lap_q[pos_q.index[INDEX_W-1:0]]));
      if (erase_done) begin
        lap_q[erasing_index_q] <= erased_bad;
      end
      if (enter) begin
        lap_q[pos_q.index[INDEX_W-1:0]] <= entry_bad;
      end
    end
  end

  assign lap_dies = lap_q;

  // reclaim: superblocks behind the durable anchor's start are erased for reuse
  logic erasing_q;
  logic walk;
  logic erase_fire;

  assign walk = running_q && (tail_q != anchored_q) && !erasing_q;
  assign erase_valid = walk && !ready_q[tail_q] && !dump_active;
  assign erase_index_wide = ppl_pkg::SB_W'(tail_q);
  assign erase_sb = erase_index_wide + ppl_pkg::SB_W'(Cfg.log_sb_first);
  assign erase_fire = erase_valid && erase_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      ready_q <= '0;
      tail_q <= '0;
      anchored_q <= '0;
      erasing_q <= 1'b0;
      erasing_index_q <= '0;
    end else if (start) begin
      running_q  <= 1'b1;
      erasing_q  <= 1'b0;
      anchored_q <= start_anchored;
      if (start_format) begin
        ready_q <= '1;
        tail_q  <= start_anchored;
      end else begin
        ready_q <= '0;
        tail_q <= start_fresh ? start_pos.index[INDEX_W-1:0] : next_index(
            start_pos.index[INDEX_W-1:0]
        );
      end
    end else begin
      if (anchored_valid) begin
        anchored_q <= anchored_index;
      end
      if (enter) begin
        ready_q[pos_q.index[INDEX_W-1:0]] <= 1'b0;
      end
      if (walk && ready_q[tail_q]) begin
        tail_q <= next_index(tail_q);
      end
      if (erase_fire) begin
        erasing_q <= 1'b1;
        erasing_index_q <= tail_q;
        tail_q <= next_index(tail_q);
      end
      if (erase_done) begin
        erasing_q <= 1'b0;
        ready_q[erasing_index_q] <= 1'b1;
      end
    end
  end

  // free positions, summed over the superblocks one per cycle
  logic [INDEX_W-1:0] scan_q;
  logic scan_last_q;
  logic [GOOD_W-1:0] good_q;
  logic [GOOD_W-1:0] above_q;
  logic [ppl_pkg::PAGE_W-1:0] pages_q;
  logic counts_q;
  logic [FREE_W-1:0] sum_q;
  logic [FREE_W-1:0] term;
  logic scan_valid_q;
  logic [FREE_W:0] intake_limit_q;

  assign term = counts_q ? FREE_W'(good_q * pages_q) + FREE_W'(above_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
      scan_last_q <= 1'b0;
      scan_valid_q <= 1'b0;
      good_q <= '0;
      above_q <= '0;
      pages_q <= '0;
      counts_q <= 1'b0;
      sum_q <= '0;
      log_free <= '0;
      intake_limit_q <= '0;
      hold_log <= 1'b1;
      hold_relocation <= 1'b1;
      snap_hold <= 1'b1;
    end else begin
      scan_q <= next_index(scan_q);
      scan_last_q <= scan_q == LAST_INDEX;
      scan_valid_q <= running_q;
      good_q <= popcount(~bad_q[scan_q] & PRESENT);
      above_q <= '0;
      pages_q <= ppl_pkg::PAGE_W'(Cfg.slc_pages);
      counts_q <= 1'b1;
      if (entered_q && (scan_q == head_q)) begin
        above_q <= popcount(good_from);
        pages_q <= LAST_PAGE - pos_q.page;
      end else if (in_ring(scan_q, anchored_q, head_q) || !ready_q[scan_q]) begin
        // a superblock still to be erased is not counted, since a dump erases nothing
        counts_q <= 1'b0;
      end
      if (scan_valid_q) begin
        sum_q <= scan_last_q ? term : sum_q + term;
        if (scan_last_q) begin
          log_free <= sum_q;
        end
      end
      // The free count lags the write position by up to one page, so each limit is one page higher.
      // In the first round after format intake also leaves a page for every segment without a snapshot.
      intake_limit_q <= (FREE_W + 1)'(log_reserve) + (FREE_W + 1)'(unsnapped);
      hold_relocation <= !running_q || ((FREE_W + 1)'(log_free) < (FREE_W + 1)'(dump_pages) + 3);
      hold_log <= !running_q || ((FREE_W + 1)'(log_free) < (FREE_W + 1)'(dump_pages) + 3) ||
          ((FREE_W + 1)'(log_free) <= intake_limit_q);
      snap_hold <= !running_q || ((FREE_W + 1)'(log_free) < (FREE_W + 1)'(dump_pages) + 2);
    end
  end

  a_holds_nested :
  assert property (@(posedge clk) disable iff (!rst_n) snap_hold |-> hold_relocation && hold_log);
  a_relocation_with_intake :
  assert property (@(posedge clk) disable iff (!rst_n) hold_relocation |-> hold_log);
  a_lap_within_bad :
  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> (lap_q[pos_q.index[INDEX_W-1:0]] &
      ~bad_q[pos_q.index[INDEX_W-1:0]]) == '0);
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pos_take |-> pos_valid);
  a_enter_ready :
  assert property (@(posedge clk) disable iff (!rst_n) enter |-> ready_q[pos_q.index[INDEX_W-1:0]]);
  a_no_erase_of_head :
  assert property (@(posedge clk) disable iff (!rst_n) erase_fire |-> !(entered_q && tail_q == head_q));
  a_no_erase_of_anchored :
  assert property (@(posedge clk) disable iff (!rst_n) erase_fire |-> tail_q != anchored_q);
  a_erase_held :
  assert property (@(posedge clk) disable iff (!rst_n) erase_valid && !erase_ready |=> erase_valid || dump_active);
  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) erase_done |-> erasing_q);
  a_position_present :
  assert property (@(posedge clk) disable iff (!rst_n) pos_valid |-> PRESENT[pos_q.die] &&
      (pos_q.page <= LAST_PAGE) && (pos_q.index < ppl_pkg::SB_W'(LOG_SBS)));

endmodule
