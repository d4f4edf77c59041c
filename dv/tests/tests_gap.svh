// Late responses, retrain causes, disable and record tests

// Registers
localparam bit [11:0] GAP_BUCKET_LEAK = 12'h054;
localparam bit [11:0] GAP_BUCKET_THRESH = 12'h058;
localparam bit [11:0] GAP_RETRAIN_LEAK = 12'h05C;
localparam bit [11:0] GAP_PORT_ATTEMPTS = 12'h00C;
localparam bit [11:0] GAP_PORT_CRC1 = 12'h010;
localparam bit [11:0] GAP_PORT_CRC2 = 12'h014;
localparam bit [11:0] GAP_PORT_NAKS = 12'h01C;

// Register defaults
localparam int GAP_DEFAULT_TRK_TIMEOUT = 64;
localparam int GAP_DEFAULT_BUCKET_LEAK = 256;
localparam int GAP_DEFAULT_BUCKET_THRESH = 8;
localparam int GAP_DEFAULT_RETRAIN_LEAK = 1048576;
localparam int GAP_DEFAULT_RETRAIN_THRESH = 4;

// Port states, reasons, record codes and retrain causes
localparam int GAP_STATE_GO = 5;
localparam int GAP_STATE_DISABLED = 9;
localparam int GAP_REASON_RETRAIN_BUCKET = 2;
localparam int GAP_REASON_SEQUENCE = 9;
localparam int GAP_CODE_TIMEOUT = 6;
localparam int GAP_CODE_LANES = 12;
localparam int GAP_CAUSE_BUCKET = 1;
localparam int GAP_CAUSE_CRC1_RUN = 2;

// Test settings
localparam int GAP_TRK_TICKS = 8;
localparam int GAP_TICK = 256;
localparam int GAP_DISABLE_ROUNDS = 8;
localparam int GAP_DISABLE_SLACK = 2;
localparam int GAP_DISABLED_CYCLES = 1500;
localparam int GAP_HOST_REPLAY_TIMEOUT = 48;
localparam bit [7:0] GAP_SEQ_JUMP = 8'd128;
localparam int GAP_X4_LOW_LANE = 5;
localparam int GAP_X4_HIGH_LANE = 6;
localparam int GAP_X4_THIRD_LANE = 2;
localparam int GAP_X4_UPPER_LOW_LANE = 1;
localparam int GAP_X4_UPPER_HIGH_LANE = 6;
localparam int GAP_X4_UPPER_THIRD_LANE = 5;
localparam int GAP_UNMAP_INDEX = 3;
localparam int GAP_UNMAP_EXTENT = 30;
localparam int GAP_GO_TRAIN_TIMEOUT = 4096;
localparam int GAP_GO_ROUNDS = 4;
localparam int GAP_GO_HOLD_CHECK = 200;
localparam int GAP_HELD_ATTEMPTS = 4;
// The specification bounds the first training block after a timeout only by
// the flit in progress, so allow the transmitter 64 cycles of latency
localparam int GAP_FIRST_BLOCK_LIMIT = 64;
localparam int GAP_MALFORMED_OPCODE_15 = 11;
localparam int GAP_CLEAR_FIRST = -8;
localparam int GAP_CLEAR_LAST = 6;

`define JPM_GAP_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_GAP_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

`define JPM_GAP_MEM_SET(p, field, value) \
  case (p) \
    0: g_mem[0].u_mem.field = value; \
    1: g_mem[1].u_mem.field = value; \
    2: g_mem[2].u_mem.field = value; \
    default: g_mem[3].u_mem.field = value; \
  endcase

`define JPM_GAP_MEM_GET(p, field) \
  ((p) == 0 ? g_mem[0].u_mem.field : (p) == 1 ? g_mem[1].u_mem.field : \
   (p) == 2 ? g_mem[2].u_mem.field : g_mem[3].u_mem.field)

// Wait until the memory model of an AXI port has taken more reads than before
task automatic gap_wait_reads(int port, longint reads_before, string what);
  longint start = cycle;
  while (`JPM_GAP_MEM_GET(port, reads) <= reads_before) begin
    if (cycle - start > 5000) begin
      fail($sformatf("%s: no AR on AXI port %0d", what, port));
      return;
    end
    @(posedge clk);
  end
endtask

// Send one request with a chosen tag, which must be free in the model
task automatic gap_send_tag(int host, tb_req_op_e op, bit [39:0] line, int tag);
  tb_req_t request;
  if (!model.take_chosen_tag(host, tag)) begin
    fail($sformatf("host %0d: tag %0d is not free for reuse", host, tag));
    return;
  end
  request = make_request(host, op, line, tag);
  model.expect_request(host, request, cycle);
  host_send(host, request);
endtask

