// Corner-case tests

localparam bit [11:0] CORNER_NAKS_SENT = 12'h01C;
localparam bit [11:0] CORNER_REPLAYS = 12'h020;
localparam bit [11:0] CORNER_RETRAINS = 12'h024;
localparam bit [11:0] CORNER_FAIL_STOPS = 12'h028;
localparam int CORNER_WAIT = 20000;
localparam int CORNER_LOST_HEADERS = 3;

// Agent counters that corner_wait_for watches
localparam int CORNER_FLITS_SENT = 0;
localparam int CORNER_FLITS_DELIVERED = 1;
localparam int CORNER_READ_LINES = 2;
localparam int CORNER_RX_REPLAYED = 3;
localparam int CORNER_TX_REPLAYED = 4;

// The host agents sit in a generate loop, so each access names its instance
`define JPM_CORNER_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_CORNER_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

// Writes and reads of one AXI port seen at the pins, for one line
typedef struct {
  longint     cycle;
  line_data_t data;
} corner_write_t;

bit [39:0] corner_watch_addr;
int corner_watch_port = -1;
corner_write_t corner_writes[$];
longint corner_reads_seen;

task automatic corner_read_port(int host, bit [11:0] offset, output bit [31:0] value);
  apb_read(link_reg(host, offset), value);
endtask

task automatic corner_counters(int host, output bit [31:0] naks, output bit [31:0] replays,
                               output bit [31:0] retrains, output bit [31:0] stops);
  corner_read_port(host, CORNER_NAKS_SENT, naks);
  corner_read_port(host, CORNER_REPLAYS, replays);
  corner_read_port(host, CORNER_RETRAINS, retrains);
  corner_read_port(host, CORNER_FAIL_STOPS, stops);
endtask

// Wait for an agent field to pass a value, or fail
task automatic corner_wait_for(string what, int host, int which, longint above, longint max_cycles);
  longint start = cycle;
  longint value;
  forever begin
    case (which)
      CORNER_FLITS_SENT: value = `JPM_CORNER_GET(host, flits_sent);
      CORNER_FLITS_DELIVERED: value = `JPM_CORNER_GET(host, flits_delivered);
      CORNER_READ_LINES: value = `JPM_CORNER_GET(host, rx_data_lines);
      CORNER_RX_REPLAYED: value = `JPM_CORNER_GET(host, rx_replayed);
      default: value = `JPM_CORNER_GET(host, flits_replayed);
    endcase
    if (value > above) return;
    if (cycle - start > max_cycles) begin
      fail($sformatf("host %0d: %s did not happen within %0d cycles", host, what, max_cycles));
      return;
    end
    @(posedge clk);
  end
endtask

