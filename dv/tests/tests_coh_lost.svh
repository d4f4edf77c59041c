// Lost coherence tests

localparam int LOST_BIT = 8;
localparam int LOST_CLEARING_BIT = 9;
localparam int LOST_FILTER_W = 288;
localparam int LOST_WAIT = 20000;
localparam int LOST_ANSWER_DELAY = 500;
localparam int LOST_SWEEP_LINES = 40;
localparam int LOST_TRIGGER_OFFSET = 60;
localparam int LOST_SWEEP_BIT = 16;
localparam int LOST_TRAFFIC_GAP = 8;

// Lines of the first failed host. Each poison it gets is a global record, and the queue of 16 must keep code 20
localparam int LOST_FAILED_LINES = 8;

// The host agents sit in a generate loop, so each access names its instance
`define JPM_LOST_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_LOST_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

// Slice and set of a line of a slot
function automatic int lost_slice(int slot, int offset);
  return int'((coh_device_line(slot, offset) >> 2) & 3);
endfunction

function automatic int lost_set(int slot, int offset);
  longint line = coh_device_line(slot, offset);
  return int'((((line >> 4) << 2) | (line & 3)) % FILTER_SETS);
endfunction

// Flip two bits of way 0 in the next read of one filter set, a double-bit error in that way. Bits 3 and 17 lie in
// way 0 whatever the tag width of the build.
task automatic lost_arm_flip(int slice, int set);
  logic [LOST_FILTER_W-1:0] pattern = '0;
  pattern[3] = 1'b1;
  pattern[17] = 1'b1;
  progress($sformatf("double-bit error armed on filter slice %0d set %0d", slice, set));
`ifdef JPM_NETLIST
  fail("a filter flip reaches into the RTL hierarchy and does not run on the netlist");
`else
  fork
    case (slice)
      0: u_dut.u_coh.g_slice[0].u_slice.u_ram.flip_next_read(pattern, set);
      1: u_dut.u_coh.g_slice[1].u_slice.u_ram.flip_next_read(pattern, set);
      2: u_dut.u_coh.g_slice[2].u_slice.u_ram.flip_next_read(pattern, set);
      default: u_dut.u_coh.g_slice[3].u_slice.u_ram.flip_next_read(pattern, set);
    endcase
  join_none
`endif
  @(posedge clk);
endtask

// Wait for COH_STATUS.LOST to read a value, and give the cycle it did, or -1
task automatic lost_wait_status(bit value, longint max_cycles, string what, output longint seen);
  bit [31:0] status;
  bit [31:0] block_status;
  bit clearing = 0;
  bit init_low = 0;
  longint start = cycle;
  seen = -1;
  while (cycle - start <= max_cycles) begin
    apb_read(COH_REG_STATUS, status);
    clearing |= status[LOST_CLEARING_BIT];
    if (!value) begin
      apb_read(REG_STATUS, block_status);
      init_low |= (block_status & STATUS_INIT_DONE) == 0;
    end
    if (status[LOST_BIT] == value) begin
      seen = cycle;
      progress($sformatf("%s: COH_STATUS.LOST reads %0d after %0d cycles%s%s", what, value, cycle - start,
                         clearing ? ", CLEARING seen" : "", init_low ? ", INIT_DONE read 0 meanwhile" : ""));
      return;
    end
  end
  fail($sformatf("%s: COH_STATUS.LOST still reads %0d after %0d cycles", what, !value, max_cycles));
endtask

// Retrain counts of the hosts at the start, which the loss must leave unchanged
int lost_retrains[HOSTS];

