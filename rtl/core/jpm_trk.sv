// Request trackers and line chains

module jpm_trk
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Requests from jpm_dec
    input  logic     [NUM_HOSTS-1:0] i_req_valid,
    input  trk_req_t [NUM_HOSTS-1:0] i_req,
    output logic     [NUM_HOSTS-1:0] o_req_ready,
    output logic     [NUM_HOSTS-1:0] o_drain_done,

    // Port containment
    input  logic [NUM_HOSTS-1:0] i_fail_stop,
    output logic [NUM_HOSTS-1:0] o_host_busy,

    // Write-backs from jpm_scrub on internal trackers
    input  logic                        i_wb_valid,
    input  dline_t                      i_wb_dline,
    output logic                        o_wb_ready,
    output logic [INT_TRK-1:0]          o_int_busy,
    output dline_t [INT_TRK-1:0]        o_int_dline,

    // Ready lists per AXI port and source
    output logic   [NUM_AXI-1:0][NUM_SRC-1:0] o_rd_valid,
    output issue_t [NUM_AXI-1:0][NUM_SRC-1:0] o_rd_head,
    input  logic   [NUM_AXI-1:0][NUM_SRC-1:0] i_rd_pop,
    output logic   [NUM_AXI-1:0][NUM_SRC-1:0] o_wr_valid,
    output issue_t [NUM_AXI-1:0][NUM_SRC-1:0] o_wr_head,
    input  logic   [NUM_AXI-1:0][NUM_SRC-1:0] i_wr_pop,

    // Memory completions
    input  logic     [NUM_AXI-1:0] i_rd_done_valid,
    input  rd_done_t [NUM_AXI-1:0] i_rd_done,
    input  logic     [NUM_AXI-1:0] i_wr_done_valid,
    input  wr_done_t [NUM_AXI-1:0] i_wr_done,
    output logic     [NUM_AXI-1:0] o_rrb_release_valid,
    output rrb_idx_t [NUM_AXI-1:0] o_rrb_release_slot,

    // Responses to the packers
    output logic [NUM_HOSTS-1:0] o_rsp_valid,
    output rsp_t [NUM_HOSTS-1:0] o_rsp,
    input  logic [NUM_HOSTS-1:0] i_rsp_ready,

    // WDB slots of error writes
    output logic     [NUM_HOSTS-1:0] o_wdb_release_valid,
    output wdb_idx_t [NUM_HOSTS-1:0] o_wdb_release_slot,

    output logic     [NUM_HOSTS-1:0] o_err_valid,
    output err_rec_t [NUM_HOSTS-1:0] o_err
);

endmodule
