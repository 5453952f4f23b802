#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ppl_model.h"

#define LPAS 64
#define SLOTS 8
#define STREAMS 4
#define SUPERBLOCKS 8
#define DIES 8
#define SEGMENT_ENTRIES 16

static int checks;
static int failures;

#define EXPECT(cond, text)                                                   \
  do {                                                                       \
    checks++;                                                                \
    if (!(cond)) {                                                           \
      failures++;                                                            \
      printf("FAIL %s:%d: %s (%s)\n", __FILE__, __LINE__, text,              \
             ppl_model_message());                                           \
    }                                                                        \
  } while (0)

static long long cycle;

static void fresh(void)
{
  ppl_model_init(LPAS, SLOTS, STREAMS, SUPERBLOCKS, DIES, 16, 8, SEGMENT_ENTRIES);
  ppl_model_set_mounted(1);
  ppl_model_set_window(10);
  cycle = 100;
}

static int command(int opcode, int cmd_id, int stream, unsigned lpa, unsigned operand,
                   long long token)
{
  uint32_t desc[4];
  desc[0] = (uint32_t)opcode | ((uint32_t)stream << 8) | ((uint32_t)cmd_id << 16);
  desc[1] = lpa;
  desc[2] = operand;
  desc[3] = 0;
  cycle++;
  return ppl_model_command(cycle, desc, token);
}

static int write_cmd(int cmd_id, unsigned lpa, int slot, long long token)
{
  return command(PPL_OP_WRITE, cmd_id, 0, lpa, (unsigned)slot, token);
}

static int read_cmd(int cmd_id, unsigned lpa)
{
  return command(PPL_OP_READ, cmd_id, 0, lpa, 0x100, 0);
}

static int trim_cmd(int cmd_id, unsigned lpa, unsigned count)
{
  return command(PPL_OP_TRIM, cmd_id, 0, lpa, count, 0);
}

static unsigned long long cpl_word(int cmd_id, int status, int hit, int unmapped, int slot)
{
  return (unsigned long long)PPL_CPL_HOST | ((unsigned long long)status << 4) |
         ((unsigned long long)hit << 8) | ((unsigned long long)unmapped << 9) |
         ((unsigned long long)cmd_id << 16) | ((unsigned long long)slot << 32);
}

static int done(int cmd_id, int status)
{
  cycle++;
  return ppl_model_completion(cycle, cpl_word(cmd_id, status, 0, 0, 0), 0);
}

static int read_flash(int cmd_id, long long token)
{
  cycle++;
  return ppl_model_completion(cycle, cpl_word(cmd_id, PPL_ST_OK, 0, 0, 0), token);
}

static int read_hit(int cmd_id, int slot, long long token)
{
  cycle++;
  return ppl_model_completion(cycle, cpl_word(cmd_id, PPL_ST_OK, 1, 0, slot), token);
}

static int read_unmapped(int cmd_id)
{
  cycle++;
  return ppl_model_completion(cycle, cpl_word(cmd_id, PPL_ST_OK, 0, 1, 0), 0);
}

static int release(int slot)
{
  cycle++;
  return ppl_model_completion(cycle, (unsigned long long)PPL_CPL_RELEASE |
                                         ((unsigned long long)slot << 32),
                              0);
}

/* read data of whatever the LPA holds, through flash or unmapped */
static int read_expect(int cmd_id, long long token)
{
  return token ? read_flash(cmd_id, token) : read_unmapped(cmd_id);
}

static void test_basic(void)
{
  fresh();
  EXPECT(write_cmd(1, 5, 0, 0xa1) == 1, "valid write predicts OK only");
  EXPECT(read_cmd(2, 5) == 1, "valid read predicts OK only");
  EXPECT(ppl_model_slot_owner(0) == PPL_SLOT_BLOCK, "accepted write takes its slot");
  EXPECT(read_hit(2, 0, 0xa1) == 0, "read completing before the write sees it in the buffer");
  EXPECT(done(1, PPL_ST_OK) == 0, "write completes");
  read_cmd(3, 5);
  EXPECT(read_flash(3, 0xa1) == 0, "read from flash returns the write");
  EXPECT(release(0) == 0, "slot comes back");
  read_cmd(4, 5);
  EXPECT(read_hit(4, 0, 0xa1) != 0, "buffer hit on a released slot is caught");
  read_cmd(5, 6);
  EXPECT(read_unmapped(5) == 0, "never written LPA reads unmapped");
  read_cmd(6, 6);
  EXPECT(read_flash(6, 0xa1) != 0, "data for an unmapped LPA is caught");
  read_cmd(7, 5);
  EXPECT(read_unmapped(7) != 0, "unmapped for a written LPA is caught");
  read_cmd(8, 5);
  EXPECT(read_flash(8, 0xbad) != 0, "wrong data is caught");
  EXPECT(ppl_model_outstanding() == 0, "nothing outstanding");
  EXPECT(ppl_model_block_slots() == 0, "every slot back with the host");
}

