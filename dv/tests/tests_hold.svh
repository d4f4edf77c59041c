// Transmit PHY held not ready while a port stops

// Registers and settings
localparam bit [11:0] HOLD_RETRAIN_THRESH = 12'h060;
localparam bit [11:0] HOLD_PORT_ATTEMPTS = 12'h00C;
localparam int HOLD_DEFAULT_TRAIN_TIMEOUT = 16384;
localparam int HOLD_DEFAULT_RETRAIN_LEAK = 1048576;
localparam int HOLD_DEFAULT_RETRAIN_THRESH = 4;
localparam int HOLD_SHORT_TRAIN_TIMEOUT = 4096;
localparam int HOLD_ROOMY_RETRAIN_THRESH = 16;

// Port states, reasons and record codes
localparam int HOLD_STATE_GO = 5;
localparam int HOLD_STATE_DISABLED = 9;
localparam int HOLD_REASON_RETRAIN_BUCKET = 2;
localparam int HOLD_CODE_LANES = 12;
localparam int HOLD_CAUSE_CRC1_RUN = 2;
localparam int HOLD_MALFORMED_KIND = 0;

// Timing of the reported case, in cycles after the PHY-ready falls
localparam int HOLD_DISABLE_AT = 20;
localparam int HOLD_READY_EARLY_AT = 220;
localparam int HOLD_ENABLE_AT = 420;
localparam int HOLD_READY_AT = 720;
localparam int HOLD_RESTART_READY = 300;
localparam int HOLD_FAILED_CYCLES = 300;

// A stopped port sends nothing from the second cycle after the write
localparam int HOLD_STOP_SLACK = 2;

// The PHY-ready stays low until the test raises it
localparam int HOLD_FOREVER = 1 << 30;

// A port that trains sends its first marker within the latency the GO
// timeout tests allow, 64 cycles
localparam int HOLD_FIRST_LIMIT = 64;

// Both sides train when the PHY is ready again. The specification sizes a
// bring-up as one TRAIN period of 64 blocks for a partner that runs behind,
// the TRAIN period itself, and the round trips of the control words, three
// of them and one more for the GO blocks, each through 40 cycles of cable
// and a block of 16 words in each direction.
localparam int HOLD_TRAIN_PERIOD = 64 * TB_BLOCK_WORDS;
localparam int HOLD_ROUND_TRIP = 2 * (TB_PHY_LATENCY + TB_BLOCK_WORDS);
localparam int HOLD_UP_LIMIT = 2 * HOLD_TRAIN_PERIOD + 4 * HOLD_ROUND_TRIP;

localparam int HOLD_BURST = 24;
localparam int HOLD_AIM_LIMIT = 5000;
localparam int HOLD_LEAVE_LIMIT = 2000;
localparam int HOLD_X4_LOW_LANE = 5;
localparam int HOLD_X4_HIGH_LANE = 6;

`define JPM_HOLD_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_HOLD_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

// Flit phase on the header lane, from the GO block on
bit hold_in_flits = 0;
int hold_flit_word = 0;
int hold_block_pos = -1;
bit hold_go_block = 0;
bit [1:0] hold_flit_kind = '0;
longint hold_go_end = -1;
longint hold_flits_seen = 0;
int hold_header_faults = 0;

// Aim and state of the hold
int hold_aim = -1;
bit hold_aim_data = 0;
bit hold_held = 0;
longint hold_start = -1;
int hold_held_word = -1;
bit [1:0] hold_held_kind = '0;
longint hold_ready_cycle = -1;

// Cycles from a point on that showed a valid lane, with the lanes and the PHY-ready
bit hold_quiet_on = 0;
longint hold_quiet_from = 0;
longint hold_quiet_seen[$];
bit [TB_LANES-1:0] hold_quiet_lanes[$];
bit hold_quiet_ready[$];

// First word taken on each lane after a point, and words on the header lane
bit hold_first_on = 0;
longint hold_first_from = 0;
bit [TB_LANES-1:0] hold_first_seen = '0;
bit [TB_LANES-1:0] hold_first_marker = '0;
longint hold_first_at = -1;
bit [63:0] hold_first_word[TB_LANES];
int hold_words_after = 0;

// Last completed write to the port's PORT_CTRL
longint hold_ctrl_cycle = -1;
bit [31:0] hold_ctrl_value = '0;

// Worst bring-up after the PHY is ready again, over the cases of a test that came back
longint hold_worst_up = 0;
int hold_up_cases = 0;

// Settings of the running test, which a revive puts back
int hold_train_timeout = HOLD_DEFAULT_TRAIN_TIMEOUT;
int hold_retrain_thresh = HOLD_DEFAULT_RETRAIN_THRESH;

function automatic int hold_header_lane(int host);
  return tb_phys_lane(`JPM_HOLD_GET(host, width) == 8 ? 0 : 4 * `JPM_HOLD_GET(host, half),
                      `JPM_HOLD_GET(host, skip_lane));
endfunction

