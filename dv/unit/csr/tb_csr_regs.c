/* register table read from the register documentation and the C header, for tb_csr */
#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif
int tb_regs_load(void);
int tb_regs_count(void);
const char *tb_regs_name(int index);
int tb_regs_offset(int index);
int tb_regs_access(int index);
int tb_regs_reset(int index);
int tb_regs_lock(int index);
int tb_regs_mask(int index);
int tb_regs_find(const char *name);
#ifdef __cplusplus
}
#endif

enum { ACCESS_RO, ACCESS_RW, ACCESS_W1C, ACCESS_WO };

#define MAX_REGS 256
#define NAME_LEN 64
#define LINE_LEN 1024

struct reg {
  char name[NAME_LEN];
  unsigned offset;
  int access;
  unsigned reset;
  int lock;
  unsigned doc_mask;
  int doc_fields;
  unsigned header_mask;
  int header_fields;
  int header_offset_seen;
  unsigned header_offset;
};

static struct reg regs[MAX_REGS];
static int reg_count;
static int errors;

static void fail(const char *what, const char *name)
{
  printf("register table: %s: %s\n", what, name);
  errors++;
}

/* the repository root, from where this file was compiled */
static void repo_path(char *out, size_t size, const char *rel)
{
  char dir[LINE_LEN];
  const char *slash;
  snprintf(dir, sizeof(dir), "%s", __FILE__);
  slash = strrchr(dir, '/');
  if (slash) {
    dir[slash - dir] = '\0';
  } else {
    snprintf(dir, sizeof(dir), ".");
  }
  snprintf(out, size, "%s/../../../%s", dir, rel);
}

static char *trim(char *text)
{
  char *end;
  while (isspace((unsigned char)*text)) text++;
  end = text + strlen(text);
  while (end > text && isspace((unsigned char)end[-1])) end--;
  *end = '\0';
  return text;
}

static struct reg *lookup(const char *name)
{
  for (int i = 0; i < reg_count; i++) {
    if (strcmp(regs[i].name, name) == 0) return &regs[i];
  }
  return NULL;
}

/* bit range "H:L" or "N" into a mask */
static int bits_mask(const char *text, unsigned *mask)
{
  unsigned high, low;
  char tail;
  if (sscanf(text, "%u:%u%c", &high, &low, &tail) == 2 && high < 32 && low <= high) {
  } else if (sscanf(text, "%u%c", &high, &tail) == 1 && high < 32) {
    low = high;
  } else {
    return 0;
  }
  *mask = (high == 31 ? 0xFFFFFFFFu : ((1u << (high + 1)) - 1u)) & ~((1u << low) - 1u);
  return 1;
}

/* a cell of a list-table row: "* - text" opens a row, "- text" adds a cell */
static int cell_text(const char *line, char *out, int *opens_row)
{
  const char *p = line;
  while (*p == ' ') p++;
  *opens_row = 0;
  if (p[0] == '*' && p[1] == ' ' && p[2] == '-') {
    *opens_row = 1;
    p += 3;
  } else if (p[0] == '-' && (p[1] == ' ' || p[1] == '\n' || p[1] == '\0' || p[1] == '\r')) {
    p += 1;
  } else {
    return 0;
  }
  snprintf(out, LINE_LEN, "%s", p);
  memmove(out, trim(out), strlen(trim(out)) + 1);
  return 1;
}

static void strip_literal(char *text)
{
  char buf[LINE_LEN];
  char *p = text;
  if (strncmp(p, "``", 2) == 0) p += 2;
  snprintf(buf, sizeof(buf), "%.1000s", p);
  p = strstr(buf, "``");
  if (p) *p = '\0';
  snprintf(text, LINE_LEN, "%s", buf);
}

/* "(``FIELD``, bits H:L)" inside a description; other bit ranges there describe the value */
static void inline_fields(struct reg *r, const char *text)
{
  const char *p = text;
  while ((p = strstr(p, "``, bits ")) != NULL) {
    char range[32];
    unsigned mask;
    int n = 0;
    p += 9;
    while (p[n] && p[n] != ')' && n < 31) {
      range[n] = p[n];
      n++;
    }
    range[n] = '\0';
    if (bits_mask(range, &mask)) {
      r->doc_mask |= mask;
      r->doc_fields = 1;
    } else {
      fail("unreadable bit range in description", r->name);
    }
  }
}

