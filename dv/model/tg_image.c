/* ============================================================================
 * tg_image.c : sparse memory image and CSR relation builder
 * ============================================================================ */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "svdpi.h"
#include "tg_image.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Sparse line store
 * ============================================================================ */
typedef struct {
  uint64_t line;
  int      used;
  uint8_t  data[64];
} image_line_t;

static image_line_t *table;
static uint64_t      table_size;
static uint64_t      table_used;

static uint64_t hash_line(uint64_t line) {
  line ^= line >> 29;
  line *= 0xbf58476d1ce4e5b9ull;
  line ^= line >> 32;
  return line;
}

static image_line_t *find_line(uint64_t line, int create);

static void grow_table(void) {
  image_line_t *old      = table;
  uint64_t      old_size = table_size;
  table_size = old_size ? old_size * 2 : 65536;
  table      = (image_line_t *)calloc(table_size, sizeof(image_line_t));
  table_used = 0;
  if (!table) {
    fprintf(stderr, "tg_image: out of memory\n");
    exit(2);
  }
  for (uint64_t i = 0; i < old_size; i++)
    if (old[i].used) memcpy(find_line(old[i].line, 1)->data, old[i].data, 64);
  free(old);
}

static image_line_t *find_line(uint64_t line, int create) {
  if (!table) {
    if (!create) return NULL;
    grow_table();
  }
  uint64_t mask = table_size - 1;
  for (uint64_t i = hash_line(line) & mask;; i = (i + 1) & mask) {
    if (!table[i].used) {
      if (!create) return NULL;
      if (2 * (table_used + 1) > table_size) {
        grow_table();
        return find_line(line, 1);
      }
      table[i].used = 1;
      table[i].line = line;
      memset(table[i].data, 0, 64);
      table_used++;
      return &table[i];
    }
    if (table[i].line == line) return &table[i];
  }
}

uint8_t tg_image_byte(uint64_t addr) {
  image_line_t *entry = find_line(addr >> 6, 0);
  return entry ? entry->data[addr & 63] : 0;
}

void tg_image_put_byte(uint64_t addr, uint8_t value) {
  find_line(addr >> 6, 1)->data[addr & 63] = value;
}

uint32_t tg_image_u32(uint64_t addr) {
  uint32_t value = 0;
  for (int i = 3; i >= 0; i--) value = (value << 8) | tg_image_byte(addr + i);
  return value;
}

uint64_t tg_image_u64(uint64_t addr) {
  return ((uint64_t)tg_image_u32(addr + 4) << 32) | tg_image_u32(addr);
}

/* ============================================================================
 * DPI access
 * ============================================================================ */
void tg_mem_clear(void) {
  free(table);
  table      = NULL;
  table_size = 0;
  table_used = 0;
}

void tg_mem_read_line(long long addr, svBitVecVal *data) {
  uint64_t base = (uint64_t)addr & ~63ull;
  for (int w = 0; w < 16; w++) data[w] = tg_image_u32(base + 4 * w);
}

void tg_mem_write_line(long long addr, const svBitVecVal *data, const svBitVecVal *strb) {
  uint64_t base = (uint64_t)addr & ~63ull;
  for (int b = 0; b < 64; b++)
    if ((strb[b / 32] >> (b % 32)) & 1) tg_image_put_byte(base + b, (data[b / 4] >> (8 * (b % 4))) & 0xff);
}

void tg_mem_write8(long long addr, int value) { tg_image_put_byte(addr, value & 0xff); }

void tg_mem_write32(long long addr, int value) {
  for (int i = 0; i < 4; i++) tg_image_put_byte(addr + i, ((uint32_t)value >> (8 * i)) & 0xff);
}

void tg_mem_write64(long long addr, long long value) {
  for (int i = 0; i < 8; i++) tg_image_put_byte(addr + i, ((uint64_t)value >> (8 * i)) & 0xff);
}

int tg_mem_read32(long long addr) { return (int)tg_image_u32(addr); }

long long tg_mem_read64(long long addr) { return (long long)tg_image_u64(addr); }

