module tb_prim_crc32c;

  import "DPI-C" function int unsigned crc32c_ref_byte(
    input int unsigned  crc,
    input byte unsigned data
  );

  localparam int unsigned DATA_W = 256;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BYTES_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned MESSAGES = 3000;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned MAX_LATENCY = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic in_valid = 1'b0;
  logic [DATA_W-1:0] in_data = '0;
  logic [BYTES_W-1:0] in_bytes = '0;
  logic in_last = 1'b0;
  logic out_valid;
  logic [31:0] out_crc;

  always #1 clk = ~clk;

  ppl_crc32c #(
      .DATA_W(DATA_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(in_valid),
      .in_data(in_data),
      .in_bytes(in_bytes),
      .in_last(in_last),
      .out_valid(out_valid),
      .out_crc(out_crc)
  );

  // expected results in order, with the cycle of the last beat
  logic [31:0] expected[$];
  int unsigned sent_cycle[$];
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned results = 0;
  int unsigned worst_latency = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        errors++;
        $display("FAIL tb_prim_crc32c: result %h with none expected at %0t", out_crc, $time);
      end else begin
        int unsigned latency;
        latency = cycle - sent_cycle.pop_front();
        if (latency > worst_latency) worst_latency = latency;
        if (out_crc != expected[0]) begin
          errors++;
          if (errors <= 10) begin
            $display("FAIL tb_prim_crc32c: crc %h, expected %h at %0t", out_crc, expected[0],
                     $time);
          end
        end
        void'(expected.pop_front());
        results++;
      end
    end
  end

  function automatic logic [31:0] reference(byte unsigned message[$]);
    int unsigned crc;
    crc = 32'hFFFF_FFFF;
    foreach (message[i]) crc = crc32c_ref_byte(crc, message[i]);
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // beats of a message, with idle cycles between them when gaps are on; valid stays up after the
  // last beat, because a second nonblocking write of it in the same step is not ordered in every simulator
  task automatic send(byte unsigned message[$], int unsigned gap_percent);
    int unsigned offset;
    logic [DATA_W-1:0] beat;
    offset = 0;
    do begin
      int unsigned take;
      take = message.size() - offset;
      if (take > BEAT_BYTES) take = BEAT_BYTES;
      while ($urandom_range(
          99
      ) < gap_percent) begin
        in_valid <= 1'b0;
        in_data <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        @(posedge clk);
      end
      in_valid <= 1'b1;
      in_last  <= (offset + take == message.size());
      in_bytes <= BYTES_W'(take);
      // bytes past the count carry noise, which must be ignored
      beat = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      for (int b = 0; b < take; b++) begin
        beat[8*b+:8] = message[offset+b];
      end
      in_data <= beat;
      offset += take;
      @(posedge clk);
      if (offset == message.size()) begin
        expected.push_back(reference(message));
        sent_cycle.push_back(cycle);
      end
    end while (offset < message.size());
  endtask

  task automatic check_known(string label, byte unsigned message[$], logic [31:0] value);
    if (reference(message) != value) begin
      errors++;
      $display("FAIL tb_prim_crc32c: the reference gives %h for %s, the published value is %h",
               reference(message), label, value);
    end
    send(message, 0);
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_prim_crc32c: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  initial begin
    byte unsigned message[$];

    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    @(posedge clk);

    // published check values: the common check string and the iSCSI vectors of RFC 3720
    message = {"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    check_known("123456789", message, 32'hE306_9283);
    message.delete();
    repeat (32) message.push_back(8'h00);
    check_known("32 zero bytes", message, 32'h8A91_36AA);
    message.delete();
    repeat (32) message.push_back(8'hFF);
    check_known("32 bytes of ones", message, 32'h62A8_AB43);
    message.delete();
    for (int i = 0; i < 32; i++) message.push_back(byte'(i));
    check_known("ascending bytes", message, 32'h46DD_794E);
    message.delete();
    for (int i = 31; i >= 0; i--) message.push_back(byte'(i));
    check_known("descending bytes", message, 32'h113F_DB5C);

    // random messages, back to back or with gaps, of every length class
    for (int m = 0; m < MESSAGES; m++) begin
      int unsigned length;
      case ($urandom_range(
          4
      ))
        0: length = $urandom_range(BEAT_BYTES);
        1: length = BEAT_BYTES * $urandom_range(1, 4);
        2: length = $urandom_range(1, 200);
        3: length = $urandom_range(1, 2000);
        default: length = $urandom_range(1, 64);
      endcase
      message.delete();
      for (int i = 0; i < length; i++) message.push_back(byte'($urandom));
      if (m % 7 == 3) begin
        in_valid <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
      if (length == 0) begin
        // an empty message is one last beat with no bytes
        in_valid <= 1'b1;
        in_last <= 1'b1;
        in_bytes <= '0;
        in_data <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        @(posedge clk);
        expected.push_back(32'h0);
        sent_cycle.push_back(cycle);
      end else begin
        send(message, (m % 3 == 0) ? 30 : 0);
      end

      // a clear in mid-message throws it away
      if (m % 97 == 50) begin
        message.delete();
        for (int i = 0; i < 100; i++) message.push_back(byte'($urandom));
        in_valid <= 1'b1;
        in_last  <= 1'b0;
        in_bytes <= BYTES_W'(BEAT_BYTES);
        @(posedge clk);
        @(posedge clk);
        in_valid <= 1'b0;
        repeat (MAX_LATENCY + 2) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
      end

      // a reset in mid-message throws it away too, and the next message starts in the first cycle after it
      if (m % 501 == 250) begin
        in_valid <= 1'b1;
        in_last  <= 1'b0;
        in_bytes <= BYTES_W'(BEAT_BYTES);
        repeat (MAX_LATENCY + 2) @(posedge clk);
        in_valid <= 1'b0;
        #0.5 rst_n = 1'b0;
        expected.delete();
        sent_cycle.delete();
        @(posedge clk);
        #0.5 rst_n = 1'b1;
      end
    end

    in_valid <= 1'b0;
    repeat (MAX_LATENCY + 2) @(posedge clk);
    if (expected.size() != 0) begin
      errors++;
      $display("FAIL tb_prim_crc32c: %0d results missing", expected.size());
    end
    if (worst_latency > MAX_LATENCY) begin
      errors++;
      $display("FAIL tb_prim_crc32c: latency %0d cycles, above %0d", worst_latency, MAX_LATENCY);
    end
    if (results != MESSAGES + 5) begin
      errors++;
      $display("FAIL tb_prim_crc32c: only %0d results", results);
    end
    if (errors == 0) begin
      $display("PASS tb_prim_crc32c: %0d results checked, latency %0d cycles", results,
               worst_latency);
      $finish;
    end else begin
      $display("FAIL tb_prim_crc32c: %0d errors", errors);
      $fatal(1, "tb_prim_crc32c failed");
    end
  end

endmodule
