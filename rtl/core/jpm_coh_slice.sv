// Snoop filter slice

module jpm_coh_slice
  import jpm_pkg::*;
  import jpm_coh_pkg::*;
#(
    parameter int SLICE       = 0,
    parameter int EXTENT_LOG2 = 28,
    parameter int FILTER_SETS = 512,
    parameter int FILTER_WAYS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Coherence queue
    input  logic     i_look_valid,
    input  coh_req_t i_look,
    output logic     o_look_ready,

    // Clearing, one set a cycle while the pipeline is empty
    input logic       i_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [8:0] i_clear_set,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lost coherence, as registered and with this cycle's finds
    input  logic       i_lost,
    input  logic       i_lost_now,
    input  host_mask_t i_fail_stop,
    output logic       o_ded,
    output logic       o_idle,

    // Sweep walk of every set
    input  logic              i_sweep_start,
    input  logic [HOST_W-1:0] i_sweep_host,
    input  logic              i_sweep_leave,
    input  ext_idx_t          i_sweep_dev,
    input  logic              i_sweep_prio,
    output logic              o_sweep_idle,
    output logic              o_swe_valid,
    output dline_t            o_swe_dline,
    input  logic              i_swe_take,

    // Result in the write cycle
    output logic           o_res_valid,
    output coh_rsp_t       o_res,
    output logic           o_set_free_valid,
    output logic     [8:0] o_set_free_set,

    // Snoops decided by the lookup, one per host
    output host_mask_t o_push,
    output host_mask_t o_push_excl,
    output trk_id_t    o_push_trk,
    output dline_t     o_push_dline,

    // Memory status
    output logic     o_sram_sec,
    output logic     o_err_valid,
    output err_rec_t o_err
);

  localparam int SETS_LOG2 = $clog2(FILTER_SETS);
  localparam int SET_W = SETS_LOG2 > 0 ? SETS_LOG2 : 1;
  localparam int RAM_DEPTH = FILTER_SETS > 1 ? FILTER_SETS : 2;
  localparam int WAY_TAG_W = PLINE_W - SETS_LOG2;
  localparam int DATA_W = WAY_TAG_W + COH_WAY_FLAGS_W;
  localparam int CHECK_W = secded_check_w(DATA_W);
  localparam int WAY_BITS = DATA_W + CHECK_W;
  localparam int WORD_W = FILTER_WAYS * WAY_BITS;
  localparam int WAY_W = FILTER_WAY_W;
  localparam int PATROL_W = $clog2(COH_PATROL_CYCLES);
  localparam int QUEUE_W = $bits(coh_req_t);
  localparam int LINE_OFF_W = EXTENT_LOG2 - 6;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [COH_TAG_MAX_W-1:0] tag_t;

  // Set and tag of a device line
  function automatic set_t set_of(input dline_t dline);
    return FILTER_SETS > 1 ? SET_W'(coh_pline(dline)) : '0;
  endfunction

  function automatic tag_t tag_of(input dline_t dline);
    return tag_t'(coh_pline(dline) >> SETS_LOG2);
  endfunction

  // Device line of a way's tag in a set of this slice
  function automatic dline_t line_of(input tag_t tag, input set_t set);
    return coh_dline(PLINE_W'(tag << SETS_LOG2) | PLINE_W'(set), 2'(SLICE));
  endfunction

  // Queue and patrol state
  logic queue_full;
  logic queue_empty;
  logic queue_pop;
  coh_req_t queue_head;
  logic head_valid;
  logic pass_through;
  coh_req_t head;
  set_t head_set;
  logic [PATROL_W-1:0] patrol_count_r;
  logic patrol_pending_r;
  set_t patrol_set_r;
  logic patrol_go;
  logic look_go;
  logic start;
  set_t start_set;
  logic head_waits;
  logic patrol_waits;

  // Pipeline stages
  logic s1_valid_r;
  logic s1_patrol_r;
  coh_req_t s1_req_r;
  set_t s1_set_r;
  logic s2_valid_r;
  logic s2_patrol_r;
  coh_req_t s2_req_r;
  set_t s2_set_r;
  coh_way_t [FILTER_WAYS-1:0] s2_ways_r;
  logic s2_sec_r;
  logic s2_ded_r;
  logic s3_valid_r;
  logic s3_write_r;
  logic s3_res_valid_r;
  coh_rsp_t s3_rsp_r;
  set_t s3_set_r;
  coh_way_t [FILTER_WAYS-1:0] s3_ways_r;
  logic s3_set_free_r;
  host_mask_t s3_push_r;
  host_mask_t s3_push_excl_r;
  dline_t s3_dline_r;
  logic s3_sec_r;
  logic s3_err_r;

  logic [WAY_W-1:0] victim_ptr_r;

  // Sweep walk
  logic walk_r;
  logic walk_issued_r;
  set_t walk_set_r;
  logic [HOST_W-1:0] walk_host_r;
  logic walk_leave_r;
  ext_idx_t walk_dev_r;
  logic sweep_want;
  logic sweep_prio;
  logic sweep_go;
  logic sw1_valid_r;
  set_t sw1_set_r;
  logic sw2_valid_r;
  set_t sw2_set_r;
  coh_way_t [FILTER_WAYS-1:0] sw2_ways_r;
  logic sw2_sec_r;
  logic sw2_ded_r;
  logic [FILTER_WAYS-1:0] sw2_match;
  logic [FILTER_WAYS-1:0] hold_mask_r;
  tag_t [FILTER_WAYS-1:0] hold_tag_r;
  set_t hold_set_r;
  logic [FILTER_WAYS-1:0] hold_first;
  tag_t hold_tag;
  set_t s3_err_set_r;

  // RAM ports
  logic [WORD_W-1:0] read_word;
  logic [WORD_W-1:0] write_word;
  logic ram_we;
  logic [$clog2(RAM_DEPTH)-1:0] ram_waddr;
  logic [$clog2(RAM_DEPTH)-1:0] ram_raddr;

  // Decoded ways at S1
  coh_way_t [FILTER_WAYS-1:0] s1_ways;
  logic [FILTER_WAYS-1:0] s1_sec;
  logic [FILTER_WAYS-1:0] s1_ded;

  // Rule table outputs at S2
  coh_way_t [FILTER_WAYS-1:0] rule_ways;
  coh_res_e rule_res;
  host_mask_t rule_snoop;
  host_mask_t rule_poison;
  host_mask_t rule_excl;
  logic [WAY_W-1:0] rule_way;
  logic rule_victim_taken;
  logic rule_set_free;
  logic s2_lost;
  tag_t victim_tag;

  // Hold lookups in order
  /* verilator lint_off PINCONNECTEMPTY */
  jpm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(COH_QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_look_valid && !queue_full && !pass_through),
      .i_data (i_look),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_look_ready = !queue_full;

  // Offer the arriving lookup at once when the queue is empty, which saves a cycle of an idle lookup
  assign head_valid = !queue_empty || i_look_valid;
  assign head = queue_empty ? i_look : queue_head;
  assign head_set = set_of(head.dline);

  // Wait for a set until the cycle after its write
  always_comb begin
    head_waits   = 1'b0;
    patrol_waits = 1'b0;
    if (s1_valid_r) begin
      head_waits |= s1_set_r == head_set;
      patrol_waits |= s1_set_r == patrol_set_r;
    end
    if (s2_valid_r) begin
      head_waits |= s2_set_r == head_set;
      patrol_waits |= s2_set_r == patrol_set_r;
    end
    if (s3_valid_r) begin
      head_waits |= s3_set_r == head_set;
      patrol_waits |= s3_set_r == patrol_set_r;
    end
  end

  // Choose the start of this cycle, the patrol first. The sweep reads in a
  // cycle with no start, and goes first in one cycle of every 16.
  assign sweep_want = walk_r && !walk_issued_r && !sw1_valid_r && !sw2_valid_r &&
      hold_mask_r == '0 && !i_clear;
  assign sweep_prio = sweep_want && i_sweep_prio;
  assign patrol_go = patrol_pending_r && !i_clear && !i_lost && !patrol_waits && !sweep_prio;
  assign look_go = head_valid && !i_clear && !patrol_go && !head_waits && !sweep_prio;
  assign queue_pop = look_go && !queue_empty;
  assign pass_through = look_go && queue_empty;
  assign start = patrol_go || look_go;
  assign start_set = patrol_go ? patrol_set_r : head_set;
  assign sweep_go = sweep_want && !start;

  // Time the patrol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      patrol_count_r   <= '0;
      patrol_pending_r <= 1'b0;
      patrol_set_r     <= '0;
    end else begin
      if (!i_clear) begin
        patrol_count_r <= patrol_count_r + 1'b1;
      end
      if (!i_clear && &patrol_count_r) begin
        patrol_pending_r <= !i_lost;
      end else if (patrol_go || i_lost) begin
        patrol_pending_r <= 1'b0;
      end
      if (patrol_go) begin
        patrol_set_r <= FILTER_SETS > 1 ? patrol_set_r + 1'b1 : '0;
      end
    end
  end

  // Read the set at the start or for the sweep
  assign ram_raddr = $bits(ram_raddr)'(sweep_go ? walk_set_r : start_set);

  jpm_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(write_word),
      .i_re   (start || sweep_go),
      .i_raddr(ram_raddr),
      .o_rdata(read_word)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      s1_patrol_r <= patrol_go;
      s1_req_r    <= head;
      s1_set_r    <= start_set;
    end
  end

  // Correct every way at S1
  for (genvar way = 0; way < FILTER_WAYS; way++) begin : g_way
    logic [ DATA_W-1:0] stored;
    logic [CHECK_W-1:0] check;
    logic [ DATA_W-1:0] corrected;

    assign stored = read_word[way*WAY_BITS+:DATA_W];
    assign check  = read_word[way*WAY_BITS+DATA_W+:CHECK_W];

    jpm_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .i_data (stored),
        .i_check(check),
        .o_data (corrected),
        .o_sec  (s1_sec[way]),
        .o_ded  (s1_ded[way])
    );

    always_comb begin
      s1_ways[way]         = '0;
      s1_ways[way].tag     = tag_t'(corrected[WAY_TAG_W-1:0]);
      s1_ways[way].holders = corrected[WAY_TAG_W+:NUM_HOSTS];
      s1_ways[way].excl    = corrected[WAY_TAG_W+NUM_HOSTS];
      s1_ways[way].evict   = corrected[WAY_TAG_W+NUM_HOSTS+1];
      s1_ways[way].valid   = corrected[WAY_TAG_W+NUM_HOSTS+2];
    end

    // Encode the way written back at S3
    logic [ DATA_W-1:0] write_data;
    logic [CHECK_W-1:0] write_check;

    assign write_data = {
      s3_ways_r[way].valid,
      s3_ways_r[way].evict,
      s3_ways_r[way].excl,
      s3_ways_r[way].holders,
      s3_ways_r[way].tag[WAY_TAG_W-1:0]
    };

    jpm_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .i_data (write_data),
        .o_check(write_check)
    );

    assign write_word[way*WAY_BITS+:WAY_BITS] = i_clear ? '0 : {write_check, write_data};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_patrol_r <= s1_patrol_r;
      s2_req_r    <= s1_req_r;
      s2_set_r    <= s1_set_r;
      s2_ways_r   <= s1_ways;
      s2_sec_r    <= |s1_sec;
      s2_ded_r    <= |s1_ded;
    end
  end

  // Walk the sets of a sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r        <= 1'b0;
      walk_issued_r <= 1'b0;
      walk_set_r    <= '0;
      sw1_valid_r   <= 1'b0;
      sw2_valid_r   <= 1'b0;
    end else begin
      if (i_sweep_start) begin
        walk_r        <= 1'b1;
        walk_issued_r <= 1'b0;
        walk_set_r    <= '0;
      end else if (sweep_go) begin
        walk_set_r <= FILTER_SETS > 1 ? walk_set_r + 1'b1 : '0;
        if (walk_set_r == set_t'(FILTER_SETS - 1)) walk_issued_r <= 1'b1;
      end else if (walk_r && walk_issued_r && !sw1_valid_r && !sw2_valid_r && hold_mask_r == '0)
      begin
        walk_r <= 1'b0;
      end
      sw1_valid_r <= sweep_go;
      sw2_valid_r <= sw1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sweep_start) begin
      walk_host_r  <= i_sweep_host;
      walk_leave_r <= i_sweep_leave;
      walk_dev_r   <= i_sweep_dev;
    end
    if (sweep_go) sw1_set_r <= walk_set_r;
    if (sw1_valid_r) begin
      sw2_set_r  <= sw1_set_r;
      sw2_ways_r <= s1_ways;
      sw2_sec_r  <= |s1_sec;
      sw2_ded_r  <= |s1_ded;
    end
  end

  // Pick the ways that name the swept host, in the left extent for a leave
  always_comb begin
    for (int way = 0; way < FILTER_WAYS; way++) begin
      sw2_match[way] = sw2_ways_r[way].valid && sw2_ways_r[way].holders[walk_host_r] &&
          (!walk_leave_r ||
           ext_idx_t'(line_of(sw2_ways_r[way].tag, sw2_set_r) >> LINE_OFF_W) == walk_dev_r);
    end
  end

  // Hold the found ways and hand them out one a cycle. A set with a
  // double-bit error gives none, because coherence is lost with it.
  always_comb begin
    hold_first = hold_mask_r & ~(hold_mask_r - 1'b1);
    hold_tag   = '0;
    for (int way = 0; way < FILTER_WAYS; way++) begin
      if (hold_first[way]) hold_tag = hold_tag_r[way];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_mask_r <= '0;
    end else if (sw2_valid_r) begin
      hold_mask_r <= sw2_ded_r || i_lost_now ? '0 : sw2_match;
    end else if (i_swe_take) begin
      hold_mask_r <= hold_mask_r & ~hold_first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sw2_valid_r) begin
      hold_set_r <= sw2_set_r;
      for (int way = 0; way < FILTER_WAYS; way++) hold_tag_r[way] <= sw2_ways_r[way].tag;
    end
  end

  assign o_swe_valid  = hold_mask_r != '0;
  assign o_swe_dline  = line_of(hold_tag, hold_set_r);
  assign o_sweep_idle = !walk_r;

  // Apply the rule table at S2
  assign s2_lost = i_lost_now;
  assign o_ded   = ((s2_valid_r && s2_ded_r) || (sw2_valid_r && sw2_ded_r)) && !i_lost;

  jpm_coh_rules #(
      .FILTER_WAYS(FILTER_WAYS)
  ) u_rules (
      .i_clk         (i_clk),
      .i_apply       (s2_valid_r && !s2_patrol_r),
      .i_req         (s2_req_r),
      .i_tag         (tag_of(s2_req_r.dline)),
      .i_wait_tag    (tag_of(s2_req_r.wait_dline)),
      .i_ways        (s2_ways_r),
      .i_victim_ptr  (victim_ptr_r),
      .i_fail_stop   (i_fail_stop),
      .i_lost        (s2_lost),
      .o_ways        (rule_ways),
      .o_res         (rule_res),
      .o_snoop       (rule_snoop),
      .o_poison      (rule_poison),
      .o_snoop_excl  (rule_excl),
      .o_way         (rule_way),
      .o_victim_taken(rule_victim_taken),
      .o_set_free    (rule_set_free)
  );

  assign victim_tag = s2_ways_r[rule_way].tag;

  // Advance the victim pointer past every choice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_ptr_r <= '0;
    end else if (s2_valid_r && !s2_patrol_r && rule_victim_taken) begin
      victim_ptr_r <= rule_way == WAY_W'(FILTER_WAYS - 1) ? '0 : rule_way + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r     <= 1'b0;
      s3_write_r     <= 1'b0;
      s3_res_valid_r <= 1'b0;
      s3_set_free_r  <= 1'b0;
      s3_push_r      <= '0;
      s3_sec_r       <= 1'b0;
      s3_err_r       <= 1'b0;
    end else begin
      s3_valid_r     <= s2_valid_r;
      s3_write_r     <= s2_valid_r && !s2_lost;
      s3_res_valid_r <= s2_valid_r && !s2_patrol_r;
      s3_set_free_r  <= s2_valid_r && !s2_patrol_r && rule_set_free;
      s3_push_r      <= s2_valid_r && !s2_patrol_r ? rule_snoop : '0;
      s3_sec_r       <= (s2_valid_r && s2_sec_r) || (sw2_valid_r && sw2_sec_r);
      s3_err_r       <= o_ded;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ded) s3_err_set_r <= sw2_valid_r ? sw2_set_r : s2_set_r;
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_set_r <= s2_set_r;
      s3_ways_r <= s2_patrol_r ? s2_ways_r : rule_ways;
      s3_push_excl_r <= rule_excl;
      s3_dline_r <= s2_req_r.dline;
      s3_rsp_r.trk <= s2_req_r.trk;
      s3_rsp_r.res <= rule_res;
      s3_rsp_r.snoop <= rule_snoop;
      s3_rsp_r.poison <= rule_poison;
      s3_rsp_r.way <= rule_way;
      s3_rsp_r.victim <= coh_dline(
          PLINE_W'(victim_tag << SETS_LOG2) | PLINE_W'(s2_set_r), 2'(SLICE)
      );
    end
  end

  // Write the set back, or clear it
  assign ram_we           = s3_write_r || i_clear;
  assign ram_waddr        = i_clear ? $bits(ram_waddr)'(i_clear_set) : $bits(ram_waddr)'(s3_set_r);

  // Give the result in the write cycle
  assign o_res_valid      = s3_res_valid_r;
  assign o_res            = s3_rsp_r;
  assign o_set_free_valid = s3_set_free_r;
  assign o_set_free_set   = 9'(s3_set_r);
  assign o_push           = s3_push_r;
  assign o_push_excl      = s3_push_excl_r;
  assign o_push_trk       = s3_rsp_r.trk;
  assign o_push_dline     = s3_dline_r;
  assign o_idle           = !s1_valid_r && !s2_valid_r && !s3_valid_r && !sw1_valid_r &&
      !sw2_valid_r;

  // Report corrections and the loss of coherence
  assign o_sram_sec       = s3_sec_r;
  assign o_err_valid      = s3_err_r;
  assign o_err.code       = ER_FILTER_ECC;
  assign o_err.tag        = '0;
  assign o_err.addr       = 40'({2'(SLICE), 1'b0, 9'(s3_err_set_r)});

  // Assertions
  a_look_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_look_valid));
  a_look_fields_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look_valid |-> !$isunknown(
      {i_look.kind, i_look.dline, i_look.trk}
  ));
  a_look_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_look_valid |-> i_look.dline[3:2] == 2'(SLICE));
  a_no_start_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !start && o_idle);
  a_set_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !($past(
      start, 1
  ) && $past(
      start_set, 1
  ) == start_set) && !($past(
      start, 2
  ) && $past(
      start_set, 2
  ) == start_set) && !($past(
      start, 3
  ) && $past(
      start_set, 3
  ) == start_set));
  a_write_after_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> ##3 s3_valid_r);
  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_valid |-> !$isunknown(
      {o_res.res, o_res.trk, o_res.snoop, o_res.poison}
  ));
  a_evict_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && !s2_patrol_r && !s2_lost && s2_req_r.kind inside {CK_EVICT1, CK_EVICT2} |->
      s2_ways_r[s2_req_r.way].valid && s2_ways_r[s2_req_r.way].evict &&
      s2_ways_r[s2_req_r.way].tag == tag_of(
      s2_req_r.dline
  ));

  a_sweep_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sweep_go && start));
  a_sweep_first_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_prio |-> sweep_go);
  a_sweep_no_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !sweep_go);
  a_sweep_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swe_take |-> o_swe_valid);

  a_set_free_with_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_set_free_valid |-> o_res_valid);

  // Filter invariants, one violation bit a way. The exclusive and tag checks look at
  // every set written back, the reservation check at every lookup that will write.
  logic s2_writes;
  logic [FILTER_WAYS-1:0] read_hit_extra;
  logic [FILTER_WAYS-1:0] excl_not_one;
  logic [FILTER_WAYS-1:0] holder_missing;
  logic [FILTER_WAYS-1:0] tag_twice;
  logic [FILTER_WAYS-1:0] reserve_taken;

  assign s2_writes = s2_valid_r && !s2_patrol_r && !s2_lost;

  // Flag a second way that hits the looked-up line
  always_comb begin
    logic hit_seen;
    hit_seen = 1'b0;
    for (int way = 0; way < FILTER_WAYS; way++) begin
      logic hit;
      hit = s2_ways_r[way].valid && s2_ways_r[way].tag == tag_of(s2_req_r.dline);
      read_hit_extra[way] = s2_writes && hit && hit_seen;
      hit_seen |= hit;
    end
  end

  // Check the holders and tags of the written set
  always_comb begin
    for (int way = 0; way < FILTER_WAYS; way++) begin
      host_mask_t holders;
      holders = s3_ways_r[way].holders;
      excl_not_one[way] = s3_write_r && s3_ways_r[way].valid && s3_ways_r[way].excl &&
          (holders == '0 || (holders & (holders - 1'b1)) != '0);
      holder_missing[way] = s3_write_r && s3_ways_r[way].valid && !s3_ways_r[way].evict &&
          holders == '0;
      tag_twice[way] = 1'b0;
      for (int other = way + 1; other < FILTER_WAYS; other++) begin
        tag_twice[way] |= s3_write_r && s3_ways_r[way].valid && s3_ways_r[other].valid &&
            s3_ways_r[way].tag == s3_ways_r[other].tag;
      end
    end
  end

  // Check that a reserved way changes only in the second pass of its own eviction, which
  // installs the waiting line with its grant or frees the way
  always_comb begin
    for (int way = 0; way < FILTER_WAYS; way++) begin
      logic reserved;
      logic own_pass;
      logic kept;
      logic handed;
      reserved = s2_ways_r[way].valid && s2_ways_r[way].evict;
      own_pass = s2_req_r.kind == CK_EVICT2 && int'(s2_req_r.way) == way;
      kept = rule_ways[way].valid && rule_ways[way].evict &&
          rule_ways[way].tag == s2_ways_r[way].tag;
      handed = rule_ways[way] == '0 || (rule_ways[way].valid && !rule_ways[way].evict &&
          rule_ways[way].tag == tag_of(s2_req_r.wait_dline) &&
          rule_ways[way].holders == host_mask_t'(1) << s2_req_r.wait_host &&
          rule_ways[way].excl == s2_req_r.wait_own);
      reserve_taken[way] = s2_writes && reserved &&
          ((rule_res == CR_VICTIM && int'(rule_way) == way) || (own_pass ? !handed : !kept));
    end
  end

  a_read_hit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_hit_extra == '0);
  a_exclusive_one_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) excl_not_one == '0);
  a_entry_has_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holder_missing == '0);
  a_tag_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_twice == '0);
  a_reserved_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve_taken == '0);

endmodule
