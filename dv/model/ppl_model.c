#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ppl_model.h"

#define MAX_CANDIDATES 64
#define MAX_NOTES 32
#define NOTE_KEY_BYTES 32
#define CMD_IDS 65536
#define SLOT_BITS 11
#define LPA_BITS 31
#define UNIT_ADDR_BITS 28
#define PPA_SB_SHIFT 21
#define PPA_PAGE_SHIFT 10
#define PPA_DIE_SHIFT 4
#define ENTRY_UNMAPPED 0xffffffffu
#define ENTRY_TAG_BIT 0x80000000u

#define BIT(status) (1u << (status))

enum { EFFECT_NONE = 0, EFFECT_FULL = 1, EFFECT_UNKNOWN = 2 };
enum { DOUBT_NONE = 0, DOUBT_MAYBE = 1, DOUBT_CERTAIN = 2 };

typedef struct {
  int count;
  unsigned long long token[MAX_CANDIDATES];
} value_set_t;

typedef struct {
  int in_use;
  int opcode;
  int cmd_id;
  unsigned long long order;
  unsigned lpa;
  unsigned count;
  int slot;
  unsigned long long token;
  long long cycle;
  unsigned allowed;
  int may_fail;
  int done;
  int effect;
  int refs;
  int live;
  int next_free;
} op_t;

typedef struct {
  value_set_t settled;
  int *list;
  int head;
  int tail;
  int cap;
  unsigned long long *history;
  int history_count;
  int history_cap;
  int media_allow;
} lpa_state_t;

typedef struct {
  int owner;
  int owed;
  int write_pending;
  int write_cmd;
  unsigned long long token;
  int lpa;
  int op;
  long long released_cycle;
} slot_state_t;

typedef struct {
  unsigned long long token;
  int slot;
  int lpa;
} token_info_t;

/* a named value carried across restarts beside the expected contents */
typedef struct {
  char key[NOTE_KEY_BYTES];
  long long value;
} note_t;

typedef struct {
  int lpas;
  int slots;
  int host_streams;
  int superblocks;
  int dies;
  int tlc_pages;
  int slc_pages;
  int segment_entries;

  int mounted;
  int pf_state;
  long long pf_cycle;
  int fatal_state;
  long long fatal_cycle;
  int window;

  op_t *ops;
  int op_cap;
  int op_free;
  unsigned long long order;

  int cmd_op[CMD_IDS];
  int outstanding;

  lpa_state_t *lpa;
  slot_state_t *slot;

  token_info_t *tokens;
  unsigned token_cap;
  unsigned token_count;

  int errors;
  char message[1024];

  note_t notes[MAX_NOTES];
  int note_count;

  unsigned *scan_valid;
  unsigned *scan_ppa_keys;
  unsigned scan_ppa_cap;
  int scan_tags;
  int scan_errors;
} model_t;

static model_t *m;

static void fail(const char *format, ...)
{
  va_list args;
  va_start(args, format);
  vsnprintf(m->message, sizeof(m->message), format, args);
  va_end(args);
  m->errors++;
}

static void *grow(void *data, int *cap, int want, size_t size)
{
  int next = *cap ? *cap : 8;
  void *bigger;
  while (next < want) {
    next *= 2;
  }
  bigger = realloc(data, (size_t)next * size);
  if (!bigger) {
    fprintf(stderr, "ppl_model: out of memory\n");
    exit(2);
  }
  memset((char *)bigger + (size_t)*cap * size, 0, (size_t)(next - *cap) * size);
  *cap = next;
  return bigger;
}

/* value sets */

static int set_has(const value_set_t *set, unsigned long long token)
{
  int i;
  for (i = 0; i < set->count; i++) {
    if (set->token[i] == token) {
      return 1;
    }
  }
  return 0;
}

static void set_add(value_set_t *set, unsigned long long token)
{
  if (set_has(set, token)) {
    return;
  }
  if (set->count == MAX_CANDIDATES) {
    fail("model: more than %d possible contents for one LPA", MAX_CANDIDATES);
    return;
  }
  set->token[set->count++] = token;
}

static void set_only(value_set_t *set, unsigned long long token)
{
  set->count = 1;
  set->token[0] = token;
}

static void set_format(const value_set_t *set, char *text, size_t size)
{
  int i;
  size_t used = 0;
  text[0] = 0;
  for (i = 0; i < set->count && used + 24 < size; i++) {
    used += (size_t)snprintf(text + used, size - used, "%s%llx", i ? "," : "",
                             set->token[i]);
  }
}

/* token lookup */

static unsigned token_hash(unsigned long long token, unsigned cap)
{
  token ^= token >> 33;
  token *= 0xff51afd7ed558ccdULL;
  token ^= token >> 33;
  return (unsigned)token & (cap - 1);
}

