// Lanes, training and flit layer of one link end

module tb_lane_side
  import jpm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // PHY
    input  logic [NUM_LANES-1:0][LANE_W-1:0] i_rx_data,
    input  logic [NUM_LANES-1:0]             i_rx_valid,
    output logic [NUM_LANES-1:0][LANE_W-1:0] o_tx_data,
    output logic [NUM_LANES-1:0]             o_tx_valid,

    // Flits
    input  logic         i_flit_valid,
    input  flit_body_t   i_flit,
    output logic         o_flit_ready,
    output logic         o_flit_valid,
    output flit_body_t   o_flit,
    output link_status_t o_status,
    output logic         o_fail_stop,
    output logic         o_retrain
);

  logic [1:0] lane_mode;
  train_ctl_t tx_ctl;
  lane_cfg_t lane_cfg;
  logic lane_map_set;
  logic rx_realign;
  logic [NUM_LANES-1:0] rx_locked;
  logic [NUM_LANES-1:0] rx_lane_ok;
  logic [NUM_LANES-1:0] prbs_error;
  logic rx_ctl_valid;
  train_ctl_t rx_ctl;
  logic tx_block_end;
  logic rx_flit_start;
  logic tx_flit_start;
  logic [BEAT_W-1:0] rx_beat;
  logic rx_beat_valid;
  logic rx_beat_sof;
  logic [BEAT_W-1:0] tx_beat;
  logic tx_beat_valid;
  logic tx_beat_sof;
  logic tx_beat_ready;
  logic link_active;
  logic link_fresh;
  logic resume_valid;
  seq_t resume_seq;
  seq_t rx_next_seq;
  cred_t partner_credit_a;
  cred_t partner_credit_b;
  logic flit_error;
  logic crc1_run;
  logic frx_fail;
  logic [3:0] frx_fail_reason;
  logic ftx_fail;
  logic [3:0] ftx_fail_reason;
  logic hdr_valid;
  cred_t hdr_credit_a;
  cred_t hdr_credit_b;
  logic ack_valid;
  seq_t ack_seq;
  logic [1:0] ack_status;
  seq_t ack_send_seq;
  logic [1:0] ack_send_status;
  logic ack_sent;
  port_events_t frx_events;
  port_events_t ftx_events;
  logic err_valid;
  err_rec_t err;

  jpm_lane u_lane (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rx_data      (i_rx_data),
      .i_rx_valid     (i_rx_valid),
      .i_rx_phy_ready (1'b1),
      .o_tx_data      (o_tx_data),
      .o_tx_valid     (o_tx_valid),
      .i_tx_phy_ready (1'b1),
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
      .o_rx_beat      (rx_beat),
      .o_rx_beat_valid(rx_beat_valid),
      .o_rx_beat_sof  (rx_beat_sof),
      .i_tx_beat      (tx_beat),
      .i_tx_beat_valid(tx_beat_valid),
      .i_tx_beat_sof  (tx_beat_sof),
      .o_tx_beat_ready(tx_beat_ready)
  );

  jpm_ltsm u_ltsm (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_enable          (1'b1),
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
      .o_link_fresh      (link_fresh),
      .o_resume_valid    (resume_valid),
      .o_resume_seq      (resume_seq),
      .o_partner_credit_a(partner_credit_a),
      .o_partner_credit_b(partner_credit_b),
      .o_partner_credit_c(),
      .i_rx_next_seq     (rx_next_seq),
      .i_flit_error      (flit_error),
      .i_crc1_run        (crc1_run),
      .i_frx_fail        (frx_fail),
      .i_frx_fail_reason (frx_fail_reason),
      .i_ftx_fail        (ftx_fail),
      .i_ftx_fail_reason (ftx_fail_reason),
      .i_msg_fail        (1'b0),
      .i_msg_fail_reason (4'd0),
      .o_fail_stop       (o_fail_stop),
      .o_status          (o_status),
      .o_retrain         (o_retrain),
      .o_train_attempt   (),
      .o_err_valid       (err_valid),
      .o_err             (err)
  );

  jpm_frx u_frx (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_link_active    (link_active),
      .i_link_fresh     (link_fresh),
      .i_rx_beat        (rx_beat),
      .i_rx_beat_valid  (rx_beat_valid),
      .i_rx_beat_sof    (rx_beat_sof),
      .o_flit_valid     (o_flit_valid),
      .o_flit           (o_flit),
      .o_hdr_valid      (hdr_valid),
      .o_hdr_credit_a   (hdr_credit_a),
      .o_hdr_credit_b   (hdr_credit_b),
      .o_hdr_credit_c   (),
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
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_link_active    (link_active),
      .i_link_fresh     (link_fresh),
      .i_resume_valid   (resume_valid),
      .i_resume_seq     (resume_seq),
      .i_flit_valid     (i_flit_valid),
      .i_flit           (i_flit),
      .o_flit_ready     (o_flit_ready),
      .i_credit_a       (8'd0),
      .i_credit_b       (8'd0),
      .i_credit_c       (8'd0),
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

endmodule
