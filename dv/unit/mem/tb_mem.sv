// Memory manager testbench

module tb_mem;
  import jpm_pkg::*;
  import mem_tb_pkg::*;
  import mem_ref_pkg::rs_ref;
  import mem_ref_pkg::random_line;
  import mem_ref_pkg::REF_CLEAN;
  import mem_ref_pkg::REF_CORRECTED;
  import mem_ref_pkg::REF_POISON;

  localparam int LIST_NUM = NUM_AXI * NUM_SRC;
  localparam int POOL_LINES = 512;
  localparam int TRK_IDS = 1 << TRK_ID_W;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  cfg_t cfg;

  // AXI
  logic [NUM_AXI-1:0] axi_awvalid;
  logic [NUM_AXI-1:0] axi_awready;
  logic [NUM_AXI-1:0][AXI_ID_W-1:0] axi_awid;
  logic [NUM_AXI-1:0][AXI_ADDR_W-1:0] axi_awaddr;
  logic [NUM_AXI-1:0][7:0] axi_awlen;
  logic [NUM_AXI-1:0][2:0] axi_awsize;
  logic [NUM_AXI-1:0][1:0] axi_awburst;
  logic [NUM_AXI-1:0] axi_wvalid;
  logic [NUM_AXI-1:0] axi_wready;
  logic [NUM_AXI-1:0][AXI_DATA_W-1:0] axi_wdata;
  logic [NUM_AXI-1:0][AXI_DATA_W/8-1:0] axi_wstrb;
  logic [NUM_AXI-1:0] axi_wlast;
  logic [NUM_AXI-1:0][AXI_USER_W-1:0] axi_wuser;
  logic [NUM_AXI-1:0] axi_bvalid;
  logic [NUM_AXI-1:0] axi_bready;
  logic [NUM_AXI-1:0][AXI_ID_W-1:0] axi_bid;
  logic [NUM_AXI-1:0][1:0] axi_bresp;
  logic [NUM_AXI-1:0] axi_arvalid;
  logic [NUM_AXI-1:0] axi_arready;
  logic [NUM_AXI-1:0][AXI_ID_W-1:0] axi_arid;
  logic [NUM_AXI-1:0][AXI_ADDR_W-1:0] axi_araddr;
  logic [NUM_AXI-1:0][7:0] axi_arlen;
  logic [NUM_AXI-1:0][2:0] axi_arsize;
  logic [NUM_AXI-1:0][1:0] axi_arburst;
  logic [NUM_AXI-1:0] axi_rvalid;
  logic [NUM_AXI-1:0] axi_rready;
  logic [NUM_AXI-1:0][AXI_ID_W-1:0] axi_rid;
  logic [NUM_AXI-1:0][AXI_DATA_W-1:0] axi_rdata;
  logic [NUM_AXI-1:0][1:0] axi_rresp;
  logic [NUM_AXI-1:0] axi_rlast;
  logic [NUM_AXI-1:0][AXI_USER_W-1:0] axi_ruser;

  // Tracker side
  logic [NUM_AXI-1:0][NUM_SRC-1:0] rd_valid;
  issue_t [NUM_AXI-1:0][NUM_SRC-1:0] rd_head;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] rd_pop;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] wr_valid;
  issue_t [NUM_AXI-1:0][NUM_SRC-1:0] wr_head;
  logic [NUM_AXI-1:0][NUM_SRC-1:0] wr_pop;
  logic [NUM_AXI-1:0] rd_done_valid;
  rd_done_t [NUM_AXI-1:0] rd_done;
  logic [NUM_AXI-1:0] wr_done_valid;
  wr_done_t [NUM_AXI-1:0] wr_done;
  logic [NUM_AXI-1:0] release_valid;
  rrb_idx_t [NUM_AXI-1:0] release_slot;
  logic [NUM_HOSTS-1:0] rrb_held;
  logic [NUM_HOSTS-1:0] wdb_rd_valid;
  wdb_idx_t [NUM_HOSTS-1:0] wdb_rd_slot;
  logic [NUM_HOSTS-1:0] wdb_rd_last;
  line_t [NUM_HOSTS-1:0] wdb_rd_data;
  mask_t [NUM_HOSTS-1:0] wdb_rd_mask;
  logic [NUM_HOSTS-1:0] wdb_rd_error;
  logic [NUM_HOSTS-1:0] egr_valid;
  logic [NUM_HOSTS-1:0][1:0] egr_port;
  rrb_idx_t [NUM_HOSTS-1:0] egr_slot;
  logic [NUM_HOSTS-1:0] egr_ready;
  logic [NUM_HOSTS-1:0] egr_data_valid;
  line_t [NUM_HOSTS-1:0] egr_data;
  logic [NUM_HOSTS-1:0] egr_poison;
  logic [NUM_AXI-1:0] scr_valid;
  scrub_req_t [NUM_AXI-1:0] scr_req;
  logic [NUM_AXI-1:0] scr_ready;
  logic [NUM_AXI-1:0] scr_rsp_valid;
  scrub_rsp_t [NUM_AXI-1:0] scr_rsp;
  logic [NUM_AXI-1:0] wb_valid;
  dline_t [NUM_AXI-1:0] wb_dline;
  logic [NUM_AXI-1:0] err_valid;
  err_rec_t [NUM_AXI-1:0] err;
  logic [NUM_AXI-1:0][3:0] err_lost;
  logic [NUM_AXI-1:0][2:0] sram_sec;

  jpm_mem u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg),
      .o_axi_awvalid      (axi_awvalid),
      .i_axi_awready      (axi_awready),
      .o_axi_awid         (axi_awid),
      .o_axi_awaddr       (axi_awaddr),
      .o_axi_awlen        (axi_awlen),
      .o_axi_awsize       (axi_awsize),
      .o_axi_awburst      (axi_awburst),
      .o_axi_wvalid       (axi_wvalid),
      .i_axi_wready       (axi_wready),
      .o_axi_wdata        (axi_wdata),
      .o_axi_wstrb        (axi_wstrb),
      .o_axi_wlast        (axi_wlast),
      .o_axi_wuser        (axi_wuser),
      .i_axi_bvalid       (axi_bvalid),
      .o_axi_bready       (axi_bready),
      .i_axi_bid          (axi_bid),
      .i_axi_bresp        (axi_bresp),
      .o_axi_arvalid      (axi_arvalid),
      .i_axi_arready      (axi_arready),
      .o_axi_arid         (axi_arid),
      .o_axi_araddr       (axi_araddr),
      .o_axi_arlen        (axi_arlen),
      .o_axi_arsize       (axi_arsize),
      .o_axi_arburst      (axi_arburst),
      .i_axi_rvalid       (axi_rvalid),
      .o_axi_rready       (axi_rready),
      .i_axi_rid          (axi_rid),
      .i_axi_rdata        (axi_rdata),
      .i_axi_rresp        (axi_rresp),
      .i_axi_rlast        (axi_rlast),
      .i_axi_ruser        (axi_ruser),
      .i_rd_valid         (rd_valid),
      .i_rd_head          (rd_head),
      .o_rd_pop           (rd_pop),
      .i_wr_valid         (wr_valid),
      .i_wr_head          (wr_head),
      .o_wr_pop           (wr_pop),
      .o_rd_done_valid    (rd_done_valid),
      .o_rd_done          (rd_done),
      .o_wr_done_valid    (wr_done_valid),
      .o_wr_done          (wr_done),
      .i_rrb_release_valid(release_valid),
      .i_rrb_release_slot (release_slot),
      .o_rrb_held         (rrb_held),
      .o_wdb_rd_valid     (wdb_rd_valid),
      .o_wdb_rd_slot      (wdb_rd_slot),
      .o_wdb_rd_last      (wdb_rd_last),
      .i_wdb_rd_data      (wdb_rd_data),
      .i_wdb_rd_mask      (wdb_rd_mask),
      .i_wdb_rd_error     (wdb_rd_error),
      .i_egr_valid        (egr_valid),
      .i_egr_port         (egr_port),
      .i_egr_slot         (egr_slot),
      .o_egr_ready        (egr_ready),
      .o_egr_data_valid   (egr_data_valid),
      .o_egr_data         (egr_data),
      .o_egr_poison       (egr_poison),
      .i_scr_valid        (scr_valid),
      .i_scr_req          (scr_req),
      .o_scr_ready        (scr_ready),
      .o_scr_rsp_valid    (scr_rsp_valid),
      .o_scr_rsp          (scr_rsp),
      .o_wb_valid         (wb_valid),
      .o_wb_dline         (wb_dline),
      .o_err_valid        (err_valid),
      .o_err              (err),
      .o_err_lost         (err_lost),
      .o_sram_sec         (sram_sec)
  );

  for (genvar port = 0; port < NUM_AXI; port++) begin : g_axi
    mem_axi_model #(
        .PORT(port)
    ) u_model (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_awvalid(axi_awvalid[port]),
        .o_awready(axi_awready[port]),
        .i_awid   (axi_awid[port]),
        .i_awaddr (axi_awaddr[port]),
        .i_awlen  (axi_awlen[port]),
        .i_awsize (axi_awsize[port]),
        .i_wvalid (axi_wvalid[port]),
        .o_wready (axi_wready[port]),
        .i_wdata  (axi_wdata[port]),
        .i_wstrb  (axi_wstrb[port]),
        .i_wlast  (axi_wlast[port]),
        .i_wuser  (axi_wuser[port]),
        .o_bvalid (axi_bvalid[port]),
        .i_bready (axi_bready[port]),
        .o_bid    (axi_bid[port]),
        .o_bresp  (axi_bresp[port]),
        .i_arvalid(axi_arvalid[port]),
        .o_arready(axi_arready[port]),
        .i_arid   (axi_arid[port]),
        .i_araddr (axi_araddr[port]),
        .i_arlen  (axi_arlen[port]),
        .i_arsize (axi_arsize[port]),
        .o_rvalid (axi_rvalid[port]),
        .i_rready (axi_rready[port]),
        .o_rid    (axi_rid[port]),
        .o_rdata  (axi_rdata[port]),
        .o_rresp  (axi_rresp[port]),
        .o_rlast  (axi_rlast[port]),
        .o_ruser  (axi_ruser[port])
    );
  end

  always #5 i_clk = ~i_clk;

  // Operations the tracker model runs
  typedef enum int {
    OP_READ,
    OP_WRITE,
    OP_PART,
    OP_WB,
    OP_PATROL,
    OP_ZERO,
    OP_SNOOP,   // snoop data from another buffer's snoop slot
    OP_POISON   // poison write with no data
  } op_kind_e;

  typedef struct {
    bit       live;
    op_kind_e kind;
    int       src;
    int       port;
    dline_t   dline;
    int       wdb_slot;
    int       wdb_host;
    line_t    data;
    mask_t    mask;
    bit       wdb_error;
    bit       poison;
    bit       rrb_bad;
    longint   start;
  } op_t;

  typedef struct {
    int    port;
    int    slot;
    line_t data;
    bit    check;
    bit    poison;
  } egress_t;

  typedef struct {
    line_t data;
    mask_t mask;
    bit    error;
  } wdb_entry_t;

  rs_ref ref_code = new();
  op_t ops[TRK_IDS];
  int trk_free[$];
  issue_t rd_list[LIST_NUM][$];
  issue_t wr_list[LIST_NUM][$];
  egress_t egr_queue[NUM_HOSTS][$];
  egress_t egr_expect[NUM_HOSTS][$];
  int release_queue[NUM_AXI][$];
  int release_owner[NUM_AXI][$];
  wdb_entry_t wdb[NUM_HOSTS][WDB_WORDS];
  bit wdb_waiting[NUM_HOSTS][WDB_WORDS];
  int wdb_free[NUM_HOSTS][$];
  int snoop_free[NUM_HOSTS][$];
  bit wdb_pipe_valid[NUM_HOSTS];
  int wdb_pipe_slot[NUM_HOSTS];
  scrub_req_t scr_queue[NUM_AXI][$];
  op_t scr_pending[dline_t];
  line_t content[dline_t];
  bit content_poison[dline_t];
  bit busy[dline_t];
  int expect_err[string];
  int expect_wb[dline_t];
  int held[NUM_AXI][NUM_SRC];
  int held_max[NUM_AXI][NUM_SRC];
  dline_t pool[NUM_HOSTS][POOL_LINES];

  // Test knobs
  bit random_on = 1'b0;
  bit fault_fixed = 1'b0;
  int flip_pct = 0;
  int single_flips = 0;
  int double_flips = 0;
  int sec_seen = 0;
  int rd_table_sec_seen[NUM_AXI];
  int wr_table_sec_seen[NUM_AXI];
  int lost_seen = 0;
  bit rd_table_ded[dline_t];
  bit wr_table_ded[dline_t];
  int expect_rsp_any[NUM_AXI][2];
  int egr_poison_seen = 0;
  int ops_target[NUM_SRC];
  int ops_issued[NUM_SRC];
  int outstanding[NUM_SRC];
  int out_limit = 64;
  int issue_pct = 30;
  int pct_read = 50;
  int pct_write = 25;
  int pct_part = 25;
  int pct_internal = 0;
  int pct_snoop = 0;
  int pct_poison = 0;
  int pct_internal_write = 0;
  int snoop_writes = 0;
  int poison_writes = 0;
  int foreign_fetches = 0;
  int fault_pct = 0;
  int fault_two_pct = 0;
  int slverr_pct = 0;
  int wdb_error_pct = 0;
  int release_pct = 0;
  int egr_stall_pct = 10;
  bit egr_blocked[NUM_HOSTS];
  int only_port = -1;

  // Results
  int errors = 0;
  int completed = 0;
  int completed_by_src[NUM_SRC];
  int corrected_reads = 0;
  int poison_reads = 0;
  int wb_seen = 0;
  int err_seen = 0;
  longint cycle = 0;
  longint watchdog = 300000;

  function automatic void fail(string text);
    errors++;
    if (errors < 20) $display("MISMATCH at cycle %0d: %s", cycle, text);
  endfunction

  function automatic int list_index(int port, int src);
    return port * NUM_SRC + src;
  endfunction

  function automatic int port_of(dline_t dline);
    return int'(dline[3:2]);
  endfunction

  function automatic line_t merge(line_t old_data, line_t new_data, mask_t mask);
    automatic line_t out = old_data;
    for (int index = 0; index < MASK_W; index++) begin
      if (mask[index]) out[index*8+:8] = new_data[index*8+:8];
    end
    return out;
  endfunction

  function automatic line_t logical(dline_t dline);
    return content.exists(dline) ? content[dline] : '0;
  endfunction

  function automatic bit poisoned(dline_t dline);
    return content_poison.exists(dline) && content_poison[dline];
  endfunction

  function automatic void expect_record(int code, dline_t dline);
    automatic string key = $sformatf("%0d:%0h", code, dline);
    if (expect_err.exists(key)) expect_err[key]++;
    else expect_err[key] = 1;
  endfunction

  // Set up the read fault of a line before each read
  function automatic void choose_fault(dline_t dline);
    fault_t item;
    if (fault_fixed) return;
    item.kind   = FAULT_NONE;
    item.device = $urandom_range(9, 0);
    item.second = (item.device + $urandom_range(9, 1)) % 10;
    if ($urandom_range(99, 0) < fault_pct) begin
      case ($urandom_range(
          2, 0
      ))
        0: item.kind = FAULT_ONE;
        1: item.kind = FAULT_STUCK0;
        default: item.kind = FAULT_STUCK1;
      endcase
    end else if ($urandom_range(99, 0) < fault_two_pct) begin
      item.kind = FAULT_TWO;
    end
    fault[dline] = item;
    read_slverr[dline] = $urandom_range(99, 0) < slverr_pct;
  endfunction

  // Start an operation; returns the tracker or -1. Write data comes from the buffer of the
  // source host, and snoop data, or a write on the internal list, from the buffer given, or
  // of a random host when buffer is negative.
  function automatic int start_op(op_kind_e kind, int src, dline_t dline, int buffer = -1);
    int trk;
    int wdb_host;
    issue_t item;
    if (busy.exists(dline) && busy[dline]) return -1;
    if (trk_free.size() == 0) return -1;
    wdb_host = src == SRC_INTERNAL ? 0 : src;
    if (kind == OP_SNOOP || (src == SRC_INTERNAL && kind inside {OP_WRITE, OP_PART})) begin
      wdb_host = buffer >= 0 ? buffer : $urandom_range(NUM_HOSTS - 1, 0);
    end
    if ((kind == OP_WRITE || kind == OP_PART) && wdb_free[wdb_host].size() == 0) return -1;
    if (kind == OP_SNOOP && snoop_free[wdb_host].size() == 0) return -1;
    trk = trk_free.pop_front();
    ops[trk] = '{
        live: 1'b1,
        kind: kind,
        src: src,
        port: port_of(dline),
        dline: dline,
        wdb_slot: 0,
        wdb_host: wdb_host,
        data: random_line(),
        mask: {$urandom, $urandom},
        wdb_error: 1'b0,
        poison: 1'b0,
        rrb_bad: 1'b0,
        start: cycle
    };
    if (kind inside {OP_WRITE, OP_SNOOP, OP_POISON}) ops[trk].mask = '1;
    busy[dline] = 1'b1;
    outstanding[src]++;
    item = '{
        trk: trk_id_t'(trk),
        kind: IK_READ,
        dline: dline,
        wdb_slot: '0,
        rrb_slot: '0,
        poison: kind == OP_POISON,
        writeback: 1'b0,
        wdb_host: HOST_W'(wdb_host)
    };
    if (kind inside {OP_WRITE, OP_PART, OP_SNOOP}) begin
      ops[trk].wdb_slot = kind == OP_SNOOP ? snoop_free[wdb_host].pop_front() :
          wdb_free[wdb_host].pop_front();
      ops[trk].wdb_error = $urandom_range(99, 0) < wdb_error_pct;
      if (ops[trk].wdb_error) expect_record(ER_WDB_ECC, dline);
      wdb[wdb_host][ops[trk].wdb_slot] = '{
          data: ops[trk].data,
          mask: ops[trk].mask,
          error: ops[trk].wdb_error
      };
      wdb_waiting[wdb_host][ops[trk].wdb_slot] = 1'b1;
      item.wdb_slot = wdb_idx_t'(ops[trk].wdb_slot);
      if (kind == OP_SNOOP) snoop_writes++;
      if (wdb_host != src) foreign_fetches++;
    end
    if (kind == OP_POISON) poison_writes++;
    write_slverr[dline] = $urandom_range(99, 0) < slverr_pct;
    case (kind)
      OP_READ: begin
        choose_fault(dline);
        rd_list[list_index(ops[trk].port, src)].push_back(item);
      end
      OP_PART, OP_WB: begin
        choose_fault(dline);
        item.kind = IK_PREAD;
        rd_list[list_index(ops[trk].port, src)].push_back(item);
      end
      OP_WRITE, OP_SNOOP, OP_POISON: begin
        item.kind = IK_WRITE;
        wr_list[list_index(ops[trk].port, src)].push_back(item);
      end
      default: begin
        scrub_req_t request;
        if (kind == OP_PATROL) choose_fault(dline);
        request.kind  = kind == OP_PATROL ? SK_PATROL : SK_ZERO;
        request.dline = dline;
        scr_queue[ops[trk].port].push_back(request);
        scr_pending[dline] = ops[trk];
      end
    endcase
    return trk;
  endfunction

  function automatic void finish_op(int trk);
    automatic op_t op = ops[trk];
    ops[trk].live  = 1'b0;
    busy[op.dline] = 1'b0;
    outstanding[op.src]--;
    completed++;
    completed_by_src[op.src]++;
    if (op.kind == OP_WRITE || op.kind == OP_PART) wdb_free[op.wdb_host].push_back(op.wdb_slot);
    if (op.kind == OP_SNOOP) snoop_free[op.wdb_host].push_back(op.wdb_slot);
    trk_free.push_back(trk);
  endfunction

  // Expected outcome of the last read of a line
  function automatic int read_outcome(dline_t dline, output line_t fixed, output bit corrected);
    line_t data;
    int device;
    int verdict;
    automatic beat_t beat = last_read[dline];
    corrected = 1'b0;
    fixed = '0;
    if (last_read_error[dline]) begin
      expect_record(ER_AXI, dline);
      return RSP_ERROR;
    end
    verdict = ref_code.decode(beat.data, beat.check, fixed, device);
    if (verdict == REF_POISON) begin
      expect_record(ER_POISON, dline);
      poison_reads++;
      return RSP_POISON;
    end
    if (poisoned(dline)) fail($sformatf("poisoned line %0h decodes as good", dline));
    else if (fixed !== logical(dline))
      fail($sformatf("memory holds wrong data for line %0h", dline));
    if (verdict == REF_CORRECTED) begin
      expect_record(ER_CORRECTED, dline);
      corrected = 1'b1;
      corrected_reads++;
    end
    return RSP_OK;
  endfunction

  // Read completions
  task automatic handle_rd_done(int port);
    automatic int trk = int'(rd_done[port].trk);
    automatic op_t op = ops[trk];
    line_t fixed;
    bit corrected;
    int status;
    int flips;
    if (!op.live || !(op.kind inside {OP_READ, OP_PART, OP_WB}) || op.port != port) begin
      fail($sformatf("read done for tracker %0d that has no read on port %0d", trk, port));
      return;
    end

    // A read table double-bit error ends the read as an AXI error, with record 16 only.
    // Free the slot and end the tracker as jpm_trk does, without a write phase.
    if (rd_table_ded.exists(op.dline)) begin
      rd_table_ded.delete(op.dline);
      if (rd_done[port].status != RSP_ERROR || rd_done[port].corrected) begin
        fail($sformatf("tracker %0d line %0h: status %0d after a read table error", trk,
                       op.dline, rd_done[port].status));
      end
      expect_record(ER_RSP_ECC, dline_t'({2'(port), 1'b0, rd_done[port].rrb_slot}));
      release_queue[port].push_back(int'(rd_done[port].rrb_slot));
      release_owner[port].push_back(op.src);
      if (op.kind == OP_PART) wdb_waiting[op.wdb_host][op.wdb_slot] = 1'b0;
      finish_op(trk);
      return;
    end

    status = read_outcome(op.dline, fixed, corrected);
    if (int'(rd_done[port].status) != status || rd_done[port].corrected != corrected) begin
      fail($sformatf(
           "tracker %0d line %0h: status %0d corrected %0d, expected %0d %0d",
           trk,
           op.dline,
           rd_done[port].status,
           rd_done[port].corrected,
           status,
           corrected
           ));
    end
    if (op.kind == OP_READ && corrected) begin
      if (expect_wb.exists(op.dline)) expect_wb[op.dline]++;
      else expect_wb[op.dline] = 1;
    end
    flips = 0;
    if (status != RSP_ERROR && $urandom_range(99, 0) < flip_pct) begin
      flips = $urandom_range(2, 1);
      flip_rrb(port, int'(rd_done[port].rrb_slot), flips);
      if (flips == 1) single_flips++;
      else double_flips++;
    end
    if (op.kind == OP_READ) begin
      if (flips == 0 && $urandom_range(99, 0) < release_pct) begin
        release_queue[port].push_back(int'(rd_done[port].rrb_slot));
        release_owner[port].push_back(op.src);
      end else begin
        egr_queue[op.src].push_back('{port: port, slot: int'(rd_done[port].rrb_slot),
                                    data: status == RSP_ERROR ? '0 : fixed,
                                    check: status != RSP_POISON, poison: flips == 2});
        if (flips == 2) expect_record(ER_RRB_ECC, dline_t'({2'(port), 1'b0, rd_done[port].rrb_slot}));
      end
      finish_op(trk);
    end else begin
      issue_t item;
      ops[trk].poison = status != RSP_OK;
      ops[trk].rrb_bad = flips == 2;
      if (flips == 2) expect_record(ER_RRB_ECC, dline_t'({2'(port), 1'b0, rd_done[port].rrb_slot}));
      item = '{
          trk: trk_id_t'(trk),
          kind: IK_PWRITE,
          dline: op.dline,
          wdb_slot: wdb_idx_t'(op.wdb_slot),
          rrb_slot: rd_done[port].rrb_slot,
          poison: status != RSP_OK,
          writeback: op.kind == OP_WB,
          wdb_host: HOST_W'(op.wdb_host)
      };
      wr_list[list_index(port, op.src)].push_back(item);
    end
  endtask

  // Write completions
  task automatic handle_wr_done(int port);
    automatic int trk = int'(wr_done[port].trk);
    automatic op_t op = ops[trk];
    bit slverr;
    bit bad;
    bit table_bad;
    if (!op.live || !(op.kind inside {OP_WRITE, OP_PART, OP_WB, OP_SNOOP, OP_POISON}) ||
        op.port != port) begin
      fail($sformatf("write done for tracker %0d that has no write on port %0d", trk, port));
      return;
    end
    slverr = write_slverr[op.dline];
    bad = op.poison || op.wdb_error || op.rrb_bad;
    table_bad = wr_table_ded.exists(op.dline);
    if (table_bad) begin
      wr_table_ded.delete(op.dline);
      expect_rsp_any[port][1]++;
    end
    if (wr_done[port].error != (bad || slverr)) begin
      fail($sformatf(
           "tracker %0d line %0h: write error %0d, expected %0d",
           trk,
           op.dline,
           wr_done[port].error,
           bad || slverr
           ));
    end
    if (wdb_waiting[op.wdb_host][op.wdb_slot] && op.kind inside {OP_WRITE, OP_PART, OP_SNOOP}) begin
      fail($sformatf("tracker %0d line %0h: write done before its data was fetched", trk, op.dline));
    end
    if (slverr) begin
      if (!table_bad) expect_record(ER_AXI, op.dline);
    end else if (bad || op.kind == OP_POISON) begin
      content_poison[op.dline] = 1'b1;
    end else if (op.kind == OP_WRITE || op.kind == OP_SNOOP) begin
      content[op.dline] = op.data;
      content_poison[op.dline] = 1'b0;
    end else if (op.kind == OP_PART) begin
      content[op.dline] = merge(logical(op.dline), op.data, op.mask);
    end
    finish_op(trk);
  endtask

  // Scrub answers
  task automatic handle_scrub(int port);
    automatic scrub_rsp_t rsp = scr_rsp[port];
    op_t op;
    int trk;
    // After a table error the answer's line is not to be trusted, so find the patrol or
    // zero-fill that took the flip by its port
    if (!scr_pending.exists(rsp.dline)) begin
      foreach (scr_pending[line]) begin
        if (port_of(line) == port && (rsp.kind == SK_PATROL ?
            scr_pending[line].kind == OP_PATROL && rd_table_ded.exists(line) :
            scr_pending[line].kind == OP_ZERO && wr_table_ded.exists(line))) begin
          rsp.dline = line;
        end
      end
    end
    if (!scr_pending.exists(rsp.dline)) begin
      fail($sformatf("scrub answer for line %0h that was not asked", rsp.dline));
      return;
    end
    op = scr_pending[rsp.dline];
    scr_pending.delete(rsp.dline);
    if (rsp.kind != (op.kind == OP_PATROL ? SK_PATROL : SK_ZERO)) fail("scrub answer kind");
    if (op.kind == OP_PATROL && rd_table_ded.exists(op.dline)) begin
      rd_table_ded.delete(op.dline);
      expect_rsp_any[port][0]++;
      if (rsp.result != EC_AXI_ERROR) fail("patrol result after a read table error");
    end else if (op.kind == OP_PATROL) begin
      line_t fixed;
      bit corrected;
      automatic int status = read_outcome(op.dline, fixed, corrected);
      automatic
      int
      expected = status == RSP_ERROR ? EC_AXI_ERROR :
          status == RSP_POISON ? EC_POISON : corrected ? EC_CORRECTED : EC_CLEAN;
      if (int'(rsp.result) != expected) begin
        fail($sformatf("patrol of %0h: result %0d, expected %0d", op.dline, rsp.result, expected));
      end
    end else begin
      automatic bit slverr = write_slverr[op.dline];
      automatic bit table_bad = wr_table_ded.exists(op.dline);
      if (int'(rsp.result) != (slverr ? EC_AXI_ERROR : EC_CLEAN)) fail("zero-fill result");
      if (table_bad) begin
        wr_table_ded.delete(op.dline);
        expect_rsp_any[port][1]++;
      end
      if (slverr) begin
        if (!table_bad) expect_record(ER_AXI, op.dline);
      end else begin
        content[op.dline] = '0;
        content_poison[op.dline] = 1'b0;
      end
    end
    for (trk = 0; trk < TRK_IDS; trk++) begin
      if (ops[trk].live && ops[trk].dline == op.dline && ops[trk].kind == op.kind) break;
    end
    if (trk < TRK_IDS) finish_op(trk);
  endtask

  // Issue random operations
  function automatic void generate_ops();
    for (int src = 0; src < NUM_SRC; src++) begin
      int roll;
      op_kind_e kind;
      dline_t dline;
      int host;
      if (ops_issued[src] >= ops_target[src] || outstanding[src] >= out_limit) continue;
      if ($urandom_range(99, 0) >= issue_pct) continue;
      roll = $urandom_range(99, 0);
      if (src == SRC_INTERNAL) begin
        kind = roll < 40 ? OP_WB : roll < 80 ? OP_PATROL : OP_ZERO;
        host = $urandom_range(NUM_HOSTS - 1, 0);
      end else begin
        kind = roll < pct_read ? OP_READ : roll < pct_read + pct_write ? OP_WRITE : OP_PART;
        host = src;
      end
      roll = $urandom_range(99, 0);
      if (roll < pct_snoop) kind = OP_SNOOP;
      else if (roll < pct_snoop + pct_poison) kind = OP_POISON;
      else if (src == SRC_INTERNAL && roll < pct_snoop + pct_poison + pct_internal_write) begin
        kind = roll % 2 == 0 ? OP_WRITE : OP_PART;
      end
      for (int attempt = 0; attempt < 4; attempt++) begin
        dline = pool[host][$urandom_range(POOL_LINES-1, 0)];
        if (only_port >= 0) dline[3:2] = 2'(only_port);
        if (start_op(kind, src, dline) >= 0) begin
          ops_issued[src]++;
          break;
        end
      end
    end
  endfunction

  // Tracker model, packers, WDBs and scrub engine, one step per cycle
  always @(posedge i_clk) begin
    cycle++;
    if (cycle > watchdog) begin
      $display("TEST FAILED watchdog at cycle %0d, %0d operations done", cycle, completed);
      $error("watchdog");
      $finish;
    end
    if (i_rst_n) begin
      // Pops of the ready lists
      for (int port = 0; port < NUM_AXI; port++) begin
        for (int src = 0; src < NUM_SRC; src++) begin
          automatic int index = list_index(port, src);
          if (rd_pop[port][src]) begin
            if (rd_list[index].size() == 0) fail("read pop of an empty list");
            else begin
              void'(rd_list[index].pop_front());
              held[port][src]++;
              if (held[port][src] > held_max[port][src]) held_max[port][src] = held[port][src];
              if (src < NUM_HOSTS && held[port][src] > RRB_HOST_MAX) begin
                fail($sformatf("host %0d holds %0d slots of port %0d", src, held[port][src], port));
              end
            end
          end
          if (wr_pop[port][src]) begin
            if (wr_list[index].size() == 0) fail("write pop of an empty list");
            else begin
              automatic issue_t item = wr_list[index].pop_front();
              if (item.kind == IK_PWRITE) held[port][src]--;
            end
          end
        end
      end

      // Completions
      for (int port = 0; port < NUM_AXI; port++) begin
        if (rd_done_valid[port]) handle_rd_done(port);
        if (wr_done_valid[port]) handle_wr_done(port);
        if (scr_rsp_valid[port]) handle_scrub(port);
        if (scr_ready[port]) begin
          if (scr_queue[port].size() == 0) fail("scrub handshake with nothing offered");
          else void'(scr_queue[port].pop_front());
        end
        if (wb_valid[port]) begin
          wb_seen++;
          if (!expect_wb.exists(wb_dline[port]) || expect_wb[wb_dline[port]] == 0) begin
            fail($sformatf("write-back request for line %0h", wb_dline[port]));
          end else begin
            expect_wb[wb_dline[port]]--;
          end
        end
        if (err_valid[port]) begin
          automatic string key = $sformatf("%0d:%0h", err[port].code, dline_t'(err[port].addr));
          automatic int which = int'(err[port].addr[7]);
          err_seen++;
          if (err[port].code == ER_RSP_ECC && int'(err[port].addr[9:8]) != port) begin
            fail({"record 16 names another port ", key});
          end
          if (expect_err.exists(key) && expect_err[key] > 0) begin
            expect_err[key]--;
          end else if (err[port].code == ER_RSP_ECC && expect_rsp_any[port][which] > 0) begin
            expect_rsp_any[port][which]--;
          end else begin
            fail({"unexpected record ", key});
          end
        end
        lost_seen += int'(err_lost[port]);
      end

      // Packers
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (egr_ready[host]) begin
          automatic egress_t item = egr_queue[host].pop_front();
          egr_expect[host].push_back(item);
          held[item.port][host]--;
        end
        if (egr_data_valid[host]) begin
          if (egr_expect[host].size() == 0) begin
            fail("egress data with no read");
          end else begin
            automatic egress_t item = egr_expect[host].pop_front();
            if (egr_poison[host] != item.poison) fail("egress poison flag");
            if (egr_poison[host]) egr_poison_seen++;
            if (item.check && !item.poison && egr_data[host] !== item.data) begin
              fail($sformatf("host %0d egress data of port %0d slot %0d", host, item.port, item.slot
                   ));
            end
          end
        end
      end

      // Write data buffers answer two cycles after the read
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (wdb_pipe_valid[host]) begin
          wdb_rd_data[host]  <= wdb[host][wdb_pipe_slot[host]].data;
          wdb_rd_mask[host]  <= wdb[host][wdb_pipe_slot[host]].mask;
          wdb_rd_error[host] <= wdb[host][wdb_pipe_slot[host]].error;
        end else begin
          wdb_rd_data[host]  <= random_line();
          wdb_rd_mask[host]  <= {$urandom, $urandom};
          wdb_rd_error[host] <= 1'($urandom);
        end
        wdb_pipe_valid[host] = wdb_rd_valid[host];
        wdb_pipe_slot[host]  = int'(wdb_rd_slot[host]);
        if (wdb_rd_valid[host] && !wdb_rd_last[host]) fail("WDB read without last");
        if (wdb_rd_valid[host]) begin
          if (int'(wdb_rd_slot[host]) >= WDB_WORDS) begin
            fail($sformatf("host %0d buffer read of word %0d", host, wdb_rd_slot[host]));
            wdb_pipe_valid[host] = 1'b0;
          end else if (!wdb_waiting[host][wdb_rd_slot[host]]) begin
            fail($sformatf("host %0d buffer word %0d read with no write waiting for it", host,
                           wdb_rd_slot[host]));
          end else begin
            wdb_waiting[host][wdb_rd_slot[host]] = 1'b0;
          end
        end
      end

      if (random_on) generate_ops();
    end

    // Drive the lists, packers, releases and scrub requests
    for (int port = 0; port < NUM_AXI; port++) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        automatic int index = list_index(port, src);
        rd_valid[port][src] <= rd_list[index].size() > 0;
        rd_head[port][src]  <= rd_list[index].size() > 0 ? rd_list[index][0] : issue_t'('0);
        wr_valid[port][src] <= wr_list[index].size() > 0;
        wr_head[port][src]  <= wr_list[index].size() > 0 ? wr_list[index][0] : issue_t'('0);
      end
      release_valid[port] <= 1'b0;
      if (i_rst_n && release_queue[port].size() > 0) begin
        automatic int slot = release_queue[port].pop_front();
        automatic int owner = release_owner[port].pop_front();
        release_valid[port] <= 1'b1;
        release_slot[port]  <= rrb_idx_t'(slot);
        held[port][owner]--;
      end
      scr_valid[port] <= scr_queue[port].size() > 0;
      scr_req[port]   <= scr_queue[port].size() > 0 ? scr_queue[port][0] : scrub_req_t'('0);
    end
    for (int host = 0; host < NUM_HOSTS; host++) begin
      automatic
      bit
      offer = i_rst_n && egr_queue[host].size() > 0 && !egr_blocked[host] && $urandom_range(
          99, 0
      ) >= egr_stall_pct;
      egr_valid[host] <= offer;
      egr_port[host]  <= offer ? 2'(egr_queue[host][0].port) : 2'($urandom);
      egr_slot[host]  <= offer ? rrb_idx_t'(egr_queue[host][0].slot) : rrb_idx_t'($urandom);
    end
  end


  // Flip bits of an RRB word behind the decoder's back
  function automatic void flip_rrb(int port, int slot, int count);
    automatic int first = $urandom_range(511, 0);
    automatic int second = (first + $urandom_range(500, 1)) % 512;
    for (int index = 0; index < count; index++) begin
      automatic int position = index == 0 ? first : second;
      case (port)
        0: u_dut.g_port[0].u_port.u_rrb.u_ram.mem_r[slot][position] ^= 1'b1;
        1: u_dut.g_port[1].u_port.u_rrb.u_ram.mem_r[slot][position] ^= 1'b1;
        2: u_dut.g_port[2].u_port.u_rrb.u_ram.mem_r[slot][position] ^= 1'b1;
        default: u_dut.g_port[3].u_port.u_rrb.u_ram.mem_r[slot][position] ^= 1'b1;
      endcase
    end
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int port = 0; port < NUM_AXI; port++) begin
        sec_seen += int'(sram_sec[port][0]);
        rd_table_sec_seen[port] += int'(sram_sec[port][1]);
        wr_table_sec_seen[port] += int'(sram_sec[port][2]);
      end
    end
  end

  // Flip bits of a response table word through its model's task
  function automatic logic [39:0] table_pattern(int bits);
    automatic int first = $urandom_range(39, 0);
    automatic int second = (first + $urandom_range(38, 1)) % 40;
    automatic logic [39:0] pattern = '0;
    pattern[first] = 1'b1;
    if (bits == 2) pattern[second] = 1'b1;
    return pattern;
  endfunction

  task automatic flip_rd_table(int port, int bits);
    automatic logic [39:0] pattern = table_pattern(bits);
    case (port)
      0: u_dut.g_port[0].u_port.u_rd_table.u_ram.flip_next_read(pattern);
      1: u_dut.g_port[1].u_port.u_rd_table.u_ram.flip_next_read(pattern);
      2: u_dut.g_port[2].u_port.u_rd_table.u_ram.flip_next_read(pattern);
      default: u_dut.g_port[3].u_port.u_rd_table.u_ram.flip_next_read(pattern);
    endcase
  endtask

  task automatic flip_wr_table(int port, int bits);
    automatic logic [39:0] pattern = table_pattern(bits);
    case (port)
      0: u_dut.g_port[0].u_port.u_wrsp.u_meta.flip_next_read(pattern);
      1: u_dut.g_port[1].u_port.u_wrsp.u_meta.flip_next_read(pattern);
      2: u_dut.g_port[2].u_port.u_wrsp.u_meta.flip_next_read(pattern);
      default: u_dut.g_port[3].u_port.u_wrsp.u_meta.flip_next_read(pattern);
    endcase
  endtask

  // Nothing is accepted in a cycle that starts in reset, which includes the cycle it rises
  logic rst_seen_r = 1'b1;

  always @(posedge i_clk) begin
    if (!rst_seen_r) begin
      if (axi_arvalid != '0 || axi_awvalid != '0 || axi_wvalid != '0 || axi_rready != '0 ||
          axi_bready != '0 || rd_pop != '0 || wr_pop != '0 || egr_ready != '0 ||
          scr_ready != '0 || rd_done_valid != '0 || wr_done_valid != '0) begin
        fail("a port is active in reset or in the cycle it rises");
      end
    end
    rst_seen_r <= i_rst_n;
  end

  // The AXI handshakes stay low in every cycle in which reset is low, the first included
  always @(posedge i_clk) begin
    if (!i_rst_n && (axi_arvalid != '0 || axi_awvalid != '0 || axi_wvalid != '0 ||
                     axi_rready != '0 || axi_bready != '0)) begin
      fail("an AXI valid or ready is high while reset is low");
    end
  end

  // Forget everything in flight at a reset. Lines with a write in flight are set to zeros
  // behind the memory's back, because the write may or may not have landed.
  function automatic void clear_state();
    for (int trk = 0; trk < TRK_IDS; trk++) begin
      if (ops[trk].live && ops[trk].kind != OP_READ && ops[trk].kind != OP_PATROL) begin
        store.delete(ops[trk].dline);
        content[ops[trk].dline] = '0;
        content_poison[ops[trk].dline] = 1'b0;
      end
      ops[trk].live = 1'b0;
    end
    trk_free.delete();
    for (int trk = 0; trk < TRK_IDS; trk++) trk_free.push_back(trk);
    for (int index = 0; index < LIST_NUM; index++) begin
      rd_list[index].delete();
      wr_list[index].delete();
    end
    for (int host = 0; host < NUM_HOSTS; host++) begin
      egr_queue[host].delete();
      egr_expect[host].delete();
      wdb_free[host].delete();
      for (int slot = 0; slot < WDB_SLOTS; slot++) wdb_free[host].push_back(slot);
      snoop_free[host].delete();
      for (int slot = WDB_SLOTS; slot < WDB_WORDS; slot++) snoop_free[host].push_back(slot);
      for (int slot = 0; slot < WDB_WORDS; slot++) wdb_waiting[host][slot] = 1'b0;
      wdb_pipe_valid[host] = 1'b0;
    end
    for (int port = 0; port < NUM_AXI; port++) begin
      release_queue[port].delete();
      release_owner[port].delete();
      scr_queue[port].delete();
      for (int src = 0; src < NUM_SRC; src++) held[port][src] = 0;
    end
    for (int src = 0; src < NUM_SRC; src++) begin
      outstanding[src] = 0;
      ops_issued[src]  = 0;
    end
    scr_pending.delete();
    busy.delete();
    expect_err.delete();
    expect_wb.delete();
  endfunction

  // Grants while hosts 0 and 1 both wait on port 0
  int contended_grants[NUM_HOSTS];

  always @(posedge i_clk) begin
    if (i_rst_n && rd_valid[0][0] && rd_valid[0][1]) begin
      for (int host = 0; host < 2; host++) begin
        if (rd_pop[0][host]) contended_grants[host]++;
      end
    end
  end

  // Idle latency probes
  longint probe_cycle = 0;
  longint head_seen = -1;
  longint ar_seen = -1;
  longint r_seen = -1;
  longint done_seen = -1;
  longint egr_ask_seen = -1;
  longint egr_seen = -1;

  always @(posedge i_clk) begin
    probe_cycle++;
    if (i_rst_n) begin
      if (head_seen < 0 && rd_valid != '0) head_seen = probe_cycle;
      if (ar_seen < 0 && axi_arvalid != '0) ar_seen = probe_cycle;
      if (r_seen < 0 && (axi_rvalid & axi_rready) != '0) r_seen = probe_cycle;
      if (done_seen < 0 && rd_done_valid != '0) done_seen = probe_cycle;
      if (egr_ask_seen < 0 && (egr_valid & egr_ready) != '0) egr_ask_seen = probe_cycle;
      if (egr_seen < 0 && egr_data_valid != '0) egr_seen = probe_cycle;
    end
  end

  function automatic bit all_idle();
    automatic int busy_count = 0;
    for (int src = 0; src < NUM_SRC; src++) busy_count += outstanding[src];
    for (int index = 0; index < LIST_NUM; index++) begin
      busy_count += rd_list[index].size() + wr_list[index].size();
    end
    for (int host = 0; host < NUM_HOSTS; host++) begin
      busy_count += egr_queue[host].size() + egr_expect[host].size();
    end
    for (int port = 0; port < NUM_AXI; port++) begin
      busy_count += release_queue[port].size() + scr_queue[port].size();
    end
    return busy_count == 0;
  endfunction

  task automatic wait_idle();
    do @(negedge i_clk); while (!all_idle() || (random_on && !targets_met()));
    repeat (20) @(negedge i_clk);
  endtask

  function automatic bit targets_met();
    for (int src = 0; src < NUM_SRC; src++) begin
      if (ops_issued[src] < ops_target[src]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic run_one(op_kind_e kind, int src, dline_t dline, int buffer = -1);
    automatic int trk = start_op(kind, src, dline, buffer);
    if (trk < 0) fail("directed operation did not start");
    wait_idle();
  endtask

  // Final checks
  task automatic check_end();
    foreach (expect_err[key]) begin
      if (expect_err[key] != 0) fail({"missing record ", key});
    end
    foreach (expect_wb[line]) begin
      if (expect_wb[line] != 0) fail($sformatf("missing write-back request for %0h", line));
    end
    for (int port = 0; port < NUM_AXI; port++) begin
      for (int src = 0; src < NUM_SRC; src++) begin
        if (held[port][src] != 0)
          fail($sformatf("source %0d still holds slots of port %0d", src, port));
      end
    end
    if (rrb_held != '0) fail("RRB slots still held at the end");
    if (g_axi[0].u_model.outstanding() + g_axi[1].u_model.outstanding() +
        g_axi[2].u_model.outstanding() + g_axi[3].u_model.outstanding() != 0) begin
      fail("memory still has transactions");
    end
    if (g_axi[0].u_model.protocol_errors + g_axi[1].u_model.protocol_errors +
        g_axi[2].u_model.protocol_errors + g_axi[3].u_model.protocol_errors != 0) begin
      fail("AXI burst fields");
    end
    if (sram_sec != '0) fail("SRAM correction without an SRAM error");
    for (int port = 0; port < NUM_AXI; port++) begin
      if (expect_rsp_any[port][0] != 0 || expect_rsp_any[port][1] != 0) begin
        fail($sformatf("missing record 16 of port %0d", port));
      end
    end
    if (rd_table_ded.size() != 0 || wr_table_ded.size() != 0) fail("table flip never taken");
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int slot = 0; slot < WDB_WORDS; slot++) begin
        if (wdb_waiting[host][slot]) fail($sformatf("host %0d buffer word %0d never read", host, slot));
      end
    end
    if (lost_seen != 0) fail($sformatf("%0d records lost in a manager", lost_seen));
    if (completed == 0) fail("nothing completed");
  endtask

  task automatic set_random(int per_source, bit internal);
    for (int src = 0; src < NUM_SRC; src++) begin
      ops_target[src] = src == SRC_INTERNAL ? (internal ? per_source / 2 : 0) : per_source;
    end
    random_on = 1'b1;
  endtask

  initial begin
    string test;
    int seed;
    int wait_cycles;
    longint start_cycle;
    cfg = '0;
    for (int src = 0; src < NUM_SRC; src++) cfg.arb_weight[src] = 4'd2;
    if (!$value$plusargs("test=%s", test)) test = "rw";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    for (int trk = 0; trk < TRK_IDS; trk++) trk_free.push_back(trk);
    for (int host = 0; host < NUM_HOSTS; host++) begin
      for (int slot = 0; slot < WDB_SLOTS; slot++) wdb_free[host].push_back(slot);
      for (int slot = WDB_SLOTS; slot < WDB_WORDS; slot++) snoop_free[host].push_back(slot);
      for (int index = 0; index < POOL_LINES; index++) begin
        pool[host][index] = dline_t'({
          10'($urandom_range(1023, 0)), 5'(index >> 4), 2'(host), 4'(index)
        });
      end
    end
    $display("tb_mem: test %s", test);
    repeat (5) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (3) @(negedge i_clk);
    start_cycle = cycle;

    case (test)
      "rw": begin
        $display("rw: reads, full and partial writes of four hosts on four ports");
        set_random(600, 1'b1);
      end
      "correct": begin
        $display("correct: one device fails on half the reads");
        fault_pct = 50;
        pct_read  = 60;
        pct_write = 10;
        pct_part  = 30;
        set_random(250, 1'b1);
      end
      "poison": begin
        $display("poison: two devices fail on a quarter of the reads, full writes heal");
        fault_two_pct = 25;
        pct_read = 40;
        pct_write = 30;
        pct_part = 30;
        set_random(250, 1'b0);
      end
      "errors": begin
        $display("errors: AXI error responses, WDB double-bit errors and slot releases");
        slverr_pct = 10;
        wdb_error_pct = 10;
        release_pct = 20;
        set_random(400, 1'b1);
      end
      "rrb_cap": begin
        $display("rrb_cap: host 0 stops reading its data, host 1 keeps going on port 0");
        only_port = 0;
        pct_read = 100;
        pct_write = 0;
        pct_part = 0;
        out_limit = 100;
        issue_pct = 60;
        egr_blocked[0] = 1'b1;
        ops_target[0] = 200;
        ops_target[1] = 300;
        random_on = 1'b1;
        repeat (3000) @(negedge i_clk);
        $display("rrb_cap: host 0 holds %0d slots, host 1 finished %0d reads", held[0][0],
                 completed_by_src[1]);
        if (held[0][0] != RRB_HOST_MAX) fail("host 0 did not reach its slot cap");
        if (completed_by_src[1] < 300) fail("host 1 was held up by host 0");
        egr_blocked[0] = 1'b0;
      end
      "pwrite_stream": begin
        $display("pwrite_stream: partial writes of every host to port 2 with reads");
        only_port = 2;
        pct_read = 30;
        pct_write = 0;
        pct_part = 70;
        out_limit = 120;
        issue_pct = 80;
        egr_stall_pct = 50;
        set_random(400, 1'b1);
      end
      "poison_enum": begin
        dline_t line;
        line = pool[0][1];
        $display("poison_enum: a poisoned zero line read with each device stuck");
        wdb_error_pct = 100;
        run_one(OP_WRITE, 0, line);
        wdb_error_pct = 0;
        if (!poisoned(line)) fail("WDB error did not poison the line");
        fault_fixed = 1'b1;
        for (int device = 0; device < 10; device++) begin
          for (int ones = 0; ones < 2; ones++) begin
            fault[line] = '{
                kind: ones != 0 ? FAULT_STUCK1 : FAULT_STUCK0,
                device: device,
                second: 0
            };
            read_slverr[line] = 1'b0;
            run_one(OP_READ, 0, line);
          end
        end
        $display("poison_enum: device 8 reads zeros, by host read and by patrol");
        fault[line] = '{kind: FAULT_STUCK0, device: 8, second: 0};
        run_one(OP_READ, 0, line);
        run_one(OP_PATROL, SRC_INTERNAL, line);
        if (poison_reads != 22) fail($sformatf("%0d poison reads, expected 22", poison_reads));
        $display("poison_enum: a partial write keeps the poison, a full write heals");
        fault[line] = '{kind: FAULT_NONE, device: 0, second: 0};
        run_one(OP_PART, 0, line);
        if (!poisoned(line)) fail("partial write over poison cleared it");
        run_one(OP_WRITE, 0, line);
        run_one(OP_READ, 0, line);
        if (poisoned(line)) fail("full write did not heal the line");
      end
      "idle": begin
        dline_t line;
        line = pool[1][2];
        $display("idle: one read on an idle port");
        lat_min = 30;
        lat_max = 30;
        ready_pct = 100;
        egr_stall_pct = 0;
        fault_fixed = 1'b1;
        @(negedge i_clk);
        start_cycle = cycle;
        run_one(OP_READ, 1, line);
        // Count the arbitration cycle with the AR cycle
        $display("MEASURE mem_head_to_ar %0d cycles target 2", ar_seen - head_seen + 1);
        $display("MEASURE mem_r_to_rd_done %0d cycles target 4", done_seen - r_seen);
        $display("MEASURE mem_egress_read %0d cycles target %0d", egr_seen - egr_ask_seen,
                 RRB_READ_LAT);
        if (ar_seen - head_seen + 1 > 2) fail("arbitration and AR took more than 2 cycles");
        if (done_seen - r_seen > 4) fail("decode and RRB write took more than 4 cycles");
        if (egr_seen - egr_ask_seen != RRB_READ_LAT) fail("egress read latency");
      end
      "sram": begin
        $display("sram: bit flips in the RRB before the packers and merges read it");
        flip_pct  = 40;
        pct_read  = 60;
        pct_write = 10;
        pct_part  = 30;
        set_random(300, 1'b1);
      end
      "tables": begin
        $display("tables: single and double flips in the read and write response tables");
        fault_fixed = 1'b1;
        for (int port = 0; port < NUM_AXI; port++) begin
          automatic dline_t line_a = pool[0][4*port];
          automatic dline_t line_b = pool[0][4*port+1];
          automatic fault_t clean = '{kind: FAULT_NONE, device: 0, second: 0};
          automatic fault_t one = '{kind: FAULT_ONE, device: 3, second: 0};
          fault[line_a] = clean;
          fault[line_b] = clean;
          read_slverr[line_a] = 1'b0;
          read_slverr[line_b] = 1'b0;
          run_one(OP_WRITE, 0, line_a);

          $display("tables: port %0d read table, one bit on a corrected host read", port);
          fault[line_a] = one;
          flip_rd_table(port, 1);
          run_one(OP_READ, 0, line_a);

          $display("tables: port %0d read table, two bits on a corrected host read", port);
          rd_table_ded[line_a] = 1'b1;
          flip_rd_table(port, 2);
          run_one(OP_READ, 0, line_a);

          $display("tables: port %0d read table, two bits on a read with SLVERR", port);
          fault[line_a] = clean;
          read_slverr[line_a] = 1'b1;
          rd_table_ded[line_a] = 1'b1;
          flip_rd_table(port, 2);
          run_one(OP_READ, 0, line_a);
          read_slverr[line_a] = 1'b0;

          $display("tables: port %0d read table, two bits on a partial write, then a read", port);
          rd_table_ded[line_a] = 1'b1;
          flip_rd_table(port, 2);
          run_one(OP_PART, 0, line_a);
          run_one(OP_READ, 0, line_a);

          $display("tables: port %0d read table, two bits on a corrected patrol read", port);
          fault[line_a] = one;
          rd_table_ded[line_a] = 1'b1;
          flip_rd_table(port, 2);
          run_one(OP_PATROL, SRC_INTERNAL, line_a);
          fault[line_a] = clean;

          $display("tables: port %0d write table, one bit on a host write", port);
          flip_wr_table(port, 1);
          run_one(OP_WRITE, 0, line_b);
          run_one(OP_READ, 0, line_b);

          $display("tables: port %0d write table, two bits on a host write, then a read", port);
          wr_table_ded[line_b] = 1'b1;
          flip_wr_table(port, 2);
          run_one(OP_WRITE, 0, line_b);
          run_one(OP_READ, 0, line_b);

          $display("tables: port %0d write table, two bits on a write with SLVERR", port);
          slverr_pct = 100;
          wr_table_ded[line_b] = 1'b1;
          flip_wr_table(port, 2);
          run_one(OP_WRITE, 0, line_b);
          slverr_pct = 0;
          write_slverr[line_b] = 1'b0;

          $display("tables: port %0d write table, two bits on a zero-fill write", port);
          wr_table_ded[line_b] = 1'b1;
          flip_wr_table(port, 2);
          run_one(OP_ZERO, SRC_INTERNAL, line_b);

          $display("tables: port %0d write table, two bits on a write-back", port);
          wr_table_ded[line_a] = 1'b1;
          flip_wr_table(port, 2);
          run_one(OP_WB, SRC_INTERNAL, line_a);
          run_one(OP_READ, 0, line_a);

          $display("tables: port %0d counted %0d read table and %0d write table corrections",
                   port, rd_table_sec_seen[port], wr_table_sec_seen[port]);
          if (rd_table_sec_seen[port] != 1) fail("read table corrections not counted exactly");
          if (wr_table_sec_seen[port] != 1) fail("write table corrections not counted exactly");
        end
        if (sec_seen != 0) fail("RRB corrections without an RRB flip");
      end
      "reset": begin
        $display("reset: reset in mid-traffic, then traffic from the first cycle after it");
        set_random(400, 1'b1);
        repeat (1500) @(negedge i_clk);
        random_on = 1'b0;
        i_rst_n   = 1'b0;
        $display("reset: asserted with %0d operations done", completed);
        repeat (4) @(negedge i_clk);
        clear_state();

        // Offer requests while reset is still low, so they wait through the cycle it rises
        for (int src = 0; src < NUM_SRC; src++) begin
          void'(start_op(src == SRC_INTERNAL ? OP_PATROL : OP_READ, src, pool[src%NUM_HOSTS][src]));
        end
        repeat (2) @(negedge i_clk);
        i_rst_n   = 1'b1;
        random_on = 1'b1;
        $display("reset: released");
      end
      "reset_gate": begin
        $display("reset_gate: reset just after an edge with an address or beat offered");
        set_random(400, 1'b1);
        repeat (300) @(negedge i_clk);

        // Wait for an offer while traffic still runs, which the random streams of the two
        // simulators reach at different cycles
        wait_cycles = 0;
        do begin
          @(posedge i_clk);
          #1;
          wait_cycles++;
        end while (axi_arvalid == '0 && axi_awvalid == '0 && axi_wvalid == '0 && wait_cycles < 2000);
        if (wait_cycles >= 2000) fail("no AXI address or beat offered in 2,000 cycles before the reset");
        $display("reset_gate: AR %h AW %h W %h R %h B %h before reset", axi_arvalid, axi_awvalid,
                 axi_wvalid, axi_rready, axi_bready);
        random_on = 1'b0;
        i_rst_n   = 1'b0;
        #1;
        $display("reset_gate: AR %h AW %h W %h R %h B %h in the first cycle of reset", axi_arvalid,
                 axi_awvalid, axi_wvalid, axi_rready, axi_bready);
        if (axi_arvalid != '0 || axi_awvalid != '0 || axi_wvalid != '0 || axi_rready != '0 ||
            axi_bready != '0) begin
          fail("an AXI valid or ready is high in the first cycle of reset");
        end
        repeat (4) @(negedge i_clk);
        clear_state();
        i_rst_n   = 1'b1;
        random_on = 1'b1;
        $display("reset_gate: released");
      end
      "weights": begin
        $display("weights: hosts 0 and 1 share port 0 with weights 6 and 2");
        cfg.arb_weight[0] = 4'd6;
        cfg.arb_weight[1] = 4'd2;
        only_port = 0;
        lat_min = 4;
        lat_max = 8;
        ready_pct = 100;
        egr_stall_pct = 0;
        issue_pct = 100;
        pct_read = 100;
        pct_write = 0;
        pct_part = 0;
        ops_target[0] = 1200;
        ops_target[1] = 1200;
        random_on = 1'b1;
      end
      "throughput": begin
        $display("throughput: four hosts, 100 to 200 cycles of memory latency");
        lat_min = 100;
        lat_max = 200;
        ready_pct = 100;
        egr_stall_pct = 0;
        issue_pct = 100;
        out_limit = 128;
        pct_read = 70;
        pct_write = 30;
        pct_part = 0;
        set_random(1500, 1'b0);
      end
      "snoop": begin
        $display("snoop: snoop data from every buffer and poison writes on every list");
        $display("snoop: internal writes and partial writes from host buffers");
        pct_snoop = 20;
        pct_poison = 10;
        pct_internal_write = 20;
        set_random(500, 1'b1);
      end
      "snoop_errors": begin
        $display("snoop_errors: snoop data with double-bit errors and AXI error responses");
        pct_snoop = 30;
        pct_poison = 10;
        pct_internal_write = 20;
        wdb_error_pct = 10;
        slverr_pct = 10;
        set_random(400, 1'b1);
      end
      "snoop_directed": begin
        automatic dline_t line_a = pool[0][5];
        automatic dline_t line_b = pool[3][6];
        fault_fixed = 1'b1;
        fault[line_a] = '{kind: FAULT_NONE, device: 0, second: 0};
        fault[line_b] = '{kind: FAULT_NONE, device: 0, second: 0};
        read_slverr[line_a] = 1'b0;
        read_slverr[line_b] = 1'b0;
        $display("snoop_directed: host 0 writes snoop data from host 2, host 1 reads it");
        run_one(OP_SNOOP, 0, line_a, 2);
        run_one(OP_READ, 1, line_a);
        $display("snoop_directed: an internal tracker writes snoop data from host 3");
        run_one(OP_SNOOP, SRC_INTERNAL, line_b, 3);
        run_one(OP_READ, 3, line_b);
        $display("snoop_directed: an internal tracker writes and partly writes from host 1");
        run_one(OP_WRITE, SRC_INTERNAL, line_b, 1);
        run_one(OP_PART, SRC_INTERNAL, line_b, 1);
        run_one(OP_READ, 2, line_b);
        $display("snoop_directed: host 1 writes the line poisoned with no data");
        run_one(OP_POISON, 1, line_a);
        if (!poisoned(line_a)) fail("poison write left the line good");
        run_one(OP_READ, 2, line_a);
        $display("snoop_directed: a double-bit error in a snoop slot poisons the line");
        run_one(OP_WRITE, 0, line_b);
        wdb_error_pct = 100;
        run_one(OP_SNOOP, 2, line_b, 1);
        wdb_error_pct = 0;
        if (!poisoned(line_b)) fail("snoop slot error left the line good");
        run_one(OP_READ, 0, line_b);
        $display("snoop_directed: a full write heals both lines");
        run_one(OP_WRITE, 2, line_a);
        run_one(OP_SNOOP, 3, line_b, 0);
        run_one(OP_READ, 0, line_a);
        run_one(OP_READ, 1, line_b);
        if (poisoned(line_a) || poisoned(line_b)) fail("a write did not heal its line");
        if (poison_reads != 2) fail($sformatf("%0d poison reads, expected 2", poison_reads));
      end
      default: fail({"unknown test ", test});
    endcase

    wait_idle();
    if (test == "throughput") begin
      automatic longint beats = 0;
      real rate;
      for (int port = 0; port < NUM_AXI; port++) beats += r_beats[port] + w_beats[port];
      rate = real'(beats) / real'(NUM_AXI) / real'(cycle - start_cycle - 20);
      $display("MEASURE mem_port_lines_per_cycle %0.3f lines target 0.67", rate);
      if (rate < 0.67) fail("port throughput below 0.67 lines per cycle");
    end
    if (test == "correct" && (corrected_reads == 0 || wb_seen == 0)) fail("no correction seen");
    if (test == "weights") begin
      real share;
      share = real'(contended_grants[0]) / real'(contended_grants[0] + contended_grants[1] + 1);
      $display("weights: %0d and %0d grants while both waited", contended_grants[0],
               contended_grants[1]);
      $display("MEASURE mem_weighted_share %0.3f of grants target 0.750", share);
      if (contended_grants[1] == 0 || share < 0.70 || share > 0.80) fail("weighted share");
    end
    if (test == "sram") begin
      $display("sram: %0d single and %0d double flips, %0d corrections, %0d poisoned egress reads",
               single_flips, double_flips, sec_seen, egr_poison_seen);
      if (single_flips == 0 || sec_seen != single_flips) fail("SRAM corrections");
      if (double_flips == 0 || egr_poison_seen == 0) fail("SRAM double-bit errors");
    end
    if (test == "poison" && poison_reads == 0) fail("no poison seen");
    if (test.substr(0, 4) == "snoop") begin
      $display("snoop: %0d snoop data writes, %0d poison writes, %0d fetches from another buffer",
               snoop_writes, poison_writes, foreign_fetches);
      if (snoop_writes == 0 || poison_writes == 0 || foreign_fetches == 0) fail("no snoop traffic");
    end
    check_end();
    $display("%0d operations, %0d corrected reads, %0d poison reads, %0d records, %0d write-backs",
             completed, corrected_reads, poison_reads, err_seen, wb_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED %0d mismatches", errors);
      $error("mismatches");
    end
    $finish;
  end

endmodule
