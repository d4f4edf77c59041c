// Replay proof sizes

package jpm_ftx_formal_pkg;
  import jpm_pkg::*;

  // Payload bits that the delivery proof drives and compares, two in each beat
  localparam flit_body_t PAYLOAD = FLIT_BODY_W'(2'b11) | (FLIT_BODY_W'(2'b11) << 448)
      | (FLIT_BODY_W'(2'b11) << 960) | (FLIT_BODY_W'(2'b11) << 1472);
endpackage
