// Message pack and unpack for one host port

module jpm_msg
  import jpm_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    // Only the starvation limit is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  i_fail_stop,
    input logic  i_link_active,
    input logic  i_link_fresh,
    input cred_t i_partner_credit_a,  // host's completion credit limit
    input cred_t i_partner_credit_b,  // host's read-data credit limit
    input cred_t i_partner_credit_c,  // host's snoop limit

    // Released flits from jpm_frx
    input logic       i_flit_valid,
    input flit_body_t i_flit,
    input logic       i_hdr_valid,
    input cred_t      i_hdr_credit_a,
    input cred_t      i_hdr_credit_b,
    input cred_t      i_hdr_credit_c,

    // Flit bodies to jpm_ftx
    output logic       o_flit_valid,
    output flit_body_t o_flit,
    input  logic       i_flit_ready,
    output cred_t      o_credit_a,    // read-request credits returned
    output cred_t      o_credit_b,    // write-request credits returned
    output cred_t      o_credit_c,    // chip class-C credits returned

    // Requests to jpm_dec
    output logic     o_req_valid,
    output ing_req_t o_req,
    input  logic     i_req_ready,

    // Snoop answers to jpm_coh
    output logic       o_snoop_ans_valid,
    output snoop_ans_t o_snoop_ans,
    output logic       o_snoop_ans_pending,

    // BI_SNP from jpm_coh
    input  logic   i_snoop_valid = 1'b0,
    input  snoop_t i_snoop = '0,
    output logic   o_snoop_ready,

    // Snoop data slots freed without a read
    input logic        i_snoop_drop_valid = 1'b0,
    input snoop_slot_t i_snoop_drop_slot = '0,

    // Fail-stop requests of jpm_coh
    input logic       i_coh_fail = 1'b0,
    input logic [3:0] i_coh_reason = '0,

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
    output logic           o_egr_valid,
    output logic     [1:0] o_egr_port,
    output rrb_idx_t       o_egr_slot,
    input  logic           i_egr_ready,
    input  logic           i_egr_data_valid,
    input  line_t          i_egr_data,
    input  logic           i_egr_poison,

    output logic        o_fail,
    output logic  [3:0] o_fail_reason,
    output logic        o_sram_sec,
    output logic        o_ingress_sec,
    output cred_t       o_credit_room,
    output logic        o_flit_running,
    output logic        o_snoop_credit_full,
    output logic        o_snoop_data_held
);

  logic fresh_r;
  logic fresh;
  logic stop;
  logic fail_r;
  fail_reason_e reason_r;
  cred_t credit_a_r;
  cred_t credit_b_r;
  cred_t credit_c_r;

  // Free list and WDB
  wdb_idx_t [LINES_PER_FLIT-1:0] free_slot;
  logic [WDB_IDX_W-1:0] free_count;
  logic [1:0] alloc_count;
  logic wdb_we;
  wdb_idx_t wdb_slot;
  line_t wdb_line;
  mask_t wdb_mask;
  logic [1:0] freed;
  snoop_slot_t [LINES_PER_FLIT-1:0] snoop_free_slot;
  logic [1:0] snoop_alloc_count;
  logic [1:0] snoop_freed;

  // Ingress
  logic [1:0] push;
  ing_req_t [1:0] push_req;

  // Tags and failures
  logic tag_clear_valid;
  tag_t tag_clear;
  logic rx_malformed;
  logic rx_credit_overrun;
  logic rx_live_tag;
  logic tx_credit_return;
  logic tx_starved;
  logic ingress_ded;

  // Clear the credit counts as a fresh bring-up starts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b0;
    end else begin
      fresh_r <= i_link_fresh;
    end
  end

  assign fresh = i_link_fresh && !fresh_r;
  assign stop  = i_fail_stop || fail_r;

  jpm_msg_rx u_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_stop           (stop),
      .i_fresh          (fresh),
      .i_flit_valid     (i_flit_valid),
      .i_flit           (i_flit),
      .i_credit_a       (credit_a_r),
      .i_credit_c       (credit_c_r),
      .i_tag_clear_valid(tag_clear_valid),
      .i_tag_clear      (tag_clear),
      .i_free_slot      (free_slot),
      .i_free_count     (free_count),
      .o_alloc_count    (alloc_count),
      .i_snoop_free_slot(snoop_free_slot),
      .o_snoop_alloc_count(snoop_alloc_count),
      .o_wdb_we         (wdb_we),
      .o_wdb_slot       (wdb_slot),
      .o_wdb_line       (wdb_line),
      .o_wdb_mask       (wdb_mask),
      .o_push           (push),
      .o_push_req       (push_req),
      .o_ans_valid      (o_snoop_ans_valid),
      .o_ans            (o_snoop_ans),
      .o_ans_pending    (o_snoop_ans_pending),
      .o_credit_c_full  (o_snoop_credit_full),
      .o_malformed      (rx_malformed),
      .o_credit_overrun (rx_credit_overrun),
      .o_live_tag       (rx_live_tag)
  );

  jpm_msg_wdb u_wdb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_free_slot    (free_slot),
      .o_free_count   (free_count),
      .i_alloc_count  (alloc_count),
      .o_snoop_free_slot(snoop_free_slot),
      .i_snoop_alloc_count(snoop_alloc_count),
      .i_snoop_drop_valid(i_snoop_drop_valid),
      .i_snoop_drop_slot(i_snoop_drop_slot),
      .o_snoop_freed  (snoop_freed),
      .o_snoop_held   (o_snoop_data_held),
      .i_wr_valid     (wdb_we),
      .i_wr_slot      (wdb_slot),
      .i_wr_line      (wdb_line),
      .i_wr_mask      (wdb_mask),
      .i_release_valid(i_wdb_release_valid),
      .i_release_slot (i_wdb_release_slot),
      .i_rd_valid     (i_wdb_rd_valid),
      .i_rd_slot      (i_wdb_rd_slot),
      .i_rd_last      (i_wdb_rd_last),
      .o_rd_data      (o_wdb_rd_data),
      .o_rd_mask      (o_wdb_rd_mask),
      .o_rd_error     (o_wdb_rd_error),
      .o_sec          (o_sram_sec),
      .o_freed        (freed)
  );

  jpm_msg_ingress u_ingress (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_drop     (i_fail_stop),
      .i_push     (push),
      .i_push_req (push_req),
      .o_req_valid(o_req_valid),
      .o_req      (o_req),
      .i_req_ready(i_req_ready),
      .o_sec      (o_ingress_sec),
      .o_ded      (ingress_ded)
  );

  jpm_msg_tx u_tx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_starve_limit    (i_cfg.starve_limit),
      .i_stop            (i_fail_stop),
      .i_fresh           (fresh),
      .i_link_active     (i_link_active),
      .i_partner_credit_a(i_partner_credit_a),
      .i_partner_credit_b(i_partner_credit_b),
      .i_partner_credit_c(i_partner_credit_c),
      .i_hdr_valid       (i_hdr_valid),
      .i_hdr_credit_a    (i_hdr_credit_a),
      .i_hdr_credit_b    (i_hdr_credit_b),
      .i_hdr_credit_c    (i_hdr_credit_c),
      .o_flit_valid      (o_flit_valid),
      .o_flit            (o_flit),
      .i_flit_ready      (i_flit_ready),
      .i_rsp_valid       (i_rsp_valid),
      .i_rsp             (i_rsp),
      .o_rsp_ready       (o_rsp_ready),
      .i_snoop_valid     (i_snoop_valid),
      .i_snoop           (i_snoop),
      .o_snoop_ready     (o_snoop_ready),
      .o_egr_valid       (o_egr_valid),
      .o_egr_port        (o_egr_port),
      .o_egr_slot        (o_egr_slot),
      .i_egr_ready       (i_egr_ready),
      .i_egr_data_valid  (i_egr_data_valid),
      .i_egr_data        (i_egr_data),
      .i_egr_poison      (i_egr_poison),
      .o_tag_clear_valid (tag_clear_valid),
      .o_tag_clear       (tag_clear),
      .o_credit_return   (tx_credit_return),
      .o_starved         (tx_starved),
      .o_credit_room     (o_credit_room)
  );

  // Return read credits as requests leave, write credits as slots free, and class-C
  // credits as a BI_RSP is taken or a snoop data slot frees
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || fresh) begin
      credit_a_r <= '0;
      credit_b_r <= '0;
      credit_c_r <= '0;
    end else begin
      if (o_req_valid && i_req_ready && (o_req.op == REQ_RD || o_req.op == REQ_RD_OWN)) begin
        credit_a_r <= credit_a_r + 1'b1;
      end
      credit_b_r <= credit_b_r + CRED_W'(freed);
      credit_c_r <= credit_c_r + CRED_W'(o_snoop_ans_valid && !o_snoop_ans.data) +
          CRED_W'(snoop_freed);
    end
  end

  assign o_credit_a = credit_a_r;
  assign o_credit_b = credit_b_r;
  assign o_credit_c = credit_c_r;
  assign o_flit_running = i_link_active;

  // Hold the first failure until the port is reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r   <= 1'b0;
      reason_r <= FS_NONE;
    end else if (!fail_r) begin
      fail_r <= rx_malformed || rx_credit_overrun || rx_live_tag || tx_credit_return ||
          i_coh_fail || tx_starved || ingress_ded;
      if (rx_malformed) begin
        reason_r <= FS_MALFORMED;
      end else if (rx_credit_overrun || tx_credit_return) begin
        reason_r <= FS_CREDIT;
      end else if (rx_live_tag) begin
        reason_r <= FS_LIVE_TAG;
      end else if (i_coh_fail) begin
        reason_r <= fail_reason_e'(i_coh_reason);
      end else if (tx_starved) begin
        reason_r <= FS_STARVED;
      end else if (ingress_ded) begin
        reason_r <= FS_INGRESS_ECC;
      end
    end
  end

  assign o_fail = fail_r;
  assign o_fail_reason = reason_r;

  // Assertions
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_fail_stop)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_no_req_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fail_stop |-> !o_req_valid);
  a_no_rsp_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fail_stop |-> !o_rsp_ready);
  a_coh_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_coh_fail |-> i_coh_reason inside {FS_SNOOP_ID, FS_SNOOP_DATA, FS_SNOOP_TIMEOUT});
  a_snoop_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fail_stop |-> !o_snoop_ready);
  a_pack_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_ready |-> i_link_active);

endmodule
