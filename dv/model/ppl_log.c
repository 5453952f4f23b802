#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ppl_model.h"

#define PAGE_BYTES 65536
#define BEAT_BYTES 32
#define TRAILER_OFFSET (PAGE_BYTES - 64)
#define CRC_OFFSET (PAGE_BYTES - 4)
#define RECORD_BYTES 16
#define UNIT_BEATS 128
#define PAGE_MAGIC 0x474c5050u
#define ANCHOR_BYTES 64
#define ANCHOR_MASKS_MAX 7
#define ENTRY_UNMAPPED 0xffffffffu
#define ENTRY_TAG_BIT 0x80000000u
#define PPA_SB_SHIFT 21

enum { PG_LOG = 1, PG_SUMMARY = 2, PG_COMMIT = 3, PG_ANCHOR = 4 };
enum { REC_PAD = 0, REC_MAP_DELTA = 1, REC_SB_OPEN = 2, REC_SB_ERASED = 3, REC_DIE_BAD = 4,
       REC_DUMP_RESERVED = 5, REC_SB_RETIRED = 6 };
enum { FLAG_SEGMENT = 1 };

typedef struct {
  int position;
  unsigned type;
  unsigned flags;
  unsigned mount;
  unsigned page_no;
  unsigned long long first_seq;
  unsigned record_count;
  unsigned segment;
  unsigned long long snapshot_seq;
  unsigned char *data;
} page_t;

typedef struct {
  int open;
  int retired;
  unsigned stream;
  unsigned mode;
  unsigned erase_count;
  unsigned long long bad_dies;
} sb_info_t;

/* one entry of the newest summary page applied */
typedef struct {
  unsigned valid_count;
  unsigned erase_count;
  unsigned stream;
  unsigned slc;
  unsigned state;
  unsigned long long bad_dies;
} summary_t;

typedef struct {
  int lpas;
  int segment_entries;
  int superblocks;
  int positions;

  unsigned char current[PAGE_BYTES];
  int current_position;

  page_t *pages;
  int page_count;
  int page_cap;

  unsigned *map;
  int *snapshot_seen;
  unsigned long long *snapshot_seq;
  unsigned *snapshot_page_no;
  sb_info_t *sb;
  summary_t *summary;
  unsigned summary_page_no;
  int summary_seen;
  unsigned *valid;
  int dump_sb;
  unsigned last_page_no;
  unsigned long long last_seq;
  int history_errors;
  int rejected;

  int *applied;
  int applied_count;

  unsigned anchor_start_page_no;
  unsigned long long anchor_number;
  unsigned anchor_mount;
  unsigned anchor_start_sb;
  unsigned anchor_start_page;
  unsigned anchor_start_die;
  int anchor_found;
  unsigned long long anchor_masks[ANCHOR_MASKS_MAX];
  int anchor_mask_count;

  /* what the last replay applied */
  int deltas;
  int records;
  int segment_pages;
  int log_pages;
  int fewest_records;
  int most_records;
  unsigned max_mount;
  unsigned last_type;
  unsigned last_mount;
  unsigned summary_mount;
  int commit_summary_written;
  unsigned commit_summary_page_no;

  char message[512];
} log_t;

static log_t *lg;

static void note(const char *format, ...)
{
  va_list args;
  va_start(args, format);
  vsnprintf(lg->message, sizeof(lg->message), format, args);
  va_end(args);
}

static unsigned read16(const unsigned char *p) { return (unsigned)p[0] | ((unsigned)p[1] << 8); }

static unsigned read32(const unsigned char *p)
{
  return (unsigned)p[0] | ((unsigned)p[1] << 8) | ((unsigned)p[2] << 16) |
         ((unsigned)p[3] << 24);
}

static unsigned long long read64(const unsigned char *p)
{
  return (unsigned long long)read32(p) | ((unsigned long long)read32(p + 4) << 32);
}

static void log_free(void)
{
  int i;
  if (!lg) {
    return;
  }
  for (i = 0; i < lg->page_count; i++) {
    free(lg->pages[i].data);
  }
  free(lg->pages);
  free(lg->map);
  free(lg->snapshot_seen);
  free(lg->snapshot_seq);
  free(lg->snapshot_page_no);
  free(lg->sb);
  free(lg->summary);
  free(lg->valid);
  free(lg->applied);
  free(lg);
  lg = NULL;
}

