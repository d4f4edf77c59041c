// Link training state machine

module jpm_ltsm_train
  import jpm_pkg::*;
  import jpm_lane_pkg::*;
#(
    localparam int ATTEMPT_W = 16
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_enable,
    input logic [ATTEMPT_W-1:0] i_train_timeout,

    // Lane control
    output logic       [          1:0] o_lane_mode,
    output train_ctl_t                 o_tx_ctl,
    output lane_cfg_t                  o_lane_cfg,
    output logic                       o_lane_map_set,
    output logic                       o_rx_realign,
    input  logic       [NUM_LANES-1:0] i_rx_locked,
    input  logic       [NUM_LANES-1:0] i_rx_lane_ok,
    input  logic                       i_rx_ctl_valid,
    input  train_ctl_t                 i_rx_ctl,
    input  logic                       i_tx_block_end,
    input  logic                       i_rx_flit_start,
    input  logic                       i_tx_flit_start,

    // Flit layer
    output logic  o_link_active,
    output logic  o_tx_active,
    output logic  o_rx_active,
    output logic  o_tx_mute,
    output logic  o_link_fresh,
    output logic  o_resume_valid,
    output seq_t  o_resume_seq,
    output cred_t o_partner_credit_a,
    output cred_t o_partner_credit_b,
    output cred_t o_partner_credit_c,
    input  seq_t  i_rx_next_seq,

    // Fail-stop requests
    input logic       i_frx_fail,
    input logic [3:0] i_frx_fail_reason,
    input logic       i_ftx_fail,
    input logic [3:0] i_ftx_fail_reason,
    input logic       i_msg_fail,
    input logic [3:0] i_msg_fail_reason,

    // Monitors
    output logic o_active,
    output logic o_session,
    output logic o_timeout,
    input  logic i_retrain_go,
    input  logic i_attempt_fail,

    // Records
    output logic                         o_map_heard,
    output logic         [NUM_LANES-1:0] o_bad_map,
    output logic                         o_stall_note,
    output logic                         o_fail_new,
    output fail_reason_e                 o_reason,
    output logic         [NUM_LANES-1:0] o_bad_lanes,

    output logic         o_fail_stop,
    output link_status_t o_status,
    output logic         o_retrain,
    output logic         o_train_attempt
);

  localparam int BLOCK_CNT_W = $clog2(TRAIN_BLOCKS + 1);
  localparam int LANE_CNT_W = $clog2(NUM_LANES + 1);
  localparam logic [NUM_LANES-1:0] ALL_LANES = '1;

  // A beat reaches the flit layer three cycles after its last lane word is taken, as the lanes in
  // use are deskewed against the latest of them. Six cycles cover words taken by the third after
  // a clear.
  localparam int DRAIN_CYCLES = 6;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  link_state_e state_r;
  link_state_e state_nxt;
  logic [ATTEMPT_W-1:0] attempt_r;
  logic [BLOCK_CNT_W-1:0] blocks_r;
  logic locked_seen_r;
  logic map_armed_r;
  logic map_retry_r;
  seq_t next_seq_r;
  logic stall_noted_r;
  logic train_attempt_r;
  logic [NUM_LANES-1:0] rx_good_r;
  logic [NUM_LANES-1:0] bad_r;
  lane_cfg_t lane_cfg_r;
  logic map_set_r;
  logic session_r;
  logic partner_resume_r;
  seq_t partner_seq_r;
  cred_t partner_credit_a_r;
  cred_t partner_credit_b_r;
  cred_t partner_credit_c_r;
  logic rx_started_r;
  logic tx_started_r;
  logic link_active_r;
  logic link_active_nxt;
  logic tx_active_r;
  logic tx_active_nxt;
  logic rx_active_r;
  logic [DRAIN_W-1:0] drain_r;
  logic [DRAIN_W-1:0] drain_nxt;
  logic disable_drain_r;
  logic disable_drain;
  logic train_drain;
  logic train_draining;
  logic drain_end;
  logic rx_stale;
  logic tx_mute_r;
  logic fresh_r;
  logic resume_valid_r;
  logic realign_r;
  logic realign_nxt;
  logic retrain_r;

  logic fail_r;
  fail_reason_e reason_r;

  // Decisions of this cycle
  logic [NUM_LANES-1:0] rx_good_now;
  logic partner_ctl;
  logic [NUM_LANES-1:0] bad_map;
  logic [LANE_CNT_W-1:0] bad_count;
  logic [LANE_ID_W-1:0] bad_low;
  logic [LANE_ID_W-1:0] bad_high;
  lane_cfg_t width_cfg;
  logic in_training;
  logic lane_locked;
  logic first_lock;
  logic timeout;
  logic stall_note;
  logic retrain_go;
  logic attempt_fail;
  logic lanes_bad;
  logic map_wait;
  logic map_sent;
  logic flit_accepted;
  logic start_attempt;
  logic enter_go;
  logic flits_left;
  logic own_fail;
  fail_reason_e own_reason;
  logic any_fail;
  fail_reason_e fail_reason;

  // Sink the control word fields that the lane receiver checks
  logic unused_inputs;
  assign unused_inputs = ^{i_rx_ctl.crc, i_rx_ctl.lane};

  assign retrain_go = i_retrain_go;
  assign attempt_fail = i_attempt_fail;

  // Ignore the receive lanes from a timeout in the flit layer until their realign, and in
  // the realign cycle, because they still show the previous attempt
  assign train_draining = state_r == LS_TRAIN && drain_r != '0;
  assign rx_stale = realign_r || train_draining;
  assign rx_good_now = rx_stale ? '0 : i_rx_lane_ok & i_rx_locked;
  assign partner_ctl = i_rx_ctl_valid && i_rx_ctl.state <= TS_GO;
  assign in_training = state_r inside {LS_TRAIN, LS_MAP, LS_CONFIG, LS_READY, LS_GO, LS_RETRAIN};
  assign lanes_bad = state_r == LS_MAP && partner_ctl && i_rx_ctl.state >= TS_MAP
      && bad_count > LANE_CNT_W'(2);

  // Wait for the end of a MAP block whose marker left after the bad lanes were met
  assign map_wait = (lanes_bad && !session_r) || map_retry_r;
  assign map_sent = map_armed_r && i_tx_block_end;

  // Take the session on the first accepted DATA flit, which moves the expected number
  assign flit_accepted = i_rx_next_seq != next_seq_r;

  assign lane_locked = |i_rx_locked && !rx_stale;
  assign first_lock = state_r == LS_TRAIN && lane_locked && !locked_seen_r;

  // Apply the width rule to lanes missing on either side
  always_comb begin
    bad_map   = ~(rx_good_r & i_rx_ctl.rx_good);
    bad_count = '0;
    bad_low   = '0;
    bad_high  = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (bad_map[l]) begin
        bad_low = LANE_ID_W'(l);
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (bad_map[l]) begin
        bad_count = bad_count + 1'b1;
        bad_high  = LANE_ID_W'(l);
      end
    end
    width_cfg = '0;
    width_cfg.skip_valid = 1'b1;
    case (bad_count)
      LANE_CNT_W'(0): width_cfg.skip_lane = LANE_ID_W'(NUM_LANES - 1);
      LANE_CNT_W'(1): width_cfg.skip_lane = bad_low;
      default: begin
        width_cfg.skip_lane = bad_high;
        width_cfg.x4 = 1'b1;
        width_cfg.x4_upper = bad_low < LANE_ID_W'(NUM_LOGICAL_LANES / 2);
      end
    endcase
  end

  // Time out a training attempt. A port without a session notes the first timeout of an
  // attempt that locked a lane.
  assign timeout = in_training && i_train_timeout != '0 && attempt_r >= i_train_timeout;
  assign stall_note = timeout && !session_r && locked_seen_r && !stall_noted_r && !map_wait;

  // Detect own fail-stop causes
  always_comb begin
    own_fail   = 1'b0;
    own_reason = FS_NONE;
    if (lanes_bad && session_r) begin
      own_fail   = 1'b1;
      own_reason = FS_LANES;
    end else if (state_r == LS_CONFIG && partner_ctl && i_rx_ctl.state >= TS_CONFIG
                 && session_r && !i_rx_ctl.resume) begin
      own_fail   = 1'b1;
      own_reason = FS_SESSION;
    end else if (attempt_fail) begin
      own_fail   = 1'b1;
      own_reason = timeout ? FS_TRAIN_TIMEOUT : FS_RETRAINS;
    end
  end

  always_comb begin
    any_fail = 1'b1;
    if (own_fail) begin
      fail_reason = own_reason;
    end else if (i_frx_fail) begin
      fail_reason = fail_reason_e'(i_frx_fail_reason);
    end else if (i_ftx_fail) begin
      fail_reason = fail_reason_e'(i_ftx_fail_reason);
    end else if (i_msg_fail) begin
      fail_reason = fail_reason_e'(i_msg_fail_reason);
    end else begin
      any_fail = 1'b0;
      fail_reason = FS_NONE;
    end
  end

  // Step the link state
  always_comb begin
    state_nxt = state_r;
    start_attempt = 1'b0;
    enter_go = 1'b0;
    if (fail_r || any_fail) begin
      state_nxt = LS_FAILED;
    end else if (!i_enable || disable_drain_r) begin
      state_nxt = LS_DISABLED;
    end else if (timeout) begin
      start_attempt = 1'b1;
    end else begin
      case (state_r)
        LS_RESET, LS_DISABLED: start_attempt = 1'b1;
        LS_TRAIN: begin
          if (rx_good_now == ALL_LANES || blocks_r >= BLOCK_CNT_W'(TRAIN_BLOCKS)) begin
            state_nxt = LS_MAP;
          end
        end
        LS_MAP: begin
          if (lanes_bad || map_retry_r) begin
            start_attempt = map_sent;
          end else if (partner_ctl && i_rx_ctl.state >= TS_MAP) begin
            state_nxt = LS_CONFIG;
          end
        end
        LS_CONFIG: begin
          if (partner_ctl && i_rx_ctl.state >= TS_CONFIG) begin
            state_nxt = LS_READY;
          end
        end
        LS_READY: begin
          if (partner_ctl && i_rx_ctl.state >= TS_READY) begin
            state_nxt = LS_GO;
            enter_go  = 1'b1;
          end
        end
        LS_GO: begin
          if ((rx_started_r || i_rx_flit_start) && (tx_started_r || i_tx_flit_start)) begin
            state_nxt = LS_ACTIVE;
          end
        end
        LS_ACTIVE: begin
          if (retrain_go) begin
            state_nxt = LS_RETRAIN;
          end
        end
        LS_RETRAIN: begin
          if (i_tx_block_end) begin
            start_attempt = 1'b1;
          end
        end
        default: state_nxt = LS_FAILED;
      endcase
    end
    if (start_attempt) begin
      state_nxt = LS_TRAIN;
    end
  end

  // Run the flit layer from GO until the next attempt enters TRAIN
  always_comb begin
    link_active_nxt = link_active_r;
    if (enter_go) begin
      link_active_nxt = 1'b1;
    end else if (state_nxt inside {LS_FAILED, LS_DISABLED, LS_TRAIN}) begin
      link_active_nxt = 1'b0;
    end
  end

  // Feed the lane beats until it has left its flit, which a block end in training mode
  // shows. A timeout in GO or RETRAIN enters TRAIN at once, and the lane waits for the
  // rest of its flit before it sends a block.
  assign flits_left = o_lane_mode == LM_TRAIN && i_tx_block_end;

  always_comb begin
    tx_active_nxt = tx_active_r;
    if (enter_go) begin
      tx_active_nxt = 1'b1;
    end else if (state_nxt inside {LS_FAILED, LS_DISABLED} || flits_left) begin
      tx_active_nxt = 1'b0;
    end
  end

  // Let the receive pipeline empty after a retrain, the clear of ENABLE or a timeout of the
  // flit layer, so that the beats of a flit that reached the pins first still reach the
  // flit layer. The count leaves out the state decision to keep it off that path. A clear
  // during the drain of a timeout starts the count again, as a clear in GO does.
  always_comb begin
    drain_nxt = '0;
    if (retrain_go || (timeout && link_active_r) || (!i_enable && (link_active_r || train_draining))) begin
      drain_nxt = DRAIN_W'(DRAIN_CYCLES);
    end else if (drain_r != '0 && state_r inside {LS_DISABLED, LS_RETRAIN, LS_TRAIN}) begin
      drain_nxt = drain_r - 1'b1;
    end
  end

  assign disable_drain = state_nxt == LS_DISABLED && drain_nxt != '0;
  assign train_drain = state_nxt == LS_TRAIN && drain_nxt != '0;

  // Realign the receive lanes at the end of a drain, and at the start of an attempt unless
  // a drain runs. The receive lanes stay in flit mode until then.
  assign drain_end = drain_r == DRAIN_W'(1) && state_r inside {LS_RETRAIN, LS_TRAIN};
  assign realign_nxt = (start_attempt || drain_end) && drain_nxt == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LS_RESET;
      attempt_r <= '0;
      blocks_r <= '0;
      locked_seen_r <= 1'b0;
      map_armed_r <= 1'b0;
      map_retry_r <= 1'b0;
      next_seq_r <= '0;
      stall_noted_r <= 1'b0;
      train_attempt_r <= 1'b0;
      rx_good_r <= '0;
      bad_r <= '0;
      lane_cfg_r <= '0;
      map_set_r <= 1'b0;
      session_r <= 1'b0;
      partner_resume_r <= 1'b0;
      partner_seq_r <= '0;
      partner_credit_a_r <= '0;
      partner_credit_b_r <= '0;
      partner_credit_c_r <= '0;
      rx_started_r <= 1'b0;
      tx_started_r <= 1'b0;
      link_active_r <= 1'b0;
      tx_active_r <= 1'b0;
      rx_active_r <= 1'b0;
      drain_r <= '0;
      disable_drain_r <= 1'b0;
      tx_mute_r <= 1'b0;
      fresh_r <= 1'b0;
      resume_valid_r <= 1'b0;
      realign_r <= 1'b0;
      retrain_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      fresh_r <= enter_go && !session_r;
      resume_valid_r <= enter_go && session_r;
      realign_r <= realign_nxt;
      retrain_r <= retrain_go && !attempt_fail;
      train_attempt_r <= start_attempt;
      if (stall_note) begin
        stall_noted_r <= 1'b1;
      end

      // Time the attempt from its start and again from its first lock
      if (start_attempt || retrain_go || first_lock) begin
        attempt_r <= '0;
      end else if (in_training && attempt_r != '1) begin
        attempt_r <= attempt_r + 1'b1;
      end
      if (start_attempt) begin
        locked_seen_r <= 1'b0;
      end else if (first_lock) begin
        locked_seen_r <= 1'b1;
      end

      // Hold a failed MAP until the partner has had a whole MAP block, so that it learns
      // of the bad lanes too and does not wait in MAP for a word that never comes. The
      // next marker leaves after a block end, so a block end at or after the event arms.
      if (start_attempt) begin
        map_armed_r <= 1'b0;
        map_retry_r <= 1'b0;
      end else begin
        if (state_r == LS_MAP && map_wait && i_tx_block_end) begin
          map_armed_r <= 1'b1;
        end
        if (lanes_bad && !session_r) begin
          map_retry_r <= 1'b1;
        end
      end

      // Count blocks received on a locked lane, one per valid control word. Gaps and a
      // stalled receiver bring no word, so they pause the count.
      if (start_attempt) begin
        blocks_r <= '0;
      end else if (state_r == LS_TRAIN && i_rx_ctl_valid && !rx_stale && blocks_r != '1) begin
        blocks_r <= blocks_r + 1'b1;
      end

      // Freeze the lane map
      if (state_r == LS_TRAIN && state_nxt == LS_MAP) begin
        rx_good_r <= rx_good_now;
      end
      if (state_r == LS_MAP && partner_ctl && i_rx_ctl.state >= TS_MAP && !map_retry_r) begin
        bad_r <= bad_map;
      end
      if (state_r == LS_MAP && state_nxt == LS_CONFIG) begin
        lane_cfg_r <= width_cfg;
      end

      // Note that this attempt has set its lane map, because lane_cfg_r stays in PORT_STATUS
      // after its attempt ends
      if (start_attempt) begin
        map_set_r <= 1'b0;
      end else if (state_r == LS_MAP && state_nxt == LS_CONFIG) begin
        map_set_r <= 1'b1;
      end

      // Keep the partner's session values
      if (state_r == LS_CONFIG && state_nxt == LS_READY) begin
        partner_resume_r <= i_rx_ctl.resume;
        partner_seq_r <= i_rx_ctl.next_seq;
        partner_credit_a_r <= i_rx_ctl.credit_a;
        partner_credit_b_r <= i_rx_ctl.credit_b;
        partner_credit_c_r <= cred_t'(i_rx_ctl.credit_c) + 1'b1;
      end

      // Note the flit streams started
      if (start_attempt) begin
        rx_started_r <= 1'b0;
        tx_started_r <= 1'b0;
      end else begin
        if (i_rx_flit_start && state_r == LS_GO) begin
          rx_started_r <= 1'b1;
        end
        if (i_tx_flit_start && state_r == LS_GO) begin
          tx_started_r <= 1'b1;
        end
      end
      // Take the session with the first accepted DATA flit, which may carry a request
      next_seq_r <= i_rx_next_seq;
      if (flit_accepted) begin
        session_r <= 1'b1;
      end

      // Register the flit layer controls
      link_active_r <= link_active_nxt;
      tx_active_r <= tx_active_nxt;
      rx_active_r <= link_active_nxt || disable_drain || train_drain;
      drain_r <= drain_nxt;
      disable_drain_r <= disable_drain;

      // Mute the lane words sent in flit mode during the drain
      tx_mute_r <= disable_drain_r;
    end
  end

  // Hold fail-stop until reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r   <= 1'b0;
      reason_r <= FS_NONE;
    end else if (!fail_r && any_fail) begin
      fail_r   <= 1'b1;
      reason_r <= fail_reason;
    end
  end

  // Hand the monitors and records their view
  assign o_active = state_r == LS_ACTIVE;
  assign o_session = session_r;
  assign o_timeout = timeout;
  assign o_map_heard = state_r == LS_MAP && partner_ctl && i_rx_ctl.state >= TS_MAP && !map_retry_r;
  assign o_bad_map = bad_map;
  assign o_stall_note = stall_note;
  assign o_fail_new = !fail_r && any_fail;
  assign o_reason = reason_r;
  assign o_bad_lanes = bad_r;

  // Drive the lane control
  always_comb begin
    o_tx_ctl = '0;
    o_tx_ctl.rx_good = state_r == LS_TRAIN ? rx_good_now : rx_good_r;
    o_tx_ctl.resume = session_r;
    o_tx_ctl.next_seq = i_rx_next_seq;
    o_tx_ctl.credit_a = cred_t'(RDREQ_CREDITS);
    o_tx_ctl.credit_b = cred_t'(WRREQ_CREDITS);
    o_tx_ctl.credit_c = 7'(SNOOP_CREDITS - 1);
    case (state_r)
      LS_MAP: o_tx_ctl.state = TS_MAP;
      LS_CONFIG: o_tx_ctl.state = TS_CONFIG;
      LS_READY, LS_GO: o_tx_ctl.state = TS_READY;
      default: o_tx_ctl.state = TS_TRAIN;
    endcase
  end

  always_comb begin
    case (state_r)
      LS_TRAIN, LS_MAP, LS_CONFIG, LS_READY, LS_RETRAIN: o_lane_mode = LM_TRAIN;
      LS_GO, LS_ACTIVE: o_lane_mode = LM_FLITS;
      // Keep the receive lanes in flit mode while the pipeline drains
      LS_DISABLED: o_lane_mode = disable_drain_r ? LM_FLITS : LM_OFF;
      default: o_lane_mode = LM_OFF;
    endcase
  end

  assign o_lane_cfg = lane_cfg_r;
  assign o_lane_map_set = map_set_r;
  assign o_rx_realign = realign_r;

  // Drive the flit layer
  assign o_link_active = link_active_r;
  assign o_tx_active = tx_active_r;
  assign o_rx_active = rx_active_r;
  assign o_tx_mute = tx_mute_r;
  assign o_link_fresh = fresh_r;
  assign o_resume_valid = resume_valid_r;
  assign o_resume_seq = partner_seq_r;
  assign o_partner_credit_a = partner_credit_a_r;
  assign o_partner_credit_b = partner_credit_b_r;
  assign o_partner_credit_c = partner_credit_c_r;


  // Report status
  assign o_fail_stop = fail_r;
  assign o_retrain = retrain_r;
  assign o_train_attempt = train_attempt_r;

  always_comb begin
    o_status = '0;
    o_status.state = state_r;
    o_status.reason = reason_r;
    o_status.lanes = lane_cfg_r;
    o_status.bad_lanes = bad_r;
    o_status.session = session_r;
    o_status.snoop_limit = partner_credit_c_r;
  end

  // Assertions
  a_fail_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_r |=> fail_r && state_r == LS_FAILED);
  a_failed_is_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fail_r |-> o_lane_mode == LM_OFF && !o_link_active);
  a_session_needs_partner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enter_go && session_r |-> partner_resume_r);
  a_fresh_or_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_link_fresh && o_resume_valid));
  a_active_after_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != LS_ACTIVE && state_nxt == LS_ACTIVE |-> state_r == LS_GO);
  a_sessionless_never_times_out_to_fail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      own_fail && own_reason inside {FS_TRAIN_TIMEOUT, FS_LANES} |-> session_r);
  a_train_exit_after_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == LS_TRAIN && state_nxt == LS_MAP |-> locked_seen_r);
  a_fail_beats_disable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_fail |-> state_nxt == LS_FAILED);
  a_attempt_enters_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_attempt |-> state_nxt == LS_TRAIN);
  a_attempt_counted_in_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_train_attempt |-> state_r == LS_TRAIN);
  a_map_retry_waits_for_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == LS_MAP && state_nxt == LS_TRAIN && !timeout |-> map_sent && map_armed_r);
  a_map_armed_by_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) map_armed_r |-> map_retry_r);
  a_no_record_for_map_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_note |-> !map_retry_r);
  a_frozen_good_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {LS_MAP, LS_CONFIG, LS_READY, LS_GO} |-> o_tx_ctl.rx_good == rx_good_r);
  a_frozen_good_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {LS_CONFIG, LS_READY, LS_GO} |-> $stable(
      rx_good_r
  ));
  a_train_blocks_received :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blocks_r != $past(
      blocks_r
  ) && !$past(
      start_attempt
  ) |-> $past(
      i_rx_ctl_valid
  ));
  a_session_by_accepted_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      session_r
  ) |-> $past(
      flit_accepted
  ));
  a_map_retry_sessionless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) map_retry_r |-> !session_r);
  a_one_stall_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_noted_r |-> !stall_note);
  a_tx_stops_after_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_active_r && !tx_active_nxt |-> state_nxt inside {LS_FAILED, LS_DISABLED} || flits_left);
  a_tx_covers_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_active_r |-> tx_active_r);
  a_disable_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != LS_DISABLED && state_nxt == LS_DISABLED && (link_active_r || train_draining)
      |=> (fail_r || (o_rx_active && o_lane_mode == LM_FLITS)) [* DRAIN_CYCLES]);
  a_drain_muted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == LS_DISABLED && o_lane_mode != LM_OFF |=> o_tx_mute);
  a_off_before_attempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == LS_DISABLED && start_attempt |-> o_lane_mode == LM_OFF);
  a_disabled_still_fails :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == LS_DISABLED && (i_frx_fail || i_msg_fail) |=> state_r == LS_FAILED);
  a_retrain_realigns_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retrain_go |=> !o_rx_realign [* DRAIN_CYCLES]);
  a_no_realign_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_realign |-> drain_r == '0);
  a_timeout_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      timeout && link_active_r && state_nxt == LS_TRAIN
      |=> (fail_r || (o_rx_active && !o_rx_realign)) [* DRAIN_CYCLES]);
  a_drain_realigns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == LS_TRAIN && drain_r == DRAIN_W'(1) && state_nxt == LS_TRAIN |=> o_rx_realign);
  a_drain_keeps_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rx_active && !o_link_active |-> o_lane_mode != LM_OFF && !o_rx_realign);
  a_drain_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_r != '0 |-> state_r inside {LS_DISABLED, LS_RETRAIN, LS_TRAIN, LS_FAILED});
  a_stale_lanes_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_stale |-> !first_lock && !(state_r == LS_TRAIN && state_nxt == LS_MAP));
  a_map_set_after_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {LS_RESET, LS_TRAIN, LS_MAP} |-> !map_set_r);
  a_map_set_before_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {LS_CONFIG, LS_READY, LS_GO, LS_ACTIVE, LS_RETRAIN} |-> map_set_r);
  a_width_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == LS_CONFIG |-> lane_cfg_r.x4 == ($countones(
      bad_r
  ) == 2));

endmodule
