class ppl_test_program_fail extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    env.bring_up();
    for (int k = 0; k < 6; k++) begin
      int die = int'(ppl_tb_random::below(cfg.dies));
      env.nand_array.program_fail_next[die] = env.nand_array.program_fail_next.exists(die) ?
          env.nand_array.program_fail_next[die] + 1 : 1;
    end
    for (int k = 0; k < 2; k++) begin
      int die = int'(ppl_tb_random::below(cfg.dies));
      env.nand_array.log_fail_next[die] = env.nand_array.log_fail_next.exists(die) ?
          env.nand_array.log_fail_next[die] + 1 : 1;
    end
    host.random_traffic(1500, 0, 2048, 60, 30, 10);
    env.drain(1_000_000);
    env.read_back(0, 2048);
    env.scan_map();
    ppl_tb_report::check(env.nand_array.program_fails > 0,
                         "no data program failed, nothing was tested");
    expect_counter(CNT_PROG_FAILS, "CNT_PROG_FAILS", env.nand_array.program_fails);
    expect_counter(CNT_LOG_REWRITES, "CNT_LOG_REWRITES", env.nand_array.log_program_fails);
  endtask
endclass

class ppl_test_erase_fail extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    ppl_nand_block target;

    // factory-bad blocks, one of them in the anchor superblock, and failures during format
    target = env.nand_array.block(int'(ppl_tb_random::below(cfg.dies)), 0);
    target.factory_bad = 1;
    for (int k = 0; k < 4; k++) begin
      target = env.nand_array.block(
          int'(ppl_tb_random::below(
              cfg.dies
          )),
          ppl_tb_random::range(
              1, int'(cfg.geometry.superblocks) - 1)
      );
      target.factory_bad = 1;
    end
    for (int k = 0; k < 2; k++) begin
      env.nand_array.erase_fail_next[int'(ppl_tb_random::below(cfg.dies))] = 1;
    end
    env.bring_up();

    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 2; k++) begin
        env.nand_array.erase_fail_next[int'(ppl_tb_random::below(cfg.dies))] = 1;
      end
      host.random_traffic(1500, 0, 512, 80, 15, 5);
    end
    env.drain(1_000_000);
    env.read_back(0, 512);
    env.scan_map();
    ppl_tb_report::check(env.nand_array.erase_fails > 0, "no erase failed, nothing was tested");
    expect_counter(CNT_ERASE_FAILS, "CNT_ERASE_FAILS", env.nand_array.erase_fails);
  endtask
endclass

// long erases and a tiny free pool, so an emptied superblock is reused at once
class ppl_test_freed_superblock_reuse extends ppl_test;
  localparam int FIRST_BAD = 12;

  function new(ppl_env env);
    super.new(env);
  endfunction

  task body();
    int reused = 0;
    int erased_again = 0;
    cfg.t_erase = 20000;

    // superblocks from 12 on are bad on every die and retire at their first erase, so the pool
    // keeps six data superblocks; HOST_RESERVE only holds intake, so it stays small
    for (int sb = FIRST_BAD; sb < int'(cfg.geometry.superblocks); sb++) begin
      for (int die = 0; die < cfg.dies; die++) begin
        ppl_nand_block target = env.nand_array.block(die, sb);
        target.factory_bad = 1;
      end
    end
    cfg.host_reserve = 2;
    env.bring_up();

    for (int pass = 0; pass < 7; pass++) begin
      for (int lpa = 0; lpa < 2048; lpa++) begin
        write(lpa, 0);
        if (lpa % 16 == 0) begin
          host.read(int'(ppl_tb_random::below(2048)));
        end
      end
    end
    env.drain(4_000_000);
    env.read_back(0, 2048);
    env.scan_map();
    foreach (env.nand_array.blocks[k]) begin
      if (env.nand_array.blocks[k].erase_count >= 2) begin
        erased_again++;
        if (env.nand_array.blocks[k].pages.size() > 0) begin
          reused++;
        end
      end
    end
    ppl_tb_report::info($sformatf("%0d blocks erased twice or more, %0d of them programmed again",
                                  erased_again, reused));
    ppl_tb_report::check(reused > 0,
                         "no block was erased twice and programmed again, so no superblock was reused");
  endtask
endclass

// uncorrectable units and units erased behind the block's back end in ST_MEDIA_ERROR
class ppl_test_read_uncorrectable extends ppl_test;
  function new(ppl_env env);
    super.new(env);
  endfunction

  // the unit behind an LPA, found through the block's map only to aim the fault
  function bit unit_of(int lpa, output ppa_t ppa);
    int unsigned entry = env.dram.read32(cfg.map_base + 4 * longint'(lpa));
    ppa = entry_ppa(entry);
    return !entry[ENTRY_TAG_BIT];
  endfunction

  task body();
    int broken[$];
    int erased[$];
    int media_errors = 0;
    ppa_t ppa;
    ppl_nand_block target;

    env.bring_up();
    host.keep_status = 1;
    for (int lpa = 0; lpa < 256; lpa++) begin
      write(lpa, lpa % 4);
    end
    env.drain();

    // a page erased behind the block, so its units read back erased
    if (unit_of(8, ppa)) begin
      target = env.nand_array.block(int'(ppa.die), int'(ppa.sb));
      target.pages.delete(int'(ppa.page));
      for (int lpa = 0; lpa < 256; lpa++) begin
        ppa_t other;
        if (unit_of(
                lpa, other
            ) && other.die == ppa.die && other.sb == ppa.sb && other.page == ppa.page) begin
          erased.push_back(lpa);
          ppl_model_allow_media_error(lpa);
        end
      end
    end

    // single uncorrectable units elsewhere
    for (int lpa = 1; lpa < 256; lpa += 15) begin
      ppa_t other;
      if (unit_of(
              lpa, other
          ) && !(other.die == ppa.die && other.sb == ppa.sb && other.page == ppa.page)) begin
        env.nand_array.make_uncorrectable(int'(other.die), int'(other.sb), int'(other.page),
                                          int'(other.unit));
        broken.push_back(lpa);
      end
    end

    foreach (broken[i]) begin
      host.read(broken[i]);
    end
    foreach (erased[i]) begin
      host.read(erased[i]);
    end
    host.wait_idle(200_000);
    foreach (host.status_of[id]) begin
      if (host.status_of[id] == ST_MEDIA_ERROR) begin
        media_errors++;
      end
    end
    ppl_tb_report::check(media_errors == broken.size() + erased.size(), $sformatf(
                         "%0d media errors for %0d uncorrectable and %0d erased reads",
                         media_errors,
                         broken.size(),
                         erased.size()
                         ));
    expect_counter(CNT_READ_UNCORR, "CNT_READ_UNCORR", broken.size());

    // the lost LPAs are written again before the final readback
    foreach (broken[i]) begin
      write(broken[i], 0);
    end
    foreach (erased[i]) begin
      write(erased[i], 1);
    end
    env.drain();
    env.read_back(0, 256);
    env.scan_map();
  endtask
endclass
