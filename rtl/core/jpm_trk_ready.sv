// Ready lists of one AXI port

module jpm_trk_ready
  import jpm_pkg::*;
#(
    parameter  int TRACKERS    = NUM_TRK,
    localparam int ID_W        = $clog2(TRACKERS),
    localparam int NUM_CLASSES = 2,
    localparam int LIST_DEPTH  = 4,
    localparam int CNT_W       = $clog2(LIST_DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [NUM_SRC-1:0] i_flush,

    // Resolved requests that go straight to a list
    input  logic   [NUM_SRC-1:0]                  i_direct_valid,
    input  logic   [NUM_SRC-1:0]                  i_direct_write,
    input  issue_t [NUM_SRC-1:0]                  i_direct,
    output logic   [NUM_SRC-1:0][NUM_CLASSES-1:0] o_room,

    // Ready trackers of this port, moved one per class and cycle
    input  logic   [NUM_CLASSES-1:0][TRACKERS-1:0] i_ready,
    input  logic   [   TRACKERS-1:0][   SRC_W-1:0] i_src,
    output logic   [NUM_CLASSES-1:0][TRACKERS-1:0] o_pick_grant,
    input  issue_t [NUM_CLASSES-1:0]               i_pick_data,

    // Heads to jpm_mem
    output logic   [NUM_SRC-1:0] o_rd_valid,
    output issue_t [NUM_SRC-1:0] o_rd_head,
    input  logic   [NUM_SRC-1:0] i_rd_pop,
    output logic   [NUM_SRC-1:0] o_wr_valid,
    output issue_t [NUM_SRC-1:0] o_wr_head,
    input  logic   [NUM_SRC-1:0] i_wr_pop,

    // Trackers taken by memory in the last cycle
    output logic    [NUM_CLASSES-1:0] o_pop_valid,
    output logic [NUM_CLASSES-1:0][ID_W-1:0] o_pop_id
);

  typedef logic [ID_W-1:0] trk_idx_t;

  localparam int CLASS_RD = 0;
  localparam int CLASS_WR = 1;

  logic [NUM_SRC-1:0][NUM_CLASSES-1:0] push_a;
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0] push_b;
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0] pop;
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0] valid;
  issue_t [NUM_SRC-1:0][NUM_CLASSES-1:0] head;
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0][CNT_W-1:0] count;
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0][CNT_W:0] occupied;
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0] pick_room;
  logic [NUM_CLASSES-1:0][TRACKERS-1:0] pick_req;
  logic [NUM_CLASSES-1:0] pick_valid;
  logic [NUM_CLASSES-1:0][SRC_W-1:0] pick_src;
  logic [NUM_SRC-1:0][NUM_CLASSES-1:0] picked_r;
  logic [NUM_CLASSES-1:0] pop_valid;
  trk_idx_t [NUM_CLASSES-1:0] pop_id;

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_class
      assign push_a[s][k] = i_direct_valid[s] && i_direct_write[s] == (k == CLASS_WR);
      assign push_b[s][k] = picked_r[s][k] && !i_flush[s];

      jpm_trk_list #(
          .WIDTH($bits(issue_t)),
          .DEPTH(LIST_DEPTH)
      ) u_list (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_flush (i_flush[s]),
          .i_push_a(push_a[s][k]),
          .i_data_a(i_direct[s]),
          .i_push_b(push_b[s][k]),
          .i_data_b(i_pick_data[k]),
          .i_pop   (pop[s][k]),
          .o_valid (valid[s][k]),
          .o_data  (head[s][k]),
          .o_count (count[s][k])
      );

      // Keep room for a direct push in each of the next two cycles
      assign occupied[s][k] = (CNT_W + 1)'(count[s][k]) + (CNT_W + 1)'(picked_r[s][k]);
      assign o_room[s][k] = occupied[s][k] < (CNT_W + 1)'(LIST_DEPTH);
      assign pick_room[s][k] = occupied[s][k] <= (CNT_W + 1)'(LIST_DEPTH - 3);
    end

    assign o_rd_valid[s] = valid[s][CLASS_RD] && !i_flush[s];
    assign o_rd_head[s] = head[s][CLASS_RD];
    assign o_wr_valid[s] = valid[s][CLASS_WR] && !i_flush[s];
    assign o_wr_head[s] = head[s][CLASS_WR];
    assign pop[s][CLASS_RD] = i_rd_pop[s];
    assign pop[s][CLASS_WR] = i_wr_pop[s];
  end

  // Turn the tracker sources into one vector per source bit and per source
  logic [SRC_W-1:0][TRACKERS-1:0] src_bit;
  logic [NUM_SRC-1:0][TRACKERS-1:0] src_is;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      for (int b = 0; b < SRC_W; b++) src_bit[b][i] = i_src[i][b];
    end
    for (int s = 0; s < NUM_SRC; s++) begin
      src_is[s] = '1;
      for (int b = 0; b < SRC_W; b++) src_is[s] &= ((s >> b) & 1) != 0 ? src_bit[b] : ~src_bit[b];
    end
  end

  for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_pick
    // Offer only trackers whose list has room
    always_comb begin
      pick_req[k] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (pick_room[s][k]) pick_req[k] |= src_is[s];
      end
      pick_req[k] &= i_ready[k];
    end

    jpm_trk_pick #(
        .N(TRACKERS)
    ) u_pick (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (pick_req[k]),
        .i_advance(1'b1),
        .o_valid  (pick_valid[k]),
        .o_grant  (o_pick_grant[k])
    );

    // Take the source of the picked tracker from its grant
    for (genvar b = 0; b < SRC_W; b++) begin : g_src_bit
      assign pick_src[k][b] = |(o_pick_grant[k] & src_bit[b]);
    end

    // Register the pick by source, so that the room check of the next pick
    // starts at a register. That check heads the path through the 400-way
    // pick into the tracker table.
    always_ff @(posedge i_clk) begin
      for (int s = 0; s < NUM_SRC; s++) begin
        if (!i_rst_n) begin
          picked_r[s][k] <= 1'b0;
        end else begin
          picked_r[s][k] <= pick_valid[k] && pick_src[k] == SRC_W'(s);
        end
      end
    end

    // Find the tracker that memory takes
    always_comb begin
      pop_valid[k] = 1'b0;
      pop_id[k] = '0;
      for (int s = 0; s < NUM_SRC; s++) begin
        if (pop[s][k]) begin
          pop_valid[k] = 1'b1;
          pop_id[k] = ID_W'(head[s][k].trk);
        end
      end
    end

    // Register it before it reaches the tracker table. The pop arrives late
    // from the memory arbiter and the table decode of 400 trackers does not
    // fit behind it.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_pop_valid[k] <= 1'b0;
      end else begin
        o_pop_valid[k] <= pop_valid[k];
      end
      o_pop_id[k] <= pop_id[k];
    end
  end

  // Assertions
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_assert
    a_direct_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_direct_valid[s] |-> o_room[s][i_direct_write[s]]);
  end
  a_one_read_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_rd_pop));
  a_one_write_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_wr_pop));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rd_pop & ~o_rd_valid) == '0 && (i_wr_pop & ~o_wr_valid) == '0);

endmodule
