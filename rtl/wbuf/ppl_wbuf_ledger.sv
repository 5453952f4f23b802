module ppl_wbuf_ledger
  import ppl_pkg::*;
  import ppl_wbuf_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type slot_evt_t = ppl_pkg::slot_evt_t,
    localparam int unsigned ADDR_W = $clog2(Cfg.slots)
) (
    input  logic clk,
    input  logic rst_n,
    output logic ready,

    input logic sevt_valid,
    input slot_evt_t sevt,
    // the event is an install that the map pipeline dropped after a DRAM error
    input logic install_error,
    input logic unpin_valid,
    input slot_t unpin_slot,
    input logic wq_valid,
    input slot_t wq_slot,
    input stream_t wq_stream,

    input  logic   dur_rd_valid,
    input  slot_t  dur_rd_slot,
    output entry_t dur_rd_data,
    output logic   dur_rd_superseded,
    input  logic   snap_dur_rd_valid,
    input  slot_t  snap_dur_rd_slot,
    output entry_t snap_dur_rd_data,

    output logic   push_valid,
    output queue_t push_queue,
    output slot_t  push_slot,
    output logic   lost_valid,
    output queue_t lost_queue,

    output logic   pop_ready,
    input  logic   pop_valid,
    input  queue_t pop_queue,
    input  slot_t  pop_slot,
    output logic   pop_done_valid,
    output logic   pop_done_live,
    output queue_t pop_done_queue,
    output slot_t  pop_done_slot,

    input  logic  lpa_rd_valid,
    input  slot_t lpa_rd_slot,
    output lpa_t  lpa_rd_data,

    output logic  rel_valid,
    output slot_t rel_slot
);

  localparam queue_t DUMP_QUEUE = queue_t'(Cfg.host_streams);
  typedef logic [ADDR_W-1:0] addr_t;

  // slot numbers stay below the configured count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_t slot_addr(slot_t slot);
    return addr_t'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ctrl_half_t combine(ctrl_half_t event_half, ctrl_half_t unpin_half);
    ctrl_half_t state;
    state.superseded = event_half.superseded ^ unpin_half.superseded;
    state.done = event_half.done ^ unpin_half.done;
    state.pins = event_half.pins - unpin_half.pins;
    return state;
  endfunction

  // a released slot keeps the pin that its next install holds until the write completion, so an
  // install writes only the superseded slot's word and one event still needs one write
  localparam ctrl_half_t FRESH_EVENT_HALF = '{superseded: 1'b0, done: 1'b0, pins: PIN_W'(1)};

  // ledger init sweep
  logic  init_q;
  addr_t init_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == addr_t'(Cfg.slots - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign ready = !init_q;
  assign pop_ready = ready && !unpin_valid;

  // half writes, the newest two
  logic event_half_wr;
  addr_t event_half_wr_addr;
  ctrl_half_t event_half_wr_data;
  logic unpin_half_wr;
  addr_t unpin_half_wr_addr;
  ctrl_half_t unpin_half_wr_data;
  logic last_event_q;
  addr_t last_event_addr_q;
  ctrl_half_t last_event_data_q;
  logic last_unpin_q;
  addr_t last_unpin_addr_q;
  ctrl_half_t last_unpin_data_q;
  ctrl_half_t prior_event_data_q;
  ctrl_half_t prior_unpin_data_q;

  // event lane, stage 0
  logic e_install;
  logic e_inherit;
  logic e_pin;
  logic e_commit;
  logic e_trim;
  logic e_ctrl;
  logic e_lost;
  slot_t e_ctrl_slot;

  assign e_install = sevt_valid && (sevt.kind == SEV_INSTALL);
  assign e_inherit = e_install && sevt.inherit;
  assign e_pin = sevt_valid && (sevt.kind == SEV_PIN);
  assign e_commit = sevt_valid && ((sevt.kind == SEV_COMMIT_HIT) || (sevt.kind == SEV_COMMIT_MISS));
  assign e_trim = sevt_valid && (sevt.kind == SEV_TRIM_TAG);
  assign e_ctrl = e_inherit || e_pin || e_commit || e_trim;
  assign e_lost = install_error;
  assign e_ctrl_slot = e_install ? sevt.superseded : sevt.slot;

  // bypass hits for the read in flight, compared a cycle early
  logic e_event_last;
  logic e_event_prior;
  logic e_unpin_last;
  logic e_unpin_prior;

  assign e_event_last  = event_half_wr && (event_half_wr_addr == slot_addr(e_ctrl_slot));
  assign e_event_prior = last_event_q && (last_event_addr_q == slot_addr(e_ctrl_slot));
  assign e_unpin_last  = unpin_half_wr && (unpin_half_wr_addr == slot_addr(e_ctrl_slot));
  assign e_unpin_prior = last_unpin_q && (last_unpin_addr_q == slot_addr(e_ctrl_slot));

  // event lane, stage 1
  logic   e1_ctrl_q;
  logic   e1_install_q;
  logic   e1_lost_q;
  logic   e1_inherit_q;
  logic   e1_pin_q;
  logic   e1_commit_q;
  logic   e1_supersede_q;
  slot_t  e1_ctrl_slot_q;
  slot_t  e1_new_slot_q;
  lpa_t   e1_lpa_q;
  entry_t e1_durable_q;
  logic   e1_event_last_q;
  logic   e1_event_prior_q;
  logic   e1_unpin_last_q;
  logic   e1_unpin_prior_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_ctrl_q <= 1'b0;
      e1_install_q <= 1'b0;
      e1_lost_q <= 1'b0;
      e1_inherit_q <= 1'b0;
      e1_pin_q <= 1'b0;
      e1_commit_q <= 1'b0;
      e1_supersede_q <= 1'b0;
      e1_event_last_q <= 1'b0;
      e1_event_prior_q <= 1'b0;
      e1_unpin_last_q <= 1'b0;
      e1_unpin_prior_q <= 1'b0;
    end else begin
      e1_ctrl_q <= e_ctrl;
      e1_install_q <= e_install;
      e1_lost_q <= e_lost;
      e1_inherit_q <= e_inherit;
      e1_pin_q <= e_pin;
      e1_commit_q <= e_commit;
      e1_supersede_q <= e_inherit || e_trim;
      e1_event_last_q <= e_event_last;
      e1_event_prior_q <= e_event_prior;
      e1_unpin_last_q <= e_unpin_last;
      e1_unpin_prior_q <= e_unpin_prior;
    end
  end

  // the install's slot and lpa load every cycle, since they drive the lpa table's write pins
  always_ff @(posedge clk) begin
    e1_new_slot_q <= sevt.slot;
    e1_lpa_q <= sevt.lpa;
    if (sevt_valid) begin
      e1_ctrl_slot_q <= e_ctrl_slot;
      e1_durable_q   <= sevt.durable;
    end
  end

  // unpin lane, stage 0
  logic  u_unpin;
  logic  u_pop;
  slot_t u_slot;

  assign u_unpin = unpin_valid;
  assign u_pop   = pop_valid && pop_ready;
  assign u_slot  = u_unpin ? unpin_slot : pop_slot;

  logic u_event_last;
  logic u_event_prior;
  logic u_unpin_last;
  logic u_unpin_prior;

  assign u_event_last  = event_half_wr && (event_half_wr_addr == slot_addr(u_slot));
  assign u_event_prior = last_event_q && (last_event_addr_q == slot_addr(u_slot));
  assign u_unpin_last  = unpin_half_wr && (unpin_half_wr_addr == slot_addr(u_slot));
  assign u_unpin_prior = last_unpin_q && (last_unpin_addr_q == slot_addr(u_slot));

  // unpin lane, stage 1
  logic   u1_unpin_q;
  logic   u1_pop_q;
  slot_t  u1_slot_q;
  queue_t u1_queue_q;
  logic   u1_event_last_q;
  logic   u1_event_prior_q;
  logic   u1_unpin_last_q;
  logic   u1_unpin_prior_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_unpin_q <= 1'b0;
      u1_pop_q <= 1'b0;
      u1_event_last_q <= 1'b0;
      u1_event_prior_q <= 1'b0;
      u1_unpin_last_q <= 1'b0;
      u1_unpin_prior_q <= 1'b0;
    end else begin
      u1_unpin_q <= u_unpin;
      u1_pop_q <= u_pop;
      u1_event_last_q <= u_event_last;
      u1_event_prior_q <= u_event_prior;
      u1_unpin_last_q <= u_unpin_last;
      u1_unpin_prior_q <= u_unpin_prior;
    end
  end

  always_ff @(posedge clk) begin
    if (u_unpin || u_pop) begin
      u1_slot_q  <= u_slot;
      u1_queue_q <= pop_queue;
    end
  end

  // Control halves. Each RAM is written from the register of its newest update, a cycle after
  // the update, so that the wide write fan-out starts at a flop. A read therefore misses the
  // newest two updates, and both are bypassed.
  ctrl_half_t event_half_for_event;
  ctrl_half_t event_half_for_unpin;
  ctrl_half_t unpin_half_for_event;
  ctrl_half_t unpin_half_for_unpin;

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(ctrl_half_t)
  ) u_event_half_e (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(e_ctrl),
      .rd_addr(slot_addr(e_ctrl_slot)),
      .rd_data(event_half_for_event),
      .wr_en(last_event_q),
      .wr_addr(last_event_addr_q),
      .wr_data(last_event_data_q)
  );

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(ctrl_half_t)
  ) u_event_half_u (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(u_unpin || u_pop),
      .rd_addr(slot_addr(u_slot)),
      .rd_data(event_half_for_unpin),
      .wr_en(last_event_q),
      .wr_addr(last_event_addr_q),
      .wr_data(last_event_data_q)
  );

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(ctrl_half_t)
  ) u_unpin_half_e (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(e_ctrl),
      .rd_addr(slot_addr(e_ctrl_slot)),
      .rd_data(unpin_half_for_event),
      .wr_en(last_unpin_q),
      .wr_addr(last_unpin_addr_q),
      .wr_data(last_unpin_data_q)
  );

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(ctrl_half_t)
  ) u_unpin_half_u (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(u_unpin || u_pop),
      .rd_addr(slot_addr(u_slot)),
      .rd_data(unpin_half_for_unpin),
      .wr_en(last_unpin_q),
      .wr_addr(last_unpin_addr_q),
      .wr_data(last_unpin_data_q)
  );

  // newest two writes of each half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_event_q <= 1'b0;
      last_unpin_q <= 1'b0;
    end else begin
      last_event_q <= event_half_wr;
      last_unpin_q <= unpin_half_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (event_half_wr) begin
      last_event_addr_q <= event_half_wr_addr;
      last_event_data_q <= event_half_wr_data;
    end
    if (unpin_half_wr) begin
      last_unpin_addr_q <= unpin_half_wr_addr;
      last_unpin_data_q <= unpin_half_wr_data;
    end
    if (last_event_q) begin
      prior_event_data_q <= last_event_data_q;
    end
    if (last_unpin_q) begin
      prior_unpin_data_q <= last_unpin_data_q;
    end
  end

  // event lane, update
  ctrl_half_t e_event_half;
  ctrl_half_t e_unpin_half;
  ctrl_half_t e_state;
  ctrl_half_t e_after;
  logic [1:0] e_final_flags;
  ctrl_half_t e_event_half_next;
  logic [PIN_W-1:0] e_event_pins;
  logic joint;
  logic e_release;

  always_comb begin
    if (e1_event_last_q) begin
      e_event_half = last_event_data_q;
    end else if (e1_event_prior_q) begin
      e_event_half = prior_event_data_q;
    end else begin
      e_event_half = event_half_for_event;
    end

    if (e1_unpin_last_q) begin
      e_unpin_half = last_unpin_data_q;
    end else if (e1_unpin_prior_q) begin
      e_unpin_half = prior_unpin_data_q;
    end else begin
      e_unpin_half = unpin_half_for_event;
    end
  end

  assign e_state = combine(e_event_half, e_unpin_half);
  assign joint   = e1_ctrl_q && (u1_unpin_q || u1_pop_q) && (u1_slot_q == e1_ctrl_slot_q);

  always_comb begin
    e_after = e_state;
    if (e1_pin_q) begin
      e_after.pins = e_state.pins + 1'b1;
    end
    if (e1_supersede_q) begin
      e_after.superseded = 1'b1;
    end
    if (e1_commit_q) begin
      e_after.done = 1'b1;
      e_after.superseded = 1'b0;
    end
  end

  // The pin counts are compared half against half, and no count is formed before a test for zero,
  // to keep both lanes to one adder each on the way to the writes.
  assign e_event_pins = e_event_half.pins + PIN_W'(e1_pin_q);

  // with both lanes on one slot the unpin lane decides the release, so it is sent once
  assign e_release = e1_ctrl_q && !joint && e_after.done && (e_event_pins == e_unpin_half.pins);

  assign e_final_flags = {e_after.superseded, e_after.done && !e_release};

  always_comb begin
    e_event_half_next.superseded = e_unpin_half.superseded ^ e_final_flags[1];
    e_event_half_next.done = e_unpin_half.done ^ e_final_flags[0];
    e_event_half_next.pins = e_release ? e_event_pins + 1'b1 : e_event_pins;
  end

  // unpin lane, update
  ctrl_half_t u_event_half;
  ctrl_half_t u_unpin_half;
  ctrl_half_t u_state;
  ctrl_half_t u_after;
  logic [1:0] u_final_flags;
  ctrl_half_t u_unpin_half_next;
  logic [PIN_W-1:0] u_unpin_pins;
  logic u_unpinned;
  logic u_drop;
  logic u_release;

  always_comb begin
    if (u1_event_last_q) begin
      u_event_half = last_event_data_q;
    end else if (u1_event_prior_q) begin
      u_event_half = prior_event_data_q;
    end else begin
      u_event_half = event_half_for_unpin;
    end

    if (u1_unpin_last_q) begin
      u_unpin_half = last_unpin_data_q;
    end else if (u1_unpin_prior_q) begin
      u_unpin_half = prior_unpin_data_q;
    end else begin
      u_unpin_half = unpin_half_for_unpin;
    end
  end

  // with both lanes on one slot the unpin lane starts from the state the event lane leaves
  assign u_state = joint ? e_after : combine(u_event_half, u_unpin_half);
  assign u_drop  = u1_pop_q && u_state.superseded;

  always_comb begin
    u_after = u_state;
    if (u1_unpin_q) begin
      u_after.pins = u_state.pins - 1'b1;
    end
    if (u_drop) begin
      u_after.done = 1'b1;
      u_after.superseded = 1'b0;
    end
  end

  assign u_unpin_pins = u_unpin_half.pins + PIN_W'(u1_unpin_q);
  assign u_unpinned = joint ? (e_event_pins == u_unpin_pins) : (u_event_half.pins == u_unpin_pins);
  assign u_release = (u1_unpin_q || u1_pop_q) && u_after.done && u_unpinned;

  assign u_final_flags = {u_after.superseded, u_after.done && !u_release};

  always_comb begin
    u_unpin_half_next.superseded = u_unpin_half.superseded ^ u_state.superseded ^ u_final_flags[1];
    u_unpin_half_next.done = u_unpin_half.done ^ u_state.done ^ u_final_flags[0];
    u_unpin_half_next.pins = u_release ? u_unpin_pins - 1'b1 : u_unpin_pins;
  end

  // half writes
  always_comb begin
    if (init_q) begin
      event_half_wr = 1'b1;
      event_half_wr_addr = init_addr_q;
      event_half_wr_data = FRESH_EVENT_HALF;
      unpin_half_wr = 1'b1;
      unpin_half_wr_addr = init_addr_q;
      unpin_half_wr_data = '0;
    end else begin
      event_half_wr = e1_ctrl_q;
      event_half_wr_addr = slot_addr(e1_ctrl_slot_q);
      event_half_wr_data = e_event_half_next;
      unpin_half_wr = u1_unpin_q || u1_pop_q;
      unpin_half_wr_addr = slot_addr(u1_slot_q);
      unpin_half_wr_data = u_unpin_half_next;
    end
  end

  // Superseded flag of a slot for the map, read as a dump commit is decided. One copy of each
  // half's flag is kept, written with that half, and the newest two writes are bypassed. An event
  // still in stage 0 is not seen, and none can concern the slot, because the map retires the
  // earlier ops of its LPA long before the commit reads its entry.
  logic event_sup_rd;
  logic unpin_sup_rd;
  logic sup_read_q;
  logic sup_event_last_q;
  logic sup_event_prior_q;
  logic sup_unpin_last_q;
  logic sup_unpin_prior_q;
  logic sup_event;
  logic sup_unpin;
  logic superseded_q;

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(logic)
  ) u_event_sup (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(dur_rd_valid),
      .rd_addr(slot_addr(dur_rd_slot)),
      .rd_data(event_sup_rd),
      .wr_en(last_event_q),
      .wr_addr(last_event_addr_q),
      .wr_data(last_event_data_q.superseded)
  );

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(logic)
  ) u_unpin_sup (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(dur_rd_valid),
      .rd_addr(slot_addr(dur_rd_slot)),
      .rd_data(unpin_sup_rd),
      .wr_en(last_unpin_q),
      .wr_addr(last_unpin_addr_q),
      .wr_data(last_unpin_data_q.superseded)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sup_read_q <= 1'b0;
      sup_event_last_q <= 1'b0;
      sup_event_prior_q <= 1'b0;
      sup_unpin_last_q <= 1'b0;
      sup_unpin_prior_q <= 1'b0;
    end else begin
      sup_read_q <= dur_rd_valid;
      sup_event_last_q <= event_half_wr && (event_half_wr_addr == slot_addr(dur_rd_slot));
      sup_event_prior_q <= last_event_q && (last_event_addr_q == slot_addr(dur_rd_slot));
      sup_unpin_last_q <= unpin_half_wr && (unpin_half_wr_addr == slot_addr(dur_rd_slot));
      sup_unpin_prior_q <= last_unpin_q && (last_unpin_addr_q == slot_addr(dur_rd_slot));
    end
  end

  always_comb begin
    if (sup_event_last_q) begin
      sup_event = last_event_data_q.superseded;
    end else if (sup_event_prior_q) begin
      sup_event = prior_event_data_q.superseded;
    end else begin
      sup_event = event_sup_rd;
    end

    if (sup_unpin_last_q) begin
      sup_unpin = last_unpin_data_q.superseded;
    end else if (sup_unpin_prior_q) begin
      sup_unpin = prior_unpin_data_q.superseded;
    end else begin
      sup_unpin = unpin_sup_rd;
    end
  end

  always_ff @(posedge clk) begin
    if (sup_read_q) begin
      superseded_q <= sup_event ^ sup_unpin;
    end
  end

  assign dur_rd_superseded = superseded_q;

  assign pop_done_valid = u1_pop_q;
  assign pop_done_live = !u_drop;
  assign pop_done_queue = u1_queue_q;
  assign pop_done_slot = u1_slot_q;

  // Stream per slot. The ports' writes into the stream and lpa tables are registered first,
  // so that no port reaches a RAM write pin. An install can follow its stream's write by one
  // cycle, so that write is forwarded, and an lpa is read only long after its write.
  stream_t stream_rd;
  stream_t install_stream;
  logic stream_wr_q;
  slot_t stream_wr_slot_q;
  stream_t stream_wr_stream_q;
  logic e1_stream_hit_q;
  stream_t e1_stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_wr_q <= 1'b0;
      e1_stream_hit_q <= 1'b0;
    end else begin
      stream_wr_q <= wq_valid;
      e1_stream_hit_q <= stream_wr_q && (stream_wr_slot_q == sevt.slot);
    end
  end

  // the write flops load every cycle, since a hold mux would hang on their wide fan-out
  always_ff @(posedge clk) begin
    stream_wr_slot_q   <= wq_slot;
    stream_wr_stream_q <= wq_stream;
    e1_stream_q        <= stream_wr_stream_q;
  end

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(stream_t)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(e_install || e_lost),
      .rd_addr(slot_addr(sevt.slot)),
      .rd_data(stream_rd),
      .wr_en(stream_wr_q),
      .wr_addr(slot_addr(stream_wr_slot_q)),
      .wr_data(stream_wr_stream_q)
  );

  assign push_valid = e1_install_q;
  assign install_stream = e1_stream_hit_q ? e1_stream_q : stream_rd;
  assign push_queue = queue_of_stream(install_stream, DUMP_QUEUE);
  assign push_slot = e1_new_slot_q;

  // an install dropped after a DRAM error never reaches its queue
  assign lost_valid = e1_lost_q;
  assign lost_queue = push_queue;

  // spare lpa per slot
  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(lpa_t)
  ) u_lpa (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(lpa_rd_valid),
      .rd_addr(slot_addr(lpa_rd_slot)),
      .rd_data(lpa_rd_data),
      .wr_en(e1_install_q),
      .wr_addr(slot_addr(e1_new_slot_q)),
      .wr_data(e1_lpa_q)
  );

  // durable old entries
  entry_t inherited;
  entry_t durable_wr_data;

  assign durable_wr_data = e1_inherit_q ? inherited : e1_durable_q;

  ppl_wbuf_durable #(
      .Cfg(Cfg)
  ) u_durable (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(e1_install_q),
      .wr_slot(e1_new_slot_q),
      .wr_data(durable_wr_data),
      .inherit_rd_valid(e_inherit),
      .inherit_rd_slot(sevt.superseded),
      .inherit_rd_data(inherited),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_data(dur_rd_data),
      .snap_dur_rd_valid(snap_dur_rd_valid),
      .snap_dur_rd_slot(snap_dur_rd_slot),
      .snap_dur_rd_data(snap_dur_rd_data)
  );

  // release queue
  ppl_wbuf_relq #(
      .DEPTH(Cfg.slots)
  ) u_relq (
      .clk(clk),
      .rst_n(rst_n),
      .first_valid(e_release),
      .first_slot(e1_ctrl_slot_q),
      .second_valid(u_release),
      .second_slot(u1_slot_q),
      .rel_valid(rel_valid),
      .rel_slot(rel_slot)
  );

  a_no_event_during_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_q |-> !sevt_valid && !unpin_valid && !wq_valid);
  a_no_pop_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_q |-> !pop_valid);
  a_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!sevt_valid || ((32'(sevt.slot) < Cfg.slots) && (32'(sevt.superseded) < Cfg.slots)))
      && (!unpin_valid || (32'(unpin_slot) < Cfg.slots))
      && (!wq_valid || (32'(wq_slot) < Cfg.slots)));
  a_stream_before_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_install |-> !(wq_valid && (wq_slot == sevt.slot)));
  a_lpa_before_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      lpa_rd_valid |-> !(e1_install_q && (e1_new_slot_q == lpa_rd_slot)));
  a_lost_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_error |-> sevt_valid && (sevt.kind == SEV_ERROR));
  a_superseded_read_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      dur_rd_valid && (e_inherit || e_trim) |-> e_ctrl_slot != dur_rd_slot);
  a_inherit_other_slot :
  assert property (@(posedge clk) disable iff (!rst_n) e_inherit |-> sevt.superseded != sevt.slot);
  a_host_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      wq_valid |-> wq_stream < stream_t'(Cfg.host_streams));
  a_pin_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      e1_pin_q |-> !e_state.done && (e_state.pins != '1));
  a_supersede_live :
  assert property (@(posedge clk) disable iff (!rst_n) e1_supersede_q |-> !e_state.done);
  a_commit_once :
  assert property (@(posedge clk) disable iff (!rst_n) e1_commit_q |-> !e_state.done);
  a_pins_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) u1_unpin_q |-> u_state.pins != '0);
  a_popped_slot_live :
  assert property (@(posedge clk) disable iff (!rst_n) u1_pop_q |-> !u_state.done);
  a_release_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (e_release -> e_after.pins == '0) && (u_release -> u_after.pins == '0));
  a_release_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_release && u_release |-> e1_ctrl_slot_q != u1_slot_q);
  a_lanes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sevt_valid, unpin_valid, wq_valid, pop_valid, lpa_rd_valid, dur_rd_valid, snap_dur_rd_valid}
  ));

endmodule
