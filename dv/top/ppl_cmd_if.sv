interface ppl_cmd_if (
    input logic clk
);
  logic tvalid;
  logic tready;
  logic [ppl_pkg::CMD_DATA_W-1:0] tdata;
endinterface