static void test_status_checks(void)
{
  uint32_t desc[4];
  fresh();
  ppl_model_set_mounted(0);
  EXPECT(read_cmd(1, 5) == 1 << PPL_ST_NOT_MOUNTED, "command before mount");
  EXPECT(command(0, 2, 0, 5, 0, 0) == 1 << PPL_ST_BAD_OPCODE, "opcode check comes first");
  done(1, PPL_ST_NOT_MOUNTED);
  done(2, PPL_ST_BAD_OPCODE);
  ppl_model_set_mounted(1);
  EXPECT(command(4, 3, 0, 5, 0, 0) == 1 << PPL_ST_BAD_OPCODE, "opcode 4");
  EXPECT(command(15, 4, 0, 5, 0, 0) == 1 << PPL_ST_BAD_OPCODE, "opcode 15");
  EXPECT(read_cmd(5, LPAS) == 1 << PPL_ST_LPA_RANGE, "read past the last LPA");
  EXPECT(write_cmd(6, LPAS + 3, 9, 0x77) == 1 << PPL_ST_LPA_RANGE, "range before slot");
  EXPECT(trim_cmd(7, LPAS - 2, 3) == 1 << PPL_ST_LPA_RANGE, "trim end past the last LPA");
  EXPECT(trim_cmd(8, LPAS - 2, 2) == 1, "trim ending at the last LPA");
  EXPECT(trim_cmd(9, 3, 0) == 1 << PPL_ST_BAD_FIELD, "trim of no LPAs");
  EXPECT(trim_cmd(19, LPAS, 0) == 1 << PPL_ST_LPA_RANGE, "trim starting past the end, no LPAs");
  done(19, PPL_ST_LPA_RANGE);
  EXPECT(command(PPL_OP_WRITE, 10, STREAMS, 3, 1, 0x78) == 1 << PPL_ST_BAD_FIELD,
         "write to a stream beyond the host streams");
  EXPECT(write_cmd(11, 3, SLOTS, 0x79) == 1 << PPL_ST_BAD_SLOT, "slot beyond the slots");
  EXPECT(write_cmd(12, 3, 2, 0x7a) == 1, "write takes slot 2");
  EXPECT(write_cmd(13, 4, 2, 0x7b) == 1 << PPL_ST_BAD_SLOT, "slot not owned by the host");
  desc[0] = PPL_OP_READ | (14u << 16);
  desc[1] = 3;
  desc[2] = 0x10000100u;
  desc[3] = 0;
  EXPECT(ppl_model_command(++cycle, desc, 0) == 1 << PPL_ST_BAD_FIELD,
         "read destination beyond 28 bits");
  EXPECT(done(3, PPL_ST_BAD_OPCODE) == 0, "bad opcode completes");
  EXPECT(done(4, PPL_ST_OK) != 0, "wrong status caught");
  EXPECT(done(5, PPL_ST_LPA_RANGE) == 0 && done(6, PPL_ST_LPA_RANGE) == 0, "range");
  EXPECT(done(7, PPL_ST_LPA_RANGE) == 0 && done(8, PPL_ST_OK) == 0, "trims");
  EXPECT(done(9, PPL_ST_BAD_FIELD) == 0 && done(10, PPL_ST_BAD_FIELD) == 0, "fields");
  EXPECT(done(11, PPL_ST_BAD_SLOT) == 0 && done(13, PPL_ST_BAD_SLOT) == 0, "slots");
  EXPECT(done(14, PPL_ST_BAD_FIELD) == 0 && done(12, PPL_ST_OK) == 0, "rest");
  EXPECT(ppl_model_slot_owner(2) == PPL_SLOT_BLOCK, "rejected write left slot 2 alone");
  EXPECT(done(12, PPL_ST_OK) != 0, "second completion of one command caught");
  EXPECT(write_cmd(15, 3, 1, 0x7a) != 1 || ppl_model_errors() > 0, "token reuse caught");
  EXPECT(read_cmd(16, 3) >= 0, "read");
  EXPECT(read_cmd(16, 3) < 0, "command id reuse while outstanding caught");
  EXPECT(release(5) != 0, "release of a host slot caught");

  desc[0] = PPL_OP_READ | (0xf0u) | (0x3u << 8) | (0x1fu << 11) | (17u << 16);
  desc[1] = 0x80000003u;
  desc[2] = 0x0fffffffu;
  desc[3] = 0xffffffffu;
  EXPECT(ppl_model_command(++cycle, desc, 0) == 1, "reserved bits and stream ignored");
  desc[0] = PPL_OP_WRITE | (0xf0u) | (0x1fu << 11) | (18u << 16);
  desc[1] = 0x80000003u;
  desc[2] = 6;
  desc[3] = 0xffffffffu;
  EXPECT(ppl_model_command(++cycle, desc, 0x7c) == 1, "reserved bits of a write ignored");
}

static void test_slot_rules(void)
{
  fresh();
  write_cmd(1, 3, 0, 0xb00);
  EXPECT(release(0) != 0, "release before the write's completion caught");
  fresh();
  write_cmd(1, 3, 0, 0xb00);
  done(1, PPL_ST_OK);
  EXPECT(ppl_model_completion(++cycle, (unsigned long long)PPL_CPL_RELEASE |
                                           (5ull << 16) | (0ull << 32),
                              0) != 0,
         "release with a command id caught");
  fresh();
  write_cmd(1, 3, 0, 0xb00);
  done(1, PPL_ST_OK);
  read_cmd(2, 4);
  EXPECT(ppl_model_completion(++cycle, cpl_word(2, PPL_ST_OK, 0, 1, 3), 0) != 0,
         "slot named without a buffer hit caught");
  ppl_model_completion(cycle + 1, (unsigned long long)PPL_CPL_RELEASE, 0);
  EXPECT(write_cmd(3, 5, 0, 0xb01) == 1 << PPL_ST_BAD_SLOT,
         "write in the cycle of the release sees the old owner");
  done(3, PPL_ST_BAD_SLOT);
  EXPECT(write_cmd(4, 5, 0, 0xb02) == 1, "write one cycle after the release");
  done(4, PPL_ST_OK);

  /* the write's own record is recycled for later commands before the release */
  read_cmd(5, 6);
  read_cmd(6, 7);
  EXPECT(release(0) == 0, "release after the write completed, with other commands live");
  read_unmapped(5);
  read_unmapped(6);
}

