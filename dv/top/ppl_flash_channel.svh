class ppl_flash_op;
  fl_req_hdr_t hdr;
  fl_req_unit_t unit_list[$];
  longint received;
  longint finish;
  bit [63:0] first_words[UNITS_PER_PAGE];
  fl_sts_hdr_t status;
  fl_sts_unit_t status_units[$];
  bit stray;
endclass

// tests that follow the flash streams register one of these with the channels
virtual class ppl_flash_observer;
  pure virtual function void requested(int channel, ppl_flash_op op);
  pure virtual function void returned(int channel, ppl_flash_op op);
endclass

class ppl_flash_channel;
  localparam int MAX_OUTSTANDING_PER_DIE = 3;
  localparam int STATUS_WAIT_LIMIT = 512;

  static ppl_flash_observer observers[$];

  virtual ppl_flash_if vif;
  virtual ppl_sys_if sys;
  ppl_tb_config cfg;
  ppl_nand_array nand_array;
  ppl_dram_model dram;
  ppl_cap_model cap;
  int channel;

  ppl_flash_op assembling;
  int units_expected;
  ppl_flash_op queue[int][$];
  ppl_flash_op busy[int];
  ppl_flash_op done[$];
  ppl_flash_op sending;
  int send_beat;
  bit send_shown;
  int status_wait;
  bit powered = 1;
  int req_stall;
  int sts_stall;
  int log_pages_sent;
  int stray_op_id = -1;
  ppl_flash_op held[$];

  // die cycles spent on each operation, indexed by its opcode
  longint busy_cycles[4];

  function new(int channel, virtual ppl_flash_if vif, virtual ppl_sys_if sys, ppl_tb_config cfg,
               ppl_nand_array nand_array, ppl_dram_model dram, ppl_cap_model cap);
    this.channel = channel;
    this.vif = vif;
    this.sys = sys;
    this.cfg = cfg;
    this.nand_array = nand_array;
    this.dram = dram;
    this.cap = cap;
    req_stall = cfg.fl_req_stall;
    sts_stall = cfg.fl_sts_stall;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n !== 1'b1) begin
        quiesce();
        drive_idle();
        continue;
      end
      sample ();
      if (powered) begin
        execute();
      end
      drive();
    end
  endtask

  function void drive_idle();
    vif.req_tready <= 0;
    vif.sts_tvalid <= 0;
    vif.sts_tdata  <= 0;
    vif.sts_tlast  <= 0;
  endfunction

  // request stream

  function void sample ();
    if (vif.req_tvalid && vif.req_tready) begin
      take_beat(vif.req_tdata, vif.req_tlast);
    end
    if (sending != null && vif.sts_tvalid && vif.sts_tready) begin
      send_shown = 0;
      send_beat++;
      if (send_beat > sending.status_units.size()) begin
        status_sent(sending);
        sending = null;
      end
    end
    status_wait = vif.sts_tvalid && !vif.sts_tready ? status_wait + 1 : 0;
    if (status_wait == STATUS_WAIT_LIMIT) begin
      ppl_tb_report::error($sformatf(
                           "channel %0d status held for %0d cycles", channel, STATUS_WAIT_LIMIT));
    end
  endfunction

  function void take_beat(bit [FL_DATA_W-1:0] data, bit last);
    if (assembling == null) begin
      assembling = new();
      assembling.hdr = fl_req_hdr_t'(data);
      assembling.received = sys.cycle;
      units_expected = int'(assembling.hdr.unit_count);
      check_header(assembling.hdr);
    end else begin
      assembling.unit_list.push_back(fl_req_unit_t'(data));
    end
    if (last != (assembling.unit_list.size() == units_expected)) begin
      ppl_tb_report::error($sformatf(
                           "channel %0d TLAST %0d after %0d of %0d unit beats",
                           channel,
                           last,
                           assembling.unit_list.size(),
                           units_expected
                           ));
    end
    if (last || assembling.unit_list.size() == units_expected) begin
      accept(assembling);
      assembling = null;
    end
  endfunction

  function void check_header(fl_req_hdr_t hdr);
    string what = $sformatf(
        "channel %0d op %0d die %0d block %0d page %0d",
        channel,
        hdr.op,
        hdr.die,
        hdr.block,
        hdr.page
    );
    int count = int'(hdr.unit_count);
    if (hdr.die >= cfg.dies || die_channel(hdr.die) != channel) begin
      ppl_tb_report::error($sformatf("%s: die not on this channel", what));
    end
    if (hdr.block >= cfg.geometry.superblocks) begin
      ppl_tb_report::error($sformatf("%s: block beyond the superblocks", what));
    end
    if (hdr.reserved0 != 0 || hdr.reserved1 != 0) begin
      ppl_tb_report::error($sformatf("%s: reserved bits set", what));
    end
    if (hdr.slc != (hdr.op == FOP_SLC_PROGRAM)) begin
      ppl_tb_report::error($sformatf("%s: slc flag %0d", what, hdr.slc));
    end
    case (hdr.op)
      FOP_PROGRAM, FOP_SLC_PROGRAM: begin
        if (count != UNITS_PER_PAGE) begin
          ppl_tb_report::error($sformatf("%s: program of %0d unit_list", what, count));
        end
      end
      FOP_READ: begin
        if (count < 1 || count > UNITS_PER_PAGE) begin
          ppl_tb_report::error($sformatf("%s: read of %0d unit_list", what, count));
        end
      end
      FOP_ERASE: begin
        if (count != 0 || hdr.page != 0) begin
          ppl_tb_report::error($sformatf("%s: erase with unit_list or a page", what));
        end
      end
      default: ppl_tb_report::error($sformatf("%s: unknown operation", what));
    endcase
  endfunction

  function void accept(ppl_flash_op op);
    int die = int'(op.hdr.die);
    int id = int'(op.hdr.op_id);
    int blk = int'(op.hdr.block);
    bit is_program = op.hdr.op == FOP_PROGRAM || op.hdr.op == FOP_SLC_PROGRAM;
    string what = $sformatf("channel %0d op id %0d die %0d block %0d", channel, id, die, blk);

    if (nand_array.op_ids.exists(id)) begin
      ppl_tb_report::error($sformatf("%s: op id already outstanding", what));
    end
    nand_array.op_ids[id] = 1;
    nand_array.die_outstanding[die] = nand_array.die_outstanding.exists(die) ?
        nand_array.die_outstanding[die] + 1 : 1;
    if (nand_array.die_outstanding[die] > MAX_OUTSTANDING_PER_DIE) begin
      ppl_tb_report::error(
          $sformatf(
          "%s: %0d operations outstanding on the die", what, nand_array.die_outstanding[die]));
    end

    for (int u = 0; u < op.unit_list.size(); u++) begin
      if (is_program && int'(op.unit_list[u].unit) != u) begin
        ppl_tb_report::error($sformatf(
                             "%s: unit beat %0d names unit %0d", what, u, op.unit_list[u].unit));
      end
      if (op.hdr.op == FOP_READ && u > 0 && op.unit_list[u].unit <= op.unit_list[u-1].unit) begin
        ppl_tb_report::error($sformatf("%s: read unit_list not in rising order", what));
      end
      if (op.hdr.op == FOP_READ && (op.unit_list[u].spare_valid || op.unit_list[u].spare_lpa != 0)) begin
        ppl_tb_report::error($sformatf("%s: read unit with spare fields", what));
      end
      if (is_program) begin
        op.first_words[u] = dram.read64(longint'(op.unit_list[u].addr) << 12);
        if (op.unit_list[u].spare_valid) begin
          int lpa = int'(op.unit_list[u].spare_lpa);
          nand_array.requested_block[lpa] = blk;
          nand_array.program_requests[lpa] = nand_array.program_requests.exists(lpa) ?
              nand_array.program_requests[lpa] + 1 : 1;
        end
      end
    end

    // a superblock is opened only after its erase succeeded on every good die
    if (is_program && blk != 0) begin
      for (int d = 0; d < cfg.dies; d++) begin
        if (nand_array.erase_outstanding.exists(
                nand_array.key(d, blk)
            ) && nand_array.erase_outstanding[nand_array.key(
                d, blk
            )] > 0) begin
          ppl_tb_report::error($sformatf("%s: program while die %0d still erases the block", what, d
                               ));
        end
      end
    end
    if (op.hdr.op == FOP_ERASE) begin
      int k = nand_array.key(die, blk);
      nand_array.erase_outstanding[k] = nand_array.erase_outstanding.exists(k) ?
          nand_array.erase_outstanding[k] + 1 : 1;
    end
    queue[die].push_back(op);
    foreach (observers[i]) begin
      observers[i].requested(channel, op);
    end
  endfunction

  // per-die execution in queue order

  // a read takes the time of the mode its block was programmed in
  function int duration(ppl_flash_op op);
    ppl_nand_block target;
    case (op.hdr.op)
      FOP_PROGRAM: return cfg.t_prog_tlc;
      FOP_SLC_PROGRAM: return cfg.t_prog_slc;
      FOP_ERASE: return cfg.t_erase;
      default: begin
        target = nand_array.block(int'(op.hdr.die), int'(op.hdr.block));
        return target.mode == ppl_nand_array::MODE_SLC ? cfg.t_read_slc : cfg.t_read;
      end
    endcase
  endfunction

  function real energy(ppl_flash_op op);
    case (op.hdr.op)
      FOP_PROGRAM: return 0.9 * cfg.cost_tlc_prog;
      FOP_SLC_PROGRAM: return 0.9 * cfg.cost_slc_prog;
      FOP_ERASE: return 0.9 * cfg.cost_erase;
      default: return 0.9 * cfg.cost_read;
    endcase
  endfunction

  function void execute();
    foreach (queue[die]) begin
      if (!busy.exists(die) && queue[die].size() > 0) begin
        ppl_flash_op op = queue[die].pop_front();
        op.finish = sys.cycle + duration(op);
        if ((op.hdr.op == FOP_PROGRAM || op.hdr.op == FOP_SLC_PROGRAM) && nand_array.held_program(
                die, int'(op.hdr.block), op.unit_list
            )) begin
          op.finish = 64'h7fff_ffff_ffff_ffff;
          held.push_back(op);
        end
        busy[die] = op;
        if (cap != null) begin
          cap.consume(energy(op));
        end
      end
    end
    foreach (busy[die]) begin
      if (busy[die].finish <= sys.cycle) begin
        finish(busy[die]);
        done.push_back(busy[die]);
        busy.delete(die);
      end else begin
        busy_cycles[busy[die].hdr.op]++;
      end
    end
  endfunction

  function void finish(ppl_flash_op op);
    int die = int'(op.hdr.die);
    int blk = int'(op.hdr.block);
    int page = int'(op.hdr.page);
    op.status = '0;
    op.status.op_id = op.hdr.op_id;
    case (op.hdr.op)
      FOP_PROGRAM, FOP_SLC_PROGRAM: begin
        bit log_class = blk != 0 && blk >= int'(cfg.geometry.log_sb_first) &&
            blk < int'(cfg.geometry.log_sb_first + cfg.geometry.log_sb_count);
        for (int u = 0; u < op.unit_list.size(); u++) begin
          if (dram.read64(longint'(op.unit_list[u].addr) << 12) != op.first_words[u]) begin
            ppl_tb_report::error($sformatf(
                                 "channel %0d op id %0d: source of unit %0d changed before the status",
                                 channel,
                                 op.hdr.op_id,
                                 u
                                 ));
          end
        end
        op.status.result = nand_array.program_page(die, blk, page, op.hdr.slc, op.unit_list,
                                                   op.received, log_class);
        if (op.hdr.op == FOP_SLC_PROGRAM && log_class) begin
          log_pages_sent++;
        end
      end
      FOP_ERASE: begin
        op.status.result = nand_array.erase_block(die, blk, op.received);
      end
      default: begin
        bit all_erased = 1;
        bit any_uncorrectable = 0;
        nand_array.reads++;
        nand_array.block_reads[blk] = nand_array.block_reads.exists(blk) ?
            nand_array.block_reads[blk] + 1 : 1;
        foreach (op.unit_list[u]) begin
          fl_sts_unit_t unit = nand_array.read_unit(
              die, blk, page, int'(op.unit_list[u].unit), longint'(op.unit_list[u].addr)
          );
          all_erased &= unit.erased;
          any_uncorrectable |= unit.uncorrectable;
          op.status_units.push_back(unit);
        end
        op.status.result = any_uncorrectable ? FRES_UNCORRECTABLE : FRES_OK;
        op.status.erased = all_erased;
        op.status.unit_count = op.hdr.unit_count;
      end
    endcase
  endfunction

  function void status_sent(ppl_flash_op op);
    int die = int'(op.hdr.die);
    int blk = int'(op.hdr.block);
    if (op.stray) begin
      return;
    end
    nand_array.op_ids.delete(int'(op.hdr.op_id));
    nand_array.die_outstanding[die] = nand_array.die_outstanding[die] - 1;
    if (op.hdr.op == FOP_ERASE) begin
      nand_array.erase_outstanding[nand_array.key(die, blk)] =
          nand_array.erase_outstanding[nand_array.key(die, blk)] - 1;
    end
    if (op.status.result == FRES_FAIL && op.hdr.op != FOP_READ) begin
      ppl_nand_block target = nand_array.block(die, blk);
      if (target.failed_seen < 0) begin
        target.failed_seen = sys.cycle;
      end
    end
    foreach (observers[i]) begin
      observers[i].returned(channel, op);
    end
  endfunction

  function void release_held();
    foreach (held[i]) begin
      held[i].finish = sys.cycle;
    end
    held.delete();
  endfunction

  // status stream

  function void drive();
    vif.req_tready <= !ppl_tb_random::chance(req_stall);

    // a status of no outstanding operation in the first cycle after reset, which the block drops
    if (stray_op_id >= 0 && sending == null) begin
      sending = new();
      sending.stray = 1;
      sending.status = '0;
      sending.status.op_id = 16'(stray_op_id);
      send_beat = 0;
      send_shown = 1;
      stray_op_id = -1;
    end
    if (sending == null && done.size() > 0) begin
      sending = done.pop_front();
      send_beat = 0;
      send_shown = 0;
    end
    if (sending != null && !send_shown && !ppl_tb_random::chance(sts_stall)) begin
      send_shown = 1;
    end
    vif.sts_tvalid <= send_shown;
    if (send_shown) begin
      vif.sts_tdata <= send_beat == 0 ? FL_DATA_W'(sending.status) :
          FL_DATA_W'(sending.status_units[send_beat-1]);
      vif.sts_tlast <= send_beat == sending.status_units.size();
    end
  endfunction

  // sequencers reset with the block finish their work in progress and report nothing
  function void forget(ppl_flash_op op);
    if (op != null) begin
      nand_array.op_ids.delete(int'(op.hdr.op_id));
    end
  endfunction

  function void quiesce();
    foreach (busy[die]) begin
      finish(busy[die]);
      forget(busy[die]);
    end
    foreach (queue[die]) begin
      for (int i = 0; i < queue[die].size(); i++) begin
        forget(queue[die][i]);
      end
    end
    foreach (done[i]) begin
      forget(done[i]);
    end
    forget(sending);
    busy.delete();
    queue.delete();
    done.delete();
    held.delete();
    sending = null;
    send_shown = 0;
    assembling = null;
    status_wait = 0;
    for (int d = 0; d < cfg.dies; d++) begin
      if (die_channel(d[DIE_W-1:0]) == channel) begin
        nand_array.die_outstanding[d] = 0;
        for (int b = 0; b < int'(cfg.geometry.superblocks); b++) begin
          if (nand_array.erase_outstanding.exists(nand_array.key(d, b))) begin
            nand_array.erase_outstanding.delete(nand_array.key(d, b));
          end
        end
      end
    end
  endfunction

  // work in progress at a cut draws its whole energy from the capacitor
  function void charge_in_progress();
    foreach (busy[die]) begin
      if (cap != null) begin
        cap.consume(energy(busy[die]));
      end
    end
  endfunction

  // a power cut tears the work in progress and drops the rest
  function void power_off();
    foreach (busy[die]) begin
      nand_array.cut(die, int'(busy[die].hdr.block), int'(busy[die].hdr.page),
                     int'(busy[die].hdr.op));
    end
    busy.delete();
    queue.delete();
    done.delete();
    held.delete();
    sending = null;
    send_shown = 0;
    powered = 0;
  endfunction
endclass
