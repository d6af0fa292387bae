#include "bz_model.h"

#include <stdbool.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define FILL_BYTE 0x5a
#define WATCHDOG_CASES 100000

static int failures;
static int checks;

/* Fixed-seed generator, independent of the C library */
static uint64_t rng_state = 0x2545f4914f6cdd1dull;

static uint32_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

static int rng_range(int lo, int hi) { return lo + (int)(rng() % (uint32_t)(hi - lo + 1)); }

static void expect(bool ok, const char *what, long long got, long long want) {
  checks++;
  if (ok) return;
  if (failures < 20) printf("  mismatch %s: got %lld, expected %lld\n", what, got, want);
  failures++;
}

/* INDEPENDENT ARITHMETIC */

/* Direct form of the PPU steps with a true division instead of shifts. */
static int naive_requant(int acc, int bias, int mult, int shift) {
  long long t = (long long)acc + bias;
  t = (long long)(int)(unsigned)(t & 0xffffffffll);
  __int128 u = (__int128)t * (unsigned)(mult & 0xffff);
  __int128 divisor = (__int128)1 << shift;
  __int128 q = u / divisor;
  __int128 r = u % divisor;
  if (r < 0) {
    q -= 1;
    r += divisor;
  }
  if (2 * r > divisor || (2 * r == divisor && (q % 2 != 0))) q += 1;
  if (q > 127) return 127;
  if (q < -128) return -128;
  return (int)q;
}

/* One output byte: requantized sum, the residual when there is one, clamp */
static uint8_t expected_byte(int acc, int bias, int mult, int shift, const int *res, int lo,
                             int hi) {
  int v = naive_requant(acc, bias, mult, shift);
  if (res) {
    v += *res;
    v = v > 127 ? 127 : v < -128 ? -128 : v;
  }
  v = v < lo ? lo : v;
  v = v > hi ? hi : v;
  return (uint8_t)v;
}

/* STIMULUS AND MEMORY IMAGE */

static void random_values(int *values, size_t count, int lo, int hi) {
  for (size_t i = 0; i < count; i++) values[i] = rng_range(lo, hi);
}

/* Bias, multiplier and shift per channel, now and then any legal shift */
static void random_params(unsigned count, int *bias, int *mult, int *shift, bool any_shift) {
  for (unsigned m = 0; m < count; m++) {
    bias[m] = rng_range(-5000, 5000);
    mult[m] = rng_range(0, 65535);
    shift[m] = rng_range(8, 24);
    if (any_shift && rng_range(0, 7) == 0) shift[m] = rng_range(0, 47);
  }
}

static void put_params(uint64_t base, unsigned count, const int *bias, const int *mult,
                       const int *shift) {
  for (unsigned m = 0; m < count; m++) {
    uint64_t a = base + 8ull * m;
    for (int i = 0; i < 4; i++) bz_model_mem_write((long long)(a + i), (bias[m] >> (8 * i)) & 0xff);
    bz_model_mem_write((long long)(a + 4), mult[m] & 0xff);
    bz_model_mem_write((long long)(a + 5), mult[m] >> 8);
    bz_model_mem_write((long long)(a + 6), shift[m]);
  }
}

/* Weight of channel cc of entry group index for lane, INT8 or a nibble */
static void put_weight(uint64_t base, uint64_t index, unsigned cc, unsigned lane, int value,
                       bool w4) {
  if (!w4) {
    bz_model_mem_write((long long)(base + (index * 4 + cc) * 4 + lane), value);
    return;
  }
  uint64_t a = base + (index * 2 + cc / 2) * 4 + lane;
  int byte = bz_model_mem_read((long long)a);
  byte = (cc & 1) ? (byte & 0x0f) | (value & 0xf) << 4 : (byte & 0xf0) | (value & 0xf);
  bz_model_mem_write((long long)a, byte);
}

/* Output span filled with a marker so stray writes show */
static void fill_span(uint64_t base, uint64_t span) {
  for (uint64_t i = 0; i < span; i++) bz_model_mem_write((long long)(base + i), FILL_BYTE);
}

static void compare_span(uint64_t base, const uint8_t *expected, uint64_t span, const char *what) {
  for (uint64_t i = 0; i < span; i++) {
    int got = bz_model_mem_read((long long)(base + i));
    expect(got == expected[i], what, got, expected[i]);
  }
}

static void test_requant(void) {
  /* Hand-worked ties: 5/2, 7/2, -5/2, -7/2 */
  expect(bz_model_requant(5, 0, 1, 1) == 2, "tie 5/2", bz_model_requant(5, 0, 1, 1), 2);
  expect(bz_model_requant(7, 0, 1, 1) == 4, "tie 7/2", bz_model_requant(7, 0, 1, 1), 4);
  expect(bz_model_requant(-5, 0, 1, 1) == -2, "tie -5/2", bz_model_requant(-5, 0, 1, 1), -2);
  expect(bz_model_requant(-7, 0, 1, 1) == -4, "tie -7/2", bz_model_requant(-7, 0, 1, 1), -4);
  expect(bz_model_requant(3, 0, 1, 2) == 1, "3/4", bz_model_requant(3, 0, 1, 2), 1);
  expect(bz_model_requant(-3, 0, 1, 2) == -1, "-3/4", bz_model_requant(-3, 0, 1, 2), -1);
  expect(bz_model_requant(100, 27, 1, 0) == 127, "saturate high", bz_model_requant(100, 27, 1, 0),
         127);
  expect(bz_model_requant(-100, -29, 1, 0) == -128, "saturate low",
         bz_model_requant(-100, -29, 1, 0), -128);
  /* 0x7fffffff + 1 wraps to -2^31, times 65535 over 2^47 is -1 */
  expect(bz_model_requant(0x7fffffff, 1, 65535, 47) == -1, "bias wrap",
         bz_model_requant(0x7fffffff, 1, 65535, 47), -1);
  expect(bz_model_requant(12345, 0, 0, 3) == 0, "mult zero", bz_model_requant(12345, 0, 0, 3), 0);

  /* Every shift, with values on and near the ties */
  for (int shift = 0; shift <= 47; shift++)
    for (int i = 0; i < 400; i++) {
      int mult = rng_range(0, 3) == 0 ? 65535 : rng_range(0, 65535);
      int acc = (int)rng();
      int bias = rng_range(0, 1) ? 0 : (int)rng();
      if (i % 4 == 0 && shift > 0 && shift < 31) {
        /* Land exactly on a half with mult 1 */
        mult = 1;
        bias = 0;
        acc = (int)(((long long)rng_range(-300, 300) << shift) + (1ll << (shift - 1)));
      }
      int got = bz_model_requant(acc, bias, mult, shift);
      int want = naive_requant(acc, bias, mult, shift);
      expect(got == want, "requant", got, want);
    }
}

/* LAYER CASES */

typedef struct {
  int opcode;
  bool w4, residual;
  unsigned c, m, h, w, n, r, s, u, pt, pb, pl, pr;
  unsigned p4, ce, rows, cols, tile_h, tile_w;
  int clamp_lo, clamp_hi;
} case_t;

static unsigned cdiv(unsigned a, unsigned b) { return (a + b - 1) / b; }

static void random_case(case_t *k, int kind) {
  memset(k, 0, sizeof(*k));
  k->opcode = kind == 2 ? BZ_OP_DWCONV : kind == 3 ? BZ_OP_FC : BZ_OP_CONV;
  k->n = 1;
  k->u = 1;
  k->r = k->s = 1;
  k->c = (unsigned)rng_range(1, 20);
  k->m = (unsigned)rng_range(1, 20);
  k->h = (unsigned)rng_range(1, 10);
  k->w = (unsigned)rng_range(1, 12);
  if (k->opcode == BZ_OP_CONV && kind != 1) {
    k->r = (unsigned)rng_range(1, 5);
    k->s = (unsigned)rng_range(1, 5);
    if (rng_range(0, 9) == 0) {
      k->r = 11;
      k->s = 11;
    }
    k->u = (unsigned)rng_range(1, 4);
  }
  if (k->opcode == BZ_OP_DWCONV) {
    k->m = k->c;
    k->r = (unsigned)rng_range(1, 5);
    k->s = (unsigned)rng_range(1, 5);
    k->u = (unsigned)rng_range(1, 2);
  }
  if (k->opcode == BZ_OP_FC) {
    k->h = k->w = 1;
    k->n = (unsigned)rng_range(1, 6);
    k->c = (unsigned)rng_range(1, 70);
  }
  if (k->opcode != BZ_OP_FC) {
    unsigned max_pad_r = k->r - 1 < 3 ? k->r - 1 : 3, max_pad_s = k->s - 1 < 3 ? k->s - 1 : 3;
    k->pt = (unsigned)rng_range(0, (int)max_pad_r);
    k->pb = (unsigned)rng_range(0, (int)max_pad_r);
    k->pl = (unsigned)rng_range(0, (int)max_pad_s);
    k->pr = (unsigned)rng_range(0, (int)max_pad_s);
    if (k->h + k->pt + k->pb < k->r) k->h = k->r;
    if (k->w + k->pl + k->pr < k->s) k->w = k->s;
  }
  k->w4 = k->opcode != BZ_OP_DWCONV && rng_range(0, 2) == 0;
  k->residual = rng_range(0, 2) == 0;
  k->clamp_lo = rng_range(0, 1) ? -128 : rng_range(-128, 20);
  k->clamp_hi = rng_range(0, 1) ? 127 : rng_range(0, 127);
}

static unsigned out_h(const case_t *k) {
  return k->opcode == BZ_OP_FC ? 1 : (k->h + k->pt + k->pb - k->r) / k->u + 1;
}

static unsigned out_w(const case_t *k) {
  return k->opcode == BZ_OP_FC ? 1 : (k->w + k->pl + k->pr - k->s) / k->u + 1;
}

/* Random folding that satisfies the FOLD and SPAD rules */
static bool random_fold(case_t *k) {
  unsigned c4 = cdiv(k->c, 4), m4 = cdiv(k->m, 4);
  unsigned e = out_h(k);
  for (int attempt = 0; attempt < 50; attempt++) {
    k->p4 = k->opcode == BZ_OP_DWCONV ? 1 : (unsigned)rng_range(1, 4);
    if (k->p4 > m4 && rng_range(0, 3)) k->p4 = 1;
    k->ce = k->opcode == BZ_OP_DWCONV ? 1 : 1u << rng_range(0, 3);
    if (c4 % k->ce) continue;
    unsigned p = k->opcode == BZ_OP_DWCONV ? 4 : 4 * k->p4;
    unsigned block = p * k->s * k->ce * (k->w4 ? 2 : 4);
    if (block > 512 || k->ce * (k->s - 1) + 4 > 16 || k->s * k->ce > 16) continue;
    k->rows = (unsigned)rng_range(1, 16);
    k->cols = (unsigned)rng_range(1, 16);
    k->tile_h = (unsigned)rng_range(1, (int)e);
    k->tile_w = k->opcode == BZ_OP_FC ? (unsigned)rng_range(1, (int)k->n) : out_w(k);
    return true;
  }
  return false;
}

typedef struct {
  uint64_t ifmap, weight, param, resid, out;
  uint32_t if_row, if_group, if_batch, out_row, out_group, out_batch;
} placement_t;

static void random_placement(const case_t *k, placement_t *pl) {
  unsigned c4 = cdiv(k->c, 4), m4 = cdiv(k->m, 4);
  unsigned e = out_h(k), f = out_w(k);
  bool gaps = rng_range(0, 1);
  pl->if_row = 4 * k->w + (gaps ? 4 * (unsigned)rng_range(0, 5) + (unsigned)rng_range(0, 3) : 0);
  pl->if_group = pl->if_row * k->h + (gaps ? (unsigned)rng_range(0, 40) : 0);
  pl->if_batch = pl->if_group * c4 + (gaps ? (unsigned)rng_range(0, 40) : 0);
  pl->out_row = 4 * f + (gaps ? 4 * (unsigned)rng_range(0, 5) + (unsigned)rng_range(0, 3) : 0);
  pl->out_group = pl->out_row * e + (gaps ? (unsigned)rng_range(0, 40) : 0);
  pl->out_batch = pl->out_group * m4 + (gaps ? (unsigned)rng_range(0, 40) : 0);
  bool aligned = rng_range(0, 2) == 0;
  uint64_t jitter = aligned ? 0 : (uint64_t)rng_range(0, 31);
  pl->ifmap = 0x1000000000ull + ((uint64_t)rng_range(0, 4096) << 5) + jitter;
  pl->weight = 0x2000000000ull + ((uint64_t)rng_range(0, 4096) << 5) + jitter;
  pl->param = 0x3000000000ull + ((uint64_t)rng_range(0, 4096) << 5);
  pl->resid = 0x4000000000ull + ((uint64_t)rng_range(0, 4096) << 5) + jitter;
  pl->out = 0x5000000000ull + ((uint64_t)rng_range(0, 4096) << 5) + jitter;
}

