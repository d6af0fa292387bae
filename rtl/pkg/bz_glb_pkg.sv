// Global buffer port types.
package bz_glb_pkg;

  import bz_pkg::*;

  // One access of one requester port. Read-only and write-only ports tie
  // the unused fields to zero.
  typedef struct packed {
    logic      we;
    glb_addr_t addr;
    glb_word_t wdata;
  } bz_glb_req_t;

endpackage
