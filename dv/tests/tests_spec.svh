// Late partner, silent partner and internal memory tests

// Registers
localparam bit [11:0] SPEC_RETRAIN_LEAK = 12'h05C;
localparam bit [11:0] SPEC_TRAIN_TIMEOUT = 12'h064;
localparam bit [11:0] SPEC_SILENCE_TIMEOUT = 12'h068;
localparam bit [11:0] SPEC_SRAM_SEC_BASE = 12'h0A0;
localparam bit [11:0] SPEC_PORT_TRAIN_ATTEMPTS = 12'h00C;

// SRAM_SEC_* in register order
localparam int SPEC_SEC_DEC = 0;
localparam int SPEC_SEC_MEM = 1;
localparam int SPEC_SEC_PORT = 2;
localparam int SPEC_SEC_INGRESS = 3;
localparam int SPEC_SEC_RSP = 4;
localparam int SPEC_SEC_COUNT = 5;

// Port states, fail-stop reasons and record codes
localparam int SPEC_STATE_TRAIN = 1;
localparam int SPEC_REASON_TRAIN_TIMEOUT = 3;
localparam int SPEC_REASON_REPLAY_ECC = 8;
localparam int SPEC_REASON_INGRESS_ECC = 11;
localparam int SPEC_CAUSE_TRAIN_TIMEOUT = 3;
localparam int SPEC_CAUSE_SILENCE = 4;
localparam int SPEC_CODE_TABLE_DED = 5;
localparam int SPEC_CODE_WDB_DED = 10;
localparam int SPEC_CODE_FAIL_STOP = 11;
localparam int SPEC_CODE_RETRAIN = 13;
localparam int SPEC_CODE_SEC = 15;
localparam int SPEC_CODE_RSP_DED = 16;
localparam int SPEC_CODE_RRB_DED = 17;

// Code 15 address bits of a host queue
localparam int SPEC_SEC_BIT_TABLE = 0;
localparam int SPEC_SEC_BIT_REPLAY = 1;
localparam int SPEC_SEC_BIT_WDB = 2;
localparam int SPEC_SEC_BIT_INGRESS = 3;

// Late and silent partner settings
localparam longint SPEC_LATE_START = 200000;
localparam int SPEC_POLL_GAP = 32;
localparam int SPEC_POLL_SLACK = 120;
localparam int SPEC_RETRAIN_LIMIT = 4;
localparam int SPEC_SILENT_CREDITS = 16;
localparam int SPEC_SILENT_TRAIN_TIMEOUT = 4096;

// Word widths of the RAMs, check bits included
localparam int SPEC_REPLAY_W = 523;
localparam int SPEC_WDB_W = 587;
localparam int SPEC_INGRESS_W = 64;
localparam int SPEC_TABLE_W = 19;
localparam int SPEC_RRB_W = 523;
localparam int SPEC_META_W = 40;

// Index mapped for the extent-table double-bit error
localparam int SPEC_FLIP_INDEX = 2;

typedef enum int {
  SPEC_RAM_REPLAY,
  SPEC_RAM_WDB,
  SPEC_RAM_INGRESS,
  SPEC_RAM_TABLE,
  SPEC_RAM_RRB,
  SPEC_RAM_RD_META,
  SPEC_RAM_WR_META
} spec_ram_e;

// One expected record, with the address bits that are compared
typedef struct {
  int        code;
  int        tag;
  bit [39:0] addr;
  bit [39:0] mask;
} spec_record_t;

`define JPM_SPEC_DO(h, call) \
  case (h) \
    0: g_host[0].u_host.call; \
    1: g_host[1].u_host.call; \
    2: g_host[2].u_host.call; \
    default: g_host[3].u_host.call; \
  endcase

`define JPM_SPEC_GET(h, field) \
  ((h) == 0 ? g_host[0].u_host.field : (h) == 1 ? g_host[1].u_host.field : \
   (h) == 2 ? g_host[2].u_host.field : g_host[3].u_host.field)

int spec_flips_armed = 0;