/* GLB regions packed one after another at their minimum sizes */
static void place_glb(const case_t *k, bz_layer_t *l) {
  unsigned c4 = cdiv(k->c, 4), m4 = cdiv(k->m, 4);
  unsigned f = out_w(k);
  bool dw = k->opcode == BZ_OP_DWCONV;
  unsigned p = dw ? 4 : 4 * k->p4;
  unsigned bw = dw ? cdiv(4 * k->s, 32) : cdiv(p * k->s * k->ce * (k->w4 ? 2 : 4), 32);
  unsigned groups = c4 / k->ce;
  unsigned pairs = dw ? k->r : groups * k->r;
  unsigned tile_rows = (k->tile_h - 1) * k->u + k->r;
  if (tile_rows > k->h) tile_rows = k->h;
  unsigned size[BZ_RG_COUNT] = {0};
  size[BZ_RG_IFMAP] = c4 * tile_rows * cdiv(k->pl + k->w, 8);
  size[BZ_RG_WEIGHT] = (dw ? m4 * k->r : cdiv(m4, k->p4) * pairs) * bw;
  if (cdiv(pairs, k->rows) > 1)
    size[BZ_RG_PSUM0] = size[BZ_RG_PSUM1] = k->cols * cdiv(k->tile_w * k->p4, 2);
  size[BZ_RG_PARAM] = m4;
  size[BZ_RG_OUT] = m4 * k->tile_h * cdiv(f, 8);
  if (k->residual) size[BZ_RG_RESID] = size[BZ_RG_OUT];
  unsigned next = (unsigned)rng_range(0, 3);
  for (int i = 0; i < BZ_RG_COUNT; i++) {
    l->region_base[i] = size[i] ? next : 0;
    l->region_size[i] = size[i];
    next += size[i];
  }
}

static bool run_case(const case_t *k, int case_index) {
  unsigned c4 = cdiv(k->c, 4), m4 = cdiv(k->m, 4);
  unsigned e = out_h(k), f = out_w(k);
  bool dw = k->opcode == BZ_OP_DWCONV;
  unsigned p = dw ? 4 : 4 * k->p4;
  unsigned bw = dw ? cdiv(4 * k->s, 32) : cdiv(p * k->s * k->ce * (k->w4 ? 2 : 4), 32);
  unsigned groups = c4 / k->ce;
  int start_failures = failures;

  placement_t pl;
  random_placement(k, &pl);

  /* Logical tensors */
  size_t in_size = (size_t)k->n * k->c * k->h * k->w;
  size_t w_size = (size_t)k->m * (dw ? 1 : k->c) * k->r * k->s;
  size_t out_size = (size_t)k->n * k->m * e * f;
  int *in = malloc(in_size * sizeof(int));
  int *wt = malloc(w_size * sizeof(int));
  int *res = malloc(out_size * sizeof(int));
  int *bias = malloc(k->m * sizeof(int));
  int *mult = malloc(k->m * sizeof(int));
  int *shift = malloc(k->m * sizeof(int));
  random_values(in, in_size, -128, 127);
  random_values(wt, w_size, k->w4 ? -8 : -128, k->w4 ? 7 : 127);
  random_values(res, out_size, -128, 127);
  random_params(k->m, bias, mult, shift, true);

  bz_model_reset();
  uint64_t out_span = (uint64_t)pl.out_batch * k->n;
  fill_span(pl.out, out_span);

  /* Ifmap in the channel-blocked layout */
  for (unsigned n = 0; n < k->n; n++)
    for (unsigned c = 0; c < k->c; c++)
      for (unsigned y = 0; y < k->h; y++)
        for (unsigned x = 0; x < k->w; x++) {
          uint64_t a = pl.ifmap + (uint64_t)n * pl.if_batch + (uint64_t)(c / 4) * pl.if_group +
                       (uint64_t)y * pl.if_row + 4ull * x + c % 4;
          bz_model_mem_write((long long)a, in[((n * k->c + c) * k->h + y) * k->w + x]);
        }

  /* Weight blocks */
  for (unsigned m = 0; m < k->m; m++)
    for (unsigned c = 0; c < (dw ? 1 : k->c); c++)
      for (unsigned r = 0; r < k->r; r++)
        for (unsigned s = 0; s < k->s; s++) {
          int value = wt[((m * (dw ? 1 : k->c) + c) * k->r + r) * k->s + s];
          unsigned channel = dw ? m : c;
          unsigned b = m / p, q = (m % p) / 4, lane = m % 4;
          unsigned g = (channel / 4) / k->ce, kk = (channel / 4) % k->ce, cc = channel % 4;
          uint64_t block = dw ? (uint64_t)b * k->r + r : ((uint64_t)b * groups + g) * k->r + r;
          uint64_t base = pl.weight + 32ull * bw * block;
          uint64_t index = (uint64_t)(q * k->s + s) * k->ce + kk;
          if (dw)
            bz_model_mem_write((long long)(base + 4ull * s + lane), value);
          else
            put_weight(base, index, cc, lane, value, k->w4);
        }

  put_params(pl.param, k->m, bias, mult, shift);

  /* Residual */
  if (k->residual)
    for (unsigned n = 0; n < k->n; n++)
      for (unsigned m = 0; m < k->m; m++)
        for (unsigned y = 0; y < e; y++)
          for (unsigned x = 0; x < f; x++) {
            uint64_t a = pl.resid + (uint64_t)n * pl.out_batch + (uint64_t)(m / 4) * pl.out_group +
                         (uint64_t)y * pl.out_row + 4ull * x + m % 4;
            bz_model_mem_write((long long)a, res[((n * k->m + m) * e + y) * f + x]);
          }

  /* Descriptor */
  bz_layer_t l;
  memset(&l, 0, sizeof(l));
  l.opcode = (unsigned)k->opcode;
  l.flags = (k->w4 ? BZ_FLAG_W4 : 0) | (k->residual ? BZ_FLAG_RESIDUAL : 0) | BZ_FLAG_IRQ;
  l.c = k->c;
  l.m = k->m;
  l.h = k->h;
  l.w = k->w;
  l.e = e;
  l.f = f;
  l.n = k->n;
  l.r = k->r;
  l.s = k->s;
  l.u = k->u;
  l.pad_top = k->pt;
  l.pad_bottom = k->pb;
  l.pad_left = k->pl;
  l.pad_right = k->pr;
  l.p4 = k->p4;
  l.ce = k->ce;
  l.rows = k->rows;
  l.cols = k->cols;
  l.tile_h = k->tile_h;
  l.tile_w = k->tile_w;
  l.clamp_lo = k->clamp_lo;
  l.clamp_hi = k->clamp_hi;
  l.ifmap_addr = pl.ifmap;
  l.weight_addr = pl.weight;
  l.param_addr = pl.param;
  l.resid_addr = pl.resid;
  l.out_addr = pl.out;
  l.if_row_stride = pl.if_row;
  l.if_group_stride = pl.if_group;
  l.if_batch_stride = pl.if_batch;
  l.out_row_stride = pl.out_row;
  l.out_group_stride = pl.out_group;
  l.out_batch_stride = pl.out_batch;
  place_glb(k, &l);
  uint32_t desc[BZ_DESC_WORDS], record[BZ_RECORD_WORDS];
  bz_model_encode(&l, desc);

  int detail = bz_model_check_desc(desc);
  expect(detail == 0, "legal descriptor detail", detail, 0);
  int status = bz_model_run_desc(desc, case_index & 0xffff, record);
  expect(status == BZ_ST_OK, "status", status, BZ_ST_OK);
  expect(record[0] == (uint32_t)(case_index & 0xffff), "record word 0", record[0],
         case_index & 0xffff);
  expect(record[1] == (uint32_t)k->opcode, "record word 1", record[1], k->opcode);

  /* Direct nested-loop reference */
  uint8_t *expected = malloc(out_span ? out_span : 1);
  memset(expected, FILL_BYTE, out_span);
  for (unsigned n = 0; n < k->n; n++)
    for (unsigned m = 0; m < 4 * m4; m++)
      for (unsigned y = 0; y < e; y++)
        for (unsigned x = 0; x < f; x++) {
          uint64_t offset = (uint64_t)n * pl.out_batch + (uint64_t)(m / 4) * pl.out_group +
                            (uint64_t)y * pl.out_row + 4ull * x + m % 4;
          if (m >= k->m) {
            expected[offset] = 0;
            continue;
          }
          long long sum = 0;
          for (unsigned c = 0; c < k->c; c++) {
            if (dw && c != m) continue;
            for (unsigned r = 0; r < k->r; r++)
              for (unsigned s = 0; s < k->s; s++) {
                int iy = (int)(y * k->u + r) - (int)k->pt;
                int ix = (int)(x * k->u + s) - (int)k->pl;
                if (iy < 0 || ix < 0 || iy >= (int)k->h || ix >= (int)k->w) continue;
                int a = in[((n * k->c + c) * k->h + (unsigned)iy) * k->w + (unsigned)ix];
                int b = wt[((m * (dw ? 1 : k->c) + (dw ? 0 : c)) * k->r + r) * k->s + s];
                sum += (long long)a * b;
              }
          }
          int acc = (int)(unsigned)(sum & 0xffffffffll);
          int got_acc = bz_model_acc((int)n, (int)m, (int)y, (int)x);
          expect(got_acc == acc, "raw sum", got_acc, acc);
          const int *residual = k->residual ? &res[((n * k->m + m) * e + y) * f + x] : NULL;
          expected[offset] = expected_byte(acc, bias[m], mult[m], shift[m], residual, k->clamp_lo,
                                           k->clamp_hi);
        }
  compare_span(pl.out, expected, out_span, "output byte");

  /* MACS in closed form: every padded channel, tap and lane of every job */
  unsigned long long counts[BZ_CNT_COUNT];
  bz_model_predict(desc, counts);
  unsigned long long macs;
  if (dw)
    macs = 4ull * m4 * k->r * k->s * e * f;
  else
    macs = 16ull * c4 * k->r * k->s * e * f * k->n * cdiv(m4, k->p4) * k->p4;
  expect(counts[BZ_CNT_MACS] == macs, "MACS", (long long)counts[BZ_CNT_MACS], (long long)macs);

  free(in);
  free(wt);
  free(res);
  free(bias);
  free(mult);
  free(shift);
  free(expected);
  if (failures != start_failures)
    printf(
        "  case %d: op %d C %u M %u H %u W %u N %u R %u S %u U %u pads %u %u %u %u w4 %d "
        "res %d p4 %u ce %u\n",
        case_index, k->opcode, k->c, k->m, k->h, k->w, k->n, k->r, k->s, k->u, k->pt, k->pb, k->pl,
        k->pr, k->w4, k->residual, k->p4, k->ce);
  return failures == start_failures;
}

static void test_layers(int count) {
  int run = 0;
  for (int i = 0; i < count && i < WATCHDOG_CASES; i++) {
    case_t k;
    random_case(&k, i % 3);
    if (!random_fold(&k)) continue;
    run_case(&k, i);
    run++;
  }
  printf("  %d random layers\n", run);
}

/* DRAM BEATS */

static void test_dram(void) {
  /* 8 to 8 channels, 3x3 pad 1 on 8x8, one tile, dense and aligned:
     every tensor is one run of whole 32-byte blocks. */
  bz_model_reset();
  uint32_t desc[BZ_DESC_WORDS] = {0};
  bz_layer_t l;
  desc[9] = 0x1000;
  desc[10] = 0x20000;
  desc[11] = 0x30000;
  desc[13] = 0x40000;
  desc[16] = 32;
  desc[17] = 256;
  desc[19] = 32;
  desc[20] = 256;
  int mapped = bz_model_map_conv(8, 8, 8, 8, 3, 3, 1, 1, 1, 1, 1, 0, desc);
  expect(mapped == 0, "map 8x8", mapped, 0);
  bz_model_decode(desc, &l);
  unsigned long long counts[BZ_CNT_COUNT];
  bz_model_predict(desc, counts);
  unsigned bw = (unsigned)(4 * l.p4 * 3 * l.ce * 4 + 31) / 32;
  unsigned blocks = cdiv(2, l.p4) * (2 / l.ce) * 3;
  unsigned tiles = cdiv(8, l.tile_h);
  unsigned long long ifmap = 0;
  for (unsigned t = 0; t < tiles; t++) {
    unsigned e0 = t * l.tile_h;
    unsigned et = l.tile_h < 8 - e0 ? l.tile_h : 8 - e0;
    unsigned lo = e0 ? e0 - 1 : 0, hi = e0 + et > 7 ? 7 : e0 + et;
    ifmap += 2ull * (hi - lo + 1) * 32;
  }
  unsigned long long rd = 128 + 64 + 32ull * bw * blocks + ifmap;
  expect(counts[BZ_CNT_DRAM_RD] == rd, "DRAM_RD dense", (long long)counts[BZ_CNT_DRAM_RD],
         (long long)rd);
  expect(counts[BZ_CNT_DRAM_WR] == 32 + 512, "DRAM_WR dense", (long long)counts[BZ_CNT_DRAM_WR],
         32 + 512);

  /* Output at byte 1 of a block with a 33-byte row stride: each of the
     16 output rows starts at offset 1 to 16 of a block and spans two. */
  desc[13] = 0x40000 + 1;
  desc[19] = 33;
  desc[20] = 1000;
  bz_model_predict(desc, counts);
  expect(counts[BZ_CNT_DRAM_WR] == 32 + 16 * 64, "DRAM_WR unaligned",
         (long long)counts[BZ_CNT_DRAM_WR], 32 + 16 * 64);
}

