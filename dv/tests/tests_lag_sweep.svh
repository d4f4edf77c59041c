// Random sweep of lane delays and stop paths

// Widths, conditions after the flit and stop paths
localparam int SWEEP_X8 = 0;
localparam int SWEEP_X8_BAD = 1;
localparam int SWEEP_X4 = 2;
localparam int SWEEP_AFTER_NONE = 0;
localparam int SWEEP_AFTER_GAPS = 1;
localparam int SWEEP_AFTER_RX_READY = 2;
localparam int SWEEP_PATH_CLEAR = 0;
localparam int SWEEP_PATH_RETRAIN = 1;
localparam int SWEEP_PATH_GO = 2;
localparam int SWEEP_PATHS = 3;

// Bounds, in cycles after the reference cycle of each path
localparam int SWEEP_CLEAR_BOUND = 4;
localparam int SWEEP_DRAIN_BOUND = 2;

// Test settings
localparam int SWEEP_ROUNDS = 8;
localparam int SWEEP_SPREAD = 3;
localparam int SWEEP_LAG_PCT = 75;
localparam int SWEEP_WHOLE_PCT = 70;
localparam int SWEEP_AFTER_MAX = 8;
localparam int SWEEP_MALFORMED_OPCODE_15 = 11;
localparam int SWEEP_REPLAY_WAIT = 30000;
localparam int SWEEP_POLL_SLACK = 16;
localparam int SWEEP_STATE_DISABLED = 9;
// PRBS word of each training block that takes a flipped bit on the bad lane
localparam int SWEEP_FLIP_WORD = 6;

