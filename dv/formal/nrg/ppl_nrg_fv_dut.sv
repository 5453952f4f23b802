module ppl_nrg_fv_dut
  import ppl_nrg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input nrg_regs_t regs,
    input logic adc_valid,
    input logic [ppl_pkg::ADC_W-1:0] adc_code,
    output logic [SCALE_W-1:0] scale,
    output logic rows_zero
);

  ppl_nrg #(
      .Cfg(ppl_pkg::PPL_CFG_FORMAL)
  ) u_nrg (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .adc_valid(adc_valid),
      .adc_code(adc_code),
      .cmd_adm_req_valid('0),
      .cmd_adm_req_kind('0),
      .cmd_adm_req_amount('0),
      .cmd_adm_req_stream('0),
      .cmd_adm_gnt(),
      .gc_adm_req_valid('0),
      .gc_adm_req_kind('0),
      .gc_adm_req_amount('0),
      .gc_adm_gnt(),
      .blk_adm_req_valid('0),
      .blk_adm_req_kind('0),
      .blk_adm_req_amount('0),
      .blk_adm_gnt(),
      .nrg_stripe_valid('0),
      .nrg_stripe_stream('0),
      .nrg_stripe_live('0),
      .nrg_drop_valid('0),
      .nrg_drop_stream('0),
      .nrg_return_valid('0),
      .nrg_return_stream('0),
      .nrg_return_count('0),
      .close_req_valid('0),
      .close_req_stream('0),
      .close_req_live('0),
      .close_gnt(),
      .nrg_issue_valid('0),
      .nrg_issue_class('0),
      .nrg_done_valid('0),
      .nrg_done_class('0),
      .nrg_rec_valid('0),
      .nrg_page_valid('0),
      .nrg_page_records('0),
      .rec_drop_valid('0),
      .rec_drop_count('0),
      .read_skip_valid('0),
      .gc_drop_valid('0),
      .ht_start('0),
      .dump_active('0),
      .pf_latched('0),
      .estimate(),
      .debt(),
      .ceiling(),
      .energy_low(),
      .adc_last(),
      .adc_code_used(),
      .adm_held_event(),
      .ht_status(),
      .ht_cap_measured(),
      .ht_cycles(),
      .ht_done_event(),
      .cap_write(),
      .holdup_load_en()
  );

  // the estimator's own signals, as the bind in simulation takes them
  assign scale = u_nrg.u_estimate.scale;
  assign rows_zero = {
    u_nrg.u_estimate.row_low_even_q,
    u_nrg.u_estimate.row_low_odd_q,
    u_nrg.u_estimate.row_high_even_q,
    u_nrg.u_estimate.row_high_odd_q
  } == '0;

endmodule
