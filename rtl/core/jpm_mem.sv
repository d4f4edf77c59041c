// AXI4 managers, RRBs and crossbars

module jpm_mem
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Only the arbiter weights matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // Ready lists from jpm_trk
    input  logic   [NUM_AXI-1:0][NUM_SRC-1:0] i_rd_valid,
    input  issue_t [NUM_AXI-1:0][NUM_SRC-1:0] i_rd_head,
    output logic   [NUM_AXI-1:0][NUM_SRC-1:0] o_rd_pop,
    input  logic   [NUM_AXI-1:0][NUM_SRC-1:0] i_wr_valid,
    input  issue_t [NUM_AXI-1:0][NUM_SRC-1:0] i_wr_head,
    output logic   [NUM_AXI-1:0][NUM_SRC-1:0] o_wr_pop,

    // Completions to jpm_trk
    output logic     [  NUM_AXI-1:0] o_rd_done_valid,
    output rd_done_t [  NUM_AXI-1:0] o_rd_done,
    output logic     [  NUM_AXI-1:0] o_wr_done_valid,
    output wr_done_t [  NUM_AXI-1:0] o_wr_done,
    input  logic     [  NUM_AXI-1:0] i_rrb_release_valid,
    input  rrb_idx_t [  NUM_AXI-1:0] i_rrb_release_slot,
    output logic     [NUM_HOSTS-1:0] o_rrb_held,

    // WDB fetch crossbar
    output logic     [NUM_HOSTS-1:0] o_wdb_rd_valid,
    output wdb_idx_t [NUM_HOSTS-1:0] o_wdb_rd_slot,
    output logic     [NUM_HOSTS-1:0] o_wdb_rd_last,
    input  line_t    [NUM_HOSTS-1:0] i_wdb_rd_data,
    input  mask_t    [NUM_HOSTS-1:0] i_wdb_rd_mask,
    input  logic     [NUM_HOSTS-1:0] i_wdb_rd_error,

    // Egress crossbar
    input  logic     [NUM_HOSTS-1:0]      i_egr_valid,
    input  logic     [NUM_HOSTS-1:0][1:0] i_egr_port,
    input  rrb_idx_t [NUM_HOSTS-1:0]      i_egr_slot,
    output logic     [NUM_HOSTS-1:0]      o_egr_ready,
    output logic     [NUM_HOSTS-1:0]      o_egr_data_valid,
    output line_t    [NUM_HOSTS-1:0]      o_egr_data,
    output logic     [NUM_HOSTS-1:0]      o_egr_poison,

    // Scrub engine
    input  logic       [NUM_AXI-1:0] i_scr_valid,
    input  scrub_req_t [NUM_AXI-1:0] i_scr_req,
    output logic       [NUM_AXI-1:0] o_scr_ready,
    output logic       [NUM_AXI-1:0] o_scr_rsp_valid,
    output scrub_rsp_t [NUM_AXI-1:0] o_scr_rsp,
    output logic       [NUM_AXI-1:0] o_wb_valid,
    output dline_t     [NUM_AXI-1:0] o_wb_dline,

    output logic     [NUM_AXI-1:0]       o_err_valid,
    output err_rec_t [NUM_AXI-1:0]       o_err,
    output logic     [NUM_AXI-1:0][ 3:0] o_err_lost,
    // Corrections per manager: write table, read table, RRB from bit 2
    output logic     [NUM_AXI-1:0][ 2:0] o_sram_sec
);

  localparam logic [2:0] AXSIZE_LINE = 3'd6;
  localparam logic [1:0] AXBURST_INCR = 2'b01;

  logic run_r;
  logic [HOST_W-1:0] phase_r;
  logic [NUM_AXI-1:0][HOST_W-1:0] wdb_host_r;
  logic [NUM_AXI-1:0] port_wdb_valid;
  wdb_idx_t [NUM_AXI-1:0] port_wdb_slot;
  logic [NUM_AXI-1:0] rrb_busy;
  logic [NUM_AXI-1:0] egr_read;
  rrb_idx_t [NUM_AXI-1:0] egr_read_slot;
  line_t [NUM_AXI-1:0] egr_port_data;
  logic [NUM_AXI-1:0] egr_port_ded;
  logic [NUM_AXI-1:0][NUM_HOSTS-1:0] port_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Fixed burst fields
  always_comb begin
    for (int port = 0; port < NUM_AXI; port++) begin
      o_axi_awlen[port]   = '0;
      o_axi_awsize[port]  = AXSIZE_LINE;
      o_axi_awburst[port] = AXBURST_INCR;
      o_axi_arlen[port]   = '0;
      o_axi_arsize[port]  = AXSIZE_LINE;
      o_axi_arburst[port] = AXBURST_INCR;
      o_axi_wstrb[port]   = '1;
      o_axi_wlast[port]   = 1'b1;
    end
  end

  // WDB fetch slots: port p reads the WDB of host (phase + p) mod 4, so every WDB gives
  // one read per cycle and no two ports meet on one WDB.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  // Register each port's next WDB host, a step ahead of the phase, to keep the adder off
  // the issue arbitration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < NUM_AXI; port++) wdb_host_r[port] <= HOST_W'(port + 1);
    end else begin
      for (int port = 0; port < NUM_AXI; port++) wdb_host_r[port] <= phase_r + HOST_W'(port + 2);
    end
  end

  always_comb begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      o_wdb_rd_valid[host] = port_wdb_valid[HOST_W'(host)-phase_r];
      o_wdb_rd_slot[host]  = port_wdb_slot[HOST_W'(host)-phase_r];
    end
    o_wdb_rd_last = o_wdb_rd_valid;
  end

  // Egress arbitration, round-robin per RRB among the packers that ask for it
  logic [NUM_AXI-1:0][HOST_W-1:0] egr_last_r;
  logic [NUM_AXI-1:0][HOST_W-1:0] egr_winner;
  logic [NUM_AXI-1:0] egr_found;
  logic [NUM_HOSTS-1:0] egr_ask;

  always_comb begin
    o_egr_ready = '0;
    for (int port = 0; port < NUM_AXI; port++) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        egr_ask[host] = run_r && i_egr_valid[host] && i_egr_port[host] == 2'(port);
      end
      egr_found[port]  = 1'b0;
      egr_winner[port] = '0;
      for (int offset = NUM_HOSTS; offset >= 1; offset--) begin
        if (egr_ask[egr_last_r[port]+HOST_W'(offset)]) begin
          egr_found[port]  = 1'b1;
          egr_winner[port] = egr_last_r[port] + HOST_W'(offset);
        end
      end
      egr_read[port] = egr_found[port] && !rrb_busy[port];
      egr_read_slot[port] = i_egr_slot[egr_winner[port]];
      if (egr_read[port]) o_egr_ready[egr_winner[port]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egr_last_r <= '0;
    end else begin
      for (int port = 0; port < NUM_AXI; port++) begin
        if (egr_read[port]) egr_last_r[port] <= egr_winner[port];
      end
    end
  end

  // Route RRB data to the packers
  logic [NUM_HOSTS-1:0] egr_pending_r;
  logic [NUM_HOSTS-1:0][1:0] egr_from_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egr_pending_r    <= '0;
      o_egr_data_valid <= '0;
    end else begin
      egr_pending_r    <= o_egr_ready;
      o_egr_data_valid <= egr_pending_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      egr_from_r[host]   <= i_egr_port[host];
      o_egr_data[host]   <= egr_port_data[egr_from_r[host]];
      o_egr_poison[host] <= egr_port_ded[egr_from_r[host]];
    end
  end

  // Managers
  for (genvar port = 0; port < NUM_AXI; port++) begin : g_port
    jpm_mem_port #(
        .PORT(port)
    ) u_port (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_weight           (i_cfg.arb_weight),
        .o_awvalid          (o_axi_awvalid[port]),
        .i_awready          (i_axi_awready[port]),
        .o_awid             (o_axi_awid[port]),
        .o_awaddr           (o_axi_awaddr[port]),
        .o_wvalid           (o_axi_wvalid[port]),
        .i_wready           (i_axi_wready[port]),
        .o_wdata            (o_axi_wdata[port]),
        .o_wuser            (o_axi_wuser[port]),
        .i_bvalid           (i_axi_bvalid[port]),
        .o_bready           (o_axi_bready[port]),
        .i_bid              (i_axi_bid[port]),
        .i_berror           (i_axi_bresp[port][1]),
        .o_arvalid          (o_axi_arvalid[port]),
        .i_arready          (i_axi_arready[port]),
        .o_arid             (o_axi_arid[port]),
        .o_araddr           (o_axi_araddr[port]),
        .i_rvalid           (i_axi_rvalid[port]),
        .o_rready           (o_axi_rready[port]),
        .i_rid              (i_axi_rid[port]),
        .i_rdata            (i_axi_rdata[port]),
        .i_rerror           (i_axi_rresp[port][1]),
        .i_ruser            (i_axi_ruser[port]),
        .i_rd_valid         (i_rd_valid[port]),
        .i_rd_head          (i_rd_head[port]),
        .o_rd_pop           (o_rd_pop[port]),
        .i_wr_valid         (i_wr_valid[port]),
        .i_wr_head          (i_wr_head[port]),
        .o_wr_pop           (o_wr_pop[port]),
        .o_rd_done_valid    (o_rd_done_valid[port]),
        .o_rd_done          (o_rd_done[port]),
        .o_wr_done_valid    (o_wr_done_valid[port]),
        .o_wr_done          (o_wr_done[port]),
        .i_rrb_release_valid(i_rrb_release_valid[port]),
        .i_rrb_release_slot (i_rrb_release_slot[port]),
        .o_rrb_held         (port_held[port]),
        .i_wdb_host         (wdb_host_r[port]),
        .o_wdb_rd_valid     (port_wdb_valid[port]),
        .o_wdb_rd_slot      (port_wdb_slot[port]),
        .i_wdb_rd_data      (i_wdb_rd_data),
        .i_wdb_rd_mask      (i_wdb_rd_mask),
        .i_wdb_rd_error     (i_wdb_rd_error),
        .o_rrb_busy         (rrb_busy[port]),
        .i_egr_valid        (egr_read[port]),
        .i_egr_slot         (egr_read_slot[port]),
        .o_egr_data         (egr_port_data[port]),
        .o_egr_ded          (egr_port_ded[port]),
        .i_scr_valid        (i_scr_valid[port]),
        .i_scr_req          (i_scr_req[port]),
        .o_scr_ready        (o_scr_ready[port]),
        .o_scr_rsp_valid    (o_scr_rsp_valid[port]),
        .o_scr_rsp          (o_scr_rsp[port]),
        .o_wb_valid         (o_wb_valid[port]),
        .o_wb_dline         (o_wb_dline[port]),
        .o_err_valid        (o_err_valid[port]),
        .o_err              (o_err[port]),
        .o_err_lost         (o_err_lost[port]),
        .o_sram_sec         (o_sram_sec[port])
    );
  end

  always_comb begin
    o_rrb_held = '0;
    for (int port = 0; port < NUM_AXI; port++) o_rrb_held |= port_held[port];
  end


  // Assertions
  a_egr_one_per_packer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      egr_read
  ) || $countones(
      o_egr_ready
  ) == $countones(
      egr_read
  ));
  a_rlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((i_axi_rvalid & o_axi_rready & ~i_axi_rlast) == '0));
  a_egr_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_egr_ready & ~i_egr_valid) == '0);
  for (genvar port = 0; port < NUM_AXI; port++) begin : g_wdb_assert
    a_wdb_host_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     wdb_host_r[port] == phase_r + HOST_W'(port + 1));
  end

endmodule
