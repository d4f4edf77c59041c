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
  // The clear takes effect in cycle clear_at + 1, so an offset of -2 puts the last beat at
  // the pins in the cycle after the clear
  localparam int HANDLED_OFFSET = -2;
  localparam int GO_BLOCK_ROUNDS = 6;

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
  logic [SIDES-1:0] enable;
  lane_words_t tx_words[SIDES];
  lane_words_t rx_words[SIDES];
  logic [SIDES-1:0] rsp_valid;
  rsp_t rsp;
  logic [SIDES-1:0] rsp_ready;
  logic [SIDES-1:0] fail_stop;
  link_status_t status[SIDES];
  port_events_t events[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    jpm_port u_port (
        .i_clk              (clk),
        .i_rst_n            (rst_n),
        .i_cfg              (cfg),
        .i_enable           (enable[s]),
        .i_rx_data          (rx_words[s].data),
        .i_rx_valid         (rx_words[s].valid),
        .i_rx_phy_ready     (1'b1),
        .o_tx_data          (tx_words[s].data),
        .o_tx_valid         (tx_words[s].valid),
        .i_tx_phy_ready     (1'b1),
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
  // lanes toward A skewed by whole bits
  lane_words_t to_a[LATENCY];
  lane_words_t to_b[LATENCY];
  lane_words_t b_sent;
  lane_words_t b_out;
  lane_words_t b_prev_r[2];
  logic break_go;
  logic b_marker_r;
  int skew[NUM_LANES];
  int max_skew;

  always_comb begin
    logic [3*LANE_W-1:0] history;
    b_sent = tx_words[SIDE_B];
    b_out  = b_sent;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (break_go && b_marker_r && status[SIDE_B].state == LS_GO) begin
        b_sent.data[l][20] = !b_sent.data[l][20];
      end
      history = {b_sent.data[l], b_prev_r[0].data[l], b_prev_r[1].data[l]};
      b_out.data[l] = history[2*LANE_W-skew[l]+:LANE_W];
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
      if (tx_words[SIDE_B].valid[0]) b_marker_r <= tx_words[SIDE_B].data[0] == TRAIN_MARKER;
      if (tx_words[SIDE_B].valid[0]) begin
        b_prev_r[0] <= b_sent;
        b_prev_r[1] <= b_prev_r[0];
      end
      to_a[0] <= b_out;
      to_b[0] <= tx_words[SIDE_A];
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

  // Clear A's ENABLE around the arrival of a malformed flit from B
  task automatic run_disable_malformed(input int offset);
    bit up;
    int beats = 0;
    longint last_pin = -1;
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

    // B sends a completion, which no host may send to the chip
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
        if (beats == BEATS_PER_FLIT) last_pin = cycle + 1 + LATENCY + (max_skew + LANE_W - 1) / LANE_W;
      end
    end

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
    end else begin
      $display("cycle %0d: offset %0d, A reads state %0d", cycle, offset, status[SIDE_A].state);
      if (offset >= HANDLED_OFFSET)
        fail($sformatf("offset %0d: the last beat reached the pins by the cycle after the clear, and A is not FAILED",
                       offset));
      else if (status[SIDE_A].state != LS_DISABLED)
        fail($sformatf("offset %0d: A is in state %0d, expected DISABLED", offset, status[SIDE_A].state));
    end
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
    if (!$value$plusargs("test=%s", test_name)) test_name = "go_timeout";
    max_skew = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      skew[l] = $urandom_range(MAX_SKEW);
      if (skew[l] > max_skew) max_skew = skew[l];
    end

    // Put the largest skew on one lane and none on another
    if ($test$plusargs("max_skew")) begin
      far = $urandom_range(NUM_LANES - 1);
      skew[far] = MAX_SKEW;
      skew[(far + 1) % NUM_LANES] = 0;
      max_skew = MAX_SKEW;
    end
    $display("port pair test %s, lane skew toward A up to %0d UI", test_name, max_skew);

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
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
