module tb_prim_axi_arb;

  import ppl_pkg::*;

  localparam int unsigned N = 4;
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WATCHDOG = CYCLES + 5000;
  localparam int unsigned MAX_OUTSTANDING = 6;
  localparam int unsigned MAX_LEN = 7;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  axi_req_t client_req[N];
  axi_rsp_t client_rsp[N];
  axi_req_t dram_req;
  axi_rsp_t dram_rsp;

  always #1 clk = ~clk;

  ppl_axi_arb #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .client_req(client_req),
      .client_rsp(client_rsp),
      .dram_req(dram_req),
      .dram_rsp(dram_rsp)
  );

  // traffic controls
  int unsigned issue_percent = 30;
  int unsigned ready_percent = 70;
  logic draining = 1'b0;

  // scoreboards shared by the clients and the dram model, per client in order
  burst_t aw_issued[N][$];
  burst_t ar_issued[N][$];
  axi_w_t w_expected[N][$];
  logic [1:0] b_expected[N][$];
  axi_r_t r_expected[N][$];
  int unsigned errors = 0;
  int unsigned writes_done[N];
  int unsigned reads_done[N];

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("FAIL tb_prim_axi_arb: %s at %0t", message, $time);
    end
  endtask

  function automatic logic [AXI_DATA_W-1:0] random_data();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic clear_scoreboards();
    for (int c = 0; c < N; c++) begin
      aw_issued[c].delete();
      ar_issued[c].delete();
      w_expected[c].delete();
      b_expected[c].delete();
      r_expected[c].delete();
    end
  endtask

  initial begin
    for (int c = 0; c < N; c++) begin
      writes_done[c] = 0;
      reads_done[c]  = 0;
    end
  end

  // clients
  for (genvar g = 0; g < N; g++) begin : g_client
    axi_req_t req = '0;
    axi_w_t w_todo[$];
    int unsigned writes_open = 0;
    int unsigned reads_open = 0;

    assign client_req[g] = req;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req <= '0;
        w_todo.delete();
        writes_open = 0;
        reads_open  = 0;
      end else begin
        axi_req_t next;
        axi_rsp_t rsp;
        next = req;
        rsp  = client_rsp[g];

        // write address, with its data queued at once
        if (req.aw_valid && rsp.aw_ready) begin
          aw_issued[g].push_back('{addr: req.aw.addr, len: req.aw.len});
          next.aw_valid = 1'b0;
        end
        if (!next.aw_valid && !draining && writes_open < MAX_OUTSTANDING && $urandom_range(
                99
            ) < issue_percent) begin
          next.aw_valid = 1'b1;
          next.aw.id = '0;
          next.aw.addr = {AXI_ADDR_W'($urandom_range(1023)), 5'b00000};
          next.aw.len = 8'($urandom_range(MAX_LEN));
          next.aw.size = AXI_SIZE_32B;
          next.aw.burst = AXI_BURST_INCR;
          for (int beat = 0; beat <= int'(next.aw.len); beat++) begin
            axi_w_t w;
            w.data = random_data();
            w.strb = {$urandom};
            w.last = (beat == int'(next.aw.len));
            w_todo.push_back(w);
            w_expected[g].push_back(w);
          end
          writes_open++;
        end

        // write data may run ahead of its address
        if (req.w_valid && rsp.w_ready) begin
          void'(w_todo.pop_front());
          next.w_valid = 1'b0;
        end
        if (!next.w_valid && w_todo.size() != 0 && $urandom_range(99) < 80) begin
          next.w_valid = 1'b1;
          next.w = w_todo[0];
        end

        // read address
        if (req.ar_valid && rsp.ar_ready) begin
          ar_issued[g].push_back('{addr: req.ar.addr, len: req.ar.len});
          next.ar_valid = 1'b0;
        end
        if (!next.ar_valid && !draining && reads_open < MAX_OUTSTANDING && $urandom_range(
                99
            ) < issue_percent) begin
          next.ar_valid = 1'b1;
          next.ar.id = '0;
          next.ar.addr = {AXI_ADDR_W'($urandom_range(1023)), 5'b00000};
          next.ar.len = 8'($urandom_range(MAX_LEN));
          next.ar.size = AXI_SIZE_32B;
          next.ar.burst = AXI_BURST_INCR;
          reads_open++;
        end

        // responses, in order per client, with the id given back as issued
        if (rsp.b_valid && req.b_ready) begin
          if (b_expected[g].size() == 0) begin
            fail($sformatf("client %0d: write response with none expected", g));
          end else begin
            if (rsp.b.resp != b_expected[g][0] || rsp.b.id != '0) begin
              fail($sformatf(
                   "client %0d: write response id %0d resp %0d, expected id 0 resp %0d",
                   g,
                   rsp.b.id,
                   rsp.b.resp,
                   b_expected[g][0]
                   ));
            end
            void'(b_expected[g].pop_front());
          end
          writes_open--;
          writes_done[g]++;
        end
        if (rsp.r_valid && req.r_ready) begin
          if (r_expected[g].size() == 0) begin
            fail($sformatf("client %0d: read data with none expected", g));
          end else begin
            if (rsp.r != r_expected[g][0]) begin
              fail($sformatf(
                   "client %0d: read beat id %0d resp %0d last %0b data %h, expected last %0b data %h",
                   g,
                   rsp.r.id,
                   rsp.r.resp,
                   rsp.r.last,
                   rsp.r.data[31:0],
                   r_expected[g][0].last,
                   r_expected[g][0].data[31:0]
                   ));
            end
            if (rsp.r.last) begin
              reads_open--;
              reads_done[g]++;
            end
            void'(r_expected[g].pop_front());
          end
        end
        next.b_ready = $urandom_range(99) < ready_percent;
        next.r_ready = $urandom_range(99) < ready_percent;

        req <= next;
      end
    end
  end

  // dram model: responses on one id stay in order, different ids interleave freely
  axi_ax_t aw_arrived[$];
  axi_w_t w_arrived[$];
  logic [1:0] b_pending[N][$];
  axi_r_t r_pending[N][$];
  axi_rsp_t dram_out = '0;

  assign dram_rsp = dram_out;

  function automatic int unsigned client_of(logic [AXI_ID_W-1:0] id);
    return int'(id[AXI_CLIENT_ID_W-1:0]);
  endfunction

  function automatic int pick_client(bit use_reads);
    int start;
    start = $urandom_range(N - 1);
    for (int k = 0; k < N; k++) begin
      int c;
      c = (start + k) % N;
      if (use_reads ? (r_pending[c].size() != 0) : (b_pending[c].size() != 0)) begin
        return c;
      end
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_out <= '0;
      aw_arrived.delete();
      w_arrived.delete();
      for (int c = 0; c < N; c++) begin
        b_pending[c].delete();
        r_pending[c].delete();
      end
    end else begin
      axi_rsp_t next;
      next = dram_out;

      // addresses arrive in each client's issue order, with the client in the low id bits
      if (dram_req.aw_valid && dram_out.aw_ready) begin
        int unsigned c;
        c = client_of(dram_req.aw.id);
        if (c >= N || dram_req.aw.id[AXI_ID_W-1:AXI_CLIENT_ID_W] != '0) begin
          fail($sformatf("write address id %0d", dram_req.aw.id));
        end else if (aw_issued[c].size() == 0) begin
          fail($sformatf("write address for client %0d that it did not issue", c));
        end else begin
          if (aw_issued[c][0].addr != dram_req.aw.addr || aw_issued[c][0].len != dram_req.aw.len) begin
            fail($sformatf(
                 "client %0d write address %h len %0d, expected %h len %0d",
                 c,
                 dram_req.aw.addr,
                 dram_req.aw.len,
                 aw_issued[c][0].addr,
                 aw_issued[c][0].len
                 ));
          end
          void'(aw_issued[c].pop_front());
          aw_arrived.push_back(dram_req.aw);
        end
      end
      if (dram_req.ar_valid && dram_out.ar_ready) begin
        int unsigned c;
        c = client_of(dram_req.ar.id);
        if (c >= N || dram_req.ar.id[AXI_ID_W-1:AXI_CLIENT_ID_W] != '0) begin
          fail($sformatf("read address id %0d", dram_req.ar.id));
        end else if (ar_issued[c].size() == 0) begin
          fail($sformatf("read address for client %0d that it did not issue", c));
        end else begin
          if (ar_issued[c][0].addr != dram_req.ar.addr || ar_issued[c][0].len != dram_req.ar.len) begin
            fail($sformatf(
                 "client %0d read address %h len %0d, expected %h len %0d",
                 c,
                 dram_req.ar.addr,
                 dram_req.ar.len,
                 ar_issued[c][0].addr,
                 ar_issued[c][0].len
                 ));
          end
          void'(ar_issued[c].pop_front());
          for (int beat = 0; beat <= int'(dram_req.ar.len); beat++) begin
            axi_r_t r;
            r.id   = dram_req.ar.id;
            r.data = random_data();
            r.resp = ($urandom_range(15) == 0) ? 2'b10 : AXI_RESP_OKAY;
            r.last = (beat == int'(dram_req.ar.len));
            r_pending[c].push_back(r);
            r.id = '0;
            r_expected[c].push_back(r);
          end
        end
      end

      // write data belongs to the oldest address without all its data, as the dram sees the addresses
      if (dram_req.w_valid && dram_out.w_ready) begin
        w_arrived.push_back(dram_req.w);
      end
      while (aw_arrived.size() != 0 && w_arrived.size() != 0) begin
        int unsigned c;
        c = client_of(aw_arrived[0].id);
        if (w_expected[c].size() == 0) begin
          fail($sformatf("write data for client %0d that it did not send", c));
        end else if (w_arrived[0] != w_expected[c][0]) begin
          fail($sformatf(
               "write beat for client %0d: data %h last %0b, expected data %h last %0b",
               c,
               w_arrived[0].data[31:0],
               w_arrived[0].last,
               w_expected[c][0].data[31:0],
               w_expected[c][0].last
               ));
        end
        if (w_expected[c].size() != 0) begin
          void'(w_expected[c].pop_front());
        end
        if (w_arrived[0].last) begin
          logic [1:0] resp;
          resp = ($urandom_range(15) == 0) ? 2'b10 : AXI_RESP_OKAY;
          b_pending[c].push_back(resp);
          b_expected[c].push_back(resp);
          void'(aw_arrived.pop_front());
        end
        void'(w_arrived.pop_front());
      end

      // one response beat at a time on each channel, held until taken
      if (dram_out.b_valid && dram_req.b_ready) begin
        next.b_valid = 1'b0;
      end
      if (!next.b_valid && $urandom_range(99) < ready_percent) begin
        int c;
        c = pick_client(1'b0);
        if (c >= 0) begin
          next.b_valid = 1'b1;
          next.b.id = AXI_ID_W'(c);
          next.b.resp = b_pending[c].pop_front();
        end
      end
      if (dram_out.r_valid && dram_req.r_ready) begin
        next.r_valid = 1'b0;
      end
      if (!next.r_valid && $urandom_range(99) < ready_percent) begin
        int c;
        c = pick_client(1'b1);
        if (c >= 0) begin
          next.r_valid = 1'b1;
          next.r = r_pending[c].pop_front();
        end
      end

      next.aw_ready = $urandom_range(99) < ready_percent;
      next.w_ready  = $urandom_range(99) < ready_percent;
      next.ar_ready = $urandom_range(99) < ready_percent;
      dram_out <= next;
    end
  end

  // nothing is accepted or offered while the arbiter is in reset
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < N; c++) begin
        if (client_rsp[c].aw_ready || client_rsp[c].w_ready || client_rsp[c].ar_ready || client_rsp[c].b_valid ||
            client_rsp[c].r_valid) begin
          fail($sformatf("client %0d port active during reset", c));
        end
      end
      if (dram_req.aw_valid || dram_req.w_valid || dram_req.ar_valid || dram_req.b_ready || dram_req.r_ready) begin
        fail("dram port active during reset");
      end
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_prim_axi_arb: watchdog after %0d cycles", WATCHDOG);
    $fatal(1, "watchdog");
  end

  initial begin
    int unsigned total_writes;
    int unsigned total_reads;
    int unsigned left;

    clear_scoreboards();
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;

    for (int phase = 0; phase < 6; phase++) begin
      case (phase)
        0: begin
          issue_percent = 30;
          ready_percent = 70;
        end
        1: begin
          issue_percent = 90;
          ready_percent = 100;
        end
        2: begin
          issue_percent = 90;
          ready_percent = 20;
        end
        3: begin
          issue_percent = 10;
          ready_percent = 90;
        end
        default: begin
          issue_percent = $urandom_range(100);
          ready_percent = $urandom_range(10, 100);
        end
      endcase
      repeat (CYCLES / 8) @(posedge clk);

      // the whole bench resets together in mid-traffic, as the block does
      if (phase == 3) begin
        #0.4 rst_n = 1'b0;
        clear_scoreboards();
        repeat (2) @(posedge clk);
        #0.4 rst_n = 1'b1;
      end
    end

    draining = 1'b1;
    ready_percent = 80;
    repeat (CYCLES / 8) @(posedge clk);

    total_writes = 0;
    total_reads  = 0;
    for (int c = 0; c < N; c++) begin
      total_writes += writes_done[c];
      total_reads += reads_done[c];
      left = aw_issued[c].size() + ar_issued[c].size() + w_expected[c].size() + b_expected[c].size() +
          r_expected[c].size();
      if (left != 0) begin
        fail($sformatf("client %0d: %0d transfers never completed", c, left));
      end
      if (writes_done[c] < CYCLES / 100 || reads_done[c] < CYCLES / 100) begin
        fail($sformatf(
             "client %0d completed only %0d writes and %0d reads", c, writes_done[c], reads_done[c]
             ));
      end
    end
    if (errors == 0) begin
      $display("PASS tb_prim_axi_arb: %0d writes and %0d reads over %0d clients", total_writes,
               total_reads, N);
      $finish;
    end else begin
      $display("FAIL tb_prim_axi_arb: %0d errors", errors);
      $fatal(1, "tb_prim_axi_arb failed");
    end
  end

endmodule
