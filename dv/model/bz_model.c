#include "bz_model.h"

#include <stdbool.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define ADDR_MASK ((1ull << 40) - 1)
#define PAGE_BITS 12
#define PAGE_BYTES (1u << PAGE_BITS)
#define WORD_BYTES 32
#define BANK_WORDS 256

/* CONFIGURATION */
static int array_rows = 16;
static int array_cols = 16;
static int glb_banks = 32;

/* SPARSE MEMORY */
typedef struct {
  uint64_t key; /* page number plus one, zero when free */
  uint8_t *data;
} page_slot_t;

static page_slot_t *pages;
static size_t page_capacity;
static size_t page_count;

/* STATE OF THE LAST LAYER */
static int32_t *acc_buffer;
static size_t acc_capacity;
static unsigned acc_n, acc_m, acc_e, acc_f;

static unsigned long long counters[BZ_CNT_COUNT];

static void *checked_alloc(size_t bytes) {
  void *p = calloc(1, bytes ? bytes : 1);
  if (!p) {
    fprintf(stderr, "bz_model: out of memory\n");
    exit(2);
  }
  return p;
}

static inline unsigned ceil_div(unsigned a, unsigned b) { return (a + b - 1) / b; }
static inline unsigned min_u(unsigned a, unsigned b) { return a < b ? a : b; }
static inline unsigned max_u(unsigned a, unsigned b) { return a > b ? a : b; }
static inline unsigned long long max_ull(unsigned long long a, unsigned long long b) {
  return a > b ? a : b;
}

/* MEMORY */

static size_t page_hash(uint64_t key, size_t capacity) {
  return (size_t)((key * 0x9e3779b97f4a7c15ull) >> 20) & (capacity - 1);
}

static void page_grow(void) {
  size_t old_capacity = page_capacity;
  page_slot_t *old_pages = pages;
  page_capacity = old_capacity ? old_capacity * 2 : 1024;
  pages = (page_slot_t *)checked_alloc(page_capacity * sizeof(page_slot_t));
  for (size_t i = 0; i < old_capacity; i++) {
    if (!old_pages[i].key) continue;
    size_t slot = page_hash(old_pages[i].key, page_capacity);
    while (pages[slot].key) slot = (slot + 1) & (page_capacity - 1);
    pages[slot] = old_pages[i];
  }
  free(old_pages);
}

static uint8_t *page_find(uint64_t addr, bool create) {
  uint64_t key = ((addr & ADDR_MASK) >> PAGE_BITS) + 1;
  if (!page_capacity) {
    if (!create) return NULL;
    page_grow();
  }
  size_t slot = page_hash(key, page_capacity);
  while (pages[slot].key) {
    if (pages[slot].key == key) return pages[slot].data;
    slot = (slot + 1) & (page_capacity - 1);
  }
  if (!create) return NULL;
  if (2 * (page_count + 1) > page_capacity) {
    page_grow();
    return page_find(addr, create);
  }
  pages[slot].key = key;
  pages[slot].data = (uint8_t *)checked_alloc(PAGE_BYTES);
  page_count++;
  return pages[slot].data;
}

static uint8_t mem_get(uint64_t addr) {
  uint8_t *page = page_find(addr, false);
  return page ? page[addr & (PAGE_BYTES - 1)] : 0;
}

static void mem_set(uint64_t addr, uint8_t value) {
  page_find(addr, true)[addr & (PAGE_BYTES - 1)] = value;
}

static uint32_t mem_get32(uint64_t addr) {
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) value |= (uint32_t)mem_get((addr + i) & ADDR_MASK) << (8 * i);
  return value;
}

void bz_model_mem_write(long long addr, int value) {
  mem_set((uint64_t)addr & ADDR_MASK, (uint8_t)value);
}

int bz_model_mem_read(long long addr) { return mem_get((uint64_t)addr & ADDR_MASK); }

void bz_model_mem_write_block(uint64_t addr, const uint8_t *src, size_t len) {
  for (size_t i = 0; i < len; i++) mem_set((addr + i) & ADDR_MASK, src[i]);
}

void bz_model_mem_read_block(uint64_t addr, uint8_t *dst, size_t len) {
  for (size_t i = 0; i < len; i++) dst[i] = mem_get((addr + i) & ADDR_MASK);
}

void bz_model_reset(void) {
  for (size_t i = 0; i < page_capacity; i++) free(pages[i].data);
  free(pages);
  pages = NULL;
  page_capacity = 0;
  page_count = 0;
  acc_n = acc_m = acc_e = acc_f = 0;
  memset(counters, 0, sizeof(counters));
}

void bz_model_config(int rows, int cols, int banks) {
  array_rows = rows;
  array_cols = cols;
  glb_banks = banks;
}

/* DESCRIPTOR FIELDS */

static unsigned field(uint32_t word, unsigned lsb, unsigned width) {
  return (word >> lsb) & ((1u << width) - 1);
}

static int sign8(unsigned value) { return (int)(int8_t)(uint8_t)value; }

void bz_model_decode(const uint32_t *desc, bz_layer_t *layer) {
  memset(layer, 0, sizeof(*layer));
  layer->opcode = field(desc[0], 0, 8);
  layer->flags = desc[0] & 0xffff0000u;
  layer->c = field(desc[1], 0, 16);
  layer->m = field(desc[1], 16, 16);
  layer->h = field(desc[2], 0, 16);
  layer->w = field(desc[2], 16, 16);
  layer->e = field(desc[3], 0, 16);
  layer->f = field(desc[3], 16, 16);
  layer->n = field(desc[4], 0, 16);
  layer->r = field(desc[4], 16, 4);
  layer->s = field(desc[4], 20, 4);
  layer->u = field(desc[4], 24, 3);
  layer->pad_top = field(desc[5], 0, 4);
  layer->pad_bottom = field(desc[5], 4, 4);
  layer->pad_left = field(desc[5], 8, 4);
  layer->pad_right = field(desc[5], 12, 4);
  layer->pool_window = field(desc[5], 16, 4);
  layer->pool_stride = field(desc[5], 20, 2);
  layer->pool_pad = field(desc[5], 22, 1);
  layer->pool_avg = field(desc[5], 23, 1);
  layer->p4 = field(desc[6], 0, 3);
  layer->ce = field(desc[6], 4, 4);
  layer->rows = field(desc[6], 8, 5);
  layer->cols = field(desc[6], 16, 5);
  layer->tile_h = field(desc[7], 0, 16);
  layer->tile_w = field(desc[7], 16, 16);
  layer->clamp_lo = sign8(field(desc[8], 0, 8));
  layer->clamp_hi = sign8(field(desc[8], 8, 8));
  layer->b1 = field(desc[8], 16, 12);
  layer->ifmap_addr = desc[9] | (uint64_t)field(desc[14], 0, 8) << 32;
  layer->weight_addr = desc[10] | (uint64_t)field(desc[14], 8, 8) << 32;
  layer->param_addr = desc[11] | (uint64_t)field(desc[14], 16, 8) << 32;
  layer->resid_addr = desc[12] | (uint64_t)field(desc[14], 24, 8) << 32;
  layer->out_addr = desc[13] | (uint64_t)field(desc[15], 0, 8) << 32;
  layer->if_row_stride = desc[16];
  layer->if_group_stride = desc[17];
  layer->if_batch_stride = desc[18];
  layer->out_row_stride = desc[19];
  layer->out_group_stride = desc[20];
  layer->out_batch_stride = desc[21];
  layer->if_mat_stride = desc[29];
  layer->weight_mat_stride = desc[30];
  layer->out_mat_stride = desc[31];
  for (int i = 0; i < BZ_RG_COUNT; i++) {
    layer->region_base[i] = field(desc[22 + i], 0, 16);
    layer->region_size[i] = field(desc[22 + i], 16, 16);
  }
}

void bz_model_encode(const bz_layer_t *layer, uint32_t *desc) {
  memset(desc, 0, BZ_DESC_WORDS * sizeof(uint32_t));
  desc[0] = (layer->opcode & 0xff) | (layer->flags & 0xffff0000u);
  desc[1] = (layer->c & 0xffff) | (layer->m & 0xffff) << 16;
  desc[2] = (layer->h & 0xffff) | (layer->w & 0xffff) << 16;
  desc[3] = (layer->e & 0xffff) | (layer->f & 0xffff) << 16;
  desc[4] = (layer->n & 0xffff) | (layer->r & 0xf) << 16 | (layer->s & 0xf) << 20 |
            (layer->u & 0x7) << 24;
  desc[5] = (layer->pad_top & 0xf) | (layer->pad_bottom & 0xf) << 4 | (layer->pad_left & 0xf) << 8 |
            (layer->pad_right & 0xf) << 12 | (layer->pool_window & 0xf) << 16 |
            (layer->pool_stride & 0x3) << 20 | (layer->pool_pad & 0x1) << 22 |
            (layer->pool_avg & 0x1) << 23;
  desc[6] = (layer->p4 & 0x7) | (layer->ce & 0xf) << 4 | (layer->rows & 0x1f) << 8 |
            (layer->cols & 0x1f) << 16;
  desc[7] = (layer->tile_h & 0xffff) | (layer->tile_w & 0xffff) << 16;
  desc[8] = ((unsigned)layer->clamp_lo & 0xff) | ((unsigned)layer->clamp_hi & 0xff) << 8 |
            (layer->b1 & 0xfff) << 16;
  desc[9] = (uint32_t)layer->ifmap_addr;
  desc[10] = (uint32_t)layer->weight_addr;
  desc[11] = (uint32_t)layer->param_addr;
  desc[12] = (uint32_t)layer->resid_addr;
  desc[13] = (uint32_t)layer->out_addr;
  desc[14] = (uint32_t)(layer->ifmap_addr >> 32 & 0xff) |
             (uint32_t)(layer->weight_addr >> 32 & 0xff) << 8 |
             (uint32_t)(layer->param_addr >> 32 & 0xff) << 16 |
             (uint32_t)(layer->resid_addr >> 32 & 0xff) << 24;
  desc[15] = (uint32_t)(layer->out_addr >> 32 & 0xff);
  desc[16] = layer->if_row_stride;
  desc[17] = layer->if_group_stride;
  desc[18] = layer->if_batch_stride;
  desc[19] = layer->out_row_stride;
  desc[20] = layer->out_group_stride;
  desc[21] = layer->out_batch_stride;
  for (int i = 0; i < BZ_RG_COUNT; i++)
    desc[22 + i] = (layer->region_base[i] & 0xffff) | (layer->region_size[i] & 0xffff) << 16;
  desc[29] = layer->if_mat_stride;
  desc[30] = layer->weight_mat_stride;
  desc[31] = layer->out_mat_stride;
}

