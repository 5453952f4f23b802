module ppl_map_eval #(
    parameter type map_req_t = ppl_pkg::map_req_t
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [ppl_map_pkg::ORDER_W-1:0] in_order,
    input map_req_t in_req,
    input ppl_pkg::entry_t in_found,
    input logic in_error,
    input logic in_credit,
    input ppl_map_pkg::beat_t map_beat,
    input logic fatal,

    output logic dur_rd_valid,
    output ppl_pkg::slot_t dur_rd_slot,
    input ppl_pkg::entry_t dur_rd_data,
    input logic dur_rd_superseded,

    output logic out_valid,
    output ppl_map_pkg::retire_t out_result,
    output ppl_map_pkg::write_t out_write
);

  import ppl_pkg::*;
  import ppl_map_pkg::*;

  typedef struct packed {
    logic [ORDER_W-1:0] order;
    map_req_t req;
    entry_t found;
    logic error;
    logic credit;
  } eval_t;

  typedef struct packed {
    logic  found_tag;
    logic  found_unmapped;
    logic  found_ppa;
    logic  hit_self;
    logic  hit_expected;
    beat_t beat;
  } class_t;

  // classify and ask the ledger, wait, then decide with its answer
  logic   e1_valid_q;
  eval_t  e1_q;
  class_t e1_class;
  logic   e2_valid_q;
  eval_t  e2_q;
  class_t e2_class_q;
  logic   e3_valid_q;
  eval_t  e3_q;
  class_t e3_class_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= in_valid;
      e2_valid_q <= e1_valid_q;
      e3_valid_q <= e2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      e1_q.order <= in_order;
      e1_q.req <= in_req;
      e1_q.found <= in_found;
      e1_q.error <= in_error;
      e1_q.credit <= in_credit;
    end
    e2_q <= e1_q;
    e2_class_q <= e1_class;
    e3_q <= e2_q;
    e3_class_q <= e2_class_q;
  end

  assign e1_class.found_tag = entry_is_tag(e1_q.found);
  assign e1_class.found_unmapped = entry_is_unmapped(e1_q.found);
  assign e1_class.found_ppa = entry_is_ppa(e1_q.found);
  assign e1_class.hit_self = e1_q.found == entry_from_tag(e1_q.req.slot);
  assign e1_class.hit_expected = e1_q.found == e1_q.req.expected;
  assign e1_class.beat = map_beat + beat_t'(e1_q.req.lpa[LPA_W-1:WORD_W]);

  // ledger read for a commit or a trim that found a tag
  assign dur_rd_valid = e1_valid_q &&
      ((e1_q.req.op == MOP_COMMIT) || (e1_q.req.op == MOP_TRIM && !e1_q.error && e1_class.found_tag));
  assign dur_rd_slot = (e1_q.req.op == MOP_COMMIT) ? e1_q.req.slot : entry_slot(e1_q.found);

  // The write buffer decides a dump commit by its own record of the slot, because DRAM may have
  // taken a failed op's write to the entry, or may refuse the entry itself. The map is discarded
  // after the dump, so the entry read back is not needed.
  logic dump_commit;
  logic commit_hit;

  assign dump_commit = (e3_q.req.op == MOP_COMMIT) && (e3_q.req.src == MSRC_DUMP);
  assign commit_hit  = dump_commit ? !dur_rd_superseded : e3_class_q.hit_self;

  // the rule of each op
  retire_t result;
  logic write;
  entry_t value;

  always_comb begin
    result = '0;
    write = 1'b0;
    value = ENTRY_UNMAPPED;
    result.order = e3_q.order;
    result.op = e3_q.req.op;
    result.src = e3_q.req.src;
    result.hz = e3_q.req.hz;
    result.lpa = e3_q.req.lpa;
    result.slot = e3_q.req.slot;
    result.gc_slot = e3_q.req.gc_slot;
    result.cmd_id = e3_q.req.cmd_id;
    result.trim_last = e3_q.req.trim_last;
    result.dest = e3_q.req.dest;
    result.found = e3_q.found;
    result.credit = e3_q.credit;
    result.error = (e3_q.error && !dump_commit) || (fatal && e3_q.req.src != MSRC_DUMP);
    result.delta_new = ENTRY_UNMAPPED;
    result.delta_old = e3_q.found;

    case (e3_q.req.op)
      MOP_LOOKUP: begin
        result.sevt_valid = e3_class_q.found_tag;
        result.sevt_kind  = SEV_PIN;
        result.sevt_slot  = entry_slot(e3_q.found);
        result.flash_read = e3_class_q.found_ppa;
      end
      MOP_INSTALL: begin
        write = 1'b1;
        value = entry_from_tag(e3_q.req.slot);
        result.applied = 1'b1;
        result.sevt_valid = 1'b1;
        result.sevt_kind = SEV_INSTALL;
        result.sevt_slot = e3_q.req.slot;
        result.sevt_inherit = e3_class_q.found_tag;
      end
      MOP_COMMIT: begin
        result.sevt_valid = 1'b1;
        result.sevt_slot  = e3_q.req.slot;
        if (commit_hit) begin
          write = 1'b1;
          value = e3_q.req.ppa;
          result.applied = 1'b1;
          result.sevt_kind = SEV_COMMIT_HIT;
          result.delta_valid = 1'b1;
          result.delta_reason = (e3_q.req.src == MSRC_DUMP) ? DR_DUMP : DR_COMMIT;
          result.delta_old = dur_rd_data;
          result.delta_new = e3_q.req.ppa;
        end else begin
          result.sevt_kind = SEV_COMMIT_MISS;
        end
      end
      MOP_REMAP: begin
        if (e3_class_q.hit_expected) begin
          write = 1'b1;
          value = e3_q.req.ppa;
          result.applied = 1'b1;
          result.delta_valid = 1'b1;
          result.delta_reason = DR_REMAP;
          result.delta_old = e3_q.req.expected;
          result.delta_new = e3_q.req.ppa;
        end
      end
      MOP_GC_CHECK: begin
        result.applied = e3_class_q.hit_expected;
      end
      MOP_TRIM: begin
        if (!e3_class_q.found_unmapped) begin
          write = 1'b1;
          result.applied = 1'b1;
          result.delta_reason = DR_TRIM;
          if (e3_class_q.found_tag) begin
            result.sevt_valid  = 1'b1;
            result.sevt_kind   = SEV_TRIM_TAG;
            result.sevt_slot   = entry_slot(e3_q.found);
            result.delta_valid = !entry_is_unmapped(dur_rd_data);
            result.delta_old   = dur_rd_data;
          end else begin
            result.delta_valid = 1'b1;
          end
        end
      end
      MOP_REPLAY: begin
        write = 1'b1;
        value = e3_q.req.ppa;
        result.applied = 1'b1;
      end
      default: begin
      end
    endcase

    result.write = write && !result.error;
    result.early = result.write && (e3_q.req.op == MOP_REPLAY);
  end

  assign out_valid = e3_valid_q;
  assign out_result = result;
  assign out_write.early = result.early;
  assign out_write.dump_commit = dump_commit;
  assign out_write.beat = e3_class_q.beat;
  assign out_write.data.word = e3_q.req.lpa[WORD_W-1:0];
  assign out_write.data.value = value;

  a_dur_rd_timing :
  assert property (@(posedge clk) disable iff (!rst_n) dur_rd_valid |-> ##2 e3_valid_q);
  a_commit_own_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      e3_valid_q && result.write && e3_q.req.op == MOP_COMMIT && !dump_commit |->
      e3_q.found == entry_from_tag(
      e3_q.req.slot
  ));
  a_remap_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      e3_valid_q && result.write && e3_q.req.op == MOP_REMAP |-> e3_q.found == e3_q.req.expected);
  a_no_write_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      e3_valid_q && e3_q.error && !dump_commit |-> !result.write);
  a_dump_commit_kept :
  assert property (@(posedge clk) disable iff (!rst_n) e3_valid_q && dump_commit |-> !result.error);
  a_only_dump_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n)
      e3_valid_q && result.write && fatal |-> e3_q.req.src == MSRC_DUMP);
  a_delta_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) e3_valid_q && result.delta_valid |-> e3_q.credit);

endmodule
