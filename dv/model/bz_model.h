#ifndef BZ_MODEL_H
#define BZ_MODEL_H

#include <stddef.h>
#include <stdint.h>

#include "bz_model_dpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* DESCRIPTOR AND RECORD */
#define BZ_DESC_WORDS 32
#define BZ_RECORD_WORDS 8

enum bz_opcode { BZ_OP_CONV = 0x01, BZ_OP_DWCONV = 0x02, BZ_OP_FC = 0x03, BZ_OP_FENCE = 0x0f };

enum bz_flag {
  BZ_FLAG_IRQ = 1u << 16,
  BZ_FLAG_BARRIER = 1u << 17,
  BZ_FLAG_W4 = 1u << 18,
  BZ_FLAG_RESIDUAL = 1u << 19,
  BZ_FLAG_POOL = 1u << 20,
  BZ_FLAG_WSTREAM = 1u << 21
};

enum bz_status { BZ_ST_OK = 0, BZ_ST_ILLEGAL = 1, BZ_ST_READ_ERROR = 2, BZ_ST_WRITE_ERROR = 3 };

enum bz_detail {
  BZ_ILL_NONE = 0,
  BZ_ILL_OPCODE = 1,
  BZ_ILL_RESERVED = 2,
  BZ_ILL_DIM = 3,
  BZ_ILL_SHAPE = 4,
  BZ_ILL_FOLD = 5,
  BZ_ILL_SPAD = 6,
  BZ_ILL_REGION = 7,
  BZ_ILL_OVERLAP = 8
};

enum bz_region {
  BZ_RG_IFMAP = 0,
  BZ_RG_WEIGHT,
  BZ_RG_PSUM0,
  BZ_RG_PSUM1,
  BZ_RG_PARAM,
  BZ_RG_RESID,
  BZ_RG_OUT,
  BZ_RG_COUNT
};

/* COUNTERS */
enum bz_counter {
  BZ_CNT_CYCLES = 0,
  BZ_CNT_DRAM_RD,
  BZ_CNT_DRAM_WR,
  BZ_CNT_GLB,
  BZ_CNT_ARRAY,
  BZ_CNT_RF,
  BZ_CNT_MACS,
  BZ_CNT_STALL_AXI,
  BZ_CNT_STALL_GLB,
  BZ_CNT_STALL_PE,
  BZ_CNT_COUNT
};

/* Decoded descriptor, one field per descriptor field. */
typedef struct {
  unsigned opcode;
  uint32_t flags; /* word 0 bits [31:16] in place */
  unsigned c, m, h, w, e, f, n, r, s, u;
  unsigned pad_top, pad_bottom, pad_left, pad_right;
  unsigned pool_window, pool_stride, pool_pad, pool_avg;
  unsigned p4, ce, rows, cols, tile_h, tile_w;
  int clamp_lo, clamp_hi;
  unsigned b1; /* products of a batched FC minus one */
  uint64_t ifmap_addr, weight_addr, param_addr, resid_addr, out_addr;
  uint32_t if_row_stride, if_group_stride, if_batch_stride;
  uint32_t out_row_stride, out_group_stride, out_batch_stride;
  uint32_t if_mat_stride, weight_mat_stride, out_mat_stride;
  unsigned region_base[BZ_RG_COUNT];
  unsigned region_size[BZ_RG_COUNT];
} bz_layer_t;

/* Layer shape handed to the mapper. An opcode of zero is CONV, and a tile
   size of zero is left to the mapper. */
typedef struct {
  unsigned c, m, h, w, r, s, u;
  unsigned pad_top, pad_bottom, pad_left, pad_right;
  uint32_t flags;
  unsigned opcode, n;
  unsigned pool_window, pool_stride, pool_pad, pool_avg;
  unsigned tile_h, tile_w;
} bz_shape_t;

/* C-only entry points; the DPI set is in bz_model_dpi.h */
void bz_model_mem_write_block(uint64_t addr, const uint8_t *src, size_t len);
void bz_model_mem_read_block(uint64_t addr, uint8_t *dst, size_t len);
void bz_model_decode(const uint32_t *desc, bz_layer_t *layer);
void bz_model_encode(const bz_layer_t *layer, uint32_t *desc);
int bz_model_map(const bz_shape_t *shape, uint32_t *desc);
double bz_model_cost(const uint32_t *desc);

#ifdef __cplusplus
}
#endif

#endif