/* DERIVED QUANTITIES */

typedef struct {
  unsigned c4, m4, p, groups, block_words, blocks, pairs, vertical_passes;
  unsigned ipitch, opitch, ppitch, tile_rows;
  unsigned channel_blocks; /* MB */
  unsigned pass_words;     /* largest pass in filter words, Wp */
  unsigned ring_slots;     /* slots of a streamed weights region */
  unsigned ring_slots_min; /* slots that the REGION rule asks for */
  unsigned min_size[BZ_RG_COUNT];
  bool used[BZ_RG_COUNT];
} derived_t;

static bool is_layer(unsigned opcode) {
  return opcode == BZ_OP_CONV || opcode == BZ_OP_DWCONV || opcode == BZ_OP_FC;
}

/* OUTPUT SHAPE AND TILES */

static bool pooled(const bz_layer_t *l) {
  return (l->flags & BZ_FLAG_POOL) && l->opcode != BZ_OP_FC;
}

static unsigned pool_extent(const bz_layer_t *l, unsigned size) {
  unsigned padded = size + 2 * l->pool_pad;
  if (!l->pool_stride || padded < l->pool_window) return 0;
  return (padded - l->pool_window) / l->pool_stride + 1;
}

/* Rows and columns of the output tensor in DRAM */
static unsigned output_height(const bz_layer_t *l) {
  if (l->opcode == BZ_OP_FC) return 1;
  return pooled(l) ? pool_extent(l, l->e) : l->e;
}

static unsigned output_width(const bz_layer_t *l) {
  if (l->opcode == BZ_OP_FC) return 1;
  return pooled(l) ? pool_extent(l, l->f) : l->f;
}

/* Rows that tile_h counts: pooled rows with POOL, else convolution rows */
static unsigned output_tile_rows(const bz_layer_t *l) {
  return l->opcode == BZ_OP_FC ? 1 : output_height(l);
}

static unsigned tile_count(const bz_layer_t *l) {
  if (l->opcode == BZ_OP_FC || !l->tile_h) return 1;
  return ceil_div(output_tile_rows(l), l->tile_h);
}

/* Output rows [o0, o0 + ot) of a tile, pooled with POOL */
static void tile_output(const bz_layer_t *l, unsigned tile, unsigned *o0, unsigned *ot) {
  unsigned total = output_tile_rows(l);
  *o0 = tile * l->tile_h;
  *ot = min_u(l->tile_h, total - *o0);
}

/* Convolution rows [e0, e0 + et) that a tile computes. Pooled tiles overlap
   by the window minus the stride and are clipped to the image. */
static void tile_span(const bz_layer_t *l, unsigned tile, unsigned *e0, unsigned *et) {
  unsigned o0, ot;
  if (l->opcode == BZ_OP_FC) {
    *e0 = 0;
    *et = 1;
    return;
  }
  tile_output(l, tile, &o0, &ot);
  if (!pooled(l)) {
    *e0 = o0;
    *et = ot;
    return;
  }
  int lo = (int)(o0 * l->pool_stride) - (int)l->pool_pad;
  int hi = (int)((o0 + ot - 1) * l->pool_stride + l->pool_window - 1) - (int)l->pool_pad;
  if (lo < 0) lo = 0;
  if (hi > (int)l->e - 1) hi = (int)l->e - 1;
  *e0 = (unsigned)lo;
  *et = (unsigned)(hi - lo + 1);
}

/* Valid only once the FOLD rule holds. */
static void derive(const bz_layer_t *layer, derived_t *d) {
  bool w4 = layer->flags & BZ_FLAG_W4;
  bool dw = layer->opcode == BZ_OP_DWCONV;
  bool fc = layer->opcode == BZ_OP_FC;
  memset(d, 0, sizeof(*d));
  d->c4 = ceil_div(layer->c, 4);
  d->m4 = ceil_div(layer->m, 4);
  d->p = dw ? 4 : 4 * layer->p4;
  d->groups = d->c4 / layer->ce;
  d->block_words = dw ? ceil_div(4 * layer->s, WORD_BYTES)
                      : ceil_div(d->p * layer->s * layer->ce * (w4 ? 2 : 4), WORD_BYTES);
  d->blocks = dw ? d->m4 * layer->r : ceil_div(d->m4, layer->p4) * d->groups * layer->r;
  d->pairs = dw ? layer->r : d->groups * layer->r;
  d->vertical_passes = ceil_div(d->pairs, layer->rows);
  d->channel_blocks = dw ? d->m4 : ceil_div(d->m4, layer->p4);
  d->ipitch = ceil_div(layer->pad_left + layer->w, 8);
  d->opitch = ceil_div(layer->f, 8);
  if (fc) {
    d->ipitch = ceil_div(d->c4, 8);
    d->opitch = ceil_div(d->m4, 8);
  }
  d->ppitch = ceil_div(output_width(layer), 8);
  unsigned conv_rows = layer->tile_h;
  if (pooled(layer)) conv_rows = (layer->tile_h - 1) * layer->pool_stride + layer->pool_window;
  d->tile_rows = min_u(layer->h, (conv_rows - 1) * layer->u + layer->r);

  d->min_size[BZ_RG_IFMAP] = d->c4 * d->tile_rows * d->ipitch;
  d->min_size[BZ_RG_WEIGHT] = d->blocks * d->block_words;
  d->min_size[BZ_RG_PSUM0] = layer->cols * ceil_div(layer->tile_w * layer->p4, 2);
  d->min_size[BZ_RG_PSUM1] = d->min_size[BZ_RG_PSUM0];
  d->min_size[BZ_RG_PARAM] = d->m4;
  d->min_size[BZ_RG_OUT] = d->m4 * layer->tile_h * d->opitch;
  d->min_size[BZ_RG_RESID] = d->min_size[BZ_RG_OUT];
  if (pooled(layer))
    d->min_size[BZ_RG_OUT] = d->m4 * (conv_rows * d->opitch + layer->tile_h * d->ppitch);
  if (fc) {
    d->min_size[BZ_RG_IFMAP] = layer->tile_w * d->ipitch;
    d->min_size[BZ_RG_OUT] = layer->tile_w * d->opitch;
    d->min_size[BZ_RG_RESID] = d->min_size[BZ_RG_OUT];
  }

  /* Streamed weights: a ring of whole banks, one pass plus one slot at least */
  d->pass_words = min_u(layer->cols, d->channel_blocks) * min_u(layer->rows, d->pairs) *
                  d->block_words;
  d->ring_slots_min = max_u(3, ceil_div(d->pass_words, BANK_WORDS) + 1);
  d->ring_slots = layer->region_size[BZ_RG_WEIGHT] / BANK_WORDS;
  if (layer->flags & BZ_FLAG_WSTREAM) d->min_size[BZ_RG_WEIGHT] = d->ring_slots_min * BANK_WORDS;

  d->used[BZ_RG_IFMAP] = d->used[BZ_RG_WEIGHT] = true;
  d->used[BZ_RG_PARAM] = d->used[BZ_RG_OUT] = true;
  d->used[BZ_RG_PSUM0] = d->used[BZ_RG_PSUM1] = d->vertical_passes > 1;
  d->used[BZ_RG_RESID] = layer->flags & BZ_FLAG_RESIDUAL;
}

/* LEGALITY */

static const uint32_t reserved_mask[BZ_DESC_WORDS] = {
    0xffc0ff00u, 0, 0, 0, 0xf8000000u, 0xff000000u, 0xffe0e008u, 0,
    0xf0000000u, 0, 0, 0, 0,           0,           0,           0xffffff00u,
    0,           0, 0, 0, 0,           0,           0,           0,
    0,           0, 0, 0, 0,           0,           0,           0};

