// Patrol scrub, write-back and zero-fill

module jpm_scrub
  import jpm_pkg::*;
#(
    parameter int EXTENT_LOG2 = 28,
    parameter int DEVICE_LOG2 = 39
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Zero-fill commands from jpm_dec
    input  logic     i_zero_valid,
    input  ext_idx_t i_zero_ext,
    output logic     o_zero_ready,
    output logic     o_zero_done_valid,
    output ext_idx_t o_zero_done_ext,

    // Owner lookup in jpm_dec, one cycle
    output ext_idx_t o_own_ext,
    input  owner_t   i_own,

    // Requests to the memory managers
    output logic       [NUM_AXI-1:0] o_scr_valid,
    output scrub_req_t [NUM_AXI-1:0] o_scr_req,
    input  logic       [NUM_AXI-1:0] i_scr_ready,
    input  logic       [NUM_AXI-1:0] i_scr_rsp_valid,
    input  scrub_rsp_t [NUM_AXI-1:0] i_scr_rsp,

    // Corrected host reads
    input logic   [NUM_AXI-1:0] i_wb_valid,
    input dline_t [NUM_AXI-1:0] i_wb_dline,

    // Write-backs on internal trackers
    output logic                 o_wb_valid,
    output dline_t               o_wb_dline,
    input  logic                 i_wb_ready,
    input  logic [INT_TRK-1:0]   i_int_busy,
    input  dline_t [INT_TRK-1:0] i_int_dline,

    output logic [31:0] o_patrol_count,
    output logic [31:0] o_writeback_count,
    output logic [31:0] o_drop_count,
    output logic        o_err_valid,
    output err_rec_t    o_err
);

endmodule