/* every ordered pair of operations on one LPA, in each completion order, then a read */
static void test_collisions(void)
{
  static const int kinds[3] = {PPL_OP_WRITE, PPL_OP_READ, PPL_OP_TRIM};
  int first;
  int second;
  int order;
  for (first = 0; first < 3; first++) {
    for (second = 0; second < 3; second++) {
      for (order = 0; order < 4; order++) {
        int wrong = order >= 2;
        long long before = 0x100;
        long long after_first;
        long long after_second;
        int ids[2] = {11, 12};
        int k;
        fresh();
        write_cmd(1, 7, 0, before);
        done(1, PPL_ST_OK);
        after_first = before;
        for (k = 0; k < 2; k++) {
          int kind = kinds[k ? second : first];
          long long token = 0x200 + k;
          if (kind == PPL_OP_WRITE) {
            write_cmd(ids[k], 7, 1 + k, token);
          } else if (kind == PPL_OP_READ) {
            read_cmd(ids[k], 7);
          } else {
            trim_cmd(ids[k], 6, 3);
          }
          if (k == 0) {
            after_first = kind == PPL_OP_WRITE ? token : kind == PPL_OP_TRIM ? 0 : before;
          } else {
            after_second = kind == PPL_OP_WRITE ? token
                           : kind == PPL_OP_TRIM ? 0
                                                 : after_first;
          }
        }
        for (k = 0; k < 2; k++) {
          int which = (order & 1) ? 1 - k : k;
          int kind = kinds[which ? second : first];
          long long sees = which ? after_first : before;
          if (kind == PPL_OP_READ && wrong) {
            EXPECT(read_expect(ids[which], sees == before ? 0 : before) != 0,
                   "read of the wrong version caught");
          } else if (kind == PPL_OP_READ) {
            EXPECT(read_expect(ids[which], sees) == 0, "read sees the earlier operation");
          } else {
            EXPECT(done(ids[which], PPL_ST_OK) == 0, "write or trim completes");
          }
        }
        EXPECT(ppl_model_outstanding() == 0, "both retired");
        read_cmd(20, 7);
        EXPECT(read_expect(20, after_second) == 0, "later operation wins");
        read_cmd(21, 7);
        EXPECT(read_expect(21, after_second == before ? 0x999 : before) != 0,
               "earlier version after the collision caught");
      }
    }
  }

  /* reads placed before the other operation completes */
  fresh();
  write_cmd(1, 9, 0, 0x300);
  read_cmd(2, 9);
  write_cmd(3, 9, 1, 0x301);
  read_cmd(4, 9);
  EXPECT(read_hit(4, 1, 0x301) == 0, "second read sees the second write in its slot");
  EXPECT(read_hit(2, 0, 0x300) == 0, "first read sees the first write");
  read_cmd(5, 9);
  EXPECT(read_hit(5, 0, 0x300) != 0, "superseded slot hit caught");
  done(3, PPL_ST_OK);
  done(1, PPL_ST_OK);
  EXPECT(release(0) == 0, "superseded slot released before the later write commits");
  read_cmd(6, 9);
  EXPECT(read_hit(6, 1, 0x301) == 0, "buffer hit on the live slot");
}

static void test_long_trim(void)
{
  int i;
  fresh();
  for (i = 0; i < 4; i++) {
    write_cmd(1 + i, (unsigned)(10 * i + 5), i, 0x400 + i);
    done(1 + i, PPL_ST_OK);
  }
  trim_cmd(10, 10, 30);
  write_cmd(11, 20, 4, 0x500);
  write_cmd(12, 45, 5, 0x501);
  read_cmd(13, 15);
  read_cmd(14, 25);
  read_cmd(15, 35);
  read_cmd(16, 5);
  EXPECT(read_unmapped(13) == 0, "inside the trim");
  EXPECT(read_flash(14, 0x402) != 0, "trimmed data caught");
  EXPECT(read_unmapped(15) == 0, "last written LPA inside the range");
  EXPECT(read_flash(16, 0x400) == 0, "before the trim range");
  done(11, PPL_ST_OK);
  done(12, PPL_ST_OK);
  EXPECT(ppl_model_lpa_busy(20) == 1, "trim still outstanding");
  EXPECT(done(10, PPL_ST_OK) == 0, "trim completes after its last chunk");
  read_cmd(17, 20);
  EXPECT(read_flash(17, 0x500) == 0, "write inside the range after the trim");
  read_cmd(18, 35);
  EXPECT(read_unmapped(18) == 0, "35 stays trimmed");
  read_cmd(19, 45);
  EXPECT(read_flash(19, 0x501) == 0, "write after the range");
  EXPECT(ppl_model_lpa_busy(20) == 0, "everything folded");
  EXPECT(ppl_model_candidate_count(12) == 1 && ppl_model_candidate(12, 0) == 0,
         "trimmed LPA settled to unmapped");
}

