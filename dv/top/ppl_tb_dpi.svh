// logical model
import "DPI-C" function int ppl_model_init(
  input int lpas,
  input int slots,
  input int host_streams,
  input int superblocks,
  input int dies,
  input int tlc_pages,
  input int slc_pages,
  input int segment_entries
);
import "DPI-C" function void ppl_model_set_mounted(input int mounted);
import "DPI-C" function void ppl_model_set_window(input int cycles);
import "DPI-C" function void ppl_model_power_fail(input longint cycle);
import "DPI-C" function void ppl_model_fatal(input longint cycle);
import "DPI-C" function void ppl_model_dut_reset(
  input longint cycle,
  input int clean
);
import "DPI-C" function int ppl_model_command(
  input longint cycle,
  input bit [127:0] desc,
  input longint token
);
import "DPI-C" function int ppl_model_completion(
  input longint cycle,
  input longint unsigned cpl,
  input longint token_seen
);
import "DPI-C" function void ppl_model_allow_media_error(input int lpa);
import "DPI-C" function int ppl_model_outstanding();
import "DPI-C" function int ppl_model_cmd_busy(input int cmd_id);
import "DPI-C" function int ppl_model_cmd_opcode(input int cmd_id);
import "DPI-C" function int ppl_model_cmd_lpa(input int cmd_id);
import "DPI-C" function int unsigned ppl_model_cmd_operand(input int cmd_id);
import "DPI-C" function int ppl_model_slot_owner(input int slot);
import "DPI-C" function longint ppl_model_slot_token(input int slot);
import "DPI-C" function int ppl_model_slot_lpa(input int slot);
import "DPI-C" function int ppl_model_block_slots();
import "DPI-C" function int ppl_model_candidate_count(input int lpa);
import "DPI-C" function longint ppl_model_candidate(
  input int lpa,
  input int index
);
import "DPI-C" function int ppl_model_content_ok(
  input int lpa,
  input longint token
);
import "DPI-C" function int ppl_model_lpa_busy(input int lpa);
import "DPI-C" function void ppl_model_observe(
  input int lpa,
  input longint token
);
import "DPI-C" function void ppl_model_note_set(
  input string  key,
  input longint value
);
import "DPI-C" function longint ppl_model_note(input string key);
import "DPI-C" function int ppl_model_save(input string path);
import "DPI-C" function int ppl_model_load(input string path);
import "DPI-C" function int ppl_model_errors();
import "DPI-C" function string ppl_model_message();

// placement scan
import "DPI-C" function void ppl_model_scan_begin();
import "DPI-C" function int ppl_model_scan_entry(
  input int lpa,
  input int unsigned entry,
  input int unit_state,
  input int spare_valid,
  input int spare_lpa,
  input longint token
);
import "DPI-C" function int ppl_model_scan_end();
import "DPI-C" function int unsigned ppl_model_scan_valid_count(input int sb);
import "DPI-C" function int ppl_model_scan_tags();