static token_info_t *token_find(unsigned long long token)
{
  unsigned index;
  if (!m->token_cap || !token) {
    return NULL;
  }
  index = token_hash(token, m->token_cap);
  while (m->tokens[index].token) {
    if (m->tokens[index].token == token) {
      return &m->tokens[index];
    }
    index = (index + 1) & (m->token_cap - 1);
  }
  return NULL;
}

static void token_insert(unsigned long long token, int slot, int lpa);

static void token_rehash(void)
{
  token_info_t *old = m->tokens;
  unsigned old_cap = m->token_cap;
  unsigned i;
  m->token_cap = old_cap ? old_cap * 2 : 4096;
  m->tokens = (token_info_t *)calloc(m->token_cap, sizeof(token_info_t));
  m->token_count = 0;
  for (i = 0; i < old_cap; i++) {
    if (old[i].token) {
      token_insert(old[i].token, old[i].slot, old[i].lpa);
    }
  }
  free(old);
}

static void token_insert(unsigned long long token, int slot, int lpa)
{
  unsigned index;
  if ((m->token_count + 1) * 2 > m->token_cap) {
    token_rehash();
  }
  index = token_hash(token, m->token_cap);
  while (m->tokens[index].token && m->tokens[index].token != token) {
    index = (index + 1) & (m->token_cap - 1);
  }
  if (!m->tokens[index].token) {
    m->token_count++;
  }
  m->tokens[index].token = token;
  m->tokens[index].slot = slot;
  m->tokens[index].lpa = lpa;
}

/* operations */

static int op_alloc(void)
{
  int index;
  if (m->op_free < 0) {
    int old = m->op_cap;
    int i;
    m->ops = (op_t *)grow(m->ops, &m->op_cap, old + 1, sizeof(op_t));
    for (i = m->op_cap - 1; i >= old; i--) {
      m->ops[i].next_free = m->op_free;
      m->op_free = i;
    }
  }
  index = m->op_free;
  m->op_free = m->ops[index].next_free;
  memset(&m->ops[index], 0, sizeof(op_t));
  m->ops[index].in_use = 1;
  m->ops[index].slot = -1;
  return index;
}

static void op_release_if_idle(int index)
{
  op_t *op = &m->ops[index];
  if (op->in_use && op->done && !op->live && op->refs == 0) {
    op->in_use = 0;
    op->next_free = m->op_free;
    m->op_free = index;
  }
}

static void apply_effect(value_set_t *set, const op_t *op, int effect)
{
  unsigned long long value;
  if (op->opcode == PPL_OP_READ || effect == EFFECT_NONE) {
    return;
  }
  value = op->opcode == PPL_OP_WRITE ? op->token : 0;
  if (effect == EFFECT_FULL) {
    set_only(set, value);
  } else {
    set_add(set, value);
  }
}

static void history_push(lpa_state_t *state, unsigned long long token)
{
  if (state->history_count && state->history[state->history_count - 1] == token) {
    return;
  }
  if (state->history_count == state->history_cap) {
    state->history = (unsigned long long *)grow(state->history, &state->history_cap,
                                                state->history_count + 1,
                                                sizeof(unsigned long long));
  }
  state->history[state->history_count++] = token;
}

static void lpa_append(unsigned lpa, int index)
{
  lpa_state_t *state = &m->lpa[lpa];
  if (state->tail == state->cap) {
    if (state->head > 0) {
      memmove(state->list, state->list + state->head,
              (size_t)(state->tail - state->head) * sizeof(int));
      state->tail -= state->head;
      state->head = 0;
    } else {
      state->list = (int *)grow(state->list, &state->cap, state->cap + 1, sizeof(int));
    }
  }
  state->list[state->tail++] = index;
  m->ops[index].refs++;
}

static void lpa_fold(unsigned lpa)
{
  lpa_state_t *state = &m->lpa[lpa];
  while (state->head < state->tail) {
    int index = state->list[state->head];
    op_t *op = &m->ops[index];
    if (!op->done) {
      break;
    }
    apply_effect(&state->settled, op, op->effect);
    if (op->opcode != PPL_OP_READ && op->effect != EFFECT_NONE) {
      history_push(state, op->opcode == PPL_OP_WRITE ? op->token : 0);
    }
    state->head++;
    op->refs--;
    op_release_if_idle(index);
  }
  if (state->head == state->tail) {
    state->head = 0;
    state->tail = 0;
  }
}

static void candidates_before(unsigned lpa, int stop, value_set_t *set)
{
  lpa_state_t *state = &m->lpa[lpa];
  int i;
  *set = state->settled;
  for (i = state->head; i < state->tail; i++) {
    const op_t *op = &m->ops[state->list[i]];
    if (state->list[i] == stop) {
      break;
    }
    if (op->done) {
      apply_effect(set, op, op->effect);
    } else {
      apply_effect(set, op, op->may_fail ? EFFECT_UNKNOWN : EFFECT_FULL);
    }
  }
}

