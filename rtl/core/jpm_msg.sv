// Message pack and unpack for one host port

module jpm_msg
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_fail_stop,
    input logic i_link_active,
    input logic i_link_fresh,
    input cred_t i_partner_credit_a,  // host's completion credit limit
    input cred_t i_partner_credit_b,  // host's read-data credit limit

    // Released flits from jpm_frx
    input logic       i_flit_valid,
    input flit_body_t i_flit,
    input logic       i_hdr_valid,
    input cred_t      i_hdr_credit_a,
    input cred_t      i_hdr_credit_b,

    // Flit bodies to jpm_ftx
    output logic       o_flit_valid,
    output flit_body_t o_flit,
    input  logic       i_flit_ready,
    output cred_t      o_credit_a,  // read-request credits returned
    output cred_t      o_credit_b,  // write-request credits returned

    // Requests to jpm_dec
    output logic     o_req_valid,
    output ing_req_t o_req,
    input  logic     i_req_ready,

    // WDB slots freed without a read
    input logic     i_wdb_release_valid,
    input wdb_idx_t i_wdb_release_slot,

    // WDB reads from jpm_mem, data WDB_READ_LAT cycles later
    input  logic     i_wdb_rd_valid,
    input  wdb_idx_t i_wdb_rd_slot,
    input  logic     i_wdb_rd_last,
    output line_t    o_wdb_rd_data,
    output mask_t    o_wdb_rd_mask,
    output logic     o_wdb_rd_error,

    // Responses from jpm_trk
    input  logic i_rsp_valid,
    input  rsp_t i_rsp,
    output logic o_rsp_ready,

    // Egress reads of the RRBs, data RRB_READ_LAT cycles after the handshake
    output logic       o_egr_valid,
    output logic [1:0] o_egr_port,
    output rrb_idx_t   o_egr_slot,
    input  logic       i_egr_ready,
    input  logic       i_egr_data_valid,
    input  line_t      i_egr_data,
    input  logic       i_egr_poison,

    output logic       o_fail,
    output logic [3:0] o_fail_reason,
    output logic       o_sram_sec
);

endmodule
