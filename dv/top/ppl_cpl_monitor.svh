class ppl_cpl_monitor;
  virtual ppl_cpl_if vif;
  virtual ppl_sys_if sys;
  ppl_tb_config cfg;
  ppl_dram_model dram;
  ppl_host host;
  int stall;
  bit hold;
  int host_beats;
  int release_beats;
  int hits;
  int unmapped;
  int flash_reads;
  int ok_of[int];
  int not_ok;
  longint last_beat_cycle;
  int media_errors;

  // the token each READ returned by LPA, 0 when unmapped, kept while keep_reads is set
  bit keep_reads;
  longint read_of[int];

  function new(virtual ppl_cpl_if vif, virtual ppl_sys_if sys, ppl_tb_config cfg,
               ppl_dram_model dram);
    this.vif = vif;
    this.sys = sys;
    this.cfg = cfg;
    this.dram = dram;
    stall = cfg.cpl_stall;
  endfunction

  task run();
    vif.tready <= 0;
    forever begin
      @(posedge vif.clk);
      if (vif.tvalid && vif.tready) begin
        if (sys.rst_n !== 1'b1) begin
          ppl_tb_report::error("completion port gave a beat during reset");
        end else begin
          take(vif.tdata);
        end
      end
      vif.tready <= !hold && !ppl_tb_random::chance(stall);
    end
  endtask

  function void take(bit [CPL_DATA_W-1:0] data);
    cpl_t beat = cpl_t'(data);
    longint token = 0;
    int opcode = -1;
    int cmd_id = int'(beat.cmd_id);
    last_beat_cycle = sys.cycle;

    if (beat.kind == CPL_HOST) begin
      opcode = ppl_model_cmd_opcode(cmd_id);
      if (opcode == HOP_READ && beat.status == ST_OK) begin
        if (beat.buffer_hit) begin
          token = longint'(dram.read64(cfg.slot_base + 4096 * longint'(beat.slot)));
          hits++;
        end else if (host.dest_of.exists(cmd_id)) begin
          longint unsigned dest = longint'(host.dest_of[cmd_id]) << 12;
          token = longint'(dram.read64(dest));
          if (beat.unmapped) begin
            unmapped++;
            if (dram.read_beat(dest) != host.poison(host.dest_of[cmd_id])) begin
              ppl_tb_report::error($sformatf(
                                   "read %0d: unmapped, but its destination was written", cmd_id));
            end
          end else begin
            flash_reads++;
          end
        end
        if (keep_reads) begin
          read_of[ppl_model_cmd_lpa(cmd_id)] = beat.unmapped ? 0 : token;
        end
      end
      host_beats++;
      if (beat.status == ST_OK) begin
        ok_of[opcode] = ok_of.exists(opcode) ? ok_of[opcode] + 1 : 1;
      end else begin
        not_ok++;
        if (opcode == HOP_READ && beat.status == ST_MEDIA_ERROR) begin
          media_errors++;
        end
      end
    end else begin
      release_beats++;
    end

    if (ppl_model_completion(sys.cycle, data, token) != 0) begin
      ppl_tb_report::model_error(ppl_model_message());
    end
    if (beat.kind == CPL_HOST) begin
      host.completed(cmd_id, beat.status);
    end
  endfunction
endclass