/* On-chip counters of hand-folded layers, each term written out from the
   counting points of the interface */
static void onchip_layer(bz_layer_t *l, int opcode, unsigned c, unsigned m, unsigned hw,
                         unsigned k, unsigned p4, unsigned rows, unsigned cols, unsigned tile_h) {
  memset(l, 0, sizeof(*l));
  l->opcode = (unsigned)opcode;
  l->c = c;
  l->m = m;
  l->h = l->w = hw;
  l->n = 1;
  l->r = l->s = k;
  l->u = 1;
  l->e = l->f = hw - k + 1;
  l->p4 = p4;
  l->ce = 1;
  l->rows = rows;
  l->cols = cols;
  l->tile_h = tile_h;
  l->tile_w = l->f;
  l->clamp_lo = -128;
  l->clamp_hi = 127;
  l->if_row_stride = 4 * hw;
  l->if_group_stride = 4 * hw * hw;
  l->out_row_stride = 4 * l->f;
  l->out_group_stride = 4 * l->f * l->e;
  unsigned next = 0;
  for (int i = 0; i < BZ_RG_COUNT; i++) {
    l->region_base[i] = next;
    l->region_size[i] = 512;
    next += 512;
  }
}

static void test_onchip(void) {
  bz_layer_t l;
  uint32_t desc[BZ_DESC_WORDS];
  unsigned long long counts[BZ_CNT_COUNT];
  bz_model_config(16, 16, 32);

  /* CONV 4 to 4 channels, 3x3 on 8x8: one tile, one horizontal pass of six
     jobs, one vertical pass of three pairs, so 18 PEs, npos 8, Bw 2, T 12 */
  onchip_layer(&l, BZ_OP_CONV, 4, 4, 8, 3, 1, 3, 6, 6);
  bz_model_encode(&l, desc);
  expect(bz_model_check_desc(desc) == 0, "one-pass conv legal", bz_model_check_desc(desc), 0);
  bz_model_predict(desc, counts);
  unsigned long long pes = 18, mac_cycles = 6 * 12;
  expect(counts[BZ_CNT_MACS] == pes * mac_cycles * 4, "one-pass MACS",
         (long long)counts[BZ_CNT_MACS], (long long)(pes * mac_cycles * 4));
  unsigned long long array = pes * (8 * 4 * 2 + 16 * 2) + 16ull * 6 * 6 * 3;
  expect(counts[BZ_CNT_ARRAY] == array, "one-pass ARRAY", (long long)counts[BZ_CNT_ARRAY],
         (long long)array);
  unsigned long long rf = pes * (mac_cycles * (1 + 4) + 8 * 4 * 2 + 4 * 8 + 2 * 16 * 6);
  expect(counts[BZ_CNT_RF] == rf, "one-pass RF", (long long)counts[BZ_CNT_RF], (long long)rf);
  /* Words: parameters 1, weights 3 blocks of 2, ifmap tile 8 rows, store 6
     rows; feeder 3 rows of 2 filter words and padded rows 0 to 7 of one
     group; PPU 6 parameter reads and 6 output writes */
  unsigned long long glb = 32ull * (1 + 6 + 8 + 6 + 6 + 8 + 6 + 6);
  expect(counts[BZ_CNT_GLB] == glb, "one-pass GLB", (long long)counts[BZ_CNT_GLB],
         (long long)glb);

  /* The same with two vertical passes of two and one pairs: psum words
     ceil(6 / 2) per column written by the first pass and read by the second,
     and the head of the second pass takes psum-in */
  onchip_layer(&l, BZ_OP_CONV, 4, 4, 8, 3, 1, 2, 6, 6);
  bz_model_encode(&l, desc);
  bz_model_predict(desc, counts);
  array = pes * (8 * 4 * 2 + 16 * 2) + 16ull * 6 * 6 * (2 + 2);
  expect(counts[BZ_CNT_ARRAY] == array, "two-pass ARRAY", (long long)counts[BZ_CNT_ARRAY],
         (long long)array);
  /* Feeder rows: pairs r 0 and 1 send rows 0 to 6, pair r 2 rows 2 to 7 */
  glb = 32ull * (1 + 6 + 8 + 6 + (2 + 1) * 2 + 7 + 6 + 2 * 6 * 3 + 6 + 6);
  expect(counts[BZ_CNT_GLB] == glb, "two-pass GLB", (long long)counts[BZ_CNT_GLB],
         (long long)glb);

  /* DWCONV 8 channels, 3x3 on 8x8, 12 jobs (6 rows of 2 groups) in one
     pass of 3 rows: each PE takes 4 ifmap bytes a cycle and T is 3 */
  onchip_layer(&l, BZ_OP_DWCONV, 8, 8, 8, 3, 1, 3, 12, 6);
  bz_model_encode(&l, desc);
  expect(bz_model_check_desc(desc) == 0, "dwconv legal", bz_model_check_desc(desc), 0);
  bz_model_predict(desc, counts);
  pes = 36;
  mac_cycles = 6 * 3;
  expect(counts[BZ_CNT_MACS] == pes * mac_cycles * 4, "dwconv MACS",
         (long long)counts[BZ_CNT_MACS], (long long)(pes * mac_cycles * 4));
  rf = pes * (mac_cycles * (4 + 4) + 8 * 4 * 1 + 4 * 8 + 2 * 16 * 6);
  expect(counts[BZ_CNT_RF] == rf, "dwconv RF", (long long)counts[BZ_CNT_RF], (long long)rf);
  /* The jobs of each of the two groups cover the whole tile, so each group
     gets rows 0 to 7 */
  glb = 32ull * (2 + 6 + 2 * 8 + 2 * 6 + 3 * 2 * 1 + 2 * 8 + 12 + 12);
  expect(counts[BZ_CNT_GLB] == glb, "dwconv GLB", (long long)counts[BZ_CNT_GLB],
         (long long)glb);
}

/* On-chip counters of random layers against a second count that visits
   every pass, PE, sent row and pooling window one by one */
typedef struct {
  unsigned long long glb, array, rf, macs;
} brute_t;

static unsigned umin(unsigned a, unsigned b) { return a < b ? a : b; }

static void brute_count(const bz_layer_t *l, brute_t *out) {
  bool dw = l->opcode == BZ_OP_DWCONV, w4 = l->flags & BZ_FLAG_W4;
  bool pool = l->flags & BZ_FLAG_POOL, residual = l->flags & BZ_FLAG_RESIDUAL;
  unsigned c4 = cdiv(l->c, 4), m4 = cdiv(l->m, 4), p4 = l->p4, ce = l->ce;
  unsigned bw = dw ? cdiv(4 * l->s, 32) : cdiv(16 * p4 * l->s * ce * (w4 ? 2 : 4) / 4, 32);
  unsigned mb = dw ? m4 : cdiv(m4, p4);
  unsigned pairs = dw ? l->r : c4 / ce * l->r;
  unsigned t = dw ? l->s : p4 * l->s * ce * (w4 ? 2 : 4);
  unsigned npos = (l->f - 1) * l->u + l->s;
  unsigned ipitch = cdiv(l->pad_left + l->w, 8), opitch = cdiv(l->f, 8);
  unsigned ep = pool ? (l->e + 2 * l->pool_pad - l->pool_window) / l->pool_stride + 1 : l->e;
  unsigned fp = pool ? (l->f + 2 * l->pool_pad - l->pool_window) / l->pool_stride + 1 : l->f;
  unsigned ppitch = cdiv(fp, 8);
  /* Stored words read per sent row: once per stored group, or ce times per
     bus word inside the stored row where the feeder keeps the old order */
  bool read_once = ce == 1 || p4 * (l->s + 7 - 16 / ce) <= 16;
  unsigned row_words = read_once ? umin(cdiv(npos, 8), ipitch)
                                 : ce * umin(cdiv(npos * ce, 8), ce * ipitch);
  unsigned row_copies = read_once && !dw ? ce : 1;
  memset(out, 0, sizeof(*out));
  out->glb = m4 + (unsigned long long)mb * (dw ? 1 : c4 / ce) * l->r * bw;

  for (unsigned o0 = 0; o0 < ep; o0 += l->tile_h) {
    unsigned q = umin(l->tile_h, ep - o0);
    int lo = (int)o0, hi = (int)(o0 + q - 1);
    if (pool) {
      lo = (int)(o0 * l->pool_stride) - (int)l->pool_pad;
      hi = (int)((o0 + q - 1) * l->pool_stride + l->pool_window - 1) - (int)l->pool_pad;
      lo = lo < 0 ? 0 : lo;
      hi = hi >= (int)l->e ? (int)l->e - 1 : hi;
    }
    unsigned e0 = (unsigned)lo, et = (unsigned)(hi - lo + 1);

    /* DMA loads and store */
    int y0 = (int)(e0 * l->u) - (int)l->pad_top;
    int y1 = (int)((e0 + et - 1) * l->u + l->r - 1) - (int)l->pad_top;
    y0 = y0 < 0 ? 0 : y0;
    y1 = y1 >= (int)l->h ? (int)l->h - 1 : y1;
    out->glb += (unsigned long long)c4 * (unsigned)(y1 - y0 + 1) * ipitch;
    out->glb += (unsigned long long)m4 * q * (pool ? ppitch : opitch);
    if (residual) out->glb += (unsigned long long)m4 * et * opitch;

    /* Pooling windows */
    if (pool)
      for (unsigned g = 0; g < m4; g++)
        for (unsigned i = 0; i < q; i++) {
          for (unsigned w = 0; w < l->pool_window; w++) {
            int row = (int)((o0 + i) * l->pool_stride + w) - (int)l->pool_pad;
            if (row >= lo && row <= hi) out->glb += opitch;
          }
          out->glb += ppitch;
        }

    unsigned jobs = et * mb;
    for (unsigned j0 = 0; j0 < jobs; j0 += l->cols) {
      unsigned cols = umin(l->cols, jobs - j0);
      for (unsigned k0 = 0; k0 < pairs; k0 += l->rows) {
        unsigned rows = umin(l->rows, pairs - k0);
        bool first = k0 == 0, last = k0 + l->rows >= pairs;

        /* PEs, chains and filter blocks */
        for (unsigned i = 0; i < rows; i++)
          for (unsigned j = 0; j < cols; j++) {
            unsigned long long cycles = (unsigned long long)l->f * t;
            out->macs += cycles * (w4 ? 8 : 4);
            out->array += 8ull * 4 * bw + 16ull * 2 * cdiv(npos * ce, 8);
            out->rf += cycles * ((dw ? 4 : w4 ? 2 : 1) + 4) + 8ull * 4 * bw + 4ull * npos * ce +
                       32ull * l->f * p4;
            if (i > 0) out->array += 16ull * l->f * p4;
            if (i == 0 && !first) out->array += 16ull * l->f * p4;
            if (i == rows - 1) out->array += 16ull * l->f * p4;
          }
        unsigned b_lo = j0 / et, b_hi = (j0 + cols - 1) / et;
        out->glb += (unsigned long long)rows * (b_hi - b_lo + 1) * bw;

        /* Sent rows, marked one by one */
        static bool sent[4096];
        unsigned r_lo = 99, r_hi = 0;
        for (unsigned i = 0; i < rows; i++) {
          unsigned r = dw ? k0 + i : (k0 + i) % l->r;
          r_lo = r < r_lo ? r : r_lo;
          r_hi = r > r_hi ? r : r_hi;
        }
        unsigned ea = e0 + j0 % et, eb = e0 + (j0 + cols - 1) % et;
        memset(sent, 0, sizeof(sent));
        for (unsigned e = e0; e < e0 + et; e++) {
          bool in_low = e <= eb, in_high = e >= ea;
          bool send = b_lo == b_hi ? (e >= ea && e <= eb)
                                   : (b_hi - b_lo >= 2 || eb + 1 >= ea || in_low || in_high);
          if (!send) continue;
          for (unsigned r = r_lo; r <= r_hi; r++) sent[e * l->u + r] = true;
          /* rows between jobs when U exceeds R are inside an interval */
          bool next_in_interval = b_lo == b_hi ? e + 1 <= eb
                                                : (b_hi - b_lo >= 2 || eb + 1 >= ea ||
                                                   e + 1 <= eb || in_high);
          if (e + 1 < e0 + et && next_in_interval)
            for (unsigned h = e * l->u + r_hi; h <= (e + 1) * l->u + r_lo; h++) sent[h] = true;
        }
        unsigned data_rows = 0;
        for (unsigned h = l->pad_top; h < l->pad_top + l->h; h++) data_rows += sent[h];
        unsigned groups = ((k0 + rows - 1) / l->r - k0 / l->r + 1) * row_copies;

        /* A depthwise group gets the rows of its own jobs only */
        if (dw) {
          groups = 1;
          data_rows = 0;
          for (unsigned b = b_lo; b <= b_hi; b++) {
            memset(sent, 0, sizeof(sent));
            for (unsigned j = 0; j < cols; j++) {
              if ((j0 + j) / et != b) continue;
              unsigned e = e0 + (j0 + j) % et;
              for (unsigned h = e * l->u + r_lo; h <= e * l->u + r_hi; h++) sent[h] = true;
              if (j + 1 < cols && (j0 + j + 1) / et == b)
                for (unsigned h = e * l->u + r_hi; h <= (e + 1) * l->u + r_lo; h++) sent[h] = true;
            }
            for (unsigned h = l->pad_top; h < l->pad_top + l->h; h++) data_rows += sent[h];
          }
        }
        out->glb += (unsigned long long)groups * data_rows * row_words;

        /* Psum and PPU */
        if (!first) out->glb += (unsigned long long)cols * cdiv(l->f * p4, 2);
        if (!last) out->glb += (unsigned long long)cols * cdiv(l->f * p4, 2);
        if (last)
          for (unsigned j = 0; j < cols; j++)
            for (unsigned g = 0; g < p4; g++)
              if (((j0 + j) / et) * p4 + g < m4) out->glb += 1 + opitch * (residual ? 2 : 1);
      }
    }
  }
  out->glb *= 32;
}

