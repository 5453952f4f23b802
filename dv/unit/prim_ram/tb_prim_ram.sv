module ram_1p_bench #(
    parameter int unsigned WORDS = 16,
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    output int unsigned errors,
    output int unsigned reads
);

  typedef logic [WIDTH-1:0] word_t;

  localparam int unsigned ADDR_W = $clog2(WORDS);

  logic enable = 1'b0;
  logic write = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  word_t wr_data = '0;
  word_t rd_data;

  ppl_ram_1p #(
      .WORDS (WORDS),
      .data_t(word_t)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .write(write),
      .addr(addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

`ifdef PPL_SRAM_MACROS
  if (WORDS * WIDTH > 4096) begin : g_macro_view
    initial begin
      #1 $display("ram_1p %0dx%0d: macro view, read row %0d", WORDS, WIDTH, dut.g_macros.row_q);
    end
  end
`endif

  word_t shadow[WORDS];
  word_t known[WORDS];
  word_t expected = '0;
  word_t expected_known = '0;
  logic expect_valid = 1'b0;
  int unsigned errors_q = 0;
  int unsigned reads_q = 0;
  int unsigned hot_base = 0;

  assign errors = errors_q;
  assign reads  = reads_q;

  initial begin
    foreach (known[i]) begin
      known[i]  = '0;
      shadow[i] = '0;
    end
  end

  function automatic logic [ADDR_W-1:0] pick_addr();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(WORDS - 1));
    end
    return ADDR_W'((hot_base + $urandom_range(3)) % WORDS);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= 1'b0;
      enable <= 1'b0;
      write <= 1'b0;
    end else begin
      // the op of the previous edge, or the held value after an idle cycle
      if (expect_valid && ((rd_data ^ expected) & expected_known) != '0) begin
        errors_q++;
        if (errors_q <= 10) begin
          $display("FAIL %m: read %h, expected %h (known bits %h) at %0t", rd_data, expected,
                   expected_known, $time);
        end
      end

      // the op that the ram takes at this edge
      if (enable) begin
        expected = shadow[addr];
        expected_known = known[addr];
        expect_valid = 1'b1;
        if (write) begin
          shadow[addr] = wr_data;
          known[addr]  = '1;
        end else begin
          reads_q++;
        end
      end

      if ($urandom_range(255) == 0) begin
        hot_base = $urandom_range(WORDS - 1);
      end
      enable <= $urandom_range(99) < 70;
      write <= $urandom_range(1);
      addr <= pick_addr();
      wr_data <= word_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
    end
  end

endmodule

module ram_1r1w_bench #(
    parameter int unsigned WORDS  = 16,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned MASK_W = 1
) (
    input logic clk,
    input logic rst_n,
    output int unsigned errors,
    output int unsigned reads,
    output int unsigned collisions
);

  typedef logic [WIDTH-1:0] word_t;

  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned MASK_BITS = WIDTH / MASK_W;

  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  word_t rd_data;
  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  word_t wr_data = '0;
  logic [MASK_W-1:0] wr_mask = '0;

  ppl_ram_1r1w #(
      .WORDS (WORDS),
      .data_t(word_t),
      .MASK_W(MASK_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask)
  );