static int check_layer(const uint32_t *desc, const bz_layer_t *l) {
  if (!is_layer(l->opcode) && l->opcode != BZ_OP_FENCE) return BZ_ILL_OPCODE;

  if (l->opcode == BZ_OP_FENCE) {
    if (desc[0] & ~(0xffu | BZ_FLAG_IRQ)) return BZ_ILL_RESERVED;
    for (int i = 1; i < BZ_DESC_WORDS; i++)
      if (desc[i]) return BZ_ILL_RESERVED;
    return BZ_ILL_NONE;
  }
  bool dw = l->opcode == BZ_OP_DWCONV;
  bool fc = l->opcode == BZ_OP_FC;
  for (int i = 0; i < BZ_DESC_WORDS; i++)
    if (desc[i] & reserved_mask[i]) return BZ_ILL_RESERVED;
  if (!fc && (desc[29] || desc[30] || desc[31])) return BZ_ILL_RESERVED;

  if (l->c < 1 || l->c > 4096 || l->m < 1 || l->m > 4096) return BZ_ILL_DIM;
  if (l->h < 1 || l->h > 2048 || l->w < 1 || l->w > 2048) return BZ_ILL_DIM;
  if (l->n < 1) return BZ_ILL_DIM;
  if (l->r < 1 || l->r > 11 || l->s < 1 || l->s > 11 || l->u < 1 || l->u > 4) return BZ_ILL_DIM;
  if (l->pad_top > 7 || l->pad_bottom > 7 || l->pad_left > 7 || l->pad_right > 7) return BZ_ILL_DIM;
  if (l->pad_top >= l->r || l->pad_bottom >= l->r) return BZ_ILL_DIM;
  if (l->pad_left >= l->s || l->pad_right >= l->s) return BZ_ILL_DIM;
  if (!fc && l->n != 1) return BZ_ILL_DIM;
  if (dw && (l->m != l->c || (l->flags & BZ_FLAG_W4))) return BZ_ILL_DIM;
  if (fc &&
      (l->h != 1 || l->w != 1 || l->e != 1 || l->f != 1 || l->r != 1 || l->s != 1 || l->u != 1))
    return BZ_ILL_DIM;
  if (!fc && (l->b1 || (l->flags & BZ_FLAG_WSTREAM))) return BZ_ILL_DIM;
  bool pool = l->flags & BZ_FLAG_POOL;
  if (pool && (fc || (l->flags & BZ_FLAG_RESIDUAL))) return BZ_ILL_DIM;
  if (pool && (l->pool_window < 2 || l->pool_window > 3 || l->pool_stride < 1 ||
               l->pool_stride > 2 || l->pool_pad > 1))
    return BZ_ILL_DIM;

  if (!fc) {
    unsigned padded_h = l->h + l->pad_top + l->pad_bottom;
    unsigned padded_w = l->w + l->pad_left + l->pad_right;
    if (padded_h < l->r || padded_w < l->s) return BZ_ILL_SHAPE;
    if (l->e != (padded_h - l->r) / l->u + 1) return BZ_ILL_SHAPE;
    if (l->f != (padded_w - l->s) / l->u + 1) return BZ_ILL_SHAPE;
    if (pool && (l->e + 2 * l->pool_pad < l->pool_window ||
                 l->f + 2 * l->pool_pad < l->pool_window))
      return BZ_ILL_SHAPE;
  }

  unsigned c4 = ceil_div(l->c, 4);
  if (l->p4 < 1 || l->p4 > 4 || (dw && l->p4 != 1)) return BZ_ILL_FOLD;
  if ((l->ce != 1 && l->ce != 2 && l->ce != 4 && l->ce != 8) || c4 % l->ce) return BZ_ILL_FOLD;
  if (dw && l->ce != 1) return BZ_ILL_FOLD;
  if (l->rows < 1 || l->rows > (unsigned)array_rows) return BZ_ILL_FOLD;
  if (l->cols < 1 || l->cols > (unsigned)array_cols) return BZ_ILL_FOLD;
  if (l->tile_h < 1 || l->tile_h > output_tile_rows(l)) return BZ_ILL_FOLD;
  if (fc ? (l->tile_w < 1 || l->tile_w > l->n) : l->tile_w != l->f) return BZ_ILL_FOLD;

  derived_t d;
  derive(l, &d);
  /* Every output word of an FC horizontal pass is complete within the pass */
  if (fc && (l->cols * l->p4) % 8 && d.channel_blocks > l->cols) return BZ_ILL_FOLD;
  if (d.block_words * WORD_BYTES > 512) return BZ_ILL_SPAD;
  if (l->ce * (l->s - 1) + 4 > 16 || l->s * l->ce > 16) return BZ_ILL_SPAD;

  unsigned capacity = (unsigned)glb_banks * BANK_WORDS;
  for (int i = 0; i < BZ_RG_COUNT; i++) {
    if (!d.used[i]) continue;
    if (l->region_base[i] + l->region_size[i] > capacity) return BZ_ILL_REGION;
    if (l->region_size[i] < d.min_size[i]) return BZ_ILL_REGION;
  }
  if ((l->flags & BZ_FLAG_WSTREAM) && ((l->region_base[BZ_RG_WEIGHT] % BANK_WORDS) ||
                                       (l->region_size[BZ_RG_WEIGHT] % BANK_WORDS)))
    return BZ_ILL_REGION;

  for (int i = 0; i < BZ_RG_COUNT; i++)
    for (int j = i + 1; j < BZ_RG_COUNT; j++) {
      if (!d.used[i] || !d.used[j]) continue;
      unsigned a0 = l->region_base[i], a1 = a0 + l->region_size[i];
      unsigned b0 = l->region_base[j], b1 = b0 + l->region_size[j];
      if (a0 < b1 && b0 < a1) return BZ_ILL_OVERLAP;
    }
  return BZ_ILL_NONE;
}

int bz_model_check_desc(const uint32_t *desc) {
  bz_layer_t layer;
  bz_model_decode(desc, &layer);
  return check_layer(desc, &layer);
}

/* ARITHMETIC */

int bz_model_requant(int acc, int bias, int mult, int shift) {
  int32_t t = (int32_t)((uint32_t)acc + (uint32_t)bias);
  int64_t u = (int64_t)t * (int64_t)(uint16_t)mult;
  int64_t v;
  if (shift == 0) {
    v = u;
  } else if (shift >= 62) {
    v = 0; /* |u| < 2^47, so the quotient rounds to zero */
  } else {
    int64_t q = u >> shift;
    int64_t rem = u - (q << shift);
    int64_t half = (int64_t)1 << (shift - 1);
    if (rem > half || (rem == half && (q & 1))) q++;
    v = q;
  }
  if (v > 127) return 127;
  if (v < -128) return -128;
  return (int)v;
}

static int weight_at(const bz_layer_t *l, const derived_t *d, uint64_t weights, unsigned m,
                     unsigned c, unsigned r, unsigned s) {
  bool w4 = l->flags & BZ_FLAG_W4;
  bool dw = l->opcode == BZ_OP_DWCONV;
  unsigned b = m / d->p, q = (m % d->p) / 4, lane = m % 4;
  unsigned group = c / 4, g = group / l->ce, k = group % l->ce, channel = c % 4;
  uint64_t block = dw ? (uint64_t)b * l->r + r : ((uint64_t)b * d->groups + g) * l->r + r;
  uint64_t base = weights + (uint64_t)WORD_BYTES * d->block_words * block;
  if (dw) return (int8_t)mem_get((base + 4ull * s + lane) & ADDR_MASK);
  uint64_t index = ((uint64_t)q * l->s + s) * l->ce + k;
  if (!w4) return (int8_t)mem_get((base + (index * 4 + channel) * 4 + lane) & ADDR_MASK);
  uint8_t byte = mem_get((base + (index * 2 + channel / 2) * 4 + lane) & ADDR_MASK);
  int nibble = (channel & 1) ? byte >> 4 : byte & 0xf;
  return nibble >= 8 ? nibble - 16 : nibble;
}

static uint64_t entry_addr(uint64_t base, uint32_t batch_stride, uint32_t group_stride,
                           uint32_t row_stride, unsigned n, unsigned g, unsigned y, unsigned x) {
  return (base + (uint64_t)n * batch_stride + (uint64_t)g * group_stride +
          (uint64_t)y * row_stride + 4ull * x) &
         ADDR_MASK;
}

/* Rounds sum / count to the nearest integer, ties to even, for count 1 to 9 */
static int average(int sum, int count) {
  int floor_q = sum >= 0 ? sum / count : -((-sum + count - 1) / count);
  int twice_rem = 2 * (sum - floor_q * count);
  if (twice_rem > count || (twice_rem == count && (floor_q & 1))) floor_q++;
  return floor_q;
}

/* Pools the INT8 outputs of one channel and writes the pooled rows. Padded
   elements are left out of both the maximum and the average. */
static void pool_channel(const bz_layer_t *l, unsigned n, unsigned m, const int8_t *plane) {
  unsigned rows = output_height(l), cols = output_width(l);
  for (unsigned py = 0; py < rows; py++)
    for (unsigned px = 0; px < cols; px++) {
      int best = -128, sum = 0, count = 0;
      for (unsigned wy = 0; wy < l->pool_window; wy++)
        for (unsigned wx = 0; wx < l->pool_window; wx++) {
          int y = (int)(py * l->pool_stride + wy) - (int)l->pool_pad;
          int x = (int)(px * l->pool_stride + wx) - (int)l->pool_pad;
          if (y < 0 || x < 0 || y >= (int)l->e || x >= (int)l->f) continue;
          int value = plane[(size_t)y * l->f + x];
          if (value > best) best = value;
          sum += value;
          count++;
        }
      int value = l->pool_avg ? average(sum, count) : best;
      if (m >= l->m) value = 0;
      uint64_t out = entry_addr(l->out_addr, l->out_batch_stride, l->out_group_stride,
                                l->out_row_stride, n, m / 4, py, px) +
                     m % 4;
      mem_set(out & ADDR_MASK, (uint8_t)value);
    }
}

static void keep_sums(unsigned n, unsigned m, unsigned e, unsigned f) {
  size_t size = (size_t)n * m * e * f;
  if (size > acc_capacity) {
    free(acc_buffer);
    acc_buffer = (int32_t *)checked_alloc(size * sizeof(int32_t));
    acc_capacity = size;
  }
  acc_n = n;
  acc_m = m;
  acc_e = e;
  acc_f = f;
}

/* PPU steps of one sum of channel m, with the parameters at params */
static int post_process(const bz_layer_t *l, uint64_t params, unsigned m, int32_t acc,
                        uint64_t residual_byte) {
  int32_t bias = (int32_t)mem_get32((params + 8ull * m) & ADDR_MASK);
  unsigned mult = mem_get((params + 8ull * m + 4) & ADDR_MASK) |
                  mem_get((params + 8ull * m + 5) & ADDR_MASK) << 8;
  unsigned shift = mem_get((params + 8ull * m + 6) & ADDR_MASK);
  int value = bz_model_requant(acc, bias, (int)mult, (int)shift);
  if (l->flags & BZ_FLAG_RESIDUAL) {
    value += (int8_t)mem_get(residual_byte & ADDR_MASK);
    value = value > 127 ? 127 : value < -128 ? -128 : value;
  }
  if (value < l->clamp_lo) value = l->clamp_lo;
  if (value > l->clamp_hi) value = l->clamp_hi;
  return value;
}

/* Product b of a batched FC: position n is a run of 4 C4 bytes at ifmap + b
   if_mat_stride + n if_batch_stride, and the output and residual runs follow
   the output strides. The sums of product b, row n are kept as row b N + n. */
static void compute_fc(const bz_layer_t *l) {
  derived_t d;
  derive(l, &d);
  unsigned products = l->b1 + 1;
  unsigned channels_in = 4 * d.c4, channels_out = 4 * d.m4;
  keep_sums(products * l->n, l->m, 1, 1);
  int8_t *input = (int8_t *)checked_alloc((size_t)l->n * channels_in);
  int8_t *weight = (int8_t *)checked_alloc((size_t)channels_out * channels_in);

  for (unsigned b = 0; b < products; b++) {
    uint64_t ifmap = l->ifmap_addr + (uint64_t)b * l->if_mat_stride;
    uint64_t weights = l->weight_addr + (uint64_t)b * l->weight_mat_stride;
    uint64_t out = l->out_addr + (uint64_t)b * l->out_mat_stride;
    uint64_t resid = l->resid_addr + (uint64_t)b * l->out_mat_stride;
    for (unsigned n = 0; n < l->n; n++)
      for (unsigned c = 0; c < channels_in; c++)
        input[(size_t)n * channels_in + c] =
            (int8_t)mem_get((ifmap + (uint64_t)n * l->if_batch_stride + c) & ADDR_MASK);
    for (unsigned m = 0; m < channels_out; m++)
      for (unsigned c = 0; c < channels_in; c++)
        weight[(size_t)m * channels_in + c] = (int8_t)weight_at(l, &d, weights, m, c, 0, 0);

    for (unsigned n = 0; n < l->n; n++) {
      const int8_t *row = input + (size_t)n * channels_in;
      uint64_t out_row = out + (uint64_t)n * l->out_batch_stride;
      uint64_t resid_row = resid + (uint64_t)n * l->out_batch_stride;
      for (unsigned m = 0; m < channels_out; m++) {
        int value = 0;
        if (m < l->m) {
          const int8_t *filter = weight + (size_t)m * channels_in;
          uint32_t acc = 0;
          for (unsigned c = 0; c < channels_in; c++) acc += (uint32_t)(row[c] * filter[c]);
          acc_buffer[((size_t)b * l->n + n) * l->m + m] = (int32_t)acc;
          value = post_process(l, l->param_addr, m, (int32_t)acc, resid_row + m);
        }
        mem_set((out_row + m) & ADDR_MASK, (uint8_t)value);
      }
    }
  }
  free(input);
  free(weight);
}

