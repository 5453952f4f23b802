module ppl_jrnl_prog
  import ppl_jrnl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type req_hdr_t = ppl_pkg::fl_req_hdr_t,
    parameter type req_unit_t = ppl_pkg::fl_req_unit_t,
    parameter type sts_hdr_t = ppl_pkg::fl_sts_hdr_t,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W,
    localparam int unsigned INDEX_W = clog2_min1(Cfg.log_sb_count)
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input page_no_t start_page_no,
    input ppl_pkg::seq_t start_last_seq,
    input ppl_pkg::unit_addr_t log_base,
    input ppl_pkg::unit_addr_t pad_addr,
    input logic halt,

    input logic [LANES-1:0] asm_valid,
    input page_info_t [LANES-1:0] asm_info,

    input log_pos_t pos,
    input logic pos_valid,
    output logic pos_take,
    output logic fail_valid,
    output log_pos_t fail_pos,

    input logic anc_req_valid,
    output logic anc_req_ready,
    input logic [ppl_pkg::DIE_W-1:0] anc_req_die,
    input logic [ppl_pkg::PAGE_W-1:0] anc_req_page,
    input logic anc_req_mirror,
    output logic anc_sts_valid,
    output logic anc_sts_mirror,
    output logic anc_sts_ok,

    output logic fop_req_valid,
    input logic fop_req_ready,
    output logic [DataW-1:0] fop_req_data,
    output logic fop_req_last,
    output logic [CLASS_W-1:0] fop_req_cls,
    input logic fop_sts_valid,
    input logic [DataW-1:0] fop_sts_data,
    input logic fop_sts_last,

    output ppl_pkg::seq_t durable_seq,
    output logic durable_valid,
    output page_no_t durable_page,
    output page_no_t page_limit,
    output page_no_t issue_page_no,
    output logic [$clog2(LOG_BUFFERS + 1)-1:0] rewrites_waiting,
    output logic front_valid,
    output page_no_t front_page_no,
    output ppl_pkg::seq_t front_first_seq,
    output log_pos_t front_pos,
    output logic front_has_segment,
    output logic [ppl_pkg::SEG_W-1:0] front_segment,
    output logic front_summary,
    output logic [INDEX_W-1:0] pending_index,
    output logic fatal,
    output logic evt_page_ok,
    output logic evt_rewrite,
    output logic nrg_page_valid,
    output count_t nrg_page_records
);

  localparam int unsigned CHANNELS = ppl_pkg::CHANNELS;
  localparam int unsigned BEAT_W = $clog2(ppl_pkg::UNITS_PER_PAGE + 1);
  localparam logic [REWRITE_W-1:0] REWRITE_LIMIT = REWRITE_W'(Cfg.rewrite_limit);
  localparam int unsigned BUFFER_SHIFT = $clog2(ppl_pkg::UNITS_PER_PAGE);
  localparam int unsigned RW_COUNT_W = $clog2(LOG_BUFFERS + 1);

  typedef enum logic [1:0] {
    PG_WAIT,
    PG_INFLIGHT,
    PG_FAILED,
    PG_DONE
  } page_state_e;

  typedef struct packed {
    page_no_t page_no;
    ppl_pkg::seq_t first_seq;
    ppl_pkg::seq_t last_seq;
    count_t record_count;
    logic has_segment;
    logic [ppl_pkg::SEG_W-1:0] segment;
    logic summary;
    logic issued_once;
    logic [REWRITE_W-1:0] rewrites;
    log_pos_t first_pos;
    log_pos_t pos;
  } entry_t;

  logic running_q;
  logic fatal_q;

  // page table, indexed by page number modulo the ring
  logic [LOG_BUFFERS-1:0] valid_q;
  page_state_e [LOG_BUFFERS-1:0] state_q;
  entry_t [LOG_BUFFERS-1:0] entry_q;

  // status decode
  // a program status carries no unit beats, so only the op id and the result are read
  /* verilator lint_off UNUSEDSIGNAL */
  sts_hdr_t sts;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sts_log;
  logic sts_anchor;
  logic sts_ok;
  logic [ppl_pkg::CHAN_W-1:0] sts_channel;

  assign sts = sts_hdr_t'(fop_sts_data);
  assign sts_log = fop_sts_valid && !sts.op_id[CTX_KIND_BIT];
  assign sts_anchor = fop_sts_valid && sts.op_id[CTX_KIND_BIT];
  assign sts_ok = sts.result == ppl_pkg::FRES_OK;
  assign sts_channel = sts.op_id[ppl_pkg::CHAN_W-1:0];

  // channels with a log page at the sequencer
  logic [CHANNELS-1:0] chan_busy_q;
  buf_t [CHANNELS-1:0] chan_buf_q;
  log_pos_t [CHANNELS-1:0] chan_pos_q;
  buf_t sts_buf;
  logic [REWRITE_W-1:0] sts_rewrites;

  assign sts_buf = chan_buf_q[sts_channel];
  assign sts_rewrites = entry_q[sts_buf].rewrites;
  assign fail_valid = sts_log && !sts_ok;
  assign fail_pos = chan_pos_q[sts_channel];

  // failed pages wait here for the next free position
  logic rw_valid;
  buf_t rw_buf;
  logic rw_push;
  logic rw_pop;
  logic rw_in_ready;
  logic [RW_COUNT_W-1:0] rw_count;

  assign rw_push = fail_valid && (sts_rewrites != REWRITE_LIMIT);

  ppl_fifo #(
      .DEPTH (LOG_BUFFERS),
      .data_t(buf_t)
  ) u_rewrites (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rw_push),
      .in_ready(rw_in_ready),
      .in_data(sts_buf),
      .out_valid(rw_valid),
      .out_ready(rw_pop),
      .out_data(rw_buf),
      .count(rw_count)
  );

  // issue: rewrites first, then anchors, then new pages in page order
  page_no_t issue_page_q;
  buf_t issue_buf;
  logic new_ready;
  logic chan_free;
  logic log_ok;
  logic ser_busy_q;
  logic pick_rewrite;
  logic pick_anchor;
  logic pick_new;
  buf_t pick_buf;

  assign issue_buf = issue_page_q[BUF_W-1:0];
  assign new_ready = valid_q[issue_buf] && (state_q[issue_buf] == PG_WAIT) &&
      (entry_q[issue_buf].page_no == issue_page_q);
  assign chan_free = !chan_busy_q[ppl_pkg::die_channel(pos.die)];
  assign log_ok = running_q && !fatal_q && !halt && !ser_busy_q && pos_valid && chan_free;
  assign pick_rewrite = log_ok && rw_valid;
  // Anchors still go out after the rewrite limit, so the dies that failed reach flash before the stop.
  assign pick_anchor = running_q && !halt && !ser_busy_q && !pick_rewrite && anc_req_valid;
  assign pick_new = log_ok && !rw_valid && !pick_anchor && new_ready;
  assign pick_buf = pick_rewrite ? rw_buf : issue_buf;
  assign rw_pop = pick_rewrite;
  assign anc_req_ready = pick_anchor;
  assign pos_take = pick_rewrite || pick_new;

  // request beats: a header, then sixteen units
  logic [BEAT_W-1:0] ser_beat_q;
  req_hdr_t ser_hdr_q;
  ppl_pkg::unit_addr_t ser_base_q;
  buf_t ser_buf_q;
  logic ser_anchor_q;
  req_unit_t unit;

  always_comb begin
    unit = '0;
    unit.unit = ppl_pkg::UNIT_W'(ser_beat_q - 1'b1);
    if (ser_anchor_q && (ser_beat_q != BEAT_W'(1))) begin
      unit.addr = pad_addr;
    end else begin
      unit.addr = ser_base_q + ppl_pkg::UNIT_ADDR_W'(unit.unit);
    end
  end

  assign fop_req_valid = ser_busy_q;
  assign fop_req_data  = (ser_beat_q == '0) ? DataW'(ser_hdr_q) : DataW'(unit);
  assign fop_req_last  = ser_beat_q == BEAT_W'(ppl_pkg::UNITS_PER_PAGE);
  assign fop_req_cls   = CLASS_W'(ppl_pkg::FCLS_LOG);

  req_hdr_t new_hdr;

  always_comb begin
    new_hdr = '0;
    new_hdr.op = ppl_pkg::FOP_SLC_PROGRAM;
    new_hdr.slc = 1'b1;
    new_hdr.unit_count = UNIT_COUNT_W'(ppl_pkg::UNITS_PER_PAGE);
    if (pick_anchor) begin
      new_hdr.die   = anc_req_die;
      new_hdr.block = '0;
      new_hdr.page  = anc_req_page;
      new_hdr.op_id = ctx_anchor(anc_req_mirror);
    end else begin
      new_hdr.die   = pos.die;
      new_hdr.block = pos.index + ppl_pkg::SB_W'(Cfg.log_sb_first);
      new_hdr.page  = pos.page;
      new_hdr.op_id = ctx_log(ppl_pkg::die_channel(pos.die));
    end
  end

  // The unit addresses are summed while the header beat is out, a cycle after the pick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_busy_q <= 1'b0;
      ser_beat_q <= '0;
      ser_hdr_q <= '0;
      ser_base_q <= '0;
      ser_buf_q <= '0;
      ser_anchor_q <= 1'b0;
    end else begin
      if (ser_busy_q && (ser_beat_q == '0)) begin
        ser_base_q <= log_base + (ser_anchor_q ? ppl_pkg::UNIT_ADDR_W'(ANCHOR_BUFFER * ppl_pkg::UNITS_PER_PAGE) :
            (ppl_pkg::UNIT_ADDR_W'(ser_buf_q) << BUFFER_SHIFT));
      end
      if (pick_rewrite || pick_anchor || pick_new) begin
        ser_busy_q <= 1'b1;
        ser_beat_q <= '0;
        ser_hdr_q <= new_hdr;
        ser_anchor_q <= pick_anchor;
        ser_buf_q <= pick_buf;
      end else if (fop_req_valid && fop_req_ready) begin
        ser_beat_q <= ser_beat_q + 1'b1;
        if (fop_req_last) begin
          ser_busy_q <= 1'b0;
        end
      end
    end
  end

  // channels
  logic [ppl_pkg::CHAN_W-1:0] pick_channel;
  logic [ ANCHOR_COUNT_W-1:0] anchors_q;

  assign pick_channel = ppl_pkg::die_channel(pos.die);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_busy_q <= '0;
      chan_buf_q  <= '0;
      chan_pos_q  <= '0;
      anchors_q   <= '0;
    end else begin
      if (sts_log) begin
        chan_busy_q[sts_channel] <= 1'b0;
      end
      if (pos_take) begin
        chan_busy_q[pick_channel] <= 1'b1;
        chan_buf_q[pick_channel]  <= pick_buf;
        chan_pos_q[pick_channel]  <= pos;
      end
      anchors_q <= anchors_q + ANCHOR_COUNT_W'(pick_anchor) - ANCHOR_COUNT_W'(sts_anchor);
    end
  end

  assign anc_sts_valid = sts_anchor;
  assign anc_sts_mirror = sts.op_id[0];
  assign anc_sts_ok = sts_ok;

  // durable frontier, one page per cycle in page order
  page_no_t durable_page_q;
  page_no_t limit_q;
  buf_t front_buf;
  logic advance;
  // the frontier reads the sequence and replay fields of the page it passes
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t front;
  /* verilator lint_on UNUSEDSIGNAL */

  assign front_buf = durable_page_q[BUF_W-1:0];
  assign front = entry_q[front_buf];
  assign advance = running_q && valid_q[front_buf] && (state_q[front_buf] == PG_DONE) &&
      (front.page_no == durable_page_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      fatal_q <= 1'b0;
      issue_page_q <= '0;
      durable_page_q <= '0;
      limit_q <= page_no_t'(LOG_BUFFERS);
      durable_seq <= '0;
      durable_valid <= 1'b0;
    end else if (start) begin
      running_q <= 1'b1;
      issue_page_q <= start_page_no;
      durable_page_q <= start_page_no;
      limit_q <= start_page_no + page_no_t'(LOG_BUFFERS);
      durable_seq <= start_last_seq;
      durable_valid <= start_last_seq != '0;
    end else begin
      if (fail_valid && !rw_push) begin
        fatal_q <= 1'b1;
      end
      if (pick_new) begin
        issue_page_q <= issue_page_q + 1'b1;
      end
      if (advance) begin
        durable_page_q <= durable_page_q + 1'b1;
        limit_q <= limit_q + 1'b1;
        durable_seq <= front.last_seq;
        if (front.last_seq != '0) begin
          durable_valid <= 1'b1;
        end
      end
    end
  end

  // Pages after the frontier were first placed at or after its page's first position, or at the
  // write position when it has none yet, so no page still to become durable lies behind this one.
  logic front_issued;

  assign front_issued = valid_q[front_buf] && front.issued_once && (front.page_no == durable_page_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_index <= '0;
    end else begin
      pending_index <= front_issued ? front.first_pos.index[INDEX_W-1:0] : pos.index[INDEX_W-1:0];
    end
  end

  // each durable page, for the replay start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_valid <= 1'b0;
      front_page_no <= '0;
      front_first_seq <= '0;
      front_pos <= '0;
      front_has_segment <= 1'b0;
      front_segment <= '0;
      front_summary <= 1'b0;
    end else begin
      front_valid <= advance && !start;
      if (advance) begin
        front_page_no <= front.page_no;
        front_first_seq <= front.first_seq;
        front_pos <= front.pos;
        front_has_segment <= front.has_segment;
        front_segment <= front.segment;
        front_summary <= front.summary;
      end
    end
  end

  assign durable_page = durable_page_q;
  assign page_limit = limit_q;
  assign issue_page_no = issue_page_q;
  assign rewrites_waiting = rw_count;
  assign fatal = fatal_q;

  // table updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      state_q <= '{default: PG_WAIT};
      entry_q <= '0;
    end else if (start) begin
      valid_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (asm_valid[l]) begin
          valid_q[asm_info[l].page_no[BUF_W-1:0]] <= 1'b1;
          state_q[asm_info[l].page_no[BUF_W-1:0]] <= PG_WAIT;
          entry_q[asm_info[l].page_no[BUF_W-1:0]] <= '{
              page_no: asm_info[l].page_no,
              first_seq: asm_info[l].first_seq,
              last_seq: asm_info[l].last_seq,
              record_count: asm_info[l].record_count,
              has_segment: asm_info[l].has_segment,
              segment: asm_info[l].segment,
              summary: asm_info[l].ptype == PAGE_TYPE_W'(ppl_pkg::PG_SUMMARY),
              issued_once: 1'b0,
              rewrites: '0,
              first_pos: '0,
              pos: '0
          };
        end
      end
      if (pos_take) begin
        state_q[pick_buf] <= PG_INFLIGHT;
        entry_q[pick_buf].issued_once <= 1'b1;
        entry_q[pick_buf].pos <= pos;
        if (!entry_q[pick_buf].issued_once) begin
          entry_q[pick_buf].first_pos <= pos;
        end
      end
      if (sts_log) begin
        if (sts_ok) begin
          state_q[sts_buf] <= PG_DONE;
        end else begin
          state_q[sts_buf] <= PG_FAILED;
          entry_q[sts_buf].rewrites <= sts_rewrites + 1'b1;
        end
      end
      if (advance) begin
        valid_q[front_buf] <= 1'b0;
      end
    end
  end

  // counters and energy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_page_ok <= 1'b0;
      evt_rewrite <= 1'b0;
      nrg_page_valid <= 1'b0;
      nrg_page_records <= '0;
    end else begin
      evt_page_ok <= sts_log && sts_ok;
      evt_rewrite <= pick_rewrite;
      nrg_page_valid <= pick_new;
      nrg_page_records <= entry_q[pick_buf].record_count;
    end
  end

  a_one_log_page_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n) pos_take |-> !chan_busy_q[pick_channel]);
  a_status_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sts_log |-> chan_busy_q[sts_channel]);
  a_status_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) fop_sts_valid |-> fop_sts_last);
  a_anchor_status_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sts_anchor |-> anchors_q != '0);
  a_rewrite_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) sts_log |-> sts_rewrites <= REWRITE_LIMIT);
  a_rewrite_count :
  assert property (@(posedge clk) disable iff (!rst_n) rw_count <= RW_COUNT_W'(LOG_BUFFERS));
  a_rewrite_room :
  assert property (@(posedge clk) disable iff (!rst_n) rw_push |-> rw_in_ready);
  a_failed_page_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) sts_log |-> state_q[sts_buf] == PG_INFLIGHT);
  ppl_pkg::seq_t durable_before_q;
  logic durable_checked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      durable_before_q  <= '0;
      durable_checked_q <= 1'b0;
    end else begin
      durable_before_q  <= durable_seq;
      durable_checked_q <= running_q && !start;
    end
  end

  a_durable_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) durable_checked_q && !start |-> durable_seq >= durable_before_q);
  a_assembled_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) asm_valid[0] |-> !valid_q[asm_info[0].page_no[BUF_W-1:0]]);
  logic req_waiting;

  assign req_waiting = fop_req_valid && !fop_req_ready;

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_waiting |=> fop_req_valid && $stable(
      fop_req_data
  ));
  a_last_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_waiting |=> $stable(fop_req_last));
  a_halted :
  assert property (@(posedge clk) disable iff (!rst_n) halt |-> !pos_take && !anc_req_ready);
  a_new_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pick_new |-> entry_q[issue_buf].page_no == issue_page_q);

endmodule
