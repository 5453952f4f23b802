module ppl_cmd_trim #(
    parameter type map_req_t = ppl_pkg::map_req_t,
    parameter type map_rsp_t = ppl_pkg::map_rsp_t,
    parameter type cpl_t = ppl_pkg::cpl_t
) (
    input logic clk,
    input logic rst_n,

    input logic start_valid,
    output logic idle,
    input logic [ppl_pkg::CMD_ID_W-1:0] start_cmd_id,
    input ppl_pkg::lpa_t start_lpa,
    input logic [ppl_pkg::LPA_W:0] start_end,

    input logic [ppl_cmd_pkg::CHUNK_W-1:0] chunk_limit,
    input logic dump_active,
    input logic fatal,

    output logic adm_req_valid,
    output logic [ppl_cmd_pkg::ADM_AMOUNT_W-1:0] adm_req_amount,
    input logic adm_gnt,

    output logic op_valid,
    input logic op_ready,
    output map_req_t op_req,
    input logic op_issue,

    input logic map_rsp_valid,
    // only some result fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input map_rsp_t map_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic range_active,
    output ppl_pkg::lpa_t range_next,
    output logic [ppl_pkg::LPA_W:0] range_end,

    output logic cpl_valid,
    input  logic cpl_ready,
    output cpl_t cpl
);

  import ppl_pkg::*;
  import ppl_cmd_pkg::*;

  // records per log page without a segment
  localparam logic [CHUNK_W-1:0] CHUNK_MAX = CHUNK_W'((LOG_PAGE_BYTES - TRAILER_BYTES) / (RECORD_W / 8));
  localparam int unsigned END_W = LPA_W + 1;
  localparam int unsigned OUTSTANDING_W = HZ_W + 4;

  typedef enum logic [2:0] {
    TRIM_IDLE,
    TRIM_SIZE,
    TRIM_ADMIT,
    TRIM_EXPAND,
    TRIM_DRAIN,
    TRIM_DONE
  } trim_state_e;

  trim_state_e state_q;
  logic [CMD_ID_W-1:0] cmd_id_q;
  logic [END_W-1:0] generate_q;
  logic [END_W-1:0] issue_q;
  logic [END_W-1:0] end_q;
  logic [CHUNK_W-1:0] chunk_q;
  logic [CHUNK_W-1:0] left_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic range_q;
  logic stop_q;
  logic error_q;
  logic [STATUS_W-1:0] status_q;

  logic halt;
  logic own_rsp;
  logic op_take;
  logic chunk_last;
  logic [END_W-1:0] remaining;
  logic [CHUNK_W-1:0] limit;

  // A fatal error stops the trim like a dump does, after its admitted chunk, because the
  // map would drop every later op anyway.
  assign halt = dump_active || fatal;
  assign own_rsp = map_rsp_valid && (map_rsp.src == MSRC_TRIM);
  assign op_take = op_valid && op_ready;
  assign chunk_last = left_q == CHUNK_W'(1);
  assign remaining = end_q - generate_q;
  assign limit = (chunk_limit == '0 || chunk_limit > CHUNK_MAX) ? CHUNK_MAX : chunk_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TRIM_IDLE;
      cmd_id_q <= '0;
      generate_q <= '0;
      end_q <= '0;
      chunk_q <= '0;
      left_q <= '0;
      stop_q <= 1'b0;
      status_q <= ST_OK;
    end else begin
      case (state_q)
        TRIM_IDLE: begin
          stop_q <= 1'b0;
          if (start_valid) begin
            state_q <= TRIM_SIZE;
            cmd_id_q <= start_cmd_id;
            generate_q <= END_W'(start_lpa);
            end_q <= start_end;
          end
        end
        TRIM_SIZE: begin
          chunk_q <= (remaining < END_W'(limit)) ? CHUNK_W'(remaining) : limit;
          state_q <= TRIM_ADMIT;
          if (halt) begin
            stop_q  <= 1'b1;
            state_q <= TRIM_DRAIN;
          end
        end
        TRIM_ADMIT: begin
          if (adm_gnt) begin
            left_q  <= chunk_q;
            state_q <= TRIM_EXPAND;
          end else if (halt) begin
            stop_q  <= 1'b1;
            state_q <= TRIM_DRAIN;
          end
        end
        TRIM_EXPAND: begin
          if (op_take) begin
            generate_q <= generate_q + 1'b1;
            left_q <= left_q - 1'b1;
            if (chunk_last) begin
              state_q <= (generate_q + 1'b1 == end_q) ? TRIM_DRAIN : TRIM_SIZE;
            end
          end
        end
        TRIM_DRAIN: begin
          if (!range_q && outstanding_q == '0) begin
            state_q <= TRIM_DONE;
            if (error_q || (stop_q && fatal && generate_q != end_q)) begin
              status_q <= ST_FATAL;
            end else if (stop_q && generate_q != end_q) begin
              status_q <= ST_POWER_FAIL;
            end else begin
              status_q <= ST_OK;
            end
          end
        end
        TRIM_DONE: begin
          if (cpl_ready) begin
            state_q <= TRIM_IDLE;
          end
        end
        default: state_q <= TRIM_IDLE;
      endcase
    end
  end

  // The range is dropped once every generated op has been picked and either the whole
  // range is done or the trim has stopped. Both outcomes of this cycle's pick are compared
  // ahead, so the pick only selects and no adder sits on the grant's path.
  logic [END_W-1:0] issue_next;
  logic drop_now;
  logic drop_after_issue;

  assign issue_next = issue_q + 1'b1;
  assign drop_now = (issue_q == end_q) || (stop_q && issue_q == generate_q);
  assign drop_after_issue = (issue_next == end_q) || (stop_q && issue_next == generate_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
      range_q <= 1'b0;
    end else if (state_q == TRIM_IDLE) begin
      issue_q <= END_W'(start_lpa);
      range_q <= start_valid;
    end else begin
      if (op_issue) begin
        issue_q <= issue_next;
      end
      if (range_q && (op_issue ? drop_after_issue : drop_now)) begin
        range_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      error_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(op_take) - OUTSTANDING_W'(own_rsp);
      if (state_q == TRIM_IDLE) begin
        error_q <= 1'b0;
      end else if (own_rsp && map_rsp.error) begin
        error_q <= 1'b1;
      end
    end
  end

  assign idle = state_q == TRIM_IDLE;
  assign range_active = range_q;
  assign range_next = issue_q[LPA_W-1:0];
  assign range_end = end_q;

  assign adm_req_valid = (state_q == TRIM_ADMIT) && !halt;
  assign adm_req_amount = chunk_q;

  assign op_valid = state_q == TRIM_EXPAND;

  always_comb begin
    op_req = '0;
    op_req.op = MOP_TRIM;
    op_req.src = MSRC_TRIM;
    op_req.lpa = generate_q[LPA_W-1:0];
    op_req.cmd_id = cmd_id_q;
    op_req.trim_last = generate_q + 1'b1 == end_q;
  end

  assign cpl_valid = state_q == TRIM_DONE;

  always_comb begin
    cpl = '0;
    cpl.kind = CPL_HOST;
    cpl.status = status_q;
    cpl.cmd_id = cmd_id_q;
  end

  a_adm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_req_valid && !adm_gnt |=> halt || (adm_req_valid && $stable(
      adm_req_amount
  )));
  a_chunk_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_req_valid |-> adm_req_amount != '0 && adm_req_amount <= CHUNK_MAX);
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !op_ready |=> op_valid && $stable(
      op_req
  ));
  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl
  ));
  a_issue_generated :
  assert property (@(posedge clk) disable iff (!rst_n) op_issue |-> issue_q < generate_q);
  a_own_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) own_rsp |-> outstanding_q != '0);
  a_generate_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> generate_q < end_q);
  a_start_range :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> start_end > END_W'(start_lpa));
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> idle);

endmodule
