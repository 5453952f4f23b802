// Cover points of the verification plan, numbered as in its table. A point is hit when every
// cover property whose label starts with its number is hit. Points stated on the ports are taken
// from the ports; the others name the unit signals that show the event. The gate-level run
// defines PPL_TB_GATES and keeps only the points on the ports, because the netlist has none of the
// unit signals.
`define PPL_DUT tb.dut

module ppl_tb_cover #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_TEST
) (
    input logic clk,
    input logic rst_n
);
  import ppl_pkg::*;

  localparam int unsigned Entries = Cfg.map_inflight;
  localparam int unsigned Banks = 2 * (Cfg.host_streams + 2);

`ifndef PPL_TB_GATES
  // 1: map operations in flight
  cp01_map_ops_full :
  cover property (@(posedge clk) disable iff (!rst_n) `PPL_DUT.map_ops_in_flight == (ppl_pkg::HZ_W + 1)'(Entries));

  // 2: the source of the operation held in each hazard entry
  logic [Entries-1:0] entry_trim_q;
  logic [Entries-1:0] entry_commit_q;
  logic [Entries-1:0] entry_gc_q;
  logic [Entries-1:0] entry_dump_q;
  logic [Entries-1:0] host_match;
  logic host_waiting;

  always_ff @(posedge clk) begin
    if (`PPL_DUT.u_cmd.u_hazard.pick) begin
      entry_trim_q[`PPL_DUT.u_cmd.u_hazard.alloc_index] <= `PPL_DUT.u_cmd.u_hazard.picked.src == MSRC_TRIM;
      entry_commit_q[`PPL_DUT.u_cmd.u_hazard.alloc_index] <= `PPL_DUT.u_cmd.u_hazard.picked.src == MSRC_COMMIT;
      entry_gc_q[`PPL_DUT.u_cmd.u_hazard.alloc_index] <= `PPL_DUT.u_cmd.u_hazard.picked.src == MSRC_GC;
      entry_dump_q[`PPL_DUT.u_cmd.u_hazard.alloc_index] <= `PPL_DUT.u_cmd.u_hazard.picked.src == MSRC_DUMP;
    end
  end

  assign host_waiting = `PPL_DUT.u_cmd.u_hazard.g_src[0].u_src.i_valid_q;
  assign host_match = `PPL_DUT.u_cmd.u_hazard.g_src[0].u_src.i_match_q;

  cp02a_host_waits_trim :
  cover property (@(posedge clk) disable iff (!rst_n) host_waiting && (host_match & entry_trim_q) != '0);
  cp02b_host_waits_commit :
  cover property (@(posedge clk) disable iff (!rst_n) host_waiting && (host_match & entry_commit_q) != '0);
  cp02c_host_waits_gc :
  cover property (@(posedge clk) disable iff (!rst_n) host_waiting && (host_match & entry_gc_q) != '0);
  cp02d_host_waits_dump :
  cover property (@(posedge clk) disable iff (!rst_n) host_waiting && (host_match & entry_dump_q) != '0);

  // 3, 4: commit and remap misses, told apart by what the entry held instead
  logic map_rsp_valid;
  map_rsp_t map_rsp;

  assign map_rsp_valid = `PPL_DUT.map_rsp_valid;
  assign map_rsp = `PPL_DUT.map_rsp;

  cp03a_commit_miss_rewrite :
  cover property (@(posedge clk) disable iff (!rst_n)
      map_rsp_valid && map_rsp.op == MOP_COMMIT && !map_rsp.applied && !map_rsp.error &&
      entry_is_tag(map_rsp.found));
  cp03b_commit_miss_trim :
  cover property (@(posedge clk) disable iff (!rst_n)
      map_rsp_valid && map_rsp.op == MOP_COMMIT && !map_rsp.applied && !map_rsp.error &&
      entry_is_unmapped(map_rsp.found));
  cp04a_remap_miss_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      map_rsp_valid && map_rsp.op == MOP_REMAP && !map_rsp.applied && !map_rsp.error &&
      entry_is_tag(map_rsp.found));
  cp04b_remap_miss_trim :
  cover property (@(posedge clk) disable iff (!rst_n)
      map_rsp_valid && map_rsp.op == MOP_REMAP && !map_rsp.applied && !map_rsp.error &&
      entry_is_unmapped(map_rsp.found));

  // 5, 6: the write buffer's slot states
  logic inherit;
  slot_t superseded;

  assign inherit = `PPL_DUT.u_wbuf.u_ledger.e_inherit;
  assign superseded = `PPL_DUT.sevt.superseded;

  cp05a_install_over_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      inherit && `PPL_DUT.u_wbuf.shadow_q[$clog2(Cfg.slots)'(superseded)].queued);
  cp05b_install_over_striped :
  cover property (@(posedge clk) disable iff (!rst_n)
      inherit && `PPL_DUT.u_wbuf.shadow_q[$clog2(Cfg.slots)'(superseded)].striped);
  cp05c_install_over_committing :
  cover property (@(posedge clk) disable iff (!rst_n)
      inherit && `PPL_DUT.u_wbuf.shadow_q[$clog2(Cfg.slots)'(superseded)].committing);
  cp06_superseded_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) `PPL_DUT.u_wbuf.u_ledger.u_drop);

  // 7: a held read hit whose LPA is written and committed while it waits
  ppl_pkg::cmd_desc_t command;
  lpa_t lpa_of_id[int unsigned];
  cpl_t completion;
  logic hit_waiting_q;
  int unsigned hit_cycles_q;
  lpa_t hit_lpa_q;
  logic hit_rewritten_q;
  logic hit_committed_q;
  logic hit_long;

  assign command = ppl_pkg::cmd_desc_t'(`PPL_DUT.s_cmd_tdata);
  assign completion = cpl_t'(`PPL_DUT.m_cpl_tdata);

  always @(posedge clk) begin
    if (`PPL_DUT.s_cmd_tvalid && `PPL_DUT.s_cmd_tready) begin
      lpa_of_id[int'(command.cmd_id)] = command.lpa;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_waiting_q <= 1'b0;
      hit_cycles_q <= 0;
      hit_rewritten_q <= 1'b0;
      hit_committed_q <= 1'b0;
      hit_lpa_q <= '0;
    end else if (`PPL_DUT.m_cpl_tvalid && completion.kind == CPL_HOST && completion.buffer_hit &&
                 !`PPL_DUT.m_cpl_tready) begin
      if (!hit_waiting_q) begin
        hit_waiting_q <= 1'b1;
        hit_cycles_q <= 1;
        hit_rewritten_q <= 1'b0;
        hit_committed_q <= 1'b0;
        hit_lpa_q <= lpa_of_id.exists(int'(completion.cmd_id)) ? lpa_of_id[int'(completion.cmd_id)] : '1;
      end else begin
        hit_cycles_q <= hit_cycles_q + 1;
        if (map_rsp_valid && map_rsp.op == MOP_INSTALL && map_rsp.lpa == hit_lpa_q) begin
          hit_rewritten_q <= 1'b1;
        end
        if (map_rsp_valid && map_rsp.op == MOP_COMMIT && map_rsp.applied && map_rsp.lpa == hit_lpa_q &&
            hit_rewritten_q) begin
          hit_committed_q <= 1'b1;
        end
      end
    end else begin
      hit_waiting_q <= 1'b0;
    end
  end

  assign hit_long = hit_waiting_q && hit_cycles_q > 1000 && hit_committed_q;

  cp07_read_hit_held :
  cover property (@(posedge clk) disable iff (!rst_n) hit_long);

  // 8: releases queued behind a stalled completion port
  cp08_releases_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      !`PPL_DUT.m_cpl_tready && `PPL_DUT.u_cmd.u_cpl.u_release_queue.count >= 128);

  // 9: a host operation held by the trim range while another source is picked
  cp09_range_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_waiting && `PPL_DUT.u_cmd.u_hazard.g_src[0].u_src.range_hit && `PPL_DUT.u_cmd.u_hazard.pick &&
      !`PPL_DUT.u_cmd.u_hazard.grant[0] && !`PPL_DUT.u_cmd.u_hazard.grant[1]);

  // 10: a trim that found a tag whose durable value is unmapped, so no delta is written
  cp10_trim_tag_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.u_map.u_eval.e3_valid_q && `PPL_DUT.u_map.u_eval.e3_q.req.op == MOP_TRIM &&
      !`PPL_DUT.u_map.u_eval.e3_q.error && `PPL_DUT.u_map.u_eval.e3_class_q.found_tag &&
      entry_is_unmapped(`PPL_DUT.dur_rd_data));

  // 11: the segment lock granted while a commit of the segment waits
  cp11_lock_over_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.lock_granted && `PPL_DUT.u_cmd.u_hazard.g_src[2].u_src.i_valid_q &&
      `PPL_DUT.u_cmd.u_hazard.g_src[2].u_src.lock_hit);

  // 12: a snapshot reads the durable value of a tag it found
  cp12_snapshot_tag :
  cover property (@(posedge clk) disable iff (!rst_n) `PPL_DUT.snap_dur_rd_valid);

  // 13: a host stream padded at its idle timeout
  logic [Cfg.host_streams-1:0] idle_close_1;
  logic [Cfg.host_streams-1:0] idle_close_15;

  for (genvar q = 0; q < Cfg.host_streams; q++) begin : g_idle
    logic idle_close;

    assign idle_close = `PPL_DUT.u_wbuf.u_assembler.close && `PPL_DUT.u_wbuf.u_assembler.close_grant[q] &&
        `PPL_DUT.u_wbuf.u_assembler.g_eligible[q].timed_out &&
        !`PPL_DUT.u_wbuf.u_assembler.g_eligible[q].flushed && !`PPL_DUT.dump_mode;
    assign idle_close_1[q] = idle_close && `PPL_DUT.u_wbuf.u_assembler.open_count_q[q] == 1;
    assign idle_close_15[q] = idle_close && `PPL_DUT.u_wbuf.u_assembler.open_count_q[q] == 15;
  end

  cp13a_idle_pad_1_live :
  cover property (@(posedge clk) disable iff (!rst_n) idle_close_1 != '0);
  cp13b_idle_pad_15_live :
  cover property (@(posedge clk) disable iff (!rst_n) idle_close_15 != '0);

  // 14: GC flush for a victim with tag-held units, and that victim chosen again
  logic [2**SB_W-1:0] excluded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excluded_q <= '0;
    end else begin
      for (int e = 0; e < $bits(`PPL_DUT.u_gc.exclude_valid); e++) begin
        if (`PPL_DUT.u_gc.exclude_valid[e]) begin
          excluded_q[`PPL_DUT.u_gc.exclude_sb[e]] <= 1'b1;
        end
      end
    end
  end

  cp14a_gc_flush :
  cover property (@(posedge clk) disable iff (!rst_n) `PPL_DUT.gc_flush_req);
  cp14b_victim_excluded :
  cover property (@(posedge clk) disable iff (!rst_n) `PPL_DUT.u_gc.exclude_valid != '0);
  cp14c_victim_chosen_again :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.victim_valid && excluded_q[`PPL_DUT.victim_sb] && `PPL_DUT.u_gc.exclude_valid == '0);

  // 15: a failed program retires in each stream
  logic program_failed;
  ppl_wbuf_pkg::stripe_job_t failed_job;

  assign program_failed = `PPL_DUT.u_wbuf.u_program.done_valid && `PPL_DUT.u_wbuf.u_program.done_ready &&
      `PPL_DUT.u_wbuf.u_program.done_fail;
  assign failed_job = `PPL_DUT.u_wbuf.u_program.done_job;

  cp15a_program_fail_host :
  cover property (@(posedge clk) disable iff (!rst_n)
      program_failed && failed_job.stream < STREAM_W'(Cfg.host_streams));
  cp15b_program_fail_gc :
  cover property (@(posedge clk) disable iff (!rst_n) program_failed && failed_job.stream == STREAM_GC);
  cp15c_program_fail_dump_phase2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      program_failed && failed_job.stream == STREAM_DUMP && `PPL_DUT.dump_phase == ppl_dump_pkg::PHASE_SLOTS);

  // 16: erase failure, and a superblock seen with two bad dies
  cp16a_erase_fail :
  cover property (@(posedge clk) disable iff (!rst_n) `PPL_DUT.evt_erase_fail);
  cp16b_two_bad_dies :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.sweep_rsp_valid && $countones(`PPL_DUT.sweep_rsp.bad_dies) >= 2);

  // 17: log page failures, the first of a page and the one at the rewrite limit
  cp17a_log_fail_once :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.u_jrnl.u_prog.fail_valid && `PPL_DUT.u_jrnl.u_prog.sts_rewrites == '0);
  cp17b_log_fail_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.u_jrnl.u_prog.fail_valid && !`PPL_DUT.u_jrnl.u_prog.rw_push);

  // 18: a freed superblock waits for reads that looked it up before its release
  cp18_erase_held_by_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.u_blk.u_release.drain_out_valid && !`PPL_DUT.u_blk.u_release.free_op_valid);

  // 19, 20: per channel of the flash scheduler
  logic [CHANNELS-1:0] program_behind_erase;
  logic [CHANNELS-1:0] log_third_place;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    assign program_behind_erase[c] = `PPL_DUT.u_fop.g_channel[c].u_chan.u_queue.stage_valid_q &&
        (`PPL_DUT.u_fop.g_channel[c].u_chan.u_queue.stage_hdr.op == FOP_PROGRAM ||
         `PPL_DUT.u_fop.g_channel[c].u_chan.u_queue.stage_hdr.op == FOP_SLC_PROGRAM) &&
        `PPL_DUT.u_fop.g_channel[c].u_chan.u_queue.queued_match != '0;
    assign log_third_place[c] = `PPL_DUT.u_fop.g_channel[c].u_chan.u_place.commit_valid &&
        `PPL_DUT.u_fop.g_channel[c].u_chan.u_place.commit_cls == FCLS_LOG &&
        `PPL_DUT.u_fop.g_channel[c].u_chan.u_place.data_count[
            `PPL_DUT.u_fop.g_channel[c].u_chan.u_place.commit_die] == 2;
  end

  cp19_program_queued_behind_erase :
  cover property (@(posedge clk) disable iff (!rst_n) program_behind_erase != '0);
  cp20_log_takes_third_place :
  cover property (@(posedge clk) disable iff (!rst_n) log_third_place != '0);
`endif

  // 21: statuses on every channel at once
  cp21_status_all_channels :
  cover property (@(posedge clk) disable iff (!rst_n) `PPL_DUT.s_fl_sts_tvalid == '1);

`ifndef PPL_TB_GATES
  // 22: admission
  logic [ppl_nrg_pkg::REQUESTERS-1:0] adm_valid;
  logic [ppl_nrg_pkg::REQUESTERS-1:0] adm_gnt;
  logic [ppl_nrg_pkg::REQUESTERS-1:0][2:0] adm_kind;
  logic [7:0] kind_held;

  assign adm_valid = `PPL_DUT.u_nrg.req_valid;
  assign adm_gnt = `PPL_DUT.u_nrg.req_gnt;
  assign adm_kind = `PPL_DUT.u_nrg.req_kind;

  always_comb begin
    kind_held = '0;
    for (int r = 0; r < ppl_nrg_pkg::REQUESTERS; r++) begin
      if (adm_valid[r] && !adm_gnt[r]) begin
        kind_held[adm_kind[r]] = 1'b1;
      end
    end
  end

  cp22a_held_host_write :
  cover property (@(posedge clk) disable iff (!rst_n) kind_held[ADM_HOST_WRITE]);
  cp22b_held_trim_chunk :
  cover property (@(posedge clk) disable iff (!rst_n) kind_held[ADM_TRIM_CHUNK]);
  cp22c_held_host_read :
  cover property (@(posedge clk) disable iff (!rst_n) kind_held[ADM_HOST_READ]);
  cp22d_held_gc_read :
  cover property (@(posedge clk) disable iff (!rst_n) kind_held[ADM_GC_READ]);
  cp22e_held_gc_program :
  cover property (@(posedge clk) disable iff (!rst_n) kind_held[ADM_GC_PROGRAM]);
  cp22f_held_erase :
  cover property (@(posedge clk) disable iff (!rst_n) kind_held[ADM_ERASE]);
  cp22g_erase_margin_write_granted :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_valid[ppl_nrg_pkg::REQ_BLK] && adm_kind[ppl_nrg_pkg::REQ_BLK] == ADM_ERASE &&
      !`PPL_DUT.u_nrg.u_admit.eligible[ppl_nrg_pkg::REQ_BLK] &&
      adm_gnt[ppl_nrg_pkg::REQ_CMD] && adm_kind[ppl_nrg_pkg::REQ_CMD] == ADM_HOST_WRITE);
  cp22h_zero_cost_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_gnt[ppl_nrg_pkg::REQ_CMD] && adm_kind[ppl_nrg_pkg::REQ_CMD] == ADM_HOST_WRITE &&
      `PPL_DUT.u_nrg.u_admit.limit_index[ppl_nrg_pkg::REQ_CMD] == ppl_nrg_pkg::LIM_ZERO);
  cp22i_two_requests :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(adm_valid) >= 2);

  // 23: the estimate below the debt once a program has failed
  logic program_fail_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_fail_seen_q <= 1'b0;
    end else if (`PPL_DUT.evt_prog_fail) begin
      program_fail_seen_q <= 1'b1;
    end
  end

  cp23_estimate_below_debt :
  cover property (@(posedge clk) disable iff (!rst_n)
      program_fail_seen_q && `PPL_DUT.estimate < `PPL_DUT.debt);

  // 24: health test outcomes
  ppl_nrg_pkg::nrg_ht_status_t ht;
  logic ht_loaded_q;

  assign ht = `PPL_DUT.ht_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ht_loaded_q <= 1'b0;
    end else if (!ht.busy) begin
      ht_loaded_q <= 1'b0;
    end else if (adm_gnt[ppl_nrg_pkg::REQ_CMD] && adm_kind[ppl_nrg_pkg::REQ_CMD] == ADM_HOST_WRITE) begin
      ht_loaded_q <= 1'b1;
    end
  end

  cp24a_health_test_under_load :
  cover property (@(posedge clk) disable iff (!rst_n) ht_loaded_q && `PPL_DUT.ht_done_event && !ht.aborted);
  cp24b_abort_dump :
  cover property (@(posedge clk) disable iff (!rst_n) ht.aborted && ht.reason == ppl_nrg_pkg::HT_REASON_DUMP);
  cp24c_abort_margin :
  cover property (@(posedge clk) disable iff (!rst_n) ht.aborted && ht.reason == ppl_nrg_pkg::HT_REASON_MARGIN);
  cp24d_abort_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) ht.aborted && ht.reason == ppl_nrg_pkg::HT_REASON_TIMEOUT);
  cp24e_abort_high_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      ht.aborted && ht.reason == ppl_nrg_pkg::HT_REASON_HIGH_START);

  // 25: dump causes and the summary
  logic dump_ended;

  assign dump_ended = `PPL_DUT.dump_phase == ppl_dump_pkg::PHASE_DONE;

  cp25a_dump_power_fail :
  cover property (@(posedge clk) disable iff (!rst_n) dump_ended && `PPL_DUT.dump_cause == ppl_dump_pkg::CAUSE_POWER_FAIL);
  cp25b_dump_shutdown :
  cover property (@(posedge clk) disable iff (!rst_n) dump_ended && `PPL_DUT.dump_cause == ppl_dump_pkg::CAUSE_SHUTDOWN);
  cp25c_summary_written :
  cover property (@(posedge clk) disable iff (!rst_n) dump_ended && `PPL_DUT.dump_summary_written);
  cp25d_summary_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) dump_ended && `PPL_DUT.dump_summary_skipped);

  // 26: where a power-fail lands
  logic pf_rise;
  logic pf_latched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_latched_q <= 1'b0;
    end else begin
      pf_latched_q <= `PPL_DUT.pf_latched;
    end
  end

  assign pf_rise = `PPL_DUT.pf_latched && !pf_latched_q;

  cp26a_pf_admission_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      pf_rise && adm_valid[ppl_nrg_pkg::REQ_CMD] && !adm_gnt[ppl_nrg_pkg::REQ_CMD]);
  cp26b_pf_trim_expansion :
  cover property (@(posedge clk) disable iff (!rst_n) pf_rise && `PPL_DUT.u_cmd.u_hazard.range_active);
  cp26c_pf_health_test :
  cover property (@(posedge clk) disable iff (!rst_n) pf_rise && ht.busy);
  cp26d_pf_format :
  cover property (@(posedge clk) disable iff (!rst_n) pf_rise && `PPL_DUT.formatting);
  cp26e_pf_mount :
  cover property (@(posedge clk) disable iff (!rst_n) pf_rise && `PPL_DUT.mounting);
  cp26f_pf_intake_held :
  cover property (@(posedge clk) disable iff (!rst_n) pf_rise && `PPL_DUT.u_cmd.u_intake.head_held);

  // 27 to 29: the choice of log pages in recovery's window
  logic higher_mount_q;
  logic check_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_failed_q <= 1'b0;
    end else if (`PPL_DUT.u_rcv.u_reader.check_reject) begin
      check_failed_q <= 1'b1;
    end else if (`PPL_DUT.u_rcv.u_reader.take_best) begin
      check_failed_q <= 1'b0;
    end
  end

  // a later candidate beats an earlier one by its mount number, in a pair of lanes, between the
  // pairs of a group or against the best of the groups before
  logic later_mount_wins;

  always_comb begin
    later_mount_wins = `PPL_DUT.u_rcv.u_reader.group_valid_q &&
        `PPL_DUT.u_rcv.u_reader.group_q.valid && `PPL_DUT.u_rcv.u_reader.best_q.valid &&
        `PPL_DUT.u_rcv.u_reader.group_q.info.mount > `PPL_DUT.u_rcv.u_reader.best_q.info.mount;
    if (`PPL_DUT.u_rcv.u_reader.pair_valid_q && `PPL_DUT.u_rcv.u_reader.pair_q[0].valid &&
        `PPL_DUT.u_rcv.u_reader.pair_q[1].valid &&
        `PPL_DUT.u_rcv.u_reader.pair_q[1].info.mount > `PPL_DUT.u_rcv.u_reader.pair_q[0].info.mount)
      later_mount_wins = 1'b1;
    for (int l = 0; l < 4; l += 2) begin
      if (`PPL_DUT.u_rcv.u_reader.lane_valid_q && `PPL_DUT.u_rcv.u_reader.lane_q[l].valid &&
          `PPL_DUT.u_rcv.u_reader.lane_q[l+1].valid &&
          `PPL_DUT.u_rcv.u_reader.lane_q[l+1].info.mount >
          `PPL_DUT.u_rcv.u_reader.lane_q[l].info.mount)
        later_mount_wins = 1'b1;
    end
  end

  cp27a_page_rejected_for_mount :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.u_rcv.u_reader.chain_stops && `PPL_DUT.u_rcv.u_reader.best_q.valid);
  cp27b_page_chosen_by_mount :
  cover property (@(posedge clk) disable iff (!rst_n) later_mount_wins);
  cp28_page_check_failed_copy_taken :
  cover property (@(posedge clk) disable iff (!rst_n) check_failed_q && `PPL_DUT.u_rcv.u_reader.take_best);
  cp29_page_at_window_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.u_rcv.u_reader.take_best &&
      `PPL_DUT.u_rcv.u_reader.best_q.seq == `PPL_DUT.u_rcv.u_reader.scan_high_q);

  // 30: where the mount took its valid counts
  logic mount_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mount_run_q <= 1'b0;
    end else if (`PPL_DUT.mounting) begin
      mount_run_q <= 1'b1;
    end else if (`PPL_DUT.mounted) begin
      mount_run_q <= 1'b0;
    end
  end

  cp30a_counts_from_summary :
  cover property (@(posedge clk) disable iff (!rst_n)
      mount_run_q && !`PPL_DUT.mounting && `PPL_DUT.mounted && `PPL_DUT.rcv_summary_counts);
  cp30b_counts_from_scan :
  cover property (@(posedge clk) disable iff (!rst_n)
      mount_run_q && !`PPL_DUT.mounting && `PPL_DUT.mounted && !`PPL_DUT.rcv_summary_counts);

  // 31: anchors move to another pair, and recovery falls back to a pair searched second
  cp31a_anchor_pair_rollover :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.jrnl_running && $past(`PPL_DUT.jrnl_running) &&
      `PPL_DUT.u_jrnl.u_anchor.pair_q != $past(`PPL_DUT.u_jrnl.u_anchor.pair_q));
  cp31b_anchor_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(`PPL_DUT.u_rcv.u_anchor.tried_q) >= 2);

  // 32: reset while the units of mounted operation are all at work; recovery and the dump
  // never run together with host traffic, so they are left out
  logic all_busy_q;

  always_ff @(posedge clk) begin
    all_busy_q <= rst_n && `PPL_DUT.map_ops_in_flight != '0 && `PPL_DUT.live_slots != '0 &&
        `PPL_DUT.data_busy && `PPL_DUT.jrnl_running && `PPL_DUT.gc_active;
  end

  cp32_reset_all_busy :
  cover property (@(posedge clk) !rst_n && all_busy_q);
`endif

  // 33: transfers in the first cycle in which they are allowed after reset
  logic reset_seen_q;
  logic first_edge_q;

  always_ff @(posedge clk) begin
    reset_seen_q <= rst_n;
    first_edge_q <= rst_n && !reset_seen_q;
  end

  cp33a_e1_command :
  cover property (@(posedge clk) first_edge_q && `PPL_DUT.s_cmd_tvalid && `PPL_DUT.s_cmd_tready);
  cp33b_e1_status :
  cover property (@(posedge clk) first_edge_q && (`PPL_DUT.s_fl_sts_tvalid & `PPL_DUT.s_fl_sts_tready) != '0);
  cp33c_e1_apb :
  cover property (@(posedge clk) first_edge_q && `PPL_DUT.apb_psel);
  cp33d_e1_axi :
  cover property (@(posedge clk) first_edge_q && ((`PPL_DUT.m_axi_bvalid && `PPL_DUT.m_axi_bready) ||
      (`PPL_DUT.m_axi_rvalid && `PPL_DUT.m_axi_rready) || (`PPL_DUT.m_axi_awvalid && `PPL_DUT.m_axi_awready) ||
      (`PPL_DUT.m_axi_arvalid && `PPL_DUT.m_axi_arready) || (`PPL_DUT.m_axi_wvalid && `PPL_DUT.m_axi_wready)));

  // 34: DRAM errors by channel and client; client 2 has no user in this configuration
  logic r_error;
  logic b_error;

  assign r_error = `PPL_DUT.m_axi_rvalid && `PPL_DUT.m_axi_rready && `PPL_DUT.m_axi_rresp != AXI_RESP_OKAY;
  assign b_error = `PPL_DUT.m_axi_bvalid && `PPL_DUT.m_axi_bready && `PPL_DUT.m_axi_bresp != AXI_RESP_OKAY;

  cp34a_r_error_map :
  cover property (@(posedge clk) disable iff (!rst_n) r_error && `PPL_DUT.m_axi_rid[1:0] == DRAM_MAP);
  cp34b_r_error_log :
  cover property (@(posedge clk) disable iff (!rst_n) r_error && `PPL_DUT.m_axi_rid[1:0] == DRAM_JRNL);
  cp34c_r_error_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) r_error && `PPL_DUT.m_axi_rid[1:0] == DRAM_RCV);
  cp34d_b_error_map :
  cover property (@(posedge clk) disable iff (!rst_n) b_error && `PPL_DUT.m_axi_bid[1:0] == DRAM_MAP);
  cp34e_b_error_log :
  cover property (@(posedge clk) disable iff (!rst_n) b_error && `PPL_DUT.m_axi_bid[1:0] == DRAM_JRNL);
  cp34f_b_error_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) b_error && `PPL_DUT.m_axi_bid[1:0] == DRAM_RCV);

`ifndef PPL_TB_GATES
  // 35: each cause of PSLVERR, as the register block decodes it
  logic refused;

  assign refused = `PPL_DUT.u_csr.access_start && `PPL_DUT.u_csr.refuse;

  cp35a_slverr_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) refused && !`PPL_DUT.u_csr.aligned);
  cp35b_slverr_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && `PPL_DUT.u_csr.aligned && !`PPL_DUT.u_csr.attr.mapped);
  cp35c_slverr_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && `PPL_DUT.u_csr.aligned && `PPL_DUT.u_csr.attr.mapped && `PPL_DUT.apb_pwrite &&
      `PPL_DUT.apb_pstrb != '1);
  cp35d_slverr_read_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && `PPL_DUT.u_csr.attr.mapped && `PPL_DUT.apb_pwrite && `PPL_DUT.apb_pstrb == '1 &&
      `PPL_DUT.u_csr.attr.access == ppl_csr_pkg::ACC_RO);
  cp35e_slverr_locked :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && `PPL_DUT.u_csr.attr.mapped && `PPL_DUT.apb_pwrite && `PPL_DUT.apb_pstrb == '1 &&
      `PPL_DUT.u_csr.attr.lockable && `PPL_DUT.u_csr.lock_active);
  cp35f_slverr_command :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && `PPL_DUT.apb_pwrite && `PPL_DUT.apb_pstrb == '1 && `PPL_DUT.u_csr.word == ppl_csr_pkg::W_CTRL &&
      !`PPL_DUT.u_csr.command_allowed);

  // 36: a 64-bit register read as _LO then _HI while its value moves
  logic apb_read;
  logic [2:0] latched_q;
  logic [ENERGY_W-1:0] latched_value_q;
  seq_t latched_seq_q;
  logic split_read_changed;

  assign apb_read = `PPL_DUT.apb_psel && `PPL_DUT.apb_penable && `PPL_DUT.apb_pready && !`PPL_DUT.apb_pwrite &&
      !`PPL_DUT.apb_pslverr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latched_q <= '0;
      split_read_changed <= 1'b0;
    end else begin
      split_read_changed <= 1'b0;
      if (apb_read) begin
        latched_q <= '0;
        case (`PPL_DUT.apb_paddr)
          12'h120: begin
            latched_q <= 3'd1;
            latched_value_q <= `PPL_DUT.estimate;
          end
          12'h128: begin
            latched_q <= 3'd2;
            latched_value_q <= `PPL_DUT.debt;
          end
          12'h130: begin
            latched_q <= 3'd3;
            latched_value_q <= `PPL_DUT.ceiling;
          end
          12'h220: begin
            latched_q <= 3'd4;
            latched_seq_q <= `PPL_DUT.durable_seq;
          end
          12'h124: split_read_changed <= latched_q == 3'd1 && latched_value_q != `PPL_DUT.estimate;
          12'h12c: split_read_changed <= latched_q == 3'd2 && latched_value_q != `PPL_DUT.debt;
          12'h134: split_read_changed <= latched_q == 3'd3 && latched_value_q != `PPL_DUT.ceiling;
          12'h224: split_read_changed <= latched_q == 3'd4 && latched_seq_q != `PPL_DUT.durable_seq;
          default: begin
          end
        endcase
      end
    end
  end

  cp36_split_read_moving :
  cover property (@(posedge clk) disable iff (!rst_n) split_read_changed);

  // 37, 38: superblock close
  logic [Banks-1:0] closing_pending;
  logic [Banks-1:0] pending_seen_q;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign closing_pending[b] = `PPL_DUT.u_blk.u_open.g_bank[b].u_bank.state_q == ppl_blk_pkg::BANK_DRAINING &&
        `PPL_DUT.u_blk.u_open.g_bank[b].u_bank.pend_q != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_seen_q[b] <= 1'b0;
      end else if (closing_pending[b]) begin
        pending_seen_q[b] <= 1'b1;
      end else if (`PPL_DUT.u_blk.u_open.g_bank[b].u_bank.state_q != ppl_blk_pkg::BANK_DRAINING) begin
        pending_seen_q[b] <= 1'b0;
      end
    end
  end

  cp37_close_after_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      (pending_seen_q & `PPL_DUT.u_blk.u_open.drained) != '0);
  // close phase 2 is the count merge, and a zero count goes on to the release
  cp38_close_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.u_blk.u_open.u_close_engine.close_phase_q == 2'd2 &&
      `PPL_DUT.u_blk.u_open.u_close_engine.close_count == '0);

  // 39: a failed dump stripe programmed again at the next position of the dump superblock
  cp39_dump_retry_stripe :
  cover property (@(posedge clk) disable iff (!rst_n)
      `PPL_DUT.u_wbuf.u_program.header_taken && `PPL_DUT.u_wbuf.u_program.job_q.retry &&
      `PPL_DUT.u_wbuf.u_program.job_q.stream == STREAM_DUMP);

  // 40: health test, GC and a snapshot at once
  cp40_health_gc_snapshot :
  cover property (@(posedge clk) disable iff (!rst_n) ht.busy && `PPL_DUT.gc_active && `PPL_DUT.u_jrnl.u_snap.busy);
`endif

endmodule

`undef PPL_DUT
