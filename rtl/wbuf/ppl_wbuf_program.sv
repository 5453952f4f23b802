module ppl_wbuf_program
  import ppl_pkg::*;
  import ppl_wbuf_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned STRIPES = stripe_count(Cfg.slots, Cfg.gc_slots, Cfg.host_streams)
) (
    input logic clk,
    input logic rst_n,
    input unit_addr_t slot_base,
    input unit_addr_t gc_base,
    input unit_addr_t pad_addr,

    input logic emit_valid,
    output logic emit_ready,
    input stripe_job_t emit_job,

    output logic fetch_req_valid,
    input logic fetch_req_ready,
    output logic [STRIPE_UNIT_W-1:0] fetch_req_addr,
    output logic fetch_req_gc,
    input logic fetch_res_valid,
    output logic fetch_res_ready,
    input unit_fetch_t fetch_res,

    output logic prg_req_valid,
    input logic prg_req_ready,
    output logic [FL_DATA_W-1:0] prg_req_data,
    output logic prg_req_last,
    output logic [2:0] prg_req_cls,
    output logic prg_req_retry,
    input logic prg_sts_valid,
    // a program status carries only its op id and result
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [FL_DATA_W-1:0] prg_sts_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic prg_sts_last,

    output logic done_valid,
    input logic done_ready,
    output logic done_fail,
    output stripe_job_t done_job,

    output logic nrg_stripe_valid,
    output stream_t nrg_stripe_stream,
    output unit_count_t nrg_stripe_live,

    output logic stripe_valid,
    output unit_count_t stripe_live
);

  localparam queue_t DUMP_QUEUE = queue_t'(Cfg.host_streams);
  localparam unit_count_t LAST_BEAT = unit_count_t'(UNITS_PER_PAGE);

  typedef struct packed {
    stripe_t stripe;
    logic fail;
  } status_t;

  // program request
  logic active_q;
  stripe_job_t job_q;
  unit_count_t beat_q;
  unit_count_t fetched_q;
  logic start;
  logic handshake;
  logic [UNIT_W-1:0] unit_index;
  logic real_unit;
  fl_req_hdr_t header;
  fl_req_unit_t unit_beat;
  unit_addr_t unit_base;

  assign start = !active_q && emit_valid;
  assign emit_ready = start;
  assign unit_index = UNIT_W'(beat_q - 1'b1);
  assign real_unit = (beat_q != '0) && ((beat_q - 1'b1) < job_q.count);

  assign fetch_req_valid = active_q && (fetched_q < job_q.count);
  assign fetch_req_addr = {job_q.stripe, fetched_q[UNIT_W-1:0]};
  assign fetch_req_gc = job_q.stream == STREAM_GC;

  always_comb begin
    header = '0;
    header.unit_count = 5'(UNITS_PER_PAGE);
    header.op_id = OP_ID_W'(job_q.stripe);
    header.page = job_q.page;
    header.block = job_q.sb;
    header.die = job_q.die;
    header.slc = job_q.slc;
    header.op = job_q.slc ? FOP_SLC_PROGRAM : FOP_PROGRAM;
  end

  // The base is taken with the stripe, and each fetched unit gets its address in a register stage
  // ahead of the request port, so neither a base register nor the adder reaches the port.
  unit_addr_t unit_base_q;
  logic unit_valid_q;
  unit_addr_t unit_addr_q;
  lpa_t unit_lpa_q;
  logic unit_take;
  logic unit_load;

  assign unit_base = unit_base_q;
  assign unit_take = handshake && real_unit;
  assign unit_load = fetch_res_valid && (!unit_valid_q || unit_take);
  assign fetch_res_ready = unit_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_base_q  <= '0;
      unit_valid_q <= 1'b0;
    end else begin
      if (start) begin
        unit_base_q <= (emit_job.stream == STREAM_GC) ? gc_base : slot_base;
      end
      if (unit_load) begin
        unit_valid_q <= 1'b1;
      end else if (unit_take) begin
        unit_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unit_load) begin
      unit_addr_q <= unit_base + unit_addr_t'(fetch_res.slot);
      unit_lpa_q  <= fetch_res.lpa;
    end
  end

  // padding past the stripe's count
  always_comb begin
    unit_beat = '0;
    unit_beat.unit = unit_index;
    if (real_unit) begin
      unit_beat.addr = unit_addr_q;
      unit_beat.spare_lpa = unit_lpa_q;
      unit_beat.spare_valid = 1'b1;
    end else begin
      unit_beat.addr = pad_addr;
    end
  end

  assign prg_req_valid = active_q && (!real_unit || unit_valid_q);
  assign prg_req_data = (beat_q == '0) ? FL_DATA_W'(header) : FL_DATA_W'(unit_beat);
  assign prg_req_last = beat_q == LAST_BEAT;
  assign prg_req_retry = job_q.retry;
  assign handshake = prg_req_valid && prg_req_ready;

  always_comb begin
    if (job_q.stream == STREAM_DUMP) begin
      prg_req_cls = FCLS_LOG;
    end else if (job_q.stream == STREAM_GC) begin
      prg_req_cls = FCLS_GC;
    end else begin
      prg_req_cls = FCLS_HOST_PROG;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      job_q <= '0;
      beat_q <= '0;
      fetched_q <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        job_q <= emit_job;
        beat_q <= '0;
        fetched_q <= '0;
      end else begin
        if (fetch_req_valid && fetch_req_ready) begin
          fetched_q <= fetched_q + 1'b1;
        end
        if (handshake) begin
          beat_q <= beat_q + 1'b1;
          if (prg_req_last) begin
            active_q <= 1'b0;
          end
        end
      end
    end
  end

  // A gc program was admitted, so only host and dump stripes are reported. The report goes with the
  // header, in the cycle in which the scheduler adds the program cost, so the debt never holds both.
  logic issued;
  logic header_taken;

  assign issued = handshake && prg_req_last;
  assign header_taken = handshake && (beat_q == '0);
  assign nrg_stripe_valid = header_taken && (job_q.stream != STREAM_GC);
  assign nrg_stripe_stream = stream_of_queue(job_q.origin, DUMP_QUEUE);
  assign nrg_stripe_live = job_q.count;

  // every data program, gc stripes included, for the counters
  assign stripe_valid = issued;
  assign stripe_live = job_q.count;

  // stripe record for the status
  stripe_job_t meta_rd;
  logic meta_read;
  // stripe numbers stay below the stripe count
  /* verilator lint_off UNUSEDSIGNAL */
  stripe_t meta_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  ppl_wbuf_ram #(
      .WORDS (STRIPES),
      .data_t(stripe_job_t)
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(meta_read),
      .rd_addr($clog2(STRIPES)'(meta_addr)),
      .rd_data(meta_rd),
      .wr_en(start),
      .wr_addr($clog2(STRIPES)'(emit_job.stripe)),
      .wr_data(emit_job)
  );

  // statuses are pushed, so the status queue holds every stripe
  logic status_body_q;
  logic status_capture;
  logic status_room;
  /* verilator lint_off UNUSEDSIGNAL */
  fl_sts_hdr_t status_header;
  /* verilator lint_on UNUSEDSIGNAL */
  status_t status_in;
  status_t status_out;
  logic status_valid;

  assign status_header = fl_sts_hdr_t'(prg_sts_data);
  assign status_capture = prg_sts_valid && !status_body_q;
  assign status_in.stripe = stripe_t'(status_header.op_id);
  assign status_in.fail = status_header.result != FRES_OK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_body_q <= 1'b0;
    end else if (prg_sts_valid) begin
      status_body_q <= !prg_sts_last;
    end
  end

  ppl_fifo #(
      .DEPTH  (STRIPES),
      .data_t (status_t),
      .USE_RAM(1'b1)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(status_capture),
      .in_ready(status_room),
      .in_data(status_in),
      .out_valid(status_valid),
      .out_ready(meta_read),
      .out_data(status_out),
      .count()
  );

  // status to retirement
  logic held_q;
  logic loading_q;
  logic fail_q;
  stripe_job_t held_job_q;
  logic retire;

  assign meta_read = status_valid && !held_q;
  assign meta_addr = status_out.stripe;
  assign done_valid = held_q && !loading_q;
  assign done_fail = fail_q;
  assign done_job = held_job_q;
  assign retire = done_valid && done_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      loading_q <= 1'b0;
      fail_q <= 1'b0;
      held_job_q <= '0;
    end else begin
      loading_q <= meta_read;
      if (meta_read) begin
        held_q <= 1'b1;
        fail_q <= status_out.fail;
      end else if (retire) begin
        held_q <= 1'b0;
      end
      if (loading_q) begin
        held_job_q <= meta_rd;
      end
    end
  end

  a_status_room :
  assert property (@(posedge clk) disable iff (!rst_n) status_capture |-> status_room);
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      prg_req_valid && !prg_req_ready |=> prg_req_valid
      && $stable(
      {prg_req_data, prg_req_last, prg_req_cls, prg_req_retry}
  ));
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      {done_fail, done_job}
  ));
  a_stripe_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (emit_job.count != '0) && (emit_job.count <= LAST_BEAT));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {emit_valid, prg_req_ready, prg_sts_valid, done_ready}
  ));

  // stripes at the flash scheduler
`ifndef SYNTHESIS
  localparam int unsigned INDEX_W = $clog2(STRIPES);

  logic [STRIPES-1:0] at_flash_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_flash_q <= '0;
    end else begin
      if (issued) begin
        at_flash_q[INDEX_W'(job_q.stripe)] <= 1'b1;
      end
      if (status_capture) begin
        at_flash_q[INDEX_W'(status_in.stripe)] <= 1'b0;
      end
    end
  end

  a_status_known_stripe :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_capture |-> (32'(status_in.stripe) < STRIPES)
      && at_flash_q[INDEX_W'(status_in.stripe)]);
`endif

endmodule
