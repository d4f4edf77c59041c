// Host address translation and extent ownership

module jpm_dec
  import jpm_pkg::*;
#(
    parameter int EXTENT_LOG2 = 28,
    parameter int DEVICE_LOG2 = 39
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests from the four jpm_msg units
    input  logic     [NUM_HOSTS-1:0] i_req_valid,
    input  ing_req_t [NUM_HOSTS-1:0] i_req,
    output logic     [NUM_HOSTS-1:0] o_req_ready,

    // Translated requests to jpm_trk
    output logic     [NUM_HOSTS-1:0] o_trk_valid,
    output trk_req_t [NUM_HOSTS-1:0] o_trk_req,
    input  logic     [NUM_HOSTS-1:0] i_trk_ready,
    input  logic     [NUM_HOSTS-1:0] i_drain_done,

    // Extent commands from jpm_csr
    input  logic       i_cmd_valid,
    input  ext_cmd_t   i_cmd,
    output logic       o_cmd_done,
    output logic [1:0] o_cmd_result,
    input  ext_idx_t   i_state_sel,
    output owner_t     o_state,
    output logic       o_init_done,

    // Zero-fill with jpm_scrub
    output logic     o_zero_valid,
    output ext_idx_t o_zero_ext,
    input  logic     i_zero_ready,
    input  logic     i_zero_done_valid,
    input  ext_idx_t i_zero_done_ext,

    // Owner lookup for jpm_scrub, one cycle
    input  ext_idx_t i_own_ext,
    output owner_t   o_own,

    output logic     [NUM_HOSTS-1:0] o_err_valid,
    output err_rec_t [NUM_HOSTS-1:0] o_err,
    output logic                     o_sram_sec
);

endmodule
