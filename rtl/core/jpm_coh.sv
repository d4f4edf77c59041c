// Snoop filter

module jpm_coh
  import jpm_pkg::*;
  import jpm_coh_pkg::*;
#(
    parameter int EXTENT_LOG2 = 28,
    parameter int DEVICE_LOG2 = 39,
    parameter int FILTER_SETS = 512,
    parameter int FILTER_WAYS = 8,
    parameter int TRACKERS    = HOST_TRK + SCRUB_TRK + COH_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lookups, one slice per AXI port
    input  logic     [NUM_AXI-1:0] i_look_valid,
    input  coh_req_t [NUM_AXI-1:0] i_look,
    output logic     [NUM_AXI-1:0] o_look_ready,

    // Results and ended evictions
    output logic     [NUM_AXI-1:0]      o_res_valid,
    output coh_rsp_t [NUM_AXI-1:0]      o_res,
    output logic     [NUM_AXI-1:0]      o_set_free_valid,
    output logic     [NUM_AXI-1:0][8:0] o_set_free_set,

    // Answered snoops, one per host
    output logic        [NUM_HOSTS-1:0] o_snoop_done_valid,
    output snoop_done_t [NUM_HOSTS-1:0] o_snoop_done,

    // Shared-extent table
    input shx_entry_t [SHX_ENTRIES-1:0] i_shx,

    // Sweeps of a leave or a fail-stop
    input  logic              i_sweep_valid,
    input  logic [HOST_W-1:0] i_sweep_host,
    input  logic              i_sweep_leave,
    input  shx_idx_t          i_sweep_shx,
    output logic              o_sweep_ready,
    output logic              o_sweep_done,

    // Swept lines toward the sweep trackers
    output logic         o_swe_valid,
    output sweep_entry_t o_swe,
    input  logic         i_swe_ready,
    input  logic         i_sweep_trk_busy,

    // Clear a lost filter
    input logic i_coh_clear,

    // Host ports
    output logic        [NUM_HOSTS-1:0]      o_snoop_valid,
    output snoop_t      [NUM_HOSTS-1:0]      o_snoop,
    input  logic        [NUM_HOSTS-1:0]      i_snoop_ready,
    input  logic        [NUM_HOSTS-1:0]      i_snoop_ans_valid,
    input  snoop_ans_t  [NUM_HOSTS-1:0]      i_snoop_ans,
    output logic        [NUM_HOSTS-1:0]      o_snoop_drop_valid,
    output snoop_slot_t [NUM_HOSTS-1:0]      o_snoop_drop_slot,
    output logic        [NUM_HOSTS-1:0]      o_coh_fail,
    output logic        [NUM_HOSTS-1:0][3:0] o_coh_reason,
    input  logic        [NUM_HOSTS-1:0]      i_fail_stop,
    input  logic        [NUM_HOSTS-1:0]      i_snoop_ans_pending,
    input  logic        [NUM_HOSTS-1:0]      i_flit_running,
    input  logic        [NUM_HOSTS-1:0]      i_snoop_credit_full,
    input  logic        [         15:0]      i_snoop_timeout,

    // Status
    output logic                          o_clearing,
    output logic                          o_lost,
    output logic     [NUM_HOSTS-1:0][5:0] o_snoops_out,
    output logic     [NUM_HOSTS-1:0]      o_snoop_sent,
    output logic     [NUM_HOSTS-1:0]      o_snoop_data,
    output logic     [  NUM_AXI-1:0]      o_sram_sec,
    output logic     [  NUM_AXI-1:0]      o_err_valid,
    output err_rec_t [  NUM_AXI-1:0]      o_err
);

  localparam logic [8:0] LAST_SET = 9'(FILTER_SETS - 1);

  logic [7:0] tick_count_r;
  logic tick;
  logic clear_r;
  logic [8:0] clear_set_r;
  logic lost_r;
  logic lost_now;
  logic recover;
  logic clear_req_r;
  logic [NUM_AXI-1:0] ded;
  logic [NUM_AXI-1:0] idle;

  // Sweep state
  localparam int LINE_OFF_W = EXTENT_LOG2 - 6;

  logic sweep_r;
  logic sweep_start;
  logic [HOST_W-1:0] sweep_host_r;
  logic sweep_leave_r;
  shx_idx_t sweep_shx_r;
  ext_idx_t sweep_dev;
  logic [3:0] prio_count_r;
  logic [NUM_AXI-1:0] sweep_idle;
  logic [NUM_AXI-1:0] swe_valid;
  dline_t [NUM_AXI-1:0] swe_dline;
  logic [NUM_AXI-1:0] swe_take;
  logic [1:0] swe_ptr_r;
  logic swe_pick_any;
  logic [1:0] swe_pick;
  logic swe_load;
  logic swe_valid_r;
  sweep_entry_t swe_r;
  shx_idx_t swe_shx;
  logic sweep_end;

  // Slice outputs toward the snoop queues
  host_mask_t [NUM_AXI-1:0] push;
  host_mask_t [NUM_AXI-1:0] push_excl;
  trk_id_t [NUM_AXI-1:0] push_trk;
  dline_t [NUM_AXI-1:0] push_dline;

  // Lose coherence at the first double-bit error of any slice
  assign lost_now = lost_r || |ded;

  // Clear the filter after reset, and when asked to once the last member has
  // left a lost filter. The request is held until the slices are idle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_req_r <= 1'b0;
    end else if (recover) begin
      clear_req_r <= 1'b0;
    end else if (i_coh_clear && lost_r) begin
      clear_req_r <= 1'b1;
    end
  end

  assign recover = lost_r && !clear_r && clear_req_r && &idle && ded == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r     <= 1'b1;
      clear_set_r <= '0;
      lost_r      <= 1'b0;
    end else begin
      if (recover) begin
        clear_r     <= 1'b1;
        clear_set_r <= '0;
      end else if (clear_r) begin
        clear_set_r <= clear_set_r + 1'b1;
        if (clear_set_r == LAST_SET) begin
          clear_r <= 1'b0;
        end
      end
      if (clear_r && clear_set_r == LAST_SET) begin
        lost_r <= 1'b0;
      end else if (|ded) begin
        lost_r <= 1'b1;
      end
    end
  end

  // Tick every 256 cycles for the snoop timers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
    end else begin
      tick_count_r <= tick_count_r + 1'b1;
    end
  end

  assign tick       = &tick_count_r;

  assign o_clearing = clear_r;
  assign o_lost     = lost_r;

  // Take one sweep at a time
  assign o_sweep_ready = !sweep_r && !clear_r;
  assign sweep_start   = i_sweep_valid && o_sweep_ready;
  assign sweep_dev     = i_shx[i_sweep_shx].dev;

  // End the sweep once every slice has walked, every entry is taken and the
  // sweep trackers have retired. A taken entry shows as busy from the next
  // cycle, so nothing slips between the two.
  assign sweep_end     = sweep_r && &sweep_idle && !swe_valid_r && !i_sweep_trk_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b0;
    end else if (sweep_start) begin
      sweep_r <= 1'b1;
    end else if (sweep_end) begin
      sweep_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sweep_start) begin
      sweep_host_r  <= i_sweep_host;
      sweep_leave_r <= i_sweep_leave;
      sweep_shx_r   <= i_sweep_shx;
    end
  end

  assign o_sweep_done = sweep_end;

  // Count the cycles in which the sweep goes ahead of lookups
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_count_r <= '0;
    end else begin
      prio_count_r <= prio_count_r + 1'b1;
    end
  end

  // Pick a slice with a found line in turn
  always_comb begin
    logic [1:0] slice;
    swe_pick_any = 1'b0;
    swe_pick = '0;
    slice = swe_ptr_r;
    for (int step = 0; step < NUM_AXI; step++) begin
      if (!swe_pick_any && swe_valid[slice]) begin
        swe_pick_any = 1'b1;
        swe_pick = slice;
      end
      slice = slice + 1'b1;
    end
  end

  assign swe_load = swe_pick_any && (!swe_valid_r || i_swe_ready);

  always_comb begin
    swe_take = '0;
    if (swe_load) swe_take[swe_pick] = 1'b1;
  end

  // Name the shared-extent entry of a fail-stop sweep's line
  always_comb begin
    ext_idx_t line_extent;
    line_extent = ext_idx_t'(swe_dline[swe_pick] >> LINE_OFF_W);
    swe_shx = sweep_shx_r;
    if (!sweep_leave_r) begin
      swe_shx = '0;
      for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
        if (i_shx[entry].valid && i_shx[entry].dev == line_extent) swe_shx = shx_idx_t'(entry);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swe_valid_r <= 1'b0;
      swe_ptr_r   <= '0;
    end else begin
      if (swe_load) begin
        swe_valid_r <= 1'b1;
        swe_ptr_r   <= swe_pick + 1'b1;
      end else if (i_swe_ready) begin
        swe_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (swe_load) begin
      swe_r.dline <= swe_dline[swe_pick];
      swe_r.host  <= sweep_host_r;
      swe_r.shx   <= swe_shx;
      swe_r.leave <= sweep_leave_r;
    end
  end

  assign o_swe_valid = swe_valid_r;
  assign o_swe       = swe_r;

  // Slices
  for (genvar slice = 0; slice < NUM_AXI; slice++) begin : g_slice
    jpm_coh_slice #(
        .SLICE      (slice),
        .EXTENT_LOG2(EXTENT_LOG2),
        .FILTER_SETS(FILTER_SETS),
        .FILTER_WAYS(FILTER_WAYS)
    ) u_slice (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_look_valid    (i_look_valid[slice]),
        .i_look          (i_look[slice]),
        .o_look_ready    (o_look_ready[slice]),
        .i_clear         (clear_r),
        .i_clear_set     (clear_set_r),
        .i_lost          (lost_r),
        .i_lost_now      (lost_now),
        .i_fail_stop     (i_fail_stop),
        .o_ded           (ded[slice]),
        .o_idle          (idle[slice]),
        .i_sweep_start   (sweep_start),
        .i_sweep_host    (i_sweep_host),
        .i_sweep_leave   (i_sweep_leave),
        .i_sweep_dev     (sweep_dev),
        .i_sweep_prio    (&prio_count_r),
        .o_sweep_idle    (sweep_idle[slice]),
        .o_swe_valid     (swe_valid[slice]),
        .o_swe_dline     (swe_dline[slice]),
        .i_swe_take      (swe_take[slice]),
        .o_res_valid     (o_res_valid[slice]),
        .o_res           (o_res[slice]),
        .o_set_free_valid(o_set_free_valid[slice]),
        .o_set_free_set  (o_set_free_set[slice]),
        .o_push          (push[slice]),
        .o_push_excl     (push_excl[slice]),
        .o_push_trk      (push_trk[slice]),
        .o_push_dline    (push_dline[slice]),
        .o_sram_sec      (o_sram_sec[slice]),
        .o_err_valid     (o_err_valid[slice]),
        .o_err           (o_err[slice])
    );
  end

  // Snoop queues and tables
  for (genvar host = 0; host < NUM_HOSTS; host++) begin : g_host
    logic [NUM_AXI-1:0] host_push;
    logic [NUM_AXI-1:0] host_excl;

    for (genvar slice = 0; slice < NUM_AXI; slice++) begin : g_pick
      assign host_push[slice] = push[slice][host];
      assign host_excl[slice] = push_excl[slice][host];
    end

    jpm_coh_snoop #(
        .HOST       (host),
        .EXTENT_LOG2(EXTENT_LOG2),
        .TRACKERS   (TRACKERS)
    ) u_snoop (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_push             (host_push),
        .i_push_excl        (host_excl),
        .i_push_trk         (push_trk),
        .i_push_dline       (push_dline),
        .i_shx              (i_shx),
        .o_snoop_valid      (o_snoop_valid[host]),
        .o_snoop            (o_snoop[host]),
        .i_snoop_ready      (i_snoop_ready[host]),
        .i_snoop_ans_valid  (i_snoop_ans_valid[host]),
        .i_snoop_ans        (i_snoop_ans[host]),
        .o_snoop_drop_valid (o_snoop_drop_valid[host]),
        .o_snoop_drop_slot  (o_snoop_drop_slot[host]),
        .o_coh_fail         (o_coh_fail[host]),
        .o_coh_reason       (o_coh_reason[host]),
        .i_fail_stop        (i_fail_stop[host]),
        .i_snoop_ans_pending(i_snoop_ans_pending[host]),
        .i_flit_running     (i_flit_running[host]),
        .i_snoop_credit_full(i_snoop_credit_full[host]),
        .i_tick             (tick),
        .i_snoop_timeout    (i_snoop_timeout),
        .o_done_valid       (o_snoop_done_valid[host]),
        .o_done             (o_snoop_done[host]),
        .o_snoops_out       (o_snoops_out[host]),
        .o_snoop_sent       (o_snoop_sent[host]),
        .o_snoop_data       (o_snoop_data[host])
    );
  end

  logic unused;
  assign unused = ^{DEVICE_LOG2};

  // Assertions
  a_sets_range :
  assert property (@(posedge i_clk) FILTER_SETS >= 1 && FILTER_SETS <= FILTER_SETS_MAX &&
      (FILTER_SETS & (FILTER_SETS - 1)) == 0);
  a_ways_range :
  assert property (@(posedge i_clk) FILTER_WAYS >= 1 && FILTER_WAYS <= FILTER_WAYS_MAX);
  a_no_lookup_clearing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_r |-> o_res_valid == '0);
  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_look_ready));
  a_sweep_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_swe_valid && !i_swe_ready |=> o_swe_valid && $stable(o_swe));
  a_sweep_idle_slices :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sweep_r |-> &sweep_idle && !o_swe_valid);
  a_lost_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r && !clear_r |=> lost_r);

endmodule
