// Memory request issue

module jpm_mem_issue
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_run,
    input logic [NUM_SRC-1:0][3:0] i_weight,

    // Ready lists of this port
    input  logic   [NUM_SRC-1:0] i_rd_valid,
    input  issue_t [NUM_SRC-1:0] i_rd_head,
    output logic   [NUM_SRC-1:0] o_rd_pop,
    input  logic   [NUM_SRC-1:0] i_wr_valid,
    input  issue_t [NUM_SRC-1:0] i_wr_head,
    output logic   [NUM_SRC-1:0] o_wr_pop,

    // Scrub engine, and the zero-fill answers that return its credits
    input  logic       i_scr_valid,
    input  scrub_req_t i_scr_req,
    output logic       o_scr_ready,
    input  logic       i_zero_pop,

    // Resources for a new request
    input logic [ HOST_W-1:0] i_wdb_host,
    input logic               i_rrb_free_valid,
    input logic [NUM_SRC-1:0] i_rrb_room,
    input logic               i_wt_free_valid,
    input logic               i_beat_room,

    // Request issued in this cycle
    output logic     o_issue_read,
    output logic     o_issue_write,
    output logic     o_issue_scrub,
    output axi_id_t  o_issue_id,
    output dline_t   o_issue_dline,
    output src_t     o_source,
    output logic     o_needs_wdb,
    output rd_meta_t o_rd_meta,
    output issue_t   o_wr_pick,

    // AXI4 address channels
    output logic      o_arvalid,
    input  logic      i_arready,
    output axi_id_t   o_arid,
    output axi_addr_t o_araddr,
    output logic      o_awvalid,
    input  logic      i_awready,
    output axi_id_t   o_awid,
    output axi_addr_t o_awaddr
);

  localparam int SRC_IDX_W = $clog2(NUM_SRC);

  logic                  ar_full;
  logic                  aw_full;
  logic [ZERO_CNT_W-1:0] zero_count_r;
  logic                  prefer_scrub_r;

  // Candidates per source. The scrub engine shares the internal source with the
  // internal trackers and takes turns with them.
  logic                  scrub_patrol;
  logic                  scrub_zero;
  logic                  internal_rd_scrub;
  logic                  internal_wr_scrub;
  logic [   NUM_SRC-1:0] rd_want;
  logic [   NUM_SRC-1:0] wr_want;
  logic [   NUM_SRC-1:0] wr_fetch;
  logic [   NUM_SRC-1:0] wr_wdb_ok;
  logic [   NUM_SRC-1:0] wr_needs_wdb;
  logic [   NUM_SRC-1:0] rd_ok;
  logic [   NUM_SRC-1:0] wr_ok;
  logic [   NUM_SRC-1:0] request;

  // Find the write heads that fetch data, and whether their buffer is this port's next
  // cycle. A write reads the buffer that wdb_host names, which for snoop data is the
  // snooped host's and not the list's own. A poison write and a write-back fetch nothing.
  always_comb begin
    for (int source = 0; source < NUM_SRC; source++) begin
      wr_fetch[source] = !i_wr_head[source].writeback &&
          !(i_wr_head[source].kind == IK_WRITE && i_wr_head[source].poison);
      wr_wdb_ok[source] = !wr_fetch[source] || i_wdb_host == i_wr_head[source].wdb_host;
    end
  end

  // Let a zero-fill past an internal write that waits for its buffer's turn
  assign scrub_patrol = i_scr_valid && i_scr_req.kind == SK_PATROL;
  assign scrub_zero = i_scr_valid && i_scr_req.kind == SK_ZERO && zero_count_r < ZERO_CNT_W'(ZERO_MAX);
  assign internal_rd_scrub = scrub_patrol && (!i_rd_valid[SRC_INTERNAL] || prefer_scrub_r);
  assign internal_wr_scrub = scrub_zero &&
      (!i_wr_valid[SRC_INTERNAL] || prefer_scrub_r || !wr_wdb_ok[SRC_INTERNAL]);

  always_comb begin
    rd_want = i_rd_valid;
    wr_want = i_wr_valid;
    rd_want[SRC_INTERNAL] = i_rd_valid[SRC_INTERNAL] || scrub_patrol;
    wr_want[SRC_INTERNAL] = i_wr_valid[SRC_INTERNAL] || scrub_zero;
    wr_needs_wdb = wr_fetch;
    wr_needs_wdb[SRC_INTERNAL] = wr_fetch[SRC_INTERNAL] && !internal_wr_scrub;
    for (int source = 0; source < NUM_SRC; source++) begin
      rd_ok[source] = rd_want[source] && !ar_full && i_rrb_free_valid && i_rrb_room[source];
      wr_ok[source] = wr_want[source] && !aw_full && i_beat_room && i_wt_free_valid &&
          (wr_wdb_ok[source] || (source == SRC_INTERNAL && internal_wr_scrub));
    end
    request = i_run ? (rd_ok | wr_ok) : '0;
  end

  // Arbitration
  logic [NUM_SRC-1:0] grant;
  logic [SRC_IDX_W-1:0] grant_index;
  logic grant_valid;

  jpm_mem_arb #(
      .SOURCES(NUM_SRC)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_weight (i_weight),
      .i_request(request),
      .i_advance(1'b1),
      .o_grant  (grant),
      .o_index  (grant_index),
      .o_valid  (grant_valid)
  );

  // Serve the write list of the chosen source ahead of its reads, because a write phase
  // needs no RRB slot and frees the one its read phase holds.
  logic issue_write;
  logic issue_read;
  logic issue_scrub;
  // Read heads carry write fields, which only the write path reads
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t rd_pick;
  /* verilator lint_on UNUSEDSIGNAL */
  issue_t wr_pick;
  axi_id_t [NUM_SRC-1:0] rd_head_id;
  axi_id_t [NUM_SRC-1:0] wr_head_id;
  axi_id_t rd_pick_id;
  axi_id_t wr_pick_id;
  dline_t issue_dline;
  axi_id_t issue_id;
  logic grant_needs_wdb;

  assign issue_write = (grant & wr_ok) != '0;
  assign issue_read = grant_valid && !issue_write;
  assign grant_needs_wdb = (grant & wr_needs_wdb) != '0;

  // Hash each head's line ahead of the grant, which arrives late
  always_comb begin
    rd_pick    = '0;
    wr_pick    = '0;
    rd_pick_id = '0;
    wr_pick_id = '0;
    for (int source = 0; source < NUM_SRC; source++) begin
      rd_head_id[source] = line_id(i_rd_head[source].dline);
      wr_head_id[source] = line_id(i_wr_head[source].dline);
      if (grant[source]) begin
        rd_pick    = i_rd_head[source];
        wr_pick    = i_wr_head[source];
        rd_pick_id = rd_head_id[source];
        wr_pick_id = wr_head_id[source];
      end
    end
  end

  assign issue_scrub = grant_valid && grant_index == SRC_IDX_W'(SRC_INTERNAL) &&
      (issue_write ? internal_wr_scrub : internal_rd_scrub);

  always_comb begin
    if (issue_scrub) issue_dline = i_scr_req.dline;
    else if (issue_write) issue_dline = wr_pick.dline;
    else issue_dline = rd_pick.dline;
    if (issue_scrub) issue_id = issue_write ? ID_ZERO : ID_PATROL;
    else issue_id = issue_write ? wr_pick_id : rd_pick_id;
  end

  always_comb begin
    o_rd_pop = '0;
    o_wr_pop = '0;
    if (!issue_scrub) begin
      o_rd_pop = issue_read ? grant : '0;
      o_wr_pop = issue_write ? grant : '0;
    end
  end

  assign o_scr_ready = issue_scrub;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_scrub_r <= 1'b0;
    end else if (grant_valid && grant_index == SRC_IDX_W'(SRC_INTERNAL)) begin
      prefer_scrub_r <= !issue_scrub;
    end
  end

  // Count zero-fill writes until their answers leave
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_count_r <= '0;
    end else begin
      zero_count_r <= zero_count_r + ZERO_CNT_W'(issue_write && issue_scrub) -
          ZERO_CNT_W'(i_zero_pop);
    end
  end

  // Describe the new read for its ID list and table
  rd_meta_t issue_rd_meta;

  always_comb begin
    issue_rd_meta.trk   = rd_pick.trk;

    issue_rd_meta.dline = issue_dline;
    if (issue_scrub) begin
      issue_rd_meta.trk  = '0;
      issue_rd_meta.kind = RK_PATROL;
    end else if (rd_pick.kind == IK_PREAD) begin
      issue_rd_meta.kind = RK_PART;
    end else begin
      issue_rd_meta.kind = RK_HOST;
    end
  end

  assign o_issue_read  = issue_read;
  assign o_issue_write = issue_write;
  assign o_issue_scrub = issue_scrub;
  assign o_issue_id    = issue_id;
  assign o_issue_dline = issue_dline;
  assign o_source      = src_t'(grant_index);
  assign o_needs_wdb   = grant_needs_wdb;
  assign o_rd_meta     = issue_rd_meta;
  assign o_wr_pick     = wr_pick;

  // Address queues. Credits and full flags do the flow control, so FIFO counts are left open.
  addr_req_t issue_req;
  addr_req_t ar_head;
  addr_req_t aw_head;
  logic ar_empty;
  logic aw_empty;

  assign issue_req = '{id: issue_id, addr: port_addr(issue_dline)};

  /* verilator lint_off PINCONNECTEMPTY */
  jpm_fifo #(
      .WIDTH($bits(addr_req_t)),
      .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (issue_read),
      .i_data (issue_req),
      .o_full (ar_full),
      .i_pop  (o_arvalid && i_arready),
      .o_data (ar_head),
      .o_empty(ar_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  jpm_fifo #(
      .WIDTH($bits(addr_req_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (issue_write),
      .i_data (issue_req),
      .o_full (aw_full),
      .i_pop  (o_awvalid && i_awready),
      .o_data (aw_head),
      .o_empty(aw_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Offer no address from the first cycle of a reset, before any edge has seen it
  assign o_arvalid = !ar_empty && i_rst_n;
  assign o_arid    = ar_head.id;
  assign o_araddr  = ar_head.addr;
  assign o_awvalid = !aw_empty && i_rst_n;
  assign o_awid    = aw_head.id;
  assign o_awaddr  = aw_head.addr;

  // Assertions
  a_no_address_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_arvalid && !o_awvalid);
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && !i_arready |=> o_arvalid && $stable(
      {o_arid, o_araddr}
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      {o_awid, o_awaddr}
  ));
  a_zero_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero_count_r <= ZERO_CNT_W'(ZERO_MAX));
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {issue_read, issue_write}
  ) && $onehot0(
      o_rd_pop | o_wr_pop
  ));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((o_rd_pop & ~i_rd_valid) == '0) && ((o_wr_pop & ~i_wr_valid) == '0));
  a_scrub_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scr_ready |-> i_scr_valid);
  a_issue_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   grant_valid && !issue_scrub |-> issue_id == line_id(
      issue_dline
  ));
  a_write_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_write && !issue_scrub |-> wr_pick.kind inside {IK_WRITE, IK_PWRITE});
  a_read_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_read && !issue_scrub |-> rd_pick.kind inside {IK_READ, IK_PREAD});
  a_wdb_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_write && !issue_scrub && grant_needs_wdb |->
                   wr_pick.wdb_host == i_wdb_host);
  a_snoop_slot_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_write && !issue_scrub && grant_needs_wdb &&
                   wr_pick.wdb_slot >= WDB_IDX_W'(WDB_SLOTS) |-> wr_pick.kind == IK_WRITE);
  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_write && !issue_scrub && grant_needs_wdb |->
                   wr_pick.wdb_slot < WDB_IDX_W'(WDB_WORDS));

endmodule