static void compute_layer(const bz_layer_t *l) {
  derived_t d;
  if (l->opcode == BZ_OP_FC) {
    compute_fc(l);
    return;
  }
  derive(l, &d);
  bool dw = l->opcode == BZ_OP_DWCONV;
  unsigned channels_in = 4 * d.c4, channels_out = 4 * d.m4;

  /* Stage the input and weights densely */
  size_t input_size = (size_t)l->n * channels_in * l->h * l->w;
  int8_t *input = (int8_t *)checked_alloc(input_size);
  for (unsigned n = 0; n < l->n; n++)
    for (unsigned c = 0; c < channels_in; c++)
      for (unsigned y = 0; y < l->h; y++)
        for (unsigned x = 0; x < l->w; x++) {
          uint64_t a = entry_addr(l->ifmap_addr, l->if_batch_stride, l->if_group_stride,
                                  l->if_row_stride, n, c / 4, y, x);
          input[(((size_t)n * channels_in + c) * l->h + y) * l->w + x] =
              (int8_t)mem_get((a + c % 4) & ADDR_MASK);
        }

  unsigned taps = l->r * l->s;
  unsigned weight_channels = dw ? 1 : channels_in;
  int8_t *weight = (int8_t *)checked_alloc((size_t)channels_out * weight_channels * taps);
  for (unsigned m = 0; m < channels_out; m++)
    for (unsigned c = 0; c < weight_channels; c++)
      for (unsigned r = 0; r < l->r; r++)
        for (unsigned s = 0; s < l->s; s++)
          weight[(((size_t)m * weight_channels + c) * l->r + r) * l->s + s] =
              (int8_t)weight_at(l, &d, l->weight_addr, m, dw ? m : c, r, s);

  keep_sums(l->n, l->m, l->e, l->f);

  bool pool = pooled(l);
  int8_t *element = pool ? (int8_t *)checked_alloc((size_t)channels_out * l->e * l->f) : NULL;
  for (unsigned n = 0; n < l->n; n++)
    for (unsigned m = 0; m < channels_out; m++) {
      for (unsigned e = 0; e < l->e; e++)
        for (unsigned x = 0; x < l->f; x++) {
          uint32_t acc = 0;
          unsigned c_lo = dw ? m : 0, c_hi = dw ? m + 1 : channels_in;
          for (unsigned c = c_lo; c < c_hi; c++)
            for (unsigned r = 0; r < l->r; r++) {
              int y = (int)(e * l->u + r) - (int)l->pad_top;
              if (y < 0 || y >= (int)l->h) continue;
              for (unsigned s = 0; s < l->s; s++) {
                int xx = (int)(x * l->u + s) - (int)l->pad_left;
                if (xx < 0 || xx >= (int)l->w) continue;
                int a = input[(((size_t)n * channels_in + c) * l->h + y) * l->w + xx];
                int wv =
                    weight[(((size_t)m * weight_channels + (dw ? 0 : c)) * l->r + r) * l->s + s];
                acc += (uint32_t)(a * wv);
              }
            }

          int value = 0;
          if (m < l->m) {
            acc_buffer[(((size_t)n * l->m + m) * l->e + e) * l->f + x] = (int32_t)acc;
            uint64_t ra = entry_addr(l->resid_addr, l->out_batch_stride, l->out_group_stride,
                                     l->out_row_stride, n, m / 4, e, x) +
                          m % 4;
            value = post_process(l, l->param_addr, m, (int32_t)acc, ra);
          }
          if (pool) {
            element[((size_t)m * l->e + e) * l->f + x] = (int8_t)value;
            continue;
          }
          uint64_t out = entry_addr(l->out_addr, l->out_batch_stride, l->out_group_stride,
                                    l->out_row_stride, n, m / 4, e, x) +
                         m % 4;
          mem_set(out & ADDR_MASK, (uint8_t)value);
        }
      if (pool) pool_channel(l, n, m, element + (size_t)m * l->e * l->f);
    }
  free(element);
  free(input);
  free(weight);
}

int bz_model_acc(int n, int m, int e, int x) {
  if (n < 0 || m < 0 || e < 0 || x < 0 || (unsigned)n >= acc_n || (unsigned)m >= acc_m ||
      (unsigned)e >= acc_e || (unsigned)x >= acc_f)
    return 0;
  return acc_buffer[(((size_t)n * acc_m + m) * acc_e + e) * acc_f + x];
}

/* DRAM TRANSFERS */

/* Bytes of the AXI beats of one 4-D transfer. Chunks that continue the
   previous chunk in DRAM merge into one run, and each run costs the aligned
   32-byte blocks it touches. */
static uint64_t transfer_bytes(uint64_t addr, uint64_t len0, unsigned cnt1, uint64_t stride1,
                               unsigned cnt2, uint64_t stride2, unsigned cnt3, uint64_t stride3) {
  uint64_t blocks = 0, run_start = 0, run_end = 0;
  bool open = false;
  if (!len0) return 0;
  for (unsigned i3 = 0; i3 < cnt3; i3++)
    for (unsigned i2 = 0; i2 < cnt2; i2++)
      for (unsigned i1 = 0; i1 < cnt1; i1++) {
        uint64_t start = addr + i3 * stride3 + i2 * stride2 + i1 * stride1;
        if (open && start == run_end) {
          run_end += len0;
          continue;
        }
        if (open) blocks += ((run_end - 1) >> 5) - (run_start >> 5) + 1;
        run_start = start;
        run_end = start + len0;
        open = true;
      }
  if (open) blocks += ((run_end - 1) >> 5) - (run_start >> 5) + 1;
  return blocks * WORD_BYTES;
}

static uint64_t transfer_if(unsigned enabled, uint64_t addr, uint64_t len0, unsigned cnt1,
                            uint64_t stride1, unsigned cnt2, uint64_t stride2, unsigned cnt3,
                            uint64_t stride3) {
  if (!enabled) return 0;
  return transfer_bytes(addr, len0, cnt1, stride1, cnt2, stride2, cnt3, stride3);
}

/* PASS ENUMERATION */

typedef struct {
  unsigned long long dram_rd, dram_wr, glb, array, rf, macs;
  unsigned long long cycles; /* compute estimate used by the mapper */
} layer_count_t;

/* Stored words that the feeder reads for one sent row of one pair group.
   Woven groups read each stored word once, except where the PE psum spread
   would allow a deadlock, where they keep the word-by-word order. */
static unsigned ifmap_row_words(const bz_layer_t *l, unsigned p4, unsigned npos, unsigned ipitch) {
  unsigned ce = l->ce;
  if (ce == 1) return min_u(ceil_div(npos, 8), ipitch);
  if (p4 * (l->s + 7 - 16 / ce) <= 16) return ce * min_u(ceil_div(npos, 8), ipitch);
  return ce * min_u(ceil_div(npos * ce, 8), ce * ipitch);
}

/* Padded rows that a pass sends, as at most two intervals, counted where
   they hold image rows. A pass whose jobs wrap over channel blocks sends the
   whole tile or its two ends. */
static unsigned sent_data_rows(const bz_layer_t *l, unsigned e0, unsigned et, unsigned j0,
                               unsigned cols, unsigned k0, unsigned rows) {
  bool dw = l->opcode == BZ_OP_DWCONV;
  unsigned r_min = ~0u, r_max = 0;
  for (unsigned i = 0; i < rows; i++) {
    unsigned r = dw ? k0 + i : (k0 + i) % l->r;
    r_min = min_u(r_min, r);
    r_max = max_u(r_max, r);
  }
  unsigned e_a = e0 + j0 % et, e_b = e0 + (j0 + cols - 1) % et;
  unsigned blocks = (j0 + cols - 1) / et - j0 / et + 1;
  unsigned tile_lo = e0 * l->u + r_min, tile_hi = (e0 + et - 1) * l->u + r_max;
  unsigned lo[2], hi[2], intervals = 1;
  if (blocks == 1) {
    lo[0] = e_a * l->u + r_min;
    hi[0] = e_b * l->u + r_max;
  } else if (blocks >= 3 || e_b + 1 >= e_a) {
    lo[0] = tile_lo;
    hi[0] = tile_hi;
  } else {
    lo[0] = tile_lo;
    hi[0] = e_b * l->u + r_max;
    lo[1] = e_a * l->u + r_min;
    hi[1] = tile_hi;
    intervals = hi[0] + 1 >= lo[1] ? 1 : 2;
    if (intervals == 1) hi[0] = tile_hi;
  }
  unsigned data_lo = l->pad_top, data_hi = l->pad_top + l->h - 1, total = 0;
  for (unsigned n = 0; n < intervals; n++) {
    unsigned a = max_u(lo[n], data_lo), b = min_u(hi[n], data_hi);
    if (a <= b) total += b - a + 1;
  }
  return total;
}

/* Rows that a DWCONV pass sends with data, summed over its channel groups.
   Group b gets the rows of its own jobs, from e_a in the first group and e0
   in the others to e_b in the last group and the tile's last row in the
   others, with the rows between jobs. */
static unsigned dw_group_rows(const bz_layer_t *l, unsigned e0, unsigned et, unsigned j0,
                              unsigned cols, unsigned k0, unsigned rows) {
  unsigned r_min = k0, r_max = k0 + rows - 1;
  unsigned e_a = e0 + j0 % et, e_b = e0 + (j0 + cols - 1) % et;
  unsigned b_a = j0 / et, b_b = (j0 + cols - 1) / et;
  unsigned data_lo = l->pad_top, data_hi = l->pad_top + l->h - 1, total = 0;
  for (unsigned b = b_a; b <= b_b; b++) {
    unsigned lo = (b == b_a ? e_a : e0) * l->u + r_min;
    unsigned hi = (b == b_b ? e_b : e0 + et - 1) * l->u + r_max;
    unsigned a = max_u(lo, data_lo), z = min_u(hi, data_hi);
    if (a <= z) total += z - a + 1;
  }
  return total;
}

/* Parts of a count: the transfers of every tile, those made once per layer,
   and everything inside the block. */
