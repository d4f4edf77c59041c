// Shared-extent tests

// Registers of shared extents
localparam bit [11:0] COH_REG_MEMBER0 = 12'h030;
localparam bit [11:0] COH_REG_STATUS = 12'h0C0;
localparam bit [11:0] COH_REG_EVICTIONS = 12'h0C4;
localparam bit [11:0] COH_REG_POISONS = 12'h0C8;
localparam bit [11:0] COH_HOST_BASE = 12'h300;
localparam bit [11:0] COH_HOST_STATUS_REG = 12'h000;
localparam bit [11:0] COH_HOST_SNOOPS = 12'h004;
localparam bit [11:0] COH_HOST_SNOOP_DATA = 12'h008;
localparam bit [11:0] COH_HOST_STALE_WBS = 12'h00C;
localparam bit [31:0] COH_CMD_SHARED = 32'h4;
localparam int COH_STATE_SHARED = 5;
localparam int COH_TABLE_ENTRIES = 64;

// The host agents sit in a generate loop, so each access names its instance
`define JPM_COH_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

// Counter snapshot: snoops, snoop data and stale write-backs of each host, then evictions
localparam int COH_CTR_SNOOPS = 0;
localparam int COH_CTR_DATA = 4;
localparam int COH_CTR_STALE = 8;
localparam int COH_CTR_EVICT = 12;
localparam int COH_COUNTERS = 13;

// Shared extents mapped by these tests, by slot
localparam int COH_SLOTS = 64;
localparam int COH_FIRST_DEV = 300;
localparam int COH_FIRST_INDEX = 32;

// Lines a test reads in its figures
localparam int COH_ALL_TAGS_LAST = 247;

int coh_slot_dev[COH_SLOTS];
bit [3:0] coh_slot_members[COH_SLOTS];
int coh_slot_count = 0;
longint coh_mark[COH_COUNTERS];

function automatic jpm_tb_cache_pkg::jpm_tb_cache coh_cache(int host);
  case (host)
    0: return g_host[0].u_host.cache;
    1: return g_host[1].u_host.cache;
    2: return g_host[2].u_host.cache;
    default: return g_host[3].u_host.cache;
  endcase
endfunction

function automatic bit [11:0] coh_host_reg(int host, bit [11:0] offset);
  return COH_HOST_BASE + 12'h010 * 12'(host) + offset;
endfunction

// Host extent index of a host in a shared slot, different on every host
function automatic int coh_index(int host, int slot);
  return COH_FIRST_INDEX + 4 * slot + host;
endfunction

function automatic bit [39:0] coh_line(int host, int slot, int offset);
  return model.host_line(coh_index(host, slot), offset);
endfunction

function automatic longint coh_device_line(int slot, int offset);
  return (longint'(coh_slot_dev[slot]) << (EXTENT_LOG2 - 6)) | longint'(offset);
endfunction

// Offset of the n-th line of an extent on one AXI port, so that lines of one slice share a filter set
function automatic int coh_slice_offset(int slice, int n);
  return 16 * (n / 4) + 4 * slice + n % 4;
endfunction

function automatic bit [511:0] coh_data(int host);
  line_data_t data;
  for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom();
  return model.sign_data(host, data);
endfunction

function automatic bit [63:0] coh_mask();
  bit [63:0] mask = {$urandom(), $urandom()};
  if (mask == '0 || mask == '1) mask = 64'h00FF_0F0F_F0F0_FF00;
  return mask;
endfunction

function automatic bit [511:0] coh_merge(bit [511:0] old, bit [511:0] data, bit [63:0] mask);
  bit [511:0] merged = old;
  for (int b = 0; b < 64; b++) if (mask[b]) merged[8*b+:8] = data[8*b+:8];
  return merged;
endfunction

// Registers
task automatic coh_read_counters(output longint values[COH_COUNTERS]);
  bit [31:0] value;
  for (int h = 0; h < HOSTS; h++) begin
    apb_read(coh_host_reg(h, COH_HOST_SNOOPS), value);
    values[COH_CTR_SNOOPS+h] = value;
    apb_read(coh_host_reg(h, COH_HOST_SNOOP_DATA), value);
    values[COH_CTR_DATA+h] = value;
    apb_read(coh_host_reg(h, COH_HOST_STALE_WBS), value);
    values[COH_CTR_STALE+h] = value;
  end
  apb_read(COH_REG_EVICTIONS, value);
  values[COH_CTR_EVICT] = value;
endtask

task automatic coh_mark_counters();
  coh_read_counters(coh_mark);
endtask

// Counter changes since the last mark
task automatic coh_counter_deltas(output longint deltas[COH_COUNTERS]);
  longint now[COH_COUNTERS];
  coh_read_counters(now);
  for (int n = 0; n < COH_COUNTERS; n++) deltas[n] = now[n] - coh_mark[n];
endtask

function automatic string coh_deltas_text(longint deltas[COH_COUNTERS]);
  return $sformatf("snoops %0d/%0d/%0d/%0d, snoop data %0d/%0d/%0d/%0d, stale WBs %0d/%0d/%0d/%0d, evictions %0d",
                   deltas[0], deltas[1], deltas[2], deltas[3], deltas[4], deltas[5], deltas[6], deltas[7],
                   deltas[8], deltas[9], deltas[10], deltas[11], deltas[12]);
endfunction

// Compare the snoops of each host since the mark with what the case needs
task automatic coh_expect_snoops(int expected[HOSTS], string what);
  longint deltas[COH_COUNTERS];
  coh_counter_deltas(deltas);
  for (int h = 0; h < HOSTS; h++) begin
    if (expected[h] >= 0 && deltas[COH_CTR_SNOOPS+h] != expected[h])
      fail($sformatf("%s: %0d snoops of host %0d, expected %0d (%s)", what, deltas[COH_CTR_SNOOPS+h], h,
                     expected[h], coh_deltas_text(deltas)));
  end
endtask

// Bring the hosts up on a block that implements shared extents
task automatic coh_bring_up(bit [HOSTS-1:0] mask);
  bit [31:0] value;
  apb_read(REG_VERSION, value);
  progress($sformatf("VERSION %h", value));
  if (value[15:0] == 0) fail("VERSION minor is 0: the block does not implement shared extents");
  bring_up(mask);
  apb_read(COH_REG_STATUS, value);
  if (value[9]) fail("COH_STATUS.CLEARING still set after INIT_DONE");
  if (value[8]) fail("COH_STATUS.LOST set after reset");
  if (value[6:0] != 0) fail($sformatf("COH_STATUS.SHARED_ENTRIES reads %0d after reset", value[6:0]));
  for (int h = 0; h < HOSTS; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
    cache.set_extent_log2(EXTENT_LOG2);
    cache.keep_log = 1;
  end
  coh_slot_count = 0;
endtask

// One extent command with SHARED as given, its result compared with what the test expects
task automatic coh_command(extent_command_e op, bit shared, int host, int index, int device_extent, bit rw,
                           bit expected, string what);
  bit [31:0] status;
  longint start = cycle;
  bit accepted;
  if (op == CMD_MAP && shared) begin
    if (model.shared_map_accepted(host, index, device_extent) != expected)
      fail($sformatf("%s: the reference model expects %s", what, expected ? "REFUSED" : "OK"));
    model.begin_map(host, index);
  end
  apb_write(REG_EXT_HOST, 32'(host));
  apb_write(REG_EXT_INDEX, 32'(index));
  apb_write(REG_EXT_DEV, 32'(device_extent));
  apb_write(REG_EXT_RW, 32'(rw));
  apb_write(REG_EXT_CMD, 32'(op) | (shared ? COH_CMD_SHARED : 32'h0));
  do begin
    apb_read(REG_EXT_STATUS, status);
    if (cycle - start > 100000) begin
      fail($sformatf("%s: command still busy", what));
      return;
    end
  end while (status & EXT_STATUS_BUSY);
  accepted = status[2:1] == 2'(EXT_RESULT_OK);
  if (op == CMD_MAP && shared) model.end_shared_map(host, index, device_extent, rw, accepted);
  if (status[2:1] != (expected ? 2'(EXT_RESULT_OK) : 2'(EXT_RESULT_REFUSED)))
    fail($sformatf("%s: RESULT %0d, expected %s", what, status[2:1], expected ? "OK" : "REFUSED"));
  if (status[5:4] != 2'(op)) fail($sformatf("%s: EXT_STATUS.OP reads %0d", what, status[5:4]));
  if (status[6] != shared) fail($sformatf("%s: EXT_STATUS.SHARED reads %0d", what, status[6]));
endtask

// Zero a DIRTY extent and wait for CLEAN, keeping the model in step
task automatic coh_make_clean(int device_extent);
  extent_state_e state;
  int owner_host;
  int owner_index;
  bit accepted;
  extent_state(device_extent, state, owner_host, owner_index);
  if (state == XS_DIRTY) begin
    ext_command(CMD_ZERO, 0, 0, device_extent, 0, accepted);
    if (accepted) model.zero_started(device_extent);
  end
  wait_extent_state(device_extent, XS_CLEAN, 200000);
  model.extent_clean(device_extent);
endtask

// Share a new slot among the hosts in the mask, read-write unless named in ro
task automatic coh_share(bit [HOSTS-1:0] mask, bit [HOSTS-1:0] ro, output int slot);
  slot = coh_slot_count++;
  coh_slot_dev[slot] = COH_FIRST_DEV + slot;
  coh_slot_members[slot] = mask;
  for (int h = 0; h < HOSTS; h++) begin
    if (!mask[h]) continue;
    map_shared(h, coh_index(h, slot), coh_slot_dev[slot], !ro[h]);
    coh_cache(h).add_member(coh_index(h, slot));
  end
endtask

// Several slots at once: start every zero-fill before the first MAP
task automatic coh_share_many(bit [HOSTS-1:0] mask, int count, output int first);
  first = coh_slot_count;
  for (int n = 0; n < count; n++) begin
    extent_state_e state;
    int owner_host;
    int owner_index;
    bit accepted;
    int device_extent = COH_FIRST_DEV + first + n;
    extent_state(device_extent, state, owner_host, owner_index);
    if (state != XS_DIRTY) continue;
    ext_command(CMD_ZERO, 0, 0, device_extent, 0, accepted);
    if (accepted) model.zero_started(device_extent);
  end
  for (int n = 0; n < count; n++) begin
    int slot;
    coh_share(mask, 4'b0000, slot);
  end
  progress($sformatf("%0d shared extents on hosts %b, slots %0d to %0d", count, mask, first, first + count - 1));
endtask

// Cache operations
task automatic coh_wait_op(int host, int id, longint max_cycles, string what);
  longint start = cycle;
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  while (!cache.op_done(id)) begin
    if (cycle - start > max_cycles) begin
      fail($sformatf("%s: host %0d operation not done after %0d cycles", what, host, max_cycles));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic coh_wait_idle(bit [HOSTS-1:0] mask, longint max_cycles, string what);
  longint start = cycle;
  for (int h = 0; h < HOSTS; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
    if (!mask[h]) continue;
    while (!cache.idle()) begin
      if (cycle - start > max_cycles) begin
        fail($sformatf("%s: host %0d cache still busy after %0d cycles, %0d outstanding", what, h, max_cycles,
                       cache.outstanding()));
        return;
      end
      @(posedge clk);
    end
  end
endtask

// Load through the cache and compare with the line the test expects
task automatic coh_load_check(int host, bit [39:0] line, bit [511:0] expected, string what);
  bit [511:0] data;
  bit [1:0] status;
  coh_cache(host).load(line, data, status);
  if (status != TB_ST_OK) fail($sformatf("%s: host %0d load of %h got status %0d", what, host, line, status));
  else if (data != expected)
    fail($sformatf("%s: host %0d load of %h\n  seen     %h\n  expected %h", what, host, line, data, expected));
endtask

task automatic coh_load_own_check(int host, bit [39:0] line, bit [511:0] expected, string what);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  int keep = cache.own_load_pct;
  cache.own_load_pct = 100;
  coh_load_check(host, line, expected, what);
  cache.own_load_pct = keep;
endtask

// Event log of one host
function automatic int coh_find(int host, jpm_tb_cache_pkg::tb_coh_event_e kind, bit [39:0] line,
                                longint after_serial);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  foreach (cache.log[i]) begin
    if (cache.log[i].kind == kind && cache.log[i].addr == line && cache.log[i].serial > after_serial) return i;
  end
  return -1;
endfunction

function automatic int coh_count_events(int host, jpm_tb_cache_pkg::tb_coh_event_e kind, bit [39:0] line);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  int count = 0;
  foreach (cache.log[i]) if (cache.log[i].kind == kind && cache.log[i].addr == line) count++;
  return count;
endfunction

function automatic jpm_tb_cache_pkg::tb_coh_event_t coh_logged(int host, int position);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  return cache.log[position];
endfunction

function automatic void coh_keep_logs(bit on);
  for (int h = 0; h < HOSTS; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
    cache.keep_log = on;
    cache.log.delete();
  end
endfunction

function automatic void coh_clear_logs();
  for (int h = 0; h < HOSTS; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
    cache.log.delete();
  end
endfunction

// Every recorded holder must be snooped: the writer writes each line uncached, and every reader must then load
// the new value, which a cache that kept a copy with no filter record would not do
task automatic coh_probe(int slot, int offsets[$], int writer, bit [HOSTS-1:0] readers, string what);
  bit [511:0] written[$];
  int ids[$];
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(writer);
  foreach (offsets[n]) begin
    bit [511:0] data = coh_data(writer);
    written.push_back(data);
    ids.push_back(cache.post_write(coh_line(writer, slot, offsets[n]), data, '1));
  end
  foreach (ids[n]) begin
    coh_wait_op(writer, ids[n], 20000, what);
    if (cache.op_status(ids[n]) != TB_ST_OK)
      fail($sformatf("%s: probe write of offset %0d got status %0d", what, offsets[n], cache.op_status(ids[n])));
  end
  for (int h = 0; h < HOSTS; h++) begin
    if (!readers[h]) continue;
    foreach (offsets[n]) coh_load_check(h, coh_line(h, slot, offsets[n]), written[n], {what, ", probe read"});
  end
endtask

// Hosts' class-A and class-B grants to the block, sent in CONFIG
task automatic coh_credit_limits(int host, int completions, int read_data);
  `JPM_COH_DO(host, set_credit_limits(completions, read_data))
endtask

