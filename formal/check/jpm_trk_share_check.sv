// Tracker share reference checker

module jpm_trk_share_check
  import jpm_pkg::*;
#(
    parameter  int HOST_TRACKERS = HOST_TRK,
    parameter  int HOST_RESERVED = TRK_RESERVED,
    parameter  int HOST_CAP      = TRK_HOST_MAX,
    parameter  int HOST_HEADROOM = HOST_TRACKERS / NUM_HOSTS / 6,
    parameter  int HOLD_CYCLES   = 32,
    parameter  bit FORMAL        = 0,
    localparam int USED_W        = $clog2(HOST_CAP + 1),
    localparam int SHARED_TRK    = HOST_TRACKERS - NUM_HOSTS * HOST_RESERVED,
    localparam int SHARED_W      = $clog2(SHARED_TRK + 1),
    localparam int STALL_W       = $clog2(HOLD_CYCLES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [NUM_HOSTS-1:0]                i_offer,
    input logic  [NUM_HOSTS-1:0]                i_cand_ok,
    input logic  [NUM_HOSTS-1:0][NUM_HOSTS-1:0] i_same,
    input logic  [NUM_HOSTS-1:0]                o_admit,
    input logic  [NUM_HOSTS-1:0]                i_take,
    input logic  [NUM_HOSTS-1:0][   USED_W-1:0] i_freed,
    input logic  [NUM_HOSTS-1:0]                i_rsp_stall,
    input cred_t [NUM_HOSTS-1:0]                i_room,
    input logic  [NUM_HOSTS-1:0][   USED_W-1:0] o_used,
    input logic  [ SHARED_W-1:0]                o_free,
    input logic  [NUM_HOSTS-1:0]                o_held,
    input logic                                 o_refused,

    // Only the proof lemmas read these registers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_HOSTS-1:0][STALL_W-1:0] stall_r,
    input logic [   HOST_W-1:0]              below_ptr_r,
    input logic [   HOST_W-1:0]              above_ptr_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int FAIR_SHARE = HOST_TRACKERS / NUM_HOSTS;
  localparam int SUM_W = SHARED_W + 2;
  localparam int PASS_W = 3;

  typedef logic [NUM_HOSTS-1:0] host_vec_t;

  // Reference counts, kept from the takes and frees
  logic [NUM_HOSTS-1:0][USED_W-1:0] count_r;
  logic [NUM_HOSTS-1:0][STALL_W-1:0] wait_r;
  logic refused_r;
  logic [NUM_HOSTS-1:0][PASS_W-1:0] pass_r;
  host_vec_t above_r;

  logic [SUM_W-1:0] pool_used;
  logic [SUM_W-1:0] free;
  host_vec_t reserved;
  host_vec_t below;
  host_vec_t above;
  host_vec_t held;
  host_vec_t light;
  host_vec_t eligible;
  host_vec_t roomy;
  host_vec_t waiting;
  logic [SUM_W-1:0] below_offers;
  logic [SUM_W-1:0] shared_takes;
  logic [SUM_W-1:0] headroom;
  logic [NUM_HOSTS-1:0][PASS_W-1:0] passed;
  logic [NUM_HOSTS-1:0] rotate_ok;

  function automatic logic [SUM_W-1:0] ones(input host_vec_t bits);
    logic [SUM_W-1:0] total;
    total = '0;
    for (int h = 0; h < NUM_HOSTS; h++) total += SUM_W'(bits[h]);
    return total;
  endfunction

  // Classify the hosts by the reference counts
  always_comb begin
    pool_used = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (32'(count_r[h]) > HOST_RESERVED) begin
        pool_used = pool_used + SUM_W'(count_r[h]) - SUM_W'(HOST_RESERVED);
      end
      reserved[h] = 32'(count_r[h]) < HOST_RESERVED;
      above[h] = 32'(count_r[h]) >= FAIR_SHARE;
      below[h] = !reserved[h] && !above[h];
      light[h] = count_r[h] != '0 && !above[h];
      held[h] = 32'(wait_r[h]) == HOLD_CYCLES;
      roomy[h] = 32'(count_r[h]) - FAIR_SHARE < 32'(i_room[h]);
      eligible[h] = !above[h] || (32'(count_r[h]) < HOST_CAP && !held[h] && !refused_r && roomy[h]);
      waiting[h] = i_offer[h] && !reserved[h] && eligible[h] && !o_admit[h];
    end
    free = SUM_W'(SHARED_TRK) - pool_used;
    below_offers = ones(i_offer & below);
    shared_takes = ones(i_take & ~reserved);
    headroom = light != '0 ? SUM_W'(HOST_HEADROOM) : '0;
  end

  // Count the shared grants to other hosts of a class while a host of it waits
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_vec_t peers;
      peers = (above[h] ? (i_take & above) : (i_take & below)) & ~(host_vec_t'(1) << h);
      passed[h] = PASS_W'(ones(peers));
      if (pass_r[h] != '0 && above[h] == above_r[h]) passed[h] = passed[h] + pass_r[h];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      wait_r <= '0;
      refused_r <= 1'b0;
      pass_r <= '0;
      above_r <= '0;
    end else begin
      refused_r <= below_offers > free;
      above_r   <= above;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        count_r[h] <= count_r[h] + USED_W'(i_take[h]) - i_freed[h];
        if (!i_rsp_stall[h]) wait_r[h] <= '0;
        else if (!held[h]) wait_r[h] <= wait_r[h] + 1'b1;
        pass_r[h] <= waiting[h] ? passed[h] : '0;
      end
    end
  end

  // Constrain the environment, or check it in simulation
  host_vec_t take_rule;
  logic [NUM_HOSTS-1:0] freed_ok;
  logic same_ok;

  always_comb begin
    take_rule = i_offer & o_admit;
    same_ok   = 1'b1;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      freed_ok[h] = i_freed[h] <= count_r[h];
      for (int g = 0; g < NUM_HOSTS; g++) begin
        if (i_same[h][g] != i_same[g][h] || (g == h && i_same[h][g])) same_ok = 1'b0;
        for (int k = 0; k < NUM_HOSTS; k++) begin
          if (k != h && i_same[h][g] && i_same[g][k] && !i_same[h][k]) same_ok = 1'b0;
        end
      end
    end
  end

  if (FORMAL) begin : g_assume
    logic started_r = 1'b0;

    always_ff @(posedge i_clk) begin
      started_r <= 1'b1;
    end

    always_comb begin
      if (!started_r) assume (!i_rst_n);
    end

    m_take :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) i_take == take_rule);
    m_freed :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) &freed_ok);
    m_same :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) same_ok);
  end else begin : g_check_inputs
    a_take_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take == take_rule || i_take == '0);
    a_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &freed_ok);
    a_same :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) same_ok);
  end

  // Tie the registers to the reference, which makes the proof inductive
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      logic [HOST_W-1:0] ahead;
      ahead = HOST_W'(h) - (above_r[h] ? above_ptr_r : below_ptr_r);
      rotate_ok[h] = pass_r[h] == '0 || 32'(pass_r[h]) + 32'(ahead) <= NUM_HOSTS - 1;
    end
  end

  l_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pool_used) <= SHARED_TRK);
  l_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_used == count_r);
  l_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_r == wait_r);
  l_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_refused == refused_r);
  l_rotate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &rotate_ok);

  // Check the rule of the tracker pool
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r[h]) <= HOST_CAP);
    a_reserve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_offer[h] && i_cand_ok[h] && reserved[h] && (i_same[h] & i_offer & i_cand_ok) == '0) ||
        o_admit[h]);
    a_contended :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(refused_r && above[h] && i_take[h]));
    a_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(held[h] && above[h] && i_take[h]));
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(above[h] && !roomy[h] && i_take[h]));
    a_passed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pass_r[h]) <= NUM_HOSTS - 1);
  end
  a_held_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_held == held);
  a_free_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) SUM_W'(o_free) == free);
  a_headroom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_take & above) == '0 || shared_takes + headroom <= free);

  // Reach a refusal, a held host and a host passed over three times
  c_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) refused_r && i_offer != '0);
  c_held_above :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (held & above & i_offer) != '0);
  c_passed_three :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pass_r[0] == PASS_W'(NUM_HOSTS - 1));

endmodule
