// one operation seen on a flash request stream, with its status once returned
class ppl_flash_record;
  longint requested;
  longint returned = -1;
  int channel;
  int kind;
  fl_req_hdr_t hdr;
  fl_req_unit_t unit_list[$];
  int result = -1;
  bit uncorrectable;
  int live;
  int pads;
endclass

// operations on the flash streams sorted by what their addresses say they are
class ppl_flash_tally extends ppl_flash_observer;
  localparam int HOST_READ = 0;
  localparam int GC_READ = 1;
  localparam int OTHER_READ = 2;
  localparam int HOST_PROGRAM = 3;
  localparam int GC_PROGRAM = 4;
  localparam int DUMP_PROGRAM = 5;
  localparam int LOG_PAGE = 6;
  localparam int ANCHOR_PAGE = 7;
  localparam int ERASE = 8;
  localparam int KINDS = 9;

  ppl_tb_config cfg;
  ppl_nand_array nand_array;
  virtual ppl_sys_if sys;
  bit keep;
  ppl_flash_record records[$];
  ppl_flash_record open_ops[int];

  int requests[KINDS];
  int passed[KINDS];
  int failed[KINDS];
  int outstanding[KINDS];
  int live_units[KINDS];
  int pad_units;
  int uncorrectable_reads;
  int log_rewrites;
  int snapshot_pages[int];
  int summary_pages;
  int commit_pages;
  int log_page_numbers[int];
  bit collect_log;
  longint log_records;

  // victims in the order of their GC reads
  int victims[$];
  longint victim_started[$];
  int gc_reads_of[int];
  longint last_erase_request[int];

  // GC passes, a victim chosen again included
  int passes;
  int pass_block = -1;
  bit pass_pages[int];

  // successful programs and erases per (die, block)
  int programs_of[int];
  int erases_of[int];

  function new(ppl_tb_config cfg, ppl_nand_array nand_array, virtual ppl_sys_if sys);
    this.cfg = cfg;
    this.nand_array = nand_array;
    this.sys = sys;
  endfunction

  function void attach();
    ppl_flash_channel::observers.push_back(this);
  endfunction

  function bit in_region(longint unsigned unit, longint unsigned base, longint count);
    return unit >= (base >> 12) && unit < (base >> 12) + longint'(count);
  endfunction

  function bit is_log_block(int blk);
    return blk >= int'(cfg.geometry.log_sb_first) &&
        blk < int'(cfg.geometry.log_sb_first + cfg.geometry.log_sb_count);
  endfunction

  function int kind_of(ppl_flash_op op);
    int blk = int'(op.hdr.block);
    case (op.hdr.op)
      FOP_ERASE: return ERASE;
      FOP_READ: begin
        longint unsigned dest = op.unit_list.size() > 0 ? longint'(op.unit_list[0].addr) : 0;
        if (in_region(dest, cfg.gc_base, cfg.geometry.gc_slots)) begin
          return GC_READ;
        end
        if (in_region(dest, cfg.dest_base, cfg.dest_units)) begin
          return HOST_READ;
        end
        return OTHER_READ;
      end
      default: begin
        if (blk == 0) begin
          return ANCHOR_PAGE;
        end
        if (is_log_block(blk)) begin
          return LOG_PAGE;
        end
        if (op.hdr.op == FOP_SLC_PROGRAM) begin
          return DUMP_PROGRAM;
        end
        foreach (op.unit_list[u]) begin
          if (in_region(op.unit_list[u].addr, cfg.gc_base, cfg.geometry.gc_slots)) begin
            return GC_PROGRAM;
          end
        end
        return HOST_PROGRAM;
      end
    endcase
  endfunction

  function int key(int die, int blk);
    return nand_array.key(die, blk);
  endfunction

  virtual function void requested(int channel, ppl_flash_op op);
    ppl_flash_record record = new();
    record.requested = sys.cycle;
    record.channel = channel;
    record.hdr = op.hdr;
    record.unit_list = op.unit_list;
    record.kind = kind_of(op);
    if (record.kind inside {HOST_PROGRAM, GC_PROGRAM, DUMP_PROGRAM}) begin
      foreach (op.unit_list[u]) begin
        if (op.unit_list[u].spare_valid) begin
          record.live++;
        end else if (longint'(op.unit_list[u].addr) == longint'(cfg.pad_addr >> 12)) begin
          record.pads++;
        end
      end
      pad_units += record.pads;
    end
    if (record.kind == ERASE) begin
      last_erase_request[int'(op.hdr.block)] = sys.cycle;
    end
    if (record.kind == GC_READ) begin
      int blk = int'(op.hdr.block);
      if (victims.size() == 0 || victims[$] != blk) begin
        victims.push_back(blk);
        victim_started.push_back(sys.cycle);
      end
      gc_reads_of[blk] = gc_reads_of.exists(blk) ? gc_reads_of[blk] + 1 : 1;
      gc_pass_read(blk, int'(op.hdr.die), int'(op.hdr.page));
    end
    requests[record.kind]++;
    outstanding[record.kind]++;
    open_ops[int'(op.hdr.op_id)] = record;
    if (keep) begin
      records.push_back(record);
    end
    noted(record);
  endfunction

  virtual function void returned(int channel, ppl_flash_op op);
    ppl_flash_record record;
    int k;
    if (!open_ops.exists(int'(op.hdr.op_id))) begin
      return;
    end
    record = open_ops[int'(op.hdr.op_id)];
    open_ops.delete(int'(op.hdr.op_id));
    record.returned = sys.cycle;
    record.result = int'(op.status.result);
    foreach (op.status_units[u]) begin
      record.uncorrectable |= op.status_units[u].uncorrectable;
    end
    outstanding[record.kind]--;
    k = key(int'(op.hdr.die), int'(op.hdr.block));
    if (record.result == FRES_FAIL) begin
      failed[record.kind]++;
      if (record.kind == LOG_PAGE) begin
        log_rewrites++;
      end
    end else begin
      passed[record.kind]++;
      live_units[record.kind] += record.live;
      if (record.kind inside {HOST_PROGRAM, GC_PROGRAM, DUMP_PROGRAM, LOG_PAGE, ANCHOR_PAGE}) begin
        programs_of[k] = programs_of.exists(k) ? programs_of[k] + 1 : 1;
      end
      if (record.kind == ERASE) begin
        erases_of[k] = erases_of.exists(k) ? erases_of[k] + 1 : 1;
      end
      if (record.kind == LOG_PAGE) begin
        log_trailer(op);
      end
    end
    if (op.hdr.op == FOP_READ && (record.result == FRES_UNCORRECTABLE || record.uncorrectable)) begin
      uncorrectable_reads++;
    end
    finished(record);
  endfunction

  // a pass reads each page of each present die once and passes never overlap, so a read of
  // another superblock or of a page the pass has already read starts the next pass
  function void gc_pass_read(int blk, int die, int page);
    int position = page * cfg.dies + die;
    if (blk != pass_block || pass_pages.exists(position)) begin
      passes++;
      pass_block = blk;
      pass_pages.delete();
    end
    pass_pages[position] = 1;
  endfunction

  // a reset ends the pass in progress
  function void end_pass();
    pass_block = -1;
    pass_pages.delete();
  endfunction

  // hooks for tests that react to single operations
  virtual function void noted(ppl_flash_record record);
  endfunction

  virtual function void finished(ppl_flash_record record);
  endfunction

  // page type, flags and number from the trailer of a log page just programmed
  function void log_trailer(ppl_flash_op op);
    ppl_nand_page held = nand_array.readable_page(int'(op.hdr.die), int'(op.hdr.block),
                                                  int'(op.hdr.page));
    bit [AXI_DATA_W-1:0] beat;
    int page_no;
    if (held == null) begin
      return;
    end
    if (collect_log) begin
      ppl_log_page_begin(log_position(int'(op.hdr.die), int'(op.hdr.block), int'(op.hdr.page)));
      for (int u = 0; u < UNITS_PER_PAGE; u++) begin
        for (int b = 0; b < 128; b++) begin
          ppl_log_page_beat(u * 128 + b, nand_array.unit_beat(held.unit_list[u], b));
        end
      end
      void'(ppl_log_page_end());
    end
    beat = nand_array.unit_beat(held.unit_list[UNITS_PER_PAGE-1], 126);
    page_no = int'(beat[127:96]);
    if (!log_page_numbers.exists(page_no)) begin
      log_records += longint'(beat[207:192]);
    end
    log_page_numbers[page_no] = 1;
    if (beat[40]) begin
      snapshot_pages[page_no] = 1;
    end
    if (beat[39:32] == PG_SUMMARY) begin
      summary_pages++;
    end else if (beat[39:32] == PG_COMMIT) begin
      commit_pages++;
    end
  endfunction

  // log positions in the order the parser numbers them, bad dies included
  function int log_position(int die, int blk, int page);
    return ((blk - int'(cfg.geometry.log_sb_first)) * int'(cfg.geometry.slc_pages) + page) *
        cfg.dies + die;
  endfunction

  // every page collected so far, replayed from page 0
  function int replay_collected();
    int window = int'(cfg.geometry.channels * (cfg.geometry.rewrite_limit + 2));
    int start = ppl_log_position_of(0);
    if (start < 0) begin
      return -1;
    end
    return ppl_log_replay(0, start, window, 1);
  endfunction

  function int programs(int kind_a, int kind_b = -1, int kind_c = -1);
    return requests[kind_a] + (kind_b >= 0 ? requests[kind_b] : 0) +
        (kind_c >= 0 ? requests[kind_c] : 0);
  endfunction

  // successful programs into every good die of a block, from this tally
  function int block_programs(int blk);
    int total = 0;
    for (int die = 0; die < cfg.dies; die++) begin
      if (programs_of.exists(key(die, blk))) begin
        total += programs_of[key(die, blk)];
      end
    end
    return total;
  endfunction

  function int block_erases(int blk);
    int total = 0;
    for (int die = 0; die < cfg.dies; die++) begin
      if (erases_of.exists(key(die, blk))) begin
        total += erases_of[key(die, blk)];
      end
    end
    return total;
  endfunction
endclass
