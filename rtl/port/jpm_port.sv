// Host port: lanes, training, flit layer and messages

module jpm_port
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_enable,

    // PHY
    input  logic [NUM_LANES-1:0][LANE_W-1:0] i_rx_data,
    input  logic [NUM_LANES-1:0]             i_rx_valid,
    input  logic                             i_rx_phy_ready,
    output logic [NUM_LANES-1:0][LANE_W-1:0] o_tx_data,
    output logic [NUM_LANES-1:0]             o_tx_valid,
    input  logic                             i_tx_phy_ready,

    // Requests to jpm_dec
    output logic     o_req_valid,
    output ing_req_t o_req,
    input  logic     i_req_ready,

    // WDB
    input  logic     i_wdb_release_valid,
    input  wdb_idx_t i_wdb_release_slot,
    input  logic     i_wdb_rd_valid,
    input  wdb_idx_t i_wdb_rd_slot,
    input  logic     i_wdb_rd_last,
    output line_t    o_wdb_rd_data,
    output mask_t    o_wdb_rd_mask,
    output logic     o_wdb_rd_error,

    // Responses and egress
    input  logic           i_rsp_valid,
    input  rsp_t           i_rsp,
    output logic           o_rsp_ready,
    output logic           o_egr_valid,
    output logic     [1:0] o_egr_port,
    output rrb_idx_t       o_egr_slot,
    input  logic           i_egr_ready,
    input  logic           i_egr_data_valid,
    input  line_t          i_egr_data,
    input  logic           i_egr_poison,

    // Snoops and their answers, to and from jpm_coh
    output logic        o_snoop_ans_valid,
    output snoop_ans_t  o_snoop_ans,
    output logic        o_snoop_ans_pending,
    input  logic        i_snoop_valid = 1'b0,
    input  snoop_t      i_snoop = '0,
    output logic        o_snoop_ready,
    input  logic        i_snoop_drop_valid = 1'b0,
    input  snoop_slot_t i_snoop_drop_slot = '0,
    input  logic        i_coh_fail = 1'b0,
    input  logic [3:0]  i_coh_reason = '0,
    output logic        o_flit_running,
    output logic        o_snoop_credit_full,
    output logic        o_snoop_data_held,

    // Status
    output logic                                           o_fail_stop,
    output logic         [NUM_LANES-1:0][PRBS_COUNT_W-1:0] o_prbs_count,
    output link_status_t                                   o_status,
    output port_events_t                                   o_events,
    output logic                                           o_err_valid,
    output err_rec_t                                       o_err,
    output logic                                           o_sram_sec,
    output logic                                           o_ingress_sec,
    output cred_t                                          o_credit_room
);

  // Lane and training
  logic [1:0] lane_mode;
  train_ctl_t tx_ctl;
  lane_cfg_t lane_cfg;
  logic lane_map_set;
  logic rx_realign;
  logic [NUM_LANES-1:0] rx_locked;
  logic [NUM_LANES-1:0] rx_lane_ok;
  logic rx_ctl_valid;
  train_ctl_t rx_ctl;
  logic tx_block_end;
  logic rx_flit_start;
  logic tx_flit_start;
  logic [NUM_LANES-1:0] prbs_error;

  // Beats
  logic [BEAT_W-1:0] rx_beat;
  logic rx_beat_valid;
  logic rx_beat_sof;
  logic [BEAT_W-1:0] tx_beat;
  logic tx_beat_valid;
  logic tx_beat_sof;
  logic tx_beat_ready;
  logic [NUM_LANES-1:0] lane_tx_valid;

  // Link state
  logic link_active;
  logic tx_active;
  logic rx_active;
  logic tx_mute;
  logic link_fresh;
  logic resume_valid;
  seq_t resume_seq;
  cred_t partner_credit_a;
  cred_t partner_credit_b;
  cred_t partner_credit_c;
  seq_t rx_next_seq;
  logic flit_error;
  logic crc1_run;
  logic fail_stop;

  // Flit layer
  logic rx_flit_valid;
  flit_body_t rx_flit;
  logic hdr_valid;
  cred_t hdr_credit_a;
  cred_t hdr_credit_b;
  cred_t hdr_credit_c;
  logic ack_valid;
  seq_t ack_seq;
  logic [1:0] ack_status;
  seq_t ack_send_seq;
  logic [1:0] ack_send_status;
  logic ack_sent;
  logic tx_flit_valid;
  flit_body_t tx_flit;
  logic tx_flit_ready;
  cred_t credit_a;
  cred_t credit_b;
  cred_t credit_c;

  // Fail-stop requests
  logic frx_fail;
  logic [3:0] frx_fail_reason;
  logic ftx_fail;
  logic [3:0] ftx_fail_reason;
  logic msg_fail;
  logic [3:0] msg_fail_reason;
  port_events_t frx_events;
  port_events_t ftx_events;
  logic retrain;
  logic train_attempt;

  jpm_lane u_lane (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rx_data      (i_rx_data),
      .i_rx_valid     (i_rx_valid),
      .i_rx_phy_ready (i_rx_phy_ready),
      .o_tx_data      (o_tx_data),
      .o_tx_valid     (lane_tx_valid),
      .i_tx_phy_ready (i_tx_phy_ready),
      .i_mode         (lane_mode),
      .i_tx_ctl       (tx_ctl),
      .i_lane_cfg     (lane_cfg),
      .i_lane_map_set (lane_map_set),
      .i_rx_realign   (rx_realign),
      .o_rx_locked    (rx_locked),
      .o_rx_lane_ok   (rx_lane_ok),
      .o_rx_ctl_valid (rx_ctl_valid),
      .o_rx_ctl       (rx_ctl),
      .o_tx_block_end (tx_block_end),
      .o_rx_flit_start(rx_flit_start),
      .o_tx_flit_start(tx_flit_start),
      .o_prbs_error   (prbs_error),
      .o_prbs_count   (o_prbs_count),
      .o_rx_beat      (rx_beat),
      .o_rx_beat_valid(rx_beat_valid),
      .o_rx_beat_sof  (rx_beat_sof),
      .i_tx_beat      (tx_beat),
      .i_tx_beat_valid(tx_beat_valid),
      .i_tx_beat_sof  (tx_beat_sof),
      .o_tx_beat_ready(tx_beat_ready)
  );

  jpm_ltsm u_ltsm (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_enable          (i_enable),
      .o_lane_mode       (lane_mode),
      .o_tx_ctl          (tx_ctl),
      .o_lane_cfg        (lane_cfg),
      .o_lane_map_set    (lane_map_set),
      .o_rx_realign      (rx_realign),
      .i_rx_locked       (rx_locked),
      .i_rx_lane_ok      (rx_lane_ok),
      .i_rx_ctl_valid    (rx_ctl_valid),
      .i_rx_ctl          (rx_ctl),
      .i_tx_block_end    (tx_block_end),
      .i_rx_flit_start   (rx_flit_start),
      .i_tx_flit_start   (tx_flit_start),
      .o_link_active     (link_active),
      .o_tx_active       (tx_active),
      .o_rx_active       (rx_active),
      .o_tx_mute         (tx_mute),
      .o_link_fresh      (link_fresh),
      .o_resume_valid    (resume_valid),
      .o_resume_seq      (resume_seq),
      .o_partner_credit_a(partner_credit_a),
      .o_partner_credit_b(partner_credit_b),
      .o_partner_credit_c(partner_credit_c),
      .i_rx_next_seq     (rx_next_seq),
      .i_flit_error      (flit_error),
      .i_crc1_run        (crc1_run),
      .i_frx_fail        (frx_fail),
      .i_frx_fail_reason (frx_fail_reason),
      .i_ftx_fail        (ftx_fail),
      .i_ftx_fail_reason (ftx_fail_reason),
      .i_msg_fail        (msg_fail),
      .i_msg_fail_reason (msg_fail_reason),
      .o_fail_stop       (fail_stop),
      .o_status          (o_status),
      .o_retrain         (retrain),
      .o_train_attempt   (train_attempt),
      .o_err_valid       (o_err_valid),
      .o_err             (o_err)
  );

  jpm_frx u_frx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_active    (rx_active),
      .i_link_fresh     (link_fresh),
      .i_rx_beat        (rx_beat),
      .i_rx_beat_valid  (rx_beat_valid),
      .i_rx_beat_sof    (rx_beat_sof),
      .o_flit_valid     (rx_flit_valid),
      .o_flit           (rx_flit),
      .o_hdr_valid      (hdr_valid),
      .o_hdr_credit_a   (hdr_credit_a),
      .o_hdr_credit_b   (hdr_credit_b),
      .o_hdr_credit_c   (hdr_credit_c),
      .o_ack_valid      (ack_valid),
      .o_ack_seq        (ack_seq),
      .o_ack_status     (ack_status),
      .o_ack_send_seq   (ack_send_seq),
      .o_ack_send_status(ack_send_status),
      .i_ack_sent       (ack_sent),
      .o_next_seq       (rx_next_seq),
      .o_flit_error     (flit_error),
      .o_crc1_run       (crc1_run),
      .o_fail           (frx_fail),
      .o_fail_reason    (frx_fail_reason),
      .o_events         (frx_events)
  );

  jpm_ftx u_ftx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_link_active    (tx_active),
      .i_link_fresh     (link_fresh),
      .i_resume_valid   (resume_valid),
      .i_resume_seq     (resume_seq),
      .i_flit_valid     (tx_flit_valid),
      .i_flit           (tx_flit),
      .o_flit_ready     (tx_flit_ready),
      .i_credit_a       (credit_a),
      .i_credit_b       (credit_b),
      .i_credit_c       (credit_c),
      .i_ack_valid      (ack_valid),
      .i_ack_seq        (ack_seq),
      .i_ack_status     (ack_status),
      .i_ack_send_seq   (ack_send_seq),
      .i_ack_send_status(ack_send_status),
      .o_ack_sent       (ack_sent),
      .o_tx_beat        (tx_beat),
      .o_tx_beat_valid  (tx_beat_valid),
      .o_tx_beat_sof    (tx_beat_sof),
      .i_tx_beat_ready  (tx_beat_ready),
      .o_fail           (ftx_fail),
      .o_fail_reason    (ftx_fail_reason),
      .o_events         (ftx_events)
  );

  jpm_msg u_msg (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (i_cfg),
      .i_fail_stop        (fail_stop),
      .i_link_active      (link_active),
      .i_link_fresh       (link_fresh),
      .i_partner_credit_a (partner_credit_a),
      .i_partner_credit_b (partner_credit_b),
      .i_partner_credit_c (partner_credit_c),
      .i_flit_valid       (rx_flit_valid),
      .i_flit             (rx_flit),
      .i_hdr_valid        (hdr_valid),
      .i_hdr_credit_a     (hdr_credit_a),
      .i_hdr_credit_b     (hdr_credit_b),
      .i_hdr_credit_c     (hdr_credit_c),
      .o_flit_valid       (tx_flit_valid),
      .o_flit             (tx_flit),
      .i_flit_ready       (tx_flit_ready),
      .o_credit_a         (credit_a),
      .o_credit_b         (credit_b),
      .o_credit_c         (credit_c),
      .o_req_valid        (o_req_valid),
      .o_req              (o_req),
      .i_req_ready        (i_req_ready),
      .i_wdb_release_valid(i_wdb_release_valid),
      .i_wdb_release_slot (i_wdb_release_slot),
      .i_wdb_rd_valid     (i_wdb_rd_valid),
      .i_wdb_rd_slot      (i_wdb_rd_slot),
      .i_wdb_rd_last      (i_wdb_rd_last),
      .o_wdb_rd_data      (o_wdb_rd_data),
      .o_wdb_rd_mask      (o_wdb_rd_mask),
      .o_wdb_rd_error     (o_wdb_rd_error),
      .i_rsp_valid        (i_rsp_valid),
      .i_rsp              (i_rsp),
      .o_rsp_ready        (o_rsp_ready),
      .o_egr_valid        (o_egr_valid),
      .o_egr_port         (o_egr_port),
      .o_egr_slot         (o_egr_slot),
      .i_egr_ready        (i_egr_ready),
      .i_egr_data_valid   (i_egr_data_valid),
      .i_egr_data         (i_egr_data),
      .i_egr_poison       (i_egr_poison),
      .o_snoop_ans_valid  (o_snoop_ans_valid),
      .o_snoop_ans        (o_snoop_ans),
      .o_snoop_ans_pending(o_snoop_ans_pending),
      .i_snoop_valid      (i_snoop_valid),
      .i_snoop            (i_snoop),
      .o_snoop_ready      (o_snoop_ready),
      .i_snoop_drop_valid (i_snoop_drop_valid),
      .i_snoop_drop_slot  (i_snoop_drop_slot),
      .i_coh_fail         (i_coh_fail),
      .i_coh_reason       (i_coh_reason),
      .o_fail             (msg_fail),
      .o_fail_reason      (msg_fail_reason),
      .o_sram_sec         (o_sram_sec),
      .o_ingress_sec      (o_ingress_sec),
      .o_credit_room      (o_credit_room),
      .o_flit_running     (o_flit_running),
      .o_snoop_credit_full(o_snoop_credit_full),
      .o_snoop_data_held  (o_snoop_data_held)
  );

  logic fail_stop_r;

  // Remember the fail-stop level to count it once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_stop_r <= 1'b0;
    end else begin
      fail_stop_r <= fail_stop;
    end
  end

  // Merge events of the flit layer
  always_comb begin
    o_events = frx_events | ftx_events;
    o_events.retrain = retrain;
    o_events.train_attempt = train_attempt;
    o_events.fail_stop = fail_stop && !fail_stop_r;
  end

  assign o_fail_stop = fail_stop;

  // Send nothing while the receive lanes drain after the clear of ENABLE
  assign o_tx_valid = lane_tx_valid & ~{NUM_LANES{tx_mute}};

  // Assertions
`ifndef SYNTHESIS
  logic [1:0] tx_beats_r;

  // Count the beats the lane has taken of the flit in progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || lane_mode == jpm_lane_pkg::LM_OFF) begin
      tx_beats_r <= '0;
    end else if (tx_beat_valid && tx_beat_ready) begin
      tx_beats_r <= tx_beats_r + 1'b1;
    end
  end

  a_flit_whole_before_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $fell(tx_active) |-> tx_beats_r == '0 || o_status.state inside {LS_DISABLED, LS_FAILED});
  a_flits_start_on_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(tx_active) |-> tx_beats_r == '0);
  a_rx_runs_with_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_active && !link_active |-> lane_mode != jpm_lane_pkg::LM_OFF && !rx_realign);
  a_stopped_port_holds_no_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_mode == jpm_lane_pkg::LM_OFF |=> o_tx_valid == '0);
  a_beats_reach_frx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_beat_valid && lane_mode == jpm_lane_pkg::LM_FLITS |-> rx_active);
`endif

endmodule
