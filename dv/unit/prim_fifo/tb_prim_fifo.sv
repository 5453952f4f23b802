module fifo_bench #(
    parameter int unsigned DEPTH = 4,
    parameter bit USE_RAM = 1'b0,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned LATENCY = 1
) (
    input logic clk,
    input logic rst_n,
    input int unsigned push_percent,
    input int unsigned pop_percent,
    output int unsigned errors,
    output int unsigned pops
);

  typedef logic [WIDTH-1:0] word_t;

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic in_valid = 1'b0;
  logic in_ready;
  word_t in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  word_t out_data;
  logic [COUNT_W-1:0] count;

  ppl_fifo #(
      .DEPTH  (DEPTH),
      .data_t (word_t),
      .USE_RAM(USE_RAM)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count)
  );

  word_t model[$];
  int unsigned cycles_since_reset = 0;
  int unsigned age[$];
  int unsigned errors_q = 0;
  int unsigned pops_q = 0;

  assign errors = errors_q;
  assign pops   = pops_q;

  task automatic fail(string message);
    errors_q++;
    if (errors_q <= 10) begin
      $display("FAIL %m: %s at %0t", message, $time);
    end
  endtask

  // no transfer while in reset
  always @(negedge clk) begin
    if (!rst_n && (in_ready || out_valid || count != '0)) begin
      fail("port active during reset");
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
      age.delete();
      cycles_since_reset <= 0;
      in_valid <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      cycles_since_reset <= cycles_since_reset + 1;

      // sampled state checks
      if (count != COUNT_W'(model.size())) begin
        fail($sformatf("count %0d, model %0d", count, model.size()));
      end
      if (cycles_since_reset == 0 && in_ready) begin
        fail("ready in the first cycle after reset");
      end
      if (cycles_since_reset > 0 && in_ready != (model.size() < DEPTH)) begin
        fail($sformatf("ready %0b with %0d entries", in_ready, model.size()));
      end
      if (out_valid && model.size() == 0) begin
        fail("valid while empty");
      end
      if (model.size() != 0 && age[0] + 1 >= LATENCY && !out_valid) begin
        fail($sformatf("entry not shown after %0d cycles", age[0]));
      end

      // transfers
      if (out_valid && out_ready) begin
        if (model.size() != 0) begin
          if (out_data != model[0]) begin
            fail($sformatf("data %h, expected %h", out_data, model[0]));
          end
          void'(model.pop_front());
          void'(age.pop_front());
        end
        pops_q++;
      end
      foreach (age[i]) age[i]++;
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        age.push_back(0);
      end

      // next stimulus, held until taken
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99) < push_percent);
        in_data  <= word_t'({$urandom, $urandom});
      end
      out_ready <= ($urandom_range(99) < pop_percent);
    end
  end

endmodule

module tb_prim_fifo;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG = CYCLES + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned push_percent = 50;
  int unsigned pop_percent = 50;
  int unsigned errors[5];
  int unsigned pops[5];
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  fifo_bench #(
      .DEPTH  (2),
      .USE_RAM(1'b0),
      .WIDTH  (8),
      .LATENCY(1)
  ) flop_2 (
      .clk(clk),
      .rst_n(rst_n),
      .push_percent(push_percent),
      .pop_percent(pop_percent),
      .errors(errors[0]),
      .pops(pops[0])
  );

  fifo_bench #(
      .DEPTH  (5),
      .USE_RAM(1'b0),
      .WIDTH  (13),
      .LATENCY(1)
  ) flop_5 (
      .clk(clk),
      .rst_n(rst_n),
      .push_percent(push_percent),
      .pop_percent(pop_percent),
      .errors(errors[1]),
      .pops(pops[1])
  );

  fifo_bench #(
      .DEPTH  (2),
      .USE_RAM(1'b1),
      .WIDTH  (8),
      .LATENCY(3)
  ) ram_2 (
      .clk(clk),
      .rst_n(rst_n),
      .push_percent(push_percent),
      .pop_percent(pop_percent),
      .errors(errors[2]),
      .pops(pops[2])
  );

  fifo_bench #(
      .DEPTH  (7),
      .USE_RAM(1'b1),
      .WIDTH  (16),
      .LATENCY(3)
  ) ram_7 (
      .clk(clk),
      .rst_n(rst_n),
      .push_percent(push_percent),
      .pop_percent(pop_percent),
      .errors(errors[3]),
      .pops(pops[3])
  );

  fifo_bench #(
      .DEPTH  (32),
      .USE_RAM(1'b1),
      .WIDTH  (40),
      .LATENCY(3)
  ) ram_32 (
      .clk(clk),
      .rst_n(rst_n),
      .push_percent(push_percent),
      .pop_percent(pop_percent),
      .errors(errors[4]),
      .pops(pops[4])
  );

  // full-rate throughput of the ram variant
  int unsigned streak = 0;
  int unsigned best_streak = 0;

  always @(posedge clk) begin
    if (rst_n && ram_32.out_valid && ram_32.out_ready) begin
      streak <= streak + 1;
      if (streak + 1 > best_streak) best_streak <= streak + 1;
    end else begin
      streak <= 0;
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_prim_fifo: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  initial begin
    int unsigned total_errors;
    int unsigned phase_cycles;

    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;

    // phases of push and pop pressure, with resets in mid-traffic
    phase_cycles = CYCLES / 10;
    for (int phase = 0; phase < 10; phase++) begin
      case (phase % 5)
        0: begin
          push_percent = 50;
          pop_percent  = 50;
        end
        1: begin
          push_percent = 95;
          pop_percent  = 20;
        end
        2: begin
          push_percent = 20;
          pop_percent  = 95;
        end
        3: begin
          push_percent = 100;
          pop_percent  = 100;
        end
        default: begin
          push_percent = $urandom_range(100);
          pop_percent  = $urandom_range(100);
        end
      endcase
      repeat (phase_cycles / 2 + $urandom_range(phase_cycles / 4)) @(posedge clk);
      if (phase == 4 || phase == 7) begin
        // between a rising and a falling edge, so the reset check never races it
        #(0.1 + 0.1 * $urandom_range(7)) rst_n = 1'b0;
        repeat ($urandom_range(3) + 1) @(posedge clk);
        #0.5 rst_n = 1'b1;
      end
      repeat (phase_cycles / 4) @(posedge clk);
    end

    // drain
    push_percent = 0;
    pop_percent  = 100;
    repeat (100) @(posedge clk);

    total_errors = 0;
    foreach (errors[i]) total_errors += errors[i];
    foreach (pops[i]) begin
      if (pops[i] < CYCLES / 10) begin
        $display("FAIL tb_prim_fifo: bench %0d popped only %0d entries", i, pops[i]);
        total_errors++;
      end
    end
    if (best_streak < 100) begin
      $display("FAIL tb_prim_fifo: ram fifo never sustained one entry per cycle (best run %0d)",
               best_streak);
      total_errors++;
    end
    if (total_errors == 0) begin
      $display("PASS tb_prim_fifo: %0d cycles, pops %0d %0d %0d %0d %0d, longest full-rate run %0d",
               cycle, pops[0], pops[1], pops[2], pops[3], pops[4], best_streak);
      $finish;
    end else begin
      $display("FAIL tb_prim_fifo: %0d errors", total_errors);
      $fatal(1, "tb_prim_fifo failed");
    end
  end

endmodule
