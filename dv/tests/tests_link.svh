// Link tests

// Port registers
localparam bit [11:0] LINK_PORT_BASE = 12'h100;
localparam bit [11:0] LINK_PORT_STRIDE = 12'h040;
localparam bit [11:0] LINK_PORT_STATUS = 12'h000;
localparam bit [11:0] LINK_PORT_CTRL = 12'h004;
localparam bit [11:0] LINK_PORT_RESTART = 12'h008;
localparam bit [11:0] LINK_PORT_REPLAYS = 12'h020;
localparam bit [11:0] LINK_PORT_RETRAINS = 12'h024;
localparam bit [11:0] LINK_PORT_FAIL_STOPS = 12'h028;
localparam bit [11:0] LINK_STARVE_LIMIT = 12'h048;
localparam bit [31:0] LINK_CTRL_ENABLE = 32'h1;
localparam bit [31:0] LINK_CTRL_RESTART = 32'h2;

// Port states and fail-stop reasons
localparam int LINK_STATE_ACTIVE = 6;
localparam int LINK_STATE_FAILED = 8;
localparam int LINK_REASON_BAD_LANES = 1;
localparam int LINK_REASON_MALFORMED = 4;
localparam int LINK_REASON_CREDITS = 5;
localparam int LINK_REASON_LIVE_TAG = 6;
localparam int LINK_REASON_STARVED = 7;
localparam int LINK_REASON_SESSION = 10;

localparam int LINK_RETRAIN_LIMIT = 20000;
localparam int LINK_UP_CYCLES = 60000;

// The host agents sit in a generate loop, so each access names its instance
`define JPM_LINK_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_LINK_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

typedef struct {
  int       state;
  int       reason;
  bit       x4;
  bit       x4_upper;
  int       skip;
  bit [8:0] bad;
  bit       session;
} link_port_t;

bit link_traffic_done;

function automatic bit [11:0] link_reg(int host, bit [11:0] offset);
  return LINK_PORT_BASE + LINK_PORT_STRIDE * 12'(host) + offset;
endfunction

task automatic link_read_port(int host, output link_port_t port);
  bit [31:0] value;
  apb_read(link_reg(host, LINK_PORT_STATUS), value);
  port.state = int'(value[3:0]);
  port.reason = int'(value[7:4]);
  port.x4 = value[8];
  port.x4_upper = value[9];
  port.skip = int'(value[15:12]);
  port.bad = value[24:16];
  port.session = value[25];
endtask

// The agent sees the link up before its own flits reach the port
task automatic link_wait_port_active(int host, output link_port_t port);
  longint start = cycle;
  do begin
    link_read_port(host, port);
    if (port.state == LINK_STATE_ACTIVE) return;
    repeat (16) @(posedge clk);
  end while (cycle - start < 1000);
endtask

// Compare the port's view of the link with the agent's and with what the test expects
task automatic link_check_port(int host, int width, int skip);
  link_port_t port;
  int agent_width = `JPM_LINK_GET(host, width);
  int agent_skip = `JPM_LINK_GET(host, skip_lane);
  bit [8:0] agent_bad = `JPM_LINK_GET(host, bad_lanes);
  link_wait_port_active(host, port);
  if (agent_width != width || agent_skip != skip)
    fail($sformatf("host %0d: agent at x%0d with lane %0d skipped, expected x%0d with lane %0d", host, agent_width,
                   agent_skip, width, skip));
  if (port.state != LINK_STATE_ACTIVE) fail($sformatf("host %0d: port state %0d, not ACTIVE", host, port.state));
  if (port.x4 != (width == 4) || port.skip != skip || port.bad != agent_bad)
    fail($sformatf("host %0d: port reports x4 %0d, lane %0d skipped, bad lanes %b; agent has bad lanes %b", host,
                   port.x4, port.skip, port.bad, agent_bad));
  if (width == 4 && port.x4_upper != `JPM_LINK_GET(host, half))
    fail($sformatf("host %0d: port uses the %s half at x4", host, port.x4_upper ? "upper" : "lower"));
endtask

task automatic link_wait_up(int host, longint max_cycles, output longint waited);
  longint start = cycle;
  while (!`JPM_LINK_GET(host, link_up)) begin
    if (cycle - start > max_cycles) break;
    @(posedge clk);
  end
  waited = cycle - start;
  if (!`JPM_LINK_GET(host, link_up)) fail($sformatf("host %0d: link not up after %0d cycles", host, max_cycles));
endtask

task automatic link_wait_down(int host, longint max_cycles);
  longint start = cycle;
  while (`JPM_LINK_GET(host, link_up) && cycle - start <= max_cycles) @(posedge clk);
endtask

// Wait for the block to stop transmitting to a host after a given cycle
task automatic link_wait_stop(int host, longint after, longint max_cycles, output longint stop);
  longint start = cycle;
  stop = -1;
  while (cycle - start <= max_cycles) begin
    longint seen;
    seen = `JPM_LINK_GET(host, dut_tx_stop_cycle);
    if (seen >= after) begin
      stop = seen;
      return;
    end
    @(posedge clk);
  end
  fail($sformatf("host %0d: the block kept transmitting for %0d cycles", host, max_cycles));
endtask

task automatic link_expect_failed(int host, int reason);
  link_port_t port;
  link_read_port(host, port);
  if (port.state != LINK_STATE_FAILED || port.reason != reason)
    fail($sformatf("host %0d: port state %0d reason %0d, expected FAILED with reason %0d", host, port.state,
                   port.reason, reason));
endtask

// Restart a failed port through the registers and wait for the link
task automatic link_restart(int host, longint max_cycles);
  bit [31:0] result;
  longint start = cycle;
  longint waited;
  int refusals = 0;
  do begin
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE | LINK_CTRL_RESTART);
    apb_read(link_reg(host, LINK_PORT_RESTART), result);
    if (result[1:0] == 2'd1) break;
    if (refusals++ == 0 || cycle - start > max_cycles)
      progress($sformatf("host %0d: restart refused, PORT_RESTART %h", host, result));
    if (cycle - start > max_cycles) begin
      fail($sformatf("host %0d: restart refused for %0d cycles (%h)", host, max_cycles, result));
      return;
    end
    repeat (256) @(posedge clk);
  end while (1);
  progress($sformatf("host %0d: restart accepted after %0d cycles", host, cycle - start));
  link_wait_up(host, LINK_UP_CYCLES, waited);
  progress($sformatf("host %0d: link up again after %0d cycles", host, waited));
endtask

// One extent per host, device extent 8 + host
task automatic link_map_all(bit [3:0] mask);
  for (int h = 0; h < 4; h++) if (mask[h]) map_extent(h, 0, 8 + h, 1);
endtask

// More extents for each masked host, up to 16 in all, device extents 64 + 16 * host
// + index. Start every zero-fill before the first MAP, so the fills overlap.
task automatic link_spread_extents(bit [3:0] mask, int extents);
  for (int h = 0; h < 4; h++) begin
    if (!mask[h]) continue;
    for (int index = 1; index < extents; index++) begin
      bit accepted;
      extent_state_e state;
      int owner_host;
      int owner_index;
      extent_state(64 + 16 * h + index, state, owner_host, owner_index);
      if (state != XS_DIRTY) continue;
      ext_command(CMD_ZERO, h, index, 64 + 16 * h + index, 1, accepted);
      if (accepted) model.zero_started(64 + 16 * h + index);
    end
  end
  for (int h = 0; h < 4; h++) begin
    if (!mask[h]) continue;
    for (int index = 1; index < extents; index++) map_extent(h, index, 64 + 16 * h + index, 1);
  end
endtask

task automatic link_bring_up(bit [3:0] mask);
  wait_links_up(mask, LINK_UP_CYCLES);
  for (int h = 0; h < 4; h++) begin
    if (mask[h])
      progress($sformatf("host %0d: x%0d, lane %0d skipped, bad lanes %b", h, `JPM_LINK_GET(h, width),
                         `JPM_LINK_GET(h, skip_lane), `JPM_LINK_GET(h, bad_lanes)));
  end
