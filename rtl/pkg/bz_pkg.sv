// Widths, limits and common types of the Bozcaada-NPU.
package bz_pkg;

  // BUS WIDTHS
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_SIZE_W = 3;
  localparam int AXI_BURST_W = 2;
  localparam int AXI_RESP_W = 2;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;

  // AXI USAGE
  localparam logic [AXI_ID_W-1:0] AXI_ID_DESC = 4'd0;  // descriptor fetch
  localparam logic [AXI_ID_W-1:0] AXI_ID_TENSOR = 4'd1;  // tensor loads
  localparam logic [AXI_ID_W-1:0] AXI_ID_WRITE = 4'd0;  // every write
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_32B = 3'd5;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam int AXI_MAX_BEATS = 16;
  localparam int AXI_MAX_READS = 32;  // read bursts in flight
  localparam int AXI_BOUNDARY_BYTES = 4096;

  typedef enum logic [AXI_RESP_W-1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // ARRAY LIMITS
  localparam int MAX_ROWS = 16;
  localparam int MAX_COLS = 16;
  localparam int ROW_IDX_W = 4;
  localparam int COL_IDX_W = 4;
  localparam int ROW_CNT_W = 5;  // 0..16
  localparam int COL_CNT_W = 5;
  localparam int MAX_PPU_LANES = 32;

  // GLOBAL BUFFER
  localparam int GLB_WORD_W = 256;
  localparam int GLB_WORD_BYTES = GLB_WORD_W / 8;
  localparam int GLB_BANK_WORDS = 256;
  localparam int GLB_BANK_ADDR_W = 8;
  localparam int GLB_MAX_BANKS = 32;
  localparam int GLB_BANK_IDX_W = 5;
  localparam int GLB_ADDR_W = GLB_BANK_IDX_W + GLB_BANK_ADDR_W;  // word address
  localparam int GLB_SIZE_W = GLB_ADDR_W + 1;  // word count, 0..8192
  localparam int GLB_PORTS = 8;
  localparam int GLB_PORT_IDX_W = 3;
  localparam int GLB_RD_LATENCY = 3;  // handshake cycle to o_rvalid

  typedef enum logic [GLB_PORT_IDX_W-1:0] {
    GLB_PORT_LOAD    = 3'd0,  // DMA read engine writes loaded tensors
    GLB_PORT_STORE   = 3'd1,  // DMA write engine reads output tiles
    GLB_PORT_IFMAP   = 3'd2,  // feeder reads ifmap rows
    GLB_PORT_FILTER  = 3'd3,  // feeder reads weight blocks
    GLB_PORT_PSUM_RD = 3'd4,  // psum-in reads
    GLB_PORT_PSUM_WR = 3'd5,  // psum-out writes
    GLB_PORT_PPU_RD  = 3'd6,  // parameters, residual, pooling reads
    GLB_PORT_PPU_WR  = 3'd7   // output and pooled writes
  } glb_port_e;

  typedef logic [GLB_ADDR_W-1:0] glb_addr_t;
  typedef logic [GLB_SIZE_W-1:0] glb_size_t;
  typedef logic [GLB_WORD_W-1:0] glb_word_t;

  // LAYER SHAPE LIMITS
  localparam int DIM_W = 16;  // descriptor dimension fields
  localparam int IMG_W = 12;  // image rows, columns and positions, 0..4095
  localparam int GROUP_W = 10;  // four-channel group index, 0..1023
  localparam int MBLK_W = 10;  // output-channel block index
  localparam int KERNEL_W = 4;  // R and S, 1..11
  localparam int STRIDE_W = 3;  // U, 1..4
  localparam int PAD_W = 4;
  localparam int P4_W = 3;  // p / 4, 1..4
  localparam int CE_W = 4;  // 1..8
  localparam int MAX_KERNEL = 11;
  localparam int MAX_STRIDE = 4;
  localparam int MAX_P4 = 4;
  localparam int MAX_CE = 8;
  localparam int MAX_CHANNELS = 4096;
  localparam int MAX_IMAGE = 2048;  // H, W, E, F and N

  // PE RESOURCES
  localparam int ENTRY_W = 32;  // four INT8 channels of one position
  localparam int ENTRIES_PER_WORD = GLB_WORD_W / ENTRY_W;
  localparam int LANES = 4;
  localparam int PSUM_W = 32;
  localparam int LANE_WORD_W = LANES * PSUM_W;  // one chain word
  localparam int IFMAP_SPAD_ENTRIES = 16;
  localparam int WEIGHT_SPAD_BYTES = 512;
  localparam int WEIGHT_SPAD_WORDS = 64;  // 64-bit words
  localparam int WEIGHT_HALF_BYTES = 256;
  localparam int PSUM_SPAD_WORDS = 16;  // chain words of four lanes
  localparam int WBLK_WORDS_W = 5;  // weight block in GLB words, 1..16

  // LAYER TAGS
  // Two layers can have traffic on AXI at once (loads of one, stores of the
  // previous), so a one-bit sequence parity is enough to tell them apart.
  localparam int LAYER_TAG_W = 2;
  typedef logic [LAYER_TAG_W-1:0] layer_tag_t;

endpackage
