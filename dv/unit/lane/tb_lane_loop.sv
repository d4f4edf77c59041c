// Two link ends back to back through the PHY model

`timescale 1ns / 1ps

module tb_lane_loop;
  import jpm_pkg::*;
  import tb_lane_pkg::*;

  localparam int WATCHDOG = 200000;

  logic clk = 0;
  logic rst_n;
  cfg_t cfg;
  int cycle = 0;
  int errors = 0;
  string test;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Wires between the two ends
  logic [LANES-1:0][WORD-1:0] a_tx_data;
  logic [LANES-1:0][WORD-1:0] b_tx_data;
  logic [LANES-1:0][WORD-1:0] a_rx_data;
  logic [LANES-1:0][WORD-1:0] b_rx_data;
  logic [LANES-1:0] a_tx_valid;
  logic [LANES-1:0] b_tx_valid;
  logic [LANES-1:0] a_rx_valid;
  logic [LANES-1:0] b_rx_valid;
  int skew_a[LANES];
  int skew_b[LANES];
  logic [LANES-1:0] stuck;
  int unsigned burst_threshold;
  int bursts_a;
  int bursts_b;

  logic a_flit_valid;
  logic b_flit_valid;
  logic a_flit_ready;
  logic b_flit_ready;
  flit_body_t a_flit;
  flit_body_t b_flit;
  logic a_rx_flit_valid;
  logic b_rx_flit_valid;
  flit_body_t a_rx_flit;
  flit_body_t b_rx_flit;
  link_status_t a_status;
  link_status_t b_status;
  logic a_fail_stop;
  logic b_fail_stop;
  logic a_retrain;
  logic b_retrain;

  tb_lane_phy u_phy_ab (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_data         (a_tx_data),
      .i_valid        (a_tx_valid),
      .i_ready        (1'b1),
      .o_data         (b_rx_data),
      .o_valid        (b_rx_valid),
      .skew           (skew_b),
      .stuck          (stuck),
      .burst_threshold(burst_threshold),
      .bursts         (bursts_b)
  );

  tb_lane_phy u_phy_ba (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_data         (b_tx_data),
      .i_valid        (b_tx_valid),
      .i_ready        (1'b1),
      .o_data         (a_rx_data),
      .o_valid        (a_rx_valid),
      .skew           (skew_a),
      .stuck          (stuck),
      .burst_threshold(burst_threshold),
      .bursts         (bursts_a)
  );

  tb_lane_side u_a (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .i_rx_data   (a_rx_data),
      .i_rx_valid  (a_rx_valid),
      .o_tx_data   (a_tx_data),
      .o_tx_valid  (a_tx_valid),
      .i_flit_valid(a_flit_valid),
      .i_flit      (a_flit),
      .o_flit_ready(a_flit_ready),
      .o_flit_valid(a_rx_flit_valid),
      .o_flit      (a_rx_flit),
      .o_status    (a_status),
      .o_fail_stop (a_fail_stop),
      .o_retrain   (a_retrain)
  );

  tb_lane_side u_b (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .i_rx_data   (b_rx_data),
      .i_rx_valid  (b_rx_valid),
      .o_tx_data   (b_tx_data),
      .o_tx_valid  (b_tx_valid),
      .i_flit_valid(b_flit_valid),
      .i_flit      (b_flit),
      .o_flit_ready(b_flit_ready),
      .o_flit_valid(b_rx_flit_valid),
      .o_flit      (b_rx_flit),
      .o_status    (b_status),
      .o_fail_stop (b_fail_stop),
      .o_retrain   (b_retrain)
  );

  // Number every flit body, so loss, duplication and order show at the far end
  int a_sent = 0;
  int b_sent = 0;
  int a_got = 0;
  int b_got = 0;
  int retrains = 0;

  function automatic flit_body_t numbered_body(input int dir, input int n);
    flit_body_t body;
    body = '0;
    for (int w = 0; w < FLIT_BODY_W / WORD; w++) begin
      body[w*WORD+:WORD] = payload_word(dir, 8'(n), w) ^ 64'(n);
    end
    return body;
  endfunction

  assign a_flit = numbered_body(0, a_sent);
  assign b_flit = numbered_body(1, b_sent);

  always @(posedge clk) begin
    a_flit_valid <= rst_n && $urandom_range(0, 3) != 0;
    b_flit_valid <= rst_n && $urandom_range(0, 3) != 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (a_flit_valid && a_flit_ready) a_sent <= a_sent + 1;
      if (b_flit_valid && b_flit_ready) b_sent <= b_sent + 1;
      if (b_rx_flit_valid) begin
        if (b_rx_flit != numbered_body(0, b_got)) begin
          errors++;
          $display("%t CHECK FAILED: flit %0d from A arrives wrong or out of order", $time, b_got);
        end
        b_got <= b_got + 1;
      end
      if (a_rx_flit_valid) begin
        if (a_rx_flit != numbered_body(1, a_got)) begin
          errors++;
          $display("%t CHECK FAILED: flit %0d from B arrives wrong or out of order", $time, a_got);
        end
        a_got <= a_got + 1;
      end
      if (a_retrain || b_retrain) begin
        retrains <= retrains + 1;
        $display("%t %s retrains", $time, a_retrain ? "A" : "B");
      end
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("%t CHECK FAILED: %s", $time, what);
    end
  endtask

  task automatic wait_active();
    int start;
    start = cycle;
    while (!(a_status.state == LS_ACTIVE && b_status.state == LS_ACTIVE) && cycle - start < 20000)
      @(posedge clk);
    $display("%t both ends active after %0d cycles, skip %0d x4 %0d", $time, cycle - start,
             a_status.lanes.skip_lane, a_status.lanes.x4);
    check(a_status.state == LS_ACTIVE && b_status.state == LS_ACTIVE, "both ends reach ACTIVE");
  endtask

  task automatic wait_retrain();
    int start;
    start = cycle;
    while (a_status.state == LS_ACTIVE && b_status.state == LS_ACTIVE && cycle - start < 2000)
      @(posedge clk);
    check(cycle - start < 2000, "a stuck lane starts retraining");
  endtask

  // Run traffic and check that every sent flit is delivered
  task automatic traffic(input int n);
    int a_start;
    int b_start;
    a_start = b_got;
    b_start = a_got;
    repeat (n) @(posedge clk);
    $display("%t traffic: A to B %0d flits, B to A %0d flits", $time, b_got - a_start,
             a_got - b_start);
    check(b_got - a_start > n / 16 && a_got - b_start > n / 16, "flits flow both ways");
  endtask

  // Run the selected test
  initial begin
    int lane;
    if (!$value$plusargs("test=%s", test)) test = "plain";
    $display("link loop test %s", test);
    cfg = '0;
    cfg.bucket_leak = 16'd256;
    cfg.bucket_thresh = 8'd8;
    cfg.retrain_leak = 24'd1048576;
    cfg.retrain_thresh = 8'd4;
    cfg.train_timeout = 16'd16384;
    cfg.silence_timeout = 16'd1024;
    cfg.replay_timeout = 16'd512;
    for (int l = 0; l < LANES; l++) begin
      skew_a[l] = $urandom_range(0, MAX_SKEW_UI);
      skew_b[l] = $urandom_range(0, MAX_SKEW_UI);
    end
    stuck = '0;
    burst_threshold = 0;
    rst_n = 0;
    repeat (10) @(posedge clk);
    rst_n = 1;
    wait_active();
    traffic(4000);

    case (test)
      "plain": begin
        traffic(16000);
        check(retrains == 0, "no retrain");
      end
      "ber": begin
        burst_threshold = 32'd274878;
        traffic(60000);
        burst_threshold = 0;
        $display("bursts: %0d towards A, %0d towards B", bursts_a, bursts_b);
        check(bursts_a > 5 && bursts_b > 5, "errors were injected");
        check(retrains == 0, "BER 1e-6 causes no retrain");
        traffic(2000);
      end
      "stuck": begin
        lane = $urandom_range(0, 7);
        $display("%t lane %0d sticks", $time, lane);
        stuck[lane] = 1;
        wait_retrain();
        wait_active();
        traffic(4000);
        lane = physical_of($urandom_range(0, 7), int'(a_status.lanes.skip_lane));
        $display("%t lane %0d sticks", $time, lane);
        stuck[lane] = 1;
        wait_retrain();
        wait_active();
        check(a_status.lanes.x4 && b_status.lanes.x4, "two bad lanes run x4");
        traffic(8000);
      end
      default: check(0, "unknown test");
    endcase

    repeat (1000) @(posedge clk);
    $display("A sent %0d, B got %0d; B sent %0d, A got %0d", a_sent, b_got, b_sent, a_got);
    check(!a_fail_stop && !b_fail_stop, "no fail-stop");
    check(a_sent - b_got <= 64 && b_sent - a_got <= 64, "every sent flit arrives");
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
