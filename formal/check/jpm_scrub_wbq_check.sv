// Write-back queue reference checker

module jpm_scrub_wbq_check
  import jpm_pkg::*;
#(
    parameter  int SOURCES   = 5,
    parameter  int DEPTH     = 16,
    parameter  bit FORMAL    = 0,
    localparam int SRC_CNT_W = $clog2(SOURCES + 1),
    localparam int PTR_W     = $clog2(DEPTH),
    localparam int CNT_W     = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic   [SOURCES-1:0] i_valid,
    input dline_t [SOURCES-1:0] i_dline,
    input logic   [        1:0] i_held_valid,
    input dline_t [        1:0] i_held_dline,

    input logic                   o_valid,
    input dline_t                 o_dline,
    input logic                   i_pop,
    input logic   [SRC_CNT_W-1:0] o_dropped,
    input dline_t                 o_drop_dline,

    input dline_t [  DEPTH-1:0] line_r,
    input logic   [  DEPTH-1:0] busy_r,
    // Only the proof lemmas read these registers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic   [  PTR_W-1:0] head_r,
    input logic   [  PTR_W-1:0] tail_r,
    input logic   [  CNT_W-1:0] count_r,
    input logic   [SOURCES-1:0] in_valid_r,
    input dline_t [SOURCES-1:0] in_dline_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Reference queue, kept as a shift register with the oldest line at index 0
  logic [SOURCES-1:0] request_valid_r;
  dline_t [SOURCES-1:0] request_dline_r;
  dline_t [DEPTH-1:0] queue_r;
  logic [CNT_W-1:0] size_r;

  dline_t [DEPTH-1:0] queue_nxt;
  logic [CNT_W-1:0] size_nxt;
  logic [SRC_CNT_W-1:0] expect_dropped;
  dline_t expect_drop_dline;
  logic [DEPTH-1:0] unique_ok;

  // Take the requests a cycle late, as the queue does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= '0;
    end else begin
      request_valid_r <= i_valid;
    end
    request_dline_r <= i_dline;
  end

  // Pop the front, then append each line that is nowhere yet while the room lasts
  always_comb begin
    logic [CNT_W-1:0] room;
    logic [CNT_W-1:0] filled;
    logic present;

    room = CNT_W'(DEPTH) - size_r;
    queue_nxt = queue_r;
    size_nxt = size_r;
    if (i_pop && size_r != '0) begin
      for (int index = 0; index < DEPTH - 1; index++) begin
        queue_nxt[index] = queue_r[index+1];
      end
      size_nxt = size_r - 1'b1;
    end

    filled = '0;
    expect_dropped = '0;
    expect_drop_dline = '0;
    for (int source = 0; source < SOURCES; source++) begin
      present = 1'b0;
      for (int index = 0; index < DEPTH; index++) begin
        if (CNT_W'(index) < size_r && queue_r[index] == request_dline_r[source]) present = 1'b1;
      end
      for (int held = 0; held < 2; held++) begin
        if (i_held_valid[held] && i_held_dline[held] == request_dline_r[source]) present = 1'b1;
      end
      for (int earlier = 0; earlier < source; earlier++) begin
        if (request_valid_r[earlier] && request_dline_r[earlier] == request_dline_r[source]) begin
          present = 1'b1;
        end
      end
      if (request_valid_r[source] && !present) begin
        if (filled < room) begin
          queue_nxt[size_nxt] = request_dline_r[source];
          size_nxt = size_nxt + 1'b1;
          filled = filled + 1'b1;
        end else begin
          if (expect_dropped == '0) expect_drop_dline = request_dline_r[source];
          expect_dropped = expect_dropped + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_r <= '0;
    end else begin
      size_r <= size_nxt;
    end
    queue_r <= queue_nxt;
  end

  // Compare every pair of queued lines
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      unique_ok[entry] = 1'b1;
      for (int other = entry + 1; other < DEPTH; other++) begin
        if (busy_r[entry] && busy_r[other] && line_r[entry] == line_r[other]) begin
          unique_ok[entry] = 1'b0;
        end
      end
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

    m_pop_valid :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || o_valid);
  end else begin : g_check_inputs
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || o_valid);
  end

  // Tie the queue registers to the reference, which makes the proof inductive
  if (FORMAL) begin : g_lemmas
    logic [DEPTH-1:0] slot_ok;

    always_comb begin
      for (int index = 0; index < DEPTH; index++) begin
        logic [PTR_W-1:0] slot;
        slot = head_r + PTR_W'(index);
        slot_ok[index] = busy_r[slot] == (CNT_W'(index) < size_r)
            && (CNT_W'(index) >= size_r || line_r[slot] == queue_r[index]);
      end
    end

    logic [SOURCES-1:0] request_ok;

    always_comb begin
      for (int source = 0; source < SOURCES; source++) begin
        request_ok[source] = in_valid_r[source] == request_valid_r[source]
            && (!in_valid_r[source] || in_dline_r[source] == request_dline_r[source]);
      end
    end

    l_requests :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &request_ok);
    l_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == size_r && size_r <= CNT_W'(DEPTH));
    l_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == head_r + PTR_W'(size_r));
    l_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &slot_ok);
  end

  // Held at most once, front in order, and every missing line counted as dropped
  a_line_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &unique_ok);
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (size_r != '0));
  a_front :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || o_dline == queue_r[0]);
  a_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dropped == expect_dropped);
  a_drop_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expect_dropped == '0 || o_drop_dline == expect_drop_dline);

  // Reach a full queue, a drop, and a merge with a held line
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) size_r == CNT_W'(DEPTH));
  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) expect_dropped != '0);
  c_held_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      request_valid_r[0] && i_held_valid[0] && i_held_dline[0] == request_dline_r[0]);

endmodule