endtask

// Background traffic that can be stopped by the test
task automatic link_start_traffic(bit [3:0] mask, int count, int read_pct, int part_pct);
  link_traffic_done = 0;
  fork
    begin
      run_traffic(mask, count, read_pct, part_pct);
      link_traffic_done = 1;
    end
  join_none
endtask

task automatic link_stop_traffic();
  stop_traffic = 1;
  wait (link_traffic_done);
  stop_traffic = 0;
endtask

function automatic void link_responses(output longint counts[4]);
  for (int h = 0; h < 4; h++) counts[h] = model.received[h];
endfunction

// Reads on the first extent of a host, to keep its trackers busy
task automatic link_reads(int host, int count);
  for (int n = 0; n < count; n++) send_one(host, TB_RD, model.host_line(0, $urandom_range(LINES_PER_EXTENT - 1)));
endtask

task automatic link_skew_all();
  for (int h = 0; h < 4; h++) begin
    for (int lane = 0; lane < 9; lane++) `JPM_LINK_DO(h, set_skew(lane, $urandom_range(TB_MAX_SKEW)))
  end
endtask

task automatic link_no_retrains(bit [3:0] mask);
  for (int h = 0; h < 4; h++) begin
    bit [31:0] count;
    if (!mask[h]) continue;
    apb_read(link_reg(h, LINK_PORT_RETRAINS), count);
    if (`JPM_LINK_GET(h, retrains) != 0 || count != 0)
      fail($sformatf("host %0d: %0d retrains at the agent, %0d at the port", h, `JPM_LINK_GET(h, retrains),
                     count));
  end
endtask

task automatic test_link_bringup();
  /*verilator no_inline_task*/
  progress("random skew up to 96 UI on every lane in both directions, gaps from hosts 1 and 3");
  link_skew_all();
  g_host[1].u_host.set_gaps(3);
  g_host[3].u_host.set_gaps(3);
  link_bring_up(4'hF);
  for (int h = 0; h < 4; h++) begin
    link_check_port(h, 8, TB_SPARE_LANE);
    if (`JPM_LINK_GET(h, bad_lanes) != '0) fail($sformatf("host %0d: lanes found bad", h));
  end
  link_map_all(4'hF);
  run_traffic(4'hF, 40, 50, 30);
  drain_and_check();
  link_no_retrains(4'hF);
  for (int h = 0; h < 4; h++)
    if (`JPM_LINK_GET(h, crc_errors) != 0) fail($sformatf("host %0d: CRC errors on a clean link", h));
endtask

task automatic test_link_dead_lane();
  /*verilator no_inline_task*/
  int positions[$];
  int lanes[4];
  for (int lane = 0; lane < 9; lane++) positions.push_back(lane);
  positions.shuffle();
  link_skew_all();
  for (int h = 0; h < 4; h++) begin
    lanes[h] = positions[h];
    case (h)
      0: g_host[0].u_host.set_stuck(lanes[0], 1);
      1: g_host[1].u_host.set_stuck(lanes[1], 2);
      2: g_host[2].u_host.set_stuck(lanes[2], 3);
      default: g_host[3].u_host.u_phy_to_dut.set_stuck(lanes[3], 3);
    endcase
    progress($sformatf("host %0d: lane %0d dead", h, lanes[h]));
  end
  link_bring_up(4'hF);
  for (int h = 0; h < 4; h++) link_check_port(h, 8, lanes[h]);
  link_map_all(4'hF);
  run_traffic(4'hF, 60, 50, 30);
  drain_and_check();
endtask

task automatic test_link_lane_fail();
  /*verilator no_inline_task*/
  int first;
  int second;
  int third;
  longint start;
  longint waited;
  link_skew_all();
  link_bring_up(4'hF);
  link_map_all(4'hF);
  link_start_traffic(4'hF, 100000, 50, 30);
  repeat (2000) @(posedge clk);

  // First lane: onto the spare
  first = $urandom_range(7);
  start = cycle;
  progress($sformatf("host 1: lane %0d sticks at 1", first));
  g_host[1].u_host.set_stuck(first, 2);
  link_wait_down(1, LINK_RETRAIN_LIMIT);
  link_wait_up(1, LINK_RETRAIN_LIMIT - (cycle - start), waited);
  measure("link_spare_retrain", real'(cycle - start), "cycles", "at most 20000");
  if (cycle - start > LINK_RETRAIN_LIMIT) fail("retrain onto the spare took too long");
  link_check_port(1, 8, first);
  repeat (2000) @(posedge clk);

  // Second lane: x4
  do second = $urandom_range(8); while (second == first);
  start = cycle;
  progress($sformatf("host 1: lane %0d sticks at 0", second));
  g_host[1].u_host.set_stuck(second, 1);
  link_wait_down(1, LINK_RETRAIN_LIMIT);
  link_wait_up(1, LINK_RETRAIN_LIMIT - (cycle - start), waited);
  measure("link_x4_retrain", real'(cycle - start), "cycles", "at most 20000");
  link_check_port(1, 4, first > second ? first : second);
  repeat (2000) @(posedge clk);
  link_stop_traffic();
  drain_and_check();

  // Third lane, one of the four in use: fail-stop, with nothing outstanding on host 1
  third = tb_phys_lane(g_host[1].u_host.half * 4 + $urandom_range(3), g_host[1].u_host.skip_lane);
  start = cycle;
  progress($sformatf("host 1: lane %0d goes invalid", third));
  g_host[1].u_host.set_stuck(third, 3);
  link_wait_down(1, LINK_RETRAIN_LIMIT);
  begin
    link_port_t port;
    do begin
      repeat (200) @(posedge clk);
      link_read_port(1, port);
    end while (port.state != LINK_STATE_FAILED && cycle - start < 4 * LINK_RETRAIN_LIMIT);
    measure("link_third_lane_fail_stop", real'(cycle - start), "cycles", "fail-stop");
  end
  link_expect_failed(1, LINK_REASON_BAD_LANES);

  // The other hosts carry on
  run_traffic(4'b1101, 60, 50, 30);
  drain_and_check();
endtask

// One misbehaviour of host 2, checked from the pins and the registers
task automatic link_bad_case(string label, int kind, int reason, ref longint worst);
  longint started = cycle;
  longint stop;
  longint offending;
  bit [31:0] stops_before;
  bit [31:0] stops_after;
  apb_read(link_reg(2, LINK_PORT_FAIL_STOPS), stops_before);
  link_reads(2, 16);
  repeat (8) @(posedge clk);
  progress($sformatf("host 2: %s", label));
  case (kind)
    100: begin
      g_host[2].u_host.overrun_credits(0, 6);
      for (int n = 0; n < TB_CHIP_CREDIT_B + 6; n++) send_one(2, TB_WR_FULL, model.host_line(1, 5));
    end
    101: g_host[2].u_host.overrun_credits(1);
    102: g_host[2].u_host.reuse_live_tag(8'(model.take_tag(2)));
    default: g_host[2].u_host.inject_malformed(kind);
  endcase
  link_wait_stop(2, started, 20000, stop);
  if (stop < 0) return;

  // Measure from the last offending flit that reached the pins by the stop
  offending = g_host[2].u_host.bad_flit_pin;
  if (kind == 100) begin
    offending = -1;
    foreach (g_host[2].u_host.bad_flit_pins[i])
      if (g_host[2].u_host.bad_flit_pins[i] <= stop) offending = g_host[2].u_host.bad_flit_pins[i];
    g_host[2].u_host.bad_flit_pins.delete();
  end
  if (offending < started) fail($sformatf("host 2: %s: the block stopped ahead of any offending flit", label));
  else begin
    progress($sformatf("host 2: stopped %0d cycles after the offending flit", stop - offending));
    if (stop - offending > TB_FAIL_STOP_LIMIT) fail($sformatf("host 2: %s: fail-stop took %0d cycles", label, stop - offending));
    if (stop - offending > worst) worst = stop - offending;
  end
  // Responses sent just before the stop are still on the cable for about 50 cycles
  repeat (100) @(posedge clk);
  link_expect_failed(2, reason);
  apb_read(link_reg(2, LINK_PORT_FAIL_STOPS), stops_after);
  if (stops_after != stops_before + 1)
    fail($sformatf("host 2: FAIL_STOPS went from %0d to %0d", stops_before, stops_after));
  g_host[2].u_host.flush_requests();
  model.abandon_host(2);

  // Let the agent see the silence before the restart, so the next link up is the fresh one
  link_wait_down(2, 2000);
  link_restart(2, 100000);
endtask

// Hosts 0, 1 and 3 spread their traffic over sixteen extents each with no hot
// lines, for the reason given at test_link_starve. Their share is the rate over all
// the bad cases against the rate of two clean windows taken just before, which
// must agree within 1%. Windows of 8,000 cycles differed by up to 1.2% from
// the random traffic alone, so each window is 32,000 cycles long.
task automatic test_link_bad_host();
  /*verilator no_inline_task*/
  longint clean[2][4];
  longint opening[4];
  longint closing[4];
  longint bad[4];
  longint bad_start;
  longint bad_cycles;
  longint worst = 0;
  int clean_cycles = 32000;
  int first = 0;
  int last = 11;
  void'($value$plusargs("bad_first=%d", first));
  void'($value$plusargs("bad_last=%d", last));
  void'($value$plusargs("clean_cycles=%d", clean_cycles));
  link_bring_up(4'hF);
  link_map_all(4'hF);
  map_extent(2, 1, 20, 1);
  link_spread_extents(4'b1011, 16);
  hot_pct = 0;

  // Two clean windows of the good hosts
  link_start_traffic(4'b1011, 1000000, 50, 30);
  repeat (1000) @(posedge clk);
  for (int pass = 0; pass < 2; pass++) begin
    link_responses(opening);
    repeat (clean_cycles) @(posedge clk);
    link_responses(closing);
    foreach (opening[h]) clean[pass][h] = closing[h] - opening[h];
    progress($sformatf("clean window %0d: %0d, %0d and %0d responses to hosts 0, 1 and 3 in %0d cycles", pass,
                       clean[pass][0], clean[pass][1], clean[pass][3], clean_cycles));
  end

  // Cases 0 to 8 are the malformed kinds, then credits, credit returns and tags
  link_responses(opening);
  bad_start = cycle;
  for (int number = first; number <= last; number++) begin
    if (number < 9)
      link_bad_case($sformatf("malformed flit of kind %0d", number), number, LINK_REASON_MALFORMED, worst);
    else if (number == 9) link_bad_case("write requests past the credit limit", 100, LINK_REASON_CREDITS, worst);
    else if (number == 10)
      link_bad_case("read-data credits returned that were never used", 101, LINK_REASON_CREDITS, worst);
    else link_bad_case("read with a live tag", 102, LINK_REASON_LIVE_TAG, worst);
  end
  link_responses(closing);
  bad_cycles = cycle - bad_start;
  foreach (bad[h]) bad[h] = closing[h] - opening[h];
  measure("link_bad_host_fail_stop", real'(worst), "cycles", "at most 64");

  // Out-of-range and unmapped addresses get errors and leave the port up
  begin
    longint stop_before;
    stop_before = g_host[2].u_host.dut_tx_stop_cycle;
    progress("host 2: out-of-range and unmapped requests");
    for (int n = 0; n < 8; n++) begin
      send_one(2, TB_RD, 40'h1_0000_0000 + 40'(n));
      send_one(2, TB_WR_FULL, model.host_line(2047, n));
    end
    repeat (2000) @(posedge clk);
    if (g_host[2].u_host.dut_tx_stop_cycle != stop_before || !g_host[2].u_host.link_up)
      fail("host 2: out-of-range requests stopped the port");
  end

  link_stop_traffic();
  drain_and_check();

  // A clean spread of 1% or more would hide a miss of the 95% target
  foreach (bad[h]) begin
    real clean_rate;
    real bad_rate;
    real spread;
    if (h == 2) continue;
    clean_rate = real'(clean[0][h] + clean[1][h]) / real'(2 * clean_cycles);
    bad_rate = real'(bad[h]) / real'(bad_cycles);
    spread = clean_rate > 0.0 ? real'(clean[0][h] > clean[1][h] ? clean[0][h] - clean[1][h] :
                                      clean[1][h] - clean[0][h]) / real'(clean_cycles) / clean_rate : 1.0;
    progress($sformatf("host %0d: %0.4f responses per cycle clean, %0.4f over %0d cycles of bad cases", h,
                       clean_rate, bad_rate, bad_cycles));
    measure($sformatf("link_bad_host_clean_spread_host%0d", h), spread, "ratio", "under 0.01");
    measure($sformatf("link_bad_host_share_host%0d", h), clean_rate > 0.0 ? bad_rate / clean_rate : 0.0, "ratio",
            "at least 0.95");
    if (spread >= 0.01)
      fail($sformatf("host %0d: the clean windows differ by %0.3f, too much to measure the share", h, spread));
    if (bad_rate < 0.95 * clean_rate)
      fail($sformatf("host %0d: throughput fell from %0.3f to %0.3f responses per cycle", h, clean_rate, bad_rate));
  end
endtask

task automatic test_link_marker_data();
  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  link_bring_up(4'b0001);
  link_map_all(4'b0001);
  for (int n = 0; n < 48; n++) lines.push_back(model.host_line(0, n));

  // Lines of markers, aligned to lane words and at random bit offsets
  for (int pass = 0; pass < 4; pass++) begin
    progress($sformatf("marker lines, pass %0d", pass));
    foreach (lines[i]) begin
      tb_req_t request;
      bit [1023:0] pattern;
      int shift;
      request = make_request(0, TB_WR_FULL, lines[i], 0);
      pattern = {16{TB_MARKER}};
      shift = (pass == 0 || i % 2 == 0) ? 0 : $urandom_range(63, 1);
      request.data = 512'(pattern >> shift);
      issue(0, TB_WR_FULL, lines[i], request, 1);
    end
    foreach (lines[i]) send_one(0, TB_RD, lines[i]);
  end
  drain_and_check();
  link_no_retrains(4'b0001);
  if (!g_host[0].u_host.link_up) fail("host 0: link went down");
endtask

// Host 1 forgets its session, the port fails and is restarted
task automatic link_session_drop(int reads);
  longint stop;
  longint started;
  link_port_t port;
  // Pass a DATA flit each way first, because a side holds no session before one
  if (reads == 0) begin
    link_reads(1, 1);
    drain_and_check();
  end else begin
    link_reads(1, reads);
  end
  repeat (20) @(posedge clk);
  started = cycle;
  progress($sformatf("host 1: drops its session with %0d requests outstanding", g_host[1].u_host.live_count));
  g_host[1].u_host.drop_session();
  link_wait_stop(1, started, 40000, stop);
  progress($sformatf("host 1: the block stopped %0d cycles after the drop, %0d requests given up", stop - started,
                     g_host[1].u_host.lost_q.size()));
  repeat (100) @(posedge clk);
  link_expect_failed(1, LINK_REASON_SESSION);
  model.abandon_host(1);
  link_restart(1, 100000);
  link_wait_port_active(1, port);
  if (port.session || g_host[1].u_host.session) fail("host 1: a session before any DATA flit");
endtask

task automatic test_link_session();
  /*verilator no_inline_task*/
  link_bring_up(4'b0011);
  link_session_drop(0);
  link_map_all(4'b0011);
  run_traffic(4'b0011, 40, 50, 30);
  drain_and_check();
  link_session_drop(24);
  run_traffic(4'b0011, 60, 50, 30);
  drain_and_check();
endtask

// Responses of every host in a window of a given length while hosts 1 and 2 read
task automatic link_starve_window(int reads, longint length, output longint counts[4]);
  longint opening[4];
  longint closing[4];
  longint start = cycle;
  link_responses(opening);
  run_traffic(4'b0110, reads, 100, 0);
  while (cycle - start < length) @(posedge clk);
  link_responses(closing);
  foreach (counts[h]) counts[h] = closing[h] - opening[h];
endtask

// Hosts 0 and 3 spread their traffic over sixteen extents each with no hot lines.
// On one 64-line extent with 192 requests outstanding most of their trackers wait
// in line chains, so their rate follows the share of the tracker pool they hold and
// falls for thousands of cycles while the chains grow. The windows would then
// measure the chains rather than the block. The reference is the same reads of
// hosts 1 and 2 with credits returned, in windows of the same length.
task automatic test_link_starve();
  /*verilator no_inline_task*/
  longint starved[4];
  longint clean[2][4];
  longint opening[4];
  longint closing[4];
  longint start;
  longint window;
  longint stop[4];
  longint limit = 8 * 256;
  int reads = 180;
  void'($value$plusargs("starve_reads=%d", reads));
  apb_write(LINK_STARVE_LIMIT, 32'(limit / 256));
  link_bring_up(4'hF);
  link_map_all(4'hF);
  link_spread_extents(4'b1001, 16);
  hot_pct = 0;
  link_start_traffic(4'b1001, 1000000, 50, 30);
  repeat (2000) @(posedge clk);

  // Hosts 1 and 2 read and hold their credits until both ports fail-stop
  progress($sformatf("hosts 1 and 2 send %0d reads each and hold their credits", reads));
  u_probe.set_interval(500);
  g_host[1].u_host.hold_credits(1);
  g_host[2].u_host.hold_credits(1);
  link_responses(opening);
  start = cycle;
  run_traffic(4'b0110, reads, 100, 0);
  for (int h = 1; h <= 2; h++) begin
    link_wait_stop(h, start, limit + 20000, stop[h]);
    if (stop[h] >= 0) begin
      longint out;
      out = `JPM_LINK_GET(h, credit_out_pin);
      measure($sformatf("link_starve_host%0d", h), real'(stop[h] - out), "cycles", $sformatf("about %0d", limit));
      // The block ran out of credits when it sent that flit, a PHY latency and the transmit
      // lanes before the host saw it, and the timer counts in ticks of 256 cycles
      if (out < 0 || stop[h] - out < limit - 256 - TB_PHY_LATENCY - 16 || stop[h] - out > limit + 1024)
        fail($sformatf("host %0d: fail-stop %0d cycles after its credits ran out, limit %0d", h, stop[h] - out,
                       limit));
    end
  end
  link_responses(closing);
  window = cycle - start;
  u_probe.set_interval(0);
  u_probe.print_all();
  foreach (starved[h]) starved[h] = closing[h] - opening[h];
  link_expect_failed(1, LINK_REASON_STARVED);
  link_expect_failed(2, LINK_REASON_STARVED);
  for (int h = 1; h <= 2; h++) begin
    `JPM_LINK_DO(h, flush_requests())
    `JPM_LINK_DO(h, hold_credits(0))
    model.abandon_host(h);
  end

  // The same reads with credits returned, twice, in windows of the same length
  link_wait_down(1, 2000);
  link_wait_down(2, 2000);
  link_restart(1, 100000);
  link_restart(2, 100000);
  for (int pass = 0; pass < 2; pass++) begin
    progress($sformatf("clean window %0d: hosts 1 and 2 send %0d reads each, %0d cycles", pass, reads, window));
    link_starve_window(reads, window, clean[pass]);
    link_drain_hosts(4'b0110);
  end
  link_stop_traffic();
  drain_and_check();

  for (int h = 0; h < 4; h += 3) begin
    real clean_mean;
    real spread;
    real share;
    clean_mean = real'(clean[0][h] + clean[1][h]) / 2.0;
    spread = clean_mean > 0.0 ? real'(clean[0][h] > clean[1][h] ? clean[0][h] - clean[1][h] :
                                      clean[1][h] - clean[0][h]) / clean_mean : 1.0;
    share = clean_mean > 0.0 ? real'(starved[h]) / clean_mean : 0.0;
    progress($sformatf("host %0d: %0d responses in %0d cycles while starved, %0d and %0d in the clean windows", h,
                       starved[h], window, clean[0][h], clean[1][h]));
    measure($sformatf("link_starve_clean_spread_host%0d", h), spread, "ratio", "none, printed as the noise");
    measure($sformatf("link_starve_share_host%0d", h), share, "ratio", "at least 0.95");
    if (share < 0.95) fail($sformatf("host %0d: throughput fell to %0.3f of the clean windows", h, share));
  end
endtask

// Wait until the masked hosts have no request outstanding
task automatic link_drain_hosts(bit [3:0] mask);
  longint start = cycle;
  bit busy;
  do begin
    busy = 0;
    for (int h = 0; h < 4; h++) if (mask[h] && model.outstanding[h] != 0) busy = 1;
    if (busy) @(posedge clk);
  end while (busy && cycle - start < 100000);
  if (busy) fail($sformatf("hosts %b did not drain", mask));
endtask

// A single CRC2 error in each direction after every flit has been acked
task automatic test_link_nak();
  /*verilator no_inline_task*/
  bit [31:0] replays_before;
  bit [31:0] replays_after;
  int naks;
  int timeouts;
  longint replayed;
  int crc2_before;
  int naks_sent;
  longint start;
  link_bring_up(4'b0001);
  link_map_all(4'b0001);
  run_traffic(4'b0001, 30, 50, 30);
  drain_and_check();

  // Toward the block: the ERROR names the flit just before the ack pointer
  start = cycle;
  while (g_host[0].u_host.ack_ptr != g_host[0].u_host.tail_seq && cycle - start < 2000) @(posedge clk);
  naks = g_host[0].u_host.naks_received;
  timeouts = g_host[0].u_host.replay_timeouts;
  replayed = g_host[0].u_host.flits_replayed;
  g_host[0].u_host.corrupt_next_flit();
  link_reads(0, 3);
  drain_and_check();
  if (g_host[0].u_host.naks_received != naks + 1 || g_host[0].u_host.replay_timeouts != timeouts ||
      g_host[0].u_host.flits_replayed == replayed)
    fail($sformatf("host 0: %0d ERROR acks, %0d replay timeouts and %0d replays after one bad flit",
                   g_host[0].u_host.naks_received - naks, g_host[0].u_host.replay_timeouts - timeouts,
                   g_host[0].u_host.flits_replayed - replayed));
  else
    measure("link_nak_turnaround", real'(g_host[0].u_host.nak_cycle - g_host[0].u_host.corrupt_cycle), "cycles",
            "under the replay timeout of 512");

  // From the block: one DATA flit arrives with a payload bit flipped
  apb_read(link_reg(0, LINK_PORT_REPLAYS), replays_before);
  crc2_before = g_host[0].u_host.crc2_errors;
  naks_sent = g_host[0].u_host.naks_sent;
  g_host[0].u_host.corrupt_next_rx();
  link_reads(0, 24);
  drain_and_check();
  apb_read(link_reg(0, LINK_PORT_REPLAYS), replays_after);
  if (g_host[0].u_host.crc2_errors == crc2_before) fail("host 0: no DATA flit from the block was hit");
  else if (g_host[0].u_host.naks_sent == naks_sent || replays_after == replays_before)
    fail($sformatf("host 0: %0d ERROR acks sent, the port counted %0d replays", g_host[0].u_host.naks_sent - naks_sent,
                   replays_after - replays_before));

  // The same, with the ERROR ack lost, so the block must rewind on IGNORED
  start = cycle;
  g_host[0].u_host.lose_next_nak();
  g_host[0].u_host.corrupt_next_rx();
  link_reads(0, 24);
  drain_and_check();
  if (g_host[0].u_host.lost_nak_cycle < start || g_host[0].u_host.discard_exit_cycle < g_host[0].u_host.lost_nak_cycle)
    fail("host 0: no ERROR ack was lost, or the agent never left discard mode");
  else begin
    longint recovery;
    recovery = g_host[0].u_host.discard_exit_cycle - g_host[0].u_host.lost_nak_cycle;
    measure("link_lost_nak_recovery", real'(recovery), "cycles", "under the replay timeout of 512");
    if (recovery >= TB_REPLAY_TIMEOUT) fail($sformatf("host 0: lost ERROR recovered after %0d cycles", recovery));
  end
endtask

// One lane of a host at the largest skew, 96 UI, and the others at random
// skew, across a silence in each direction. The host falls silent right after
// a DATA flit, which the block must accept before the silence retrains it, and
// later the block stops sending while its port is disabled. Traffic runs
// before, between and after, and the scoreboard checks every response.
task automatic test_link_skew_silence();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  int slow = $urandom_range(7);
  bit [31:0] counts_before[3];
  bit [31:0] counts_after[3];
  link_port_t port;
  longint flits;
  longint muted_at;
  longint waited;
  bit [7:0] tail;
  for (int lane = 0; lane < TB_LANES; lane++)
    `JPM_LINK_DO(host, set_skew(lane, lane == slow ? TB_MAX_SKEW : $urandom_range(TB_MAX_SKEW)))
  progress($sformatf("host %0d: lane %0d at %0d UI of skew, the others at random", host, slow, TB_MAX_SKEW));
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 200, 50, 30);
  drain_and_check();
  spec_expect_session(host);

  // Silence toward the block right after a DATA flit, with requests in flight
  spec_port_counts(host, counts_before);
  flits = `JPM_LINK_GET(host, flits_sent);
  for (int n = 0; n < 48; n++) begin
    int pick = $urandom_range(99);
    send_one(host, pick < 50 ? TB_RD : pick < 75 ? TB_WR_FULL : TB_WR_PART,
             model.host_line($urandom_range(1), $urandom_range(LINES_PER_EXTENT - 1)));
  end
  while (`JPM_LINK_GET(host, flits_sent) == flits) @(posedge clk);
  `JPM_LINK_DO(host, go_silent())
  while (!`JPM_LINK_GET(host, muted)) @(posedge clk);
  muted_at = cycle;
  tail = `JPM_LINK_GET(host, tail_seq);
  progress($sformatf("host %0d: silent after DATA flit %0d", host, tail - 8'd1));

  // Both cables and a few flits of the block, well before its silence timeout
  repeat (2 * TB_PHY_LATENCY + 100) @(posedge clk);
  if (`JPM_LINK_GET(host, ack_ptr) != tail)
    fail($sformatf("host %0d: the block acked up to flit %0d of the %0d sent before the silence", host,
                   `JPM_LINK_GET(host, ack_ptr) - 8'd1, tail - 8'd1));

  // The block retrains on the silence, then the host trains again and resumes
  do begin
    repeat (64) @(posedge clk);
    spec_port_counts(host, counts_after);
  end while (counts_after[1] == counts_before[1] && cycle - muted_at < LINK_RETRAIN_LIMIT);
  if (counts_after[1] != counts_before[1] + 1)
    fail($sformatf("host %0d: %0d retrains at the port after the silence, expected 1", host,
                   counts_after[1] - counts_before[1]));
  progress($sformatf("host %0d: the port retrained %0d cycles after the silence", host, cycle - muted_at));
  `JPM_LINK_DO(host, speak_again())
  link_wait_up(host, LINK_UP_CYCLES, waited);
  link_wait_port_active(host, port);
  wait_host_idle(host, 40000);
  spec_host_traffic(host, 100);
  spec_expect_session(host);

  // Silence from the block: disable the port while it streams responses
  spec_port_counts(host, counts_before);
  flits = `JPM_LINK_GET(host, flits_received);
  link_reads(host, 64);
  while (`JPM_LINK_GET(host, flits_received) < flits + 4) @(posedge clk);
  apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
  progress($sformatf("host %0d: port disabled with %0d requests in flight", host, model.outstanding[host]));
  repeat (2 * TB_PHY_LATENCY + 200) @(posedge clk);
  apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
  link_wait_up(host, LINK_UP_CYCLES, waited);
  link_wait_port_active(host, port);
  wait_host_idle(host, 40000);
  spec_port_counts(host, counts_after);
  if (counts_after[2] != counts_before[2])
    fail($sformatf("host %0d: %0d fail-stops across the disable", host, counts_after[2] - counts_before[2]));

  // Traffic after both silences, then every request answered exactly once
  run_traffic(4'b1111, 200, 50, 30);
  drain_and_check();
  spec_expect_session(host);
endtask

// ---------------------------------------------------------------------------
// Pauses at the largest skew

localparam int LINK_PAUSE_SHORTEST = 40;
localparam int LINK_PAUSE_LONGEST = 63;
localparam int LINK_PAUSE_SPACING_MIN = 120;
localparam int LINK_PAUSE_SPACING_MAX = 320;
localparam bit [11:0] LINK_PORT_ATTEMPTS = 12'h00C;
localparam int LINK_PORT_COUNTERS = 8;

// Gap runs at the input of each host's two cables, toward the block (0) and from it (1)
bit link_gap_watch;
int link_gap_hits[HOSTS][2][LINK_PAUSE_LONGEST+1];
int link_gap_longer[HOSTS][2];

// Port counters from TRAIN_ATTEMPTS to FAIL_STOPS
task automatic link_port_counters(int host, output bit [31:0] counts[LINK_PORT_COUNTERS]);
  for (int k = 0; k < LINK_PORT_COUNTERS; k++) apb_read(link_reg(host, LINK_PORT_ATTEMPTS + 12'(4 * k)), counts[k]);
endtask

// Agent counts that a clean link keeps
function automatic void link_agent_counters(int host, output longint counts[8]);
  counts[0] = `JPM_LINK_GET(host, crc_errors);
  counts[1] = `JPM_LINK_GET(host, idle_crc_errors);
  counts[2] = `JPM_LINK_GET(host, naks_sent);
  counts[3] = `JPM_LINK_GET(host, naks_received);
  counts[4] = `JPM_LINK_GET(host, replay_timeouts);
  counts[5] = `JPM_LINK_GET(host, flits_replayed);
  counts[6] = `JPM_LINK_GET(host, rx_replayed);
  counts[7] = `JPM_LINK_GET(host, retrains) + `JPM_LINK_GET(host, train_failures);
endfunction

// Count the lengths of the runs of cycles in which no lane enters a cable
task automatic link_watch_gaps(int host);
  int run[2] = '{0, 0};
  while (link_gap_watch) begin
    bit word[2];
    @(posedge clk);
    word[0] = |`JPM_LINK_GET(host, tx_lane_valid);
    word[1] = |`JPM_LINK_GET(host, dut_tx_taken);
    for (int side = 0; side < 2; side++) begin
      if (!word[side]) begin
        run[side]++;
      end else if (run[side] > 0) begin
        if (run[side] > LINK_PAUSE_LONGEST) link_gap_longer[host][side]++;
        else link_gap_hits[host][side][run[side]]++;
        run[side] = 0;
      end
    end
  end
endtask

// Pause each side once for every length, in random order, with flits between
task automatic link_pause_sweep(int host);
  int lengths[$];
  for (int n = LINK_PAUSE_SHORTEST; n <= LINK_PAUSE_LONGEST; n++) begin
    lengths.push_back(n);
    lengths.push_back(-n);
  end
  lengths.shuffle();
  foreach (lengths[i]) begin
    repeat ($urandom_range(LINK_PAUSE_SPACING_MAX, LINK_PAUSE_SPACING_MIN)) @(posedge clk);
    if (lengths[i] > 0) `JPM_LINK_DO(host, pause(lengths[i]))
    else `JPM_LINK_DO(host, stall_block(-lengths[i]))
    repeat (lengths[i] > 0 ? lengths[i] : -lengths[i]) @(posedge clk);
  end
  progress($sformatf("host %0d: %0d pauses done", host, lengths.size()));
endtask

// Every host has one lane in use at 96 UI of skew and another at none, in
// both directions, and the other lanes at random. While reads and writes run,
// the host pauses its lanes, and stalls the block's through its transmit
// PHY-ready, once for every length from 40 to 63 cycles. Flits follow each
// pause without a retrain. The pauses must leave no CRC error, ERROR ack,
// replay, retrain or record on either side, and the scoreboard checks every
// response.
task automatic test_link_skew_pause();
  /*verilator no_inline_task*/
  bit [31:0] port_before[HOSTS][LINK_PORT_COUNTERS];
  bit [31:0] port_after[LINK_PORT_COUNTERS];
  longint agent_before[HOSTS][8];
  longint agent_after[8];
  string port_names[LINK_PORT_COUNTERS] = '{"training attempts", "CRC1 errors", "CRC2 errors", "IDLE CRC errors",
                                            "ERROR acks", "replays", "retrains", "fail-stops"};
  string agent_names[8] = '{"CRC errors", "IDLE CRC errors", "ERROR acks sent", "ERROR acks received",
                            "replay timeouts", "replayed flits", "replayed flits received", "retrains"};

  // Set the skew of every lane in both directions
  for (int h = 0; h < HOSTS; h++) begin
    int slow = $urandom_range(7);
    int fast = (slow + $urandom_range(7, 1)) % 8;
    for (int lane = 0; lane < TB_LANES; lane++)
      `JPM_LINK_DO(h, set_skew(lane, lane == slow ? TB_MAX_SKEW : lane == fast ? 0 : $urandom_range(TB_MAX_SKEW)))
    progress($sformatf("host %0d: lane %0d at %0d UI of skew, lane %0d at none, the others at random", h, slow,
                       TB_MAX_SKEW, fast));
  end
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 100, 50, 30);
  drain_and_check();

  // Take the counts once the links carry traffic
  spec_clear_all_records();
  for (int h = 0; h < HOSTS; h++) begin
    link_port_counters(h, port_before[h]);
    link_agent_counters(h, agent_before[h]);
    for (int side = 0; side < 2; side++) begin
      link_gap_longer[h][side] = 0;
      for (int n = 0; n <= LINK_PAUSE_LONGEST; n++) link_gap_hits[h][side][n] = 0;
    end
  end

  // Pause every host in both directions under traffic
  link_gap_watch = 1;
  for (int h = 0; h < HOSTS; h++) begin
    automatic int host = h;
    fork
      link_watch_gaps(host);
    join_none
  end
  link_start_traffic(4'b1111, 1000000, 50, 30);
  fork
    link_pause_sweep(0);
    link_pause_sweep(1);
    link_pause_sweep(2);
    link_pause_sweep(3);
  join
  repeat (200) @(posedge clk);
  link_gap_watch = 0;
  link_stop_traffic();
  drain_and_check();

  // Check that every length reached the cable input in both directions
  for (int h = 0; h < HOSTS; h++) begin
    for (int side = 0; side < 2; side++) begin
      string missing = "";
      for (int n = LINK_PAUSE_SHORTEST; n <= LINK_PAUSE_LONGEST; n++)
        if (link_gap_hits[h][side][n] == 0) missing = {missing, $sformatf(" %0d", n)};
      if (missing != "")
        fail($sformatf("host %0d: no pause %s the block of%s cycles", h, side == 0 ? "toward" : "from", missing));
      if (link_gap_longer[h][side] != 0)
        fail($sformatf("host %0d: %0d pauses %s the block longer than %0d cycles", h, link_gap_longer[h][side],
                       side == 0 ? "toward" : "from", LINK_PAUSE_LONGEST));
    end
  end

  // Check the port counters, the agents' counts and the record queues
  for (int h = 0; h < HOSTS; h++) begin
    link_port_counters(h, port_after);
    for (int k = 0; k < LINK_PORT_COUNTERS; k++)
      if (port_after[k] != port_before[h][k])
        fail($sformatf("host %0d: the port's %s went from %0d to %0d over the pauses", h, port_names[k],
                       port_before[h][k], port_after[k]));
    link_agent_counters(h, agent_after);
    for (int k = 0; k < 8; k++)
      if (agent_after[k] != agent_before[h][k])
        fail($sformatf("host %0d: the agent's %s went from %0d to %0d over the pauses", h, agent_names[k],
                       agent_before[h][k], agent_after[k]));
    spec_expect_session(h);
  end
  for (int queue = 0; queue <= ERRQ_GLOBAL; queue++) spec_expect_no_records(queue, "pauses at 96 UI of skew");
  progress("every pause length from 40 to 63 cycles passed in both directions of every host");
endtask

// ---------------------------------------------------------------------------
// PRBS error counts

localparam bit [11:0] LINK_PORT_PRBS = 12'h02C;
localparam int LINK_PRBS_IDLE_CYCLES = 400;
localparam int LINK_PRBS_SAMPLE = 25;
localparam int LINK_PRBS_MALFORMED = 0;
localparam int LINK_PRBS_DISABLED = 9;

// Lane B gets one flipped bit in the control word and in three PRBS words of each of three blocks, once every
// lane of the port has had time to lock and deskew. Only the PRBS words count.
localparam int LINK_FLIP_BLOCKS = 3;
localparam int LINK_FLIP_PRBS_PER_BLOCK = 3;
localparam int LINK_FLIP_START = 160;

// A lane that never locks counts the 14 PRBS words of every block the port trains on after deskew. The port
// stays in TRAIN for 64 blocks with a lane that is never good, and the bounds leave room on both sides.
localparam int LINK_STUCK_MIN = TB_PRBS_WORDS * 48;
localparam int LINK_STUCK_MAX = TB_PRBS_WORDS * 96;

longint link_first_tx[4] = '{-1, -1, -1, -1};
int     link_flip_host = -1;
int     link_flip_lane = 0;
int     link_flip_word = 0;
int     link_flip_blocks = 0;
int     link_flip_prbs = 0;
int     link_flip_other = 0;
bit     link_flip_armed = 0;

// First lane word of each port after the start of the test. The watchers run as processes of the tests that
// use them, because a process of the module would move the random seeds of every other test.
task automatic link_watch_first_tx();
  forever begin
    @(posedge clk);
    for (int h = 0; h < 4; h++) if (link_first_tx[h] < 0 && tx_valid[h] != '0) link_first_tx[h] = cycle;
  end
endtask

// Flip bit 5 of chosen words of one lane toward the block. At the falling edge the agent's lane word is the one
// that the PHY model takes at the next rising edge, so the flip lands on exactly that word.
function automatic bit link_agent_word(int host, int lane, output bit [63:0] word);
  case (host)
    0: begin word = g_host[0].u_host.tx_lane_data[lane]; return g_host[0].u_host.tx_lane_valid[lane]; end
    1: begin word = g_host[1].u_host.tx_lane_data[lane]; return g_host[1].u_host.tx_lane_valid[lane]; end
    2: begin word = g_host[2].u_host.tx_lane_data[lane]; return g_host[2].u_host.tx_lane_valid[lane]; end
    default: begin word = g_host[3].u_host.tx_lane_data[lane]; return g_host[3].u_host.tx_lane_valid[lane]; end
  endcase
endfunction

task automatic link_flip_words();
  forever begin
    bit [63:0] word;
    @(negedge clk);
    if (link_flip_host >= 0 && link_agent_word(link_flip_host, link_flip_lane, word)) begin
      link_flip_word = word == TB_MARKER ? 0 : link_flip_word + 1;
      if (link_flip_armed && link_flip_word == 0 && link_flip_blocks < LINK_FLIP_BLOCKS &&
          link_first_tx[link_flip_host] >= 0 && cycle >= link_first_tx[link_flip_host] + LINK_FLIP_START)
        link_flip_blocks++;
      if (link_flip_armed && link_flip_blocks > 0 && link_flip_word inside {1, 2, 9, 15}) begin
        if (link_flip_word == 1) link_flip_other++;
        else link_flip_prbs++;
        `JPM_LINK_DO(link_flip_host, u_phy_to_dut.flip_next(link_flip_lane))
      end
      if (link_flip_blocks == LINK_FLIP_BLOCKS && link_flip_word == TB_BLOCK_WORDS - 1) link_flip_armed = 0;
    end
  end
endtask

task automatic link_read_prbs(int host, output int counts[9]);
  for (int k = 0; k < 5; k++) begin
    bit [31:0] value;
    apb_read(link_reg(host, LINK_PORT_PRBS + 12'(4 * k)), value);
    counts[2*k] = int'(value[15:0]);
    if (k < 4) counts[2*k+1] = int'(value[31:16]);
  end
endtask

function automatic string link_prbs_text(int counts[9]);
  string text = "";
  for (int lane = 0; lane < 9; lane++) text = {text, $sformatf(" %0d", counts[lane])};
  return text;
endfunction

// Every lane of a port at the counts expected, lanes in the mask at any value from low to high
task automatic link_expect_prbs(int host, int expected[9], string label, bit [8:0] ranged = '0, int low = 0,
                                int high = 0);
  int counts[9];
  bit wrong = 0;
  link_read_prbs(host, counts);
  for (int lane = 0; lane < 9; lane++) begin
    if (ranged[lane]) wrong |= counts[lane] < low || counts[lane] > high;
    else wrong |= counts[lane] != expected[lane];
  end
  progress($sformatf("%s: port %0d PRBS_ERRORS%s", label, host, link_prbs_text(counts)));
  if (wrong)
    fail($sformatf("%s: port %0d PRBS_ERRORS%s, expected%s%s", label, host, link_prbs_text(counts),
                   link_prbs_text(expected), ranged != 0 ? $sformatf(" with lanes %b from %0d to %0d", ranged, low,
                                                                     high) : ""));
endtask

task automatic link_expect_prbs_zero(bit [3:0] mask, string label);
  int zero[9] = '{default: 0};
  for (int h = 0; h < 4; h++) if (mask[h]) link_expect_prbs(h, zero, label);
endtask

// Counts of a port sampled over a window, each sample against the first
task automatic link_prbs_steady(int host, int cycles, string label, output int first[9]);
  longint start = cycle;
  link_read_prbs(host, first);
  while (cycle - start < cycles) begin
    int counts[9];
    repeat (LINK_PRBS_SAMPLE) @(posedge clk);
    link_read_prbs(host, counts);
    if (counts != first) begin
      fail($sformatf("%s: port %0d PRBS_ERRORS moved from%s to%s in %0d cycles", label, host,
                     link_prbs_text(first), link_prbs_text(counts), cycle - start));
      return;
    end
  end
endtask

// Bring the links down by clearing ENABLE, and up again
task automatic link_enable_cycle(bit [3:0] mask, int cycles);
  for (int h = 0; h < 4; h++) if (mask[h]) apb_write(link_reg(h, LINK_PORT_CTRL), 32'h0);
  repeat (cycles) @(posedge clk);
  for (int h = 0; h < 4; h++) if (mask[h]) apb_write(link_reg(h, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
  for (int h = 0; h < 4; h++) if (mask[h]) link_wait_down(h, 2000);
  wait_links_up(mask, LINK_UP_CYCLES);
endtask

// Clean training: partners running before the ports train, partners that start with a whole block after it,
// then a bring-up after ENABLE is cleared and one after the hosts retrain
task automatic link_prbs_clean_run(bit skew);
  bit [31:0] status;
  int zero[9] = '{default: 0};
  fork
    link_watch_first_tx();
  join_none
  if (skew) begin
    progress("random skew up to 96 UI on every lane in both directions");
    link_skew_all();
  end

  // Hosts 0 and 1 start when their ports send the first lane word
  g_host[0].u_host.power_off();
  g_host[1].u_host.power_off();

  progress("PRBS_ERRORS before INIT_DONE, hosts 2 and 3 already training");
  begin
    bit counted[4] = '{default: 0};
    int reads = 0;
    do begin
      apb_read(REG_STATUS, status);
      for (int h = 0; h < 4 && !(status & STATUS_INIT_DONE); h++) begin
        int counts[9];
        link_read_prbs(h, counts);
        if (counts != zero && !counted[h])
          fail($sformatf("before INIT_DONE: port %0d PRBS_ERRORS%s", h, link_prbs_text(counts)));
        if (counts != zero) counted[h] = 1;
      end
      reads++;
      repeat (100) @(posedge clk);
    end while (!(status & STATUS_INIT_DONE) && cycle < 10000);
    progress($sformatf("PRBS_ERRORS of every port read %0d times before INIT_DONE", reads));
    link_expect_prbs_zero(4'hF, "at INIT_DONE");
  end

  fork
    begin
      while (link_first_tx[0] < 0) @(posedge clk);
      g_host[0].u_host.power_on();
    end
    begin
      while (link_first_tx[1] < 0) @(posedge clk);
      g_host[1].u_host.power_on();
    end
  join
  link_bring_up(4'hF);
  for (int h = 0; h < 4; h++) link_check_port(h, 8, TB_SPARE_LANE);
  link_expect_prbs_zero(4'hF, "first bring-up");

  link_map_all(4'hF);
  run_traffic(4'hF, 200, 50, 30);
  drain_and_check();
  link_expect_prbs_zero(4'hF, "after traffic");

  progress("ENABLE cleared for 300 cycles on every port, then set");
  link_enable_cycle(4'hF, 300);
  link_expect_prbs_zero(4'hF, "bring-up after ENABLE");

  progress("every host retrains");
  for (int h = 0; h < 4; h++) `JPM_LINK_DO(h, retrain("PRBS count test"))
  for (int h = 0; h < 4; h++) link_wait_down(h, 2000);
  wait_links_up(4'hF, LINK_UP_CYCLES);
  link_expect_prbs_zero(4'hF, "bring-up after a host retrain");

  run_traffic(4'hF, 200, 50, 30);
  drain_and_check();
  link_expect_prbs_zero(4'hF, "at the end");
endtask

task automatic test_link_prbs_clean();
  /*verilator no_inline_task*/
  link_prbs_clean_run(0);
endtask

task automatic test_link_prbs_skew();
  /*verilator no_inline_task*/
  link_prbs_clean_run(1);
endtask

// Fail-stop a port with a malformed flit and wait for FAILED
task automatic link_prbs_fail_stop(int host, output longint failed);
  link_port_t port;
  longint start = cycle;
  reset_reserve_tags(host);
  `JPM_LINK_DO(host, inject_malformed(LINK_PRBS_MALFORMED))
  for (int n = 0; n < 4; n++) send_one(host, TB_RD, model.host_line(0, n));
  failed = -1;
  do begin
    link_read_port(host, port);
    if (port.state == LINK_STATE_FAILED) failed = cycle;
  end while (failed < 0 && cycle - start < 2000);
  if (failed < 0) fail($sformatf("port %0d not FAILED after a malformed flit", host));
  `JPM_LINK_DO(host, flush_requests())
  model.abandon_host(host);
endtask

task automatic test_link_prbs_idle();
  /*verilator no_inline_task*/
  int first[9];
  int before_stop[9];
  int zero[9] = '{default: 0};
  longint failed;
  longint stop;
  longint accepted;
  link_port_t port;
  bit [31:0] result;
  link_bring_up(4'hF);
  link_map_all(4'hF);
  run_traffic(4'hF, 100, 50, 30);
  drain_and_check();
  link_expect_prbs_zero(4'hF, "first bring-up");

  // Port 0 disabled while its partner sends flits, then training blocks once it has seen the silence
  progress("port 0: ENABLE cleared with traffic running");
  link_start_traffic(4'b0001, 1000000, 50, 30);
  repeat (200) @(posedge clk);
  link_read_prbs(0, before_stop);
  apb_write(link_reg(0, LINK_PORT_CTRL), 32'h0);
  repeat (4) @(posedge clk);
  link_read_port(0, port);
  if (port.state != LINK_PRBS_DISABLED)
    fail($sformatf("port 0 in state %0d after ENABLE was cleared", port.state));
  link_prbs_steady(0, LINK_PRBS_IDLE_CYCLES, "DISABLED", first);
  if (first != before_stop)
    fail($sformatf("port 0: PRBS_ERRORS went from%s to%s as ENABLE was cleared", link_prbs_text(before_stop),
                   link_prbs_text(first)));
  link_stop_traffic();
  link_wait_down(0, 2000);
  apb_write(link_reg(0, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
  wait_links_up(4'b0001, LINK_UP_CYCLES);
  drain_and_check();
  link_expect_prbs_zero(4'b0001, "port 0 back from DISABLED");

  // Port 1 fail-stopped while its partner sends flits, then training blocks
  progress("port 1: fail-stop, then 400 cycles in FAILED");
  link_read_prbs(1, before_stop);
  link_prbs_fail_stop(1, failed);
  link_prbs_steady(1, LINK_PRBS_IDLE_CYCLES, "FAILED", first);
  if (first != before_stop)
    fail($sformatf("port 1: PRBS_ERRORS went from%s to%s as the port fail-stopped", link_prbs_text(before_stop),
                   link_prbs_text(first)));
  link_restart(1, 100000);
  link_expect_prbs_zero(4'b0010, "port 1 after the restart");

  // Port 2 restarted as soon as it reads FAILED, while the partner's flits still arrive
  progress("port 2: fail-stop and a restart while flits still arrive");
  link_prbs_fail_stop(2, failed);
  do begin
    apb_write(link_reg(2, LINK_PORT_CTRL), LINK_CTRL_ENABLE | LINK_CTRL_RESTART);
    apb_read(link_reg(2, LINK_PORT_RESTART), result);
  end while (result[1:0] != 2'd1 && cycle - failed < 200);
  accepted = cycle;
  if (result[1:0] != 2'd1) fail($sformatf("port 2: restart refused for 200 cycles, PORT_RESTART %h", result));
  if (!`JPM_LINK_GET(2, link_up))
    fail("port 2: the host had stopped sending flits before the restart, so the case was not reached");
  progress($sformatf("port 2: FAILED seen in cycle %0d, restart accepted in cycle %0d", failed, accepted));
  link_prbs_steady(2, 300, "after a restart with flits arriving", first);
  if (first != zero) fail($sformatf("port 2: PRBS_ERRORS%s just after the restart", link_prbs_text(first)));
  link_wait_down(2, 2000);
  wait_links_up(4'b0100, LINK_UP_CYCLES);
  link_expect_prbs_zero(4'b0100, "port 2 up after the restart");

  link_expect_prbs_zero(4'b1000, "port 3 at the end");
  for (int h = 0; h < 4; h++) targets[h] = '{0};
  run_traffic(4'hF, 100, 50, 30);
  drain_and_check();
endtask

// A lane toward the block that never locks, and a lane with flipped words once the port has deskewed
task automatic test_link_prbs_lane();
  /*verilator no_inline_task*/
  int stuck_lane[2] = '{3, 8};
  int flip_lane[2] = '{6, 0};
  int expected[9];
  fork
    link_watch_first_tx();
    link_flip_words();
  join_none
  for (int h = 0; h < 2; h++) begin
    `JPM_LINK_DO(h, u_phy_to_dut.set_stuck(stuck_lane[h], h == 0 ? 2 : 1))
    progress($sformatf("host %0d: lane %0d stuck toward the block, flips on lane %0d", h, stuck_lane[h], flip_lane[h]));
  end

  // Flip words of host 0 first, then of host 1, each early in its port's training
  for (int h = 0; h < 2; h++) begin
    longint start = cycle;
    link_flip_host = h;
    link_flip_lane = flip_lane[h];
    link_flip_blocks = 0;
    link_flip_prbs = 0;
    link_flip_other = 0;
    link_flip_armed = 1;
    while (link_flip_armed && cycle - start < 20000) @(posedge clk);
    if (link_flip_armed || link_flip_prbs != LINK_FLIP_BLOCKS * LINK_FLIP_PRBS_PER_BLOCK)
      fail($sformatf("host %0d: %0d PRBS words flipped, expected %0d", h, link_flip_prbs,
                     LINK_FLIP_BLOCKS * LINK_FLIP_PRBS_PER_BLOCK));
    progress($sformatf("host %0d: flipped %0d PRBS words and %0d control words of lane %0d from cycle %0d", h,
                       link_flip_prbs, link_flip_other, flip_lane[h], link_first_tx[h] + LINK_FLIP_START));
    link_flip_host = -1;
  end

  link_bring_up(4'hF);
  for (int h = 0; h < 4; h++) begin
    link_port_t port;
    link_read_port(h, port);
    if (h < 2 && port.state == LINK_STATE_ACTIVE && port.bad != 9'(1 << stuck_lane[h]))
      fail($sformatf("port %0d: bad lanes %b, expected lane %0d", h, port.bad, stuck_lane[h]));
  end
  for (int h = 0; h < 4; h++) begin
    expected = '{default: 0};
    if (h < 2) begin
      expected[flip_lane[h]] = LINK_FLIP_BLOCKS * LINK_FLIP_PRBS_PER_BLOCK;
      link_expect_prbs(h, expected, "stuck and flipped lanes", 9'(1 << stuck_lane[h]), LINK_STUCK_MIN,
                       LINK_STUCK_MAX);
    end else begin
      link_expect_prbs(h, expected, "clean ports");
    end
  end

  // The counts hold while the links run
  link_map_all(4'hF);
  run_traffic(4'hF, 200, 50, 30);
  drain_and_check();
  for (int h = 2; h < 4; h++) link_expect_prbs(h, expected, "clean ports after traffic");
endtask

task automatic run_link_test(string name, output bit handled);
  handled = 1;
  case (name)
    "link_bringup": test_link_bringup();
    "link_dead_lane": test_link_dead_lane();
    "link_lane_fail": test_link_lane_fail();
    "link_bad_host": test_link_bad_host();
    "link_marker_data": test_link_marker_data();
    "link_session": test_link_session();
    "link_starve": test_link_starve();
    "link_nak": test_link_nak();
    "link_skew_silence": test_link_skew_silence();
    "link_skew_pause": test_link_skew_pause();
    "link_prbs_clean": test_link_prbs_clean();
    "link_prbs_skew": test_link_prbs_skew();
    "link_prbs_idle": test_link_prbs_idle();
    "link_prbs_lane": test_link_prbs_lane();
    default: handled = 0;
  endcase
endtask

`undef JPM_LINK_DO
`undef JPM_LINK_GET
