module ppl_blk
  import ppl_blk_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type delta_t = ppl_pkg::delta_t,
    parameter type place_req_t = ppl_pkg::place_req_t,
    parameter type place_rsp_t = ppl_pkg::place_rsp_t,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t,
    parameter type summary_t = ppl_pkg::summary_entry_t,
    parameter type sweep_entry_t = ppl_pkg::sweep_entry_t
) (
    input logic clk,
    input logic rst_n,
    input logic init_start,
    output logic init_done,
    input logic dump_log,
    input logic dump_active,
    output logic dump_sb_valid,
    output logic [ppl_pkg::SB_W-1:0] dump_sb,
    input logic close_start,
    output logic close_done,
    input logic sum_wr_valid,
    output logic sum_wr_ready,
    input logic [ppl_pkg::SB_W-1:0] sum_wr_sb,
    input summary_t sum_wr_entry,
    input logic sum_wr_count_only,
    input logic bevt_apply_valid,
    output logic bevt_apply_ready,
    input blk_evt_t bevt_apply,
    input logic delta_valid,
    // the counts need only the old and new entries of a delta
    /* verilator lint_off UNUSEDSIGNAL */
    input delta_t delta,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pend_add_valid,
    input logic [ppl_pkg::SB_W-1:0] pend_add_sb,
    input logic [PEND_COUNT_W-1:0] pend_add_count,
    input logic pend_sub_valid,
    input logic [ppl_pkg::SB_W-1:0] pend_sub_sb,
    input logic [PEND_COUNT_W-1:0] pend_sub_count,
    input logic pend_dec_valid,
    input logic [ppl_pkg::SB_W-1:0] pend_dec_sb,
    input logic place_req_valid,
    output logic place_req_ready,
    input place_req_t place_req,
    output logic place_rsp_valid,
    output place_rsp_t place_rsp,
    input ppl_pkg::seq_t durable_seq,
    input logic durable_valid,
    input ppl_pkg::seq_t cur_seq,
    output logic bevt_valid,
    input logic bevt_ready,
    output blk_evt_t bevt,
    input logic [RD_COUNT_W-1:0] rd_lookup_count,
    input logic [RD_COUNT_W-1:0] rd_queued_count,
    output logic adm_req_valid,
    output logic [ADM_KIND_W-1:0] adm_req_kind,
    output logic [ADM_AMOUNT_W-1:0] adm_req_amount,
    input logic adm_gnt,
    output logic ers_req_valid,
    input logic ers_req_ready,
    output logic [FOP_DATA_W-1:0] ers_req_data,
    output logic ers_req_last,
    input logic ers_sts_valid,
    input logic [FOP_DATA_W-1:0] ers_sts_data,
    input logic ers_sts_last,
    input logic bad_valid,
    input logic [ppl_pkg::SB_W-1:0] bad_sb,
    input logic [ppl_pkg::DIE_W-1:0] bad_die,
    input logic log_erase_valid,
    output logic log_erase_ready,
    input logic [ppl_pkg::SB_W-1:0] log_erase_sb,
    input logic [ppl_pkg::MAX_DIES-1:0] log_erase_dies,
    output logic log_erase_done,
    output logic [ppl_pkg::MAX_DIES-1:0] log_erase_failed,
    input logic [ppl_pkg::SB_W:0] host_reserve,
    output logic hold_blk,
    output logic [ppl_pkg::SB_W:0] free_count,
    input logic tbl_rd_valid,
    output logic tbl_rd_ready,
    input logic [ppl_pkg::SB_W-1:0] tbl_rd_sb,
    output logic tbl_rd_rsp_valid,
    output summary_t tbl_rd_rsp,
    input logic sweep_req_valid,
    output logic sweep_req_ready,
    input logic [ppl_pkg::SB_W-1:0] sweep_req_sb,
    output logic sweep_rsp_valid,
    output sweep_entry_t sweep_rsp,
    input logic victim_valid,
    input logic [ppl_pkg::SB_W-1:0] victim_sb,
    input logic victim_done,
    input logic victim_retire,
    input logic [RELOC_COUNT_W-1:0] victim_relocs
);

  localparam int unsigned BANKS = 2 * (Cfg.host_streams + 2);
  localparam int unsigned ERASED_COUNT_W = $clog2(erased_depth(Cfg) + 1);
  localparam sb_t LOG_FIRST = sb_t'(Cfg.log_sb_first);
  localparam sb_t LOG_LAST = sb_t'(Cfg.log_sb_first + Cfg.log_sb_count - 1);

  // table
  logic [TABLE_SOURCES-1:0] table_valid;
  logic [TABLE_SOURCES-1:0] table_ready;
  table_op_t table_op[TABLE_SOURCES];
  logic table_rsp_valid;
  table_rsp_t table_rsp;
  logic table_wr_valid;
  sb_t table_wr_sb;
  table_op_e table_wr_kind;
  ppl_pkg::sb_state_e table_wr_state;

  ppl_blk_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid(table_valid),
      .op_ready(table_ready),
      .op(table_op),
      .rsp_valid(table_rsp_valid),
      .rsp(table_rsp),
      .wr_valid(table_wr_valid),
      .wr_sb(table_wr_sb),
      .wr_kind(table_wr_kind),
      .wr_state(table_wr_state)
  );

  // format and mount sequence
  logic walk_step;
  logic walk_push;
  sb_t  walk_sb;
  logic pool_empty;
  logic pool_drain;
  logic import_enable;
  logic close_enable;
  logic close_walked;
  logic dump_request;
  logic dump_erased;
  logic dump_enable;
  logic dump_open;
  logic mounted;

  ppl_blk_init #(
      .Cfg(Cfg)
  ) u_init (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(init_start),
      .init_done(init_done),
      .dump_log(dump_log),
      .close_start(close_start),
      .close_done(close_done),
      .walk_op_valid(table_valid[TSRC_INIT]),
      .walk_op_ready(table_ready[TSRC_INIT]),
      .walk_op(table_op[TSRC_INIT]),
      .walk_step(walk_step),
      .walk_push(walk_push),
      .walk_sb(walk_sb),
      .pool_empty(pool_empty),
      .pool_drain(pool_drain),
      .import_enable(import_enable),
      .close_enable(close_enable),
      .close_walked(close_walked),
      .dump_request(dump_request),
      .dump_erased(dump_erased),
      .dump_enable(dump_enable),
      .dump_open(dump_open),
      .mounted(mounted)
  );

  // Reserved erases come from the log writer once mounted. Format leaves superblock 0 and the log
  // superblocks to recovery.
  logic reserved_valid;
  logic reserved_ready;
  logic reserved_done;

  assign reserved_valid  = mounted && log_erase_valid;
  assign log_erase_ready = mounted && reserved_ready;
  assign log_erase_done  = mounted && reserved_done;

  // registered updates
  logic old_valid_q;
  sb_t old_sb_q;
  logic new_valid_q;
  sb_t new_sb_q;
  logic add_valid_q;
  sb_t add_sb_q;
  pend_count_t add_count_q;
  logic sub_valid_q;
  sb_t sub_sb_q;
  pend_count_t sub_count_q;
  logic done_valid_q;
  sb_t done_sb_q;

  ppl_blk_updates #(
      .delta_t(delta_t)
  ) u_updates (
      .clk(clk),
      .rst_n(rst_n),
      .delta_valid(delta_valid),
      .delta(delta),
      .pend_add_valid(pend_add_valid),
      .pend_add_sb(pend_add_sb),
      .pend_add_count(pend_add_count),
      .pend_sub_valid(pend_sub_valid),
      .pend_sub_sb(pend_sub_sb),
      .pend_sub_count(pend_sub_count),
      .pend_dec_valid(pend_dec_valid),
      .pend_dec_sb(pend_dec_sb),
      .old_valid(old_valid_q),
      .old_sb(old_sb_q),
      .new_valid(new_valid_q),
      .new_sb(new_sb_q),
      .add_valid(add_valid_q),
      .add_sb(add_sb_q),
      .add_count(add_count_q),
      .sub_valid(sub_valid_q),
      .sub_sb(sub_sb_q),
      .sub_count(sub_count_q),
      .done_valid(done_valid_q),
      .done_sb(done_sb_q)
  );

  // count memories
  logic query_hit_now;
  logic query_bank_closing;
  vcount_t query_bank_count;
  vcount_t query_bank_added;
  logic query_valid_q;
  sb_t query_sb_q;
  sb_t query_stage_sb_q;
  logic dec_valid;
  sb_t dec_sb;
  logic set_valid;
  sb_t set_sb;
  vcount_t set_added;
  logic open_set_valid;
  sb_t open_set_sb;
  vcount_t open_set_added;
  logic import_set_valid;
  sb_t import_set_sb;
  vcount_t import_set_added;
  logic close_query;
  sb_t close_query_sb;
  logic query_take;
  sb_t query_sb;
  logic query_rsp_valid;
  vcount_t query_count;
  logic empty_valid;
  release_t empty;

  ppl_blk_count #(
      .Cfg(Cfg)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .dec_valid(dec_valid),
      .dec_sb(dec_sb),
      .cur_seq(cur_seq),
      .set_valid(set_valid),
      .set_sb(set_sb),
      .set_added(set_added),
      .clear_valid(walk_step),
      .clear_sb(walk_sb),
      .query_valid(query_valid_q),
      .query_sb(query_sb_q),
      .query_bank_hit(query_hit_now),
      .query_bank_closing(query_bank_closing),
      .query_bank_count(query_bank_count),
      .query_bank_added(query_bank_added),
      .query_rsp_valid(query_rsp_valid),
      .query_count(query_count),
      .empty_valid(empty_valid),
      .empty(empty)
  );

  // free and erased pools
  logic close_push;
  logic release_free_valid;
  sb_t release_free_sb;
  logic drain_pop;
  logic free_valid;
  logic free_ready;
  sb_t free_sb;
  logic erased_in_valid;
  logic erased_in_ready;
  sb_t erased_in;
  logic erased_out_valid;
  logic erased_out_ready;
  sb_t erased_out;
  logic [ERASED_COUNT_W-1:0] erased_count;
  logic opened;
  sb_t opened_sb;
  logic retired;
  sb_t retired_sb;
  logic pool_pushed;
  sb_t pool_pushed_sb;

  assign close_push = table_wr_valid && table_wr_kind == TOP_MOUNT_CLOSE && table_wr_state == ppl_pkg::SBS_FREE;

  ppl_blk_pools #(
      .Cfg(Cfg)
  ) u_pools (
      .clk(clk),
      .rst_n(rst_n),
      .mounted(mounted),
      .walk_push(walk_push),
      .walk_sb(walk_sb),
      .close_push(close_push),
      .close_sb(table_wr_sb),
      .release_valid(release_free_valid),
      .release_sb(release_free_sb),
      .drain(pool_drain),
      .drain_pop(drain_pop),
      .pool_empty(pool_empty),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_sb(free_sb),
      .erased_in_valid(erased_in_valid),
      .erased_in_ready(erased_in_ready),
      .erased_in_sb(erased_in),
      .erased_valid(erased_out_valid),
      .erased_ready(erased_out_ready),
      .erased_sb(erased_out),
      .erased_count(erased_count),
      .opened(opened),
      .retired(retired),
      .host_reserve(host_reserve),
      .hold_blk(hold_blk),
      .free_count(free_count),
      .pushed(pool_pushed),
      .pushed_sb(pool_pushed_sb)
  );

  // block events
  logic bad_applied;
  logic erase_evt_valid;
  logic erase_evt_ready;
  blk_evt_t erase_evt;
  logic open_evt_valid;
  logic open_evt_ready;
  blk_evt_t open_evt;
  logic retire_evt_valid;
  logic retire_evt_ready;
  blk_evt_t retire_evt;
  ticket_t evt_pushed;
  ticket_t evt_sent;

  ppl_blk_events #(
      .Cfg(Cfg),
      .blk_evt_t(blk_evt_t)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .bad_valid(bad_valid),
      .bad_sb(bad_sb),
      .bad_die(bad_die),
      .mark_op_valid(table_valid[TSRC_BAD]),
      .mark_op_ready(table_ready[TSRC_BAD]),
      .mark_op(table_op[TSRC_BAD]),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp(table_rsp),
      .bad_applied(bad_applied),
      .erase_evt_valid(erase_evt_valid),
      .erase_evt_ready(erase_evt_ready),
      .erase_evt(erase_evt),
      .open_evt_valid(open_evt_valid),
      .open_evt_ready(open_evt_ready),
      .open_evt(open_evt),
      .retire_evt_valid(retire_evt_valid),
      .retire_evt_ready(retire_evt_ready),
      .retire_evt(retire_evt),
      .bevt_valid(bevt_valid),
      .bevt_ready(bevt_ready),
      .bevt(bevt),
      .evt_pushed(evt_pushed),
      .evt_sent(evt_sent)
  );

  // open superblocks and placement
  logic dump_ready;
  sb_t dump_candidate;
  logic close_release_valid;
  logic close_release_ready;
  release_t close_release;
  logic [BANKS-1:0] bank_held;
  logic [BANKS-1:0] bank_member;
  sb_t bank_sb[BANKS];

  ppl_blk_open #(
      .Cfg(Cfg),
      .place_req_t(place_req_t),
      .place_rsp_t(place_rsp_t),
      .blk_evt_t(blk_evt_t)
  ) u_open (
      .clk(clk),
      .rst_n(rst_n),
      .mounted(mounted),
      .place_req_valid(place_req_valid),
      .place_req_ready(place_req_ready),
      .place_req(place_req),
      .place_rsp_valid(place_rsp_valid),
      .place_rsp(place_rsp),
      .old_valid(old_valid_q),
      .old_sb(old_sb_q),
      .new_valid(new_valid_q),
      .new_sb(new_sb_q),
      .add_valid(add_valid_q),
      .add_sb(add_sb_q),
      .add_count(add_count_q),
      .sub_valid(sub_valid_q),
      .sub_sb(sub_sb_q),
      .sub_count(sub_count_q),
      .done_valid(done_valid_q),
      .done_sb(done_sb_q),
      .bad_valid(bad_applied),
      .bad_sb(table_rsp.sb),
      .bad_dies(table_rsp.dies),
      .dec_valid(dec_valid),
      .dec_sb(dec_sb),
      .set_valid(open_set_valid),
      .set_sb(open_set_sb),
      .set_added(open_set_added),
      .erased_valid(erased_out_valid),
      .erased_ready(erased_out_ready),
      .erased_sb(erased_out),
      .dump_enable(dump_enable),
      .dump_valid(dump_erased),
      .dump_ready(dump_ready),
      .dump_candidate(dump_candidate),
      .open_op_valid(table_valid[TSRC_OPEN]),
      .open_op_ready(table_ready[TSRC_OPEN]),
      .open_op(table_op[TSRC_OPEN]),
      .close_op_valid(table_valid[TSRC_CLOSE]),
      .close_op_ready(table_ready[TSRC_CLOSE]),
      .close_op(table_op[TSRC_CLOSE]),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp(table_rsp),
      .evt_valid(open_evt_valid),
      .evt_ready(open_evt_ready),
      .evt(open_evt),
      .evt_pushed(evt_pushed),
      .evt_sent(evt_sent),
      .release_valid(close_release_valid),
      .release_ready(close_release_ready),
      .release_rec(close_release),
      .cur_seq(cur_seq),
      .query_sb(query_stage_sb_q),
      .query_hit(query_hit_now),
      .query_closing(query_bank_closing),
      .query_count(query_bank_count),
      .query_added(query_bank_added),
      .opened(opened),
      .opened_sb(opened_sb),
      .dump_open(dump_open),
      .dump_sb(dump_sb),
      .bank_held(bank_held),
      .bank_member(bank_member),
      .bank_sb(bank_sb)
  );

  assign dump_sb_valid = dump_open;

  // erases
  ppl_blk_erase #(
      .Cfg(Cfg),
      .blk_evt_t(blk_evt_t)
  ) u_erase (
      .clk(clk),
      .rst_n(rst_n),
      .ahead_enable(mounted),
      .dump_active(dump_active),
      .dump_request(dump_request),
      .dump_quiet(1'b1),
      .erased_count(erased_count),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_sb(free_sb),
      .reserved_valid(reserved_valid),
      .reserved_ready(reserved_ready),
      .reserved_sb(log_erase_sb),
      .reserved_dies(log_erase_dies),
      .reserved_done(reserved_done),
      .reserved_failed(log_erase_failed),
      .erased_valid(erased_in_valid),
      .erased_ready(erased_in_ready),
      .erased_sb(erased_in),
      .dump_valid(dump_erased),
      .dump_ready(dump_ready),
      .dump_sb(dump_candidate),
      .start_op_valid(table_valid[TSRC_ERASE_START]),
      .start_op_ready(table_ready[TSRC_ERASE_START]),
      .start_op(table_op[TSRC_ERASE_START]),
      .done_op_valid(table_valid[TSRC_ERASE_DONE]),
      .done_op_ready(table_ready[TSRC_ERASE_DONE]),
      .done_op(table_op[TSRC_ERASE_DONE]),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp(table_rsp),
      .adm_req_valid(adm_req_valid),
      .adm_req_kind(adm_req_kind),
      .adm_req_amount(adm_req_amount),
      .adm_gnt(adm_gnt),
      .ers_req_valid(ers_req_valid),
      .ers_req_ready(ers_req_ready),
      .ers_req_data(ers_req_data),
      .ers_req_last(ers_req_last),
      .ers_sts_valid(ers_sts_valid),
      .ers_sts_data(ers_sts_data),
      .ers_sts_last(ers_sts_last),
      .evt_valid(erase_evt_valid),
      .evt_ready(erase_evt_ready),
      .evt(erase_evt),
      .retired(retired),
      .retired_sb(retired_sb)
  );

  // release, read drain and return to the free pool
  logic hold_valid;
  sb_t  hold_sb;
  logic relocating;

  assign relocating = victim_relocs != '0;

  ppl_blk_release #(
      .Cfg(Cfg)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .empty_valid(empty_valid),
      .empty(empty),
      .close_valid(close_release_valid),
      .close_ready(close_release_ready),
      .close_rec(close_release),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .cur_seq(cur_seq),
      .rd_lookup_count(rd_lookup_count),
      .rd_queued_count(rd_queued_count),
      .hold_valid(hold_valid),
      .hold_sb(hold_sb),
      .relocating(relocating),
      .release_op_valid(table_valid[TSRC_RELEASE]),
      .release_op_ready(table_ready[TSRC_RELEASE]),
      .release_op(table_op[TSRC_RELEASE]),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp(table_rsp),
      .free_op_valid(table_valid[TSRC_DRAIN]),
      .free_op_ready(table_ready[TSRC_DRAIN]),
      .free_op(table_op[TSRC_DRAIN]),
      .free_valid(release_free_valid),
      .free_sb(release_free_sb)
  );

  // The summary and the sweep take turns in the table arbiter, so only one of them is granted in a cycle.
  logic sweep_take;

  assign table_valid[TSRC_SUMMARY] = tbl_rd_valid && mounted;
  assign tbl_rd_ready = table_ready[TSRC_SUMMARY];
  assign sweep_take = sweep_req_valid && sweep_req_ready;
  assign query_take = (tbl_rd_valid && tbl_rd_ready) || sweep_take || close_query;
  assign query_sb = close_query ? close_query_sb : (sweep_take ? sweep_req_sb : tbl_rd_sb);

  always_comb begin
    table_op[TSRC_SUMMARY] = '0;
    table_op[TSRC_SUMMARY].kind = TOP_READ;
    table_op[TSRC_SUMMARY].sb = tbl_rd_sb;
  end

  // Count queries start a cycle after their table op, so that their answers meet behind the
  // table's arbitration stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_valid_q <= 1'b0;
      query_sb_q <= '0;
      query_stage_sb_q <= '0;
    end else begin
      query_valid_q <= query_take;
      if (query_take) begin
        query_sb_q <= query_sb;
      end
      if (query_valid_q) begin
        query_stage_sb_q <= query_sb_q;
      end
    end
  end

  assign tbl_rd_rsp_valid = table_rsp_valid && table_rsp.src == TSRC_SUMMARY;

  always_comb begin
    tbl_rd_rsp = '0;
    tbl_rd_rsp.bad_dies = table_rsp.entry.bad_dies;
    tbl_rd_rsp.state = table_rsp.entry.state;
    tbl_rd_rsp.slc = table_rsp.entry.slc;
    tbl_rd_rsp.stream = table_rsp.entry.stream;
    tbl_rd_rsp.erase_count = table_rsp.entry.erase_count;
    tbl_rd_rsp.valid_count = query_count;
  end

  // mount: summary import, event replay and the close walk
  assign set_valid = open_set_valid || import_set_valid;
  assign set_sb = import_set_valid ? import_set_sb : open_set_sb;
  assign set_added = import_set_valid ? import_set_added : open_set_added;

  ppl_blk_mount #(
      .Cfg(Cfg),
      .blk_evt_t(blk_evt_t),
      .summary_t(summary_t)
  ) u_mount (
      .clk(clk),
      .rst_n(rst_n),
      .import_enable(import_enable),
      .close_enable(close_enable),
      .cur_seq(cur_seq),
      .sum_wr_valid(sum_wr_valid),
      .sum_wr_ready(sum_wr_ready),
      .sum_wr_sb(sum_wr_sb),
      .sum_wr_entry(sum_wr_entry),
      .sum_wr_count_only(sum_wr_count_only),
      .bevt_apply_valid(bevt_apply_valid),
      .bevt_apply_ready(bevt_apply_ready),
      .bevt_apply(bevt_apply),
      .import_op_valid(table_valid[TSRC_IMPORT]),
      .import_op_ready(table_ready[TSRC_IMPORT]),
      .import_op(table_op[TSRC_IMPORT]),
      .apply_op_valid(table_valid[TSRC_APPLY]),
      .apply_op_ready(table_ready[TSRC_APPLY]),
      .apply_op(table_op[TSRC_APPLY]),
      .close_op_valid(table_valid[TSRC_MOUNT]),
      .close_op_ready(table_ready[TSRC_MOUNT]),
      .close_op(table_op[TSRC_MOUNT]),
      .close_written(table_wr_valid && table_wr_kind == TOP_MOUNT_CLOSE),
      .close_walked(close_walked),
      .set_valid(import_set_valid),
      .set_sb(import_set_sb),
      .set_added(import_set_added),
      .query_valid(close_query),
      .query_sb(close_query_sb),
      .query_rsp_valid(query_rsp_valid && close_enable),
      .query_count(query_count)
  );

  // sweep reads and victims of the garbage collector
  ppl_blk_sweep #(
      .sweep_entry_t(sweep_entry_t),
      .blk_evt_t(blk_evt_t)
  ) u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .mounted(mounted),
      .sweep_req_valid(sweep_req_valid),
      .sweep_req_ready(sweep_req_ready),
      .sweep_req_sb(sweep_req_sb),
      .sweep_rsp_valid(sweep_rsp_valid),
      .sweep_rsp(sweep_rsp),
      .victim_valid(victim_valid),
      .victim_sb(victim_sb),
      .victim_done(victim_done),
      .victim_retire(victim_retire),
      .read_op_valid(table_valid[TSRC_SWEEP]),
      .read_op_ready(table_ready[TSRC_SWEEP]),
      .read_op(table_op[TSRC_SWEEP]),
      .retire_op_valid(table_valid[TSRC_RETIRE]),
      .retire_op_ready(table_ready[TSRC_RETIRE]),
      .retire_op(table_op[TSRC_RETIRE]),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp(table_rsp),
      .read_count(query_count),
      .hold_valid(hold_valid),
      .hold_sb(hold_sb),
      .evt_valid(retire_evt_valid),
      .evt_ready(retire_evt_ready),
      .evt(retire_evt)
  );

  logic log_erase_waiting;

  assign log_erase_waiting = log_erase_valid && !log_erase_ready;

  a_one_count_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(open_set_valid && import_set_valid));
  a_close_query_alone :
  assert property (@(posedge clk) disable iff (!rst_n) close_query |-> !sweep_take && !(tbl_rd_valid && tbl_rd_ready));
  a_mount_ports_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {close_start, sum_wr_valid, bevt_apply_valid}
  ));
  a_updates_after_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      delta_valid || pend_add_valid || pend_sub_valid || pend_dec_valid |-> mounted);
  a_read_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd_rsp_valid || sweep_rsp_valid |-> query_rsp_valid);
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_take && tbl_rd_valid && tbl_rd_ready));
  a_log_erase_held :
  assert property (@(posedge clk) disable iff (!rst_n) log_erase_waiting |=> log_erase_valid && $stable(
      log_erase_sb
  ));
  a_log_erase_dies_held :
  assert property (@(posedge clk) disable iff (!rst_n) log_erase_waiting |=> $stable(
      log_erase_dies
  ));
  a_log_erase_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_erase_valid |-> log_erase_sb == '0 || (log_erase_sb >= LOG_FIRST && log_erase_sb <= LOG_LAST));
  a_reports_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pend_dec_valid, bad_valid, ers_sts_valid}
  ));
  a_requests_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {init_start, dump_log, place_req_valid}
  ));
  a_ports_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {log_erase_valid, tbl_rd_valid, sweep_req_valid}
  ));
  a_readies_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bevt_ready, adm_gnt, ers_req_ready}
  ));

