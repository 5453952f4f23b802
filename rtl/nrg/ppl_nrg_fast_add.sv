module ppl_nrg_fast_add #(
    parameter int unsigned W = 8
) (
    input logic [W-1:0] a,
    input logic [W-1:0] b,
    input logic carry_in,
    output logic [W-1:0] sum
);

  localparam int unsigned LEVELS = (W > 1) ? $clog2(W) : 1;

  (* keep *) logic [LEVELS:0][W-1:0] generate_bits;
  logic [LEVELS-1:0][W-1:0] propagate_bits;
  logic [W-1:0] half_sum;

  assign half_sum = a ^ b;

  // The carries are written as a Kogge-Stone tree whose nets are kept. Left to itself, synthesis
  // reshapes any adder down to what its own layout estimate needs, and inside the whole block such
  // adders missed the clock in the bare netlist.
  assign generate_bits[0] = {(a[W-1:1] & b[W-1:1]), (a[0] & b[0]) | (half_sum[0] & carry_in)};
  assign propagate_bits[0] = half_sum;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar i = 0; i < W; i++) begin : g_bit
      if (i >= (1 << level)) begin : g_combine
        assign generate_bits[level+1][i] = generate_bits[level][i]
            | (propagate_bits[level][i] & generate_bits[level][i-(1<<level)]);
        if (level + 1 < LEVELS) begin : g_next
          assign propagate_bits[level+1][i] = propagate_bits[level][i]
              & propagate_bits[level][i-(1<<level)];
        end
      end else begin : g_pass
        assign generate_bits[level+1][i] = generate_bits[level][i];
        if (level + 1 < LEVELS) begin : g_next
          assign propagate_bits[level+1][i] = propagate_bits[level][i];
        end
      end
    end
  end

  assign sum = half_sum ^ {generate_bits[LEVELS][W-2:0], carry_in};

endmodule