`define JPM_SWEEP_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_SWEEP_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

typedef struct {
  int path;
  int width_kind;
  int flipped;
  int stuck_low;
  int stuck_high;
  int after;
  int after_cycles;
  int offset;
  int skew[TB_LANES];
  int width;
  int skip;
  int half;
  int header;
  bit [8:0] in_use;
  bit [8:0] bad;
} sweep_draw_t;

// Steering of the drawn bad lanes by the width rule
function automatic void sweep_map(inout sweep_draw_t d);
  d.bad = '0;
  d.width = 8;
  d.skip = TB_SPARE_LANE;
  d.half = 0;
  if (d.width_kind == SWEEP_X8_BAD) begin
    d.bad = 9'h1 << d.flipped;
    d.skip = d.flipped;
  end
  if (d.width_kind == SWEEP_X4) begin
    d.bad = (9'h1 << d.stuck_low) | (9'h1 << d.stuck_high);
    d.width = 4;
    d.skip = d.stuck_high;
    d.half = d.stuck_low < 4;
  end
  d.in_use = '0;
  for (int logical = 0; logical < 8; logical++)
    if (d.width == 8 || logical / 4 == d.half) d.in_use |= 9'h1 << tb_phys_lane(logical, d.skip);
  d.header = tb_phys_lane(4 * d.half, d.skip);
endfunction

// Draw the delays, with a lane outside the map later than every lane in use
// in most rounds. The PHY model delays a lane by 96 UI at most, so every
// spread that the deskew limit allows is drawn, but no common offset. Lanes
// in use stay undelayed when gaps follow the flit, because a delayed lane
// holds the end of its last word until the next word pushes it out. On the
// timeout path lane 0 and the header lane stay undelayed, because the GO
// block and the flits are framed on them at the pins.
function automatic void sweep_draw_skew(inout sweep_draw_t d);
  bit [8:0] fixed = '0;
  int in_use[$];
  int outside[$];
  int most = 0;
  bit lag;
  for (int lane = 0; lane < TB_LANES; lane++) d.skew[lane] = 0;
  if (d.path == SWEEP_PATH_GO) fixed |= 9'h1 | (9'h1 << d.header);
  if (d.after == SWEEP_AFTER_GAPS) fixed |= d.in_use;
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (fixed[lane] || (d.bad[lane] && lane != d.flipped)) continue;
    if (d.in_use[lane]) in_use.push_back(lane);
    else outside.push_back(lane);
  end
  lag = outside.size() > 0 && $urandom_range(99) < SWEEP_LAG_PCT;
  if (in_use.size() > 0) begin
    if (!lag) most = $urandom_range(TB_MAX_SKEW);
    else if ($urandom_range(99) < SWEEP_WHOLE_PCT) most = $urandom_range(TB_LANE_W);
    else most = $urandom_range(TB_MAX_SKEW - 1);
    foreach (in_use[k]) d.skew[in_use[k]] = $urandom_range(most);
    d.skew[in_use[$urandom_range(in_use.size() - 1)]] = most;
  end
  if (lag) begin
    int pick = $urandom_range(outside.size() - 1);
    int least = most + 1;
    int lagging = outside[pick];
    // Mostly let the lagging lane's words end a whole cycle after those in use
    if (most > 0 && most <= TB_LANE_W && $urandom_range(99) < SWEEP_WHOLE_PCT) least = TB_LANE_W + 1;
    d.skew[lagging] = $urandom_range(TB_MAX_SKEW, least);
    foreach (outside[k]) if (k != pick) d.skew[outside[k]] = $urandom_range(d.skew[lagging]);
  end else begin
    foreach (outside[k]) d.skew[outside[k]] = $urandom_range(most);
  end
endfunction

// Draw a round. The bad lane at x8 takes one flipped PRBS bit toward the
// port in every training block, so that it still locks to the marker and
// its delay counts in training; the two bad lanes at x4 are stuck at 0.
// Lane 0 frames the GO block on the timeout path, so it is never bad there.
function automatic void sweep_draw(int path, output sweep_draw_t d);
  int first = path == SWEEP_PATH_GO ? 1 : 0;
  d.path = path;
  d.width_kind = $urandom_range(2);
  d.flipped = -1;
  d.stuck_low = -1;
  d.stuck_high = -1;
  if (d.width_kind == SWEEP_X8_BAD) d.flipped = $urandom_range(7, first);
  if (d.width_kind == SWEEP_X4) begin
    d.stuck_low = $urandom_range(7, first);
    d.stuck_high = $urandom_range(8, d.stuck_low + 1);
  end
  sweep_map(d);
  d.after = $urandom_range(2);
  d.after_cycles = $urandom_range(SWEEP_AFTER_MAX, 1);
  d.offset = int'($urandom_range(2 * SWEEP_SPREAD)) - SWEEP_SPREAD;
  sweep_draw_skew(d);
endfunction

function automatic int sweep_cycles(int ui);
  return (ui + TB_LANE_W - 1) / TB_LANE_W;
endfunction

function automatic string sweep_path_name(int path);
  case (path)
    SWEEP_PATH_CLEAR: return "clear of ENABLE in ACTIVE";
    SWEEP_PATH_RETRAIN: return "retrain on the error bucket";
    default: return "timeout in GO";
  endcase
endfunction

function automatic string sweep_draw_text(sweep_draw_t d);
  string width;
  string after;
  string lanes = "";
  string latest;
  int in_use_most = 0;
  int outside_most = 0;
  int outside_lane = -1;
  case (d.width_kind)
    SWEEP_X8: width = "x8 with no bad lane";
    SWEEP_X8_BAD: width = $sformatf("x8 with lane %0d bad by a PRBS error in every block", d.flipped);
    default: width = $sformatf("x4 with lanes %0d and %0d stuck", d.stuck_low, d.stuck_high);
  endcase
  case (d.after)
    SWEEP_AFTER_GAPS:
      after = d.path == SWEEP_PATH_GO ? "a gap inside the flit and gaps to T + 8" :
          $sformatf("%0d gap cycles", d.after_cycles);
    SWEEP_AFTER_RX_READY:
      after = d.path == SWEEP_PATH_GO ? "i_rx_phy_ready low to T + 8" :
          $sformatf("i_rx_phy_ready low for %0d cycles", d.after_cycles);
    default: after = "nothing";
  endcase
  for (int lane = 0; lane < TB_LANES; lane++) begin
    bit stuck = d.bad[lane] && lane != d.flipped;
    lanes = {lanes, $sformatf(" %0d%s:%0d", lane, stuck ? "x" : d.in_use[lane] ? "" : "*", d.skew[lane])};
    if (stuck) continue;
    if (d.in_use[lane] && d.skew[lane] > in_use_most) in_use_most = d.skew[lane];
    if (!d.in_use[lane] && (outside_lane < 0 || d.skew[lane] > outside_most)) begin
      outside_most = d.skew[lane];
      outside_lane = lane;
    end
  end
  if (outside_lane >= 0 && outside_most > in_use_most)
    latest = $sformatf("lane %0d outside the map is latest, %0d UI and %0d cycles behind the lanes in use", outside_lane,
                       outside_most - in_use_most, sweep_cycles(outside_most) - sweep_cycles(in_use_most));
  else latest = "a lane in use is latest";
  return $sformatf("%s, %s, then %s, last beat at the bound %s%0d; delays in UI (x stuck, * outside the map):%s; %s",
                   sweep_path_name(d.path), width, after, d.offset < 0 ? "" : "+", d.offset, lanes, latest);
endfunction

// Host's flits at the port's receive pins after each GO block, for the
// gap_timeout tasks. Any marker on lane 0 or on the header lane
// ends the flits, so the framing starts afresh at every bring-up whatever
// the widths and flit counts before it.
task automatic sweep_watch_rx_flits(int host);
  fork
    begin
      int position = -1;
      bit go_block = 0;
      bit framing = 0;
      int header_lane = 0;
      int words = TB_FLIT_BEATS;
      int index = 0;
      forever begin
        bit [63:0] word;
        @(negedge clk);
        if (rx_valid[host] == '0) continue;
        if (rx_data[host][0] == TB_MARKER || (framing && rx_data[host][header_lane] == TB_MARKER)) begin
          framing = 0;
          position = 0;
          continue;
        end
        if (!framing) begin
          if (position < 0) continue;
          position++;
          word = rx_data[host][0];
          if (position == 1) go_block = tb_ctrl_valid(word, 0) && word[6:4] == TB_TS_GO;
          if (position == TB_BLOCK_WORDS - 1) begin
            position = -1;
            if (go_block) begin
              framing = 1;
              index = 0;
              words = `JPM_SWEEP_GET(host, width) == 8 ? TB_FLIT_BEATS : 2 * TB_FLIT_BEATS;
              header_lane = tb_phys_lane(4 * `JPM_SWEEP_GET(host, half), `JPM_SWEEP_GET(host, skip_lane));
              gap_rx_flit_first.delete();
              gap_rx_flit_last.delete();
              gap_rx_flit_header.delete();
              gap_rx_go_end = cycle;
            end
          end
          continue;
        end

        // Flit words, one a cycle on the header lane
        word = rx_data[host][header_lane];
        if (index == 0) begin
          gap_rx_flit_first.push_back(cycle);
          gap_rx_flit_header.push_back(word);
        end
        index++;
        if (index == words) begin
          gap_rx_flit_last.push_back(cycle);
          index = 0;
        end
      end
    end
  join_none
