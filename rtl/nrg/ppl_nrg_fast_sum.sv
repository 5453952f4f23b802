module ppl_nrg_fast_sum #(
    parameter int unsigned W = 8,
    parameter int unsigned N = 3
) (
    input logic [N-1:0][W-1:0] term,
    output logic [W-1:0] sum
);

  // rows left after one layer of three-to-two adders
  function automatic int unsigned rows_after(int unsigned rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int unsigned layers_for(int unsigned rows);
    int unsigned layers;
    layers = 0;
    while (rows > 2) begin
      rows = rows_after(rows);
      layers++;
    end
    return layers;
  endfunction

  localparam int unsigned ROWS = (N < 2) ? 2 : N;
  localparam int unsigned LAYERS = layers_for(ROWS);

  // layers of three-to-two adders take the terms to two words for one carry tree
  logic [LAYERS:0][ROWS-1:0][W-1:0] row;

  always_comb begin
    int unsigned count;
    int unsigned next;
    row = '0;
    for (int i = 0; i < N; i++) begin
      row[0][i] = term[i];
    end
    count = ROWS;
    for (int layer = 0; layer < LAYERS; layer++) begin
      next = 0;
      for (int group = 0; group < ROWS / 3; group++) begin
        if (group < count / 3) begin
          row[layer+1][next] = row[layer][3*group] ^ row[layer][3*group+1] ^ row[layer][3*group+2];
          row[layer+1][next+1] = ((row[layer][3*group] & row[layer][3*group+1])
              | (row[layer][3*group] & row[layer][3*group+2])
              | (row[layer][3*group+1] & row[layer][3*group+2])) << 1;
          next = next + 2;
        end
      end
      for (int left = 0; left < 2; left++) begin
        if (left < count % 3) begin
          row[layer+1][next] = row[layer][3*(count/3)+left];
          next = next + 1;
        end
      end
      count = rows_after(count);
    end
  end

  ppl_nrg_fast_add #(
      .W(W)
  ) u_add (
      .a(row[LAYERS][0]),
      .b(row[LAYERS][1]),
      .carry_in(1'b0),
      .sum(sum)
  );

endmodule
