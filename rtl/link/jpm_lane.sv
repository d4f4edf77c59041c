// Lane alignment, deskew and steering

module jpm_lane
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // PHY receive
    input logic [NUM_LANES-1:0][LANE_W-1:0] i_rx_data,
    input logic [NUM_LANES-1:0]             i_rx_valid,
    input logic                             i_rx_phy_ready,

    // PHY transmit
    output logic [NUM_LANES-1:0][LANE_W-1:0] o_tx_data,
    output logic [NUM_LANES-1:0]             o_tx_valid,
    input  logic                             i_tx_phy_ready,

    // Training control from jpm_ltsm
    input  logic [1:0]           i_mode,       // 0 off, 1 training blocks, 2 flits after GO
    input  train_ctl_t           i_tx_ctl,     // lane and crc fields filled here
    input  lane_cfg_t            i_lane_cfg,
    input  logic                 i_rx_realign,
    output logic [NUM_LANES-1:0] o_rx_locked,
    output logic [NUM_LANES-1:0] o_rx_lane_ok,
    output logic                 o_rx_ctl_valid,
    output train_ctl_t           o_rx_ctl,
    output logic                 o_tx_block_end,
    output logic                 o_rx_flit_start,
    output logic                 o_tx_flit_start,
    output logic [NUM_LANES-1:0] o_prbs_error,

    // Beats to jpm_frx
    output logic [BEAT_W-1:0] o_rx_beat,
    output logic              o_rx_beat_valid,
    output logic              o_rx_beat_sof,

    // Beats from jpm_ftx
    input  logic [BEAT_W-1:0] i_tx_beat,
    input  logic              i_tx_beat_valid,
    input  logic              i_tx_beat_sof,
    output logic              o_tx_beat_ready
);

endmodule
