class ppl_apb_driver;
  localparam int TIMEOUT = 64;

  virtual ppl_apb_if vif;
  int accesses;
  int idle_max;

  function new(virtual ppl_apb_if vif, int idle_max);
    this.vif = vif;
    this.idle_max = idle_max;
  endfunction

  function void drive_idle();
    vif.psel <= 0;
    vif.penable <= 0;
    vif.pwrite <= 0;
    vif.paddr <= 0;
    vif.pwdata <= 0;
    vif.pstrb <= 0;
    vif.pprot <= 0;
  endfunction

  // every transfer must take exactly one wait state
  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit slverr);
    int waits = 0;
    repeat (ppl_tb_random::range(0, idle_max)) @(posedge vif.clk);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strb : 4'b0000;
    vif.pprot <= 3'b000;
    @(posedge vif.clk);
    vif.penable <= 1;
    forever begin
      @(posedge vif.clk);
      if (vif.pready === 1'b1) begin
        break;
      end
      waits++;
      if (waits == TIMEOUT) begin
        ppl_tb_report::error($sformatf("APB transfer to %h never completed", addr));
        break;
      end
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    if (waits != 1) begin
      ppl_tb_report::error($sformatf("APB transfer to %h took %0d wait states", addr, waits));
    end
    accesses++;
    drive_idle();
  endtask

  task write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit slverr;
    transfer(1, addr, data, 4'hf, unused, slverr);
    if (slverr) begin
      ppl_tb_report::error($sformatf("APB write of %h to %h refused", data, addr));
    end
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    transfer(0, addr, 0, 4'h0, data, slverr);
    if (slverr) begin
      ppl_tb_report::error($sformatf("APB read of %h refused", addr));
    end
  endtask
endclass
