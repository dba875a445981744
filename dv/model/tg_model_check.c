/* ============================================================================
 * tg_model_check.c : packed against plain self-check of the model
 * ============================================================================ */
#include <dirent.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "svdpi.h"
#include "tg_image.h"

#ifdef __cplusplus
extern "C" {
#endif

void      tg_mem_clear(void);
void      tg_mem_write8(long long addr, int value);
void      tg_mem_write64(long long addr, long long value);
void      tg_mem_fill(long long addr, long long bytes, int value);
void      tg_rel_clear(void);
void      tg_rel_edge(int src, int dst);
long long tg_rel_staged(void);
long long tg_rel_store(long long off_base, long long nbr_base, long long n, int sorted);
long long tg_rel_packed_lines(long long n, int sorted);
long long tg_rel_store_packed(long long off_base, long long nbr_base, long long n, int sorted);
int       tg_graph_load(const char *path);
int       tg_ref_run(long long desc, int read_error);
void      tg_ref_block_ids(int ids);
void      tg_ref_reset(void);
int       tg_ref_status(int h);
int       tg_ref_fault(int h);
long long tg_ref_count(int h);
long long tg_ref_err_addr(int h);
int       tg_ref_key(int h, long long t, int v);
long long tg_case_count(const char *path, const char *name, const char *kind);

enum { ST_OK = 0, ST_LIST_ORDER = 5, ST_BOUNDS = 6, ST_DESC_FAULT = 7 };
enum { FORMAT_PLAIN = 0, FORMAT_PACKED = 1 };

#define MAX_TUPLES 4000000ll
#define MAX_COUNT  5000000ll
#define ROOT_KEYS  2

static int errors;

static void error(const char *text, const char *what) {
  if (errors < 20) fprintf(stderr, "Error: model check: %s%s%s\n", text, what ? ": " : "", what ? what : "");
  errors++;
}

/* ============================================================================
 * Layout, relations and plans
 * ============================================================================ */
typedef struct {
  uint64_t off_base, nbr_base, n, e;
  int      format;
} rel_t;

typedef struct {
  int natoms;
  int rel[4], src[4];
  int gt_mask;
} var_t;

static uint64_t next_free;
static rel_t    plan_rel[8];
static var_t    plan_var[6];

static uint64_t alloc(uint64_t bytes) {
  uint64_t base = next_free;
  next_free     = (base + bytes + 4095 + 4096) & ~4095ull;
  return base;
}

static void layout_reset(void) {
  tg_mem_clear();
  tg_ref_reset();
  next_free = 0x100000000ull;
}

/* Store the staged edges in the given form. Staging is kept. */
static rel_t store(uint64_t n, int format) {
  rel_t rel;
  rel.n        = n;
  rel.format   = format;
  rel.off_base = alloc(8 * (n + 1));
  if (format == FORMAT_PACKED) {
    long long lines = tg_rel_packed_lines((long long)n, 1);
    rel.nbr_base    = alloc(64 * (uint64_t)(lines < 0 ? 0 : lines) + 64);
    rel.e           = (uint64_t)tg_rel_store_packed((long long)rel.off_base, (long long)rel.nbr_base, (long long)n, 1);
    if (lines < 0 || (long long)rel.e != lines) error("packed store failed", NULL);
  } else {
    rel.nbr_base = alloc(4 * (uint64_t)tg_rel_staged() + 64);
    rel.e        = (uint64_t)tg_rel_store((long long)rel.off_base, (long long)rel.nbr_base, (long long)n, 1);
  }
  return rel;
}

static void plan_clear(void) {
  memset(plan_rel, 0, sizeof(plan_rel));
  memset(plan_var, 0, sizeof(plan_var));
}

static void atom(int v, int rel, int src) {
  plan_var[v].rel[plan_var[v].natoms] = rel;
  plan_var[v].src[plan_var[v].natoms] = src;
  plan_var[v].natoms++;
}

static void plan_triangle(int sorted) {
  atom(1, 0, 0);
  atom(2, 0, 0);
  atom(2, 0, 1);
  if (sorted) {
    plan_var[1].gt_mask = 1;
    plan_var[2].gt_mask = 2;
  }
}

static void plan_cycle4(void) {
  atom(1, 0, 0);
  atom(2, 0, 1);
  atom(3, 0, 2);
  atom(3, 0, 0);
}

static void plan_clique4(void) {
  for (int v = 1; v < 4; v++) {
    for (int s = 0; s < v; s++) atom(v, 0, s);
    plan_var[v].gt_mask = 1 << (v - 1);
  }
}

/* Mixed forms: atom i of variable v takes relation 1 when v + i is odd. */
static void plan_mix(void) {
  for (int v = 1; v < 6; v++)
    for (int i = 0; i < plan_var[v].natoms; i++)
      if ((v + i) % 2) plan_var[v].rel[i] = 1;
}

static uint64_t root_lo, root_hi;

static uint64_t write_query(int form, int nvars, int nrel) {
  uint64_t plan = alloc(512);
  uint64_t desc = alloc(64);
  uint64_t ring = form == 1 ? 0 : alloc(64 << 6);
  for (int r = 0; r < nrel; r++) {
    tg_mem_write64((long long)(plan + 32 * r + 0x00), (long long)plan_rel[r].off_base);
    tg_mem_write64((long long)(plan + 32 * r + 0x08), (long long)plan_rel[r].nbr_base);
    tg_mem_write64((long long)(plan + 32 * r + 0x10), (long long)plan_rel[r].n);
    tg_mem_write64((long long)(plan + 32 * r + 0x18), (long long)(plan_rel[r].e | (uint64_t)plan_rel[r].format << 40));
  }
  for (int v = 0; v < nvars; v++) {
    uint64_t record = plan + 256 + 32 * v;
    tg_mem_write8((long long)record, plan_var[v].natoms);
    tg_mem_write8((long long)record + 1, plan_var[v].gt_mask);
    for (int i = 0; i < plan_var[v].natoms; i++)
      tg_mem_write8((long long)record + 4 + i, plan_var[v].src[i] << 4 | plan_var[v].rel[i]);
  }
  tg_mem_write8((long long)desc + 0x00, 0x01);
  tg_mem_write8((long long)desc + 0x01, form);
  tg_mem_write8((long long)desc + 0x03, nvars);
  tg_mem_write8((long long)desc + 0x04, nrel);
  tg_mem_write8((long long)desc + 0x05, 4 + (nvars + 1) / 2);
  tg_mem_write64((long long)desc + 0x20, (long long)plan);
  tg_mem_write64((long long)desc + 0x28, (long long)ring);
  tg_mem_write8((long long)desc + 0x30, 6);
  if (root_hi) {
    tg_mem_write8((long long)desc + 0x02, 2);
    tg_mem_write64((long long)desc + 0x10, (long long)root_lo);
    tg_mem_write64((long long)desc + 0x18, (long long)root_hi);
  }
  return desc;
}

/* ============================================================================
 * Packed against plain over the case files
 * ============================================================================ */
/* Two runs of one query must give the same status, count and tuples, in the
 * same order, since the model binds keys in increasing order. */
static void compare(int plain, int other, int nvars, int tuples, const char *what) {
  if (tg_ref_status(plain) != ST_OK || tg_ref_status(other) != ST_OK) {
    error("status not OK", what);
    return;
  }
  if (tg_ref_count(plain) != tg_ref_count(other)) {
    char text[160];
    snprintf(text, sizeof(text), "plain counts %lld, other form %lld", tg_ref_count(plain), tg_ref_count(other));
    error(text, what);
    return;
  }
  if (!tuples) return;
  for (long long t = 0; t < tg_ref_count(plain); t++)
    for (int v = 0; v < nvars; v++)
      if (tg_ref_key(plain, t, v) != tg_ref_key(other, t, v)) {
        char text[160];
        snprintf(text, sizeof(text), "tuple %lld differs at variable %d", t, v);
        error(text, what);
        return;
      }
}

typedef struct {
  const char *name;
  const char *kind;
  int         nvars;
  int         form;
  int         shape;
} query_case_t;

static const query_case_t query_cases[] = {
    {"triangle", "triangles_ordered", 3, 0, 0}, {"triangle sorted", "triangles_sorted", 3, 0, 1},
    {"4-cycle", "closed_walks4", 4, 0, 2},      {"4-clique", "cliques4_sorted", 4, 0, 3},
};

static void check_case(const char *dir, const char *name) {
  char path[8400], what[8600];
  snprintf(path, sizeof(path), "%s/%s.txt", dir, name);
  layout_reset();
  int n = tg_graph_load(path);
  if (n < 0) {
    error("cannot load", path);
    return;
  }
  rel_t plain  = store((uint64_t)n, FORMAT_PLAIN);
  rel_t packed = store((uint64_t)n, FORMAT_PACKED);
  tg_rel_clear();
  snprintf(path, sizeof(path), "%s/ref_counts.txt", dir);

  for (size_t c = 0; c < sizeof(query_cases) / sizeof(query_cases[0]); c++) {
    const query_case_t *qc       = &query_cases[c];
    long long           expected = tg_case_count(path, name, qc->kind);
    int                 form     = expected >= 0 && expected * qc->nvars <= MAX_TUPLES ? 0 : 1;
    int                 handle[3];
    /* the model takes minutes over a count this large, so it runs root keys
     * 1 to ROOT_KEYS only, which leaves out vertex 0, the hub of rmat_hub */
    root_lo = expected > MAX_COUNT ? 1 : 0;
    root_hi = expected > MAX_COUNT ? ROOT_KEYS + 1 : 0;
    tg_ref_reset();
    for (int mode = 0; mode < 3; mode++) {
      plan_clear();
      if (qc->shape <= 1) plan_triangle(qc->shape);
      else if (qc->shape == 2) plan_cycle4();
      else plan_clique4();
      plan_rel[0] = mode == 1 ? packed : plain;
      plan_rel[1] = packed;
      if (mode == 2) plan_mix();
      handle[mode] = tg_ref_run((long long)write_query(form, qc->nvars, mode == 2 ? 2 : 1), 0);
    }
    for (int mode = 1; mode < 3; mode++) {
      snprintf(what, sizeof(what), "%s %s, %s, %s", name, qc->name, mode == 1 ? "packed" : "mixed",
               form ? "count" : "tuples");
      compare(handle[0], handle[mode], qc->nvars, form == 0, what);
    }
    if (expected >= 0 && !root_hi && tg_ref_count(handle[1]) != expected) {
      snprintf(what, sizeof(what), "%s %s: %lld, sparse matrix count %lld", name, qc->name,
               tg_ref_count(handle[1]), expected);
      error("packed count differs from ref_counts.txt", what);
    }
    printf("%-10s %-16s %-7s packed and mixed equal plain, %lld%s\n", name, qc->name, form ? "count" : "tuples",
           tg_ref_count(handle[0]), root_hi ? " over root keys 1 and 2" : "");
    root_hi = 0;
  }
}

/* ============================================================================
 * Random lists in both forms
 * ============================================================================ */
static uint64_t state = 0x9E3779B97F4A7C15ull;

static uint64_t next_random(void) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

/* Lists of every step size from 1 to 2^32 - 1, with 0xFFFFFFFF and 0 among
 * the keys, each listed by a two-variable query over both forms. */
static void check_random(int rounds) {
  for (int round = 0; round < rounds; round++) {
    layout_reset();
    tg_rel_clear();
    int lists = 1 + (int)(next_random() % 40);
    for (int k = 0; k < lists; k++) {
      int      length = (int)(next_random() % 300);
      int      bits   = (int)(next_random() % 33);
      uint64_t key    = next_random() % 4 == 0 ? 0 : next_random() % 1000;
      for (int i = 0; i < length && key <= 0xFFFFFFFFull; i++) {
        tg_rel_edge(k, (int)(uint32_t)key);
        uint64_t step = bits == 0 ? 0 : next_random() & ((1ull << bits) - 1);
        key += 1 + step;
      }
      if (next_random() % 8 == 0) tg_rel_edge(k, (int)0xFFFFFFFFu);
    }
    rel_t plain  = store((uint64_t)lists, FORMAT_PLAIN);
    rel_t packed = store((uint64_t)lists, FORMAT_PACKED);
    tg_rel_clear();
    tg_ref_reset();
    plan_clear();
    atom(1, 0, 0);
    plan_rel[0] = plain;
    int first = tg_ref_run((long long)write_query(0, 2, 1), 0);
    plan_rel[0] = packed;
    int second = tg_ref_run((long long)write_query(0, 2, 1), 0);
    char what[64];
    snprintf(what, sizeof(what), "random lists, round %d", round);
    compare(first, second, 2, 1, what);
  }
  printf("random lists: %d rounds, packed equals plain\n", rounds);
}

/* ============================================================================
 * Worked examples of the line layout
 * ============================================================================ */
static void put_bits(uint8_t *line, int bit, int width, uint64_t value) {
  for (int i = 0; i < width; i++)
    if ((value >> i) & 1) line[(bit + i) / 8] |= (uint8_t)(1u << ((bit + i) % 8));
}

static void check_line(const uint32_t *keys, int count, const uint8_t *want, const char *what) {
  uint64_t base  = 0x200000000ull;
  uint64_t lines = tg_pack_list(keys, (uint64_t)count, base, 0, 1);
  if (lines != 1) {
    error("example does not take one line", what);
    return;
  }
  for (int b = 0; b < 64; b++)
    if (tg_image_byte(base + b) != want[b]) {
      char text[96];
      snprintf(text, sizeof(text), "byte %d is 0x%02X, expected 0x%02X", b, tg_image_byte(base + b), want[b]);
      error(text, what);
      return;
    }
  printf("example %s encodes as given\n", what);
}

static void check_examples(void) {
  uint32_t keys[64];
  uint8_t  want[64];
  layout_reset();

  /* {5, 0xFFFFFFFF}, bytes given in full */
  static const uint8_t first[14] = {0x09, 0x10, 0x00, 0x00, 0x00, 0x28, 0x00,
                                    0x00, 0x00, 0xC8, 0xFF, 0xFF, 0xFF, 0x07};
  memset(want, 0, sizeof(want));
  memcpy(want, first, sizeof(first));
  keys[0] = 5;
  keys[1] = 0xFFFFFFFFu;
  check_line(keys, 2, want, "{5, 0xFFFFFFFF}");

  /* 1000 to 1039, header 0x381E07B */
  memset(want, 0, sizeof(want));
  put_bits(want, 0, 43, 0x381E07B);
  put_bits(want, 43, 32, 1000);
  put_bits(want, 75, 32, 1016);
  put_bits(want, 107, 32, 1032);
  for (int i = 0; i < 40; i++) keys[i] = 1000 + i;
  check_line(keys, 40, want, "1000 to 1039");

  /* even IDs 0 to 126 */
  memset(want, 0, sizeof(want));
  put_bits(want, 0, 3, 4);
  for (int j = 0; j < 4; j++) {
    put_bits(want, 3 + 10 * j, 4, 15);
    put_bits(want, 7 + 10 * j, 6, 1);
    put_bits(want, 43 + 47 * j, 32, 32 * j);
    put_bits(want, 43 + 47 * j + 32, 15, 0x7FFF);
  }
  for (int i = 0; i < 64; i++) keys[i] = 2 * i;
  check_line(keys, 64, want, "even IDs 0 to 126");
}

/* ============================================================================
 * Faults that the model must report
 * ============================================================================ */
/* One list of source 0 over the given lines, listed by a two-variable query.
 * The lines are written raw, from the fields given. */
typedef struct {
  const char *name;
  int         blocks;
  int         count[4], width[4];
  uint64_t    first[4];
  uint64_t    delta;
  int         status;
} fault_case_t;

static const fault_case_t fault_cases[] = {
    {"well formed, four blocks", 4, {1, 1, 1, 1}, {1, 1, 1, 1}, {10, 20, 30, 40}, 0, ST_OK},
    {"zero blocks", 0, {1}, {1}, {10}, 0, ST_LIST_ORDER},
    {"five blocks", 5, {1, 1, 1, 1}, {1, 1, 1, 1}, {10, 20, 30, 40}, 0, ST_LIST_ORDER},
    {"width 33", 2, {2, 1}, {1, 33}, {10, 20}, 0, ST_LIST_ORDER},
    {"width 33 beyond B", 1, {2, 1}, {1, 33}, {10, 20}, 0, ST_OK},
    {"end at bit 1024", 3, {16, 1, 16}, {27, 0, 32}, {10, 0x80000000ull, 0x90000000ull}, 0, ST_LIST_ORDER},
    {"end at bit 525", 1, {16}, {30}, {10}, 0, ST_LIST_ORDER},
    {"end at bit 513", 2, {16, 2}, {27, 1}, {10, 100}, 0, ST_LIST_ORDER},
    {"end at bit 512", 2, {16, 1}, {27, 0}, {10, 100}, 0, ST_OK},
    {"key above 0xFFFFFFFF", 1, {2}, {32}, {5}, 0xFFFFFFFAull, ST_LIST_ORDER},
    {"key 0xFFFFFFFF", 1, {2}, {32}, {5}, 0xFFFFFFF9ull, ST_OK},
    {"duplicate across blocks", 2, {3, 2}, {4, 4}, {10, 30}, 9, ST_LIST_ORDER},
    {"block below the one before", 2, {1, 1}, {0, 0}, {10, 9}, 0, ST_LIST_ORDER},
};

static void write_raw_line(uint64_t line, const fault_case_t *fc) {
  int offset = 43;
  tg_mem_fill((long long)line, 64, 0);
  tg_line_field((long long)line, 0, 3, fc->blocks);
  for (int j = 0; j < 4 && j < (fc->blocks > 4 ? 4 : fc->blocks + 1); j++) {
    tg_line_field((long long)line, 3 + 10 * j, 4, fc->count[j] ? fc->count[j] - 1 : 0);
    tg_line_field((long long)line, 7 + 10 * j, 6, fc->width[j]);
  }
  for (int j = 0; j < fc->blocks && j < 4; j++) {
    if (offset + 32 > 512) break;
    tg_line_field((long long)line, offset, 32, (long long)fc->first[j]);
    for (int i = 1; i < fc->count[j]; i++) {
      int at = offset + 32 + (i - 1) * fc->width[j];
      int width = fc->width[j] > 32 ? 32 : fc->width[j];
      if (at + width <= 512) tg_line_field((long long)line, at, width, (long long)fc->delta);
    }
    offset += 32 + (fc->count[j] - 1) * fc->width[j];
  }
}

static void run_raw(uint64_t off0, uint64_t off1, uint64_t e, int format, uint64_t *nbr_base) {
  layout_reset();
  plan_clear();
  plan_rel[0].n        = 1;
  plan_rel[0].off_base = alloc(64);
  plan_rel[0].nbr_base = alloc(64 * 4);
  plan_rel[0].e        = e;
  plan_rel[0].format   = format;
  tg_mem_write64((long long)plan_rel[0].off_base, (long long)off0);
  tg_mem_write64((long long)plan_rel[0].off_base + 8, (long long)off1);
  *nbr_base = plan_rel[0].nbr_base;
  atom(1, 0, 0);
}

static void check_faults(void) {
  uint64_t base;
  char     what[128];

  for (size_t c = 0; c < sizeof(fault_cases) / sizeof(fault_cases[0]); c++) {
    const fault_case_t *fc = &fault_cases[c];
    run_raw(0, 1, 1, FORMAT_PACKED, &base);
    write_raw_line(base, fc);
    int h = tg_ref_run((long long)write_query(0, 2, 1), 0);
    snprintf(what, sizeof(what), "%s: status %d, expected %d", fc->name, tg_ref_status(h), fc->status);
    if (tg_ref_status(h) != fc->status) error("raw line", what);
    else if (fc->status != ST_OK && (uint64_t)tg_ref_err_addr(h) != base) error("error address", what);
  }

  /* the line first key against the line before it */
  run_raw(0, 2, 2, FORMAT_PACKED, &base);
  {
    fault_case_t one = {"line", 1, {2}, {8}, {10}, 5, ST_OK};
    fault_case_t two = {"line", 1, {1}, {0}, {16}, 0, ST_OK};
    write_raw_line(base, &one);
    write_raw_line(base + 64, &two);
    int h = tg_ref_run((long long)write_query(0, 2, 1), 0);
    if (tg_ref_status(h) != ST_LIST_ORDER || (uint64_t)tg_ref_err_addr(h) != base + 64)
      error("a line whose first key repeats the last of the line before", NULL);
  }

  /* offsets in lines: an end above E is a bounds fault */
  run_raw(0, 2, 1, FORMAT_PACKED, &base);
  {
    int h = tg_ref_run((long long)write_query(0, 2, 1), 0);
    if (tg_ref_status(h) != ST_BOUNDS) error("offset above E in lines", NULL);
  }

  /* format byte 2, and a packed E of 2^34 */
  run_raw(0, 1, 1, 2, &base);
  {
    int h = tg_ref_run((long long)write_query(1, 2, 1), 0);
    if (tg_ref_status(h) != ST_DESC_FAULT || tg_ref_fault(h) != 16) error("format byte 2", NULL);
  }
  run_raw(0, 1, 1ull << 34, FORMAT_PACKED, &base);
  {
    int h = tg_ref_run((long long)write_query(1, 2, 1), 0);
    if (tg_ref_status(h) != ST_DESC_FAULT || tg_ref_fault(h) != 16) error("packed E of 2^34", NULL);
  }
  run_raw(0, 1, (1ull << 34) - 1, FORMAT_PACKED, &base);
  {
    fault_case_t good = {"line", 1, {1}, {0}, {7}, 0, ST_OK};
    write_raw_line(base, &good);
    int h = tg_ref_run((long long)write_query(1, 2, 1), 0);
    if (tg_ref_status(h) != ST_OK || tg_ref_count(h) != 1) error("packed E of 2^34 - 1", NULL);
  }
  printf("fault cases: %d errors\n", errors);
}

/* ============================================================================
 * Faults across a gallop pair
 * ============================================================================ */
/* A plain driver {key, target} and a list L of source 0, joined by one
 * variable, so that L is galloped in seek mode. The fault must be given at
 * the line of L that the lane sees it in. Shapes of L:
 *   0  IDs 0 to 127, with 31 again at position 32
 *   1  IDs 0 to 95, then 36 to 195, so lines 4 and 8 meet out of order
 *   2  IDs 0 to 127, with 23 again at position 24 and 1000 at position 31
 *   3  packed, 64 lines of 64 consecutive IDs from 64l, or 64l - 200 from
 *      line 6 on */
typedef struct {
  const char *name;
  int         block_ids;
  int         shape;
  uint32_t    key, target;
  int         line;
} pair_case_t;

static const pair_case_t pair_cases[] = {
    {"duplicate across lines 1 and 2", 16, 0, 0, 37, 2},
    {"duplicate across lines 1 and 2", 4, 0, 24, 34, 2},
    {"lines 4 and 8, first disorder in line 6", 16, 1, 0, 100, 8},
    {"lines 4 and 8, first disorder in line 6", 4, 1, 0, 100, 8},
    {"disorder in line 1 beyond its probed block", 16, 2, 0, 37, 1},
    {"disorder in line 1 beyond its probed block", 4, 2, 0, 37, 2},
    {"packed lines 4 and 8, first disorder in line 6", 16, 3, 0, 600, 8},
    {"packed lines 4 and 8, first disorder in line 6", 4, 3, 0, 600, 8},
};

static rel_t store_list(int shape) {
  rel_t rel;
  memset(&rel, 0, sizeof(rel));
  rel.n        = 1;
  rel.off_base = alloc(64);
  if (shape == 3) {
    uint32_t keys[64];
    rel.format   = FORMAT_PACKED;
    rel.e        = 64;
    rel.nbr_base = alloc(64 * 64);
    for (int l = 0; l < 64; l++) {
      for (int i = 0; i < 64; i++) keys[i] = (uint32_t)(64 * l + i - (l >= 6 ? 200 : 0));
      tg_pack_list(keys, 64, rel.nbr_base, (uint64_t)l, 1);
    }
    tg_mem_write64((long long)rel.off_base, 0);
    tg_mem_write64((long long)rel.off_base + 8, 64);
    return rel;
  }
  tg_rel_clear();
  for (int p = 0; p < (shape == 1 ? 256 : 128); p++) {
    int key = p;
    if (shape == 0 && p == 32) key = 31;
    if (shape == 1 && p >= 96) key = p - 60;
    if (shape == 2 && p == 24) key = 23;
    if (shape == 2 && p == 31) key = 1000;
    tg_rel_edge(0, key);
  }
  rel.nbr_base = alloc(4 * (uint64_t)tg_rel_staged() + 64);
  rel.e        = (uint64_t)tg_rel_store((long long)rel.off_base, (long long)rel.nbr_base, 1, 0);
  tg_rel_clear();
  return rel;
}

static void check_pairs(void) {
  char what[160];
  for (size_t c = 0; c < sizeof(pair_cases) / sizeof(pair_cases[0]); c++) {
    const pair_case_t *pc = &pair_cases[c];
    layout_reset();
    plan_clear();
    tg_ref_block_ids(pc->block_ids);
    tg_rel_clear();
    tg_rel_edge(0, (int)pc->key);
    tg_rel_edge(0, (int)pc->target);
    plan_rel[0] = store(1, FORMAT_PLAIN);
    tg_rel_clear();
    plan_rel[1] = store_list(pc->shape);
    atom(1, 0, 0);
    atom(1, 1, 0);
    int      h    = tg_ref_run((long long)write_query(1, 2, 2), 0);
    uint64_t line = plan_rel[1].nbr_base + 64 * (uint64_t)pc->line;
    snprintf(what, sizeof(what), "%s, %d-ID blocks: status %d at 0x%llx, expected line %d", pc->name, pc->block_ids,
             tg_ref_status(h), (unsigned long long)tg_ref_err_addr(h), pc->line);
    if (tg_ref_status(h) != ST_LIST_ORDER || (uint64_t)tg_ref_err_addr(h) != line) error("pair fault", what);
    else printf("pair fault: %s\n", what);
  }
  tg_ref_block_ids(16);
}

/* ============================================================================
 * Entry
 * ============================================================================ */
int tg_model_check(const char *dir) {
  errors = 0;
  check_examples();
  check_faults();
  check_pairs();
  check_random(200);

  DIR *folder = opendir(dir);
  if (!folder) {
    error("cannot open", dir);
    return errors;
  }
  struct dirent *entry;
  char           names[64][128];
  int            count = 0;
  while ((entry = readdir(folder)) && count < 64) {
    size_t length = strlen(entry->d_name);
    if (length < 5 || strcmp(entry->d_name + length - 4, ".txt") || !strcmp(entry->d_name, "ref_counts.txt")) continue;
    snprintf(names[count], sizeof(names[count]), "%.*s", (int)(length - 4), entry->d_name);
    count++;
  }
  closedir(folder);
  if (count == 0) error("no case files in", dir);
  for (int i = 0; i < count; i++) check_case(dir, names[i]);
  layout_reset();
  return errors;
}

#ifdef __cplusplus
}
#endif