static void test_counts(int count) {
  int compared = 0;
  bz_model_config(16, 16, 32);
  for (int i = 0; i < count; i++) {
    case_t k;
    random_case(&k, i % 3);
    if (k.opcode == BZ_OP_FC || !random_fold(&k)) continue;
    bz_layer_t l;
    memset(&l, 0, sizeof(l));
    l.opcode = (unsigned)k.opcode;
    l.flags = (k.w4 ? BZ_FLAG_W4 : 0) | (k.residual ? BZ_FLAG_RESIDUAL : 0);
    l.c = k.c;
    l.m = k.m;
    l.h = k.h;
    l.w = k.w;
    l.n = 1;
    l.r = k.r;
    l.s = k.s;
    l.u = k.u;
    l.pad_top = k.pt;
    l.pad_bottom = k.pb;
    l.pad_left = k.pl;
    l.pad_right = k.pr;
    l.e = out_h(&k);
    l.f = out_w(&k);
    l.p4 = k.p4;
    l.ce = k.ce;
    l.rows = k.rows;
    l.cols = k.cols;
    l.tile_h = k.tile_h;
    l.tile_w = l.f;
    l.clamp_lo = -128;
    l.clamp_hi = 127;
    if (!k.residual && rng_range(0, 1)) {
      l.flags |= BZ_FLAG_POOL;
      l.pool_window = (unsigned)rng_range(2, 3);
      l.pool_stride = (unsigned)rng_range(1, 2);
      l.pool_pad = (unsigned)rng_range(0, 1);
      l.pool_avg = (unsigned)rng_range(0, 1);
      if (l.e + 2 * l.pool_pad < l.pool_window || l.f + 2 * l.pool_pad < l.pool_window) continue;
      unsigned ep = (l.e + 2 * l.pool_pad - l.pool_window) / l.pool_stride + 1;
      l.tile_h = (unsigned)rng_range(1, (int)ep);
    }
    for (int region = 0; region < BZ_RG_COUNT; region++) {
      l.region_base[region] = 1024u * (unsigned)region;
      l.region_size[region] = 1024;
    }
    uint32_t desc[BZ_DESC_WORDS];
    bz_model_encode(&l, desc);
    if (bz_model_check_desc(desc)) continue;
    unsigned long long counts[BZ_CNT_COUNT];
    bz_model_predict(desc, counts);
    brute_t want;
    brute_count(&l, &want);
    bool same = counts[BZ_CNT_GLB] == want.glb && counts[BZ_CNT_ARRAY] == want.array &&
                counts[BZ_CNT_RF] == want.rf && counts[BZ_CNT_MACS] == want.macs;
    expect(same, "counters against the pass walk", (long long)counts[BZ_CNT_GLB],
           (long long)want.glb);
    if (!same)
      printf("  op %u C %u M %u H %u W %u R %u S %u U %u pads %u%u%u%u p4 %u ce %u rows %u cols %u "
             "tile_h %u pool %u%u%u w4 %d res %d: GLB %llu %llu ARRAY %llu %llu RF %llu %llu\n",
             l.opcode, l.c, l.m, l.h, l.w, l.r, l.s, l.u, l.pad_top, l.pad_bottom, l.pad_left,
             l.pad_right, l.p4, l.ce, l.rows, l.cols, l.tile_h, l.pool_window, l.pool_stride,
             l.pool_pad, k.w4, k.residual, counts[BZ_CNT_GLB], want.glb, counts[BZ_CNT_ARRAY],
             want.array, counts[BZ_CNT_RF], want.rf);
    compared++;
  }
  printf("  %d layers compared\n", compared);
  expect(compared > count / 4, "counter layers compared", compared, count / 4);
}

/* FULLY CONNECTED AND BATCHED CASES */

typedef struct {
  bool w4, residual, stream;
  unsigned c, m, n, products;
  unsigned p4, ce, rows, cols, tile_w, copies, extra_slots;
  int clamp_lo, clamp_hi;
} fc_case_t;

static void random_fc(fc_case_t *k) {
  memset(k, 0, sizeof(*k));
  k->c = (unsigned)rng_range(1, 70);
  k->m = (unsigned)rng_range(1, 44);
  k->n = rng_range(0, 4) ? (unsigned)rng_range(1, 12) : 1;
  k->products = rng_range(0, 1) ? 1 : (unsigned)rng_range(2, 3);
  k->w4 = rng_range(0, 2) == 0;
  k->residual = rng_range(0, 2) == 0;
  k->stream = rng_range(0, 1);
  k->clamp_lo = rng_range(0, 1) ? -128 : rng_range(-128, 20);
  k->clamp_hi = rng_range(0, 1) ? 127 : rng_range(0, 127);
}

/* Folding within the FOLD and SPAD rules, horizontal passes of whole words */
static bool random_fc_fold(fc_case_t *k) {
  unsigned c4 = cdiv(k->c, 4), m4 = cdiv(k->m, 4);
  for (int attempt = 0; attempt < 100; attempt++) {
    k->p4 = (unsigned)rng_range(1, 4);
    k->ce = 1u << rng_range(0, 3);
    if (c4 % k->ce || 4 * k->p4 * k->ce * (k->w4 ? 2 : 4) > 512) continue;
    k->rows = (unsigned)rng_range(1, 16);
    k->cols = (unsigned)rng_range(1, 16);
    if ((k->cols * k->p4) % 8 && cdiv(m4, k->p4) > k->cols) continue;
    k->tile_w = (unsigned)rng_range(1, (int)k->n);
    k->copies = (unsigned)rng_range(1, 2);
    k->extra_slots = (unsigned)rng_range(0, 2);
    return true;
  }
  return false;
}

static unsigned fc_block_words(const fc_case_t *k) {
  return cdiv(4 * k->p4 * k->ce * (k->w4 ? 2 : 4), 32);
}

/* Regions from the FC table: weights first (a ring of whole banks with
   WSTREAM), then the others packed with a gap of up to three words. Returns
   false when they do not fit 32 banks. */
static bool place_fc_glb(const fc_case_t *k, bz_layer_t *l) {
  unsigned c4 = cdiv(k->c, 4), m4 = cdiv(k->m, 4), mb = cdiv(m4, k->p4);
  unsigned pairs = c4 / k->ce, bw = fc_block_words(k);
  unsigned size[BZ_RG_COUNT] = {0};
  size[BZ_RG_IFMAP] = k->copies * k->tile_w * cdiv(c4, 8);
  size[BZ_RG_OUT] = k->copies * k->tile_w * cdiv(m4, 8);
  if (k->residual) size[BZ_RG_RESID] = size[BZ_RG_OUT];
  if (cdiv(pairs, k->rows) > 1)
    size[BZ_RG_PSUM0] = size[BZ_RG_PSUM1] = k->cols * cdiv(k->tile_w * k->p4, 2);
  size[BZ_RG_PARAM] = m4;
  size[BZ_RG_WEIGHT] = mb * pairs * bw;
  if (k->stream) {
    unsigned pass = umin(k->cols, mb) * umin(k->rows, pairs) * bw;
    unsigned slots = cdiv(pass, 256) + 1 < 3 ? 3 : cdiv(pass, 256) + 1;
    size[BZ_RG_WEIGHT] = 256 * (slots + k->extra_slots);
  }
  static const int order[BZ_RG_COUNT] = {BZ_RG_WEIGHT, BZ_RG_PARAM, BZ_RG_IFMAP, BZ_RG_OUT,
                                         BZ_RG_RESID,  BZ_RG_PSUM0, BZ_RG_PSUM1};
  unsigned next = 0;
  for (int n = 0; n < BZ_RG_COUNT; n++) {
    int i = order[n];
    l->region_base[i] = size[i] ? next : 0;
    l->region_size[i] = size[i];
    next += size[i] + (size[i] ? (unsigned)rng_range(0, 3) : 0);
  }
  return next <= 32 * 256;
}

/* Beats of one transfer: chunks that continue the last one extend its run,
   and every run costs the 32-byte blocks it touches */
typedef struct {
  unsigned long long bytes;
  uint64_t start, end;
  bool open;
} runs_t;

static void runs_add(runs_t *r, uint64_t addr, uint64_t len) {
  if (r->open && addr == r->end) {
    r->end += len;
    return;
  }
  if (r->open) r->bytes += 32 * ((r->end - 1) / 32 - r->start / 32 + 1);
  r->start = addr;
  r->end = addr + len;
  r->open = true;
}

static unsigned long long runs_close(runs_t *r) {
  if (r->open) r->bytes += 32 * ((r->end - 1) / 32 - r->start / 32 + 1);
  unsigned long long bytes = r->bytes;
  memset(r, 0, sizeof(*r));
  return bytes;
}

typedef struct {
  unsigned long long dram_rd, dram_wr, glb, array, rf, macs;
} fc_count_t;

