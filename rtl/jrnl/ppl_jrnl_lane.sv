module ppl_jrnl_lane
  import ppl_jrnl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter int unsigned FIFO_DEPTH = 32,
    parameter int unsigned CRC_TIMEOUT = 16
) (
    input logic clk,
    input logic rst_n,
    input ppl_pkg::unit_addr_t log_base,
    input logic [MOUNT_W-1:0] mount,

    input logic seg_open_valid,
    input buf_t seg_open_buf,
    input logic job_valid,
    input page_info_t job_info,

    input logic seg_valid,
    output logic seg_ready,
    input beat_t seg_data,
    input ppl_pkg::seq_t seg_seq,
    input logic seg_error,
    input logic seg_withdraw,

    output logic stage_rd_en,
    output logic [STAGE_ADDR_W-1:0] stage_rd_addr,
    input beat_t stage_rd_data,

    output logic sum_start,
    input logic sum_valid,
    output logic sum_ready,
    input beat_t sum_data,
    input ppl_pkg::commit_rec_t commit_rec,

    output logic burst_req,
    output logic [ppl_pkg::AXI_ADDR_W-1:0] burst_addr,
    input logic burst_gnt,
    output logic w_valid,
    input logic w_ready,
    output beat_t w_data,
    input logic b_done,

    output logic done,
    output page_info_t done_info
);

  localparam int unsigned SEG_BEATS = segment_beats(Cfg);
  localparam int unsigned SUM_BEATS = summary_beats(Cfg);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BEATS_W = BEAT_IDX_W + 1;
  localparam int unsigned BURSTS_W = BURST_IDX_W + 1;
  localparam int unsigned CRC_WAIT_W = $clog2(CRC_TIMEOUT + 1);

  typedef enum logic [2:0] {
    LANE_IDLE,
    LANE_SEGMENT,
    LANE_WAIT_JOB,
    LANE_BODY,
    LANE_WAIT_CRC,
    LANE_FLUSH,
    LANE_HALT
  } lane_e;

  typedef enum logic [1:0] {
    SRC_REGISTER,
    SRC_STAGE
  } source_e;

  lane_e state_q;
  logic job_seen_q;
  page_info_t info_q;
  logic withdrawn_q;
  page_info_t page_info;
  ppl_pkg::seq_t snap_seq_q;
  logic [ppl_pkg::AXI_ADDR_W-1:0] base_q;
  logic [BEATS_W-1:0] beat_q;
  logic [BEATS_W-1:0] body_q;
  logic [BEATS_W-1:0] body_limit;
  logic [CRC_W-1:0] crc_q;

  // beat fifo towards the write arbiter
  logic fifo_in_valid;
  logic fifo_in_ready;
  beat_t fifo_in_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  ppl_fifo #(
      .DEPTH  (FIFO_DEPTH),
      .data_t (beat_t),
      .USE_RAM(1'b1)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fifo_in_valid),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in_data),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data(w_data),
      .count(fifo_count)
  );

  // second stage: one beat per cycle into the crc and the fifo
  logic s1_valid_q;
  logic s1_last_q;
  source_e s1_source_q;
  beat_t s1_data_q;
  beat_t s1_data;
  logic space;

  assign s1_data = (s1_source_q == SRC_STAGE) ? stage_rd_data : s1_data_q;
  assign space = (FIFO_COUNT_W + 1)'(fifo_count) + (FIFO_COUNT_W + 1)'(s1_valid_q) < (FIFO_COUNT_W + 1)'(FIFO_DEPTH);

  logic crc_out_valid;
  logic [CRC_W-1:0] crc_out;

  ppl_crc32c #(
      .DATA_W(ppl_pkg::AXI_DATA_W)
  ) u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(s1_valid_q),
      .in_data(s1_data),
      .in_bytes(s1_last_q ? CRC_BYTES_W'(CRC_LAST_BYTES) : CRC_BYTES_W'(ppl_pkg::BEAT_BYTES)),
      .in_last(s1_last_q),
      .out_valid(crc_out_valid),
      .out_crc(crc_out)
  );

  // a page whose snapshot was withdrawn is written as a page without a segment
  always_comb begin
    page_info = info_q;
    page_info.has_segment = info_q.has_segment && !withdrawn_q;
  end

  // trailer
  ppl_pkg::page_trailer_t trailer;

  always_comb begin
    trailer = '0;
    trailer.magic = ppl_pkg::PAGE_MAGIC;
    trailer.ptype = page_info.ptype;
    trailer.flags[ppl_pkg::TRAILER_FLAG_SEGMENT] = page_info.has_segment;
    trailer.flags[ppl_pkg::TRAILER_FLAG_LAST_OF_DUMP] = page_info.last_of_dump;
    trailer.version = ppl_pkg::VERSION_W'(PAGE_VERSION);
    trailer.mount = mount;
    trailer.page_no = page_info.page_no;
    trailer.first_seq = page_info.first_seq;
    trailer.record_count = ppl_pkg::TRAILER_COUNT_W'(page_info.record_count);
    if (page_info.has_segment) begin
      trailer.segment = ppl_pkg::PAGE_SEGMENT_W'(page_info.segment);
      trailer.snapshot_seq = snap_seq_q;
    end
    trailer.crc = crc_q;
  end

  // body length of the page kind
  always_comb begin
    case (info_q.body)
      BODY_STAGE: body_limit = BEATS_W'((info_q.record_count + 1'b1) >> 1);
      BODY_SUMMARY: body_limit = BEATS_W'(SUM_BEATS);
      default: body_limit = BEATS_W'(1);
    endcase
  end

  // first stage: pick the source of the next beat
  logic emit;
  logic emit_last;
  source_e emit_source;
  beat_t emit_data;
  logic in_body;
  logic body_wait;

  assign in_body   = body_q < body_limit;
  assign body_wait = in_body && (info_q.body == BODY_SUMMARY) && !sum_valid;

  always_comb begin
    emit = 1'b0;
    emit_last = 1'b0;
    emit_source = SRC_REGISTER;
    emit_data = '0;
    seg_ready = 1'b0;
    sum_ready = 1'b0;
    stage_rd_en = 1'b0;
    stage_rd_addr = STAGE_ADDR_W'(body_q);
    case (state_q)
      LANE_SEGMENT: begin
        seg_ready = space || seg_error;
        emit = seg_valid && space && !seg_error;
        emit_data = seg_data;
      end
      LANE_BODY: begin
        if (beat_q == BEATS_W'(LAST_BEAT)) begin
          emit = space;
          emit_last = 1'b1;
          emit_data = beat_t'(trailer >> ppl_pkg::AXI_DATA_W);
        end else if (beat_q == BEATS_W'(TRAILER_BEAT)) begin
          emit = space;
          emit_data = beat_t'(trailer);
        end else if (in_body) begin
          emit = space && !body_wait;
          case (info_q.body)
            BODY_STAGE: begin
              emit_source = SRC_STAGE;
              stage_rd_en = emit;
            end
            BODY_SUMMARY: begin
              sum_ready = space;
              emit_data = sum_data;
            end
            default: emit_data = beat_t'(commit_rec);
          endcase
        end else begin
          emit = space;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      s1_last_q   <= 1'b0;
      s1_source_q <= SRC_REGISTER;
      s1_data_q   <= '0;
    end else begin
      s1_valid_q <= emit;
      s1_last_q  <= emit && emit_last;
      if (emit) begin
        s1_source_q <= emit_source;
        s1_data_q   <= emit_data;
      end
    end
  end

  // The final beat carries the crc, so it is held back until the crc of the beats before it returns.
  logic crc_ready_q;
  logic [CRC_WAIT_W-1:0] crc_wait_q;

  logic s1_push;

  assign s1_push = s1_valid_q && !s1_last_q;
  assign fifo_in_valid = s1_push || crc_ready_q;
  assign fifo_in_data = crc_ready_q ? beat_t'(trailer >> ppl_pkg::AXI_DATA_W) : s1_data;

  // bursts of 16 beats leave once their beats are in the fifo
  logic [ BEATS_W-1:0] unclaimed_q;
  logic [BURSTS_W-1:0] granted_q;
  logic [BURSTS_W-1:0] written_q;

  assign burst_req = (unclaimed_q >= BEATS_W'(BURST_BEATS)) && (granted_q != BURSTS_W'(PAGE_BURSTS));
  assign burst_addr = base_q + (ppl_pkg::AXI_ADDR_W'(granted_q) << $clog2(BURST_BYTES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unclaimed_q <= '0;
      granted_q   <= '0;
      written_q   <= '0;
    end else begin
      unclaimed_q <= unclaimed_q + BEATS_W'(fifo_in_valid && fifo_in_ready) - (burst_gnt ? BEATS_W'(BURST_BEATS) : '0);
      if (burst_gnt) begin
        granted_q <= granted_q + 1'b1;
      end
      if (b_done) begin
        written_q <= written_q + 1'b1;
      end
      if (done) begin
        granted_q <= '0;
        written_q <= '0;
      end
    end
  end

  // page sequence
  logic [ppl_pkg::AXI_ADDR_W-1:0] base_for;
  buf_t base_page;

  assign base_page = (state_q == LANE_IDLE && seg_open_valid) ? seg_open_buf : job_info.page_no[BUF_W-1:0];
  assign base_for = {log_base, UNIT_SHIFT'(0)} + (ppl_pkg::AXI_ADDR_W'(base_page) << PAGE_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LANE_IDLE;
      job_seen_q <= 1'b0;
      info_q <= '0;
      withdrawn_q <= 1'b0;
      snap_seq_q <= '0;
      base_q <= '0;
      beat_q <= '0;
      body_q <= '0;
      crc_q <= '0;
      crc_ready_q <= 1'b0;
      crc_wait_q <= '0;
      done <= 1'b0;
      sum_start <= 1'b0;
    end else begin
      done <= 1'b0;
      sum_start <= 1'b0;
      if (job_valid) begin
        job_seen_q <= 1'b1;
        info_q <= job_info;
      end
      if (emit) begin
        beat_q <= beat_q + 1'b1;
        if (state_q == LANE_BODY && in_body && beat_q < BEATS_W'(TRAILER_BEAT)) begin
          body_q <= body_q + 1'b1;
        end
      end
      if (crc_ready_q && fifo_in_ready) begin
        crc_ready_q <= 1'b0;
      end
      case (state_q)
        LANE_IDLE: begin
          beat_q <= '0;
          body_q <= '0;
          withdrawn_q <= 1'b0;
          if (seg_open_valid) begin
            state_q <= LANE_SEGMENT;
            base_q  <= base_for;
          end else if (job_valid) begin
            state_q <= LANE_BODY;
            base_q <= base_for;
            sum_start <= job_info.body == BODY_SUMMARY;
          end
        end
        LANE_SEGMENT: begin
          // a segment beat read with an error halts the page until reset, so it is never programmed
          if (seg_valid && seg_error) begin
            state_q <= LANE_HALT;
          end
          if (emit && beat_q == BEATS_W'(0)) begin
            snap_seq_q <= seg_seq;
          end
          if (emit && beat_q == BEATS_W'(SEG_BEATS - 1)) begin
            state_q <= (job_seen_q || job_valid) ? LANE_BODY : LANE_WAIT_JOB;
          end
          // no segment beat has come, so the records start at offset 0
          if (seg_withdraw) begin
            state_q <= (job_seen_q || job_valid) ? LANE_BODY : LANE_WAIT_JOB;
            withdrawn_q <= 1'b1;
          end
        end
        LANE_WAIT_JOB: begin
          if (job_valid) begin
            state_q <= LANE_BODY;
          end
        end
        LANE_BODY: begin
          if (emit && emit_last) begin
            state_q <= LANE_WAIT_CRC;
            crc_wait_q <= '0;
          end
        end
        LANE_WAIT_CRC: begin
          crc_wait_q <= crc_wait_q + 1'b1;
          if (crc_out_valid) begin
            crc_q <= crc_out;
            crc_ready_q <= 1'b1;
            state_q <= LANE_FLUSH;
          end
        end
        LANE_FLUSH: begin
          if (written_q == BURSTS_W'(PAGE_BURSTS)) begin
            state_q <= LANE_IDLE;
            job_seen_q <= 1'b0;
            done <= 1'b1;
          end
        end
        LANE_HALT: ;
        default:   state_q <= LANE_IDLE;
      endcase
    end
  end

  assign done_info = page_info;

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s1_push |-> fifo_in_ready && !crc_ready_q);
  a_crc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) crc_out_valid |-> state_q == LANE_WAIT_CRC);
  a_crc_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == LANE_WAIT_CRC |-> crc_wait_q < CRC_WAIT_W'(CRC_TIMEOUT));
  a_page_beats :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> beat_q < BEATS_W'(PAGE_BEATS));
  a_job_once :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !job_seen_q && (state_q inside {LANE_IDLE,
      LANE_SEGMENT, LANE_WAIT_JOB, LANE_HALT}));
  a_open_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seg_open_valid |-> state_q == LANE_IDLE);
  a_segment_page :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && state_q != LANE_IDLE |-> job_info.has_segment);
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) burst_gnt |-> burst_req);
  a_writes_granted :
  assert property (@(posedge clk) disable iff (!rst_n) b_done |-> written_q < granted_q);
  a_error_beat_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid && seg_error |-> !emit);
  a_halt_final :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == LANE_HALT |=> state_q == LANE_HALT && !done && !emit);
  a_withdraw_before_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_withdraw |-> state_q == LANE_SEGMENT && beat_q == '0 && !seg_valid);
  a_withdrawn_done_without_segment :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == LANE_FLUSH && withdrawn_q |=> !done ||
      !done_info.has_segment);
  a_seg_taken_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid && !seg_ready |=> seg_valid && $stable(
      seg_data
  ));

endmodule
