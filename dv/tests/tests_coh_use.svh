// Shared-extent use case

localparam int COH_USE_EXTENTS = 4;
localparam int COH_USE_FIRST_EXTENT = 1000;
localparam int COH_USE_FIRST_INDEX = 100;
localparam int COH_CACHE_TAG_FIRST = 128;
localparam int COH_CACHE_TAG_LAST = 247;

// Extents a host keeps its operations off while it leaves them, and its operations open on each
bit coh_use_paused[HOSTS][COH_USE_EXTENTS];
int coh_use_open[HOSTS][COH_USE_EXTENTS];
bit coh_use_running = 0;
int coh_use_leaves = 0;

// Each host maps shared extent k at its own index, so translation differs per host
function automatic int coh_use_index(int host, int k);
  return COH_USE_FIRST_INDEX + 8 * host + k;
endfunction

// Run the checker on recorded event sequences, each with one event corrupted
task automatic test_coh_check_selftest();
  /*verilator no_inline_task*/
  int failures;
  progress("coherence checker self-test");
  failures = coh_self_test();
  if (failures != 0) fail($sformatf("%0d checker self-test scenarios did not end as expected", failures));
endtask

// Cache of one host
function automatic jpm_tb_cache_pkg::jpm_tb_cache host_cache(int host);
  case (host)
    0: return g_host[0].u_host.cache;
    1: return g_host[1].u_host.cache;
    2: return g_host[2].u_host.cache;
    default: return g_host[3].u_host.cache;
  endcase
endfunction