task automatic coh_hold_credits(int host, bit on);
  `JPM_COH_DO(host, hold_credits(on))
endtask

// MAP with SHARED against the specification's table, and the registers that show membership
task automatic test_coh_map_shared();
  /*verilator no_inline_task*/
  bit [31:0] value;
  int first_dev = COH_FIRST_DEV;
  int full_first = COH_FIRST_DEV + 8;
  coh_bring_up(4'b1111);

  progress("MAP with SHARED of a DIRTY extent");
  coh_command(CMD_MAP, 1, 0, 40, first_dev, 1, 0, "MAP SHARED of a DIRTY extent");
  coh_make_clean(first_dev);

  progress("first member of a CLEAN extent");
  coh_command(CMD_MAP, 1, 0, 40, first_dev, 1, 1, "MAP SHARED, first member");
  coh_check_state(first_dev, 4'b0001);
  coh_check_member(first_dev, 0, 1, 1, 40);
  coh_check_member(first_dev, 1, 0, 0, 0);
  coh_check_entries(1);

  progress("more members, one read-only");
  coh_command(CMD_MAP, 1, 1, 41, first_dev, 0, 1, "MAP SHARED, read-only member");
  coh_command(CMD_MAP, 1, 2, 40, first_dev, 1, 1, "MAP SHARED, third member at the first one's index");
  coh_check_state(first_dev, 4'b0111);
  coh_check_member(first_dev, 1, 1, 0, 41);
  coh_check_member(first_dev, 2, 1, 1, 40);
  coh_check_entries(1);

  progress("refused: a member again, an index in use, private commands on a SHARED extent");
  coh_command(CMD_MAP, 1, 1, 42, first_dev, 1, 0, "MAP SHARED of a host already a member");
  coh_command(CMD_MAP, 1, 3, 42, first_dev, 1, 1, "MAP SHARED of the fourth member");
  coh_make_clean(first_dev + 1);
  coh_command(CMD_MAP, 1, 3, 42, first_dev + 1, 1, 0, "MAP SHARED at an index already valid");
  coh_command(CMD_MAP, 0, 3, 43, first_dev, 1, 0, "private MAP of a SHARED extent");
  coh_command(CMD_ZERO, 0, 3, 43, first_dev, 1, 0, "ZERO of a SHARED extent");
  coh_check_state(first_dev, 4'b1111);
  coh_check_entries(1);

  progress("refused: MAP with SHARED of an OWNED extent");
  map_extent(0, 1, first_dev + 2, 1);
  coh_command(CMD_MAP, 1, 1, 44, first_dev + 2, 1, 0, "MAP SHARED of an OWNED extent");
  coh_check_owned(first_dev + 2, 0, 1);

  progress("a second shared extent from a CLEAN one");
  coh_command(CMD_MAP, 1, 3, 45, first_dev + 1, 0, 1, "MAP SHARED of a second extent");
  coh_check_state(first_dev + 1, 4'b1000);
  coh_check_member(first_dev + 1, 3, 1, 0, 45);
  coh_check_entries(2);

  // Fill the shared-extent table, then a CLEAN extent must be refused while a new member still joins
  progress("fill the shared-extent table");
  for (int n = 0; n < COH_TABLE_ENTRIES - 2; n++) begin
    extent_state_e state;
    int owner_host;
    int owner_index;
    bit accepted;
    extent_state(full_first + n, state, owner_host, owner_index);
    if (state == XS_DIRTY) begin
      ext_command(CMD_ZERO, 0, 0, full_first + n, 0, accepted);
      if (accepted) model.zero_started(full_first + n);
    end
  end
  for (int n = 0; n < COH_TABLE_ENTRIES - 2; n++) begin
    coh_make_clean(full_first + n);
    coh_command(CMD_MAP, 1, 0, 100 + n, full_first + n, 1, 1, $sformatf("MAP SHARED into table entry %0d", n + 2));
  end
  coh_check_entries(COH_TABLE_ENTRIES);
  coh_make_clean(full_first + COH_TABLE_ENTRIES);
  coh_command(CMD_MAP, 1, 0, 99, full_first + COH_TABLE_ENTRIES, 1, 0, "MAP SHARED with the table full");
  coh_check_clean(full_first + COH_TABLE_ENTRIES);
  coh_command(CMD_MAP, 1, 1, 99, full_first, 1, 1, "new member of a shared extent with the table full");
  coh_check_state(full_first, 4'b0011);
  coh_check_entries(COH_TABLE_ENTRIES);

  // The MAP took its place in the host's stream: a read of the new member gets the zero-filled line
  progress("members read the zero-filled lines");
  for (int h = 0; h < HOSTS; h++) coh_cache(h).add_member(h == 1 ? 41 : h == 3 ? 42 : 40);
  coh_cache(1).add_member(99);
  coh_cache(0).add_member(100);
  for (int offset = 0; offset < 4; offset++) begin
    coh_load_check(0, model.host_line(40, offset), '0, "member 0");
    coh_load_check(1, model.host_line(41, offset), '0, "read-only member 1");
    coh_load_check(1, model.host_line(99, offset), '0, "member 1 of the last extent");
    coh_load_check(0, model.host_line(100, offset), '0, "member 0 of the last extent");
  end
  check_port_active(0);
  check_port_active(1);
endtask

task automatic coh_check_state(int device_extent, bit [3:0] members);
  bit [31:0] value;
  apb_write(REG_EXT_QUERY, 32'(device_extent));
  apb_read(REG_EXT_STATE, value);
  if (int'(value[2:0]) != COH_STATE_SHARED || value[27:24] != members || value[31:28] != 0 ||
      value[5:4] != 0 || value[18:8] != 0 || value[20] != 0)
    fail($sformatf("extent %0d: EXT_STATE %h, expected SHARED with members %b and no LEAVING, HOST, INDEX or RW",
                   device_extent, value, members));
endtask

task automatic coh_check_member(int device_extent, int host, bit member, bit rw, int index);
  bit [31:0] value;
  bit [31:0] expected = member ? (32'h1 | (rw ? 32'h4 : 32'h0) | (32'(index) << 8)) : 32'h0;
  apb_write(REG_EXT_QUERY, 32'(device_extent));
  apb_read(COH_REG_MEMBER0 + 12'(4 * host), value);
  if (value != expected)
    fail($sformatf("extent %0d: EXT_MEMBER%0d reads %h, expected %h", device_extent, host, value, expected));
endtask

task automatic coh_check_entries(int count);
  bit [31:0] value;
  apb_read(COH_REG_STATUS, value);
  if (int'(value[6:0]) != count) fail($sformatf("COH_STATUS.SHARED_ENTRIES reads %0d, expected %0d", value[6:0], count));
endtask

task automatic coh_check_owned(int device_extent, int host, int index);
  extent_state_e state;
  int owner_host;
  int owner_index;
  extent_state(device_extent, state, owner_host, owner_index);
  if (state != XS_OWNED || owner_host != host || owner_index != index)
    fail($sformatf("extent %0d: %s host %0d index %0d, expected OWNED by host %0d index %0d", device_extent,
                   state.name(), owner_host, owner_index, host, index));
endtask

task automatic coh_check_clean(int device_extent);
  extent_state_e state;
  int owner_host;
  int owner_index;
  extent_state(device_extent, state, owner_host, owner_index);
  if (state != XS_CLEAN) fail($sformatf("extent %0d: %s, expected CLEAN", device_extent, state.name()));
endtask


// Position of an event in a host's log, failing the case when it is missing
function automatic int coh_need(int host, jpm_tb_cache_pkg::tb_coh_event_e kind, bit [39:0] line, string what);
  int position = coh_find(host, kind, line, -1);
  if (position < 0) fail($sformatf("%s: host %0d logged no %s for line %h", what, host, kind.name(), line));
  return position;
endfunction

// A read and then an uncached write of the same line by one host, sent before the read's data returns.
// The write must snoop the writer after its RD_DATA, and leave no entry, so another host's RD_OWN snoops nobody
task automatic coh_read_then_write(bit own, bit partial, int rounds, int gap_step, string what);
  int slot;
  coh_bring_up(4'b0111);
  coh_share(4'b0111, 4'b0000, slot);
  for (int round = 0; round < rounds; round++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(0);
    jpm_tb_cache_pkg::tb_coh_event_t grant;
    jpm_tb_cache_pkg::tb_coh_event_t snoop;
    jpm_tb_cache_pkg::tb_coh_event_t written;
    jpm_tb_cache_pkg::tb_coh_event_t sent;
    bit dirty = own && round % 2 == 1;
    int offset = round % LINES_PER_EXTENT;
    int gap = gap_step * round % 64;
    bit [39:0] line = coh_line(0, slot, offset);
    bit [511:0] older = coh_data(2);
    bit [511:0] stored = coh_data(0);
    bit [63:0] store_mask = coh_mask();
    bit [511:0] data = coh_data(0);
    bit [63:0] mask = partial ? coh_mask() : '1;
    bit [511:0] held = dirty ? coh_merge(older, stored, store_mask) : older;
    bit [511:0] expected = coh_merge(held, data, mask);
    bit [1:0] status;
    int read_id;
    int write_id;
    int positions[4];
    string label = $sformatf("%s round %0d", what, round);

    // A known line, written by host 2
    coh_cache(2).write(coh_line(2, slot, offset), older, '1, status);
    if (status != TB_ST_OK) fail($sformatf("%s: setup write got status %0d", label, status));
    coh_wait_idle(4'b0111, 20000, label);
    coh_mark_counters();
    coh_clear_logs();
    progress($sformatf("%s: %s then %s, %0d cycles apart%s", label, own ? "RD_OWN" : "RD_REQ",
                       partial ? "WR_PART" : "WR_FULL", gap, dirty ? ", the line stored to on arrival" : ""));

    // The read through the cache, the write raw, since the cache would wait for the data
    cache.own_load_pct = own ? 100 : 0;
    read_id = dirty ? cache.post_store(line, stored, store_mask) : cache.post_load(line);
    repeat (gap) @(posedge clk);
    write_id = cache.post_raw(partial ? TB_OP_WR_PART : TB_OP_WR_FULL, line, data, mask);
    coh_wait_op(0, read_id, 20000, label);
    coh_wait_op(0, write_id, 20000, label);
    coh_wait_idle(4'b0001, 20000, label);
    cache.own_load_pct = 0;
    if (cache.op_status(read_id) != TB_ST_OK || cache.op_status(write_id) != TB_ST_OK)
      fail($sformatf("%s: read status %0d, write status %0d", label, cache.op_status(read_id),
                     cache.op_status(write_id)));
    if (cache.op_data(read_id) != (dirty ? held : older))
      fail($sformatf("%s: the read returned %h, expected %h", label, cache.op_data(read_id), dirty ? held : older));

    // The write left before the data came back, the snoop came after the data, and the CPL after the snoop
    positions[0] = coh_need(0, jpm_tb_cache_pkg::CE_RAW_SENT, line, label);
    positions[1] = coh_need(0, jpm_tb_cache_pkg::CE_GRANT, line, label);
    positions[2] = coh_need(0, jpm_tb_cache_pkg::CE_SNOOP, line, label);
    positions[3] = coh_need(0, jpm_tb_cache_pkg::CE_RAW_RSP, line, label);
    if (positions[0] >= 0 && positions[1] >= 0 && positions[2] >= 0 && positions[3] >= 0) begin
      sent = coh_logged(0, positions[0]);
      grant = coh_logged(0, positions[1]);
      snoop = coh_logged(0, positions[2]);
      written = coh_logged(0, positions[3]);
      if (sent.cycle >= grant.cycle)
        fail($sformatf("%s: the write left at cycle %0d, after the data at %0d; the case was not reached", label,
                       sent.cycle, grant.cycle));
      if (snoop.serial < grant.serial)
        fail($sformatf("%s: BI_SNP at cycle %0d came before the RD_DATA at %0d", label, snoop.cycle, grant.cycle));
      if (written.serial < snoop.serial)
        fail($sformatf("%s: the write's CPL at cycle %0d came before the BI_SNP at %0d", label, written.cycle,
                       snoop.cycle));
      if (snoop.opcode != (dirty ? TB_OP_BI_RSP_DATA : TB_OP_BI_RSP))
        fail($sformatf("%s: snoop answered with opcode %0d", label, snoop.opcode));
    end
    if (coh_count_events(0, jpm_tb_cache_pkg::CE_SNOOP, line) != 1)
      fail($sformatf("%s: %0d snoops of the writer", label, coh_count_events(0, jpm_tb_cache_pkg::CE_SNOOP, line)));
    if (cache.state_of(line) != jpm_tb_cache_pkg::TB_LS_I)
      fail($sformatf("%s: the writer still holds the line in state %s", label, cache.state_of(line).name()));
    coh_expect_snoops('{1, 0, 0, 0}, label);

    // The write freed the entry: RD_OWN of host 1 snoops nobody, then host 2's read snoops host 1 only
    coh_mark_counters();
    coh_load_own_check(1, coh_line(1, slot, offset), expected, {label, ", RD_OWN of host 1"});
    coh_expect_snoops('{0, 0, 0, 0}, {label, ", RD_OWN of host 1"});
    coh_load_check(2, coh_line(2, slot, offset), expected, {label, ", RD_REQ of host 2"});
    coh_expect_snoops('{0, 1, 0, 0}, {label, ", RD_REQ of host 2"});
  end
endtask

task automatic test_coh_own_then_partial();
  /*verilator no_inline_task*/
  coh_read_then_write(1, 1, 6, 10, "RD_OWN then WR_PART");
endtask

task automatic test_coh_read_then_full();
  /*verilator no_inline_task*/
  coh_read_then_write(0, 0, 6, 10, "RD_REQ then WR_FULL");
endtask

// The message model's counterexample sends both in one flit
task automatic test_coh_model_read_then_partial();
  /*verilator no_inline_task*/
  coh_read_then_write(0, 1, 4, 0, "RD_REQ and WR_PART in one flit");
endtask

task automatic test_coh_model_own_then_partial();
  /*verilator no_inline_task*/
  coh_read_then_write(1, 1, 4, 0, "RD_OWN and WR_PART in one flit");
endtask

// Consume a host's completion and read-data credits while it holds them
task automatic coh_use_credits(int host, int slot, int first_offset, int count, string what);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  int ids[$];
  for (int n = 0; n < count; n++) begin
    ids.push_back(cache.post_load(coh_line(host, slot, first_offset + n)));
    ids.push_back(cache.post_write(coh_line(host, slot, first_offset + count + n), coh_data(host), '1));
  end
  foreach (ids[n]) coh_wait_op(host, ids[n], 5000, what);
endtask

// Host 0 withholds its credits, so its response waits; the BI_SNP that host 1's request makes must still reach
// host 0 after that response (review case S11)
task automatic test_coh_own_credit_hold();
  /*verilator no_inline_task*/
  int slot;
  int hold_cycles = 3000;
  bit [511:0] stored = coh_data(0);
  bit [63:0] store_mask = coh_mask();
  bit [511:0] written = coh_data(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);
  int own_id;
  int read_id;
  int write_id;
  int other_id;
  int positions[3];
  longint deltas[COH_COUNTERS];
  coh_credit_limits(0, 2, 2);
  coh_bring_up(4'b0011);
  coh_share(4'b0011, 4'b0000, slot);

  progress("RD_OWN of host 0 with its read-data credits held, then RD_REQ of host 1");
  coh_hold_credits(0, 1);
  coh_use_credits(0, slot, 32, 2, "first credit use");
  coh_mark_counters();
  coh_clear_logs();
  own_id = cache0.post_store(coh_line(0, slot, 0), stored, store_mask);
  repeat (300) @(posedge clk);
  other_id = cache1.post_load(coh_line(1, slot, 0));
  repeat (hold_cycles) @(posedge clk);
  if (cache0.op_done(own_id) || cache1.op_done(other_id))
    fail("an operation completed although host 0's RD_DATA could not be sent");
  coh_counter_deltas(deltas);
  if (deltas[COH_CTR_SNOOPS] != 0 || coh_count_events(0, jpm_tb_cache_pkg::CE_SNOOP, coh_line(0, slot, 0)) != 0)
    fail("host 0 was snooped while its RD_DATA waited for credits");
  coh_hold_credits(0, 0);
  coh_wait_op(0, own_id, 10000, "RD_OWN after the hold");
  coh_wait_op(1, other_id, 10000, "RD_REQ after the hold");
  positions[0] = coh_need(0, jpm_tb_cache_pkg::CE_GRANT, coh_line(0, slot, 0), "RD_OWN");
  positions[1] = coh_need(0, jpm_tb_cache_pkg::CE_SNOOP, coh_line(0, slot, 0), "RD_OWN");
  if (positions[0] >= 0 && positions[1] >= 0) begin
    if (coh_logged(0, positions[1]).serial < coh_logged(0, positions[0]).serial)
      fail("host 0 received the BI_SNP before the RD_DATA of its RD_OWN");
    if (coh_logged(0, positions[1]).opcode != TB_OP_BI_RSP_DATA)
      fail("host 0 did not answer with its stored line");
  end
  if (cache1.op_data(other_id) != coh_merge('0, stored, store_mask) || cache1.op_status(other_id) != TB_ST_OK)
    fail($sformatf("host 1 read %h with status %0d, expected host 0's stored line", cache1.op_data(other_id),
                   cache1.op_status(other_id)));
  coh_expect_snoops('{1, 0, 0, 0}, "RD_OWN with credits held");

  progress("WR_FULL and RD_REQ of host 0 with both its credit kinds held, then RD_OWN of host 1");
  coh_hold_credits(0, 1);
  coh_use_credits(0, slot, 40, 2, "second credit use");
  coh_mark_counters();
  coh_clear_logs();
  write_id = cache0.post_raw(TB_OP_WR_FULL, coh_line(0, slot, 1), written, '1);
  read_id = cache0.post_load(coh_line(0, slot, 1));
  repeat (300) @(posedge clk);
  other_id = cache1.post_store(coh_line(1, slot, 1), coh_data(1), coh_mask());
  repeat (hold_cycles) @(posedge clk);
  if (cache0.op_done(write_id) || cache0.op_done(read_id) || cache1.op_done(other_id))
    fail("an operation completed although host 0's responses could not be sent");
  coh_counter_deltas(deltas);
  if (deltas[COH_CTR_SNOOPS] != 0) fail("host 0 was snooped while its responses waited for credits");
  coh_hold_credits(0, 0);
  coh_wait_op(0, write_id, 10000, "WR_FULL after the hold");
  coh_wait_op(0, read_id, 10000, "RD_REQ after the hold");
  coh_wait_op(1, other_id, 10000, "RD_OWN after the hold");
  positions[0] = coh_need(0, jpm_tb_cache_pkg::CE_RAW_RSP, coh_line(0, slot, 1), "WR_FULL");
  positions[1] = coh_need(0, jpm_tb_cache_pkg::CE_GRANT, coh_line(0, slot, 1), "RD_REQ");
  positions[2] = coh_need(0, jpm_tb_cache_pkg::CE_SNOOP, coh_line(0, slot, 1), "RD_REQ");
  if (positions[0] >= 0 && positions[1] >= 0 && positions[2] >= 0) begin
    if (coh_logged(0, positions[2]).serial < coh_logged(0, positions[0]).serial)
      fail("host 0 received the BI_SNP before the CPL of its WR_FULL");
    if (coh_logged(0, positions[2]).serial < coh_logged(0, positions[1]).serial)
      fail("host 0 received the BI_SNP before the RD_DATA of its RD_REQ");
  end
  if (cache0.op_data(read_id) != written) fail("host 0 did not read its own full write");
  if (cache1.op_status(other_id) != TB_ST_OK) fail("host 1's store failed");
  coh_expect_snoops('{1, 0, 0, 0}, "WR_FULL and RD_REQ with credits held");
  coh_wait_idle(4'b0011, 10000, "end");
  check_port_active(0);
  check_port_active(1);
endtask

// Host 0 writes back a dirty line while host 1 reads it, at a sweep of offsets. Where host 1's lookup comes
// first, host 0 answers from the saved WB data and its WB is stale. Either way exactly one line reaches memory
task automatic test_coh_wb_cross();
  /*verilator no_inline_task*/
  int slot;
  int crossed = 0;
  int rounds = 12;
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);
  void'($value$plusargs("rounds=%d", rounds));
  coh_bring_up(4'b0111);
  coh_share(4'b0111, 4'b0000, slot);
  for (int round = 0; round < rounds; round++) begin
    int offset = round % LINES_PER_EXTENT;
    int delay = -20 + 12 * round;
    bit own = round % 2 == 0;
    bit [511:0] dirty = coh_data(0);
    bit [511:0] later = coh_data(1);
    bit [1:0] status;
    int read_id;
    int evict_id;
    int position;
    longint writes_before;
    longint deltas[COH_COUNTERS];
    string label = $sformatf("round %0d, WB %0d cycles after host 1's %s", round, delay, own ? "RD_OWN" : "RD_REQ");

    cache0.store(coh_line(0, slot, offset), dirty, '1, status);
    coh_wait_idle(4'b0111, 20000, label);
    coh_mark_counters();
    coh_clear_logs();
    writes_before = memory_lines() - memory_reads();

    cache1.own_load_pct = own ? 100 : 0;
    if (delay < 0) begin
      evict_id = cache0.post_evict(coh_line(0, slot, offset));
      repeat (-delay) @(posedge clk);
      read_id = cache1.post_load(coh_line(1, slot, offset));
    end else begin
      read_id = cache1.post_load(coh_line(1, slot, offset));
      repeat (delay) @(posedge clk);
      evict_id = cache0.post_evict(coh_line(0, slot, offset));
    end
    coh_wait_op(1, read_id, 20000, label);
    coh_wait_op(0, evict_id, 20000, label);
    coh_wait_idle(4'b0011, 20000, label);
    cache1.own_load_pct = 0;
    coh_counter_deltas(deltas);

    if (cache1.op_status(read_id) != TB_ST_OK || cache1.op_data(read_id) != dirty)
      fail($sformatf("%s: host 1 read status %0d, data %s", label, cache1.op_status(read_id),
                     cache1.op_data(read_id) == dirty ? "as written" : "not host 0's dirty line"));
    if (memory_lines() - memory_reads() - writes_before != 1)
      fail($sformatf("%s: %0d lines written to memory, expected exactly 1", label,
                     memory_lines() - memory_reads() - writes_before));
    position = coh_find(0, jpm_tb_cache_pkg::CE_WB_CPL, coh_line(0, slot, offset), -1);
    if (position >= 0 && coh_logged(0, position).status != TB_ST_OK) fail($sformatf("%s: WB got status %0d", label,
                                                                                coh_logged(0, position).status));
    if (deltas[COH_CTR_STALE] == 1) begin
      int sent = coh_need(0, jpm_tb_cache_pkg::CE_WB_SENT, coh_line(0, slot, offset), label);
      int snoop = coh_need(0, jpm_tb_cache_pkg::CE_SNOOP, coh_line(0, slot, offset), label);
      crossed++;
      if (position < 0) fail($sformatf("%s: stale WB without a CPL", label));
      if (sent >= 0 && snoop >= 0 && position >= 0) begin
        jpm_tb_cache_pkg::tb_coh_event_t answer = coh_logged(0, snoop);
        if (!(coh_logged(0, sent).serial < answer.serial && answer.serial < coh_logged(0, position).serial))
          fail($sformatf("%s: the BI_SNP did not arrive between the WB and its CPL", label));
        if (answer.opcode != TB_OP_BI_RSP_DATA || answer.data != dirty)
          fail($sformatf("%s: crossing snoop answered with opcode %0d and %s data", label, answer.opcode,
                         answer.data == dirty ? "the WB" : "other"));
      end
      if (deltas[COH_CTR_DATA] != 1) fail($sformatf("%s: stale WB but COH_SNOOP_DATA moved by %0d", label,
                                                    deltas[COH_CTR_DATA]));
    end else if (deltas[COH_CTR_STALE] != 0) begin
      fail($sformatf("%s: %s", label, coh_deltas_text(deltas)));
    end
    progress($sformatf("%s: %s, %s", label, deltas[COH_CTR_STALE] == 1 ? "crossed" : "not crossed",
                       coh_deltas_text(deltas)));

    // The stale WB must not come back over a later write of host 1
    if (own) begin
      cache1.store(coh_line(1, slot, offset), later, '1, status);
      cache1.evict(coh_line(1, slot, offset));
      coh_load_check(2, coh_line(2, slot, offset), later, {label, ", read after host 1's write-back"});
    end else begin
      coh_load_check(2, coh_line(2, slot, offset), dirty, {label, ", read by host 2"});
    end
  end
  measure("coh_wb_crossings", real'(crossed), "rounds", "at least 1");
  if (crossed == 0) fail("no WB crossed a BI_SNP in any round; the case was not reached");
endtask

// Serial numbers of the first events of a line in a host's log, or -1
function automatic longint coh_serial(int host, jpm_tb_cache_pkg::tb_coh_event_e kind, bit [39:0] line);
  int position = coh_find(host, kind, line, -1);
  jpm_tb_cache_pkg::tb_coh_event_t found;
  if (position < 0) return -1;
  found = coh_logged(host, position);
  return found.serial;
endfunction

// A snoop reaches host 0 while its own read of the line is outstanding, at a sweep of offsets. The host
// answers BI_RSP, and its read, which passes the filter after the snoop, returns the newer data
task automatic test_coh_snoop_read_wait();
  /*verilator no_inline_task*/
  int slot;
  int rounds = 8;
  int hits[2] = '{0, 0};
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  void'($value$plusargs("rounds=%d", rounds));
  coh_bring_up(4'b0111);
  coh_share(4'b0111, 4'b0000, slot);
  for (int round = 0; round < 2 * rounds; round++) begin
    // Case 0: host 0 upgrades an S line while host 2 writes it. Case 1: host 0 reads again after a silent
    // drop while host 1 takes the line E and stores to it
    int kind = round % 2;
    int offset = round % LINES_PER_EXTENT;
    int delay = -10 + 10 * (round / 2);
    int other = kind == 0 ? 2 : 1;
    bit [39:0] line = coh_line(0, slot, offset);
    bit [511:0] older = coh_data(2);
    bit [511:0] theirs = coh_data(other);
    bit [63:0] their_mask = kind == 0 ? '1 : coh_mask();
    bit [511:0] mine = coh_data(0);
    bit [63:0] my_mask = coh_mask();
    bit [511:0] newer = coh_merge(older, theirs, their_mask);
    bit [1:0] status;
    int my_id;
    int their_id;
    longint sent;
    longint snooped;
    longint granted;
    bit [511:0] expected_grant;
    bit [511:0] expected_final;
    string label = $sformatf("%s round %0d, host 0 %0d cycles after host %0d",
                             kind == 0 ? "upgrade" : "read after drop", round / 2, delay, other);

    coh_cache(2).write(coh_line(2, slot, offset), older, '1, status);
    coh_load_check(0, line, older, {label, ", setup"});
    if (kind == 1) cache0.evict(line);
    coh_wait_idle(4'b0111, 20000, label);
    coh_clear_logs();

    // Host 0's read races the other host's request
    begin
      jpm_tb_cache_pkg::jpm_tb_cache them = coh_cache(other);
      if (delay < 0) begin
        my_id = kind == 0 ? cache0.post_store(line, mine, my_mask) : cache0.post_load(line);
        repeat (-delay) @(posedge clk);
        their_id = kind == 0 ? them.post_write(coh_line(other, slot, offset), theirs, their_mask) :
            them.post_store(coh_line(other, slot, offset), theirs, their_mask);
      end else begin
        their_id = kind == 0 ? them.post_write(coh_line(other, slot, offset), theirs, their_mask) :
            them.post_store(coh_line(other, slot, offset), theirs, their_mask);
        repeat (delay) @(posedge clk);
        my_id = kind == 0 ? cache0.post_store(line, mine, my_mask) : cache0.post_load(line);
      end
      coh_wait_op(0, my_id, 20000, label);
      coh_wait_op(other, their_id, 20000, label);
      coh_wait_idle(4'b0111, 20000, label);
      if (them.op_status(their_id) != TB_ST_OK) fail($sformatf("%s: host %0d got status %0d", label, other,
                                                               them.op_status(their_id)));
    end

    // Order at host 0: the snoop came before its read was sent, while it waited, or after its data
    sent = coh_serial(0, jpm_tb_cache_pkg::CE_READ_SENT, line);
    snooped = coh_serial(0, jpm_tb_cache_pkg::CE_SNOOP, line);
    granted = coh_serial(0, jpm_tb_cache_pkg::CE_GRANT, line);
    if (sent < 0 || granted < 0) begin
      fail($sformatf("%s: host 0 logged no read or no grant", label));
      continue;
    end
    if (snooped < 0) begin
      fail($sformatf("%s: host 0 was never snooped", label));
      continue;
    end
    if (snooped > granted) begin
      expected_grant = older;
      expected_final = kind == 0 ? newer : coh_merge(older, theirs, their_mask);
    end else begin
      expected_grant = newer;
      expected_final = kind == 0 ? coh_merge(newer, mine, my_mask) : newer;
    end
    if (sent < snooped && snooped < granted) begin
      int position = coh_find(0, jpm_tb_cache_pkg::CE_SNOOP, line, -1);
      jpm_tb_cache_pkg::tb_coh_event_t answer = coh_logged(0, position);
      hits[kind]++;
      if (answer.opcode != TB_OP_BI_RSP)
        fail($sformatf("%s: snoop with the read outstanding answered with opcode %0d", label, answer.opcode));
    end
    begin
      int position = coh_find(0, jpm_tb_cache_pkg::CE_GRANT, line, -1);
      jpm_tb_cache_pkg::tb_coh_event_t grant = coh_logged(0, position);
      if (grant.status != TB_ST_OK || grant.data != expected_grant)
        fail($sformatf("%s: host 0's read returned status %0d and %s", label, grant.status,
                       grant.data == older ? "the older line" : grant.data == newer ? "the newer line" : "other data"));
    end
    progress($sformatf("%s: snoop %s", label, snooped < sent ? "before the read" : snooped < granted ?
                       "while the read waited" : "after the data"));
    coh_load_check(1 + kind, coh_line(1 + kind, slot, offset), expected_final, {label, ", final read"});
  end
  measure("coh_snoop_read_wait_upgrades", real'(hits[0]), "rounds", "at least 1");
  measure("coh_snoop_read_wait_rereads", real'(hits[1]), "rounds", "at least 1");
  if (hits[0] == 0) fail("no snoop reached host 0 while its RD_OWN waited; the case was not reached");
  if (hits[1] == 0) fail("no snoop reached host 0 while its RD_REQ waited; the case was not reached");
endtask

// Two hosts read one line back to back: neither is snooped, both read the last write, and a later RD_OWN
// snoops both
task automatic test_coh_read_pair();
  /*verilator no_inline_task*/
  int slot;
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);
  coh_bring_up(4'b1111);
  coh_share(4'b1111, 4'b0000, slot);
  for (int round = 0; round < 7; round++) begin
    int offset = round;
    int delay = round - 3;
    bit [511:0] data = coh_data(2);
    bit [1:0] status;
    int first;
    int second;
    string label = $sformatf("round %0d, host 1 %0d cycles after host 0", round, delay);
    coh_cache(2).write(coh_line(2, slot, offset), data, '1, status);
    coh_wait_idle(4'b0100, 20000, label);
    coh_mark_counters();
    if (delay < 0) begin
      second = cache1.post_load(coh_line(1, slot, offset));
      repeat (-delay) @(posedge clk);
      first = cache0.post_load(coh_line(0, slot, offset));
    end else begin
      first = cache0.post_load(coh_line(0, slot, offset));
      repeat (delay) @(posedge clk);
      second = cache1.post_load(coh_line(1, slot, offset));
    end
    coh_wait_op(0, first, 20000, label);
    coh_wait_op(1, second, 20000, label);
    if (cache0.op_data(first) != data || cache1.op_data(second) != data || cache0.op_status(first) != TB_ST_OK ||
        cache1.op_status(second) != TB_ST_OK)
      fail($sformatf("%s: a reader did not get the last write", label));
    if (cache0.state_of(coh_line(0, slot, offset)) != jpm_tb_cache_pkg::TB_LS_S ||
        cache1.state_of(coh_line(1, slot, offset)) != jpm_tb_cache_pkg::TB_LS_S)
      fail($sformatf("%s: a reader does not hold the line S", label));
    coh_expect_snoops('{0, 0, 0, 0}, {label, ", two reads"});
    coh_mark_counters();
    coh_load_own_check(3, coh_line(3, slot, offset), data, {label, ", RD_OWN of host 3"});
    coh_expect_snoops('{1, 1, 0, 0}, {label, ", RD_OWN of host 3"});
  end

  // Sixteen lines read by all four hosts in the same order
  progress("four hosts read sixteen lines in the same order");
  begin
    bit [511:0] lines[16];
    int ids[HOSTS][16];
    for (int n = 0; n < 16; n++) begin
      bit [1:0] status;
      lines[n] = coh_data(3);
      coh_cache(3).write(coh_line(3, slot, 32 + n), lines[n], '1, status);
    end
    coh_wait_idle(4'b1000, 20000, "setup");
    coh_mark_counters();
    for (int n = 0; n < 16; n++) begin
      for (int h = 0; h < HOSTS; h++) ids[h][n] = coh_cache(h).post_load(coh_line(h, slot, 32 + n));
    end
    for (int h = 0; h < HOSTS; h++) begin
      for (int n = 0; n < 16; n++) begin
        jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
        coh_wait_op(h, ids[h][n], 20000, "same-order reads");
        if (cache.op_data(ids[h][n]) != lines[n] || cache.op_status(ids[h][n]) != TB_ST_OK)
          fail($sformatf("host %0d read of line %0d: status %0d, wrong data %0d", h, 32 + n,
                         cache.op_status(ids[h][n]), cache.op_data(ids[h][n]) != lines[n]));
      end
    end
    coh_expect_snoops('{0, 0, 0, 0}, "same-order reads");
  end
endtask

// A read-only member may read. Its RD_OWN, writes and WB get ERROR and record code 3 and never reach the filter
task automatic coh_expect_refused(int host, int id, bit [39:0] line, string what);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  int position;
  jpm_tb_cache_pkg::tb_coh_event_t sent;
  coh_wait_op(host, id, 5000, what);
  if (cache.op_status(id) != TB_ST_ERROR) fail($sformatf("%s: status %0d, expected ERROR", what, cache.op_status(id)));
  position = cache.log.size() - 1;
  while (position >= 0 && !(cache.log[position].addr == line &&
                            cache.log[position].kind inside {jpm_tb_cache_pkg::CE_READ_SENT,
                                                             jpm_tb_cache_pkg::CE_WRITE_SENT,
                                                             jpm_tb_cache_pkg::CE_RAW_SENT}))
    position--;
  if (position < 0) begin
    fail($sformatf("%s: no request of line %h in the log", what, line));
    return;
  end
  sent = coh_logged(host, position);
  expect_record(host, ER_READONLY, sent.tag, line, 1);
endtask

task automatic test_coh_readonly();
  /*verilator no_inline_task*/
  int slot;
  bit [511:0] data = coh_data(0);
  bit [1:0] status;
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);
  longint writes_before;
  bit [39:0] line;
  coh_bring_up(4'b0011);
  coh_share(4'b0011, 4'b0010, slot);
  coh_cache(0).write(coh_line(0, slot, 0), data, '1, status);
  coh_wait_idle(4'b0001, 5000, "setup");
  clear_records(1);

  progress("read-only member reads");
  coh_load_check(1, coh_line(1, slot, 0), data, "RD_REQ of the read-only member");
  coh_mark_counters();
  writes_before = memory_lines() - memory_reads();
  line = coh_line(1, slot, 0);

  progress("read-only member: RD_OWN, WR_FULL, WR_PART and WB");
  cache1.own_load_pct = 100;
  cache1.evict(line);
  coh_expect_refused(1, cache1.post_load(line), line, "RD_OWN of a read-only member");
  cache1.own_load_pct = 0;
  if (cache1.state_of(line) != jpm_tb_cache_pkg::TB_LS_I) fail("the read-only member holds the line after ERROR");
  coh_expect_refused(1, cache1.post_write(line, coh_data(1), '1), line, "WR_FULL of a read-only member");
  coh_expect_refused(1, cache1.post_write(line, coh_data(1), coh_mask()), line, "WR_PART of a read-only member");
  coh_expect_refused(1, cache1.post_raw(TB_OP_WB, line, coh_data(1), '1), line, "WB of a read-only member");
  line = coh_line(1, slot, 1);
  cache1.own_load_pct = 100;
  coh_expect_refused(1, cache1.post_load(line), line, "RD_OWN of a fresh line");
  cache1.own_load_pct = 0;
  if (memory_lines() - memory_reads() != writes_before)
    fail($sformatf("%0d lines written by refused requests", memory_lines() - memory_reads() - writes_before));

  // Nothing entered the filter: RD_OWN of host 0 snoops only the earlier sharer of line 0, and nobody on line 1
  coh_load_own_check(0, coh_line(0, slot, 1), '0, "RD_OWN of the fresh line by host 0");
  coh_expect_snoops('{0, 0, 0, 0}, "RD_OWN after the refused requests");
  coh_load_own_check(0, coh_line(0, slot, 0), data, "RD_OWN of line 0 by host 0");
  coh_expect_snoops('{0, 1, 0, 0}, "RD_OWN of the line the read-only member had read");
  check_port_active(1);
endtask

// RD_OWN and WB on a private extent run as RD_REQ and WR_FULL, with no snoop and no filter work
task automatic test_coh_private_own();
  /*verilator no_inline_task*/
  longint deltas[COH_COUNTERS];
  int count = 400;
  void'($value$plusargs("count=%d", count));
  coh_bring_up(4'b0011);
  map_extent(0, 0, 10, 1);
  map_extent(0, 1, 11, 0);
  map_extent(1, 0, 12, 1);
  clear_records(0);
  coh_mark_counters();

  progress("directed RD_OWN and WB on a private extent");
  for (int offset = 0; offset < 8; offset++) send_one(0, TB_WB, model.host_line(0, offset));
  for (int offset = 0; offset < 8; offset++) send_one(0, TB_RD_OWN, model.host_line(0, offset));
  send_one(0, TB_WR_PART, model.host_line(0, 1));
  send_one(0, TB_RD_OWN, model.host_line(0, 1));
  send_one(0, TB_WB, model.host_line(0, 2));
  send_one(0, TB_RD, model.host_line(0, 2));
  wait_host_idle(0, 10000);

  progress("read-only private extent: RD_OWN reads, WB is refused");
  send_one(0, TB_RD_OWN, model.host_line(1, 3));
  wait_host_idle(0, 5000);
  send_one(0, TB_WB, model.host_line(1, 3));
  wait_host_idle(0, 5000);
  expect_record(0, ER_READONLY, model.last_response[0].tag, model.host_line(1, 3), 1);

  progress($sformatf("%0d random requests of two hosts, RD_OWN and WB among them", count));
  for (int n = 0; n < count; n++) begin
    for (int h = 0; h < 2; h++) begin
      tb_req_op_e op;
      case ($urandom_range(4))
        0: op = TB_RD;
        1: op = TB_RD_OWN;
        2: op = TB_WR_FULL;
        3: op = TB_WR_PART;
        default: op = TB_WB;
      endcase
      send_one(h, op, model.host_line(0, $urandom_range(LINES_PER_EXTENT - 1)));
    end
  end
  drain_and_check();
  coh_counter_deltas(deltas);
  progress(coh_deltas_text(deltas));
  for (int n = 0; n < COH_COUNTERS; n++)
    if (deltas[n] != 0) fail($sformatf("private traffic moved the coherence counters: %s", coh_deltas_text(deltas)));
  for (int h = 0; h < 2; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
    if (cache.snoops != 0) fail($sformatf("host %0d received %0d BI_SNP on private extents", h, cache.snoops));
  end
  check_port_active(0);
  check_port_active(1);
endtask

// Host-to-chip header bits 47:44 and opcodes above 7 fail-stop the port, as a malformed flit does, while
// members of a shared extent carry on
task automatic test_coh_malformed();
  /*verilator no_inline_task*/
  longint worst = 0;
  int slot;
  // Header bit 44, opcodes 11, 8, 10 and 15, a BI_RSP with an address, and four data-bearing messages with a WB
  // and a BI_RSP_DATA among them
  int kinds[$] = '{7, 0, 9, 10, 11, 12, 13};
  link_bring_up(4'hF);
  link_map_all(4'hF);
  map_extent(2, 1, 20, 1);
  coh_bring_up(4'b1111);
  coh_share(4'b0011, 4'b0000, slot);

  // Members keep snooping each other, so their class-C credit returns run through the test
  fork
    begin
      for (int n = 0; n < 200; n++) begin
        bit [1:0] status;
        int host = n % 2;
        coh_cache(host).store(coh_line(host, slot, n % 16), coh_data(host), coh_mask(), status);
        if (status != TB_ST_OK) fail($sformatf("member %0d store got status %0d", host, status));
      end
    end
    begin
      foreach (kinds[n]) link_bad_case($sformatf("malformed flit of kind %0d", kinds[n]), kinds[n],
                                       LINK_REASON_MALFORMED, worst);
    end
  join
  measure("coh_malformed_fail_stop", real'(worst), "cycles", "at most 64");
  run_traffic(4'b0100, 100, 50, 30);
  drain_and_check();
  coh_probe(slot, '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15}, 0, 4'b0010, "members after the faults");
  for (int h = 0; h < HOSTS; h++) check_port_active(h);
endtask

// Loads of a list of lines per host, as fast as the cache's tags allow
bit [39:0] coh_work[HOSTS][$];
int coh_posted[HOSTS];
int coh_work_limit = 240;

task automatic coh_reader(int host);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  coh_posted[host] = 0;
  while (coh_posted[host] < coh_work[host].size()) begin
    if (cache.outstanding() < coh_work_limit && cache.ops.size() < coh_work_limit) begin
      void'(cache.post_load(coh_work[host][coh_posted[host]]));
      coh_posted[host]++;
    end else begin
      @(posedge clk);
    end
  end
endtask

task automatic coh_start_readers(bit [HOSTS-1:0] mask);
  for (int h = 0; h < HOSTS; h++) begin
    if (!mask[h]) continue;
    fork
      automatic int host = h;
      coh_reader(host);
    join_none
  end
endtask

function automatic bit coh_all_posting(bit [HOSTS-1:0] mask);
  for (int h = 0; h < HOSTS; h++) if (mask[h] && coh_posted[h] >= coh_work[h].size()) return 0;
  return 1;
endfunction

function automatic longint coh_grants();
  longint total = 0;
  for (int h = 0; h < HOSTS; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
    total += cache.grants;
  end
  return total;
endfunction

// Four hosts read shared lines with RD_REQ only. The memory share is taken as mem_measure takes it: lines on
// the four ports against 4 x 5/6 a cycle, while every host still has reads to send
task automatic coh_bandwidth(string label, output real share);
  longint start_cycle;
  longint start_lines;
  share = -1.0;
  coh_start_readers(4'b1111);
  repeat (300) @(posedge clk);
  start_cycle = cycle;
  start_lines = memory_lines();
  while (coh_all_posting(4'b1111) && cycle - start_cycle < 4000) @(posedge clk);
  if (cycle <= start_cycle) fail($sformatf("%s: a host ran out of reads before the window opened", label));
  else share = 100.0 * real'(memory_lines() - start_lines) / (real'(cycle - start_cycle) * PORTS * 5.0 / 6.0);
  wait fork;
  coh_wait_idle(4'b1111, 50000, label);
endtask

task automatic test_coh_measure();
  /*verilator no_inline_task*/
  int count = 960;
  int per_host;
  int first;
  int idle_slot;
  longint worst = 0;
  longint deltas[COH_COUNTERS];
  real share;
  void'($value$plusargs("count=%d", count));
  per_host = (count + LINES_PER_EXTENT - 1) / LINES_PER_EXTENT;
  coh_bring_up(4'b1111);
  for (int h = 0; h < HOSTS; h++) coh_cache(h).set_tags(0, COH_ALL_TAGS_LAST);
  if (4 * per_host + 1 > COH_TABLE_ENTRIES) fail("more shared extents than the shared-extent table holds");
  coh_share_many(4'b1111, 4 * per_host + 1, first);
  idle_slot = first + 4 * per_host;
  coh_mark_counters();

  // Idle reads, four of a line with no entry and four of a line that another host shares
  progress("idle read latency of shared lines");
  for (int n = 0; n < 8; n++) begin
    longint reads_before[PORTS];
    longint total;
    longint memory;
    int offset = 8 * n;
    bit [39:0] line = coh_line(0, idle_slot, offset);
    int sent;
    int grant;
    if (n >= 4) begin
      coh_load_check(1, coh_line(1, idle_slot, offset), '0, "sharer before the idle read");
      repeat (200) @(posedge clk);
    end
    memory_read_counts(reads_before);
    coh_load_check(0, line, '0, "idle read");
    sent = coh_need(0, jpm_tb_cache_pkg::CE_READ_SENT, line, "idle read");
    grant = coh_need(0, jpm_tb_cache_pkg::CE_GRANT, line, "idle read");
    if (sent < 0 || grant < 0) continue;
    total = coh_logged(0, grant).pin - coh_logged(0, sent).pin;
    memory = memory_last_read_latency(reads_before);
    progress($sformatf("read %0d (%s): %0d cycles pin to pin, %0d in memory", n, n < 4 ? "no entry" : "shared",
                       total, memory));
    if (total - memory > worst) worst = total - memory;
    repeat (200) @(posedge clk);
  end
  measure("coh_idle_read_latency", real'(worst), "cycles", "<= 48");
  coh_keep_logs(0);
  if (worst > TB_LATENCY_LIMIT) fail($sformatf("idle shared read latency %0d cycles, limit %0d", worst,
                                               TB_LATENCY_LIMIT));

  // Each host on lines of its own
  progress($sformatf("four hosts read %0d shared lines each, on lines of their own", count));
  for (int h = 0; h < HOSTS; h++) begin
    coh_work[h].delete();
    for (int n = 0; n < count; n++)
      coh_work[h].push_back(coh_line(h, first + h * per_host + n / LINES_PER_EXTENT, n % LINES_PER_EXTENT));
  end
  coh_bandwidth("own lines", share);
  measure("coh_memory_share_own_lines", share, "%", ">= 80");
  if (share < 80.0) fail($sformatf("reads of own shared lines use %0.1f%% of the memory bandwidth, target 80%%",
                                   share));

  // All four on the same lines in the same order: host 0's lines, which it drops first so that it reads them
  // again. The filter still names it, and a read by a recorded sharer snoops nobody
  progress($sformatf("four hosts read the same %0d shared lines in the same order", count));
  coh_cache(0).drop_all();
  for (int h = 0; h < HOSTS; h++) begin
    coh_work[h].delete();
    for (int n = 0; n < count; n++)
      coh_work[h].push_back(coh_line(h, first + n / LINES_PER_EXTENT, n % LINES_PER_EXTENT));
  end
  coh_bandwidth("same lines", share);
  measure("coh_memory_share_same_lines", share, "%", ">= 80");
  if (share < 80.0) fail($sformatf("reads of the same shared lines use %0.1f%% of the memory bandwidth, target 80%%",
                                   share));

  // The figures hold only for reads that snoop nobody
  coh_counter_deltas(deltas);
  progress(coh_deltas_text(deltas));
  for (int n = 0; n < COH_COUNTERS; n++)
    if (deltas[n] != 0) fail($sformatf("the reads snooped, evicted or dropped: %s", coh_deltas_text(deltas)));

  // The same reads on private extents, printed beside the shared figures so that a miss can be told from a
  // limit of the links
  coh_private_reference(count, per_host);
endtask

task automatic coh_private_reference(int count, int per_host);
  longint reads_before[PORTS];
  longint worst = 0;
  longint start_cycle;
  longint start_lines;
  progress("reference: the same reads on private extents");
  for (int h = 0; h < HOSTS; h++) begin
    coh_cache(h).set_tags(COH_ALL_TAGS_LAST + 1, COH_ALL_TAGS_LAST + 1);
    for (int k = 0; k < per_host; k++) map_extent(h, k, 64 * h + 8 + k, 1);
  end
  for (int n = 0; n < 8; n++) begin
    longint total;
    memory_read_counts(reads_before);
    send_one(0, TB_RD, model.host_line(n % 4, 8 * n));
    wait_host_idle(0, 5000);
    total = model.last_response[0].t_rsp_pin - model.last_response[0].t_req_pin;
    if (total - memory_last_read_latency(reads_before) > worst) worst = total - memory_last_read_latency(reads_before);
    repeat (200) @(posedge clk);
  end
  measure("coh_idle_read_latency_private", real'(worst), "cycles", "printed");
  hot_pct = 0;
  fork
    run_traffic(4'b1111, count, 100, 0);
    begin
      repeat (300) @(posedge clk);
      start_cycle = cycle;
      start_lines = memory_lines();
      while (traffic_left[0] > 0 && traffic_left[1] > 0 && traffic_left[2] > 0 && traffic_left[3] > 0 &&
             cycle - start_cycle < 4000)
        @(posedge clk);
      if (cycle > start_cycle)
        measure("coh_memory_share_private_reads",
                100.0 * real'(memory_lines() - start_lines) / (real'(cycle - start_cycle) * PORTS * 5.0 / 6.0), "%",
                "printed");
    end
  join
  drain_and_check();
endtask

// Every read a miss whose victim is clean and held by one host. The filter is cut to 16 sets a slice so that the
// warm-up is short. The rate is bound by the eight eviction trackers and the snoop round trip. Consecutive lines
// spread over the 64 sets, so the eight evictions in flight rarely meet in one set and the rate is that of the
// full filter. Note that at 2 sets a slice they do meet, and the rate measured there is far lower
task automatic test_coh_evict_rate();
  /*verilator no_inline_task*/
  int count = 1024;
  int capacity;
  int slots;
  int first;
  longint first_cycle = -1;
  longint last_cycle = -1;
  longint grants_before;
  longint deltas[COH_COUNTERS];
  void'($value$plusargs("count=%d", count));
  capacity = 4 * FILTER_SETS * FILTER_WAYS;
  slots = (capacity + count + LINES_PER_EXTENT - 1) / LINES_PER_EXTENT;
  if (capacity % 4 != 0 || count % 4 != 0 || slots > COH_TABLE_ENTRIES) fail("filter size or count out of range");
  coh_bring_up(4'b1111);
  coh_keep_logs(0);
  coh_share_many(4'b1111, slots, first);

  // Fill every way once, each line held by one host
  progress($sformatf("fill the %0d ways of the filter", capacity));
  for (int h = 0; h < HOSTS; h++) coh_work[h].delete();
  for (int n = 0; n < capacity; n++)
    coh_work[n % HOSTS].push_back(coh_line(n % HOSTS, first + n / LINES_PER_EXTENT, n % LINES_PER_EXTENT));
  coh_start_readers(4'b1111);
  wait fork;
  coh_wait_idle(4'b1111, 100000, "fill");
  coh_mark_counters();

  // New lines only, from every host
  progress($sformatf("%0d reads beyond the filter", count));
  for (int h = 0; h < HOSTS; h++) coh_work[h].delete();
  for (int n = capacity; n < capacity + count; n++)
    coh_work[n % HOSTS].push_back(coh_line(n % HOSTS, first + n / LINES_PER_EXTENT, n % LINES_PER_EXTENT));
  grants_before = coh_grants();
  coh_start_readers(4'b1111);
  while (coh_grants() - grants_before < count * 9 / 10 && !finishing) begin
    @(posedge clk);
    if (first_cycle < 0 && coh_grants() - grants_before >= count / 10) first_cycle = cycle;
  end
  last_cycle = cycle;
  wait fork;
  coh_wait_idle(4'b1111, 100000, "reads beyond the filter");
  coh_counter_deltas(deltas);
  progress(coh_deltas_text(deltas));
  if (deltas[COH_CTR_EVICT] != count)
    fail($sformatf("%0d evictions for %0d reads beyond the filter; every read must evict", deltas[COH_CTR_EVICT],
                   count));
  for (int h = 0; h < HOSTS; h++)
    if (deltas[COH_CTR_DATA+h] != 0) fail($sformatf("host %0d answered with data, but every victim is clean", h));
  if (first_cycle < 0 || last_cycle <= first_cycle) fail("eviction rate not measured");
  else begin
    real rate = 0.8 * real'(count) / real'(last_cycle - first_cycle);
    measure("coh_evict_rate", rate, "lines/cycle", ">= 0.07");
    if (rate < 0.07) fail($sformatf("%0.4f lines per cycle beyond the filter, target 0.07", rate));
  end
endtask

// Lines of an extent that fall in set 0 of slice 0. With up to four sets the set is taken from device line bits
// 1:0 alone, because the port line drops bits 3:2, so every extent has the same ones
function automatic int coh_set_lines();
  return FILTER_SETS <= 4 ? LINES_PER_EXTENT / 4 / FILTER_SETS : 0;
endfunction

function automatic int coh_set_line(int n);
  int per_group = 4 / FILTER_SETS;
  int k = n % coh_set_lines();
  return 16 * (k / per_group) + FILTER_SETS * (k % per_group);
endfunction

// Slot and offset of the n-th line of set 0 of slice 0 over several slots
task automatic coh_set_pick(int slots[$], int n, output int slot, output int offset);
  slot = slots[(n / coh_set_lines()) % slots.size()];
  offset = coh_set_line(n % coh_set_lines());
endtask

// One set of two ways holds two lines, both dirty at host 0, when host 1's miss on a third line makes one of
// them the victim. Host 0's write-backs, alone and then each with a read of its line behind it, reach the head
// of the victim line's chain ahead of the eviction tracker, at a sweep of offsets. With the write-backs alone the
// order shows in the counters: one eviction that found no holder and no stale WB. The reads go in the same flits
// as the write-backs, so at the same offset they meet the same order
task automatic coh_reinstall_round(int slots[$], int round, int delay, bit with_read, output bit reached);
  int slot[3];
  int offset[3];
  bit [511:0] dirty[2];
  bit [1:0] status;
  int miss_id;
  int evict_id[2];
  int read_id[2];
  longint deltas[COH_COUNTERS];
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);
  string label = $sformatf("round %0d, WBs%s %0d cycles after the miss", round, with_read ? " and reads" : "", delay);
  for (int k = 0; k < 3; k++) coh_set_pick(slots, 6 * round + 3 * with_read + k, slot[k], offset[k]);
  for (int k = 0; k < 2; k++) begin
    dirty[k] = coh_data(0);
    cache0.store(coh_line(0, slot[k], offset[k]), dirty[k], '1, status);
  end
  coh_wait_idle(4'b0111, 20000, label);
  coh_mark_counters();
  if (delay >= 0) miss_id = cache1.post_load(coh_line(1, slot[2], offset[2]));
  repeat (delay < 0 ? 0 : delay) @(posedge clk);
  for (int k = 0; k < 2; k++) begin
    evict_id[k] = cache0.post_evict(coh_line(0, slot[k], offset[k]));
    if (with_read) read_id[k] = cache0.post_raw(TB_OP_RD_REQ, coh_line(0, slot[k], offset[k]), '0, '0);
  end
  repeat (delay < 0 ? -delay : 0) @(posedge clk);
  if (delay < 0) miss_id = cache1.post_load(coh_line(1, slot[2], offset[2]));
  coh_wait_op(1, miss_id, 20000, label);
  for (int k = 0; k < 2; k++) begin
    coh_wait_op(0, evict_id[k], 20000, label);
    if (!with_read) continue;
    coh_wait_op(0, read_id[k], 20000, label);
    if (cache0.op_status(read_id[k]) != TB_ST_OK || cache0.op_data(read_id[k]) != dirty[k])
      fail($sformatf("%s: the read of line %0d got status %0d and %s", label, k, cache0.op_status(read_id[k]),
                     cache0.op_data(read_id[k]) == dirty[k] ? "the written-back data" : "other data"));
  end
  coh_wait_idle(4'b0111, 20000, label);
  coh_counter_deltas(deltas);
  if (cache1.op_status(miss_id) != TB_ST_OK || cache1.op_data(miss_id) != '0)
    fail($sformatf("%s: the miss got status %0d", label, cache1.op_status(miss_id)));
  reached = deltas[COH_CTR_EVICT] == 1 && deltas[COH_CTR_STALE] == 0 && deltas[COH_CTR_SNOOPS] == 0;
  progress($sformatf("%s: %s", label, coh_deltas_text(deltas)));
  for (int k = 0; k < 3; k++) coh_probe(slot[k], '{offset[k]}, 2, 4'b0011, label);
endtask

// Six rounds sweep the offsets around the window in which the order is reached (four of them at this RTL)
task automatic test_coh_model_victim_reinstall();
  /*verilator no_inline_task*/
  int slots[$];
  int first;
  int rounds = 6;
  int reached = 0;
  void'($value$plusargs("rounds=%d", rounds));
  if (FILTER_SETS != 1 || FILTER_WAYS != 2) fail("this test needs a filter of one set of two ways");
  coh_bring_up(4'b0111);
  coh_share_many(4'b0111, 4, first);
  for (int n = 0; n < 4; n++) slots.push_back(first + n);
  for (int round = 0; round < rounds; round++) begin
    bit alone;
    bit unused;
    int delay = -2 + 2 * round;
    coh_reinstall_round(slots, round, delay, 0, alone);
    coh_reinstall_round(slots, round, delay, 1, unused);
    if (alone) reached++;
  end
  measure("coh_victim_reinstall_rounds", real'(reached), "rounds", "at least 1");
  if (reached == 0) fail("a WB never reached the victim line's head ahead of its eviction; case not reached");
endtask

// One set of two ways, both held by host 1. Host 0's miss on line 0 evicts one, and host 2 misses on line 2 while
// that way is evicting. The reserved way must go to line 0, and line 2 must evict the other way
task automatic test_coh_model_victim_steal();
  /*verilator no_inline_task*/
  int slots[$];
  int first;
  int rounds = 6;
  int reached = 0;
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);
  jpm_tb_cache_pkg::jpm_tb_cache cache2 = coh_cache(2);
  void'($value$plusargs("rounds=%d", rounds));
  if (FILTER_SETS != 1 || FILTER_WAYS != 2) fail("this test needs a filter of one set of two ways");
  coh_bring_up(4'b1111);
  coh_share_many(4'b1111, 2, first);
  for (int n = 0; n < 2; n++) slots.push_back(first + n);
  for (int round = 0; round < rounds; round++) begin
    int slot[4];
    int offset[4];
    int delay = 16 + 10 * round;
    int ids[2];
    longint deltas[COH_COUNTERS];
    longint pins[3];
    int position;
    string label = $sformatf("round %0d, line 2 missed %0d cycles after line 0", round, delay);
    for (int k = 0; k < 4; k++) coh_set_pick(slots, 4 * round + k, slot[k], offset[k]);

    // Host 1 holds lines 1 and 3 in the two ways
    coh_load_check(1, coh_line(1, slot[1], offset[1]), '0, {label, ", line 1"});
    coh_load_check(1, coh_line(1, slot[3], offset[3]), '0, {label, ", line 3"});
    coh_wait_idle(4'b1111, 20000, label);
    coh_mark_counters();
    coh_clear_logs();
    ids[0] = cache0.post_load(coh_line(0, slot[0], offset[0]));
    repeat (delay) @(posedge clk);
    ids[1] = cache2.post_load(coh_line(2, slot[2], offset[2]));
    coh_wait_op(0, ids[0], 20000, label);
    coh_wait_op(2, ids[1], 20000, label);
    coh_wait_idle(4'b1111, 20000, label);
    coh_counter_deltas(deltas);
    if (cache0.op_data(ids[0]) != '0 || cache2.op_data(ids[1]) != '0) fail($sformatf("%s: a miss read data", label));
    if (deltas[COH_CTR_EVICT] != 2 || deltas[COH_CTR_SNOOPS+1] != 2)
      fail($sformatf("%s: expected 2 evictions, each snooping host 1 (%s)", label, coh_deltas_text(deltas)));

    // Reached when line 2 came in after line 0's lookup and before host 1's first answer reached the block
    position = coh_find(0, jpm_tb_cache_pkg::CE_READ_SENT, coh_line(0, slot[0], offset[0]), -1);
    pins[0] = position >= 0 ? coh_logged(0, position).pin : -1;
    position = coh_find(2, jpm_tb_cache_pkg::CE_READ_SENT, coh_line(2, slot[2], offset[2]), -1);
    pins[2] = position >= 0 ? coh_logged(2, position).pin : -1;
    pins[1] = -1;
    foreach (cache1.log[i])
      if (cache1.log[i].kind == jpm_tb_cache_pkg::CE_ANSWER && (pins[1] < 0 || cache1.log[i].pin < pins[1]))
        pins[1] = cache1.log[i].pin;
    if (pins[0] < 0 || pins[1] < 0 || pins[2] < 0) fail($sformatf("%s: events missing from the logs", label));
    else if (pins[2] > pins[0] + 16 && pins[2] < pins[1]) reached++;
    progress($sformatf("%s: %s", label, coh_deltas_text(deltas)));
    for (int k = 0; k < 4; k++) coh_probe(slot[k], '{offset[k]}, 3, 4'b0111, label);
  end
  measure("coh_victim_steal_rounds", real'(reached), "rounds", "at least 1");
  if (reached == 0) fail("line 2 never missed while a way was evicting; case not reached");
endtask

// One set of two ways. While both ways are evicting and the snooped host waits to answer, a miss of another line
// must leave the coherence queue, so an uncached write of a line with no entry still completes
task automatic test_coh_model_all_ways_evicting();
  /*verilator no_inline_task*/
  int slot;
  int offsets[7];
  int store_ids[2];
  int miss_id;
  int victim_id;
  int write_id;
  int write_done;
  int answer;
  bit [511:0] written = coh_data(2);
  longint deltas[COH_COUNTERS];
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);
  jpm_tb_cache_pkg::jpm_tb_cache cache2 = coh_cache(2);
  if (FILTER_SETS != 1 || FILTER_WAYS != 2) fail("this test needs a filter of one set of two ways");
  coh_bring_up(4'b0111);
  coh_share(4'b0111, 4'b0000, slot);
  for (int k = 0; k < 7; k++) offsets[k] = coh_set_line(k);

  progress("host 0 holds lines 0 and 1, then its RD_OWN of lines 2 and 3 evict both, and it answers 600 cycles late");
  coh_load_check(0, coh_line(0, slot, offsets[0]), '0, "line 0");
  coh_load_check(0, coh_line(0, slot, offsets[1]), '0, "line 1");
  coh_wait_idle(4'b0111, 20000, "setup");
  coh_mark_counters();
  coh_clear_logs();
  cache0.set_answer_delay(600, 600);
  store_ids[0] = cache0.post_store(coh_line(0, slot, offsets[2]), coh_data(0), '1);
  store_ids[1] = cache0.post_store(coh_line(0, slot, offsets[3]), coh_data(0), '1);
  repeat (150) @(posedge clk);
  progress("host 1 misses on line 4 while both ways are evicting, and host 2 writes line 5, which has no entry");
  miss_id = cache1.post_load(coh_line(1, slot, offsets[4]));
  repeat (50) @(posedge clk);
  write_id = cache2.post_write(coh_line(2, slot, offsets[5]), written, '1);
  victim_id = cache1.post_load(coh_line(1, slot, offsets[0]));
  coh_wait_op(2, write_id, 2000, "write of a line with no entry");
  write_done = coh_find(2, jpm_tb_cache_pkg::CE_WRITE_CPL, coh_line(2, slot, offsets[5]), -1);
  for (int k = 0; k < 2; k++) coh_wait_op(0, store_ids[k], 20000, "RD_OWN of lines 2 and 3");
  coh_wait_op(1, miss_id, 20000, "miss on line 4");
  coh_wait_op(1, victim_id, 20000, "read of line 0");
  coh_wait_idle(4'b0111, 20000, "end");
  cache0.set_answer_delay(0, 0);
  answer = -1;
  foreach (cache0.log[i]) if (answer < 0 && cache0.log[i].kind == jpm_tb_cache_pkg::CE_ANSWER) answer = i;
  if (write_done < 0 || answer < 0) fail("the write's CPL or host 0's first answer is missing from the logs");
  else begin
    longint completed = coh_logged(2, write_done).cycle;
    longint answered = coh_logged(0, answer).cycle;
    progress($sformatf("write completed at cycle %0d, host 0 first answered at cycle %0d", completed, answered));
    if (completed >= answered)
      fail("the write of a line with no entry waited for the evictions; a miss held the coherence queue");
  end
  coh_counter_deltas(deltas);
  progress(coh_deltas_text(deltas));
  if (deltas[COH_CTR_EVICT] != 4)
    fail($sformatf("%0d evictions, expected 4: lines 0 and 1, then one each for lines 4 and 0", deltas[COH_CTR_EVICT]));
  if (cache1.op_data(miss_id) != '0 || cache1.op_data(victim_id) != '0) fail("host 1 read other data than zeros");
  coh_probe(slot, '{offsets[0], offsets[1], offsets[2], offsets[3], offsets[4], offsets[5]}, 2, 4'b0011, "end");
  coh_load_check(1, coh_line(1, slot, offsets[6]), '0, "a seventh line");
endtask

// One set of two ways. Two hosts miss on two lines of the set in consecutive cycles, at a sweep of offsets. Both
// entries must survive, so an uncached write of each line snoops its reader
task automatic test_coh_model_same_set_back_to_back();
  /*verilator no_inline_task*/
  int slots[$];
  int first;
  int rounds = 9;
  jpm_tb_cache_pkg::jpm_tb_cache cache0 = coh_cache(0);
  jpm_tb_cache_pkg::jpm_tb_cache cache1 = coh_cache(1);
  void'($value$plusargs("rounds=%d", rounds));
  if (FILTER_SETS != 1 || FILTER_WAYS != 2) fail("this test needs a filter of one set of two ways");
  coh_bring_up(4'b1011);
  coh_share_many(4'b1011, 4, first);
  for (int n = 0; n < 4; n++) slots.push_back(first + n);
  for (int round = 0; round < rounds; round++) begin
    int slot[2];
    int offset[2];
    int delay = round - 4;
    int ids[2];
    bit [511:0] data[2];
    bit [1:0] status;
    longint deltas[COH_COUNTERS];
    string label = $sformatf("round %0d, host 1 %0d cycles after host 0", round, delay);
    coh_set_pick(slots, 2 * round, slot[0], offset[0]);
    coh_set_pick(slots, 2 * round + 1, slot[1], offset[1]);
    coh_mark_counters();
    if (delay < 0) begin
      ids[1] = cache1.post_load(coh_line(1, slot[1], offset[1]));
      repeat (-delay) @(posedge clk);
      ids[0] = cache0.post_load(coh_line(0, slot[0], offset[0]));
    end else begin
      ids[0] = cache0.post_load(coh_line(0, slot[0], offset[0]));
      repeat (delay) @(posedge clk);
      ids[1] = cache1.post_load(coh_line(1, slot[1], offset[1]));
    end
    coh_wait_op(0, ids[0], 20000, label);
    coh_wait_op(1, ids[1], 20000, label);
    coh_counter_deltas(deltas);
    if (deltas[COH_CTR_EVICT] != 0) fail($sformatf("%s: %0d evictions with two free ways", label,
                                                   deltas[COH_CTR_EVICT]));

    // Each write must snoop its reader, and each reader must then read the write
    coh_mark_counters();
    for (int k = 0; k < 2; k++) begin
      data[k] = coh_data(3);
      coh_cache(3).write(coh_line(3, slot[k], offset[k]), data[k], '1, status);
    end
    coh_expect_snoops('{1, 1, 0, 0}, {label, ", writes after the reads"});
    coh_load_check(0, coh_line(0, slot[0], offset[0]), data[0], label);
    coh_load_check(1, coh_line(1, slot[1], offset[1]), data[1], label);

    // Free both ways for the next round
    for (int k = 0; k < 2; k++) coh_cache(3).write(coh_line(3, slot[k], offset[k]), coh_data(3), '1, status);
    coh_wait_idle(4'b1011, 20000, label);
  end
endtask

// One set of two ways: the case of review row S4 at a sweep of offsets, then random traffic of four hosts on
// lines of that set, each ending with every line written by one host and read by the others
task automatic test_coh_one_set();
  /*verilator no_inline_task*/
  int slot;
  int rounds = 6;
  int count = 60;
  int lines[$];
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("count=%d", count));
  if (FILTER_SETS != 1 || FILTER_WAYS != 2) fail("this test needs a filter of one set of two ways");
  coh_bring_up(4'b1111);
  coh_share(4'b1111, 4'b0000, slot);
  for (int n = 0; n < 8; n++) lines.push_back(coh_set_line(n));

  // Both ways dirty at host 1, host 0 misses, host 1 writes both back and host 2 misses on a fourth line
  for (int round = 0; round < rounds; round++) begin
    int victims[2] = '{lines[0], lines[1]};
    int x = lines[2];
    int y = lines[3];
    int delay = -8 + 4 * round;
    int third = 4 * (round % 3);
    int ids[4];
    bit [1:0] status;
    longint deltas[COH_COUNTERS];
    string label = $sformatf("S4 round %0d, write-backs %0d and miss %0d cycles after the first miss", round, delay,
                             delay + third);
    for (int k = 0; k < 2; k++) coh_cache(1).store(coh_line(1, slot, victims[k]), coh_data(1), '1, status);
    coh_wait_idle(4'b1111, 20000, label);
    coh_mark_counters();
    if (delay < 0) begin
      ids[1] = coh_cache(1).post_evict(coh_line(1, slot, victims[0]));
      ids[2] = coh_cache(1).post_evict(coh_line(1, slot, victims[1]));
      repeat (-delay) @(posedge clk);
      ids[0] = coh_cache(0).post_load(coh_line(0, slot, x));
    end else begin
      ids[0] = coh_cache(0).post_load(coh_line(0, slot, x));
      repeat (delay) @(posedge clk);
      ids[1] = coh_cache(1).post_evict(coh_line(1, slot, victims[0]));
      ids[2] = coh_cache(1).post_evict(coh_line(1, slot, victims[1]));
    end
    repeat (third) @(posedge clk);
    ids[3] = coh_cache(2).post_load(coh_line(2, slot, y));
    coh_wait_op(0, ids[0], 20000, label);
    coh_wait_op(1, ids[1], 20000, label);
    coh_wait_op(1, ids[2], 20000, label);
    coh_wait_op(2, ids[3], 20000, label);
    coh_wait_idle(4'b1111, 20000, label);
    coh_counter_deltas(deltas);
    progress($sformatf("%s: %s", label, coh_deltas_text(deltas)));
    coh_probe(slot, '{victims[0], victims[1], x, y}, 3, 4'b0111, label);
  end

  // Random loads, RD_OWN loads, stores, uncached writes, write-backs and drops of eight lines by four hosts
  progress($sformatf("%0d random operations per host on eight lines of one set", count));
  for (int h = 0; h < HOSTS; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
    cache.own_load_pct = 30;
    cache.set_evictions(20);
  end
  for (int h = 0; h < HOSTS; h++) begin
    fork
      automatic int host = h;
      coh_storm(host, slot, lines, count);
    join_none
  end
  wait fork;
  for (int h = 0; h < HOSTS; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
    cache.own_load_pct = 0;
    cache.set_evictions(0);
  end
  coh_wait_idle(4'b1111, 50000, "random operations");
  coh_probe(slot, lines, 3, 4'b0111, "after the random operations");
  coh_probe(slot, lines, 0, 4'b1110, "after the random operations");
endtask

task automatic coh_storm(int host, int slot, int lines[$], int count);
  jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(host);
  for (int n = 0; n < count; n++) begin
    bit [39:0] line = coh_line(host, slot, lines[$urandom_range(lines.size() - 1)]);
    int pick = $urandom_range(99);
    while (cache.ops.size() >= 4) @(posedge clk);
    if (pick < 35) void'(cache.post_load(line));
    else if (pick < 60) void'(cache.post_store(line, coh_data(host), coh_mask()));
    else if (pick < 75) void'(cache.post_write(line, coh_data(host), $urandom_range(1) ? '1 : coh_mask()));
    else void'(cache.post_evict(line));
    repeat ($urandom_range(20)) @(posedge clk);
    if (n % 100 == 99) progress($sformatf("host %0d: %0d random operations posted", host, n + 1));
  end
endtask


// The filter is written invalid before INIT_DONE, whatever its RAM held (review row S24). Run with a random
// initial state: reads that touch every set of every slice must then find no entry, snoop nobody and evict
// nothing, and no filter word may correct or fail
task automatic test_coh_reset_filter();
  /*verilator no_inline_task*/
  bit [31:0] value;
  bit [31:0] status;
  int first;
  int slots;
  int clearing_seen = 0;
  longint deltas[COH_COUNTERS];

  // CLEARING while the extent tables and the filter are written, then INIT_DONE
  do begin
    apb_read(COH_REG_STATUS, value);
    if (value[9]) clearing_seen++;
    apb_read(REG_STATUS, status);
  end while (!status[0] && cycle < 20000);
  apb_read(COH_REG_STATUS, value);
  progress($sformatf("INIT_DONE at cycle %0d, CLEARING seen in %0d reads, COH_STATUS %h", cycle, clearing_seen,
                     value));
  if (clearing_seen == 0) fail("COH_STATUS.CLEARING never read 1 before INIT_DONE");
  if (value[9] || value[8]) fail($sformatf("COH_STATUS %h at INIT_DONE: CLEARING or LOST set", value));
  apb_read(REG_SRAM_SEC_FILTER, value);
  if (value != 0) fail($sformatf("SRAM_SEC_FILTER reads %0d after reset", value));

  // One line in every set of every slice, read once by host 0 and once by host 1
  slots = 4 * FILTER_SETS / LINES_PER_EXTENT;
  if (slots == 0) slots = 1;
  coh_bring_up(4'b0011);
  coh_share_many(4'b0011, slots, first);
  coh_mark_counters();
  for (int h = 0; h < 2; h++) begin
    coh_work[h].delete();
    for (int s = 0; s < slots; s++)
      for (int offset = 0; offset < LINES_PER_EXTENT; offset++) coh_work[h].push_back(coh_line(h, first + s, offset));
  end
  coh_keep_logs(0);
  coh_start_readers(4'b0001);
  wait fork;
  coh_wait_idle(4'b0001, 100000, "reads of host 0");
  coh_start_readers(4'b0010);
  wait fork;
  coh_wait_idle(4'b0010, 100000, "reads of host 1");
  coh_counter_deltas(deltas);
  progress(coh_deltas_text(deltas));
  for (int n = 0; n < COH_COUNTERS; n++)
    if (deltas[n] != 0) fail($sformatf("reads of a cleared filter snooped or evicted: %s", coh_deltas_text(deltas)));
  apb_read(COH_REG_STATUS, value);
  if (value[8]) fail("COH_STATUS.LOST set by the first lookups");
  apb_read(REG_SRAM_SEC_FILTER, value);
  if (value != 0) fail($sformatf("SRAM_SEC_FILTER reads %0d after the first lookups", value));
  for (int h = 0; h < 2; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
    if (cache.grants != slots * LINES_PER_EXTENT)
      fail($sformatf("host %0d got %0d lines of %0d", h, cache.grants, slots * LINES_PER_EXTENT));
  end
endtask

// Snoop limits of 1, 128, the released partner's zero, and the default, each read back from SNOOP_LIMIT, and
// 64 snoops of each host that its agent checks against its limit (review row S7)
task automatic test_coh_snoop_limit();
  /*verilator no_inline_task*/
  int limits[HOSTS] = '{1, 128, 1, 32};
  int slot;
  int lines = 64;
  bit [31:0] value;
  longint deltas[COH_COUNTERS];
  for (int h = 0; h < HOSTS; h++) begin
    apb_read(coh_host_reg(h, COH_HOST_STATUS_REG), value);
    if (value[15:8] != 0) fail($sformatf("host %0d: SNOOP_LIMIT reads %0d before the first bring-up", h, value[15:8]));
  end
  g_host[0].u_host.set_snoop_limit(1);
  g_host[1].u_host.set_snoop_limit(128);
  g_host[2].u_host.set_snoop_limit(1);
  coh_bring_up(4'b1111);
  for (int h = 0; h < HOSTS; h++) begin
    apb_read(coh_host_reg(h, COH_HOST_STATUS_REG), value);
    if (int'(value[15:8]) != limits[h])
      fail($sformatf("host %0d: SNOOP_LIMIT reads %0d, expected %0d", h, value[15:8], limits[h]));
  end
  coh_share(4'b1111, 4'b0000, slot);

  // Every host reads every line, then each line is written uncached, which snoops all four
  for (int h = 0; h < HOSTS; h++) begin
    coh_work[h].delete();
    for (int offset = 0; offset < lines; offset++) coh_work[h].push_back(coh_line(h, slot, offset));
  end
  coh_start_readers(4'b1111);
  wait fork;
  coh_wait_idle(4'b1111, 50000, "reads");
  coh_mark_counters();
  fork
    begin
      jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(3);
      int ids[$];
      for (int offset = 0; offset < lines; offset++)
        ids.push_back(cache.post_write(coh_line(3, slot, offset), coh_data(3), '1));
      foreach (ids[n]) coh_wait_op(3, ids[n], 50000, "uncached writes");
    end
    begin
      int most[HOSTS] = '{0, 0, 0, 0};
      repeat (200) begin
        for (int h = 0; h < HOSTS; h++) begin
          apb_read(coh_host_reg(h, COH_HOST_STATUS_REG), value);
          if (int'(value[5:0]) > most[h]) most[h] = int'(value[5:0]);
        end
      end
      for (int h = 0; h < HOSTS; h++) begin
        progress($sformatf("host %0d: at most %0d snoops outstanding seen, limit %0d", h, most[h], limits[h]));
        if (most[h] > 32) fail($sformatf("host %0d: %0d snoops outstanding, more than the snoop table", h, most[h]));
      end
    end
  join
  coh_wait_idle(4'b1111, 50000, "snoops");
  coh_counter_deltas(deltas);
  progress(coh_deltas_text(deltas));
  for (int h = 0; h < 3; h++)
    if (deltas[COH_CTR_SNOOPS+h] != lines) fail($sformatf("host %0d: %0d snoops, expected %0d", h,
                                                          deltas[COH_CTR_SNOOPS+h], lines));
  for (int h = 0; h < HOSTS; h++) check_port_active(h);
endtask

// One set full of host 1's lines, then twice as many misses as eviction trackers while other hosts read and
// write the victim lines ahead of their eviction trackers (review row S17). Everything must complete
task automatic test_coh_evict_backlog();
  /*verilator no_inline_task*/
  int first;
  int victims[$];
  int misses[$];
  int ids[HOSTS][$];
  longint deltas[COH_COUNTERS];
  if (coh_set_lines() != FILTER_WAYS) fail("this test needs a filter whose set 0 of slice 0 has one line an extent per way");
  coh_bring_up(4'b1111);
  coh_share_many(4'b1111, 3, first);
  for (int n = 0; n < FILTER_WAYS; n++) victims.push_back(coh_set_line(n));

  progress($sformatf("host 1 holds the %0d ways, half of them dirty", FILTER_WAYS));
  foreach (victims[n]) begin
    bit [1:0] status;
    if (n % 2 == 0) coh_cache(1).store(coh_line(1, first, victims[n]), coh_data(1), '1, status);
    else coh_load_check(1, coh_line(1, first, victims[n]), '0, "fill");
  end
  coh_wait_idle(4'b0010, 20000, "fill");
  coh_mark_counters();

  progress($sformatf("%0d misses of host 0, with reads and writes of the victim lines by hosts 2 and 3 among them",
                     2 * victims.size()));
  for (int n = 0; n < 2 * victims.size(); n++) begin
    ids[0].push_back(coh_cache(0).post_load(coh_line(0, first + 1 + n % 2, victims[n / 2])));
    if (n < victims.size()) begin
      ids[2].push_back(coh_cache(2).post_load(coh_line(2, first, victims[n])));
      ids[3].push_back(coh_cache(3).post_write(coh_line(3, first, victims[victims.size() - 1 - n]), coh_data(3),
                                              coh_mask()));
    end
  end
  for (int h = 0; h < HOSTS; h++)
    for (int n = 0; n < ids[h].size(); n++) coh_wait_op(h, ids[h][n], 50000, "backlog");
  coh_wait_idle(4'b1111, 50000, "backlog");
  coh_counter_deltas(deltas);
  progress(coh_deltas_text(deltas));
  if (deltas[COH_CTR_EVICT] < 2 * victims.size())
    fail($sformatf("%0d evictions for %0d misses into a full set", deltas[COH_CTR_EVICT], 2 * victims.size()));
  coh_probe(first, victims, 0, 4'b1110, "victim lines");
  coh_probe(first + 1, victims, 1, 4'b1101, "missed lines");
  coh_probe(first + 2, victims, 1, 4'b1101, "missed lines");
endtask

// A corrected read of a shared line is written back, not dropped, because the scrub engine keeps the
// write-backs of SHARED extents (review row S26)
task automatic test_coh_scrub_shared();
  /*verilator no_inline_task*/
  int slot;
  int lines = 8;
  bit [511:0] data[8];
  bit [31:0] drops_before;
  bit [31:0] drops_after;
  bit [31:0] handed_before;
  bit [31:0] handed_after;
  longint writebacks_before;
  bit [1:0] status;
  coh_bring_up(4'b0011);
  coh_share(4'b0011, 4'b0000, slot);
  for (int n = 0; n < lines; n++) begin
    data[n] = coh_data(0);
    coh_cache(0).write(coh_line(0, slot, n), data[n], '1, status);
  end
  coh_wait_idle(4'b0001, 20000, "setup");
  apb_read(REG_SCRUB_DROPS, drops_before);
  apb_read(REG_SCRUB_WRITEBACKS, handed_before);
  writebacks_before = memory_writebacks();

  progress($sformatf("%0d shared lines read with one device failed", lines));
  for (int n = 0; n < lines; n++) begin
    set_line_fault(coh_device_line(slot, n), 1, FAULT_RANDOM, n, 0, 0);
    coh_load_check(1, coh_line(1, slot, n), data[n], "corrected read of a shared line");
    clear_line_fault(coh_device_line(slot, n));
  end
  repeat (2000) @(posedge clk);
  apb_read(REG_SCRUB_DROPS, drops_after);
  apb_read(REG_SCRUB_WRITEBACKS, handed_after);
  progress($sformatf("%0d lines written back, SCRUB_WRITEBACKS moved by %0d, SCRUB_DROPS by %0d",
                     memory_writebacks() - writebacks_before, handed_after - handed_before, drops_after - drops_before));
  if (drops_after != drops_before) fail($sformatf("%0d write-backs of shared lines dropped", drops_after - drops_before));
  if (handed_after - handed_before != lines)
    fail($sformatf("SCRUB_WRITEBACKS moved by %0d for %0d corrected reads", handed_after - handed_before, lines));
  if (memory_writebacks() - writebacks_before != lines)
    fail($sformatf("%0d of %0d corrected shared lines written back", memory_writebacks() - writebacks_before, lines));
  for (int n = 0; n < lines; n++) coh_load_check(0, coh_line(0, slot, n), data[n], "read after the write-back");
endtask

// Misbehaving and failed members

localparam int COH_REASON_SNOOP_TIMEOUT = 14;
localparam int COH_TICK = 256;

// Fail-stop of the silent member, measured from the last beat of the BI_SNP at the transmit pins to the last cycle
// the block transmitted to it. Both ends pass through the same transmit path, and the margin covers the flit's beats
// and the cycles between the fail-stop and the silent lanes.
localparam int COH_TIMEOUT_MARGIN = 32;

// Pop every record of a queue, with codes and addresses
task automatic coh_pop_records(int which, output int codes[$], output bit [39:0] addrs[$]);
  bit [31:0] status;
  bit [31:0] rec0;
  bit [31:0] rec1;
  codes = {};
  addrs = {};
  apb_read(reg_errq_status(which), status);
  for (int n = 0; n < int'(status[4:0]); n++) begin
    apb_read(reg_errq_rec0(which), rec0);
    apb_read(reg_errq_rec1(which), rec1);
    codes.push_back(int'(rec1[20:16]));
    addrs.push_back({rec1[7:0], rec0});
  end
endtask

// Empty every queue before a case, so that later records belong to it
task automatic coh_clear_all_records();
  for (int which = 0; which <= ERRQ_GLOBAL; which++) clear_records(which);
endtask

// Check that hosts saw no error of their own, allowing lane and retrain records
task automatic coh_expect_quiet_queues(bit [HOSTS-1:0] mask, string what);
  for (int h = 0; h < HOSTS; h++) begin
    int codes[$];
    bit [39:0] addrs[$];
    if (!mask[h]) continue;
    coh_pop_records(h, codes, addrs);
    foreach (codes[n]) begin
      if (codes[n] == 12 || codes[n] == 13) continue;
      fail($sformatf("%s: host %0d queue holds code %0d address %h", what, h, codes[n], addrs[n]));
    end
  end
endtask

// Find code 19 once for each expected device line in the global queue, and print the other records
task automatic coh_expect_poison_records(longint lines[$], string what);
  int codes[$];
  bit [39:0] addrs[$];
  coh_pop_records(ERRQ_GLOBAL, codes, addrs);
  foreach (codes[n]) progress($sformatf("%s: global record code %0d address %h", what, codes[n], addrs[n]));
  foreach (lines[k]) begin
    int seen = 0;
    foreach (codes[n]) if (codes[n] == ER_COH_POISON && addrs[n] == 40'(lines[k])) seen++;
    if (seen != 1) fail($sformatf("%s: %0d records of code 19 for device line %h, expected 1", what, seen, lines[k]));
  end
  foreach (codes[n]) begin
    if (codes[n] == ER_COH_POISON && !(longint'(addrs[n]) inside {lines}))
      fail($sformatf("%s: code 19 for device line %h, which no failed holder held E", what, addrs[n]));
  end
endtask

// The checker knows which poisoned writes a failed E holder needs, so it must report nothing here
task automatic coh_expect_poison_writes(int found_before[CK_KINDS], int expected, string what);
  for (int k = 0; k < CK_KINDS; k++) begin
    check_e kind = check_e'(k);
    if (coh.found[k] != found_before[k])
      fail($sformatf("%s: %0d new %s reports of the checker", what, coh.found[k] - found_before[k], kind.name()));
  end
  progress($sformatf("%s: %0d poisoned writes of shared lines required by the checker, %0d written, %0d expected",
                     what, coh.poisons_required, coh.poisons_written + coh.poisons_withdrawn, expected));
  if (coh.poisons_required != expected || coh.poisons_written + coh.poisons_withdrawn != expected)
    fail($sformatf("%s: %0d poisoned writes required and %0d written, expected %0d", what, coh.poisons_required,
                   coh.poisons_written + coh.poisons_withdrawn, expected));
endtask

task automatic coh_snapshot_checker(output int found[CK_KINDS]);
  for (int k = 0; k < CK_KINDS; k++) found[k] = coh.found[k];
endtask

// Private extents at index 0, device extent 8 + host, with the cache tags kept out of private traffic
task automatic coh_private_all();
  for (int h = 0; h < HOSTS; h++) begin
    jpm_tb_cache_pkg::jpm_tb_cache cache = coh_cache(h);
    map_extent(h, 0, 8 + h, 1);
    cache.set_tags(COH_CACHE_TAG_FIRST, COH_CACHE_TAG_LAST);
    for (int t = COH_CACHE_TAG_FIRST; t <= COH_CACHE_TAG_LAST; t++) void'(model.take_chosen_tag(h, t));
  end
endtask

task automatic coh_fail_count(int host, output bit [31:0] count);
  apb_read(link_reg(host, LINK_PORT_FAIL_STOPS), count);
endtask

// Cause a malformed flit on a host with reads queued behind it, and wait for the fail-stop
task automatic coh_malformed_stop(int host, string what);
  longint started = cycle;
  longint stop;
  `JPM_COH_DO(host, inject_malformed(0))
  link_reads(host, 8);
  link_wait_stop(host, started, 20000, stop);
  if (stop < 0) return;
  progress($sformatf("%s: host %0d port stopped transmitting in cycle %0d", what, host, stop));
  repeat (100) @(posedge clk);
  link_expect_failed(host, LINK_REASON_MALFORMED);
  coh.host_failed(host, stop);
  `JPM_COH_DO(host, flush_requests())
  model.abandon_host(host);
  link_wait_down(host, 2000);
endtask

// A member that holds lines and never answers a snoop, with SNOOP_TIMEOUT at 2 and then at 0
task automatic test_coh_snoop_timeout();
  /*verilator no_inline_task*/
  int timeout = 2;
  int slot;
  int id;
  int position;
  bit [31:0] value;
  bit [31:0] stops_before;
  bit [31:0] stops_after;
  bit [1:0] status;
  bit [511:0] data;
  bit [511:0] data_a;
  bit [511:0] data_b;
  bit [511:0] data_c;
  longint snoop_pin;
  longint stop = -1;
  longint low = longint'(timeout - 1) * COH_TICK + 1;
  longint high = longint'(timeout) * COH_TICK;
  longint waited;
  longint poison_lines[$];
  int found_before[CK_KINDS];
  jpm_tb_cache_pkg::jpm_tb_cache silent;
  jpm_tb_cache_pkg::jpm_tb_cache owner;

  coh_bring_up(4'b1111);
  coh_private_all();
  coh_share(4'b1011, 4'b0000, slot);
  silent = coh_cache(0);
  owner = coh_cache(1);

  // Give host 0 line 0 E dirty and line 1 S, and host 3 line 2 E dirty
  data_a = coh_data(0);
  data_b = coh_data(1);
  data_c = coh_data(3);
  owner.write(coh_line(1, slot, 1), data_b, '1, status);
  if (status != TB_ST_OK) fail($sformatf("write of line 1 got status %0d", status));
  silent.store(coh_line(0, slot, 0), data_a, '1, status);
  if (status != TB_ST_OK) fail($sformatf("host 0 store of line 0 got status %0d", status));
  coh_load_check(0, coh_line(0, slot, 1), data_b, "host 0 read of line 1");
  coh_cache(3).store(coh_line(3, slot, 2), data_c, '1, status);
  if (status != TB_ST_OK) fail($sformatf("host 3 store of line 2 got status %0d", status));
  if (silent.state_of(coh_line(0, slot, 0)) != jpm_tb_cache_pkg::TB_LS_E || !silent.dirty_of(coh_line(0, slot, 0)))
    fail("host 0 does not hold line 0 E dirty");
  if (silent.state_of(coh_line(0, slot, 1)) != jpm_tb_cache_pkg::TB_LS_S) fail("host 0 does not hold line 1 S");
  progress("host 0 holds line 0 E dirty and line 1 S, host 3 holds line 2 E dirty");

  // Set a timeout of 2 ticks and silence host 0
  apb_write(REG_SNOOP_TIMEOUT, 32'(timeout));
  apb_read(REG_SNOOP_TIMEOUT, value);
  if (value != 32'(timeout)) fail($sformatf("SNOOP_TIMEOUT reads %0d after writing %0d", value, timeout));
  coh_clear_all_records();
  coh_fail_count(0, stops_before);
  coh_snapshot_checker(found_before);
  coh_clear_logs();
  silent.swallow_snoops = 1;
  spec_allow_poison(coh_device_line(slot, 0));
  poison_lines.push_back(coh_device_line(slot, 0));

  fork
    run_traffic(4'b1110, 300, 50, 30);
    begin
      owner.own_load_pct = 100;
      id = owner.post_load(coh_line(1, slot, 0));
      owner.own_load_pct = 0;
      progress("host 1 sends RD_OWN of line 0");

      // Wait for the BI_SNP that host 0 swallows
      waited = 0;
      position = -1;
      while (position < 0 && waited < 5000) begin
        @(posedge clk);
        waited++;
        position = coh_find(0, jpm_tb_cache_pkg::CE_SNOOP, coh_line(0, slot, 0), -1);
      end
      if (position < 0) begin
        stop_traffic = 1;
        fail("no BI_SNP of line 0 reached host 0 within 5,000 cycles");
      end else begin
        snoop_pin = coh_logged(0, position).pin;
        progress($sformatf("host 0 took the BI_SNP of line 0, last beat at the transmit pins in cycle %0d",
                           snoop_pin));
        link_wait_stop(0, snoop_pin, 4 * high + 2000, stop);
        if (stop < 0) begin
          stop_traffic = 1;
          progress("host 0 never fail-stopped, so host 1's RD_OWN cannot end: the test stops here");
        end else begin
          measure("coh_snoop_timeout_fail_stop", real'(stop - snoop_pin), "cycles",
                  $sformatf("%0d to %0d, margin %0d", low, high, COH_TIMEOUT_MARGIN));
          if (stop - snoop_pin < low - COH_TIMEOUT_MARGIN || stop - snoop_pin > high + COH_TIMEOUT_MARGIN)
            fail($sformatf("host 0 fail-stopped %0d cycles after its BI_SNP, expected %0d to %0d within %0d",
                           stop - snoop_pin, low, high, COH_TIMEOUT_MARGIN));
        end
      end
      if (stop >= 0) coh_wait_op(1, id, 20000, "host 1 RD_OWN of line 0");
      if (stop >= 0 && owner.op_done(id)) begin
        progress($sformatf("host 1 RD_OWN of line 0 ended with status %0d", owner.op_status(id)));
        if (owner.op_status(id) != TB_ST_POISON)
          fail($sformatf("host 1 RD_OWN of line 0 got status %0d, expected POISON", owner.op_status(id)));
        if (owner.held(coh_line(1, slot, 0))) fail("host 1 installed line 0 from a POISON response");
        owner.forget(id);
      end
    end
  join
  if (stop < 0) begin
    link_port_t port;
    link_read_port(0, port);
    progress($sformatf("host 0 port state %0d reason %0d, %0d cycles after its BI_SNP", port.state, port.reason,
                       cycle - snoop_pin));
    stop_traffic = 0;
    drain_and_check();
    coh_expect_quiet_queues(4'b1110, "snoop timeout");
  end else begin
    repeat (100) @(posedge clk);
    link_expect_failed(0, COH_REASON_SNOOP_TIMEOUT);
    coh.host_failed(0, stop);
    coh_fail_count(0, stops_after);
    if (stops_after != stops_before + 1) fail($sformatf("host 0: FAIL_STOPS went from %0d to %0d", stops_before,
                                                        stops_after));
    `JPM_COH_DO(0, flush_requests())
    model.abandon_host(0);
    drain_and_check();
    apb_read(COH_REG_POISONS, value);
    progress($sformatf("COH_POISONS %0d", value));
    if (value != 1) fail($sformatf("COH_POISONS reads %0d, expected 1", value));

    // Read the S line from a third host and check the records
    coh_load_check(3, coh_line(3, slot, 1), data_b, "host 3 read of line 1 after the fail-stop");
    progress("host 3 read line 1, which host 0 held S, and checked its data");
    coh_expect_poison_records(poison_lines, "snoop timeout");
    coh_expect_quiet_queues(4'b1110, "snoop timeout");
    coh_expect_poison_writes(found_before, 1, "snoop timeout");
    for (int h = 1; h < HOSTS; h++) check_port_active(h);
  end

  // Turn the timeout off and silence host 3, whose snoop of line 2 waits beside private traffic
  apb_write(REG_SNOOP_TIMEOUT, 32'h0);
  coh_fail_count(3, stops_before);
  coh_cache(3).swallow_snoops = 1;
  owner.own_load_pct = 100;
  id = owner.post_load(coh_line(1, slot, 2));
  owner.own_load_pct = 0;
  progress("SNOOP_TIMEOUT 0: host 1 sends RD_OWN of line 2, which host 3 holds E and does not answer");
  begin
    longint start = cycle;
    run_traffic(4'b1110, 1000, 50, 30);
    drain_and_check();
    waited = cycle - start;
  end
  progress($sformatf("private traffic of hosts 1 to 3 drained in %0d cycles", waited));
  position = coh_find(3, jpm_tb_cache_pkg::CE_SNOOP, coh_line(3, slot, 2), -1);
  if (position < 0) fail("no BI_SNP of line 2 reached host 3");
  else begin
    // Hold the snoop for 40 ticks, well past the reset limit of 16
    snoop_pin = coh_logged(3, position).pin;
    while (cycle - snoop_pin < 40 * COH_TICK) @(posedge clk);
    progress($sformatf("the snoop of line 2 has waited %0d cycles, %0d ticks", cycle - snoop_pin,
                       (cycle - snoop_pin) / COH_TICK));
  end
  check_port_active(3);
  coh_fail_count(3, stops_after);
  if (stops_after != stops_before) fail("host 3 fail-stopped with SNOOP_TIMEOUT at 0");
  if (owner.op_done(id)) fail($sformatf("host 1 RD_OWN of line 2 ended with status %0d while its snoop waits",
                                        owner.op_status(id)));
  coh_expect_quiet_queues(4'b1110, "snoop timeout off");
  for (int h = 1; h < HOSTS; h++) check_port_active(h);
endtask

// A member's port fail-stops. The other members' accesses to the lines it held complete, its restart is refused
// with COH_BUSY until its fail-stop sweep is over, and it then reads as a member again. A private host's restart
// is accepted at once.
task automatic test_coh_restart_member();
  /*verilator no_inline_task*/
  int slot;
  bit [31:0] value;
  bit [1:0] status;
  bit [511:0] written[4];
  bit [511:0] fresh;
  longint poison_lines[$];
  int found_before[CK_KINDS];
  int ids[2];
  jpm_tb_cache_pkg::jpm_tb_cache failed;
  jpm_tb_cache_pkg::jpm_tb_cache other;

  coh_bring_up(4'b1111);
  coh_private_all();
  coh_share(4'b1011, 4'b0000, slot);
  failed = coh_cache(0);
  other = coh_cache(1);

  // Give host 0 line 0 E dirty, line 1 E clean, line 2 S alone and line 3 S beside host 3
  for (int offset = 0; offset < 4; offset++) begin
    written[offset] = coh_data(1);
    other.write(coh_line(1, slot, offset), written[offset], '1, status);
    if (status != TB_ST_OK) fail($sformatf("write of line %0d got status %0d", offset, status));
  end
  fresh = coh_data(0);
  failed.store(coh_line(0, slot, 0), fresh, '1, status);
  if (status != TB_ST_OK) fail($sformatf("host 0 store of line 0 got status %0d", status));
  coh_load_own_check(0, coh_line(0, slot, 1), written[1], "host 0 RD_OWN of line 1");
  coh_load_check(0, coh_line(0, slot, 2), written[2], "host 0 read of line 2");
  coh_load_check(3, coh_line(3, slot, 3), written[3], "host 3 read of line 3");
  coh_load_check(0, coh_line(0, slot, 3), written[3], "host 0 read of line 3");
  if (failed.state_of(coh_line(0, slot, 1)) != jpm_tb_cache_pkg::TB_LS_E) fail("host 0 does not hold line 1 E");
  if (failed.state_of(coh_line(0, slot, 2)) != jpm_tb_cache_pkg::TB_LS_S) fail("host 0 does not hold line 2 S");
  progress("host 0 holds line 0 E dirty, line 1 E clean, lines 2 and 3 S");

  coh_clear_all_records();
  coh_snapshot_checker(found_before);
  for (int offset = 0; offset < 2; offset++) begin
    spec_allow_poison(coh_device_line(slot, offset));
    poison_lines.push_back(coh_device_line(slot, offset));
  end

  // Fail host 0 beside private traffic of hosts 1 and 3
  fork
    run_traffic(4'b1010, 400, 50, 30);
    coh_malformed_stop(0, "member");
  join

  // Reach the lines host 0 held from the other members
  ids[0] = other.post_raw(TB_OP_RD_OWN, coh_line(1, slot, 0));
  ids[1] = other.post_raw(TB_OP_RD_OWN, coh_line(1, slot, 1));
  foreach (ids[n]) begin
    coh_wait_op(1, ids[n], 20000, $sformatf("host 1 RD_OWN of line %0d", n));
    if (!other.op_done(ids[n])) continue;
    progress($sformatf("host 1 RD_OWN of line %0d, held E by host 0: status %0d", n, other.op_status(ids[n])));
    if (other.op_status(ids[n]) != TB_ST_POISON)
      fail($sformatf("host 1 RD_OWN of line %0d got status %0d, expected POISON", n, other.op_status(ids[n])));
    other.forget(ids[n]);
  end
  fresh = coh_data(1);
  other.write(coh_line(1, slot, 2), fresh, '1, status);
  progress($sformatf("host 1 full write of line 2, held S by host 0: status %0d", status));
  if (status != TB_ST_OK) fail($sformatf("host 1 write of line 2 got status %0d, expected OK", status));
  coh_load_check(3, coh_line(3, slot, 2), fresh, "host 3 read of line 2 after the write");
  coh_load_check(1, coh_line(1, slot, 3), written[3], "host 1 read of line 3, held S by hosts 0 and 3");
  progress("host 3 read line 2 after the write and host 1 read line 3, and both checked their data");
  apb_read(COH_REG_POISONS, value);
  progress($sformatf("COH_POISONS %0d", value));
  if (value != 2) fail($sformatf("COH_POISONS reads %0d, expected 2", value));
  coh_expect_poison_records(poison_lines, "member fail-stop");
  coh_expect_quiet_queues(4'b1010, "member fail-stop");

  // Restart the member once its fail-stop sweep is over. Until then every
  // refusal must name COH_BUSY.
  begin
    longint start = cycle;
    longint waited;
    bit accepted = 0;
    int refusals = 0;
    while (!accepted && cycle - start < 40000) begin
      apb_write(link_reg(0, LINK_PORT_CTRL), LINK_CTRL_ENABLE | LINK_CTRL_RESTART);
      apb_read(link_reg(0, LINK_PORT_RESTART), value);
      accepted = value[1:0] == 2'd1;
      if (!accepted) begin
        if (value[1:0] != 2'd2 || !value[7] || value[4])
          fail($sformatf("host 0 restart: PORT_RESTART %h, expected RESULT refused with COH_BUSY while its sweep runs",
                         value));
        refusals++;
        repeat (256) @(posedge clk);
      end
    end
    progress($sformatf("host 0 restart accepted %0d cycles after the first request, %0d refusals with COH_BUSY",
                       cycle - start, refusals));
    if (!accepted) fail("host 0 restart still refused 40000 cycles after its fail-stop");
    else begin
      link_wait_up(0, LINK_UP_CYCLES, waited);
      progress($sformatf("host 0 link up again after %0d cycles", waited));
      coh.host_restarted(0);
      coh_load_check(0, coh_line(0, slot, 2), fresh, "host 0 read of line 2 after its restart");
      progress("host 0 read line 2 again as a member after its restart");
    end
  end

  // Fail and restart the private host, then run clean traffic
  coh_malformed_stop(2, "private host");
  link_restart(2, 100000);
  coh.host_restarted(2);
  run_traffic(4'b1110, 300, 50, 30);
  drain_and_check();
  for (int h = 1; h < HOSTS; h++) check_port_active(h);
  coh_expect_poison_writes(found_before, 2, "member fail-stop");
endtask

task automatic run_coh_test(string name, output bit handled);
  handled = 1;
  case (name)
    "coh_map_shared": test_coh_map_shared();
    "coh_own_then_partial": test_coh_own_then_partial();
    "coh_read_then_full": test_coh_read_then_full();
    "coh_model_read_then_partial": test_coh_model_read_then_partial();
    "coh_model_own_then_partial": test_coh_model_own_then_partial();
    "coh_own_credit_hold": test_coh_own_credit_hold();
    "coh_wb_cross": test_coh_wb_cross();
    "coh_snoop_read_wait": test_coh_snoop_read_wait();
    "coh_read_pair": test_coh_read_pair();
    "coh_readonly": test_coh_readonly();
    "coh_private_own": test_coh_private_own();
    "coh_malformed": test_coh_malformed();
    "coh_measure": test_coh_measure();
    "coh_evict_rate": test_coh_evict_rate();
    "coh_model_victim_reinstall": test_coh_model_victim_reinstall();
    "coh_model_victim_steal": test_coh_model_victim_steal();
    "coh_model_all_ways_evicting": test_coh_model_all_ways_evicting();
    "coh_model_same_set_back_to_back": test_coh_model_same_set_back_to_back();
    "coh_one_set": test_coh_one_set();
    "coh_reset_filter": test_coh_reset_filter();
    "coh_snoop_limit": test_coh_snoop_limit();
    "coh_evict_backlog": test_coh_evict_backlog();
    "coh_scrub_shared": test_coh_scrub_shared();
    "coh_snoop_timeout": test_coh_snoop_timeout();
    "coh_restart_member": test_coh_restart_member();
    default: handled = 0;
  endcase
endtask

`undef JPM_COH_DO
