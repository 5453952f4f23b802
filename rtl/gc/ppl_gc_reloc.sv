module ppl_gc_reloc
  import ppl_pkg::*;
  import ppl_gc_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input logic dump_active,

    input logic cand_valid,
    input gc_slot_t cand_slot,
    input unit_info_t cand_info,
    input logic reads_flying,

    output logic check_miss_free,
    output gc_slot_t check_miss_slot,
    output logic remap_free,
    output gc_slot_t remap_slot,
    output logic check_drop_free,
    output gc_slot_t check_drop_slot,
    output logic live_drop_free,
    output gc_slot_t live_drop_slot,
    output logic wbuf_drop_free,
    output gc_slot_t wbuf_drop_slot,

    output logic want_program,
    input  logic program_pending,
    input  logic program_gnt,

    output logic gq_valid,
    input logic gq_ready,
    output map_req_t gq_req,

    input logic map_rsp_valid,
    // only the operation, source, GC slot and outcome of a result are read
    /* verilator lint_off UNUSEDSIGNAL */
    input map_rsp_t map_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic gcu_valid,
    input logic gcu_ready,
    output gc_slot_t gcu_gc_slot,
    output lpa_t gcu_lpa,
    output ppa_t gcu_old_ppa,
    output logic gcu_last,
    input logic gcd_valid,
    input gc_slot_t gcd_gc_slot,
    input ppa_t gcd_ppa,
    // a unit the write buffer dropped at a dump, never to be programmed
    input logic gcx_valid,
    input gc_slot_t gcx_gc_slot,

    output logic rec_drop_valid,
    output logic [DROP_COUNT_W-1:0] rec_drop_count,
    output logic evt_relocation,
    output logic [RELOC_COUNT_W-1:0] pending,
    output logic busy,
    output logic drain_busy
);

  localparam int unsigned GC_SLOTS = Cfg.gc_slots;
  localparam int unsigned COUNT_W = $clog2(GC_SLOTS + 1);
  localparam int unsigned INDEX_W = (GC_SLOTS > 1) ? $clog2(GC_SLOTS) : 1;
  localparam logic [GROUP_W-1:0] GROUP_LAST = GROUP_W'(GROUP_UNITS - 1);
  localparam logic [OUT_COUNT_W-1:0] OUT_FULL = OUT_COUNT_W'(OUT_DEPTH);

  typedef enum logic [1:0] {
    READ_CHECK = 2'd0,
    READ_UNIT  = 2'd1,
    READ_REMAP = 2'd2
  } read_kind_e;

  typedef struct packed {
    logic last;
    gc_slot_t slot;
    lpa_t lpa;
    ppa_t ppa;
  } gcu_t;

  // results of GC operations
  logic gc_rsp;
  logic check_rsp;
  logic remap_rsp;
  logic check_live;

  // queues
  logic check_valid;
  logic check_pop;
  logic check_room;
  gc_slot_t check_slot;
  logic live_valid;
  logic live_pop;
  logic live_room;
  gc_slot_t live_slot;
  logic [COUNT_W-1:0] live_count;
  logic remap_valid;
  logic remap_pop;
  logic remap_room;
  remap_t remap_entry;

  // slot table read port
  logic sel_remap;
  logic sel_unit;
  logic sel_check;
  logic table_read;
  gc_slot_t table_addr;
  unit_info_t table_data;
  logic rd_valid_q;
  read_kind_e rd_kind_q;
  gc_slot_t rd_slot_q;
  ppa_t rd_new_ppa_q;
  logic rd_last_q;

  // outputs
  logic [OUT_COUNT_W-1:0] gq_count;
  logic [OUT_COUNT_W-1:0] gcu_count;
  logic gq_push;
  logic gq_room;
  logic gq_in_ready;
  map_req_t gq_entry;
  logic gcu_push;
  logic gcu_room;
  logic gcu_in_ready;
  gcu_t gcu_entry;
  gcu_t gcu_out;

  // groups and counts
  logic dump_q;
  logic abandon;
  logic group_open_q;
  logic [GROUP_W-1:0] group_sent_q;
  logic no_more;
  logic last_now;
  logic [COUNT_W-1:0] checks_q;
  logic [COUNT_W-1:0] relocs_q;
  logic [COUNT_W-1:0] remaps_q;
  logic [DROP_COUNT_W-1:0] drop_now;
  logic rec_drop_valid_q;
  logic [DROP_COUNT_W-1:0] rec_drop_count_q;
  logic evt_relocation_q;

  assign gc_rsp = map_rsp_valid && (map_rsp.src == MSRC_GC);
  assign check_rsp = gc_rsp && (map_rsp.op == MOP_GC_CHECK);
  assign remap_rsp = gc_rsp && (map_rsp.op == MOP_REMAP);
  assign check_live = check_rsp && map_rsp.applied && !map_rsp.error;

  // candidate, live and remap queues, each sized for every GC slot
  ppl_ram_1r1w #(
      .WORDS (GC_SLOTS),
      .data_t(unit_info_t),
      .MASK_W(1)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(table_read),
      .rd_addr(table_addr[INDEX_W-1:0]),
      .rd_data(table_data),
      .wr_en(cand_valid),
      .wr_addr(cand_slot[INDEX_W-1:0]),
      .wr_data(cand_info),
      .wr_mask(1'b1)
  );

  ppl_fifo #(
      .DEPTH  (GC_SLOTS),
      .data_t (gc_slot_t),
      .USE_RAM(1'b1)
  ) u_checks (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cand_valid),
      .in_ready(check_room),
      .in_data(cand_slot),
      .out_valid(check_valid),
      .out_ready(check_pop),
      .out_data(check_slot),
      .count()
  );

  ppl_fifo #(
      .DEPTH  (GC_SLOTS),
      .data_t (gc_slot_t),
      .USE_RAM(1'b1)
  ) u_live (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(check_live),
      .in_ready(live_room),
      .in_data(map_rsp.gc_slot),
      .out_valid(live_valid),
      .out_ready(live_pop),
      .out_data(live_slot),
      .count(live_count)
  );

  ppl_fifo #(
      .DEPTH  (GC_SLOTS),
      .data_t (remap_t),
      .USE_RAM(1'b1)
  ) u_remaps (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gcd_valid),
      .in_ready(remap_room),
      .in_data({gcd_gc_slot, gcd_ppa}),
      .out_valid(remap_valid),
      .out_ready(remap_pop),
      .out_data(remap_entry),
      .count()
  );

  // A unit is held back until the one after it is known, so the unit that closes a group
  // always carries gcu_last and no admitted group is left open in the stream.
  assign no_more = (checks_q == '0) && !cand_valid && !reads_flying;
  assign last_now = (group_sent_q == GROUP_LAST) || dump_q ||
      ((live_count == COUNT_W'(1)) && no_more);

  assign gq_room = (gq_count + OUT_COUNT_W'(rd_valid_q && (rd_kind_q != READ_UNIT))) < OUT_FULL;
  assign gcu_room = (gcu_count + OUT_COUNT_W'(rd_valid_q && (rd_kind_q == READ_UNIT))) < OUT_FULL;

  assign sel_remap = remap_valid && gq_room;
  assign sel_unit = !sel_remap && group_open_q && live_valid && gcu_room &&
      ((live_count > COUNT_W'(1)) || last_now);
  assign sel_check = !sel_remap && !sel_unit && check_valid && gq_room && !dump_q;
  assign table_read = sel_remap || sel_unit || sel_check;

  always_comb begin
    if (sel_remap) begin
      table_addr = remap_entry.slot;
    end else if (sel_unit) begin
      table_addr = live_slot;
    end else begin
      table_addr = check_slot;
    end
  end

  // A dump starts no relocation, so queued checks and ungrouped live units are let go. The
  // program request is held back at once and the queues drain from the next cycle. A program
  // admission still waiting when the dump starts is left to its grant and then abandoned,
  // because the energy unit may hold it for good and the dump must not wait for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_q <= 1'b0;
    end else begin
      dump_q <= dump_active;
    end
  end

  assign check_drop_free = dump_q && check_valid;
  assign check_drop_slot = check_slot;
  assign live_drop_free = dump_q && live_valid && !group_open_q;
  assign abandon = program_gnt && (dump_active || dump_q);
  assign live_drop_slot = live_slot;

  assign check_pop = sel_check || check_drop_free;
  assign live_pop = sel_unit || live_drop_free;
  assign remap_pop = sel_remap;

  assign check_miss_free = check_rsp && !check_live;
  assign check_miss_slot = map_rsp.gc_slot;
  assign remap_free = sel_remap;
  assign remap_slot = remap_entry.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_kind_q  <= READ_CHECK;
    end else begin
      rd_valid_q <= table_read;
      if (sel_remap) begin
        rd_kind_q <= READ_REMAP;
      end else if (sel_unit) begin
        rd_kind_q <= READ_UNIT;
      end else begin
        rd_kind_q <= READ_CHECK;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_read) begin
      rd_slot_q <= table_addr;
      rd_new_ppa_q <= remap_entry.ppa;
      rd_last_q <= last_now;
    end
  end

  // map operations
  always_comb begin
    gq_entry = '0;
    gq_entry.src = MSRC_GC;
    gq_entry.lpa = table_data.lpa;
    gq_entry.gc_slot = rd_slot_q;
    gq_entry.expected = entry_from_ppa(table_data.ppa);
    if (rd_kind_q == READ_REMAP) begin
      gq_entry.op  = MOP_REMAP;
      gq_entry.ppa = entry_from_ppa(rd_new_ppa_q);
    end else begin
      gq_entry.op  = MOP_GC_CHECK;
      gq_entry.ppa = entry_from_ppa(table_data.ppa);
    end
  end

  assign gq_push = rd_valid_q && (rd_kind_q != READ_UNIT);

  ppl_fifo #(
      .DEPTH  (OUT_DEPTH),
      .data_t (map_req_t),
      .USE_RAM(1'b0)
  ) u_gq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gq_push),
      .in_ready(gq_in_ready),
      .in_data(gq_entry),
      .out_valid(gq_valid),
      .out_ready(gq_ready),
      .out_data(gq_req),
      .count(gq_count)
  );

  // units into the GC stream
  assign gcu_entry.last = rd_last_q;
  assign gcu_entry.slot = rd_slot_q;
  assign gcu_entry.lpa = table_data.lpa;
  assign gcu_entry.ppa = table_data.ppa;
  assign gcu_push = rd_valid_q && (rd_kind_q == READ_UNIT);

  ppl_fifo #(
      .DEPTH  (OUT_DEPTH),
      .data_t (gcu_t),
      .USE_RAM(1'b0)
  ) u_gcu (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gcu_push),
      .in_ready(gcu_in_ready),
      .in_data(gcu_entry),
      .out_valid(gcu_valid),
      .out_ready(gcu_ready),
      .out_data(gcu_out),
      .count(gcu_count)
  );

  assign gcu_gc_slot = gcu_out.slot;
  assign gcu_lpa = gcu_out.lpa;
  assign gcu_old_ppa = gcu_out.ppa;
  assign gcu_last = gcu_out.last;

  // program groups, each admitted for a full page of records
  assign want_program = !group_open_q && !program_pending && (live_count != '0) && !dump_active;

  // records that will never come: an abandoned program, the rest of a short group, and each
  // unit the write buffer dropped
  always_comb begin
    drop_now = DROP_COUNT_W'(gcx_valid);
    if (abandon) begin
      drop_now = drop_now + DROP_COUNT_W'(GROUP_UNITS);
    end else if (sel_unit && last_now) begin
      drop_now = drop_now + DROP_COUNT_W'(GROUP_LAST - group_sent_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open_q <= 1'b0;
      group_sent_q <= '0;
      rec_drop_valid_q <= 1'b0;
      rec_drop_count_q <= '0;
    end else begin
      rec_drop_valid_q <= drop_now != '0;
      rec_drop_count_q <= drop_now;
      if (abandon) begin
        group_open_q <= 1'b0;
      end else if (program_gnt) begin
        group_open_q <= 1'b1;
        group_sent_q <= '0;
      end else if (sel_unit) begin
        group_sent_q <= group_sent_q + 1'b1;
        if (last_now) begin
          group_open_q <= 1'b0;
        end
      end
    end
  end

  assign rec_drop_valid = rec_drop_valid_q;
  assign rec_drop_count = rec_drop_count_q;

  // outstanding checks and relocations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_q <= '0;
      relocs_q <= '0;
      remaps_q <= '0;
      evt_relocation_q <= 1'b0;
    end else begin
      checks_q <= checks_q + COUNT_W'(cand_valid) - COUNT_W'(check_rsp) - COUNT_W'(check_drop_free);
      relocs_q <= relocs_q + COUNT_W'(sel_unit) - COUNT_W'(remap_rsp) - COUNT_W'(gcx_valid);
      remaps_q <= remaps_q + COUNT_W'(gcd_valid) - COUNT_W'(remap_rsp);
      evt_relocation_q <= remap_rsp && map_rsp.applied && !map_rsp.error;
    end
  end

  assign evt_relocation = evt_relocation_q;
  assign busy = (checks_q != '0) || (relocs_q != '0) || (live_count != '0) || group_open_q ||
      (program_pending && !dump_q) || cand_valid;

  // A dump waits for checks in the map, for the units still to be handed over and for the remaps
  // of programs that finished. The write buffer drops the units whose program is not yet at a
  // sequencer, so those are not waited for. A remap counts from its program's status, because
  // one may already wait in the table read or the map queue when the dump starts.
  assign drain_busy = (checks_q != '0) || (dump_q ? (remaps_q != '0) : (relocs_q != '0)) ||
      (live_count != '0) || group_open_q || gcu_push || (gcu_count != '0) ||
      (program_pending && !dump_q) || cand_valid;

  assign wbuf_drop_free = gcx_valid;
  assign wbuf_drop_slot = gcx_gc_slot;

  // units of the victim from the candidate to the result of the check or of the remap
  assign pending = RELOC_COUNT_W'(checks_q) + RELOC_COUNT_W'(live_count) + RELOC_COUNT_W'(relocs_q);

  ppl_handshake_check #(
      .payload_t(map_req_t)
  ) u_gq_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(gq_valid),
      .ready(gq_ready),
      .payload(gq_req)
  );

  ppl_handshake_check #(
      .payload_t(gcu_t)
  ) u_gcu_check (
      .clk(clk),
      .rst_n(rst_n),
      .valid(gcu_valid),
      .ready(gcu_ready),
      .payload(gcu_out)
  );

  // verilog_format: off
  a_check_room :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> check_room);
  a_live_room :
  assert property (@(posedge clk) disable iff (!rst_n) check_live |-> live_room);
  a_remap_room :
  assert property (@(posedge clk) disable iff (!rst_n) gcd_valid |-> remap_room);
  a_gq_room :
  assert property (@(posedge clk) disable iff (!rst_n) gq_push |-> gq_in_ready);
  a_gcu_room :
  assert property (@(posedge clk) disable iff (!rst_n) gcu_push |-> gcu_in_ready);
  a_check_expected :
  assert property (@(posedge clk) disable iff (!rst_n) check_rsp |-> checks_q != '0);
  a_remap_expected :
  assert property (@(posedge clk) disable iff (!rst_n) remap_rsp |-> relocs_q != '0);
  a_gcd_expected :
  assert property (@(posedge clk) disable iff (!rst_n) gcd_valid |-> relocs_q != '0);
  a_drop_expected :
  assert property (@(posedge clk) disable iff (!rst_n) gcx_valid |-> relocs_q != '0);
  a_drained_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !drain_busy |-> !gq_valid && !gcu_valid);
  a_remaps_within_relocs :
  assert property (@(posedge clk) disable iff (!rst_n) remaps_q <= relocs_q);
  a_gc_ops_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      gc_rsp |-> (map_rsp.op == MOP_GC_CHECK) || (map_rsp.op == MOP_REMAP));
  a_grant_closed :
  assert property (@(posedge clk) disable iff (!rst_n) program_gnt |-> !group_open_q);
  a_group_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_open_q |-> group_sent_q <= GROUP_LAST);
  a_group_has_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_open_q || (program_pending && !dump_q) |-> live_count != '0);
  a_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (checks_q <= COUNT_W'(GC_SLOTS)) && (relocs_q <= COUNT_W'(GC_SLOTS)));
  a_pending_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (checks_q != '0) || (relocs_q != '0) || (live_count != '0) |-> pending != '0);
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({gq_valid, gcu_valid, want_program, rec_drop_valid, busy}));
  // verilog_format: on

endmodule
