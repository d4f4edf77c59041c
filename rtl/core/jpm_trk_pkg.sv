// Tracker types

package jpm_trk_pkg;

  // Coarse tick of the memory timeout, as stamped into a tracker
  localparam int TRK_STAMP_W = 16;

  // Device line bits that select the AXI port
  localparam int TRK_PORT_LSB = 2;

  typedef enum logic [2:0] {
    M_PEND   = 3'd0,  // in the allocation pipeline
    M_WAIT   = 3'd1,  // chained behind another tracker of the line
    M_READY  = 3'd2,  // ready, not yet in a list
    M_LISTED = 3'd3,  // in a ready list or on its way there
    M_ISSUED = 3'd4,
    M_DONE   = 3'd5,  // memory work finished
    M_COH    = 3'd6   // shared line, in the coherence steps before memory
  } mstate_e;

  // Coherence steps of a tracker in M_COH, and the snoop data write
  typedef enum logic [2:0] {
    C_IDLE   = 3'd0,
    C_ENTER  = 3'd1,  // at the head, waits for the look pick
    C_LOOK   = 3'd2,  // in the slice queue or looked up, waits for the result
    C_SNOOP  = 3'd3,  // waits for snoop answers
    C_VICTIM = 3'd4,  // waits for an eviction tracker
    C_EVICT  = 3'd5,  // its eviction tracker runs
    C_FULL   = 3'd6,  // every way of the set evicting, waits for a free
    C_DATA   = 3'd7   // snoop data or poison write, listed through M_READY
  } cstate_e;

  typedef enum logic [1:0] {
    R_NONE   = 2'd0,
    R_PEND   = 2'd1,
    R_QUEUED = 2'd2,
    R_SENT   = 2'd3   // sent, dropped or never owed
  } rstate_e;

endpackage