void ppl_log_reset(int lpas, int segment_entries, int superblocks, int positions)
{
  int segments = (lpas + segment_entries - 1) / segment_entries;
  log_free();
  lg = (log_t *)calloc(1, sizeof(log_t));
  lg->lpas = lpas;
  lg->segment_entries = segment_entries;
  lg->superblocks = superblocks;
  lg->positions = positions;
  lg->map = (unsigned *)malloc((size_t)lpas * sizeof(unsigned));
  lg->snapshot_seen = (int *)calloc((size_t)segments, sizeof(int));
  lg->snapshot_seq = (unsigned long long *)calloc((size_t)segments, sizeof(unsigned long long));
  lg->snapshot_page_no = (unsigned *)calloc((size_t)segments, sizeof(unsigned));
  lg->sb = (sb_info_t *)calloc((size_t)superblocks, sizeof(sb_info_t));
  lg->summary = (summary_t *)calloc((size_t)superblocks, sizeof(summary_t));
  lg->valid = (unsigned *)calloc((size_t)superblocks, sizeof(unsigned));
  memset(lg->map, 0xff, (size_t)lpas * sizeof(unsigned));
  lg->dump_sb = -1;
}

/* page intake */

void ppl_log_page_begin(int position)
{
  lg->current_position = position;
  memset(lg->current, 0, sizeof(lg->current));
}

void ppl_log_page_beat(int beat, const uint32_t *data)
{
  int word;
  unsigned char *p;
  if (beat < 0 || beat >= PAGE_BYTES / BEAT_BYTES) {
    return;
  }
  p = lg->current + beat * BEAT_BYTES;
  for (word = 0; word < BEAT_BYTES / 4; word++) {
    p[4 * word] = (unsigned char)(data[word] & 0xffu);
    p[4 * word + 1] = (unsigned char)((data[word] >> 8) & 0xffu);
    p[4 * word + 2] = (unsigned char)((data[word] >> 16) & 0xffu);
    p[4 * word + 3] = (unsigned char)(data[word] >> 24);
  }
}

static int all_bytes(const unsigned char *p, int length, unsigned char value)
{
  int i;
  for (i = 0; i < length; i++) {
    if (p[i] != value) {
      return 0;
    }
  }
  return 1;
}

int ppl_log_page_end(void)
{
  const unsigned char *trailer = lg->current + TRAILER_OFFSET;
  page_t *page;
  unsigned crc;

  if (all_bytes(lg->current, PAGE_BYTES, 0xff)) {
    return PPL_PAGE_ERASED;
  }
  if (read32(trailer) != PAGE_MAGIC) {
    note("page at position %d has no page magic", lg->current_position);
    return PPL_PAGE_BAD_MAGIC;
  }
  crc = ppl_crc32c(lg->current, CRC_OFFSET);
  if (crc != read32(lg->current + CRC_OFFSET)) {
    note("page at position %d: CRC %08x, trailer says %08x", lg->current_position, crc,
         read32(lg->current + CRC_OFFSET));
    return PPL_PAGE_BAD_CRC;
  }

  if (lg->page_count == lg->page_cap) {
    lg->page_cap = lg->page_cap ? lg->page_cap * 2 : 64;
    lg->pages = (page_t *)realloc(lg->pages, (size_t)lg->page_cap * sizeof(page_t));
  }
  page = &lg->pages[lg->page_count++];
  page->position = lg->current_position;
  page->type = trailer[4];
  page->flags = trailer[5];
  page->mount = read32(trailer + 8);
  page->page_no = read32(trailer + 12);
  page->first_seq = read64(trailer + 16);
  page->record_count = read16(trailer + 24);
  page->segment = read32(trailer + 28);
  page->snapshot_seq = read64(trailer + 32);
  page->data = (unsigned char *)malloc(PAGE_BYTES);
  memcpy(page->data, lg->current, PAGE_BYTES);
  return page->type == PG_LOG ? PPL_PAGE_LOG : PPL_PAGE_OTHER;
}

int ppl_log_page_count(void) { return lg->page_count; }

/* replay */

/* signed distance from one log position to another, the short way round */
static int position_delta(int from, int to)
{
  int delta = to - from;
  if (lg->positions > 0) {
    delta %= lg->positions;
    if (delta > lg->positions / 2) {
      delta -= lg->positions;
    } else if (delta < -(lg->positions / 2)) {
      delta += lg->positions;
    }
  }
  return delta;
}

static int records_follow(const page_t *page)
{
  unsigned offset = (page->flags & FLAG_SEGMENT) ? (unsigned)lg->segment_entries * 4 : 0;
  unsigned i;
  if (page->record_count > (TRAILER_OFFSET - offset) / RECORD_BYTES) {
    return 0;
  }
  for (i = 0; i < page->record_count; i++) {
    const unsigned char *record = page->data + offset + i * RECORD_BYTES;
    if (read16(record + 14) != (unsigned)((page->first_seq + i) & 0xffffu)) {
      return 0;
    }
  }
  return 1;
}

