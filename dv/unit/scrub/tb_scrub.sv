// Scrub engine testbench

`timescale 1ns / 1ps

module tb_scrub
  import jpm_pkg::*;
#(
    parameter int EXTENT_LOG2 = 12,
    parameter int DEVICE_LOG2 = 23
);

  localparam int LINE_OFF_W = EXTENT_LOG2 - 6;
  localparam int EXT_LINES = 1 << LINE_OFF_W;
  localparam int FILL_LIMIT = 20_000 + 4 * EXT_LINES;
  localparam int WATCHDOG_CYCLES = 200_000 + 2 * FILL_LIMIT;
  localparam int INT_TRACKERS = SCRUB_TRK + COH_TRK;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg = '0;

  logic zero_valid = 1'b0;
  ext_idx_t zero_ext = '0;
  logic zero_ready;
  logic zero_done_valid;
  ext_idx_t zero_done_ext;
  ext_idx_t own_ext;
  owner_t own = '0;
  logic [NUM_AXI-1:0] scr_valid;
  scrub_req_t [NUM_AXI-1:0] scr_req;
  logic [NUM_AXI-1:0] scr_ready = '0;
  logic [NUM_AXI-1:0] scr_rsp_valid = '0;
  scrub_rsp_t [NUM_AXI-1:0] scr_rsp = '0;
  logic [NUM_AXI-1:0] wb_in_valid = '0;
  dline_t [NUM_AXI-1:0] wb_in_dline = '0;
  logic wb_valid;
  dline_t wb_dline;
  logic wb_ready = 1'b0;
  logic [INT_TRACKERS-1:0] int_busy = '0;
  dline_t [INT_TRACKERS-1:0] int_dline = '0;
  logic [31:0] patrol_count;
  logic [31:0] writeback_count;
  logic [31:0] drop_count;
  logic err_valid;
  err_rec_t err;

  // Owner states and what the testbench saw
  int owner_state[EXT_NUM];
  int zero_writes[dline_t];
  dline_t handed_q[$];
  int handed_cycle[$];
  dline_t patrol_q[$];
  int patrol_cycle_q[$];
  err_rec_t record_q[$];
  dline_t corrected_lines[$];
  dline_t show_line_q[$];
  int show_cycle_q[$];
  int release_cycle[SCRUB_TRK];
  bit ready_random = 1'b1;
  bit wb_ready_random = 1'b0;
  bit hold_wb = 1'b0;
  int tracker_show_delay = 2;
  int tracker_min_busy = 20;
  int first_zero_cycle = -1;
  int last_zero_cycle = -1;
  bit count_only = 1'b0;
  bit zero_seen[];
  int zero_lines = 0;
  int zero_repeats = 0;
  int zero_outside = 0;
  bit filling = 1'b0;
  int errors = 0;
  int cycle = 0;
  string test_name;

  jpm_scrub #(
      .EXTENT_LOG2(EXTENT_LOG2),
      .DEVICE_LOG2(DEVICE_LOG2)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_zero_valid     (zero_valid),
      .i_zero_ext       (zero_ext),
      .o_zero_ready     (zero_ready),
      .o_zero_done_valid(zero_done_valid),
      .o_zero_done_ext  (zero_done_ext),
      .o_own_ext        (own_ext),
      .i_own            (own),
      .o_scr_valid      (scr_valid),
      .o_scr_req        (scr_req),
      .i_scr_ready      (scr_ready),
      .i_scr_rsp_valid  (scr_rsp_valid),
      .i_scr_rsp        (scr_rsp),
      .i_wb_valid       (wb_in_valid),
      .i_wb_dline       (wb_in_dline),
      .o_wb_valid       (wb_valid),
      .o_wb_dline       (wb_dline),
      .i_wb_ready       (wb_ready),
      .i_int_busy       (int_busy),
      .i_int_dline      (int_dline),
      .o_patrol_count   (patrol_count),
      .o_writeback_count(writeback_count),
      .o_drop_count     (drop_count),
      .o_err_valid      (err_valid),
      .o_err            (err)
  );

  always #1 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic int line_ext(dline_t dline);
    return int'(dline >> LINE_OFF_W);
  endfunction

  // A full extent has too many lines for a map, so mark them in a bit array
  function automatic void count_zero(dline_t dline);
    int offset = int'(dline[LINE_OFF_W-1:0]);
    if (line_ext(dline) != int'(zero_ext)) zero_outside++;
    else if (zero_seen[offset]) zero_repeats++;
    else begin
      zero_seen[offset] = 1'b1;
      zero_lines++;
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      finish_test();
    end
  end

  // Owner table answers one cycle after the lookup, as jpm_dec does
  always @(posedge clk) begin
    own <= '{state: 3'(owner_state[own_ext]), host: '0, index: '0, rw: 1'b0};
  end

  // Memory managers: random ready, responses after a random delay
  for (genvar p = 0; p < NUM_AXI; p++) begin : g_mem
    scrub_req_t pending_q[$];
    int due_q[$];

    always @(negedge clk) begin
      scr_ready[p] <= !ready_random || $urandom_range(0, 3) != 0;
    end

    always @(posedge clk) begin
      if (rst_n && scr_valid[p] && scr_ready[p]) begin
        if (scr_req[p].dline[3:2] != 2'(p))
          fail($sformatf("line %0h sent to port %0d", scr_req[p].dline, p));
        if (scr_req[p].kind == SK_ZERO) begin
          if (first_zero_cycle < 0) first_zero_cycle = cycle;
          last_zero_cycle = cycle;
          if (count_only) count_zero(scr_req[p].dline);
          else if (zero_writes.exists(scr_req[p].dline)) zero_writes[scr_req[p].dline]++;
          else zero_writes[scr_req[p].dline] = 1;
        end else begin
          patrol_q.push_back(scr_req[p].dline);
          patrol_cycle_q.push_back(cycle);
          if (!(owner_state[line_ext(scr_req[p].dline)] inside {XS_OWNED, XS_CLEAN, XS_SHARED}))
            fail($sformatf(
                 "patrol read of extent %0d in state %0d",
                 line_ext(
                     scr_req[p].dline
                 ),
                 owner_state[line_ext(
                     scr_req[p].dline
                 )]
                 ));
        end
        pending_q.push_back(scr_req[p]);
        due_q.push_back(cycle + $urandom_range(3, 20));
      end
    end

    // The managers are reset with the block and drop what they hold
    always @(negedge clk) begin
      scr_rsp_valid[p] <= 1'b0;
      if (!rst_n) begin
        pending_q.delete();
        due_q.delete();
      end
      if (due_q.size() != 0 && due_q[0] <= cycle) begin
        scrub_req_t request;
        void'(due_q.pop_front());
        request = pending_q.pop_front();
        scr_rsp_valid[p]  <= 1'b1;
        scr_rsp[p].kind   <= request.kind;
        scr_rsp[p].dline  <= request.dline;
        scr_rsp[p].result <= EC_CLEAN;
        if (request.kind == SK_PATROL && request.dline[LINE_OFF_W-1:0] % 5 == 1) begin
          scr_rsp[p].result <= EC_CORRECTED;
          corrected_lines.push_back(request.dline);
        end
      end
    end
  end

  // Internal trackers: a hand-off shows after a delay and stays busy for a while
  // Take a write-back only with a free tracker, as jpm_trk does
  always @(negedge clk) begin
    wb_ready <= !hold_wb && (!wb_ready_random || $urandom_range(0, 2) != 0) &&
        $countones(int_busy[SCRUB_TRK-1:0]) + show_cycle_q.size() < SCRUB_TRK - 2;
  end

  always @(posedge clk) begin
    if (rst_n && wb_valid && wb_ready) begin
      handed_q.push_back(wb_dline);
      handed_cycle.push_back(cycle);
      show_line_q.push_back(wb_dline);
      show_cycle_q.push_back(cycle + tracker_show_delay);
    end
    if (rst_n && err_valid) record_q.push_back(err);
  end

  always @(negedge clk) begin
    for (int slot = 0; slot < SCRUB_TRK - 1; slot++) begin
      if (int_busy[slot] && release_cycle[slot] <= cycle) int_busy[slot] = 1'b0;
    end
    while (show_cycle_q.size() != 0 && show_cycle_q[0] <= cycle) begin
      int slot;
      slot = -1;
      for (int index = 0; index < SCRUB_TRK - 1; index++) begin
        if (!int_busy[index] && slot < 0) slot = index;
      end
      if (slot < 0) begin
        fail("testbench out of internal trackers");
        break;
      end
      void'(show_cycle_q.pop_front());
      int_busy[slot] = 1'b1;
      int_dline[slot] = show_line_q.pop_front();
      release_cycle[slot] = cycle + $urandom_range(tracker_min_busy, tracker_min_busy + 40);
    end
  end

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
      $error("test failed");
    end
    $finish;
  endtask

  // Zero-fill one extent and check every line was written exactly once
  task automatic zero_fill(int extent, output int cycles);
    int start;
    int lines;
    zero_writes.delete();
    start = cycle;
    @(negedge clk);
    zero_valid <= 1'b1;
    zero_ext   <= ext_idx_t'(extent);
    forever begin
      @(posedge clk);
      if (zero_ready) break;
    end
    @(negedge clk);
    zero_valid <= 1'b0;
    forever begin
      @(posedge clk);
      if (zero_done_valid) break;
      if (cycle - start > FILL_LIMIT) begin
        fail("zero-fill never finished");
        break;
      end
    end
    cycles = cycle - start;
    if (int'(zero_done_ext) != extent)
      fail($sformatf("done for extent %0d, not %0d", zero_done_ext, extent));
    if (count_only) return;
    lines = 0;
    foreach (zero_writes[line]) begin
      if (line_ext(line) != extent) fail($sformatf("zero write of line %0h outside extent", line));
      if (zero_writes[line] != 1)
        fail($sformatf("line %0h written %0d times", line, zero_writes[line]));
      lines++;
    end
    if (lines != EXT_LINES) fail($sformatf("%0d lines zeroed of %0d", lines, EXT_LINES));
  endtask

  // Send write-back requests, up to one per manager per cycle
  task automatic send_writebacks(dline_t lines[$]);
    while (lines.size() != 0) begin
      @(negedge clk);
      for (int port = 0; port < NUM_AXI; port++) begin
        wb_in_valid[port] <= 1'b0;
        if (lines.size() != 0 && $urandom_range(0, 3) != 0) begin
          wb_in_valid[port] <= 1'b1;
          wb_in_dline[port] <= lines.pop_front();
        end
      end
    end
    @(negedge clk);
    wb_in_valid <= '0;
  endtask

  function automatic dline_t line_of(int extent, int offset);
    return (dline_t'(extent) << LINE_OFF_W) | dline_t'(offset);
  endfunction

  // Tests
  task automatic test_zero();
    int cycles;
    foreach (owner_state[extent]) owner_state[extent] = XS_OWNED;
    $display("zero-fill of three extents");
    zero_fill(5, cycles);
    ready_random = 1'b0;
    zero_fill(2047, cycles);
    $display("MEASURE zero_fill_cycles_no_backpressure %0d cycles target %0d", cycles,
             EXT_LINES / NUM_AXI + 30);
    if (cycles > EXT_LINES / NUM_AXI + 30) fail("zero-fill does not use every port each cycle");
    ready_random = 1'b1;
    zero_fill(0, cycles);
  endtask

  // One extent at the full size, against memory that is always ready
  task automatic test_zero_full();
    int cycles;
    int extent = EXT_NUM - 1;
    real rate;
    foreach (owner_state[number]) owner_state[number] = XS_OWNED;
    owner_state[extent] = XS_ZEROING;
    ready_random = 1'b0;
    count_only = 1'b1;
    zero_seen = new[EXT_LINES];
    $display("zero-fill of extent %0d, %0d lines of %0d bytes", extent, EXT_LINES, 64);
    filling = 1'b1;
    fork
      begin
        zero_fill(extent, cycles);
        filling = 1'b0;
      end
      while (filling) begin
        @(posedge clk);
        if (cycle % 65536 == 0) $display("[%0d] %0d lines zeroed", cycle, zero_lines);
      end
    join
    rate = real'(zero_lines) / real'(last_zero_cycle - first_zero_cycle + 1);
    $display("zero-fill took %0d cycles from the command to done, writes from cycle %0d to %0d", cycles,
             first_zero_cycle, last_zero_cycle);
    $display("MEASURE zero_fill_full_cycles %0d cycles target none stated", cycles);
    $display("MEASURE zero_fill_full_lines %0d lines target %0d", zero_lines, EXT_LINES);
    $display("MEASURE zero_fill_full_rate %0.3f lines per cycle target none stated, at most %0d", rate, NUM_AXI);
    if (zero_lines != EXT_LINES) fail($sformatf("%0d lines zeroed of %0d", zero_lines, EXT_LINES));
    if (zero_repeats != 0) fail($sformatf("%0d lines zeroed more than once", zero_repeats));
    if (zero_outside != 0) fail($sformatf("%0d zero writes outside the extent", zero_outside));
  endtask

  task automatic test_merge();
    dline_t lines[$];
    dline_t unique_lines[$];
    int seen[dline_t];
    foreach (owner_state[extent]) owner_state[extent] = XS_OWNED;
    $display("repeated lines merge while they wait");
    hold_wb = 1'b1;
    for (int number = 0; number < 10; number++) unique_lines.push_back(line_of(number * 3, number));
    repeat (4) foreach (unique_lines[number]) lines.push_back(unique_lines[number]);
    lines.shuffle();
    // The same line from several managers in one cycle
    @(negedge clk);
    for (int port = 0; port < NUM_AXI; port++) begin
      wb_in_valid[port] <= 1'b1;
      wb_in_dline[port] <= unique_lines[0];
    end
    send_writebacks(lines);
    repeat (10) @(negedge clk);
    hold_wb = 1'b0;
    wb_ready_random = 1'b1;
    repeat (200) @(negedge clk);
    foreach (handed_q[number]) begin
      if (seen.exists(handed_q[number]))
        fail($sformatf("line %0h written back twice", handed_q[number]));
      seen[handed_q[number]] = 1;
    end
    if (seen.size() != unique_lines.size())
      fail($sformatf("%0d lines written back, %0d expected", seen.size(), unique_lines.size()));
    if (drop_count != 0) fail("drops without a full queue");
    if (writeback_count != handed_q.size()) fail("write-back count wrong");
  endtask

  // Send one line from one manager for one cycle
  task automatic send_one_writeback(int port, dline_t line);
    @(negedge clk);
    wb_in_valid[port] <= 1'b1;
    wb_in_dline[port] <= line;
    @(negedge clk);
    wb_in_valid[port] <= 1'b0;
  endtask

  task automatic test_held_merge();
    dline_t lines[2];
    int seen[dline_t];
    foreach (owner_state[extent]) owner_state[extent] = XS_OWNED;
    $display("lines sent again after they left the queue, before a tracker takes them");
    lines[0] = line_of(4, 1);
    lines[1] = line_of(9, 2);
    hold_wb = 1'b1;

    // Let each line leave the queue and wait for a tracker
    foreach (lines[number]) begin
      send_one_writeback(0, lines[number]);
      repeat (20) @(negedge clk);
    end

    // Send both again from every manager, one at a time
    for (int port = 0; port < NUM_AXI; port++) begin
      foreach (lines[number]) send_one_writeback(port, lines[number]);
    end
    repeat (10) @(negedge clk);
    hold_wb = 1'b0;
    repeat (200) @(negedge clk);
    foreach (handed_q[number]) begin
      if (seen.exists(handed_q[number])) fail($sformatf("line %0h written back twice", handed_q[number]));
      seen[handed_q[number]] = 1;
    end
    if (seen.size() != 2) fail($sformatf("%0d lines written back, 2 expected", seen.size()));
    if (drop_count != 0) fail("drops without a full queue");
    if (writeback_count != handed_q.size()) fail("write-back count wrong");
  endtask

  task automatic test_full();
    dline_t lines[$];
    int sent;
    int seen[dline_t];
    foreach (owner_state[extent]) owner_state[extent] = XS_CLEAN;
    $display("distinct lines beyond the queue depth are dropped and counted");
    hold_wb = 1'b1;
    for (int number = 0; number < 40; number++) lines.push_back(line_of(number, 7));
    sent = lines.size();
    send_writebacks(lines);
    repeat (10) @(negedge clk);
    hold_wb = 1'b0;
    repeat (300) @(negedge clk);
    foreach (handed_q[number]) seen[handed_q[number]] = 1;
    $display("MEASURE writeback_queue_held %0d lines target 16", handed_q.size());
    if (handed_q.size() < 16) fail("queue held fewer than 16 lines");
    if (seen.size() != handed_q.size()) fail("a line was written back twice");
    if (int'(drop_count) != sent - handed_q.size())
      fail($sformatf("%0d drops counted, %0d lost", drop_count, sent - handed_q.size()));
    if (record_q.size() == 0) fail("no drop record");
    foreach (record_q[number]) begin
      if (record_q[number].code != ER_SCRUB_DROP || seen.exists(dline_t'(record_q[number].addr)))
        fail($sformatf("bad drop record %p", record_q[number]));
    end
    if (writeback_count != handed_q.size()) fail("write-back count wrong");
  endtask

  task automatic test_order();
    dline_t lines[$];
    int change_cycle;
    int cycles;
    int busy_until;
    int handed_before;
    foreach (owner_state[extent]) owner_state[extent] = XS_OWNED;
    $display("write-backs of an extent that is being unmapped are dropped");
    hold_wb = 1'b1;
    lines   = '{line_of(100, 1), line_of(101, 2)};
    for (int offset = 0; offset < 8; offset++) lines.push_back(line_of(200, offset));
    send_writebacks(lines);
    repeat (5) @(negedge clk);
    owner_state[200] = XS_DRAINING;
    change_cycle = cycle;
    hold_wb = 1'b0;
    wb_ready_random = 1'b1;
    repeat (100) @(negedge clk);
    handed_before = 0;
    foreach (handed_q[number]) begin
      if (line_ext(handed_q[number]) == 200) begin
        if (handed_cycle[number] > change_cycle + 2) fail("write-back passed after the unmap");
        handed_before++;
      end
    end
    if (int'(drop_count) != 8 - handed_before)
      fail($sformatf("%0d drops for %0d stopped lines", drop_count, 8 - handed_before));
    if (handed_q.size() - handed_before != 2) fail("write-backs of other extents lost");

    $display("zero-fill waits for an internal tracker on the extent");
    @(negedge clk);
    int_busy[15] = 1'b1;
    int_dline[15] = line_of(300, 9);
    busy_until = cycle + 150;
    fork
      begin
        repeat (150) @(negedge clk);
        int_busy[15] = 1'b0;
      end
      begin
        owner_state[300] = XS_ZEROING;
        first_zero_cycle = -1;
        zero_fill(300, cycles);
      end
    join
    if (first_zero_cycle < busy_until) fail("zero-fill started under a busy tracker");

    $display("zero-fill waits for a write-back that trackers do not show yet");
    tracker_show_delay = 6;
    hold_wb = 1'b0;
    wb_ready_random = 1'b0;
    handed_q.delete();
    handed_cycle.delete();
    owner_state[400] = XS_OWNED;
    lines = '{line_of(400, 3)};
    send_writebacks(lines);
    while (handed_q.size() == 0) @(negedge clk);
    // The extent is unmapped and handed to zero-fill right after the hand-off
    owner_state[400] = XS_ZEROING;
    first_zero_cycle = -1;
    zero_fill(400, cycles);
    if (first_zero_cycle <= handed_cycle[0] + tracker_show_delay + 20)
      fail("zero-fill started while a handed write-back could still write");
  endtask

  task automatic test_patrol();
    int last_ext;
    int last_off;
    int eligible;
    foreach (owner_state[extent]) begin
      owner_state[extent] = extent % 4 == 0 ? XS_OWNED : (extent % 4 == 3 ? XS_CLEAN :
                                                         (extent % 4 == 1 ? XS_DIRTY : XS_DRAINING));
    end
    $display("patrol walks OWNED and CLEAN extents at the interval");
    wb_ready_random = 1'b1;
    cfg.scrub_interval = 16'd20;
    cfg.scrub_enable = 1'b1;
    repeat (4000) @(negedge clk);
    cfg.scrub_enable = 1'b0;
    repeat (100) @(negedge clk);
    $display("MEASURE patrol_reads %0d reads target %0d", patrol_q.size(), 4000 / 20);
    if (patrol_q.size() < 4000 / 25 || patrol_q.size() > 4000 / 20 + 1) fail("patrol rate wrong");
    if (patrol_count != patrol_q.size()) fail("patrol count wrong");
    last_ext = 0;
    last_off = -1;
    foreach (patrol_q[number]) begin
      int extent;
      int offset;
      extent = line_ext(patrol_q[number]);
      offset = int'(patrol_q[number][LINE_OFF_W-1:0]);
      if (!(extent == last_ext && offset == last_off + 1) && !(extent > last_ext && offset == 0 &&
                                                                last_off == EXT_LINES - 1))
        fail($sformatf("patrol jumped from %0d/%0d to %0d/%0d", last_ext, last_off, extent, offset
             ));
      last_ext = extent;
      last_off = offset;
    end
    eligible = 0;
    foreach (corrected_lines[number]) begin
      bit found;
      found = 1'b0;
      foreach (handed_q[index]) if (handed_q[index] == corrected_lines[number]) found = 1'b1;
      if (!found) fail($sformatf("corrected line %0h not written back", corrected_lines[number]));
      eligible++;
    end
    if (eligible == 0) fail("no corrected patrol read");
    if (writeback_count != handed_q.size()) fail("write-back count wrong");
  endtask

  // Shared extents are patrolled and written back like owned ones, and a zero-fill waits
  // for the eviction and sweep trackers as for the scrub trackers
  task automatic test_shared();
    dline_t lines[$];
    int kept;
    int shared_patrols;
    int cycles;
    int busy_until;
    int drops_before;
    int probe[4] = '{SCRUB_TRK, SCRUB_TRK + EVICT_TRK - 1, SCRUB_TRK + EVICT_TRK, INT_TRACKERS - 1};
    foreach (owner_state[extent]) begin
      owner_state[extent] = extent % 3 == 0 ? XS_SHARED : (extent % 3 == 1 ? XS_DIRTY : XS_OWNED);
    end
    $display("patrol walks SHARED extents and skips DIRTY ones");
    wb_ready_random = 1'b1;
    cfg.scrub_interval = 16'd20;
    cfg.scrub_enable = 1'b1;
    repeat (3000) @(negedge clk);
    cfg.scrub_enable = 1'b0;
    repeat (100) @(negedge clk);
    shared_patrols = 0;
    foreach (patrol_q[number]) begin
      if (owner_state[line_ext(patrol_q[number])] == XS_SHARED) shared_patrols++;
    end
    $display("%0d patrol reads, %0d of them on SHARED extents", patrol_q.size(), shared_patrols);
    if (shared_patrols == 0) fail("no patrol read of a SHARED extent");
    foreach (corrected_lines[number]) begin
      bit found;
      found = 1'b0;
      foreach (handed_q[index]) if (handed_q[index] == corrected_lines[number]) found = 1'b1;
      if (!found) fail($sformatf("corrected line %0h not written back", corrected_lines[number]));
    end

    $display("write-backs of SHARED extents are kept, those of DIRTY ones dropped");
    handed_q.delete();
    handed_cycle.delete();
    drops_before = int'(drop_count);
    for (int offset = 0; offset < 6; offset++) lines.push_back(line_of(300, offset));
    for (int offset = 0; offset < 4; offset++) lines.push_back(line_of(301, offset));
    send_writebacks(lines);
    repeat (200) @(negedge clk);
    kept = 0;
    foreach (handed_q[number]) begin
      if (line_ext(handed_q[number]) == 300) kept++;
      else fail($sformatf("write-back of line %0h in state %0d passed", handed_q[number],
                          owner_state[line_ext(handed_q[number])]));
    end
    if (kept != 6) fail($sformatf("%0d of 6 write-backs of the SHARED extent kept", kept));
    if (int'(drop_count) - drops_before != 4) fail("write-backs of the DIRTY extent not dropped");

    // First and last eviction tracker, first and last sweep tracker
    foreach (probe[number]) begin
      automatic int tracker = probe[number];
      $display("zero-fill waits for internal tracker %0d on the extent", tracker);
      @(negedge clk);
      int_busy[tracker] = 1'b1;
      int_dline[tracker] = line_of(303, tracker);
      busy_until = cycle + 120;
      fork
        begin
          repeat (120) @(negedge clk);
          int_busy[tracker] = 1'b0;
        end
        begin
          owner_state[303] = XS_ZEROING;
          first_zero_cycle = -1;
          zero_fill(303, cycles);
        end
      join
      if (first_zero_cycle < busy_until) fail("zero-fill started under a busy tracker");
    end
  endtask

  // Reset in the middle of a zero-fill and of write-backs
  task automatic test_reset();
    dline_t lines[$];
    int cycles;
    foreach (owner_state[extent]) owner_state[extent] = XS_OWNED;
    hold_wb = 1'b1;
    for (int number = 0; number < 6; number++) lines.push_back(line_of(number, number));
    send_writebacks(lines);
    @(negedge clk);
    zero_valid <= 1'b1;
    zero_ext   <= 11'd9;
    @(negedge clk);
    zero_valid <= 1'b0;
    repeat (6) @(negedge clk);
    $display("reset in mid-operation");
    rst_n = 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (scr_valid != '0 || wb_valid || zero_done_valid || zero_ready)
        fail("handshake active in reset");
    end
    @(negedge clk);
    rst_n   = 1'b1;
    hold_wb = 1'b0;
    handed_q.delete();
    @(posedge clk);
    if (!zero_ready) fail("zero-fill not ready in the first cycle after reset");
    repeat (50) @(negedge clk);
    if (handed_q.size() != 0) fail("a write-back survived the reset");
    $display("zero-fill after the reset");
    zero_fill(9, cycles);
  endtask

  // Write-back rate when corrected reads arrive faster than the guaranteed rate
  task automatic test_rate();
    dline_t lines[$];
    int start;
    real rate;
    foreach (owner_state[extent]) owner_state[extent] = XS_OWNED;
    tracker_min_busy = 4;
    for (int number = 0; number < 600; number++) lines.push_back(line_of(number, number % 64));
    start = cycle;
    send_writebacks(lines);
    repeat (40) @(negedge clk);
    rate = real'(handed_q.size()) / real'(handed_cycle[handed_cycle.size()-1] - start + 1);
    $display("MEASURE writeback_rate %0.3f per cycle target 0.15", rate);
    $display("%0d handed, %0d dropped", handed_q.size(), drop_count);
    if (rate < 0.15) fail("write-backs slower than the guaranteed rate");
    if (handed_q.size() + int'(drop_count) != 600) fail("write-backs lost without a count");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "zero";
    $display("tb_scrub: test %s", test_name);
    cfg.scrub_interval = 16'd1024;
    foreach (owner_state[extent]) owner_state[extent] = XS_DIRTY;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    case (test_name)
      "zero":   test_zero();
      "zero_full": test_zero_full();
      "merge":  test_merge();
      "held_merge": test_held_merge();
      "full":   test_full();
      "order":  test_order();
      "patrol": test_patrol();
      "reset":  test_reset();
      "rate":   test_rate();
      "shared": test_shared();
      default:  fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