function automatic spec_record_t spec_record(int code, int tag, bit [39:0] addr, bit [39:0] mask = '1);
  spec_record_t record;
  record.code = code;
  record.tag = tag;
  record.addr = addr;
  record.mask = mask;
  return record;
endfunction

function automatic int spec_axi_port(longint device_line);
  return int'((device_line >> 2) & 3);
endfunction

// A line of the host's extent at an index that lives on one AXI port
function automatic bit [39:0] spec_line_on_port(int host, int index, int port, int pick);
  int offset = 16 * (pick % (LINES_PER_EXTENT / 16)) + 4 * port + (pick / (LINES_PER_EXTENT / 16)) % 4;
  return model.host_line(index, offset);
endfunction

function automatic longint spec_device_line(int host, bit [39:0] line);
  int index = model.index_of(line);
  return (longint'(model.table_entry[host][index].device_extent) << (EXTENT_LOG2 - 6)) |
      (longint'(line) & (LINES_PER_EXTENT - 1));
endfunction

function automatic bit [1023:0] spec_pattern(int width, int bits);
  bit [1023:0] pattern = '0;
  int first = $urandom_range(width - 1);
  int second;
  pattern[first] = 1'b1;
  if (bits == 2) begin
    do second = $urandom_range(width - 1); while (second == first);
    pattern[second] = 1'b1;
  end
  return pattern;
endfunction

// Predict one request and hand it to its host, returning the tag
task automatic spec_send(int host, tb_req_op_e op, bit [39:0] line, output int tag);
  tb_req_t request;
  while (model.tags_free(host) == 0) @(posedge clk);
  tag = model.take_tag(host);
  request = make_request(host, op, line, tag);
  model.expect_request(host, request, cycle);
  host_send(host, request);
endtask

task automatic spec_wait_idle(int host);
  wait_host_idle(host, 20000);
  repeat (200) @(posedge clk);
endtask

task automatic spec_port_reg(int host, bit [11:0] offset, output bit [31:0] value);
  apb_read(link_reg(host, offset), value);
endtask

task automatic spec_read_sec(output bit [31:0] counts[SPEC_SEC_COUNT]);
  for (int k = 0; k < SPEC_SEC_COUNT; k++) apb_read(SPEC_SRAM_SEC_BASE + 12'(4 * k), counts[k]);
endtask

// One SRAM_SEC_* counter moved by delta and the others not at all
task automatic spec_check_sec(bit [31:0] counts_before[SPEC_SEC_COUNT], int which, int delta, string label);
  bit [31:0] after[SPEC_SEC_COUNT];
  spec_read_sec(after);
  for (int k = 0; k < SPEC_SEC_COUNT; k++) begin
    int expected = (k == which) ? delta : 0;
    if (after[k] - counts_before[k] != 32'(expected))
      fail($sformatf("%s: SRAM_SEC register %0d moved by %0d, expected %0d", label, k, after[k] - counts_before[k],
                     expected));
  end
endtask

// Pop every record of a queue and compare them, in order, with the list
task automatic spec_expect_records(int queue, spec_record_t expected[$], string label);
  bit [31:0] status;
  bit [31:0] rec0;
  bit [31:0] rec1;
  int count;
  apb_read(reg_errq_status(queue), status);
  count = int'(status[4:0]);
  if (status[ERRQ_OVERFLOW_BIT]) fail($sformatf("%s: queue %0d overflowed", label, queue));
  if (count != expected.size())
    fail($sformatf("%s: queue %0d holds %0d records, expected %0d", label, queue, count, expected.size()));
  for (int n = 0; n < count; n++) begin
    int code;
    int tag;
    bit [39:0] addr;
    apb_read(reg_errq_rec0(queue), rec0);
    apb_read(reg_errq_rec1(queue), rec1);
    code = int'(rec1[20:16]);
    tag = int'(rec1[15:8]);
    addr = {rec1[7:0], rec0};
    progress($sformatf("%s: queue %0d record code %0d tag %0d address %h", label, queue, code, tag, addr));
    if (!rec1[REC1_VALID_BIT]) fail($sformatf("%s: queue %0d record without VALID", label, queue));
    if (n >= expected.size()) continue;
    if (code != expected[n].code || (expected[n].tag >= 0 && tag != expected[n].tag) ||
        ((addr ^ expected[n].addr) & expected[n].mask) != 0)
      fail($sformatf("%s: queue %0d record %0d is code %0d tag %0d address %h, expected code %0d tag %0d address %h mask %h",
                     label, queue, n, code, tag, addr, expected[n].code, expected[n].tag, expected[n].addr,
                     expected[n].mask));
  end
endtask

// A read of a poisoned line raises code 9, which the specification does not place in either queue
task automatic spec_expect_poison_record(int host, int tag, longint device_line, string label);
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
      if (code == ER_POISON && addr == 40'(device_line) &&
          (record_tag == tag || (queues[k] == ERRQ_GLOBAL && record_tag == 0)))
        found++;
    end
  end
  if (found != 1 || total != 1)
    fail($sformatf("%s: %0d records in host %0d's and the global queue, expected only code %0d for device line %h",
                   label, total, host, ER_POISON, device_line));
endtask

task automatic spec_expect_no_records(int queue, string label);
  spec_record_t none[$];
  spec_expect_records(queue, none, label);
endtask

task automatic spec_clear_all_records();
  for (int queue = 0; queue <= ERRQ_GLOBAL; queue++) clear_records(queue);
endtask

// Counters of a port that the other hosts must keep
task automatic spec_port_counts(int host, output bit [31:0] counts[3]);
  spec_port_reg(host, SPEC_PORT_TRAIN_ATTEMPTS, counts[0]);
  spec_port_reg(host, LINK_PORT_RETRAINS, counts[1]);
  spec_port_reg(host, LINK_PORT_FAIL_STOPS, counts[2]);
endtask

// The hosts in the mask kept their link, counters and queues untouched
task automatic spec_check_undisturbed(bit [HOSTS-1:0] mask, bit [31:0] counts_before[HOSTS][3], int agent_before[HOSTS],
                                      string label);
  for (int h = 0; h < HOSTS; h++) begin
    bit [31:0] after[3];
    if (!mask[h]) continue;
    spec_port_counts(h, after);
    if (after[0] != counts_before[h][0] || after[1] != counts_before[h][1] || after[2] != counts_before[h][2])
      fail($sformatf("%s: port %0d attempts, retrains and fail-stops went from %0d %0d %0d to %0d %0d %0d", label, h,
                     counts_before[h][0], counts_before[h][1], counts_before[h][2], after[0], after[1], after[2]));
    if (`JPM_SPEC_GET(h, retrains) != agent_before[h])
      fail($sformatf("%s: host %0d agent retrained %0d times", label, h, `JPM_SPEC_GET(h, retrains) - agent_before[h]));
    check_port_active(h);
    spec_expect_no_records(h, $sformatf("%s, host %0d", label, h));
  end
endtask

task automatic spec_expect_session(int host);
  link_port_t port;
  link_read_port(host, port);
  if (port.state != LINK_STATE_ACTIVE || !port.session)
    fail($sformatf("port %0d: state %0d session %0d after traffic, expected ACTIVE with a session", host, port.state,
                   port.session));
endtask

// Arm a flip of the next read of one RAM; the call may wait for that read, so it runs on its own
task automatic spec_arm(spec_ram_e ram, int unit, int bank, bit [1023:0] pattern, int address);
  spec_flips_armed++;
  progress($sformatf("flip of %0d bits armed on %s %0d bank %0d address %0d", $countones(pattern), ram.name(), unit,
                     bank, address));
`ifdef JPM_NETLIST
  // Refuse the flip, because the netlist keeps no RAM model to reach
  fail($sformatf("flip of %s %0d reaches into the RTL hierarchy and does not run on the netlist", ram.name(), unit));
`else
  fork
    begin
      case (ram)
        SPEC_RAM_REPLAY:
        case (unit)
          0: u_dut.g_port[0].u_port.u_ftx.u_replay_ram.flip_next_read(pattern[SPEC_REPLAY_W-1:0], address);
          1: u_dut.g_port[1].u_port.u_ftx.u_replay_ram.flip_next_read(pattern[SPEC_REPLAY_W-1:0], address);
          2: u_dut.g_port[2].u_port.u_ftx.u_replay_ram.flip_next_read(pattern[SPEC_REPLAY_W-1:0], address);
          default: u_dut.g_port[3].u_port.u_ftx.u_replay_ram.flip_next_read(pattern[SPEC_REPLAY_W-1:0], address);
        endcase
        SPEC_RAM_WDB:
        case (unit)
          0: u_dut.g_port[0].u_port.u_msg.u_wdb.u_ram.flip_next_read(pattern[SPEC_WDB_W-1:0], address);
          1: u_dut.g_port[1].u_port.u_msg.u_wdb.u_ram.flip_next_read(pattern[SPEC_WDB_W-1:0], address);
          2: u_dut.g_port[2].u_port.u_msg.u_wdb.u_ram.flip_next_read(pattern[SPEC_WDB_W-1:0], address);
          default: u_dut.g_port[3].u_port.u_msg.u_wdb.u_ram.flip_next_read(pattern[SPEC_WDB_W-1:0], address);
        endcase
        SPEC_RAM_INGRESS:
        case (2 * unit + bank)
          0: u_dut.g_port[0].u_port.u_msg.u_ingress.g_bank[0].u_ram.flip_next_read(pattern[SPEC_INGRESS_W-1:0], address);
          1: u_dut.g_port[0].u_port.u_msg.u_ingress.g_bank[1].u_ram.flip_next_read(pattern[SPEC_INGRESS_W-1:0], address);
          2: u_dut.g_port[1].u_port.u_msg.u_ingress.g_bank[0].u_ram.flip_next_read(pattern[SPEC_INGRESS_W-1:0], address);
          3: u_dut.g_port[1].u_port.u_msg.u_ingress.g_bank[1].u_ram.flip_next_read(pattern[SPEC_INGRESS_W-1:0], address);
          4: u_dut.g_port[2].u_port.u_msg.u_ingress.g_bank[0].u_ram.flip_next_read(pattern[SPEC_INGRESS_W-1:0], address);
          5: u_dut.g_port[2].u_port.u_msg.u_ingress.g_bank[1].u_ram.flip_next_read(pattern[SPEC_INGRESS_W-1:0], address);
          6: u_dut.g_port[3].u_port.u_msg.u_ingress.g_bank[0].u_ram.flip_next_read(pattern[SPEC_INGRESS_W-1:0], address);
          default:
          u_dut.g_port[3].u_port.u_msg.u_ingress.g_bank[1].u_ram.flip_next_read(pattern[SPEC_INGRESS_W-1:0], address);
        endcase
        SPEC_RAM_TABLE:
        case (unit)
          0: u_dut.u_dec.g_host[0].u_host.u_table.flip_next_read(pattern[SPEC_TABLE_W-1:0], address);
          1: u_dut.u_dec.g_host[1].u_host.u_table.flip_next_read(pattern[SPEC_TABLE_W-1:0], address);
          2: u_dut.u_dec.g_host[2].u_host.u_table.flip_next_read(pattern[SPEC_TABLE_W-1:0], address);
          default: u_dut.u_dec.g_host[3].u_host.u_table.flip_next_read(pattern[SPEC_TABLE_W-1:0], address);
        endcase
        SPEC_RAM_RRB:
        case (unit)
          0: u_dut.u_mem.g_port[0].u_port.u_rrb.u_ram.flip_next_read(pattern[SPEC_RRB_W-1:0], address);
          1: u_dut.u_mem.g_port[1].u_port.u_rrb.u_ram.flip_next_read(pattern[SPEC_RRB_W-1:0], address);
          2: u_dut.u_mem.g_port[2].u_port.u_rrb.u_ram.flip_next_read(pattern[SPEC_RRB_W-1:0], address);
          default: u_dut.u_mem.g_port[3].u_port.u_rrb.u_ram.flip_next_read(pattern[SPEC_RRB_W-1:0], address);
        endcase
        SPEC_RAM_RD_META:
        case (unit)
          0: u_dut.u_mem.g_port[0].u_port.u_rd_table.u_ram.flip_next_read(pattern[SPEC_META_W-1:0], address);
          1: u_dut.u_mem.g_port[1].u_port.u_rd_table.u_ram.flip_next_read(pattern[SPEC_META_W-1:0], address);
          2: u_dut.u_mem.g_port[2].u_port.u_rd_table.u_ram.flip_next_read(pattern[SPEC_META_W-1:0], address);
          default: u_dut.u_mem.g_port[3].u_port.u_rd_table.u_ram.flip_next_read(pattern[SPEC_META_W-1:0], address);
        endcase
        default:
        case (unit)
          0: u_dut.u_mem.g_port[0].u_port.u_wrsp.u_meta.flip_next_read(pattern[SPEC_META_W-1:0], address);
          1: u_dut.u_mem.g_port[1].u_port.u_wrsp.u_meta.flip_next_read(pattern[SPEC_META_W-1:0], address);
          2: u_dut.u_mem.g_port[2].u_port.u_wrsp.u_meta.flip_next_read(pattern[SPEC_META_W-1:0], address);
          default: u_dut.u_mem.g_port[3].u_port.u_wrsp.u_meta.flip_next_read(pattern[SPEC_META_W-1:0], address);
        endcase
      endcase
    end
  join_none
`endif
  @(posedge clk);
endtask

// Tell the memory model that a poisoned write of this device line is expected
function automatic void spec_allow_poison(longint device_line);
  case (spec_axi_port(device_line))
    0: g_mem[0].u_mem.expect_poison[device_line] = 1;
    1: g_mem[1].u_mem.expect_poison[device_line] = 1;
    2: g_mem[2].u_mem.expect_poison[device_line] = 1;
    default: g_mem[3].u_mem.expect_poison[device_line] = 1;
  endcase
endfunction

function automatic bit spec_poison_pending(longint device_line);
  case (spec_axi_port(device_line))
    0: return g_mem[0].u_mem.expect_poison.exists(device_line);
    1: return g_mem[1].u_mem.expect_poison.exists(device_line);
    2: return g_mem[2].u_mem.expect_poison.exists(device_line);
    default: return g_mem[3].u_mem.expect_poison.exists(device_line);
  endcase
endfunction

// Restart a failed port whose host is still silent, then let the host speak again
task automatic spec_restart_silent(int host, longint max_cycles, output longint accepted);
  bit [31:0] result;
  longint start = cycle;
  accepted = -1;
  forever begin
    apb_write(link_reg(host, LINK_PORT_CTRL), LINK_CTRL_ENABLE | LINK_CTRL_RESTART);
    apb_read(link_reg(host, LINK_PORT_RESTART), result);
    if (result[1:0] == 2'd1) break;
    if (result[1:0] != 2'd2) fail($sformatf("host %0d: PORT_RESTART %h after a request", host, result));
    if (cycle - start > max_cycles) begin
      fail($sformatf("host %0d: restart refused for %0d cycles, PORT_RESTART %h", host, max_cycles, result));
      return;
    end
    repeat (64) @(posedge clk);
  end
  accepted = cycle;
  progress($sformatf("host %0d: restart accepted %0d cycles after the first request", host, accepted - start));
endtask

// After a fail-stop: give up the host's requests, wait for the agent to see the silence, restart
task automatic spec_recover_port(int host);
  `JPM_SPEC_DO(host, flush_requests())
  model.abandon_host(host);
  link_wait_down(host, 2000);
  link_restart(host, 100000);
endtask

// Mixed directed requests of one host on its first extent, checked by the scoreboard
task automatic spec_host_traffic(int host, int count);
  for (int n = 0; n < count; n++) begin
    int pick = $urandom_range(99);
    tb_req_op_e op = pick < 50 ? TB_RD : (pick < 70 ? TB_WR_PART : TB_WR_FULL);
    send_one(host, op, model.host_line(0, $urandom_range(LINES_PER_EXTENT - 1)));
  end
  wait_host_idle(host, 40000);
endtask

// ---------------------------------------------------------------------------
// Late partner

task automatic test_spec_late_partner();
  /*verilator no_inline_task*/
  int period = TB_TRAIN_TIMEOUT + 1;
  longint first_word[HOSTS];
  longint last_change[HOSTS];
  longint expected_attempts[HOSTS];
  bit [31:0] last_attempts[HOSTS];
  longint power_cycle;
  longint up_cycle;
  longint start;
  bit [31:0] value;
  bit [31:0] counts[3];
  longint waited;

  // Reset again with every partner off, so each port trains from the start with nobody there
  progress($sformatf("every host starts %0d cycles after its port first trains", SPEC_LATE_START));
  for (int h = 0; h < HOSTS; h++) `JPM_SPEC_DO(h, power_off())
  reset_dut(16);
  model.reset();
  for (int h = 0; h < HOSTS; h++) begin
    first_word[h] = -1;
    last_change[h] = -1;
    last_attempts[h] = 0;
  end
  start = cycle;
  while (first_word[0] < 0 || first_word[1] < 0 || first_word[2] < 0 || first_word[3] < 0) begin
    for (int h = 0; h < HOSTS; h++) if (first_word[h] < 0 && tx_valid[h] != '0) first_word[h] = cycle;
    if (cycle - start > 20000) begin
      fail("a port sent no lane word 20,000 cycles after reset");
      return;
    end
    @(posedge clk);
  end
  progress($sformatf("first lane words in cycles %0d %0d %0d %0d", first_word[0], first_word[1], first_word[2],
                     first_word[3]));
  apb_read(SPEC_TRAIN_TIMEOUT, value);
  if (value != TB_TRAIN_TIMEOUT) fail($sformatf("TRAIN_TIMEOUT reads %0d after reset", value));

  // Only reads while the partners are away: attempts, state and session
  while (cycle < first_word[0] + SPEC_LATE_START) begin
    for (int h = 0; h < HOSTS; h++) begin
      bit [31:0] attempts;
      bit [31:0] status;
      spec_port_reg(h, SPEC_PORT_TRAIN_ATTEMPTS, attempts);
      spec_port_reg(h, LINK_PORT_STATUS, status);
      if (attempts != last_attempts[h]) begin
        if (attempts != last_attempts[h] + 1)
          fail($sformatf("port %0d: TRAIN_ATTEMPTS went from %0d to %0d", h, last_attempts[h], attempts));
        if (last_change[h] >= 0 && (cycle - last_change[h] < period - SPEC_POLL_SLACK ||
                                    cycle - last_change[h] > period + SPEC_POLL_SLACK))
          fail($sformatf("port %0d: attempt %0d started %0d cycles after the one before, expected %0d", h, attempts,
                         cycle - last_change[h], period));
        last_change[h] = cycle;
        last_attempts[h] = attempts;
      end
      if (int'(status[3:0]) != SPEC_STATE_TRAIN || status[25])
        fail($sformatf("port %0d: PORT_STATUS %h with no partner, expected TRAIN without a session", h, status));
    end
    repeat (SPEC_POLL_GAP) @(posedge clk);
  end

  // Every partner comes at once, and the attempt in progress must bring each link up
  power_cycle = cycle;
  for (int h = 0; h < HOSTS; h++) begin
    longint elapsed = power_cycle - first_word[h];
    longint phase = elapsed % period;
    expected_attempts[h] = elapsed / period + 1;
    if (phase < 500 || phase > period - 2000)
      fail($sformatf("port %0d: the partner comes %0d cycles into an attempt, too near its end to predict", h, phase));
    if (last_attempts[h] != expected_attempts[h])
      fail($sformatf("port %0d: %0d attempts before its partner came, expected %0d", h, last_attempts[h],
                     expected_attempts[h]));
    `JPM_SPEC_DO(h, power_on())
  end
  wait_links_up(4'b1111, period);
  up_cycle = cycle;
  measure("spec_late_partner_link_up", real'(up_cycle - power_cycle), "cycles", "within the attempt in progress");

  // Nothing failed, nothing was recorded, and no further attempt started. Only IDLE flits have passed, so
  // no port holds a session yet
  for (int h = 0; h < HOSTS; h++) begin
    link_port_t port;
    link_wait_port_active(h, port);
    if (port.state != LINK_STATE_ACTIVE || port.session)
      fail($sformatf("port %0d: state %0d session %0d, expected ACTIVE without a session", h, port.state,
                     port.session));
    spec_port_counts(h, counts);
    if (counts[0] != 32'(expected_attempts[h]) || counts[1] != 0 || counts[2] != 0)
      fail($sformatf("port %0d: %0d attempts, %0d retrains, %0d fail-stops; expected %0d, 0, 0", h, counts[0],
                     counts[1], counts[2], expected_attempts[h]));
  end
  for (int queue = 0; queue <= ERRQ_GLOBAL; queue++) spec_expect_no_records(queue, "late partners up");

  // Traffic on every host
  map_host_extents(4'b1111, 2);
  run_traffic(4'b1111, 300, 50, 30);
  drain_and_check();
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts);
    if (counts[0] != 32'(expected_attempts[h]) || counts[1] != 0 || counts[2] != 0)
      fail($sformatf("port %0d after traffic: %0d attempts, %0d retrains, %0d fail-stops", h, counts[0], counts[1],
                     counts[2]));
    spec_expect_session(h);
  end
  for (int queue = 0; queue <= ERRQ_GLOBAL; queue++) spec_expect_no_records(queue, "late partners traffic");
endtask

// ---------------------------------------------------------------------------
// Silent partner

task automatic test_spec_silent_partner();
  /*verilator no_inline_task*/
  int silent = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others = 4'b1111 & ~(4'b0001 << silent);
  int period = SPEC_SILENT_TRAIN_TIMEOUT + 1;
  bit [31:0] counts_before[HOSTS][3];
  bit [31:0] after[3];
  int agent_before[HOSTS];
  bit [31:0] value;
  bit [31:0] attempts;
  bit [31:0] last_attempts;
  longint changes[$];
  longint mute;
  longint failed_seen;
  longint stop;
  longint accepted;
  longint waited;
  spec_record_t expected[$];

  // A small read-data grant leaves responses waiting on credits once the host stops returning them
  `JPM_SPEC_DO(silent, set_credit_limits(SPEC_SILENT_CREDITS, SPEC_SILENT_CREDITS))
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);

  // The retrain bucket leaks from the port's reset, so turn the leak off for exact counts
  apb_write(SPEC_RETRAIN_LEAK, 32'd0);
  apb_write(SPEC_TRAIN_TIMEOUT, 32'(SPEC_SILENT_TRAIN_TIMEOUT));
  apb_read(SPEC_SILENCE_TIMEOUT, value);
  if (value != 1024) fail($sformatf("SILENCE_TIMEOUT reads %0d", value));
  run_traffic(4'b1111, 100, 50, 30);
  drain_and_check();
  spec_clear_all_records();
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_SPEC_GET(h, retrains);
  end

  // The other hosts run until the silent port is back
  link_start_traffic(others, 1000000, 50, 30);
  repeat (2000) @(posedge clk);

  // Reads only, so nothing lost can have changed memory
  progress($sformatf("host %0d: goes silent with reads in flight", silent));
  link_reads(silent, 48);
  repeat (50) @(posedge clk);
  `JPM_SPEC_DO(silent, go_silent())
  while (!`JPM_SPEC_GET(silent, muted)) @(posedge clk);
  mute = cycle;
  progress($sformatf("host %0d: silent with %0d requests outstanding", silent, model.outstanding[silent]));

  // Follow the attempts until the port fails
  last_attempts = counts_before[silent][0];
  failed_seen = -1;
  while (cycle - mute < 1100 + 6 * period) begin
    bit [31:0] status;
    spec_port_reg(silent, SPEC_PORT_TRAIN_ATTEMPTS, attempts);
    spec_port_reg(silent, LINK_PORT_STATUS, status);
    if (attempts != last_attempts) begin
      if (attempts != last_attempts + 1)
        fail($sformatf("port %0d: TRAIN_ATTEMPTS went from %0d to %0d", silent, last_attempts, attempts));
      changes.push_back(cycle);
      last_attempts = attempts;
    end
    if (int'(status[3:0]) == LINK_STATE_FAILED) begin
      failed_seen = cycle;
      break;
    end
    repeat (SPEC_POLL_GAP) @(posedge clk);
  end
  progress($sformatf("host %0d: %0d requests unanswered at the fail-stop", silent, model.outstanding[silent]));
  if (failed_seen < 0) begin
    fail($sformatf("port %0d: not FAILED %0d cycles after its partner fell silent", silent, cycle - mute));
  end else begin
    progress($sformatf("port %0d: FAILED %0d cycles after the silence, %0d attempts seen", silent, failed_seen - mute,
                       changes.size()));
  end

  // One retrain on silence, then attempts of TRAIN_TIMEOUT + 1 cycles, the fourth ending in the fail-stop
  if (changes.size() != SPEC_RETRAIN_LIMIT) begin
    fail($sformatf("port %0d: %0d attempts after the silence, expected %0d", silent, changes.size(),
                   SPEC_RETRAIN_LIMIT));
  end else begin
    longint first = changes[0] - mute;
    measure("spec_silence_to_retrain", real'(first), "cycles", "1,024 plus the cable and the flit in progress");
    if (first < 1024 || first > 1024 + 2 * TB_PHY_LATENCY + SPEC_POLL_SLACK)
      fail($sformatf("port %0d: retrain %0d cycles after the partner fell silent", silent, first));
    for (int k = 1; k < changes.size(); k++) begin
      longint gap = changes[k] - changes[k-1];
      if (gap < period - SPEC_POLL_SLACK || gap > period + SPEC_POLL_SLACK)
        fail($sformatf("port %0d: attempt %0d started %0d cycles after the one before, expected %0d", silent, k + 1,
                       gap, period));
    end
    if (failed_seen >= 0) begin
      longint gap = failed_seen - changes[changes.size()-1];
      if (gap < period - SPEC_POLL_SLACK || gap > period + SPEC_POLL_SLACK)
        fail($sformatf("port %0d: FAILED %0d cycles after the last attempt started, expected %0d", silent, gap,
                       period));
    end
  end
  link_expect_failed(silent, SPEC_REASON_TRAIN_TIMEOUT);
  spec_port_counts(silent, after);
  if (after[0] != counts_before[silent][0] + SPEC_RETRAIN_LIMIT || after[1] != counts_before[silent][1] + 1 ||
      after[2] != counts_before[silent][2] + 1)
    fail($sformatf("port %0d: attempts, retrains and fail-stops moved by %0d %0d %0d, expected %0d 1 1", silent,
                   after[0] - counts_before[silent][0], after[1] - counts_before[silent][1], after[2] - counts_before[silent][2],
                   SPEC_RETRAIN_LIMIT));
  expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(SPEC_CAUSE_SILENCE)));
  for (int k = 1; k < SPEC_RETRAIN_LIMIT; k++)
    expected.push_back(spec_record(SPEC_CODE_RETRAIN, 0, 40'(SPEC_CAUSE_TRAIN_TIMEOUT)));
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(SPEC_REASON_TRAIN_TIMEOUT)));
  spec_expect_records(silent, expected, "silent partner");
  link_wait_stop(silent, changes.size() > 0 ? changes[0] : mute, 2000, stop);

  // The trackers retire, so the restart is accepted, and the host sends again
  `JPM_SPEC_DO(silent, flush_requests())
  model.abandon_host(silent);
  spec_restart_silent(silent, 20000, accepted);
  if (accepted >= 0) measure("spec_silent_drain", real'(accepted - failed_seen), "cycles", "restart accepted");
  `JPM_SPEC_DO(silent, speak_again())
  link_wait_up(silent, LINK_UP_CYCLES, waited);
  progress($sformatf("host %0d: link up %0d cycles after it spoke again", silent, waited));
  // Clean traffic on the restarted port while the others carry on
  spec_host_traffic(silent, 150);
  spec_expect_session(silent);
  link_stop_traffic();
  drain_and_check();
  spec_port_counts(silent, after);
  if (after[0] != counts_before[silent][0] + SPEC_RETRAIN_LIMIT + 1 || after[2] != counts_before[silent][2] + 1)
    fail($sformatf("port %0d: %0d attempts and %0d fail-stops after the restart", silent, after[0], after[2]));
  spec_expect_no_records(silent, "silent partner after restart");
  spec_expect_no_records(ERRQ_GLOBAL, "silent partner, global");
  spec_check_undisturbed(others, counts_before, agent_before, "silent partner");
endtask

// ---------------------------------------------------------------------------
// Internal memory flips

// Blocks up, known data on the target host, the other hosts running
task automatic spec_flip_start(int target, int avoid_port, output bit [HOSTS-1:0] others,
                               output bit [31:0] counts_before[HOSTS][3], output int agent_before[HOSTS]);
  others = 4'b1111 & ~(4'b0001 << target);
  bring_up(4'b1111);
  map_host_extents(4'b1111, 2);
  for (int offset = 0; offset < LINES_PER_EXTENT; offset++) send_one(target, TB_WR_FULL, model.host_line(0, offset));
  drain_and_check();
  spec_clear_all_records();
  for (int h = 0; h < HOSTS; h++) begin
    spec_port_counts(h, counts_before[h]);
    agent_before[h] = `JPM_SPEC_GET(h, retrains);
  end
  avoid_axi_port = avoid_port;
  link_start_traffic(others, 1000000, 50, 30);
  repeat (1500) @(posedge clk);
  progress($sformatf("host %0d is the target, AXI port %0d kept for it, hosts %b run traffic", target, avoid_port,
                     others));
endtask

task automatic spec_flip_finish(int target, bit [HOSTS-1:0] others, bit [31:0] counts_before[HOSTS][3],
                                int agent_before[HOSTS], string label);
  link_stop_traffic();
  drain_and_check();
  avoid_axi_port = -1;
  spec_check_undisturbed(others, counts_before, agent_before, label);
  check_port_active(target);
  spec_expect_no_records(target, $sformatf("%s, host %0d at the end", label, target));
  spec_expect_no_records(ERRQ_GLOBAL, $sformatf("%s, global at the end", label));
  if (spec_flips_armed == 0) fail("no flip was armed");
endtask

// A single-bit error in a host-side RAM: one request, its read-back, one count and one code 15
task automatic spec_single_host_ram(spec_ram_e ram, int target, tb_req_op_e op, int sec, int sec_bit, int bank,
                                    int width);
  bit [31:0] sec_before[SPEC_SEC_COUNT];
  spec_record_t expected[$];
  bit [39:0] line = model.host_line(0, $urandom_range(LINES_PER_EXTENT - 1));
  int tag;
  string label = $sformatf("%s single-bit, %s", ram.name(), op.name());
  progress(label);
  spec_read_sec(sec_before);
  spec_arm(ram, target, bank, spec_pattern(width, 1), -1);
  spec_send(target, op, line, tag);
  spec_wait_idle(target);
  send_one(target, TB_RD, line);
  spec_wait_idle(target);
  spec_check_sec(sec_before, sec, 1, label);
  expected.push_back(spec_record(SPEC_CODE_SEC, -1, 40'(1) << sec_bit));
  spec_expect_records(target, expected, label);
  spec_expect_no_records(ERRQ_GLOBAL, label);
endtask

// Replay buffer
task automatic test_spec_flip_replay();
  /*verilator no_inline_task*/
  int target = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others;
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  bit [31:0] sec_before[SPEC_SEC_COUNT];
  bit [31:0] replays_before;
  bit [31:0] replays_after;
  bit [31:0] stops_before;
  bit [31:0] stops_after;
  int crc2_before;
  longint started;
  longint stop;
  spec_record_t expected[$];

  spec_flip_start(target, -1, others, counts_before, agent_before);

  // One bit: the replay that a broken flit causes reads the word corrected
  progress("replay buffer single-bit");
  spec_read_sec(sec_before);
  spec_port_reg(target, LINK_PORT_REPLAYS, replays_before);
  crc2_before = `JPM_SPEC_GET(target, crc2_errors);
  spec_arm(SPEC_RAM_REPLAY, target, 0, spec_pattern(SPEC_REPLAY_W, 1), -1);
  `JPM_SPEC_DO(target, corrupt_next_rx())
  link_reads(target, 24);
  spec_wait_idle(target);
  spec_port_reg(target, LINK_PORT_REPLAYS, replays_after);
  if (replays_after != replays_before + 1)
    fail($sformatf("port %0d: %0d replays after one broken flit", target, replays_after - replays_before));
  if (`JPM_SPEC_GET(target, crc2_errors) != crc2_before + 1)
    fail($sformatf("host %0d: %0d CRC2 failures, expected only the one it made", target,
                   `JPM_SPEC_GET(target, crc2_errors) - crc2_before));
  spec_check_sec(sec_before, SPEC_SEC_PORT, 1, "replay buffer single-bit");
  expected.push_back(spec_record(SPEC_CODE_SEC, -1, 40'(1) << SPEC_SEC_BIT_REPLAY));
  spec_expect_records(target, expected, "replay buffer single-bit");
  spec_expect_no_records(ERRQ_GLOBAL, "replay buffer single-bit");

  // Two bits: the replayed flit goes out with CRC2 inverted and the port fail-stops
  progress("replay buffer double-bit");
  spec_read_sec(sec_before);
  spec_port_reg(target, LINK_PORT_FAIL_STOPS, stops_before);
  crc2_before = `JPM_SPEC_GET(target, crc2_errors);
  started = cycle;
  spec_arm(SPEC_RAM_REPLAY, target, 0, spec_pattern(SPEC_REPLAY_W, 2), -1);
  `JPM_SPEC_DO(target, corrupt_next_rx())
  link_reads(target, 24);
  link_wait_stop(target, started, 20000, stop);

  // Look before the agent retrains on the silence, once it has drained the lanes
  repeat (30) @(posedge clk);
  progress($sformatf("host %0d: %0d CRC2 failures since the flip, %0d words of a flit left over at the stop", target,
                     `JPM_SPEC_GET(target, crc2_errors) - crc2_before, `JPM_SPEC_GET(target, rx_word)));
  repeat (70) @(posedge clk);
  link_expect_failed(target, SPEC_REASON_REPLAY_ECC);
  spec_port_reg(target, LINK_PORT_FAIL_STOPS, stops_after);
  if (stops_after != stops_before + 1) fail($sformatf("port %0d: FAIL_STOPS moved by %0d", target,
                                                     stops_after - stops_before));
  if (`JPM_SPEC_GET(target, crc2_errors) < crc2_before + 2)
    fail($sformatf("host %0d: %0d CRC2 failures, expected the broken flit and the replayed one", target,
                   `JPM_SPEC_GET(target, crc2_errors) - crc2_before));
  spec_check_sec(sec_before, SPEC_SEC_PORT, 0, "replay buffer double-bit");
  expected.delete();
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(SPEC_REASON_REPLAY_ECC)));
  spec_expect_records(target, expected, "replay buffer double-bit");
  spec_expect_no_records(ERRQ_GLOBAL, "replay buffer double-bit");
  spec_recover_port(target);
  spec_host_traffic(target, 200);
  spec_flip_finish(target, others, counts_before, agent_before, "replay buffer");
endtask

// Write data buffer
task automatic spec_wdb_double(int target, tb_req_op_e op);
  bit [31:0] sec_before[SPEC_SEC_COUNT];
  spec_record_t expected[$];
  bit [39:0] line = model.host_line(0, $urandom_range(LINES_PER_EXTENT - 1));
  longint device_line = spec_device_line(target, line);
  string label = $sformatf("write data buffer double-bit, %s", op.name());
  int tag;
  progress(label);
  spec_read_sec(sec_before);
  spec_allow_poison(device_line);
  spec_arm(SPEC_RAM_WDB, target, 0, spec_pattern(SPEC_WDB_W, 2), -1);
  spec_send(target, op, line, tag);
  model.inflight[target][tag].status = TB_ST_ERROR;
  model.poisoned[device_line] = 1;
  spec_wait_idle(target);
  if (spec_poison_pending(device_line)) fail($sformatf("%s: device line %h was not written poisoned", label,
                                                       device_line));
  spec_check_sec(sec_before, SPEC_SEC_PORT, 0, label);
  spec_expect_no_records(target, label);
  expected.push_back(spec_record(SPEC_CODE_WDB_DED, 0, 40'(device_line)));
  spec_expect_records(ERRQ_GLOBAL, expected, label);

  // The poisoned line reads POISON until a full write
  spec_send(target, TB_RD, line, tag);
  spec_wait_idle(target);
  spec_expect_poison_record(target, tag, device_line, $sformatf("%s, read back", label));
  send_one(target, TB_WR_FULL, line);
  send_one(target, TB_RD, line);
  spec_wait_idle(target);
  spec_expect_no_records(target, $sformatf("%s, rewritten", label));
  spec_expect_no_records(ERRQ_GLOBAL, $sformatf("%s, rewritten", label));
endtask

task automatic test_spec_flip_wdb();
  /*verilator no_inline_task*/
  int target = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others;
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  spec_flip_start(target, -1, others, counts_before, agent_before);
  spec_single_host_ram(SPEC_RAM_WDB, target, TB_WR_FULL, SPEC_SEC_PORT, SPEC_SEC_BIT_WDB, 0, SPEC_WDB_W);
  spec_single_host_ram(SPEC_RAM_WDB, target, TB_WR_PART, SPEC_SEC_PORT, SPEC_SEC_BIT_WDB, 0, SPEC_WDB_W);
  spec_wdb_double(target, TB_WR_FULL);
  spec_wdb_double(target, TB_WR_PART);
  spec_flip_finish(target, others, counts_before, agent_before, "write data buffer");
endtask

// Ingress queue: requests in bursts, so some queue behind others and are read from the banks
task automatic spec_ingress_burst(int target);
  for (int n = 0; n < 12; n++) send_one(target, TB_RD, model.host_line(0, $urandom_range(LINES_PER_EXTENT - 1)));
endtask

task automatic test_spec_flip_ingress();
  /*verilator no_inline_task*/
  int target = $urandom_range(HOSTS - 1);
  int bank = $urandom_range(1);
  bit [HOSTS-1:0] others;
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  bit [31:0] sec_before[SPEC_SEC_COUNT];
  bit [31:0] sec_now[SPEC_SEC_COUNT];
  bit [31:0] stops_before;
  bit [31:0] stops_after;
  spec_record_t expected[$];
  longint started;
  longint stop;
  int bursts;

  spec_flip_start(target, -1, others, counts_before, agent_before);

  // One bit
  progress($sformatf("ingress queue single-bit, bank %0d", bank));
  spec_read_sec(sec_before);
  spec_arm(SPEC_RAM_INGRESS, target, bank, spec_pattern(SPEC_INGRESS_W, 1), -1);
  bursts = 0;
  do begin
    spec_ingress_burst(target);
    spec_wait_idle(target);
    spec_read_sec(sec_now);
    bursts++;
  end while (sec_now[SPEC_SEC_INGRESS] == sec_before[SPEC_SEC_INGRESS] && bursts < 8);
  progress($sformatf("ingress queue single-bit taken after %0d bursts", bursts));
  spec_check_sec(sec_before, SPEC_SEC_INGRESS, 1, "ingress queue single-bit");
  expected.push_back(spec_record(SPEC_CODE_SEC, -1, 40'(1) << SPEC_SEC_BIT_INGRESS));
  spec_expect_records(target, expected, "ingress queue single-bit");
  spec_expect_no_records(ERRQ_GLOBAL, "ingress queue single-bit");

  // Two bits: the request goes nowhere and the port fail-stops
  progress($sformatf("ingress queue double-bit, bank %0d", bank));
  spec_read_sec(sec_before);
  spec_port_reg(target, LINK_PORT_FAIL_STOPS, stops_before);
  started = cycle;
  spec_arm(SPEC_RAM_INGRESS, target, bank, spec_pattern(SPEC_INGRESS_W, 2), -1);
  bursts = 0;
  stop = -1;
  while (bursts < 8 && stop < 0) begin
    longint sent = cycle;
    spec_ingress_burst(target);
    bursts++;
    while (cycle - sent < 5000 && `JPM_SPEC_GET(target, dut_tx_stop_cycle) < started &&
           (model.outstanding[target] != 0 || cycle - sent < 400))
      @(posedge clk);
    if (`JPM_SPEC_GET(target, dut_tx_stop_cycle) >= started) stop = `JPM_SPEC_GET(target, dut_tx_stop_cycle);
  end
  if (stop < 0) begin
    fail($sformatf("port %0d: no fail-stop after %0d bursts with a double-bit error armed", target, bursts));
    spec_flip_finish(target, others, counts_before, agent_before, "ingress queue");
    return;
  end
  progress($sformatf("port %0d stopped after %0d bursts", target, bursts));
  repeat (100) @(posedge clk);
  link_expect_failed(target, SPEC_REASON_INGRESS_ECC);
  spec_port_reg(target, LINK_PORT_FAIL_STOPS, stops_after);
  if (stops_after != stops_before + 1) fail($sformatf("port %0d: FAIL_STOPS moved by %0d", target,
                                                     stops_after - stops_before));
  spec_check_sec(sec_before, SPEC_SEC_INGRESS, 0, "ingress queue double-bit");
  expected.delete();
  expected.push_back(spec_record(SPEC_CODE_FAIL_STOP, 0, 40'(SPEC_REASON_INGRESS_ECC)));
  spec_expect_records(target, expected, "ingress queue double-bit");
  spec_expect_no_records(ERRQ_GLOBAL, "ingress queue double-bit");
  spec_recover_port(target);
  spec_host_traffic(target, 200);
  spec_flip_finish(target, others, counts_before, agent_before, "ingress queue");
endtask

// Extent table
task automatic test_spec_flip_table();
  /*verilator no_inline_task*/
  int target = $urandom_range(HOSTS - 1);
  bit [HOSTS-1:0] others;
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  bit [31:0] sec_before[SPEC_SEC_COUNT];
  bit [31:0] status;
  spec_record_t expected[$];
  bit [39:0] line;
  int tag;
  int count;
  int first_tag;
  int device_extent = 64 * target + 8 + SPEC_FLIP_INDEX;

  spec_flip_start(target, -1, others, counts_before, agent_before);
  map_extent(target, SPEC_FLIP_INDEX, device_extent, 1);

  // One bit at the entry of index 0: corrected, written back, so a later read is clean
  progress("extent table single-bit");
  spec_read_sec(sec_before);
  line = model.host_line(0, $urandom_range(LINES_PER_EXTENT - 1));
  spec_arm(SPEC_RAM_TABLE, target, 0, spec_pattern(SPEC_TABLE_W, 1), 0);
  spec_send(target, TB_RD, line, tag);
  spec_wait_idle(target);
  spec_check_sec(sec_before, SPEC_SEC_DEC, 1, "extent table single-bit");
  expected.push_back(spec_record(SPEC_CODE_SEC, -1, 40'(1) << SPEC_SEC_BIT_TABLE));
  spec_expect_records(target, expected, "extent table single-bit");
  spec_expect_no_records(ERRQ_GLOBAL, "extent table single-bit");
  spec_read_sec(sec_before);
  send_one(target, TB_RD, model.host_line(0, $urandom_range(LINES_PER_EXTENT - 1)));
  spec_wait_idle(target);
  spec_check_sec(sec_before, SPEC_SEC_DEC, 0, "extent table after the write-back");
  spec_expect_no_records(target, "extent table after the write-back");

  // Two bits at the entry of the spare index: an error request, the entry written invalid
  progress("extent table double-bit");
  spec_read_sec(sec_before);
  line = model.host_line(SPEC_FLIP_INDEX, $urandom_range(LINES_PER_EXTENT - 1));
  model.table_entry[target][SPEC_FLIP_INDEX].valid = 0;
  spec_arm(SPEC_RAM_TABLE, target, 0, spec_pattern(SPEC_TABLE_W, 2), SPEC_FLIP_INDEX);
  spec_send(target, TB_RD, line, first_tag);
  spec_wait_idle(target);
  spec_check_sec(sec_before, SPEC_SEC_DEC, 0, "extent table double-bit");

  // The request finds the error, or the sweep found it first and the request found the entry invalid
  apb_read(reg_errq_status(target), status);
  count = int'(status[4:0]);
  expected.delete();
  if (count == 1) begin
    expected.push_back(spec_record(SPEC_CODE_TABLE_DED, first_tag, line));
  end else begin
    progress("extent table double-bit: the sweep took the error first");
    expected.push_back(spec_record(SPEC_CODE_TABLE_DED, 0, model.host_line(SPEC_FLIP_INDEX, 0)));
    expected.push_back(spec_record(ER_UNMAPPED, first_tag, line));
  end
  spec_expect_records(target, expected, "extent table double-bit");
  spec_expect_no_records(ERRQ_GLOBAL, "extent table double-bit");
  line = model.host_line(SPEC_FLIP_INDEX, $urandom_range(LINES_PER_EXTENT - 1));
  spec_send(target, TB_WR_FULL, line, tag);
  spec_wait_idle(target);
  expected.delete();
  expected.push_back(spec_record(ER_UNMAPPED, tag, line));
  spec_expect_records(target, expected, "extent table entry written invalid");

  // The extent is still owned at that index, so UNMAP and MAP give it back
  unmap_extent(target, SPEC_FLIP_INDEX);
  map_extent(target, SPEC_FLIP_INDEX, device_extent, 1);
  for (int n = 0; n < 8; n++) send_one(target, TB_WR_FULL, model.host_line(SPEC_FLIP_INDEX, n));
  for (int n = 0; n < 16; n++) send_one(target, TB_RD, model.host_line(SPEC_FLIP_INDEX, n));
  spec_wait_idle(target);
  spec_expect_no_records(target, "extent table remapped");
  spec_flip_finish(target, others, counts_before, agent_before, "extent table");
endtask

// A flip in a memory manager RAM of AXI port p, hit by one request of the target host
task automatic spec_mem_case(spec_ram_e ram, int target, int port, tb_req_op_e op, int bits);
  bit [31:0] sec_before[SPEC_SEC_COUNT];
  spec_record_t expected[$];
  bit [39:0] line = spec_line_on_port(target, 0, port, $urandom_range(63));
  longint device_line = spec_device_line(target, line);
  bit had_line = model.memory.exists(device_line);
  line_data_t old_data = had_line ? model.memory[device_line] : '0;
  string label = $sformatf("%s %s-bit, %s", ram.name(), bits == 1 ? "single" : "double", op.name());
  int width = ram == SPEC_RAM_RRB ? SPEC_RRB_W : SPEC_META_W;
  int sec_bit = ram == SPEC_RAM_RRB ? port : (ram == SPEC_RAM_RD_META ? 4 + port : 8 + port);
  int sec = ram == SPEC_RAM_RRB ? SPEC_SEC_MEM : SPEC_SEC_RSP;
  bit [39:0] slot_mask = ~40'h7F;
  int tag;

  progress($sformatf("%s on AXI port %0d, device line %h", label, port, device_line));
  if (spec_axi_port(device_line) != port) fail($sformatf("%s: line %h is not on AXI port %0d", label, line, port));
  spec_read_sec(sec_before);
  if (bits == 2 && ram == SPEC_RAM_RRB && op == TB_WR_PART) spec_allow_poison(device_line);
  spec_arm(ram, port, 0, spec_pattern(width, bits), -1);
  spec_send(target, op, line, tag);

  // Outcome of a double-bit error, per memory
  if (bits == 2) begin
    case (ram)
      SPEC_RAM_RRB: begin
        if (op == TB_RD) begin
          model.inflight[target][tag].status = TB_ST_POISON;
        end else begin
          model.inflight[target][tag].status = TB_ST_ERROR;
          model.poisoned[device_line] = 1;
        end
        expected.push_back(spec_record(SPEC_CODE_RRB_DED, 0, 40'(port) << 8, slot_mask));
      end
      SPEC_RAM_RD_META: begin
        model.inflight[target][tag].status = TB_ST_ERROR;
        if (op == TB_WR_PART) begin
          if (had_line) model.memory[device_line] = old_data;
          else model.memory.delete(device_line);
        end
        expected.push_back(spec_record(SPEC_CODE_RSP_DED, 0, 40'(port) << 8, slot_mask));
      end
      default: begin
        expected.push_back(spec_record(SPEC_CODE_RSP_DED, 0, (40'(port) << 8) | 40'h80, slot_mask));
      end
    endcase
  end else begin
    expected.push_back(spec_record(SPEC_CODE_SEC, -1, 40'(1) << sec_bit));
  end
  spec_wait_idle(target);
  spec_check_sec(sec_before, sec, bits == 1 ? 1 : 0, label);
  spec_expect_records(ERRQ_GLOBAL, expected, label);
  spec_expect_no_records(target, label);
  if (bits == 2 && ram == SPEC_RAM_RRB && op == TB_WR_PART && spec_poison_pending(device_line))
    fail($sformatf("%s: device line %h was not written poisoned", label, device_line));

  // Read the line back: old data, new data or POISON, as the model holds it
  spec_send(target, TB_RD, line, tag);
  spec_wait_idle(target);
  expected.delete();
  if (model.poisoned.exists(device_line) && model.poisoned[device_line]) begin
    spec_expect_poison_record(target, tag, device_line, $sformatf("%s, read back", label));
    send_one(target, TB_WR_FULL, line);
    send_one(target, TB_RD, line);
    spec_wait_idle(target);
  end
  spec_expect_no_records(target, $sformatf("%s, read back", label));
  spec_expect_no_records(ERRQ_GLOBAL, $sformatf("%s, read back", label));
endtask

task automatic spec_mem_ram_test(spec_ram_e ram);
  /*verilator no_inline_task*/
  int target = $urandom_range(HOSTS - 1);
  int port = $urandom_range(3);
  bit [HOSTS-1:0] others;
  bit [31:0] counts_before[HOSTS][3];
  int agent_before[HOSTS];
  spec_flip_start(target, port, others, counts_before, agent_before);
  case (ram)
    SPEC_RAM_WR_META: begin
      spec_mem_case(ram, target, port, TB_WR_FULL, 1);
      spec_mem_case(ram, target, port, TB_WR_FULL, 2);
      spec_mem_case(ram, target, port, TB_WR_PART, 2);
    end
    default: begin
      spec_mem_case(ram, target, port, TB_RD, 1);
      spec_mem_case(ram, target, port, TB_WR_PART, 1);
      spec_mem_case(ram, target, port, TB_RD, 2);
      spec_mem_case(ram, target, port, TB_WR_PART, 2);
    end
  endcase
  spec_flip_finish(target, others, counts_before, agent_before, ram.name());
endtask

task automatic run_spec_test(string name, output bit handled);
  handled = 1;
  case (name)
    "spec_late_partner": test_spec_late_partner();
    "spec_silent_partner": test_spec_silent_partner();
    "spec_flip_replay": test_spec_flip_replay();
    "spec_flip_wdb": test_spec_flip_wdb();
    "spec_flip_ingress": test_spec_flip_ingress();
    "spec_flip_table": test_spec_flip_table();
    "spec_flip_rrb": spec_mem_ram_test(SPEC_RAM_RRB);
    "spec_flip_rd_table": spec_mem_ram_test(SPEC_RAM_RD_META);
    "spec_flip_wr_table": spec_mem_ram_test(SPEC_RAM_WR_META);
    default: handled = 0;
  endcase
endtask

`undef JPM_SPEC_DO
`undef JPM_SPEC_GET
