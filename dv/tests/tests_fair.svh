// Tracker pool sharing tests

localparam real FAIR_SHARE_TARGET = 0.95;
localparam int FAIR_STARVE_TICKS = 8;
localparam int FAIR_STARVE_READS = 320;
localparam int FAIR_STARVE_CLEAN_WINDOWS = 16;

`define JPM_FAIR_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_FAIR_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

bit fair_paced_stop;
bit fair_greedy_stop;
int fair_paced_running;
int fair_greedy_running;

// Random traffic of one host, count requests every period cycles
task automatic fair_paced_host(int host, int count, int period);
  fair_paced_running++;
  while (!fair_paced_stop) begin
    repeat (period) @(posedge clk);
    for (int n = 0; n < count && !fair_paced_stop; n++) begin
      bit found;
      bit [39:0] line;
      tb_req_op_e op;
      line = pick_line(host, found);
      if (!found) continue;
      if ($urandom_range(99) < traffic_read_pct[host]) op = TB_RD;
      else if ($urandom_range(99) < traffic_part_pct[host]) op = TB_WR_PART;
      else op = TB_WR_FULL;
      send_one(host, op, line);
      traffic_sent[host]++;
      if (traffic_sent[host] % 1000 == 0) progress($sformatf("host %0d sent %0d requests", host, traffic_sent[host]));
    end
  end
  fair_paced_running--;
endtask

// Reads of one host on its target extents, as fast as the agent takes them
task automatic fair_greedy_host(int host);
  fair_greedy_running++;
  while (!fair_greedy_stop) begin
    bit found;
    bit [39:0] line;
    line = pick_line(host, found);
    if (found) send_one(host, TB_RD, line);
    else @(posedge clk);
  end
  fair_greedy_running--;
endtask

function automatic real fair_spread(longint first, longint second, real mean);
  return mean > 0.0 ? real'(first > second ? first - second : second - first) / mean : 1.0;
endfunction

// Responses of every host in a window while one host reads with credits returned
task automatic fair_starve_window(int host, int reads, longint length, output longint counts[4]);
  longint opening[4];
  longint closing[4];
  longint start = cycle;
  link_responses(opening);
  run_traffic(4'(1 << host), reads, 100, 0);
  while (cycle - start < length) @(posedge clk);
  link_responses(closing);
  foreach (counts[h]) counts[h] = closing[h] - opening[h];
endtask

// One host holds its read-data credits and offers enough reads to reach the
// per-host cap, while the other three run unpaced reads and writes. The
// reference is the same reads with credits returned, in clean windows of the
// length of the starved one. Two windows that short differed by up to 1.5%
// from the random traffic alone, so 16 are taken, alternating between two
// sets whose totals must agree within 1%.
task automatic test_fair_starve_one();
  /*verilator no_inline_task*/
  longint starved[4];
  longint clean[2][4];
  longint opening[4];
  longint closing[4];
  longint start;
  longint stop;
  longint window;
  longint limit = FAIR_STARVE_TICKS * 256;
  int host = 1;
  int reads = FAIR_STARVE_READS;
  int windows = FAIR_STARVE_CLEAN_WINDOWS;
  bit [3:0] others;
  void'($value$plusargs("starve_host=%d", host));
  void'($value$plusargs("starve_reads=%d", reads));
  void'($value$plusargs("clean_windows=%d", windows));
  if (windows < 2 || windows % 2 != 0) begin
    fail($sformatf("%0d clean windows, which do not split into two equal sets", windows));
    return;
  end
  others = 4'hF & ~4'(1 << host);
  apb_write(LINK_STARVE_LIMIT, 32'(FAIR_STARVE_TICKS));
  link_bring_up(4'hF);
  link_map_all(4'hF);
  link_spread_extents(4'hF, 16);
  hot_pct = 0;
  link_start_traffic(others, 1000000, 50, 30);
  repeat (2000) @(posedge clk);

  // Starved window, until the port fail-stops
  progress($sformatf("host %0d sends %0d reads and holds its credits", host, reads));
  u_probe.set_interval(500);
  `JPM_FAIR_DO(host, hold_credits(1))
  link_responses(opening);
  start = cycle;
  run_traffic(4'(1 << host), reads, 100, 0);
  link_wait_stop(host, start, limit + 20000, stop);
  if (stop >= 0) begin
    longint out = `JPM_FAIR_GET(host, credit_out_pin);
    progress($sformatf("host %0d: the block stopped %0d cycles after its last read-data credit", host, stop - out));
    measure($sformatf("fair_starve_one_stop_host%0d", host), real'(stop - out), "cycles",
            $sformatf("about %0d", limit));
    // The credits ran out a PHY latency and the transmit lanes before the host saw
    // it, and the timer counts in ticks of 256 cycles
    if (out < 0 || stop - out < limit - 256 - TB_PHY_LATENCY - 16 || stop - out > limit + 1024)
      fail($sformatf("host %0d: fail-stop %0d cycles after its credits ran out, limit %0d", host, stop - out,
                     limit));
  end
  link_responses(closing);
  window = cycle - start;
  u_probe.set_interval(0);
  u_probe.print_all();
  foreach (starved[h]) starved[h] = closing[h] - opening[h];
  link_expect_failed(host, LINK_REASON_STARVED);
  `JPM_FAIR_DO(host, flush_requests())
  `JPM_FAIR_DO(host, hold_credits(0))
  model.abandon_host(host);

  // Repeat the same reads with credits returned
  link_wait_down(host, 2000);
  link_restart(host, 100000);
  clean = '{default: '{default: 0}};
  for (int pass = 0; pass < windows; pass++) begin
    longint counts[4];
    fair_starve_window(host, reads, window, counts);
    link_drain_hosts(4'(1 << host));
    foreach (counts[h]) clean[pass % 2][h] += counts[h];
    progress($sformatf("clean window %0d of %0d cycles: %0d, %0d, %0d and %0d responses to hosts 0 to 3", pass,
                       window, counts[0], counts[1], counts[2], counts[3]));
  end
  link_stop_traffic();
  drain_and_check();

  // A clean spread of 1% or more would hide a miss of the 95% target
  for (int h = 0; h < 4; h++) begin
    real clean_mean;
    real spread;
    real share;
    if (!others[h]) continue;
    clean_mean = real'(clean[0][h] + clean[1][h]) / real'(windows);
    spread = fair_spread(clean[0][h], clean[1][h], real'(clean[0][h] + clean[1][h]) / 2.0);
    share = clean_mean > 0.0 ? real'(starved[h]) / clean_mean : 0.0;
    progress($sformatf("host %0d: %0d responses in %0d cycles while host %0d starved, %0.1f a window clean", h,
                       starved[h], window, host, clean_mean));
    measure($sformatf("fair_starve_one_clean_spread_host%0d", h), spread, "ratio", "under 0.01");
    measure($sformatf("fair_starve_one_share_host%0d", h), share, "ratio", "at least 0.95");
    if (spread >= 0.01)
      fail($sformatf("host %0d: the two sets of clean windows differ by %0.3f, too much to measure the share", h,
                     spread));
    if (share < FAIR_SHARE_TARGET)
      fail($sformatf("host %0d: throughput fell to %0.3f of the clean windows", h, share));
  end
endtask

// Hosts 1 and 2 read as fast as their links take requests, with credits
// returned, while hosts 0 and 3 run paced reads and writes. The paced hosts'
// rate in that window is set against two clean windows without hosts 1 and 2,
// which must agree within 1%, as in link_bad_host.
task automatic test_fair_greedy_readers();
  /*verilator no_inline_task*/
  longint clean[2][4];
  longint greedy[4];
  longint opening[4];
  longint closing[4];
  longint greedy_start;
  longint greedy_cycles;
  int clean_cycles = 6000;
  int greedy_window = 8000;
  int count = 2;
  int period = 3;
  real lines;
  void'($value$plusargs("clean_cycles=%d", clean_cycles));
  void'($value$plusargs("greedy_cycles=%d", greedy_window));
  void'($value$plusargs("pace_count=%d", count));
  void'($value$plusargs("pace_period=%d", period));
  link_bring_up(4'hF);
  link_map_all(4'hF);
  link_spread_extents(4'hF, 16);
  hot_pct = 0;

  // Let the greedy hosts use every tag, so that they can hold the per-host cap
  max_outstanding = 256;

  // Half reads, 30% of writes masked: 1.15 memory lines per request, against a
  // quarter of four ports at 5/6 of a line per cycle
  lines = 1.15 * real'(count) / real'(period);
  progress($sformatf("hosts 0 and 3: %0d requests every %0d cycles, %0.3f memory lines per cycle each, a quarter is %0.3f",
                     count, period, lines, real'(PORTS) * 5.0 / 6.0 / 4.0));
  if (lines >= real'(PORTS) * 5.0 / 6.0 / 4.0) fail("paced hosts above a quarter of memory");
  for (int h = 0; h < 4; h += 3) begin
    traffic_read_pct[h] = 50;
    traffic_part_pct[h] = 30;
  end
  fair_paced_stop = 0;
  fork
    fair_paced_host(0, count, period);
    fair_paced_host(3, count, period);
  join_none
  repeat (1000) @(posedge clk);

  // Two clean windows
  for (int pass = 0; pass < 2; pass++) begin
    link_responses(opening);
    repeat (clean_cycles) @(posedge clk);
    link_responses(closing);
    foreach (opening[h]) clean[pass][h] = closing[h] - opening[h];
    progress($sformatf("clean window %0d: %0d and %0d responses to hosts 0 and 3 in %0d cycles", pass,
                       clean[pass][0], clean[pass][3], clean_cycles));
  end

  // Greedy readers
  progress("hosts 1 and 2 read as fast as their links take requests");
  u_probe.set_interval(2000);
  fair_greedy_stop = 0;
  fork
    fair_greedy_host(1);
    fair_greedy_host(2);
  join_none
  link_responses(opening);
  greedy_start = cycle;
  repeat (greedy_window) @(posedge clk);
  link_responses(closing);
  greedy_cycles = cycle - greedy_start;
  u_probe.set_interval(0);
  u_probe.print_all();
  foreach (greedy[h]) greedy[h] = closing[h] - opening[h];
  progress($sformatf("greedy window: %0d and %0d read lines to hosts 1 and 2 in %0d cycles", greedy[1], greedy[2],
                     greedy_cycles));

  // Stop every generator and drain
  fair_greedy_stop = 1;
  fair_paced_stop = 1;
  stop_traffic = 1;
  while (fair_greedy_running != 0 || fair_paced_running != 0) @(posedge clk);
  stop_traffic = 0;
  drain_and_check();
  link_no_retrains(4'hF);

  // A clean spread of 1% or more would hide a miss of the 95% target
  for (int h = 0; h < 4; h += 3) begin
    real clean_rate;
    real greedy_rate;
    real spread;
    clean_rate = real'(clean[0][h] + clean[1][h]) / real'(2 * clean_cycles);
    greedy_rate = real'(greedy[h]) / real'(greedy_cycles);
    spread = fair_spread(clean[0][h], clean[1][h], real'(clean[0][h] + clean[1][h]) / 2.0);
    progress($sformatf("host %0d: %0.4f responses per cycle clean, %0.4f beside the greedy readers", h, clean_rate,
                       greedy_rate));
    measure($sformatf("fair_greedy_clean_spread_host%0d", h), spread, "ratio", "under 0.01");
    measure($sformatf("fair_greedy_share_host%0d", h), clean_rate > 0.0 ? greedy_rate / clean_rate : 0.0, "ratio",
            "at least 0.95");
    if (spread >= 0.01)
      fail($sformatf("host %0d: the clean windows differ by %0.3f, too much to measure the share", h, spread));
    if (greedy_rate < FAIR_SHARE_TARGET * clean_rate)
      fail($sformatf("host %0d: throughput fell from %0.4f to %0.4f responses per cycle", h, clean_rate,
                     greedy_rate));
  end
endtask

task automatic run_fair_test(string name, output bit handled);
  handled = 1;
  case (name)
    "link_starve_one": test_fair_starve_one();
    "link_greedy_readers": test_fair_greedy_readers();
    default: handled = 0;
  endcase
endtask

`undef JPM_FAIR_DO
`undef JPM_FAIR_GET