/*
 * the next page lies inside the window around the page accepted last, is not
 * older in mount number, has records that follow its first sequence, and of
 * those has the highest mount number
 */
static const page_t *choose_page(unsigned page_no, int last_position, int window,
                                 unsigned last_mount, int *ties)
{
  const page_t *best = NULL;
  int i;
  *ties = 0;
  for (i = 0; i < lg->page_count; i++) {
    const page_t *page = &lg->pages[i];
    int delta;
    if (page->page_no != page_no) {
      continue;
    }
    delta = position_delta(last_position, page->position);
    if (window > 0 && (delta < -window || delta > window + 1)) {
      continue;
    }
    if (page->mount < last_mount || !records_follow(page)) {
      lg->rejected++;
      continue;
    }
    if (!best || page->mount > best->mount) {
      best = page;
      *ties = 0;
    } else if (page->mount == best->mount && memcmp(best->data, page->data, PAGE_BYTES) != 0) {
      (*ties)++;
    }
  }
  return best;
}

static void apply_block_record(const unsigned char *record)
{
  unsigned type = record[0];
  unsigned sb = read16(record + 1);
  unsigned die = record[3];
  if (sb >= (unsigned)lg->superblocks) {
    lg->history_errors++;
    note("block record names superblock %u", sb);
    return;
  }
  if (type == REC_SB_OPEN) {
    lg->sb[sb].open = 1;
    lg->sb[sb].stream = record[4];
    lg->sb[sb].mode = record[5];
  } else if (type == REC_SB_ERASED) {
    lg->sb[sb].open = 0;
    lg->sb[sb].erase_count = read32(record + 6);
  } else if (type == REC_DIE_BAD) {
    if (die < 64) {
      lg->sb[sb].bad_dies |= 1ull << die;
    }
  } else if (type == REC_DUMP_RESERVED) {
    lg->dump_sb = (int)sb;
  } else if (type == REC_SB_RETIRED) {
    lg->sb[sb].open = 0;
    lg->sb[sb].retired = 1;
  } else {
    lg->history_errors++;
    note("record of unknown type %u for superblock %u", type, sb);
  }
}

static void apply_summary(const page_t *page)
{
  int i;
  for (i = 0; i < lg->superblocks; i++) {
    const unsigned char *entry = page->data + 16 * i;
    unsigned long long low = read64(entry);
    summary_t *out = &lg->summary[i];
    out->valid_count = (unsigned)(low & 0x3fffffu);
    out->erase_count = (unsigned)((low >> 31) & 0xfffffu);
    out->stream = (unsigned)((low >> 51) & 0x7u);
    out->slc = (unsigned)((low >> 54) & 0x1u);
    out->state = (unsigned)((low >> 55) & 0x7u);
    out->bad_dies = read64(entry + 8);
    lg->sb[i].erase_count = out->erase_count;
    lg->sb[i].bad_dies = out->bad_dies;
    lg->sb[i].open = out->state == 3 || out->state == 4 || out->state == 5;
  }
  lg->summary_seen = 1;
  lg->summary_page_no = page->page_no;
  lg->summary_mount = page->mount;
}

static void apply_page(const page_t *page, int from_format)
{
  unsigned offset = 0;
  unsigned i;
  unsigned limit;

  if (page->flags & FLAG_SEGMENT) {
    unsigned segments = ((unsigned)lg->lpas + (unsigned)lg->segment_entries - 1) /
                        (unsigned)lg->segment_entries;
    unsigned base;
    if (page->segment >= segments) {
      lg->history_errors++;
      note("page %u carries segment %u of %u", page->page_no, page->segment, segments);
      return;
    }
    base = page->segment * (unsigned)lg->segment_entries;
    for (i = 0; i < (unsigned)lg->segment_entries; i++) {
      if (base + i < (unsigned)lg->lpas) {
        lg->map[base + i] = read32(page->data + 4 * i);
      }
    }
    lg->snapshot_seen[page->segment] = 1;
    lg->snapshot_seq[page->segment] = page->snapshot_seq;
    lg->snapshot_page_no[page->segment] = page->page_no;
    lg->segment_pages++;
    offset = (unsigned)lg->segment_entries * 4;
  }

  limit = (TRAILER_OFFSET - offset) / RECORD_BYTES;
  if (page->record_count > limit) {
    lg->history_errors++;
    note("page %u claims %u records, room for %u", page->page_no, page->record_count, limit);
    return;
  }
  for (i = 0; i < page->record_count; i++) {
    const unsigned char *record = page->data + offset + i * RECORD_BYTES;
    unsigned long long seq = page->first_seq + i;
    unsigned type = record[0];
    if (type == REC_MAP_DELTA) {
      unsigned lpa = read32(record + 2);
      unsigned old_entry = read32(record + 6);
      unsigned new_entry = read32(record + 10);
      unsigned segment;
      if (lpa >= (unsigned)lg->lpas) {
        lg->history_errors++;
        note("page %u record %u names LPA %u", page->page_no, i, lpa);
        continue;
      }
      segment = lpa / (unsigned)lg->segment_entries;
      if ((from_format && !lg->snapshot_seen[segment]) ||
          (lg->snapshot_seen[segment] && seq > lg->snapshot_seq[segment])) {
        if (lg->map[lpa] != old_entry) {
          lg->history_errors++;
          note("page %u record %u: LPA %u old entry %08x, replayed map holds %08x",
               page->page_no, i, lpa, old_entry, lg->map[lpa]);
        }
      }
      lg->map[lpa] = new_entry;
      lg->deltas++;
    } else if (type != REC_PAD) {
      apply_block_record(record);
    }
    lg->records++;
    lg->last_seq = seq;
  }
}

