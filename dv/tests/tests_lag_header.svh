// Flit header at the bound of a receive drain

// Good CRC1 with a nonzero reserved field of the flit header
localparam int HDR_MALFORMED_RESERVED = 7;
localparam int HDR_RETRAIN_BOUND = 2;
localparam int HDR_CLEAR_BOUND = 4;
localparam int HDR_STATE_RETRAIN = 7;
localparam int HDR_STATE_DISABLED = 9;
localparam int HDR_FLIT_WAIT = 1000;
localparam int HDR_PLACE_TRIES = 3;

// At x8 logical lane 0 is whole one cycle before logical lane 7, 90 UI apart
localparam int HDR_X8_DELAYS[TB_LANES] = '{20, 28, 36, 44, 52, 60, 60, 110, 40};
localparam int HDR_X8_EARLY_LANE = 0;
localparam int HDR_X8_LATE_LANE = 7;

`define JPM_HDR_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_HDR_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

// Gap cycles at the port's receive pins since the last clear
longint hdr_gap_cycle[$];

// Cycles at the pins of one flit, by physical lane (-1 where unused)
typedef struct {
  longint header;
  longint first_beat;
  longint last_beat;
  longint beat_end[TB_LANES];
  longint flit_end[TB_LANES];
} hdr_flit_t;

task automatic hdr_watch_gaps(int host);
  fork
    forever begin
      @(negedge clk);
      if (rx_valid[host] == '0) hdr_gap_cycle.push_back(cycle);
    end
  join_none
endtask

// Lanes in use and the header lane from the agent, for the pin framing
task automatic hdr_take_lanes(int host);
  int width = `JPM_HDR_GET(host, width);
  int skip = `JPM_HDR_GET(host, skip_lane);
  int half = `JPM_HDR_GET(host, half);
  string text = "";
  lag_in_use = '0;
  for (int logical = 0; logical < 8; logical++)
    if (width == 8 || logical / 4 == half) lag_in_use[tb_phys_lane(logical, skip)] = 1'b1;
  lag_header_lane = tb_phys_lane(width == 8 ? 0 : 4 * half, skip);
  lag_flit_words = width == 8 ? TB_FLIT_BEATS : 2 * TB_FLIT_BEATS;
  for (int lane = 0; lane < TB_LANES; lane++) begin
    int ui = `JPM_HDR_GET(host, u_phy_to_dut.skew[lane]);
    lag_delay[lane] = ui;
    if (lag_in_use[lane]) text = {text, $sformatf(" %0d:%0dUI/%0d", lane, ui, lag_whole_cycles(ui))};
  end
  progress($sformatf("host %0d: x%0d, header on lane %0d, %0d lane words a flit; lanes in use (lane:delay/whole cycles)%s",
                     host, width, lag_header_lane, lag_flit_words, text));

  // At x8 the header lane must lead the last logical lane by one whole cycle, within the deskew limit
  if (width == 8) begin
    int early = lag_whole_cycles(lag_delay[HDR_X8_EARLY_LANE]);
    int late = lag_whole_cycles(lag_delay[HDR_X8_LATE_LANE]);
    if (late - early != 1 || lag_delay[HDR_X8_LATE_LANE] - lag_delay[HDR_X8_EARLY_LANE] > TB_MAX_SKEW)
      fail($sformatf("host %0d: lane %0d at %0d UI and lane %0d at %0d UI are not one whole cycle apart within %0d UI",
                     host, HDR_X8_EARLY_LANE, lag_delay[HDR_X8_EARLY_LANE], HDR_X8_LATE_LANE,
                     lag_delay[HDR_X8_LATE_LANE], TB_MAX_SKEW));
  end
endtask

// First beat: one word a lane at x8, two at x4
function automatic int hdr_beat_words();
  return lag_flit_words / TB_FLIT_BEATS;
endfunction

// Pin cycles of the first DATA flit whose header word was whole after a
// cycle. A lane's first beat ends beat_words - 1 cycles after its first
// word, which holds only with no gap inside the flit, so any gap fails.
function automatic bit hdr_find_flit(longint after, output hdr_flit_t flit);
  flit.header = -1;
  flit.first_beat = -1;
  flit.last_beat = -1;
  foreach (lag_flit_first[n]) begin
    if (lag_flit_first[n] <= after || lag_flit_header[n][1:0] != TB_FLIT_DATA) continue;
    flit.header = lag_flit_first[n];
    flit.last_beat = lag_flit_last[n];
    for (int lane = 0; lane < TB_LANES; lane++) begin
      flit.flit_end[lane] = lag_flit_ends[TB_LANES*n+lane];
      flit.beat_end[lane] = -1;
      if (!lag_in_use[lane]) continue;
      flit.beat_end[lane] = flit.flit_end[lane] - lag_flit_words + hdr_beat_words();
      if (flit.beat_end[lane] > flit.first_beat) flit.first_beat = flit.beat_end[lane];
    end
    foreach (hdr_gap_cycle[k])
      if (hdr_gap_cycle[k] >= flit.header && hdr_gap_cycle[k] <= flit.last_beat) begin
        fail($sformatf("gap at the receive pins in cycle %0d, inside the flit from cycle %0d to %0d",
                       hdr_gap_cycle[k], flit.header, flit.last_beat));
        return 0;
      end
    if (flit.beat_end[lag_header_lane] - hdr_beat_words() + 1 != flit.header) begin
      fail($sformatf("header word whole in cycle %0d, but the header lane's first beat ends in cycle %0d",
                     flit.header, flit.beat_end[lag_header_lane]));
      return 0;
    end
    return 1;
  end
  return 0;
endfunction

function automatic string hdr_flit_text(hdr_flit_t flit);
  string beat = "";
  string last = "";
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (!lag_in_use[lane]) continue;
    beat = {beat, $sformatf(" %0d:%0d", lane, flit.beat_end[lane])};
    last = {last, $sformatf(" %0d:%0d", lane, flit.flit_end[lane])};
  end
  return $sformatf("header word H = %0d on lane %0d; first beat whole by lane (lane:cycle)%s, so F = %0d; last beat by lane%s, so L = %0d",
                   flit.header, lag_header_lane, beat, flit.first_beat, last, flit.last_beat);
endfunction

// Records in order, with a retrain of the given cause first where cause > 0
task automatic hdr_expect_stop(int host, bit [31:0] stops_before, int cause, bit lane_record, string label);
  spec_record_t expected[$];
  bit [31:0] stops;
  link_expect_failed(host, LINK_REASON_MALFORMED);
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
  if (stops != stops_before + 1)
    fail($sformatf("%s: FAIL_STOPS of port %0d moved by %0d, expected 1", label, host, stops - stops_before));
  if (cause > 0) expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(cause)));
  if (lane_record) expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'(lag_x4_bad())));
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(LINK_REASON_MALFORMED)));
  spec_expect_records(host, expected, label);
endtask

// A dropped flit fail-stops the port only once its replay arrives in the next attempt
task automatic hdr_expect_replay_stop(int host, longint replayed_before, bit [31:0] stops_before, int cause, bit x4,
                                      string label, inout string outcome);
  longint seen;
  gap_wait_failed(host, STOP_REPLAY_STOP, seen);
  progress($sformatf("%s: FAILED read in cycle %0d, %0d flits replayed by the host", label, seen,
                     `JPM_HDR_GET(host, flits_replayed) - replayed_before));
  if (seen < 0) return;
  outcome = {outcome, ", FAILED on the replay"};
  if (`JPM_HDR_GET(host, flits_replayed) == replayed_before)
    fail($sformatf("%s: port %0d FAILED in the next attempt with no flit replayed", label, host));
  hdr_expect_stop(host, stops_before, cause, x4, {label, ", replayed in the next attempt"});
endtask

// Restart the port and take a session again, with the stuck lanes at x4
task automatic hdr_recover(int host, bit x4, string label);
  stop_recover(host);
  if (x4) begin
    spec_record_t expected[$];
    link_check_port(host, 4, LAG_X4_HIGH_LANE);
    expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'(lag_x4_bad())));
    spec_expect_records(host, expected, {label, ", stuck lanes after the restart"});
  end
  spec_clear_all_records();
endtask

// ---------------------------------------------------------------------------
// Clear of ENABLE

// One malformed header whose first beat is whole at the pins on every lane
// in use in cycle F, and a write of PORT_CTRL = 0 whose first access cycle
// is A = F - 4 - late
task automatic hdr_clear_point(int host, int late, bit x4, output string outcome);
  string label = $sformatf("clear, F = A+%0d", HDR_CLEAR_BOUND + late);
  int sent_before = `JPM_HDR_GET(host, malformed_sent);
  longint start = cycle;
  longint first_beat;
  longint access;
  longint last_active;
  longint first_other;
  longint first_failed;
  bit [31:0] stops_before;
  bit [31:0] retrains_before;
  bit [31:0] retrains_after;
  bit required = late <= 0;
  hdr_flit_t flit;
  link_port_t port;
  outcome = "none";
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
  spec_port_reg(host, LINK_PORT_RETRAINS, retrains_before);
  lag_forget_flits();
  hdr_gap_cycle.delete();

  // Send the flit and time the write from its first beat
  `JPM_HDR_DO(host, inject_malformed(HDR_MALFORMED_RESERVED))
  do @(negedge clk); while (`JPM_HDR_GET(host, malformed_sent) == sent_before && cycle - start < HDR_FLIT_WAIT);
  if (`JPM_HDR_GET(host, malformed_sent) == sent_before) begin
    fail($sformatf("%s: host %0d sent no malformed flit in %0d cycles", label, host, HDR_FLIT_WAIT));
    return;
  end
  first_beat = `JPM_HDR_GET(host, tx_flit_pin) + hdr_beat_words() - 1;
  access = first_beat - HDR_CLEAR_BOUND - late;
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
  stop_poll(host, `JPM_HDR_GET(host, bad_flit_pin) + TB_FAIL_STOP_LIMIT + STOP_POLL_SLACK, last_active, first_other,
            first_failed, port);

  // The flit as the pins saw it
  if (!hdr_find_flit(start, flit)) begin
    fail($sformatf("%s: no whole malformed flit from host %0d at the receive pins of port %0d", label, host, host));
    return;
  end
  progress($sformatf("%s: A = %0d, bound A+%0d = %0d; %s; %s", label, access, HDR_CLEAR_BOUND,
                     access + HDR_CLEAR_BOUND, hdr_flit_text(flit),
                     required ? "header checked, must fail-stop" : "first beat late, must be dropped"));
  if (flit.first_beat != first_beat || flit.last_beat != `JPM_HDR_GET(host, bad_flit_pin)) begin
    fail($sformatf("%s: first beat whole in cycle %0d and last beat in %0d at the pins, the agent expected %0d and %0d",
                   label, flit.first_beat, flit.last_beat, first_beat, `JPM_HDR_GET(host, bad_flit_pin)));
    return;
  end
  if (flit.header > access + HDR_CLEAR_BOUND)
    fail($sformatf("%s: the header word reached the pins in cycle %0d, after the bound", label, flit.header));
  progress($sformatf("%s: state %0d reason %0d session %0d, FAILED first read in cycle %0d", label, port.state,
                     port.reason, port.session, first_failed));

  if (required && (first_failed < 0 || first_failed > flit.last_beat + TB_FAIL_STOP_LIMIT))
    fail($sformatf("%s: port %0d reads state %0d, expected FAILED within %0d cycles of L = %0d, because the malformed header's first beat was whole at the pins in cycle F = %0d, no later than A + %0d = %0d",
                   label, host, port.state, TB_FAIL_STOP_LIMIT, flit.last_beat, flit.first_beat, HDR_CLEAR_BOUND,
                   access + HDR_CLEAR_BOUND));
  if (!required && first_failed >= 0)
    fail($sformatf("%s: port %0d FAILED in cycle %0d on a flit whose first beat was whole in cycle F = %0d, after A + %0d = %0d",
                   label, host, first_failed, flit.first_beat, HDR_CLEAR_BOUND, access + HDR_CLEAR_BOUND));
  if (first_failed >= 0) begin
    outcome = "FAILED";
    hdr_expect_stop(host, stops_before, 0, 0, label);
  end else begin
    longint replayed_before = `JPM_HDR_GET(host, flits_replayed);
    bit [31:0] stops;
    spec_record_t none[$];
    outcome = $sformatf("state %0d", port.state);
    if (port.state != HDR_STATE_DISABLED || !port.session)
      fail($sformatf("%s: port %0d state %0d session %0d, expected DISABLED with its session", label, host,
                     port.state, port.session));
    spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
    if (stops != stops_before)
      fail($sformatf("%s: FAIL_STOPS of port %0d moved by %0d while DISABLED", label, host, stops - stops_before));
    spec_expect_records(host, none, label);
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
    progress($sformatf("%s: ENABLE set again in cycle %0d", label, cycle));
    hdr_expect_replay_stop(host, replayed_before, stops_before, 0, x4, label, outcome);
  end
  spec_port_reg(host, LINK_PORT_RETRAINS, retrains_after);
  if (retrains_after != retrains_before)
    fail($sformatf("%s: RETRAINS of port %0d moved by %0d", label, host, retrains_after - retrains_before));
  hdr_recover(host, x4, label);
endtask

// ---------------------------------------------------------------------------
// Retrain from ACTIVE

// The host falls silent at a flit boundary for a number of gap cycles and
// then sends the malformed flit, as the calibration sends an IDLE flit
task automatic hdr_silence_point(int host, int gaps, int poll_phase, output longint trigger_pin,
                                 output longint last_active, output longint first_other, output int other_state,
                                 output longint first_failed);
  stop_wait_tx_word(host, 1);
  stop_wait_tx_word(host, 0);
  trigger_pin = `JPM_HDR_GET(host, tx_flit_pin) + lag_flit_words - 1;
  `JPM_HDR_DO(host, inject_malformed(HDR_MALFORMED_RESERVED))
  `JPM_HDR_DO(host, pause(gaps))
  repeat (poll_phase) @(negedge clk);
  lag_poll(host, trigger_pin + gaps + lag_flit_words + TB_FAIL_STOP_LIMIT + STOP_POLL_SLACK, last_active,
           first_other, other_state, first_failed);
endtask

// Silence long enough that R, the first cycle that reads RETRAIN, comes
// before any part of the next flit; F = trigger + gaps + beat words
task automatic hdr_retrain_point(int host, int late, bit x4, int retrain_after, output string outcome);
  string label = $sformatf("retrain, F = R+%0d", HDR_RETRAIN_BOUND + late);
  int gaps = retrain_after + HDR_RETRAIN_BOUND + late - hdr_beat_words();
  bit required = late <= 0;
  bit retrained;
  longint active_after;
  longint calibrated;
  longint trigger_pin;
  longint retrain;
  longint last_active;
  longint first_other;
  longint first_failed;
  int other_state;
  bit [31:0] stops_before;
  hdr_flit_t flit;
  outcome = "none";

  // Calibrate at the point's own gap count, with an IDLE flit in place of the malformed one
  for (int tries = 0; tries < HDR_PLACE_TRIES; tries++) begin
    lag_retrain_calibrate(host, STOP_TRIGGER_SILENCE, 1, gaps, retrained, active_after, calibrated);
    if (!retrained) begin
      fail($sformatf("%s: no retrain with %0d gap cycles, the IDLE flit started to arrive in time", label, gaps));
      return;
    end
    if (calibrated + HDR_RETRAIN_BOUND + late - hdr_beat_words() == gaps) break;
    progress($sformatf("%s: R moved to %0d cycles after the trigger with %0d gap cycles", label, calibrated, gaps));
    gaps = int'(calibrated) + HDR_RETRAIN_BOUND + late - hdr_beat_words();
  end
  if (calibrated + HDR_RETRAIN_BOUND + late - hdr_beat_words() != gaps) begin
    fail($sformatf("%s: R does not settle against the gap count", label));
    return;
  end

  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
  lag_forget_flits();
  hdr_gap_cycle.delete();
  hdr_silence_point(host, gaps, gaps % STOP_CALIBRATIONS, trigger_pin, last_active, first_other, other_state,
                    first_failed);
  retrain = trigger_pin + calibrated;
  if (!hdr_find_flit(trigger_pin, flit)) begin
    fail($sformatf("%s: no whole malformed flit from host %0d at the receive pins of port %0d", label, host, host));
    return;
  end
  progress($sformatf("%s: %0d gap cycles after the flit whose last beat is in cycle %0d, R = %0d, bound R+%0d = %0d; %s; ACTIVE last read in cycle %0d, state %0d first read in cycle %0d, FAILED first read in cycle %0d; %s",
                     label, gaps, trigger_pin, retrain, HDR_RETRAIN_BOUND, retrain + HDR_RETRAIN_BOUND,
                     hdr_flit_text(flit), last_active, other_state, first_other, first_failed,
                     required ? "header checked, must fail-stop" : "first beat late, must be dropped"));
  if (flit.first_beat != retrain + HDR_RETRAIN_BOUND + late || flit.last_beat != `JPM_HDR_GET(host, bad_flit_pin)) begin
    fail($sformatf("%s: first beat whole in cycle %0d and last beat in %0d at the pins, expected %0d and %0d", label,
                   flit.first_beat, flit.last_beat, retrain + HDR_RETRAIN_BOUND + late,
                   `JPM_HDR_GET(host, bad_flit_pin)));
    return;
  end
  if (flit.header > retrain + HDR_RETRAIN_BOUND)
    fail($sformatf("%s: the header word reached the pins in cycle %0d, after the bound", label, flit.header));
  if (last_active >= retrain || first_other < 0 || other_state != HDR_STATE_RETRAIN)
    fail($sformatf("%s: port %0d read ACTIVE up to cycle %0d and state %0d from cycle %0d, the calibration gives RETRAIN from R = %0d",
                   label, host, last_active, other_state, first_other, retrain));

  if (required && (first_failed < 0 || first_failed > flit.last_beat + TB_FAIL_STOP_LIMIT))
    fail($sformatf("%s: port %0d not FAILED within %0d cycles of L = %0d, because the malformed header's first beat was whole at the pins in cycle F = %0d, no later than R + %0d = %0d",
                   label, host, TB_FAIL_STOP_LIMIT, flit.last_beat, flit.first_beat, HDR_RETRAIN_BOUND,
                   retrain + HDR_RETRAIN_BOUND));
  if (!required && first_failed >= 0)
    fail($sformatf("%s: port %0d FAILED in cycle %0d on a flit whose first beat was whole in cycle F = %0d, after R + %0d = %0d",
                   label, host, first_failed, flit.first_beat, HDR_RETRAIN_BOUND, retrain + HDR_RETRAIN_BOUND));
  if (first_failed >= 0) begin
    outcome = "FAILED";
    hdr_expect_stop(host, stops_before, SPEC_CAUSE_SILENCE, 0, label);
  end else begin
    longint replayed_before = `JPM_HDR_GET(host, flits_replayed);
    outcome = "dropped";
    hdr_expect_replay_stop(host, replayed_before, stops_before, SPEC_CAUSE_SILENCE, x4, label, outcome);
  end
  hdr_recover(host, x4, label);
endtask

// ---------------------------------------------------------------------------

// Expected: a DATA flit whose flit header carries a nonzero reserved field
// with CRC1 good is malformed. Whose first beat (all its lane words, two on
// each lane at x4) is whole at the receive pins by the bound of a receive
// drain has its header checked, so the port fail-stops within 64 cycles of
// its last beat with reason malformed flit and one code 11, even though its
// last beat comes after the bound. With the first beat one cycle later, and
// the header lane's word still by the bound, the flit is dropped: the port
// does not fail-stop in the drain, and the host's replay fail-stops it once
// the link is back or ENABLE is set again. The bound is the second cycle
// after the first cycle that reads RETRAIN after a retrain from ACTIVE
// (here from receive silence), and the fourth cycle after the first access
// cycle of a write that clears ENABLE.
task automatic test_lag_header();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int delays[TB_LANES];
  string variant = "retrain_x4";
  string outcomes = "";
  bit retrain;
  bit x4;
  void'($value$plusargs("variant=%s", variant));
  progress($sformatf("host %0d: variant %s, flit headers with the reserved field set", host, variant));
  case (variant)
    "retrain_x4", "clear_x4": x4 = 1;
    "retrain_x8", "clear_x8": x4 = 0;
    default: begin
      fail($sformatf("no variant named %s", variant));
      return;
    end
  endcase
  retrain = variant.substr(0, 6) == "retrain";

  if (x4) delays = LAG_X4_DELAYS;
  else delays = HDR_X8_DELAYS;
  lag_start(host, delays, x4);
  hdr_take_lanes(host);
  lag_watch_rx(host);
  hdr_watch_gaps(host);

  // Retrain once, because the pin framing starts at a GO block
  `JPM_HDR_DO(host, retrain("the pin framing starts at a GO block"))
  stop_back_after_retrain(host, "framing retrain");
  spec_clear_all_records();
  apb_write(STOP_RETRAIN_THRESH, 32'(STOP_MANY_EVENTS));
  if (retrain) stop_trigger_settings(STOP_TRIGGER_SILENCE);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_HDR_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);

  if (retrain) begin
    bit retrained;
    longint active_after;
    longint retrain_after;
    lag_retrain_calibrate(host, STOP_TRIGGER_SILENCE, 1, STOP_SILENCE_SHORT + 200, retrained, active_after,
                          retrain_after);
    if (!retrained) return;
    for (int late = 0; late <= 1; late++) begin
      string outcome;
      hdr_retrain_point(host, late, x4, int'(retrain_after), outcome);
      outcomes = {outcomes, $sformatf(" F = R+%0d:%s", HDR_RETRAIN_BOUND + late, outcome)};
    end
  end else begin
    for (int late = 0; late <= 1; late++) begin
      string outcome;
      hdr_clear_point(host, late, x4, outcome);
      outcomes = {outcomes, $sformatf(" F = A+%0d:%s", HDR_CLEAR_BOUND + late, outcome)};
    end
  end
  progress($sformatf("port %0d outcomes:%s", host, outcomes));

  stop_trigger_settings(-1);
  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "header at the bound, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "header at the bound, global");
  spec_check_undisturbed(others, counts_before, agent_before, "header at the bound");
endtask

task automatic run_lag_header_test(string name, output bit handled);
  handled = 1;
  case (name)
    "lag_header": test_lag_header();
    default: handled = 0;
  endcase
endtask

`undef JPM_HDR_DO
`undef JPM_HDR_GET
