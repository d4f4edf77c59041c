// Port pair testbench

module tb_link_port;
  import jpm_pkg::*;
  import jpm_lane_pkg::*;

  localparam int LATENCY = 40;
  localparam int SIDES = 2;
  localparam int SIDE_A = 0;
  localparam int SIDE_B = 1;
  localparam int TIMEOUT = 4096;
  localparam int UP_LIMIT = 20000;
  localparam int FAIL_BOUND = 64;
  localparam int FIRST_OFFSET = -8;
  localparam int LAST_OFFSET = 6;
  localparam int MAX_SKEW = 96;  // UI between lanes
  // A cleared port sends its last word two cycles after the clear takes effect
  localparam int QUIET_AFTER = 2;
  // The clear takes effect in cycle clear_at + 1, as the register takes a write at the end of
  // its first access cycle, so clear_at stands for that cycle. A flit whose last beat is at
  // the pins by its fourth cycle after is handled, and a later one is dropped.
  localparam int HANDLED_OFFSET = -4;
  localparam int GO_BLOCK_ROUNDS = 6;
  // Held PHY: the clear follows the hold, ENABLE returns and then the PHY, as reported
  localparam int HOLD_TO_CLEAR = 20;
  localparam int HOLD_TO_ENABLE = 420;
  localparam int HOLD_TO_READY = 720;
  localparam int READY_TO_FIRST_WORD = 4;
  localparam int FAILED_QUIET = 500;
  localparam int LONG_TIMEOUT = 16384;
  // A timeout in GO: the receiver handles a flit whose last beat reaches the pins by the
  // second cycle after the first cycle in TRAIN
  localparam int TIMEOUT_HANDLED = 2;
  localparam int TIMEOUT_FIRST = -8;
  localparam int TIMEOUT_LAST = 5;
  localparam int SMALL_TIMEOUT_RUN = 300;
  localparam int CLEAR_HOLD = 100;
  // Marker held across a change of training state: B times out this much later than A, so
  // that it still waits in READY or GO when A's held block arrives
  localparam int PARTNER_LATE = 1024;
  localparam int MARKER_SETTLE = 8;
  localparam int GO_RELEASE_DELAYS[5] = '{0, 1, 2, 7, 30};
  localparam int CTL_STATE_LO = 4;
  localparam int CTL_STATE_W = 3;
  localparam int CTL_LANE_W = 4;
  localparam int CTL_MESSAGE_W = 48;
  localparam logic [15:0] CTL_POLY = 16'h1021;

  typedef struct packed {
    logic [NUM_LANES-1:0]             valid;
    logic [NUM_LANES-1:0][LANE_W-1:0] data;
  } lane_words_t;

  // Clock and reset
  logic clk;
  logic rst_n;
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Ports under test
  cfg_t cfg;
  cfg_t side_cfg[SIDES];
  int train_timeout_of[SIDES];
  logic [SIDES-1:0] enable;
  logic [SIDES-1:0] tx_ready;
  logic [SIDES-1:0] tx_hold;
  // B's PHY presents gap_after gap cycles from cycle gap_from when asked
  int gap_after;
  longint gap_from;
  logic hold_a_in_go;
  logic [NUM_LANES-1:0] stuck;
  lane_words_t tx_words[SIDES];
  lane_words_t rx_words[SIDES];
  logic [SIDES-1:0] rsp_valid;
  rsp_t rsp;
  logic [SIDES-1:0] rsp_ready;
  logic [SIDES-1:0] fail_stop;
  link_status_t status[SIDES];
  port_events_t events[SIDES];

  // Give a side its own training timeout when asked
  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      side_cfg[s] = cfg;
      if (train_timeout_of[s] != 0) side_cfg[s].train_timeout = 16'(train_timeout_of[s]);
    end
  end

  // Hold A's PHY on the first marker that A chose in a given state. A marker shows in the
  // cycle after it is chosen, so A's state in the previous cycle names its block. A hold
  // is armed while more are asked than caught.
  int marker_holds_asked;
  int marker_holds_caught = 0;
  logic marker_hold_armed;
  logic [3:0] marker_hold_state;
  logic [3:0] a_state_r;
  logic marker_catch;

  assign marker_hold_armed = marker_holds_asked != marker_holds_caught;
  assign marker_catch = marker_hold_armed && a_state_r == marker_hold_state && tx_words[SIDE_A].valid == '1
      && tx_words[SIDE_A].data[0] == TRAIN_MARKER;

  // Hold a transmit PHY while asked, and A's from its entry into GO until released
  always @(posedge clk) begin
    a_state_r <= status[SIDE_A].state;
    if (hold_a_in_go && status[SIDE_A].state == LS_GO) tx_hold[SIDE_A] <= 1'b1;
    if (marker_catch) begin
      tx_hold[SIDE_A] <= 1'b1;
      marker_holds_caught <= marker_holds_asked;
    end
  end

  assign tx_ready[SIDE_A] = !tx_hold[SIDE_A] && !(hold_a_in_go && status[SIDE_A].state == LS_GO)
      && !marker_catch;
  assign tx_ready[SIDE_B] = !tx_hold[SIDE_B] && !(gap_from >= 0 && cycle >= gap_from && cycle < gap_from + gap_after);

  // Record the first two words that A's PHY takes once asked, with A's state in the cycle
  // that each is taken and in the cycle before
  logic taken_watch;
  int taken_count;
  lane_words_t taken_words[2];
  logic [3:0] taken_state[2];
  logic [3:0] taken_state_before[2];

  always @(posedge clk) begin
    if (!taken_watch) begin
      taken_count <= 0;
    end else if (tx_ready[SIDE_A] && tx_words[SIDE_A].valid != '0 && taken_count < 2) begin
      taken_words[taken_count] <= tx_words[SIDE_A];
      taken_state[taken_count] <= status[SIDE_A].state;
      taken_state_before[taken_count] <= a_state_r;
      taken_count <= taken_count + 1;
    end
  end

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    jpm_port u_port (
        .i_clk              (clk),
        .i_rst_n            (rst_n),
        .i_cfg              (side_cfg[s]),
        .i_enable           (enable[s]),
        .i_rx_data          (rx_words[s].data),
        .i_rx_valid         (rx_words[s].valid),
        .i_rx_phy_ready     (1'b1),
        .o_tx_data          (tx_words[s].data),
        .o_tx_valid         (tx_words[s].valid),
        .i_tx_phy_ready     (tx_ready[s]),
        .o_req_valid        (),
        .o_req              (),
        .i_req_ready        (1'b1),
        .i_wdb_release_valid(1'b0),
        .i_wdb_release_slot ('0),
        .i_wdb_rd_valid     (1'b0),
        .i_wdb_rd_slot      ('0),
        .i_wdb_rd_last      (1'b0),
        .o_wdb_rd_data      (),
        .o_wdb_rd_mask      (),
        .o_wdb_rd_error     (),
        .i_rsp_valid        (rsp_valid[s]),
        .i_rsp              (rsp),
        .o_rsp_ready        (rsp_ready[s]),
        .o_egr_valid        (),
        .o_egr_port         (),
        .o_egr_slot         (),
        .i_egr_ready        (1'b1),
        .i_egr_data_valid   (1'b0),
        .i_egr_data         ('0),
        .i_egr_poison       (1'b0),
        .o_snoop_ans_valid  (),
        .o_snoop_ans        (),
        .o_snoop_ans_pending(),
        .i_snoop_valid      (1'b0),
        .i_snoop            ('0),
        .o_snoop_ready      (),
        .i_snoop_drop_valid (1'b0),
        .i_snoop_drop_slot  ('0),
        .i_coh_fail         (1'b0),
        .i_coh_reason       ('0),
        .o_flit_running     (),
        .o_snoop_credit_full(),
        .o_snoop_data_held  (),
        .o_fail_stop        (fail_stop[s]),
        .o_prbs_count       (),
        .o_status           (status[s]),
        .o_events           (events[s]),
        .o_err_valid        (),
        .o_err              (),
        .o_sram_sec         (),
        .o_ingress_sec      (),
        .o_credit_room      ()
    );
  end

  // Cable, with the control words of B's GO block broken on every lane while asked, and
  // lanes toward A skewed by whole bits. A PHY that is not ready sends a gap, and a stuck
  // lane carries zeros both ways.
  lane_words_t to_a[LATENCY];
  lane_words_t to_b[LATENCY];
  lane_words_t b_sent;
  lane_words_t b_out;
  lane_words_t a_out;
  logic b_taken;
  lane_words_t b_prev_r[2];
  logic break_go;
  logic b_marker_r;
  int skew[NUM_LANES];
  int max_skew;
  // Lanes in use under the lane map that the stuck lanes give, and the largest skew among
  // them, which places the last beat of a flit at A's pins
  logic [NUM_LANES-1:0] in_use;
  int pin_skew;
  int out_lag;

  always_comb begin
    logic [3*LANE_W-1:0] history;
    b_sent = tx_words[SIDE_B];
    b_out  = b_sent;
    b_taken = tx_ready[SIDE_B] && |tx_words[SIDE_B].valid;
    a_out = tx_words[SIDE_A];
    if (!tx_ready[SIDE_A]) a_out.valid = '0;
    if (!tx_ready[SIDE_B]) b_out.valid = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (break_go && b_marker_r && status[SIDE_B].state == LS_GO) begin
        b_sent.data[l][20] = !b_sent.data[l][20];
      end
      history = {b_sent.data[l], b_prev_r[0].data[l], b_prev_r[1].data[l]};
      b_out.data[l] = history[2*LANE_W-skew[l]+:LANE_W];
      if (stuck[l]) begin
        b_out.data[l] = '0;
        a_out.data[l] = '0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_marker_r <= 1'b0;
      b_prev_r[0] <= '0;
      b_prev_r[1] <= '0;
      for (int i = 0; i < LATENCY; i++) begin
        to_a[i] <= '0;
        to_b[i] <= '0;
      end
    end else begin
      if (b_taken) b_marker_r <= tx_words[SIDE_B].data[0] == TRAIN_MARKER;
      if (b_taken) begin
        b_prev_r[0] <= b_sent;
        b_prev_r[1] <= b_prev_r[0];
      end
      to_a[0] <= b_out;
      to_b[0] <= a_out;
      for (int i = 1; i < LATENCY; i++) begin
        to_a[i] <= to_a[i-1];
        to_b[i] <= to_b[i-1];
      end
    end
  end

  assign rx_words[SIDE_A] = to_a[LATENCY-1];
  assign rx_words[SIDE_B] = to_b[LATENCY-1];

  int errors;
  int cut_flits;
  int marker_rounds;
  int far;
  string test_name;

  function automatic void fail(input string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Reset both ports and release side B a few cycles after side A
  task automatic restart(input int b_delay);
    rst_n <= 1'b0;
    enable <= '0;
    rsp_valid <= '0;
    break_go <= 1'b0;
    tx_hold <= '0;
    gap_from = -1;
    hold_a_in_go <= 1'b0;
    taken_watch <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    enable[SIDE_A] <= 1'b1;
    repeat (b_delay + 1) @(posedge clk);
    enable[SIDE_B] <= 1'b1;
  endtask

  task automatic wait_active(input int side, input int limit, output bit up);
    longint start = cycle;
    up = 1'b0;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (status[side].state == LS_ACTIVE) begin
        up = 1'b1;
        return;
      end
    end
  endtask

  // Lose B's GO at A, so that A times out in GO while B runs ACTIVE
  task automatic run_go_timeout(input int round);
    bit up;
    int attempts = 0;
    longint timed_out;
    longint first_word = -1;

    restart(round);
    break_go <= 1'b1;
    wait_active(SIDE_B, UP_LIMIT, up);
    if (!up) begin
      fail($sformatf("round %0d: B never reached ACTIVE on the first attempt", round));
      return;
    end
    if (status[SIDE_A].state != LS_GO) fail($sformatf("round %0d: A is in state %0d, not GO", round,
                                                      status[SIDE_A].state));
    $display("cycle %0d: round %0d, B active, A waits in GO", cycle, round);

    // Wait for A's timeout and the next attempt
    while (status[SIDE_A].state != LS_TRAIN) begin
      @(posedge clk);
      if (status[SIDE_A].state == LS_ACTIVE || fail_stop[SIDE_A]) begin
        fail($sformatf("round %0d: A left GO in state %0d without a timeout", round, status[SIDE_A].state));
        return;
      end
    end
    timed_out = cycle;
    break_go <= 1'b0;
    if (g_side[SIDE_A].u_port.u_lane.u_tx.beat_cnt_r != '0) cut_flits++;
    $display("cycle %0d: round %0d, A timed out in GO at lane beat %0d", cycle, round,
             g_side[SIDE_A].u_port.u_lane.u_tx.beat_cnt_r);

    // Expect training blocks from A and the link up in that attempt
    while (status[SIDE_A].state != LS_ACTIVE && cycle - timed_out < UP_LIMIT) begin
      @(posedge clk);
      if (events[SIDE_A].train_attempt) attempts++;
      if (first_word < 0 && tx_words[SIDE_A].valid == '1 && tx_words[SIDE_A].data[0] == TRAIN_MARKER)
        first_word = cycle;
      if (fail_stop[SIDE_A]) break;
    end
    if (first_word < 0) fail($sformatf("round %0d: A sent no training block after the timeout", round));
    else $display("cycle %0d: round %0d, first marker from A %0d cycles after the timeout", cycle, round,
                  first_word - timed_out);
    if (status[SIDE_A].state != LS_ACTIVE)
      fail($sformatf("round %0d: A not ACTIVE %0d cycles after the timeout, state %0d", round, UP_LIMIT,
                     status[SIDE_A].state));
    else if (attempts != 0)
      fail($sformatf("round %0d: A needed %0d more attempts after the one that followed the timeout", round,
                     attempts));
    else $display("cycle %0d: round %0d, A up again %0d cycles after the timeout", cycle, round,
                  cycle - timed_out);
  endtask

  // Time A out a few cycles after it enters GO, before its first flit, with a timeout
  // taken from a first run of the same attempt
  task automatic run_go_block_timeout(input int after_go);
    bit up;
    int attempts = 0;
    int to_go;
    bit go_sent;
    longint timed_out;
    longint stopped = -1;
    longint first_word = -1;

    restart(0);
    break_go <= 1'b1;
    while (status[SIDE_A].state != LS_GO) @(posedge clk);
    to_go = int'(g_side[SIDE_A].u_port.u_ltsm.u_train.attempt_r);

    // Run the attempt again with the timeout just after GO
    cfg.train_timeout = 16'(to_go + after_go);
    restart(0);
    break_go <= 1'b1;
    while (status[SIDE_A].state != LS_GO) @(posedge clk);
    while (status[SIDE_A].state != LS_TRAIN) begin
      @(posedge clk);
      if (status[SIDE_A].state inside {LS_ACTIVE, LS_FAILED}) begin
        fail($sformatf("%0d after GO: A reached state %0d instead of a timeout", after_go, status[SIDE_A].state));
        return;
      end
    end
    timed_out = cycle;
    cfg.train_timeout = 16'(TIMEOUT);
    break_go <= 1'b0;
    $display("cycle %0d: %0d after GO, A timed out with its lane at block word %0d, GO block %0d, in flit mode %0d",
             cycle, after_go, g_side[SIDE_A].u_port.u_lane.u_tx.word_r, g_side[SIDE_A].u_port.u_lane.u_tx.go_block_r,
             g_side[SIDE_A].u_port.u_lane.u_tx.state_r == 2'd2);
    if (g_side[SIDE_A].u_port.u_lane.u_tx.state_r == 2'd2)
      fail($sformatf("%0d after GO: A had started its flits before the timeout", after_go));

    // B waits in GO for its own timeout unless A's GO block had begun
    go_sent = g_side[SIDE_A].u_port.u_lane.u_tx.go_block_r;

    // Expect the flit layer off at the end of the block in progress, with no beat taken
    while (stopped < 0 && cycle - timed_out < 2 * (1 << BLOCK_POS_W)) begin
      @(posedge clk);
      if (g_side[SIDE_A].u_port.tx_beat_valid && g_side[SIDE_A].u_port.tx_beat_ready)
        fail($sformatf("%0d after GO: A sent a flit beat after the timeout", after_go));
      if (!g_side[SIDE_A].u_port.tx_active) stopped = cycle;
    end
    if (stopped < 0) fail($sformatf("%0d after GO: the transmit flit layer still runs %0d cycles after the timeout",
                                    after_go, cycle - timed_out));
    else $display("cycle %0d: %0d after GO, transmit flit layer off %0d cycles after the timeout", cycle, after_go,
                  stopped - timed_out);

    // Expect training blocks from A and the link up in that attempt
    while (status[SIDE_A].state != LS_ACTIVE && cycle - timed_out < UP_LIMIT) begin
      @(posedge clk);
      if (events[SIDE_A].train_attempt) attempts++;
      if (first_word < 0 && tx_words[SIDE_A].valid == '1 && tx_words[SIDE_A].data[0] == TRAIN_MARKER)
        first_word = cycle;
      if (fail_stop[SIDE_A]) break;
    end
    if (first_word < 0) fail($sformatf("%0d after GO: A sent no training block after the timeout", after_go));
    if (status[SIDE_A].state != LS_ACTIVE)
      fail($sformatf("%0d after GO: A in state %0d after %0d more attempts", after_go, status[SIDE_A].state, attempts));
    else if (go_sent && attempts != 0)
      fail($sformatf("%0d after GO: A needed %0d more attempts, though B had its GO", after_go, attempts));
    else $display("cycle %0d: %0d after GO, A up again %0d cycles after the timeout", cycle, after_go,
                  cycle - timed_out);
  endtask

  // Give the physical lanes that carry flit words under a lane map
  function automatic logic [NUM_LANES-1:0] lanes_of(input lane_cfg_t lanes);
    logic [NUM_LANES-1:0] used = '0;
    for (int i = 0; i < NUM_LOGICAL_LANES; i++) begin
      if (!lanes.x4 || (i >= NUM_LOGICAL_LANES / 2) == lanes.x4_upper) used[physical_of(i, lanes)] = 1'b1;
    end
    return used;
  endfunction

  // Apply the width rule to a set of bad lanes
  function automatic lane_cfg_t width_of(input logic [NUM_LANES-1:0] bad);
    lane_cfg_t lanes = '0;
    int low = -1;
    int high = -1;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (bad[l]) begin
        if (low < 0) low = l;
        high = l;
      end
    end
    lanes.skip_valid = 1'b1;
    lanes.skip_lane = LANE_ID_W'(high < 0 ? NUM_LANES - 1 : high);
    if ($countones(bad) == 2) begin
      lanes.x4 = 1'b1;
      lanes.x4_upper = low < NUM_LOGICAL_LANES / 2;
    end
    return lanes;
  endfunction

  // Check that A runs on the lanes that the skews were drawn for
  function automatic void check_lane_map(input string name);
    if (lanes_of(status[SIDE_A].lanes) != in_use)
      fail($sformatf("%s: A uses lanes %b, expected %b", name, lanes_of(status[SIDE_A].lanes), in_use));
  endfunction

  // Let B send a completion, which no host may send to the chip, and give the cycle in which
  // the last beat of its flit is whole at A's pins on every lane in use. B's PHY presents a
  // gap after the flit's last lane word when asked.
  task automatic send_malformed(output longint last_pin);
    int beats = 0;
    longint last_word;
    last_pin = -1;
    rsp_valid[SIDE_B] <= 1'b1;
    while (last_pin < 0) begin
      @(posedge clk);
      if (rsp_ready[SIDE_B]) rsp_valid[SIDE_B] <= 1'b0;
      if (g_side[SIDE_B].u_port.tx_beat_valid && g_side[SIDE_B].u_port.tx_beat_ready) begin
        if (g_side[SIDE_B].u_port.tx_beat_sof) begin
          beats = g_side[SIDE_B].u_port.tx_beat[1:0] == FT_DATA ? 1 : 0;
        end else if (beats != 0) begin
          beats++;
        end
        if (beats == BEATS_PER_FLIT) begin
          last_word = cycle + (status[SIDE_B].lanes.x4 ? 2 : 1);
          last_pin = last_word + LATENCY + (pin_skew + LANE_W - 1) / LANE_W;
          gap_from = last_word + 1;
        end
      end
    end
  endtask

  // Clear A's ENABLE around the arrival of a malformed flit from B
  task automatic run_disable_malformed(input int offset);
    bit up;
    longint last_pin;
    longint clear_at;
    longint failed = -1;

    restart(0);
    wait_active(SIDE_A, UP_LIMIT, up);
    if (up) wait_active(SIDE_B, UP_LIMIT, up);
    if (!up) begin
      fail($sformatf("offset %0d: the link never came up", offset));
      return;
    end
    repeat (100 + $urandom_range(3)) @(posedge clk);
    check_lane_map($sformatf("offset %0d", offset));
    send_malformed(last_pin);

    // Clear so that it takes effect at the end of cycle last_pin + offset
    clear_at = last_pin + offset;
    while (cycle < clear_at) @(posedge clk);
    enable[SIDE_A] <= 1'b0;
    while (cycle < last_pin + FAIL_BOUND) begin
      @(posedge clk);
      if (failed < 0 && fail_stop[SIDE_A]) failed = cycle;
      if (failed < 0 && cycle > clear_at + QUIET_AFTER && tx_words[SIDE_A].valid != '0)
        fail($sformatf("offset %0d: A sent lane words %0d cycles after the clear", offset, cycle - clear_at));
    end

    if (failed >= 0) begin
      $display("cycle %0d: offset %0d, A fail-stopped %0d cycles after the last beat, reason %0d", cycle, offset,
               failed - last_pin, status[SIDE_A].reason);
      if (status[SIDE_A].reason != FS_MALFORMED)
        fail($sformatf("offset %0d: fail-stop reason %0d, expected malformed", offset, status[SIDE_A].reason));
      if (offset < HANDLED_OFFSET)
        fail($sformatf("offset %0d: the last beat reached the pins after the bound of the clear, and A fail-stopped",
                       offset));
    end else begin
      $display("cycle %0d: offset %0d, A reads state %0d", cycle, offset, status[SIDE_A].state);
      if (offset >= HANDLED_OFFSET)
        fail($sformatf("offset %0d: the last beat reached the pins within the bound of the clear, and A is not FAILED",
                       offset));
      else if (status[SIDE_A].state != LS_DISABLED)
        fail($sformatf("offset %0d: A is in state %0d, expected DISABLED", offset, status[SIDE_A].state));
    end
  endtask

  // Give the physical lane that carries a logical lane
  function automatic int physical_of(input int logical, input lane_cfg_t lanes);
    return lanes.skip_valid && logical >= int'(lanes.skip_lane) ? logical + 1 : logical;
  endfunction

  task automatic wait_both_active(output bit up);
    wait_active(SIDE_A, UP_LIMIT, up);
    if (up) wait_active(SIDE_B, UP_LIMIT, up);
  endtask

  // Hold A's transmit PHY while it holds a given lane word of a flit, then clear ENABLE, or
  // fail-stop A, before the PHY takes words again
  task automatic run_ready_hold(input int word, input bit through_fail);
    bit up;
    bit x4;
    int beat = -1;
    int lane;
    int loud = 0;
    int taken = 0;
    logic [BEAT_W-1:0] held_beat;
    logic [LANE_W-1:0] held_word;
    longint held;
    longint stopped = -1;
    longint ready_at;
    longint first_word = -1;
    bit session_a;
    bit session_b;
    string name;

    name = $sformatf("%s, word %0d", through_fail ? "fail-stop" : "clear", word);
    restart(0);
    wait_both_active(up);
    if (!up) begin
      fail($sformatf("%s: the link never came up", name));
      return;
    end
    repeat (100 + $urandom_range(7)) @(posedge clk);
    x4 = status[SIDE_A].lanes.x4;
    session_a = status[SIDE_A].session;
    session_b = status[SIDE_B].session;

    // Find the beat that carries the word, and hold the PHY from the cycle the lane shows it
    while (beat != (x4 ? word / 2 : word)) begin
      @(posedge clk);
      if (g_side[SIDE_A].u_port.tx_beat_valid && g_side[SIDE_A].u_port.tx_beat_ready) begin
        beat = g_side[SIDE_A].u_port.tx_beat_sof ? 0 : beat >= 0 ? beat + 1 : -1;
        held_beat = g_side[SIDE_A].u_port.tx_beat;
      end
    end
    if (x4 && word % 2 == 1) @(posedge clk);
    tx_hold[SIDE_A] <= 1'b1;
    @(posedge clk);
    held = cycle;

    // Expect the word on the first lane in use
    lane = physical_of(x4 && status[SIDE_A].lanes.x4_upper ? 4 : 0, status[SIDE_A].lanes);
    held_word = held_beat[(x4 && word % 2 == 1 ? 4 : 0)*LANE_W+:LANE_W];
    if (!(tx_words[SIDE_A].valid[lane] && tx_words[SIDE_A].data[lane] == held_word))
      fail($sformatf("%s: the PHY was held without the word on lane %0d", name, lane));
    $display("cycle %0d: %s, x4 %0d, A's PHY held", cycle, name, x4);

    if (!through_fail) begin
      // Clear ENABLE, and set it again before the PHY is ready
      while (cycle < held + HOLD_TO_CLEAR) @(posedge clk);
      enable[SIDE_A] <= 1'b0;
      stopped = cycle;
      while (cycle < held + HOLD_TO_ENABLE) begin
        @(posedge clk);
        if (cycle > stopped + QUIET_AFTER && tx_words[SIDE_A].valid != '0) loud++;
      end
      if (status[SIDE_A].state != LS_DISABLED)
        fail($sformatf("%s: A is in state %0d after the clear, not DISABLED", name, status[SIDE_A].state));
      enable[SIDE_A] <= 1'b1;
      while (cycle < held + HOLD_TO_READY) @(posedge clk);
    end else begin
      // Let B send a completion, which fail-stops A
      while (cycle < held + HOLD_TO_CLEAR) @(posedge clk);
      rsp_valid[SIDE_B] <= 1'b1;
      while (stopped < 0 && cycle < held + HOLD_TO_READY) begin
        @(posedge clk);
        if (rsp_ready[SIDE_B]) rsp_valid[SIDE_B] <= 1'b0;
        if (fail_stop[SIDE_A]) stopped = cycle;
      end
      if (stopped < 0) begin
        fail($sformatf("%s: A did not fail-stop", name));
        return;
      end
      while (cycle < stopped + HOLD_TO_READY - HOLD_TO_ENABLE) begin
        @(posedge clk);
        if (cycle > stopped + 1 && tx_words[SIDE_A].valid != '0) loud++;
      end
    end
    if (loud != 0) fail($sformatf("%s: A offered lane words in %0d cycles after it stopped", name, loud));

    // Let the PHY take words again
    tx_hold[SIDE_A] <= 1'b0;
    ready_at = cycle;
    if (through_fail) begin
      while (cycle < ready_at + FAILED_QUIET) begin
        @(posedge clk);
        if (tx_ready[SIDE_A] && tx_words[SIDE_A].valid != '0) taken++;
      end
      if (taken != 0) fail($sformatf("%s: the PHY took %0d words from the fail-stopped port", name, taken));
      if (status[SIDE_A].state != LS_FAILED) fail($sformatf("%s: A left FAILED", name));

      // Restart both ports, as the registers would
      restart(0);
      wait_both_active(up);
      if (!up) fail($sformatf("%s: the link did not come up after the restart", name));
      else $display("cycle %0d: %s, link up after the restart", cycle, name);
      return;
    end

    // Expect a training block first, then the link up with the sessions kept
    while (first_word < 0 && cycle < ready_at + READY_TO_FIRST_WORD) begin
      @(posedge clk);
      if (tx_ready[SIDE_A] && tx_words[SIDE_A].valid != '0) begin
        first_word = cycle;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (!tx_words[SIDE_A].valid[l] || tx_words[SIDE_A].data[l] != TRAIN_MARKER)
            fail($sformatf("%s: the first word after the hold is not a marker on lane %0d", name, l));
        end
      end
    end
    if (first_word < 0) begin
      fail($sformatf("%s: A sent nothing within %0d cycles of the PHY becoming ready", name,
                     READY_TO_FIRST_WORD));
    end
    while (!(status[SIDE_A].state == LS_ACTIVE && status[SIDE_B].state == LS_ACTIVE)
           && cycle - ready_at < UP_LIMIT && !fail_stop[SIDE_A]) begin
      @(posedge clk);
    end
    if (status[SIDE_A].state != LS_ACTIVE || status[SIDE_B].state != LS_ACTIVE)
      fail($sformatf("%s: link not up %0d cycles after the PHY became ready, A in state %0d, B in %0d", name,
                     cycle - ready_at, status[SIDE_A].state, status[SIDE_B].state));
    else $display("cycle %0d: %s, link up %0d cycles after the PHY became ready", cycle, name, cycle - ready_at);
    if (status[SIDE_A].session != session_a || status[SIDE_B].session != session_b)
      fail($sformatf("%s: the sessions changed", name));
    if (fail_stop != '0) fail($sformatf("%s: fail-stop", name));
  endtask

  // Time A out in GO, with its transmit PHY held since it entered GO, around the arrival of a
  // malformed flit from B. The timeout is placed from the attempt timer once the cycle of
  // the last beat is known.
  int timeout_seen[int];

  task automatic run_go_timeout_malformed(input int target);
    int offset;
    longint start;
    longint last_pin;
    longint planned;
    longint first_train = -1;
    longint failed = -1;
    bit flits_in = 1'b0;

    train_timeout_of[SIDE_A] <= LONG_TIMEOUT;
    train_timeout_of[SIDE_B] <= LONG_TIMEOUT;
    restart(0);
    hold_a_in_go <= 1'b1;

    // Wait for both sides in GO and B's flits arriving at A
    start = cycle;
    while (!(status[SIDE_B].state == LS_GO && flits_in) && cycle - start < UP_LIMIT) begin
      @(posedge clk);
      if (status[SIDE_A].state == LS_GO && g_side[SIDE_A].u_port.rx_flit_start) flits_in = 1'b1;
    end
    if (!flits_in || status[SIDE_A].state != LS_GO || status[SIDE_B].state != LS_GO) begin
      fail($sformatf("target %0d: A in state %0d, B in %0d, flits at A %0d", target, status[SIDE_A].state,
                     status[SIDE_B].state, flits_in));
      return;
    end
    check_lane_map($sformatf("target %0d", target));
    repeat ($urandom_range(3)) @(posedge clk);
    send_malformed(last_pin);

    // Time A out so that its first cycle in TRAIN falls target cycles before the last beat
    planned = last_pin - target - 1;
    train_timeout_of[SIDE_A] <= int'(g_side[SIDE_A].u_port.u_ltsm.u_train.attempt_r) + int'(planned - cycle);

    while (cycle < last_pin + FAIL_BOUND) begin
      @(posedge clk);
      if (first_train < 0 && status[SIDE_A].state == LS_TRAIN) first_train = cycle;
      if (failed < 0 && fail_stop[SIDE_A]) failed = cycle;
    end
    if (first_train < 0) begin
      fail($sformatf("target %0d: A never entered TRAIN, state %0d", target, status[SIDE_A].state));
      return;
    end
    offset = int'(last_pin - first_train);
    timeout_seen[offset] = 1;
    if (failed >= 0) begin
      $display("cycle %0d: last beat %0d cycles after the first cycle in TRAIN, A fail-stopped %0d cycles after it, reason %0d",
               cycle, offset, failed - last_pin, status[SIDE_A].reason);
      if (status[SIDE_A].reason != FS_MALFORMED)
        fail($sformatf("offset %0d: fail-stop reason %0d, expected malformed", offset, status[SIDE_A].reason));
      if (offset > TIMEOUT_HANDLED)
        fail($sformatf("offset %0d: the last beat reached the pins after the drain, and A fail-stopped", offset));
    end else begin
      $display("cycle %0d: last beat %0d cycles after the first cycle in TRAIN, A reads state %0d", cycle, offset,
               status[SIDE_A].state);
      if (offset <= TIMEOUT_HANDLED)
        fail($sformatf("offset %0d: the last beat reached the pins within the drain, and A is not FAILED", offset));
    end
  endtask

  // Count the corner cases that the drain tests must reach at A: a timeout while the
  // receive drain runs, and a clear of ENABLE that takes over a drain in TRAIN
  int drain_timeouts;
  int drain_clears;
  always @(posedge clk) begin
    if (rst_n && g_side[SIDE_A].u_port.u_ltsm.u_train.drain_r != '0) begin
      if (g_side[SIDE_A].u_port.u_ltsm.u_train.timeout) drain_timeouts <= drain_timeouts + 1;
      if (status[SIDE_A].state == LS_TRAIN && !enable[SIDE_A]) drain_clears <= drain_clears + 1;
    end
  end

  // Bring A to GO while B runs ACTIVE, by losing B's GO at A
  task automatic reach_go_alone(input string name, output bit ok);
    bit up;
    restart(0);
    break_go <= 1'b1;
    wait_active(SIDE_B, UP_LIMIT, up);
    ok = up && status[SIDE_A].state == LS_GO;
    if (!ok) fail($sformatf("%s: B in state %0d, A in %0d, expected ACTIVE and GO", name, status[SIDE_B].state,
                            status[SIDE_A].state));
  endtask

  // Expect both sides ACTIVE again, with no fail-stop
  task automatic expect_recovery(input string name);
    bit up;
    longint start = cycle;
    while (!(status[SIDE_A].state == LS_ACTIVE && status[SIDE_B].state == LS_ACTIVE) && cycle - start < UP_LIMIT)
      @(posedge clk);
    if (status[SIDE_A].state != LS_ACTIVE || status[SIDE_B].state != LS_ACTIVE || fail_stop != '0)
      fail($sformatf("%s: A in state %0d, B in %0d, fail-stop %b", name, status[SIDE_A].state,
                     status[SIDE_B].state, fail_stop));
    else $display("cycle %0d: %s, link up again after %0d cycles", cycle, name, cycle - start);
  endtask

  // Time A out every few cycles from GO and from RETRAIN, so that timeouts fall inside the
  // receive drain, then give it a usable timeout back
  task automatic run_small_timeout(input int timeout);
    bit ok;
    longint start;
    string name;
    name = $sformatf("timeout %0d", timeout);

    // From GO, while B runs ACTIVE
    reach_go_alone({name, " in GO"}, ok);
    if (!ok) return;
    train_timeout_of[SIDE_A] <= timeout;
    repeat (SMALL_TIMEOUT_RUN) @(posedge clk);
    break_go <= 1'b0;
    train_timeout_of[SIDE_A] <= 0;
    expect_recovery({name, " in GO"});

    // From RETRAIN, which silence at A starts
    tx_hold[SIDE_B] <= 1'b1;
    start = cycle;
    while (status[SIDE_A].state != LS_RETRAIN && cycle - start < UP_LIMIT && fail_stop == '0) @(posedge clk);
    if (status[SIDE_A].state != LS_RETRAIN) begin
      fail($sformatf("%s: A did not retrain on silence, state %0d", name, status[SIDE_A].state));
      return;
    end
    train_timeout_of[SIDE_A] <= timeout;
    repeat (SMALL_TIMEOUT_RUN) @(posedge clk);
    tx_hold[SIDE_B] <= 1'b0;
    train_timeout_of[SIDE_A] <= 0;
    expect_recovery({name, " in RETRAIN"});
  endtask

  // Clear A's ENABLE a few cycles after a timeout in GO, inside or just after the drain
  task automatic run_timeout_clear(input int after);
    bit ok;
    longint first_train;
    longint clear_at;
    int loud = 0;
    string name;
    name = $sformatf("clear %0d cycles into TRAIN", after);

    reach_go_alone(name, ok);
    if (!ok) return;
    train_timeout_of[SIDE_A] <= int'(g_side[SIDE_A].u_port.u_ltsm.u_train.attempt_r) + 4;
    while (status[SIDE_A].state != LS_TRAIN) @(posedge clk);
    first_train = cycle;
    train_timeout_of[SIDE_A] <= 0;
    break_go <= 1'b0;
    while (cycle < first_train + after) @(posedge clk);
    enable[SIDE_A] <= 1'b0;
    clear_at = cycle;
    while (cycle < clear_at + CLEAR_HOLD) begin
      @(posedge clk);
      if (cycle > clear_at + QUIET_AFTER && tx_words[SIDE_A].valid != '0) loud++;
    end
    if (loud != 0) fail($sformatf("%s: A offered lane words in %0d cycles after the clear", name, loud));
    if (status[SIDE_A].state != LS_DISABLED) fail($sformatf("%s: A in state %0d, not DISABLED", name,
                                                            status[SIDE_A].state));
    enable[SIDE_A] <= 1'b1;
    expect_recovery(name);
  endtask

  // CRC-16 of a control word, as CRC1 but from zero, bit 0 first
  function automatic logic [15:0] ctl_crc(input logic [CTL_MESSAGE_W-1:0] message);
    logic [15:0] crc = '0;
    for (int i = 0; i < CTL_MESSAGE_W; i++) begin
      logic feedback = message[i] ^ crc[15];
      crc = {crc[14:0], 1'b0} ^ (feedback ? CTL_POLY : 16'h0000);
    end
    return crc;
  endfunction

  // Arm the hold of A's PHY on the first marker that A chooses in a state
  task automatic hold_marker_in(input link_state_e held_in);
    marker_hold_state <= held_in;
    marker_holds_asked <= marker_holds_caught + 1;
  endtask

  task automatic wait_marker_caught(input string name, output bit caught);
    longint start = cycle;
    while (marker_hold_armed && cycle - start < UP_LIMIT) @(posedge clk);
    caught = !marker_hold_armed;
    if (!caught) begin
      fail($sformatf("%s: A chose no marker in state %0d within %0d cycles", name, marker_hold_state, UP_LIMIT));
      marker_holds_asked <= marker_holds_caught;
    end
  endtask

  // Let A's PHY take words again. Expect the held marker first, then a control word in the
  // expected state on every lane, then the link up, with B never ACTIVE while A trains.
  task automatic release_marker(input string name, input link_state_e state_at_take, input int ctl_state);
    longint ready_at;
    longint start;
    logic [LANE_W-1:0] word;
    int not_ctl = 0;
    int wrong_state = 0;
    int sent_state = -1;
    int early_b = 0;

    taken_watch <= 1'b1;
    tx_hold[SIDE_A] <= 1'b0;
    @(posedge clk);
    ready_at = cycle;
    while (taken_count < 2 && cycle < ready_at + READY_TO_FIRST_WORD) @(posedge clk);
    if (taken_count < 2) begin
      fail($sformatf("%s: the PHY took %0d words within %0d cycles of the release", name, taken_count,
                     READY_TO_FIRST_WORD));
      return;
    end

    // The held marker, then its control word
    if (taken_words[0].valid != '1 || taken_words[0].data[0] != TRAIN_MARKER)
      fail($sformatf("%s: the first word taken after the release is not the marker", name));
    if (taken_state_before[0] != state_at_take || taken_state[0] != state_at_take)
      fail($sformatf("%s: A in states %0d and %0d as its marker left, expected %0d", name, taken_state_before[0],
                     taken_state[0], state_at_take));
    for (int l = 0; l < NUM_LANES; l++) begin
      word = taken_words[1].data[l];
      if (!taken_words[1].valid[l] || ctl_crc(word[CTL_MESSAGE_W-1:0]) != word[LANE_W-1:CTL_MESSAGE_W]
          || word[CTL_LANE_W-1:0] != CTL_LANE_W'(l)) begin
        not_ctl++;
      end else if (int'(word[CTL_STATE_LO+:CTL_STATE_W]) != ctl_state) begin
        wrong_state++;
        sent_state = int'(word[CTL_STATE_LO+:CTL_STATE_W]);
      end
    end
    if (not_ctl != 0) fail($sformatf("%s: %0d lanes carry no control word after the marker", name, not_ctl));
    if (wrong_state != 0)
      fail($sformatf("%s: the control word carries state %0d on %0d lanes, expected %0d", name, sent_state,
                     wrong_state, ctl_state));
    if (not_ctl == 0 && wrong_state == 0)
      $display("cycle %0d: %s, the held block went out in state %0d on every lane", cycle, name, ctl_state);
    taken_watch <= 1'b0;

    // Expect both sides ACTIVE, and B never ACTIVE while A trains
    start = cycle;
    while (!(status[SIDE_A].state == LS_ACTIVE && status[SIDE_B].state == LS_ACTIVE) && cycle - start < UP_LIMIT
           && fail_stop == '0) begin
      @(posedge clk);
      if (status[SIDE_B].state == LS_ACTIVE && status[SIDE_A].state inside {LS_TRAIN, LS_MAP, LS_CONFIG, LS_READY})
        early_b++;
    end
    if (early_b != 0) fail($sformatf("%s: B was ACTIVE in %0d cycles while A trained", name, early_b));
    if (status[SIDE_A].state != LS_ACTIVE || status[SIDE_B].state != LS_ACTIVE || fail_stop != '0)
      fail($sformatf("%s: link not up %0d cycles after the release, A in state %0d, B in %0d, fail-stop %b", name,
                     cycle - start, status[SIDE_A].state, status[SIDE_B].state, fail_stop));
    else $display("cycle %0d: %s, link up %0d cycles after the release", cycle, name, cycle - ready_at);
  endtask

  // Hold A's PHY on the marker of its GO block until its attempt times out in GO, then let
  // it go a few cycles later. The block must leave as a TRAIN block of the new attempt.
  task automatic run_go_marker_hold(input int release_delay);
    bit caught;
    longint start;
    string name;
    name = $sformatf("GO marker, release %0d cycles after the timeout", release_delay);

    train_timeout_of[SIDE_B] <= TIMEOUT + PARTNER_LATE;
    hold_marker_in(LS_GO);
    restart(0);
    wait_marker_caught(name, caught);
    if (!caught) return;
    $display("cycle %0d: %s, A's PHY held on its GO marker, B in state %0d", cycle, name, status[SIDE_B].state);

    // Wait for the timeout in GO
    start = cycle;
    while (status[SIDE_A].state == LS_GO && cycle - start < 2 * TIMEOUT) @(posedge clk);
    if (status[SIDE_A].state != LS_TRAIN) begin
      fail($sformatf("%s: A in state %0d, expected a timeout into TRAIN", name, status[SIDE_A].state));
      return;
    end
    $display("cycle %0d: %s, A timed out in GO, B in state %0d", cycle, name, status[SIDE_B].state);
    if (!(status[SIDE_B].state inside {LS_READY, LS_GO}))
      fail($sformatf("%s: B in state %0d at A's timeout, expected READY or GO", name, status[SIDE_B].state));
    repeat (release_delay) @(posedge clk);
    release_marker(name, LS_TRAIN, TS_TRAIN);
    train_timeout_of[SIDE_B] <= 0;
    marker_rounds++;
  endtask

  // Hold A's PHY on the marker of its first block in one state until A has moved on to the
  // next, then let it go. The block must carry the later state.
  task automatic run_marker_moves(input string name, input link_state_e held_in, input link_state_e moved_to,
                                  input int ctl_state);
    bit caught;
    longint start;

    hold_marker_in(held_in);
    restart(0);
    wait_marker_caught(name, caught);
    if (!caught) return;
    $display("cycle %0d: %s, A's PHY held", cycle, name);
    start = cycle;
    while (status[SIDE_A].state == held_in && cycle - start < TIMEOUT) @(posedge clk);
    if (status[SIDE_A].state != moved_to) begin
      fail($sformatf("%s: A in state %0d, expected %0d", name, status[SIDE_A].state, moved_to));
      return;
    end
    $display("cycle %0d: %s, A moved on", cycle, name);
    repeat (MARKER_SETTLE + $urandom_range(MARKER_SETTLE)) @(posedge clk);
    release_marker(name, moved_to, ctl_state);
    marker_rounds++;
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    enable = '0;
    rsp_valid = '0;
    break_go = 1'b0;
    rsp = '0;
    rsp.tag = 8'h2A;
    cfg = '0;
    cfg.bucket_leak = 16'd256;
    cfg.bucket_thresh = 8'd8;
    cfg.retrain_leak = 24'd1048576;
    cfg.retrain_thresh = 8'd4;
    cfg.train_timeout = 16'(TIMEOUT);
    cfg.silence_timeout = 16'd1024;
    cfg.replay_timeout = 16'd512;
    train_timeout_of[SIDE_A] <= 0;
    train_timeout_of[SIDE_B] <= 0;
    drain_timeouts = 0;
    drain_clears = 0;
    tx_hold = '0;
    hold_a_in_go = 1'b0;
    marker_holds_asked = 0;
    marker_hold_state = '0;
    taken_watch = 1'b0;
    marker_rounds = 0;
    stuck = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "go_timeout";
    if (!$value$plusargs("gap_after=%d", gap_after)) gap_after = 0;
    gap_from = -1;
    for (int l = 0; l < NUM_LANES; l++) skew[l] = $urandom_range(MAX_SKEW);

    // Put the largest skew on one lane and none on another
    if ($test$plusargs("max_skew")) begin
      far = $urandom_range(NUM_LANES - 1);
      skew[far] = MAX_SKEW;
      skew[(far + 1) % NUM_LANES] = 0;
    end
    // Run at x4 on two stuck lanes when asked
    if ($test$plusargs("x4")) begin
      stuck[1] = 1'b1;
      stuck[5] = 1'b1;
    end
    in_use = lanes_of(width_of(stuck));

    // Put every lane outside the lane map out_lag UI behind the lanes in use when asked. With
    // a gap after the flit the lanes in use take no skew, so that their words are whole
    // before the gap.
    if ($value$plusargs("out_lag=%d", out_lag)) begin
      pin_skew = 0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (in_use[l]) begin
          skew[l] = gap_after != 0 ? 0 : $urandom_range(MAX_SKEW - out_lag);
          if (skew[l] > pin_skew) pin_skew = skew[l];
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!in_use[l]) skew[l] = pin_skew + out_lag;
      end
    end
    max_skew = 0;
    pin_skew = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (skew[l] > max_skew) max_skew = skew[l];
      if (in_use[l] && skew[l] > pin_skew) pin_skew = skew[l];
    end
    $display("port pair test %s, lane skew toward A up to %0d UI, %0d UI on the lanes in use %b, stuck lanes %b",
             test_name, max_skew, pin_skew, in_use, stuck);
    $display("skew in UI: %0d %0d %0d %0d %0d %0d %0d %0d %0d", skew[0], skew[1], skew[2], skew[3], skew[4], skew[5],
             skew[6], skew[7], skew[8]);
    if (gap_after != 0) $display("B's PHY presents %0d gap cycles after the malformed flit", gap_after);

    case (test_name)
      "go_timeout": begin
        cut_flits = 0;
        for (int round = 0; round < 4; round++) run_go_timeout(round);
        if (cut_flits == 0) fail("no timeout fell inside a flit");
      end
      "go_block_timeout": begin
        for (int round = 0; round < GO_BLOCK_ROUNDS; round++) run_go_block_timeout(1 + 5 * round);
      end
      "disable_malformed": begin
        for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) run_disable_malformed(offset);
      end
      "ready_hold", "ready_hold_fail": begin
        for (int word = 0; word < ($test$plusargs("x4") ? 2 : 1) * BEATS_PER_FLIT; word++)
          run_ready_hold(word, test_name == "ready_hold_fail");
      end
      "small_timeout": begin
        for (int timeout = 1; timeout <= 8; timeout++) run_small_timeout(timeout);
        run_small_timeout(20);
        $display("%0d timeouts while a receive drain ran", drain_timeouts);
        if (drain_timeouts == 0) fail("no timeout fell inside a receive drain");
      end
      "timeout_clear": begin
        for (int after = 0; after <= 8; after++) run_timeout_clear(after);
        $display("%0d clears of ENABLE while a drain ran in TRAIN", drain_clears);
        if (drain_clears == 0) fail("no clear fell inside the drain of a timeout");
      end
      "go_timeout_malformed": begin
        for (int target = TIMEOUT_FIRST; target <= TIMEOUT_LAST; target++) run_go_timeout_malformed(target);
        for (int offset = TIMEOUT_FIRST; offset <= TIMEOUT_LAST; offset++) begin
          if (!timeout_seen.exists(offset)) fail($sformatf("no run put the last beat %0d cycles after the timeout", offset));
        end
      end
      "go_marker_hold": begin
        foreach (GO_RELEASE_DELAYS[i]) run_go_marker_hold(GO_RELEASE_DELAYS[i]);
        if (marker_rounds != $size(GO_RELEASE_DELAYS)) fail("a round ended before its release");
      end
      "marker_hold_state": begin
        run_marker_moves("TRAIN marker held into MAP", LS_TRAIN, LS_MAP, TS_MAP);
        run_marker_moves("MAP marker held into CONFIG", LS_MAP, LS_CONFIG, TS_CONFIG);
        if (marker_rounds != 2) fail("a round ended before its release");
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
