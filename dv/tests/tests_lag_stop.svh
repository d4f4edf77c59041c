// Receive drains with a late lane that carries no flit word

// Lane delays toward the port, in UI
localparam int LAG_X8_EARLIEST = 28;
localparam int LAG_X8_STEP = 4;
localparam int LAG_X8_SPARE = 124;
localparam int LAG_X4_LOW_DEAD = 2;
localparam int LAG_X4_HIGH_DEAD = 6;
localparam int LAG_X4_OUTSIDE = 1;
localparam int LAG_X4_OUTSIDE_DELAY = 141;
localparam int LAG_X4_IN_USE[4] = '{4, 5, 7, 8};
localparam int LAG_X4_IN_USE_DELAY[4] = '{52, 76, 100, 124};
localparam int LAG_X4_SPARE_LANES[2] = '{0, 3};
localparam int LAG_X4_SPARE_DELAY[2] = '{64, 96};
localparam bit [8:0] LAG_X8_LANES = 9'h0FF;
localparam bit [8:0] LAG_X4_LANES = 9'h1B0;

// Bounds, from the first cycle that reads TRAIN or RETRAIN and from the
// first access cycle of a clear of ENABLE
localparam int LAG_STOP_BOUND = 2;
localparam int LAG_CLEAR_BOUND = 4;

// Test settings
localparam int LAG_STATE_RETRAIN = 7;
localparam int LAG_STOP_MALFORMED_OPCODE_15 = 11;
localparam int LAG_SWEEP_FIRST = -2;
localparam int LAG_SWEEP_LAST = 3;
localparam int LAG_MAX_GAPS = 16;
localparam int LAG_WORD_WAIT = 100;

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

int lag_delay[TB_LANES];
bit [8:0] lag_in_use = '0;
int lag_header_lane = 0;
int lag_flit_words = TB_FLIT_BEATS;

// Flits at the port's receive pins. Each lane in use is framed on its own
// words with the partner's delay taken out, and a flit is listed once every
// lane in use holds its last word whole. lag_flit_ends holds, for each flit,
// one cycle per physical lane (-1 where unused).
longint lag_lane_end[TB_LANES][$];
longint lag_header_first[$];
bit [63:0] lag_header_word[$];
longint lag_flit_first[$];
longint lag_flit_last[$];
bit [63:0] lag_flit_header[$];
longint lag_flit_ends[$];

function automatic void lag_shuffle(inout int values[$]);
  for (int n = values.size() - 1; n > 0; n--) begin
    int k = $urandom_range(n);
    int held = values[n];
    values[n] = values[k];
    values[k] = held;
  end
endfunction

// Delay every lane toward the port before the link trains: the lanes in use
// early and one lane that carries no flit word last, within 96 UI of the
// earliest. At x4 two lanes are stuck toward the port.
task automatic lag_set_delays(int host, bit x4);
  int early[$];
  string text = "";
  if (x4) begin
    foreach (LAG_X4_IN_USE_DELAY[k]) early.push_back(LAG_X4_IN_USE_DELAY[k]);
    lag_shuffle(early);
    foreach (LAG_X4_IN_USE[k]) lag_delay[LAG_X4_IN_USE[k]] = early[k];
    foreach (LAG_X4_SPARE_LANES[k]) lag_delay[LAG_X4_SPARE_LANES[k]] = LAG_X4_SPARE_DELAY[k];
    lag_delay[LAG_X4_LOW_DEAD] = LAG_X4_IN_USE_DELAY[0];
    lag_delay[LAG_X4_HIGH_DEAD] = LAG_X4_IN_USE_DELAY[0];
    lag_delay[LAG_X4_OUTSIDE] = LAG_X4_OUTSIDE_DELAY;
    `JPM_LAG_DO(host, u_phy_to_dut.set_stuck(LAG_X4_LOW_DEAD, 1))
    `JPM_LAG_DO(host, u_phy_to_dut.set_stuck(LAG_X4_HIGH_DEAD, 1))
    progress($sformatf("host %0d: lanes %0d and %0d stuck at 0 toward the port from power-up", host,
                       LAG_X4_LOW_DEAD, LAG_X4_HIGH_DEAD));
  end else begin
    for (int lane = 0; lane < TB_SPARE_LANE; lane++) early.push_back(LAG_X8_EARLIEST + LAG_X8_STEP * lane);
    lag_shuffle(early);
    for (int lane = 0; lane < TB_SPARE_LANE; lane++) lag_delay[lane] = early[lane];
    lag_delay[TB_SPARE_LANE] = LAG_X8_SPARE;
  end
  // The same stimulus without delays, as a control, with +no_delay
  if ($test$plusargs("no_delay")) for (int lane = 0; lane < TB_LANES; lane++) lag_delay[lane] = 0;
  for (int lane = 0; lane < TB_LANES; lane++) begin
    `JPM_LAG_DO(host, u_phy_to_dut.set_skew(lane, lag_delay[lane]))
    text = {text, $sformatf(" %0d:%0d", lane, lag_delay[lane])};
  end
  progress($sformatf("host %0d: lane delays toward the port in UI (lane:UI)%s", host, text));
endtask

// Lane outside the map that arrives last
function automatic int lag_late_lane();
  return lag_in_use[TB_SPARE_LANE] ? LAG_X4_OUTSIDE : TB_SPARE_LANE;
endfunction

// Largest delay of a lane in use
function automatic int lag_latest_in_use();
  int most = 0;
  for (int lane = 0; lane < TB_LANES; lane++) if (lag_in_use[lane] && lag_delay[lane] > most) most = lag_delay[lane];
  return most;
endfunction

// Take the lanes in use from the agent and check them against the port
task automatic lag_take_lanes(int host, bit x4);
  int width = `JPM_LAG_GET(host, width);
  int skip = `JPM_LAG_GET(host, skip_lane);
  int half = `JPM_LAG_GET(host, half);
  link_check_port(host, x4 ? 4 : 8, x4 ? LAG_X4_HIGH_DEAD : TB_SPARE_LANE);
  lag_in_use = '0;
  for (int logical = 0; logical < 8; logical++)
    if (width == 8 || logical / 4 == half) lag_in_use[tb_phys_lane(logical, skip)] = 1'b1;
  lag_header_lane = tb_phys_lane(width == 8 ? 0 : 4 * half, skip);
  lag_flit_words = width == 8 ? TB_FLIT_BEATS : 2 * TB_FLIT_BEATS;
  progress($sformatf("host %0d: x%0d on lanes %b, header on lane %0d, %0d lane words a flit", host, width,
                     lag_in_use, lag_header_lane, lag_flit_words));
  if (lag_in_use != (x4 ? LAG_X4_LANES : LAG_X8_LANES))
    fail($sformatf("host %0d: lanes %b in use, expected %b", host, lag_in_use, x4 ? LAG_X4_LANES : LAG_X8_LANES));

  // The late lane outside the map is behind every lane in use, and no lane is more than 96 UI behind another
  if ($test$plusargs("no_delay")) return;
  if (lag_in_use[lag_late_lane()]) fail($sformatf("host %0d: lane %0d is in use", host, lag_late_lane()));
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (lag_in_use[lane] && lag_delay[lane] >= lag_delay[lag_late_lane()])
      fail($sformatf("host %0d: lane %0d in use at %0d UI, not ahead of lane %0d", host, lane, lag_delay[lane],
                     lag_late_lane()));
    for (int other = 0; other < TB_LANES; other++)
      if (lag_delay[other] - lag_delay[lane] > TB_MAX_SKEW)
        fail($sformatf("host %0d: lane %0d is %0d UI behind lane %0d", host, other, lag_delay[other] - lag_delay[lane],
                       lane));
  end
