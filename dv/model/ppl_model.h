#ifndef PPL_MODEL_H
#define PPL_MODEL_H

#include <stdint.h>

/*
 * every function here is imported over DPI-C, so arguments stay within int,
 * unsigned, long long, const char * and bit vectors as arrays of 32-bit words,
 * least significant first
 */

#ifdef __cplusplus
extern "C" {
#endif

/* completion statuses */
enum {
  PPL_ST_OK = 0,
  PPL_ST_BAD_OPCODE = 1,
  PPL_ST_LPA_RANGE = 2,
  PPL_ST_BAD_SLOT = 3,
  PPL_ST_BAD_FIELD = 4,
  PPL_ST_NOT_MOUNTED = 5,
  PPL_ST_POWER_FAIL = 6,
  PPL_ST_MEDIA_ERROR = 7,
  PPL_ST_FATAL = 8
};

/* host opcodes */
enum { PPL_OP_WRITE = 1, PPL_OP_READ = 2, PPL_OP_TRIM = 3 };

/* completion kinds */
enum { PPL_CPL_HOST = 0, PPL_CPL_RELEASE = 1 };

/* slot owners */
enum { PPL_SLOT_HOST = 0, PPL_SLOT_BLOCK = 1, PPL_SLOT_UNKNOWN = 2 };

/* state of a flash unit as seen by the map scan */
enum {
  PPL_UNIT_PROGRAMMED = 0,
  PPL_UNIT_ERASED = 1,
  PPL_UNIT_UNREADABLE = 2,
  PPL_UNIT_MISSING = 3
};

/* energy check results */
enum { PPL_NRG_OK = 0, PPL_NRG_ABOVE = 1, PPL_NRG_LOW = 2 };

/* log page results */
enum {
  PPL_PAGE_LOG = 0,
  PPL_PAGE_ERASED = 1,
  PPL_PAGE_BAD_MAGIC = 2,
  PPL_PAGE_BAD_CRC = 3,
  PPL_PAGE_OTHER = 4
};

/* logical model: setup and block state */
int ppl_model_init(int lpas, int slots, int host_streams, int superblocks, int dies,
                   int tlc_pages, int slc_pages, int segment_entries);
void ppl_model_set_mounted(int mounted);
void ppl_model_set_window(int cycles);
void ppl_model_power_fail(long long cycle);
void ppl_model_fatal(long long cycle);
void ppl_model_dut_reset(long long cycle, int clean);

/* logical model: host traffic */
int ppl_model_command(long long cycle, const uint32_t *desc, long long token);
int ppl_model_completion(long long cycle, unsigned long long cpl, long long token_seen);
void ppl_model_allow_media_error(int lpa);

/* logical model: queries */
int ppl_model_outstanding(void);
int ppl_model_cmd_busy(int cmd_id);
int ppl_model_cmd_opcode(int cmd_id);
int ppl_model_cmd_lpa(int cmd_id);
unsigned ppl_model_cmd_operand(int cmd_id);
int ppl_model_slot_owner(int slot);
long long ppl_model_slot_token(int slot);
int ppl_model_slot_lpa(int slot);
int ppl_model_block_slots(void);
int ppl_model_candidate_count(int lpa);
long long ppl_model_candidate(int lpa, int index);
int ppl_model_content_ok(int lpa, long long token);
int ppl_model_lpa_busy(int lpa);
void ppl_model_observe(int lpa, long long token);
void ppl_model_note_set(const char *key, long long value);
long long ppl_model_note(const char *key);
int ppl_model_save(const char *path);
int ppl_model_load(const char *path);
int ppl_model_errors(void);
const char *ppl_model_message(void);

/* physical placement of the block's own map */
void ppl_model_scan_begin(void);
int ppl_model_scan_entry(int lpa, unsigned entry, int unit_state, int spare_valid,
                         int spare_lpa, long long token);
int ppl_model_scan_end(void);
unsigned ppl_model_scan_valid_count(int sb);
int ppl_model_scan_tags(void);

/* log pages, replay and the independent map */
void ppl_log_reset(int lpas, int segment_entries, int superblocks, int positions);
void ppl_log_page_begin(int position);
void ppl_log_page_beat(int beat, const uint32_t *data);
int ppl_log_page_end(void);
int ppl_log_page_count(void);
int ppl_log_replay(unsigned start_page_no, int start_position, int window, int from_format);
unsigned ppl_log_last_page_no(void);
unsigned ppl_log_rule_start(unsigned replay_start_page_no);
int ppl_log_segments_unsnapped(void);
int ppl_log_deltas(void);
int ppl_log_records(void);
int ppl_log_segment_pages(void);
int ppl_log_log_pages(void);
int ppl_log_fewest_records(void);
int ppl_log_most_records(void);
int ppl_log_applied_pages(void);
int ppl_log_applied_records(int index);
unsigned ppl_log_max_mount(void);
unsigned ppl_log_max_mount_read(void);
int ppl_log_counts_from_summary(void);
long long ppl_log_last_seq(void);
unsigned ppl_log_entry(int lpa);
unsigned ppl_log_valid_count(int sb);
int ppl_log_history_errors(void);
int ppl_log_rejected(void);
int ppl_log_position_of(unsigned page_no);
int ppl_log_summary_seen(void);
unsigned ppl_log_summary_page_no(void);
unsigned ppl_log_summary_valid(int sb);
int ppl_log_summary_state(int sb);
int ppl_log_sb_erase_count(int sb);
unsigned long long ppl_log_sb_bad_dies(int sb);
int ppl_log_load_file(const char *path, int log_sb_first, int log_sb_count, int slc_pages);
int ppl_log_anchor_found(void);
int ppl_log_sb_open(int sb);
int ppl_log_sb_retired(int sb);
int ppl_log_dump_sb(void);
int ppl_log_anchor(const uint32_t *words);
unsigned ppl_log_anchor_start_page_no(void);
long long ppl_log_anchor_number(void);
int ppl_log_anchor_masks(const uint32_t *words, int log_sbs);
unsigned long long ppl_log_anchor_mask(int index);
unsigned ppl_log_anchor_mount(void);
unsigned ppl_log_anchor_start_sb(void);
unsigned ppl_log_anchor_start_page(void);
unsigned ppl_log_anchor_start_die(void);
int ppl_log_anchor_start_position(int log_sb_first, int slc_pages, int dies);
const char *ppl_log_message(void);

/* records of the replayed log, for the ages of superblocks */
long long ppl_log_first_delta_into(int sb, int page, int die);
long long ppl_log_last_record_before(long long seq, int deltas_only);
long long ppl_log_first_remap_after(long long seq);
long long ppl_log_last_trim_seq(void);

/* GC: 1 when the score of a is above that of b, 0 when equal, -1 when below */
int ppl_gc_compare(long long age_a, unsigned valid_a, unsigned capacity_a, long long age_b,
                   unsigned valid_b, unsigned capacity_b);

/* CRC-32C (Castagnoli, reflected, init and final xor all ones) */
unsigned ppl_crc32c(const unsigned char *data, unsigned long length);
unsigned ppl_crc32c_update(unsigned crc, const unsigned char *data, unsigned long length);

/* energy */
double ppl_energy_joules(double cap_farads, double lsb_volts, int vmin_code, int code);
double ppl_energy_reg_joules(unsigned cap_q32, unsigned lsb_q32, int vmin_code, int code);
unsigned long long ppl_energy_units(unsigned cap_q32, unsigned lsb_q32, int vmin_code, int code);
int ppl_energy_check(unsigned long long estimate, unsigned cap_q32, unsigned lsb_q32,
                     int vmin_code, int code);
double ppl_energy_error(unsigned long long estimate, unsigned cap_q32, unsigned lsb_q32,
                        int vmin_code, int code);
double ppl_cap_measured(double current_amps, double seconds, double volts_high,
                        double volts_low);
unsigned long long ppl_nrg_ceiling(unsigned long long estimate, unsigned headroom);
unsigned long long ppl_nrg_fixed_debt(unsigned tlc_prog, unsigned slc_prog, unsigned log_page,
                                      unsigned fixed);
unsigned long long ppl_nrg_write_cost(unsigned tlc_prog, unsigned slc_prog, unsigned log_page,
                                      unsigned buffered, unsigned records);
int ppl_nrg_admits(unsigned long long debt, unsigned long long cost, unsigned long long ceiling);

#ifdef __cplusplus
}
#endif

#endif
