/* ============================================================================
 * tg_ref.c : leapfrog triejoin reference model and tuple scoreboard
 * ============================================================================ */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "svdpi.h"
#include "tg_image.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_VARS    6
#define MAX_RELS    8
#define MAX_ATOMS   4
#define MAX_QUERIES 256
#define KEY_SPACE   (1ull << 32)
#define POS_MASK    ((1ull << 40) - 1)
#define PACKED_E    (1ull << 34)
#define LINE_BITS   512
#define LINE_IDS    16
#define SEEK_RATIO  16

enum { ST_OK, ST_LIMIT, ST_ABORTED, ST_MEM_ERROR, ST_WRITE_ERROR, ST_LIST_ORDER, ST_BOUNDS, ST_DESC_FAULT };

/* ============================================================================
 * Query records
 * ============================================================================ */
/* Decoded packed lists are kept by their first line, so that a list opened
 * again is not decoded again. */
typedef struct {
  uint32_t *keys;
  uint64_t  count, end;
} decoded_t;

#define MEMO_LINES (1ull << 24)

typedef struct {
  uint64_t   off_base, nbr_base, n, e;
  int        format;
  decoded_t *memo;
} relation_t;

typedef struct {
  int      natoms;
  int      rel[MAX_ATOMS];
  int      src[MAX_ATOMS];
  uint8_t  gt_mask, lt_mask, ne_mask;
  int      has_label;
  uint64_t label_base, label_n;
} variable_t;

/* A packed list is decoded when its depth is entered, and its keys are then
 * taken from keys[low, high). A plain list is read from the image. */
typedef struct {
  uint64_t        begin, end;
  int             packed;
  uint64_t        low, high;
  const uint32_t *view;
  uint32_t       *keys;
  uint64_t        cap;
} list_t;

typedef struct {
  int        status;
  int        fault;
  int        form, flags, nvars, nrel;
  uint64_t   limit;
  uint64_t   count;
  relation_t rel[MAX_RELS];
  variable_t var[MAX_VARS];
  uint32_t   key[MAX_VARS];
  list_t     open[MAX_VARS][MAX_ATOMS];
  uint64_t   err_addr;
  uint32_t  *tuples;
  uint64_t   tuple_cap;
  int        keep_tuples;
  uint8_t   *stream;
  uint64_t   stream_len, stream_cap;
  uint32_t  *group_key;
  uint64_t  *group_count;
  uint64_t   groups, group_cap;
} query_t;

static query_t queries[MAX_QUERIES];
static int     query_count;

static uint8_t  b8(uint64_t a) { return tg_image_byte(a); }
static uint64_t u64(uint64_t a) { return tg_image_u64(a); }

/* ============================================================================
 * Descriptor validation
 * ============================================================================ */
static int validate(query_t *q, uint64_t desc, int read_error) {
  int      opcode     = b8(desc + 0x00);
  int      plan_lines = b8(desc + 0x05);
  uint64_t root_lo    = u64(desc + 0x10);
  uint64_t root_hi    = u64(desc + 0x18);
  uint64_t plan       = u64(desc + 0x20);
  uint64_t out_base   = u64(desc + 0x28);
  int      out_log2   = b8(desc + 0x30);
  int      vars       = q->nvars > MAX_VARS ? MAX_VARS : q->nvars;
  int      rels       = q->nrel > MAX_RELS ? MAX_RELS : q->nrel;

  if (opcode != 0x01) return 1;
  if (q->form > 2) return 2;
  if (q->nvars < 1 || q->nvars > MAX_VARS) return 3;
  if (q->nrel < 1 || q->nrel > MAX_RELS) return 4;
  if (plan_lines != 4 + (q->nvars + 1) / 2) return 5;

  /* The plan is read only once checks 1 to 5 pass and plan_addr is aligned,
   * and the checks that need it are made only when its read answered no
   * error. read_error names an error on the plan read. */
  int ring       = q->form != 1;
  int plan_read  = !(plan & 63);
  int plan_known = plan_read && !read_error;

  if (plan_known) {
    for (int v = 0; v < vars; v++)
      for (int i = 0; i < q->var[v].natoms && i < MAX_ATOMS; i++)
        if (q->var[v].rel[i] >= q->nrel) return 6;
    for (int v = 0; v < vars; v++)
      for (int i = 0; i < q->var[v].natoms && i < MAX_ATOMS; i++)
        if (q->var[v].src[i] >= v) return 7;
    for (int v = 0; v < vars; v++) {
      int natoms = q->var[v].natoms;
      if (v == 0 ? natoms != 0 : (natoms < 1 || natoms > MAX_ATOMS)) return 8;
    }
  }
  if (ring && (out_log2 > 24 || out_log2 == 0)) return 9;
  if (q->limit != 0 && q->form != 0) return 10;

  uint64_t misaligned = plan & 63;
  if (ring) misaligned |= out_base & 63;
  if (plan_known) {
    for (int r = 0; r < rels; r++) misaligned |= (q->rel[r].off_base | q->rel[r].nbr_base) & 63;
    for (int v = 0; v < vars; v++)
      if (q->var[v].has_label) misaligned |= q->var[v].label_base & 63;
  }
  if (misaligned) return 11;
  if ((q->flags & 2) && !(root_lo <= root_hi && root_hi <= KEY_SPACE)) return 12;
  if (read_error) return 13;
  for (int v = 0; v < vars; v++) {
    uint8_t later = (uint8_t)~((1u << v) - 1);
    if ((q->var[v].gt_mask | q->var[v].lt_mask | q->var[v].ne_mask) & later) return 14;
  }
  int opens[MAX_VARS] = {0};
  for (int v = 0; v < vars; v++)
    for (int i = 0; i < q->var[v].natoms && i < MAX_ATOMS; i++)
      if (q->var[v].src[i] < MAX_VARS && ++opens[q->var[v].src[i]] > 4) return 15;
  for (int r = 0; r < rels; r++) {
    if (q->rel[r].format > 1) return 16;
    if (q->rel[r].format == 1 && q->rel[r].e >= PACKED_E) return 16;
  }
  return 0;
}