// Random shared operations of one host through its cache
task automatic coh_use_host(int host, int count, int window, int hot, output int failed);
  /*verilator no_inline_task*/
  jpm_tb_cache_pkg::jpm_tb_cache cache = host_cache(host);
  int open_ids[$];
  int open_extents[$];
  int posted = 0;
  longint last_done = cycle;
  failed = 0;
  while (posted < count || open_ids.size() != 0) begin
    if (cycle - last_done > 50000) begin
      fail($sformatf("host %0d: %0d shared operations made no progress for 50,000 cycles", host, open_ids.size()));
      failed += open_ids.size();
      return;
    end

    // Collect finished operations
    for (int k = open_ids.size() - 1; k >= 0; k--) begin
      if (!cache.op_done(open_ids[k])) continue;
      last_done = cycle;
      if (cache.op_status(open_ids[k]) != TB_ST_OK) begin
        failed++;
        fail($sformatf("host %0d shared operation %0d ended with status %0d", host, open_ids[k],
                       cache.op_status(open_ids[k])));
      end
      cache.forget(open_ids[k]);
      coh_use_open[host][open_extents[k]]--;
      open_ids.delete(k);
      open_extents.delete(k);
    end

    // Post the next one while the window has room
    if (posted < count && open_ids.size() < window) begin
      int k = coh_use_pick_extent(host);
      int offset = ($urandom_range(99) < hot) ? $urandom_range(3) : $urandom_range(LINES_PER_EXTENT - 1);
      bit [39:0] line = model.host_line(coh_use_index(host, k), offset);
      line_data_t data;
      bit [63:0] mask = '1;
      int pick = $urandom_range(99);
      for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom();
      if (pick < 35) begin
        open_ids.push_back(cache.post_load(line));
      end else if (pick < 60) begin
        if ($urandom_range(99) < 40) mask = {$urandom(), $urandom()};
        open_ids.push_back(cache.post_store(line, data, mask));
      end else if (pick < 70) begin
        open_ids.push_back(cache.post_write(line, data, '1));
      end else if (pick < 80) begin
        mask = {$urandom(), $urandom()};
        if (mask == '1 || mask == '0) mask = 64'h0F0F_0000_00FF_0001;
        open_ids.push_back(cache.post_write(line, data, mask));
      end else begin
        open_ids.push_back(cache.post_evict(line));
      end
      open_extents.push_back(k);
      coh_use_open[host][k]++;
      posted++;
      if (posted % 200 == 0) progress($sformatf("host %0d posted %0d shared operations", host, posted));
    end
    @(posedge clk);
  end
endtask

// A random extent that the host is not leaving
function automatic int coh_use_pick_extent(int host);
  int k = $urandom_range(COH_USE_EXTENTS - 1);
  for (int step = 0; step < COH_USE_EXTENTS && coh_use_paused[host][k]; step++) k = (k + 1) % COH_USE_EXTENTS;
  return k;
endfunction

// UNMAP of a member, then wait for its leave to end and check the members. The last member's extent is then
// zero-filled and must reach CLEAN.
task automatic leave_shared(int host, int index, longint max_cycles, output bit ended);
  int device_extent = model.table_entry[host][index].device_extent;
  longint start;
  bit [31:0] value;
  bit leaving_seen = 0;
  ended = 0;
  unmap_extent(host, index);
  if (!model.share[device_extent].leaving[host]) return;
  start = cycle;
  do begin
    apb_write(REG_EXT_QUERY, 32'(device_extent));
    apb_read(reg_ext_member(host), value);
    if (value[MEMBER_BIT] && value[MEMBER_LEAVING_BIT]) leaving_seen = 1;
    if (value[MEMBER_BIT] && !value[MEMBER_LEAVING_BIT])
      fail($sformatf("host %0d: EXT_MEMBER%0d reads %h after the UNMAP, not LEAVING", host, host, value));
    if (cycle - start > max_cycles) begin
      fail($sformatf("host %0d: leave of extent %0d has not ended after %0d cycles", host, device_extent,
                     max_cycles));
      return;
    end
  end while (value[MEMBER_BIT]);
  progress($sformatf("host %0d left shared extent %0d after %0d cycles%s", host, device_extent, cycle - start,
                     leaving_seen ? "" : ", before a read saw it LEAVING"));
  model.end_leave(host, index);
  coh.leave_ended(host, device_extent);
  if (model.owner[device_extent].state == XS_ZEROING) begin
    wait_extent_state(device_extent, XS_CLEAN, 200000);
    model.extent_clean(device_extent);
  end
  check_members(device_extent);
  ended = 1;
endtask

// A member leaves shared extent k and is left out of it until the leave ends
task automatic coh_use_leave(int host, int k);
  jpm_tb_cache_pkg::jpm_tb_cache cache = host_cache(host);
  int index = coh_use_index(host, k);
  int device_extent = COH_USE_FIRST_EXTENT + k;
  longint start;
  bit ended;

  // Let the host's operations on the extent finish
  coh_use_paused[host][k] = 1;
  start = cycle;
  while (coh_use_open[host][k] != 0) begin
    if (cycle - start > 50000) begin
      fail($sformatf("host %0d: %0d operations on extent %0d still open after 50,000 cycles", host,
                     coh_use_open[host][k], device_extent));
      return;
    end
    @(posedge clk);
  end

  progress($sformatf("host %0d leaves shared extent %0d at index %0d", host, device_extent, index));
  leave_shared(host, index, 100000, ended);
  if (!ended) return;

  // The sweep has snooped every line out of the cache
  for (int offset = 0; offset < LINES_PER_EXTENT; offset++) begin
    if (cache.held(model.host_line(index, offset)))
      fail($sformatf("host %0d still holds line %0d of extent %0d after its leave", host, offset, device_extent));
  end
  cache.remove_member(index);
endtask

// The member joins again at the same index and goes on with its operations
task automatic coh_use_rejoin(int host, int k);
  jpm_tb_cache_pkg::jpm_tb_cache cache = host_cache(host);
  int index = coh_use_index(host, k);
  int device_extent = COH_USE_FIRST_EXTENT + k;
  map_shared(host, index, device_extent, 1);
  check_members(device_extent);
  cache.add_member(index);
  coh_use_paused[host][k] = 0;
  coh_use_leaves++;
  progress($sformatf("host %0d joined shared extent %0d again", host, device_extent));
endtask

// Now and then one member leaves one extent and joins it again while the caches work
task automatic coh_use_churn(int every);
  /*verilator no_inline_task*/
  while (coh_use_running) begin
    int host = $urandom_range(HOSTS - 1);
    int k = $urandom_range(COH_USE_EXTENTS - 1);
    int pause = $urandom_range(every / 2, every + every / 2);
    for (int n = 0; n < pause && coh_use_running; n++) @(posedge clk);
    if (!coh_use_running) break;
    coh_use_leave(host, k);
    if (model.share[COH_USE_FIRST_EXTENT + k].members[host]) coh_use_paused[host][k] = 0;
    else coh_use_rejoin(host, k);
  end
endtask

// Tell the checker that host 3 fail-stopped while it holds a hot line E, though its port runs on. The checker must
// then miss the poisoned writes of that line when another host takes it.
task automatic coh_use_plant_failure();
  /*verilator no_inline_task*/
  longint start = cycle;
  while (coh_use_running && cycle - start < 200000) begin
    repeat (100) @(posedge clk);
    foreach (coh.view[line]) begin
      if (coh.view[line].state[3] != HOLD_E || (line & (LINES_PER_EXTENT - 1)) >= 4) continue;
      progress($sformatf("planted a fail-stop of host 3, which holds device line %h E", line));
      coh.host_failed(3, cycle);
      coh_corrupted = 1;
      return;
    end
  end
endtask

// Pop every record of a queue. Link noise may retrain a port, and nothing else may raise a record here.
task automatic coh_use_records(int queue);
  bit [31:0] status;
  bit [31:0] rec0;
  bit [31:0] rec1;
  apb_read(reg_errq_status(queue), status);
  if (status[ERRQ_OVERFLOW_BIT]) fail($sformatf("error queue %0d overflowed", queue));
  for (int n = 0; n < int'(status[4:0]); n++) begin
    int code;
    apb_read(reg_errq_rec0(queue), rec0);
    apb_read(reg_errq_rec1(queue), rec1);
    code = int'(rec1[20:16]);
    progress($sformatf("error queue %0d: record code %0d tag %0d address %h", queue, code, rec1[15:8],
                       {rec1[7:0], rec0}));
    if (code != 12 && code != 13) fail($sformatf("error queue %0d holds a record of code %0d", queue, code));
  end
endtask

// Four hosts share four extents through their caches beside private traffic
task automatic test_coh_use();
  /*verilator no_inline_task*/
  int count = 1000;
  int private_count = 1000;
  int window = 16;
  int failed[HOSTS];
  bit [31:0] value;
  longint start;
  longint evictions;
  longint snoops_read[HOSTS];
  longint data_read[HOSTS];
  longint stale_read[HOSTS];
  bit small_filter = FILTER_SETS <= 8;
  check_e wanted = CK_KINDS;
  int churn_every = 0;
  void'($value$plusargs("count=%d", count));

  // Members leave and join again every so many cycles, which needs the leave of a member
  void'($value$plusargs("coh_use_leave=%d", churn_every));
  if (churn_every > 0) model.member_leave = 1;
  if ($value$plusargs("coh_corrupt=%s", coh_corrupt)) begin
    case (coh_corrupt)
      "data": wanted = CK_READ;
      "grant": wanted = CK_SWMR;
      "member": wanted = CK_MEMBER;
      "writeback": wanted = CK_WRITE;
      "poison": wanted = CK_POISON;
      default: fail($sformatf("no event corruption named %s", coh_corrupt));
    endcase
    coh.quiet = 1;
  end
  void'($value$plusargs("private_count=%d", private_count));
  progress($sformatf("shared-extent use case, filter of %0d sets and %0d ways per slice", FILTER_SETS,
                     FILTER_WAYS));

  bring_up(4'b1111);
  apb_read(REG_VERSION, value);
  if (value != VERSION_VALUE) fail($sformatf("VERSION reads %h, expected %h", value, VERSION_VALUE));
  apb_read(REG_COH_STATUS, value);
  if (value != 0) fail($sformatf("COH_STATUS reads %h after INIT_DONE, expected 0", value));

  // Shared extents, every host a read-write member
  for (int k = 0; k < COH_USE_EXTENTS; k++) begin
    for (int h = 0; h < HOSTS; h++) map_shared(h, coh_use_index(h, k), COH_USE_FIRST_EXTENT + k, 1);
    check_members(COH_USE_FIRST_EXTENT + k);
  end
  apb_read(REG_COH_STATUS, value);
  if (value[6:0] != 7'(COH_USE_EXTENTS))
    fail($sformatf("COH_STATUS.SHARED_ENTRIES reads %0d, expected %0d", value[6:0], COH_USE_EXTENTS));
  for (int h = 0; h < HOSTS; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = host_cache(h);
    cache.set_extent_log2(EXTENT_LOG2);
    for (int k = 0; k < COH_USE_EXTENTS; k++) cache.add_member(coh_use_index(h, k));
    cache.set_tags(COH_CACHE_TAG_FIRST, COH_CACHE_TAG_LAST);
    cache.own_load_pct = 20;
    cache.set_evictions(2);
    cache.set_answer_delay(0, 40);
    for (int t = COH_CACHE_TAG_FIRST; t <= COH_CACHE_TAG_LAST; t++) void'(model.take_chosen_tag(h, t));
  end

  // Private extents of every host, as in the released tests
  map_host_extents(4'b1111, 2);

  progress("BER 1e-6 with bursts up to 16 bits, memory backpressure");
  set_memory(80, 10);
  for (int h = 0; h < HOSTS; h++) host_set_ber(h, 1.0e-6, 16);

  // Private traffic runs in the background while the caches work
  for (int h = 0; h < HOSTS; h++) begin
    traffic_read_pct[h] = 50;
    traffic_part_pct[h] = 30;
    traffic_left[h] = private_count;
  end
  start = cycle;
  coh_use_running = 1;
  fork
    if (churn_every > 0) coh_use_churn(churn_every);
    if (wanted == CK_POISON) coh_use_plant_failure();
    begin
      fork
        coh_use_host(0, count, window, 30, failed[0]);
        coh_use_host(1, count, window, 30, failed[1]);
        coh_use_host(2, count, window, 30, failed[2]);
        coh_use_host(3, count, window, 30, failed[3]);
      join
      coh_use_running = 0;
    end
  join
  if (churn_every > 0) progress($sformatf("%0d leaves and joins of members during the run", coh_use_leaves));
  progress($sformatf("shared operations done in %0d cycles", cycle - start));

  // Write every dirty line back, then let the private traffic finish
  begin
    jpm_tb_cache_pkg::jpm_tb_cache cache0 = host_cache(0);
    jpm_tb_cache_pkg::jpm_tb_cache cache1 = host_cache(1);
    jpm_tb_cache_pkg::jpm_tb_cache cache2 = host_cache(2);
    jpm_tb_cache_pkg::jpm_tb_cache cache3 = host_cache(3);
    fork
      cache0.flush();
      cache1.flush();
      cache2.flush();
      cache3.flush();
    join
  end
  progress("caches flushed");
  for (int h = 0; h < HOSTS; h++) while (traffic_left[h] > 0) @(posedge clk);
  drain_and_check();
  for (int h = 0; h < HOSTS; h++) host_set_ber(h, 0.0, 1);
  repeat (500) @(posedge clk);
  coh.final_check();
  if (coh_lost_events != 0) fail($sformatf("%0d caches lost their lines to a new session", coh_lost_events));

  // Counters against what the checker saw
  apb_read(REG_COH_EVICTIONS, value);
  evictions = value;
  for (int h = 0; h < HOSTS; h++) begin
    apb_read(reg_coh_snoops(h), value);
    snoops_read[h] = value;
    apb_read(reg_coh_snoop_data(h), value);
    data_read[h] = value;
    apb_read(reg_coh_stale_wbs(h), value);
    stale_read[h] = value;
    $display("host %0d: %0d grants (%0d E), %0d snoops (COH_SNOOPS %0d), %0d snoop data (COH_SNOOP_DATA %0d), %0d stale WBs (COH_STALE_WBS %0d), %0d WBs, %0d uncached writes",
             h, coh.grants[h], coh.exclusive_grants[h], coh.snoops[h], snoops_read[h], coh.snoop_data[h],
             data_read[h], coh.stale_wbs[h], stale_read[h], coh.writebacks[h], coh.uncached_writes[h]);
    // A corrupted event may leave the checker's counts off, so they are compared only in a clean run
    if (wanted == CK_KINDS) begin
      if (snoops_read[h] != coh.snoops[h])
        fail($sformatf("host %0d: COH_SNOOPS reads %0d, the host took %0d BI_SNP", h, snoops_read[h], coh.snoops[h]));
      if (data_read[h] != coh.snoop_data[h])
        fail($sformatf("host %0d: COH_SNOOP_DATA reads %0d, the host sent %0d BI_RSP_DATA", h, data_read[h],
                       coh.snoop_data[h]));
      if (stale_read[h] != coh.stale_wbs[h])
        fail($sformatf("host %0d: COH_STALE_WBS reads %0d, %0d WBs crossed a snoop", h, stale_read[h],
                       coh.stale_wbs[h]));
    end
    if (failed[h] != 0) fail($sformatf("host %0d: %0d shared operations failed", h, failed[h]));
    apb_read(reg_coh_host_status(h), value);
    if (value[5:0] != 0 || value[17:16] != 0 || value[15:8] != 8'(jpm_tb_cache_pkg::TB_SNOOP_LIMIT))
      fail($sformatf("host %0d: COH_HOST_STATUS reads %h with nothing outstanding and a snoop limit of %0d", h, value,
                     jpm_tb_cache_pkg::TB_SNOOP_LIMIT));
  end
  for (int queue = 0; queue <= ERRQ_GLOBAL; queue++) coh_use_records(queue);

  // UNMAP of a member is refused, unless the block runs the leave, and the others stay as they were
  if (model.member_leave) coh_use_leave(0, 0);
  else unmap_extent(0, coh_use_index(0, 0));
  for (int k = 0; k < COH_USE_EXTENTS; k++) check_members(COH_USE_FIRST_EXTENT + k);
  $display("COH_EVICTIONS %0d", evictions);
  if (small_filter && evictions < 100)
    fail($sformatf("only %0d evictions with a filter of %0d sets", evictions, FILTER_SETS));
  if (!small_filter && evictions != 0)
    fail($sformatf("%0d evictions, though no set of the full filter fills", evictions));
  progress($sformatf("coherence: %s", coh.summary()));

  // A corrupted event must raise its check, and then the checker's count is no failure
  if (wanted != CK_KINDS) begin
    progress($sformatf("checker found %0d %s after the corrupted event, %0d errors in all", coh.found[wanted],
                       wanted.name(), coh.errors));
    if (!coh_corrupted) fail("the event to corrupt never came");
    else if (coh.found[wanted] == 0) fail($sformatf("the checker missed the corrupted event (%s)", wanted.name()));
    coh.errors = 0;
  end
endtask

task automatic run_coh_use_test(string name, output bit handled);
  handled = 1;
  case (name)
    "coh_use_selftest": test_coh_check_selftest();
    "coh_use": test_coh_use();
    default: handled = 0;
  endcase
endtask
