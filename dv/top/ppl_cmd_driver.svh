class ppl_cmd_item;
  bit [CMD_DATA_W-1:0] desc;
  longint token;
  int cmd_id;
  int opcode;
  int lpa;
  int slot = -1;
  int dest = -1;
  longint sent_cycle;
endclass

class ppl_cmd_driver;
  virtual ppl_cmd_if vif;
  virtual ppl_sys_if sys;
  ppl_host host;
  ppl_cmd_item pending[$];
  ppl_cmd_item current;
  int gap;

  function new(virtual ppl_cmd_if vif, virtual ppl_sys_if sys, int gap);
    this.vif = vif;
    this.sys = sys;
    this.gap = gap;
  endfunction

  // a descriptor already presented stays valid through a reset, as the port rules require
  task run();
    vif.tvalid <= 0;
    vif.tdata  <= 0;
    forever begin
      @(posedge vif.clk);
      if (current != null && vif.tvalid && vif.tready) begin
        if (sys.rst_n !== 1'b1) begin
          ppl_tb_report::error("command port took a descriptor during reset");
        end
        current.sent_cycle = sys.cycle;
        host.sent(current);
        current = null;
      end
      if (current == null && pending.size() > 0 && !ppl_tb_random::chance(gap)) begin
        current = pending.pop_front();
      end
      vif.tvalid <= current != null;
      if (current != null) begin
        vif.tdata <= current.desc;
      end
    end
  endtask

  function int queued();
    return pending.size() + (current != null);
  endfunction
endclass