/* ============================================================================
 * Join
 * ============================================================================ */
static void fail(query_t *q, int status, uint64_t addr) {
  if (q->status == ST_OK) {
    q->status   = status;
    q->err_addr = addr;
  }
}

static uint32_t list_key(query_t *q, int r, uint64_t position) {
  return tg_image_u32(q->rel[r].nbr_base + 4 * position);
}

/* ============================================================================
 * Packed lines
 * ============================================================================ */
static uint64_t line_bits(uint64_t line, int bit, int width) {
  uint64_t value = 0;
  for (int i = width - 1; i >= 0; i--)
    value = value << 1 | ((b8(line + (uint64_t)(bit + i) / 8) >> ((bit + i) % 8)) & 1);
  return value;
}

/* Decode the packed line at address line into keys. Keys are summed in 64
 * bits, so that a key above 0xFFFFFFFF is seen. Returns the number of keys,
 * or -1 for a line that the lane must refuse. */
static int decode_line(uint64_t line, uint32_t keys[64], uint64_t *first, uint64_t *last) {
  int      blocks = (int)line_bits(line, 0, 3);
  int      count[4], width[4], start[4];
  int      offset = 43;
  int      total  = 0;
  uint64_t before = 0;

  if (blocks < 1 || blocks > 4) return -1;
  for (int j = 0; j < blocks; j++) {
    count[j] = (int)line_bits(line, 3 + 10 * j, 4) + 1;
    width[j] = (int)line_bits(line, 7 + 10 * j, 6);
    if (width[j] > 32) return -1;
    start[j] = offset;
    offset += 32 + (count[j] - 1) * width[j];
  }
  if (offset > LINE_BITS) return -1;

  for (int j = 0; j < blocks; j++) {
    uint64_t key = line_bits(line, start[j], 32);
    if (j > 0 && key <= before) return -1;
    if (j == 0) *first = key;
    keys[total++] = (uint32_t)key;
    for (int i = 1; i < count[j]; i++) {
      key += line_bits(line, start[j] + 32 + (i - 1) * width[j], width[j]) + 1;
      keys[total++] = (uint32_t)key;
    }
    if (key > 0xFFFFFFFFull) return -1;
    before = key;
  }
  *last = before;
  return total;
}

/* Decode the lines of a packed list, checking each line and each line's
 * first key against the key before it. Returns 0, or -1 with the address of
 * the first faulty line in fault. */
static int decode_list(query_t *q, int r, list_t *list, uint64_t *fault) {
  relation_t *rel    = &q->rel[r];
  uint64_t    base   = rel->nbr_base;
  uint64_t    lines  = list->end - list->begin;
  uint64_t    before = 0;
  list->low  = 0;
  list->high = 0;
  list->view = list->keys;
  if (rel->memo && rel->memo[list->begin].keys && rel->memo[list->begin].end == list->end) {
    list->view = rel->memo[list->begin].keys;
    list->high = rel->memo[list->begin].count;
    return 0;
  }
  if (list->cap < 64 * lines) {
    list->cap  = 64 * lines;
    list->keys = (uint32_t *)realloc(list->keys, list->cap * sizeof(uint32_t));
  }
  for (uint64_t l = list->begin; l < list->end; l++) {
    uint64_t addr = base + 64 * l;
    uint64_t first = 0, last = 0;
    int      count = decode_line(addr, list->keys + list->high, &first, &last);
    if (count < 0 || (l > list->begin && first <= before)) {
      *fault = addr;
      return -1;
    }
    list->high += (uint64_t)count;
    before = last;
  }
  list->view = list->keys;
  if (rel->e <= MEMO_LINES) {
    if (!rel->memo) rel->memo = (decoded_t *)calloc(rel->e + 1, sizeof(decoded_t));
    decoded_t *entry = &rel->memo[list->begin];
    free(entry->keys);
    entry->keys  = (uint32_t *)malloc((list->high + 1) * sizeof(uint32_t));
    entry->count = list->high;
    entry->end   = list->end;
    memcpy(entry->keys, list->keys, list->high * sizeof(uint32_t));
  }
  return 0;
}

static uint32_t atom_key(query_t *q, int v, int i, uint64_t position) {
  list_t *list = &q->open[v][i];
  return list->packed ? list->view[position] : list_key(q, q->var[v].rel[i], position);
}