enum { COUNT_TILES = 1, COUNT_ONCE = 2, COUNT_ONCHIP = 4, COUNT_ALL = 7 };

/* On-chip words and bytes of one FC width tile of nt positions over every
   horizontal and vertical pass of one product. The GLB term is in words. */
static void count_fc_tile(const bz_layer_t *l, const derived_t *d, unsigned nt,
                          layer_count_t *count) {
  bool w4 = l->flags & BZ_FLAG_W4;
  bool residual = l->flags & BZ_FLAG_RESIDUAL;
  bool stream = l->flags & BZ_FLAG_WSTREAM;
  unsigned p4 = l->p4, ce = l->ce;
  unsigned period = p4 * ce * (w4 ? 2 : 4);
  unsigned mac_lanes = w4 ? 8 : 4, ifmap_bytes = w4 ? 2 : 1;
  unsigned long long chain_words = (unsigned long long)nt * p4;
  unsigned long long bus_words = ceil_div(nt * ce, 8);
  unsigned long long mac_cycles = (unsigned long long)nt * period;

  memset(count, 0, sizeof(*count));

  /* DMA loads and store of the tile */
  count->glb += (unsigned long long)nt * (d->ipitch + d->opitch * (residual ? 2 : 1));

  for (unsigned b_a = 0; b_a < d->channel_blocks; b_a += l->cols) {
    unsigned cols = min_u(l->cols, d->channel_blocks - b_a);
    unsigned g_first = b_a * p4, g_last = min_u(d->m4, (b_a + cols) * p4) - 1;
    unsigned live_groups = g_last - g_first + 1;
    unsigned out_words = g_last / 8 - g_first / 8 + 1;
    for (unsigned k0 = 0; k0 < d->pairs; k0 += l->rows) {
      unsigned rows = min_u(l->rows, d->pairs - k0);
      bool first = k0 == 0, last = k0 + rows == d->pairs;
      unsigned long long pes = (unsigned long long)rows * cols;
      unsigned long long filter_words = pes * d->block_words;
      unsigned long long psum_words = cols * ((chain_words + 1) / 2);

      count->macs += pes * mac_cycles * mac_lanes;
      count->cycles += mac_cycles + 20;
      count->array += pes * (32ull * d->block_words + 32ull * bus_words);
      count->array += 16ull * cols * chain_words * (rows + !first);
      count->rf += pes * (mac_cycles * (ifmap_bytes + 4) + 32ull * d->block_words +
                          4ull * nt * ce + 32ull * chain_words);

      count->glb += (unsigned long long)rows * nt + filter_words;
      if (stream) count->glb += filter_words;
      if (!first) count->glb += psum_words;
      if (!last) count->glb += psum_words;
      if (last) count->glb += live_groups + (unsigned long long)nt * out_words * (residual ? 2 : 1);
    }
  }
}

/* DRAM bytes of the streamed weight loads of one product, one per pass of
   one width tile: block b of the pass is 32 rows Bw bytes at weights +
   32 Bw (b P + k0). */
static uint64_t fc_stream_bytes(const bz_layer_t *l, const derived_t *d, uint64_t weights) {
  uint64_t bytes = 0, block_bytes = (uint64_t)WORD_BYTES * d->block_words;
  for (unsigned b_a = 0; b_a < d->channel_blocks; b_a += l->cols) {
    unsigned cols = min_u(l->cols, d->channel_blocks - b_a);
    for (unsigned k0 = 0; k0 < d->pairs; k0 += l->rows) {
      unsigned rows = min_u(l->rows, d->pairs - k0);
      bytes += transfer_bytes(weights + block_bytes * ((uint64_t)b_a * d->pairs + k0),
                              block_bytes * rows, cols, block_bytes * d->pairs, 1, 0, 1, 0);
    }
  }
  return bytes;
}

/* DRAM bytes of one product: resident weights at its start, then per width
   tile the ifmap and residual loads, streamed weights and the output store */
static void count_fc_dram(const bz_layer_t *l, const derived_t *d, unsigned b, int parts,
                          layer_count_t *count) {
  bool residual = l->flags & BZ_FLAG_RESIDUAL;
  bool stream = l->flags & BZ_FLAG_WSTREAM;
  uint64_t ifmap = l->ifmap_addr + (uint64_t)b * l->if_mat_stride;
  uint64_t weights = l->weight_addr + (uint64_t)b * l->weight_mat_stride;
  uint64_t out = l->out_addr + (uint64_t)b * l->out_mat_stride;
  uint64_t resid = l->resid_addr + (uint64_t)b * l->out_mat_stride;
  unsigned tiles = ceil_div(l->n, l->tile_w);

  memset(count, 0, sizeof(*count));
  if ((parts & COUNT_ONCE) && !stream)
    count->dram_rd +=
        transfer_bytes(weights, 32ull * d->blocks * d->block_words, 1, 0, 1, 0, 1, 0);
  if (!(parts & COUNT_TILES)) return;
  if (stream) count->dram_rd += tiles * fc_stream_bytes(l, d, weights);
  for (unsigned n0 = 0; n0 < l->n; n0 += l->tile_w) {
    unsigned nt = min_u(l->tile_w, l->n - n0);
    count->dram_rd += transfer_bytes(ifmap + (uint64_t)n0 * l->if_batch_stride, 4ull * d->c4, nt,
                                     l->if_batch_stride, 1, 0, 1, 0);
    if (residual)
      count->dram_rd += transfer_bytes(resid + (uint64_t)n0 * l->out_batch_stride, 4ull * d->m4,
                                       nt, l->out_batch_stride, 1, 0, 1, 0);
    count->dram_wr += transfer_bytes(out + (uint64_t)n0 * l->out_batch_stride, 4ull * d->m4, nt,
                                     l->out_batch_stride, 1, 0, 1, 0);
  }
}

/* FC and batched matrix multiply: for each product, width tile, horizontal
   pass and vertical pass. Products and width tiles of one size count alike
   on chip, and products whose strides keep the 32-byte alignment alike in
   DRAM. */
static void count_fc(const bz_layer_t *l, layer_count_t *count, int parts) {
  derived_t d;
  derive(l, &d);
  bool stream = l->flags & BZ_FLAG_WSTREAM;
  unsigned products = l->b1 + 1;
  unsigned full_tiles = l->n / l->tile_w, last = l->n % l->tile_w;

  memset(count, 0, sizeof(*count));
  if (parts & COUNT_ONCE)
    count->dram_rd += transfer_bytes(l->param_addr, 32ull * d.m4, 1, 0, 1, 0, 1, 0);
  unsigned long long glb_words = d.m4;
  if (!stream) glb_words += (unsigned long long)products * d.blocks * d.block_words;

  if (parts & COUNT_ONCHIP) {
    layer_count_t tile;
    for (int size = 0; size < 2; size++) {
      unsigned nt = size ? last : l->tile_w;
      unsigned long long times = (unsigned long long)products * (size ? 1 : full_tiles);
      if (!nt || !times) continue;
      count_fc_tile(l, &d, nt, &tile);
      glb_words += times * tile.glb;
      count->array += times * tile.array;
      count->rf += times * tile.rf;
      count->macs += times * tile.macs;
      count->cycles += times * tile.cycles;
    }
  }
  count->glb = 32ull * glb_words;

  bool aligned = products == 1 || (l->if_mat_stride % WORD_BYTES == 0 &&
                                   l->weight_mat_stride % WORD_BYTES == 0 &&
                                   l->out_mat_stride % WORD_BYTES == 0);
  for (unsigned b = 0; b < (aligned ? 1 : products); b++) {
    layer_count_t dram;
    count_fc_dram(l, &d, b, parts, &dram);
    unsigned times = aligned ? products : 1;
    count->dram_rd += times * dram.dram_rd;
    count->dram_wr += times * dram.dram_wr;
  }
}

