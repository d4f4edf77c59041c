// Lane training pattern helpers

// Each importer uses only the constants of its own side of the link
/* verilator lint_off UNUSEDPARAM */
package jpm_lane_pkg;

  import jpm_pkg::*;

  localparam logic [15:0] CRC16_POLY = 16'h1021;
  localparam logic [PRBS_W-1:0] PRBS_SEED_BASE = 23'h40_0000;
  localparam int CTL_DATA_W = 48;
  localparam int BLOCK_POS_W = 4;
  localparam int DESKEW_DEPTH = 4;  // word delays 0 to 3
  localparam int DESKEW_SEL_W = 2;
  localparam int GOOD_BLOCKS = 4;
  localparam int TRAIN_BLOCKS = 64;

  typedef logic [BLOCK_POS_W-1:0] block_pos_t;

  // Lane mode driven by jpm_ltsm
  typedef enum logic [1:0] {
    LM_OFF   = 2'd0,
    LM_TRAIN = 2'd1,
    LM_FLITS = 2'd2
  } lane_mode_e;

  // Compute the control word CRC-16 by the rule of CRC1, but from zero, so that a control
  // word in the header position of a flit always fails CRC1
  function automatic logic [15:0] ctl_crc16(input logic [CTL_DATA_W-1:0] data);
    logic [15:0] crc;
    logic feedback;
    crc = '0;
    for (int i = 0; i < CTL_DATA_W; i++) begin
      feedback = data[i] ^ crc[15];
      crc = {crc[14:0], 1'b0} ^ (feedback ? CRC16_POLY : 16'h0000);
    end
    return crc;
  endfunction

  // Generate the next 64 PRBS-23 bits, bit 0 first
  function automatic logic [LANE_W-1:0] prbs_word(input logic [PRBS_W-1:0] state);
    logic [PRBS_W-1:0] r;
    logic [LANE_W-1:0] bits;
    logic n;
    r = state;
    for (int i = 0; i < LANE_W; i++) begin
      n = r[22] ^ r[17];
      r = {r[PRBS_W-2:0], n};
      bits[i] = n;
    end
    return bits;
  endfunction

  // Rebuild the register from the last 23 bits of a word, newest in bit 0
  function automatic logic [PRBS_W-1:0] prbs_next(input logic [LANE_W-1:0] bits);
    logic [PRBS_W-1:0] r;
    for (int j = 0; j < PRBS_W; j++) begin
      r[j] = bits[LANE_W-1-j];
    end
    return r;
  endfunction

  function automatic logic [PRBS_W-1:0] prbs_seed(input int lane);
    return PRBS_SEED_BASE | PRBS_W'(lane + 1);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