static void emit(query_t *q) {
  if (q->keep_tuples) {
    if (q->count == q->tuple_cap) {
      q->tuple_cap = q->tuple_cap ? 2 * q->tuple_cap : 1024;
      q->tuples    = (uint32_t *)realloc(q->tuples, q->tuple_cap * q->nvars * sizeof(uint32_t));
    }
    memcpy(q->tuples + q->count * q->nvars, q->key, q->nvars * sizeof(uint32_t));
  }
  q->count++;
}

static int passes(query_t *q, int v, uint32_t k) {
  variable_t *var = &q->var[v];
  for (int j = 0; j < v; j++) {
    if (((var->gt_mask >> j) & 1) && !(k > q->key[j])) return 0;
    if (((var->lt_mask >> j) & 1) && !(k < q->key[j])) return 0;
    if (((var->ne_mask >> j) & 1) && k == q->key[j]) return 0;
  }
  if (var->has_label) {
    if ((uint64_t)k >= var->label_n) return 0;
    if (!((b8(var->label_base + k / 8) >> (k % 8)) & 1)) return 0;
  }
  return 1;
}

static void descend(query_t *q, int v);

/* Bind key k to variable v: open every list that the binding selects. */
static void bind(query_t *q, int v, uint32_t k) {
  int empty = 0;
  q->key[v] = k;
  for (int w = v + 1; w < q->nvars; w++)
    for (int i = 0; i < q->var[w].natoms; i++) {
      if (q->var[w].src[i] != v) continue;
      relation_t *rel  = &q->rel[q->var[w].rel[i]];
      list_t     *list = &q->open[w][i];
      if ((uint64_t)k >= rel->n) {
        list->begin = list->end = list->low = list->high = 0;
        list->packed = 0;
        empty        = 1;
        continue;
      }
      uint64_t slot  = rel->off_base + 8 * (uint64_t)k;
      uint64_t begin = u64(slot), end = u64(slot + 8);
      if ((begin >> 40) || (end >> 40)) fail(q, ST_BOUNDS, (begin >> 40) ? slot : slot + 8);
      else if (end < begin || end > rel->e) fail(q, ST_BOUNDS, slot);
      if (q->status != ST_OK) return;
      list->begin  = begin;
      list->end    = end;
      list->packed = rel->format == 1;
      list->low    = begin;
      list->high   = end;
      empty |= begin == end;
    }
  if (empty) return;
  if (v == q->nvars - 1) emit(q);
  else descend(q, v + 1);
}

static uint64_t seek(query_t *q, int v, int i, uint64_t position, uint32_t target) {
  uint64_t end  = q->open[v][i].high;
  uint64_t step = 1;
  while (position + step < end && atom_key(q, v, i, position + step) < target) step *= 2;
  uint64_t low = position, high = position + step < end ? position + step : end;
  while (low < high) {
    uint64_t mid = low + (high - low) / 2;
    if (atom_key(q, v, i, mid) < target) low = mid + 1;
    else high = mid;
  }
  return low;
}

/* ============================================================================
 * Lane read order
 * ============================================================================ */
/* A fault is reported at the line that showed it, which depends on the lines
 * that the lane reads. A depth whose lists hold a fault is therefore walked
 * again in the lane's order: a plain list in blocks of block_ids IDs, a
 * packed list in lines. Each unit read is checked on its own, and the second
 * unit of a gallop pair is also checked against the first across their two
 * lines, with a fault there given at the second. */
static int block_ids = LINE_IDS;

void tg_ref_block_ids(int ids) { block_ids = ids; }

enum { READ_FOUND, READ_END, READ_FAULT };

typedef struct {
  query_t  *q;
  int       rel, packed;
  uint64_t  first, last;
  uint64_t  begin, end;
  uint64_t *start;
  uint8_t  *broken;
  uint32_t *keys;
  uint64_t  unit, pos;
  uint32_t  last_key;
  int       has_last;
} reader_t;

static uint32_t read_key(const reader_t *r, uint64_t i) {
  return r->packed ? r->keys[i] : list_key(r->q, r->rel, i);
}

static uint64_t read_low(const reader_t *r, uint64_t unit) {
  if (r->packed) return r->start[unit - r->first];
  uint64_t low = unit * block_ids;
  return low > r->begin ? low : r->begin;
}

static uint64_t read_high(const reader_t *r, uint64_t unit) {
  if (r->packed) return r->start[unit - r->first + 1];
  uint64_t high = (unit + 1) * block_ids;
  return high < r->end ? high : r->end;
}

static uint64_t read_line(const reader_t *r, uint64_t unit) {
  uint64_t line = r->packed ? unit : unit * block_ids / LINE_IDS;
  return r->q->rel[r->rel].nbr_base + 64 * line;
}

static uint64_t read_first_at(const reader_t *r, uint64_t unit, uint64_t from, uint32_t target) {
  uint64_t i = read_low(r, unit) > from ? read_low(r, unit) : from;
  while (i < read_high(r, unit) && read_key(r, i) < target) i++;
  return i;
}

static int read_reaches(const reader_t *r, uint64_t unit, uint32_t target) {
  return read_first_at(r, unit, 0, target) < read_high(r, unit);
}

