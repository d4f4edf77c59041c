// Tracker testbench

`timescale 1ns / 1ps

module tb_trk
  import jpm_pkg::*;
#(
    parameter int HOST_TRACKERS = HOST_TRK,
    parameter int INT_TRACKERS  = INT_TRK,
    parameter int HOST_RESERVED = TRK_RESERVED,
    parameter int HOST_CAP      = TRK_HOST_MAX,
    parameter int EVICT_TRACKERS = EVICT_TRK,
    parameter int SWEEP_TRACKERS = SWEEP_TRK,
    parameter int FILTER_SETS   = 4,
    parameter int FILTER_WAYS   = 2
);

  localparam int TRACKERS = HOST_TRACKERS + INT_TRACKERS;
  localparam int SCRUB_TRACKERS = INT_TRACKERS - EVICT_TRACKERS - SWEEP_TRACKERS;
  localparam int EVICT_FIRST = HOST_TRACKERS + SCRUB_TRACKERS;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int NUM_TAGS = 256;
  localparam int PORT_LSB = 2;

  typedef struct packed {
    logic        drain;
    logic        shared;
    logic [2:0]  op;
    logic [2:0]  err;
    dline_t      dline;
    tag_t        tag;
    wdb_idx_t    wdb;
    logic [31:0] value;
  } host_item_t;

  typedef struct packed {
    int          due;
    trk_id_t     trk;
    logic [1:0]  kind;
    dline_t      dline;
    rrb_idx_t    slot;
    logic [31:0] value;
    logic        poison;
    logic        data;  // snoop data or poison ahead of the tracker's own operation
  } mem_op_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg = '0;

  logic [NUM_HOSTS-1:0] req_valid = '0;
  trk_req_t [NUM_HOSTS-1:0] req = '0;
  logic [NUM_HOSTS-1:0] req_ready;
  logic [NUM_HOSTS-1:0] drain_done;
  logic [NUM_HOSTS-1:0] fail_stop = '0;
  cred_t [NUM_HOSTS-1:0] credit_room = '1;
  logic [NUM_HOSTS-1:0] host_busy;
  logic wb_valid = 1'b0;
  dline_t wb_dline = '0;
  logic wb_ready;
  logic [INT_TRACKERS-1:0] int_busy;
  dline_t [INT_TRACKERS-1:0] int_dline;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] rd_valid;
  issue_t [NUM_AXI-1:0][NUM_SRC-1:0] rd_head;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] rd_pop;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] wr_valid;
  issue_t [NUM_AXI-1:0][NUM_SRC-1:0] wr_head;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] wr_pop;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] rd_want = '0;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] wr_want = '0;
  logic [NUM_AXI-1:0] rd_done_valid = '0;
  rd_done_t [NUM_AXI-1:0] rd_done = '0;
  logic [NUM_AXI-1:0] wr_done_valid = '0;
  wr_done_t [NUM_AXI-1:0] wr_done = '0;
  logic [NUM_AXI-1:0] rrb_release_valid;
  rrb_idx_t [NUM_AXI-1:0] rrb_release_slot;
  logic [NUM_HOSTS-1:0] rsp_valid;
  rsp_t [NUM_HOSTS-1:0] rsp;
  logic [NUM_HOSTS-1:0] rsp_ready = '0;
  logic [NUM_HOSTS-1:0] wdb_release_valid;
  wdb_idx_t [NUM_HOSTS-1:0] wdb_release_slot;
  logic [NUM_HOSTS-1:0] err_valid;
  err_rec_t [NUM_HOSTS-1:0] err;
  logic [NUM_AXI-1:0] look_valid;
  coh_req_t [NUM_AXI-1:0] look;
  logic [NUM_AXI-1:0] look_ready = '1;
  logic [NUM_AXI-1:0] res_valid = '0;
  coh_rsp_t [NUM_AXI-1:0] res = '0;
  logic [NUM_AXI-1:0] set_free_valid = '0;
  logic [NUM_AXI-1:0][8:0] set_free_set = '0;
  logic [NUM_HOSTS-1:0] snoop_done_valid = '0;
  snoop_done_t [NUM_HOSTS-1:0] snoop_done = '0;
  logic [NUM_HOSTS-1:0] stale_wb;
  logic evict_taken;
  logic err_valid_glob;
  err_rec_t err_glob;
  logic err_drop_glob;

  // Stimulus queues
  host_item_t host_q[NUM_HOSTS][$];
  dline_t wb_q[$];

  // Reference model: expected responses and memory in arrival order
  bit exp_live[NUM_HOSTS][NUM_TAGS];
  bit exp_is_data[NUM_HOSTS][NUM_TAGS];
  bit exp_write[NUM_HOSTS][NUM_TAGS];
  bit exp_err_req[NUM_HOSTS][NUM_TAGS];
  bit exp_check[NUM_HOSTS][NUM_TAGS];
  bit exp_held[NUM_HOSTS][NUM_TAGS];
  logic [1:0] exp_status[NUM_HOSTS][NUM_TAGS];
  logic [31:0] exp_value[NUM_HOSTS][NUM_TAGS];
  wdb_idx_t exp_wdb[NUM_HOSTS][NUM_TAGS];
  bit tag_busy[NUM_HOSTS][NUM_TAGS];
  bit wdb_busy[NUM_HOSTS][WDB_SLOTS];
  logic [31:0] wdb_data[NUM_HOSTS][WDB_SLOTS];
  bit wdb_release_pend[NUM_HOSTS][WDB_SLOTS];
  logic [31:0] ref_mem[dline_t];
  bit ref_poison[dline_t];
  bit ref_unknown[dline_t];

  // Memory model
  logic [31:0] mem[dline_t];
  bit mem_poison[dline_t];
  bit hold_line[dline_t];
  bit err_line[dline_t];
  bit hold_all = 1'b0;
  bit fair_hold[dline_t];
  mem_op_t rd_pend[NUM_AXI][$];
  mem_op_t wr_pend[NUM_AXI][$];
  bit rrb_busy[NUM_AXI][RRB_SLOTS];
  logic [31:0] rrb_data[NUM_AXI][RRB_SLOTS];
  bit rrb_pois[NUM_AXI][RRB_SLOTS];
  bit trk_issued[TRACKERS];
  int rrb_limit = 32;
  int lat_min = 4;
  int lat_max = 40;
  int rsp_ready_pct = 80;
  int rsp_allow[NUM_HOSTS] = '{default: -1};
  int pop_pct = 90;
  int fixed_lat = 0;
  int pop_source = -1;

  // Drains, fail-stop and counters
  bit drain_pend[NUM_HOSTS];
  bit drain_tags[NUM_HOSTS][NUM_TAGS];
  bit failed[NUM_HOSTS];
  bit host_enable[NUM_HOSTS];
  int accepted[NUM_HOSTS];
  int probe_start = -1;
  bit rst_seen = 1'b0;
  int resets = 0;
  int probe_latency = -1;
  int responses = 0;
  int ops_issued = 0;
  int ops_expected = 0;
  int timeouts_seen = 0;
  int drains_done = 0;
  int wb_accepted = 0;
  int releases_seen = 0;
  int wdb_releases[NUM_HOSTS];
  int release_doubles[NUM_HOSTS];
  int release_backlog[NUM_HOSTS];
  int release_backlog_peak[NUM_HOSTS];
  int bypass_hits = 0;
  int take_hits = 0;
  int write_hits = 0;
  int older_hits = 0;
  int peer_hits = 0;
  int errors = 0;
  int cycle = 0;
  string test_name;

  // Sweep trackers and the leave query
  logic swe_valid = 1'b0;
  jpm_coh_pkg::sweep_entry_t swe = '0;
  logic swe_ready;
  logic sweep_trk_busy;
  logic leave_query_valid = 1'b0;
  logic [HOST_W-1:0] leave_query_host = '0;
  shx_idx_t leave_query_shx = '0;
  logic leave_busy;
  logic leave_snooped;

  always #1 clk = ~clk;

  assign rd_pop = rd_want & rd_valid;
  assign wr_pop = wr_want & wr_valid;

  jpm_trk #(
      .HOST_TRACKERS(HOST_TRACKERS),
      .INT_TRACKERS (INT_TRACKERS),
      .HOST_RESERVED(HOST_RESERVED),
      .HOST_CAP     (HOST_CAP),
      .EVICT_TRACKERS(EVICT_TRACKERS),
      .SWEEP_TRACKERS(SWEEP_TRACKERS),
      .FILTER_SETS  (FILTER_SETS)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_req_valid        (req_valid),
      .i_req              (req),
      .o_req_ready        (req_ready),
      .o_drain_done       (drain_done),
      .i_fail_stop        (fail_stop),
      .i_credit_room      (credit_room),
      .o_host_busy        (host_busy),
      .i_wb_valid         (wb_valid),
      .i_wb_dline         (wb_dline),
      .o_wb_ready         (wb_ready),
      .o_int_busy         (int_busy),
      .o_int_dline        (int_dline),
      .o_rd_valid         (rd_valid),
      .o_rd_head          (rd_head),
      .i_rd_pop           (rd_pop),
      .o_wr_valid         (wr_valid),
      .o_wr_head          (wr_head),
      .i_wr_pop           (wr_pop),
      .i_rd_done_valid    (rd_done_valid),
      .i_rd_done          (rd_done),
      .i_wr_done_valid    (wr_done_valid),
      .i_wr_done          (wr_done),
      .o_rrb_release_valid(rrb_release_valid),
      .o_rrb_release_slot (rrb_release_slot),
      .o_rsp_valid        (rsp_valid),
      .o_rsp              (rsp),
      .i_rsp_ready        (rsp_ready),
      .o_wdb_release_valid(wdb_release_valid),
      .o_wdb_release_slot (wdb_release_slot),
      .o_err_valid        (err_valid),
      .o_err              (err),
      .o_look_valid       (look_valid),
      .o_look             (look),
      .i_look_ready       (look_ready),
      .i_res_valid        (res_valid),
      .i_res              (res),
      .i_set_free_valid   (set_free_valid),
      .i_set_free_set     (set_free_set),
      .i_snoop_done_valid (snoop_done_valid),
      .i_snoop_done       (snoop_done),
      .i_swe_valid        (swe_valid),
      .i_swe              (swe),
      .o_swe_ready        (swe_ready),
      .o_sweep_trk_busy   (sweep_trk_busy),
      .i_leave_query_valid(leave_query_valid),
      .i_leave_query_host (leave_query_host),
      .i_leave_query_shx  (leave_query_shx),
      .o_leave_busy       (leave_busy),
      .o_leave_snooped    (leave_snooped),
      .o_stale_wb         (stale_wb),
      .o_evict_taken      (evict_taken),
      .o_err_valid_glob   (err_valid_glob),
      .o_err_glob         (err_glob),
      .o_err_drop_glob    (err_drop_glob)
  );

  function automatic void fail(input string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic logic [31:0] initial_value(input dline_t line);
    return 32'(line) * 32'h9E37_79B1 + 32'h1234_5678;
  endfunction

  // The merge of a partial write depends on the old line, so order matters
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data);
    return {old[28:0], old[31:29]} ^ data ^ 32'h5A5A_0001;
  endfunction

  function automatic logic [31:0] ref_read(input dline_t line);
    return ref_mem.exists(line) ? ref_mem[line] : initial_value(line);
  endfunction

  function automatic logic [31:0] mem_read(input dline_t line);
    return mem.exists(line) ? mem[line] : initial_value(line);
  endfunction

  function automatic int port_of(input dline_t line);
    return int'(line[PORT_LSB+:2]);
  endfunction

  function automatic int random_latency();
    if (fixed_lat > 0) return fixed_lat;
    return lat_min + int'($urandom_range(0, lat_max - lat_min));
  endfunction

  // Update the reference model when a request is accepted
  function automatic void accept(input int h, input host_item_t item);
    int t;
    dline_t line;
    logic [31:0] old_value;
    t = int'(item.tag);
    line = item.dline;
    old_value = ref_read(line);
    if (item.drain) begin
      if (drain_pend[h]) fail($sformatf("host %0d second drain accepted", h));
      drain_pend[h] = 1'b1;
      for (int i = 0; i < NUM_TAGS; i++) drain_tags[h][i] = exp_live[h][i];
      return;
    end
    accepted[h]++;
    if (h == 0 && probe_start < 0) probe_start = cycle;
    exp_live[h][t] = 1'b1;
    exp_is_data[h][t] = item.op == REQ_RD || item.op == REQ_RD_OWN;
    exp_write[h][t] = !exp_is_data[h][t];
    exp_err_req[h][t] = item.err != DE_NONE;
    exp_wdb[h][t] = item.wdb;
    exp_check[h][t] = 1'b0;
    exp_held[h][t] = 1'b0;
    exp_value[h][t] = '0;
    if (item.err != DE_NONE) begin
      exp_status[h][t] = RSP_ERROR;
      if (exp_write[h][t]) wdb_release_pend[h][item.wdb] = 1'b1;
      return;
    end
    // A shared request takes effect when it passes the filter
    if (item.shared) begin
      coh_accept(h, item);
      return;
    end
    ops_expected += (item.op == REQ_WR_PART) ? 2 : 1;
    exp_held[h][t] = hold_line.exists(line);
    case (item.op)
      REQ_RD: begin
        exp_status[h][t] = ref_poison.exists(line) ? RSP_POISON : RSP_OK;
        exp_value[h][t]  = ref_read(line);
        exp_check[h][t]  = !ref_poison.exists(line) && !ref_unknown.exists(line);
      end
      REQ_WR_FULL: begin
        exp_status[h][t] = RSP_OK;
        ref_mem[line] = item.value;
        if (ref_poison.exists(line)) ref_poison.delete(line);
      end
      default: begin
        exp_status[h][t] = ref_poison.exists(line) ? RSP_ERROR : RSP_OK;
        ref_mem[line] = merge(ref_read(line), item.value);
      end
    endcase
    // A partial write whose read fails or times out never writes
    if (err_line.exists(line)) begin
      exp_status[h][t]  = RSP_ERROR;
      exp_check[h][t]   = 1'b0;
      ref_unknown[line] = 1'b1;
      if (item.op == REQ_WR_PART) ops_expected--;
    end
    if (exp_held[h][t]) begin
      exp_status[h][t] = RSP_ERROR;
      exp_check[h][t]  = 1'b0;
      if (item.op == REQ_WR_PART) begin
        ops_expected--;
        ref_mem[line] = old_value;
      end
    end
    // Such a partial write never reads its data, so its slot comes back on the release port
    if (item.op == REQ_WR_PART && (err_line.exists(line) || exp_held[h][t])) begin
      wdb_release_pend[h][item.wdb] = 1'b1;
    end
  endfunction

  // Check one response against the reference model
  function automatic void check_rsp(input int h, input rsp_t r);
    int t;
    t = int'(r.tag);
    responses++;
    if (failed[h]) begin
      fail($sformatf("host %0d response after fail-stop", h));
      return;
    end
    if (!exp_live[h][t]) begin
      fail($sformatf("host %0d tag %0d response not expected", h, t));
      return;
    end
    if (exp_shared[h][t]) coh_responded(h, t);
    if (r.is_data != exp_is_data[h][t] || r.status != exp_status[h][t]) begin
      fail($sformatf(
           "host %0d tag %0d got data=%0d status=%0d, expected data=%0d status=%0d",
           h,
           t,
           r.is_data,
           r.status,
           exp_is_data[h][t],
           exp_status[h][t]
           ));
    end
    if (r.is_data && r.status != RSP_ERROR) begin
      if (!r.has_line) begin
        fail($sformatf("host %0d tag %0d read data without a line", h, t));
      end else if (!rrb_busy[r.axi_port][r.rrb_slot]) begin
        fail($sformatf("host %0d tag %0d names a free RRB slot", h, t));
      end else begin
        if (exp_check[h][t] && rrb_data[r.axi_port][r.rrb_slot] != exp_value[h][t]) begin
          fail($sformatf(
               "host %0d tag %0d read %h, expected %h (line %h)",
               h,
               t,
               rrb_data[r.axi_port][r.rrb_slot],
               exp_value[h][t],
               exp_line[h][t]
               ));
        end
        rrb_busy[r.axi_port][r.rrb_slot] = 1'b0;
      end
    end else if (r.has_line) begin
      fail($sformatf("host %0d tag %0d has a line with status %0d", h, t, r.status));
    end
    // A stale or refused write frees its slot through the release port
    if (exp_write[h][t] && !exp_err_req[h][t] && !wdb_release_pend[h][exp_wdb[h][t]]) begin
      wdb_busy[h][exp_wdb[h][t]] = 1'b0;
    end
    exp_live[h][t]   = 1'b0;
    tag_busy[h][t]   = 1'b0;
    drain_tags[h][t] = 1'b0;
  endfunction

  // Memory model takes a popped tracker
  function automatic void mem_issue(input int p, input int s, input issue_t x, input bit from_rd);
    mem_op_t op;
    int slot;
    ops_issued++;
    if (from_rd != (x.kind == IK_READ || x.kind == IK_PREAD)) begin
      fail($sformatf("tracker %0d kind %0d on the wrong ready list", x.trk, x.kind));
    end
    if (port_of(x.dline) != p) fail($sformatf("tracker %0d on the wrong port", x.trk));
    if (trk_issued[x.trk]) fail($sformatf("tracker %0d issued twice", x.trk));
    if (s < NUM_HOSTS && failed[s]) fail($sformatf("host %0d issued after fail-stop", s));
    trk_issued[x.trk] = 1'b1;
    if (s == SRC_INTERNAL && 32'(x.trk) < HOST_TRACKERS) failed_writes++;
    if (trace_line == x.dline)
      $display("TRACE %0d issue trk %0d kind %0d src %0d wdb %0d host %0d", cycle, x.trk, x.kind, s,
               x.wdb_slot, x.wdb_host);
    op = '0;
    op.due = cycle + random_latency();
    op.trk = x.trk;
    op.kind = x.kind;
    op.dline = x.dline;
    case (x.kind)
      IK_READ, IK_PREAD: begin
        // A fail-stopped host's partial write past the filter uses the internal list
        if (x.writeback != (s == SRC_INTERNAL) &&
            !(s == SRC_INTERNAL && 32'(x.trk) < HOST_TRACKERS && x.kind == IK_PREAD)) begin
          fail("write-back flag on the wrong source");
        end
        coh_own_issue(x.trk);
        slot = -1;
        for (int i = 0; i < rrb_limit; i++) begin
          if (slot < 0 && !rrb_busy[p][i]) slot = i;
        end
        if (slot < 0) begin
          fail("read popped with no RRB slot");
          slot = 0;
        end
        rrb_busy[p][slot] = 1'b1;
        op.slot = rrb_idx_t'(slot);
        rd_pend[p].push_back(op);
      end
      IK_WRITE: begin
        if (32'(x.wdb_slot) >= WDB_SLOTS || x.poison) begin
          coh_data_issue(s, x, op);
        end else begin
          coh_own_issue(x.trk);
          if ((s < NUM_HOSTS && x.wdb_host != HOST_W'(s)) || !wdb_busy[x.wdb_host][x.wdb_slot]) begin
            fail("full write names a free WDB slot or another host's buffer");
          end
          if (wdb_release_pend[x.wdb_host][x.wdb_slot]) begin
            fail($sformatf("tracker %0d reads WDB slot %0d, which is owed to the release port", x.trk,
                           x.wdb_slot));
          end
          op.value = wdb_data[x.wdb_host][x.wdb_slot];
        end
        wr_pend[p].push_back(op);
      end
      default: begin
        if (!rrb_busy[p][x.rrb_slot]) fail("merge names a free RRB slot");
        if (x.poison != rrb_pois[p][x.rrb_slot]) fail("merge poison flag differs from its read");
        if (!x.writeback && wdb_release_pend[x.wdb_host][x.wdb_slot]) begin
          fail($sformatf("tracker %0d merges WDB slot %0d, which is owed to the release port", x.trk,
                         x.wdb_slot));
        end
        if (x.writeback) op.value = rrb_data[p][x.rrb_slot];
        else op.value = merge(rrb_data[p][x.rrb_slot], wdb_data[x.wdb_host][x.wdb_slot]);
        op.poison = rrb_pois[p][x.rrb_slot];
        rrb_busy[p][x.rrb_slot] = 1'b0;
        wr_pend[p].push_back(op);
      end
    endcase
  endfunction

  function automatic int free_slots(input int p);
    int n;
    n = 0;
    for (int i = 0; i < rrb_limit; i++) if (!rrb_busy[p][i]) n++;
    return n;
  endfunction

  function automatic bit held(input dline_t line);
    return hold_all || hold_line.exists(line) || fair_hold.exists(line);
  endfunction

  // Testbench clock step: observe the cycle that ends, then drive the next
  always @(posedge clk) begin
    // Nothing is accepted or offered in reset and in the cycle it ends
    if (!rst_n || !rst_seen) begin
      if (req_ready != '0 || wb_ready || rd_valid != '0 || wr_valid != '0 || rsp_valid != '0 ||
          rrb_release_valid != '0 || wdb_release_valid != '0 || err_valid != '0 ||
          drain_done != '0) begin
        fail("transfer offered in reset or in the cycle it ends");
      end
    end
    rst_seen <= rst_n;

    if (rst_n) begin
      cycle++;
      fair_observe();

      // Observe drain completions before the markers accepted in the same cycle
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (drain_done[h]) begin
          drains_done++;
          if (!drain_pend[h]) fail($sformatf("host %0d drain done without a marker", h));
          for (int i = 0; i < NUM_TAGS; i++) begin
            if (drain_tags[h][i] && exp_live[h][i] && !failed[h]) begin
              fail($sformatf("host %0d drain done before tag %0d answered", h, i));
            end
          end
          drain_pend[h] = 1'b0;
        end
      end

      // Observe accepted requests in lane order
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (req_valid[h] && req_ready[h]) accept(h, host_q[h].pop_front());
      end
      if (probe_start >= 0 && probe_latency < 0 && rd_valid[1][0]) begin
        probe_latency = cycle - probe_start;
      end
      if (wb_valid && wb_ready) begin
        void'(wb_q.pop_front());
        wb_accepted++;
        ops_expected += 2;
      end

      // Observe pops, releases, responses and records
      for (int p = 0; p < NUM_AXI; p++) begin
        for (int s = 0; s < NUM_SRC; s++) begin
          if (rd_pop[p][s]) mem_issue(p, s, rd_head[p][s], 1'b1);
          if (wr_pop[p][s]) mem_issue(p, s, wr_head[p][s], 1'b0);
        end
        if (rrb_release_valid[p]) begin
          releases_seen++;
          if (!rrb_busy[p][rrb_release_slot[p]])
            fail($sformatf("port %0d released a free slot", p));
          rrb_busy[p][rrb_release_slot[p]] = 1'b0;
        end
      end
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (rsp_valid[h] && rsp_ready[h]) begin
          if (rsp_allow[h] > 0) rsp_allow[h]--;
          check_rsp(h, rsp[h]);
        end
        if (rsp_valid[h] && fail_stop[h])
          fail($sformatf("host %0d response valid in fail-stop", h));
        // Model a release queue that gives one a cycle, to measure the stimulus
        begin
          int marks;
          marks = int'(u_dut.lane_take[h] && u_dut.lane_err[h] && u_dut.lane_op[h] != REQ_RD &&
                       u_dut.lane_op[h] != REQ_RD_OWN) + int'(u_dut.rel_push[h]);
          if (marks == 2) release_doubles[h]++;
          release_backlog[h] += marks - int'(release_backlog[h] > 0);
          if (fail_stop[h]) release_backlog[h] = 0;
          if (release_backlog[h] > release_backlog_peak[h])
            release_backlog_peak[h] = release_backlog[h];
        end
        if (wdb_release_valid[h]) begin
          wdb_releases[h]++;
          if (!wdb_release_pend[h][wdb_release_slot[h]]) fail("unexpected WDB release");
          wdb_release_pend[h][wdb_release_slot[h]] = 1'b0;
          wdb_busy[h][wdb_release_slot[h]] = 1'b0;
        end
        if (err_valid[h]) begin
          timeouts_seen++;
          if (err[h].code != ER_TIMEOUT) fail("record is not a timeout");
          if (!exp_live[h][err[h].tag] || !exp_held[h][err[h].tag]) begin
            fail($sformatf("host %0d timeout for tag %0d that was not held", h, err[h].tag));
          end
        end
      end

      // Count the line-check cases that the directed tests aim at
      for (int l = 0; l < NUM_SRC; l++) begin
        if (u_dut.u_check.s2_valid_r[l]) begin
          if (u_dut.u_check.peer_any_r[l]) peer_hits++;
          else if (u_dut.u_check.older_any_r[l]) older_hits++;
          if (!u_dut.u_check.peer_any_r[l] && |(u_dut.pred_vec[l] & u_dut.done_now)) bypass_hits++;
        end
      end

      // Count line work that ends as a request of its line is taken (stage 0)
      // or written and compared (stage 1)
      if (u_dut.done_now != '0) begin
        for (int i = 0; i < TRACKERS; i++) begin
          if (u_dut.done_now[i] && u_dut.matchable[i]) begin
            for (int l = 0; l < NUM_SRC; l++) begin
              if (u_dut.lane_take[l] && !u_dut.lane_err[l] &&
                  u_dut.lane_dline[l] == u_dut.dline_r[i]) begin
                take_hits++;
              end
              if (u_dut.s1_line[l] && u_dut.s1_dline_r[l] == u_dut.dline_r[i]) write_hits++;
            end
          end
        end
      end
    end

    // Drive requests
    for (int h = 0; h < NUM_HOSTS; h++) begin
      req_valid[h] <= host_enable[h] && host_q[h].size() > 0;
      if (host_q[h].size() > 0) begin
        req[h].drain <= host_q[h][0].drain;
        req[h].shared <= host_q[h][0].shared;
        req[h].shx <= '0;
        req[h].op <= req_op_e'(host_q[h][0].op);
        req[h].tag <= host_q[h][0].tag;
        req[h].dline <= host_q[h][0].dline;
        req[h].wdb_slot <= host_q[h][0].wdb;
        req[h].err <= dec_err_e'(host_q[h][0].err);
      end
      // A host with a response budget takes exactly that many responses
      if (rsp_allow[h] >= 0) rsp_ready[h] <= rsp_allow[h] > 0;
      else rsp_ready[h] <= ($urandom_range(0, 99) < rsp_ready_pct);
    end
    wb_valid <= wb_q.size() > 0;
    if (wb_q.size() > 0) wb_dline <= wb_q[0];

    // Memory takes at most one read and one write per port
    for (int p = 0; p < NUM_AXI; p++) begin
      int choice;
      rd_want[p] <= '0;
      wr_want[p] <= '0;
      if ($urandom_range(0, 99) < pop_pct && free_slots(p) > 0) begin
        choice = pop_source >= 0 ? pop_source : int'($urandom_range(0, NUM_SRC - 1));
        rd_want[p][choice] <= 1'b1;
      end
      if ($urandom_range(0, 99) < pop_pct) begin
        choice = pop_source >= 0 ? pop_source : int'($urandom_range(0, NUM_SRC - 1));
        wr_want[p][choice] <= 1'b1;
      end
    end

    // Memory completes one read and one write per port, in any order
    for (int p = 0; p < NUM_AXI; p++) begin
      int pick;
      int count;
      mem_op_t op;
      rd_done_valid[p] <= 1'b0;
      wr_done_valid[p] <= 1'b0;
      pick  = -1;
      count = 0;
      for (int i = 0; i < rd_pend[p].size(); i++) begin
        if (rd_pend[p][i].due <= cycle && !held(rd_pend[p][i].dline)) begin
          count++;
          if ($urandom_range(1, count) == 1) pick = i;
        end
      end
      if (pick >= 0 && rst_n) begin
        op = rd_pend[p][pick];
        rd_pend[p].delete(pick);
        trk_issued[op.trk]   = 1'b0;
        rrb_data[p][op.slot] = mem_read(op.dline);
        if (trace_line == op.dline)
          $display("TRACE %0d read done trk %0d value %h", cycle, op.trk, rrb_data[p][op.slot]);
        rrb_pois[p][op.slot] = mem_poison.exists(op.dline);
        rd_done_valid[p] <= 1'b1;
        rd_done[p].trk <= op.trk;
        rd_done[p].rrb_slot <= op.slot;
        rd_done[p].corrected <= 1'b0;
        if (err_line.exists(op.dline)) rd_done[p].status <= RSP_ERROR;
        else if (mem_poison.exists(op.dline)) rd_done[p].status <= RSP_POISON;
        else rd_done[p].status <= RSP_OK;
      end
      pick  = -1;
      count = 0;
      for (int i = 0; i < wr_pend[p].size(); i++) begin
        if (wr_pend[p][i].due <= cycle && !held(wr_pend[p][i].dline)) begin
          count++;
          if ($urandom_range(1, count) == 1) pick = i;
        end
      end
      if (pick >= 0 && rst_n) begin
        op = wr_pend[p][pick];
        wr_pend[p].delete(pick);
        trk_issued[op.trk] = 1'b0;
        mem[op.dline] = op.value;
        if (trace_line == op.dline)
          $display("TRACE %0d write done trk %0d value %h data %0d", cycle, op.trk, op.value, op.data);
        if (op.poison) mem_poison[op.dline] = 1'b1;
        else if (mem_poison.exists(op.dline)) mem_poison.delete(op.dline);
        if (op.data && coh_retry[op.trk]) coh_retry[op.trk] = 1'b0;
        else if (op.data) coh_data_pend[op.trk] = 1'b0;
        wr_done_valid[p] <= 1'b1;
        wr_done[p].trk   <= op.trk;
        wr_done[p].error <= err_line.exists(op.dline);
      end
    end
  end


  // Coherence stand-in: filter slices with the rule table, snoop answers
  // from host models, and order checks per line

  localparam int SET_W = $clog2(FILTER_SETS) > 0 ? $clog2(FILTER_SETS) : 1;
  localparam int COH_LATENCY = 3;

  typedef struct {
    int       due;
    coh_req_t req;
  } coh_look_t;

  typedef struct {
    int          due;
    snoop_done_t done;
  } coh_answer_t;

  typedef struct {
    int h;
    int t;
    bit rd_req;
    bit go;
    bit passed;
  } coh_entry_t;

  // Filter ways of every slice and set
  bit fw_valid[NUM_AXI][FILTER_SETS][FILTER_WAYS];
  dline_t fw_line[NUM_AXI][FILTER_SETS][FILTER_WAYS];
  bit [NUM_HOSTS-1:0] fw_holders[NUM_AXI][FILTER_SETS][FILTER_WAYS];
  bit fw_excl[NUM_AXI][FILTER_SETS][FILTER_WAYS];
  bit fw_evicting[NUM_AXI][FILTER_SETS][FILTER_WAYS];
  int fw_pointer[NUM_AXI];

  coh_look_t coh_pipe[NUM_AXI][$];
  coh_answer_t coh_answers[NUM_HOSTS][$];
  coh_entry_t coh_line[dline_t][$];
  bit exp_shared[NUM_HOSTS][NUM_TAGS];
  bit exp_decided[NUM_HOSTS][NUM_TAGS];
  dline_t exp_line[NUM_HOSTS][NUM_TAGS];
  req_op_e exp_op[NUM_HOSTS][NUM_TAGS];
  logic [31:0] exp_data[NUM_HOSTS][NUM_TAGS];
  bit snoop_slot_busy[NUM_HOSTS][WDB_SNOOP_SLOTS];
  logic [31:0] snoop_slot_data[NUM_HOSTS][WDB_SNOOP_SLOTS];
  int coh_snoops_out[TRACKERS];
  bit coh_data_pend[TRACKERS];
  bit coh_victim_wait[TRACKERS];
  int coh_victim_way[TRACKERS];
  int coh_evict_pass[TRACKERS];
  int coh_evict_wait[TRACKERS];
  bit coh_lost = 1'b0;
  int coh_poison_pct = 0;
  bit coh_failed[NUM_HOSTS];
  int poison_expected = 0;
  int poison_seen = 0;
  dline_t poison_lines[$];
  dline_t trace_line = '1;
  int coh_ready_pct = 80;
  int coh_dirty_pct = 70;
  int answer_min = 4;
  int answer_max = 60;

  // What the runs saw
  int coh_lookups = 0;
  int coh_results[8];
  int coh_early = 0;
  int coh_data_writes = 0;
  int coh_stale = 0;
  int stale_seen = 0;
  int evicts_seen = 0;
  int coh_evict1 = 0;
  int failed_writes = 0;
  bit coh_retry[TRACKERS];

  // Sweep trackers and ungrant passes
  localparam int SWEEP_FIRST = EVICT_FIRST + EVICT_TRACKERS;
  bit sw_taken[TRACKERS];
  bit sw_looked[TRACKERS];
  int sw_prev_busy = 0;
  int sw_take_cycle[TRACKERS];
  int sw_join[$];
  bit leave_check = 1'b0;
  int leave_busy_seen = 0;
  int sw_host[TRACKERS];
  dline_t sw_line[TRACKERS];
  int sw_poison_pct = 0;
  int sw_offered = 0;
  int sw_takes = 0;
  int sw_lookups = 0;
  int sw_retired = 0;
  int sw_snoops = 0;
  int sw_max_busy = 0;
  int sw_last_take = -10;
  int ungrant_lookups = 0;
  int grant_tag[NUM_HOSTS][dline_t];
  bit grant_answered[NUM_HOSTS][dline_t];

  function automatic int set_of(input dline_t line);
    logic [PLINE_W-1:0] pline;
    pline = {line[DLINE_W-1:4], line[1:0]};
    return int'(pline) % FILTER_SETS;
  endfunction

  function automatic bit coh_idle();
    for (int p = 0; p < NUM_AXI; p++) if (coh_pipe[p].size() > 0 || look_valid[p]) return 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) if (coh_answers[h].size() > 0) return 1'b0;
    return 1'b1;
  endfunction

  // A shared request joins its line's order at acceptance
  function automatic void coh_accept(input int h, input host_item_t item);
    int t;
    coh_entry_t e;
    t = int'(item.tag);
    exp_shared[h][t] = 1'b1;
    exp_decided[h][t] = 1'b0;
    exp_line[h][t] = item.dline;
    if (trace_line == item.dline)
      $display("TRACE %0d accept host %0d tag %0d op %0d wdb %0d", cycle, h, t, item.op, item.wdb);
    exp_op[h][t] = req_op_e'(item.op);
    exp_data[h][t] = item.value;
    exp_status[h][t] = RSP_OK;
    // A fail-stopped port's requests are taken and dropped
    if (coh_failed[h]) return;
    e.h = h;
    e.t = t;
    e.rd_req = item.op == REQ_RD;
    e.go = 1'b0;
    e.passed = 1'b0;
    coh_line[item.dline].push_back(e);
  endfunction

  // A response leaves: the request no longer holds its line
  function automatic void coh_responded(input int h, input int t);
    dline_t line;
    line = exp_line[h][t];
    exp_shared[h][t] = 1'b0;
    if (grant_tag[h].exists(line) && grant_tag[h][line] == t) grant_answered[h][line] = 1'b1;
    if (!exp_decided[h][t]) fail($sformatf("host %0d tag %0d answered before its lookup", h, t));
    if (coh_line.exists(line)) begin
      for (int i = 0; i < coh_line[line].size(); i++) begin
        if (coh_line[line][i].h == h && coh_line[line][i].t == t) begin
          coh_line[line].delete(i);
          break;
        end
      end
    end
  endfunction

  // A tracker's own memory operation waits for its snoops and snoop data
  function automatic void coh_own_issue(input trk_id_t trk);
    if (coh_snoops_out[trk] != 0) fail($sformatf("tracker %0d issued with snoops unanswered", trk));
    if (coh_data_pend[trk]) fail($sformatf("tracker %0d issued before its snoop data write", trk));
    if (coh_victim_wait[trk]) fail($sformatf("tracker %0d issued before its victim's eviction", trk));
  endfunction

  // Snoop data and poison writes read the snooped host's slot once
  function automatic void coh_data_issue(input int s, input issue_t x, inout mem_op_t op);
    int slot;
    op.data = 1'b1;
    coh_data_writes++;
    if (!coh_data_pend[x.trk]) fail($sformatf("tracker %0d wrote snoop data it never got", x.trk));
    if (coh_snoops_out[x.trk] != 0) fail($sformatf("tracker %0d wrote data with snoops out", x.trk));
    if (x.poison) begin
      op.poison = 1'b1;
      op.value = '0;
      return;
    end
    slot = int'(x.wdb_slot) - WDB_SLOTS;
    if (slot < 0 || !snoop_slot_busy[x.wdb_host][slot]) begin
      fail($sformatf("tracker %0d reads free snoop slot %0d of host %0d", x.trk, slot, x.wdb_host));
      return;
    end
    op.value = snoop_slot_data[x.wdb_host][slot];
    snoop_slot_busy[x.wdb_host][slot] = 1'b0;
  endfunction

  // Send a snoop; an E holder may answer with new data
  function automatic bit coh_snoop(input trk_id_t trk, input int h, input bit was_e, input dline_t line);
    coh_answer_t a;
    int slot;
    a.due = cycle + answer_min + int'($urandom_range(0, answer_max - answer_min));
    a.done = '0;
    a.done.trk = trk;
    a.done.host = HOST_W'(h);
    coh_snoops_out[trk]++;
    slot = -1;
    if (coh_failed[h]) begin
      // Completed without data; the test's failed host is never E
      if (was_e) fail("a fail-stopped host held a line E");
    end else if (was_e && $urandom_range(0, 99) < coh_poison_pct / 2) begin
      // The holder's port fail-stopped: answered without data, line poisoned
      a.done.poison = 1'b1;
      coh_poison(trk, line);
    end else if (was_e && $urandom_range(0, 99) < coh_dirty_pct) begin
      for (int i = 0; i < WDB_SNOOP_SLOTS; i++) if (slot < 0 && !snoop_slot_busy[h][i]) slot = i;
    end
    if (slot >= 0) begin
      snoop_slot_busy[h][slot] = 1'b1;
      snoop_slot_data[h][slot] = $urandom;
      ref_mem[line] = snoop_slot_data[h][slot];
      if (ref_poison.exists(line)) ref_poison.delete(line);
      if (trace_line == line) $display("TRACE %0d snoop data host %0d value %h", cycle, h, ref_mem[line]);
      a.done.data = 1'b1;
      a.done.slot = snoop_slot_t'(slot);
      coh_data_pend[trk] = 1'b1;
      ops_expected++;
    end
    // Keep each host's answers in due order
    begin
      int k;
      k = coh_answers[h].size();
      while (k > 0 && coh_answers[h][k-1].due > a.due) k--;
      coh_answers[h].insert(k, a);
    end
    return slot >= 0;
  endfunction

  // A poison write goes ahead of the tracker's own operation
  function automatic void coh_poison(input trk_id_t trk, input dline_t line);
    coh_data_pend[trk] = 1'b1;
    ref_poison[line] = 1'b1;
    poison_lines.push_back(line);
    poison_expected++;
    ops_expected++;
  endfunction

  // Apply a host request's own operation as it passes the filter
  function automatic void coh_apply(input int h, input int t);
    dline_t line;
    line = exp_line[h][t];
    // A fail-stopped host's tracker past the filter still writes, unanswered
    if (coh_failed[h]) begin
      if (exp_op[h][t] == REQ_WR_PART) ref_mem[line] = merge(ref_read(line), exp_data[h][t]);
      else if (exp_op[h][t] != REQ_RD && exp_op[h][t] != REQ_RD_OWN) ref_mem[line] = exp_data[h][t];
      return;
    end
    exp_decided[h][t] = 1'b1;
    if (trace_line == line)
      $display("TRACE %0d apply host %0d tag %0d op %0d data %h ref %h", cycle, h, t, exp_op[h][t],
               exp_data[h][t], ref_read(line));
    case (exp_op[h][t])
      REQ_RD, REQ_RD_OWN: begin
        exp_value[h][t] = ref_read(line);
        exp_check[h][t] = !ref_poison.exists(line);
        exp_status[h][t] = ref_poison.exists(line) ? RSP_POISON : RSP_OK;
        ops_expected++;
      end
      REQ_WR_PART: begin
        ref_mem[line] = merge(ref_read(line), exp_data[h][t]);
        exp_status[h][t] = ref_poison.exists(line) ? RSP_ERROR : RSP_OK;
        ops_expected += 2;
      end
      default: begin
        ref_mem[line] = exp_data[h][t];
        if (ref_poison.exists(line)) ref_poison.delete(line);
        ops_expected++;
      end
    endcase
  endfunction

  // Find a way for a line with no entry: free, then a victim
  function automatic int coh_way(input int p, input int set, output int victim);
    victim = -1;
    for (int w = 0; w < FILTER_WAYS; w++) if (!fw_valid[p][set][w]) return w;
    for (int k = 0; k < FILTER_WAYS; k++) begin
      int w;
      w = (fw_pointer[p] + k) % FILTER_WAYS;
      if (!fw_evicting[p][set][w]) begin
        victim = w;
        fw_pointer[p] = (w + 1) % FILTER_WAYS;
        return -1;
      end
    end
    return -1;
  endfunction

  // Look up one request by the rule table
  function automatic coh_rsp_t coh_lookup(input int p, input coh_req_t q);
    coh_rsp_t r;
    int set;
    int w;
    int h;
    int t;
    logic [NUM_HOSTS-1:0] holders;
    bit excl;
    bit entry;
    r = '0;
    r.trk = q.trk;
    r.res = CR_GO;
    set = set_of(q.dline);
    h = int'(q.host);
    coh_lookups++;
    if (trace_line == q.dline || (trace_line == q.wait_dline && q.kind == CK_EVICT2))
      $display("TRACE %0d lookup trk %0d kind %0d host %0d tag %0d ref %h", cycle, q.trk, q.kind,
               q.host, u_dut.tag_r[q.trk], ref_read(trace_line));
    if (port_of(q.dline) != p) fail($sformatf("tracker %0d looked up on slice %0d", q.trk, p));

    // Eviction passes work on the reserved way
    if (q.kind == CK_EVICT1 || q.kind == CK_EVICT2) begin
      w = int'(q.way);
      if (32'(q.trk) < EVICT_FIRST || 32'(q.trk) >= EVICT_FIRST + EVICT_TRACKERS)
        fail($sformatf("tracker %0d is no eviction tracker", q.trk));
      if (!fw_valid[p][set][w] || !fw_evicting[p][set][w] || fw_line[p][set][w] != q.dline)
        fail($sformatf("eviction tracker %0d on a way that is not its victim", q.trk));
      if (coh_evict_wait[q.trk] != int'(q.wait_trk))
        fail($sformatf("eviction tracker %0d serves tracker %0d, expected %0d", q.trk, q.wait_trk,
                       coh_evict_wait[q.trk]));
      if (coh_lost) begin
        r.res = CR_ERROR;
        return r;
      end
      if (q.kind == CK_EVICT1) begin
        coh_evict1++;
        if (coh_evict_pass[q.trk] != 0) fail($sformatf("eviction tracker %0d first pass twice", q.trk));
        coh_evict_pass[q.trk] = 1;
        holders = fw_holders[p][set][w];
        for (int s2 = 0; s2 < NUM_HOSTS; s2++) begin
          if (holders[s2]) void'(coh_snoop(q.trk, s2, fw_excl[p][set][w], q.dline));
        end
        fw_holders[p][set][w] = '0;
        fw_excl[p][set][w] = 1'b0;
        r.snoop = holders;
        r.res = holders != '0 ? CR_SNOOP : CR_GO;
      end else begin
        if (coh_evict_pass[q.trk] != 1) fail($sformatf("eviction tracker %0d second pass first", q.trk));
        if (coh_data_pend[q.trk] || coh_snoops_out[q.trk] != 0)
          fail($sformatf("eviction tracker %0d second pass before its snoop data", q.trk));
        if (fw_holders[p][set][w] != '0) fail("second pass finds holders on the reserved way");
        if (set_of(q.wait_dline) != set || port_of(q.wait_dline) != p)
          fail("second pass installs a line of another set");
        coh_evict_pass[q.trk] = 2;
        fw_evicting[p][set][w] = 1'b0;
        if (q.wait_cancel) begin
          fw_valid[p][set][w] = 1'b0;
        end else begin
          fw_line[p][set][w] = q.wait_dline;
          fw_holders[p][set][w] = '0;
          fw_holders[p][set][w][q.wait_host] = 1'b1;
          note_grant(q.wait_dline, int'(q.wait_host), int'(u_dut.tag_r[q.wait_trk]));
          fw_excl[p][set][w] = q.wait_own;
        end
        coh_victim_wait[q.wait_trk] = 1'b0;
        set_free_valid[p] <= 1'b1;
        set_free_set[p] <= 9'(set);
        if (!q.wait_cancel) coh_apply(int'(q.wait_host), int'(u_dut.tag_r[q.wait_trk]));
      end
      return r;
    end

    if (q.kind == CK_SWEEP) return coh_sweep(p, q);
    if (q.kind == CK_UNGRANT) return coh_ungrant(p, q);
    if (32'(q.trk) >= SWEEP_FIRST) fail($sformatf("sweep tracker %0d looked up kind %0d", q.trk, q.kind));

    // Host requests pass in the order of their line
    t = int'(u_dut.tag_r[q.trk]);
    if (!coh_line.exists(q.dline) && !coh_failed[h]) begin
      fail($sformatf("lookup of tracker %0d on a line with no request", q.trk));
      return r;
    end
    begin
      int at;
      bit early;
      at = -1;
      early = 1'b0;
      // A tracker of a fail-stopped host that was already in its slice's
      // queue is looked up outside the order the testbench keeps
      if (coh_failed[h]) begin
        coh_entry_t e;
        e = '{h: h, t: t, rd_req: 1'b1, go: 1'b0, passed: 1'b0};
        coh_line[q.dline].push_front(e);
      end
      for (int i = 0; i < coh_line[q.dline].size(); i++) begin
        if (at < 0 && !coh_line[q.dline][i].passed) at = i;
      end
      if (coh_failed[h]) begin
        at = 0;
      end else if (at < 0 || coh_line[q.dline][at].h != h || coh_line[q.dline][at].t != t) begin
        fail($sformatf("host %0d tag %0d looked up out of its line's order (line %h head host %0d tag %0d)", h, t, q.dline, at >= 0 ? coh_line[q.dline][at].h : -1, at >= 0 ? coh_line[q.dline][at].t : -1));
        return r;
      end
      for (int i = 0; i < at; i++) begin
        if (!(coh_line[q.dline][i].rd_req && coh_line[q.dline][i].go && coh_line[q.dline][at].rd_req)) begin
          fail($sformatf("host %0d tag %0d looked up while host %0d tag %0d holds the line", h, t,
                         coh_line[q.dline][i].h, coh_line[q.dline][i].t));
        end
        early = 1'b1;
      end
      if (early) coh_early++;
      if (coh_lost) begin
        r.res = CR_ERROR;
        coh_results[CR_ERROR]++;
        coh_line[q.dline][at].passed = 1'b1;
        exp_decided[h][t] = 1'b1;
        exp_status[h][t] = RSP_ERROR;
        exp_check[h][t] = 1'b0;
        if (exp_write[h][t]) wdb_release_pend[h][exp_wdb[h][t]] = 1'b1;
        return r;
      end

      // Read the entry. An evicting way with no holder is no entry, but it
      // stays the line's way.
      w = -1;
      for (int k = 0; k < FILTER_WAYS; k++) begin
        if (fw_valid[p][set][k] && fw_line[p][set][k] == q.dline) w = k;
      end
      holders = w >= 0 ? fw_holders[p][set][w] : '0;
      excl = w >= 0 && fw_excl[p][set][w];
      entry = holders != '0;

      // Take a way for a new holder
      if (!entry && (q.kind == CK_RD_REQ || q.kind == CK_RD_OWN) && w < 0) begin
        int victim;
        w = coh_way(p, set, victim);
        if (w < 0) begin
          if (victim >= 0) begin
            fw_evicting[p][set][victim] = 1'b1;
            r.res = CR_VICTIM;
            r.victim = fw_line[p][set][victim];
            r.way = FILTER_WAY_W'(victim);
            coh_victim_wait[q.trk] = 1'b1;
            coh_victim_way[q.trk] = victim;
          end else begin
            r.res = CR_FULL;
          end
          coh_results[r.res]++;
          if (r.res == CR_VICTIM) coh_line[q.dline][at].passed = 1'b1;
          if (coh_failed[h]) coh_line[q.dline].delete(at);
          return r;
        end
        fw_valid[p][set][w] = 1'b1;
        fw_line[p][set][w] = q.dline;
        fw_evicting[p][set][w] = 1'b0;
        fw_holders[p][set][w] = '0;
        fw_excl[p][set][w] = 1'b0;
      end

      case (q.kind)
        CK_RD_REQ: begin
          if (excl && !holders[h]) begin
            if ($urandom_range(0, 99) < coh_poison_pct / 2) begin
              r.poison = holders;
              coh_poison(q.trk, q.dline);
            end else begin
              for (int s2 = 0; s2 < NUM_HOSTS; s2++) begin
                if (holders[s2]) void'(coh_snoop(q.trk, s2, 1'b1, q.dline));
              end
              r.snoop = holders;
            end
            fw_holders[p][set][w] = '0;
          end
          fw_holders[p][set][w][h] = 1'b1;
          note_grant(q.dline, h, t);
          fw_excl[p][set][w] = 1'b0;
        end
        CK_RD_OWN: begin
          holders[h] = 1'b0;
          for (int s2 = 0; s2 < NUM_HOSTS; s2++) begin
            if (holders[s2]) void'(coh_snoop(q.trk, s2, excl, q.dline));
          end
          r.snoop = holders;
          fw_holders[p][set][w] = '0;
          fw_holders[p][set][w][h] = 1'b1;
          note_grant(q.dline, h, t);
          fw_excl[p][set][w] = 1'b1;
        end
        CK_WRITE: begin
          if (entry) begin
            for (int s2 = 0; s2 < NUM_HOSTS; s2++) begin
              if (holders[s2]) void'(coh_snoop(q.trk, s2, excl, q.dline));
            end
            r.snoop = holders;
            fw_holders[p][set][w] = '0;
            fw_excl[p][set][w] = 1'b0;
            if (!fw_evicting[p][set][w]) fw_valid[p][set][w] = 1'b0;
          end
        end
        default: begin
          if (excl && holders == (NUM_HOSTS'(1) << h)) begin
            fw_holders[p][set][w] = '0;
            fw_excl[p][set][w] = 1'b0;
            if (!fw_evicting[p][set][w]) fw_valid[p][set][w] = 1'b0;
          end else begin
            r.res = CR_STALE;
          end
        end
      endcase
      if (r.res != CR_STALE && (r.snoop != '0 || r.poison != '0)) r.res = CR_SNOOP;
      coh_line[q.dline][at].passed = 1'b1;
      coh_line[q.dline][at].go = r.res == CR_GO;
      // A write of a fail-stopped host that was already queued still reaches memory
      if (coh_failed[h]) begin
        coh_line[q.dline].delete(at);
        coh_results[r.res]++;
        if (r.res != CR_STALE) coh_apply(h, t);
        return r;
      end
      if (r.res == CR_STALE) begin
        coh_stale++;
        exp_decided[h][t] = 1'b1;
        wdb_release_pend[h][exp_wdb[h][t]] = 1'b1;
      end else begin
        coh_apply(h, t);
      end
    end
    coh_results[r.res]++;
    return r;
  endfunction


  // Remember the request whose lookup last granted a line to a host
  function automatic void note_grant(input dline_t line, input int h, input int t);
    grant_tag[h][line] = t;
    grant_answered[h][line] = 1'b0;
  endfunction

  // A sweep tracker removes its host at the head of its line, snooping it
  function automatic coh_rsp_t coh_sweep(input int p, input coh_req_t q);
    coh_rsp_t r;
    int set;
    int w;
    int h;
    r = '0;
    r.trk = q.trk;
    r.res = CR_GO;
    set = set_of(q.dline);
    h = int'(q.host);
    sw_lookups++;
    if (32'(q.trk) < SWEEP_FIRST || 32'(q.trk) >= SWEEP_FIRST + SWEEP_TRACKERS ||
        !sw_taken[q.trk]) begin
      fail($sformatf("tracker %0d looked up as a sweep tracker", q.trk));
      return r;
    end
    if (sw_looked[q.trk]) fail($sformatf("sweep tracker %0d looked up twice", q.trk));
    sw_looked[q.trk] = 1'b1;
    if (q.dline != sw_line[q.trk] || h != sw_host[q.trk])
      fail($sformatf("sweep tracker %0d looked up line %h host %0d, took line %h host %0d", q.trk,
                     q.dline, h, sw_line[q.trk], sw_host[q.trk]));
    if (!coh_line.exists(q.dline) || coh_line[q.dline].size() == 0 ||
        coh_line[q.dline][0].h != 100 + int'(q.trk)) begin
      fail($sformatf("sweep tracker %0d looked up with line %h held ahead of it", q.trk, q.dline));
    end else begin
      coh_line[q.dline][0].passed = 1'b1;
    end
    if (coh_lost) begin
      r.res = CR_ERROR;
      coh_results[CR_ERROR]++;
      return r;
    end
    w = -1;
    for (int k = 0; k < FILTER_WAYS; k++) begin
      if (fw_valid[p][set][k] && fw_line[p][set][k] == q.dline) w = k;
    end
    if (w >= 0 && fw_holders[p][set][w][h]) begin
      // The slice poisons the line of an E holder whose port is fail-stopped
      if (fw_excl[p][set][w] && $urandom_range(0, 99) < sw_poison_pct) begin
        r.poison[h] = 1'b1;
        coh_poison(q.trk, q.dline);
      end else begin
        void'(coh_snoop(q.trk, h, fw_excl[p][set][w], q.dline));
        r.snoop[h] = 1'b1;
        sw_snoops++;
      end
      fw_holders[p][set][w][h] = 1'b0;
      fw_excl[p][set][w] = 1'b0;
      if (fw_holders[p][set][w] == '0 && !fw_evicting[p][set][w]) fw_valid[p][set][w] = 1'b0;
      r.res = CR_SNOOP;
    end
    coh_results[r.res]++;
    return r;
  endfunction

  // A cancelled read removes the grant it recorded, after its own work
  function automatic coh_rsp_t coh_ungrant(input int p, input coh_req_t q);
    coh_rsp_t r;
    int set;
    int h;
    r = '0;
    r.trk = q.trk;
    r.res = CR_GO;
    set = set_of(q.dline);
    h = int'(q.host);
    ungrant_lookups++;
    if (32'(q.trk) >= HOST_TRACKERS || !coh_failed[h])
      fail($sformatf("tracker %0d of host %0d removes its grant, not being cancelled", q.trk, h));
    if (u_dut.kind_r[q.trk] != IK_READ)
      fail($sformatf("tracker %0d removes a grant that a write never records", q.trk));
    if (trk_issued[q.trk])
      fail($sformatf("tracker %0d removes its grant while its memory work runs", q.trk));
    if (coh_snoops_out[q.trk] != 0 || coh_data_pend[q.trk])
      fail($sformatf("tracker %0d removes its grant before its snoop data", q.trk));
    if (coh_lost) begin
      r.res = CR_ERROR;
      return r;
    end
    for (int w = 0; w < FILTER_WAYS; w++) begin
      if (fw_valid[p][set][w] && fw_line[p][set][w] == q.dline && fw_holders[p][set][w][h]) begin
        fw_holders[p][set][w][h] = 1'b0;
        fw_excl[p][set][w] = 1'b0;
        if (fw_holders[p][set][w] == '0 && !fw_evicting[p][set][w]) fw_valid[p][set][w] = 1'b0;
      end
    end
    return r;
  endfunction

  // Follow sweep trackers from their take to their retirement
  always @(posedge clk) begin
    if (rst_n) begin
      int busy;
      if (sweep_trk_busy != (sw_prev_busy != 0))
        fail($sformatf("sweep trackers busy %0b with %0d taken", sweep_trk_busy, sw_prev_busy));
      if (swe_valid && swe_ready) begin
        trk_id_t k;
        k = TRK_ID_W'(u_dut.sweep_id);
        sw_takes++;
        if (cycle == sw_last_take) fail("two sweep trackers taken in one cycle");
        sw_last_take = cycle;
        if (32'(k) < SWEEP_FIRST || 32'(k) >= SWEEP_FIRST + SWEEP_TRACKERS || sw_taken[k] ||
            u_dut.valid_r[k])
          fail($sformatf("swept line taken into tracker %0d", k));
        sw_taken[k] = 1'b1;
        sw_take_cycle[k] = cycle;
        sw_looked[k] = 1'b0;
        sw_host[k] = int'(swe.host);
        sw_line[k] = swe.dline;
        sw_join.push_back(k);
      end
      busy = 0;
      for (int k = SWEEP_FIRST; k < SWEEP_FIRST + SWEEP_TRACKERS; k++) begin
        if (sw_taken[k]) busy++;
        if (u_dut.free_now[k]) begin
          sw_retired++;
          if (!sw_taken[k]) fail($sformatf("sweep tracker %0d retired, never taken", k));
          if (!sw_looked[k] && !coh_lost) fail($sformatf("sweep tracker %0d retired with no lookup", k));
          if (coh_snoops_out[k] != 0 || coh_data_pend[k])
            fail($sformatf("sweep tracker %0d retired before its snoop data", k));
          sw_taken[k] = 1'b0;
          busy--;
          if (coh_line.exists(sw_line[k])) begin
            for (int i = 0; i < coh_line[sw_line[k]].size(); i++) begin
              if (coh_line[sw_line[k]][i].h == 100 + k) begin
                coh_line[sw_line[k]].delete(i);
                break;
              end
            end
          end
        end
      end
      if (busy > sw_max_busy) sw_max_busy = busy;
      sw_prev_busy = busy;

      // The leave query answers two cycles late, so a sweep tracker of the host
      // taken four cycles ago and not yet retired keeps it busy
      if (leave_check && !leave_busy) begin
        for (int k = SWEEP_FIRST; k < SWEEP_FIRST + SWEEP_TRACKERS; k++) begin
          if (sw_taken[k] && sw_take_cycle[k] <= cycle - 4)
            fail($sformatf("leave query idle while sweep tracker %0d of the host runs", k));
        end
      end
      if (leave_busy) leave_busy_seen++;

      // A snoop that holds the leave also keeps the query busy
      if (leave_snooped && !leave_busy) fail("leave query snooped but not busy");
    end
  end

  // Join a taken sweep tracker to its line's order once every request taken
  // in the same cycle has joined, because those come first in lane order
  always @(negedge clk) begin
    while (sw_join.size() > 0) begin
      int k;
      coh_entry_t e;
      k = sw_join.pop_front();
      e = '{h: 100 + k, t: 0, rd_req: 1'b0, go: 1'b0, passed: 1'b0};
      coh_line[sw_line[k]].push_back(e);
    end
  end

  // Offer swept lines of one host, each held until it is taken
  task automatic sweep_lines(input int h, input dline_t lines[$], input int entry);
    foreach (lines[i]) begin
      @(negedge clk);
      swe_valid = 1'b1;
      swe.dline = lines[i];
      swe.host = HOST_W'(h);
      swe.shx = shx_idx_t'(entry);
      swe.leave = 1'b1;
      sw_offered++;
      @(posedge clk);
      while (!swe_ready) @(posedge clk);
    end
    @(negedge clk);
    swe_valid = 1'b0;
  endtask

  // Lines of the stand-in filter that name a host
  function automatic void held_lines(input int h, output dline_t lines[$]);
    lines.delete();
    for (int p = 0; p < NUM_AXI; p++)
    for (int set = 0; set < FILTER_SETS; set++)
    for (int w = 0; w < FILTER_WAYS; w++)
    if (fw_valid[p][set][w] && fw_holders[p][set][w][h]) lines.push_back(fw_line[p][set][w]);
  endfunction

  // Run the slices and the hosts' answers, one step per clock
  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        if (stale_wb[h]) stale_seen++;
      end
      if (evict_taken) evicts_seen++;
      if (err_valid_glob) begin
        int k[$];
        k = poison_lines.find_first_index(x) with (40'(x) == err_glob.addr);
        if (err_glob.code != ER_COH_POISON || err_glob.tag != '0 || k.size() == 0) begin
          fail($sformatf("unexpected record %0d address %h", err_glob.code, err_glob.addr));
        end else begin
          poison_lines.delete(k[0]);
          poison_seen++;
        end
      end
      if (err_drop_glob) fail("tracker record dropped");
      for (int p = 0; p < NUM_AXI; p++) begin
        if (look_valid[p] && look_ready[p]) begin
          coh_look_t l;
          l.due = cycle + COH_LATENCY;
          l.req = look[p];
          coh_pipe[p].push_back(l);
        end
      end
      // An eviction tracker taken now serves the head of the victim queue
      if (u_dut.evict_take) begin
        trk_id_t e;
        e = TRK_ID_W'(u_dut.lane_id[SRC_INTERNAL]);
        coh_evict_pass[e] = 0;
        coh_evict_wait[e] = int'(u_dut.evq_id);
      end
    end
    for (int p = 0; p < NUM_AXI; p++) begin
      res_valid[p] <= 1'b0;
      set_free_valid[p] <= 1'b0;
      look_ready[p] <= $urandom_range(0, 99) < coh_ready_pct;
      if (rst_n && coh_pipe[p].size() > 0 && coh_pipe[p][0].due <= cycle) begin
        coh_look_t l;
        l = coh_pipe[p].pop_front();
        res_valid[p] <= 1'b1;
        res[p] <= coh_lookup(p, l.req);
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      snoop_done_valid[h] <= 1'b0;
      if (rst_n && coh_answers[h].size() > 0 && coh_answers[h][0].due <= cycle) begin
        coh_answer_t a;
        a = coh_answers[h].pop_front();
        coh_snoops_out[a.done.trk]--;
        snoop_done_valid[h] <= 1'b1;
        snoop_done[h] <= a.done;
      end
    end
  end

  // Spread the lines over the filter sets through device line bits 1:0
  function automatic dline_t shared_line(input int index, input int port);
    return (dline_t'(1) << 30) | (dline_t'(index >> 2) << 4) | (dline_t'(port) << PORT_LSB) |
        dline_t'(index & 3);
  endfunction

  function automatic req_op_e random_shared_op();
    int r;
    r = int'($urandom_range(0, 9));
    if (r < 4) return REQ_RD;
    if (r < 6) return REQ_RD_OWN;
    if (r < 7) return REQ_WR_FULL;
    if (r < 8) return REQ_WR_PART;
    return REQ_WB;
  endfunction

  function automatic void coh_report(input string what);
    $display("[%0d] %s: %0d lookups, go %0d snoop %0d stale %0d victim %0d full %0d, %0d early reads, %0d data writes, %0d evictions",
             cycle, what, coh_lookups, coh_results[CR_GO], coh_results[CR_SNOOP],
             coh_results[CR_STALE], coh_results[CR_VICTIM], coh_results[CR_FULL], coh_early,
             coh_data_writes, evicts_seen);
    if (stale_seen != coh_stale) fail($sformatf("%0d stale pulses for %0d stale results", stale_seen, coh_stale));
    if (evicts_seen != coh_evict1) fail($sformatf("%0d evictions taken, %0d first passes", evicts_seen, coh_evict1));
    for (int i = 0; i < TRACKERS; i++) begin
      if (coh_snoops_out[i] != 0 || coh_data_pend[i] || coh_victim_wait[i])
        fail($sformatf("tracker %0d left snoops, data or a victim behind", i));
    end
  endfunction

  // Cycles from a request's handshake to its read at the head of a ready list
  task automatic idle_read(input bit shared, input int index, output int latency);
    int taken;
    int start;
    taken = accepted[0];
    send(0, REQ_RD, shared ? shared_line(index, 1) : host_line(0, index, 1), DE_NONE, shared);
    while (accepted[0] == taken) @(posedge clk);
    start = cycle - 1;
    while (!rd_valid[1][0]) @(posedge clk);
    latency = cycle - start;
    drain_all("idle read");
  endtask

  // The failed host never holds a line E, so it reads and writes uncached
  function automatic req_op_e host2_op();
    int r;
    r = int'($urandom_range(0, 3));
    return r == 0 ? REQ_WR_FULL : r == 1 ? REQ_WR_PART : REQ_RD;
  endfunction

  // A host with shared reads and writes fail-stops; its trackers retire and the other
  // hosts' requests to the same lines go on
  task automatic test_shared_failstop();
    int start;
    for (int i = 0; i < 1200; i++) begin
      int h;
      h = int'($urandom_range(0, NUM_HOSTS - 1));
      send(h, h == 2 ? host2_op() : random_shared_op(),
           shared_line(int'($urandom_range(0, 11)), int'($urandom_range(0, 3))), DE_NONE, 1'b1);
      if ($urandom_range(0, 2) == 0) @(posedge clk);
    end
    wait_cycles(200);
    $display("[%0d] shared fail-stop: host 2 stops with %0d live requests", cycle, live_count(2));
    if (live_count(2) == 0) fail("host 2 has nothing outstanding at its fail-stop");
    fail_stop[2] <= 1'b1;
    host_enable[2] = 1'b0;
    coh_failed[2] = 1'b1;
    foreach (coh_line[line]) begin
      for (int i = coh_line[line].size() - 1; i >= 0; i--) begin
        if (coh_line[line][i].h == 2) coh_line[line].delete(i);
      end
    end
    @(posedge clk);
    failed[2] = 1'b1;
    start = cycle;
    while (host_busy[2] && cycle - start < 20000) @(posedge clk);
    $display("MEASURE shared_failstop_retire %0d cycles", cycle - start);
    $display("MEASURE shared_failstop_writes %0d operations on the internal lists", failed_writes);
    if (failed_writes == 0) fail("no write of the failed host went on after its fail-stop");
    if (host_busy[2]) fail("host 2 trackers never retire");

    // The other hosts finish, then host 2 restarts
    while (host_q[2].size() > 0) void'(host_q[2].pop_front());
    for (int i = 0; i < NUM_TAGS; i++) begin
      exp_live[2][i] = 1'b0;
      exp_shared[2][i] = 1'b0;
      tag_busy[2][i] = 1'b0;
    end
    for (int i = 0; i < WDB_SLOTS; i++) begin
      wdb_busy[2][i] = 1'b0;
      wdb_release_pend[2][i] = 1'b0;
    end
    while (!all_quiet()) @(posedge clk);
    ops_expected = ops_issued;
    fail_stop[2] <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    failed[2] = 1'b0;
    coh_failed[2] = 1'b0;
    host_enable[2] = 1'b1;
    for (int i = 0; i < 400; i++) begin
      int h;
      h = int'($urandom_range(0, NUM_HOSTS - 1));
      send(h, h == 2 ? host2_op() : random_shared_op(),
           shared_line(int'($urandom_range(0, 11)), int'($urandom_range(0, 3))), DE_NONE, 1'b1);
    end
    drain_all("shared fail-stop");
    coh_report("shared fail-stop");
  endtask

  // A snoop data write times out: code 6, then the line is written poisoned
  // once the late B response is in, and the read behind it gets POISON
  task automatic test_shared_timeout();
    dline_t line;
    int t;
    int k;
    line = shared_line(5, 1);
    coh_dirty_pct = 100;
    send(0, REQ_RD_OWN, line, DE_NONE, 1'b1);
    drain_all("owner");
    cfg.trk_timeout = 16'd2;
    hold_line[line] = 1'b1;
    send(1, REQ_RD, line, DE_NONE, 1'b1);
    t = -1;
    while (t < 0) begin
      @(posedge clk);
      for (int i = 0; i < NUM_TAGS; i++) begin
        if (exp_live[1][i] && exp_shared[1][i] && exp_line[1][i] == line) t = i;
      end
    end
    exp_held[1][t] = 1'b1;
    while (!exp_decided[1][t]) @(posedge clk);
    if (ops_expected != ops_issued + 2) fail("the read snooped no dirty data");
    exp_status[1][t] = RSP_POISON;
    exp_check[1][t] = 1'b0;
    ref_poison[line] = 1'b1;
    ops_expected++;
    k = -1;
    for (int i = 0; i < HOST_TRACKERS; i++) begin
      if (u_dut.valid_r[i] && u_dut.host_r[i] == 2'd1 && u_dut.dline_r[i] == line) k = i;
    end
    coh_retry[k] = 1'b1;
    wait_cycles(2000);
    $display("MEASURE shared_data_timeouts %0d records target 1", timeouts_seen);
    if (timeouts_seen != 1) fail($sformatf("%0d timeout records", timeouts_seen));
    if (!exp_live[1][t]) fail("the read was answered while its snoop data write was held");
    hold_line.delete(line);
    drain_all("data timeout");
    cfg.trk_timeout = '0;
    if (coh_retry[k]) fail("the timed-out data write never completed");
  endtask

  // Coherence lost: every shared request gets an ERROR response
  task automatic test_shared_lost();
    coh_lost = 1'b1;
    for (int i = 0; i < 600; i++) begin
      int h;
      h = int'($urandom_range(0, NUM_HOSTS - 1));
      send(h, random_shared_op(), shared_line(int'($urandom_range(0, 15)), int'($urandom_range(0, 3))),
           DE_NONE, 1'b1);
      if (i % 5 == 0) send(h, random_op(), host_line(h, int'($urandom_range(0, 15)), 0));
      if ($urandom_range(0, 2) == 0) @(posedge clk);
    end
    drain_all("lost");
    coh_report("lost");
    $display("MEASURE lost_errors %0d lookups target 1", coh_results[CR_ERROR]);
    if (coh_results[CR_ERROR] == 0) fail("no ERROR result");
  endtask

  // E holders lost to a fail-stop: the line is written poisoned first
  task automatic test_shared_poison();
    coh_poison_pct = 60;
    test_shared(16, 2000, 1'b0);
    $display("MEASURE poison_records %0d records target %0d", poison_seen, poison_expected);
    if (poison_expected == 0) fail("no poison write");
    if (poison_seen != poison_expected) fail($sformatf("%0d poison records for %0d poison writes",
                                                       poison_seen, poison_expected));
  endtask

  // Hosts share a few lines with every kind of request
  task automatic test_shared(input int lines, input int count, input bit reads_only);
    int private_latency;
    int shared_latency;
    coh_ready_pct = 100;
    idle_read(1'b0, 900, private_latency);
    idle_read(1'b1, 900, shared_latency);
    $display("MEASURE idle_read_private %0d cycles", private_latency);
    $display("MEASURE idle_read_shared %0d cycles, %0d more than private", shared_latency,
             shared_latency - private_latency);
    coh_ready_pct = 80;
    for (int i = 0; i < count; i++) begin
      int h;
      int kind;
      h = int'($urandom_range(0, NUM_HOSTS - 1));
      kind = int'($urandom_range(0, 19));
      if (kind == 0 && !reads_only) begin
        wb_q.push_back(shared_line(int'($urandom_range(0, lines - 1)), int'($urandom_range(0, 3))));
      end else if (kind == 1 && !reads_only) begin
        send(h, random_op(), host_line(h, int'($urandom_range(0, 15)), int'($urandom_range(0, 3))));
      end else begin
        send(h, reads_only ? REQ_RD : random_shared_op(),
             shared_line(int'($urandom_range(0, lines - 1)), int'($urandom_range(0, 3))), DE_NONE,
             1'b1);
      end
      if ($urandom_range(0, 2) == 0) @(posedge clk);
      if (i % 1000 == 999) $display("[%0d] shared: %0d requests queued", cycle, i + 1);
    end
    drain_all("shared");
    coh_report("shared");
    $display("MEASURE shared_early_reads %0d count target 1", coh_early);
    $display("MEASURE shared_evictions %0d count target 1", evicts_seen);
    if (reads_only && coh_early == 0) fail("no read entered the queue behind a read");
    if (coh_lookups == 0) fail("no lookup");
    if (!reads_only && (coh_results[CR_SNOOP] == 0 || coh_data_writes == 0 || coh_stale == 0))
      fail("no snoop, snoop data write or stale write-back");
    if (evicts_seen == 0) fail("no eviction");
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog expired in test %s", test_name);
      for (int i = 0; i < TRACKERS; i++) begin
        if (u_dut.valid_r[i]) begin
          $display("  tracker %0d line %h m%0d c%0d r%0d shared %0d active %0d next %0d/%0d pred_live %0d snoop %b",
                   i, u_dut.dline_r[i], u_dut.mstate_r[i], u_dut.cstate_r[i], u_dut.rstate_r[i],
                   u_dut.shared_r[i], u_dut.active_r[i], u_dut.next_valid_r[i], u_dut.next_r[i],
                   u_dut.pred_live_r[i], u_dut.snoop_r[i]);
        end
      end
      $display("TEST FAILED");
      $error("watchdog");
      $finish;
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Queue a request with a free tag and, for writes, a free WDB slot
  task automatic send(input int h, input req_op_e op, input dline_t line,
                      input dec_err_e error = DE_NONE, input bit shared = 1'b0);
    host_item_t item;
    int t;
    int w;
    t = -1;
    while (t < 0) begin
      for (int i = 0; i < NUM_TAGS; i++) begin
        if (t < 0 && !tag_busy[h][i]) t = i;
      end
      if (t < 0) @(posedge clk);
    end
    tag_busy[h][t] = 1'b1;
    w = 0;
    if (op != REQ_RD && op != REQ_RD_OWN) begin
      w = -1;
      while (w < 0) begin
        for (int i = 0; i < WDB_SLOTS; i++) begin
          if (w < 0 && !wdb_busy[h][i]) w = i;
        end
        if (w < 0) @(posedge clk);
      end
      wdb_busy[h][w] = 1'b1;
      wdb_data[h][w] = $urandom;
    end
    item = '0;
    item.op = op;
    item.shared = shared;
    item.err = error;
    item.dline = line;
    item.tag = tag_t'(t);
    item.wdb = wdb_idx_t'(w);
    item.value = wdb_data[h][w];
    host_q[h].push_back(item);
  endtask

  task automatic send_drain(input int h);
    host_item_t item;
    item = '0;
    item.drain = 1'b1;
    host_q[h].push_back(item);
  endtask

  function automatic int live_count(input int h);
    int n;
    n = 0;
    for (int i = 0; i < NUM_TAGS; i++) if (exp_live[h][i]) n++;
    return n;
  endfunction

  function automatic bit all_quiet();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (host_q[h].size() > 0 && host_enable[h]) return 1'b0;
      if (!failed[h] && live_count(h) > 0) return 1'b0;
    end
    for (int p = 0; p < NUM_AXI; p++) begin
      if (rd_pend[p].size() > 0 || wr_pend[p].size() > 0) return 1'b0;
    end
    return wb_q.size() == 0 && int_busy == '0 && coh_idle();
  endfunction

  // Wait for every request to finish, then check that nothing is left behind
  task automatic drain_all(input string what);
    $display("[%0d] %s: waiting for outstanding requests", cycle, what);
    while (!all_quiet()) @(posedge clk);
    wait_cycles(40);
    for (int p = 0; p < NUM_AXI; p++) begin
      for (int i = 0; i < RRB_SLOTS; i++) begin
        if (rrb_busy[p][i]) fail($sformatf("port %0d RRB slot %0d never released", p, i));
        rrb_busy[p][i] = 1'b0;
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (host_busy[h] && !failed[h]) fail($sformatf("host %0d still busy", h));
      for (int i = 0; i < WDB_SLOTS; i++) begin
        if (wdb_release_pend[h][i]) fail($sformatf("host %0d WDB slot %0d never released", h, i));
      end
      if (drain_pend[h]) fail($sformatf("host %0d drain never completed", h));
    end
    if (ops_issued != ops_expected) begin
      fail($sformatf("memory saw %0d operations, expected %0d", ops_issued, ops_expected));
    end
    $display("[%0d] %s: done, %0d responses, %0d memory operations", cycle, what, responses,
             ops_issued);
  endtask

  function automatic dline_t host_line(input int h, input int index, input int port);
    dline_t line;
    line = dline_t'(h) << 20;
    line |= dline_t'(index) << 4;
    line |= dline_t'(port) << PORT_LSB;
    return line;
  endfunction

  function automatic req_op_e random_op();
    int r;
    r = int'($urandom_range(0, 2));
    return req_op_e'(r);
  endfunction

  // Back-to-back requests of one host to one line
  task automatic test_chain();
    req_op_e seq[5] = '{REQ_WR_FULL, REQ_WR_PART, REQ_RD, REQ_WR_PART, REQ_RD};
    for (int round = 0; round < 120; round++) begin
      int h;
      dline_t line;
      h = round % NUM_HOSTS;
      line = host_line(h, round % 6, round % NUM_AXI);
      if (round % 3 == 0) begin
        foreach (seq[i]) send(h, seq[i], line);
      end else begin
        for (int i = 0; i < 4; i++) send(h, random_op(), line);
      end
      if (round % 10 == 9) $display("[%0d] chain: %0d rounds queued", cycle, round + 1);
      wait_cycles(int'($urandom_range(0, 8)));
    end
    drain_all("chain");
    $display("MEASURE chain_pipeline_hits %0d count target 1", older_hits);
    if (older_hits == 0) fail("no request matched one still in the allocation pipeline");
  endtask

  // Requests of several sources to one line in one cycle
  task automatic test_same_cycle();
    for (int round = 0; round < 100; round++) begin
      dline_t line;
      line = host_line(0, round % 4, round % NUM_AXI);
      while (host_q[0].size() != 0 || host_q[1].size() != 0 || host_q[2].size() != 0 ||
             wb_q.size() != 0) begin
        @(posedge clk);
      end
      @(posedge clk);
      for (int h = 0; h < 3; h++) begin
        if ($urandom_range(0, 3) != 0) send(h, random_op(), line);
      end
      wb_q.push_back(line);
      if (round % 25 == 24) $display("[%0d] same cycle: %0d rounds", cycle, round + 1);
      wait_cycles(int'($urandom_range(0, 5)));
    end
    drain_all("same cycle");
    $display("MEASURE same_cycle_hits %0d count target 1", peer_hits);
    if (peer_hits == 0) fail("no same-cycle allocation matched another");
  endtask

  // A second request meets the first as its memory work ends
  task automatic test_bypass();
    fixed_lat = 6;
    pop_pct = 100;
    pop_source = 1;
    rsp_ready_pct = 100;
    // Step the offset every second round, so both first operations meet it
    for (int round = 0; round < 192; round++) begin
      dline_t line;
      line = host_line(1, round % 8, round % NUM_AXI);
      send(1, (round % 2 != 0) ? REQ_WR_FULL : REQ_WR_PART, line);
      wait_cycles(4 + (round / 2) % 24);
      send(1, (round % 3 != 0) ? REQ_RD : REQ_WR_PART, line);
      if (round % 32 == 31) $display("[%0d] bypass: %0d rounds", cycle, round + 1);
      wait_cycles(30);
    end
    drain_all("bypass");
    $display("MEASURE bypass_take_hits %0d count target 1", take_hits);
    $display("MEASURE bypass_write_hits %0d count target 1", write_hits);
    $display("MEASURE bypass_hits %0d count target 1", bypass_hits);
    if (take_hits == 0) fail("no line work ended as a request of its line was taken");
    if (write_hits == 0) fail("no line work ended as a request of its line was compared");
    if (bypass_hits == 0) fail("no completion met a line match in the same cycle");
  endtask

  // A host at its limit is held, and the others keep their reservation
  task automatic test_limits();
    int expect_count[NUM_HOSTS];
    int shared_left;
    hold_all = 1'b1;
    for (int h = 0; h < NUM_HOSTS; h++) host_enable[h] = 1'b0;
    shared_left = HOST_TRACKERS - NUM_HOSTS * HOST_RESERVED;
    foreach (expect_count[h]) expect_count[h] = 0;

    // Fill host 0, then host 2, then the other two
    for (int step = 0; step < 4; step++) begin
      int h;
      int want;
      int shared_use;
      h = (step == 0) ? 0 : (step == 1) ? 2 : (step == 2) ? 1 : 3;
      host_enable[h] = 1'b1;
      for (int i = 0; i < 250; i++) send(h, REQ_RD, host_line(h, i, i % NUM_AXI));
      wait_cycles(400);
      shared_use = shared_left < HOST_CAP - HOST_RESERVED ? shared_left : HOST_CAP - HOST_RESERVED;
      want = HOST_RESERVED + shared_use;
      shared_left -= shared_use;
      expect_count[h] = want;
      $display("[%0d] limits: host %0d holds %0d trackers, expected %0d", cycle, h, accepted[h],
               want);
      $display("MEASURE host%0d_trackers %0d trackers target %0d", h, accepted[h], want);
      if (accepted[h] != want) fail($sformatf("host %0d holds %0d trackers", h, accepted[h]));
      if (req_ready[h]) fail($sformatf("host %0d still ready at its limit", h));
    end
    for (int i = 0; i < SCRUB_TRACKERS + 2; i++) wb_q.push_back(host_line(3, 300 + i, i % NUM_AXI));
    wait_cycles(50);
    if (wb_accepted != SCRUB_TRACKERS) fail($sformatf("%0d write-backs taken", wb_accepted));
    for (int h = 0; h < NUM_HOSTS; h++) begin
      while (host_q[h].size() > 0) begin
        host_item_t item;
        item = host_q[h].pop_back();
        tag_busy[h][item.tag] = 1'b0;
      end
    end
    hold_all = 1'b0;
    drain_all("limits");
  endtask

  // Many lines, random latency, responses out of order
  task automatic test_ooo();
    int start;
    int latency;
    int total;

    // Measure one read from idle
    send(0, REQ_RD, host_line(0, 1, 1));
    wait_cycles(20);
    latency = probe_latency;
    $display("MEASURE alloc_latency %0d cycles target 3", latency);
    if (latency < 0 || latency > 3) fail("allocation and line check over budget");
    drain_all("idle read");

    // Measure the allocation rate of four hosts
    lat_min = 2;
    lat_max = 6;
    rsp_ready_pct = 100;
    total = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      total -= accepted[h];
      host_enable[h] = 1'b0;
      for (int i = 0; i < 120; i++) send(h, REQ_RD, host_line(h, 2000 + i, i % NUM_AXI));
    end
    @(posedge clk);
    for (int h = 0; h < NUM_HOSTS; h++) host_enable[h] = 1'b1;
    start = cycle;
    wait_cycles(100);
    for (int h = 0; h < NUM_HOSTS; h++) total += accepted[h];
    $display("MEASURE alloc_rate %0.2f requests/cycle target 4.00", real'(total) / 100.0);
    if (total < 4 * 90) fail("allocation rate too low");
    drain_all("rate");

    // Random traffic over many lines
    lat_min = 3;
    lat_max = 120;
    rsp_ready_pct = 60;
    for (int i = 0; i < 2000; i++) begin
      int h;
      h = int'($urandom_range(0, NUM_HOSTS - 1));
      send(h, random_op(), host_line(h, int'($urandom_range(0, 400)), int'($urandom_range(0, 3))));
      if (i % 500 == 499) $display("[%0d] out of order: %0d requests queued", cycle, i + 1);
      if ($urandom_range(0, 3) == 0) @(posedge clk);
    end
    drain_all("out of order");
  endtask

  // Issued requests time out, answer at once and keep the tracker
  task automatic test_timeout();
    dline_t lines[8];
    cfg.trk_timeout = 16'd2;
    foreach (lines[i]) begin
      lines[i] = host_line(i % NUM_HOSTS, 50 + i, i % NUM_AXI);
      hold_line[lines[i]] = 1'b1;
    end
    foreach (lines[i])
      send(i % NUM_HOSTS, (i % 3 == 0) ? REQ_WR_PART : (i % 3 == 1) ? REQ_RD : REQ_WR_FULL,
           lines[i]);
    for (int i = 0; i < 200; i++) begin
      int h;
      h = int'($urandom_range(0, NUM_HOSTS - 1));
      send(h, random_op(), host_line(h, int'($urandom_range(0, 40)), int'($urandom_range(0, 3))));
    end
    $display("[%0d] timeout: waiting for the timeouts", cycle);
    wait_cycles(3000);
    $display("MEASURE timeouts %0d records target 8", timeouts_seen);
    if (timeouts_seen != 8) fail($sformatf("%0d timeout records", timeouts_seen));
    if (host_busy == '0) fail("timed-out trackers freed before their responses");

    // Late responses release the trackers
    foreach (lines[i]) hold_line.delete(lines[i]);
    for (int i = 0; i < 8; i++) send(i % NUM_HOSTS, REQ_RD, lines[i]);
    drain_all("timeout");
    cfg.trk_timeout = '0;
  endtask

  // Error requests answer at once and free their WDB slots
  task automatic test_error();
    for (int i = 0; i < 6; i++) err_line[host_line(1, 600+i, i%NUM_AXI)] = 1'b1;
    for (int i = 0; i < 6; i++) begin
      mem_poison[host_line(2, 700+i, i%NUM_AXI)] = 1'b1;
      ref_poison[host_line(2, 700+i, i%NUM_AXI)] = 1'b1;
    end
    for (int i = 0; i < 600; i++) begin
      int h;
      int kind;
      h = int'($urandom_range(0, NUM_HOSTS - 1));
      kind = int'($urandom_range(0, 9));
      if (kind < 4) begin
        send(h, random_op(), host_line(h, i, i % NUM_AXI), DE_UNMAPPED);
      end else if (kind < 6) begin
        send(1, random_op(), host_line(1, 600 + (i % 6), i % 6 % NUM_AXI));
      end else if (kind < 8) begin
        send(2, random_op(), host_line(2, 700 + (i % 6), i % 6 % NUM_AXI));
      end else begin
        send(h, random_op(), host_line(h, i % 20, i % NUM_AXI));
      end
      if (i % 200 == 199) $display("[%0d] error: %0d requests queued", cycle, i + 1);
    end
    drain_all("error");
  endtask

  // Drain markers complete after the requests before them
  task automatic test_drain();
    lat_max = 200;
    for (int round = 0; round < 30; round++) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        for (int i = 0; i < int'($urandom_range(0, 12)); i++) begin
          send(h, random_op(), host_line(h, int'($urandom_range(0, 30)), int'($urandom_range(0, 3))
               ));
        end
        if ($urandom_range(0, 1) == 0) begin
          while (drain_pend[h]) @(posedge clk);
          send_drain(h);
        end
      end
      wait_cycles(int'($urandom_range(0, 60)));
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      send_drain(h);
      while (drain_pend[h] || host_q[h].size() != 0) @(posedge clk);
    end
    drain_all("drain");
    $display("MEASURE drains %0d markers target 1", drains_done);
    if (drains_done == 0) fail("no drain completed");
  endtask

  // Host 2 fail-stops with a write issued and a read chained behind it
  task automatic test_failstop();
    dline_t line;
    int start;
    int waiting;
    line = host_line(2, 5, 1);
    hold_line[line] = 1'b1;
    send(2, REQ_WR_FULL, line);
    send(2, REQ_RD, line);
    send(2, REQ_WR_PART, line);
    wb_q.push_back(line);
    for (int i = 0; i < 40; i++) send(2, random_op(), host_line(2, 100 + i, i % NUM_AXI));
    for (int i = 0; i < 300; i++) begin
      int h;
      h = (i % 3 == 0) ? 0 : (i % 3 == 1) ? 1 : 3;
      send(h, random_op(), host_line(h, int'($urandom_range(0, 60)), int'($urandom_range(0, 3))));
    end
    wait_cycles(60);
    $display("[%0d] fail-stop: host 2 stops with %0d live requests", cycle, live_count(2));
    waiting = 0;
    for (int i = 0; i < HOST_TRACKERS; i++) begin
      if (u_dut.valid_r[i] && u_dut.host_r[i] == 2'd2 && u_dut.mstate_r[i] == 3'd1) waiting++;
    end
    $display("MEASURE failstop_chained %0d trackers target 1", waiting);
    if (waiting == 0) fail("no chained tracker of host 2 at the fail-stop");
    fail_stop[2] <= 1'b1;
    host_enable[2] = 1'b0;
    @(posedge clk);
    failed[2] = 1'b1;
    start = cycle;
    wait_cycles(200);
    hold_line.delete(line);
    while (host_busy[2]) @(posedge clk);
    $display("MEASURE failstop_retire %0d cycles target 400", cycle - start);
    if (cycle - start > 400) fail("host 2 trackers retire late");

    // Forget host 2's lines and state, then restart it
    while (host_q[2].size() > 0) void'(host_q[2].pop_front());
    for (int i = 0; i < NUM_TAGS; i++) begin
      exp_live[2][i] = 1'b0;
      tag_busy[2][i] = 1'b0;
    end
    for (int i = 0; i < WDB_SLOTS; i++) begin
      wdb_busy[2][i] = 1'b0;
      wdb_release_pend[2][i] = 1'b0;
    end
    drain_pend[2] = 1'b0;
    fail_stop[2] <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    failed[2] = 1'b0;
    host_enable[2] = 1'b1;
    while (!all_quiet()) @(posedge clk);
    ops_expected = ops_issued;
    for (int i = 0; i < 200; i++) send(2, random_op(), host_line(2, 1000 + (i % 30), i % NUM_AXI));
    drain_all("fail-stop");
  endtask

  // Partial writes to one AXI port with few RRB slots
  task automatic test_pwrite_port();
    rrb_limit = 4;
    for (int i = 0; i < 600; i++) begin
      int h;
      h = i % NUM_HOSTS;
      send(h, REQ_WR_PART, host_line(h, int'($urandom_range(0, 10)), 0));
      if (i % 7 == 0) wb_q.push_back(host_line(h, int'($urandom_range(0, 10)), 0));
      if (i % 200 == 199) $display("[%0d] partial writes: %0d queued", cycle, i + 1);
    end
    drain_all("partial writes");
    for (int i = 0; i < 40; i++) send(i % NUM_HOSTS, REQ_RD, host_line(i % NUM_HOSTS, i % 11, 0));
    drain_all("partial write readback");
  endtask

  // Wait until host h has answered everything it was sent
  task automatic wait_host_quiet(input int h);
    while (host_q[h].size() > 0 || live_count(h) > 0) @(posedge clk);
  endtask

  // Wait a bounded time for a free WDB slot of host h
  task automatic wait_wdb_slot(input int h, input int limit, output bit found);
    found = 1'b0;
    for (int n = 0; n < limit && !found; n++) begin
      for (int i = 0; i < WDB_SLOTS; i++) if (!wdb_busy[h][i]) found = 1'b1;
      if (!found) @(posedge clk);
    end
  endtask

  // Partial writes whose read fails or times out give their WDB slots back
  task automatic test_pwrite_error();
    dline_t bad;
    dline_t slow;
    int earlier;
    int missing;
    bit found;
    bad = host_line(1, 800, 2);
    err_line[bad] = 1'b1;

    // Ten partial writes to a failing line, each after the last has completed
    missing = 0;
    for (int i = 0; i < 10; i++) begin
      earlier = wdb_releases[1];
      send(1, REQ_WR_PART, bad);
      wait_host_quiet(1);
      wait_cycles(20);
      if (wdb_releases[1] != earlier + 1) missing++;
    end
    $display("[%0d] pwrite error: %0d of 10 failed partial writes kept their slot", cycle, missing);
    $display("MEASURE pwrite_error_kept %0d slots target 0", missing);
    if (missing != 0) fail($sformatf("%0d failed partial writes never released their slot", missing));

    // Full writes to the same line read their data and release nothing
    earlier = wdb_releases[1];
    for (int i = 0; i < 3; i++) send(1, REQ_WR_FULL, bad);
    wait_host_quiet(1);
    wait_cycles(20);
    if (wdb_releases[1] != earlier) fail("a full write to a failing line released its slot");

    // Twice the buffer of failed partial writes, then a write to a good line
    $display("[%0d] pwrite error: %0d partial writes to failing lines", cycle, 2 * WDB_SLOTS);
    for (int i = 0; i < 4; i++) err_line[host_line(1, 820 + i, i)] = 1'b1;
    for (int i = 0; i < 2 * WDB_SLOTS; i++) begin
      wait_wdb_slot(1, 4000, found);
      if (!found) begin
        fail($sformatf("host 1 has no WDB slot after %0d failed partial writes", i));
        return;
      end
      send(1, REQ_WR_PART, host_line(1, 820 + i % 4, i % 4));
    end
    wait_wdb_slot(1, 4000, found);
    if (!found) begin
      fail("host 1 has no WDB slot for a write to a good line");
      return;
    end
    send(1, REQ_WR_FULL, host_line(1, 830, 1));
    wait_host_quiet(1);
    wait_cycles(20);

    // A partial write times out in its read, answers ERROR and releases once
    // its slot; the late read completion releases nothing more
    cfg.trk_timeout = 16'd2;
    slow = host_line(1, 840, 3);
    hold_line[slow] = 1'b1;
    earlier = wdb_releases[1];
    send(1, REQ_WR_PART, slow);
    wait_host_quiet(1);
    wait_cycles(20);
    if (wdb_releases[1] != earlier + 1) begin
      fail($sformatf("a timed-out partial write made %0d releases by its response",
                     wdb_releases[1] - earlier));
    end
    wait_cycles(500);
    if (!host_busy[1]) fail("the timed-out partial write ended before its read completed");
    hold_line.delete(slow);
    while (host_busy[1]) @(posedge clk);
    wait_cycles(40);
    $display("MEASURE pwrite_timeout_releases %0d releases target 1", wdb_releases[1] - earlier);
    if (wdb_releases[1] != earlier + 1) fail("the timed-out partial write released its slot twice");
    cfg.trk_timeout = '0;
    drain_all("pwrite error");
  endtask

  // Hold the ERROR answers of failed partial writes of host 1, then let them
  // go while refused writes stream in, so that two slots free in most cycles
  task automatic release_burst(input int held_writes, input int refused, input int stop_at);
    int pending;
    for (int i = 0; i < 4; i++) err_line[host_line(1, 900 + i, i)] = 1'b1;
    rsp_allow[1] = 0;
    for (int i = 0; i < held_writes; i++) send(1, REQ_WR_PART, host_line(1, 900 + i % 4, i % 4));
    pending = 0;
    for (int n = 0; n < 5000 && pending < held_writes; n++) begin
      @(posedge clk);
      pending = 0;
      for (int i = 0; i < HOST_TRACKERS; i++) begin
        if (u_dut.valid_r[i] && u_dut.host_r[i] == 2'd1 &&
            u_dut.rstate_r[i] inside {jpm_trk_pkg::R_PEND, jpm_trk_pkg::R_QUEUED})
          pending++;
      end
    end
    $display("[%0d] release burst: %0d ERROR answers held", cycle, pending);
    if (pending != held_writes) fail($sformatf("%0d of %0d answers held", pending, held_writes));
    release_backlog_peak[1] = 0;
    release_doubles[1] = 0;
    for (int i = 0; i < refused; i++)
      send(1, REQ_WR_FULL, host_line(1, 950 + i, i % 4), DE_UNMAPPED);
    rsp_ready_pct = 100;
    rsp_allow[1] = -1;
    for (int n = 0; n < 2000 && stop_at > 0 && release_backlog[1] < stop_at; n++) @(posedge clk);
    if (stop_at > 0 && release_backlog[1] < stop_at) fail("the releases never backed up");
  endtask

  // Two releases a cycle for longer than a short queue can hold
  task automatic test_release_flood();
    release_burst(24, 60, 0);
    drain_all("release flood");
    $display("MEASURE release_doubles %0d cycles target 9", release_doubles[1]);
    $display("MEASURE release_backlog %0d releases target 9", release_backlog_peak[1]);
    if (release_backlog_peak[1] < 9) fail("the releases never backed up past eight");
    if (wdb_releases[1] < 84) fail($sformatf("%0d releases of 84", wdb_releases[1]));
  endtask

  // Host 1 fail-stops with releases still owed and restarts as soon as its
  // trackers are gone. Nothing owed before the fail-stop is released after.
  task automatic test_release_restart();
    int start;
    int late;
    release_burst(12, 40, 7);
    fail_stop[1] <= 1'b1;
    host_enable[1] = 1'b0;
    @(posedge clk);
    failed[1] = 1'b1;
    start = cycle;
    $display("[%0d] release restart: host 1 stops with %0d releases owed", cycle,
             release_backlog_peak[1]);
    while (host_busy[1]) @(posedge clk);
    $display("[%0d] release restart: host 1 trackers gone after %0d cycles", cycle, cycle - start);

    // Restart with every slot free
    while (host_q[1].size() > 0) void'(host_q[1].pop_front());
    for (int i = 0; i < NUM_TAGS; i++) begin
      exp_live[1][i] = 1'b0;
      tag_busy[1][i] = 1'b0;
    end
    for (int i = 0; i < WDB_SLOTS; i++) begin
      wdb_busy[1][i] = 1'b0;
      wdb_release_pend[1][i] = 1'b0;
    end
    drain_pend[1] = 1'b0;
    late = wdb_releases[1];
    fail_stop[1] <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    failed[1] = 1'b0;
    wait_cycles(60);
    late = wdb_releases[1] - late;
    $display("MEASURE release_after_restart %0d releases target 0", late);
    if (late != 0)
      fail($sformatf("%0d releases owed before the fail-stop came after the restart", late));

    // The restarted host releases its own error writes again
    while (!all_quiet()) @(posedge clk);
    ops_expected = ops_issued;
    host_enable[1] = 1'b1;
    for (int i = 0; i < 40; i++) begin
      if (i % 3 == 0) send(1, REQ_WR_FULL, host_line(1, 960 + i, i % 4), DE_UNMAPPED);
      else if (i % 3 == 1) send(1, REQ_WR_PART, host_line(1, 900 + i % 4, i % 4));
      else send(1, random_op(), host_line(1, 1000 + i, i % 4));
    end
    drain_all("release restart");
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 400; i++) begin
        int h;
        h = int'($urandom_range(0, NUM_HOSTS - 1));
        send(h, random_op(), host_line(h, int'($urandom_range(0, 20)), int'($urandom_range(0, 3))));
        if (i % 5 == 0)
          wb_q.push_back(host_line(h, int'($urandom_range(0, 20)), int'($urandom_range(0, 3))));
      end
      wait_cycles(150 + 50 * round);
      $display("[%0d] reset: asserted with %0d responses so far", cycle, responses);
      rst_n <= 1'b0;
      wait_cycles(4);
      forget_all();
      resets++;

      // Queue requests so that they are offered in the first cycle after reset
      for (int h = 0; h < NUM_HOSTS; h++) send(h, REQ_RD, host_line(h, 1, h));
      wb_q.push_back(host_line(0, 2, 0));
      rst_n <= 1'b1;
      wait_cycles(1);
      drain_all("after reset");
    end
  endtask

  // Drop every outstanding request after a reset; memory keeps what was written
  task automatic forget_all();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_q[h].delete();
      for (int i = 0; i < NUM_TAGS; i++) begin
        exp_live[h][i]   = 1'b0;
        tag_busy[h][i]   = 1'b0;
        drain_tags[h][i] = 1'b0;
      end
      for (int i = 0; i < WDB_SLOTS; i++) begin
        wdb_busy[h][i] = 1'b0;
        wdb_release_pend[h][i] = 1'b0;
      end
      drain_pend[h] = 1'b0;
    end
    wb_q.delete();
    for (int p = 0; p < NUM_AXI; p++) begin
      rd_pend[p].delete();
      wr_pend[p].delete();
      for (int i = 0; i < RRB_SLOTS; i++) rrb_busy[p][i] = 1'b0;
    end
    for (int i = 0; i < TRACKERS; i++) trk_issued[i] = 1'b0;
    ref_mem.delete();
    ref_poison.delete();
    foreach (mem[line]) ref_mem[line] = mem[line];
    foreach (mem_poison[line]) ref_poison[line] = 1'b1;
    ops_expected = 0;
    ops_issued   = 0;
  endtask

  // Everything at once
  task automatic test_random();
    for (int i = 0; i < 3000; i++) begin
      int h;
      int kind;
      h = int'($urandom_range(0, NUM_HOSTS - 1));
      kind = int'($urandom_range(0, 19));
      if (kind == 0) send(h, random_op(), host_line(h, i, 0), DE_OWNER);
      else if (kind == 1)
        wb_q.push_back(host_line(h, int'($urandom_range(0, 15)), int'($urandom_range(0, 3))));
      else if (kind == 2 && !drain_pend[h]) send_drain(h);
      else
        send(h, random_op(), host_line(h, int'($urandom_range(0, 15)), int'($urandom_range(0, 3))));
      if ($urandom_range(0, 2) == 0) @(posedge clk);
      if (i % 1000 == 999) $display("[%0d] random: %0d requests queued", cycle, i + 1);
    end
    drain_all("random");
  endtask

  // Shared tracker pool

  localparam int SHARE = HOST_TRACKERS / NUM_HOSTS;
  localparam int SHARED_TRACKERS = HOST_TRACKERS - NUM_HOSTS * HOST_RESERVED;
  localparam int HEADROOM = 16;
  localparam int HOLD_BACK_CYCLES = 32;
  localparam int MAX_PASSED_OVER = 3;
  // A response taken in cycle f lowers the count from cycle f + 4
  localparam int FREE_LAG = 3;
  localparam int SETTLE_CYCLES = 64;
  localparam int HAND_OVER_CYCLES = 80;
  localparam int FAIR_LINE_BASE = 4096;

  typedef enum int {
    CLASS_RESERVED,
    CLASS_BELOW,
    CLASS_ABOVE
  } fair_class_e;

  bit fair_on = 1'b0;
  dline_t fair_lines[NUM_HOSTS][$];
  int fair_released[NUM_HOSTS];
  int fair_taken[NUM_HOSTS];
  int fair_freed[NUM_HOSTS];
  int fair_freed_seen[NUM_HOSTS][$];
  int fair_wait_streak[NUM_HOSTS];
  int fair_pointer[2] = '{0, 0};
  bit fair_refused_before = 1'b0;
  bit fair_pool_full_before = 1'b0;
  bit fair_took_before[NUM_HOSTS];
  int fair_last_take = 0;
  int fair_passed[NUM_HOSTS];
  fair_class_e fair_passed_class[NUM_HOSTS];
  int fair_passed_max[2] = '{0, 0};
  int fair_grants[$];
  int fair_checked = 0;
  int fair_refusals = 0;
  int fair_blocks = 0;
  int fair_waits = 0;
  int fair_held_back_cycles = 0;

  function automatic int fair_held(input int h);
    return fair_taken[h] - fair_freed[h];
  endfunction

  // The allocator's count of a host, which sees a response FREE_LAG + 1 cycles late
  function automatic int fair_count(input int h);
    return fair_taken[h] - fair_freed_seen[h][0];
  endfunction

  function automatic int fair_free_shared();
    int used;
    used = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (fair_count(h) > HOST_RESERVED) used += fair_count(h) - HOST_RESERVED;
    end
    return SHARED_TRACKERS - used;
  endfunction

  // Predict each host's admission from the counts, classes, pointers and hold-back
  // seen at the ports, and check every take and every refusal against it
  function automatic void fair_observe();
    bit offer[NUM_HOSTS];
    bit took[NUM_HOSTS];
    bit admit[NUM_HOSTS];
    bit waiting[NUM_HOSTS];
    bit held_back[NUM_HOSTS];
    bit no_room[NUM_HOSTS];
    int count[NUM_HOSTS];
    fair_class_e group[NUM_HOSTS];
    string reason[NUM_HOSTS];
    int free_shared;
    int below_offers;
    int above_served;
    int class_takes[2];
    bit below_refused;
    if (!fair_on) return;
    free_shared = fair_free_shared();
    below_offers = 0;
    class_takes = '{0, 0};
    below_refused = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      count[h] = fair_count(h);
      group[h] = count[h] < HOST_RESERVED ? CLASS_RESERVED : count[h] < SHARE ? CLASS_BELOW : CLASS_ABOVE;
      offer[h] = req_valid[h] && !req[h].drain && !fail_stop[h];
      took[h] = offer[h] && req_ready[h];
      held_back[h] = fair_wait_streak[h] >= HOLD_BACK_CYCLES;
      no_room[h] = count[h] - SHARE >= int'(credit_room[h]);
      admit[h] = group[h] == CLASS_RESERVED;
      waiting[h] = 1'b0;
      reason[h] = "";
      if (held_back[h]) fair_held_back_cycles++;
    end

    // Below share: served while free shared trackers remain after the offers before it
    for (int k = 0; k < NUM_HOSTS; k++) begin
      int h;
      h = (fair_pointer[0] + k) % NUM_HOSTS;
      if (!offer[h] || group[h] != CLASS_BELOW) continue;
      admit[h] = free_shared > below_offers;
      if (!admit[h]) begin
        reason[h] = $sformatf("%0d shared free, %0d below-share offers before it", free_shared, below_offers);
        below_refused = 1'b1;
        fair_refusals++;
      end
      below_offers++;
      if (took[h]) class_takes[0]++;
    end

    // At or above share: cap, hold-back, the block after a refusal, and the headroom
    above_served = 0;
    for (int k = 0; k < NUM_HOSTS; k++) begin
      int h;
      int headroom;
      h = (fair_pointer[1] + k) % NUM_HOSTS;
      if (!offer[h] || group[h] != CLASS_ABOVE) continue;
      headroom = 0;
      for (int g = 0; g < NUM_HOSTS; g++) if (g != h && count[g] >= 1 && count[g] < SHARE) headroom = HEADROOM;
      admit[h] = 1'b1;
      if (count[h] >= HOST_CAP) begin
        admit[h] = 1'b0;
        reason[h] = "at the cap";
      end else if (held_back[h]) begin
        admit[h] = 1'b0;
        reason[h] = "held back";
      end else if (no_room[h]) begin
        admit[h] = 1'b0;
        reason[h] = $sformatf("credit room of %0d", credit_room[h]);
      end else if (fair_refused_before) begin
        admit[h] = 1'b0;
        reason[h] = "a below-share host was refused in the cycle before";
        fair_blocks++;
      end else if (free_shared - below_offers - above_served <= headroom) begin
        admit[h] = 1'b0;
        reason[h] = $sformatf("%0d shared free, %0d below-share offers, %0d served before it, headroom %0d",
                              free_shared, below_offers, above_served, headroom);
      end
      if (took[h]) begin
        above_served++;
        class_takes[1]++;
      end
    end

    // A take the rule refuses is an error. An admitted request may wait only when no tracker was
    // free in the cycle before, or another host took one in this cycle or the one before.
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (took[h] && !admit[h]) begin
        fail($sformatf("host %0d took a tracker with a count of %0d that the rule refuses: %s", h, count[h],
                       reason[h]));
      end
      if (offer[h] && admit[h] && !took[h]) begin
        if (fair_pool_full_before) waiting[h] = 1'b1;
        for (int g = 0; g < NUM_HOSTS; g++) if (g != h && (took[g] || fair_took_before[g])) waiting[h] = 1'b1;
      end
    end
    for (int c = 0; c < 2; c++) begin
      bit ahead_waits;
      ahead_waits = 1'b0;
      for (int k = 0; k < NUM_HOSTS; k++) begin
        int h;
        h = (fair_pointer[c] + k) % NUM_HOSTS;
        if (group[h] != (c == 0 ? CLASS_BELOW : CLASS_ABOVE) || !offer[h]) continue;
        if (admit[h] && !took[h] && ahead_waits) waiting[h] = 1'b1;
        if (waiting[h]) ahead_waits = 1'b1;
      end
    end
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (offer[h] && admit[h] && !took[h]) begin
        if (waiting[h]) fair_waits++;
        else fail($sformatf("host %0d refused with a count of %0d that the rule admits", h, count[h]));
      end
    end

    // Rotation within each class
    for (int h = 0; h < NUM_HOSTS; h++) begin
      bit counts_here;
      counts_here = offer[h] && !took[h] && (group[h] == CLASS_BELOW ||
                    group[h] == CLASS_ABOVE && count[h] < HOST_CAP && !held_back[h] && !no_room[h]);
      if (!counts_here || group[h] != fair_passed_class[h]) fair_passed[h] = 0;
      fair_passed_class[h] = group[h];
      if (!counts_here) continue;
      if (group[h] == CLASS_BELOW) fair_passed[h] += class_takes[0];
      else if (!below_refused) fair_passed[h] += class_takes[1];
      if (fair_passed[h] > fair_passed_max[group[h] == CLASS_ABOVE]) begin
        fair_passed_max[group[h] == CLASS_ABOVE] = fair_passed[h];
      end
      if (fair_passed[h] > MAX_PASSED_OVER) begin
        fail($sformatf("host %0d passed over by %0d grants of its class", h, fair_passed[h]));
        fair_passed[h] = 0;
      end
    end

    // Move each class pointer past the last host of the class served
    for (int c = 0; c < 2; c++) begin
      int start;
      start = fair_pointer[c];
      for (int k = 0; k < NUM_HOSTS; k++) begin
        int h;
        h = (start + k) % NUM_HOSTS;
        if (took[h] && group[h] == (c == 0 ? CLASS_BELOW : CLASS_ABOVE)) fair_pointer[c] = (h + 1) % NUM_HOSTS;
      end
    end

    // Update the counts, the waits at the response ports and the cap
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (took[h]) begin
        fair_taken[h]++;
        fair_last_take = cycle;
        if (group[h] != CLASS_RESERVED) fair_grants.push_back(h);
      end
      if (rsp_valid[h] && rsp_ready[h]) fair_freed[h]++;
      fair_freed_seen[h].push_back(fair_freed[h]);
      while (fair_freed_seen[h].size() > FREE_LAG + 1) void'(fair_freed_seen[h].pop_front());
      if (fair_held(h) > HOST_CAP) fail($sformatf("host %0d holds %0d trackers", h, fair_held(h)));
      fair_wait_streak[h] = (rsp_valid[h] && !rsp_ready[h]) ? fair_wait_streak[h] + 1 : 0;
      fair_took_before[h] = took[h];
    end
    fair_refused_before = below_refused;
    fair_pool_full_before = count[0] + count[1] + count[2] + count[3] >= HOST_TRACKERS;
    fair_checked++;
  endfunction

  task automatic fair_start(input string what);
    $display("[%0d] %s", cycle, what);
    rrb_limit = RRB_SLOTS;
    rsp_ready_pct = 100;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      rsp_allow[h] = -1;
      if (!fair_on) fair_freed_seen[h] = '{0};
    end
    fair_on = 1'b1;
  endtask

  // Reads on lines of their own, held in memory unless hold is clear
  task automatic fair_reads(input int h, input int n, input bit hold = 1'b1);
    for (int i = 0; i < n; i++) begin
      dline_t line;
      line = host_line(h, FAIR_LINE_BASE + fair_lines[h].size(), fair_lines[h].size() % NUM_AXI);
      if (hold) fair_hold[line] = 1'b1;
      fair_lines[h].push_back(line);
      send(h, REQ_RD, line);
    end
  endtask

  // Wait until no tracker has been taken for SETTLE_CYCLES cycles
  task automatic fair_settle(input string what);
    int start;
    start = cycle;
    wait_cycles(SETTLE_CYCLES);
    while (cycle - fair_last_take < SETTLE_CYCLES && cycle - start < 8000) @(posedge clk);
    if (cycle - fair_last_take < SETTLE_CYCLES) begin
      fail($sformatf("%s: trackers still taken after %0d cycles", what, cycle - start));
    end
    $display("[%0d] %s: hosts hold %0d, %0d, %0d and %0d trackers, %0d shared free", cycle, what, fair_held(0),
             fair_held(1), fair_held(2), fair_held(3), fair_free_shared());
  endtask

  task automatic fair_expect(input int h, input int want, input int slack, input string what);
    $display("MEASURE %s_host%0d %0d trackers target %0d", what, h, fair_held(h), want);
    if (fair_held(h) < want - slack || fair_held(h) > want + slack) begin
      fail($sformatf("%s: host %0d holds %0d trackers, expected %0d", what, h, fair_held(h), want));
    end
  endtask

  task automatic fair_expect_free(input int want, input string what);
    $display("MEASURE %s_shared_free %0d trackers target %0d", what, fair_free_shared(), want);
    if (fair_free_shared() != want) begin
      fail($sformatf("%s: %0d shared trackers free, expected %0d", what, fair_free_shared(), want));
    end
  endtask

  // Let memory answer the n oldest held reads of a host that hold a tracker, and wait for their responses
  task automatic fair_release(input int h, input int n);
    int target;
    int start;
    target = fair_freed[h] + n;
    for (int i = 0; i < n; i++) begin
      if (fair_released[h] >= fair_taken[h]) begin
        fail($sformatf("host %0d: no held tracker left to release", h));
        return;
      end
      fair_hold.delete(fair_lines[h][fair_released[h]]);
      fair_released[h]++;
    end
    start = cycle;
    while (fair_freed[h] < target && cycle - start < 2000) @(posedge clk);
    if (fair_freed[h] < target) fail($sformatf("host %0d: %0d responses not released", h, target - fair_freed[h]));
  endtask

  // Answer everything and check that every count returns to zero
  task automatic fair_end(input string what);
    fair_hold.delete();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      rsp_allow[h] = -1;
      fair_released[h] = fair_lines[h].size();
    end
    drain_all(what);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (fair_held(h) != 0) fail($sformatf("%s: host %0d still counted with %0d trackers", what, h, fair_held(h)));
    end
  endtask

  function automatic int fair_sum();
    return fair_held(0) + fair_held(1) + fair_held(2) + fair_held(3);
  endfunction

  // Check that each shared grant from a given index goes to the next waiting host in turn
  function automatic void fair_check_turns(input int first, input bit [NUM_HOSTS-1:0] waiting,
                                           input string what);
    for (int k = first + 1; k < fair_grants.size(); k++) begin
      int want;
      want = fair_grants[k-1];
      do want = (want + 1) % NUM_HOSTS; while (!waiting[want]);
      if (fair_grants[k] != want) begin
        fail($sformatf("%s: grant %0d went to host %0d after host %0d, expected host %0d", what, k - first,
                       fair_grants[k], fair_grants[k-1], want));
      end
    end
  endfunction

  // Free one tracker of a host at a time and see which waiting host gets it. With
  // follow set, the first grant must also follow the last grant before the call.
  task automatic fair_hand_over(input int from, input int rounds, input bit [NUM_HOSTS-1:0] waiting,
                                input bit follow, input string what);
    int first;
    int taken_before;
    int counts[NUM_HOSTS];
    first = fair_grants.size();
    taken_before = fair_taken[from];
    foreach (counts[h]) counts[h] = 0;
    for (int r = 0; r < rounds; r++) begin
      int grants_before;
      grants_before = fair_grants.size();
      fair_release(from, 1);
      wait_cycles(HAND_OVER_CYCLES);
      if (fair_grants.size() != grants_before + 1) begin
        fail($sformatf("%s: %0d shared grants after one tracker of host %0d was freed", what,
                       fair_grants.size() - grants_before, from));
      end else begin
        counts[fair_grants[grants_before]]++;
        if (!waiting[fair_grants[grants_before]]) begin
          fail($sformatf("%s: host %0d got the tracker of host %0d", what, fair_grants[grants_before], from));
        end
      end
    end
    if (!waiting[from] && fair_taken[from] != taken_before) begin
      fail($sformatf("%s: host %0d took back its own tracker", what, from));
    end
    fair_check_turns(follow && first > 0 ? first - 1 : first, waiting, what);
    $display("[%0d] %s: %0d trackers of host %0d went to hosts 0 to 3 as %0d, %0d, %0d and %0d", cycle, what,
             rounds, from, counts[0], counts[1], counts[2], counts[3]);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (waiting[h]) begin
        $display("MEASURE %s_grants_host%0d %0d grants target %0d", what, h, counts[h],
                 rounds / $countones(waiting));
        if (counts[h] < rounds / $countones(waiting)) begin
          fail($sformatf("%s: host %0d got %0d of %0d trackers", what, h, counts[h], rounds));
        end
      end
    end
  endtask

  function automatic void fair_report(input string what);
    $display("MEASURE %s_passed_over_below %0d grants target at most %0d", what, fair_passed_max[0],
             MAX_PASSED_OVER);
    $display("MEASURE %s_passed_over_above %0d grants target at most %0d", what, fair_passed_max[1],
             MAX_PASSED_OVER);
    $display("[%0d] %s: %0d cycles checked, %0d refusals below the share, %0d blocks above it, %0d waits on a tracker, %0d held-back host cycles",
             cycle, what, fair_checked, fair_refusals, fair_blocks, fair_waits, fair_held_back_cycles);
    if (fair_checked == 0) fail("the pool rules were never checked");
  endfunction

  // Hosts wait for the last shared trackers and are served in turn within their class
  task automatic test_fair_rotate();
    fair_start("rotate: host 0 alone climbs to the cap");
    fair_reads(0, 230);
    fair_settle("rotate: host 0 alone");
    fair_expect(0, HOST_CAP, 0, "rotate_alone");

    // Hosts 1 to 3 share the rest of the pool below their share
    for (int h = 1; h < NUM_HOSTS; h++) fair_reads(h, 100);
    fair_settle("rotate: pool full");
    fair_expect_free(0, "rotate_full");
    for (int h = 1; h < NUM_HOSTS; h++) begin
      fair_expect(h, HOST_RESERVED + (SHARED_TRACKERS - (HOST_CAP - HOST_RESERVED)) / 3, 1, "rotate_full");
    end

    // Freed trackers of host 0, which is above its share, go to hosts 1 to 3 in turn
    fair_hand_over(0, 30, 4'b1110, 1'b0, "rotate_three");

    // Host 3 stops asking, then asks again
    host_enable[3] = 1'b0;
    wait_cycles(8);
    fair_hand_over(0, 10, 4'b0110, 1'b1, "rotate_two");
    host_enable[3] = 1'b1;
    wait_cycles(8);
    fair_hand_over(0, 12, 4'b1110, 1'b1, "rotate_rejoin");
    fair_end("rotate: below the share");

    // Three hosts above their share split the pool and take freed trackers in turn
    fair_start("rotate: hosts 0 to 2 above their share");
    for (int h = 0; h < 3; h++) fair_reads(h, 200);
    fair_settle("rotate: hosts 0 to 2");
    fair_expect_free(0, "rotate_above");
    for (int h = 0; h < 3; h++) fair_expect(h, HOST_RESERVED + SHARED_TRACKERS / 3, 1, "rotate_above");
    fair_hand_over(1, 12, 4'b0111, 1'b0, "rotate_above");
    fair_report("rotate");
    fair_end("rotate: above the share");
  endtask

  // The cap of a lone host, beside a second host, and two hosts that split the pool
  task automatic test_fair_cap();
    int beside;
    beside = HOST_RESERVED + SHARED_TRACKERS - (HOST_CAP - HOST_RESERVED);
    fair_start("cap: host 0 alone");
    fair_reads(0, 240);
    fair_settle("cap: host 0 alone");
    fair_expect(0, HOST_CAP, 0, "cap_alone");

    // Free one or two trackers at a time; host 0 takes them back and stops at the cap
    for (int r = 0; r < 12; r++) begin
      fair_release(0, 1 + r % 2);
      wait_cycles(SETTLE_CYCLES);
      if (fair_held(0) != HOST_CAP) begin
        fail($sformatf("cap: host 0 holds %0d trackers after round %0d", fair_held(0), r));
      end
    end
    if (host_q[0].size() == 0) fail("cap: host 0 ran out of requests");
    fair_expect(0, HOST_CAP, 0, "cap_edge");

    // Host 1 takes the rest of the pool, and its freed trackers never lift host 0 past the cap
    fair_reads(1, 200);
    fair_settle("cap: host 1 beside host 0");
    fair_expect(1, beside, 0, "cap_beside");
    fair_expect_free(0, "cap_beside");
    for (int r = 0; r < 8; r++) begin
      fair_release(1, 1);
      wait_cycles(SETTLE_CYCLES);
    end
    fair_expect(0, HOST_CAP, 0, "cap_beside_edge");
    fair_expect(1, beside, 0, "cap_beside_edge");

    // A freed tracker of host 0 goes to one of the two
    for (int r = 0; r < 4; r++) begin
      fair_release(0, 1);
      wait_cycles(SETTLE_CYCLES);
      if (fair_free_shared() != 0) begin
        fail($sformatf("cap: %0d shared trackers free after a free of host 0", fair_free_shared()));
      end
    end
    $display("[%0d] cap: hosts 0 and 1 hold %0d and %0d trackers", cycle, fair_held(0), fair_held(1));
    fair_end("cap: hosts 0 and 1");

    // Host 0 alone, above its share by no more than its unused credits
    fair_start("cap: host 0 with little credit room");
    credit_room[0] <= 8'd20;
    fair_reads(0, 220);
    fair_settle("cap: credit room 20");
    fair_expect(0, SHARE + 20, 0, "cap_room_20");
    credit_room[0] <= 8'd40;
    fair_settle("cap: credit room 40");
    fair_expect(0, SHARE + 40, 0, "cap_room_40");
    credit_room[0] <= 8'd0;
    fair_release(0, 5);
    fair_settle("cap: no credit room");
    fair_expect(0, SHARE + 35, 0, "cap_room_0");
    credit_room[0] <= '1;
    fair_settle("cap: credit room restored");
    fair_expect(0, HOST_CAP, 0, "cap_room_restored");
    fair_end("cap: credit room");

    // Two hosts together split the pool and stay under the cap
    fair_start("cap: hosts 0 and 2 together");
    fair_reads(0, 220);
    fair_reads(2, 220);
    fair_settle("cap: hosts 0 and 2");
    fair_expect(0, HOST_RESERVED + SHARED_TRACKERS / 2, 1, "cap_pair");
    fair_expect(2, HOST_RESERVED + SHARED_TRACKERS / 2, 1, "cap_pair");
    fair_expect_free(0, "cap_pair");
    fair_report("cap");
    fair_end("cap: hosts 0 and 2");
  endtask

  // A host below its reservation is never refused, with the shared pool empty
  task automatic test_fair_reserve();
    int start;
    fair_start("reserve: hosts 0 and 1 empty the shared pool");
    fair_reads(0, 220);
    fair_settle("reserve: host 0");
    fair_expect(0, HOST_CAP, 0, "reserve_first");
    fair_reads(1, 200);
    fair_settle("reserve: host 1");
    fair_expect(1, HOST_RESERVED + SHARED_TRACKERS - (HOST_CAP - HOST_RESERVED), 0, "reserve_second");
    fair_expect_free(0, "reserve_second");

    // Host 2 takes exactly its reservation
    fair_reads(2, HOST_RESERVED);
    fair_settle("reserve: host 2");
    fair_expect(2, HOST_RESERVED, 0, "reserve_third");

    // A drain marker takes no tracker, so it is taken with the pool empty
    send_drain(2);
    start = cycle;
    while (!drain_pend[2] && cycle - start < 100) @(posedge clk);
    $display("MEASURE reserve_drain_accept %0d cycles target at most 100", cycle - start);
    if (!drain_pend[2]) fail("reserve: drain marker not taken with the pool empty");

    // Hosts 2 and 3 ask for more and stop at their reservation
    fair_reads(2, 8);
    fair_reads(3, 20);
    fair_settle("reserve: host 3");
    fair_expect(2, HOST_RESERVED, 0, "reserve_fourth");
    fair_expect(3, HOST_RESERVED, 0, "reserve_fourth");

    // At the edge: responses free reserved trackers, which the host takes again at once
    for (int r = 0; r < 8; r++) begin
      int h;
      h = 2 + r % 2;
      fair_release(h, 1 + r / 4);
      wait_cycles(SETTLE_CYCLES);
      if (fair_held(h) != HOST_RESERVED) begin
        fail($sformatf("reserve: host %0d holds %0d trackers after round %0d", h, fair_held(h), r));
      end
    end
    fair_expect(0, HOST_CAP, 0, "reserve_edge");
    fair_expect(2, HOST_RESERVED, 0, "reserve_edge");
    fair_expect(3, HOST_RESERVED, 0, "reserve_edge");
    if (fair_sum() != HOST_TRACKERS) fail($sformatf("reserve: %0d trackers held", fair_sum()));
    fair_report("reserve");
    fair_end("reserve");
  endtask

  // Hosts above their share stop at the headroom, freed trackers go to hosts below
  // it, hosts 0 and 3 are served alike when the pool is short, and a held-back host
  // stops at its share
  task automatic test_fair_headroom();
    int pair;
    pair = HOST_RESERVED + (SHARED_TRACKERS - HEADROOM) / 2;
    fair_start("headroom: hosts 2 and 3 hold four trackers, hosts 0 and 1 ask for more than their share");
    fair_reads(2, 4);
    fair_reads(3, 4);
    wait_cycles(20);
    fair_reads(0, 220);
    fair_reads(1, 220);
    fair_settle("headroom: hosts 0 and 1");
    fair_expect(0, pair, 1, "headroom_pair");
    fair_expect(1, pair, 1, "headroom_pair");
    fair_expect_free(HEADROOM, "headroom_pair");

    // Host 2 takes the headroom and then waits for freed trackers
    fair_reads(2, 40);
    fair_settle("headroom: host 2");
    fair_expect(2, HOST_RESERVED + HEADROOM, 0, "headroom_below");
    fair_expect_free(0, "headroom_below");
    fair_hand_over(0, 10, 4'b0100, 1'b0, "headroom_below");
    fair_expect(2, HOST_RESERVED + HEADROOM + 10, 0, "headroom_below");
    fair_expect(3, 4, 0, "headroom_below");
    fair_end("headroom: above and below");

    // Host 1 at its cap, hosts 0 and 3 share the rest and every freed tracker
    fair_start("headroom: host 1 at its cap, hosts 0 and 3 short");
    fair_reads(1, 220);
    fair_settle("headroom: host 1");
    fair_expect(1, HOST_CAP, 0, "headroom_short");
    fair_reads(0, 120);
    fair_reads(3, 120);
    fair_settle("headroom: hosts 0 and 3");
    fair_expect_free(0, "headroom_short");
    fair_expect(0, HOST_RESERVED + (SHARED_TRACKERS - (HOST_CAP - HOST_RESERVED)) / 2, 1, "headroom_short");
    fair_expect(3, HOST_RESERVED + (SHARED_TRACKERS - (HOST_CAP - HOST_RESERVED)) / 2, 1, "headroom_short");
    fair_hand_over(1, 8, 4'b1001, 1'b0, "headroom_short");
    fair_end("headroom: short pool");

    // Host 0 takes no responses, so it is held back and stops at its share while host 1 climbs to the cap
    fair_start("headroom: host 0 held back");
    fixed_lat = 4;
    rsp_allow[0] = 0;
    fair_reads(0, 150, 1'b0);
    fair_settle("headroom: host 0 held back");
    fair_expect(0, SHARE, 0, "headroom_held_back");
    fair_reads(1, 220);
    fair_settle("headroom: host 1 beside a held-back host");
    fair_expect(0, SHARE, 0, "headroom_held_back_beside");
    fair_expect(1, HOST_CAP, 0, "headroom_held_back_beside");

    // One response taken frees host 0 for the hold-back wait
    rsp_allow[0] = 1;
    fair_settle("headroom: host 0 took one response");
    $display("MEASURE headroom_after_one_response_host0 %0d trackers target above %0d", fair_held(0), SHARE);
    if (fair_held(0) <= SHARE) fail("headroom: host 0 did not climb after it took a response");
    fixed_lat = 0;
    fair_report("headroom");
    fair_end("headroom: held back");
  endtask


  // Swept lines of host 3 go through sweep trackers while the other hosts
  // use the same lines, and a poisoned sweep writes code 19 lines
  task automatic test_sweep(input int poison_pct);
    dline_t lines[$];
    dline_t left[$];
    coh_ready_pct = 80;
    for (int i = 0; i < 1500; i++) begin
      send(int'($urandom_range(0, NUM_HOSTS - 1)), random_shared_op(),
           shared_line(int'($urandom_range(0, 23)), int'($urandom_range(0, 3))), DE_NONE, 1'b1);
      if ($urandom_range(0, 2) == 0) @(posedge clk);
    end
    drain_all("sweep fill");

    // Host 3 then reads a line of every way, half of them for ownership
    for (int index = 0; index < 2 * FILTER_SETS; index++) begin
      for (int port = 0; port < NUM_AXI; port++) begin
        send(3, (index + port) % 2 == 0 ? REQ_RD_OWN : REQ_RD, shared_line(index, port), DE_NONE,
             1'b1);
      end
    end
    drain_all("sweep owner");
    held_lines(3, lines);
    $display("[%0d] sweep: host 3 holds %0d lines", cycle, lines.size());
    if (lines.size() <= 2 * SWEEP_TRACKERS) fail("host 3 holds too few lines to sweep");

    // Queue the other hosts' requests, then offer the swept lines among them
    sw_poison_pct = poison_pct;
    for (int i = 0; i < 300; i++) begin
      send(int'($urandom_range(0, 2)), random_shared_op(), lines[$urandom_range(0, lines.size() - 1)],
           DE_NONE, 1'b1);
      if (i == 40) begin
        leave_query_valid = 1'b1;
        leave_query_host = HOST_W'(3);
        leave_query_shx = shx_idx_t'(1);
        leave_check = 1'b1;
        sweep_lines(3, lines, 1);
      end
    end
    drain_all("sweep");
    coh_report("sweep");

    // Host 3 holds no tracker now, so the query goes idle
    wait_cycles(4);
    if (leave_busy) fail("leave query busy with nothing of host 3 left");
    if (leave_busy_seen == 0) fail("leave query never busy");
    leave_check = 1'b0;
    leave_query_valid = 1'b0;

    // Every swept line reads its snoop data or poison
    for (int i = 0; i < lines.size(); i++) send(i % 3, REQ_RD, lines[i], DE_NONE, 1'b1);
    drain_all("sweep reads");
    $display("MEASURE sweep_lookups %0d for %0d lines, %0d snoops, %0d trackers busy at most",
             sw_lookups, lines.size(), sw_snoops, sw_max_busy);
    if (sw_takes != lines.size() || sw_lookups != sw_takes || sw_retired != sw_takes)
      fail($sformatf("%0d lines offered: %0d taken, %0d looked up, %0d retired", lines.size(),
                     sw_takes, sw_lookups, sw_retired));
    if (sw_max_busy != SWEEP_TRACKERS)
      fail($sformatf("at most %0d of %0d sweep trackers held lines", sw_max_busy, SWEEP_TRACKERS));
    if (sweep_trk_busy) fail("sweep trackers busy after the sweep");
    held_lines(3, left);
    if (left.size() != 0) fail($sformatf("host 3 still holds %0d lines", left.size()));
    if (poison_pct > 0) begin
      $display("MEASURE poison_records %0d records target %0d", poison_seen, poison_expected);
      if (poison_expected == 0) fail("no poison write");
      if (poison_seen != poison_expected)
        fail($sformatf("%0d poison records for %0d poison writes", poison_seen, poison_expected));
    end else if (sw_snoops == 0 || coh_data_writes == 0) begin
      fail("no sweep snoop or snoop data write");
    end
  endtask

  // Reads of a host that fail-stops past the filter remove their grants
  task automatic test_ungrant();
    dline_t left[$];
    int start;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 800; i++) begin
        int h;
        h = int'($urandom_range(0, NUM_HOSTS - 1));
        send(h, h == 2 ? (i % 4 == 0 ? REQ_WR_FULL : REQ_RD) : random_shared_op(),
             shared_line(int'($urandom_range(0, 11)), int'($urandom_range(0, 3))), DE_NONE, 1'b1);
        if ($urandom_range(0, 2) == 0) @(posedge clk);
      end
      wait_cycles(100 + 50 * round);
      $display("[%0d] ungrant: host 2 stops with %0d live requests", cycle, live_count(2));
      if (live_count(2) == 0) fail("host 2 has nothing outstanding at its fail-stop");

      // Hold the other hosts back, so that their snoops leave host 2's grants alone
      for (int h = 0; h < NUM_HOSTS; h++) host_enable[h] = 1'b0;
      fail_stop[2] <= 1'b1;
      coh_failed[2] = 1'b1;
      foreach (coh_line[line]) begin
        for (int i = coh_line[line].size() - 1; i >= 0; i--) begin
          if (coh_line[line][i].h == 2) coh_line[line].delete(i);
        end
      end
      @(posedge clk);
      failed[2] = 1'b1;
      start = cycle;
      while (host_busy[2] && cycle - start < 20000) @(posedge clk);
      if (host_busy[2]) fail("host 2 trackers never retire");

      // Only grants of reads that host 2 was answered remain
      held_lines(2, left);
      foreach (left[i]) begin
        if (!grant_answered[2].exists(left[i]) || !grant_answered[2][left[i]])
          fail($sformatf("line %h keeps a grant of host 2 that it never received", left[i]));
      end
      $display("MEASURE ungrant_lookups %0d, %0d lines still name host 2", ungrant_lookups,
               left.size());
      for (int h = 0; h < NUM_HOSTS; h++) if (h != 2) host_enable[h] = 1'b1;

      // Let the others finish, remove host 2 as its sweep would, and restart it
      while (host_q[2].size() > 0) void'(host_q[2].pop_front());
      for (int i = 0; i < NUM_TAGS; i++) begin
        exp_live[2][i] = 1'b0;
        exp_shared[2][i] = 1'b0;
        tag_busy[2][i] = 1'b0;
      end
      for (int i = 0; i < WDB_SLOTS; i++) begin
        wdb_busy[2][i] = 1'b0;
        wdb_release_pend[2][i] = 1'b0;
      end
      while (!all_quiet()) @(posedge clk);
      ops_expected = ops_issued;
      sweep_lines(2, left, 0);
      while (!all_quiet()) @(posedge clk);
      fail_stop[2] <= 1'b0;
      @(posedge clk);
      @(posedge clk);
      failed[2] = 1'b0;
      coh_failed[2] = 1'b0;
      host_enable[2] = 1'b1;
      grant_tag[2].delete();
      grant_answered[2].delete();
    end
    drain_all("ungrant");
    coh_report("ungrant");
    if (ungrant_lookups == 0) fail("no cancelled read removed its grant");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("trace=%h", trace_line));
    $display("[0] tracker test %s", test_name);
    for (int h = 0; h < NUM_HOSTS; h++) host_enable[h] = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "chain":      test_chain();
      "same_cycle": test_same_cycle();
      "bypass":     test_bypass();
      "limits":     test_limits();
      "ooo":        test_ooo();
      "timeout":    test_timeout();
      "error":      test_error();
      "drain":      test_drain();
      "failstop":   test_failstop();
      "pwrite":     test_pwrite_port();
      "pwrite_error": test_pwrite_error();
      "release_flood": test_release_flood();
      "release_restart": test_release_restart();
      "random":     test_random();
      "reset":      test_reset();
      "fair_rotate": test_fair_rotate();
      "fair_cap": test_fair_cap();
      "fair_reserve": test_fair_reserve();
      "fair_headroom": test_fair_headroom();
      "shared":     test_shared(24, 3000, 1'b0);
      "shared_read": test_shared(12, 2000, 1'b1);
      "shared_wide": test_shared(200, 3000, 1'b0);
      "shared_lost": test_shared_lost();
      "shared_timeout": test_shared_timeout();
      "shared_failstop": test_shared_failstop();
      "shared_poison": test_shared_poison();
      "sweep": test_sweep(0);
      "sweep_poison": test_sweep(100);
      "ungrant": test_ungrant();
      default:      fail({"unknown test ", test_name});
    endcase
    if (errors == 0 && responses > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
      $error("tracker test failed");
    end
    $finish;
  end

endmodule
