interface ppl_cpl_if (
    input logic clk
);
  logic tvalid;
  logic tready;
  logic [ppl_pkg::CPL_DATA_W-1:0] tdata;
endinterface