/* Own check of a unit read from index from */
static int read_bad(const reader_t *r, uint64_t unit, uint64_t from) {
  if (r->packed && r->broken[unit - r->first]) return 1;
  uint64_t low = read_low(r, unit) > from ? read_low(r, unit) : from;
  uint64_t high = read_high(r, unit);
  for (uint64_t i = low + 1; i < high; i++)
    if (read_key(r, i) <= read_key(r, i - 1)) return 1;
  return low < high && r->has_last && read_key(r, low) <= r->last_key;
}

/* Second unit of a pair against the first. Two 4-ID blocks in one line
 * compare the second block's first key with the key just before it. */
static int read_pair_bad(const reader_t *r, uint64_t a, uint64_t b) {
  uint64_t before, after;
  if (r->packed) {
    before = read_high(r, a) - 1;
    after  = read_low(r, b);
  } else {
    uint64_t line_a = a * block_ids / LINE_IDS, line_b = b * block_ids / LINE_IDS;
    after  = line_a == line_b ? b * block_ids : line_b * LINE_IDS;
    before = line_a == line_b ? after - 1 : line_a * LINE_IDS + LINE_IDS - 1;
  }
  return read_key(r, after) <= read_key(r, before);
}

/* IDs left from index from, or lines when a packed list takes part */
static uint64_t read_left(const reader_t *r, uint64_t from, int lines) {
  if (!lines) return r->end - from;
  if (r->packed) return r->last + 1 - r->unit;
  return (r->end - from + LINE_IDS - 1) / LINE_IDS;
}

/* The key found becomes the last key only when the unit holds the key
 * before it, as the seek's prior key. */
static int read_found(reader_t *r, uint64_t unit, uint32_t target) {
  uint64_t i = read_first_at(r, unit, 0, target);
  if (i == read_high(r, unit)) i = read_low(r, unit);
  if (i > read_low(r, unit)) {
    r->last_key = read_key(r, i - 1);
    r->has_last = 1;
  }
  r->unit = unit;
  r->pos  = i;
  return READ_FOUND;
}

static int read_gallop(reader_t *r, uint64_t origin, uint32_t target, uint64_t *fault) {
  for (uint64_t reach = 1;; reach *= 4) {
    uint64_t a    = origin + reach < r->last ? origin + reach : r->last;
    uint64_t b    = origin + 2 * reach < r->last ? origin + 2 * reach : r->last;
    int      pair = origin + reach < r->last;
    uint64_t x, w;

    /* probe checks */
    if (read_bad(r, a, 0)) {
      *fault = read_line(r, a);
      return READ_FAULT;
    }
    if (pair && (read_bad(r, b, 0) || read_pair_bad(r, a, b))) {
      *fault = read_line(r, b);
      return READ_FAULT;
    }

    if (read_reaches(r, a, target)) {
      x = a;
      w = reach == 1 ? origin : origin + reach / 2;
    } else if (pair && read_reaches(r, b, target)) {
      x = b;
      w = a;
    } else if ((pair ? b : a) == r->last) {
      r->unit = r->last;
      r->pos  = r->end;
      return READ_END;
    } else continue;

    /* binary phase between the last two probes */
    if (read_key(r, read_low(r, x)) < target || x - w == 1) return read_found(r, x, target);
    uint64_t low = w, span = x - w;
    while (span > 1) {
      uint64_t probe = low + span / 2;
      if (read_bad(r, probe, 0)) {
        *fault = read_line(r, probe);
        return READ_FAULT;
      }
      if (!read_reaches(r, probe, target)) {
        low = probe;
        span -= span / 2;
      } else if (read_key(r, read_low(r, probe)) >= target) span /= 2;
      else return read_found(r, probe, target);
    }
    return read_found(r, low + 1, target);
  }
}

/* One target against the list of an atom other than the driver: the
 * compare of its current unit, then a gallop in seek mode or the next unit
 * in merge mode. */
static int read_seek(reader_t *r, uint32_t target, uint64_t driver_left, int lines, uint64_t *fault) {
  for (;;) {
    uint64_t unit = r->unit, high = read_high(r, unit);
    if (read_bad(r, unit, r->pos)) {
      *fault = read_line(r, unit);
      return READ_FAULT;
    }
    uint64_t i = read_first_at(r, unit, r->pos, target);
    if (i < high) {
      if (i > r->pos) {
        r->last_key = read_key(r, i - 1);
        r->has_last = 1;
      }
      r->pos = i;
      return READ_FOUND;
    }
    r->last_key = read_key(r, high - 1);
    r->has_last = 1;
    if (unit == r->last) {
      r->pos = r->end;
      return READ_END;
    }
    if (read_left(r, r->pos, lines) > SEEK_RATIO * driver_left) {
      int result = read_gallop(r, unit, target, fault);
      if (result == READ_FOUND && read_bad(r, r->unit, r->pos)) {
        *fault = read_line(r, r->unit);
        return READ_FAULT;
      }
      return result;
    }
    r->unit = unit + 1;
    r->pos  = read_low(r, unit + 1);
  }
}