endtask

// One unskewed word of a lane in use, framed into training blocks and flits
function automatic void lag_frame_word(int lane, bit [63:0] word, inout int position, inout bit go_block,
                                       inout bit framing, inout int index);
  // A marker where a flit would start ends the flits of the attempt
  if (framing && index == 0 && word == TB_MARKER) framing = 0;
  if (!framing) begin
    if (word == TB_MARKER) begin
      position = 0;
      return;
    end
    if (position < 0) return;
    position++;
    if (position == 1) go_block = tb_ctrl_valid(word, lane) && word[6:4] == TB_TS_GO;
    if (position == TB_BLOCK_WORDS - 1) begin
      position = -1;
      if (go_block) begin
        framing = 1;
        index = 0;
        lag_lane_end[lane].delete();
        if (lane == lag_header_lane) begin
          lag_header_first.delete();
          lag_header_word.delete();
          gap_rx_go_end = cycle;
        end
      end
    end
    return;
  end

  // Flit words, one a cycle
  if (index == 0 && lane == lag_header_lane) begin
    lag_header_first.push_back(cycle);
    lag_header_word.push_back(word);
  end
  index++;
  if (index == lag_flit_words) begin
    lag_lane_end[lane].push_back(cycle);
    index = 0;
  end
endfunction

// List every flit whose last word is whole on every lane in use
function automatic void lag_join_flits();
  while (lag_header_first.size() > 0) begin
    longint last = -1;
    for (int lane = 0; lane < TB_LANES; lane++)
      if (lag_in_use[lane] && lag_lane_end[lane].size() == 0) return;
    for (int lane = 0; lane < TB_LANES; lane++) begin
      longint end_cycle = -1;
      if (lag_in_use[lane]) end_cycle = lag_lane_end[lane].pop_front();
      if (end_cycle > last) last = end_cycle;
      lag_flit_ends.push_back(end_cycle);
    end
    lag_flit_first.push_back(lag_header_first.pop_front());
    lag_flit_header.push_back(lag_header_word.pop_front());
    lag_flit_last.push_back(last);
  end
endfunction