static int op_lpa_count(const op_t *op)
{
  return op->opcode == PPL_OP_TRIM ? (int)op->count : 1;
}

static void op_finish(int index, int effect)
{
  op_t *op = &m->ops[index];
  int i;
  int n = op_lpa_count(op);
  op->done = 1;
  op->effect = effect;
  if (op->live) {
    op->live = 0;
    m->cmd_op[op->cmd_id] = -1;
    m->outstanding--;
  }
  if (op->refs) {
    for (i = 0; i < n; i++) {
      lpa_fold(op->lpa + (unsigned)i);
    }
  }
  op_release_if_idle(index);
}

/* setup */

static void model_free(void)
{
  int i;
  if (!m) {
    return;
  }
  for (i = 0; i < m->lpas; i++) {
    free(m->lpa[i].list);
    free(m->lpa[i].history);
  }
  free(m->lpa);
  free(m->slot);
  free(m->ops);
  free(m->tokens);
  free(m->scan_valid);
  free(m->scan_ppa_keys);
  free(m);
  m = NULL;
}

int ppl_model_init(int lpas, int slots, int host_streams, int superblocks, int dies,
                   int tlc_pages, int slc_pages, int segment_entries)
{
  int i;
  model_free();
  m = (model_t *)calloc(1, sizeof(model_t));
  if (!m || lpas <= 0 || slots <= 0) {
    return -1;
  }
  m->lpas = lpas;
  m->slots = slots;
  m->host_streams = host_streams;
  m->superblocks = superblocks;
  m->dies = dies;
  m->tlc_pages = tlc_pages;
  m->slc_pages = slc_pages;
  m->segment_entries = segment_entries;
  m->window = 64;
  m->op_free = -1;
  for (i = 0; i < CMD_IDS; i++) {
    m->cmd_op[i] = -1;
  }
  m->lpa = (lpa_state_t *)calloc((size_t)lpas, sizeof(lpa_state_t));
  m->slot = (slot_state_t *)calloc((size_t)slots, sizeof(slot_state_t));
  m->scan_valid = (unsigned *)calloc((size_t)superblocks, sizeof(unsigned));
  if (!m->lpa || !m->slot || !m->scan_valid) {
    return -1;
  }
  for (i = 0; i < lpas; i++) {
    set_only(&m->lpa[i].settled, 0);
    history_push(&m->lpa[i], 0);
  }
  for (i = 0; i < slots; i++) {
    m->slot[i].owner = PPL_SLOT_HOST;
    m->slot[i].op = -1;
    m->slot[i].lpa = -1;
    m->slot[i].released_cycle = -1;
  }
  return 0;
}

void ppl_model_set_mounted(int mounted) { m->mounted = mounted; }

void ppl_model_set_window(int cycles) { m->window = cycles; }

static void mark_pending_doubtful(unsigned status)
{
  int i;
  for (i = 0; i < CMD_IDS; i++) {
    int index = m->cmd_op[i];
    if (index >= 0) {
      op_t *op = &m->ops[index];
      if (op->allowed & BIT(PPL_ST_OK)) {
        op->allowed |= BIT(status);
        op->may_fail = 1;
      }
    }
  }
}

void ppl_model_power_fail(long long cycle)
{
  if (m->pf_state != DOUBT_NONE) {
    return;
  }
  m->pf_state = DOUBT_MAYBE;
  m->pf_cycle = cycle;
  mark_pending_doubtful(PPL_ST_POWER_FAIL);
}

void ppl_model_fatal(long long cycle)
{
  if (m->fatal_state != DOUBT_NONE) {
    return;
  }
  m->fatal_state = DOUBT_MAYBE;
  m->fatal_cycle = cycle;
  mark_pending_doubtful(PPL_ST_FATAL);
}

/*
 * a reset drops every status owed, and an unclean one may lose any acknowledged
 * write that was not durable, so an LPA may come back with any version it held
 * since it was last observed
 */
void ppl_model_dut_reset(long long cycle, int clean)
{
  int i;
  (void)cycle;
  for (i = 0; i < CMD_IDS; i++) {
    if (m->cmd_op[i] >= 0) {
      op_finish(m->cmd_op[i], EFFECT_UNKNOWN);
    }
  }
  for (i = 0; i < m->lpas; i++) {
    lpa_state_t *state = &m->lpa[i];
    lpa_fold((unsigned)i);
    if (!clean) {
      int k;
      for (k = 0; k < state->history_count; k++) {
        set_add(&state->settled, state->history[k]);
      }
    }
    state->history_count = 0;
    {
      int k;
      for (k = 0; k < state->settled.count; k++) {
        history_push(state, state->settled.token[k]);
      }
    }
  }
  for (i = 0; i < m->slots; i++) {
    m->slot[i].owner = PPL_SLOT_HOST;
    m->slot[i].owed = 0;
    m->slot[i].write_pending = 0;
    m->slot[i].op = -1;
  }
  m->mounted = 0;
  m->pf_state = DOUBT_NONE;
  m->fatal_state = DOUBT_NONE;
}