void tg_mem_fill(long long addr, long long bytes, int value) {
  for (long long i = 0; i < bytes; i++) tg_image_put_byte(addr + i, value & 0xff);
}

/* ============================================================================
 * Relation staging
 * ============================================================================ */
typedef struct {
  uint32_t src;
  uint32_t dst;
  uint64_t order;
} edge_t;

static edge_t  *edges;
static uint64_t edge_count;
static uint64_t edge_cap;

void tg_rel_clear(void) { edge_count = 0; }

void tg_rel_edge(int src, int dst) {
  if (edge_count == edge_cap) {
    edge_cap = edge_cap ? 2 * edge_cap : 4096;
    edges    = (edge_t *)realloc(edges, edge_cap * sizeof(edge_t));
  }
  edges[edge_count].src   = (uint32_t)src;
  edges[edge_count].dst   = (uint32_t)dst;
  edges[edge_count].order = edge_count;
  edge_count++;
}

long long tg_rel_staged(void) { return (long long)edge_count; }

static int by_source(const void *a, const void *b) {
  const edge_t *x = (const edge_t *)a, *y = (const edge_t *)b;
  if (x->src != y->src) return x->src < y->src ? -1 : 1;
  return x->order < y->order ? -1 : (x->order > y->order);
}

static int by_source_key(const void *a, const void *b) {
  const edge_t *x = (const edge_t *)a, *y = (const edge_t *)b;
  if (x->src != y->src) return x->src < y->src ? -1 : 1;
  return x->dst < y->dst ? -1 : (x->dst > y->dst);
}

/* Store the staged edges as a CSR relation over sources [0, n). With sorted
 * set, every list is sorted and duplicates are dropped; otherwise lists keep
 * the order in which their edges were staged. Returns E. */
long long tg_rel_store(long long off_base, long long nbr_base, long long n, int sorted) {
  qsort(edges, edge_count, sizeof(edge_t), sorted ? by_source_key : by_source);

  /* Offsets below the first source stay zero in the image, so a relation
   * over a huge N is written only where it has lists. */
  uint64_t position = 0;
  uint64_t e        = 0;
  uint64_t first    = edge_count ? edges[0].src : 0;
  for (uint64_t v = first; v <= (uint64_t)n; v++) {
    tg_mem_write64(off_base + 8 * v, position);
    while (e < edge_count && edges[e].src == v) {
      if (!sorted || e == 0 || edges[e - 1].src != v || edges[e - 1].dst != edges[e].dst) {
        tg_mem_write32(nbr_base + 4 * position, edges[e].dst);
        position++;
      }
      e++;
    }
  }
  if (e != edge_count) {
    fprintf(stderr, "tg_image: staged edge with source %u outside N = %lld\n", edges[e].src, n);
    return -1;
  }
  return (long long)position;
}

/* ============================================================================
 * Packed lists
 * ============================================================================ */
/* Write the low width bits of value at bit offset bit of the line at addr. */
void tg_line_field(long long addr, int bit, int width, long long value) {
  for (int i = 0; i < width; i++) {
    uint64_t at   = (uint64_t)addr + (uint64_t)(bit + i) / 8;
    uint8_t  mask = (uint8_t)(1u << ((bit + i) % 8));
    uint8_t  byte = tg_image_byte(at);
    if (((uint64_t)value >> i) & 1) byte |= mask;
    else byte &= (uint8_t)~mask;
    tg_image_put_byte(at, byte);
  }
}

static int delta_width(const uint32_t *keys, uint64_t count) {
  int width = 0;
  for (uint64_t i = 1; i < count; i++) {
    uint32_t delta = keys[i] - keys[i - 1] - 1;
    while (width < 32 && (delta >> width)) width++;
  }
  return width;
}

/* Encode one strictly increasing list as packed lines from line first of the
 * neighbor array at nbr_base, or only count them when write is clear.
 * Returns the number of lines. */