`ifdef PPL_SRAM_MACROS
  if (WORDS * WIDTH > 4096) begin : g_macro_view
    initial begin
      #1 $display("ram_1r1w %0dx%0d: macro view, read row %0d", WORDS, WIDTH,
                  dut.g_macros.rd_row_q);
    end
  end
`endif

  word_t shadow[WORDS];
  word_t known[WORDS];
  word_t expected = '0;
  word_t expected_known = '0;
  word_t bit_mask;
  logic expect_valid = 1'b0;
  int unsigned errors_q = 0;
  int unsigned reads_q = 0;
  int unsigned collisions_q = 0;
  int unsigned hot_base = 0;

  assign errors = errors_q;
  assign reads = reads_q;
  assign collisions = collisions_q;

  initial begin
    foreach (known[i]) begin
      known[i]  = '0;
      shadow[i] = '0;
    end
  end

  function automatic logic [ADDR_W-1:0] pick_addr();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(WORDS - 1));
    end
    return ADDR_W'((hot_base + $urandom_range(3)) % WORDS);
  endfunction

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      bit_mask[i] = wr_mask[i/MASK_BITS];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid <= 1'b0;
      rd_en <= 1'b0;
      wr_en <= 1'b0;
    end else begin
      if (expect_valid && ((rd_data ^ expected) & expected_known) != '0) begin
        errors_q++;
        if (errors_q <= 10) begin
          $display("FAIL %m: read %h, expected %h (known bits %h) at %0t", rd_data, expected,
                   expected_known, $time);
        end
      end

      // a read sees the word before this edge's write
      if (rd_en) begin
        expected = shadow[rd_addr];
        expected_known = known[rd_addr];
        expect_valid = 1'b1;
        reads_q++;
        if (wr_en && wr_addr == rd_addr) begin
          collisions_q++;
        end
      end
      if (wr_en) begin
        shadow[wr_addr] = (shadow[wr_addr] & ~bit_mask) | (wr_data & bit_mask);
        known[wr_addr]  = known[wr_addr] | bit_mask;
      end

      if ($urandom_range(255) == 0) begin
        hot_base = $urandom_range(WORDS - 1);
      end
      rd_en <= $urandom_range(99) < 60;
      wr_en <= $urandom_range(99) < 60;
      rd_addr <= pick_addr();
      wr_addr <= pick_addr();
      wr_data <= word_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      wr_mask <= ($urandom_range(3) == 0) ? '1 : MASK_W'({$urandom, $urandom, $urandom, $urandom});
    end
  end

endmodule

module tb_prim_ram #(
    parameter string NAME = "tb_prim_ram"
);

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WATCHDOG = CYCLES + 1000;
  localparam int unsigned BENCHES = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors[BENCHES];
  int unsigned reads[BENCHES];
  int unsigned collisions[5];

  always #1 clk = ~clk;

  ram_1p_bench #(
      .WORDS(16),
      .WIDTH(8)
  ) p_16x8 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[0]),
      .reads(reads[0])
  );
  ram_1p_bench #(
      .WORDS(256),
      .WIDTH(30)
  ) p_256x30 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[1]),
      .reads(reads[1])
  );
  ram_1p_bench #(
      .WORDS(3000),
      .WIDTH(12)
  ) p_3000x12 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[2]),
      .reads(reads[2])
  );
  ram_1p_bench #(
      .WORDS(300),
      .WIDTH(40)
  ) p_300x40 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[3]),
      .reads(reads[3])
  );
  ram_1p_bench #(
      .WORDS(64),
      .WIDTH(100)
  ) p_64x100 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[4]),
      .reads(reads[4])
  );
  ram_1p_bench #(
      .WORDS(1024),
      .WIDTH(256)
  ) p_1024x256 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[5]),
      .reads(reads[5])
  );

  ram_1r1w_bench #(
      .WORDS (16),
      .WIDTH (8),
      .MASK_W(1)
  ) d_16x8 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[6]),
      .reads(reads[6]),
      .collisions(collisions[0])
  );
  ram_1r1w_bench #(
      .WORDS (200),
      .WIDTH (32),
      .MASK_W(4)
  ) d_200x32 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[7]),
      .reads(reads[7]),
      .collisions(collisions[1])
  );
  ram_1r1w_bench #(
      .WORDS (72),
      .WIDTH (256),
      .MASK_W(32)
  ) d_72x256 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[8]),
      .reads(reads[8]),
      .collisions(collisions[2])
  );
  ram_1r1w_bench #(
      .WORDS (40),
      .WIDTH (120),
      .MASK_W(120)
  ) d_40x120 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[9]),
      .reads(reads[9]),
      .collisions(collisions[3])
  );
  ram_1r1w_bench #(
      .WORDS (100),
      .WIDTH (64),
      .MASK_W(1)
  ) d_100x64 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[10]),
      .reads(reads[10]),
      .collisions(collisions[4])
  );

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", NAME, WATCHDOG);
    $fatal(1, "watchdog");
  end

  // contents survive a reset, so the benches keep their shadows across it
  initial begin
    int unsigned total_errors;

    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    #0.7 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (CYCLES / 2) @(posedge clk);

    total_errors = 0;
    foreach (errors[i]) begin
      total_errors += errors[i];
      if (reads[i] < CYCLES / 10) begin
        $display("FAIL %s: bench %0d made only %0d reads", NAME, i, reads[i]);
        total_errors++;
      end
    end
    foreach (collisions[i]) begin
      if (collisions[i] < 50) begin
        $display("FAIL %s: 1r1w bench %0d saw only %0d read-write collisions", NAME, i,
                 collisions[i]);
        total_errors++;
      end
    end
    if (total_errors == 0) begin
      $display("PASS %s: %0d benches, collisions %0d %0d %0d %0d %0d", NAME, BENCHES,
               collisions[0], collisions[1], collisions[2], collisions[3], collisions[4]);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", NAME, total_errors);
      $fatal(1, "%s failed", NAME);
    end
  end

endmodule