/* host commands */

static int doubt_at(int state, long long since, long long cycle)
{
  if (state == DOUBT_NONE) {
    return DOUBT_NONE;
  }
  return cycle > since + m->window ? DOUBT_CERTAIN : DOUBT_MAYBE;
}

/*
 * checks run in the order opcode, mount, power fail, fatal, range, fields and
 * slot, and a stage that may or may not fire adds its status and lets the
 * later stages add theirs
 */
static unsigned predict(const op_t *op, long long cycle, unsigned stream, int read_reserved)
{
  unsigned allowed = 0;
  int doubt;

  if (op->opcode < PPL_OP_WRITE || op->opcode > PPL_OP_TRIM) {
    return BIT(PPL_ST_BAD_OPCODE);
  }
  if (!m->mounted) {
    return BIT(PPL_ST_NOT_MOUNTED);
  }

  doubt = doubt_at(m->pf_state, m->pf_cycle, cycle);
  if (doubt == DOUBT_CERTAIN) {
    return BIT(PPL_ST_POWER_FAIL);
  }
  if (doubt == DOUBT_MAYBE) {
    allowed |= BIT(PPL_ST_POWER_FAIL);
  }
  doubt = doubt_at(m->fatal_state, m->fatal_cycle, cycle);
  if (doubt == DOUBT_CERTAIN) {
    return allowed | BIT(PPL_ST_FATAL);
  }
  if (doubt == DOUBT_MAYBE) {
    allowed |= BIT(PPL_ST_FATAL);
  }

  if (op->lpa >= (unsigned)m->lpas ||
      (op->opcode == PPL_OP_TRIM &&
       (unsigned long long)op->lpa + op->count > (unsigned long long)m->lpas)) {
    return allowed | BIT(PPL_ST_LPA_RANGE);
  }

  if (op->opcode == PPL_OP_WRITE && stream >= (unsigned)m->host_streams) {
    return allowed | BIT(PPL_ST_BAD_FIELD);
  }
  if (op->opcode == PPL_OP_TRIM && op->count == 0) {
    return allowed | BIT(PPL_ST_BAD_FIELD);
  }
  if (op->opcode == PPL_OP_READ && read_reserved) {
    return allowed | BIT(PPL_ST_BAD_FIELD);
  }

  if (op->opcode == PPL_OP_WRITE) {
    const slot_state_t *slot;
    if (op->slot < 0 || op->slot >= m->slots) {
      return allowed | BIT(PPL_ST_BAD_SLOT);
    }
    slot = &m->slot[op->slot];
    if (slot->owner == PPL_SLOT_BLOCK || slot->released_cycle == cycle) {
      return allowed | BIT(PPL_ST_BAD_SLOT);
    }
    if (slot->owner == PPL_SLOT_UNKNOWN) {
      allowed |= BIT(PPL_ST_BAD_SLOT);
    }
  }
  return allowed | BIT(PPL_ST_OK);
}

int ppl_model_command(long long cycle, const uint32_t *desc, long long token)
{
  unsigned opcode = desc[0] & 0xfu;
  unsigned stream = (desc[0] >> 8) & 0x7u;
  int cmd_id = (int)(desc[0] >> 16);
  unsigned lpa = desc[1] & 0x7fffffffu;
  unsigned operand = desc[2];
  int read_reserved = (operand >> UNIT_ADDR_BITS) != 0;
  int index;
  op_t *op;
  int i;

  if (m->cmd_op[cmd_id] >= 0) {
    fail("testbench: command id %d sent again while outstanding", cmd_id);
    return -1;
  }

  index = op_alloc();
  op = &m->ops[index];
  op->opcode = (int)opcode;
  op->cmd_id = cmd_id;
  op->order = ++m->order;
  op->lpa = lpa;
  op->cycle = cycle;
  if (opcode == PPL_OP_WRITE) {
    op->slot = operand < (unsigned)m->slots ? (int)operand : -1;
    op->token = (unsigned long long)token;
  } else if (opcode == PPL_OP_TRIM) {
    op->count = operand;
  }
  op->allowed = predict(op, cycle, stream, read_reserved);
  op->may_fail = op->allowed != BIT(PPL_ST_OK);
  op->live = 1;
  m->cmd_op[cmd_id] = index;
  m->outstanding++;

  if (!(op->allowed & BIT(PPL_ST_OK))) {
    return (int)op->allowed;
  }

  if (opcode == PPL_OP_WRITE) {
    slot_state_t *slot = &m->slot[op->slot];
    if (!op->token || token_find(op->token)) {
      fail("testbench: write token %llx is zero or was used before", op->token);
    }
    token_insert(op->token, op->slot, (int)lpa);
    slot->owner = PPL_SLOT_BLOCK;
    slot->owed = 1;
    slot->write_pending = 1;
    slot->write_cmd = cmd_id;
    slot->token = op->token;
    slot->lpa = (int)lpa;
    slot->op = index;
  }
  for (i = 0; i < op_lpa_count(op); i++) {
    lpa_append(lpa + (unsigned)i, index);
  }
  return (int)op->allowed;
}