endtask

// Flip one bit of a PRBS word of every training block that the host sends
// on the lane in sweep_flip_lane, toward the port only
int sweep_flip_lane = -1;

task automatic sweep_flip_blocks(int host);
  fork
    forever begin
      @(negedge clk);
      if (sweep_flip_lane < 0 || !`JPM_SWEEP_GET(host, sending_blocks()) ||
          `JPM_SWEEP_GET(host, tx_block_word) != SWEEP_FLIP_WORD)
        continue;
      `JPM_SWEEP_DO(host, u_phy_to_dut.flip_next(sweep_flip_lane))
    end
  join_none
endtask

// Put the drawn faults and delays on the lanes toward the port
task automatic sweep_apply_lanes(int host, sweep_draw_t d);
  sweep_flip_lane = d.flipped;
  for (int lane = 0; lane < TB_LANES; lane++) begin
    `JPM_SWEEP_DO(host, set_stuck(lane, d.bad[lane] && lane != d.flipped ? 1 : 0))
    `JPM_SWEEP_DO(host, set_skew(lane, d.skew[lane]))
  end
endtask

// The agent's width, steering and bad lanes from its last MAP against the draw
task automatic sweep_check_agent(int host, sweep_draw_t d, string label);
  int width = `JPM_SWEEP_GET(host, width);
  int skip = `JPM_SWEEP_GET(host, skip_lane);
  int half = `JPM_SWEEP_GET(host, half);
  bit [8:0] bad = `JPM_SWEEP_GET(host, bad_lanes);
  if (width != d.width || skip != d.skip || bad != d.bad || (width == 4 && half != d.half))
    fail($sformatf("%s: host %0d at x%0d, lane %0d skipped, half %0d, bad lanes %b, expected x%0d, lane %0d, half %0d, bad lanes %b",
                   label, host, width, skip, half, bad, d.width, d.skip, d.half, d.bad));
endtask

// Pop every record of the port's queue. Allowed are code 12 of the drawn bad
// lanes, code 13 where a retrain may have happened, and exactly the given
// number of code 11 for a malformed flit.
task automatic sweep_records(int host, bit [8:0] bad, bit allow_retrain, int fail_stops, string label);
  bit [31:0] status;
  bit [31:0] rec0;
  bit [31:0] rec1;
  int found = 0;
  apb_read(reg_errq_status(host), status);
  if (status[ERRQ_OVERFLOW_BIT]) fail($sformatf("%s: queue %0d overflowed", label, host));
  for (int n = 0; n < int'(status[4:0]); n++) begin
    int code;
    apb_read(reg_errq_rec0(host), rec0);
    apb_read(reg_errq_rec1(host), rec1);
    code = int'(rec1[20:16]);
    progress($sformatf("%s: queue %0d record code %0d address %h", label, host, code, {rec1[7:0], rec0}));
    if (code == SPEC_CODE_FAIL_STOP && int'(rec0[3:0]) == LINK_REASON_MALFORMED) found++;
    else if (!(code == GAP_CODE_LANES && bad != 0 && rec0[8:0] == bad) && !(code == SPEC_CODE_RETRAIN && allow_retrain))
      fail($sformatf("%s: queue %0d holds a record of code %0d address %h", label, host, code, {rec1[7:0], rec0}));
  end
  apb_write(reg_errq_status(host), 32'h1 << ERRQ_OVERFLOW_BIT);
  if (found != fail_stops)
    fail($sformatf("%s: %0d records of code %0d for a malformed flit, expected %0d", label, found, SPEC_CODE_FAIL_STOP,
                   fail_stops));
endtask

// FAILED on the malformed flit and counted once more
task automatic sweep_expect_failed(int host, bit [31:0] stops_before, bit [8:0] bad, bit allow_retrain, string label);
  bit [31:0] stops;
  link_expect_failed(host, LINK_REASON_MALFORMED);
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
  if (stops != stops_before + 1)
    fail($sformatf("%s: FAIL_STOPS of port %0d moved by %0d, expected 1", label, host, stops - stops_before));
  sweep_records(host, bad, allow_retrain, 1, label);
endtask

// Bring the port up ACTIVE with the round's lanes and a session
task automatic sweep_port_active(int host, sweep_draw_t d, string label);
  link_port_t port;
  longint waited;
  link_read_port(host, port);
  if (port.state != SWEEP_STATE_DISABLED) begin
    apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
    link_wait_down(host, 2000);
  end
  sweep_apply_lanes(host, d);
  `JPM_SWEEP_DO(host, retrain("the port is enabled with the round's lanes"))
  apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
  link_wait_up(host, LINK_UP_CYCLES, waited);
  link_wait_port_active(host, port);
  progress($sformatf("%s: link up %0d cycles after the enabling write, port state %0d", label, waited, port.state));
  link_check_port(host, d.width, d.skip);
  sweep_check_agent(host, d, label);
  spec_host_traffic(host, 8);
  spec_expect_session(host);
  sweep_records(host, d.bad, 0, 0, {label, ", bring-up"});
