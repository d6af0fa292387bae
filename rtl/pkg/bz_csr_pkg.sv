// Register map, counters and the control interface between bz_csr and bz_cmd.
package bz_csr_pkg;

  import bz_pkg::*;
  import bz_desc_pkg::*;

  localparam logic [31:0] BZ_ID_VALUE = 32'h425a_0100;  // "BZ", version 1.0

  // REGISTER ADDRESSES
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_RING_TAIL = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_RING_HEAD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_REC_BASE_LO = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_REC_BASE_HI = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INDEX = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE = 12'h100;  // LO at +8i, HI at +8i+4

  // CTRL BITS
  localparam int CTRL_ENABLE = 0;  // fetch while head differs from tail
  localparam int CTRL_ABORT = 1;  // write one to start an abort, reads zero
  localparam int CTRL_RESUME = 2;  // write one to leave the halted state, reads zero
  localparam int CTRL_CNT_CLEAR = 3;  // write one to clear every counter, reads zero

  // STATUS BITS
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_HALTED = 1;
  localparam int STATUS_ABORTING = 2;

  // INTERRUPT BITS
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_ABORT_DONE = 2;
  localparam int IRQ_BITS = 3;

  // COUNTERS
  typedef enum logic [3:0] {
    CNT_CYCLES    = 4'd0,  // cycles with STATUS.BUSY set
    CNT_DRAM_RD   = 4'd1,  // bytes of R beats
    CNT_DRAM_WR   = 4'd2,  // bytes of W beats
    CNT_GLB       = 4'd3,  // bytes of bank accesses
    CNT_ARRAY     = 4'd4,  // bytes of NoC words accepted by PEs and of chain hops
    CNT_RF        = 4'd5,  // bytes of scratchpad reads and writes
    CNT_MACS      = 4'd6,  // multiply-accumulates
    CNT_STALL_AXI = 4'd7,  // cycles with an address or write beat refused
    CNT_STALL_GLB = 4'd8,  // requester-cycles refused by bank arbitration
    CNT_STALL_PE  = 4'd9   // PE-cycles waiting for data or chain space
  } counter_e;
  localparam int NUM_COUNTERS = 10;
  localparam int COUNTER_W = 64;

  // Per-cycle increments reported by the units. Widths hold the largest
  // increment of one cycle at full size.
  typedef struct packed {
    logic [6:0]  dram_rd;    // 0 or 32
    logic [6:0]  dram_wr;    // 0 or 32
    logic [8:0]  glb;        // 32 per granted access, up to 8 ports
    logic [15:0] array;
    logic [15:0] rf;
    logic [12:0] macs;       // up to 2048
    logic        stall_axi;
    logic [3:0]  stall_glb;  // up to 8 ports
    logic [8:0]  stall_pe;   // up to 256 PEs
  } bz_count_inc_t;

  // CSR TO CMD
  typedef struct packed {
    logic                   enable;
    logic                   abort;       // one-cycle pulse
    logic                   resume;      // one-cycle pulse
    logic                   ring_reset;  // one-cycle pulse on a ring base or size write
    logic [AXI_ADDR_W-1:0]  ring_base;
    logic [RING_LOG2_W-1:0] ring_log2;
    ring_index_t            ring_tail;
    logic [AXI_ADDR_W-1:0]  rec_base;
  } bz_ctrl_t;

  // CMD TO CSR
  typedef struct packed {
    ring_index_t           ring_head;
    logic                  busy;
    logic                  halted;
    logic                  aborting;
    logic                  ev_done;        // one-cycle event pulses
    logic                  ev_error;
    logic                  ev_abort_done;
    logic                  err_valid;      // load the error registers
    logic [7:0]            err_status;
    logic [7:0]            err_detail;
    axi_resp_e             err_resp;
    ring_index_t           err_index;
    logic [AXI_ADDR_W-1:0] err_addr;
  } bz_cmd_status_t;

endpackage