/* completions */

static int release_slot(long long cycle, int slot)
{
  slot_state_t *state;
  if (slot >= m->slots) {
    fail("release of slot %d, beyond the %d slots", slot, m->slots);
    return 1;
  }
  state = &m->slot[slot];
  if (state->owner != PPL_SLOT_BLOCK) {
    fail("release of slot %d, which the block does not hold", slot);
    return 1;
  }
  if (state->write_pending) {
    fail("release of slot %d before the completion of its write (command %d)", slot,
         state->write_cmd);
  }
  state->owner = PPL_SLOT_HOST;
  state->owed = 0;
  state->op = -1;
  state->released_cycle = cycle;
  return 0;
}

static int check_read(int index, int status, int hit, int unmapped, int slot,
                      unsigned long long seen)
{
  op_t *op = &m->ops[index];
  lpa_state_t *state = &m->lpa[op->lpa];
  value_set_t set;
  char text[512];
  int at_head;

  if (status != PPL_ST_OK) {
    return 0;
  }
  if (hit && unmapped) {
    fail("read %d of LPA %u: buffer hit and unmapped both set", op->cmd_id, op->lpa);
    return 1;
  }
  candidates_before(op->lpa, index, &set);
  set_format(&set, text, sizeof(text));

  if (unmapped) {
    if (!set_has(&set, 0)) {
      fail("read %d of LPA %u: unmapped, expected one of {%s}", op->cmd_id, op->lpa, text);
      return 1;
    }
    seen = 0;
  } else if (hit) {
    const token_info_t *info = token_find(seen);
    if (slot >= m->slots || m->slot[slot].owner != PPL_SLOT_BLOCK) {
      fail("read %d of LPA %u: buffer hit on slot %d, which the block does not hold",
           op->cmd_id, op->lpa, slot);
      return 1;
    }
    if (m->slot[slot].token != seen || !info || info->slot != slot ||
        info->lpa != (int)op->lpa) {
      fail("read %d of LPA %u: buffer hit on slot %d holding %llx, which is not a write "
           "of this LPA in that slot",
           op->cmd_id, op->lpa, slot, seen);
      return 1;
    }
    if (!set_has(&set, seen)) {
      fail("read %d of LPA %u: buffer hit on %llx, expected one of {%s}", op->cmd_id,
           op->lpa, seen, text);
      return 1;
    }
  } else if (!seen || !set_has(&set, seen)) {
    fail("read %d of LPA %u: data %llx, expected one of {%s}", op->cmd_id, op->lpa, seen,
         text);
    return 1;
  }

  at_head = state->head < state->tail && state->list[state->head] == index;
  if (at_head && state->settled.count > 1) {
    set_only(&state->settled, seen);
    state->history_count = 0;
    history_push(state, seen);
  }
  return 0;
}

