module ppl_rcv_check
  import ppl_rcv_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter int unsigned BURSTS_IN_FLIGHT = 12,
    parameter int unsigned PAGES_HELD = 8,
    parameter int unsigned WRITE_DEPTH = 4,
    parameter int unsigned PAGES_AHEAD = 4
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic stop,
    input ppl_pkg::unit_addr_t stage_base,

    // head of the chosen pages
    input logic fetch_valid,
    input fetch_entry_t fetch_entry,
    input logic fetch_ok,
    output logic [FETCH_SLOT_W-1:0] next_offset,
    input logic next_valid,
    input fetch_entry_t next_entry,
    input logic next_ok,
    output logic check_done,
    output logic check_pass,

    // page reads from the staging region
    output logic ar_valid,
    input logic ar_ready,
    output logic [ppl_pkg::AXI_ADDR_W-1:0] ar_addr,
    output logic [7:0] ar_len,
    input logic r_valid,
    output logic r_ready,
    input logic [ppl_pkg::AXI_DATA_W-1:0] r_data,
    input logic r_last,
    input logic r_error,

    // staging SRAM, write side, yielding to the reads of the apply stage
    output logic stage_wr_en,
    output logic stage_wr_bank,
    output logic [PAGE_BEAT_W-1:0] stage_wr_addr,
    output logic [ppl_pkg::AXI_DATA_W-1:0] stage_wr_data,
    input logic stage_rd_en,
    input logic stage_rd_bank,

    // checked pages in log order, and the oldest beat the apply stage still needs
    output logic page_valid,
    output checked_page_t page,
    input logic page_done,
    input logic hold_valid,
    input ring_pos_t hold_pos,

    output logic dram_error,
    output logic quiet
);

  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURSTS = PAGE_BEATS / BURST_BEATS;
  localparam int unsigned BURST_W = $clog2(BURSTS + 1);
  localparam int unsigned FLIGHT_W = $clog2(BURSTS_IN_FLIGHT + 1);
  localparam int unsigned SEG_BEATS = segment_beats(Cfg);
  localparam int unsigned SEG_RECORDS = (TRAILER_BEAT - SEG_BEATS) * RECORDS_PER_BEAT;
  localparam int unsigned FULL_RECORDS = TRAILER_BEAT * RECORDS_PER_BEAT;
  localparam int unsigned HELD_W = $clog2(PAGES_HELD);
  localparam int unsigned HELD_COUNT_W = $clog2(PAGES_HELD + 1);
  localparam ring_pos_t RING_BEATS = ring_pos_t'(2 * PAGE_BEATS);
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h82F6_3B78;
  localparam int unsigned ADVANCES = PAGE_BEAT_W + 1;
  localparam int unsigned ADVANCES_PER_STEP = 3;
  localparam int unsigned ADVANCE_STEPS = (ADVANCES + ADVANCES_PER_STEP - 1) / ADVANCES_PER_STEP;
  localparam int unsigned STEP_W = $clog2(ADVANCE_STEPS + 1);

  localparam int unsigned AHEAD_W = $clog2(PAGES_AHEAD);
  localparam int unsigned AHEAD_COUNT_W = $clog2(PAGES_AHEAD + 1);

  if (PAGES_HELD != (1 << HELD_W) || PAGES_AHEAD != (1 << AHEAD_W)) begin : g_held_check
    $error("the pages held and the pages ahead must be powers of two");
  end

  typedef logic [PAGE_BEAT_W:0] used_t;

  // a streamed beat on its way into the ring
  typedef struct packed {
    logic [RING_W-2:0] pos;
    logic [ppl_pkg::AXI_DATA_W-1:0] data;
  } stage_write_t;

  typedef enum logic [2:0] {
    CK_IDLE,
    CK_SIZE,
    CK_STREAM,
    CK_CRC,
    CK_DRAIN,
    CK_FLUSH
  } check_state_e;

  check_state_e state_q;
  // the epoch and position of a page belong to the reader
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_entry_t entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  used_t used_q;
  ring_pos_t write_pos_q;

  // beats read: the content from beat 0, then the two trailer beats
  used_t content_size;
  used_t content_q;
  logic [PAGE_BEAT_W-1:0] gap_q;
  logic [ppl_pkg::AXI_ADDR_W-1:0] slot_addr_q;

  // The bursts of the next chosen pages are issued once every burst of the page before them is,
  // so the DRAM round trip is spent while earlier pages stream. Their beats wait on the read
  // channel until the check of the page before them has ended.
  logic ahead_take;
  logic ahead_size_q;
  fetch_entry_t ahead_entry_q[PAGES_AHEAD];
  used_t ahead_used_q[PAGES_AHEAD];
  logic [AHEAD_W-1:0] ahead_head_q;
  logic [AHEAD_COUNT_W-1:0] ahead_count_q;
  logic [AHEAD_W-1:0] ahead_tail;
  logic from_ahead_q;
  used_t ahead_content;

  assign ahead_tail  = ahead_head_q + AHEAD_W'(ahead_count_q);
  assign next_offset = FETCH_SLOT_W'(ahead_count_q) + 1'b1;

  // burst issue of the page in check or of the last page taken after it
  used_t issue_content_q;
  used_t issue_used_q;
  logic [BURST_W-1:0] issue_bursts_q;
  logic [ppl_pkg::AXI_ADDR_W-1:0] issue_addr_q;
  ring_pos_t issue_base_q;
  logic issue_open_q;
  logic issue_done;

  // checked pages in the ring, oldest first
  ring_pos_t tail_q;
  logic [HELD_W-1:0] held_head_q;
  logic [HELD_COUNT_W-1:0] held_count_q;
  logic [HELD_W-1:0] held_tail;
  checked_page_t info_q[PAGES_HELD];
  ring_pos_t live_pos;

  assign held_tail = held_head_q + HELD_W'(held_count_q);
  assign live_pos = hold_valid ? hold_pos : (held_count_q != '0) ? info_q[held_head_q].base : tail_q;

  // burst reads of the slot, a bounded number ahead of the data, each only once the beats it
  // stores are free in the ring
  logic [BURST_W-1:0] issued_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic ar_valid_q;
  logic [ppl_pkg::AXI_ADDR_W-1:0] ar_addr_q;
  logic [7:0] ar_len_q;
  logic [PAGE_BEAT_W-1:0] beat_q;
  logic r_fire;
  logic r_take;
  logic ar_fire;
  logic take;
  logic stopped_q;
  logic trailer_burst;
  used_t burst_first;
  used_t burst_end;
  ring_pos_t burst_room;
  logic burst_free;

  // The next burst is planned a cycle ahead of its request, so that its size and the ring room stay
  // off the request's enable. A plan made in a cycle that changed the issue state is not used, and
  // the apply stage only frees beats, so the room at the request is never smaller than planned.
  logic plan_stale_q;
  logic plan_free_q;
  logic [ppl_pkg::AXI_ADDR_W-1:0] plan_addr_q;
  logic [7:0] plan_len_q;

  assign take = (state_q == CK_IDLE) && fetch_valid && !check_done && !stop && !clear &&
      (32'(held_count_q) < PAGES_HELD);
  assign issue_done = issued_q > issue_bursts_q;
  // Every page in check has its place among the held pages, so a page never waits for one with
  // beats of later pages on the read channel. The DRAM read channel is shared, and the map reads
  // that the apply stage waits for could otherwise queue behind those beats.
  assign ahead_take = ((state_q == CK_STREAM) || (state_q == CK_CRC)) && !ahead_size_q &&
      (32'(ahead_count_q) < PAGES_AHEAD) &&
      (32'(held_count_q) + 32'(ahead_count_q) + 2 <= PAGES_HELD) && issue_open_q && issue_done &&
      !ar_valid_q && next_valid && next_ok && !stop && !stopped_q;
  assign ahead_content = (ahead_used_q[ahead_tail-1'b1] < used_t'(TRAILER_BEAT)) ?
      ahead_used_q[ahead_tail-1'b1] : used_t'(TRAILER_BEAT);
  assign ar_valid = ar_valid_q;
  assign ar_fire = ar_valid_q && ar_ready;
  assign ar_addr = ar_addr_q;
  assign content_size = (used_q < used_t'(TRAILER_BEAT)) ? used_q : used_t'(TRAILER_BEAT);
  assign ar_len = ar_len_q;

  assign trailer_burst = issued_q == issue_bursts_q;
  assign burst_first = trailer_burst ? used_t'(TRAILER_BEAT) : used_t'({issued_q, 4'b0});
  assign burst_end = (burst_first + used_t'(BURST_BEATS) < issue_content_q) ?
      burst_first + used_t'(BURST_BEATS) : issue_content_q;
  assign burst_room = issue_base_q + ring_pos_t'(burst_end) - live_pos;
  assign burst_free = trailer_burst || (burst_room <= RING_BEATS);

  // beats past the part the apply stage reads are checked and dropped
  logic write_in_ready;
  logic write_valid;
  logic write_pop;
  logic store_beat;
  stage_write_t write_in;
  stage_write_t write_head;

  // the trailer beats are never stored, as a page that needs them fails its record limit
  assign store_beat = used_t'(beat_q) < content_q;
  assign r_ready = ((state_q == CK_STREAM) && write_in_ready) || (state_q == CK_FLUSH);
  assign r_fire = r_valid && r_ready;
  assign r_take = r_fire && (state_q == CK_STREAM);
  assign write_in = '{pos: write_pos_q[RING_W-2:0], data: r_data};

  ppl_fifo #(
      .DEPTH (WRITE_DEPTH),
      .data_t(stage_write_t)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(r_take && store_beat),
      .in_ready(write_in_ready),
      .in_data(write_in),
      .out_valid(write_valid),
      .out_ready(write_pop),
      .out_data(write_head),
      .count()
  );

  // a bank takes one access a cycle, and the apply stage's read goes first
  assign write_pop = write_valid &&
      !(stage_rd_en && (stage_rd_bank == write_head.pos[PAGE_BEAT_W]));
  assign stage_wr_en = write_pop;
  assign stage_wr_bank = write_head.pos[PAGE_BEAT_W];
  assign stage_wr_addr = write_head.pos[PAGE_BEAT_W-1:0];
  assign stage_wr_data = write_head.data;

  // record sequence check: seq_low of record i is the low half of first_seq plus i
  logic [RECORD_COUNT_W-1:0] record_q;
  logic [15:0] expect_q;
  logic in_records;
  logic [RECORD_COUNT_W-1:0] limit;
  logic [PAGE_BEAT_W-1:0] record_beat;
  // only the sequence field of a record is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::rec_delta_t low_record;
  ppl_pkg::rec_delta_t high_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sequence_bad;

  assign record_beat = entry_q.info.segment ? PAGE_BEAT_W'(SEG_BEATS) : '0;
  assign in_records = (entry_q.info.ptype == 2'(ppl_pkg::PG_LOG)) && (beat_q >= record_beat) &&
      (32'(beat_q) < TRAILER_BEAT);
  assign limit = entry_q.info.segment ? RECORD_COUNT_W'(SEG_RECORDS) :
      RECORD_COUNT_W'(FULL_RECORDS);
  assign low_record = ppl_pkg::rec_delta_t'(r_data[ppl_pkg::RECORD_W-1:0]);
  assign high_record = ppl_pkg::rec_delta_t'(r_data[ppl_pkg::AXI_DATA_W-1:ppl_pkg::RECORD_W]);
  assign sequence_bad = r_take && in_records &&
      (((record_q < entry_q.info.record_count) && (low_record.seq_low != expect_q)) ||
       ((record_q + 1'b1 < entry_q.info.record_count) && (high_record.seq_low != expect_q + 1'b1)));

  // crc over bytes 0 to 65,531, as two messages: the content, then the trailer
  logic last_beat;
  logic content_last;
  logic crc_valid;
  logic [CRC_W-1:0] crc;
  logic [CRC_W-1:0] crc_q;
  logic [1:0] crc_owed_q;
  logic content_owed_q;
  logic trailer_crc_q;
  logic [CRC_W-1:0] trailer_part_q;

  assign last_beat = 32'(beat_q) == PAGE_BEATS - 1;
  assign content_last = used_t'(beat_q) + 1'b1 == content_q;

  ppl_crc32c #(
      .DATA_W(ppl_pkg::AXI_DATA_W)
  ) u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(r_take),
      .in_data(r_data),
      .in_bytes(last_beat ? CRC_BYTES_W'(CRC_LAST_BYTES) : CRC_BYTES_W'(ppl_pkg::BEAT_BYTES)),
      .in_last(last_beat || content_last),
      .out_valid(crc_valid),
      .out_crc(crc)
  );

  // The beats between the content and the trailer are not read. The writer leaves them zero, so
  // the register after the content is advanced over them by constant matrices, one for each bit of
  // the beat count, and then over the trailer's 60 bytes. The trailer's own crc from the initial
  // value is corrected by that advance, less the advance of the initial value.
  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_matrix_t;
  typedef crc_matrix_t [ADVANCES-1:0] advance_table_t;

  function automatic logic [CRC_W-1:0] zero_bit(logic [CRC_W-1:0] value);
    return (value >> 1) ^ (value[0] ? CRC_POLY : '0);
  endfunction

  // row j lists the register bits that feed bit j
  function automatic crc_matrix_t zero_bits(int unsigned bits);
    crc_matrix_t rows;
    logic [CRC_W-1:0] column;
    rows = '0;
    for (int j = 0; j < CRC_W; j++) begin
      column = '0;
      column[j] = 1'b1;
      for (int unsigned n = 0; n < bits; n++) begin
        column = zero_bit(column);
      end
      for (int k = 0; k < CRC_W; k++) begin
        rows[k][j] = column[k];
      end
    end
    return rows;
  endfunction

  function automatic crc_matrix_t square(crc_matrix_t rows);
    crc_matrix_t result;
    for (int k = 0; k < CRC_W; k++) begin
      for (int j = 0; j < CRC_W; j++) begin
        result[k][j] = 1'b0;
        for (int i = 0; i < CRC_W; i++) begin
          result[k][j] = result[k][j] ^ (rows[k][i] & rows[i][j]);
        end
      end
    end
    return result;
  endfunction

  // 1, 2, 4 ... 1,024 zero beats, then the trailer
  function automatic advance_table_t advance_table();
    advance_table_t table_rows;
    table_rows[0] = zero_bits(ppl_pkg::AXI_DATA_W);
    for (int i = 1; i < PAGE_BEAT_W; i++) begin
      table_rows[i] = square(table_rows[i-1]);
    end
    table_rows[PAGE_BEAT_W] = zero_bits(8 * (ppl_pkg::BEAT_BYTES + CRC_LAST_BYTES));
    return table_rows;
  endfunction

  function automatic logic [CRC_W-1:0] apply_rows(crc_matrix_t rows, logic [CRC_W-1:0] value);
    logic [CRC_W-1:0] result;
    for (int j = 0; j < CRC_W; j++) begin
      result[j] = ^(rows[j] & value);
    end
    return result;
  endfunction

  localparam advance_table_t ADVANCE_ROWS = advance_table();
  localparam logic [CRC_W-1:0] TRAILER_INIT = apply_rows(ADVANCE_ROWS[PAGE_BEAT_W], '1);

  // three matrices a step
  logic [STEP_W-1:0] step_q;
  logic [CRC_W-1:0] advance_q;
  logic [ADVANCES-1:0] advance_use;
  logic [CRC_W-1:0] advanced;
  logic advance_done;

  assign advance_use  = {1'b1, gap_q};
  assign advance_done = step_q == STEP_W'(ADVANCE_STEPS);

  always_comb begin
    advanced = advance_q;
    for (int s = 0; s < ADVANCE_STEPS; s++) begin
      if (step_q == STEP_W'(s)) begin
        for (int m = s * ADVANCES_PER_STEP; m < (s + 1) * ADVANCES_PER_STEP; m++) begin
          if ((m < ADVANCES) && advance_use[m]) begin
            advanced = apply_rows(ADVANCE_ROWS[m], advanced);
          end
        end
      end
    end
  end

  // trailer as streamed, against the trailer of the probe
  // the snapshot sequence and reserved fields are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::page_trailer_t trailer_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fields_bad_q;
  logic error_q;
  logic trailer_ok;
  logic pass;
  logic finish;
  logic accept;
  logic ahead_pop;

  assign trailer_ok = (trailer_q.magic == ppl_pkg::PAGE_MAGIC) &&
      (trailer_q.version == PAGE_VERSION) && (trailer_q.ptype[7:2] == '0) &&
      (trailer_q.ptype[1:0] == entry_q.info.ptype) && (trailer_q.page_no == entry_q.info.page_no) &&
      (trailer_q.mount == entry_q.info.mount) &&
      (trailer_q.first_seq[15:0] == entry_q.info.seq_low) &&
      (trailer_q.record_count == entry_q.info.record_count) &&
      (trailer_q.flags[ppl_pkg::TRAILER_FLAG_SEGMENT] == entry_q.info.segment) &&
      (entry_q.info.record_count <= limit);
  assign pass = !fields_bad_q && !error_q && trailer_ok && (crc_q == trailer_q.crc);

  // a page is handed on once its last stored beat is in the SRAM, and a stopped one once no
  // crc of it is owed
  assign finish = (state_q == CK_DRAIN) && !write_valid && (crc_owed_q == '0);
  assign accept = finish && pass && !stop && !stopped_q;
  assign ahead_pop = accept && (ahead_count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CK_IDLE;
      entry_q <= '0;
      used_q <= '0;
      content_q <= '0;
      gap_q <= '0;
      slot_addr_q <= '0;
      write_pos_q <= '0;
      tail_q <= '0;
      held_head_q <= '0;
      held_count_q <= '0;
      ahead_size_q <= 1'b0;
      ahead_head_q <= '0;
      ahead_count_q <= '0;
      from_ahead_q <= 1'b0;
      issue_content_q <= '0;
      issue_used_q <= '0;
      issue_bursts_q <= '0;
      issue_addr_q <= '0;
      issue_base_q <= '0;
      issue_open_q <= 1'b0;
      issued_q <= '0;
      flight_q <= '0;
      ar_valid_q <= 1'b0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      plan_stale_q <= 1'b1;
      plan_free_q <= 1'b0;
      plan_addr_q <= '0;
      plan_len_q <= '0;
      beat_q <= '0;
      record_q <= '0;
      expect_q <= '0;
      trailer_q <= '0;
      crc_q <= '0;
      crc_owed_q <= '0;
      content_owed_q <= 1'b0;
      trailer_crc_q <= 1'b0;
      trailer_part_q <= '0;
      step_q <= '0;
      advance_q <= '0;
      fields_bad_q <= 1'b0;
      error_q <= 1'b0;
      stopped_q <= 1'b0;
      check_done <= 1'b0;
      check_pass <= 1'b0;
      dram_error <= 1'b0;
    end else begin
      check_done <= 1'b0;
      check_pass <= 1'b0;

      // content bursts end at the content, and the last one reads the trailer beats alone
      if (ar_fire) begin
        ar_valid_q <= 1'b0;
        issued_q   <= issued_q + 1'b1;
      end else if (issue_open_q && (state_q != CK_FLUSH) && !ar_valid_q && !stop && !stopped_q &&
                   !issue_done && (32'(flight_q) < BURSTS_IN_FLIGHT) && !plan_stale_q &&
                   plan_free_q) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= plan_addr_q;
        ar_len_q   <= plan_len_q;
      end
      plan_stale_q <= ar_fire || ahead_size_q || ((state_q == CK_SIZE) && !from_ahead_q);
      plan_free_q <= burst_free;
      plan_addr_q <= issue_addr_q + ppl_pkg::AXI_ADDR_W'({burst_first, 5'b0});
      plan_len_q <= trailer_burst ? 8'(PAGE_BEATS - TRAILER_BEAT - 1) :
          8'(burst_end - burst_first - 1'b1);
      flight_q <= flight_q + FLIGHT_W'(ar_fire) - FLIGHT_W'(r_fire && r_last);

      // a page taken ahead is sized in the next cycle and placed after the last one in the ring
      ahead_size_q <= ahead_take;
      ahead_count_q <= ahead_count_q + AHEAD_COUNT_W'(ahead_take) - AHEAD_COUNT_W'(ahead_pop);
      if (ahead_pop) begin
        ahead_head_q <= ahead_head_q + 1'b1;
      end
      if (ahead_size_q) begin
        issue_content_q <= ahead_content;
        issue_bursts_q <= BURST_W'((ahead_content + used_t'(BURST_BEATS - 1)) >> 4);
        issue_addr_q <= {
          stage_base +
              ppl_pkg::unit_addr_t'({ahead_entry_q[ahead_tail-1'b1].slot, ppl_pkg::UNIT_W'(0)}),
          12'b0
        };
        issue_base_q <= issue_base_q + ring_pos_t'(issue_used_q);
        issue_used_q <= ahead_used_q[ahead_tail-1'b1];
        issued_q <= '0;
      end

      if (r_take) begin
        beat_q <= content_last ? PAGE_BEAT_W'(TRAILER_BEAT) : beat_q + 1'b1;
        write_pos_q <= write_pos_q + 1'b1;
        if (in_records) begin
          record_q <= record_q + RECORD_COUNT_W'(RECORDS_PER_BEAT);
          expect_q <= expect_q + 16'(RECORDS_PER_BEAT);
        end
        if (sequence_bad) begin
          fields_bad_q <= 1'b1;
        end
        if (r_error) begin
          error_q <= 1'b1;
        end
        if (32'(beat_q) == TRAILER_BEAT) begin
          trailer_q[ppl_pkg::AXI_DATA_W-1:0] <= r_data;
        end
        if (last_beat) begin
          trailer_q[2*ppl_pkg::AXI_DATA_W-1:ppl_pkg::AXI_DATA_W] <= r_data;
        end
      end
      if (r_fire && r_error) begin
        dram_error <= 1'b1;
      end

      // the content's crc comes first and starts the advance
      crc_owed_q <= crc_owed_q + 2'(r_take && (last_beat || content_last)) - 2'(crc_valid);
      if (crc_valid && content_owed_q) begin
        content_owed_q <= 1'b0;
        advance_q <= ~crc;
        step_q <= '0;
      end else if (crc_valid) begin
        trailer_crc_q  <= 1'b1;
        trailer_part_q <= crc;
      end
      if (!(crc_valid && content_owed_q) && !content_owed_q && !advance_done) begin
        advance_q <= advanced;
        step_q <= step_q + 1'b1;
      end

      held_count_q <= held_count_q + HELD_COUNT_W'(accept) -
          HELD_COUNT_W'(page_done && (held_count_q != '0));
      if (page_done && (held_count_q != '0)) begin
        held_head_q <= held_head_q + 1'b1;
      end

      // checked pages are dropped by a stop, so none is applied after the mount ends
      if (stop) begin
        held_count_q <= '0;
      end

      case (state_q)
        CK_IDLE: begin
          issue_open_q <= 1'b0;
          if (clear) begin
            ahead_count_q <= '0;
            tail_q <= '0;
            held_head_q <= '0;
            held_count_q <= '0;
            dram_error <= 1'b0;
          end else if (take && !fetch_ok) begin
            check_done <= 1'b1;
          end else if (take) begin
            state_q <= CK_SIZE;
            entry_q <= fetch_entry;
            used_q <= used_beats(
                Cfg, fetch_entry.info.ptype, fetch_entry.info.segment, fetch_entry.info.record_count
            );
            slot_addr_q <= {
              stage_base + ppl_pkg::unit_addr_t'({fetch_entry.slot, ppl_pkg::UNIT_W'(0)}), 12'b0
            };
            write_pos_q <= tail_q;
            record_q <= '0;
            expect_q <= fetch_entry.info.seq_low;
            fields_bad_q <= 1'b0;
            error_q <= 1'b0;
            stopped_q <= 1'b0;
          end
        end

        // the read is sized from the probed trailer, which the streamed one must match
        CK_SIZE: begin
          content_q <= content_size;
          gap_q <= PAGE_BEAT_W'(used_t'(TRAILER_BEAT) - content_size);
          beat_q <= (used_q == '0) ? PAGE_BEAT_W'(TRAILER_BEAT) : '0;
          content_owed_q <= used_q != '0;
          trailer_crc_q <= 1'b0;
          advance_q <= '1;
          step_q <= '0;
          state_q <= CK_STREAM;
          from_ahead_q <= 1'b0;
          if (!from_ahead_q) begin
            issue_content_q <= content_size;
            issue_bursts_q <= BURST_W'((content_size + used_t'(BURST_BEATS - 1)) >> 4);
            issue_addr_q <= slot_addr_q;
            issue_base_q <= tail_q;
            issue_used_q <= used_q;
            issue_open_q <= 1'b1;
            issued_q <= '0;
          end
          if (stop) begin
            state_q   <= CK_DRAIN;
            stopped_q <= 1'b1;
          end
        end

        // a stop lets the bursts already asked for land, and ends without a result
        CK_STREAM: begin
          if (stop) begin
            stopped_q <= 1'b1;
          end
          if ((stop || stopped_q) && !ar_valid_q && (flight_q == '0)) begin
            state_q   <= CK_DRAIN;
            stopped_q <= 1'b1;
          end else if (r_take && last_beat) begin
            state_q <= CK_CRC;
          end
        end

        CK_CRC: begin
          if (stop) begin
            stopped_q <= 1'b1;
          end
          if (trailer_crc_q && advance_done) begin
            state_q <= CK_DRAIN;
            crc_q   <= advance_q ^ trailer_part_q ^ TRAILER_INIT;
          end
        end

        // an accepted page hands over to the page after it, whose bursts may already be out,
        // and any other end drops that page's beats
        CK_DRAIN: begin
          if (stop) begin
            stopped_q <= 1'b1;
          end
          if (finish) begin
            check_done <= !stop && !stopped_q;
            check_pass <= accept;
            if (accept) begin
              tail_q <= tail_q + ring_pos_t'(used_q);
            end
            if (ahead_pop) begin
              state_q <= CK_SIZE;
              from_ahead_q <= 1'b1;
              entry_q <= ahead_entry_q[ahead_head_q];
              used_q <= ahead_used_q[ahead_head_q];
              write_pos_q <= tail_q + ring_pos_t'(used_q);
              record_q <= '0;
              expect_q <= ahead_entry_q[ahead_head_q].info.seq_low;
              fields_bad_q <= 1'b0;
              error_q <= 1'b0;
              stopped_q <= 1'b0;
            end else if ((ahead_count_q != '0) || ar_valid_q || (flight_q != '0)) begin
              state_q <= CK_FLUSH;
              ahead_count_q <= '0;
              issue_open_q <= 1'b0;
            end else begin
              state_q <= CK_IDLE;
            end
          end
        end

        CK_FLUSH: begin
          issue_open_q  <= 1'b0;
          ahead_count_q <= '0;
          if (!ar_valid_q && (flight_q == '0)) begin
            state_q <= CK_IDLE;
          end
        end

        default: state_q <= CK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_take) begin
      ahead_entry_q[ahead_tail] <= next_entry;
      ahead_used_q[ahead_tail] <= used_beats(
          Cfg, next_entry.info.ptype, next_entry.info.segment, next_entry.info.record_count
      );
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      info_q[held_tail] <= '{
          base: tail_q,
          ptype: trailer_q.ptype[1:0],
          segment_valid: trailer_q.flags[ppl_pkg::TRAILER_FLAG_SEGMENT],
          segment: trailer_q.segment,
          record_count: trailer_q.record_count,
          first_seq: trailer_q.first_seq,
          page_no: trailer_q.page_no,
          mount: trailer_q.mount,
          pos: entry_q.pos
      };
    end
  end

  assign page_valid = held_count_q != '0;
  assign page = info_q[held_head_q];
  assign quiet = (state_q == CK_IDLE) && !ar_valid_q && (flight_q == '0) && !write_valid;

  // verilog_format: off
  a_trailer_settled :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> $stable(trailer_q));
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> 32'(held_count_q) < PAGES_HELD);
  a_page_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) page_done && !stop |-> held_count_q != '0);
  a_beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> flight_q != '0);
  a_burst_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take |-> r_last == ((beat_q[3:0] == 4'hF) || content_last || last_beat));
  a_result_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n) check_done |-> $past(fetch_valid));
  a_crc_owed :
  assert property (@(posedge clk) disable iff (!rst_n) crc_valid |-> crc_owed_q != '0);
  a_trailer_crc_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_valid && !content_owed_q |-> state_q inside {CK_CRC, CK_DRAIN});
  a_ring_holds_pages :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q - live_pos <= RING_BEATS);
  a_stored_beat_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && store_beat |-> write_pos_q + 1'b1 - live_pos <= RING_BEATS);
  a_issue_base :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == CK_STREAM) && (ahead_count_q == '0) && !ahead_size_q && issue_open_q |->
      issue_base_q == tail_q && issue_used_q == used_q);
  a_accept_held :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> 32'(held_count_q) < PAGES_HELD);
  a_burst_planned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !$past(ar_valid) |->
      (ar_addr == $past(issue_addr_q + ppl_pkg::AXI_ADDR_W'({burst_first, 5'b0}))) &&
      (ar_len == $past(trailer_burst ? 8'(PAGE_BEATS - TRAILER_BEAT - 1) :
                                       8'(burst_end - burst_first - 1'b1))) && $past(burst_free));
  a_write_beside_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_wr_en && stage_rd_en |-> stage_wr_bank != stage_rd_bank);
  // verilog_format: on

endmodule
