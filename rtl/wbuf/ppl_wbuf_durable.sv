module ppl_wbuf_durable
  import ppl_pkg::*;
#(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    localparam int unsigned ADDR_W = $clog2(Cfg.slots)
) (
    input logic clk,
    input logic rst_n,

    input logic   wr_valid,
    input slot_t  wr_slot,
    input entry_t wr_data,

    input  logic   inherit_rd_valid,
    input  slot_t  inherit_rd_slot,
    output entry_t inherit_rd_data,

    input  logic   dur_rd_valid,
    input  slot_t  dur_rd_slot,
    output entry_t dur_rd_data,
    input  logic   snap_dur_rd_valid,
    input  slot_t  snap_dur_rd_slot,
    output entry_t snap_dur_rd_data
);

  typedef logic [ADDR_W-1:0] addr_t;

  // slot numbers stay below the configured count
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic addr_t slot_addr(slot_t slot);
    return addr_t'(slot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Writes reach the RAMs a cycle late from flops, so that the wide write fan-out starts at a
  // flop. A read then misses the newest two writes, and both are bypassed.
  logic   last_wr_q;
  slot_t  last_wr_slot_q;
  entry_t last_wr_data_q;
  entry_t prior_wr_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wr_q <= 1'b0;
    end else begin
      last_wr_q <= wr_valid;
    end
  end

  // The write flops load every cycle and have no reset, because each lane bit of the slot drives
  // several hundred mask pins and should have a plain flop at the root of its buffer tree. Both
  // are read only while last_wr_q is set.
  always_ff @(posedge clk) begin
    last_wr_slot_q <= wr_slot;
    last_wr_data_q <= wr_data;
    if (last_wr_q) begin
      prior_wr_data_q <= last_wr_data_q;
    end
  end

  // one copy per reader
  entry_t inherit_rd;
  entry_t map_rd;
  entry_t snap_rd;

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(entry_t)
  ) u_inherit (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(inherit_rd_valid),
      .rd_addr(slot_addr(inherit_rd_slot)),
      .rd_data(inherit_rd),
      .wr_en(last_wr_q),
      .wr_addr(slot_addr(last_wr_slot_q)),
      .wr_data(last_wr_data_q)
  );

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(entry_t)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(dur_rd_valid),
      .rd_addr(slot_addr(dur_rd_slot)),
      .rd_data(map_rd),
      .wr_en(last_wr_q),
      .wr_addr(slot_addr(last_wr_slot_q)),
      .wr_data(last_wr_data_q)
  );

  ppl_wbuf_ram #(
      .WORDS (Cfg.slots),
      .data_t(entry_t)
  ) u_snap (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(snap_dur_rd_valid),
      .rd_addr(slot_addr(snap_dur_rd_slot)),
      .rd_data(snap_rd),
      .wr_en(last_wr_q),
      .wr_addr(slot_addr(last_wr_slot_q)),
      .wr_data(last_wr_data_q)
  );

  // inheritance read, newest two writes forwarded
  logic inherit_last_q;
  logic inherit_prior_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inherit_last_q  <= 1'b0;
      inherit_prior_q <= 1'b0;
    end else if (inherit_rd_valid) begin
      inherit_last_q  <= wr_valid && (wr_slot == inherit_rd_slot);
      inherit_prior_q <= last_wr_q && (last_wr_slot_q == inherit_rd_slot);
    end
  end

  always_comb begin
    if (inherit_last_q) begin
      inherit_rd_data = last_wr_data_q;
    end else if (inherit_prior_q) begin
      inherit_rd_data = prior_wr_data_q;
    end else begin
      inherit_rd_data = inherit_rd;
    end
  end

  // a read in the cycle of an install's write returns the new value
  logic   map_read_q;
  logic   snap_read_q;
  logic   map_last_q;
  logic   map_prior_q;
  logic   snap_last_q;
  logic   snap_prior_q;
  entry_t dur_rd_data_q;
  entry_t snap_dur_rd_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_read_q   <= 1'b0;
      snap_read_q  <= 1'b0;
      map_last_q   <= 1'b0;
      map_prior_q  <= 1'b0;
      snap_last_q  <= 1'b0;
      snap_prior_q <= 1'b0;
    end else begin
      map_read_q   <= dur_rd_valid;
      snap_read_q  <= snap_dur_rd_valid;
      map_last_q   <= dur_rd_valid && wr_valid && (wr_slot == dur_rd_slot);
      map_prior_q  <= dur_rd_valid && last_wr_q && (last_wr_slot_q == dur_rd_slot);
      snap_last_q  <= snap_dur_rd_valid && wr_valid && (wr_slot == snap_dur_rd_slot);
      snap_prior_q <= snap_dur_rd_valid && last_wr_q && (last_wr_slot_q == snap_dur_rd_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (map_read_q) begin
      if (map_last_q) begin
        dur_rd_data_q <= last_wr_data_q;
      end else if (map_prior_q) begin
        dur_rd_data_q <= prior_wr_data_q;
      end else begin
        dur_rd_data_q <= map_rd;
      end
    end
    if (snap_read_q) begin
      if (snap_last_q) begin
        snap_dur_rd_data_q <= last_wr_data_q;
      end else if (snap_prior_q) begin
        snap_dur_rd_data_q <= prior_wr_data_q;
      end else begin
        snap_dur_rd_data_q <= snap_rd;
      end
    end
  end

  assign dur_rd_data = dur_rd_data_q;
  assign snap_dur_rd_data = snap_dur_rd_data_q;

  a_reads_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!dur_rd_valid || (32'(dur_rd_slot) < Cfg.slots))
      && (!snap_dur_rd_valid || (32'(snap_dur_rd_slot) < Cfg.slots)));
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wr_valid, inherit_rd_valid, dur_rd_valid, snap_dur_rd_valid}
  ));

endmodule