static int host_completion(long long cycle, int cmd_id, int status, int hit, int unmapped,
                           int slot, unsigned long long seen)
{
  int index = m->cmd_op[cmd_id];
  op_t *op;
  unsigned allowed;
  int effect = EFFECT_NONE;
  int errors = m->errors;

  (void)cycle;
  if (index < 0) {
    fail("completion for command id %d, which is not outstanding", cmd_id);
    return 1;
  }
  op = &m->ops[index];
  allowed = op->allowed;
  if (op->opcode == PPL_OP_READ && (allowed & BIT(PPL_ST_OK)) &&
      m->lpa[op->lpa].media_allow > 0) {
    allowed |= BIT(PPL_ST_MEDIA_ERROR);
  }
  if (status > 15 || !(allowed & BIT(status))) {
    fail("command %d (opcode %d, LPA %u): status %d, allowed mask %x", cmd_id, op->opcode,
         op->lpa, status, allowed);
  } else if (op->opcode == PPL_OP_READ) {
    check_read(index, status, hit, unmapped, slot, seen);
    if (status == PPL_ST_MEDIA_ERROR) {
      m->lpa[op->lpa].media_allow--;
    }
  } else if (hit || unmapped) {
    fail("command %d (opcode %d): buffer hit or unmapped set on a non-read completion",
         cmd_id, op->opcode);
  }
  if (status != PPL_ST_OK && (hit || unmapped) && op->opcode == PPL_OP_READ) {
    fail("command %d: buffer hit or unmapped set with status %d", cmd_id, status);
  }

  /*
   * a write refused before admission leaves its slot with the host, while one
   * that ends fatal may have been admitted and then keeps its slot until reset
   */
  if (op->opcode == PPL_OP_WRITE) {
    if (status == PPL_ST_OK) {
      effect = EFFECT_FULL;
    }
    if (op->slot >= 0 && m->slot[op->slot].op == index) {
      m->slot[op->slot].write_pending = 0;
    }
    if (status != PPL_ST_OK && op->slot >= 0 && m->slot[op->slot].op == index) {
      m->slot[op->slot].owed = 0;
      m->slot[op->slot].owner = status == PPL_ST_FATAL ? PPL_SLOT_UNKNOWN : PPL_SLOT_HOST;
      m->slot[op->slot].op = -1;
    }
  } else if (op->opcode == PPL_OP_TRIM) {
    if (status == PPL_ST_OK) {
      effect = EFFECT_FULL;
    } else if (status == PPL_ST_POWER_FAIL || status == PPL_ST_FATAL) {
      effect = EFFECT_UNKNOWN;
    }
  }
  if (op->opcode == PPL_OP_WRITE && op->slot >= 0 && m->slot[op->slot].op == index) {
    m->slot[op->slot].op = -1;
  }
  op_finish(index, effect);
  return m->errors != errors;
}

int ppl_model_completion(long long cycle, unsigned long long cpl, long long token_seen)
{
  int kind = (int)(cpl & 0x3u);
  unsigned reserved0 = (unsigned)(cpl >> 2) & 0x3u;
  int status = (int)(cpl >> 4) & 0xf;
  int hit = (int)(cpl >> 8) & 1;
  int unmapped = (int)(cpl >> 9) & 1;
  unsigned reserved1 = (unsigned)(cpl >> 10) & 0x3fu;
  int cmd_id = (int)(cpl >> 16) & 0xffff;
  int slot = (int)(cpl >> 32) & 0x7ff;
  unsigned long long reserved2 = cpl >> 43;
  int errors = m->errors;

  if (reserved0 || reserved1 || reserved2) {
    fail("completion %016llx has reserved bits set", cpl);
  }
  if (kind == PPL_CPL_RELEASE) {
    if (status || hit || unmapped || cmd_id) {
      fail("release of slot %d carries status %d hit %d unmapped %d command id %d", slot,
           status, hit, unmapped, cmd_id);
    }
    release_slot(cycle, slot);
  } else if (kind == PPL_CPL_HOST) {
    if (!hit && slot) {
      fail("completion of command %d names slot %d without a buffer hit", cmd_id, slot);
    }
    host_completion(cycle, cmd_id, status, hit, unmapped, slot,
                    (unsigned long long)token_seen);
  } else {
    fail("completion %016llx has unknown kind %d", cpl, kind);
  }
  return m->errors != errors;
}

void ppl_model_allow_media_error(int lpa)
{
  if (lpa >= 0 && lpa < m->lpas) {
    m->lpa[lpa].media_allow++;
  }
}

/* queries */

int ppl_model_outstanding(void) { return m->outstanding; }

int ppl_model_cmd_busy(int cmd_id) { return m->cmd_op[cmd_id & 0xffff] >= 0; }

int ppl_model_cmd_opcode(int cmd_id)
{
  int index = m->cmd_op[cmd_id & 0xffff];
  return index < 0 ? -1 : m->ops[index].opcode;
}

int ppl_model_cmd_lpa(int cmd_id)
{
  int index = m->cmd_op[cmd_id & 0xffff];
  return index < 0 ? -1 : (int)m->ops[index].lpa;
}

unsigned ppl_model_cmd_operand(int cmd_id)
{
  int index = m->cmd_op[cmd_id & 0xffff];
  if (index < 0) {
    return 0;
  }
  return m->ops[index].opcode == PPL_OP_TRIM ? m->ops[index].count
                                             : (unsigned)m->ops[index].slot;
}

int ppl_model_slot_owner(int slot)
{
  return slot >= 0 && slot < m->slots ? m->slot[slot].owner : -1;
}

long long ppl_model_slot_token(int slot)
{
  return slot >= 0 && slot < m->slots ? (long long)m->slot[slot].token : 0;
}

int ppl_model_slot_lpa(int slot)
{
  return slot >= 0 && slot < m->slots ? m->slot[slot].lpa : -1;
}

