// Command types of the post-processing unit.
package bz_ppu_pkg;

  import bz_pkg::*;

  localparam int POOL_GROUPS_W = GROUP_W + 1;  // M4, 1..1024
  localparam int POOL_WINDOW_W = 2;  // 2 or 3
  localparam int POOL_STRIDE_W = 2;  // 1 or 2
  localparam int POOL_VALUE_W = 10;  // sum of up to three INT8 rows

  typedef enum logic {
    PPU_PASS,  // final sums of one horizontal pass
    PPU_POOL   // pooling of one finished output tile
  } bz_ppu_kind_e;

  // HORIZONTAL PASS
  // Column j holds job (e_j, group_j). Column 0 starts at e_first and
  // group_first, and each further column takes the next tile row, or row 0
  // of the next block (group + p4) after row rows - 1. The PPU expands the
  // per-column addresses from these bases with one adder per step.
  // An FC pass has rows = 1, so column j holds groups group_first + j p4
  // onwards. Its output word w of position n is at out_addr + n row_pitch +
  // w - group_first / 8, and out_block and group_pitch are not used.
  typedef struct packed {
    logic [COL_CNT_W-1:0] cols;
    logic [P4_W-1:0]      p4;
    logic [IMG_W-1:0]     f;            // pixels per column
    logic [IMG_W-1:0]     e_first;      // tile row of column 0
    logic [IMG_W-1:0]     rows;         // output rows of the tile
    logic [GROUP_W-1:0]   group_first;  // first output group of column 0
    glb_addr_t            out_addr;     // word 0 of column 0, group_first
    glb_addr_t            out_block;    // word 0 of row 0 of group_first
    logic [IMG_W-1:0]     row_pitch;    // words per output row
    glb_size_t            group_pitch;  // words per output group
    glb_addr_t            param_base;   // parameter word of group 0
    logic                 residual;
    glb_addr_t            res_offset;   // residual word minus output word
    logic [DIM_W-1:0]     m;            // output channels, later ones are zero
    logic [7:0]           clamp_lo;
    logic [7:0]           clamp_hi;
    logic                 fc;           // output words hold eight groups of one position
  } bz_ppu_pass_t;

  // POOLED TILE
  // The convolution tile holds src_rows rows of f pixels for every group.
  // Pooled row i of the tile reads window rows i * stride - top_pad + t.
  typedef struct packed {
    glb_addr_t                src_base;         // group 0, row 0, word 0
    glb_size_t                src_group_pitch;
    logic [IMG_W-1:0]         src_rows;
    logic [IMG_W-1:0]         f;                // convolution output width
    glb_addr_t                dst_base;
    glb_size_t                dst_group_pitch;
    logic [IMG_W-1:0]         dst_rows;         // pooled rows of the tile
    logic [IMG_W-1:0]         dst_f;            // pooled width
    logic [POOL_GROUPS_W-1:0] groups;           // M4
    logic                     top_pad;          // window 0 starts one row above the tile
    logic [POOL_WINDOW_W-1:0] window;
    logic [POOL_STRIDE_W-1:0] stride;
    logic                     pad;
    logic                     avg;
  } bz_ppu_pool_t;

  typedef struct packed {
    bz_ppu_kind_e kind;
    bz_ppu_pass_t pass;
    bz_ppu_pool_t pool;
  } bz_ppu_cmd_t;

  // ELEMENT SIDEBAND
  // Staging place and output fields of the two chain words of a psum word,
  // carried beside the requantization lanes.
  localparam int PPU_Q_W = $clog2(MAX_P4);
  localparam int PPU_POS_W = $clog2(ENTRIES_PER_WORD);
  localparam int PPU_STAGE_ADDR_W = 6;  // fakeregfile_64x64 address
  localparam int PPU_FC_SLOT_W = 4;  // 16 staged FC positions

  typedef struct packed {
    logic [1:0]                       valid;
    logic                             last;        // last chain word of a convolution pass
    logic [1:0]                       in_range;    // output group below M4
    logic [1:0]                       complete;    // last pixel of the word or the row
    logic [1:0]                       finish;      // last group of the pixel or position
    logic [1:0][PPU_FC_SLOT_W-1:0]    position;
    logic [1:0]                       bank;
    logic [1:0][PPU_STAGE_ADDR_W-1:0] stage_addr;
    logic [1:0][PPU_Q_W-1:0]          rotate;      // macro of entry 0
    logic [1:0][PPU_POS_W-1:0]        entry;       // entry in the output word
    logic [1:0][GLB_ADDR_W-1:0]       addr;
    logic [1:0][LANES-1:0]            zero;        // channels at or above M
    logic                             slot;
    logic                             residual;
    logic                             fc;
  } bz_ppu_side_t;

  // OUTPUT WORD
  // One finished output word between the staging registers and the write
  // port, before the residual add and the clamp. A done marker has write
  // clear and last set. The channel mask applies to every entry of a
  // convolution word and only to entry fill of an FC word, which holds the
  // groups of one position. The write queue keeps the fields and the data
  // in separate macros, so the finishing stage reads them at different
  // times.
  typedef struct packed {
    logic                                write;
    logic                                last;       // last word of its command
    logic                                slot;       // command slot, for the clamp bounds
    logic                                residual;
    logic [LANES-1:0]                    zero;       // channels at or above M
    logic                                zero_fill;  // mask entry fill only
    logic [$clog2(ENTRIES_PER_WORD)-1:0] fill;       // last entry written, later ones are zero
    glb_addr_t                           addr;
    glb_addr_t                           res_addr;
  } bz_ppu_meta_t;

  typedef struct packed {
    bz_ppu_meta_t meta;
    glb_word_t    data;
  } bz_ppu_word_t;

endpackage
