// Stopped, timed-out and realigned ports

// Registers
localparam bit [11:0] STOP_BUCKET_LEAK = 12'h054;
localparam bit [11:0] STOP_BUCKET_THRESH = 12'h058;
localparam bit [11:0] STOP_RETRAIN_THRESH = 12'h060;
localparam bit [11:0] STOP_TRAIN_TIMEOUT = 12'h064;
localparam bit [11:0] STOP_SILENCE_TIMEOUT = 12'h068;
localparam bit [11:0] STOP_PORT_ATTEMPTS = 12'h00C;

// Register defaults
localparam int STOP_DEFAULT_BUCKET_LEAK = 256;
localparam int STOP_DEFAULT_BUCKET_THRESH = 8;
localparam int STOP_DEFAULT_SILENCE_TIMEOUT = 1024;

// Port states and record causes
localparam int STOP_STATE_TRAIN_READ = 1;
localparam int STOP_STATE_ACTIVE = 6;
localparam int STOP_STATE_FAILED = 8;
localparam int STOP_CAUSE_BUCKET = 1;
localparam int STOP_CAUSE_CRC1_RUN = 2;
localparam int STOP_CAUSE_TIMEOUT = 3;

// Test settings
localparam int STOP_SHORT_TIMEOUT = 4096;
localparam int STOP_MANY_EVENTS = 255;
localparam int STOP_STALL_FOREVER = 1000000;
localparam int STOP_HOLD_PAST_TIMEOUT = 6000;
localparam int STOP_HOLD_IN_RETRAIN = 1500;
localparam int STOP_HOLD_AFTER_FAIL = 200;
localparam int STOP_QUIET_CHECK = 1000;
localparam int STOP_LINK_BACK = 20000;
localparam int STOP_REPLAY_STOP = 30000;
localparam int STOP_MALFORMED_OPCODE_15 = 11;
localparam int STOP_X4_LOW_LANE = 5;
localparam int STOP_X4_HIGH_LANE = 6;
localparam int STOP_DRAIN_GAPS = 3;
localparam int STOP_DRAIN_AFTER = 8;
localparam int STOP_CALIBRATIONS = 4;
localparam int STOP_SILENCE_SHORT = 256;
localparam int STOP_POLL_SLACK = 16;
// The first training block after the transmit PHY takes words again may
// follow the rest of the held flit, so allow the transmitter 64 cycles
localparam int STOP_FIRST_BLOCK_LIMIT = 64;

// Conditions of the receive drain
localparam int STOP_DRAIN_PLAIN = 0;
localparam int STOP_DRAIN_GAPPED = 1;
localparam int STOP_DRAIN_RX_DOWN = 2;

// Retrain triggers
localparam int STOP_TRIGGER_BUCKET = 0;
localparam int STOP_TRIGGER_CRC1_RUN = 1;
localparam int STOP_TRIGGER_SILENCE = 2;

`define JPM_STOP_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_STOP_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

// Lane words of one flit at the link width the agent uses
function automatic int stop_flit_words(int host);
  return `JPM_STOP_GET(host, width) == 8 ? TB_FLIT_BEATS : 2 * TB_FLIT_BEATS;
endfunction

// Physical lane that carries the flit header
function automatic int stop_header_lane(int host);
  return tb_phys_lane(`JPM_STOP_GET(host, width) == 8 ? 0 : 4 * `JPM_STOP_GET(host, half),
                      `JPM_STOP_GET(host, skip_lane));
endfunction

// Whole cycles by which the most skewed lane in use toward the port holds
// the end of a flit, as the agent counts them in the flit's last beat
function automatic int stop_skew_cycles(int host);
  int most = 0;
  for (int logical = 0; logical < 8; logical++) begin
    int lane = tb_phys_lane(logical, `JPM_STOP_GET(host, skip_lane));
    int ui = `JPM_STOP_GET(host, u_phy_to_dut.skew[lane]);
    if ((`JPM_STOP_GET(host, width) == 8 || logical / 4 == `JPM_STOP_GET(host, half)) && ui > most) most = ui;
  end
  return (most + TB_LANE_W - 1) / TB_LANE_W;
endfunction

// Bring every link up at x8, or at x4 with two lanes of the host dead, and
// run traffic until every port holds a session
task automatic stop_start(int host, bit x4);
  spec_record_t expected[$];
  if (x4) begin
    progress($sformatf("host %0d: lanes %0d and %0d dead before training", host, STOP_X4_LOW_LANE, STOP_X4_HIGH_LANE));
    `JPM_STOP_DO(host, set_stuck(STOP_X4_LOW_LANE, 1))
    `JPM_STOP_DO(host, set_stuck(STOP_X4_HIGH_LANE, 1))
  end
  bring_up(4'b1111);
  if (x4) begin
    link_check_port(host, 4, STOP_X4_HIGH_LANE);
    expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'((9'h1 << STOP_X4_LOW_LANE) | (9'h1 << STOP_X4_HIGH_LANE))));
    spec_expect_records(host, expected, "two dead lanes");
  end
  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 100, 50, 30);
  drain_and_check();
  spec_clear_all_records();
endtask

// Read PORT_STATUS and give the cycle whose state it shows. The register
// bus samples the state at the end of the first access cycle or in the
// second, so take the earlier one: an ACTIVE read then proves the port was
// ACTIVE in that cycle.
task automatic stop_read_state(int host, output link_port_t port, output longint sampled);
  longint setup;
  @(negedge clk);
  setup = cycle + 1;
  @(posedge clk);
  link_read_port(host, port);
  sampled = setup + 1;
endtask

// Poll PORT_STATUS back to back from now until FAILED or until a cycle, and
// keep the last ACTIVE, the first other state and the first FAILED
task automatic stop_poll(int host, longint last_cycle, output longint last_active, output longint first_other,
                         output longint first_failed, output link_port_t port);
  longint sampled;
  last_active = -1;
  first_other = -1;
  first_failed = -1;
  do begin
    stop_read_state(host, port, sampled);
    if (port.state == STOP_STATE_ACTIVE) last_active = sampled;
    else if (first_other < 0) first_other = sampled;
    if (port.state == STOP_STATE_FAILED) begin
      first_failed = sampled;
      return;
    end
  end while (cycle <= last_cycle);
endtask

// FAILED on a malformed flit, counted once and recorded once
task automatic stop_expect_malformed(int host, bit [31:0] stops_before, string label);
  spec_record_t expected[$];
  bit [31:0] stops;
  link_expect_failed(host, LINK_REASON_MALFORMED);
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
  if (stops != stops_before + 1)
    fail($sformatf("%s: FAIL_STOPS of port %0d moved by %0d, expected 1", label, host, stops - stops_before));
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(LINK_REASON_MALFORMED)));
  spec_expect_records(host, expected, label);
endtask

// FAILED with a reason and counted once, with one code 11 among the records
// and only retrains or timed-out attempts beside it
task automatic stop_expect_stop(int host, int reason, bit [31:0] stops_before, string label);
  bit [31:0] status;
  bit [31:0] rec0;
  bit [31:0] rec1;
  bit [31:0] stops;
  int found = 0;
  link_expect_failed(host, reason);
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
  if (stops != stops_before + 1)
    fail($sformatf("%s: FAIL_STOPS of port %0d moved by %0d, expected 1", label, host, stops - stops_before));
  apb_read(reg_errq_status(host), status);
  for (int n = 0; n < int'(status[4:0]); n++) begin
    int code;
    apb_read(reg_errq_rec0(host), rec0);
    apb_read(reg_errq_rec1(host), rec1);
    code = int'(rec1[20:16]);
    progress($sformatf("%s: queue %0d record code %0d address %h", label, host, code, {rec1[7:0], rec0}));
    if (code == SPEC_CODE_FAIL_STOP && int'(rec0[3:0]) == reason) found++;
    else if (code != SPEC_CODE_RETRAIN)
      fail($sformatf("%s: queue %0d holds a record of code %0d", label, host, code));
  end
  apb_write(reg_errq_status(host), 32'h1 << ERRQ_OVERFLOW_BIT);
  if (found != 1) fail($sformatf("%s: %0d records of code %0d with reason %0d, expected 1", label, found,
                                 SPEC_CODE_FAIL_STOP, reason));
endtask

// Wait for FAILED with the malformed reason after a flit was dropped, then
// check it as above
task automatic stop_expect_later_malformed(int host, bit [31:0] stops_before, string label);
  longint seen;
  gap_wait_failed(host, STOP_REPLAY_STOP, seen);
  if (seen < 0) return;
  progress($sformatf("%s: port %0d FAILED in cycle %0d", label, host, seen));
  stop_expect_malformed(host, stops_before, label);
endtask

// Restart a failed port and take a session again
task automatic stop_recover(int host);
  link_port_t port;
  spec_recover_port(host);
  link_wait_port_active(host, port);
  spec_host_traffic(host, 8);
  spec_expect_session(host);
endtask

// ---------------------------------------------------------------------------
// Transmit PHY held inside a flit

// Hold the port's transmit PHY once it has taken a number of lane words of
// a flit: 1 to the flit's words less one stops it inside the flit, and the
// flit's words stop it at a boundary. The flit is found by its header, which
// must pass CRC1 at two flit starts in a row.
task automatic stop_stall_in_flit(int host, int taken, output bit ok);
  int words = stop_flit_words(host);
  int lane = stop_header_lane(host);
  int position = -1;
  int confirmed = 0;
  longint start = cycle;
  ok = 0;
  forever begin
    bit [63:0] word;
    bit header;
    @(negedge clk);
    if (cycle - start > 4000) begin
      fail($sformatf("port %0d: no flit start found at the transmit pins in %0d cycles", host, cycle - start));
      return;
    end
    if (tx_phy_ready[host] !== 1'b1 || tx_valid[host][lane] !== 1'b1) continue;
    word = tx_data[host][lane];
    header = tb_crc16(word[47:0]) == word[63:48];
    if (position >= 0) position = (position + 1) % words;
    if (position == 0 && !header) begin
      position = -1;
      confirmed = 0;
    end else if (position == 0) begin
      confirmed++;
    end else if (position < 0 && header) begin
      position = 0;
      confirmed = 0;
    end
    if (confirmed >= 2 && position == taken - 1) begin
      `JPM_STOP_DO(host, stall_block(STOP_STALL_FOREVER))
      progress($sformatf("port %0d: transmit PHY not ready from cycle %0d, after %0d of the %0d lane words of a flit",
                         host, cycle + 1, taken, words));
      ok = 1;
      return;
    end
  end