function automatic int lost_retrain_count(int host);
  return `JPM_LOST_GET(host, retrains);
endfunction

// Hosts whose ports failed, whose queues hold their own records
bit [HOSTS-1:0] lost_failed_hosts;

// Code 20 of the set that lost coherence, and code 19 only for the listed lines, once each
bit [39:0] lost_error_address;
int lost_error_records;
longint lost_poison_allowed[$];
int lost_poison_records[longint];

// Bring up four hosts with private extents, share a slot among hosts 0 to 2, and start private traffic. A host
// that the test fail-stops is left out of the traffic, because its requests would never drain.
task automatic lost_start(output int slot, input bit [HOSTS-1:0] traffic = 4'b1111);
  lost_failed_hosts = '0;
  coh_bring_up(4'b1111);
  for (int h = 0; h < HOSTS; h++) lost_retrains[h] = lost_retrain_count(h);
  coh_private_all();
  coh_share(4'b0111, 4'b0000, slot);
  coh_clear_all_records();
  leave_snapshot();
  lost_error_records = 0;
  lost_poison_allowed.delete();
  lost_poison_records.delete();

  // Keep the private traffic light, so that the run stays short
  issue_gap = LOST_TRAFFIC_GAP;
  link_start_traffic(traffic, 1000000, 50, 30);
endtask

// Host 2 reads a line that nobody holds, with the error armed in its set, and must get ERROR
task automatic lost_trigger(int slot, output int slice, output int set);
  int id;
  slice = lost_slice(slot, LOST_TRIGGER_OFFSET);
  set = lost_set(slot, LOST_TRIGGER_OFFSET);
  lost_arm_flip(slice, set);
  id = coh_cache(2).post_load(coh_line(2, slot, LOST_TRIGGER_OFFSET));
  leave_expect_raw(2, id, TB_ST_ERROR, 0, '0, "host 2 read that finds the double-bit error");
endtask

// Pop the global queue and tally its records
task automatic lost_take_global(string what);
  int codes[$];
  bit [39:0] addrs[$];
  bit [31:0] status;
  apb_read(reg_errq_status(ERRQ_GLOBAL), status);
  if (status[31:16] != 0) fail($sformatf("%s: %0d global records dropped, so they cannot be checked", what,
                                         status[31:16]));
  coh_pop_records(ERRQ_GLOBAL, codes, addrs);
  foreach (codes[n]) begin
    longint line = longint'(addrs[n]);
    if (codes[n] == ER_FILTER_ECC && addrs[n] == lost_error_address) lost_error_records++;
    else if (codes[n] == ER_COH_POISON && line inside {lost_poison_allowed}) begin
      lost_poison_records[line] = lost_poison_records.exists(line) ? lost_poison_records[line] + 1 : 1;
      if (lost_poison_records[line] > 1) fail($sformatf("%s: code 19 for device line %h twice", what, line));
    end else fail($sformatf("%s: global record code %0d address %h", what, codes[n], addrs[n]));
  end
endtask

// LOST reads 1 and the global queue holds code 20 with the set and slice
task automatic lost_confirm(int slice, int set, string what);
  longint seen;
  lost_error_address = 40'((slice << 10) | set);
  lost_wait_status(1, LOST_WAIT, what, seen);
  if (seen < 0) return;
  coh.coherence_lost(seen);
  model.coh_lost = 1;
  lost_take_global(what);
  if (lost_error_records != 1)
    fail($sformatf("%s: %0d records of code 20 for slice %0d set %0d, expected 1", what, lost_error_records, slice,
                   set));
endtask

// With coherence lost, shared requests of members get ERROR, snoop nobody and write nothing, and MAP with SHARED
// is refused both for a member joining and for a new extent
task automatic lost_expect_refusals(int slot, string what);
  longint writes = coh.writes_checked;
  int hosts[4] = '{0, 2, 0, 2};
  int ids[4];
  int spare = COH_FIRST_DEV + COH_SLOTS - 1;
  progress($sformatf("%s: shared requests and MAP with SHARED while coherence is lost", what));
  coh_mark_counters();
  ids[0] = coh_cache(0).post_load(coh_line(0, slot, 40));
  ids[1] = coh_cache(2).post_store(coh_line(2, slot, 41), coh_data(2), coh_mask());
  ids[2] = coh_cache(0).post_write(coh_line(0, slot, 42), coh_data(0), '1);
  ids[3] = coh_cache(2).post_raw(TB_OP_WB, coh_line(2, slot, 43), coh_data(2), '1);
  foreach (ids[k])
    leave_expect_raw(hosts[k], ids[k], TB_ST_ERROR, 0, '0, $sformatf("%s: shared request %0d of host %0d", what, k,
                                                                     hosts[k]));
  coh_expect_snoops('{0, 0, 0, 0}, {what, ": shared requests after the loss"});
  if (coh.writes_checked != writes)
    fail($sformatf("%s: %0d writes of shared lines reached memory after the loss", what, coh.writes_checked - writes));
  coh_command(CMD_MAP, 1, 3, coh_index(3, slot), coh_slot_dev[slot], 1, 0, {what, ": MAP with SHARED of host 3"});
  coh_make_clean(spare);
  coh_command(CMD_MAP, 1, 3, coh_index(3, COH_SLOTS - 1), spare, 1, 0, {what, ": MAP with SHARED of a new extent"});
endtask

// Wait for a member's leave to end. The host then drops its lines, which the loss left it holding
task automatic lost_leave_end(int host, int slot, longint started, string what);
  bit member;
  bit leaving;
  forever begin
    leave_member_reg(host, slot, member, leaving);
    if (!member) break;
    if (cycle - started > LEAVE_WAIT) begin
      fail($sformatf("%s: leave of host %0d not ended after %0d cycles", what, host, LEAVE_WAIT));
      return;
    end
    repeat (8) @(posedge clk);
  end
  progress($sformatf("%s: host %0d left after %0d cycles", what, host, cycle - started));
  coh_cache(host).drop_all();
  coh.lines_dropped(host);
  model.end_leave(host, coh_index(host, slot));
  coh.leave_ended(host, coh_slot_dev[slot]);
  leave_forget_member(host, slot);
endtask

// The members leave one by one. LOST stays set until the last has left, and the filter is then cleared
task automatic lost_leave_all(int slot, string what);
  longint seen;
  bit [31:0] status;
  for (int h = HOSTS - 1; h >= 0; h--) begin
    bit accepted;
    longint started = cycle;
    if (!coh_slot_members[slot][h]) continue;
    coh_cache(h).drop_all();
    coh.lines_dropped(h);
    leave_unmap(h, slot, accepted);
    if (!accepted) return;
    lost_leave_end(h, slot, started, what);
    if (coh_slot_members[slot] == 0) break;
    apb_read(COH_REG_STATUS, status);
    if (!status[LOST_BIT]) fail($sformatf("%s: COH_STATUS.LOST reads 0 while members remain", what));
  end
  lost_wait_status(0, FILTER_SETS + 2000, {what, ", after the last leave"}, seen);
  if (seen < 0) return;

  // The filter clear must leave every port running
  for (int h = 0; h < HOSTS; h++) begin
    link_port_t port;
    link_read_port(h, port);
    if (port.state != LINK_STATE_ACTIVE || lost_retrain_count(h) != lost_retrains[h])
      fail($sformatf("%s: port %0d reads state %0d reason %0d after the filter was cleared, %0d retrains of its host",
                     what, h, port.state, port.reason, lost_retrain_count(h) - lost_retrains[h]));
  end
  model.coh_lost = 0;
  coh.coherence_back();
  wait_extent_state(coh_slot_dev[slot], XS_CLEAN, 200000);
  model.extent_clean(coh_slot_dev[slot]);
endtask

// A new shared extent works again: host 1 reads what host 0 stored, through a snoop of host 0
task automatic lost_back_to_work(string what);
  int slot;
  bit [511:0] data = coh_data(0);
  bit [1:0] status;
  progress($sformatf("%s: a new shared extent after the filter was cleared", what));
  coh_share(4'b0011, 4'b0000, slot);
  coh_mark_counters();
  coh_cache(0).store(coh_line(0, slot, 5), data, '1, status);
  if (status != TB_ST_OK) fail($sformatf("%s: host 0 store on the new extent got status %0d", what, status));
  coh_load_check(1, coh_line(1, slot, 5), data, {what, ": host 1 read on the new extent"});
  coh_expect_snoops('{1, 0, 0, 0}, {what, ": new extent"});
endtask

// Refusals, leaves, the cleared filter, then the private traffic and the checker's end
task automatic lost_finish(int slot, string what);
  int expected[CK_KINDS];
  lost_expect_refusals(slot, what);
  lost_leave_all(slot, what);
  lost_back_to_work(what);
  link_stop_traffic();
  drain_and_check();
  coh.final_check();
  foreach (expected[k]) expected[k] = 0;
  leave_accept_reports(expected, what);
  leave_check_poisons(0, lost_poison_allowed.size(), what);
  coh_expect_quiet_queues(4'b1111 & ~lost_failed_hosts, what);
  lost_take_global(what);
  if (lost_error_records != 1) fail($sformatf("%s: %0d records of code 20 in all, expected 1", what,
                                              lost_error_records));
  progress($sformatf("%s: coherence %s", what, coh.summary()));
endtask

// A snoop of an E holder waits for a class-C credit, which the host keeps, when the error comes. The snoop is
// then sent and answered and its data reaches the requester
task automatic test_coh_lost_credit();
  /*verilator no_inline_task*/
  int slot;
  int slice;
  int set;
  int own_id;
  bit [511:0] held = coh_data(1);
  bit [511:0] stored = coh_data(0);
  bit [63:0] mask = coh_mask();
  bit [1:0] status;
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);

  // Host 1 grants one class-C credit
  `JPM_LOST_DO(1, set_snoop_limit(1))
  lost_start(slot);

  // Line 0 E dirty and line 1 S at host 1
  cache1.store(coh_line(1, slot, 0), held, '1, status);
  if (status != TB_ST_OK) fail($sformatf("host 1 store of line 0 got status %0d", status));
  coh_load_check(1, coh_line(1, slot, 1), '0, "host 1 read of line 1");

  // Use up the credit, then queue the snoop of line 0 behind it
  progress("host 1 keeps the class-C credit of a snoop of line 1, then host 0 stores to line 0");
  `JPM_LOST_DO(1, hold_snoop_credits(1))
  cache0.store(coh_line(0, slot, 1), coh_data(0), '1, status);
  if (status != TB_ST_OK) fail($sformatf("host 0 store of line 1 got status %0d", status));
  own_id = cache0.post_store(coh_line(0, slot, 0), stored, mask);
  repeat (600) @(posedge clk);
  if (cache0.op_done(own_id) || coh_count_events(1, jpm_tb_cache_pkg::CE_SNOOP, coh_line(1, slot, 0)) != 0)
    fail("the snoop of line 0 did not wait for host 1's class-C credit");

  // Lose coherence while the snoop waits
  lost_trigger(slot, slice, set);
  lost_confirm(slice, set, "coh_lost_credit");
  if (cache0.op_done(own_id)) fail("host 0's store of line 0 ended while its snoop waited for a credit");

  // Release the credit: the snoop goes out and its data reaches host 0
  `JPM_LOST_DO(1, hold_snoop_credits(0))
  coh_wait_op(0, own_id, LOST_WAIT, "host 0 store of line 0 after the credit");
  if (cache0.op_status(own_id) != TB_ST_OK || cache0.op_data(own_id) != coh_merge(held, stored, mask))
    fail($sformatf("host 0 store of line 0 decided before the loss: status %0d, line %s", cache0.op_status(own_id),
                   cache0.op_data(own_id) == coh_merge(held, stored, mask) ? "right" : "wrong"));
  cache0.forget(own_id);
  if (coh_count_events(1, jpm_tb_cache_pkg::CE_SNOOP, coh_line(1, slot, 0)) != 1)
    fail("host 1 did not get exactly one snoop of line 0");
  lost_finish(slot, "coh_lost_credit");
endtask

// A snoop of an E holder is out and unanswered when the error comes. Its answer is still written
task automatic test_coh_lost_snoop();
  /*verilator no_inline_task*/
  int slot;
  int slice;
  int set;
  int own_id;
  int position;
  bit [511:0] held = coh_data(1);
  bit [511:0] stored = coh_data(0);
  bit [63:0] mask = coh_mask();
  bit [1:0] status;
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);

  lost_start(slot);
  cache1.store(coh_line(1, slot, 0), held, '1, status);
  if (status != TB_ST_OK) fail($sformatf("host 1 store of line 0 got status %0d", status));

  // Host 1 holds its answer while the error comes
  progress($sformatf("host 1 answers snoops after %0d cycles, host 0 stores to line 0", LOST_ANSWER_DELAY));
  cache1.set_answer_delay(LOST_ANSWER_DELAY, LOST_ANSWER_DELAY);
  own_id = cache0.post_store(coh_line(0, slot, 0), stored, mask);
  leave_wait_snoop(1, coh_line(1, slot, 0), -1, 5000, position);
  if (position < 0) fail("no BI_SNP of line 0 reached host 1");
  lost_trigger(slot, slice, set);
  lost_confirm(slice, set, "coh_lost_snoop");
  if (coh_count_events(1, jpm_tb_cache_pkg::CE_ANSWER, coh_line(1, slot, 0)) != 0)
    fail("host 1 answered before the error, so the case missed its window");

  // The answer decided before the loss is written and reaches host 0
  coh_wait_op(0, own_id, LOST_WAIT, "host 0 store of line 0 after the answer");
  if (cache0.op_status(own_id) != TB_ST_OK || cache0.op_data(own_id) != coh_merge(held, stored, mask))
    fail($sformatf("host 0 store of line 0 decided before the loss: status %0d, line %s", cache0.op_status(own_id),
                   cache0.op_data(own_id) == coh_merge(held, stored, mask) ? "right" : "wrong"));
  cache0.forget(own_id);
  cache1.set_answer_delay(0, 0);
  lost_finish(slot, "coh_lost_snoop");
endtask

// One set of two ways, both held E dirty by host 1. Host 0's miss evicts one, and the eviction tracker's snoop
// is out when the error comes. Host 0 gets ERROR at once, and the victim's snoop data is still written
task automatic test_coh_lost_evict();
  /*verilator no_inline_task*/
  int slot;
  int slice;
  int set;
  int load_id;
  int position = -1;
  int answer;
  int victim = -1;
  bit [1:0] status;
  longint evictions[COH_COUNTERS];
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);

  if (FILTER_SETS != 1 || FILTER_WAYS != 2) begin
    fail("coh_lost_evict needs a filter of one set of two ways a slice");
    return;
  end
  lost_start(slot);
  for (int k = 0; k < 2; k++) begin
    cache1.store(coh_line(1, slot, k), coh_data(1), '1, status);
    if (status != TB_ST_OK) fail($sformatf("host 1 store of line %0d got status %0d", k, status));
  end

  // Host 0 misses on line 2 of the same set, and host 1 holds its answer to the eviction snoop
  progress($sformatf("host 1 answers snoops after %0d cycles, host 0 reads line 2 of the full set",
                     LOST_ANSWER_DELAY));
  cache1.set_answer_delay(LOST_ANSWER_DELAY, LOST_ANSWER_DELAY);
  coh_mark_counters();
  load_id = cache0.post_load(coh_line(0, slot, 2));
  for (int waited = 0; waited < 5000 && position < 0; waited++) begin
    @(posedge clk);
    for (int k = 0; k < 2 && position < 0; k++) begin
      position = coh_find(1, jpm_tb_cache_pkg::CE_SNOOP, coh_line(1, slot, k), -1);
      if (position >= 0) victim = k;
    end
  end
  if (position < 0) begin
    fail("no eviction snoop reached host 1");
    return;
  end
  progress($sformatf("eviction snoop of line %0d is out", victim));

  // Lose coherence in another slice while the eviction snoop is out
  lost_trigger(slot, slice, set);
  lost_confirm(slice, set, "coh_lost_evict");
  for (int waited = 0; waited < LOST_ANSWER_DELAY && !cache0.op_done(load_id); waited++) @(posedge clk);
  answer = coh_find(1, jpm_tb_cache_pkg::CE_ANSWER, coh_line(1, slot, victim), coh_logged(1, position).serial);
  if (!cache0.op_done(load_id) || answer >= 0)
    fail($sformatf("host 0's read that waited for the eviction was not answered at once: %s in cycle %0d, %s",
                   cache0.op_done(load_id) ? "done" : "still waiting", cycle,
                   answer >= 0 ? $sformatf("host 1 answered the eviction snoop in cycle %0d",
                                           coh_logged(1, answer).cycle) : "host 1 not yet answered"));
  coh_wait_op(0, load_id, LOST_WAIT, "host 0 read that waited for the eviction");
  if (cache0.op_status(load_id) != TB_ST_ERROR)
    fail($sformatf("host 0 read that waited for the eviction got status %0d, expected ERROR",
                   cache0.op_status(load_id)));
  cache0.forget(load_id);

  // The answer comes and its data must reach memory, which the checker sees
  for (int waited = 0; waited < 2 * LOST_ANSWER_DELAY; waited++) begin
    if (coh_count_events(1, jpm_tb_cache_pkg::CE_ANSWER, coh_line(1, slot, victim)) != 0) break;
    @(posedge clk);
  end
  if (coh_count_events(1, jpm_tb_cache_pkg::CE_ANSWER, coh_line(1, slot, victim)) == 0)
    fail("host 1 never answered the eviction snoop");
  repeat (1000) @(posedge clk);
  coh_counter_deltas(evictions);
  if (evictions[COH_CTR_EVICT] != 1) fail($sformatf("%0d evictions, expected 1", evictions[COH_CTR_EVICT]));
  if (evictions[COH_CTR_SNOOPS+1] != 1)
    fail($sformatf("%0d snoops of host 1, expected the eviction's one", evictions[COH_CTR_SNOOPS+1]));
  cache1.set_answer_delay(0, 0);
  lost_finish(slot, "coh_lost_evict");
endtask

// Host 1 leaves while it holds 40 lines E dirty and answers slowly. The error comes once its sweep has sent the
// first snoops. Each snoop sent is answered and written, the sweep trackers still waiting retire, the leave ends,
// and the lines never snooped are dropped by the host. The 32 internal trackers cannot all have looked up before
// the error while their snoops wait for answers, so fewer than 40 snoops reach the host.
task automatic test_coh_lost_sweep();
  /*verilator no_inline_task*/
  int slot;
  int slice;
  int set;
  int ids[LOST_SWEEP_LINES];
  bit accepted;
  longint started;
  longint snoops_before;
  bit [31:0] status;
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);

  lost_start(slot);
  foreach (ids[k]) ids[k] = cache1.post_store(coh_line(1, slot, k), coh_data(1), coh_mask());
  foreach (ids[k]) begin
    coh_wait_op(1, ids[k], LOST_WAIT, $sformatf("host 1 store of line %0d", k));
    if (cache1.op_status(ids[k]) != TB_ST_OK) fail($sformatf("host 1 store of line %0d got status %0d", k,
                                                             cache1.op_status(ids[k])));
    cache1.forget(ids[k]);
  end

  // Host 1 leaves and answers slowly
  progress($sformatf("host 1 leaves holding %0d lines E dirty, answering after 400 to 500 cycles", LOST_SWEEP_LINES));
  cache1.set_answer_delay(400, 500);
  snoops_before = cache1.snoops;
  started = cycle;
  leave_unmap(1, slot, accepted);
  if (!accepted) return;
  while (cache1.snoops == snoops_before && cycle - started < 5000) @(posedge clk);
  if (cache1.snoops == snoops_before) begin
    fail("the leave sweep sent no snoop to host 1");
    return;
  end

  // Lose coherence while the sweep runs
  apb_read(coh_host_reg(1, COH_HOST_STATUS_REG), status);
  if (!status[LOST_SWEEP_BIT]) fail($sformatf("COH_HOST_STATUS of host 1 reads %h, SWEEP clear, before the error",
                                              status));
  lost_trigger(slot, slice, set);
  lost_confirm(slice, set, "coh_lost_sweep");

  // The leave ends once its snoops have ended
  lost_leave_end(1, slot, started, "coh_lost_sweep");
  progress($sformatf("host 1 took %0d of %0d snoops", cache1.snoops - snoops_before, LOST_SWEEP_LINES));
  if (cache1.snoops - snoops_before >= LOST_SWEEP_LINES)
    fail("every line of host 1 was snooped, so sweep trackers sent snoops after the loss");
  apb_read(coh_host_reg(1, COH_HOST_STATUS_REG), status);
  if (status[LOST_SWEEP_BIT] || status[5:0] != 0)
    fail($sformatf("COH_HOST_STATUS of host 1 reads %h after its leave", status));
  cache1.set_answer_delay(0, 0);
  lost_finish(slot, "coh_lost_sweep");
endtask

// A member's SWEEP bit must read 0 at every poll for a number of cycles
task automatic lost_expect_no_sweep(int host, int cycles, string what);
  bit [31:0] status;
  longint start = cycle;
  while (cycle - start < cycles) begin
    apb_read(coh_host_reg(host, COH_HOST_STATUS_REG), status);
    if (status[LOST_SWEEP_BIT]) begin
      fail($sformatf("%s: COH_HOST_STATUS of host %0d reads %h, SWEEP set, while coherence is lost", what, host,
                     status));
      return;
    end
  end
endtask

// Wait for a host's SWEEP bit to read 0, and give the cycles it took, or -1
task automatic lost_wait_sweep_end(int host, int max_cycles, string what, output longint cycles);
  bit [31:0] status;
  longint start = cycle;
  cycles = -1;
  do begin
    apb_read(coh_host_reg(host, COH_HOST_STATUS_REG), status);
    if (!status[LOST_SWEEP_BIT]) begin
      cycles = cycle - start;
      return;
    end
  end while (cycle - start <= max_cycles);
  fail($sformatf("%s: SWEEP of host %0d still set %0d cycles after the loss", what, host, max_cycles));
endtask

// Coherence is lost, then member host 1 fail-stops holding lines E dirty (review row S45). No sweep of it is
// queued, none of its lines is poisoned, and its restart is accepted by the usual rule
task automatic test_coh_lost_fail_stop();
  /*verilator no_inline_task*/
  int slot;
  int slice;
  int set;
  longint stop;
  bit [1:0] status;
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);

  lost_start(slot, 4'b1101);
  for (int k = 0; k < LEAVE_DIRTY; k++) begin
    cache1.store(coh_line(1, slot, k), coh_data(1), '1, status);
    if (status != TB_ST_OK) fail($sformatf("host 1 store of line %0d got status %0d", k, status));
  end
  lost_trigger(slot, slice, set);
  lost_confirm(slice, set, "coh_lost_fail_stop");

  // Fail-stop host 1 while coherence is lost
  leave_malformed(1, "coh_lost_fail_stop", stop);
  if (stop < 0) return;
  lost_failed_hosts[1] = 1;
  lost_expect_no_sweep(1, 1500, "coh_lost_fail_stop");
  link_expect_failed(1, LINK_REASON_MALFORMED);
  leave_recover(1, stop, "coh_lost_fail_stop");
  lost_retrains[1] = lost_retrain_count(1);
  lost_expect_no_sweep(1, 200, "coh_lost_fail_stop after the restart");
  lost_finish(slot, "coh_lost_fail_stop");
endtask

// Members 1 and 2 fail-stop one after the other, both holding lines E dirty, so the sweep of host 1 runs and
// that of host 2 waits. The running sweep's read finds the error (review row S45). The waiting sweep is dropped
// and poisons nothing, the running one ends, and both restarts are accepted
task automatic test_coh_lost_fail_queue();
  /*verilator no_inline_task*/
  int slot;
  int slice;
  int set;
  longint stops[HOSTS];
  longint cycles;
  bit [31:0] status;
  bit [1:0] line_status;
  longint started;

  lost_start(slot, 4'b1001);
  for (int k = 0; k < LOST_FAILED_LINES; k++) begin
    coh_cache(1).store(coh_line(1, slot, k), coh_data(1), '1, line_status);
    if (line_status != TB_ST_OK) fail($sformatf("host 1 store of line %0d got status %0d", k, line_status));
    lost_poison_allowed.push_back(coh_device_line(slot, k));
    spec_allow_poison(coh_device_line(slot, k));
  end
  for (int k = LOST_FAILED_LINES; k < LOST_FAILED_LINES + 4; k++) begin
    coh_cache(2).store(coh_line(2, slot, k), coh_data(2), '1, line_status);
    if (line_status != TB_ST_OK) fail($sformatf("host 2 store of line %0d got status %0d", k, line_status));
  end

  // Arm the error in the last set of slice 3, which only the sweep reads
  slice = 3;
  set = FILTER_SETS - 1;
  lost_error_address = 40'((slice << 10) | set);
  lost_arm_flip(slice, set);

  // Host 1 fails, then host 2 right behind it
  progress("hosts 1 and 2 send malformed flits one after the other");
  started = cycle;
  `JPM_LOST_DO(1, inject_malformed(0))
  link_reads(1, 8);
  repeat (30) @(posedge clk);
  `JPM_LOST_DO(2, inject_malformed(0))
  link_reads(2, 8);
  link_wait_stop(1, started, 20000, stops[1]);
  link_wait_stop(2, started, 20000, stops[2]);
  if (stops[1] < 0 || stops[2] < 0) return;
  lost_failed_hosts[2:1] = 2'b11;
  apb_read(COH_REG_STATUS, status);
  if (status[LOST_BIT]) begin
    fail("coherence was lost before both hosts had failed, so the case missed its window");
    return;
  end
  apb_read(coh_host_reg(2, COH_HOST_STATUS_REG), status);
  if (!status[LOST_SWEEP_BIT]) fail($sformatf("COH_HOST_STATUS of host 2 reads %h right after its fail-stop", status));
  for (int h = 1; h <= 2; h++) begin
    coh.host_failed(h, stops[h]);
    `JPM_LOST_DO(h, flush_requests())
    model.abandon_host(h);
  end

  // The running sweep finds the error
  lost_confirm(slice, set, "coh_lost_fail_queue");
  lost_wait_sweep_end(2, 500, "coh_lost_fail_queue, waiting sweep of host 2", cycles);
  progress($sformatf("SWEEP of host 2 read 0 %0d cycles after the loss was seen", cycles));
  lost_wait_sweep_end(1, LOST_WAIT, "coh_lost_fail_queue, running sweep of host 1", cycles);
  progress($sformatf("SWEEP of host 1 read 0 %0d cycles after the loss was seen", cycles));
  link_expect_failed(1, LINK_REASON_MALFORMED);
  link_expect_failed(2, LINK_REASON_MALFORMED);

  // Both restarts are accepted, and both hosts train again
  for (int h = 1; h <= 2; h++) begin
    longint refused_cycles;
    longint waited;
    link_wait_down(h, 2000);
    leave_restart_member(h, stops[h], "coh_lost_fail_queue", refused_cycles);
    if (refused_cycles < 0) return;
    link_wait_up(h, LINK_UP_CYCLES, waited);
    lost_retrains[h] = lost_retrain_count(h);
  end
  lost_take_global("coh_lost_fail_queue");
  progress($sformatf("%0d lines of host 1 written poisoned before the loss", lost_poison_records.size()));
  lost_finish(slot, "coh_lost_fail_queue");
endtask

task automatic run_coh_lost_test(string name, output bit handled);
  handled = 1;
  case (name)
    "coh_lost_credit": test_coh_lost_credit();
    "coh_lost_snoop": test_coh_lost_snoop();
    "coh_lost_evict": test_coh_lost_evict();
    "coh_lost_sweep": test_coh_lost_sweep();
    "coh_lost_fail_stop": test_coh_lost_fail_stop();
    "coh_lost_fail_queue": test_coh_lost_fail_queue();
    default: handled = 0;
  endcase
endtask

`undef JPM_LOST_DO
`undef JPM_LOST_GET
