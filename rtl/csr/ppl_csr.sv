module ppl_csr
  import ppl_csr_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD
) (
    input logic clk,
    input logic rst_n,

    // register port
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input data_t apb_pwdata,
    input logic [STRB_W-1:0] apb_pstrb,
    // protection attributes are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic apb_pready,
    output data_t apb_prdata,
    output logic apb_pslverr,
    output logic irq,

    // commands, one cycle each
    output logic format_req,
    output logic mount_req,
    output logic shutdown_req,
    output logic ht_start,

    // block state
    input logic mounted,
    input logic formatting,
    input logic mounting,
    input logic mount_failed,
    input logic dump_active,
    input logic dump_done,
    input logic fatal,
    input logic pf_latched,
    input logic ht_busy,
    input logic energy_low,
    input logic hold_blk,
    input logic hold_log,
    input logic gc_active,
    input logic ht_done_event,

    // register values for the units
    output logic [FILTER_W-1:0] power_fail_filter,
    output ppl_pkg::unit_addr_t map_base,
    output ppl_pkg::unit_addr_t slot_base,
    output ppl_pkg::unit_addr_t gc_base,
    output ppl_pkg::unit_addr_t log_base,
    output ppl_pkg::unit_addr_t stage_base,
    output ppl_pkg::unit_addr_t pad_addr,
    output data_t cap,
    output data_t adc_lsb,
    output logic [CODE_W-1:0] vmin,
    output logic [WINDOW_W-1:0] adc_window,
    output logic [FRACTION_W-1:0] headroom,
    output data_t erase_margin,
    output data_t cost_tlc_prog,
    output data_t cost_slc_prog,
    output data_t cost_read,
    output data_t cost_erase,
    output data_t cost_log_page,
    output data_t cost_fixed,
    output logic [CODE_W-1:0] ht_thresh_high,
    output logic [CODE_W-1:0] ht_thresh_low,
    output data_t ht_load_current,
    output data_t ht_margin,
    output data_t ht_timeout,
    output data_t snap_interval,
    output logic [TRIM_CHUNK_W-1:0] trim_chunk,
    output data_t idle_timeout,
    output logic [SB_COUNT_W-1:0] host_reserve,
    output logic [SB_COUNT_W-1:0] gc_watermark,
    output logic [LOG_PAGES_W-1:0] log_reserve,

    // energy and health test
    input logic cap_write,
    input data_t cap_measured,
    input logic [CODE_W-1:0] adc_last,
    input logic [CODE_W-1:0] adc_code_used,
    input logic [ENERGY_W-1:0] estimate,
    input logic [ENERGY_W-1:0] debt,
    input logic [ENERGY_W-1:0] ceiling,
    input logic ht_status_done,
    input logic ht_status_aborted,
    input logic [PHASE_W-1:0] ht_status_phase,
    input logic [REASON_W-1:0] ht_status_reason,
    input data_t ht_cap_measured,
    input data_t ht_cycles,

    // log, dump, recovery and GC state
    input logic [SB_COUNT_W-1:0] free_sb,
    input logic [LOG_PAGES_W-1:0] log_free,
    input ppl_pkg::seq_t durable_seq,
    input data_t next_page_no,
    input data_t mount_no,
    input logic [PHASE_W-1:0] dump_phase,
    input logic dump_cause,
    input logic dump_summary_written,
    input logic dump_summary_skipped,
    input logic [ppl_pkg::SB_W-1:0] dump_sb,
    input data_t dump_units,
    input logic [RCV_STATE_W-1:0] rcv_state,
    input logic [RCV_ERROR_W-1:0] rcv_error,
    input logic rcv_summary_counts,
    input data_t rcv_pages,
    input data_t rcv_records,
    input data_t rcv_cycles,
    input logic [ppl_pkg::SB_W-1:0] gc_victim,
    input logic [INFLIGHT_W-1:0] map_inflight,

    // counter events
    input logic evt_write_ok,
    input logic evt_read_ok,
    input logic evt_buffer_hit,
    input logic evt_trim_ok,
    input logic evt_host_error,
    input logic evt_release,
    input logic evt_stripe,
    input logic [INCREMENT_W-1:0] evt_pad_units,
    input logic evt_prog_fail,
    input logic evt_erase_fail,
    input logic evt_read_uncorr,
    input logic evt_log_page,
    input logic evt_log_rewrite,
    input logic evt_snapshot,
    input logic evt_gc_victim,
    input logic evt_gc_relocation,
    input logic evt_erase,
    input logic [ADMIT_REQUESTERS-1:0] evt_admit_held
);

  localparam geo_dies_t GEO_DIES = '{
      rewrite_limit: 8'(Cfg.rewrite_limit),
      host_streams: 8'(Cfg.host_streams),
      dies_per_channel: 8'(Cfg.dies_per_channel),
      channels: 8'(Cfg.channels)
  };
  localparam geo_pages_t GEO_PAGES = '{
      slc_pages: 16'(Cfg.slc_pages),
      tlc_pages: 16'(Cfg.tlc_pages)
  };
  localparam geo_superblocks_t GEO_SUPERBLOCKS = '{
      log_sb_count: 8'(Cfg.log_sb_count),
      log_sb_first: 8'(Cfg.log_sb_first),
      superblocks: 16'(Cfg.superblocks)
  };
  localparam data_t GEO_LPAS = Cfg.lpas;
  localparam geo_slots_t GEO_SLOTS = '{gc_slots: 16'(Cfg.gc_slots), slots: 16'(Cfg.slots)};
  localparam geo_map_t GEO_MAP = '{
      fop_queue_depth: 8'(Cfg.fop_queue_depth),
      map_inflight: 8'(Cfg.map_inflight),
      segment_entries: 16'(Cfg.segment_entries)
  };

  // out of reset from the first edge on, so nothing completes at that edge
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // register storage
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_enable;
  logic [FILTER_W-1:0] filter_q;
  ppl_pkg::unit_addr_t base_q[BASES];
  data_t cost_q[COSTS];
  data_t cap_q;
  data_t adc_lsb_q;
  logic [CODE_W-1:0] vmin_q;
  logic [WINDOW_W-1:0] adc_window_q;
  logic [FRACTION_W-1:0] headroom_q;
  data_t erase_margin_q;
  logic [CODE_W-1:0] ht_thresh_high_q;
  logic [CODE_W-1:0] ht_thresh_low_q;
  data_t ht_load_current_q;
  data_t ht_margin_q;
  data_t ht_timeout_q;
  data_t snap_interval_q;
  logic [TRIM_CHUNK_W-1:0] trim_chunk_q;
  data_t idle_timeout_q;
  logic [SB_COUNT_W-1:0] host_reserve_q;
  logic [SB_COUNT_W-1:0] gc_watermark_q;
  logic [LOG_PAGES_W-1:0] log_reserve_q;
  logic [ENERGY_HI_W-1:0] estimate_hi_q;
  logic [ENERGY_HI_W-1:0] debt_hi_q;
  logic [ENERGY_HI_W-1:0] ceiling_hi_q;
  logic [SEQ_HI_W-1:0] durable_seq_hi_q;
  logic [INFLIGHT_W-1:0] inflight_peak_q;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count;

  // access decode, in the first cycle of the access phase
  word_t word;
  reg_attr_t attr;
  logic aligned;
  logic access_start;
  logic lock_active;
  logic [CTRL_BITS-1:0] command;
  logic command_allowed;
  logic refuse;
  data_t read_value;

  assign word = apb_paddr[APB_ADDR_W-1:2];
  assign attr = reg_attr(word);
  assign aligned = apb_paddr[1:0] == 2'b00;
  assign lock_active = mounted || formatting || mounting;
  assign command = apb_pwdata[CTRL_BITS-1:0];

  always_comb begin
    case (command)
      '0: command_allowed = 1'b1;
      CTRL_BITS'(1 << CTRL_FORMAT), CTRL_BITS'(1 << CTRL_MOUNT): begin
        command_allowed = !mounted && !formatting && !mounting && !pf_latched;
      end
      CTRL_BITS'(1 << CTRL_SHUTDOWN): command_allowed = mounted && !dump_active && !dump_done;
      CTRL_BITS'(1 << CTRL_HT_START): begin
        command_allowed = mounted && !dump_active && !dump_done && !ht_busy && !fatal &&
            (ht_thresh_high_q > ht_thresh_low_q);
      end
      default: command_allowed = 1'b0;
    endcase
  end

  assign refuse = !aligned || !attr.mapped || (apb_pwrite && ((apb_pstrb != '1) ||
      (attr.access == ACC_RO) || (attr.lockable && lock_active) ||
      ((word == W_CTRL) && !command_allowed)));

  // the access phase always lasts two cycles
  logic  ready_q;
  logic  error_q;
  logic  write_q;
  word_t word_q;
  data_t rdata_q;
  logic  commit;

  assign access_start = live_q && apb_psel && apb_penable && !ready_q;
  assign commit = ready_q && write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      write_q <= 1'b0;
      word_q  <= '0;
      rdata_q <= '0;
    end else begin
      ready_q <= access_start;
      error_q <= access_start && refuse;
      write_q <= access_start && apb_pwrite && !refuse;
      word_q  <= word;
      rdata_q <= (access_start && !apb_pwrite && !refuse) ? read_value : '0;
    end
  end

  assign apb_pready  = ready_q;
  assign apb_pslverr = error_q;
  assign apb_prdata  = rdata_q;

  // read data
  logic [STATUS_BITS-1:0] status;
  base_e base_index;
  cost_e cost_index;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic counter_word;

  always_comb begin
    status = '0;
    status[STATUS_MOUNTED] = mounted;
    status[STATUS_FORMATTING] = formatting;
    status[STATUS_MOUNTING] = mounting;
    status[STATUS_MOUNT_FAILED] = mount_failed;
    status[STATUS_DUMP_ACTIVE] = dump_active;
    status[STATUS_DUMP_DONE] = dump_done;
    status[STATUS_FATAL] = fatal;
    status[STATUS_PF_LATCHED] = pf_latched;
    status[STATUS_HT_BUSY] = ht_busy;
    status[STATUS_ENERGY_LOW] = energy_low;
    status[STATUS_HOLD_BLK] = hold_blk;
    status[STATUS_HOLD_LOG] = hold_log;
    status[STATUS_GC_ACTIVE] = gc_active;
  end

  assign base_index = base_e'(word[3:1]);
  assign cost_index = cost_e'(word[2:0]);
  assign counter_index = word[COUNTER_INDEX_W-1:0];
  assign counter_word = (word >= W_CNT_FIRST) && (word < W_CNT_FIRST + word_t'(COUNTERS));

  always_comb begin
    read_value = '0;
    case (word)
      W_ID: read_value = ID_VALUE;
      W_VERSION: read_value = VERSION_VALUE;
      W_GEO_DIES: read_value = GEO_DIES;
      W_GEO_PAGES: read_value = GEO_PAGES;
      W_GEO_SUPERBLOCKS: read_value = GEO_SUPERBLOCKS;
      W_GEO_LPAS: read_value = GEO_LPAS;
      W_GEO_SLOTS: read_value = GEO_SLOTS;
      W_GEO_MAP: read_value = GEO_MAP;
      W_STATUS: read_value = DATA_W'(status);
      W_IRQ_STATUS: read_value = DATA_W'(irq_status);
      W_IRQ_ENABLE: read_value = DATA_W'(irq_enable);
      W_POWER_FAIL_FILTER: read_value = DATA_W'(filter_q);
      W_MAP_BASE_LO, W_SLOT_BASE_LO, W_GC_BASE_LO, W_LOG_BASE_LO, W_STAGE_BASE_LO, W_PAD_ADDR_LO: begin
        read_value = {base_q[base_index][BASE_LO_W-1:0], BASE_LO_SHIFT'(0)};
      end
      W_MAP_BASE_HI, W_SLOT_BASE_HI, W_GC_BASE_HI, W_LOG_BASE_HI, W_STAGE_BASE_HI, W_PAD_ADDR_HI: begin
        read_value = DATA_W'(base_q[base_index][ppl_pkg::UNIT_ADDR_W-1:BASE_LO_W]);
      end
      W_CAP: read_value = cap_q;
      W_ADC_LSB: read_value = adc_lsb_q;
      W_VMIN: read_value = DATA_W'(vmin_q);
      W_ADC_WINDOW: read_value = DATA_W'(adc_window_q);
      W_HEADROOM: read_value = DATA_W'(headroom_q);
      W_ERASE_MARGIN: read_value = erase_margin_q;
      W_ADC_CODE: read_value = adc_code_t'{code: adc_code_used, last: adc_last, default: '0};
      W_ESTIMATE_LO: read_value = estimate[DATA_W-1:0];
      W_ESTIMATE_HI: read_value = DATA_W'(estimate_hi_q);
      W_DEBT_LO: read_value = debt[DATA_W-1:0];
      W_DEBT_HI: read_value = DATA_W'(debt_hi_q);
      W_CEILING_LO: read_value = ceiling[DATA_W-1:0];
      W_CEILING_HI: read_value = DATA_W'(ceiling_hi_q);
      W_COST_TLC_PROG, W_COST_SLC_PROG, W_COST_READ, W_COST_ERASE, W_COST_LOG_PAGE, W_COST_FIXED: begin
        read_value = cost_q[cost_index];
      end
      W_HT_THRESH_HIGH: read_value = DATA_W'(ht_thresh_high_q);
      W_HT_THRESH_LOW: read_value = DATA_W'(ht_thresh_low_q);
      W_HT_LOAD_CURRENT: read_value = ht_load_current_q;
      W_HT_MARGIN: read_value = ht_margin_q;
      W_HT_TIMEOUT: read_value = ht_timeout_q;
      W_HT_STATUS: begin
        read_value = ht_status_t'{
            reason: ht_status_reason,
            phase: ht_status_phase,
            aborted: ht_status_aborted,
            done: ht_status_done,
            busy: ht_busy,
            default: '0
        };
      end
      W_HT_CAP_MEASURED: read_value = ht_cap_measured;
      W_HT_CYCLES: read_value = ht_cycles;
      W_SNAP_INTERVAL: read_value = snap_interval_q;
      W_TRIM_CHUNK: read_value = DATA_W'(trim_chunk_q);
      W_IDLE_TIMEOUT: read_value = idle_timeout_q;
      W_HOST_RESERVE: read_value = DATA_W'(host_reserve_q);
      W_GC_WATERMARK: read_value = DATA_W'(gc_watermark_q);
      W_LOG_RESERVE: read_value = DATA_W'(log_reserve_q);
      W_FREE_SB: read_value = DATA_W'(free_sb);
      W_LOG_FREE: read_value = DATA_W'(log_free);
      W_DURABLE_SEQ_LO: read_value = durable_seq[DATA_W-1:0];
      W_DURABLE_SEQ_HI: read_value = durable_seq_hi_q;
      W_NEXT_PAGE_NO: read_value = next_page_no;
      W_MOUNT_NO: read_value = mount_no;
      W_DUMP_STATUS: begin
        read_value = dump_status_t'{
            dump_sb: dump_sb,
            summary_skipped: dump_summary_skipped,
            summary_written: dump_summary_written,
            cause: dump_cause,
            phase: dump_phase,
            default: '0
        };
      end
      W_DUMP_UNITS: read_value = dump_units;
      W_RCV_STATUS: begin
        read_value = rcv_status_t'{
            summary_counts: rcv_summary_counts,
            error: rcv_error,
            state: rcv_state,
            default: '0
        };
      end
      W_RCV_PAGES: read_value = rcv_pages;
      W_RCV_RECORDS: read_value = rcv_records;
      W_RCV_CYCLES: read_value = rcv_cycles;
      W_GC_STATUS: read_value = gc_status_t'{victim: gc_victim, active: gc_active, default: '0};
      W_MAP_INFLIGHT: begin
        read_value = map_inflight_t'{peak: inflight_peak_q, current: map_inflight, default: '0};
      end
      W_CTRL: read_value = '0;
      default: begin
        if (counter_word) begin
          read_value = count[counter_index];
        end
      end
    endcase
  end

  // 64-bit values: a LO read keeps the upper bits for the HI read
  logic latch_read;

  assign latch_read = access_start && !apb_pwrite && aligned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_hi_q <= '0;
      debt_hi_q <= '0;
      ceiling_hi_q <= '0;
      durable_seq_hi_q <= '0;
    end else if (latch_read) begin
      if (word == W_ESTIMATE_LO) begin
        estimate_hi_q <= estimate[ENERGY_W-1:DATA_W];
      end
      if (word == W_DEBT_LO) begin
        debt_hi_q <= debt[ENERGY_W-1:DATA_W];
      end
      if (word == W_CEILING_LO) begin
        ceiling_hi_q <= ceiling[ENERGY_W-1:DATA_W];
      end
      if (word == W_DURABLE_SEQ_LO) begin
        durable_seq_hi_q <= durable_seq[ppl_pkg::SEQ_W-1:DATA_W];
      end
    end
  end

  // writes take effect at the edge that completes the transfer
  base_e commit_base;
  cost_e commit_cost;

  assign commit_base = base_e'(word_q[3:1]);
  assign commit_cost = cost_e'(word_q[2:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_q <= RESET_POWER_FAIL_FILTER;
      base_q <= '{default: '0};
      cost_q <= '{default: RESET_COST};
      adc_lsb_q <= '0;
      vmin_q <= '0;
      adc_window_q <= RESET_ADC_WINDOW;
      headroom_q <= '0;
      erase_margin_q <= '0;
      ht_thresh_high_q <= '0;
      ht_thresh_low_q <= '0;
      ht_load_current_q <= '0;
      ht_margin_q <= '0;
      ht_timeout_q <= RESET_HT_TIMEOUT;
      snap_interval_q <= RESET_SNAP_INTERVAL;
      trim_chunk_q <= RESET_TRIM_CHUNK;
      idle_timeout_q <= RESET_IDLE_TIMEOUT;
      host_reserve_q <= RESET_HOST_RESERVE;
      gc_watermark_q <= RESET_GC_WATERMARK;
      log_reserve_q <= LOG_PAGES_W'(ppl_pkg::log_reserve_pages(Cfg));
    end else if (commit) begin
      case (word_q)
        W_POWER_FAIL_FILTER: filter_q <= apb_pwdata[FILTER_W-1:0];
        W_MAP_BASE_LO, W_SLOT_BASE_LO, W_GC_BASE_LO, W_LOG_BASE_LO, W_STAGE_BASE_LO, W_PAD_ADDR_LO: begin
          base_q[commit_base][BASE_LO_W-1:0] <= apb_pwdata[DATA_W-1:BASE_LO_SHIFT];
        end
        W_MAP_BASE_HI, W_SLOT_BASE_HI, W_GC_BASE_HI, W_LOG_BASE_HI, W_STAGE_BASE_HI, W_PAD_ADDR_HI: begin
          base_q[commit_base][ppl_pkg::UNIT_ADDR_W-1:BASE_LO_W] <= apb_pwdata[BASE_HI_W-1:0];
        end
        W_COST_TLC_PROG, W_COST_SLC_PROG, W_COST_READ, W_COST_ERASE, W_COST_LOG_PAGE, W_COST_FIXED: begin
          cost_q[commit_cost] <= apb_pwdata;
        end
        W_ADC_LSB: adc_lsb_q <= apb_pwdata;
        W_VMIN: vmin_q <= apb_pwdata[CODE_W-1:0];
        W_ADC_WINDOW: adc_window_q <= apb_pwdata[WINDOW_W-1:0];
        W_HEADROOM: headroom_q <= apb_pwdata[FRACTION_W-1:0];
        W_ERASE_MARGIN: erase_margin_q <= apb_pwdata;
        W_HT_THRESH_HIGH: ht_thresh_high_q <= apb_pwdata[CODE_W-1:0];
        W_HT_THRESH_LOW: ht_thresh_low_q <= apb_pwdata[CODE_W-1:0];
        W_HT_LOAD_CURRENT: ht_load_current_q <= apb_pwdata;
        W_HT_MARGIN: ht_margin_q <= apb_pwdata;
        W_HT_TIMEOUT: ht_timeout_q <= apb_pwdata;
        W_SNAP_INTERVAL: snap_interval_q <= apb_pwdata;
        W_TRIM_CHUNK: trim_chunk_q <= apb_pwdata[TRIM_CHUNK_W-1:0];
        W_IDLE_TIMEOUT: idle_timeout_q <= apb_pwdata;
        W_HOST_RESERVE: host_reserve_q <= apb_pwdata[SB_COUNT_W-1:0];
        W_GC_WATERMARK: gc_watermark_q <= apb_pwdata[SB_COUNT_W-1:0];
        W_LOG_RESERVE: log_reserve_q <= apb_pwdata[LOG_PAGES_W-1:0];
        default: ;
      endcase
    end
  end

  // A measurement that ends in the cycle of an APB write to CAP wins, because it describes the
  // capacitor as it is now.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q <= '0;
    end else if (cap_write) begin
      cap_q <= cap_measured;
    end else if (commit && (word_q == W_CAP)) begin
      cap_q <= apb_pwdata;
    end
  end

  // commands
  logic format_q;
  logic mount_q;
  logic shutdown_q;
  logic ht_start_q;
  logic command_write;

  assign command_write = commit && (word_q == W_CTRL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_q <= 1'b0;
      mount_q <= 1'b0;
      shutdown_q <= 1'b0;
      ht_start_q <= 1'b0;
    end else begin
      format_q <= command_write && apb_pwdata[CTRL_FORMAT];
      mount_q <= command_write && apb_pwdata[CTRL_MOUNT];
      shutdown_q <= command_write && apb_pwdata[CTRL_SHUTDOWN];
      ht_start_q <= command_write && apb_pwdata[CTRL_HT_START];
    end
  end

  assign format_req = format_q;
  assign mount_req = mount_q;
  assign shutdown_req = shutdown_q;
  assign ht_start = ht_start_q;

  // interrupts
  ppl_csr_irq u_irq (
      .clk(clk),
      .rst_n(rst_n),
      .mounted(mounted),
      .mount_failed(mount_failed),
      .dump_done(dump_done),
      .fatal(fatal),
      .pf_latched(pf_latched),
      .energy_low(energy_low),
      .hold_blk(hold_blk),
      .hold_log(hold_log),
      .ht_done_event(ht_done_event),
      .status_write(commit && (word_q == W_IRQ_STATUS)),
      .enable_write(commit && (word_q == W_IRQ_ENABLE)),
      .write_data(apb_pwdata[IRQ_BITS-1:0]),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .irq(irq)
  );

  // map operations in flight, highest since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_peak_q <= '0;
    end else if (map_inflight > inflight_peak_q) begin
      inflight_peak_q <= map_inflight;
    end
  end

  // event counters
  // The held-admission events come late in the cycle from the admission compare of ppl_nrg, so
  // they are registered before they are counted.
  logic [ADMIT_REQUESTERS-1:0] admit_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_held_q <= '0;
    end else begin
      admit_held_q <= evt_admit_held;
    end
  end

  logic [COUNTERS-1:0][INCREMENT_W-1:0] increment;

  always_comb begin
    increment = '0;
    increment[CNT_WRITES] = INCREMENT_W'(evt_write_ok);
    increment[CNT_READS] = INCREMENT_W'(evt_read_ok);
    increment[CNT_BUFFER_HITS] = INCREMENT_W'(evt_buffer_hit);
    increment[CNT_TRIMS] = INCREMENT_W'(evt_trim_ok);
    increment[CNT_ERRORS] = INCREMENT_W'(evt_host_error);
    increment[CNT_RELEASES] = INCREMENT_W'(evt_release);
    increment[CNT_STRIPES] = INCREMENT_W'(evt_stripe);
    increment[CNT_PAD_UNITS] = evt_pad_units;
    increment[CNT_PROG_FAILS] = INCREMENT_W'(evt_prog_fail);
    increment[CNT_ERASE_FAILS] = INCREMENT_W'(evt_erase_fail);
    increment[CNT_READ_UNCORR] = INCREMENT_W'(evt_read_uncorr);
    increment[CNT_LOG_PAGES] = INCREMENT_W'(evt_log_page);
    increment[CNT_LOG_REWRITES] = INCREMENT_W'(evt_log_rewrite);
    increment[CNT_SNAPSHOTS] = INCREMENT_W'(evt_snapshot);
    increment[CNT_GC_VICTIMS] = INCREMENT_W'(evt_gc_victim);
    increment[CNT_GC_RELOCATIONS] = INCREMENT_W'(evt_gc_relocation);
    increment[CNT_ERASES] = INCREMENT_W'(evt_erase);
    increment[CNT_ADMIT_HELD] = INCREMENT_W'($countones(admit_held_q));
  end

  // a write to a counter loads it
  logic counter_load;

  assign counter_load = commit && (word_q >= W_CNT_FIRST) &&
      (word_q < W_CNT_FIRST + word_t'(COUNTERS));

  ppl_csr_counters #(
      .COUNT(COUNTERS)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .increment(increment),
      .load_valid(counter_load),
      .load_index(word_q[COUNTER_INDEX_W-1:0]),
      .load_value(apb_pwdata),
      .count(count)
  );

  // register values
  assign power_fail_filter = filter_q;
  assign map_base = base_q[BASE_MAP];
  assign slot_base = base_q[BASE_SLOT];
  assign gc_base = base_q[BASE_GC];
  assign log_base = base_q[BASE_LOG];
  assign stage_base = base_q[BASE_STAGE];
  assign pad_addr = base_q[BASE_PAD];
  assign cap = cap_q;
  assign adc_lsb = adc_lsb_q;
  assign vmin = vmin_q;
  assign adc_window = adc_window_q;
  assign headroom = headroom_q;
  assign erase_margin = erase_margin_q;
  assign cost_tlc_prog = cost_q[COST_TLC_PROG];
  assign cost_slc_prog = cost_q[COST_SLC_PROG];
  assign cost_read = cost_q[COST_READ];
  assign cost_erase = cost_q[COST_ERASE];
  assign cost_log_page = cost_q[COST_LOG_PAGE];
  assign cost_fixed = cost_q[COST_FIXED];
  assign ht_thresh_high = ht_thresh_high_q;
  assign ht_thresh_low = ht_thresh_low_q;
  assign ht_load_current = ht_load_current_q;
  assign ht_margin = ht_margin_q;
  assign ht_timeout = ht_timeout_q;
  assign snap_interval = snap_interval_q;
  assign trim_chunk = trim_chunk_q;
  assign idle_timeout = idle_timeout_q;
  assign host_reserve = host_reserve_q;
  assign gc_watermark = gc_watermark_q;
  assign log_reserve = log_reserve_q;

  // registers that only APB writes change
  logic [BASES*ppl_pkg::UNIT_ADDR_W-1:0] bases_flat;
  logic [COSTS*DATA_W-1:0] costs_flat;
  localparam int unsigned CONFIG_W = FILTER_W + 3 * CODE_W + WINDOW_W + FRACTION_W +
      TRIM_CHUNK_W + 2 * SB_COUNT_W + LOG_PAGES_W + 7 * DATA_W;
  logic [CONFIG_W-1:0] config_flat;

  always_comb begin
    for (int unsigned b = 0; b < BASES; b++) begin
      bases_flat[b*ppl_pkg::UNIT_ADDR_W+:ppl_pkg::UNIT_ADDR_W] = base_q[b];
    end
    for (int unsigned c = 0; c < COSTS; c++) begin
      costs_flat[c*DATA_W+:DATA_W] = cost_q[c];
    end
  end

  assign config_flat = {
    filter_q,
    adc_lsb_q,
    vmin_q,
    adc_window_q,
    headroom_q,
    erase_margin_q,
    ht_thresh_high_q,
    ht_thresh_low_q,
    ht_load_current_q,
    ht_margin_q,
    ht_timeout_q,
    snap_interval_q,
    trim_chunk_q,
    idle_timeout_q,
    host_reserve_q,
    gc_watermark_q,
    log_reserve_q
  };

  // verilog_format: off
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable);
  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable && $stable({apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb}));
  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(apb_penable) |-> $past(apb_psel && !apb_penable));
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) access_start |=> apb_pready);
  a_ready_in_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready |-> apb_psel && apb_penable && $past(apb_psel && apb_penable && !apb_pready));
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);
  a_locked_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_active |=> $stable({bases_flat, costs_flat}));
  a_refused_write_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |=> $stable({bases_flat, costs_flat, config_flat}));
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({format_q, mount_q, shutdown_q, ht_start_q}));
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({apb_pready, apb_pslverr, apb_prdata, format_q, mount_q, shutdown_q, ht_start_q}));
  // verilog_format: on

endmodule
