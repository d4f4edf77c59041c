// Coherence queue entry of one AXI port

module jpm_trk_look
  import jpm_pkg::*;
#(
    parameter  int TRACKERS   = NUM_TRK,
    localparam int ID_W       = $clog2(TRACKERS),
    localparam int LOOK_DEPTH = 4,
    localparam int CNT_W      = $clog2(LOOK_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Trackers at the head of their chain that wait to enter
    input  logic [TRACKERS-1:0] i_req,
    output logic [TRACKERS-1:0] o_grant,
    output logic [    ID_W-1:0] o_pick_id,
    input  coh_req_t            i_pick_data,

    // Lookups to the filter slice
    output logic     o_look_valid,
    output coh_req_t o_look,
    input  logic     i_look_ready
);

  logic [TRACKERS-1:0] pick_grant;
  logic pick_any;
  logic pick_valid;
  logic picked_r;
  logic room;
  logic [CNT_W-1:0] count;
  logic [ID_W-1:0] pick_id_r;

  // Encode a one-hot grant as a tracker number
  function automatic logic [ID_W-1:0] grant_index(input logic [TRACKERS-1:0] grant);
    logic [ID_W-1:0] index;
    index = '0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (grant[i]) index |= ID_W'(i);
    end
    return index;
  endfunction

  // Pick only while the queue keeps room for the pick on its way
  assign room = 32'(count) + 32'(picked_r) < LOOK_DEPTH;

  jpm_trk_pick #(
      .N(TRACKERS)
  ) u_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req),
      .i_advance(room),
      .o_valid  (pick_any),
      .o_grant  (pick_grant)
  );

  assign pick_valid = pick_any && room;
  assign o_grant = room ? pick_grant : '0;

  // Read the picked tracker a cycle later, as the ready lists do
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r <= 1'b0;
    end else begin
      picked_r <= pick_valid;
    end
    pick_id_r <= grant_index(pick_grant);
  end

  assign o_pick_id = pick_id_r;

  jpm_trk_list #(
      .WIDTH($bits(coh_req_t)),
      .DEPTH(LOOK_DEPTH)
  ) u_queue (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (1'b0),
      .i_push_a(picked_r),
      .i_data_a(i_pick_data),
      .i_push_b(1'b0),
      .i_data_b('0),
      .i_pop   (o_look_valid && i_look_ready),
      .o_valid (o_look_valid),
      .o_data  (o_look),
      .o_count (count)
  );

  // Assertions
  a_look_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_look_valid && !i_look_ready |=> o_look_valid && $stable(o_look));
  a_pick_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

endmodule