endtask

// Let the transmit PHY take words again and find the first training block.
// Before it the port may send the rest of the held flit or block, which is
// a number of lane words, and nothing else; with must_finish it must send
// that rest.
task automatic stop_release(int host, int rest, bit must_finish, string label, output longint marker);
  int early_words = 0;
  longint released;
  marker = -1;
  `JPM_STOP_DO(host, stall_block(0))
  @(negedge clk);
  while (tx_phy_ready[host] !== 1'b1) @(negedge clk);
  released = cycle;
  while (cycle - released <= 4 * STOP_FIRST_BLOCK_LIMIT) begin
    bit any = 0;
    bit found = 0;
    for (int lane = 0; lane < TB_LANES; lane++) begin
      if (tx_valid[host][lane] !== 1'b1) continue;
      any = 1;
      if (tx_data[host][lane] === TB_MARKER) found = 1;
    end
    if (found) begin
      marker = cycle;
      break;
    end
    if (any) early_words++;
    @(negedge clk);
  end
  if (marker < 0) begin
    fail($sformatf("%s: port %0d sent no training block in the %0d cycles after its transmit PHY took words again, %0d lane words sent",
                   label, host, 4 * STOP_FIRST_BLOCK_LIMIT, early_words));
    return;
  end
  progress($sformatf("%s: PHY ready in cycle %0d, first marker in cycle %0d after %0d lane words", label, released,
                     marker, early_words));
  measure("stop_first_block_after_ready", real'(marker - released), "cycles", $sformatf("<= %0d", STOP_FIRST_BLOCK_LIMIT));
  if (marker - released > STOP_FIRST_BLOCK_LIMIT)
    fail($sformatf("%s: port %0d first training block %0d cycles after its PHY took words again", label, host,
                   marker - released));
  if (must_finish ? early_words != rest : early_words != 0 && early_words != rest)
    fail($sformatf("%s: port %0d sent %0d lane words before its training block, with %0d left of what was held",
                   label, host, early_words, rest));
endtask

// Every record of the queue is a retrain or a timed-out attempt, the first
// the retrain from ACTIVE on the partner's training, apart from the lane
// record that a port with a session raises at each MAP that finds the
// lanes in bad_lanes bad
task automatic stop_expect_retrain_records(int host, bit [8:0] bad_lanes, string label, output int count);
  bit [31:0] status;
  bit [31:0] rec0;
  bit [31:0] rec1;
  int lane_records = 0;
  int retrain_records = 0;
  apb_read(reg_errq_status(host), status);
  if (status[ERRQ_OVERFLOW_BIT]) fail($sformatf("%s: queue %0d overflowed", label, host));
  for (int n = 0; n < int'(status[4:0]); n++) begin
    int code;
    int cause;
    apb_read(reg_errq_rec0(host), rec0);
    apb_read(reg_errq_rec1(host), rec1);
    code = int'(rec1[20:16]);
    cause = int'(rec0[3:0]);
    progress($sformatf("%s: queue %0d record code %0d address %h", label, host, code, {rec1[7:0], rec0}));
    if (bad_lanes != 0 && code == GAP_CODE_LANES && rec0[8:0] == bad_lanes) begin
      lane_records++;
      continue;
    end
    if (code != SPEC_CODE_RETRAIN ||
        (retrain_records == 0 ? !(cause inside {STOP_CAUSE_BUCKET, STOP_CAUSE_CRC1_RUN}) : cause != STOP_CAUSE_TIMEOUT))
      fail($sformatf("%s: record %0d of queue %0d is code %0d cause %0d, expected code %0d with cause %s", label, n,
                     host, code, cause, SPEC_CODE_RETRAIN, retrain_records == 0 ? "1 or 2" : "3"));
    retrain_records++;
  end
  apb_write(reg_errq_status(host), 32'h1 << ERRQ_OVERFLOW_BIT);
  if (retrain_records == 0) fail($sformatf("%s: queue %0d holds no retrain record", label, host));
  if (lane_records != (bad_lanes != 0))
    fail($sformatf("%s: queue %0d holds %0d lane records of lanes %b, expected %0d", label, host, lane_records,
                   bad_lanes, bad_lanes != 0));
  count = retrain_records;
endtask

// One retrain with the transmit PHY held inside a flit. The host hears
// nothing from the port and retrains, so the port retrains on its training
// blocks with the PHY still held.
task automatic stop_retrain_round(int host, int taken, int hold, string label);
  bit ok;
  longint marker;
  longint waited;
  link_port_t port;
  bit [31:0] counts_before[3];
  bit [31:0] counts_after[3];
  int records;
  int words = stop_flit_words(host);
  bit timed_out = hold > STOP_SHORT_TIMEOUT;
  spec_port_counts(host, counts_before);

  // Requests in flight, so that the held flit and those after it carry responses
  for (int n = 0; n < 24; n++) begin
    int pick = $urandom_range(99);
    tb_req_op_e op = pick < 60 ? TB_RD : (pick < 80 ? TB_WR_PART : TB_WR_FULL);
    send_one(host, op, model.host_line($urandom_range(1), $urandom_range(LINES_PER_EXTENT - 1)));
  end
  repeat (60) @(posedge clk);
  stop_stall_in_flit(host, taken, ok);
  if (!ok) return;
  repeat (hold) @(posedge clk);
  link_read_port(host, port);
  spec_port_counts(host, counts_after);
  progress($sformatf("%s: after %0d cycles held, port %0d state %0d, attempts %0d retrains %0d fail-stops %0d more",
                     label, hold, host, port.state, counts_after[0] - counts_before[0],
                     counts_after[1] - counts_before[1], counts_after[2] - counts_before[2]));
  if (counts_after[1] != counts_before[1] + 1)
    fail($sformatf("%s: RETRAINS of port %0d moved by %0d while held, expected 1", label, host,
                   counts_after[1] - counts_before[1]));
  if (timed_out && counts_after[0] == counts_before[0])
    fail($sformatf("%s: port %0d started no new attempt in %0d cycles held", label, host, hold));

  stop_release(host, words - taken % words, !timed_out && taken % words != 0, label, marker);
  link_wait_up(host, STOP_LINK_BACK, waited);
  if (!`JPM_STOP_GET(host, link_up)) begin
    gap_follow_port(host, 4096);
    return;
  end
  link_wait_port_active(host, port);
  progress($sformatf("%s: link up %0d cycles after the PHY took words again, port state %0d session %0d", label,
                     waited, port.state, port.session));
  if (port.state != STOP_STATE_ACTIVE || !port.session)
    fail($sformatf("%s: port %0d state %0d session %0d, expected ACTIVE with its session", label, host, port.state,
                   port.session));
  wait_host_idle(host, 40000);
  spec_port_counts(host, counts_after);
  if (counts_after[1] != counts_before[1] + 1 || counts_after[2] != counts_before[2])
    fail($sformatf("%s: retrains and fail-stops of port %0d moved by %0d %0d, expected 1 0", label, host,
                   counts_after[1] - counts_before[1], counts_after[2] - counts_before[2]));
  // One record for the retrain and one for each timed-out attempt. Whether
  // the retrain's own attempt counts in TRAIN_ATTEMPTS is not stated.
  stop_expect_retrain_records(host, `JPM_STOP_GET(host, width) == 4 ? `JPM_STOP_GET(host, bad_lanes) : 9'h0, label,
                              records);
  if (records != counts_after[0] - counts_before[0] + 1 && records != counts_after[0] - counts_before[0])
    fail($sformatf("%s: %0d records for %0d new attempts of port %0d", label, records,
                   counts_after[0] - counts_before[0], host));