static void count_layer(const bz_layer_t *l, layer_count_t *count, int parts) {
  derived_t d;
  if (l->opcode == BZ_OP_FC) {
    count_fc(l, count, parts);
    return;
  }
  derive(l, &d);
  bool dw = l->opcode == BZ_OP_DWCONV;
  bool w4 = l->flags & BZ_FLAG_W4;
  bool residual = l->flags & BZ_FLAG_RESIDUAL;
  unsigned mb = dw ? d.m4 : ceil_div(d.m4, l->p4);
  unsigned p4 = dw ? 1 : l->p4;
  unsigned tiles = tile_count(l);
  unsigned out_w = output_width(l);
  unsigned full_et = 0;
  unsigned mac_lanes = (w4 && !dw) ? 8 : 4;
  unsigned ifmap_bytes = dw ? 4 : w4 ? 2 : 1;
  unsigned period_k = w4 ? 2 : 4;
  unsigned period = dw ? l->s * l->ce : p4 * l->s * l->ce * period_k;

  memset(count, 0, sizeof(*count));
  layer_count_t interior_count;
  bool have_interior = false;
  memset(&interior_count, 0, sizeof(interior_count));
  unsigned tile_part = (parts & COUNT_TILES) ? 1 : 0;
  unsigned once_part = (parts & COUNT_ONCE) ? 1 : 0;

  /* Parameters and resident weights */
  count->dram_rd += transfer_if(once_part, l->param_addr, 32ull * d.m4, 1, 0, 1, 0, 1, 0);
  count->dram_rd +=
      transfer_if(once_part, l->weight_addr, 32ull * d.blocks * d.block_words, 1, 0, 1, 0, 1, 0);
  count->glb += 32ull * (d.m4 + (uint64_t)d.blocks * d.block_words);

  for (unsigned tile = 0; tile < tiles; tile++) {
    unsigned e0, et, o0, ot;
    tile_span(l, tile, &e0, &et);
    tile_output(l, tile, &o0, &ot);
    if (!tile) full_et = et;

    {
      int y_lo = (int)(e0 * l->u) - (int)l->pad_top;
      int y_hi = (int)((e0 + et - 1) * l->u + l->r - 1) - (int)l->pad_top;
      y_lo = y_lo < 0 ? 0 : y_lo;
      y_hi = y_hi >= (int)l->h ? (int)l->h - 1 : y_hi;
      unsigned stored = (unsigned)(y_hi - y_lo + 1);
      count->dram_rd +=
          transfer_if(tile_part, l->ifmap_addr + (uint64_t)y_lo * l->if_row_stride, 4ull * l->w,
                      stored, l->if_row_stride, d.c4, l->if_group_stride, 1, 0);
      uint64_t out_offset = (uint64_t)o0 * l->out_row_stride;
      count->dram_wr += transfer_if(tile_part, l->out_addr + out_offset, 4ull * out_w, ot,
                                    l->out_row_stride, d.m4, l->out_group_stride, 1, 0);
      uint64_t store_words = (uint64_t)d.m4 * ot * (pooled(l) ? d.ppitch : d.opitch);
      count->glb += 32ull * ((uint64_t)d.c4 * stored * d.ipitch + store_words);
      if (residual) {
        count->dram_rd += transfer_if(tile_part, l->resid_addr + out_offset, 4ull * out_w, ot,
                                      l->out_row_stride, d.m4, l->out_group_stride, 1, 0);
        count->glb += 32ull * d.m4 * ot * d.opitch;
      }
    }

    if (!(parts & COUNT_ONCHIP)) continue;

    /* Pooling reads the window rows inside the tile and writes each pooled word once */
    if (pooled(l)) {
      unsigned window_rows = 0;
      for (unsigned i = 0; i < ot; i++)
        for (unsigned t = 0; t < l->pool_window; t++) {
          int row = (int)((o0 + i) * l->pool_stride + t) - (int)l->pool_pad;
          if (row >= (int)e0 && row < (int)(e0 + et)) window_rows++;
        }
      count->glb += 32ull * d.m4 * (window_rows * d.opitch + ot * d.ppitch);
    }

    /* Full tiles whose rows all lie inside the image count alike */
    bool interior = !pooled(l) && et == full_et && e0 * l->u >= l->pad_top &&
                    (e0 + et - 1) * l->u + l->r - 1 - l->pad_top < l->h;
    if (interior && have_interior) {
      count->glb += interior_count.glb;
      count->array += interior_count.array;
      count->rf += interior_count.rf;
      count->macs += interior_count.macs;
      count->cycles += interior_count.cycles;
      continue;
    }
    layer_count_t before = *count;

    unsigned jobs = et * mb;
    unsigned horizontal_passes = ceil_div(jobs, l->cols);
    for (unsigned hp = 0; hp < horizontal_passes; hp++) {
      unsigned j0 = hp * l->cols;
      unsigned cols = min_u(l->cols, jobs - j0);
      unsigned b_first = j0 / et, b_last = (j0 + cols - 1) / et;
      unsigned blocks_in_pass = b_last - b_first + 1;

      /* Groups below M4 of the columns, for the PPU */
      unsigned live_groups = 0;
      for (unsigned j = 0; j < cols; j++) {
        unsigned first_group = ((j0 + j) / et) * p4;
        live_groups += first_group < d.m4 ? min_u(p4, d.m4 - first_group) : 0;
      }

      unsigned pixels = l->f;
      unsigned npos = (pixels - 1) * l->u + l->s;
      unsigned chain_words = pixels * p4;

      for (unsigned vp = 0; vp < d.vertical_passes; vp++) {
        unsigned k0 = vp * l->rows;
        unsigned rows = min_u(l->rows, d.pairs - k0);
        unsigned long long pes = (unsigned long long)rows * cols;
        unsigned long long mac_cycles = (unsigned long long)pixels * period;

        count->macs += pes * mac_cycles * mac_lanes;
        count->cycles += mac_cycles + 20;
        count->array += pes * (32ull * d.block_words + 32ull * ceil_div(npos * l->ce, 8));
        count->array += 16ull * cols * chain_words * (rows + (vp > 0));
        count->rf += pes * (mac_cycles * (ifmap_bytes + 4) + 32ull * d.block_words +
                            4ull * npos * l->ce + 32ull * chain_words);

        /* Ifmap rows sent with data, each read by every pair group of a
           CONV pass, and by its own channel group of a DWCONV pass */
        unsigned long long ifmap_words;
        if (dw) {
          ifmap_words = (unsigned long long)dw_group_rows(l, e0, et, j0, cols, k0, rows) *
                        ifmap_row_words(l, p4, npos, d.ipitch);
        } else {
          unsigned g_lo = k0 / l->r, g_hi = (k0 + rows - 1) / l->r;
          unsigned data_rows = sent_data_rows(l, e0, et, j0, cols, k0, rows);
          ifmap_words = (unsigned long long)(g_hi - g_lo + 1) * data_rows *
                        ifmap_row_words(l, p4, npos, d.ipitch);
        }
        count->glb += 32ull * ifmap_words;
        count->glb += 32ull * rows * blocks_in_pass * d.block_words;

        unsigned long long psum_words = (unsigned long long)cols * ceil_div(chain_words, 2);
        if (vp > 0) count->glb += 32ull * psum_words;
        if (vp + 1 < d.vertical_passes) count->glb += 32ull * psum_words;
        if (vp + 1 == d.vertical_passes)
          count->glb += 32ull * live_groups * (1 + d.opitch * (residual ? 2 : 1));
      }
    }

    if (interior) {
      interior_count.glb = count->glb - before.glb;
      interior_count.array = count->array - before.array;
      interior_count.rf = count->rf - before.rf;
      interior_count.macs = count->macs - before.macs;
      interior_count.cycles = count->cycles - before.cycles;
      have_interior = true;
    }
  }
}

/* COUNTERS */

unsigned long long bz_model_counter(int index) {
  if (index < 0 || index >= BZ_CNT_COUNT) return 0;
  return counters[index];
}

void bz_model_counter_clear(void) { memset(counters, 0, sizeof(counters)); }

void bz_model_predict(const uint32_t *desc, unsigned long long *counts) {
  bz_layer_t layer;
  layer_count_t count;
  memset(counts, 0, BZ_CNT_COUNT * sizeof(counts[0]));
  counts[BZ_CNT_DRAM_RD] = 128;
  counts[BZ_CNT_DRAM_WR] = 32;
  bz_model_decode(desc, &layer);
  if (check_layer(desc, &layer) != BZ_ILL_NONE || !is_layer(layer.opcode)) return;
  count_layer(&layer, &count, COUNT_ALL);
  counts[BZ_CNT_DRAM_RD] += count.dram_rd;
  counts[BZ_CNT_DRAM_WR] += count.dram_wr;
  counts[BZ_CNT_GLB] = count.glb;
  counts[BZ_CNT_ARRAY] = count.array;
  counts[BZ_CNT_RF] = count.rf;
  counts[BZ_CNT_MACS] = count.macs;
}

/* RUN */

int bz_model_run_desc(const uint32_t *desc, int index, uint32_t *record) {
  bz_layer_t layer;
  unsigned long long counts[BZ_CNT_COUNT];
  bz_model_decode(desc, &layer);
  int detail = check_layer(desc, &layer);
  int status = detail ? BZ_ST_ILLEGAL : BZ_ST_OK;

  if (!detail && is_layer(layer.opcode)) compute_layer(&layer);
  bz_model_predict(desc, counts);
  for (int i = 0; i < BZ_CNT_COUNT; i++) counters[i] += counts[i];

  memset(record, 0, BZ_RECORD_WORDS * sizeof(uint32_t));
  record[0] = ((uint32_t)index & 0xffff) | (uint32_t)status << 16;
  record[1] = (layer.opcode & 0xff) | (uint32_t)detail << 8;
  return status;
}

/* MAPPER */

static double cost_of(const layer_count_t *count) {
  return 200.0 * count->dram_rd + 200.0 * count->dram_wr + 6.0 * count->glb + 2.0 * count->array +
         1.0 * count->rf;
}

double bz_model_cost(const uint32_t *desc) {
  bz_layer_t layer;
  layer_count_t count;
  bz_model_decode(desc, &layer);
  if (check_layer(desc, &layer) != BZ_ILL_NONE || !is_layer(layer.opcode)) return -1.0;
  count_layer(&layer, &count, COUNT_ALL);
  return cost_of(&count);
}

static unsigned total_words(const derived_t *d, unsigned ifmap_copies, unsigned out_copies) {
  unsigned total = 0;
  for (int i = 0; i < BZ_RG_COUNT; i++) {
    if (!d->used[i]) continue;
    unsigned copies = i == BZ_RG_IFMAP                       ? ifmap_copies
                      : (i == BZ_RG_OUT || i == BZ_RG_RESID) ? out_copies
                                                             : 1;
    total += copies * d->min_size[i];
  }
  return total;
}

/* Places the regions one after the other, on bank boundaries if asked. */
static bool place_regions(bz_layer_t *l, const derived_t *d, unsigned copies, bool bank_align) {
  static const int order[BZ_RG_COUNT] = {BZ_RG_WEIGHT, BZ_RG_PARAM, BZ_RG_IFMAP, BZ_RG_OUT,
                                         BZ_RG_RESID,  BZ_RG_PSUM0, BZ_RG_PSUM1};
  unsigned capacity = (unsigned)glb_banks * BANK_WORDS;
  unsigned next = 0;
  for (int n = 0; n < BZ_RG_COUNT; n++) {
    int i = order[n];
    l->region_base[i] = 0;
    l->region_size[i] = 0;
    if (!d->used[i]) continue;
    unsigned size = d->min_size[i];
    if (i == BZ_RG_IFMAP || i == BZ_RG_OUT || i == BZ_RG_RESID) size *= copies;
    if (bank_align) next = ceil_div(next, BANK_WORDS) * BANK_WORDS;
    if (next + size > capacity || size > 0xffff) return false;
    l->region_base[i] = next;
    l->region_size[i] = size;
    next += size;
  }
  return true;
}

/* Cycles of one FC width tile of nt positions. Every pass computes for
   Nt T cycles plus twenty. Streamed weights of a pass load while the
   previous pass computes when the ring holds two passes and a slot, and
   between the passes otherwise. */
static unsigned long long fc_tile_cycles(const bz_layer_t *l, const derived_t *d, unsigned nt,
                                         bool overlap) {
  bool stream = l->flags & BZ_FLAG_WSTREAM;
  unsigned period = l->p4 * l->ce * ((l->flags & BZ_FLAG_W4) ? 2 : 4);
  unsigned long long cycles = 0, previous = 0;
  for (unsigned b_a = 0; b_a < d->channel_blocks; b_a += l->cols)
    for (unsigned k0 = 0; k0 < d->pairs; k0 += l->rows) {
      unsigned long long compute = (unsigned long long)nt * period + 20;
      unsigned long long load = (unsigned long long)min_u(l->cols, d->channel_blocks - b_a) *
                                min_u(l->rows, d->pairs - k0) * d->block_words;
      if (!stream)
        cycles += compute;
      else if (!overlap)
        cycles += load + compute;
      else
        cycles += max_ull(previous, load);
      previous = compute;
    }
  return cycles + (stream && overlap ? previous : 0);
}

/* FC time: the passes of every tile and product in turn. Resident weights
   load before each product, and single tile buffers put each tile's load
   and store between its passes. The first tile's load and the last store
   cannot overlap compute, and nothing is faster than the busier AXI
   channel. */
