module ppl_nrg
  import ppl_nrg_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type regs_t = ppl_nrg_pkg::nrg_regs_t
) (
    input logic  clk,
    input logic  rst_n,
    input regs_t regs,

    // holdup voltage
    input logic adc_valid,
    input logic [ppl_pkg::ADC_W-1:0] adc_code,

    // admission
    input logic cmd_adm_req_valid,
    input logic [2:0] cmd_adm_req_kind,
    input logic [AMOUNT_W-1:0] cmd_adm_req_amount,
    input logic [ppl_pkg::STREAM_W-1:0] cmd_adm_req_stream,
    output logic cmd_adm_gnt,
    input logic gc_adm_req_valid,
    input logic [2:0] gc_adm_req_kind,
    input logic [AMOUNT_W-1:0] gc_adm_req_amount,
    output logic gc_adm_gnt,
    input logic blk_adm_req_valid,
    input logic [2:0] blk_adm_req_kind,
    input logic [AMOUNT_W-1:0] blk_adm_req_amount,
    output logic blk_adm_gnt,

    // write buffer
    input logic nrg_stripe_valid,
    input logic [ppl_pkg::STREAM_W-1:0] nrg_stripe_stream,
    input logic [LIVE_W-1:0] nrg_stripe_live,
    input logic nrg_drop_valid,
    input logic [ppl_pkg::STREAM_W-1:0] nrg_drop_stream,
    input logic nrg_return_valid,
    input logic [ppl_pkg::STREAM_W-1:0] nrg_return_stream,
    input logic [LIVE_W-1:0] nrg_return_count,
    input logic close_req_valid,
    input logic [ppl_pkg::STREAM_W-1:0] close_req_stream,
    input logic [LIVE_W-1:0] close_req_live,
    output logic close_gnt,

    // flash scheduler, one lane per channel
    input logic [FLASH_LANES-1:0] nrg_issue_valid,
    input logic [FLASH_LANES-1:0][CLASS_W-1:0] nrg_issue_class,
    input logic [FLASH_LANES-1:0] nrg_done_valid,
    input logic [FLASH_LANES-1:0][CLASS_W-1:0] nrg_done_class,

    // log writer
    input logic nrg_rec_valid,
    input logic nrg_page_valid,
    input logic [PAGE_RECORDS_W-1:0] nrg_page_records,

    // expected records not produced, from the map, the write buffer and GC
    input logic [DROP_SOURCES-1:0] rec_drop_valid,
    input logic [DROP_SOURCES-1:0][DROP_COUNT_W-1:0] rec_drop_count,
    input logic read_skip_valid,
    input logic gc_drop_valid,

    // health test control
    input logic ht_start,
    input logic dump_active,
    input logic pf_latched,

    // live values
    output logic [ENERGY_W-1:0] estimate,
    output logic [ENERGY_W-1:0] debt,
    output logic [ENERGY_W-1:0] ceiling,
    output logic energy_low,
    output logic [ppl_pkg::ADC_W-1:0] adc_last,
    output logic [ppl_pkg::ADC_W-1:0] adc_code_used,
    output logic [REQUESTERS-1:0] adm_held_event,

    // health test
    output nrg_ht_status_t ht_status,
    output logic [Q32_W-1:0] ht_cap_measured,
    output logic [31:0] ht_cycles,
    output logic ht_done_event,
    output logic cap_write,
    output logic holdup_load_en
);

  if (Cfg.channels != FLASH_LANES) begin : g_lanes_check
    $error("ppl_nrg takes one flash scheduler lane per channel");
  end

  // admission requests as they arrive
  logic [REQUESTERS-1:0] req_valid;
  logic [REQUESTERS-1:0][2:0] req_kind;
  logic [REQUESTERS-1:0][AMOUNT_W-1:0] req_amount;
  logic [REQUESTERS-1:0][ppl_pkg::STREAM_W-1:0] req_stream;

  assign req_valid[REQ_CMD] = cmd_adm_req_valid;
  assign req_kind[REQ_CMD] = cmd_adm_req_kind;
  assign req_amount[REQ_CMD] = cmd_adm_req_amount;
  assign req_stream[REQ_CMD] = cmd_adm_req_stream;
  assign req_valid[REQ_GC] = gc_adm_req_valid;
  assign req_kind[REQ_GC] = gc_adm_req_kind;
  assign req_amount[REQ_GC] = gc_adm_req_amount;
  assign req_stream[REQ_GC] = ppl_pkg::STREAM_GC;
  assign req_valid[REQ_BLK] = blk_adm_req_valid;
  assign req_kind[REQ_BLK] = blk_adm_req_kind;
  assign req_amount[REQ_BLK] = blk_adm_req_amount;
  assign req_stream[REQ_BLK] = '0;

  // Every input from another unit is registered here before any logic uses it. The flash, write
  // buffer and log events are registered in the first stage of the event pipeline instead.
  regs_t regs_q;
  logic [REQUESTERS-1:0] req_valid_q;
  nrg_step_t req_step_q[REQUESTERS];
  logic close_valid_q;
  logic [ppl_pkg::STREAM_W-1:0] close_stream_q;
  logic [LIVE_W-1:0] close_live_q;
  logic ht_start_q;
  logic dump_active_q;
  logic pf_latched_q;
  logic ceiling_change_q;
  logic ceiling_change;

  // a new value of any register behind the ceiling or the step costs
  assign ceiling_change = regs.cap != regs_q.cap || regs.adc_lsb != regs_q.adc_lsb
      || regs.vmin != regs_q.vmin || regs.headroom != regs_q.headroom
      || regs.erase_margin != regs_q.erase_margin || regs.ht_thresh_low != regs_q.ht_thresh_low
      || regs.ht_margin != regs_q.ht_margin || regs.cost_tlc_prog != regs_q.cost_tlc_prog
      || regs.cost_slc_prog != regs_q.cost_slc_prog || regs.cost_read != regs_q.cost_read
      || regs.cost_erase != regs_q.cost_erase || regs.cost_log_page != regs_q.cost_log_page
      || regs.cost_fixed != regs_q.cost_fixed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_q <= '0;
      req_valid_q <= '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        req_step_q[r] <= '0;
      end
      close_valid_q <= 1'b0;
      close_stream_q <= '0;
      close_live_q <= '0;
      ht_start_q <= 1'b0;
      dump_active_q <= 1'b0;
      pf_latched_q <= 1'b0;
      ceiling_change_q <= 1'b0;
    end else begin
      regs_q <= regs;
      req_valid_q <= req_valid;
      for (int r = 0; r < REQUESTERS; r++) begin
        req_step_q[r] <= step_of_request(req_kind[r], req_amount[r], req_stream[r]);
      end
      close_valid_q <= close_req_valid;
      close_stream_q <= close_req_stream;
      close_live_q <= close_req_live;
      ht_start_q <= ht_start;
      dump_active_q <= dump_active;
      pf_latched_q <= pf_latched;
      ceiling_change_q <= ceiling_change;
    end
  end

  // estimator
  logic [ppl_pkg::ADC_W-1:0] code_used;
  logic [SCALE_W-1:0] scale;
  logic [ENERGY_W-1:0] low_energy;

  ppl_nrg_scale u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .cap(regs_q.cap),
      .adc_lsb(regs_q.adc_lsb),
      .scale(scale)
  );

  ppl_nrg_estimate u_estimate (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_code(adc_code),
      .adc_window(regs_q.adc_window),
      .vmin(regs_q.vmin),
      .low_code(regs_q.ht_thresh_low),
      .scale(scale),
      .adc_last(adc_last),
      .code_used(code_used),
      .estimate(estimate),
      .low_energy(low_energy)
  );

  // ceiling and limits
  logic ht_active;
  logic ceiling_lowered;
  acc_t fixed_debt;
  acc_t page_stripe_cost[PAGE_STEPS][STRIPE_STEPS];
  acc_t limit[LIMITS];
  acc_t limit_next[LIMITS];

  ppl_nrg_limit u_limit (
      .clk(clk),
      .rst_n(rst_n),
      .cost_tlc_prog(regs_q.cost_tlc_prog),
      .cost_slc_prog(regs_q.cost_slc_prog),
      .cost_read(regs_q.cost_read),
      .cost_erase(regs_q.cost_erase),
      .cost_log_page(regs_q.cost_log_page),
      .cost_fixed(regs_q.cost_fixed),
      .erase_margin(regs_q.erase_margin),
      .headroom(regs_q.headroom),
      .ht_margin(regs_q.ht_margin),
      .ht_active(ht_active),
      .estimate(estimate),
      .low_energy(low_energy),
      .fixed_debt(fixed_debt),
      .page_stripe_cost(page_stripe_cost),
      .limit(limit),
      .limit_next(limit_next),
      .ceiling(ceiling),
      .ceiling_lowered(ceiling_lowered)
  );

  // debt events
  logic applied_valid;
  acc_t applied_linear;
  logic [COST_CLASSES-1:0][3:0] applied_class_add;
  logic [COST_CLASSES-1:0][3:0] applied_class_remove;
  logic applied_record_add;
  logic [ROOM_W-1:0] applied_record_remainder;
  logic [PAGE_QUOTIENT_W-1:0] applied_record_pages;
  logic [STREAMS-1:0][LIVE_W:0] applied_buffer_remove;
  logic [STREAMS-1:0][LIVE_W-1:0] applied_buffer_add;
  logic applied_closed_remove;
  logic return_pending;
  logic withdraw_valid;
  nrg_step_t withdraw_step;
  logic energy_low_q;

  ppl_nrg_events u_events (
      .clk(clk),
      .rst_n(rst_n),
      .cost_tlc_prog(regs_q.cost_tlc_prog),
      .cost_slc_prog(regs_q.cost_slc_prog),
      .cost_read(regs_q.cost_read),
      .cost_erase(regs_q.cost_erase),
      .cost_log_page(regs_q.cost_log_page),
      .stripe_valid(nrg_stripe_valid),
      .stripe_stream(nrg_stripe_stream),
      .stripe_live(nrg_stripe_live),
      .drop_valid(nrg_drop_valid),
      .drop_stream(nrg_drop_stream),
      .return_valid(nrg_return_valid),
      .return_stream(nrg_return_stream),
      .return_count(nrg_return_count),
      .issue_valid(nrg_issue_valid),
      .issue_class(nrg_issue_class),
      .done_valid(nrg_done_valid),
      .done_class(nrg_done_class),
      .rec_valid(nrg_rec_valid),
      .page_valid(nrg_page_valid),
      .page_records(nrg_page_records),
      .rec_drop_valid(rec_drop_valid),
      .rec_drop_count(rec_drop_count),
      .read_skip_valid(read_skip_valid),
      .gc_drop_valid(gc_drop_valid),
      .withdraw_valid(withdraw_valid),
      .withdraw_step(withdraw_step),
      .applied_valid(applied_valid),
      .applied_linear(applied_linear),
      .applied_class_add(applied_class_add),
      .applied_class_remove(applied_class_remove),
      .applied_record_add(applied_record_add),
      .applied_record_remainder(applied_record_remainder),
      .applied_record_pages(applied_record_pages),
      .applied_buffer_remove(applied_buffer_remove),
      .applied_buffer_add(applied_buffer_add),
      .applied_closed_remove(applied_closed_remove),
      .return_pending(return_pending)
  );

  // admission
  logic [REQUESTERS-1:0] req_decide;
  logic [REQUESTERS-1:0] req_gnt;
  logic [REQUESTERS-1:0] held_event;
  logic close_decide;
  acc_t debt_base;
  acc_t debt_base_next;
  acc_t debt_pending_step;
  acc_t debt_pending_linear;
  logic [ROOM_W-1:0] record_room;
  logic [STREAMS-1:0][BUF_ROOM_W-1:0] buffer_room;

  assign cmd_adm_gnt = req_gnt[REQ_CMD];
  assign gc_adm_gnt  = req_gnt[REQ_GC];
  assign blk_adm_gnt = req_gnt[REQ_BLK];

  ppl_nrg_admit u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid_q),
      .step(req_step_q),
      .decide(req_decide),
      .req_gnt(req_gnt),
      .held_event(held_event),
      .withdraw_valid(withdraw_valid),
      .withdraw_step(withdraw_step),
      .close_valid(close_valid_q),
      .close_stream(close_stream_q),
      .close_live(close_live_q),
      .dump_active(dump_active_q),
      .return_pending(return_pending),
      .close_decide(close_decide),
      .close_gnt(close_gnt),
      .ceiling_change(ceiling_change_q),
      .cap_write(cap_write),
      .limit(limit),
      .limit_next(limit_next),
      .debt_base(debt_base),
      .debt_base_next(debt_base_next),
      .debt_pending_step(debt_pending_step),
      .debt_pending_linear(debt_pending_linear),
      .record_room(record_room),
      .buffer_room(buffer_room),
      .energy_low(energy_low_q),
      .withdraw_allowed(dump_active_q || pf_latched_q),
      .events_applied(applied_valid)
  );

  logic [COST_CLASSES-1:0][COST_W-1:0] class_cost;

  assign class_cost[NCOST_TLC_PROG] = regs_q.cost_tlc_prog;
  assign class_cost[NCOST_SLC_PROG] = regs_q.cost_slc_prog;
  assign class_cost[NCOST_READ] = regs_q.cost_read;
  assign class_cost[NCOST_ERASE] = regs_q.cost_erase;
  assign class_cost[NCOST_LOG_PAGE] = regs_q.cost_log_page;

  ppl_nrg_debt u_debt (
      .clk(clk),
      .rst_n(rst_n),
      .class_cost(class_cost),
      .fixed_debt(fixed_debt),
      .page_stripe_cost(page_stripe_cost),
      .grant(req_decide),
      .step(req_step_q),
      .close_grant(close_decide),
      .close_stream(close_stream_q),
      .close_live(close_live_q),
      .applied_linear(applied_linear),
      .applied_class_add(applied_class_add),
      .applied_class_remove(applied_class_remove),
      .applied_record_add(applied_record_add),
      .applied_record_remainder(applied_record_remainder),
      .applied_record_pages(applied_record_pages),
      .applied_buffer_remove(applied_buffer_remove),
      .applied_buffer_add(applied_buffer_add),
      .applied_closed_remove(applied_closed_remove),
      .debt_base(debt_base),
      .debt_base_next(debt_base_next),
      .debt_pending_step(debt_pending_step),
      .debt_pending_linear(debt_pending_linear),
      .record_room(record_room),
      .buffer_room(buffer_room),
      .debt(debt)
  );

  // outputs to other units, each from a register
  logic [ppl_pkg::ADC_W-1:0] code_used_q;
  logic [REQUESTERS-1:0] held_event_q;
  nrg_ht_status_t ht_status_raw;
  nrg_ht_status_t ht_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_low_q <= 1'b0;
      code_used_q  <= '0;
      held_event_q <= '0;
      ht_status_q  <= '0;
    end else begin
      energy_low_q <= estimate < debt;
      code_used_q  <= code_used;
      held_event_q <= held_event;
      ht_status_q  <= ht_status_raw;
    end
  end

  assign energy_low = energy_low_q;
  assign adc_code_used = code_used_q;
  assign adm_held_event = held_event_q;
  assign ht_status = ht_status_q;

  // health test
  ppl_nrg_health u_health (
      .clk(clk),
      .rst_n(rst_n),
      .ht_start(ht_start_q),
      .dump_active(dump_active_q),
      .pf_latched(pf_latched_q),
      .adc_valid(adc_valid),
      .adc_code(adc_code),
      .thresh_high(regs_q.ht_thresh_high),
      .thresh_low(regs_q.ht_thresh_low),
      .load_current(regs_q.ht_load_current),
      .margin(regs_q.ht_margin),
      .timeout(regs_q.ht_timeout),
      .adc_lsb(regs_q.adc_lsb),
      .estimate(estimate),
      .debt(debt),
      .ceiling(ceiling),
      .ceiling_lowered(ceiling_lowered),
      .active(ht_active),
      .holdup_load_en(holdup_load_en),
      .status(ht_status_raw),
      .cap_measured(ht_cap_measured),
      .cycles(ht_cycles),
      .done_event(ht_done_event),
      .cap_write(cap_write)
  );

  a_write_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_adm_req_valid && cmd_adm_req_kind == ppl_pkg::ADM_HOST_WRITE
      |-> 32'(cmd_adm_req_stream) < Cfg.host_streams);
  a_trim_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_adm_req_valid && cmd_adm_req_kind == ppl_pkg::ADM_TRIM_CHUNK
      |-> 32'(cmd_adm_req_amount) <= RECORDS_PER_PAGE);
  a_hold_when_low :
  assert property (@(posedge clk) disable iff (!rst_n) energy_low |-> req_decide == '0);
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {req_gnt, close_gnt, energy_low, holdup_load_en, cap_write, ht_done_event}
  ));

endmodule
