module ppl_map_frd #(
    parameter type fl_req_hdr_t  = ppl_pkg::fl_req_hdr_t,
    parameter type fl_req_unit_t = ppl_pkg::fl_req_unit_t,
    parameter type fl_sts_hdr_t  = ppl_pkg::fl_sts_hdr_t,
    parameter type fl_sts_unit_t = ppl_pkg::fl_sts_unit_t
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    output logic in_ready,
    input logic [ppl_pkg::CMD_ID_W-1:0] in_cmd_id,
    input ppl_pkg::ppa_t in_ppa,
    input ppl_pkg::unit_addr_t in_dest,

    output logic frd_req_valid,
    input logic frd_req_ready,
    output logic [ppl_pkg::FL_DATA_W-1:0] frd_req_data,
    output logic frd_req_last,
    output logic queued,

    input logic frd_sts_valid,
    input logic [ppl_pkg::FL_DATA_W-1:0] frd_sts_data,
    input logic frd_sts_last,

    output logic hrd_sts_valid,
    output logic [ppl_pkg::CMD_ID_W-1:0] hrd_sts_cmd_id,
    output logic hrd_sts_ok
);

  import ppl_pkg::*;
  import ppl_map_pkg::UNIT_COUNT_W;

  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct packed {
    fl_req_hdr_t  hdr;
    fl_req_unit_t unit;
  } read_t;

  // request beats
  read_t entry;
  read_t head;
  logic  head_valid;
  logic  head_pop;
  logic  unit_beat_q;

  always_comb begin
    entry = '0;
    entry.hdr.op = FOP_READ;
    entry.hdr.slc = 1'b0;
    entry.hdr.die = in_ppa.die;
    entry.hdr.block = in_ppa.sb;
    entry.hdr.page = in_ppa.page;
    entry.hdr.op_id = in_cmd_id;
    entry.hdr.unit_count = UNIT_COUNT_W'(1);
    entry.unit.addr = in_dest;
    entry.unit.unit = in_ppa.unit;
    entry.unit.spare_lpa = '0;
    entry.unit.spare_valid = 1'b0;
  end

  ppl_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(read_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head),
      .count()
  );

  assign frd_req_valid = head_valid;
  assign frd_req_data = unit_beat_q ? FL_DATA_W'(head.unit) : FL_DATA_W'(head.hdr);
  assign frd_req_last = unit_beat_q;
  assign head_pop = frd_req_valid && frd_req_ready && unit_beat_q;
  assign queued = head_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_beat_q <= 1'b0;
    end else if (frd_req_valid && frd_req_ready) begin
      unit_beat_q <= !unit_beat_q;
    end
  end

  // read status
  // only the id, result and error flags of a status are read
  /* verilator lint_off UNUSEDSIGNAL */
  fl_sts_hdr_t sts_hdr;
  fl_sts_unit_t sts_unit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic body_q;
  logic [CMD_ID_W-1:0] id_q;
  logic ok_q;
  logic beat_ok;
  logic [CMD_ID_W-1:0] beat_id;
  logic out_valid_q;
  logic [CMD_ID_W-1:0] out_id_q;
  logic out_ok_q;

  assign sts_hdr = fl_sts_hdr_t'(frd_sts_data);
  assign sts_unit = fl_sts_unit_t'(frd_sts_data);
  assign beat_ok = body_q ? (ok_q && !sts_unit.uncorrectable && !sts_unit.erased) :
      (sts_hdr.result == FRES_OK && !sts_hdr.erased);
  assign beat_id = body_q ? id_q : sts_hdr.op_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_q <= 1'b0;
      id_q <= '0;
      ok_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_id_q <= '0;
      out_ok_q <= 1'b0;
    end else begin
      out_valid_q <= frd_sts_valid && frd_sts_last;
      if (frd_sts_valid) begin
        body_q <= !frd_sts_last;
        id_q <= beat_id;
        ok_q <= beat_ok;
        out_id_q <= beat_id;
        out_ok_q <= beat_ok;
      end
    end
  end

  assign hrd_sts_valid = out_valid_q;
  assign hrd_sts_cmd_id = out_id_q;
  assign hrd_sts_ok = out_ok_q;

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      frd_req_valid && !frd_req_ready |=> frd_req_valid && $stable(
      frd_req_data
  ) && $stable(
      frd_req_last
  ));
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);
  a_no_request_in_reset :
  assert property (@(posedge clk) !rst_n |-> !frd_req_valid);

endmodule