uint64_t tg_pack_list(const uint32_t *keys, uint64_t count, uint64_t nbr_base, uint64_t first, int write) {
  uint64_t next  = 0;
  uint64_t lines = 0;
  while (next < count) {
    uint64_t line   = nbr_base + 64 * (first + lines);
    int      offset = 43;
    int      blocks = 0;
    int      closed = 0;
    if (write) tg_mem_fill((long long)line, 64, 0);

    while (blocks < 4 && next < count && !closed) {
      uint64_t take  = count - next < 16 ? count - next : 16;
      int      width = delta_width(keys + next, take);

      /* shorten a block the line has no room for, then close the line */
      if (offset + 32 + (int)(take - 1) * width > 512) {
        closed = 1;
        while (take > 0) {
          width = delta_width(keys + next, take);
          if (offset + 32 + (int)(take - 1) * width <= 512) break;
          take--;
        }
        if (take == 0) break;
      }

      if (write) {
        tg_line_field((long long)line, 3 + 10 * blocks, 4, (long long)(take - 1));
        tg_line_field((long long)line, 7 + 10 * blocks, 6, width);
        tg_line_field((long long)line, offset, 32, keys[next]);
        for (uint64_t i = 1; i < take; i++)
          tg_line_field((long long)line, offset + 32 + (int)(i - 1) * width, width,
                        (uint32_t)(keys[next + i] - keys[next + i - 1] - 1));
      }
      offset += 32 + (int)(take - 1) * width;
      next += take;
      blocks++;
    }
    if (write) tg_line_field((long long)line, 0, 3, blocks);
    lines++;
  }
  return lines;
}

/* Store the staged edges as a packed relation over sources [0, n), with the
 * offsets in lines. Lists must be sorted, so with sorted clear every staged
 * list must already rise. With write clear only the lines are counted.
 * Returns E in lines, or -1. */
static long long pack_relation(long long off_base, long long nbr_base, long long n, int sorted, int write) {
  qsort(edges, edge_count, sizeof(edge_t), sorted ? by_source_key : by_source);

  uint32_t *keys  = (uint32_t *)malloc((edge_count + 1) * sizeof(uint32_t));
  uint64_t  lines = 0;
  uint64_t  e     = 0;
  uint64_t  first = edge_count ? edges[0].src : 0;
  for (uint64_t v = first; v <= (uint64_t)n; v++) {
    uint64_t count = 0;
    if (write) tg_mem_write64(off_base + 8 * v, lines);
    while (e < edge_count && edges[e].src == v) {
      if (!sorted || count == 0 || keys[count - 1] != edges[e].dst) {
        if (count && keys[count - 1] >= edges[e].dst) {
          fprintf(stderr, "tg_image: list of source %llu does not rise, so it cannot be packed\n",
                  (unsigned long long)v);
          free(keys);
          return -1;
        }
        keys[count++] = edges[e].dst;
      }
      e++;
    }
    lines += tg_pack_list(keys, count, (uint64_t)nbr_base, lines, write);
  }
  free(keys);
  if (e != edge_count) {
    fprintf(stderr, "tg_image: staged edge with source %u outside N = %lld\n", edges[e].src, n);
    return -1;
  }
  return (long long)lines;
}

long long tg_rel_packed_lines(long long n, int sorted) { return pack_relation(0, 0, n, sorted, 0); }

long long tg_rel_store_packed(long long off_base, long long nbr_base, long long n, int sorted) {
  return pack_relation(off_base, nbr_base, n, sorted, 1);
}

/* ============================================================================
 * Graph case files
 * ============================================================================ */
/* Stage an undirected edge list as a symmetric adjacency without self loops.
 * Returns the vertex count from the file's "# vertices" line. */
int tg_graph_load(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "tg_image: cannot open %s\n", path);
    return -1;
  }
  char     text[256];
  long     vertices = -1;
  unsigned u, v;
  tg_rel_clear();
  while (fgets(text, sizeof(text), file)) {
    if (text[0] == '#') {
      sscanf(text, "# vertices %ld", &vertices);
      continue;
    }
    if (sscanf(text, "%u %u", &u, &v) != 2) continue;
    if (u == v) continue;
    tg_rel_edge(u, v);
    tg_rel_edge(v, u);
  }
  fclose(file);
  if (vertices < 0) fprintf(stderr, "tg_image: %s has no vertices line\n", path);
  return (int)vertices;
}

#ifdef __cplusplus
}
#endif