static void read_open(query_t *q, int rel, const list_t *list, reader_t *r) {
  memset(r, 0, sizeof(*r));
  r->q      = q;
  r->rel    = rel;
  r->packed = list->packed;
  if (!r->packed) {
    r->begin = list->begin;
    r->end   = list->end;
    r->first = list->begin / block_ids;
    r->last  = (list->end - 1) / block_ids;
  } else {
    uint64_t lines = list->end - list->begin, count = 0;
    r->first  = list->begin;
    r->last   = list->end - 1;
    r->start  = (uint64_t *)calloc(lines + 1, sizeof(uint64_t));
    r->broken = (uint8_t *)calloc(lines, 1);
    r->keys   = (uint32_t *)malloc((64 * lines + 64) * sizeof(uint32_t));
    for (uint64_t l = 0; l < lines; l++) {
      uint64_t first = 0, last = 0;
      int      n     = decode_line(q->rel[rel].nbr_base + 64 * (list->begin + l), r->keys + count, &first, &last);
      r->start[l] = count;
      if (n < 0) r->broken[l] = 1;
      else count += (uint64_t)n;
    }
    r->start[lines] = count;
    r->end          = count;
  }
  r->unit = r->first;
  r->pos  = read_low(r, r->first);
}

static uint64_t read_length(const reader_t *r, int lines) {
  if (r->packed) return r->last + 1 - r->first;
  return lines ? (r->end - r->begin + LINE_IDS - 1) / LINE_IDS : r->end - r->begin;
}

/* 0 inside the bounds of the masks, 1 outside, 2 at or above the upper bound */
static int outside_bounds(query_t *q, int v, uint32_t k) {
  variable_t *var    = &q->var[v];
  int         result = 0;
  for (int j = 0; j < v; j++) {
    if (((var->lt_mask >> j) & 1) && k >= q->key[j]) return 2;
    if (((var->gt_mask >> j) & 1) && k <= q->key[j]) result = 1;
    if (((var->ne_mask >> j) & 1) && k == q->key[j]) result = 1;
  }
  return result;
}

/* The line at which the lane sees the first fault of depth v, or 0. The
 * driver loads one unit after another, and each unit's candidates are
 * resolved against every other atom in turn. */
static uint64_t lane_fault(query_t *q, int v) {
  variable_t *var = &q->var[v];
  reader_t    read[MAX_ATOMS];
  int         ended[MAX_ATOMS] = {0};
  int         driver = 0, stop = 0;
  uint64_t    fault = 0;

  for (int i = 0; i < var->natoms; i++) read_open(q, var->rel[i], &q->open[v][i], &read[i]);
  for (int i = 1; i < var->natoms; i++) {
    int lines = read[i].packed || read[driver].packed;
    if (read_length(&read[i], lines) < read_length(&read[driver], lines)) driver = i;
  }

  reader_t *d = &read[driver];
  while (!fault && !stop && d->unit <= d->last) {
    uint64_t unit = d->unit, high = read_high(d, unit);
    uint32_t candidate[64];
    int      open[64], count = 0;

    /* load */
    if (read_bad(d, unit, d->pos)) {
      fault = read_line(d, unit);
      break;
    }
    for (uint64_t i = d->pos; i < high && !stop; i++) {
      int outside = outside_bounds(q, v, read_key(d, i));
      if (outside == 2) stop = 1;
      else if (!outside) {
        candidate[count] = read_key(d, i);
        open[count++]    = 1;
      }
    }

    /* resolve */
    for (int i = 0; i < var->natoms && !fault; i++) {
      if (i == driver) continue;
      int      lines = read[i].packed || d->packed;
      uint64_t left  = read_left(d, read_low(d, unit), lines);
      for (int c = 0; c < count && !fault; c++) {
        if (!open[c]) continue;
        if (ended[i]) {
          open[c] = 0;
          continue;
        }
        int result = read_seek(&read[i], candidate[c], left, lines, &fault);
        if (result == READ_END) {
          ended[i] = 1;
          stop     = 1;
          open[c]  = 0;
        } else if (result == READ_FOUND) open[c] = read_key(&read[i], read[i].pos) == candidate[c];
      }
    }

    d->last_key = read_key(d, high - 1);
    d->has_last = 1;
    d->unit     = unit + 1;
    if (d->unit <= d->last) d->pos = read_low(d, d->unit);
  }

  for (int i = 0; i < var->natoms; i++) {
    free(read[i].start);
    free(read[i].broken);
    free(read[i].keys);
  }
  return fault;
}

static void descend(query_t *q, int v) {
  variable_t *var = &q->var[v];

  /* order check over every list of this depth, packed lists decoded */
  uint64_t fault = 0;
  for (int i = 0; i < var->natoms && !fault; i++) {
    list_t *list = &q->open[v][i];
    if (list->packed) {
      decode_list(q, var->rel[i], list, &fault);
      continue;
    }
    for (uint64_t p = list->begin + 1; p < list->end && !fault; p++)
      if (list_key(q, var->rel[i], p) <= list_key(q, var->rel[i], p - 1))
        fault = q->rel[var->rel[i]].nbr_base + 64 * (p / LINE_IDS);
  }
  if (fault) {
    uint64_t seen = lane_fault(q, v);
    fail(q, ST_LIST_ORDER, seen ? seen : fault);
    return;
  }

  /* driver is the shortest list */
  int driver = 0;
  for (int i = 1; i < var->natoms; i++)
    if (q->open[v][i].high - q->open[v][i].low < q->open[v][driver].high - q->open[v][driver].low) driver = i;

  uint64_t position[MAX_ATOMS];
  for (int i = 0; i < var->natoms; i++) position[i] = q->open[v][i].low;

  for (; position[driver] < q->open[v][driver].high; position[driver]++) {
    uint32_t k     = atom_key(q, v, driver, position[driver]);
    int      found = 1;
    for (int i = 0; i < var->natoms && found; i++) {
      if (i == driver) continue;
      position[i] = seek(q, v, i, position[i], k);
      found       = position[i] < q->open[v][i].high && atom_key(q, v, i, position[i]) == k;
    }
    if (found && passes(q, v, k)) bind(q, v, k);
    if (q->status != ST_OK) return;
  }
}