static unsigned long long fc_cycles(const bz_layer_t *l) {
  derived_t d;
  derive(l, &d);
  bool stream = l->flags & BZ_FLAG_WSTREAM;
  bool residual = l->flags & BZ_FLAG_RESIDUAL;
  unsigned products = l->b1 + 1;
  unsigned full_tiles = l->n / l->tile_w, last = l->n % l->tile_w;
  bool overlap = d.ring_slots >= 2 * ceil_div(d.pass_words, BANK_WORDS) + 1;
  bool double_buffered = l->region_size[BZ_RG_IFMAP] >= 2 * d.min_size[BZ_RG_IFMAP] &&
                         l->region_size[BZ_RG_OUT] >= 2 * d.min_size[BZ_RG_OUT];
  unsigned long long product = stream ? 0 : (unsigned long long)d.blocks * d.block_words;

  for (int size = 0; size < 2; size++) {
    unsigned nt = size ? last : l->tile_w;
    unsigned times = size ? 1 : full_tiles;
    if (!nt || !times) continue;
    unsigned long long tile = fc_tile_cycles(l, &d, nt, overlap);
    if (!double_buffered)
      tile += ceil_div(nt * 4 * d.c4, WORD_BYTES) +
              ceil_div(nt * 4 * d.m4, WORD_BYTES) * (residual ? 2 : 1);
    product += times * tile;
  }

  unsigned first = min_u(l->tile_w, l->n), final = last ? last : first;
  unsigned long long cycles = products * product;
  if (double_buffered)
    cycles += ceil_div(first * 4 * d.c4, WORD_BYTES) + ceil_div(final * 4 * d.m4, WORD_BYTES);
  layer_count_t dram;
  count_fc(l, &dram, COUNT_TILES | COUNT_ONCE);
  return max_ull(cycles, max_ull(dram.dram_rd, dram.dram_wr) / WORD_BYTES);
}

/* Every pass takes F T cycles plus twenty for the change, and the layer
   takes at least one cycle per DRAM beat on each AXI channel. The first
   tile's ifmap load and the last tile's store cannot overlap compute, so
   their beats are added at one per cycle. */
static unsigned long long layer_cycles(const bz_layer_t *l) {
  derived_t d;
  derive(l, &d);
  bool dw = l->opcode == BZ_OP_DWCONV;
  bool fc = l->opcode == BZ_OP_FC;
  unsigned mb = dw ? d.m4 : ceil_div(d.m4, l->p4);
  unsigned period = dw ? l->s * l->ce : l->p4 * l->s * l->ce * ((l->flags & BZ_FLAG_W4) ? 2 : 4);
  unsigned long long cycles = 0;
  if (fc) return fc_cycles(l);
  unsigned tiles = tile_count(l);
  for (unsigned tile = 0; tile < tiles; tile++) {
    unsigned e0, et;
    tile_span(l, tile, &e0, &et);
    unsigned long long passes = (unsigned long long)ceil_div(et * mb, l->cols) * d.vertical_passes;
    cycles += passes * ((unsigned long long)l->f * period + 20);
  }
  layer_count_t dram;
  count_layer(l, &dram, COUNT_TILES | COUNT_ONCE);
  cycles = max_ull(cycles, max_ull(dram.dram_rd, dram.dram_wr) / WORD_BYTES);

  unsigned e0, et, o0, ot;
  tile_span(l, 0, &e0, &et);
  int y_lo = (int)(e0 * l->u) - (int)l->pad_top;
  int y_hi = (int)((e0 + et - 1) * l->u + l->r - 1) - (int)l->pad_top;
  y_lo = y_lo < 0 ? 0 : y_lo;
  y_hi = y_hi >= (int)l->h ? (int)l->h - 1 : y_hi;
  cycles += transfer_bytes(l->ifmap_addr + (uint64_t)y_lo * l->if_row_stride, 4ull * l->w,
                           (unsigned)(y_hi - y_lo + 1), l->if_row_stride, d.c4,
                           l->if_group_stride, 1, 0) / WORD_BYTES;
  tile_output(l, tiles - 1, &o0, &ot);
  cycles += transfer_bytes(l->out_addr + (uint64_t)o0 * l->out_row_stride,
                           4ull * output_width(l), ot, l->out_row_stride, d.m4,
                           l->out_group_stride, 1, 0) / WORD_BYTES;
  return cycles;
}

unsigned long long bz_model_cycles(const uint32_t *desc) {
  bz_layer_t layer;
  bz_model_decode(desc, &layer);
  if (check_layer(desc, &layer) != BZ_ILL_NONE || !is_layer(layer.opcode)) return 0;
  return layer_cycles(&layer);
}

typedef struct {
  unsigned p4, ce, rows, cols, tile_h, tile_w;
  double cost;
  unsigned long long cycles;
} candidate_t;

#define MAX_TILE_CANDIDATES 64
#define CYCLE_SLACK 1.03

static void consider(candidate_t **list, size_t *count, size_t *capacity, const bz_layer_t *l,
                     double cost, unsigned long long cycles) {
  if (*count == *capacity) {
    *capacity = *capacity ? 2 * *capacity : 256;
    candidate_t *grown = (candidate_t *)checked_alloc(*capacity * sizeof(candidate_t));
    if (*count) memcpy(grown, *list, *count * sizeof(candidate_t));
    free(*list);
    *list = grown;
  }
  candidate_t *c = &(*list)[(*count)++];
  c->p4 = l->p4;
  c->ce = l->ce;
  c->rows = l->rows;
  c->cols = l->cols;
  c->tile_h = l->tile_h;
  c->tile_w = l->tile_w;
  c->cost = cost;
  c->cycles = cycles;
}

/* Distinct values ceil(total / k), largest first */
static unsigned split_sizes(unsigned total, unsigned *sizes) {
  unsigned count = 0;
  for (unsigned parts = 1; parts <= total && count < MAX_TILE_CANDIDATES; parts++) {
    unsigned size = ceil_div(total, parts);
    if (count && sizes[count - 1] == size) continue;
    sizes[count++] = size;
  }
  return count;
}

/* FC FOLDING */

typedef struct {
  unsigned p4, ce, rows, cols, tile_w, copies, ring_slots;
  double cost;
  unsigned long long cycles;
} fc_candidate_t;

/* Sizes every region of an FC folding, the tile buffers copies times and a
   streamed weight region as ring_slots banks, and returns the words used */
static unsigned fc_regions(bz_layer_t *l, unsigned copies, unsigned ring_slots) {
  derived_t d;
  unsigned total = 0;
  derive(l, &d);
  for (int i = 0; i < BZ_RG_COUNT; i++) {
    unsigned size = d.used[i] ? d.min_size[i] : 0;
    if (i == BZ_RG_IFMAP || i == BZ_RG_OUT || i == BZ_RG_RESID) size *= copies;
    if (i == BZ_RG_WEIGHT && (l->flags & BZ_FLAG_WSTREAM)) size = ring_slots * BANK_WORDS;
    l->region_base[i] = 0;
    l->region_size[i] = size;
    total += size;
  }
  return total;
}

/* Searches p4, ce, rows, cols, tile_w, one or two tile buffers and, for
   streamed weights, a ring of one pass or two passes plus one slot. Weights
   stream only when no resident folding fits or the caller asks for it. */
static int map_fc(bz_layer_t *l, bool force_stream, const bz_layer_t *costed_in) {
  unsigned c4 = ceil_div(l->c, 4), m4 = ceil_div(l->m, 4);
  unsigned capacity = (unsigned)glb_banks * BANK_WORDS;
  unsigned widths[MAX_TILE_CANDIDATES];
  unsigned width_count = split_sizes(l->n, widths);
  if (l->tile_w) {
    widths[0] = l->tile_w;
    width_count = 1;
  }
  bz_layer_t costed = *costed_in;
  fc_candidate_t *list = NULL;
  size_t listed = 0, room = 0;

  for (int stream = force_stream; stream < 2 && !listed; stream++) {
    unsigned long long fastest = ~0ull;
    costed.flags = stream ? costed.flags | BZ_FLAG_WSTREAM : costed.flags & ~BZ_FLAG_WSTREAM;
    for (int round = 0; round < 2; round++)
      for (unsigned p4 = 1; p4 <= 4 && p4 <= m4; p4++)
        for (unsigned ce = 1; ce <= 8; ce *= 2) {
          if (c4 % ce) continue;
          costed.p4 = p4;
          costed.ce = ce;
          costed.rows = costed.cols = costed.tile_w = 1;
          derived_t shape_d;
          derive(&costed, &shape_d);
          if (shape_d.block_words * WORD_BYTES > 512) continue;
          unsigned pairs = shape_d.pairs, mb = shape_d.channel_blocks;
          for (unsigned rows = 1; rows <= (unsigned)array_rows && rows <= pairs; rows++) {
            /* The smallest rows for a count of vertical passes does the same work */
            if (rows != ceil_div(pairs, ceil_div(pairs, rows))) continue;
            for (unsigned cols = 1; cols <= (unsigned)array_cols && cols <= mb; cols++) {
              if ((cols * p4) % 8 && mb > cols) continue;
              costed.rows = rows;
              costed.cols = cols;
              for (unsigned k = 0; k < width_count; k++)
                for (unsigned copies = 2; copies >= 1; copies--)
                  for (int variant = 0; variant < (stream ? 2 : 1); variant++) {
                    costed.tile_w = widths[k];
                    derived_t d;
                    derive(&costed, &d);
                    unsigned pass_slots = ceil_div(d.pass_words, BANK_WORDS);
                    unsigned slots = max_u(3, variant ? pass_slots + 1 : 2 * pass_slots + 1);
                    if (variant && slots == max_u(3, 2 * pass_slots + 1)) continue;
                    if (fc_regions(&costed, copies, slots) > capacity) continue;
                    unsigned long long cycles = fc_cycles(&costed);
                    if (round == 0) {
                      if (cycles < fastest) fastest = cycles;
                      continue;
                    }
                    if ((double)cycles > CYCLE_SLACK * (double)fastest) continue;
                    layer_count_t count;
                    count_layer(&costed, &count, COUNT_ALL);
                    if (listed == room) {
                      room = room ? 2 * room : 256;
                      fc_candidate_t *grown =
                          (fc_candidate_t *)checked_alloc(room * sizeof(fc_candidate_t));
                      if (listed) memcpy(grown, list, listed * sizeof(fc_candidate_t));
                      free(list);
                      list = grown;
                    }
                    fc_candidate_t *c = &list[listed++];
                    c->p4 = p4;
                    c->ce = ce;
                    c->rows = rows;
                    c->cols = cols;
                    c->tile_w = widths[k];
                    c->copies = copies;
                    c->ring_slots = slots;
                    c->cost = cost_of(&count);
                    c->cycles = cycles;
                  }
            }
          }
        }
    if (listed) l->flags = costed.flags;
  }
  if (!listed) return -1;

  /* Least energy among the foldings within three percent of the fastest */
  const fc_candidate_t *best = NULL;
  for (size_t i = 0; i < listed; i++)
    if (!best || list[i].cost < best->cost ||
        (list[i].cost == best->cost && list[i].cycles < best->cycles))
      best = &list[i];
  l->p4 = best->p4;
  l->ce = best->ce;
  l->rows = best->rows;
  l->cols = best->cols;
  l->tile_h = 1;
  l->tile_w = best->tile_w;
  unsigned copies = best->copies, ring_slots = best->ring_slots;
  free(list);

  /* Weights first, so a ring starts on bank 0, then the others on bank
     boundaries where they fit and packed otherwise */
  static const int order[BZ_RG_COUNT] = {BZ_RG_WEIGHT, BZ_RG_PARAM, BZ_RG_IFMAP, BZ_RG_OUT,
                                         BZ_RG_RESID,  BZ_RG_PSUM0, BZ_RG_PSUM1};
  fc_regions(l, copies, ring_slots);
  for (int bank_align = 1; bank_align >= 0; bank_align--) {
    unsigned next = 0;
    for (int n = 0; n < BZ_RG_COUNT; n++) {
      int i = order[n];
      if (!l->region_size[i]) continue;
      if (bank_align) next = ceil_div(next, BANK_WORDS) * BANK_WORDS;
      l->region_base[i] = next;
      next += l->region_size[i];
    }
    if (next <= capacity) break;
  }
  return 0;
}

