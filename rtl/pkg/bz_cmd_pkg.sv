// Descriptor window types shared by bz_cmd and its entry window.
package bz_cmd_pkg;

  localparam int CMD_ENTRIES = 4;  // fetched descriptors not yet completed
  localparam int CMD_ENTRY_W = $clog2(CMD_ENTRIES);

  typedef logic [CMD_ENTRY_W-1:0] cmd_entry_t;

  typedef enum logic [2:0] {
    ENT_FETCH,      // request issued, descriptor not back
    ENT_QUEUED,     // fetched, not yet checked
    ENT_FENCE,      // legal fence waiting for earlier descriptors
    ENT_RUN,        // layer handed to the sequencer
    ENT_DONE,       // ready for its record
    ENT_ILLEGAL,
    ENT_FETCH_ERR,
    ENT_DMA_ERR
  } entry_state_e;

endpackage