// Wait until the host's next flit to the block, or the next it expects, lies in a range
task automatic corner_wait_sequence(int host, bit receive, int low, int high);
  longint start = cycle;
  forever begin
    int seq = receive ? int'(`JPM_CORNER_GET(host, expected_seq)) : int'(`JPM_CORNER_GET(host, tail_seq));
    if (seq >= low && seq <= high) return;
    if (cycle - start > 3 * CORNER_WAIT) begin
      fail($sformatf("host %0d: sequence number %0d never reached %0d", host, seq, low));
      return;
    end
    @(posedge clk);
  end
endtask

// Reads of the host's first two extents, one request per line
task automatic corner_reads(int host, int count);
  for (int n = 0; n < count; n++) send_one(host, TB_RD, model.host_line(n % 2, (n / 2) % LINES_PER_EXTENT));
endtask

task automatic corner_writes_then_reads(int host, int writes, int reads);
  for (int n = 0; n < writes; n++) send_one(host, TB_WR_FULL, model.host_line(n % 2, (n / 2) % LINES_PER_EXTENT));
  corner_reads(host, reads);
endtask

task automatic corner_start(bit [3:0] mask);
  bring_up(mask);
  map_host_extents(mask, 2);
  progress("fill the extents");
  run_traffic(mask, 200, 30, 30);
  drain_and_check();
endtask

// Port still up, no retrain and no fail-stop since the counters were read
task automatic corner_expect_quiet(int host, bit [31:0] retrains_before, bit [31:0] stops_before,
                                   int agent_retrains_before);
  bit [31:0] naks;
  bit [31:0] replays;
  bit [31:0] retrains;
  bit [31:0] stops;
  corner_counters(host, naks, replays, retrains, stops);
  check_port_active(host);
  if (retrains != retrains_before || `JPM_CORNER_GET(host, retrains) != agent_retrains_before)
    fail($sformatf("host %0d: %0d retrains at the port, %0d at the agent", host, retrains - retrains_before,
                   `JPM_CORNER_GET(host, retrains) - agent_retrains_before));
  if (stops != stops_before) fail($sformatf("host %0d: %0d fail-stops", host, stops - stops_before));
endtask

// A second error in the block's replay to a host
task automatic corner_error_in_block_replay(int host, int skip, bit header);
  bit [31:0] naks0, replays0, retrains0, stops0;
  bit [31:0] naks1, replays1, retrains1, stops1;
  int agent_naks = `JPM_CORNER_GET(host, naks_sent);
  int agent_retrains = `JPM_CORNER_GET(host, retrains);
  longint start = cycle;
  longint lines = `JPM_CORNER_GET(host, rx_data_lines);
  corner_counters(host, naks0, replays0, retrains0, stops0);
  progress($sformatf("host %0d: error in a flit from the block, then in flit %0d of its replay (%s)", host, skip,
                     header ? "header" : "payload"));

  // Hit a flit once the read data flows, then one flit of the replay
  corner_reads(host, 150);
  corner_wait_for("read data", host, CORNER_READ_LINES, lines + 15, CORNER_WAIT);
  `JPM_CORNER_DO(host, corrupt_next_rx())
  `JPM_CORNER_DO(host, corrupt_rx_replay(skip, header))
  wait_host_idle(host, 40000);

  corner_counters(host, naks1, replays1, retrains1, stops1);
  progress($sformatf("host %0d: %0d ERROR acks sent by the agent, %0d replays at the port, %0d replayed flits seen",
                     host, `JPM_CORNER_GET(host, naks_sent) - agent_naks, replays1 - replays0,
                     `JPM_CORNER_GET(host, rx_replayed)));
  if (`JPM_CORNER_GET(host, rx_replay_corrupt_cycle) < start)
    fail($sformatf("host %0d: the block's replay was too short to take a second error", host));
  else if (`JPM_CORNER_GET(host, naks_sent) - agent_naks < 2 || replays1 - replays0 < 2)
    fail($sformatf("host %0d: %0d ERROR acks sent, %0d replays started by the port, expected 2 each", host,
                   `JPM_CORNER_GET(host, naks_sent) - agent_naks, replays1 - replays0));
  corner_expect_quiet(host, retrains0, stops0, agent_retrains);
endtask

// A second error in the host's replay to the block. The ERROR of the first
// error comes back a round trip after the flit, and so does the ERROR of an
// error in the first replayed flit, so the replay of one round trip of flits
// has just ended when the second ERROR arrives. With lost set, the host takes
// the first ERROR and the IGNORED headers after it as CRC1 failures and rewinds
// that many headers later, so its replay runs longer than the round trip and
// the second ERROR must arrive while it still resends.
task automatic corner_error_in_host_replay(int host, int skip, bit header, int lost = 0);
  bit [31:0] naks0, replays0, retrains0, stops0;
  bit [31:0] naks1, replays1, retrains1, stops1;
  int agent_naks = `JPM_CORNER_GET(host, naks_received);
  int agent_naks_in_replay = `JPM_CORNER_GET(host, naks_in_replay);
  int drops = `JPM_CORNER_GET(host, rx_error_drops);
  int expected = lost > 0 ? 1 : 2;
  int agent_retrains = `JPM_CORNER_GET(host, retrains);
  longint start = cycle;
  longint flits = `JPM_CORNER_GET(host, flits_sent);
  corner_counters(host, naks0, replays0, retrains0, stops0);
  progress($sformatf("host %0d: error in a flit to the block, then in flit %0d of the replay (%s), %0d headers lost",
                     host, skip, header ? "header" : "payload", lost));

  // Hit a new flit once the host sends back to back, then one flit of its replay
  corner_writes_then_reads(host, 90, 60);
  corner_wait_for("flits to the block", host, CORNER_FLITS_SENT, flits + 4, CORNER_WAIT);
  `JPM_CORNER_DO(host, corrupt_next_flit())
  `JPM_CORNER_DO(host, corrupt_replay(skip, header))
  if (lost > 0) `JPM_CORNER_DO(host, drop_rx_error(lost))
  wait_host_idle(host, 40000);

  corner_counters(host, naks1, replays1, retrains1, stops1);
  progress($sformatf("host %0d: %0d ERROR acks from the port (NAKS_SENT %0d), %0d flits replayed", host,
                     `JPM_CORNER_GET(host, naks_received) - agent_naks, naks1 - naks0,
                     `JPM_CORNER_GET(host, flits_replayed)));
  if (`JPM_CORNER_GET(host, replay_corrupt_cycle) < start)
    fail($sformatf("host %0d: the host's replay was too short to take a second error", host));
  else if (`JPM_CORNER_GET(host, naks_received) - agent_naks < expected || naks1 - naks0 < 2)
    fail($sformatf("host %0d: the agent took %0d ERROR acks, the port counted %0d, expected %0d and 2", host,
                   `JPM_CORNER_GET(host, naks_received) - agent_naks, naks1 - naks0, expected));
  else if (`JPM_CORNER_GET(host, rx_error_drops) - drops != lost)
    fail($sformatf("host %0d: %0d of %0d headers lost from the first ERROR on", host,
                   `JPM_CORNER_GET(host, rx_error_drops) - drops, lost));
  else if (lost > 0 && `JPM_CORNER_GET(host, naks_in_replay) == agent_naks_in_replay)
    fail($sformatf("host %0d: the second ERROR arrived after the replay had ended", host));
  corner_expect_quiet(host, retrains0, stops0, agent_retrains);
endtask

task automatic test_corner_replay_error();
  /*verilator no_inline_task*/
  corner_start(4'b0011);

  // The first replayed flit is the one the receiver waits for in discard mode
  corner_error_in_block_replay(0, 0, 0);
  corner_error_in_block_replay(0, 2, 0);
  corner_error_in_block_replay(0, 2, 1);
  corner_error_in_host_replay(1, 0, 0);
  corner_error_in_host_replay(1, 2, 0);
  corner_error_in_host_replay(1, 2, 1);
  corner_error_in_host_replay(1, 0, 0, CORNER_LOST_HEADERS);
  drain_and_check();
endtask

// Acks lost where the sequence numbers wrap, in both directions
task automatic test_corner_ack_wrap();
  /*verilator no_inline_task*/
  bit [31:0] naks0 [2], replays0 [2], retrains0 [2], stops0 [2];
  bit [31:0] naks1 [2], replays1 [2], retrains1 [2], stops1 [2];
  int agent_naks_sent;
  int agent_naks_received;
  corner_start(4'b0011);
  for (int h = 0; h < 2; h++) corner_counters(h, naks0[h], replays0[h], retrains0[h], stops0[h]);
  agent_naks_sent = g_host[0].u_host.naks_sent;
  agent_naks_received = g_host[1].u_host.naks_received;

  // Host 0 loses the block's acks of its flits 255 to 2, host 1 loses its own acks of the block's
  link_start_traffic(4'b0011, 1000000, 50, 30);
  for (int pass = 0; pass < 2; pass++) begin
    fork
      begin
        corner_wait_sequence(0, 0, 200, 240);
        progress($sformatf("host 0: at flit %0d, the block's acks near the wrap will be lost",
                           g_host[0].u_host.tail_seq));
        g_host[0].u_host.drop_rx_acks_near(8'd255, 2);
      end
      begin
        corner_wait_sequence(1, 1, 200, 240);
        progress($sformatf("host 1: at flit %0d from the block, its acks near the wrap will be lost",
                           g_host[1].u_host.expected_seq));
        g_host[1].u_host.lose_acks_near(8'd255, 2);
      end
    join
    corner_wait_for("the wrap toward the block", 0, CORNER_FLITS_SENT, g_host[0].u_host.flits_sent + 100,
                    3 * CORNER_WAIT);
    corner_wait_for("the wrap from the block", 1, CORNER_FLITS_DELIVERED, g_host[1].u_host.flits_delivered + 100,
                    3 * CORNER_WAIT);
  end
  link_stop_traffic();
  drain_and_check();

  for (int h = 0; h < 2; h++) corner_counters(h, naks1[h], replays1[h], retrains1[h], stops1[h]);
  progress($sformatf("host 0: %0d flits sent, %0d headers lost, %0d ERROR acks sent, %0d port replays",
                     g_host[0].u_host.flits_sent, g_host[0].u_host.rx_ack_losses,
                     g_host[0].u_host.naks_sent - agent_naks_sent, replays1[0] - replays0[0]));
  progress($sformatf("host 1: %0d flits received, %0d headers lost, %0d ERROR acks taken, %0d port replays",
                     g_host[1].u_host.flits_delivered, g_host[1].u_host.ack_losses,
                     g_host[1].u_host.naks_received - agent_naks_received, replays1[1] - replays0[1]));
  if (g_host[0].u_host.rx_ack_losses != 4 || g_host[1].u_host.ack_losses != 4)
    fail($sformatf("%0d and %0d of 4 headers lost at the wrap", g_host[0].u_host.rx_ack_losses,
                   g_host[1].u_host.ack_losses));

  // Each lost header costs one ERROR and one replay, and never a replay timeout
  if (replays1[0] - replays0[0] < 1 || replays1[0] - replays0[0] > g_host[0].u_host.naks_sent - agent_naks_sent)
    fail($sformatf("host 0: %0d replays at the port for %0d ERROR acks", replays1[0] - replays0[0],
                   g_host[0].u_host.naks_sent - agent_naks_sent));
  if (replays1[1] != replays0[1])
    fail($sformatf("host 1: %0d replays at the port with no error toward the host", replays1[1] - replays0[1]));
  if (naks1[1] == naks0[1] || g_host[1].u_host.naks_received == agent_naks_received)
    fail("host 1: the port sent no ERROR for the lost headers");
  for (int h = 0; h < 2; h++) begin
    if (`JPM_CORNER_GET(h, replay_timeouts) != 0)
      fail($sformatf("host %0d: %0d replay timeouts at the agent", h, `JPM_CORNER_GET(h, replay_timeouts)));
    corner_expect_quiet(h, retrains0[h], stops0[h], 0);
  end
endtask

// Header CRC failures on headers that return credits
task automatic test_corner_credit_crc();
  /*verilator no_inline_task*/
  bit [31:0] naks0 [2], replays0 [2], retrains0 [2], stops0 [2];
  longint start;
  longint reference;
  progress("host 0 grants the block 4 completions and 4 read-data lines");
  g_host[0].u_host.set_credit_limits(4, 4);
  corner_start(4'b0011);

  // Time a burst that the four read-data credits pace
  start = cycle;
  corner_reads(0, 200);
  wait_host_idle(0, 20000);
  reference = cycle - start;
  progress($sformatf("host 0: 200 reads at a limit of 4 took %0d cycles before any header was broken", reference));
  for (int h = 0; h < 2; h++) corner_counters(h, naks0[h], replays0[h], retrains0[h], stops0[h]);

  // Host 0's returns are lost, so the block must take them from the next good header
  progress("host 0: headers that return credits are broken");
  g_host[0].u_host.break_credit_headers(8, 200);

  // Host 1 waits on write credits, and loses the headers that return them
  progress("host 1: headers from the block that return credits are lost");
  g_host[1].u_host.drop_rx_credit_headers(8, 200);
  start = cycle;
  fork
    run_traffic(4'b0001, 800, 60, 30);
    begin
      for (int round = 0; round < 4 || g_host[1].u_host.rx_credit_drop_left > 0 && round < 12; round++) begin
        corner_writes_then_reads(1, 150, 30);
        wait_host_idle(1, 40000);
      end
    end
  join
  drain_and_check();
  progress($sformatf("%0d cycles, %0d headers broken by host 0, %0d lost by host 1", cycle - start,
                     g_host[0].u_host.credit_breaks, g_host[1].u_host.rx_credit_drops));
  if (g_host[0].u_host.credit_breaks != 8 || g_host[1].u_host.rx_credit_drops != 8)
    fail($sformatf("%0d and %0d of 8 credit headers broken", g_host[0].u_host.credit_breaks,
                   g_host[1].u_host.rx_credit_drops));
  for (int h = 0; h < 2; h++) corner_expect_quiet(h, retrains0[h], stops0[h], 0);

  // One credit lost of four would slow the same burst by a third
  progress("host 0: the same burst after the lost returns");
  start = cycle;
  corner_reads(0, 200);
  wait_host_idle(0, 20000);
  progress($sformatf("host 0: 200 reads at a limit of 4 took %0d cycles", cycle - start));
  if (real'(cycle - start) > 1.15 * real'(reference))
    fail($sformatf("host 0: the burst took %0d cycles against %0d before, so read-data credits were lost",
                   cycle - start, reference));
  drain_and_check();
endtask

// A lane sticks while one side replays, and the link moves to the spare
task automatic corner_lane_in_block_replay(int host, int lane);
  longint lines = `JPM_CORNER_GET(host, rx_data_lines);
  longint replayed = `JPM_CORNER_GET(host, rx_replayed);
  longint start;
  longint waited;
  corner_reads(host, 200);
  corner_wait_for("read data", host, CORNER_READ_LINES, lines + 15, CORNER_WAIT);
  `JPM_CORNER_DO(host, corrupt_next_rx())
  corner_wait_for("the block's replay", host, CORNER_RX_REPLAYED, replayed, CORNER_WAIT);
  start = cycle;
  progress($sformatf("host %0d: lane %0d sticks at 1 while the block replays", host, lane));
  `JPM_CORNER_DO(host, set_stuck(lane, 2))
  link_wait_down(host, LINK_RETRAIN_LIMIT);
  link_wait_up(host, LINK_RETRAIN_LIMIT, waited);
  progress($sformatf("host %0d: link up again %0d cycles after the lane stuck", host, cycle - start));
  link_check_port(host, 8, lane);
  wait_host_idle(host, 40000);
endtask

task automatic corner_lane_in_host_replay(int host, int lane);
  longint flits = `JPM_CORNER_GET(host, flits_sent);
  longint replayed = `JPM_CORNER_GET(host, flits_replayed);
  longint start;
  longint waited;
  corner_writes_then_reads(host, 90, 60);
  corner_wait_for("flits to the block", host, CORNER_FLITS_SENT, flits + 4, CORNER_WAIT);
  `JPM_CORNER_DO(host, corrupt_next_flit())
  corner_wait_for("the host's replay", host, CORNER_TX_REPLAYED, replayed, CORNER_WAIT);
  if (`JPM_CORNER_GET(host, tx_ptr) == `JPM_CORNER_GET(host, tail_seq))
    fail($sformatf("host %0d: the replay ended before the lane stuck", host));
  start = cycle;
  progress($sformatf("host %0d: lane %0d sticks at 0 while the host replays", host, lane));
  `JPM_CORNER_DO(host, set_stuck(lane, 1))
  link_wait_down(host, LINK_RETRAIN_LIMIT);
  link_wait_up(host, LINK_RETRAIN_LIMIT, waited);
  progress($sformatf("host %0d: link up again %0d cycles after the lane stuck", host, cycle - start));
  link_check_port(host, 8, lane);
  wait_host_idle(host, 40000);
endtask

task automatic test_corner_lane_replay();
  /*verilator no_inline_task*/
  int lanes[2];
  lanes[0] = $urandom_range(7);
  lanes[1] = $urandom_range(7);
  corner_start(4'b0011);
  corner_lane_in_block_replay(0, lanes[0]);
  corner_lane_in_host_replay(1, lanes[1]);
  progress("traffic on the spare lanes");
  run_traffic(4'b0011, 300, 50, 30);
  drain_and_check();
  for (int h = 0; h < 2; h++) begin
    bit [31:0] retrains;
    corner_read_port(h, CORNER_RETRAINS, retrains);
    progress($sformatf("host %0d: %0d retrains at the port, %0d at the agent", h, retrains,
                       `JPM_CORNER_GET(h, retrains)));
    check_port_active(h);
  end
endtask

// Watch one line's writes and reads at the AXI pins of its port
task automatic corner_watch_line();
  bit [39:0] aw_addr[$];
  line_data_t w_data[$];
  forever begin
    @(posedge clk);
    if (corner_watch_port < 0 || !rst_n) continue;
    if (awvalid[corner_watch_port] && awready[corner_watch_port]) aw_addr.push_back(awaddr[corner_watch_port]);
    if (wvalid[corner_watch_port] && wready[corner_watch_port]) w_data.push_back(wdata[corner_watch_port]);
    if (arvalid[corner_watch_port] && arready[corner_watch_port] && araddr[corner_watch_port] == corner_watch_addr)
      corner_reads_seen++;
    while (aw_addr.size() != 0 && w_data.size() != 0) begin
      bit [39:0] addr = aw_addr.pop_front();
      line_data_t data = w_data.pop_front();
      if (addr == corner_watch_addr) corner_writes.push_back('{cycle, data});
    end
  end
endtask

task automatic corner_set_hold(int port, bit on);
  case (port)
    0: g_mem[0].u_mem.hold_responses = on;
    1: g_mem[1].u_mem.hold_responses = on;
    2: g_mem[2].u_mem.hold_responses = on;
    default: g_mem[3].u_mem.hold_responses = on;
  endcase
endtask

// Host 0's masked write holds its line while the extent moves to host 1
task automatic test_corner_reassign_lock();
  /*verilator no_inline_task*/
  int extent = 40;
  int line_offset = 5;
  bit [39:0] line = model.host_line(0, line_offset);
  longint device_line = (longint'(extent) << (EXTENT_LOG2 - 6)) | line_offset;
  longint axi_line = ((device_line >> 4) << 2) | (device_line & 3);
  int port = int'((device_line >> 2) & 3);
  int tag;
  line_data_t merged;
  extent_state_e state;
  int owner_host;
  int owner_index;
  longint sent_cycle;
  longint start;
  bit merged_seen;
  bit zero_seen;

  // Turn the memory timeout off so the held read cannot end the write in ERROR
  apb_write(REG_TRK_TIMEOUT, 0);
  bring_up(4'b0011);
  map_extent(0, 0, extent, 1);
  corner_watch_addr = 40'(axi_line) << 6;
  corner_watch_port = port;
  fork
    corner_watch_line();
  join_none

  progress($sformatf("host 0: fill device line %h on port %0d", device_line, port));
  for (int offset = 0; offset < 8; offset++) send_one(0, TB_WR_FULL, model.host_line(0, offset));
  wait_host_idle(0, 5000);

  // The read of the masked write is held in memory, so the line stays locked
  progress("host 0: masked write with the memory responses of its port held");
  corner_set_hold(port, 1);
  tag = model.free_tags[0][0];
  corner_reads_seen = 0;
  sent_cycle = cycle;
  send_one(0, TB_WR_PART, line);
  merged = model.memory[device_line];
  start = cycle;
  while (corner_reads_seen == 0 && cycle - start < 5000) @(posedge clk);
  if (corner_reads_seen == 0) fail("the masked write never read its line");

  progress("UNMAP while the line is locked");
  unmap_extent(0, 0);
  extent_state(extent, state, owner_host, owner_index);
  if (state != XS_DRAINING) fail($sformatf("extent %0d in %s after the UNMAP, expected DRAINING", extent,
                                           state.name()));

  // Later accesses of host 0 get ERROR while its masked write still waits
  progress("host 0: accesses after the UNMAP");
  send_one(0, TB_RD, line);
  send_one(0, TB_WR_FULL, model.host_line(0, line_offset + 1));
  send_one(0, TB_WR_PART, line);
  send_one(0, TB_RD, model.host_line(0, 20));
  start = cycle;
  while (model.outstanding[0] > 1 && cycle - start < 5000) @(posedge clk);
  if (model.outstanding[0] != 1)
    fail($sformatf("host 0: %0d requests waiting after the UNMAP, expected only the masked write",
                   model.outstanding[0]));
  extent_state(extent, state, owner_host, owner_index);
  if (state != XS_DRAINING)
    fail($sformatf("extent %0d in %s before the masked write retired, expected DRAINING", extent,
                   state.name()));

  progress("release the memory responses");
  corner_set_hold(port, 0);
  wait_host_idle(0, 20000);
  if (model.last_response[0].tag != 8'(tag) || model.last_response[0].status != TB_ST_OK)
    fail($sformatf("host 0: masked write tag %0d ended with tag %0d status %0d, expected OK", tag,
                   model.last_response[0].tag, model.last_response[0].status));

  progress("host 1 takes the extent");
  map_extent(1, 0, extent, 1);

  // The merged line reached memory before the zero-fill cleared it
  merged_seen = 0;
  zero_seen = 0;
  foreach (corner_writes[i]) begin
    if (corner_writes[i].cycle < sent_cycle) continue;
    if (!merged_seen && !zero_seen) begin
      if (corner_writes[i].data == merged) merged_seen = 1;
      else fail($sformatf("first write of the line after the masked write carries %h", corner_writes[i].data));
    end else if (corner_writes[i].data == '0) zero_seen = 1;
  end
  progress($sformatf("%0d writes of the line seen, merged data %0s, zero-fill %0s", corner_writes.size(),
                     merged_seen ? "seen" : "missing", zero_seen ? "seen" : "missing"));
  if (!merged_seen || !zero_seen) fail("the masked write and the zero-fill did not both reach the line in order");

  progress("host 1 reads zeros, then writes; host 0 gets ERROR");
  for (int offset = 0; offset < LINES_PER_EXTENT; offset++) send_one(1, TB_RD, model.host_line(0, offset));
  send_one(1, TB_WR_PART, model.host_line(0, line_offset));
  send_one(1, TB_RD, model.host_line(0, line_offset));
  send_one(0, TB_RD, line);
  send_one(0, TB_WR_PART, line);
  drain_and_check();
  corner_watch_port = -1;
endtask

task automatic run_corner_test(string name, output bit handled);
  handled = 1;
  case (name)
    "corner_replay_error": test_corner_replay_error();
    "corner_ack_wrap": test_corner_ack_wrap();
    "corner_credit_crc": test_corner_credit_crc();
    "corner_lane_replay": test_corner_lane_replay();
    "corner_reassign_lock": test_corner_reassign_lock();
    default: handled = 0;
  endcase
endtask

`undef JPM_CORNER_DO
`undef JPM_CORNER_GET