/* Every transfer, pass, PE and buffer word of an FC layer, one by one */
static void brute_fc(const bz_layer_t *l, fc_count_t *out) {
  bool w4 = l->flags & BZ_FLAG_W4, residual = l->flags & BZ_FLAG_RESIDUAL;
  bool stream = l->flags & BZ_FLAG_WSTREAM;
  unsigned c4 = cdiv(l->c, 4), m4 = cdiv(l->m, 4), p4 = l->p4, ce = l->ce;
  unsigned bw = cdiv(4 * p4 * ce * (w4 ? 2 : 4), 32);
  unsigned mb = cdiv(m4, p4), pairs = c4 / ce;
  unsigned ipitch = cdiv(c4, 8), opitch = cdiv(m4, 8);
  unsigned t = p4 * ce * (w4 ? 2 : 4);
  runs_t runs;
  memset(&runs, 0, sizeof(runs));
  memset(out, 0, sizeof(*out));

  /* Descriptor and record, then the parameters */
  out->dram_rd = 128;
  out->dram_wr = 32;
  runs_add(&runs, l->param_addr, 32ull * m4);
  out->dram_rd += runs_close(&runs);
  out->glb += m4;

  for (unsigned b = 0; b <= l->b1; b++) {
    uint64_t ifmap = l->ifmap_addr + (uint64_t)b * l->if_mat_stride;
    uint64_t weights = l->weight_addr + (uint64_t)b * l->weight_mat_stride;
    uint64_t output = l->out_addr + (uint64_t)b * l->out_mat_stride;
    uint64_t resid = l->resid_addr + (uint64_t)b * l->out_mat_stride;
    if (!stream) {
      for (unsigned blk = 0; blk < mb * pairs; blk++) runs_add(&runs, weights + 32ull * bw * blk, 32ull * bw);
      out->dram_rd += runs_close(&runs);
      out->glb += (unsigned long long)mb * pairs * bw;
    }
    for (unsigned n0 = 0; n0 < l->n; n0 += l->tile_w) {
      unsigned nt = umin(l->tile_w, l->n - n0);
      for (unsigned n = n0; n < n0 + nt; n++) runs_add(&runs, ifmap + (uint64_t)n * l->if_batch_stride, 4ull * c4);
      out->dram_rd += runs_close(&runs);
      out->glb += (unsigned long long)nt * ipitch;
      if (residual) {
        for (unsigned n = n0; n < n0 + nt; n++)
          runs_add(&runs, resid + (uint64_t)n * l->out_batch_stride, 4ull * m4);
        out->dram_rd += runs_close(&runs);
        out->glb += (unsigned long long)nt * opitch;
      }

      for (unsigned j0 = 0; j0 < mb; j0 += l->cols) {
        unsigned cols = umin(l->cols, mb - j0);
        for (unsigned k0 = 0; k0 < pairs; k0 += l->rows) {
          unsigned rows = umin(l->rows, pairs - k0);
          bool first = k0 == 0, last = k0 + rows == pairs;
          if (stream) {
            for (unsigned blk = j0; blk < j0 + cols; blk++)
              runs_add(&runs, weights + 32ull * bw * ((uint64_t)blk * pairs + k0), 32ull * rows * bw);
            out->dram_rd += runs_close(&runs);
            out->glb += (unsigned long long)cols * rows * bw;
          }
          for (unsigned i = 0; i < rows; i++)
            for (unsigned j = 0; j < cols; j++) {
              unsigned long long cycles = (unsigned long long)nt * t;
              out->macs += cycles * (w4 ? 8 : 4);
              out->array += 8ull * 4 * bw + 16ull * 2 * cdiv(nt * ce, 8);
              if (i > 0 || !first) out->array += 16ull * nt * p4;
              if (i == rows - 1) out->array += 16ull * nt * p4;
              out->rf += cycles * ((w4 ? 2 : 1) + 4) + 8ull * 4 * bw + 4ull * nt * ce +
                         32ull * nt * p4;
            }
          out->glb += (unsigned long long)rows * cols * bw;
          out->glb += (unsigned long long)rows * nt;
          if (!first) out->glb += (unsigned long long)cols * cdiv(nt * p4, 2);
          if (!last) out->glb += (unsigned long long)cols * cdiv(nt * p4, 2);
          if (last) {
            unsigned g_lo = j0 * p4, g_hi = (j0 + cols) * p4;
            for (unsigned g = g_lo; g < g_hi; g++) out->glb += g < m4;
            for (unsigned w = 0; w < opitch; w++) {
              bool holds = false;
              for (unsigned g = 8 * w; g < 8 * w + 8; g++) holds |= g >= g_lo && g < g_hi && g < m4;
              if (holds) out->glb += (unsigned long long)nt * (residual ? 2 : 1);
            }
          }
        }
      }

      for (unsigned n = n0; n < n0 + nt; n++)
        runs_add(&runs, output + (uint64_t)n * l->out_batch_stride, 4ull * m4);
      out->dram_wr += runs_close(&runs);
      out->glb += (unsigned long long)nt * opitch;
    }
  }
  out->glb *= 32;
}

/* One random FC or batched layer: outputs and raw sums against a direct
   product, and every predicted counter against the walk above */
static bool run_fc_case(const fc_case_t *k, int case_index) {
  unsigned c4 = cdiv(k->c, 4), m4 = cdiv(k->m, 4);
  unsigned p = 4 * k->p4, bw = fc_block_words(k), groups = c4 / k->ce;
  int start_failures = failures;
  bz_layer_t l;
  memset(&l, 0, sizeof(l));
  if (!place_fc_glb(k, &l)) return true;

  /* Strides with gaps and unaligned bases; row and group strides are noise */
  bool gaps = rng_range(0, 1);
  uint32_t if_batch = 4 * c4 + (gaps ? (unsigned)rng_range(0, 40) : 0);
  uint32_t out_batch = 4 * m4 + (gaps ? (unsigned)rng_range(0, 40) : 0);
  uint32_t if_mat = if_batch * k->n + (unsigned)rng_range(0, 50);
  uint32_t out_mat = out_batch * k->n + (unsigned)rng_range(0, 50);
  uint32_t w_mat = 32 * bw * cdiv(m4, k->p4) * groups + 32 * (unsigned)rng_range(0, 3) +
                   (rng_range(0, 1) ? (unsigned)rng_range(0, 31) : 0);
  if (rng_range(0, 2) == 0) {
    if_mat = (if_mat + 31) / 32 * 32;
    out_mat = (out_mat + 31) / 32 * 32;
    w_mat = (w_mat + 31) / 32 * 32;
  }
  uint64_t jitter = rng_range(0, 2) ? (uint64_t)rng_range(0, 31) : 0;
  uint64_t ifmap = 0x1000000000ull + jitter, weights = 0x2000000000ull + jitter;
  uint64_t params = 0x3000000000ull, resid = 0x4000000000ull + jitter;
  uint64_t output = 0x5000000000ull + jitter;

  size_t in_size = (size_t)k->products * k->n * k->c;
  size_t w_size = (size_t)k->products * k->m * k->c;
  size_t out_size = (size_t)k->products * k->n * k->m;
  int *in = malloc(in_size * sizeof(int)), *wt = malloc(w_size * sizeof(int));
  int *res = malloc(out_size * sizeof(int));
  int bias[64], mult[64], shift[64];
  random_values(in, in_size, -128, 127);
  random_values(wt, w_size, k->w4 ? -8 : -128, k->w4 ? 7 : 127);
  random_values(res, out_size, -128, 127);
  random_params(k->m, bias, mult, shift, false);

  bz_model_reset();
  uint64_t out_span = (uint64_t)out_mat * k->products;
  fill_span(output, out_span);
  for (unsigned b = 0; b < k->products; b++)
    for (unsigned n = 0; n < k->n; n++) {
      for (unsigned c = 0; c < k->c; c++)
        bz_model_mem_write((long long)(ifmap + (uint64_t)b * if_mat + (uint64_t)n * if_batch + c),
                           in[((size_t)b * k->n + n) * k->c + c]);
      if (k->residual)
        for (unsigned m = 0; m < k->m; m++)
          bz_model_mem_write((long long)(resid + (uint64_t)b * out_mat + (uint64_t)n * out_batch + m),
                             res[((size_t)b * k->n + n) * k->m + m]);
    }

  /* Weight blocks of every product, R = S = 1 */
  for (unsigned b = 0; b < k->products; b++)
    for (unsigned m = 0; m < k->m; m++)
      for (unsigned c = 0; c < k->c; c++) {
        int value = wt[((size_t)b * k->m + m) * k->c + c];
        unsigned blk = m / p, q = (m % p) / 4, lane = m % 4;
        unsigned g = (c / 4) / k->ce, kk = (c / 4) % k->ce, cc = c % 4;
        uint64_t base = weights + (uint64_t)b * w_mat + 32ull * bw * ((uint64_t)blk * groups + g);
        put_weight(base, (uint64_t)q * k->ce + kk, cc, lane, value, k->w4);
      }
  put_params(params, k->m, bias, mult, shift);

  l.opcode = BZ_OP_FC;
  l.flags = (k->w4 ? BZ_FLAG_W4 : 0) | (k->residual ? BZ_FLAG_RESIDUAL : 0) |
            (k->stream ? BZ_FLAG_WSTREAM : 0);
  l.c = k->c;
  l.m = k->m;
  l.h = l.w = l.e = l.f = l.r = l.s = l.u = 1;
  l.n = k->n;
  l.b1 = k->products - 1;
  l.p4 = k->p4;
  l.ce = k->ce;
  l.rows = k->rows;
  l.cols = k->cols;
  l.tile_h = 1;
  l.tile_w = k->tile_w;
  l.clamp_lo = k->clamp_lo;
  l.clamp_hi = k->clamp_hi;
  l.ifmap_addr = ifmap;
  l.weight_addr = weights;
  l.param_addr = params;
  l.resid_addr = resid;
  l.out_addr = output;
  l.if_row_stride = (unsigned)rng_range(0, 999);
  l.if_group_stride = (unsigned)rng_range(0, 999);
  l.if_batch_stride = if_batch;
  l.out_row_stride = (unsigned)rng_range(0, 999);
  l.out_group_stride = (unsigned)rng_range(0, 999);
  l.out_batch_stride = out_batch;
  l.if_mat_stride = if_mat;
  l.weight_mat_stride = w_mat;
  l.out_mat_stride = out_mat;
  uint32_t desc[BZ_DESC_WORDS], record[BZ_RECORD_WORDS];
  bz_model_encode(&l, desc);
  int detail = bz_model_check_desc(desc);
  expect(detail == 0, "legal FC detail", detail, 0);
  int status = bz_model_run_desc(desc, case_index & 0xffff, record);
  expect(status == BZ_ST_OK, "FC status", status, BZ_ST_OK);

  /* Direct product */
  uint8_t *expected = malloc(out_span ? out_span : 1);
  memset(expected, FILL_BYTE, out_span);
  for (unsigned b = 0; b < k->products; b++)
    for (unsigned n = 0; n < k->n; n++)
      for (unsigned m = 0; m < 4 * m4; m++) {
        uint64_t offset = (uint64_t)b * out_mat + (uint64_t)n * out_batch + m;
        if (m >= k->m) {
          expected[offset] = 0;
          continue;
        }
        long long sum = 0;
        for (unsigned c = 0; c < k->c; c++)
          sum += (long long)in[((size_t)b * k->n + n) * k->c + c] *
                 wt[((size_t)b * k->m + m) * k->c + c];
        int acc = (int)(unsigned)(sum & 0xffffffffll);
        int got_acc = bz_model_acc((int)(b * k->n + n), (int)m, 0, 0);
        expect(got_acc == acc, "FC raw sum", got_acc, acc);
        const int *residual = k->residual ? &res[((size_t)b * k->n + n) * k->m + m] : NULL;
        expected[offset] = expected_byte(acc, bias[m], mult[m], shift[m], residual, k->clamp_lo,
                                         k->clamp_hi);
      }
  compare_span(output, expected, out_span, "FC output byte");

  /* Counters against the walk, and MACS in closed form */
  unsigned long long counts[BZ_CNT_COUNT];
  fc_count_t want;
  bz_model_predict(desc, counts);
  brute_fc(&l, &want);
  unsigned long long macs = 16ull * k->products * k->n * c4 * cdiv(m4, k->p4) * k->p4;
  expect(counts[BZ_CNT_MACS] == macs, "FC MACS closed form", (long long)counts[BZ_CNT_MACS],
         (long long)macs);
  const struct {
    const char *name;
    int index;
    unsigned long long want;
  } walked[] = {
      {"FC DRAM_RD", BZ_CNT_DRAM_RD, want.dram_rd},
      {"FC DRAM_WR", BZ_CNT_DRAM_WR, want.dram_wr},
      {"FC GLB", BZ_CNT_GLB, want.glb},
      {"FC ARRAY", BZ_CNT_ARRAY, want.array},
      {"FC RF", BZ_CNT_RF, want.rf},
      {"FC MACS", BZ_CNT_MACS, want.macs},
  };
  for (size_t i = 0; i < sizeof(walked) / sizeof(walked[0]); i++)
    expect(counts[walked[i].index] == walked[i].want, walked[i].name,
           (long long)counts[walked[i].index], (long long)walked[i].want);

  free(in);
  free(wt);
  free(res);
  free(expected);
  if (failures != start_failures)
    printf("  FC case %d: C %u M %u N %u B %u w4 %d res %d stream %d p4 %u ce %u rows %u cols %u "
           "tile_w %u\n",
           case_index, k->c, k->m, k->n, k->products, k->w4, k->residual, k->stream, k->p4, k->ce,
           k->rows, k->cols, k->tile_w);
  return failures == start_failures;
}

static void test_fc(int count) {
  int run = 0, streamed = 0, batched = 0, tiled = 0;
  bz_model_config(16, 16, 32);
  for (int i = 0; i < count; i++) {
    fc_case_t k;
    random_fc(&k);
    if (!random_fc_fold(&k)) continue;
    run_fc_case(&k, i);
    run++;
    streamed += k.stream;
    batched += k.products > 1;
    tiled += k.tile_w < k.n;
  }
  printf("  %d FC layers, %d streamed, %d batched, %d with several width tiles\n", run, streamed,
         batched, tiled);
  expect(run > count / 2 && streamed > run / 4 && batched > run / 4 && tiled > run / 4,
         "FC coverage", run, count / 2);
}

/* An FC layer of C to M channels and N positions with its regions packed
   from word 0 and the weights region of the given size */