static void test_power_fail(void)
{
  fresh();
  write_cmd(1, 1, 0, 0x600);
  done(1, PPL_ST_OK);
  write_cmd(20, 12, 5, 0x610);
  done(20, PPL_ST_OK);
  write_cmd(2, 1, 1, 0x601);
  write_cmd(3, 2, 2, 0x602);
  trim_cmd(4, 10, 5);
  read_cmd(5, 1);
  ppl_model_power_fail(cycle);
  EXPECT(write_cmd(6, 3, 3, 0x603) == ((1 << PPL_ST_OK) | (1 << PPL_ST_POWER_FAIL)),
         "within the filter window either outcome");
  cycle += 20;
  EXPECT(write_cmd(7, 3, 4, 0x604) == 1 << PPL_ST_POWER_FAIL, "after the window");
  EXPECT(read_cmd(8, LPAS + 1) == 1 << PPL_ST_POWER_FAIL, "power fail checked before range");
  EXPECT(done(2, PPL_ST_POWER_FAIL) == 0, "pending write not admitted");
  EXPECT(ppl_model_slot_owner(1) == PPL_SLOT_HOST, "refused write left its slot with the host");
  EXPECT(done(3, PPL_ST_OK) == 0, "pending write admitted");
  EXPECT(done(4, PPL_ST_POWER_FAIL) == 0, "trim stopped after a chunk");
  EXPECT(done(5, PPL_ST_BAD_SLOT) != 0, "status outside the set caught");
  EXPECT(done(6, PPL_ST_OK) == 0 && done(7, PPL_ST_POWER_FAIL) == 0, "late writes");
  EXPECT(done(8, PPL_ST_POWER_FAIL) == 0, "late read");
  EXPECT(ppl_model_candidate_count(1) == 1 && ppl_model_candidate(1, 0) == 0x600,
         "write that was not admitted left no trace");
  EXPECT(ppl_model_candidate_count(12) == 2, "trim cut short may or may not have reached");
  ppl_model_dut_reset(cycle, 1);
  ppl_model_set_mounted(1);
  read_cmd(9, 2);
  EXPECT(read_flash(9, 0x602) == 0, "admitted write survives the cut");
  read_cmd(10, 3);
  EXPECT(read_flash(10, 0x603) == 0, "write acknowledged in the window survives");
  read_cmd(11, 1);
  EXPECT(read_flash(11, 0x601) != 0, "dropped write must not appear");
  read_cmd(12, 12);
  EXPECT(read_unmapped(12) == 0, "partially trimmed LPA");
  EXPECT(ppl_model_candidate_count(12) == 1, "observation settles the LPA");
  EXPECT(ppl_model_block_slots() == 0, "reset returns every slot");

  ppl_model_note_set("mount_no", 7);
  EXPECT(ppl_model_save("test_model_state.txt") == 0, "save");
  fresh();
  EXPECT(ppl_model_note("mount_no") == 0, "notes start empty");
  EXPECT(ppl_model_load("test_model_state.txt") == 0, "load");
  EXPECT(ppl_model_note("mount_no") == 7, "note survives a save and load");
  remove("test_model_state.txt");
  EXPECT(ppl_model_content_ok(2, 0x602) && ppl_model_content_ok(3, 0x603) &&
             ppl_model_candidate_count(2) == 1 && ppl_model_content_ok(5, 0),
         "content survives a save and load");
}

static void test_unclean_reset(void)
{
  fresh();
  write_cmd(1, 4, 0, 0x700);
  done(1, PPL_ST_OK);
  write_cmd(2, 4, 1, 0x701);
  done(2, PPL_ST_OK);
  write_cmd(3, 4, 2, 0x702);
  ppl_model_dut_reset(cycle, 0);
  EXPECT(ppl_model_outstanding() == 0, "statuses dropped at reset");
  EXPECT(read_cmd(4, 4) == 1 << PPL_ST_NOT_MOUNTED, "unmounted after reset");
  done(4, PPL_ST_NOT_MOUNTED);
  ppl_model_set_mounted(1);
  EXPECT(ppl_model_candidate_count(4) == 4, "any version since the last observation");
  read_cmd(5, 4);
  EXPECT(read_flash(5, 0x700) == 0, "older acknowledged version allowed");
  read_cmd(6, 4);
  EXPECT(read_flash(6, 0x701) != 0, "but then it stays");
  write_cmd(7, 4, 3, 0x703);
  done(7, PPL_ST_OK);
  ppl_model_dut_reset(cycle, 0);
  ppl_model_set_mounted(1);
  EXPECT(ppl_model_candidate_count(4) == 2, "observed version or later");
  EXPECT(ppl_model_content_ok(4, 0x701) == 0, "version older than the observation excluded");
}

static void test_fatal(void)
{
  fresh();
  write_cmd(1, 1, 0, 0x800);
  ppl_model_fatal(cycle);
  cycle += 20;
  EXPECT(write_cmd(2, 2, 1, 0x801) == 1 << PPL_ST_FATAL, "writes after fatal");
  EXPECT(done(1, PPL_ST_FATAL) == 0, "pending write may see fatal");
  EXPECT(ppl_model_slot_owner(0) == PPL_SLOT_UNKNOWN, "slot of a fatal write is in doubt");
  EXPECT(ppl_model_block_slots() == 0, "but is not owed either");
  EXPECT(ppl_model_candidate_count(1) == 1, "fatal write changed nothing");
  done(2, PPL_ST_FATAL);
}

static void test_media_error(void)
{
  fresh();
  write_cmd(1, 3, 0, 0x900);
  done(1, PPL_ST_OK);
  read_cmd(2, 3);
  EXPECT(done(2, PPL_ST_MEDIA_ERROR) != 0, "media error without an injected fault");
  ppl_model_allow_media_error(3);
  read_cmd(3, 3);
  EXPECT(done(3, PPL_ST_MEDIA_ERROR) == 0, "media error after an injected fault");
  read_cmd(4, 3);
  EXPECT(done(4, PPL_ST_MEDIA_ERROR) != 0, "one allowance per fault");
}

static unsigned ppa(unsigned sb, unsigned page, unsigned die, unsigned unit)
{
  return (sb << 21) | (page << 10) | (die << 4) | unit;
}