/* slots that the block must still give back: writes not refused */
int ppl_model_block_slots(void)
{
  int i;
  int count = 0;
  for (i = 0; i < m->slots; i++) {
    if (m->slot[i].owner == PPL_SLOT_BLOCK && m->slot[i].owed) {
      count++;
    }
  }
  return count;
}

int ppl_model_candidate_count(int lpa)
{
  value_set_t set;
  if (lpa < 0 || lpa >= m->lpas) {
    return 0;
  }
  candidates_before((unsigned)lpa, -1, &set);
  return set.count;
}

long long ppl_model_candidate(int lpa, int index)
{
  value_set_t set;
  if (lpa < 0 || lpa >= m->lpas) {
    return 0;
  }
  candidates_before((unsigned)lpa, -1, &set);
  return index >= 0 && index < set.count ? (long long)set.token[index] : 0;
}

int ppl_model_content_ok(int lpa, long long token)
{
  value_set_t set;
  if (lpa < 0 || lpa >= m->lpas) {
    return 0;
  }
  candidates_before((unsigned)lpa, -1, &set);
  return set_has(&set, (unsigned long long)token);
}

int ppl_model_lpa_busy(int lpa)
{
  return lpa >= 0 && lpa < m->lpas && m->lpa[lpa].head < m->lpa[lpa].tail;
}

void ppl_model_observe(int lpa, long long token)
{
  lpa_state_t *state;
  if (lpa < 0 || lpa >= m->lpas) {
    return;
  }
  state = &m->lpa[lpa];
  if (state->head < state->tail) {
    return;
  }
  if (!set_has(&state->settled, (unsigned long long)token)) {
    fail("LPA %d observed holding %llx, which no acknowledged write left there", lpa, token);
    return;
  }
  set_only(&state->settled, (unsigned long long)token);
  state->history_count = 0;
  history_push(state, (unsigned long long)token);
}

/* only settled content is kept, so save after ppl_model_dut_reset folded every pending operation */
int ppl_model_save(const char *path)
{
  FILE *file = fopen(path, "w");
  int i;
  int k;
  if (!file) {
    fail("cannot write %s", path);
    return 1;
  }
  fprintf(file, "ppl_model %d\n", m->lpas);
  for (i = 0; i < m->note_count; i++) {
    fprintf(file, "note %s %lld\n", m->notes[i].key, m->notes[i].value);
  }
  for (i = 0; i < m->lpas; i++) {
    const lpa_state_t *state = &m->lpa[i];
    if (state->settled.count == 1 && state->settled.token[0] == 0 &&
        state->history_count == 1 && state->history[0] == 0) {
      continue;
    }
    fprintf(file, "%d %d", i, state->settled.count);
    for (k = 0; k < state->settled.count; k++) {
      fprintf(file, " %llx", state->settled.token[k]);
    }
    fprintf(file, " %d", state->history_count);
    for (k = 0; k < state->history_count; k++) {
      fprintf(file, " %llx", state->history[k]);
    }
    fprintf(file, "\n");
  }
  fclose(file);
  return 0;
}

int ppl_model_load(const char *path)
{
  FILE *file = fopen(path, "r");
  int lpas;
  int lpa;
  if (!file) {
    fail("cannot read %s", path);
    return 1;
  }
  if (fscanf(file, "ppl_model %d", &lpas) != 1 || lpas != m->lpas) {
    fclose(file);
    fail("%s holds no model state for %d LPAs", path, m->lpas);
    return 1;
  }
  for (;;) {
    char key[NOTE_KEY_BYTES];
    long long value;
    if (fscanf(file, " note %31s %lld", key, &value) != 2) {
      break;
    }
    ppl_model_note_set(key, value);
  }
  while (fscanf(file, "%d", &lpa) == 1) {
    lpa_state_t *state;
    int count;
    int k;
    unsigned long long token;
    if (lpa < 0 || lpa >= m->lpas || fscanf(file, "%d", &count) != 1) {
      break;
    }
    state = &m->lpa[lpa];
    state->settled.count = 0;
    for (k = 0; k < count && fscanf(file, "%llx", &token) == 1; k++) {
      set_add(&state->settled, token);
    }
    state->history_count = 0;
    if (fscanf(file, "%d", &count) != 1) {
      break;
    }
    for (k = 0; k < count && fscanf(file, "%llx", &token) == 1; k++) {
      history_push(state, token);
    }
  }
  fclose(file);
  return 0;
}

void ppl_model_note_set(const char *key, long long value)
{
  int i;
  for (i = 0; i < m->note_count; i++) {
    if (strcmp(m->notes[i].key, key) == 0) {
      m->notes[i].value = value;
      return;
    }
  }
  if (m->note_count == MAX_NOTES || strlen(key) >= NOTE_KEY_BYTES || strchr(key, ' ')) {
    fail("model: no room for note %s", key);
    return;
  }
  strcpy(m->notes[m->note_count].key, key);
  m->notes[m->note_count].value = value;
  m->note_count++;
}

