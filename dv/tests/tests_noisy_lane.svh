// One noisy lane toward the block

// Registers and codes
localparam bit [11:0] NOISY_PORT_ATTEMPTS = 12'h00C;
localparam int NOISY_REASON_RETRAIN_BUCKET = 2;

// Test settings
localparam int NOISY_DEFAULT_PPM = 5000;
localparam int NOISY_SETTLE = 2000;
localparam int NOISY_QUIET_WINDOW = 20000;

`define JPM_NOISY_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_NOISY_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

// Link-up history of each host, taken from the agent at every rising link_up
int noisy_ups[4];
longint noisy_up_cycle[4];
bit [8:0] noisy_up_bad[4][$];

task automatic noisy_watch(int host);
  bit was_up = 0;
  forever begin
    bit up;
    @(posedge clk);
    up = `JPM_NOISY_GET(host, link_up);
    if (up && !was_up) begin
      noisy_ups[host]++;
      noisy_up_cycle[host] = cycle;
      noisy_up_bad[host].push_back(`JPM_NOISY_GET(host, bad_lanes));
      progress($sformatf("host %0d: link up #%0d, x%0d, lane %0d skipped, agent's bad lanes %b", host,
                         noisy_ups[host], `JPM_NOISY_GET(host, width), `JPM_NOISY_GET(host, skip_lane),
                         `JPM_NOISY_GET(host, bad_lanes)));
    end
    was_up = up;
  end
endtask

function automatic string noisy_status_text(bit [31:0] value);
  return $sformatf("PORT_STATUS %h (STATE %0d REASON %0d X4 %0d SKIP_VALID %0d SKIP_LANE %0d BAD_LANES %b SESSION %0d)",
                   value, value[3:0], value[7:4], value[8], value[10], value[15:12], value[24:16], value[25]);
endfunction

task automatic noisy_read_status(int host, output bit [31:0] value);
  apb_read(link_reg(host, LINK_PORT_STATUS), value);
endtask

// Port counters that the rounds report
task automatic noisy_counters(int host, output bit [31:0] attempts, output bit [31:0] retrains,
                              output bit [31:0] fail_stops);
  apb_read(link_reg(host, NOISY_PORT_ATTEMPTS), attempts);
  apb_read(link_reg(host, LINK_PORT_RETRAINS), retrains);
  apb_read(link_reg(host, LINK_PORT_FAIL_STOPS), fail_stops);
endtask

