module ppl_jrnl_snap
  import ppl_jrnl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type axi_ax_t = ppl_pkg::axi_ax_t,
    parameter type axi_r_t = ppl_pkg::axi_r_t,
    parameter int unsigned READ_DEPTH = 128,
    parameter int unsigned DUR_LATENCY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [ppl_pkg::AXI_ADDR_W-1:0] map_base,
    input ppl_pkg::seq_t next_seq,

    input logic start_valid,
    input logic [ppl_pkg::SEG_W-1:0] start_seg,
    input logic start_lane,
    input logic stop,
    output logic busy,
    output logic withdraw,
    output logic evt_snapshot,

    output logic lock_req_valid,
    output logic [ppl_pkg::SEG_W-1:0] lock_req_seg,
    input logic lock_granted,
    output logic lock_release,

    output logic snap_dur_rd_valid,
    output ppl_pkg::slot_t snap_dur_rd_slot,
    input ppl_pkg::entry_t snap_dur_rd_data,

    output logic ar_valid,
    input logic ar_ready,
    output axi_ax_t ar,
    input logic r_valid,
    output logic r_ready,
    // reads return in order on the one id, so the id and the last flag are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input axi_r_t r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic dram_error,

    output logic out_valid,
    input logic out_ready,
    output beat_t out_data,
    output logic out_lane,
    output ppl_pkg::seq_t out_seq,
    output logic out_error
);

  localparam int unsigned ENTRIES_PER_BEAT = ppl_pkg::AXI_DATA_W / ppl_pkg::ENTRY_W;
  localparam int unsigned SEG_BEATS = segment_beats(Cfg);
  localparam int unsigned SEG_BEAT_W = $clog2(SEG_BEATS + 1);
  localparam int unsigned SEGMENTS = segment_count(Cfg);
  localparam int unsigned LAST_ENTRIES = last_segment_entries(Cfg);
  localparam int unsigned LAST_REAL_BEATS = (LAST_ENTRIES + ENTRIES_PER_BEAT - 1) / ENTRIES_PER_BEAT;
  localparam int unsigned LAST_BEAT_ENTRIES = LAST_ENTRIES - (LAST_REAL_BEATS - 1) * ENTRIES_PER_BEAT;
  localparam int unsigned SEG_SHIFT = $clog2(Cfg.segment_entries * (ppl_pkg::ENTRY_W / 8));
  localparam int unsigned BURST_SHIFT = $clog2(BURST_BYTES);
  localparam int unsigned READ_COUNT_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned DUR_W = $clog2(ENTRIES_PER_BEAT);

  if (Cfg.segment_entries != 2 ** $clog2(Cfg.segment_entries)) begin : g_seg_check
    $error("segment entries must be a power of two");
  end

  typedef enum logic [2:0] {
    SNAP_IDLE,
    SNAP_LOCK,
    SNAP_READ,
    SNAP_TAIL,
    SNAP_FAILED
  } snap_e;

  typedef struct packed {
    logic  error;
    beat_t data;
  } read_beat_t;

  snap_e state_q;
  logic [ppl_pkg::SEG_W-1:0] seg_q;
  logic lane_q;
  logic last_seg_q;
  ppl_pkg::seq_t seq_q;
  logic granted_q;
  logic [SEG_BEAT_W-1:0] real_beats;

  assign real_beats = last_seg_q ? SEG_BEAT_W'(LAST_REAL_BEATS) : SEG_BEAT_W'(SEG_BEATS);

  // reads of the segment, in bursts that stay within the read buffer
  logic [ppl_pkg::AXI_ADDR_W-1:0] read_addr_q;
  logic [SEG_BEAT_W-1:0] issued_q;
  logic [SEG_BEAT_W-1:0] received_q;
  logic [READ_COUNT_W-1:0] reserved_q;
  logic [SEG_BEAT_W-1:0] remaining;
  logic [BURST_LEN_W-1:0] burst_len;
  logic ar_fire;
  logic r_fire;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  read_beat_t fifo_out_data;
  logic [READ_COUNT_W-1:0] fifo_count;
  logic read_error;
  logic error_seen_q;

  assign remaining = real_beats - issued_q;
  assign burst_len = (32'(remaining) >= BURST_BEATS) ? BURST_LEN_W'(BURST_BEATS) : BURST_LEN_W'(remaining);
  assign ar_valid = (state_q == SNAP_READ) && !error_seen_q && (issued_q != real_beats) &&
      ((READ_COUNT_W + 1)'(reserved_q) + (READ_COUNT_W + 1)'(burst_len) <= (READ_COUNT_W + 1)'(READ_DEPTH));
  assign ar_fire = ar_valid && ar_ready;
  assign r_ready = 1'b1;
  assign r_fire = r_valid && r_ready;

  always_comb begin
    ar = '0;
    ar.addr = read_addr_q;
    ar.len = AXI_LEN_W'(burst_len - 1'b1);
    ar.size = ppl_pkg::AXI_SIZE_32B;
    ar.burst = ppl_pkg::AXI_BURST_INCR;
  end

  // An error beat travels with its flag and ends the snapshot, so no page ever holds its data.
  read_beat_t read_beat;

  assign read_error = r.resp != ppl_pkg::AXI_RESP_OKAY;
  assign read_beat  = '{error: read_error, data: r.data};

  ppl_fifo #(
      .DEPTH  (READ_DEPTH),
      .data_t (read_beat_t),
      .USE_RAM(1'b1)
  ) u_read_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(r_fire),
      .in_ready(fifo_in_ready),
      .in_data(read_beat),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data(fifo_out_data),
      .count(fifo_count)
  );

  assign dram_error = r_fire && read_error;

  // translation: every tag in the held beat is looked up, one per cycle
  logic held_q;
  logic held_error_q;
  beat_t held_data_q;
  logic [ENTRIES_PER_BEAT-1:0] held_tags_q;
  logic [SEG_BEAT_W-1:0] held_index_q;
  logic [DUR_LATENCY-1:0] pipe_valid_q;
  logic [DUR_LATENCY-1:0][DUR_W-1:0] pipe_entry_q;
  logic [DUR_W-1:0] pick;
  logic pick_valid;
  logic held_done;
  logic held_leave;
  logic load_real;
  logic load_tail;
  logic load;
  logic [SEG_BEAT_W-1:0] load_index_q;
  logic load_error;
  beat_t load_data;
  logic [ENTRIES_PER_BEAT-1:0] load_tags;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int e = ENTRIES_PER_BEAT - 1; e >= 0; e--) begin
      if (held_tags_q[e]) begin
        pick_valid = 1'b1;
        pick = DUR_W'(e);
      end
    end
  end

  assign held_done = held_q && !pick_valid && (pipe_valid_q == '0);
  assign held_leave = held_done && out_ready;
  assign load_real = (state_q inside {SNAP_LOCK, SNAP_READ, SNAP_TAIL}) && (load_index_q < real_beats) &&
      fifo_out_valid;
  assign load_tail = (state_q == SNAP_TAIL) && (load_index_q >= real_beats) && (load_index_q != SEG_BEAT_W'(SEG_BEATS));
  assign load = (!held_q || (held_leave && !held_error_q)) && (load_real || load_tail);
  assign fifo_out_ready = (load && load_real) || ((state_q == SNAP_FAILED) && fifo_out_valid);
  assign load_error = load_real && fifo_out_data.error;

  // entries past the last LPA read as unmapped
  always_comb begin
    load_data = load_real ? fifo_out_data.data : '1;
    load_tags = '0;
    for (int e = 0; e < ENTRIES_PER_BEAT; e++) begin
      if (last_seg_q && (load_index_q == SEG_BEAT_W'(LAST_REAL_BEATS - 1)) && (e >= LAST_BEAT_ENTRIES)) begin
        load_data[e*ppl_pkg::ENTRY_W+:ppl_pkg::ENTRY_W] = ppl_pkg::ENTRY_UNMAPPED;
      end
      load_tags[e] = load_real && !load_error &&
          ppl_pkg::entry_is_tag(load_data[e*ppl_pkg::ENTRY_W+:ppl_pkg::ENTRY_W]);
    end
  end

  assign snap_dur_rd_valid = held_q && pick_valid;
  assign snap_dur_rd_slot = ppl_pkg::entry_slot(
      held_data_q[pick*ppl_pkg::ENTRY_W+:ppl_pkg::ENTRY_W]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      held_error_q <= 1'b0;
      held_data_q <= '0;
      held_tags_q <= '0;
      held_index_q <= '0;
      pipe_valid_q <= '0;
      pipe_entry_q <= '0;
      load_index_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[DUR_LATENCY-2:0], snap_dur_rd_valid};
      pipe_entry_q <= {pipe_entry_q[DUR_LATENCY-2:0], pick};
      if (snap_dur_rd_valid) begin
        held_tags_q[pick] <= 1'b0;
      end
      if (pipe_valid_q[DUR_LATENCY-1]) begin
        held_data_q[pipe_entry_q[DUR_LATENCY-1]*ppl_pkg::ENTRY_W+:ppl_pkg::ENTRY_W] <= snap_dur_rd_data;
      end
      if (held_leave) begin
        held_q <= 1'b0;
      end
      if (load) begin
        held_q <= 1'b1;
        held_error_q <= load_error;
        held_data_q <= load_data;
        held_tags_q <= load_tags;
        held_index_q <= load_index_q;
        load_index_q <= load_index_q + 1'b1;
      end
      if (start_valid) begin
        load_index_q <= '0;
      end
    end
  end

  assign out_valid = held_done;
  assign out_data  = held_data_q;
  assign out_lane  = lane_q;
  assign out_seq   = seq_q;
  assign out_error = held_error_q;

  // control
  logic last_real_out;

  assign last_real_out = held_leave && (held_index_q == real_beats - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SNAP_IDLE;
      seg_q <= '0;
      lane_q <= 1'b0;
      last_seg_q <= 1'b0;
      seq_q <= '0;
      granted_q <= 1'b0;
      read_addr_q <= '0;
      issued_q <= '0;
      received_q <= '0;
      reserved_q <= '0;
      lock_release <= 1'b0;
      withdraw <= 1'b0;
      evt_snapshot <= 1'b0;
      error_seen_q <= 1'b0;
    end else begin
      granted_q <= lock_granted;
      lock_release <= 1'b0;
      withdraw <= 1'b0;
      evt_snapshot <= 1'b0;
      reserved_q <= reserved_q + (ar_fire ? READ_COUNT_W'(burst_len) : '0) - READ_COUNT_W'(fifo_out_ready);
      if (ar_fire) begin
        issued_q <= issued_q + SEG_BEAT_W'(burst_len);
        read_addr_q <= read_addr_q + ppl_pkg::AXI_ADDR_W'(BURST_BYTES);
      end
      if (r_fire) begin
        received_q <= received_q + 1'b1;
      end
      if (dram_error) begin
        error_seen_q <= 1'b1;
      end
      case (state_q)
        SNAP_IDLE: begin
          if (start_valid) begin
            state_q <= SNAP_LOCK;
            seg_q <= start_seg;
            lane_q <= start_lane;
            last_seg_q <= start_seg == ppl_pkg::SEG_W'(SEGMENTS - 1);
            read_addr_q <= map_base + (ppl_pkg::AXI_ADDR_W'(start_seg) << SEG_SHIFT);
            issued_q <= '0;
            received_q <= '0;
          end
        end
        SNAP_LOCK: begin
          // The snapshot sequence is the next one numbered once the segment is quiet. A stopped
          // snapshot still waits for the grant, since the hazard tracker cannot take back a request,
          // and then releases the lock without reading, so its page is written without a segment.
          if (granted_q && lock_granted) begin
            if (stop) begin
              state_q <= SNAP_IDLE;
              lock_release <= 1'b1;
              withdraw <= 1'b1;
            end else begin
              state_q <= SNAP_READ;
              seq_q   <= next_seq;
            end
          end
        end
        SNAP_READ: begin
          // the lock is freed for the dump's commits, and the failed state holds off every later snapshot
          if (held_leave && held_error_q) begin
            state_q <= SNAP_FAILED;
            lock_release <= 1'b1;
          end else if (last_real_out) begin
            lock_release <= 1'b1;
            if (real_beats == SEG_BEAT_W'(SEG_BEATS)) begin
              state_q <= SNAP_IDLE;
              evt_snapshot <= 1'b1;
            end else begin
              state_q <= SNAP_TAIL;
            end
          end
        end
        SNAP_TAIL: begin
          if (held_leave && (held_index_q == SEG_BEAT_W'(SEG_BEATS - 1))) begin
            state_q <= SNAP_IDLE;
            evt_snapshot <= 1'b1;
          end
        end
        SNAP_FAILED: ;
        default: state_q <= SNAP_IDLE;
      endcase
    end
  end

  assign busy = state_q != SNAP_IDLE;
  assign lock_req_valid = (state_q == SNAP_LOCK) && !granted_q;
  assign lock_req_seg = seg_q;

  a_read_space :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> fifo_in_ready);
  a_reads_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> state_q inside {SNAP_READ, SNAP_TAIL, SNAP_FAILED});
  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= READ_COUNT_W'(READ_DEPTH));
  a_fifo_covered :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= reserved_q);
  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid |-> (ar.addr[BURST_SHIFT-1:0] == '0) && (ar.len < AXI_LEN_W'(BURST_BEATS)));
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ));
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  a_lookup_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) snap_dur_rd_valid |-> lock_granted);
  a_release_held_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lock_release |-> lock_granted);
  a_no_extra_read :
  assert property (@(posedge clk) disable iff (!rst_n) received_q <= issued_q);
  a_error_not_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n) held_q && held_error_q |-> held_tags_q == '0);
  a_error_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_error |-> state_q == SNAP_READ);
  a_no_reads_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) error_seen_q |-> !ar_valid);
  a_failed_final :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SNAP_FAILED |=> state_q == SNAP_FAILED && !out_valid);
  a_stopped_unread :
  assert property (@(posedge clk) disable iff (!rst_n) stop && state_q == SNAP_LOCK |=> state_q != SNAP_READ);
  a_withdraw_unread :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |-> issued_q == '0 && received_q == '0);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> state_q == SNAP_IDLE);

endmodule
