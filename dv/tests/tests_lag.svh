// Clear of ENABLE with a lane outside the map lagging

localparam int LAG_STATE_DISABLED = 9;
localparam int LAG_MALFORMED_OPCODE_15 = 11;
localparam int LAG_DRAIN_BOUND = 4;
localparam int LAG_AFTER_CYCLES = 8;
localparam int LAG_FLIT_WAIT = 1000;

// What follows the malformed flit at the pins
localparam int LAG_AFTER_NONE = 0;
localparam int LAG_AFTER_GAPS = 1;
localparam int LAG_AFTER_RX_READY = 2;

// Lane delays toward the port in UI, by physical lane
localparam int LAG_SPARE_DELAYS[TB_LANES] = '{46, 46, 46, 46, 46, 46, 46, 46, 142};
localparam int LAG_GAP_DELAYS[TB_LANES] = '{0, 0, 0, 0, 0, 0, 0, 0, 64};
localparam int LAG_SPREAD_DELAYS[TB_LANES] = '{53, 64, 75, 86, 96, 107, 117, 128, 131};
// At x4 lanes 2 and 6 are stuck, so lanes 4, 5, 7 and 8 carry the flits and lane 1 is the latest
localparam int LAG_X4_DELAYS[TB_LANES] = '{60, 141, 52, 100, 52, 124, 52, 88, 70};
localparam int LAG_X4_LOW_LANE = 2;
localparam int LAG_X4_HIGH_LANE = 6;

`define JPM_LAG_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_LAG_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

function automatic string lag_after_name(int after);
  case (after)
    LAG_AFTER_GAPS: return "gaps";
    LAG_AFTER_RX_READY: return "receive PHY not ready";
    default: return "plain";
  endcase
endfunction

function automatic string lag_point_name(int late);
  return late < 0 ? $sformatf("L = A-%0d", -late) : $sformatf("L = A+%0d", late);
endfunction

function automatic bit [8:0] lag_x4_bad();
  return (9'h1 << LAG_X4_LOW_LANE) | (9'h1 << LAG_X4_HIGH_LANE);
endfunction

// Physical lanes that carry flit words toward the port
function automatic bit [8:0] lag_used_lanes(int host);
  bit [8:0] used = '0;
  for (int logical = 0; logical < 8; logical++)
    if (`JPM_LAG_GET(host, width) == 8 || logical / 4 == `JPM_LAG_GET(host, half))
      used[tb_phys_lane(logical, `JPM_LAG_GET(host, skip_lane))] = 1'b1;
  return used;
endfunction

function automatic int lag_whole_cycles(int ui);
  return (ui + TB_LANE_W - 1) / TB_LANE_W;
endfunction

// Cycle in which each lane holds whole the words sent with the last beat.
// The latest lane in use sets L, so the others are there by L.
function automatic string lag_lane_cycles(int host, longint last_beat);
  bit [8:0] used = lag_used_lanes(host);
  bit [8:0] bad = `JPM_LAG_GET(host, bad_lanes);
  longint sent;
  string text = "";
  int most = 0;
  for (int lane = 0; lane < TB_LANES; lane++)
    if (used[lane] && `JPM_LAG_GET(host, u_phy_to_dut.skew[lane]) > most) most = `JPM_LAG_GET(host, u_phy_to_dut.skew[lane]);
  sent = last_beat - lag_whole_cycles(most);
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (bad[lane]) continue;
    text = {text, $sformatf(" %0d%s:%0d", lane, used[lane] ? "" : " (outside)",
                            sent + lag_whole_cycles(`JPM_LAG_GET(host, u_phy_to_dut.skew[lane])))};
  end
  return text;
endfunction

// Draw delays within the deskew limit with the spare lane 8 the latest
task automatic lag_draw_delays(output int delays[TB_LANES]);
  int earliest = $urandom_range(TB_MAX_DELAY - TB_MAX_SKEW);
  int latest = earliest + $urandom_range(TB_MAX_SKEW, 1);
  int first = $urandom_range(7);
  for (int lane = 0; lane < 8; lane++) delays[lane] = lane == first ? earliest : $urandom_range(latest - 1, earliest);
  delays[TB_SPARE_LANE] = latest;
