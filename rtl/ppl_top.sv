module ppl_top
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = PPL_CFG_PROD,
    parameter type cmd_desc_t = ppl_pkg::cmd_desc_t,
    parameter type cpl_t = ppl_pkg::cpl_t,
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    parameter type slot_evt_t = ppl_pkg::slot_evt_t,
    parameter type delta_t = ppl_pkg::delta_t,
    parameter type blk_evt_t = ppl_pkg::blk_evt_t,
    parameter type place_req_t = ppl_pkg::place_req_t,
    parameter type place_rsp_t = ppl_pkg::place_rsp_t,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // host commands and completions
    input logic s_cmd_tvalid,
    output logic s_cmd_tready,
    input logic [CMD_DATA_W-1:0] s_cmd_tdata,
    output logic m_cpl_tvalid,
    input logic m_cpl_tready,
    output logic [CPL_DATA_W-1:0] m_cpl_tdata,

    // DRAM
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    // flash channel queues
    output logic [CHANNELS-1:0] m_fl_req_tvalid,
    input logic [CHANNELS-1:0] m_fl_req_tready,
    output logic [CHANNELS-1:0][FL_DATA_W-1:0] m_fl_req_tdata,
    output logic [CHANNELS-1:0] m_fl_req_tlast,
    input logic [CHANNELS-1:0] s_fl_sts_tvalid,
    output logic [CHANNELS-1:0] s_fl_sts_tready,
    input logic [CHANNELS-1:0][FL_DATA_W-1:0] s_fl_sts_tdata,
    input logic [CHANNELS-1:0] s_fl_sts_tlast,

    // registers
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic apb_pready,
    output logic [31:0] apb_prdata,
    output logic apb_pslverr,
    output logic irq,

    // power
    input logic power_fail,
    input logic adc_valid,
    input logic [ADC_W-1:0] adc_code,
    output logic holdup_load_en
);

  localparam int unsigned DramClients = 4;
  localparam int unsigned Requesters = ppl_fop_pkg::FOP_REQUESTERS;
  localparam int unsigned Streams = 2 ** STREAM_W;
  localparam int unsigned LogSbs = Cfg.log_sb_count;
  localparam int unsigned SbCountMax = 2 ** (SB_W + 1) - 1;

  // the scheduler's op id epoch; the sequencers are reset with the block, so it stays at zero
  localparam logic [ppl_fop_pkg::FOP_EPOCH_W-1:0] OpEpoch = '0;

  // DRAM port
  axi_req_t dram_req;
  axi_rsp_t dram_rsp;
  axi_req_t client_req[DramClients];
  axi_rsp_t client_rsp[DramClients];
  axi_req_t map_dram_req;
  axi_rsp_t map_dram_rsp;
  axi_req_t jrnl_dram_req;
  axi_rsp_t jrnl_dram_rsp;
  axi_req_t rcv_dram_req;
  axi_rsp_t rcv_dram_rsp;
  // client 2 has no user in this configuration, so its response is not read
  /* verilator lint_off UNUSEDSIGNAL */
  axi_rsp_t spare_dram_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dram_error;

  // registers
  logic format_req;
  logic mount_req;
  logic shutdown_req;
  logic ht_start;
  logic [ppl_csr_pkg::FILTER_W-1:0] power_fail_filter;
  unit_addr_t map_base_unit;
  unit_addr_t slot_base;
  unit_addr_t gc_base;
  unit_addr_t log_base;
  unit_addr_t stage_base;
  unit_addr_t pad_addr;
  logic [AXI_ADDR_W-1:0] map_base;
  ppl_nrg_pkg::nrg_regs_t nrg_regs;
  logic [31:0] snap_interval;
  logic [ppl_csr_pkg::TRIM_CHUNK_W-1:0] trim_chunk;
  logic [31:0] idle_timeout;
  logic [ppl_csr_pkg::SB_COUNT_W-1:0] host_reserve;
  logic [ppl_csr_pkg::SB_COUNT_W-1:0] gc_watermark;
  logic [ppl_csr_pkg::LOG_PAGES_W-1:0] log_reserve;
  logic [SB_W:0] blk_host_reserve;

  // command intake and map
  logic cmd_adm_req_valid;
  logic [2:0] cmd_adm_req_kind;
  logic [15:0] cmd_adm_req_amount;
  logic [STREAM_W-1:0] cmd_adm_req_stream;
  logic cmd_adm_gnt;
  logic cmd_adm_take;
  logic cq_valid;
  logic cq_ready;
  map_req_t cq_req;
  logic gq_valid;
  logic gq_ready;
  map_req_t gq_req;
  logic rq_valid;
  logic rq_ready;
  map_req_t rq_req;
  logic lock_req_valid;
  logic [SEG_W-1:0] lock_req_seg;
  logic lock_granted;
  logic lock_release;
  logic map_req_valid;
  logic map_req_ready;
  map_req_t map_req;
  logic map_rsp_valid;
  map_rsp_t map_rsp;
  logic hrd_sts_valid;
  logic [CMD_ID_W-1:0] hrd_sts_cmd_id;
  logic hrd_sts_ok;
  logic unpin_valid;
  slot_t unpin_slot;
  logic rel_valid;
  slot_t rel_slot;
  logic wq_valid;
  slot_t wq_slot;
  logic [STREAM_W-1:0] wq_stream;
  logic intake_idle;
  logic [HZ_W:0] map_ops_in_flight;
  logic intake_mounted;

  logic dur_rd_valid;
  slot_t dur_rd_slot;
  entry_t dur_rd_data;
  logic dur_rd_superseded;
  logic sevt_valid;
  slot_evt_t sevt;
  logic delta_valid;
  delta_t delta;
  logic delta_credit;
  logic [15:0] rd_lookup_count;
  logic [15:0] rd_queued_count;
  logic map_rec_drop_valid;
  logic [15:0] map_rec_drop_count;
  logic read_skip_valid;
  logic gc_drop_valid;
  logic map_fatal;
  logic map_op_error;
  logic [HZ_W:0] map_inflight;
  logic replay_written;

  // write buffer
  logic ledger_ready;
  logic snap_dur_rd_valid;
  slot_t snap_dur_rd_slot;
  entry_t snap_dur_rd_data;
  logic gcu_valid;
  logic gcu_ready;
  logic [GC_SLOT_W-1:0] gcu_gc_slot;
  lpa_t gcu_lpa;
  ppa_t gcu_old_ppa;
  logic gcu_last;
  logic gcd_valid;
  logic [GC_SLOT_W-1:0] gcd_gc_slot;
  ppa_t gcd_ppa;
  logic place_req_valid;
  logic place_req_ready;
  place_req_t place_req;
  logic place_rsp_valid;
  place_rsp_t place_rsp;
  logic pend_add_valid;
  logic [SB_W-1:0] pend_add_sb;
  logic [UNIT_W:0] pend_add_count;
  logic pend_sub_valid;
  logic [SB_W-1:0] pend_sub_sb;
  logic [UNIT_W:0] pend_sub_count;
  logic pend_dec_valid;
  logic [SB_W-1:0] pend_dec_sb;
  logic [SLOT_W:0] live_slots;
  logic [SLOT_W:0] pending_commits;
  logic nrg_stripe_valid;
  logic [STREAM_W-1:0] nrg_stripe_stream;
  logic [UNIT_W:0] nrg_stripe_live;
  logic stripe_valid;
  logic [UNIT_W:0] stripe_live;
  logic nrg_drop_valid;
  logic [STREAM_W-1:0] nrg_drop_stream;
  logic nrg_return_valid;
  logic [STREAM_W-1:0] nrg_return_stream;
  logic [UNIT_W:0] nrg_return_count;
  logic close_req_valid;
  logic [STREAM_W-1:0] close_req_stream;
  logic [UNIT_W:0] close_req_live;
  logic close_gnt;
  logic wbuf_flush_req;
  logic [Streams-1:0] wbuf_flush_stream;

  // flash scheduler
  logic [Requesters-1:0] fop_req_valid;
  logic [Requesters-1:0] fop_req_ready;
  logic [Requesters-1:0][FL_DATA_W-1:0] fop_req_data;
  logic [Requesters-1:0] fop_req_last;
  logic [Requesters-1:0][ppl_fop_pkg::FOP_CLASS_W-1:0] fop_req_cls;
  logic prg_retry;
  logic [Requesters-1:0] fop_sts_valid;
  logic [Requesters-1:0][FL_DATA_W-1:0] fop_sts_data;
  logic [Requesters-1:0] fop_sts_last;
  logic bad_valid;
  logic [SB_W-1:0] bad_sb;
  logic [DIE_W-1:0] bad_die;
  logic [CHANNELS-1:0] nrg_issue_valid;
  ppl_fop_pkg::fop_cost_e [CHANNELS-1:0] nrg_issue_class;
  logic [CHANNELS-1:0] nrg_done_valid;
  ppl_fop_pkg::fop_cost_e [CHANNELS-1:0] nrg_done_class;
  logic [CHANNELS-1:0][ppl_nrg_pkg::CLASS_W-1:0] nrg_issue_cost;
  logic [CHANNELS-1:0][ppl_nrg_pkg::CLASS_W-1:0] nrg_done_cost;
  logic data_busy;

  // block manager
  logic blk_init_start;
  logic blk_init_done;
  logic blk_dump_log;
  logic blk_dump_sb_valid;
  logic [SB_W-1:0] dump_sb;
  logic blk_adm_req_valid;
  logic [2:0] blk_adm_req_kind;
  logic [15:0] blk_adm_req_amount;
  logic blk_adm_gnt;
  logic bevt_valid;
  logic bevt_ready;
  blk_evt_t bevt;
  logic log_erase_valid;
  logic log_erase_ready;
  logic [SB_W-1:0] log_erase_sb;
  logic [MAX_DIES-1:0] log_erase_dies;
  logic log_erase_done;
  logic [MAX_DIES-1:0] log_erase_failed;
  logic hold_blk;
  logic [SB_W:0] free_count;
  logic sum_rd_valid;
  logic sum_rd_ready;
  logic [SB_W-1:0] sum_rd_sb;
  logic sum_rd_rsp_valid;
  summary_entry_t sum_rd_rsp;

  // log writer
  logic resume_valid;
  logic resume_format;
  logic [PAGENO_W-1:0] resume_page_no;
  seq_t resume_seq;
  logic [31:0] resume_mount;
  ppl_jrnl_pkg::flash_pos_t resume_position;
  logic [PAGENO_W-1:0] resume_start_page_no;
  seq_t resume_start_seq;
  ppl_jrnl_pkg::flash_pos_t resume_start_position;
  seq_t resume_anchor_no;
  logic [ppl_jrnl_pkg::PAIR_W-1:0] resume_anchor_pair;
  logic [PAGE_W-1:0] resume_anchor_page;
  logic [MAX_DIES-1:0] resume_anchor_bad;
  logic [LogSbs-1:0][MAX_DIES-1:0] resume_log_bad;
  logic [LogSbs-1:0][MAX_DIES-1:0] resume_lap_bad;
  logic track_valid;
  logic track_first;
  logic [PAGENO_W-1:0] track_page_no;
  seq_t track_first_seq;
  ppl_jrnl_pkg::flash_pos_t track_position;
  logic track_has_segment;
  logic [SEG_W-1:0] track_segment;
  logic track_summary;
  logic jrnl_running;
  logic anchor_durable;
  logic stage_en;
  logic stage_write;
  logic stage_bank;
  logic [ppl_jrnl_pkg::STAGE_ADDR_W-1:0] stage_addr;
  ppl_jrnl_pkg::beat_t stage_wr_data;
  ppl_jrnl_pkg::beat_t stage_rd_data;
  seq_t durable_seq;
  logic durable_valid;
  seq_t cur_seq;
  logic [PAGENO_W-1:0] next_page_no;
  logic [31:0] mount_no;
  logic hold_log;
  logic [23:0] log_free;
  logic jrnl_fatal;
  logic jrnl_flush_req;
  logic jrnl_flush_done;
  logic jrnl_summary_req;
  logic jrnl_summary_done;
  logic jrnl_commit_req;
  logic jrnl_commit_summary;
  logic [ppl_dump_pkg::REASON_W-1:0] jrnl_commit_reason;
  logic jrnl_commit_done;
  logic nrg_rec_valid;
  logic nrg_page_valid;
  ppl_jrnl_pkg::count_t nrg_page_records;
  logic evt_page_ok;
  logic evt_rewrite;
  logic evt_snapshot;

  // energy
  logic gc_adm_req_valid;
  logic [2:0] gc_adm_req_kind;
  logic [15:0] gc_adm_req_amount;
  logic gc_adm_gnt;
  logic [ppl_nrg_pkg::DROP_SOURCES-1:0] rec_drop_valid;
  logic [ppl_nrg_pkg::DROP_SOURCES-1:0][ppl_nrg_pkg::DROP_COUNT_W-1:0] rec_drop_count;
  logic [ENERGY_W-1:0] estimate;
  logic [ENERGY_W-1:0] debt;
  logic [ENERGY_W-1:0] ceiling;
  logic energy_low;
  logic [ADC_W-1:0] adc_last;
  logic [ADC_W-1:0] adc_code_used;
  logic [ppl_nrg_pkg::REQUESTERS-1:0] adm_held_event;
  ppl_nrg_pkg::nrg_ht_status_t ht_status;
  logic [31:0] ht_cap_measured;
  logic [31:0] ht_cycles;
  logic ht_done_event;
  logic cap_write;

  // dump
  logic pf_latched;
  logic dump_active;
  logic [ppl_dump_pkg::PHASE_W-1:0] dump_phase;
  logic dump_running;
  logic dump_done;
  logic dump_cause;
  logic dump_summary_written;
  logic dump_summary_skipped;
  logic [ppl_dump_pkg::UNITS_W-1:0] dump_units;
  logic dump_mode;
  logic dump_flush_req;
  logic [Streams-1:0] dump_flush_stream;
  logic gc_busy;

  // garbage collector
  logic sweep_req_valid;
  logic sweep_req_ready;
  logic [SB_W-1:0] sweep_req_sb;
  logic sweep_rsp_valid;
  sweep_entry_t sweep_rsp;
  logic victim_valid;
  logic [SB_W-1:0] victim_sb;
  logic victim_done;
  logic victim_retire;
  logic [GC_SLOT_W+1:0] victim_relocs;
  logic gcx_valid;
  logic [GC_SLOT_W-1:0] gcx_gc_slot;
  logic hold_relocation;
  logic gc_rec_drop_valid;
  logic [ppl_nrg_pkg::DROP_COUNT_W-1:0] gc_rec_drop_count;
  logic gc_flush_req;
  logic [Streams-1:0] gc_flush_stream;
  logic gc_active;
  logic [SB_W-1:0] gc_victim;
  logic evt_gc_victim;
  logic evt_gc_relocation;

  // recovery
  logic mounted;
  logic formatting;
  logic mounting;
  logic mount_failed;
  ppl_rcv_pkg::rcv_state_e rcv_state;
  ppl_rcv_pkg::rcv_error_e rcv_error;
  logic rcv_dram_error;
  logic rcv_summary_counts;
  logic [31:0] rcv_pages;
  logic [31:0] rcv_records;
  logic [31:0] rcv_cycles;
  logic stage_rd_en;
  logic stage_rd_bank;
  logic [ppl_jrnl_pkg::STAGE_ADDR_W-1:0] stage_rd_addr;
  logic blk_close_start;
  logic blk_close_done;
  logic sum_wr_valid;
  logic sum_wr_ready;
  logic [SB_W-1:0] sum_wr_sb;
  summary_entry_t sum_wr_entry;
  logic sum_wr_count_only;
  logic bevt_apply_valid;
  logic bevt_apply_ready;
  blk_evt_t bevt_apply;

  // fatal state
  logic fatal;

  // counter events from the completion port; only the kind, status and hit flag are counted
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_t cpl_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cpl_fire;
  logic evt_write_ok;
  logic evt_read_ok;
  logic evt_buffer_hit;
  logic evt_trim_ok;
  logic evt_host_error;
  logic evt_release;
  logic evt_stripe;
  logic [ppl_csr_pkg::INCREMENT_W-1:0] evt_pad_units;
  logic evt_prog_fail;
  logic evt_erase_fail;
  logic evt_erase;
  logic evt_read_uncorr;
  // only the result of a status header and the kind of a recovery context are counted
  /* verilator lint_off UNUSEDSIGNAL */
  fl_sts_hdr_t prg_sts_hdr;
  fl_sts_hdr_t ers_sts_hdr;
  fl_sts_hdr_t hrd_sts_hdr;
  fl_sts_hdr_t rcv_sts_hdr;
  ppl_rcv_pkg::rcv_ctx_t rcv_sts_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic hrd_sts_first_q;
  logic rcv_sts_first_q;
  logic rcv_erase_sts;

  // DRAM arbiter
  assign client_req[DRAM_MAP] = map_dram_req;
  assign client_req[DRAM_JRNL] = jrnl_dram_req;
  assign client_req[DRAM_BLK] = '0;
  assign client_req[DRAM_RCV] = rcv_dram_req;
  assign map_dram_rsp = client_rsp[DRAM_MAP];
  assign jrnl_dram_rsp = client_rsp[DRAM_JRNL];
  assign spare_dram_rsp = client_rsp[DRAM_BLK];
  assign rcv_dram_rsp = client_rsp[DRAM_RCV];

  ppl_axi_arb #(
      .N(DramClients),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi_arb (
      .clk(clk),
      .rst_n(rst_n),
      .client_req(client_req),
      .client_rsp(client_rsp),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp)
  );

  assign m_axi_awid = dram_req.aw.id;
  assign m_axi_awaddr = dram_req.aw.addr;
  assign m_axi_awlen = dram_req.aw.len;
  assign m_axi_awsize = dram_req.aw.size;
  assign m_axi_awburst = dram_req.aw.burst;
  assign m_axi_awvalid = dram_req.aw_valid;
  assign m_axi_wdata = dram_req.w.data;
  assign m_axi_wstrb = dram_req.w.strb;
  assign m_axi_wlast = dram_req.w.last;
  assign m_axi_wvalid = dram_req.w_valid;
  assign m_axi_bready = dram_req.b_ready;
  assign m_axi_arid = dram_req.ar.id;
  assign m_axi_araddr = dram_req.ar.addr;
  assign m_axi_arlen = dram_req.ar.len;
  assign m_axi_arsize = dram_req.ar.size;
  assign m_axi_arburst = dram_req.ar.burst;
  assign m_axi_arvalid = dram_req.ar_valid;
  assign m_axi_rready = dram_req.r_ready;

  assign dram_rsp.aw_ready = m_axi_awready;
  assign dram_rsp.w_ready = m_axi_wready;
  assign dram_rsp.b.id = m_axi_bid;
  assign dram_rsp.b.resp = m_axi_bresp;
  assign dram_rsp.b_valid = m_axi_bvalid;
  assign dram_rsp.ar_ready = m_axi_arready;
  assign dram_rsp.r.id = m_axi_rid;
  assign dram_rsp.r.data = m_axi_rdata;
  assign dram_rsp.r.resp = m_axi_rresp;
  assign dram_rsp.r.last = m_axi_rlast;
  assign dram_rsp.r_valid = m_axi_rvalid;

  // Error responses for the dump. The map reports its own, because it leaves out the write-backs,
  // which repeat the error already seen at their entry, and the accesses of dump commits, which
  // the dump does not need.
  assign dram_error = (m_axi_bvalid && m_axi_bready && (m_axi_bresp != AXI_RESP_OKAY) &&
      (m_axi_bid[AXI_CLIENT_ID_W-1:0] != DRAM_MAP)) ||
      (m_axi_rvalid && m_axi_rready && (m_axi_rresp != AXI_RESP_OKAY) &&
       (m_axi_rid[AXI_CLIENT_ID_W-1:0] != DRAM_MAP)) || map_op_error;

  assign fatal = map_fatal || jrnl_fatal || rcv_dram_error;

  // work owed to the block by DRAM and flash, for the end of a stopped format or mount
  // Nothing counts as owed only once both counts have stayed at zero, with no request raised, for
  // QuietCycles cycles. The log writer and the block manager can raise their next request a few
  // cycles after a response, and the wait must not end in that gap.
  localparam int unsigned OwedW = 16;
  localparam int unsigned QuietCycles = 64;
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);
  localparam int unsigned RequestCountW = $clog2(Requesters + 1);

  logic [1:0] dram_issued;
  logic [1:0] dram_answered;
  logic [RequestCountW-1:0] flash_taken;
  logic [RequestCountW-1:0] flash_answered;
  logic work_raised;
  logic [OwedW-1:0] dram_owed_q;
  logic [OwedW-1:0] flash_owed_q;
  logic [OwedW-1:0] dram_owed_next;
  logic [OwedW-1:0] flash_owed_next;
  logic [QuietW-1:0] quiet_cycles_q;
  logic [QuietW-1:0] quiet_cycles_next;
  logic nothing_owed_q;

  always_comb begin
    dram_issued = 2'(m_axi_awvalid && m_axi_awready) + 2'(m_axi_arvalid && m_axi_arready);
    dram_answered = 2'(m_axi_bvalid && m_axi_bready) + 2'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    flash_taken = '0;
    flash_answered = '0;
    for (int r = 0; r < Requesters; r++) begin
      flash_taken += RequestCountW'(fop_req_valid[r] && fop_req_ready[r] && fop_req_last[r]);
      flash_answered += RequestCountW'(fop_sts_valid[r] && fop_sts_last[r]);
    end
    work_raised = (fop_req_valid != '0) || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid;
    for (int c = 0; c < DramClients; c++) begin
      work_raised |= client_req[c].aw_valid || client_req[c].w_valid || client_req[c].ar_valid;
    end
  end

  assign dram_owed_next = dram_owed_q + OwedW'(dram_issued) - OwedW'(dram_answered);
  assign flash_owed_next = flash_owed_q + OwedW'(flash_taken) - OwedW'(flash_answered);
  assign quiet_cycles_next = (work_raised || (dram_owed_q != '0) || (flash_owed_q != '0)) ? '0 :
      (quiet_cycles_q == QuietW'(QuietCycles)) ? quiet_cycles_q : quiet_cycles_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_owed_q <= '0;
      flash_owed_q <= '0;
      quiet_cycles_q <= '0;
      nothing_owed_q <= 1'b0;
    end else begin
      dram_owed_q <= dram_owed_next;
      flash_owed_q <= flash_owed_next;
      quiet_cycles_q <= quiet_cycles_next;
      nothing_owed_q <= quiet_cycles_next == QuietW'(QuietCycles);
    end
  end

  // register values in unit form
  assign map_base = {map_base_unit, 12'h000};
  assign blk_host_reserve = (host_reserve > ppl_csr_pkg::SB_COUNT_W'(SbCountMax)) ? (SB_W + 1)'(SbCountMax) :
      (SB_W + 1)'(host_reserve);

  // registers
  ppl_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .format_req(format_req),
      .mount_req(mount_req),
      .shutdown_req(shutdown_req),
      .ht_start(ht_start),
      .mounted(mounted),
      .formatting(formatting),
      .mounting(mounting),
      .mount_failed(mount_failed),
      .dump_active(dump_running),
      .dump_done(dump_done),
      .fatal(fatal),
      .pf_latched(pf_latched),
      .ht_busy(ht_status.busy),
      .energy_low(energy_low),
      .hold_blk(hold_blk),
      .hold_log(hold_log),
      .gc_active(gc_active),
      .ht_done_event(ht_done_event),
      .power_fail_filter(power_fail_filter),
      .map_base(map_base_unit),
      .slot_base(slot_base),
      .gc_base(gc_base),
      .log_base(log_base),
      .stage_base(stage_base),
      .pad_addr(pad_addr),
      .cap(nrg_regs.cap),
      .adc_lsb(nrg_regs.adc_lsb),
      .vmin(nrg_regs.vmin),
      .adc_window(nrg_regs.adc_window),
      .headroom(nrg_regs.headroom),
      .erase_margin(nrg_regs.erase_margin),
      .cost_tlc_prog(nrg_regs.cost_tlc_prog),
      .cost_slc_prog(nrg_regs.cost_slc_prog),
      .cost_read(nrg_regs.cost_read),
      .cost_erase(nrg_regs.cost_erase),
      .cost_log_page(nrg_regs.cost_log_page),
      .cost_fixed(nrg_regs.cost_fixed),
      .ht_thresh_high(nrg_regs.ht_thresh_high),
      .ht_thresh_low(nrg_regs.ht_thresh_low),
      .ht_load_current(nrg_regs.ht_load_current),
      .ht_margin(nrg_regs.ht_margin),
      .ht_timeout(nrg_regs.ht_timeout),
      .snap_interval(snap_interval),
      .trim_chunk(trim_chunk),
      .idle_timeout(idle_timeout),
      .host_reserve(host_reserve),
      .gc_watermark(gc_watermark),
      .log_reserve(log_reserve),
      .cap_write(cap_write),
      .cap_measured(ht_cap_measured),
      .adc_last(adc_last),
      .adc_code_used(adc_code_used),
      .estimate(estimate),
      .debt(debt),
      .ceiling(ceiling),
      .ht_status_done(ht_status.done),
      .ht_status_aborted(ht_status.aborted),
      .ht_status_phase(ht_status.phase),
      .ht_status_reason(ht_status.reason),
      .ht_cap_measured(ht_cap_measured),
      .ht_cycles(ht_cycles),
      .free_sb(ppl_csr_pkg::SB_COUNT_W'(free_count)),
      .log_free(log_free),
      .durable_seq(durable_seq),
      .next_page_no(next_page_no),
      .mount_no(mount_no),
      .dump_phase(dump_phase),
      .dump_cause(dump_cause),
      .dump_summary_written(dump_summary_written),
      .dump_summary_skipped(dump_summary_skipped),
      .dump_sb(dump_sb),
      .dump_units(dump_units),
      .rcv_state(rcv_state),
      .rcv_error(rcv_error),
      .rcv_summary_counts(rcv_summary_counts),
      .rcv_pages(rcv_pages),
      .rcv_records(rcv_records),
      .rcv_cycles(rcv_cycles),
      .gc_victim(gc_victim),
      .map_inflight(ppl_csr_pkg::INFLIGHT_W'(map_inflight)),
      .evt_write_ok(evt_write_ok),
      .evt_read_ok(evt_read_ok),
      .evt_buffer_hit(evt_buffer_hit),
      .evt_trim_ok(evt_trim_ok),
      .evt_host_error(evt_host_error),
      .evt_release(evt_release),
      .evt_stripe(evt_stripe),
      .evt_pad_units(evt_pad_units),
      .evt_prog_fail(evt_prog_fail),
      .evt_erase_fail(evt_erase_fail),
      .evt_read_uncorr(evt_read_uncorr),
      .evt_log_page(evt_page_ok),
      .evt_log_rewrite(evt_rewrite),
      .evt_snapshot(evt_snapshot),
      .evt_gc_victim(evt_gc_victim),
      .evt_gc_relocation(evt_gc_relocation),
      .evt_erase(evt_erase),
      .evt_admit_held(adm_held_event)
  );

  // completion counters
  assign cpl_beat = cpl_t'(m_cpl_tdata);
  assign cpl_fire = m_cpl_tvalid && m_cpl_tready;
  assign evt_release = cpl_fire && (cpl_beat.kind == CPL_RELEASE);
  assign evt_host_error = cpl_fire && (cpl_beat.kind == CPL_HOST) && (cpl_beat.status != ST_OK);
  assign evt_buffer_hit = cpl_fire && (cpl_beat.kind == CPL_HOST) && (cpl_beat.status == ST_OK) &&
      cpl_beat.buffer_hit;


  // flash counters; program and erase statuses carry no unit beats
  assign prg_sts_hdr = fl_sts_hdr_t'(fop_sts_data[ppl_fop_pkg::FOP_REQ_PRG]);
  assign ers_sts_hdr = fl_sts_hdr_t'(fop_sts_data[ppl_fop_pkg::FOP_REQ_ERS]);
  assign evt_stripe = stripe_valid;
  assign evt_pad_units = stripe_valid ? ppl_csr_pkg::INCREMENT_W'(UNITS_PER_PAGE - int'(stripe_live)) : '0;
  assign evt_prog_fail = fop_sts_valid[ppl_fop_pkg::FOP_REQ_PRG] && (prg_sts_hdr.result == FRES_FAIL);

  // host read and recovery statuses carry unit beats after a read's header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrd_sts_first_q <= 1'b1;
      rcv_sts_first_q <= 1'b1;
    end else begin
      if (fop_sts_valid[ppl_fop_pkg::FOP_REQ_HRD]) begin
        hrd_sts_first_q <= fop_sts_last[ppl_fop_pkg::FOP_REQ_HRD];
      end
      if (fop_sts_valid[ppl_fop_pkg::FOP_REQ_RCV]) begin
        rcv_sts_first_q <= fop_sts_last[ppl_fop_pkg::FOP_REQ_RCV];
      end
    end
  end

  assign hrd_sts_hdr = fl_sts_hdr_t'(fop_sts_data[ppl_fop_pkg::FOP_REQ_HRD]);
  assign rcv_sts_hdr = fl_sts_hdr_t'(fop_sts_data[ppl_fop_pkg::FOP_REQ_RCV]);
  assign rcv_sts_ctx = ppl_rcv_pkg::rcv_ctx_t'(rcv_sts_hdr.op_id);
  assign rcv_erase_sts = fop_sts_valid[ppl_fop_pkg::FOP_REQ_RCV] && rcv_sts_first_q && !rcv_sts_ctx.read;
  assign evt_erase_fail = (fop_sts_valid[ppl_fop_pkg::FOP_REQ_ERS] && (ers_sts_hdr.result == FRES_FAIL)) ||
      (rcv_erase_sts && (rcv_sts_hdr.result == FRES_FAIL));
  assign evt_erase = (fop_sts_valid[ppl_fop_pkg::FOP_REQ_ERS] && (ers_sts_hdr.result == FRES_OK)) ||
      (rcv_erase_sts && (rcv_sts_hdr.result == FRES_OK));
  assign evt_read_uncorr = fop_sts_valid[ppl_fop_pkg::FOP_REQ_HRD] && hrd_sts_first_q &&
      (hrd_sts_hdr.result == FRES_UNCORRECTABLE);

  // command intake
  assign intake_mounted = mounted && ledger_ready;

  // The energy unit decides a grant a cycle before its pulse, and intake withdraws a request when
  // a dump starts, so the pulse transfers only while the request is still raised.
  assign cmd_adm_take = cmd_adm_gnt && cmd_adm_req_valid;

  ppl_cmd #(
      .Cfg(Cfg),
      .cmd_desc_t(cmd_desc_t),
      .cpl_t(cpl_t),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata(s_cmd_tdata),
      .m_cpl_tvalid(m_cpl_tvalid),
      .m_cpl_tready(m_cpl_tready),
      .m_cpl_tdata(m_cpl_tdata),
      .adm_req_valid(cmd_adm_req_valid),
      .adm_req_kind(cmd_adm_req_kind),
      .adm_req_amount(cmd_adm_req_amount),
      .adm_req_stream(cmd_adm_req_stream),
      .adm_gnt(cmd_adm_take),
      .hold_blk(hold_blk),
      .hold_log(hold_log),
      .trim_chunk(16'(trim_chunk)),
      .cq_valid(cq_valid),
      .cq_ready(cq_ready),
      .cq_req(cq_req),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_req(gq_req),
      .rq_valid(rq_valid),
      .rq_ready(rq_ready),
      .rq_req(rq_req),
      .lock_req_valid(lock_req_valid),
      .lock_req_seg(lock_req_seg),
      .lock_granted(lock_granted),
      .lock_release(lock_release),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .hrd_sts_valid(hrd_sts_valid),
      .hrd_sts_cmd_id(hrd_sts_cmd_id),
      .hrd_sts_ok(hrd_sts_ok),
      .unpin_valid(unpin_valid),
      .unpin_slot(unpin_slot),
      .rel_valid(rel_valid),
      .rel_slot(rel_slot),
      .wq_valid(wq_valid),
      .wq_slot(wq_slot),
      .wq_stream(wq_stream),
      .mounted(intake_mounted),
      .dump_active(dump_active),
      .fatal(fatal),
      .evt_write_ok(evt_write_ok),
      .evt_read_ok(evt_read_ok),
      .evt_trim_ok(evt_trim_ok),
      .intake_idle(intake_idle),
      .map_ops_in_flight(map_ops_in_flight)
  );

  // map pipeline
  ppl_map #(
      .Cfg(Cfg),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t),
      .slot_evt_t(slot_evt_t),
      .delta_t(delta_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .map_req_valid(map_req_valid),
      .map_req_ready(map_req_ready),
      .map_req(map_req),
      .dram_req(map_dram_req),
      .dram_rsp(map_dram_rsp),
      .map_base(map_base),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_data(dur_rd_data),
      .dur_rd_superseded(dur_rd_superseded),
      .frd_req_valid(fop_req_valid[ppl_fop_pkg::FOP_REQ_HRD]),
      .frd_req_ready(fop_req_ready[ppl_fop_pkg::FOP_REQ_HRD]),
      .frd_req_data(fop_req_data[ppl_fop_pkg::FOP_REQ_HRD]),
      .frd_req_last(fop_req_last[ppl_fop_pkg::FOP_REQ_HRD]),
      .frd_sts_valid(fop_sts_valid[ppl_fop_pkg::FOP_REQ_HRD]),
      .frd_sts_data(fop_sts_data[ppl_fop_pkg::FOP_REQ_HRD]),
      .frd_sts_last(fop_sts_last[ppl_fop_pkg::FOP_REQ_HRD]),
      .hrd_sts_valid(hrd_sts_valid),
      .hrd_sts_cmd_id(hrd_sts_cmd_id),
      .hrd_sts_ok(hrd_sts_ok),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .sevt_valid(sevt_valid),
      .sevt(sevt),
      .delta_valid(delta_valid),
      .delta(delta),
      .delta_credit(delta_credit),
      .rd_lookup_count(rd_lookup_count),
      .rd_queued_count(rd_queued_count),
      .rec_drop_valid(map_rec_drop_valid),
      .rec_drop_count(map_rec_drop_count),
      .read_skip_valid(read_skip_valid),
      .fatal(map_fatal),
      .op_error(map_op_error),
      .inflight_count(map_inflight),
      .replay_written(replay_written)
  );

  assign fop_req_cls[ppl_fop_pkg::FOP_REQ_HRD] = ppl_fop_pkg::FOP_CLASS_W'(FCLS_HOST_READ);

  // write buffer
  assign wbuf_flush_req = dump_flush_req || gc_flush_req;
  assign wbuf_flush_stream = dump_flush_stream | gc_flush_stream;

  ppl_wbuf #(
      .Cfg(Cfg),
      .slot_evt_t(slot_evt_t),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t),
      .place_req_t(place_req_t),
      .place_rsp_t(place_rsp_t)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .slot_base(slot_base),
      .gc_base(gc_base),
      .pad_addr(pad_addr),
      .idle_timeout(idle_timeout),
      .flush_req(wbuf_flush_req),
      .flush_stream(wbuf_flush_stream),
      .dump_mode(dump_mode),
      .ledger_ready(ledger_ready),
      .sevt_valid(sevt_valid),
      .sevt(sevt),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .unpin_valid(unpin_valid),
      .unpin_slot(unpin_slot),
      .wq_valid(wq_valid),
      .wq_slot(wq_slot),
      .wq_stream(wq_stream),
      .dur_rd_valid(dur_rd_valid),
      .dur_rd_slot(dur_rd_slot),
      .dur_rd_data(dur_rd_data),
      .dur_rd_superseded(dur_rd_superseded),
      .snap_dur_rd_valid(snap_dur_rd_valid),
      .snap_dur_rd_slot(snap_dur_rd_slot),
      .snap_dur_rd_data(snap_dur_rd_data),
      .rel_valid(rel_valid),
      .rel_slot(rel_slot),
      .gcu_valid(gcu_valid),
      .gcu_ready(gcu_ready),
      .gcu_gc_slot(gcu_gc_slot),
      .gcu_lpa(gcu_lpa),
      .gcu_old_ppa(gcu_old_ppa),
      .gcu_last(gcu_last),
      .gcd_valid(gcd_valid),
      .gcd_gc_slot(gcd_gc_slot),
      .gcd_ppa(gcd_ppa),
      .gcx_valid(gcx_valid),
      .gcx_gc_slot(gcx_gc_slot),
      .nrg_gc_drop_valid(gc_drop_valid),
      .close_req_valid(close_req_valid),
      .close_req_stream(close_req_stream),
      .close_req_live(close_req_live),
      .close_gnt(close_gnt),
      .place_req_valid(place_req_valid),
      .place_req_ready(place_req_ready),
      .place_req(place_req),
      .place_rsp_valid(place_rsp_valid),
      .place_rsp(place_rsp),
      .prg_req_valid(fop_req_valid[ppl_fop_pkg::FOP_REQ_PRG]),
      .prg_req_ready(fop_req_ready[ppl_fop_pkg::FOP_REQ_PRG]),
      .prg_req_data(fop_req_data[ppl_fop_pkg::FOP_REQ_PRG]),
      .prg_req_last(fop_req_last[ppl_fop_pkg::FOP_REQ_PRG]),
      .prg_req_cls(fop_req_cls[ppl_fop_pkg::FOP_REQ_PRG]),
      .prg_req_retry(prg_retry),
      .prg_sts_valid(fop_sts_valid[ppl_fop_pkg::FOP_REQ_PRG]),
      .prg_sts_data(fop_sts_data[ppl_fop_pkg::FOP_REQ_PRG]),
      .prg_sts_last(fop_sts_last[ppl_fop_pkg::FOP_REQ_PRG]),
      .cq_valid(cq_valid),
      .cq_ready(cq_ready),
      .cq_req(cq_req),
      .pend_add_valid(pend_add_valid),
      .pend_add_sb(pend_add_sb),
      .pend_add_count(pend_add_count),
      .pend_sub_valid(pend_sub_valid),
      .pend_sub_sb(pend_sub_sb),
      .pend_sub_count(pend_sub_count),
      .pend_dec_valid(pend_dec_valid),
      .pend_dec_sb(pend_dec_sb),
      .live_slots(live_slots),
      .pending_commits(pending_commits),
      .nrg_stripe_valid(nrg_stripe_valid),
      .nrg_stripe_stream(nrg_stripe_stream),
      .nrg_stripe_live(nrg_stripe_live),
      .nrg_drop_valid(nrg_drop_valid),
      .nrg_drop_stream(nrg_drop_stream),
      .nrg_return_valid(nrg_return_valid),
      .nrg_return_stream(nrg_return_stream),
      .nrg_return_count(nrg_return_count),
      .stripe_valid(stripe_valid),
      .stripe_live(stripe_live)
  );

  // block manager
  ppl_blk #(
      .Cfg(Cfg),
      .delta_t(delta_t),
      .place_req_t(place_req_t),
      .place_rsp_t(place_rsp_t),
      .blk_evt_t(blk_evt_t)
  ) u_blk (
      .clk(clk),
      .rst_n(rst_n),
      .init_start(blk_init_start),
      .init_done(blk_init_done),
      .dump_log(blk_dump_log),
      .dump_active(dump_active),
      .dump_sb_valid(blk_dump_sb_valid),
      .dump_sb(dump_sb),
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
      .place_req_valid(place_req_valid),
      .place_req_ready(place_req_ready),
      .place_req(place_req),
      .place_rsp_valid(place_rsp_valid),
      .place_rsp(place_rsp),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .cur_seq(cur_seq),
      .bevt_valid(bevt_valid),
      .bevt_ready(bevt_ready),
      .bevt(bevt),
      .rd_lookup_count(rd_lookup_count),
      .rd_queued_count(rd_queued_count),
      .adm_req_valid(blk_adm_req_valid),
      .adm_req_kind(blk_adm_req_kind),
      .adm_req_amount(blk_adm_req_amount),
      .adm_gnt(blk_adm_gnt),
      .ers_req_valid(fop_req_valid[ppl_fop_pkg::FOP_REQ_ERS]),
      .ers_req_ready(fop_req_ready[ppl_fop_pkg::FOP_REQ_ERS]),
      .ers_req_data(fop_req_data[ppl_fop_pkg::FOP_REQ_ERS]),
      .ers_req_last(fop_req_last[ppl_fop_pkg::FOP_REQ_ERS]),
      .ers_sts_valid(fop_sts_valid[ppl_fop_pkg::FOP_REQ_ERS]),
      .ers_sts_data(fop_sts_data[ppl_fop_pkg::FOP_REQ_ERS]),
      .ers_sts_last(fop_sts_last[ppl_fop_pkg::FOP_REQ_ERS]),
      .bad_valid(bad_valid),
      .bad_sb(bad_sb),
      .bad_die(bad_die),
      .log_erase_valid(log_erase_valid),
      .log_erase_ready(log_erase_ready),
      .log_erase_sb(log_erase_sb),
      .log_erase_dies(log_erase_dies),
      .log_erase_done(log_erase_done),
      .log_erase_failed(log_erase_failed),
      .host_reserve(blk_host_reserve),
      .hold_blk(hold_blk),
      .free_count(free_count),
      .tbl_rd_valid(sum_rd_valid),
      .tbl_rd_ready(sum_rd_ready),
      .tbl_rd_sb(sum_rd_sb),
      .tbl_rd_rsp_valid(sum_rd_rsp_valid),
      .tbl_rd_rsp(sum_rd_rsp),
      .sweep_req_valid(sweep_req_valid),
      .sweep_req_ready(sweep_req_ready),
      .sweep_req_sb(sweep_req_sb),
      .sweep_rsp_valid(sweep_rsp_valid),
      .sweep_rsp(sweep_rsp),
      .victim_valid(victim_valid),
      .victim_sb(victim_sb),
      .victim_done(victim_done),
      .victim_retire(victim_retire),
      .victim_relocs(victim_relocs),
      .close_start(blk_close_start),
      .close_done(blk_close_done),
      .sum_wr_valid(sum_wr_valid),
      .sum_wr_ready(sum_wr_ready),
      .sum_wr_sb(sum_wr_sb),
      .sum_wr_entry(sum_wr_entry),
      .sum_wr_count_only(sum_wr_count_only),
      .bevt_apply_valid(bevt_apply_valid),
      .bevt_apply_ready(bevt_apply_ready),
      .bevt_apply(bevt_apply)
  );

  assign fop_req_cls[ppl_fop_pkg::FOP_REQ_ERS] = ppl_fop_pkg::FOP_CLASS_W'(FCLS_ERASE);

  // flash scheduler
  ppl_fop #(
      .Cfg(Cfg)
  ) u_fop (
      .clk(clk),
      .rst_n(rst_n),
      .op_epoch(OpEpoch),
      .dump_active(dump_active),
      .req_valid(fop_req_valid),
      .req_ready(fop_req_ready),
      .req_data(fop_req_data),
      .req_last(fop_req_last),
      .req_cls(fop_req_cls),
      .prg_retry(prg_retry),
      .sts_valid(fop_sts_valid),
      .sts_data(fop_sts_data),
      .sts_last(fop_sts_last),
      .m_fl_req_tvalid(m_fl_req_tvalid),
      .m_fl_req_tready(m_fl_req_tready),
      .m_fl_req_tdata(m_fl_req_tdata),
      .m_fl_req_tlast(m_fl_req_tlast),
      .s_fl_sts_tvalid(s_fl_sts_tvalid),
      .s_fl_sts_tready(s_fl_sts_tready),
      .s_fl_sts_tdata(s_fl_sts_tdata),
      .s_fl_sts_tlast(s_fl_sts_tlast),
      .bad_valid(bad_valid),
      .bad_sb(bad_sb),
      .bad_die(bad_die),
      .nrg_issue_valid(nrg_issue_valid),
      .nrg_issue_class(nrg_issue_class),
      .nrg_done_valid(nrg_done_valid),
      .nrg_done_class(nrg_done_class),
      .data_busy(data_busy)
  );

  for (genvar c = 0; c < CHANNELS; c++) begin : g_cost_lane
    assign nrg_issue_cost[c] = ppl_nrg_pkg::CLASS_W'(nrg_issue_class[c]);
    assign nrg_done_cost[c]  = ppl_nrg_pkg::CLASS_W'(nrg_done_class[c]);
  end

  // log writer
  ppl_jrnl #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .delta_t(delta_t),
      .blk_evt_t(blk_evt_t)
  ) u_jrnl (
      .clk(clk),
      .rst_n(rst_n),
      .snap_interval(snap_interval),
      .log_reserve(log_reserve),
      .map_base(map_base),
      .log_base(log_base),
      .pad_addr(pad_addr),
      .resume_valid(resume_valid),
      .resume_format(resume_format),
      .resume_page_no(resume_page_no),
      .resume_seq(resume_seq),
      .resume_mount(resume_mount),
      .resume_position(resume_position),
      .resume_start_page_no(resume_start_page_no),
      .resume_start_seq(resume_start_seq),
      .resume_start_position(resume_start_position),
      .resume_anchor_no(resume_anchor_no),
      .resume_anchor_pair(resume_anchor_pair),
      .resume_anchor_page(resume_anchor_page),
      .resume_anchor_bad(resume_anchor_bad),
      .resume_log_bad(resume_log_bad),
      .resume_lap_bad(resume_lap_bad),
      .track_valid(track_valid),
      .track_first(track_first),
      .track_page_no(track_page_no),
      .track_first_seq(track_first_seq),
      .track_position(track_position),
      .track_has_segment(track_has_segment),
      .track_segment(track_segment),
      .track_summary(track_summary),
      .running(jrnl_running),
      .anchor_durable(anchor_durable),
      .stage_en(stage_en),
      .stage_write(stage_write),
      .stage_bank(stage_bank),
      .stage_addr(stage_addr),
      .stage_wr_data(stage_wr_data),
      .stage_rd_en(stage_rd_en),
      .stage_rd_bank(stage_rd_bank),
      .stage_rd_addr(stage_rd_addr),
      .stage_rd_data(stage_rd_data),
      .delta_valid(delta_valid),
      .delta(delta),
      .delta_credit(delta_credit),
      .bevt_valid(bevt_valid),
      .bevt_ready(bevt_ready),
      .bevt(bevt),
      .dram_req(jrnl_dram_req),
      .dram_rsp(jrnl_dram_rsp),
      .fop_req_valid(fop_req_valid[ppl_fop_pkg::FOP_REQ_JRNL]),
      .fop_req_ready(fop_req_ready[ppl_fop_pkg::FOP_REQ_JRNL]),
      .fop_req_data(fop_req_data[ppl_fop_pkg::FOP_REQ_JRNL]),
      .fop_req_last(fop_req_last[ppl_fop_pkg::FOP_REQ_JRNL]),
      .fop_req_cls(fop_req_cls[ppl_fop_pkg::FOP_REQ_JRNL]),
      .fop_sts_valid(fop_sts_valid[ppl_fop_pkg::FOP_REQ_JRNL]),
      .fop_sts_data(fop_sts_data[ppl_fop_pkg::FOP_REQ_JRNL]),
      .fop_sts_last(fop_sts_last[ppl_fop_pkg::FOP_REQ_JRNL]),
      .lock_req_valid(lock_req_valid),
      .lock_req_seg(lock_req_seg),
      .lock_granted(lock_granted),
      .lock_release(lock_release),
      .snap_stop(fatal),
      .snap_dur_rd_valid(snap_dur_rd_valid),
      .snap_dur_rd_slot(snap_dur_rd_slot),
      .snap_dur_rd_data(snap_dur_rd_data),
      .sum_rd_valid(sum_rd_valid),
      .sum_rd_ready(sum_rd_ready),
      .sum_rd_sb(sum_rd_sb),
      .sum_rd_rsp_valid(sum_rd_rsp_valid),
      .sum_rd_rsp(sum_rd_rsp),
      .log_erase_valid(log_erase_valid),
      .log_erase_ready(log_erase_ready),
      .log_erase_sb(log_erase_sb),
      .log_erase_dies(log_erase_dies),
      .log_erase_done(log_erase_done),
      .log_erase_failed(log_erase_failed),
      .dump_sb(dump_sb),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .cur_seq(cur_seq),
      .next_page_no(next_page_no),
      .mount_no(mount_no),
      .hold_log(hold_log),
      .hold_relocation(hold_relocation),
      .log_free(log_free),
      .fatal(jrnl_fatal),
      .dump_active(dump_active),
      .flush_req(jrnl_flush_req),
      .flush_done(jrnl_flush_done),
      .summary_req(jrnl_summary_req),
      .summary_done(jrnl_summary_done),
      .commit_req(jrnl_commit_req),
      .commit_summary(jrnl_commit_summary),
      .commit_reason(jrnl_commit_reason),
      .commit_done(jrnl_commit_done),
      .nrg_rec_valid(nrg_rec_valid),
      .nrg_page_valid(nrg_page_valid),
      .nrg_page_records(nrg_page_records),
      .evt_page_ok(evt_page_ok),
      .evt_rewrite(evt_rewrite),
      .evt_snapshot(evt_snapshot)
  );

  // energy
  // drop lanes: map, write buffer, GC; the write buffer reports its drops through its stripe events
  assign rec_drop_valid = {gc_rec_drop_valid, 1'b0, map_rec_drop_valid};
  assign rec_drop_count = {gc_rec_drop_count, ppl_nrg_pkg::DROP_COUNT_W'(0), map_rec_drop_count};

  ppl_nrg #(
      .Cfg(Cfg)
  ) u_nrg (
      .clk(clk),
      .rst_n(rst_n),
      .regs(nrg_regs),
      .adc_valid(adc_valid),
      .adc_code(adc_code),
      .cmd_adm_req_valid(cmd_adm_req_valid),
      .cmd_adm_req_kind(cmd_adm_req_kind),
      .cmd_adm_req_amount(cmd_adm_req_amount),
      .cmd_adm_req_stream(cmd_adm_req_stream),
      .cmd_adm_gnt(cmd_adm_gnt),
      .gc_adm_req_valid(gc_adm_req_valid),
      .gc_adm_req_kind(gc_adm_req_kind),
      .gc_adm_req_amount(gc_adm_req_amount),
      .gc_adm_gnt(gc_adm_gnt),
      .blk_adm_req_valid(blk_adm_req_valid),
      .blk_adm_req_kind(blk_adm_req_kind),
      .blk_adm_req_amount(blk_adm_req_amount),
      .blk_adm_gnt(blk_adm_gnt),
      .nrg_stripe_valid(nrg_stripe_valid),
      .nrg_stripe_stream(nrg_stripe_stream),
      .nrg_stripe_live(nrg_stripe_live),
      .nrg_drop_valid(nrg_drop_valid),
      .nrg_drop_stream(nrg_drop_stream),
      .nrg_return_valid(nrg_return_valid),
      .nrg_return_stream(nrg_return_stream),
      .nrg_return_count(nrg_return_count),
      .close_req_valid(close_req_valid),
      .close_req_stream(close_req_stream),
      .close_req_live(close_req_live),
      .close_gnt(close_gnt),
      .nrg_issue_valid(nrg_issue_valid),
      .nrg_issue_class(nrg_issue_cost),
      .nrg_done_valid(nrg_done_valid),
      .nrg_done_class(nrg_done_cost),
      .nrg_rec_valid(nrg_rec_valid),
      .nrg_page_valid(nrg_page_valid),
      .nrg_page_records(nrg_page_records),
      .rec_drop_valid(rec_drop_valid),
      .rec_drop_count(rec_drop_count),
      .read_skip_valid(read_skip_valid),
      .gc_drop_valid(gc_drop_valid),
      .ht_start(ht_start),
      .dump_active(dump_active),
      .pf_latched(pf_latched),
      .estimate(estimate),
      .debt(debt),
      .ceiling(ceiling),
      .energy_low(energy_low),
      .adc_last(adc_last),
      .adc_code_used(adc_code_used),
      .adm_held_event(adm_held_event),
      .ht_status(ht_status),
      .ht_cap_measured(ht_cap_measured),
      .ht_cycles(ht_cycles),
      .ht_done_event(ht_done_event),
      .cap_write(cap_write),
      .holdup_load_en(holdup_load_en)
  );

  // dump
  ppl_dump #(
      .Cfg(Cfg),
      .map_rsp_t(map_rsp_t)
  ) u_dump (
      .clk(clk),
      .rst_n(rst_n),
      .power_fail(power_fail),
      .filter_cycles(power_fail_filter),
      .shutdown_req(shutdown_req),
      .mounted(mounted),
      .pf_latched(pf_latched),
      .dump_active(dump_active),
      .dump_phase(dump_phase),
      .dump_running(dump_running),
      .dump_done(dump_done),
      .dump_cause(dump_cause),
      .dump_summary_written(dump_summary_written),
      .dump_summary_skipped(dump_summary_skipped),
      .dump_units(dump_units),
      .intake_idle(intake_idle),
      .map_ops_in_flight(map_ops_in_flight),
      .data_busy(data_busy),
      .gc_busy(gc_busy),
      .live_slots(live_slots),
      .pending_commits(pending_commits),
      .dump_mode(dump_mode),
      .flush_req(dump_flush_req),
      .flush_stream(dump_flush_stream),
      .jrnl_flush_req(jrnl_flush_req),
      .jrnl_flush_done(jrnl_flush_done),
      .jrnl_summary_req(jrnl_summary_req),
      .jrnl_summary_done(jrnl_summary_done),
      .jrnl_commit_req(jrnl_commit_req),
      .jrnl_commit_summary(jrnl_commit_summary),
      .jrnl_commit_reason(jrnl_commit_reason),
      .jrnl_commit_done(jrnl_commit_done),
      .log_stopped(jrnl_fatal),
      .estimate(estimate),
      .debt(debt),
      .dram_error(dram_error),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp)
  );

  // recovery and format
  ppl_rcv #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t),
      .blk_evt_t(blk_evt_t)
  ) u_rcv (
      .clk(clk),
      .rst_n(rst_n),
      .format_req(format_req),
      .mount_req(mount_req),
      .pf_latched(pf_latched),
      .fatal(fatal),
      .nothing_owed(nothing_owed_q),
      .map_base(map_base_unit),
      .stage_base(stage_base),
      .mounted(mounted),
      .formatting(formatting),
      .mounting(mounting),
      .mount_failed(mount_failed),
      .rcv_state(rcv_state),
      .rcv_error(rcv_error),
      .rcv_summary_counts(rcv_summary_counts),
      .rcv_pages(rcv_pages),
      .rcv_records(rcv_records),
      .rcv_cycles(rcv_cycles),
      .dram_error(rcv_dram_error),
      .dram_req(rcv_dram_req),
      .dram_rsp(rcv_dram_rsp),
      .rcv_req_valid(fop_req_valid[ppl_fop_pkg::FOP_REQ_RCV]),
      .rcv_req_ready(fop_req_ready[ppl_fop_pkg::FOP_REQ_RCV]),
      .rcv_req_data(fop_req_data[ppl_fop_pkg::FOP_REQ_RCV]),
      .rcv_req_last(fop_req_last[ppl_fop_pkg::FOP_REQ_RCV]),
      .rcv_req_cls(fop_req_cls[ppl_fop_pkg::FOP_REQ_RCV]),
      .rcv_sts_valid(fop_sts_valid[ppl_fop_pkg::FOP_REQ_RCV]),
      .rcv_sts_data(fop_sts_data[ppl_fop_pkg::FOP_REQ_RCV]),
      .rcv_sts_last(fop_sts_last[ppl_fop_pkg::FOP_REQ_RCV]),
      .stage_en(stage_en),
      .stage_write(stage_write),
      .stage_bank(stage_bank),
      .stage_addr(stage_addr),
      .stage_wr_data(stage_wr_data),
      .stage_rd_en(stage_rd_en),
      .stage_rd_bank(stage_rd_bank),
      .stage_rd_addr(stage_rd_addr),
      .stage_rd_data(stage_rd_data),
      .rq_valid(rq_valid),
      .rq_ready(rq_ready),
      .rq_req(rq_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .replay_written(replay_written),
      .blk_init_start(blk_init_start),
      .blk_init_done(blk_init_done),
      .blk_dump_log(blk_dump_log),
      .blk_dump_sb_valid(blk_dump_sb_valid),
      .blk_close_start(blk_close_start),
      .blk_close_done(blk_close_done),
      .sum_wr_valid(sum_wr_valid),
      .sum_wr_ready(sum_wr_ready),
      .sum_wr_sb(sum_wr_sb),
      .sum_wr_entry(sum_wr_entry),
      .sum_wr_count_only(sum_wr_count_only),
      .bevt_apply_valid(bevt_apply_valid),
      .bevt_apply_ready(bevt_apply_ready),
      .bevt_apply(bevt_apply),
      .resume_valid(resume_valid),
      .resume_format(resume_format),
      .resume_page_no(resume_page_no),
      .resume_seq(resume_seq),
      .resume_mount(resume_mount),
      .resume_position(resume_position),
      .resume_start_page_no(resume_start_page_no),
      .resume_start_seq(resume_start_seq),
      .resume_start_position(resume_start_position),
      .resume_anchor_no(resume_anchor_no),
      .resume_anchor_pair(resume_anchor_pair),
      .resume_anchor_page(resume_anchor_page),
      .resume_anchor_bad(resume_anchor_bad),
      .resume_log_bad(resume_log_bad),
      .resume_lap_bad(resume_lap_bad),
      .track_valid(track_valid),
      .track_first(track_first),
      .track_page_no(track_page_no),
      .track_first_seq(track_first_seq),
      .track_position(track_position),
      .track_has_segment(track_has_segment),
      .track_segment(track_segment),
      .track_summary(track_summary),
      .jrnl_running(jrnl_running),
      .durable_seq(durable_seq),
      .durable_valid(durable_valid),
      .cur_seq(cur_seq),
      .hold_log(hold_log),
      .anchor_durable(anchor_durable)
  );

  // garbage collector
  ppl_gc #(
      .Cfg(Cfg),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t)
  ) u_gc (
      .clk(clk),
      .rst_n(rst_n),
      .mounted(mounted),
      .dump_active(dump_active),
      .hold_relocation(hold_relocation),
      .free_count(free_count),
      .gc_watermark(gc_watermark),
      .cur_seq(cur_seq),
      .gc_base(gc_base),
      .sweep_req_valid(sweep_req_valid),
      .sweep_req_ready(sweep_req_ready),
      .sweep_req_sb(sweep_req_sb),
      .sweep_rsp_valid(sweep_rsp_valid),
      .sweep_rsp(sweep_rsp),
      .victim_valid(victim_valid),
      .victim_sb(victim_sb),
      .victim_done(victim_done),
      .victim_retire(victim_retire),
      .victim_relocs(victim_relocs),
      .gq_valid(gq_valid),
      .gq_ready(gq_ready),
      .gq_req(gq_req),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp(map_rsp),
      .gc_req_valid(fop_req_valid[ppl_fop_pkg::FOP_REQ_GC]),
      .gc_req_ready(fop_req_ready[ppl_fop_pkg::FOP_REQ_GC]),
      .gc_req_data(fop_req_data[ppl_fop_pkg::FOP_REQ_GC]),
      .gc_req_last(fop_req_last[ppl_fop_pkg::FOP_REQ_GC]),
      .gc_req_cls(fop_req_cls[ppl_fop_pkg::FOP_REQ_GC]),
      .gc_sts_valid(fop_sts_valid[ppl_fop_pkg::FOP_REQ_GC]),
      .gc_sts_data(fop_sts_data[ppl_fop_pkg::FOP_REQ_GC]),
      .gc_sts_last(fop_sts_last[ppl_fop_pkg::FOP_REQ_GC]),
      .bad_valid(bad_valid),
      .bad_sb(bad_sb),
      .bad_die(bad_die),
      .adm_req_valid(gc_adm_req_valid),
      .adm_req_kind(gc_adm_req_kind),
      .adm_req_amount(gc_adm_req_amount),
      .adm_gnt(gc_adm_gnt),
      .rec_drop_valid(gc_rec_drop_valid),
      .rec_drop_count(gc_rec_drop_count),
      .gcu_valid(gcu_valid),
      .gcu_ready(gcu_ready),
      .gcu_gc_slot(gcu_gc_slot),
      .gcu_lpa(gcu_lpa),
      .gcu_old_ppa(gcu_old_ppa),
      .gcu_last(gcu_last),
      .gcd_valid(gcd_valid),
      .gcd_gc_slot(gcd_gc_slot),
      .gcd_ppa(gcd_ppa),
      .gcx_valid(gcx_valid),
      .gcx_gc_slot(gcx_gc_slot),
      .flush_req(gc_flush_req),
      .flush_stream(gc_flush_stream),
      .gc_active(gc_active),
      .gc_victim(gc_victim),
      .evt_gc_victim(evt_gc_victim),
      .evt_gc_relocation(evt_gc_relocation),
      .gc_busy(gc_busy)
  );

  // verilog_format: off
  // A lock granted while the block is fatal is handed back unread. The op that failed keeps its
  // hazard entry until it retires, and it retires only once the map's fatal flag is up, so its
  // segment is first granted with fatal already high. The log writer registers the stop and acts
  // on the second cycle of a grant, which the stop always reaches.
  a_fatal_lock_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(lock_granted) && fatal |-> !jrnl_dram_req.ar_valid until !lock_granted);
  a_dram_answer_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      OwedW'(dram_answered) <= dram_owed_q + OwedW'(dram_issued));
  a_flash_status_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      OwedW'(flash_answered) <= flash_owed_q + OwedW'(flash_taken));
  // verilog_format: on

endmodule
