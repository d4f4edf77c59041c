// Snoop filter testbench

`timescale 1ns / 1ps

module tb_coh
  import jpm_pkg::*;
  import jpm_coh_pkg::*;
#(
    parameter int EXTENT_LOG2 = 12,
    parameter int DEVICE_LOG2 = 23,
    parameter int FILTER_SETS = 2,
    parameter int FILTER_WAYS = 2
);

  localparam int TRACKERS = HOST_TRK + SCRUB_TRK + COH_TRK;
  localparam int EVICT_BASE = HOST_TRK + SCRUB_TRK;
  localparam int SWEEP_BASE = EVICT_BASE + EVICT_TRK;
  localparam int LINE_OFF_W = EXTENT_LOG2 - 6;
  localparam int SETS_LOG2 = $clog2(FILTER_SETS);
  localparam int RAM_ADDR_W = FILTER_SETS > 1 ? SETS_LOG2 : 1;
  localparam int MAX_LINES = 4096;
  localparam int KEYS = NUM_AXI * FILTER_SETS;

  // A way is a code word of 45 - log2(FILTER_SETS) bits, way w at bit w times that
  localparam int WAY_BITS = 45 - SETS_LOG2;
  localparam int WORD_W = FILTER_WAYS * WAY_BITS;

  localparam int P_FREE = 0;
  localparam int P_CHAIN = 1;
  localparam int P_LOOK = 2;
  localparam int P_SNOOP = 3;
  localparam int P_VICTIM = 4;
  localparam int P_FULL = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Ports of the filter
  logic [NUM_AXI-1:0] look_valid = '0;
  coh_req_t [NUM_AXI-1:0] look = '0;
  logic [NUM_AXI-1:0] look_ready;
  logic [NUM_AXI-1:0] res_valid;
  coh_rsp_t [NUM_AXI-1:0] res;
  logic [NUM_AXI-1:0] set_free_valid;
  logic [NUM_AXI-1:0][8:0] set_free_set;
  logic [NUM_HOSTS-1:0] done_valid;
  snoop_done_t [NUM_HOSTS-1:0] done;
  shx_entry_t [SHX_ENTRIES-1:0] shx = '0;
  logic [NUM_HOSTS-1:0] snoop_valid;
  snoop_t [NUM_HOSTS-1:0] snoop;
  logic [NUM_HOSTS-1:0] snoop_ready = '0;
  logic [NUM_HOSTS-1:0] ans_valid = '0;
  snoop_ans_t [NUM_HOSTS-1:0] ans = '0;
  logic [NUM_HOSTS-1:0] drop_valid;
  snoop_slot_t [NUM_HOSTS-1:0] drop_slot;
  logic [NUM_HOSTS-1:0] coh_fail;
  logic [NUM_HOSTS-1:0][3:0] coh_reason;
  logic [NUM_HOSTS-1:0] fail_stop = '0;
  logic [NUM_HOSTS-1:0] ans_pending = '0;
  logic [NUM_HOSTS-1:0] flit_running = '1;
  logic [NUM_HOSTS-1:0] credit_full = '0;
  logic [15:0] snoop_timeout = '0;
  logic clearing;
  logic lost;
  logic [NUM_HOSTS-1:0][5:0] snoops_out;
  logic [NUM_HOSTS-1:0] snoop_sent;
  logic [NUM_HOSTS-1:0] snoop_data;
  logic [NUM_AXI-1:0] sram_sec;
  logic [NUM_AXI-1:0] err_valid;
  err_rec_t [NUM_AXI-1:0] err;
  logic sweep_valid = 1'b0;
  logic [HOST_W-1:0] sweep_host = '0;
  logic sweep_leave = 1'b0;
  shx_idx_t sweep_shx = '0;
  logic sweep_ready;
  logic sweep_done;
  logic swe_valid;
  sweep_entry_t swe;
  logic swe_ready = 1'b1;
  logic sweep_trk_busy = 1'b0;
  logic coh_clear = 1'b0;

  jpm_coh #(
      .EXTENT_LOG2(EXTENT_LOG2),
      .DEVICE_LOG2(DEVICE_LOG2),
      .FILTER_SETS(FILTER_SETS),
      .FILTER_WAYS(FILTER_WAYS),
      .TRACKERS   (TRACKERS)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_look_valid       (look_valid),
      .i_look             (look),
      .o_look_ready       (look_ready),
      .o_res_valid        (res_valid),
      .o_res              (res),
      .o_set_free_valid   (set_free_valid),
      .o_set_free_set     (set_free_set),
      .o_snoop_done_valid (done_valid),
      .o_snoop_done       (done),
      .i_shx              (shx),
      .i_sweep_valid      (sweep_valid),
      .i_sweep_host       (sweep_host),
      .i_sweep_leave      (sweep_leave),
      .i_sweep_shx        (sweep_shx),
      .o_sweep_ready      (sweep_ready),
      .o_sweep_done       (sweep_done),
      .o_swe_valid        (swe_valid),
      .o_swe              (swe),
      .i_swe_ready        (swe_ready),
      .i_sweep_trk_busy   (sweep_trk_busy),
      .i_coh_clear        (coh_clear),
      .o_snoop_valid      (snoop_valid),
      .o_snoop            (snoop),
      .i_snoop_ready      (snoop_ready),
      .i_snoop_ans_valid  (ans_valid),
      .i_snoop_ans        (ans),
      .o_snoop_drop_valid (drop_valid),
      .o_snoop_drop_slot  (drop_slot),
      .o_coh_fail         (coh_fail),
      .o_coh_reason       (coh_reason),
      .i_fail_stop        (fail_stop),
      .i_snoop_ans_pending(ans_pending),
      .i_flit_running     (flit_running),
      .i_snoop_credit_full(credit_full),
      .i_snoop_timeout    (snoop_timeout),
      .o_clearing         (clearing),
      .o_lost             (lost),
      .o_snoops_out       (snoops_out),
      .o_snoop_sent       (snoop_sent),
      .o_snoop_data       (snoop_data),
      .o_sram_sec         (sram_sec),
      .o_err_valid        (err_valid),
      .o_err              (err)
  );

  always #1 clk = ~clk;

  // Run state
  int cycle = 0;
  int errors = 0;
  string test_name;
  int watchdog = 400_000;

  // Line pool and its shared extents
  dline_t pool[MAX_LINES];
  int pool_key[MAX_LINES];
  int pool_size = 0;
  int line_of[dline_t];
  int key_lines[KEYS][$];
  int ext_count = 0;

  // Reference filter, one entry per line
  bit m_valid[MAX_LINES];
  host_mask_t m_holders[MAX_LINES];
  bit m_excl[MAX_LINES];
  bit m_evict[MAX_LINES];
  bit m_lost = 1'b0;

  // Trackers
  int t_phase[TRACKERS];
  coh_kind_e t_kind[TRACKERS];
  int t_host[TRACKERS];
  int t_line[TRACKERS];
  host_mask_t t_left[TRACKERS];
  int t_wait[TRACKERS];
  int t_victim[TRACKERS];
  int t_way[TRACKERS];
  int t_key[TRACKERS];
  bit t_cancel[TRACKERS];
  int t_accept[TRACKERS];
  int chain[MAX_LINES][$];
  int look_q[NUM_AXI][$];
  int presented[NUM_AXI] = '{default: -1};
  bit answering[NUM_HOSTS] = '{default: 1'b0};
  int inflight[NUM_AXI][$];
  int evict_wait_q[$];
  int set_free_q[NUM_AXI][$];
  int set_free_cycle[NUM_AXI][$];

  // Snoops decided and not yet sent, per host
  int es_trk[NUM_HOSTS][$];
  int es_line[NUM_HOSTS][$];
  bit es_excl[NUM_HOSTS][$];
  int es_cycle[NUM_HOSTS][$];

  // Snoops at the host, by id
  bit o_busy[NUM_HOSTS][SNOOP_IDS];
  int o_trk[NUM_HOSTS][SNOOP_IDS];
  int o_line[NUM_HOSTS][SNOOP_IDS];
  bit o_excl[NUM_HOSTS][SNOOP_IDS];
  int o_due[NUM_HOSTS][SNOOP_IDS];

  // Completions and errors the filter owes
  int ed_trk[NUM_HOSTS][$];
  bit ed_data[NUM_HOSTS][$];
  int ed_slot[NUM_HOSTS][$];
  bit ed_poison[NUM_HOSTS][$];
  int ed_cycle[NUM_HOSTS][$];
  int ef_reason[NUM_HOSTS][$];
  int edrop_slot[NUM_HOSTS][$];

  // Traffic settings of the running test
  bit generate_on = 1'b0;
  int gen_percent = 40;
  int active_limit = 64;
  int kind_weights[8] = '{35, 25, 10, 12, 0, 0, 4, 4};
  int cancel_percent = 10;
  int ready_percent[NUM_HOSTS] = '{default: 70};
  int answer_delay_max[NUM_HOSTS] = '{default: 20};
  int look_gap_percent = 20;
  int bad_answer_percent = 0;
  bit quiet_host[NUM_HOSTS] = '{default: 1'b0};

  // Observed counts
  int results = 0;
  int results_by_res[8] = '{default: 0};
  int snoops_sent = 0;
  int dones_seen = 0;
  int sec_seen[NUM_AXI] = '{default: 0};
  int err_seen[$];
  int err_slice[$];
  int last_result_cycle[NUM_AXI] = '{default: -1};
  int first_accept_cycle[NUM_AXI] = '{default: -1};
  int accepted[NUM_AXI] = '{default: 0};
  int result_count[NUM_AXI] = '{default: 0};
  int last_key_cycle[KEYS];
  int min_same_gap = 1_000_000;
  int min_other_gap = 1_000_000;
  int poison_seen = 0;
  int fails_seen = 0;
  int clearing_cycles = 0;
  int shared_cycles = 0;
  int min_latency = 1_000_000;
  int min_snoop_delay = 1_000_000;
  int timeout_cycle[NUM_HOSTS] = '{default: -1};
  int first_snoop_cycle[NUM_HOSTS] = '{default: -1};

  // Sweeps
  bit sw_running = 1'b0;
  int sw_host = 0;
  bit sw_leave = 1'b0;
  int sw_entry = 0;
  int sw_start_cycle = -1;
  int sw_done_cycle = -1;
  int sw_dones = 0;
  int sw_ready_percent = 100;
  bit sw_ready_off = 1'b0;
  int sw_stall_cycles = 0;
  int sw_found[int];
  bit sw_touched[int];

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Slice, set and key of a line, from the specification's address split
  function automatic int slice_of(dline_t dline);
    return int'(dline[3:2]);
  endfunction

  function automatic int set_of(dline_t dline);
    logic [PLINE_W-1:0] pline;
    pline = {dline[DLINE_W-1:4], dline[1:0]};
    return int'(pline % FILTER_SETS);
  endfunction

  function automatic int key_of(dline_t dline);
    return slice_of(dline) * FILTER_SETS + set_of(dline);
  endfunction

  function automatic int device_extent(dline_t dline);
    return int'(dline >> LINE_OFF_W);
  endfunction

  // Host line address of a line at a host's own extent index
  function automatic haddr_t host_addr(int line, int host);
    haddr_t addr;
    addr = '0;
    for (int entry = 0; entry < ext_count; entry++) begin
      if (int'(shx[entry].dev) == device_extent(pool[line])) begin
        addr = (haddr_t'(shx[entry].index[host]) << LINE_OFF_W) |
            haddr_t'(pool[line][LINE_OFF_W-1:0]);
      end
    end
    return addr;
  endfunction

  // Share extents with every host at distinct indexes, and make the pool from them
  task automatic make_pool(int extents, int offsets, bit spread = 1'b0);
    int stride;
    stride = 4 * FILTER_SETS / (1 << LINE_OFF_W);
    if (stride < 1 || spread) stride = 1;
    shx = '0;
    ext_count = extents;
    for (int entry = 0; entry < extents; entry++) begin
      shx[entry].valid  = 1'b1;
      shx[entry].dev    = ext_idx_t'(3 + entry * stride);
      shx[entry].member = '1;
      shx[entry].rw     = '1;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        shx[entry].index[host] = ext_idx_t'(100 * host + 7 * entry + 1);
      end
    end
    pool_size = 0;
    line_of.delete();
    for (int key = 0; key < KEYS; key++) key_lines[key].delete();
    for (int entry = 0; entry < extents; entry++) begin
      for (int offset = 0; offset < offsets; offset++) begin
        dline_t dline;
        dline = (dline_t'(shx[entry].dev) << LINE_OFF_W) | dline_t'(offset);
        pool[pool_size] = dline;
        pool_key[pool_size] = key_of(dline);
        line_of[dline] = pool_size;
        key_lines[key_of(dline)].push_back(pool_size);
        m_valid[pool_size] = 1'b0;
        pool_size++;
      end
    end
    $display("pool of %0d lines in %0d shared extents", pool_size, extents);
  endtask

  function automatic void model_clear();
    for (int line = 0; line < MAX_LINES; line++) begin
      m_valid[line] = 1'b0;
      m_holders[line] = '0;
      m_excl[line] = 1'b0;
      m_evict[line] = 1'b0;
    end
  endfunction

  // Lines of a set that hold a way
  function automatic int used_ways(int key);
    int count;
    count = 0;
    for (int index = 0; index < key_lines[key].size(); index++)
    if (m_valid[key_lines[key][index]]) count++;
    return count;
  endfunction

  function automatic bit victim_possible(int key);
    for (int index = 0; index < key_lines[key].size(); index++) begin
      if (m_valid[key_lines[key][index]] && !m_evict[key_lines[key][index]]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Free an entry; an evicting way keeps its line and reservation
  function automatic void model_free(int line);
    m_holders[line] = '0;
    m_excl[line] = 1'b0;
    if (!m_evict[line]) m_valid[line] = 1'b0;
  endfunction

  // Record a holder for a line that has no entry, or name the outcome that stops it
  function automatic coh_res_e model_install(int line, int host, bit own, coh_rsp_t actual);
    int key;
    key = pool_key[line];
    if (m_valid[line] || used_ways(key) < FILTER_WAYS) begin
      if (!m_valid[line]) m_evict[line] = 1'b0;
      m_valid[line] = 1'b1;
      m_holders[line] = host_mask_t'(1) << host;
      m_excl[line] = own;
      return CR_GO;
    end
    if (!victim_possible(key)) return CR_FULL;
    if (actual.res == CR_VICTIM) begin
      if (!line_of.exists(actual.victim)) begin
        fail($sformatf("victim %0h is no line of the test", actual.victim));
      end else begin
        int victim;
        victim = line_of[actual.victim];
        if (pool_key[victim] != key || !m_valid[victim] || m_evict[victim])
          fail($sformatf("victim %0h may not be chosen", actual.victim));
        else m_evict[victim] = 1'b1;
      end
    end
    return CR_VICTIM;
  endfunction

  // Apply the rule table to the reference filter and give the expected result
  function automatic void model_lookup(int trk, coh_rsp_t actual, output coh_res_e exp_res,
                                       output host_mask_t exp_snoop, output host_mask_t exp_poison,
                                       output host_mask_t excl_mask);
    int line;
    host_mask_t requester;
    host_mask_t holders;
    host_mask_t snooped;
    bit entry;
    line = t_line[trk];
    requester = host_mask_t'(1) << t_host[trk];
    holders = m_valid[line] ? m_holders[line] : '0;
    entry = holders != '0;
    snooped = '0;
    exp_res = CR_GO;
    excl_mask = entry && m_excl[line] ? holders : '0;

    if (m_lost) begin
      exp_res = CR_ERROR;
      exp_snoop = '0;
      exp_poison = '0;
      return;
    end

    case (t_kind[trk])
      CK_RD_REQ: begin
        if (!entry) exp_res = model_install(line, t_host[trk], 1'b0, actual);
        else if (m_excl[line] && holders != requester) begin
          snooped = holders;
          m_holders[line] = requester;
          m_excl[line] = 1'b0;
        end else begin
          m_holders[line] = holders | requester;
          m_excl[line] = 1'b0;
        end
      end
      CK_RD_OWN: begin
        if (!entry) exp_res = model_install(line, t_host[trk], 1'b1, actual);
        else begin
          snooped = holders & ~requester;
          m_holders[line] = requester;
          m_excl[line] = 1'b1;
        end
      end
      CK_WRITE: begin
        if (entry) begin
          snooped = holders;
          model_free(line);
        end
      end
      CK_WB: begin
        if (entry && m_excl[line] && holders == requester) model_free(line);
        else exp_res = CR_STALE;
      end
      CK_EVICT1: begin
        if (!m_valid[line] || !m_evict[line])
          fail($sformatf("eviction of line %0h that is not evicting", pool[line]));
        if (entry) begin
          snooped = holders;
          model_free(line);
        end
      end
      CK_EVICT2: begin
        int waiting;
        waiting = t_wait[trk];
        if (!m_valid[line] || !m_evict[line] || holders != '0)
          fail($sformatf("second pass on line %0h that is not a free evicting way", pool[line]));
        m_valid[line] = 1'b0;
        m_evict[line] = 1'b0;
        if (!t_cancel[trk]) begin
          m_valid[t_line[waiting]] = 1'b1;
          m_evict[t_line[waiting]] = 1'b0;
          m_holders[t_line[waiting]] = host_mask_t'(1) << t_host[waiting];
          m_excl[t_line[waiting]] = t_kind[waiting] == CK_RD_OWN;
        end
      end
      CK_SWEEP, CK_UNGRANT: begin
        if ((holders & requester) != '0) begin
          if (t_kind[trk] == CK_SWEEP) snooped = requester;
          m_holders[line] = holders & ~requester;
          if (m_holders[line] == '0) model_free(line);
        end
      end
      default: fail("unknown kind");
    endcase

    exp_snoop  = snooped & ~host_mask_t'(fail_stop);
    exp_poison = snooped & host_mask_t'(fail_stop) & excl_mask;
    if (exp_res == CR_GO && (exp_snoop | exp_poison) != '0) exp_res = CR_SNOOP;
  endfunction

  // Tracker life
  function automatic int free_tracker(int first, int last);
    for (int trk = first; trk <= last; trk++) if (t_phase[trk] == P_FREE) return trk;
    return -1;
  endfunction

  function automatic void start_tracker(int trk, coh_kind_e kind, int host, int line);
    t_phase[trk]  = P_CHAIN;
    t_kind[trk]   = kind;
    t_host[trk]   = host;
    t_line[trk]   = line;
    t_left[trk]   = '0;
    t_cancel[trk] = 1'b0;
    chain[line].push_back(trk);
  endfunction

  function automatic void finish_tracker(int trk);
    int line;
    line = t_line[trk];
    if (chain[line].size() == 0 || chain[line][0] != trk)
      fail($sformatf("tracker %0d retires but is not at the head of its line", trk));
    else void'(chain[line].pop_front());
    t_phase[trk] = P_FREE;
  endfunction

  function automatic void enter_queue(int trk);
    t_phase[trk] = P_LOOK;
    look_q[slice_of(pool[t_line[trk]])].push_back(trk);
  endfunction

  function automatic int active_count();
    int count;
    count = 0;
    for (int trk = 0; trk < TRACKERS; trk++) if (t_phase[trk] != P_FREE) count++;
    return count;
  endfunction

  // The lookup's work is done once its snoops are answered
  function automatic void lookup_done(int trk);
    if (t_kind[trk] == CK_EVICT1) begin
      t_kind[trk]   = CK_EVICT2;
      t_cancel[trk] = $urandom_range(0, 99) < cancel_percent;
      enter_queue(trk);
    end else begin
      finish_tracker(trk);
    end
  endfunction

  // Take one result
  function automatic void take_result(int slice, coh_rsp_t actual);
    int trk;
    coh_res_e exp_res;
    host_mask_t exp_snoop;
    host_mask_t exp_poison;
    host_mask_t excl_mask;
    int key;
    results++;
    results_by_res[int'(actual.res)]++;
    result_count[slice]++;
    trk = int'(actual.trk);
    if (inflight[slice].size() == 0) begin
      fail($sformatf("result on slice %0d with no lookup", slice));
      return;
    end
    if (inflight[slice][0] != trk) begin
      fail($sformatf("slice %0d answered tracker %0d, expected %0d", slice, trk, inflight[slice][0]
           ));
      return;
    end
    void'(inflight[slice].pop_front());
    if (cycle - t_accept[trk] < 3)
      fail($sformatf(
           "tracker %0d answered %0d cycles after it was taken", trk, cycle - t_accept[trk]));
    if (cycle - t_accept[trk] < min_latency) min_latency = cycle - t_accept[trk];

    // Time between results of one set and of different sets
    key = pool_key[t_line[trk]];
    if (last_result_cycle[slice] >= 0) begin
      if (last_key_cycle[key] == last_result_cycle[slice]) begin
        if (cycle - last_result_cycle[slice] < min_same_gap)
          min_same_gap = cycle - last_result_cycle[slice];
      end else if (cycle - last_result_cycle[slice] < min_other_gap) begin
        min_other_gap = cycle - last_result_cycle[slice];
      end
    end
    if (last_key_cycle[key] >= 0 && cycle - last_key_cycle[key] < 4)
      fail($sformatf(
           "set %0d of slice %0d answered %0d cycles after its last lookup",
           key % FILTER_SETS,
           slice,
           cycle - last_key_cycle[key]
           ));
    last_key_cycle[key] = cycle;
    last_result_cycle[slice] = cycle;

    if (sw_running && t_kind[trk] != CK_SWEEP) sw_touched[t_line[trk]] = 1'b1;
    model_lookup(trk, actual, exp_res, exp_snoop, exp_poison, excl_mask);
    if (actual.res != exp_res || actual.snoop != exp_snoop || actual.poison != exp_poison) begin
      fail($sformatf(
           "tracker %0d %s host %0d line %0h: result %s snoop %b poison %b, expected %s snoop %b poison %b",
           trk,
           t_kind[trk].name(),
           t_host[trk],
           pool[t_line[trk]],
           actual.res.name(),
           actual.snoop,
           actual.poison,
           exp_res.name(),
           exp_snoop,
           exp_poison
           ));
    end
    poison_seen += $countones(actual.poison);

    // Follow the expected result, so one fault does not cascade
    if (t_kind[trk] == CK_EVICT2) begin
      set_free_q[slice].push_back(key % FILTER_SETS);
      set_free_cycle[slice].push_back(cycle);
      if (t_phase[t_wait[trk]] == P_VICTIM) finish_tracker(t_wait[trk]);
      else fail($sformatf("waiting tracker %0d is not waiting", t_wait[trk]));
      finish_tracker(trk);
      return;
    end
    case (exp_res)
      CR_SNOOP: begin
        t_phase[trk] = P_SNOOP;
        t_left[trk]  = exp_snoop;
        for (int host = 0; host < NUM_HOSTS; host++) begin
          if (exp_snoop[host]) begin
            es_trk[host].push_back(trk);
            es_line[host].push_back(t_line[trk]);
            es_excl[host].push_back(excl_mask[host]);
            es_cycle[host].push_back(cycle);
          end
        end
        if (exp_snoop == '0) lookup_done(trk);
      end
      CR_VICTIM: begin
        t_phase[trk] = P_VICTIM;
        t_way[trk] = int'(actual.way);
        t_victim[trk] = line_of.exists(actual.victim) ? line_of[actual.victim] : 0;
        evict_wait_q.push_back(trk);
      end
      CR_FULL: begin
        t_phase[trk] = P_FULL;
        t_key[trk]   = key;
      end
      CR_ERROR: begin
        if (t_kind[trk] == CK_EVICT1 && t_phase[t_wait[trk]] == P_VICTIM)
          finish_tracker(t_wait[trk]);
        finish_tracker(trk);
      end
      default: lookup_done(trk);
    endcase
  endfunction

  // Hand free eviction trackers to the waiting trackers in order
  function automatic void start_evictions();
    while (evict_wait_q.size() != 0) begin
      int trk;
      int waiting;
      trk = free_tracker(EVICT_BASE, EVICT_BASE + EVICT_TRK - 1);
      if (trk < 0) break;
      waiting = evict_wait_q.pop_front();
      start_tracker(trk, CK_EVICT1, 0, t_victim[waiting]);
      t_wait[trk] = waiting;
      t_way[trk]  = t_way[waiting];
    end
  endfunction

  // Start the head of every chain that may look up
  function automatic void start_heads();
    for (int trk = 0; trk < TRACKERS; trk++) begin
      if (t_phase[trk] == P_CHAIN && chain[t_line[trk]][0] == trk) enter_queue(trk);
    end
  endfunction

  // Make a new request of a random kind, host and line
  function automatic void new_request();
    int total;
    int pick;
    int kind;
    int trk;
    int host;
    total = 0;
    foreach (kind_weights[index]) total += kind_weights[index];
    pick = $urandom_range(0, total - 1);
    kind = 0;
    while (pick >= kind_weights[kind]) begin
      pick -= kind_weights[kind];
      kind++;
    end
    host = $urandom_range(0, NUM_HOSTS - 1);
    if (quiet_host[host] && kind != CK_SWEEP) return;
    if (kind == CK_SWEEP) trk = free_tracker(SWEEP_BASE, SWEEP_BASE + SWEEP_TRK - 1);
    else trk = free_tracker(0, HOST_TRK - 1);
    if (trk < 0) return;
    start_tracker(trk, coh_kind_e'(kind), host, $urandom_range(0, pool_size - 1));
  endfunction

  // Expected snoop that the host receives: one decided earliest, for the same line
  function automatic void take_snoop(int host, snoop_t message);
    int first;
    int found;
    first = -1;
    found = -1;
    for (int index = 0; index < es_cycle[host].size(); index++)
    if (first < 0 || es_cycle[host][index] < first) first = es_cycle[host][index];
    for (int index = 0; index < es_trk[host].size(); index++) begin
      if (found < 0 && es_cycle[host][index] == first && host_addr(
              es_line[host][index], host
          ) == message.addr)
        found = index;
    end
    snoops_sent++;
    if (found < 0) begin
      fail($sformatf(
           "host %0d got BI_SNP %0h id %0d that is not the next decided",
           host,
           message.addr,
           message.id
           ));
      return;
    end
    if (o_busy[host][message.id])
      fail($sformatf("host %0d got id %0d that is outstanding", host, message.id));
    if (cycle - es_cycle[host][found] < min_snoop_delay)
      min_snoop_delay = cycle - es_cycle[host][found];
    if (first_snoop_cycle[host] < 0) first_snoop_cycle[host] = cycle;
    o_busy[host][message.id] = 1'b1;
    o_trk[host][message.id]  = es_trk[host][found];
    o_line[host][message.id] = es_line[host][found];
    o_excl[host][message.id] = es_excl[host][found];
    o_due[host][message.id]  = cycle + $urandom_range(1, answer_delay_max[host]);
    es_trk[host].delete(found);
    es_line[host].delete(found);
    es_excl[host].delete(found);
    es_cycle[host].delete(found);
  endfunction

  function automatic void expect_done(int host, int trk, bit data, int slot, bit poison);
    ed_trk[host].push_back(trk);
    ed_data[host].push_back(data);
    ed_slot[host].push_back(slot);
    ed_poison[host].push_back(poison);
    ed_cycle[host].push_back(cycle);
  endfunction

  // Match a completion against what the filter owes
  function automatic void take_done(int host, snoop_done_t message);
    int found;
    int trk;
    dones_seen++;
    trk   = int'(message.trk);
    found = -1;
    for (int index = 0; index < ed_trk[host].size(); index++)
    if (found < 0 && ed_trk[host][index] == trk) found = index;
    if (int'(message.host) != host)
      fail($sformatf("done of host %0d names host %0d", host, message.host));
    if (found < 0) begin
      fail($sformatf("unexpected snoop done of host %0d for tracker %0d", host, trk));
      return;
    end
    if (message.data != ed_data[host][found] || message.poison != ed_poison[host][found] ||
        (message.data && int'(message.slot) != ed_slot[host][found]))
      fail($sformatf(
           "done of host %0d tracker %0d: data %0d slot %0d poison %0d, expected %0d %0d %0d",
           host,
           trk,
           message.data,
           message.slot,
           message.poison,
           ed_data[host][found],
           ed_slot[host][found],
           ed_poison[host][found]
           ));
    ed_trk[host].delete(found);
    ed_data[host].delete(found);
    ed_slot[host].delete(found);
    ed_poison[host].delete(found);
    ed_cycle[host].delete(found);
    if (!t_left[trk][host]) begin
      fail($sformatf("tracker %0d waits for no snoop of host %0d", trk, host));
      return;
    end
    t_left[trk][host] = 1'b0;
    if (t_left[trk] == '0 && t_phase[trk] == P_SNOOP) lookup_done(trk);
  endfunction

  // Fail-stop a host: every snoop at it or queued for it completes without data
  function automatic void fail_stop_host(int host);
    for (int id = 0; id < SNOOP_IDS; id++) begin
      if (o_busy[host][id]) begin
        expect_done(host, o_trk[host][id], 1'b0, 0, o_excl[host][id]);
        o_busy[host][id] = 1'b0;
      end
    end
    for (int index = 0; index < es_trk[host].size(); index++)
    expect_done(host, es_trk[host][index], 1'b0, 0, es_excl[host][index]);
    es_trk[host].delete();
    es_line[host].delete();
    es_excl[host].delete();
    es_cycle[host].delete();
  endfunction

  // Sample the filter at every rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog) begin
      fail("watchdog expired");
      finish_test();
    end
    if (rst_n) begin
      if (clearing) clearing_cycles++;
      for (int slice = 0; slice < NUM_AXI; slice++) begin
        if (look_valid[slice] && look_ready[slice]) begin
          int trk;
          trk = look_q[slice].pop_front();
          if (trk != presented[slice]) fail("testbench presented a tracker out of order");
          presented[slice] = -1;
          inflight[slice].push_back(trk);
          t_accept[trk] = cycle;
          if (first_accept_cycle[slice] < 0) first_accept_cycle[slice] = cycle;
          accepted[slice]++;
        end
      end
      for (int slice = 0; slice < NUM_AXI; slice++) begin
        if (err_valid[slice]) begin
          err_seen.push_back(int'(err[slice].addr));
          err_slice.push_back(slice);
          if (err[slice].code != ER_FILTER_ECC || err[slice].tag != '0 ||
              int'(err[slice].addr[11:10]) != slice)
            fail($sformatf(
                 "record code %0d addr %0h from slice %0d", err[slice].code, err[slice].addr, slice
                 ));
          m_lost = 1'b1;
        end
        if (sram_sec[slice]) sec_seen[slice]++;
      end
      for (int slice = 0; slice < NUM_AXI; slice++) begin
        if (res_valid[slice]) take_result(slice, res[slice]);
      end
      for (int host = 0; host < NUM_HOSTS; host++) begin
        int deciders;
        deciders = 0;
        for (int slice = 0; slice < NUM_AXI; slice++)
        deciders += int'(res_valid[slice] && res[slice].snoop[host]);
        if (deciders > 1) shared_cycles++;
      end
      for (int slice = 0; slice < NUM_AXI; slice++) begin
        if (set_free_valid[slice]) begin
          int set;
          set = int'(set_free_set[slice]);
          if (set_free_q[slice].size() == 0 || set_free_q[slice][0] != set)
            fail($sformatf("slice %0d freed set %0d after no second pass", slice, set));
          else begin
            void'(set_free_q[slice].pop_front());
            void'(set_free_cycle[slice].pop_front());
          end
          for (int trk = 0; trk < TRACKERS; trk++) begin
            if (t_phase[trk] == P_FULL && t_key[trk] == slice * FILTER_SETS + set) enter_queue(trk);
          end
        end
        if (set_free_cycle[slice].size() != 0 && cycle - set_free_cycle[slice][0] > 8) begin
          fail($sformatf("slice %0d never freed set %0d", slice, set_free_q[slice][0]));
          void'(set_free_q[slice].pop_front());
          void'(set_free_cycle[slice].pop_front());
        end
      end
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (int'(snoops_out[host]) != count_outstanding(
                host
            ) + int'(answering[host]) && !fail_stop[host])
          fail($sformatf(
               "host %0d shows %0d snoops out, the host holds %0d",
               host,
               snoops_out[host],
               count_outstanding(
                   host
               )
               ));
        if (snoop_valid[host] && fail_stop[host])
          fail($sformatf("BI_SNP to fail-stopped host %0d", host));
        if (snoop_valid[host] && snoop_ready[host]) take_snoop(host, snoop[host]);
        if (snoop_sent[host] != (snoop_valid[host] && snoop_ready[host]))
          fail("snoop count pulse wrong");
        if (snoop_data[host] != (ans_valid[host] && ans[host].data))
          fail("snoop data count pulse wrong");
        if (done_valid[host]) take_done(host, done[host]);
        if (coh_fail[host] && coh_reason[host] == FS_SNOOP_TIMEOUT) begin
          if (snoop_timeout == '0) fail($sformatf("host %0d timed out with the timeout off", host));
          if (timeout_cycle[host] < 0) timeout_cycle[host] = cycle;
        end else if (coh_fail[host]) begin
          fails_seen++;
          if (ef_reason[host].size() == 0 || ef_reason[host][0] != int'(coh_reason[host]))
            fail($sformatf("host %0d fail-stop request with reason %0d", host, coh_reason[host]));
          else void'(ef_reason[host].pop_front());
        end
        if (drop_valid[host]) begin
          if (edrop_slot[host].size() == 0 || edrop_slot[host][0] != int'(drop_slot[host]))
            fail($sformatf("host %0d dropped slot %0d", host, drop_slot[host]));
          else void'(edrop_slot[host].pop_front());
        end
        if (ed_cycle[host].size() != 0 && cycle - ed_cycle[host][0] > 2000) begin
          fail($sformatf("host %0d never completed tracker %0d", host, ed_trk[host][0]));
          ed_trk[host].delete(0);
          ed_data[host].delete(0);
          ed_slot[host].delete(0);
          ed_poison[host].delete(0);
          ed_cycle[host].delete(0);
        end
      end
      sample_sweep();
      start_evictions();
      start_heads();
    end
  end

  // Expected shared-extent entry of a swept line
  function automatic int entry_of(dline_t dline);
    for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
      if (shx[entry].valid && int'(shx[entry].dev) == device_extent(dline)) return entry;
    end
    return -1;
  endfunction

  // Take swept lines into sweep trackers, and check the end of the sweep
  function automatic void sample_sweep();
    if (sweep_ready && sw_running) fail("a second sweep could start during the sweep");
    if (swe_valid && !swe_ready && free_tracker(SWEEP_BASE, SWEEP_BASE + SWEEP_TRK - 1) < 0)
      sw_stall_cycles++;
    if (swe_valid && swe_ready) begin
      int line;
      int trk;
      if (!sw_running) fail("swept line with no sweep running");
      if (!line_of.exists(swe.dline)) begin
        fail($sformatf("swept line %0h is no line of the test", swe.dline));
      end else begin
        line = line_of[swe.dline];
        if (sw_found.exists(line)) fail($sformatf("line %0h swept twice", swe.dline));
        sw_found[line] = cycle;
        if (int'(swe.host) != sw_host || swe.leave != sw_leave)
          fail($sformatf("swept line %0h for host %0d leave %0b", swe.dline, swe.host, swe.leave));
        if (int'(swe.shx) != (sw_leave ? sw_entry : entry_of(swe.dline)))
          fail($sformatf("swept line %0h names entry %0d", swe.dline, swe.shx));
        trk = free_tracker(SWEEP_BASE, SWEEP_BASE + SWEEP_TRK - 1);
        if (trk < 0) fail("swept line taken with every sweep tracker busy");
        else start_tracker(trk, CK_SWEEP, sw_host, line);
      end
    end
    if (sweep_done) begin
      if (!sw_running) fail("sweep done with no sweep running");
      if (sweep_trk_busy) fail("sweep done while a sweep tracker is busy");
      sw_running = 1'b0;
      sw_done_cycle = cycle;
      sw_dones++;
    end
  endfunction

  // Offer sweep trackers while one is free
  always @(negedge clk) begin
    swe_ready <= !sw_ready_off && free_tracker(SWEEP_BASE, SWEEP_BASE + SWEEP_TRK - 1) >= 0 &&
        $urandom_range(0, 99) < sw_ready_percent;
    sweep_trk_busy <= active_in(SWEEP_BASE, SWEEP_BASE + SWEEP_TRK - 1);
  end

  function automatic bit host_active(int host);
    for (int trk = 0; trk < HOST_TRK; trk++) if (t_phase[trk] != P_FREE && t_host[trk] == host) return 1'b1;
    for (int trk = EVICT_BASE; trk < SWEEP_BASE; trk++)
    if (t_phase[trk] != P_FREE && t_host[t_wait[trk]] == host) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit active_in(int first, int last);
    for (int trk = first; trk <= last; trk++) if (t_phase[trk] != P_FREE) return 1'b1;
    return 1'b0;
  endfunction

  // Start a sweep and wait until the filter takes it
  task automatic start_sweep(int host, bit leave, int entry);
    @(negedge clk);
    while (!sweep_ready) @(negedge clk);
    sw_found.delete();
    sw_touched.delete();
    sw_host = host;
    sw_leave = leave;
    sw_entry = entry;
    sweep_valid <= 1'b1;
    sweep_host <= HOST_W'(host);
    sweep_leave <= leave;
    sweep_shx <= shx_idx_t'(entry);
    @(posedge clk);
    @(negedge clk);
    sw_running = 1'b1;
    sw_start_cycle = cycle;
    sweep_valid <= 1'b0;
  endtask

  task automatic wait_sweep(int limit);
    int start;
    start = cycle;
    while (sw_running && cycle - start < limit) @(posedge clk);
    if (sw_running) fail($sformatf("sweep not done after %0d cycles", limit));
  endtask

  // Lines of the reference filter that a sweep must find
  function automatic void sweep_scope(int host, bit leave, int entry, ref bit scope[int]);
    scope.delete();
    for (int line = 0; line < pool_size; line++) begin
      if (m_valid[line] && m_holders[line][host] &&
          (!leave || device_extent(pool[line]) == int'(shx[entry].dev)))
        scope[line] = 1'b1;
    end
  endfunction

  function automatic int holder_lines(int host, bit leave, int entry);
    bit scope[int];
    sweep_scope(host, leave, entry, scope);
    return scope.size();
  endfunction

  function automatic void check_found(ref bit scope[int]);
    foreach (scope[line])
    if (!sw_found.exists(line)) fail($sformatf("line %0h not swept", pool[line]));
    foreach (sw_found[line])
    if (!scope.exists(line)) fail($sformatf("line %0h swept out of scope", pool[line]));
  endfunction

  function automatic int count_outstanding(int host);
    int count;
    count = 0;
    for (int id = 0; id < SNOOP_IDS; id++) if (o_busy[host][id]) count++;
    return count;
  endfunction

  // Drive the filter between edges
  always @(negedge clk) begin
    if (rst_n) begin
      if (generate_on && $urandom_range(0, 99) < gen_percent && active_count() < active_limit)
        new_request();

      // Lookups, each held until it is taken
      for (int slice = 0; slice < NUM_AXI; slice++) begin
        if (presented[slice] < 0) begin
          if (look_q[slice].size() != 0 && $urandom_range(0, 99) >= look_gap_percent) begin
            int trk;
            coh_req_t request;
            trk = look_q[slice][0];
            request = '0;
            request.trk = trk_id_t'(trk);
            request.kind = t_kind[trk];
            request.host = HOST_W'(t_host[trk]);
            request.dline = pool[t_line[trk]];
            request.shx = shx_idx_t'(0);
            request.way = FILTER_WAY_W'(t_way[trk]);
            if (trk >= EVICT_BASE && trk < SWEEP_BASE) begin
              request.wait_trk = trk_id_t'(t_wait[trk]);
              request.wait_host = HOST_W'(t_host[t_wait[trk]]);
              request.wait_own = t_kind[t_wait[trk]] == CK_RD_OWN;
              request.wait_cancel = t_cancel[trk];
              request.wait_dline = pool[t_line[t_wait[trk]]];
            end
            look_valid[slice] <= 1'b1;
            look[slice] <= request;
            presented[slice] = trk;
          end else begin
            look_valid[slice] <= 1'b0;
          end
        end
      end

      // Host ports take snoops and answer them in any order
      for (int host = 0; host < NUM_HOSTS; host++) begin
        int ready_ids[$];
        ready_ids.delete();
        snoop_ready[host] <= $urandom_range(0, 99) < ready_percent[host];
        ans_valid[host]   <= 1'b0;
        answering[host] = 1'b0;
        if (!fail_stop[host] || ans_pending[host]) begin
          for (int id = 0; id < SNOOP_IDS; id++)
          if (o_busy[host][id] && o_due[host][id] <= cycle) ready_ids.push_back(id);
          if ($urandom_range(0, 999) < 10 * bad_answer_percent) begin
            // An answer whose id is not outstanding
            int id;
            snoop_ans_t message;
            id = $urandom_range(0, 1) != 0 ? $urandom_range(SNOOP_IDS, 255) :
                $urandom_range(0, SNOOP_IDS - 1);
            if (id >= SNOOP_IDS || !o_busy[host][id]) begin
              message.id   = tag_t'(id);
              message.data = $urandom_range(0, 1);
              message.slot = snoop_slot_t'($urandom_range(0, 15));
              ans_valid[host] <= 1'b1;
              ans[host] <= message;
              ef_reason[host].push_back(FS_SNOOP_ID);
              if (message.data) edrop_slot[host].push_back(int'(message.slot));
            end
          end else if (ready_ids.size() != 0) begin
            int id;
            snoop_ans_t message;
            id = ready_ids[$urandom_range(0, ready_ids.size()-1)];
            message.id = tag_t'(id);
            message.slot = snoop_slot_t'($urandom_range(0, 15));
            if (o_excl[host][id]) message.data = $urandom_range(0, 1);
            else message.data = $urandom_range(0, 99) < bad_answer_percent;
            ans_valid[host] <= 1'b1;
            ans[host] <= message;
            if (message.data && !o_excl[host][id]) begin
              ef_reason[host].push_back(FS_SNOOP_DATA);
              edrop_slot[host].push_back(int'(message.slot));
              expect_done(host, o_trk[host][id], 1'b0, 0, 1'b0);
            end else begin
              expect_done(host, o_trk[host][id], message.data, int'(message.slot), 1'b0);
            end
            o_busy[host][id] = 1'b0;
            answering[host]  = 1'b1;
          end
        end
      end
    end
  end

  task automatic finish_test();
    $display(
        "results %0d (GO %0d, SNOOP %0d, STALE %0d, VICTIM %0d, FULL %0d, ERROR %0d), snoops %0d, dones %0d, poison %0d",
        results, results_by_res[0], results_by_res[1], results_by_res[2], results_by_res[3],
        results_by_res[4], results_by_res[5], snoops_sent, dones_seen, poison_seen);
    $display("MEASURE shortest time from a lookup taken to its result %0d cycles", min_latency);
    if (snoops_sent != 0)
      $display("MEASURE shortest time from a result to its BI_SNP %0d cycles", min_snoop_delay);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
      $error("test failed");
    end
    $finish;
  endtask

  // Wait until every tracker has retired and every snoop has ended
  task automatic drain(int limit);
    int start;
    start = cycle;
    while (cycle - start < limit) begin
      bit busy;
      @(posedge clk);
      busy = active_count() != 0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        busy |= es_trk[host].size() != 0 || ed_trk[host].size() != 0 ||
            count_outstanding(host) != 0;
      end
      for (int slice = 0; slice < NUM_AXI; slice++)
      busy |= inflight[slice].size() != 0 || look_q[slice].size() != 0;
      if (!busy) begin
        repeat (4) @(posedge clk);
        return;
      end
    end
    fail($sformatf("traffic did not drain in %0d cycles, %0d trackers active", limit, active_count()
         ));
    for (int trk = 0; trk < TRACKERS; trk++) begin
      if (t_phase[trk] != P_FREE && errors < 40)
        $display(
            "  tracker %0d phase %0d kind %s line %0h",
            trk,
            t_phase[trk],
            t_kind[trk].name(),
            pool[t_line[trk]]
        );
    end
  endtask

  // Reset and wait for the clearing to end
  task automatic reset_filter();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    clearing_cycles = 0;
    while (clearing) @(posedge clk);
    @(negedge clk);
  endtask

  // Run random traffic for a number of cycles and let it drain
  task automatic run_random(int cycles);
    generate_on = 1'b1;
    repeat (cycles) @(posedge clk);
    generate_on = 1'b0;
    drain(20_000);
  endtask

  // One request, run to its end
  task automatic one_request(coh_kind_e kind, int host, int line);
    int trk;
    trk = free_tracker(0, HOST_TRK - 1);
    start_tracker(trk, kind, host, line);
    drain(2000);
  endtask

  // Invert bits of a filter word in the cycle of its next read, so that read sees them
  task automatic flip_read(int slice, int set, logic [WORD_W-1:0] pattern);
    case (slice)
      0: u_dut.g_slice[0].u_slice.u_ram.flip_next_read(pattern, set);
      1: u_dut.g_slice[1].u_slice.u_ram.flip_next_read(pattern, set);
      2: u_dut.g_slice[2].u_slice.u_ram.flip_next_read(pattern, set);
      default: u_dut.g_slice[3].u_slice.u_ram.flip_next_read(pattern, set);
    endcase
  endtask

  function automatic logic [WORD_W-1:0] way_bit(int way, int position);
    logic [WORD_W-1:0] pattern;
    pattern = '0;
    pattern[way*WAY_BITS+position] = 1'b1;
    return pattern;
  endfunction

  // Tests

  task automatic test_random(int cycles);
    make_pool(4, 16);
    reset_filter();
    run_random(cycles);
    if (results_by_res[CR_VICTIM] == 0 && FILTER_SETS * NUM_AXI * FILTER_WAYS < pool_size)
      fail("no victim was chosen");
    if (results_by_res[CR_SNOOP] == 0) fail("no snoop was sent");
    $display("cycles in which several slices decided snoops of one host: %0d", shared_cycles);
    if (shared_cycles == 0) fail("no two slices snooped one host in the same cycle");
  endtask

  task automatic test_default_size();
    make_pool(16, 16);
    reset_filter();
    run_random(6000);
    if (results_by_res[CR_VICTIM] == 0) fail("no victim was chosen");
  endtask

  // Reset with garbage in every word: the filter must come up clear
  task automatic test_reset();
    make_pool(4, 16);
    rst_n = 1'b0;
    for (int set = 0; set < FILTER_SETS; set++) begin
      for (int slice = 0; slice < NUM_AXI; slice++) begin
        logic [WORD_W-1:0] garbage;
        for (int bit_index = 0; bit_index < WORD_W; bit_index++)
        garbage[bit_index] = $urandom_range(0, 1);
        case (slice)
          0: u_dut.g_slice[0].u_slice.u_ram.flip_word(set, garbage);
          1: u_dut.g_slice[1].u_slice.u_ram.flip_word(set, garbage);
          2: u_dut.g_slice[2].u_slice.u_ram.flip_word(set, garbage);
          default: u_dut.g_slice[3].u_slice.u_ram.flip_word(set, garbage);
        endcase
        @(posedge clk);
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (!clearing) fail("filter not clearing after reset");
    clearing_cycles = 0;
    while (clearing) @(posedge clk);
    @(negedge clk);
    $display("clearing took %0d cycles for %0d sets", clearing_cycles, FILTER_SETS);
    if (clearing_cycles < FILTER_SETS || clearing_cycles > FILTER_SETS + 4 || clearing_cycles > 2048)
      fail($sformatf("clearing took %0d cycles", clearing_cycles));

    // Every line reads as no entry right after the clearing
    for (int line = 0; line < pool_size; line++) begin
      int trk;
      trk = free_tracker(0, HOST_TRK - 1);
      start_tracker(trk, CK_RD_REQ, line % NUM_HOSTS, line);
    end
    drain(5000);
    run_random(3000);
    if (lost || err_seen.size() != 0) fail("coherence lost after reset");
  endtask

  // One lookup a cycle per slice when the sets differ
  task automatic test_rate();
    int count;
    int lines [NUM_AXI] [$];
    int issued[NUM_AXI];
    count = 4000;
    make_pool(17, 1 << LINE_OFF_W, 1'b1);
    reset_filter();
    look_gap_percent = 0;
    foreach (last_key_cycle[key]) last_key_cycle[key] = -1;

    // Each slice cycles through lines of distinct sets, so no lookup waits for a set
    for (int line = 0; line < pool_size; line++) lines[slice_of(pool[line])].push_back(line);
    for (int slice = 0; slice < NUM_AXI; slice++) issued[slice] = 0;

    // Keep every queue full until each slice has had its lookups
    while (issued[0] + issued[1] + issued[2] + issued[3] < NUM_AXI * count) begin
      for (int slice = 0; slice < NUM_AXI; slice++) begin
        while (issued[slice] < count && look_q[slice].size() < 8) begin
          int line;
          int trk;
          line = lines[slice][issued[slice]%lines[slice].size()];
          trk  = free_tracker(0, HOST_TRK - 1);
          if (trk < 0 || chain[line].size() != 0) begin
            fail("the stream has no tracker or meets its own line");
            break;
          end
          start_tracker(trk, CK_RD_REQ, issued[slice] % NUM_HOSTS, line);
          enter_queue(trk);
          issued[slice]++;
        end
      end
      @(negedge clk);
      if (errors != 0) break;
    end
    drain(20_000);
    for (int slice = 0; slice < NUM_AXI; slice++) begin
      int span;
      span = last_result_cycle[slice] - first_accept_cycle[slice] + 1;
      $display(
          "MEASURE slice %0d: %0d lookups in %0d cycles from the first taken to the last result",
          slice, result_count[slice], span);
      if (result_count[slice] != count)
        fail($sformatf("slice %0d gave %0d results", slice, result_count[slice]));
      // One cycle each, three to the first write, and a patrol lookup per 1,024 cycles
      if (span > count + 4 + (count + 1023) / 1024)
        fail($sformatf("slice %0d took %0d cycles for %0d lookups", slice, span, count));
    end
    $display("MEASURE shortest gap between results of different sets %0d cycles", min_other_gap);
    if (min_other_gap != 1) fail("results of different sets never came on consecutive cycles");
  endtask

  // Back-to-back lookups of one set wait for its write
  task automatic test_same_set();
    make_pool(4, 16);
    reset_filter();
    look_gap_percent = 0;
    foreach (last_key_cycle[key]) last_key_cycle[key] = -1;
    for (int round = 0; round < 20; round++) begin
      for (int index = 0; index < 6; index++) begin
        int line;
        int trk;
        line = key_lines[0][index%key_lines[0].size()];
        if (chain[line].size() == 0) begin
          trk = free_tracker(0, HOST_TRK - 1);
          start_tracker(trk, index % 3 == 0 ? CK_RD_OWN : CK_RD_REQ, (round + index) % NUM_HOSTS,
                        line);
        end
        line = key_lines[1%KEYS][index%key_lines[1%KEYS].size()];
        if (chain[line].size() == 0) begin
          trk = free_tracker(0, HOST_TRK - 1);
          start_tracker(trk, CK_RD_REQ, index % NUM_HOSTS, line);
        end
      end
      drain(5000);
    end
    $display("MEASURE shortest gap between results of one set %0d cycles", min_same_gap);
    if (min_same_gap < 4) fail("a set was looked up again count_before its write");
    run_random(3000);
  endtask

  // Single-bit errors are corrected and counted once a read, and written back
  task automatic test_sec();
    int count_before;
    make_pool(4, 16);
    reset_filter();
    run_random(2000);
    for (int round = 0; round < 40; round++) begin
      int line;
      int slice;
      int set;
      int way;
      int other;
      line = $urandom_range(0, pool_size - 1);
      slice = slice_of(pool[line]);
      set = set_of(pool[line]);
      way = $urandom_range(0, FILTER_WAYS - 1);
      other = (way + 1) % FILTER_WAYS;
      count_before = sec_seen[slice];
      if (round % 2 == 0 || FILTER_WAYS == 1)
        flip_read(slice, set, way_bit(way, $urandom_range(0, WAY_BITS - 1)));
      else
        flip_read(slice, set, way_bit(way, $urandom_range(0, WAY_BITS - 1)) | way_bit(
                  other, $urandom_range(0, WAY_BITS - 1)));
      one_request(round % 3 == 0 ? CK_RD_OWN : CK_RD_REQ, round % NUM_HOSTS, line);
      if (sec_seen[slice] - count_before != 1)
        fail($sformatf("%0d corrections counted for one read", sec_seen[slice] - count_before));
      count_before = sec_seen[slice];
      one_request(CK_RD_REQ, (round + 1) % NUM_HOSTS, line);
      if (sec_seen[slice] != count_before) fail("the correction was not written back");
    end
    if (lost) fail("single-bit errors lost coherence");
    run_random(2000);
  endtask

  // The patrol corrects a set that no lookup reads
  task automatic test_patrol();
    int count_before;
    int line;
    int slice;
    int set;
    int start;
    make_pool(4, 16);
    reset_filter();
    run_random(1500);
    line = $urandom_range(0, pool_size - 1);
    slice = slice_of(pool[line]);
    set = set_of(pool[line]);
    count_before = sec_seen[slice];
    flip_read(slice, set, way_bit(0, $urandom_range(0, WAY_BITS - 1)));
    start = cycle;
    while (sec_seen[slice] == count_before && cycle - start < 1024 * FILTER_SETS + 2048)
      @(posedge clk);
    $display("MEASURE patrol corrected the set after %0d cycles", cycle - start);
    if (sec_seen[slice] == count_before) fail("the patrol never corrected the set");

    // The next set in turn is looked up 1,024 cycles later
    count_before = sec_seen[slice];
    flip_read(slice, (set + 1) % FILTER_SETS, way_bit(
              FILTER_WAYS - 1, $urandom_range(0, WAY_BITS - 1)));
    start = cycle;
    while (sec_seen[slice] == count_before && cycle - start < 1100) @(posedge clk);
    $display("MEASURE the next patrol lookup came %0d cycles later", cycle - start);
    if (cycle - start < 1020 || cycle - start > 1028)
      fail("the patrol does not look up a set every 1,024 cycles");

    count_before = sec_seen[slice];
    one_request(CK_RD_REQ, 1, line);
    if (sec_seen[slice] != count_before) fail("the patrol did not write the set back");
    if (lost) fail("coherence lost");
  endtask

  // A double-bit error loses coherence until every member has left
  task automatic test_dbe();
    int line;
    int slice;
    int set;
    int way;
    int first;
    int second;
    make_pool(4, 16);
    reset_filter();
    run_random(2000);
    line = $urandom_range(0, pool_size - 1);
    slice = slice_of(pool[line]);
    set = set_of(pool[line]);
    way = $urandom_range(0, FILTER_WAYS - 1);
    first = $urandom_range(0, WAY_BITS - 1);
    second = (first + $urandom_range(1, WAY_BITS - 1)) % WAY_BITS;
    flip_read(slice, set, way_bit(way, first) | way_bit(way, second));
    one_request(CK_RD_REQ, 2, line);
    if (err_seen.size() != 1)
      fail($sformatf("%0d records for one double-bit error", err_seen.size()));
    else if (err_seen[0] != (slice << 10 | set)) fail($sformatf("record address %0h", err_seen[0]));
    if (!lost) fail("coherence not lost");
    if (results_by_res[CR_ERROR] != 1) fail("the lookup that found the error got no ERROR");

    // Every later lookup answers ERROR with no snoop
    cancel_percent = 0;
    run_random(2000);
    if (!lost) fail("coherence came back with members left");

    // The last member leaves, and the filter waits to be told to clear
    shx = '0;
    repeat (FILTER_SETS + 20) @(posedge clk);
    if (!lost || clearing) fail("filter cleared without a clear request");

    // Clear on the request, after which the filter works again
    clearing_cycles = 0;
    coh_clear <= 1'b1;
    @(posedge clk);
    coh_clear <= 1'b0;
    repeat (FILTER_SETS + 20) @(posedge clk);
    if (lost) fail("coherence still lost after every member left");
    if (clearing_cycles < FILTER_SETS)
      fail($sformatf("filter cleared in %0d cycles", clearing_cycles));
    make_pool(4, 16);
    model_clear();
    m_lost = 1'b0;
    err_seen.delete();
    results_by_res[CR_ERROR] = 0;
    cancel_percent = 10;
    run_random(2000);
    if (results_by_res[CR_ERROR] != 0) fail("ERROR after recovery");
  endtask

  // Snoops of a fail-stopped host complete without data, with poison where it was E
  task automatic test_fail_stop();
    int late;
    make_pool(4, 16);
    reset_filter();
    run_random(2000);

    // Let snoops pile up at host 2, first at the host and then in its queue
    answer_delay_max[2] = 100_000;
    active_limit = 300;
    generate_on = 1'b1;
    repeat (600) @(posedge clk);
    ready_percent[2] = 0;
    repeat (600) @(posedge clk);
    generate_on = 1'b0;
    while (look_q[0].size() + look_q[1].size() + look_q[2].size() + look_q[3].size() +
           inflight[0].size() + inflight[1].size() + inflight[2].size() + inflight[3].size() != 0)
      @(posedge clk);
    @(negedge clk);
    $display("host 2 holds %0d snoops, %0d queued", count_outstanding(2), es_trk[2].size());
    if (count_outstanding(2) == 0 || es_trk[2].size() == 0)
      fail("no snoop waited at host 2 or in its queue");

    // Fail-stop it; its own trackers would be cancelled, so it makes no more requests.
    // Answers of flits taken before the fail-stop still arrive while the port says so.
    fail_stop[2]   = 1'b1;
    ans_pending[2] = 1'b1;
    quiet_host[2]  = 1'b1;
    for (int id = 0; id < SNOOP_IDS; id++) if (o_busy[2][id] && id % 4 == 0) o_due[2][id] = cycle;
    late = count_outstanding(2);
    repeat (20) @(negedge clk);
    late -= count_outstanding(2);
    $display("host 2 answered %0d snoops after its fail-stop", late);
    if (late == 0) fail("no answer came after the fail-stop");
    ans_pending[2] = 1'b0;
    fail_stop_host(2);
    ready_percent[2] = 70;
    active_limit = 64;
    run_random(3000);
    if (poison_seen == 0) fail("no lookup met a fail-stopped E holder");
  endtask

  // Fail-stop a host in the middle of traffic on a small filter, where victims run
  task automatic test_fail_stop_victims();
    make_pool(4, 16);
    reset_filter();
    answer_delay_max[1] = 400;
    generate_on = 1'b1;
    repeat (3000) @(posedge clk);
    generate_on = 1'b0;
    while (look_q[0].size() + look_q[1].size() + look_q[2].size() + look_q[3].size() +
           inflight[0].size() + inflight[1].size() + inflight[2].size() + inflight[3].size() != 0)
      @(posedge clk);
    @(negedge clk);
    $display("host 1 holds %0d snoops, %0d queued", count_outstanding(1), es_trk[1].size());
    fail_stop[1]  = 1'b1;
    quiet_host[1] = 1'b1;
    fail_stop_host(1);
    run_random(5000);
    if (poison_seen == 0) fail("no lookup met a fail-stopped E holder");
    if (results_by_res[CR_VICTIM] == 0) fail("no victim was chosen");
  endtask

  // Unanswered snoops time out after SNOOP_TIMEOUT ticks of 256 cycles that count
  task automatic test_snoop_timeout();
    int limit;
    int start;
    int gate_end;
    bit stopped  [NUM_HOSTS];
    limit = 3;
    make_pool(16, 16);
    reset_filter();
    snoop_timeout = 16'(limit);
    stopped = '{default: 1'b0};

    // Hosts 1 to 3 never answer; host 2 holds every chip class-C credit and host 3's flit layer
    // stops until gate_end
    for (int host = 1; host < NUM_HOSTS; host++) answer_delay_max[host] = 1_000_000;
    start = cycle;
    gate_end = start + 8 * 256;
    credit_full[2] = 1'b1;
    flit_running[3] = 1'b0;
    generate_on = 1'b1;
    while (cycle < start + 20 * 256) begin
      @(negedge clk);
      if (cycle >= start + 1500) generate_on = 1'b0;
      if (cycle == gate_end) begin
        credit_full[2]  = 1'b0;
        flit_running[3] = 1'b1;
      end

      // Stop a port that asked for it, as the port does a cycle later
      for (int host = 1; host < NUM_HOSTS; host++) begin
        if (timeout_cycle[host] >= 0 && !stopped[host]) begin
          stopped[host] = 1'b1;
          fail_stop[host] = 1'b1;
          quiet_host[host] = 1'b1;
          fail_stop_host(host);
        end
      end
      if (stopped[1] && stopped[2] && stopped[3]) break;
    end
    generate_on = 1'b0;

    for (int host = 1; host < NUM_HOSTS; host++) begin
      int earliest;
      int latest;
      $display("MEASURE host %0d: first BI_SNP at %0d, timeout request at %0d", host,
               first_snoop_cycle[host], timeout_cycle[host]);
      if (first_snoop_cycle[host] < 0) begin
        fail($sformatf("host %0d was never snooped", host));
        continue;
      end
      if (timeout_cycle[host] < 0) begin
        fail($sformatf("host %0d never timed out", host));
        continue;
      end
      earliest = first_snoop_cycle[host] + (limit - 1) * 256;
      latest   = first_snoop_cycle[host] + limit * 256 - 1;
      if (host != 1) begin
        if (first_snoop_cycle[host] >= gate_end)
          fail($sformatf("host %0d first snooped after the gate", host));
        earliest = gate_end + (limit - 1) * 256;
        latest   = gate_end + limit * 256 - 1;
      end
      if (timeout_cycle[host] < earliest || timeout_cycle[host] > latest)
        fail($sformatf(
             "host %0d timed out at %0d, expected %0d to %0d",
             host,
             timeout_cycle[host],
             earliest,
             latest
             ));
    end
    if (timeout_cycle[0] >= 0) fail("host 0, which answers, timed out");
  endtask

  // Slow hosts: snoops back up in the queues, which never hold up a lookup
  task automatic test_snoop_backlog();
    int deepest;
    make_pool(16, 1 << LINE_OFF_W);
    reset_filter();
    ready_percent = '{default: 0};
    answer_delay_max = '{default: 200};
    active_limit = HOST_TRK;
    gen_percent = 90;
    deepest = 0;
    generate_on = 1'b1;
    for (int step = 0; step < 20_000; step++) begin
      @(posedge clk);
      for (int host = 0; host < NUM_HOSTS; host++)
      if (es_trk[host].size() > deepest) deepest = es_trk[host].size();
      if (step == 8000) ready_percent = '{default: 5};
    end
    generate_on   = 1'b0;
    ready_percent = '{default: 70};
    drain(40_000);
    $display("MEASURE deepest snoop queue %0d", deepest);
    if (deepest <= SNOOP_IDS) fail("no snoop queue held more than the snoop table");
  endtask

  // Bad answers ask for a fail-stop and drop their data
  task automatic test_snoop_errors();
    make_pool(4, 16);
    reset_filter();
    bad_answer_percent = 5;
    generate_on = 1'b1;
    repeat (5000) @(posedge clk);
    bad_answer_percent = 0;
    generate_on = 1'b0;
    drain(20_000);
    if (fails_seen == 0) fail("no bad answer was judged");
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (ef_reason[host].size() != 0)
        fail($sformatf("host %0d owes %0d fail-stop requests", host, ef_reason[host].size()));
      if (edrop_slot[host].size() != 0)
        fail($sformatf("host %0d owes %0d drops", host, edrop_slot[host].size()));
    end
  endtask


  // A leave sweep finds exactly the lines of the extent that name the host
  task automatic test_sweep_leave();
    bit scope[int];
    int others;
    make_pool(4, 16);
    reset_filter();
    kind_weights[CK_SWEEP] = 0;
    kind_weights[CK_UNGRANT] = 0;
    run_random(3000);
    sweep_scope(1, 1'b1, 2, scope);
    others = holder_lines(1, 1'b0, 0) - scope.size();
    $display("host 1 holds %0d lines of entry 2 and %0d others", scope.size(), others);
    if (scope.size() == 0) fail("host 1 holds no line of entry 2 to sweep");
    sw_ready_percent = 60;
    start_sweep(1, 1'b1, 2);
    wait_sweep(20_000);
    check_found(scope);
    $display("MEASURE leave sweep took %0d cycles for %0d lines", sw_done_cycle - sw_start_cycle,
             sw_found.size());
    if (holder_lines(1, 1'b1, 2) != 0) fail("host 1 still holds lines of entry 2");
    if (holder_lines(1, 1'b0, 0) != others) fail("the leave sweep changed other extents");

    // A sweep that finds nothing ends after its walk
    start_sweep(1, 1'b1, 2);
    wait_sweep(20_000);
    if (sw_found.size() != 0) fail("second sweep found lines");
    if (sw_done_cycle - sw_start_cycle > 3 * FILTER_SETS + 8)
      fail($sformatf("empty walk took %0d cycles", sw_done_cycle - sw_start_cycle));
    run_random(2000);
  endtask

  // A fail-stop sweep covers every extent, and poisons the lines the host held E
  task automatic test_sweep_fail_stop();
    bit scope[int];
    int excl_lines;
    int poison_before;
    make_pool(4, 16);
    reset_filter();
    kind_weights[CK_SWEEP] = 0;
    kind_weights[CK_UNGRANT] = 0;
    run_random(3000);
    sweep_scope(2, 1'b0, 0, scope);
    excl_lines = 0;
    foreach (scope[line]) if (m_excl[line]) excl_lines++;
    $display("host 2 holds %0d lines, %0d of them E", scope.size(), excl_lines);
    if (scope.size() == 0 || excl_lines == 0) fail("host 2 holds no E line to sweep");
    fail_stop[2]  = 1'b1;
    quiet_host[2] = 1'b1;
    fail_stop_host(2);
    poison_before = poison_seen;
    start_sweep(2, 1'b0, 0);
    wait_sweep(20_000);
    check_found(scope);
    if (holder_lines(2, 1'b0, 0) != 0) fail("host 2 still holds lines");
    if (poison_seen - poison_before != excl_lines)
      fail($sformatf("%0d poisoned lines, expected %0d", poison_seen - poison_before, excl_lines));
    run_random(2000);
  endtask

  // Lookups of other hosts run on the same sets while a fail-stop sweep walks
  task automatic test_sweep_traffic();
    bit scope[int];
    int results_before;
    make_pool(4, 16);
    reset_filter();
    kind_weights[CK_SWEEP] = 0;
    kind_weights[CK_UNGRANT] = 0;
    run_random(3000);
    for (int round = 0; round < 6; round++) begin
      int host;
      host = round % NUM_HOSTS;
      generate_on = 1'b1;
      repeat (1500) @(posedge clk);

      // Quiet the host first, because a unit test has no tracker to cancel its requests
      quiet_host[host] = 1'b1;
      while (host_active(host)) @(posedge clk);
      @(negedge clk);
      fail_stop[host] = 1'b1;
      fail_stop_host(host);
      sweep_scope(host, 1'b0, 0, scope);
      results_before = results;
      start_sweep(host, 1'b0, 0);
      wait_sweep(40_000);
      generate_on = 1'b0;
      drain(20_000);
      $display("round %0d: host %0d held %0d lines, %0d swept, %0d touched, %0d lookups", round,
               host, scope.size(), sw_found.size(), sw_touched.size(), results - results_before);
      foreach (scope[line]) begin
        if (!sw_found.exists(line) && !sw_touched.exists(line))
          fail($sformatf("untouched line %0h of host %0d not swept", pool[line], host));
      end
      foreach (sw_found[line]) begin
        if (!scope.exists(line)) fail($sformatf("line %0h swept but never held", pool[line]));
      end
      if (holder_lines(host, 1'b0, 0) != 0) fail($sformatf("host %0d still holds lines", host));
      if (results - results_before <= sw_found.size())
        fail("no lookup of another host ran during the sweep");
      fail_stop[host]  = 1'b0;
      quiet_host[host] = 1'b0;
    end
  endtask

  // Saturated lookups still give the sweep one read in every 16 cycles
  task automatic test_sweep_prio();
    int count;
    int lines [NUM_AXI] [$];
    int issued[NUM_AXI];
    int walk;
    count = 16 * FILTER_SETS + 2000;
    make_pool(17, 1 << LINE_OFF_W, 1'b1);
    reset_filter();
    look_gap_percent = 0;
    foreach (last_key_cycle[key]) last_key_cycle[key] = -1;
    for (int line = 0; line < pool_size; line++) lines[slice_of(pool[line])].push_back(line);
    for (int slice = 0; slice < NUM_AXI; slice++) issued[slice] = 0;

    // Host 3 holds nothing, so its sweep only walks
    start_sweep(3, 1'b0, 0);
    while (issued[0] + issued[1] + issued[2] + issued[3] < NUM_AXI * count) begin
      for (int slice = 0; slice < NUM_AXI; slice++) begin
        while (issued[slice] < count && look_q[slice].size() < 8) begin
          int line;
          int trk;
          line = lines[slice][issued[slice]%lines[slice].size()];
          trk  = free_tracker(0, HOST_TRK - 1);
          if (trk < 0 || chain[line].size() != 0) begin
            fail("the stream has no tracker or meets its own line");
            break;
          end
          start_tracker(trk, CK_RD_REQ, issued[slice] % 3, line);
          enter_queue(trk);
          issued[slice]++;
        end
      end
      @(negedge clk);
      if (errors != 0) break;
    end
    drain(20_000);
    wait_sweep(100);
    walk = sw_done_cycle - sw_start_cycle;
    $display("MEASURE sweep walk under saturated lookups took %0d cycles for %0d sets", walk,
             FILTER_SETS);
    if (sw_found.size() != 0) fail("the sweep found lines of a host that holds none");
    if (walk < 16 * (FILTER_SETS - 4) || walk > 16 * FILTER_SETS + 32)
      fail($sformatf("walk of %0d cycles, expected about %0d", walk, 16 * FILTER_SETS));
    for (int slice = 0; slice < NUM_AXI; slice++) begin
      int span;
      span = last_result_cycle[slice] - first_accept_cycle[slice] + 1;
      $display("MEASURE slice %0d: %0d lookups in %0d cycles", slice, result_count[slice], span);
      if (result_count[slice] != count)
        fail($sformatf("slice %0d gave %0d results", slice, result_count[slice]));
      // One cycle a lookup, one in 16 to the sweep while it walks, and the patrol
      if (span < count + FILTER_SETS - 2 ||
          span > count + FILTER_SETS + 4 + (span + 1023) / 1024)
        fail($sformatf("slice %0d took %0d cycles for %0d lookups", slice, span, count));
    end
  endtask

  // Sweep trackers that wait for snoops hold up the walk, and nothing is lost
  task automatic test_sweep_stall();
    bit scope[int];
    make_pool(4, 16);
    reset_filter();
    kind_weights[CK_SWEEP] = 0;
    kind_weights[CK_UNGRANT] = 0;
    run_random(3000);
    sweep_scope(0, 1'b0, 0, scope);
    $display("host 0 holds %0d lines", scope.size());
    if (scope.size() <= SWEEP_TRK) fail("too few lines to fill the sweep trackers");

    // No tracker at all for a while: the walk waits and the sweep does not end
    sw_ready_off = 1'b1;
    start_sweep(0, 1'b0, 0);
    repeat (6 * FILTER_SETS + 500) @(posedge clk);
    if (!sw_running || sw_found.size() != 0) fail("the sweep went on without sweep trackers");

    // Then trackers that wait long for host 0's answers
    answer_delay_max[0] = 400;
    sw_ready_off = 1'b0;
    wait_sweep(100_000);
    answer_delay_max[0] = 20;
    check_found(scope);
    $display("MEASURE %0d cycles with a swept line waiting for a sweep tracker", sw_stall_cycles);
    if (sw_stall_cycles == 0) fail("the sweep trackers never all held lines");
    if (holder_lines(0, 1'b0, 0) != 0) fail("host 0 still holds lines");
    run_random(2000);
  endtask

  // A sweep read corrects a single-bit error without writing it back, and a
  // double-bit error loses coherence
  task automatic test_sweep_sec();
    bit scope[int];
    int line;
    int slice;
    int set;
    int count_before;
    int records_before;
    make_pool(4, 16);
    reset_filter();
    kind_weights[CK_SWEEP] = 0;
    kind_weights[CK_UNGRANT] = 0;
    run_random(3000);

    // Entry 5 is an extent with no line, so the sweep reads every set and looks nothing up
    shx[5].valid = 1'b1;
    shx[5].dev = ext_idx_t'(1);
    shx[5].member = '1;
    line = $urandom_range(0, pool_size - 1);
    slice = slice_of(pool[line]);
    set = set_of(pool[line]);
    case (slice)
      0: while (u_dut.g_slice[0].u_slice.patrol_count_r != 8) @(posedge clk);
      1: while (u_dut.g_slice[1].u_slice.patrol_count_r != 8) @(posedge clk);
      2: while (u_dut.g_slice[2].u_slice.patrol_count_r != 8) @(posedge clk);
      default: while (u_dut.g_slice[3].u_slice.patrol_count_r != 8) @(posedge clk);
    endcase
    count_before = sec_seen[slice];
    flip_read(slice, set, way_bit($urandom_range(0, FILTER_WAYS - 1), $urandom_range(0, WAY_BITS - 1)));
    start_sweep(1, 1'b1, 5);
    wait_sweep(1000);
    if (sw_found.size() != 0) fail("the sweep of an empty extent found lines");
    if (sec_seen[slice] - count_before != 1)
      fail($sformatf("%0d corrections counted for the sweep read", sec_seen[slice] - count_before));
    count_before = sec_seen[slice];
    one_request(CK_RD_REQ, 1, line);
    if (sec_seen[slice] - count_before != 1) fail("the sweep wrote the corrected set back");
    count_before = sec_seen[slice];
    one_request(CK_RD_REQ, 2, line);
    if (sec_seen[slice] != count_before) fail("the lookup did not write the set back");
    if (lost) fail("a single-bit error lost coherence");

    // Two bits in one way: the sweep read loses coherence and hands out no line of the set
    sweep_scope(1, 1'b0, 0, scope);
    records_before = err_seen.size();
    flip_read(slice, set, way_bit(0, 1) | way_bit(0, 2));
    start_sweep(1, 1'b0, 0);
    wait_sweep(20_000);
    if (err_seen.size() - records_before != 1)
      fail($sformatf("%0d records for one double-bit error", err_seen.size() - records_before));
    else if (err_seen[records_before] != (slice << 10 | set))
      fail($sformatf("record address %0h", err_seen[records_before]));
    if (!lost) fail("coherence not lost");
    foreach (sw_found[found]) begin
      if (!scope.exists(found)) fail($sformatf("line %0h swept out of scope", pool[found]));
      if (slice_of(pool[found]) == slice && set_of(pool[found]) == set)
        fail($sformatf("line %0h of the broken set swept", pool[found]));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    for (int trk = 0; trk < TRACKERS; trk++) begin
      t_phase[trk] = P_FREE;
      t_way[trk]   = 0;
      t_wait[trk]  = 0;
    end
    foreach (last_key_cycle[key]) last_key_cycle[key] = -1;
    model_clear();
    $display("test %s with %0d sets of %0d ways", test_name, FILTER_SETS, FILTER_WAYS);
    case (test_name)
      "random": test_random(20_000);
      "random_long": test_random(60_000);
      "default_size": test_default_size();
      "reset": test_reset();
      "rate": test_rate();
      "same_set": test_same_set();
      "sec": test_sec();
      "patrol": test_patrol();
      "dbe": test_dbe();
      "fail_stop": test_fail_stop();
      "snoop_errors": test_snoop_errors();
      "snoop_backlog": test_snoop_backlog();
      "fail_stop_victims": test_fail_stop_victims();
      "snoop_timeout": test_snoop_timeout();
      "sweep_leave": test_sweep_leave();
      "sweep_fail_stop": test_sweep_fail_stop();
      "sweep_traffic": test_sweep_traffic();
      "sweep_prio": test_sweep_prio();
      "sweep_stall": test_sweep_stall();
      "sweep_sec": test_sweep_sec();
      default: fail($sformatf("no test %s", test_name));
    endcase
    drain(20_000);
    finish_test();
  end

endmodule
