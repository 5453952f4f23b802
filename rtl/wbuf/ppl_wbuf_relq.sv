module ppl_wbuf_relq
  import ppl_pkg::*;
#(
    parameter  int unsigned DEPTH = 2048,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned ROWS  = DEPTH / 2,
    localparam int unsigned ROW_W = PTR_W - 1
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  first_valid,
    input  slot_t first_slot,
    input  logic  second_valid,
    input  slot_t second_slot,
    output logic  rel_valid,
    output slot_t rel_slot
);

  if (DEPTH < 4 || DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("ppl_wbuf_relq needs a power-of-two depth of at least four");
  end

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W:0] stored_q;
  logic read;
  logic read_bank_q;
  logic read_q;
  slot_t rel_slot_q;
  logic rel_valid_q;

  // releases are taken one cycle late, so the ledger's release decision reaches no RAM pin
  logic first_valid_q;
  slot_t first_slot_q;
  logic second_valid_q;
  slot_t second_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      first_valid_q  <= first_valid;
      second_valid_q <= second_valid;
    end
  end

  always_ff @(posedge clk) begin
    first_slot_q  <= first_slot;
    second_slot_q <= second_slot;
  end

  // Bank writes. Each bank keeps its own write row in a flop, because the row drives the lane
  // mask of every macro of the bank and must not wait for the push count.
  logic [1:0] push_count;
  slot_t lead_slot;
  logic [1:0] bank_wr_en;
  logic [1:0][ROW_W-1:0] bank_wr_row_q;
  slot_t bank_wr_slot[2];
  slot_t bank_rd_slot[2];

  assign push_count = 2'(first_valid_q) + 2'(second_valid_q);
  assign lead_slot = first_valid_q ? first_slot_q : second_slot_q;
  assign read = stored_q != '0;

  for (genvar b = 0; b < 2; b++) begin : g_bank_write
    logic lead_bank;

    assign lead_bank = wr_ptr_q[0] == 1'(b);
    assign bank_wr_en[b] = lead_bank ? (push_count != 2'd0) : (push_count == 2'd2);
    assign bank_wr_slot[b] = lead_bank ? lead_slot : second_slot_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_wr_row_q[b] <= '0;
      end else if (bank_wr_en[b]) begin
        bank_wr_row_q[b] <= bank_wr_row_q[b] + 1'b1;
      end
    end

    a_row_follows_pointer :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_wr_en[b] |-> bank_wr_row_q[b] == ROW_W'((wr_ptr_q + PTR_W'(!lead_bank)) >> 1));
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    ppl_wbuf_ram #(
        .WORDS (ROWS),
        .data_t(slot_t)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .rd_en(read && (rd_ptr_q[0] == 1'(b))),
        .rd_addr(rd_ptr_q[PTR_W-1:1]),
        .rd_data(bank_rd_slot[b]),
        .wr_en(bank_wr_en[b]),
        .wr_addr(bank_wr_row_q[b]),
        .wr_data(bank_wr_slot[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
      read_q <= 1'b0;
      read_bank_q <= 1'b0;
      rel_valid_q <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(push_count);
      rd_ptr_q <= rd_ptr_q + PTR_W'(read);
      stored_q <= stored_q + (PTR_W + 1)'(push_count) - (PTR_W + 1)'(read);
      read_q <= read;
      read_bank_q <= rd_ptr_q[0];
      rel_valid_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rel_slot_q <= bank_rd_slot[read_bank_q];
    end
  end

  assign rel_valid = rel_valid_q;
  assign rel_slot  = rel_slot_q;

  // a slot is in the queue at most once
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_q + (PTR_W + 1)'(push_count) <= (PTR_W + 1)'(DEPTH));
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({first_valid, second_valid}));

endmodule
