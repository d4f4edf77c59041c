// Top-level testbench

// A test line can shrink the extents further with -GEXTENT_LOG2 and -GDEVICE_LOG2, and the
// snoop filter with -GFILTER_SETS and -GFILTER_WAYS
module tb_top #(
    parameter int EXTENT_LOG2 = 12,
    parameter int DEVICE_LOG2 = 23,
    parameter int FILTER_SETS = 512,
    parameter int FILTER_WAYS = 8
);

  import jpm_tb_pkg::*;
  import jpm_tb_ecc_pkg::*;
  import jpm_tb_model_pkg::*;
  import jpm_tb_regs_pkg::*;
  import jpm_tb_coh_pkg::*;

  localparam int HOSTS = 4;
  localparam int PORTS = 4;
  localparam int LINES_PER_EXTENT = 1 << (EXTENT_LOG2 - 6);
  localparam int NUM_EXTENTS = 1 << (DEVICE_LOG2 - EXTENT_LOG2);

  logic                                  clk = 0;
  logic                                  rst_n = 0;
  bit                                    rst_q = 1;
  longint                                cycle = 0;
  longint                                watchdog_limit = 400000;
  int                                    errors = 0;
  bit                                    finishing = 0;
  jpm_tb_model                           model;
  jpm_tb_coh_check                       coh;

  // Traffic settings, changed by the tests
  int                                    targets           [HOSTS][$];
  int                                    max_outstanding = 192;
  int                                    hot_pct = 25;
  int                                    issue_gap = 0;
  int                                    avoid_axi_port = -1;
  bit                                    stop_traffic = 0;
  int                                    traffic_left      [HOSTS];
  int                                    traffic_sent      [HOSTS];
  int                                    traffic_read_pct  [HOSTS];
  int                                    traffic_part_pct  [HOSTS];
  int                                    traffic_seed      [HOSTS];
  tb_req_t                               send_q            [HOSTS][$];

  // PHY
  logic [HOSTS-1:0][ 8:0][63:0]          rx_data;
  logic [HOSTS-1:0][ 8:0]                rx_valid;
  logic [HOSTS-1:0]                      rx_phy_ready;
  logic [HOSTS-1:0][ 8:0][63:0]          tx_data;
  logic [HOSTS-1:0][ 8:0]                tx_valid;
  logic [HOSTS-1:0]                      tx_phy_ready;
  logic [HOSTS-1:0]                      link_up;

  // AXI
  logic [PORTS-1:0]                      awvalid;
  logic [PORTS-1:0]                      awready;
  logic [PORTS-1:0][ 5:0]                awid;
  logic [PORTS-1:0][39:0]                awaddr;
  logic [PORTS-1:0][ 7:0]                awlen;
  logic [PORTS-1:0][ 2:0]                awsize;
  logic [PORTS-1:0][ 1:0]                awburst;
  logic [PORTS-1:0]                      wvalid;
  logic [PORTS-1:0]                      wready;
  logic [PORTS-1:0][511:0]               wdata;
  logic [PORTS-1:0][63:0]                wstrb;
  logic [PORTS-1:0]                      wlast;
  logic [PORTS-1:0][127:0]               wuser;
  logic [PORTS-1:0]                      bvalid;
  logic [PORTS-1:0]                      bready;
  logic [PORTS-1:0][ 5:0]                bid;
  logic [PORTS-1:0][ 1:0]                bresp;
  logic [PORTS-1:0]                      arvalid;
  logic [PORTS-1:0]                      arready;
  logic [PORTS-1:0][ 5:0]                arid;
  logic [PORTS-1:0][39:0]                araddr;
  logic [PORTS-1:0][ 7:0]                arlen;
  logic [PORTS-1:0][ 2:0]                arsize;
  logic [PORTS-1:0][ 1:0]                arburst;
  logic [PORTS-1:0]                      rvalid;
  logic [PORTS-1:0]                      rready;
  logic [PORTS-1:0][ 5:0]                rid;
  logic [PORTS-1:0][511:0]               rdata;
  logic [PORTS-1:0][ 1:0]                rresp;
  logic [PORTS-1:0]                      rlast;
  logic [PORTS-1:0][127:0]               ruser;

  // APB and interrupts
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic [11:0]                           paddr;
  logic [31:0]                           pwdata;
  logic [31:0]                           prdata;
  logic                                  pready;
  logic                                  pslverr;
  logic [HOSTS-1:0]                      irq_host;
  logic                                  irq_global;

  always #1 clk = !clk;