long long ppl_model_note(const char *key)
{
  int i;
  for (i = 0; i < m->note_count; i++) {
    if (strcmp(m->notes[i].key, key) == 0) {
      return m->notes[i].value;
    }
  }
  return 0;
}

int ppl_model_errors(void) { return m ? m->errors : 0; }

const char *ppl_model_message(void) { return m ? m->message : "model not initialized"; }

/* placement scan over the block's own map */

static int scan_ppa_insert(unsigned ppa)
{
  unsigned key = ppa + 1;
  unsigned index;
  if (!m->scan_ppa_keys) {
    m->scan_ppa_cap = 1024;
    while (m->scan_ppa_cap < (unsigned)m->lpas * 2) {
      m->scan_ppa_cap *= 2;
    }
    m->scan_ppa_keys = (unsigned *)calloc(m->scan_ppa_cap, sizeof(unsigned));
  }
  index = token_hash(key, m->scan_ppa_cap);
  while (m->scan_ppa_keys[index]) {
    if (m->scan_ppa_keys[index] == key) {
      return 0;
    }
    index = (index + 1) & (m->scan_ppa_cap - 1);
  }
  m->scan_ppa_keys[index] = key;
  return 1;
}

static void scan_fail(int lpa, unsigned entry, const char *what)
{
  m->scan_errors++;
  fail("map entry of LPA %d is %08x: %s", lpa, entry, what);
}

void ppl_model_scan_begin(void)
{
  memset(m->scan_valid, 0, (size_t)m->superblocks * sizeof(unsigned));
  if (m->scan_ppa_keys) {
    memset(m->scan_ppa_keys, 0, m->scan_ppa_cap * sizeof(unsigned));
  }
  m->scan_tags = 0;
  m->scan_errors = 0;
}

int ppl_model_scan_entry(int lpa, unsigned entry, int unit_state, int spare_valid,
                         int spare_lpa, long long token)
{
  int errors = m->scan_errors;
  int quiet = !ppl_model_lpa_busy(lpa);

  if (entry == ENTRY_UNMAPPED) {
    if (quiet && !ppl_model_content_ok(lpa, 0)) {
      scan_fail(lpa, entry, "unmapped, but the LPA holds an acknowledged write");
    }
  } else if (entry & ENTRY_TAG_BIT) {
    int slot = (int)(entry & ((1u << SLOT_BITS) - 1));
    m->scan_tags++;
    if (entry & ~(ENTRY_TAG_BIT | ((1u << SLOT_BITS) - 1))) {
      scan_fail(lpa, entry, "tag with bits set between the tag bit and the slot");
    } else if (slot >= m->slots || m->slot[slot].owner != PPL_SLOT_BLOCK) {
      scan_fail(lpa, entry, "tag of a slot the block does not hold");
    } else if (m->slot[slot].lpa != lpa) {
      scan_fail(lpa, entry, "tag of a slot written for another LPA");
    } else if (quiet && !ppl_model_content_ok(lpa, (long long)m->slot[slot].token)) {
      scan_fail(lpa, entry, "tag of a slot that is not the LPA's acknowledged content");
    }
  } else {
    unsigned sb = entry >> PPA_SB_SHIFT;
    unsigned page = (entry >> PPA_PAGE_SHIFT) & 0x7ffu;
    unsigned die = (entry >> PPA_DIE_SHIFT) & 0x3fu;
    if (sb >= (unsigned)m->superblocks || die >= (unsigned)m->dies ||
        page >= (unsigned)m->tlc_pages) {
      scan_fail(lpa, entry, "address outside the geometry");
    } else if (!scan_ppa_insert(entry)) {
      scan_fail(lpa, entry, "address also mapped by another LPA");
    } else if (unit_state != PPL_UNIT_PROGRAMMED) {
      scan_fail(lpa, entry, "unit is erased, unreadable or missing");
    } else if (!spare_valid || spare_lpa != lpa) {
      scan_fail(lpa, entry, "spare area names another LPA");
    } else if (quiet && !ppl_model_content_ok(lpa, token)) {
      scan_fail(lpa, entry, "unit holds a write that is not the LPA's acknowledged content");
    }
    if (sb < (unsigned)m->superblocks) {
      m->scan_valid[sb]++;
    }
  }
  return m->scan_errors != errors;
}

int ppl_model_scan_end(void) { return m->scan_errors; }

unsigned ppl_model_scan_valid_count(int sb)
{
  return sb >= 0 && sb < m->superblocks ? m->scan_valid[sb] : 0;
}

int ppl_model_scan_tags(void) { return m->scan_tags; }
