// Trackers that wait for an eviction tracker, in result order

module jpm_trk_evq
  import jpm_pkg::*;
#(
    parameter  int DEPTH = 512,
    parameter  int ID_W  = 9,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Victims of the lookups that ended in the last cycle, in slice order
    input logic   [NUM_AXI-1:0]                   i_push,
    input logic   [NUM_AXI-1:0][ID_W-1:0]         i_push_id,
    input dline_t [NUM_AXI-1:0]                   i_push_victim,
    input logic   [NUM_AXI-1:0][FILTER_WAY_W-1:0] i_push_way,

    output logic                    o_valid,
    output logic [        ID_W-1:0] o_id,
    output dline_t                  o_victim,
    output logic [FILTER_WAY_W-1:0] o_way,
    input  logic                    i_pop
);

  typedef struct packed {
    logic [ID_W-1:0]         id;
    dline_t                  victim;
    logic [FILTER_WAY_W-1:0] way;
  } entry_t;

  entry_t [DEPTH-1:0] entry_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic [NUM_AXI-1:0][PTR_W-1:0] slot;
  logic [2:0] pushes;

  // Place the pushes of one cycle one after another
  always_comb begin
    pushes = '0;
    for (int p = 0; p < NUM_AXI; p++) begin
      slot[p] = wr_ptr_r + PTR_W'(pushes);
      pushes += 3'(i_push[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_AXI; p++) begin
      if (i_push[p]) entry_r[slot[p]] <= '{id: i_push_id[p], victim: i_push_victim[p], way: i_push_way[p]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_r + PTR_W'(i_pop);
      wr_ptr_r <= wr_ptr_r + PTR_W'(pushes);
      count_r  <= count_r + CNT_W'(pushes) - CNT_W'(i_pop);
    end
  end

  assign o_valid  = count_r != '0;
  assign o_id     = entry_r[rd_ptr_r].id;
  assign o_victim = entry_r[rd_ptr_r].victim;
  assign o_way    = entry_r[rd_ptr_r].way;

  // Assertions
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(pushes) <= DEPTH);

endmodule
