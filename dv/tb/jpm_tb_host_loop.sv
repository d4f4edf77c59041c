// Host agent against a chip-side agent

module jpm_tb_host_loop;
  import jpm_tb_pkg::*;
  import jpm_tb_cache_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TB_LANES-1:0][TB_LANE_W-1:0] host_to_chip_data;
  logic [TB_LANES-1:0]                host_to_chip_valid;
  logic [TB_LANES-1:0][TB_LANE_W-1:0] chip_to_host_data;
  logic [TB_LANES-1:0]                chip_to_host_valid;
  logic host_ready_out;
  logic host_ready_in;
  logic chip_ready_out;
  logic chip_ready_in;

  bit [511:0] model[bit [39:0]];
  tb_req_t sent[256];
  bit busy[256];
  int outstanding;
  int checked;
  int mismatches;
  string test;
  bit pausing;
  bit [7:0] last_rsp_tag;
  longint last_rsp_pin;
  int last_tag = 255;

  // Shared lines through the cache model, each line's value after every
  // store and uncached write posted so far
  localparam bit [39:0] COH_BASE = 40'h10000;
  localparam int COH_LINES = 48;
  typedef struct {
    int         id;
    bit [39:0]  addr;
    bit [511:0] expected;
  } coh_load_t;
  bit [511:0] coh_value[bit [39:0]];
  coh_load_t coh_loads[$];
  int coh_checked;

  // The four PHY models of the loop, two in each direction
  localparam int CABLES = 4;
  localparam int PAUSE_SHORTEST = 40;
  localparam int PAUSE_LONGEST = 63;
  bit [TB_LANE_W-1:0] cable_words[CABLES][TB_LANES][$];
  bit [TB_LANE_W-1:0] cable_sent[CABLES][TB_LANES][2];
  int cable_gap[CABLES];
  int cable_pauses[CABLES][PAUSE_LONGEST+1];
  longint cable_checked;
  bit cable_check;

  always #1 clk = ~clk;

  jpm_tb_host #(
      .HOST(0)
  ) u_host (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_dut_tx_data     (chip_to_host_data),
      .i_dut_tx_valid    (chip_to_host_valid),
      .o_dut_tx_phy_ready(host_ready_out),
      .o_dut_rx_data     (host_to_chip_data),
      .o_dut_rx_valid    (host_to_chip_valid),
      .o_dut_rx_phy_ready(host_ready_in)
  );

  jpm_tb_host #(
      .HOST     (9),
      .CHIP_SIDE(1'b1)
  ) u_chip (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_dut_tx_data     (host_to_chip_data),
      .i_dut_tx_valid    (host_to_chip_valid),
      .o_dut_tx_phy_ready(chip_ready_out),
      .o_dut_rx_data     (chip_to_host_data),
      .o_dut_rx_valid    (chip_to_host_valid),
      .o_dut_rx_phy_ready(chip_ready_in)
  );

  function automatic void fail(input string message);
    mismatches++;
    $error("%s", message);
  endfunction

  // Check responses against the model
  always @(posedge clk) begin
    while (u_host.rsp_q.size() > 0) begin
      tb_rsp_t response;
      tb_req_t request;
      response = u_host.rsp_q.pop_front();
      request = sent[response.tag];
      if (!busy[response.tag]) fail($sformatf("response for idle tag %0d", response.tag));
      else if (response.op == TB_RD_DATA) begin
        bit [511:0] expected;
        expected = model.exists(request.addr) ? model[request.addr] : '0;
        if (response.data !== expected) fail($sformatf("tag %0d read of %h returned wrong data", response.tag, request.addr));
      end
      if (response.t_rsp_pin <= response.t_req_pin) fail("response before its request");
      last_rsp_tag = response.tag;
      last_rsp_pin = response.t_rsp_pin;
      if (test != "loop_gaps" && test != "loop_silence" && test != "loop_pause" &&
          u_host.send_count[response.tag] == 1 && u_chip.send_count[response.tag] == 1 &&
          (u_chip.chip_req_pin[response.tag] != response.t_req_pin + (u_host.width == 8 ? 3 : 7) ||
          u_chip.chip_rsp_pin[response.tag] != response.t_rsp_pin))
        fail($sformatf("tag %0d pin cycles %0d and %0d, the chip side saw %0d and %0d", response.tag,
                       response.t_req_pin, response.t_rsp_pin, u_chip.chip_req_pin[response.tag],
                       u_chip.chip_rsp_pin[response.tag]));
      busy[response.tag] = 1'b0;
      outstanding--;
      checked++;
    end
  end

  // Each word that leaves a lane must be the next 64 bits of what entered it,
  // behind the lane's skew in bits, and a word may leave only for a word put
  // in, whatever the gaps. A cable starts out holding zeros.
  function automatic void check_cable(input int cable, input int skew[TB_LANES],
                                      input logic [TB_LANES-1:0][TB_LANE_W-1:0] in_data,
                                      input logic [TB_LANES-1:0] in_valid,
                                      input logic [TB_LANES-1:0][TB_LANE_W-1:0] out_data,
                                      input logic [TB_LANES-1:0] out_valid);
    if (|out_valid) begin
      for (int lane = 0; lane < TB_LANES; lane++) begin
        bit [3*TB_LANE_W-1:0] stream;
        bit [TB_LANE_W-1:0] expected;
        if (cable_words[cable][lane].size() == 0) begin
          fail($sformatf("cable %0d lane %0d: a word left that was never put in", cable, lane));
          continue;
        end
        stream = {cable_words[cable][lane].pop_front(), cable_sent[cable][lane][1], cable_sent[cable][lane][0]};
        expected = stream[2*TB_LANE_W-skew[lane]+:TB_LANE_W];
        if (out_data[lane] !== expected)
          fail($sformatf("cable %0d lane %0d: word %h left where the stream holds %h", cable, lane, out_data[lane],
                         expected));
        cable_sent[cable][lane][0] = cable_sent[cable][lane][1];
        cable_sent[cable][lane][1] = stream[3*TB_LANE_W-1:2*TB_LANE_W];
      end
      cable_checked++;
    end
    if (|in_valid) begin
      for (int lane = 0; lane < TB_LANES; lane++) cable_words[cable][lane].push_back(in_data[lane]);
      if (cable_gap[cable] >= PAUSE_SHORTEST && cable_gap[cable] <= PAUSE_LONGEST)
        cable_pauses[cable][cable_gap[cable]]++;
      cable_gap[cable] = 0;
    end else begin
      cable_gap[cable]++;
    end
  endfunction

  always @(posedge clk) begin
    if (cable_check) begin
      check_cable(0, u_host.u_phy_to_dut.skew, u_host.tx_lane_data, u_host.tx_lane_valid, host_to_chip_data,
                  host_to_chip_valid);
      check_cable(1, u_chip.u_phy_from_dut.skew, host_to_chip_data, u_chip.dut_tx_taken, u_chip.rx_lane_data,
                  u_chip.rx_lane_valid);
      check_cable(2, u_chip.u_phy_to_dut.skew, u_chip.tx_lane_data, u_chip.tx_lane_valid, chip_to_host_data,
                  chip_to_host_valid);
      check_cable(3, u_host.u_phy_from_dut.skew, chip_to_host_data, u_host.dut_tx_taken, u_host.rx_lane_data,
                  u_host.rx_lane_valid);
    end
  end

  // Random request on a few lines, one at a time per line
  task automatic issue(input int percent_read);
    tb_req_t request;
    int tag;
    bit line_busy;
    do tag = $urandom_range(last_tag, 0); while (busy[tag]);
    request.tag = 8'(tag);
    do begin
      request.addr = 40'($urandom_range(1023, 0));
      line_busy = 1'b0;
      for (int t = 0; t < 256; t++) if (busy[t] && sent[t].addr == request.addr) line_busy = 1'b1;
    end while (line_busy);
    request.op = $urandom_range(99, 0) < percent_read ? TB_RD : $urandom_range(1, 0) ? TB_WR_FULL : TB_WR_PART;
    for (int w = 0; w < 16; w++) request.data[32*w+:32] = $urandom();
    request.mask = {$urandom(), $urandom()};
    if (request.op == TB_WR_FULL) request.mask = '1;
    if (request.op != TB_RD) begin
      bit [511:0] line;
      line = model.exists(request.addr) ? model[request.addr] : '0;
      for (int i = 0; i < 64; i++) if (request.mask[i]) line[8*i+:8] = request.data[8*i+:8];
      model[request.addr] = line;
    end
    request.t_issue = 0;
    sent[tag] = request;
    busy[tag] = 1'b1;
    outstanding++;
    u_host.send(request);
  endtask

  task automatic traffic(input int count, input int limit);
    for (int n = 0; n < count; n++) begin
      while (outstanding >= limit) @(posedge clk);
      issue(50);
      if ($urandom_range(3, 0) == 0) @(posedge clk);
    end
  endtask

  // Loads of the cache must return every store and write posted before them
  always @(posedge clk) begin
    for (int i = 0; i < coh_loads.size(); i++) begin
      automatic coh_load_t load = coh_loads[i];
      if (!u_host.cache.op_done(load.id)) continue;
      if (u_host.cache.op_status(load.id) != TB_ST_OK)
        fail($sformatf("load of line %h ended with status %0d", load.addr, u_host.cache.op_status(load.id)));
      else if (u_host.cache.op_data(load.id) !== load.expected)
        fail($sformatf("load of line %h returned %h, expected %h", load.addr, u_host.cache.op_data(load.id),
                       load.expected));
      u_host.cache.forget(load.id);
      coh_loads.delete(i);
      coh_checked++;
      i--;
    end
  end

  function automatic bit [511:0] random_line();
    bit [511:0] line;
    for (int w = 0; w < 16; w++) line[32*w+:32] = $urandom();
    return line;
  endfunction

  // Random loads, stores, uncached writes and evictions of a few shared lines
  task automatic coh_traffic(input int count);
    for (int n = 0; n < count; n++) begin
      bit [39:0] addr = COH_BASE + 40'($urandom_range(COH_LINES - 1, 0));
      bit [511:0] value = coh_value.exists(addr) ? coh_value[addr] : '0;
      bit [511:0] data = random_line();
      bit [63:0] mask = $urandom_range(1, 0) ? '1 : {$urandom(), $urandom()};
      int choice = $urandom_range(99, 0);
      while (u_host.cache.ops.size() > 64) @(posedge clk);
      if (choice < 40) begin
        coh_loads.push_back('{id: u_host.cache.post_load(addr), addr: addr, expected: value});
      end else if (choice < 85) begin
        for (int i = 0; i < 64; i++) if (mask[i]) value[8*i+:8] = data[8*i+:8];
        coh_value[addr] = value;
        if (choice < 70) u_host.cache.forget(u_host.cache.post_store(addr, data, mask));
        else u_host.cache.forget(u_host.cache.post_write(addr, data, mask));
      end else begin
        u_host.cache.forget(u_host.cache.post_evict(addr));
      end
      if ($urandom_range(3, 0) == 0) @(posedge clk);
    end
  endtask

  // Write every dirty line back, then memory must hold the last value of each line
  task automatic coh_finish();
    int wrong = 0;
    int waited = 0;

    // Stop the random snoops and let the last ones be answered
    u_chip.chip_snoop_per_mille = 0;
    while (u_chip.chip_snoops_out > 0 && waited++ < 20000) @(posedge clk);
    u_host.cache.flush();
    repeat (200) @(posedge clk);
    foreach (coh_value[addr]) begin
      bit [511:0] stored = u_chip.chip_memory.exists(addr) ? u_chip.chip_memory[addr] : '0;
      if (stored !== coh_value[addr]) begin
        wrong++;
        fail($sformatf("line %h holds %h after the flush, expected %h", addr, stored, coh_value[addr]));
      end
    end
    if (coh_loads.size() != 0) fail($sformatf("%0d loads never finished", coh_loads.size()));
    if (u_chip.chip_snoops_sent != u_chip.chip_answers || u_host.snoops_received != u_host.answers_sent)
      fail($sformatf("%0d snoops sent, %0d received, %0d answers sent, %0d taken", u_chip.chip_snoops_sent,
                     u_host.snoops_received, u_host.answers_sent, u_chip.chip_answers));
    if (u_host.late_answers != 0) fail($sformatf("%0d answers later than the bound", u_host.late_answers));
    if (u_chip.chip_snoops_sent == 0 || u_chip.chip_answer_lines == 0 || u_host.cache.wbs == 0 ||
        u_chip.chip_stale_wbs == 0 || u_chip.chip_answers_overtaking == 0)
      fail("the run made no snoop, snoop data, write-back, stale write-back or answer out of order");
    $display("[%0d] cache: %0d loads checked (%0d hits), %0d stores, %0d writes, %0d WBs (%0d stale), %0d drops",
             u_host.cycle, coh_checked, u_host.cache.hits, u_host.cache.stores, u_host.cache.writes,
             u_host.cache.wbs, u_chip.chip_stale_wbs, u_host.cache.drops);
    $display("[%0d] snoops: %0d sent, %0d with data, %0d answers ahead of an older snoop, longest answer wait %0d",
             u_host.cycle, u_chip.chip_snoops_sent, u_chip.chip_answer_lines, u_chip.chip_answers_overtaking,
             u_host.max_answer_wait);
    checked += coh_checked;
  endtask

  task automatic drain(input int max_cycles);
    int waited = 0;
    while (outstanding > 0 && waited < max_cycles) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding > 0) fail($sformatf("%0d requests unanswered", outstanding));
  endtask

  task automatic wait_up(input int max_cycles);
    int waited = 0;
    while (!(u_host.link_up && u_chip.link_up) && waited < max_cycles) begin
      @(posedge clk);
      waited++;
    end
    if (!u_host.link_up) fail("link did not come up");
    $display("[%0d] link up after %0d cycles", u_host.cycle, waited);
  endtask

  // Pause one side or the other now and then, for 2 to 12 cycles
  task automatic random_pauses();
    pausing = 1'b1;
    fork
      while (pausing) begin
        int cycles = $urandom_range(12, 2);
        repeat ($urandom_range(400, 100)) @(posedge clk);
        if (!pausing) break;
        if ($urandom_range(1, 0) == 0) u_chip.pause(cycles);
        else u_host.pause(cycles);
      end
    join_none
  endtask

  // Pause each side once for every length from 40 to 63 cycles, in random order
  task automatic pause_sweep();
    int lengths[$];
    for (int n = PAUSE_SHORTEST; n <= PAUSE_LONGEST; n++) begin
      lengths.push_back(n);
      lengths.push_back(-n);
    end
    lengths.shuffle();
    foreach (lengths[i]) begin
      repeat ($urandom_range(300, 100)) @(posedge clk);
      if (lengths[i] > 0) u_host.pause(lengths[i]);
      else u_chip.pause(-lengths[i]);
      repeat (lengths[i] > 0 ? lengths[i] : -lengths[i]) @(posedge clk);
    end
    $display("[%0d] %0d pauses done", u_host.cycle, lengths.size());
  endtask

  // Each cable must have carried a pause of every length
  function automatic void check_pauses();
    for (int cable = 0; cable < CABLES; cable++) begin
      string missing = "";
      for (int n = PAUSE_SHORTEST; n <= PAUSE_LONGEST; n++)
        if (cable_pauses[cable][n] == 0) missing = {missing, $sformatf(" %0d", n)};
      if (missing != "") fail($sformatf("cable %0d carried no pause of%s cycles", cable, missing));
    end
  endfunction

  // The chip side falls silent right after the flit with a read response,
  // which the host must still receive whole, at the pin cycle the chip side gave
  task automatic final_silence();
    longint built = u_chip.flits_sent;
    longint sent_total;
    int tag;
    issue(100);
    tag = 0;
    for (int t = 0; t < 256; t++) if (busy[t]) tag = t;
    while (u_chip.flits_sent == built) @(posedge clk);
    u_chip.go_silent();
    while (!u_chip.muted) @(posedge clk);
    sent_total = u_chip.flits_sent + u_chip.flits_replayed + u_chip.idle_sent;
    $display("[%0d] chip side silent after %0d flits, its last one answers tag %0d", u_host.cycle, sent_total, tag);

    // Two cable models in each direction of the loop, then the drain, and well before the retrain on the silence
    repeat (2 * TB_PHY_LATENCY + 20) @(posedge clk);
    if (outstanding != 0) fail("the read response in the last flit before the silence was not received");
    else if (last_rsp_tag != 8'(tag) || last_rsp_pin != u_chip.chip_rsp_pin[tag])
      fail($sformatf("last response tag %0d at pin cycle %0d, the chip side sent tag %0d at %0d", last_rsp_tag,
                     last_rsp_pin, tag, u_chip.chip_rsp_pin[tag]));
    if (u_host.flits_received != sent_total)
      fail($sformatf("host received %0d flits of the %0d sent before the silence", u_host.flits_received,
                     sent_total));
    $display("[%0d] host received %0d flits, %0d words of a flit pending", u_host.cycle, u_host.flits_received,
             u_host.rx_word);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "loop_basic";
    $display("loopback test %s", test);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Skew on the receive side of each agent, so each sees word-aligned pins
    for (int lane = 0; lane < TB_LANES; lane++) begin
      u_host.u_phy_from_dut.set_skew(lane, $urandom_range(TB_MAX_SKEW, 0));
      u_chip.u_phy_from_dut.set_skew(lane, $urandom_range(TB_MAX_SKEW, 0));
    end

    // Give one lane in use the largest skew and another none
    if (test == "loop_pause") begin
      int slow = $urandom_range(7, 0);
      int fast = (slow + $urandom_range(7, 1)) % 8;
      u_host.u_phy_from_dut.set_skew(slow, TB_MAX_SKEW);
      u_host.u_phy_from_dut.set_skew(fast, 0);
      u_chip.u_phy_from_dut.set_skew(fast, TB_MAX_SKEW);
      u_chip.u_phy_from_dut.set_skew(slow, 0);
      $display("lane %0d at %0d UI toward the host and lane %0d toward the chip", slow, TB_MAX_SKEW, fast);
    end

    // A chip side with a snoop directory, and a host whose snoop limit is small
    // enough for the chip side to wait for class-C credits
    if (test == "loop_coh" || test == "loop_coh_noise") begin
      last_tag = 127;
      u_host.set_snoop_limit(2);
      u_host.cache.own_load_pct = 30;
      u_host.cache.set_evictions(20);
      u_host.cache.set_answer_delay(0, 40);
      u_chip.chip_coherent = 1'b1;
      u_chip.chip_snoop_per_mille = 30;
      u_chip.chip_snoop_max = 6;
    end

    // Check the cables wherever no lane fault or bit error changes the words
    cable_check = test == "loop_basic" || test == "loop_gaps" || test == "loop_silence" || test == "loop_pause" ||
        test == "loop_coh";

    if (test == "loop_gaps") begin
      u_host.set_gaps(5);
      u_chip.set_gaps(5);
    end
    if (test == "loop_x4") begin
      u_host.set_stuck(2, 1);
      u_chip.set_stuck(6, 3);
    end
    wait_up(20000);

    if (test == "loop_noise") begin
      u_host.set_ber(2e-6, 16);
    end
    if (test == "loop_lane_fail") begin
      fork
        begin
          repeat (300) @(posedge clk);
          $display("[%0d] lane 3 sticks", u_host.cycle);
          u_host.set_stuck(3, 2);
        end
      join_none
    end
    if (test == "loop_silence") random_pauses();
    if (test == "loop_pause") begin
      pausing = 1'b1;
      fork
        begin
          pause_sweep();
          pausing = 1'b0;
        end
        while (pausing) traffic(100, 64);
      join
    end else if (test == "loop_coh" || test == "loop_coh_noise") begin
      if (test == "loop_coh_noise") u_host.set_ber(2e-6, 16);
      if (u_host.peer_limit_c != TB_CHIP_CREDIT_C || u_chip.peer_limit_c != 2)
        fail($sformatf("class C limits %0d and %0d", u_host.peer_limit_c, u_chip.peer_limit_c));
      fork
        traffic(1500, 48);
        coh_traffic(6000);
      join
    end else begin
      traffic(test == "loop_basic" ? 400 : test == "loop_noise" ? 20000 : 1500, 64);
    end
    drain(30000);
    if (test == "loop_coh" || test == "loop_coh_noise") coh_finish();
    pausing = 1'b0;
    if (test == "loop_pause") begin
      if (u_host.retrains != 0 || u_chip.retrains != 0 || u_host.crc_errors != 0 || u_chip.crc_errors != 0 ||
          u_host.naks_sent != 0 || u_chip.naks_sent != 0 || u_host.replay_timeouts != 0 ||
          u_chip.replay_timeouts != 0)
        fail($sformatf("pauses gave %0d and %0d retrains, %0d and %0d CRC errors, %0d and %0d ERROR acks, %s",
                       u_host.retrains, u_chip.retrains, u_host.crc_errors, u_chip.crc_errors, u_host.naks_sent,
                       u_chip.naks_sent, $sformatf("%0d and %0d replay timeouts", u_host.replay_timeouts,
                                                   u_chip.replay_timeouts)));
      check_pauses();
    end
    if (test == "loop_silence") begin
      if (u_host.retrains != 0 || u_chip.retrains != 0 || u_host.crc_errors != 0 || u_chip.crc_errors != 0)
        fail($sformatf("pauses gave %0d and %0d retrains, %0d and %0d CRC errors", u_host.retrains,
                       u_chip.retrains, u_host.crc_errors, u_chip.crc_errors));
      final_silence();
    end
    if (test == "loop_lane_fail" && (u_host.width != 8 || u_host.skip_lane != 3))
      fail($sformatf("link at x%0d with lane %0d skipped", u_host.width, u_host.skip_lane));
    if (test == "loop_x4" && u_host.width != 4) fail("link not at x4");

    if (cable_check) $display("%0d cycles of lane words checked on the four cables", cable_checked);
    $display("checked %0d, sent %0d flits, replayed %0d, CRC errors %0d, retrains %0d, naks %0d, timeouts %0d",
             checked, u_host.flits_sent, u_host.flits_replayed, u_host.crc_errors, u_host.retrains,
             u_host.naks_received, u_host.replay_timeouts);
    if (u_host.errors + u_chip.errors + mismatches == 0 && checked > 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $error("%0d agent errors, %0d mismatches", u_host.errors + u_chip.errors, mismatches);
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("TEST FAILED");
    $error("watchdog");
    $finish;
  end

endmodule
