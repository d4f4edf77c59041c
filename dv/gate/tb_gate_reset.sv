// Netlist reset from unknown state

module tb_gate_reset;

  import jpm_pkg::*;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   unknown_cycles = 0;

  // PHY
  logic [NUM_HOSTS-1:0][NUM_LANES-1:0][LANE_W-1:0] rx_data;
  logic [NUM_HOSTS-1:0][NUM_LANES-1:0]             rx_valid;
  logic [NUM_HOSTS-1:0]                            rx_phy_ready;
  logic [NUM_HOSTS-1:0][NUM_LANES-1:0][LANE_W-1:0] tx_data;
  logic [NUM_HOSTS-1:0][NUM_LANES-1:0]             tx_valid;
  logic [NUM_HOSTS-1:0]                            tx_phy_ready;

  // AXI
  logic [NUM_AXI-1:0]                   awvalid;
  logic [NUM_AXI-1:0]                   awready;
  logic [NUM_AXI-1:0][    AXI_ID_W-1:0] awid;
  logic [NUM_AXI-1:0][  AXI_ADDR_W-1:0] awaddr;
  logic [NUM_AXI-1:0][             7:0] awlen;
  logic [NUM_AXI-1:0][             2:0] awsize;
  logic [NUM_AXI-1:0][             1:0] awburst;
  logic [NUM_AXI-1:0]                   wvalid;
  logic [NUM_AXI-1:0]                   wready;
  logic [NUM_AXI-1:0][  AXI_DATA_W-1:0] wdata;
  logic [NUM_AXI-1:0][AXI_DATA_W/8-1:0] wstrb;
  logic [NUM_AXI-1:0]                   wlast;
  logic [NUM_AXI-1:0][  AXI_USER_W-1:0] wuser;
  logic [NUM_AXI-1:0]                   bvalid;
  logic [NUM_AXI-1:0]                   bready;
  logic [NUM_AXI-1:0][    AXI_ID_W-1:0] bid;
  logic [NUM_AXI-1:0][             1:0] bresp;
  logic [NUM_AXI-1:0]                   arvalid;
  logic [NUM_AXI-1:0]                   arready;
  logic [NUM_AXI-1:0][    AXI_ID_W-1:0] arid;
  logic [NUM_AXI-1:0][  AXI_ADDR_W-1:0] araddr;
  logic [NUM_AXI-1:0][             7:0] arlen;
  logic [NUM_AXI-1:0][             2:0] arsize;
  logic [NUM_AXI-1:0][             1:0] arburst;
  logic [NUM_AXI-1:0]                   rvalid;
  logic [NUM_AXI-1:0]                   rready;
  logic [NUM_AXI-1:0][    AXI_ID_W-1:0] rid;
  logic [NUM_AXI-1:0][  AXI_DATA_W-1:0] rdata;
  logic [NUM_AXI-1:0][             1:0] rresp;
  logic [NUM_AXI-1:0]                   rlast;
  logic [NUM_AXI-1:0][  AXI_USER_W-1:0] ruser;

  // APB and interrupts
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic [NUM_HOSTS-1:0]  irq_host;
  logic                  irq_global;

  always #1 clk = !clk;

  jpm_top u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_data     (rx_data),
      .i_rx_valid    (rx_valid),
      .i_rx_phy_ready(rx_phy_ready),
      .o_tx_data     (tx_data),
      .o_tx_valid    (tx_valid),
      .i_tx_phy_ready(tx_phy_ready),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (wready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .o_axi_wuser   (wuser),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     (bid),
      .i_axi_bresp   (bresp),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (rresp),
      .i_axi_rlast   (rlast),
      .i_axi_ruser   (ruser),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_irq_host    (irq_host),
      .o_irq_global  (irq_global)
  );

  // Hold every input idle
  initial begin
    rx_data      = '0;
    rx_valid     = '0;
    rx_phy_ready = '0;
    tx_phy_ready = '1;
    awready      = '0;
    wready       = '0;
    bvalid       = '0;
    bid          = '0;
    bresp        = '0;
    arready      = '0;
    rvalid       = '0;
    rid          = '0;
    rdata        = '0;
    rresp        = '0;
    rlast        = '0;
    ruser        = '0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
  end

  // Collect the control outputs
  function automatic logic [1023:0] control_outputs();
    return {
      tx_valid, awvalid, wvalid, wlast, bready, arvalid, rready, pready, pslverr, irq_host, irq_global
    };
  endfunction

  // Reset, then watch the control outputs
  initial begin
    $display("gate reset: reset held for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    $display("gate reset: reset released, watching %0d cycles", WATCH_CYCLES);
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control_outputs())) begin
        unknown_cycles++;
        if (unknown_cycles <= 10) begin
          $error("gate reset: cycle %0d after reset, tx_valid %b awvalid %b wvalid %b wlast %b bready %b arvalid %b rready %b pready %b pslverr %b irq %b %b",
                 cycle, tx_valid, awvalid, wvalid, wlast, bready, arvalid, rready, pready, pslverr,
                 irq_host, irq_global);
        end
      end
    end
    $display("gate reset: %0d of %0d cycles had an unknown control output", unknown_cycles,
             WATCH_CYCLES);
    if (unknown_cycles == 0) begin
      $display("gate reset: 1 passed, 0 failed");
    end else begin
      $error("gate reset: 0 passed, 1 failed");
    end
    $finish;
  end

endmodule
