module sync_bench #(
    parameter int unsigned STAGES = 2,
    parameter bit RESET_VALUE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic sync_in,
    output int unsigned errors,
    output int unsigned changes
);

  logic sync_out;

  ppl_sync #(
      .STAGES(STAGES),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(sync_in),
      .sync_out(sync_out)
  );

  // the input as sampled at each edge since reset, oldest first
  logic history[$];
  logic last_out = RESET_VALUE;
  int unsigned errors_q = 0;
  int unsigned changes_q = 0;

  assign errors  = errors_q;
  assign changes = changes_q;

  always @(negedge clk) begin
    if (!rst_n && sync_out !== RESET_VALUE) begin
      errors_q++;
      $display("FAIL %m: output %b during reset at %0t", sync_out, $time);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history.delete();
    end else begin
      logic expected;
      expected = (history.size() >= STAGES) ? history[history.size()-STAGES] : RESET_VALUE;
      if (sync_out !== expected) begin
        errors_q++;
        if (errors_q <= 10) begin
          $display("FAIL %m: output %b, expected %b, %0d edges after reset at %0t", sync_out,
                   expected, history.size(), $time);
        end
      end
      if (sync_out != last_out) begin
        changes_q++;
      end
      last_out = sync_out;
      history.push_back(sync_in);
      if (history.size() > 16) begin
        void'(history.pop_front());
      end
    end
  end

endmodule

module tb_prim_sync;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = CYCLES + 1000;
  localparam real PERIOD = 2.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sync_in = 1'b0;
  int unsigned errors[4];
  int unsigned changes[4];

  always #(PERIOD / 2) clk = ~clk;

  sync_bench #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) s2_r0 (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(sync_in),
      .errors(errors[0]),
      .changes(changes[0])
  );
  sync_bench #(
      .STAGES(2),
      .RESET_VALUE(1'b1)
  ) s2_r1 (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(sync_in),
      .errors(errors[1]),
      .changes(changes[1])
  );
  sync_bench #(
      .STAGES(3),
      .RESET_VALUE(1'b0)
  ) s3_r0 (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(sync_in),
      .errors(errors[2]),
      .changes(changes[2])
  );
  sync_bench #(
      .STAGES(4),
      .RESET_VALUE(1'b1)
  ) s4_r1 (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(sync_in),
      .errors(errors[3]),
      .changes(changes[3])
  );

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_prim_sync: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  // the input moves between the clock edges, at random rates
  initial begin
    forever begin
      repeat ($urandom_range(4) + 1) @(negedge clk);
      #(0.1 * $urandom_range(8));
      if ($urandom_range(99) < 50) begin
        sync_in = ~sync_in;
      end
    end
  end

  initial begin
    int unsigned total_errors;

    repeat (3) @(posedge clk);
    #0.4 rst_n = 1'b1;
    for (int i = 0; i < 8; i++) begin
      repeat (CYCLES / 10) @(posedge clk);
      #(0.1 + 0.1 * $urandom_range(8)) rst_n = 1'b0;
      repeat ($urandom_range(2)) @(posedge clk);
      #(0.1 + 0.1 * $urandom_range(8)) rst_n = 1'b1;
    end
    repeat (CYCLES / 10) @(posedge clk);

    total_errors = 0;
    foreach (errors[i]) begin
      total_errors += errors[i];
      if (changes[i] < CYCLES / 20) begin
        $display("FAIL tb_prim_sync: bench %0d output changed only %0d times", i, changes[i]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("PASS tb_prim_sync: output changes %0d %0d %0d %0d", changes[0], changes[1],
               changes[2], changes[3]);
      $finish;
    end else begin
      $display("FAIL tb_prim_sync: %0d errors", total_errors);
      $fatal(1, "tb_prim_sync failed");
    end
  end

endmodule
