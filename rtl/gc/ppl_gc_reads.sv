module ppl_gc_reads
  import ppl_pkg::*;
  import ppl_gc_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type req_hdr_t = ppl_pkg::fl_req_hdr_t,
    parameter type req_unit_t = ppl_pkg::fl_req_unit_t,
    parameter type sts_hdr_t = ppl_pkg::fl_sts_hdr_t,
    parameter type sts_unit_t = ppl_pkg::fl_sts_unit_t
) (
    input logic clk,
    input logic rst_n,

    input logic pass_start,
    input logic pass_active,
    input logic [SB_W-1:0] victim_sb,
    input logic victim_slc,
    input logic [MAX_DIES-1:0] victim_bad_dies,
    input logic [MAX_DIES-1:0] late_bad_dies,
    input logic stop,
    input unit_addr_t gc_base,

    output logic want_read,
    input  logic read_pick,
    input  logic read_gnt,

    output logic slot_reserve,
    input logic reserve_ok,
    output logic slot_alloc,
    input gc_slot_t alloc_slot,
    output logic free_valid,
    output gc_slot_t free_slot,

    output logic cand_valid,
    output gc_slot_t cand_slot,
    output unit_info_t cand_info,

    output logic gc_req_valid,
    input logic gc_req_ready,
    output logic [FL_DATA_W-1:0] gc_req_data,
    output logic gc_req_last,
    output logic [CLASS_W-1:0] gc_req_cls,
    input logic gc_sts_valid,
    input logic [FL_DATA_W-1:0] gc_sts_data,
    input logic gc_sts_last,

    output logic reads_flying,
    output logic reads_left,
    output logic reads_done,
    output logic uncorrectable
);

  localparam int unsigned TAGS = Cfg.gc_slots / READ_UNITS;
  localparam int unsigned TAG_W = (TAGS > 1) ? $clog2(TAGS) : 1;
  localparam int unsigned TAG_COUNT_W = $clog2(TAGS + 1);
  localparam int unsigned JOB_DEPTH = (TAGS > 2) ? TAGS : 2;
  localparam int unsigned MAP_WORDS = TAGS * READ_UNITS;
  localparam int unsigned MAP_ADDR_W = (MAP_WORDS > 1) ? $clog2(MAP_WORDS) : 1;
  localparam int unsigned DIES = Cfg.channels * Cfg.dies_per_channel;
  localparam logic [DIE_W-1:0] LAST_DIE = DIE_W'(DIES - 1);
  localparam logic [PAGE_W-1:0] TLC_LAST_PAGE = PAGE_W'(Cfg.tlc_pages - 1);
  localparam logic [PAGE_W-1:0] SLC_LAST_PAGE = PAGE_W'(Cfg.slc_pages - 1);
  localparam logic [LPA_W:0] LPA_LIMIT = Cfg.lpas;
  localparam logic [GROUP_W-1:0] LAST_BEAT = GROUP_W'(READ_UNITS);

  typedef logic [TAG_W-1:0] tag_t;

  typedef struct packed {
    logic last;
    logic [FL_DATA_W-1:0] data;
  } beat_t;

  // cursor over the victim, dies inside pages
  logic [SB_W-1:0] victim_sb_q;
  logic [PAGE_W-1:0] last_page_q;
  logic [MAX_DIES-1:0] bad_dies_q;
  logic cursor_valid_q;
  logic [PAGE_W-1:0] page_q;
  logic [DIE_W-1:0] die_q;
  logic uncorrectable_q;
  logic stop_q;

  // read tags
  logic [TAGS-1:0] tag_free_q;
  tag_t pick_tag;
  tag_t pending_tag_q;
  logic [PAGE_W-1:0] tag_page_q[TAGS];
  logic [DIE_W-1:0] tag_die_q[TAGS];
  logic [TAG_COUNT_W-1:0] flying_q;
  logic tag_release;
  tag_t release_tag;

  // request streaming
  logic job_valid;
  logic job_room;
  tag_t job_tag;
  logic job_pop;
  logic [GROUP_W-1:0] beat_q;
  logic beat_push;
  logic beat_ready;
  beat_t beat;
  beat_t out_beat;
  req_hdr_t header;
  req_unit_t unit_entry;
  unit_addr_t gc_base_q;
  logic map_write;
  logic [MAP_ADDR_W-1:0] map_write_addr;

  // status parsing
  // only the op id of a header and the flags, unit and spare area of a unit are read
  /* verilator lint_off UNUSEDSIGNAL */
  sts_hdr_t sts_header;
  sts_unit_t sts_unit;
  sts_unit_t u1_unit_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_units_q;
  tag_t sts_tag_q;
  logic unit_beat;
  logic [MAP_ADDR_W-1:0] map_read_addr;
  gc_slot_t map_slot;
  logic u1_valid_q;
  logic u1_last_q;
  tag_t u1_tag_q;
  logic u1_bad_die;
  logic u1_good;

  // The cursor reads every present die, the bad ones too. A die marked bad after some of its
  // pages were written still holds live units, and the valid count includes them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_sb_q <= '0;
      last_page_q <= '0;
      bad_dies_q <= '0;
      cursor_valid_q <= 1'b0;
      page_q <= '0;
      die_q <= '0;
      uncorrectable_q <= 1'b0;
    end else if (pass_start) begin
      victim_sb_q <= victim_sb;
      last_page_q <= victim_slc ? SLC_LAST_PAGE : TLC_LAST_PAGE;
      bad_dies_q <= victim_bad_dies;
      cursor_valid_q <= 1'b1;
      page_q <= '0;
      die_q <= '0;
      uncorrectable_q <= 1'b0;
    end else begin
      if (read_pick) begin
        if (die_q != LAST_DIE) begin
          die_q <= die_q + 1'b1;
        end else if (page_q == last_page_q) begin
          cursor_valid_q <= 1'b0;
        end else begin
          page_q <= page_q + 1'b1;
          die_q  <= '0;
        end
      end

      // The page of a failed program reads back uncorrectable, so on a die bad in the victim
      // an uncorrectable unit is only dropped. On a good die it ends the pass and retires.
      if (u1_valid_q && u1_unit_q.uncorrectable && !u1_bad_die) begin
        uncorrectable_q <= 1'b1;
      end
    end
  end

  assign uncorrectable = uncorrectable_q;

  // a stop holds back new reads at once and lets units go from the next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else begin
      stop_q <= stop;
    end
  end

  assign want_read = pass_active && cursor_valid_q && !stop && !uncorrectable_q &&
      (tag_free_q != '0) && reserve_ok;
  assign slot_reserve = read_pick;

  // tags
  always_comb begin
    pick_tag = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (tag_free_q[t]) begin
        pick_tag = tag_t'(t);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_q <= '1;
      pending_tag_q <= '0;
      flying_q <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (read_pick && (pick_tag == tag_t'(t))) begin
          tag_free_q[t] <= 1'b0;
        end else if (tag_release && (release_tag == tag_t'(t))) begin
          tag_free_q[t] <= 1'b1;
        end
      end
      if (read_pick) begin
        pending_tag_q <= pick_tag;
      end
      flying_q <= flying_q + TAG_COUNT_W'(read_gnt) - TAG_COUNT_W'(tag_release);
    end
  end

  always_ff @(posedge clk) begin
    if (read_pick) begin
      tag_page_q[pick_tag] <= page_q;
      tag_die_q[pick_tag]  <= die_q;
    end
  end

  assign reads_flying = flying_q != '0;
  assign reads_left   = cursor_valid_q && !stop_q && !uncorrectable_q;
  assign reads_done   = (!cursor_valid_q || stop_q || uncorrectable_q) && (tag_free_q == '1);

  // granted reads wait here for the request port
  ppl_fifo #(
      .DEPTH  (JOB_DEPTH),
      .data_t (tag_t),
      .USE_RAM(1'b0)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_gnt),
      .in_ready(job_room),
      .in_data(pending_tag_q),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data(job_tag),
      .count()
  );

  // GC_BASE is locked while the block is mounted, and no pass runs unmounted, so the copy a
  // cycle old always holds the register's value when a read is issued
  always_ff @(posedge clk) begin
    gc_base_q <= gc_base;
  end

  // header beat, then one unit beat per GC slot taken
  always_comb begin
    header = '0;
    header.op = FOP_READ;
    header.slc = 1'b0;
    header.die = tag_die_q[job_tag];
    header.block = victim_sb_q;
    header.page = tag_page_q[job_tag];
    header.op_id = OP_ID_W'(job_tag);
    header.unit_count = UNIT_COUNT_W'(READ_UNITS);
    unit_entry = '0;
    unit_entry.addr = gc_base_q + unit_addr_t'(alloc_slot);
    unit_entry.unit = UNIT_W'(beat_q - 1'b1);
    unit_entry.spare_lpa = '0;
    unit_entry.spare_valid = 1'b0;
    beat.last = beat_q == LAST_BEAT;
    beat.data = (beat_q == '0) ? FL_DATA_W'(header) : FL_DATA_W'(unit_entry);
  end

  assign beat_push = job_valid && beat_ready;
  assign job_pop = beat_push && (beat_q == LAST_BEAT);
  assign slot_alloc = beat_push && (beat_q != '0);
  assign map_write = slot_alloc;
  assign map_write_addr = {job_tag, UNIT_W'(beat_q - 1'b1)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_push) begin
      beat_q <= (beat_q == LAST_BEAT) ? '0 : beat_q + 1'b1;
    end
  end

  ppl_fifo #(
      .DEPTH  (2),
      .data_t (beat_t),
      .USE_RAM(1'b0)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_push),
      .in_ready(beat_ready),
      .in_data(beat),
      .out_valid(gc_req_valid),
      .out_ready(gc_req_ready),
      .out_data(out_beat),
      .count()
  );

  assign gc_req_data = out_beat.data;
  assign gc_req_last = out_beat.last;
  assign gc_req_cls  = CLASS_W'(FCLS_GC);

  // unit of a read to its GC slot
  ppl_ram_1r1w #(
      .WORDS (MAP_WORDS),
      .data_t(gc_slot_t),
      .MASK_W(1)
  ) u_slot_map (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(unit_beat),
      .rd_addr(map_read_addr),
      .rd_data(map_slot),
      .wr_en(map_write),
      .wr_addr(map_write_addr),
      .wr_data(alloc_slot),
      .wr_mask(1'b1)
  );

  // statuses
  assign sts_header = sts_hdr_t'(gc_sts_data);
  assign sts_unit = sts_unit_t'(gc_sts_data);
  assign unit_beat = gc_sts_valid && in_units_q;
  assign map_read_addr = {sts_tag_q, sts_unit.unit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_units_q <= 1'b0;
      sts_tag_q  <= '0;
      u1_valid_q <= 1'b0;
      u1_last_q  <= 1'b0;
      u1_tag_q   <= '0;
    end else begin
      if (gc_sts_valid) begin
        in_units_q <= !gc_sts_last;
      end
      if (gc_sts_valid && !in_units_q) begin
        sts_tag_q <= tag_t'(sts_header.op_id);
      end
      u1_valid_q <= unit_beat;
      u1_last_q  <= gc_sts_last;
      u1_tag_q   <= sts_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    if (unit_beat) begin
      u1_unit_q <= sts_unit;
    end
  end

  // a unit is a candidate when its spare area names an LPA in range and its data read back
  assign u1_good = u1_unit_q.spare_valid && !u1_unit_q.erased && !u1_unit_q.uncorrectable &&
      ({1'b0, u1_unit_q.spare_lpa} < LPA_LIMIT);

  assign cand_valid = u1_valid_q && u1_good && !stop_q;
  assign cand_slot = map_slot;
  assign cand_info.lpa = u1_unit_q.spare_lpa;
  assign cand_info.ppa.sb = victim_sb_q;
  assign cand_info.ppa.page = tag_page_q[u1_tag_q];
  assign cand_info.ppa.die = tag_die_q[u1_tag_q];
  assign cand_info.ppa.unit = u1_unit_q.unit;
  assign u1_bad_die = bad_dies_q[cand_info.ppa.die] || late_bad_dies[cand_info.ppa.die];
  logic free_valid_q;
  gc_slot_t free_slot_q;
  logic tag_release_q;
  tag_t release_tag_q;

  // Units that are no candidate free their slots a cycle later, off the RAM read, and the tag
  // of the read is released with its last unit's slot, so that a pass never ends with a slot
  // still on its way back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q  <= 1'b0;
      tag_release_q <= 1'b0;
    end else begin
      free_valid_q  <= u1_valid_q && !(u1_good && !stop_q);
      tag_release_q <= u1_valid_q && u1_last_q;
    end
  end

  always_ff @(posedge clk) begin
    free_slot_q   <= map_slot;
    release_tag_q <= u1_tag_q;
  end

  assign free_valid  = free_valid_q;
  assign free_slot   = free_slot_q;
  assign tag_release = tag_release_q;
  assign release_tag = release_tag_q;

  ppl_handshake_check #(
      .payload_t(beat_t)
  ) u_request_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(gc_req_valid),
      .ready(gc_req_ready),
      .payload(out_beat)
  );

  // verilog_format: off
  a_pick_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) read_pick |-> want_read);
  a_grant_flying_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      flying_q <= TAG_COUNT_W'($countones(~tag_free_q)));
  a_status_tag_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_sts_valid && !in_units_q |-> (sts_header.op_id < OP_ID_W'(TAGS)) &&
      !tag_free_q[tag_t'(sts_header.op_id)]);
  a_status_has_units :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_sts_valid && !in_units_q |-> !gc_sts_last &&
      sts_header.unit_count == UNIT_COUNT_W'(READ_UNITS));
  a_release_flying :
  assert property (@(posedge clk) disable iff (!rst_n) tag_release |-> flying_q != '0);
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_gnt |-> job_room);
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({want_read, gc_req_valid, cand_valid, free_valid, reads_done}));
  // verilog_format: on

endmodule
