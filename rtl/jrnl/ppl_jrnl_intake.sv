module ppl_jrnl_intake
  import ppl_jrnl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type delta_t = ppl_pkg::delta_t,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t,
    parameter int unsigned DELTA_CREDITS = 64,
    localparam int unsigned CREDIT_W = $clog2(DELTA_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input ppl_pkg::seq_t start_seq,
    input ppl_pkg::seq_t start_last_seq,

    input logic delta_valid,
    input delta_t delta,
    output logic delta_credit,
    input logic bevt_valid,
    output logic bevt_ready,
    input blk_evt_t bevt,

    input logic open_valid,
    input logic open_bank,
    input logic open_seg,
    input logic switch_page,

    output count_t count,
    output logic full,
    output logic seg_fits,
    output logic rec_taken,
    output ppl_pkg::seq_t next_seq,
    output ppl_pkg::seq_t last_seq,
    output ppl_pkg::seq_t open_first_seq,
    output ppl_pkg::seq_t open_prev_last_seq,
    output logic closed_valid,
    output count_t closed_count,
    output ppl_pkg::seq_t closed_first_seq,
    output ppl_pkg::seq_t closed_last_seq,

    output logic stage_wr_en,
    output logic stage_wr_bank,
    output logic [STAGE_ADDR_W-1:0] stage_wr_addr,
    output beat_t stage_wr_data,

    output logic evt_bad_valid,
    output logic [ppl_pkg::SB_W-1:0] evt_bad_sb,
    output logic [ppl_pkg::DIE_W-1:0] evt_bad_die,
    output logic nrg_rec_valid
);

  localparam count_t FULL_CAP = count_t'(FULL_RECORDS);
  localparam count_t SEG_CAP = count_t'(segment_records(Cfg));
  localparam int unsigned ROOM_W = COUNT_W + 1;

  // record formats
  function automatic record_t delta_record(delta_t value, logic [ppl_pkg::SEQ_LOW_W-1:0] seq_low);
    ppl_pkg::rec_delta_t rec;
    rec = '0;
    rec.rtype = ppl_pkg::REC_MAP_DELTA;
    rec.reason = ppl_pkg::REC_REASON_W'(value.reason);
    rec.lpa = ppl_pkg::REC_LPA_W'(value.lpa);
    rec.old_entry = value.old_entry;
    rec.new_entry = value.new_entry;
    rec.seq_low = seq_low;
    return record_t'(rec);
  endfunction

  function automatic record_t block_record(blk_evt_t value, logic [ppl_pkg::SEQ_LOW_W-1:0] seq_low);
    ppl_pkg::rec_block_t rec;
    rec = '0;
    rec.rtype = value.rtype;
    rec.sb = ppl_pkg::REC_SB_W'(value.sb);
    rec.seq_low = seq_low;
    case (value.rtype)
      ppl_pkg::REC_SB_OPEN: begin
        rec.stream = ppl_pkg::REC_BYTE_W'(value.stream);
        rec.mode   = ppl_pkg::REC_BYTE_W'(value.slc);
      end
      ppl_pkg::REC_SB_ERASED: rec.count = ppl_pkg::REC_COUNT_W'(value.count);
      ppl_pkg::REC_DIE_BAD: rec.die = ppl_pkg::REC_BYTE_W'(value.die);
      default: ;
    endcase
    return record_t'(rec);
  endfunction

  // delta input register and credits
  logic dq_valid_q;
  delta_t dq_q;
  logic [CREDIT_W-1:0] outstanding_q;
  logic credit_q;
  count_t count_q;
  count_t cap;
  logic take_bevt;
  logic take;
  count_t count_next;
  logic [ROOM_W-1:0] used_after;
  logic [ROOM_W-1:0] used_now;
  logic bevt_room;
  logic give;

  assign cap = open_seg ? SEG_CAP : FULL_CAP;
  assign used_now = ROOM_W'(count_q) + ROOM_W'(dq_valid_q) + ROOM_W'(outstanding_q);
  assign bevt_room = open_valid && !dq_valid_q && (used_now < ROOM_W'(cap));
  assign bevt_ready = bevt_room;
  assign take_bevt = bevt_valid && bevt_room;
  assign take = open_valid && (dq_valid_q || take_bevt);
  assign count_next = switch_page ? '0 : count_q + count_t'(take);

  // Credits owed to the map go back while the page has room. A waiting block event holds them back,
  // so the map's deltas leave a free cycle for it.
  assign used_after = ROOM_W'(count_q) + ROOM_W'(take) + ROOM_W'(outstanding_q);
  assign give = open_valid && !switch_page && !(bevt_valid && !take_bevt) && (used_after < ROOM_W'(cap)) &&
      (outstanding_q < CREDIT_W'(DELTA_CREDITS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_valid_q <= 1'b0;
      dq_q <= '0;
      outstanding_q <= CREDIT_W'(DELTA_CREDITS);
      credit_q <= 1'b0;
      count_q <= '0;
    end else begin
      dq_valid_q <= delta_valid;
      if (delta_valid) begin
        dq_q <= delta;
      end
      outstanding_q <= outstanding_q - CREDIT_W'(delta_valid) + CREDIT_W'(give);
      credit_q <= give;
      count_q <= count_next;
    end
  end

  assign delta_credit = credit_q;
  assign count = count_q;
  assign full = count_q == cap;
  // two places of margin cover a block event and a credit given in the cycle of the attach
  assign seg_fits = (used_now + ROOM_W'(2)) <= ROOM_W'(SEG_CAP);

  // numbering
  ppl_pkg::seq_t seq_value;
  ppl_pkg::seq_t seq_value_next;
  ppl_pkg::seq_t last_seq_q;
  ppl_pkg::seq_t first_seq_q;
  ppl_pkg::seq_t prev_last_q;
  record_t record;

  ppl_jrnl_counter #(
      .WIDTH(ppl_pkg::SEQ_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .load(start),
      .load_value(start_seq),
      .increment(take),
      .value(seq_value),
      .value_next(seq_value_next)
  );

  assign record = dq_valid_q ? delta_record(
      dq_q, seq_value[ppl_pkg::SEQ_LOW_W-1:0]
  ) : block_record(
      bevt, seq_value[ppl_pkg::SEQ_LOW_W-1:0]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq_q  <= '0;
      first_seq_q <= '0;
      prev_last_q <= '0;
    end else if (start) begin
      last_seq_q  <= start_last_seq;
      first_seq_q <= start_seq;
      prev_last_q <= start_last_seq;
    end else begin
      if (take) begin
        last_seq_q <= seq_value;
      end
      if (switch_page) begin
        first_seq_q <= seq_value_next;
        prev_last_q <= take ? seq_value : last_seq_q;
      end
    end
  end

  assign next_seq = seq_value;
  assign last_seq = last_seq_q;
  assign open_first_seq = first_seq_q;
  assign open_prev_last_seq = prev_last_q;
  assign rec_taken = take;

  // closing summary, one cycle after the switch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_valid <= 1'b0;
      closed_count <= '0;
      closed_first_seq <= '0;
      closed_last_seq <= '0;
    end else begin
      closed_valid <= switch_page;
      if (switch_page) begin
        closed_count <= count_q + count_t'(take);
        closed_first_seq <= first_seq_q;
        closed_last_seq <= take ? seq_value : last_seq_q;
      end
    end
  end

  // Records pair up into staging words. An odd record waits in the pair register, and a page that
  // closes on an odd count writes it out in the next cycle with a zero upper half.
  record_t pair_q;
  logic pair_bank_q;
  logic flush_q;
  logic [STAGE_ADDR_W-1:0] flush_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '0;
      pair_bank_q <= 1'b0;
      flush_q <= 1'b0;
      flush_addr_q <= '0;
    end else begin
      if (take && !count_q[0]) begin
        pair_q <= record;
        pair_bank_q <= open_bank;
      end
      flush_q <= switch_page && (count_q[0] ^ take);
      flush_addr_q <= STAGE_ADDR_W'(count_q >> 1);
    end
  end

  always_comb begin
    stage_wr_en   = 1'b0;
    stage_wr_bank = open_bank;
    stage_wr_addr = STAGE_ADDR_W'(count_q >> 1);
    stage_wr_data = {record, pair_q};
    if (flush_q) begin
      stage_wr_en   = 1'b1;
      stage_wr_bank = pair_bank_q;
      stage_wr_addr = flush_addr_q;
      stage_wr_data = {record_t'(0), pair_q};
    end else if (take && count_q[0]) begin
      stage_wr_en = 1'b1;
    end
  end

  // block events seen on the way in
  assign evt_bad_valid = take_bevt && (bevt.rtype == ppl_pkg::REC_DIE_BAD);
  assign evt_bad_sb = bevt.sb;
  assign evt_bad_die = bevt.die;
  assign nrg_rec_valid = take_bevt;

  a_bevt_held :
  assert property (@(posedge clk) disable iff (!rst_n) bevt_valid && !bevt_ready |=> bevt_valid && $stable(
      bevt
  ));
  a_delta_against_credit :
  assert property (@(posedge clk) disable iff (!rst_n) delta_valid |-> outstanding_q != '0);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= CREDIT_W'(DELTA_CREDITS));
  a_delta_has_page :
  assert property (@(posedge clk) disable iff (!rst_n) dq_valid_q |-> open_valid);
  a_count_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) used_now <= ROOM_W'(cap));
  a_sequence_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> seq_value == last_seq_q + 1'b1);
  a_flush_not_with_odd_write :
  assert property (@(posedge clk) disable iff (!rst_n) flush_q |-> !(take && count_q[0]));

endmodule
