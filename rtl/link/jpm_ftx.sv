// Flit transmit and replay

module jpm_ftx
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_link_active,
    input logic i_link_fresh,
    input logic i_resume_valid,
    input seq_t i_resume_seq,

    // Flit bodies from jpm_msg
    input  logic       i_flit_valid,
    input  flit_body_t i_flit,
    output logic       o_flit_ready,
    input  cred_t      i_credit_a,
    input  cred_t      i_credit_b,

    // Acks received, from jpm_frx
    input logic       i_ack_valid,
    input seq_t       i_ack_seq,
    input logic [1:0] i_ack_status,

    // Ack to send, from jpm_frx
    input  seq_t       i_ack_send_seq,
    input  logic [1:0] i_ack_send_status,
    output logic       o_ack_sent,

    // Beats to jpm_lane
    output logic [BEAT_W-1:0] o_tx_beat,
    output logic              o_tx_beat_valid,
    output logic              o_tx_beat_sof,
    input  logic              i_tx_beat_ready,

    output logic         o_fail,
    output port_events_t o_events
);

endmodule
