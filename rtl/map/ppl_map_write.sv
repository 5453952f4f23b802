module ppl_map_write #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned ENTRIES = Cfg.map_inflight,
    localparam int unsigned EARLY_MAX = 2 * ENTRIES,
    localparam int unsigned EARLY_W = $clog2(EARLY_MAX + ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic active,

    input logic in_valid,
    input ppl_map_pkg::write_t in_write,

    output logic aw_valid,
    input logic aw_ready,
    output ppl_map_pkg::beat_t aw_beat,
    output logic w_valid,
    input logic w_ready,
    output ppl_map_pkg::write_data_t w_data,
    input logic b_valid,
    input logic [ppl_map_pkg::AXI_RESP_W-1:0] b_resp,

    output logic resp_valid,
    output logic resp_error,
    input  logic resp_pop,

    input logic restore_valid,
    output logic restore_taken,
    input ppl_map_pkg::beat_t restore_beat,
    input ppl_map_pkg::write_data_t restore_data,
    output logic restore_answered,
    output logic restore_error,

    output logic replay_taken,
    input  logic replay_retire,
    output logic replay_written,
    output logic early_full,
    output logic fault,
    output logic op_fault
);

  import ppl_pkg::*;
  import ppl_map_pkg::*;

  localparam int unsigned UNACKED_DEPTH = EARLY_MAX + 2 * ENTRIES;
  // The interconnect takes write data a cycle after its address, so a data beat waits two cycles
  // here. Two entries would then halve the write rate.
  localparam int unsigned CHANNEL_DEPTH = 4;
  localparam int unsigned PAIR_DEPTH = 2 * CHANNEL_DEPTH;
  localparam int unsigned AHEAD_W = $clog2(PAIR_DEPTH + 1);
  localparam int unsigned OWED_W = $clog2(ENTRIES + 2);
  localparam int unsigned KIND_COUNT_W = $clog2(UNACKED_DEPTH + 1);

  // write queue, split onto the address and data channels
  logic in_ready;
  logic write_valid;
  write_t write_head;
  logic write_pop;
  logic aw_in_ready;
  logic w_in_ready;
  logic pair_in_ready;
  logic channel_room;
  logic channel_push;
  beat_t channel_beat;
  write_data_t channel_data;

  // A write-back goes ahead of the queue. The queue holds writes of later ops only, and the
  // hazard tracker keeps those on other LPAs, so their entries never overlap it.
  assign channel_room = aw_in_ready && w_in_ready && pair_in_ready;
  assign restore_taken = restore_valid && channel_room;
  assign write_pop = write_valid && channel_room && !restore_valid;
  assign channel_push = write_pop || restore_taken;
  assign channel_beat = restore_valid ? restore_beat : write_head.beat;
  assign channel_data = restore_valid ? restore_data : write_head.data;

  ppl_fifo #(
      .DEPTH  (ENTRIES),
      .data_t (write_t),
      .USE_RAM(1'b1)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_write),
      .out_valid(write_valid),
      .out_ready(write_pop),
      .out_data(write_head),
      .count()
  );

  ppl_fifo #(
      .DEPTH (CHANNEL_DEPTH),
      .data_t(beat_t)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(channel_push),
      .in_ready(aw_in_ready),
      .in_data(channel_beat),
      .out_valid(aw_valid),
      .out_ready(aw_ready),
      .out_data(aw_beat),
      .count()
  );

  ppl_fifo #(
      .DEPTH (CHANNEL_DEPTH),
      .data_t(write_data_t)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(channel_push),
      .in_ready(w_in_ready),
      .in_data(channel_data),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data(w_data),
      .count()
  );

  // A replay retires once its address and data have both been taken, so it holds its
  // hazard entry for a few cycles rather than a DRAM round trip. Nothing reads the map
  // during replay, so no read can pass it. Its response is still counted, in order.
  logic aw_take;
  logic w_take;
  logic b_take;
  logic [AHEAD_W-1:0] aw_ahead_q;
  logic [AHEAD_W-1:0] w_ahead_q;
  logic pair;
  logic pair_valid;
  logic pair_early;
  logic kind_in_ready;
  logic kind_valid;
  logic kind_early;
  logic kind_dump_commit;
  logic [KIND_COUNT_W-1:0] kind_count;
  logic kind_pop;
  logic [EARLY_W-1:0] taken_q;
  logic [EARLY_W-1:0] early_q;

  assign aw_take = aw_valid && aw_ready;
  assign w_take = w_valid && w_ready;
  assign b_take = b_valid && active;
  assign pair = (aw_ahead_q != '0 || aw_take) && (w_ahead_q != '0 || w_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= '0;
      w_ahead_q  <= '0;
    end else begin
      aw_ahead_q <= aw_ahead_q + AHEAD_W'(aw_take) - AHEAD_W'(pair);
      w_ahead_q  <= w_ahead_q + AHEAD_W'(w_take) - AHEAD_W'(pair);
    end
  end

  ppl_fifo #(
      .DEPTH (PAIR_DEPTH),
      .data_t(logic)
  ) u_pair (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(channel_push),
      .in_ready(pair_in_ready),
      .in_data(write_head.early && !restore_valid),
      .out_valid(pair_valid),
      .out_ready(pair),
      .out_data(pair_early),
      .count()
  );

  ppl_fifo #(
      .DEPTH (UNACKED_DEPTH),
      .data_t(logic [1:0])
  ) u_kind (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(write_pop),
      .in_ready(kind_in_ready),
      .in_data({write_head.early, write_head.dump_commit}),
      .out_valid(kind_valid),
      .out_ready(kind_pop),
      .out_data({kind_early, kind_dump_commit}),
      .count(kind_count)
  );

  // The write-back takes no place among the kinds. At most one is outstanding, so it counts the
  // responses owed ahead of it instead, which keeps u_kind two bits wide.
  logic restore_owed_q;
  logic [KIND_COUNT_W-1:0] restore_ahead_q;
  logic restore_answer;

  assign restore_answer = b_take && restore_owed_q && (restore_ahead_q == '0);
  assign kind_pop = b_take && !restore_answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_owed_q  <= 1'b0;
      restore_ahead_q <= '0;
    end else if (restore_taken) begin
      restore_owed_q  <= 1'b1;
      restore_ahead_q <= kind_count - KIND_COUNT_W'(kind_pop);
    end else begin
      if (restore_answer) begin
        restore_owed_q <= 1'b0;
      end
      if (kind_pop && restore_owed_q) begin
        restore_ahead_q <= restore_ahead_q - 1'b1;
      end
    end
  end

  // replays whose write was taken, waiting to retire and waiting for a response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      early_q <= '0;
    end else begin
      taken_q <= taken_q + EARLY_W'(pair && pair_early) - EARLY_W'(replay_retire);
      early_q <= early_q + EARLY_W'(pair && pair_early) - EARLY_W'(kind_pop && kind_early);
    end
  end

  assign replay_taken = taken_q != '0;
  assign replay_written = kind_pop && kind_early;
  assign early_full = early_q >= EARLY_W'(EARLY_MAX);

  // write responses of ops still waiting to retire, in issue order
  logic b_in_ready;

  ppl_fifo #(
      .DEPTH (ENTRIES),
      .data_t(logic)
  ) u_b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(kind_pop && !kind_early),
      .in_ready(b_in_ready),
      .in_data(b_resp != AXI_RESP_OKAY),
      .out_valid(resp_valid),
      .out_ready(resp_pop),
      .out_data(resp_error),
      .count()
  );

  assign fault = b_take && (b_resp != AXI_RESP_OKAY);
  assign op_fault = fault && !restore_answer && !kind_dump_commit;

  // write-back response, registered towards the retire stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_answered <= 1'b0;
      restore_error <= 1'b0;
    end else begin
      restore_answered <= restore_answer;
      restore_error <= restore_answer && (b_resp != AXI_RESP_OKAY);
    end
  end

  // Op writes owed a response. A write-back is issued only for the op at the retire head, after
  // that op's own write was answered, so op writes and the write-back together never exceed the
  // ops in flight, and u_b and u_kind keep the depths they had without write-backs.
  logic [OWED_W-1:0] op_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_owed_q <= '0;
    end else begin
      op_owed_q <= op_owed_q + OWED_W'(write_pop && !write_head.early) -
          OWED_W'(kind_pop && !kind_early);
    end
  end

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);
  a_b_room :
  assert property (@(posedge clk) disable iff (!rst_n) kind_pop && !kind_early |-> b_in_ready);
  a_restore_single :
  assert property (@(posedge clk) disable iff (!rst_n) restore_taken |-> !restore_owed_q);
  a_restore_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_owed_q |-> restore_ahead_q <= kind_count);
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_owed_q + OWED_W'(restore_owed_q) <= OWED_W'(ENTRIES));
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) kind_pop |-> kind_valid);
  a_kind_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_pop |-> kind_in_ready);
  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_ahead_q <= AHEAD_W'(PAIR_DEPTH) && w_ahead_q <= AHEAD_W'(PAIR_DEPTH));
  a_pair_known :
  assert property (@(posedge clk) disable iff (!rst_n) pair |-> pair_valid);
  a_early_bound :
  assert property (@(posedge clk) disable iff (!rst_n) early_q <= EARLY_W'(EARLY_MAX + ENTRIES));
  a_replay_written_expected :
  assert property (@(posedge clk) disable iff (!rst_n) replay_written |-> early_q != '0);
  a_replay_taken :
  assert property (@(posedge clk) disable iff (!rst_n) replay_retire |-> replay_taken);
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_beat
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ));

endmodule
