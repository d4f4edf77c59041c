// FIFO reference checker

module jpm_fifo_check #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 4,
    parameter  bit FORMAL = 0,
    localparam int CNT_W  = $clog2(DEPTH + 1),
    localparam int PTR_W  = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             o_full,
    input logic             i_pop,
    input logic [WIDTH-1:0] o_data,
    input logic             o_empty,
    input logic [CNT_W-1:0] o_count,

    // Only the proof lemmas read these registers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [WIDTH-1:0] data_r[DEPTH],
    input logic [PTR_W-1:0] head_r,
    input logic [PTR_W-1:0] tail_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Reference queue, kept as a shift register with the oldest entry at index 0
  logic [DEPTH-1:0][WIDTH-1:0] queue_r;
  logic [CNT_W-1:0] size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_r <= '0;
    end else begin
      size_r <= size_r + CNT_W'(i_push) - CNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    logic [CNT_W-1:0] place;
    place = size_r;
    if (i_pop) begin
      for (int index = 0; index < DEPTH - 1; index++) begin
        queue_r[index] <= queue_r[index+1];
      end
      place = size_r - 1'b1;
    end
    if (i_push && 32'(place) < DEPTH) begin
      queue_r[place] <= i_data;
    end
  end

  // Constrain the environment, or check it in simulation
  if (FORMAL) begin : g_assume
    logic started_r = 1'b0;

    always_ff @(posedge i_clk) begin
      started_r <= 1'b1;
    end

    always_comb begin
      if (!started_r) assume (!i_rst_n);
    end

    m_no_overflow :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_push || size_r != CNT_W'(DEPTH) || i_pop);
    m_no_underflow :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || size_r != '0);
  end else begin : g_check_inputs
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_push || size_r != CNT_W'(DEPTH) || i_pop);
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || size_r != '0);
  end

  // Tie the pointers and storage to the reference, which makes the proof inductive
  if (FORMAL) begin : g_lemmas
    logic [DEPTH-1:0] slot_ok;
    logic [  PTR_W:0] tail_sum;

    always_comb begin
      for (int index = 0; index < DEPTH; index++) begin
        logic [PTR_W:0] slot;
        slot = (PTR_W + 1)'(head_r) + (PTR_W + 1)'(index);
        if (32'(slot) >= DEPTH) slot = slot - (PTR_W + 1)'(DEPTH);
        slot_ok[index] = 32'(index) >= 32'(size_r) || data_r[slot[PTR_W-1:0]] == queue_r[index];
      end
      tail_sum = (PTR_W + 1)'(head_r) + (PTR_W + 1)'(size_r);
      if (32'(tail_sum) >= DEPTH) tail_sum = tail_sum - (PTR_W + 1)'(DEPTH);
    end

    l_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(head_r) < DEPTH && 32'(size_r) <= DEPTH && tail_r == tail_sum[PTR_W-1:0]);
    l_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &slot_ok);
  end

  // Check the flags, the count and the data in order
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count == size_r);
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty == (size_r == '0));
  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_full == (size_r == CNT_W'(DEPTH)));
  a_front :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_empty || o_data == queue_r[0]);

  // Reach a push and a pop while full
  c_full_push_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_full && i_push && i_pop);

endmodule
