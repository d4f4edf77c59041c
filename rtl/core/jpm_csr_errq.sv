// Error-record queue

module jpm_csr_errq
  import jpm_pkg::*;
#(
    parameter  int SOURCES = 3,
    parameter  int DEPTH   = 16,
    localparam int CNT_W   = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [SOURCES-1:0] i_valid,
    input err_rec_t [SOURCES-1:0] i_rec,

    // Records lost ahead of the queue, counted as drops here
    input logic [CNT_W-1:0] i_lost,

    input  logic                 i_pop,
    input  logic                 i_clear,
    output err_rec_t             o_head,
    output logic     [CNT_W-1:0] o_count,
    output logic                 o_overflow,
    output logic     [     15:0] o_drops,
    output logic     [CNT_W-1:0] o_dropped
);

  localparam int PTR_W = $clog2(DEPTH);

  err_rec_t [DEPTH-1:0] rec_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;
  logic overflow_r;
  logic [15:0] drops_r;

  logic [DEPTH-1:0] write_en;
  err_rec_t [DEPTH-1:0] write_rec;
  logic [CNT_W-1:0] pushed;
  logic [CNT_W-1:0] dropped;
  logic [CNT_W-1:0] space;
  logic pop;
  logic [CNT_W:0] lost_r;
  logic [16:0] drops_sum;

  // Place the sources in order behind the tail, dropping those that find no room
  assign space = CNT_W'(DEPTH) - count_r;

  always_comb begin
    write_en  = '0;
    write_rec = rec_r;
    pushed    = '0;
    dropped   = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (i_valid[source]) begin
        if (pushed < space) begin
          write_en[tail_r+PTR_W'(pushed)]  = 1'b1;
          write_rec[tail_r+PTR_W'(pushed)] = i_rec[source];
          pushed                           = pushed + 1'b1;
        end else begin
          dropped = dropped + 1'b1;
        end
      end
    end
  end

  assign pop = i_pop && count_r != '0;

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (write_en[entry]) begin
        rec_r[entry] <= write_rec[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      tail_r  <= tail_r + PTR_W'(pushed);
      head_r  <= head_r + PTR_W'(pop);
      count_r <= count_r + pushed - CNT_W'(pop);
    end
  end

  // Count drops, saturating. The drops of a cycle are added in the next one, to keep the
  // placement of the sources off the counter's adder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= '0;
    end else begin
      lost_r <= (CNT_W + 1)'(dropped) + (CNT_W + 1)'(i_lost);
    end
  end

  assign drops_sum = {1'b0, drops_r} + 17'(lost_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
      drops_r    <= '0;
    end else if (i_clear) begin
      overflow_r <= 1'b0;
      drops_r    <= '0;
    end else if (lost_r != '0) begin
      overflow_r <= 1'b1;
      drops_r    <= drops_sum[16] ? '1 : drops_sum[15:0];
    end
  end

  assign o_head     = count_r != '0 ? rec_r[head_r] : '0;
  assign o_count    = count_r;
  assign o_overflow = overflow_r;
  assign o_drops    = drops_r;
  assign o_dropped  = dropped;

  // Assertions
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_drop_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dropped != '0 |-> count_r + pushed == CNT_W'(DEPTH));
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(tail_r - head_r) == PTR_W'(count_r));

endmodule