// Watch the port's receive pins. A skewed lane presents the end of one word
// and the start of the next, so the word just completed is rebuilt from the
// bits of two presented words. A gap presents nothing and moves no bits.
task automatic lag_watch_rx(int host);
  fork
    begin
      bit [63:0] previous[TB_LANES];
      int position[TB_LANES];
      bit go_block[TB_LANES];
      bit framing[TB_LANES];
      int index[TB_LANES];
      for (int lane = 0; lane < TB_LANES; lane++) begin
        previous[lane] = '0;
        position[lane] = -1;
        go_block[lane] = 1'b0;
        framing[lane] = 1'b0;
        index[lane] = 0;
      end
      forever begin
        @(negedge clk);
        if (rx_valid[host] == '0) continue;
        for (int lane = 0; lane < TB_LANES; lane++) begin
          bit [63:0] pins = rx_data[host][lane];
          int shift = `JPM_LAG_GET(host, u_phy_to_dut.skew[lane]) % TB_LANE_W;
          bit [63:0] word = shift == 0 ? pins : (pins << (TB_LANE_W - shift)) | (previous[lane] >> shift);
          previous[lane] = pins;
          if (lag_in_use[lane]) lag_frame_word(lane, word, position[lane], go_block[lane], framing[lane], index[lane]);
        end
        lag_join_flits();
      end
    end
  join_none
endtask

function automatic void lag_forget_flits();
  lag_flit_first.delete();
  lag_flit_last.delete();
  lag_flit_header.delete();
  lag_flit_ends.delete();
endfunction

// First DATA flit whose header word was whole at the pins after a cycle,
// with the cycle of its last word on each lane in use
function automatic bit lag_data_flit(longint after, output longint first, output longint last, output string lanes);
  lanes = "";
  foreach (lag_flit_last[n]) begin
    if (lag_flit_first[n] <= after || lag_flit_header[n][1:0] != TB_FLIT_DATA) continue;
    first = lag_flit_first[n];
    last = lag_flit_last[n];
    for (int lane = 0; lane < TB_LANES; lane++)
      if (lag_in_use[lane]) lanes = {lanes, $sformatf(" %0d:%0d", lane, lag_flit_ends[TB_LANES*n+lane])};
    return 1;
  end
  return 0;
endfunction

// ---------------------------------------------------------------------------
// Timeout in GO

// One malformed flit whose last beat is whole at the pins on every lane in
// use offset cycles after T, the first cycle that reads TRAIN. The port
// trains from DISABLED and holds no session.
task automatic lag_timeout_point(int host, int offset, output string outcome);
  string label = $sformatf("T%s%0d", offset < 0 ? "" : "+", offset);
  bit [31:0] stops_before;
  bit [31:0] stops;
  longint target;
  longint build;
  longint header_pin;
  longint last_beat;
  longint first_failed;
  longint last_other;
  string lanes;
  bit train_seen;
  bit required;
  bit ok;
  int codes_a[$];
  bit [39:0] addrs_a[$];
  int codes_b[$];
  bit [39:0] addrs_b[$];
  bit [8:0] dead;
  int sent_before = `JPM_LAG_GET(host, malformed_sent);
  link_port_t port;
  outcome = "none";
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);

  gap_timeout_begin(host, 0, label, ok);
  if (!ok) return;
  lag_forget_flits();
  target = gap_timeout_train + offset;
  gap_timeout_place(host, target, 0, label, build, ok);
  if (!ok) return;
  `JPM_LAG_DO(host, inject_malformed(LAG_STOP_MALFORMED_OPCODE_15))

  // Read the state from before the flit or T until the port fails or well past the bound
  gap_poll_status(host, (target < gap_timeout_train ? target : gap_timeout_train) - GAP_TIMEOUT_POLL_BEFORE,
                  (target > gap_timeout_train ? target : gap_timeout_train) + TB_FAIL_STOP_LIMIT + 16, 1);
  gap_timeout_check_reads(host, label);
  if (`JPM_LAG_GET(host, malformed_sent) == sent_before ||
      !lag_data_flit(gap_timeout_start, header_pin, last_beat, lanes)) begin
    fail($sformatf("%s: no malformed flit from host %0d at the receive pins of port %0d", label, host, host));
    return;
  end
  if (last_beat != target || `JPM_LAG_GET(host, bad_flit_pin) != last_beat) begin
    fail($sformatf("%s: the malformed flit's last beat was whole at the pins in cycle %0d (lane:cycle%s, agent %0d), not %0d",
                   label, last_beat, lanes, `JPM_LAG_GET(host, bad_flit_pin), target));
    return;
  end

  // Up to T + 2 the port must fail-stop within 64 cycles, and later the flit is dropped
  gap_timeout_failed_reads(first_failed, last_other, train_seen);
  required = last_beat <= gap_timeout_train + LAG_STOP_BOUND;
  progress($sformatf("%s: last beat whole at the pins by lane (lane:cycle)%s, so L = %0d; T = %0d; FAILED first read in cycle %0d, other state last read in cycle %0d; %s",
                     label, lanes, last_beat, gap_timeout_train, first_failed, last_other,
                     required ? "must fail-stop" : "must be dropped"));
  if (required && first_failed < 0) begin
    link_read_port(host, port);
    fail($sformatf("%s: port %0d reads state %0d reason %0d in cycle %0d, expected FAILED within %0d cycles of L = %0d, at most %0d cycles after T = %0d, with lane %0d at %0d UI and the lanes in use at %0d UI at most",
                   label, host, port.state, port.reason, last_other, TB_FAIL_STOP_LIMIT, last_beat, LAG_STOP_BOUND,
                   gap_timeout_train, lag_late_lane(), lag_delay[lag_late_lane()], lag_latest_in_use()));
  end
  if (!required && first_failed >= 0)
    fail($sformatf("%s: port %0d FAILED in cycle %0d on a malformed flit whose last beat L = %0d came after T + %0d = %0d, which must be dropped",
                   label, host, first_failed, last_beat, LAG_STOP_BOUND, gap_timeout_train + LAG_STOP_BOUND));
  if (first_failed >= 0 && last_other > last_beat + TB_FAIL_STOP_LIMIT)
    fail($sformatf("%s: port %0d not FAILED in cycle %0d, %0d cycles after L", label, host, last_other,
                   last_other - last_beat));

  // Records: the MAP after the restart at x4, the timeout if it came first, the fail-stop
  dead = `JPM_LAG_GET(host, bad_lanes);
  if (dead != 0) begin
    codes_a.push_back(GAP_CODE_LANES);
    addrs_a.push_back(40'(dead));
  end
  codes_b = codes_a;
  addrs_b = addrs_a;
  codes_b.push_back(SPEC_CODE_RETRAIN);
  addrs_b.push_back(40'(SPEC_CAUSE_TRAIN_TIMEOUT));
  if (first_failed >= 0) begin
    outcome = "FAILED";
    link_expect_failed(host, GAP_REASON_MALFORMED);
    spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
    if (stops != stops_before + 1)
      fail($sformatf("%s: FAIL_STOPS of port %0d moved by %0d, expected 1", label, host, stops - stops_before));
    codes_a.push_back(SPEC_CODE_FAIL_STOP);
    addrs_a.push_back(40'(GAP_REASON_MALFORMED));
    codes_b.push_back(SPEC_CODE_FAIL_STOP);
    addrs_b.push_back(40'(GAP_REASON_MALFORMED));
    if (train_seen) gap_expect_codes(host, codes_b, addrs_b, codes_a, addrs_a, 0, label);
    else if (first_failed < gap_timeout_train) gap_expect_codes(host, codes_a, addrs_a, codes_b, addrs_b, 0, label);
    else gap_expect_codes(host, codes_a, addrs_a, codes_b, addrs_b, 1, label);
  end else begin
    outcome = "dropped";
    gap_expect_codes(host, codes_b, addrs_b, codes_a, addrs_a, 0, label);
  end

  // The next attempt must find no session, so the flit was never accepted
  gap_timeout_fail_and_restart(host, label);
endtask

// Expected: with a lane that carries no flit word the latest, a malformed
// flit whose last beat is whole at the pins on every lane in use no later
// than T + 2 fail-stops the port within 64 cycles of it, with reason
// malformed flit and one code 11, and one at T + 3 is dropped: the port
// times out without a fail-stop and holds no session at the next bring-up.
task automatic lag_timeout_case(bit x4);
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  string outcomes = "";
  link_port_t port;
  longint waited;
  bit ok;
  lag_set_delays(host, x4);
  repeat (4) @(posedge clk);
  apb_write(SPEC_TRAIN_TIMEOUT, 32'(GAP_GO_TRAIN_TIMEOUT));
  apb_write(GAP_RETRAIN_THRESH, 32'(GAP_TIMEOUT_RETRAIN_THRESH));
  gap_watch_status(host);

  gap_start(4'b1111);
  lag_take_lanes(host, x4);
  lag_watch_rx(host);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_LAG_GET(h, retrains);
  end

  // Fail the port once, so that every attempt below starts from a restart
  progress($sformatf("port %0d: malformed flits with opcode 15, last beat from T%0d to T+%0d", host, LAG_SWEEP_FIRST,
                     LAG_SWEEP_LAST));
  gap_timeout_fail_and_restart(host, "first restart");
  gap_timeout_calibrate(host, 0, ok);
  if (!ok) return;
  for (int offset = LAG_SWEEP_FIRST; offset <= LAG_SWEEP_LAST; offset++) begin
    string outcome;
    lag_timeout_point(host, offset, outcome);
    outcomes = {outcomes, $sformatf(" T%s%0d:%s", offset < 0 ? "" : "+", offset, outcome)};
    if (outcome == "none") break;
  end
  progress($sformatf("port %0d outcomes by L against T:%s", host, outcomes));

  // Up again with traffic, and the other ports untouched
  `JPM_LAG_DO(host, retrain("the port is enabled again"))
  apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
  link_wait_up(host, LINK_UP_CYCLES, waited);
  link_wait_port_active(host, port);
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(ERRQ_GLOBAL, "timeout with a late lane, global");
  spec_check_undisturbed(others, counts_before, agent_before, "timeout with a late lane");