endtask

// Expected: the port retrains from ACTIVE on the host's training with the
// flit unfinished. Held past the 4,096-cycle attempt, it times out and
// starts a new attempt. Once the PHY takes words again it sends a training
// block within 64 cycles, after no more than the rest of the held flit
// (exactly that rest while it still retrains), and the link comes back with
// the session and every request answered once, as at a flit boundary.
task automatic stop_retrain_held_case(bit x4);
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int words;
  stop_start(host, x4);
  words = stop_flit_words(host);
  apb_write(STOP_TRAIN_TIMEOUT, 32'(STOP_SHORT_TIMEOUT));
  apb_write(STOP_RETRAIN_THRESH, 32'(STOP_MANY_EVENTS));
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_STOP_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);

  for (int taken = 1; taken < words; taken += x4 ? 3 : 1)
    stop_retrain_round(host, taken, STOP_HOLD_PAST_TIMEOUT, $sformatf("held after word %0d, past a timeout", taken));
  stop_retrain_round(host, words, STOP_HOLD_PAST_TIMEOUT, "held at a flit boundary, past a timeout");
  stop_retrain_round(host, words / 2, STOP_HOLD_IN_RETRAIN, $sformatf("held after word %0d, in the retrain",
                                                                       words / 2));

  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(ERRQ_GLOBAL, "retrain held, global");
  spec_check_undisturbed(others, counts_before, agent_before, "retrain held");
endtask

task automatic test_stop_retrain_held();
  /*verilator no_inline_task*/
  stop_retrain_held_case(0);
endtask

task automatic test_stop_retrain_held_x4();
  /*verilator no_inline_task*/
  stop_retrain_held_case(1);
endtask

// Count the words the transmit PHY takes from a port over a number of cycles
task automatic stop_count_taken(int host, int cycles, output int taken);
  taken = 0;
  repeat (cycles) begin
    @(negedge clk);
    if (tx_phy_ready[host] === 1'b1 && tx_valid[host] != '0) taken++;
  end
endtask

// A malformed flit fail-stops the port while its PHY is held inside a flit
task automatic stop_fail_round(int host, int taken, string label);
  bit ok;
  bit [31:0] stops_before;
  int sent_before = `JPM_STOP_GET(host, malformed_sent);
  longint last_beat;
  longint last_active;
  longint first_other;
  longint first_failed;
  int words_taken;
  link_port_t port;
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
  link_reads(host, 16);
  repeat (60) @(posedge clk);
  stop_stall_in_flit(host, taken, ok);
  if (!ok) return;

  // The host still sends flits until it hears the silence
  `JPM_STOP_DO(host, inject_malformed(STOP_MALFORMED_OPCODE_15))
  while (`JPM_STOP_GET(host, malformed_sent) == sent_before) @(negedge clk);
  last_beat = `JPM_STOP_GET(host, bad_flit_pin);
  stop_poll(host, last_beat + TB_FAIL_STOP_LIMIT + STOP_POLL_SLACK, last_active, first_other, first_failed, port);
  progress($sformatf("%s: malformed flit's last beat in cycle %0d, FAILED first read in cycle %0d", label, last_beat,
                     first_failed));
  if (first_failed < 0 || first_failed > last_beat + TB_FAIL_STOP_LIMIT)
    fail($sformatf("%s: port %0d state %0d, expected FAILED within %0d cycles of the malformed flit in cycle %0d", label,
                   host, port.state, TB_FAIL_STOP_LIMIT, last_beat));
  if (first_failed < 0) return;
  stop_expect_malformed(host, stops_before, label);

  // Nothing is sent while FAILED, neither held nor once the PHY takes words again
  stop_count_taken(host, STOP_HOLD_AFTER_FAIL, words_taken);
  `JPM_STOP_DO(host, stall_block(0))
  progress($sformatf("%s: transmit PHY ready again in cycle %0d with the port FAILED", label, cycle + 1));
  stop_count_taken(host, STOP_QUIET_CHECK, words_taken);
  if (words_taken != 0)
    fail($sformatf("%s: the PHY took lane words of port %0d in %0d of the %0d cycles after it was ready again, with the port FAILED",
                   label, host, words_taken, STOP_QUIET_CHECK));
  link_read_port(host, port);
  if (port.state != STOP_STATE_FAILED)
    fail($sformatf("%s: port %0d left FAILED for state %0d without a restart", label, host, port.state));

  // The restart trains from a training block and takes a new session
  stop_recover(host);
endtask

// Expected: the malformed flit fail-stops the port within 64 cycles of its
// last beat, with reason malformed flit and one code 11, whatever the held
// word. The port stops transmitting and drops the word the PHY has not
// taken, so the PHY takes nothing from it while it is FAILED, also once the
// PHY is ready again. A restart then brings the link up with a new session.
task automatic stop_fail_ready_case(bit x4);
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int words;
  stop_start(host, x4);
  words = stop_flit_words(host);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_STOP_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);
  for (int taken = 1; taken < words; taken += x4 ? 3 : 1) begin
    stop_fail_round(host, taken, $sformatf("held after word %0d", taken));
    if (x4) begin
      spec_record_t expected[$];
      expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'((9'h1 << STOP_X4_LOW_LANE) | (9'h1 << STOP_X4_HIGH_LANE))));
      spec_expect_records(host, expected, "two dead lanes after the restart");
      link_check_port(host, 4, STOP_X4_HIGH_LANE);
    end
  end
  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "fail while held, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "fail while held, global");
  spec_check_undisturbed(others, counts_before, agent_before, "fail while held");
endtask

task automatic test_stop_fail_ready();
  /*verilator no_inline_task*/
  stop_fail_ready_case(0);
endtask

task automatic test_stop_fail_ready_x4();
  /*verilator no_inline_task*/
  stop_fail_ready_case(1);
endtask

// ---------------------------------------------------------------------------
// Malformed flit in the receive drain of a clear of ENABLE

longint stop_write_cycle[$];

// First access cycle of each of the next writes to a port's PORT_CTRL
task automatic stop_watch_ctrl(int host, int count);
  bit [11:0] addr = link_reg(host, LINK_PORT_CTRL);
  stop_write_cycle.delete();
  fork
    begin
      while (stop_write_cycle.size() < count) begin
        @(negedge clk);
        if (psel && penable && pwrite && paddr == addr && !pready) stop_write_cycle.push_back(cycle);
      end
    end
  join_none
endtask

// Wait at the agent's falling edges until it has sent a number of lane words
// of the flit it is sending
task automatic stop_wait_tx_word(int host, int word);
  longint start = cycle;
  while (`JPM_STOP_GET(host, tx_word) != word && cycle - start < 100) @(negedge clk);
endtask

function automatic string stop_drain_name(int condition);
  case (condition)
    STOP_DRAIN_GAPPED: return "gaps";
    STOP_DRAIN_RX_DOWN: return "receive PHY down";
    default: return "plain";
  endcase
endfunction

// One malformed flit, its last beat at the pins in cycle L, and ENABLE
// cleared at the end of cycle L + offset. With gaps, the flit pauses before
// its last lane word and the lanes rest after it. With the receive PHY down,
// i_rx_phy_ready is low in those cycles and no word is presented. With
// enable_again, ENABLE is set by the next register write, inside the drain.
task automatic stop_clear_point(int host, int offset, int condition, bit enable_again, output string outcome);
  link_port_t port;
  bit [31:0] stops_before;
  bit [31:0] retrains_before;
  bit [31:0] retrains_after;
  int sent_before = `JPM_STOP_GET(host, malformed_sent);
  int words = stop_flit_words(host);
  longint last_beat;
  longint target;
  longint last_active;
  longint first_other;
  longint first_failed;
  string label = $sformatf("%s, clear at the end of %s%s", stop_drain_name(condition), gap_point_name(offset),
                           enable_again ? " and set again" : "");
  outcome = "none";
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
  spec_port_reg(host, LINK_PORT_RETRAINS, retrains_before);

  `JPM_STOP_DO(host, inject_malformed(STOP_MALFORMED_OPCODE_15))
  do @(negedge clk); while (`JPM_STOP_GET(host, malformed_sent) == sent_before);
  last_beat = `JPM_STOP_GET(host, bad_flit_pin);
  if (condition != STOP_DRAIN_PLAIN) begin
    stop_wait_tx_word(host, words - 1);
    `JPM_STOP_DO(host, pause(STOP_DRAIN_GAPS))
    last_beat += STOP_DRAIN_GAPS;
    if (condition == STOP_DRAIN_RX_DOWN)
      `JPM_STOP_DO(host, drop_rx_ready(last_beat - stop_skew_cycles(host) - STOP_DRAIN_GAPS, STOP_DRAIN_GAPS))
    if (condition == STOP_DRAIN_GAPPED) begin
      @(negedge clk);
      stop_wait_tx_word(host, 0);
      `JPM_STOP_DO(host, pause(STOP_DRAIN_AFTER))
    end
  end
  target = last_beat + offset;
  if (target - 2 <= cycle) begin
    fail($sformatf("%s: too late to clear ENABLE at the end of cycle %0d", label, target));
    return;
  end

  // Take the receive PHY down again from the cycle after the last beat
  if (condition == STOP_DRAIN_RX_DOWN) begin
    fork
      begin
        while (cycle < last_beat) @(negedge clk);
        `JPM_STOP_DO(host, drop_rx_ready(last_beat + 1, STOP_DRAIN_AFTER))
      end
    join_none
  end

  // A write called at the edge that starts cycle target - 1 takes effect at the end of cycle target
  while (cycle < target - 2) @(negedge clk);
  stop_watch_ctrl(host, enable_again ? 2 : 1);
  @(posedge clk);
  apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
  if (enable_again) apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
  if (stop_write_cycle.size() == 0 || stop_write_cycle[0] != target)
    fail($sformatf("%s: the write did not take effect at the end of cycle %0d", label, target));
  if (enable_again && (stop_write_cycle.size() < 2 || stop_write_cycle[1] > target + 6))
    fail($sformatf("%s: ENABLE was not set again inside the six cycles after the clear", label));
  stop_poll(host, last_beat + TB_FAIL_STOP_LIMIT + STOP_POLL_SLACK, last_active, first_other, first_failed, port);
  progress($sformatf("%s: last beat in cycle %0d, ENABLE cleared at the end of cycle %0d%s, state %0d reason %0d, FAILED first read in cycle %0d",
                     label, last_beat, stop_write_cycle.size() > 0 ? stop_write_cycle[0] : -1,
                     stop_write_cycle.size() > 1 ? $sformatf(" and set at the end of cycle %0d", stop_write_cycle[1]) : "",
                     port.state, port.reason, first_failed));

  // A last beat no later than the fourth cycle after the write is handled as usual
  if (offset >= -4 && (first_failed < 0 || first_failed > last_beat + TB_FAIL_STOP_LIMIT)) begin
    fail($sformatf("%s: port %0d reads state %0d reason %0d, expected FAILED within %0d cycles of the last beat of the malformed flit in cycle %0d, ENABLE cleared at the end of cycle %0d",
                   label, host, port.state, port.reason, TB_FAIL_STOP_LIMIT, last_beat, target));
  end
  if (first_failed >= 0) begin
    outcome = "FAILED";
    stop_expect_malformed(host, stops_before, label);
  end else begin
    // Cut off by the stop: the replay of the flit fail-stops the port in its next attempt
    outcome = $sformatf("state %0d", port.state);
    if (!enable_again) apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
    stop_expect_later_malformed(host, stops_before, {label, ", replayed in the next attempt"});
  end
  spec_port_reg(host, LINK_PORT_RETRAINS, retrains_after);
  if (retrains_after != retrains_before)
    fail($sformatf("%s: RETRAINS of port %0d moved by %0d", label, host, retrains_after - retrains_before));
  stop_recover(host);
endtask

// Set the skew of every lane the host uses toward the port, one at the most
task automatic stop_set_skew(int host);
  int most = tb_phys_lane($urandom_range(7), `JPM_STOP_GET(host, skip_lane));
  for (int lane = 0; lane < TB_LANES; lane++)
    `JPM_STOP_DO(host, set_skew(lane, lane == most ? TB_MAX_SKEW : $urandom_range(TB_MAX_SKEW)))
  progress($sformatf("host %0d: lane %0d at %0d UI of skew, the others at random", host, most, TB_MAX_SKEW));
endtask

// Expected: a malformed flit whose last beat reaches the pins no later than
// the fourth cycle after the first access cycle of the write that clears
// ENABLE fail-stops the port within 64 cycles of that beat, with reason
// malformed flit and one code 11. Lane skew, gaps and i_rx_phy_ready do not
// move the bound, at x8 or x4. A flit cut off by the clear is replayed and
// fail-stops the port in its next attempt.
task automatic stop_clear_bound_case(bit x4);
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int offsets[3] = '{-4, -3, 0};
  int conditions[3] = '{STOP_DRAIN_PLAIN, STOP_DRAIN_GAPPED, STOP_DRAIN_RX_DOWN};
  string outcomes = "";
  stop_start(host, x4);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_STOP_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);
  for (int skewed = 0; skewed < 2; skewed++) begin
    foreach (conditions[c]) begin
      // A skewed lane holds the end of a flit until more words follow, so it takes no gaps
      if (skewed && conditions[c] == STOP_DRAIN_GAPPED) continue;
      foreach (offsets[k]) begin
        string outcome;
        stop_clear_point(host, offsets[k], conditions[c], 0, outcome);
        outcomes = {outcomes, " ", skewed ? "skew/" : "", stop_drain_name(conditions[c]), "/",
                    gap_point_name(offsets[k]), ":", outcome};
        if (x4) begin
          spec_record_t expected[$];
          expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'((9'h1 << STOP_X4_LOW_LANE) | (9'h1 << STOP_X4_HIGH_LANE))));
          spec_expect_records(host, expected, "two dead lanes after the restart");
        end
      end
    end
    if (!skewed) begin
      // Skew the lanes while the port is down, so that the next bring-up deskews them
      apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
      link_wait_down(host, 2000);
      stop_set_skew(host);
      apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
      begin
        longint waited;
        link_port_t port;
        link_wait_up(host, LINK_UP_CYCLES, waited);
        link_wait_port_active(host, port);
      end
      if (x4) begin
        spec_record_t expected[$];
        link_check_port(host, 4, STOP_X4_HIGH_LANE);
        expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'((9'h1 << STOP_X4_LOW_LANE) | (9'h1 << STOP_X4_HIGH_LANE))));
        spec_expect_records(host, expected, "two dead lanes after the skew");
      end
      spec_host_traffic(host, 8);
      spec_expect_session(host);
    end
  end
  progress($sformatf("port %0d outcomes by the cycle at whose end ENABLE was cleared:%s", host, outcomes));
  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "clear bound, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "clear bound, global");
  spec_check_undisturbed(others, counts_before, agent_before, "clear bound");
endtask

task automatic test_stop_clear_bound();
  /*verilator no_inline_task*/
  stop_clear_bound_case(0);
endtask

task automatic test_stop_clear_bound_x4();
  /*verilator no_inline_task*/
  stop_clear_bound_case(1);
endtask

// Expected: setting ENABLE again inside the six cycles after a clear is a
// second stop inside the drain and moves nothing: a malformed flit whose last
// beat reaches the pins no later than the fourth cycle after the clear's
// first access cycle fail-stops the port within 64 cycles of that beat. A
// later flit is replayed in the new attempt and fail-stops the port there.
task automatic test_stop_clear_enable();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  string outcomes = "";
  stop_start(host, 0);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_STOP_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);
  for (int offset = -6; offset <= 0; offset++) begin
    string outcome;
    stop_clear_point(host, offset, STOP_DRAIN_PLAIN, 1, outcome);
    outcomes = {outcomes, " ", gap_point_name(offset), ":", outcome};
  end
  progress($sformatf("port %0d outcomes by the cycle at whose end ENABLE was cleared:%s", host, outcomes));
  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "clear and set, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "clear and set, global");
  spec_check_undisturbed(others, counts_before, agent_before, "clear and set");
endtask

// ---------------------------------------------------------------------------
// Malformed flit just behind the cause of a retrain from ACTIVE

function automatic string stop_trigger_name(int trigger);
  case (trigger)
    STOP_TRIGGER_CRC1_RUN: return "CRC1 run";
    STOP_TRIGGER_SILENCE: return "silence";
    default: return "error bucket";
  endcase
endfunction

// Set the port's settings so that the trigger retrains it at once
task automatic stop_trigger_settings(int trigger);
  apb_write(STOP_BUCKET_THRESH, 32'(trigger == STOP_TRIGGER_BUCKET ? 0 : STOP_DEFAULT_BUCKET_THRESH));
  apb_write(STOP_BUCKET_LEAK, 32'(trigger == STOP_TRIGGER_BUCKET ? 0 : STOP_DEFAULT_BUCKET_LEAK));
  apb_write(STOP_SILENCE_TIMEOUT, 32'(trigger == STOP_TRIGGER_SILENCE ? STOP_SILENCE_SHORT :
                                      STOP_DEFAULT_SILENCE_TIMEOUT));
endtask

// Send the trigger of a retrain, then a malformed flit (kind 1), a DATA flit
// with four reads (kind 2) or nothing (kind 0), separated from the trigger by
// a number of gap cycles. trigger_pin is the last beat of the last flit of
// the trigger at the pins, and last_beat that of the flit that follows.
task automatic stop_trigger(int host, int trigger, int gap, int kind, int poll_phase, output longint trigger_pin,
                            output longint last_beat, output longint last_active, output longint first_other,
                            output longint first_failed);
  int words = stop_flit_words(host);
  int breaks_before = `JPM_STOP_GET(host, idle_breaks);
  int sent_before = `JPM_STOP_GET(host, malformed_sent);
  longint flits_before = `JPM_STOP_GET(host, flits_sent);
  longint last_beat_bound;
  link_port_t port;
  last_beat = -1;
  if (trigger == STOP_TRIGGER_SILENCE) begin
    // Fall silent at a flit boundary for the gap, then send the flit
    stop_wait_tx_word(host, 1);
    stop_wait_tx_word(host, 0);
    trigger_pin = `JPM_STOP_GET(host, tx_flit_pin) + words - 1;
    `JPM_STOP_DO(host, pause(gap))
  end else begin
    `JPM_STOP_DO(host, break_idle(trigger == STOP_TRIGGER_BUCKET ? 1 : TB_CRC1_FAIL_RETRAIN,
                                 trigger == STOP_TRIGGER_CRC1_RUN))
    do @(negedge clk);
    while (`JPM_STOP_GET(host, idle_breaks) < breaks_before + (trigger == STOP_TRIGGER_BUCKET ? 1 : TB_CRC1_FAIL_RETRAIN));
    trigger_pin = `JPM_STOP_GET(host, idle_break_pin);
  end
  if (kind == 1) `JPM_STOP_DO(host, inject_malformed(STOP_MALFORMED_OPCODE_15))
  if (kind == 2) link_reads(host, 4);
  if (trigger != STOP_TRIGGER_SILENCE && gap > 0) begin
    stop_wait_tx_word(host, words - 1);
    stop_wait_tx_word(host, 0);
    `JPM_STOP_DO(host, pause(gap))
  end
  repeat (poll_phase) @(negedge clk);
  if (kind != 0) begin
    longint start = cycle;
    while (cycle - start < gap + 200 && (kind == 1 ? `JPM_STOP_GET(host, malformed_sent) == sent_before :
                                   `JPM_STOP_GET(host, flits_sent) == flits_before)) begin
      link_port_t early;
      longint sampled;
      stop_read_state(host, early, sampled);
    end
    last_beat = kind == 1 ? `JPM_STOP_GET(host, bad_flit_pin) :
        `JPM_STOP_GET(host, tx_flit_pin) + words - 1;
  end
  if (last_beat < 0 && trigger == STOP_TRIGGER_SILENCE) last_beat_bound = trigger_pin + STOP_SILENCE_SHORT;
  else last_beat_bound = last_beat > trigger_pin ? last_beat : trigger_pin;
  stop_poll(host, last_beat_bound + TB_FAIL_STOP_LIMIT + STOP_POLL_SLACK, last_active, first_other, first_failed, port);
endtask

// Wait until the port is ACTIVE again with its session after a retrain
task automatic stop_back_after_retrain(int host, string label);
  longint waited;
  link_port_t port;
  link_wait_down(host, 2000);
  link_wait_up(host, LINK_UP_CYCLES, waited);
  link_wait_port_active(host, port);
  if (port.state != STOP_STATE_ACTIVE || !port.session)
    fail($sformatf("%s: port %0d state %0d session %0d after the retrain, expected ACTIVE with its session", label,
                   host, port.state, port.session));
endtask

// Expected: a malformed flit whose last beat reaches the pins while the
// port still reads ACTIVE is taken, and fail-stops the port within 64
// cycles of that beat with reason malformed flit, however close behind the
// cause of the retrain it comes. The text gives no bound for a later flit
// (the register map speaks of a six-cycle receive drain in RETRAIN), so such
// a point is only printed, and its flit, never accepted, is replayed and
// fail-stops the port in the next attempt. A good DATA flit at the same
// points is accepted or replayed, and its requests are answered once.
task automatic test_stop_retrain_malformed();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int triggers[3] = '{STOP_TRIGGER_BUCKET, STOP_TRIGGER_CRC1_RUN, STOP_TRIGGER_SILENCE};
  stop_start(host, 0);
  apb_write(STOP_RETRAIN_THRESH, 32'(STOP_MANY_EVENTS));
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_STOP_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);

  foreach (triggers[t]) begin
    int trigger = triggers[t];
    string name = stop_trigger_name(trigger);
    longint active_after = -1000;
    longint other_after = 1000000;
    int first_gap;
    int last_gap;
    string outcomes = "";
    stop_trigger_settings(trigger);

    // Find the cycle in which the port first reads other than ACTIVE after the trigger,
    // polling on a different phase of the bus each time
    for (int phase = 0; phase < STOP_CALIBRATIONS; phase++) begin
      longint trigger_pin;
      longint last_beat;
      longint last_active;
      longint first_other;
      longint first_failed;
      stop_trigger(host, trigger, trigger == STOP_TRIGGER_SILENCE ? STOP_SILENCE_SHORT + 200 : 0, 0, phase,
                   trigger_pin, last_beat, last_active, first_other, first_failed);
      if (last_active >= 0 && last_active - trigger_pin > active_after) active_after = last_active - trigger_pin;
      if (first_other >= 0 && first_other - trigger_pin < other_after) other_after = first_other - trigger_pin;
      progress($sformatf("%s calibration %0d: trigger's last beat in cycle %0d, ACTIVE last read %0d after it, other first read %0d after it",
                         name, phase, trigger_pin, last_active - trigger_pin, first_other - trigger_pin));
      stop_back_after_retrain(host, name);
    end
    spec_clear_all_records();
    progress($sformatf("%s: the port reads ACTIVE up to %0d cycles after the trigger's last beat and other from %0d",
                       name, active_after, other_after));
    if (active_after < 0 || other_after >= 1000000) begin
      fail($sformatf("%s: the calibration found no change of state", name));
      continue;
    end
    if (other_after != active_after + 1)
      progress($sformatf("%s: calibration left %0d cycles open", name, other_after - active_after - 1));

    // Points from a flit right behind the trigger to one past the change of state
    if (trigger == STOP_TRIGGER_SILENCE) begin
      first_gap = int'(active_after) - 6;
      last_gap = int'(other_after) + 2;
    end else begin
      first_gap = 0;
      last_gap = int'(other_after) + 2 - stop_flit_words(host);
    end
    if (first_gap < 0) first_gap = 0;
    if (last_gap < first_gap + 2) last_gap = first_gap + 2;
    for (int gap = first_gap; gap <= last_gap; gap++) begin
      longint trigger_pin;
      longint last_beat;
      longint last_active;
      longint first_other;
      longint first_failed;
      bit [31:0] stops_before;
      bit [31:0] retrains_before;
      bit [31:0] retrains_after;
      bit taken;
      string label = $sformatf("%s, gap %0d", name, gap);
      string outcome;
      spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
      spec_port_reg(host, LINK_PORT_RETRAINS, retrains_before);
      stop_trigger(host, trigger, gap, 1, gap % STOP_CALIBRATIONS, trigger_pin, last_beat, last_active, first_other,
                   first_failed);
      taken = last_beat - trigger_pin <= active_after || last_active >= last_beat;
      progress($sformatf("%s: malformed flit's last beat %0d cycles after the trigger's, %s, ACTIVE last read in cycle %0d, FAILED first read in cycle %0d",
                         label, last_beat - trigger_pin, taken ? "while ACTIVE" : "after ACTIVE", last_active,
                         first_failed));
      if (taken && (first_failed < 0 || first_failed > last_beat + TB_FAIL_STOP_LIMIT))
        fail($sformatf("%s: port %0d not FAILED within %0d cycles of the malformed flit's last beat in cycle %0d, which reached the pins while the port read ACTIVE",
                       label, host, TB_FAIL_STOP_LIMIT, last_beat));
      spec_port_reg(host, LINK_PORT_RETRAINS, retrains_after);
      if (first_failed >= 0 && first_failed <= last_beat + TB_FAIL_STOP_LIMIT) begin
        outcome = "FAILED";
        stop_expect_stop(host, LINK_REASON_MALFORMED, stops_before, label);
      end else begin
        longint seen;
        outcome = retrains_after != retrains_before ? "retrained" : "dropped";
        gap_wait_failed(host, STOP_REPLAY_STOP, seen);
        if (seen >= 0) stop_expect_stop(host, LINK_REASON_MALFORMED, stops_before, {label, ", replayed in the next attempt"});
      end
      outcomes = {outcomes, $sformatf(" %0d:%s", last_beat - trigger_pin, outcome)};
      stop_recover(host);
      spec_clear_all_records();
    end
    progress($sformatf("%s: outcomes by the malformed flit's last beat after the trigger's:%s", name, outcomes));

    // A good DATA flit at the same points is answered once, accepted or replayed
    for (int gap = first_gap; gap <= last_gap; gap++) begin
      longint trigger_pin;
      longint last_beat;
      longint last_active;
      longint first_other;
      longint first_failed;
      stop_trigger(host, trigger, gap, 2, 0, trigger_pin, last_beat, last_active, first_other, first_failed);
      stop_back_after_retrain(host, $sformatf("%s, DATA flit, gap %0d", name, gap));
      wait_host_idle(host, 40000);
      spec_clear_all_records();
    end
  end
  stop_trigger_settings(-1);
  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(ERRQ_GLOBAL, "retrain malformed, global");
  spec_check_undisturbed(others, counts_before, agent_before, "retrain malformed");
endtask

// ---------------------------------------------------------------------------
// Transmit PHY held inside the MAP block of a port that meets three bad lanes

localparam int STOP_DEAD_LANES[3] = '{1, 3, 5};
localparam int STOP_MAP_HOLD_WORD = 5;
localparam int STOP_MAP_AFTER_TIMEOUT = 500;

// Hold the port's transmit PHY once lane 0 has sent a number of words of a MAP block
task automatic stop_stall_in_map(int host, int taken, output bit ok);
  int position = -1;
  bit map_block = 0;
  longint start = cycle;
  ok = 0;
  forever begin
    bit [63:0] word;
    @(negedge clk);
    if (cycle - start > 8000) begin
      fail($sformatf("port %0d: no MAP block at the transmit pins in %0d cycles", host, cycle - start));
      return;
    end
    if (tx_phy_ready[host] !== 1'b1 || tx_valid[host][0] !== 1'b1) continue;
    word = tx_data[host][0];
    if (word === TB_MARKER) position = 0;
    else if (position >= 0) position++;
    if (position == 1) map_block = tb_ctrl_valid(word, 0) && word[6:4] == TB_TS_MAP;
    if (map_block && position == taken - 1) begin
      `JPM_STOP_DO(host, stall_block(STOP_STALL_FOREVER))
      progress($sformatf("port %0d: transmit PHY not ready from cycle %0d, after %0d words of a MAP block", host,
                         cycle + 1, taken));
      ok = 1;
      return;
    end
  end
endtask

// Expected: a port without a session that meets three bad lanes in MAP
// starts a new attempt after its next MAP block. With the transmit PHY held
// inside that block the attempt times out instead, which raises no retrain
// record, and the next attempt starts. With the lanes mended meanwhile, the
// port sends a training block within 64 cycles of the PHY taking words
// again, and the link comes up at x8 without a session. The queue holds the
// one lane record of the three dead lanes and nothing else.
task automatic test_stop_map_held();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [8:0] dead = '0;
  bit [31:0] attempts;
  bit [31:0] attempts_at_stall;
  bit [31:0] stops;
  bit ok;
  longint marker;
  longint waited;
  longint start;
  link_port_t port;
  spec_record_t expected[$];
  foreach (STOP_DEAD_LANES[k]) begin
    `JPM_STOP_DO(host, set_stuck(STOP_DEAD_LANES[k], 1))
    dead |= 9'h1 << STOP_DEAD_LANES[k];
  end
  progress($sformatf("host %0d: lanes %b dead before training", host, dead));
  apb_write(STOP_TRAIN_TIMEOUT, 32'(STOP_SHORT_TIMEOUT));
  bring_up(others);

  // Let the port start again after MAP at least twice before the hold
  start = cycle;
  do begin
    repeat (256) @(posedge clk);
    spec_port_reg(host, STOP_PORT_ATTEMPTS, attempts);
  end while (attempts < 3 && cycle - start < 20000);
  progress($sformatf("port %0d: %0d attempts with lanes %b dead", host, attempts, dead));
  if (attempts < 3) fail($sformatf("port %0d: only %0d attempts in %0d cycles with three dead lanes", host, attempts,
                                   cycle - start));

  // Hold the PHY inside a MAP block and mend the lanes
  stop_stall_in_map(host, STOP_MAP_HOLD_WORD, ok);
  if (!ok) return;
  spec_port_reg(host, STOP_PORT_ATTEMPTS, attempts_at_stall);
  foreach (STOP_DEAD_LANES[k]) `JPM_STOP_DO(host, set_stuck(STOP_DEAD_LANES[k], 0))
  start = cycle;
  do begin
    repeat (64) @(posedge clk);
    spec_port_reg(host, STOP_PORT_ATTEMPTS, attempts);
  end while (attempts == attempts_at_stall && cycle - start < 2 * STOP_SHORT_TIMEOUT);
  link_read_port(host, port);
  progress($sformatf("port %0d: %0d more attempts %0d cycles into the hold, state %0d", host,
                     attempts - attempts_at_stall, cycle - start, port.state));
  if (attempts != attempts_at_stall + 1)
    fail($sformatf("port %0d: %0d attempts started while its PHY was held inside the MAP block, expected 1", host,
                   attempts - attempts_at_stall));
  repeat (STOP_MAP_AFTER_TIMEOUT) @(posedge clk);

  stop_release(host, TB_BLOCK_WORDS - STOP_MAP_HOLD_WORD, 0, "held in a MAP block", marker);
  link_wait_up(host, STOP_LINK_BACK, waited);
  if (!`JPM_STOP_GET(host, link_up)) begin
    gap_follow_port(host, 4096);
    return;
  end
  link_check_port(host, 8, TB_SPARE_LANE);
  link_read_port(host, port);
  progress($sformatf("port %0d: link up %0d cycles after the PHY took words again, session %0d", host, waited,
                     port.session));
  if (port.session) fail($sformatf("port %0d holds a session after a first bring-up with no DATA flit", host));
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
  if (stops != 0) fail($sformatf("port %0d: FAIL_STOPS reads %0d", host, stops));
  expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'(dead)));
  spec_expect_records(host, expected, "held in a MAP block");

  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 100, 50, 30);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "held in a MAP block, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "held in a MAP block, global");
endtask

// ---------------------------------------------------------------------------
// ENABLE cleared in the receive drain after a timeout in GO

localparam int STOP_GO_SETTLE = 600;
localparam int STOP_GO_POLL_FROM = 4060;
localparam int STOP_GO_POLL_TO = 4180;
localparam int STOP_BUILD_AHEAD = TB_PHY_LATENCY + TB_FLIT_BEATS - 1;
// The host reads each lane two words behind the newest, so let a few words
// follow the READY control word before the hold
localparam int STOP_READY_HOLD_WORD = 8;

// Disable the port until the host trains again, then enable it at a fixed
// phase of the host's training blocks, so that every attempt of the test
// locks, and times out, at the same cycle after the write. enabled is the
// first access cycle of the write.
task automatic stop_enable_aligned(int host, output longint enabled);
  apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
  link_wait_down(host, 2000);
  repeat (STOP_GO_SETTLE) @(posedge clk);
  while (`JPM_STOP_GET(host, tx_mode) != 0 || `JPM_STOP_GET(host, tx_block_word) != 0) @(negedge clk);
  stop_watch_ctrl(host, 1);
  @(posedge clk);
  apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
  enabled = stop_write_cycle.size() > 0 ? stop_write_cycle[0] : -1;
endtask

// Hold the port's transmit PHY inside its first READY block, some words
// after its control word, so that the host takes the READY and the port's GO
// never leaves
task automatic stop_stall_in_ready(int host, output bit ok);
  int position = -1;
  bit ready_block = 0;
  longint start = cycle;
  ok = 0;
  forever begin
    bit [63:0] word;
    @(negedge clk);
    if (cycle - start > STOP_SHORT_TIMEOUT) begin
      fail($sformatf("port %0d: no READY block at the transmit pins in %0d cycles", host, cycle - start));
      return;
    end
    if (tx_phy_ready[host] !== 1'b1 || tx_valid[host][0] !== 1'b1) continue;
    word = tx_data[host][0];
    if (word === TB_MARKER) position = 0;
    else if (position >= 0) position++;
    if (position == 1) ready_block = tb_ctrl_valid(word, 0) && word[6:4] == TB_TS_READY;
    if (ready_block && position == STOP_READY_HOLD_WORD) begin
      `JPM_STOP_DO(host, stall_block(STOP_STALL_FOREVER))
      progress($sformatf("port %0d: transmit PHY not ready from cycle %0d, inside its first READY block, host in state %0d",
                         host, cycle + 1, `JPM_STOP_GET(host, train_state)));
      ok = 1;
      return;
    end
  end
