// Global buffer port types.
package bz_glb_pkg;

  import bz_pkg::*;

  // Request entries per port. Two keep one access per cycle behind a
  // registered ready.
  localparam int GLB_SKID_SLOTS = 2;

  // Reads of one port that can be in flight, in the skid and in the bank pipe
  localparam int GLB_PORT_READS = GLB_SKID_SLOTS + GLB_RD_LATENCY;

  localparam logic [GLB_PORTS-1:0] GLB_WRITE_PORTS = GLB_PORTS'(
      (1 << GLB_PORT_LOAD) | (1 << GLB_PORT_PSUM_WR) | (1 << GLB_PORT_PPU_WR));

  // One access of one requester port. Read-only and write-only ports tie
  // the unused fields to zero.
  typedef struct packed {
    logic      we;
    glb_addr_t addr;
    glb_word_t wdata;
  } bz_glb_req_t;

endpackage