int bz_model_map(const bz_shape_t *shape, uint32_t *desc) {
  bz_layer_t l;
  layer_count_t count;

  bz_model_decode(desc, &l);
  l.opcode = shape->opcode ? shape->opcode : BZ_OP_CONV;
  l.flags = shape->flags & ~BZ_FLAG_WSTREAM;
  l.c = shape->c;
  l.m = shape->m;
  l.h = shape->h;
  l.w = shape->w;
  l.n = shape->n ? shape->n : 1;
  l.r = shape->r;
  l.s = shape->s;
  l.u = shape->u;
  l.pad_top = shape->pad_top;
  l.pad_bottom = shape->pad_bottom;
  l.pad_left = shape->pad_left;
  l.pad_right = shape->pad_right;
  bool pool = l.flags & BZ_FLAG_POOL;
  l.pool_window = pool ? shape->pool_window : 0;
  l.pool_stride = pool ? shape->pool_stride : 0;
  l.pool_pad = pool ? shape->pool_pad : 0;
  l.pool_avg = pool ? shape->pool_avg : 0;
  bool dw = l.opcode == BZ_OP_DWCONV;
  bool fc = l.opcode == BZ_OP_FC;
  if (!is_layer(l.opcode) || (dw && l.m != l.c)) return -1;
  if (!l.c || !l.m || !l.h || !l.w || !l.r || !l.s || !l.u) return -1;
  if (l.h + l.pad_top + l.pad_bottom < l.r || l.w + l.pad_left + l.pad_right < l.s) return -1;
  l.e = (l.h + l.pad_top + l.pad_bottom - l.r) / l.u + 1;
  l.f = (l.w + l.pad_left + l.pad_right - l.s) / l.u + 1;
  if (fc) {
    bz_layer_t costed = l;
    if (!costed.if_batch_stride) costed.if_batch_stride = 4 * ceil_div(l.c, 4);
    if (!costed.out_batch_stride) costed.out_batch_stride = 4 * ceil_div(l.m, 4);
    l.tile_w = costed.tile_w = shape->tile_w;
    l.flags = costed.flags = shape->flags;
    if (map_fc(&l, shape->flags & BZ_FLAG_WSTREAM, &costed)) return -1;
    bz_model_encode(&l, desc);
    return bz_model_check_desc(desc) == BZ_ILL_NONE ? 0 : -1;
  }
  l.tile_w = l.f;

  /* Dense strides stand in for missing ones in the DRAM cost */
  bz_layer_t costed = l;
  unsigned c4 = ceil_div(l.c, 4), m4 = ceil_div(l.m, 4);
  if (!costed.if_row_stride) costed.if_row_stride = 4 * l.w;
  if (!costed.if_group_stride) costed.if_group_stride = 4 * l.w * l.h;
  if (!costed.if_batch_stride) costed.if_batch_stride = 4 * l.w * l.h * c4;
  if (!costed.out_row_stride) costed.out_row_stride = 4 * output_width(&l);
  if (!costed.out_group_stride) costed.out_group_stride = 4 * output_width(&l) * output_height(&l);
  if (!costed.out_batch_stride) costed.out_batch_stride = costed.out_group_stride * m4;

  /* Tile heights, and the DRAM bytes of their tiles, which no other choice
     changes */
  unsigned heights[MAX_TILE_CANDIDATES];
  unsigned long long dram[MAX_TILE_CANDIDATES];
  unsigned height_count = split_sizes(output_tile_rows(&l), heights);
  if (shape->tile_h) {
    heights[0] = shape->tile_h;
    height_count = 1;
  }
  for (unsigned i = 0; i < height_count; i++) {
    costed.p4 = costed.ce = costed.rows = costed.cols = 1;
    costed.tile_h = heights[i];
    costed.tile_w = l.f;
    count_layer(&costed, &count, COUNT_TILES);
    dram[i] = count.dram_rd + count.dram_wr;
  }

  candidate_t *list = NULL;
  size_t listed = 0, capacity_listed = 0;
  unsigned capacity = (unsigned)glb_banks * BANK_WORDS;
  unsigned long long fastest = ~0ull;
  unsigned max_p4 = dw ? 1 : 4, max_ce = dw ? 1 : 8;

  /* The first round finds the fastest folding, the second costs those near it */
  for (int round = 0; round < 2; round++)
    for (unsigned p4 = 1; p4 <= max_p4 && (dw || p4 <= m4); p4++)
      for (unsigned ce = 1; ce <= max_ce; ce++) {
        if ((ce & (ce - 1)) || c4 % ce) continue;
        costed.p4 = p4;
        costed.ce = ce;
        costed.rows = costed.cols = costed.tile_h = costed.tile_w = 1;
        derived_t shape_d;
        derive(&costed, &shape_d);
        if (shape_d.block_words * WORD_BYTES > 512) continue;
        if (ce * (l.s - 1) + 4 > 16 || l.s * ce > 16) continue;
        unsigned mb = dw ? m4 : ceil_div(m4, p4);
        for (unsigned rows = 1; rows <= (unsigned)array_rows && rows <= shape_d.pairs; rows++)
          for (unsigned cols = 1; cols <= (unsigned)array_cols; cols++) {
            if (cols > l.e * mb) break;
            costed.rows = rows;
            costed.cols = cols;
            for (unsigned i = 0; i < height_count; i++) {
              costed.tile_h = heights[i];
              costed.tile_w = l.f;
              derived_t d;
              derive(&costed, &d);
              if (total_words(&d, 1, 1) > capacity) continue;
              unsigned long long cycles = layer_cycles(&costed);
              if (round == 0) {
                if (cycles < fastest) fastest = cycles;
                continue;
              }
              if ((double)cycles > CYCLE_SLACK * (double)fastest) continue;
              count_layer(&costed, &count, COUNT_ONCHIP | COUNT_ONCE);
              count.dram_rd += dram[i];
              consider(&list, &listed, &capacity_listed, &costed, cost_of(&count), cycles);
            }
          }
      }
  if (!listed) return -1;

  /* Least energy among the foldings within three percent of the fastest */
  const candidate_t *best = NULL;
  for (size_t i = 0; i < listed; i++)
    if (!best || list[i].cost < best->cost ||
        (list[i].cost == best->cost && list[i].cycles < best->cycles))
      best = &list[i];

  l.p4 = best->p4;
  l.ce = best->ce;
  l.rows = best->rows;
  l.cols = best->cols;
  l.tile_h = best->tile_h;
  l.tile_w = best->tile_w;
  free(list);
  derived_t d;
  derive(&l, &d);
  if (!place_regions(&l, &d, 2, true) && !place_regions(&l, &d, 2, false) &&
      !place_regions(&l, &d, 1, true) && !place_regions(&l, &d, 1, false))
    return -1;
  bz_model_encode(&l, desc);
  return bz_model_check_desc(desc) == BZ_ILL_NONE ? 0 : -1;
}

int bz_model_map_desc(unsigned int *desc) {
  bz_layer_t l;
  bz_shape_t shape;
  bz_model_decode(desc, &l);
  memset(&shape, 0, sizeof(shape));
  shape.opcode = l.opcode;
  shape.c = l.c;
  shape.m = l.m;
  shape.n = l.n;
  shape.h = l.h;
  shape.w = l.w;
  shape.r = l.r;
  shape.s = l.s;
  shape.u = l.u;
  shape.pad_top = l.pad_top;
  shape.pad_bottom = l.pad_bottom;
  shape.pad_left = l.pad_left;
  shape.pad_right = l.pad_right;
  shape.flags = l.flags;
  shape.pool_window = l.pool_window;
  shape.pool_stride = l.pool_stride;
  shape.pool_pad = l.pool_pad;
  shape.pool_avg = l.pool_avg;
  shape.tile_h = l.tile_h;
  shape.tile_w = l.tile_w;
  return bz_model_map(&shape, desc);
}

int bz_model_map_conv(int c, int m, int h, int w, int r, int s, int u, int pad_top, int pad_bottom,
                      int pad_left, int pad_right, int flags, uint32_t *desc) {
  bz_shape_t shape;
  memset(&shape, 0, sizeof(shape));
  shape.opcode = BZ_OP_CONV;
  shape.c = (unsigned)c;
  shape.m = (unsigned)m;
  shape.h = (unsigned)h;
  shape.w = (unsigned)w;
  shape.r = (unsigned)r;
  shape.s = (unsigned)s;
  shape.u = (unsigned)u;
  shape.pad_top = (unsigned)pad_top;
  shape.pad_bottom = (unsigned)pad_bottom;
  shape.pad_left = (unsigned)pad_left;
  shape.pad_right = (unsigned)pad_right;
  shape.flags = (uint32_t)flags & ~BZ_FLAG_POOL;
  return bz_model_map(&shape, desc);
}