endtask

// Have the host build a malformed flit whose last beat reaches the pins in
// a given cycle, moving the build by up to three gap cycles
task automatic stop_malformed_at(int host, longint last_beat, output bit ok);
  longint build = last_beat - STOP_BUILD_AHEAD;
  int sent_before = `JPM_STOP_GET(host, malformed_sent);
  ok = 0;
  forever begin
    longint ahead;
    @(negedge clk);
    ahead = build - (cycle + 1);
    if (ahead < 0) begin
      fail($sformatf("port %0d: too late to build a flit whose last beat is at the pins in cycle %0d, host in state %0d sending %s",
                     host, last_beat, `JPM_STOP_GET(host, train_state), `JPM_STOP_GET(host, tx_mode) ? "flits" : "blocks"));
      return;
    end
    if (`JPM_STOP_GET(host, tx_mode) != 1 || `JPM_STOP_GET(host, tx_word) != 0 || ahead > 3) continue;
    if (ahead > 0) `JPM_STOP_DO(host, pause(int'(ahead)))
    `JPM_STOP_DO(host, inject_malformed(STOP_MALFORMED_OPCODE_15))
    break;
  end
  while (`JPM_STOP_GET(host, malformed_sent) == sent_before) @(negedge clk);
  if (`JPM_STOP_GET(host, bad_flit_pin) != last_beat)
    fail($sformatf("port %0d: malformed flit's last beat at the pins in cycle %0d, not %0d", host,
                   `JPM_STOP_GET(host, bad_flit_pin), last_beat));
  else ok = 1;
