// Line check of new trackers

module jpm_trk_check
  import jpm_pkg::*;
#(
    parameter  int TRACKERS = NUM_TRK,
    localparam int ID_W     = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests in stage 1, taken in the last cycle, in lane order
    input logic        [NUM_SRC-1:0]           i_lane_valid,
    input logic        [NUM_SRC-1:0][ID_W-1:0] i_lane_id,
    input dline_t      [NUM_SRC-1:0]           i_lane_dline,
    input issue_kind_e [NUM_SRC-1:0]           i_lane_kind,
    input wdb_idx_t    [NUM_SRC-1:0]           i_lane_wdb,
    input logic        [NUM_SRC-1:0]           i_lane_shared,
    input logic        [NUM_SRC-1:0]           i_lane_read,

    // Tracker table
    input logic   [TRACKERS-1:0] i_tail,
    input logic   [TRACKERS-1:0] i_active,
    input logic   [TRACKERS-1:0] i_done,
    input dline_t [TRACKERS-1:0] i_dline,

    // Requests resolving in stage 2
    output logic        [NUM_SRC-1:0]               o_valid,
    output logic        [NUM_SRC-1:0][    ID_W-1:0] o_id,
    output dline_t      [NUM_SRC-1:0]               o_dline,
    output issue_kind_e [NUM_SRC-1:0]               o_kind,
    output wdb_idx_t    [NUM_SRC-1:0]               o_wdb,
    output logic        [NUM_SRC-1:0]               o_shared,
    output logic        [NUM_SRC-1:0]               o_read,
    output logic        [NUM_SRC-1:0]               o_link,
    output logic        [NUM_SRC-1:0][TRACKERS-1:0] o_pred
);

  typedef logic [ID_W-1:0] trk_idx_t;

  // Stage 2 holds the requests and the results of the compare
  logic [NUM_SRC-1:0] s2_valid_r;
  trk_idx_t [NUM_SRC-1:0] s2_id_r;
  dline_t [NUM_SRC-1:0] s2_dline_r;
  issue_kind_e [NUM_SRC-1:0] s2_kind_r;
  wdb_idx_t [NUM_SRC-1:0] s2_wdb_r;
  logic [NUM_SRC-1:0] s2_shared_r;
  logic [NUM_SRC-1:0] s2_read_r;
  logic [NUM_SRC-1:0] peer_any_r;
  trk_idx_t [NUM_SRC-1:0] peer_id_r;
  logic [NUM_SRC-1:0] older_any_r;
  trk_idx_t [NUM_SRC-1:0] older_id_r;
  logic [NUM_SRC-1:0][TRACKERS-1:0] match_r;

  logic [NUM_SRC-1:0] peer_any;
  trk_idx_t [NUM_SRC-1:0] peer_id;
  logic [NUM_SRC-1:0] older_any;
  trk_idx_t [NUM_SRC-1:0] older_id;
  logic [NUM_SRC-1:0][TRACKERS-1:0] match;

  // Compare with earlier lanes, with stage 2 and with the live tails
  always_comb begin
    for (int l = 0; l < NUM_SRC; l++) begin
      peer_any[l]  = 1'b0;
      peer_id[l]   = '0;
      older_any[l] = 1'b0;
      older_id[l]  = '0;
      for (int j = 0; j < NUM_SRC; j++) begin
        if (j < l && i_lane_valid[j] && i_lane_dline[j] == i_lane_dline[l]) begin
          peer_any[l] = 1'b1;
          peer_id[l]  = i_lane_id[j];
        end
        if (s2_valid_r[j] && s2_dline_r[j] == i_lane_dline[l]) begin
          older_any[l] = 1'b1;
          older_id[l]  = s2_id_r[j];
        end
      end
      for (int i = 0; i < TRACKERS; i++) begin
        match[l][i] = i_tail[i] && i_dline[i] == i_lane_dline[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= '0;
    end else begin
      s2_valid_r <= i_lane_valid;
    end
    s2_id_r <= i_lane_id;
    s2_dline_r <= i_lane_dline;
    s2_kind_r <= i_lane_kind;
    s2_wdb_r <= i_lane_wdb;
    s2_shared_r <= i_lane_shared;
    s2_read_r <= i_lane_read;
    peer_any_r <= peer_any;
    peer_id_r <= peer_id;
    older_any_r <= older_any;
    older_id_r <= older_id;
    match_r <= match;
  end

  // Chain behind the youngest tracker of the line. A predecessor whose line
  // work ends in this cycle is passed over, so no link can name a tracker
  // that is about to be freed.
  always_comb begin
    for (int l = 0; l < NUM_SRC; l++) begin
      o_pred[l] = '0;
      if (peer_any_r[l]) begin
        o_pred[l][peer_id_r[l]] = 1'b1;
      end else if (older_any_r[l]) begin
        o_pred[l][older_id_r[l]] = 1'b1;
      end else begin
        o_pred[l] = match_r[l];
      end
      o_link[l] = s2_valid_r[l] && (peer_any_r[l] || (|(o_pred[l] & i_active & ~i_done)));
    end
  end

  assign o_valid = s2_valid_r;
  assign o_id = s2_id_r;
  assign o_dline = s2_dline_r;
  assign o_kind = s2_kind_r;
  assign o_wdb = s2_wdb_r;
  assign o_shared = s2_shared_r;
  assign o_read = s2_read_r;

  // Assertions
  for (genvar l = 0; l < NUM_SRC; l++) begin : g_assert
    a_one_pred :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link[l] |-> $onehot(o_pred[l]));
    a_one_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match[l]));
  end

endmodule
