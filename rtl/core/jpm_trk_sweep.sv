// Tracker timeout sweep

module jpm_trk_sweep
  import jpm_pkg::*;
  import jpm_trk_pkg::*;
#(
    parameter  int HOST_TRACKERS = HOST_TRK,
    parameter  int INT_TRACKERS  = INT_TRK,
    localparam int TRACKERS      = HOST_TRACKERS + INT_TRACKERS,
    localparam int ID_W          = $clog2(TRACKERS),
    localparam int NUM_CLASSES   = 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [TRK_STAMP_W-1:0] i_timeout,

    // Tracker table
    input logic    [TRACKERS-1:0]                  i_valid,
    input mstate_e [TRACKERS-1:0]                  i_mstate,
    input logic    [TRACKERS-1:0]                  i_timed_out,
    input logic    [TRACKERS-1:0]                  i_cancel,
    input logic    [TRACKERS-1:0][TRK_STAMP_W-1:0] i_stamp,
    input logic    [TRACKERS-1:0][     HOST_W-1:0] i_host,
    input tag_t    [TRACKERS-1:0]                  i_tag,
    input dline_t  [TRACKERS-1:0]                  i_dline,

    // Completions and pops of this cycle
    input logic [TRACKERS-1:0]                            i_rd_hit,
    input logic [TRACKERS-1:0]                            i_wr_hit,
    input logic [ NUM_AXI-1:0][NUM_CLASSES-1:0]           i_pop_valid,
    input logic [ NUM_AXI-1:0][NUM_CLASSES-1:0][ID_W-1:0] i_pop_id,

    // Tick of the pops, and the trackers that time out
    output logic [TRK_STAMP_W-1:0] o_pop_tick,
    output logic [   TRACKERS-1:0] o_timeout,

    output logic     [NUM_HOSTS-1:0] o_err_valid,
    output err_rec_t [NUM_HOSTS-1:0] o_err
);

  localparam int TICK_W = $clog2(TIMEOUT_TICK);

  typedef logic [ID_W-1:0] trk_idx_t;

  typedef struct packed {
    logic                   live;
    logic [TRK_STAMP_W-1:0] stamp;
    logic [HOST_W-1:0]      host;
    tag_t                   tag;
    dline_t                 dline;
  } sweep_view_t;

  sweep_view_t sweep_sel;

  logic [TICK_W-1:0] tick_div_r;
  logic [TRK_STAMP_W-1:0] tick_r;
  logic [TRK_STAMP_W-1:0] pop_tick_r;
  trk_idx_t sweep_r;
  logic sweep_fire;
  logic sweep_expired;
  logic sweep_expired_r;
  trk_idx_t sweep_hold_r;
  logic [HOST_W-1:0] sweep_host_r;
  tag_t sweep_tag_r;
  dline_t sweep_dline_r;
  logic [TRK_STAMP_W-1:0] sweep_age;
  logic sweep_popped;
  logic [TRK_STAMP_W-1:0] pop_age;
  logic [NUM_HOSTS-1:0] err_valid_r;
  err_rec_t [NUM_HOSTS-1:0] err_r;

  // Read the fields of the swept tracker
  always_comb begin
    sweep_sel = '0;
    if (32'(sweep_r) < TRACKERS) begin
      sweep_sel.live = i_valid[sweep_r] && i_mstate[sweep_r] == M_ISSUED && !i_timed_out[sweep_r] &&
          !i_cancel[sweep_r] && !i_rd_hit[sweep_r] && !i_wr_hit[sweep_r];
      sweep_sel.stamp = i_stamp[sweep_r];
      sweep_sel.host = i_host[sweep_r];
      sweep_sel.tag = i_tag[sweep_r];
      sweep_sel.dline = i_dline[sweep_r];
    end
  end

  // Sweep issued host trackers for timeouts, one per cycle. The age is found
  // in the first cycle and the tracker is checked again in the second, so a
  // completion in between wins over the timeout. A tracker whose pop is
  // still on its way to the table counts as issued at the tick of its pop.
  // Such a tracker still reads as listed, so its age is checked beside the
  // table's rather than muxed into it, which keeps the pop off the path.
  always_comb begin
    sweep_popped = 1'b0;
    for (int p = 0; p < NUM_AXI; p++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (i_pop_valid[p][k] && i_pop_id[p][k] == sweep_r) sweep_popped = 1'b1;
      end
    end
    sweep_age = tick_r - sweep_sel.stamp;
    pop_age = tick_r - pop_tick_r;
    sweep_expired = i_timeout != '0 &&
        ((sweep_sel.live && sweep_age >= i_timeout) ||
         (sweep_popped && pop_age >= i_timeout));
    o_timeout = '0;
    if (sweep_expired_r && 32'(sweep_hold_r) < HOST_TRACKERS && i_valid[sweep_hold_r] &&
        i_mstate[sweep_hold_r] == M_ISSUED && !i_timed_out[sweep_hold_r] &&
        !i_cancel[sweep_hold_r] && !i_rd_hit[sweep_hold_r] && !i_wr_hit[sweep_hold_r]) begin
      o_timeout[sweep_hold_r] = 1'b1;
    end
    sweep_fire = |o_timeout;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_div_r <= '0;
      tick_r <= '0;
      sweep_r <= '0;
      sweep_expired_r <= 1'b0;
      err_valid_r <= '0;
    end else begin
      tick_div_r <= tick_div_r + 1'b1;
      if (tick_div_r == TICK_W'(TIMEOUT_TICK - 1)) tick_r <= tick_r + 1'b1;
      sweep_r <= (sweep_r == ID_W'(HOST_TRACKERS - 1)) ? '0 : sweep_r + 1'b1;
      sweep_expired_r <= sweep_expired;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        err_valid_r[h] <= sweep_fire && sweep_host_r == HOST_W'(h);
      end
    end
    sweep_hold_r  <= sweep_r;
    pop_tick_r    <= tick_r;
    sweep_host_r  <= sweep_sel.host;
    sweep_tag_r   <= sweep_sel.tag;
    sweep_dline_r <= sweep_sel.dline;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      err_r[h].code <= ER_TIMEOUT;
      err_r[h].tag  <= sweep_tag_r;
      err_r[h].addr <= 40'(sweep_dline_r);
    end
  end

  assign o_pop_tick  = pop_tick_r;
  assign o_err_valid = i_rst_n ? err_valid_r : '0;
  assign o_err       = err_r;

  // Assertions
  a_one_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_timeout));
  a_timeout_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_timeout[TRACKERS-1:HOST_TRACKERS] == '0);

endmodule
