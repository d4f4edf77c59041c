// Host tracker counts and fair share

module jpm_trk_share
  import jpm_pkg::*;
#(
    parameter  int HOST_TRACKERS = HOST_TRK,
    parameter  int HOST_RESERVED = TRK_RESERVED,
    parameter  int HOST_CAP      = TRK_HOST_MAX,
    parameter  int HOST_HEADROOM = HOST_TRACKERS / NUM_HOSTS / 6,
    parameter  int HOLD_CYCLES   = 32,
    localparam int USED_W        = $clog2(HOST_CAP + 1),
    localparam int SHARED_TRK    = HOST_TRACKERS - NUM_HOSTS * HOST_RESERVED,
    localparam int SHARED_W      = $clog2(SHARED_TRK + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests offered, and the tracker put up for each host
    input  logic [NUM_HOSTS-1:0]                i_offer,
    input  logic [NUM_HOSTS-1:0]                i_cand_ok,
    input  logic [NUM_HOSTS-1:0][NUM_HOSTS-1:0] i_same,
    output logic [NUM_HOSTS-1:0]                o_admit,
    input  logic [NUM_HOSTS-1:0]                i_take,

    // Trackers freed, counted per host
    input logic [NUM_HOSTS-1:0][USED_W-1:0] i_freed,

    // Responses that wait at the response port, and unused host credits
    input logic  [NUM_HOSTS-1:0] i_rsp_stall,
    input cred_t [NUM_HOSTS-1:0] i_room,

    output logic [NUM_HOSTS-1:0][USED_W-1:0] o_used,
    output logic [ SHARED_W-1:0]             o_free,
    output logic [NUM_HOSTS-1:0]             o_held,
    output logic                             o_refused
);

  localparam int FAIR_SHARE = HOST_TRACKERS / NUM_HOSTS;
  localparam int SUM_W = SHARED_W + 1;
  localparam int STALL_W = $clog2(HOLD_CYCLES + 1);
  localparam int ROOM_W = $clog2(FAIR_SHARE + (1 << CRED_W) + HOST_CAP);
  localparam int RANK_RESERVED = 0;
  localparam int RANK_BELOW = 1;
  localparam int RANK_ABOVE = 2;

  typedef logic [NUM_HOSTS-1:0] host_vec_t;

  logic [NUM_HOSTS-1:0][USED_W-1:0] used_r;
  logic [NUM_HOSTS-1:0][STALL_W-1:0] stall_r;
  logic [HOST_W-1:0] below_ptr_r;
  logic [HOST_W-1:0] above_ptr_r;
  logic refused_r;

  logic [SHARED_W-1:0] shared_used;
  logic [SHARED_W-1:0] shared_free;
  host_vec_t reserved;
  host_vec_t below;
  host_vec_t above;
  host_vec_t light;
  host_vec_t held;
  host_vec_t eligible;
  host_vec_t ready;
  host_vec_t waiting;
  logic [NUM_HOSTS-1:0][1:0] rank;
  logic [NUM_HOSTS-1:0][HOST_W-1:0] place;
  host_vec_t [NUM_HOSTS-1:0] ahead;
  host_vec_t [NUM_HOSTS-1:0] class_ahead;
  logic [SUM_W-1:0] below_offers;
  logic refused;

  // Count the set bits of a host vector
  function automatic logic [SUM_W-1:0] ones(input host_vec_t bits);
    logic [SUM_W-1:0] total;
    total = '0;
    for (int h = 0; h < NUM_HOSTS; h++) total += SUM_W'(bits[h]);
    return total;
  endfunction

  // Count host trackers against the reservation
  always_comb begin
    shared_used = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (used_r[h] > USED_W'(HOST_RESERVED)) begin
        shared_used += SHARED_W'(used_r[h] - USED_W'(HOST_RESERVED));
      end
    end
    shared_free = SHARED_W'(SHARED_TRK) - shared_used;
  end

  // Sort the hosts into classes and the order of this cycle
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      reserved[h] = used_r[h] < USED_W'(HOST_RESERVED);
      above[h] = used_r[h] >= USED_W'(FAIR_SHARE);
      below[h] = !reserved[h] && !above[h];
      light[h] = used_r[h] != '0 && !above[h];
      held[h] = stall_r[h] == STALL_W'(HOLD_CYCLES);
      if (above[h]) begin
        rank[h]  = 2'(RANK_ABOVE);
        place[h] = HOST_W'(h) - above_ptr_r;
      end else begin
        rank[h]  = reserved[h] ? 2'(RANK_RESERVED) : 2'(RANK_BELOW);
        place[h] = HOST_W'(h) - below_ptr_r;
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = 0; g < NUM_HOSTS; g++) begin
        class_ahead[h][g] = g != h && rank[g] == rank[h] && place[g] < place[h];
        ahead[h][g] = g != h && (rank[g] < rank[h] || class_ahead[h][g]);
      end
    end
  end

  // Find the hosts that may take a tracker and have one put up. A host loses
  // its tracker to an earlier host offered the same one.
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      eligible[h] = !above[h] || (used_r[h] < USED_W'(HOST_CAP) && !held[h] && !refused_r &&
          ROOM_W'(used_r[h]) < ROOM_W'(FAIR_SHARE) + ROOM_W'(i_room[h]));
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      ready[h]   = i_cand_ok[h] && (ahead[h] & i_same[h] & i_offer & i_cand_ok & eligible) == '0;
      waiting[h] = i_offer[h] && eligible[h] && !ready[h];
    end
  end

  // Admit each host by its class. Hosts below their share are served first,
  // and a host that waits for a tracker stops the rest of its class.
  always_comb begin
    below_offers = ones(i_offer & below);
    refused = below_offers > SUM_W'(shared_free);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      logic [SUM_W-1:0] served;
      logic [SUM_W-1:0] headroom;
      served   = '0;
      headroom = (light & ~(host_vec_t'(1) << h)) != '0 ? SUM_W'(HOST_HEADROOM) : '0;
      if (reserved[h]) begin
        o_admit[h] = ready[h];
      end else if (below[h]) begin
        served = ones(i_offer & below & ahead[h]);
        o_admit[h] = ready[h] && (class_ahead[h] & waiting) == '0 && served < SUM_W'(shared_free);
      end else begin
        served = below_offers + ones(i_offer & above & eligible & ahead[h]);
        o_admit[h] = ready[h] && eligible[h] && (class_ahead[h] & waiting) == '0 &&
            served + headroom < SUM_W'(shared_free);
      end
    end
  end

  // Move each class pointer past the last host of that class served
  function automatic logic [HOST_W-1:0] next_pointer(input host_vec_t served,
                                                     input logic [HOST_W-1:0] pointer);
    logic [HOST_W-1:0] next;
    next = pointer;
    for (int step = 0; step < NUM_HOSTS; step++) begin
      if (served[HOST_W'(step)+pointer]) next = HOST_W'(step) + pointer + 1'b1;
    end
    return next;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      below_ptr_r <= '0;
      above_ptr_r <= '0;
      refused_r <= 1'b0;
      used_r <= '0;
      stall_r <= '0;
    end else begin
      below_ptr_r <= next_pointer(i_take & below, below_ptr_r);
      above_ptr_r <= next_pointer(i_take & above, above_ptr_r);
      refused_r   <= refused;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        used_r[h] <= used_r[h] + USED_W'(i_take[h]) - i_freed[h];
        if (!i_rsp_stall[h]) stall_r[h] <= '0;
        else if (!held[h]) stall_r[h] <= stall_r[h] + 1'b1;
      end
    end
  end

  assign o_used = used_r;
  assign o_free = shared_free;
  assign o_held = held;
  assign o_refused = refused_r;

  // Assertions
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_assert
    a_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r[h] <= USED_W'(HOST_CAP));
    a_take_admitted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take[h] |-> i_offer[h] && o_admit[h]);
  end

endmodule
