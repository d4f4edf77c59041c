// Flit receive

module jpm_frx
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_active,
    input logic i_link_fresh,

    // Beats from jpm_lane
    input logic [BEAT_W-1:0] i_rx_beat,
    input logic              i_rx_beat_valid,
    input logic              i_rx_beat_sof,

    // Released DATA flits to jpm_msg
    output logic       o_flit_valid,
    output flit_body_t o_flit,

    // Header fields of every flit whose CRC1 passed
    output logic  o_hdr_valid,
    output cred_t o_hdr_credit_a,
    output cred_t o_hdr_credit_b,

    // Acks received, to jpm_ftx
    output logic  o_ack_valid,
    output seq_t  o_ack_seq,
    output logic [1:0] o_ack_status,

    // Ack to send, to jpm_ftx
    output seq_t       o_ack_send_seq,
    output logic [1:0] o_ack_send_status,
    input  logic       i_ack_sent,

    // Status
    output seq_t         o_next_seq,
    output logic         o_flit_error,
    output logic         o_crc1_run,
    output logic         o_fail,
    output logic [3:0]   o_fail_reason,
    output port_events_t o_events
);

endmodule