static void test_scan(void)
{
  fresh();
  write_cmd(1, 1, 0, 0xa00);
  done(1, PPL_ST_OK);
  write_cmd(2, 2, 1, 0xa01);
  done(2, PPL_ST_OK);
  write_cmd(3, 3, 2, 0xa02);
  done(3, PPL_ST_OK);
  release(0);
  release(1);
  ppl_model_scan_begin();
  EXPECT(ppl_model_scan_entry(0, 0xffffffffu, PPL_UNIT_MISSING, 0, 0, 0) == 0, "unmapped");
  EXPECT(ppl_model_scan_entry(1, ppa(3, 2, 1, 5), PPL_UNIT_PROGRAMMED, 1, 1, 0xa00) == 0,
         "programmed unit");
  EXPECT(ppl_model_scan_entry(2, ppa(3, 2, 1, 6), PPL_UNIT_PROGRAMMED, 1, 2, 0xa01) == 0,
         "second unit");
  EXPECT(ppl_model_scan_entry(3, 0x80000002u, PPL_UNIT_MISSING, 0, 0, 0) == 0, "tag");
  EXPECT(ppl_model_scan_entry(4, ppa(3, 2, 1, 5), PPL_UNIT_PROGRAMMED, 1, 1, 0xa00) != 0,
         "address mapped twice");
  EXPECT(ppl_model_scan_entry(5, ppa(4, 0, 0, 0), PPL_UNIT_PROGRAMMED, 1, 6, 0) != 0,
         "spare LPA mismatch");
  EXPECT(ppl_model_scan_entry(6, ppa(4, 0, 0, 1), PPL_UNIT_ERASED, 0, 0, 0) != 0,
         "erased unit");
  EXPECT(ppl_model_scan_entry(7, 0x80000001u, PPL_UNIT_MISSING, 0, 0, 0) != 0,
         "tag of a released slot");
  EXPECT(ppl_model_scan_entry(8, ppa(9, 0, 0, 0), PPL_UNIT_PROGRAMMED, 1, 8, 0) != 0,
         "superblock outside the geometry");
  EXPECT(ppl_model_scan_entry(9, ppa(4, 0, 0, 2), PPL_UNIT_PROGRAMMED, 1, 9, 0xa00) != 0,
         "unit with another write's data");
  EXPECT(ppl_model_scan_end() == 6, "six faults");
  EXPECT(ppl_model_scan_valid_count(3) == 3 && ppl_model_scan_valid_count(4) == 3,
         "valid counts, a doubly mapped address counted twice");
  EXPECT(ppl_model_scan_tags() == 2, "two tags");
}

static void test_crc(void)
{
  const unsigned char text[] = "123456789";
  unsigned char zeros[32];
  unsigned part;
  memset(zeros, 0, sizeof(zeros));
  EXPECT(ppl_crc32c(text, 9) == 0xe3069283u, "check value of CRC-32C");
  EXPECT(ppl_crc32c(zeros, 32) == 0x8a9136aau, "32 zero bytes");
  part = ppl_crc32c_update(0, text, 4);
  EXPECT(ppl_crc32c_update(part, text + 4, 5) == 0xe3069283u, "chained update");
}

/* log pages, built here as a writer would and read back through the parser */

static unsigned char page_buffer[65536];

static void put32(unsigned char *p, unsigned value)
{
  p[0] = (unsigned char)value;
  p[1] = (unsigned char)(value >> 8);
  p[2] = (unsigned char)(value >> 16);
  p[3] = (unsigned char)(value >> 24);
}

static void put64(unsigned char *p, unsigned long long value)
{
  put32(p, (unsigned)value);
  put32(p + 4, (unsigned)(value >> 32));
}

static void page_start(void) { memset(page_buffer, 0, sizeof(page_buffer)); }

static void page_delta(unsigned offset, unsigned long long seq, unsigned lpa, unsigned old_entry,
                       unsigned new_entry)
{
  unsigned char *r = page_buffer + offset;
  r[0] = 1;
  r[1] = 0;
  put32(r + 2, lpa);
  put32(r + 6, old_entry);
  put32(r + 10, new_entry);
  r[14] = (unsigned char)seq;
  r[15] = (unsigned char)(seq >> 8);
}

static unsigned page_mount;

static void page_finish(unsigned page_no, unsigned long long first_seq, unsigned records,
                        int segment, unsigned long long snapshot_seq)
{
  unsigned char *t = page_buffer + 65536 - 64;
  put32(t, 0x474c5050u);
  t[4] = 1;
  t[5] = segment >= 0 ? 1 : 0;
  put32(t + 8, page_mount);
  put32(t + 12, page_no);
  put64(t + 16, first_seq);
  t[24] = (unsigned char)records;
  t[25] = (unsigned char)(records >> 8);
  put32(t + 28, segment >= 0 ? (unsigned)segment : 0);
  put64(t + 32, snapshot_seq);
  put32(page_buffer + 65532, ppl_crc32c(page_buffer, 65532));
}

static int page_feed(int position)
{
  int beat;
  ppl_log_page_begin(position);
  for (beat = 0; beat < 2048; beat++) {
    uint32_t words[8];
    int w;
    for (w = 0; w < 8; w++) {
      const unsigned char *p = page_buffer + beat * 32 + w * 4;
      words[w] = (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) |
                 ((uint32_t)p[3] << 24);
    }
    ppl_log_page_beat(beat, words);
  }
  return ppl_log_page_end();
}

