class ppl_test_smoke extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    env.bring_up();
    env.check_log(1);
    for (int lpa = 0; lpa < 16; lpa++) begin
      write(lpa, lpa % 4);
    end
    host.wait_idle(100_000);
    for (int lpa = 0; lpa < 16; lpa++) begin
      host.read(lpa);
    end
    host.trim(3, 2);
    host.read(3);
    host.read(4);
    host.read(5);
    host.wait_idle(100_000);
    env.drain();
    env.read_back(0, 16);
    env.scan_map();
    env.check_log(0);

    expect_counter(CNT_WRITES, "CNT_WRITES", 16);
    expect_counter(CNT_TRIMS, "CNT_TRIMS", 1);
    expect_counter(CNT_READS, "CNT_READS", 35);
    expect_counter(CNT_BUFFER_HITS, "CNT_BUFFER_HITS", env.cpl.hits);
    expect_counter(CNT_RELEASES, "CNT_RELEASES", env.cpl.release_beats);
    expect_counter(CNT_ERRORS, "CNT_ERRORS", 0);
  endtask
endclass

class ppl_test_write_read_random extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    env.bring_up();
    host.random_traffic(cfg.commands, 0, 1024, 50, 35, 15);
    env.drain();
    env.read_back(0, 1024);
    env.scan_map();
    env.check_log(0);
    expect_counter(CNT_RELEASES, "CNT_RELEASES", env.cpl.release_beats);
  endtask
endclass

// every ordered pair of WRITE, READ and TRIM on one LPA, at several spacings and LPA states
class ppl_test_lpa_collisions extends ppl_test;
  localparam int GAPS = 6;
  int gaps[GAPS] = '{0, 1, 3, 12, 60, 250};

  function new(ppl_env env);
    super.new(env);
  endfunction

  task issue(int kind, int lpa);
    case (kind)
      0: write(lpa, lpa % 4);
      1: host.read(lpa);
      default: host.trim(lpa, 2);
    endcase
  endtask

  task body();
    int base = 2000;
    int cases = 9 * GAPS;
    env.bring_up();

    // unmapped, then on flash, then still buffered
    for (int state = 0; state < 3; state++) begin
      if (state > 0) begin
        for (int c = 0; c < cases; c++) begin
          write(base + 2 * c, c % 4);
        end
        if (state == 1) begin
          env.drain();
        end else begin
          host.wait_idle(100_000);
        end
      end
      for (int c = 0; c < cases; c++) begin
        int lpa = base + 2 * c;
        issue((c / GAPS) / 3, lpa);
        env.cycles(gaps[c%GAPS]);
        issue((c / GAPS) % 3, lpa);
        host.read(lpa);
      end
      host.wait_idle(200_000);
      base += 2 * cases;
    end

    // then everything on 4 LPAs, so commits meet rewrites, trims and each other
    host.random_traffic(1200, base, 4, 55, 30, 15, 0, 3);
    env.drain();
    env.read_back(2000, base + 4 - 2000);
    env.scan_map();
  endtask
endclass

