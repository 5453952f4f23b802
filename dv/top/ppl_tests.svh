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
  ppl_test_reset_mid_traffic reset_mid_traffic;
  ppl_test_first_cycle_after_reset first_cycle_after_reset;
  ppl_test_energy_estimate energy_estimate;
  ppl_test_registers registers;
  ppl_test_read_uncorrectable read_uncorrectable;
  ppl_test_completion_backpressure completion_backpressure;
  ppl_test_slot_ownership slot_ownership;
  ppl_test_power_fail_filter power_fail_filter;
  ppl_test_powercut powercut;
  ppl_test_gc_host_rewrite_cut gc_host_rewrite_cut;
  ppl_test_trim_buffered_cut trim_buffered_cut;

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
    "top_powercut": begin
      powercut = new(env);
      return powercut;
    end
    "top_gc_host_rewrite_cut": begin
      gc_host_rewrite_cut = new(env);
      return gc_host_rewrite_cut;
    end
    "top_trim_buffered_cut": begin
      trim_buffered_cut = new(env);
      return trim_buffered_cut;
    end
    default: return null;
  endcase
endfunction