/*
 * the log ends at the first page number the window cannot supply, which
 * discards a torn page and every record after it but still finds a rewrite
 */
int ppl_log_replay(unsigned start_page_no, int start_position, int window, int from_format)
{
  unsigned expected = start_page_no;
  int last_position = start_position;
  unsigned last_mount = 0;
  unsigned long long next_seq = 0;
  int applied = 0;
  int i;

  memset(lg->map, 0xff, (size_t)lg->lpas * sizeof(unsigned));
  memset(lg->snapshot_seen, 0, (size_t)((lg->lpas + lg->segment_entries - 1) /
                                        lg->segment_entries) * sizeof(int));
  lg->history_errors = 0;
  lg->rejected = 0;
  lg->summary_seen = 0;
  lg->last_seq = 0;
  lg->last_page_no = start_page_no - 1;
  lg->applied_count = 0;
  lg->deltas = 0;
  lg->records = 0;
  lg->segment_pages = 0;
  lg->log_pages = 0;
  lg->fewest_records = 0;
  lg->most_records = 0;
  lg->max_mount = 0;
  lg->last_type = 0;
  lg->last_mount = 0;
  lg->commit_summary_written = 0;
  lg->commit_summary_page_no = 0;
  for (;;) {
    int ties;
    const page_t *page = choose_page(expected, last_position, window, last_mount, &ties);
    if (!page) {
      break;
    }
    if (ties) {
      lg->history_errors++;
      note("page number %u appears with one mount number and different contents", expected);
    }
    if (applied > 0 && page->first_seq != next_seq) {
      lg->history_errors++;
      note("page %u starts at sequence %llu, expected %llu", expected, page->first_seq, next_seq);
    }
    lg->applied = (int *)realloc(lg->applied, (size_t)(applied + 1) * sizeof(int));
    lg->applied[applied] = (int)(page - lg->pages);
    lg->applied_count = applied + 1;
    if (page->type == PG_LOG) {
      apply_page(page, from_format);
      if (!lg->log_pages || (int)page->record_count < lg->fewest_records) {
        lg->fewest_records = (int)page->record_count;
      }
      if ((int)page->record_count > lg->most_records) {
        lg->most_records = (int)page->record_count;
      }
      lg->log_pages++;
    } else if (page->type == PG_SUMMARY) {
      apply_summary(page);
    } else if (page->type == PG_COMMIT) {
      lg->commit_summary_written = page->data[16];
      lg->commit_summary_page_no = read32(page->data + 20);
    }
    if (page->mount > lg->max_mount) {
      lg->max_mount = page->mount;
    }
    lg->last_type = page->type;
    lg->last_mount = page->mount;
    next_seq = page->first_seq + page->record_count;
    /* a page without records still shows every record before it durable */
    if (next_seq > 0 && next_seq - 1 > lg->last_seq) {
      lg->last_seq = next_seq - 1;
    }
    last_position = page->position;
    last_mount = page->mount;
    lg->last_page_no = expected;
    expected++;
    applied++;
  }

  memset(lg->valid, 0, (size_t)lg->superblocks * sizeof(unsigned));
  for (i = 0; i < lg->lpas; i++) {
    unsigned entry = lg->map[i];
    if (!(entry & ENTRY_TAG_BIT) && (entry >> PPA_SB_SHIFT) < (unsigned)lg->superblocks) {
      lg->valid[entry >> PPA_SB_SHIFT]++;
    } else if (entry != ENTRY_UNMAPPED) {
      lg->history_errors++;
      note("replayed map holds %08x for LPA %d, neither a PPA nor unmapped", entry, i);
    }
  }
  return applied;
}

unsigned ppl_log_last_page_no(void) { return lg->last_page_no; }