// Pop every record of a queue and print it
task automatic gap_pop_all(int queue, string label, output int count);
  bit [31:0] status;
  bit [31:0] rec0;
  bit [31:0] rec1;
  apb_read(reg_errq_status(queue), status);
  count = int'(status[4:0]);
  for (int n = 0; n < count; n++) begin
    apb_read(reg_errq_rec0(queue), rec0);
    apb_read(reg_errq_rec1(queue), rec1);
    progress($sformatf("%s: queue %0d record code %0d tag %0d address %h", label, queue, rec1[20:16], rec1[15:8],
                       {rec1[7:0], rec0}));
  end
  apb_write(reg_errq_status(queue), 32'h1 << ERRQ_OVERFLOW_BIT);
endtask

// The memory timeout record, which the specification places in neither queue by name
task automatic gap_expect_timeout_record(int host, int tag, longint device_line, string label);
  int queues[2] = '{host, ERRQ_GLOBAL};
  int found = 0;
  int total = 0;
  foreach (queues[k]) begin
    bit [31:0] status;
    bit [31:0] rec0;
    bit [31:0] rec1;
    apb_read(reg_errq_status(queues[k]), status);
    for (int n = 0; n < int'(status[4:0]); n++) begin
      int code;
      int record_tag;
      bit [39:0] addr;
      apb_read(reg_errq_rec0(queues[k]), rec0);
      apb_read(reg_errq_rec1(queues[k]), rec1);
      code = int'(rec1[20:16]);
      record_tag = int'(rec1[15:8]);
      addr = {rec1[7:0], rec0};
      total++;
      progress($sformatf("%s: queue %0d record code %0d tag %0d address %h", label, queues[k], code, record_tag,
                         addr));
      if (code == GAP_CODE_TIMEOUT && addr == 40'(device_line) &&
          (record_tag == tag || (queues[k] == ERRQ_GLOBAL && record_tag == 0)))
        found++;
    end
  end
  if (found != 1 || total != 1)
    fail($sformatf("%s: %0d records in host %0d's and the global queue, expected only code %0d for device line %h",
                   label, total, host, GAP_CODE_TIMEOUT, device_line));
endtask

// Wait for a port to read FAILED
task automatic gap_wait_failed(int host, longint max_cycles, output longint seen);
  link_port_t port;
  longint start = cycle;
  seen = -1;
  do begin
    link_read_port(host, port);
    if (port.state == LINK_STATE_FAILED) begin
      seen = cycle;
      return;
    end
    repeat (32) @(posedge clk);
  end while (cycle - start < max_cycles);
  fail($sformatf("port %0d not FAILED after %0d cycles (state %0d)", host, max_cycles, port.state));
endtask

// Bring every link up, give each host two extents and run traffic until every port holds a session
task automatic gap_start(bit [HOSTS-1:0] mask);
  bring_up(4'b1111);
  map_host_extents(mask, 2);
  run_traffic(mask, 100, 50, 30);
  drain_and_check();
  spec_clear_all_records();
endtask

// ---------------------------------------------------------------------------
// Late read response after a memory timeout, its tag reused

task automatic gap_late_case(int target, int port, int other, bit double_bit);
  bit [39:0] late_line = spec_line_on_port(target, 0, port, $urandom_range(63));
  bit [39:0] new_line = spec_line_on_port(target, 0, other, $urandom_range(63));
  longint late_device = spec_device_line(target, late_line);
  bit [31:0] sec_before[SPEC_SEC_COUNT];
  spec_record_t expected[$];
  string label = $sformatf("late response, %s", double_bit ? "double-bit error in its table entry" : "clean");
  longint reads_before;
  longint sent;
  longint answered;
  longint issued;
  int tag;
  int count;

  progress($sformatf("%s: host %0d reads line %h on AXI port %0d, reuses the tag on port %0d", label, target,
                     late_line, port, other));
  `JPM_GAP_MEM_SET(port, hold_responses, 1)
  `JPM_GAP_MEM_SET(other, hold_responses, 1)

  // The read times out and is answered with ERROR
  reads_before = `JPM_GAP_MEM_GET(port, reads);
  spec_send(target, TB_RD, late_line, tag);
  model.inflight[target][tag].status = TB_ST_ERROR;
  model.inflight[target][tag].data = '0;
  sent = cycle;
  gap_wait_reads(port, reads_before, label);
  issued = cycle;
  wait_host_idle(target, (GAP_TRK_TICKS + 4) * GAP_TICK);
  answered = model.last_response_cycle[target];
  measure("gap_memory_timeout", real'(answered - issued), "cycles", $sformatf("%0d ticks of %0d", GAP_TRK_TICKS,
                                                                             GAP_TICK));
  if (answered - sent < (GAP_TRK_TICKS - 1) * GAP_TICK)
    fail($sformatf("%s: ERROR after %0d cycles, before the timeout", label, answered - sent));
  if (answered - issued > (GAP_TRK_TICKS + 1) * GAP_TICK + 4 * TB_PHY_LATENCY)
    fail($sformatf("%s: ERROR %0d cycles after the AR, past the timeout", label, answered - issued));
  gap_expect_timeout_record(target, tag, late_device, label);
  spec_expect_no_records(ERRQ_GLOBAL, $sformatf("%s, global after the timeout", label));

  // The host has its answer and reuses the tag for a read held on the other port
  reads_before = `JPM_GAP_MEM_GET(other, reads);
  gap_send_tag(target, TB_RD, new_line, tag);
  gap_wait_reads(other, reads_before, label);

  // Let the late R beat in, with both bits flipped in its table word if asked
  spec_read_sec(sec_before);
  if (double_bit) spec_arm(SPEC_RAM_RD_META, port, 0, spec_pattern(SPEC_META_W, 2), -1);
  `JPM_GAP_MEM_SET(port, hold_responses, 0)
  begin
    longint start = cycle;
    while (`JPM_GAP_MEM_GET(port, reads_open) != 0 && cycle - start < 2000) @(posedge clk);
    if (`JPM_GAP_MEM_GET(port, reads_open) != 0) fail($sformatf("%s: the late R beat was not taken", label));
  end
  repeat (4 * TB_PHY_LATENCY) @(posedge clk);

  // Nobody was answered: the new read is still in flight and holds its tag
  if (model.outstanding[target] != 1 || !model.live[target][tag])
    fail($sformatf("%s: %0d requests outstanding after the late beat, expected only the new read", label,
                   model.outstanding[target]));
  spec_check_sec(sec_before, SPEC_SEC_RSP, 0, label);
  spec_expect_no_records(target, $sformatf("%s, host after the late beat", label));
  if (double_bit) begin
    expected.push_back(spec_record(SPEC_CODE_RSP_DED, 0, 40'(port) << 8, ~40'h7F));
    spec_expect_records(ERRQ_GLOBAL, expected, label);
  end else begin
    // The specification names no record for a clean late response, so the queue is only shown
    gap_pop_all(ERRQ_GLOBAL, $sformatf("%s, global", label), count);
  end

  // The new read gets its own data
  `JPM_GAP_MEM_SET(other, hold_responses, 0)
  wait_host_idle(target, 5000);
  if (model.last_response[target].tag != 8'(tag) || model.last_response[target].status != TB_ST_OK)
    fail($sformatf("%s: the new read with tag %0d ended with tag %0d status %0d", label, tag,
                   model.last_response[target].tag, model.last_response[target].status));
  repeat (300) @(posedge clk);
  spec_expect_no_records(target, $sformatf("%s, host at the end", label));
  spec_expect_no_records(ERRQ_GLOBAL, $sformatf("%s, global at the end", label));

  // The timed-out line is free again, in order
  send_one(target, TB_RD, late_line);
  send_one(target, TB_WR_FULL, late_line);
  send_one(target, TB_RD, late_line);
  wait_host_idle(target, 5000);
endtask

task automatic test_gap_late_dbe();
  /*verilator no_inline_task*/
  int target = $urandom_range(HOSTS - 1);
  int port = $urandom_range(3);
  int other = (port + 1 + $urandom_range(2)) % 4;
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  for (int offset = 0; offset < LINES_PER_EXTENT; offset++) send_one(target, TB_WR_FULL, model.host_line(0, offset));
  drain_and_check();
  spec_clear_all_records();
  apb_write(REG_TRK_TIMEOUT, 32'(GAP_TRK_TICKS));
  gap_late_case(target, port, other, 0);
  gap_late_case(target, port, other, 1);
  apb_write(REG_TRK_TIMEOUT, 32'(GAP_DEFAULT_TRK_TIMEOUT));

  // Traffic of every host runs clean afterwards
  run_traffic(4'b1111, 200, 50, 30);
  drain_and_check();
  for (int queue = 0; queue <= ERRQ_GLOBAL; queue++) spec_expect_no_records(queue, "late response, traffic");
  for (int h = 0; h < HOSTS; h++) check_port_active(h);
endtask

// ---------------------------------------------------------------------------
// Retrain causes that meet in one flit

// The host retrains, and the block sees four training headers fail CRC1 in a row
task automatic gap_host_retrain(int host, string why);
  longint waited;
  link_port_t port;
  `JPM_GAP_DO(host, retrain(why))
  link_wait_down(host, 2000);
  link_wait_up(host, LINK_UP_CYCLES, waited);
  link_wait_port_active(host, port);
  progress($sformatf("host %0d: link up %0d cycles after its retrain", host, waited));
endtask

task automatic test_gap_retrain_meet();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  int thresholds[3] = '{2, 3, 4};
  int causes[3] = '{GAP_CAUSE_BUCKET, GAP_CAUSE_BUCKET, GAP_CAUSE_CRC1_RUN};
  bit [31:0] retrains_before;
  bit [31:0] after;
  bit [31:0] crc1_before;
  bit [31:0] crc1_after;
  gap_start(4'b0001 << host);

  // No leak, so the bucket holds exactly the failed headers
  apb_write(GAP_BUCKET_LEAK, 32'd0);
  foreach (thresholds[k]) begin
    spec_record_t expected[$];
    string label = $sformatf("BUCKET_THRESH %0d", thresholds[k]);
    apb_write(GAP_BUCKET_THRESH, 32'(thresholds[k]));
    spec_port_reg(host, LINK_PORT_RETRAINS, retrains_before);
    spec_port_reg(host, GAP_PORT_CRC1, crc1_before);
    progress($sformatf("%s: the fourth failed header %s", label, thresholds[k] == 3 ?
                       "passes the bucket threshold and ends the CRC1 run in one flit" :
                       thresholds[k] < 3 ? "comes after the bucket has passed its threshold" :
                       "ends the CRC1 run with the bucket at its threshold"));
    gap_host_retrain(host, label);
    spec_port_reg(host, LINK_PORT_RETRAINS, after);
    spec_port_reg(host, GAP_PORT_CRC1, crc1_after);
    progress($sformatf("%s: CRC1_ERRORS moved by %0d", label, crc1_after - crc1_before));
    if (crc1_after - crc1_before < 4)
      fail($sformatf("%s: only %0d headers failed CRC1 at the block", label, crc1_after - crc1_before));
    if (after != retrains_before + 1)
      fail($sformatf("%s: RETRAINS moved by %0d, expected 1", label, after - retrains_before));
    expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(causes[k])));
    spec_expect_records(host, expected, label);
    spec_host_traffic(host, 60);
  end
  apb_write(GAP_BUCKET_THRESH, 32'(GAP_DEFAULT_BUCKET_THRESH));
  apb_write(GAP_BUCKET_LEAK, 32'(GAP_DEFAULT_BUCKET_LEAK));
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "retrain causes, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "retrain causes, global");
endtask

// ---------------------------------------------------------------------------
// ENABLE cleared while flits arrive: accepted messages are still delivered

bit gap_watching = 0;
int gap_violations = 0;

// The block must send nothing from just after the write until ENABLE is set again
task automatic gap_watch_silence(int host, longint from);
  gap_watching = 1;
  gap_violations = 0;
  fork
    begin
      while (gap_watching) begin
        if (cycle >= from && tx_valid[host] != '0) gap_violations++;
        @(posedge clk);
      end
    end
  join_none
endtask

task automatic test_gap_disable_delivery();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [31:0] attempts_before;
  bit [31:0] attempts_after;
  bit [31:0] counts_before[3];
  bit [31:0] counts_after[3];
  int acked_before;
  int acked_total = 0;
  gap_start(4'b0001 << host);

  for (int round = 0; round < GAP_DISABLE_ROUNDS; round++) begin
    link_port_t port;
    longint flits = `JPM_GAP_GET(host, flits_sent);
    longint stopped;
    longint waited;
    int delay = TB_PHY_LATENCY + 3 * round + $urandom_range(3);

    // A burst that streams out in back-to-back flits
    spec_port_counts(host, counts_before);
    acked_before = `JPM_GAP_GET(host, resume_acked);
    for (int n = 0; n < 96; n++) begin
      int pick = $urandom_range(99);
      tb_req_op_e op = pick < 50 ? TB_RD : (pick < 75 ? TB_WR_FULL : TB_WR_PART);
      send_one(host, op, model.host_line($urandom_range(1), $urandom_range(LINES_PER_EXTENT - 1)));
    end

    // Stop the port while the burst arrives at its pins, the cable's latency after it leaves the host
    while (`JPM_GAP_GET(host, flits_sent) == flits) @(posedge clk);
    repeat (delay) @(posedge clk);
    apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
    stopped = cycle;
    gap_watch_silence(host, stopped + GAP_DISABLE_SLACK);
    link_read_port(host, port);
    if (port.state != GAP_STATE_DISABLED || !port.session)
      fail($sformatf("round %0d: port %0d state %0d session %0d after ENABLE was cleared, expected DISABLED with a session",
                     round, host, port.state, port.session));
    repeat (GAP_DISABLED_CYCLES) @(posedge clk);
    spec_port_counts(host, counts_after);
    if (counts_after[0] != counts_before[0] || counts_after[1] != counts_before[1] ||
        counts_after[2] != counts_before[2])
      fail($sformatf("round %0d: attempts, retrains and fail-stops moved by %0d %0d %0d while disabled", round,
                     counts_after[0] - counts_before[0], counts_after[1] - counts_before[1],
                     counts_after[2] - counts_before[2]));

    // Enable again: one new attempt, no event, every request answered once
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
    gap_watching = 0;
    @(posedge clk);
    if (gap_violations != 0)
      fail($sformatf("round %0d: the block sent lane words in %0d cycles while disabled", round, gap_violations));
    link_wait_up(host, LINK_UP_CYCLES, waited);
    link_wait_port_active(host, port);
    wait_host_idle(host, 40000);
    spec_port_counts(host, counts_after);
    if (counts_after[0] != counts_before[0] + 1 || counts_after[1] != counts_before[1] ||
        counts_after[2] != counts_before[2])
      fail($sformatf("round %0d: attempts, retrains and fail-stops moved by %0d %0d %0d, expected 1 0 0", round,
                     counts_after[0] - counts_before[0], counts_after[1] - counts_before[1],
                     counts_after[2] - counts_before[2]));
    progress($sformatf("round %0d: disabled %0d cycles after the first flit left the host, up again after %0d cycles, %0d flits acked by the resume",
                       round, delay, waited, `JPM_GAP_GET(host, resume_acked) - acked_before));
    acked_total += `JPM_GAP_GET(host, resume_acked) - acked_before;
    spec_expect_no_records(host, $sformatf("disable round %0d", round));
  end
  drain_and_check();

  // At least one flit must have been accepted and not acked before the stop, or the case was not reached
  measure("gap_flits_acked_by_resume", real'(acked_total), "flits", "at least 1");
  if (acked_total == 0) fail("no flit was accepted in the cycles before a disable, so delivery after it was not tested");
  spec_expect_session(host);
  spec_expect_no_records(ERRQ_GLOBAL, "disable, global");
endtask

// ---------------------------------------------------------------------------
// Retrain bucket: the fifth event fail-stops

task automatic test_gap_retrain_bucket();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [31:0] counts_before[3];
  bit [31:0] counts_after[3];
  spec_record_t expected[$];
  longint failed;
  gap_start(4'b0001 << host);
  apb_write(GAP_RETRAIN_LEAK, 32'd0);
  spec_port_counts(host, counts_before);

  for (int event_number = 1; event_number <= GAP_DEFAULT_RETRAIN_THRESH; event_number++) begin
    gap_host_retrain(host, $sformatf("event %0d", event_number));
    spec_host_traffic(host, 20);
    expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(GAP_CAUSE_CRC1_RUN)));
  end
  progress($sformatf("host %0d: retrain %0d, with the bucket at its threshold", host,
                     GAP_DEFAULT_RETRAIN_THRESH + 1));
  `JPM_GAP_DO(host, retrain("past the retrain threshold"))
  gap_wait_failed(host, 4000, failed);
  link_expect_failed(host, GAP_REASON_RETRAIN_BUCKET);
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(GAP_REASON_RETRAIN_BUCKET)));
  spec_expect_records(host, expected, "retrain bucket");
  spec_port_counts(host, counts_after);
  if (counts_after[0] - counts_before[0] != GAP_DEFAULT_RETRAIN_THRESH ||
      counts_after[1] - counts_before[1] != GAP_DEFAULT_RETRAIN_THRESH || counts_after[2] - counts_before[2] != 1)
    fail($sformatf("port %0d: attempts, retrains and fail-stops moved by %0d %0d %0d, expected %0d %0d 1", host,
                   counts_after[0] - counts_before[0], counts_after[1] - counts_before[1],
                   counts_after[2] - counts_before[2], GAP_DEFAULT_RETRAIN_THRESH, GAP_DEFAULT_RETRAIN_THRESH));

  // Restart and run clean
  apb_write(GAP_RETRAIN_LEAK, 32'(GAP_DEFAULT_RETRAIN_LEAK));
  spec_recover_port(host);
  spec_host_traffic(host, 150);
  drain_and_check();
  spec_expect_no_records(host, "retrain bucket, after the restart");
  spec_expect_no_records(ERRQ_GLOBAL, "retrain bucket, global");
endtask

// ---------------------------------------------------------------------------
// A DATA flit with a sequence number far ahead fail-stops the port

task automatic test_gap_bad_seq();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [31:0] stops_before;
  bit [31:0] stops_after;
  spec_record_t expected[$];
  longint started;
  longint stop;
  longint offending;
  gap_start(4'b0001 << host);
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);

  started = cycle;
  progress($sformatf("host %0d: the next DATA flit carries its sequence number plus %0d", host, GAP_SEQ_JUMP));
  `JPM_GAP_DO(host, inject_bad_seq(GAP_SEQ_JUMP))
  link_reads(host, 4);
  link_wait_stop(host, started, 20000, stop);
  offending = `JPM_GAP_GET(host, bad_flit_pin);
  if (stop >= 0) begin
    if (offending < started) fail("the block stopped ahead of the offending flit");
    measure("gap_bad_seq_fail_stop", real'(stop - offending), "cycles", $sformatf("<= %0d", TB_FAIL_STOP_LIMIT));
    if (stop - offending > TB_FAIL_STOP_LIMIT)
      fail($sformatf("fail-stop %0d cycles after the offending flit", stop - offending));
  end
  repeat (100) @(posedge clk);
  link_expect_failed(host, GAP_REASON_SEQUENCE);
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_after);
  if (stops_after != stops_before + 1) fail($sformatf("FAIL_STOPS moved by %0d", stops_after - stops_before));
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(GAP_REASON_SEQUENCE)));
  spec_expect_records(host, expected, "sequence number");
  spec_expect_no_records(ERRQ_GLOBAL, "sequence number, global");

  spec_recover_port(host);
  spec_host_traffic(host, 150);
  drain_and_check();
  spec_expect_no_records(host, "sequence number, after the restart");
endtask

// ---------------------------------------------------------------------------
// The host's replay timer is shorter than the round trip, so the block sees duplicates

task automatic test_gap_host_replay_timeout();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [31:0] regs_before[4];
  bit [31:0] after[4];
  bit [11:0] offsets[4] = '{GAP_PORT_CRC1, GAP_PORT_CRC2, GAP_PORT_NAKS, LINK_PORT_RETRAINS};
  int timeouts_before;
  int naks_before;
  gap_start(4'b0001 << host);
  foreach (offsets[k]) spec_port_reg(host, offsets[k], regs_before[k]);
  timeouts_before = `JPM_GAP_GET(host, replay_timeouts);
  naks_before = `JPM_GAP_GET(host, naks_received);

  progress($sformatf("host %0d: replay timeout of %0d cycles, under the round trip", host, GAP_HOST_REPLAY_TIMEOUT));
  `JPM_GAP_DO(host, replay_timeout = GAP_HOST_REPLAY_TIMEOUT)
  run_traffic(4'b0001 << host, 600, 50, 30);
  drain_and_check();
  `JPM_GAP_DO(host, replay_timeout = TB_REPLAY_TIMEOUT)

  progress($sformatf("host %0d: %0d replay timeouts, %0d flits replayed", host,
                     `JPM_GAP_GET(host, replay_timeouts) - timeouts_before, `JPM_GAP_GET(host, flits_replayed)));
  if (`JPM_GAP_GET(host, replay_timeouts) == timeouts_before) fail("the host's replay timer never fired");
  if (`JPM_GAP_GET(host, naks_received) != naks_before)
    fail($sformatf("the block sent %0d ERROR acks for duplicates", `JPM_GAP_GET(host, naks_received) - naks_before));
  foreach (offsets[k]) begin
    spec_port_reg(host, offsets[k], after[k]);
    if (after[k] != regs_before[k])
      fail($sformatf("port register %h moved by %0d for duplicate flits", offsets[k], after[k] - regs_before[k]));
  end
  check_port_active(host);
  spec_expect_no_records(host, "host replay timeout");
  spec_expect_no_records(ERRQ_GLOBAL, "host replay timeout, global");
endtask

// ---------------------------------------------------------------------------
// Two dead lanes leave one half at x4, and a third lane in use fail-stops
task automatic gap_x4_case(int low, int high, int third, int half);
  int host = $urandom_range(HOSTS - 1);
  bit [8:0] dead = (9'h1 << low) | (9'h1 << high);
  bit [8:0] three = dead | (9'h1 << third);
  spec_record_t expected[$];
  longint failed;

  progress($sformatf("host %0d: lanes %0d and %0d dead before training", host, low, high));
  `JPM_GAP_DO(host, set_stuck(low, 1))
  `JPM_GAP_DO(host, set_stuck(high, 1))
  bring_up(4'b1111);
  link_check_port(host, 4, high);
  if (`JPM_GAP_GET(host, half) != half)
    fail($sformatf("the link uses the %s half", `JPM_GAP_GET(host, half) ? "upper" : "lower"));
  expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'(dead)));
  spec_expect_records(host, expected, "two dead lanes");
  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 200, 50, 30);
  drain_and_check();
  spec_expect_session(host);

  // A third lane of the four in use sticks at 1: the error bucket retrains, MAP finds three lanes bad.
  // The lane must not carry the header, or four CRC1 failures in a row retrain first.
  progress($sformatf("host %0d: lane %0d sticks at 1", host, third));
  `JPM_GAP_DO(host, set_stuck(third, 2))
  gap_wait_failed(host, 4 * LINK_RETRAIN_LIMIT, failed);
  link_expect_failed(host, LINK_REASON_BAD_LANES);
  expected.delete();
  expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(GAP_CAUSE_BUCKET)));
  expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'(three)));
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(LINK_REASON_BAD_LANES)));
  spec_expect_records(host, expected, "third lane");

  // Mend the lane and restart: the first lane set after the restart is recorded again
  `JPM_GAP_DO(host, set_stuck(third, 0))
  spec_recover_port(host);
  link_check_port(host, 4, high);
  expected.delete();
  expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'(dead)));
  spec_expect_records(host, expected, "after the restart");
  spec_host_traffic(host, 150);
  drain_and_check();
  spec_expect_no_records(host, "x4, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "x4, global");
endtask

// The lower dead lane maps above logical lane 3, so x4 takes the lower half
task automatic test_gap_x4_lower();
  /*verilator no_inline_task*/
  gap_x4_case(GAP_X4_LOW_LANE, GAP_X4_HIGH_LANE, GAP_X4_THIRD_LANE, 0);
endtask

// The lower dead lane maps below logical lane 4, so x4 takes the upper half
task automatic test_gap_x4_upper();
  /*verilator no_inline_task*/
  gap_x4_case(GAP_X4_UPPER_LOW_LANE, GAP_X4_UPPER_HIGH_LANE, GAP_X4_UPPER_THIRD_LANE, 1);
endtask

// ---------------------------------------------------------------------------
// UNMAP with only reads and full writes in flight

task automatic test_gap_unmap_reads();
  /*verilator no_inline_task*/
  int matched;
  int total;
  bit [31:0] status;
  longint errors_before;
  longint received_before;
  bring_up(4'b0011);
  map_extent(0, GAP_UNMAP_INDEX, GAP_UNMAP_EXTENT, 1);
  for (int offset = 0; offset < 16; offset++) send_one(0, TB_WR_FULL, model.host_line(GAP_UNMAP_INDEX, offset));
  wait_host_idle(0, 20000);
  clear_records(0);

  progress("UNMAP with reads and full writes in flight");
  errors_before = model.error_responses;
  received_before = model.received[0];
  for (int n = 0; n < 120; n++)
    send_one(0, $urandom_range(1) ? TB_RD : TB_WR_FULL, model.host_line(GAP_UNMAP_INDEX, $urandom_range(15)));

  // Unmap once the first answers are back, with the rest still in flight
  while (model.received[0] < received_before + 10) @(posedge clk);
  unmap_extent(0, GAP_UNMAP_INDEX);
  for (int n = 0; n < 4; n++) send_one(0, TB_RD, model.host_line(GAP_UNMAP_INDEX, n));
  drain_and_check();
  progress($sformatf("%0d requests got ERROR", model.error_responses - errors_before));

  // Every record is an unmapped access, one per ERROR while the queue had room
  apb_read(reg_errq_status(0), status);
  count_records(0, ER_UNMAPPED, matched, total);
  if (matched != total) fail($sformatf("%0d of %0d host records are not code %0d", total - matched, total, ER_UNMAPPED));
  if (!status[ERRQ_OVERFLOW_BIT] && longint'(total) != model.error_responses - errors_before)
    fail($sformatf("%0d records for %0d ERROR responses", total, model.error_responses - errors_before));
  clear_records(0);

  // The extent drains, is zero-filled and reads zeros for its next owner
  map_extent(1, 0, GAP_UNMAP_EXTENT, 1);
  for (int offset = 0; offset < 16; offset++) send_one(1, TB_RD, model.host_line(0, offset));
  drain_and_check();
  spec_expect_no_records(1, "unmap, host 1");
  spec_expect_no_records(ERRQ_GLOBAL, "unmap, global");
endtask

// ---------------------------------------------------------------------------
// Scrub write-backs dropped when their queue is full

localparam int GAP_SCRUB_EXTENTS = 8;
localparam int GAP_SCRUB_PROBES = 6;
localparam int GAP_SCRUB_DEVICE = 3;

// Collect the records of the host's and the global queue that name one device line
task automatic gap_probe_records(int host, longint device_line, output int corrected, output int dropped,
                                 output int others);
  int queues[2] = '{host, ERRQ_GLOBAL};
  corrected = 0;
  dropped = 0;
  others = 0;
  foreach (queues[k]) begin
    bit [31:0] status;
    bit [31:0] rec0;
    bit [31:0] rec1;
    apb_read(reg_errq_status(queues[k]), status);
    for (int n = 0; n < int'(status[4:0]); n++) begin
      int code;
      bit [39:0] addr;
      apb_read(reg_errq_rec0(queues[k]), rec0);
      apb_read(reg_errq_rec1(queues[k]), rec1);
      code = int'(rec1[20:16]);
      addr = {rec1[7:0], rec0};
      progress($sformatf("probe of device line %h: queue %0d record code %0d tag %0d address %h", device_line,
                         queues[k], code, rec1[15:8], addr));
      if (code == ER_CORRECTED && addr == 40'(device_line)) corrected++;
      else if (code == ER_SCRUB_DROP && addr == 40'(device_line) && queues[k] == ERRQ_GLOBAL && rec1[15:8] == 0)
        dropped++;
      else others++;
    end
  end
endtask

task automatic test_gap_scrub_drop();
  /*verilator no_inline_task*/
  bit [31:0] drops_before;
  bit [31:0] drops_after;
  bit [31:0] writebacks;
  int corrected;
  int dropped;
  int others;
  bring_up(4'b0001);
  map_host_extents(4'b0001, GAP_SCRUB_EXTENTS);
  for (int index = 0; index < GAP_SCRUB_EXTENTS; index++)
    for (int offset = 0; offset < LINES_PER_EXTENT; offset++) send_one(0, TB_WR_FULL, model.host_line(index, offset));
  drain_and_check();
  spec_clear_all_records();
  apb_write(REG_TRK_TIMEOUT, 32'd0);
  set_device_fault(100, GAP_SCRUB_DEVICE, FAULT_RANDOM, -1);

  // Jam the write-backs: every line of AXI port 0 reads corrected, then port 0 holds its responses
  progress("corrected reads of every line on AXI port 0, then port 0 holds its responses");
  for (int index = 0; index < GAP_SCRUB_EXTENTS; index++)
    for (int pick = 0; pick < LINES_PER_EXTENT / 4; pick++) send_one(0, TB_RD, spec_line_on_port(0, index, 0, pick));
  wait_host_idle(0, 40000);
  `JPM_GAP_MEM_SET(0, hold_responses, 1)

  // Fill the queue with the other ports' lines, keeping the last extent for the probes
  progress("corrected reads on AXI ports 1 to 3");
  for (int index = 0; index < GAP_SCRUB_EXTENTS - 1; index++)
    for (int port = 1; port < 4; port++)
      for (int pick = 0; pick < LINES_PER_EXTENT / 4; pick++)
        send_one(0, TB_RD, spec_line_on_port(0, index, port, pick));
  wait_host_idle(0, 40000);
  repeat (200) @(posedge clk);
  spec_clear_all_records();

  // Each probe reads a line never read before: corrected, and its write-back dropped with code 14
  for (int probe = 0; probe < GAP_SCRUB_PROBES; probe++) begin
    bit [39:0] line = spec_line_on_port(0, GAP_SCRUB_EXTENTS - 1, 1 + probe % 3, probe / 3);
    longint device_line = spec_device_line(0, line);
    apb_read(REG_SCRUB_DROPS, drops_before);
    send_one(0, TB_RD, line);
    wait_host_idle(0, 5000);
    repeat (50) @(posedge clk);
    apb_read(REG_SCRUB_DROPS, drops_after);
    gap_probe_records(0, device_line, corrected, dropped, others);
    if (drops_after != drops_before + 1 || corrected != 1 || dropped != 1 || others != 0)
      fail($sformatf("probe %0d of device line %h: SCRUB_DROPS moved by %0d, %0d code %0d, %0d code %0d, %0d others; expected 1, 1, 1, 0",
                     probe, device_line, drops_after - drops_before, corrected, ER_CORRECTED, dropped, ER_SCRUB_DROP,
                     others));
  end

  // Release port 0: every corrected line is written back or counted as dropped
  set_device_fault(0, 0, FAULT_RANDOM, -1);
  `JPM_GAP_MEM_SET(0, hold_responses, 0)
  repeat (5000) @(posedge clk);
  apb_write(REG_TRK_TIMEOUT, 32'(GAP_DEFAULT_TRK_TIMEOUT));
  apb_read(REG_SCRUB_DROPS, drops_after);
  apb_read(REG_SCRUB_WRITEBACKS, writebacks);
  progress($sformatf("%0d corrected reads, %0d write-backs, %0d lines written back, %0d not written back, %0d drops",
                     memory_corrected(), writebacks, memory_writebacks(), memory_unwritten_corrections(), drops_after));
  measure("gap_scrub_drops", real'(drops_after), "write-backs", ">= 1");
  if (memory_unwritten_corrections() > drops_after)
    fail($sformatf("%0d corrected lines were neither written back nor counted as drops",
                   memory_unwritten_corrections() - drops_after));
  for (int offset = 0; offset < LINES_PER_EXTENT; offset++) send_one(0, TB_RD, model.host_line(0, offset));
  drain_and_check();
  spec_clear_all_records();
  check_port_active(0);
endtask

// ---------------------------------------------------------------------------
// The drop count of a full host queue saturates

localparam int GAP_ERRQ_DEPTH = 16;
localparam int GAP_DROPS_MAX = 65535;
localparam int GAP_UNMAPPED_INDEX = 7;

task automatic gap_unmapped_requests(int host, int count);
  for (int n = 0; n < count; n++) begin
    send_one(host, n % 2 ? TB_RD : TB_WR_FULL, model.host_line(GAP_UNMAPPED_INDEX, n % LINES_PER_EXTENT));
    if ((n + 1) % 10000 == 0) progress($sformatf("host %0d: %0d unmapped requests sent", host, n + 1));
  end
  wait_host_idle(host, 40000);
endtask

task automatic gap_expect_drops(int host, int drops, string label);
  bit [31:0] status;
  apb_read(reg_errq_status(host), status);
  progress($sformatf("%s: ERRQ_STATUS %h", label, status));
  if (int'(status[4:0]) != GAP_ERRQ_DEPTH || !status[ERRQ_OVERFLOW_BIT] || int'(status[31:16]) != drops)
    fail($sformatf("%s: COUNT %0d OVERFLOW %0d DROPS %0d, expected %0d 1 %0d", label, status[4:0],
                   status[ERRQ_OVERFLOW_BIT], status[31:16], GAP_ERRQ_DEPTH, drops));
endtask

task automatic test_gap_errq_saturate();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  int first = 1000;
  bit [31:0] status;
  int matched;
  int total;
  bring_up(4'b0001 << host);
  spec_clear_all_records();

  // Every unmapped request raises one record, so all but the first 16 are dropped
  progress($sformatf("host %0d: %0d requests to an unmapped index", host, first));
  gap_unmapped_requests(host, first);
  gap_expect_drops(host, first - GAP_ERRQ_DEPTH, "before saturation");
  gap_unmapped_requests(host, GAP_DROPS_MAX + 2 * GAP_ERRQ_DEPTH - first);
  gap_expect_drops(host, GAP_DROPS_MAX, "past saturation");

  // Clearing OVERFLOW clears DROPS and keeps the records
  apb_write(reg_errq_status(host), 32'h1 << ERRQ_OVERFLOW_BIT);
  apb_read(reg_errq_status(host), status);
  if (int'(status[4:0]) != GAP_ERRQ_DEPTH || status[ERRQ_OVERFLOW_BIT] || status[31:16] != 0)
    fail($sformatf("after the clear: ERRQ_STATUS %h, expected %0d records and no drops", status, GAP_ERRQ_DEPTH));
  count_records(host, ER_UNMAPPED, matched, total);
  if (matched != GAP_ERRQ_DEPTH || total != GAP_ERRQ_DEPTH)
    fail($sformatf("%0d records, %0d of them code %0d, expected %0d", total, matched, ER_UNMAPPED, GAP_ERRQ_DEPTH));
  drain_and_check();
  check_port_active(host);
endtask

// ---------------------------------------------------------------------------
// A host that stops acknowledging fills the replay buffer and is fail-stopped
// at the starve limit, while the other hosts run on

task automatic test_gap_ack_freeze();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = ~(4'b0001 << host);
  longint limit = 8 * 256;
  longint frozen;
  longint failed;
  gap_start(4'b1111);
  apb_write(LINK_STARVE_LIMIT, 32'(limit / 256));

  // Freeze the host's acks and read well past the replay buffer
  progress($sformatf("host %0d: acks frozen, 240 reads", host));
  `JPM_GAP_DO(host, freeze_acks(1))
  frozen = cycle;
  // Send fewer reads than the host has tags, so no send waits on a tag that
  // the fail-stop leaves taken, and more than the replay buffer's lines
  for (int n = 0; n < 240; n++) send_one(host, TB_RD, model.host_line(0, $urandom_range(LINES_PER_EXTENT - 1)));
  run_traffic(others, 300, 50, 30);

  // Expect the fail-stop no sooner than the limit after the freeze
  gap_wait_failed(host, limit + 40000, failed);
  link_expect_failed(host, LINK_REASON_STARVED);
  measure("gap_ack_freeze_stop", real'(failed - frozen), "cycles", $sformatf("at least %0d", limit));
  if (failed >= 0 && failed - frozen < limit - 256)
    fail($sformatf("host %0d: fail-stop %0d cycles after the freeze, limit %0d", host, failed - frozen, limit));
  for (int h = 0; h < HOSTS; h++) begin
    if (others[h]) wait_host_idle(h, 40000);
  end

  // Restart and run clean
  `JPM_GAP_DO(host, freeze_acks(0))
  apb_write(LINK_STARVE_LIMIT, 32'd64);
  spec_recover_port(host);
  spec_host_traffic(host, 150);
  run_traffic(others, 100, 50, 30);
  drain_and_check();
endtask

// ---------------------------------------------------------------------------
// A lane dies while the host replays, and the link moves onto the spare

localparam int GAP_REPLAY_LANE = 3;

task automatic test_gap_lane_host_replay();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  spec_record_t expected[$];
  longint start;
  longint waited;
  bit replaying = 0;
  int timeouts_before;
  gap_start(4'b0001 << host);

  // A replay timer under the round trip keeps the host replaying most of the time
  `JPM_GAP_DO(host, replay_timeout = GAP_HOST_REPLAY_TIMEOUT)
  link_start_traffic(4'b0001 << host, 1000000, 50, 30);
  start = cycle;
  timeouts_before = `JPM_GAP_GET(host, replay_timeouts);
  while (!replaying && cycle - start < 20000) begin
    @(posedge clk);
    replaying = `JPM_GAP_GET(host, replay_timeouts) > timeouts_before &&
        `JPM_GAP_GET(host, tx_ptr) != `JPM_GAP_GET(host, tail_seq) && `JPM_GAP_GET(host, link_up);
  end
  if (!replaying) fail("the host never replayed");
  progress($sformatf("host %0d: lane %0d sticks at 1 while the host replays flits %0d to %0d after its timer fired",
                     host, GAP_REPLAY_LANE, `JPM_GAP_GET(host, tx_ptr), `JPM_GAP_GET(host, tail_seq)));
  `JPM_GAP_DO(host, set_stuck(GAP_REPLAY_LANE, 2))
  link_wait_down(host, LINK_RETRAIN_LIMIT);
  link_wait_up(host, LINK_RETRAIN_LIMIT, waited);
  progress($sformatf("host %0d: link up on the spare %0d cycles after the lane stuck", host, cycle - start));
  link_check_port(host, 8, GAP_REPLAY_LANE);
  repeat (2000) @(posedge clk);
  link_stop_traffic();
  drain_and_check();
  `JPM_GAP_DO(host, replay_timeout = TB_REPLAY_TIMEOUT)

  // One retrain on the error bucket, then the lane recorded bad in MAP
  expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(GAP_CAUSE_BUCKET)));
  expected.push_back(spec_record(GAP_CODE_LANES, 0, 40'(1) << GAP_REPLAY_LANE));
  spec_expect_records(host, expected, "lane dies in the host's replay");
  spec_expect_no_records(ERRQ_GLOBAL, "lane dies in the host's replay, global");
  spec_expect_session(host);
endtask

// ---------------------------------------------------------------------------
// A training attempt that times out in GO, and the attempt after it

longint gap_go_end = -1;
longint gap_block_after_go = -1;
int gap_flit_words = 0;
bit gap_pins_watching = 0;
longint gap_timeout_earlier = -1;
longint gap_timeout_reached = -1;

// Follow lane 0 at the port's transmit pins: the last word of its GO block,
// the flit words after it and the first marker that follows them
task automatic gap_watch_go(int host);
  gap_go_end = -1;
  gap_block_after_go = -1;
  gap_flit_words = 0;
  gap_pins_watching = 1;
  fork
    begin
      int position = -1;
      bit go_block = 0;
      while (gap_pins_watching && gap_block_after_go < 0) begin
        bit [63:0] word;
        @(negedge clk);
        if (tx_valid[host][0] !== 1'b1) continue;
        word = tx_data[host][0];
        if (word === TB_MARKER) begin
          if (gap_go_end >= 0) gap_block_after_go = cycle;
          position = 0;
        end else if (position >= 0) begin
          position++;
          if (position == 1) go_block = tb_ctrl_valid(word, 0) && word[6:4] == TB_TS_GO;
          if (position == TB_BLOCK_WORDS - 1) begin
            if (go_block && gap_go_end < 0) gap_go_end = cycle;
            position = -1;
          end
        end else if (gap_go_end >= 0) begin
          gap_flit_words++;
        end
      end
      gap_pins_watching = 0;
    end
  join_none
endtask

// Read TRAIN_ATTEMPTS back to back until it reaches a count. The attempt
// started after the read in cycle earlier and by the read in cycle reached.
task automatic gap_wait_attempts(int host, bit [31:0] count, longint max_cycles, output longint reached,
                                 output longint earlier);
  bit [31:0] value;
  longint start = cycle;
  reached = -1;
  earlier = start;
  while (cycle - start <= max_cycles) begin
    spec_port_reg(host, GAP_PORT_ATTEMPTS, value);
    if (value >= count) begin
      reached = cycle;
      return;
    end
    earlier = cycle;
  end
  fail($sformatf("port %0d: TRAIN_ATTEMPTS still %0d after %0d cycles, expected %0d", host, value, max_cycles, count));
endtask

// The port sends its GO block and waits in GO for a GO that never comes.
// Its attempt must time out, and training blocks must follow the flit in
// progress within the allowance.
task automatic gap_go_times_out(int host, bit [31:0] attempts, bit partner_go, string label, output bit ok);
  link_port_t port;
  longint start = cycle;
  longint reached;
  longint earlier;
  ok = 0;
  while (gap_go_end < 0 && cycle - start <= LINK_UP_CYCLES) @(posedge clk);
  if (gap_go_end < 0) begin
    fail($sformatf("%s: port %0d sent no GO block in %0d cycles", label, host, LINK_UP_CYCLES));
    return;
  end
  progress($sformatf("%s: port %0d GO block ends at the pins in cycle %0d", label, host, gap_go_end));

  // The lost GO must leave the port waiting in GO
  repeat (GAP_GO_HOLD_CHECK) @(posedge clk);
  link_read_port(host, port);
  if (port.state != GAP_STATE_GO) begin
    fail($sformatf("%s: port %0d in state %0d %0d cycles after its GO block, expected GO", label, host, port.state,
                   cycle - gap_go_end));
    return;
  end
  if (partner_go && `JPM_GAP_GET(host, go_break_pin) < 0) begin
    fail($sformatf("%s: host %0d sent no GO block to lose", label, host));
    return;
  end
  if (partner_go)
    progress($sformatf("%s: the partner's broken GO reached the pins in cycle %0d", label,
                       `JPM_GAP_GET(host, go_break_pin)));

  gap_wait_attempts(host, attempts, GAP_GO_TRAIN_TIMEOUT + 1000, reached, earlier);
  gap_timeout_earlier = earlier;
  gap_timeout_reached = reached;
  if (reached < 0) return;
  progress($sformatf("%s: port %0d timed out in GO between cycles %0d and %0d, %0d flit words on lane 0 since its GO block",
                     label, host, earlier, reached, gap_flit_words));

  // First training block of the next attempt
  while (gap_block_after_go < 0 && cycle - reached <= 2 * GAP_FIRST_BLOCK_LIMIT) @(posedge clk);
  if (gap_block_after_go < 0) begin
    fail($sformatf("%s: port %0d sent no training block in the %0d cycles after its attempt timed out in GO, lane 0 stopped after %0d flit words, valid lanes now %b",
                   label, host, cycle - earlier, gap_flit_words, tx_valid[host]));
    gap_pins_watching = 0;
    return;
  end
  measure("gap_go_timeout_first_block", real'(gap_block_after_go - earlier), "cycles",
          $sformatf("<= %0d", GAP_FIRST_BLOCK_LIMIT));
  progress($sformatf("%s: port %0d first marker at the pins in cycle %0d, %0d to %0d cycles after the timeout, after %0d flit words",
                     label, host, gap_block_after_go, gap_block_after_go - reached, gap_block_after_go - earlier,
                     gap_flit_words));
  if (gap_block_after_go - earlier > GAP_FIRST_BLOCK_LIMIT)
    fail($sformatf("%s: port %0d first training block %0d cycles after the timeout", label, host,
                   gap_block_after_go - earlier));
  if (gap_flit_words % TB_FLIT_BEATS != 0)
    fail($sformatf("%s: port %0d training block cuts a flit, %0d words on lane 0 after its GO block", label, host,
                   gap_flit_words));
  ok = 1;
endtask

// The link comes up again. A partner whose own GO was lost counts the link
// as up until the port's training blocks make it retrain.
task automatic gap_link_back(int host, string label, longint max_cycles, output bit ok);
  link_port_t port;
  longint waited;
  ok = 0;
  link_wait_down(host, 2 * GAP_FIRST_BLOCK_LIMIT + 2 * TB_PHY_LATENCY);
  link_wait_up(host, max_cycles, waited);
  if (!`JPM_GAP_GET(host, link_up)) return;
  link_wait_port_active(host, port);
  if (port.state != LINK_STATE_ACTIVE) begin
    fail($sformatf("%s: port %0d in state %0d once host %0d is up", label, host, port.state, host));
    return;
  end
  progress($sformatf("%s: link up %0d cycles after the first training block", label, cycle - gap_block_after_go));
  ok = 1;
endtask

// Follow a port that stays down, for the report
task automatic gap_follow_port(int host, longint cycles);
  link_port_t port;
  bit [31:0] counts[3];
  int last_state = -1;
  int last_words = -1;
  longint start = cycle;
  while (cycle - start < cycles) begin
    link_read_port(host, port);
    if (port.state != last_state || gap_flit_words != last_words) begin
      spec_port_counts(host, counts);
      progress($sformatf("port %0d: state %0d reason %0d session %0d, attempts %0d retrains %0d fail-stops %0d, lane 0 words after the GO block %0d",
                         host, port.state, port.reason, port.session, counts[0], counts[1], counts[2],
                         gap_flit_words));
      last_state = port.state;
      last_words = gap_flit_words;
    end
    if (port.state == LINK_STATE_FAILED) break;
    repeat (256) @(posedge clk);
  end
  gap_pins_watching = 0;
endtask

// Attempts, retrains and fail-stops moved by exactly these counts
task automatic gap_expect_counts(int host, bit [31:0] start_counts[3], int attempts, int retrains, int stops,
                                 string label);
  bit [31:0] after[3];
  spec_port_counts(host, after);
  if (after[0] - start_counts[0] != 32'(attempts) || after[1] - start_counts[1] != 32'(retrains) ||
      after[2] - start_counts[2] != 32'(stops))
    fail($sformatf("%s: port %0d attempts, retrains and fail-stops moved by %0d %0d %0d, expected %0d %0d %0d", label,
                   host, after[0] - start_counts[0], after[1] - start_counts[1], after[2] - start_counts[2], attempts, retrains,
                   stops));
endtask

task automatic test_gap_go_timeout();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  link_port_t port;

  // Keep the port stopped while the others come up, with the shortest attempt allowed
  repeat (4) @(posedge clk);
  apb_write(SPEC_TRAIN_TIMEOUT, 32'(GAP_GO_TRAIN_TIMEOUT));
  apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
  bring_up(others);

  // Each round starts the port one cycle later against the partner's blocks.
  // The first lock, and so the timeout, keeps its place against those blocks
  // while the port's flits move, so the four rounds time out at each beat.
  for (int round = 0; round < GAP_GO_ROUNDS; round++) begin
    spec_record_t expected[$];
    bit [31:0] counts_start[3];
    string label = $sformatf("round %0d", round);
    bit ok;
    spec_port_counts(host, counts_start);
    while (`JPM_GAP_GET(host, link_up) || !`JPM_GAP_GET(host, sending_blocks())) @(posedge clk);
    do @(negedge clk); while (`JPM_GAP_GET(host, tx_block_word) != 0);
    repeat (round + 1) @(posedge clk);
    `JPM_GAP_DO(host, go_break_pin = -1)
    `JPM_GAP_DO(host, corrupt_next_go())
    gap_watch_go(host);
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
    progress($sformatf("%s: port %0d enabled %0d cycles after a block boundary of host %0d, whose GO will be lost",
                       label, host, round + 1, host));
    gap_go_times_out(host, counts_start[0] + 2, 1, label, ok);
    if (ok) gap_link_back(host, label, GAP_GO_TRAIN_TIMEOUT, ok);
    if (!ok) begin
      gap_follow_port(host, 5 * (GAP_GO_TRAIN_TIMEOUT + 1));
      return;
    end

    // Up at the next attempt, without a session, recorded once after the reset
    gap_expect_counts(host, counts_start, 2, 0, 0, label);
    link_read_port(host, port);
    if (port.session) fail($sformatf("%s: port %0d holds a session after IDLE flits only", label, host));
    if (round == 0) expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(SPEC_CAUSE_TRAIN_TIMEOUT)));
    spec_expect_records(host, expected, label);
    if (round + 1 == GAP_GO_ROUNDS) break;

    // Stop the port again, and the partner retrains on the silence
    apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
    link_read_port(host, port);
    if (port.state != GAP_STATE_DISABLED) fail($sformatf("%s: port %0d in state %0d once disabled", label, host,
                                                         port.state));
    link_wait_down(host, 2000);
  end

  // Clean traffic on every host
  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 200, 50, 30);
  drain_and_check();
  spec_expect_session(host);
  for (int queue = 0; queue <= ERRQ_GLOBAL; queue++) spec_expect_no_records(queue, "GO timeout, after traffic");
endtask

task automatic test_gap_go_timeout_session();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  spec_record_t expected[$];
  bit ok;

  repeat (4) @(posedge clk);
  apb_write(SPEC_TRAIN_TIMEOUT, 32'(GAP_GO_TRAIN_TIMEOUT));
  gap_start(4'b1111);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_GAP_GET(h, retrains);
  end

  // The host retrains with requests in flight, and its GO block is lost
  link_start_traffic(4'b1111, 1000000, 50, 30);
  repeat (1000) @(posedge clk);
  progress($sformatf("host %0d: retrains with %0d requests outstanding, its GO block will be lost", host,
                     model.outstanding[host]));
  `JPM_GAP_DO(host, corrupt_next_go())
  gap_watch_go(host);
  `JPM_GAP_DO(host, retrain("retrain whose GO block is lost"))
  gap_go_times_out(host, counts_before[host][0] + 2, 1, "retrain", ok);
  if (ok) gap_link_back(host, "retrain", GAP_GO_TRAIN_TIMEOUT, ok);
  if (!ok) begin
    gap_follow_port(host, 5 * (GAP_GO_TRAIN_TIMEOUT + 1));
    return;
  end

  // Every request answered once, the session kept, two events recorded
  repeat (2000) @(posedge clk);
  link_stop_traffic();
  drain_and_check();
  spec_expect_session(host);
  gap_expect_counts(host, counts_before[host], 2, 1, 0, "retrain");
  expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(GAP_CAUSE_CRC1_RUN)));
  expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(SPEC_CAUSE_TRAIN_TIMEOUT)));
  spec_expect_records(host, expected, "GO timeout with a session");
  spec_expect_no_records(ERRQ_GLOBAL, "GO timeout with a session, global");
  spec_check_undisturbed(others, counts_before, agent_before, "GO timeout with a session");
endtask

// ---------------------------------------------------------------------------
// A GO timeout with read data in flight

localparam bit [11:0] GAP_RETRAIN_THRESH = 12'h060;
localparam int GAP_DATA_RETRAIN_THRESH = 16;
localparam int GAP_DATA_ROUNDS = 5;
localparam int GAP_DATA_LEAD = 40;
localparam int GAP_DATA_FILL_CYCLES = 600;

// Flits at the port's transmit pins between its GO block and the next marker
longint gap_flit_start[$];
bit [1:0] gap_flit_kind[$];
int gap_flit_reads[$];
bit gap_flit_crc_good[$];
bit gap_flits_watching = 0;
longint gap_rx_marker = -1;

function automatic int gap_rd_data_slots(tb_flit_t flit);
  int count = 0;
  for (int slot = 0; slot < TB_HDR_SLOTS; slot++) if (flit[64 + 64 * slot +: 4] == TB_OP_RD_DATA) count++;
  return count;
endfunction

// Assemble every flit after the GO block from the logical lanes of an x8 link
task automatic gap_watch_flits(int host, int skip);
  gap_flit_start.delete();
  gap_flit_kind.delete();
  gap_flit_reads.delete();
  gap_flit_crc_good.delete();
  gap_flits_watching = 1;
  fork
    begin
      int lane0 = tb_phys_lane(0, skip);
      int position = -1;
      int beat = 0;
      bit go_block = 0;
      bit after_go = 0;
      tb_flit_t flit;
      while (gap_flits_watching) begin
        bit [63:0] word;
        @(negedge clk);
        if (tx_valid[host][lane0] !== 1'b1) continue;
        word = tx_data[host][lane0];

        // Follow the training blocks until the GO block has ended
        if (word === TB_MARKER && beat == 0) begin
          if (after_go) break;
          position = 0;
          continue;
        end
        if (position >= 0) begin
          position++;
          if (position == 1) go_block = tb_ctrl_valid(word, 0) && word[6:4] == TB_TS_GO;
          if (position == TB_BLOCK_WORDS - 1) begin
            if (go_block) after_go = 1;
            position = -1;
          end
          continue;
        end
        if (!after_go) continue;

        // Collect one beat, and judge the flit at its last
        if (beat == 0) gap_flit_start.push_back(cycle);
        for (int lane = 0; lane < 8; lane++) flit[512 * beat + 64 * lane +: 64] = tx_data[host][tb_phys_lane(lane, skip)];
        beat++;
        if (beat == TB_FLIT_BEATS) begin
          gap_flit_kind.push_back(flit[1:0]);
          gap_flit_reads.push_back(flit[1:0] == TB_FLIT_DATA ? gap_rd_data_slots(flit) : 0);
          gap_flit_crc_good.push_back(tb_crc1_good(flit) && (flit[1:0] != TB_FLIT_DATA || tb_crc2_good(flit)));
          beat = 0;
        end
      end
      gap_flits_watching = 0;
    end
  join_none
endtask

// First marker on any lane at the port's receive pins, which starts the lock of the attempt
task automatic gap_watch_rx_marker(int host);
  gap_rx_marker = -1;
  fork
    while (gap_rx_marker < 0) begin
      @(negedge clk);
      for (int lane = 0; lane < TB_LANES; lane++)
        if (rx_valid[host][lane] === 1'b1 && rx_data[host][lane] === TB_MARKER) gap_rx_marker = cycle;
    end
  join_none
endtask

function automatic void gap_hold_memory(bit on);
  for (int p = 0; p < PORTS; p++) `JPM_GAP_MEM_SET(p, hold_responses, on)
endfunction

// Flit and beat at the pins in a cycle, -1 when no flit covers it
function automatic int gap_flit_at(longint at, output int beat);
  beat = -1;
  for (int n = gap_flit_start.size() - 1; n >= 0; n--) begin
    if (gap_flit_start[n] <= at) begin
      if (at - gap_flit_start[n] >= TB_FLIT_BEATS) return -1;
      beat = int'(at - gap_flit_start[n]);
      return n;
    end
  end
  return -1;
endfunction

task automatic test_gap_go_timeout_data();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int rounds = GAP_DATA_ROUNDS;
  int lead = GAP_DATA_LEAD;
  longint window_lo[$];
  longint window_hi[$];
  longint last_start[$];
  int last_reads[$];
  bit beats_seen[TB_FLIT_BEATS];
  longint timeout_after_marker = GAP_GO_TRAIN_TIMEOUT;
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("lead=%d", lead));

  // Each round adds two events, so raise the retrain threshold above them all
  repeat (4) @(posedge clk);
  apb_write(SPEC_TRAIN_TIMEOUT, 32'(GAP_GO_TRAIN_TIMEOUT));
  apb_write(GAP_RETRAIN_THRESH, 32'(GAP_DATA_RETRAIN_THRESH));
  gap_start(4'b1111);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_GAP_GET(h, retrains);
  end
  link_start_traffic(4'b0001 << host, 1000000, 80, 30);

  for (int round = 0; round < rounds; round++) begin
    bit [31:0] counts_start[3];
    spec_record_t expected[$];
    string label = $sformatf("round %0d", round);
    int crc2_before = `JPM_GAP_GET(host, crc2_errors);
    int last;
    int first_beat;
    int last_beat;
    int flit_first;
    int flit_last;
    int read_flits;
    longint first_read_flit;
    bit ok;

    if (`JPM_GAP_GET(host, width) != 8) begin
      fail($sformatf("%s: host %0d link is x%0d, the flit watch needs x8", label, host, `JPM_GAP_GET(host, width)));
      break;
    end
    spec_port_counts(host, counts_start);

    // Hold the memory so that reads pile up, and move the port's flits by one more cycle each round
    gap_hold_memory(1);
    repeat (GAP_DATA_FILL_CYCLES) @(posedge clk);
    `JPM_GAP_DO(host, stall_block(round))
    repeat (round + 2) @(posedge clk);
    progress($sformatf("%s: host %0d retrains with %0d requests outstanding after a stall of %0d cycles, its GO block will be lost",
                       label, host, model.outstanding[host], round));

    `JPM_GAP_DO(host, go_break_pin = -1)
    `JPM_GAP_DO(host, corrupt_next_go())
    gap_watch_go(host);
    gap_watch_flits(host, `JPM_GAP_GET(host, skip_lane));
    gap_watch_rx_marker(host);
    `JPM_GAP_DO(host, retrain("retrain whose GO block is lost"))

    // Let the read data go shortly before the attempt is due to time out
    fork
      begin
        while (gap_rx_marker < 0) @(posedge clk);
        while (cycle < gap_rx_marker + timeout_after_marker - lead) @(posedge clk);
        progress($sformatf("memory responses released %0d cycles after the first marker at the receive pins",
                           cycle - gap_rx_marker));
        gap_hold_memory(0);
      end
    join_none

    gap_go_times_out(host, counts_start[0] + 2, 1, label, ok);
    gap_hold_memory(0);
    if (ok) gap_link_back(host, label, GAP_GO_TRAIN_TIMEOUT, ok);
    gap_flits_watching = 0;
    if (!ok) begin
      gap_follow_port(host, 5 * (GAP_GO_TRAIN_TIMEOUT + 1));
      break;
    end

    // The flit before the first training block, which was in progress at the timeout
    last = gap_flit_kind.size() - 1;
    if (last < 0) begin
      fail($sformatf("%s: no flit between the GO block and the training block", label));
      break;
    end
    flit_first = gap_flit_at(gap_timeout_earlier, first_beat);
    flit_last = gap_flit_at(gap_timeout_reached, last_beat);
    read_flits = 0;
    first_read_flit = -1;
    foreach (gap_flit_reads[n]) begin
      if (gap_flit_reads[n] == 0) continue;
      read_flits++;
      if (first_read_flit < 0) first_read_flit = gap_flit_start[n];
    end
    progress($sformatf("%s: %0d flits after the GO block, %0d of them with RD_DATA, the first at cycle %0d", label,
                       gap_flit_kind.size(), read_flits, first_read_flit));
    progress($sformatf("%s: timeout between cycles %0d (flit %0d beat %0d) and %0d (flit %0d beat %0d), last flit %0d starts at %0d, type %0d, %0d RD_DATA messages",
                       label, gap_timeout_earlier, flit_first, first_beat, gap_timeout_reached, flit_last, last_beat,
                       last, gap_flit_start[last], gap_flit_kind[last], gap_flit_reads[last]));
    // The first round only finds where the timeout falls after the first marker
    if (gap_timeout_earlier - gap_rx_marker > timeout_after_marker)
      timeout_after_marker = gap_timeout_earlier - gap_rx_marker;
    if (round == 0) progress($sformatf("%s: later rounds release the read data %0d cycles before the timeout", label, lead));
    else if (gap_flit_kind[last] != TB_FLIT_DATA || gap_flit_reads[last] == 0)
      fail($sformatf("%s: the flit in progress at the timeout carried no RD_DATA, the stimulus missed its aim", label));
    if (!gap_flit_crc_good[last])
      fail($sformatf("%s: the flit in progress at the timeout left the pins with a bad CRC", label));
    if (`JPM_GAP_GET(host, crc2_errors) != crc2_before)
      fail($sformatf("%s: host %0d saw %0d flits fail CRC2", label, host, `JPM_GAP_GET(host, crc2_errors) - crc2_before));
    window_lo.push_back(gap_timeout_earlier);
    window_hi.push_back(gap_timeout_reached);
    last_start.push_back(gap_flit_start[last]);
    last_reads.push_back(gap_flit_reads[last]);

    // Session kept, two events recorded, and no fail-stop
    repeat (2000) @(posedge clk);
    gap_expect_counts(host, counts_start, 2, 1, 0, label);
    spec_expect_session(host);
    expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(GAP_CAUSE_CRC1_RUN)));
    expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(SPEC_CAUSE_TRAIN_TIMEOUT)));
    spec_expect_records(host, expected, label);
  end

  // The read that first saw the new attempt bounds the timeout from above, the flit's last beat too
  foreach (last_start[n]) begin
    longint lo = window_lo[n] - last_start[n];
    longint hi = window_hi[n] - last_start[n];
    if (hi > TB_FLIT_BEATS - 1) hi = TB_FLIT_BEATS - 1;
    progress($sformatf("round %0d: timeout at beat %0d to %0d of a flit with %0d RD_DATA messages", n, lo, hi,
                       last_reads[n]));
    for (longint beat = lo; beat <= hi; beat++) if (beat >= 0) beats_seen[beat] = 1;
  end
  progress($sformatf("beats that a timeout may have fallen in: %b (beat 3 to 0)",
                     {beats_seen[3], beats_seen[2], beats_seen[1], beats_seen[0]}));

  // Every request answered once, and the other ports untouched
  link_stop_traffic();
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(ERRQ_GLOBAL, "GO timeout with read data, global");
  spec_check_undisturbed(others, counts_before, agent_before, "GO timeout with read data");
endtask

task automatic test_gap_ready_hold();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts[3];
  spec_record_t expected[$];
  link_port_t port;
  longint start;
  int retrains;
  bit ok;

  // The partner stays in READY through the port's first attempt
  repeat (4) @(posedge clk);
  apb_write(SPEC_TRAIN_TIMEOUT, 32'(GAP_GO_TRAIN_TIMEOUT));
  `JPM_GAP_DO(host, hold_ready(1))
  gap_watch_go(host);
  bring_up(others);
  progress($sformatf("host %0d holds READY and sends no GO", host));
  retrains = `JPM_GAP_GET(host, retrains);
  gap_go_times_out(host, 2, 0, "READY held", ok);
  if (!ok) begin
    gap_follow_port(host, 5 * (GAP_GO_TRAIN_TIMEOUT + 1));
    return;
  end

  // Release the partner once the port's training has sent it back to TRAIN
  start = cycle;
  while (`JPM_GAP_GET(host, retrains) == retrains && cycle - start < 1000) @(posedge clk);
  if (`JPM_GAP_GET(host, retrains) == retrains) fail($sformatf("host %0d never left READY", host));
  `JPM_GAP_DO(host, hold_ready(0))
  progress($sformatf("host %0d: back in TRAIN and released", host));
  // The port's next attempt can still find the partner's last READY blocks
  // and reach GO alone, so the link may come up an attempt or two later
  gap_link_back(host, "READY held", GAP_HELD_ATTEMPTS * (GAP_GO_TRAIN_TIMEOUT + 1), ok);
  if (!ok) begin
    gap_follow_port(host, 5 * (GAP_GO_TRAIN_TIMEOUT + 1));
    return;
  end
  spec_port_counts(host, counts);
  progress($sformatf("READY held: port %0d up after %0d attempts", host, counts[0]));
  if (counts[0] < 2 || counts[1] != 0 || counts[2] != 0)
    fail($sformatf("READY held: port %0d shows %0d attempts, %0d retrains, %0d fail-stops", host, counts[0],
                   counts[1], counts[2]));
  link_read_port(host, port);
  if (port.session) fail($sformatf("port %0d holds a session after IDLE flits only", host));
  expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(SPEC_CAUSE_TRAIN_TIMEOUT)));
  spec_expect_records(host, expected, "READY held");

  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 200, 50, 30);
  drain_and_check();
  spec_expect_session(host);
  gap_expect_counts(host, counts, 0, 0, 0, "READY held, after traffic");
  for (int queue = 0; queue <= ERRQ_GLOBAL; queue++) spec_expect_no_records(queue, "READY held, after traffic");
endtask

// ---------------------------------------------------------------------------
// ENABLE cleared around the last beat of a malformed flit

longint gap_clear_cycle = -1;

// First access cycle of the next write to a port's PORT_CTRL, at whose end the write takes effect
task automatic gap_watch_ctrl(int host);
  bit [11:0] addr = link_reg(host, LINK_PORT_CTRL);
  gap_clear_cycle = -1;
  fork
    begin
      while (gap_clear_cycle < 0) begin
        @(negedge clk);
        if (psel && penable && pwrite && paddr == addr) gap_clear_cycle = cycle;
      end
    end
  join_none
endtask

// Read PORT_STATUS back to back until FAILED or well past the bound. A read
// shows the state of the cycle before the one in which it returns.
task automatic gap_poll_failed(int host, longint last_beat, output longint first_failed, output longint last_other,
                               output link_port_t port);
  first_failed = -1;
  last_other = -1;
  do begin
    link_read_port(host, port);
    @(negedge clk);
    if (port.state == LINK_STATE_FAILED) begin
      first_failed = cycle - 1;
      return;
    end
    last_other = cycle - 1;
  end while (cycle <= last_beat + TB_FAIL_STOP_LIMIT + 16);
endtask

// FAILED on the malformed flit, counted once and recorded once
task automatic gap_expect_malformed_stop(int host, bit [31:0] stops_before, string label);
  spec_record_t expected[$];
  bit [31:0] stops;
  link_expect_failed(host, LINK_REASON_MALFORMED);
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
  if (stops != stops_before + 1)
    fail($sformatf("%s: FAIL_STOPS of port %0d moved by %0d, expected 1", label, host, stops - stops_before));
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(LINK_REASON_MALFORMED)));
  spec_expect_records(host, expected, label);
endtask

function automatic string gap_point_name(int offset);
  return offset < 0 ? $sformatf("L-%0d", -offset) : $sformatf("L+%0d", offset);
endfunction

task automatic gap_clear_point(int host, int offset, output string outcome);
  link_port_t port;
  bit [31:0] stops_before;
  bit [31:0] retrains_before;
  bit [31:0] retrains_after;
  int sent_before = `JPM_GAP_GET(host, malformed_sent);
  longint built;
  longint last_beat;
  longint target;
  longint first_failed;
  longint last_other;
  longint seen;
  string label = {"clear at the end of ", gap_point_name(offset)};
  outcome = "none";
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);
  spec_port_reg(host, LINK_PORT_RETRAINS, retrains_before);

  // The agent builds the flit some 43 cycles before its last beat is at the pins
  `JPM_GAP_DO(host, inject_malformed(GAP_MALFORMED_OPCODE_15))
  built = cycle;
  do @(negedge clk); while (`JPM_GAP_GET(host, malformed_sent) == sent_before && cycle - built < 1000);
  if (`JPM_GAP_GET(host, malformed_sent) == sent_before) begin
    fail($sformatf("%s: host %0d sent no malformed flit", label, host));
    return;
  end
  built = cycle;
  last_beat = `JPM_GAP_GET(host, bad_flit_pin);
  target = last_beat + offset;
  if (target - 2 <= built) begin
    fail($sformatf("%s: flit built in cycle %0d, too late to clear ENABLE at the end of cycle %0d", label, built,
                   target));
    return;
  end

  // The driver drives the setup phase in the cycle that starts at the edge it
  // is called on, and the write takes effect at the end of the access cycle
  // after it, so a call at the edge that starts cycle target - 1 clears
  // ENABLE at the end of cycle target
  while (cycle < target - 2) @(negedge clk);
  gap_watch_ctrl(host);
  @(posedge clk);
  apb_write(link_reg(host, LINK_PORT_CTRL), 32'd0);
  if (gap_clear_cycle != target)
    fail($sformatf("%s: the write took effect at the end of cycle %0d, not %0d", label, gap_clear_cycle, target));
  gap_poll_failed(host, last_beat, first_failed, last_other, port);
  progress($sformatf("%s: last beat in cycle %0d, ENABLE cleared at the end of cycle %0d, state %0d reason %0d, FAILED first read in cycle %0d, other state last read in cycle %0d",
                     label, last_beat, gap_clear_cycle, port.state, port.reason, first_failed, last_other));

  // The last beat was at the pins before the clear, so the port must fail-stop within the bound
  if (offset >= 0 && first_failed < 0)
    fail($sformatf("%s: port %0d reads state %0d reason %0d in cycle %0d, expected FAILED within %0d cycles of the last beat of the malformed flit in cycle %0d, before ENABLE was cleared at the end of cycle %0d",
                   label, host, port.state, port.reason, last_other, TB_FAIL_STOP_LIMIT, last_beat, gap_clear_cycle));
  if (first_failed >= 0) begin
    outcome = "FAILED";
    if (last_other > last_beat + TB_FAIL_STOP_LIMIT)
      fail($sformatf("%s: port %0d not FAILED in cycle %0d, %0d cycles after the last beat", label, host, last_other,
                     last_other - last_beat));
    gap_expect_malformed_stop(host, stops_before, label);
  end else if (port.state == GAP_STATE_DISABLED) begin
    bit [31:0] stops;
    spec_record_t none[$];
    outcome = "DISABLED";

    // Cut off by the stop: nothing counted, the session kept, and the replay
    // of the flit fail-stops the port once it is enabled again
    spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops);
    if (stops != stops_before) fail($sformatf("%s: DISABLED with FAIL_STOPS moved by %0d", label, stops - stops_before));
    if (!port.session) fail($sformatf("%s: port %0d DISABLED without its session", label, host));
    spec_expect_records(host, none, label);
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
    gap_wait_failed(host, 20000, seen);
    if (seen < 0) return;
    gap_expect_malformed_stop(host, stops_before, {label, ", replayed once enabled"});
  end else begin
    fail($sformatf("%s: port %0d in state %0d, expected DISABLED or FAILED", label, host, port.state));
    return;
  end
  spec_port_reg(host, LINK_PORT_RETRAINS, retrains_after);
  if (retrains_after != retrains_before)
    fail($sformatf("%s: RETRAINS of port %0d moved by %0d", label, host, retrains_after - retrains_before));

  // Restart, and take a session again before the next point
  spec_recover_port(host);
  link_wait_port_active(host, port);
  spec_host_traffic(host, 8);
  spec_expect_session(host);
endtask

task automatic test_gap_disable_malformed();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  string outcomes = "";
  gap_start(4'b1111);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_GAP_GET(h, retrains);
  end
  link_start_traffic(others, 1000000, 50, 30);

  // The malformed flit carries opcode 15 in slot 0, and L is its last beat at the pins
  for (int offset = GAP_CLEAR_FIRST; offset <= GAP_CLEAR_LAST; offset++) begin
    string outcome;
    gap_clear_point(host, offset, outcome);
    outcomes = {outcomes, " ", gap_point_name(offset), ":", outcome};
    if (outcome == "none") break;
  end
  progress($sformatf("port %0d outcomes by the cycle at whose end ENABLE was cleared:%s", host, outcomes));

  spec_host_traffic(host, 150);
  link_stop_traffic();
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "disable around a malformed flit, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "disable around a malformed flit, global");
  spec_check_undisturbed(others, counts_before, agent_before, "disable around a malformed flit");
endtask

// ---------------------------------------------------------------------------
// A malformed or good flit in the last cycles of an attempt that times out in GO

localparam int GAP_STATE_READY = 4;
localparam int GAP_REASON_MALFORMED = 4;
localparam int GAP_MALFORMED_HEADER_RESERVED = 7;
localparam int GAP_TIMEOUT_RETRAIN_THRESH = 255;
localparam int GAP_TIMEOUT_ENABLE_LAG = 1;
localparam int GAP_TIMEOUT_STALL = 1000000;
localparam int GAP_TIMEOUT_PHASES = 4;
localparam int GAP_TIMEOUT_WINDOW_FIRST = 3900;
localparam int GAP_TIMEOUT_WINDOW_LAST = 4400;
localparam int GAP_TIMEOUT_PINNED = 4;
localparam int GAP_TIMEOUT_BOUND = 2;
localparam int GAP_TIMEOUT_LEAD = 120;
localparam int GAP_TIMEOUT_POLL_BEFORE = 24;
localparam int GAP_TIMEOUT_POLL_AFTER = 80;
localparam int GAP_TIMEOUT_DRAIN_AFTER = 8;
localparam int GAP_TIMEOUT_FIRST = -12;
localparam int GAP_TIMEOUT_LAST = 8;
localparam int GAP_TIMEOUT_VARIANT_FIRST = -6;
localparam int GAP_TIMEOUT_VARIANT_LAST = 5;
localparam int GAP_TIMEOUT_HEADER_FIRST = -4;
localparam int GAP_TIMEOUT_SKEW_LANE = 7;
localparam int GAP_TIMEOUT_REPLAY_WAIT = 300;

// Reference cycle of the attempt under test: the first access cycle of the
// write that enables the port, or the first marker at its receive pins after
// the host retrains, and the cycle after it in which the port first reads TRAIN
longint gap_timeout_ref = -1;
longint gap_timeout_train = -1;
longint gap_timeout_start = -1;
int gap_timeout_train_after = -1;
string gap_timeout_variant = "";

// Every PORT_STATUS read of the port under test that returned, by its first
// access cycle, and the state it read. A read is taken to show the state of
// that cycle, at whose end a write takes effect.
longint gap_status_at[$];
int gap_status_state[$];
int gap_status_mark = 0;

// Flits from the host at the port's receive pins after the host's GO block,
// framed on the lane that carries the header, which must not be skewed
longint gap_rx_go_end = -1;
longint gap_rx_flit_first[$];
longint gap_rx_flit_last[$];
bit [63:0] gap_rx_flit_header[$];

task automatic gap_watch_status(int host);
  bit [11:0] addr = link_reg(host, LINK_PORT_STATUS);
  fork
    forever begin
      @(negedge clk);
      if (psel && penable && pready && !pwrite && paddr == addr) begin
        gap_status_at.push_back(cycle - 1);
        gap_status_state.push_back(int'(prdata[3:0]));
      end
    end
  join_none
endtask

task automatic gap_watch_rx_flits(int host);
  fork
    begin
      int position = -1;
      bit go_block = 0;
      bit framing = 0;
      int header_lane = 0;
      int words = TB_FLIT_BEATS;
      int index = 0;
      forever begin
        bit [63:0] word;
        @(negedge clk);
        if (rx_valid[host] == '0) continue;
        word = rx_data[host][framing ? header_lane : 0];

        // A marker where a flit would start ends the flits of the attempt
        if (framing && index == 0 && word == TB_MARKER) framing = 0;
        if (!framing) begin
          if (word == TB_MARKER) begin
            position = 0;
            continue;
          end
          if (position < 0) continue;
          position++;
          if (position == 1) go_block = tb_ctrl_valid(word, 0) && word[6:4] == TB_TS_GO;
          if (position == TB_BLOCK_WORDS - 1) begin
            position = -1;
            if (go_block) begin
              framing = 1;
              index = 0;
              words = `JPM_GAP_GET(host, width) == 8 ? TB_FLIT_BEATS : 2 * TB_FLIT_BEATS;
              header_lane = tb_phys_lane(4 * `JPM_GAP_GET(host, half), `JPM_GAP_GET(host, skip_lane));
              gap_rx_flit_first.delete();
              gap_rx_flit_last.delete();
              gap_rx_flit_header.delete();
              gap_rx_go_end = cycle;
            end
          end
          continue;
        end

        // Flit words, one a cycle on the header lane
        if (index == 0) begin
          gap_rx_flit_first.push_back(cycle);
          gap_rx_flit_header.push_back(word);
        end
        index++;
        if (index == words) begin
          gap_rx_flit_last.push_back(cycle);
          index = 0;
        end
      end
    end
  join_none
endtask

function automatic int gap_timeout_flit_cycles(int host);
  return `JPM_GAP_GET(host, width) == 8 ? TB_FLIT_BEATS : 2 * TB_FLIT_BEATS;
endfunction

// First DATA flit of the attempt at the receive pins, with the cycle of its
// first word and of its last beat on every lane
function automatic bit gap_rx_data_flit(int host, output longint first, output longint last);
  int skew = `JPM_GAP_GET(host, pin_skew_cycles());
  foreach (gap_rx_flit_last[n]) begin
    if (gap_rx_flit_header[n][1:0] != TB_FLIT_DATA) continue;
    first = gap_rx_flit_first[n];
    last = gap_rx_flit_last[n] + skew;
    return 1;
  end
  return 0;
endfunction

// Read PORT_STATUS back to back, the first read set up in cycle first, until
// one returns after cycle last, or returns FAILED if asked
task automatic gap_poll_status(int host, longint first, longint last, bit until_failed);
  link_port_t port;
  gap_status_mark = gap_status_at.size();
  while (cycle < first - 1) @(negedge clk);
  @(posedge clk);
  do begin
    link_read_port(host, port);
    if (until_failed && port.state == LINK_STATE_FAILED) return;
  end while (cycle <= last);
endtask

// Hold the port's transmit PHY-ready low from the end of a training block once
// the port reads GO, after at least one of its READY control words has left.
// The port's GO block then never leaves and the port waits in GO.
task automatic gap_timeout_hold_go(int host, string label, output bit ok);
  link_port_t port;
  longint start = cycle;
  int position = -1;
  int checks = 0;
  bit ready_sent = 0;
  ok = 0;
  while (cycle - start <= LINK_UP_CYCLES) begin
    bit [63:0] word;
    @(negedge clk);
    if (tx_valid[host][0] !== 1'b1 || tx_phy_ready[host] !== 1'b1) continue;
    word = tx_data[host][0];
    if (word === TB_MARKER) begin
      position = 0;
      continue;
    end
    if (position < 0) continue;
    position++;
    if (position == 1 && tb_ctrl_valid(word, 0)) begin
      if (word[6:4] == TB_TS_GO) begin
        fail($sformatf("%s: port %0d sent its GO block before its transmit PHY-ready was held", label, host));
        return;
      end
      if (word[6:4] == TB_TS_READY) ready_sent = 1;
    end
    if (position < TB_BLOCK_WORDS - 1) continue;
    position = -1;
    if (!ready_sent) continue;

    // Hold from the next cycle and see whether the port has gone to GO
    `JPM_GAP_DO(host, stall_block(GAP_TIMEOUT_STALL))
    link_read_port(host, port);
    checks++;
    if (port.state == GAP_STATE_GO) begin
      progress($sformatf("%s: port %0d holds its GO block from cycle %0d, after %0d checks at block ends", label, host,
                         cycle, checks));
      ok = 1;
      return;
    end
    if (port.state != GAP_STATE_READY) begin
      fail($sformatf("%s: port %0d in state %0d after a READY block, expected READY or GO", label, host, port.state));
      return;
    end
    `JPM_GAP_DO(host, stall_block(0))
  end
  fail($sformatf("%s: port %0d reached no GO in %0d cycles", label, host, LINK_UP_CYCLES));
endtask

// Start an attempt of the port: from DISABLED by a write of ENABLE a fixed
// distance after a block boundary of the host, or by a retrain of the host
// while the link is up. The port then waits in GO and the host sends flits.
task automatic gap_timeout_begin(int host, bit session, string label, output bit ok);
  longint start;
  gap_status_at.delete();
  gap_status_state.delete();
  gap_timeout_start = cycle;
  ok = 0;
  if (session) begin
    gap_watch_rx_marker(host);
    `JPM_GAP_DO(host, retrain("new attempt of the port"))
    start = cycle;
    while (gap_rx_marker < 0 && cycle - start < 1000) @(posedge clk);
    if (gap_rx_marker < 0) begin
      fail($sformatf("%s: no marker at the receive pins of port %0d after the host retrained", label, host));
      return;
    end
    gap_timeout_ref = gap_rx_marker;
  end else begin
    `JPM_GAP_DO(host, retrain("new attempt of the port"))
    while (!`JPM_GAP_GET(host, sending_blocks())) @(posedge clk);
    do @(negedge clk); while (`JPM_GAP_GET(host, tx_block_word) != 0);
    repeat (GAP_TIMEOUT_ENABLE_LAG) @(posedge clk);
    gap_watch_ctrl(host);
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
    gap_timeout_ref = gap_clear_cycle;
  end
  gap_timeout_hold_go(host, label, ok);
  if (!ok) return;

  // The host takes the port's READY, sends its GO block and goes on to flits
  ok = 0;
  start = cycle;
  while ((`JPM_GAP_GET(host, sending_blocks()) || gap_rx_go_end < gap_timeout_start) &&
         cycle - start < LINK_UP_CYCLES)
    @(posedge clk);
  if (gap_rx_go_end < gap_timeout_start) begin
    fail($sformatf("%s: host %0d sent no GO block to port %0d", label, host, host));
    return;
  end
  gap_timeout_train = gap_timeout_train_after >= 0 ? gap_timeout_ref + gap_timeout_train_after : -1;
  progress($sformatf("%s: attempt from cycle %0d, host GO block at the receive pins until cycle %0d, expected TRAIN in cycle %0d",
                     label, gap_timeout_ref, gap_rx_go_end, gap_timeout_train));
  ok = 1;
endtask

function automatic bit gap_same_records(int codes[$], bit [39:0] addrs[$], int wanted_codes[$],
                                       bit [39:0] wanted_addrs[$]);
  if (codes.size() != wanted_codes.size()) return 0;
  foreach (codes[n]) if (codes[n] != wanted_codes[n] || addrs[n] != wanted_addrs[n]) return 0;
  return 1;
endfunction

// Records of a queue against one list of codes and addresses, or a second one
task automatic gap_expect_codes(int queue, int codes_a[$], bit [39:0] addrs_a[$], int codes_b[$],
                                bit [39:0] addrs_b[$], bit either, string label);
  bit [31:0] status;
  bit [31:0] rec0;
  bit [31:0] rec1;
  int codes[$];
  bit [39:0] addrs[$];
  string seen = "";
  bit match_a;
  bit match_b;
  apb_read(reg_errq_status(queue), status);
  if (status[ERRQ_OVERFLOW_BIT]) fail($sformatf("%s: queue %0d overflowed", label, queue));
  for (int n = 0; n < int'(status[4:0]); n++) begin
    apb_read(reg_errq_rec0(queue), rec0);
    apb_read(reg_errq_rec1(queue), rec1);
    codes.push_back(int'(rec1[20:16]));
    addrs.push_back({rec1[7:0], rec0});
    seen = {seen, $sformatf(" %0d:%0h", rec1[20:16], {rec1[7:0], rec0})};
  end
  match_a = gap_same_records(codes, addrs, codes_a, addrs_a);
  match_b = either && gap_same_records(codes, addrs, codes_b, addrs_b);
  progress($sformatf("%s: queue %0d records (code:address)%s", label, queue, seen == "" ? " none" : seen));
  if (!match_a && !match_b) begin
    string wanted = "";
    foreach (codes_a[n]) wanted = {wanted, $sformatf(" %0d:%0h", codes_a[n], addrs_a[n])};
    if (either) begin
      wanted = {wanted, " or"};
      foreach (codes_b[n]) wanted = {wanted, $sformatf(" %0d:%0h", codes_b[n], addrs_b[n])};
    end
    fail($sformatf("%s: queue %0d records%s, expected%s", label, queue, seen == "" ? " none" : seen, wanted));
  end
endtask

// Restart a failed port into DISABLED
task automatic gap_timeout_restart(int host, string label);
  bit [31:0] result;
  link_port_t port;
  longint start = cycle;
  do begin
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_RESTART);
    apb_read(link_reg(host, LINK_PORT_RESTART), result);
    if (result[1:0] == 2'd1) break;
    if (cycle - start > 20000) begin
      fail($sformatf("%s: restart of port %0d refused for 20000 cycles (%h)", label, host, result));
      return;
    end
    repeat (64) @(posedge clk);
  end while (1);
  repeat (16) @(posedge clk);
  link_read_port(host, port);
  if (port.state != GAP_STATE_DISABLED)
    fail($sformatf("%s: port %0d in state %0d after a restart that cleared ENABLE", label, host, port.state));
endtask

// End an attempt that did not fail-stop: release the port's transmitter, let
// the link come up with no session held by the port, fail the port by a
// malformed flit and restart it. A port that failed is only restarted, and
// one that is ACTIVE is failed at once.
task automatic gap_timeout_fail_and_restart(int host, string label);
  link_port_t port;
  longint waited;
  longint seen;
  int count;
  link_read_port(host, port);
  if (port.state != LINK_STATE_FAILED && port.state != LINK_STATE_ACTIVE) begin
    `JPM_GAP_DO(host, stall_block(0))
    `JPM_GAP_DO(host, retrain("the port's next attempt"))
    link_wait_up(host, LINK_UP_CYCLES, waited);
    link_wait_port_active(host, port);
    if (port.state != LINK_STATE_ACTIVE) begin
      fail($sformatf("%s: port %0d in state %0d once host %0d is up", label, host, port.state, host));
      return;
    end
    if (port.session)
      fail($sformatf("%s: port %0d holds a session in the next attempt, so it accepted a flit that was malformed or of the timed-out attempt",
                     label, host));
  end
  if (port.state != LINK_STATE_FAILED) begin
    `JPM_GAP_DO(host, inject_malformed(GAP_MALFORMED_OPCODE_15))
    gap_wait_failed(host, 5000, seen);
    if (seen < 0) return;
  end
  gap_pop_all(host, {label, ", restart"}, count);
  `JPM_GAP_DO(host, stall_block(0))
  gap_timeout_restart(host, label);
endtask

// End an attempt of a port with a session: release its transmitter, let the
// host retrain and the link come up with both sides resuming
task automatic gap_timeout_link_back(int host, bit [31:0] counts_start[3], string label, output bit ok);
  link_port_t port;
  longint waited;
  int codes[$];
  bit [39:0] addrs[$];
  int none_codes[$];
  bit [39:0] none_addrs[$];
  bit [8:0] dead = `JPM_GAP_GET(host, bad_lanes);
  ok = 0;
  `JPM_GAP_DO(host, stall_block(0))
  `JPM_GAP_DO(host, retrain("the port's next attempt"))
  link_wait_up(host, LINK_UP_CYCLES, waited);
  link_wait_port_active(host, port);
  if (port.state != LINK_STATE_ACTIVE) begin
    fail($sformatf("%s: port %0d in state %0d once host %0d is up", label, host, port.state, host));
    return;
  end

  // The retrain, the MAP of each attempt and the timeout of the first
  repeat (GAP_TIMEOUT_REPLAY_WAIT) @(posedge clk);
  gap_expect_counts(host, counts_start, 2, 1, 0, label);
  codes.push_back(SPEC_CODE_RETRAIN);
  addrs.push_back(40'(GAP_CAUSE_CRC1_RUN));
  if (dead != 0) begin
    codes.push_back(GAP_CODE_LANES);
    addrs.push_back(40'(dead));
  end
  codes.push_back(SPEC_CODE_RETRAIN);
  addrs.push_back(40'(SPEC_CAUSE_TRAIN_TIMEOUT));
  if (dead != 0) begin
    codes.push_back(GAP_CODE_LANES);
    addrs.push_back(40'(dead));
  end
  gap_expect_codes(host, codes, addrs, none_codes, none_addrs, 0, label);
  ok = 1;
endtask

// Find the cycle in which the port first reads TRAIN after it times out in
// GO. Each attempt reads PORT_STATUS back to back from a later phase, so that
// the returns of the attempts together cover every cycle of the window.
task automatic gap_timeout_calibrate(int host, bit session, output bit ok);
  int state_at[longint];
  longint offset;
  longint first_train = -1;
  bit [31:0] counts_start[3];
  string label;
  ok = 0;
  gap_timeout_train_after = -1;
  for (int phase = 0; phase < GAP_TIMEOUT_PHASES; phase++) begin
    bit begun;
    label = $sformatf("calibration %0d", phase);
    spec_port_counts(host, counts_start);
    gap_timeout_begin(host, session, label, begun);
    if (!begun) return;
    gap_poll_status(host, gap_timeout_ref + GAP_TIMEOUT_WINDOW_FIRST + phase,
                    gap_timeout_ref + GAP_TIMEOUT_WINDOW_LAST, 0);
    for (int n = gap_status_mark; n < gap_status_at.size(); n++) begin
      offset = gap_status_at[n] - gap_timeout_ref;
      if (offset < GAP_TIMEOUT_WINDOW_FIRST) continue;
      if (state_at.exists(offset) && state_at[offset] != gap_status_state[n])
        fail($sformatf("%s: port %0d reads state %0d %0d cycles after the attempt's start, another attempt read %0d",
                       label, host, gap_status_state[n], offset, state_at[offset]));
      state_at[offset] = gap_status_state[n];
    end
    if (session) begin
      bit back;
      gap_timeout_link_back(host, counts_start, label, back);
      if (!back) return;
    end else begin
      int codes[$];
      bit [39:0] addrs[$];
      int none_codes[$];
      bit [39:0] none_addrs[$];
      bit [8:0] dead = `JPM_GAP_GET(host, bad_lanes);

      // The MAP after the restart and the first timeout after it are recorded
      if (dead != 0) begin
        codes.push_back(GAP_CODE_LANES);
        addrs.push_back(40'(dead));
      end
      codes.push_back(SPEC_CODE_RETRAIN);
      addrs.push_back(40'(SPEC_CAUSE_TRAIN_TIMEOUT));
      gap_expect_codes(host, codes, addrs, none_codes, none_addrs, 0, label);
      gap_timeout_fail_and_restart(host, label);
    end
  end

  // GO up to one cycle and TRAIN from the next, with no cycle unread around it
  if (state_at.first(offset)) begin
    do begin
      if (state_at[offset] == SPEC_STATE_TRAIN && first_train < 0) first_train = offset;
      else if (state_at[offset] != (first_train < 0 ? GAP_STATE_GO : SPEC_STATE_TRAIN))
        fail($sformatf("calibration: port %0d reads state %0d %0d cycles after the attempt's start, %s", host,
                       state_at[offset], offset, first_train < 0 ? "expected GO before TRAIN" :
                       $sformatf("after TRAIN from %0d", first_train)));
    end while (state_at.next(offset));
  end
  if (first_train < 0) begin
    fail($sformatf("calibration: port %0d never read TRAIN from %0d to %0d cycles after the attempt's start", host,
                   GAP_TIMEOUT_WINDOW_FIRST, GAP_TIMEOUT_WINDOW_LAST));
    return;
  end
  for (offset = first_train - GAP_TIMEOUT_PINNED; offset <= first_train + GAP_TIMEOUT_PINNED; offset++)
    if (!state_at.exists(offset)) begin
      fail($sformatf("calibration: no read of port %0d returned %0d cycles after the attempt's start", host, offset));
      return;
    end
  gap_timeout_train_after = int'(first_train);
  progress($sformatf("calibration: port %0d reads GO %0d cycles after the attempt's start and TRAIN from %0d on, so flits whose last beat is at the pins up to %0d cycles after the start are handled as usual",
                     host, first_train - 1, first_train, first_train + GAP_TIMEOUT_BOUND));
  ok = 1;
endtask

// Set the host's next flit so that its last beat is at the port's pins in
// cycle target, shifting the host's flits by a pause well before. Returns the
// cycle in which the host builds it, at whose posedge the flit's content must
// be queued, with gaps inside the flit given by inner.
task automatic gap_timeout_place(int host, longint target, int inner, string label, output longint build,
                                 output bit ok);
  int words = gap_timeout_flit_cycles(host);
  int skew = `JPM_GAP_GET(host, pin_skew_cycles());
  longint next;
  int shift;
  ok = 0;
  build = target - TB_PHY_LATENCY - skew - (words - 1) - inner;
  if (build - GAP_TIMEOUT_LEAD <= cycle) begin
    fail($sformatf("%s: cycle %0d is too late to place a flit that ends at the pins in cycle %0d", label, cycle,
                   target));
    return;
  end
  while (cycle < build - GAP_TIMEOUT_LEAD) @(negedge clk);
  next = cycle + 1 + (words - `JPM_GAP_GET(host, tx_word)) % words;
  shift = int'(((build - next) % words + words) % words);
  if (shift != 0) `JPM_GAP_DO(host, pause(shift))
  while (cycle < build - 2) @(negedge clk);
  next = cycle + 1 + (words - `JPM_GAP_GET(host, tx_word)) % words;
  if (`JPM_GAP_GET(host, sending_blocks()) || next != build) begin
    fail($sformatf("%s: host %0d builds its next flit in cycle %0d, not %0d", label, host, next, build));
    return;
  end
  ok = 1;
endtask

// Gaps inside the flit and in the drain cycles after it, or the receive
// PHY-ready low in those cycles, as the variant asks
task automatic gap_timeout_drain_stimulus(int host, longint build, longint last_beat);
  int words = gap_timeout_flit_cycles(host);
  longint drain = gap_timeout_train + GAP_TIMEOUT_DRAIN_AFTER - last_beat;
  if (drain < 1) drain = 1;
  fork
    begin
      if (gap_timeout_variant == "gaps") begin
        while (cycle < build + 1) @(negedge clk);
        `JPM_GAP_DO(host, pause(1))
        while (cycle < build + words) @(negedge clk);
        `JPM_GAP_DO(host, pause(int'(drain)))
      end else if (gap_timeout_variant == "rx_ready") begin
        while (cycle < last_beat) @(negedge clk);
        `JPM_GAP_DO(host, drop_rx_phy_ready(int'(drain)))
      end
    end
  join_none
endtask

// Every read of the last poll agrees with the calibrated cycle of TRAIN
function automatic void gap_timeout_check_reads(int host, string label);
  for (int n = gap_status_mark; n < gap_status_at.size(); n++) begin
    int state = gap_status_state[n];
    if (state == LINK_STATE_FAILED) continue;
    if (gap_status_at[n] < gap_timeout_train ? state != GAP_STATE_GO : state != SPEC_STATE_TRAIN)
      fail($sformatf("%s: port %0d read state %0d in cycle %0d, where the calibration has %s", label, host, state,
                     gap_status_at[n], gap_status_at[n] < gap_timeout_train ? "GO" : "TRAIN"));
  end
endfunction

// First cycle that read FAILED and the last one that did not before it
function automatic void gap_timeout_failed_reads(output longint first_failed, output longint last_other,
                                                 output bit train_seen);
  first_failed = -1;
  last_other = -1;
  train_seen = 0;
  for (int n = gap_status_mark; n < gap_status_at.size(); n++) begin
    if (gap_status_state[n] == LINK_STATE_FAILED) begin
      first_failed = gap_status_at[n];
      return;
    end
    last_other = gap_status_at[n];
    if (gap_status_state[n] == SPEC_STATE_TRAIN) train_seen = 1;
  end
endfunction

// One malformed flit whose last beat is at the pins offset cycles after the
// port first reads TRAIN. The port trains from DISABLED and holds no session.
task automatic gap_timeout_malformed_point(int host, int kind, int offset, output string outcome);
  string label = $sformatf("TRAIN%s%0d", offset < 0 ? "" : "+", offset);
  bit [31:0] stops_before;
  bit [31:0] stops;
  longint target;
  longint build;
  longint header_pin;
  longint last_beat;
  longint first_failed;
  longint last_other;
  bit train_seen;
  bit required;
  bit ok;
  int words;
  int codes_a[$];
  bit [39:0] addrs_a[$];
  int codes_b[$];
  bit [39:0] addrs_b[$];
  bit [8:0] dead;
  int sent_before = `JPM_GAP_GET(host, malformed_sent);
  link_port_t port;
  outcome = "none";
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, stops_before);

  gap_timeout_begin(host, 0, label, ok);
  if (!ok) return;
  words = gap_timeout_flit_cycles(host);
  target = gap_timeout_train + offset;
  gap_timeout_place(host, target, gap_timeout_variant == "gaps", label, build, ok);
  if (!ok) return;
  `JPM_GAP_DO(host, inject_malformed(kind))
  gap_timeout_drain_stimulus(host, build, target);

  // Read the state from before the flit or TRAIN until the port fails or well past the bound
  gap_poll_status(host, (target < gap_timeout_train ? target : gap_timeout_train) - GAP_TIMEOUT_POLL_BEFORE,
                  (target > gap_timeout_train ? target : gap_timeout_train) + TB_FAIL_STOP_LIMIT + 16, 1);
  gap_timeout_check_reads(host, label);
  if (`JPM_GAP_GET(host, malformed_sent) == sent_before || !gap_rx_data_flit(host, header_pin, last_beat)) begin
    fail($sformatf("%s: host %0d sent no malformed flit to port %0d", label, host, host));
    return;
  end
  if (last_beat != target || (gap_timeout_variant != "gaps" && `JPM_GAP_GET(host, bad_flit_pin) != last_beat)) begin
    fail($sformatf("%s: the malformed flit's last beat was at the pins in cycle %0d (agent: %0d), not %0d", label,
                   last_beat, `JPM_GAP_GET(host, bad_flit_pin), target));
    return;
  end

  // The flit, or for a malformed header its first word, at the pins by the bound must fail-stop the port
  gap_timeout_failed_reads(first_failed, last_other, train_seen);
  required = last_beat <= gap_timeout_train + GAP_TIMEOUT_BOUND ||
      (kind == GAP_MALFORMED_HEADER_RESERVED && header_pin <= gap_timeout_train + GAP_TIMEOUT_BOUND);
  progress($sformatf("%s: flit from cycle %0d to %0d at the pins, TRAIN from cycle %0d, FAILED first read in cycle %0d, other state last read in cycle %0d%s",
                     label, header_pin, last_beat, gap_timeout_train, first_failed, last_other,
                     required ? ", must fail-stop" : ""));
  if (required && first_failed < 0) begin
    bit header_only = last_beat > gap_timeout_train + GAP_TIMEOUT_BOUND;
    link_read_port(host, port);
    fail($sformatf("%s: port %0d reads state %0d reason %0d in cycle %0d, expected FAILED within %0d cycles of the last beat of the malformed flit in cycle %0d, whose %s was at the pins in cycle %0d, at most %0d cycles after the port first read TRAIN in cycle %0d",
                   label, host, port.state, port.reason, last_other, TB_FAIL_STOP_LIMIT, last_beat,
                   header_only ? "malformed header" : "last beat", header_only ? header_pin : last_beat,
                   GAP_TIMEOUT_BOUND, gap_timeout_train));
  end
  if (first_failed >= 0 && last_other > last_beat + TB_FAIL_STOP_LIMIT)
    fail($sformatf("%s: port %0d not FAILED in cycle %0d, %0d cycles after the last beat", label, host, last_other,
                   last_other - last_beat));

  // Records: the MAP after the restart at x4, the timeout if it came first, the fail-stop
  dead = `JPM_GAP_GET(host, bad_lanes);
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
    outcome = "timed out";
    gap_expect_codes(host, codes_b, addrs_b, codes_a, addrs_a, 0, label);
  end
  gap_timeout_fail_and_restart(host, label);
endtask

// Settings of the variant, applied before the links come up
task automatic gap_timeout_setup(int host);
  gap_timeout_variant = "";
  void'($value$plusargs("variant=%s", gap_timeout_variant));
  progress($sformatf("host %0d: variant %s", host, gap_timeout_variant == "" ? "x8" : gap_timeout_variant));
  case (gap_timeout_variant)
    "", "gaps", "rx_ready": ;
    "x4": begin
      `JPM_GAP_DO(host, set_stuck(GAP_X4_LOW_LANE, 1))
      `JPM_GAP_DO(host, set_stuck(GAP_X4_HIGH_LANE, 1))
    end
    "skew": `JPM_GAP_DO(host, set_skew(GAP_TIMEOUT_SKEW_LANE, TB_MAX_SKEW))
    default: fail($sformatf("no variant named %s", gap_timeout_variant));
  endcase
  repeat (4) @(posedge clk);
  apb_write(SPEC_TRAIN_TIMEOUT, 32'(GAP_GO_TRAIN_TIMEOUT));
  apb_write(GAP_RETRAIN_THRESH, 32'(GAP_TIMEOUT_RETRAIN_THRESH));
endtask

function automatic string gap_timeout_outcomes(int first, string outcomes[$]);
  string text = "";
  foreach (outcomes[n]) text = {text, $sformatf(" TRAIN%s%0d:%s", first + n < 0 ? "" : "+", first + n, outcomes[n])};
  return text;
endfunction

task automatic test_gap_timeout_malformed();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int kind = GAP_MALFORMED_OPCODE_15;
  int first;
  int last;
  string outcomes[$];
  link_port_t port;
  longint waited;
  longint seen;
  bit ok;
  void'($value$plusargs("kind=%d", kind));
  gap_timeout_setup(host);
  first = gap_timeout_variant == "" ? (kind == GAP_MALFORMED_HEADER_RESERVED ? GAP_TIMEOUT_HEADER_FIRST :
                                                                                 GAP_TIMEOUT_FIRST) :
      GAP_TIMEOUT_VARIANT_FIRST;
  last = gap_timeout_variant == "" ? GAP_TIMEOUT_LAST : GAP_TIMEOUT_VARIANT_LAST;
  void'($value$plusargs("first=%d", first));
  void'($value$plusargs("last=%d", last));
  gap_watch_status(host);
  gap_watch_rx_flits(host);

  gap_start(4'b1111);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_GAP_GET(h, retrains);
  end

  // Fail the port once, so that every attempt below starts from a restart
  progress($sformatf("port %0d: malformed flits of kind %0d, last beat from %0d to %0d cycles after the port first reads TRAIN",
                     host, kind, first, last));
  gap_timeout_fail_and_restart(host, "first restart");
  gap_timeout_calibrate(host, 0, ok);
  if (!ok) return;
  for (int offset = first; offset <= last; offset++) begin
    string outcome;
    gap_timeout_malformed_point(host, kind, offset, outcome);
    outcomes.push_back(outcome);
    if (outcome == "none") break;
  end
  progress($sformatf("port %0d outcomes by the last beat against the first cycle that reads TRAIN:%s", host,
                     gap_timeout_outcomes(first, outcomes)));

  // Up again with traffic, and the other ports untouched
  `JPM_GAP_DO(host, retrain("the port is enabled again"))
  apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
  link_wait_up(host, LINK_UP_CYCLES, waited);
  link_wait_port_active(host, port);
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(ERRQ_GLOBAL, "timeout with a malformed flit, global");
  spec_check_undisturbed(others, counts_before, agent_before, "timeout with a malformed flit");
endtask

// One good DATA flit with a request whose last beat is at the pins offset
// cycles after the port first reads TRAIN, while the port holds a session
task automatic gap_timeout_accept_point(int host, int offset, output string outcome);
  string label = $sformatf("TRAIN%s%0d", offset < 0 ? "" : "+", offset);
  bit [31:0] counts_start[3];
  int acked_before = `JPM_GAP_GET(host, resume_acked);
  longint replayed_before = `JPM_GAP_GET(host, flits_replayed);
  longint answered_before = model.received[host];
  longint lines_before = memory_lines();
  longint lines_down;
  longint target;
  longint build;
  longint first_word;
  longint last_beat;
  longint first_failed;
  longint last_other;
  bit train_seen;
  bit required;
  bit accepted;
  bit replayed;
  bit ok;
  int tag;
  tb_req_op_e op = offset % 2 == 0 ? TB_RD : TB_WR_FULL;
  outcome = "none";
  spec_port_counts(host, counts_start);

  gap_timeout_begin(host, 1, label, ok);
  if (!ok) return;
  target = gap_timeout_train + offset;
  gap_timeout_place(host, target, gap_timeout_variant == "gaps", label, build, ok);
  if (!ok) return;
  spec_send(host, op, model.host_line(0, $urandom_range(LINES_PER_EXTENT - 1)), tag);
  gap_timeout_drain_stimulus(host, build, target);

  // The port must not fail-stop, and its reads must agree with the calibration
  gap_poll_status(host, (target < gap_timeout_train ? target : gap_timeout_train) - GAP_TIMEOUT_POLL_BEFORE,
                  (target > gap_timeout_train ? target : gap_timeout_train) + GAP_TIMEOUT_POLL_AFTER, 1);
  gap_timeout_check_reads(host, label);
  gap_timeout_failed_reads(first_failed, last_other, train_seen);
  if (first_failed >= 0) begin
    fail($sformatf("%s: port %0d FAILED in cycle %0d on a good flit", label, host, first_failed));
    return;
  end
  if (!gap_rx_data_flit(host, first_word, last_beat) || last_beat != target) begin
    fail($sformatf("%s: the DATA flit's last beat was at the pins in cycle %0d, not %0d", label, last_beat,
                   target));
    return;
  end
  lines_down = memory_lines() - lines_before;

  // Up again: the port's next_seq tells whether it took the flit, or the host replays it
  gap_timeout_link_back(host, counts_start, label, ok);
  if (!ok) return;
  accepted = `JPM_GAP_GET(host, resume_acked) - acked_before == 1 &&
      `JPM_GAP_GET(host, flits_replayed) == replayed_before;
  // The host's replay timer may send it again before the port's acks flow, which the port discards
  replayed = `JPM_GAP_GET(host, resume_acked) == acked_before &&
      `JPM_GAP_GET(host, flits_replayed) - replayed_before >= 1;
  required = last_beat <= gap_timeout_train + GAP_TIMEOUT_BOUND;
  outcome = accepted ? "accepted" : replayed ? "replayed" : "other";
  progress($sformatf("%s: %s of tag %0d, last beat at the pins in cycle %0d, TRAIN from cycle %0d, %s (%0d acked at the resume, %0d replays), %0d memory lines moved before the link was back",
                     label, op.name(), tag, last_beat, gap_timeout_train, outcome,
                     `JPM_GAP_GET(host, resume_acked) - acked_before,
                     `JPM_GAP_GET(host, flits_replayed) - replayed_before, lines_down));
  if (required && !accepted)
    fail($sformatf("%s: port %0d did not accept the DATA flit whose last beat was at the pins in cycle %0d, at most %0d cycles after it first read TRAIN in cycle %0d (%0d acked at the resume, %0d replayed)",
                   label, host, last_beat, GAP_TIMEOUT_BOUND, gap_timeout_train,
                   `JPM_GAP_GET(host, resume_acked) - acked_before,
                   `JPM_GAP_GET(host, flits_replayed) - replayed_before));
  else if (!accepted && !replayed)
    fail($sformatf("%s: the DATA flit was neither taken nor replayed (%0d acked at the resume, %0d replayed)",
                   label, `JPM_GAP_GET(host, resume_acked) - acked_before,
                   `JPM_GAP_GET(host, flits_replayed) - replayed_before));

  // Answered exactly once, as the model checks
  wait_host_idle(host, 20000);
  if (model.received[host] - answered_before != 1)
    fail($sformatf("%s: host %0d received %0d responses, expected 1", label, host,
                   model.received[host] - answered_before));
  spec_expect_session(host);
endtask

task automatic test_gap_timeout_accept();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  int first;
  int last;
  string outcomes[$];
  bit ok;
  gap_timeout_setup(host);
  first = gap_timeout_variant == "" ? GAP_TIMEOUT_FIRST : GAP_TIMEOUT_VARIANT_FIRST;
  last = gap_timeout_variant == "" ? GAP_TIMEOUT_LAST : GAP_TIMEOUT_VARIANT_LAST;
  void'($value$plusargs("first=%d", first));
  void'($value$plusargs("last=%d", last));
  gap_watch_status(host);
  gap_watch_rx_flits(host);

  gap_start(4'b1111);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_GAP_GET(h, retrains);
  end
  spec_expect_session(host);
  progress($sformatf("port %0d: good DATA flits, last beat from %0d to %0d cycles after the port first reads TRAIN",
                     host, first, last));
  gap_timeout_calibrate(host, 1, ok);
  if (!ok) return;
  for (int offset = first; offset <= last; offset++) begin
    string outcome;
    gap_timeout_accept_point(host, offset, outcome);
    outcomes.push_back(outcome);
    if (outcome == "none") break;
  end
  progress($sformatf("port %0d outcomes by the last beat against the first cycle that reads TRAIN:%s", host,
                     gap_timeout_outcomes(first, outcomes)));

  // Traffic on the kept session, every request answered once, the other ports untouched
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "timeout with a good flit, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "timeout with a good flit, global");
  spec_check_undisturbed(others, counts_before, agent_before, "timeout with a good flit");
endtask

// ---------------------------------------------------------------------------
// A training block whose marker is held while the port's state moves on

localparam int GAP_STATE_MAP = 2;
localparam int GAP_STATE_RETRAIN = 7;
localparam int GAP_HELD_SETTLE = 300;
localparam int GAP_HELD_LIMIT = 3000;
localparam int GAP_HELD_AFTER_TIMEOUT = 200;
localparam int GAP_HELD_TRAFFIC_LEAD = 1000;

// Training blocks taken at the port's transmit pins: the cycle of the marker,
// the state of lane 0's control word (-1 if it is not valid), and whether
// every lane carried the marker, a valid control word of that state and its PRBS
longint gap_block_at[$];
int gap_block_state[$];
bit gap_block_whole[$];

// First cycle from gap_taken_from in which the PHY took a word, and whether
// it took the marker on every lane
longint gap_taken_from = -1;
longint gap_taken_first = -1;
bit gap_taken_marker = 0;

// First cycle with a valid control word of MAP or later from the host at the port's receive pins
longint gap_rx_map_at = -1;
bit gap_rx_map_watching = 0;

function automatic string gap_ts_name(int ts);
  case (ts)
    TB_TS_TRAIN: return "TRAIN";
    TB_TS_MAP: return "MAP";
    TB_TS_CONFIG: return "CONFIG";
    TB_TS_READY: return "READY";
    TB_TS_GO: return "GO";
    default: return "none";
  endcase
endfunction

// Control-word state of a PORT_STATUS state from TRAIN to GO, or -1
function automatic int gap_ts_of(int state);
  return state >= SPEC_STATE_TRAIN && state <= GAP_STATE_GO ? state - SPEC_STATE_TRAIN : -1;
endfunction

function automatic bit gap_all_lanes(int host, bit [63:0] word);
  bit [TB_LANES-1:0] valid = tx_valid[host];
  if (valid != '1) return 0;
  for (int lane = 0; lane < TB_LANES; lane++) if (tx_data[host][lane] !== word) return 0;
  return 1;
endfunction

// The port presents the marker on every lane while its PHY-ready is low
function automatic bit gap_marker_presented(int host);
  return tx_phy_ready[host] === 1'b0 && gap_all_lanes(host, TB_MARKER);
endfunction

task automatic gap_watch_tx_blocks(int host);
  fork
    begin
      int position = -1;
      int state = -1;
      bit whole = 0;
      longint at = -1;
      forever begin
        bit [TB_LANES-1:0] valid;
        @(negedge clk);
        valid = tx_valid[host];
        if (tx_phy_ready[host] !== 1'b1 || valid == '0) continue;
        if (gap_taken_from >= 0 && cycle >= gap_taken_from && gap_taken_first < 0) begin
          gap_taken_first = cycle;
          gap_taken_marker = gap_all_lanes(host, TB_MARKER);
        end

        // Start a block at a marker on lane 0
        if (valid[0] && tx_data[host][0] === TB_MARKER) begin
          position = 0;
          at = cycle;
          state = -1;
          whole = gap_all_lanes(host, TB_MARKER);
          continue;
        end
        if (position < 0) continue;

        // Check the control word and the PRBS words of every lane
        position++;
        if (position == 1) state = tb_ctrl_valid(tx_data[host][0], 0) ? int'(tx_data[host][0][6:4]) : -1;
        if (state < 0 || valid != '1) whole = 0;
        for (int lane = 0; lane < TB_LANES; lane++) begin
          bit [63:0] word;
          word = tx_data[host][lane];
          if (position == 1 ? !tb_ctrl_valid(word, lane) || int'(word[6:4]) != state :
                              word != tb_prbs_word(lane, position - 2))
            whole = 0;
        end
        if (position == TB_BLOCK_WORDS - 1) begin
          gap_block_at.push_back(at);
          gap_block_state.push_back(state);
          gap_block_whole.push_back(whole);
          position = -1;
        end
      end
    end
  join_none
endtask

task automatic gap_watch_rx_map(int host);
  gap_rx_map_at = -1;
  gap_rx_map_watching = 1;
  fork
    begin
      bit [TB_LANES-1:0] after_marker = '0;
      while (gap_rx_map_watching && gap_rx_map_at < 0) begin
        @(negedge clk);
        for (int lane = 0; lane < TB_LANES; lane++) begin
          bit [63:0] word;
          if (rx_valid[host][lane] !== 1'b1) continue;
          word = rx_data[host][lane];
          if (after_marker[lane] && tb_ctrl_valid(word, lane) && word[6:4] >= TB_TS_MAP && gap_rx_map_at < 0)
            gap_rx_map_at = cycle;
          after_marker[lane] = word == TB_MARKER;
        end
      end
    end
  join_none
endtask

// Start a new watch of the first word taken from the next cycle on
function automatic int gap_taken_start();
  gap_taken_first = -1;
  gap_taken_marker = 0;
  gap_taken_from = cycle + 1;
  return gap_block_at.size();
endfunction

// The first word the PHY takes after the release must be the marker of a
// whole block of the wanted state, and the blocks after it rise to GO
function automatic void gap_expect_held_block(int host, int mark, int wanted, string label);
  int first = -1;
  int run = 0;
  string text = "";
  for (int n = mark; n < gap_block_at.size(); n++) begin
    if (gap_block_at[n] < gap_taken_from) continue;
    if (first < 0) first = n;

    // List the first block of each run of one state, with the run's length
    if (n > first && gap_block_state[n] == gap_block_state[n-1] && gap_block_whole[n] && gap_block_whole[n-1]) begin
      run++;
    end else begin
      if (run > 1) text = {text, $sformatf(" x%0d", run)};
      run = 1;
      text = {text, $sformatf(" %0d:%s%s", gap_block_at[n], gap_ts_name(gap_block_state[n]),
                              gap_block_whole[n] ? "" : "(broken)")};
    end
    if (n != first && gap_block_state[n] == TB_TS_GO) break;
  end
  if (run > 1) text = {text, $sformatf(" x%0d", run)};
  progress($sformatf("%s: port %0d blocks from cycle %0d (marker cycle:state, blocks in a row)%s", label, host,
                     gap_taken_from, text == "" ? " none" : text));
  if (first < 0 || gap_taken_first < 0) begin
    fail($sformatf("%s: port %0d sent no training block after its PHY-ready rose in cycle %0d", label, host,
                   gap_taken_from));
    return;
  end
  if (!gap_taken_marker || gap_block_at[first] != gap_taken_first)
    fail($sformatf("%s: the first word that port %0d's PHY took after the release, in cycle %0d, is not the marker on every lane",
                   label, host, gap_taken_first));
  if (!gap_block_whole[first] || gap_block_state[first] != wanted)
    fail($sformatf("%s: port %0d's held block, marker taken in cycle %0d, carries control-word state %s%s, expected %s",
                   label, host, gap_block_at[first], gap_ts_name(gap_block_state[first]),
                   gap_block_whole[first] ? "" : " and is not a whole block on every lane", gap_ts_name(wanted)));
  for (int n = first + 1; n < gap_block_at.size(); n++) begin
    if (gap_block_state[n] < gap_block_state[n-1] || !gap_block_whole[n]) begin
      fail($sformatf("%s: port %0d block in cycle %0d carries state %s%s after %s", label, host, gap_block_at[n],
                     gap_ts_name(gap_block_state[n]), gap_block_whole[n] ? "" : " and is broken",
                     gap_ts_name(gap_block_state[n-1])));
      break;
    end
    if (gap_block_state[n] == TB_TS_GO) break;
  end
endfunction

// Hold the port's transmit PHY-ready from the end of a block of the held
// state. A MAP block is held only once the host has left TRAIN and before its
// MAP reaches the port's receive pins, so that the port moves on while held.
task automatic gap_hold_at_block(int host, int held, string label, output longint hold_at, output bit ok);
  longint start = cycle;
  int position = -1;
  int state = -1;
  ok = 0;
  hold_at = -1;
  while (cycle - start <= LINK_UP_CYCLES) begin
    bit [63:0] word;
    @(negedge clk);
    if (tx_valid[host][0] !== 1'b1 || tx_phy_ready[host] !== 1'b1) continue;
    word = tx_data[host][0];
    if (word === TB_MARKER) begin
      position = 0;
      continue;
    end
    if (position < 0) continue;
    position++;
    if (position == 1) state = tb_ctrl_valid(word, 0) ? int'(word[6:4]) : -1;
    if (position < TB_BLOCK_WORDS - 1) continue;
    position = -1;
    if (state > held) begin
      fail($sformatf("%s: port %0d sent a %s block before a %s block could be held (host in %s, its MAP at the pins in cycle %0d)",
                     label, host, gap_ts_name(state), gap_ts_name(held),
                     gap_ts_name(`JPM_GAP_GET(host, train_state)), gap_rx_map_at));
      return;
    end
    if (state != held) continue;
    if (held == TB_TS_MAP && (`JPM_GAP_GET(host, train_state) < TB_TS_MAP || gap_rx_map_at >= 0)) continue;
    `JPM_GAP_DO(host, stall_block(GAP_TIMEOUT_STALL))
    hold_at = cycle + 1;
    ok = 1;
    return;
  end
  fail($sformatf("%s: port %0d sent no %s block to hold in %0d cycles", label, host, gap_ts_name(held),
                 LINK_UP_CYCLES));
endtask

// Read the port's state until it has moved past the held state and kept the new one for a while
task automatic gap_held_settle(int host, int held, string label, output int settled, output bit ok);
  link_port_t port;
  longint start = cycle;
  longint since = cycle;
  int last = -1;
  ok = 0;
  settled = -1;
  while (cycle - start <= GAP_HELD_LIMIT) begin
    link_read_port(host, port);
    if (gap_ts_of(port.state) < 0 || (last >= 0 && gap_ts_of(port.state) < gap_ts_of(last))) begin
      fail($sformatf("%s: port %0d reads state %0d after %0d while its PHY-ready is held", label, host, port.state,
                     last));
      return;
    end
    if (port.state != last) begin
      progress($sformatf("%s: port %0d reads %s", label, host, gap_ts_name(gap_ts_of(port.state))));
      last = port.state;
      since = cycle;
    end
    if (gap_ts_of(port.state) > held && cycle - since >= GAP_HELD_SETTLE) begin
      settled = gap_ts_of(port.state);
      ok = 1;
      return;
    end
    repeat (16) @(posedge clk);
  end
  fail($sformatf("%s: port %0d still reads state %0d %0d cycles into the hold", label, host, last, GAP_HELD_LIMIT));
endtask

// Read PORT_STATUS back to back until it returns a state, with GO before it
task automatic gap_wait_port_state(int host, int state, longint max_cycles, string label, output longint seen);
  link_port_t port;
  longint start = cycle;
  seen = -1;
  do begin
    longint setup;
    setup = cycle;
    link_read_port(host, port);
    if (port.state == state) begin
      seen = setup + 1;
      return;
    end
    if (port.state != GAP_STATE_GO) begin
      fail($sformatf("%s: port %0d reads state %0d while it waits in GO", label, host, port.state));
      return;
    end
  end while (cycle - start <= max_cycles);
  fail($sformatf("%s: port %0d still in GO %0d cycles after its PHY-ready was held", label, host, max_cycles));
endtask

// The host retrains, the port's transmit PHY-ready is held on the marker of
// a TRAIN or MAP block while its state moves on, and the held block must
// carry the state of the cycle its marker leaves
task automatic gap_held_block_case(int host, int held, output bit ok);
  string label = $sformatf("held %s block", gap_ts_name(held));
  bit [31:0] counts_start[3];
  link_port_t port;
  longint hold_at;
  longint waited;
  int settled;
  int mark;
  int codes[$];
  bit [39:0] addrs[$];
  int none_codes[$];
  bit [39:0] none_addrs[$];
  bit [8:0] dead;
  bit placed;
  ok = 0;
  spec_port_counts(host, counts_start);
  gap_watch_rx_map(host);
  `JPM_GAP_DO(host, retrain(label))
  gap_hold_at_block(host, held, label, hold_at, placed);
  if (!placed) return;

  // The held word is the marker, and the port had not moved on by then
  @(negedge clk);
  if (!gap_marker_presented(host))
    fail($sformatf("%s: port %0d does not present the marker on every lane in cycle %0d, the first of the hold",
                   label, host, cycle));
  link_read_port(host, port);
  progress($sformatf("%s: port %0d held from cycle %0d, reads %s, host in %s, host MAP at the receive pins in cycle %0d",
                     label, host, hold_at, gap_ts_name(gap_ts_of(port.state)),
                     gap_ts_name(`JPM_GAP_GET(host, train_state)), gap_rx_map_at));
  if (held == TB_TS_TRAIN && port.state != SPEC_STATE_TRAIN && port.state != GAP_STATE_RETRAIN)
    fail($sformatf("%s: port %0d reads state %0d at the start of the hold, expected TRAIN", label, host, port.state));

  // Release once the port has moved on and settled
  gap_held_settle(host, held, label, settled, placed);
  if (held == TB_TS_MAP && (gap_rx_map_at < 0 || gap_rx_map_at <= hold_at))
    fail($sformatf("%s: the host's MAP reached port %0d's receive pins in cycle %0d, not after the hold from cycle %0d",
                   label, host, gap_rx_map_at, hold_at));
  gap_rx_map_watching = 0;
  @(negedge clk);
  if (!gap_marker_presented(host))
    fail($sformatf("%s: port %0d no longer presents the held marker on every lane in cycle %0d", label, host, cycle));
  mark = gap_taken_start();
  `JPM_GAP_DO(host, stall_block(0))
  if (!placed) return;
  progress($sformatf("%s: port %0d released in cycle %0d in state %s", label, host, cycle, gap_ts_name(settled)));

  // Up again with the session, and the held block in the settled state
  link_wait_up(host, LINK_UP_CYCLES, waited);
  if (!`JPM_GAP_GET(host, link_up)) return;
  link_wait_port_active(host, port);
  if (port.state != LINK_STATE_ACTIVE || !port.session) begin
    fail($sformatf("%s: port %0d in state %0d session %0d once host %0d is up", label, host, port.state,
                   port.session, host));
    return;
  end
  gap_expect_held_block(host, mark, settled, label);

  // One retrain on the CRC1 run, and the MAP at x4
  repeat (GAP_TIMEOUT_REPLAY_WAIT) @(posedge clk);
  gap_expect_counts(host, counts_start, 1, 1, 0, label);
  dead = `JPM_GAP_GET(host, bad_lanes);
  codes.push_back(SPEC_CODE_RETRAIN);
  addrs.push_back(40'(GAP_CAUSE_CRC1_RUN));
  if (dead != 0) begin
    codes.push_back(GAP_CODE_LANES);
    addrs.push_back(40'(dead));
  end
  gap_expect_codes(host, codes, addrs, none_codes, none_addrs, 0, label);
  ok = 1;
endtask

// The port's transmit PHY-ready is held on the marker of its GO block until
// the attempt times out. That block then starts the next attempt and must
// be a TRAIN block.
task automatic gap_go_block_case(int host, output bit ok);
  string label = "held GO block";
  bit [31:0] counts_start[3];
  longint timed_out;
  int mark;
  bit begun;
  ok = 0;
  spec_port_counts(host, counts_start);
  gap_timeout_begin(host, 1, label, begun);
  if (!begun) return;
  @(negedge clk);
  if (!gap_marker_presented(host))
    fail($sformatf("%s: port %0d does not present the marker on every lane in GO with its PHY-ready held", label,
                   host));

  // Time out in GO, and hold on a little longer
  gap_wait_port_state(host, SPEC_STATE_TRAIN, GAP_GO_TRAIN_TIMEOUT + 1000, label, timed_out);
  if (timed_out < 0) return;
  progress($sformatf("%s: port %0d reads TRAIN from about cycle %0d, %0d requests of host %0d outstanding", label,
                     host, timed_out, model.outstanding[host], host));
  repeat (GAP_HELD_AFTER_TIMEOUT) @(posedge clk);
  @(negedge clk);
  if (!gap_marker_presented(host))
    fail($sformatf("%s: port %0d no longer presents the held marker on every lane in cycle %0d", label, host, cycle));

  // Release, the host retrains, and the link comes back with both sides resuming
  mark = gap_taken_start();
  gap_timeout_link_back(host, counts_start, label, ok);
  if (!ok) return;
  gap_expect_held_block(host, mark, TB_TS_TRAIN, label);
endtask

task automatic test_gap_timeout_go_block();
  /*verilator no_inline_task*/
  int host = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << host);
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  bit ok;
  gap_timeout_setup(host);
  gap_watch_rx_flits(host);
  gap_watch_tx_blocks(host);

  gap_start(4'b1111);
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_GAP_GET(h, retrains);
  end
  spec_expect_session(host);

  // Markers of a TRAIN and a MAP block held while the port moves on
  gap_held_block_case(host, TB_TS_TRAIN, ok);
  if (ok) gap_held_block_case(host, TB_TS_MAP, ok);
  if (!ok) return;

  // The GO block held across a timeout, with requests in flight
  link_start_traffic(4'b1111, 1000000, 50, 30);
  repeat (GAP_HELD_TRAFFIC_LEAD) @(posedge clk);
  gap_go_block_case(host, ok);
  link_stop_traffic();
  if (!ok) return;

  // Every request answered once on the kept session, the other ports untouched
  drain_and_check();
  spec_host_traffic(host, 100);
  drain_and_check();
  spec_expect_session(host);
  spec_expect_no_records(host, "held blocks, at the end");
  spec_expect_no_records(ERRQ_GLOBAL, "held blocks, global");
  spec_check_undisturbed(others, counts_before, agent_before, "held blocks");
endtask

task automatic run_gap_test(string name, output bit handled);
  handled = 1;
  case (name)
    "gap_late_dbe": test_gap_late_dbe();
    "gap_retrain_meet": test_gap_retrain_meet();
    "gap_disable_delivery": test_gap_disable_delivery();
    "gap_retrain_bucket": test_gap_retrain_bucket();
    "gap_bad_seq": test_gap_bad_seq();
    "gap_host_replay_timeout": test_gap_host_replay_timeout();
    "gap_x4_lower": test_gap_x4_lower();
    "gap_x4_upper": test_gap_x4_upper();
    "gap_unmap_reads": test_gap_unmap_reads();
    "gap_scrub_drop": test_gap_scrub_drop();
    "gap_errq_saturate": test_gap_errq_saturate();
    "gap_lane_host_replay": test_gap_lane_host_replay();
    "gap_ack_freeze": test_gap_ack_freeze();
    "gap_go_timeout": test_gap_go_timeout();
    "gap_go_timeout_session": test_gap_go_timeout_session();
    "gap_go_timeout_data": test_gap_go_timeout_data();
    "gap_ready_hold": test_gap_ready_hold();
    "gap_disable_malformed": test_gap_disable_malformed();
    "gap_timeout_malformed": test_gap_timeout_malformed();
    "gap_timeout_accept": test_gap_timeout_accept();
    "gap_timeout_go_block": test_gap_timeout_go_block();
    default: handled = 0;
  endcase
endtask

`undef JPM_GAP_DO
`undef JPM_GAP_GET
`undef JPM_GAP_MEM_SET
`undef JPM_GAP_MEM_GET
