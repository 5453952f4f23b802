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

  localparam int unsigned WORDS = Cfg.superblocks;
  localparam int unsigned BANKS = 2 * (Cfg.host_streams + 2);
  localparam int unsigned FREE_W = ppl_pkg::SB_W + 1;
  localparam bit POOL_IN_RAM = WORDS > 64;
  localparam int unsigned POOL_COUNT_W = $clog2(WORDS + 1);
  localparam int unsigned ERASED_DEPTH = erased_depth(Cfg);
  localparam int unsigned ERASED_COUNT_W = $clog2(ERASED_DEPTH + 1);
  localparam die_mask_t PRESENT = present_dies(Cfg);
  localparam sb_t LOG_FIRST = sb_t'(Cfg.log_sb_first);
  localparam sb_t LOG_LAST = sb_t'(Cfg.log_sb_first + Cfg.log_sb_count - 1);

  typedef enum logic [3:0] {
    INIT_OFF,
    INIT_WALK,
    INIT_DONE,
    INIT_DRAIN,
    INIT_CLOSE,
    INIT_CLOSED,
    INIT_ERASE,
    INIT_LOG,
    INIT_READY
  } init_e;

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

  // Format and mount both walk the table first. The dump superblock is picked only on dump_log,
  // because at mount no superblock is known to be free before the close walk.
  init_e init_q;
  sb_t walk_sb_q;
  sb_t reserve_sb_q;
  logic reserve_sent_q;
  logic [1:0] reserve_open_q;
  logic walk_reserved;
  logic walk_step;
  logic walk_push;
  logic mounted;
  logic dump_open;
  logic dump_valid;
  logic reserved_valid;
  logic reserved_ready;
  sb_t reserved_sb;
  die_mask_t reserved_dies;
  logic reserved_quiet;
  logic reserved_done;
  logic format_reserving;
  logic reserve_sent;
  logic reserve_answered;
  logic drain_pop;
  logic close_walked;
  logic [POOL_COUNT_W-1:0] free_pool_count;

  assign walk_reserved = (walk_sb_q == '0) || (walk_sb_q >= LOG_FIRST && walk_sb_q <= LOG_LAST);
  assign walk_step = init_q == INIT_WALK && table_ready[TSRC_INIT];
  assign walk_push = walk_step && !walk_reserved;
  assign format_reserving = init_q == INIT_ERASE && !reserve_sent_q;
  assign reserve_sent = format_reserving && reserved_ready;
  assign reserve_answered = init_q == INIT_ERASE && reserved_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= INIT_OFF;
      walk_sb_q <= '0;
      reserve_sb_q <= '0;
      reserve_sent_q <= 1'b0;
      reserve_open_q <= '0;
    end else begin
      reserve_open_q <= reserve_open_q + 2'(reserve_sent) - 2'(reserve_answered);
      case (init_q)
        INIT_OFF: begin
          if (init_start) begin
            init_q <= INIT_WALK;
            walk_sb_q <= '0;
          end
        end
        INIT_WALK: begin
          if (walk_step) begin
            walk_sb_q <= walk_sb_q + 1'b1;
            if (walk_sb_q == sb_t'(WORDS - 1)) begin
              init_q <= INIT_DONE;
            end
          end
        end
        INIT_DONE: begin
          if (close_start) begin
            init_q <= INIT_DRAIN;
          end else if (dump_log) begin
            // Superblock 0 and the log superblocks are erased by the format sequence of recovery,
            // which takes their bad dies from its own statuses, so only the dump superblock is erased here.
            init_q <= INIT_ERASE;
            reserve_sb_q <= '0;
            reserve_sent_q <= 1'b1;
          end
        end
        INIT_DRAIN: begin
          if (free_pool_count == '0) begin
            init_q <= INIT_CLOSE;
          end
        end
        INIT_CLOSE: begin
          if (close_walked) begin
            init_q <= INIT_CLOSED;
          end
        end
        INIT_CLOSED: begin
          if (!close_start) begin
            init_q <= INIT_DONE;
          end
        end
        INIT_ERASE: begin
          if (reserve_sent) begin
            reserve_sb_q <= (reserve_sb_q == '0) ? LOG_FIRST : reserve_sb_q + 1'b1;
            reserve_sent_q <= reserve_sb_q == LOG_LAST;
          end
          if (reserve_sent_q && reserve_open_q == '0 && dump_valid) begin
            init_q <= INIT_LOG;
          end
        end
        INIT_LOG: begin
          if (dump_open) begin
            init_q <= INIT_READY;
          end
        end
        default: begin
          init_q <= INIT_READY;
        end
      endcase
    end
  end

  always_comb begin
    table_op[TSRC_INIT] = '0;
    table_op[TSRC_INIT].kind = TOP_INIT;
    table_op[TSRC_INIT].sb = walk_sb_q;
    table_op[TSRC_INIT].state = walk_reserved ? ppl_pkg::SBS_RESERVED : ppl_pkg::SBS_FREE;
  end

  assign table_valid[TSRC_INIT] = init_q == INIT_WALK;
  assign mounted = init_q == INIT_READY;
  assign init_done = init_q != INIT_OFF && init_q != INIT_WALK;
  assign close_done = init_q == INIT_CLOSED;

  // Reserved erases come from format and then from the log writer. At format they log nothing,
  // because the summary written after format is the first page of the log.
  assign reserved_valid = format_reserving || (mounted && log_erase_valid);
  assign reserved_sb = format_reserving ? reserve_sb_q : log_erase_sb;
  assign reserved_dies = format_reserving ? PRESENT : log_erase_dies;
  assign reserved_quiet = format_reserving;
  assign log_erase_ready = mounted && reserved_ready;
  assign log_erase_done = mounted && reserved_done;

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
  // only the superblock field of each address is needed
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::ppa_t old_ppa;
  ppl_pkg::ppa_t new_ppa;
  /* verilator lint_on UNUSEDSIGNAL */

  assign old_ppa = ppl_pkg::entry_ppa(delta.old_entry);
  assign new_ppa = ppl_pkg::entry_ppa(delta.new_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_valid_q <= 1'b0;
      old_sb_q <= '0;
      new_valid_q <= 1'b0;
      new_sb_q <= '0;
      add_valid_q <= 1'b0;
      add_sb_q <= '0;
      add_count_q <= '0;
      sub_valid_q <= 1'b0;
      sub_sb_q <= '0;
      sub_count_q <= '0;
      done_valid_q <= 1'b0;
      done_sb_q <= '0;
    end else begin
      old_valid_q <= delta_valid && ppl_pkg::entry_is_ppa(delta.old_entry);
      new_valid_q <= delta_valid && ppl_pkg::entry_is_ppa(delta.new_entry);
      add_valid_q <= pend_add_valid;
      sub_valid_q <= pend_sub_valid;
      done_valid_q <= pend_dec_valid;
      if (delta_valid) begin
        old_sb_q <= old_ppa.sb;
        new_sb_q <= new_ppa.sb;
      end
      if (pend_add_valid) begin
        add_sb_q <= pend_add_sb;
        add_count_q <= pend_add_count;
      end
      if (pend_sub_valid) begin
        sub_sb_q <= pend_sub_sb;
        sub_count_q <= pend_sub_count;
      end
      if (pend_dec_valid) begin
        done_sb_q <= pend_dec_sb;
      end
    end
  end

  // count memories
  logic query_hit_now;
  logic query_bank_closing;
  vcount_t query_bank_count;
  vcount_t query_bank_base;
  sb_t query_sb_q;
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
    .clear_sb(walk_sb_q),
    .query_valid(query_take),
    .query_sb(query_sb),
    .query_bank_hit(query_hit_now),
    .query_bank_closing(query_bank_closing),
    .query_bank_count(query_bank_count),
    .query_bank_base(query_bank_base),
    .query_rsp_valid(query_rsp_valid),
    .query_count(query_count),
    .empty_valid(empty_valid),
    .empty(empty)
  );

  // pools
  logic free_in_valid;
  logic free_in_ready;
  sb_t free_in;
  logic free_out_valid;
  logic free_out_ready;
  sb_t free_out;
  logic erased_in_valid;
  logic erased_in_ready;
  sb_t erased_in;
  logic erased_out_valid;
  logic erased_out_ready;
  sb_t erased_out;
  logic [ERASED_COUNT_W-1:0] erased_count;
  logic release_free_valid;
  sb_t release_free_sb;
  logic free_pool_ready;
  logic erase_free_valid;

  // At mount the pool filled by the table walk is emptied, and the close walk fills it again.
  assign drain_pop = init_q == INIT_DRAIN && free_out_valid;
  assign free_pool_ready = free_out_ready || drain_pop;
  assign erase_free_valid = free_out_valid && init_q != INIT_DRAIN;

  logic close_push;

  assign close_push = table_wr_valid && table_wr_kind == TOP_MOUNT_CLOSE && table_wr_state == ppl_pkg::SBS_FREE;
  assign free_in_valid = walk_push || close_push || release_free_valid;

  always_comb begin
    if (walk_push) begin
      free_in = walk_sb_q;
    end else if (close_push) begin
      free_in = table_wr_sb;
    end else begin
      free_in = release_free_sb;
    end
  end

  ppl_fifo #(
    .DEPTH(WORDS),
    .data_t(sb_t),
    .USE_RAM(POOL_IN_RAM)
  ) u_free_pool (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(free_in_valid),
    .in_ready(free_in_ready),
    .in_data(free_in),
    .out_valid(free_out_valid),
    .out_ready(free_pool_ready),
    .out_data(free_out),
    .count(free_pool_count)
  );

  ppl_fifo #(
    .DEPTH(ERASED_DEPTH),
    .data_t(sb_t),
    .USE_RAM(1'b0)
  ) u_erased_pool (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(erased_in_valid),
    .in_ready(erased_in_ready),
    .in_data(erased_in),
    .out_valid(erased_out_valid),
    .out_ready(erased_out_ready),
    .out_data(erased_out),
    .count(erased_count)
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
  logic opened;
  sb_t opened_sb;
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
    .dump_enable(init_q == INIT_LOG),
    .dump_valid(dump_valid),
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
    .query_sb(query_sb_q),
    .query_hit(query_hit_now),
    .query_closing(query_bank_closing),
    .query_count(query_bank_count),
    .query_base(query_bank_base),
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
  logic retired;
  sb_t retired_sb;

  ppl_blk_erase #(
    .Cfg(Cfg),
    .blk_evt_t(blk_evt_t)
  ) u_erase (
    .clk(clk),
    .rst_n(rst_n),
    .ahead_enable(mounted),
    .dump_request(init_q == INIT_ERASE),
    .dump_quiet(1'b1),
    .erased_count(erased_count),
    .free_valid(erase_free_valid),
    .free_ready(free_out_ready),
    .free_sb(free_out),
    .reserved_valid(reserved_valid),
    .reserved_ready(reserved_ready),
    .reserved_sb(reserved_sb),
    .reserved_dies(reserved_dies),
    .reserved_quiet(reserved_quiet),
    .reserved_done(reserved_done),
    .reserved_failed(log_erase_failed),
    .erased_valid(erased_in_valid),
    .erased_ready(erased_in_ready),
    .erased_sb(erased_in),
    .dump_valid(dump_valid),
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
  sb_t hold_sb;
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
    .free_ready(free_in_ready),
    .free_sb(release_free_sb)
  );

  // free data superblocks: in the free pool, being erased or erased
  logic [FREE_W-1:0] free_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_total_q <= '0;
      hold_blk <= 1'b1;
    end else begin
      free_total_q <= free_total_q + FREE_W'(free_in_valid) - FREE_W'(opened) - FREE_W'(retired) - FREE_W'(drain_pop);
      hold_blk <= free_total_q <= host_reserve;
    end
  end

  assign free_count = free_total_q;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_sb_q <= '0;
    end else if (query_take) begin
      query_sb_q <= query_sb;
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
    .import_enable(init_q == INIT_DONE),
    .close_enable(init_q == INIT_CLOSE),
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
    .query_rsp_valid(query_rsp_valid && init_q == INIT_CLOSE),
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

  a_free_pool_taken :
  assert property (@(posedge clk) disable iff (!rst_n) free_in_valid |-> free_in_ready);
  a_one_free_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({walk_push, close_push, release_free_valid}));
  a_one_count_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(open_set_valid && import_set_valid));
  a_close_query_alone :
  assert property (@(posedge clk) disable iff (!rst_n) close_query |-> !sweep_take && !(tbl_rd_valid && tbl_rd_ready));
  a_close_held :
  assert property (@(posedge clk) disable iff (!rst_n) close_start && !close_done |=> close_start);
  a_close_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) close_start |-> init_done && !mounted);
  a_mount_ports_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({close_start, sum_wr_valid, bevt_apply_valid}));
  a_updates_after_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      delta_valid || pend_add_valid || pend_sub_valid || pend_dec_valid |-> mounted);
  a_read_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd_rsp_valid || sweep_rsp_valid |-> query_rsp_valid);
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(sweep_take && tbl_rd_valid && tbl_rd_ready));
  a_free_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      mounted |-> 32'(free_total_q) >= 32'(free_pool_count) + 32'(erased_count));
  a_log_erase_held :
  assert property (@(posedge clk) disable iff (!rst_n) log_erase_waiting |=> log_erase_valid && $stable(log_erase_sb));
  a_log_erase_dies_held :
  assert property (@(posedge clk) disable iff (!rst_n) log_erase_waiting |=> $stable(log_erase_dies));
  a_log_erase_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_erase_valid |-> log_erase_sb == '0 || (log_erase_sb >= LOG_FIRST && log_erase_sb <= LOG_LAST));
  a_updates_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({delta_valid, pend_add_valid, pend_sub_valid}));
  a_reports_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pend_dec_valid, bad_valid, ers_sts_valid}));
  a_requests_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({init_start, dump_log, place_req_valid}));
  a_ports_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({log_erase_valid, tbl_rd_valid, sweep_req_valid}));
  a_readies_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({bevt_ready, adm_gnt, ers_req_ready}));