// Check an ACTIVE port at x8 with the noisy lane either bad and skipped, or
// (allowed only below the default rate) judged good with the spare skipped
task automatic noisy_check_x8(int host, int lane, bit must_be_bad, string label, output bit lane_bad);
  bit [31:0] value;
  bit [31:0] attempts;
  bit [31:0] retrains;
  bit [31:0] fail_stops;
  link_port_t port;
  bit [8:0] want_bad;
  link_wait_port_active(host, port);
  noisy_read_status(host, value);
  noisy_counters(host, attempts, retrains, fail_stops);
  lane_bad = lane >= 0 && value[24:16] == 9'(1) << lane;
  want_bad = lane < 0 ? '0 : must_be_bad || lane_bad ? 9'(1) << lane : '0;
  progress($sformatf("%s host %0d: %s, TRAIN_ATTEMPTS %0d, RETRAINS %0d, FAIL_STOPS %0d", label, host,
                     noisy_status_text(value), attempts, retrains, fail_stops));
  if (value[3:0] != LINK_STATE_ACTIVE) fail($sformatf("%s host %0d: STATE %0d, expected ACTIVE", label, host, value[3:0]));
  if (value[8]) fail($sformatf("%s host %0d: link at x4, expected x8", label, host));
  if (!value[10]) fail($sformatf("%s host %0d: SKIP_VALID low after MAP", label, host));
  if (value[24:16] != want_bad)
    fail($sformatf("%s host %0d: BAD_LANES %b, expected %b (noisy lane %0d)", label, host, value[24:16], want_bad,
                   lane));
  if (int'(value[15:12]) != (want_bad != 0 ? lane : TB_SPARE_LANE))
    fail($sformatf("%s host %0d: SKIP_LANE %0d, expected %0d", label, host, value[15:12],
                   want_bad != 0 ? lane : TB_SPARE_LANE));
  if (`JPM_NOISY_GET(host, bad_lanes) != want_bad || `JPM_NOISY_GET(host, width) != 8)
    fail($sformatf("%s host %0d: agent at x%0d with bad lanes %b, expected x8 with %b", label, host,
                   `JPM_NOISY_GET(host, width), `JPM_NOISY_GET(host, bad_lanes), want_bad));
  if (fail_stops != 0) fail($sformatf("%s host %0d: %0d fail-stops", label, host, fail_stops));
endtask

task automatic noisy_expect_no_fail_stop(bit [3:0] mask, string label);
  for (int h = 0; h < 4; h++) begin
    bit [31:0] value;
    bit [31:0] attempts;
    bit [31:0] retrains;
    bit [31:0] fail_stops;
    if (!mask[h]) continue;
    noisy_read_status(h, value);
    noisy_counters(h, attempts, retrains, fail_stops);
    progress($sformatf("%s host %0d: %s, TRAIN_ATTEMPTS %0d, RETRAINS %0d, FAIL_STOPS %0d", label, h,
                       noisy_status_text(value), attempts, retrains, fail_stops));
    if (fail_stops != 0 || value[3:0] == LINK_STATE_FAILED)
      fail($sformatf("%s host %0d: fail-stopped with REASON %0d", label, h, value[7:4]));
  end
endtask

// Hosts 0, 1 and 2 train from power-up with lane 0, a middle lane and the
// spare noisy toward the block, host 3 clean. Then host 3 gets a noisy lane in
// use while traffic runs with a session.
task automatic test_noisy_lane();
  /*verilator no_inline_task*/
  int ppm = NOISY_DEFAULT_PPM;
  int skew_on = 0;
  int lanes[4];
  int bursts[4];
  int burst_choices[3] = '{1, 4, 16};
  real rate;
  bit lane_bad[4];
  bit strict;
  bit [31:0] retrains_before[4];
  bit [31:0] value;
  int fourth;
  int ups_before;
  bit host3_failed = 0;
  bit traffic_stopped = 0;
  longint start;
  longint waited;
  void'($value$plusargs("noisy_ppm=%d", ppm));
  void'($value$plusargs("noisy_skew=%d", skew_on));
  rate = real'(ppm) * 1.0e-6;
  strict = ppm >= NOISY_DEFAULT_PPM;

  // Draws of the round
  lanes[0] = 0;
  lanes[1] = $urandom_range(7, 1);
  lanes[2] = TB_SPARE_LANE;
  lanes[3] = -1;
  for (int h = 0; h < 3; h++) bursts[h] = burst_choices[$urandom_range(2)];
  if (skew_on != 0) link_skew_all();
  for (int h = 0; h < 4; h++) begin
    string skews = "";
    for (int lane = 0; lane < 9; lane++)
      skews = {skews, $sformatf(" %0d", `JPM_NOISY_GET(h, u_phy_to_dut.skew[lane]))};
    if (h < 3)
      progress($sformatf("draw host %0d: noisy lane %0d toward the block, BER %0.1e, bursts up to %0d bits, skew UI%s",
                         h, lanes[h], rate, bursts[h], skews));
    else progress($sformatf("draw host 3: clean, skew UI%s", skews));
  end

  // Noise from power-up
  for (int h = 0; h < 4; h++) fork
    automatic int host = h;
    noisy_watch(host);
  join_none
  for (int h = 0; h < 3; h++) `JPM_NOISY_DO(h, u_phy_to_dut.set_ber(lanes[h], rate, bursts[h]))

  // Round 1: bring-up
  progress("round 1: bring-up from power-up with one noisy lane on hosts 0 to 2");
  link_bring_up(4'hF);
  for (int h = 0; h < 4; h++) begin
    noisy_check_x8(h, lanes[h], strict, "round 1", lane_bad[h]);
  end

  // A noisy lane that trained good and is in use fills the error bucket
  // faster than it leaks even at 1e-4, and each retrain with a session counts
  // toward the retrain bucket. Turn its noise off, so traffic checks the
  // bring-up and not the bucket.
  for (int h = 0; h < 3; h++) begin
    if (!lane_bad[h] && lanes[h] != TB_SPARE_LANE) begin
      progress($sformatf("host %0d: noisy lane %0d trained good and is in use, noise off for traffic", h, lanes[h]));
      `JPM_NOISY_DO(h, u_phy_to_dut.set_ber(lanes[h], 0.0, 1))
    end
  end

  // Traffic on the mapped links
  progress("round 1: traffic with the noisy lanes still on");
  link_map_all(4'hF);
  run_traffic(4'hF, 60, 50, 30);
  drain_and_check();
  noisy_expect_no_fail_stop(4'hF, "round 1 after traffic");
  for (int h = 0; h < 4; h++) begin
    apb_read(link_reg(h, LINK_PORT_RETRAINS), retrains_before[h]);
    if (strict && retrains_before[h] != 0)
      fail($sformatf("round 1 host %0d: %0d retrains with the noisy lane out of use", h, retrains_before[h]));
    if (strict && `JPM_NOISY_GET(h, crc_errors) != 0)
      fail($sformatf("round 1 host %0d: %0d CRC errors at the agent", h, `JPM_NOISY_GET(h, crc_errors)));
  end
  progress($sformatf("round 1 outcome: hosts up at cycles %0d %0d %0d %0d, noisy lane bad %0d %0d %0d",
                     noisy_up_cycle[0], noisy_up_cycle[1], noisy_up_cycle[2], noisy_up_cycle[3], lane_bad[0],
                     lane_bad[1], lane_bad[2]));

  // Round 2: a noisy lane in use on host 3 while it holds a session
  link_start_traffic(4'hF, 100000, 50, 30);
  repeat (NOISY_SETTLE) @(posedge clk);
  noisy_read_status(3, value);
  if (!value[25]) fail($sformatf("round 2 host 3: no session before the noise, %s", noisy_status_text(value)));
  fourth = $urandom_range(7);
  bursts[3] = burst_choices[$urandom_range(2)];
  lanes[3] = fourth;
  start = cycle;
  progress($sformatf("round 2 draw host 3: lane %0d noisy toward the block at BER %0.1e, bursts up to %0d bits, %s",
                     fourth, rate, bursts[3], noisy_status_text(value)));
  ups_before = noisy_ups[3];
  g_host[3].u_host.u_phy_to_dut.set_ber(fourth, rate, bursts[3]);
  if (strict) begin
    link_wait_down(3, LINK_RETRAIN_LIMIT);
    if (`JPM_NOISY_GET(3, link_up)) fail("round 2 host 3: no retrain on a noisy lane in use");
    progress($sformatf("round 2 host 3: link down after %0d cycles", cycle - start));
    link_wait_up(3, LINK_RETRAIN_LIMIT, waited);
    measure("noisy_lane_spare_retrain", real'(cycle - start), "cycles", "at most 20000");
    if (cycle - start > LINK_RETRAIN_LIMIT) fail("round 2 host 3: retrain onto the spare took too long");
    noisy_check_x8(3, fourth, 1'b1, "round 2", lane_bad[3]);
  end else begin
    repeat (NOISY_QUIET_WINDOW) @(posedge clk);
    link_stop_traffic();
    traffic_stopped = 1;
    noisy_read_status(3, value);
    progress($sformatf("round 2 host 3 at a low rate: %s", noisy_status_text(value)));

    // A lane that trains good at every retrain and then fails flits in use
    // fills the retrain bucket, which the specification allows
    if (value[3:0] == LINK_STATE_FAILED) begin
      bit lane_good_each_time = noisy_ups[3] > ups_before;
      for (int up = ups_before; up < noisy_ups[3]; up++)
        if (noisy_up_bad[3][up][fourth]) lane_good_each_time = 0;
      if (value[7:4] == NOISY_REASON_RETRAIN_BUCKET && lane_good_each_time) begin
        progress("round 2 host 3: retrain bucket fail-stop with the noisy lane trained good at every retrain");
        g_host[3].u_host.flush_requests();
        model.abandon_host(3);
        host3_failed = 1;
      end else fail($sformatf("round 2 host 3: fail-stop with REASON %0d", value[7:4]));
    end
  end
  if (!traffic_stopped) begin
    repeat (NOISY_SETTLE) @(posedge clk);
    link_stop_traffic();
  end
  drain_and_check();
  noisy_expect_no_fail_stop(host3_failed ? 4'h7 : 4'hF, "round 2 after traffic");
  for (int h = 0; h < 3 && strict; h++) begin
    bit [31:0] retrains;
    apb_read(link_reg(h, LINK_PORT_RETRAINS), retrains);
    if (retrains != retrains_before[h]) fail($sformatf("round 2 host %0d: %0d retrains", h, retrains));
  end
  begin
    bit [31:0] retrains;
    apb_read(link_reg(3, LINK_PORT_RETRAINS), retrains);
    if (strict && retrains == 0) fail("round 2 host 3: RETRAINS still zero");
    progress($sformatf("round 2 outcome: host 3 up %0d times, RETRAINS %0d, last bad lanes %b", noisy_ups[3],
                       retrains, noisy_up_bad[3][$]));
  end
  for (int h = 0; h < 4; h++) progress($sformatf("host %0d: %s", h, link_summary(h)));
endtask

task automatic run_noisy_test(string name, output bit handled);
  handled = 1;
  case (name)
    "noisy_lane": test_noisy_lane();
    default: handled = 0;
  endcase
endtask

`undef JPM_NOISY_DO
`undef JPM_NOISY_GET
