// Tracker table and its next state

module jpm_trk_table
  import jpm_pkg::*;
  import jpm_trk_pkg::*;
#(
    parameter  int HOST_TRACKERS = HOST_TRK,
    parameter  int INT_TRACKERS  = INT_TRK,
    parameter  int EVICT_FIRST   = HOST_TRK + SCRUB_TRK,
    parameter  int EVICT_TRACKERS = EVICT_TRK,
    parameter  int SWEEP_TRACKERS = SWEEP_TRK,
    localparam int TRACKERS      = HOST_TRACKERS + INT_TRACKERS,
    localparam int ID_W          = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests taken in the last cycle, one lane per source
    input logic        [NUM_SRC-1:0]           i_new_valid,
    input logic        [NUM_SRC-1:0]           i_new_err,
    input logic        [NUM_SRC-1:0][ID_W-1:0] i_new_id,
    input logic        [NUM_SRC-1:0]           i_new_read,
    input tag_t        [NUM_SRC-1:0]           i_new_tag,
    input dline_t      [NUM_SRC-1:0]           i_new_dline,
    input issue_kind_e [NUM_SRC-1:0]           i_new_kind,
    input wdb_idx_t    [NUM_SRC-1:0]           i_new_wdb,
    input logic        [NUM_SRC-1:0]           i_new_shared,
    input logic        [NUM_SRC-1:0]           i_new_own,
    input logic        [NUM_SRC-1:0]           i_new_wb,
    input shx_idx_t    [NUM_SRC-1:0]           i_new_shx,

    // Line check results
    input logic [ NUM_SRC-1:0]           i_resolve_valid,
    input logic [ NUM_SRC-1:0][ID_W-1:0] i_resolve_id,
    input logic [ NUM_SRC-1:0]           i_resolve_link,
    input logic [ NUM_SRC-1:0]           i_resolve_direct,
    input logic [ NUM_SRC-1:0]           i_resolve_shared,
    input logic [ NUM_SRC-1:0]           i_resolve_early,
    input logic [TRACKERS-1:0]           i_link_hit,
    input logic [TRACKERS-1:0][ID_W-1:0] i_link_succ,
    input logic [TRACKERS-1:0]           i_link_read,

    // Memory states
    input logic [   TRACKERS-1:0] i_wake,
    input logic [   TRACKERS-1:0] i_early,
    input logic [   TRACKERS-1:0] i_requeue,
    input logic [   TRACKERS-1:0] i_list_pick,
    input logic [   TRACKERS-1:0] i_pop,
    input logic [TRK_STAMP_W-1:0] i_pop_tick,

    // Memory completions, with the fields of each AXI port
    input logic     [TRACKERS-1:0]      i_rd_hit,
    input logic     [TRACKERS-1:0]      i_rd_final,
    input rrb_idx_t [ NUM_AXI-1:0]      i_rd_slot,
    input logic     [ NUM_AXI-1:0][1:0] i_rd_status,
    input logic     [TRACKERS-1:0]      i_wr_hit,
    input logic     [ NUM_AXI-1:0]      i_wr_error,
    input logic     [TRACKERS-1:0]      i_mem_end,
    input logic     [TRACKERS-1:0]      i_done,

    // Coherence results, snoop answers and evictions
    input logic        [ TRACKERS-1:0]                 i_look_pick,
    input logic        [ TRACKERS-1:0]                 i_res_hit,
    input coh_res_e    [  NUM_AXI-1:0]                 i_res_code,
    input host_mask_t  [  NUM_AXI-1:0]                 i_res_snoop,
    input host_mask_t  [  NUM_AXI-1:0]                 i_res_poison,
    input logic        [NUM_HOSTS-1:0][TRACKERS-1:0]   i_sdone,
    input logic        [NUM_HOSTS-1:0]                 i_sdone_data,
    input snoop_slot_t [NUM_HOSTS-1:0]                 i_sdone_slot,
    input logic        [NUM_HOSTS-1:0]                 i_sdone_poison,
    input logic        [ TRACKERS-1:0]                 i_set_free,
    input logic        [ TRACKERS-1:0]                 i_ev_take,
    input logic        [ TRACKERS-1:0]                 i_ev_go,
    input logic        [ TRACKERS-1:0]                 i_ev_err,

    // Timeouts, responses, containment and frees
    input logic [TRACKERS-1:0] i_timeout,
    input logic [TRACKERS-1:0] i_rsp_pick,
    input logic [TRACKERS-1:0] i_rsp_sent,
    input logic [TRACKERS-1:0] i_cancel,
    input logic [TRACKERS-1:0] i_ungrant,
    input logic [TRACKERS-1:0] i_retire_pick,
    input logic [TRACKERS-1:0] i_free,

    // Tracker fields
    output logic        [TRACKERS-1:0]                  o_valid,
    output logic        [TRACKERS-1:0]                  o_active,
    output logic        [TRACKERS-1:0]                  o_tail,
    output logic        [TRACKERS-1:0]                  o_next_valid,
    output logic        [TRACKERS-1:0]                  o_rrb_held,
    output logic        [TRACKERS-1:0]                  o_timed_out,
    output logic        [TRACKERS-1:0]                  o_poison,
    output logic        [TRACKERS-1:0]                  o_is_read,
    output logic        [TRACKERS-1:0]                  o_has_line,
    output logic        [TRACKERS-1:0]                  o_writeback,
    output logic        [TRACKERS-1:0]                  o_retire_q,
    output mstate_e     [TRACKERS-1:0]                  o_mstate,
    output rstate_e     [TRACKERS-1:0]                  o_rstate,
    output logic        [TRACKERS-1:0][     HOST_W-1:0] o_host,
    output tag_t        [TRACKERS-1:0]                  o_tag,
    output dline_t      [TRACKERS-1:0]                  o_dline,
    output wdb_idx_t    [TRACKERS-1:0]                  o_wdb,
    output rrb_idx_t    [TRACKERS-1:0]                  o_rrb,
    output issue_kind_e [TRACKERS-1:0]                  o_kind,
    output logic        [TRACKERS-1:0][            1:0] o_status,
    output logic        [TRACKERS-1:0][       ID_W-1:0] o_next,
    output logic        [TRACKERS-1:0][TRK_STAMP_W-1:0] o_stamp,
    output logic        [TRACKERS-1:0]                  o_shared,
    output logic        [TRACKERS-1:0]                  o_own,
    output logic        [TRACKERS-1:0]                  o_wb,
    output shx_idx_t    [TRACKERS-1:0]                  o_shx,
    output cstate_e     [TRACKERS-1:0]                  o_cstate,
    output logic        [TRACKERS-1:0]                  o_passed,
    output logic        [TRACKERS-1:0]                  o_pass2,
    output host_mask_t  [TRACKERS-1:0]                  o_snoop,
    output logic        [TRACKERS-1:0]                  o_sd_valid,
    output logic        [TRACKERS-1:0][     HOST_W-1:0] o_sd_host,
    output snoop_slot_t [TRACKERS-1:0]                  o_sd_slot,
    output logic        [TRACKERS-1:0]                  o_sd_poison,
    output logic        [TRACKERS-1:0]                  o_sd_lost,
    output logic        [TRACKERS-1:0]                  o_sd_timeout,
    output logic        [TRACKERS-1:0]                  o_pred_live,
    output logic        [TRACKERS-1:0]                  o_early,
    output logic        [TRACKERS-1:0]                  o_next_read,
    output logic        [TRACKERS-1:0]                  o_release,
    output logic        [TRACKERS-1:0]                  o_stale
);

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [ID_W-1:0] trk_idx_t;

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

  trk_vec_t is_host;
  trk_vec_t is_evict;
  trk_vec_t is_sweep;
  trk_vec_t is_rd_req;
  logic [TRACKERS-1:0][1:0] port_of;

  // Place each tracker
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      is_host[i] = i < HOST_TRACKERS;
      is_evict[i] = i >= EVICT_FIRST && i < EVICT_FIRST + EVICT_TRACKERS;
      is_sweep[i] = i >= EVICT_FIRST + EVICT_TRACKERS &&
          i < EVICT_FIRST + EVICT_TRACKERS + SWEEP_TRACKERS;
      is_rd_req[i] = is_read_r[i] && !own_r[i];
      port_of[i] = dline_r[i][TRK_PORT_LSB+:2];
    end
  end

  // Step every tracker at the clock edge. The next state is worked out
  // here rather than in a comb block, because the simulator would run a
  // block this large again on every change of any of its inputs.
  always_ff @(posedge i_clk) begin : p_step
    trk_vec_t valid_nxt;
    trk_vec_t active_nxt;
    trk_vec_t tail_nxt;
    trk_vec_t next_valid_nxt;
    trk_vec_t rrb_held_nxt;
    trk_vec_t timed_out_nxt;
    trk_vec_t poison_nxt;
    trk_vec_t is_read_nxt;
    trk_vec_t has_line_nxt;
    trk_vec_t writeback_nxt;
    trk_vec_t retire_q_nxt;
    mstate_e [TRACKERS-1:0] mstate_nxt;
    rstate_e [TRACKERS-1:0] rstate_nxt;
    logic [TRACKERS-1:0][HOST_W-1:0] host_nxt;
    tag_t [TRACKERS-1:0] tag_nxt;
    dline_t [TRACKERS-1:0] dline_nxt;
    wdb_idx_t [TRACKERS-1:0] wdb_nxt;
    rrb_idx_t [TRACKERS-1:0] rrb_nxt;
    issue_kind_e [TRACKERS-1:0] kind_nxt;
    logic [TRACKERS-1:0][1:0] status_nxt;
    trk_idx_t [TRACKERS-1:0] next_nxt;
    logic [TRACKERS-1:0][TRK_STAMP_W-1:0] stamp_nxt;
    trk_vec_t shared_nxt;
    trk_vec_t own_nxt;
    trk_vec_t wb_nxt;
    shx_idx_t [TRACKERS-1:0] shx_nxt;
    cstate_e [TRACKERS-1:0] cstate_nxt;
    trk_vec_t passed_nxt;
    trk_vec_t pass2_nxt;
    host_mask_t [TRACKERS-1:0] snoop_nxt;
    trk_vec_t sd_valid_nxt;
    logic [TRACKERS-1:0][HOST_W-1:0] sd_host_nxt;
    snoop_slot_t [TRACKERS-1:0] sd_slot_nxt;
    trk_vec_t sd_poison_nxt;
    trk_vec_t sd_lost_nxt;
    trk_vec_t sd_timeout_nxt;
    trk_vec_t pred_live_nxt;
    trk_vec_t early_nxt;
    trk_vec_t next_read_nxt;
    trk_vec_t release_nxt;
    trk_vec_t stale_nxt;

    valid_nxt = valid_r;
    active_nxt = active_r;
    tail_nxt = tail_r;
    next_valid_nxt = next_valid_r;
    rrb_held_nxt = rrb_held_r;
    timed_out_nxt = timed_out_r;
    poison_nxt = poison_r;
    is_read_nxt = is_read_r;
    has_line_nxt = has_line_r;
    writeback_nxt = writeback_r;
    retire_q_nxt = retire_q_r;
    mstate_nxt = mstate_r;
    rstate_nxt = rstate_r;
    host_nxt = host_r;
    tag_nxt = tag_r;
    dline_nxt = dline_r;
    wdb_nxt = wdb_r;
    rrb_nxt = rrb_r;
    kind_nxt = kind_r;
    status_nxt = status_r;
    next_nxt = i_link_succ;
    stamp_nxt = stamp_r;
    shared_nxt = shared_r;
    own_nxt = own_r;
    wb_nxt = wb_r;
    shx_nxt = shx_r;
    cstate_nxt = cstate_r;
    passed_nxt = passed_r;
    pass2_nxt = pass2_r;
    snoop_nxt = snoop_r;
    sd_valid_nxt = sd_valid_r;
    sd_host_nxt = sd_host_r;
    sd_slot_nxt = sd_slot_r;
    sd_poison_nxt = sd_poison_r;
    sd_lost_nxt = sd_lost_r;
    sd_timeout_nxt = sd_timeout_r;
    pred_live_nxt = pred_live_r;
    early_nxt = early_r;
    next_read_nxt = next_read_r;
    release_nxt = release_r;
    stale_nxt = stale_r;

    // Write new trackers at stage 1, and answer error requests at once
    for (int l = 0; l < NUM_SRC; l++) begin
      if (i_new_valid[l]) begin
        valid_nxt[i_new_id[l]] = 1'b1;
        active_nxt[i_new_id[l]] = 1'b0;
        tail_nxt[i_new_id[l]] = 1'b0;
        next_valid_nxt[i_new_id[l]] = 1'b0;
        rrb_held_nxt[i_new_id[l]] = 1'b0;
        timed_out_nxt[i_new_id[l]] = 1'b0;
        poison_nxt[i_new_id[l]] = 1'b0;
        is_read_nxt[i_new_id[l]] = i_new_read[l];
        has_line_nxt[i_new_id[l]] = 1'b0;
        writeback_nxt[i_new_id[l]] = l == SRC_INTERNAL;
        retire_q_nxt[i_new_id[l]] = 1'b0;
        host_nxt[i_new_id[l]] = HOST_W'(l);
        tag_nxt[i_new_id[l]] = i_new_tag[l];
        dline_nxt[i_new_id[l]] = i_new_dline[l];
        wdb_nxt[i_new_id[l]] = i_new_wdb[l];
        kind_nxt[i_new_id[l]] = i_new_kind[l];
        shared_nxt[i_new_id[l]] = i_new_shared[l] && !i_new_err[l];
        own_nxt[i_new_id[l]] = i_new_own[l];
        wb_nxt[i_new_id[l]] = i_new_wb[l];
        shx_nxt[i_new_id[l]] = i_new_shx[l];
        cstate_nxt[i_new_id[l]] = C_IDLE;
        passed_nxt[i_new_id[l]] = 1'b0;
        pass2_nxt[i_new_id[l]] = 1'b0;
        snoop_nxt[i_new_id[l]] = '0;
        sd_valid_nxt[i_new_id[l]] = 1'b0;
        sd_poison_nxt[i_new_id[l]] = 1'b0;
        sd_lost_nxt[i_new_id[l]] = 1'b0;
        sd_timeout_nxt[i_new_id[l]] = 1'b0;
        pred_live_nxt[i_new_id[l]] = 1'b0;
        early_nxt[i_new_id[l]] = 1'b0;
        next_read_nxt[i_new_id[l]] = 1'b0;
        release_nxt[i_new_id[l]] = 1'b0;
        stale_nxt[i_new_id[l]] = 1'b0;
        if (i_new_err[l]) begin
          mstate_nxt[i_new_id[l]] = M_DONE;
          rstate_nxt[i_new_id[l]] = R_PEND;
          status_nxt[i_new_id[l]] = 2'(RSP_ERROR);
        end else begin
          mstate_nxt[i_new_id[l]] = M_PEND;
          rstate_nxt[i_new_id[l]] = R_NONE;
          status_nxt[i_new_id[l]] = 2'(RSP_OK);
        end
      end
    end

    // Resolve at stage 2, before the links of later lanes clear the tail
    for (int l = 0; l < NUM_SRC; l++) begin
      if (i_resolve_valid[l]) begin
        active_nxt[i_resolve_id[l]] = 1'b1;
        tail_nxt[i_resolve_id[l]]   = 1'b1;
        if (i_resolve_early[l]) begin
          mstate_nxt[i_resolve_id[l]] = M_COH;
          cstate_nxt[i_resolve_id[l]] = C_ENTER;
          pred_live_nxt[i_resolve_id[l]] = 1'b1;
        end else if (i_resolve_link[l]) begin
          mstate_nxt[i_resolve_id[l]] = M_WAIT;
        end else if (i_resolve_shared[l]) begin
          mstate_nxt[i_resolve_id[l]] = M_COH;
          cstate_nxt[i_resolve_id[l]] = C_ENTER;
        end else if (i_resolve_direct[l]) begin
          mstate_nxt[i_resolve_id[l]] = M_LISTED;
        end else begin
          mstate_nxt[i_resolve_id[l]] = M_READY;
        end
      end
    end

    for (int i = 0; i < TRACKERS; i++) begin
      logic act_error;
      logic act_go;
      act_error = 1'b0;
      act_go = 1'b0;

      // Link a successor
      if (i_link_hit[i]) begin
        next_valid_nxt[i] = 1'b1;
        tail_nxt[i] = 1'b0;
        next_read_nxt[i] = i_link_read[i];
      end

      // Wake a waiting tracker. A read let in early only learns that the
      // line work ahead of it has ended.
      if (i_wake[i]) begin
        if (pred_live_r[i]) begin
          pred_live_nxt[i] = 1'b0;
        end else if (shared_r[i]) begin
          mstate_nxt[i] = M_COH;
          cstate_nxt[i] = C_ENTER;
        end else begin
          mstate_nxt[i] = M_READY;
        end
      end
      if (i_early[i]) begin
        mstate_nxt[i] = M_COH;
        cstate_nxt[i] = C_ENTER;
        pred_live_nxt[i] = 1'b1;
      end

      // Move through the memory states
      if (i_requeue[i]) mstate_nxt[i] = M_READY;
      if (i_list_pick[i]) mstate_nxt[i] = M_LISTED;
      if (i_pop[i]) begin
        mstate_nxt[i] = M_ISSUED;
        stamp_nxt[i]  = i_pop_tick;
        if (kind_r[i] == IK_PWRITE) rrb_held_nxt[i] = 1'b0;
      end

      // Take a read completion
      if (i_rd_hit[i]) begin
        rrb_held_nxt[i] = 1'b1;
        rrb_nxt[i] = i_rd_slot[port_of[i]];
        if (!i_rd_final[i]) begin
          kind_nxt[i]   = IK_PWRITE;
          poison_nxt[i] = i_rd_status[port_of[i]] == 2'(RSP_POISON);
          mstate_nxt[i] = M_READY;
        end else if (i_cancel[i] || !is_host[i]) begin
          rstate_nxt[i] = R_SENT;
        end else if (!timed_out_r[i]) begin
          rstate_nxt[i]   = R_PEND;
          status_nxt[i]   = i_rd_status[port_of[i]];
          has_line_nxt[i] = kind_r[i] == IK_READ && i_rd_status[port_of[i]] != 2'(RSP_ERROR);
          if (kind_r[i] != IK_READ) begin
            status_nxt[i]  = 2'(RSP_ERROR);
            release_nxt[i] = 1'b1;
          end
        end
      end

      // Take a write completion of the tracker's own operation
      if (i_wr_hit[i] && cstate_r[i] != C_DATA) begin
        if (i_cancel[i] || !is_host[i]) begin
          rstate_nxt[i] = R_SENT;
        end else if (!timed_out_r[i]) begin
          rstate_nxt[i] = R_PEND;
          status_nxt[i] = (i_wr_error[port_of[i]] || poison_r[i]) ? 2'(RSP_ERROR) : 2'(RSP_OK);
        end
      end

      // Take the write of snoop data or poison. A failed data write is
      // followed by a poison write, and a failed poison write ends the tracker.
      // A write that timed out counts as failed once its B response is in.
      if (i_wr_hit[i] && cstate_r[i] == C_DATA) begin
        sd_timeout_nxt[i] = 1'b0;
        if ((i_wr_error[port_of[i]] || sd_timeout_r[i]) && !sd_poison_r[i]) begin
          sd_valid_nxt[i]  = 1'b0;
          sd_poison_nxt[i] = 1'b1;
          mstate_nxt[i]    = M_READY;
        end else if ((i_wr_error[port_of[i]] || sd_timeout_r[i]) && !is_evict[i]) begin
          act_error = 1'b1;
        end else begin
          sd_valid_nxt[i]  = 1'b0;
          sd_poison_nxt[i] = 1'b0;
          sd_lost_nxt[i]   = 1'b0;
          act_go = 1'b1;
        end
      end

      // Take a coherence result
      if (i_res_hit[i]) begin
        case (i_res_code[port_of[i]])
          CR_GO: begin
            if (is_evict[i] && pass2_r[i]) begin
              mstate_nxt[i] = M_DONE;
              cstate_nxt[i] = C_IDLE;
              rstate_nxt[i] = R_SENT;
            end else begin
              passed_nxt[i] = 1'b1;
              early_nxt[i]  = is_rd_req[i] && !is_evict[i];
              act_go = 1'b1;
            end
          end
          CR_SNOOP: begin
            passed_nxt[i] = 1'b1;
            cstate_nxt[i] = C_SNOOP;
            snoop_nxt[i] = i_res_snoop[port_of[i]];
            sd_poison_nxt[i] = i_res_poison[port_of[i]] != '0;
            sd_lost_nxt[i] = i_res_poison[port_of[i]] != '0;
          end
          CR_STALE: begin
            passed_nxt[i] = 1'b1;
            mstate_nxt[i] = M_DONE;
            cstate_nxt[i] = C_IDLE;
            status_nxt[i] = 2'(RSP_OK);
            rstate_nxt[i] = i_cancel[i] ? R_SENT : R_PEND;
            release_nxt[i] = 1'b1;
            stale_nxt[i] = 1'b1;
          end
          CR_VICTIM: cstate_nxt[i] = C_VICTIM;
          CR_FULL: cstate_nxt[i] = i_set_free[i] ? C_ENTER : C_FULL;
          default: act_error = 1'b1;
        endcase
      end

      // Count down snoop answers and keep the snoop data source
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (i_sdone[h][i]) begin
          snoop_nxt[i][h] = 1'b0;
          if (i_sdone_data[h]) begin
            sd_valid_nxt[i] = 1'b1;
            sd_host_nxt[i]  = HOST_W'(h);
            sd_slot_nxt[i]  = i_sdone_slot[h];
          end
          if (i_sdone_poison[h]) begin
            sd_poison_nxt[i] = 1'b1;
            sd_lost_nxt[i] = 1'b1;
          end
        end
      end
      if (cstate_nxt[i] == C_SNOOP && snoop_nxt[i] == '0) begin
        if (sd_valid_nxt[i] || sd_poison_nxt[i]) begin
          cstate_nxt[i] = C_DATA;
          mstate_nxt[i] = M_READY;
        end else begin
          act_go = 1'b1;
        end
      end

      // Wait for a set or an eviction tracker
      if (i_set_free[i] && cstate_r[i] == C_FULL) cstate_nxt[i] = C_ENTER;
      if (i_ev_take[i]) cstate_nxt[i] = C_EVICT;
      if (i_ev_go[i]) begin
        passed_nxt[i] = 1'b1;
        if (i_cancel[i]) begin
          mstate_nxt[i] = M_DONE;
          cstate_nxt[i] = C_IDLE;
          rstate_nxt[i] = R_SENT;
        end else begin
          passed_nxt[i] = 1'b1;
          mstate_nxt[i] = M_READY;
          cstate_nxt[i] = C_IDLE;
        end
      end
      if (i_ev_err[i]) act_error = 1'b1;

      // Go on after the filter: the next pass of an eviction, the end of a
      // sweep tracker, or memory
      if (act_go) begin
        if (is_sweep[i]) begin
          mstate_nxt[i] = M_DONE;
          cstate_nxt[i] = C_IDLE;
          rstate_nxt[i] = R_SENT;
        end else if (is_evict[i]) begin
          mstate_nxt[i] = M_COH;
          cstate_nxt[i] = C_ENTER;
          pass2_nxt[i]  = 1'b1;
        end else begin
          mstate_nxt[i] = M_READY;
          cstate_nxt[i] = C_IDLE;
        end
      end

      // Give an ERROR response, or none to a cancelled or internal tracker
      if (act_error) begin
        mstate_nxt[i] = M_DONE;
        cstate_nxt[i] = C_IDLE;
        status_nxt[i] = 2'(RSP_ERROR);
        has_line_nxt[i] = 1'b0;
        release_nxt[i] = !is_read_r[i];
        rstate_nxt[i] = (i_cancel[i] || !is_host[i]) ? R_SENT : R_PEND;
      end

      // Look up once more to remove the grant of a cancelled read
      if (i_ungrant[i]) begin
        mstate_nxt[i] = M_COH;
        cstate_nxt[i] = C_ENTER;
      end

      // A tracker let go by its lookup may be picked for its list, and an
      // eviction tracker for its second pass, at once
      if (i_list_pick[i]) mstate_nxt[i] = M_LISTED;
      if (i_look_pick[i]) cstate_nxt[i] = C_LOOK;

      // End the memory work of a shared line, which keeps the line until
      // its response is packed
      if (i_mem_end[i]) mstate_nxt[i] = M_DONE;

      // End the line work
      if (i_done[i]) begin
        mstate_nxt[i] = M_DONE;
        active_nxt[i] = 1'b0;
        tail_nxt[i] = 1'b0;
        next_valid_nxt[i] = 1'b0;
      end

      // Answer a timeout at once, unless it is the snoop data or poison
      // write's, which only marks that write failed. A partial write that
      // times out in its read never writes. Its ERROR response releases the
      // slot, because the late read completion comes after that response.
      if (i_timeout[i] && cstate_r[i] == C_DATA) begin
        sd_timeout_nxt[i] = 1'b1;
      end else if (i_timeout[i]) begin
        timed_out_nxt[i] = 1'b1;
        rstate_nxt[i] = R_PEND;
        status_nxt[i] = 2'(RSP_ERROR);
        has_line_nxt[i] = 1'b0;
        if (kind_r[i] == IK_PREAD) release_nxt[i] = 1'b1;
      end

      // Send responses, or drop them on a fail-stop
      if (i_rsp_pick[i]) rstate_nxt[i] = R_QUEUED;
      if (i_rsp_sent[i]) begin
        rstate_nxt[i] = R_SENT;
        if (has_line_r[i]) rrb_held_nxt[i] = 1'b0;
      end
      if (i_cancel[i] && (rstate_r[i] == R_PEND || rstate_r[i] == R_QUEUED)) begin
        rstate_nxt[i] = R_SENT;
      end

      // Retire and free
      if (i_retire_pick[i]) retire_q_nxt[i] = 1'b1;
      if (i_free[i]) begin
        valid_nxt[i] = 1'b0;
        active_nxt[i] = 1'b0;
        tail_nxt[i] = 1'b0;
        next_valid_nxt[i] = 1'b0;
        rrb_held_nxt[i] = 1'b0;
        retire_q_nxt[i] = 1'b0;
        mstate_nxt[i] = M_DONE;
        rstate_nxt[i] = R_SENT;
        cstate_nxt[i] = C_IDLE;
        pred_live_nxt[i] = 1'b0;
        snoop_nxt[i] = '0;
      end
    end

    // Update the table
    if (!i_rst_n) begin
      valid_r <= '0;
      active_r <= '0;
      tail_r <= '0;
      next_valid_r <= '0;
      rrb_held_r <= '0;
      timed_out_r <= '0;
      retire_q_r <= '0;
      cstate_r <= '0;
      snoop_r <= '0;
      pred_live_r <= '0;
      sd_timeout_r <= '0;
      for (int i = 0; i < TRACKERS; i++) begin
        mstate_r[i] <= M_DONE;
        rstate_r[i] <= R_SENT;
      end
    end else begin
      valid_r <= valid_nxt;
      active_r <= active_nxt;
      tail_r <= tail_nxt;
      next_valid_r <= next_valid_nxt;
      rrb_held_r <= rrb_held_nxt;
      timed_out_r <= timed_out_nxt;
      retire_q_r <= retire_q_nxt;
      mstate_r <= mstate_nxt;
      rstate_r <= rstate_nxt;
      cstate_r <= cstate_nxt;
      snoop_r <= snoop_nxt;
      pred_live_r <= pred_live_nxt;
      sd_timeout_r <= sd_timeout_nxt;
    end
    poison_r <= poison_nxt;
    is_read_r <= is_read_nxt;
    has_line_r <= has_line_nxt;
    writeback_r <= writeback_nxt;
    host_r <= host_nxt;
    tag_r <= tag_nxt;
    dline_r <= dline_nxt;
    wdb_r <= wdb_nxt;
    rrb_r <= rrb_nxt;
    kind_r <= kind_nxt;
    status_r <= status_nxt;
    next_r <= next_nxt;
    stamp_r <= stamp_nxt;
    shared_r <= shared_nxt;
    own_r <= own_nxt;
    wb_r <= wb_nxt;
    shx_r <= shx_nxt;
    passed_r <= passed_nxt;
    pass2_r <= pass2_nxt;
    sd_valid_r <= sd_valid_nxt;
    sd_host_r <= sd_host_nxt;
    sd_slot_r <= sd_slot_nxt;
    sd_poison_r <= sd_poison_nxt;
    sd_lost_r <= sd_lost_nxt;
    early_r <= early_nxt;
    next_read_r <= next_read_nxt;
    release_r <= release_nxt;
    stale_r <= stale_nxt;
  end

  assign o_valid = valid_r;
  assign o_active = active_r;
  assign o_tail = tail_r;
  assign o_next_valid = next_valid_r;
  assign o_rrb_held = rrb_held_r;
  assign o_timed_out = timed_out_r;
  assign o_poison = poison_r;
  assign o_is_read = is_read_r;
  assign o_has_line = has_line_r;
  assign o_writeback = writeback_r;
  assign o_retire_q = retire_q_r;
  assign o_mstate = mstate_r;
  assign o_rstate = rstate_r;
  assign o_host = host_r;
  assign o_tag = tag_r;
  assign o_dline = dline_r;
  assign o_wdb = wdb_r;
  assign o_rrb = rrb_r;
  assign o_kind = kind_r;
  assign o_status = status_r;
  assign o_next = next_r;
  assign o_stamp = stamp_r;
  assign o_shared = shared_r;
  assign o_own = own_r;
  assign o_wb = wb_r;
  assign o_shx = shx_r;
  assign o_cstate = cstate_r;
  assign o_passed = passed_r;
  assign o_pass2 = pass2_r;
  assign o_snoop = snoop_r;
  assign o_sd_valid = sd_valid_r;
  assign o_sd_host = sd_host_r;
  assign o_sd_slot = sd_slot_r;
  assign o_sd_poison = sd_poison_r;
  assign o_sd_lost = sd_lost_r;
  assign o_sd_timeout = sd_timeout_r;
  assign o_pred_live = pred_live_r;
  assign o_early = early_r;
  assign o_next_read = next_read_r;
  assign o_release = release_r;
  assign o_stale = stale_r;

  // Assertions
  a_one_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_link_hit & next_valid_r) == '0);
  a_new_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & ~valid_r) == '0);

  // Check every tracker in one vector, because a property per tracker
  // multiplies the simulator's assertion work by the tracker count
  trk_vec_t bad_answer_owed;
  trk_vec_t bad_result_looked;
  trk_vec_t bad_look_head;
  trk_vec_t bad_data_source;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      logic [NUM_HOSTS-1:0] answers;
      logic [NUM_HOSTS-1:0] data_answers;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        answers[h] = i_sdone[h][i];
        data_answers[h] = i_sdone[h][i] && i_sdone_data[h];
      end
      bad_answer_owed[i] = answers != '0 &&
          !(valid_r[i] && (cstate_r[i] == C_SNOOP || i_res_hit[i]) &&
            (answers & ~(i_res_hit[i] ? i_res_snoop[port_of[i]] : snoop_r[i])) == '0);
      bad_result_looked[i] = i_res_hit[i] &&
          !(valid_r[i] && mstate_r[i] == M_COH && cstate_r[i] == C_LOOK);
      bad_look_head[i] = valid_r[i] && mstate_r[i] == M_COH && pred_live_r[i] &&
          (cstate_r[i] == C_LOOK || cstate_r[i] == C_SNOOP) && !(is_rd_req[i] && shared_r[i]);
      bad_data_source[i] = $countones(data_answers) +
          32'(sd_valid_r[i] && cstate_r[i] == C_SNOOP) > 1;
    end
  end

  a_answer_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_answer_owed == '0);
  a_result_looked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_result_looked == '0);
  a_look_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_look_head == '0);
  a_data_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_data_source == '0);

endmodule
