// Short queue with two push ports

module jpm_trk_list #(
    parameter  int WIDTH = 64,
    parameter  int DEPTH = 4,
    localparam int PTR_W = $clog2(DEPTH),
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    input  logic             i_push_a,
    input  logic [WIDTH-1:0] i_data_a,
    input  logic             i_push_b,
    input  logic [WIDTH-1:0] i_data_b,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    output logic [CNT_W-1:0] o_count
);

  logic [DEPTH-1:0][WIDTH-1:0] entry_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic [PTR_W-1:0] second_ptr;

  assign o_valid = count_r != '0;
  assign o_data = entry_r[rd_ptr_r];
  assign o_count = count_r;
  assign second_ptr = wr_ptr_r + PTR_W'(i_push_a);

  // Store pushes in port order
  always_ff @(posedge i_clk) begin
    if (i_push_a) entry_r[wr_ptr_r] <= i_data_a;
    if (i_push_b) entry_r[second_ptr] <= i_data_b;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_r + PTR_W'(i_pop);
      wr_ptr_r <= wr_ptr_r + PTR_W'(i_push_a) + PTR_W'(i_push_b);
      count_r  <= count_r + CNT_W'(i_push_a) + CNT_W'(i_push_b) - CNT_W'(i_pop);
    end
  end

  // Assertions
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_flush |-> (32'(count_r) + 32'(i_push_a) + 32'(i_push_b) - 32'(i_pop)) <= DEPTH);

endmodule
