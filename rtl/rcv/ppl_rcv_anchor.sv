module ppl_rcv_anchor
  import ppl_rcv_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned LOG_SBS = Cfg.log_sb_count,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic stop,
    input ppl_pkg::unit_addr_t stage_base,

    // flash reads of superblock 0
    output logic req_valid,
    input logic req_ready,
    output logic [DataW-1:0] req_data,
    output logic req_last,
    input logic sts_valid,
    input logic [CTX_INDEX_W-1:0] sts_index,
    input logic sts_ok,
    input logic sts_erased,

    // DRAM reads of the landed units
    output logic ar_valid,
    input logic ar_ready,
    output logic [ppl_pkg::AXI_ADDR_W-1:0] ar_addr,
    output logic [7:0] ar_len,
    input logic r_valid,
    output logic r_ready,
    input logic [ppl_pkg::AXI_DATA_W-1:0] r_data,
    input logic r_last,
    input logic r_error,

    // newest valid anchor
    output logic done,
    output logic found,
    output logic dram_error,
    output ppl_pkg::anchor_t anchor,
    output die_mask_t [LOG_SBS-1:0] log_bad,
    output die_mask_t [LOG_SBS-1:0] known_bad,
    output logic [PAIR_W-1:0] pair,
    output logic [ppl_pkg::PAGE_W-1:0] next_page,
    output logic busy
);

  localparam int unsigned DIES = die_count(Cfg);
  localparam int unsigned PAIRS = DIES / 2;
  localparam int unsigned PAGES = Cfg.slc_pages;
  localparam int unsigned BEATS = anchor_beats(Cfg);
  localparam int unsigned MASK_BYTES = mask_bytes(Cfg);
  localparam int unsigned MASK_BEATS = (MASK_BYTES + ppl_pkg::BEAT_BYTES - 1) / ppl_pkg::BEAT_BYTES;
  localparam int unsigned MASK_LAST_BYTES = MASK_BYTES - (MASK_BEATS - 1) * ppl_pkg::BEAT_BYTES;
  localparam int unsigned MASK_CRC_BYTE = ANCHOR_BYTES + MASK_BYTES;
  localparam int unsigned KNOWN_BYTE = MASK_CRC_BYTE + 4;
  localparam int unsigned KNOWN_CRC_BYTE = KNOWN_BYTE + MASK_BYTES;
  localparam int unsigned KNOWN_INDEX_W = clog2_min1(MASK_BEATS);
  localparam int unsigned BEAT_INDEX_W = clog2_min1(BEATS);
  localparam int unsigned COUNT_W = $clog2(DIES + 1);
  localparam int unsigned PAIR_INDEX_W = clog2_min1(PAIRS + 1);
  localparam int unsigned PAIR_SEL_W = clog2_min1(PAIRS);
  localparam int unsigned SLOT_W = ppl_pkg::DIE_W;
  localparam int unsigned MIRROR_UNIT = DIES;

  if (DIES % 2 != 0 || DIES + 4 > PROBE_UNITS) begin : g_dies_check
    $error("the anchor search needs an even die count and a landing unit per die");
  end

  typedef enum logic [2:0] {
    AS_IDLE,
    AS_PAGE0,
    AS_PICK,
    AS_SEARCH,
    AS_LAST,
    AS_DRAIN
  } anchor_state_e;

  // the read context names the phase, so a status is never taken for another phase
  typedef enum logic [1:0] {
    TAG_PAGE0  = 2'd0,
    TAG_SEARCH = 2'd1,
    TAG_LAST   = 2'd2
  } tag_e;

  anchor_state_e state_q;

  // read issue: a header beat, then the unit beat naming the landing unit
  logic issue_valid_q;
  logic issue_unit_q;
  logic [ppl_pkg::DIE_W-1:0] issue_die_q;
  logic [ppl_pkg::PAGE_W-1:0] issue_page_q;
  logic [1:0] issue_tag_q;
  logic [SLOT_W-1:0] issue_slot_q;
  logic [COUNT_W-1:0] issued_q;
  logic [COUNT_W-1:0] returned_q;
  logic [COUNT_W-1:0] planned_q;

  read_ctx_t issue_ctx;
  ppl_pkg::fl_req_hdr_t issue_hdr;
  ppl_pkg::fl_req_unit_t issue_unit;
  logic [PROBE_UNIT_W-1:0] issue_landing;
  ppl_pkg::unit_addr_t issue_addr;
  ppl_pkg::unit_addr_t issue_addr_q;
  logic req_fire;
  logic issue_done;

  assign issue_landing = (issue_tag_q == TAG_PAGE0) ? PROBE_UNIT_W'(issue_slot_q) :
      PROBE_UNIT_W'(MIRROR_UNIT) + PROBE_UNIT_W'(issue_slot_q);
  assign issue_addr = stage_base + ppl_pkg::unit_addr_t'(PROBE_BASE_UNIT) +
      ppl_pkg::unit_addr_t'(issue_landing);

  // The landing address is registered while the header beat waits, so that the sum stays off the
  // path to the flash request port. The read's die, page and slot hold from the header beat until
  // its unit beat is taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_addr_q <= '0;
    end else begin
      issue_addr_q <= issue_addr;
    end
  end

  always_comb begin
    issue_ctx = '0;
    issue_ctx.read = 1'b1;
    issue_ctx.kind = READ_ANCHOR;
    issue_ctx.index = {issue_tag_q, (CTX_INDEX_W - 2)'(issue_slot_q)};
    issue_hdr = '0;
    issue_hdr.op = ppl_pkg::FOP_READ;
    issue_hdr.die = issue_die_q;
    issue_hdr.page = issue_page_q;
    issue_hdr.op_id = issue_ctx;
    issue_hdr.unit_count = 5'd1;
    issue_unit = '0;
    issue_unit.addr = issue_addr_q;
  end

  assign req_valid  = issue_valid_q;
  assign req_data   = issue_unit_q ? DataW'(issue_unit) : DataW'(issue_hdr);
  assign req_last   = issue_unit_q;
  assign req_fire   = req_valid && req_ready;
  assign issue_done = req_fire && issue_unit_q;

  // statuses of the current phase
  // the kind bits of a context were used to route the status here
  /* verilator lint_off UNUSEDSIGNAL */
  read_ctx_t sts_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] sts_tag;
  logic [SLOT_W-1:0] sts_slot;
  logic sts_landed;

  assign sts_ctx = '{read: 1'b1, kind: READ_ANCHOR, index: sts_index};
  assign sts_tag = sts_ctx.index[CTX_INDEX_W-1-:2];
  assign sts_slot = SLOT_W'(sts_ctx.index);
  assign sts_landed = sts_valid && sts_ok && !sts_erased;

  // checks of the landed units, one at a time
  typedef struct packed {
    logic [1:0] tag;
    logic [SLOT_W-1:0] slot;
    logic [PROBE_UNIT_W-1:0] landing;
  } check_t;

  check_t check_in;
  check_t check_head;
  logic   check_in_ready;
  logic   check_head_valid;
  logic   check_pop;

  assign check_in.tag = sts_tag;
  assign check_in.slot = sts_slot;
  assign check_in.landing = (sts_tag == TAG_PAGE0) ? PROBE_UNIT_W'(sts_slot) :
      PROBE_UNIT_W'(MIRROR_UNIT) + PROBE_UNIT_W'(sts_slot);

  ppl_fifo #(
      .DEPTH (DIES),
      .data_t(check_t)
  ) u_checks (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sts_landed),
      .in_ready(check_in_ready),
      .in_data(check_in),
      .out_valid(check_head_valid),
      .out_ready(check_pop),
      .out_data(check_head),
      .count()
  );

  typedef enum logic [2:0] {
    CK_IDLE,
    CK_ADDRESS,
    CK_DATA,
    CK_KNOWN,
    CK_CRC
  } check_state_e;

  check_state_e check_q;
  check_t current_q;
  logic [BEAT_INDEX_W-1:0] beat_q;
  logic [BEATS-1:0][ppl_pkg::AXI_DATA_W-1:0] beats_q;
  logic beat_error_q;
  logic [1:0] crc_seen_q;
  logic [31:0] anchor_crc_q;
  logic [31:0] mask_crc_q;
  logic [31:0] known_crc_q;
  logic [KNOWN_INDEX_W-1:0] known_q;
  logic result_valid;

  logic r_fire;
  logic crc_in_valid;
  logic crc_in_last;
  logic [CRC_BYTES_W-1:0] crc_in_bytes;
  logic [ppl_pkg::AXI_DATA_W-1:0] crc_in_data;
  logic crc_out_valid;
  logic [31:0] crc_out;

  assign r_ready = check_q == CK_DATA;
  assign r_fire = r_valid && r_ready;
  assign ar_valid = check_q == CK_ADDRESS;
  assign ar_addr = {
    stage_base + ppl_pkg::unit_addr_t'(PROBE_BASE_UNIT) + ppl_pkg::unit_addr_t'(current_q.landing),
    12'b0
  };
  assign ar_len = 8'(BEATS - 1);
  assign check_pop = (check_q == CK_IDLE) && check_head_valid;

  // The anchor body is one message of 60 bytes and the walk masks a second one right behind it,
  // both taken as the beats arrive. The known-bad masks do not start on a beat, so they are fed
  // from the stored beats once the read has ended.
  logic [(BEATS+1)*ppl_pkg::AXI_DATA_W-1:0] padded;
  logic [ppl_pkg::AXI_DATA_W-1:0] known_chunk;

  always_comb begin
    known_chunk = '0;
    for (int k = 0; k < MASK_BEATS; k++) begin
      if (known_q == KNOWN_INDEX_W'(k)) begin
        known_chunk = padded[KNOWN_BYTE*8+k*ppl_pkg::AXI_DATA_W+:ppl_pkg::AXI_DATA_W];
      end
    end
  end

  always_comb begin
    crc_in_valid = 1'b0;
    crc_in_last  = 1'b0;
    crc_in_bytes = CRC_BYTES_W'(ppl_pkg::BEAT_BYTES);
    crc_in_data  = r_data;
    if (check_q == CK_KNOWN) begin
      crc_in_valid = 1'b1;
      crc_in_data  = known_chunk;
      if (32'(known_q) == MASK_BEATS - 1) begin
        crc_in_last  = 1'b1;
        crc_in_bytes = CRC_BYTES_W'(MASK_LAST_BYTES);
      end
    end else if (r_fire) begin
      if (beat_q == '0) begin
        crc_in_valid = 1'b1;
      end else if (beat_q == BEAT_INDEX_W'(1)) begin
        crc_in_valid = 1'b1;
        crc_in_last  = 1'b1;
        crc_in_bytes = CRC_BYTES_W'(CRC_LAST_BYTES);
      end else if (32'(beat_q) < 2 + MASK_BEATS) begin
        crc_in_valid = 1'b1;
        if (32'(beat_q) == 1 + MASK_BEATS) begin
          crc_in_last  = 1'b1;
          crc_in_bytes = CRC_BYTES_W'(MASK_LAST_BYTES);
        end
      end
    end
  end

  ppl_crc32c #(
      .DATA_W(ppl_pkg::AXI_DATA_W)
  ) u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(crc_in_valid),
      .in_data(crc_in_data),
      .in_bytes(crc_in_bytes),
      .in_last(crc_in_last),
      .out_valid(crc_out_valid),
      .out_crc(crc_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= CK_IDLE;
      current_q <= '0;
      beat_q <= '0;
      beat_error_q <= 1'b0;
      crc_seen_q <= '0;
      anchor_crc_q <= '0;
      mask_crc_q <= '0;
      known_crc_q <= '0;
      known_q <= '0;
    end else begin
      case (check_q)
        CK_IDLE: begin
          if (check_head_valid) begin
            check_q <= CK_ADDRESS;
            current_q <= check_head;
            beat_q <= '0;
            beat_error_q <= 1'b0;
            crc_seen_q <= '0;
          end
        end
        CK_ADDRESS: begin
          if (ar_ready) begin
            check_q <= CK_DATA;
          end
        end
        CK_DATA: begin
          if (r_fire) begin
            beat_q <= beat_q + 1'b1;
            beat_error_q <= beat_error_q || r_error;
            if (r_last) begin
              check_q <= CK_KNOWN;
              known_q <= '0;
            end
          end
        end
        CK_KNOWN: begin
          known_q <= known_q + 1'b1;
          if (32'(known_q) == MASK_BEATS - 1) begin
            check_q <= CK_CRC;
          end
        end
        CK_CRC: begin
          if (crc_seen_q == 2'd3) begin
            check_q <= CK_IDLE;
          end
        end
        default: check_q <= CK_IDLE;
      endcase
      if (crc_out_valid) begin
        crc_seen_q <= crc_seen_q + 1'b1;
        if (crc_seen_q == '0) begin
          anchor_crc_q <= crc_out;
        end else if (crc_seen_q == 2'd1) begin
          mask_crc_q <= crc_out;
        end else begin
          known_crc_q <= crc_out;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      beats_q[beat_q] <= r_data;
    end
  end

  // fields of the checked unit
  ppl_pkg::anchor_t body;
  die_mask_t [LOG_SBS-1:0] body_masks;
  die_mask_t [LOG_SBS-1:0] body_known;
  logic [31:0] stored_mask_crc;
  logic [31:0] stored_known_crc;
  logic body_valid;
  // the read rounds up to whole beats past the second crc
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEATS*ppl_pkg::AXI_DATA_W-1:0] flat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign flat = beats_q;
  assign padded = {{ppl_pkg::AXI_DATA_W{1'b0}}, flat};
  assign body = ppl_pkg::anchor_t'(flat[ANCHOR_BYTES*8-1:0]);
  assign body_masks = flat[ANCHOR_BYTES*8+:MASK_BYTES*8];
  assign stored_mask_crc = flat[MASK_CRC_BYTE*8+:32];
  assign body_known = flat[KNOWN_BYTE*8+:MASK_BYTES*8];
  assign stored_known_crc = flat[KNOWN_CRC_BYTE*8+:32];
  assign result_valid = (check_q == CK_CRC) && (crc_seen_q == 2'd3);
  assign body_valid = !beat_error_q && (body.magic == ppl_pkg::PAGE_MAGIC) &&
      (body.ptype == ppl_pkg::PG_ANCHOR) && (body.version == PAGE_VERSION) &&
      (body.crc == anchor_crc_q) && (stored_mask_crc == mask_crc_q) &&
      (stored_known_crc == known_crc_q);

  // search
  logic [PAIRS-1:0] pair_valid_q;
  ppl_pkg::seq_t pair_number_q[PAIRS];
  logic [PAIRS-1:0] tried_q;
  logic [PAIR_INDEX_W-1:0] scan_q;
  logic chosen_valid_q;
  logic [PAIR_W-1:0] chosen_q;
  ppl_pkg::seq_t chosen_number_q;
  logic pick_valid_q;
  logic [PAIR_W-1:0] pick_pair_q;
  ppl_pkg::seq_t pick_number_q;
  logic [ppl_pkg::PAGE_W-1:0] low_q;
  logic [ppl_pkg::PAGE_W-1:0] high_q;
  logic [ppl_pkg::PAGE_W-1:0] middle;
  logic programmed_q;
  logic best_valid_q;
  ppl_pkg::anchor_t best_q;
  die_mask_t [LOG_SBS-1:0] best_masks_q;
  die_mask_t [LOG_SBS-1:0] best_known_q;
  logic dram_error_q;
  logic found_q;
  logic quiet;
  logic [PAIR_SEL_W-1:0] scan_pair;
  logic [PAIR_SEL_W-1:0] checked_pair;
  logic [PAIR_SEL_W-1:0] chosen_sel;
  logic [PAIR_W-1:0] scan_pair_full;

  assign middle = ppl_pkg::PAGE_W'(((ppl_pkg::PAGE_W + 1)'(low_q) + (ppl_pkg::PAGE_W + 1)'(high_q) +
                                    1'b1) >> 1);
  assign quiet = !issue_valid_q && (issued_q == returned_q) && (planned_q == issued_q) &&
      !check_head_valid && (check_q == CK_IDLE);
  assign scan_pair = PAIR_SEL_W'(scan_q);
  assign checked_pair = PAIR_SEL_W'(current_q.slot >> 1);
  assign chosen_sel = chosen_q[PAIR_SEL_W-1:0];
  assign scan_pair_full = PAIR_W'(scan_q);

  // The anchor numbers are compared a cycle before the result, since the body, the slot and the
  // pair table stay unchanged from the last data beat until the result. The pair's entry is read
  // out a cycle before that, as the read and the compare in series missed the clock in the top.
  logic checked_valid_q;
  ppl_pkg::seq_t checked_number_q;
  logic newer_pair_q;
  logic newer_best_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_valid_q <= 1'b0;
      checked_number_q <= '0;
      newer_pair_q <= 1'b0;
      newer_best_q <= 1'b0;
    end else begin
      checked_valid_q <= pair_valid_q[checked_pair];
      checked_number_q <= pair_number_q[checked_pair];
      newer_pair_q <= !checked_valid_q || body.anchor_no > checked_number_q;
      newer_best_q <= !best_valid_q || body.anchor_no > best_q.anchor_no;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AS_IDLE;
      issue_valid_q <= 1'b0;
      issue_unit_q <= 1'b0;
      issue_die_q <= '0;
      issue_page_q <= '0;
      issue_tag_q <= '0;
      issue_slot_q <= '0;
      issued_q <= '0;
      returned_q <= '0;
      planned_q <= '0;
      pair_valid_q <= '0;
      tried_q <= '0;
      scan_q <= '0;
      chosen_valid_q <= 1'b0;
      chosen_q <= '0;
      chosen_number_q <= '0;
      pick_valid_q <= 1'b0;
      pick_pair_q <= '0;
      pick_number_q <= '0;
      low_q <= '0;
      high_q <= '0;
      programmed_q <= 1'b0;
      best_valid_q <= 1'b0;
      best_q <= '0;
      best_masks_q <= '0;
      best_known_q <= '0;
      dram_error_q <= 1'b0;
      found_q <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;

      if (req_fire) begin
        issue_unit_q <= !issue_unit_q;
      end
      if (issue_done) begin
        issue_valid_q <= 1'b0;
        issued_q <= issued_q + 1'b1;
      end
      if (sts_valid) begin
        returned_q <= returned_q + 1'b1;
      end
      if (r_fire && r_error) begin
        dram_error_q <= 1'b1;
      end

      // page 0 anchors: the newest number of each mirror pair
      if (result_valid && body_valid && current_q.tag == TAG_PAGE0) begin
        if (newer_pair_q) begin
          pair_valid_q[checked_pair] <= 1'b1;
        end
      end

      // last pages: the newest valid anchor of the chosen pair
      if (result_valid && body_valid && current_q.tag == TAG_LAST) begin
        if (newer_best_q) begin
          best_valid_q <= 1'b1;
          best_q <= body;
          best_masks_q <= body_masks;
          best_known_q <= body_known;
        end
      end

      // an erased flag from both mirrors means the page was never programmed
      if (sts_valid && sts_tag == TAG_SEARCH && !(sts_ok && sts_erased)) begin
        programmed_q <= 1'b1;
      end

      case (state_q)
        AS_IDLE: begin
          if (start) begin
            state_q <= AS_PAGE0;
            issued_q <= '0;
            returned_q <= '0;
            planned_q <= COUNT_W'(1);
            pair_valid_q <= '0;
            tried_q <= '0;
            best_valid_q <= 1'b0;
            dram_error_q <= 1'b0;
            found_q <= 1'b0;
            issue_valid_q <= 1'b1;
            issue_die_q <= '0;
            issue_page_q <= '0;
            issue_tag_q <= TAG_PAGE0;
            issue_slot_q <= '0;
          end
        end

        AS_PAGE0: begin
          if (stop || dram_error_q) begin
            state_q <= AS_DRAIN;
          end else if (issue_done && (32'(issue_die_q) < DIES - 1)) begin
            issue_valid_q <= 1'b1;
            issue_die_q <= issue_die_q + 1'b1;
            issue_slot_q <= issue_slot_q + 1'b1;
            planned_q <= planned_q + 1'b1;
          end else if (quiet) begin
            state_q <= AS_PICK;
            scan_q <= '0;
            chosen_valid_q <= 1'b0;
            pick_valid_q <= 1'b0;
          end
        end

        // The pair started last holds the highest page 0 anchor among those not yet tried. Each
        // pair is read out in one cycle and compared in the next, so the scan runs one step past
        // the last pair.
        AS_PICK: begin
          pick_valid_q  <= (32'(scan_q) < PAIRS) && pair_valid_q[scan_pair] && !tried_q[scan_pair];
          pick_pair_q   <= scan_pair_full;
          pick_number_q <= pair_number_q[scan_pair];
          if (pick_valid_q && (!chosen_valid_q || pick_number_q > chosen_number_q)) begin
            chosen_valid_q <= 1'b1;
            chosen_q <= pick_pair_q;
            chosen_number_q <= pick_number_q;
          end
          if (stop || dram_error_q) begin
            state_q <= AS_DRAIN;
          end else if (32'(scan_q) < PAIRS + 1) begin
            scan_q <= scan_q + 1'b1;
          end else if (!chosen_valid_q) begin
            state_q <= AS_DRAIN;
          end else begin
            state_q <= AS_SEARCH;
            tried_q[chosen_sel] <= 1'b1;
            low_q <= '0;
            high_q <= ppl_pkg::PAGE_W'(PAGES - 1);
            issued_q <= '0;
            returned_q <= '0;
            planned_q <= '0;
          end
        end

        // binary search on the erased flag, both mirrors of the middle page at a time
        AS_SEARCH: begin
          if (stop || dram_error_q) begin
            state_q <= AS_DRAIN;
          end else if (issue_done && !issue_slot_q[0]) begin
            issue_valid_q <= 1'b1;
            issue_die_q <= {chosen_q, 1'b1};
            issue_slot_q <= SLOT_W'(1);
            planned_q <= planned_q + 1'b1;
          end else if (!issue_valid_q && quiet) begin
            if (planned_q != '0) begin
              planned_q <= '0;
              issued_q <= '0;
              returned_q <= '0;
              programmed_q <= 1'b0;
              if (programmed_q) begin
                low_q <= issue_page_q;
              end else begin
                high_q <= issue_page_q - 1'b1;
              end
            end else if (low_q == high_q) begin
              state_q <= AS_LAST;
              best_valid_q <= 1'b0;
              issue_valid_q <= 1'b1;
              issue_die_q <= {chosen_q, 1'b0};
              issue_page_q <= low_q;
              issue_tag_q <= TAG_LAST;
              issue_slot_q <= '0;
              planned_q <= COUNT_W'(1);
            end else begin
              issue_valid_q <= 1'b1;
              issue_die_q <= {chosen_q, 1'b0};
              issue_page_q <= middle;
              issue_tag_q <= TAG_SEARCH;
              issue_slot_q <= '0;
              planned_q <= COUNT_W'(1);
            end
          end
        end

        // the last page of both mirrors, then the page before it
        AS_LAST: begin
          if (stop || dram_error_q) begin
            state_q <= AS_DRAIN;
          end else if (issue_done && (issue_slot_q < SLOT_W'(3)) &&
                       ((issue_slot_q < SLOT_W'(1)) || (low_q != '0))) begin
            issue_valid_q <= 1'b1;
            issue_die_q <= {chosen_q, !issue_die_q[0]};
            issue_page_q <= (issue_slot_q == SLOT_W'(1)) ? low_q - 1'b1 : issue_page_q;
            issue_slot_q <= issue_slot_q + 1'b1;
            planned_q <= planned_q + 1'b1;
          end else if (!issue_valid_q && quiet) begin
            if (best_valid_q) begin
              state_q <= AS_IDLE;
              found_q <= 1'b1;
              done <= 1'b1;
            end else begin
              state_q <= AS_PICK;
              scan_q <= '0;
              chosen_valid_q <= 1'b0;
            end
          end
        end

        // nothing is left owed by DRAM or flash when the search reports
        AS_DRAIN: begin
          if (issue_done) begin
            issue_valid_q <= 1'b0;
          end
          if (quiet) begin
            state_q <= AS_IDLE;
            found_q <= 1'b0;
            done <= 1'b1;
          end
        end

        default: state_q <= AS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid && body_valid && current_q.tag == TAG_PAGE0) begin
      if (newer_pair_q) begin
        pair_number_q[checked_pair] <= body.anchor_no;
      end
    end
  end

  assign found = found_q;
  assign dram_error = dram_error_q;
  assign anchor = best_q;
  assign log_bad = best_masks_q;
  assign known_bad = best_known_q;
  assign pair = chosen_q;
  assign next_page = low_q + 1'b1;
  assign busy = state_q != AS_IDLE;

  ppl_handshake_check #(
      .payload_t(logic [DataW:0])
  ) u_req_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(req_valid),
      .ready(req_ready),
      .payload({req_last, req_data})
  );

  // verilog_format: off
  a_status_owed :
  assert property (@(posedge clk) disable iff (!rst_n) sts_valid |-> returned_q < issued_q);
  a_check_room :
  assert property (@(posedge clk) disable iff (!rst_n) sts_landed |-> check_in_ready);
  a_status_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      sts_valid && state_q != AS_DRAIN |->
      (sts_tag == TAG_PAGE0 && state_q == AS_PAGE0) ||
      (sts_tag == TAG_SEARCH && state_q == AS_SEARCH) ||
      (sts_tag == TAG_LAST && state_q == AS_LAST));
  a_search_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == AS_SEARCH |-> low_q <= high_q && 32'(high_q) < PAGES);
  a_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> 32'(beat_q) < BEATS);
  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> r_last == (32'(beat_q) == BEATS - 1));
  a_newer_pair_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && current_q.tag == TAG_PAGE0 |->
      newer_pair_q == (!pair_valid_q[checked_pair] || body.anchor_no > pair_number_q[checked_pair]));
  a_unit_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_last |-> issue_addr_q == issue_addr);
  a_newer_best_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && current_q.tag == TAG_LAST |->
      newer_best_q == (!best_valid_q || body.anchor_no > best_q.anchor_no));
  // verilog_format: on

endmodule
