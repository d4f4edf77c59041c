// Response queue of one host

module jpm_trk_rsp
  import jpm_pkg::*;
#(
    parameter  int HOST_TRACKERS = HOST_TRK,
    localparam int RSP_DEPTH     = 4,
    localparam int CNT_W         = $clog2(RSP_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Trackers whose response is owed
    input  logic [HOST_TRACKERS-1:0] i_pend,
    output logic [HOST_TRACKERS-1:0] o_grant,
    input  rsp_t                     i_pick_rsp,

    // Responses to the packer
    output logic o_valid,
    output rsp_t o_rsp,
    input  logic i_ready,
    output logic o_fire
);

  logic [HOST_TRACKERS-1:0] pick_grant;
  logic pick_any;
  logic pick_valid;
  logic pick_valid_r;
  logic room;
  logic queue_valid;
  logic [CNT_W-1:0] count;

  // Pick only while the queue keeps room for every pick on its way. The room
  // gates the grant rather than the requests, so that it stays off the path
  // through the pick, and the pointer holds while there is no room.
  assign room = 32'(count) + 32'(pick_valid_r) < RSP_DEPTH;

  jpm_trk_pick #(
      .N(HOST_TRACKERS)
  ) u_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_pend),
      .i_advance(room),
      .o_valid  (pick_any),
      .o_grant  (pick_grant)
  );

  assign pick_valid = pick_any && room;
  assign o_grant = room ? pick_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= pick_valid;
    end
  end

  jpm_trk_list #(
      .WIDTH($bits(rsp_t)),
      .DEPTH(RSP_DEPTH)
  ) u_queue (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_push_a(pick_valid_r && !i_flush),
      .i_data_a(i_pick_rsp),
      .i_push_b(1'b0),
      .i_data_b('0),
      .i_pop   (o_fire),
      .o_valid (queue_valid),
      .o_data  (o_rsp),
      .o_count (count)
  );

  assign o_valid = queue_valid && !i_flush;
  assign o_fire  = o_valid && i_ready;

  // Assertions
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> i_flush || (o_valid && $stable(
      o_rsp
  )));
  a_pick_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_pend) == '0);

endmodule