static void fc_descriptor(uint32_t *desc, unsigned c, unsigned m, unsigned n, unsigned p4,
                          unsigned ce, unsigned rows, unsigned cols, unsigned tile_w,
                          unsigned weight_words, uint32_t flags) {
  bz_layer_t l;
  memset(&l, 0, sizeof(l));
  l.opcode = BZ_OP_FC;
  l.flags = flags;
  l.c = c;
  l.m = m;
  l.n = n;
  l.h = l.w = l.e = l.f = l.r = l.s = l.u = 1;
  l.p4 = p4;
  l.ce = ce;
  l.rows = rows;
  l.cols = cols;
  l.tile_h = 1;
  l.tile_w = tile_w;
  l.clamp_lo = -128;
  l.clamp_hi = 127;
  l.if_batch_stride = 4 * cdiv(c, 4);
  l.out_batch_stride = 4 * cdiv(m, 4);
  unsigned c4 = cdiv(c, 4), m4 = cdiv(m, 4);
  unsigned size[BZ_RG_COUNT] = {0};
  size[BZ_RG_WEIGHT] = weight_words;
  size[BZ_RG_PARAM] = m4;
  size[BZ_RG_IFMAP] = tile_w * cdiv(c4, 8);
  size[BZ_RG_OUT] = tile_w * cdiv(m4, 8);
  if (flags & BZ_FLAG_RESIDUAL) size[BZ_RG_RESID] = size[BZ_RG_OUT];
  if (cdiv(c4 / ce, rows) > 1)
    size[BZ_RG_PSUM0] = size[BZ_RG_PSUM1] = cols * cdiv(tile_w * p4, 2);
  static const int order[BZ_RG_COUNT] = {BZ_RG_WEIGHT, BZ_RG_PARAM, BZ_RG_IFMAP, BZ_RG_OUT,
                                         BZ_RG_RESID,  BZ_RG_PSUM0, BZ_RG_PSUM1};
  unsigned next = 0;
  for (int k = 0; k < BZ_RG_COUNT; k++) {
    int i = order[k];
    l.region_base[i] = size[i] ? next : 0;
    l.region_size[i] = size[i];
    next += size[i];
  }
  bz_model_encode(&l, desc);
}

static void test_fc_legality(void) {
  uint32_t d[BZ_DESC_WORDS];
  bz_layer_t l;

  /* 64 to 64, p4 2, ce 2: C4 16, P 8 pairs, MB 8 blocks, Bw 2, resident 128 words */
  fc_descriptor(d, 64, 64, 10, 2, 2, 8, 4, 10, 128, 0);
  expect(bz_model_check_desc(d) == 0, "FC resident legal", bz_model_check_desc(d), 0);
  bz_model_decode(d, &l);
  l.tile_h = 2;
  bz_model_encode(&l, d);
  expect(bz_model_check_desc(d) == BZ_ILL_FOLD, "FC tile_h 2", bz_model_check_desc(d), BZ_ILL_FOLD);

  /* cols p4 not a multiple of 8 with several horizontal passes, then a single pass */
  fc_descriptor(d, 64, 64, 10, 2, 2, 8, 3, 10, 128, 0);
  expect(bz_model_check_desc(d) == BZ_ILL_FOLD, "FC cols p4 of 6", bz_model_check_desc(d),
         BZ_ILL_FOLD);
  fc_descriptor(d, 64, 64, 10, 2, 2, 8, 8, 10, 128, 0);
  expect(bz_model_check_desc(d) == 0, "FC one horizontal pass", bz_model_check_desc(d), 0);
  fc_descriptor(d, 64, 40, 10, 3, 2, 8, 4, 10, 4 * 8 * 3, 0);
  expect(bz_model_check_desc(d) == 0, "FC MB 4 in 4 columns of p4 3", bz_model_check_desc(d), 0);
  fc_descriptor(d, 64, 64, 10, 3, 2, 8, 4, 10, 6 * 8 * 3, 0);
  expect(bz_model_check_desc(d) == BZ_ILL_FOLD, "FC MB 6 in 4 columns of p4 3",
         bz_model_check_desc(d), BZ_ILL_FOLD);

  /* Batched products, B1 at its limit, strides only with FC */
  fc_descriptor(d, 64, 64, 10, 2, 2, 8, 4, 10, 128, 0);
  d[8] |= 0xfffu << 16;
  d[29] = 0x1000;
  d[30] = 0x2000;
  d[31] = 0x3000;
  expect(bz_model_check_desc(d) == 0, "FC 4096 products", bz_model_check_desc(d), 0);
  d[0] = (d[0] & ~0xffu) | BZ_OP_CONV;
  expect(bz_model_check_desc(d) == BZ_ILL_RESERVED, "CONV with matrix strides",
         bz_model_check_desc(d), BZ_ILL_RESERVED);

  /* Streamed ring: 64 to 64 with p4 2, ce 2, 8 rows and 4 columns has
     passes of 4 blocks of 8 rows of 2 words, 64 words, so 3 slots */
  fc_descriptor(d, 64, 64, 10, 2, 2, 8, 4, 10, 768, BZ_FLAG_WSTREAM);
  expect(bz_model_check_desc(d) == 0, "FC ring of 3", bz_model_check_desc(d), 0);
  fc_descriptor(d, 64, 64, 10, 2, 2, 8, 4, 10, 512, BZ_FLAG_WSTREAM);
  expect(bz_model_check_desc(d) == BZ_ILL_REGION, "FC ring of 2", bz_model_check_desc(d),
         BZ_ILL_REGION);
  fc_descriptor(d, 64, 64, 10, 2, 2, 8, 4, 10, 800, BZ_FLAG_WSTREAM);
  expect(bz_model_check_desc(d) == BZ_ILL_REGION, "FC ring of part of a bank",
         bz_model_check_desc(d), BZ_ILL_REGION);
  fc_descriptor(d, 64, 64, 10, 2, 2, 8, 4, 10, 768, BZ_FLAG_WSTREAM);
  bz_model_decode(d, &l);
  for (int i = 0; i < BZ_RG_COUNT; i++)
    if (l.region_size[i]) l.region_base[i] += 16;
  bz_model_encode(&l, d);
  expect(bz_model_check_desc(d) == BZ_ILL_REGION, "FC ring off a bank boundary",
         bz_model_check_desc(d), BZ_ILL_REGION);

  /* Case D1 on three slots: 1024 channels with p4 4 and ce 8 give 32 pairs
   and Bw 16, and with every block in one horizontal pass a pass is MB rows
   16 words. MB 2 on 16 rows (512 words, two slots plus one) is the largest
   pass that three slots accept, and MB 3 on 11 rows (528 words) is the
   smallest that they refuse. */
  fc_descriptor(d, 1024, 32, 4, 4, 8, 16, 2, 4, 768, BZ_FLAG_WSTREAM);
  expect(bz_model_check_desc(d) == 0, "D1 largest pass on 3 slots", bz_model_check_desc(d), 0);
  fc_descriptor(d, 1024, 48, 4, 4, 8, 11, 3, 4, 768, BZ_FLAG_WSTREAM);
  expect(bz_model_check_desc(d) == BZ_ILL_REGION, "D1 first refused pass on 3 slots",
         bz_model_check_desc(d), BZ_ILL_REGION);
  fc_descriptor(d, 1024, 48, 4, 4, 8, 11, 3, 4, 1024, BZ_FLAG_WSTREAM);
  expect(bz_model_check_desc(d) == 0, "D1 that pass on 4 slots", bz_model_check_desc(d), 0);

  /* The same limit at full size: 512 to 256 with p4 4, ce 8 and 16 by 16
     has passes of 4,096 words, so 17 slots pass and 16 do not */
  fc_descriptor(d, 512, 256, 4, 4, 8, 16, 16, 4, 17 * 256, BZ_FLAG_WSTREAM);
  expect(bz_model_check_desc(d) == 0, "D1 full-size pass on 17 slots", bz_model_check_desc(d), 0);
  fc_descriptor(d, 512, 256, 4, 4, 8, 16, 16, 4, 16 * 256, BZ_FLAG_WSTREAM);
  expect(bz_model_check_desc(d) == BZ_ILL_REGION, "D1 full-size pass on 16 slots",
         bz_model_check_desc(d), BZ_ILL_REGION);

  /* WSTREAM and B1 are FC fields */
  fc_descriptor(d, 64, 64, 10, 2, 2, 8, 4, 10, 768, BZ_FLAG_WSTREAM);
  d[0] = (d[0] & ~0xffu) | BZ_OP_CONV;
  expect(bz_model_check_desc(d) == BZ_ILL_DIM, "CONV with WSTREAM", bz_model_check_desc(d),
         BZ_ILL_DIM);
}

/* LEGALITY */

