// Link training and status

module jpm_ltsm
  import jpm_pkg::*;
  import jpm_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_enable,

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
    input  logic  i_flit_error,
    input  logic  i_crc1_run,

    // Fail-stop requests
    input logic       i_frx_fail,
    input logic [3:0] i_frx_fail_reason,
    input logic       i_ftx_fail,
    input logic [3:0] i_ftx_fail_reason,
    input logic       i_msg_fail,
    input logic [3:0] i_msg_fail_reason,

    output logic         o_fail_stop,
    output link_status_t o_status,
    output logic         o_retrain,
    output logic         o_train_attempt,
    output logic         o_err_valid,
    output err_rec_t     o_err
);

  // Sink fields that other units read
  logic unused_inputs;
  assign unused_inputs = ^{
    i_cfg.arb_weight,
    i_cfg.trk_timeout,
    i_cfg.starve_limit,
    i_cfg.replay_timeout,
    i_cfg.scrub_enable,
    i_cfg.scrub_interval,
    i_cfg.port_enable,
    i_cfg.snoop_timeout
  };

  // Views shared by the state machine, monitors and records
  logic active;
  logic session;
  logic timeout;
  logic retrain_go;
  logic retrain_event;
  logic attempt_fail;
  logic err_over_now;
  logic map_heard;
  logic [NUM_LANES-1:0] bad_map;
  logic stall_note;
  logic fail_new;
  fail_reason_e reason;
  logic [NUM_LANES-1:0] bad_lanes;

  // Training state machine
  jpm_ltsm_train u_train (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (i_enable),
      .i_train_timeout   (i_cfg.train_timeout),
      .o_lane_mode       (o_lane_mode),
      .o_tx_ctl          (o_tx_ctl),
      .o_lane_cfg        (o_lane_cfg),
      .o_lane_map_set    (o_lane_map_set),
      .o_rx_realign      (o_rx_realign),
      .i_rx_locked       (i_rx_locked),
      .i_rx_lane_ok      (i_rx_lane_ok),
      .i_rx_ctl_valid    (i_rx_ctl_valid),
      .i_rx_ctl          (i_rx_ctl),
      .i_tx_block_end    (i_tx_block_end),
      .i_rx_flit_start   (i_rx_flit_start),
      .i_tx_flit_start   (i_tx_flit_start),
      .o_link_active     (o_link_active),
      .o_tx_active       (o_tx_active),
      .o_rx_active       (o_rx_active),
      .o_tx_mute         (o_tx_mute),
      .o_link_fresh      (o_link_fresh),
      .o_resume_valid    (o_resume_valid),
      .o_resume_seq      (o_resume_seq),
      .o_partner_credit_a(o_partner_credit_a),
      .o_partner_credit_b(o_partner_credit_b),
      .o_partner_credit_c(o_partner_credit_c),
      .i_rx_next_seq     (i_rx_next_seq),
      .i_frx_fail        (i_frx_fail),
      .i_frx_fail_reason (i_frx_fail_reason),
      .i_ftx_fail        (i_ftx_fail),
      .i_ftx_fail_reason (i_ftx_fail_reason),
      .i_msg_fail        (i_msg_fail),
      .i_msg_fail_reason (i_msg_fail_reason),
      .o_active          (active),
      .o_session         (session),
      .o_timeout         (timeout),
      .i_retrain_go      (retrain_go),
      .i_attempt_fail    (attempt_fail),
      .o_map_heard       (map_heard),
      .o_bad_map         (bad_map),
      .o_stall_note      (stall_note),
      .o_fail_new        (fail_new),
      .o_reason          (reason),
      .o_bad_lanes       (bad_lanes),
      .o_fail_stop       (o_fail_stop),
      .o_status          (o_status),
      .o_retrain         (o_retrain),
      .o_train_attempt   (o_train_attempt)
  );

  // Error and retrain monitors
  jpm_ltsm_monitor u_monitor (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_bucket_leak    (i_cfg.bucket_leak),
      .i_bucket_thresh  (i_cfg.bucket_thresh),
      .i_retrain_leak   (i_cfg.retrain_leak),
      .i_retrain_thresh (i_cfg.retrain_thresh),
      .i_silence_timeout(i_cfg.silence_timeout),
      .i_active         (active),
      .i_session        (session),
      .i_timeout        (timeout),
      .i_flit_error     (i_flit_error),
      .i_crc1_run       (i_crc1_run),
      .i_rx_flit_start  (i_rx_flit_start),
      .o_retrain_go     (retrain_go),
      .o_retrain_event  (retrain_event),
      .o_attempt_fail   (attempt_fail),
      .o_err_over_now   (err_over_now)
  );

  // Error records
  jpm_ltsm_record u_record (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_map_heard    (map_heard),
      .i_bad_map      (bad_map),
      .i_session      (session),
      .i_retrain_event(retrain_event),
      .i_attempt_fail (attempt_fail),
      .i_stall_note   (stall_note),
      .i_timeout      (timeout),
      .i_err_over_now (err_over_now),
      .i_crc1_run     (i_crc1_run),
      .i_fail_new     (fail_new),
      .i_reason       (reason),
      .i_bad_lanes    (bad_lanes),
      .o_err_valid    (o_err_valid),
      .o_err          (o_err)
  );

endmodule