// a hit completion held by backpressure while its LPA is rewritten and the stripe commits
class ppl_test_read_hit_backpressure extends ppl_test;
  localparam int ROUNDS = 24;

  function new(ppl_env env);
    super.new(env);
  endfunction

  function int programs(int lpa);
    return env.nand_array.program_requests.exists(lpa) ? env.nand_array.program_requests[lpa] : 0;
  endfunction

  task body();
    int hits_before;
    int hits;
    int programmed;
    longint start;
    cfg.idle_timeout = 30000;
    env.bring_up();
    for (int round = 0; round < ROUNDS; round++) begin
      int lpa = 3000 + round;
      write(lpa, 3);
      host.wait_idle(100_000);
      hits_before  = env.cpl.hits;
      programmed   = programs(lpa);

      // completions queued ahead of the hit, so an unpinned slot's release would overtake it
      env.cpl.hold = 1;
      for (int k = 0; k < 40; k++) begin
        host.read(10000 + k);
      end
      host.read(lpa);
      write(lpa, 3);
      for (int k = 0; k < 15; k++) begin
        write(4000 + 16 * round + k, 3);
      end

      // hold until the rewrite has reached flash and committed, so the held slot is free but pinned
      start = env.sys.cycle;
      while (programs(
          lpa
      ) < programmed + 1 && env.sys.cycle - start < 200_000) begin
        env.cycles(16);
      end
      env.cycles(2 * cfg.t_prog_tlc + ppl_tb_random::range(300, 3000));
      env.cpl.hold = 0;
      host.wait_idle(200_000);
      hits += env.cpl.hits - hits_before;
    end
    ppl_tb_report::check(hits >= ROUNDS / 2, $sformatf(
                         "only %0d of %0d held reads were buffer hits", hits, ROUNDS));
    env.drain(1_000_000);
    env.read_back(3000, ROUNDS);
    env.scan_map();
  endtask
endclass

// completions held for long stretches while the map, the write buffer and flash keep working
class ppl_test_completion_backpressure extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int programs_before;
    int taken_before;
    int releases_before;
    longint start;
    env.bring_up();
    for (int round = 0; round < 3; round++) begin
      programs_before = env.nand_array.programs;
      taken_before = host.taken;
      releases_before = env.cpl.release_beats;
      env.cpl.hold = 1;

      // every slot written once, so all 128 releases queue up behind the held port
      for (int k = 0; k < int'(cfg.geometry.slots); k++) begin
        write(512 * round + k, k % 4);
        if (k % 8 == 0) begin
          host.read(512 * round + k / 2);
        end
      end

      // descriptors are still taken and stripes still programmed while nothing can complete
      start = env.sys.cycle;
      while ((host.taken - taken_before < 144 || env.nand_array.programs - programs_before < 8) &&
             env.sys.cycle - start < 400_000) begin
        env.cycles(64);
      end
      ppl_tb_report::check(
          host.taken - taken_before >= 144, $sformatf(
          "only %0d descriptors taken while completions were held", host.taken - taken_before));
      ppl_tb_report::check(
          env.nand_array.programs - programs_before >= 8, $sformatf(
          "only %0d programs while completions were held", env.nand_array.programs - programs_before
          ));
      env.cycles(ppl_tb_random::range(1000, 20_000));
      env.cpl.hold = 0;
      env.drain(1_000_000);
      ppl_tb_report::info(
          $sformatf(
          "round %0d: %0d releases after the hold", round, env.cpl.release_beats - releases_before
          ));
    end
    env.read_back(0, 1536);
    env.scan_map();
  endtask
endclass

// a slot written again in the first cycle after its release beat
class ppl_test_slot_ownership extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int reused = 0;
    cfg.cmd_gap = 0;
    env.cmd.gap = 0;
    env.bring_up();
    for (int round = 0; round < 64; round++) begin
      int slot;
      int released_at;
      host.write(100 + round % 8, round % 4, slot);
      host.wait_idle(100_000);

      // wait for the release, then name the slot again at once
      released_at = -1;
      for (
          int wait_cycles = 0;
          wait_cycles < 200_000 && ppl_model_slot_owner(slot) != 0;
          wait_cycles++
      ) begin
        @(posedge env.sys.clk);
      end
      if (ppl_model_slot_owner(slot) == 0 && !host.slot_reserved[slot]) begin
        host.slot_reserved[slot] = 1;
        host.write_slot(100 + round % 8, (round + 1) % 4, slot);
        reused++;
      end
    end
    host.wait_idle(200_000);
    ppl_tb_report::check(reused == 64, $sformatf("only %0d of 64 slots came back", reused));
    env.drain();
    env.read_back(100, 8);
    env.scan_map();
  endtask
endclass