static void test_legality(void) {
  uint32_t base[BZ_DESC_WORDS] = {0}, d[BZ_DESC_WORDS];
  bz_model_config(16, 16, 32);
  base[16] = 4 * 10;
  base[17] = 4 * 100;
  base[19] = 4 * 10;
  base[20] = 4 * 100;
  int mapped = bz_model_map_conv(12, 10, 10, 10, 3, 3, 1, 1, 1, 1, 1, 0, base);
  expect(mapped == 0, "map for legality", mapped, 0);
  expect(bz_model_check_desc(base) == 0, "mapped legal", bz_model_check_desc(base), 0);

#define BREAK(word, value, rule)                                    \
  do {                                                              \
    memcpy(d, base, sizeof(d));                                     \
    d[word] = (value);                                              \
    int got = bz_model_check_desc(d);                               \
    expect(got == (rule), "rule " #rule " word " #word, got, rule); \
  } while (0)

  BREAK(0, (base[0] & ~0xffu) | 0x04, BZ_ILL_OPCODE);
  BREAK(0, base[0] | 0x100, BZ_ILL_RESERVED);
  BREAK(0, base[0] | (1u << 22), BZ_ILL_RESERVED);
  BREAK(31, 1, BZ_ILL_RESERVED);
  BREAK(6, base[6] | 0x8, BZ_ILL_RESERVED);
  BREAK(8, base[8] | 0x10000000u, BZ_ILL_RESERVED);
  BREAK(8, base[8] | 0x10000, BZ_ILL_DIM);
  BREAK(29, 64, BZ_ILL_RESERVED);
  BREAK(30, 64, BZ_ILL_RESERVED);
  BREAK(1, (base[1] & 0xffff0000u) | 0, BZ_ILL_DIM);
  BREAK(1, (base[1] & 0xffffu) | 4097u << 16, BZ_ILL_DIM);
  BREAK(2, (base[2] & 0xffffu) | 2049u << 16, BZ_ILL_DIM);
  BREAK(4, (base[4] & ~0x000f0000u) | 12u << 16, BZ_ILL_DIM);
  BREAK(4, (base[4] & ~0x07000000u) | 5u << 24, BZ_ILL_DIM);
  BREAK(4, (base[4] & ~0xffffu) | 2, BZ_ILL_DIM);
  BREAK(5, (base[5] & ~0xfu) | 3, BZ_ILL_DIM);
  BREAK(0, base[0] | BZ_FLAG_POOL, BZ_ILL_DIM);
  BREAK(0, base[0] | BZ_FLAG_WSTREAM, BZ_ILL_DIM);
  BREAK(3, base[3] + 1, BZ_ILL_SHAPE);
  BREAK(3, base[3] + (1u << 16), BZ_ILL_SHAPE);
  BREAK(6, base[6] & ~0x7u, BZ_ILL_FOLD);
  BREAK(6, (base[6] & ~0xf0u) | 2u << 4, BZ_ILL_FOLD);
  BREAK(6, (base[6] & ~0x1f00u) | 17u << 8, BZ_ILL_FOLD);
  BREAK(6, (base[6] & ~0x1f0000u), BZ_ILL_FOLD);
  BREAK(7, (base[7] & ~0xffffu) | 11, BZ_ILL_FOLD);
  BREAK(7, (base[7] & 0xffffu) | 9u << 16, BZ_ILL_FOLD);
  BREAK(22, (base[22] & 0xffffu) | 1u << 16, BZ_ILL_REGION);
  BREAK(22, (base[22] & 0xffff0000u) | 8190, BZ_ILL_REGION);
  BREAK(23, base[22], BZ_ILL_OVERLAP);

  /* FIFO rule: S = 9 with ce = 2 needs 2 x 8 + 4 entries */
  uint32_t spad[BZ_DESC_WORDS] = {0};
  int mapped_spad = bz_model_map_conv(16, 4, 9, 9, 1, 9, 1, 0, 0, 0, 0, 0, spad);
  expect(mapped_spad == 0, "map S=9", mapped_spad, 0);
  memcpy(d, spad, sizeof(d));
  d[6] = (d[6] & ~0xf0u) | 2u << 4;
  expect(bz_model_check_desc(d) == BZ_ILL_SPAD, "SPAD fifo", bz_model_check_desc(d), BZ_ILL_SPAD);

  /* ce must be a power of two, so a position never straddles a 4-entry part */
  d[6] = (d[6] & ~0xf0u) | 1u << 4;
  d[1] = (d[1] & ~0xffffu) | 12;
  d[6] = (d[6] & ~0xf0u) | 3u << 4;
  expect(bz_model_check_desc(d) == BZ_ILL_FOLD, "FOLD ce 3", bz_model_check_desc(d), BZ_ILL_FOLD);

  /* Order: an opcode fault hides a reserved fault, and a DIM fault hides FOLD */
  memcpy(d, base, sizeof(d));
  d[0] = (d[0] & ~0xffu) | 0x07;
  d[30] = 5;
  expect(bz_model_check_desc(d) == BZ_ILL_OPCODE, "order opcode", bz_model_check_desc(d),
         BZ_ILL_OPCODE);
  memcpy(d, base, sizeof(d));
  d[1] = 0;
  d[6] = 0;
  expect(bz_model_check_desc(d) == BZ_ILL_DIM, "order dim", bz_model_check_desc(d), BZ_ILL_DIM);

  /* Opcode-specific rules */
  bz_layer_t l;
  bz_model_decode(base, &l);
  l.opcode = BZ_OP_DWCONV;
  l.m = l.c;
  l.p4 = 1;
  l.ce = 1;
  l.rows = 3;
  bz_model_encode(&l, d);
  int dw_detail = bz_model_check_desc(d);
  expect(dw_detail == 0 || dw_detail == BZ_ILL_REGION, "depthwise base", dw_detail, 0);
  l.m = l.c + 1;
  bz_model_encode(&l, d);
  expect(bz_model_check_desc(d) == BZ_ILL_DIM, "depthwise M != C", bz_model_check_desc(d),
         BZ_ILL_DIM);
  l.m = l.c;
  l.p4 = 2;
  bz_model_encode(&l, d);
  expect(bz_model_check_desc(d) == BZ_ILL_FOLD, "depthwise p4", bz_model_check_desc(d),
         BZ_ILL_FOLD);

  bz_model_decode(base, &l);
  l.opcode = BZ_OP_FC;
  l.h = l.w = l.e = l.f = l.r = l.s = l.u = 1;
  l.pad_top = l.pad_bottom = l.pad_left = l.pad_right = 0;
  l.n = 4;
  l.tile_h = 1;
  l.tile_w = 5;
  bz_model_encode(&l, d);
  expect(bz_model_check_desc(d) == BZ_ILL_FOLD, "FC tile_w above N", bz_model_check_desc(d),
         BZ_ILL_FOLD);
  l.h = 2;
  bz_model_encode(&l, d);
  expect(bz_model_check_desc(d) == BZ_ILL_DIM, "FC not unit", bz_model_check_desc(d), BZ_ILL_DIM);

  /* FC folding, batched products and streamed weights */
  test_fc_legality();

  /* Several vertical passes need both psum buffers */
  bz_model_decode(base, &l);
  if ((l.c + 3) / 4 / l.ce * l.r > l.rows) {
    l.region_size[BZ_RG_PSUM1] = 0;
    bz_model_encode(&l, d);
    expect(bz_model_check_desc(d) == BZ_ILL_REGION, "psum 1 missing", bz_model_check_desc(d),
           BZ_ILL_REGION);
  } else {
    l.rows = 1;
    l.region_base[BZ_RG_PSUM0] = l.region_base[BZ_RG_PSUM1] = 0;
    l.region_size[BZ_RG_PSUM0] = l.region_size[BZ_RG_PSUM1] = 0;
    bz_model_encode(&l, d);
    expect(bz_model_check_desc(d) == BZ_ILL_REGION, "psum regions missing", bz_model_check_desc(d),
           BZ_ILL_REGION);
  }

  /* Pooling: 3x3 stride-2 pad-1 on the 10x10 output, so 5 pooled rows */
  uint32_t pool[BZ_DESC_WORDS];
  memcpy(pool, base, sizeof(pool));
  pool[0] |= BZ_FLAG_POOL;
  pool[5] = (pool[5] & 0xffffu) | 3u << 16 | 2u << 20 | 1u << 22;
  pool[7] = (pool[7] & ~0xffffu) | 2;
  int pool_mapped = bz_model_map_desc(pool);
  expect(pool_mapped == 0, "map pooled", pool_mapped, 0);
  expect(bz_model_check_desc(pool) == 0, "pooled legal", bz_model_check_desc(pool), 0);
  memcpy(base, pool, sizeof(base));
  BREAK(5, (pool[5] & ~0xf0000u) | 4u << 16, BZ_ILL_DIM);
  BREAK(5, (pool[5] & ~0xf0000u) | 1u << 16, BZ_ILL_DIM);
  BREAK(5, pool[5] & ~0x300000u, BZ_ILL_DIM);
  BREAK(5, pool[5] | 0x300000u, BZ_ILL_DIM);
  BREAK(0, pool[0] | BZ_FLAG_RESIDUAL, BZ_ILL_DIM);
  BREAK(7, (pool[7] & ~0xffffu) | 6, BZ_ILL_FOLD);
  BREAK(7, (pool[7] & ~0xffffu) | 5, BZ_ILL_REGION);
  memcpy(d, pool, sizeof(d));
  bz_model_decode(d, &l);
  l.region_size[BZ_RG_OUT] = (l.m + 3) / 4 * (((l.tile_h - 1) * 2 + 3) * ((l.f + 7) / 8) +
                                               l.tile_h * ((5 + 7) / 8)) - 1;
  bz_model_encode(&l, d);
  expect(bz_model_check_desc(d) == BZ_ILL_REGION, "pooled output region", bz_model_check_desc(d),
         BZ_ILL_REGION);
  l.region_size[BZ_RG_OUT]++;
  bz_model_encode(&l, d);
  expect(bz_model_check_desc(d) == 0, "pooled output region exact", bz_model_check_desc(d), 0);

  /* A 1x1 output cannot hold a 3x3 window without padding */
  memset(d, 0, sizeof(d));
  d[0] = BZ_OP_CONV | BZ_FLAG_POOL;
  d[1] = 4 | 4u << 16;
  d[2] = 3 | 3u << 16;
  d[3] = 1 | 1u << 16;
  d[4] = 1 | 3u << 16 | 3u << 20 | 1u << 24;
  d[5] = 3u << 16 | 1u << 20;
  d[6] = 1 | 1u << 4 | 3u << 8 | 1u << 16;
  d[7] = 1 | 1u << 16;
  expect(bz_model_check_desc(d) == BZ_ILL_SHAPE, "pooled window above the output",
         bz_model_check_desc(d), BZ_ILL_SHAPE);

  /* Fences */
  uint32_t fence[BZ_DESC_WORDS] = {0}, record[BZ_RECORD_WORDS];
  fence[0] = BZ_OP_FENCE | BZ_FLAG_IRQ;
  expect(bz_model_check_desc(fence) == 0, "fence legal", bz_model_check_desc(fence), 0);
  fence[0] |= BZ_FLAG_BARRIER;
  expect(bz_model_check_desc(fence) == BZ_ILL_RESERVED, "fence flag", bz_model_check_desc(fence),
         BZ_ILL_RESERVED);
  fence[0] = BZ_OP_FENCE;
  fence[1] = 1;
  int status = bz_model_run_desc(fence, 0x1234, record);
  expect(status == BZ_ST_ILLEGAL, "fence status", status, BZ_ST_ILLEGAL);
  expect(record[0] == (0x1234u | 1u << 16), "illegal record word 0", record[0], 0x1234u | 1u << 16);
  expect(record[1] == (0x0fu | 2u << 8), "illegal record word 1", record[1], 0x0fu | 2u << 8);
}

/* MAPPER */

/* Maps an FC layer with dense strides, returning the mapper's status */
static int map_fc_shape(uint32_t *desc, unsigned c, unsigned m, unsigned n, unsigned products,
                        uint32_t flags, unsigned tile_w) {
  unsigned c4 = cdiv(c, 4), m4 = cdiv(m, 4);
  memset(desc, 0, BZ_DESC_WORDS * sizeof(uint32_t));
  desc[0] = BZ_OP_FC | flags;
  desc[1] = c | m << 16;
  desc[2] = 1 | 1u << 16;
  desc[4] = n | 1u << 16 | 1u << 20 | 1u << 24;
  desc[7] = tile_w << 16;
  desc[8] = 0x7f80 | (products - 1) << 16;
  desc[9] = 0x100000;
  desc[10] = 0x4000000;
  desc[11] = 0x200000;
  desc[12] = 0x2000000;
  desc[13] = 0x3000000;
  desc[18] = 4 * c4;
  desc[21] = 4 * m4;
  desc[29] = products > 1 ? 4 * c4 * n : 0;
  desc[30] = products > 1 ? 32 * 16 * c4 * m4 : 0;
  desc[31] = products > 1 ? 4 * m4 * n : 0;
  return bz_model_map_desc(desc);
}

static void test_fc_mapper(int shapes) {
  uint32_t d[BZ_DESC_WORDS];
  bz_layer_t l;
  bz_model_config(16, 16, 32);

  /* Batch 16, 1024 to 1024: weight-bound, so streamed through a ring of two
     passes plus one slot with the table's p = 8 and ce = 8 */
  expect(map_fc_shape(d, 1024, 1024, 16, 1, 0, 0) == 0, "map FC batch 16", 1, 0);
  bz_model_decode(d, &l);
  expect(bz_model_check_desc(d) == 0, "FC batch 16 legal", bz_model_check_desc(d), 0);
  expect((l.flags & BZ_FLAG_WSTREAM) && l.p4 == 2 && l.ce == 8 && l.rows == 16 && l.cols == 16 &&
             l.tile_w == 16,
         "FC batch 16 folding", (long long)(l.p4 * 1000 + l.ce * 100 + l.rows),
         2000 + 800 + 16);
  expect(l.region_size[BZ_RG_WEIGHT] == 17 * 256, "FC batch 16 ring of 17 slots",
         l.region_size[BZ_RG_WEIGHT], 17 * 256);

  /* Weight-bound: 32,768 beats of weights against 16 passes of 16 x 64 cycles */
  unsigned long long batch16[BZ_CNT_COUNT];
  bz_model_predict(d, batch16);
  unsigned long long weight_bytes = batch16[BZ_CNT_DRAM_RD] - 128 - 32 * 256 - 16 * 1024;
  expect(weight_bytes == 32768ull * 32, "FC batch 16 weight beats", (long long)weight_bytes / 32,
         32768);
  expect(batch16[BZ_CNT_MACS] == 1024ull * 1024 * 16, "FC batch 16 MACS",
         (long long)batch16[BZ_CNT_MACS], 1024ll * 1024 * 16);
  printf("  FC 1024 to 1024 batch 16: p4 %u ce %u rows %u cols %u tile_w %u, %u-slot ring, "
         "%llu cycles estimated\n",
         l.p4, l.ce, l.rows, l.cols, l.tile_w, l.region_size[BZ_RG_WEIGHT] / 256,
         bz_model_cycles(d));

  /* Batch 256, 512 to 512: the 8,192 words of weights fill the buffer, so
     they stream, and the positions need width tiles */
  expect(map_fc_shape(d, 512, 512, 256, 1, 0, 0) == 0, "map FC batch 256", 1, 0);
  bz_model_decode(d, &l);
  expect(bz_model_check_desc(d) == 0, "FC batch 256 legal", bz_model_check_desc(d), 0);
  expect((l.flags & BZ_FLAG_WSTREAM) && l.tile_w < 256, "FC batch 256 streamed in width tiles",
         l.tile_w, 255);
  printf("  FC 512 to 512 batch 256: p4 %u ce %u rows %u cols %u tile_w %u, %u-slot ring, "
         "%llu cycles estimated\n",
         l.p4, l.ce, l.rows, l.cols, l.tile_w, l.region_size[BZ_RG_WEIGHT] / 256,
         bz_model_cycles(d));
  expect(bz_model_cycles(d) <= 81920, "FC batch 256 estimate within the target",
         (long long)bz_model_cycles(d), 81920);

  /* The architecture's folding of that layer (p = 8, ce = 8, 16 pairs in
     one vertical pass, 64 jobs in 4 horizontal passes) with tiles of 64
     positions, single buffers and a ring of one pass plus one slot */
  fc_descriptor(d, 512, 512, 256, 2, 8, 16, 16, 64, 9 * 256, BZ_FLAG_WSTREAM);
  expect(bz_model_check_desc(d) == 0, "table folding of FC batch 256 legal",
         bz_model_check_desc(d), 0);

  /* Its 65,536 ideal cycles are 512 x 512 x 256 MACs at 1,024 per cycle, and
     its four tiles each fetch the 256 KiB of weights once */
  unsigned long long counts[BZ_CNT_COUNT];
  bz_model_predict(d, counts);
  expect(counts[BZ_CNT_MACS] == 512ull * 512 * 256, "table folding MACS",
         (long long)counts[BZ_CNT_MACS], 512ll * 512 * 256);
  unsigned long long reads = 128 + 32 * 128 + 4 * 262144ull + 256ull * 512;
  expect(counts[BZ_CNT_DRAM_RD] == reads, "table folding DRAM_RD",
         (long long)counts[BZ_CNT_DRAM_RD], (long long)reads);

  /* Batch 256, 1024 to 1024 needs width tiles and streamed weights */
  expect(map_fc_shape(d, 1024, 1024, 256, 1, 0, 0) == 0, "map FC 1024 batch 256", 1, 0);
  bz_model_decode(d, &l);
  expect(bz_model_check_desc(d) == 0, "FC 1024 batch 256 legal", bz_model_check_desc(d), 0);
  expect((l.flags & BZ_FLAG_WSTREAM) && l.tile_w < 256, "FC 1024 batch 256 width tiles", l.tile_w,
         255);
  printf("  FC 1024 to 1024 batch 256: p4 %u ce %u rows %u cols %u tile_w %u, %u-slot ring\n",
         l.p4, l.ce, l.rows, l.cols, l.tile_w, l.region_size[BZ_RG_WEIGHT] / 256);

  /* Random layers on both builds: legal, preset tile_w and WSTREAM kept,
     weights resident when they fit a quarter of the buffer */
  static const int configs[2][3] = {{16, 16, 32}, {4, 4, 4}};
  int mapped = 0, streamed = 0;
  for (int cfg = 0; cfg < 2; cfg++) {
    bz_model_config(configs[cfg][0], configs[cfg][1], configs[cfg][2]);
    for (int i = 0; i < shapes; i++) {
      unsigned c = (unsigned)rng_range(1, 300), m = (unsigned)rng_range(1, 300);
      unsigned n = (unsigned)rng_range(1, 40), products = (unsigned)rng_range(1, 3);
      uint32_t flags = (rng_range(0, 2) ? 0 : BZ_FLAG_W4) | (rng_range(0, 2) ? 0 : BZ_FLAG_RESIDUAL);
      bool force = rng_range(0, 3) == 0;
      unsigned preset = rng_range(0, 3) == 0 ? (unsigned)rng_range(1, (int)n) : 0;
      if (map_fc_shape(d, c, m, n, products, flags | (force ? BZ_FLAG_WSTREAM : 0), preset)) continue;
      mapped++;
      bz_model_decode(d, &l);
      streamed += (l.flags & BZ_FLAG_WSTREAM) != 0;
      expect(bz_model_check_desc(d) == 0, "FC mapping legal", bz_model_check_desc(d), 0);
      expect(!preset || l.tile_w == preset, "FC preset tile_w kept", l.tile_w, preset);
      expect(!force || (l.flags & BZ_FLAG_WSTREAM), "FC WSTREAM kept", 0, 1);
      unsigned resident = cdiv(cdiv(m, 4), l.p4) * (cdiv(c, 4) / l.ce) *
                          cdiv(4 * l.p4 * l.ce * ((flags & BZ_FLAG_W4) ? 2 : 4), 32);
      bool small = resident * 4 <= 256u * (unsigned)configs[cfg][2];
      expect(force || !small || !(l.flags & BZ_FLAG_WSTREAM), "FC resident when small", resident,
             0);
    }
  }
  bz_model_config(16, 16, 32);
  printf("  FC mapper: %d random layers mapped, %d streamed\n", mapped, streamed);
  expect(mapped > shapes && streamed > shapes / 4, "FC mapper coverage", mapped, shapes);
}


/* Compute cycles of a convolution folding: every pass takes F T cycles plus
   twenty for the pass change. */
static void test_mapper(int shapes) {
  static const int configs[2][3] = {{16, 16, 32}, {4, 4, 4}};
  int mapped = 0, refused = 0, tried = 0;

  /* The conv target takes the planned mapping: p = 16, ce = 1, 48 pairs in
     3 vertical passes, 112 jobs in 7 horizontal, 28,224 ideal cycles. */
  uint32_t target[BZ_DESC_WORDS] = {0};
  bz_layer_t planned;
  bz_model_config(16, 16, 32);
  target[16] = 4 * 28;
  target[17] = 4 * 28 * 28;
  target[19] = 4 * 28;
  target[20] = 4 * 28 * 28;
  int target_mapped = bz_model_map_conv(64, 64, 28, 28, 3, 3, 1, 1, 1, 1, 1, 0, target);
  expect(target_mapped == 0, "conv target mapped", target_mapped, 0);
  bz_model_decode(target, &planned);
  expect(planned.p4 == 4 && planned.ce == 1, "conv target p4 and ce",
         (long long)(planned.p4 * 10 + planned.ce), 41);
  unsigned long long ideal = (unsigned long long)planned.f * planned.p4 * 3 * planned.ce * 4 *
                             cdiv(48, planned.rows) * cdiv(28 * cdiv(16, planned.p4), planned.cols);
  expect(ideal == 28224, "conv target ideal cycles", (long long)ideal, 28224);
  for (int cfg = 0; cfg < 2; cfg++) {
    bz_model_config(configs[cfg][0], configs[cfg][1], configs[cfg][2]);
    for (int i = 0; i < shapes; i++) {
      uint32_t desc[BZ_DESC_WORDS] = {0};
      int c = rng_range(1, 40), m = rng_range(1, 40);
      int k = rng_range(1, 5), u = rng_range(1, 2);
      int h = rng_range(k, 30), w = rng_range(k, 30);
      int pad = k > 1 ? rng_range(0, 1) : 0;
      int flags =
          (rng_range(0, 3) == 0 ? BZ_FLAG_W4 : 0) | (rng_range(0, 3) == 0 ? BZ_FLAG_RESIDUAL : 0);
      int e = (h + 2 * pad - k) / u + 1, f = (w + 2 * pad - k) / u + 1;
      desc[16] = 4u * (unsigned)w;
      desc[17] = 4u * (unsigned)(w * h);
      desc[19] = 4u * (unsigned)f;
      desc[20] = 4u * (unsigned)(f * e);
      if (bz_model_map_conv(c, m, h, w, k, k, u, pad, pad, pad, pad, flags, desc)) {
        refused++;
        continue;
      }
      mapped++;
      expect(bz_model_check_desc(desc) == 0, "mapped folding legal", bz_model_check_desc(desc), 0);
      double best = bz_model_cost(desc);

      /* No folding of the search space that is as fast is cheaper */
      bz_layer_t l;
      bz_model_decode(desc, &l);
      for (int trial = 0; trial < 200; trial++) {
        /* Neighbours of the choice, one or two fields changed */
        bz_layer_t alt = l;
        for (int change = rng_range(1, 2); change > 0; change--) switch (rng_range(0, 4)) {
            case 0:
              alt.p4 = (unsigned)rng_range(1, 4);
              break;
            case 1:
              alt.ce = (unsigned)rng_range(1, 8);
              break;
            case 2:
              alt.rows = (unsigned)rng_range(1, configs[cfg][0]);
              break;
            case 3:
              alt.cols = (unsigned)rng_range(1, configs[cfg][1]);
              break;
            default:
              alt.tile_h = cdiv(l.e, (unsigned)rng_range(1, (int)l.e));
              break;
          }
        unsigned alt_last = l.e % alt.tile_h ? l.e % alt.tile_h : alt.tile_h;
        if (alt.cols > alt_last || alt.p4 > cdiv(l.m, 4)) continue;
        case_t k;
        memset(&k, 0, sizeof(k));
        k.opcode = BZ_OP_CONV;
        k.w4 = alt.flags & BZ_FLAG_W4;
        k.residual = alt.flags & BZ_FLAG_RESIDUAL;
        k.c = alt.c;
        k.m = alt.m;
        k.h = alt.h;
        k.w = alt.w;
        k.n = 1;
        k.r = alt.r;
        k.s = alt.s;
        k.u = alt.u;
        k.pl = alt.pad_left;
        k.p4 = alt.p4;
        k.ce = alt.ce;
        k.rows = alt.rows;
        k.cols = alt.cols;
        k.tile_h = alt.tile_h;
        k.tile_w = alt.tile_w;
        if (cdiv(k.c, 4) % k.ce) continue;
        place_glb(&k, &alt);
        uint32_t alt_desc[BZ_DESC_WORDS];
        bz_model_encode(&alt, alt_desc);
        double cost = bz_model_cost(alt_desc);
        if (cost < 0) continue; /* illegal, or its regions do not fit */
        if (bz_model_cycles(alt_desc) > bz_model_cycles(desc)) continue;
        tried++;
        if (best > cost)
          printf(
              "  beaten: C %u M %u H %u W %u R %u U %u pad %u w4 %d | p4 %u ce %u rows %u "
              "cols %u th %u | p4 %u ce %u rows %u cols %u th %u\n",
              l.c, l.m, l.h, l.w, l.r, l.u, l.pad_top, (l.flags & BZ_FLAG_W4) != 0, l.p4, l.ce,
              l.rows, l.cols, l.tile_h, alt.p4, alt.ce, alt.rows, alt.cols, alt.tile_h);
        expect(best <= cost, "mapper not beaten", (long long)best, (long long)cost);
      }
    }
  }
  /* Depthwise and pooled layers through the descriptor mapper, and a
     preset tile height that must be kept */
  int other_mapped = 0;
  for (int cfg = 0; cfg < 2; cfg++) {
    bz_model_config(configs[cfg][0], configs[cfg][1], configs[cfg][2]);
    for (int i = 0; i < shapes; i++) {
      uint32_t desc[BZ_DESC_WORDS] = {0};
      bool dw = i % 2;
      int c = rng_range(1, 40), k = rng_range(1, 7), u = rng_range(1, 4);
      int h = rng_range(k, 24), w = rng_range(k, 24);
      int pad = rng_range(0, k - 1 < 3 ? k - 1 : 3);
      int window = rng_range(2, 3), stride = rng_range(1, 2), pool_pad = rng_range(0, 1);
      int e = (h + 2 * pad - k) / u + 1, f = (w + 2 * pad - k) / u + 1;
      if (e + 2 * pool_pad < window || f + 2 * pool_pad < window) continue;
      int pooled_h = (e + 2 * pool_pad - window) / stride + 1;
      desc[0] = (dw ? BZ_OP_DWCONV : BZ_OP_CONV) | BZ_FLAG_POOL;
      desc[1] = (unsigned)c | (unsigned)(dw ? c : rng_range(1, 40)) << 16;
      desc[2] = (unsigned)h | (unsigned)w << 16;
      desc[4] = 1u | (unsigned)k << 16 | (unsigned)k << 20 | (unsigned)u << 24;
      desc[5] = (unsigned)(pad * 0x1111) | (unsigned)window << 16 | (unsigned)stride << 20 |
                (unsigned)pool_pad << 22 | (unsigned)rng_range(0, 1) << 23;
      unsigned preset = (unsigned)rng_range(0, pooled_h);
      desc[7] = preset;
      desc[16] = 4u * (unsigned)w;
      desc[17] = 4u * (unsigned)(w * h);
      desc[19] = 4u * (unsigned)f;
      desc[20] = 4u * (unsigned)(f * e);
      if (bz_model_map_desc(desc)) continue;
      other_mapped++;
      expect(bz_model_check_desc(desc) == 0, "pooled mapping legal", bz_model_check_desc(desc), 0);
      bz_layer_t l;
      bz_model_decode(desc, &l);
      expect(!preset || l.tile_h == preset, "preset tile height kept", l.tile_h, preset);
      expect(l.opcode == (dw ? BZ_OP_DWCONV : BZ_OP_CONV), "opcode kept", l.opcode,
             dw ? BZ_OP_DWCONV : BZ_OP_CONV);
    }
  }
  expect(other_mapped > shapes, "depthwise and pooled coverage", other_mapped, shapes);

  bz_model_config(16, 16, 32);
  printf("  mapper: %d shapes mapped, %d refused, %d alternatives as fast compared, "
         "%d depthwise or pooled mapped\n",
         mapped, refused, tried, other_mapped);
  expect(tried > 100, "alternatives compared", tried, 100);
  expect(mapped > shapes, "mapper coverage", mapped, shapes);
}

int main(int argc, char **argv) {
  int layers = 400;
  int shapes = 40;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+layers=", 8))
      layers = atoi(argv[i] + 8);
    else if (!strncmp(argv[i], "+shapes=", 8))
      shapes = atoi(argv[i] + 8);
  bz_model_config(16, 16, 32);
  printf("requantization\n");
  test_requant();
  printf("layers\n");
  test_layers(layers);
  printf("DRAM beats\n");
  test_dram();
  printf("on-chip counters\n");
  test_onchip();
  test_counts(layers);
  printf("fully connected and batched layers\n");
  test_fc(layers / 2);
  printf("legality\n");
  test_legality();
  printf("mapper\n");
  test_mapper(shapes);
  test_fc_mapper(shapes);
  if (failures) {
    printf("FAIL bz_model self-test: %d of %d checks failed\n", failures, checks);
    return 1;
  }
  printf("PASS bz_model self-test: %d checks\n", checks);
  return 0;
}