`ifndef SYNTHESIS
  // Reference counts for the superblock checks. They are for simulation only and would cost a
  // register file in synthesis.
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_pkg::fl_req_hdr_t erase_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic erase_issue;

  assign erase_header = ppl_pkg::fl_req_hdr_t'(ers_req_data);
  assign erase_issue = ers_req_valid && ers_req_ready;

  for (genvar g = 0; g < WORDS; g++) begin : g_check
    localparam sb_t SB = sb_t'(g);
    localparam int unsigned MAX_UNITS = Cfg.tlc_pages * die_count(Cfg) * ppl_pkg::UNITS_PER_PAGE;

    int unsigned valid_q;
    int unsigned pend_q;
    ppl_pkg::seq_t last_old_q;
    logic used_q;
    logic pooled_q;
    ppl_pkg::sb_state_e state_q;
    logic held;
    logic pending_in_bank;
    int unsigned pend_plus;
    int unsigned pend_minus;

    always_comb begin
      held = 1'b0;
      pending_in_bank = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        held |= bank_held[b] && bank_sb[b] == SB;
        pending_in_bank |= bank_member[b] && bank_sb[b] == SB;
      end
    end

    assign pend_plus = (pend_add_valid && pend_add_sb == SB) ? 32'(pend_add_count) : 0;
    assign pend_minus = ((pend_sub_valid && pend_sub_sb == SB) ? 32'(pend_sub_count) : 0) +
        ((pend_dec_valid && pend_dec_sb == SB) ? 1 : 0);

    // the newest sequence one cycle after a delta is at least the delta's own
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 0;
        pend_q <= 0;
        last_old_q <= '0;
        used_q <= 1'b0;
        pooled_q <= 1'b0;
        state_q <= ppl_pkg::SBS_FREE;
      end else begin
        if (import_set_valid && import_set_sb == SB) begin
          valid_q <= 32'(import_set_added);
        end else begin
          valid_q <= valid_q + ((new_valid_q && new_sb_q == SB) ? 1 : 0) - ((old_valid_q && old_sb_q == SB) ? 1 : 0);
        end
        pend_q <= pend_q + pend_plus - pend_minus;
        if (old_valid_q && old_sb_q == SB) begin
          last_old_q <= cur_seq;
          used_q <= 1'b1;
        end
        if (free_in_valid && free_in == SB) begin
          pooled_q <= 1'b1;
        end else if ((opened && opened_sb == SB) || (retired && retired_sb == SB) || (drain_pop && free_out == SB)) begin
          pooled_q <= 1'b0;
        end
        if (table_wr_valid && table_wr_sb == SB) begin
          state_q <= table_wr_state;
        end
      end
    end

    a_count_not_below_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      old_valid_q && old_sb_q == SB && !(new_valid_q && new_sb_q == SB) |-> valid_q > 0);
    a_count_within_capacity :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q <= MAX_UNITS);
    a_pend_not_below_zero :
    assert property (@(posedge clk) disable iff (!rst_n) pend_q + pend_plus >= pend_minus);
    a_erase_released :
    assert property (@(posedge clk) disable iff (!rst_n)
      erase_issue && erase_header.block == SB |->
        valid_q == 0 && pend_q == 0 && !pending_in_bank && !(hold_valid && hold_sb == SB && relocating) &&
        (state_q == ppl_pkg::SBS_ERASING || state_q == ppl_pkg::SBS_RESERVED) &&
        (!used_q || (durable_valid && durable_seq >= last_old_q)));
    a_place_open :
    assert property (@(posedge clk) disable iff (!rst_n)
      place_rsp_valid && place_rsp.sb == SB |->
        state_q == ppl_pkg::SBS_OPEN || state_q == ppl_pkg::SBS_RESERVED);
    a_free_never_open :
    assert property (@(posedge clk) disable iff (!rst_n) !(pooled_q && held));
  end
`endif

endmodule