endtask

task automatic test_lag_stop_timeout();
  /*verilator no_inline_task*/
  lag_timeout_case(0);
endtask

task automatic test_lag_stop_timeout_x4();
  /*verilator no_inline_task*/
  lag_timeout_case(1);
endtask

// ---------------------------------------------------------------------------
// Retrain from ACTIVE

// Poll PORT_STATUS back to back until FAILED or until a cycle, and keep the
// last ACTIVE, the first other state and what it read, and the first FAILED
task automatic lag_poll(int host, longint last_cycle, output longint last_active, output longint first_other,
                        output int other_state, output longint first_failed);
  link_port_t port;
  longint sampled;
  last_active = -1;
  first_other = -1;
  other_state = -1;
  first_failed = -1;
  do begin
    stop_read_state(host, port, sampled);
    if (port.state == STOP_STATE_ACTIVE) begin
      last_active = sampled;
    end else if (first_other < 0) begin
      first_other = sampled;
      other_state = port.state;
    end
    if (port.state == STOP_STATE_FAILED) begin
      first_failed = sampled;
      return;
    end
  end while (cycle <= last_cycle);
endtask

// Cause a retrain and place a flit behind the cause. On the error bucket
// (one IDLE flit with its payload broken) or a CRC1 run (four IDLE flits
// with their headers broken), the flit comes a number of flits after the
// last broken one, with gaps before its last word. On silence, it is the
// next flit after that many gap cycles at a flit boundary. The flit is a
// malformed one when asked, or else an IDLE flit. trigger_pin is the last
// beat at the pins of the last broken flit, or of the flit before the
// silence, and last_beat that of the placed flit.
task automatic lag_retrain_trigger(int host, int trigger, int flits_after, int gaps, bit malformed, int poll_phase,
                                   output longint trigger_pin, output longint last_beat, output longint last_active,
                                   output longint first_other, output int other_state, output longint first_failed);
  int sent_before = `JPM_LAG_GET(host, malformed_sent);
  if (trigger == STOP_TRIGGER_SILENCE) begin
    stop_wait_tx_word(host, 1);
    stop_wait_tx_word(host, 0);
    trigger_pin = `JPM_LAG_GET(host, tx_flit_pin) + lag_flit_words - 1;
    if (malformed) `JPM_LAG_DO(host, inject_malformed(LAG_STOP_MALFORMED_OPCODE_15))
    `JPM_LAG_DO(host, pause(gaps))
    last_beat = trigger_pin + gaps + lag_flit_words;
  end else begin
    int count = trigger == STOP_TRIGGER_BUCKET ? 1 : TB_CRC1_FAIL_RETRAIN;
    int breaks_before = `JPM_LAG_GET(host, idle_breaks);
    `JPM_LAG_DO(host, break_idle(count, trigger == STOP_TRIGGER_CRC1_RUN))
    do @(negedge clk); while (`JPM_LAG_GET(host, idle_breaks) < breaks_before + count);
    trigger_pin = `JPM_LAG_GET(host, idle_break_pin);

    // On to the chosen flit, one flit boundary at a time
    for (int n = 1; n <= flits_after; n++) begin
      if (n == flits_after && malformed) `JPM_LAG_DO(host, inject_malformed(LAG_STOP_MALFORMED_OPCODE_15))
      stop_wait_tx_word(host, 0);
      stop_wait_tx_word(host, 1);
    end
    if (`JPM_LAG_GET(host, tx_word) != 1)
      fail($sformatf("host %0d: no flit %0d flits after the last broken IDLE flit", host, flits_after));
    if (malformed && `JPM_LAG_GET(host, malformed_sent) != sent_before + 1)
      fail($sformatf("host %0d: the flit %0d flits after the last broken IDLE flit is not the malformed one", host,
                     flits_after));
    if (gaps > 0) begin
      stop_wait_tx_word(host, lag_flit_words - 1);
      `JPM_LAG_DO(host, pause(gaps))
    end
    last_beat = trigger_pin + flits_after * lag_flit_words + gaps;
  end
  repeat (poll_phase) @(negedge clk);
  lag_poll(host, last_beat + TB_FAIL_STOP_LIMIT + STOP_POLL_SLACK, last_active, first_other, other_state,
           first_failed);
endtask

// Find the first cycle that reads RETRAIN with an IDLE flit in place of the
// malformed one, as a range from the last ACTIVE read to the first RETRAIN
// read over polls on every bus phase, relative to trigger_pin. A flit that
// starts to arrive before the silence runs out leaves the port ACTIVE.
task automatic lag_retrain_calibrate(int host, int trigger, int flits_after, int gaps, output bit retrained,
                                     output longint active_after, output longint retrain_after);
  string name = $sformatf("%s calibration, flit %0d on with %0d gaps", stop_trigger_name(trigger), flits_after, gaps);
  int retrains = 0;
  active_after = -1000;
  retrain_after = 1000000;
  for (int phase = 0; phase < STOP_CALIBRATIONS; phase++) begin
    longint trigger_pin;
    longint last_beat;
    longint last_active;
    longint first_other;
    longint first_failed;
    int other_state;
    string label = $sformatf("%s, phase %0d", name, phase);
    lag_retrain_trigger(host, trigger, flits_after, gaps, 0, phase, trigger_pin, last_beat, last_active, first_other,
                        other_state, first_failed);
    if (first_failed >= 0) fail($sformatf("%s: port %0d FAILED in cycle %0d", label, host, first_failed));
    if (first_other < 0) continue;
    if (other_state != LAG_STATE_RETRAIN)
      fail($sformatf("%s: port %0d first read state %0d after ACTIVE in cycle %0d, expected RETRAIN", label, host,
                     other_state, first_other));
    retrains++;
    if (last_active >= 0 && last_active - trigger_pin > active_after) active_after = last_active - trigger_pin;
    if (first_other - trigger_pin < retrain_after) retrain_after = first_other - trigger_pin;
    stop_back_after_retrain(host, label);
  end
  spec_clear_all_records();
  retrained = retrains > 0;
  if (retrains != 0 && retrains != STOP_CALIBRATIONS)
    fail($sformatf("%s: port %0d retrained in %0d of %0d polls", name, host, retrains, STOP_CALIBRATIONS));
  if (!retrained && trigger != STOP_TRIGGER_SILENCE) fail($sformatf("%s: port %0d did not retrain", name, host));
  if (!retrained) progress($sformatf("%s: port %0d stays ACTIVE", name, host));
  else progress($sformatf("%s: ACTIVE up to %0d cycles after the trigger's last beat, RETRAIN from %0d", name,
                          active_after, retrain_after));
  if (retrained && retrain_after != active_after + 1)
    progress($sformatf("%s: %0d cycles left open", name, retrain_after - active_after - 1));
endtask

// One malformed flit placed as the calibration's IDLE flit was. Up to R + 2
// it must fail-stop the port within 64 cycles, and later it is dropped and
// its replay fail-stops the port once the link is back. Without a retrain
// the flit is taken in ACTIVE and must fail-stop the port.
task automatic lag_retrain_point(int host, int trigger, int flits_after, int gaps, bit retrained,
                                 longint active_after, longint retrain_after, output longint offset,
                                 output string outcome);
  longint trigger_pin;
  longint last_beat;
  longint last_active;
  longint first_other;
  longint first_failed;
  longint header_pin;
  longint seen_beat;
  longint must_fail_by = retrained ? active_after + 1 + LAG_STOP_BOUND : 1000000;
  longint must_drop_from = retrained ? retrain_after + LAG_STOP_BOUND + 1 : 1000000;
  int other_state;
  bit [31:0] stops_before;
  string lanes;
  string label = $sformatf("%s, flit %0d on with %0d gaps", stop_trigger_name(trigger), flits_after, gaps);
  outcome = "none";
  offset = 0;
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
  lag_forget_flits();
  lag_retrain_trigger(host, trigger, flits_after, gaps, 1, gaps % STOP_CALIBRATIONS, trigger_pin, last_beat,
                      last_active, first_other, other_state, first_failed);
  if (!lag_data_flit(trigger_pin - lag_flit_words, header_pin, seen_beat, lanes) || seen_beat != last_beat) begin
    fail($sformatf("%s: the malformed flit's last beat was whole at the pins in cycle %0d (lane:cycle%s), not %0d",
                   label, seen_beat, lanes, last_beat));
    return;
  end
  offset = last_beat - trigger_pin - retrain_after;
  progress($sformatf("%s: trigger's last beat in cycle %0d, %s; malformed flit's last beat whole by lane (lane:cycle)%s, so L = %0d%s; first other state %0d read in cycle %0d, FAILED first read in cycle %0d; %s",
                     label, trigger_pin, retrained ? $sformatf("R = %0d", trigger_pin + retrain_after) : "no retrain",
                     lanes, last_beat, retrained ? $sformatf(" = R%s%0d", offset < 0 ? "" : "+", offset) : "",
                     other_state, first_other, first_failed,
                     last_beat - trigger_pin <= must_fail_by ? "must fail-stop" :
                     last_beat - trigger_pin >= must_drop_from ? "must be dropped" : "calibration open, either"));
  if (last_beat - trigger_pin <= must_fail_by && (first_failed < 0 || first_failed > last_beat + TB_FAIL_STOP_LIMIT))
    fail($sformatf("%s: port %0d not FAILED within %0d cycles of L = %0d, %s, with lane 8 at %0d UI and lanes 0 to 7 at %0d UI at most",
                   label, host, TB_FAIL_STOP_LIMIT, last_beat,
                   retrained ? $sformatf("at most %0d cycles after R = %0d", LAG_STOP_BOUND, trigger_pin + retrain_after) :
                               "which arrived while the port was ACTIVE",
                   lag_delay[TB_SPARE_LANE], lag_latest_in_use()));
  if (last_beat - trigger_pin >= must_drop_from && first_failed >= 0)
    fail($sformatf("%s: port %0d FAILED in cycle %0d on a malformed flit whose last beat L = %0d came after R + %0d = %0d, which must be dropped",
                   label, host, first_failed, last_beat, LAG_STOP_BOUND, trigger_pin + retrain_after + LAG_STOP_BOUND));
  if (first_failed >= 0) begin
    outcome = "FAILED";
    stop_expect_stop(host, LINK_REASON_MALFORMED, stops_before, label);
  end else begin
    longint seen;
    outcome = "dropped";
    gap_wait_failed(host, STOP_REPLAY_STOP, seen);
    if (seen >= 0) begin
      progress($sformatf("%s: the replayed flit fail-stopped port %0d in cycle %0d", label, host, seen));
      stop_expect_stop(host, LINK_REASON_MALFORMED, stops_before, {label, ", replayed in the next attempt"});
    end
  end
  stop_recover(host);
  spec_clear_all_records();
endtask

// Sweep the last beat of a malformed flit a cycle at a time from R - 2 to
// R + 3 behind one cause of a retrain, each placement with its own
// calibration. Behind a broken flit the sweep starts with the last flit that
// ends by R - 2 and adds gaps before its last word. Behind a silence it adds
// gap cycles to the silence.
task automatic lag_retrain_sweep(int host, int trigger, output string outcomes);
  string name = stop_trigger_name(trigger);
  longint active_after;
  longint retrain_after;
  int flits_after = 1;
  int first_gaps;
  bit retrained;
  outcomes = "";
  stop_trigger_settings(trigger);
  if (trigger == STOP_TRIGGER_SILENCE) begin
    lag_retrain_calibrate(host, trigger, 1, STOP_SILENCE_SHORT + 200, retrained, active_after, retrain_after);
    if (!retrained) return;
    first_gaps = int'(retrain_after) + LAG_SWEEP_FIRST - lag_flit_words;
  end else begin
    lag_retrain_calibrate(host, trigger, 1, 0, retrained, active_after, retrain_after);
    if (!retrained) return;
    flits_after = (int'(retrain_after) + LAG_SWEEP_FIRST) / lag_flit_words;
    if (flits_after < 1) flits_after = 1;
    first_gaps = int'(retrain_after) + LAG_SWEEP_FIRST - flits_after * lag_flit_words;
  end
  if (first_gaps < 0) begin
    progress($sformatf("%s: the first flit behind the trigger ends %0d cycles before R, so the sweep starts there",
                       name, retrain_after - flits_after * lag_flit_words));
    first_gaps = 0;
  end

  for (int gaps = first_gaps; gaps <= first_gaps + LAG_MAX_GAPS; gaps++) begin
    longint offset;
    string outcome;
    if (trigger == STOP_TRIGGER_SILENCE || gaps != 0)
      lag_retrain_calibrate(host, trigger, flits_after, gaps, retrained, active_after, retrain_after);
    lag_retrain_point(host, trigger, flits_after, gaps, retrained, active_after, retrain_after, offset, outcome);
    if (outcome == "none") return;
    outcomes = {outcomes, retrained ? $sformatf(" R%s%0d:%s", offset < 0 ? "" : "+", offset, outcome) :
                          $sformatf(" ACTIVE:%s", outcome)};
    if (retrained && offset >= LAG_SWEEP_LAST) return;
  end
  fail($sformatf("%s: the last beat never reached R + %0d with up to %0d gaps", name, LAG_SWEEP_LAST,
                 first_gaps + LAG_MAX_GAPS));
endtask

// Expected: a retrain from ACTIVE lets the receiver go on for six cycles,
// so a malformed flit whose last beat is whole at the pins on every lane in
// use no later than the second cycle after the first cycle that reads
// RETRAIN (R) fail-stops the port within 64 cycles of it, with reason
// malformed flit and one code 11, while the spare lane 8 arrives 96 UI
// behind the earliest lane in use. A later flit is dropped, and the host's
// replay of it fail-stops the port once the link is back. The retrain comes
// from the error bucket, a CRC1 run and silence in turn.
task automatic test_lag_stop_retrain();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int triggers[3] = '{STOP_TRIGGER_BUCKET, STOP_TRIGGER_CRC1_RUN, STOP_TRIGGER_SILENCE};
  lag_set_delays(host, 0);
  stop_start(host, 0);
  lag_take_lanes(host, 0);
  lag_watch_rx(host);
  apb_write(STOP_RETRAIN_THRESH, 32'(STOP_MANY_EVENTS));
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_LAG_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);

  foreach (triggers[t]) begin
    string outcomes;
    lag_retrain_sweep(host, triggers[t], outcomes);
    progress($sformatf("port %0d, %s: outcomes by L against R:%s", host, stop_trigger_name(triggers[t]), outcomes));
  end

  stop_trigger_settings(-1);
  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(ERRQ_GLOBAL, "retrain with a late lane, global");
  spec_check_undisturbed(others, counts_before, agent_before, "retrain with a late lane");
endtask

// ---------------------------------------------------------------------------
// Clear of ENABLE in the drain of a timeout in GO

// Have the host build a malformed flit whose last beat is whole at the pins
// on every lane in use in a given cycle, moving the build by up to three gap
// cycles
task automatic lag_malformed_at(int host, longint last_beat, output bit ok);
  longint build = last_beat - TB_PHY_LATENCY - (lag_flit_words - 1) - `JPM_LAG_GET(host, pin_skew_cycles());
  int sent_before = `JPM_LAG_GET(host, malformed_sent);
  ok = 0;
  forever begin
    longint ahead;
    @(negedge clk);
    ahead = build - (cycle + 1);
    if (ahead < 0) begin
      fail($sformatf("port %0d: too late to build a flit whose last beat is at the pins in cycle %0d", host,
                     last_beat));
      return;
    end
    if (`JPM_LAG_GET(host, tx_mode) != 1 || `JPM_LAG_GET(host, tx_word) != 0 || ahead > 3) continue;
    if (ahead > 0) `JPM_LAG_DO(host, pause(int'(ahead)))
    `JPM_LAG_DO(host, inject_malformed(LAG_STOP_MALFORMED_OPCODE_15))
    break;
  end
  while (`JPM_LAG_GET(host, malformed_sent) == sent_before) @(negedge clk);
  if (`JPM_LAG_GET(host, bad_flit_pin) != last_beat)
    fail($sformatf("port %0d: malformed flit's last beat at the pins in cycle %0d, not %0d", host,
                   `JPM_LAG_GET(host, bad_flit_pin), last_beat));
  else ok = 1;
endtask

// Expected: a clear of ENABLE inside the six-cycle drain of a timeout in GO
// gives the receiver six cycles from the clear, so a malformed flit whose
// last beat is whole at the pins on every lane in use no later than the
// fourth cycle after the clear's first access cycle (A) fail-stops the port
// within 64 cycles of it, while the spare lane 8 arrives 96 UI behind the
// earliest lane in use. A later flit is dropped, and once ENABLE is set
// again the host's replay of it fail-stops the port.
task automatic test_lag_stop_timeout_clear();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  longint last_go = -1;
  longint first_train = 1000000;
  // Last beat and the cycle at whose end ENABLE is cleared, from T
  int beat_at[5] = '{3, 5, 6, 7, 8};
  int clear_at[5] = '{1, 1, 1, 3, 3};
  string outcomes = "";
  lag_set_delays(host, 0);
  stop_start(host, 0);
  lag_take_lanes(host, 0);
  lag_watch_rx(host);
  apb_write(STOP_TRAIN_TIMEOUT, 32'(STOP_SHORT_TIMEOUT));
  apb_write(STOP_RETRAIN_THRESH, 32'(STOP_MANY_EVENTS));
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_LAG_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);

  // Find T after the enabling write, polling on a different bus phase each time
  for (int phase = 0; phase < STOP_CALIBRATIONS; phase++) begin
    longint enabled;
    longint sampled;
    longint seen_go = -1;
    longint seen_train = -1;
    bit ok;
    link_port_t port;
    stop_enable_aligned(host, enabled);
    stop_stall_in_ready(host, ok);
    if (!ok) return;
    while (cycle < enabled + STOP_GO_POLL_FROM + phase) @(negedge clk);
    do begin
      stop_read_state(host, port, sampled);
      if (port.state == STOP_STATE_TRAIN_READ && seen_train < 0) seen_train = sampled - enabled;
      if (port.state != STOP_STATE_TRAIN_READ && seen_train < 0) seen_go = sampled - enabled;
    end while (cycle < enabled + STOP_GO_POLL_TO);
    progress($sformatf("calibration %0d: enabled in cycle %0d, last other state read %0d after it, TRAIN first read %0d after it",
                       phase, enabled, seen_go, seen_train));
    if (`JPM_LAG_GET(host, tx_mode) != 1)
      fail($sformatf("calibration %0d: host %0d sent no GO, so the port did not wait in GO", phase, host));
    if (seen_go > last_go) last_go = seen_go;
    if (seen_train >= 0 && seen_train < first_train) first_train = seen_train;
    stop_go_round_end(host, 0, $sformatf("calibration %0d", phase));
  end
  progress($sformatf("port %0d reads TRAIN from %0d cycles after the enabling write, other up to %0d", host,
                     first_train, last_go));
  if (first_train >= 1000000 || first_train != last_go + 1) begin
    fail($sformatf("port %0d: the timeout in GO does not repeat at one cycle after the enabling write", host));
    return;
  end

  foreach (beat_at[k]) begin
    longint enabled;
    longint last_beat;
    longint target;
    longint last_active;
    longint first_other;
    longint first_failed;
    longint header_pin;
    longint seen_beat;
    bit [31:0] stops_before;
    bit required;
    bit ok;
    string lanes;
    link_port_t port;
    string label = $sformatf("clear at the end of T+%0d, last beat at T+%0d", clear_at[k], beat_at[k]);
    string outcome;
    spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
    stop_enable_aligned(host, enabled);
    stop_stall_in_ready(host, ok);
    if (!ok) return;
    lag_forget_flits();
    last_beat = enabled + first_train + beat_at[k];
    target = enabled + first_train + clear_at[k];
    lag_malformed_at(host, last_beat, ok);
    if (!ok) return;
    while (cycle < target - 2) @(negedge clk);
    stop_watch_ctrl(host, 1);
    @(posedge clk);
    apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
    if (stop_write_cycle.size() == 0 || stop_write_cycle[0] != target)
      fail($sformatf("%s: the write did not take effect at the end of cycle %0d", label, target));
    stop_poll(host, last_beat + TB_FAIL_STOP_LIMIT + STOP_POLL_SLACK, last_active, first_other, first_failed, port);
    if (!lag_data_flit(enabled, header_pin, seen_beat, lanes) || seen_beat != last_beat) begin
      fail($sformatf("%s: the malformed flit's last beat was whole at the pins in cycle %0d (lane:cycle%s), not %0d",
                     label, seen_beat, lanes, last_beat));
      return;
    end
    required = last_beat <= target + LAG_CLEAR_BOUND;
    progress($sformatf("%s: T = %0d, A = %0d; last beat whole by lane (lane:cycle)%s, so L = %0d = A+%0d; state %0d reason %0d, FAILED first read in cycle %0d; %s",
                       label, enabled + first_train, target, lanes, last_beat, last_beat - target, port.state,
                       port.reason, first_failed, required ? "must fail-stop" : "must be dropped"));
    if (required && (first_failed < 0 || first_failed > last_beat + TB_FAIL_STOP_LIMIT))
      fail($sformatf("%s: port %0d reads state %0d, expected FAILED within %0d cycles of L = %0d, at most %0d cycles after A = %0d, with lane 8 at %0d UI and lanes 0 to 7 at %0d UI at most",
                     label, host, port.state, TB_FAIL_STOP_LIMIT, last_beat, LAG_CLEAR_BOUND, target,
                     lag_delay[TB_SPARE_LANE], lag_latest_in_use()));
    if (!required && first_failed >= 0)
      fail($sformatf("%s: port %0d FAILED in cycle %0d on a malformed flit whose last beat L = %0d came after A + %0d = %0d, which must be dropped",
                     label, host, first_failed, last_beat, LAG_CLEAR_BOUND, target + LAG_CLEAR_BOUND));
    if (first_failed >= 0) begin
      outcome = "FAILED";
      stop_expect_stop(host, LINK_REASON_MALFORMED, stops_before, label);
      stop_go_round_end(host, 1, label);
    end else begin
      longint seen;
      outcome = $sformatf("state %0d", port.state);
      if (port.state != GAP_STATE_DISABLED)
        fail($sformatf("%s: port %0d reads state %0d after the clear, expected DISABLED", label, host, port.state));
      apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
      `JPM_LAG_DO(host, stall_block(0))
      `JPM_LAG_DO(host, retrain("the port's attempt timed out in GO"))
      gap_wait_failed(host, STOP_REPLAY_STOP, seen);
      if (seen >= 0) begin
        progress($sformatf("%s: the replayed flit fail-stopped port %0d in cycle %0d", label, host, seen));
        stop_expect_stop(host, LINK_REASON_MALFORMED, stops_before, {label, ", replayed in the next attempt"});
      end
      stop_recover(host);
      spec_clear_all_records();
    end
    outcomes = {outcomes, $sformatf(" A+%0d:%s", last_beat - target, outcome)};
  end
  progress($sformatf("port %0d outcomes by L against A:%s", host, outcomes));

  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(ERRQ_GLOBAL, "timeout and clear with a late lane, global");
  spec_check_undisturbed(others, counts_before, agent_before, "timeout and clear with a late lane");
endtask

task automatic run_lag_stop_test(string name, output bit handled);
  handled = 1;
  case (name)
    "lag_stop_timeout": test_lag_stop_timeout();
    "lag_stop_timeout_x4": test_lag_stop_timeout_x4();
    "lag_stop_retrain": test_lag_stop_retrain();
    "lag_stop_timeout_clear": test_lag_stop_timeout_clear();
    default: handled = 0;
  endcase
endtask

`undef JPM_LAG_DO
`undef JPM_LAG_GET
