module ppl_csr_read
  import ppl_csr_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD
) (
    input logic clk,
    input logic rst_n,

    // access
    input  word_t word,
    input  logic  latch_read,
    output data_t read_value,

    // registers
    input logic [STATUS_BITS-1:0] status,
    input logic [IRQ_BITS-1:0] irq_status,
    input logic [IRQ_BITS-1:0] irq_enable,
    input logic [FILTER_W-1:0] power_fail_filter,
    input logic [BASES-1:0][ppl_pkg::UNIT_ADDR_W-1:0] bases,
    input logic [COSTS-1:0][DATA_W-1:0] costs,
    input data_t cap,
    input data_t adc_lsb,
    input logic [CODE_W-1:0] vmin,
    input logic [WINDOW_W-1:0] adc_window,
    input logic [FRACTION_W-1:0] headroom,
    input data_t erase_margin,
    input logic [CODE_W-1:0] ht_thresh_high,
    input logic [CODE_W-1:0] ht_thresh_low,
    input data_t ht_load_current,
    input data_t ht_margin,
    input data_t ht_timeout,
    input data_t snap_interval,
    input logic [TRIM_CHUNK_W-1:0] trim_chunk,
    input data_t idle_timeout,
    input logic [SB_COUNT_W-1:0] host_reserve,
    input logic [SB_COUNT_W-1:0] gc_watermark,
    input logic [LOG_PAGES_W-1:0] log_reserve,
    input logic [COUNTERS-1:0][COUNTER_W-1:0] count,

    // energy and health test
    input logic [CODE_W-1:0] adc_last,
    input logic [CODE_W-1:0] adc_code_used,
    input logic [ENERGY_W-1:0] estimate,
    input logic [ENERGY_W-1:0] debt,
    input logic [ENERGY_W-1:0] ceiling,
    input logic ht_busy,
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
    input logic gc_active,
    input logic [ppl_pkg::SB_W-1:0] gc_victim,
    input logic [INFLIGHT_W-1:0] map_inflight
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

  // The base, cost and counter banks are read through copies padded with zeros to the reach of
  // their index, so that no read leaves an array.
  localparam int unsigned BASE_SLOTS = 2 ** $bits(base_e);
  localparam int unsigned COST_SLOTS = 2 ** $bits(cost_e);
  localparam int unsigned COUNTER_SLOTS = 2 ** COUNTER_INDEX_W;

  logic [BASE_SLOTS-1:0][ppl_pkg::UNIT_ADDR_W-1:0] base_bank;
  logic [COST_SLOTS-1:0][DATA_W-1:0] cost_bank;
  logic [COUNTER_SLOTS-1:0][COUNTER_W-1:0] counter_bank;
  base_e base_index;
  cost_e cost_index;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic counter_word;

  assign base_bank = $bits(base_bank)'(bases);
  assign cost_bank = $bits(cost_bank)'(costs);
  assign counter_bank = $bits(counter_bank)'(count);
  assign base_index = base_e'(word[3:1]);
  assign cost_index = cost_e'(word[2:0]);
  assign counter_index = word[COUNTER_INDEX_W-1:0];
  assign counter_word = (word >= W_CNT_FIRST) && (word < W_CNT_FIRST + word_t'(COUNTERS));

  // 64-bit values: a LO read keeps the upper bits for the HI read
  logic [ENERGY_HI_W-1:0] estimate_hi_q;
  logic [ENERGY_HI_W-1:0] debt_hi_q;
  logic [ENERGY_HI_W-1:0] ceiling_hi_q;
  logic [SEQ_HI_W-1:0] durable_seq_hi_q;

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

  // map operations in flight, highest since reset
  logic [INFLIGHT_W-1:0] inflight_peak_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_peak_q <= '0;
    end else if (map_inflight > inflight_peak_q) begin
      inflight_peak_q <= map_inflight;
    end
  end

  // read data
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
      W_POWER_FAIL_FILTER: read_value = DATA_W'(power_fail_filter);
      W_MAP_BASE_LO, W_SLOT_BASE_LO, W_GC_BASE_LO, W_LOG_BASE_LO, W_STAGE_BASE_LO, W_PAD_ADDR_LO: begin
        read_value = {base_bank[base_index][BASE_LO_W-1:0], BASE_LO_SHIFT'(0)};
      end
      W_MAP_BASE_HI, W_SLOT_BASE_HI, W_GC_BASE_HI, W_LOG_BASE_HI, W_STAGE_BASE_HI, W_PAD_ADDR_HI: begin
        read_value = DATA_W'(base_bank[base_index][ppl_pkg::UNIT_ADDR_W-1:BASE_LO_W]);
      end
      W_CAP: read_value = cap;
      W_ADC_LSB: read_value = adc_lsb;
      W_VMIN: read_value = DATA_W'(vmin);
      W_ADC_WINDOW: read_value = DATA_W'(adc_window);
      W_HEADROOM: read_value = DATA_W'(headroom);
      W_ERASE_MARGIN: read_value = erase_margin;
      W_ADC_CODE: read_value = adc_code_t'{code: adc_code_used, last: adc_last, default: '0};
      W_ESTIMATE_LO: read_value = estimate[DATA_W-1:0];
      W_ESTIMATE_HI: read_value = DATA_W'(estimate_hi_q);
      W_DEBT_LO: read_value = debt[DATA_W-1:0];
      W_DEBT_HI: read_value = DATA_W'(debt_hi_q);
      W_CEILING_LO: read_value = ceiling[DATA_W-1:0];
      W_CEILING_HI: read_value = DATA_W'(ceiling_hi_q);
      W_COST_TLC_PROG, W_COST_SLC_PROG, W_COST_READ, W_COST_ERASE, W_COST_LOG_PAGE, W_COST_FIXED: begin
        read_value = cost_bank[cost_index];
      end
      W_HT_THRESH_HIGH: read_value = DATA_W'(ht_thresh_high);
      W_HT_THRESH_LOW: read_value = DATA_W'(ht_thresh_low);
      W_HT_LOAD_CURRENT: read_value = ht_load_current;
      W_HT_MARGIN: read_value = ht_margin;
      W_HT_TIMEOUT: read_value = ht_timeout;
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
      W_SNAP_INTERVAL: read_value = snap_interval;
      W_TRIM_CHUNK: read_value = DATA_W'(trim_chunk);
      W_IDLE_TIMEOUT: read_value = idle_timeout;
      W_HOST_RESERVE: read_value = DATA_W'(host_reserve);
      W_GC_WATERMARK: read_value = DATA_W'(gc_watermark);
      W_LOG_RESERVE: read_value = DATA_W'(log_reserve);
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
          read_value = counter_bank[counter_index];
        end
      end
    endcase
  end

  // verilog_format: off
  a_counter_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      latch_read && counter_word |-> 32'(counter_index) < COUNTERS);
  a_base_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      latch_read && (word inside {[W_MAP_BASE_LO:W_PAD_ADDR_HI]}) |-> 32'(base_index) < BASES);
  a_cost_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      latch_read && (word inside {[W_COST_TLC_PROG:W_COST_FIXED]}) |-> 32'(cost_index) < COSTS);
  // verilog_format: on

endmodule
