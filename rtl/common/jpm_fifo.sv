// Synchronous FIFO in flops

module jpm_fifo #(
    parameter  int WIDTH = 8,
    parameter  int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    input  logic             i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic             o_empty,
    output logic [CNT_W-1:0] o_count
);

  localparam int PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] data_r[DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] tail_nxt;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;

  // Advance the pointers
  always_comb begin
    head_nxt  = head_r;
    tail_nxt  = tail_r;
    count_nxt = count_r;
    if (i_push) begin
      tail_nxt = tail_r == LAST ? '0 : tail_r + 1'b1;
    end
    if (i_pop) begin
      head_nxt = head_r == LAST ? '0 : head_r + 1'b1;
    end
    if (i_push && !i_pop) begin
      count_nxt = count_r + 1'b1;
    end else if (!i_push && i_pop) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // Store the entry
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      data_r[tail_r] <= i_data;
    end
  end

  assign o_data  = 32'(head_r) < DEPTH ? data_r[head_r] : '0;
  assign o_empty = count_r == '0;
  assign o_full  = count_r == CNT_W'(DEPTH);
  assign o_count = count_r;

  // Assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && o_full |-> i_pop);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= CNT_W'(DEPTH));

endmodule