function automatic int hold_flit_words(int host);
  return `JPM_HOLD_GET(host, width) == 8 ? TB_FLIT_BEATS : 2 * TB_FLIT_BEATS;
endfunction

function automatic void hold_check_quiet(int host);
  if (!hold_quiet_on || cycle < hold_quiet_from || tx_valid[host] === '0) return;
  hold_quiet_seen.push_back(cycle);
  hold_quiet_lanes.push_back(tx_valid[host]);
  hold_quiet_ready.push_back(tx_phy_ready[host]);
endfunction

function automatic void hold_note_first(int host, bit ready, int lane);
  if (!hold_first_on || cycle < hold_first_from || !ready) return;
  if (tx_valid[host][lane] === 1'b1) hold_words_after++;
  for (int l = 0; l < TB_LANES; l++) begin
    if (hold_first_seen[l] || tx_valid[host][l] !== 1'b1) continue;
    hold_first_seen[l] = 1'b1;
    hold_first_word[l] = tx_data[host][l];
    hold_first_marker[l] = tx_data[host][l] === TB_MARKER;
    if (hold_first_at < 0) hold_first_at = cycle;
  end
endfunction

// Follow the port's transmit pins at every falling edge. A word counts as
// sent when its lane is valid and the PHY-ready is high. The flit phase runs
// from the end of each GO block, and every header must pass CRC1, so a phase
// that slips shows up as header faults.
task automatic hold_watch(int host);
  fork
    forever begin
      bit ready;
      int lane;
      int taken;
      bit [63:0] word;
      @(negedge clk);
      ready = tx_phy_ready[host] === 1'b1;
      lane = hold_header_lane(host);
      taken = -1;

      // The flit that a hold of word 0 holds shows its header at the pins
      if (hold_held && cycle == hold_start && hold_held_word == 0 && tx_valid[host][lane] === 1'b1)
        hold_held_kind = tx_data[host][lane][1:0];
      hold_check_quiet(host);
      hold_note_first(host, ready, lane);
      if (psel && penable && pready && pwrite && paddr == link_reg(host, LINK_PORT_CTRL)) begin
        hold_ctrl_cycle = cycle;
        hold_ctrl_value = pwdata;
      end
      if (!ready || tx_valid[host][lane] !== 1'b1) continue;

      // Training blocks, then flits after a GO block
      word = tx_data[host][lane];
      if (word === TB_MARKER) begin
        hold_block_pos = 0;
        hold_in_flits = 0;
      end else if (hold_block_pos >= 0) begin
        hold_block_pos++;
        if (hold_block_pos == 1) hold_go_block = tb_ctrl_valid(word, lane) && word[6:4] == TB_TS_GO;
        if (hold_block_pos == TB_BLOCK_WORDS - 1) begin
          hold_block_pos = -1;
          if (hold_go_block) begin
            hold_in_flits = 1;
            hold_flit_word = 0;
            hold_go_end = cycle;
          end
        end
      end else if (hold_in_flits) begin
        if (hold_flit_word == 0) begin
          hold_flits_seen++;
          hold_flit_kind = word[1:0];
          if (tb_crc16(word[47:0]) != word[63:48]) begin
            hold_header_faults++;
            if (hold_header_faults <= 4)
              fail($sformatf("port %0d: flit header %h in cycle %0d fails CRC1, the flit phase is lost", host, word,
                             cycle));
          end
        end
        taken = hold_flit_word;
        hold_flit_word = (hold_flit_word + 1) % hold_flit_words(host);
      end

      // Drop the PHY-ready from the next cycle, once the aimed word has gone
      if (hold_aim >= 0 && taken == hold_aim && (!hold_aim_data || hold_flit_kind == TB_FLIT_DATA)) begin
        `JPM_HOLD_DO(host, stall_block(HOLD_FOREVER))
        hold_held = 1;
        hold_start = cycle + 1;
        hold_held_word = (hold_aim + 1) % hold_flit_words(host);
        hold_held_kind = hold_flit_kind;
        hold_ready_cycle = -1;
        hold_aim = -1;
      end
    end
  join_none
endtask

function automatic string hold_word_name(int host, int word);
  if (word == 0) return "word 0 (the first)";
  if (word == hold_flit_words(host) - 1) return $sformatf("word %0d (the last)", word);
  return $sformatf("word %0d", word);
endfunction

// Hold the PHY-ready low while the port holds a word of a flit. The word
// before it must have gone, from a DATA flit when data_only is set.
task automatic hold_arm(int host, int held_word, bit data_only, string label, output bit ok);
  longint start = cycle;
  ok = 0;
  hold_aim_data = data_only;
  hold_aim = (held_word + hold_flit_words(host) - 1) % hold_flit_words(host);
  while (hold_aim >= 0 && cycle - start < HOLD_AIM_LIMIT) @(posedge clk);
  if (hold_aim >= 0) begin
    hold_aim = -1;
    fail($sformatf("%s: no %sflit at port %0d's pins in %0d cycles to hold", label, data_only ? "DATA " : "", host,
                   HOLD_AIM_LIMIT));
    return;
  end
  while (cycle <= hold_start) @(negedge clk);
  @(posedge clk);
  progress($sformatf("%s: PHY-ready of port %0d low from cycle %0d, while the port holds %s of %s flit", label,
                     host, hold_start, hold_word_name(host, hold_held_word),
                     hold_held_kind == TB_FLIT_DATA ? "a DATA" : "an IDLE"));
  ok = 1;
