// AXI4 managers, RRBs and crossbars

module jpm_mem
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // AXI4 managers
    output logic [NUM_AXI-1:0]                 o_axi_awvalid,
    input  logic [NUM_AXI-1:0]                 i_axi_awready,
    output logic [NUM_AXI-1:0][AXI_ID_W-1:0]   o_axi_awid,
    output logic [NUM_AXI-1:0][AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [NUM_AXI-1:0][7:0]            o_axi_awlen,
    output logic [NUM_AXI-1:0][2:0]            o_axi_awsize,
    output logic [NUM_AXI-1:0][1:0]            o_axi_awburst,
    output logic [NUM_AXI-1:0]                 o_axi_wvalid,
    input  logic [NUM_AXI-1:0]                 i_axi_wready,
    output logic [NUM_AXI-1:0][AXI_DATA_W-1:0] o_axi_wdata,
    output logic [NUM_AXI-1:0][AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic [NUM_AXI-1:0]                 o_axi_wlast,
    output logic [NUM_AXI-1:0][AXI_USER_W-1:0] o_axi_wuser,
    input  logic [NUM_AXI-1:0]                 i_axi_bvalid,
    output logic [NUM_AXI-1:0]                 o_axi_bready,
    input  logic [NUM_AXI-1:0][AXI_ID_W-1:0]   i_axi_bid,
    input  logic [NUM_AXI-1:0][1:0]            i_axi_bresp,
    output logic [NUM_AXI-1:0]                 o_axi_arvalid,
    input  logic [NUM_AXI-1:0]                 i_axi_arready,
    output logic [NUM_AXI-1:0][AXI_ID_W-1:0]   o_axi_arid,
    output logic [NUM_AXI-1:0][AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [NUM_AXI-1:0][7:0]            o_axi_arlen,
    output logic [NUM_AXI-1:0][2:0]            o_axi_arsize,
    output logic [NUM_AXI-1:0][1:0]            o_axi_arburst,
    input  logic [NUM_AXI-1:0]                 i_axi_rvalid,
    output logic [NUM_AXI-1:0]                 o_axi_rready,
    input  logic [NUM_AXI-1:0][AXI_ID_W-1:0]   i_axi_rid,
    input  logic [NUM_AXI-1:0][AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [NUM_AXI-1:0][1:0]            i_axi_rresp,
    input  logic [NUM_AXI-1:0]                 i_axi_rlast,
    input  logic [NUM_AXI-1:0][AXI_USER_W-1:0] i_axi_ruser,

    // Ready lists from jpm_trk
    input  logic   [NUM_AXI-1:0][NUM_SRC-1:0] i_rd_valid,
    input  issue_t [NUM_AXI-1:0][NUM_SRC-1:0] i_rd_head,
    output logic   [NUM_AXI-1:0][NUM_SRC-1:0] o_rd_pop,
    input  logic   [NUM_AXI-1:0][NUM_SRC-1:0] i_wr_valid,
    input  issue_t [NUM_AXI-1:0][NUM_SRC-1:0] i_wr_head,
    output logic   [NUM_AXI-1:0][NUM_SRC-1:0] o_wr_pop,

    // Completions to jpm_trk
    output logic     [NUM_AXI-1:0] o_rd_done_valid,
    output rd_done_t [NUM_AXI-1:0] o_rd_done,
    output logic     [NUM_AXI-1:0] o_wr_done_valid,
    output wr_done_t [NUM_AXI-1:0] o_wr_done,
    input  logic     [NUM_AXI-1:0] i_rrb_release_valid,
    input  rrb_idx_t [NUM_AXI-1:0] i_rrb_release_slot,
    output logic     [NUM_HOSTS-1:0] o_rrb_held,

    // WDB fetch crossbar
    output logic     [NUM_HOSTS-1:0] o_wdb_rd_valid,
    output wdb_idx_t [NUM_HOSTS-1:0] o_wdb_rd_slot,
    output logic     [NUM_HOSTS-1:0] o_wdb_rd_last,
    input  line_t    [NUM_HOSTS-1:0] i_wdb_rd_data,
    input  mask_t    [NUM_HOSTS-1:0] i_wdb_rd_mask,
    input  logic     [NUM_HOSTS-1:0] i_wdb_rd_error,

    // Egress crossbar
    input  logic     [NUM_HOSTS-1:0]       i_egr_valid,
    input  logic     [NUM_HOSTS-1:0][1:0]  i_egr_port,
    input  rrb_idx_t [NUM_HOSTS-1:0]       i_egr_slot,
    output logic     [NUM_HOSTS-1:0]       o_egr_ready,
    output logic     [NUM_HOSTS-1:0]       o_egr_data_valid,
    output line_t    [NUM_HOSTS-1:0]       o_egr_data,
    output logic     [NUM_HOSTS-1:0]       o_egr_poison,

    // Scrub engine
    input  logic       [NUM_AXI-1:0] i_scr_valid,
    input  scrub_req_t [NUM_AXI-1:0] i_scr_req,
    output logic       [NUM_AXI-1:0] o_scr_ready,
    output logic       [NUM_AXI-1:0] o_scr_rsp_valid,
    output scrub_rsp_t [NUM_AXI-1:0] o_scr_rsp,
    output logic       [NUM_AXI-1:0] o_wb_valid,
    output dline_t     [NUM_AXI-1:0] o_wb_dline,

    output logic     [NUM_AXI-1:0] o_err_valid,
    output err_rec_t [NUM_AXI-1:0] o_err,
    output logic                   o_sram_sec
);

endmodule
