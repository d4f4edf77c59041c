// Translation unit testbench

`timescale 1ns / 1ps

module tb_dec;
  import jpm_pkg::*;

  localparam int EXTENT_LOG2 = 12;
  localparam int DEVICE_LOG2 = 22;
  localparam int LINE_OFF_W = EXTENT_LOG2 - 6;
  localparam int DEV_EXTENTS = 1 << (DEVICE_LOG2 - EXTENT_LOG2);
  localparam int WATCHDOG_CYCLES = 300_000;
  localparam int ENTRY_W = 13;
  localparam int WORD_W = 19;
  // Stub trackers show a request this many cycles after they take it
  localparam int TRK_SHOW = 3;

  typedef struct {
    bit valid;
    bit rw;
    int dev;
  } model_entry_t;

  typedef struct {
    int state;
    int host;
    int index;
    bit rw;
  } model_owner_t;

  // A shared extent as the register map describes it
  typedef struct {
    bit [NUM_HOSTS-1:0] member;
    bit [NUM_HOSTS-1:0] leaving;
    bit [NUM_HOSTS-1:0] rw;
    int index[NUM_HOSTS];
  } model_shared_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NUM_HOSTS-1:0] req_valid = '0;
  ing_req_t [NUM_HOSTS-1:0] req = '0;
  logic [NUM_HOSTS-1:0] req_ready;
  logic [NUM_HOSTS-1:0] trk_valid;
  trk_req_t [NUM_HOSTS-1:0] trk_req;
  logic [NUM_HOSTS-1:0] trk_ready = '0;
  logic [NUM_HOSTS-1:0] drain_done = '0;
  logic cmd_valid = 1'b0;
  ext_cmd_t cmd = '0;
  logic cmd_done;
  logic [1:0] cmd_result;
  ext_idx_t state_sel = '0;
  owner_t state;
  logic init_done;
  logic zero_valid;
  ext_idx_t zero_ext;
  logic zero_ready = 1'b0;
  logic zero_done_valid = 1'b0;
  ext_idx_t zero_done_ext = '0;
  ext_idx_t own_ext = '0;
  owner_t own;
  logic [NUM_HOSTS-1:0] err_valid;
  err_rec_t [NUM_HOSTS-1:0] err;
  logic sram_sec;
  logic coh_lost = 1'b0;
  shx_entry_t [SHX_ENTRIES-1:0] shx;
  logic [6:0] shx_used;
  logic coh_clearing = 1'b0;
  logic coh_clear;
  logic [NUM_HOSTS-1:0] fail_stop = '0;
  logic sweep_valid;
  logic [HOST_W-1:0] sweep_host;
  logic sweep_leave;
  shx_idx_t sweep_shx;
  logic sweep_ready = 1'b0;
  logic sweep_done = 1'b0;
  logic [NUM_HOSTS-1:0] sweep_busy;
  logic leave_query_valid;
  logic [HOST_W-1:0] leave_query_host;
  shx_idx_t leave_query_shx;
  logic leave_busy = 1'b0;
  logic leave_snooped = 1'b1;
  logic [NUM_HOSTS-1:0] port_enable = '1;

  // A sweep as the filter sees it, and a tracker of a LEAVING host
  typedef struct {
    int host;
    bit leave;
    int shx;
  } model_sweep_t;

  typedef struct {
    int host;
    int shx;
    int shown;
    int retired;
  } model_tracker_t;

  // Reference model
  model_entry_t table_model[NUM_HOSTS][EXT_NUM];
  model_owner_t owner_model[EXT_NUM];
  model_shared_t shared_model[int];
  int shx_entry_of[int];
  bit coh_ops = 1'b0;
  trk_req_t expect_q[NUM_HOSTS][$];
  err_rec_t record_q[NUM_HOSTS][$];
  trk_req_t seen_q[NUM_HOSTS][$];
  int drain_q[NUM_HOSTS][$];
  bit exact_check = 1'b1;
  bit trk_backpressure = 1'b1;
  bit abort = 1'b0;
  int accept_cycle_q[NUM_HOSTS][$];
  int latency_max = 0;
  int accepted_count[NUM_HOSTS];
  int first_accept[NUM_HOSTS];
  int last_accept[NUM_HOSTS];
  int hold_drain = 0;
  int errors = 0;
  int sec_count = 0;
  int checked_ok = 0;
  int checked_error = 0;
  int checked_marker = 0;
  int cycle = 0;
  string test_name;

  // Leaves, sweeps and the stubs of the filter and the trackers. A leave steps through
  // 1 drain, 2 sweep and 3 end, and 0 is none.
  int leave_step[NUM_HOSTS];
  int leave_entered[NUM_HOSTS];
  int leave_dev[NUM_HOSTS];
  bit leave_marked[NUM_HOSTS];
  int snoop_hold_until[NUM_HOSTS];
  int snoop_hold_max = 80;
  int sweep_hold_min = 2;
  int sweep_hold_max = 60;
  int tracker_life_max = 40;
  model_sweep_t sweep_expect_q[$];
  model_sweep_t sweep_running;
  bit sweep_is_running = 1'b0;
  int sweeps_done = 0;
  int leaves_ended = 0;
  model_tracker_t tracker_q[$];
  bit end_block = 1'b0;
  bit hold_busy = 1'b0;
  logic busy_d1 = 1'b0;
  logic snooped_d1 = 1'b1;
  logic [NUM_HOSTS-1:0] fail_prev = '0;
  int clears = 0;
  int swept_wbs = 0;

  jpm_dec #(
      .EXTENT_LOG2(EXTENT_LOG2),
      .DEVICE_LOG2(DEVICE_LOG2)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_req_valid      (req_valid),
      .i_req            (req),
      .o_req_ready      (req_ready),
      .o_trk_valid      (trk_valid),
      .o_trk_req        (trk_req),
      .i_trk_ready      (trk_ready),
      .i_drain_done     (drain_done),
      .i_cmd_valid      (cmd_valid),
      .i_cmd            (cmd),
      .o_cmd_done       (cmd_done),
      .o_cmd_result     (cmd_result),
      .i_state_sel      (state_sel),
      .o_state          (state),
      .o_init_done      (init_done),
      .o_zero_valid     (zero_valid),
      .o_zero_ext       (zero_ext),
      .i_zero_ready     (zero_ready),
      .i_zero_done_valid(zero_done_valid),
      .i_zero_done_ext  (zero_done_ext),
      .i_own_ext        (own_ext),
      .o_own            (own),
      .o_err_valid      (err_valid),
      .o_err            (err),
      .o_sram_sec       (sram_sec),
      .i_coh_lost       (coh_lost),
      .i_coh_clearing   (coh_clearing),
      .o_coh_clear      (coh_clear),
      .o_shx            (shx),
      .o_shx_used       (shx_used),
      .i_port_enable    (port_enable),
      .i_fail_stop      (fail_stop),
      .o_sweep_valid    (sweep_valid),
      .o_sweep_host     (sweep_host),
      .o_sweep_leave    (sweep_leave),
      .o_sweep_shx      (sweep_shx),
      .i_sweep_ready    (sweep_ready),
      .i_sweep_done     (sweep_done),
      .o_sweep_busy     (sweep_busy),
      .o_leave_query_valid(leave_query_valid),
      .o_leave_query_host(leave_query_host),
      .o_leave_query_shx(leave_query_shx),
      .i_leave_busy     (leave_busy),
      .i_leave_snooped  (leave_snooped)
  );

  always #1 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Count cycles and stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      finish_test();
    end
  end

  // RD_OWN and WB reach a private extent as RD_REQ and WR_FULL
  function automatic req_op_e private_op(req_op_e op);
    if (op == REQ_RD_OWN) return REQ_RD;
    if (op == REQ_WB) return REQ_WR_FULL;
    return op;
  endfunction

  // Whether the host is a member of a shared extent at this index, and of which
  function automatic int member_dev(int host, longint index);
    foreach (shared_model[dev]) begin
      if (shared_model[dev].member[host] && shared_model[dev].index[host] == index) return dev;
    end
    return -1;
  endfunction

  // Whether the WBs of a leaving host are refused. The specification leaves the cycle open
  // once the leave is at its end and no snoop of the host is left, so the unit's own mark
  // is taken here, as it stands after this edge, and checked against those bounds below.
  function automatic bit leave_swept(int host);
    return u_dut.leave_settled_nxt[host];
  endfunction

  // Expected translation of one request against the model. A member's entry with a
  // double-bit error is rebuilt, so the caller passes rebuilt to add code 5 ahead.
  function automatic void expect_request(int host, ing_req_t request, bit rebuilt = 1'b0);
    trk_req_t expected;
    err_rec_t record;
    model_entry_t entry;
    longint index;
    dec_err_e code;
    int shared_dev;
    bit member;
    index = longint'(request.addr) >> LINE_OFF_W;
    code  = DE_NONE;
    member = 1'b0;
    if (index >= EXT_NUM) begin
      code = DE_RANGE;
    end else begin
      entry = table_model[host][index];
      shared_dev = member_dev(host, index);
      member = shared_dev >= 0 && entry.valid && entry.dev == shared_dev;
      if (!entry.valid) code = DE_UNMAPPED;
      else if (entry.dev >= DEV_EXTENTS) code = DE_RANGE;
      else if (member) begin
        if (shared_model[shared_dev].leaving[host] && request.op != REQ_WB) code = DE_LEAVING;
        else if (request.op != REQ_RD && !shared_model[shared_dev].rw[host]) code = DE_READONLY;
        else if (shared_model[shared_dev].leaving[host] && leave_swept(host)) begin
          code = DE_OWNER;
          swept_wbs++;
        end
      end else if (private_op(request.op) != REQ_RD && !entry.rw) code = DE_READONLY;
      else if (owner_model[entry.dev].state != XS_OWNED || owner_model[entry.dev].host != host ||
               owner_model[entry.dev].index != index)
        code = DE_OWNER;
    end
    expected = '0;
    expected.op = private_op(request.op);
    expected.tag = request.tag;
    expected.wdb_slot = request.wdb_slot;
    expected.err = code;
    if (code == DE_NONE) begin
      expected.dline = (dline_t'(entry.dev) << LINE_OFF_W) | dline_t'(request.addr[LINE_OFF_W-1:0]);
      if (member) begin
        expected.shared = 1'b1;
        expected.shx = shx_idx_t'(shx_entry_of[entry.dev]);
        expected.op = request.op;
      end
    end
    expect_q[host].push_back(expected);
    if (rebuilt) record_q[host].push_back('{code: ER_TABLE_ECC, tag: request.tag, addr: request.addr});
    if (code != DE_NONE) begin
      record.code = code == DE_LEAVING ? 5'(ER_LEAVING) : 5'(code);
      record.tag  = request.tag;
      record.addr = request.addr;
      record_q[host].push_back(record);
    end
  endfunction

  // Compare what leaves toward the trackers
  always @(posedge clk) begin
    if (rst_n) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (trk_valid[host] && trk_ready[host]) begin
          if (!trk_req[host].drain && accept_cycle_q[host].size() != 0) begin
            int latency;
            latency = cycle - accept_cycle_q[host].pop_front();
            if (latency > latency_max) latency_max = latency;
          end
          if (trk_req[host].drain) begin
            drain_q[host].push_back(int'(trk_req[host].dline[EXT_IDX_W-1:0]));
            if (leave_step[host] == 1) leave_marked[host] = 1'b1;
          end
          // A request of a LEAVING host after its marker holds a tracker for a while
          if (!trk_req[host].drain && trk_req[host].shared && leave_marked[host]) begin
            tracker_q.push_back('{host, int'(trk_req[host].shx), cycle + TRK_SHOW,
                                  cycle + TRK_SHOW + $urandom_range(0, tracker_life_max)});
          end
          if (exact_check) begin
            if (expect_q[host].size() == 0) begin
              fail($sformatf("host %0d: unexpected output %p", host, trk_req[host]));
            end else begin
              trk_req_t expected;
              expected = expect_q[host].pop_front();
              if (trk_req[host] !== expected) begin
                fail($sformatf("host %0d: got %p expected %p", host, trk_req[host], expected));
              end
              if (expected.drain) checked_marker++;
              else if (expected.err == DE_NONE) checked_ok++;
              else checked_error++;
            end
          end else begin
            seen_q[host].push_back(trk_req[host]);
          end
        end
        if (err_valid[host] && exact_check) begin
          if (record_q[host].size() == 0) begin
            fail($sformatf("host %0d: unexpected record %p", host, err[host]));
          end else begin
            err_rec_t record;
            record = record_q[host].pop_front();
            if (err[host] !== record) begin
              fail($sformatf("host %0d: record %p expected %p", host, err[host], record));
            end
          end
        end
      end
      if (sram_sec) sec_count++;
    end
  end

  // Tracker side: random ready, drain completions in marker order
  always @(negedge clk) begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      trk_ready[host] <= !trk_backpressure || ($urandom_range(0, 9) < 7);
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_drain
    initial begin
      forever begin
        @(negedge clk);
        if (drain_q[h].size() != 0 && hold_drain == 0) begin
          int extent;
          repeat ($urandom_range(5, 30)) @(negedge clk);
          while (hold_drain != 0) @(negedge clk);
          extent = drain_q[h].pop_front();
          drain_done[h] <= 1'b1;
          @(negedge clk);
          drain_done[h] <= 1'b0;
        end
      end
    end

    // The drain ends at the pulse, so the owner becomes ZEROING there. A leave's drain
    // starts its sweep instead, or goes straight to its end while coherence is lost.
    always @(posedge clk) begin
      if (rst_n && drain_done[h] && leave_step[h] != 1) begin
        for (int extent = 0; extent < EXT_NUM; extent++) begin
          if (owner_model[extent].state == XS_DRAINING && owner_model[extent].host == h) begin
            owner_model[extent] = '{XS_ZEROING, 0, 0, 0};
          end
        end
      end
    end
  end

  // Scrub side: take one extent at a time and finish its zero-fill later
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && zero_valid) begin
        int extent;
        repeat ($urandom_range(0, 3)) @(negedge clk);
        zero_ready <= 1'b1;
        @(posedge clk);
        extent = int'(zero_ext);
        if (owner_model[extent].state != XS_ZEROING) begin
          fail($sformatf(
               "extent %0d handed to zero-fill in state %0d", extent, owner_model[extent].state));
        end
        @(negedge clk);
        zero_ready <= 1'b0;
        repeat ($urandom_range(5, 40)) @(negedge clk);
        zero_done_valid <= 1'b1;
        zero_done_ext   <= ext_idx_t'(extent);
        @(posedge clk);
        owner_model[extent] = '{XS_CLEAN, 0, 0, 0};
        @(negedge clk);
        zero_done_valid <= 1'b0;
      end
    end
  end

  // Filter side: take each sweep after a while and report it done later
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && sweep_valid) begin
        bit taken;
        repeat ($urandom_range(0, 4)) @(negedge clk);
        sweep_ready <= 1'b1;
        @(posedge clk);
        taken = sweep_valid;
        @(negedge clk);
        sweep_ready <= 1'b0;
        if (taken) begin
          repeat ($urandom_range(sweep_hold_min, sweep_hold_max)) @(negedge clk);
          sweep_done <= 1'b1;
          @(negedge clk);
          sweep_done <= 1'b0;
        end
      end
    end
  end

  // Check sweeps against the model: order, fields and the hosts shown busy
  always @(posedge clk) begin
    if (rst_n) begin
      bit [NUM_HOSTS-1:0] expect_busy;
      logic [NUM_HOSTS-1:0] fail_new;
      bit [NUM_HOSTS-1:0] member;
      member = '0;
      foreach (shared_model[dev]) member |= shared_model[dev].member;
      fail_new = fail_stop & ~fail_prev;
      expect_busy = '0;
      foreach (sweep_expect_q[i]) expect_busy[sweep_expect_q[i].host] = 1'b1;
      if (sweep_is_running) expect_busy[sweep_running.host] = 1'b1;
      if (!coh_lost) expect_busy |= fail_new & member;
      if (sweep_busy !== expect_busy) begin
        fail($sformatf("sweep busy %b expected %b", sweep_busy, expect_busy));
      end
      if (sweep_valid && sweep_is_running) fail("a sweep offered while another runs");
      if (sweep_valid && coh_lost) fail("a sweep offered while coherence is lost");
      if (sweep_done) begin
        if (!sweep_is_running) begin
          fail("sweep done with none running");
        end else begin
          sweeps_done++;
          if (sweep_running.leave) begin
            leave_step[sweep_running.host] = 3;
            leave_entered[sweep_running.host] = cycle;
            snoop_hold_until[sweep_running.host] = cycle + $urandom_range(0, snoop_hold_max);
          end
        end
        sweep_is_running = 1'b0;
      end
      if (sweep_valid && sweep_ready) begin
        if (sweep_expect_q.size() == 0) begin
          fail($sformatf("unexpected sweep host %0d leave %0d entry %0d", sweep_host, sweep_leave,
                         sweep_shx));
        end else begin
          sweep_running = sweep_expect_q.pop_front();
          sweep_is_running = 1'b1;
          if (int'(sweep_host) != sweep_running.host || sweep_leave != sweep_running.leave ||
              (sweep_leave && int'(sweep_shx) != sweep_running.shx)) begin
            fail($sformatf("sweep host %0d leave %0d entry %0d expected %p", sweep_host,
                           sweep_leave, sweep_shx, sweep_running));
          end
        end
      end
      // Losing coherence drops every waiting sweep, and a leave whose sweep was dropped
      // goes on to its end
      if (coh_lost) begin
        foreach (sweep_expect_q[i]) begin
          if (sweep_expect_q[i].leave) begin
            leave_step[sweep_expect_q[i].host] = 3;
            leave_entered[sweep_expect_q[i].host] = cycle;
            snoop_hold_until[sweep_expect_q[i].host] = cycle + $urandom_range(0, snoop_hold_max);
          end
        end
        sweep_expect_q.delete();
      end
      // A leave's drain starts its sweep, or its end while coherence is lost. Leaves come
      // first among the sweeps started in one cycle.
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (drain_done[host] && leave_step[host] == 1) begin
          if (coh_lost) begin
            leave_step[host] = 3;
            leave_entered[host] = cycle;
            snoop_hold_until[host] = cycle + $urandom_range(0, snoop_hold_max);
          end else begin
            leave_step[host] = 2;
            sweep_expect_q.push_back('{host, 1'b1, shx_entry_of[leave_dev[host]]});
          end
        end
      end
      // A member's port fail-stop starts a sweep of every shared extent
      for (int host = 0; host < NUM_HOSTS; host++) begin
        bit waiting;
        waiting = 1'b0;
        foreach (sweep_expect_q[i]) waiting |= sweep_expect_q[i].host == host && !sweep_expect_q[i].leave;
        waiting |= sweep_is_running && sweep_running.host == host && !sweep_running.leave;
        if (fail_new[host] && member[host] && !waiting && !coh_lost)
          sweep_expect_q.push_back('{host, 1'b0, 0});
      end
      fail_prev = fail_stop;
    end else begin
      fail_prev = '0;
    end
  end

  // Tracker side of the leave query: busy while a tracker of the host on the extent has
  // not retired or a snoop of the host is held, answered two cycles behind the query
  always @(posedge clk) begin
    logic busy_now;
    logic snooped_now;
    busy_now = 1'b0;
    snooped_now = 1'b0;
    if (leave_query_valid) begin
      int host;
      host = int'(leave_query_host);
      if (leave_step[host] != 3) fail($sformatf("leave query of host %0d in step %0d", host,
                                                leave_step[host]));
      else if (int'(leave_query_shx) != shx_entry_of[leave_dev[host]])
        fail($sformatf("leave query of host %0d names entry %0d", host, leave_query_shx));
      foreach (tracker_q[i]) begin
        if (tracker_q[i].host == host && tracker_q[i].shx == int'(leave_query_shx) &&
            tracker_q[i].shown <= cycle && tracker_q[i].retired >= cycle)
          busy_now = 1'b1;
      end
      if (snoop_hold_until[host] >= cycle || hold_busy || end_block) busy_now = 1'b1;
      snooped_now = snoop_hold_until[host] >= cycle;
    end
    busy_d1 <= busy_now;
    leave_busy <= busy_d1;
    snooped_d1 <= snooped_now;
    leave_snooped <= snooped_d1;
  end

  // A leave's WBs are refused only at its end with no snoop of the host left, and no later
  // than 200 cycles after that, which covers the query passing among four leaving hosts
  always @(posedge clk) begin
    if (rst_n) begin
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (u_dut.leave_settled_nxt[host] && !u_dut.leave_settled_r[host]) begin
          if (leave_step[host] != 3 && !(leave_step[host] == 2 && sweep_done))
            fail($sformatf("host %0d: WBs refused in leave step %0d", host, leave_step[host]));
          if (snoop_hold_until[host] >= cycle - 2)
            fail($sformatf("host %0d: WBs refused while a snoop of it is held", host));
        end
        if (leave_step[host] == 3 && !u_dut.leave_settled_r[host] &&
            cycle - snoop_hold_until[host] > 200 && cycle - leave_entered[host] > 200)
          fail($sformatf("host %0d: WBs still taken 200 cycles after its snoops ended", host));
      end
    end
  end

  // Follow each end into the model, after checking that nothing of the host was left
  always @(posedge clk) begin
    if (rst_n && u_dut.end_apply) begin
      int host;
      int dev;
      int index;
      host = int'(u_dut.end_host_r);
      dev = leave_dev[host];
      if (leave_step[host] != 3) fail($sformatf("host %0d left in step %0d", host, leave_step[host]));
      if (snoop_hold_until[host] >= cycle - 2) fail($sformatf("host %0d left with a snoop held", host));
      foreach (tracker_q[i]) begin
        if (tracker_q[i].host == host && tracker_q[i].shx == shx_entry_of[dev] &&
            tracker_q[i].retired >= cycle)
          fail($sformatf("host %0d left with a tracker that retires at %0d", host,
                         tracker_q[i].retired));
      end
      for (int i = tracker_q.size() - 1; i >= 0; i--) begin
        if (tracker_q[i].host == host) tracker_q.delete(i);
      end
      index = shared_model[dev].index[host];
      table_model[host][index].valid = 1'b0;
      shared_model[dev].member[host] = 1'b0;
      shared_model[dev].leaving[host] = 1'b0;
      if (shared_model[dev].member == '0) begin
        shared_model.delete(dev);
        shx_entry_of.delete(dev);
        owner_model[dev] = '{XS_ZEROING, 0, 0, 0};
      end
      leave_step[host] = 0;
      leave_dev[host] = -1;
      leave_marked[host] = 1'b0;
      leaves_ended++;
    end
  end

  // Filter clear: once asked, clear for a while and then drop LOST
  always @(posedge clk) begin
    if (rst_n && coh_clear) begin
      clears++;
      if (!coh_lost) fail("filter clear asked with coherence not lost");
      if (shared_model.num() != 0) fail($sformatf("filter clear with %0d shared extents",
                                                  shared_model.num()));
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && clears != 0 && coh_lost && !coh_clearing) begin
        coh_clearing <= 1'b1;
        repeat (40) @(negedge clk);
        coh_clearing <= 1'b0;
        coh_lost <= 1'b0;
      end
    end
  end

  // Drive one request and wait for it to be taken
  task automatic send(int host, ing_req_t request);
    /*verilator no_inline_task*/
    @(negedge clk);
    req_valid[host] <= 1'b1;
    req[host] <= request;
    forever begin
      @(posedge clk);
      if (req_ready[host]) break;
    end
    if (exact_check) expect_request(host, request);
    @(negedge clk);
    req_valid[host] <= 1'b0;
  endtask

  function automatic ing_req_t make_request(int host, longint line, int tag);
    ing_req_t request;
    int kind;
    request = '0;
    kind = $urandom_range(0, coh_ops ? 4 : 2);
    request.op = kind == 0 ? REQ_RD : (kind == 1 ? REQ_WR_FULL : (kind == 2 ? REQ_WR_PART :
        (kind == 3 ? REQ_RD_OWN : REQ_WB)));
    request.tag = tag_t'(tag);
    request.addr = haddr_t'(line);
    request.wdb_slot = request.op inside {REQ_RD, REQ_RD_OWN} ? '0 :
        wdb_idx_t'($urandom_range(0, WDB_SLOTS - 1));
    return request;
  endfunction

  // Random requests of one host over a set of table indices, back to back where ready
  task automatic stream(int host, int count, int indices[$], bit gaps);
    for (int number = 0; number < count; number++) begin
      longint line;
      int pick;
      ing_req_t request;
      pick = indices[$urandom_range(0, indices.size()-1)];
      line = (longint'(pick) << LINE_OFF_W) | $urandom_range(0, (1 << LINE_OFF_W) - 1);
      request = make_request(host, line, number);
      if (abort) break;
      @(negedge clk);
      req_valid[host] <= 1'b1;
      req[host] <= request;
      forever begin
        @(posedge clk);
        if (req_ready[host] || abort) break;
      end
      if (exact_check && !abort) expect_request(host, request);
      if (!abort) begin
        if (accepted_count[host] == 0) first_accept[host] = cycle;
        last_accept[host] = cycle;
        accepted_count[host]++;
        accept_cycle_q[host].push_back(cycle);
      end
      if (gaps && $urandom_range(0, 3) == 0) begin
        @(negedge clk);
        req_valid[host] <= 1'b0;
        repeat ($urandom_range(0, 3)) @(negedge clk);
      end
    end
    @(negedge clk);
    req_valid[host] <= 1'b0;
  endtask

  task automatic wait_quiet();
    int idle;
    idle = 0;
    while (idle < 60) begin
      @(negedge clk);
      idle++;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (expect_q[host].size() != 0 || drain_q[host].size() != 0 || trk_valid[host]) idle = 0;
      end
      if (zero_valid || zero_ready || zero_done_valid) idle = 0;
      if (sweep_valid || sweep_is_running || sweep_expect_q.size() != 0) idle = 0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (leave_step[host] != 0) idle = 0;
      end
    end
  endtask

  // Model outcome of a command
  function automatic int predict(ext_cmd_op_e op, int host, int index, int dev, bit shared = 1'b0);
    model_owner_t owner;
    bit entry_free;
    owner = owner_model[dev];
    entry_free = !table_model[host][index].valid;
    case (op)
      XC_ZERO: return owner.state == XS_DIRTY ? XR_OK : XR_REFUSED;
      XC_MAP: begin
        if (!shared) return owner.state == XS_CLEAN && entry_free ? XR_OK : XR_REFUSED;
        if (coh_lost || coh_clearing || !entry_free || !port_enable[host]) return XR_REFUSED;
        if (owner.state == XS_CLEAN && shared_model.num() < SHX_ENTRIES) return XR_OK;
        if (owner.state == XS_SHARED && !shared_model[dev].member[host]) return XR_OK;
        return XR_REFUSED;
      end
      XC_UNMAP: begin
        if (owner.state == XS_SHARED) begin
          return shared_model[dev].member[host] && shared_model[dev].index[host] == index &&
              !shared_model[dev].leaving[host] ? XR_OK : XR_REFUSED;
        end
        return owner.state == XS_OWNED && owner.host == host && owner.index == index ?
            XR_OK : XR_REFUSED;
      end
      default: return XR_REFUSED;
    endcase
  endfunction

  function automatic void apply_model(ext_cmd_op_e op, int host, int index, int dev, bit rw,
                                      bit shared = 1'b0);
    /*verilator no_inline_task*/
    case (op)
      XC_ZERO: owner_model[dev] = '{XS_ZEROING, 0, 0, 0};
      XC_MAP: begin
        if (shared) begin
          if (owner_model[dev].state == XS_CLEAN) begin
            model_shared_t fresh;
            fresh.member = '0;
            fresh.leaving = '0;
            fresh.rw = '0;
            foreach (fresh.index[member_host]) fresh.index[member_host] = 0;
            shared_model[dev] = fresh;
            owner_model[dev] = '{XS_SHARED, 0, -1, 0};
          end
          shared_model[dev].member[host] = 1'b1;
          shared_model[dev].rw[host] = rw;
          shared_model[dev].index[host] = index;
        end else begin
          owner_model[dev] = '{XS_OWNED, host, index, rw};
        end
        table_model[host][index] = '{1'b1, rw, dev};
      end
      XC_UNMAP: begin
        if (owner_model[dev].state == XS_SHARED) begin
          shared_model[dev].leaving[host] = 1'b1;
          leave_step[host] = 1;
          leave_dev[host] = dev;
        end else begin
          owner_model[dev].state = XS_DRAINING;
          if (table_model[host][index].dev == dev) table_model[host][index].valid = 1'b0;
        end
        if (exact_check) begin
          trk_req_t marker;
          marker = '0;
          marker.drain = 1'b1;
          marker.dline = dline_t'(dev);
          expect_q[host].push_back(marker);
        end
      end
      default: ;
    endcase
  endfunction

  // Compare the shared-extent table with the model. The register map leaves the choice
  // of entry open, so an extent's entry is learned at its first MAP and must not move.
  function automatic void check_shx();
    int found;
    int used;
    used = 0;
    for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
      if (shx[entry].valid) begin
        used++;
        if (!shared_model.exists(int'(shx[entry].dev))) begin
          fail($sformatf("entry %0d holds extent %0d, which is not shared", entry, shx[entry].dev));
        end
      end
    end
    if (used != shared_model.num()) begin
      fail($sformatf("%0d entries in use, %0d shared extents", used, shared_model.num()));
    end
    foreach (shared_model[dev]) begin
      found = -1;
      for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
        if (shx[entry].valid && int'(shx[entry].dev) == dev) begin
          if (found >= 0) fail($sformatf("extent %0d in two entries", dev));
          found = entry;
        end
      end
      if (found < 0) begin
        fail($sformatf("shared extent %0d has no entry", dev));
        continue;
      end
      if (shx_entry_of.exists(dev) && shx_entry_of[dev] != found) begin
        fail($sformatf("extent %0d moved from entry %0d to %0d", dev, shx_entry_of[dev], found));
      end
      shx_entry_of[dev] = found;
      owner_model[dev].index = found;
      if (shx[found].member != shared_model[dev].member ||
          shx[found].leaving != shared_model[dev].leaving) begin
        fail($sformatf("extent %0d members %b leaving %b expected %b %b", dev, shx[found].member,
                       shx[found].leaving, shared_model[dev].member, shared_model[dev].leaving));
      end
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (shared_model[dev].member[host] &&
            (shx[found].rw[host] != shared_model[dev].rw[host] ||
             int'(shx[found].index[host]) != shared_model[dev].index[host])) begin
          fail($sformatf("extent %0d host %0d rights or index differ", dev, host));
        end
      end
    end
  endfunction

  // Issue a command through the handshake and check its result
  task automatic command(ext_cmd_op_e op, int host, int index, int dev, bit rw, output int result,
                         input bit shared = 1'b0);
    /*verilator no_inline_task*/
    int expected;
    int state_before;
    // Keep leaves from ending under a MAP or ZERO, whose outcome they could change. An
    // UNMAP may wait for a leave of its host to end, and no end changes its outcome.
    if (op != XC_UNMAP) begin
      @(negedge clk);
      end_block = 1'b1;
      repeat (4) @(negedge clk);
      while (u_dut.end_state_r != 0) @(negedge clk);
    end
    expected = predict(op, host, index, dev, shared);
    state_before = owner_model[dev].state;
    // ZERO hands the extent over before it reports done
    if (op == XC_ZERO && expected == XR_OK) apply_model(op, host, index, dev, rw);
    @(negedge clk);
    cmd_valid <= 1'b1;
    cmd.op <= op;
    cmd.host <= HOST_W'(host);
    cmd.index <= ext_idx_t'(index);
    cmd.dev <= ext_idx_t'(dev);
    cmd.rw <= rw;
    cmd.shared <= shared;
    forever begin
      @(posedge clk);
      if (cmd_done) break;
    end
    result = int'(cmd_result);
    // A zero-fill that ends during the command may or may not be seen by it
    if (result != expected && !(state_before == XS_ZEROING && op == XC_MAP)) begin
      fail($sformatf(
           "command %s host %0d index %0d dev %0d: result %0d expected %0d",
           op.name(),
           host,
           index,
           dev,
           result,
           expected
           ));
    end
    if (result == XR_OK && op != XC_ZERO) apply_model(op, host, index, dev, rw, shared);
    @(negedge clk);
    cmd_valid <= 1'b0;
    end_block = 1'b0;
    check_shx();
    if (shx_used != 7'(shared_model.num())) fail($sformatf("%0d entries in use reported", shx_used));
  endtask

  task automatic zero_and_wait(int dev);
    int result;
    command(XC_ZERO, 0, 0, dev, 1'b0, result);
    while (owner_model[dev].state != XS_CLEAN) @(negedge clk);
  endtask

  task automatic map(int host, int index, int dev, bit rw);
    int result;
    if (owner_model[dev].state == XS_DIRTY) zero_and_wait(dev);
    command(XC_MAP, host, index, dev, rw, result);
    if (result != XR_OK) fail($sformatf("map of dev %0d refused", dev));
  endtask

  // Compare the register query and the scrub lookup with the model. A SHARED extent
  // names its shared-extent entry in the index.
  task automatic check_owner(int dev);
    /*verilator no_inline_task*/
    owner_t expected;
    expected = '{
        state: owner_model[dev].state[2:0],
        host: owner_model[dev].host[HOST_W-1:0],
        index: ext_idx_t'(owner_model[dev].index),
        rw: owner_model[dev].rw
    };
    @(negedge clk);
    state_sel <= ext_idx_t'(dev);
    own_ext   <= ext_idx_t'(dev);
    repeat (3) @(negedge clk);
    if (owner_model[dev].state == XS_SHARED) begin
      if (state.state !== XS_SHARED || state.index[SHX_IDX_W-1:0] !== shx_idx_t'(shx_entry_of[dev]))
        fail($sformatf("query of %0d: %p expected SHARED in entry %0d", dev, state,
                       shx_entry_of[dev]));
      if (own !== state) fail($sformatf("lookup of %0d: %p, query %p", dev, own, state));
    end else begin
      if (state !== expected) fail($sformatf("query of %0d: %p expected %p", dev, state, expected));
      if (own !== expected) fail($sformatf("lookup of %0d: %p expected %p", dev, own, expected));
    end
  endtask

  // Table words for bit flips
  function automatic logic [WORD_W-1:0] read_word(int host, int index);
    case (host)
      0: return u_dut.g_host[0].u_host.u_table.mem_r[index];
      1: return u_dut.g_host[1].u_host.u_table.mem_r[index];
      2: return u_dut.g_host[2].u_host.u_table.mem_r[index];
      default: return u_dut.g_host[3].u_host.u_table.mem_r[index];
    endcase
  endfunction

  task automatic write_word(int host, int index, logic [WORD_W-1:0] word);
    case (host)
      0: u_dut.g_host[0].u_host.u_table.mem_r[index] = word;
      1: u_dut.g_host[1].u_host.u_table.mem_r[index] = word;
      2: u_dut.g_host[2].u_host.u_table.mem_r[index] = word;
      default: u_dut.g_host[3].u_host.u_table.mem_r[index] = word;
    endcase
  endtask

  function automatic int sweep_index(int host);
    case (host)
      0: return int'(u_dut.g_host[0].u_host.sweep_index_r);
      1: return int'(u_dut.g_host[1].u_host.sweep_index_r);
      2: return int'(u_dut.g_host[2].u_host.sweep_index_r);
      default: return int'(u_dut.g_host[3].u_host.sweep_index_r);
    endcase
  endfunction

  task automatic finish_test();
    $display("checked %0d translations, %0d errors and %0d drain markers", checked_ok,
             checked_error, checked_marker);
    $display("%0d leaves ended, %0d sweeps done, %0d filter clears", leaves_ended, sweeps_done,
             clears);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s with %0d errors", test_name, errors);
      $error("test failed");
    end
    $finish;
  endtask

  // Tests
  task automatic test_init();
    int start;
    int indices[$];
    start = cycle;
    forever begin
      @(posedge clk);
      if (init_done) break;
      if (req_ready != '0) fail("ready before the tables were written");
    end
    $display("MEASURE init_cycles %0d cycles target 2048", cycle - start);
    if (cycle - start < 2048 || cycle - start > 2080) fail("initial invalidation took wrong time");
    $display("lookups on every index of every host");
    for (int index = 0; index < EXT_NUM; index += 7) indices.push_back(index);
    indices.push_back(EXT_NUM - 1);
    indices.push_back(EXT_NUM + 5);
    fork
      stream(0, 400, indices, 1'b1);
      stream(1, 400, indices, 1'b0);
      stream(2, 400, indices, 1'b1);
      stream(3, 400, indices, 1'b0);
    join
    wait_quiet();
  endtask

  task automatic test_errors();
    int indices[$];
    $display("mapping extents of every error kind");
    map(0, 1, 10, 1'b1);
    map(0, 2, 11, 1'b0);
    map(1, 5, DEV_EXTENTS + 6, 1'b1);
    map(2, 7, 12, 1'b1);
    map(3, 9, 13, 1'b0);
    // Copy host 2's entry into other slots, so the owner no longer matches
    write_word(3, 4, read_word(2, 7));
    table_model[3][4] = table_model[2][7];
    write_word(2, 8, read_word(2, 7));
    table_model[2][8] = table_model[2][7];
    indices = '{0, 1, 2, 3, 4, 5, 7, 8, 9, EXT_NUM + 1, 40000};
    $display("random requests with backpressure");
    fork
      stream(0, 500, indices, 1'b1);
      stream(1, 500, indices, 1'b0);
      stream(2, 500, indices, 1'b1);
      stream(3, 500, indices, 1'b0);
    join
    wait_quiet();
  endtask

  task automatic test_commands();
    int result;
    int first_dev;
    $display("refusals");
    command(XC_MAP, 0, 0, 20, 1'b1, result);  // DIRTY
    zero_and_wait(20);
    command(XC_ZERO, 0, 0, 20, 1'b0, result);  // not DIRTY
    map(0, 0, 20, 1'b1);
    zero_and_wait(21);
    command(XC_MAP, 0, 0, 21, 1'b1, result);  // entry valid
    command(XC_MAP, 1, 0, 20, 1'b1, result);  // owned
    command(XC_UNMAP, 1, 0, 20, 1'b0, result);  // wrong host
    command(XC_UNMAP, 0, 1, 20, 1'b0, result);  // wrong index
    command(XC_UNMAP, 0, 0, 21, 1'b0, result);  // CLEAN
    command(XC_NONE, 0, 0, 21, 1'b0, result);
    check_owner(20);
    check_owner(21);
    if (!$value$plusargs("first_dev=%d", first_dev)) first_dev = 16;
    $display("random command sequence on device extents %0d to %0d", first_dev, first_dev + 7);
    for (int number = 0; number < 300; number++) begin
      ext_cmd_op_e op;
      int kind;
      kind = $urandom_range(0, 2);
      op   = kind == 0 ? XC_ZERO : (kind == 1 ? XC_MAP : XC_UNMAP);
      command(op, $urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(first_dev, first_dev + 7),
              1'($urandom_range(0, 1)), result);
      if (number % 50 == 0) $display("  %0d commands", number);
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
    wait_quiet();
    for (int dev = first_dev; dev < first_dev + 8; dev++) check_owner(dev);
    $display("translations after the sequence");
    begin
      int indices[$];
      indices = '{0, 1, 2, 3};
      fork
        stream(0, 200, indices, 1'b1);
        stream(1, 200, indices, 1'b1);
        stream(2, 200, indices, 1'b1);
        stream(3, 200, indices, 1'b1);
      join
    end
    wait_quiet();
  endtask

  // A command lands between two lookups of a host that sends every cycle
  task automatic busy_switch(ext_cmd_op_e op, int index, int dev, dec_err_e old_err,
                             dec_err_e new_err, bit shared = 1'b0);
    int indices  [$];
    int result;
    int phase;
    int accepted;
    int markers;
    indices = '{index};
    exact_check = 1'b0;
    accepted = 0;
    fork
      stream(0, 300, indices, 1'b0);
      begin
        repeat (120) @(negedge clk);
        command(op, 0, index, dev, 1'b1, result, shared);
        if (result != XR_OK) fail("command in a busy stream refused");
      end
    join
    wait_quiet();
    exact_check = 1'b1;
    phase = 0;
    markers = 0;
    while (seen_q[0].size() != 0) begin
      trk_req_t seen;
      seen = seen_q[0].pop_front();
      if (seen.drain) begin
        markers++;
        if (phase != 0 || op != XC_UNMAP || seen.dline != dline_t'(dev)) fail("misplaced marker");
        phase = 1;
      end else begin
        if (seen.tag != tag_t'(accepted)) fail($sformatf("tag %0d out of order", seen.tag));
        accepted++;
        if (phase == 0 && seen.err != old_err) begin
          if (seen.err == new_err && op == XC_MAP) phase = 1;
          else fail($sformatf("request %0d: err %0d before the command", accepted, seen.err));
        end
        if (phase == 1 && seen.err != new_err)
          fail($sformatf("request %0d after the command", accepted));
        if (seen.err == DE_NONE && seen.dline >> LINE_OFF_W != dline_t'(dev)) fail("wrong dline");
        if (seen.shared != (shared && seen.err == DE_NONE)) fail("shared flag wrong");
      end
    end
    if (accepted != 300) fail($sformatf("%0d requests left, 300 sent", accepted));
    if (op == XC_UNMAP && markers != 1) fail("no drain marker");
    if (phase != 1) fail("the command never took effect in the stream");
    // Records are not checked in this phase
    for (int host = 0; host < NUM_HOSTS; host++) record_q[host].delete();
  endtask

  task automatic test_busy();
    $display("UNMAP during a back-to-back stream");
    map(0, 3, 30, 1'b1);
    busy_switch(XC_UNMAP, 3, 30, DE_NONE, DE_UNMAPPED);
    while (owner_model[30].state != XS_CLEAN) @(negedge clk);
    $display("MAP during a back-to-back stream");
    zero_and_wait(31);
    busy_switch(XC_MAP, 4, 31, DE_UNMAPPED, DE_NONE);
    check_owner(30);
    check_owner(31);
  endtask

  task automatic test_drain();
    int result;
    int first_done;
    $display("two UNMAPs of one host, the second waits for the first drain");
    map(0, 1, 40, 1'b1);
    map(0, 2, 41, 1'b0);
    map(1, 1, 42, 1'b1);
    hold_drain = 1;
    command(XC_UNMAP, 0, 1, 40, 1'b0, result);
    check_owner(40);
    fork
      begin
        command(XC_UNMAP, 0, 2, 41, 1'b0, result);
        if (first_done == 0) fail("second UNMAP finished before the first drain");
      end
      begin
        repeat (300) @(negedge clk);
        if (owner_model[41].state != XS_OWNED) fail("second UNMAP applied early");
        first_done = 1;
        hold_drain = 0;
      end
    join
    wait_quiet();
    check_owner(40);
    check_owner(41);
    $display("UNMAP of another host meanwhile");
    command(XC_UNMAP, 1, 1, 42, 1'b0, result);
    wait_quiet();
    check_owner(42);
  endtask

  task automatic test_ecc();
    logic [WORD_W-1:0] word;
    int indices[$];
    int sec_before;
    int index;
    int flip_a;
    int flip_b;
    map(0, 5, 50, 1'b1);
    map(1, 6, 51, 1'b1);
    map(2, 7, 52, 1'b1);
    indices = '{5};
    $display("single-bit flip on a looked-up entry");
    word = read_word(0, 5);
    sec_before = sec_count;
    flip_a = $urandom_range(0, WORD_W - 1);
    write_word(0, 5, word ^ (WORD_W'(1) << flip_a));
    stream(0, 4, indices, 1'b0);
    wait_quiet();
    if (sec_count == sec_before) fail("corrected error not counted");
    if (read_word(0, 5) !== word) fail("corrected entry not written back");
    $display("double-bit flip on a looked-up entry");
    flip_b = (flip_a + 1 + $urandom_range(0, WORD_W - 2)) % WORD_W;
    write_word(0, 5, word ^ (WORD_W'(1) << flip_a) ^ (WORD_W'(1) << flip_b));
    begin
      ing_req_t request;
      request = make_request(0, (5 << LINE_OFF_W) | 3, 1);
      // The model sees the entry as unreadable
      expect_q[0].push_back('{drain: 1'b0, shared: 1'b0, shx: '0, op: request.op, tag: request.tag, dline: '0,
                            wdb_slot: request.wdb_slot, err: DE_TABLE_ECC});
      record_q[0].push_back('{code: ER_TABLE_ECC, tag: request.tag, addr: request.addr});
      exact_check = 1'b1;
      @(negedge clk);
      req_valid[0] <= 1'b1;
      req[0] <= request;
      forever begin
        @(posedge clk);
        if (req_ready[0]) break;
      end
      @(negedge clk);
      req_valid[0] <= 1'b0;
    end
    wait_quiet();
    table_model[0][5].valid = 1'b0;
    if (read_word(0, 5) !== '0) fail("entry with a double-bit error not written invalid");
    stream(0, 4, indices, 1'b0);
    wait_quiet();
    $display("single-bit flip found by the background sweep");
    index = (sweep_index(1) + 3) % EXT_NUM;
    word = read_word(1, index);
    sec_before = sec_count;
    write_word(1, index, word ^ (WORD_W'(1) << $urandom_range(0, WORD_W - 1)));
    repeat (64 * 8) @(negedge clk);
    if (read_word(1, index) !== word) fail("sweep did not repair the entry");
    if (sec_count == sec_before) fail("sweep correction not counted");
    $display("double-bit flip found by the background sweep");
    index = (sweep_index(2) + 3) % EXT_NUM;
    if (index == 7) index = 11;
    word = read_word(2, index);
    write_word(2, index, word ^ 19'h00011);
    record_q[2].push_back('{code: ER_TABLE_ECC, tag: '0, addr: haddr_t'(index) << LINE_OFF_W});
    repeat (64 * 8) @(negedge clk);
    if (read_word(2, index) !== '0) fail("sweep did not invalidate the entry");
    if (record_q[2].size() != 0) fail("no record for the sweep's double-bit error");
    $display("sweep under a busy stream");
    trk_backpressure = 1'b0;
    index = (sweep_index(2) + 1) % EXT_NUM;
    if (index == 7) index = 8;
    word = read_word(2, index);
    write_word(2, index, word ^ 19'h00100);
    indices = '{7};
    stream(2, 2600, indices, 1'b0);
    // Check before the stream's end leaves the table a free cycle
    if (read_word(2, index) !== word) fail("sweep starved by a busy stream");
    wait_quiet();
  endtask

  // Reset in mid-traffic, then a request in the first cycle the block takes one
  task automatic test_reset();
    int indices[$];
    map(0, 1, 60, 1'b1);
    map(1, 2, 61, 1'b0);
    indices = '{1, 2, 3};
    exact_check = 1'b0;
    fork
      stream(0, 1000, indices, 1'b0);
      stream(1, 1000, indices, 1'b1);
      stream(2, 1000, indices, 1'b0);
      begin
        repeat (150) @(negedge clk);
        $display("reset in mid-traffic");
        rst_n = 1'b0;
        abort = 1'b1;
        repeat (6) begin
          @(posedge clk);
          if (trk_valid != '0 || req_ready != '0 || cmd_done || zero_valid)
            fail("handshake active in reset");
        end
      end
    join
    @(negedge clk);
    req_valid = '0;
    abort = 1'b0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      expect_q[host].delete();
      record_q[host].delete();
      seen_q[host].delete();
      drain_q[host].delete();
      for (int index = 0; index < EXT_NUM; index++) table_model[host][index] = '{1'b0, 1'b0, 0};
    end
    for (int extent = 0; extent < EXT_NUM; extent++) owner_model[extent] = '{XS_DIRTY, 0, 0, 0};
    exact_check = 1'b1;
    begin
      ing_req_t request;
      request = make_request(0, (1 << LINE_OFF_W) | 5, 9);
      req_valid[0] = 1'b1;
      req[0] = request;
      @(negedge clk);
      rst_n = 1'b1;
      @(posedge clk);
      if (trk_valid != '0 || req_ready != '0) fail("outputs active in the cycle reset rises");
      forever begin
        @(posedge clk);
        if (init_done) break;
        if (req_ready[0]) fail("request taken before the tables were written");
      end
      if (!req_ready[0]) fail("request not taken in the first cycle after initialization");
      expect_request(0, request);
      @(negedge clk);
      req_valid[0] = 1'b0;
    end
    wait_quiet();
    check_owner(60);
    check_owner(61);
    $display("translation after the reset");
    map(0, 1, 60, 1'b1);
    stream(0, 100, indices, 1'b1);
    wait_quiet();
  endtask

  // Random commands while every host sends, each request checked against the mapping
  // in force when it was taken
  task automatic test_mixed();
    int indices[$];
    bit done;
    indices = '{0, 1, 2, 3, 4};
    done = 1'b0;
    fork
      begin
        for (int number = 0; number < 200; number++) begin
          ext_cmd_op_e op;
          int kind;
          int result;
          int host;
          int index;
          int dev;
          kind = $urandom_range(0, 2);
          op = kind == 0 ? XC_ZERO : (kind == 1 ? XC_MAP : XC_UNMAP);
          host = $urandom_range(0, 3);
          index = $urandom_range(0, 3);
          dev = $urandom_range(80, 87);
          // Aim most UNMAPs at a real owner
          if (op == XC_UNMAP && owner_model[dev].state == XS_OWNED && $urandom_range(
                  0, 3
              ) != 0) begin
            host  = owner_model[dev].host;
            index = owner_model[dev].index;
          end
          command(op, host, index, dev, 1'($urandom_range(0, 1)), result);
          if (number % 50 == 0) $display("  %0d commands under traffic", number);
          repeat ($urandom_range(0, 10)) @(negedge clk);
        end
        done = 1'b1;
      end
      begin
        while (!done) stream(0, 50, indices, 1'b1);
      end
      begin
        while (!done) stream(1, 50, indices, 1'b0);
      end
      begin
        while (!done) stream(2, 50, indices, 1'b1);
      end
      begin
        while (!done) stream(3, 50, indices, 1'b0);
      end
    join
    wait_quiet();
  endtask

  // One request per cycle on every host, and the pipeline latency
  task automatic test_rate();
    int  indices[$];
    real rate;
    for (int host = 0; host < NUM_HOSTS; host++) map(host, host + 1, 70 + host, 1'b1);
    wait_quiet();
    trk_backpressure = 1'b0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      accepted_count[host] = 0;
      accept_cycle_q[host].delete();
    end
    latency_max = 0;
    fork
      stream(0, 2000, '{1}, 1'b0);
      stream(1, 2000, '{2}, 1'b0);
      stream(2, 2000, '{3}, 1'b0);
      stream(3, 2000, '{4}, 1'b0);
    join
    wait_quiet();
    rate = 1.0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      real host_rate;
      host_rate = real'(accepted_count[host]) / real'(last_accept[host] - first_accept[host] + 1);
      if (host_rate < rate) rate = host_rate;
    end
    $display("MEASURE dec_requests_per_cycle %0.3f per cycle target 1.0", rate);
    $display("MEASURE dec_latency %0d cycles target 3", latency_max);
    if (rate < 0.98) fail("a host cannot send one request per cycle");
    if (latency_max > 3) fail("translation takes more than three cycles");
  endtask

  // Shared extents

  // Mark members LEAVING in the unit and the model without a leave, by writing the table
  // flops, so that translation of LEAVING members can be tested for as long as needed
  task automatic set_leaving(int dev, int host, bit value);
    @(negedge clk);
    u_dut.shx_r[shx_entry_of[dev]].leaving[host] = value;
    shared_model[dev].leaving[host] = value;
    @(negedge clk);
    check_shx();
  endtask

  task automatic map_shared(int host, int index, int dev, bit rw);
    int result;
    if (owner_model[dev].state == XS_DIRTY) zero_and_wait(dev);
    command(XC_MAP, host, index, dev, rw, result, 1'b1);
    if (result != XR_OK) fail($sformatf("shared map of dev %0d by host %0d refused", dev, host));
  endtask

  task automatic test_shared_commands();
    int result;
    $display("MAP with SHARED: new entry, joins and refusals");
    command(XC_MAP, 0, 1, 100, 1'b1, result, 1'b1);  // DIRTY
    zero_and_wait(100);
    map_shared(0, 1, 100, 1'b1);
    check_owner(100);
    map_shared(1, 7, 100, 1'b0);
    map_shared(3, 1, 100, 1'b1);
    command(XC_MAP, 0, 2, 100, 1'b1, result, 1'b1);  // already a member
    command(XC_MAP, 1, 8, 100, 1'b0, result, 1'b1);  // already a member
    command(XC_MAP, 2, 7, 100, 1'b1, result);  // SHARED, not CLEAN
    command(XC_ZERO, 0, 0, 100, 1'b0, result);  // not DIRTY
    command(XC_UNMAP, 0, 2, 100, 1'b0, result);  // member at another index
    command(XC_UNMAP, 2, 1, 100, 1'b0, result);  // not a member
    zero_and_wait(101);
    command(XC_MAP, 0, 1, 101, 1'b1, result, 1'b1);  // entry valid
    map(2, 3, 102, 1'b1);
    command(XC_MAP, 2, 3, 100, 1'b1, result, 1'b1);  // entry valid
    map_shared(2, 4, 100, 1'b1);
    command(XC_MAP, 3, 9, 102, 1'b1, result, 1'b1);  // OWNED
    check_owner(100);
    check_owner(101);
    check_owner(102);

    $display("MAP with SHARED refused while coherence is lost");
    coh_lost = 1'b1;
    command(XC_MAP, 1, 9, 101, 1'b1, result, 1'b1);
    zero_and_wait(103);
    command(XC_MAP, 1, 9, 103, 1'b1, result, 1'b1);
    command(XC_MAP, 1, 9, 103, 1'b1, result);  // a private MAP still runs
    coh_lost = 1'b0;
    map_shared(1, 10, 101, 1'b0);
    check_owner(101);
    check_owner(103);

    $display("every entry of the table in use");
    for (int number = shared_model.num(); number < SHX_ENTRIES; number++) begin
      map_shared(number % 4, 200 + number, 200 + number, 1'($urandom));
    end
    zero_and_wait(300);
    command(XC_MAP, 0, 300, 300, 1'b1, result, 1'b1);  // no entry free
    map_shared(0, 301, 210, 1'b1);  // a join needs none
    map(0, 300, 300, 1'b0);
    check_owner(300);
    check_owner(210);

    $display("random commands with SHARED on device extents 16 to 23");
    for (int number = 0; number < 300; number++) begin
      ext_cmd_op_e op;
      int kind;
      kind = $urandom_range(0, 3);
      op   = kind == 0 ? XC_ZERO : (kind == 3 ? XC_UNMAP : XC_MAP);
      command(op, $urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(16, 23),
              1'($urandom_range(0, 1)), result, kind == 2 && number % 7 != 0);
      if (number % 50 == 0) $display("  %0d commands", number);
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
    wait_quiet();
    for (int dev = 16; dev < 24; dev++) check_owner(dev);
    $display("translations of every kind after the sequence");
    coh_ops = 1'b1;
    begin
      int indices[$];
      indices = '{0, 1, 2, 3, 4};
      fork
        stream(0, 300, indices, 1'b1);
        stream(1, 300, indices, 1'b1);
        stream(2, 300, indices, 1'b0);
        stream(3, 300, indices, 1'b1);
      join
    end
    wait_quiet();
  endtask

  task automatic test_shared_rights();
    int indices[$];
    $display("members read-write and read-only, private extents and stale entries");
    map_shared(0, 10, 300, 1'b1);
    map_shared(1, 11, 300, 1'b0);
    map_shared(2, 12, 300, 1'b1);
    map_shared(3, 16, 300, 1'b0);
    map(3, 13, 301, 1'b1);
    map(3, 14, 302, 1'b0);
    map_shared(2, 13, 303, 1'b0);
    map_shared(0, 13, 303, 1'b1);
    // Copy member entries to indices where the host is no member
    write_word(3, 15, read_word(0, 10));
    table_model[3][15] = table_model[0][10];
    write_word(0, 11, read_word(1, 11));
    table_model[0][11] = table_model[1][11];
    coh_ops = 1'b1;
    indices = '{10, 11, 12, 13, 14, 15, 16, 20, EXT_NUM + 3};
    fork
      stream(0, 600, indices, 1'b1);
      stream(1, 600, indices, 1'b0);
      stream(2, 600, indices, 1'b1);
      stream(3, 600, indices, 1'b0);
    join
    wait_quiet();
    $display("LEAVING members: only WB passes");
    set_leaving(300, 0, 1'b1);
    set_leaving(300, 1, 1'b1);
    set_leaving(303, 2, 1'b1);
    fork
      stream(0, 600, indices, 1'b0);
      stream(1, 600, indices, 1'b1);
      stream(2, 600, indices, 1'b0);
      stream(3, 600, indices, 1'b1);
    join
    wait_quiet();
    set_leaving(300, 0, 1'b0);
    set_leaving(300, 1, 1'b0);
    set_leaving(303, 2, 1'b0);
    stream(0, 100, indices, 1'b0);
    wait_quiet();
    check_owner(300);
    check_owner(303);
  endtask

  // Send requests back to back, each with whether its entry reads back rebuilt
  task automatic send_rebuilt(int host, ing_req_t requests[$], bit rebuilt[$]);
    foreach (requests[number]) begin
      @(negedge clk);
      req_valid[host] <= 1'b1;
      req[host] <= requests[number];
      forever begin
        @(posedge clk);
        if (req_ready[host]) break;
      end
      expect_request(host, requests[number], rebuilt[number]);
    end
    @(negedge clk);
    req_valid[host] <= 1'b0;
  endtask

  function automatic ing_req_t fixed_request(int index, req_op_e op, int tag);
    ing_req_t request;
    request = '0;
    request.op = op;
    request.tag = tag_t'(tag);
    request.addr = haddr_t'((longint'(index) << LINE_OFF_W) | $urandom_range(0, 63));
    request.wdb_slot = op inside {REQ_RD, REQ_RD_OWN} ? '0 : wdb_idx_t'($urandom_range(0, 95));
    return request;
  endfunction

  task automatic test_shared_ecc();
    logic [WORD_W-1:0] word;
    logic [WORD_W-1:0] private_word;
    ing_req_t requests[$];
    bit rebuilt[$];
    int index;
    map_shared(0, 5, 400, 1'b1);
    map_shared(1, 6, 400, 1'b0);
    map(2, 7, 401, 1'b1);
    coh_ops = 1'b1;

    $display("double-bit error on a member's entry: rebuilt, translated, code 5");
    word = read_word(0, 5);
    write_word(0, 5, word ^ 19'h00006);
    requests = '{fixed_request(5, REQ_RD_OWN, 1), fixed_request(5, REQ_WB, 2)};
    rebuilt = '{1'b1, 1'b1};
    send_rebuilt(0, requests, rebuilt);
    wait_quiet();
    if (read_word(0, 5) !== word) fail("member entry not rebuilt in the table");
    requests = '{fixed_request(5, REQ_WR_PART, 3)};
    rebuilt = '{1'b0};
    send_rebuilt(0, requests, rebuilt);
    wait_quiet();

    $display("rebuilt entry of a read-only member: code 5, then code 3, for two requests in a row");
    word = read_word(1, 6);
    write_word(1, 6, word ^ 19'h40001);
    requests = '{fixed_request(6, REQ_WR_FULL, 4), fixed_request(6, REQ_RD_OWN, 5),
                 fixed_request(6, REQ_RD, 6), fixed_request(6, REQ_WB, 7)};
    rebuilt = '{1'b1, 1'b1, 1'b0, 1'b0};
    send_rebuilt(1, requests, rebuilt);
    wait_quiet();
    if (read_word(1, 6) !== word) fail("read-only member entry not rebuilt");

    $display("a private entry with a double-bit error is still written invalid");
    private_word = read_word(2, 7);
    write_word(2, 7, private_word ^ 19'h00300);
    begin
      ing_req_t request;
      request = fixed_request(7, REQ_RD_OWN, 8);
      expect_q[2].push_back('{drain: 1'b0, shared: 1'b0, shx: '0, op: REQ_RD, tag: request.tag,
                            dline: '0, wdb_slot: request.wdb_slot, err: DE_TABLE_ECC});
      record_q[2].push_back('{code: ER_TABLE_ECC, tag: request.tag, addr: request.addr});
      @(negedge clk);
      req_valid[2] <= 1'b1;
      req[2] <= request;
      forever begin
        @(posedge clk);
        if (req_ready[2]) break;
      end
      @(negedge clk);
      req_valid[2] <= 1'b0;
    end
    wait_quiet();
    table_model[2][7].valid = 1'b0;
    if (read_word(2, 7) !== '0) fail("private entry not written invalid");

    $display("double-bit error on a member's entry found by the background sweep");
    index = (sweep_index(3) + 12) % EXT_NUM;
    map_shared(3, index, 400, 1'b1);
    word = read_word(3, index);
    write_word(3, index, word ^ 19'h01001);
    record_q[3].push_back('{code: ER_TABLE_ECC, tag: '0, addr: haddr_t'(index) << LINE_OFF_W});
    repeat (64 * 16) @(negedge clk);
    if (read_word(3, index) !== word) fail("sweep did not rebuild the member entry");
    if (record_q[3].size() != 0) fail("no record for the rebuilt entry");
    stream(3, 50, '{index}, 1'b0);
    wait_quiet();

    $display("MAP refused on a member index whose entry reads back with a double-bit error");
    begin
      int result;
      zero_and_wait(402);
      write_word(0, 5, read_word(0, 5) ^ 19'h00030);
      command(XC_MAP, 0, 5, 402, 1'b1, result);
      if (result != XR_REFUSED) fail("MAP over a member entry accepted");
    end
  endtask

  task automatic test_shared_busy();
    $display("MAP with SHARED during a back-to-back stream");
    coh_ops = 1'b1;
    zero_and_wait(500);
    busy_switch(XC_MAP, 4, 500, DE_UNMAPPED, DE_NONE, 1'b1);
    $display("a second host joins during its own stream");
    busy_switch_host1(6, 500);
    check_owner(500);
  endtask

  // The first host's requests pass throughout, the joining host's switch once
  task automatic busy_switch_host1(int index, int dev);
    int result;
    int accepted;
    int switched;
    int passed;
    int refused;
    exact_check = 1'b0;
    fork
      stream(0, 200, '{4}, 1'b0);
      stream(1, 300, '{index}, 1'b0);
      begin
        repeat (120) @(negedge clk);
        command(XC_MAP, 1, index, dev, 1'b0, result, 1'b1);
        if (result != XR_OK) fail("join in a busy stream refused");
      end
    join
    wait_quiet();
    exact_check = 1'b1;
    while (seen_q[0].size() != 0) begin
      trk_req_t seen;
      seen = seen_q[0].pop_front();
      if (seen.err != DE_NONE || !seen.shared) fail("member request failed during the join");
    end
    accepted = 0;
    switched = 0;
    passed = 0;
    refused = 0;
    while (seen_q[1].size() != 0) begin
      trk_req_t seen;
      seen = seen_q[1].pop_front();
      if (seen.tag != tag_t'(accepted)) fail("joining host's requests out of order");
      accepted++;
      if (seen.err != DE_UNMAPPED) switched = 1;
      else if (switched) fail("joining host's request unmapped after the join");
      // The host joins read-only, so only reads pass and the rest get code 3
      if (seen.err == DE_NONE) begin
        passed++;
        if (!seen.shared || seen.op != REQ_RD) fail("read-only member passed a write");
      end else if (seen.err == DE_READONLY) begin
        refused++;
        if (seen.shared) fail("refused request marked shared");
      end else if (seen.err != DE_UNMAPPED) begin
        fail($sformatf("joining host's request failed with %0d", seen.err));
      end
    end
    $display("after the join %0d reads passed and %0d writes were refused", passed, refused);
    if (passed == 0 || refused == 0) fail("the join saw too few requests");
    if (!switched) fail("the join never took effect");
    for (int host = 0; host < NUM_HOSTS; host++) record_q[host].delete();
  endtask

  // One request per cycle from every member of one shared extent
  task automatic test_shared_rate();
    int  indices[$];
    real rate;
    for (int host = 0; host < NUM_HOSTS; host++) map_shared(host, host + 1, 70, 1'b1);
    wait_quiet();
    coh_ops = 1'b1;
    trk_backpressure = 1'b0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      accepted_count[host] = 0;
      accept_cycle_q[host].delete();
    end
    latency_max = 0;
    fork
      stream(0, 2000, '{1}, 1'b0);
      stream(1, 2000, '{2}, 1'b0);
      stream(2, 2000, '{3}, 1'b0);
      stream(3, 2000, '{4}, 1'b0);
    join
    wait_quiet();
    rate = 1.0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      real host_rate;
      host_rate = real'(accepted_count[host]) / real'(last_accept[host] - first_accept[host] + 1);
      if (host_rate < rate) rate = host_rate;
    end
    $display("MEASURE dec_shared_requests_per_cycle %0.3f per cycle target 1.0", rate);
    $display("MEASURE dec_shared_latency %0d cycles target 3", latency_max);
    if (rate < 0.98) fail("a member cannot send one request per cycle");
    if (latency_max > 3) fail("shared translation takes more than three cycles");
  endtask

  // Random commands with SHARED while every host sends requests of every kind
  task automatic test_shared_mixed();
    int indices[$];
    bit done;
    indices = '{0, 1, 2, 3, 4};
    done = 1'b0;
    coh_ops = 1'b1;
    fork
      begin
        for (int number = 0; number < 200; number++) begin
          ext_cmd_op_e op;
          int kind;
          int result;
          kind = $urandom_range(0, 3);
          op = kind == 0 ? XC_ZERO : (kind == 3 ? XC_UNMAP : XC_MAP);
          command(op, $urandom_range(0, 3), $urandom_range(0, 3), $urandom_range(80, 87),
                  1'($urandom_range(0, 1)), result, kind == 2);
          if (number % 50 == 0) $display("  %0d commands under traffic", number);
          repeat ($urandom_range(0, 10)) @(negedge clk);
        end
        done = 1'b1;
      end
      begin
        while (!done) stream(0, 50, indices, 1'b1);
      end
      begin
        while (!done) stream(1, 50, indices, 1'b0);
      end
      begin
        while (!done) stream(2, 50, indices, 1'b1);
      end
      begin
        while (!done) stream(3, 50, indices, 1'b0);
      end
    join
    wait_quiet();
    $display("%0d shared extents at the end", shared_model.num());
  endtask

  // Wait for the leave of a host to end
  task automatic wait_left(int host);
    while (leave_step[host] != 0) @(negedge clk);
  endtask

  // Send one request of a host to a table index
  task automatic send_at(int host, int index, req_op_e op, int tag);
    ing_req_t request;
    request = fixed_request(index, op, tag);
    send(host, request);
  endtask

  // The three steps of a leave, one member at a time, down to the last
  task automatic test_shared_leave();
    int result;
    int start;
    $display("UNMAP of a member: LEAVING from the command, then drain, sweep and end");
    map_shared(0, 5, 120, 1'b1);
    map_shared(1, 6, 120, 1'b0);
    map_shared(2, 7, 120, 1'b1);
    check_owner(120);
    command(XC_UNMAP, 1, 5, 120, 1'b0, result);  // member at another index
    command(XC_UNMAP, 3, 5, 120, 1'b0, result);  // not a member
    hold_drain = 1;
    command(XC_UNMAP, 0, 5, 120, 1'b0, result);
    if (result != XR_OK) fail("UNMAP of a member refused");
    send_at(0, 5, REQ_RD, 1);
    send_at(0, 5, REQ_RD_OWN, 2);
    send_at(0, 5, REQ_WR_FULL, 3);
    send_at(0, 5, REQ_WR_PART, 4);
    send_at(0, 5, REQ_WB, 5);
    send_at(1, 6, REQ_WB, 6);  // read-only member
    send_at(2, 7, REQ_RD_OWN, 7);
    $display("MAP of the LEAVING member is refused");
    command(XC_MAP, 0, 9, 120, 1'b1, result, 1'b1);
    repeat (50) @(negedge clk);
    if (leave_step[0] != 1 || sweep_valid) fail("sweep started before the drain ended");
    hold_drain = 0;
    while (leave_step[0] == 1) @(negedge clk);
    while (leave_step[0] == 2) @(negedge clk);
    $display("the end waits for the leave query to come back clear");
    hold_busy = 1'b1;
    repeat (200) @(negedge clk);
    if (leave_step[0] != 3) fail("leave ended while the trackers answered busy");
    if (shx[shx_entry_of[120]].member[0] !== 1'b1) fail("member left while busy");
    hold_busy = 1'b0;
    start = cycle;
    wait_left(0);
    $display("  ended %0d cycles after the query cleared", cycle - start);
    check_shx();
    check_owner(120);
    send_at(0, 5, REQ_WB, 8);
    send_at(0, 5, REQ_RD, 9);
    $display("a second host's UNMAP waits for nothing of the first");
    command(XC_UNMAP, 2, 7, 120, 1'b0, result);
    if (result != XR_OK) fail("UNMAP of the second member refused");
    $display("the host's next UNMAP stays busy until its leave ends");
    map(2, 8, 121, 1'b1);
    hold_busy = 1'b1;
    fork
      begin
        command(XC_UNMAP, 2, 8, 121, 1'b0, result);
        if (leave_step[2] != 0) fail("second UNMAP done before the leave ended");
      end
      begin
        repeat (300) @(negedge clk);
        if (!cmd_valid || leave_step[2] != 3) fail("UNMAP not waiting on the leave end");
        hold_busy = 1'b0;
      end
    join
    wait_quiet();
    check_owner(121);
    $display("the last member frees the entry and the extent goes to zero-fill");
    command(XC_UNMAP, 1, 6, 120, 1'b0, result);
    wait_left(1);
    if (owner_model[120].state != XS_ZEROING) fail("extent not ZEROING after its last member");
    check_owner(120);
    wait_quiet();
    if (owner_model[120].state != XS_CLEAN) fail("extent not CLEAN after the zero-fill");
    check_owner(120);
    map_shared(3, 2, 120, 1'b0);
    check_owner(120);
  endtask

  // WBs of LEAVING members while their leaves end, and commands alongside
  task automatic test_shared_leave_traffic();
    int indices[$];
    bit done;
    $display("members leave and rejoin while every host sends requests");
    coh_ops = 1'b1;
    indices = '{0, 1, 2, 3};
    done = 1'b0;
    fork
      begin
        for (int round = 0; round < 40; round++) begin
          int dev;
          int host;
          int result;
          dev = 90 + $urandom_range(0, 1);
          host = $urandom_range(0, 3);
          if (owner_model[dev].state == XS_DIRTY) zero_and_wait(dev);
          if (owner_model[dev].state == XS_SHARED && shared_model[dev].member[host]) begin
            command(XC_UNMAP, host, shared_model[dev].index[host], dev, 1'b0, result);
          end else begin
            command(XC_MAP, host, $urandom_range(0, 3), dev, 1'b1, result, 1'b1);
          end
          if (round % 10 == 0) $display("  round %0d, %0d leaves ended", round, leaves_ended);
          repeat ($urandom_range(0, 60)) @(negedge clk);
        end
        done = 1'b1;
      end
      begin
        while (!done) stream(0, 50, indices, 1'b0);
      end
      begin
        while (!done) stream(1, 50, indices, 1'b1);
      end
      begin
        while (!done) stream(2, 50, indices, 1'b0);
      end
      begin
        while (!done) stream(3, 50, indices, 1'b1);
      end
    join
    wait_quiet();
    if (leaves_ended < 5) fail($sformatf("only %0d leaves ended", leaves_ended));
  endtask

  // Fail-stop sweeps of members, queued behind leaves in the order started
  task automatic test_shared_sweeps();
    int result;
    $display("a member's fail-stop starts a sweep, a private host's none");
    map_shared(0, 1, 130, 1'b1);
    map_shared(1, 1, 130, 1'b1);
    map_shared(2, 2, 131, 1'b1);
    map(3, 1, 132, 1'b1);
    @(negedge clk);
    fail_stop[3] = 1'b1;
    fail_stop[0] = 1'b1;
    repeat (5) @(negedge clk);
    if (sweep_busy[0] !== 1'b1 || sweep_busy[3] !== 1'b0) fail("SWEEP shown wrong after fail-stop");
    wait_quiet();
    if (sweep_busy !== '0) fail("SWEEP still shown after the sweep");
    $display("a leave in its drain, then fail-stops: sweeps run in start order");
    hold_drain = 1;
    command(XC_UNMAP, 1, 1, 130, 1'b0, result);
    @(negedge clk);
    fail_stop[2] = 1'b1;
    repeat (3) @(negedge clk);
    fail_stop[1] = 1'b1;
    $display("a port that fails again while its sweep waits adds no sweep");
    @(negedge clk);
    fail_stop[2] = 1'b0;
    @(negedge clk);
    fail_stop[2] = 1'b1;
    repeat (20) @(negedge clk);
    hold_drain = 0;
    wait_quiet();
    $display("memberships survive a restart, and a new fail-stop sweeps again");
    fail_stop = '0;
    repeat (3) @(negedge clk);
    check_shx();
    fail_stop[2] = 1'b1;
    wait_quiet();
    if (sweeps_done < 5) fail($sformatf("%0d sweeps done, 5 or more expected", sweeps_done));
    fail_stop = '0;
  endtask

  // Leaves while coherence is lost need no sweep, and the filter clears after the last
  task automatic test_shared_lost();
    int result;
    $display("coherence lost with two shared extents in use");
    map_shared(0, 1, 140, 1'b1);
    map_shared(1, 1, 140, 1'b0);
    map_shared(2, 3, 141, 1'b1);
    coh_lost = 1'b1;
    repeat (50) @(negedge clk);
    if (clears != 0) fail("filter cleared with shared extents in use");
    command(XC_MAP, 3, 1, 140, 1'b1, result, 1'b1);
    command(XC_UNMAP, 0, 1, 140, 1'b0, result);
    command(XC_UNMAP, 2, 3, 141, 1'b0, result);
    wait_left(0);
    wait_left(2);
    if (sweeps_done != 0) fail("a leave swept while coherence was lost");
    if (clears != 0) fail("filter cleared with a member left");
    zero_and_wait(142);
    command(XC_UNMAP, 1, 1, 140, 1'b0, result);
    wait_left(1);
    repeat (3) @(negedge clk);
    if (clears != 1) fail($sformatf("%0d filter clears after the last member left", clears));
    $display("MAP with SHARED refused while the filter clears");
    while (!coh_clearing && coh_lost) @(negedge clk);
    command(XC_MAP, 0, 4, 142, 1'b1, result, 1'b1);
    while (coh_lost) @(negedge clk);
    map_shared(0, 4, 142, 1'b1);
    repeat (50) @(negedge clk);
    if (clears != 1) fail("filter cleared twice");
  endtask

  // A LEAVING member that always has a WB of the extent in flight, and its second UNMAP
  task automatic test_shared_leave_wb();
    int result;
    int second;
    int swept_at;
    int ended_at;
    bit stop;
    $display("a LEAVING member keeps one WB of the extent in flight until it has left");
    map_shared(0, 5, 150, 1'b1);
    map_shared(1, 6, 150, 1'b1);
    tracker_life_max = 60;
    snoop_hold_max = 400;
    command(XC_UNMAP, 0, 5, 150, 1'b0, result);
    if (result != XR_OK) fail("UNMAP of a member refused");
    stop = 1'b0;
    swept_at = 0;
    ended_at = 0;
    fork
      begin
        int tag;
        tag = 0;
        while (!stop) begin
          send_at(0, 5, REQ_WB, tag % 64);
          tag++;
        end
      end
      begin
        while (leave_step[0] != 3) @(negedge clk);
        swept_at = cycle;
        $display("  sweep over at cycle %0d, snoops held until %0d, second UNMAP written",
                 swept_at, snoop_hold_until[0]);
        command(XC_UNMAP, 0, 5, 150, 1'b0, second);
        ended_at = cycle;
        if (leave_step[0] != 0) fail("second UNMAP done before the leave ended");
        $display("  leave ended and second UNMAP done %0d cycles after the sweep",
                 ended_at - swept_at);
        if (ended_at - swept_at > 2000) fail("the leave took more than 2,000 cycles after its sweep");
        repeat (100) @(negedge clk);
        stop = 1'b1;
      end
      begin
        int waited;
        waited = 0;
        while (!stop && waited < 20_000) begin
          @(negedge clk);
          waited++;
        end
        if (!stop) begin
          fail("the leave never ended while the host kept sending WBs");
          finish_test();
        end
      end
    join
    $display("  %0d WBs refused after the sweep", swept_wbs);
    if (swept_wbs == 0) fail("no WB met the end of the sweep");
    wait_quiet();
    check_shx();
    check_owner(150);
  endtask

  // Sweeps waiting or running when coherence is lost, and fail-stops while it is lost
  task automatic test_shared_lost_sweeps();
    int result;
    int done_before;
    $display("a fail-stop sweep runs, another and a leave sweep wait behind it");
    map_shared(0, 1, 160, 1'b1);
    map_shared(1, 1, 160, 1'b1);
    map_shared(2, 1, 160, 1'b1);
    map_shared(3, 1, 161, 1'b1);
    sweep_hold_min = 300;
    sweep_hold_max = 400;
    @(negedge clk);
    fail_stop[0] = 1'b1;
    while (!sweep_is_running) @(negedge clk);
    fail_stop[1] = 1'b1;
    command(XC_UNMAP, 2, 1, 160, 1'b0, result);
    while (leave_step[2] != 2) @(negedge clk);
    repeat (3) @(negedge clk);
    if (sweep_busy !== 4'b0111) fail($sformatf("SWEEP %b before the loss, 0111 expected", sweep_busy));
    done_before = sweeps_done;
    $display("coherence lost: the waiting sweeps are dropped, the running one ends");
    coh_lost = 1'b1;
    repeat (3) @(negedge clk);
    if (sweep_busy !== 4'b0001) fail($sformatf("SWEEP %b after the loss, 0001 expected", sweep_busy));
    if (u_dut.leave_step_r[2] != 3) fail("the leave whose sweep was dropped is not at its end");
    $display("a member that fails while coherence is lost gets no sweep");
    fail_stop[3] = 1'b1;
    repeat (3) @(negedge clk);
    if (sweep_busy[3] !== 1'b0) fail("a sweep queued while coherence is lost");
    wait_left(2);
    while (sweep_is_running) @(negedge clk);
    repeat (100) @(negedge clk);
    if (sweeps_done != done_before + 1) begin
      fail($sformatf("%0d sweeps ended while coherence was lost, 1 expected",
                     sweeps_done - done_before));
    end
    if (sweep_busy !== '0) fail("SWEEP still shown with no sweep running");
    $display("the last members leave, the filter clears, and sweeps start again");
    sweep_hold_min = 2;
    sweep_hold_max = 60;
    command(XC_UNMAP, 0, 1, 160, 1'b0, result);
    command(XC_UNMAP, 1, 1, 160, 1'b0, result);
    command(XC_UNMAP, 3, 1, 161, 1'b0, result);
    for (int host = 0; host < NUM_HOSTS; host++) wait_left(host);
    while (coh_lost) @(negedge clk);
    if (sweeps_done != done_before + 1) fail("a leave swept while coherence was lost");
    fail_stop = '0;
    repeat (3) @(negedge clk);
    map_shared(1, 2, 162, 1'b1);
    fail_stop[1] = 1'b1;
    wait_quiet();
    if (sweeps_done != done_before + 2) fail("no sweep after coherence came back");
    fail_stop = '0;
  endtask

  // MAP with SHARED of a host whose port has ENABLE cleared
  task automatic test_shared_port_enable();
    int result;
    $display("MAP with SHARED refused while the host's port is disabled");
    map_shared(0, 1, 170, 1'b1);
    zero_and_wait(171);
    @(negedge clk);
    port_enable[1] = 1'b0;
    command(XC_MAP, 1, 1, 170, 1'b1, result, 1'b1);
    if (result != XR_REFUSED) fail("MAP with SHARED of a disabled port accepted");
    command(XC_MAP, 1, 2, 171, 1'b1, result);
    if (result != XR_OK) fail("private MAP of a disabled port refused");
    $display("a member whose port is disabled still leaves");
    port_enable[0] = 1'b0;
    command(XC_UNMAP, 0, 1, 170, 1'b0, result);
    if (result != XR_OK) fail("UNMAP of a disabled member refused");
    wait_left(0);
    @(negedge clk);
    port_enable = '1;
    map_shared(1, 3, 172, 1'b1);
    map_shared(0, 4, 172, 1'b1);
    check_shx();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "init";
    for (int extent = 0; extent < EXT_NUM; extent++) owner_model[extent] = '{XS_DIRTY, 0, 0, 0};
    for (int host = 0; host < NUM_HOSTS; host++) begin
      leave_step[host] = 0;
      leave_entered[host] = 0;
      leave_dev[host] = -1;
      leave_marked[host] = 1'b0;
      snoop_hold_until[host] = 0;
    end
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int index = 0; index < EXT_NUM; index++) table_model[host][index] = '{1'b0, 1'b0, 0};
    end
    $display("tb_dec: test %s", test_name);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (test_name != "init") begin
      while (!init_done) @(negedge clk);
    end
    case (test_name)
      "init": test_init();
      "errors": test_errors();
      "commands": test_commands();
      "busy": test_busy();
      "drain": test_drain();
      "ecc": test_ecc();
      "reset": test_reset();
      "rate": test_rate();
      "mixed": test_mixed();
      "shared_commands": test_shared_commands();
      "shared_rights": test_shared_rights();
      "shared_ecc": test_shared_ecc();
      "shared_busy": test_shared_busy();
      "shared_rate": test_shared_rate();
      "shared_mixed": test_shared_mixed();
      "shared_leave": test_shared_leave();
      "shared_leave_traffic": test_shared_leave_traffic();
      "shared_sweeps": test_shared_sweeps();
      "shared_lost": test_shared_lost();
      "shared_leave_wb": test_shared_leave_wb();
      "shared_lost_sweeps": test_shared_lost_sweeps();
      "shared_port_enable": test_shared_port_enable();
      default: fail({"unknown test ", test_name});
    endcase
    wait_quiet();
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (expect_q[host].size() != 0)
        fail($sformatf("host %0d: %0d outputs missing", host, expect_q[host].size()));
      if (record_q[host].size() != 0)
        fail($sformatf("host %0d: %0d records missing", host, record_q[host].size()));
    end
    finish_test();
  end

endmodule