endtask

// Let the transmit PHY go and have the host train again, as its own attempt
// timer would later, then wait for the link
task automatic stop_go_round_end(int host, bit failed, string label);
  `JPM_STOP_DO(host, stall_block(0))
  `JPM_STOP_DO(host, retrain("the port's attempt timed out in GO"))
  if (failed) begin
    stop_recover(host);
  end else begin
    longint waited;
    link_port_t port;
    link_wait_up(host, LINK_UP_CYCLES, waited);
    link_wait_port_active(host, port);
    if (port.state != STOP_STATE_ACTIVE || !port.session)
      fail($sformatf("%s: port %0d state %0d session %0d, expected ACTIVE with its session", label, host,
                     port.state, port.session));
  end
  spec_clear_all_records();
endtask

// Expected: an attempt that times out in GO lets its receiver go on for six
// cycles, so a malformed flit whose last beat reaches the pins no later than
// the second cycle after the first cycle that reads TRAIN fail-stops the
// port within 64 cycles of that beat. A clear of ENABLE inside that drain,
// or just before the timeout with the flit inside its own bound, cuts
// nothing short. Each point places the flit and the clear by cycles from the
// write that enabled the port, whose timing repeats from attempt to attempt.
task automatic test_stop_timeout_clear();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  longint last_go = -1;
  longint first_train = 1000000;
  // Last beat and the cycle at whose end ENABLE is cleared, from the first TRAIN read
  int beat_at[5] = '{2, 2, 0, 2, 6};
  int clear_at[5] = '{1, -1, -4, 3, 1};
  string outcomes = "";
  stop_start(host, 0);
  apb_write(STOP_TRAIN_TIMEOUT, 32'(STOP_SHORT_TIMEOUT));
  apb_write(STOP_RETRAIN_THRESH, 32'(STOP_MANY_EVENTS));
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_STOP_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);

  // Find the first cycle that reads TRAIN after the timeout, polling on a different bus phase each time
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
    progress($sformatf("calibration %0d: enabled in cycle %0d, last other state read %0d after it, TRAIN first read %0d after it, host sending %s",
                       phase, enabled, seen_go, seen_train, `JPM_STOP_GET(host, tx_mode) ? "flits" : "blocks"));
    if (`JPM_STOP_GET(host, tx_mode) != 1)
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
    bit [31:0] stops_before;
    bit ok;
    link_port_t port;
    string label = $sformatf("last beat at T+%0d, clear at the end of T%s%0d", beat_at[k], clear_at[k] < 0 ? "-" : "+",
                             clear_at[k] < 0 ? -clear_at[k] : clear_at[k]);
    string outcome;
    spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
    stop_enable_aligned(host, enabled);
    stop_stall_in_ready(host, ok);
    if (!ok) return;
    last_beat = enabled + first_train + beat_at[k];
    target = enabled + first_train + clear_at[k];
    stop_malformed_at(host, last_beat, ok);
    if (!ok) return;
    while (cycle < target - 2) @(negedge clk);
    stop_watch_ctrl(host, 1);
    @(posedge clk);
    apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
    if (stop_write_cycle.size() == 0 || stop_write_cycle[0] != target)
      fail($sformatf("%s: the write did not take effect at the end of cycle %0d", label, target));
    stop_poll(host, last_beat + TB_FAIL_STOP_LIMIT + STOP_POLL_SLACK, last_active, first_other, first_failed, port);
    progress($sformatf("%s: T is cycle %0d, last beat in cycle %0d, state %0d reason %0d, FAILED first read in cycle %0d",
                       label, enabled + first_train, last_beat, port.state, port.reason, first_failed));
    if (beat_at[k] <= 2 && (first_failed < 0 || first_failed > last_beat + TB_FAIL_STOP_LIMIT))
      fail($sformatf("%s: port %0d reads state %0d, expected FAILED within %0d cycles of the malformed flit's last beat in cycle %0d",
                     label, host, port.state, TB_FAIL_STOP_LIMIT, last_beat));
    if (first_failed >= 0) begin
      outcome = "FAILED";
      stop_expect_stop(host, LINK_REASON_MALFORMED, stops_before, label);
      outcomes = {outcomes, " ", label, ":", outcome};
      stop_go_round_end(host, 1, label);
    end else begin
      longint seen;
      outcome = $sformatf("state %0d", port.state);
      outcomes = {outcomes, " ", label, ":", outcome};
      apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
      `JPM_STOP_DO(host, stall_block(0))
      `JPM_STOP_DO(host, retrain("the port's attempt timed out in GO"))
      gap_wait_failed(host, STOP_REPLAY_STOP, seen);
      if (seen >= 0) stop_expect_stop(host, LINK_REASON_MALFORMED, stops_before, {label, ", replayed in the next attempt"});
      stop_recover(host);
      spec_clear_all_records();
    end
  end
  progress($sformatf("port %0d outcomes:%s", host, outcomes));

  link_stop_traffic();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(ERRQ_GLOBAL, "timeout and clear, global");
  spec_check_undisturbed(others, counts_before, agent_before, "timeout and clear");
endtask

task automatic run_stop_test(string name, output bit handled);
  handled = 1;
  case (name)
    "stop_retrain_held": test_stop_retrain_held();
    "stop_retrain_held_x4": test_stop_retrain_held_x4();
    "stop_fail_ready": test_stop_fail_ready();
    "stop_fail_ready_x4": test_stop_fail_ready_x4();
    "stop_clear_bound": test_stop_clear_bound();
    "stop_clear_bound_x4": test_stop_clear_bound_x4();
    "stop_clear_enable": test_stop_clear_enable();
    "stop_retrain_malformed": test_stop_retrain_malformed();
    "stop_map_held": test_stop_map_held();
    "stop_timeout_clear": test_stop_timeout_clear();
    default: handled = 0;
  endcase
endtask

`undef JPM_STOP_DO
`undef JPM_STOP_GET