endtask

// Raise the PHY-ready from the next cycle on
task automatic hold_release(int host);
  @(negedge clk);
  `JPM_HOLD_DO(host, stall_block(0))
  do @(negedge clk); while (tx_phy_ready[host] !== 1'b1);
  hold_ready_cycle = cycle;
  hold_held = 0;
  progress($sformatf("port %0d: PHY-ready high again from cycle %0d", host, hold_ready_cycle));
endtask

task automatic hold_quiet_start(longint from);
  hold_quiet_from = from;
  hold_quiet_seen.delete();
  hold_quiet_lanes.delete();
  hold_quiet_ready.delete();
  hold_quiet_on = 1;
endtask

// No lane may have been valid from the start of the window to cycle last_cycle
task automatic hold_quiet_end(int host, longint last_cycle, string label, string what);
  int count = 0;
  int first = -1;
  hold_quiet_on = 0;
  foreach (hold_quiet_seen[n]) begin
    if (hold_quiet_seen[n] > last_cycle) break;
    if (first < 0) first = n;
    count++;
  end
  if (count != 0)
    fail($sformatf("%s: port %0d drove o_tx_valid in %0d cycles %s, first in cycle %0d on lanes %b with the PHY-ready %0d",
                   label, host, count, what, hold_quiet_seen[first], hold_quiet_lanes[first],
                   hold_quiet_ready[first]));
  else
    progress($sformatf("%s: port %0d drove no valid lane from cycle %0d to %0d, %s", label, host, hold_quiet_from,
                       last_cycle, what));
endtask

task automatic hold_first_start(longint from);
  hold_first_from = from;
  hold_first_seen = '0;
  hold_first_marker = '0;
  hold_first_at = -1;
  hold_words_after = 0;
  hold_first_on = 1;
endtask

// The next attempt starts with a training block, so the first word that
// leaves each lane after the stop is a marker
task automatic hold_expect_blocks(int host, longint from, string label, output bit ok);
  ok = 0;
  while (hold_first_seen != '1 && cycle <= from + HOLD_FIRST_LIMIT) @(posedge clk);
  repeat (2) @(posedge clk);
  hold_first_on = 0;
  if (hold_first_seen != '1) begin
    fail($sformatf("%s: port %0d sent %0d words on its header lane in the %0d cycles from cycle %0d, and none on lanes %b, where training blocks were due",
                   label, host, hold_words_after, cycle - from, from, ~hold_first_seen));
    return;
  end
  for (int lane = 0; lane < TB_LANES; lane++) begin
    if (!hold_first_marker[lane]) begin
      fail($sformatf("%s: the first word port %0d sent on lane %0d after the stop is %h, not a marker", label, host,
                     lane, hold_first_word[lane]));
      return;
    end
  end
  progress($sformatf("%s: port %0d sends a marker on every lane in cycle %0d, %0d cycles after cycle %0d", label, host,
                     hold_first_at, hold_first_at - from, from));
  ok = 1;
endtask

task automatic hold_write_ctrl(int host, bit [31:0] value, string label, output longint done);
  apb_write(link_reg(host, LINK_PORT_CTRL), value);
  done = hold_ctrl_cycle;
  if (hold_ctrl_value != value) fail($sformatf("%s: the last PORT_CTRL write seen carries %h", label, hold_ctrl_value));
endtask

task automatic hold_wait_until(longint target);
  while (cycle < target) @(posedge clk);
endtask

// Requests on the host's two extents, so that the held flit carries
// responses. A fail-stop may or may not write what is in flight, so a burst
// that meets one carries reads only.
task automatic hold_burst(int host, bit reads_only);
  for (int n = 0; n < HOLD_BURST; n++) begin
    int pick = reads_only ? 0 : $urandom_range(99);
    tb_req_op_e op = pick < 50 ? TB_RD : (pick < 75 ? TB_WR_FULL : TB_WR_PART);
    send_one(host, op, model.host_line($urandom_range(1), $urandom_range(LINES_PER_EXTENT - 1)));
  end
endtask

// The link comes back from cycle from, with the bound of a bring-up
task automatic hold_link_back(int host, longint from, string label, output bit ok);
  link_port_t port;
  ok = 0;
  while (!`JPM_HOLD_GET(host, link_up) && cycle - from <= HOLD_UP_LIMIT) @(posedge clk);
  if (!`JPM_HOLD_GET(host, link_up)) begin
    link_read_port(host, port);
    fail($sformatf("%s: link of host %0d not up %0d cycles after cycle %0d (bound %0d), port %0d in state %0d, %0d words on its header lane since the stop",
                   label, host, cycle - from, from, HOLD_UP_LIMIT, host, port.state, hold_words_after));
    return;
  end
  if (cycle - from > hold_worst_up) hold_worst_up = cycle - from;
  hold_up_cases++;
  link_wait_port_active(host, port);
  if (port.state != LINK_STATE_ACTIVE) begin
    fail($sformatf("%s: port %0d in state %0d once host %0d is up", label, host, port.state, host));
    return;
  end
  progress($sformatf("%s: link up %0d cycles after cycle %0d", label, cycle - from, from));
  ok = 1;
endtask

// Attempts are checked only when attempts_low is not negative
task automatic hold_expect_counts(int host, bit [31:0] start_counts[3], int attempts_low, int attempts_high,
                                  int retrains, int stops, string label);
  bit [31:0] after[3];
  int attempts;
  bit attempts_bad;
  spec_port_counts(host, after);
  attempts = int'(after[0] - start_counts[0]);
  attempts_bad = attempts_low >= 0 && (attempts < attempts_low || attempts > attempts_high);
  progress($sformatf("%s: port %0d attempts, retrains and fail-stops moved by %0d %0d %0d", label, host, attempts,
                     after[1] - start_counts[1], after[2] - start_counts[2]));
  if (attempts_bad || after[1] - start_counts[1] != 32'(retrains) || after[2] - start_counts[2] != 32'(stops))
    fail($sformatf("%s: port %0d attempts, retrains and fail-stops moved by %0d %0d %0d, expected %0d to %0d, %0d, %0d",
                   label, host, attempts, after[1] - start_counts[1], after[2] - start_counts[2], attempts_low,
                   attempts_high, retrains, stops));
endtask

// Read PORT_STATUS back to back until a state, and give the cycle of the read
task automatic hold_poll_state(int host, int state, longint max_cycles, output longint seen, output link_port_t port);
  longint start = cycle;
  seen = -1;
  do begin
    link_read_port(host, port);
    if (port.state == state) begin
      seen = cycle;
      return;
    end
  end while (cycle - start <= max_cycles);
endtask

// A port that did not come back is stopped and started again with the PHY
// ready. If that attempt times out too, the timeout fail-stops it and it is
// restarted, so that the remaining cases still run.
task automatic hold_revive(int host, string label, output bit ok);
  link_port_t port;
  longint start;
  longint accepted;
  longint waited;
  ok = 0;
  hold_quiet_on = 0;
  hold_first_on = 0;
  if (hold_held) hold_release(host);
  link_read_port(host, port);
  progress($sformatf("%s: port %0d in state %0d stays down, so it is stopped and started again with the PHY ready",
                     label, host, port.state));
  if (port.state != LINK_STATE_FAILED) begin
    apb_write(HOLD_RETRAIN_THRESH, 32'd0);
    apb_write(SPEC_TRAIN_TIMEOUT, 32'(HOLD_SHORT_TRAIN_TIMEOUT));
    apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
    repeat (16) @(posedge clk);
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
    start = cycle;
    do begin
      repeat (16) @(posedge clk);
      link_read_port(host, port);
    end while (!(`JPM_HOLD_GET(host, link_up) && port.state == LINK_STATE_ACTIVE) &&
               port.state != LINK_STATE_FAILED && cycle - start <= 3 * (HOLD_SHORT_TRAIN_TIMEOUT + 1));
    apb_write(HOLD_RETRAIN_THRESH, 32'(hold_retrain_thresh));
    apb_write(SPEC_TRAIN_TIMEOUT, 32'(hold_train_timeout));
    if (port.state == LINK_STATE_ACTIVE) begin
      progress($sformatf("%s: port %0d back after %0d cycles, session %0d", label, host, cycle - start,
                         port.session));
      wait_host_idle(host, 40000);
      clear_records(host);
      ok = 1;
      return;
    end
    if (port.state != LINK_STATE_FAILED) begin
      fail($sformatf("%s: port %0d in state %0d after a stop and a timed-out attempt, the test stops here", label,
                     host, port.state));
      return;
    end
  end
  `JPM_HOLD_DO(host, flush_requests())
  model.abandon_host(host);
  spec_restart_silent(host, 100000, accepted);
  if (accepted < 0) return;
  link_wait_up(host, LINK_UP_CYCLES, waited);
  if (!`JPM_HOLD_GET(host, link_up)) return;
  link_wait_port_active(host, port);
  spec_host_traffic(host, 40);
  clear_records(host);
  progress($sformatf("%s: port %0d back after the restart, with a new session", label, host));
  ok = 1;
endtask

// Bring every link up and take a session on each port, then start the other hosts' traffic
task automatic hold_begin(int host, output bit [31:0] counts_before[HOSTS][3], output int agent_before[HOSTS]);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  hold_watch(host);
  gap_start(4'b1111);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_HOLD_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);
  progress($sformatf("port %0d is the held port, hosts %b run traffic", host, others));
endtask

// Every request answered once, and the bring-up of the cases that came back
task automatic hold_end(int host, string label);
  link_stop_traffic();
  drain_and_check();
  spec_expect_no_records(ERRQ_GLOBAL, {label, ", global"});
  if (hold_header_faults != 0) fail($sformatf("%s: %0d flit headers failed CRC1 at the pins", label, hold_header_faults));
  progress($sformatf("%s: %0d flits followed at port %0d's pins, %0d cases came back", label, hold_flits_seen, host,
                     hold_up_cases));
  if (hold_up_cases == 0) fail($sformatf("%s: no case brought the link back, so no bring-up was measured", label));
  else measure({label, "_link_back"}, real'(hold_worst_up), "cycles", $sformatf("<= %0d", HOLD_UP_LIMIT));
endtask

// ---------------------------------------------------------------------------
// ENABLE cleared while the PHY holds a flit word

// The reported case: the PHY-ready falls while the port holds a flit word,
// ENABLE is cleared 20 cycles later and set again at 420, and the PHY is
// ready again at 720, or at 220 inside the DISABLED period when early is set
task automatic hold_disable_case(int host, int held_word, bit early, bit [8:0] dead, string label,
                                 output bit alive);
  bit [31:0] counts_start[3];
  spec_record_t expected[$];
  link_port_t port;
  longint stopped;
  longint enabled;
  longint from;
  bit ok;
  alive = 1;
  spec_port_counts(host, counts_start);
  hold_burst(host, 0);
  hold_arm(host, held_word, 1, label, ok);
  if (!ok) return;

  // Stop the port 20 cycles into the hold
  hold_wait_until(hold_start + HOLD_DISABLE_AT);
  hold_write_ctrl(host, 32'd0, label, stopped);
  hold_quiet_start(stopped + HOLD_STOP_SLACK);
  hold_first_start(stopped + HOLD_STOP_SLACK);
  link_read_port(host, port);
  progress($sformatf("%s: ENABLE cleared by the write that completes in cycle %0d, port state %0d session %0d", label,
                     stopped, port.state, port.session));
  if (port.state != HOLD_STATE_DISABLED || !port.session)
    fail($sformatf("%s: port %0d in state %0d session %0d once ENABLE is cleared, expected DISABLED with its session",
                   label, host, port.state, port.session));

  // The PHY may be ready inside the DISABLED period, and nothing may go out
  if (early) begin
    hold_wait_until(hold_start + HOLD_READY_EARLY_AT);
    hold_release(host);
  end

  // The partner has seen the silence and trains
  hold_wait_until(hold_start + HOLD_ENABLE_AT);
  if (`JPM_HOLD_GET(host, link_up)) fail($sformatf("%s: host %0d still counts the link up", label, host));
  hold_write_ctrl(host, LINK_CTRL_ENABLE, label, enabled);
  hold_quiet_end(host, enabled, label, early ? "while DISABLED, with the PHY ready from inside that period" :
                 "while DISABLED with the PHY held");
  progress($sformatf("%s: ENABLE set by the write that completes in cycle %0d", label, enabled));
  from = enabled + 1;
  if (!early) begin
    hold_wait_until(hold_start + HOLD_READY_AT);
    hold_release(host);
    from = hold_ready_cycle;
  end

  // Training blocks first, then the link with its session
  hold_expect_blocks(host, from, label, ok);
  hold_link_back(host, from, label, ok);
  if (!ok) begin
    hold_revive(host, label, alive);
    return;
  end
  link_read_port(host, port);
  if (!port.session) fail($sformatf("%s: port %0d lost its session", label, host));
  if (!`JPM_HOLD_GET(host, session)) fail($sformatf("%s: host %0d lost its session", label, host));
  if (dead != '0) link_check_port(host, 4, HOLD_X4_HIGH_LANE);
  wait_host_idle(host, 40000);

  // One new attempt, no event, and a lane record for each MAP with bad lanes
  hold_expect_counts(host, counts_start, 1, 1, 0, 0, label);
  if (dead != '0) expected.push_back(spec_record(HOLD_CODE_LANES, 0, 40'(dead)));
  spec_expect_records(host, expected, label);
endtask

task automatic hold_disable_run(bit [8:0] dead, string test);
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int last;
  int aims[$];
  bit early[$];
  string outcomes = "";

  if (dead != '0) begin
    progress($sformatf("host %0d: lanes %0d and %0d dead before training", host, HOLD_X4_LOW_LANE, HOLD_X4_HIGH_LANE));
    `JPM_HOLD_DO(host, set_stuck(HOLD_X4_LOW_LANE, 1))
    `JPM_HOLD_DO(host, set_stuck(HOLD_X4_HIGH_LANE, 1))
  end
  hold_begin(host, counts_before, agent_before);
  if (dead != '0) link_check_port(host, 4, HOLD_X4_HIGH_LANE);

  // The last word of a flit first, which ends its flit when it goes, then
  // words 0 to 2, with the PHY ready after the ENABLE write and then inside
  // the DISABLED period
  last = hold_flit_words(host) - 1;
  for (int pass = 0; pass < 2; pass++) begin
    aims.push_back(last);
    early.push_back(pass);
    for (int word = 0; word < 3; word++) begin
      aims.push_back(word);
      early.push_back(pass);
    end
    if (dead != '0 && pass == 0) begin
      aims.push_back(last - 2);
      early.push_back(pass);
    end
  end

  foreach (aims[n]) begin
    string label = $sformatf("case %0d, %s held, PHY ready %s", n, hold_word_name(host, aims[n]),
                             early[n] ? "while DISABLED" : "after ENABLE");
    int errors_before = errors;
    bit alive;
    hold_disable_case(host, aims[n], early[n], dead, label, alive);
    outcomes = {outcomes, $sformatf(" %0d%s:%s", aims[n], early[n] ? "e" : "", errors == errors_before ? "pass" : "fail")};
    if (!alive) break;
  end
  progress($sformatf("%s: outcomes by the held word (e for the PHY ready while DISABLED):%s", test, outcomes));
  hold_end(host, test);
  spec_expect_session(host);
  spec_check_undisturbed(others, counts_before, agent_before, test);
endtask

task automatic test_hold_disable();
  /*verilator no_inline_task*/
  hold_disable_run('0, "hold_disable");
endtask

task automatic test_hold_disable_x4();
  /*verilator no_inline_task*/
  hold_disable_run((9'h1 << HOLD_X4_LOW_LANE) | (9'h1 << HOLD_X4_HIGH_LANE), "hold_disable_x4");
endtask

// ---------------------------------------------------------------------------
// A fail-stop while the PHY holds a flit word, and a restart

// The port fail-stops on a malformed flit of the host, or on the retrain
// bucket when the partner retrains on the silence, while the PHY is held.
// It must send nothing while FAILED, with the PHY held or ready, and train
// from a block once restarted.
task automatic hold_fail_case(int host, int held_word, bit ready_in_failed, bit bucket, string label,
                              output bit alive);
  bit [31:0] counts_start[3];
  bit [31:0] stops;
  spec_record_t expected[$];
  link_port_t port;
  longint failed;
  longint restarted;
  longint accepted;
  longint from;
  int reason = bucket ? HOLD_REASON_RETRAIN_BUCKET : LINK_REASON_MALFORMED;
  bit ok;
  alive = 1;
  spec_port_counts(host, counts_start);

  // Fill the retrain bucket to its threshold
  if (bucket) begin
    apb_write(SPEC_RETRAIN_LEAK, 32'd0);
    for (int n = 1; n <= HOLD_DEFAULT_RETRAIN_THRESH; n++) begin
      longint waited;
      `JPM_HOLD_DO(host, retrain($sformatf("%s, event %0d", label, n)))
      link_wait_down(host, 2000);
      link_wait_up(host, LINK_UP_CYCLES, waited);
      link_wait_port_active(host, port);
      spec_host_traffic(host, 10);
      expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(HOLD_CAUSE_CRC1_RUN)));
    end
    progress($sformatf("%s: the retrain bucket of port %0d holds %0d events", label, host,
                       HOLD_DEFAULT_RETRAIN_THRESH));
  end

  hold_burst(host, 1);
  hold_arm(host, held_word, 1, label, ok);
  if (!ok) return;
  if (!bucket) begin
    `JPM_HOLD_DO(host, inject_malformed(HOLD_MALFORMED_KIND))
    progress($sformatf("%s: host %0d sends its next DATA flit malformed", label, host));
  end else begin
    progress($sformatf("%s: host %0d will retrain on the silence, the fifth event", label, host));
  end

  // FAILED, and nothing on the lanes from then on
  hold_poll_state(host, LINK_STATE_FAILED, 4000, failed, port);
  if (failed < 0) begin
    fail($sformatf("%s: port %0d in state %0d reason %0d, not FAILED", label, host, port.state, port.reason));
    hold_revive(host, label, alive);
    return;
  end
  hold_quiet_start(failed + HOLD_STOP_SLACK);
  hold_first_start(failed + HOLD_STOP_SLACK);
  if (!bucket) begin
    longint last_beat = `JPM_HOLD_GET(host, bad_flit_pin);
    progress($sformatf("%s: port %0d reads FAILED in cycle %0d, the malformed flit's last beat was at the pins in cycle %0d",
                       label, host, failed, last_beat));
    if (last_beat < hold_start || failed - last_beat > TB_FAIL_STOP_LIMIT + 8)
      fail($sformatf("%s: port %0d first read FAILED in cycle %0d against the malformed flit's last beat in cycle %0d",
                     label, host, failed, last_beat));
  end else begin
    progress($sformatf("%s: port %0d reads FAILED in cycle %0d, %0d cycles into the hold", label, host, failed,
                       failed - hold_start));
  end
  link_expect_failed(host, reason);
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
  if (stops != counts_start[2] + 1)
    fail($sformatf("%s: FAIL_STOPS of port %0d moved by %0d, expected 1", label, host, stops - counts_start[2]));
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(reason)));
  spec_expect_records(host, expected, label);
  if (bucket) apb_write(SPEC_RETRAIN_LEAK, 32'(HOLD_DEFAULT_RETRAIN_LEAK));
  `JPM_HOLD_DO(host, flush_requests())
  model.abandon_host(host);

  // Stay FAILED for a while, with the PHY ready if asked
  if (ready_in_failed) begin
    repeat (HOLD_FAILED_CYCLES / 2) @(posedge clk);
    hold_release(host);
  end
  repeat (HOLD_FAILED_CYCLES) @(posedge clk);

  // Restart through the registers, and raise the PHY-ready later if it is still held
  spec_restart_silent(host, 100000, accepted);
  if (accepted < 0) begin
    alive = 0;
    return;
  end
  restarted = hold_ctrl_cycle;
  hold_quiet_end(host, restarted, label, ready_in_failed ? "while FAILED, with the PHY ready for part of it" :
                 "while FAILED with the PHY held");
  from = restarted + 1;
  if (hold_held) begin
    repeat (HOLD_RESTART_READY) @(posedge clk);
    link_read_port(host, port);
    progress($sformatf("%s: port %0d in state %0d %0d cycles after the restart, the PHY still held", label, host,
                       port.state, cycle - restarted));
    if (port.state == LINK_STATE_FAILED) fail($sformatf("%s: port %0d still FAILED after its restart", label, host));
    hold_release(host);
    from = hold_ready_cycle;
  end

  // Training blocks, and a bring-up without a session
  hold_expect_blocks(host, from, label, ok);
  hold_link_back(host, from, label, ok);
  if (!ok) begin
    hold_revive(host, label, alive);
    return;
  end
  link_read_port(host, port);
  if (port.session) fail($sformatf("%s: port %0d holds a session after its restart and IDLE flits only", label, host));
  spec_host_traffic(host, 60);
  spec_expect_session(host);
  hold_expect_counts(host, counts_start, -1, -1, bucket ? HOLD_DEFAULT_RETRAIN_THRESH : 0, 1, label);
  spec_expect_no_records(host, {label, ", after the restart"});
endtask

task automatic test_hold_fail_restart();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int aims[5] = '{0, 1, 2, 1, 2};
  bit ready_in_failed[5] = '{0, 0, 0, 1, 0};
  bit bucket[5] = '{0, 0, 0, 0, 1};
  string outcomes = "";
  hold_begin(host, counts_before, agent_before);
  foreach (aims[n]) begin
    string label = $sformatf("case %0d, %s with %s held, PHY %s", n, bucket[n] ? "retrain bucket" : "malformed flit",
                             hold_word_name(host, aims[n]), ready_in_failed[n] ? "ready while FAILED" :
                             "held to the restart");
    int errors_before = errors;
    bit alive;
    hold_fail_case(host, aims[n], ready_in_failed[n], bucket[n], label, alive);
    outcomes = {outcomes, $sformatf(" %0d:%s", n, errors == errors_before ? "pass" : "fail")};
    if (!alive) break;
  end
  progress($sformatf("hold_fail_restart: outcomes by case:%s", outcomes));
  hold_end(host, "hold_fail_restart");
  spec_expect_session(host);
  spec_check_undisturbed(others, counts_before, agent_before, "hold_fail_restart");
endtask

// ---------------------------------------------------------------------------
// A retrain or a GO timeout while the PHY holds a flit word, then a stop

// The port is stopped with the PHY still held, started again, and the PHY is
// ready later. The retrain is the port's own, on the partner's training
// blocks after the partner saw the silence. The GO timeout follows a host
// retrain whose GO block is lost.
task automatic hold_timeout_case(int host, int held_word, bit go_timeout, string label, output bit alive);
  bit [31:0] counts_start[3];
  spec_record_t expected[$];
  link_port_t port;
  longint seen;
  longint stopped;
  longint enabled;
  longint from;
  bit ok;
  alive = 1;
  spec_port_counts(host, counts_start);
  hold_burst(host, 0);

  if (!go_timeout) begin
    hold_arm(host, held_word, 1, label, ok);
    if (!ok) return;

    // The partner retrains on the silence, and the port on its blocks
    seen = -1;
    while (cycle - hold_start <= HOLD_LEAVE_LIMIT) begin
      link_read_port(host, port);
      if (port.state != LINK_STATE_ACTIVE) begin
        seen = cycle;
        break;
      end
    end
    if (seen < 0) begin
      fail($sformatf("%s: port %0d still ACTIVE %0d cycles into the hold, with the partner training", label, host,
                     cycle - hold_start));
      return;
    end
    progress($sformatf("%s: port %0d leaves ACTIVE for state %0d by cycle %0d, %0d cycles into the hold", label, host,
                       port.state, seen, seen - hold_start));
    if (port.state == LINK_STATE_FAILED)
      fail($sformatf("%s: port %0d FAILED with reason %0d on a retrain", label, host, port.reason));
    expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(HOLD_CAUSE_CRC1_RUN)));
  end else begin
    longint asked = cycle;
    bit [31:0] attempts;

    // The host retrains and its GO block is lost, so the port waits in GO
    `JPM_HOLD_DO(host, corrupt_next_go())
    `JPM_HOLD_DO(host, retrain({label, ", GO block lost"}))
    while (hold_go_end < asked && cycle - asked < LINK_UP_CYCLES) @(posedge clk);
    if (hold_go_end < asked) begin
      fail($sformatf("%s: port %0d sent no GO block after the host's retrain", label, host));
      return;
    end
    progress($sformatf("%s: port %0d GO block ends at the pins in cycle %0d", label, host, hold_go_end));

    // Hold once the host takes flits, so that it sees the silence and retrains
    while (!`JPM_HOLD_GET(host, link_up) && cycle - hold_go_end < HOLD_LEAVE_LIMIT) @(posedge clk);
    if (!`JPM_HOLD_GET(host, link_up)) begin
      fail($sformatf("%s: host %0d took no flits after the port's GO block", label, host));
      return;
    end
    hold_arm(host, held_word, 0, label, ok);
    if (!ok) return;
    link_read_port(host, port);
    if (port.state != HOLD_STATE_GO)
      fail($sformatf("%s: port %0d in state %0d at the start of the hold, expected GO", label, host, port.state));

    // The attempt times out with the flit word still held
    seen = -1;
    while (cycle - hold_start <= HOLD_SHORT_TRAIN_TIMEOUT + HOLD_LEAVE_LIMIT) begin
      spec_port_reg(host, HOLD_PORT_ATTEMPTS, attempts);
      if (attempts >= counts_start[0] + 2) begin
        seen = cycle;
        break;
      end
    end
    if (seen < 0) begin
      fail($sformatf("%s: port %0d did not time out in GO (TRAIN_ATTEMPTS moved by %0d)", label, host,
                     attempts - counts_start[0]));
      return;
    end
    link_read_port(host, port);
    progress($sformatf("%s: port %0d timed out in GO by cycle %0d, %0d cycles into the hold, now in state %0d", label,
                       host, seen, seen - hold_start, port.state));
    expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(HOLD_CAUSE_CRC1_RUN)));
    expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(SPEC_CAUSE_TRAIN_TIMEOUT)));
  end

  // Stop the port with the PHY held, start it again, and raise the PHY-ready later
  repeat (100) @(posedge clk);
  hold_write_ctrl(host, 32'd0, label, stopped);
  hold_quiet_start(stopped + HOLD_STOP_SLACK);
  hold_first_start(stopped + HOLD_STOP_SLACK);
  link_read_port(host, port);
  if (port.state != HOLD_STATE_DISABLED || !port.session)
    fail($sformatf("%s: port %0d in state %0d session %0d once ENABLE is cleared, expected DISABLED with its session",
                   label, host, port.state, port.session));
  hold_wait_until(stopped + HOLD_ENABLE_AT - HOLD_DISABLE_AT);
  hold_write_ctrl(host, LINK_CTRL_ENABLE, label, enabled);
  hold_quiet_end(host, enabled, label, "while DISABLED with the PHY held");
  hold_wait_until(enabled + HOLD_READY_AT - HOLD_ENABLE_AT);
  hold_release(host);
  from = hold_ready_cycle;

  hold_expect_blocks(host, from, label, ok);
  hold_link_back(host, from, label, ok);
  if (!ok) begin
    hold_revive(host, label, alive);
    return;
  end
  link_read_port(host, port);
  if (!port.session) fail($sformatf("%s: port %0d lost its session", label, host));
  if (!`JPM_HOLD_GET(host, session)) fail($sformatf("%s: host %0d lost its session", label, host));
  wait_host_idle(host, 40000);

  // The GO case counts the retrain, the timeout and the enable as attempts.
  // A retraining port whose PHY holds a flit word may or may not have
  // entered TRAIN before the stop, so that case allows one attempt or two.
  if (go_timeout) hold_expect_counts(host, counts_start, 3, 3, 1, 0, label);
  else hold_expect_counts(host, counts_start, 1, 2, 1, 0, label);
  spec_expect_records(host, expected, label);
endtask

task automatic test_hold_timeout_disable();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int aims[4] = '{0, 2, 1, 2};
  bit go_timeout[4] = '{0, 0, 1, 1};
  string outcomes = "";

  // The shortest attempt allowed, and room in the retrain bucket for every event
  hold_train_timeout = HOLD_SHORT_TRAIN_TIMEOUT;
  hold_retrain_thresh = HOLD_ROOMY_RETRAIN_THRESH;
  repeat (4) @(posedge clk);
  apb_write(SPEC_TRAIN_TIMEOUT, 32'(hold_train_timeout));
  apb_write(HOLD_RETRAIN_THRESH, 32'(hold_retrain_thresh));
  hold_begin(host, counts_before, agent_before);
  foreach (aims[n]) begin
    string label = $sformatf("case %0d, %s with %s held", n, go_timeout[n] ? "GO timeout" : "retrain",
                             hold_word_name(host, aims[n]));
    int errors_before = errors;
    bit alive;
    hold_timeout_case(host, aims[n], go_timeout[n], label, alive);
    outcomes = {outcomes, $sformatf(" %0d:%s", n, errors == errors_before ? "pass" : "fail")};
    if (!alive) break;
  end
  progress($sformatf("hold_timeout_disable: outcomes by case:%s", outcomes));
  hold_end(host, "hold_timeout_disable");
  spec_expect_session(host);
  spec_check_undisturbed(others, counts_before, agent_before, "hold_timeout_disable");
endtask

task automatic run_hold_test(string name, output bit handled);
  handled = 1;
  case (name)
    "hold_disable": test_hold_disable();
    "hold_disable_x4": test_hold_disable_x4();
    "hold_fail_restart": test_hold_fail_restart();
    "hold_timeout_disable": test_hold_timeout_disable();
    default: handled = 0;
  endcase
endtask

`undef JPM_HOLD_DO
`undef JPM_HOLD_GET
