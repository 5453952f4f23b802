interface ppl_flash_if (
    input logic clk
);
  logic req_tvalid;
  logic req_tready;
  logic [ppl_pkg::FL_DATA_W-1:0] req_tdata;
  logic req_tlast;
  logic sts_tvalid;
  logic sts_tready;
  logic [ppl_pkg::FL_DATA_W-1:0] sts_tdata;
  logic sts_tlast;
endinterface
