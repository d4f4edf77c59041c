// Memory-path tests

localparam bit [11:0] PORT_CTRL_OFFSET = 12'h004;

// Wait for the extent tables and the links
task automatic bring_up(bit [HOSTS-1:0] mask);
  bit [31:0] id;
  apb_read(REG_ID, id);
  if (id != ID_VALUE) fail($sformatf("ID reads %h", id));
  wait_init(20000);
  progress("extent tables initialized");
  wait_links_up(mask, 100000);
endtask

// Give each host in the mask its own extents at indices 0 and up
task automatic map_host_extents(bit [HOSTS-1:0] mask, int count);
  for (int h = 0; h < HOSTS; h++) begin
    if (!mask[h]) continue;
    for (int k = 0; k < count; k++) map_extent(h, k, 64 * h + 8 + k, 1);
  end
  progress($sformatf("mapped %0d extents on hosts %b", count, mask));
endtask

function automatic longint last_response_cycle();
  longint last = 0;
  for (int h = 0; h < HOSTS; h++) if (model.last_response_cycle[h] > last) last = model.last_response_cycle[h];
  return last;
endfunction

task automatic wait_host_idle(int host, longint max_cycles);
  longint start = cycle;
  while (model.outstanding[host] != 0) begin
    if (cycle - start > max_cycles) begin
      fail($sformatf("host %0d: %0d requests still waiting", host, model.outstanding[host]));
      model.report_lost(10);
      return;
    end
    @(posedge clk);
  end
endtask

function automatic longint device_line_of(int host, int index, int offset);
  return (longint'(model.table_entry[host][index].device_extent) << (EXTENT_LOG2 - 6)) | offset;
endfunction

// Pop one record and compare it
task automatic expect_record(int which, int code, int tag, bit [39:0] addr, bit check_addr);
  bit [31:0] status;
  bit [31:0] rec0;
  bit [31:0] rec1;
  longint start = cycle;
  do begin
    apb_read(reg_errq_status(which), status);
    if (cycle - start > 500) begin
      fail($sformatf("queue %0d: no record with code %0d", which, code));
      return;
    end
  end while (status[4:0] == 0);
  apb_read(reg_errq_rec0(which), rec0);
  apb_read(reg_errq_rec1(which), rec1);
  if (!rec1[REC1_VALID_BIT] || int'(rec1[20:16]) != code || (tag >= 0 && int'(rec1[15:8]) != tag) ||
      (check_addr && {rec1[7:0], rec0} != addr)) begin
    fail($sformatf("queue %0d: record code %0d tag %0d address %h, expected code %0d tag %0d address %h", which,
                   rec1[20:16], rec1[15:8], {rec1[7:0], rec0}, code, tag, addr));
  end
endtask