`ifndef SYNTHESIS
  ppl_blk_check #(
      .Cfg(Cfg),
      .place_rsp_t(place_rsp_t)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .old_valid(old_valid_q),
      .old_sb(old_sb_q),
      .new_valid(new_valid_q),
      .new_sb(new_sb_q),
      .pend_add_valid(pend_add_valid),
      .pend_add_sb(pend_add_sb),
      .pend_add_count(pend_add_count),
      .pend_sub_valid(pend_sub_valid),
      .pend_sub_sb(pend_sub_sb),
      .pend_sub_count(pend_sub_count),
      .pend_dec_valid(pend_dec_valid),
      .pend_dec_sb(pend_dec_sb),
      .import_set_valid(import_set_valid),
      .import_set_sb(import_set_sb),
      .import_set_added(import_set_added),
      .cur_seq(cur_seq),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .free_in_valid(pool_pushed),
      .free_in(pool_pushed_sb),
      .opened(opened),
      .opened_sb(opened_sb),
      .retired(retired),
      .retired_sb(retired_sb),
      .drain_pop(drain_pop),
      .free_out(free_sb),
      .table_wr_valid(table_wr_valid),
      .table_wr_sb(table_wr_sb),
      .table_wr_state(table_wr_state),
      .ers_req_valid(ers_req_valid),
      .ers_req_ready(ers_req_ready),
      .ers_req_data(ers_req_data),
      .place_rsp_valid(place_rsp_valid),
      .place_rsp(place_rsp),
      .bank_held(bank_held),
      .bank_member(bank_member),
      .bank_sb(bank_sb),
      .hold_valid(hold_valid),
      .hold_sb(hold_sb),
      .relocating(relocating)
  );
`endif

endmodule
