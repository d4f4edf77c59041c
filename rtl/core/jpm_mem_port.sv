// One AXI4 memory manager

module jpm_mem_port
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
#(
    parameter  int PORT   = 0,
    localparam int LOST_W = $clog2(ERR_DEPTH + 1)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [NUM_SRC-1:0][3:0] i_weight,

    // AXI4 manager
    output logic      o_awvalid,
    input  logic      i_awready,
    output axi_id_t   o_awid,
    output axi_addr_t o_awaddr,
    output logic      o_wvalid,
    input  logic      i_wready,
    output line_t     o_wdata,
    output ecc_t      o_wuser,
    input  logic      i_bvalid,
    output logic      o_bready,
    input  axi_id_t   i_bid,
    input  logic      i_berror,
    output logic      o_arvalid,
    input  logic      i_arready,
    output axi_id_t   o_arid,
    output axi_addr_t o_araddr,
    input  logic      i_rvalid,
    output logic      o_rready,
    input  axi_id_t   i_rid,
    input  line_t     i_rdata,
    input  logic      i_rerror,
    input  ecc_t      i_ruser,

    // Ready lists of this port
    input  logic   [NUM_SRC-1:0] i_rd_valid,
    input  issue_t [NUM_SRC-1:0] i_rd_head,
    output logic   [NUM_SRC-1:0] o_rd_pop,
    input  logic   [NUM_SRC-1:0] i_wr_valid,
    input  issue_t [NUM_SRC-1:0] i_wr_head,
    output logic   [NUM_SRC-1:0] o_wr_pop,

    // Completions
    output logic                     o_rd_done_valid,
    output rd_done_t                 o_rd_done,
    output logic                     o_wr_done_valid,
    output wr_done_t                 o_wr_done,
    input  logic                     i_rrb_release_valid,
    input  rrb_idx_t                 i_rrb_release_slot,
    output logic     [NUM_HOSTS-1:0] o_rrb_held,

    // Write data fetch; this port owns the WDB of host i_wdb_host next cycle
    input  logic     [   HOST_W-1:0] i_wdb_host,
    output logic                     o_wdb_rd_valid,
    output wdb_idx_t                 o_wdb_rd_slot,
    input  line_t    [NUM_HOSTS-1:0] i_wdb_rd_data,
    input  mask_t    [NUM_HOSTS-1:0] i_wdb_rd_mask,
    input  logic     [NUM_HOSTS-1:0] i_wdb_rd_error,

    // Egress reads of the RRB; data one cycle after the read
    output logic     o_rrb_busy,
    input  logic     i_egr_valid,
    input  rrb_idx_t i_egr_slot,
    output line_t    o_egr_data,
    output logic     o_egr_ded,

    // Scrub engine
    input  logic       i_scr_valid,
    input  scrub_req_t i_scr_req,
    output logic       o_scr_ready,
    output logic       o_scr_rsp_valid,
    output scrub_rsp_t o_scr_rsp,
    output logic       o_wb_valid,
    output dline_t     o_wb_dline,

    // Records, and those lost to a full record queue
    output logic                  o_err_valid,
    output err_rec_t              o_err,
    output logic     [LOST_W-1:0] o_err_lost,

    // Corrections of the write table, read table and RRB, in that order from bit 2
    output logic [2:0] o_sram_sec
);

  localparam int ERR_SOURCES = 4;

  // Run flag, low in reset and in the cycle reset rises
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Take no response from the first cycle of a reset, before any edge has seen it
  assign o_rready = run_r && i_rst_n;
  assign o_bready = run_r && i_rst_n;

  // Issue
  logic                   issue_read;
  logic                   issue_write;
  logic                   issue_scrub;
  axi_id_t                issue_id;
  dline_t                 issue_dline;
  src_t                   grant_index;
  logic                   grant_needs_wdb;
  rd_meta_t               issue_rd_meta;
  issue_t                 wr_pick;
  logic                   beat_room;
  logic                   zero_pop;
  logic                   wt_free_valid;
  wt_idx_t                wt_free_slot;
  logic                   rrb_free_valid;
  rrb_idx_t               rrb_free_slot;
  logic     [NUM_SRC-1:0] rrb_room;

  jpm_mem_issue u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (run_r),
      .i_weight        (i_weight),
      .i_rd_valid      (i_rd_valid),
      .i_rd_head       (i_rd_head),
      .o_rd_pop        (o_rd_pop),
      .i_wr_valid      (i_wr_valid),
      .i_wr_head       (i_wr_head),
      .o_wr_pop        (o_wr_pop),
      .i_scr_valid     (i_scr_valid),
      .i_scr_req       (i_scr_req),
      .o_scr_ready     (o_scr_ready),
      .i_zero_pop      (zero_pop),
      .i_wdb_host      (i_wdb_host),
      .i_rrb_free_valid(rrb_free_valid),
      .i_rrb_room      (rrb_room),
      .i_wt_free_valid (wt_free_valid),
      .i_beat_room     (beat_room),
      .o_issue_read    (issue_read),
      .o_issue_write   (issue_write),
      .o_issue_scrub   (issue_scrub),
      .o_issue_id      (issue_id),
      .o_issue_dline   (issue_dline),
      .o_source        (grant_index),
      .o_needs_wdb     (grant_needs_wdb),
      .o_rd_meta       (issue_rd_meta),
      .o_wr_pick       (wr_pick),
      .o_arvalid       (o_arvalid),
      .i_arready       (i_arready),
      .o_arid          (o_arid),
      .o_araddr        (o_araddr),
      .o_awvalid       (o_awvalid),
      .i_awready       (i_awready),
      .o_awid          (o_awid),
      .o_awaddr        (o_awaddr)
  );

  // Write data
  logic     w1_valid_r;
  axi_id_t  w1_id_r;
  wt_idx_t  w1_widx_r;
  wr_meta_t w1_meta_r;
  logic     w3_valid_r;
  wt_idx_t  w3_widx_r;
  dline_t   w3_dline_r;
  logic     w3_error;
  logic     w3_failed;
  logic     w3_wdb_bad;
  line_t    w3_new;
  mask_t    w3_mask;
  line_t    w3_old_r;
  logic     enc_valid;
  line_t    enc_data;
  ecc_t     enc_check;
  line_t    rrb_rd_data;
  logic     rrb_rd_sec;
  logic     rrb_rd_ded;
  rrb_idx_t rrb_ded_slot;
  logic     rrb_rd_valid;
  rrb_idx_t rrb_rd_slot;

  jpm_mem_wdata u_wdata (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_issue       (issue_write),
      .i_scrub       (issue_scrub),
      .i_id          (issue_id),
      .i_dline       (issue_dline),
      .i_needs_wdb   (grant_needs_wdb),
      .i_pick        (wr_pick),
      .i_wt_slot     (wt_free_slot),
      .o_beat_room   (beat_room),
      .o_link_valid  (w1_valid_r),
      .o_link_id     (w1_id_r),
      .o_link_slot   (w1_widx_r),
      .o_link_meta   (w1_meta_r),
      .o_wdb_rd_valid(o_wdb_rd_valid),
      .o_wdb_rd_slot (o_wdb_rd_slot),
      .i_wdb_rd_data (i_wdb_rd_data),
      .i_wdb_rd_mask (i_wdb_rd_mask),
      .i_wdb_rd_error(i_wdb_rd_error),
      .o_rrb_busy    (o_rrb_busy),
      .i_egr_valid   (i_egr_valid),
      .i_egr_slot    (i_egr_slot),
      .o_rrb_rd_valid(rrb_rd_valid),
      .o_rrb_rd_slot (rrb_rd_slot),
      .i_rrb_rd_data (rrb_rd_data),
      .i_rrb_rd_ded  (rrb_rd_ded),
      .o_merge_valid (w3_valid_r),
      .o_merge_new   (w3_new),
      .o_merge_mask  (w3_mask),
      .o_merge_old   (w3_old_r),
      .o_merge_poison(w3_error),
      .o_merge_failed(w3_failed),
      .o_merge_slot  (w3_widx_r),
      .o_merge_dline (w3_dline_r),
      .o_wdb_bad     (w3_wdb_bad),
      .i_enc_valid   (enc_valid),
      .i_enc_data    (enc_data),
      .i_enc_check   (enc_check),
      .o_wvalid      (o_wvalid),
      .i_wready      (i_wready),
      .o_wdata       (o_wdata),
      .o_wuser       (o_wuser)
  );

  assign o_egr_data = rrb_rd_data;
  assign o_egr_ded  = rrb_rd_ded;

  // Codec, shared by the write merge and the read responses
  logic        r0_valid;
  line_t       r0_data;
  ecc_t        r0_check;
  logic        dec_valid;
  line_t       dec_data;
  logic  [1:0] dec_result;
  logic  [3:0] dec_device;

  jpm_ecc u_ecc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enc_valid (w3_valid_r),
      .i_enc_new   (w3_new),
      .i_enc_mask  (w3_mask),
      .i_enc_old   (w3_old_r),
      .i_enc_poison(w3_error),
      .o_enc_valid (enc_valid),
      .o_enc_data  (enc_data),
      .o_enc_check (enc_check),
      .i_dec_valid (r0_valid),
      .i_dec_data  (r0_data),
      .i_dec_check (r0_check),
      .o_dec_valid (dec_valid),
      .o_dec_data  (dec_data),
      .o_dec_result(dec_result),
      .o_dec_device(dec_device)
  );

  // Read responses
  logic             link_rd_valid_r;
  rrb_idx_t         link_rd_slot_r;
  rd_meta_t         link_rd_meta_r;
  logic             r2_valid_r;
  rrb_idx_t         r2_slot;
  logic             r3_valid_r;
  rrb_idx_t         r3_slot_r;
  trk_id_t          r4_trk;
  logic       [1:0] r4_kind;
  dline_t           r4_dline;
  logic             r4_table_sec;
  logic             r4_table_ded;
  logic             rrb_write;
  logic             rrb_drop;
  rrb_idx_t         r4_slot_r;
  logic             zero_valid;
  scrub_rsp_t       zero_head;
  logic             r_err_valid;
  err_rec_t         r_err;
  logic             wt_sec;

  jpm_mem_rdata #(
      .PORT(PORT)
  ) u_rdata (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rvalid          (i_rvalid),
      .i_rready          (o_rready),
      .i_rid             (i_rid),
      .i_rdata           (i_rdata),
      .i_rerror          (i_rerror),
      .i_ruser           (i_ruser),
      .o_dec_valid       (r0_valid),
      .o_dec_data        (r0_data),
      .o_dec_check       (r0_check),
      .i_dec_valid       (dec_valid),
      .i_dec_result      (dec_result),
      .i_dec_device      (dec_device),
      .i_issue           (issue_read),
      .i_id              (issue_id),
      .i_slot            (rrb_free_slot),
      .i_meta            (issue_rd_meta),
      .o_table_link_valid(link_rd_valid_r),
      .o_table_link_slot (link_rd_slot_r),
      .o_table_link_meta (link_rd_meta_r),
      .o_table_r2_valid  (r2_valid_r),
      .o_table_r2_slot   (r2_slot),
      .o_table_r3_valid  (r3_valid_r),
      .o_table_r3_slot   (r3_slot_r),
      .i_table_trk       (r4_trk),
      .i_table_kind      (r4_kind),
      .i_table_dline     (r4_dline),
      .i_table_sec       (r4_table_sec),
      .i_table_ded       (r4_table_ded),
      .o_rrb_write       (rrb_write),
      .o_rrb_drop        (rrb_drop),
      .o_rrb_slot        (r4_slot_r),
      .o_rd_done_valid   (o_rd_done_valid),
      .o_rd_done         (o_rd_done),
      .o_wb_valid        (o_wb_valid),
      .o_wb_dline        (o_wb_dline),
      .i_zero_valid      (zero_valid),
      .i_zero_rsp        (zero_head),
      .o_zero_pop        (zero_pop),
      .o_scr_rsp_valid   (o_scr_rsp_valid),
      .o_scr_rsp         (o_scr_rsp),
      .o_err_valid       (r_err_valid),
      .o_err             (r_err),
      .i_wt_sec          (wt_sec),
      .i_rrb_sec         (rrb_rd_sec),
      .o_sram_sec        (o_sram_sec)
  );

  jpm_mem_rdtab u_rd_table (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_valid(link_rd_valid_r),
      .i_link_slot (link_rd_slot_r),
      .i_link_meta (link_rd_meta_r),
      .i_r2_valid  (r2_valid_r),
      .i_r2_slot   (r2_slot),
      .i_r3_valid  (r3_valid_r),
      .i_r3_slot   (r3_slot_r),
      .o_r4_trk    (r4_trk),
      .o_r4_kind   (r4_kind),
      .o_r4_dline  (r4_dline),
      .o_r4_sec    (r4_table_sec),
      .o_r4_ded    (r4_table_ded)
  );

  jpm_mem_rrb u_rrb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (issue_read),
      .i_alloc_src    (SRC_W'(grant_index)),
      .o_free_valid   (rrb_free_valid),
      .o_free_slot    (rrb_free_slot),
      .o_src_room     (rrb_room),
      .i_wr_valid     (rrb_write),
      .i_wr_slot      (r4_slot_r),
      .i_wr_data      (dec_data),
      .i_rd_valid     (rrb_rd_valid),
      .i_rd_slot      (rrb_rd_slot),
      .o_rd_data      (rrb_rd_data),
      .o_rd_sec       (rrb_rd_sec),
      .o_rd_ded       (rrb_rd_ded),
      .o_rd_slot      (rrb_ded_slot),
      .i_release_valid(i_rrb_release_valid),
      .i_release_slot (i_rrb_release_slot),
      .i_drop_valid   (rrb_drop),
      .i_drop_slot    (r4_slot_r),
      .o_held         (o_rrb_held)
  );

  // Write responses
  logic b_err_valid;
  err_rec_t b_err;

  jpm_mem_wrsp #(
      .PORT(PORT)
  ) u_wrsp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (issue_write),
      .o_free_valid   (wt_free_valid),
      .o_free_slot    (wt_free_slot),
      .i_link_valid   (w1_valid_r),
      .i_link_id      (w1_id_r),
      .i_link_slot    (w1_widx_r),
      .i_link_meta    (w1_meta_r),
      .i_poison_valid (w3_valid_r),
      .i_poison_slot  (w3_widx_r),
      .i_poison       (w3_failed),
      .i_bvalid       (i_bvalid && o_bready),
      .i_bid          (i_bid),
      .i_berror       (i_berror),
      .o_wr_done_valid(o_wr_done_valid),
      .o_wr_done      (o_wr_done),
      .o_zero_valid   (zero_valid),
      .o_zero_rsp     (zero_head),
      .i_zero_pop     (zero_pop),
      .o_err_valid    (b_err_valid),
      .o_err          (b_err),
      .o_sec          (wt_sec)
  );

  // Records of the read side, write side, RRB and WDB, in that order within a cycle
  logic [ERR_SOURCES-1:0] rec_valid;
  err_rec_t [ERR_SOURCES-1:0] rec;
  err_rec_t rec_head;
  logic [LOST_W-1:0] rec_count;
  logic [LOST_W-1:0] rec_dropped;

  assign rec_valid = {w3_wdb_bad, rrb_rd_ded, b_err_valid, r_err_valid};
  assign rec = {
    err_rec_t'{code: ER_WDB_ECC, tag: '0, addr: 40'(w3_dline_r)},
    err_rec_t'{code: ER_RRB_ECC, tag: '0, addr: 40'({2'(PORT), 1'b0, rrb_ded_slot})},
    b_err,
    r_err
  };

  /* verilator lint_off PINCONNECTEMPTY */
  jpm_csr_errq #(
      .SOURCES(ERR_SOURCES),
      .DEPTH  (ERR_DEPTH)
  ) u_err_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (rec_valid),
      .i_rec     (rec),
      .i_lost    ('0),
      .i_pop     (1'b1),
      .i_clear   (1'b0),
      .o_head    (rec_head),
      .o_count   (rec_count),
      .o_overflow(),
      .o_drops   (),
      .o_dropped (rec_dropped)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
      o_err_lost  <= '0;
    end else begin
      o_err_valid <= rec_count != '0;
      o_err_lost  <= rec_dropped;
    end
  end

  always_ff @(posedge i_clk) begin
    o_err <= rec_head;
  end

  // Assertions
  a_no_transfer_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_arvalid && !o_awvalid && !o_wvalid && !o_rready && !o_bready);

endmodule
