class ppl_nand_unit;
  bit spare_valid;
  bit [LPA_W-1:0] spare_lpa;
  longint unsigned source_unit;
  longint unsigned source_seed;

  // beats written in DRAM, the others being the DRAM background of the source
  bit [AXI_DATA_W-1:0] beats[int];
endclass

class ppl_nand_page;
  bit torn;
  bit slc;
  bit [UNITS_PER_PAGE-1:0] uncorrectable;
  ppl_nand_unit unit_list[UNITS_PER_PAGE];
endclass

class ppl_nand_block;
  int erase_count;
  bit factory_bad;
  bit failed;
  longint failed_seen = -1;
  int late_operations;
  int mode;
  int next_page;
  bit erase_cut;
  ppl_nand_page pages[int];
endclass

class ppl_nand_array;
  localparam int MODE_ERASED = 0;
  localparam int MODE_TLC = 1;
  localparam int MODE_SLC = 2;
  localparam int BEATS_PER_UNIT = 128;

  ppl_tb_config cfg;
  ppl_dram_model dram;
  ppl_nand_block blocks[int];

  // faults on request, per die
  int program_fail_next[int];
  int erase_fail_next[int];
  int log_fail_next[int];
  int gc_program_fail_next;
  // GC programs that reached a block after an earlier program on it had failed
  int gc_programs_after_failure;
  int log_fail_page[longint];
  int fail_block_next[int];
  int hold_die = -1;
  longint hold_log_page = -1;
  longint hold_log_from = -1;
  int hold_block = -1;
  bit hold_from_gc;
  int log_page_fails[longint];

  // operations between request and status, for the interface rules
  bit op_ids[int];
  int die_outstanding[int];
  int erase_outstanding[int];

  int block_of_lpa[int];
  int requested_block[int];
  int program_requests[int];
  int programs;
  int program_fails;
  int log_program_fails;
  int erases;
  int erase_fails;
  int reads;
  int block_reads[int];
  int read_uncorrectable;

  function new(ppl_tb_config cfg, ppl_dram_model dram);
    this.cfg  = cfg;
    this.dram = dram;
    for (int die = 0; die < cfg.dies; die++) begin
      for (int b = 0; b < int'(cfg.geometry.superblocks); b++) begin
        if (ppl_tb_random::below(1000) < cfg.factory_bad_permille) begin
          void'(block(die, b));
          blocks[key(die, b)].factory_bad = 1;
        end
      end
    end
  endfunction

  function int key(int die, int blk);
    return die * int'(cfg.geometry.superblocks) + blk;
  endfunction

  function ppl_nand_block block(int die, int blk);
    int k = key(die, blk);
    if (!blocks.exists(k)) begin
      blocks[k] = new();
    end
    return blocks[k];
  endfunction

  function bit is_bad(int die, int blk);
    ppl_nand_block target = block(die, blk);
    return target.factory_bad || target.failed;
  endfunction

  // work already queued in the scheduler may still arrive after a failure and fail again, but a
  // block that keeps receiving work beyond a scheduler queue is still in use
  function void late_after_failure(ppl_nand_block target, longint received, string what);
    if (target.failed_seen >= 0 && received > target.failed_seen) begin
      target.late_operations++;
      if (target.late_operations > int'(cfg.geometry.fop_queue_depth)) begin
        ppl_tb_report::error(
            $sformatf(
            "%s, %0d operations after the block was reported bad", what, target.late_operations));
      end
    end
  endfunction

  // program data is taken from DRAM when the program ends

  function int program_page(int die, int blk, int page, bit slc, fl_req_unit_t unit_list[$],
                            longint received, bit log_class);
    ppl_nand_block target = block(die, blk);
    ppl_nand_page written;
    bit fail = 0;
    string where = $sformatf("die %0d block %0d page %0d", die, blk, page);

    programs++;
    late_after_failure(target, received, $sformatf("program of %s", where));
    if (blk == 0 && !slc) begin
      ppl_tb_report::error($sformatf("TLC program of %s in the anchor superblock", where));
    end
    if (page >= (slc ? int'(cfg.geometry.slc_pages) : int'(cfg.geometry.tlc_pages))) begin
      ppl_tb_report::error(
          $sformatf("program of %s beyond the block in %s mode", where, slc ? "SLC" : "TLC"));
      return FRES_FAIL;
    end
    if (target.erase_cut) begin
      ppl_tb_report::error($sformatf("program of %s, whose erase was cut", where));
    end
    if (target.pages.exists(page)) begin
      ppl_tb_report::error($sformatf("program of %s, which is not erased", where));
      return FRES_FAIL;
    end
    if (target.mode != MODE_ERASED && target.mode != (slc ? MODE_SLC : MODE_TLC)) begin
      ppl_tb_report::error(
          $sformatf(
          "%s program of %s in a block written in the other mode", slc ? "SLC" : "TLC", where));
    end
    if (cfg.strict_page_order && page != target.next_page) begin
      ppl_tb_report::error(
          $sformatf("program of %s out of order, next page is %0d", where, target.next_page));
    end

    if (target.factory_bad || target.failed) begin
      fail = 1;
      if (target.failed && !log_class && from_gc_slots(unit_list)) begin
        gc_programs_after_failure++;
      end
    end else if (program_fail_next.exists(die) && program_fail_next[die] > 0 && !log_class) begin
      program_fail_next[die]--;
      fail = 1;
    end else if (log_fail_next.exists(die) && log_fail_next[die] > 0 && log_class) begin
      log_fail_next[die]--;
      fail = 1;
    end else if (gc_program_fail_next > 0 && !log_class && from_gc_slots(unit_list)) begin
      gc_program_fail_next--;
      fail = 1;
    end else if (log_class && log_fail_page.size() > 0 && fail_by_page_no(unit_list)) begin
      fail = 1;
    end else if (!log_class && fail_block_next.exists(blk) && fail_block_next[blk] > 0) begin
      fail_block_next[blk]--;
      fail = 1;
    end else if (ppl_tb_random::below(1000) < cfg.program_fail_permille) begin
      fail = 1;
    end else if (cfg.data_program_fail_permille > 0 && !log_class && blk != 0 &&
                 ppl_tb_random::below(1000) < cfg.data_program_fail_permille) begin
      fail = 1;
    end

    target.mode = slc ? MODE_SLC : MODE_TLC;
    target.next_page = page + 1;
    written = new();
    written.slc = slc;
    target.pages[page] = written;
    if (fail) begin
      written.torn  = 1;
      target.failed = 1;
      if (log_class) begin
        longint page_no = log_page_no(unit_list);
        log_program_fails++;
        log_page_fails[page_no] = log_page_fails.exists(page_no) ? log_page_fails[page_no] + 1 : 1;
      end else begin
        program_fails++;
      end
      return FRES_FAIL;
    end

    for (int u = 0; u < UNITS_PER_PAGE; u++) begin
      ppl_nand_unit unit = new();
      longint unsigned first = longint'(unit_list[u].addr) << 7;
      unit.spare_valid = unit_list[u].spare_valid;
      unit.spare_lpa   = unit_list[u].spare_lpa;
      unit.source_unit = unit_list[u].addr;
      unit.source_seed = dram.background_seed;
      if (dram.origin_unit.exists(unit.source_unit)) begin
        unit.source_seed = dram.origin_seed[unit.source_unit];
        unit.source_unit = dram.origin_unit[unit.source_unit];
      end
      if (unit.spare_valid) begin
        block_of_lpa[int'(unit.spare_lpa)] = blk;
      end
      for (int b = 0; b < BEATS_PER_UNIT; b++) begin
        if (dram.mem.exists(first + longint'(b))) begin
          unit.beats[b] = dram.mem[first+longint'(b)];
        end
      end
      written.unit_list[u] = unit;
    end
    return FRES_OK;
  endfunction

  // a program of the held log page or of a page numbered from hold_log_from on, or on the held die
  // (and block, unless -1) with units from the GC slots or the host slots, stays busy until
  // released, as a very slow program would
  function bit held_program(int die, int blk, fl_req_unit_t unit_list[$]);
    longint unsigned first = hold_from_gc ? cfg.gc_base >> 12 : cfg.slot_base >> 12;
    longint unsigned count = hold_from_gc ? cfg.geometry.gc_slots : cfg.geometry.slots;
    if (hold_log_page >= 0 && log_page_no(unit_list) == hold_log_page) begin
      return 1;
    end
    if (hold_log_from >= 0 && log_page_no(unit_list) >= hold_log_from) begin
      return 1;
    end
    if (die != hold_die || (hold_block >= 0 && blk != hold_block)) begin
      return 0;
    end
    foreach (unit_list[u]) begin
      longint unsigned addr = longint'(unit_list[u].addr);
      if (unit_list[u].spare_valid && addr >= first && addr < first + count) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function bit from_gc_slots(fl_req_unit_t unit_list[$]);
    foreach (unit_list[u]) begin
      if (unit_list[u].addr >= (cfg.gc_base >> 12) &&
          unit_list[u].addr < (cfg.gc_base >> 12) + cfg.geometry.gc_slots) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // page number from the trailer of a log page still in its DRAM buffer, or -1
  function longint log_page_no(fl_req_unit_t unit_list[$]);
    bit [AXI_DATA_W-1:0] trailer;
    if (unit_list.size() != UNITS_PER_PAGE) begin
      return -1;
    end
    trailer = dram.read_beat((longint'(unit_list[UNITS_PER_PAGE-1].addr) << 12) + 126 * 32);
    if (trailer[31:0] != 32'h474c_5050) begin
      return -1;
    end
    return longint'(trailer[127:96]);
  endfunction

  // failures requested for one page number hit its first program and its rewrites
  function bit fail_by_page_no(fl_req_unit_t unit_list[$]);
    longint page_no = log_page_no(unit_list);
    if (page_no < 0 || !log_fail_page.exists(page_no) || log_fail_page[page_no] == 0) begin
      return 0;
    end
    log_fail_page[page_no]--;
    return 1;
  endfunction

  function int erase_block(int die, int blk, longint received);
    ppl_nand_block target = block(die, blk);
    bit fail = 0;
    erases++;
    late_after_failure(target, received, $sformatf("erase of die %0d block %0d", die, blk));
    if (target.factory_bad || target.failed) begin
      fail = 1;
    end else if (erase_fail_next.exists(die) && erase_fail_next[die] > 0) begin
      erase_fail_next[die]--;
      fail = 1;
    end else if (ppl_tb_random::below(1000) < cfg.erase_fail_permille) begin
      fail = 1;
    end
    if (fail) begin
      target.failed = 1;
      erase_fails++;
      return FRES_FAIL;
    end
    target.erase_count++;
    target.pages.delete();
    target.mode = MODE_ERASED;
    target.next_page = 0;
    target.erase_cut = 0;
    return FRES_OK;
  endfunction

  // read of one unit into DRAM
  function fl_sts_unit_t read_unit(int die, int blk, int page, int unit_index,
                                   longint unsigned dest);
    ppl_nand_block target = block(die, blk);
    fl_sts_unit_t  result = '0;
    result.unit = unit_index[UNIT_W-1:0];
    if (target.erase_cut || (target.pages.exists(
            page
        ) && (target.pages[page].torn || target.pages[page].uncorrectable[unit_index]))) begin
      result.uncorrectable = 1;
      read_uncorrectable++;
      if (target.pages.exists(
              page
          ) && !target.pages[page].torn && target.pages[page].unit_list[unit_index] != null) begin
        ppl_nand_unit source = target.pages[page].unit_list[unit_index];
        if (source.spare_valid) begin
          ppl_model_allow_media_error(int'(source.spare_lpa));
        end
      end
      dram.fill_unit(dest, {8{32'hbad0_bad0}});
    end else if (!target.pages.exists(page)) begin
      result.erased = 1;
      dram.fill_unit(dest, '1);
    end else begin
      ppl_nand_unit source = target.pages[page].unit_list[unit_index];
      result.spare_valid = source.spare_valid;
      result.spare_lpa   = source.spare_lpa;
      dram.load_unit(dest, source.beats, source.source_unit, source.source_seed);
    end
    return result;
  endfunction

  // backdoor for the placement scan
  function int unit_state(int die, int blk, int page, int unit_index, output bit spare_valid,
                          output int spare_lpa, output longint token);
    ppl_nand_block target;
    ppl_nand_unit  source;
    spare_valid = 0;
    spare_lpa = 0;
    token = 0;
    if (die >= cfg.dies || blk >= int'(cfg.geometry.superblocks) || !blocks.exists(
            key(die, blk)
        )) begin
      return 1;
    end
    target = blocks[key(die, blk)];
    if (!target.pages.exists(page)) begin
      return 1;
    end
    if (target.pages[page].torn || target.erase_cut) begin
      return 2;
    end
    source = target.pages[page].unit_list[unit_index];
    spare_valid = source.spare_valid;
    spare_lpa = int'(source.spare_lpa);
    token = source.beats.exists(0) ? longint'(source.beats[0][63:0]) :
        longint'(ppl_dram_model::background_of(source.source_seed, source.source_unit << 7));
    return 0;
  endfunction

  // one beat of a programmed unit, as the flash holds it
  function bit [AXI_DATA_W-1:0] unit_beat(ppl_nand_unit unit, int beat);
    return unit.beats.exists(beat) ? unit.beats[beat] :
        ppl_dram_model::background_of(unit.source_seed, (unit.source_unit << 7) + longint'(beat));
  endfunction

  // a readable page, or null when it is erased, torn or in a block whose erase was cut
  function ppl_nand_page readable_page(int die, int blk, int page);
    ppl_nand_block target;
    if (!blocks.exists(key(die, blk))) begin
      return null;
    end
    target = blocks[key(die, blk)];
    if (target.erase_cut || !target.pages.exists(page) || target.pages[page].torn) begin
      return null;
    end
    return target.pages[page];
  endfunction

  function void make_uncorrectable(int die, int blk, int page, int unit_index);
    ppl_nand_block target = block(die, blk);
    if (target.pages.exists(page)) begin
      target.pages[page].uncorrectable[unit_index] = 1;
    end
  endfunction

  // persistence across simulator runs

  function void save(string path);
    int file = $fopen(path, "w");
    if (file == 0) begin
      ppl_tb_report::error($sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(file, "ppl_nand %0d %0d", cfg.dies, cfg.geometry.superblocks);
    foreach (blocks[k]) begin
      ppl_nand_block target = blocks[k];
      $fdisplay(file, "B %0d %0d %0d %0d %0d %0d %0d", k, target.erase_count, target.factory_bad,
                target.failed, target.mode, target.next_page, target.erase_cut);
      foreach (target.pages[p]) begin
        ppl_nand_page page = target.pages[p];
        $fdisplay(file, "P %0d %0d %0d %0d", p, page.torn, page.slc, page.uncorrectable);
        if (page.torn) begin
          continue;
        end
        for (int u = 0; u < UNITS_PER_PAGE; u++) begin
          ppl_nand_unit unit = page.unit_list[u];
          $fdisplay(file, "U %0d %0d %0d %h %h %0d", u, unit.spare_valid, unit.spare_lpa,
                    unit.source_unit, unit.source_seed, unit.beats.size());
          foreach (unit.beats[b]) begin
            $fdisplay(file, "D %0d %h", b, unit.beats[b]);
          end
        end
      end
    end
    $fclose(file);
  endfunction

  function void load(string path);
    int file = $fopen(path, "r");
    string line;
    ppl_nand_block target;
    ppl_nand_page page;
    ppl_nand_unit unit;
    if (file == 0) begin
      ppl_tb_report::error($sformatf("cannot read %s", path));
      return;
    end
    blocks.delete();
    while ($fgets(
        line, file
    ) > 0) begin
      int values[7];
      longint unsigned wide[2];
      bit [AXI_DATA_W-1:0] data;
      if (line.len() < 2) begin
        continue;
      end
      case (line[0])
        "B": begin
          void'($sscanf(
              line,
              "B %d %d %d %d %d %d %d",
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6]
          ));
          target = new();
          target.erase_count = values[1];
          target.factory_bad = values[2][0];
          target.failed = values[3][0];
          target.mode = values[4];
          target.next_page = values[5];
          target.erase_cut = values[6][0];
          blocks[values[0]] = target;
        end
        "P": begin
          void'($sscanf(line, "P %d %d %d %d", values[0], values[1], values[2], values[3]));
          page = new();
          page.torn = values[1][0];
          page.slc = values[2][0];
          page.uncorrectable = values[3][UNITS_PER_PAGE-1:0];
          target.pages[values[0]] = page;
        end
        "U": begin
          void'($sscanf(
              line,
              "U %d %d %d %h %h %d",
              values[0],
              values[1],
              values[2],
              wide[0],
              wide[1],
              values[3]
          ));
          unit = new();
          unit.spare_valid = values[1][0];
          unit.spare_lpa = values[2][LPA_W-1:0];
          unit.source_unit = wide[0];
          unit.source_seed = wide[1];
          page.unit_list[values[0]] = unit;
        end
        "D": begin
          void'($sscanf(line, "D %d %h", values[0], data));
          unit.beats[values[0]] = data;
        end
        default: begin
        end
      endcase
    end
    $fclose(file);
  endfunction

  // a cut tears the page being programmed, or the whole block being erased
  function void cut(int die, int blk, int page, int op);
    ppl_nand_block target = block(die, blk);
    if (op == FOP_ERASE) begin
      target.erase_cut = 1;
      target.pages.delete();
    end else if (op == FOP_PROGRAM || op == FOP_SLC_PROGRAM) begin
      ppl_nand_page written = new();
      written.torn = 1;
      written.slc = op == FOP_SLC_PROGRAM;
      target.pages[page] = written;
      target.mode = written.slc ? MODE_SLC : MODE_TLC;
      target.next_page = page + 1;
    end
  endfunction
endclass
