// Tracker allocation and host limits

module jpm_trk_alloc
  import jpm_pkg::*;
#(
    parameter  int HOST_TRACKERS = HOST_TRK,
    parameter  int INT_TRACKERS  = INT_TRK,
    parameter  int SCRUB_TRACKERS = SCRUB_TRK,
    parameter  int EVICT_TRACKERS = EVICT_TRK,
    parameter  int HOST_RESERVED = TRK_RESERVED,
    parameter  int HOST_CAP      = TRK_HOST_MAX,
    localparam int TRACKERS      = HOST_TRACKERS + INT_TRACKERS,
    localparam int ID_W          = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests offered this cycle
    input  logic [NUM_HOSTS-1:0] i_req_valid,
    input  logic [NUM_HOSTS-1:0] i_req_drain,
    output logic [NUM_HOSTS-1:0] o_req_ready,
    input  logic                 i_wb_valid,
    output logic                 o_wb_ready,

    // Eviction trackers, taken on the internal lane ahead of the scrub engine
    input  logic                 i_evict_valid,
    output logic                 o_evict_take,

    // Trackers taken, one lane per source
    output logic    [NUM_SRC-1:0] o_take,
    output logic [NUM_SRC-1:0][ID_W-1:0] o_id,

    // Tracker table
    input logic [     TRACKERS-1:0]             i_valid,
    input logic [     TRACKERS-1:0]             i_free,
    input logic [HOST_TRACKERS-1:0][HOST_W-1:0] i_host,

    // Responses that wait at the response port, unused host credits and
    // failed ports
    input logic  [NUM_HOSTS-1:0] i_rsp_stall,
    input cred_t [NUM_HOSTS-1:0] i_room,
    input logic  [NUM_HOSTS-1:0] i_fail_stop,

    output logic [NUM_HOSTS-1:0] o_drain_done,
    output logic [NUM_HOSTS-1:0] o_host_busy
);

  typedef logic [ID_W-1:0] trk_idx_t;

  localparam int BANK_TRK = HOST_TRACKERS / NUM_HOSTS;
  localparam int USED_W = $clog2(HOST_CAP + 1);
  localparam int FAIR_SHARE = HOST_TRACKERS / NUM_HOSTS;
  localparam int SHARED_TRK = HOST_TRACKERS - NUM_HOSTS * HOST_RESERVED;
  localparam int SHARED_W = $clog2(SHARED_TRK + 1);

  logic [TRACKERS-1:0] alloc;
  logic [NUM_HOSTS-1:0] cand_ok;
  logic int_cand_ok;
  logic [INT_TRACKERS-1:0] int_fresh;
  logic [TRACKERS-1:0] offered;
  logic [NUM_SRC-1:0] last_take_r;
  trk_idx_t [NUM_SRC-1:0] last_id_r;
  logic [NUM_HOSTS-1:0] cand_valid_r;
  trk_idx_t [NUM_HOSTS-1:0] cand_id_r;
  logic [NUM_HOSTS-1:0][1:0] cand_bank_r;
  logic [NUM_HOSTS-1:0][BANK_TRK-1:0] cand_grant_r;
  logic [NUM_HOSTS-1:0] cand_pool_r;
  logic [HOST_TRACKERS-1:0] pool_free;
  logic [HOST_TRACKERS-1:0] pool_fresh;
  logic [HOST_TRACKERS-1:0] pool_grant;
  logic [HOST_TRACKERS-1:0] pool_grant_r;
  trk_idx_t pool_id;
  logic int_cand_valid_r;
  trk_idx_t int_cand_id_r;
  logic [INT_TRACKERS-1:0] int_cand_grant_r;
  logic [1:0] rotate_r;
  logic running_r;
  logic [INT_TRACKERS-1:0] int_free;
  logic [INT_TRACKERS-1:0] int_fresh_grant;
  logic [INT_TRACKERS-1:0] int_free_grant;
  logic [INT_TRACKERS-1:0] ev_free;
  logic [INT_TRACKERS-1:0] ev_fresh;
  logic [INT_TRACKERS-1:0] ev_grant;
  logic ev_cand_valid_r;
  trk_idx_t ev_cand_id_r;
  logic [INT_TRACKERS-1:0] ev_cand_grant_r;
  logic ev_cand_ok;
  logic wb_take;
  logic [TRACKERS-1:0] take_mask;
  logic [TRACKERS-1:0] take_mask_r;
  logic [TRACKERS-1:0] free_r;
  logic [NUM_HOSTS-1:0][USED_W-1:0] used_r;
  logic [NUM_HOSTS-1:0][USED_W-1:0] freed;
  logic [NUM_HOSTS-1:0][USED_W-1:0] freed_r;

  // Count the set bits of a host's tracker vector with a balanced adder tree
  function automatic logic [USED_W-1:0] count_ones(input logic [HOST_TRACKERS-1:0] bits);
    logic [HOST_TRACKERS-1:0][USED_W-1:0] level;
    int width;
    for (int i = 0; i < HOST_TRACKERS; i++) level[i] = USED_W'(bits[i]);
    width = HOST_TRACKERS;
    for (int step = 0; step < USED_W + 1; step++) begin
      if (width > 1) begin
        for (int i = 0; i < (HOST_TRACKERS >> 1); i++) begin
          if (2 * i + 1 < width) level[i] = level[2*i] + level[2*i+1];
          else if (2 * i < width) level[i] = level[2*i];
        end
        width = (width + 1) >> 1;
      end
    end
    return level[0];
  endfunction
  logic [SHARED_W-1:0] shared_free;
  logic [NUM_HOSTS-1:0] offer;
  logic [NUM_HOSTS-1:0] reserved;
  logic [NUM_HOSTS-1:0] admit;
  logic [NUM_HOSTS-1:0][NUM_HOSTS-1:0] same;
  logic [NUM_HOSTS-1:0] held;
  logic refused_r;
  logic [NUM_HOSTS-1:0] drain_take;
  logic [NUM_HOSTS-1:0] drain_pend_r;
  logic [NUM_HOSTS-1:0] drain_done_r;
  logic [NUM_HOSTS-1:0] host_busy_r;
  logic [NUM_HOSTS-1:0][HOST_TRACKERS-1:0] drain_snap_r;
  logic [NUM_HOSTS-1:0][HOST_TRACKERS-1:0] owned;
  logic [NUM_HOSTS-1:0][HOST_TRACKERS-1:0] left;
  logic [NUM_HOSTS-1:0][HOST_TRACKERS-1:0] pending;
  logic [TRACKERS-1:0] busy;

  // Admit requests by the reservation, the fair share and the cap
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      offer[h] = i_req_valid[h] && !i_req_drain[h] && !i_fail_stop[h];
      reserved[h] = used_r[h] < USED_W'(HOST_RESERVED);
      for (int g = 0; g < NUM_HOSTS; g++) begin
        same[h][g] = g != h && cand_id_r[g] == cand_id_r[h];
      end
    end
  end

  jpm_trk_share #(
      .HOST_TRACKERS(HOST_TRACKERS),
      .HOST_RESERVED(HOST_RESERVED),
      .HOST_CAP     (HOST_CAP)
  ) u_share (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_offer    (offer),
      .i_cand_ok  (cand_ok),
      .i_same     (same),
      .o_admit    (admit),
      .i_take     (o_take[NUM_HOSTS-1:0]),
      .i_freed    (freed_r),
      .i_rsp_stall(i_rsp_stall),
      .i_room     (i_room),
      .o_used     (used_r),
      .o_free     (shared_free),
      .o_held     (held),
      .o_refused  (refused_r)
  );

  // Accept and drop the requests of a failed port, which take no tracker
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      o_req_ready[h] = i_rst_n && running_r &&
          (i_req_drain[h] ? !drain_pend_r[h] : (i_fail_stop[h] || admit[h]));
    end
  end

  assign o_evict_take = i_rst_n && running_r && i_evict_valid && ev_cand_ok;
  assign o_wb_ready = i_rst_n && running_r && int_cand_ok && !(i_evict_valid && ev_cand_ok);

  // Take a tracker for every accepted request
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      drain_take[h] = i_req_valid[h] && o_req_ready[h] && i_req_drain[h];
      o_take[h] = offer[h] && o_req_ready[h];
      o_id[h] = cand_id_r[h];
    end
    wb_take = i_wb_valid && o_wb_ready;
    o_take[SRC_INTERNAL] = wb_take || o_evict_take;
    o_id[SRC_INTERNAL] = o_evict_take ? ev_cand_id_r : int_cand_id_r;
    alloc = '0;
    for (int l = 0; l < NUM_SRC; l++) begin
      if (o_take[l]) alloc[o_id[l]] = 1'b1;
    end
  end

  // Void an offer that another lane took in the last cycle. Offers are
  // made from the table a cycle early, so this keeps a handshake out of the
  // path that makes them.
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      cand_ok[h] = cand_valid_r[h];
      for (int l = 0; l < NUM_SRC; l++) begin
        if (last_take_r[l] && last_id_r[l] == cand_id_r[h]) cand_ok[h] = 1'b0;
      end
    end
    int_cand_ok = int_cand_valid_r && !(last_take_r[SRC_INTERNAL] &&
        last_id_r[SRC_INTERNAL] == int_cand_id_r);
    ev_cand_ok = ev_cand_valid_r && !(last_take_r[SRC_INTERNAL] &&
        last_id_r[SRC_INTERNAL] == ev_cand_id_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_take_r <= '0;
    end else begin
      last_take_r <= o_take;
    end
    last_id_r <= o_id;
  end

  // Count the trackers taken in the last cycle as busy, because the table
  // writes their entries only in this cycle. They are kept one-hot, which
  // keeps a decoder off the offer path.
  always_comb begin
    take_mask = '0;
    for (int b = 0; b < NUM_HOSTS; b++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (o_take[h] && !cand_pool_r[h] && cand_bank_r[h] == 2'(b)) begin
          take_mask[b*BANK_TRK+:BANK_TRK] |= cand_grant_r[h];
        end
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (o_take[h] && cand_pool_r[h]) take_mask[HOST_TRACKERS-1:0] |= pool_grant_r;
    end
    if (wb_take) take_mask[HOST_TRACKERS+:INT_TRACKERS] = int_cand_grant_r;
    if (o_evict_take) take_mask[HOST_TRACKERS+:INT_TRACKERS] = ev_cand_grant_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_mask_r <= '0;
    end else begin
      take_mask_r <= take_mask;
    end
  end

  assign busy = i_valid | take_mask_r;

  // Name the host of each tracker taken in the last cycle
  always_comb begin
    pending = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (last_take_r[h]) pending[h][last_id_r[h]] = 1'b1;
    end
  end

  // Keep the lowest set bit, in log depth
  function automatic logic [BANK_TRK-1:0] lowest_bank(input logic [BANK_TRK-1:0] bits);
    logic [BANK_TRK-1:0] filled;
    filled = bits;
    for (int step = 1; step < BANK_TRK; step = step * 2) filled = filled | (filled << step);
    return bits & ~(filled << 1);
  endfunction

  function automatic logic [INT_TRACKERS-1:0] lowest_int(input logic [INT_TRACKERS-1:0] bits);
    logic [INT_TRACKERS-1:0] filled;
    filled = bits;
    for (int step = 1; step < INT_TRACKERS; step = step * 2) filled = filled | (filled << step);
    return bits & ~(filled << 1);
  endfunction

  // Encode a one-hot bank grant as a tracker number, with the bank offset
  // folded into the encoder so that no adder follows it
  function automatic trk_idx_t bank_id(input logic [1:0] bank, input logic [BANK_TRK-1:0] grant);
    trk_idx_t id;
    id = '0;
    for (int i = 0; i < BANK_TRK; i++) begin
      if (grant[i]) id |= ID_W'(32'(bank) * BANK_TRK + i);
    end
    return id;
  endfunction

  // Keep the highest set bit of the host trackers, in log depth
  function automatic logic [HOST_TRACKERS-1:0] highest_pool(input logic [HOST_TRACKERS-1:0] bits);
    logic [HOST_TRACKERS-1:0] filled;
    filled = bits;
    for (int step = 1; step < HOST_TRACKERS; step = step * 2) filled = filled | (filled >> step);
    return bits & ~(filled >> 1);
  endfunction

  function automatic trk_idx_t pool_index(input logic [HOST_TRACKERS-1:0] grant);
    trk_idx_t id;
    id = '0;
    for (int i = 0; i < HOST_TRACKERS; i++) begin
      if (grant[i]) id |= ID_W'(i);
    end
    return id;
  endfunction

  function automatic trk_idx_t int_id(input logic [INT_TRACKERS-1:0] grant);
    trk_idx_t id;
    id = '0;
    for (int i = 0; i < INT_TRACKERS; i++) begin
      if (grant[i]) id |= ID_W'(HOST_TRACKERS + i);
    end
    return id;
  endfunction

  // Prefer trackers that are not on offer in this cycle, and fall back to
  // them so that a bank with one free tracker still serves every host
  always_comb begin
    offered = '0;
    for (int b = 0; b < NUM_HOSTS; b++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (cand_valid_r[h] && !cand_pool_r[h] && cand_bank_r[h] == 2'(b)) begin
          offered[b*BANK_TRK+:BANK_TRK] |= cand_grant_r[h];
        end
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (cand_valid_r[h] && cand_pool_r[h]) offered[HOST_TRACKERS-1:0] |= pool_grant_r;
    end
    if (int_cand_valid_r) offered[HOST_TRACKERS+:INT_TRACKERS] |= int_cand_grant_r;
    if (ev_cand_valid_r) offered[HOST_TRACKERS+:INT_TRACKERS] |= ev_cand_grant_r;
  end

  // Pick one tracker from the whole pool for the hosts whose bank has none.
  // It is the highest one, while the banks give their lowest, so that a bank
  // with two free trackers can serve two hosts.
  always_comb begin
    pool_free  = ~busy[HOST_TRACKERS-1:0];
    pool_fresh = pool_free & ~offered[HOST_TRACKERS-1:0];
    pool_grant = highest_pool((|pool_fresh) ? pool_fresh : pool_free);
    pool_id    = pool_index(pool_grant);
  end

  always_ff @(posedge i_clk) begin
    pool_grant_r <= pool_grant;
  end

  // Pick the next free tracker of each host from a rotating bank. The picks
  // among fresh and among all free trackers run side by side, and a fresh
  // tracker of the pool comes before one of the bank already on offer.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_cand
    logic [1:0] bank;
    logic [BANK_TRK-1:0] bank_free;
    logic [BANK_TRK-1:0] bank_fresh;
    logic [BANK_TRK-1:0] fresh_grant;
    logic [BANK_TRK-1:0] free_grant;
    logic from_pool;

    always_comb begin
      bank = 2'(h) + rotate_r;
      bank_free = '0;
      bank_fresh = '0;
      for (int b = 0; b < NUM_HOSTS; b++) begin
        if (bank == 2'(b)) begin
          bank_free  = ~busy[b*BANK_TRK+:BANK_TRK];
          bank_fresh = bank_free & ~offered[b*BANK_TRK+:BANK_TRK];
        end
      end
      fresh_grant = lowest_bank(bank_fresh);
      free_grant  = lowest_bank(bank_free);
      from_pool   = !(|bank_fresh) && ((|pool_fresh) || !(|bank_free));
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cand_valid_r[h] <= 1'b0;
        cand_pool_r[h] <= 1'b0;
        cand_id_r[h] <= '0;
      end else begin
        cand_valid_r[h] <= |pool_free;
        cand_pool_r[h]  <= from_pool;
        if (from_pool) cand_id_r[h] <= pool_id;
        else if (|bank_fresh) cand_id_r[h] <= bank_id(bank, fresh_grant);
        else cand_id_r[h] <= bank_id(bank, free_grant);
      end
      cand_bank_r[h]  <= bank;
      cand_grant_r[h] <= (|bank_fresh) ? fresh_grant : free_grant;
    end
  end

  // Pick the next free scrub and eviction trackers, each from its own pool
  always_comb begin
    int_free = '0;
    ev_free = '0;
    for (int k = 0; k < INT_TRACKERS; k++) begin
      if (k < SCRUB_TRACKERS) int_free[k] = !busy[HOST_TRACKERS+k];
      else if (k < SCRUB_TRACKERS + EVICT_TRACKERS) ev_free[k] = !busy[HOST_TRACKERS+k];
    end
    int_fresh = int_free & ~offered[HOST_TRACKERS+:INT_TRACKERS];
    int_fresh_grant = lowest_int(int_fresh);
    int_free_grant = lowest_int(int_free);
    ev_fresh = ev_free & ~offered[HOST_TRACKERS+:INT_TRACKERS];
    ev_grant = lowest_int((|ev_fresh) ? ev_fresh : ev_free);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_cand_valid_r <= 1'b0;
      int_cand_id_r <= '0;
      ev_cand_valid_r <= 1'b0;
      ev_cand_id_r <= '0;
      rotate_r <= '0;
      running_r <= 1'b0;
      free_r <= '0;
    end else begin
      free_r <= i_free;
      int_cand_valid_r <= |int_free;
      int_cand_id_r <= (|int_fresh) ? int_id(int_fresh_grant) : int_id(int_free_grant);
      ev_cand_valid_r <= |ev_free;
      ev_cand_id_r <= int_id(ev_grant);
      rotate_r <= rotate_r + 2'd1;
      running_r <= 1'b1;
    end
    int_cand_grant_r <= (|int_fresh) ? int_fresh_grant : int_free_grant;
    ev_cand_grant_r <= ev_grant;
  end

  // Count host trackers. Frees are counted two cycles late, through a
  // registered adder tree, which only delays the release of a tracker count.
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      logic [HOST_TRACKERS-1:0] mine;
      for (int i = 0; i < HOST_TRACKERS; i++) mine[i] = free_r[i] && i_host[i] == HOST_W'(h);
      freed[h] = count_ones(mine);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r <= '0;
    end else begin
      freed_r <= freed;
    end
  end

  // Snapshot a host at its drain marker and report when those trackers are gone
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int i = 0; i < HOST_TRACKERS; i++) begin
        owned[h][i] = (i_valid[i] && i_host[i] == HOST_W'(h)) || pending[h][i];
      end
      left[h] = drain_snap_r[h] & busy[HOST_TRACKERS-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (!i_rst_n) begin
        drain_pend_r[h] <= 1'b0;
        drain_done_r[h] <= 1'b0;
        drain_snap_r[h] <= '0;
        host_busy_r[h]  <= 1'b0;
      end else begin
        host_busy_r[h]  <= |owned[h];
        drain_done_r[h] <= drain_pend_r[h] && !drain_take[h] && left[h] == '0;
        if (drain_take[h]) begin
          drain_pend_r[h] <= 1'b1;
          drain_snap_r[h] <= owned[h];
        end else begin
          if (left[h] == '0) drain_pend_r[h] <= 1'b0;
          drain_snap_r[h] <= left[h];
        end
      end
    end
  end

  assign o_drain_done = i_rst_n ? drain_done_r : '0;
  assign o_host_busy  = host_busy_r;

  // Assertions
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_assert
    a_host_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r[h] <= USED_W'(HOST_CAP));
    a_reserve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer[h] && running_r && cand_ok[h] && reserved[h] && (same[h] & offer & cand_ok) == '0
          |-> o_take[h]);
    a_contended :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refused_r && used_r[h] >= USED_W'(FAIR_SHARE) |-> !o_take[h]);
    a_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held[h] && used_r[h] >= USED_W'(FAIR_SHARE) |-> !o_take[h]);
  end
  a_no_overdraw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_take[NUM_HOSTS-1:0] & ~reserved
  ) <= 32'(shared_free));
  a_take_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(alloc) == $countones(o_take));
  a_pools_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(wb_take && o_evict_take) &&
        (!wb_take || 32'(int_cand_id_r) < HOST_TRACKERS + SCRUB_TRACKERS) &&
        (!o_evict_take || 32'(ev_cand_id_r) >= HOST_TRACKERS + SCRUB_TRACKERS));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc & busy) == '0);

endmodule
