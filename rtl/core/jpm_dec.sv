// Host address translation and extent ownership

module jpm_dec
  import jpm_pkg::*;
#(
    parameter int EXTENT_LOG2 = 28,
    parameter int DEVICE_LOG2 = 39,
    parameter int EXTENTS = EXT_NUM,
    // Shared-extent table entries built, the rest read invalid. Proofs at a few extents
    // need no more entries than extents.
    parameter int SHARED_ENTRIES = SHX_ENTRIES,
    // Cycles that a leave query is held before the next waiting leave takes the query
    parameter int LEAVE_HOLD = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests from the four jpm_msg units
    input  logic     [NUM_HOSTS-1:0] i_req_valid,
    input  ing_req_t [NUM_HOSTS-1:0] i_req,
    output logic     [NUM_HOSTS-1:0] o_req_ready,

    // Translated requests to jpm_trk
    output logic     [NUM_HOSTS-1:0] o_trk_valid,
    output trk_req_t [NUM_HOSTS-1:0] o_trk_req,
    input  logic     [NUM_HOSTS-1:0] i_trk_ready,
    input  logic     [NUM_HOSTS-1:0] i_drain_done,

    // Extent commands from jpm_csr
    input  logic           i_cmd_valid,
    input  ext_cmd_t       i_cmd,
    output logic           o_cmd_done,
    output logic     [1:0] o_cmd_result,
    input  ext_idx_t       i_state_sel,
    output owner_t         o_state,
    output logic           o_init_done,

    // Zero-fill with jpm_scrub
    output logic     o_zero_valid,
    output ext_idx_t o_zero_ext,
    input  logic     i_zero_ready,
    input  logic     i_zero_done_valid,
    input  ext_idx_t i_zero_done_ext,

    // Owner lookup for jpm_scrub, one cycle
    input  ext_idx_t i_own_ext,
    output owner_t   o_own,

    output logic     [NUM_HOSTS-1:0] o_err_valid,
    output err_rec_t [NUM_HOSTS-1:0] o_err,
    output logic                     o_sram_sec,
    output logic     [NUM_HOSTS-1:0] o_host_sec,

    // Shared extents
    input  logic                         i_coh_lost = 1'b0,
    input  logic                         i_coh_clearing = 1'b0,
    output logic                         o_coh_clear,
    output shx_entry_t [SHX_ENTRIES-1:0] o_shx,
    output logic       [            6:0] o_shx_used,
    // ENABLE of each port, which MAP with SHARED needs
    input  logic       [NUM_HOSTS-1:0]   i_port_enable = '1,

    // Sweeps of the filter, run by jpm_coh one at a time
    input  logic     [NUM_HOSTS-1:0] i_fail_stop = '0,
    output logic                     o_sweep_valid,
    output logic     [   HOST_W-1:0] o_sweep_host,
    output logic                     o_sweep_leave,
    output shx_idx_t                 o_sweep_shx,
    input  logic                     i_sweep_ready = 1'b0,
    input  logic                     i_sweep_done = 1'b0,
    output logic     [NUM_HOSTS-1:0] o_sweep_busy,

    // End of a leave, asked of the trackers
    output logic              o_leave_query_valid,
    output logic [HOST_W-1:0] o_leave_query_host,
    output shx_idx_t          o_leave_query_shx,
    input  logic              i_leave_busy = 1'b0,
    // The snoop part of the answer. Left at 1, it keeps every WB of a leaving host passing.
    input  logic              i_leave_snooped = 1'b1
);

  localparam int INDEX_W = $clog2(EXTENTS);
  localparam int GROUP_W = ext_group_w(EXTENTS);
  localparam int GROUPS = EXTENTS >> GROUP_W;
  localparam int ZERO_SLOTS = NUM_HOSTS + 1;
  localparam int ZERO_CMD = NUM_HOSTS;
  localparam int SWEEP_SLOTS = 2 * NUM_HOSTS;
  localparam int SWEEP_PTR_W = $clog2(SWEEP_SLOTS);
  localparam int SWEEP_CNT_W = $clog2(SWEEP_SLOTS + 1);
  localparam int HOLD_W = $clog2(LEAVE_HOLD + 1);
  // The leave query answer comes two cycles behind the query
  localparam int QUERY_SETTLE = 3;

  typedef enum logic [2:0] {
    CS_IDLE       = 3'd0,
    CS_ZERO_CHECK = 3'd1,
    CS_ZERO_HAND  = 3'd2,
    CS_DRAIN_WAIT = 3'd3,
    CS_HOST       = 3'd4,
    CS_DONE       = 3'd5
  } cmd_state_e;

  typedef enum logic [1:0] {
    LV_IDLE  = 2'd0,
    LV_DRAIN = 2'd1,
    LV_SWEEP = 2'd2,
    LV_END   = 2'd3
  } leave_step_e;

  typedef enum logic [1:0] {
    EN_IDLE = 2'd0,
    EN_HOST = 2'd1,
    EN_DONE = 2'd2
  } end_state_e;

  typedef struct packed {
    logic [HOST_W-1:0] host;
    logic              leave;
    shx_idx_t          shx;
  } sweep_req_t;

  owner_t [EXTENTS-1:0] owner_r;

  // Owner table writes
  logic cmd_owner_we;
  owner_t cmd_owner_value;

  // Command sequencer
  cmd_state_e cmd_state_r;
  cmd_state_e cmd_state_nxt;
  logic [1:0] cmd_result_r;
  logic [1:0] cmd_result_nxt;
  logic cmd_dirty_r;
  logic [NUM_HOSTS-1:0] host_cmd_rw;
  logic [NUM_HOSTS-1:0] host_cmd_req;
  logic [NUM_HOSTS-1:0] host_cmd_ack;
  logic [NUM_HOSTS-1:0] host_cmd_ok;
  logic cmd_ack;
  logic cmd_ok;

  // Drains and zero-fill hand-off
  logic [NUM_HOSTS-1:0] drain_busy_r;
  ext_idx_t [NUM_HOSTS-1:0] drain_ext_r;
  logic [ZERO_SLOTS-1:0] zero_pend_r;
  ext_idx_t [ZERO_SLOTS-1:0] zero_ext_r;
  logic [ZERO_SLOTS-1:0] zero_set;
  logic [ZERO_SLOTS-1:0] zero_taken;
  logic [ZERO_SLOTS-1:0] offer_slot_r;
  logic [ZERO_SLOTS-1:0] offer_pick;

  // Shared-extent table
  shx_entry_t [SHX_ENTRIES-1:0] shx_r;
  logic shx_free;
  shx_idx_t shx_free_idx;
  logic [6:0] shx_used;
  logic shx_free_r;
  shx_idx_t shx_free_idx_r;
  logic [6:0] shx_used_r;
  logic cmd_shared_r;
  shx_idx_t cmd_shx_r;
  logic cmd_map_shared;
  logic shx_write;
  shx_idx_t shx_write_idx;

  // Register query
  owner_t [GROUPS-1:0] query_cand_r;
  logic [INDEX_W-GROUP_W-1:0] query_group_r;
  owner_t state_r;
  owner_t own_r;

  logic [NUM_HOSTS-1:0] host_init_done;
  logic init_done;
  logic [NUM_HOSTS-1:0] host_sram_sec;
  logic sram_sec_r;
  logic [NUM_HOSTS-1:0] host_sec_r;

  // Leaves
  leave_step_e [NUM_HOSTS-1:0] leave_step_r;
  shx_idx_t [NUM_HOSTS-1:0] leave_shx_r;
  logic [NUM_HOSTS-1:0] leave_active;
  logic [NUM_HOSTS-1:0] leave_draining;
  logic [NUM_HOSTS-1:0] leave_start;
  logic [NUM_HOSTS-1:0] leave_quiet;
  logic [NUM_HOSTS-1:0] leave_running;
  logic [NUM_HOSTS-1:0] leave_settled_r;
  logic [NUM_HOSTS-1:0] leave_settled_nxt;
  logic [NUM_HOSTS-1:0] host_end_req;
  logic [NUM_HOSTS-1:0] host_end_ack;
  logic [NUM_HOSTS-1:0] host_end_ok;
  logic cmd_leave;

  // Leave query and end
  logic query_valid_r;
  logic [HOST_W-1:0] query_host_r;
  logic [HOLD_W-1:0] query_age_r;
  logic [NUM_HOSTS-1:0] end_waiting;
  logic query_move;
  logic [HOST_W-1:0] query_next;
  logic end_ready;
  end_state_e end_state_r;
  logic [HOST_W-1:0] end_host_r;
  logic end_start;
  logic end_apply;
  shx_idx_t end_shx;
  ext_idx_t end_dev;
  logic end_last;
  logic end_free;

  // Sweep queue
  sweep_req_t [SWEEP_SLOTS-1:0] sweep_q_r;
  logic [SWEEP_PTR_W-1:0] sweep_head_r;
  logic [SWEEP_CNT_W-1:0] sweep_count_r;
  logic sweep_run_r;
  logic [NUM_HOSTS-1:0] fail_seen_r;
  logic [NUM_HOSTS-1:0] fail_new;
  logic [NUM_HOSTS-1:0] member_any_r;
  logic [NUM_HOSTS-1:0] member_any;
  logic [NUM_HOSTS-1:0] sweep_leave_new;
  logic [NUM_HOSTS-1:0] sweep_fail_new;
  logic sweep_pop;
  sweep_req_t sweep_head;
  logic [NUM_HOSTS-1:0] sweep_queued;
  logic [NUM_HOSTS-1:0] fail_queued;
  logic [NUM_HOSTS-1:0] host_end_busy;

  // Lost coherence
  logic clear_sent_r;

  // Translation pipelines
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    jpm_dec_host #(
        .EXTENT_LOG2(EXTENT_LOG2),
        .DEVICE_LOG2(DEVICE_LOG2),
        .EXTENTS    (EXTENTS),
        .HOST       (h)
    ) u_host (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req_valid(i_req_valid[h]),
        .i_req      (i_req[h]),
        .o_req_ready(o_req_ready[h]),
        .o_trk_valid(o_trk_valid[h]),
        .o_trk_req  (o_trk_req[h]),
        .i_trk_ready(i_trk_ready[h]),
        .i_owner    (owner_r),
        .i_shx      (shx_r),
        .i_shx_free (shx_free_r),
        .i_coh_lost (i_coh_lost || i_coh_clearing || clear_sent_r),
        .i_port_enable(i_port_enable[h]),
        .i_cmd_req  (host_cmd_req[h]),
        .i_cmd      (i_cmd),
        .o_cmd_ack  (host_cmd_ack[h]),
        .o_cmd_ok   (host_cmd_ok[h]),
        .o_cmd_rw   (host_cmd_rw[h]),
        .i_leave_active(leave_active[h]),
        .i_leave_shx(leave_shx_r[h]),
        .i_leave_settled(leave_settled_r[h]),
        .o_leave_quiet(leave_quiet[h]),
        .i_end_req  (host_end_req[h]),
        .i_end_index(shx_r[leave_shx_r[h]].index[h]),
        .o_end_ack  (host_end_ack[h]),
        .o_end_ok   (host_end_ok[h]),
        .o_end_busy (host_end_busy[h]),
        .o_init_done(host_init_done[h]),
        .o_err_valid(o_err_valid[h]),
        .o_err      (o_err[h]),
        .o_sram_sec (host_sram_sec[h])
    );
  end

  // Every table finishes its invalidation in the same cycle
  assign init_done = &host_init_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sram_sec_r <= 1'b0;
      host_sec_r <= '0;
    end else begin
      sram_sec_r <= |host_sram_sec;
      host_sec_r <= host_sram_sec;
    end
  end

  assign o_init_done = init_done;
  assign o_sram_sec = sram_sec_r;
  assign o_host_sec = host_sec_r;

  // Sequence one command at a time
  assign cmd_ack = |(host_cmd_ack & host_cmd_req);
  assign cmd_ok = |(host_cmd_ack & host_cmd_req & host_cmd_ok);

  always_comb begin
    cmd_state_nxt  = cmd_state_r;
    cmd_result_nxt = cmd_result_r;
    case (cmd_state_r)
      CS_IDLE: begin
        if (i_cmd_valid && init_done && end_state_r == EN_IDLE) begin
          case (i_cmd.op)
            XC_ZERO:  cmd_state_nxt = CS_ZERO_CHECK;
            XC_MAP:   cmd_state_nxt = CS_HOST;
            XC_UNMAP: cmd_state_nxt = CS_DRAIN_WAIT;
            default: begin
              cmd_state_nxt  = CS_DONE;
              cmd_result_nxt = XR_REFUSED;
            end
          endcase
        end
      end
      CS_ZERO_CHECK: begin
        if (cmd_dirty_r) begin
          cmd_state_nxt = CS_ZERO_HAND;
        end else begin
          cmd_state_nxt  = CS_DONE;
          cmd_result_nxt = XR_REFUSED;
        end
      end
      CS_ZERO_HAND: begin
        if (!zero_pend_r[ZERO_CMD]) begin
          cmd_state_nxt  = CS_DONE;
          cmd_result_nxt = XR_OK;
        end
      end
      CS_DRAIN_WAIT: begin
        if (!drain_busy_r[i_cmd.host] && leave_step_r[i_cmd.host] == LV_IDLE &&
            end_state_r == EN_IDLE) begin
          cmd_state_nxt = CS_HOST;
        end
      end
      CS_HOST: begin
        if (cmd_ack) begin
          cmd_state_nxt  = CS_DONE;
          cmd_result_nxt = cmd_ok ? XR_OK : XR_REFUSED;
        end
      end
      CS_DONE: cmd_state_nxt = CS_IDLE;
      default: cmd_state_nxt = CS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_state_r  <= CS_IDLE;
      cmd_result_r <= XR_OK;
    end else begin
      cmd_state_r  <= cmd_state_nxt;
      cmd_result_r <= cmd_result_nxt;
    end
  end

  // ZERO needs only whether its extent is DIRTY. The command holds i_cmd steady, and
  // DIRTY is left only by ZERO, so a value one cycle old is safe. MAP and UNMAP read
  // the owner inside the host pipeline. MAP with SHARED also needs to know here whether
  // it joins the entry of a SHARED extent, and SHARED too is left only by commands.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_dirty_r  <= 1'b0;
      cmd_shared_r <= 1'b0;
      cmd_shx_r    <= '0;
    end else begin
      cmd_dirty_r  <= owner_r[i_cmd.dev[INDEX_W-1:0]].state == XS_DIRTY;
      cmd_shared_r <= owner_r[i_cmd.dev[INDEX_W-1:0]].state == XS_SHARED;
      cmd_shx_r    <= owner_r[i_cmd.dev[INDEX_W-1:0]].index[SHX_IDX_W-1:0];
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_cmd_req
    assign host_cmd_req[h] = cmd_state_r == CS_HOST && i_cmd.host == HOST_W'(h);
  end

  assign o_cmd_done   = i_rst_n && cmd_state_r == CS_DONE;
  assign o_cmd_result = cmd_result_r;

  // New owner value of the command's extent
  always_comb begin
    cmd_owner_we    = 1'b0;
    cmd_owner_value = '0;
    if (cmd_state_r == CS_ZERO_CHECK && cmd_dirty_r) begin
      cmd_owner_we          = 1'b1;
      cmd_owner_value.state = XS_ZEROING;
    end else if (cmd_state_r == CS_HOST && cmd_ack && cmd_ok) begin
      cmd_owner_we          = 1'b1;
      cmd_owner_value.host  = i_cmd.host;
      cmd_owner_value.index = i_cmd.index;
      if (cmd_map_shared) begin
        cmd_owner_we          = !cmd_shared_r;
        cmd_owner_value.state = XS_SHARED;
        cmd_owner_value.host  = '0;
        cmd_owner_value.index = ext_idx_t'(shx_free_idx_r);
      end else if (i_cmd.op == XC_MAP) begin
        cmd_owner_value.state = XS_OWNED;
        cmd_owner_value.rw    = i_cmd.rw;
      end else if (cmd_shared_r) begin
        cmd_owner_we = 1'b0;
      end else begin
        cmd_owner_value.state = XS_DRAINING;
        cmd_owner_value.rw    = |(host_cmd_ack & host_cmd_req & host_cmd_rw);
      end
    end
  end

  assign cmd_map_shared = i_cmd.op == XC_MAP && i_cmd.shared;
  assign cmd_leave = i_cmd.op == XC_UNMAP && cmd_shared_r;

  // Add the host to the shared-extent entry, a free one for a CLEAN extent. Entries past
  // SHARED_ENTRIES stay invalid.
  assign shx_write = cmd_state_r == CS_HOST && cmd_ack && cmd_ok && cmd_map_shared;
  assign shx_write_idx = cmd_shared_r ? cmd_shx_r : shx_free_idx_r;

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
      if (!i_rst_n || entry >= SHARED_ENTRIES) begin
        shx_r[entry] <= '0;
      end else if (shx_write && shx_write_idx == shx_idx_t'(entry)) begin
        if (!cmd_shared_r) begin
          shx_r[entry]       <= '0;
          shx_r[entry].valid <= 1'b1;
          shx_r[entry].dev   <= i_cmd.dev;
        end
        shx_r[entry].member[i_cmd.host] <= 1'b1;
        shx_r[entry].rw[i_cmd.host]     <= i_cmd.rw;
        shx_r[entry].index[i_cmd.host]  <= i_cmd.index;
      end else if (|leave_start && cmd_shx_r == shx_idx_t'(entry)) begin
        shx_r[entry].leaving[i_cmd.host] <= 1'b1;
      end else if (end_apply && end_shx == shx_idx_t'(entry)) begin
        if (end_last) begin
          shx_r[entry] <= '0;
        end else begin
          shx_r[entry].member[end_host_r]  <= 1'b0;
          shx_r[entry].leaving[end_host_r] <= 1'b0;
          shx_r[entry].rw[end_host_r]      <= 1'b0;
          shx_r[entry].index[end_host_r]   <= '0;
        end
      end
    end
  end

  // Start a leave when UNMAP of a member is done
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_leave_start
    assign leave_start[h] = host_cmd_req[h] && cmd_ack && cmd_ok && cmd_leave;
  end

  // Pick the lowest free entry and count those in use
  always_comb begin
    shx_free     = 1'b0;
    shx_free_idx = '0;
    shx_used     = '0;
    for (int entry = SHARED_ENTRIES - 1; entry >= 0; entry--) begin
      if (!shx_r[entry].valid) begin
        shx_free     = 1'b1;
        shx_free_idx = shx_idx_t'(entry);
      end
      shx_used = shx_used + 7'(shx_r[entry].valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shx_free_r     <= 1'b1;
      shx_free_idx_r <= '0;
      shx_used_r     <= '0;
    end else begin
      shx_free_r     <= shx_free;
      shx_free_idx_r <= shx_free_idx;
      shx_used_r     <= shx_used;
    end
  end

  assign o_shx      = shx_r;
  assign o_shx_used = shx_used_r;

  // Write the owner table. The writes never meet on one extent, because each source
  // moves an extent out of a state that only it can leave.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < EXTENTS; entry++) begin
        owner_r[entry] <= '0;
      end
    end else begin
      if (i_zero_done_valid) begin
        owner_r[i_zero_done_ext[INDEX_W-1:0]] <= '{state: XS_CLEAN, default: '0};
      end
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (i_drain_done[host] && !leave_draining[host]) begin
          owner_r[drain_ext_r[host][INDEX_W-1:0]] <= '{state: XS_ZEROING, default: '0};
        end
      end
      if (cmd_owner_we) begin
        owner_r[i_cmd.dev[INDEX_W-1:0]] <= cmd_owner_value;
      end
      if (end_free) begin
        owner_r[end_dev[INDEX_W-1:0]] <= '{state: XS_ZEROING, default: '0};
      end
    end
  end

  // Track the one drain each host may have outstanding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_busy_r <= '0;
      drain_ext_r  <= '0;
    end else begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (host_cmd_req[host] && cmd_ack && cmd_ok && i_cmd.op == XC_UNMAP && !cmd_shared_r) begin
          drain_busy_r[host] <= 1'b1;
          drain_ext_r[host]  <= i_cmd.dev;
        end else if (end_free && end_host_r == HOST_W'(host)) begin
          drain_busy_r[host] <= 1'b1;
          drain_ext_r[host]  <= end_dev;
        end else if (zero_taken[host]) begin
          drain_busy_r[host] <= 1'b0;
        end
      end
    end
  end

  // Queue extents for zero-fill: one slot per host for drains and one for ZERO
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_zero_set
    assign zero_set[h] = (i_drain_done[h] && !leave_draining[h]) ||
        (end_free && end_host_r == HOST_W'(h));
  end
  assign zero_set[ZERO_CMD] = cmd_state_r == CS_ZERO_CHECK && cmd_dirty_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_pend_r <= '0;
      zero_ext_r  <= '0;
    end else begin
      for (int slot = 0; slot < ZERO_SLOTS; slot++) begin
        if (zero_set[slot]) begin
          zero_pend_r[slot] <= 1'b1;
          zero_ext_r[slot]  <= slot == ZERO_CMD ? i_cmd.dev :
              (end_free && end_host_r == HOST_W'(slot) ? end_dev : drain_ext_r[slot]);
        end else if (zero_taken[slot]) begin
          zero_pend_r[slot] <= 1'b0;
        end
      end
    end
  end

  // Offer one slot at a time and hold it until taken
  always_comb begin
    offer_pick = '0;
    for (int slot = ZERO_SLOTS - 1; slot >= 0; slot--) begin
      if (zero_pend_r[slot]) begin
        offer_pick = ZERO_SLOTS'(1) << slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_slot_r <= '0;
    end else if (offer_slot_r == '0) begin
      offer_slot_r <= offer_pick;
    end else if (i_zero_ready) begin
      offer_slot_r <= '0;
    end
  end

  always_comb begin
    o_zero_ext = '0;
    for (int slot = 0; slot < ZERO_SLOTS; slot++) begin
      o_zero_ext |= offer_slot_r[slot] ? zero_ext_r[slot] : '0;
    end
  end

  assign zero_taken   = i_zero_ready ? offer_slot_r : '0;
  assign o_zero_valid = i_rst_n && |offer_slot_r;

  // Step each leave: drain, sweep, end
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_leave
    assign leave_active[h] = leave_step_r[h] != LV_IDLE;
    assign leave_draining[h] = leave_step_r[h] == LV_DRAIN;
    assign end_waiting[h] = leave_step_r[h] == LV_END;
    assign leave_running[h] = sweep_run_r && sweep_head.leave && sweep_head.host == HOST_W'(h);

    // A leave while coherence is lost needs no sweep, because the filter answers nothing
    assign sweep_leave_new[h] = i_drain_done[h] && leave_draining[h] && !i_coh_lost;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        leave_step_r[h] <= LV_IDLE;
        leave_shx_r[h]  <= '0;
      end else begin
        case (leave_step_r[h])
          LV_IDLE: begin
            if (leave_start[h]) begin
              leave_step_r[h] <= LV_DRAIN;
              leave_shx_r[h]  <= cmd_shx_r;
            end
          end
          LV_DRAIN: begin
            if (i_drain_done[h]) begin
              leave_step_r[h] <= i_coh_lost ? LV_END : LV_SWEEP;
            end
          end
          LV_SWEEP: begin
            if (leave_running[h] ? sweep_pop : i_coh_lost) begin
              leave_step_r[h] <= LV_END;
            end
          end
          default: begin
            if (end_apply && end_host_r == HOST_W'(h)) begin
              leave_step_r[h] <= LV_IDLE;
            end
          end
        endcase
      end
    end
  end

  // Start a fail-stop sweep when a member's port fails
  always_comb begin
    member_any = '0;
    for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
      if (shx_r[entry].valid) member_any |= shx_r[entry].member;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_seen_r  <= '0;
      member_any_r <= '0;
    end else begin
      fail_seen_r  <= i_fail_stop;
      member_any_r <= member_any;
    end
  end

  assign fail_new = i_fail_stop & ~fail_seen_r;
  // A fail-stop sweep already waiting covers a second fail-stop of the host. While coherence
  // is lost no sweep is queued, because the filter is cleared before it is used again.
  assign sweep_fail_new = fail_new & member_any_r & ~fail_queued & {NUM_HOSTS{!i_coh_lost}};

  // Queue sweeps in the order started, leaves first within a cycle. A host has at most one
  // leave sweep and one fail-stop sweep waiting or running, so the queue never fills.
  assign sweep_head = sweep_q_r[sweep_head_r];
  assign sweep_pop = sweep_run_r && i_sweep_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_head_r  <= '0;
      sweep_count_r <= '0;
      sweep_run_r   <= 1'b0;
    end else begin
      automatic logic [SWEEP_CNT_W-1:0] count = sweep_count_r - SWEEP_CNT_W'(sweep_pop);
      automatic logic [SWEEP_PTR_W-1:0] tail = sweep_head_r + SWEEP_PTR_W'(sweep_count_r);
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (sweep_leave_new[host]) begin
          sweep_q_r[tail] <= '{host: HOST_W'(host), leave: 1'b1, shx: leave_shx_r[host]};
          tail  = tail + 1'b1;
          count = count + 1'b1;
        end
      end
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (sweep_fail_new[host]) begin
          sweep_q_r[tail] <= '{host: HOST_W'(host), leave: 1'b0, shx: '0};
          tail  = tail + 1'b1;
          count = count + 1'b1;
        end
      end
      // Drop every waiting sweep once coherence is lost, and let a running one end
      if (i_coh_lost) begin
        count = SWEEP_CNT_W'(sweep_run_r && !sweep_pop);
      end
      sweep_count_r <= count;
      if (sweep_pop) begin
        sweep_head_r <= sweep_head_r + 1'b1;
        sweep_run_r  <= 1'b0;
      end else if (o_sweep_valid && i_sweep_ready) begin
        sweep_run_r <= 1'b1;
      end
    end
  end

  // Offer the oldest sweep once the one before it is done
  assign o_sweep_valid = i_rst_n && sweep_count_r != '0 && !sweep_run_r && !i_coh_lost;
  assign o_sweep_host  = sweep_head.host;
  assign o_sweep_leave = sweep_head.leave;
  assign o_sweep_shx   = sweep_head.shx;

  // Show the hosts with a sweep waiting or running, and a port that has just failed
  always_comb begin
    sweep_queued = '0;
    fail_queued  = '0;
    for (int slot = 0; slot < SWEEP_SLOTS; slot++) begin
      automatic logic [SWEEP_PTR_W-1:0] at = SWEEP_PTR_W'(sweep_head_r + SWEEP_PTR_W'(slot));
      if (SWEEP_CNT_W'(slot) < sweep_count_r) begin
        sweep_queued[sweep_q_r[at].host] = 1'b1;
        fail_queued[sweep_q_r[at].host] |= !sweep_q_r[at].leave;
      end
    end
  end

  assign o_sweep_busy = sweep_queued | sweep_fail_new;

  // Hold the leave query on one waiting host, and pass it on after LEAVE_HOLD cycles
  always_comb begin
    query_next = query_host_r;
    for (int step = NUM_HOSTS; step >= 1; step--) begin
      if (end_waiting[HOST_W'(query_host_r + HOST_W'(step))]) begin
        query_next = HOST_W'(query_host_r + HOST_W'(step));
      end
    end
  end

  assign query_move = !query_valid_r || !end_waiting[query_host_r] ||
      (query_age_r == HOLD_W'(LEAVE_HOLD) && end_state_r == EN_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_valid_r <= 1'b0;
      query_host_r  <= '0;
      query_age_r   <= '0;
    end else if (end_state_r != EN_IDLE) begin
      query_age_r <= '0;
    end else if (query_move) begin
      query_valid_r <= |end_waiting;
      query_host_r  <= query_next;
      query_age_r   <= '0;
    end else if (query_age_r != HOLD_W'(LEAVE_HOLD)) begin
      query_age_r <= query_age_r + 1'b1;
    end
  end

  assign o_leave_query_valid = query_valid_r && end_waiting[query_host_r] && end_state_r == EN_IDLE;
  assign o_leave_query_host  = query_host_r;
  assign o_leave_query_shx   = leave_shx_r[query_host_r];

  // Mark a leave at its end step settled once a settled query finds no snoop of the host on
  // the extent. No lookup can snoop the host there after its sweep, so the mark holds.
  always_comb begin
    leave_settled_nxt = leave_settled_r & end_waiting;
    if (end_apply) leave_settled_nxt[end_host_r] = 1'b0;
    if (o_leave_query_valid && query_age_r >= HOLD_W'(QUERY_SETTLE) && !i_leave_snooped) begin
      leave_settled_nxt[query_host_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leave_settled_r <= '0;
    end else begin
      leave_settled_r <= leave_settled_nxt;
    end
  end

  // End a leave on a clear answer to a settled query, between commands
  assign end_ready = o_leave_query_valid &&
      query_age_r >= HOLD_W'(QUERY_SETTLE) && !i_leave_busy && leave_quiet[query_host_r];
  assign end_start = end_ready && cmd_state_nxt == cmd_state_r &&
      (cmd_state_r == CS_IDLE || cmd_state_r == CS_DRAIN_WAIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_state_r <= EN_IDLE;
      end_host_r  <= '0;
    end else begin
      case (end_state_r)
        EN_IDLE: begin
          if (end_start) begin
            end_state_r <= EN_HOST;
            end_host_r  <= query_host_r;
          end
        end
        EN_HOST: begin
          if (host_end_ack[end_host_r]) begin
            end_state_r <= EN_DONE;
          end
        end
        default: end_state_r <= EN_IDLE;
      endcase
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_end_req
    assign host_end_req[h] = end_state_r == EN_HOST && end_host_r == HOST_W'(h);
  end

  // Take the host out of the entry, and free the entry after its last member
  assign end_apply = end_state_r == EN_HOST && host_end_ack[end_host_r] &&
      host_end_ok[end_host_r];
  assign end_shx = leave_shx_r[end_host_r];
  assign end_dev = shx_r[end_shx].dev;
  assign end_last = shx_r[end_shx].member == (host_mask_t'(1) << end_host_r);
  assign end_free = end_apply && end_last;

  // Clear the filter once no shared extent is left while coherence is lost
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_sent_r <= 1'b0;
    end else if (o_coh_clear) begin
      clear_sent_r <= 1'b1;
    end else if (!i_coh_lost) begin
      clear_sent_r <= 1'b0;
    end
  end

  assign o_coh_clear = i_rst_n && i_coh_lost && !clear_sent_r && !i_coh_clearing &&
      shx_used == '0;

  // Owner lookups for the scrub engine and the register query
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r         <= '0;
      state_r       <= '0;
      query_cand_r  <= '0;
      query_group_r <= '0;
    end else begin
      own_r <= owner_r[i_own_ext[INDEX_W-1:0]];
      for (int group = 0; group < GROUPS; group++) begin
        query_cand_r[group] <= owner_r[{group[INDEX_W-GROUP_W-1:0], i_state_sel[GROUP_W-1:0]}];
      end
      query_group_r <= i_state_sel[INDEX_W-1:GROUP_W];
      state_r       <= query_cand_r[query_group_r];
    end
  end

  assign o_own   = own_r;
  assign o_state = state_r;

  // Assertions
  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_state_r != CS_IDLE && cmd_state_r != CS_DONE |-> i_cmd_valid && $stable(
      i_cmd
  ));
  a_drain_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |i_drain_done |->
      (i_drain_done & ~(drain_busy_r & ~zero_pend_r[NUM_HOSTS-1:0]) & ~leave_draining) == '0);
  // Look up the owner entries that the checks name. The checks take these
  // signals, because a property that indexes the owner table samples all of it.
  logic zero_done_zeroing;
  logic [NUM_HOSTS-1:0] drain_draining;
  logic [SHX_ENTRIES-1:0] shx_bad;
  logic cmd_shared_now;
  logic [SHX_IDX_W-1:0] cmd_shx_now;

  always_comb begin
    zero_done_zeroing = owner_r[i_zero_done_ext[INDEX_W-1:0]].state == XS_ZEROING;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      drain_draining[h] = owner_r[drain_ext_r[h][INDEX_W-1:0]].state == XS_DRAINING;
    end
    for (int e = 0; e < SHX_ENTRIES; e++) begin
      shx_bad[e] = shx_r[e].valid &&
          !(owner_r[shx_r[e].dev[INDEX_W-1:0]].state == XS_SHARED &&
            owner_r[shx_r[e].dev[INDEX_W-1:0]].index == ext_idx_t'(e) &&
            shx_r[e].member != '0 && (shx_r[e].leaving & ~shx_r[e].member) == '0);
    end
    cmd_shared_now = owner_r[i_cmd.dev[INDEX_W-1:0]].state == XS_SHARED;
    cmd_shx_now = owner_r[i_cmd.dev[INDEX_W-1:0]].index[SHX_IDX_W-1:0];
  end

  a_zero_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zero_done_valid |-> zero_done_zeroing);
  a_zero_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_zero_valid && !i_zero_ready |=> o_zero_valid && $stable(
      o_zero_ext
  ));
  a_drain_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_drain_done & ~drain_draining & ~leave_draining) == '0);

  // Every entry in use names a SHARED extent that points back at it
  if (SHARED_ENTRIES < 1 || SHARED_ENTRIES > SHX_ENTRIES) begin : g_shared_entries_check
    $error("jpm_dec: %0d shared-extent entries, 1 to %0d allowed", SHARED_ENTRIES, SHX_ENTRIES);
  end

  a_shx_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shx_bad == '0);
  a_shx_free_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_state_r == CS_HOST |-> shx_free_r == shx_free && shx_free_idx_r == shx_free_idx);
  a_cmd_shared_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_state_r == CS_HOST |->
      cmd_shared_r == cmd_shared_now && (!cmd_shared_r || cmd_shx_r == cmd_shx_now));
  // Sweeps, leaves and lost coherence
  logic [SWEEP_CNT_W:0] sweep_total;
  logic [NUM_HOSTS-1:0] leave_shx_bad;
  logic [NUM_HOSTS-1:0] sweep_host_bad;

  // Give each host at most one leave sweep, in its sweep step, and one fail-stop sweep
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      automatic int leaves = 0;
      automatic int fails = 0;
      for (int slot = 0; slot < SWEEP_SLOTS; slot++) begin
        automatic logic [SWEEP_PTR_W-1:0] at = SWEEP_PTR_W'(sweep_head_r + SWEEP_PTR_W'(slot));
        if (SWEEP_CNT_W'(slot) < sweep_count_r && sweep_q_r[at].host == HOST_W'(h)) begin
          if (sweep_q_r[at].leave) leaves++;
          else fails++;
        end
      end
      sweep_host_bad[h] = leaves > 1 || fails > 1 || (leaves == 1) != (leave_step_r[h] == LV_SWEEP);
    end
  end

  always_comb begin
    sweep_total = (SWEEP_CNT_W + 1)'(sweep_count_r);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      sweep_total += (SWEEP_CNT_W + 1)'(sweep_leave_new[h]) + (SWEEP_CNT_W + 1)'(sweep_fail_new[h]);
      leave_shx_bad[h] = leave_active[h] && !(shx_r[leave_shx_r[h]].valid &&
          shx_r[leave_shx_r[h]].member[h] && shx_r[leave_shx_r[h]].leaving[h]);
    end
  end

  a_sweep_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_total <= (SWEEP_CNT_W + 1)'(SWEEP_SLOTS));
  a_sweep_per_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_host_bad == '0);
  a_end_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (host_end_busy & ~host_end_req) == '0);
  a_end_host_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_state_r != EN_HOST || end_waiting[end_host_r]);
  a_sweep_run_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sweep_run_r || sweep_count_r != '0);
  a_sweep_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_done |-> sweep_run_r);
  a_sweep_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sweep_valid && !i_sweep_ready |=> i_coh_lost || o_sweep_valid && $stable(
      {o_sweep_host, o_sweep_leave, o_sweep_shx}
  ));
  a_settled_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (leave_settled_r & ~end_waiting) == '0);
  a_no_sweep_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_coh_lost |=> sweep_count_r <= SWEEP_CNT_W'(sweep_run_r));
  a_leave_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_shx_bad == '0);
  a_end_between_commands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      end_state_r != EN_IDLE |-> cmd_state_r == CS_IDLE || cmd_state_r == CS_DRAIN_WAIT);
  a_clear_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coh_clear |-> shx_used == '0);
  a_one_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (host_cmd_ack & (host_cmd_ack - 1'b1)) == '0);

endmodule
