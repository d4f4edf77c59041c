// Translation ownership of one host

module jpm_dec_host_check
  import jpm_pkg::*;
#(
    parameter  int EXTENT_LOG2 = 28,
    parameter  int EXTENTS     = EXT_NUM,
    parameter  int HOST        = 0,
    localparam int LINE_OFF_W  = EXTENT_LOG2 - 6,
    localparam int INDEX_W     = $clog2(EXTENTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input owner_t   [EXTENTS-1:0] i_owner,
    input logic                   out_push,
    // Only the address, the operation, the line and the error flags are read
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_req_t               out_data,
    input ing_req_t               s2_req_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic good;
  ext_idx_t index;
  logic [DLINE_W-LINE_OFF_W-1:0] device;
  owner_t owner;
  logic translate_ok;

  // Split the host address and the device line of a good request
  assign good = out_push && !out_data.drain && out_data.err == DE_NONE;
  assign index = s2_req_r.addr[LINE_OFF_W+:EXT_IDX_W];
  assign device = out_data.dline[DLINE_W-1:LINE_OFF_W];
  assign owner = i_owner[device[INDEX_W-1:0]];

  // Check the owner, the index, the rights and the line offset
  assign translate_ok = !good ||
      (s2_req_r.addr[HADDR_W-1:LINE_OFF_W+INDEX_W] == '0 &&
       32'(device) < EXTENTS &&
       owner.state == XS_OWNED &&
       owner.host == HOST_W'(HOST) &&
       owner.index == index &&
       (out_data.op == REQ_RD || owner.rw) &&
       out_data.dline[LINE_OFF_W-1:0] == s2_req_r.addr[LINE_OFF_W-1:0]);

  a_translate_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) translate_ok);

  // Show that a good request is reached. Commands run one at a time, so only the
  // first host is covered, because a bounded cover cannot map all four.
  if (HOST == 0) begin : g_cover
    c_translate :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) good);
  end

endmodule