endtask

// Set the delays and stuck lanes toward the port, bring every link up and
// run traffic until every port holds a session
task automatic lag_start(int host, int delays[TB_LANES], bit x4);
  string text = "";
  spec_record_t expected[$];
  for (int lane = 0; lane < TB_LANES; lane++) begin
    `JPM_LAG_DO(host, u_phy_to_dut.set_skew(lane, delays[lane]))
    text = {text, $sformatf(" %0d:%0d", lane, delays[lane])};
  end
  progress($sformatf("host %0d: lane delays toward the port in UI%s", host, text));
  if (x4) begin
    `JPM_LAG_DO(host, u_phy_to_dut.set_stuck(LAG_X4_LOW_LANE, 1))
    `JPM_LAG_DO(host, u_phy_to_dut.set_stuck(LAG_X4_HIGH_LANE, 1))
    progress($sformatf("host %0d: lanes %0d and %0d stuck toward the port before training", host, LAG_X4_LOW_LANE,
                       LAG_X4_HIGH_LANE));
  end
  bring_up(4'b1111);

  // The port must deskew every lane and leave none out but the stuck ones
  if (x4) begin
    link_check_port(host, 4, LAG_X4_HIGH_LANE);
    expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'(lag_x4_bad())));
    spec_expect_records(host, expected, "two stuck lanes");
  end else begin
    link_check_port(host, 8, TB_SPARE_LANE);
  end
  if (`JPM_LAG_GET(host, bad_lanes) != (x4 ? lag_x4_bad() : 9'h0))
    fail($sformatf("host %0d: bad lanes %b after training, expected %b", host, `JPM_LAG_GET(host, bad_lanes),
                   x4 ? lag_x4_bad() : 9'h0));
  progress($sformatf("host %0d: link at x%0d, lanes in use %b", host, `JPM_LAG_GET(host, width), lag_used_lanes(host)));

  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 100, 50, 30);
  drain_and_check();
  spec_clear_all_records();
endtask

