module ppl_cmd_cpl #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    parameter type cpl_t = ppl_pkg::cpl_t,
    parameter int unsigned CREDITS = 4 * Cfg.map_inflight,
    localparam int unsigned CREDIT_W = $clog2(CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,

    output logic m_cpl_tvalid,
    input logic m_cpl_tready,
    output logic [ppl_pkg::CPL_DATA_W-1:0] m_cpl_tdata,

    input  logic accept,
    output logic credit_available,

    input logic map_rsp_valid,
    // only some result fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input map_rsp_t map_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic hrd_sts_valid,
    input logic [ppl_pkg::CMD_ID_W-1:0] hrd_sts_cmd_id,
    input logic hrd_sts_ok,

    input  logic intake_valid,
    output logic intake_ready,
    input  cpl_t intake_cpl,

    input  logic trim_valid,
    output logic trim_ready,
    input  cpl_t trim_cpl,

    input logic rel_valid,
    input ppl_pkg::slot_t rel_slot,

    output logic unpin_valid,
    output ppl_pkg::slot_t unpin_slot,

    output logic own_set_valid,
    output ppl_pkg::slot_t own_set_slot,

    output logic evt_write_ok,
    output logic evt_read_ok,
    output logic evt_trim_ok
);

  import ppl_pkg::*;

  localparam int unsigned INPUTS = 5;
  localparam int unsigned IN_MAP = 0;
  localparam int unsigned IN_READ = 1;
  localparam int unsigned IN_INTAKE = 2;
  localparam int unsigned IN_TRIM = 3;
  localparam int unsigned IN_RELEASE = 4;
  localparam int unsigned RELEASE_DEPTH = (Cfg.slots > 2) ? Cfg.slots : 2;

  typedef struct packed {
    logic [STATUS_W-1:0] status;
    logic unmapped;
    logic buffer_hit;
    logic unpin;
    logic write;
    logic [CMD_ID_W-1:0] cmd_id;
    slot_t slot;
  } host_cpl_t;

  typedef struct packed {
    logic [CMD_ID_W-1:0] cmd_id;
    logic ok;
  } read_cpl_t;

  // map results that complete a host command
  logic map_host;
  logic map_push;
  host_cpl_t map_entry;
  logic map_in_ready;
  logic map_valid;
  host_cpl_t map_head;
  logic map_pop;

  assign map_host = map_rsp_valid && (map_rsp.src == MSRC_HOST);
  assign map_push = map_host && (map_rsp.error || map_rsp.op == MOP_INSTALL || !entry_is_ppa(
      map_rsp.found
  ));

  always_comb begin
    map_entry = '0;
    map_entry.cmd_id = map_rsp.cmd_id;
    map_entry.write = map_rsp.op == MOP_INSTALL;
    if (map_rsp.error) begin
      map_entry.status = ST_FATAL;
    end else begin
      map_entry.status = ST_OK;
      if (map_rsp.op == MOP_LOOKUP) begin
        map_entry.unmapped = entry_is_unmapped(map_rsp.found);
        map_entry.buffer_hit = entry_is_tag(map_rsp.found);
        map_entry.unpin = entry_is_tag(map_rsp.found);
        map_entry.slot = entry_is_tag(map_rsp.found) ? entry_slot(map_rsp.found) : '0;
      end else begin
        map_entry.unpin = 1'b1;
        map_entry.slot  = map_rsp.slot;
      end
    end
  end

  ppl_fifo #(
      .DEPTH  (CREDITS),
      .data_t (host_cpl_t),
      .USE_RAM(1'b1)
  ) u_map_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(map_push),
      .in_ready(map_in_ready),
      .in_data(map_entry),
      .out_valid(map_valid),
      .out_ready(map_pop),
      .out_data(map_head),
      .count()
  );

  // flash read statuses of host reads
  logic read_in_ready;
  logic read_valid;
  read_cpl_t read_entry;
  read_cpl_t read_head;
  logic read_pop;

  assign read_entry.cmd_id = hrd_sts_cmd_id;
  assign read_entry.ok = hrd_sts_ok;

  ppl_fifo #(
      .DEPTH  (CREDITS),
      .data_t (read_cpl_t),
      .USE_RAM(1'b1)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(hrd_sts_valid),
      .in_ready(read_in_ready),
      .in_data(read_entry),
      .out_valid(read_valid),
      .out_ready(read_pop),
      .out_data(read_head),
      .count()
  );

  // slot releases, one place per slot
  logic  release_in_ready;
  logic  release_valid;
  slot_t release_head;
  logic  release_pop;

  ppl_fifo #(
      .DEPTH  (RELEASE_DEPTH),
      .data_t (slot_t),
      .USE_RAM(1'b1)
  ) u_release_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rel_valid),
      .in_ready(release_in_ready),
      .in_data(rel_slot),
      .out_valid(release_valid),
      .out_ready(release_pop),
      .out_data(release_head),
      .count()
  );

  // merge
  logic [INPUTS-1:0] request;
  logic [INPUTS-1:0] grant;
  logic load;
  logic out_valid_q;
  cpl_t out_q;
  logic out_unpin_q;
  slot_t out_unpin_slot_q;
  logic out_write_q;
  logic out_read_q;
  logic out_trim_q;
  cpl_t candidate[INPUTS];
  logic transfer;

  assign load = (request != '0) && (!out_valid_q || m_cpl_tready);
  assign request = {release_valid, trim_valid, intake_valid, read_valid, map_valid};

  ppl_rr_arb #(
      .N(INPUTS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .accept(load),
      .grant(grant),
      .grant_index()
  );

  assign map_pop = load && grant[IN_MAP];
  assign read_pop = load && grant[IN_READ];
  assign intake_ready = load && grant[IN_INTAKE];
  assign trim_ready = load && grant[IN_TRIM];
  assign release_pop = load && grant[IN_RELEASE];

  always_comb begin
    candidate[IN_MAP] = '0;
    candidate[IN_MAP].kind = CPL_HOST;
    candidate[IN_MAP].status = map_head.status;
    candidate[IN_MAP].unmapped = map_head.unmapped;
    candidate[IN_MAP].buffer_hit = map_head.buffer_hit;
    candidate[IN_MAP].cmd_id = map_head.cmd_id;
    candidate[IN_MAP].slot = map_head.buffer_hit ? map_head.slot : '0;

    candidate[IN_READ] = '0;
    candidate[IN_READ].kind = CPL_HOST;
    candidate[IN_READ].status = read_head.ok ? ST_OK : ST_MEDIA_ERROR;
    candidate[IN_READ].cmd_id = read_head.cmd_id;

    candidate[IN_INTAKE] = intake_cpl;
    candidate[IN_TRIM] = trim_cpl;

    candidate[IN_RELEASE] = '0;
    candidate[IN_RELEASE].kind = CPL_RELEASE;
    candidate[IN_RELEASE].status = ST_OK;
    candidate[IN_RELEASE].slot = release_head;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end else if (m_cpl_tready) begin
      out_valid_q <= 1'b0;
    end
  end

  cpl_t chosen;

  always_comb begin
    chosen = '0;
    for (int i = 0; i < INPUTS; i++) begin
      if (grant[i]) begin
        chosen = candidate[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_q <= chosen;
      out_unpin_q <= grant[IN_MAP] && map_head.unpin;
      out_unpin_slot_q <= map_head.slot;
      out_write_q <= grant[IN_MAP] && map_head.write;
      out_read_q <= (grant[IN_MAP] && !map_head.write) || grant[IN_READ];
      out_trim_q <= grant[IN_TRIM];
    end
  end

  assign m_cpl_tvalid = out_valid_q;
  assign m_cpl_tdata = CPL_DATA_W'(out_q);
  assign transfer = m_cpl_tvalid && m_cpl_tready;

  // A buffer hit, and a write from its install on, keep the slot pinned until the host
  // has taken the completion, so the slot's release beat can never overtake it. A
  // released slot returns to the host only when its release beat is taken.
  assign unpin_valid = transfer && out_unpin_q;
  assign unpin_slot = out_unpin_slot_q;
  assign own_set_valid = transfer && (out_q.kind == CPL_RELEASE);

  // completed commands for the event counters
  assign evt_write_ok = transfer && out_write_q && (out_q.status == ST_OK);
  assign evt_read_ok = transfer && out_read_q && (out_q.status == ST_OK);
  assign evt_trim_ok = transfer && out_trim_q && (out_q.status == ST_OK);
  assign own_set_slot = out_q.slot;

  // host completion credits, one per accepted descriptor
  logic [CREDIT_W-1:0] credit_q;
  logic credit_return;

  assign credit_return = transfer && (out_q.kind == CPL_HOST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(CREDITS);
    end else begin
      credit_q <= credit_q - CREDIT_W'(accept) + CREDIT_W'(credit_return);
    end
  end

  assign credit_available = credit_q != '0;

  a_map_room :
  assert property (@(posedge clk) disable iff (!rst_n) map_push |-> map_in_ready);
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) hrd_sts_valid |-> read_in_ready);
  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> release_in_ready);
  a_credit_taken :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> credit_q != '0);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CREDIT_W'(CREDITS));
  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_tvalid && !m_cpl_tready |=> m_cpl_tvalid && $stable(
      m_cpl_tdata
  ));
  a_no_cpl_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_cpl_tvalid);
  a_unpin_host :
  assert property (@(posedge clk) disable iff (!rst_n) unpin_valid |-> out_q.kind == CPL_HOST && out_q.status == ST_OK);
  a_intake_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      intake_valid && !intake_ready |=> intake_valid && $stable(
      intake_cpl
  ));

endmodule