/*
 * replay start that the log-space rule gives for the pages just replayed: the
 * older of the oldest latest snapshot of all segments and the newest summary.
 * A segment with no snapshot in the replay counts from the replay's own start,
 * which is right only for a replay from the format; the caller checks that
 * with ppl_log_segments_unsnapped. Without a summary the start is the replay's
 */
unsigned ppl_log_rule_start(unsigned replay_start_page_no)
{
  int segments = (lg->lpas + lg->segment_entries - 1) / lg->segment_entries;
  unsigned start;
  int i;
  if (!lg->summary_seen) {
    return replay_start_page_no;
  }
  start = lg->summary_page_no;
  for (i = 0; i < segments; i++) {
    unsigned page_no = lg->snapshot_seen[i] ? lg->snapshot_page_no[i] : replay_start_page_no;
    if (page_no < start) {
      start = page_no;
    }
  }
  return start;
}

int ppl_log_segments_unsnapped(void)
{
  int segments = (lg->lpas + lg->segment_entries - 1) / lg->segment_entries;
  int missing = 0;
  int i;
  for (i = 0; i < segments; i++) {
    missing += !lg->snapshot_seen[i];
  }
  return missing;
}

int ppl_log_deltas(void) { return lg->deltas; }

int ppl_log_records(void) { return lg->records; }

int ppl_log_segment_pages(void) { return lg->segment_pages; }

int ppl_log_log_pages(void) { return lg->log_pages; }

int ppl_log_fewest_records(void) { return lg->fewest_records; }

int ppl_log_most_records(void) { return lg->most_records; }

int ppl_log_applied_pages(void) { return lg->applied_count; }

/* records of the index-th page of the last replay, or -1 if it is not a log page */
int ppl_log_applied_records(int index)
{
  const page_t *page;
  if (index < 0 || index >= lg->applied_count) {
    return -1;
  }
  page = &lg->pages[lg->applied[index]];
  return page->type == PG_LOG ? (int)page->record_count : -1;
}

unsigned ppl_log_max_mount(void) { return lg->max_mount; }

/* highest mount number of any page that passed its CRC, applied or not */
unsigned ppl_log_max_mount_read(void)
{
  unsigned highest = 0;
  int i;
  for (i = 0; i < lg->page_count; i++) {
    if (lg->pages[i].mount > highest) {
      highest = lg->pages[i].mount;
    }
  }
  return highest;
}

/*
 * counts come from a summary only when the last page replayed is a commit page
 * naming a summary that this replay applied with the commit page's mount number
 */
int ppl_log_counts_from_summary(void)
{
  return lg->last_type == PG_COMMIT && lg->commit_summary_written && lg->summary_seen &&
         lg->summary_page_no == lg->commit_summary_page_no &&
         lg->summary_mount == lg->last_mount;
}

long long ppl_log_last_seq(void) { return (long long)lg->last_seq; }

unsigned ppl_log_entry(int lpa)
{
  return lpa >= 0 && lpa < lg->lpas ? lg->map[lpa] : ENTRY_UNMAPPED;
}

unsigned ppl_log_valid_count(int sb)
{
  return sb >= 0 && sb < lg->superblocks ? lg->valid[sb] : 0;
}

int ppl_log_history_errors(void) { return lg->history_errors; }

int ppl_log_rejected(void) { return lg->rejected; }

int ppl_log_position_of(unsigned page_no)
{
  int i;
  for (i = 0; i < lg->page_count; i++) {
    if (lg->pages[i].page_no == page_no) {
      return lg->pages[i].position;
    }
  }
  return -1;
}

int ppl_log_summary_seen(void) { return lg->summary_seen; }

unsigned ppl_log_summary_page_no(void) { return lg->summary_page_no; }

unsigned ppl_log_summary_valid(int sb)
{
  return sb >= 0 && sb < lg->superblocks ? lg->summary[sb].valid_count : 0;
}

int ppl_log_summary_state(int sb)
{
  return sb >= 0 && sb < lg->superblocks ? (int)lg->summary[sb].state : -1;
}

int ppl_log_sb_erase_count(int sb)
{
  return sb >= 0 && sb < lg->superblocks ? (int)lg->sb[sb].erase_count : -1;
}

int ppl_log_sb_open(int sb) { return sb >= 0 && sb < lg->superblocks ? lg->sb[sb].open : -1; }

int ppl_log_sb_retired(int sb) { return sb >= 0 && sb < lg->superblocks ? lg->sb[sb].retired : -1; }

int ppl_log_dump_sb(void) { return lg->dump_sb; }

unsigned long long ppl_log_sb_bad_dies(int sb)
{
  return sb >= 0 && sb < lg->superblocks ? lg->sb[sb].bad_dies : 0;
}

/* flash state as the testbench saves it */

