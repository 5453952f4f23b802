module ppl_csr_irq
  import ppl_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // event sources
    input logic mounted,
    input logic mount_failed,
    input logic dump_done,
    input logic fatal,
    input logic pf_latched,
    input logic energy_low,
    input logic hold_blk,
    input logic hold_log,
    input logic ht_done_event,

    // register writes completing in this cycle
    input logic status_write,
    input logic enable_write,
    input logic [IRQ_BITS-1:0] write_data,

    output logic [IRQ_BITS-1:0] irq_status,
    output logic [IRQ_BITS-1:0] irq_enable,
    output logic irq
);

  // events from rising status levels
  logic mounted_q;
  logic mount_failed_q;
  logic dump_done_q;
  logic fatal_q;
  logic pf_latched_q;
  logic energy_low_q;
  logic hold_blk_q;
  logic hold_log_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mounted_q <= 1'b0;
      mount_failed_q <= 1'b0;
      dump_done_q <= 1'b0;
      fatal_q <= 1'b0;
      pf_latched_q <= 1'b0;
      energy_low_q <= 1'b0;
      hold_blk_q <= 1'b0;
      hold_log_q <= 1'b0;
    end else begin
      mounted_q <= mounted;
      mount_failed_q <= mount_failed;
      dump_done_q <= dump_done;
      fatal_q <= fatal;
      pf_latched_q <= pf_latched;
      energy_low_q <= energy_low;
      hold_blk_q <= hold_blk;
      hold_log_q <= hold_log;
    end
  end

  logic [IRQ_BITS-1:0] irq_event;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_MOUNT_DONE] = mounted && !mounted_q;
    irq_event[IRQ_MOUNT_FAILED] = mount_failed && !mount_failed_q;
    irq_event[IRQ_DUMP_DONE] = dump_done && !dump_done_q;
    irq_event[IRQ_FATAL] = fatal && !fatal_q;
    irq_event[IRQ_POWER_FAIL] = pf_latched && !pf_latched_q;
    irq_event[IRQ_ENERGY_LOW] = energy_low && !energy_low_q;
    irq_event[IRQ_HT_DONE] = ht_done_event;
    irq_event[IRQ_INTAKE_HELD] = (hold_blk && !hold_blk_q) || (hold_log && !hold_log_q);
  end

  // write 1 to clear; an event in the cycle of the clearing write wins
  logic [IRQ_BITS-1:0] status_q;
  logic [IRQ_BITS-1:0] enable_q;
  logic [IRQ_BITS-1:0] status_next;
  logic [IRQ_BITS-1:0] enable_next;
  logic irq_q;

  assign status_next = (status_q & ~(status_write ? write_data : '0)) | irq_event;
  assign enable_next = enable_write ? write_data : enable_q;

  // the output is registered from the next values, so it follows the registers without a lag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      status_q <= status_next;
      enable_q <= enable_next;
      irq_q <= (status_next & enable_next) != '0;
    end
  end

  assign irq_status = status_q;
  assign irq_enable = enable_q;
  assign irq = irq_q;

  // last cycle's events, for the check below
  logic [IRQ_BITS-1:0] event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= irq_event;
    end
  end

  // verilog_format: off
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ((status_q & enable_q) != '0));
  a_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n) (status_q & event_q) == event_q);
  a_clear_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !status_write |=> (status_q & $past(status_q)) == $past(status_q));
  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq, status_q, enable_q}));
  // verilog_format: on

endmodule
