// Request trackers and line chains

module jpm_trk
  import jpm_pkg::*;
  import jpm_trk_pkg::*;
  import jpm_coh_pkg::sweep_entry_t;
#(
    parameter  int HOST_TRACKERS = HOST_TRK,
    parameter  int INT_TRACKERS  = INT_TRK,
    parameter  int HOST_RESERVED = TRK_RESERVED,
    parameter  int HOST_CAP      = TRK_HOST_MAX,
    parameter  int EVICT_TRACKERS = EVICT_TRK,
    parameter  int SWEEP_TRACKERS = SWEEP_TRK,
    parameter  int FILTER_SETS   = FILTER_SETS_MAX,
    localparam int TRACKERS      = HOST_TRACKERS + INT_TRACKERS,
    localparam int ID_W          = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,
    // Only the tracker timeout is read from the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests from jpm_dec
    input  logic     [NUM_HOSTS-1:0] i_req_valid,
    input  trk_req_t [NUM_HOSTS-1:0] i_req,
    output logic     [NUM_HOSTS-1:0] o_req_ready,
    output logic     [NUM_HOSTS-1:0] o_drain_done,

    // Port containment
    input  logic [NUM_HOSTS-1:0] i_fail_stop,
    output logic [NUM_HOSTS-1:0] o_host_busy,

    // Unused host credits at each packer. Left open, the port reports ample
    // credits, which suits a testbench without packers.
    input cred_t [NUM_HOSTS-1:0] i_credit_room = '1,

    // Write-backs from jpm_scrub on internal trackers
    input  logic                      i_wb_valid,
    input  dline_t                    i_wb_dline,
    output logic                      o_wb_ready,
    output logic   [INT_TRACKERS-1:0] o_int_busy,
    output dline_t [INT_TRACKERS-1:0] o_int_dline,

    // Ready lists per AXI port and source
    output logic   [NUM_AXI-1:0][NUM_SRC-1:0] o_rd_valid,
    output issue_t [NUM_AXI-1:0][NUM_SRC-1:0] o_rd_head,
    input  logic   [NUM_AXI-1:0][NUM_SRC-1:0] i_rd_pop,
    output logic   [NUM_AXI-1:0][NUM_SRC-1:0] o_wr_valid,
    output issue_t [NUM_AXI-1:0][NUM_SRC-1:0] o_wr_head,
    input  logic   [NUM_AXI-1:0][NUM_SRC-1:0] i_wr_pop,

    // Memory completions
    input  logic     [NUM_AXI-1:0] i_rd_done_valid,
    input  rd_done_t [NUM_AXI-1:0] i_rd_done,
    input  logic     [NUM_AXI-1:0] i_wr_done_valid,
    input  wr_done_t [NUM_AXI-1:0] i_wr_done,
    output logic     [NUM_AXI-1:0] o_rrb_release_valid,
    output rrb_idx_t [NUM_AXI-1:0] o_rrb_release_slot,

    // Responses to the packers
    output logic [NUM_HOSTS-1:0] o_rsp_valid,
    output rsp_t [NUM_HOSTS-1:0] o_rsp,
    input  logic [NUM_HOSTS-1:0] i_rsp_ready,

    // WDB slots of error writes
    output logic     [NUM_HOSTS-1:0] o_wdb_release_valid,
    output wdb_idx_t [NUM_HOSTS-1:0] o_wdb_release_slot,

    output logic     [NUM_HOSTS-1:0] o_err_valid,
    output err_rec_t [NUM_HOSTS-1:0] o_err,

    // Coherence lookups, one queue per filter slice
    output logic     [NUM_AXI-1:0] o_look_valid,
    output coh_req_t [NUM_AXI-1:0] o_look,
    input  logic     [NUM_AXI-1:0] i_look_ready,
    input  logic     [NUM_AXI-1:0] i_res_valid,
    input  coh_rsp_t [NUM_AXI-1:0] i_res,
    input  logic     [NUM_AXI-1:0] i_set_free_valid,
    input  logic     [NUM_AXI-1:0][8:0] i_set_free_set,

    // Answered snoops
    input logic        [NUM_HOSTS-1:0] i_snoop_done_valid,
    input snoop_done_t [NUM_HOSTS-1:0] i_snoop_done,

    // Swept lines from jpm_coh
    input  logic         i_swe_valid,
    input  sweep_entry_t i_swe,
    output logic         o_swe_ready,
    output logic         o_sweep_trk_busy,

    // End of a leave
    input  logic              i_leave_query_valid,
    input  logic [HOST_W-1:0] i_leave_query_host,
    input  shx_idx_t          i_leave_query_shx,
    output logic              o_leave_busy,
    output logic              o_leave_snooped,

    // Counter events
    output logic [NUM_HOSTS-1:0] o_stale_wb,
    output logic                 o_evict_taken,

    // Records for the global queue
    output logic     o_err_valid_glob,
    output err_rec_t o_err_glob,
    output logic     o_err_drop_glob
);

  localparam int NUM_ALLOC = NUM_SRC;
  localparam int ALLOC_W = $clog2(NUM_ALLOC);
  localparam int NUM_CLASSES = 2;  // read list, write list
  localparam int CLASS_WR = 1;
  localparam int NUM_WAKES = 4 * NUM_AXI + NUM_HOSTS;
  localparam int SCRUB_TRACKERS = INT_TRACKERS - EVICT_TRACKERS - SWEEP_TRACKERS;
  localparam int EVICT_FIRST = HOST_TRACKERS + SCRUB_TRACKERS;
  localparam int EV_W = EVICT_TRACKERS > 1 ? $clog2(EVICT_TRACKERS) : 1;
  localparam int SWEEP_FIRST = EVICT_FIRST + EVICT_TRACKERS;
  localparam int SW_W = SWEEP_TRACKERS > 1 ? $clog2(SWEEP_TRACKERS) : 1;
  localparam int SET_MASK = FILTER_SETS - 1;

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [ID_W-1:0] trk_idx_t;

  // Fields read by tracker number, padded to a power of two
  localparam int TRK_SLOTS = 1 << ID_W;

  // Positions whose tracker number has bit k set, for the grant encoders
  typedef logic [ID_W-1:0][TRACKERS-1:0] index_masks_t;

  function automatic index_masks_t index_masks();
    index_masks_t masks;
    for (int k = 0; k < ID_W; k++) begin
      for (int i = 0; i < TRACKERS; i++) masks[k][i] = ((i >> k) & 1) == 1;
    end
    return masks;
  endfunction

  localparam index_masks_t INDEX_MASKS = index_masks();

  typedef logic [WDB_SLOTS-1:0] wdb_vec_t;

  // Set every bit at and above the lowest set bit, in log depth
  function automatic wdb_vec_t fill_up(input wdb_vec_t bits);
    wdb_vec_t filled;
    filled = bits;
    for (int step = 1; step < WDB_SLOTS; step = step * 2) filled = filled | (filled << step);
    return filled;
  endfunction

  // Encode a one-hot WDB slot vector as a slot number
  function automatic wdb_idx_t slot_index(input wdb_vec_t slot);
    wdb_idx_t index;
    index = '0;
    for (int i = 0; i < WDB_SLOTS; i++) begin
      if (slot[i]) index |= WDB_IDX_W'(i);
    end
    return index;
  endfunction

  // Encode a one-hot grant as a tracker number
  function automatic trk_idx_t grant_index(input trk_vec_t grant);
    trk_idx_t index;
    for (int k = 0; k < ID_W; k++) index[k] = |(grant & INDEX_MASKS[k]);
    return index;
  endfunction

  typedef struct packed {
    issue_kind_e kind;
    dline_t      dline;
    wdb_idx_t    wdb;
    rrb_idx_t    rrb;
    logic        poison;
    logic        writeback;
    logic [HOST_W-1:0] wdb_host;
  } issue_view_t;

  typedef struct packed {
    logic       is_read;
    tag_t       tag;
    logic [1:0] status;
    logic       has_line;
    logic [1:0] port;
    rrb_idx_t   rrb;
  } rsp_view_t;

  typedef struct packed {
    logic     active;
    logic     read_final;
    logic     next_valid;
    trk_idx_t next;
    logic     rrb_held;
    rrb_idx_t rrb;
    logic     shared;
    logic     mem_done;
    logic     pred_live;
    logic     next_read;
    logic     rd_req;
    logic     pass2;
    logic     data_write;
    logic     data_poison;
    dline_t   dline;
  } chain_view_t;

  typedef struct packed {
    logic              release_wdb;
    logic              stale;
    wdb_idx_t          wdb;
  } sent_view_t;

  typedef struct packed {
    logic              own;
    logic              wb;
    logic              write;
    logic              pass2;
    logic              ungrant;
    logic [HOST_W-1:0] host;
    dline_t            dline;
    shx_idx_t          shx;
  } look_view_t;

  typedef struct packed {
    trk_idx_t                wait_trk;
    logic [FILTER_WAY_W-1:0] way;
    logic [HOST_W-1:0]       wait_host;
    logic                    wait_own;
    dline_t                  wait_dline;
    shx_idx_t                shx;
  } evict_t;

  // Tracker table, held in jpm_trk_table
  trk_vec_t valid_r;
  trk_vec_t active_r;
  trk_vec_t tail_r;
  trk_vec_t next_valid_r;
  trk_vec_t rrb_held_r;
  trk_vec_t timed_out_r;
  trk_vec_t poison_r;
  trk_vec_t is_read_r;
  trk_vec_t has_line_r;
  trk_vec_t writeback_r;
  trk_vec_t retire_q_r;
  mstate_e [TRACKERS-1:0] mstate_r;
  rstate_e [TRACKERS-1:0] rstate_r;
  logic [TRACKERS-1:0][HOST_W-1:0] host_r;
  tag_t [TRACKERS-1:0] tag_r;
  dline_t [TRACKERS-1:0] dline_r;
  wdb_idx_t [TRACKERS-1:0] wdb_r;
  rrb_idx_t [TRACKERS-1:0] rrb_r;
  issue_kind_e [TRACKERS-1:0] kind_r;
  logic [TRACKERS-1:0][1:0] status_r;
  trk_idx_t [TRACKERS-1:0] next_r;
  logic [TRACKERS-1:0][TRK_STAMP_W-1:0] stamp_r;
  trk_vec_t shared_r;
  trk_vec_t own_r;
  trk_vec_t wb_r;
  shx_idx_t [TRACKERS-1:0] shx_r;
  cstate_e [TRACKERS-1:0] cstate_r;
  trk_vec_t passed_r;
  trk_vec_t pass2_r;
  host_mask_t [TRACKERS-1:0] snoop_r;
  trk_vec_t sd_valid_r;
  logic [TRACKERS-1:0][HOST_W-1:0] sd_host_r;
  snoop_slot_t [TRACKERS-1:0] sd_slot_r;
  trk_vec_t sd_poison_r;
  trk_vec_t sd_lost_r;
  trk_vec_t sd_timeout_r;
  trk_vec_t pred_live_r;
  trk_vec_t early_r;
  trk_vec_t next_read_r;
  trk_vec_t release_r;
  trk_vec_t stale_r;

  // Per-tracker views
  trk_vec_t is_host;
  trk_vec_t is_evict;
  trk_vec_t cancel;
  trk_vec_t cancel_mem;
  trk_vec_t data_write;
  issue_kind_e [TRACKERS-1:0] eff_kind;
  logic [TRACKERS-1:0][8:0] set_of;
  logic [TRACKERS-1:0][1:0] port_of;
  logic [TRACKERS-1:0][ALLOC_W-1:0] src_of;
  trk_vec_t [NUM_AXI-1:0] on_port;
  logic [NUM_HOSTS-1:0][HOST_TRACKERS-1:0] of_host;
  trk_vec_t offer, offer_write, retire_ready;
  logic [HOST_TRACKERS-1:0] rsp_owed;

  issue_view_t [TRK_SLOTS-1:0] issue_view;
  logic [TRK_SLOTS-1:0][HOST_W-1:0] host_view;
  logic [TRK_SLOTS-1:0] cancel_view;
  rsp_view_t [TRK_SLOTS-1:0] rsp_view;
  chain_view_t [TRK_SLOTS-1:0] chain_view;
  issue_view_t [NUM_AXI-1:0][NUM_CLASSES-1:0] lpick_view;
  rsp_view_t [NUM_HOSTS-1:0] rpick_view;
  chain_view_t [NUM_AXI-1:0] ret_view;
  chain_view_t [NUM_AXI-1:0] rd_view;
  chain_view_t [NUM_AXI-1:0] wr_view;

  // Events of this cycle, one bit per tracker
  trk_vec_t rd_hit;
  trk_vec_t wr_hit;
  trk_vec_t rd_final;
  trk_vec_t done_now;
  trk_vec_t wake_hit;
  trk_vec_t pop_hit;
  trk_vec_t list_pick_hit;
  trk_vec_t rsp_pick_hit;
  trk_vec_t rsp_sent_hit;
  trk_vec_t ret_pick_hit;
  trk_vec_t ret_exec_hit;
  trk_vec_t tmo_hit;
  trk_vec_t bulk_free;
  trk_vec_t free_now;
  trk_vec_t waiting;
  trk_vec_t listed;
  trk_vec_t mem_end;
  trk_vec_t rsp_end;
  trk_vec_t early_hit;
  trk_vec_t requeue;
  trk_vec_t look_pick_hit;
  trk_vec_t res_hit;
  trk_vec_t set_hit;
  trk_vec_t ev_take_hit;
  trk_vec_t ev_go_hit;
  trk_vec_t ev_err_hit;
  trk_vec_t link_read;
  trk_vec_t [NUM_AXI-1:0] look_new;
  trk_vec_t go_fast;
  trk_vec_t pass2_fast;
  trk_vec_t ev_retire;
  logic [NUM_HOSTS-1:0][TRACKERS-1:0] sdone_hit;

  // Coherence queues and results
  trk_vec_t [NUM_AXI-1:0] look_req;
  trk_vec_t [NUM_AXI-1:0] look_grant;
  trk_idx_t [NUM_AXI-1:0] look_id;
  look_view_t [TRK_SLOTS-1:0] look_view;
  look_view_t [NUM_AXI-1:0] look_sel;
  evict_t [NUM_AXI-1:0] look_ev;
  coh_req_t [NUM_AXI-1:0] look_data;
  logic [NUM_AXI-1:0] res_valid_r;
  coh_rsp_t [NUM_AXI-1:0] res_r;
  trk_idx_t [NUM_AXI-1:0] res_id;
  chain_view_t [NUM_AXI-1:0] res_view;
  evict_t [NUM_AXI-1:0] res_ev;
  logic [NUM_AXI-1:0] res_evict;
  coh_res_e [NUM_AXI-1:0] res_code;
  host_mask_t [NUM_AXI-1:0] res_snoop;
  host_mask_t [NUM_AXI-1:0] res_poison;
  logic [NUM_AXI-1:0] set_free_valid_r;
  logic [NUM_AXI-1:0][8:0] set_free_set_r;
  logic [NUM_HOSTS-1:0] sdone_valid_r;
  snoop_done_t [NUM_HOSTS-1:0] sdone_r;
  logic [NUM_HOSTS-1:0] sdone_data;
  snoop_slot_t [NUM_HOSTS-1:0] sdone_slot;
  logic [NUM_HOSTS-1:0] sdone_poison;

  // Eviction trackers
  evict_t [EVICT_TRACKERS-1:0] ev_r;
  logic [NUM_AXI-1:0] evq_push;
  logic evq_valid;
  trk_idx_t evq_id;
  dline_t evq_victim;
  logic [FILTER_WAY_W-1:0] evq_way;
  logic evict_take;
  logic evict_taken_r;
  evict_t ev_new;
  evict_t s1_ev_r;
  logic s1_evict_r;

  // Sweep trackers
  trk_vec_t is_sweep;
  logic [SWEEP_TRACKERS-1:0] sweep_busy_r;
  logic [SWEEP_TRACKERS-1:0][HOST_W-1:0] sweep_host_r;
  logic sweep_free_any;
  logic [SW_W-1:0] sweep_free;
  logic sweep_take;
  trk_idx_t sweep_id;
  logic [NUM_AXI-1:0] res_sweep;

  // Ungrant pass of a cancelled requester past the filter
  trk_vec_t ungrant_need;
  trk_vec_t ungrant_ready;
  trk_vec_t ungrant_go;
  trk_vec_t ungranted_r;
  logic [NUM_AXI-1:0] res_ungrant;
  logic [TRK_SLOTS-1:0] ungrant_view;

  // Responses sent, and the WDB slots they free
  sent_view_t [TRK_SLOTS-1:0] sent_view;
  sent_view_t [NUM_HOSTS-1:0] sent_sel;
  chain_view_t [NUM_HOSTS-1:0] sent_chain;
  logic [NUM_HOSTS-1:0] stale_pulse_r;
  logic [NUM_HOSTS-1:0] rel_push;

  // Records of the tracker unit
  logic [NUM_AXI-1:0] rec_valid;
  err_rec_t [NUM_AXI-1:0] rec;
  logic [NUM_HOSTS-1:0] fail_stop_q;
  logic [NUM_HOSTS-1:0] fail_rise;

  // Allocation
  logic [NUM_ALLOC-1:0] lane_take;
  logic [NUM_ALLOC-1:0] lane_err;
  trk_idx_t [NUM_ALLOC-1:0] lane_id;
  dline_t [NUM_ALLOC-1:0] lane_dline;
  issue_kind_e [NUM_ALLOC-1:0] lane_kind;
  logic [NUM_ALLOC-1:0] lane_shared;
  logic [NUM_ALLOC-1:0] lane_own;
  logic [NUM_ALLOC-1:0] lane_wb;
  logic [NUM_ALLOC-1:0] lane_rd_req;
  shx_idx_t [NUM_ALLOC-1:0] lane_shx;
  req_op_e [NUM_ALLOC-1:0] lane_op;
  tag_t [NUM_ALLOC-1:0] lane_tag;
  wdb_idx_t [NUM_ALLOC-1:0] lane_wdb;

  // Requests taken in the last cycle, written to the table in stage 1
  logic [NUM_ALLOC-1:0] s1_take_r;
  logic [NUM_ALLOC-1:0] s1_err_r;
  logic [NUM_ALLOC-1:0] s1_line;
  trk_idx_t [NUM_ALLOC-1:0] s1_id_r;
  dline_t [NUM_ALLOC-1:0] s1_dline_r;
  issue_kind_e [NUM_ALLOC-1:0] s1_kind_r;
  logic [NUM_ALLOC-1:0] s1_read_r;
  tag_t [NUM_ALLOC-1:0] s1_tag_r;
  wdb_idx_t [NUM_ALLOC-1:0] s1_wdb_r;
  logic [NUM_ALLOC-1:0] s1_shared_r;
  logic [NUM_ALLOC-1:0] s1_own_r;
  logic [NUM_ALLOC-1:0] s1_wb_r;
  logic [NUM_ALLOC-1:0] s1_rd_req_r;
  shx_idx_t [NUM_ALLOC-1:0] s1_shx_r;

  // Line check results in stage 2
  logic [NUM_ALLOC-1:0] s2_valid;
  trk_idx_t [NUM_ALLOC-1:0] s2_id;
  dline_t [NUM_ALLOC-1:0] s2_dline;
  issue_kind_e [NUM_ALLOC-1:0] s2_kind;
  wdb_idx_t [NUM_ALLOC-1:0] s2_wdb;
  trk_vec_t [NUM_ALLOC-1:0] pred_vec;
  logic [NUM_ALLOC-1:0] res_link;
  logic [NUM_ALLOC-1:0] res_shared;
  logic [NUM_ALLOC-1:0] res_read;
  logic [NUM_ALLOC-1:0] res_early;
  logic [NUM_ALLOC-1:0] res_direct;
  logic [NUM_ALLOC-1:0][1:0] res_port;
  logic [NUM_ALLOC-1:0] res_write;
  trk_vec_t matchable;
  trk_vec_t link_hit;
  trk_idx_t [TRACKERS-1:0] link_succ;

  // Ready lists
  logic [NUM_ALLOC-1:0] lane_flush;
  logic [NUM_AXI-1:0][NUM_ALLOC-1:0] direct_push;
  issue_t [NUM_ALLOC-1:0] direct_data;
  logic [NUM_AXI-1:0][NUM_ALLOC-1:0] list_push;
  logic [NUM_AXI-1:0][NUM_ALLOC-1:0] list_write;
  issue_t [NUM_AXI-1:0][NUM_ALLOC-1:0] list_data;
  logic [NUM_AXI-1:0] go_direct;
  issue_view_t [NUM_AXI-1:0] go_view;
  logic [NUM_AXI-1:0][ALLOC_W-1:0] go_src;
  logic [NUM_AXI-1:0] go_write;
  trk_vec_t go_direct_hit;
  logic [NUM_AXI-1:0][NUM_ALLOC-1:0][NUM_CLASSES-1:0] list_room;
  trk_vec_t [NUM_AXI-1:0][NUM_CLASSES-1:0] lpick_req;
  trk_vec_t [NUM_AXI-1:0][NUM_CLASSES-1:0] lpick_grant;
  trk_idx_t [NUM_AXI-1:0][NUM_CLASSES-1:0] lpick_id_r;
  issue_t [NUM_AXI-1:0][NUM_CLASSES-1:0] lpick_data;
  logic [TRACKERS-1:0][SRC_W-1:0] src_vec;
  logic [NUM_AXI-1:0][NUM_CLASSES-1:0] pop_any;
  trk_idx_t [NUM_AXI-1:0][NUM_CLASSES-1:0] pop_id;
  logic [TRK_STAMP_W-1:0] pop_tick;

  // Responses
  logic [NUM_HOSTS-1:0][HOST_TRACKERS-1:0] rpick_req;
  logic [NUM_HOSTS-1:0][HOST_TRACKERS-1:0] rpick_grant;
  trk_idx_t [NUM_HOSTS-1:0] rpick_id_r;
  rsp_t [NUM_HOSTS-1:0] rsp_push_data;
  logic [NUM_HOSTS-1:0] rsp_fire;
  trk_idx_t [NUM_HOSTS-1:0] rsp_sent_id;

  // Retirement of cancelled trackers and RRB releases
  logic [NUM_AXI-1:0] ret_valid_r;
  trk_idx_t [NUM_AXI-1:0] ret_id_r;
  trk_vec_t [NUM_AXI-1:0] ret_req;
  logic [NUM_AXI-1:0] ret_valid;
  trk_vec_t [NUM_AXI-1:0] ret_grant;

  // Memory completions, one cycle after they arrive
  logic [NUM_AXI-1:0] rd_done_valid_r;
  rd_done_t [NUM_AXI-1:0] rd_done_r;
  logic [NUM_AXI-1:0] wr_done_valid_r;
  wr_done_t [NUM_AXI-1:0] wr_done_r;
  trk_idx_t [NUM_AXI-1:0] rd_done_id;
  trk_idx_t [NUM_AXI-1:0] wr_done_id;
  rrb_idx_t [NUM_AXI-1:0] rd_done_slot;
  logic [NUM_AXI-1:0][1:0] rd_done_status;
  logic [NUM_AXI-1:0] wr_done_error;

  // Successor wake-ups
  logic [NUM_WAKES-1:0] wake_valid;
  trk_idx_t [NUM_WAKES-1:0] wake_id;

  logic [NUM_HOSTS-1:0] fail_stop_r;
  logic [NUM_HOSTS-1:0] req_drain;

  // Outputs held in flops
  logic [NUM_HOSTS-1:0] wdb_release_valid_r;
  wdb_idx_t [NUM_HOSTS-1:0] wdb_release_slot_r;

  // Derive tracker views
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      is_host[i] = i < HOST_TRACKERS;
      is_evict[i] = i >= EVICT_FIRST && i < EVICT_FIRST + EVICT_TRACKERS;
      is_sweep[i] = i >= SWEEP_FIRST && i < SWEEP_FIRST + SWEEP_TRACKERS;
      port_of[i] = dline_r[i][TRK_PORT_LSB+:2];
      set_of[i] = 9'({dline_r[i][10:4], dline_r[i][1:0]} & 9'(SET_MASK));
      cancel[i]  = valid_r[i] && is_host[i] && fail_stop_r[host_r[i]];
      data_write[i] = cstate_r[i] == C_DATA;
      eff_kind[i] = data_write[i] ? IK_WRITE : kind_r[i];
      // A fail-stopped requester past the filter still writes, on the
      // internal lists because its own are flushed. Its read is dropped.
      cancel_mem[i] = cancel[i] && shared_r[i] && passed_r[i] &&
          (data_write[i] || kind_r[i] != IK_READ);
      src_of[i]  = (is_host[i] && !cancel_mem[i]) ? ALLOC_W'(host_r[i]) : ALLOC_W'(SRC_INTERNAL);
      waiting[i] = valid_r[i] && mstate_r[i] == M_WAIT;
      listed[i]  = valid_r[i] && mstate_r[i] == M_LISTED;
    end

    // Mark the trackers of each port and host in whole vectors
    for (int p = 0; p < NUM_AXI; p++) begin
      for (int i = 0; i < TRACKERS; i++) on_port[p][i] = port_of[i] == 2'(p);
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int i = 0; i < HOST_TRACKERS; i++) of_host[h][i] = host_r[i] == HOST_W'(h);
    end
    for (int i = 0; i < HOST_TRACKERS; i++) rsp_owed[i] = valid_r[i] && rstate_r[i] == R_PEND && !cancel[i];
  end

  // Collect the fields that are read by tracker number
  always_comb begin
    for (int i = TRACKERS; i < TRK_SLOTS; i++) begin
      issue_view[i] = '0;
      rsp_view[i]   = '0;
      chain_view[i] = '0;
      sent_view[i]  = '0;
      look_view[i]  = '0;
      host_view[i]  = '0;
      cancel_view[i] = 1'b0;
      ungrant_view[i] = 1'b0;
    end
    for (int i = 0; i < TRACKERS; i++) begin
      host_view[i] = host_r[i];
      cancel_view[i] = cancel[i];
      issue_view[i].kind = eff_kind[i];
      issue_view[i].dline = dline_r[i];
      issue_view[i].wdb = data_write[i] ? wdb_idx_t'(WDB_SLOTS + 32'(sd_slot_r[i])) : wdb_r[i];
      issue_view[i].rrb = rrb_r[i];
      issue_view[i].poison = data_write[i] ? sd_poison_r[i] : poison_r[i];
      issue_view[i].writeback = !data_write[i] && writeback_r[i];
      issue_view[i].wdb_host = data_write[i] ? sd_host_r[i] : host_r[i];
      rsp_view[i].is_read = is_read_r[i];
      rsp_view[i].tag = tag_r[i];
      rsp_view[i].status = status_r[i];
      rsp_view[i].has_line = has_line_r[i];
      rsp_view[i].port = port_of[i];
      rsp_view[i].rrb = rrb_r[i];
      chain_view[i].active = active_r[i];
      chain_view[i].read_final = kind_r[i] == IK_READ || (cancel[i] && !cancel_mem[i]) ||
          timed_out_r[i];
      chain_view[i].next_valid = next_valid_r[i];
      chain_view[i].next = next_r[i];
      chain_view[i].rrb_held = rrb_held_r[i];
      chain_view[i].rrb = rrb_r[i];
      chain_view[i].shared = shared_r[i];
      chain_view[i].mem_done = mstate_r[i] == M_DONE;
      chain_view[i].pred_live = pred_live_r[i];
      chain_view[i].next_read = next_read_r[i];
      chain_view[i].rd_req = is_read_r[i] && !own_r[i] && !is_evict[i];
      chain_view[i].pass2 = pass2_r[i];
      chain_view[i].data_write = data_write[i];
      chain_view[i].data_poison = sd_poison_r[i] && sd_lost_r[i];
      chain_view[i].dline = dline_r[i];
      sent_view[i].release_wdb = release_r[i];
      sent_view[i].stale = stale_r[i];
      sent_view[i].wdb = wdb_r[i];
      look_view[i].own = own_r[i];
      look_view[i].wb = wb_r[i];
      look_view[i].write = kind_r[i] != IK_READ;
      look_view[i].pass2 = pass2_r[i];
      look_view[i].ungrant = ungrant_need[i];
      ungrant_view[i] = ungrant_need[i];
      look_view[i].host = host_r[i];
      look_view[i].dline = dline_r[i];
      look_view[i].shx = shx_r[i];
    end
  end

  // Allocate trackers within the host limits
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) req_drain[h] = i_req[h].drain;
  end

  jpm_trk_alloc #(
      .HOST_TRACKERS(HOST_TRACKERS),
      .INT_TRACKERS (INT_TRACKERS),
      .HOST_RESERVED(HOST_RESERVED),
      .HOST_CAP     (HOST_CAP),
      .SCRUB_TRACKERS(SCRUB_TRACKERS),
      .EVICT_TRACKERS(EVICT_TRACKERS)
  ) u_alloc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_req_valid),
      .i_req_drain (req_drain),
      .o_req_ready (o_req_ready),
      .i_wb_valid  (i_wb_valid),
      .o_wb_ready  (o_wb_ready),
      .i_evict_valid(evq_valid),
      .o_evict_take(evict_take),
      .o_take      (lane_take),
      .o_id        (lane_id),
      .i_valid     (valid_r),
      .i_free      (free_now),
      .i_host      (host_r[HOST_TRACKERS-1:0]),
      .i_rsp_stall (o_rsp_valid & ~i_rsp_ready),
      .i_room      (i_credit_room),
      .i_fail_stop (i_fail_stop),
      .o_drain_done(o_drain_done),
      .o_host_busy (o_host_busy)
  );

  // Present each request as an allocation lane
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      lane_err[h] = i_req[h].err != DE_NONE;
      lane_dline[h] = i_req[h].dline;
      lane_op[h] = i_req[h].op;
      lane_tag[h] = i_req[h].tag;
      lane_wdb[h] = i_req[h].wdb_slot;
      lane_shared[h] = i_req[h].shared;
      lane_own[h] = i_req[h].op == REQ_RD_OWN;
      lane_wb[h] = i_req[h].op == REQ_WB;
      lane_rd_req[h] = i_req[h].shared && i_req[h].op == REQ_RD;
      lane_shx[h] = i_req[h].shx;
      case (i_req[h].op)
        REQ_WR_FULL, REQ_WB: lane_kind[h] = IK_WRITE;
        REQ_WR_PART:         lane_kind[h] = IK_PREAD;
        default:             lane_kind[h] = IK_READ;
      endcase
    end
    lane_err[SRC_INTERNAL] = 1'b0;
    lane_dline[SRC_INTERNAL] = sweep_take ? i_swe.dline : evict_take ? evq_victim : i_wb_dline;
    lane_op[SRC_INTERNAL] = REQ_WR_PART;
    lane_tag[SRC_INTERNAL] = '0;
    lane_wdb[SRC_INTERNAL] = '0;
    lane_kind[SRC_INTERNAL] = evict_take || sweep_take ? IK_WRITE : IK_PREAD;
    lane_shared[SRC_INTERNAL] = evict_take || sweep_take;
    lane_own[SRC_INTERNAL] = 1'b0;
    lane_wb[SRC_INTERNAL] = 1'b0;
    lane_rd_req[SRC_INTERNAL] = 1'b0;
    lane_shx[SRC_INTERNAL] = sweep_take ? i_swe.shx : '0;
  end

  // Check the line of every new tracker
  assign matchable = active_r & tail_r;

  jpm_trk_check #(
      .TRACKERS(TRACKERS)
  ) u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lane_valid(s1_line),
      .i_lane_id   (s1_id_r),
      .i_lane_dline(s1_dline_r),
      .i_lane_kind (s1_kind_r),
      .i_lane_wdb  (s1_wdb_r),
      .i_lane_shared(s1_shared_r & ~s1_err_r),
      .i_lane_read (s1_rd_req_r & ~s1_err_r),
      .i_tail      (matchable),
      .i_active    (active_r),
      .i_done      (done_now),
      .i_dline     (dline_r),
      .o_valid     (s2_valid),
      .o_id        (s2_id),
      .o_dline     (s2_dline),
      .o_kind      (s2_kind),
      .o_wdb       (s2_wdb),
      .o_shared    (res_shared),
      .o_read      (res_read),
      .o_link      (res_link),
      .o_pred      (pred_vec)
  );

  // Flush and hide the lists of a fail-stopped host, and all of them in reset
  assign lane_flush = {!i_rst_n, i_fail_stop | {NUM_HOSTS{!i_rst_n}}};

  // Link each chained request and send the others to their lists

  always_comb begin
    link_hit = '0;
    link_succ = next_r;
    link_read = next_read_r;
    direct_push = '0;
    for (int l = 0; l < NUM_ALLOC; l++) begin
      res_port[l] = s2_dline[l][TRK_PORT_LSB+:2];
      res_write[l] = s2_kind[l] == IK_WRITE;
      res_direct[l] = s2_valid[l] && !res_link[l] && !res_shared[l] && !lane_flush[l] &&
          list_room[res_port[l]][l][res_write[l]];
      res_early[l] = res_link[l] && res_read[l] && |(pred_vec[l] & early_r);
      direct_push[res_port[l]][l] = res_direct[l];
      direct_data[l] = '0;
      direct_data[l].trk = TRK_ID_W'(s2_id[l]);
      direct_data[l].kind = s2_kind[l];
      direct_data[l].dline = s2_dline[l];
      direct_data[l].wdb_slot = s2_wdb[l];
      direct_data[l].writeback = l == SRC_INTERNAL;
      direct_data[l].wdb_host = HOST_W'(l);
      if (res_link[l]) begin
        for (int i = 0; i < TRACKERS; i++) begin
          if (pred_vec[l][i]) begin
            link_hit[i]  = 1'b1;
            link_succ[i] = s2_id[l];
            link_read[i] = res_read[l];
          end
        end
      end
    end
  end

  // Push a read or write that its lookup let go straight into its list,
  // unless the line check pushes to the same list in this cycle
  always_comb begin
    go_direct_hit = '0;
    for (int p = 0; p < NUM_AXI; p++) begin
      go_view[p] = issue_view[res_id[p]];
      go_src[p] = ALLOC_W'(host_view[res_id[p]]);
      go_write[p] = go_view[p].kind == IK_WRITE;
      go_direct[p] = res_valid_r[p] && res_code[p] == CR_GO && !res_evict[p] && !res_sweep[p] &&
          !cancel_view[res_id[p]] && !direct_push[p][go_src[p]] && !lane_flush[go_src[p]] &&
          list_room[p][go_src[p]][go_write[p]];
      if (go_direct[p]) go_direct_hit[res_id[p]] = 1'b1;
      for (int l = 0; l < NUM_ALLOC; l++) begin
        list_push[p][l] = direct_push[p][l] || (go_direct[p] && go_src[p] == ALLOC_W'(l));
        list_write[p][l] = direct_push[p][l] ? res_write[l] : go_write[p];
        list_data[p][l] = direct_data[l];
        if (!direct_push[p][l]) begin
          list_data[p][l].trk = TRK_ID_W'(res_id[p]);
          list_data[p][l].kind = go_view[p].kind;
          list_data[p][l].dline = go_view[p].dline;
          list_data[p][l].wdb_slot = go_view[p].wdb;
          list_data[p][l].rrb_slot = go_view[p].rrb;
          list_data[p][l].poison = go_view[p].poison;
          list_data[p][l].writeback = go_view[p].writeback;
          list_data[p][l].wdb_host = go_view[p].wdb_host;
        end
      end
    end
  end

  // Offer ready trackers to the lists of their port and class
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      src_vec[i] = SRC_W'(src_of[i]);
      offer[i] = valid_r[i] && (mstate_r[i] == M_READY || go_fast[i]) &&
          (!cancel[i] || cancel_mem[i]) && !retire_q_r[i];
      offer_write[i] = eff_kind[i] == IK_WRITE || eff_kind[i] == IK_PWRITE;
    end
    for (int p = 0; p < NUM_AXI; p++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        lpick_req[p][k] = offer & on_port[p] & (k == CLASS_WR ? offer_write : ~offer_write);
      end
    end
  end

  // Find the trackers to retire or whose RRB slot to release
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      retire_ready[i] = valid_r[i] && !retire_q_r[i] && !ungrant_need[i] &&
          ((cancel[i] && !cancel_mem[i] && !(shared_r[i] && pred_live_r[i]) &&
            (mstate_r[i] == M_READY || mstate_r[i] == M_LISTED)) ||
           (mstate_r[i] == M_DONE && rstate_r[i] == R_SENT && rrb_held_r[i] &&
            !(shared_r[i] && active_r[i] && pred_live_r[i])) ||
           (shared_r[i] && active_r[i] && !pred_live_r[i] && mstate_r[i] == M_DONE &&
            rstate_r[i] == R_SENT) ||
           (cancel[i] && shared_r[i] && !passed_r[i] && !pred_live_r[i] &&
            mstate_r[i] == M_COH && (cstate_r[i] == C_ENTER || cstate_r[i] == C_FULL)));
    end
  end

  for (genvar p = 0; p < NUM_AXI; p++) begin : g_port
    // Read the picked trackers one cycle after the pick
    for (genvar k = 0; k < NUM_CLASSES; k++) begin : g_data
      always_comb begin
        lpick_view[p][k] = issue_view[lpick_id_r[p][k]];
        lpick_data[p][k] = '0;
        lpick_data[p][k].trk = TRK_ID_W'(lpick_id_r[p][k]);
        lpick_data[p][k].kind = lpick_view[p][k].kind;
        lpick_data[p][k].dline = lpick_view[p][k].dline;
        lpick_data[p][k].wdb_slot = lpick_view[p][k].wdb;
        lpick_data[p][k].rrb_slot = lpick_view[p][k].rrb;
        lpick_data[p][k].poison = lpick_view[p][k].poison;
        lpick_data[p][k].writeback = lpick_view[p][k].writeback;
        lpick_data[p][k].wdb_host = lpick_view[p][k].wdb_host;
      end
    end

    jpm_trk_ready #(
        .TRACKERS(TRACKERS)
    ) u_ready (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_flush       (lane_flush),
        .i_direct_valid(list_push[p]),
        .i_direct_write(list_write[p]),
        .i_direct      (list_data[p]),
        .o_room        (list_room[p]),
        .i_ready       (lpick_req[p]),
        .i_src         (src_vec),
        .o_pick_grant  (lpick_grant[p]),
        .i_pick_data   (lpick_data[p]),
        .o_rd_valid    (o_rd_valid[p]),
        .o_rd_head     (o_rd_head[p]),
        .i_rd_pop      (i_rd_pop[p]),
        .o_wr_valid    (o_wr_valid[p]),
        .o_wr_head     (o_wr_head[p]),
        .i_wr_pop      (i_wr_pop[p]),
        .o_pop_valid   (pop_any[p]),
        .o_pop_id      (pop_id[p])
    );

    // Register the picked trackers here rather than in the lists, because
    // the table read that follows would otherwise cross into the lists and
    // back in one cycle
    always_ff @(posedge i_clk) begin
      for (int k = 0; k < NUM_CLASSES; k++) lpick_id_r[p][k] <= grant_index(lpick_grant[p][k]);
    end

    // Retire cancelled trackers and release RRB slots, one per port
    assign ret_req[p] = retire_ready & on_port[p];

    jpm_trk_pick #(
        .N(TRACKERS)
    ) u_ret_pick (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_req    (ret_req[p]),
        .i_advance(1'b1),
        .o_valid  (ret_valid[p]),
        .o_grant  (ret_grant[p])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ret_valid_r[p] <= 1'b0;
      end else begin
        ret_valid_r[p] <= ret_valid[p];
      end
      ret_id_r[p] <= grant_index(ret_grant[p]);
    end

    assign ret_view[p] = chain_view[ret_id_r[p]];
    assign o_rrb_release_valid[p] = i_rst_n && ret_valid_r[p] && ret_view[p].rrb_held;
    assign o_rrb_release_slot[p] = ret_view[p].rrb;
  end

  // Register the memory completions, which arrive late in the cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_done_valid_r <= '0;
      wr_done_valid_r <= '0;
    end else begin
      rd_done_valid_r <= i_rd_done_valid;
      wr_done_valid_r <= i_wr_done_valid;
    end
    rd_done_r <= i_rd_done;
    wr_done_r <= i_wr_done;
  end

  // Narrow the completed tracker numbers to the table
  always_comb begin
    for (int p = 0; p < NUM_AXI; p++) begin
      rd_done_id[p] = ID_W'(rd_done_r[p].trk);
      wr_done_id[p] = ID_W'(wr_done_r[p].trk);
      rd_done_slot[p] = rd_done_r[p].rrb_slot;
      rd_done_status[p] = rd_done_r[p].status;
      wr_done_error[p] = wr_done_r[p].error;
    end
  end

  // Decode pops, completions and engine steps. A pop is taken from the ready
  // lists a cycle after memory took it, so the tracker reads as listed for
  // that cycle. The tracker cannot complete, time out or be cancelled in it:
  // memory answers two cycles after a pop at the earliest, the sweep reads
  // the pop below, and a list is hidden in the cycle its host fail-stops.
  always_comb begin
    pop_hit = '0;
    list_pick_hit = '0;
    ret_pick_hit = '0;
    ret_exec_hit = '0;
    rd_hit = '0;
    wr_hit = '0;
    for (int p = 0; p < NUM_AXI; p++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (pop_any[p][k]) pop_hit[pop_id[p][k]] = 1'b1;
        list_pick_hit |= lpick_grant[p][k];
      end
      list_pick_hit |= go_direct_hit;
      ret_pick_hit |= ret_grant[p];
      if (ret_valid_r[p]) ret_exec_hit[ret_id_r[p]] = 1'b1;
      if (rd_done_valid_r[p]) rd_hit[rd_done_id[p]] = 1'b1;
      if (wr_done_valid_r[p]) wr_hit[wr_done_id[p]] = 1'b1;
    end
  end

  // Mark the line work that ends in this cycle
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      logic [1:0] status;
      status = rd_done_r[port_of[i]].status;
      rd_final[i] = kind_r[i] == IK_READ || (cancel[i] && !cancel_mem[i]) || timed_out_r[i] ||
          status == 2'(RSP_ERROR);
      mem_end[i] = (rd_hit[i] && rd_final[i]) || (wr_hit[i] && !data_write[i]);
      rsp_end[i] = rsp_sent_hit[i] && shared_r[i] && active_r[i] && mstate_r[i] == M_DONE &&
          !pred_live_r[i];
      done_now[i] = (!shared_r[i] && mem_end[i]) || rsp_end[i] || (ret_exec_hit[i] && active_r[i]) ||
          ev_retire[i];
    end
  end

  // Wake the successor of each tracker whose line work ends. A read
  // completion ends the line work of its own tracker, so its status is taken
  // from the port that delivered it rather than through the tracker's port.
  always_comb begin
    for (int p = 0; p < NUM_AXI; p++) begin
      rd_view[p] = chain_view[rd_done_id[p]];
      wr_view[p] = chain_view[wr_done_id[p]];
      wake_valid[3*p] = rd_done_valid_r[p] && rd_view[p].next_valid && !rd_view[p].shared &&
          (rd_view[p].read_final || rd_done_r[p].status == 2'(RSP_ERROR));
      wake_id[3*p] = rd_view[p].next;
      wake_valid[3*p+1] = wr_done_valid_r[p] && wr_view[p].next_valid && !wr_view[p].shared;
      wake_id[3*p+1] = wr_view[p].next;
      wake_valid[3*p+2] = ret_valid_r[p] && ret_view[p].active && ret_view[p].next_valid;
      wake_id[3*p+2] = ret_view[p].next;
    end
    // An eviction tracker hands its victim line on at its second result
    for (int p = 0; p < NUM_AXI; p++) begin
      wake_valid[3*NUM_AXI+NUM_HOSTS+p] = res_valid_r[p] && res_evict[p] && res_view[p].pass2 &&
          (res_code[p] == CR_GO || res_code[p] == CR_ERROR) && res_view[p].next_valid;
      wake_id[3*NUM_AXI+NUM_HOSTS+p] = res_view[p].next;
    end
    // A shared line is handed on once its response is packed
    for (int h = 0; h < NUM_HOSTS; h++) begin
      sent_chain[h] = chain_view[rsp_sent_id[h]];
      wake_valid[3*NUM_AXI+h] = rsp_fire[h] && sent_chain[h].shared && sent_chain[h].active &&
          sent_chain[h].mem_done && !sent_chain[h].pred_live && sent_chain[h].next_valid;
      wake_id[3*NUM_AXI+h] = sent_chain[h].next;
    end
    wake_hit = '0;
    for (int w = 0; w < NUM_WAKES; w++) begin
      if (wake_valid[w]) wake_hit[wake_id[w]] = 1'b1;
    end
  end

  // Responses, picked per host into a short queue
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_rsp
    always_comb begin
      rpick_req[h] = rsp_owed & of_host[h];
      rpick_view[h] = rsp_view[rpick_id_r[h]];
      rsp_push_data[h].is_data = rpick_view[h].is_read;
      rsp_push_data[h].tag = rpick_view[h].tag;
      rsp_push_data[h].status = rpick_view[h].status;
      rsp_push_data[h].trk = TRK_ID_W'(rpick_id_r[h]);
      rsp_push_data[h].has_line = rpick_view[h].has_line;
      rsp_push_data[h].axi_port = rpick_view[h].port;
      rsp_push_data[h].rrb_slot = rpick_view[h].rrb;
    end

    jpm_trk_rsp #(
        .HOST_TRACKERS(HOST_TRACKERS)
    ) u_rsp (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_flush   (lane_flush[h]),
        .i_pend    (rpick_req[h]),
        .o_grant   (rpick_grant[h]),
        .i_pick_rsp(rsp_push_data[h]),
        .o_valid   (o_rsp_valid[h]),
        .o_rsp     (o_rsp[h]),
        .i_ready   (i_rsp_ready[h]),
        .o_fire    (rsp_fire[h])
    );

    always_ff @(posedge i_clk) begin
      rpick_id_r[h] <= grant_index(trk_vec_t'(rpick_grant[h]));
    end
  end

  always_comb begin
    rsp_pick_hit = '0;
    rsp_sent_hit = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      rsp_pick_hit[HOST_TRACKERS-1:0] |= rpick_grant[h];
      rsp_sent_id[h] = ID_W'(o_rsp[h].trk);
      if (rsp_fire[h]) rsp_sent_hit[rsp_sent_id[h]] = 1'b1;
    end
  end

  // Sweep issued trackers for timeouts
  jpm_trk_sweep #(
      .HOST_TRACKERS(HOST_TRACKERS),
      .INT_TRACKERS (INT_TRACKERS)
  ) u_sweep (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_timeout  (i_cfg.trk_timeout),
      .i_valid    (valid_r),
      .i_mstate   (mstate_r),
      .i_timed_out(timed_out_r | sd_timeout_r),
      .i_cancel   (cancel),
      .i_stamp    (stamp_r),
      .i_host     (host_r),
      .i_tag      (tag_r),
      .i_dline    (dline_r),
      .i_rd_hit   (rd_hit),
      .i_wr_hit   (wr_hit),
      .i_pop_valid(pop_any),
      .i_pop_id   (pop_id),
      .o_pop_tick (pop_tick),
      .o_timeout  (tmo_hit),
      .o_err_valid(o_err_valid),
      .o_err      (o_err)
  );

  // Register the fail-stops that cancel a host's trackers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_stop_r <= '0;
    end else begin
      fail_stop_r <= i_fail_stop;
    end
  end

  // Free trackers whose work and response are finished
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      bulk_free[i] = valid_r[i] && mstate_r[i] == M_DONE && rstate_r[i] == R_SENT &&
          !rrb_held_r[i] && !retire_q_r[i] && !active_r[i];
    end
    free_now = bulk_free | ret_exec_hit | ev_retire;
  end

  // Register the requests taken at the tracker boundary. The handshake
  // depends on the request and on the host counts, so the table is written
  // from these registers a cycle later and the allocator counts the trackers
  // in this stage as busy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_take_r <= '0;
    end else begin
      s1_take_r <= lane_take;
      if (sweep_take) s1_take_r[SRC_INTERNAL] <= 1'b1;
    end
    s1_err_r   <= lane_err;
    s1_id_r    <= lane_id;
    if (sweep_take) s1_id_r[SRC_INTERNAL] <= sweep_id;
    s1_dline_r <= lane_dline;
    s1_kind_r  <= lane_kind;
    s1_tag_r   <= lane_tag;
    s1_wdb_r   <= lane_wdb;
    s1_shared_r <= lane_shared;
    s1_own_r   <= lane_own;
    s1_wb_r    <= lane_wb;
    s1_rd_req_r <= lane_rd_req;
    s1_shx_r   <= lane_shx;
    for (int l = 0; l < NUM_ALLOC; l++) begin
      s1_read_r[l] <= lane_op[l] == REQ_RD || lane_op[l] == REQ_RD_OWN;
    end
  end

  assign s1_line = s1_take_r & ~s1_err_r;

  // Write the tracker table
  jpm_trk_table #(
      .HOST_TRACKERS (HOST_TRACKERS),
      .INT_TRACKERS  (INT_TRACKERS),
      .EVICT_FIRST   (EVICT_FIRST),
      .EVICT_TRACKERS(EVICT_TRACKERS),
      .SWEEP_TRACKERS(SWEEP_TRACKERS)
  ) u_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_new_valid     (s1_take_r),
      .i_new_err       (s1_err_r),
      .i_new_id        (s1_id_r),
      .i_new_read      (s1_read_r),
      .i_new_tag       (s1_tag_r),
      .i_new_dline     (s1_dline_r),
      .i_new_kind      (s1_kind_r),
      .i_new_wdb       (s1_wdb_r),
      .i_new_shared    (s1_shared_r),
      .i_new_own       (s1_own_r),
      .i_new_wb        (s1_wb_r),
      .i_new_shx       (s1_shx_r),
      .i_resolve_valid (s2_valid),
      .i_resolve_id    (s2_id),
      .i_resolve_link  (res_link),
      .i_resolve_direct(res_direct),
      .i_resolve_shared(res_shared),
      .i_resolve_early (res_early),
      .i_link_hit      (link_hit),
      .i_link_succ     (link_succ),
      .i_link_read     (link_read),
      .i_wake          (wake_hit),
      .i_early         (early_hit),
      .i_requeue       (requeue),
      .i_list_pick     (list_pick_hit),
      .i_pop           (pop_hit),
      .i_pop_tick      (pop_tick),
      .i_rd_hit        (rd_hit),
      .i_rd_final      (rd_final),
      .i_rd_slot       (rd_done_slot),
      .i_rd_status     (rd_done_status),
      .i_wr_hit        (wr_hit),
      .i_wr_error      (wr_done_error),
      .i_mem_end       (mem_end & shared_r),
      .i_done          (done_now),
      .i_look_pick     (look_pick_hit),
      .i_res_hit       (res_hit),
      .i_res_code      (res_code),
      .i_res_snoop     (res_snoop),
      .i_res_poison    (res_poison),
      .i_sdone         (sdone_hit),
      .i_sdone_data    (sdone_data),
      .i_sdone_slot    (sdone_slot),
      .i_sdone_poison  (sdone_poison),
      .i_set_free      (set_hit),
      .i_ev_take       (ev_take_hit),
      .i_ev_go         (ev_go_hit),
      .i_ev_err        (ev_err_hit),
      .i_ungrant       (ungrant_go),
      .i_timeout       (tmo_hit),
      .i_rsp_pick      (rsp_pick_hit),
      .i_rsp_sent      (rsp_sent_hit),
      .i_cancel        (cancel),
      .i_retire_pick   (ret_pick_hit),
      .i_free          (free_now),
      .o_valid         (valid_r),
      .o_active        (active_r),
      .o_tail          (tail_r),
      .o_next_valid    (next_valid_r),
      .o_rrb_held      (rrb_held_r),
      .o_timed_out     (timed_out_r),
      .o_poison        (poison_r),
      .o_is_read       (is_read_r),
      .o_has_line      (has_line_r),
      .o_writeback     (writeback_r),
      .o_retire_q      (retire_q_r),
      .o_mstate        (mstate_r),
      .o_rstate        (rstate_r),
      .o_host          (host_r),
      .o_tag           (tag_r),
      .o_dline         (dline_r),
      .o_wdb           (wdb_r),
      .o_rrb           (rrb_r),
      .o_kind          (kind_r),
      .o_status        (status_r),
      .o_next          (next_r),
      .o_stamp         (stamp_r),
      .o_shared        (shared_r),
      .o_own           (own_r),
      .o_wb            (wb_r),
      .o_shx           (shx_r),
      .o_cstate        (cstate_r),
      .o_passed        (passed_r),
      .o_pass2         (pass2_r),
      .o_snoop         (snoop_r),
      .o_sd_valid      (sd_valid_r),
      .o_sd_host       (sd_host_r),
      .o_sd_slot       (sd_slot_r),
      .o_sd_poison     (sd_poison_r),
      .o_sd_lost       (sd_lost_r),
      .o_sd_timeout    (sd_timeout_r),
      .o_pred_live     (pred_live_r),
      .o_early         (early_r),
      .o_next_read     (next_read_r),
      .o_release       (release_r),
      .o_stale         (stale_r)
  );

  // Release the WDB slots of error writes at allocation, and those of writes
  // that end without reading their data as their response leaves. A vector
  // per host marks the slots owed a release, up to two a cycle, and gives one
  // a cycle in turn round the slots. It cannot overflow, because a slot is
  // owed at most once.
  //
  // A fail-stop clears the host's vector and blocks its marks, and a cancelled
  // tracker releases nothing, because the restart of the port frees every
  // slot and a release given after it would free a slot twice.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_release
    logic refuse_r;
    wdb_idx_t refuse_slot_r;
    logic answer_r;
    wdb_idx_t answer_slot_r;
    wdb_vec_t refuse_mark;
    wdb_vec_t answer_mark;
    wdb_vec_t owed_r;
    wdb_vec_t after_last;
    wdb_vec_t owed_after;
    wdb_vec_t fill_after;
    wdb_vec_t fill_all;
    wdb_vec_t give;
    wdb_idx_t last_r;

    always_comb begin
      sent_sel[h] = sent_view[rsp_sent_id[h]];
      rel_push[h] = rsp_fire[h] && sent_sel[h].release_wdb;
    end

    // Register the two sources of releases
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        refuse_r <= 1'b0;
        answer_r <= 1'b0;
      end else begin
        refuse_r <= lane_take[h] && lane_err[h] && lane_op[h] != REQ_RD &&
            lane_op[h] != REQ_RD_OWN && !fail_stop_r[h];
        answer_r <= rel_push[h] && !fail_stop_r[h];
      end
      refuse_slot_r <= lane_wdb[h];
      answer_slot_r <= sent_sel[h].wdb;
    end

    // Pick the first owed slot after the last one given, else the first
    always_comb begin
      refuse_mark = '0;
      answer_mark = '0;
      if (refuse_r) refuse_mark[refuse_slot_r] = 1'b1;
      if (answer_r) answer_mark[answer_slot_r] = 1'b1;
      for (int i = 0; i < WDB_SLOTS; i++) after_last[i] = WDB_IDX_W'(i) > last_r;
      owed_after = owed_r & after_last;
      fill_after = fill_up(owed_after);
      fill_all = fill_up(owed_r);
      give = (|owed_after) ? owed_after & ~(fill_after << 1) : owed_r & ~(fill_all << 1);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || fail_stop_r[h]) begin
        owed_r <= '0;
        wdb_release_valid_r[h] <= 1'b0;
      end else begin
        owed_r <= (owed_r & ~give) | refuse_mark | answer_mark;
        wdb_release_valid_r[h] <= |owed_r;
      end
      if (!i_rst_n) begin
        last_r <= '0;
      end else if (|owed_r) begin
        last_r <= slot_index(give);
      end
    end

    assign wdb_release_slot_r[h] = last_r;
  end

  assign o_wdb_release_valid = i_rst_n ? wdb_release_valid_r : '0;
  assign o_wdb_release_slot  = wdb_release_slot_r;

  // Count stale write-backs as their CPL leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_pulse_r <= '0;
    end else begin
      for (int h = 0; h < NUM_HOSTS; h++) stale_pulse_r[h] <= rsp_fire[h] && sent_sel[h].stale;
    end
  end

  assign o_stale_wb = stale_pulse_r;

  // Offer trackers at the head of a shared line to their slice's queue. A
  // new tracker that heads its line is offered as the line check resolves
  // it, to keep the idle read of a shared line within its figure.
  always_comb begin
    look_new = '0;
    for (int l = 0; l < NUM_ALLOC; l++) begin
      if (s2_valid[l] && !res_link[l] && res_shared[l] && !lane_flush[l]) begin
        look_new[res_port[l]][s2_id[l]] = 1'b1;
      end
    end
    for (int p = 0; p < NUM_AXI; p++) begin
      for (int i = 0; i < TRACKERS; i++) begin
        look_req[p][i] = look_new[p][i] || (pass2_fast[i] && port_of[i] == 2'(p)) ||
            (ungrant_ready[i] && port_of[i] == 2'(p)) ||
            (valid_r[i] && mstate_r[i] == M_COH && cstate_r[i] == C_ENTER && !cancel[i] &&
             port_of[i] == 2'(p));
      end
    end
  end

  for (genvar p = 0; p < NUM_AXI; p++) begin : g_look
    logic [EV_W-1:0] look_ev_index;

    // Build the lookup from the tracker picked in the last cycle
    always_comb begin
      look_sel[p] = look_view[look_id[p]];
      look_ev_index = EV_W'(32'(look_id[p]) - EVICT_FIRST);
      look_ev[p] = ev_r[look_ev_index];
      look_data[p] = '0;
      look_data[p].trk = TRK_ID_W'(look_id[p]);
      look_data[p].host = look_sel[p].host;
      look_data[p].dline = look_sel[p].dline;
      look_data[p].shx = look_sel[p].shx;
      if (32'(look_id[p]) >= EVICT_FIRST && 32'(look_id[p]) < EVICT_FIRST + EVICT_TRACKERS) begin
        look_data[p].kind = look_sel[p].pass2 ? CK_EVICT2 : CK_EVICT1;
        look_data[p].shx = look_ev[p].shx;
        look_data[p].way = look_ev[p].way;
        look_data[p].wait_trk = TRK_ID_W'(look_ev[p].wait_trk);
        look_data[p].wait_host = look_ev[p].wait_host;
        look_data[p].wait_own = look_ev[p].wait_own;
        look_data[p].wait_cancel = fail_stop_r[look_ev[p].wait_host];
        look_data[p].wait_dline = look_ev[p].wait_dline;
      end else if (32'(look_id[p]) >= SWEEP_FIRST &&
                   32'(look_id[p]) < SWEEP_FIRST + SWEEP_TRACKERS) begin
        look_data[p].kind = CK_SWEEP;
        look_data[p].host = sweep_host_r[SW_W'(32'(look_id[p]) - SWEEP_FIRST)];
      end else if (look_sel[p].ungrant) begin
        look_data[p].kind = CK_UNGRANT;
      end else if (look_sel[p].wb) begin
        look_data[p].kind = CK_WB;
      end else if (look_sel[p].write) begin
        look_data[p].kind = CK_WRITE;
      end else if (look_sel[p].own) begin
        look_data[p].kind = CK_RD_OWN;
      end else begin
        look_data[p].kind = CK_RD_REQ;
      end
    end

    jpm_trk_look #(
        .TRACKERS(TRACKERS)
    ) u_look (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_req       (look_req[p]),
        .o_grant     (look_grant[p]),
        .o_pick_id   (look_id[p]),
        .i_pick_data (look_data[p]),
        .o_look_valid(o_look_valid[p]),
        .o_look      (o_look[p]),
        .i_look_ready(i_look_ready[p])
    );
  end

  // Register the results, set frees and snoop answers, which arrive late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= '0;
      set_free_valid_r <= '0;
      sdone_valid_r <= '0;
      fail_stop_q <= '0;
    end else begin
      res_valid_r <= i_res_valid;
      set_free_valid_r <= i_set_free_valid;
      sdone_valid_r <= i_snoop_done_valid;
      fail_stop_q <= fail_stop_r;
    end
    res_r <= i_res;
    set_free_set_r <= i_set_free_set;
    sdone_r <= i_snoop_done;
  end

  assign fail_rise = fail_stop_r & ~fail_stop_q;

  // Decode the results and the answers to tracker vectors
  always_comb begin
    look_pick_hit = '0;
    for (int p = 0; p < NUM_AXI; p++) look_pick_hit |= look_grant[p];
  end

  always_comb begin
    res_hit = '0;
    for (int p = 0; p < NUM_AXI; p++) begin
      res_id[p] = ID_W'(res_r[p].trk);
      res_code[p] = res_r[p].res;
      res_snoop[p] = res_r[p].snoop;
      res_poison[p] = res_r[p].poison;
      if (res_valid_r[p]) res_hit[res_id[p]] = 1'b1;
    end
    sdone_hit = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      sdone_data[h] = sdone_r[h].data;
      sdone_slot[h] = sdone_r[h].slot;
      sdone_poison[h] = sdone_r[h].poison;
      if (sdone_valid_r[h]) sdone_hit[h][ID_W'(sdone_r[h].trk)] = 1'b1;
    end
  end

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      // Offer a tracker whose lookup let it go to its ready list at once
      go_fast[i] = res_hit[i] && res_code[port_of[i]] == CR_GO && !is_evict[i] && !is_sweep[i] &&
          !go_direct_hit[i];
      set_hit[i] = set_free_valid_r[port_of[i]] && set_of[i] == set_free_set_r[port_of[i]];
      requeue[i] = cancel_mem[i] && mstate_r[i] == M_LISTED && fail_rise[host_r[i]];
    end
  end

  always_comb begin
    pass2_fast = '0;
    ev_retire = '0;

    // Send an eviction tracker to its second pass, or retire it, as soon as
    // its first pass and its answers allow. The eviction trackers are few,
    // so this costs little and shortens each eviction.
    for (int i = EVICT_FIRST; i < EVICT_FIRST + EVICT_TRACKERS; i++) begin
      logic [NUM_HOSTS-1:0] answered;
      logic answer_data;
      answered = '0;
      answer_data = 1'b0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        answered[h] = sdone_hit[h][i];
        answer_data |= sdone_hit[h][i] && (sdone_data[h] || sdone_poison[h]);
      end
      pass2_fast[i] = valid_r[i] && !pass2_r[i] &&
          ((res_hit[i] && res_code[port_of[i]] == CR_GO) ||
           (cstate_r[i] == C_SNOOP && (snoop_r[i] & ~answered) == '0 && !sd_valid_r[i] &&
            !sd_poison_r[i] && !answer_data) ||
           (data_write[i] && wr_hit[i] && !wr_done_error[port_of[i]] && !sd_timeout_r[i]));
      ev_retire[i] = res_hit[i] && pass2_r[i] &&
          (res_code[port_of[i]] == CR_GO || res_code[port_of[i]] == CR_ERROR);
    end
  end

  // Let a read in behind a read that snooped nobody, and hand a reserved way
  // from its eviction tracker to the tracker that waits for it
  for (genvar p = 0; p < NUM_AXI; p++) begin : g_result
    logic [EV_W-1:0] res_ev_index;

    always_comb begin
      res_view[p] = chain_view[res_id[p]];
      res_evict[p] = 32'(res_id[p]) >= EVICT_FIRST && 32'(res_id[p]) < EVICT_FIRST + EVICT_TRACKERS;
      res_sweep[p] = 32'(res_id[p]) >= SWEEP_FIRST &&
          32'(res_id[p]) < SWEEP_FIRST + SWEEP_TRACKERS;
      res_ungrant[p] = ungrant_view[res_id[p]];
      res_ev_index = EV_W'(32'(res_id[p]) - EVICT_FIRST);
      res_ev[p] = ev_r[res_ev_index];
    end
  end

  always_comb begin
    early_hit = '0;
    ev_go_hit = '0;
    ev_err_hit = '0;
    evq_push = '0;
    for (int p = 0; p < NUM_AXI; p++) begin
      if (res_valid_r[p] && res_code[p] == CR_GO && res_view[p].rd_req && !res_ungrant[p] &&
          res_view[p].next_valid && res_view[p].next_read) begin
        early_hit[res_view[p].next] = 1'b1;
      end
      if (res_valid_r[p] && res_evict[p]) begin
        if (res_code[p] == CR_GO && res_view[p].pass2) ev_go_hit[res_ev[p].wait_trk] = 1'b1;
        if (res_code[p] == CR_ERROR) ev_err_hit[res_ev[p].wait_trk] = 1'b1;
      end
      evq_push[p] = res_valid_r[p] && res_code[p] == CR_VICTIM;
    end
  end

  // Queue the trackers that wait for an eviction tracker
  jpm_trk_evq #(
      .DEPTH(1 << $clog2(HOST_TRACKERS)),
      .ID_W (ID_W)
  ) u_evq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (evq_push),
      .i_push_id    (res_id),
      .i_push_victim({res_r[3].victim, res_r[2].victim, res_r[1].victim, res_r[0].victim}),
      .i_push_way   ({res_r[3].way, res_r[2].way, res_r[1].way, res_r[0].way}),
      .o_valid      (evq_valid),
      .o_id         (evq_id),
      .o_victim     (evq_victim),
      .o_way        (evq_way),
      .i_pop        (evict_take)
  );

  // Give the eviction tracker what its second pass installs
  always_comb begin
    ev_take_hit = '0;
    if (evict_take) ev_take_hit[evq_id] = 1'b1;
    ev_new.wait_trk = evq_id;
    ev_new.way = evq_way;
    ev_new.wait_host = look_view[evq_id].host;
    ev_new.wait_own = look_view[evq_id].own;
    ev_new.wait_dline = look_view[evq_id].dline;
    ev_new.shx = look_view[evq_id].shx;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_evict_r <= 1'b0;
      evict_taken_r <= 1'b0;
    end else begin
      s1_evict_r <= evict_take;
      evict_taken_r <= evict_take;
    end
    s1_ev_r <= ev_new;
    for (int e = 0; e < EVICT_TRACKERS; e++) begin
      if (s1_evict_r && 32'(s1_id_r[SRC_INTERNAL]) == EVICT_FIRST + e) ev_r[e] <= s1_ev_r;
    end
  end

  assign o_evict_taken = evict_taken_r;

  // Raise code 19 when a poison write in place of an E holder's data is done
  always_comb begin
    for (int p = 0; p < NUM_AXI; p++) begin
      rec_valid[p] = wr_done_valid_r[p] && wr_view[p].data_write && wr_view[p].data_poison &&
          !wr_done_error[p];
      rec[p].code = ER_COH_POISON;
      rec[p].tag = '0;
      rec[p].addr = 40'(wr_view[p].dline);
    end
  end

  jpm_trk_errq #(
      .NUM_IN(NUM_AXI)
  ) u_errq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rec_valid),
      .i_rec  (rec),
      .o_valid(o_err_valid_glob),
      .o_rec  (o_err_glob),
      .o_drop (o_err_drop_glob)
  );

  // Show the internal trackers to the scrub engine
  always_comb begin
    for (int k = 0; k < INT_TRACKERS; k++) begin
      o_int_busy[k]  = valid_r[HOST_TRACKERS+k];
      o_int_dline[k] = dline_r[HOST_TRACKERS+k];
    end
  end

  // Remove the grant of a cancelled read that has passed the filter, once
  // its snoop data and memory work are over and before it retires. Writes
  // record no grant, so they retire as before.
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      ungrant_need[i] = cancel[i] && shared_r[i] && passed_r[i] && is_read_r[i] &&
          !ungranted_r[i];
      ungrant_go[i] = valid_r[i] && ungrant_need[i] && !retire_q_r[i] && !pred_live_r[i] &&
          cstate_r[i] == C_IDLE &&
          (mstate_r[i] == M_READY || mstate_r[i] == M_LISTED ||
           (mstate_r[i] == M_DONE && rstate_r[i] == R_SENT));
      ungrant_ready[i] = valid_r[i] && ungrant_need[i] && mstate_r[i] == M_COH &&
          cstate_r[i] == C_ENTER;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ungranted_r <= '0;
    end else begin
      for (int i = 0; i < TRACKERS; i++) begin
        if (free_now[i]) ungranted_r[i] <= 1'b0;
        else if (res_hit[i] && ungrant_need[i]) ungranted_r[i] <= 1'b1;
      end
    end
  end

  // Take swept lines into free sweep trackers, on the internal lane when
  // the allocator leaves it idle
  always_comb begin
    sweep_free_any = 1'b0;
    sweep_free = '0;
    for (int s = SWEEP_TRACKERS - 1; s >= 0; s--) begin
      if (!sweep_busy_r[s]) begin
        sweep_free_any = 1'b1;
        sweep_free = SW_W'(s);
      end
    end
  end

  assign o_swe_ready = i_rst_n && sweep_free_any && !lane_take[SRC_INTERNAL];
  assign sweep_take  = i_swe_valid && o_swe_ready;
  assign sweep_id    = trk_idx_t'(SWEEP_FIRST + 32'(sweep_free));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_busy_r <= '0;
    end else begin
      for (int s = 0; s < SWEEP_TRACKERS; s++) begin
        if (sweep_take && sweep_free == SW_W'(s)) sweep_busy_r[s] <= 1'b1;
        else if (free_now[SWEEP_FIRST+s]) sweep_busy_r[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweep_take) sweep_host_r[sweep_free] <= i_swe.host;
  end

  assign o_sweep_trk_busy = |sweep_busy_r;

  // A sweep tracker acts the same for a leave and a fail-stop
  /* verilator lint_off UNUSEDSIGNAL */
  logic swe_leave_unused;
  assign swe_leave_unused = i_swe.leave;
  /* verilator lint_on UNUSEDSIGNAL */

  // Answer the leave query two cycles later
  logic leave_query_r;
  logic [HOST_W-1:0] leave_host_r;
  shx_idx_t leave_shx_r;
  trk_vec_t leave_hit;
  trk_vec_t leave_snoop_hit;
  trk_vec_t leave_sweep;
  logic leave_busy_r;
  logic leave_snooped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leave_query_r <= 1'b0;
      leave_busy_r  <= 1'b0;
      leave_snooped_r <= 1'b0;
    end else begin
      leave_query_r <= i_leave_query_valid;
      leave_busy_r  <= leave_query_r && leave_hit != '0;
      leave_snooped_r <= leave_query_r && leave_snoop_hit != '0;
    end
    leave_host_r <= i_leave_query_host;
    leave_shx_r  <= i_leave_query_shx;
  end

  // An eviction tracker keeps the extent of its waiting line, not of its
  // victim, so it counts for every extent of the host
  always_comb begin
    leave_sweep = '0;
    for (int k = 0; k < SWEEP_TRACKERS; k++) begin
      leave_sweep[SWEEP_FIRST+k] = sweep_host_r[k] == leave_host_r;
    end
    for (int i = 0; i < TRACKERS; i++) begin
      logic owner;
      logic snooped;
      owner = (is_host[i] && shared_r[i] && host_r[i] == leave_host_r) || leave_sweep[i];
      snooped = snoop_r[i][leave_host_r] || (sd_valid_r[i] && sd_host_r[i] == leave_host_r);
      leave_hit[i] = valid_r[i] && (is_evict[i] ? snooped :
          shx_r[i] == leave_shx_r && (owner || snooped));
      leave_snoop_hit[i] = valid_r[i] && snooped && (is_evict[i] || shx_r[i] == leave_shx_r);
    end
  end

  assign o_leave_busy = leave_busy_r;
  assign o_leave_snooped = leave_snooped_r;

  // Assertions
  // Check the completions in violation vectors, because a property that
  // indexes the tracker arrays makes the simulator sample them whole
  logic [NUM_AXI-1:0] bad_read_issued;
  logic [NUM_AXI-1:0] bad_write_issued;
  logic [NUM_AXI-1:0] bad_read_port;
  logic [NUM_AXI-1:0] bad_write_port;

  always_comb begin
    for (int p = 0; p < NUM_AXI; p++) begin
      bad_read_issued[p] = rd_done_valid_r[p] && !(valid_r[rd_done_id[p]] &&
          mstate_r[rd_done_id[p]] == M_ISSUED &&
          (eff_kind[rd_done_id[p]] == IK_READ || eff_kind[rd_done_id[p]] == IK_PREAD));
      bad_write_issued[p] = wr_done_valid_r[p] && !(valid_r[wr_done_id[p]] &&
          mstate_r[wr_done_id[p]] == M_ISSUED &&
          (eff_kind[wr_done_id[p]] == IK_WRITE || eff_kind[wr_done_id[p]] == IK_PWRITE));
      bad_read_port[p] = rd_done_valid_r[p] && port_of[rd_done_id[p]] != 2'(p);
      bad_write_port[p] = wr_done_valid_r[p] && port_of[wr_done_id[p]] != 2'(p);
    end
  end

  for (genvar p = 0; p < NUM_AXI; p++) begin : g_assert_port
    a_read_done_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_read_issued[p]);
    a_write_done_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_write_issued[p]);
    a_read_done_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_read_port[p]);
    a_write_done_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !bad_write_port[p]);
    a_done_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!rd_done_valid_r[p] || 32'(rd_done_r[p].trk) < TRACKERS) &&
          (!wr_done_valid_r[p] || 32'(wr_done_r[p].trk) < TRACKERS));
  end


  for (genvar l = 0; l < NUM_ALLOC; l++) begin : g_assert_lane
    a_link_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_link[l] |-> (pred_vec[l] & ~valid_r) == '0 && $onehot(
        pred_vec[l]
    ));
  end

  a_pop_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop_hit & ~listed) == '0);
  a_pop_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pop_hit & (rd_hit | wr_hit | (cancel & ~cancel_mem) | tmo_hit | ret_exec_hit)) == '0);

  a_wake_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wake_hit & ~waiting & ~pred_live_r) == '0 && (early_hit & ~waiting) == '0);

  // Check every tracker in one vector, because a property per tracker
  // multiplies the simulator's assertion work by the tracker count
  trk_vec_t bad_passed_alone;
  trk_vec_t bad_data_source;
  trk_vec_t bad_snoop_waits;
  trk_vec_t bad_look_chain_head;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      bad_passed_alone[i] = valid_r[i] && shared_r[i] && passed_r[i] && active_r[i] &&
          next_valid_r[i] && passed_r[next_r[i]] &&
          !(chain_view[i].rd_req && chain_view[next_r[i]].rd_req);
      bad_data_source[i] = valid_r[i] && data_write[i] && !sd_poison_r[i] && !sd_valid_r[i];
      bad_snoop_waits[i] = valid_r[i] && snoop_r[i] != '0 &&
          !(mstate_r[i] == M_COH && cstate_r[i] == C_SNOOP && active_r[i]);
      bad_look_chain_head[i] = valid_r[i] && mstate_r[i] == M_COH && cstate_r[i] == C_ENTER &&
          !pred_live_r[i] && !active_r[i];
    end
  end

  // At most one tracker of a line is past the filter and still holds it,
  // except reads let in behind a read
  a_passed_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_passed_alone == '0);
  a_data_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_data_source == '0);
  a_snoop_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_snoop_waits == '0);
  a_look_chain_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_look_chain_head == '0);

  for (genvar p = 0; p < NUM_AXI; p++) begin : g_assert_res
    a_result_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_valid_r[p] && res_evict[p] |-> res_code[p] == CR_GO || res_code[p] == CR_ERROR ||
          (res_code[p] == CR_SNOOP && !res_view[p].pass2));
    a_result_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_valid_r[p] |-> 32'(res_r[p].trk) < TRACKERS);
    a_sweep_result_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      res_valid_r[p] && res_sweep[p] |-> res_code[p] inside {CR_GO, CR_SNOOP, CR_ERROR});
  end

  // Check the sweep trackers
  logic [SWEEP_TRACKERS-1:0] bad_sweep_valid;

  assign bad_sweep_valid = valid_r[SWEEP_FIRST+:SWEEP_TRACKERS] & ~sweep_busy_r;

  a_sweep_valid_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_sweep_valid == '0);
  a_sweep_lane_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sweep_take && lane_take[SRC_INTERNAL]));

  // Follow the WDB slot of each host write until its data is read or the
  // slot is released
  trk_vec_t slot_live_r;
  trk_vec_t slot_read;
  trk_vec_t slot_released;
  trk_vec_t bad_slot_kept;
  trk_vec_t bad_slot_twice;
  trk_vec_t bad_slot_answer;

  always_comb begin
    slot_released = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (rel_push[h]) slot_released[rsp_sent_id[h]] = 1'b1;
    end
    bad_slot_answer = rsp_sent_hit & slot_live_r & ~slot_released;
    for (int i = 0; i < TRACKERS; i++) begin
      slot_read[i] = is_host[i] && pop_hit[i] && !data_write[i] &&
          (eff_kind[i] == IK_WRITE || eff_kind[i] == IK_PWRITE);
      bad_slot_kept[i] = free_now[i] && slot_live_r[i] && !cancel[i];
      bad_slot_twice[i] = (slot_read[i] || slot_released[i]) &&
          !(slot_live_r[i] && !(slot_read[i] && slot_released[i]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_live_r <= '0;
    end else begin
      slot_live_r <= slot_live_r & ~slot_read & ~slot_released & ~free_now;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (s1_take_r[h] && !s1_err_r[h] && !s1_read_r[h]) slot_live_r[s1_id_r[h]] <= 1'b1;
      end
    end
  end

  // A write of a running port frees its slot before it retires, at the
  // latest with its response, and never twice
  a_slot_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_slot_kept == '0);
  a_slot_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_slot_answer == '0);
  a_slot_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_slot_twice == '0);

  // Mark each freed slot once, and nothing in a fail-stop
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_release_assert
    a_owed_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || fail_stop_r[h])
      ((g_release[h].refuse_mark | g_release[h].answer_mark) & g_release[h].owed_r) == '0);
    a_marks_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(g_release[h].refuse_r && g_release[h].answer_r &&
        g_release[h].refuse_slot_r == g_release[h].answer_slot_r));
    a_marks_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!g_release[h].refuse_r || 32'(g_release[h].refuse_slot_r) < WDB_SLOTS) &&
        (!g_release[h].answer_r || 32'(g_release[h].answer_slot_r) < WDB_SLOTS));
    a_none_in_fail_stop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_stop_r[h] |=> g_release[h].owed_r == '0 && !wdb_release_valid_r[h]);
  end

endmodule