/* the DRAM model's background, which a unit holds where its source beat was never written */
static unsigned long long background_mix(unsigned long long value)
{
  value ^= value >> 30;
  value *= 0xbf58476d1ce4e5b9ull;
  value ^= value >> 27;
  value *= 0x94d049bb133111ebull;
  value ^= value >> 31;
  return value;
}

static void background_beat(unsigned long long seed, unsigned long long beat, unsigned char *out)
{
  int word;
  int byte;
  for (word = 0; word < 4; word++) {
    unsigned long long value =
        background_mix(seed ^ ((beat * 4 + (unsigned long long)word) * 0x9e3779b97f4a7c15ull));
    for (byte = 0; byte < 8; byte++) {
      out[8 * word + byte] = (unsigned char)(value >> (8 * byte));
    }
  }
}

/* a beat printed most significant digit first, into little-endian bytes */
static int hex_beat(const char *text, unsigned char *out)
{
  int length = (int)strcspn(text, " \r\n");
  int i;
  memset(out, 0, BEAT_BYTES);
  if (length > 2 * BEAT_BYTES) {
    return 0;
  }
  for (i = 0; i < length; i++) {
    char c = text[length - 1 - i];
    int digit = c >= '0' && c <= '9' ? c - '0' : c >= 'a' && c <= 'f' ? c - 'a' + 10
                : c >= 'A' && c <= 'F' ? c - 'A' + 10 : -1;
    if (digit < 0) {
      return 0;
    }
    out[i / 2] |= (unsigned char)(digit << (4 * (i % 2)));
  }
  return 1;
}

static void anchor_bytes(const unsigned char *bytes)
{
  uint32_t words[ANCHOR_BYTES / 4];
  int i;
  unsigned long long previous = lg->anchor_number;
  unsigned saved[5] = {lg->anchor_mount, lg->anchor_start_page_no, lg->anchor_start_sb,
                       lg->anchor_start_page, lg->anchor_start_die};
  int had = lg->anchor_found;
  for (i = 0; i < ANCHOR_BYTES / 4; i++) {
    words[i] = read32(bytes + 4 * i);
  }
  if (!ppl_log_anchor(words)) {
    return;
  }
  if (had && lg->anchor_number <= previous) {
    lg->anchor_number = previous;
    lg->anchor_mount = saved[0];
    lg->anchor_start_page_no = saved[1];
    lg->anchor_start_sb = saved[2];
    lg->anchor_start_page = saved[3];
    lg->anchor_start_die = saved[4];
  }
  lg->anchor_found = 1;
}

/*
 * every readable page of the log superblocks, at its log position, and the newest anchor
 * of superblock 0 that passes its CRC; a torn page or a block whose erase was cut is
 * unreadable
 */
