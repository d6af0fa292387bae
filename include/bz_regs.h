#ifndef BZ_REGS_H
#define BZ_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define BZ_REG_ID            0x000u
#define BZ_REG_CONFIG        0x004u
#define BZ_REG_CTRL          0x008u
#define BZ_REG_STATUS        0x00Cu
#define BZ_REG_RING_BASE_LO  0x010u
#define BZ_REG_RING_BASE_HI  0x014u
#define BZ_REG_RING_SIZE     0x018u
#define BZ_REG_RING_TAIL     0x01Cu
#define BZ_REG_RING_HEAD     0x020u
#define BZ_REG_REC_BASE_LO   0x024u
#define BZ_REG_REC_BASE_HI   0x028u
#define BZ_REG_IRQ_STATUS    0x030u
#define BZ_REG_IRQ_ENABLE    0x034u
#define BZ_REG_ERR_INFO      0x040u
#define BZ_REG_ERR_INDEX     0x044u
#define BZ_REG_ERR_ADDR_LO   0x048u
#define BZ_REG_ERR_ADDR_HI   0x04Cu
#define BZ_REG_CNT_LO(i)     (0x100u + 8u * (uint32_t)(i))
#define BZ_REG_CNT_HI(i)     (0x104u + 8u * (uint32_t)(i))

#define BZ_ID_VALUE          0x425A0100u

/* CONFIG */
#define BZ_CONFIG_ARRAY_ROWS(v)  (((v) >> 0) & 0xFFu)
#define BZ_CONFIG_ARRAY_COLS(v)  (((v) >> 8) & 0xFFu)
#define BZ_CONFIG_GLB_BANKS(v)   (((v) >> 16) & 0xFFu)
#define BZ_CONFIG_PPU_LANES(v)   (((v) >> 24) & 0xFFu)

/* CTRL */
#define BZ_CTRL_ENABLE       (1u << 0)
#define BZ_CTRL_ABORT        (1u << 1)
#define BZ_CTRL_RESUME       (1u << 2)
#define BZ_CTRL_CNT_CLEAR    (1u << 3)

/* STATUS */
#define BZ_STATUS_BUSY       (1u << 0)
#define BZ_STATUS_HALTED     (1u << 1)
#define BZ_STATUS_ABORTING   (1u << 2)

/* RING AND RECORD BASES */
#define BZ_RING_BASE_LO_MASK 0xFFFFFF80u
#define BZ_REC_BASE_LO_MASK  0xFFFFFFE0u
#define BZ_ADDR_HI_MASK      0xFFu
#define BZ_RING_SIZE_MASK    0x1Fu
#define BZ_RING_SIZE_MIN     1u
#define BZ_RING_SIZE_MAX     15u
#define BZ_RING_INDEX_MASK   0xFFFFu

/* IRQ_STATUS AND IRQ_ENABLE */
#define BZ_IRQ_DONE          (1u << 0)
#define BZ_IRQ_ERROR         (1u << 1)
#define BZ_IRQ_ABORT_DONE    (1u << 2)

/* ERR_INFO */
#define BZ_ERR_INFO_STATUS(v)  (((v) >> 0) & 0xFFu)
#define BZ_ERR_INFO_DETAIL(v)  (((v) >> 8) & 0xFFu)
#define BZ_ERR_INFO_RESP(v)    (((v) >> 16) & 0x3u)

/* COUNTERS */
enum bz_counter {
  BZ_CNT_CYCLES = 0,
  BZ_CNT_DRAM_RD = 1,
  BZ_CNT_DRAM_WR = 2,
  BZ_CNT_GLB = 3,
  BZ_CNT_ARRAY = 4,
  BZ_CNT_RF = 5,
  BZ_CNT_MACS = 6,
  BZ_CNT_STALL_AXI = 7,
  BZ_CNT_STALL_GLB = 8,
  BZ_CNT_STALL_PE = 9,
  BZ_NUM_COUNTERS = 10
};

/* DESCRIPTOR */
#define BZ_DESC_BYTES        128u
#define BZ_DESC_WORDS        32u

struct bz_desc {
  uint32_t w[BZ_DESC_WORDS];
};

#define BZ_OP_CONV           0x01u
#define BZ_OP_DWCONV         0x02u
#define BZ_OP_FC             0x03u
#define BZ_OP_FENCE          0x0Fu

/* Word 0 */
#define BZ_DESC_OPCODE(op)       ((uint32_t)(op) & 0xFFu)
#define BZ_DESC_FLAG_IRQ         (1u << 16)
#define BZ_DESC_FLAG_BARRIER     (1u << 17)
#define BZ_DESC_FLAG_W4          (1u << 18)
#define BZ_DESC_FLAG_RESIDUAL    (1u << 19)
#define BZ_DESC_FLAG_POOL        (1u << 20)
#define BZ_DESC_FLAG_WSTREAM     (1u << 21)

/* Two 16-bit fields in one word, low field first (words 1, 2, 3, 7, 22 to 28) */
#define BZ_DESC_PAIR(low, high)  (((uint32_t)(low) & 0xFFFFu) | ((uint32_t)(high) << 16))

/* Word 1 C, M; word 2 H, W; word 3 E, F; word 7 tile_h, tile_w */
#define BZ_DESC_W_CM         1u
#define BZ_DESC_W_HW         2u
#define BZ_DESC_W_EF         3u
#define BZ_DESC_W_TILE       7u

/* Word 4 */
#define BZ_DESC_W_NRSU       4u
#define BZ_DESC_NRSU(n, r, s, u) \
  (((uint32_t)(n) & 0xFFFFu) | (((uint32_t)(r) & 0xFu) << 16) | (((uint32_t)(s) & 0xFu) << 20) | \
   (((uint32_t)(u) & 0x7u) << 24))

