`ifndef PPL_TB_CFG
`define PPL_TB_CFG PPL_CFG_TEST
`endif

module tb;
  import ppl_pkg::*;
  import ppl_tb_pkg::*;

  localparam ppl_cfg_t Cfg = `PPL_TB_CFG;

  logic clk;

  initial clk = 0;
  always #1.5625ns clk = ~clk;

  ppl_sys_if sys (.clk(clk));
  ppl_cmd_if cmd (.clk(clk));
  ppl_cpl_if cpl (.clk(clk));
  ppl_axi_if axi (.clk(clk));
  ppl_apb_if apb (.clk(clk));
  ppl_power_if power (.clk(clk));

  // flash channels
  logic [CHANNELS-1:0] fl_req_tvalid;
  logic [CHANNELS-1:0] fl_req_tready;
  logic [CHANNELS-1:0][FL_DATA_W-1:0] fl_req_tdata;
  logic [CHANNELS-1:0] fl_req_tlast;
  logic [CHANNELS-1:0] fl_sts_tvalid;
  logic [CHANNELS-1:0] fl_sts_tready;
  logic [CHANNELS-1:0][FL_DATA_W-1:0] fl_sts_tdata;
  logic [CHANNELS-1:0] fl_sts_tlast;
  virtual ppl_flash_if flash_vifs[CHANNELS];

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    ppl_flash_if flash (.clk(clk));

    assign flash.req_tvalid = fl_req_tvalid[c];
    assign flash.req_tdata  = fl_req_tdata[c];
    assign flash.req_tlast  = fl_req_tlast[c];
    assign fl_req_tready[c] = flash.req_tready;
    assign fl_sts_tvalid[c] = flash.sts_tvalid;
    assign fl_sts_tdata[c]  = flash.sts_tdata;
    assign fl_sts_tlast[c]  = flash.sts_tlast;
    assign flash.sts_tready = fl_sts_tready[c];

    initial flash_vifs[c] = flash;

    a_flash_request_held :
    assert property (@(posedge clk) disable iff (!sys.rst_n)
        fl_req_tvalid[c] && !fl_req_tready[c] |=>
        fl_req_tvalid[c] && $stable(
        fl_req_tdata[c]
    ) && $stable(
        fl_req_tlast[c]
    ))
    else ppl_tb_report::error($sformatf("flash request %0d changed before it was taken", c));
  end

  ppl_top #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(sys.rst_n),
      .s_cmd_tvalid(cmd.tvalid),
      .s_cmd_tready(cmd.tready),
      .s_cmd_tdata(cmd.tdata),
      .m_cpl_tvalid(cpl.tvalid),
      .m_cpl_tready(cpl.tready),
      .m_cpl_tdata(cpl.tdata),
      .m_axi_awid(axi.awid),
      .m_axi_awaddr(axi.awaddr),
      .m_axi_awlen(axi.awlen),
      .m_axi_awsize(axi.awsize),
      .m_axi_awburst(axi.awburst),
      .m_axi_awvalid(axi.awvalid),
      .m_axi_awready(axi.awready),
      .m_axi_wdata(axi.wdata),
      .m_axi_wstrb(axi.wstrb),
      .m_axi_wlast(axi.wlast),
      .m_axi_wvalid(axi.wvalid),
      .m_axi_wready(axi.wready),
      .m_axi_bid(axi.bid),
      .m_axi_bresp(axi.bresp),
      .m_axi_bvalid(axi.bvalid),
      .m_axi_bready(axi.bready),
      .m_axi_arid(axi.arid),
      .m_axi_araddr(axi.araddr),
      .m_axi_arlen(axi.arlen),
      .m_axi_arsize(axi.arsize),
      .m_axi_arburst(axi.arburst),
      .m_axi_arvalid(axi.arvalid),
      .m_axi_arready(axi.arready),
      .m_axi_rid(axi.rid),
      .m_axi_rdata(axi.rdata),
      .m_axi_rresp(axi.rresp),
      .m_axi_rlast(axi.rlast),
      .m_axi_rvalid(axi.rvalid),
      .m_axi_rready(axi.rready),
      .m_fl_req_tvalid(fl_req_tvalid),
      .m_fl_req_tready(fl_req_tready),
      .m_fl_req_tdata(fl_req_tdata),
      .m_fl_req_tlast(fl_req_tlast),
      .s_fl_sts_tvalid(fl_sts_tvalid),
      .s_fl_sts_tready(fl_sts_tready),
      .s_fl_sts_tdata(fl_sts_tdata),
      .s_fl_sts_tlast(fl_sts_tlast),
      .apb_psel(apb.psel),
      .apb_penable(apb.penable),
      .apb_pwrite(apb.pwrite),
      .apb_paddr(apb.paddr),
      .apb_pwdata(apb.pwdata),
      .apb_pstrb(apb.pstrb),
      .apb_pprot(apb.pprot),
      .apb_pready(apb.pready),
      .apb_prdata(apb.prdata),
      .apb_pslverr(apb.pslverr),
      .irq(power.irq),
      .power_fail(power.power_fail),
      .adc_valid(power.adc_valid),
      .adc_code(power.adc_code),
      .holdup_load_en(power.holdup_load_en)
  );

  // cover points of the verification plan
  ppl_tb_cover #(
      .Cfg(Cfg)
  ) u_cover (
      .clk(clk),
      .rst_n(sys.rst_n)
  );

  // reset rules of the ports
  a_quiet_in_reset :
  assert property (@(posedge clk) !sys.rst_n |->
      !cmd.tready && !cpl.tvalid && !axi.awvalid && !axi.wvalid && !axi.bready &&
      !axi.arvalid && !axi.rready && fl_req_tvalid == '0 && fl_sts_tready == '0 &&
      !apb.pready && !power.irq && !power.holdup_load_en)
  else ppl_tb_report::error("a ready, valid, irq or holdup_load_en output is high in reset");

  a_nothing_at_first_edge :
  assert property (@(posedge clk) $rose(
      sys.rst_n
  ) |-> !cmd.tready && !cpl.tvalid && !axi.awvalid && !axi.wvalid && !axi.bready && !axi.arvalid &&
      !axi.rready && fl_req_tvalid == '0 && fl_sts_tready == '0)
  else ppl_tb_report::error("a port could transfer at the first edge after reset");

  a_ready_after_first_edge :
  assert property (@(posedge clk) $rose(
      sys.rst_n
  ) |=> cmd.tready && axi.bready && axi.rready && fl_sts_tready == '1)
  else ppl_tb_report::error("an input stream was not ready in the cycle after the first edge");

  a_outputs_known :
  assert property (@(posedge clk) sys.rst_n |-> !$isunknown(
      {
        cmd.tready,
        cpl.tvalid,
        axi.awvalid,
        axi.wvalid,
        axi.bready,
        axi.arvalid,
        axi.rready,
        fl_req_tvalid,
        fl_sts_tready,
        apb.pready,
        power.irq,
        power.holdup_load_en
      }
  ))
  else ppl_tb_report::error("a control output is unknown after reset");

  // every valid output holds its beat until it is taken
  a_completion_held :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
      cpl.tvalid && !cpl.tready |=> cpl.tvalid && $stable(
      cpl.tdata
  ))
  else ppl_tb_report::error("completion changed before it was taken");

  a_completion_known :
  assert property (@(posedge clk) disable iff (!sys.rst_n) cpl.tvalid |-> !$isunknown(cpl.tdata))
  else ppl_tb_report::error("completion beat holds unknown bits");

  a_write_address_held :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
      axi.awvalid && !axi.awready |=>
      axi.awvalid && $stable(
      {axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst}
  ))
  else ppl_tb_report::error("AW changed before it was taken");

  a_write_data_held :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
      axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      {axi.wdata, axi.wstrb, axi.wlast}
  ))
  else ppl_tb_report::error("W changed before it was taken");

  a_read_address_held :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
      axi.arvalid && !axi.arready |=>
      axi.arvalid && $stable(
      {axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst}
  ))
  else ppl_tb_report::error("AR changed before it was taken");

  a_axi_known :
  assert property (@(posedge clk) disable iff (!sys.rst_n) (axi.awvalid -> !$isunknown(
      {axi.awid, axi.awaddr, axi.awlen}
  )) && (axi.wvalid -> !$isunknown(
      {axi.wstrb, axi.wlast}
  )) && (axi.arvalid -> !$isunknown(
      {axi.arid, axi.araddr, axi.arlen}
  )))
  else ppl_tb_report::error("AXI request holds unknown bits");

  a_apb_response_known :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
      apb.psel && apb.penable && apb.pready |-> !$isunknown(
      {apb.prdata, apb.pslverr}
  ))
  else ppl_tb_report::error("APB response holds unknown bits");

  initial begin
    ppl_tb_config cfg;
    ppl_env env;
    ppl_test test;

    // the reset is driven through an edge, so the asynchronous reset acts before the first clock
    sys.rst_n = 1;
    #1;
    sys.rst_n = 0;
    @(posedge clk);
    cfg  = new();
    env  = new(cfg, sys, cmd, cpl, axi, flash_vifs, apb, power);
    test = create_test(cfg.test_name, env);
    if (test == null) begin
      ppl_tb_report::error($sformatf("no test named %s", cfg.test_name));
      env.finish();
    end
    env.start();
    repeat (8) @(posedge clk);
    sys.rst_n <= 1;
    test.body();
    env.finish();
  end
endmodule
