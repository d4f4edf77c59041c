// Shared-extent error cases for the coverage run

localparam int COV_FILTER_WAY_W = 36;
localparam int COV_FILTER_WAYS = 8;
localparam int COV_FILTER_SETS = 512;
localparam int COV_STARVE_TICKS = 2;
localparam int COV_STARVE_DEFAULT = 64;

`define JPM_COV_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

// Wait for the block to stop a member's port, check its reason and let the testbench forget the host
task automatic cov_expect_stop(int host, longint started, int reason, string what);
  longint stop;
  link_wait_stop(host, started, 20000, stop);
  if (stop < 0) return;
  progress($sformatf("%s: host %0d port stopped transmitting in cycle %0d", what, host, stop));
  repeat (100) @(posedge clk);
  link_expect_failed(host, reason);
  coh.host_failed(host, stop);
  `JPM_COV_DO(host, flush_requests())
  model.abandon_host(host);
  link_wait_down(host, 2000);
endtask

// Host 1 returns a class-C credit for a BI_SNP it never received
task automatic test_cov_snoop_credits();
  /*verilator no_inline_task*/
  int slot;
  bit [1:0] status;
  bit [511:0] data = coh_data(0);
  longint started;
  coh_bring_up(4'b0011);
  coh_private_all();
  coh_share(4'b0011, 4'b0000, slot);

  // Host 1 holds line 0 S
  coh_cache(0).write(coh_line(0, slot, 0), data, '1, status);
  if (status != TB_ST_OK) fail($sformatf("write of line 0 got status %0d", status));
  coh_load_check(1, coh_line(1, slot, 0), data, "host 1 read of line 0");

  progress("host 1 returns one class-C credit more than the BI_SNPs it received");
  started = cycle;
  `JPM_COV_DO(1, overrun_credits(3))
  link_reads(1, 8);
  cov_expect_stop(1, started, LINK_REASON_CREDITS, "class-C credit return");

  // The snoop of the failed sharer counts as answered, so host 0 gets the line E with its data
  coh_load_own_check(0, coh_line(0, slot, 0), data, "host 0 RD_OWN after host 1's fail-stop");
  drain_and_check();
  check_port_active(0);
endtask

// Host 1 keeps its class-C credits with a snoop limit of one, so its second BI_SNP starves
task automatic test_cov_snoop_starved();
  /*verilator no_inline_task*/
  int slot;
  int id;
  bit [1:0] status;
  bit [511:0] data[2];
  bit [511:0] fresh = coh_data(0);
  longint started;
  jpm_tb_cache_pkg::jpm_tb_cache writer;
  `JPM_COV_DO(1, set_snoop_limit(1))
  coh_bring_up(4'b0011);
  coh_private_all();
  coh_share(4'b0011, 4'b0000, slot);
  writer = coh_cache(0);

  // Host 1 holds lines 0 and 1 S
  for (int offset = 0; offset < 2; offset++) begin
    data[offset] = coh_data(0);
    writer.write(coh_line(0, slot, offset), data[offset], '1, status);
    if (status != TB_ST_OK) fail($sformatf("write of line %0d got status %0d", offset, status));
    coh_load_check(1, coh_line(1, slot, offset), data[offset], "host 1 read");
  end

  // The first write's BI_SNP takes host 1's one credit, which host 1 never returns
  apb_write(REG_STARVE_LIMIT, COV_STARVE_TICKS);
  `JPM_COV_DO(1, hold_snoop_credits(1))
  writer.write(coh_line(0, slot, 0), fresh, '1, status);
  if (status != TB_ST_OK) fail($sformatf("uncached write of line 0 got status %0d", status));
  progress("host 1 answered the snoop of line 0 and keeps its class-C credit");

  started = cycle;
  id = writer.post_write(coh_line(0, slot, 1), fresh, '1);
  cov_expect_stop(1, started, LINK_REASON_STARVED, "starved BI_SNP");
  coh_wait_op(0, id, 20000, "uncached write of line 1");
  if (writer.op_done(id) && writer.op_status(id) != TB_ST_OK)
    fail($sformatf("uncached write of line 1 got status %0d", writer.op_status(id)));
  writer.forget(id);
  coh_load_check(0, coh_line(0, slot, 1), fresh, "host 0 read of line 1 after the fail-stop");

  apb_write(REG_STARVE_LIMIT, COV_STARVE_DEFAULT);
  drain_and_check();
  check_port_active(0);
endtask

// Double-bit errors in every way of the set of a shared line, found by a lookup: coherence is lost
task automatic cov_lose_coherence(output int slot);
  int codes[$];
  bit [39:0] addrs[$];
  bit [1:0] status;
  bit [31:0] value;
  bit [511:0] data = coh_data(0);
  bit [511:0] seen;
  bit [COV_FILTER_WAYS*COV_FILTER_WAY_W-1:0] pattern = '0;
  longint device_line;
  longint started;
  int slice;
  int set;
  int found = 0;
  coh_bring_up(4'b0011);
  coh_private_all();
  coh_share(4'b0011, 4'b0000, slot);
  coh_cache(0).write(coh_line(0, slot, 0), data, '1, status);
  if (status != TB_ST_OK) fail($sformatf("write of line 0 got status %0d", status));
  coh_load_check(1, coh_line(1, slot, 0), data, "host 1 read of line 0");

  // Flip two bits of every way in the set of line 0 at its next read
  device_line = coh_device_line(slot, 0);
  slice = int'((device_line >> 2) & 3);
  set = int'((((device_line >> 4) << 2) | (device_line & 3)) % COV_FILTER_SETS);
  for (int way = 0; way < COV_FILTER_WAYS; way++) pattern[way*COV_FILTER_WAY_W+:2] = 2'b11;
  coh_clear_all_records();
  case (slice)
    0: u_dut.u_coh.g_slice[0].u_slice.u_ram.flip_next_read(pattern, set);
    1: u_dut.u_coh.g_slice[1].u_slice.u_ram.flip_next_read(pattern, set);
    2: u_dut.u_coh.g_slice[2].u_slice.u_ram.flip_next_read(pattern, set);
    default: u_dut.u_coh.g_slice[3].u_slice.u_ram.flip_next_read(pattern, set);
  endcase
  progress($sformatf("double-bit errors in every way of set %0d of slice %0d", set, slice));

  // The lookup of host 0's RD_OWN finds them: ERROR, and nobody snooped
  coh_mark_counters();
  coh_cache(0).own_load_pct = 100;
  coh_cache(0).load(coh_line(0, slot, 0), seen, status);
  coh_cache(0).own_load_pct = 0;
  if (status != TB_ST_ERROR) fail($sformatf("RD_OWN after the double-bit error got status %0d, expected ERROR", status));
  coh_expect_snoops('{0, 0, 0, 0}, "RD_OWN with coherence lost");
  apb_read(COH_REG_STATUS, value);
  if (!value[8]) fail($sformatf("COH_STATUS reads %h, LOST not set", value));

  // One code 20 names the set and the slice
  coh_pop_records(ERRQ_GLOBAL, codes, addrs);
  foreach (codes[n]) begin
    progress($sformatf("global record code %0d address %h", codes[n], addrs[n]));
    if (codes[n] != 20) continue;
    found++;
    if (int'(addrs[n][8:0]) != set || int'(addrs[n][11:10]) != slice)
      fail($sformatf("code 20 names set %0d slice %0d, expected set %0d slice %0d", addrs[n][8:0], addrs[n][11:10],
                     set, slice));
  end
  if (found != 1) fail($sformatf("%0d records of code 20, expected 1", found));

  // A MAP with SHARED is refused while coherence is lost
  apb_write(REG_EXT_HOST, 32'd2);
  apb_write(REG_EXT_INDEX, 32'(coh_index(2, slot)));
  apb_write(REG_EXT_DEV, 32'(coh_slot_dev[slot]));
  apb_write(REG_EXT_RW, 32'd1);
  apb_write(REG_EXT_CMD, 32'(CMD_MAP) | COH_CMD_SHARED);
  started = cycle;
  do apb_read(REG_EXT_STATUS, value); while ((value & EXT_STATUS_BUSY) && cycle - started < 10000);
  if (value[2:1] != 2'(EXT_RESULT_REFUSED))
    fail($sformatf("MAP with SHARED while LOST: EXT_STATUS %h, expected REFUSED", value));
endtask

task automatic test_cov_filter_double_bit();
  /*verilator no_inline_task*/
  int slot;
  cov_lose_coherence(slot);
  drain_and_check();
  for (int h = 0; h < HOSTS; h++) check_port_active(h);
endtask

// Once every member has left, the filter is cleared and LOST falls, with every link and port left as it was
task automatic test_cov_filter_clear();
  /*verilator no_inline_task*/
  int slot;
  int again;
  bit [1:0] status;
  bit [31:0] value;
  bit [511:0] data = coh_data(0);
  longint started;
  longint cycles;
  bit accepted;
  cov_lose_coherence(slot);

  // Drop every line, as the hosts must once coherence is lost, and tell the checker
  for (int h = 0; h < 2; h++) coh_cache(h).drop_all();
  foreach (coh.view[line]) begin
    view_t entry = coh.view[line];
    if ((line >> (model.extent_log2 - 6)) != coh_slot_dev[slot]) continue;
    for (int h = 0; h < 2; h++) begin
      entry.state[h] = HOLD_I;
      entry.recorded[h] = 0;
    end
    coh.view[line] = entry;
  end

  // Let both members leave, and wait for the filter to be cleared
  for (int h = 0; h < 2; h++) begin
    started = cycle;
    leave_unmap(h, slot, accepted);
    if (accepted) leave_wait_end(h, slot, started, cycles);
  end
  started = cycle;
  do begin
    apb_read(COH_REG_STATUS, value);
    if (cycle - started > 20000) break;
  end while (value[9:8] != 0);
  progress($sformatf("COH_STATUS %h %0d cycles after the last leave", value, cycle - started));
  if (value[9:8] != 0) fail($sformatf("COH_STATUS reads %h 20,000 cycles after the last member left", value));
  apb_read(REG_STATUS, value);
  if (!value[0]) fail($sformatf("STATUS reads %h after the filter was cleared, INIT_DONE low", value));

  // Clearing the filter leaves every link and port as it was
  for (int h = 0; h < HOSTS; h++) begin
    int retrains;
    case (h)
      0: retrains = g_host[0].u_host.retrains;
      1: retrains = g_host[1].u_host.retrains;
      2: retrains = g_host[2].u_host.retrains;
      default: retrains = g_host[3].u_host.retrains;
    endcase
    apb_read(link_reg(h, LINK_PORT_RETRAINS), value);
    if (retrains != 0 || value != 0)
      fail($sformatf("host %0d: %0d retrains at the agent, %0d at the port, after the filter was cleared", h,
                     retrains, value));
    check_port_active(h);
  end

  // Sharing works again
  coh_share(4'b0011, 4'b0000, again);
  coh_cache(0).write(coh_line(0, again, 0), data, '1, status);
  if (status != TB_ST_OK) fail($sformatf("write after the filter was cleared got status %0d", status));
  coh_load_check(1, coh_line(1, again, 0), data, "host 1 read after the filter was cleared");
  drain_and_check();
endtask

// A read and an uncached write of a LEAVING member, held open by its slow snoop answer: ERROR and code 18
task automatic test_cov_leaving_request();
  /*verilator no_inline_task*/
  int slot;
  int ids[2];
  bit accepted;
  bit [1:0] status;
  bit [511:0] data = coh_data(0);
  bit [39:0] refused[$];
  longint started;
  longint cycles;
  jpm_tb_cache_pkg::jpm_tb_cache leaver;
  coh_bring_up(4'b0011);
  coh_private_all();
  coh_share(4'b0011, 4'b0000, slot);
  leaver = coh_cache(0);
  leaver.store(coh_line(0, slot, 0), data, '1, status);
  if (status != TB_ST_OK) fail($sformatf("host 0 store of line 0 got status %0d", status));
  coh_clear_all_records();

  // The sweep's snoop of line 0 waits 200 cycles for its answer, so host 0 stays LEAVING meanwhile
  leaver.set_answer_delay(200, 200);
  started = cycle;
  leave_unmap(0, slot, accepted);
  if (!accepted) return;
  refused = {coh_line(0, slot, 1), coh_line(0, slot, 2)};
  ids[0] = leaver.post_raw(TB_OP_RD_REQ, refused[0]);
  ids[1] = leaver.post_raw(TB_OP_WR_FULL, refused[1], coh_data(0), '1);
  progress("host 0 is LEAVING and sends RD_REQ and WR_FULL");
  leave_wait_end(0, slot, started, cycles);
  progress($sformatf("leave of host 0 ended after %0d cycles", cycles));
  foreach (ids[n]) leave_expect_raw(0, ids[n], TB_ST_ERROR, 0, '0, $sformatf("request %0d while LEAVING", n));
  leave_expect_leaving_records(0, refused, "requests while LEAVING");
  leaver.set_answer_delay(0, 0);

  // The sweep wrote host 0's dirty line, which host 1 now reads
  coh_load_check(1, coh_line(1, slot, 0), data, "host 1 read after the leave");
  drain_and_check();
endtask

task automatic run_cov_test(string name, output bit handled);
  handled = 1;
  case (name)
    "cov_snoop_credits": test_cov_snoop_credits();
    "cov_snoop_starved": test_cov_snoop_starved();
    "cov_filter_double_bit": test_cov_filter_double_bit();
    "cov_filter_clear": test_cov_filter_clear();
    "cov_leaving_request": test_cov_leaving_request();
    default: handled = 0;
  endcase
endtask

`undef JPM_COV_DO
