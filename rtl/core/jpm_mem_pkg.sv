// Memory manager types

package jpm_mem_pkg;

  import jpm_pkg::*;

  localparam int ID_NUM = 1 << AXI_ID_W;
  localparam logic [AXI_ID_W-1:0] ID_PATROL = AXI_ID_W'(ID_NUM - 1);
  localparam logic [AXI_ID_W-1:0] ID_ZERO = AXI_ID_W'(ID_NUM - 2);

  // Writes in flight per port
  localparam int WT_SLOTS = 128;
  localparam int WT_IDX_W = 7;

  // Output queues. W_DEPTH also bounds the writes in the encode pipeline.
  localparam int AR_DEPTH = 4;
  localparam int AW_DEPTH = 4;
  localparam int W_DEPTH = 6;
  localparam int W_CNT_W = 4;

  // Zero-fill writes waiting for B, which bounds their response queue
  localparam int ZERO_MAX = 16;
  localparam int ZERO_CNT_W = 5;
  localparam int ERR_DEPTH = 8;

  localparam int RRB_CHECK_W = secded_check_w(LINE_W);
  localparam int RRB_CNT_W = 8;

  typedef logic [WT_IDX_W-1:0] wt_idx_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;
  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [SRC_W-1:0] src_t;

  typedef enum logic [1:0] {
    RK_HOST   = 2'd0,  // host read, may raise a write-back
    RK_PART   = 2'd1,  // read phase of a partial write or write-back
    RK_PATROL = 2'd2
  } rd_kind_e;

  typedef struct packed {
    trk_id_t    trk;
    logic [1:0] kind;   // rd_kind_e

    dline_t dline;
  } rd_meta_t;

  typedef struct packed {
    trk_id_t trk;
    logic    zero;
    dline_t  dline;
  } wr_meta_t;

  typedef struct packed {
    axi_id_t   id;
    axi_addr_t addr;
  } addr_req_t;

  typedef struct packed {
    line_t data;
    ecc_t  check;
  } wbeat_t;

  // Bits 3:2 of a device line select the port, so neither the address nor the ID uses them
  /* verilator lint_off UNUSEDSIGNAL */

  // AXI address of a device line, without the port-select bits 9:8
  function automatic axi_addr_t port_addr(input dline_t dline);
    return AXI_ADDR_W'({dline[DLINE_W-1:4], dline[1:0], 6'b0});
  endfunction

  // Hash of the port line into the IDs below the two kept for scrub
  function automatic axi_id_t line_id(input dline_t dline);
    logic [DLINE_W-3:0] port_line;
    axi_id_t folded;
    port_line = {dline[DLINE_W-1:4], dline[1:0]};
    folded = '0;
    for (int bit_index = 0; bit_index < DLINE_W - 2; bit_index++) begin
      folded[bit_index%AXI_ID_W] ^= port_line[bit_index];
    end
    if (folded[AXI_ID_W-1:1] == '1) folded[1] = 1'b0;
    return folded;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
