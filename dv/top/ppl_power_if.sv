interface ppl_power_if (
    input logic clk
);
  logic power_fail;
  logic adc_valid;
  logic [ppl_pkg::ADC_W-1:0] adc_code;
  logic holdup_load_en;
  logic irq;
endinterface
