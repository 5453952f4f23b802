module ppl_map #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    parameter type slot_evt_t = ppl_pkg::slot_evt_t,
    parameter type delta_t = ppl_pkg::delta_t,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t,
    parameter int unsigned DELTA_CREDITS = 64,
    localparam int unsigned COUNT_W = ppl_pkg::HZ_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic map_req_valid,
    output logic map_req_ready,
    input map_req_t map_req,

    output axi_req_t dram_req,
    input axi_rsp_t dram_rsp,
    // the map base is 4 KiB aligned, so its low bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ppl_pkg::AXI_ADDR_W-1:0] map_base,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic dur_rd_valid,
    output ppl_pkg::slot_t dur_rd_slot,
    input ppl_pkg::entry_t dur_rd_data,
    input logic dur_rd_superseded,

    output logic frd_req_valid,
    input logic frd_req_ready,
    output logic [ppl_pkg::FL_DATA_W-1:0] frd_req_data,
    output logic frd_req_last,

    input logic frd_sts_valid,
    input logic [ppl_pkg::FL_DATA_W-1:0] frd_sts_data,
    input logic frd_sts_last,

    output logic hrd_sts_valid,
    output logic [ppl_pkg::CMD_ID_W-1:0] hrd_sts_cmd_id,
    output logic hrd_sts_ok,

    output logic map_rsp_valid,
    output map_rsp_t map_rsp,

    output logic sevt_valid,
    output slot_evt_t sevt,

    output logic   delta_valid,
    output delta_t delta,
    input  logic   delta_credit,

    output logic [ppl_map_pkg::RD_COUNT_W-1:0] rd_lookup_count,
    output logic [ppl_map_pkg::RD_COUNT_W-1:0] rd_queued_count,

    output logic rec_drop_valid,
    output logic [ppl_map_pkg::DROP_COUNT_W-1:0] rec_drop_count,
    output logic read_skip_valid,

    output logic fatal,
    output logic op_error,
    output logic [COUNT_W-1:0] inflight_count,
    output logic replay_written
);

  import ppl_pkg::*;
  import ppl_map_pkg::*;

  localparam int unsigned ENTRIES = Cfg.map_inflight;
  localparam int unsigned CREDIT_W = $clog2(DELTA_CREDITS + 1);

  if (ENTRIES < 2 || ENTRIES > (1 << HZ_W)) begin : g_entries_check
    $error("ppl_map needs between 2 and 2**HZ_W operations in flight");
  end

  typedef struct packed {
    logic [ORDER_W-1:0] order;
    map_req_t req;
  } pend_t;

  typedef struct packed {
    beat_t beat;
    word_t word;
  } read_addr_t;

  typedef struct packed {
    logic   error;
    entry_t value;
  } read_data_t;

  logic  active_q;
  logic  fatal_q;
  beat_t map_beat;

  assign map_beat = map_base[AXI_ADDR_W-1:BEAT_SHIFT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // accept
  logic [COUNT_W-1:0] inflight_q;
  logic accept;
  logic retire;
  logic early_full;
  logic a_valid_q;
  map_req_t a_req_q;
  logic [ORDER_W-1:0] accept_order_q;
  logic [ORDER_W-1:0] a_order_q;

  assign map_req_ready = active_q && (inflight_q < COUNT_W'(ENTRIES)) && !early_full;
  assign accept = map_req_valid && map_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      a_valid_q <= 1'b0;
      accept_order_q <= '0;
    end else begin
      inflight_q <= inflight_q + COUNT_W'(accept) - COUNT_W'(retire);
      a_valid_q  <= accept;
      if (accept) begin
        accept_order_q <= accept_order_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      a_req_q   <= map_req;
      a_order_q <= accept_order_q;
    end
  end

  // entry address, and the read request for every op but a replay
  logic a_reads;
  pend_t pend_in;
  read_addr_t read_addr_in;
  logic pend_in_ready;
  logic read_addr_in_ready;

  assign a_reads = a_req_q.op != MOP_REPLAY;
  assign pend_in.order = a_order_q;
  assign pend_in.req = a_req_q;
  assign read_addr_in.beat = map_beat + beat_t'(a_req_q.lpa[LPA_W-1:WORD_W]);
  assign read_addr_in.word = a_req_q.lpa[WORD_W-1:0];

  logic pend_valid;
  logic pend_pop;
  pend_t pend_head;
  logic read_addr_valid;
  logic read_addr_pop;
  read_addr_t read_addr_head;
  logic word_valid;
  word_t word_head;
  logic word_in_ready;
  logic read_data_in_valid;
  logic read_data_in_ready;
  logic read_data_valid;
  logic read_data_pop;
  read_data_t read_data_in;
  read_data_t read_data_head;

  ppl_fifo #(
      .DEPTH  (ENTRIES),
      .data_t (pend_t),
      .USE_RAM(1'b1)
  ) u_pend (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(a_valid_q),
      .in_ready(pend_in_ready),
      .in_data(pend_in),
      .out_valid(pend_valid),
      .out_ready(pend_pop),
      .out_data(pend_head),
      .count()
  );

  ppl_fifo #(
      .DEPTH (ENTRIES),
      .data_t(read_addr_t)
  ) u_read_addr (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(a_valid_q && a_reads),
      .in_ready(read_addr_in_ready),
      .in_data(read_addr_in),
      .out_valid(read_addr_valid),
      .out_ready(read_addr_pop),
      .out_data(read_addr_head),
      .count()
  );

  // word offsets of the reads in flight, in issue order
  ppl_fifo #(
      .DEPTH (ENTRIES),
      .data_t(word_t)
  ) u_read_word (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_addr_pop),
      .in_ready(word_in_ready),
      .in_data(read_addr_head.word),
      .out_valid(word_valid),
      .out_ready(read_data_in_valid),
      .out_data(word_head),
      .count()
  );

  // read response, registered before the word is picked out of the beat
  logic r_take;
  logic r_valid_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic r_error_q;

  assign r_take = dram_rsp.r_valid && active_q;
  assign read_addr_pop = read_addr_valid && dram_rsp.ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_error_q <= 1'b0;
    end else begin
      r_valid_q <= r_take;
      r_error_q <= r_take && (dram_rsp.r.resp != AXI_RESP_OKAY);
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_data_q <= dram_rsp.r.data;
    end
  end

  assign read_data_in_valid = r_valid_q;
  assign read_data_in.error = r_error_q;
  assign read_data_in.value = r_data_q[word_head*ENTRY_W+:ENTRY_W];

  ppl_fifo #(
      .DEPTH (ENTRIES),
      .data_t(read_data_t)
  ) u_read_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_data_in_valid),
      .in_ready(read_data_in_ready),
      .in_data(read_data_in),
      .out_valid(read_data_valid),
      .out_ready(read_data_pop),
      .out_data(read_data_head),
      .count()
  );

  // delta credits, taken before evaluation by every op that can log a change
  logic [CREDIT_W-1:0] credit_q;
  logic credit_take;
  logic credit_give;
  logic e0_needs_credit;
  logic e0_reads;
  logic e0_go;

  assign e0_reads = pend_head.req.op != MOP_REPLAY;
  assign e0_needs_credit = (pend_head.req.op == MOP_COMMIT) || (pend_head.req.op == MOP_REMAP) ||
      (pend_head.req.op == MOP_TRIM);
  assign e0_go = pend_valid && (!e0_reads || read_data_valid) &&
      (!e0_needs_credit || credit_q != '0);
  assign pend_pop = e0_go;
  assign read_data_pop = e0_go && e0_reads;
  assign credit_take = e0_go && e0_needs_credit;

  // read errors of every op but a dump commit, for the dump's count of errors
  logic e0_read_fault;

  assign e0_read_fault = read_data_pop && read_data_head.error &&
      !((pend_head.req.op == MOP_COMMIT) && (pend_head.req.src == MSRC_DUMP));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(DELTA_CREDITS);
    end else begin
      credit_q <= credit_q - CREDIT_W'(credit_take) + CREDIT_W'(delta_credit) +
          CREDIT_W'(credit_give);
    end
  end

  // evaluate
  logic eval_valid;
  retire_t eval_result;
  write_t eval_write;

  ppl_map_eval #(
      .map_req_t(map_req_t)
  ) u_eval (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(e0_go),
      .in_order(pend_head.order),
      .in_req(pend_head.req),
      .in_found(e0_reads ? read_data_head.value : ENTRY_UNMAPPED),
      .in_error(e0_reads && read_data_head.error),
      .in_credit(e0_needs_credit),
      .map_beat(map_beat),
      .fatal(fatal_q),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_data(dur_rd_data),
      .dur_rd_superseded(dur_rd_superseded),
      .out_valid(eval_valid),
      .out_result(eval_result),
      .out_write(eval_write)
  );

  // writes and their responses
  logic aw_valid;
  beat_t aw_beat;
  logic w_valid;
  write_data_t w_data;
  logic b_valid;
  logic b_error;
  logic b_pop;
  logic replay_taken;
  logic replay_answered;
  logic write_fault;
  retire_t head;
  logic restore_valid;
  logic restore_taken;
  beat_t restore_beat_q;
  write_data_t restore_data_q;
  logic restore_answered;
  logic restore_error;
  logic restore_done_q;
  logic restore_lost_q;
  logic op_write_fault;

  ppl_map_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .active(active_q),
      .in_valid(eval_valid && eval_result.write),
      .in_write(eval_write),
      .aw_valid(aw_valid),
      .aw_ready(dram_rsp.aw_ready),
      .aw_beat(aw_beat),
      .w_valid(w_valid),
      .w_ready(dram_rsp.w_ready),
      .w_data(w_data),
      .b_valid(dram_rsp.b_valid),
      .b_resp(dram_rsp.b.resp),
      .resp_valid(b_valid),
      .resp_error(b_error),
      .resp_pop(b_pop),
      .restore_valid(restore_valid),
      .restore_taken(restore_taken),
      .restore_beat(restore_beat_q),
      .restore_data(restore_data_q),
      .restore_answered(restore_answered),
      .restore_error(restore_error),
      .replay_taken(replay_taken),
      .replay_retire(retire && head.early),
      .replay_written(replay_answered),
      .early_full(early_full),
      .fault(write_fault),
      .op_fault(op_write_fault)
  );

  always_comb begin
    dram_req = '0;
    dram_req.ar_valid = read_addr_valid;
    dram_req.ar.addr = {read_addr_head.beat, BEAT_SHIFT'(0)};
    dram_req.ar.len = '0;
    dram_req.ar.size = AXI_SIZE_32B;
    dram_req.ar.burst = AXI_BURST_INCR;
    dram_req.r_ready = active_q;
    dram_req.aw_valid = aw_valid;
    dram_req.aw.addr = {aw_beat, BEAT_SHIFT'(0)};
    dram_req.aw.len = '0;
    dram_req.aw.size = AXI_SIZE_32B;
    dram_req.aw.burst = AXI_BURST_INCR;
    dram_req.w_valid = w_valid;
    dram_req.w.data = {(AXI_DATA_W / ENTRY_W) {w_data.value}};
    dram_req.w.strb = AXI_STRB_W'({ENTRY_BYTES{1'b1}}) << {w_data.word, ENTRY_SHIFT'(0)};
    dram_req.w.last = 1'b1;
    dram_req.b_ready = active_q;
  end

  // ops in pipeline order, waiting to retire
  logic retire_in_ready;
  logic retire_valid;

  ppl_fifo #(
      .DEPTH  (ENTRIES),
      .data_t (retire_t),
      .USE_RAM(1'b1)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(eval_valid),
      .in_ready(retire_in_ready),
      .in_data(eval_result),
      .out_valid(retire_valid),
      .out_ready(retire),
      .out_data(head),
      .count()
  );

  // Write-back of the entry that the op at the head read, once its own write was answered with an
  // error. DRAM may have performed that write, and the op must leave the map as it found it.
  // The op keeps its hazard entry until a write-back is answered OKAY, so nothing reads the entry
  // before then. After RESTORE_TRIES refused write-backs the entry is lost and the op retires.
  // A dump commit needs none, because nothing reads the map after the dump.
  logic head_dump_commit;

  assign head_dump_commit = (head.op == MOP_COMMIT) && (head.src == MSRC_DUMP);

  typedef enum logic [2:0] {
    RESTORE_IDLE,
    RESTORE_ADDR,
    RESTORE_SEND,
    RESTORE_WAIT,
    RESTORE_DONE
  } restore_state_e;

  restore_state_e restore_state_q;
  logic [RESTORE_TRY_W-1:0] restore_sent_q;
  logic restore_start;
  logic [LPA_W-WORD_W-1:0] restore_row_q;
  beat_t restore_base_q;

  assign restore_start = retire_valid && head.write && !head.early && !head_dump_commit &&
      b_valid && b_error && (restore_state_q == RESTORE_IDLE);
  assign restore_valid = restore_state_q == RESTORE_SEND;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_state_q <= RESTORE_IDLE;
      restore_sent_q  <= '0;
      restore_done_q  <= 1'b0;
      restore_lost_q  <= 1'b0;
    end else begin
      case (restore_state_q)
        RESTORE_IDLE: begin
          restore_sent_q <= '0;
          if (restore_start) begin
            restore_state_q <= RESTORE_ADDR;
          end
        end
        RESTORE_ADDR: begin
          restore_state_q <= RESTORE_SEND;
        end
        RESTORE_SEND: begin
          if (restore_taken) begin
            restore_state_q <= RESTORE_WAIT;
            restore_sent_q  <= restore_sent_q + 1'b1;
          end
        end
        RESTORE_WAIT: begin
          if (restore_answered) begin
            if (!restore_error) begin
              restore_state_q <= RESTORE_DONE;
              restore_done_q  <= 1'b1;
            end else if (restore_sent_q == RESTORE_TRY_W'(RESTORE_TRIES)) begin
              restore_state_q <= RESTORE_DONE;
              restore_done_q  <= 1'b1;
              restore_lost_q  <= 1'b1;
            end else begin
              restore_state_q <= RESTORE_SEND;
            end
          end
        end
        RESTORE_DONE: begin
          if (retire) begin
            restore_state_q <= RESTORE_IDLE;
            restore_done_q  <= 1'b0;
            restore_lost_q  <= 1'b0;
          end
        end
        default: begin
          restore_state_q <= RESTORE_IDLE;
          restore_done_q  <= 1'b0;
          restore_lost_q  <= 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    // The beat is added a cycle later from registers only, so the write-back puts no adder on the
    // map base input, whose late arrival already limits the read address.
    restore_base_q <= map_beat;
    if (restore_start) begin
      restore_row_q <= head.lpa[LPA_W-1:WORD_W];
      restore_data_q.word <= head.lpa[WORD_W-1:0];
      restore_data_q.value <= head.found;
    end
    if (restore_state_q == RESTORE_ADDR) begin
      restore_beat_q <= restore_base_q + beat_t'(restore_row_q);
    end
  end

  // retire
  logic frd_in_ready;
  logic frd_push;
  logic frd_queued;
  logic retire_error;
  logic delta_out;
  logic sevt_out;
  logic [ORDER_W-1:0] retire_order_q;

  assign retire = retire_valid && (!head.flash_read || frd_in_ready) &&
      (head.early ? replay_taken :
       (!head.write || (b_valid && (!b_error || restore_done_q || head_dump_commit))));
  assign b_pop = retire && head.write && !head.early;
  // An op whose write went out before the fatal has changed its entry, so its own response decides.
  // Dropping it would leave a tag in the map for a slot the write buffer never holds. A dump
  // commit keeps its outcome whatever DRAM answers.
  assign retire_error = head.error || (head.write ? (!head.early && b_error && !head_dump_commit) :
      (fatal_q && head.src != MSRC_DUMP));
  assign delta_out = !retire_error && head.delta_valid;
  assign sevt_out = retire_error ? (head.op == MOP_INSTALL || head.op == MOP_COMMIT) :
      head.sevt_valid;
  assign frd_push = retire && head.flash_read && !retire_error;
  assign credit_give = retire && head.credit && !delta_out;

  // A commit that ends in error leaves its slot live, and the dump's commit of the slot brings the
  // record, so only its credit returns.
  logic drop_out;

  assign drop_out = credit_give && !(retire_error && head.op == MOP_COMMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_rsp_valid <= 1'b0;
      sevt_valid <= 1'b0;
      delta_valid <= 1'b0;
      rec_drop_valid <= 1'b0;
      read_skip_valid <= 1'b0;
      retire_order_q <= '0;
      fatal_q <= 1'b0;
      op_error <= 1'b0;
      rd_lookup_count <= '0;
      rd_queued_count <= '0;
    end else begin
      map_rsp_valid <= retire;
      sevt_valid <= retire && sevt_out;
      delta_valid <= retire && delta_out;
      rec_drop_valid <= drop_out;
      read_skip_valid <= retire && head.src == MSRC_HOST && head.op == MOP_LOOKUP && !frd_push;
      if (retire) begin
        retire_order_q <= retire_order_q + 1'b1;
      end
      if ((r_take && dram_rsp.r.resp != AXI_RESP_OKAY) || write_fault) begin
        fatal_q <= 1'b1;
      end
      // A refused write-back repeats the error already seen at its entry, so only the answers to
      // op reads and writes are reported.
      op_error <= e0_read_fault || op_write_fault;
      rd_lookup_count <= rd_lookup_count + RD_COUNT_W'(frd_push);
      rd_queued_count <= rd_queued_count + RD_COUNT_W'(frd_queued);
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      map_rsp <= '0;
      map_rsp.op <= head.op;
      map_rsp.src <= head.src;
      map_rsp.hz <= head.hz;
      map_rsp.lpa <= head.lpa;
      map_rsp.slot <= head.slot;
      map_rsp.gc_slot <= head.gc_slot;
      map_rsp.found <= head.found;
      map_rsp.applied <= head.applied && !retire_error;
      map_rsp.error <= retire_error;
      map_rsp.cmd_id <= head.cmd_id;
      map_rsp.trim_last <= head.trim_last;

      sevt <= '0;
      sevt.kind <= retire_error ? SEV_ERROR : head.sevt_kind;
      sevt.slot <= retire_error ? head.slot : head.sevt_slot;
      sevt.lpa <= head.lpa;
      sevt.durable <= head.found;
      sevt.inherit <= !retire_error && head.sevt_inherit;
      sevt.superseded <= (!retire_error && head.sevt_inherit) ? entry_slot(head.found) : '0;

      delta <= '0;
      delta.reason <= head.delta_reason;
      delta.lpa <= head.lpa;
      delta.old_entry <= head.delta_old;
      delta.new_entry <= head.delta_new;
    end
  end

  ppl_map_frd u_frd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(frd_push),
      .in_ready(frd_in_ready),
      .in_cmd_id(head.cmd_id),
      .in_ppa(entry_ppa(head.found)),
      .in_dest(head.dest),
      .frd_req_valid(frd_req_valid),
      .frd_req_ready(frd_req_ready),
      .frd_req_data(frd_req_data),
      .frd_req_last(frd_req_last),
      .queued(frd_queued),
      .frd_sts_valid(frd_sts_valid),
      .frd_sts_data(frd_sts_data),
      .frd_sts_last(frd_sts_last),
      .hrd_sts_valid(hrd_sts_valid),
      .hrd_sts_cmd_id(hrd_sts_cmd_id),
      .hrd_sts_ok(hrd_sts_ok)
  );

  // A replay dropped after the fatal writes nothing, so it is counted as answered here, which lets
  // recovery's count of replays issued and answered meet. A pulse that meets a write response waits.
  logic replay_dropped;
  logic [COUNT_W-1:0] drops_owed_q;

  assign replay_dropped = retire && (head.op == MOP_REPLAY) && !head.write;
  assign replay_written = replay_answered || (drops_owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_owed_q <= '0;
    end else begin
      drops_owed_q <= drops_owed_q + COUNT_W'(replay_dropped) -
          COUNT_W'(!replay_answered && (drops_owed_q != '0));
    end
  end

  // expected records not produced
  assign rec_drop_count = DROP_COUNT_W'(1);
  assign fatal = fatal_q;
  assign inflight_count = inflight_q;

  // queue capacity
  a_pend_room :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid_q |-> pend_in_ready);
  a_read_addr_room :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid_q && a_reads |-> read_addr_in_ready);
  a_word_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_addr_pop |-> word_in_ready);
  a_read_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_data_in_valid |-> read_data_in_ready);
  a_read_matched :
  assert property (@(posedge clk) disable iff (!rst_n) read_data_in_valid |-> word_valid);
  a_retire_room :
  assert property (@(posedge clk) disable iff (!rst_n) eval_valid |-> retire_in_ready);
  a_drops_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drops_owed_q <= COUNT_W'(ENTRIES));
  a_drop_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) replay_dropped |-> fatal_q);
  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q <= COUNT_W'(ENTRIES));
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CREDIT_W'(DELTA_CREDITS));

  // handshakes
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_req.ar_valid && !dram_rsp.ar_ready |=> dram_req.ar_valid && $stable(
      dram_req.ar
  ));
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_req.aw_valid && !dram_rsp.aw_ready |=> dram_req.aw_valid && $stable(
      dram_req.aw
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_req.w_valid && !dram_rsp.w_ready |=> dram_req.w_valid && $stable(
      dram_req.w
  ));
  a_map_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_req_valid && !map_req_ready |=> map_req_valid && $stable(
      map_req
  ));
  a_no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !map_req_ready && !dram_req.ar_valid && !dram_req.aw_valid && !dram_req.w_valid &&
      !dram_req.r_ready && !dram_req.b_ready);

  // write-back
  a_restore_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_state_q != RESTORE_IDLE |->
      retire_valid && head.write && !head.early && b_valid && b_error);
  a_restore_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) restore_start |-> fatal_q);
  a_restore_before_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire && head.write && !head.early && !head_dump_commit && b_error |-> restore_done_q);
  a_dump_commit_no_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_state_q != RESTORE_IDLE |-> !head_dump_commit);
  a_dump_commit_kept :
  assert property (@(posedge clk) disable iff (!rst_n) retire && head_dump_commit |-> !retire_error);
  a_restore_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_taken |-> restore_sent_q < RESTORE_TRY_W'(RESTORE_TRIES));
  a_error_retire_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) retire && retire_error |-> fatal_q);
  a_restore_lost_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire && restore_lost_q |-> retire_error && !delta_out && !frd_push);

  // order
  a_retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> head.order == retire_order_q);
  a_delta_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n) retire && delta_out |-> head.credit);
  a_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> dram_rsp.r.last);

endmodule
