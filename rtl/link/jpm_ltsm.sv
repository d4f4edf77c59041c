// Link training and status

module jpm_ltsm
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_enable,

    // Lane control
    output logic [1:0]           o_lane_mode,
    output train_ctl_t           o_tx_ctl,
    output lane_cfg_t            o_lane_cfg,
    output logic                 o_rx_realign,
    input  logic [NUM_LANES-1:0] i_rx_locked,
    input  logic [NUM_LANES-1:0] i_rx_lane_ok,
    input  logic                 i_rx_ctl_valid,
    input  train_ctl_t           i_rx_ctl,
    input  logic                 i_tx_block_end,
    input  logic                 i_rx_flit_start,
    input  logic                 i_tx_flit_start,

    // Flit layer
    output logic  o_link_active,
    output logic  o_link_fresh,
    output logic  o_resume_valid,
    output seq_t  o_resume_seq,
    output cred_t o_partner_credit_a,
    output cred_t o_partner_credit_b,
    input  seq_t  i_rx_next_seq,
    input  logic  i_flit_error,
    input  logic  i_crc1_run,

    // Fail-stop requests
    input logic       i_frx_fail,
    input logic [3:0] i_frx_fail_reason,
    input logic       i_ftx_fail,
    input logic       i_msg_fail,
    input logic [3:0] i_msg_fail_reason,

    output logic         o_fail_stop,
    output link_status_t o_status,
    output logic         o_retrain,
    output logic         o_err_valid,
    output err_rec_t     o_err
);

endmodule
