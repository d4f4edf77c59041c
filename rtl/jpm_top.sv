// Jinan-PMC pooled-memory controller

module jpm_top
  import jpm_pkg::*;
#(
    parameter int EXTENT_LOG2 = 28,
    parameter int DEVICE_LOG2 = 39,
    parameter int FILTER_SETS = 512,
    parameter int FILTER_WAYS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // PHY receive, per host
    input logic [NUM_HOSTS-1:0][NUM_LANES-1:0][LANE_W-1:0] i_rx_data,
    input logic [NUM_HOSTS-1:0][NUM_LANES-1:0]             i_rx_valid,
    input logic [NUM_HOSTS-1:0]                            i_rx_phy_ready,

    // PHY transmit, per host
    output logic [NUM_HOSTS-1:0][NUM_LANES-1:0][LANE_W-1:0] o_tx_data,
    output logic [NUM_HOSTS-1:0][NUM_LANES-1:0]             o_tx_valid,
    input  logic [NUM_HOSTS-1:0]                            i_tx_phy_ready,

    // AXI4 managers
    output logic [NUM_AXI-1:0]                   o_axi_awvalid,
    input  logic [NUM_AXI-1:0]                   i_axi_awready,
    output logic [NUM_AXI-1:0][    AXI_ID_W-1:0] o_axi_awid,
    output logic [NUM_AXI-1:0][  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [NUM_AXI-1:0][             7:0] o_axi_awlen,
    output logic [NUM_AXI-1:0][             2:0] o_axi_awsize,
    output logic [NUM_AXI-1:0][             1:0] o_axi_awburst,
    output logic [NUM_AXI-1:0]                   o_axi_wvalid,
    input  logic [NUM_AXI-1:0]                   i_axi_wready,
    output logic [NUM_AXI-1:0][  AXI_DATA_W-1:0] o_axi_wdata,
    output logic [NUM_AXI-1:0][AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic [NUM_AXI-1:0]                   o_axi_wlast,
    output logic [NUM_AXI-1:0][  AXI_USER_W-1:0] o_axi_wuser,
    input  logic [NUM_AXI-1:0]                   i_axi_bvalid,
    output logic [NUM_AXI-1:0]                   o_axi_bready,
    input  logic [NUM_AXI-1:0][    AXI_ID_W-1:0] i_axi_bid,
    input  logic [NUM_AXI-1:0][             1:0] i_axi_bresp,
    output logic [NUM_AXI-1:0]                   o_axi_arvalid,
    input  logic [NUM_AXI-1:0]                   i_axi_arready,
    output logic [NUM_AXI-1:0][    AXI_ID_W-1:0] o_axi_arid,
    output logic [NUM_AXI-1:0][  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [NUM_AXI-1:0][             7:0] o_axi_arlen,
    output logic [NUM_AXI-1:0][             2:0] o_axi_arsize,
    output logic [NUM_AXI-1:0][             1:0] o_axi_arburst,
    input  logic [NUM_AXI-1:0]                   i_axi_rvalid,
    output logic [NUM_AXI-1:0]                   o_axi_rready,
    input  logic [NUM_AXI-1:0][    AXI_ID_W-1:0] i_axi_rid,
    input  logic [NUM_AXI-1:0][  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [NUM_AXI-1:0][             1:0] i_axi_rresp,
    input  logic [NUM_AXI-1:0]                   i_axi_rlast,
    input  logic [NUM_AXI-1:0][  AXI_USER_W-1:0] i_axi_ruser,

    // APB slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Interrupts
    output logic [NUM_HOSTS-1:0] o_irq_host,
    output logic                 o_irq_global
);

  cfg_t cfg;

  // Ports to the request path
  logic [NUM_HOSTS-1:0] port_rst_n;
  logic [NUM_HOSTS-1:0] csr_port_rst_n;
  logic [NUM_HOSTS-1:0] fail_stop;
  cred_t [NUM_HOSTS-1:0] credit_room;
  link_status_t [NUM_HOSTS-1:0] link_status;
  port_events_t [NUM_HOSTS-1:0] port_events;
  logic [NUM_HOSTS-1:0] port_err_valid;
  err_rec_t [NUM_HOSTS-1:0] port_err;
  logic [NUM_HOSTS-1:0] port_sram_sec;
  logic [NUM_HOSTS-1:0] ingress_sram_sec;
  logic [NUM_HOSTS-1:0][NUM_LANES-1:0][PRBS_COUNT_W-1:0] prbs_count;
  logic [NUM_HOSTS-1:0] ing_valid;
  ing_req_t [NUM_HOSTS-1:0] ing_req;
  logic [NUM_HOSTS-1:0] ing_ready;

  // Translation to trackers
  logic [NUM_HOSTS-1:0] dec_valid;
  trk_req_t [NUM_HOSTS-1:0] dec_req;
  logic [NUM_HOSTS-1:0] dec_ready;
  logic [NUM_HOSTS-1:0] drain_done;
  logic [NUM_HOSTS-1:0] dec_err_valid;
  err_rec_t [NUM_HOSTS-1:0] dec_err;
  logic [NUM_HOSTS-1:0] dec_sram_sec;
  logic dec_init_done;
  logic init_done;
  logic init_held_r;

  // Extent commands
  logic cmd_valid;
  ext_cmd_t cmd;
  logic cmd_done;
  logic [1:0] cmd_result;
  ext_idx_t state_sel;
  owner_t ext_state;

  // Zero-fill and owner lookups
  logic zero_valid;
  ext_idx_t zero_ext;
  logic zero_ready;
  logic zero_done_valid;
  ext_idx_t zero_done_ext;
  ext_idx_t own_ext;
  owner_t own;

  // Trackers
  logic [NUM_HOSTS-1:0] host_busy;
  logic wb_valid;
  dline_t wb_dline;
  logic wb_ready;
  logic [INT_TRK-1:0] int_busy;
  dline_t [INT_TRK-1:0] int_dline;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] rd_valid;
  issue_t [NUM_AXI-1:0][NUM_SRC-1:0] rd_head;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] rd_pop;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] wr_valid;
  issue_t [NUM_AXI-1:0][NUM_SRC-1:0] wr_head;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] wr_pop;
  logic [NUM_AXI-1:0] rd_done_valid;
  rd_done_t [NUM_AXI-1:0] rd_done;
  logic [NUM_AXI-1:0] wr_done_valid;
  wr_done_t [NUM_AXI-1:0] wr_done;
  logic [NUM_AXI-1:0] rrb_release_valid;
  rrb_idx_t [NUM_AXI-1:0] rrb_release_slot;
  logic [NUM_HOSTS-1:0] rrb_held;
  logic [NUM_HOSTS-1:0] rsp_valid;
  rsp_t [NUM_HOSTS-1:0] rsp;
  logic [NUM_HOSTS-1:0] rsp_ready;
  logic [NUM_HOSTS-1:0] wdb_release_valid;
  wdb_idx_t [NUM_HOSTS-1:0] wdb_release_slot;
  logic [NUM_HOSTS-1:0] trk_err_valid;
  err_rec_t [NUM_HOSTS-1:0] trk_err;

  // WDB and egress crossbars
  logic [NUM_HOSTS-1:0] wdb_rd_valid;
  wdb_idx_t [NUM_HOSTS-1:0] wdb_rd_slot;
  logic [NUM_HOSTS-1:0] wdb_rd_last;
  line_t [NUM_HOSTS-1:0] wdb_rd_data;
  mask_t [NUM_HOSTS-1:0] wdb_rd_mask;
  logic [NUM_HOSTS-1:0] wdb_rd_error;
  logic [NUM_HOSTS-1:0] egr_valid;
  logic [NUM_HOSTS-1:0][1:0] egr_port;
  rrb_idx_t [NUM_HOSTS-1:0] egr_slot;
  logic [NUM_HOSTS-1:0] egr_ready;
  logic [NUM_HOSTS-1:0] egr_data_valid;
  line_t [NUM_HOSTS-1:0] egr_data;
  logic [NUM_HOSTS-1:0] egr_poison;

  // Scrub
  logic [NUM_AXI-1:0] scr_valid;
  scrub_req_t [NUM_AXI-1:0] scr_req;
  logic [NUM_AXI-1:0] scr_ready;
  logic [NUM_AXI-1:0] scr_rsp_valid;
  scrub_rsp_t [NUM_AXI-1:0] scr_rsp;
  logic [NUM_AXI-1:0] mem_wb_valid;
  dline_t [NUM_AXI-1:0] mem_wb_dline;
  logic [NUM_AXI-1:0] mem_err_valid;
  err_rec_t [NUM_AXI-1:0] mem_err;
  logic [NUM_AXI-1:0][2:0] mem_sram_sec;
  logic [NUM_AXI-1:0][3:0] mem_err_lost;
  logic [31:0] patrol_count;
  logic [31:0] writeback_count;
  logic [31:0] drop_count;
  logic scrub_err_valid;
  err_rec_t scrub_err;

  // Coherence: lookups, results and set frees per slice
  logic [NUM_AXI-1:0] look_valid;
  coh_req_t [NUM_AXI-1:0] look;
  logic [NUM_AXI-1:0] look_ready;
  logic [NUM_AXI-1:0] res_valid;
  coh_rsp_t [NUM_AXI-1:0] res;
  logic [NUM_AXI-1:0] set_free_valid;
  logic [NUM_AXI-1:0][8:0] set_free_set;

  // Coherence: snoops and answers per host
  logic [NUM_HOSTS-1:0] snoop_done_valid;
  snoop_done_t [NUM_HOSTS-1:0] snoop_done;
  logic [NUM_HOSTS-1:0] snoop_valid;
  snoop_t [NUM_HOSTS-1:0] snoop;
  logic [NUM_HOSTS-1:0] snoop_ready;
  logic [NUM_HOSTS-1:0] snoop_ans_valid;
  snoop_ans_t [NUM_HOSTS-1:0] snoop_ans;
  logic [NUM_HOSTS-1:0] snoop_drop_valid;
  snoop_slot_t [NUM_HOSTS-1:0] snoop_drop_slot;
  logic [NUM_HOSTS-1:0] coh_fail;
  logic [NUM_HOSTS-1:0][3:0] coh_reason;
  logic [NUM_HOSTS-1:0] flit_running;
  logic [NUM_HOSTS-1:0] snoop_credit_full;
  logic [NUM_HOSTS-1:0] snoop_data_held;
  logic [NUM_HOSTS-1:0] snoop_ans_pending;

  // Coherence: shared-extent table and status
  shx_entry_t [SHX_ENTRIES-1:0] shx;
  logic [6:0] shx_used;
  logic coh_clearing;
  logic coh_lost;
  logic coh_clear;

  // Sweeps and leave ends
  logic sweep_valid;
  logic [HOST_W-1:0] sweep_host;
  logic sweep_leave;
  shx_idx_t sweep_shx;
  logic sweep_ready;
  logic sweep_done;
  logic [NUM_HOSTS-1:0] sweep_busy;
  logic leave_query_valid;
  logic [HOST_W-1:0] leave_query_host;
  shx_idx_t leave_query_shx;
  logic leave_busy;
  logic leave_snooped;
  logic [NUM_HOSTS-1:0][5:0] snoops_out;
  logic [NUM_HOSTS-1:0] snoop_sent;
  logic [NUM_HOSTS-1:0] snoop_data;
  logic [NUM_AXI-1:0] filter_sec;
  logic [NUM_AXI-1:0] coh_err_valid;
  err_rec_t [NUM_AXI-1:0] coh_err;
  logic [NUM_HOSTS-1:0] stale_wb;
  logic evict_taken;
  logic trk_glob_err_valid;
  err_rec_t trk_glob_err;
  logic trk_glob_err_drop;

  // Error record sources
  logic [NUM_HOSTS-1:0][2:0] host_err_valid;
  err_rec_t [NUM_HOSTS-1:0][2:0] host_err;
  logic [NUM_AXI:0] glob_err_valid;
  err_rec_t [NUM_AXI:0] glob_err;

  // Host ports
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_port
    // Reset a port with the block or alone on restart
    assign port_rst_n[h] = i_rst_n & csr_port_rst_n[h];

    jpm_port u_port (
        .i_clk              (i_clk),
        .i_rst_n            (port_rst_n[h]),
        .i_cfg              (cfg),
        .i_enable           (cfg.port_enable[h] & init_done),
        .i_rx_data          (i_rx_data[h]),
        .i_rx_valid         (i_rx_valid[h]),
        .i_rx_phy_ready     (i_rx_phy_ready[h]),
        .o_tx_data          (o_tx_data[h]),
        .o_tx_valid         (o_tx_valid[h]),
        .i_tx_phy_ready     (i_tx_phy_ready[h]),
        .o_req_valid        (ing_valid[h]),
        .o_req              (ing_req[h]),
        .i_req_ready        (ing_ready[h]),
        .i_wdb_release_valid(wdb_release_valid[h]),
        .i_wdb_release_slot (wdb_release_slot[h]),
        .i_wdb_rd_valid     (wdb_rd_valid[h]),
        .i_wdb_rd_slot      (wdb_rd_slot[h]),
        .i_wdb_rd_last      (wdb_rd_last[h]),
        .o_wdb_rd_data      (wdb_rd_data[h]),
        .o_wdb_rd_mask      (wdb_rd_mask[h]),
        .o_wdb_rd_error     (wdb_rd_error[h]),
        .i_rsp_valid        (rsp_valid[h]),
        .i_rsp              (rsp[h]),
        .o_rsp_ready        (rsp_ready[h]),
        .o_egr_valid        (egr_valid[h]),
        .o_egr_port         (egr_port[h]),
        .o_egr_slot         (egr_slot[h]),
        .i_egr_ready        (egr_ready[h]),
        .i_egr_data_valid   (egr_data_valid[h]),
        .i_egr_data         (egr_data[h]),
        .i_egr_poison       (egr_poison[h]),
        .o_fail_stop        (fail_stop[h]),
        .o_prbs_count       (prbs_count[h]),
        .o_status           (link_status[h]),
        .o_events           (port_events[h]),
        .o_err_valid        (port_err_valid[h]),
        .o_err              (port_err[h]),
        .o_sram_sec         (port_sram_sec[h]),
        .o_ingress_sec      (ingress_sram_sec[h]),
        .o_credit_room      (credit_room[h]),
        .o_snoop_ans_valid  (snoop_ans_valid[h]),
        .o_snoop_ans        (snoop_ans[h]),
        .i_snoop_valid      (snoop_valid[h]),
        .i_snoop            (snoop[h]),
        .o_snoop_ready      (snoop_ready[h]),
        .i_snoop_drop_valid (snoop_drop_valid[h]),
        .i_snoop_drop_slot  (snoop_drop_slot[h]),
        .i_coh_fail         (coh_fail[h]),
        .i_coh_reason       (coh_reason[h]),
        .o_flit_running     (flit_running[h]),
        .o_snoop_credit_full(snoop_credit_full[h]),
        .o_snoop_data_held  (snoop_data_held[h]),
        .o_snoop_ans_pending(snoop_ans_pending[h])
    );

    // Collect the host's error records
    assign host_err_valid[h] = {trk_err_valid[h], dec_err_valid[h], port_err_valid[h]};
    assign host_err[h] = {trk_err[h], dec_err[h], port_err[h]};
  end

  // The registers count the corrections of each host's table, so the any-host pulse is
  // left open
  /* verilator lint_off PINCONNECTEMPTY */
  jpm_dec #(
      .EXTENT_LOG2(EXTENT_LOG2),
      .DEVICE_LOG2(DEVICE_LOG2)
  ) u_dec (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (ing_valid),
      .i_req            (ing_req),
      .o_req_ready      (ing_ready),
      .o_trk_valid      (dec_valid),
      .o_trk_req        (dec_req),
      .i_trk_ready      (dec_ready),
      .i_drain_done     (drain_done),
      .i_cmd_valid      (cmd_valid),
      .i_cmd            (cmd),
      .o_cmd_done       (cmd_done),
      .o_cmd_result     (cmd_result),
      .i_state_sel      (state_sel),
      .o_state          (ext_state),
      .o_init_done      (dec_init_done),
      .o_zero_valid     (zero_valid),
      .o_zero_ext       (zero_ext),
      .i_zero_ready     (zero_ready),
      .i_zero_done_valid(zero_done_valid),
      .i_zero_done_ext  (zero_done_ext),
      .i_own_ext        (own_ext),
      .o_own            (own),
      .o_err_valid      (dec_err_valid),
      .o_err            (dec_err),
      .o_sram_sec       (),
      .o_host_sec       (dec_sram_sec),
      .i_coh_lost       (coh_lost),
      .i_coh_clearing   (coh_clearing),
      .o_coh_clear      (coh_clear),
      .o_shx            (shx),
      .o_shx_used       (shx_used),
      .i_port_enable    (cfg.port_enable),
      .i_fail_stop      (fail_stop),
      .o_sweep_valid    (sweep_valid),
      .o_sweep_host     (sweep_host),
      .o_sweep_leave    (sweep_leave),
      .o_sweep_shx      (sweep_shx),
      .i_sweep_ready    (sweep_ready),
      .i_sweep_done     (sweep_done),
      .o_sweep_busy     (sweep_busy),
      .o_leave_query_valid(leave_query_valid),
      .o_leave_query_host(leave_query_host),
      .o_leave_query_shx(leave_query_shx),
      .i_leave_busy     (leave_busy),
      .i_leave_snooped  (leave_snooped)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Enable the ports once the extent tables and the filter are both written after reset.
  // The clear that follows lost coherence writes the filter again and must not take the
  // ports down, so the first completion is held.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_held_r <= 1'b0;
    end else if (dec_init_done && !coh_clearing) begin
      init_held_r <= 1'b1;
    end
  end

  assign init_done = init_held_r || (dec_init_done && !coh_clearing);

  // Sweep entries, jpm_coh to the sweep trackers
  logic                      swe_valid;
  jpm_coh_pkg::sweep_entry_t swe;
  logic                      swe_ready;
  logic                      sweep_trk_busy;


  jpm_trk #(
      .FILTER_SETS(FILTER_SETS)
  ) u_trk (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg),
      .i_req_valid        (dec_valid),
      .i_req              (dec_req),
      .o_req_ready        (dec_ready),
      .o_drain_done       (drain_done),
      .i_fail_stop        (fail_stop),
      .i_credit_room      (credit_room),
      .o_host_busy        (host_busy),
      .i_wb_valid         (wb_valid),
      .i_wb_dline         (wb_dline),
      .o_wb_ready         (wb_ready),
      .o_int_busy         (int_busy),
      .o_int_dline        (int_dline),
      .o_rd_valid         (rd_valid),
      .o_rd_head          (rd_head),
      .i_rd_pop           (rd_pop),
      .o_wr_valid         (wr_valid),
      .o_wr_head          (wr_head),
      .i_wr_pop           (wr_pop),
      .i_rd_done_valid    (rd_done_valid),
      .i_rd_done          (rd_done),
      .i_wr_done_valid    (wr_done_valid),
      .i_wr_done          (wr_done),
      .o_rrb_release_valid(rrb_release_valid),
      .o_rrb_release_slot (rrb_release_slot),
      .o_rsp_valid        (rsp_valid),
      .o_rsp              (rsp),
      .i_rsp_ready        (rsp_ready),
      .o_wdb_release_valid(wdb_release_valid),
      .o_wdb_release_slot (wdb_release_slot),
      .o_err_valid        (trk_err_valid),
      .o_err              (trk_err),
      .o_look_valid       (look_valid),
      .o_look             (look),
      .i_look_ready       (look_ready),
      .i_res_valid        (res_valid),
      .i_res              (res),
      .i_set_free_valid   (set_free_valid),
      .i_set_free_set     (set_free_set),
      .i_snoop_done_valid (snoop_done_valid),
      .i_snoop_done       (snoop_done),
      .i_swe_valid        (swe_valid),
      .i_swe              (swe),
      .o_swe_ready        (swe_ready),
      .o_sweep_trk_busy   (sweep_trk_busy),
      .i_leave_query_valid(leave_query_valid),
      .i_leave_query_host (leave_query_host),
      .i_leave_query_shx  (leave_query_shx),
      .o_leave_busy       (leave_busy),
      .o_leave_snooped    (leave_snooped),
      .o_stale_wb         (stale_wb),
      .o_evict_taken      (evict_taken),
      .o_err_valid_glob   (trk_glob_err_valid),
      .o_err_glob         (trk_glob_err),
      .o_err_drop_glob    (trk_glob_err_drop)
  );

  jpm_coh #(
      .EXTENT_LOG2(EXTENT_LOG2),
      .DEVICE_LOG2(DEVICE_LOG2),
      .FILTER_SETS(FILTER_SETS),
      .FILTER_WAYS(FILTER_WAYS)
  ) u_coh (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_look_valid       (look_valid),
      .i_look             (look),
      .o_look_ready       (look_ready),
      .o_res_valid        (res_valid),
      .o_res              (res),
      .o_set_free_valid   (set_free_valid),
      .o_set_free_set     (set_free_set),
      .o_snoop_done_valid (snoop_done_valid),
      .o_snoop_done       (snoop_done),
      .i_shx              (shx),
      .i_sweep_valid      (sweep_valid),
      .i_sweep_host       (sweep_host),
      .i_sweep_leave      (sweep_leave),
      .i_sweep_shx        (sweep_shx),
      .o_sweep_ready      (sweep_ready),
      .o_sweep_done       (sweep_done),
      .o_swe_valid        (swe_valid),
      .o_swe              (swe),
      .i_swe_ready        (swe_ready),
      .i_sweep_trk_busy   (sweep_trk_busy),
      .i_coh_clear        (coh_clear),
      .o_snoop_valid      (snoop_valid),
      .o_snoop            (snoop),
      .i_snoop_ready      (snoop_ready),
      .i_snoop_ans_valid  (snoop_ans_valid),
      .i_snoop_ans        (snoop_ans),
      .o_snoop_drop_valid (snoop_drop_valid),
      .o_snoop_drop_slot  (snoop_drop_slot),
      .o_coh_fail         (coh_fail),
      .o_coh_reason       (coh_reason),
      .i_fail_stop        (fail_stop),
      .i_snoop_ans_pending(snoop_ans_pending),
      .i_flit_running     (flit_running),
      .i_snoop_credit_full(snoop_credit_full),
      .i_snoop_timeout    (cfg.snoop_timeout),
      .o_clearing         (coh_clearing),
      .o_lost             (coh_lost),
      .o_snoops_out       (snoops_out),
      .o_snoop_sent       (snoop_sent),
      .o_snoop_data       (snoop_data),
      .o_sram_sec         (filter_sec),
      .o_err_valid        (coh_err_valid),
      .o_err              (coh_err)
  );

  jpm_mem u_mem (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg),
      .o_axi_awvalid      (o_axi_awvalid),
      .i_axi_awready      (i_axi_awready),
      .o_axi_awid         (o_axi_awid),
      .o_axi_awaddr       (o_axi_awaddr),
      .o_axi_awlen        (o_axi_awlen),
      .o_axi_awsize       (o_axi_awsize),
      .o_axi_awburst      (o_axi_awburst),
      .o_axi_wvalid       (o_axi_wvalid),
      .i_axi_wready       (i_axi_wready),
      .o_axi_wdata        (o_axi_wdata),
      .o_axi_wstrb        (o_axi_wstrb),
      .o_axi_wlast        (o_axi_wlast),
      .o_axi_wuser        (o_axi_wuser),
      .i_axi_bvalid       (i_axi_bvalid),
      .o_axi_bready       (o_axi_bready),
      .i_axi_bid          (i_axi_bid),
      .i_axi_bresp        (i_axi_bresp),
      .o_axi_arvalid      (o_axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .o_axi_arid         (o_axi_arid),
      .o_axi_araddr       (o_axi_araddr),
      .o_axi_arlen        (o_axi_arlen),
      .o_axi_arsize       (o_axi_arsize),
      .o_axi_arburst      (o_axi_arburst),
      .i_axi_rvalid       (i_axi_rvalid),
      .o_axi_rready       (o_axi_rready),
      .i_axi_rid          (i_axi_rid),
      .i_axi_rdata        (i_axi_rdata),
      .i_axi_rresp        (i_axi_rresp),
      .i_axi_rlast        (i_axi_rlast),
      .i_axi_ruser        (i_axi_ruser),
      .i_rd_valid         (rd_valid),
      .i_rd_head          (rd_head),
      .o_rd_pop           (rd_pop),
      .i_wr_valid         (wr_valid),
      .i_wr_head          (wr_head),
      .o_wr_pop           (wr_pop),
      .o_rd_done_valid    (rd_done_valid),
      .o_rd_done          (rd_done),
      .o_wr_done_valid    (wr_done_valid),
      .o_wr_done          (wr_done),
      .i_rrb_release_valid(rrb_release_valid),
      .i_rrb_release_slot (rrb_release_slot),
      .o_rrb_held         (rrb_held),
      .o_wdb_rd_valid     (wdb_rd_valid),
      .o_wdb_rd_slot      (wdb_rd_slot),
      .o_wdb_rd_last      (wdb_rd_last),
      .i_wdb_rd_data      (wdb_rd_data),
      .i_wdb_rd_mask      (wdb_rd_mask),
      .i_wdb_rd_error     (wdb_rd_error),
      .i_egr_valid        (egr_valid),
      .i_egr_port         (egr_port),
      .i_egr_slot         (egr_slot),
      .o_egr_ready        (egr_ready),
      .o_egr_data_valid   (egr_data_valid),
      .o_egr_data         (egr_data),
      .o_egr_poison       (egr_poison),
      .i_scr_valid        (scr_valid),
      .i_scr_req          (scr_req),
      .o_scr_ready        (scr_ready),
      .o_scr_rsp_valid    (scr_rsp_valid),
      .o_scr_rsp          (scr_rsp),
      .o_wb_valid         (mem_wb_valid),
      .o_wb_dline         (mem_wb_dline),
      .o_err_valid        (mem_err_valid),
      .o_err              (mem_err),
      .o_err_lost         (mem_err_lost),
      .o_sram_sec         (mem_sram_sec)
  );

  jpm_scrub #(
      .EXTENT_LOG2 (EXTENT_LOG2),
      .DEVICE_LOG2 (DEVICE_LOG2),
      .INT_TRACKERS(INT_TRK)
  ) u_scrub (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_zero_valid     (zero_valid),
      .i_zero_ext       (zero_ext),
      .o_zero_ready     (zero_ready),
      .o_zero_done_valid(zero_done_valid),
      .o_zero_done_ext  (zero_done_ext),
      .o_own_ext        (own_ext),
      .i_own            (own),
      .o_scr_valid      (scr_valid),
      .o_scr_req        (scr_req),
      .i_scr_ready      (scr_ready),
      .i_scr_rsp_valid  (scr_rsp_valid),
      .i_scr_rsp        (scr_rsp),
      .i_wb_valid       (mem_wb_valid),
      .i_wb_dline       (mem_wb_dline),
      .o_wb_valid       (wb_valid),
      .o_wb_dline       (wb_dline),
      .i_wb_ready       (wb_ready),
      .i_int_busy       (int_busy),
      .i_int_dline      (int_dline),
      .o_patrol_count   (patrol_count),
      .o_writeback_count(writeback_count),
      .o_drop_count     (drop_count),
      .o_err_valid      (scrub_err_valid),
      .o_err            (scrub_err)
  );

  // Collect global error records: the memory managers, then scrub. The register block
  // queues the filter slices' records and then the tracker unit's after these.
  assign glob_err_valid = {scrub_err_valid, mem_err_valid};
  assign glob_err = {scrub_err, mem_err};

  jpm_csr u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_cfg            (cfg),
      .o_cmd_valid      (cmd_valid),
      .o_cmd            (cmd),
      .i_cmd_done       (cmd_done),
      .i_cmd_result     (cmd_result),
      .o_state_sel      (state_sel),
      .i_state          (ext_state),
      .i_init_done      (init_done),
      .i_link_status    (link_status),
      .i_prbs_count     (prbs_count),
      .i_port_events    (port_events),
      .o_port_rst_n     (csr_port_rst_n),
      .i_host_busy      (host_busy),
      .i_rrb_held       (rrb_held),
      .i_host_err_valid (host_err_valid),
      .i_host_err       (host_err),
      .i_glob_err_valid (glob_err_valid),
      .i_glob_err       (glob_err),
      .i_glob_err_lost  (mem_err_lost),
      .i_patrol_count   (patrol_count),
      .i_writeback_count(writeback_count),
      .i_drop_count     (drop_count),
      .i_dec_sec        (dec_sram_sec),
      .i_wdb_sec        (port_sram_sec),
      .i_ingress_sec    (ingress_sram_sec),
      .i_mem_sec        (mem_sram_sec),
      .o_irq_host       (o_irq_host),
      .o_irq_global     (o_irq_global),
      .i_shx            (shx),
      .i_shx_used       (shx_used),
      .i_coh_clearing   (coh_clearing),
      .i_coh_lost       (coh_lost),
      .i_snoops_out     (snoops_out),
      .i_snoop_sent     (snoop_sent),
      .i_snoop_data     (snoop_data),
      .i_filter_sec     (filter_sec),
      .i_coh_err_valid  (coh_err_valid),
      .i_coh_err        (coh_err),
      .i_stale_wb       (stale_wb),
      .i_evict_taken    (evict_taken),
      .i_trk_err_valid  (trk_glob_err_valid),
      .i_trk_err        (trk_glob_err),
      .i_trk_err_drop   (trk_glob_err_drop),
      .i_snoop_data_held(snoop_data_held),
      .i_sweep_busy     (sweep_busy)
  );

  // Assertions
  if (FILTER_SETS < 1 || FILTER_SETS > FILTER_SETS_MAX || (FILTER_SETS & (FILTER_SETS - 1)) != 0)
  begin : g_filter_sets_check
    $error("FILTER_SETS must be a power of two from 1 to %0d", FILTER_SETS_MAX);
  end
  if (FILTER_WAYS < 1 || FILTER_WAYS > FILTER_WAYS_MAX) begin : g_filter_ways_check
    $error("FILTER_WAYS must be from 1 to %0d", FILTER_WAYS_MAX);
  end

endmodule