/* one log page and one anchor in the testbench's saved flash format */
static void test_log_file(void)
{
  FILE *file = fopen("test_model_nand.txt", "w");
  unsigned char anchor[64];
  int unit;
  int beat;
  int byte;

  page_mount = 4;
  page_start();
  page_delta(0, 1, 9, 0xffffffffu, ppa(5, 0, 0, 2));
  page_finish(0, 1, 1, -1, 0);

  memset(anchor, 0, sizeof(anchor));
  put32(anchor, 0x474c5050u);
  anchor[4] = 4;
  anchor[6] = 1;
  put64(anchor + 8, 3);
  put32(anchor + 16, 4);
  put32(anchor + 20, 0);
  anchor[32] = 1;
  put32(anchor + 60, ppl_crc32c(anchor, 60));

  fprintf(file, "ppl_nand 8 32\n");
  fprintf(file, "B %d 1 0 0 2 1 0\n", 3 * 32 + 1);
  fprintf(file, "P 0 0 1 0\n");
  for (unit = 0; unit < 16; unit++) {
    fprintf(file, "U %d 0 0 %x 1234 128\n", unit, unit);
    for (beat = 0; beat < 128; beat++) {
      fprintf(file, "D %d ", beat);
      for (byte = 31; byte >= 0; byte--) {
        fprintf(file, "%02x", page_buffer[(unit * 128 + beat) * 32 + byte]);
      }
      fprintf(file, "\n");
    }
  }
  fprintf(file, "B %d 1 0 0 2 1 0\n", 2 * 32);
  fprintf(file, "P 0 0 1 0\n");
  fprintf(file, "U 0 0 0 0 99 2\n");
  for (beat = 0; beat < 2; beat++) {
    fprintf(file, "D %d ", beat);
    for (byte = 31; byte >= 0; byte--) {
      fprintf(file, "%02x", anchor[beat * 32 + byte]);
    }
    fprintf(file, "\n");
  }
  fclose(file);

  ppl_log_reset(LPAS, SEGMENT_ENTRIES, SUPERBLOCKS, 64);
  EXPECT(ppl_log_load_file("test_model_nand.txt", 1, 4, 8) == 1, "saved flash: one log page");
  EXPECT(ppl_log_anchor_found() && ppl_log_anchor_number() == 3 && ppl_log_anchor_mount() == 4,
         "saved flash: the anchor");
  EXPECT(ppl_log_anchor_start_position(1, 8, 8) == 0 && ppl_log_position_of(0) == 3,
         "saved flash: positions");
  EXPECT(ppl_log_replay(0, 0, 4, 1) == 1 && ppl_log_entry(9) == ppa(5, 0, 0, 2),
         "saved flash: replayed");
  remove("test_model_nand.txt");
}

