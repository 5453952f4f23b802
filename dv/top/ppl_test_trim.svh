// trims that meet slots queued, striped, in flight and committed
class ppl_test_trim_buffered extends ppl_test;
  localparam int ROUNDS = 28;
  int delays[7] = '{0, 10, 100, 400, 1500, 3000, 6000};

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    cfg.idle_timeout = 3000;
    env.bring_up();
    for (int round = 0; round < ROUNDS; round++) begin
      int base = 5000 + 32 * round;
      int count = ppl_tb_random::range(1, 20);
      int first = ppl_tb_random::range(0, count - 1);
      int last = ppl_tb_random::range(first, count - 1);
      for (int k = 0; k < count; k++) begin
        write(base + k, round % 4);
      end
      env.cycles(delays[round%7]);
      host.trim(base + first, last - first + 1);
      for (int k = 0; k < count; k++) begin
        host.read(base + k);
      end
      write(base + first, (round + 1) % 4);
      host.trim(base + count, 1);
    end
    env.drain();
    env.read_back(5000, 32 * ROUNDS);
    env.scan_map();
  endtask
endclass

// a trim larger than one chunk, with commands inside and outside its range
class ppl_test_trim_long extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int chunks[3] = '{4092, 1000, 257};
    int lpas = int'(cfg.geometry.lpas);
    int first = 1000;
    int trim_id;
    int second_id;
    int outside[$];
    int ahead = 0;

    cfg.trim_chunk = chunks[ppl_tb_random::below(3)];
    env.bring_up();
    host.keep_status = 1;
    for (int lpa = 0; lpa < lpas; lpa += 7) begin
      write(lpa, lpa % 4);
    end
    env.drain(2_000_000);

    host.trim(first, lpas - first);
    trim_id = host.last_id;
    for (int k = 0; k < 20; k++) begin
      if (k % 2 == 0) begin
        host.read(ppl_tb_random::range(0, first - 1));
      end else begin
        write(ppl_tb_random::range(0, first - 1), k % 4);
      end
      outside.push_back(host.last_id);
    end
    host.trim(0, 10);
    second_id = host.last_id;
    write(lpas - 5, 1);
    host.read(1500);
    host.read(lpas - 1);
    host.wait_idle(2_000_000);

    foreach (outside[i]) begin
      if (host.done_at[outside[i]] < host.done_at[trim_id]) begin
        ahead++;
      end
    end
    ppl_tb_report::check(
        ahead > 0, $sformatf(
        "no command outside the trim range completed before the trim (chunk %0d)", cfg.trim_chunk));
    ppl_tb_report::check(host.status_of[trim_id] == ST_OK && host.status_of[second_id] == ST_OK,
                         "trims did not complete with ST_OK");
    ppl_tb_report::info($sformatf(
                        "trim of %0d LPAs in chunks of %0d: %0d of %0d outside commands went ahead",
                        lpas - first,
                        cfg.trim_chunk,
                        ahead,
                        outside.size()
                        ));

    for (int k = 0; k < 200; k++) begin
      host.read(ppl_tb_random::range(first, lpas - 1));
    end
    env.drain(2_000_000);
    env.scan_map();
  endtask
endclass

// a superblock whose units are all trimmed before it closes must still return to the free pool
class ppl_test_trim_open_superblock extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int open_sb;
    int batch = 0;
    int next_lpa = 1024;
    bit closed = 0;
    bit [31:0] free_before;
    bit [31:0] free_now;
    bit rose = 0;

    env.bring_up();
    for (int lpa = 0; lpa < 1024; lpa++) begin
      write(lpa, 0);
    end
    env.drain(1_000_000);
    open_sb = env.nand_array.requested_block[0];
    host.trim(0, 1024);
    host.wait_idle(200_000);

    // fill the rest of the superblock with stripes trimmed while their programs are in flight
    while (!closed && batch < 200) begin
      longint start = env.sys.cycle;
      for (int k = 0; k < 16; k++) begin
        write(next_lpa + k, 0);
      end
      while (!env.nand_array.requested_block.exists(
          next_lpa + 15
      ) && env.sys.cycle - start < 100_000) begin
        env.cycles(1);
      end
      host.trim(next_lpa, 16);
      if (env.nand_array.requested_block.exists(
              next_lpa + 15
          ) && env.nand_array.requested_block[next_lpa+15] != open_sb) begin
        closed = 1;
      end
      next_lpa += 16;
      batch++;
    end
    host.wait_idle(200_000);
    ppl_tb_report::check(closed, $sformatf("superblock %0d never closed", open_sb));

    // other traffic makes log records, so the durable sequence can pass the release sequence
    env.reg_read(FREE_SB, free_before);
    for (int n = 0; n < 1900 && !rose; n++) begin
      write(6000 + n % 64, 1);
      if (n % 64 == 63) begin
        host.wait_idle(200_000);
        env.reg_read(FREE_SB, free_now);
        rose = free_now > free_before;
        free_before = free_now < free_before ? free_now : free_before;
      end
    end
    ppl_tb_report::check(
        rose, $sformatf(
        "superblock %0d, emptied before it closed, never returned to the free pool", open_sb));
    env.drain(1_000_000);
    env.read_back(0, 64);
    env.read_back(6000, 64);
    env.scan_map();
  endtask
endclass
