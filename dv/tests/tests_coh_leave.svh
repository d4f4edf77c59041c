// Leave, rejoin and member crash tests

localparam int LEAVE_REASON_SNOOP_ID = 12;
localparam int LEAVE_REASON_SNOOP_DATA = 13;
localparam bit [11:0] LEAVE_HOST_SWEEP = 12'h000;
localparam int LEAVE_WAIT = 100000;
localparam int LEAVE_RESTART_WAIT = 20000;
localparam int LEAVE_DIRTY = 4;
localparam int LEAVE_TRAFFIC_GAP = 8;
localparam int LINK_STATE_DISABLED = 9;

// The host agents sit in a generate loop, so each access names its instance
`define JPM_LEAVE_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_LEAVE_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

// Expected checker reports, taken off the count once each is seen
int leave_found_before[CK_KINDS];

// Checker poison counts at the snapshot
longint leave_required_before;
longint leave_written_before;

// The test's own membership record of a slot
function automatic void leave_forget_member(int host, int slot);
  coh_cache(host).remove_member(coh_index(host, slot));
  coh_slot_members[slot][host] = 0;
endfunction

// A member's port reads FAILED: tell the checker, with the cycle it stopped transmitting
function automatic void leave_host_failed(int host, longint stop);
  coh.host_failed(host, stop);
endfunction

// Read EXT_MEMBERh of a slot's extent
task automatic leave_member_reg(int host, int slot, output bit member, output bit leaving);
  bit [31:0] value;
  apb_write(REG_EXT_QUERY, 32'(coh_slot_dev[slot]));
  apb_read(COH_REG_MEMBER0 + 12'(4 * host), value);
  member = value[MEMBER_BIT];
  leaving = value[MEMBER_LEAVING_BIT];
endtask

// UNMAP of a member, which must be accepted and leave the member LEAVING
task automatic leave_unmap(int host, int slot, output bit accepted);
  bit [31:0] status;
  bit member;
  bit leaving;
  longint start = cycle;
  model.begin_unmap(host, coh_index(host, slot));
  apb_write(REG_EXT_HOST, 32'(host));
  apb_write(REG_EXT_INDEX, 32'(coh_index(host, slot)));
  apb_write(REG_EXT_DEV, 32'(coh_slot_dev[slot]));
  apb_write(REG_EXT_CMD, 32'(CMD_UNMAP));
  do begin
    apb_read(REG_EXT_STATUS, status);
    if (cycle - start > LEAVE_WAIT) begin
      fail($sformatf("UNMAP of member host %0d of extent %0d still busy", host, coh_slot_dev[slot]));
      accepted = 0;
      model.end_unmap(host, coh_index(host, slot), 0);
      return;
    end
  end while (status & EXT_STATUS_BUSY);
  accepted = status[2:1] == 2'(EXT_RESULT_OK);
  model.end_unmap(host, coh_index(host, slot), accepted);
  if (!accepted) begin
    fail($sformatf("UNMAP of member host %0d of extent %0d: RESULT %0d, expected OK", host, coh_slot_dev[slot],
                   status[2:1]));
    return;
  end
  leave_member_reg(host, slot, member, leaving);
  if (member && !leaving) fail($sformatf("host %0d: EXT_MEMBER shows a member, not LEAVING, after its UNMAP", host));
endtask

// Wait for the leave to end, with LEAVING read 1 for as long as MEMBER is 1
task automatic leave_wait_end(int host, int slot, longint started, output longint cycles);
  bit member;
  bit leaving;
  cycles = -1;
  forever begin
    leave_member_reg(host, slot, member, leaving);
    if (!member) break;
    if (!leaving) begin
      fail($sformatf("host %0d: EXT_MEMBER reads MEMBER without LEAVING before the leave ended", host));
      return;
    end
    if (cycle - started > LEAVE_WAIT) begin
      fail($sformatf("host %0d: leave of extent %0d not ended after %0d cycles", host, coh_slot_dev[slot],
                     LEAVE_WAIT));
      return;
    end
    repeat (8) @(posedge clk);
  end
  if (leaving) fail($sformatf("host %0d: EXT_MEMBER reads LEAVING without MEMBER", host));
  cycles = cycle - started;
  model.end_leave(host, coh_index(host, slot));
  coh.leave_ended(host, coh_slot_dev[slot]);
  leave_forget_member(host, slot);
endtask

// Join a slot again as a read-write member
task automatic leave_rejoin(int host, int slot);
  map_shared(host, coh_index(host, slot), coh_slot_dev[slot], 1);
  coh_cache(host).add_member(coh_index(host, slot));
  coh_slot_members[slot][host] = 1;
endtask

task automatic leave_snapshot();
  coh_snapshot_checker(leave_found_before);
  leave_required_before = coh.poisons_required;
  leave_written_before = coh.poisons_written + coh.poisons_withdrawn;
endtask

// Poisoned writes that the checker required since the snapshot, and that came, at least and at most
task automatic leave_check_poisons(longint least, longint most, string what);
  longint required = coh.poisons_required - leave_required_before;
  longint written = coh.poisons_written + coh.poisons_withdrawn - leave_written_before;
  progress($sformatf("%s: %0d poisoned writes required by the checker, %0d written", what, required, written));
  if (required < least || required > most)
    fail($sformatf("%s: the checker required %0d poisoned writes, expected %0d to %0d", what, required, least, most));
  if (written != required)
    fail($sformatf("%s: %0d of %0d required poisoned writes came", what, written, required));
endtask

// Take off the checker reports that a case makes on purpose, and fail on any other
task automatic leave_accept_reports(int expected[CK_KINDS], string what);
  for (int k = 0; k < CK_KINDS; k++) begin
    check_e kind = check_e'(k);
    int seen = coh.found[k] - leave_found_before[k];
    if (seen != expected[k]) begin
      fail($sformatf("%s: %0d new %s reports of the checker, expected %0d", what, seen, kind.name(), expected[k]));
      continue;
    end
    coh.errors -= expected[k];
  end
endtask

// Wait for a line's BI_SNP in a host's log
task automatic leave_wait_snoop(int host, bit [39:0] line, longint after_serial, int max_cycles, output int position);
  int waited = 0;
  position = coh_find(host, jpm_tb_cache_pkg::CE_SNOOP, line, after_serial);
  while (position < 0 && waited < max_cycles) begin
    @(posedge clk);
    waited++;
    position = coh_find(host, jpm_tb_cache_pkg::CE_SNOOP, line, after_serial);
  end
endtask

// Wait for a raw operation and check its status, and its data when OK
task automatic leave_expect_raw(int host, int id, bit [1:0] status, bit check_data, bit [511:0] data, string what);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  coh_wait_op(host, id, 40000, what);
  if (!cache.op_done(id)) return;
  if (cache.op_status(id) != status)
    fail($sformatf("%s: status %0d, expected %0d", what, cache.op_status(id), status));
  else if (check_data && status == TB_ST_OK && cache.op_data(id) != data)
    fail($sformatf("%s: data\n  seen     %h\n  expected %h", what, cache.op_data(id), data));
  cache.forget(id);
endtask

// Fail-stop a host with a malformed flit and measure it from the flit's last beat at the receive pins
task automatic leave_malformed(int host, string what, output longint stop);
  longint started = cycle;
  longint offending;
  `JPM_LEAVE_DO(host, inject_malformed(0))
  link_reads(host, 8);
  link_wait_stop(host, started, 20000, stop);
  if (stop < 0) return;
  offending = `JPM_LEAVE_GET(host, bad_flit_pin);
  if (offending < started) begin
    fail($sformatf("%s: host %0d stopped ahead of its malformed flit", what, host));
    return;
  end
  measure($sformatf("%s_fail_stop", what), real'(stop - offending), "cycles", "at most 64");
  if (stop - offending > TB_FAIL_STOP_LIMIT)
    fail($sformatf("%s: host %0d fail-stopped %0d cycles after its malformed flit", what, host, stop - offending));
endtask

// Restart a failed member. The restart must be refused with COH_BUSY while its sweep runs or snoop data waits,
// and accepted once COH_HOST_STATUS shows neither.
task automatic leave_restart_member(int host, longint stop, string what, output longint refused_cycles);
  bit [31:0] result;
  bit [31:0] status;
  int refusals = 0;
  int wrong = 0;
  longint start = cycle;
  refused_cycles = -1;
  forever begin
    apb_read(coh_host_reg(host, LEAVE_HOST_SWEEP), status);
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE | LINK_CTRL_RESTART);
    apb_read(link_reg(host, LINK_PORT_RESTART), result);
    if (result[1:0] == 2'd1) break;
    if (refusals++ == 0) progress($sformatf("%s: restart of host %0d refused, PORT_RESTART %h, COH_HOST_STATUS %h",
                                            what, host, result, status));
    if (status[16] && !result[7] && wrong++ == 0)
      fail($sformatf("%s: restart of host %0d refused without COH_BUSY while SWEEP reads 1 (%h)", what, host,
                     result));
    if (!status[16] && !status[17] && result[7] && wrong++ == 0)
      fail($sformatf("%s: restart of host %0d refused with COH_BUSY while COH_HOST_STATUS reads %h", what, host,
                     status));
    if (result[7:4] == 4'b0000 && wrong++ == 0)
      fail($sformatf("%s: restart of host %0d refused with no reason (%h)", what, host, result));
    if (cycle - start > LEAVE_RESTART_WAIT) begin
      fail($sformatf("%s: restart of host %0d refused for %0d cycles (PORT_RESTART %h, COH_HOST_STATUS %h)", what,
                     host, LEAVE_RESTART_WAIT, result, status));
      return;
    end
    repeat (64) @(posedge clk);
  end
  if (status[16] || status[17])
    fail($sformatf("%s: restart of host %0d accepted while COH_HOST_STATUS reads %h", what, host, status));
  refused_cycles = cycle - stop;
  coh.host_restarted(host);
  progress($sformatf("%s: restart of host %0d accepted %0d cycles after the fail-stop, after %0d refusals", what,
                     host, refused_cycles, refusals));
endtask

// Right after a member's fail-stop its sweep runs, so a restart must be refused with COH_BUSY
task automatic leave_restart_refused_first(int host, string what);
  bit [31:0] result;
  bit [31:0] status;
  apb_read(coh_host_reg(host, LEAVE_HOST_SWEEP), status);
  apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE | LINK_CTRL_RESTART);
  apb_read(link_reg(host, LINK_PORT_RESTART), result);
  progress($sformatf("%s: first restart of host %0d: COH_HOST_STATUS %h, PORT_RESTART %h", what, host, status,
                     result));
  if (!status[16]) fail($sformatf("%s: COH_HOST_STATUS.SWEEP of host %0d reads 0 right after its fail-stop", what,
                                  host));
  if (result[1:0] != 2'd2 || !result[7])
    fail($sformatf("%s: restart of host %0d during its sweep: PORT_RESTART %h, expected refused with COH_BUSY",
                   what, host, result));
endtask

// Random cache work of one member on a range of lines of a slot, until told to stop
bit leave_members_stop;

task automatic leave_member_work(int host, int slot, int first, int last);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  int done = 0;
  while (!leave_members_stop) begin
    bit [39:0] line = coh_line(host, slot, $urandom_range(last, first));
    int choice = $urandom_range(99);
    int id;
    if (choice < 45) id = cache.post_load(line);
    else if (choice < 80) id = cache.post_store(line, coh_data(host), coh_mask());
    else if (choice < 90) id = cache.post_write(line, coh_data(host), '1);
    else id = cache.post_evict(line);
    coh_wait_op(host, id, 40000, $sformatf("host %0d cache work", host));
    if (!cache.op_done(id)) return;
    if (cache.op_status(id) != TB_ST_OK)
      fail($sformatf("host %0d cache work on %h: status %0d", host, line, cache.op_status(id)));
    cache.forget(id);
    if (++done % 200 == 0) progress($sformatf("host %0d: %0d cache operations beside the leaves", host, done));
    repeat ($urandom_range(20)) @(posedge clk);
  end
endtask

// Codes of a host's queue, which must hold code 18 once for each listed host line and nothing else but lane
// and retrain records
task automatic leave_expect_leaving_records(int host, bit [39:0] lines[$], string what);
  int codes[$];
  bit [39:0] addrs[$];
  coh_pop_records(host, codes, addrs);
  foreach (lines[k]) begin
    int seen = 0;
    foreach (codes[n]) if (codes[n] == ER_LEAVING && addrs[n] == lines[k]) seen++;
    if (seen != 1) fail($sformatf("%s: %0d records of code 18 for host line %h, expected 1", what, seen, lines[k]));
  end
  foreach (codes[n]) begin
    if (codes[n] == ER_LEAVING && addrs[n] inside {lines}) continue;
    if (codes[n] == 12 || codes[n] == 13) continue;
    fail($sformatf("%s: host %0d queue holds code %0d address %h", what, host, codes[n], addrs[n]));
  end
endtask

// A member leaves and joins again 100 times while the other members work on the extent
task automatic test_coh_leave_rejoin();
  /*verilator no_inline_task*/
  int rounds = 100;
  int slot;
  longint total = 0;
  longint most = 0;
  jpm_tb_cache_pkg::jpm_tb_cache leaver;
  bit [3:0] refused_ops[4] = '{TB_OP_RD_REQ, TB_OP_RD_OWN, TB_OP_WR_FULL, TB_OP_WR_PART};
  void'($value$plusargs("rounds=%d", rounds));

  coh_bring_up(4'b1111);
  coh_private_all();
  coh_share(4'b0111, 4'b0000, slot);
  leaver = coh_cache(0);
  leave_snapshot();

  // Start the other members and private traffic
  leave_members_stop = 0;
  link_start_traffic(4'b1110, 1000000, 50, 30);
  fork
    leave_member_work(1, slot, 16, 47);
    leave_member_work(2, slot, 16, 47);
  join_none

  for (int round = 0; round < rounds; round++) begin
    bit [511:0] written[LEAVE_DIRTY];
    bit [39:0] refused_lines[$];
    int store_ids[LEAVE_DIRTY];
    int wb_ids[LEAVE_DIRTY];
    int refused_ids[2];
    bit accepted;
    longint start;
    longint cycles;
    int reader = 1 + round % 2;

    // Dirty lines and one clean S line of the leaver
    for (int k = 0; k < LEAVE_DIRTY; k++) begin
      written[k] = coh_data(0);
      store_ids[k] = leaver.post_store(coh_line(0, slot, k), written[k], '1);
    end
    foreach (store_ids[k]) begin
      coh_wait_op(0, store_ids[k], 20000, $sformatf("round %0d store of line %0d", round, k));
      if (leaver.op_status(store_ids[k]) != TB_ST_OK)
        fail($sformatf("round %0d: store of line %0d got status %0d", round, k, leaver.op_status(store_ids[k])));
      leaver.forget(store_ids[k]);
    end
    begin
      bit [511:0] data;
      bit [1:0] status;
      leaver.load(coh_line(0, slot, 8), data, status);
      if (status != TB_ST_OK) fail($sformatf("round %0d: load of line 8 got status %0d", round, status));
    end

    // Slow answers hold the leave open while the requests below arrive
    leaver.set_answer_delay(100, 200);
    start = cycle;
    leave_unmap(0, slot, accepted);
    if (!accepted) break;

    // Requests while LEAVING, the refused ones ahead of the write-backs
    refused_lines = {coh_line(0, slot, 9 + round % 4), coh_line(0, slot, 13 + round % 3)};
    refused_ids[0] = leaver.post_raw(refused_ops[round % 4], refused_lines[0], coh_data(0), coh_mask());
    refused_ids[1] = leaver.post_raw(refused_ops[(round + 1) % 4], refused_lines[1], coh_data(0), coh_mask());
    for (int k = 0; k < LEAVE_DIRTY; k++) wb_ids[k] = leaver.post_evict(coh_line(0, slot, k));

    leave_wait_end(0, slot, start, cycles);
    if (cycles < 0) break;
    total += cycles;
    if (cycles > most) most = cycles;

    // The write-backs end OK and the other requests get ERROR with code 18
    foreach (wb_ids[k]) begin
      coh_wait_op(0, wb_ids[k], 20000, $sformatf("round %0d WB of line %0d", round, k));
      if (leaver.op_status(wb_ids[k]) != TB_ST_OK)
        fail($sformatf("round %0d: WB of line %0d while LEAVING got status %0d", round, k,
                       leaver.op_status(wb_ids[k])));
      leaver.forget(wb_ids[k]);
    end
    foreach (refused_ids[n])
      leave_expect_raw(0, refused_ids[n], TB_ST_ERROR, 0, '0, $sformatf("round %0d request %0d while LEAVING", round,
                                                                      n));
    leave_expect_leaving_records(0, refused_lines, $sformatf("round %0d", round));
    if (leaver.held(coh_line(0, slot, 8))) fail($sformatf("round %0d: the leaver still holds line 8", round));

    // Another member reads the leaver's data
    for (int k = 0; k < LEAVE_DIRTY; k++)
      coh_load_check(reader, coh_line(reader, slot, k), written[k], $sformatf("round %0d read after the leave",
                                                                           round));
    leaver.set_answer_delay(0, 0);
    leave_rejoin(0, slot);
    progress($sformatf("round %0d: leave of %0d cycles, %0d on average, %0d at most", round, cycles,
                       total / (round + 1), most));
  end
  measure("coh_leave_cycles", rounds > 0 ? real'(total) / real'(rounds) : 0.0, "cycles per leave", "printed");

  // Stop the members and leave one by one; the last leave frees the extent
  leave_members_stop = 1;
  link_stop_traffic();
  coh_wait_idle(4'b0111, 40000, "members before the last leaves");
  for (int h = 2; h >= 0; h--) begin
    bit accepted;
    longint cycles;
    longint start = cycle;
    leave_unmap(h, slot, accepted);
    if (!accepted) break;
    leave_wait_end(h, slot, start, cycles);
    progress($sformatf("host %0d left in %0d cycles", h, cycles));
  end
  drain_and_check();
  coh.final_check();
  begin
    int expected[CK_KINDS];
    foreach (expected[k]) expected[k] = 0;
    leave_accept_reports(expected, "leave and rejoin");
  end
  coh_expect_quiet_queues(4'b1110, "leave and rejoin");

  // The next owner reads zeros
  map_extent(3, 1, coh_slot_dev[slot], 1);
  for (int offset = 0; offset < LINES_PER_EXTENT; offset++) send_one(3, TB_RD, model.host_line(1, offset));
  drain_and_check();
  progress("host 3 read every line of the extent after the last leave");
endtask

// Global records gathered over a test, so that the queue of 16 never overflows
int leave_global_codes[$];
bit [39:0] leave_global_addrs[$];

task automatic leave_collect_global();
  int codes[$];
  bit [39:0] addrs[$];
  coh_pop_records(ERRQ_GLOBAL, codes, addrs);
  foreach (codes[n]) begin
    leave_global_codes.push_back(codes[n]);
    leave_global_addrs.push_back(addrs[n]);
  end
endtask

// Code 19 exactly once for each listed device line, and for no other line
task automatic leave_check_poison_records(longint lines[$], string what);
  leave_collect_global();
  foreach (leave_global_codes[n])
    progress($sformatf("%s: global record code %0d address %h", what, leave_global_codes[n], leave_global_addrs[n]));
  foreach (lines[k]) begin
    int seen = 0;
    foreach (leave_global_codes[n])
      if (leave_global_codes[n] == ER_COH_POISON && leave_global_addrs[n] == 40'(lines[k])) seen++;
    if (seen != 1) fail($sformatf("%s: %0d records of code 19 for device line %h, expected 1", what, seen, lines[k]));
  end
  foreach (leave_global_codes[n]) begin
    if (leave_global_codes[n] == ER_COH_POISON && !(longint'(leave_global_addrs[n]) inside {lines}))
      fail($sformatf("%s: code 19 for device line %h, which no failed holder held E", what, leave_global_addrs[n]));
  end
  leave_global_codes.delete();
  leave_global_addrs.delete();
endtask

// Responses of every host in a window
task automatic leave_window(longint length, output longint counts[HOSTS]);
  longint opening[4];
  longint closing[4];
  link_responses(opening);
  repeat (length) @(posedge clk);
  link_responses(closing);
  foreach (counts[h]) counts[h] = closing[h] - opening[h];
endtask

// Share of the clean rate that each listed host keeps in the bad window, against two clean windows that must
// agree within 1%
task automatic leave_check_share(bit [HOSTS-1:0] mask, longint clean[2][HOSTS], longint bad[HOSTS],
                                 longint length, string what);
  for (int h = 0; h < HOSTS; h++) begin
    real clean_rate;
    real bad_rate;
    real spread;
    if (!mask[h]) continue;
    clean_rate = real'(clean[0][h] + clean[1][h]) / real'(2 * length);
    bad_rate = real'(bad[h]) / real'(length);
    spread = clean_rate > 0.0 ? real'(clean[0][h] > clean[1][h] ? clean[0][h] - clean[1][h] :
                                      clean[1][h] - clean[0][h]) / real'(length) / clean_rate : 1.0;
    progress($sformatf("host %0d: %0.4f responses per cycle clean, %0.4f in the window of the %s", h, clean_rate,
                       bad_rate, what));
    measure($sformatf("%s_clean_spread_host%0d", what, h), spread, "ratio", "under 0.01");
    measure($sformatf("%s_share_host%0d", what, h), clean_rate > 0.0 ? bad_rate / clean_rate : 0.0, "ratio",
            "at least 0.95");
    if (spread >= 0.01)
      fail($sformatf("host %0d: the clean windows differ by %0.3f, too much to measure the share", h, spread));
    if (bad_rate < 0.95 * clean_rate)
      fail($sformatf("host %0d: throughput fell from %0.4f to %0.4f responses per cycle in the %s", h, clean_rate,
                     bad_rate, what));
  end
endtask

// Lines held E dirty by a member that crashes, with reads and full writes of other members queued behind its
// snoops. Lines 0 to 3 have a read, a full write and a second read queued, line 4 gets a full write and lines 5 to
// 7 reads after the crash.
task automatic test_coh_crash_dirty();
  /*verilator no_inline_task*/
  localparam int CRASH_LINES = 8;
  int slot;
  int clean_cycles = 32000;
  bit [31:0] value;
  bit [31:0] poisons_before;
  bit [1:0] status;
  bit [511:0] dirty[CRASH_LINES];
  bit [511:0] written[CRASH_LINES];
  longint poison_lines[$];
  longint clean[2][HOSTS];
  longint bad[HOSTS];
  longint window_start;
  longint stop = -1;
  longint refused_cycles;
  int first_reads[4];
  int writes[5];
  int second_reads[4];
  int late_reads[3];
  jpm_tb_cache_pkg::jpm_tb_cache crashed;
  void'($value$plusargs("clean_cycles=%d", clean_cycles));

  coh_bring_up(4'b1111);
  coh_private_all();
  link_spread_extents(4'b1101, 16);
  hot_pct = 0;
  coh_share(4'b1111, 4'b0000, slot);
  crashed = coh_cache(1);

  // Give host 1 eight lines E dirty
  for (int k = 0; k < CRASH_LINES; k++) begin
    dirty[k] = coh_data(1);
    crashed.store(coh_line(1, slot, k), dirty[k], '1, status);
    if (status != TB_ST_OK) fail($sformatf("host 1 store of line %0d got status %0d", k, status));
    written[k] = coh_data(2);
    spec_allow_poison(coh_device_line(slot, k));
    poison_lines.push_back(coh_device_line(slot, k));
  end
  progress("host 1 holds lines 0 to 7 E dirty");
  coh_clear_all_records();
  apb_read(COH_REG_POISONS, poisons_before);
  leave_snapshot();

  // Two clean windows of hosts 0, 2 and 3
  link_start_traffic(4'b1101, 1000000, 50, 30);
  repeat (1000) @(posedge clk);
  for (int pass = 0; pass < 2; pass++) begin
    leave_window(clean_cycles, clean[pass]);
    progress($sformatf("clean window %0d: %0d, %0d and %0d responses to hosts 0, 2 and 3 in %0d cycles", pass,
                       clean[pass][0], clean[pass][2], clean[pass][3], clean_cycles));
  end

  // Queue reads and writes behind snoops that host 1 holds
  window_start = cycle;
  fork
    begin
      longint counts[HOSTS];
      leave_window(clean_cycles, counts);
      bad = counts;
    end
    begin
      int position;
      crashed.swallow_snoops = 1;
      for (int k = 0; k < 4; k++) first_reads[k] = coh_cache(0).post_raw(TB_OP_RD_REQ, coh_line(0, slot, k));
      for (int k = 0; k < 4; k++) begin
        leave_wait_snoop(1, coh_line(1, slot, k), -1, 5000, position);
        if (position < 0) fail($sformatf("no BI_SNP of line %0d reached host 1", k));
      end
      for (int k = 0; k < 4; k++) writes[k] = coh_cache(2).post_raw(TB_OP_WR_FULL, coh_line(2, slot, k), written[k]);
      repeat (200) @(posedge clk);
      for (int k = 0; k < 4; k++) second_reads[k] = coh_cache(3).post_raw(TB_OP_RD_REQ, coh_line(3, slot, k));
      repeat (200) @(posedge clk);
      progress("host 1 holds four snoops, with a read, a full write and a read of each line queued");

      // Crash host 1, then write line 4 and read lines 5 to 7
      leave_malformed(1, "coh_crash_dirty", stop);
      if (stop >= 0) begin
        progress($sformatf("host 1 port stopped transmitting in cycle %0d", stop));
        leave_restart_refused_first(1, "crash");
        writes[4] = coh_cache(2).post_raw(TB_OP_WR_FULL, coh_line(2, slot, 4), written[4]);
        for (int k = 0; k < 3; k++) late_reads[k] = coh_cache(0).post_raw(TB_OP_RD_REQ, coh_line(0, slot, 5 + k));
        repeat (100) @(posedge clk);
        link_expect_failed(1, LINK_REASON_MALFORMED);
        leave_host_failed(1, stop);
        `JPM_LEAVE_DO(1, flush_requests())
        model.abandon_host(1);
        link_wait_down(1, 2000);
        crashed.swallow_snoops = 0;
        leave_restart_member(1, stop, "crash", refused_cycles);
        measure("coh_crash_dirty_restart_after", real'(refused_cycles), "cycles", "printed");
      end
    end
  join
  if (stop < 0) begin
    stop_traffic = 1;
    return;
  end

  // Old data never comes back
  for (int k = 0; k < 4; k++) begin
    leave_expect_raw(0, first_reads[k], TB_ST_POISON, 0, '0, $sformatf("host 0 read of line %0d queued first", k));
    leave_expect_raw(2, writes[k], TB_ST_OK, 0, '0, $sformatf("host 2 full write of line %0d queued behind", k));
    leave_expect_raw(3, second_reads[k], TB_ST_OK, 1, written[k], $sformatf("host 3 read of line %0d queued last",
                                                                          k));
  end
  leave_expect_raw(2, writes[4], TB_ST_OK, 0, '0, "host 2 full write of line 4 after the crash");
  for (int k = 0; k < 3; k++)
    leave_expect_raw(0, late_reads[k], TB_ST_POISON, 0, '0, $sformatf("host 0 read of line %0d after the crash",
                                                                     5 + k));
  coh_load_check(3, coh_line(3, slot, 4), written[4], "host 3 read of line 4 after its full write");
  progress("reads of the crashed lines got POISON, the full writes were kept");
  leave_collect_global();

  // The other hosts kept their throughput
  link_stop_traffic();
  drain_and_check();
  leave_check_share(4'b1101, clean, bad, clean_cycles, "coh_crash_dirty");

  // Host 1 is a member again with an empty cache
  begin
    longint waited;
    link_wait_up(1, LINK_UP_CYCLES, waited);
  end
  for (int k = 0; k < CRASH_LINES; k++)
    if (crashed.held(coh_line(1, slot, k))) fail($sformatf("host 1 still holds line %0d after its restart", k));
  coh_load_check(1, coh_line(1, slot, 0), written[0], "host 1 read of line 0 after its restart");
  coh_load_check(1, coh_line(1, slot, 4), written[4], "host 1 read of line 4 after its restart");
  begin
    bit [511:0] data;
    bit [511:0] fresh = coh_data(1);
    crashed.load(coh_line(1, slot, 6), data, status);
    if (status != TB_ST_POISON) fail($sformatf("host 1 read of swept line 6 got status %0d, expected POISON", status));
    crashed.store(coh_line(1, slot, 9), fresh, '1, status);
    if (status != TB_ST_OK) fail($sformatf("host 1 store of line 9 after its restart got status %0d", status));
    coh_load_check(0, coh_line(0, slot, 9), fresh, "host 0 read of the line host 1 stored after its restart");
  end
  progress("host 1 uses the extent again as a member");

  apb_read(COH_REG_POISONS, value);
  progress($sformatf("COH_POISONS moved by %0d", value - poisons_before));
  if (value - poisons_before != CRASH_LINES)
    fail($sformatf("COH_POISONS moved by %0d, expected %0d", value - poisons_before, CRASH_LINES));
  leave_check_poison_records(poison_lines, "crash");
  coh_expect_quiet_queues(4'b1101, "crash");
  for (int h = 0; h < HOSTS; h++) check_port_active(h);
  begin
    int expected[CK_KINDS];
    foreach (expected[k]) expected[k] = 0;
    leave_accept_reports(expected, "crash");
    leave_check_poisons(CRASH_LINES, CRASH_LINES, "crash");
  end
endtask

// Wait for a fail-stop caused by a misbehaving answer, measured from the last beat of its flit
task automatic leave_answer_stop(int host, longint started, int reason, string what);
  longint stop;
  longint offending;
  bit [31:0] stops_before;
  bit [31:0] stops_after;
  coh_fail_count(host, stops_before);
  link_wait_stop(host, started, 20000, stop);
  if (stop < 0) return;
  offending = `JPM_LEAVE_GET(host, bad_flit_pin);
  if (offending < started) fail($sformatf("%s: host %0d stopped ahead of its bad answer", what, host));
  else begin
    progress($sformatf("%s: host %0d fail-stopped %0d cycles after the last beat of its answer", what, host,
                       stop - offending));
    measure($sformatf("%s_fail_stop", what), real'(stop - offending), "cycles", "at most 64");
    if (stop - offending > TB_FAIL_STOP_LIMIT)
      fail($sformatf("%s: host %0d fail-stopped %0d cycles after its answer", what, host, stop - offending));
  end
  repeat (100) @(posedge clk);
  link_expect_failed(host, reason);
  leave_host_failed(host, stop);
  coh_fail_count(host, stops_after);
  if (stops_after != stops_before + 1)
    fail($sformatf("%s: FAIL_STOPS of host %0d went from %0d to %0d", what, host, stops_before, stops_after));
  `JPM_LEAVE_DO(host, flush_requests())
  model.abandon_host(host);
endtask

// Three members break the answer rules in turn while host 0 keeps working: a snoop id that is not outstanding,
// snoop data for a line held S, and no answer at all
task automatic test_coh_misbehave();
  /*verilator no_inline_task*/
  int slot;
  int timeout = 2;
  int id;
  int position;
  bit [1:0] status;
  bit [511:0] data[3];
  bit [511:0] held_data;
  longint started;
  longint stop;
  longint snoop_pin;
  longint low = longint'(timeout - 1) * COH_TICK + 1;
  longint high = longint'(timeout) * COH_TICK;
  longint poison_lines[$];
  jpm_tb_cache_pkg::jpm_tb_cache good;

  coh_bring_up(4'b1111);
  coh_private_all();
  coh_share(4'b1111, 4'b0000, slot);
  good = coh_cache(0);

  // Lines 0 and 1 S at hosts 1 and 2, line 2 E dirty at host 3
  for (int k = 0; k < 2; k++) begin
    data[k] = coh_data(0);
    good.write(coh_line(0, slot, k), data[k], '1, status);
    if (status != TB_ST_OK) fail($sformatf("write of line %0d got status %0d", k, status));
    coh_load_check(1 + k, coh_line(1 + k, slot, k), data[k], $sformatf("host %0d read of line %0d", 1 + k, k));
  end
  data[2] = coh_data(3);
  coh_cache(3).store(coh_line(3, slot, 2), data[2], '1, status);
  if (status != TB_ST_OK) fail($sformatf("host 3 store of line 2 got status %0d", status));
  apb_write(REG_SNOOP_TIMEOUT, 32'(timeout));
  coh_clear_all_records();
  leave_snapshot();
  spec_allow_poison(coh_device_line(slot, 2));
  poison_lines.push_back(coh_device_line(slot, 2));

  fork
    run_traffic(4'b0001, 1500, 50, 30);
    begin
      // Host 1 answers with an id that is not outstanding
      progress("host 1 answers the snoop of line 0 with a snoop id that is not outstanding");
      coh_cache(1).bad_id_answers = 1;
      started = cycle;
      good.own_load_pct = 100;
      id = good.post_load(coh_line(0, slot, 0));
      good.own_load_pct = 0;
      leave_answer_stop(1, started, LEAVE_REASON_SNOOP_ID, "coh_misbehave_snoop_id");
      coh_wait_op(0, id, 20000, "host 0 RD_OWN of line 0");
      if (good.op_status(id) != TB_ST_OK || good.op_data(id) != data[0])
        fail($sformatf("host 0 RD_OWN of line 0 after host 1's bad answer: status %0d, data %s", good.op_status(id),
                       good.op_data(id) == data[0] ? "right" : "wrong"));
      good.forget(id);
      for (int h = 2; h < HOSTS; h++) check_port_active(h);

      // Host 2 answers a snoop of an S line with data, which must be dropped
      progress("host 2 answers the snoop of line 1, which it holds S, with BI_RSP_DATA");
      coh_cache(2).shared_data_answers = 1;
      started = cycle;
      good.own_load_pct = 100;
      id = good.post_load(coh_line(0, slot, 1));
      good.own_load_pct = 0;
      leave_answer_stop(2, started, LEAVE_REASON_SNOOP_DATA, "coh_misbehave_snoop_data");
      coh_wait_op(0, id, 20000, "host 0 RD_OWN of line 1");
      if (good.op_status(id) != TB_ST_OK || good.op_data(id) != data[1])
        fail($sformatf("host 0 RD_OWN of line 1 after host 2's data answer: status %0d, data %s", good.op_status(id),
                       good.op_data(id) == data[1] ? "right" : "wrong"));
      good.forget(id);
      check_port_active(3);

      // Host 3 never answers
      progress($sformatf("host 3 never answers the snoop of line 2, SNOOP_TIMEOUT %0d", timeout));
      coh_cache(3).swallow_snoops = 1;
      good.own_load_pct = 100;
      id = good.post_load(coh_line(0, slot, 2));
      good.own_load_pct = 0;
      leave_wait_snoop(3, coh_line(3, slot, 2), -1, 5000, position);
      if (position < 0) fail("no BI_SNP of line 2 reached host 3");
      else begin
        snoop_pin = coh_logged(3, position).pin;
        link_wait_stop(3, snoop_pin, 4 * high + 2000, stop);
        if (stop >= 0) begin
          measure("coh_misbehave_snoop_timeout_fail_stop", real'(stop - snoop_pin), "cycles",
                  $sformatf("%0d to %0d, margin %0d", low, high, COH_TIMEOUT_MARGIN));
          if (stop - snoop_pin < low - COH_TIMEOUT_MARGIN || stop - snoop_pin > high + COH_TIMEOUT_MARGIN)
            fail($sformatf("host 3 fail-stopped %0d cycles after its BI_SNP, expected %0d to %0d within %0d",
                           stop - snoop_pin, low, high, COH_TIMEOUT_MARGIN));
          repeat (100) @(posedge clk);
          link_expect_failed(3, COH_REASON_SNOOP_TIMEOUT);
          leave_host_failed(3, stop);
          `JPM_LEAVE_DO(3, flush_requests())
          model.abandon_host(3);
          coh_wait_op(0, id, 20000, "host 0 RD_OWN of line 2");
          if (good.op_status(id) != TB_ST_POISON)
            fail($sformatf("host 0 RD_OWN of line 2, held E by the silent host, got status %0d, expected POISON",
                           good.op_status(id)));
          good.forget(id);
        end
      end
    end
  join

  // Host 0 lost nothing and saw no error
  drain_and_check();
  coh_expect_quiet_queues(4'b0001, "misbehaving members");
  check_port_active(0);
  held_data = coh_data(0);
  good.write(coh_line(0, slot, 2), held_data, '1, status);
  if (status != TB_ST_OK) fail($sformatf("host 0 write of line 2 got status %0d", status));
  coh_load_check(0, coh_line(0, slot, 3), '0, "host 0 read of an untouched line");
  coh_expect_poison_records(poison_lines, "misbehaving members");
  begin
    int expected[CK_KINDS];
    foreach (expected[k]) expected[k] = 0;
    expected[CK_ANSWER] = 2;
    leave_accept_reports(expected, "misbehaving members");
    if (coh.sharer_data[2] != 1)
      fail($sformatf("host 2 sent %0d snoop answers with data for lines it held S, expected 1", coh.sharer_data[2]));
    leave_check_poisons(1, 1, "misbehaving members");
  end
endtask

// A member's link retrains onto its spare lane while snoops of it wait for their answers
task automatic test_coh_retrain_member();
  /*verilator no_inline_task*/
  localparam int RETRAIN_LINES = 8;
  int slot;
  int ids[RETRAIN_LINES];
  int lane;
  bit [1:0] status;
  bit [511:0] expected[RETRAIN_LINES];
  bit [31:0] stops_before;
  bit [31:0] stops_after;
  bit [31:0] retrains_before;
  bit [31:0] retrains_after;
  bit [31:0] poisons_before;
  bit [31:0] poisons_after;
  longint start;
  longint waited;
  jpm_tb_cache_pkg::jpm_tb_cache member;
  jpm_tb_cache_pkg::jpm_tb_cache requester;

  coh_bring_up(4'b1111);
  coh_private_all();
  coh_share(4'b0011, 4'b0000, slot);
  member = coh_cache(1);
  requester = coh_cache(0);
  apb_write(REG_SNOOP_TIMEOUT, 32'h4);
  coh_clear_all_records();
  leave_snapshot();

  for (int round = 0; round < 2; round++) begin
    // Host 1 holds four lines E dirty and four S
    for (int k = 0; k < RETRAIN_LINES; k++) begin
      int offset = 16 * round + k;
      expected[k] = coh_data(k < 4 ? 1 : 0);
      if (k < 4) member.store(coh_line(1, slot, offset), expected[k], '1, status);
      else begin
        requester.write(coh_line(0, slot, offset), expected[k], '1, status);
        if (status == TB_ST_OK) coh_load_check(1, coh_line(1, slot, offset), expected[k], "host 1 read");
      end
      if (status != TB_ST_OK) fail($sformatf("round %0d: setup of line %0d got status %0d", round, offset, status));
    end
    coh_fail_count(1, stops_before);
    apb_read(link_reg(1, LINK_PORT_RETRAINS), retrains_before);
    apb_read(COH_REG_POISONS, poisons_before);

    // Snoop every line and retrain while the answers wait
    member.set_answer_delay(200, 400);
    requester.own_load_pct = 100;
    for (int k = 0; k < RETRAIN_LINES; k++) ids[k] = requester.post_load(coh_line(0, slot, 16 * round + k));
    requester.own_load_pct = 0;
    start = cycle;
    while (member.ans_q.size() < 2 && cycle - start < 5000) @(posedge clk);
    progress($sformatf("round %0d: host 1 holds %0d answers, %0d snoops taken", round, member.ans_q.size(),
                       member.snoops));
    if (member.ans_q.size() < 2) fail($sformatf("round %0d: host 1 never held two answers", round));
    fork
      run_traffic(4'b0011, 300, 50, 30);
      begin
        start = cycle;
        if (round == 0) begin
          lane = $urandom_range(7);
          progress($sformatf("round %0d: lane %0d of host 1 sticks at 1", round, lane));
          `JPM_LEAVE_DO(1, set_stuck(lane, 2))
        end else begin
          progress($sformatf("round %0d: host 1 retrains its link", round));
          `JPM_LEAVE_DO(1, retrain("forced retrain with snoops waiting"))
        end
        link_wait_down(1, LINK_RETRAIN_LIMIT);
        link_wait_up(1, LINK_RETRAIN_LIMIT, waited);
        progress($sformatf("round %0d: host 1 link up again %0d cycles after the fault", round, cycle - start));
      end
    join
    foreach (ids[k]) begin
      coh_wait_op(0, ids[k], 40000, $sformatf("round %0d RD_OWN of line %0d", round, k));
      if (!requester.op_done(ids[k])) continue;
      if (requester.op_status(ids[k]) != TB_ST_OK || requester.op_data(ids[k]) != expected[k])
        fail($sformatf("round %0d: RD_OWN of line %0d across the retrain: status %0d, data %s", round, k,
                       requester.op_status(ids[k]), requester.op_data(ids[k]) == expected[k] ? "right" : "wrong"));
      requester.forget(ids[k]);
    end
    member.set_answer_delay(0, 0);
    drain_and_check();
    coh_fail_count(1, stops_after);
    apb_read(link_reg(1, LINK_PORT_RETRAINS), retrains_after);
    apb_read(COH_REG_POISONS, poisons_after);
    progress($sformatf("round %0d: RETRAINS %0d to %0d, FAIL_STOPS %0d to %0d, COH_POISONS %0d to %0d", round,
                       retrains_before, retrains_after, stops_before, stops_after, poisons_before, poisons_after));
    if (stops_after != stops_before) fail($sformatf("round %0d: host 1 fail-stopped across the retrain", round));
    if (retrains_after == retrains_before) fail($sformatf("round %0d: host 1 port counted no retrain", round));
    if (poisons_after != poisons_before) fail($sformatf("round %0d: lines were poisoned across the retrain", round));
    check_port_active(1);
  end
  begin
    int offsets[$] = '{0, 1, 2, 3, 16, 17, 18, 19};
    coh_probe(slot, offsets, 1, 4'b0001, "after the retrains");
  end
  coh_expect_quiet_queues(4'b0011, "retrain of a member");
  begin
    int expected_reports[CK_KINDS];
    foreach (expected_reports[k]) expected_reports[k] = 0;
    leave_accept_reports(expected_reports, "retrain of a member");
  end
endtask

// Restart a member after its fail-stop and wait for its fresh link
task automatic leave_recover(int host, longint stop, string what);
  longint refused_cycles;
  longint waited;
  repeat (100) @(posedge clk);
  leave_host_failed(host, stop);
  `JPM_LEAVE_DO(host, flush_requests())
  model.abandon_host(host);
  link_wait_down(host, 2000);
  coh_cache(host).swallow_snoops = 0;
  leave_restart_member(host, stop, what, refused_cycles);
  if (refused_cycles < 0) return;
  link_wait_up(host, LINK_UP_CYCLES, waited);
endtask

// A member holding a line E dirty fails while a read, a masked write and a full write of other members wait in
// the line's chain. The read gets POISON, the masked write merges over the poison and gets ERROR, and the full
// write's value survives.
task automatic test_coh_model_crash_queued();
  /*verilator no_inline_task*/
  int slot;
  int rounds = 3;
  bit [1:0] status;
  longint poison_lines[$];
  jpm_tb_cache_pkg::jpm_tb_cache crashed;

  coh_bring_up(4'b1111);
  coh_private_all();
  coh_share(4'b1111, 4'b0000, slot);
  crashed = coh_cache(1);
  coh_clear_all_records();
  leave_snapshot();

  for (int round = 0; round < rounds; round++) begin
    bit [39:0] line1 = coh_line(1, slot, round);
    bit [511:0] full = coh_data(3);
    int read_id;
    int part_id;
    int full_id;
    int position;
    longint stop;
    crashed.store(line1, coh_data(1), '1, status);
    if (status != TB_ST_OK) fail($sformatf("round %0d: host 1 store got status %0d", round, status));
    spec_allow_poison(coh_device_line(slot, round));
    poison_lines.push_back(coh_device_line(slot, round));

    // Queue the three accesses behind the snoop that host 1 holds
    crashed.swallow_snoops = 1;
    read_id = coh_cache(0).post_raw(TB_OP_RD_REQ, coh_line(0, slot, round));
    leave_wait_snoop(1, line1, -1, 5000, position);
    if (position < 0) fail($sformatf("round %0d: no BI_SNP reached host 1", round));
    part_id = coh_cache(2).post_raw(TB_OP_WR_PART, coh_line(2, slot, round), coh_data(2), coh_mask());
    repeat (100 * (round + 1)) @(posedge clk);
    full_id = coh_cache(3).post_raw(TB_OP_WR_FULL, coh_line(3, slot, round), full);
    repeat (200) @(posedge clk);
    progress($sformatf("round %0d: a read, a masked write and a full write wait behind host 1's snoop", round));

    fork
      run_traffic(4'b1101, 200, 50, 30);
      begin
        leave_malformed(1, "coh_model_crash_queued", stop);
        if (stop >= 0) leave_recover(1, stop, $sformatf("round %0d", round));
      end
    join
    leave_expect_raw(0, read_id, TB_ST_POISON, 0, '0, $sformatf("round %0d queued read", round));
    leave_expect_raw(2, part_id, TB_ST_ERROR, 0, '0, $sformatf("round %0d queued masked write", round));
    leave_expect_raw(3, full_id, TB_ST_OK, 0, '0, $sformatf("round %0d queued full write", round));
    coh_load_check(0, coh_line(0, slot, round), full, $sformatf("round %0d read after the full write", round));
    drain_and_check();
    leave_collect_global();
    if (errors != 0) break;
  end
  leave_check_poison_records(poison_lines, "crash with accesses queued");
  coh_expect_quiet_queues(4'b1101, "crash with accesses queued");
  begin
    int expected[CK_KINDS];
    foreach (expected[k]) expected[k] = 0;
    leave_accept_reports(expected, "crash with accesses queued");
    leave_check_poisons(poison_lines.size(), poison_lines.size(), "crash with accesses queued");
  end
endtask

// A member fails right after its WB of a dirty line, at a sweep of delays. The WB either passed the filter and
// its data reaches memory, or was cancelled and the sweep poisons the line. The old value never comes back.
task automatic test_coh_model_crash_writeback();
  /*verilator no_inline_task*/
  int slot;
  int rounds = 6;
  int written_back = 0;
  int poisoned = 0;
  bit [1:0] status;
  longint poison_lines[$];
  jpm_tb_cache_pkg::jpm_tb_cache crashed;

  coh_bring_up(4'b1111);
  coh_private_all();
  coh_share(4'b0011, 4'b0000, slot);
  crashed = coh_cache(1);
  coh_clear_all_records();
  leave_snapshot();

  for (int round = 0; round < rounds; round++) begin
    bit [39:0] line1 = coh_line(1, slot, round);
    bit [511:0] old = coh_data(0);
    bit [511:0] fresh = coh_data(1);
    bit [511:0] data;
    int wb_id;
    longint stop;
    int delay = 8 * round;
    coh_cache(0).write(coh_line(0, slot, round), old, '1, status);
    crashed.store(line1, fresh, '1, status);
    if (status != TB_ST_OK) fail($sformatf("round %0d: host 1 store got status %0d", round, status));
    spec_allow_poison(coh_device_line(slot, round));

    // Send the WB, then the malformed flit after the delay
    wb_id = crashed.post_evict(line1);
    repeat (delay) @(posedge clk);
    leave_malformed(1, "coh_model_crash_writeback", stop);
    if (stop < 0) break;
    leave_recover(1, stop, $sformatf("round %0d", round));

    coh_cache(0).load(coh_line(0, slot, round), data, status);
    if (status == TB_ST_OK && data == fresh) begin
      written_back++;
      progress($sformatf("round %0d, malformed flit %0d cycles after the WB: the WB data reached memory", round,
                         delay));
    end else if (status == TB_ST_POISON) begin
      poisoned++;
      poison_lines.push_back(coh_device_line(slot, round));
      progress($sformatf("round %0d, malformed flit %0d cycles after the WB: the line was poisoned", round, delay));
    end else
      fail($sformatf("round %0d: read after the crash got status %0d with %s data", round, status,
                     data == old ? "the old" : "unknown"));
    leave_collect_global();
    if (errors != 0) break;
  end
  progress($sformatf("%0d rounds wrote the WB back, %0d poisoned the line", written_back, poisoned));
  if (written_back == 0) fail("no round failed the host after its WB had passed the filter");
  leave_check_poison_records(poison_lines, "crash after a write-back");
  begin
    int expected[CK_KINDS];
    foreach (expected[k]) expected[k] = 0;
    leave_accept_reports(expected, "crash after a write-back");
    leave_check_poisons(0, poisoned, "crash after a write-back");
  end
endtask

// A member leaves while another member's RD_OWN snoops it, at a sweep of offsets between the UNMAP and the read.
// The leave ends only after the snoop is answered, and no snoop reaches the host after it has left.
task automatic test_coh_model_leave_snoop();
  /*verilator no_inline_task*/
  int slot;
  int rounds = 8;
  bit [1:0] status;
  jpm_tb_cache_pkg::jpm_tb_cache leaver;
  jpm_tb_cache_pkg::jpm_tb_cache other;

  coh_bring_up(4'b1111);
  coh_private_all();
  coh_share(4'b0011, 4'b0000, slot);
  leaver = coh_cache(1);
  other = coh_cache(0);
  leave_snapshot();

  for (int round = 0; round < rounds; round++) begin
    bit [511:0] data = coh_data(0);
    bit [511:0] seen;
    bit accepted;
    longint start;
    longint cycles;
    longint serial = leaver.serial - 1;
    longint end_serial;
    int id;
    int position;
    int offset = round;
    other.write(coh_line(0, slot, offset), data, '1, status);
    coh_load_check(1, coh_line(1, slot, offset), data, $sformatf("round %0d host 1 read", round));
    leaver.set_answer_delay(300, 300);

    // RD_OWN of the other member around the UNMAP
    fork
      begin
        repeat (20 * round) @(posedge clk);
        other.own_load_pct = 100;
        id = other.post_load(coh_line(0, slot, offset));
        other.own_load_pct = 0;
      end
      begin
        start = cycle;
        leave_unmap(1, slot, accepted);
      end
    join
    if (!accepted) break;
    leave_wait_end(1, slot, start, cycles);
    if (cycles < 0) break;
    end_serial = leaver.serial - 1;
    position = coh_find(1, jpm_tb_cache_pkg::CE_ANSWER, coh_line(1, slot, offset), serial);
    if (position >= 0) begin
      longint answered = coh_logged(1, position).pin;
      progress($sformatf("round %0d: leave ended %0d cycles after the UNMAP, %0d cycles after the answer", round,
                         cycles, cycle - answered));
      if (answered > cycle) fail($sformatf("round %0d: the leave ended before the snoop answer arrived", round));
    end else
      progress($sformatf("round %0d: leave ended %0d cycles after the UNMAP with no snoop of the line", round,
                         cycles));
    coh_wait_op(0, id, 20000, $sformatf("round %0d RD_OWN", round));
    if (other.op_status(id) != TB_ST_OK || other.op_data(id) != data)
      fail($sformatf("round %0d: RD_OWN beside the leave got status %0d", round, other.op_status(id)));
    other.forget(id);
    if (leaver.held(coh_line(1, slot, offset))) fail($sformatf("round %0d: host 1 still holds the line", round));

    // Nothing reaches the host after its leave
    repeat (2000) @(posedge clk);
    if (coh_find(1, jpm_tb_cache_pkg::CE_SNOOP, coh_line(1, slot, offset), end_serial) >= 0)
      fail($sformatf("round %0d: a snoop reached host 1 after its leave", round));
    leaver.set_answer_delay(0, 0);
    leave_rejoin(1, slot);
    if (errors != 0) break;
  end
  begin
    int expected[CK_KINDS];
    foreach (expected[k]) expected[k] = 0;
    leave_accept_reports(expected, "leave with a snoop in flight");
  end
endtask

// The last member leaves with write-backs taken after its UNMAP. The extent is zero-filled only after they are
// written, so the next owner reads zeros.
task automatic test_coh_model_leave_last_writeback();
  /*verilator no_inline_task*/
  int rounds = 4;
  bit [1:0] status;

  coh_bring_up(4'b1111);
  coh_private_all();
  leave_snapshot();

  for (int round = 0; round < rounds; round++) begin
    int slot;
    int wb_ids[LEAVE_DIRTY];
    bit accepted;
    longint start;
    longint cycles;
    extent_state_e state;
    int owner_host;
    int owner_index;
    jpm_tb_cache_pkg::jpm_tb_cache last;
    coh_share(4'b0011, 4'b0000, slot);
    last = coh_cache(1);

    // Host 0 leaves first, then host 1 holding dirty lines
    start = cycle;
    leave_unmap(0, slot, accepted);
    if (!accepted) break;
    leave_wait_end(0, slot, start, cycles);
    if (cycles < 0) break;
    for (int k = 0; k < LEAVE_DIRTY; k++) begin
      last.store(coh_line(1, slot, k), coh_data(1), '1, status);
      if (status != TB_ST_OK) fail($sformatf("round %0d: store of line %0d got status %0d", round, k, status));
    end
    last.set_answer_delay(50 * round, 50 * round);
    start = cycle;
    leave_unmap(1, slot, accepted);
    if (!accepted) break;
    repeat (10 * round) @(posedge clk);
    for (int k = 0; k < LEAVE_DIRTY; k++) wb_ids[k] = last.post_evict(coh_line(1, slot, k));
    leave_wait_end(1, slot, start, cycles);
    if (cycles < 0) break;
    progress($sformatf("round %0d: the last member left %0d cycles after its UNMAP", round, cycles));
    foreach (wb_ids[k]) begin
      coh_wait_op(1, wb_ids[k], 20000, $sformatf("round %0d WB", round));
      if (last.op_status(wb_ids[k]) != TB_ST_OK)
        fail($sformatf("round %0d: WB of line %0d got status %0d", round, k, last.op_status(wb_ids[k])));
      last.forget(wb_ids[k]);
    end
    extent_state(coh_slot_dev[slot], state, owner_host, owner_index);
    progress($sformatf("round %0d: extent %0d reads %s after the last leave", round, coh_slot_dev[slot],
                       state.name()));
    if (!(state inside {XS_ZEROING, XS_CLEAN}))
      fail($sformatf("round %0d: extent reads %s after the last leave", round, state.name()));
    last.set_answer_delay(0, 0);

    // The next owner reads zeros
    map_extent(2, 1 + round, coh_slot_dev[slot], 1);
    for (int offset = 0; offset < LINES_PER_EXTENT; offset++) send_one(2, TB_RD, model.host_line(1 + round, offset));
    drain_and_check();
    if (errors != 0) break;
  end
  begin
    int expected[CK_KINDS];
    foreach (expected[k]) expected[k] = 0;
    leave_accept_reports(expected, "last leave with write-backs");
  end
  coh_expect_quiet_queues(4'b0111, "last leave with write-backs");
endtask

// WBs of one line from a host, each sent on the CPL of the last, until told to stop. Once one gets ERROR no
// later one may get OK.
localparam int LEAVE_FLOOD_LINES = 4;
localparam int LEAVE_FLOOD_FIRST = 10;

bit leave_flood_stop;
int leave_flood_ok;
int leave_flood_error;
longint leave_flood_first_error;
bit leave_flood_reordered;

task automatic leave_wb_flood(int host, bit [39:0] line);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  bit refused = 0;
  while (!leave_flood_stop) begin
    int id = cache.post_raw(TB_OP_WB, line, coh_data(host), '1);
    coh_wait_op(host, id, 20000, $sformatf("host %0d WB of the flood", host));
    if (!cache.op_done(id)) return;
    case (cache.op_status(id))
      TB_ST_OK: begin
        leave_flood_ok++;
        if (refused) leave_flood_reordered = 1;
      end
      TB_ST_ERROR: begin
        leave_flood_error++;
        if (leave_flood_first_error < 0) leave_flood_first_error = cycle;
        refused = 1;
      end
      default: fail($sformatf("host %0d WB of the flood got status %0d", host, cache.op_status(id)));
    endcase
    cache.forget(id);
  end
endtask

// A LEAVING member keeps four WBs of lines it never held in flight and answers the sweep's snoops late (review
// row S42). No WB gets ERROR before the last of those answers, the leave still ends, a second UNMAP of the host
// comes back REFUSED once it has, and the refused WBs get code 4, or code 2 once the leave has ended, and write
// nothing. The End step may come before the refusal starts, so code 4 is counted but not required.
task automatic test_coh_leave_wb_flood();
  /*verilator no_inline_task*/
  int slot;
  int index;
  int codes[$];
  bit [39:0] addrs[$];
  int refused_leaving = 0;
  int refused_after = 0;
  int answer;
  longint last_answer = -1;
  longint unmap_serial;
  bit [511:0] written[LEAVE_DIRTY];
  bit [31:0] value;
  bit [31:0] stale_before;
  bit [1:0] status;
  bit accepted;
  bit member;
  bit leaving;
  longint done;
  jpm_tb_cache_pkg::jpm_tb_cache leaver = coh_cache(1);

  coh_bring_up(4'b1111);
  coh_private_all();
  coh_share(4'b0011, 4'b0000, slot);
  index = coh_index(1, slot);
  leave_snapshot();
  issue_gap = LEAVE_TRAFFIC_GAP;
  link_start_traffic(4'b1111, 1000000, 50, 30);

  // Dirty lines of the leaver
  for (int k = 0; k < LEAVE_DIRTY; k++) begin
    written[k] = coh_data(1);
    leaver.store(coh_line(1, slot, k), written[k], '1, status);
    if (status != TB_ST_OK) fail($sformatf("host 1 store of line %0d got status %0d", k, status));
  end
  coh_clear_all_records();
  apb_read(coh_host_reg(1, COH_HOST_STALE_WBS), stale_before);

  // Start the flood, then UNMAP with the sweep's answers held
  progress($sformatf("host 1 keeps WBs of lines %0d to %0d in flight, answers snoops after 400 to 500 cycles, and leaves",
                     LEAVE_FLOOD_FIRST, LEAVE_FLOOD_FIRST + LEAVE_FLOOD_LINES - 1));
  leave_flood_stop = 0;
  leave_flood_ok = 0;
  leave_flood_error = 0;
  leave_flood_first_error = -1;
  leave_flood_reordered = 0;
  for (int k = 0; k < LEAVE_FLOOD_LINES; k++) begin
    automatic bit [39:0] line = coh_line(1, slot, LEAVE_FLOOD_FIRST + k);
    fork
      leave_wb_flood(1, line);
    join_none
  end
  repeat (300) @(posedge clk);
  leaver.set_answer_delay(400, 500);
  unmap_serial = leaver.serial - 1;
  leave_unmap(1, slot, accepted);
  if (!accepted) begin
    leave_flood_stop = 1;
    return;
  end
  done = cycle;

  // A second UNMAP waits for the leave to end and is then refused
  apb_write(REG_EXT_HOST, 32'd1);
  apb_write(REG_EXT_INDEX, 32'(index));
  apb_write(REG_EXT_DEV, 32'(coh_slot_dev[slot]));
  apb_write(REG_EXT_CMD, 32'(CMD_UNMAP));
  do apb_read(REG_EXT_STATUS, value); while ((value & EXT_STATUS_BUSY) && cycle - done <= LEAVE_RESTART_WAIT);
  if (value & EXT_STATUS_BUSY) begin
    fail($sformatf("second UNMAP of host 1 still busy %0d cycles after the first was done", LEAVE_RESTART_WAIT));
    leave_flood_stop = 1;
    return;
  end
  progress($sformatf("second UNMAP of host 1 done %0d cycles after the first, %0d WBs OK and %0d ERROR so far",
                     cycle - done, leave_flood_ok, leave_flood_error));
  measure("coh_leave_wb_flood_second_unmap", real'(cycle - done), "cycles", "printed");
  if (value[2:1] != 2'(EXT_RESULT_REFUSED))
    fail($sformatf("second UNMAP of host 1: RESULT %0d, expected REFUSED", value[2:1]));
  leave_member_reg(1, slot, member, leaving);
  if (member) fail("the second UNMAP of host 1 ended while host 1 is still a member");
  model.end_leave(1, index);
  coh.leave_ended(1, coh_slot_dev[slot]);
  leave_forget_member(1, slot);

  // Let the flood meet the ended leave, then stop it before host 1's queue of 16 fills
  repeat (200) @(posedge clk);
  leave_flood_stop = 1;
  coh_wait_idle(4'b0010, 40000, "host 1 after the flood");
  leaver.set_answer_delay(0, 0);
  progress($sformatf("flood: %0d WBs OK, %0d ERROR", leave_flood_ok, leave_flood_error));
  if (leave_flood_reordered) fail("a WB of host 1 got CPL OK after an earlier one of its line got ERROR");
  if (leave_flood_error == 0) fail("no WB of host 1 was refused after its leave");

  // No WB is refused before host 1 has answered the sweep's snoops
  for (int k = 0; k < LEAVE_DIRTY; k++) begin
    answer = coh_find(1, jpm_tb_cache_pkg::CE_ANSWER, coh_line(1, slot, k), unmap_serial);
    if (answer < 0) fail($sformatf("host 1 never answered a snoop of line %0d after its UNMAP", k));
    else if (coh_logged(1, answer).cycle > last_answer) last_answer = coh_logged(1, answer).cycle;
  end
  progress($sformatf("last answer of host 1 to the sweep in cycle %0d, first refused WB done in cycle %0d",
                     last_answer, leave_flood_first_error));
  if (leave_flood_first_error >= 0 && leave_flood_first_error < last_answer)
    fail("a WB of host 1 got ERROR before host 1 had answered every snoop of its leave");

  // One record for each refused WB: code 4 while LEAVING, then code 2
  apb_read(reg_errq_status(1), value);
  coh_pop_records(1, codes, addrs);
  foreach (codes[n]) begin
    int offset = int'(addrs[n]) & (LINES_PER_EXTENT - 1);
    if (codes[n] == 12 || codes[n] == 13) continue;
    if (addrs[n] != coh_line(1, slot, offset) || offset < LEAVE_FLOOD_FIRST ||
        offset >= LEAVE_FLOOD_FIRST + LEAVE_FLOOD_LINES || !(codes[n] inside {ER_OWNER, ER_UNMAPPED})) begin
      fail($sformatf("host 1 queue holds code %0d address %h", codes[n], addrs[n]));
      continue;
    end
    if (codes[n] == ER_OWNER) begin
      refused_leaving++;
      if (refused_after != 0) fail("a record of code 4 follows one of code 2 in host 1's queue");
    end else refused_after++;
  end
  progress($sformatf("host 1 records: %0d of code 4, %0d of code 2, %0d dropped", refused_leaving, refused_after,
                     value[31:16]));
  if (value[31:16] != 0) fail($sformatf("%0d records of host 1 dropped, so they cannot be checked", value[31:16]));
  if (refused_leaving + refused_after != leave_flood_error)
    fail($sformatf("%0d records of refused WBs for %0d WBs with ERROR", refused_leaving + refused_after,
                   leave_flood_error));
  clear_records(1);

  // COH_STALE_WBS counts only the WBs taken before the leave settled
  apb_read(coh_host_reg(1, COH_HOST_STALE_WBS), value);
  if (value - stale_before != 32'(leave_flood_ok))
    fail($sformatf("COH_STALE_WBS of host 1 rose by %0d for %0d WBs with CPL OK", value - stale_before,
                   leave_flood_ok));

  // Memory holds the sweep's snoop data, and no WB of the flood reached it
  for (int k = 0; k < LEAVE_DIRTY; k++)
    coh_load_check(0, coh_line(0, slot, k), written[k], $sformatf("host 0 read of line %0d", k));
  for (int k = 0; k < LEAVE_FLOOD_LINES; k++)
    coh_load_check(0, coh_line(0, slot, LEAVE_FLOOD_FIRST + k), '0, $sformatf("host 0 read of flood line %0d", k));

  link_stop_traffic();
  drain_and_check();
  coh.final_check();
  begin
    int expected[CK_KINDS];
    foreach (expected[k]) expected[k] = 0;
    leave_accept_reports(expected, "WB flood of a LEAVING member");
  end
  coh_expect_quiet_queues(4'b1101, "WB flood of a LEAVING member");
endtask

// Wait for a port to read a state
task automatic leave_wait_port(int host, int state, string what);
  link_port_t port;
  longint start = cycle;
  do begin
    link_read_port(host, port);
    if (port.state == state) return;
    repeat (16) @(posedge clk);
  end while (cycle - start < LEAVE_RESTART_WAIT);
  fail($sformatf("%s: port %0d reads state %0d, expected %0d", what, host, port.state, state));
endtask

// A member's port is never DISABLED while its host can hold a line (review row S41). Clearing ENABLE is ignored
// while the host is a member, takes once it has left, MAP with SHARED is then refused, and a failed member's
// restart request still clears ENABLE
task automatic test_coh_leave_disable();
  /*verilator no_inline_task*/
  int slot;
  int retrains;
  bit [511:0] held = coh_data(1);
  bit [31:0] value;
  bit [31:0] result;
  bit [1:0] status;
  bit accepted;
  longint started;
  longint cycles;
  longint stop;
  link_port_t port;
  jpm_tb_cache_pkg::jpm_tb_cache member = coh_cache(1);

  coh_bring_up(4'b1111);
  coh_private_all();
  coh_share(4'b0011, 4'b0000, slot);
  leave_snapshot();
  issue_gap = LEAVE_TRAFFIC_GAP;
  link_start_traffic(4'b1101, 1000000, 50, 30);
  member.store(coh_line(1, slot, 0), held, '1, status);
  if (status != TB_ST_OK) fail($sformatf("host 1 store of line 0 got status %0d", status));
  coh_load_check(1, coh_line(1, slot, 1), '0, "host 1 read of line 1");

  // ENABLE stays set while host 1 is a member
  progress("PORT_CTRL of member host 1 written 0");
  retrains = `JPM_LEAVE_GET(1, retrains);
  apb_write(link_reg(1, LINK_PORT_CTRL), 32'd0);
  apb_read(link_reg(1, LINK_PORT_CTRL), value);
  if (!value[0]) fail("ENABLE of member host 1 reads 0 after a write of 0");
  repeat (2000) @(posedge clk);
  link_read_port(1, port);
  if (port.state != LINK_STATE_ACTIVE || `JPM_LEAVE_GET(1, retrains) != retrains)
    fail($sformatf("port 1 of a member reads state %0d after ENABLE was written 0", port.state));
  coh_load_own_check(0, coh_line(0, slot, 0), held, "host 0 RD_OWN of host 1's dirty line");
  coh_load_check(1, coh_line(1, slot, 2), '0, "host 1 read with ENABLE written 0");

  // Once host 1 has left, ENABLE clears and MAP with SHARED is refused
  started = cycle;
  leave_unmap(1, slot, accepted);
  if (!accepted) return;
  leave_wait_end(1, slot, started, cycles);
  if (cycles < 0) return;
  progress("PORT_CTRL of host 1 written 0 after its leave");
  apb_write(link_reg(1, LINK_PORT_CTRL), 32'd0);
  apb_read(link_reg(1, LINK_PORT_CTRL), value);
  if (value[0]) fail("ENABLE of host 1 reads 1 after a write of 0 with no membership");
  leave_wait_port(1, LINK_STATE_DISABLED, "host 1 after its leave");
  model.port_disabled[1] = 1;
  coh_command(CMD_MAP, 1, 1, coh_index(1, slot), coh_slot_dev[slot], 1, 0, "MAP with SHARED of a DISABLED host");

  // With ENABLE set again host 1 trains and joins
  apb_write(link_reg(1, LINK_PORT_CTRL), LINK_CTRL_ENABLE);
  model.port_disabled[1] = 0;
  leave_wait_port(1, LINK_STATE_ACTIVE, "host 1 after ENABLE");
  wait_links_up(4'b0010, 20000);
  leave_rejoin(1, slot);
  coh_load_check(1, coh_line(1, slot, 3), '0, "host 1 read after it joined again");

  // A failed member's restart request clears ENABLE
  leave_malformed(1, "coh_leave_disable", stop);
  if (stop < 0) return;
  repeat (100) @(posedge clk);
  link_expect_failed(1, LINK_REASON_MALFORMED);
  leave_host_failed(1, stop);
  `JPM_LEAVE_DO(1, flush_requests())
  model.abandon_host(1);
  started = cycle;
  forever begin
    apb_write(link_reg(1, LINK_PORT_CTRL), LINK_CTRL_RESTART);
    apb_read(link_reg(1, LINK_PORT_RESTART), result);
    if (result[1:0] == 2'd1) break;
    if (cycle - started > LEAVE_RESTART_WAIT) begin
      fail($sformatf("restart of failed member host 1 with 0x2 refused for %0d cycles (%h)", LEAVE_RESTART_WAIT,
                     result));
      return;
    end
    repeat (64) @(posedge clk);
  end
  coh.host_restarted(1);
  apb_read(link_reg(1, LINK_PORT_CTRL), value);
  if (value[0]) fail("ENABLE of failed member host 1 reads 1 after its restart request");
  leave_wait_port(1, LINK_STATE_DISABLED, "host 1 after its restart");

  // The other members' accesses complete without a snoop of host 1
  coh_mark_counters();
  coh_load_own_check(0, coh_line(0, slot, 3), '0, "host 0 RD_OWN of a line host 1 read");
  coh_load_own_check(0, coh_line(0, slot, 2), '0, "host 0 RD_OWN of another line host 1 read");
  coh_expect_snoops('{-1, 0, -1, -1}, "accesses after host 1's restart");

  link_stop_traffic();
  drain_and_check();
  coh.final_check();
  begin
    int expected[CK_KINDS];
    foreach (expected[k]) expected[k] = 0;
    leave_accept_reports(expected, "disabled member");
  end
  coh_expect_quiet_queues(4'b1101, "disabled member");
endtask

task automatic run_coh_leave_test(string name, output bit handled);
  handled = 1;
  case (name)
    "coh_crash_dirty": test_coh_crash_dirty();
    "coh_leave_rejoin": test_coh_leave_rejoin();
    "coh_misbehave": test_coh_misbehave();
    "coh_retrain_member": test_coh_retrain_member();
    "coh_model_crash_queued": test_coh_model_crash_queued();
    "coh_model_crash_writeback": test_coh_model_crash_writeback();
    "coh_model_leave_snoop": test_coh_model_leave_snoop();
    "coh_model_leave_last_writeback": test_coh_model_leave_last_writeback();
    "coh_leave_wb_flood": test_coh_leave_wb_flood();
    "coh_leave_disable": test_coh_leave_disable();
    default: run_coh_lost_test(name, handled);
  endcase
endtask

`undef JPM_LEAVE_DO
`undef JPM_LEAVE_GET