static void parse_doc(const char *path)
{
  FILE *file = fopen(path, "r");
  char line[LINE_LEN];
  char cells[8][LINE_LEN];
  int cell_count = 0;
  int in_row = 0;
  char field_table[NAME_LEN] = "";

  if (!file) {
    fail("cannot open", path);
    return;
  }

  /* rows are closed by the next row, a blank line, a directive or unindented text */
  for (;;) {
    char *got = fgets(line, sizeof(line), file);
    char text[LINE_LEN] = "";
    char copy[LINE_LEN] = "";
    int opens_row = 0;
    int is_cell = 0;
    int ends_row = 1;

    if (got) {
      is_cell = cell_text(line, text, &opens_row);
      snprintf(copy, sizeof(copy), "%s", line);
      memmove(copy, trim(copy), strlen(trim(copy)) + 1);
      ends_row = opens_row || copy[0] == '\0' || line[0] != ' ' || strncmp(copy, "..", 2) == 0 ||
                 copy[0] == ':';
    }
    if (in_row && ends_row) {
      in_row = 0;
      if (cell_count == 6 && strncmp(cells[0], "0x", 2) == 0) {
        struct reg *r;
        if (reg_count == MAX_REGS) {
          fail("too many registers", cells[1]);
          break;
        }
        r = &regs[reg_count++];
        memset(r, 0, sizeof(*r));
        strip_literal(cells[1]);
        snprintf(r->name, NAME_LEN, "%.63s", cells[1]);
        r->offset = (unsigned)strtoul(cells[0], NULL, 16);
        r->reset = (unsigned)strtoul(cells[3], NULL, 16);
        if (strcmp(cells[2], "RO") == 0) r->access = ACCESS_RO;
        else if (strcmp(cells[2], "RW") == 0) r->access = ACCESS_RW;
        else if (strcmp(cells[2], "W1C") == 0) r->access = ACCESS_W1C;
        else if (strcmp(cells[2], "WO") == 0) r->access = ACCESS_WO;
        else fail("unknown access type", r->name);
        if (strcmp(cells[4], "mounted") == 0) r->lock = 1;
        else if (cells[4][0] != '\0') fail("unknown lock", r->name);
        inline_fields(r, cells[5]);
      } else if (cell_count == 3 && field_table[0] != '\0' && isdigit((unsigned char)cells[0][0])) {
        struct reg *r = lookup(field_table);
        unsigned mask;
        if (!r) {
          fail("field table of an unknown register", field_table);
        } else if (!bits_mask(cells[0], &mask)) {
          fail("unreadable bit range", field_table);
        } else {
          r->doc_mask |= mask;
          r->doc_fields = 1;
        }
      }
    }
    if (!got) break;

    if (strncmp(line, ".. list-table::", 15) == 0) {
      char name[LINE_LEN];
      snprintf(name, sizeof(name), "%s", line + 15);
      snprintf(field_table, NAME_LEN, "%s", trim(name));
      continue;
    }
    if (is_cell) {
      if (opens_row) {
        in_row = 1;
        cell_count = 0;
      }
      if (in_row && cell_count < 8) {
        snprintf(cells[cell_count++], LINE_LEN, "%s", text);
      }
    } else if (in_row && !ends_row && cell_count > 0) {
      size_t used = strlen(cells[cell_count - 1]);
      snprintf(cells[cell_count - 1] + used, LINE_LEN - used, " %s", copy);
    }
  }
  fclose(file);
}

