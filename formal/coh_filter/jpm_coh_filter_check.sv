// Filter proof checker

module jpm_coh_filter_check
  import jpm_pkg::*;
  import jpm_coh_pkg::*;
#(
    parameter  int SLICE       = 0,
    parameter  int FILTER_SETS = 2,
    parameter  int FILTER_WAYS = 2,
    parameter  bit NARROW      = 0,
    localparam int SETS_LOG2   = $clog2(FILTER_SETS),
    localparam int SET_W       = SETS_LOG2 > 0 ? SETS_LOG2 : 1,
    localparam int RAM_DEPTH   = FILTER_SETS > 1 ? FILTER_SETS : 2,
    localparam int WAY_TAG_W   = PLINE_W - SETS_LOG2,
    localparam int DATA_W      = WAY_TAG_W + COH_WAY_FLAGS_W,
    localparam int CHECK_W     = secded_check_w(DATA_W),
    localparam int WAY_BITS    = DATA_W + CHECK_W,
    localparam int WORD_W      = FILTER_WAYS * WAY_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_look_valid,
    input coh_req_t i_look,
    input logic     i_clear,
    input logic [8:0] i_clear_set,
    input logic     i_lost,
    input logic     i_lost_now,
    input logic     i_sweep_start,
    input logic     i_swe_take,
    input logic     o_swe_valid,
    input logic     o_idle,

    input logic                                   s1_valid_r,
    input logic                                   s1_patrol_r,
    input coh_req_t                               s1_req_r,
    input logic                 [      SET_W-1:0] s1_set_r,
    input logic                                   s2_valid_r,
    input logic                                   s2_patrol_r,
    input coh_req_t                               s2_req_r,
    input logic                 [      SET_W-1:0] s2_set_r,
    input coh_way_t             [FILTER_WAYS-1:0] s2_ways_r,
    input logic                                   s2_sec_r,
    input logic                                   s2_ded_r,
    input logic                                   s2_lost,
    input logic                                   s3_valid_r,
    input logic                                   s3_write_r,
    input logic                 [      SET_W-1:0] s3_set_r,
    input coh_way_t             [FILTER_WAYS-1:0] s3_ways_r,
    input coh_res_e                               rule_res,
    input logic                 [ FILTER_WAY_W-1:0] rule_way,
    input logic                 [ FILTER_WAY_W-1:0] victim_ptr_r,

    input logic [RAM_DEPTH-1:0][WORD_W-1:0] ram_word,
    input logic [   WORD_W-1:0]             ram_read
);

  typedef logic [COH_TAG_MAX_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;

  function automatic set_t set_of(input dline_t dline);
    return FILTER_SETS > 1 ? SET_W'(coh_pline(dline)) : '0;
  endfunction

  function automatic tag_t tag_of(input dline_t dline);
    return tag_t'(coh_pline(dline) >> SETS_LOG2);
  endfunction

  // Way of a stored word, as the slice decodes it when no bit is flipped
  function automatic coh_way_t way_of(input logic [WORD_W-1:0] word, input int way);
    logic [DATA_W-1:0] data;
    coh_way_t result;
    data           = word[way*WAY_BITS+:DATA_W];
    result         = '0;
    result.tag     = tag_t'(data[WAY_TAG_W-1:0]);
    result.holders = data[WAY_TAG_W+:NUM_HOSTS];
    result.excl    = data[WAY_TAG_W+NUM_HOSTS];
    result.evict   = data[WAY_TAG_W+NUM_HOSTS+1];
    result.valid   = data[WAY_TAG_W+NUM_HOSTS+2];
    return result;
  endfunction

  function automatic logic one_holder(input host_mask_t holders);
    return holders != '0 && (holders & (holders - 1'b1)) == '0;
  endfunction

  // A set is sound when every exclusive way has one holder, every other valid way that
  // is not evicting has a holder, no valid tag repeats, every evicting way is valid, and
  // no waiting line of a reservation is in the set, nor waits twice
  function automatic logic set_sound(input coh_way_t [FILTER_WAYS-1:0] ways,
                                     input tag_t [FILTER_WAYS-1:0] wait_tags);
    logic sound;
    sound = 1'b1;
    for (int way = 0; way < FILTER_WAYS; way++) begin
      if (ways[way].valid && ways[way].excl && !one_holder(ways[way].holders)) sound = 1'b0;
      if (ways[way].valid && !ways[way].evict && ways[way].holders == '0) sound = 1'b0;
      if (ways[way].evict && !ways[way].valid) sound = 1'b0;
      if (ways[way].tag >> WAY_TAG_W != '0) sound = 1'b0;
      for (int other = 0; other < FILTER_WAYS; other++) begin
        if (other != way && ways[way].valid && ways[other].valid &&
            ways[way].tag == ways[other].tag) begin
          sound = 1'b0;
        end
        if (ways[way].evict && ways[other].valid && ways[other].tag == wait_tags[way]) begin
          sound = 1'b0;
        end
        if (other != way && ways[way].evict && ways[other].evict &&
            wait_tags[way] == wait_tags[other]) begin
          sound = 1'b0;
        end
      end
    end
    return sound;
  endfunction

  logic s2_writes;
  logic evict_pass;

  assign s2_writes  = s2_valid_r && !s2_patrol_r && !s2_lost;
  assign evict_pass = s2_req_r.kind inside {CK_EVICT1, CK_EVICT2};

  // Record the waiting line of each reservation, as the tracker that asked keeps it
  tag_t [RAM_DEPTH-1:0][FILTER_WAYS-1:0] wait_tag_r;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && s2_writes && rule_res == CR_VICTIM && int'(rule_way) < FILTER_WAYS) begin
      wait_tag_r[s2_set_r][rule_way] <= tag_of(s2_req_r.dline);
    end
  end

  // Decode every stored set and its check bits
  coh_way_t [RAM_DEPTH-1:0][FILTER_WAYS-1:0] stored_ways;
  logic [RAM_DEPTH-1:0][FILTER_WAYS-1:0] check_ok;

  for (genvar set = 0; set < RAM_DEPTH; set++) begin : g_set
    for (genvar way = 0; way < FILTER_WAYS; way++) begin : g_way
      logic [CHECK_W-1:0] check;

      jpm_secded_enc #(
          .DATA_W(DATA_W)
      ) u_enc (
          .i_data (ram_word[set][way*WAY_BITS+:DATA_W]),
          .o_check(check)
      );

      assign stored_ways[set][way] = way_of(ram_word[set], way);
      assign check_ok[set][way] = ram_word[set][way*WAY_BITS+DATA_W+:CHECK_W] == check;
    end
  end

  // Invariants of the stored sets and of the set being written
  logic [RAM_DEPTH-1:0] stored_sound;
  logic written_sound;

  always_comb begin
    for (int set = 0; set < RAM_DEPTH; set++) begin
      stored_sound[set] = set_sound(stored_ways[set], wait_tag_r[set]);
    end
    written_sound = !s3_write_r || set_sound(s3_ways_r, wait_tag_r[s3_set_r]);
  end

  // Pipeline helpers: sets in flight differ, and each stage holds its set as stored
  logic sets_apart;
  logic s1_current;
  logic s2_current;
  logic lines_in_set;
  logic stages_known;

  assign sets_apart = !(s1_valid_r && s2_valid_r && s1_set_r == s2_set_r) &&
      !(s1_valid_r && s3_valid_r && s1_set_r == s3_set_r) &&
      !(s2_valid_r && s3_valid_r && s2_set_r == s3_set_r);
  assign s1_current = !s1_valid_r || ram_read == ram_word[s1_set_r];
  assign s2_current = !s2_valid_r ||
      (s2_ways_r == stored_ways[s2_set_r] && !s2_sec_r && !s2_ded_r);
  assign lines_in_set = (!s1_valid_r || s1_patrol_r || s1_set_r == set_of(s1_req_r.dline)) &&
      (!s2_valid_r || s2_patrol_r || s2_set_r == set_of(s2_req_r.dline));
  assign stages_known = (!s3_write_r || s3_valid_r) &&
      int'(s1_set_r) < FILTER_SETS && int'(s2_set_r) < FILTER_SETS &&
      int'(s3_set_r) < FILTER_SETS && int'(victim_ptr_r) < FILTER_WAYS;

  // Rules of the trackers and of jpm_coh, as the design review and the interface
  // specification give them
  // Start from reset, then clear every set in turn, as jpm_coh does after reset
  localparam int BOOT_W = $clog2(RAM_DEPTH + 2);
  localparam logic [BOOT_W-1:0] BOOTED = BOOT_W'(RAM_DEPTH + 1);

  logic [BOOT_W-1:0] boot_r = '0;
  logic booted;
  logic boot_rule;
  logic look_in_slice;
  logic evict_names_reservation;
  logic line_not_waiting;

  always_ff @(posedge i_clk) begin
    if (boot_r != BOOTED) boot_r <= boot_r + 1'b1;
  end

  assign booted = boot_r == BOOTED;
  assign boot_rule = boot_r == '0 ? !i_rst_n :
      booted || (i_clear && int'(i_clear_set) == int'(boot_r) - 1);

  assign look_in_slice = !i_look_valid || i_look.dline[3:2] == 2'(SLICE);

  // An eviction pass names its reserved way and the victim line, and the second pass
  // carries the line of the tracker that waits for the way
  always_comb begin
    coh_way_t target;
    target = s2_ways_r[s2_req_r.way];
    evict_names_reservation = !s2_writes || !evict_pass ||
        (int'(s2_req_r.way) < FILTER_WAYS && target.valid && target.evict &&
         target.tag == tag_of(s2_req_r.dline) &&
         (s2_req_r.kind != CK_EVICT2 ||
          tag_of(s2_req_r.wait_dline) == wait_tag_r[s2_set_r][s2_req_r.way]));
  end

  // No other lookup of a line runs while that line waits for an eviction, because the
  // waiting tracker keeps its place at the head of its line's chain
  always_comb begin
    line_not_waiting = 1'b1;
    for (int way = 0; way < FILTER_WAYS; way++) begin
      if (s2_writes && !evict_pass && s2_ways_r[way].valid && s2_ways_r[way].evict &&
          wait_tag_r[s2_set_r][way] == tag_of(s2_req_r.dline)) begin
        line_not_waiting = 1'b0;
      end
    end
  end

  m_boot :
  assume property (@(posedge i_clk) boot_rule);
  m_look_slice :
  assume property (@(posedge i_clk) look_in_slice);
  m_clear_idle :
  assume property (@(posedge i_clk) !i_clear || o_idle);
  m_take_held :
  assume property (@(posedge i_clk) !i_swe_take || o_swe_valid);
  m_evict_names_reservation :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !booted || evict_names_reservation);
  m_line_not_waiting :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !booted || line_not_waiting);

  // Narrow the inputs for the cover task only: lines of a few tags, one tracker number,
  // no sweep and no loss of coherence, which shortens its search
  if (NARROW) begin : g_narrow
    logic narrow_inputs;

    assign narrow_inputs = !i_sweep_start && !i_lost && !i_lost_now &&
        (!i_look_valid || (i_look.dline >> 6 == '0 && i_look.wait_dline >> 6 == '0 &&
                           i_look.trk == '0 && i_look.wait_trk == '0));

    m_narrow :
    assume property (@(posedge i_clk) narrow_inputs);
  end

  f_stored_sound :
  assert property (@(posedge i_clk) !booted || &stored_sound);
  f_stored_checked :
  assert property (@(posedge i_clk) !booted || &check_ok);
  f_written_sound :
  assert property (@(posedge i_clk) !booted || written_sound);
  f_sets_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sets_apart);
  f_s1_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_current);
  f_s2_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_current);
  f_lines_in_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_in_set);
  f_stages_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stages_known);

  // Reachability of the rows that the invariants are about
  c_victim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) s2_writes && rule_res == CR_VICTIM);
  c_own_snoop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_writes && s2_req_r.kind == CK_RD_OWN && rule_res == CR_SNOOP);
  c_install :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_writes && s2_req_r.kind == CK_EVICT2 && !s2_req_r.wait_cancel);
  c_snoop_excl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_writes && s2_req_r.kind == CK_RD_REQ && rule_res == CR_SNOOP);

endmodule
