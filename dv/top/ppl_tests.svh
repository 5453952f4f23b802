`include "ppl_test_admission.svh"
`include "ppl_test_dump.svh"

function automatic ppl_test create_test(string name, ppl_env env);
  ppl_test_smoke smoke;
  ppl_test_write_read_random write_read_random;
  ppl_test_lpa_collisions lpa_collisions;
  ppl_test_read_hit_backpressure read_hit_backpressure;
  ppl_test_trim_buffered trim_buffered;
  ppl_test_trim_long trim_long;
  ppl_test_trim_open_superblock trim_open_superblock;
  ppl_test_program_fail program_fail;
  ppl_test_erase_fail erase_fail;
  ppl_test_freed_superblock_reuse freed_superblock_reuse;
  ppl_test_dram_error dram_error;
  ppl_test_error_status error_status;
  ppl_test_slot_take slot_take;
  ppl_test_debt_log_page debt_log_page;
  ppl_test_reset_mid_traffic reset_mid_traffic;
  ppl_test_first_cycle_after_reset first_cycle_after_reset;
  ppl_test_energy_estimate energy_estimate;
  ppl_test_registers registers;
  ppl_test_read_uncorrectable read_uncorrectable;
  ppl_test_completion_backpressure completion_backpressure;
  ppl_test_slot_ownership slot_ownership;
  ppl_test_power_fail_filter power_fail_filter;
  ppl_test_gc_victim_choice gc_victim_choice;
  ppl_test_gc_relocation_race gc_relocation_race;
  ppl_test_idle_partial_stripe_gc idle_partial_stripe_gc;
  ppl_test_gc_victim_uncorrectable gc_victim_uncorrectable;
  ppl_test_gc_program_fail gc_program_fail;
  ppl_test_gc_host_reserve gc_host_reserve;
  ppl_test_event_counters event_counters;
  ppl_test_event_counters_wrap event_counters_wrap;
  ppl_test_health_test_aged health_test_aged;
  ppl_test_admission_saturate_gc admission_saturate_gc;
  ppl_test_dump_energy_8mib dump_energy_8mib;
  ppl_test_log_rewrite_back_to_back log_rewrite_back_to_back;
  ppl_test_log_rewrite_limit log_rewrite_limit;
  ppl_test_anchor_rollover anchor_rollover;
  ppl_test_log_reclaim log_reclaim;
  ppl_test_log_hold log_hold;
  ppl_test_log_rewrite_limit_shutdown log_rewrite_limit_shutdown;
  ppl_test_trim_range_dropped_early trim_range_dropped_early;
  ppl_test_writes_from_different_ids writes_from_different_ids;
  ppl_test_full_beat_writes full_beat_writes;
  ppl_test_retirement_before_write_response retirement_before_write_response;
  ppl_test_relocation_reused_ppa relocation_reused_ppa;
  ppl_test_last_stripe_empty_superblock last_stripe_empty_superblock;
  ppl_test_summary_earlier_dump_reset summary_earlier_dump_reset;
  ppl_test_discarded_page_later_mount discarded_page_later_mount;
  ppl_test_log_space_gc_relocations log_space_gc_relocations;
  ppl_test_log_space_stops log_space_stops;
  ppl_test_discarded_pages_remount discarded_pages_remount;
  ppl_test_log_rewrite_limit_mount log_rewrite_limit_mount;
  ppl_test_snapshot_collisions snapshot_collisions;
  ppl_test_powercut powercut;
  ppl_test_gc_host_rewrite_cut gc_host_rewrite_cut;
  ppl_test_trim_buffered_cut trim_buffered_cut;
  ppl_test_steady_state_op7 steady_state_op7;
  ppl_test_gc_uncorrectable_cut gc_uncorrectable_cut;
  ppl_test_dump_program_fail dump_program_fail;
  ppl_test_dump_program_fail_phase1 dump_program_fail_phase1;
  ppl_test_dump_log_fail dump_log_fail;
  ppl_test_cut_during_health_test cut_during_health_test;
  ppl_test_trim_long_power_fail trim_long_power_fail;
  ppl_test_log_rewrite_window log_rewrite_window;
  ppl_test_dram_error_shutdown dram_error_shutdown;
  ppl_test_close_pending_commit close_pending_commit;
  ppl_test_anchor_rollover_cut anchor_rollover_cut;
  ppl_test_two_cuts_summary_skipped two_cuts_summary_skipped;
  ppl_test_remount_unclean_reset remount_unclean_reset;
  ppl_test_log_space_single_records log_space_single_records;
  ppl_test_replay_rate_partial replay_rate_partial;
  ppl_test_admission_change admission_change;
  ppl_test_log_space_stop_run log_space_stop_run;
  ppl_test_log_space_snapshot_stops log_space_snapshot_stops;
  ppl_test_log_space_trim_span log_space_trim_span;
  ppl_test_log_space_snapshot_in_flight log_space_snapshot_in_flight;
  ppl_test_log_space_first_round log_space_first_round;
  ppl_test_log_space_summary_edge log_space_summary_edge;
  ppl_test_log_space_anchor_cut log_space_anchor_cut;
  ppl_test_log_space_window log_space_window;
  ppl_test_log_space_rewrite_behind_start log_space_rewrite_behind_start;
  ppl_test_remount_lookahead_discarded_pages remount_lookahead_discarded_pages;
  ppl_test_log_space_two_resets_after_bad_die log_space_two_resets_after_bad_die;
  ppl_test_log_space_stop_after_failed_snapshot log_space_stop_after_failed_snapshot;
  ppl_test_log_space_held_page_channel_order log_space_held_page_channel_order;
  ppl_test_dump_stripe_debt dump_stripe_debt;
  ppl_test_dump_erase_stop dump_erase_stop;

  ppl_test_format_log_write_error format_log_write_error;
  ppl_test_format_while_fatal format_while_fatal;
  ppl_test_mount_fill_error mount_fill_error;
  ppl_test_gc_failed_die gc_failed_die;

  ppl_test_map_error_install map_error_install;
  ppl_test_map_error_commit map_error_commit;
  ppl_test_map_error_trim map_error_trim;
  ppl_test_map_error_snapshot map_error_snapshot;
  ppl_test_map_error_refused map_error_refused;
  ppl_test_map_error_refused_written map_error_refused_written;
  ppl_test_map_error_read_refused map_error_read_refused;
  ppl_test_map_error_refused_acked map_error_refused_acked;
  ppl_test_map_error_refused_acked_written map_error_refused_acked_written;

  case (name)
    "top_smoke": begin
      smoke = new(env);
      return smoke;
    end
    "top_write_read_random": begin
      write_read_random = new(env);
      return write_read_random;
    end
    "top_lpa_collisions": begin
      lpa_collisions = new(env);
      return lpa_collisions;
    end
    "top_read_hit_backpressure": begin
      read_hit_backpressure = new(env);
      return read_hit_backpressure;
    end
    "top_trim_buffered": begin
      trim_buffered = new(env);
      return trim_buffered;
    end
    "top_trim_long": begin
      trim_long = new(env);
      return trim_long;
    end
    "top_trim_open_superblock": begin
      trim_open_superblock = new(env);
      return trim_open_superblock;
    end
    "top_program_fail": begin
      program_fail = new(env);
      return program_fail;
    end
    "top_erase_fail": begin
      erase_fail = new(env);
      return erase_fail;
    end
    "top_freed_superblock_reuse": begin
      freed_superblock_reuse = new(env);
      return freed_superblock_reuse;
    end
    "top_dram_error": begin
      dram_error = new(env);
      return dram_error;
    end
    "top_error_status": begin
      error_status = new(env);
      return error_status;
    end
    "top_slot_take": begin
      slot_take = new(env);
      return slot_take;
    end
    "top_debt_log_page": begin
      debt_log_page = new(env);
      return debt_log_page;
    end
    "top_reset_mid_traffic": begin
      reset_mid_traffic = new(env);
      return reset_mid_traffic;
    end
    "top_first_cycle_after_reset": begin
      first_cycle_after_reset = new(env);
      return first_cycle_after_reset;
    end
    "top_energy_estimate": begin
      energy_estimate = new(env);
      return energy_estimate;
    end
    "top_registers": begin
      registers = new(env);
      return registers;
    end
    "top_read_uncorrectable": begin
      read_uncorrectable = new(env);
      return read_uncorrectable;
    end
    "top_completion_backpressure": begin
      completion_backpressure = new(env);
      return completion_backpressure;
    end
    "top_slot_ownership": begin
      slot_ownership = new(env);
      return slot_ownership;
    end
    "top_power_fail_filter": begin
      power_fail_filter = new(env);
      return power_fail_filter;
    end
    "top_gc_victim_choice": begin
      gc_victim_choice = new(env);
      return gc_victim_choice;
    end
    "top_gc_relocation_race": begin
      gc_relocation_race = new(env);
      return gc_relocation_race;
    end
    "top_idle_partial_stripe_gc": begin
      idle_partial_stripe_gc = new(env);
      return idle_partial_stripe_gc;
    end
    "top_gc_victim_uncorrectable": begin
      gc_victim_uncorrectable = new(env);
      return gc_victim_uncorrectable;
    end
    "top_gc_program_fail": begin
      gc_program_fail = new(env);
      return gc_program_fail;
    end
    "top_gc_host_reserve": begin
      gc_host_reserve = new(env);
      return gc_host_reserve;
    end
    "top_event_counters": begin
      event_counters = new(env);
      return event_counters;
    end
    "top_event_counters_wrap": begin
      event_counters_wrap = new(env);
      return event_counters_wrap;
    end
    "top_health_test_aged": begin
      health_test_aged = new(env);
      return health_test_aged;
    end
    "top_admission_saturate_gc": begin
      admission_saturate_gc = new(env);
      return admission_saturate_gc;
    end
    "top_dump_energy_8mib": begin
      dump_energy_8mib = new(env);
      return dump_energy_8mib;
    end
    "top_log_rewrite_back_to_back": begin
      log_rewrite_back_to_back = new(env);
      return log_rewrite_back_to_back;
    end
    "top_log_rewrite_limit": begin
      log_rewrite_limit = new(env);
      return log_rewrite_limit;
    end
    "top_anchor_rollover": begin
      anchor_rollover = new(env);
      return anchor_rollover;
    end
    "top_log_reclaim": begin
      log_reclaim = new(env);
      return log_reclaim;
    end
    "top_log_hold": begin
      log_hold = new(env);
      return log_hold;
    end
    "top_snapshot_collisions": begin
      snapshot_collisions = new(env);
      return snapshot_collisions;
    end
    "top_log_rewrite_limit_shutdown": begin
      log_rewrite_limit_shutdown = new(env);
      return log_rewrite_limit_shutdown;
    end
    "top_powercut": begin
      powercut = new(env);
      return powercut;
    end
    "top_trim_range_dropped_early": begin
      trim_range_dropped_early = new(env);
      return trim_range_dropped_early;
    end
    "top_writes_from_different_ids": begin
      writes_from_different_ids = new(env);
      return writes_from_different_ids;
    end
    "top_full_beat_writes": begin
      full_beat_writes = new(env);
      return full_beat_writes;
    end
    "top_retirement_before_write_response": begin
      retirement_before_write_response = new(env);
      return retirement_before_write_response;
    end
    "top_relocation_reused_ppa": begin
      relocation_reused_ppa = new(env);
      return relocation_reused_ppa;
    end
    "top_last_stripe_empty_superblock": begin
      last_stripe_empty_superblock = new(env);
      return last_stripe_empty_superblock;
    end
    "top_summary_earlier_dump_reset": begin
      summary_earlier_dump_reset = new(env);
      return summary_earlier_dump_reset;
    end
    "top_gc_host_rewrite_cut": begin
      gc_host_rewrite_cut = new(env);
      return gc_host_rewrite_cut;
    end
    "top_trim_buffered_cut": begin
      trim_buffered_cut = new(env);
      return trim_buffered_cut;
    end
    "top_steady_state_op7", "top_steady_state_mid", "top_steady_state_short", "top_steady_state_short_trim": begin
      steady_state_op7 = new(env);
      return steady_state_op7;
    end
    "top_gc_uncorrectable_cut": begin
      gc_uncorrectable_cut = new(env);
      return gc_uncorrectable_cut;
    end
    "top_dump_program_fail": begin
      dump_program_fail = new(env);
      return dump_program_fail;
    end
    "top_dump_program_fail_phase1": begin
      dump_program_fail_phase1 = new(env);
      return dump_program_fail_phase1;
    end
    "top_dump_log_fail": begin
      dump_log_fail = new(env);
      return dump_log_fail;
    end
    "top_cut_during_health_test": begin
      cut_during_health_test = new(env);
      return cut_during_health_test;
    end
    "top_trim_long_power_fail": begin
      trim_long_power_fail = new(env);
      return trim_long_power_fail;
    end
    "top_log_rewrite_window": begin
      log_rewrite_window = new(env);
      return log_rewrite_window;
    end
    "top_dram_error_shutdown": begin
      dram_error_shutdown = new(env);
      return dram_error_shutdown;
    end
    "top_close_pending_commit": begin
      close_pending_commit = new(env);
      return close_pending_commit;
    end
    "top_anchor_rollover_cut": begin
      anchor_rollover_cut = new(env);
      return anchor_rollover_cut;
    end
    "top_two_cuts_summary_skipped": begin
      two_cuts_summary_skipped = new(env);
      return two_cuts_summary_skipped;
    end
    "top_remount_unclean_reset": begin
      remount_unclean_reset = new(env);
      return remount_unclean_reset;
    end
    "top_log_space_single_records": begin
      log_space_single_records = new(env);
      return log_space_single_records;
    end
    "top_replay_rate_partial": begin
      replay_rate_partial = new(env);
      return replay_rate_partial;
    end
    "top_discarded_page_later_mount": begin
      discarded_page_later_mount = new(env);
      return discarded_page_later_mount;
    end
    "top_log_space_gc_relocations": begin
      log_space_gc_relocations = new(env);
      return log_space_gc_relocations;
    end
    "top_log_space_stops": begin
      log_space_stops = new(env);
      return log_space_stops;
    end
    "top_discarded_pages_remount": begin
      discarded_pages_remount = new(env);
      return discarded_pages_remount;
    end
    "top_log_space_rewrite_behind_start": begin
      log_space_rewrite_behind_start = new(env);
      return log_space_rewrite_behind_start;
    end
    "top_remount_lookahead_discarded_pages": begin
      remount_lookahead_discarded_pages = new(env);
      return remount_lookahead_discarded_pages;
    end
    "top_log_space_two_resets_after_bad_die": begin
      log_space_two_resets_after_bad_die = new(env);
      return log_space_two_resets_after_bad_die;
    end
    "top_log_space_stop_after_failed_snapshot": begin
      log_space_stop_after_failed_snapshot = new(env);
      return log_space_stop_after_failed_snapshot;
    end
    "top_log_space_held_page_channel_order": begin
      log_space_held_page_channel_order = new(env);
      return log_space_held_page_channel_order;
    end
    "top_log_rewrite_limit_mount": begin
      log_rewrite_limit_mount = new(env);
      return log_rewrite_limit_mount;
    end
    "top_admission_headroom_change", "top_admission_cost_change", "top_admission_health_test": begin
      admission_change = new(env);
      return admission_change;
    end
    "top_log_space_stop_run": begin
      log_space_stop_run = new(env);
      return log_space_stop_run;
    end
    "top_log_space_snapshot_stops": begin
      log_space_snapshot_stops = new(env);
      return log_space_snapshot_stops;
    end
    "top_log_space_trim_span": begin
      log_space_trim_span = new(env);
      return log_space_trim_span;
    end
    "top_log_space_snapshot_in_flight": begin
      log_space_snapshot_in_flight = new(env);
      return log_space_snapshot_in_flight;
    end
    "top_log_space_first_round": begin
      log_space_first_round = new(env);
      return log_space_first_round;
    end
    "top_log_space_summary_edge": begin
      log_space_summary_edge = new(env);
      return log_space_summary_edge;
    end
    "top_log_space_anchor_cut": begin
      log_space_anchor_cut = new(env);
      return log_space_anchor_cut;
    end
    "top_log_space_window": begin
      log_space_window = new(env);
      return log_space_window;
    end
    "top_dump_stripe_debt": begin
      dump_stripe_debt = new(env);
      return dump_stripe_debt;
    end
    "top_dump_erase_stop": begin
      dump_erase_stop = new(env);
      return dump_erase_stop;
    end
    "top_format_log_write_error": begin
      format_log_write_error = new(env);
      return format_log_write_error;
    end
    "top_format_while_fatal": begin
      format_while_fatal = new(env);
      return format_while_fatal;
    end
    "top_mount_fill_error": begin
      mount_fill_error = new(env);
      return mount_fill_error;
    end
    "top_map_error_install": begin
      map_error_install = new(env);
      return map_error_install;
    end
    "top_map_error_commit": begin
      map_error_commit = new(env);
      return map_error_commit;
    end
    "top_map_error_trim": begin
      map_error_trim = new(env);
      return map_error_trim;
    end
    "top_map_error_snapshot": begin
      map_error_snapshot = new(env);
      return map_error_snapshot;
    end
    "top_map_error_refused": begin
      map_error_refused = new(env);
      return map_error_refused;
    end
    "top_map_error_refused_written": begin
      map_error_refused_written = new(env);
      return map_error_refused_written;
    end
    "top_map_error_read_refused": begin
      map_error_read_refused = new(env);
      return map_error_read_refused;
    end
    "top_map_error_refused_acked": begin
      map_error_refused_acked = new(env);
      return map_error_refused_acked;
    end
    "top_map_error_refused_acked_written": begin
      map_error_refused_acked_written = new(env);
      return map_error_refused_acked_written;
    end
    "top_gc_failed_die", "top_gc_failed_die_long": begin
      gc_failed_die = new(env);
      return gc_failed_die;
    end

    default: return null;
  endcase
endfunction