endtask

// Wait until the agent has built the malformed flit
task automatic sweep_wait_malformed(int host, int sent_before, string label, output bit ok);
  longint start = cycle;
  while (`JPM_SWEEP_GET(host, malformed_sent) == sent_before && cycle - start < 1000) @(negedge clk);
  ok = `JPM_SWEEP_GET(host, malformed_sent) != sent_before;
  if (!ok) fail($sformatf("%s: host %0d sent no malformed flit", label, host));
endtask

// Gaps or a low receive PHY-ready after the flit's last beat, and a pause
// inside the flit before its last lane word
task automatic sweep_after_flit(int host, sweep_draw_t d, int inner, longint last_beat);
  int words = stop_flit_words(host);
  fork
    begin
      stop_wait_tx_word(host, words - 1);
      if (inner > 0) `JPM_SWEEP_DO(host, pause(inner))
      if (d.after == SWEEP_AFTER_GAPS) begin
        stop_wait_tx_word(host, 0);
        `JPM_SWEEP_DO(host, pause(d.after_cycles))
      end
    end
    begin
      if (d.after == SWEEP_AFTER_RX_READY) begin
        while (cycle < last_beat) @(negedge clk);
        `JPM_SWEEP_DO(host, drop_rx_phy_ready(d.after_cycles))
      end
    end
  join_none
endtask

// A dropped flit is never taken: the port must read FAILED on its replay
task automatic sweep_expect_replay_stop(int host, bit [31:0] stops_before, bit [8:0] bad, bit allow_retrain,
                                        string label, output longint seen);
  gap_wait_failed(host, SWEEP_REPLAY_WAIT, seen);
  if (seen < 0) return;
  progress($sformatf("%s: port %0d FAILED by cycle %0d on the replay", label, host, seen));
  sweep_expect_failed(host, stops_before, bad, allow_retrain, {label, ", replayed"});
endtask

// ---------------------------------------------------------------------------
// Clear of ENABLE in ACTIVE

task automatic sweep_clear_point(int host, sweep_draw_t d, string label, output string outcome);
  link_port_t port;
  bit [31:0] stops_before;
  bit [31:0] stops;
  bit [31:0] retrains_before;
  bit [31:0] retrains_after;
  int sent_before = `JPM_SWEEP_GET(host, malformed_sent);
  longint last_beat;
  longint access;
  longint last_active;
  longint first_other;
  longint first_failed;
  longint seen;
  bit required;
  bit ok;
  outcome = "not run";
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
  spec_port_reg(host, LINK_PORT_RETRAINS, retrains_before);

  // Send the flit and time the write from its last beat
  `JPM_SWEEP_DO(host, inject_malformed(SWEEP_MALFORMED_OPCODE_15))
  sweep_wait_malformed(host, sent_before, label, ok);
  if (!ok) return;
  last_beat = `JPM_SWEEP_GET(host, bad_flit_pin);
  access = last_beat - SWEEP_CLEAR_BOUND - d.offset;
  sweep_after_flit(host, d, 0, last_beat);
  if (access - 2 <= cycle) begin
    fail($sformatf("%s: too late to write PORT_CTRL with its first access in cycle %0d", label, access));
    return;
  end

  // A write called at the edge that starts cycle access - 1 has its first access cycle in access
  while (cycle < access - 2) @(negedge clk);
  gap_watch_ctrl(host);
  @(posedge clk);
  apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
  if (gap_clear_cycle != access)
    fail($sformatf("%s: the write's first access cycle was %0d, not %0d", label, gap_clear_cycle, access));
  stop_poll(host, last_beat + TB_FAIL_STOP_LIMIT + SWEEP_POLL_SLACK, last_active, first_other, first_failed, port);
  required = last_beat <= gap_clear_cycle + SWEEP_CLEAR_BOUND;
  progress($sformatf("%s: L %0d, A %0d, bound A+%0d = %0d, state %0d reason %0d, FAILED first read in cycle %0d%s",
                     label, last_beat, gap_clear_cycle, SWEEP_CLEAR_BOUND, gap_clear_cycle + SWEEP_CLEAR_BOUND,
                     port.state, port.reason, first_failed, required ? ", must fail-stop" : ", must be dropped"));

  if (required && (first_failed < 0 || first_failed > last_beat + TB_FAIL_STOP_LIMIT))
    fail($sformatf("%s: port %0d reads state %0d reason %0d, expected FAILED within %0d cycles of the malformed flit's last beat in cycle %0d, at most %0d cycles after the first access cycle %0d of the write that cleared ENABLE",
                   label, host, port.state, port.reason, TB_FAIL_STOP_LIMIT, last_beat, SWEEP_CLEAR_BOUND,
                   gap_clear_cycle));
  if (!required && first_failed >= 0)
    fail($sformatf("%s: port %0d FAILED in cycle %0d on a malformed flit whose last beat reached the pins in cycle %0d, after the bound %0d, expected it dropped",
                   label, host, first_failed, last_beat, gap_clear_cycle + SWEEP_CLEAR_BOUND));
  if (first_failed >= 0) begin
    outcome = $sformatf("FAILED at L%s%0d", first_failed < last_beat ? "-" : "+",
                        first_failed < last_beat ? last_beat - first_failed : first_failed - last_beat);
    sweep_expect_failed(host, stops_before, d.bad, 0, label);
  end else begin
    // Dropped: DISABLED with the session, nothing counted, and the replay fail-stops the port
    spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
    if (port.state != SWEEP_STATE_DISABLED || !port.session)
      fail($sformatf("%s: port %0d state %0d session %0d, expected DISABLED with its session", label, host, port.state,
                     port.session));
    if (stops != stops_before) fail($sformatf("%s: FAIL_STOPS moved by %0d with the flit dropped", label,
                                               stops - stops_before));
    sweep_records(host, d.bad, 0, 0, label);
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
    sweep_expect_replay_stop(host, stops_before, d.bad, 0, label, seen);
    outcome = seen >= 0 ? "dropped, replay FAILED" : "dropped, replay did not fail-stop";
  end
  spec_port_reg(host, LINK_PORT_RETRAINS, retrains_after);
  if (retrains_after != retrains_before)
    fail($sformatf("%s: RETRAINS of port %0d moved by %0d", label, host, retrains_after - retrains_before));
  stop_recover(host);
  sweep_records(host, d.bad, 0, 0, {label, ", restart"});
endtask

// ---------------------------------------------------------------------------
// Retrain from ACTIVE on the error bucket

// Find R, the first cycle that reads RETRAIN, against the broken IDLE flit's
// last beat, with four polls on different bus phases
task automatic sweep_retrain_calibrate(int host, sweep_draw_t d, string label, output int active_after,
                                       output int other_after, output bit ok);
  active_after = -1000;
  other_after = 1000000;
  for (int phase = 0; phase < STOP_CALIBRATIONS; phase++) begin
    longint trigger_pin;
    longint last_beat;
    longint last_active;
    longint first_other;
    longint first_failed;
    stop_trigger(host, STOP_TRIGGER_BUCKET, 0, 0, phase, trigger_pin, last_beat, last_active, first_other,
                 first_failed);
    if (first_failed >= 0) fail($sformatf("%s: port %0d FAILED on a broken IDLE flit", label, host));
    if (last_active >= 0 && last_active - trigger_pin > active_after) active_after = int'(last_active - trigger_pin);
    if (first_other >= 0 && first_other - trigger_pin < other_after) other_after = int'(first_other - trigger_pin);
    stop_back_after_retrain(host, label);
  end
  sweep_records(host, d.bad, 1, 0, {label, ", calibration"});
  ok = active_after >= 0 && other_after < 1000000 && other_after > active_after;
  progress($sformatf("%s: ACTIVE read up to %0d cycles after the broken IDLE flit's last beat, other from %0d%s", label,
                     active_after, other_after, other_after == active_after + 1 ? "" : ", cycles left open"));
  if (!ok) fail($sformatf("%s: the calibration found no change of state", label));
endtask

task automatic sweep_retrain_point(int host, sweep_draw_t d, int active_after, int other_after, string label,
                                   output string outcome);
  link_port_t port;
  bit [31:0] stops_before;
  int words = stop_flit_words(host);
  int breaks_before = `JPM_SWEEP_GET(host, idle_breaks);
  int sent_before = `JPM_SWEEP_GET(host, malformed_sent);
  int offset = d.offset;
  int earliest;
  int inner;
  longint start;
  longint trigger_pin;
  longint base;
  longint retrain_low;
  longint retrain_high;
  longint last_beat;
  longint last_active;
  longint first_other;
  longint first_failed;
  longint seen;
  bit required;
  bit dropped;
  bit ok;
  outcome = "not run";
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);

  // The broken IDLE flit, then the malformed flit at once
  `JPM_SWEEP_DO(host, break_idle(1, 0))
  start = cycle;
  do @(negedge clk); while (`JPM_SWEEP_GET(host, idle_breaks) == breaks_before && cycle - start < 2000);
  if (`JPM_SWEEP_GET(host, idle_breaks) == breaks_before) begin
    fail($sformatf("%s: host %0d sent no broken IDLE flit", label, host));
    return;
  end
  trigger_pin = `JPM_SWEEP_GET(host, idle_break_pin);
  `JPM_SWEEP_DO(host, inject_malformed(SWEEP_MALFORMED_OPCODE_15))
  sweep_wait_malformed(host, sent_before, label, ok);
  if (!ok) return;
  base = `JPM_SWEEP_GET(host, bad_flit_pin);
  retrain_low = trigger_pin + active_after + 1;
  retrain_high = trigger_pin + other_after;

  // Move the last lane word by a pause inside the flit. The flit cannot come
  // sooner than right after the broken one, so an earlier offset is raised.
  earliest = int'(base - retrain_high) - SWEEP_DRAIN_BOUND;
  if (offset < earliest) begin
    progress($sformatf("%s: offset %0d is out of reach, the flit right after the broken one ends at R%s%0d", label,
                       offset, earliest + SWEEP_DRAIN_BOUND < 0 ? "" : "+", earliest + SWEEP_DRAIN_BOUND));
    offset = earliest;
  end
  inner = offset - earliest;
  last_beat = base + inner;
  sweep_after_flit(host, d, inner, last_beat);
  stop_poll(host, last_beat + TB_FAIL_STOP_LIMIT + SWEEP_POLL_SLACK, last_active, first_other, first_failed, port);
  if (last_active >= retrain_high || (first_other >= 0 && first_other < retrain_low && port.state != LINK_STATE_FAILED))
    fail($sformatf("%s: port %0d read ACTIVE up to cycle %0d and another state from cycle %0d, against the calibrated retrain in cycle %0d",
                   label, host, last_active, first_other, retrain_high));
  required = last_beat <= retrain_low + SWEEP_DRAIN_BOUND;
  dropped = last_beat > retrain_high + SWEEP_DRAIN_BOUND;
  progress($sformatf("%s: broken IDLE flit's last beat in cycle %0d, R %0d, L %0d (pause %0d inside the flit), bound R+%0d = %0d, ACTIVE last read in cycle %0d, other state first read in cycle %0d, FAILED first read in cycle %0d%s",
                     label, trigger_pin, retrain_high, last_beat, inner, SWEEP_DRAIN_BOUND,
                     retrain_high + SWEEP_DRAIN_BOUND, last_active, first_other, first_failed,
                     required ? ", must fail-stop" : dropped ? ", must be dropped" : ", either"));

  if (required && (first_failed < 0 || first_failed > last_beat + TB_FAIL_STOP_LIMIT))
    fail($sformatf("%s: port %0d reads state %0d reason %0d, expected FAILED within %0d cycles of the malformed flit's last beat in cycle %0d, at most %0d cycles after the port first read RETRAIN in cycle %0d",
                   label, host, port.state, port.reason, TB_FAIL_STOP_LIMIT, last_beat, SWEEP_DRAIN_BOUND,
                   retrain_high));
  if (dropped && first_failed >= 0)
    fail($sformatf("%s: port %0d FAILED in cycle %0d on a malformed flit whose last beat reached the pins in cycle %0d, after the bound %0d, expected it dropped",
                   label, host, first_failed, last_beat, retrain_high + SWEEP_DRAIN_BOUND));
  if (first_failed >= 0) begin
    outcome = $sformatf("FAILED at L%s%0d", first_failed < last_beat ? "-" : "+",
                        first_failed < last_beat ? last_beat - first_failed : first_failed - last_beat);
    sweep_expect_failed(host, stops_before, d.bad, 1, label);
  end else begin
    // Dropped: the link comes back with the session and the replay fail-stops the port
    sweep_expect_replay_stop(host, stops_before, d.bad, 1, label, seen);
    outcome = seen >= 0 ? "dropped, replay FAILED" : "dropped, replay did not fail-stop";
  end
  if (offset != d.offset) outcome = {outcome, $sformatf(" (offset raised to %0d)", offset)};
  stop_recover(host);
  sweep_records(host, d.bad, 0, 0, {label, ", restart"});
endtask

// ---------------------------------------------------------------------------
// Timeout in GO

// A port that is not DISABLED is failed and restarted into DISABLED, with no session
task automatic sweep_port_disabled(int host, sweep_draw_t d, string label);
  link_port_t port;
  link_read_port(host, port);
  if (port.state != SWEEP_STATE_DISABLED) gap_timeout_fail_and_restart(host, {label, ", to DISABLED"});
  sweep_apply_lanes(host, d);
endtask

task automatic sweep_go_point(int host, sweep_draw_t d, string label, output string outcome);
  string result;
  bit ok;
  outcome = "not run";
  case (d.after)
    SWEEP_AFTER_GAPS: gap_timeout_variant = "gaps";
    SWEEP_AFTER_RX_READY: gap_timeout_variant = "rx_ready";
    default: gap_timeout_variant = "";
  endcase
  sweep_port_disabled(host, d, label);
  gap_timeout_calibrate(host, 0, ok);
  if (!ok) return;
  sweep_check_agent(host, d, label);

  // The flit at T + 2 + offset, checked against T + 2 and followed by a restart
  gap_timeout_malformed_point(host, SWEEP_MALFORMED_OPCODE_15, SWEEP_DRAIN_BOUND + d.offset, result);
  progress($sformatf("%s: T %0d, L %0d, bound T+%0d = %0d, %s%s", label, gap_timeout_train,
                     gap_timeout_train + SWEEP_DRAIN_BOUND + d.offset, SWEEP_DRAIN_BOUND,
                     gap_timeout_train + SWEEP_DRAIN_BOUND, result,
                     d.offset <= 0 ? ", must fail-stop" : ", must be dropped"));
  if (d.offset > 0 && result == "FAILED")
    fail($sformatf("%s: port %0d FAILED on a malformed flit whose last beat reached the pins in cycle %0d, after the bound %0d, expected it dropped",
                   label, host, gap_timeout_train + SWEEP_DRAIN_BOUND + d.offset, gap_timeout_train + SWEEP_DRAIN_BOUND));
  outcome = result == "timed out" ? "dropped, no session in the next attempt" : result;
endtask

// ---------------------------------------------------------------------------
// The sweep

// Each round draws a width, a delay for every lane toward the port, what
// follows the flit, a stop path and the flit's place around the path's bound:
// a clear of ENABLE in ACTIVE (bound A + 4, A the write's first access cycle),
// a retrain from ACTIVE on the error bucket (bound R + 2, R the first cycle
// that reads RETRAIN), forced by BUCKET_THRESH = 0 and one IDLE flit with
// CRC2 broken, or a timeout in GO set up as in gap_timeout_malformed (bound
// T + 2, T the first cycle that reads TRAIN). Two paths are left out because
// the testbench cannot reach them with the flit intact: a retrain on a lane
// failure, which breaks the flit as well, and a retrain on receive silence,
// which a flit near the bound cancels by starting to arrive. The timeout runs
// on a port without a session, as in gap_timeout_malformed, so a flit
// dropped there is never replayed, and the next attempt must come up without
// a session instead.
//
// Expected: in every round, a malformed flit (opcode 15 in slot 0) whose last
// beat is whole at the pins on every lane in use by the path's bound
// fail-stops the port within 64 cycles of that beat, with reason malformed
// flit, one more FAIL_STOPS and one code 11, whatever the width, the lane
// delays, the gaps and i_rx_phy_ready. A later flit is dropped: the port
// does not fail-stop on it, and fails only on its replay once ENABLE is set
// again or the link is back. The other ports are undisturbed.
task automatic test_lag_sweep();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int rounds = SWEEP_ROUNDS;
  int order[SWEEP_PATHS];
  string outcomes[$];
  link_port_t port;
  longint waited;
  void'($value$plusargs("rounds=%d", rounds));
  progress($sformatf("port %0d: %0d rounds of drawn lanes, delays and stop paths", host, rounds));
  repeat (4) @(posedge clk);
  apb_write(SPEC_TRAIN_TIMEOUT, 32'(GAP_GO_TRAIN_TIMEOUT));
  apb_write(GAP_RETRAIN_THRESH, 32'(GAP_TIMEOUT_RETRAIN_THRESH));
  gap_watch_status(host);
  sweep_watch_rx_flits(host);
  sweep_flip_blocks(host);
  gap_start(4'b1111);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_SWEEP_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);

  // Every path in the first rounds, in a drawn order
  for (int k = 0; k < SWEEP_PATHS; k++) order[k] = k;
  for (int k = SWEEP_PATHS - 1; k > 0; k--) begin
    int pick = $urandom_range(k);
    int held = order[k];
    order[k] = order[pick];
    order[pick] = held;
  end

  for (int round = 0; round < rounds; round++) begin
    sweep_draw_t d;
    string label = $sformatf("round %0d", round);
    string outcome = "not run";
    int active_after;
    int other_after;
    bit ok;
    sweep_draw(round < SWEEP_PATHS ? order[round] : $urandom_range(SWEEP_PATHS - 1), d);
    progress($sformatf("%s: %s", label, sweep_draw_text(d)));
    case (d.path)
      SWEEP_PATH_CLEAR: begin
        sweep_port_active(host, d, label);
        sweep_clear_point(host, d, label, outcome);
      end
      SWEEP_PATH_RETRAIN: begin
        sweep_port_active(host, d, label);
        stop_trigger_settings(STOP_TRIGGER_BUCKET);
        sweep_retrain_calibrate(host, d, label, active_after, other_after, ok);
        if (ok) sweep_retrain_point(host, d, active_after, other_after, label, outcome);
        stop_trigger_settings(-1);
      end
      default: sweep_go_point(host, d, label, outcome);
    endcase
    progress($sformatf("%s: outcome %s", label, outcome));
    outcomes.push_back($sformatf("%s: %s at bound%s%0d, %s", label, sweep_path_name(d.path), d.offset < 0 ? "" : "+",
                                 d.offset, outcome));
  end
  foreach (outcomes[k]) progress($sformatf("port %0d %s", host, outcomes[k]));

  // Up again with clean lanes and traffic, and the other ports untouched
  begin
    sweep_draw_t clean;
    clean.path = SWEEP_PATH_CLEAR;
    clean.width_kind = SWEEP_X8;
    clean.flipped = -1;
    clean.stuck_low = -1;
    clean.stuck_high = -1;
    sweep_map(clean);
    for (int lane = 0; lane < TB_LANES; lane++) clean.skew[lane] = 0;
    sweep_port_active(host, clean, "end");
  end
  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "lag sweep, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "lag sweep, global");
  spec_check_undisturbed(others, counts_before, agent_before, "lag sweep");
endtask

task automatic run_lag_sweep_test(string name, output bit handled);
  handled = 1;
  case (name)
    "lag_sweep": test_lag_sweep();
    default: handled = 0;
  endcase
endtask

`undef JPM_SWEEP_DO
`undef JPM_SWEEP_GET