int ppl_log_load_file(const char *path, int log_sb_first, int log_sb_count, int slc_pages)
{
  FILE *file = fopen(path, "r");
  char *line;
  size_t line_cap = 4096;
  int dies;
  int superblocks;
  int blk = -1;
  int die = -1;
  int page = -1;
  int unit = -1;
  int usable_block = 0;
  int usable_page = 0;
  int loaded = 0;
  unsigned long long source_unit = 0;
  unsigned long long source_seed = 0;
  unsigned char written[UNIT_BEATS];
  unsigned char anchor[ANCHOR_BYTES];
  int anchor_beats = 0;

  lg->anchor_found = 0;
  lg->anchor_number = 0;
  if (!file) {
    note("cannot read %s", path);
    return -1;
  }
  line = (char *)malloc(line_cap);
  if (!fgets(line, (int)line_cap, file) || sscanf(line, "ppl_nand %d %d", &dies, &superblocks) != 2) {
    note("%s is not a saved flash state", path);
    fclose(file);
    free(line);
    return -1;
  }

  for (;;) {
    int more = fgets(line, (int)line_cap, file) != NULL;
    char kind = more ? line[0] : 0;

    /* a unit ends at the next U, P, B line or at the end of the file */
    if (unit >= 0 && kind != 'D') {
      int b;
      for (b = 0; b < UNIT_BEATS; b++) {
        if (!written[b]) {
          unsigned char beat[BEAT_BYTES];
          background_beat(source_seed, (source_unit << 7) + (unsigned long long)b, beat);
          if (usable_page && blk > 0) {
            memcpy(lg->current + (unit * UNIT_BEATS + b) * BEAT_BYTES, beat, BEAT_BYTES);
          } else if (usable_page && unit == 0 && b < 2) {
            memcpy(anchor + b * BEAT_BYTES, beat, BEAT_BYTES);
            anchor_beats++;
          }
        }
      }
      if (usable_page && blk == 0 && unit == 0 && anchor_beats == 2) {
        anchor_bytes(anchor);
      }
      unit = -1;
    }
    if (page >= 0 && kind != 'D' && kind != 'U') {
      if (usable_page && blk > 0) {
        ppl_log_page_end();
        loaded++;
      }
      page = -1;
    }
    if (!more) {
      break;
    }

    if (kind == 'B') {
      int key;
      int values[6];
      if (sscanf(line, "B %d %d %d %d %d %d %d", &key, &values[0], &values[1], &values[2],
                 &values[3], &values[4], &values[5]) != 7) {
        note("%s: unreadable line %s", path, line);
        break;
      }
      die = key / superblocks;
      blk = key % superblocks;
      usable_block = !values[5] &&
                     (blk == 0 || (blk >= log_sb_first && blk < log_sb_first + log_sb_count));
    } else if (kind == 'P') {
      int torn;
      int slc;
      unsigned uncorrectable;
      if (sscanf(line, "P %d %d %d %u", &page, &torn, &slc, &uncorrectable) != 4) {
        note("%s: unreadable line %s", path, line);
        break;
      }
      usable_page = usable_block && !torn && !uncorrectable && page < slc_pages;
      if (usable_page && blk > 0) {
        ppl_log_page_begin(((blk - log_sb_first) * slc_pages + page) * dies + die);
      }
    } else if (kind == 'U') {
      int valid;
      unsigned lpa;
      int beats;
      if (sscanf(line, "U %d %d %u %llx %llx %d", &unit, &valid, &lpa, &source_unit,
                 &source_seed, &beats) != 6) {
        note("%s: unreadable line %s", path, line);
        break;
      }
      memset(written, 0, sizeof(written));
      anchor_beats = 0;
    } else if (kind == 'D' && unit >= 0) {
      int b;
      char *data;
      unsigned char beat[BEAT_BYTES];
      if (sscanf(line, "D %d", &b) != 1 || b < 0 || b >= UNIT_BEATS ||
          !(data = strchr(line + 2, ' ')) || !hex_beat(data + 1, beat)) {
        note("%s: unreadable line %s", path, line);
        break;
      }
      written[b] = 1;
      if (usable_page && blk > 0) {
        memcpy(lg->current + (unit * UNIT_BEATS + b) * BEAT_BYTES, beat, BEAT_BYTES);
      } else if (usable_page && unit == 0 && b < 2) {
        memcpy(anchor + b * BEAT_BYTES, beat, BEAT_BYTES);
        anchor_beats++;
      }
    }
  }
  fclose(file);
  free(line);
  return loaded;
}

int ppl_log_anchor_found(void) { return lg->anchor_found; }
/* records of the pages applied by the last replay, in sequence order */

typedef int (*record_test_t)(const unsigned char *record, unsigned long long seq, const void *arg);

static long long find_record(record_test_t test, const void *arg, int last)
{
  long long found = -1;
  int a;
  for (a = 0; a < lg->applied_count; a++) {
    const page_t *page = &lg->pages[lg->applied[a]];
    unsigned offset = (page->flags & FLAG_SEGMENT) ? (unsigned)lg->segment_entries * 4 : 0;
    unsigned i;
    if (page->type != PG_LOG) {
      continue;
    }
    for (i = 0; i < page->record_count; i++) {
      unsigned long long seq = page->first_seq + i;
      if (test(page->data + offset + i * RECORD_BYTES, seq, arg)) {
        found = (long long)seq;
        if (!last) {
          return found;
        }
      }
    }
  }
  return found;
}

typedef struct {
  unsigned sb;
  unsigned page;
  unsigned die;
} place_t;

static int delta_into(const unsigned char *record, unsigned long long seq, const void *arg)
{
  const place_t *place = (const place_t *)arg;
  unsigned entry = read32(record + 10);
  (void)seq;
  return record[0] == REC_MAP_DELTA && !(entry & ENTRY_TAG_BIT) &&
         (entry >> PPA_SB_SHIFT) == place->sb && ((entry >> 10) & 0x7ffu) == place->page &&
         ((entry >> 4) & 0x3fu) == place->die;
}

long long ppl_log_first_delta_into(int sb, int page, int die)
{
  place_t place;
  place.sb = (unsigned)sb;
  place.page = (unsigned)page;
  place.die = (unsigned)die;
  return find_record(delta_into, &place, 0);
}

typedef struct {
  unsigned long long seq;
  int deltas_only;
} before_t;

static int record_before(const unsigned char *record, unsigned long long seq, const void *arg)
{
  const before_t *before = (const before_t *)arg;
  return seq < before->seq && record[0] != REC_PAD &&
         (!before->deltas_only || record[0] == REC_MAP_DELTA);
}