// log pages
import "DPI-C" function void ppl_log_reset(
  input int lpas,
  input int segment_entries,
  input int superblocks,
  input int positions
);
import "DPI-C" function void ppl_log_page_begin(input int position);
import "DPI-C" function void ppl_log_page_beat(
  input int beat,
  input bit [255:0] data
);
import "DPI-C" function int ppl_log_page_end();
import "DPI-C" function int ppl_log_page_count();
import "DPI-C" function int ppl_log_replay(
  input int unsigned start_page_no,
  input int start_position,
  input int window,
  input int from_format
);
import "DPI-C" function int unsigned ppl_log_last_page_no();
import "DPI-C" function int unsigned ppl_log_rule_start(input int unsigned replay_start_page_no);
import "DPI-C" function int ppl_log_segments_unsnapped();
import "DPI-C" function longint ppl_log_last_seq();
import "DPI-C" function int ppl_log_deltas();
import "DPI-C" function int ppl_log_records();
import "DPI-C" function int ppl_log_segment_pages();
import "DPI-C" function int ppl_log_log_pages();
import "DPI-C" function int ppl_log_fewest_records();
import "DPI-C" function int ppl_log_most_records();
import "DPI-C" function int ppl_log_applied_pages();
import "DPI-C" function int ppl_log_applied_records(input int index);
import "DPI-C" function int unsigned ppl_log_max_mount();
import "DPI-C" function int unsigned ppl_log_max_mount_read();
import "DPI-C" function int ppl_log_counts_from_summary();
import "DPI-C" function int unsigned ppl_log_entry(input int lpa);
import "DPI-C" function int unsigned ppl_log_valid_count(input int sb);
import "DPI-C" function int ppl_log_history_errors();
import "DPI-C" function int ppl_log_rejected();
import "DPI-C" function int ppl_log_position_of(input int unsigned page_no);
import "DPI-C" function int ppl_log_summary_seen();
import "DPI-C" function int unsigned ppl_log_summary_page_no();
import "DPI-C" function int ppl_log_summary_state(input int sb);
import "DPI-C" function int unsigned ppl_log_summary_valid(input int sb);
import "DPI-C" function int ppl_log_load_file(
  input string path,
  input int log_sb_first,
  input int log_sb_count,
  input int slc_pages
);
import "DPI-C" function int ppl_log_anchor_found();
import "DPI-C" function int ppl_log_anchor(input bit [511:0] words);
import "DPI-C" function int unsigned ppl_log_anchor_start_page_no();
import "DPI-C" function longint ppl_log_anchor_number();
import "DPI-C" function int ppl_log_anchor_masks(
  input bit [511:0] words,
  input int log_sbs
);
import "DPI-C" function longint unsigned ppl_log_anchor_mask(input int index);
import "DPI-C" function int unsigned ppl_log_anchor_mount();
import "DPI-C" function int unsigned ppl_log_anchor_start_sb();
import "DPI-C" function int unsigned ppl_log_anchor_start_page();
import "DPI-C" function int unsigned ppl_log_anchor_start_die();
import "DPI-C" function int ppl_log_anchor_start_position(
  input int log_sb_first,
  input int slc_pages,
  input int dies
);
import "DPI-C" function string ppl_log_message();

// energy
import "DPI-C" function real ppl_energy_reg_joules(
  input int unsigned cap_q32,
  input int unsigned lsb_q32,
  input int vmin_code,
  input int code
);
import "DPI-C" function longint unsigned ppl_energy_units(
  input int unsigned cap_q32,
  input int unsigned lsb_q32,
  input int vmin_code,
  input int code
);
import "DPI-C" function int ppl_energy_check(
  input longint unsigned estimate,
  input int unsigned cap_q32,
  input int unsigned lsb_q32,
  input int vmin_code,
  input int code
);
import "DPI-C" function longint unsigned ppl_nrg_ceiling(
  input longint unsigned estimate,
  input int unsigned headroom
);
import "DPI-C" function longint unsigned ppl_nrg_fixed_debt(
  input int unsigned tlc_prog,
  input int unsigned slc_prog,
  input int unsigned log_page,
  input int unsigned fixed
);
import "DPI-C" function longint unsigned ppl_nrg_write_cost(
  input int unsigned tlc_prog,
  input int unsigned slc_prog,
  input int unsigned log_page,
  input int unsigned buffered,
  input int unsigned records
);
import "DPI-C" function int ppl_nrg_admits(
  input longint unsigned debt,
  input longint unsigned cost,
  input longint unsigned ceiling
);
import "DPI-C" function real ppl_energy_error(
  input longint unsigned estimate,
  input int unsigned cap_q32,
  input int unsigned lsb_q32,
  input int vmin_code,
  input int code
);

// replayed records and the GC score
import "DPI-C" function longint ppl_log_first_delta_into(
  input int sb,
  input int page,
  input int die
);
import "DPI-C" function longint ppl_log_last_record_before(
  input longint seq,
  input int deltas_only
);
import "DPI-C" function longint ppl_log_first_remap_after(input longint seq);
import "DPI-C" function longint ppl_log_last_trim_seq();
import "DPI-C" function int ppl_log_sb_erase_count(input int sb);
import "DPI-C" function longint unsigned ppl_log_sb_bad_dies(input int sb);
import "DPI-C" function int ppl_gc_compare(
  input longint age_a,
  input int unsigned valid_a,
  input int unsigned capacity_a,
  input longint age_b,
  input int unsigned valid_b,
  input int unsigned capacity_b
);
import "DPI-C" function real ppl_energy_joules(
  input real cap_farads,
  input real lsb_volts,
  input int vmin_code,
  input int code
);
import "DPI-C" function real ppl_cap_measured(
  input real current_amps,
  input real seconds,
  input real volts_high,
  input real volts_low
);
import "DPI-C" function int ppl_log_sb_open(input int sb);
import "DPI-C" function int ppl_log_sb_retired(input int sb);
import "DPI-C" function int ppl_log_dump_sb();