static void test_log(void)
{
  int i;
  ppl_log_reset(LPAS, SEGMENT_ENTRIES, SUPERBLOCKS, 32);
  page_mount = 1;

  page_start();
  page_delta(0, 1, 5, 0xffffffffu, ppa(2, 0, 0, 0));
  page_delta(16, 2, 6, 0xffffffffu, ppa(2, 0, 0, 1));
  page_finish(10, 1, 2, -1, 0);
  EXPECT(page_feed(0) == PPL_PAGE_LOG, "page 10");

  page_start();
  for (i = 0; i < SEGMENT_ENTRIES; i++) {
    put32(page_buffer + 4 * i, 0xffffffffu);
  }
  put32(page_buffer + 4 * 5, ppa(2, 0, 0, 0));
  put32(page_buffer + 4 * 6, ppa(2, 0, 0, 1));
  page_delta(64, 3, 5, ppa(2, 0, 0, 0), ppa(3, 1, 2, 3));
  page_delta(80, 4, 20, 0xffffffffu, ppa(3, 1, 2, 4));
  page_finish(11, 3, 2, 0, 2);
  EXPECT(page_feed(1) == PPL_PAGE_LOG, "page 11 with a segment");

  page_start();
  page_delta(0, 5, 6, ppa(2, 0, 0, 1), 0xffffffffu);
  page_finish(12, 5, 1, -1, 0);
  page_buffer[100] ^= 1;
  EXPECT(page_feed(2) == PPL_PAGE_BAD_CRC, "torn copy of page 12");

  page_start();
  page_delta(0, 6, 7, 0xffffffffu, ppa(3, 1, 3, 0));
  page_finish(13, 6, 1, -1, 0);
  EXPECT(page_feed(3) == PPL_PAGE_LOG, "page 13 after the tear");

  EXPECT(ppl_log_replay(10, 0, 4, 1) == 2, "replay stops at the torn page");
  EXPECT(ppl_log_entry(5) == ppa(3, 1, 2, 3), "delta after the snapshot");
  EXPECT(ppl_log_entry(6) == ppa(2, 0, 0, 1), "torn page discarded");
  EXPECT(ppl_log_entry(7) == 0xffffffffu, "records after the torn page discarded");
  EXPECT(ppl_log_history_errors() == 0, "old entries agree");
  EXPECT(ppl_log_valid_count(3) == 2 && ppl_log_valid_count(2) == 1, "valid counts");
  EXPECT(ppl_log_last_seq() == 4, "last sequence");
  EXPECT(ppl_log_deltas() == 4 && ppl_log_records() == 4 && ppl_log_segment_pages() == 1 &&
             ppl_log_log_pages() == 2,
         "deltas, records and segment pages replayed");
  EXPECT(ppl_log_applied_pages() == 2 && ppl_log_applied_records(0) == 2 &&
             ppl_log_applied_records(1) == 2 && ppl_log_applied_records(2) == -1,
         "records of each page replayed");
  EXPECT(ppl_log_max_mount() == 1 && !ppl_log_counts_from_summary(), "mount, no commit page");

  page_start();
  page_delta(0, 5, 6, ppa(2, 0, 0, 1), 0xffffffffu);
  page_finish(12, 5, 1, -1, 0);
  EXPECT(page_feed(5) == PPL_PAGE_LOG, "rewritten page 12");
  EXPECT(ppl_log_replay(10, 0, 4, 1) == 4, "rewritten page found within the window");
  EXPECT(ppl_log_entry(6) == 0xffffffffu && ppl_log_entry(7) == ppa(3, 1, 3, 0),
         "rewrite applied");
  EXPECT(ppl_log_replay(10, 0, 2, 1) == 2, "rewrite beyond the window ends the log");

  page_start();
  page_delta(0, 7, 9, ppa(1, 1, 1, 1), ppa(3, 1, 3, 1));
  page_finish(14, 7, 1, -1, 0);
  page_feed(6);
  ppl_log_replay(10, 0, 4, 1);
  EXPECT(ppl_log_history_errors() == 1, "old entry that the history does not hold");

  /* a later mount's page of the same number wins, an older mount after it is rejected */
  page_start();
  page_delta(0, 8, 30, 0xffffffffu, ppa(4, 0, 1, 0));
  page_finish(15, 8, 1, -1, 0);
  page_feed(7);
  page_mount = 2;
  page_start();
  page_delta(0, 8, 31, 0xffffffffu, ppa(4, 0, 1, 1));
  page_finish(15, 8, 1, -1, 0);
  page_feed(8);
  page_mount = 1;
  page_start();
  page_delta(0, 9, 32, 0xffffffffu, ppa(4, 0, 1, 2));
  page_finish(16, 9, 1, -1, 0);
  page_feed(9);
  EXPECT(ppl_log_replay(10, 0, 4, 1) == 6, "older mount after a newer one ends the log");
  EXPECT(ppl_log_entry(31) == ppa(4, 0, 1, 1) && ppl_log_entry(30) == 0xffffffffu,
         "highest mount number taken");
  EXPECT(ppl_log_rejected() == 1, "one page rejected for its mount number");

  page_mount = 2;
  page_start();
  page_delta(0, 9, 33, 0xffffffffu, ppa(4, 0, 1, 3));
  page_finish(16, 9, 1, -1, 0);
  page_buffer[14] ^= 1;
  put32(page_buffer + 65532, ppl_crc32c(page_buffer, 65532));
  EXPECT(page_feed(10) == PPL_PAGE_LOG, "copy with a broken sequence passes its CRC");
  page_start();
  page_delta(0, 9, 34, 0xffffffffu, ppa(4, 0, 1, 4));
  page_finish(16, 9, 1, -1, 0);
  page_feed(11);
  EXPECT(ppl_log_replay(10, 0, 4, 1) == 7, "next candidate taken after a broken one");
  EXPECT(ppl_log_entry(34) == ppa(4, 0, 1, 4) && ppl_log_entry(33) == 0xffffffffu,
         "the copy whose records follow its first sequence is applied");

  /* a summary page: no records, one 16-byte entry per superblock */
  page_start();
  put32(page_buffer + 16 * 3, 5u);
  put32(page_buffer + 16 * 3 + 4,
        (2u >> 1) | (7u << (51 - 32)) | (4u << (55 - 32)) | (1u << (54 - 32)));
  put32(page_buffer + 16 * 3 + 8, 0x10u);
  page_finish(17, 10, 0, -1, 0);
  page_buffer[65536 - 64 + 4] = 2;
  put32(page_buffer + 65532, ppl_crc32c(page_buffer, 65532));
  EXPECT(page_feed(12) == PPL_PAGE_OTHER, "summary page accepted");
  EXPECT(ppl_log_replay(10, 0, 4, 1) == 8, "summary takes the next page number");
  EXPECT(ppl_log_summary_seen() && ppl_log_summary_page_no() == 17, "summary applied");
  EXPECT(ppl_log_summary_valid(3) == 5 && ppl_log_summary_state(3) == 4,
         "summary valid count and state");
  EXPECT(ppl_log_sb_erase_count(3) == 2 && ppl_log_sb_bad_dies(3) == 0x10,
         "summary erase count and bad dies");
  EXPECT(ppl_log_position_of(17) == 12 && ppl_log_position_of(99) == -1, "position lookup");

  /* a commit page naming that summary supplies the counts only with the same mount number */
  page_start();
  page_buffer[16] = 1;
  put32(page_buffer + 20, 17);
  page_finish(18, 10, 0, -1, 0);
  page_buffer[65536 - 64 + 4] = 3;
  page_buffer[65536 - 64 + 5] = 2;
  put32(page_buffer + 65532, ppl_crc32c(page_buffer, 65532));
  EXPECT(page_feed(13) == PPL_PAGE_OTHER, "commit page accepted");
  EXPECT(ppl_log_replay(10, 0, 4, 1) == 9 && ppl_log_counts_from_summary(),
         "counts from the summary its commit page names");
  EXPECT(ppl_log_max_mount() == 2 && ppl_log_max_mount_read() == 2, "highest mount number");
  page_mount = 3;
  page_start();
  page_finish(19, 10, 0, -1, 0);
  EXPECT(page_feed(14) == PPL_PAGE_LOG, "empty page of a later mount");
  EXPECT(ppl_log_replay(10, 0, 4, 1) == 10 && !ppl_log_counts_from_summary(),
         "no counts from a summary when the commit page is not last");

  /* the start that the log-space rule gives: segment 0 snapshotted at page 11, the summary at 17 */
  EXPECT(ppl_log_segments_unsnapped() == LPAS / SEGMENT_ENTRIES - 1, "segments without a snapshot");
  EXPECT(ppl_log_rule_start(10) == 10 && ppl_log_rule_start(12) == 11,
         "rule start at the oldest snapshot, unsnapped segments at the replay start");
  test_log_file();
}

