// Lane and training test against a link partner

`timescale 1ns / 1ps

module tb_lane;
  import jpm_pkg::*;
  import tb_lane_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam int BRINGUP_LIMIT = 20000;
  localparam int MIN_TIMEOUT = 4096;
  localparam int LATE_START = 200000;
  // Held PHY: the clear follows the hold, ENABLE returns and then the PHY, as reported
  localparam int HOLD_TO_CLEAR = 20;
  localparam int HOLD_TO_ENABLE = 420;
  localparam int HOLD_TO_READY = 720;
  localparam int READY_TO_FIRST_WORD = 4;
  localparam int HELD_FAILED_QUIET = 500;
  // A cleared port drains its receive lanes in flit mode for six cycles, then turns them off
  localparam int STOP_TO_QUIET = 9;

  logic clk = 0;
  logic rst_n;
  int cycle = 0;
  int errors = 0;
  string test;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Chip side
  cfg_t cfg;
  logic enable;
  logic [NUM_LANES-1:0][LANE_W-1:0] rx_data;
  logic [NUM_LANES-1:0] rx_valid;
  logic [NUM_LANES-1:0][LANE_W-1:0] tx_data;
  logic [NUM_LANES-1:0] tx_valid;
  logic tx_ready;
  logic tx_ready_pins;
  logic [1:0] lane_mode;
  train_ctl_t tx_ctl;
  lane_cfg_t lane_cfg;
  logic lane_map_set;
  logic rx_realign;
  logic [NUM_LANES-1:0] rx_locked;
  logic [NUM_LANES-1:0] rx_lane_ok;
  logic rx_ctl_valid;
  train_ctl_t rx_ctl;
  logic tx_block_end;
  logic rx_flit_start;
  logic tx_flit_start;
  logic [NUM_LANES-1:0] prbs_error;
  logic [NUM_LANES-1:0][PRBS_COUNT_W-1:0] prbs_count;
  int prbs_pulses[NUM_LANES];

  // Count the PRBS error pulses of each lane since the last reset
  always @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!rst_n) prbs_pulses[lane] <= 0;
      else if (prbs_error[lane]) prbs_pulses[lane] <= prbs_pulses[lane] + 1;
    end
  end
  logic [BEAT_W-1:0] rx_beat;
  logic rx_beat_valid;
  logic rx_beat_sof;
  logic [BEAT_W-1:0] tx_beat;
  logic tx_beat_valid;
  logic tx_beat_sof;
  logic tx_beat_ready;
  logic link_active;
  logic link_fresh;
  logic resume_valid;
  seq_t resume_seq;
  cred_t partner_credit_a;
  cred_t partner_credit_b;
  seq_t rx_next_seq;
  logic flit_error;
  logic crc1_run;
  logic fail_stop;
  link_status_t status;
  logic retrain;
  logic train_attempt;
  logic extra_error = 0;
  logic frx_fail = 0;
  logic [3:0] frx_fail_reason = '0;
  logic ftx_fail = 0;
  logic [3:0] ftx_fail_reason = 4'(FS_REPLAY_ECC);
  logic msg_fail = 0;
  logic [3:0] msg_fail_reason = '0;
  logic err_valid;
  err_rec_t err;

  // Partner side and impairments
  logic [LANES-1:0][WORD-1:0] partner_tx_data;
  logic [LANES-1:0] partner_tx_valid;
  logic partner_tx_ready;
  logic [LANES-1:0][WORD-1:0] partner_rx_data;
  logic [LANES-1:0] partner_rx_valid;
  int skew_in[LANES];
  int skew_out[LANES];
  logic [LANES-1:0] stuck;
  logic [LANES-1:0] stuck_in;
  logic [LANES-1:0] stuck_out;
  bit only_in;
  bit only_out;
  int unsigned burst_threshold;
  int bursts_in;
  int bursts_out;
  bit marker_fill;
  bit lenient;
  bit force_retrain;
  bit forget_session;
  bit bogus_map;
  bit stall_map;
  bit late_go;
  bit partner_hold;
  bit hold_go;
  bit idle_flits;
  bit hold_map = 0;
  int partner_timeout = 16384;
  logic [LANES-1:0] transient_in = '0;
  bit lost_out = 0;
  bit gaps;
  bit pause_partner = 0;
  bit hold_enable = 0;
  int out_lag = -1;
  logic rx_phy_ready = 1'b1;
  logic hold_tx = 1'b0;

  jpm_lane u_lane (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rx_data      (rx_data),
      .i_rx_valid     (rx_valid),
      .i_rx_phy_ready (rx_phy_ready),
      .o_tx_data      (tx_data),
      .o_tx_valid     (tx_valid),
      .i_tx_phy_ready (tx_ready_pins),
      .i_mode         (lane_mode),
      .i_tx_ctl       (tx_ctl),
      .i_lane_cfg     (lane_cfg),
      .i_lane_map_set (lane_map_set),
      .i_rx_realign   (rx_realign),
      .o_rx_locked    (rx_locked),
      .o_rx_lane_ok   (rx_lane_ok),
      .o_rx_ctl_valid (rx_ctl_valid),
      .o_rx_ctl       (rx_ctl),
      .o_tx_block_end (tx_block_end),
      .o_rx_flit_start(rx_flit_start),
      .o_tx_flit_start(tx_flit_start),
      .o_prbs_error   (prbs_error),
      .o_prbs_count   (prbs_count),
      .o_rx_beat      (rx_beat),
      .o_rx_beat_valid(rx_beat_valid),
      .o_rx_beat_sof  (rx_beat_sof),
      .i_tx_beat      (tx_beat),
      .i_tx_beat_valid(tx_beat_valid),
      .i_tx_beat_sof  (tx_beat_sof),
      .o_tx_beat_ready(tx_beat_ready)
  );

  jpm_ltsm u_ltsm (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_enable          (enable),
      .o_lane_mode       (lane_mode),
      .o_tx_ctl          (tx_ctl),
      .o_lane_cfg        (lane_cfg),
      .o_lane_map_set    (lane_map_set),
      .o_rx_realign      (rx_realign),
      .i_rx_locked       (rx_locked),
      .i_rx_lane_ok      (rx_lane_ok),
      .i_rx_ctl_valid    (rx_ctl_valid),
      .i_rx_ctl          (rx_ctl),
      .i_tx_block_end    (tx_block_end),
      .i_rx_flit_start   (rx_flit_start),
      .i_tx_flit_start   (tx_flit_start),
      .o_link_active     (link_active),
      .o_link_fresh      (link_fresh),
      .o_resume_valid    (resume_valid),
      .o_resume_seq      (resume_seq),
      .o_partner_credit_a(partner_credit_a),
      .o_partner_credit_b(partner_credit_b),
      .o_partner_credit_c(),
      .i_rx_next_seq     (rx_next_seq),
      .i_flit_error      (flit_error || extra_error),
      .i_crc1_run        (crc1_run),
      .i_frx_fail        (frx_fail),
      .i_frx_fail_reason (frx_fail_reason),
      .i_ftx_fail        (ftx_fail),
      .i_ftx_fail_reason (ftx_fail_reason),
      .i_msg_fail        (msg_fail),
      .i_msg_fail_reason (msg_fail_reason),
      .o_fail_stop       (fail_stop),
      .o_status          (status),
      .o_retrain         (retrain),
      .o_train_attempt   (train_attempt),
      .o_err_valid       (err_valid),
      .o_err             (err)
  );

  tb_lane_phy u_phy_in (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_data         (partner_tx_data),
      .i_valid        (partner_tx_valid),
      .i_ready        (partner_tx_ready),
      .o_data         (rx_data),
      .o_valid        (rx_valid),
      .skew           (skew_in),
      .stuck          (stuck_in),
      .burst_threshold(burst_threshold),
      .bursts         (bursts_in)
  );

  tb_lane_phy u_phy_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_data         (tx_data),
      .i_valid        (tx_valid),
      .i_ready        (tx_ready_pins),
      .o_data         (partner_rx_data),
      .o_valid        (partner_rx_valid),
      .skew           (skew_out),
      .stuck          (stuck_out),
      .burst_threshold(burst_threshold),
      .bursts         (bursts_out)
  );

  tb_lane_partner u_partner (
      .clk           (clk),
      .rst_n         (rst_n),
      .o_tx_data     (partner_tx_data),
      .o_tx_valid    (partner_tx_valid),
      .i_tx_ready    (partner_tx_ready),
      .i_rx_data     (partner_rx_data),
      .i_rx_valid    (partner_rx_valid),
      .marker_fill   (marker_fill),
      .lenient       (lenient),
      .force_retrain (force_retrain),
      .forget_session(forget_session),
      .bogus_map     (bogus_map),
      .stall_map     (stall_map),
      .late_go       (late_go),
      .idle_flits    (idle_flits),
      .train_timeout (partner_timeout),
      .hold          (partner_hold)
  );

  // Kill lanes in one direction only when asked
  assign stuck_in  = (only_out ? '0 : stuck) | transient_in;
  assign stuck_out = (only_in ? '0 : stuck) | {LANES{lost_out}};

  // Stall the PHYs at random when asked
  always @(posedge clk) begin
    tx_ready <= !gaps || ($urandom_range(0, 9) != 0);
    partner_tx_ready <= !pause_partner && (!gaps || ($urandom_range(0, 9) != 0));
  end

  // Hold the chip's transmit PHY from the cycle the chip enters GO, when asked, so its GO
  // block never leaves
  assign tx_ready_pins = tx_ready && !hold_tx && !(hold_go && status.state == LS_GO)
      && !(hold_map && status.state == LS_MAP);

  // Note every training attempt
  int attempt_cycles[$];
  always @(posedge clk) begin
    if (rst_n && train_attempt) attempt_cycles.push_back(cycle);
  end

  // Follow each exit from MAP after three bad lanes. The attempt must end in the cycle after
  // the second block end at or after the event, the first one ending the block in progress.
  bit map_open = 0;
  int map_ends = 0;
  int map_last_end = 0;
  int map_exits = 0;
  int map_exit_errors = 0;
  int map_timeouts = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      map_open <= 0;
    end else begin
      if (!map_open && status.state == LS_MAP && u_ltsm.u_train.lanes_bad && !status.session) begin
        map_open = 1;
        map_ends = 0;
      end
      if (map_open && tx_block_end) begin
        map_ends++;
        map_last_end = cycle;
      end
      if (map_open && train_attempt) begin
        map_open = 0;
        if (hold_map) begin
          map_timeouts++;
          if (map_ends >= 2) map_exit_errors++;
        end else begin
          map_exits++;
          if (map_ends != 2 || map_last_end != cycle - 1) begin
            map_exit_errors++;
            $display("%t MAP exit after %0d block ends, last at %0d", $time, map_ends,
                     map_last_end);
          end
        end
      end
    end
  end

  // Note the resume bit the chip sends in CONFIG
  int config_resume_sent = -1;
  always @(posedge clk) begin
    if (rst_n && status.state == LS_CONFIG) config_resume_sent <= int'(tx_ctl.resume);
  end

  // Source chip flits in place of the transmit flit layer
  logic [7:0] ftx_seq;
  int ftx_beat;
  flit_words_t ftx_flit;
  int ftx_sent;

  assign ftx_flit = make_flit(DIR_TO_HOST, ftx_seq, marker_fill);
  // Change the beat while it waits, as a header with live acks does, to show that the
  // lanes use only what they take
  assign tx_beat  = tx_beat_ready ? ftx_flit[ftx_beat*8+:8] : ~ftx_flit[ftx_beat*8+:8];
  logic ftx_stall = 0;

  assign tx_beat_valid = link_active && !ftx_stall;

  // Stall only between beats, because a valid beat must stay until it is taken
  always @(posedge clk) begin
    ftx_stall <= gaps && $urandom_range(0, 19) == 0 && (!tx_beat_valid || tx_beat_ready);
  end
  assign tx_beat_sof = ftx_beat == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ftx_seq  <= '0;
      ftx_beat <= 0;
      ftx_sent <= 0;
    end else if (link_fresh) begin
      ftx_seq  <= '0;
      ftx_beat <= 0;
    end else if (resume_valid) begin
      ftx_seq  <= resume_seq;
      ftx_beat <= 0;
    end else if (tx_beat_valid && tx_beat_ready) begin
      if (ftx_beat == 3) begin
        ftx_beat <= 0;
        ftx_seq  <= ftx_seq + 1'b1;
        ftx_sent <= ftx_sent + 1;
      end else begin
        ftx_beat <= ftx_beat + 1;
      end
    end
  end

  // Sink chip flits in place of the receive flit layer
  flit_words_t frx_buf;
  int frx_beat;
  bit frx_hdr_good;
  int frx_crc1_fails;
  logic [7:0] frx_next;
  int frx_good;
  int frx_bad;
  int frx_order;

  // Hand the expected number over in the NBA region, as a flop would, because the sink
  // below updates it with blocking assignments at the clock edge
  logic [7:0] frx_next_q;
  always @(posedge clk) frx_next_q <= frx_next;
  assign rx_next_seq = frx_next_q;
  assign crc1_run = frx_crc1_fails >= 4;

  always @(posedge clk) begin
    flit_words_t expect_flit;
    logic [7:0] seq;
    flit_error <= 1'b0;
    if (!rst_n) begin
      frx_beat = 0;
      frx_hdr_good = 0;
      frx_crc1_fails = 0;
      frx_next = 0;
      frx_good = 0;
      frx_bad = 0;
      frx_order = 0;
    end else begin
      if (link_fresh) frx_next = 0;
      if (rx_beat_valid) begin
        if (rx_beat_sof) frx_beat = 0;
        frx_buf[frx_beat*8+:8] = rx_beat;
        if (frx_beat == 0) begin
          frx_hdr_good = header_ok(rx_beat[63:0]);
          if (frx_hdr_good) begin
            frx_crc1_fails = 0;
          end else begin
            frx_crc1_fails++;
            frx_bad++;
            flit_error <= 1'b1;
          end
        end
        frx_beat++;
        if (frx_beat == 4 && frx_hdr_good && !is_idle(frx_buf[0])) begin
          seq = frx_buf[0][9:2];
          expect_flit = make_flit(DIR_TO_CHIP, seq, marker_fill);
          if (expect_flit != frx_buf) begin
            frx_bad++;
            flit_error <= 1'b1;
          end else if (seq == frx_next) begin
            frx_next++;
            frx_good++;
          end else if (lenient) begin
            frx_next = seq + 1;
            frx_good++;
          end else begin
            frx_order++;
            $display("%t chip: flit %0d from the partner, expected %0d", $time, seq, frx_next);
          end
        end
      end
    end
  end

  // Check that a block ends on its last PRBS word
  logic [63:0] last_prbs_word = prbs_ref(0, 13);
  int block_end_errors = 0;
  always @(posedge clk) begin
    if (rst_n && tx_block_end && tx_data[0] != last_prbs_word) block_end_errors++;
  end

  // Check that CONFIG follows a real MAP word from the partner
  int early_config = 0;
  link_state_e last_state;
  always @(posedge clk) begin
    last_state <= link_state_e'(status.state);
    if (rst_n && status.state == LS_CONFIG && last_state != LS_CONFIG
        && (u_partner.real_map_cycle == 0 || u_partner.cycle < u_partner.real_map_cycle + 40)) begin
      early_config++;
    end
  end

  // Report the chip's state changes when asked
  bit show_states;
  always @(posedge clk) begin
    if (rst_n && show_states && status.state != last_state) begin
      $display("%t chip state %0d, locked %h, good %h, partner state %0d", $time, status.state,
               rx_locked, rx_lane_ok, u_partner.st);
    end
  end

  // Check the flit layer runs only from GO, and no lane locks or unlocks while ACTIVE
  int active_in_training = 0;
  int lock_changes = 0;
  logic [NUM_LANES-1:0] last_locked;
  always @(posedge clk) begin
    last_locked <= rx_locked;
    if (rst_n && link_active && status.state inside {LS_TRAIN, LS_MAP, LS_CONFIG, LS_READY}) begin
      active_in_training++;
    end
    if (rst_n && status.state == LS_ACTIVE && last_state == LS_ACTIVE && rx_locked != last_locked) begin
      lock_changes++;
    end
  end

  // Collect error records
  err_rec_t records[$];
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      records.push_back(err);
      $display("%t record code %0d addr 0x%0h", $time, err.code, err.addr);
    end
  end

  // Count retrains and fresh starts
  int   retrain_count = 0;
  int   fresh_count = 0;
  int   resume_count = 0;
  seq_t resume_seen;
  always @(posedge clk) begin
    if (rst_n) begin
      if (retrain) retrain_count <= retrain_count + 1;
      if (link_fresh) fresh_count <= fresh_count + 1;
      if (resume_valid) begin
        resume_count <= resume_count + 1;
        resume_seen  <= resume_seq;
      end
    end
  end

  // Follow the partner's flits beat by beat when asked, on an x8 link with the spare skipped
  bit follow_beats = 0;
  int sent_beats = 0;
  int got_beats = 0;
  int beat_errors = 0;
  int quiet_run = 0;
  bit [63:0] quiet_runs_seen = '0;

  // Count the beats the partner's PHY takes, and the runs of cycles in which it takes nothing
  always @(posedge clk) begin
    flit_words_t flit;
    logic [7:0][WORD-1:0] beat;
    if (rst_n && follow_beats) begin
      if (partner_tx_ready && |partner_tx_valid) begin
        flit = make_flit(DIR_TO_CHIP, 8'(sent_beats / 4), marker_fill);
        for (int i = 0; i < 8; i++) beat[i] = partner_tx_data[physical_of(i, 8)];
        if (beat == flit[(sent_beats%4)*8+:8]) sent_beats++;
        if (sent_beats > 0 && quiet_run < 64) quiet_runs_seen[quiet_run] = 1'b1;
        quiet_run = 0;
      end else if (sent_beats > 0) begin
        quiet_run++;
      end
    end
  end

  // Check each beat the chip receives against the next beat the partner sends
  always @(posedge clk) begin
    flit_words_t flit;
    if (rst_n && follow_beats && rx_beat_valid) begin
      flit = make_flit(DIR_TO_CHIP, 8'(got_beats / 4), marker_fill);
      if (rx_beat == flit[(got_beats%4)*8+:8] && rx_beat_sof == (got_beats % 4 == 0)) begin
        got_beats++;
      end else begin
        beat_errors++;
        if (beat_errors <= 8) begin
          $display("%t CHECK FAILED: beat %0d of flit %0d expected, lane 0 word %h arrived", $time,
                   got_beats % 4, got_beats / 4, rx_beat[63:0]);
        end
      end
    end
  end

  // Measure latency from pins to beats and back
  int rx_pin_cycle[$];
  logic [63:0] rx_pin_word[$];
  int tx_take_cycle[$];
  logic [63:0] tx_take_word[$];
  int rx_latency_max = 0;
  int tx_latency_max = 0;
  int latency_samples = 0;

  always @(posedge clk) begin
    int lane0;
    logic [63:0] word;
    if (rst_n && link_active && !lane_cfg.x4) begin
      lane0 = physical_of(0, int'(lane_cfg.skip_lane));
      word  = rx_data[lane0];
      if (rx_valid[lane0] && header_ok(
              word
          ) && word == make_flit(
              DIR_TO_CHIP, word[9:2], marker_fill
          ) [0]) begin
        rx_pin_cycle.push_back(cycle);
        rx_pin_word.push_back(word);
      end
      if (rx_beat_valid && rx_beat_sof && rx_pin_word.size() > 0) begin
        while (rx_pin_word.size() > 0 && rx_pin_word[0] != rx_beat[63:0]) begin
          void'(rx_pin_word.pop_front());
          void'(rx_pin_cycle.pop_front());
        end
        if (rx_pin_word.size() > 0) begin
          if (cycle - rx_pin_cycle[0] > rx_latency_max) rx_latency_max = cycle - rx_pin_cycle[0];
          void'(rx_pin_word.pop_front());
          void'(rx_pin_cycle.pop_front());
          latency_samples++;
        end
      end
      if (tx_beat_valid && tx_beat_ready && tx_beat_sof) begin
        tx_take_cycle.push_back(cycle);
        tx_take_word.push_back(tx_beat[63:0]);
      end
      if (tx_ready && tx_valid[lane0] && tx_take_word.size() > 0
          && tx_data[lane0] == tx_take_word[0]) begin
        if (cycle - tx_take_cycle[0] > tx_latency_max) tx_latency_max = cycle - tx_take_cycle[0];
        void'(tx_take_word.pop_front());
        void'(tx_take_cycle.pop_front());
      end
    end
  end

  // Checks and helpers
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("%t CHECK FAILED: %s", $time, what);
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_active(input int limit, output int took);
    int start;
    start = cycle;
    while (!(status.state == LS_ACTIVE && u_partner.active) && cycle - start < limit) begin
      @(posedge clk);
    end
    took = cycle - start;
    $display("%t link %s after %0d cycles, skip %0d x4 %0d upper %0d", $time,
             status.state == LS_ACTIVE ? "active" : "NOT active", took, lane_cfg.skip_lane,
             lane_cfg.x4, lane_cfg.x4_upper);
    check(status.state == LS_ACTIVE && u_partner.active, "link reaches ACTIVE");
  endtask

  // Run traffic and check that flits pass in both directions
  task automatic traffic(input int n, input bit strict);
    int chip_good;
    int partner_good;
    int expected;
    chip_good = frx_good;
    partner_good = u_partner.good_flits;
    wait_cycles(n);
    expected = n / (lane_cfg.x4 ? 8 : 4);
    $display("%t traffic: chip took %0d flits, partner took %0d, about %0d expected", $time,
             frx_good - chip_good, u_partner.good_flits - partner_good, expected);
    check(frx_good - chip_good > expected * (gaps ? 6 : 9) / 10, "chip receives flits");
    check(u_partner.good_flits - partner_good > expected * (gaps ? 6 : 9) / 10,
          "partner receives flits");
    check(frx_order == 0 && u_partner.order_errors == 0, "flits arrive in order");
    if (strict) begin
      check(frx_bad == 0 && u_partner.bad_flits == 0, "no corrupted flit");
    end
  endtask

  task automatic check_width(input logic [8:0] bad);
    int skip;
    bit x4;
    bit upper;
    void'(width_rule(bad, skip, x4, upper));
    check(
        int'(lane_cfg.skip_lane) == skip && lane_cfg.x4 == x4 && (!x4 || lane_cfg.x4_upper == upper),
        $sformatf("width rule: skip %0d x4 %0d upper %0d", skip, x4, upper));
    check(u_partner.skip == skip && u_partner.x4 == x4, "partner chose the same width");
  endtask

  task automatic check_quiet(input int n);
    int loud;
    loud = 0;
    repeat (n) begin
      @(posedge clk);
      if (|tx_valid) loud++;
    end
    check(loud == 0, "a fail-stopped port transmits nothing");
    check(status.state == LS_FAILED && fail_stop, "the port stays fail-stopped");
  endtask

  // Check that a dead lane counts its PRBS words through the TRAIN blocks after the first
  // and that a clean lane counts nothing
  task automatic check_prbs(input logic [8:0] dead, input string when);
    $display("%t %s: PRBS error counts %0d %0d %0d %0d %0d %0d %0d %0d %0d", $time, when,
             prbs_count[0], prbs_count[1], prbs_count[2], prbs_count[3], prbs_count[4],
             prbs_count[5], prbs_count[6], prbs_count[7], prbs_count[8]);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (dead[lane]) begin
        check(int'(prbs_count[lane]) >= 14 * 60, $sformatf(
              "%s: dead lane %0d counts its PRBS words, %0d", when, lane, prbs_count[lane]));
      end else begin
        check(prbs_count[lane] == '0, $sformatf("%s: clean lane %0d counts no PRBS error, %0d",
                                                when, lane, prbs_count[lane]));
      end
    end
  endtask

  // Check that no PRBS error count moves over some cycles
  task automatic check_prbs_still(input int n, input string when);
    logic [NUM_LANES-1:0][PRBS_COUNT_W-1:0] held;
    held = prbs_count;
    wait_cycles(n);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check(prbs_count[lane] == held[lane], $sformatf("%s: lane %0d count holds at %0d, now %0d",
                                                        when, lane, held[lane], prbs_count[lane]));
    end
  endtask

  // Put every lane outside the lane map out_lag UI behind the lanes in use
  task automatic place_outside_lanes();
    logic [8:0] used;
    int top;
    used = lanes_in_use(stuck);
    top = 0;
    for (int l = 0; l < LANES; l++) begin
      if (used[l]) begin
        skew_in[l] = $urandom_range(0, SKEW_LIMIT - out_lag);
        if (skew_in[l] > top) top = skew_in[l];
      end
    end
    for (int l = 0; l < LANES; l++) begin
      if (!used[l]) skew_in[l] = top + out_lag;
    end
  endtask

  // Check that the lanes in use wait for no lane outside the lane map, so the latest of
  // them has no deskew delay, and that no lane that the port receives counts PRBS errors
  task automatic check_outside_lanes();
    logic [8:0] used;
    int least;
    used = lanes_in_use(stuck);
    least = jpm_lane_pkg::DESKEW_DEPTH;
    for (int l = 0; l < LANES; l++) begin
      if (used[l] && int'(u_lane.delay_r[l]) < least) least = int'(u_lane.delay_r[l]);
    end
    $display("%t deskew delays %0d %0d %0d %0d %0d %0d %0d %0d %0d, lanes in use %b", $time,
             u_lane.delay_r[0], u_lane.delay_r[1], u_lane.delay_r[2], u_lane.delay_r[3],
             u_lane.delay_r[4], u_lane.delay_r[5], u_lane.delay_r[6], u_lane.delay_r[7],
             u_lane.delay_r[8], used);
    check(least == 0, $sformatf("a lane in use has no deskew delay, the least is %0d", least));
    check_prbs(stuck, "lanes outside the map behind");
  endtask

  function automatic logic [8:0] dead_mask(input int a, input int b, input int c);
    logic [8:0] m;
    m = '0;
    if (a >= 0) m[a] = 1;
    if (b >= 0) m[b] = 1;
    if (c >= 0) m[c] = 1;
    return m;
  endfunction

  // Hold the transmit PHY while the lanes show a given lane word of a flit, then clear
  // ENABLE, or fail-stop the port, before the PHY takes words again
  task automatic ready_hold(input int word, input bit through_fail);
    int beat;
    int lane;
    int loud;
    int taken;
    int held;
    int stopped;
    int ready_at;
    int first_word;
    int took;
    int fresh_before;
    int resume_before;
    logic [BEAT_W-1:0] held_beat;
    logic [LANE_W-1:0] held_word;
    string name;

    name = $sformatf("%s, word %0d", through_fail ? "fail-stop" : "clear", word);
    beat = -1;
    loud = 0;
    taken = 0;
    first_word = -1;
    fresh_before = fresh_count;
    resume_before = resume_count;
    check(status.session && u_partner.session, {name, ": both sides hold a session"});

    // Find the beat that carries the word, and hold the PHY from the cycle the lanes show it
    while (beat != (lane_cfg.x4 ? word / 2 : word)) begin
      @(posedge clk);
      if (tx_beat_valid && tx_beat_ready) begin
        beat = ftx_beat;
        held_beat = tx_beat;
      end
    end
    if (lane_cfg.x4 && word % 2 == 1) @(posedge clk);
    hold_tx <= 1'b1;
    @(posedge clk);
    held = cycle;
    lane = physical_of(lane_cfg.x4 && lane_cfg.x4_upper ? 4 : 0, int'(lane_cfg.skip_lane));
    held_word = held_beat[(lane_cfg.x4 && word % 2 == 1 ? 4 : 0)*LANE_W+:LANE_W];
    check(tx_valid[lane] && tx_data[lane] == held_word, {name, ": the PHY is held on the word"});
    $display("%t %s, x4 %0d: transmit PHY held", $time, name, lane_cfg.x4);

    if (!through_fail) begin
      // Clear ENABLE, and set it again before the PHY is ready
      while (cycle < held + HOLD_TO_CLEAR) @(posedge clk);
      enable <= 1'b0;
      stopped = cycle;
      while (cycle < held + HOLD_TO_ENABLE) begin
        @(posedge clk);
        if (cycle > stopped + STOP_TO_QUIET && tx_valid != '0) loud++;
      end
      check(status.state == LS_DISABLED, {name, ": the port reads DISABLED"});
      enable <= 1'b1;
      while (cycle < held + HOLD_TO_READY) @(posedge clk);
    end else begin
      while (cycle < held + HOLD_TO_CLEAR) @(posedge clk);
      msg_fail <= 1'b1;
      msg_fail_reason <= 4'(FS_LIVE_TAG);
      @(posedge clk);
      msg_fail <= 1'b0;
      @(posedge clk);
      check(fail_stop, {name, ": the port fail-stops"});
      stopped = cycle;
      while (cycle < held + HOLD_TO_READY - HOLD_TO_ENABLE) begin
        @(posedge clk);
        if (cycle > stopped + 1 && tx_valid != '0) loud++;
      end
    end
    check(loud == 0, $sformatf("%s: the stopped port offers no lane word, %0d cycles offered", name, loud));

    // Let the PHY take words again
    hold_tx <= 1'b0;
    ready_at = cycle;
    if (through_fail) begin
      while (cycle < ready_at + HELD_FAILED_QUIET) begin
        @(posedge clk);
        if (tx_ready_pins && tx_valid != '0) taken++;
      end
      check(taken == 0, $sformatf("%s: the PHY takes no word from the fail-stopped port, %0d taken", name, taken));
      check(status.state == LS_FAILED, {name, ": the port stays FAILED"});

      // Restart the port, which comes up afresh
      rst_n = 1'b0;
      wait_cycles(4);
      rst_n = 1'b1;
      wait_active(BRINGUP_LIMIT, took);
      check(fresh_count == fresh_before + 1, {name, ": fresh start after the restart"});
      traffic(1000, 0);
      return;
    end

    // Expect a training block first, then the link up with both sessions kept
    while (first_word < 0 && cycle < ready_at + READY_TO_FIRST_WORD) begin
      @(posedge clk);
      if (tx_ready_pins && tx_valid != '0) begin
        first_word = cycle;
        for (int l = 0; l < NUM_LANES; l++) begin
          check(tx_valid[l] && tx_data[l] == TRAIN_MARKER,
                $sformatf("%s: the first word after the hold is a marker on lane %0d", name, l));
        end
      end
    end
    check(first_word >= 0, {name, ": a word leaves soon after the PHY is ready"});
    wait_active(BRINGUP_LIMIT, took);
    check(!fail_stop, {name, ": no fail-stop"});
    check(resume_count == resume_before + 1 && fresh_count == fresh_before && u_partner.resumed,
          {name, ": both sides resume their sessions"});
    traffic(1000, 0);
  endtask

  // Run the selected test
  initial begin
    int took;
    int dead;
    int lane;
    int start;
    int trip;
    int silent;
    logic [7:0] partner_seq;
    string source;
    int first;
    int dead2;
    int second;
    int sent_before;
    fail_reason_e expect_reason;

    if (!$value$plusargs("test=%s", test)) test = "x8_skew";
    if (!$value$plusargs("dead=%d", dead)) dead = 0;
    if (!$value$plusargs("dead2=%d", dead2)) dead2 = -1;
    if (!$value$plusargs("source=%s", source)) source = "ftx";
    $display("lane test %s", test);

    cfg = '0;
    cfg.bucket_leak = 16'd256;
    cfg.bucket_thresh = 8'd8;
    cfg.retrain_leak = 24'd1048576;
    cfg.retrain_thresh = 8'd4;
    cfg.train_timeout = 16'd16384;
    cfg.silence_timeout = 16'd1024;
    cfg.replay_timeout = 16'd512;
    enable = 0;
    late_go = 0;
    partner_hold = 0;
    hold_go = 0;
    idle_flits = 0;
    stuck = '0;
    only_in = $test$plusargs("only_in");
    only_out = $test$plusargs("only_out");
    burst_threshold = 0;
    marker_fill = 0;
    lenient = 0;
    force_retrain = 0;
    forget_session = 0;
    bogus_map = $test$plusargs("bogus_map");
    stall_map = test == "timeout_config";
    gaps = $test$plusargs("gaps");
    show_states = $test$plusargs("show_states");
    for (int l = 0; l < LANES; l++) begin
      skew_in[l] = test == "latency" ? 0 : $urandom_range(0, MAX_SKEW_UI);
      if ($test$plusargs("wide_skew")) skew_in[l] = l < 4 ? 0 : 192;
      skew_out[l] = 0;
    end

    case (test)
      "dead", "prbs_dead": stuck = dead_mask(dead, dead2, -1);
      "prbs_quiet": hold_enable = 1;
      "x4_upper": stuck = dead_mask(1, 5, -1);
      "x4_lower": stuck = dead_mask(5, 7, -1);
      "three_dead": stuck = dead_mask(2, 4, 6);
      "marker": marker_fill = 1;
      "ber": begin
        burst_threshold = 32'd274878;
        lenient = 1;
      end
      "gaps": gaps = 1;
      "pause": begin
        // Alternate the largest skew the specification allows with none
        for (int l = 0; l < LANES; l++) skew_in[l] = l % 2 == 0 ? SKEW_LIMIT : 0;
        follow_beats = 1;
      end
      "revive": begin
        stuck = dead_mask(3, -1, -1);
        marker_fill = 1;
      end
      "retrain_leak": cfg.retrain_leak = 24'd600;
      "timeout": begin
        cfg.train_timeout = 16'(MIN_TIMEOUT);
        partner_hold = 1;
      end
      "timeout_config": cfg.train_timeout = 16'd3000;
      "late_partner", "crash_early": partner_hold = 1;
      "early_flit", "go_lost": begin
        cfg.train_timeout = 16'd10000;
        late_go = 1;
        hold_go = 1;
        idle_flits = test == "go_lost";
      end
      "rx_stall": stuck = '0;
      "lost_map": begin
        stuck = dead_mask(8, -1, -1);
        if (!$value$plusargs("timeout=%d", partner_timeout)) partner_timeout = MIN_TIMEOUT;
        cfg.train_timeout = 16'(partner_timeout);
      end
      "map_exit": stuck = dead_mask(1, 3, 7);
      "ready_hold", "ready_hold_fail": if ($test$plusargs("x4")) stuck = dead_mask(2, 6, -1);
      default: ;
    endcase
    if ($value$plusargs("out_lag=%d", out_lag)) place_outside_lanes();
    $display("skew in UI: %0d %0d %0d %0d %0d %0d %0d %0d %0d", skew_in[0], skew_in[1], skew_in[2],
             skew_in[3], skew_in[4], skew_in[5], skew_in[6], skew_in[7], skew_in[8]);

    rst_n = 0;
    wait_cycles(10);
    rst_n = 1;
    check(tx_valid == '0, "no transmit in the first cycle after reset");
    wait_cycles(5);
    enable = !hold_enable;

    if (test == "timeout") begin
      // Withhold the partner: the port without a session trains again and again
      wait_cycles(10 * (MIN_TIMEOUT + 1) + 20);
      $display("%t %0d attempts without a partner", $time, attempt_cycles.size());
      check(attempt_cycles.size() == 11, "one attempt every TRAIN_TIMEOUT + 1 cycles");
      for (int i = 1; i < attempt_cycles.size(); i++) begin
        check(attempt_cycles[i] - attempt_cycles[i-1] == MIN_TIMEOUT + 1, $sformatf(
              "attempt %0d lasts TRAIN_TIMEOUT + 1 cycles", i));
      end
      check(!fail_stop && status.state == LS_TRAIN, "still training, never fail-stopped");
      check(records.size() == 0, "no record while nothing locks");
      check(!status.session, "no session");
      $display("%t partner starts", $time);
      partner_hold = 0;
      wait_active(BRINGUP_LIMIT, took);
      check(fresh_count == 1 && resume_count == 0, "first bring-up is fresh");
      check(records.size() == 0, "no record");
      traffic(2000, 1);
    end else if (test == "timeout_config") begin
      // The partner answers but stalls in MAP: loop, one record for the first timeout
      stall_map = 1;
      wait_cycles(5 * 3001 + 2000);
      $display("%t %0d attempts with the partner stalled in MAP", $time, attempt_cycles.size());
      check(attempt_cycles.size() >= 5, "attempts go on");
      check(!fail_stop && status.state != LS_FAILED, "never fail-stopped");
      check(records.size() == 1 && records[0].code == ER_RETRAIN && records[0].addr == 40'd3,
            "exactly one timeout record for a port without a session");
      stall_map = 0;
      $display("%t partner stops stalling", $time);
      wait_active(BRINGUP_LIMIT, took);
      check(fresh_count == 1 && resume_count == 0, "first bring-up is fresh");
      check(records.size() == 1, "no further record");
      traffic(2000, 1);
    end else if (test == "three_dead") begin
      // Without a session three bad lanes end the attempt, not the port
      // and the same bad set is recorded once, not once per attempt
      start = cycle;
      while (attempt_cycles.size() < 20 && !fail_stop && cycle - start < 4 * BRINGUP_LIMIT) begin
        @(posedge clk);
      end
      wait_cycles(10);
      $display("%t %0d lane records, %0d attempts", $time, records.size(), attempt_cycles.size());
      check(!fail_stop, "three bad lanes without a session do not fail-stop");
      check(attempt_cycles.size() >= 20, "a new attempt after each MAP");
      check(records.size() == 1, "one record for an unchanged bad-lane set");
      foreach (records[i]) begin
        check(records[i].code == ER_LANE && records[i].addr == 40'(9'h54),
              "lane record with the bad map, no other record");
      end
      stuck = dead_mask(2, 4, 5);
      $display("%t lane 5 fails in place of lane 6", $time);
      start = cycle;
      while (records.size() < 2 && cycle - start < BRINGUP_LIMIT) @(posedge clk);
      wait_cycles(3 * 1200);
      check(records.size() == 2 && records[1].code == ER_LANE && records[1].addr == 40'(9'h34),
            "a changed bad-lane set is recorded once");
      check(status.bad_lanes == dead_mask(2, 4, 5), "bad lane map");
    end else if (test == "lost_map") begin
      // Both sides start together with the spare dead, so TRAIN runs its 64 blocks. The chip
      // meets three more bad lanes for one attempt, and its MAP block is lost at the partner,
      // which waits in MAP while the chip starts again.
      transient_in = dead_mask(1, 3, 5);
      start = cycle;
      while (status.state != LS_MAP && cycle - start < BRINGUP_LIMIT) @(posedge clk);
      lost_out = 1;
      $display("%t chip in MAP, its MAP blocks are lost", $time);
      while (!train_attempt && cycle - start < BRINGUP_LIMIT) @(posedge clk);
      lost_out = 0;
      transient_in = '0;
      $display("%t chip starts again, lanes clean; partner state %0d", $time, u_partner.st);
      check(u_partner.st == 1, "the partner waits in MAP");
      wait_active(BRINGUP_LIMIT, took);
      $display("%t %0d attempts with TRAIN_TIMEOUT %0d", $time, attempt_cycles.size(),
               partner_timeout);
      check(!fail_stop, "no fail-stop");
      check(fresh_count == 1 && resume_count == 0, "first bring-up is fresh");
      traffic(2000, 1);
    end else if (test == "map_exit") begin
      // Leave MAP at the end of the first block that started after the bad lanes were met
      start = cycle;
      while (map_exits < 4 && cycle - start < 4 * BRINGUP_LIMIT) @(posedge clk);
      $display("%t %0d MAP exits checked", $time, map_exits);
      check(map_exits >= 4 && map_exit_errors == 0, "each MAP exit follows one whole MAP block");
      check(records.size() == 1, "one lane record so far");
      // Hold the transmit PHY in MAP, so the timeout comes first and raises no retrain record
      hold_map = 1;
      start = cycle;
      while (map_timeouts < 1 && cycle - start < 3 * 16384) @(posedge clk);
      hold_map = 0;
      $display("%t %0d MAP waits ended by a timeout", $time, map_timeouts);
      check(map_timeouts == 1 && map_exit_errors == 0, "the timeout ends a MAP wait held by the PHY");
      wait_cycles(2000);
      check(!fail_stop, "no fail-stop");
      check(records.size() == 1 && records[0].code == ER_LANE, "one lane record and no retrain record");
    end else if (test == "go_lost") begin
      // The partner sends IDLE flits in GO while the chip's GO is held back: no session
      start = cycle;
      while (!(status.state == LS_GO && rx_flit_start) && cycle - start < BRINGUP_LIMIT) begin
        @(posedge clk);
      end
      check(status.state == LS_GO, "IDLE flits arrive in GO");
      while (status.state == LS_GO && cycle - start < BRINGUP_LIMIT) @(posedge clk);
      hold_go = 0;
      wait_cycles(3);
      $display("%t attempt timed out", $time);
      check(!status.session && !u_partner.session, "IDLE flits give neither side a session");
      check(records.size() == 1 && records[0].code == ER_RETRAIN && records[0].addr == 40'd3,
            "the first sessionless timeout after a lock raises one record");
      wait_active(2 * BRINGUP_LIMIT, took);
      check(!fail_stop, "no fail-stop");
      check(fresh_count == 2 && resume_count == 0, "the next attempt is a fresh bring-up");
      check(records.size() == 1, "no further record");
      traffic(2000, 1);
      check(status.session, "the first DATA flit gives the session");
    end else if (test == "late_partner") begin
      // The partner starts 200,000 cycles after the port
      wait_cycles(LATE_START);
      check(!fail_stop && records.size() == 0, "no fail-stop and no record before the partner");
      $display("%t partner starts after %0d attempts", $time, attempt_cycles.size());
      partner_hold = 0;
      wait_active(BRINGUP_LIMIT, took);
      check(attempt_cycles.size() == 1 + LATE_START / (16384 + 1), $sformatf(
            "%0d attempts, one per TRAIN_TIMEOUT + 1 cycles", attempt_cycles.size()));
      check(fresh_count == 1 && resume_count == 0, "first bring-up is fresh");
      check(records.size() == 0 && !fail_stop, "no record and no fail-stop");
      traffic(2000, 1);
    end else if (test == "crash_early") begin
      // The partner starts, stops before any lane is good, and returns in the same attempt
      wait_cycles(1000);
      partner_hold = 0;
      wait_cycles(60);
      partner_hold = 1;
      start = cycle;
      $display("%t partner stops", $time);
      // No block arrives, so the TRAIN count pauses and the port waits in TRAIN
      while (status.state == LS_TRAIN && cycle - start < 5000) @(posedge clk);
      check(status.state == LS_TRAIN && attempt_cycles.size() == 1,
            "the port waits in TRAIN of its first attempt while the partner is away");
      $display("%t partner returns", $time);
      partner_hold = 0;
      wait_active(BRINGUP_LIMIT, took);
      check(!fail_stop, "no fail-stop");
      check(fresh_count == 1 && resume_count == 0, "first bring-up is fresh");
      check(records.size() == 0, "no record");
      check(attempt_cycles.size() == 1, "the first attempt comes up");
      check_width('0);
      traffic(2000, 1);
    end else if (test == "early_flit") begin
      // Flits arrive in GO while the chip's own GO is held back, then the attempt times out
      start = cycle;
      while (!(status.state == LS_GO && status.session) && cycle - start < BRINGUP_LIMIT) begin
        @(posedge clk);
      end
      check(status.state == LS_GO && status.session, "a flit received in GO gives a session");
      while (status.state == LS_GO && cycle - start < BRINGUP_LIMIT) @(posedge clk);
      wait_cycles(3);
      $display("%t attempt timed out", $time);
      hold_go = 0;
      check(!fail_stop && status.session, "the session is kept over the timeout");
      check(frx_good > 0, "flits were received in GO");
      check(records.size() == 1 && records[0].code == ER_RETRAIN && records[0].addr == 40'd3,
            "the timeout counts and raises a record");
      check(fresh_count == 1 && resume_count == 0 && retrain_count == 0, "no retrain pulse");
      // The partner took its session with the DATA flits it sent, so both sides resume
      partner_seq = u_partner.next_seq;
      wait_active(2 * BRINGUP_LIMIT, took);
      check(!fail_stop, "no fail-stop");
      check(config_resume_sent == 1 && u_partner.resumed, "both sides resume");
      check(resume_count == 1 && fresh_count == 1 && resume_seen == partner_seq,
            "the chip resumes at the partner's next_seq");
      check(records.size() == 1, "no further record");
      traffic(2000, 1);
    end else if (test == "prbs_quiet") begin
      // The partner trains while the port waits to be enabled
      wait_cycles(3000);
      $display("%t partner trained for 3000 cycles with the port not enabled", $time);
      check_prbs('0, "before ENABLE");
      @(negedge clk);
      enable = 1;
      wait_active(BRINGUP_LIMIT, took);
      check_prbs('0, "first bring-up");
      traffic(1000, 1);

      // Clear ENABLE while the partner goes on sending flits
      @(negedge clk);
      enable = 0;
      $display("%t ENABLE cleared", $time);
      check_prbs_still(300, "DISABLED");
      check(status.state == LS_DISABLED && u_partner.active, "the partner still sends flits");

      // Enable again, come up a second time, then fail-stop under the partner's flits
      @(negedge clk);
      enable = 1;
      wait_active(2 * BRINGUP_LIMIT, took);
      check_prbs('0, "second bring-up");
      traffic(1000, 0);
      @(negedge clk);
      msg_fail = 1;
      msg_fail_reason = 4'(FS_LIVE_TAG);
      @(negedge clk);
      msg_fail = 0;
      $display("%t fail-stop", $time);
      check_prbs_still(300, "FAILED");
      check(status.state == LS_FAILED && u_partner.active, "the partner still sends flits");
      check_prbs('0, "after the fail-stop");
    end else begin
      check(status.snoop_limit == 8'd0, "no snoop limit before the first bring-up");
      wait_active(BRINGUP_LIMIT, took);
      $display("MEASURE bringup_cycles %0d cycles target %0d", took, BRINGUP_LIMIT);
      check(fresh_count == 1 && resume_count == 0, "first bring-up is fresh");
      check(partner_credit_a == 8'd128 && partner_credit_b == 8'd128, "partner credit limits");
      check(u_partner.chip.credit_a == 8'd128 && u_partner.chip.credit_b == 8'd96,
            "chip credit limits seen by the partner");
      check(u_partner.chip.credit_c == 7'd15, "chip grants 16 class-C credits");
      check(status.snoop_limit == 8'd32, "snoop limit is the partner's word plus one");
      check_width(stuck);
      if (out_lag >= 0) check_outside_lanes();

      case (test)
        "x8_skew", "dead", "x4_upper", "x4_lower", "gaps": begin
          traffic(4000, 1);
          check(retrain_count == 0, "no retrain");
          if (stuck != '0) begin
            check(
                records.size() == 1 && records[0].code == ER_LANE && records[0].addr == 40'(stuck),
                "one lane record with the bad map");
          end else begin
            check(records.size() == 0, "no record");
          end
        end
        "pause": begin
          // Pause the partner once for every length from 40 to 63 cycles, anywhere in a flit
          traffic(1000, 1);
          for (int length = 40; length <= 63; length++) begin
            wait_cycles($urandom_range(0, 7));
            sent_before = sent_beats;
            @(negedge clk);
            pause_partner = 1;
            wait_cycles(length);
            @(negedge clk);
            pause_partner = 0;
            wait_cycles(200);
            $display("%t pause of %0d cycles: %0d beats sent before it, %0d received by now", $time,
                     length, sent_before, got_beats);
            check(got_beats >= sent_before, $sformatf(
                  "every beat sent before the pause of %0d cycles arrives", length));
          end
          traffic(2000, 1);
          for (int length = 40; length <= 63; length++) begin
            check(quiet_runs_seen[length], $sformatf("a pause of %0d cycles at the partner's PHY",
                                                     length));
          end
          $display("%t beats: %0d sent, %0d received, %0d unexpected", $time, sent_beats, got_beats,
                   beat_errors);
          check(beat_errors == 0, "every beat arrives once, in order, on its logical lanes");
          check(got_beats > 3000 && sent_beats - got_beats < 64, "the beats keep flowing");
          check(retrain_count == 0 && u_partner.retrains == 0, "no retrain");
          check(records.size() == 0, "no record");
        end
        "fail_input": begin
          traffic(1000, 1);
          @(negedge clk);
          case (source)
            "frx": begin
              frx_fail = 1;
              frx_fail_reason = 4'(FS_MALFORMED);
              expect_reason = FS_MALFORMED;
            end
            "msg": begin
              msg_fail = 1;
              msg_fail_reason = 4'(FS_LIVE_TAG);
              expect_reason = FS_LIVE_TAG;
            end
            default: begin
              ftx_fail = 1;
              ftx_fail_reason = 4'(FS_SEQUENCE);
              msg_fail = 1;
              msg_fail_reason = 4'(FS_LIVE_TAG);
              expect_reason = FS_SEQUENCE;
            end
          endcase
          @(negedge clk);
          frx_fail = 0;
          ftx_fail = 0;
          msg_fail = 0;
          check(fail_stop && status.reason == expect_reason,
                "fail-stop one cycle after the request");
          @(negedge clk);
          check(tx_valid == '0, "transmit stops the cycle after fail-stop");
          check_quiet(2000);
          check(
              records.size() == 1 && records[0].code == ER_FAIL_STOP
                && records[0].addr == 40'(expect_reason),
              "one fail-stop record");
        end
        "latency": begin
          traffic(2000, 1);
          $display("MEASURE rx_latency %0d cycles target 3", rx_latency_max);
          $display("MEASURE tx_latency %0d cycles target 2", tx_latency_max);
          check(latency_samples > 100, "latency samples");
          check(rx_latency_max <= 3 && rx_latency_max > 0, "pins to beat within 3 cycles");
          check(tx_latency_max <= 2 && tx_latency_max > 0, "beat to pins within 2 cycles");
        end
        "marker": begin
          traffic(20000, 1);
          check(retrain_count == 0 && u_partner.retrains == 0, "marker data causes no retrain");
        end
        "ber": begin
          traffic(60000, 0);
          $display("bursts: %0d towards the chip, %0d towards the partner", bursts_in, bursts_out);
          $display("MEASURE ber_retrains %0d count target 0", retrain_count);
          check(bursts_in > 5 && bursts_out > 5, "errors were injected");
          check(retrain_count == 0 && u_partner.retrains == 0, "BER 1e-6 causes no retrain");
        end
        "die_active": begin
          traffic(1000, 1);
          lane = $urandom_range(0, 7);
          $display("%t lane %0d sticks", $time, lane);
          stuck[lane] = 1;
          start = cycle;
          while (!retrain && cycle - start < 2000) @(posedge clk);
          trip = cycle - start;
          $display("MEASURE stuck_trip %0d cycles target 300", trip);
          check(retrain, "a stuck lane trips retraining");
          check(trip <= 300, "retraining trips within a few hundred cycles");
          wait_cycles(5);
          wait_active(BRINGUP_LIMIT, took);
          $display("MEASURE lane_retrain %0d cycles target 20000", cycle - start);
          check(cycle - start <= 20000, "lane failure trained around within 20,000 cycles");
          check_width(dead_mask(lane, -1, -1));
          check(resume_count == 1 && fresh_count == 1, "retraining resumes the session");
          traffic(3000, 0);
        end
        "die_sequence": begin
          traffic(1000, 1);
          first  = $urandom_range(0, 7);
          second = first;
          while (second == first) second = $urandom_range(0, 8);
          for (int n = 0; n < 3; n++) begin
            if (n == 0) lane = first;
            else if (n == 1) lane = second;
            else
              lane = physical_of(
                  $urandom_range(0, 3) + (lane_cfg.x4_upper ? 4 : 0), int'(lane_cfg.skip_lane)
              );
            $display("%t lane %0d sticks", $time, lane);
            stuck[lane] = 1;
            start = cycle;
            if (n < 2) begin
              while (!retrain && cycle - start < 2000) @(posedge clk);
              check(retrain, "a stuck lane trips retraining");
              wait_cycles(5);
              wait_active(BRINGUP_LIMIT, took);
              check(cycle - start <= 20000, "lane failure trained around within 20,000 cycles");
              check_width(stuck);
              traffic(2000, 0);
            end else begin
              while (!fail_stop && cycle - start < BRINGUP_LIMIT) @(posedge clk);
              $display("%t fail-stop after %0d cycles, reason %0d", $time, cycle - start,
                       status.reason);
              check(fail_stop && status.reason == FS_LANES, "a third dead lane fail-stops");
              wait_cycles(2);
              check_quiet(2000);
            end
          end
        end
        "rx_stall": begin
          // A lane sticks, and the receiver stalls in TRAIN of the retrain from its first
          // block after the first lock, before any lane is good, for 62 blocks
          traffic(1000, 1);
          stuck[2] = 1;
          start = cycle;
          while (!retrain && cycle - start < 2000) @(posedge clk);
          check(retrain, "a stuck lane trips retraining");
          while (!(status.state == LS_TRAIN && rx_locked != '0) && cycle - start < 4000) begin
            @(posedge clk);
          end
          wait_cycles(16);
          check(rx_lane_ok == '0, "no lane is good yet when the receiver stalls");
          $display("%t receiver stalls in TRAIN", $time);
          rx_phy_ready = 0;
          wait_cycles(62 * 16);
          rx_phy_ready = 1;
          $display("%t receiver runs again", $time);
          wait_active(BRINGUP_LIMIT, took);
          check(!fail_stop, "no fail-stop");
          check_width(dead_mask(2, -1, -1));
          check(resume_count == 1 && fresh_count == 1, "retraining resumes the session");
          traffic(2000, 0);
        end
        "resume": begin
          traffic(1500, 1);
          force_retrain = 1;
          @(posedge clk);
          force_retrain = 0;
          start = cycle;
          while (!retrain && cycle - start < 2000) @(posedge clk);
          check(retrain, "the chip joins the partner's retraining");
          wait_cycles(5);
          partner_seq = u_partner.next_seq;
          wait_active(BRINGUP_LIMIT, took);
          $display("MEASURE resume_cycles %0d cycles target 20000", cycle - start);
          check(resume_count == 1 && fresh_count == 1, "resume, not a fresh start");
          check(resume_seen == partner_seq, $sformatf(
                "resume sequence %0d equals the partner's next_seq %0d", resume_seen, partner_seq));
          check(u_partner.resumed, "partner resumed");
          traffic(3000, 0);
          check(records.size() == 1 && records[0].code == ER_RETRAIN, "one retrain record");
        end
        "retrain_limit": begin
          traffic(1000, 1);
          for (int n = 1; n <= 5; n++) begin
            force_retrain = 1;
            @(posedge clk);
            force_retrain = 0;
            start = cycle;
            while (!retrain && !fail_stop && cycle - start < 2000) @(posedge clk);
            if (n < 5) begin
              check(retrain && !fail_stop, $sformatf("retrain %0d within the limit", n));
              wait_cycles(5);
              wait_active(BRINGUP_LIMIT, took);
              traffic(500, 0);
            end
          end
          wait_cycles(2);
          $display("%t fail-stop %0d, reason %0d", $time, fail_stop, status.reason);
          check(fail_stop && status.reason == FS_RETRAINS, "the fifth retrain fail-stops");
          check(retrain_count == 4, "no retrain pulse for the retrain that fail-stops");
          check_quiet(2000);
        end
        "bucket": begin
          traffic(1000, 1);
          cfg.bucket_leak = 16'd0;
          for (int n = 1; n <= 9; n++) begin
            @(negedge clk);
            extra_error = 1;
            @(negedge clk);
            extra_error = 0;
            repeat (3) @(negedge clk);
            if (n == 8) check(retrain_count == 0, "eight flit errors stay under the threshold");
          end
          wait_cycles(3);
          check(retrain_count == 1, "the ninth flit error retrains");
          check(records.size() == 1 && records[0].addr == 40'd1,
                "retrain record names the error bucket");
          cfg.bucket_leak = 16'd256;
          wait_cycles(5);
          wait_active(BRINGUP_LIMIT, took);
          traffic(1000, 0);
          for (int n = 1; n <= 20; n++) begin
            @(negedge clk);
            extra_error = 1;
            @(negedge clk);
            extra_error = 0;
            wait_cycles(300);
          end
          check(retrain_count == 1, "errors spaced past the leak never retrain");
        end
        "revive": begin
          traffic(1000, 1);
          $display("%t lane 3 comes back, carrying marker-like junk", $time);
          stuck = '0;
          traffic(4000, 1);
          check(retrain_count == 0 && u_partner.retrains == 0, "a revived lane causes no retrain");
          check(lane_cfg.skip_lane == 4'd3, "the revived lane stays out of use");
        end
        "retrain_leak": begin
          traffic(1000, 1);
          for (int n = 1; n <= 6; n++) begin
            force_retrain = 1;
            @(posedge clk);
            force_retrain = 0;
            start = cycle;
            while (!retrain && !fail_stop && cycle - start < 2000) @(posedge clk);
            check(retrain && !fail_stop, $sformatf("retrain %0d leaks away", n));
            wait_cycles(5);
            wait_active(BRINGUP_LIMIT, took);
            traffic(1000, 0);
          end
          check(!fail_stop && retrain_count == 6, "six spaced retrains stay under the limit");
        end
        "session": begin
          traffic(1000, 1);
          forget_session = 1;
          @(posedge clk);
          forget_session = 0;
          start = cycle;
          while (!fail_stop && cycle - start < BRINGUP_LIMIT) @(posedge clk);
          $display("%t fail-stop after %0d cycles, reason %0d", $time, cycle - start,
                   status.reason);
          check(fail_stop && status.reason == FS_SESSION,
                "fresh partner fail-stops with FS_SESSION");
          wait_cycles(2);
          check_quiet(3000);
        end
        "prbs_dead": begin
          check_prbs(stuck, "bring-up");
          check_prbs_still(2000, "ACTIVE");
        end
        "reset_gate": begin
          // Drop reset just after an edge, while the lanes send
          traffic(1000, 1);
          @(posedge clk);
          #0.1;
          check(tx_valid != '0, "the lanes send before reset");
          rst_n = 0;
          #0.1;
          check(tx_valid == '0, "no lane sends in the first cycle of reset");
          repeat (4) begin
            @(posedge clk);
            #0.1;
            check(tx_valid == '0, "no lane sends in reset");
          end
          rst_n = 1;
          wait_active(BRINGUP_LIMIT, took);
          check(fresh_count == 2, "fresh start after reset");
          traffic(1000, 1);
        end
        "reset": begin
          traffic(1000, 1);
          rst_n = 0;
          wait_cycles(1);
          check(tx_valid == '0 && !link_active, "quiet in reset");
          wait_cycles(4);
          rst_n = 1;
          check(tx_valid == '0, "no transmit in the first cycle after reset");
          wait_active(BRINGUP_LIMIT, took);
          check(fresh_count == 2, "fresh start after reset");
          traffic(2000, 1);
        end
        "silent_partner": begin
          traffic(1000, 1);
          @(negedge clk);
          partner_hold = 1;
          silent = cycle;
          $display("%t partner goes silent", $time);
          while (!retrain && cycle - silent < 4000) @(posedge clk);
          trip = cycle - silent;
          $display("%t silence retrain %0d cycles after the partner stopped", $time, trip);
          check(retrain, "silence retrains");
          check(trip >= 1024 && trip <= 1024 + 64,
                "the retrain comes SILENCE_TIMEOUT cycles after the last flit");
          start = cycle;
          while (!fail_stop && cycle - start < 5 * 16385) @(posedge clk);
          $display("%t fail-stop after %0d cycles, reason %0d", $time, cycle - start,
                   status.reason);
          check(fail_stop && status.reason == FS_TRAIN_TIMEOUT,
                "the fourth timed-out attempt fail-stops");
          check(cycle - start >= 4 * 16384 && cycle - start <= 4 * 16385 + 64,
                "four attempts of TRAIN_TIMEOUT after the retrain");
          check(retrain_count == 1, "one retrain pulse");
          wait_cycles(3);
          check(records.size() == 5, "four retrain records and one fail-stop record");
          if (records.size() == 5) begin
            check(records[0].code == ER_RETRAIN && records[0].addr == 40'd4,
                  "first record names silence");
            for (int i = 1; i < 4; i++) begin
              check(records[i].code == ER_RETRAIN && records[i].addr == 40'd3, "timeout records");
            end
            check(records[4].code == ER_FAIL_STOP && records[4].addr == 40'(FS_TRAIN_TIMEOUT),
                  "fail-stop record");
          end
          check_quiet(1000);

          // Restart the port with the partner back, and the link comes up afresh
          partner_hold = 0;
          rst_n = 0;
          wait_cycles(4);
          rst_n = 1;
          wait_active(BRINGUP_LIMIT, took);
          check(fresh_count == 2 && !fail_stop, "fresh start after the restart");
          traffic(2000, 1);
        end
        "ready_hold", "ready_hold_fail": begin
          // Hold the PHY on every lane word of a flit in turn
          traffic(1000, 1);
          for (int word = 0; word < (lane_cfg.x4 ? 2 : 1) * BEATS_PER_FLIT; word++) begin
            ready_hold(word, test == "ready_hold_fail");
          end
          foreach (records[i]) begin
            check(records[i].code != ER_RETRAIN, "no attempt timed out");
          end
        end
        "fail_disable": begin
          traffic(1000, 1);
          @(negedge clk);
          enable = 0;
          @(negedge clk);
          check(status.state == LS_DISABLED, "clearing ENABLE disables the port");
          msg_fail = 1;
          msg_fail_reason = 4'(FS_LIVE_TAG);
          @(negedge clk);
          msg_fail = 0;
          check(fail_stop && status.state == LS_FAILED && status.reason == FS_LIVE_TAG,
                "a fail-stop from the pipeline wins over DISABLED");
          enable = 1;
          check_quiet(1000);
          check(records.size() == 1 && records[0].code == ER_FAIL_STOP, "one fail-stop record");
        end
        default: check(0, "unknown test");
      endcase
    end

    $display("chip flits: sent %0d, good %0d, bad %0d; partner flits: sent %0d, good %0d, bad %0d",
             ftx_sent, frx_good, frx_bad, u_partner.sent_flits, u_partner.good_flits,
             u_partner.bad_flits);
    check(block_end_errors == 0, "block ends mark the last word of a block");
    check(u_partner.protocol_errors == 0,
          "control words carry defined states and zero reserved bits");
    check(early_config == 0, "CONFIG only after the partner's MAP arrived");
    check(active_in_training == 0, "the flit layer is idle while training");
    check(lock_changes == 0, "no marker search while ACTIVE");
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      check(int'(prbs_count[lane]) == (prbs_pulses[lane] > 65535 ? 65535 : prbs_pulses[lane]),
            $sformatf("lane %0d PRBS error count matches its error pulses", lane));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("test failed");
    end
    $finish;
  end

  // Stop a hung test
  initial begin
    wait (cycle >= WATCHDOG);
    $display("TEST FAILED: watchdog");
    $error("watchdog");
    $finish;
  end

endmodule