static void parse_header(const char *path)
{
  FILE *file = fopen(path, "r");
  char line[LINE_LEN];
  char names[MAX_REGS * 4][NAME_LEN];
  unsigned values[MAX_REGS * 4];
  int count = 0;

  if (!file) {
    fail("cannot open", path);
    return;
  }
  while (fgets(line, sizeof(line), file)) {
    char name[NAME_LEN];
    unsigned value;
    if (sscanf(line, "#define PPL_%63s 0x%xu", name, &value) == 2 && count < MAX_REGS * 4) {
      snprintf(names[count], NAME_LEN, "%s", name);
      values[count++] = value;
    }
  }
  fclose(file);

  /* offsets first: every name that is a register of the documentation */
  for (int i = 0; i < count; i++) {
    struct reg *r = lookup(names[i]);
    size_t len = strlen(names[i]);
    int suffix = (len > 5 && strcmp(names[i] + len - 5, "_MASK") == 0) ||
                 (len > 6 && strcmp(names[i] + len - 6, "_SHIFT") == 0) ||
                 (len > 6 && strcmp(names[i] + len - 6, "_VALUE") == 0);
    if (r) {
      r->header_offset_seen = 1;
      r->header_offset = values[i];
    } else if (!suffix) {
      fail("header offset of a register missing from the documentation", names[i]);
    }
  }

  /* field masks go to the register with the longest matching name */
  for (int i = 0; i < count; i++) {
    size_t len = strlen(names[i]);
    struct reg *best = NULL;
    size_t best_len = 0;
    if (!(len > 5 && strcmp(names[i] + len - 5, "_MASK") == 0)) continue;
    for (int j = 0; j < reg_count; j++) {
      size_t rlen = strlen(regs[j].name);
      if (rlen > best_len && strncmp(names[i], regs[j].name, rlen) == 0 && names[i][rlen] == '_') {
        best = &regs[j];
        best_len = rlen;
      }
    }
    if (!best) {
      fail("header mask of no register", names[i]);
    } else {
      best->header_mask |= values[i];
      best->header_fields = 1;
    }
  }

  for (int i = 0; i < count; i++) {
    if (strcmp(names[i], "ID_VALUE") == 0 && lookup("ID") && lookup("ID")->reset != values[i]) {
      fail("ID_VALUE differs from the documented reset value", "ID");
    }
    if (strcmp(names[i], "VERSION_VALUE") == 0 && lookup("VERSION") &&
        lookup("VERSION")->reset != values[i]) {
      fail("VERSION_VALUE differs from the documented reset value", "VERSION");
    }
  }
}

int tb_regs_load(void)
{
  char path[LINE_LEN];
  reg_count = 0;
  errors = 0;
  repo_path(path, sizeof(path), "doc/registers.rst");
  parse_doc(path);
  repo_path(path, sizeof(path), "sw/include/ppl_regs.h");
  parse_header(path);

  for (int i = 0; i < reg_count; i++) {
    struct reg *r = &regs[i];
    unsigned doc = r->doc_fields ? r->doc_mask : 0xFFFFFFFFu;
    unsigned header = r->header_fields ? r->header_mask : 0xFFFFFFFFu;
    if (!r->header_offset_seen) fail("register missing from the header", r->name);
    else if (r->header_offset != r->offset) fail("header offset differs", r->name);
    if (doc != header) fail("header fields differ from the documented fields", r->name);
    if (r->offset & 3u) fail("offset not a multiple of 4", r->name);
    if (r->reset & ~doc) fail("reset value sets an undocumented bit", r->name);
    r->doc_mask = doc;
    for (int j = 0; j < i; j++) {
      if (regs[j].offset == r->offset) fail("offset used twice", r->name);
    }
  }
  if (reg_count < 10) fail("too few registers found", "registers.rst");
  return errors ? -1 : reg_count;
}

int tb_regs_count(void) { return reg_count; }
const char *tb_regs_name(int index) { return regs[index].name; }
int tb_regs_offset(int index) { return (int)regs[index].offset; }
int tb_regs_access(int index) { return regs[index].access; }
int tb_regs_reset(int index) { return (int)regs[index].reset; }
int tb_regs_lock(int index) { return regs[index].lock; }
int tb_regs_mask(int index) { return (int)regs[index].doc_mask; }

int tb_regs_find(const char *name)
{
  for (int i = 0; i < reg_count; i++) {
    if (strcmp(regs[i].name, name) == 0) return i;
  }
  return -1;
}