/* Word 5 */
#define BZ_DESC_W_PAD        5u
#define BZ_DESC_PAD(top, bottom, left, right) \
  (((uint32_t)(top) & 0xFu) | (((uint32_t)(bottom) & 0xFu) << 4) | \
   (((uint32_t)(left) & 0xFu) << 8) | (((uint32_t)(right) & 0xFu) << 12))
#define BZ_DESC_POOL(window, stride, pad, avg) \
  ((((uint32_t)(window) & 0xFu) << 16) | (((uint32_t)(stride) & 0x3u) << 20) | \
   (((uint32_t)(pad) & 0x1u) << 22) | (((uint32_t)(avg) & 0x1u) << 23))

/* Word 6 */
#define BZ_DESC_W_FOLD       6u
#define BZ_DESC_FOLD(p4, ce, rows, cols) \
  (((uint32_t)(p4) & 0x7u) | (((uint32_t)(ce) & 0xFu) << 4) | \
   (((uint32_t)(rows) & 0x1Fu) << 8) | (((uint32_t)(cols) & 0x1Fu) << 16))

/* Word 8: clamp bounds, and B - 1 for a batched FC */
#define BZ_DESC_W_CLAMP      8u
#define BZ_DESC_CLAMP(lo, hi) (((uint32_t)(uint8_t)(lo)) | ((uint32_t)(uint8_t)(hi) << 8))
#define BZ_DESC_B1_MASK      0x0FFF0000u
#define BZ_DESC_B1(b1)       (((uint32_t)(b1) & 0xFFFu) << 16)
#define BZ_DESC_MAX_PRODUCTS 4096u

/* Words 9 to 15: DRAM addresses, [39:32] of the first four in word 14 */
#define BZ_DESC_W_IFMAP_LO   9u
#define BZ_DESC_W_WEIGHT_LO  10u
#define BZ_DESC_W_PARAM_LO   11u
#define BZ_DESC_W_RESID_LO   12u
#define BZ_DESC_W_OUT_LO     13u
#define BZ_DESC_W_ADDR_HI    14u
#define BZ_DESC_W_OUT_HI     15u
#define BZ_DESC_ADDR_HI(ifmap, weight, param, resid) \
  (((uint32_t)(ifmap) & 0xFFu) | (((uint32_t)(weight) & 0xFFu) << 8) | \
   (((uint32_t)(param) & 0xFFu) << 16) | (((uint32_t)(resid) & 0xFFu) << 24))

/* Words 16 to 21: strides in bytes */
#define BZ_DESC_W_IF_ROW_STRIDE     16u
#define BZ_DESC_W_IF_GROUP_STRIDE   17u
#define BZ_DESC_W_IF_BATCH_STRIDE   18u
#define BZ_DESC_W_OUT_ROW_STRIDE    19u
#define BZ_DESC_W_OUT_GROUP_STRIDE  20u
#define BZ_DESC_W_OUT_BATCH_STRIDE  21u

/* Words 22 to 28: GLB regions, base and size in 32-byte words */
#define BZ_DESC_W_GLB_IFMAP  22u
#define BZ_DESC_W_GLB_WEIGHT 23u
#define BZ_DESC_W_GLB_PSUM0  24u
#define BZ_DESC_W_GLB_PSUM1  25u
#define BZ_DESC_W_GLB_PARAM  26u
#define BZ_DESC_W_GLB_RESID  27u
#define BZ_DESC_W_GLB_OUT    28u
#define BZ_DESC_REGION(base, size)  BZ_DESC_PAIR(base, size)
#define BZ_GLB_BANK_WORDS    256u

/* Words 29 to 31: FC matrix strides in bytes, zero for other opcodes */
#define BZ_DESC_W_IF_MAT_STRIDE     29u
#define BZ_DESC_W_WEIGHT_MAT_STRIDE 30u
#define BZ_DESC_W_OUT_MAT_STRIDE    31u

/* COMPLETION RECORD */
#define BZ_RECORD_BYTES      32u
#define BZ_RECORD_WORDS      8u

struct bz_record {
  uint32_t w[BZ_RECORD_WORDS];
};

#define BZ_RECORD_INDEX(r)     ((r)->w[0] & 0xFFFFu)
#define BZ_RECORD_STATUS(r)    (((r)->w[0] >> 16) & 0xFFu)
#define BZ_RECORD_RESP(r)      (((r)->w[0] >> 24) & 0x3u)
#define BZ_RECORD_OPCODE(r)    ((r)->w[1] & 0xFFu)
#define BZ_RECORD_DETAIL(r)    (((r)->w[1] >> 8) & 0xFFu)
#define BZ_RECORD_ADDR(r)      ((uint64_t)(r)->w[2] | ((uint64_t)((r)->w[3] & 0xFFu) << 32))
#define BZ_RECORD_CYCLES(r)    ((uint64_t)(r)->w[4] | ((uint64_t)(r)->w[5] << 32))

#define BZ_ST_OK             0u
#define BZ_ST_ILLEGAL        1u
#define BZ_ST_READ_ERROR     2u
#define BZ_ST_WRITE_ERROR    3u

/* Legality rule reported as the detail of an ILLEGAL record */
#define BZ_ILL_OPCODE        1u
#define BZ_ILL_RESERVED      2u
#define BZ_ILL_DIM           3u
#define BZ_ILL_SHAPE         4u
#define BZ_ILL_FOLD          5u
#define BZ_ILL_SPAD          6u
#define BZ_ILL_REGION        7u
#define BZ_ILL_OVERLAP       8u

#define BZ_AXI_OKAY          0u
#define BZ_AXI_EXOKAY        1u
#define BZ_AXI_SLVERR        2u
#define BZ_AXI_DECERR        3u

#endif
