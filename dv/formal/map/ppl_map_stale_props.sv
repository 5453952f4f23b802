module ppl_map_stale_props
  import ppl_pkg::*;
#(
    parameter int unsigned WRITES_AHEAD = 16,
    localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES),
    localparam int unsigned WORD_W = $clog2(BEAT_BYTES / (ENTRY_W / 8)),
    localparam int unsigned AHEAD_W = $clog2(WRITES_AHEAD + 1),
    localparam int unsigned PTR_W = $clog2(WRITES_AHEAD)
) (
    input logic clk,
    input logic rst_n,

    // the LPA under watch and, where known, its entry at reset
    input lpa_t watched_lpa,
    input logic init_valid,
    input entry_t init_entry,
    input logic [AXI_ADDR_W-1:0] map_base,

    input logic map_req_valid,
    input logic map_req_ready,
    input map_req_t map_req,
    input logic map_rsp_valid,
    input map_rsp_t map_rsp,

    input axi_req_t dram_req,
    input axi_rsp_t dram_rsp,

    // the write buffer's record of a slot, answered two cycles after the read
    input logic dur_rd_valid,
    input slot_t dur_rd_slot,
    input logic dur_rd_superseded,

    // an op on the watched LPA is in flight, and in flight and not retiring in this cycle
    output logic watched_issued,
    output logic watched_busy,
    // the record answered in this cycle is that of the watched commit's slot
    output logic watched_record,
    // no write is waiting for its other half
    output logic pairing_idle
);

  localparam int unsigned BEAT_W = AXI_ADDR_W - BEAT_SHIFT;

  logic [BEAT_W-1:0] watched_beat;
  logic [WORD_W-1:0] watched_word;

  assign watched_beat = map_base[AXI_ADDR_W-1:BEAT_SHIFT] + BEAT_W'(watched_lpa >> WORD_W);
  assign watched_word = watched_lpa[WORD_W-1:0];

  // the op in flight on the watched LPA, from its issue to its retire
  logic issue;
  logic retire;
  logic op_valid_q;
  map_req_t op_q;
  logic op_wrote_q;

  assign issue  = map_req_valid && map_req_ready && (map_req.lpa == watched_lpa);
  assign retire = map_rsp_valid && (map_rsp.lpa == watched_lpa);

  // writes in address and data order, paired as the memory pairs them
  logic aw_take;
  logic w_take;
  logic aw_watched;
  logic w_hits;
  entry_t w_value;
  logic [AHEAD_W-1:0] aw_count_q;
  logic [AHEAD_W-1:0] w_count_q;
  logic [PTR_W-1:0] aw_read_q;
  logic [PTR_W-1:0] aw_write_q;
  logic [PTR_W-1:0] w_read_q;
  logic [PTR_W-1:0] w_write_q;
  logic aw_queue_q[WRITES_AHEAD];
  logic w_hit_queue_q[WRITES_AHEAD];
  entry_t w_value_queue_q[WRITES_AHEAD];
  logic aw_head;
  logic w_head_hit;
  entry_t w_head_value;
  logic pair;
  logic watched_write;
  entry_t written;

  assign aw_take = dram_req.aw_valid && dram_rsp.aw_ready;
  assign w_take = dram_req.w_valid && dram_rsp.w_ready;
  assign aw_watched = dram_req.aw.addr[AXI_ADDR_W-1:BEAT_SHIFT] == watched_beat;
  assign w_hits = dram_req.w.strb[watched_word*4+:4] != '0;
  assign w_value = dram_req.w.data[watched_word*ENTRY_W+:ENTRY_W];

  assign aw_head = (aw_count_q != '0) ? aw_queue_q[aw_read_q] : aw_watched;
  assign w_head_hit = (w_count_q != '0) ? w_hit_queue_q[w_read_q] : w_hits;
  assign w_head_value = (w_count_q != '0) ? w_value_queue_q[w_read_q] : w_value;
  assign pair = ((aw_count_q != '0) || aw_take) && ((w_count_q != '0) || w_take);
  assign watched_write = pair && aw_head && w_head_hit;
  assign written = w_head_value;

  // a transfer that pairs in its own cycle is not queued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      aw_read_q  <= '0;
      aw_write_q <= '0;
      w_read_q   <= '0;
      w_write_q  <= '0;
    end else begin
      aw_count_q <= aw_count_q + AHEAD_W'(aw_take) - AHEAD_W'(pair);
      w_count_q  <= w_count_q + AHEAD_W'(w_take) - AHEAD_W'(pair);
      if (aw_take && !(pair && aw_count_q == '0)) begin
        aw_write_q <= aw_write_q + 1'b1;
      end
      if (pair && aw_count_q != '0) begin
        aw_read_q <= aw_read_q + 1'b1;
      end
      if (w_take && !(pair && w_count_q == '0)) begin
        w_write_q <= w_write_q + 1'b1;
      end
      if (pair && w_count_q != '0) begin
        w_read_q <= w_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_queue_q[aw_write_q] <= aw_watched;
    end
    if (w_take) begin
      w_hit_queue_q[w_write_q]   <= w_hits;
      w_value_queue_q[w_write_q] <= w_value;
    end
  end

  // the entry as the writes so far have left it
  logic known_q;
  entry_t entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= init_valid;
      entry_q <= init_entry;
    end else if (watched_write) begin
      known_q <= 1'b1;
      entry_q <= written;
    end
  end

  // the entry before the op's own write, which a write-back after an error answer restores
  logic before_known_q;
  entry_t before_q;
  logic write_back;

  always_ff @(posedge clk) begin
    if (watched_write && op_valid_q && !op_wrote_q) begin
      before_known_q <= known_q;
      before_q <= entry_q;
    end
  end

  // A dump commit decides by the record of its slot and never writes its entry back. Where the
  // entry before the op was not known, the value written back is not checked here.
  logic dump_commit;

  assign dump_commit = op_q.op == MOP_COMMIT && op_q.src == MSRC_DUMP;
  assign write_back = op_valid_q && op_wrote_q && op_q.op != MOP_REPLAY && !dump_commit &&
      (!before_known_q || written == before_q);

  // the record of the watched commit's slot, as last answered while the commit is in flight
  logic record_ask;
  logic record_ask_q;
  logic record_due_q;
  logic record_known_q;
  logic record_superseded_q;
  logic record_known;
  logic record_superseded;

  assign record_ask = dur_rd_valid && op_valid_q && op_q.op == MOP_COMMIT &&
      dur_rd_slot == op_q.slot;
  assign watched_record = record_due_q && op_valid_q;
  assign record_known = watched_record || record_known_q;
  assign record_superseded = watched_record ? dur_rd_superseded : record_superseded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_ask_q <= 1'b0;
      record_due_q <= 1'b0;
      record_known_q <= 1'b0;
    end else begin
      record_ask_q <= record_ask && !issue;
      record_due_q <= record_ask_q && !issue;
      if (issue) begin
        record_known_q <= 1'b0;
      end else if (watched_record) begin
        record_known_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watched_record) begin
      record_superseded_q <= dur_rd_superseded;
    end
  end

  // what the op in flight may write over what the entry holds
  logic allowed;

  always_comb begin
    allowed = 1'b0;
    if (write_back) begin
      allowed = 1'b1;
    end else if (op_valid_q && !op_wrote_q) begin
      case (op_q.op)
        MOP_INSTALL: allowed = written == entry_from_tag(op_q.slot);
        MOP_TRIM: allowed = written == ENTRY_UNMAPPED;
        MOP_COMMIT:
        allowed = (written == op_q.ppa) && (dump_commit ? (record_known && !record_superseded) :
            (!known_q || entry_q == entry_from_tag(op_q.slot)));
        MOP_REMAP: allowed = (written == op_q.ppa) && (!known_q || entry_q == op_q.expected);
        MOP_REPLAY: allowed = written == op_q.ppa;
        default: allowed = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_wrote_q <= 1'b0;
    end else begin
      if (retire) begin
        op_valid_q <= 1'b0;
      end
      if (issue) begin
        op_valid_q <= 1'b1;
        op_wrote_q <= 1'b0;
      end else if (watched_write) begin
        op_wrote_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      op_q <= map_req;
    end
  end

  assign watched_issued = op_valid_q;
  assign pairing_idle = (aw_count_q == '0) && (w_count_q == '0);
  assign watched_busy = op_valid_q && !retire;

  // The watched entry changes only by an install, a trim, a commit that finds its own tag, a
  // remap that finds its expected PPA, or a replay, each writing its own value once, and then by
  // write-backs of the value that the op's own write replaced. A dump commit writes its own PPA
  // once, only after the record of its slot said not superseded, whatever the entry holds.
  a_no_stale_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) !watched_write || allowed);

  // one op at a time on the watched LPA, and every retire of it matches an issue
  a_one_op_per_lpa :
  assert property (@(posedge clk) disable iff (!rst_n) !issue || !op_valid_q || retire);
  a_retire_issued :
  assert property (@(posedge clk) disable iff (!rst_n) !retire || op_valid_q);

  // the write pairing above holds what the unit can have ahead on one channel
  a_pairing_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_count_q < AHEAD_W'(WRITES_AHEAD)) && (w_count_q < AHEAD_W'(WRITES_AHEAD)));

`ifndef FORMAL
  // the same rules as sequences, for simulation
  a_commit_finds_tag_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_write && !op_wrote_q && op_q.op == MOP_COMMIT && !dump_commit && known_q |->
      entry_q == entry_from_tag(op_q.slot));
  a_dump_commit_record_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_write && op_valid_q && dump_commit |->
      !op_wrote_q && record_known && !record_superseded);
  a_remap_finds_expected_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_write && !op_wrote_q && op_q.op == MOP_REMAP && known_q |-> entry_q == op_q.expected);
  a_write_by_op_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched_write |-> op_valid_q && (!op_wrote_q || write_back) &&
      op_q.op inside {MOP_INSTALL, MOP_TRIM, MOP_COMMIT, MOP_REMAP, MOP_REPLAY});
`endif

endmodule
