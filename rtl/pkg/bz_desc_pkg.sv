// Descriptor, completion record and decoded-layer types.
package bz_desc_pkg;

  import bz_pkg::*;

  localparam int DESC_BYTES = 128;
  localparam int DESC_W = DESC_BYTES * 8;
  localparam int DESC_BEATS = DESC_BYTES / (AXI_DATA_W / 8);
  localparam int RECORD_BYTES = 32;
  localparam int RECORD_W = RECORD_BYTES * 8;
  localparam int RING_INDEX_W = 16;
  localparam int RING_LOG2_W = 5;
  localparam int RING_LOG2_MIN = 1;
  localparam int RING_LOG2_MAX = 15;
  localparam int B1_W = 12;  // batched products minus one
  localparam int SLOT_W = GLB_BANK_IDX_W + 1;  // ring slots, 0..32

  typedef logic [RING_INDEX_W-1:0] ring_index_t;

  // OPCODES
  typedef enum logic [7:0] {
    OP_CONV   = 8'h01,  // convolution, pointwise included
    OP_DWCONV = 8'h02,  // depthwise convolution
    OP_FC     = 8'h03,  // fully connected and batched matrix multiply
    OP_FENCE  = 8'h0f
  } opcode_e;

  // FLAGS
  typedef struct packed {
    logic [9:0] reserved;
    logic       wstream;   // weights stream through a slot ring
    logic       pool;      // pooling after the element path
    logic       residual;  // residual add
    logic       w4;        // 4-bit weights
    logic       barrier;   // wait for every earlier layer
    logic       irq;       // raise DONE on completion
  } desc_flags_t;

  typedef struct packed {
    logic [DIM_W-1:0] size;  // 32-byte words
    logic [DIM_W-1:0] base;  // 32-byte word address
  } glb_region_t;

  // DESCRIPTOR
  // Word 0 sits in bits [31:0] and byte 0 of memory in bits [7:0], so fields
  // are listed from word 31 down to word 0.
  typedef struct packed {
    logic [31:0]      out_mat_stride;     // w31, FC product stride
    logic [31:0]      weight_mat_stride;  // w30
    logic [31:0]      if_mat_stride;      // w29
    glb_region_t      glb_out;            // w28
    glb_region_t      glb_resid;          // w27
    glb_region_t      glb_param;          // w26
    glb_region_t      glb_psum1;          // w25
    glb_region_t      glb_psum0;          // w24
    glb_region_t      glb_weight;         // w23
    glb_region_t      glb_ifmap;          // w22
    logic [31:0]      out_batch_stride;   // w21
    logic [31:0]      out_group_stride;   // w20
    logic [31:0]      out_row_stride;     // w19
    logic [31:0]      if_batch_stride;    // w18
    logic [31:0]      if_group_stride;    // w17
    logic [31:0]      if_row_stride;      // w16
    logic [23:0]      reserved_w15;
    logic [7:0]       out_addr_hi;        // w15
    logic [7:0]       resid_addr_hi;      // w14
    logic [7:0]       param_addr_hi;
    logic [7:0]       weight_addr_hi;
    logic [7:0]       ifmap_addr_hi;
    logic [31:0]      out_addr_lo;        // w13
    logic [31:0]      resid_addr_lo;      // w12
    logic [31:0]      param_addr_lo;      // w11
    logic [31:0]      weight_addr_lo;     // w10
    logic [31:0]      ifmap_addr_lo;      // w9
    logic [3:0]       reserved_w8;
    logic [B1_W-1:0]  b1;                 // w8, FC products minus one
    logic [7:0]       clamp_hi;           // w8, signed
    logic [7:0]       clamp_lo;           // signed
    logic [DIM_W-1:0] tile_w;             // w7
    logic [DIM_W-1:0] tile_h;
    logic [10:0]      reserved_w6b;       // w6
    logic [4:0]       cols;
    logic [2:0]       reserved_w6a;
    logic [4:0]       rows;
    logic [3:0]       ce;
    logic             reserved_w6p;
    logic [P4_W-1:0]  p4;
    logic [7:0]       reserved_w5;        // w5
    logic             pool_avg;
    logic             pool_pad;
    logic [1:0]       pool_stride;
    logic [3:0]       pool_window;
    logic [PAD_W-1:0] pad_right;
    logic [PAD_W-1:0] pad_left;
    logic [PAD_W-1:0] pad_bottom;
    logic [PAD_W-1:0] pad_top;
    logic [4:0]       reserved_w4;        // w4
    logic [2:0]       u;
    logic [3:0]       s;
    logic [3:0]       r;
    logic [DIM_W-1:0] n;
    logic [DIM_W-1:0] f;                  // w3
    logic [DIM_W-1:0] e;
    logic [DIM_W-1:0] w;                  // w2
    logic [DIM_W-1:0] h;
    logic [DIM_W-1:0] m;                  // w1
    logic [DIM_W-1:0] c;
    desc_flags_t      flags;              // w0
    logic [7:0]       reserved_w0;
    logic [7:0]       opcode;
  } bz_desc_t;

  // COMPLETION RECORD
  typedef enum logic [7:0] {
    ST_OK          = 8'h00,
    ST_ILLEGAL     = 8'h01,
    ST_READ_ERROR  = 8'h02,
    ST_WRITE_ERROR = 8'h03
  } status_e;

  // Reason an illegal descriptor was refused; the first failing rule in
  // this order is reported.
  typedef enum logic [7:0] {
    ILL_NONE     = 8'h00,
    ILL_OPCODE   = 8'h01,  // unknown opcode
    ILL_RESERVED = 8'h02,  // reserved field not zero
    ILL_DIM      = 8'h03,  // dimension out of range
    ILL_SHAPE    = 8'h04,  // E or F inconsistent with H, W, R, S, U, pads
    ILL_FOLD     = 8'h05,  // p, ce, rows, cols or tiles out of range
    ILL_SPAD     = 8'h06,  // scratchpad capacity
    ILL_REGION   = 8'h07,  // region outside the buffer or too small
    ILL_OVERLAP  = 8'h08   // two regions overlap
  } illegal_e;

  typedef struct packed {
    logic [1:0][31:0] reserved_w6;
    logic [63:0]      cycles;       // w4..w5, descriptor fetch to record
    logic [23:0]      reserved_w3;
    logic [7:0]       err_addr_hi;  // w3
    logic [31:0]      err_addr_lo;  // w2
    logic [15:0]      reserved_w1;
    logic [7:0]       detail;       // w1, illegal_e for ST_ILLEGAL
    logic [7:0]       opcode;
    logic [5:0]       reserved_w0;
    logic [1:0]       resp;         // w0, AXI response of the error
    logic [7:0]       status;
    ring_index_t      index;        // ring slot of the descriptor
  } bz_record_t;

  // DERIVED LAYER QUANTITIES
  // The legality check works these out once, and the layer carries them to
  // the sequencer. Sizes and pitches are in GLB words.
  localparam int LAYER_GROUPS_W = 11;  // C4, M4, G and MB, up to 1024
  localparam int LAYER_PAIRS_W = 14;  // P and vertical passes, up to 11264

  typedef struct packed {
    logic [LAYER_GROUPS_W-1:0] c4;
    logic [LAYER_GROUPS_W-1:0] m4;
    logic [LAYER_GROUPS_W-1:0] groups;           // G, 1 for DWCONV
    logic [LAYER_GROUPS_W-1:0] blocks;           // MB
    logic [LAYER_PAIRS_W-1:0]  pairs;            // P
    logic [LAYER_PAIRS_W-1:0]  vpasses;          // ceil(P / rows)
    logic [WBLK_WORDS_W-1:0]   block_words;      // Bw
    glb_size_t                 block_stride;     // P Bw
    glb_size_t                 vpass_stride;     // rows Bw
    logic [IMG_W-1:0]          ipitch;           // ceil(C4 / 8) for FC
    logic [IMG_W-1:0]          opitch;           // ceil(M4 / 8) for FC
    logic [IMG_W-1:0]          npos;             // (F - 1) U + S, tile_w for FC
    logic [IMG_W-1:0]          if_words;         // ceil(npos ce / 8)
    glb_size_t                 ibuf_size;
    glb_size_t                 obuf_size;
    glb_size_t                 conv_size;        // convolution part of an output buffer
    glb_size_t                 conv_pitch;       // crows opitch
    logic [IMG_W-1:0]          total_rows;       // E, or Ep with POOL
    logic [IMG_W-1:0]          pool_f;           // Fp
    logic [IMG_W-1:0]          pool_pitch;       // ceil(Fp / 8)
    logic [IMG_W-1:0]          first_rows;       // convolution rows of a full tile, at most E
    logic                      idouble;
    logic                      odouble;
    logic                      rdouble;
    logic [AXI_ADDR_W-1:0]     out_tile_stride;  // tile_h output rows, tile_w positions for FC
    logic [SLOT_W-1:0]         ring_slots;       // weight ring slots with WSTREAM
  } bz_layer_derived_t;

  // CHECK DECODE
  // Field rules and small products of the legality check, one descriptor at
  // a time.
  typedef struct packed {
    logic                      opcode_ok;
    logic                      is_fence;
    logic                      reserved_ok;
    logic                      dim_ok;
    logic                      fold_ok;
    logic                      is_fc;
    logic                      cols_p4_whole;  // cols p4 is a multiple of 8
    logic [LAYER_GROUPS_W-1:0] c4;
    logic [LAYER_GROUPS_W-1:0] m4;
    logic [8:0]                ipitch;
    logic [8:0]                opitch;
    logic [16:0]               crows;          // convolution rows of a tile buffer
    logic [16:0]               pool_e;         // Ep
    logic [16:0]               pool_f;         // Fp
    logic                      shape_ok;
    logic                      spad_ok;
    logic [IMG_W-1:0]          rows_in;        // input rows of a tile, clipped
    logic [WBLK_WORDS_W-1:0]   bw;
    logic [12:0]               psum_per_col;   // ceil(tile_w p4 / 2)
    logic                      pool_fold_ok;
    logic [8:0]                ppitch;
    logic [IMG_W-1:0]          npos;
    logic [IMG_W-1:0]          first_rows;
  } check_decode_t;

  // LAYER HANDOFF
  // bz_cmd hands a checked layer descriptor to bz_seq with its tag.
  typedef struct packed {
    layer_tag_t        tag;
    ring_index_t       index;
    bz_layer_derived_t derived;
    bz_desc_t          desc;
  } bz_layer_t;

endpackage