task automatic clear_records(int which);
  bit [31:0] status;
  bit [31:0] word;
  apb_read(reg_errq_status(which), status);
  for (int n = 0; n < int'(status[4:0]); n++) begin
    apb_read(reg_errq_rec0(which), word);
    apb_read(reg_errq_rec1(which), word);
  end
  apb_write(reg_errq_status(which), 32'h1 << ERRQ_OVERFLOW_BIT);
endtask

// Pop every record of a queue and count one code
task automatic count_records(int which, int code, output int matched, output int total);
  bit [31:0] status;
  bit [31:0] word;
  matched = 0;
  total = 0;
  apb_read(reg_errq_status(which), status);
  for (int n = 0; n < int'(status[4:0]); n++) begin
    apb_read(reg_errq_rec0(which), word);
    apb_read(reg_errq_rec1(which), word);
    total++;
    if (int'(word[20:16]) == code) matched++;
  end
endtask

task automatic check_port_active(int host);
  bit [31:0] status;
  apb_read(reg_port_status(host), status);
  if (int'(status[3:0]) != PORT_STATE_ACTIVE) begin
    fail($sformatf("port %0d in state %0d, reason %0d, expected ACTIVE", host, status[3:0], status[7:4]));
  end
endtask

task automatic test_smoke();
  /*verilator no_inline_task*/
  bring_up(4'b0001);
  map_extent(0, 0, 5, 1);
  progress("directed reads and writes");
  send_one(0, TB_WR_FULL, model.host_line(0, 0));
  send_one(0, TB_RD, model.host_line(0, 0));
  send_one(0, TB_WR_PART, model.host_line(0, 0));
  send_one(0, TB_RD, model.host_line(0, 0));
  send_one(0, TB_RD, model.host_line(0, 1));
  send_one(0, TB_WR_PART, model.host_line(0, 2));
  send_one(0, TB_RD, model.host_line(0, 2));
  for (int offset = 4; offset < 12; offset++) send_one(0, TB_WR_FULL, model.host_line(0, offset));
  for (int offset = 4; offset < 12; offset++) send_one(0, TB_RD, model.host_line(0, offset));
  drain_and_check();
endtask

task automatic test_one_host();
  /*verilator no_inline_task*/
  set_memory(70, 20);
  bring_up(4'b0001);
  map_host_extents(4'b0001, 4);
  run_traffic(4'b0001, 2000, 50, 30);
  drain_and_check();
endtask

task automatic test_four_hosts();
  /*verilator no_inline_task*/
  set_memory(70, 20);
  bring_up(4'b1111);
  map_host_extents(4'b1111, 3);
  run_traffic(4'b1111, 1000, 50, 30);
  drain_and_check();
endtask

// One measured run of the goodput test: the same requests each time, and the cycles from the 10% to the 90%
// response of the run, while every host still has requests in flight
task automatic noisy_run(int count, output longint window);
  longint got_before = model.received[0] + model.received[1] + model.received[2] + model.received[3];
  longint total = 4 * longint'(count);
  longint first = -1;
  longint last = -1;
  for (int h = 0; h < HOSTS; h++) traffic_seed[h] = 7001 + h;
  repeat (2) @(posedge clk);
  fork
    run_traffic(4'b1111, count, 60, 30);
    begin
      longint got;
      do begin
        @(posedge clk);
        got = model.received[0] + model.received[1] + model.received[2] + model.received[3] - got_before;
        if (first < 0 && got >= total / 10) first = cycle;
        if (last < 0 && got >= total * 9 / 10) last = cycle;
      end while (last < 0 && !finishing);
    end
  join
  drain_and_check();
  window = (first >= 0 && last > first) ? last - first : -1;
endtask

// Goodput at a per-lane BER of 1e-6 against the same run without errors. The measured runs send no share to
// the first lines of each extent, because those all sit on AXI port 0, and their same-line chains there, not
// the links, would set the pace.
task automatic test_noisy();
  /*verilator no_inline_task*/
  longint clean_cycles;
  longint noisy_cycles;
  int count = 1500;
  void'($value$plusargs("count=%d", count));
  set_memory(80, 10);
  bring_up(4'b1111);
  map_host_extents(4'b1111, 3);

  progress("warm-up run");
  run_traffic(4'b1111, count / 2, 60, 30);
  drain_and_check();
  hot_pct = 0;

  // Send the same requests in both measured runs, so only the errors differ
  progress("reference run at zero BER");
  noisy_run(count, clean_cycles);

  progress("run at BER 1e-6 with bursts up to 16 bits");
  for (int h = 0; h < HOSTS; h++) host_set_ber(h, 1.0e-6, 16);
  noisy_run(count, noisy_cycles);
  for (int h = 0; h < HOSTS; h++) host_set_ber(h, 0.0, 1);

  progress($sformatf("10%% to 90%% of the responses in %0d cycles at zero BER, %0d cycles at 1e-6", clean_cycles,
                     noisy_cycles));
  if (clean_cycles <= 0 || noisy_cycles <= 0) begin
    fail("goodput not measured: a run did not reach 90% of its responses");
    return;
  end
  measure("noisy_goodput", 100.0 * real'(clean_cycles) / real'(noisy_cycles), "%", ">= 92");
  if (real'(clean_cycles) / real'(noisy_cycles) < 0.92)
    fail($sformatf("goodput at BER 1e-6 is %0.1f%% of the error-free run, target 92%%",
                   100.0 * real'(clean_cycles) / real'(noisy_cycles)));
endtask

task automatic test_measure();
  /*verilator no_inline_task*/
  longint reads_before[PORTS];
  longint worst = 0;
  longint start_cycle;
  longint start_lines;
  int count = 2000;
  void'($value$plusargs("count=%d", count));
  bring_up(4'b1111);
  map_host_extents(4'b0001, 16);
  map_host_extents(4'b1110, 8);

  // Idle read latency, one read at a time
  progress("idle read latency");
  for (int n = 0; n < 8; n++) begin
    longint total;
    longint memory;
    memory_read_counts(reads_before);
    send_one(0, TB_RD, model.host_line(n % 4, 8 * n));
    wait_host_idle(0, 5000);
    total = model.last_response[0].t_rsp_pin - model.last_response[0].t_req_pin;
    memory = memory_last_read_latency(reads_before);
    progress($sformatf("read %0d: %0d cycles pin to pin, %0d in memory", n, total, memory));
    if (total - memory > worst) worst = total - memory;
    repeat (200) @(posedge clk);
  end
  measure("idle_read_latency", real'(worst), "cycles", "<= 48");
  if (worst > TB_LATENCY_LIMIT)
    fail($sformatf("idle read latency %0d cycles, limit %0d", worst, TB_LATENCY_LIMIT));

  // One host's read data share of raw link bits, spread over lines so no request waits on another
  progress("read data share of one host");
  hot_pct = 0;
  fork
    run_traffic(4'b0001, count, 100, 0);
    begin
      longint limit = cycle + 20 * count;
      while (model.read_lines[0] < 400 && cycle < limit) @(posedge clk);
      start_cycle = cycle;
      start_lines = model.read_lines[0];
      while (model.read_lines[0] < count - 200 && cycle < limit) @(posedge clk);
      if (cycle <= start_cycle || model.read_lines[0] < count - 200) begin
        fail($sformatf("read link share not measured: %0d read lines by cycle %0d", model.read_lines[0], cycle));
      end else begin
        real share = 100.0 * real'(model.read_lines[0] - start_lines) / real'(cycle - start_cycle);
        measure("read_link_share", share, "%", ">= 70");
        if (share < 70.0) fail($sformatf("one host's read data fills %0.1f%% of the link, target 70%%", share));
      end
    end
  join
  drain_and_check();

  // Four hosts against the memory bandwidth
  progress("memory bandwidth share of four hosts");
  fork
    run_traffic(4'b1111, count, 70, 0);
    begin
      // Measure only while every host still has requests to send
      repeat (500) @(posedge clk);
      start_cycle = cycle;
      start_lines = memory_lines();
      while (traffic_left[0] > 0 && traffic_left[1] > 0 && traffic_left[2] > 0 && traffic_left[3] > 0 &&
             cycle - start_cycle < 4000) begin
        @(posedge clk);
      end
      if (cycle <= start_cycle) begin
        fail("memory share not measured: a host ran out of requests before the window opened");
      end else begin
        real share = 100.0 * real'(memory_lines() - start_lines) / (real'(cycle - start_cycle) * PORTS * 5.0 / 6.0);
        measure("memory_share", share, "%", ">= 80");
        if (share < 80.0) fail($sformatf("four hosts use %0.1f%% of the memory bandwidth, target 80%%", share));
      end
    end
  join
  drain_and_check();
endtask

task automatic test_errors();
  /*verilator no_inline_task*/
  bit accepted;
  bit [31:0] status;
  int matched;
  int total;
  bring_up(4'b0011);
  map_extent(0, 0, 10, 1);
  map_extent(0, 1, 11, 0);
  map_extent(1, 0, 20, 1);
  clear_records(0);
  clear_records(1);

  progress("unmapped, out-of-range and read-only accesses");
  send_one(0, TB_RD, model.host_line(5, 3));
  wait_host_idle(0, 5000);
  expect_record(0, ER_UNMAPPED, model.last_response[0].tag, model.host_line(5, 3), 1);
  send_one(0, TB_WR_FULL, model.host_line(NUM_INDICES, 1));
  wait_host_idle(0, 5000);
  expect_record(0, ER_RANGE, model.last_response[0].tag, model.host_line(NUM_INDICES, 1), 1);
  send_one(0, TB_WR_PART, model.host_line(1, 7));
  wait_host_idle(0, 5000);
  expect_record(0, ER_READONLY, model.last_response[0].tag, model.host_line(1, 7), 1);
  send_one(0, TB_RD, model.host_line(1, 7));
  send_one(0, TB_RD, model.host_line(NUM_INDICES + 9, 0));
  wait_host_idle(0, 5000);

  progress("owner mismatch: host 1 cannot take host 0's extent");
  model.begin_map(1, 1);
  ext_command(CMD_MAP, 1, 1, 10, 1, accepted);
  model.end_map(1, 1, 10, 1, accepted);
  ext_command(CMD_UNMAP, 1, 0, 10, 0, accepted);
  ext_command(CMD_ZERO, 0, 0, 10, 0, accepted);
  send_one(1, TB_RD, model.host_line(1, 0));
  send_one(1, TB_WR_FULL, model.host_line(1, 0));
  wait_host_idle(1, 5000);
  check_port_active(0);
  check_port_active(1);

  progress("300 error writes, then good writes");
  targets[0] = '{5, 1, NUM_INDICES + 3};
  run_traffic(4'b0001, 300, 0, 50);
  wait_host_idle(0, 20000);
  apb_read(reg_errq_status(0), status);
  if (status[4:0] != 16 || !status[ERRQ_OVERFLOW_BIT]) begin
    fail($sformatf("host 0 queue status %h after 300 errors, expected 16 records and overflow", status));
  end
  targets[0] = '{0};
  run_traffic(4'b0001, 400, 30, 50);
  drain_and_check();
  check_port_active(0);
  check_port_active(1);
  count_records(1, ER_UNMAPPED, matched, total);
  if (matched == 0) fail("host 1 logged no record for its access to an extent it does not own");
endtask

// Move extents from host 0 to host 1 while host 0 hammers them
task automatic test_reassign();
  /*verilator no_inline_task*/
  int rounds = 200;
  int held = LINES_PER_EXTENT < 6 ? LINES_PER_EXTENT : 6;
  int written = LINES_PER_EXTENT < 8 ? LINES_PER_EXTENT : 8;
  int last_index = -1;
  int last_extent = -1;
  longint start;
  void'($value$plusargs("rounds=%d", rounds));
  set_memory(80, 10);

  // Shorten the drains with a faster memory, and keep ports 2 and 3 from training to save simulation time
  for (int p = 0; p < PORTS; p++) begin
    case (p)
      0: begin g_mem[0].u_mem.min_latency = 10; g_mem[0].u_mem.max_latency = 40; end
      1: begin g_mem[1].u_mem.min_latency = 10; g_mem[1].u_mem.max_latency = 40; end
      2: begin g_mem[2].u_mem.min_latency = 10; g_mem[2].u_mem.max_latency = 40; end
      default: begin g_mem[3].u_mem.min_latency = 10; g_mem[3].u_mem.max_latency = 40; end
    endcase
  end
  for (int p = 2; p < PORTS; p++) apb_write(reg_port_status(p) + PORT_CTRL_OFFSET, 32'h0);
  bring_up(4'b0011);
  map_host_extents(4'b0001, 4);
  max_outstanding = 64;
  stop_traffic = 0;
  start = cycle;
  progress($sformatf("%0d rounds on extents of %0d lines", rounds, LINES_PER_EXTENT));

  // Each round overlaps the return of the previous extent with the move of the next
  fork
    run_traffic(4'b0001, 100000000, 50, 40);
    begin
      for (int round = 0; round <= rounds; round++) begin
        int index = round % 4;
        int slot = round % 2;
        int device_extent = model.table_entry[0][index].device_extent;
        longint round_start = cycle;

        // Hold lines with masked writes across the UNMAP of host 0
        if (round < rounds) begin
          for (int offset = 0; offset < held; offset++) send_one(0, TB_WR_PART, model.host_line(index, offset));
          unmap_extent(0, index);
        end

        // Host 1 gives back the previous extent
        if (last_extent >= 0) begin
          wait_host_idle(1, 20000);
          unmap_extent(1, 1 - slot);
        end

        // Host 1 takes this extent and reads zeros, then its own writes
        if (round < rounds) begin
          map_extent(1, slot, device_extent, 1);
          for (int offset = 0; offset < LINES_PER_EXTENT; offset++)
            send_one(1, TB_RD, model.host_line(slot, offset));
          for (int offset = 0; offset < written; offset++) send_one(1, TB_WR_PART, model.host_line(slot, offset));
          for (int offset = 0; offset < written; offset++) send_one(1, TB_RD, model.host_line(slot, offset));
        end

        // Host 0 takes the previous extent back
        if (last_extent >= 0) map_extent(0, last_index, last_extent, 1);
        if (round < rounds) begin
          progress($sformatf("round %0d: extent %0d from host 0 index %0d to host 1 index %0d, %0d cycles", round,
                             device_extent, index, slot, cycle - round_start));
        end
        last_index = index;
        last_extent = device_extent;
      end
      stop_traffic = 1;
    end
  join
  stop_traffic = 0;
  drain_and_check();
  progress($sformatf("%0d responses of host 0 near an UNMAP were ERROR", model.ambiguous_errors));
  measure("reassign_rounds", real'(rounds), "rounds", "200");
  measure("reassign_cycles_per_round", real'(cycle - start) / real'(rounds), "cycles", "printed");
  if (rounds < 200) fail($sformatf("%0d rounds run, fewer than the 200 of the full test", rounds));
endtask

// Device faults, correction, poison and write-back
task automatic test_device();
  /*verilator no_inline_task*/
  fault_kind_e kinds[3] = '{FAULT_RANDOM, FAULT_ZEROS, FAULT_ONES};
  int devices[4] = '{3, 8, 9, 0};
  longint corrected_before;
  bit [31:0] value;
  int matched;
  int total;
  int trials = 0;
  int poisoned = 0;
  bring_up(4'b0001);
  map_host_extents(4'b0001, 3);
  clear_records(0);
  clear_records(ERRQ_GLOBAL);

  progress("fill extent 0");
  for (int offset = 0; offset < LINES_PER_EXTENT; offset++) send_one(0, TB_WR_FULL, model.host_line(0, offset));
  wait_host_idle(0, 20000);

  // One device corrupted on every read
  foreach (devices[d]) begin
    fault_kind_e kind = kinds[d % 3];
    progress($sformatf("device %0d fails as %s on every read", devices[d], kind.name()));
    corrected_before = memory_corrected();
    set_device_fault(100, devices[d], kind, -1);
    for (int offset = 0; offset < LINES_PER_EXTENT; offset++) send_one(0, TB_RD, model.host_line(0, offset));
    for (int offset = 0; offset < 8; offset++) send_one(0, TB_WR_PART, model.host_line(0, offset));
    wait_host_idle(0, 20000);
    repeat (2000) @(posedge clk);
    if (memory_corrected() - corrected_before < LINES_PER_EXTENT) begin
      fail($sformatf("only %0d reads were corrupted", memory_corrected() - corrected_before));
    end
  end
  set_device_fault(0, 0, FAULT_RANDOM, -1);
  repeat (2000) @(posedge clk);
  apb_read(REG_SCRUB_DROPS, value);
  progress($sformatf("%0d corrected reads, %0d lines written back, %0d not written back, %0d drops",
                     memory_corrected(), memory_writebacks(), memory_unwritten_corrections(), value));
  if (memory_unwritten_corrections() > value) begin
    fail($sformatf("%0d corrected lines were neither written back nor counted as drops",
                   memory_unwritten_corrections() - value));
  end
  count_records(ERRQ_GLOBAL, ER_CORRECTED, matched, total);
  if (matched == 0) fail("no corrected-read record in the global queue");

  // Two devices corrupted on chosen lines
  progress("two-device faults on reads");
  for (int offset = 0; offset < 32; offset++) begin
    int dev_a = $urandom_range(9);
    int dev_b = (dev_a + 1 + $urandom_range(8)) % 10;
    set_line_fault(device_line_of(0, 0, offset), 2, kinds[$urandom_range(2)], dev_a, dev_b, 0);
    send_one(0, TB_RD, model.host_line(0, offset));
    wait_host_idle(0, 5000);
    trials++;
    if (model.last_response[0].status == TB_ST_POISON) poisoned++;
    clear_line_fault(device_line_of(0, 0, offset));
  end
  progress($sformatf("%0d of %0d two-device reads returned POISON", poisoned, trials));
  for (int offset = 0; offset < 32; offset++) send_one(0, TB_RD, model.host_line(0, offset));
  wait_host_idle(0, 20000);

  // Masked writes over two failed devices poison the line
  progress("masked writes to lines with two failed devices");
  for (int offset = 0; offset < 8; offset++) begin
    longint line = device_line_of(0, 1, offset);
    set_line_fault(line, 2, kinds[offset % 3], offset % 10, (offset + 3) % 10, 0);
    send_one(0, TB_WR_PART, model.host_line(1, offset));
    wait_host_idle(0, 5000);
    clear_line_fault(line);
    send_one(0, TB_RD, model.host_line(1, offset));
    wait_host_idle(0, 5000);
  end

  progress("poisoned zero lines with device 8 at zeros, then other single faults");
  for (int offset = 0; offset < 8; offset++) begin
    set_line_fault(device_line_of(0, 1, offset), 1, (offset < 4) ? FAULT_ZEROS : FAULT_ONES,
                   (offset < 4) ? 8 : offset, 0, 0);
    send_one(0, TB_RD, model.host_line(1, offset));
  end
  wait_host_idle(0, 5000);
  for (int offset = 0; offset < 8; offset++) clear_line_fault(device_line_of(0, 1, offset));

  progress("full writes clear poison");
  for (int offset = 0; offset < 8; offset++) send_one(0, TB_WR_FULL, model.host_line(1, offset));
  for (int offset = 0; offset < 8; offset++) send_one(0, TB_RD, model.host_line(1, offset));
  wait_host_idle(0, 5000);

  progress("AXI error responses");
  clear_records(0);
  clear_records(ERRQ_GLOBAL);
  for (int offset = 0; offset < 4; offset++) begin
    set_line_fault(device_line_of(0, 2, offset), 0, FAULT_RANDOM, 0, 0, 1);
    send_one(0, TB_RD, model.host_line(2, offset));
  end
  wait_host_idle(0, 5000);
  for (int offset = 0; offset < 4; offset++) clear_line_fault(device_line_of(0, 2, offset));
  count_records(ERRQ_GLOBAL, ER_AXI, matched, total);
  begin
    int host_matched;
    count_records(0, ER_AXI, host_matched, total);
    if (matched + host_matched != 4) begin
      fail($sformatf("%0d AXI error records in the global queue and %0d in host 0's, expected 4 in all", matched,
                     host_matched));
    end
  end
  drain_and_check();
endtask

// Global reset in mid-traffic, then an access in the first cycle after it
task automatic test_reset();
  /*verilator no_inline_task*/
  bit [31:0] id;
  bit slverr;
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  set_memory(80, 10);
  stop_traffic = 0;
  fork
    run_traffic(4'b1111, 100000, 50, 30);
    begin
      repeat (3000) @(posedge clk);
      progress("reset in mid-traffic");
      stop_traffic = 1;
      @(posedge clk);
      rst_n <= 0;
      repeat (2) @(posedge clk);
      model.reset();
      for (int h = 0; h < HOSTS; h++) targets[h].delete();
      repeat (18) @(posedge clk);
      rst_n <= 1;
    end
  join
  stop_traffic = 0;

  progress("register read in the first cycle after reset");
  u_apb.read(REG_ID, id, slverr);
  if (id != ID_VALUE || slverr) fail($sformatf("first read after reset: %h, PSLVERR %0d", id, slverr));

  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 800, 50, 30);
  drain_and_check();
endtask

// ---------------------------------------------------------------------------
// Write-request credits of error writes

localparam int MEM_CODE_TIMEOUT = 6;
localparam int MEM_CREDIT_ROUNDS = 10;
localparam int MEM_CREDIT_FLOOD = 100;
localparam int MEM_TIMEOUT_TICKS = 4;
localparam int MEM_TICK = 256;
localparam int MEM_DEFAULT_TRK_TIMEOUT = 64;
localparam logic [1:0] MEM_RESP_SLVERR = 2'b10;
localparam logic [1:0] MEM_RESP_DECERR = 2'b11;

// The chip finds an error write before it packs its CPL, and credits ride in every flit header in the same
// direction, so the credit must reach the host with the CPL. The bound allows 16 more flits.
localparam int MEM_CREDIT_BOUND = 64;

// Class-B credits the host holds: its limit less the write requests not yet credited back
function automatic int mem_write_credits(int host);
  case (host)
    0: return g_host[0].u_host.peer_limit_b - int'(g_host[0].u_host.sent_b - g_host[0].u_host.peer_ret_b);
    1: return g_host[1].u_host.peer_limit_b - int'(g_host[1].u_host.sent_b - g_host[1].u_host.peer_ret_b);
    2: return g_host[2].u_host.peer_limit_b - int'(g_host[2].u_host.sent_b - g_host[2].u_host.peer_ret_b);
    default: return g_host[3].u_host.peer_limit_b - int'(g_host[3].u_host.sent_b - g_host[3].u_host.peer_ret_b);
  endcase
endfunction

function automatic int mem_write_limit(int host);
  case (host)
    0: return g_host[0].u_host.peer_limit_b;
    1: return g_host[1].u_host.peer_limit_b;
    2: return g_host[2].u_host.peer_limit_b;
    default: return g_host[3].u_host.peer_limit_b;
  endcase
endfunction

task automatic mem_set_error_resp(logic [1:0] resp);
  g_mem[0].u_mem.line_error_resp = resp;
  g_mem[1].u_mem.line_error_resp = resp;
  g_mem[2].u_mem.line_error_resp = resp;
  g_mem[3].u_mem.line_error_resp = resp;
endtask

task automatic mem_hold_line(int port, longint device_line, bit on);
  case (port)
    0: if (on) g_mem[0].u_mem.hold_read_line[device_line] = 1; else g_mem[0].u_mem.hold_read_line.delete(device_line);
    1: if (on) g_mem[1].u_mem.hold_read_line[device_line] = 1; else g_mem[1].u_mem.hold_read_line.delete(device_line);
    2: if (on) g_mem[2].u_mem.hold_read_line[device_line] = 1; else g_mem[2].u_mem.hold_read_line.delete(device_line);
    default:
    if (on) g_mem[3].u_mem.hold_read_line[device_line] = 1;
    else g_mem[3].u_mem.hold_read_line.delete(device_line);
  endcase
endtask

function automatic longint mem_port_reads(int port, bit open);
  case (port)
    0: return open ? g_mem[0].u_mem.reads_open : g_mem[0].u_mem.reads;
    1: return open ? g_mem[1].u_mem.reads_open : g_mem[1].u_mem.reads;
    2: return open ? g_mem[2].u_mem.reads_open : g_mem[2].u_mem.reads;
    default: return open ? g_mem[3].u_mem.reads_open : g_mem[3].u_mem.reads;
  endcase
endfunction

// Send one request and return its tag
task automatic mem_send(int host, tb_req_op_e op, bit [39:0] line, output int tag);
  tb_req_t request;
  while (model.tags_free(host) == 0) @(posedge clk);
  tag = model.take_tag(host);
  request = make_request(host, op, line, tag);
  model.expect_request(host, request, cycle);
  host_send(host, request);
endtask

// Wait until the host holds a number of class-B credits again, at most bound cycles after a cycle
task automatic mem_expect_credits(int host, int expected, longint after, int bound, string label);
  while (mem_write_credits(host) != expected && cycle <= after + bound) @(posedge clk);
  if (mem_write_credits(host) != expected)
    fail($sformatf("%s: host %0d holds %0d class-B credits %0d cycles after cycle %0d, expected %0d of %0d", label,
                   host, mem_write_credits(host), cycle - after, after, expected, mem_write_limit(host)));
endtask

// The response to one tag, which must be the host's last
task automatic mem_expect_last(int host, int tag, bit [1:0] status, string label);
  if (model.last_response[host].tag != 8'(tag) || model.last_response[host].status != status)
    fail($sformatf("%s: last response of host %0d has tag %0d status %0d, expected tag %0d status %0d", label, host,
                   model.last_response[host].tag, model.last_response[host].status, tag, status));
endtask

// Nothing in a queue
task automatic mem_expect_empty(int which, string label);
  bit [31:0] status;
  int matched;
  int total;
  apb_read(reg_errq_status(which), status);
  if (status[4:0] != 0) begin
    count_records(which, 0, matched, total);
    fail($sformatf("%s: %0d unexpected records in queue %0d", label, total, which));
  end
endtask

// One code 7 record for a request. The memory managers feed the global queue and the trackers the host's, and
// the register map does not say which of them raises code 7, so either queue is accepted, the global one with the
// host's tag or with zero.
task automatic mem_expect_axi_record(int host, int tag, longint device_line, string label);
  int queues[2] = '{host, ERRQ_GLOBAL};
  int found = 0;
  int total = 0;
  foreach (queues[k]) begin
    bit [31:0] status;
    bit [31:0] rec0;
    bit [31:0] rec1;
    apb_read(reg_errq_status(queues[k]), status);
    for (int n = 0; n < int'(status[4:0]); n++) begin
      apb_read(reg_errq_rec0(queues[k]), rec0);
      apb_read(reg_errq_rec1(queues[k]), rec1);
      total++;
      if (rec1[REC1_VALID_BIT] && int'(rec1[20:16]) == ER_AXI && {rec1[7:0], rec0} == 40'(device_line) &&
          (int'(rec1[15:8]) == tag || queues[k] == ERRQ_GLOBAL && rec1[15:8] == 0))
        found++;
      else
        fail($sformatf("%s: queue %0d record code %0d tag %0d address %h", label, queues[k], rec1[20:16],
                       rec1[15:8], {rec1[7:0], rec0}));
    end
  end
  if (found != 1 || total != 1)
    fail($sformatf("%s: %0d records in host %0d's and the global queue, expected one code %0d for device line %h",
                   label, total, host, ER_AXI, device_line));
endtask

// Partial writes whose read ends in SLVERR or DECERR, one at a time, then a full write of the same line
task automatic mem_error_round(int host, bit [39:0] line, longint device_line, logic [1:0] resp);
  string name = resp == MEM_RESP_SLVERR ? "SLVERR" : "DECERR";
  int tag;
  progress($sformatf("%0d partial writes to device line %h, every read answered %s", MEM_CREDIT_ROUNDS,
                     device_line, name));
  mem_set_error_resp(resp);
  set_line_fault(device_line, 0, FAULT_RANDOM, 0, 0, 1);
  mem_expect_credits(host, mem_write_limit(host), cycle, 0, $sformatf("before the %s writes", name));
  for (int n = 0; n < MEM_CREDIT_ROUNDS; n++) begin
    string label = $sformatf("%s partial write %0d", name, n);
    int credits_before = mem_write_credits(host);
    mem_send(host, TB_WR_PART, line, tag);
    wait_host_idle(host, 5000);
    mem_expect_last(host, tag, TB_ST_ERROR, label);
    mem_expect_credits(host, credits_before, model.last_response_cycle[host], MEM_CREDIT_BOUND, label);
    mem_expect_axi_record(host, tag, device_line, label);
  end

  // A full write reads nothing, so it completes and returns its credit
  begin
    int credits_before = mem_write_credits(host);
    mem_send(host, TB_WR_FULL, line, tag);
    wait_host_idle(host, 5000);
    mem_expect_last(host, tag, TB_ST_OK, $sformatf("%s full write", name));
    mem_expect_credits(host, credits_before, model.last_response_cycle[host], MEM_CREDIT_BOUND,
                       $sformatf("%s full write", name));
  end
  mem_expect_empty(host, $sformatf("%s full write", name));
  mem_expect_empty(ERRQ_GLOBAL, $sformatf("%s full write", name));
  clear_line_fault(device_line);
  progress($sformatf("%s: host %0d holds %0d class-B credits", name, host, mem_write_credits(host)));
endtask

task automatic test_part_write_error_credit();
  /*verilator no_inline_task*/
  bit [39:0] line;
  bit [39:0] good_line;
  longint device_line;
  longint start;
  int tag;
  int matched;
  int total;
  bring_up(4'b0001);
  map_extent(0, 0, 12, 1);
  line = model.host_line(0, 5);
  good_line = model.host_line(0, 22);
  device_line = device_line_of(0, 0, 5);
  send_one(0, TB_WR_FULL, line);
  send_one(0, TB_WR_FULL, good_line);
  wait_host_idle(0, 5000);
  clear_records(0);
  clear_records(ERRQ_GLOBAL);
  if (mem_write_limit(0) != TB_CHIP_CREDIT_B)
    fail($sformatf("host 0 was granted %0d class-B credits, expected %0d", mem_write_limit(0), TB_CHIP_CREDIT_B));
  mem_expect_credits(0, TB_CHIP_CREDIT_B, cycle, MEM_CREDIT_BOUND, "after bring-up");

  mem_error_round(0, line, device_line, MEM_RESP_SLVERR);
  mem_error_round(0, line, device_line, MEM_RESP_DECERR);

  // More error writes than the host has credits, then a write to a good line
  progress($sformatf("%0d partial writes to the SLVERR line, then a full write to a good line", MEM_CREDIT_FLOOD));
  mem_set_error_resp(MEM_RESP_SLVERR);
  set_line_fault(device_line, 0, FAULT_RANDOM, 0, 0, 1);
  for (int n = 0; n < MEM_CREDIT_FLOOD; n++) send_one(0, TB_WR_PART, line);
  mem_send(0, TB_WR_FULL, good_line, tag);
  start = cycle;
  wait_host_idle(0, 40000);
  progress($sformatf("flood answered after %0d cycles, host 0 holds %0d class-B credits, %0d requests waiting",
                     cycle - start, mem_write_credits(0), model.outstanding[0]));
  if (model.live[0][tag]) fail("the write to a good line never completed after the error writes");
  clear_line_fault(device_line);
  begin
    int global_matched;
    int global_total;
    count_records(0, ER_AXI, matched, total);
    count_records(ERRQ_GLOBAL, ER_AXI, global_matched, global_total);
    if (matched != total || global_matched != global_total || total + global_total != 16)
      fail($sformatf("after the flood: %0d records of code %0d in host 0's queue and %0d in the global queue, %0d in all",
                     matched, ER_AXI, global_matched, total + global_total));
  end
  clear_records(0);
  clear_records(ERRQ_GLOBAL);
  if (model.outstanding[0] == 0)
    mem_expect_credits(0, TB_CHIP_CREDIT_B, cycle, MEM_CREDIT_BOUND, "after the flood");

  // The line works again once written whole
  send_one(0, TB_WR_FULL, line);
  send_one(0, TB_RD, line);
  send_one(0, TB_WR_PART, line);
  send_one(0, TB_RD, line);
  drain_and_check(20000);
endtask

// Partial writes whose read is held past the memory timeout, its late response taken afterwards
task automatic test_part_write_timeout_credit();
  /*verilator no_inline_task*/
  bit [39:0] line;
  longint device_line;
  int port;
  int count;
  int matched;
  bring_up(4'b0001);
  map_extent(0, 0, 12, 1);
  line = model.host_line(0, 9);
  device_line = device_line_of(0, 0, 9);
  port = int'((device_line >> 2) & 3);
  send_one(0, TB_WR_FULL, line);
  wait_host_idle(0, 5000);
  clear_records(0);
  clear_records(ERRQ_GLOBAL);
  apb_write(REG_TRK_TIMEOUT, 32'(MEM_TIMEOUT_TICKS));
  mem_expect_credits(0, TB_CHIP_CREDIT_B, cycle, MEM_CREDIT_BOUND, "after bring-up");

  for (int n = 0; n < MEM_CREDIT_ROUNDS; n++) begin
    string label = $sformatf("timed-out partial write %0d", n);
    longint reads_before = mem_port_reads(port, 0);
    longint sent;
    longint taken;
    int tag;
    int credits_before = mem_write_credits(0);
    bit existed = model.memory.exists(device_line);
    line_data_t kept = existed ? model.memory[device_line] : '0;

    // The read of the line stays in memory past the timeout, and the write ends with ERROR
    mem_hold_line(port, device_line, 1);
    mem_send(0, TB_WR_PART, line, tag);
    model.inflight[0][tag].status = TB_ST_ERROR;
    if (existed) model.memory[device_line] = kept;
    sent = cycle;
    while (mem_port_reads(port, 0) == reads_before && cycle - sent < 5000) @(posedge clk);
    if (mem_port_reads(port, 0) == reads_before) fail($sformatf("%s: no AR on AXI port %0d", label, port));
    wait_host_idle(0, (MEM_TIMEOUT_TICKS + 4) * MEM_TICK);
    mem_expect_last(0, tag, TB_ST_ERROR, label);
    if (model.last_response_cycle[0] - sent < (MEM_TIMEOUT_TICKS - 1) * MEM_TICK)
      fail($sformatf("%s: ERROR after %0d cycles, before the timeout", label, model.last_response_cycle[0] - sent));
    expect_record(0, MEM_CODE_TIMEOUT, tag, 40'(device_line), 1);
    progress($sformatf("%s: ERROR after %0d cycles, host 0 holds %0d class-B credits", label,
                       model.last_response_cycle[0] - sent, mem_write_credits(0)));

    // Let the late response in, after which the credit must be back
    mem_hold_line(port, device_line, 0);
    while (mem_port_reads(port, 1) != 0 && cycle - sent < 10 * MEM_TIMEOUT_TICKS * MEM_TICK) @(posedge clk);
    if (mem_port_reads(port, 1) != 0) fail($sformatf("%s: the late response was not taken", label));
    taken = cycle;
    mem_expect_credits(0, credits_before, taken, MEM_CREDIT_BOUND + 2 * TB_PHY_LATENCY, label);
    repeat (100) @(posedge clk);
    mem_expect_empty(0, label);

    // The specification names no record for a late response, so the global queue is only counted
    count_records(ERRQ_GLOBAL, MEM_CODE_TIMEOUT, matched, count);
    if (count != 0) progress($sformatf("%s: %0d records in the global queue after the late response", label, count));
  end
  apb_write(REG_TRK_TIMEOUT, 32'(MEM_DEFAULT_TRK_TIMEOUT));

  // The line is written whole before it is read, because the late merge is not specified
  send_one(0, TB_WR_FULL, line);
  send_one(0, TB_RD, line);
  send_one(0, TB_WR_PART, line);
  send_one(0, TB_RD, line);
  drain_and_check(20000);
  mem_expect_credits(0, TB_CHIP_CREDIT_B, cycle, MEM_CREDIT_BOUND, "at the end");
endtask

task automatic run_mem_test(string name, output bit handled);
  handled = 1;
  case (name)
    "mem_smoke": test_smoke();
    "mem_one_host": test_one_host();
    "mem_four_hosts": test_four_hosts();
    "mem_noisy": test_noisy();
    "mem_measure": test_measure();
    "mem_access_errors": test_errors();
    "mem_reassign": test_reassign();
    "mem_device": test_device();
    "mem_global_reset": test_reset();
    "mem_part_write_error_credit": test_part_write_error_credit();
    "mem_part_write_timeout_credit": test_part_write_timeout_credit();
    default: handled = 0;
  endcase
endtask
