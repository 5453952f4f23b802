module ppl_blk_open
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type place_req_t = ppl_pkg::place_req_t,
    parameter type place_rsp_t = ppl_pkg::place_rsp_t,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t,
    localparam int unsigned BANKS = 2 * (Cfg.host_streams + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic mounted,
    input logic place_req_valid,
    output logic place_req_ready,
    input place_req_t place_req,
    output logic place_rsp_valid,
    output place_rsp_t place_rsp,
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
    output logic dec_valid,
    output sb_t dec_sb,
    output logic set_valid,
    output sb_t set_sb,
    output vcount_t set_added,
    input logic erased_valid,
    output logic erased_ready,
    input sb_t erased_sb,
    input logic dump_enable,
    input logic dump_valid,
    output logic dump_ready,
    input sb_t dump_candidate,
    output logic open_op_valid,
    input logic open_op_ready,
    output table_op_t open_op,
    output logic close_op_valid,
    input logic close_op_ready,
    output table_op_t close_op,
    input logic table_rsp_valid,
    // the response is shared by every requester, and each reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input table_rsp_t table_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic evt_valid,
    input logic evt_ready,
    output blk_evt_t evt,
    input ticket_t evt_pushed,
    input ticket_t evt_sent,
    output logic release_valid,
    input logic release_ready,
    output release_t release_rec,
    input ppl_pkg::seq_t cur_seq,
    input sb_t query_sb,
    output logic query_hit,
    output logic query_closing,
    output vcount_t query_count,
    output vcount_t query_added,
    output logic opened,
    output sb_t opened_sb,
    output logic dump_open,
    output sb_t dump_sb,
    output logic [BANKS-1:0] bank_held,
    output logic [BANKS-1:0] bank_member,
    output sb_t bank_sb[BANKS]
);

  localparam int unsigned HOSTS = Cfg.host_streams;
  localparam int unsigned SLOTS = HOSTS + 2;
  localparam int unsigned GC_SLOT = HOSTS;
  localparam int unsigned DUMP_SLOT = HOSTS + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BANK_W = $clog2(BANKS);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BANK_W-1:0] bank_t;

  function automatic logic stream_known(stream_t stream);
    return (stream < stream_t'(HOSTS)) || (stream == ppl_pkg::STREAM_GC) || (stream == ppl_pkg::STREAM_DUMP);
  endfunction

  function automatic slot_t stream_slot(stream_t stream);
    slot_t slot;
    if (stream == ppl_pkg::STREAM_GC) begin
      slot = slot_t'(GC_SLOT);
    end else if (stream == ppl_pkg::STREAM_DUMP) begin
      slot = slot_t'(DUMP_SLOT);
    end else if (stream < stream_t'(HOSTS)) begin
      slot = slot_t'(stream);
    end else begin
      slot = '0;
    end
    return slot;
  endfunction

  function automatic stream_t slot_stream(slot_t slot);
    stream_t stream;
    if (slot == slot_t'(GC_SLOT)) begin
      stream = ppl_pkg::STREAM_GC;
    end else if (slot == slot_t'(DUMP_SLOT)) begin
      stream = ppl_pkg::STREAM_DUMP;
    end else begin
      stream = stream_t'(slot);
    end
    return stream;
  endfunction

  function automatic bank_t bank_of(slot_t slot, logic which);
    return bank_t'({slot, which});
  endfunction

  // Banks, two per stream, hold the counts of open superblocks in flops. Every new PPA of a delta
  // points into a banked superblock, so only decrements of closed superblocks reach the count memories.
  logic [BANKS-1:0] open_start;
  logic [BANKS-1:0] open_load;
  logic [BANKS-1:0] open_done;
  logic [BANKS-1:0] place;
  logic [BANKS-1:0] close_start;
  logic [BANKS-1:0] close_done;
  logic [BANKS-1:0] old_hits;
  logic [BANKS-1:0] new_hits;
  logic [BANKS-1:0] add_hits;
  logic [BANKS-1:0] sub_hits;
  logic [BANKS-1:0] done_hits;
  logic [BANKS-1:0] query_hits;
  logic [BANKS-1:0] drained;
  logic [BANKS-1:0] slcs;
  logic [BANKS-1:0] position_valid;
  bank_state_e states[BANKS];
  sb_t sbs[BANKS];
  vcount_t valid_counts[BANKS];
  vcount_t bases[BANKS];
  vcount_t addeds[BANKS];
  page_t position_pages[BANKS];
  die_t position_dies[BANKS];
  sb_t open_sb;
  logic open_slc;
  die_mask_t table_bad;
  logic table_bad_valid;

  assign table_bad_valid = bad_valid;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    ppl_blk_bank #(
        .Cfg(Cfg)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .open_start(open_start[b]),
        .open_sb(open_sb),
        .open_slc(open_slc),
        .open_load(open_load[b]),
        .open_bad(table_bad),
        .open_base(table_rsp.entry.base),
        .open_done(open_done[b]),
        .place(place[b]),
        .close_start(close_start[b]),
        .close_done(close_done[b]),
        .old_valid(old_valid),
        .old_sb(old_sb),
        .new_valid(new_valid),
        .new_sb(new_sb),
        .add_valid(add_valid),
        .add_sb(add_sb),
        .add_count(add_count),
        .sub_valid(sub_valid),
        .sub_sb(sub_sb),
        .sub_count(sub_count),
        .done_valid(done_valid),
        .done_sb(done_sb),
        .bad_valid(table_bad_valid),
        .bad_sb(bad_sb),
        .bad_dies(bad_dies),
        .query_sb(query_sb),
        .old_hit(old_hits[b]),
        .new_hit(new_hits[b]),
        .add_hit(add_hits[b]),
        .sub_hit(sub_hits[b]),
        .done_hit(done_hits[b]),
        .query_hit(query_hits[b]),
        .state(states[b]),
        .sb(sbs[b]),
        .slc(slcs[b]),
        .drained(drained[b]),
        .valid_count(valid_counts[b]),
        .base(bases[b]),
        .added(addeds[b]),
        .position_valid(position_valid[b]),
        .position_page(position_pages[b]),
        .position_die(position_dies[b])
    );

    assign bank_held[b] = states[b] != BANK_IDLE;
    assign bank_member[b] = (states[b] == BANK_OPEN) || (states[b] == BANK_DRAINING);
    assign bank_sb[b] = sbs[b];
  end

  assign table_bad = table_rsp.entry.bad_dies;

  // old side of a delta: a bank takes it, otherwise the count memories do
  assign dec_valid = old_valid && (old_hits == '0);
  assign dec_sb = old_sb;

  // current bank of each stream
  logic [SLOTS-1:0] current_q;
  // the dump stream is opened by the reservation alone, so its bit is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOTS-1:0] active_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // placement
  slot_t request_slot;
  logic request_known;
  logic request_current;
  bank_t request_bank;
  sb_t request_sb;
  page_t request_page;
  die_t request_die;
  logic request_slc;
  logic place_fire;

  assign request_slot  = stream_slot(place_req.stream);
  assign request_known = stream_known(place_req.stream);

  always_comb begin
    request_current = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      request_current |= current_q[s] && request_slot == slot_t'(s);
    end
  end

  assign request_bank = bank_of(request_slot, request_current);

  always_comb begin
    request_sb   = '0;
    request_page = '0;
    request_die  = '0;
    request_slc  = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (request_bank == bank_t'(b)) begin
        request_sb   = sbs[b];
        request_page = position_pages[b];
        request_die  = position_dies[b];
        request_slc  = slcs[b];
      end
    end
  end

  // ready as an and-or of each stream's readiness, so the request's stream only selects
  logic [SLOTS-1:0] slot_open;
  logic [SLOTS-1:0] slot_match;

  for (genvar s = 0; s < SLOTS; s++) begin : g_ready
    bank_t bank;

    assign bank = bank_of(slot_t'(s), current_q[s]);
    assign slot_open[s] = states[bank] == BANK_OPEN && position_valid[bank];
    assign slot_match[s] = place_req.stream == slot_stream(slot_t'(s));
  end

  assign place_req_ready = mounted && (slot_open & slot_match) != '0;
  assign place_fire = place_req_valid && place_req_ready;

  always_comb begin
    place = '0;
    place[request_bank] = place_fire;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_rsp_valid <= 1'b0;
      place_rsp <= '0;
    end else begin
      place_rsp_valid <= place_fire;
      if (place_fire) begin
        place_rsp.sb   <= request_sb;
        place_rsp.page <= request_page;
        place_rsp.die  <= request_die;
        place_rsp.slc  <= request_slc;
      end
    end
  end

  // a stream that has placed once gets its next superblock opened as soon as the last one fills
  logic [SLOTS-1:0] flip;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    bank_state_e now;
    bank_state_e other;

    assign now = states[bank_of(slot_t'(s), current_q[s])];
    assign other = states[bank_of(slot_t'(s), !current_q[s])];
    assign flip[s] = (now == BANK_DRAINING || now == BANK_CLOSING) && other == BANK_IDLE;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        current_q[s] <= 1'b0;
        active_q[s]  <= 1'b0;
      end else begin
        if (flip[s]) begin
          current_q[s] <= !current_q[s];
        end
        if (place_fire && request_slot == slot_t'(s)) begin
          active_q[s] <= 1'b1;
        end
      end
    end
  end

  // streams asking for a first superblock, and the state of their current banks
  logic [SLOTS-2:0] place_asks;
  logic [SLOTS-1:0] current_idle;
  logic [BANKS-1:0] bank_draining;
  logic [BANKS-1:0] bank_closing;
  logic open_loaded;

  for (genvar s = 0; s < SLOTS; s++) begin : g_idle
    assign current_idle[s] = states[bank_of(slot_t'(s), current_q[s])] == BANK_IDLE;
  end

  for (genvar s = 0; s < DUMP_SLOT; s++) begin : g_ask
    assign place_asks[s] = place_req_valid && request_known && request_slot == slot_t'(s);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_state
    assign bank_draining[b] = states[b] == BANK_DRAINING;
    assign bank_closing[b]  = states[b] == BANK_CLOSING;
  end

  assign open_loaded = table_rsp_valid && table_rsp.src == TSRC_OPEN;

  ppl_blk_open_engine #(
      .Cfg(Cfg),
      .blk_evt_t(blk_evt_t)
  ) u_open_engine (
      .clk(clk),
      .rst_n(rst_n),
      .mounted(mounted),
      .place_asks(place_asks),
      .active(active_q[SLOTS-2:0]),
      .current(current_q),
      .current_idle(current_idle),
      .erased_valid(erased_valid),
      .erased_ready(erased_ready),
      .erased_sb(erased_sb),
      .dump_enable(dump_enable),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump_candidate(dump_candidate),
      .open_op_valid(open_op_valid),
      .open_op_ready(open_op_ready),
      .open_op(open_op),
      .open_loaded(open_loaded),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt),
      .evt_pushed(evt_pushed),
      .evt_sent(evt_sent),
      .open_start(open_start),
      .open_load(open_load),
      .open_done(open_done),
      .open_sb(open_sb),
      .open_slc(open_slc),
      .opened(opened),
      .opened_sb(opened_sb)
  );

  ppl_blk_close_engine #(
      .Cfg(Cfg)
  ) u_close_engine (
      .clk(clk),
      .rst_n(rst_n),
      .cur_seq(cur_seq),
      .open_start(open_start),
      .bank_draining(bank_draining),
      .bank_closing(bank_closing),
      .drained(drained),
      .bank_sb(sbs),
      .bank_count(valid_counts),
      .bank_base(bases),
      .bank_added(addeds),
      .close_start(close_start),
      .close_done(close_done),
      .close_op_valid(close_op_valid),
      .close_op_ready(close_op_ready),
      .close_op(close_op),
      .set_valid(set_valid),
      .set_sb(set_sb),
      .set_added(set_added),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_rec(release_rec)
  );

  // table read
  always_comb begin
    query_count   = '0;
    query_added   = '0;
    query_closing = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      query_count |= query_hits[b] ? valid_counts[b] : '0;
      query_added |= query_hits[b] ? addeds[b] : '0;
      query_closing |= query_hits[b] && states[b] == BANK_CLOSING;
    end
  end

  assign query_hit = query_hits != '0;

  // dump superblock
  localparam int unsigned DUMP_BANK = 2 * DUMP_SLOT;

  assign dump_open = states[DUMP_BANK+int'(current_q[DUMP_SLOT])] == BANK_OPEN;
  assign dump_sb   = sbs[DUMP_BANK+int'(current_q[DUMP_SLOT])];

  logic place_waiting;

  assign place_waiting = place_req_valid && !place_req_ready;

  a_new_in_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) new_valid |-> $onehot(new_hits));
  a_old_in_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(old_hits));
  a_add_in_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> $onehot(add_hits));
  a_sub_in_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) sub_valid |-> $onehot(sub_hits));
  a_done_in_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> $onehot(done_hits));
  a_place_stream_known :
  assert property (@(posedge clk) disable iff (!rst_n) place_req_valid |-> stream_known(
      place_req.stream
  ));
  a_place_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) place_waiting |=> place_req_valid && $stable(
      place_req
  ));

  for (genvar first = 0; first < BANKS; first++) begin : g_distinct
    for (genvar second = first + 1; second < BANKS; second++) begin : g_pair
      a_banks_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
      bank_held[first] && bank_held[second] |-> sbs[first] != sbs[second]);
    end
  end

endmodule