`ifdef VERILATOR
  // Hand the reset to the DUT at the falling edge. Tests drive rst_n from
  // their tasks, and Verilator evaluates every comb block that reads a signal
  // written by a task once more at each clock edge. Every rising edge still
  // sees the reset that the test set after the edge before. The other
  // simulator keeps the direct connection, because a further process there
  // moves the random seeds of all the others.
  logic dut_rst_n = 0;
  always @(negedge clk) dut_rst_n <= rst_n;
`endif

  jpm_top #(
      .EXTENT_LOG2(EXTENT_LOG2),
      .DEVICE_LOG2(DEVICE_LOG2),
      .FILTER_SETS(FILTER_SETS),
      .FILTER_WAYS(FILTER_WAYS)
  ) u_dut (
      .i_clk         (clk),
`ifdef VERILATOR
      .i_rst_n       (dut_rst_n),
`else
      .i_rst_n       (rst_n),
`endif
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

  // Host link partners, each answering into the model
  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    jpm_tb_host #(
        .HOST(h)
    ) u_host (
        .i_clk             (clk),
        .i_rst_n           (rst_n),
        .i_dut_tx_data     (tx_data[h]),
        .i_dut_tx_valid    (tx_valid[h]),
        .o_dut_tx_phy_ready(tx_phy_ready[h]),
        .o_dut_rx_data     (rx_data[h]),
        .o_dut_rx_valid    (rx_valid[h]),
        .o_dut_rx_phy_ready(rx_phy_ready[h])
    );

    assign link_up[h] = u_host.link_up;

    // Show the checker what this host's cache sent and received
    always @(posedge clk) begin
      while (u_host.cache.events.size() != 0) coh_event(h, u_host.cache.events.pop_front());
    end

    // Drop traffic in reset, because the model forgets it there
    always @(posedge clk) begin
      if (!rst_n) begin
        send_q[h].delete();
        u_host.rsp_q.delete();
      end
      while (send_q[h].size() != 0) u_host.send(send_q[h].pop_front());
      while (u_host.rsp_q.size() != 0) check_host_response(h, u_host.rsp_q.pop_front());
    end

    // Random traffic of this host, started by run_traffic
    initial begin
      forever begin
        @(posedge clk);
        if (stop_traffic) traffic_left[h] = 0;

        // Restart the generator's random sequence, so two runs can send the same traffic
        if (traffic_seed[h] != 0) begin
          void'($urandom(traffic_seed[h]));
          traffic_seed[h] = 0;
        end
        if (traffic_left[h] > 0) begin
          traffic_step(h);
          traffic_left[h]--;
          repeat (issue_gap) @(posedge clk);
        end
      end
    end
  end

  // Memory models, one per AXI port
  for (genvar p = 0; p < PORTS; p++) begin : g_mem
    jpm_tb_axi_mem #(
        .PORT(p),
        .DEVICE_LOG2(DEVICE_LOG2)
    ) u_mem (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_awvalid(awvalid[p]),
        .o_awready(awready[p]),
        .i_awid   (awid[p]),
        .i_awaddr (awaddr[p]),
        .i_awlen  (awlen[p]),
        .i_awsize (awsize[p]),
        .i_awburst(awburst[p]),
        .i_wvalid (wvalid[p]),
        .o_wready (wready[p]),
        .i_wdata  (wdata[p]),
        .i_wstrb  (wstrb[p]),
        .i_wlast  (wlast[p]),
        .i_wuser  (wuser[p]),
        .o_bvalid (bvalid[p]),
        .i_bready (bready[p]),
        .o_bid    (bid[p]),
        .o_bresp  (bresp[p]),
        .i_arvalid(arvalid[p]),
        .o_arready(arready[p]),
        .i_arid   (arid[p]),
        .i_araddr (araddr[p]),
        .i_arlen  (arlen[p]),
        .i_arsize (arsize[p]),
        .i_arburst(arburst[p]),
        .o_rvalid (rvalid[p]),
        .i_rready (rready[p]),
        .o_rid    (rid[p]),
        .o_rdata  (rdata[p]),
        .o_rresp  (rresp[p]),
        .o_rlast  (rlast[p]),
        .o_ruser  (ruser[p])
    );
  end

  // AXI traffic of the shared lines, for the coherence checker
  for (genvar p = 0; p < PORTS; p++) begin : g_axi_watch
    longint         read_line [64][$];
    longint         write_line[$];
    line_data_t     write_data[$];
    line_user_t     write_user[$];

    always @(posedge clk) begin
      if (!rst_n) begin
        for (int id = 0; id < 64; id++) read_line[id].delete();
        write_line.delete();
        write_data.delete();
        write_user.delete();
      end else begin
        if (arvalid[p] && arready[p]) read_line[arid[p]].push_back(longint'(araddr[p] >> 6));
        if (rvalid[p] && rready[p]) begin
          if (read_line[rid[p]].size() == 0) fail($sformatf("axi%0d: R beat of ID %0d with no read open", p, rid[p]));
          else coh.axi_read(p, read_line[rid[p]].pop_front(), rdata[p], ruser[p], cycle);
        end
        if (awvalid[p] && awready[p]) write_line.push_back(longint'(awaddr[p] >> 6));
        if (wvalid[p] && wready[p]) begin
          write_data.push_back(wdata[p]);
          write_user.push_back(wuser[p]);
        end
        while (write_line.size() != 0 && write_data.size() != 0)
          coh.axi_write(p, write_line.pop_front(), write_data.pop_front(), write_user.pop_front(), cycle);
      end
    end
  end

  jpm_tb_probe u_probe ();

  jpm_tb_apb u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  // Test plan cover points, with the link and memory monitors bound into their agents
  jpm_tb_cover #(
      .HOSTS(HOSTS)
  ) u_cover (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_psel   (psel),
      .i_penable(penable),
      .i_pwrite (pwrite),
      .i_paddr  (paddr),
      .i_pwdata (pwdata),
      .i_prdata (prdata),
      .i_pready (pready)
  );

  // Count cycles and check the transmit side in reset
  always @(posedge clk) begin
    cycle++;
    if (!rst_q && tx_valid != '0) fail("o_tx_valid high in reset or in the cycle after it");
    rst_q = rst_n;
    if (cycle > watchdog_limit && !finishing) begin
      fail($sformatf("watchdog: %0d cycles", watchdog_limit));
      finish_test();
    end
  end

  function automatic void fail(string message);
    /*verilator no_inline_task*/
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void measure(string name, real value, string unit, string target);
    $display("MEASURE %s %0.3f %s target %s", name, value, unit, target);
  endfunction

  function automatic void progress(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  task automatic reset_dut(int cycles);
    @(posedge clk);
    rst_n <= 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
  endtask

  // Hand a request to its host at the next clock edge
  function automatic void host_send(int host, tb_req_t request);
    send_q[host].push_back(request);
  endfunction

  task automatic host_set_ber(int host, real ber, int max_burst);
    case (host)
      0: g_host[0].u_host.set_ber(ber, max_burst);
      1: g_host[1].u_host.set_ber(ber, max_burst);
      2: g_host[2].u_host.set_ber(ber, max_burst);
      default: g_host[3].u_host.set_ber(ber, max_burst);
    endcase
  endtask

  function automatic string link_summary(int host);
    case (host)
      0: return $sformatf("CRC1 errors %0d, CRC2 errors %0d, NAKs sent %0d, retrains %0d, flits %0d, replayed %0d",
                          g_host[0].u_host.crc1_errors, g_host[0].u_host.crc2_errors, g_host[0].u_host.naks_sent,
                          g_host[0].u_host.retrains, g_host[0].u_host.flits_sent, g_host[0].u_host.flits_replayed);
      1: return $sformatf("CRC1 errors %0d, CRC2 errors %0d, NAKs sent %0d, retrains %0d, flits %0d, replayed %0d",
                          g_host[1].u_host.crc1_errors, g_host[1].u_host.crc2_errors, g_host[1].u_host.naks_sent,
                          g_host[1].u_host.retrains, g_host[1].u_host.flits_sent, g_host[1].u_host.flits_replayed);
      2: return $sformatf("CRC1 errors %0d, CRC2 errors %0d, NAKs sent %0d, retrains %0d, flits %0d, replayed %0d",
                          g_host[2].u_host.crc1_errors, g_host[2].u_host.crc2_errors, g_host[2].u_host.naks_sent,
                          g_host[2].u_host.retrains, g_host[2].u_host.flits_sent, g_host[2].u_host.flits_replayed);
      default:
      return $sformatf("CRC1 errors %0d, CRC2 errors %0d, NAKs sent %0d, retrains %0d, flits %0d, replayed %0d",
                       g_host[3].u_host.crc1_errors, g_host[3].u_host.crc2_errors, g_host[3].u_host.naks_sent,
                       g_host[3].u_host.retrains, g_host[3].u_host.flits_sent, g_host[3].u_host.flits_replayed);
    endcase
  endfunction

  // Memory settings and counters
  task automatic set_memory(int ready_pct, int gap_pct);
    g_mem[0].u_mem.ready_pct = ready_pct;
    g_mem[1].u_mem.ready_pct = ready_pct;
    g_mem[2].u_mem.ready_pct = ready_pct;
    g_mem[3].u_mem.ready_pct = ready_pct;
    g_mem[0].u_mem.resp_gap_pct = gap_pct;
    g_mem[1].u_mem.resp_gap_pct = gap_pct;
    g_mem[2].u_mem.resp_gap_pct = gap_pct;
    g_mem[3].u_mem.resp_gap_pct = gap_pct;
  endtask

  task automatic set_device_fault(int pct, int device, fault_kind_e kind, int second_device);
    g_mem[0].u_mem.device_fault_pct = pct;
    g_mem[1].u_mem.device_fault_pct = pct;
    g_mem[2].u_mem.device_fault_pct = pct;
    g_mem[3].u_mem.device_fault_pct = pct;
    g_mem[0].u_mem.device_fault_dev = device;
    g_mem[1].u_mem.device_fault_dev = device;
    g_mem[2].u_mem.device_fault_dev = device;
    g_mem[3].u_mem.device_fault_dev = device;
    g_mem[0].u_mem.device_fault_kind = kind;
    g_mem[1].u_mem.device_fault_kind = kind;
    g_mem[2].u_mem.device_fault_kind = kind;
    g_mem[3].u_mem.device_fault_kind = kind;
    g_mem[0].u_mem.device_fault_dev2 = second_device;
    g_mem[1].u_mem.device_fault_dev2 = second_device;
    g_mem[2].u_mem.device_fault_dev2 = second_device;
    g_mem[3].u_mem.device_fault_dev2 = second_device;
  endtask

  function automatic longint memory_lines();
    return g_mem[0].u_mem.reads + g_mem[0].u_mem.writes + g_mem[1].u_mem.reads + g_mem[1].u_mem.writes +
        g_mem[2].u_mem.reads + g_mem[2].u_mem.writes + g_mem[3].u_mem.reads + g_mem[3].u_mem.writes;
  endfunction

  function automatic longint memory_reads();
    return g_mem[0].u_mem.reads + g_mem[1].u_mem.reads + g_mem[2].u_mem.reads + g_mem[3].u_mem.reads;
  endfunction

  function automatic longint memory_corrected();
    return g_mem[0].u_mem.corrected_reads + g_mem[1].u_mem.corrected_reads + g_mem[2].u_mem.corrected_reads +
        g_mem[3].u_mem.corrected_reads;
  endfunction

  function automatic longint memory_writebacks();
    return g_mem[0].u_mem.writebacks + g_mem[1].u_mem.writebacks + g_mem[2].u_mem.writebacks +
        g_mem[3].u_mem.writebacks;
  endfunction

  function automatic longint memory_unwritten_corrections();
    return g_mem[0].u_mem.corrected_lines.num() + g_mem[1].u_mem.corrected_lines.num() +
        g_mem[2].u_mem.corrected_lines.num() + g_mem[3].u_mem.corrected_lines.num();
  endfunction

  function automatic longint memory_poison_writes();
    return g_mem[0].u_mem.poison_writes + g_mem[1].u_mem.poison_writes + g_mem[2].u_mem.poison_writes +
        g_mem[3].u_mem.poison_writes;
  endfunction

  // Memory latency of the read that finished last
  function automatic longint memory_last_read_latency(longint reads_before[PORTS]);
    if (g_mem[0].u_mem.reads != reads_before[0]) return g_mem[0].u_mem.last_read_latency;
    if (g_mem[1].u_mem.reads != reads_before[1]) return g_mem[1].u_mem.last_read_latency;
    if (g_mem[2].u_mem.reads != reads_before[2]) return g_mem[2].u_mem.last_read_latency;
    return g_mem[3].u_mem.last_read_latency;
  endfunction

  function automatic void memory_read_counts(output longint counts[PORTS]);
    counts[0] = g_mem[0].u_mem.reads;
    counts[1] = g_mem[1].u_mem.reads;
    counts[2] = g_mem[2].u_mem.reads;
    counts[3] = g_mem[3].u_mem.reads;
  endfunction

  // A fault on every read of one device line
  function automatic void set_line_fault(longint device_line, int devices, fault_kind_e kind, int dev_a,
                                         int dev_b, bit axi_error);
    line_fault_t fault;
    fault.devices = devices;
    fault.kind = kind;
    fault.dev_a = dev_a;
    fault.dev_b = dev_b;
    fault.flip_a = random_flip();
    fault.flip_b = random_flip();
    fault.axi_error = axi_error;
    line_faults[device_line] = fault;
  endfunction

  function automatic void clear_line_fault(longint device_line);
    line_faults.delete(device_line);
  endfunction

  // Registers
  task automatic apb_write(bit [11:0] addr, bit [31:0] data);
    /*verilator no_inline_task*/
    bit slverr;
    u_apb.write(addr, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on write of %h", addr));
  endtask

  task automatic apb_read(bit [11:0] addr, output bit [31:0] data);
    /*verilator no_inline_task*/
    bit slverr;
    u_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on read of %h", addr));
  endtask

  task automatic wait_init(int max_cycles);
    bit [31:0] status;
    longint start = cycle;
    do begin
      apb_read(REG_STATUS, status);
      if (cycle - start > max_cycles) begin
        fail("INIT_DONE never rose");
        return;
      end
    end while ((status & STATUS_INIT_DONE) == 0);
  endtask

  task automatic extent_state(int device_extent, output extent_state_e state, output int host,
                              output int index);
    bit [31:0] value;
    apb_write(REG_EXT_QUERY, 32'(device_extent));
    apb_read(REG_EXT_STATE, value);
    state = extent_state_e'(value[2:0]);
    host = int'(value[5:4]);
    index = int'(value[18:8]);
  endtask

  task automatic wait_extent_state(int device_extent, extent_state_e wanted, int max_cycles);
    extent_state_e state;
    int host;
    int index;
    longint start = cycle;
    forever begin
      extent_state(device_extent, state, host, index);
      if (state == wanted) return;
      if (cycle - start > max_cycles) begin
        fail($sformatf("extent %0d stuck in %s, waiting for %s", device_extent, state.name(), wanted.name()));
        return;
      end
      repeat (16) @(posedge clk);
    end
  endtask

  // Run one extent command and compare its result with the model
  task automatic ext_command(extent_command_e op, int host, int index, int device_extent, bit rw,
                             output bit accepted);
    bit [31:0] status;
    bit expected = model.command_accepted(op, host, index, device_extent);
    longint start = cycle;
    apb_write(REG_EXT_HOST, 32'(host));
    apb_write(REG_EXT_INDEX, 32'(index));
    apb_write(REG_EXT_DEV, 32'(device_extent));
    apb_write(REG_EXT_RW, 32'(rw));
    apb_write(REG_EXT_CMD, 32'(op));
    do begin
      apb_read(REG_EXT_STATUS, status);
      if (cycle - start > 100000) begin
        fail($sformatf("%s of extent %0d still busy", op.name(), device_extent));
        accepted = 0;
        return;
      end
    end while (status & EXT_STATUS_BUSY);
    accepted = status[2:1] == 2'(EXT_RESULT_OK);
    if (accepted != expected) begin
      fail($sformatf("%s host %0d index %0d extent %0d: result %0d, expected %s", op.name(), host, index,
                     device_extent, status[2:1], expected ? "OK" : "REFUSED"));
    end
  endtask

  // ZERO if needed, wait CLEAN, then MAP
  task automatic map_extent(int host, int index, int device_extent, bit rw);
    bit accepted;
    extent_state_e state;
    int owner_host;
    int owner_index;
    extent_state(device_extent, state, owner_host, owner_index);
    if (state == XS_DIRTY) begin
      ext_command(CMD_ZERO, host, index, device_extent, rw, accepted);
      if (accepted) model.zero_started(device_extent);
    end
    if (model.owner[device_extent].state inside {XS_DIRTY, XS_ZEROING, XS_DRAINING}) begin
      wait_extent_state(device_extent, XS_CLEAN, 200000);
      model.extent_clean(device_extent);
    end
    model.begin_map(host, index);
    while (model.live_to_index(host, index)) @(posedge clk);
    ext_command(CMD_MAP, host, index, device_extent, rw, accepted);
    model.end_map(host, index, device_extent, rw, accepted);
    if (accepted && !(index inside {targets[host]})) targets[host].push_back(index);
  endtask

  task automatic unmap_extent(int host, int index);
    bit accepted;
    int device_extent = model.table_entry[host][index].device_extent;
    model.begin_unmap(host, index);
    ext_command(CMD_UNMAP, host, index, device_extent, 0, accepted);
    model.end_unmap(host, index, accepted);
  endtask

  task automatic wait_links_up(bit [HOSTS-1:0] mask, longint max_cycles);
    longint start = cycle;
    while ((link_up & mask) != mask) begin
      if (cycle - start > max_cycles) begin
        fail($sformatf("links %b not up after %0d cycles (up %b)", mask, max_cycles, link_up));
        return;
      end
      @(posedge clk);
    end
    progress($sformatf("links %b up", mask));
  endtask

  // Random line of one of the host's target extents
  function automatic bit [39:0] pick_line(int host, output bit found);
    found = 0;
    for (int attempt = 0; attempt < 8; attempt++) begin
      int index = targets[host][$urandom_range(targets[host].size() - 1)];
      int offset = ($urandom_range(99) < hot_pct) ? $urandom_range(3) : $urandom_range(LINES_PER_EXTENT - 1);
      if (index < NUM_INDICES && model.table_entry[host][index].map_pending) continue;

      // Move off an AXI port that a test keeps for itself, by device line bits 3:2
      if (avoid_axi_port >= 0 && ((offset >> 2) & 3) == avoid_axi_port) offset ^= 4;
      found = 1;
      return model.host_line(index, offset);
    end
    return 0;
  endfunction

  function automatic tb_req_t make_request(int host, tb_req_op_e op, bit [39:0] line, int tag);
    tb_req_t request;
    line_data_t data;
    for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom();
    request.op = op;
    request.tag = 8'(tag);
    request.addr = line;
    request.data = (op == TB_RD) ? '0 : model.sign_data(host, data);
    request.mask = (op == TB_WR_PART) ? {$urandom(), $urandom()} : '0;
    if (op == TB_WR_PART && request.mask == 0) request.mask = 64'h1;
    request.t_issue = cycle;
    return request;
  endfunction

  // Predict and send one request, waiting for a free tag
  task automatic issue(int host, tb_req_op_e op, bit [39:0] line, tb_req_t custom, bit use_custom);
    int tag;
    tb_req_t request;
    // Hold a request to an index that is being mapped until the MAP is done
    while (model.tags_free(host) == 0 || model.outstanding[host] >= max_outstanding ||
           model.index_of(use_custom ? custom.addr : line) < NUM_INDICES &&
           model.table_entry[host][model.index_of(use_custom ? custom.addr : line)].map_pending) begin
      if (stop_traffic) return;
      @(posedge clk);
    end
    tag = model.take_tag(host);
    request = use_custom ? custom : make_request(host, op, line, tag);
    request.tag = 8'(tag);
    request.t_issue = cycle;
    model.expect_request(host, request, cycle);
    if (model.inflight[host][tag].shared && model.inflight[host][tag].status == TB_ST_OK)
      coh.request_sent(host, request.op, model.inflight[host][tag].device_line, request.data, request.mask, cycle,
                       tag);
    host_send(host, request);
  endtask

  // One event of a host's cache, on a line of a shared extent
  longint coh_read_cycle[HOSTS][256];
  tb_req_op_e coh_raw_op[HOSTS][256];
  longint coh_lost_events = 0;

  // A test can corrupt one event on its way to the checker, to show that the checker catches it
  string  coh_corrupt = "";
  bit     coh_corrupted = 0;

  function automatic void corrupt_event(int host, ref jpm_tb_cache_pkg::tb_coh_event_t record);
    if (coh_corrupted) return;
    case (coh_corrupt)
      "data":
      if (record.kind == jpm_tb_cache_pkg::CE_GRANT && record.status == TB_ST_OK) begin
        record.data[7] = !record.data[7];
        coh_corrupted = 1;
      end
      "grant":
      if (record.kind == jpm_tb_cache_pkg::CE_GRANT && record.status == TB_ST_OK && record.opcode == TB_OP_RD_REQ &&
          model.shared_line(host, record.addr) >= 0) begin
        view_t view = coh.line_view(model.shared_line(host, record.addr));
        for (int h = 0; h < HOSTS; h++) begin
          if (h != host && view.state[h] != HOLD_I) coh_corrupted = 1;
        end
        if (coh_corrupted) record.opcode = TB_OP_RD_OWN;
      end
      "member":
      if (record.kind == jpm_tb_cache_pkg::CE_SNOOP) begin
        record.addr = record.addr + (40'd1 << (EXTENT_LOG2 - 6 + 10));
        coh_corrupted = 1;
      end
      "writeback":
      if (record.kind == jpm_tb_cache_pkg::CE_WB_SENT) begin
        record.data[300] = !record.data[300];
        coh_corrupted = 1;
      end
      default: ;
    endcase
    if (coh_corrupted) progress($sformatf("corrupted a %s event of host %0d for the checker", record.kind.name(), host));
  endfunction

  function automatic void coh_event(int host, jpm_tb_cache_pkg::tb_coh_event_t record);
    longint line;
    tb_req_op_e op;
    if (coh_corrupt != "") corrupt_event(host, record);
    line = model.shared_line(host, record.addr);
    op = record.opcode == TB_OP_RD_OWN ? TB_RD_OWN : TB_RD;
    case (record.kind)
      jpm_tb_cache_pkg::CE_SNOOP: coh.snoop_seen(host, int'(record.tag), record.addr, record.cycle);
      jpm_tb_cache_pkg::CE_ANSWER:
      coh.answer_sent(host, int'(record.tag), record.opcode == TB_OP_BI_RSP_DATA, record.data, record.cycle);
      jpm_tb_cache_pkg::CE_LOST: coh_lost_events++;
      default: begin
        if (line < 0) return;
        case (record.kind)
          jpm_tb_cache_pkg::CE_READ_SENT: begin
            coh_read_cycle[host][record.tag] = record.cycle;
            coh.request_sent(host, op, line, '0, '0, record.cycle, record.tag);
          end
          jpm_tb_cache_pkg::CE_GRANT:
          coh.response_seen(host, op, line, record.status, record.data, coh_read_cycle[host][record.tag],
                            record.cycle, record.tag);
          jpm_tb_cache_pkg::CE_WB_SENT:
          coh.request_sent(host, TB_WB, line, record.data, '1, record.cycle, record.tag);
          jpm_tb_cache_pkg::CE_WB_CPL:
          coh.response_seen(host, TB_WB, line, record.status, '0, 0, record.cycle, record.tag);
          jpm_tb_cache_pkg::CE_WRITE_SENT:
          coh.request_sent(host, record.opcode == TB_OP_WR_PART ? TB_WR_PART : TB_WR_FULL, line, record.data,
                           record.mask, record.cycle, record.tag);
          jpm_tb_cache_pkg::CE_WRITE_CPL:
          coh.response_seen(host, record.opcode == TB_OP_WR_PART ? TB_WR_PART : TB_WR_FULL, line, record.status,
                            '0, 0, record.cycle, record.tag);

          // Raw requests of a test, which skip the cache but not the filter
          jpm_tb_cache_pkg::CE_RAW_SENT: begin
            case (record.opcode)
              TB_OP_RD_REQ: coh_raw_op[host][record.tag] = TB_RD;
              TB_OP_RD_OWN: coh_raw_op[host][record.tag] = TB_RD_OWN;
              TB_OP_WR_FULL: coh_raw_op[host][record.tag] = TB_WR_FULL;
              TB_OP_WR_PART: coh_raw_op[host][record.tag] = TB_WR_PART;
              default: coh_raw_op[host][record.tag] = TB_WB;
            endcase
            coh_read_cycle[host][record.tag] = record.cycle;
            coh.request_sent(host, coh_raw_op[host][record.tag], line, record.data, record.mask, record.cycle,
                             record.tag, 1);
          end
          jpm_tb_cache_pkg::CE_RAW_RSP:
          coh.response_seen(host, coh_raw_op[host][record.tag], line, record.status, record.data,
                            coh_read_cycle[host][record.tag], record.cycle, record.tag);
          default: ;
        endcase
      end
    endcase
  endfunction

  // Score a response, and show the checker those of shared lines
  function automatic void check_host_response(int host, tb_rsp_t response);
    expect_t entry;
    bit live = model.live[host][response.tag];
    model.check_response(host, response, cycle);
    if (!live) return;
    entry = model.last_checked;
    if (!entry.shared || entry.status != TB_ST_OK) return;
    coh.response_seen(host, entry.request.op, entry.device_line, response.status, response.data,
                      entry.sent_cycle, cycle, int'(response.tag));
  endfunction

  // Run MAP with SHARED and compare its result with the model
  task automatic ext_command_shared(int host, int index, int device_extent, bit rw, output bit accepted);
    bit [31:0] status;
    bit expected = model.shared_map_accepted(host, index, device_extent);
    longint start = cycle;
    apb_write(REG_EXT_HOST, 32'(host));
    apb_write(REG_EXT_INDEX, 32'(index));
    apb_write(REG_EXT_DEV, 32'(device_extent));
    apb_write(REG_EXT_RW, 32'(rw));
    apb_write(REG_EXT_CMD, 32'(CMD_MAP) | EXT_CMD_SHARED);
    do begin
      apb_read(REG_EXT_STATUS, status);
      if (cycle - start > 100000) begin
        fail($sformatf("MAP with SHARED of extent %0d still busy", device_extent));
        accepted = 0;
        return;
      end
    end while (status & EXT_STATUS_BUSY);
    accepted = status[2:1] == 2'(EXT_RESULT_OK);
    if (!status[EXT_STATUS_SHARED_BIT]) fail("EXT_STATUS.SHARED low after a MAP with SHARED");
    if (accepted != expected) begin
      fail($sformatf("MAP with SHARED host %0d index %0d extent %0d: result %0d, expected %s", host, index,
                     device_extent, status[2:1], expected ? "OK" : "REFUSED"));
    end
  endtask

  // ZERO if needed and wait CLEAN unless already shared, then MAP with SHARED
  task automatic map_shared(int host, int index, int device_extent, bit rw);
    bit accepted;
    extent_state_e state;
    int owner_host;
    int owner_index;
    if (model.owner[device_extent].state != XS_SHARED) begin
      extent_state(device_extent, state, owner_host, owner_index);
      if (state == XS_DIRTY) begin
        ext_command(CMD_ZERO, host, index, device_extent, rw, accepted);
        if (accepted) model.zero_started(device_extent);
      end
      if (model.owner[device_extent].state inside {XS_DIRTY, XS_ZEROING, XS_DRAINING}) begin
        wait_extent_state(device_extent, XS_CLEAN, 200000);
        model.extent_clean(device_extent);
      end
    end
    model.begin_map(host, index);
    while (model.live_to_index(host, index)) @(posedge clk);
    ext_command_shared(host, index, device_extent, rw, accepted);
    model.end_shared_map(host, index, device_extent, rw, accepted);
  endtask

  // EXT_STATE and EXT_MEMBERh of an extent against the model
  task automatic check_members(int device_extent);
    bit [31:0] value;
    apb_write(REG_EXT_QUERY, 32'(device_extent));
    apb_read(REG_EXT_STATE, value);
    if (value != model.ext_state_value(device_extent))
      fail($sformatf("EXT_STATE of extent %0d reads %h, expected %h", device_extent, value,
                     model.ext_state_value(device_extent)));
    for (int h = 0; h < HOSTS; h++) begin
      apb_read(reg_ext_member(h), value);
      if (value != model.ext_member_value(device_extent, h))
        fail($sformatf("EXT_MEMBER%0d of extent %0d reads %h, expected %h", h, device_extent, value,
                       model.ext_member_value(device_extent, h)));
    end
  endtask

  task automatic send_one(int host, tb_req_op_e op, bit [39:0] line);
    tb_req_t unused;
    issue(host, op, line, unused, 0);
  endtask

  // Send one random request on the host's target extents
  task automatic traffic_step(int host);
    tb_req_op_e op;
    bit found;
    bit [39:0] line;
    if (targets[host].size() == 0) begin
      fail($sformatf("host %0d has no target extents", host));
      traffic_left[host] = 1;
      return;
    end
    line = pick_line(host, found);
    if (!found) begin
      traffic_left[host]++;
      return;
    end
    if ($urandom_range(99) < traffic_read_pct[host]) op = TB_RD;
    else if ($urandom_range(99) < traffic_part_pct[host]) op = TB_WR_PART;
    else op = TB_WR_FULL;
    send_one(host, op, line);
    traffic_sent[host]++;
    if (traffic_sent[host] % 1000 == 0) progress($sformatf("host %0d sent %0d requests", host, traffic_sent[host]));
  endtask

  // Random reads, full writes and masked writes on the target extents
  task automatic run_traffic(bit [HOSTS-1:0] host_mask, int count, int read_pct, int part_pct);
    progress($sformatf("traffic on hosts %b: %0d requests each, %0d%% reads, %0d%% of writes masked", host_mask,
                       count, read_pct, part_pct));
    for (int h = 0; h < HOSTS; h++) begin
      if (!host_mask[h]) continue;
      traffic_read_pct[h] = read_pct;
      traffic_part_pct[h] = part_pct;
      traffic_left[h] = count;
    end
    for (int h = 0; h < HOSTS; h++) begin
      while (host_mask[h] && traffic_left[h] > 0) @(posedge clk);
    end
  endtask

  // Wait for every response, then look for late duplicates
  task automatic drain_and_check(longint max_cycles = 100000);
    longint start = cycle;
    while (model.total_outstanding() != 0) begin
      if (cycle - start > max_cycles) begin
        fail($sformatf("%0d requests still waiting after %0d cycles", model.total_outstanding(), max_cycles));
        model.report_lost(10);
        break;
      end
      @(posedge clk);
    end
    repeat (300) @(posedge clk);
    model.check_cuts();
    progress($sformatf("drained: %0d OK, %0d ERROR, %0d POISON responses", model.ok_responses,
                       model.error_responses, model.poison_responses));
  endtask

  task automatic finish_test();
    int total;
    finishing = 1;
    total = errors + model.errors + coh.errors;
    if (coh.reads_checked + coh.writes_checked != 0) $display("coherence: %s", coh.summary());
    for (int h = 0; h < HOSTS; h++) begin
      $display("host %0d: %0d sent, %0d answered, %0d read lines; link: %s", h, model.sent[h], model.received[h],
               model.read_lines[h], link_summary(h));
    end
    $display("memory: %0d reads, %0d writes, %0d corrected, %0d poison writes", memory_reads(),
             memory_lines() - memory_reads(), memory_corrected(), memory_poison_writes());
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $error("test failed");
    end
    $finish;
  endtask

  `include "tests_mem.svh"
  `include "tests_link.svh"
  `include "tests_corner.svh"
  `include "tests_reset.svh"
  `include "tests_spec.svh"
  `include "tests_gap.svh"
  `include "tests_hold.svh"
  `include "tests_stop.svh"
  `include "tests_lag.svh"
  `include "tests_lag_stop.svh"
  `include "tests_lag_sweep.svh"
  `include "tests_lag_header.svh"
  `include "tests_fair.svh"
  `include "tests_coh_use.svh"
  `include "tests_noisy_lane.svh"

  // Directed shared-extent tests and figures
  `include "tests_coh.svh"
  `include "tests_coh_leave.svh"
  `include "tests_coh_lost.svh"
  `include "tests_cov.svh"

  initial begin
    string name;
    bit handled;
    handled = 0;
    model = new(EXTENT_LOG2, DEVICE_LOG2);
    coh = new(model);
    void'($value$plusargs("coh_trace_line=%h", coh.trace_line));
    if (self_check() != 0) fail("line code self-check failed");
    void'($value$plusargs("max_cycles=%d", watchdog_limit));
    if (!$value$plusargs("test=%s", name)) name = "mem_smoke";
    progress($sformatf("test %s", name));
    reset_watch_start(name);
    reset_dut(16);
    run_mem_test(name, handled);
    if (!handled) run_link_test(name, handled);
    if (!handled) run_corner_test(name, handled);
    if (!handled) run_reset_test(name, handled);
    if (!handled) run_spec_test(name, handled);
    if (!handled) run_gap_test(name, handled);
    if (!handled) run_hold_test(name, handled);
    if (!handled) run_stop_test(name, handled);
    if (!handled) run_lag_test(name, handled);
    if (!handled) run_lag_stop_test(name, handled);
    if (!handled) run_lag_sweep_test(name, handled);
    if (!handled) run_lag_header_test(name, handled);
    if (!handled) run_fair_test(name, handled);
    if (!handled) run_coh_use_test(name, handled);
    if (!handled) run_coh_test(name, handled);
    if (!handled) run_coh_leave_test(name, handled);
    if (!handled) run_cov_test(name, handled);
    if (!handled) run_noisy_test(name, handled);
    if (!handled) fail($sformatf("no test named %s", name));
    finish_test();
  end

endmodule
