// Reset tests

localparam int RESET_INIT_CYCLES = 2048;
localparam int RESET_INIT_SLACK = 64;
localparam int RESET_HOLD_CYCLES = 16;
localparam int RESET_SCRUB_INTERVAL = 1024;
localparam int RESET_MALFORMED_TAG = 248;
localparam int RESET_PORT_INDEX_OLD = 0;
localparam int RESET_PORT_INDEX_KEPT = 1;
localparam int RESET_PORT_INDEX_UNMAPPED = 7;
localparam int RESET_REASON_MALFORMED = 4;
localparam int RESET_CODE_FAIL_STOP = 11;
localparam bit [11:0] RESET_PORT_CTRL = 12'h004;
localparam bit [11:0] RESET_PORT_RESTART = 12'h008;
localparam bit [11:0] RESET_PORT_RETRAINS = 12'h024;
localparam bit [11:0] RESET_PORT_FAIL_STOPS = 12'h028;
localparam bit [31:0] RESET_CTRL_ENABLE = 32'h1;
localparam bit [31:0] RESET_CTRL_RESTART = 32'h2;

bit reset_watch_tx = 0;
longint reset_first_tx = -1;
bit reset_rise_seen = 0;
bit reset_psel_at_rise = 0;
bit reset_port_traffic_on[HOSTS];

// First cycle after a block reset in which the block drives any lane
always @(posedge clk) begin
  if (reset_watch_tx && rst_n && reset_first_tx < 0 && tx_valid != '0) reset_first_tx = cycle;
  if (reset_watch_tx && rst_n && !reset_rise_seen) begin
    reset_rise_seen = 1;
    reset_psel_at_rise = psel;
  end
end

function automatic bit [11:0] reset_port_reg(int host, bit [11:0] offset);
  return 12'h100 + 12'h040 * 12'(host) + offset;
endfunction

// Host agent access, one instance per branch
function automatic bit reset_agent_link_up(int host);
  case (host)
    0: return g_host[0].u_host.link_up;
    1: return g_host[1].u_host.link_up;
    2: return g_host[2].u_host.link_up;
    default: return g_host[3].u_host.link_up;
  endcase
endfunction

function automatic int reset_agent_retrains(int host);
  case (host)
    0: return g_host[0].u_host.retrains;
    1: return g_host[1].u_host.retrains;
    2: return g_host[2].u_host.retrains;
    default: return g_host[3].u_host.retrains;
  endcase
endfunction

function automatic longint reset_agent_stop_cycle(int host);
  case (host)
    0: return g_host[0].u_host.dut_tx_stop_cycle;
    1: return g_host[1].u_host.dut_tx_stop_cycle;
    2: return g_host[2].u_host.dut_tx_stop_cycle;
    default: return g_host[3].u_host.dut_tx_stop_cycle;
  endcase
endfunction

function automatic void reset_agent_malformed(int host, int kind);
  case (host)
    0: g_host[0].u_host.inject_malformed(kind);
    1: g_host[1].u_host.inject_malformed(kind);
    2: g_host[2].u_host.inject_malformed(kind);
    default: g_host[3].u_host.inject_malformed(kind);
  endcase
endfunction

function automatic void reset_agent_flush(int host);
  case (host)
    0: g_host[0].u_host.flush_requests();
    1: g_host[1].u_host.flush_requests();
    2: g_host[2].u_host.flush_requests();
    default: g_host[3].u_host.flush_requests();
  endcase
endfunction

// Keep the malformed flits' tags out of the model's free list
function automatic void reset_reserve_tags(int host);
  int kept[$];
  kept = model.free_tags[host].find(tag) with (tag < RESET_MALFORMED_TAG);
  model.free_tags[host] = kept;
endfunction

function automatic void reset_counts(output longint counts[HOSTS]);
  for (int h = 0; h < HOSTS; h++) counts[h] = model.received[h];
endfunction

function automatic longint reset_open_transactions();
  return g_mem[0].u_mem.reads_open + g_mem[0].u_mem.writes_open + g_mem[1].u_mem.reads_open +
      g_mem[1].u_mem.writes_open + g_mem[2].u_mem.reads_open + g_mem[2].u_mem.writes_open +
      g_mem[3].u_mem.reads_open + g_mem[3].u_mem.writes_open;
endfunction

// One access whose setup phase is the current cycle, with its wait state checked
task automatic reset_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata);
  bit slverr;
  if (write) u_apb.write(addr, wdata, slverr);
  else u_apb.read(addr, rdata, slverr);
  if (slverr) fail($sformatf("PSLVERR on %s of %h", write ? "write" : "read", addr));
  if (u_apb.last_wait != 2)
    fail($sformatf("%s of %h took %0d access cycles, expected one wait state", write ? "write" : "read", addr,
                   u_apb.last_wait));
