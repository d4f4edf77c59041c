// Register block testbench

`timescale 1ns / 1ps

module tb_csr;
  import jpm_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;

  // Register map, typed in from the register documentation
  localparam int R_ID = 'h000;
  localparam int R_VERSION = 'h004;
  localparam int R_STATUS = 'h008;
  localparam int R_EXT_HOST = 'h010;
  localparam int R_EXT_INDEX = 'h014;
  localparam int R_EXT_DEV = 'h018;
  localparam int R_EXT_RW = 'h01C;
  localparam int R_EXT_CMD = 'h020;
  localparam int R_EXT_STATUS = 'h024;
  localparam int R_EXT_QUERY = 'h028;
  localparam int R_EXT_STATE = 'h02C;
  localparam int R_SCRUB_PATROLS = 'h088;
  localparam int R_SCRUB_WRITEBACKS = 'h08C;
  localparam int R_SCRUB_DROPS = 'h090;
  localparam int R_SRAM_SEC_DEC = 'h0A0;
  localparam int R_EXT_MEMBER0 = 'h030;
  localparam int R_SNOOP_TIMEOUT = 'h04C;
  localparam int R_SRAM_SEC_FILTER = 'h0B4;
  localparam int R_COH_STATUS = 'h0C0;
  localparam int R_COH_EVICTIONS = 'h0C4;
  localparam int R_COH_POISONS = 'h0C8;
  localparam int VERSION_1_1 = 'h00010001;

  typedef struct {
    int addr;
    int reset;
    int mask;
    string name;
  } rw_reg_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  logic cmd_valid;
  ext_cmd_t cmd;
  logic cmd_done = 1'b0;
  logic [1:0] cmd_result = '0;
  ext_idx_t state_sel;
  owner_t state;
  logic init_done = 1'b0;
  link_status_t [NUM_HOSTS-1:0] link_status = '0;
  port_events_t [NUM_HOSTS-1:0] port_events = '0;
  logic [NUM_HOSTS-1:0] port_rst_n;
  logic [NUM_HOSTS-1:0] host_busy = '0;
  logic [NUM_HOSTS-1:0] rrb_held = '0;
  logic [NUM_HOSTS-1:0][2:0] host_err_valid = '0;
  err_rec_t [NUM_HOSTS-1:0][2:0] host_err = '0;
  logic [NUM_AXI:0] glob_err_valid = '0;
  err_rec_t [NUM_AXI:0] glob_err = '0;
  logic [31:0] patrol_count = 32'h1234_5678;
  logic [31:0] writeback_count = 32'h0BAD_F00D;
  logic [31:0] drop_count = 32'h0000_0042;
  logic [NUM_HOSTS-1:0] dec_sec = '0;
  logic [NUM_HOSTS-1:0] wdb_sec = '0;
  logic [NUM_HOSTS-1:0] ingress_sec = '0;
  logic [NUM_AXI-1:0][2:0] mem_sec = '0;
  logic [NUM_AXI-1:0][3:0] glob_err_lost = '0;
  logic [NUM_HOSTS-1:0][NUM_LANES-1:0][PRBS_COUNT_W-1:0] prbs_count;
  logic [NUM_HOSTS-1:0] irq_host;
  logic irq_global;

  // Shared extents
  shx_entry_t [SHX_ENTRIES-1:0] shx = '0;
  logic [6:0] shx_used = '0;
  logic coh_clearing = 1'b0;
  logic coh_lost = 1'b0;
  logic [NUM_HOSTS-1:0][5:0] snoops_out = '0;
  logic [NUM_HOSTS-1:0] snoop_sent = '0;
  logic [NUM_HOSTS-1:0] snoop_data = '0;
  logic [NUM_AXI-1:0] filter_sec = '0;
  logic [NUM_AXI-1:0] coh_err_valid = '0;
  err_rec_t [NUM_AXI-1:0] coh_err = '0;
  logic [NUM_HOSTS-1:0] stale_wb = '0;
  logic evict_taken = 1'b0;
  logic trk_err_valid = 1'b0;
  err_rec_t trk_err = '0;
  logic trk_err_drop = 1'b0;
  logic [NUM_HOSTS-1:0] snoop_data_held = '0;
  logic [NUM_HOSTS-1:0] sweep_busy = '0;

  rw_reg_t rw_regs[$];
  int errors = 0;
  int cycle = 0;
  string test_name;

  jpm_csr u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_cfg            (cfg),
      .o_cmd_valid      (cmd_valid),
      .o_cmd            (cmd),
      .i_cmd_done       (cmd_done),
      .i_cmd_result     (cmd_result),
      .o_state_sel      (state_sel),
      .i_state          (state),
      .i_init_done      (init_done),
      .i_link_status    (link_status),
      .i_prbs_count     (prbs_count),
      .i_port_events    (port_events),
      .o_port_rst_n     (port_rst_n),
      .i_host_busy      (host_busy),
      .i_rrb_held       (rrb_held),
      .i_host_err_valid (host_err_valid),
      .i_host_err       (host_err),
      .i_glob_err_valid (glob_err_valid),
      .i_glob_err       (glob_err),
      .i_glob_err_lost  (glob_err_lost),
      .i_patrol_count   (patrol_count),
      .i_writeback_count(writeback_count),
      .i_drop_count     (drop_count),
      .i_dec_sec        (dec_sec),
      .i_wdb_sec        (wdb_sec),
      .i_ingress_sec    (ingress_sec),
      .i_mem_sec        (mem_sec),
      .o_irq_host       (irq_host),
      .o_irq_global     (irq_global),
      .i_shx            (shx),
      .i_shx_used       (shx_used),
      .i_coh_clearing   (coh_clearing),
      .i_coh_lost       (coh_lost),
      .i_snoops_out     (snoops_out),
      .i_snoop_sent     (snoop_sent),
      .i_snoop_data     (snoop_data),
      .i_filter_sec     (filter_sec),
      .i_coh_err_valid  (coh_err_valid),
      .i_coh_err        (coh_err),
      .i_stale_wb       (stale_wb),
      .i_evict_taken    (evict_taken),
      .i_trk_err_valid  (trk_err_valid),
      .i_trk_err        (trk_err),
      .i_trk_err_drop   (trk_err_drop),
      .i_snoop_data_held(snoop_data_held),
      .i_sweep_busy     (sweep_busy)
  );

  always #1 clk = ~clk;

  // Give every lane count its own value
  initial begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        prbs_count[host][lane] = PRBS_COUNT_W'(16'hA000 + 16 * host + lane);
      end
    end
  end

  // The owner-table query answers a pattern of the selected extent, two cycles late.
  // Every sixth extent is SHARED and points at a shared-extent entry.
  function automatic owner_t owner_pattern(int dev);
    return '{state: 3'(dev % 6), host: 2'(dev >> 3), index: ~ext_idx_t'(dev), rw: dev[0]};
  endfunction

  owner_t state_d1;
  always @(posedge clk) begin
    state_d1 <= owner_pattern(int'(state_sel));
    state <= state_d1;
  end

  // EXT_STATE and EXT_MEMBERh as the register map gives them
  function automatic int expected_state(int dev);
    owner_t owner;
    shx_entry_t entry;
    owner = owner_pattern(dev);
    if (owner.state != XS_SHARED) begin
      return {11'b0, owner.rw, 1'b0, owner.index, 2'b0, owner.host, 1'b0, owner.state};
    end
    entry = shx[owner.index[SHX_IDX_W-1:0]];
    return {entry.leaving, entry.member, 21'b0, owner.state};
  endfunction

  function automatic int expected_member(int dev, int host);
    owner_t owner;
    shx_entry_t entry;
    owner = owner_pattern(dev);
    entry = shx[owner.index[SHX_IDX_W-1:0]];
    if (owner.state != XS_SHARED || !entry.member[host]) return 0;
    return {13'b0, entry.index[host], 5'b0, entry.rw[host], entry.leaving[host], 1'b1};
  endfunction

  // Random shared-extent entries, LEAVING only within the member mask
  function automatic void random_shx();
    for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
      shx[entry].valid = 1'($urandom);
      shx[entry].dev = 11'($urandom);
      shx[entry].member = 4'($urandom);
      shx[entry].leaving = 4'($urandom) & shx[entry].member;
      shx[entry].rw = 4'($urandom);
      for (int host = 0; host < NUM_HOSTS; host++) shx[entry].index[host] = 11'($urandom);
    end
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      finish_test();
    end
  end

  // Bus transfers, each checked for exactly one wait state
  task automatic apb(bit write, int addr, int data, output int rdata, output bit slverr,
                     input bit now = 1'b0);
    int waits;
    if (!now) @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= APB_ADDR_W'(addr);
    pwdata <= write ? data : $urandom;
    @(negedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > 4) begin
        fail($sformatf("no PREADY at 0x%03x", addr));
        break;
      end
    end
    if (waits != 1) fail($sformatf("%0d wait states at 0x%03x", waits, addr));
    rdata  = int'(prdata);
    slverr = pslverr;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(int addr, int data);
    int rdata;
    bit slverr;
    apb(1'b1, addr, data, rdata, slverr);
    if (slverr) fail($sformatf("PSLVERR on write of 0x%03x", addr));
  endtask

  task automatic read_reg(int addr, output int data);
    bit slverr;
    apb(1'b0, addr, 0, data, slverr);
    if (slverr) fail($sformatf("PSLVERR on read of 0x%03x", addr));
  endtask

  task automatic expect_reg(int addr, int expected, string what);
    int data;
    read_reg(addr, data);
    if (data !== expected) begin
      fail($sformatf("%s (0x%03x): read 0x%08x expected 0x%08x", what, addr, data, expected));
    end
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
      $error("test failed");
    end
    $finish;
  endtask

  function automatic void add_rw(int addr, int reset, int mask, string name);
    rw_reg_t entry;
    entry.addr  = addr;
    entry.reset = reset;
    entry.mask  = mask;
    entry.name  = name;
    rw_regs.push_back(entry);
  endfunction

  function automatic int port_base(int port);
    return 'h100 + 'h40 * port;
  endfunction

  function automatic int queue_base(int queue);
    return 'h200 + 'h20 * queue;
  endfunction

  // Tests
  task automatic test_regs();
    int data;
    int rdata;
    bit slverr;
    int unmapped[$];
    add_rw('h010, 0, 'h3, "EXT_HOST");
    add_rw('h014, 0, 'h7FF, "EXT_INDEX");
    add_rw('h018, 0, 'h7FF, "EXT_DEV");
    add_rw('h01C, 0, 'h1, "EXT_RW");
    add_rw('h028, 0, 'h7FF, "EXT_QUERY");
    add_rw('h040, 'h44444, 'hFFFFF, "ARB_WEIGHT");
    add_rw('h044, 64, 'hFFFF, "TRK_TIMEOUT");
    add_rw('h048, 64, 'hFFFF, "STARVE_LIMIT");
    add_rw('h050, 512, 'hFFFF, "REPLAY_TIMEOUT");
    add_rw('h054, 256, 'hFFFF, "BUCKET_LEAK");
    add_rw('h058, 8, 'hFF, "BUCKET_THRESH");
    add_rw('h05C, 1048576, 'hFFFFFF, "RETRAIN_LEAK");
    add_rw('h060, 4, 'hFF, "RETRAIN_THRESH");
    add_rw('h064, 16384, 'hFFFF, "TRAIN_TIMEOUT");
    add_rw('h080, 0, 'h1, "SCRUB_CTRL");
    add_rw('h084, 1024, 'hFFFF, "SCRUB_INTERVAL");
    for (int port = 0; port < NUM_HOSTS; port++) begin
      add_rw(port_base(port) + 'h04, 1, 'h1, $sformatf("PORT_CTRL%0d", port));
    end
    for (int queue = 0; queue <= NUM_HOSTS; queue++) begin
      add_rw(queue_base(queue) + 'h04, 0, 'h1, $sformatf("ERRQ_CTRL%0d", queue));
    end
    add_rw('h068, 1024, 'hFFFF, "SILENCE_TIMEOUT");
    add_rw(R_SNOOP_TIMEOUT, 16, 'hFFFF, "SNOOP_TIMEOUT");

    $display("reset values");
    expect_reg(R_ID, 'h4A504D43, "ID");
    expect_reg(R_VERSION, VERSION_1_1, "VERSION");
    expect_reg(R_STATUS, 0, "STATUS");
    expect_reg(R_EXT_STATUS, 0, "EXT_STATUS");
    expect_reg(R_EXT_CMD, 0, "EXT_CMD");
    foreach (rw_regs[number])
      expect_reg(rw_regs[number].addr, rw_regs[number].reset, rw_regs[number].name);
    for (int port = 0; port < NUM_HOSTS; port++) begin
      expect_reg(port_base(port) + 'h08, 0, "PORT_RESTART");
      expect_reg(port_base(port) + 'h0C, 0, "TRAIN_ATTEMPTS");
      for (int offset = 'h10; offset <= 'h28; offset += 4) begin
        expect_reg(port_base(port) + offset, 0, "port counter");
      end
    end
    for (int queue = 0; queue <= NUM_HOSTS; queue++) begin
      for (int offset = 0; offset <= 'h0C; offset += 4) begin
        if (offset != 4) expect_reg(queue_base(queue) + offset, 0, "queue register");
      end
    end
    for (int offset = 0; offset < 6; offset++)
      expect_reg(R_SRAM_SEC_DEC + 4 * offset, 0, "SRAM_SEC");
    for (int host = 0; host < NUM_HOSTS; host++) begin
      expect_reg(R_EXT_MEMBER0 + 4 * host, 0, "EXT_MEMBER");
      for (int offset = 0; offset <= 'hC; offset += 4) begin
        expect_reg('h300 + 'h10 * host + offset, 0, "coherence block of a host");
      end
    end
    expect_reg(R_COH_STATUS, 0, "COH_STATUS");
    expect_reg(R_COH_EVICTIONS, 0, "COH_EVICTIONS");
    expect_reg(R_COH_POISONS, 0, "COH_POISONS");

    $display("settings reach the configuration");
    if (cfg.arb_weight != {NUM_SRC{4'd4}} || cfg.trk_timeout != 64 || cfg.starve_limit != 64 ||
        cfg.replay_timeout != 512 || cfg.bucket_leak != 256 || cfg.bucket_thresh != 8 ||
        cfg.retrain_leak != 1048576 || cfg.retrain_thresh != 4 || cfg.train_timeout != 16384 ||
        cfg.scrub_enable != 0 || cfg.scrub_interval != 1024 || cfg.port_enable != 4'hF ||
        cfg.silence_timeout != 1024 || cfg.snoop_timeout != 16)
      fail($sformatf("configuration after reset %p", cfg));

    $display("write and read back");
    repeat (4) begin
      int values[$];
      foreach (rw_regs[number]) begin
        data = $urandom;
        values.push_back(data & rw_regs[number].mask);
        write_reg(rw_regs[number].addr, data);
      end
      foreach (rw_regs[number])
      expect_reg(rw_regs[number].addr, values[number], rw_regs[number].name);
      if (cfg.trk_timeout != 16'(values[6]) || cfg.retrain_leak != 24'(values[11]) ||
          cfg.arb_weight != 20'(values[5]) || cfg.scrub_interval != 16'(values[15]) ||
          cfg.port_enable != {values[19][0], values[18][0], values[17][0], values[16][0]} ||
          cfg.snoop_timeout != 16'(values[26]))
        fail("configuration does not follow the registers");
    end

    $display("read-only registers ignore writes");
    write_reg(R_ID, 0);
    expect_reg(R_ID, 'h4A504D43, "ID after a write");
    write_reg(R_VERSION, 0);
    expect_reg(R_VERSION, VERSION_1_1, "VERSION after a write");
    write_reg(R_SCRUB_PATROLS, 0);
    expect_reg(R_SCRUB_PATROLS, 'h12345678, "SCRUB_PATROLS");
    expect_reg(R_SCRUB_WRITEBACKS, 'h0BADF00D, "SCRUB_WRITEBACKS");
    expect_reg(R_SCRUB_DROPS, 'h42, "SCRUB_DROPS");

    $display("per-lane PRBS error counts, two lanes a register");
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int pair = 0; pair < 5; pair++) begin
        int expected;
        expected = 'hA000 + 16 * host + 2 * pair;
        if (pair < 4) expected |= ('hA000 + 16 * host + 2 * pair + 1) << 16;
        expect_reg('h100 + 'h40 * host + 'h2C + 4 * pair, expected, "PRBS error counts");
      end
    end

    $display("unmapped addresses answer PSLVERR");
    unmapped = '{
        'h00C,
        'h0D0,
        'h06C,
        'h094,
        'h0B8,
        'h0BC,
        'h0CC,
        'h0FC,
        'h210,
        'h2A0,
        'h340,
        'h3FC,
        'h400,
        'hFFC,
        'h001,
        'h102,
        'h302
    };
    foreach (unmapped[number]) begin
      apb(1'b0, unmapped[number], 0, rdata, slverr);
      if (!slverr || rdata != 0)
        fail($sformatf("read of 0x%03x answered without PSLVERR", unmapped[number]));
      apb(1'b1, unmapped[number], -1, rdata, slverr);
      if (!slverr) fail($sformatf("write of 0x%03x answered without PSLVERR", unmapped[number]));
    end

    $display("status, query and counters");
    init_done = 1'b1;
    @(negedge clk);
    expect_reg(R_STATUS, 1, "STATUS with init done");
    random_shx();
    for (int dev = 0; dev < EXT_NUM; dev += 97) begin
      write_reg(R_EXT_QUERY, dev);
      if (state_sel != ext_idx_t'(dev)) fail("query select not driven");
      expect_reg(R_EXT_STATE, expected_state(dev), "EXT_STATE");
    end
    for (int port = 0; port < NUM_HOSTS; port++) begin
      link_status_t status;
      status = '{
          state: 4'($urandom),
          reason: 4'($urandom),
          lanes: '{
              x4: 1'($urandom),
              x4_upper: 1'($urandom),
              skip_valid: 1'($urandom),
              skip_lane: 4'($urandom)
          },
          bad_lanes: 9'($urandom),
          session: 1'($urandom),
          snoop_limit: 8'($urandom)
      };
      link_status[port] = status;
      expect_reg(port_base(port), {
                 6'b0,
                 status.session,
                 status.bad_lanes,
                 status.lanes.skip_lane,
                 1'b0,
                 status.lanes.skip_valid,
                 status.lanes.x4_upper,
                 status.lanes.x4,
                 status.reason,
                 status.state
                 }, "PORT_STATUS");
    end
    begin
      int counts[NUM_HOSTS][7];
      int sram_counts[5];
      for (int step = 0; step < 300; step++) begin
        @(negedge clk);
        for (int port = 0; port < NUM_HOSTS; port++) begin
          port_events[port] = port_events_t'($urandom);
          counts[port][0] += port_events[port].crc1_error;
          counts[port][1] += port_events[port].crc2_error;
          counts[port][2] += port_events[port].idle_crc_error;
          counts[port][3] += port_events[port].nak_sent;
          counts[port][4] += port_events[port].replay;
          counts[port][5] += port_events[port].retrain;
          counts[port][6] += port_events[port].fail_stop;
        end
        dec_sec = NUM_HOSTS'($urandom);
        wdb_sec = NUM_HOSTS'($urandom);
        ingress_sec = NUM_HOSTS'($urandom);
        mem_sec = (3 * NUM_AXI)'($urandom);
        for (int unit = 0; unit < NUM_HOSTS; unit++) begin
          sram_counts[0] += dec_sec[unit];
          sram_counts[2] += port_events[unit].sram_sec + wdb_sec[unit];
          sram_counts[3] += ingress_sec[unit];
        end
        for (int unit = 0; unit < NUM_AXI; unit++) begin
          sram_counts[1] += mem_sec[unit][0];
          sram_counts[4] += mem_sec[unit][1] + mem_sec[unit][2];
        end
      end
      @(negedge clk);
      port_events = '0;
      dec_sec = '0;
      wdb_sec = '0;
      ingress_sec = '0;
      mem_sec = '0;
      repeat (3) @(negedge clk);
      for (int port = 0; port < NUM_HOSTS; port++) begin
        for (int counter = 0; counter < 7; counter++) begin
          expect_reg(port_base(port) + 'h10 + 4 * counter, counts[port][counter], "port counter");
        end
      end
      for (int kind = 0; kind < 5; kind++) begin
        expect_reg(R_SRAM_SEC_DEC + 4 * kind, sram_counts[kind], "SRAM_SEC");
      end
    end
  endtask

  // Records, with a model queue per hardware queue
  function automatic err_rec_t random_record();
    err_rec_t record;
    record.code = 5'($urandom_range(1, 15));
    record.tag  = 8'($urandom);
    record.addr = {8'($urandom), 32'($urandom)};
    return record;
  endfunction

  task automatic pop_record(int queue, output err_rec_t record, output bit valid);
    int word0;
    int word1;
    read_reg(queue_base(queue) + 'h08, word0);
    read_reg(queue_base(queue) + 'h0C, word1);
    valid = word1[31];
    record.code = word1[20:16];
    record.tag = word1[15:8];
    record.addr = {word1[7:0], word0};
  endtask

  // Code 15 per queue and cycle, after the other sources, and records lost in a manager
  task automatic test_sram_records();
    err_rec_t model_q[NUM_HOSTS+1][$];
    int lost = 0;
    err_rec_t record;
    bit valid;
    int data;
    $display("code 15 records with one address bit per memory, behind the other sources");
    for (int step = 0; step < 10; step++) begin
      @(negedge clk);
      for (int host = 0; host < NUM_HOSTS; host++) begin
        host_err_valid[host][0] = step == 3;
        host_err[host][0] = random_record();
        if (host_err_valid[host][0]) model_q[host].push_back(host_err[host][0]);
      end
      glob_err_valid[1] = step == 3;
      glob_err[1] = random_record();
      if (glob_err_valid[1]) model_q[NUM_HOSTS].push_back(glob_err[1]);
      port_events = '0;
      dec_sec = '0;
      wdb_sec = '0;
      ingress_sec = '0;
      mem_sec = '0;
      glob_err_lost = '0;
      if (step % 3 == 0) begin
        dec_sec = NUM_HOSTS'($urandom);
        wdb_sec = NUM_HOSTS'($urandom);
        ingress_sec = NUM_HOSTS'($urandom);
        mem_sec = (3 * NUM_AXI)'($urandom);
        for (int host = 0; host < NUM_HOSTS; host++) begin
          port_events[host].sram_sec = 1'($urandom);
        end
        glob_err_lost[step % NUM_AXI] = 4'($urandom_range(3));
        lost += int'(glob_err_lost[step % NUM_AXI]);
      end
      // The memory bits reach the queues a cycle after the records of the same cycle
      for (int host = 0; host < NUM_HOSTS; host++) begin
        logic [3:0] bits;
        bits = {ingress_sec[host], wdb_sec[host], port_events[host].sram_sec, dec_sec[host]};
        if (bits != '0) begin
          model_q[host].push_back('{code: ER_SRAM_SEC, tag: '0, addr: 40'(bits)});
        end
      end
      if (mem_sec != '0) begin
        logic [11:0] bits;
        for (int port = 0; port < NUM_AXI; port++) begin
          bits[port] = mem_sec[port][0];
          bits[4+port] = mem_sec[port][1];
          bits[8+port] = mem_sec[port][2];
        end
        model_q[NUM_HOSTS].push_back('{code: ER_SRAM_SEC, tag: '0, addr: 40'(bits)});
      end
    end
    @(negedge clk);
    host_err_valid = '0;
    glob_err_valid = '0;
    port_events = '0;
    dec_sec = '0;
    wdb_sec = '0;
    ingress_sec = '0;
    mem_sec = '0;
    glob_err_lost = '0;
    repeat (2) @(negedge clk);
    for (int queue = 0; queue <= NUM_HOSTS; queue++) begin
      automatic int expected_drops = queue == NUM_HOSTS ? lost : 0;
      read_reg(queue_base(queue), data);
      if (data[4:0] != model_q[queue].size()) begin
        fail($sformatf("queue %0d count %0d expected %0d", queue, data[4:0], model_q[queue].size()));
      end
      if (data[8] != (expected_drops != 0) || data[31:16] != expected_drops) begin
        fail($sformatf("queue %0d drops %0d expected %0d", queue, data[31:16], expected_drops));
      end
      while (model_q[queue].size() != 0) begin
        automatic err_rec_t expected = model_q[queue].pop_front();
        pop_record(queue, record, valid);
        if (!valid || record !== expected) begin
          fail($sformatf("queue %0d record %p expected %p", queue, record, expected));
        end
      end
    end
    $display("%0d records lost in the managers counted as drops", lost);
  endtask

  task automatic test_queues();
    err_rec_t model_q[NUM_HOSTS+1][$];
    int drops[NUM_HOSTS+1];
    err_rec_t record;
    bit valid;
    int data;
    $display("records from every source, several per cycle");
    for (int round = 0; round < 3; round++) begin
      for (int step = 0; step < 12; step++) begin
        @(negedge clk);
        for (int host = 0; host < NUM_HOSTS; host++) begin
          for (int source = 0; source < 3; source++) begin
            host_err_valid[host][source] = $urandom_range(0, 2) == 0;
            host_err[host][source] = random_record();
            if (host_err_valid[host][source]) begin
              if (model_q[host].size() < 16) model_q[host].push_back(host_err[host][source]);
              else drops[host]++;
            end
          end
        end
        for (int source = 0; source <= NUM_AXI; source++) begin
          glob_err_valid[source] = $urandom_range(0, 3) == 0;
          glob_err[source] = random_record();
          if (glob_err_valid[source]) begin
            if (model_q[NUM_HOSTS].size() < 16) model_q[NUM_HOSTS].push_back(glob_err[source]);
            else drops[NUM_HOSTS]++;
          end
        end
      end
      @(negedge clk);
      host_err_valid = '0;
      glob_err_valid = '0;
      @(negedge clk);
      for (int queue = 0; queue <= NUM_HOSTS; queue++) begin
        int pops;
        read_reg(queue_base(queue), data);
        if (data[4:0] != model_q[queue].size())
          fail($sformatf("queue %0d count %0d expected %0d", queue, data[4:0], model_q[queue].size()
               ));
        if (data[8] != (drops[queue] != 0) || data[31:16] != drops[queue]) begin
          fail($sformatf(
               "queue %0d overflow %0d drops %0d expected %0d",
               queue,
               data[8],
               data[31:16],
               drops[queue]
               ));
        end
        pops = $urandom_range(0, model_q[queue].size());
        if (round == 2) pops = model_q[queue].size();
        repeat (pops) begin
          err_rec_t expected;
          pop_record(queue, record, valid);
          expected = model_q[queue].pop_front();
          if (!valid || record !== expected) begin
            fail($sformatf("queue %0d popped %p expected %p", queue, record, expected));
          end
        end
        if (round == 1) begin
          write_reg(queue_base(queue), 'h100);
          drops[queue] = 0;
          read_reg(queue_base(queue), data);
          if (data[8] || data[31:16] != 0) fail("overflow not cleared");
        end
      end
    end
    $display("an empty queue pops nothing");
    pop_record(0, record, valid);
    if (valid || record != '0) fail("empty queue returned a record");
    expect_reg(queue_base(0), ((drops[0] != 0) << 8) | (drops[0] << 16), "empty queue status");

    $display("interrupts follow the enable and the count");
    for (int queue = 0; queue <= NUM_HOSTS; queue++) begin
      if ({irq_global, irq_host} != 0) fail("interrupt with empty queues");
      @(negedge clk);
      if (queue < NUM_HOSTS) host_err_valid[queue][1] = 1'b1;
      else glob_err_valid[2] = 1'b1;
      @(negedge clk);
      host_err_valid = '0;
      glob_err_valid = '0;
      repeat (3) @(negedge clk);
      if ({irq_global, irq_host} != 0) fail("interrupt while disabled");
      write_reg(queue_base(queue) + 4, 1);
      repeat (2) @(negedge clk);
      if ({irq_global, irq_host} != 5'(1) << queue)
        fail($sformatf("interrupt of queue %0d missing", queue));
      expect_reg(R_STATUS, (1 << (4 + queue)), "STATUS interrupt bits");
      pop_record(queue, record, valid);
      repeat (2) @(negedge clk);
      if ({irq_global, irq_host} != 0) fail("interrupt stays after the last pop");
      write_reg(queue_base(queue) + 4, 0);
    end
  endtask

  task automatic test_restart();
    int data;
    $display("refused while the port is up");
    for (int port = 0; port < NUM_HOSTS; port++) link_status[port].state = LS_ACTIVE;
    write_reg(port_base(1) + 4, 3);
    expect_reg(port_base(1) + 8, 'h12, "PORT_RESTART not failed");
    if (port_rst_n != '1) fail("port reset on a refused restart");
    $display("refused while the host holds trackers or buffer slots");
    link_status[1].state = LS_FAILED;
    host_busy[1] = 1'b1;
    write_reg(port_base(1) + 4, 3);
    expect_reg(port_base(1) + 8, 'h22, "PORT_RESTART host busy");
    host_busy[1] = 1'b0;
    rrb_held[1]  = 1'b1;
    write_reg(port_base(1) + 4, 3);
    expect_reg(port_base(1) + 8, 'h42, "PORT_RESTART buffer held");
    if (port_rst_n != '1) fail("port reset on a refused restart");
    $display("accepted once the host holds nothing");
    rrb_held[1] = 1'b0;
    fork
      write_reg(port_base(1) + 4, 3);
      begin
        int low;
        low = 0;
        repeat (12) begin
          @(posedge clk);
          if (port_rst_n[1] == 1'b0) low++;
          if (port_rst_n[0] == 1'b0 || port_rst_n[3:2] != 2'b11) fail("another port was reset");
        end
        if (low != 4) fail($sformatf("port reset held %0d cycles", low));
      end
    join
    expect_reg(port_base(1) + 8, 1, "PORT_RESTART accepted");
    expect_reg(port_base(1) + 4, 1, "PORT_CTRL after restart");
    $display("disable a port");
    write_reg(port_base(2) + 4, 0);
    if (cfg.port_enable != 4'b1011) fail("port enable not cleared");
  endtask

  task automatic test_commands();
    int data;
    init_done = 1'b1;
    for (int number = 0; number < 20; number++) begin
      int host;
      int index;
      int dev;
      int rw;
      int op;
      int result;
      host = $urandom_range(0, 3);
      index = $urandom_range(0, 2047);
      dev = $urandom_range(0, 2047);
      rw = $urandom_range(0, 1);
      op = $urandom_range(1, 3);
      result = $urandom_range(0, 1);
      write_reg(R_EXT_HOST, host);
      write_reg(R_EXT_INDEX, index);
      write_reg(R_EXT_DEV, dev);
      write_reg(R_EXT_RW, rw);
      write_reg(R_EXT_CMD, op);
      if (!cmd_valid || cmd.op != 2'(op) || cmd.host != 2'(host) || cmd.index != 11'(index) ||
          cmd.dev != 11'(dev) || cmd.rw != 1'(rw))
        fail($sformatf("command not presented as written: %p", cmd));
      expect_reg(R_EXT_STATUS, 'h5 | (op << 4), "EXT_STATUS busy");
      // A second command while busy is ignored
      write_reg(R_EXT_DEV, dev ^ 1);
      write_reg(R_EXT_CMD, 3 - op + 1);
      if (cmd.dev != 11'(dev) || cmd.op != 2'(op)) fail("command changed while busy");
      repeat ($urandom_range(0, 20)) @(negedge clk);
      cmd_done   = 1'b1;
      cmd_result = 2'(result);
      @(negedge clk);
      cmd_done = 1'b0;
      if (cmd_valid) fail("command still valid after done");
      expect_reg(R_EXT_STATUS, (result << 1) | (op << 4), "EXT_STATUS done");
    end
    write_reg(R_EXT_CMD, 0);
    if (cmd_valid) fail("op 0 started a command");
  endtask

  // Shared-extent fields and registers, expected values from the register map
  task automatic test_shared();
    int data;
    int devs[$];
    $display("MAP with SHARED reaches the command and EXT_STATUS");
    init_done = 1'b1;
    for (int number = 0; number < 12; number++) begin
      int op;
      int shared;
      int result;
      op = $urandom_range(1, 3);
      shared = number % 2 == 0 ? 1 : $urandom_range(0, 1);
      result = $urandom_range(0, 1);
      write_reg(R_EXT_HOST, number % 4);
      write_reg(R_EXT_INDEX, 100 + number);
      write_reg(R_EXT_DEV, 200 + number);
      write_reg(R_EXT_RW, number % 3 == 0);
      write_reg(R_EXT_CMD, op | (shared << 2) | ('h7FFF_FFF8 & $urandom));
      if (!cmd_valid || cmd.op != 2'(op) || cmd.shared != 1'(shared) || cmd.host != 2'(number % 4) ||
          cmd.index != 11'(100 + number) || cmd.dev != 11'(200 + number) ||
          cmd.rw != (number % 3 == 0))
        fail($sformatf("command not presented as written: %p", cmd));
      expect_reg(R_EXT_STATUS, 'h5 | (op << 4) | (shared << 6), "EXT_STATUS busy");
      write_reg(R_EXT_CMD, 2 | ((1 - shared) << 2));
      if (cmd.shared != 1'(shared)) fail("SHARED changed while busy");
      expect_reg(R_EXT_CMD, 0, "EXT_CMD reads zero");
      cmd_done   = 1'b1;
      cmd_result = 2'(result);
      @(negedge clk);
      cmd_done = 1'b0;
      expect_reg(R_EXT_STATUS, (result << 1) | (op << 4) | (shared << 6), "EXT_STATUS done");
    end

    $display("EXT_STATE and EXT_MEMBER0 to EXT_MEMBER3 of shared and private extents");
    for (int round = 0; round < 3; round++) begin
      random_shx();
      devs.delete();
      for (int number = 0; number < 12; number++) devs.push_back(6 * $urandom_range(0, 340) + 5);
      for (int number = 0; number < 4; number++) devs.push_back($urandom_range(0, EXT_NUM - 1));
      foreach (devs[number]) begin
        write_reg(R_EXT_QUERY, devs[number]);
        expect_reg(R_EXT_STATE, expected_state(devs[number]), "EXT_STATE");
        for (int host = 0; host < NUM_HOSTS; host++) begin
          expect_reg(R_EXT_MEMBER0 + 4 * host, expected_member(devs[number], host), "EXT_MEMBER");
        end
      end
      // The registers follow the table without a new query
      random_shx();
      @(negedge clk);
      expect_reg(R_EXT_STATE, expected_state(devs[$]), "EXT_STATE after a table change");
      expect_reg(R_EXT_MEMBER0 + 4 * (round % 4), expected_member(devs[$], round % 4),
                 "EXT_MEMBER after a table change");
    end

    $display("COH_STATUS and the coherence block of every host");
    repeat (8) begin
      shx_used = 7'($urandom_range(0, 64));
      coh_lost = 1'($urandom);
      coh_clearing = 1'($urandom);
      for (int host = 0; host < NUM_HOSTS; host++) begin
        snoops_out[host] = 6'($urandom_range(0, 32));
        link_status[host].snoop_limit = 8'($urandom_range(0, 128));
        snoop_data_held[host] = 1'($urandom);
        sweep_busy[host] = 1'($urandom);
      end
      expect_reg(R_COH_STATUS, {22'b0, coh_clearing, coh_lost, 1'b0, shx_used}, "COH_STATUS");
      for (int host = 0; host < NUM_HOSTS; host++) begin
        expect_reg('h300 + 'h10 * host, {
                   14'b0, snoop_data_held[host], sweep_busy[host], link_status[host].snoop_limit, 2'b0,
                   snoops_out[host]}, "COH_HOST_STATUS");
      end
    end

    $display("PORT_STATUS reasons of the snoop causes");
    for (int reason = FS_SNOOP_ID; reason <= FS_SNOOP_TIMEOUT; reason++) begin
      link_status[2].state = LS_FAILED;
      link_status[2].reason = 4'(reason);
      read_reg('h100 + 'h40 * 2, data);
      if (data[7:4] != reason || data[3:0] != LS_FAILED) fail("PORT_STATUS REASON of a snoop cause");
    end

    $display("coherence counters");
    begin
      int counts[NUM_HOSTS][3];
      int evictions;
      int poisons;
      int filter_fixes;
      evictions = 0;
      poisons = 0;
      filter_fixes = 0;
      for (int step = 0; step < 400; step++) begin
        @(negedge clk);
        snoop_sent = NUM_HOSTS'($urandom);
        snoop_data = NUM_HOSTS'($urandom);
        stale_wb = NUM_HOSTS'($urandom);
        evict_taken = 1'($urandom);
        filter_sec = NUM_AXI'($urandom);
        trk_err_valid = $urandom_range(0, 2) != 0;
        trk_err = random_record();
        if ($urandom_range(0, 1) == 0) trk_err.code = ER_COH_POISON;
        for (int host = 0; host < NUM_HOSTS; host++) begin
          counts[host][0] += snoop_sent[host];
          counts[host][1] += snoop_data[host];
          counts[host][2] += stale_wb[host];
        end
        evictions += evict_taken;
        poisons += trk_err_valid && trk_err.code == ER_COH_POISON;
        for (int slice = 0; slice < NUM_AXI; slice++) filter_fixes += filter_sec[slice];
      end
      @(negedge clk);
      snoop_sent = '0;
      snoop_data = '0;
      stale_wb = '0;
      evict_taken = 1'b0;
      filter_sec = '0;
      trk_err_valid = 1'b0;
      repeat (3) @(negedge clk);
      for (int host = 0; host < NUM_HOSTS; host++) begin
        expect_reg('h304 + 'h10 * host, counts[host][0], "COH_SNOOPS");
        expect_reg('h308 + 'h10 * host, counts[host][1], "COH_SNOOP_DATA");
        expect_reg('h30C + 'h10 * host, counts[host][2], "COH_STALE_WBS");
      end
      expect_reg(R_COH_EVICTIONS, evictions, "COH_EVICTIONS");
      expect_reg(R_COH_POISONS, poisons, "COH_POISONS");
      expect_reg(R_SRAM_SEC_FILTER, filter_fixes, "SRAM_SEC_FILTER");
      $display("%0d evictions, %0d poisoned lines, %0d filter corrections counted", evictions,
               poisons, filter_fixes);
    end

    $display("a restart waits for the snoop data of the port");
    sweep_busy = '0;
    link_status[2].state = LS_FAILED;
    snoop_data_held = 4'b0100;
    write_reg('h100 + 'h40 * 2 + 4, 3);
    expect_reg('h100 + 'h40 * 2 + 8, 'h82, "PORT_RESTART with snoop data held");
    if (port_rst_n != '1) fail("port reset on a refused restart");
    host_busy[2] = 1'b1;
    write_reg('h100 + 'h40 * 2 + 4, 3);
    expect_reg('h100 + 'h40 * 2 + 8, 'hA2, "PORT_RESTART busy and with snoop data held");
    host_busy[2] = 1'b0;
    snoop_data_held = 4'b1011;
    $display("a restart waits for the sweep of the host");
    sweep_busy = 4'b0100;
    write_reg('h100 + 'h40 * 2 + 4, 3);
    expect_reg('h100 + 'h40 * 2 + 8, 'h82, "PORT_RESTART with its sweep waiting");
    if (port_rst_n != '1) fail("port reset on a refused restart");
    expect_reg('h300 + 'h10 * 2, {14'b0, snoop_data_held[2], sweep_busy[2],
               link_status[2].snoop_limit, 2'b0, snoops_out[2]}, "COH_HOST_STATUS SWEEP");
    $display("a member's restart is accepted once its sweep is done");
    sweep_busy = 4'b1011;
    shx = '0;
    shx[37].valid = 1'b1;
    shx[37].member = 4'b0100;
    write_reg('h100 + 'h40 * 2 + 4, 3);
    expect_reg('h100 + 'h40 * 2 + 8, 'h01, "PORT_RESTART of a member accepted");
    expect_reg('h300 + 'h10 * 2, {14'b0, snoop_data_held[2], sweep_busy[2],
               link_status[2].snoop_limit, 2'b0, snoops_out[2]}, "COH_HOST_STATUS after the sweep");
  endtask

  // Global queue order: managers, scrub, filter slices, trackers, then code 15
  task automatic test_coh_records();
    err_rec_t model_q[$];
    int lost;
    err_rec_t record;
    bit valid;
    int data;
    lost = 0;
    $display("records of the filter slices and the tracker unit in the global queue");
    for (int step = 0; step < 10; step++) begin
      @(negedge clk);
      glob_err_valid = '0;
      coh_err_valid = '0;
      trk_err_valid = 1'b0;
      filter_sec = '0;
      mem_sec = '0;
      trk_err_drop = 1'b0;
      glob_err_lost = '0;
      // Every source in one cycle, then one slice and the tracker unit together
      if (step == 3) begin
        for (int source = 0; source <= NUM_AXI; source++) begin
          glob_err_valid[source] = 1'b1;
          glob_err[source] = random_record();
          model_q.push_back(glob_err[source]);
        end
      end
      if (step == 3 || step == 7) begin
        automatic int one_slice = $urandom_range(0, NUM_AXI - 1);
        for (int slice = 0; slice < NUM_AXI; slice++) begin
          coh_err_valid[slice] = step == 3 || slice == one_slice;
          coh_err[slice] = '{code: ER_FILTER_ECC, tag: '0, addr: 40'({2'(slice), 1'b0, 9'($urandom)})};
          if (coh_err_valid[slice]) model_q.push_back(coh_err[slice]);
        end
        trk_err_valid = 1'b1;
        trk_err = '{code: ER_COH_POISON, tag: '0, addr: 40'($urandom)};
        model_q.push_back(trk_err);
      end
      if (step % 3 == 0) begin
        logic [15:0] bits;
        filter_sec = NUM_AXI'($urandom_range(1, 15));
        mem_sec = (3 * NUM_AXI)'($urandom);
        bits = '0;
        for (int port = 0; port < NUM_AXI; port++) begin
          bits[port] = mem_sec[port][0];
          bits[4+port] = mem_sec[port][1];
          bits[8+port] = mem_sec[port][2];
          bits[12+port] = filter_sec[port];
        end
        model_q.push_back('{code: ER_SRAM_SEC, tag: '0, addr: 40'(bits)});
        trk_err_drop = 1'b1;
        lost++;
      end
    end
    @(negedge clk);
    glob_err_valid = '0;
    coh_err_valid = '0;
    trk_err_valid = 1'b0;
    filter_sec = '0;
    mem_sec = '0;
    trk_err_drop = 1'b0;
    repeat (3) @(negedge clk);
    read_reg(queue_base(NUM_HOSTS), data);
    if (model_q.size() > 16) fail("the test overfills the queue");
    if (data[4:0] != model_q.size())
      fail($sformatf("global queue count %0d expected %0d", data[4:0], model_q.size()));
    if (data[8] != 1'b1 || data[31:16] != lost)
      fail($sformatf("global queue drops %0d expected %0d", data[31:16], lost));
    while (model_q.size() != 0) begin
      automatic err_rec_t expected = model_q.pop_front();
      pop_record(NUM_HOSTS, record, valid);
      if (!valid || record !== expected) begin
        fail($sformatf("global record %p expected %p", record, expected));
      end
    end
    for (int queue = 0; queue < NUM_HOSTS; queue++) expect_reg(queue_base(queue), 0, "host queue");
    $display("%0d records lost in the tracker unit counted as drops", lost);
  endtask

  // Reset in the middle of a transfer, then a transfer that starts as reset ends
  task automatic test_reset();
    int data;
    write_reg('h044, 'h1234);
    write_reg(queue_base(0) + 4, 1);
    host_err_valid[0][0] = 1'b1;
    @(negedge clk);
    host_err_valid[0][0] = 1'b0;
    @(negedge clk);
    if (!irq_host[0]) fail("interrupt missing before the reset");
    $display("reset during the access phase");
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b1;
    paddr <= 'h048;
    pwdata <= 'h55;
    @(negedge clk);
    penable <= 1'b1;
    rst_n = 1'b0;
    repeat (5) begin
      @(posedge clk);
      if (pready) fail("PREADY in reset");
    end
    psel <= 1'b0;
    penable <= 1'b0;
    if (irq_host != 0 || cmd_valid || port_rst_n != '1) fail("outputs active in reset");
    @(negedge clk);
    $display("a transfer set up in the cycle reset rises");
    rst_n = 1'b1;
    begin
      bit slverr;
      apb(1'b0, 'h044, 0, data, slverr, 1'b1);
      if (data != 64 || slverr) fail("TRK_TIMEOUT not back to its reset value");
    end
    expect_reg('h048, 64, "STARVE_LIMIT after a write cut by reset");
    expect_reg(queue_base(0), 0, "queue status after reset");
    expect_reg(queue_base(0) + 4, 0, "queue control after reset");
    if (irq_host != 0) fail("interrupt after reset");
  endtask

  // ENABLE of a member's port, kept set unless the port has failed
  task automatic test_port_enable();
    bit [NUM_HOSTS-1:0] enable_model;
    bit busy_model;
    bit busy_map_shared;
    int busy_host;
    int kept;
    int cleared;
    $display("ENABLE of a host that is no member clears");
    init_done = 1'b1;
    for (int port = 0; port < NUM_HOSTS; port++) link_status[port].state = LS_ACTIVE;
    write_reg(port_base(1) + 4, 0);
    expect_reg(port_base(1) + 4, 0, "PORT_CTRL of a host that is no member");
    write_reg(port_base(1) + 4, 1);
    $display("ENABLE of a member, LEAVING or not, stays set");
    shx[9].valid = 1'b1;
    shx[9].member = 4'b0010;
    write_reg(port_base(1) + 4, 0);
    expect_reg(port_base(1) + 4, 1, "PORT_CTRL of a member");
    if (cfg.port_enable !== 4'b1111) fail("a member's port disabled");
    shx[9].leaving = 4'b0010;
    write_reg(port_base(1) + 4, 0);
    expect_reg(port_base(1) + 4, 1, "PORT_CTRL of a LEAVING member");
    $display("an entry not in use holds nothing");
    shx[9].valid = 1'b0;
    write_reg(port_base(1) + 4, 0);
    expect_reg(port_base(1) + 4, 0, "PORT_CTRL of a host in an entry not in use");
    write_reg(port_base(1) + 4, 1);
    shx[9].valid = 1'b1;
    $display("a failed member's restart request clears ENABLE");
    link_status[1].state = LS_FAILED;
    write_reg(port_base(1) + 4, 2);
    expect_reg(port_base(1) + 4, 0, "PORT_CTRL of a failed member after RESTART");
    link_status[1].state = LS_DISABLED;
    write_reg(port_base(1) + 4, 0);
    expect_reg(port_base(1) + 4, 0, "PORT_CTRL written 0 stays 0");
    write_reg(port_base(1) + 4, 1);
    expect_reg(port_base(1) + 4, 1, "PORT_CTRL of a member set again");
    link_status[1].state = LS_ACTIVE;
    $display("a MAP with SHARED of the host that is still busy holds ENABLE");
    write_reg(R_EXT_HOST, 3);
    write_reg(R_EXT_CMD, 6);
    write_reg(port_base(3) + 4, 0);
    expect_reg(port_base(3) + 4, 1, "PORT_CTRL under a busy MAP with SHARED");
    write_reg(port_base(0) + 4, 0);
    expect_reg(port_base(0) + 4, 0, "PORT_CTRL of another host under the MAP");
    cmd_done = 1'b1;
    @(negedge clk);
    cmd_done = 1'b0;
    write_reg(port_base(3) + 4, 0);
    expect_reg(port_base(3) + 4, 0, "PORT_CTRL after the MAP was refused");
    write_reg(R_EXT_CMD, 2);
    write_reg(port_base(3) + 4, 1);
    write_reg(port_base(3) + 4, 0);
    expect_reg(port_base(3) + 4, 0, "PORT_CTRL under a private MAP");
    cmd_done = 1'b1;
    @(negedge clk);
    cmd_done = 1'b0;
    for (int port = 0; port < NUM_HOSTS; port++) write_reg(port_base(port) + 4, 1);

    $display("random memberships, port states, commands and writes against the model");
    enable_model = '1;
    busy_model = 1'b0;
    busy_map_shared = 1'b0;
    busy_host = 0;
    kept = 0;
    cleared = 0;
    for (int step = 0; step < 400; step++) begin
      int port;
      int value;
      bit hold;
      bit member;
      if ($urandom_range(0, 3) == 0) begin
        random_shx();
        for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
          if ($urandom_range(0, 7) != 0) shx[entry].valid = 1'b0;
        end
      end
      if ($urandom_range(0, 3) == 0) begin
        for (int host = 0; host < NUM_HOSTS; host++) begin
          link_status[host].state = $urandom_range(0, 2) == 0 ? LS_FAILED : LS_ACTIVE;
        end
      end
      if (!busy_model && $urandom_range(0, 4) == 0) begin
        int op;
        op = $urandom_range(1, 3);
        busy_host = $urandom_range(0, 3);
        busy_map_shared = op == 2 && $urandom_range(0, 1) == 1;
        write_reg(R_EXT_HOST, busy_host);
        write_reg(R_EXT_CMD, op | (int'(busy_map_shared) << 2));
        busy_model = 1'b1;
      end else if (busy_model && $urandom_range(0, 3) == 0) begin
        cmd_done = 1'b1;
        @(negedge clk);
        cmd_done = 1'b0;
        busy_model = 1'b0;
      end
      port = $urandom_range(0, 3);
      value = $urandom_range(0, 2) == 0 ? 1 : 0;
      member = 1'b0;
      for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
        if (shx[entry].valid && shx[entry].member[port]) member = 1'b1;
      end
      hold = link_status[port].state != LS_FAILED &&
          (member || (busy_model && busy_map_shared && busy_host == port));
      write_reg(port_base(port) + 4, value);
      if (value == 0 && enable_model[port]) begin
        if (hold) kept++;
        else cleared++;
      end
      enable_model[port] = value == 1 || (hold && enable_model[port]);
      expect_reg(port_base(port) + 4, int'(enable_model[port]), "PORT_CTRL ENABLE");
      if (cfg.port_enable !== enable_model) begin
        fail($sformatf("port enables %b expected %b", cfg.port_enable, enable_model));
      end
    end
    if (busy_model) begin
      cmd_done = 1'b1;
      @(negedge clk);
      cmd_done = 1'b0;
    end
    $display("%0d clears kept for members, %0d clears taken", kept, cleared);
    if (kept < 20 || cleared < 20) fail("too few clears of either kind");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    $display("tb_csr: test %s", test_name);
    // The bus stays quiet in reset even with a transfer pending
    psel = 1'b1;
    penable = 1'b1;
    repeat (4) begin
      @(posedge clk);
      if (pready) fail("PREADY in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    if (pready) fail("PREADY in the cycle reset rises");
    repeat (2) @(negedge clk);
    case (test_name)
      "regs": test_regs();
      "queues": test_queues();
      "sram_records": test_sram_records();
      "restart": test_restart();
      "commands": test_commands();
      "reset": test_reset();
      "shared": test_shared();
      "coh_records": test_coh_records();
      "port_enable": test_port_enable();
      default: fail({"unknown test ", test_name});
    endcase
    finish_test();
  end

endmodule