// Check the pins around the last beat: the lanes in use valid in cycle L,
// then eight cycles of gap, or of a low PHY-ready with words presented
task automatic lag_watch_pins(int host, longint last_beat, int after, string label);
  bit [8:0] used = lag_used_lanes(host);
  fork
    begin
      while (cycle < last_beat) @(negedge clk);
      if ((rx_valid[host] & used) != used || rx_phy_ready[host] !== 1'b1)
        fail($sformatf("%s: lanes valid %b and PHY-ready %b at the pins in cycle %0d, the flit's last beat", label,
                       rx_valid[host], rx_phy_ready[host], cycle));
      for (int k = 1; k <= LAG_AFTER_CYCLES && after != LAG_AFTER_NONE; k++) begin
        @(negedge clk);
        if (after == LAG_AFTER_GAPS && (rx_valid[host] != '0 || rx_phy_ready[host] !== 1'b1))
          fail($sformatf("%s: lanes valid %b and PHY-ready %b in cycle %0d, expected a gap", label, rx_valid[host],
                         rx_phy_ready[host], cycle));
        if (after == LAG_AFTER_RX_READY && (rx_phy_ready[host] !== 1'b0 || (rx_valid[host] & used) != used))
          fail($sformatf("%s: lanes valid %b and PHY-ready %b in cycle %0d, expected words with PHY-ready low", label,
                         rx_valid[host], rx_phy_ready[host], cycle));
      end
    end
  join_none
endtask

// FAILED with the malformed reason, counted once, with one code 11 and at
// x4 the lane record of a MAP that the port held its session through
task automatic lag_expect_stop(int host, bit [31:0] stops_before, bit lane_record, string label);
  spec_record_t expected[$];
  bit [31:0] stops;
  link_expect_failed(host, LINK_REASON_MALFORMED);
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
  if (stops != stops_before + 1)
    fail($sformatf("%s: FAIL_STOPS of port %0d moved by %0d, expected 1", label, host, stops - stops_before));
  if (lane_record) expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'(lag_x4_bad())));
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(LINK_REASON_MALFORMED)));
  spec_expect_records(host, expected, label);
endtask

// One malformed flit whose last beat is at the pins on every lane in use in
// cycle L, and a write of PORT_CTRL = 0 whose first access cycle is A = L - late
task automatic lag_clear_point(int host, int late, int after, bit x4, output string outcome);
  link_port_t port;
  bit [31:0] stops_before;
  bit [31:0] retrains_before;
  bit [31:0] retrains_after;
  int sent_before = `JPM_LAG_GET(host, malformed_sent);
  longint start = cycle;
  longint last_beat;
  longint access;
  longint last_active;
  longint first_other;
  longint first_failed;
  string label = $sformatf("%s, %s", lag_after_name(after), lag_point_name(late));
  outcome = "none";
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
  spec_port_reg(host, LINK_PORT_RETRAINS, retrains_before);

  // Send the flit
  `JPM_LAG_DO(host, inject_malformed(LAG_MALFORMED_OPCODE_15))
  do @(negedge clk); while (`JPM_LAG_GET(host, malformed_sent) == sent_before && cycle - start < LAG_FLIT_WAIT);
  if (`JPM_LAG_GET(host, malformed_sent) == sent_before) begin
    fail($sformatf("%s: host %0d sent no malformed flit in %0d cycles", label, host, LAG_FLIT_WAIT));
    return;
  end
  last_beat = `JPM_LAG_GET(host, bad_flit_pin);
  access = last_beat - late;
  progress($sformatf("%s: L is cycle %0d, A is cycle %0d, last words whole on lanes%s", label, last_beat, access,
                     lag_lane_cycles(host, last_beat)));

  // Gaps or a low PHY-ready in the eight cycles after the last beat
  if (after == LAG_AFTER_GAPS) begin
    stop_wait_tx_word(host, 0);
    `JPM_LAG_DO(host, pause(LAG_AFTER_CYCLES))
  end
  if (after == LAG_AFTER_RX_READY) begin
    fork
      begin
        while (cycle < last_beat) @(negedge clk);
        `JPM_LAG_DO(host, drop_rx_phy_ready(LAG_AFTER_CYCLES))
      end
    join_none
  end
  lag_watch_pins(host, last_beat, after, label);
  if (access - 2 <= cycle) begin
    fail($sformatf("%s: too late to start the write for cycle %0d", label, access));
    return;
  end

  // A write called at the edge that starts cycle A - 1 has its first access cycle in A
  while (cycle < access - 2) @(negedge clk);
  stop_watch_ctrl(host, 1);
  @(posedge clk);
  apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
  if (stop_write_cycle.size() == 0 || stop_write_cycle[0] != access)
    fail($sformatf("%s: the write's first access cycle is %0d, not %0d", label,
                   stop_write_cycle.size() > 0 ? stop_write_cycle[0] : -1, access));
  stop_poll(host, last_beat + TB_FAIL_STOP_LIMIT + STOP_POLL_SLACK, last_active, first_other, first_failed, port);
  progress($sformatf("%s: state %0d reason %0d session %0d, ACTIVE last read in cycle %0d, FAILED first read in cycle %0d",
                     label, port.state, port.reason, port.session, last_active, first_failed));

  // Up to the bound the flit is handled as usual, and after it dropped
  if (late <= LAG_DRAIN_BOUND && (first_failed < 0 || first_failed > last_beat + TB_FAIL_STOP_LIMIT))
    fail($sformatf("%s: port %0d reads state %0d, expected FAILED within %0d cycles of the malformed flit's last beat in cycle %0d, with the write's first access cycle %0d",
                   label, host, port.state, TB_FAIL_STOP_LIMIT, last_beat, access));
  if (late > LAG_DRAIN_BOUND && first_failed >= 0)
    fail($sformatf("%s: port %0d FAILED in cycle %0d on a flit whose last beat in cycle %0d came after the fourth cycle after the write's first access cycle %0d",
                   label, host, first_failed, last_beat, access));
  if (first_failed >= 0) begin
    outcome = "FAILED";
    lag_expect_stop(host, stops_before, 0, label);
  end else begin
    // A dropped flit leaves the port DISABLED with its session and nothing
    // counted, and its replay fail-stops the port once ENABLE is set again
    bit [31:0] stops;
    longint replayed_before = `JPM_LAG_GET(host, flits_replayed);
    longint seen;
    spec_record_t none[$];
    outcome = $sformatf("state %0d", port.state);
    if (port.state != LAG_STATE_DISABLED || !port.session)
      fail($sformatf("%s: port %0d state %0d session %0d, expected DISABLED with its session", label, host,
                     port.state, port.session));
    spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
    if (stops != stops_before)
      fail($sformatf("%s: FAIL_STOPS of port %0d moved by %0d while DISABLED", label, host, stops - stops_before));
    spec_expect_records(host, none, label);
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
    progress($sformatf("%s: ENABLE set again in cycle %0d", label, cycle));
    gap_wait_failed(host, STOP_REPLAY_STOP, seen);
    progress($sformatf("%s: FAILED read in cycle %0d, %0d flits replayed by the host", label, seen,
                       `JPM_LAG_GET(host, flits_replayed) - replayed_before));
    if (seen >= 0) begin
      outcome = {outcome, ", FAILED on the replay"};
      lag_expect_stop(host, stops_before, x4, {label, ", replayed in the next attempt"});
      if (`JPM_LAG_GET(host, flits_replayed) == replayed_before)
        fail($sformatf("%s: port %0d FAILED after ENABLE was set again with no flit replayed", label, host));
    end
  end
  spec_port_reg(host, LINK_PORT_RETRAINS, retrains_after);
  if (retrains_after != retrains_before)
    fail($sformatf("%s: RETRAINS of port %0d moved by %0d", label, host, retrains_after - retrains_before));

  // Restart and take a session again before the next point
  stop_recover(host);
  if (x4) begin
    spec_record_t expected[$];
    link_check_port(host, 4, LAG_X4_HIGH_LANE);
    expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'(lag_x4_bad())));
    spec_expect_records(host, expected, {label, ", stuck lanes after the restart"});
  end
endtask

// Expected: a malformed flit whose last beat is at the pins on the lanes in
// use no later than the fourth cycle after the first access cycle of the
// write that clears ENABLE fail-stops the port within 64 cycles of that beat,
// with reason malformed flit and one code 11, whatever the delay of a lane
// outside the map, gaps or a low i_rx_phy_ready. One cycle later the flit is
// dropped: the port reads DISABLED with its session and counts nothing, and
// the host's replay fail-stops it once ENABLE is set again.
task automatic test_lag_clear();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int delays[TB_LANES];
  int after = LAG_AFTER_NONE;
  int first_late = -2;
  int last_late = LAG_DRAIN_BOUND + 1;
  bit x4 = 0;
  string variant = "spare";
  string outcomes = "";
  void'($value$plusargs("variant=%s", variant));
  progress($sformatf("host %0d: variant %s", host, variant));
  case (variant)
    "spare": delays = LAG_SPARE_DELAYS;
    "gaps", "rx_ready": begin
      delays = LAG_GAP_DELAYS;
      after = variant == "gaps" ? LAG_AFTER_GAPS : LAG_AFTER_RX_READY;
      first_late = -4;
      last_late = LAG_DRAIN_BOUND;
    end
    "spread": delays = LAG_SPREAD_DELAYS;
    "random": lag_draw_delays(delays);
    "x4": begin
      delays = LAG_X4_DELAYS;
      x4 = 1;
    end
    default: begin
      fail($sformatf("no variant named %s", variant));
      return;
    end
  endcase
  lag_start(host, delays, x4);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_LAG_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);

  for (int late = first_late; late <= last_late; late++) begin
    string outcome;
    lag_clear_point(host, late, after, x4, outcome);
    outcomes = {outcomes, " ", lag_point_name(late), ":", outcome};
  end
  progress($sformatf("port %0d outcomes:%s", host, outcomes));

  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "lagging lane, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "lagging lane, global");
  spec_check_undisturbed(others, counts_before, agent_before, "lagging lane");
endtask

task automatic run_lag_test(string name, output bit handled);
  handled = 1;
  case (name)
    "lag_clear": test_lag_clear();
    default: handled = 0;
  endcase
endtask

`undef JPM_LAG_DO
`undef JPM_LAG_GET
