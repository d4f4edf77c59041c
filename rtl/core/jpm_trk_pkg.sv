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
    M_DONE   = 3'd5   // memory work finished
  } mstate_e;

  typedef enum logic [1:0] {
    R_NONE   = 2'd0,
    R_PEND   = 2'd1,
    R_QUEUED = 2'd2,
    R_SENT   = 2'd3   // sent, dropped or never owed
  } rstate_e;

endpackage