long long ppl_log_last_record_before(long long seq, int deltas_only)
{
  before_t before;
  before.seq = (unsigned long long)seq;
  before.deltas_only = deltas_only;
  return find_record(record_before, &before, 1);
}

static int remap_after(const unsigned char *record, unsigned long long seq, const void *arg)
{
  return record[0] == REC_MAP_DELTA && record[1] == 2 && seq > *(const unsigned long long *)arg;
}

long long ppl_log_first_remap_after(long long seq)
{
  unsigned long long after = (unsigned long long)seq;
  return find_record(remap_after, &after, 0);
}

static int trim_delta(const unsigned char *record, unsigned long long seq, const void *arg)
{
  (void)seq;
  (void)arg;
  return record[0] == REC_MAP_DELTA && record[1] == 1;
}

long long ppl_log_last_trim_seq(void) { return find_record(trim_delta, NULL, 1); }

/* anchor, the first 64 bytes of an anchor page */

int ppl_log_anchor(const uint32_t *words)
{
  unsigned char bytes[ANCHOR_BYTES];
  int i;
  for (i = 0; i < ANCHOR_BYTES / 4; i++) {
    bytes[4 * i] = (unsigned char)(words[i] & 0xffu);
    bytes[4 * i + 1] = (unsigned char)((words[i] >> 8) & 0xffu);
    bytes[4 * i + 2] = (unsigned char)((words[i] >> 16) & 0xffu);
    bytes[4 * i + 3] = (unsigned char)(words[i] >> 24);
  }
  if (read32(bytes) != PAGE_MAGIC || bytes[4] != PG_ANCHOR) {
    return 0;
  }
  if (ppl_crc32c(bytes, ANCHOR_BYTES - 4) != read32(bytes + ANCHOR_BYTES - 4)) {
    note("anchor CRC mismatch");
    return 0;
  }
  lg->anchor_number = read64(bytes + 8);
  lg->anchor_mount = read32(bytes + 16);
  lg->anchor_start_page_no = read32(bytes + 20);
  lg->anchor_start_sb = read16(bytes + 32);
  lg->anchor_start_page = read16(bytes + 34);
  lg->anchor_start_die = read16(bytes + 36);
  return 1;
}

unsigned ppl_log_anchor_mount(void) { return lg->anchor_mount; }

/* log position of the anchor's replay start, counting every die of each page row */
int ppl_log_anchor_start_position(int log_sb_first, int slc_pages, int dies)
{
  return (((int)lg->anchor_start_sb - log_sb_first) * slc_pages + (int)lg->anchor_start_page) *
             dies +
         (int)lg->anchor_start_die;
}

unsigned ppl_log_anchor_start_page_no(void) { return lg->anchor_start_page_no; }

long long ppl_log_anchor_number(void) { return (long long)lg->anchor_number; }

/*
 * bad-die masks of the log superblocks, from anchor page bytes 64 to 127,
 * one 64-bit mask per log superblock followed by the CRC-32C of the masks
 */
int ppl_log_anchor_masks(const uint32_t *words, int log_sbs)
{
  unsigned char bytes[ANCHOR_BYTES];
  int i;
  if (log_sbs < 1 || log_sbs > ANCHOR_MASKS_MAX) {
    note("anchor masks for %d log superblocks", log_sbs);
    return 0;
  }
  for (i = 0; i < ANCHOR_BYTES / 4; i++) {
    bytes[4 * i] = (unsigned char)(words[i] & 0xffu);
    bytes[4 * i + 1] = (unsigned char)((words[i] >> 8) & 0xffu);
    bytes[4 * i + 2] = (unsigned char)((words[i] >> 16) & 0xffu);
    bytes[4 * i + 3] = (unsigned char)(words[i] >> 24);
  }
  if (ppl_crc32c(bytes, (unsigned long)(8 * log_sbs)) != read32(bytes + 8 * log_sbs)) {
    note("anchor mask CRC mismatch");
    return 0;
  }
  for (i = 0; i < log_sbs; i++) {
    lg->anchor_masks[i] = read64(bytes + 8 * i);
  }
  lg->anchor_mask_count = log_sbs;
  return 1;
}

unsigned long long ppl_log_anchor_mask(int index)
{
  return index >= 0 && index < lg->anchor_mask_count ? lg->anchor_masks[index] : 0;
}

/* log position of the replay start, as superblock, SLC page and die */
unsigned ppl_log_anchor_start_sb(void) { return lg->anchor_start_sb; }

unsigned ppl_log_anchor_start_page(void) { return lg->anchor_start_page; }

unsigned ppl_log_anchor_start_die(void) { return lg->anchor_start_die; }

const char *ppl_log_message(void) { return lg ? lg->message : "log parser not reset"; }