/* estimator arithmetic against the double-precision model at every ADC code */
static void test_energy(void)
{
  static const double caps[3] = {0.0047, 0.00094, 0.020};
  static const double lsbs[2] = {0.0089, 0.0025};
  static const int vmins[3] = {0, 1200, 2900};
  double worst = 0.0;
  int c;
  int l;
  int v;
  int code;

  for (c = 0; c < 3; c++) {
    for (l = 0; l < 2; l++) {
      for (v = 0; v < 3; v++) {
        unsigned cap = (unsigned)(caps[c] * 4294967296.0);
        unsigned lsb = (unsigned)(lsbs[l] * 4294967296.0);
        for (code = 0; code < 4096; code++) {
          unsigned long long exact = ppl_energy_units(cap, lsb, vmins[v], code);
          double joules = ppl_energy_reg_joules(cap, lsb, vmins[v], code);
          double physical = ppl_energy_joules(caps[c], lsbs[l], vmins[v], code);
          double error = ppl_energy_error(exact, cap, lsb, vmins[v], code);
          if (error > worst) {
            worst = error;
          }
          if (ppl_energy_check(exact, cap, lsb, vmins[v], code) != PPL_NRG_OK) {
            failures++;
            printf("FAIL exact estimate rejected at code %d\n", code);
          }
          if (code > vmins[v]) {
            if (ppl_energy_check(exact + 1, cap, lsb, vmins[v], code) != PPL_NRG_ABOVE) {
              failures++;
              printf("FAIL estimate one unit high accepted at code %d\n", code);
            }
            if (ppl_energy_check((unsigned long long)((double)exact * 0.997), cap, lsb,
                                 vmins[v], code) != PPL_NRG_LOW) {
              failures++;
              printf("FAIL estimate 0.3%% low accepted at code %d\n", code);
            }
            if (physical <= 0.0 || joules / physical > 1.0 + 1e-6 ||
                joules / physical < 1.0 - 1e-6) {
              failures++;
              printf("FAIL register encoding far from the physical value at code %d\n", code);
            }
          } else if (exact != 0 || ppl_energy_check(1, cap, lsb, vmins[v], code) != PPL_NRG_ABOVE) {
            failures++;
            printf("FAIL nonzero energy at or below VMIN, code %d\n", code);
          }
          checks += 3;
        }
      }
    }
  }
  printf("energy: worst shortfall of the exact floor %.3g\n", worst);
  EXPECT(worst < 0.0025, "flooring in 2^-40 J units stays within 0.25%");
  EXPECT(ppl_energy_units(0xffffffffu, 0xffffffffu, 0, 4095) == 0xffffffffffffull &&
             ppl_energy_check(0xffffffffffffull, 0xffffffffu, 0xffffffffu, 0, 4095) ==
                 PPL_NRG_OK,
         "estimate past 48 bits reads as all ones");
  EXPECT(ppl_cap_measured(0.5, 0.002, 12.0, 10.0) > 0.49999e-3 &&
             ppl_cap_measured(0.5, 0.002, 12.0, 10.0) < 0.50001e-3,
         "C = I dt / dV");
}

/* ceiling, fixed debt and write cost of the admission rule */
static void test_admission(void)
{
  unsigned long long fixed = ppl_nrg_fixed_debt(100, 40, 30, 1000);
  EXPECT(ppl_nrg_ceiling(0xffffffffffffull, 0xffff) == 0xfffeffffffffull,
         "ceiling of the largest estimate at the largest headroom");
  EXPECT(ppl_nrg_ceiling(1000, 0x8000) == 500 && ppl_nrg_ceiling(1001, 0x8000) == 500,
         "ceiling rounds down");
  EXPECT(fixed == 256ull * (1000 + 200 + 30), "fixed terms use the dearer program twice");
  EXPECT(ppl_nrg_write_cost(100, 40, 30, 0, 0) == 256ull * 130, "first write opens a stripe and a page");
  EXPECT(ppl_nrg_write_cost(100, 40, 30, 1, 1) == 0, "second write costs nothing");
  EXPECT(ppl_nrg_write_cost(40, 100, 30, 16, 5) == 256ull * 100, "seventeenth write opens a stripe");
  EXPECT(ppl_nrg_write_cost(100, 40, 30, 3, 4092) == 256ull * 30, "record 4,093 opens a page");
  EXPECT(ppl_nrg_admits(fixed, 256ull * 130, fixed + 256ull * 130) &&
             !ppl_nrg_admits(fixed, 256ull * 130, fixed + 256ull * 130 - 1),
         "a step that reaches the ceiling exactly is admitted");
}

static void test_gc_score(void)
{
  /* age 9,000 at u = 1/4 scores 13,500, age 3,000 at u = 3/16 scores 6,500 */
  EXPECT(ppl_gc_compare(9000, 512, 2048, 3000, 384, 2048) == 1, "older and fuller wins");
  EXPECT(ppl_gc_compare(3000, 384, 2048, 9000, 512, 2048) == -1, "the same pair reversed");
  EXPECT(ppl_gc_compare(1000, 1024, 2048, 1000, 1024, 2048) == 0, "equal scores");
  EXPECT(ppl_gc_compare(3000, 1024, 2048, 1000, 512, 2048) == 0, "3000 * 1/1 against 1000 * 3/1");
  EXPECT(ppl_gc_compare(5, 2048, 2048, 0, 1, 2048) == 0, "full and new both score zero");
  EXPECT(ppl_gc_compare(1, 1, 2048, 1000000, 2047, 2048) == 1, "nearly empty beats nearly full");
  EXPECT(ppl_gc_compare(1LL << 40, 1, 1u << 22, (1LL << 40) - 1, 1, 1u << 22) == 1,
         "products past 64 bits");
  EXPECT(ppl_gc_compare(1000, 512, 2048, 1000, 512, 1536) == 1,
         "the same valid count in a smaller superblock scores lower");
}

int main(void)
{
  test_basic();
  test_status_checks();
  test_slot_rules();
  test_collisions();
  test_long_trim();
  test_power_fail();
  test_unclean_reset();
  test_fatal();
  test_media_error();
  test_scan();
  test_crc();
  test_log();
  test_energy();
  test_admission();
  test_gc_score();
  printf("model self-test: %d checks\n", checks);
  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}
