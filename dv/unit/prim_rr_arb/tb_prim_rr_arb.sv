module rr_arb_bench #(
    parameter int unsigned N = 4
) (
    input logic clk,
    input logic rst_n,
    input int unsigned mode,
    output int unsigned errors,
    output int unsigned accepts
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] request = '0;
  logic accept;
  logic [N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic accept_roll = 1'b0;

  ppl_rr_arb #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .accept(accept),
      .grant(grant),
      .grant_index(grant_index)
  );

  assign accept = accept_roll && (grant != '0);

  // reference: scan from the pointer, which moves past each accepted winner
  int unsigned pointer = 0;
  int unsigned waited[N];
  int unsigned worst_wait = 0;
  int unsigned errors_q = 0;
  int unsigned accepts_q = 0;

  assign errors  = errors_q;
  assign accepts = accepts_q;

  initial begin
    foreach (waited[i]) waited[i] = 0;
  end

  function automatic int expected_winner();
    for (int k = 0; k < N; k++) begin
      if (request[(pointer+k)%N]) begin
        return (pointer + k) % N;
      end
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer = 0;
      request <= '0;
      accept_roll <= 1'b0;
      foreach (waited[i]) waited[i] = 0;
    end else begin
      int winner;
      logic [N-1:0] next_request;

      winner = expected_winner();
      if (winner < 0) begin
        if (grant != '0) begin
          errors_q++;
          $display("FAIL %m: grant %b with no request at %0t", grant, $time);
        end
      end else if (grant != (N'(1) << winner) || grant_index != INDEX_W'(winner)) begin
        errors_q++;
        if (errors_q <= 10) begin
          $display("FAIL %m: request %b pointer %0d, grant %b index %0d, expected %0d at %0t",
                   request, pointer, grant, grant_index, winner, $time);
        end
      end

      next_request = request;
      if (accept && winner >= 0) begin
        accepts_q++;
        pointer = (winner + 1) % N;
        waited[winner] = 0;
        for (int i = 0; i < N; i++) begin
          if (i != winner && request[i]) begin
            waited[i]++;
            if (waited[i] > worst_wait) worst_wait = waited[i];
          end
        end
        next_request[winner] = 1'b0;
      end

      // held requests drop only when accepted, free ones come and go
      for (int i = 0; i < N; i++) begin
        if (mode == 0) begin
          if (!next_request[i]) next_request[i] = $urandom_range(99) < 40;
        end else if (mode == 1) begin
          next_request[i] = $urandom_range(99) < 50;
        end else begin
          next_request[i] = 1'b1;
        end
        if (!next_request[i]) waited[i] = 0;
      end
      request <= next_request;
      accept_roll <= $urandom_range(99) < 70;
    end
  end

  // a held request waits for at most every other requester once
  always @(posedge clk) begin
    if (worst_wait > N - 1 && errors_q == 0) begin
      errors_q++;
      $display("FAIL %m: a held request was passed over %0d times", worst_wait);
    end
  end

endmodule

module tb_prim_rr_arb;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = CYCLES + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned mode = 0;
  int unsigned errors[5];
  int unsigned accepts[5];

  always #1 clk = ~clk;

  rr_arb_bench #(
      .N(1)
  ) n1 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .errors(errors[0]),
      .accepts(accepts[0])
  );
  rr_arb_bench #(
      .N(2)
  ) n2 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .errors(errors[1]),
      .accepts(accepts[1])
  );
  rr_arb_bench #(
      .N(3)
  ) n3 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .errors(errors[2]),
      .accepts(accepts[2])
  );
  rr_arb_bench #(
      .N(4)
  ) n4 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .errors(errors[3]),
      .accepts(accepts[3])
  );
  rr_arb_bench #(
      .N(7)
  ) n7 (
      .clk(clk),
      .rst_n(rst_n),
      .mode(mode),
      .errors(errors[4]),
      .accepts(accepts[4])
  );

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_prim_rr_arb: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  initial begin
    int unsigned total_errors;

    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      mode = phase % 3;
      repeat (CYCLES / 6) @(posedge clk);
      if (phase == 2) begin
        #0.6 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #0.3 rst_n = 1'b1;
      end
    end

    total_errors = 0;
    foreach (errors[i]) begin
      total_errors += errors[i];
      if (accepts[i] < CYCLES / 4) begin
        $display("FAIL tb_prim_rr_arb: bench %0d accepted only %0d requests", i, accepts[i]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("PASS tb_prim_rr_arb: accepts %0d %0d %0d %0d %0d, worst waits %0d %0d %0d %0d %0d",
               accepts[0], accepts[1], accepts[2], accepts[3], accepts[4], n1.worst_wait,
               n2.worst_wait, n3.worst_wait, n4.worst_wait, n7.worst_wait);
      $finish;
    end else begin
      $display("FAIL tb_prim_rr_arb: %0d errors", total_errors);
      $fatal(1, "tb_prim_rr_arb failed");
    end
  end

endmodule
