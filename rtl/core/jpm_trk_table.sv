// Tracker table and its next state

module jpm_trk_table
  import jpm_pkg::*;
  import jpm_trk_pkg::*;
#(
    parameter  int HOST_TRACKERS = HOST_TRK,
    parameter  int INT_TRACKERS  = INT_TRK,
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

    // Line check results
    input logic [ NUM_SRC-1:0]           i_resolve_valid,
    input logic [ NUM_SRC-1:0][ID_W-1:0] i_resolve_id,
    input logic [ NUM_SRC-1:0]           i_resolve_link,
    input logic [ NUM_SRC-1:0]           i_resolve_direct,
    input logic [TRACKERS-1:0]           i_link_hit,
    input logic [TRACKERS-1:0][ID_W-1:0] i_link_succ,

    // Memory states
    input logic [   TRACKERS-1:0] i_wake,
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
    input logic     [TRACKERS-1:0]      i_done,

    // Timeouts, responses, containment and frees
    input logic [TRACKERS-1:0] i_timeout,
    input logic [TRACKERS-1:0] i_rsp_pick,
    input logic [TRACKERS-1:0] i_rsp_sent,
    input logic [TRACKERS-1:0] i_cancel,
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
    output logic        [TRACKERS-1:0][TRK_STAMP_W-1:0] o_stamp
);

  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [ID_W-1:0] trk_idx_t;

  trk_vec_t valid_r, valid_nxt;
  trk_vec_t active_r, active_nxt;
  trk_vec_t tail_r, tail_nxt;
  trk_vec_t next_valid_r, next_valid_nxt;
  trk_vec_t rrb_held_r, rrb_held_nxt;
  trk_vec_t timed_out_r, timed_out_nxt;
  trk_vec_t poison_r, poison_nxt;
  trk_vec_t is_read_r, is_read_nxt;
  trk_vec_t has_line_r, has_line_nxt;
  trk_vec_t writeback_r, writeback_nxt;
  trk_vec_t retire_q_r, retire_q_nxt;
  mstate_e [TRACKERS-1:0] mstate_r, mstate_nxt;
  rstate_e [TRACKERS-1:0] rstate_r, rstate_nxt;
  logic [TRACKERS-1:0][HOST_W-1:0] host_r, host_nxt;
  tag_t [TRACKERS-1:0] tag_r, tag_nxt;
  dline_t [TRACKERS-1:0] dline_r, dline_nxt;
  wdb_idx_t [TRACKERS-1:0] wdb_r, wdb_nxt;
  rrb_idx_t [TRACKERS-1:0] rrb_r, rrb_nxt;
  issue_kind_e [TRACKERS-1:0] kind_r, kind_nxt;
  logic [TRACKERS-1:0][1:0] status_r, status_nxt;
  trk_idx_t [TRACKERS-1:0] next_r, next_nxt;
  logic [TRACKERS-1:0][TRK_STAMP_W-1:0] stamp_r, stamp_nxt;

  trk_vec_t is_host;
  logic [TRACKERS-1:0][1:0] port_of;

  // Place each tracker
  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      is_host[i] = i < HOST_TRACKERS;
      port_of[i] = dline_r[i][TRK_PORT_LSB+:2];
    end
  end

  // Next state of every tracker
  always_comb begin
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
        if (i_resolve_link[l]) mstate_nxt[i_resolve_id[l]] = M_WAIT;
        else if (i_resolve_direct[l]) mstate_nxt[i_resolve_id[l]] = M_LISTED;
        else mstate_nxt[i_resolve_id[l]] = M_READY;
      end
    end

    for (int i = 0; i < TRACKERS; i++) begin
      // Link a successor
      if (i_link_hit[i]) begin
        next_valid_nxt[i] = 1'b1;
        tail_nxt[i] = 1'b0;
      end

      // Move through the memory states
      if (i_wake[i]) mstate_nxt[i] = M_READY;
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
          if (kind_r[i] != IK_READ) status_nxt[i] = 2'(RSP_ERROR);
        end
      end

      // Take a write completion
      if (i_wr_hit[i]) begin
        if (i_cancel[i] || !is_host[i]) begin
          rstate_nxt[i] = R_SENT;
        end else if (!timed_out_r[i]) begin
          rstate_nxt[i] = R_PEND;
          status_nxt[i] = (i_wr_error[port_of[i]] || poison_r[i]) ? 2'(RSP_ERROR) : 2'(RSP_OK);
        end
      end

      // End the line work
      if (i_done[i]) begin
        mstate_nxt[i] = M_DONE;
        active_nxt[i] = 1'b0;
        tail_nxt[i] = 1'b0;
        next_valid_nxt[i] = 1'b0;
      end

      // Answer a timeout at once
      if (i_timeout[i]) begin
        timed_out_nxt[i] = 1'b1;
        rstate_nxt[i] = R_PEND;
        status_nxt[i] = 2'(RSP_ERROR);
        has_line_nxt[i] = 1'b0;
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
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      active_r <= '0;
      tail_r <= '0;
      next_valid_r <= '0;
      rrb_held_r <= '0;
      timed_out_r <= '0;
      retire_q_r <= '0;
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

  // Assertions
  a_one_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_link_hit & next_valid_r) == '0);
  a_new_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & ~valid_r) == '0);

endmodule