endtask

task automatic reset_expect_reg(bit [11:0] addr, bit [31:0] expected, string what);
  bit [31:0] value;
  apb_read(addr, value);
  if (value != expected) fail($sformatf("%s reads %h, expected %h", what, value, expected));
endtask

// Block reset with every host busy, an access in the cycle the reset rises, then a clean restart
task automatic reset_block_round(int round, bit first_write);
  bit [31:0] value;
  bit [31:0] status;
  longint release_cycle;
  longint init_cycle;
  longint busy_low_cycle;
  int zero_extent = 64 * round + 8;

  // Traffic on every host, a setting away from its reset value
  apb_write(REG_SCRUB_INTERVAL, 32'd77);
  set_memory(80, 10);
  stop_traffic = 0;
  link_traffic_done = 0;
  fork
    begin
      run_traffic(4'b1111, 1000000, 50, 30);
      link_traffic_done = 1;
    end
  join_none
  repeat (3000) @(posedge clk);
  progress($sformatf("round %0d: reset with %0d requests at the hosts and %0d AXI transactions open", round,
                     model.total_outstanding(), reset_open_transactions()));
  if (model.total_outstanding() == 0 || reset_open_transactions() == 0)
    fail("no traffic in flight when the reset was asserted");

  // Assert the block reset, which also resets the memory models' AXI interfaces
  stop_traffic = 1;
  @(posedge clk);
  rst_n <= 0;
  reset_watch_tx = 0;
  reset_first_tx = -1;
  reset_rise_seen = 0;
  repeat (2) @(posedge clk);
  wait (link_traffic_done);
  stop_traffic = 0;
  model.reset();
  for (int h = 0; h < HOSTS; h++) targets[h].delete();
  repeat (RESET_HOLD_CYCLES - 2) @(posedge clk);

  // Release, with the access's setup phase in the cycle that i_rst_n rises
  rst_n <= 1;
  release_cycle = cycle;
  reset_watch_tx = 1;
  if (first_write) begin
    progress("register write in the cycle that the reset rises");
    reset_access(1, REG_SCRUB_INTERVAL, 32'h0000_1234, value);
    reset_expect_reg(REG_SCRUB_INTERVAL, 32'h0000_1234, "SCRUB_INTERVAL after the first write");
  end else begin
    progress("register read in the cycle that the reset rises");
    reset_access(0, REG_SCRUB_INTERVAL, 0, value);
    if (value != RESET_SCRUB_INTERVAL)
      fail($sformatf("first read of SCRUB_INTERVAL after reset: %h, expected its reset value", value));
    reset_access(0, REG_ID, 0, value);
    if (value != ID_VALUE) fail($sformatf("ID reads %h after reset", value));
  end

  if (!reset_psel_at_rise) fail("the first access did not start in the cycle that the reset rose");

  // Registers and queues are back at reset, the tables still being written
  apb_read(REG_STATUS, status);
  if (status & STATUS_INIT_DONE) fail($sformatf("INIT_DONE high %0d cycles after reset", cycle - release_cycle));
  reset_expect_reg(REG_EXT_STATUS, 0, "EXT_STATUS after reset");
  for (int queue = 0; queue <= ERRQ_GLOBAL; queue++) reset_expect_reg(reg_errq_status(queue), 0, "ERRQ_STATUS");

  // A ZERO written during initialization waits for it
  apb_write(REG_EXT_DEV, 32'(zero_extent));
  apb_write(REG_EXT_CMD, 32'(CMD_ZERO));
  apb_read(REG_EXT_STATUS, value);
  if (!value[0] || value[2:1] != 2'd2) fail($sformatf("EXT_STATUS %h after a ZERO in initialization", value));
  init_cycle = -1;
  busy_low_cycle = -1;
  while (init_cycle < 0 || busy_low_cycle < 0) begin
    if (init_cycle < 0) begin
      apb_read(REG_STATUS, status);
      if (status & STATUS_INIT_DONE) init_cycle = cycle;
    end
    if (busy_low_cycle < 0) begin
      apb_read(REG_EXT_STATUS, value);
      if (!value[0]) begin
        busy_low_cycle = cycle;
        if (value[2:1] != 2'(EXT_RESULT_OK)) fail($sformatf("ZERO after reset ended with EXT_STATUS %h", value));
        apb_read(REG_STATUS, status);
        if (!(status & STATUS_INIT_DONE)) fail("ZERO completed before INIT_DONE rose");
      end
    end
    if (cycle - release_cycle > 4 * RESET_INIT_CYCLES) begin
      fail($sformatf("INIT_DONE seen at %0d, ZERO done at %0d, %0d cycles after reset", init_cycle, busy_low_cycle,
                     cycle - release_cycle));
      break;
    end
  end
  model.zero_started(zero_extent);
  measure($sformatf("reset_init_done_round%0d", round), real'(init_cycle - release_cycle), "cycles",
          $sformatf("%0d to %0d (polled)", RESET_INIT_CYCLES - 4, RESET_INIT_CYCLES + RESET_INIT_SLACK));
  if (init_cycle - release_cycle < RESET_INIT_CYCLES - 4 ||
      init_cycle - release_cycle > RESET_INIT_CYCLES + RESET_INIT_SLACK)
    fail($sformatf("INIT_DONE seen %0d cycles after reset", init_cycle - release_cycle));

  // No port trains before the tables are written
  wait_links_up(4'b1111, 100000);
  progress($sformatf("first lane word %0d cycles after reset", reset_first_tx - release_cycle));
  if (reset_first_tx < 0 || reset_first_tx - release_cycle < RESET_INIT_CYCLES)
    fail($sformatf("a port sent lane words %0d cycles after reset, before the tables were written",
                   reset_first_tx - release_cycle));

  // Every extent is DIRTY and every table entry invalid
  for (int h = 0; h < HOSTS; h++) begin
    for (int k = 0; k < 2; k++) begin
      extent_state_e state;
      int owner_host;
      int owner_index;
      int device_extent = 64 * h + 8 + k;
      if (device_extent == zero_extent) continue;
      extent_state(device_extent, state, owner_host, owner_index);
      if (state != XS_DIRTY) fail($sformatf("extent %0d in %s after reset", device_extent, state.name()));
    end
  end
  progress("old mappings answer ERROR");
  for (int h = 0; h < HOSTS; h++) begin
    send_one(h, TB_RD, model.host_line(0, 3));
    wait_host_idle(h, 5000);
    expect_record(h, ER_UNMAPPED, model.last_response[h].tag, model.host_line(0, 3), 1);
    send_one(h, TB_WR_FULL, model.host_line(1, 5));
    wait_host_idle(h, 5000);
    expect_record(h, ER_UNMAPPED, model.last_response[h].tag, model.host_line(1, 5), 1);
  end

  // Mapped again, the old extents read zeros until written
  map_host_extents(4'b1111, 2);
  progress("fresh extents read zeros");
  for (int h = 0; h < HOSTS; h++) begin
    for (int k = 0; k < 2; k++) begin
      for (int offset = 0; offset < LINES_PER_EXTENT; offset++) send_one(h, TB_RD, model.host_line(k, offset));
    end
  end
  drain_and_check();
  run_traffic(4'b1111, 800, 50, 30);
  drain_and_check();
  for (int h = 0; h < HOSTS; h++) check_port_active(h);
endtask

task automatic test_reset_block();
  /*verilator no_inline_task*/
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  reset_block_round(0, 1);
  reset_block_round(1, 0);
endtask

// Directed traffic of one host that never waits for a tag, so it stops at once
task automatic reset_port_traffic(int host);
  while (reset_port_traffic_on[host]) begin
    if (model.tags_free(host) > 8 && model.outstanding[host] < 64) begin
      int pick = $urandom_range(99);
      tb_req_op_e op = pick < 50 ? TB_RD : (pick < 70 ? TB_WR_PART : TB_WR_FULL);
      send_one(host, op, model.host_line(RESET_PORT_INDEX_OLD, $urandom_range(LINES_PER_EXTENT - 1)));
    end
    @(posedge clk);
  end
endtask

// Fail one port with a malformed flit, restart it, and send at once
task automatic reset_port_round(int host, longint base_rate[HOSTS][2]);
  bit [31:0] value;
  bit [31:0] stops_before;
  bit [31:0] retrains_before[HOSTS];
  int agent_retrains[HOSTS];
  bit [31:0] result;
  longint during[HOSTS];
  longint during_end[HOSTS];
  longint started;
  longint during_cycles;
  longint stop;
  longint accepted_cycle;
  longint up_cycle;
  int matched;
  int total;
  int first_sent;
  link_port_t port;

  progress($sformatf("port %0d: fail-stop and restart while the other hosts run", host));
  apb_read(reset_port_reg(host, RESET_PORT_FAIL_STOPS), stops_before);
  for (int h = 0; h < HOSTS; h++) begin
    apb_read(reset_port_reg(h, RESET_PORT_RETRAINS), retrains_before[h]);
    agent_retrains[h] = reset_agent_retrains(h);
  end
  clear_records(host);
  reset_counts(during);
  started = cycle;

  // Stop this host's own traffic with requests still in flight, then send a malformed flit
  reset_port_traffic_on[host] = 0;
  @(posedge clk);
  progress($sformatf("port %0d: %0d requests outstanding at the malformed flit", host, model.outstanding[host]));
  reset_agent_malformed(host, 0);
  for (int n = 0; n < 4; n++) send_one(host, TB_RD, model.host_line(RESET_PORT_INDEX_OLD, n));
  link_wait_stop(host, started, 20000, stop);
  repeat (100) @(posedge clk);
  link_read_port(host, port);
  if (port.state != LINK_STATE_FAILED || port.reason != RESET_REASON_MALFORMED)
    fail($sformatf("port %0d: state %0d reason %0d, expected FAILED after a malformed flit", host, port.state,
                   port.reason));
  reset_agent_flush(host);
  model.abandon_host(host);
  reset_reserve_tags(host);
  link_wait_down(host, 2000);
  if (reset_agent_link_up(host)) fail($sformatf("host %0d: agent still sees the link up", host));

  // Request the restart until the trackers have retired
  do begin
    apb_write(reset_port_reg(host, RESET_PORT_CTRL), RESET_CTRL_ENABLE | RESET_CTRL_RESTART);
    apb_read(reset_port_reg(host, RESET_PORT_RESTART), result);
    if (result[1:0] == 2'd1) break;
    if (cycle - started > 200000) begin
      fail($sformatf("port %0d: restart refused, PORT_RESTART %h", host, result));
      return;
    end
    repeat (64) @(posedge clk);
  end while (1);
  accepted_cycle = cycle;
  progress($sformatf("port %0d: restart accepted %0d cycles after the stop", host, accepted_cycle - stop));

  // The first flit after training carries reads of kept data, writes and an unmapped read
  first_sent = int'(model.sent[host]);
  for (int offset = 0; offset < 8; offset++) send_one(host, TB_RD, model.host_line(RESET_PORT_INDEX_KEPT, offset));
  send_one(host, TB_WR_FULL, model.host_line(RESET_PORT_INDEX_KEPT, 8));
  send_one(host, TB_WR_PART, model.host_line(RESET_PORT_INDEX_KEPT, 9));
  send_one(host, TB_RD, model.host_line(RESET_PORT_INDEX_KEPT, 8));
  send_one(host, TB_RD, model.host_line(RESET_PORT_INDEX_KEPT, 9));
  send_one(host, TB_RD, model.host_line(RESET_PORT_INDEX_UNMAPPED, 0));
  if (reset_agent_link_up(host)) fail($sformatf("host %0d: link up before the first requests were queued", host));
  while (!reset_agent_link_up(host) && cycle - accepted_cycle < LINK_UP_CYCLES) @(posedge clk);
  up_cycle = cycle;
  if (!reset_agent_link_up(host)) fail($sformatf("port %0d: link not up %0d cycles after restart", host,
                                                 LINK_UP_CYCLES));
  wait_host_idle(host, 5000);
  reset_counts(during_end);
  during_cycles = cycle - started;
  progress($sformatf("port %0d: link up %0d cycles after the restart, %0d requests of the first flits answered",
                     host, up_cycle - accepted_cycle, int'(model.sent[host]) - first_sent));
  measure($sformatf("reset_port%0d_first_flits", host), real'(model.last_response[host].t_req_pin - up_cycle),
          "cycles from link up to a request at the pins", "printed");

  // Rewrite the lines that the lost requests may have written
  for (int offset = 0; offset < LINES_PER_EXTENT; offset++)
    send_one(host, TB_WR_FULL, model.host_line(RESET_PORT_INDEX_OLD, offset));
  wait_host_idle(host, 20000);

  // Registers and the owner table survive the restart, the host's records hold the fail-stop
  apb_read(reset_port_reg(host, RESET_PORT_FAIL_STOPS), value);
  if (value != stops_before + 1) fail($sformatf("port %0d: FAIL_STOPS went from %0d to %0d", host, stops_before, value));
  reset_expect_reg(REG_SCRUB_INTERVAL, 32'd77, "SCRUB_INTERVAL after a port restart");
  for (int k = 0; k < 2; k++) begin
    extent_state_e state;
    int owner_host;
    int owner_index;
    extent_state(64 * host + 8 + k, state, owner_host, owner_index);
    if (state != XS_OWNED || owner_host != host || owner_index != k)
      fail($sformatf("extent %0d: %s host %0d index %0d after the restart of port %0d", 64 * host + 8 + k,
                     state.name(), owner_host, owner_index, host));
  end
  count_records(host, RESET_CODE_FAIL_STOP, matched, total);
  if (matched != 1) fail($sformatf("host %0d queue: %0d fail-stop records of %0d", host, matched, total));

  // The other ports saw nothing
  for (int h = 0; h < HOSTS; h++) begin
    real rate;
    if (h == host) continue;
    apb_read(reset_port_reg(h, RESET_PORT_RETRAINS), value);
    if (value != retrains_before[h] || reset_agent_retrains(h) != agent_retrains[h])
      fail($sformatf("port %0d retrained while port %0d restarted", h, host));
    check_port_active(h);
    rate = real'(during_end[h] - during[h]) / real'(during_cycles);
    progress($sformatf("host %0d: %0.4f responses per cycle against %0.4f before", h, rate,
                       real'(base_rate[h][1]) / real'(base_rate[h][0])));
    measure($sformatf("reset_port%0d_share_host%0d", host, h),
            rate * real'(base_rate[h][0]) / real'(base_rate[h][1]), "ratio", "printed");
  end
  check_port_active(host);
endtask

task automatic test_reset_port();
  /*verilator no_inline_task*/
  int first = 0;
  int last = 3;
  longint base_start;
  longint base[HOSTS];
  longint base_end[HOSTS];
  longint base_rate[HOSTS][2];
  void'($value$plusargs("port_first=%d", first));
  void'($value$plusargs("port_last=%d", last));
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  apb_write(REG_SCRUB_INTERVAL, 32'd77);
  for (int h = 0; h < HOSTS; h++) reset_reserve_tags(h);

  // Kept data on each host's second extent
  for (int h = 0; h < HOSTS; h++) begin
    for (int offset = 0; offset < LINES_PER_EXTENT; offset++)
      send_one(h, TB_WR_FULL, model.host_line(RESET_PORT_INDEX_KEPT, offset));
  end
  drain_and_check();
  for (int h = 0; h < HOSTS; h++) targets[h] = '{RESET_PORT_INDEX_OLD};

  for (int host = first; host <= last; host++) begin
    bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
    set_memory(80, 10);
    link_start_traffic(others, 1000000, 50, 30);
    reset_port_traffic_on[host] = 1;
    fork
      automatic int busy_host = host;
      reset_port_traffic(busy_host);
    join_none

    // Baseline of the other hosts, with this host busy too
    repeat (1000) @(posedge clk);
    reset_counts(base);
    base_start = cycle;
    repeat (5000) @(posedge clk);
    reset_counts(base_end);
    for (int h = 0; h < HOSTS; h++) begin
      base_rate[h][0] = cycle - base_start;
      base_rate[h][1] = base_end[h] - base[h];
    end

    reset_port_round(host, base_rate);
    link_stop_traffic();
    drain_and_check();
    for (int h = 0; h < HOSTS; h++) reset_reserve_tags(h);
  end

  // Every host once more on its kept extent
  for (int h = 0; h < HOSTS; h++) targets[h] = '{RESET_PORT_INDEX_KEPT};
  run_traffic(4'b1111, 400, 50, 30);
  drain_and_check();
endtask

// ---------------------------------------------------------------------------
// Outputs in reset

int     reset_low_samples = 0;
int     reset_low_faults = 0;
bit     reset_rx_at_rise[HOSTS];

// The block's own i_rst_n, which the Verilator build hands over at the falling edge
function automatic bit reset_pin();
`ifdef VERILATOR
  return dut_rst_n;
`else
  return rst_n;
`endif
endfunction

// Outputs that accept a transfer, named where they are not low
function automatic string reset_outputs_high();
  string text = "";
  for (int h = 0; h < HOSTS; h++)
    if (tx_valid[h] !== '0) text = {text, $sformatf(" o_tx_valid[%0d] %b", h, tx_valid[h])};
  if (awvalid !== '0) text = {text, $sformatf(" AWVALID %b", awvalid)};
  if (wvalid !== '0) text = {text, $sformatf(" WVALID %b", wvalid)};
  if (arvalid !== '0) text = {text, $sformatf(" ARVALID %b", arvalid)};
  if (rready !== '0) text = {text, $sformatf(" RREADY %b", rready)};
  if (bready !== '0) text = {text, $sformatf(" BREADY %b", bready)};
  if (pready !== 1'b0) text = {text, $sformatf(" o_pready %b", pready)};
  return text;
endfunction

function automatic void reset_sample(string where);
  string high = reset_outputs_high();
  reset_low_samples++;
  if (high == "") return;
  reset_low_faults++;
  if (reset_low_faults <= 12) $display("[%0d] time %0t, %s:%s", cycle, $time, where, high);
endfunction

// Sample the outputs at every falling edge and just before every rising edge while i_rst_n is low, and in the
// cycle it rises. A process of a rising edge reads every signal as it stood before the edge, so the first sample
// of a reset dropped at a rising edge is taken half a cycle after the drop, and the first of power-up just before
// the first edge.
task automatic reset_watch_outputs();
  bit low_at_edge = 0;
  fork
    forever begin
      bit pin;
      @(posedge clk);
      pin = reset_pin();
      if (!pin) begin
        reset_sample("before a rising edge with i_rst_n low");
      end else if (low_at_edge) begin
        reset_sample("before the rising edge that ends the cycle i_rst_n rose");
        for (int h = 0; h < HOSTS; h++) reset_rx_at_rise[h] = rx_valid[h] != '0;
      end
      low_at_edge = !pin;
    end
    forever begin
      @(negedge clk);
      if (!reset_pin()) reset_sample("between edges with i_rst_n low");
      else if (low_at_edge) reset_sample("between edges in the cycle i_rst_n rose");
    end
  join_none
endtask

// The test starts the watch at time zero, before the first edge
function automatic void reset_watch_start(string name);
  if (name == "reset_outputs_low") begin
    fork
      reset_watch_outputs();
    join_none
  end
endfunction

task automatic reset_expect_outputs_low(string label, bit in_reset = 1);
  progress($sformatf("%s: %0d samples with i_rst_n low or rising, %0d with an output high", label, reset_low_samples,
                     reset_low_faults));
  if (in_reset && reset_low_samples == 0) fail($sformatf("%s: the outputs were never sampled in reset", label));
  if (reset_low_faults != 0)
    fail($sformatf("%s: %0d samples with an output high while i_rst_n was low or rising", label,
                   reset_low_faults));
  reset_low_faults = 0;
  reset_low_samples = 0;
endtask

function automatic bit reset_port_open(int port);
  case (port)
    0: return g_mem[0].u_mem.reads_open + g_mem[0].u_mem.writes_open != 0;
    1: return g_mem[1].u_mem.reads_open + g_mem[1].u_mem.writes_open != 0;
    2: return g_mem[2].u_mem.reads_open + g_mem[2].u_mem.writes_open != 0;
    default: return g_mem[3].u_mem.reads_open + g_mem[3].u_mem.writes_open != 0;
  endcase
endfunction

// Reset dropped just after a rising edge with every host and every AXI port busy
task automatic test_reset_outputs_low();
  /*verilator no_inline_task*/
  bit [31:0] value;
  longint start;
  reset_expect_outputs_low("power-up");
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  set_memory(80, 10);
  stop_traffic = 0;
  link_traffic_done = 0;
  fork
    begin
      run_traffic(4'b1111, 1000000, 50, 30);
      link_traffic_done = 1;
    end
  join_none
  repeat (3000) @(posedge clk);

  // Drop the reset at an edge that leaves a write and a read valid, with transactions open on every port
  start = cycle;
  do @(posedge clk);
  while (!((awvalid | wvalid) != '0 && arvalid != '0 && reset_port_open(0) && reset_port_open(1) &&
           reset_port_open(2) && reset_port_open(3)) && cycle - start < 5000);
  progress($sformatf("reset dropped with AWVALID %b WVALID %b ARVALID %b, %0d requests at the hosts", awvalid,
                     wvalid, arvalid, model.total_outstanding()));
  if (cycle - start >= 5000) fail("no edge with a write and a read valid and transactions open on every AXI port");
  stop_traffic = 1;
  rst_n <= 0;
  repeat (2) @(posedge clk);
  wait (link_traffic_done);
  stop_traffic = 0;
  model.reset();
  for (int h = 0; h < HOSTS; h++) targets[h].delete();
  repeat (RESET_HOLD_CYCLES - 2) @(posedge clk);

  // Release with a register access whose setup phase is the cycle i_rst_n rises
  rst_n <= 1;
  reset_watch_tx = 1;
  reset_rise_seen = 0;
  reset_access(0, REG_ID, 0, value);
  if (value != ID_VALUE) fail($sformatf("ID reads %h in the first access after reset", value));
  if (!reset_psel_at_rise) fail("the first access did not start in the cycle that the reset rose");
  repeat (2) @(posedge clk);
  reset_expect_outputs_low("reset in mid-traffic");

  // Flits sent before the reset still reach the receive pins as it ends
  for (int h = 0; h < HOSTS; h++)
    if (!reset_rx_at_rise[h]) fail($sformatf("host %0d: no lane word at the receive pins in the cycle reset rose", h));

  // The block starts afresh and runs clean traffic
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 800, 50, 30);
  drain_and_check();
  for (int h = 0; h < HOSTS; h++) check_port_active(h);
  reset_expect_outputs_low("the rest of the run", 0);
endtask

// ---------------------------------------------------------------------------
// A register access held across a block reset

localparam bit [31:0] RESET_ARB_WEIGHT = 32'h0004_4444;
localparam bit [31:0] RESET_TRK_TIMEOUT = 64;
localparam bit [31:0] RESET_STARVE_LIMIT = 64;
localparam bit [31:0] RESET_REPLAY_TIMEOUT = 512;
localparam bit [31:0] RESET_HELD_WRITE = 32'h0000_2A5C;
localparam int RESET_HELD_LIMIT = 200;

bit     reset_held_done = 0;
longint reset_held_ready = -1;
bit [31:0] reset_held_rdata = 0;
bit     reset_held_slverr = 0;

// Sample PREADY at every falling edge of the held transfer until it is high
task automatic reset_held_watch();
  longint start = cycle;
  reset_held_ready = -1;
  while (reset_held_ready < 0 && cycle - start < RESET_HELD_LIMIT) begin
    @(negedge clk);
    if (pready === 1'b1) begin
      reset_held_ready = cycle;
      reset_held_rdata = prdata;
      reset_held_slverr = pslverr;
    end else if (pready !== 1'b0) begin
      fail($sformatf("PREADY is %b in a held transfer", pready));
    end
  end
  reset_held_done = 1;
endtask

// Start a transfer, drop the reset in its first access cycle and hold the
// transfer until PREADY, which must come in the cycle after the reset rises
task automatic reset_held_round(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata);
  longint fall_cycle;
  longint rise_cycle;
  string what = write ? "write" : "read";

  // Traffic on every host, then the access with the reset in its access phase
  set_memory(80, 10);
  stop_traffic = 0;
  link_traffic_done = 0;
  fork
    begin
      run_traffic(4'b1111, 1000000, 50, 30);
      link_traffic_done = 1;
    end
  join_none
  repeat (3000) @(posedge clk);
  if (model.total_outstanding() == 0) fail("no traffic in flight when the reset was asserted");
  stop_traffic = 1;
  reset_held_done = 0;
  u_apb.start_held(write, addr, wdata);
  rst_n <= 0;
  fork
    reset_held_watch();
  join_none
  @(negedge clk);
  fall_cycle = cycle;
  progress($sformatf("%s of %h held, reset dropped in its first access cycle %0d with %0d requests at the hosts",
                     what, addr, fall_cycle, model.total_outstanding()));

  // Hold the reset with the transfer still on the bus
  repeat (2) @(posedge clk);
  wait (link_traffic_done);
  stop_traffic = 0;
  model.reset();
  for (int h = 0; h < HOSTS; h++) targets[h].delete();
  while (cycle - fall_cycle < RESET_HOLD_CYCLES) @(posedge clk);
  rst_n <= 1;
  @(negedge clk);
  rise_cycle = cycle;

  // PREADY low through the reset and the cycle it rises, high in the next
  wait (reset_held_done);
  @(posedge clk);
  u_apb.end_held();
  rdata = reset_held_rdata;
  progress($sformatf("held %s: reset low in cycles %0d to %0d, rose in %0d, PREADY high in %0d", what, fall_cycle,
                     rise_cycle - 1, rise_cycle, reset_held_ready));
  if (reset_held_ready < 0) fail($sformatf("held %s of %h: no PREADY in %0d cycles", what, addr, RESET_HELD_LIMIT));
  else if (reset_held_ready <= rise_cycle)
    fail($sformatf("held %s of %h: PREADY high in cycle %0d, with the reset low or rising until cycle %0d", what,
                   addr, reset_held_ready, rise_cycle));
  else if (reset_held_ready != rise_cycle + 1)
    fail($sformatf("held %s of %h: PREADY high %0d cycles after the reset rose, expected 1", what, addr,
                   reset_held_ready - rise_cycle));
  if (reset_held_slverr) fail($sformatf("held %s of %h: PSLVERR", what, addr));
endtask

// Hosts come up again and clean traffic drains through the scoreboard
task automatic reset_held_recover();
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 400, 50, 30);
  drain_and_check();
  for (int h = 0; h < HOSTS; h++) check_port_active(h);
endtask

task automatic test_reset_apb_held();
  /*verilator no_inline_task*/
  bit [31:0] value;
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);

  // Write held across the reset, with other settings away from their reset values
  apb_write(REG_ARB_WEIGHT, 32'h0003_1212);
  apb_write(REG_SCRUB_INTERVAL, 32'd77);
  apb_write(REG_STARVE_LIMIT, 32'd9);
  reset_held_round(1, REG_TRK_TIMEOUT, RESET_HELD_WRITE, value);
  reset_expect_reg(REG_TRK_TIMEOUT, RESET_HELD_WRITE, "TRK_TIMEOUT after a write held across the reset");
  reset_expect_reg(REG_ARB_WEIGHT, RESET_ARB_WEIGHT, "ARB_WEIGHT after the held write");
  reset_expect_reg(REG_SCRUB_INTERVAL, RESET_SCRUB_INTERVAL, "SCRUB_INTERVAL after the held write");
  reset_expect_reg(REG_STARVE_LIMIT, RESET_STARVE_LIMIT, "STARVE_LIMIT after the held write");
  reset_expect_reg(REG_REPLAY_TIMEOUT, RESET_REPLAY_TIMEOUT, "REPLAY_TIMEOUT after the held write");
  reset_expect_reg(REG_EXT_STATUS, 0, "EXT_STATUS after the held write");
  reset_held_recover();

  // Read held across the reset returns the reset value
  apb_write(REG_ARB_WEIGHT, 32'h0002_3131);
  apb_write(REG_SCRUB_INTERVAL, 32'd91);
  reset_held_round(0, REG_ARB_WEIGHT, 0, value);
  if (value != RESET_ARB_WEIGHT)
    fail($sformatf("read of ARB_WEIGHT held across the reset returned %h, expected %h", value, RESET_ARB_WEIGHT));
  reset_expect_reg(REG_ARB_WEIGHT, RESET_ARB_WEIGHT, "ARB_WEIGHT after the held read");
  reset_expect_reg(REG_TRK_TIMEOUT, RESET_TRK_TIMEOUT, "TRK_TIMEOUT after the held read");
  reset_expect_reg(REG_SCRUB_INTERVAL, RESET_SCRUB_INTERVAL, "SCRUB_INTERVAL after the held read");
  reset_expect_reg(REG_STARVE_LIMIT, RESET_STARVE_LIMIT, "STARVE_LIMIT after the held read");
  reset_held_recover();
endtask

task automatic run_reset_test(string name, output bit handled);
  handled = 1;
  case (name)
    "reset_block": test_reset_block();
    "reset_port": test_reset_port();
    "reset_outputs_low": test_reset_outputs_low();
    "reset_apb_held": test_reset_apb_held();
    default: handled = 0;
  endcase
endtask