/* Root keys are bound in increasing order, so groups are kept in order. */
static void add_group(query_t *q, uint32_t key, uint64_t count) {
  if (q->groups == q->group_cap) {
    q->group_cap   = q->group_cap ? 2 * q->group_cap : 256;
    q->group_key   = (uint32_t *)realloc(q->group_key, q->group_cap * sizeof(uint32_t));
    q->group_count = (uint64_t *)realloc(q->group_count, q->group_cap * sizeof(uint64_t));
  }
  q->group_key[q->groups]   = key;
  q->group_count[q->groups] = count;
  q->groups++;
}

static void run_root(query_t *q, uint64_t desc) {
  uint64_t low = 0, high = KEY_SPACE;
  if (q->flags & 2) {
    low  = u64(desc + 0x10);
    high = u64(desc + 0x18);
  }
  for (int w = 1; w < q->nvars; w++)
    for (int i = 0; i < q->var[w].natoms; i++)
      if (q->var[w].src[i] == 0 && q->rel[q->var[w].rel[i]].n < high) high = q->rel[q->var[w].rel[i]].n;
  if (high - low > (1ull << 28) && high > low) {
    fprintf(stderr, "tg_ref: root range of %llu keys is too large for the model\n",
            (unsigned long long)(high - low));
    exit(2);
  }
  for (uint64_t k = low; k < high && q->status == ST_OK; k++) {
    uint64_t before = q->count;
    if (passes(q, 0, (uint32_t)k)) bind(q, 0, (uint32_t)k);
    if (q->form == 2 && q->count > before) add_group(q, (uint32_t)k, q->count - before);
  }
}

/* ============================================================================
 * DPI entry points
 * ============================================================================ */
/* Run the query whose descriptor sits at desc. read_error tells the model that
 * the descriptor or plan read will answer an error. Returns a handle. */
int tg_ref_run(long long desc, int read_error) {
  if (query_count == MAX_QUERIES) {
    fprintf(stderr, "tg_ref: too many queries\n");
    exit(2);
  }
  query_t *q = &queries[query_count];
  free(q->tuples);
  free(q->stream);
  free(q->group_key);
  free(q->group_count);
  for (int v = 0; v < MAX_VARS; v++)
    for (int i = 0; i < MAX_ATOMS; i++) free(q->open[v][i].keys);
  for (int r = 0; r < MAX_RELS; r++)
    if (q->rel[r].memo) {
      for (uint64_t l = 0; l <= q->rel[r].e; l++) free(q->rel[r].memo[l].keys);
      free(q->rel[r].memo);
    }
  memset(q, 0, sizeof(*q));

  q->form  = b8(desc + 0x01);
  q->flags = b8(desc + 0x02);
  q->nvars = b8(desc + 0x03);
  q->nrel  = b8(desc + 0x04);
  q->limit = u64(desc + 0x08);
  uint64_t plan = u64(desc + 0x20);
  for (int r = 0; r < MAX_RELS; r++) {
    q->rel[r].off_base = u64(plan + 32 * r + 0x00);
    q->rel[r].nbr_base = u64(plan + 32 * r + 0x08);
    q->rel[r].n        = u64(plan + 32 * r + 0x10);
    q->rel[r].e        = u64(plan + 32 * r + 0x18) & POS_MASK;
    q->rel[r].format   = b8(plan + 32 * r + 0x1D);
  }
  for (int v = 0; v < MAX_VARS; v++) {
    uint64_t    record = plan + 256 + 32 * v;
    variable_t *var    = &q->var[v];
    var->natoms  = b8(record + 0x00);
    var->gt_mask = b8(record + 0x01);
    var->lt_mask = b8(record + 0x02);
    var->ne_mask = b8(record + 0x03);
    for (int i = 0; i < MAX_ATOMS; i++) {
      var->rel[i] = b8(record + 0x04 + i) & 7;
      var->src[i] = (b8(record + 0x04 + i) >> 4) & 7;
    }
    var->has_label  = b8(record + 0x08) & 1;
    var->label_base = u64(record + 0x10);
    var->label_n    = u64(record + 0x18);
  }

  q->fault = validate(q, desc, read_error);
  if (q->fault) q->status = ST_DESC_FAULT;
  else {
    q->keep_tuples = q->form == 0;
    run_root(q, desc);
    if (q->status == ST_OK && q->form == 0 && q->limit != 0 && q->count >= q->limit) q->status = ST_LIMIT;
  }
  return query_count++;
}

