// NoC words, configuration words and PE pass configuration.
package bz_noc_pkg;

  import bz_pkg::*;

  typedef enum logic [1:0] {
    NOC_DATA = 2'd0,  // tensor data
    NOC_CFG  = 2'd1,  // configuration word, broadcast to every row and PE
    NOC_MARK = 2'd2   // pass marker, commits the configuration words before it
  } noc_kind_e;

  typedef enum logic [1:0] {
    CFG_PASS    = 2'd0,  // bz_pass_cfg_t
    CFG_ROWS    = 2'd1,  // bz_rows_cfg_t
    CFG_COLS_LO = 2'd2,  // bz_cols_cfg_t for columns 0..7
    CFG_COLS_HI = 2'd3   // bz_cols_cfg_t for columns 8..15
  } noc_cfg_e;

  typedef enum logic [1:0] {
    PE_MODE_CONV = 2'd0,  // convolution and fully connected
    PE_MODE_DW   = 2'd1   // depthwise, lane k takes channel k of the entry
  } pe_mode_e;

  // PASS CONFIGURATION
  localparam int NPOS_CE_W = IMG_W + CE_W - 1;
  localparam int U_CE_W = STRIDE_W + CE_W - 1;
  localparam int S_CE_W = 5;
  localparam int F_P4_W = IMG_W + P4_W;

  typedef struct packed {
    pe_mode_e             mode;
    logic                 w4;         // 4-bit weights
    logic [P4_W-1:0]      p4;         // output-channel groups per PE, 1..4
    logic [CE_W-1:0]      ce;         // entries per position, 1..8
    logic [KERNEL_W-1:0]  s;          // taps, 1..11
    logic [STRIDE_W-1:0]  u;          // stride, 1..4
    logic [IMG_W-1:0]     f;          // output pixels of the row
    logic [IMG_W-1:0]     npos;       // positions sent, (f - 1) * u + s
    logic [ROW_CNT_W-1:0] rows;       // rows in use, 1..16
    logic [COL_CNT_W-1:0] cols;       // columns in use, 1..16
    logic                 head_zero;  // chain heads start from zero
    // Products formed once by the sequencer, so the PEs need no multiplier
    logic [NPOS_CE_W-1:0] npos_ce;    // entries kept per row
    logic [U_CE_W-1:0]    u_ce;       // entries the window moves per pixel
    logic [S_CE_W-1:0]    s_ce;       // entries in the window, 1..16
    logic [F_P4_W-1:0]    f_p4;       // chain words per pass
  } bz_pass_cfg_t;

  typedef struct packed {
    logic [GROUP_W-1:0]  g;  // channel group (of ce entries)
    logic [KERNEL_W-1:0] r;  // filter row
  } bz_row_cfg_t;

  typedef bz_row_cfg_t [MAX_ROWS-1:0] bz_rows_cfg_t;  // 224 bits

  typedef struct packed {
    logic [MBLK_W-1:0]  mb;  // output-channel block (filter column tag)
    logic [GROUP_W-1:0] dg;  // channel group of a depthwise job, else 0
    logic [IMG_W-1:0]   e;   // output row
  } bz_col_cfg_t;

  typedef bz_col_cfg_t [MAX_COLS/2-1:0] bz_cols_half_t;  // 256 bits

  // IFMAP BUS
  // A data word holds eight entries of one padded ifmap row, entry 0 in
  // bits [31:0]. col_row is the padded row index h = e * U + r.
  typedef struct packed {
    noc_kind_e          kind;
    noc_cfg_e           cfg;
    logic [GROUP_W-1:0] row_tag;  // channel group g
    logic [GROUP_W-1:0] col_grp;  // depthwise channel group, else 0
    logic [IMG_W-1:0]   col_row;  // padded row h
    glb_word_t          data;
  } bz_ifmap_word_t;

  // FILTER BUS
  // A data word holds 32 bytes of the weight block of (row_tag, col_tag).
  // The configuration word carries bz_filter_cfg_t in its low bits.
  typedef struct packed {
    noc_kind_e            kind;
    logic [ROW_IDX_W-1:0] row_tag;  // physical array row
    logic [MBLK_W-1:0]    col_tag;  // output-channel block
    glb_word_t            data;
  } bz_filter_word_t;

  typedef struct packed {
    logic [MAX_COLS-1:0][MBLK_W-1:0] mb;     // block of every column
    logic [MAX_COLS-1:0]             cols;   // columns in use
    logic [MAX_ROWS-1:0]             rows;   // rows in use
    logic [WBLK_WORDS_W-1:0]         words;  // GLB words per block, 1..16
  } bz_filter_cfg_t;

  // PE PORTS
  // Configuration that a row stage hands to one PE for one pass.
  typedef struct packed {
    bz_pass_cfg_t pass;
    logic         active;   // row < rows and col < cols
    logic         through;  // row >= rows and col < cols, forwards the chain
    logic         tail;     // row == rows - 1
  } bz_pe_cfg_t;

  typedef struct packed {
    logic                    active;
    logic [WBLK_WORDS_W-1:0] words;   // GLB words of this PE's block
  } bz_pe_fcfg_t;

  typedef logic [LANE_WORD_W-1:0] lane_word_t;  // four 32-bit sums, lane 0 low
  typedef logic [GLB_WORD_W/2-1:0] ifmap_half_t;  // four entries
  typedef logic [63:0] filter_beat_t;  // one weight scratchpad word

  // PSUM PATHS
  // Psum-in and psum-out carry two chain words of one column per transfer,
  // the earlier word in bits [127:0].
  typedef struct packed {
    logic [COL_IDX_W-1:0] col;
    logic                 pair;  // both halves valid, else only the low one
    glb_word_t            data;
  } bz_psum_word_t;

endpackage
