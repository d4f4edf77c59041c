// Write-back queue with same-line merge

module jpm_scrub_wbq
  import jpm_pkg::*;
#(
    parameter int SOURCES = 5,
    parameter int DEPTH = 16,
    localparam int SRC_CNT_W = $clog2(SOURCES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   [SOURCES-1:0] i_valid,
    input dline_t [SOURCES-1:0] i_dline,

    // Lines that left the queue but are not yet handed to a tracker
    input logic   [1:0] i_held_valid,
    input dline_t [1:0] i_held_dline,

    output logic   o_valid,
    output dline_t o_dline,
    input  logic   i_pop,

    output logic   [SRC_CNT_W-1:0] o_dropped,
    output dline_t                 o_drop_dline
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);

  logic [SOURCES-1:0] in_valid_r;
  dline_t [SOURCES-1:0] in_dline_r;

  dline_t [DEPTH-1:0] line_r;
  logic [DEPTH-1:0] busy_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [CNT_W-1:0] count_r;

  logic [SOURCES-1:0] merged;
  logic [DEPTH-1:0] write_en;
  dline_t [DEPTH-1:0] write_line;
  logic [CNT_W-1:0] pushed;
  logic [CNT_W-1:0] space;
  logic [SRC_CNT_W-1:0] dropped;
  dline_t drop_dline;
  logic pop;

  // Register the requests, which arrive from four managers and the patrol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_dline_r <= i_dline;
  end

  // Merge a request with a queued or held line, or an earlier request of the same cycle
  always_comb begin
    merged = '0;
    for (int source = 0; source < SOURCES; source++) begin
      for (int held = 0; held < 2; held++) begin
        if (i_held_valid[held] && i_held_dline[held] == in_dline_r[source]) begin
          merged[source] = 1'b1;
        end
      end
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (busy_r[entry] && line_r[entry] == in_dline_r[source]) begin
          merged[source] = 1'b1;
        end
      end
      for (int earlier = 0; earlier < source; earlier++) begin
        if (in_valid_r[earlier] && in_dline_r[earlier] == in_dline_r[source]) begin
          merged[source] = 1'b1;
        end
      end
    end
  end

  // Append the rest behind the tail, dropping those that find no room
  assign space = CNT_W'(DEPTH) - count_r;

  always_comb begin
    write_en   = '0;
    write_line = line_r;
    pushed     = '0;
    dropped    = '0;
    drop_dline = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (in_valid_r[source] && !merged[source]) begin
        if (pushed < space) begin
          write_en[tail_r+PTR_W'(pushed)]   = 1'b1;
          write_line[tail_r+PTR_W'(pushed)] = in_dline_r[source];
          pushed                            = pushed + 1'b1;
        end else begin
          if (dropped == '0) begin
            drop_dline = in_dline_r[source];
          end
          dropped = dropped + 1'b1;
        end
      end
    end
  end

  assign pop = i_pop && count_r != '0;

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (write_en[entry]) begin
        line_r[entry] <= write_line[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      busy_r  <= (busy_r & ~(DEPTH'(pop) << head_r)) | write_en;
      head_r  <= head_r + PTR_W'(pop);
      tail_r  <= tail_r + PTR_W'(pushed);
      count_r <= count_r + pushed - CNT_W'(pop);
    end
  end

  assign o_valid = count_r != '0;
  assign o_dline = line_r[head_r];
  assign o_dropped = dropped;
  assign o_drop_dline = drop_dline;

  // Assertions
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));
  a_busy_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(busy_r) == int'(count_r));
  a_drop_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dropped != '0 |-> count_r + pushed == CNT_W'(DEPTH));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

endmodule