void tg_ref_reset(void) { query_count = 0; }

int       tg_ref_status(int h) { return queries[h].status; }
int       tg_ref_fault(int h) { return queries[h].fault; }
int       tg_ref_nvars(int h) { return queries[h].nvars; }
long long tg_ref_count(int h) { return (long long)queries[h].count; }
long long tg_ref_err_addr(int h) { return (long long)queries[h].err_addr; }
long long tg_ref_groups(int h) { return (long long)queries[h].groups; }

/* Records or tuples that the completion record of a finished query holds */
long long tg_ref_written(int h) {
  query_t *q = &queries[h];
  if (q->form == 2) return (long long)q->groups;
  if (q->form == 0 && q->status == ST_LIMIT) return (long long)q->limit;
  return (long long)q->count;
}

/* ============================================================================
 * Scoreboard
 * ============================================================================ */
void tg_sb_line(int h, long long addr) {
  query_t *q = &queries[h];
  if (q->stream_len + 64 > q->stream_cap) {
    q->stream_cap = q->stream_cap ? 2 * q->stream_cap : 4096;
    q->stream     = (uint8_t *)realloc(q->stream, q->stream_cap);
  }
  for (int b = 0; b < 64; b++) q->stream[q->stream_len++] = tg_image_byte((uint64_t)addr + b);
}

long long tg_sb_lines(int h) { return (long long)(queries[h].stream_len / 64); }

static int nvars_sorting;

static int tuple_order(const void *a, const void *b) {
  const uint32_t *x = (const uint32_t *)a, *y = (const uint32_t *)b;
  for (int v = 0; v < nvars_sorting; v++)
    if (x[v] != y[v]) return x[v] < y[v] ? -1 : 1;
  return 0;
}

static int tuple_order_n(const uint32_t *x, const uint32_t *y, int nvars) {
  for (int v = 0; v < nvars; v++)
    if (x[v] != y[v]) return x[v] < y[v] ? -1 : 1;
  return 0;
}

static void print_tuple(const char *what, const uint32_t *t, int nvars) {
  fprintf(stderr, "  %s (", what);
  for (int v = 0; v < nvars; v++) fprintf(stderr, "%s0x%08x", v ? ", " : "", t[v]);
  fprintf(stderr, ")\n");
}

/* Compare the tuples in the output stream with the reference. seen tuples were
 * reported by the block. With subset set, the stream may hold any seen tuples
 * of the reference (LIMIT); with ordered set, it must hold them in order.
 * Returns the number of mismatches. */
int tg_sb_check(int h, long long seen, int ordered, int subset) {
  query_t *q     = &queries[h];
  int      nvars = q->nvars;
  uint64_t bytes = (uint64_t)seen * 4 * nvars;
  int      bad   = 0;

  if (bytes > q->stream_len) {
    fprintf(stderr, "tg_sb: %lld tuples reported, only %llu bytes in the ring\n", seen,
            (unsigned long long)q->stream_len);
    return 1;
  }
  if ((bytes + 63) / 64 != q->stream_len / 64) {
    fprintf(stderr, "tg_sb: %llu tuple bytes but %llu lines consumed\n", (unsigned long long)bytes,
            (unsigned long long)(q->stream_len / 64));
    bad++;
  }

  uint32_t *got = (uint32_t *)malloc(bytes + 4);
  for (uint64_t w = 0; w < bytes / 4; w++)
    got[w] = q->stream[4 * w] | (q->stream[4 * w + 1] << 8) | (q->stream[4 * w + 2] << 16) |
             ((uint32_t)q->stream[4 * w + 3] << 24);

  uint32_t *want  = q->tuples;
  uint64_t  nwant = q->count;
  if (!subset && (uint64_t)seen != nwant) {
    fprintf(stderr, "tg_sb: %lld tuples seen, %llu expected\n", seen, (unsigned long long)nwant);
    bad++;
  }

  /* ordered: strictly increasing, and with LIMIT the first tuples */
  if (ordered) {
    for (uint64_t t = 1; t < (uint64_t)seen; t++)
      if (tuple_order_n(got + (t - 1) * nvars, got + t * nvars, nvars) >= 0) {
        if (bad < 10) {
          fprintf(stderr, "tg_sb: ordered output does not increase at tuple %llu\n", (unsigned long long)t);
          print_tuple("before", got + (t - 1) * nvars, nvars);
          print_tuple("at", got + t * nvars, nvars);
        }
        bad++;
        break;
      }
    if (subset)
      for (uint64_t t = 0; t < (uint64_t)seen && t < nwant; t++)
        if (tuple_order_n(got + t * nvars, want + t * nvars, nvars)) {
          if (bad < 10) {
            fprintf(stderr, "tg_sb: ordered tuple %llu is not the reference's\n", (unsigned long long)t);
            print_tuple("seen", got + t * nvars, nvars);
            print_tuple("expected", want + t * nvars, nvars);
          }
          bad++;
          break;
        }
  }

  /* multiset: sort both, then merge */
  uint32_t *ref = (uint32_t *)malloc(nwant * 4 * nvars + 4);
  memcpy(ref, want, nwant * 4 * nvars);
  nvars_sorting = nvars;
  qsort(got, seen, 4 * nvars, tuple_order);
  qsort(ref, nwant, 4 * nvars, tuple_order);

  uint64_t i = 0, j = 0;
  while (i < (uint64_t)seen || j < nwant) {
    int c = i == (uint64_t)seen ? 1 : j == nwant ? -1 : tuple_order(got + i * nvars, ref + j * nvars);
    if (c == 0) {
      i++;
      j++;
      continue;
    }
    if (c < 0) {
      if (bad < 10) print_tuple("unexpected", got + i * nvars, nvars);
      bad++;
      i++;
    } else {
      if (!subset) {
        if (bad < 10) print_tuple("missing", ref + j * nvars, nvars);
        bad++;
      }
      j++;
    }
  }
  free(got);
  free(ref);
  return bad;
}

/* Compare the group records in the output stream with the reference. Every
 * record must match the reference's record of its key, and each key may come
 * once. With ordered set the records must come in reference order, and with
 * subset set a record may be missing. Returns the number of mismatches. */
int tg_sb_check_groups(int h, long long seen, int ordered, int subset) {
  query_t *q     = &queries[h];
  uint64_t bytes = (uint64_t)seen * 16;
  uint64_t next  = 0;
  int      bad   = 0;

  if (bytes > q->stream_len) {
    fprintf(stderr, "tg_sb: %lld group records reported, only %llu bytes in the ring\n", seen,
            (unsigned long long)q->stream_len);
    return 1;
  }
  if ((bytes + 63) / 64 != q->stream_len / 64) {
    fprintf(stderr, "tg_sb: %llu record bytes but %llu lines consumed\n", (unsigned long long)bytes,
            (unsigned long long)(q->stream_len / 64));
    bad++;
  }
  if (!subset && (uint64_t)seen != q->groups) {
    fprintf(stderr, "tg_sb: %lld group records seen, %llu expected\n", seen, (unsigned long long)q->groups);
    bad++;
  }

  uint8_t *taken = (uint8_t *)calloc(q->groups + 1, 1);
  for (uint64_t r = 0; r < (uint64_t)seen; r++) {
    const uint8_t *record   = q->stream + 16 * r;
    uint32_t       key      = 0, reserved = 0;
    uint64_t       count    = 0;
    for (int b = 3; b >= 0; b--) key = key << 8 | record[b];
    for (int b = 7; b >= 4; b--) reserved = reserved << 8 | record[b];
    for (int b = 15; b >= 8; b--) count = count << 8 | record[b];

    /* binary search over the reference's keys, which are sorted */
    uint64_t low = 0, high = q->groups;
    while (low < high) {
      uint64_t mid = low + (high - low) / 2;
      if (q->group_key[mid] < key) low = mid + 1;
      else high = mid;
    }
    int found = low < q->groups && q->group_key[low] == key;

    if (reserved) {
      if (bad < 10) fprintf(stderr, "tg_sb: record %llu of key 0x%08x has reserved word 0x%08x\n",
                            (unsigned long long)r, key, reserved);
      bad++;
    }
    if (!found) {
      if (bad < 10) fprintf(stderr, "tg_sb: record %llu has key 0x%08x, count %llu, not in the reference\n",
                            (unsigned long long)r, key, (unsigned long long)count);
      bad++;
      continue;
    }
    if (taken[low]) {
      if (bad < 10) fprintf(stderr, "tg_sb: key 0x%08x reported twice\n", key);
      bad++;
    }
    taken[low] = 1;
    if (count != q->group_count[low]) {
      if (bad < 10) fprintf(stderr, "tg_sb: key 0x%08x counted %llu, expected %llu\n", key,
                            (unsigned long long)count, (unsigned long long)q->group_count[low]);
      bad++;
    }
    if (ordered && low != next) {
      if (bad < 10) fprintf(stderr, "tg_sb: ordered record %llu has key 0x%08x, expected 0x%08x\n",
                            (unsigned long long)r, key, next < q->groups ? q->group_key[next] : 0);
      bad++;
    }
    next = low + 1;
  }
  for (uint64_t g = 0; g < q->groups && !subset; g++)
    if (!taken[g]) {
      if (bad < 10) fprintf(stderr, "tg_sb: key 0x%08x with count %llu missing\n", q->group_key[g],
                            (unsigned long long)q->group_count[g]);
      bad++;
    }
  free(taken);
  return bad;
}

/* ============================================================================
 * Reference counts from the sparse matrix script
 * ============================================================================ */
/* Look up a count in a "case kind value" file, or -1 when it is missing. */
long long tg_case_count(const char *path, const char *name, const char *kind) {
  FILE *file = fopen(path, "r");
  if (!file) return -1;
  char      text[256], case_name[128], kind_name[64];
  long long value, found = -1;
  while (fgets(text, sizeof(text), file))
    if (text[0] != '#' && sscanf(text, "%127s %63s %lld", case_name, kind_name, &value) == 3 &&
        !strcmp(case_name, name) && !strcmp(kind_name, kind))
      found = value;
  fclose(file);
  return found;
}

/* Key v of reference tuple t */
int tg_ref_key(int h, long long t, int v) { return (int)queries[h].tuples[t * queries[h].nvars + v]; }

#ifdef __cplusplus
}
#endif
