// One AXI4 memory manager

module jpm_mem_port
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
#(
    parameter  int PORT    = 0,
    localparam int LOST_W  = $clog2(ERR_DEPTH + 1)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic [NUM_SRC-1:0][3:0] i_weight,

    // AXI4 manager
    output logic      o_awvalid,
    input  logic      i_awready,
    output axi_id_t   o_awid,
    output axi_addr_t o_awaddr,
    output logic      o_wvalid,
    input  logic      i_wready,
    output line_t     o_wdata,
    output ecc_t      o_wuser,
    input  logic      i_bvalid,
    output logic      o_bready,
    input  axi_id_t   i_bid,
    input  logic      i_berror,
    output logic      o_arvalid,
    input  logic      i_arready,
    output axi_id_t   o_arid,
    output axi_addr_t o_araddr,
    input  logic      i_rvalid,
    output logic      o_rready,
    input  axi_id_t   i_rid,
    input  line_t     i_rdata,
    input  logic      i_rerror,
    input  ecc_t      i_ruser,

    // Ready lists of this port
    input  logic   [NUM_SRC-1:0] i_rd_valid,
    input  issue_t [NUM_SRC-1:0] i_rd_head,
    output logic   [NUM_SRC-1:0] o_rd_pop,
    input  logic   [NUM_SRC-1:0] i_wr_valid,
    input  issue_t [NUM_SRC-1:0] i_wr_head,
    output logic   [NUM_SRC-1:0] o_wr_pop,

    // Completions
    output logic                     o_rd_done_valid,
    output rd_done_t                 o_rd_done,
    output logic                     o_wr_done_valid,
    output wr_done_t                 o_wr_done,
    input  logic                     i_rrb_release_valid,
    input  rrb_idx_t                 i_rrb_release_slot,
    output logic     [NUM_HOSTS-1:0] o_rrb_held,

    // Write data fetch; this port owns the WDB of host i_wdb_host next cycle
    input  logic     [   HOST_W-1:0] i_wdb_host,
    output logic                     o_wdb_rd_valid,
    output wdb_idx_t                 o_wdb_rd_slot,
    input  line_t    [NUM_HOSTS-1:0] i_wdb_rd_data,
    input  mask_t    [NUM_HOSTS-1:0] i_wdb_rd_mask,
    input  logic     [NUM_HOSTS-1:0] i_wdb_rd_error,

    // Egress reads of the RRB; data one cycle after the read
    output logic     o_rrb_busy,
    input  logic     i_egr_valid,
    input  rrb_idx_t i_egr_slot,
    output line_t    o_egr_data,
    output logic     o_egr_ded,

    // Scrub engine
    input  logic       i_scr_valid,
    input  scrub_req_t i_scr_req,
    output logic       o_scr_ready,
    output logic       o_scr_rsp_valid,
    output scrub_rsp_t o_scr_rsp,
    output logic       o_wb_valid,
    output dline_t     o_wb_dline,

    // Records, and those lost to a full record queue
    output logic              o_err_valid,
    output err_rec_t          o_err,
    output logic [LOST_W-1:0] o_err_lost,

    // Corrections of the write table, read table and RRB, in that order from bit 2
    output logic [2:0] o_sram_sec
);

  localparam int SRC_IDX_W = $clog2(NUM_SRC);
  localparam int ERR_SOURCES = 4;

  // Run flag, low in reset and in the cycle reset rises
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign o_rready = run_r;
  assign o_bready = run_r;

  // Read response stages. The R beat enters the decoder straight from the pins, and its ID
  // list from flops at R2. The slot, error flag and tracker follow the decoder to R4.
  logic                      r0_valid;
  line_t                     r0_data;
  ecc_t                      r0_check;
  logic                      r2_valid_r;
  axi_id_t                   r2_id_r;
  rrb_idx_t                  r2_slot;
  logic                      r2_error_r;
  logic                      r3_valid_r;
  rrb_idx_t                  r3_slot_r;
  logic                      r3_error_r;
  logic                      r4_valid_r;
  rrb_idx_t                  r4_slot_r;
  logic                      r4_error_r;
  trk_id_t                   r4_trk;
  logic     [           1:0] r4_kind;
  dline_t                    r4_dline;
  logic                      r4_table_sec;
  logic                      r4_table_ded;
  logic                      dec_valid;
  line_t                     dec_data;
  logic     [           1:0] dec_result;
  logic     [           3:0] dec_device;

  // Resources for a new request
  logic                      ar_full;
  logic                      aw_full;
  logic     [   W_CNT_W-1:0] w_count_r;
  logic     [ZERO_CNT_W-1:0] zero_count_r;
  logic                      wt_free_valid;
  wt_idx_t                   wt_free_slot;
  logic                      rrb_free_valid;
  rrb_idx_t                  rrb_free_slot;
  logic     [   NUM_SRC-1:0] rrb_room;
  logic                      prefer_scrub_r;

  // Candidates per source. The scrub engine shares the internal source with the
  // internal trackers and takes turns with them.
  logic                      scrub_patrol;
  logic                      scrub_zero;
  logic                      internal_rd_scrub;
  logic                      internal_wr_scrub;
  logic     [   NUM_SRC-1:0] rd_want;
  logic     [   NUM_SRC-1:0] wr_want;
  logic     [   NUM_SRC-1:0] wr_needs_wdb;
  logic     [   NUM_SRC-1:0] rd_ok;
  logic     [   NUM_SRC-1:0] wr_ok;
  logic     [   NUM_SRC-1:0] request;

  assign scrub_patrol = i_scr_valid && i_scr_req.kind == SK_PATROL;
  assign scrub_zero = i_scr_valid && i_scr_req.kind == SK_ZERO && zero_count_r < ZERO_CNT_W'(ZERO_MAX);
  assign internal_rd_scrub = scrub_patrol && (!i_rd_valid[SRC_INTERNAL] || prefer_scrub_r);
  assign internal_wr_scrub = scrub_zero && (!i_wr_valid[SRC_INTERNAL] || prefer_scrub_r);

  always_comb begin
    rd_want = i_rd_valid;
    wr_want = i_wr_valid;
    rd_want[SRC_INTERNAL] = i_rd_valid[SRC_INTERNAL] || scrub_patrol;
    wr_want[SRC_INTERNAL] = i_wr_valid[SRC_INTERNAL] || scrub_zero;
    for (int source = 0; source < NUM_SRC; source++) begin
      wr_needs_wdb[source] = source != SRC_INTERNAL && !i_wr_head[source].writeback;
      rd_ok[source] = rd_want[source] && !ar_full && rrb_free_valid && rrb_room[source];
      wr_ok[source] = wr_want[source] && !aw_full && w_count_r < W_CNT_W'(W_DEPTH) &&
          wt_free_valid && (!wr_needs_wdb[source] || i_wdb_host == HOST_W'(source));
    end
    request = run_r ? (rd_ok | wr_ok) : '0;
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
  // Read heads carry write fields, and a write head's writeback flag is read per source
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t rd_pick;
  issue_t wr_pick;
  /* verilator lint_on UNUSEDSIGNAL */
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

  assign o_arvalid = !ar_empty;
  assign o_arid    = ar_head.id;
  assign o_araddr  = ar_head.addr;
  assign o_awvalid = !aw_empty;
  assign o_awid    = aw_head.id;
  assign o_awaddr  = aw_head.addr;

  // Register the new read for its ID list
  logic     link_rd_valid_r;
  axi_id_t  link_rd_id_r;
  rrb_idx_t link_rd_slot_r;
  rd_meta_t link_rd_meta_r;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_rd_valid_r <= 1'b0;
    end else begin
      link_rd_valid_r <= issue_read;
    end
  end

  always_ff @(posedge i_clk) begin
    link_rd_id_r   <= issue_id;
    link_rd_slot_r <= rrb_free_slot;
    link_rd_meta_r <= issue_rd_meta;
  end

  // Write pipeline: W1 fetches, W3 merges and encodes, W5 queues the beat
  logic                  w1_valid_r;
  axi_id_t               w1_id_r;
  wt_idx_t               w1_widx_r;
  wr_meta_t              w1_meta_r;
  logic     [HOST_W-1:0] w1_host_r;
  logic                  w1_full_r;
  logic                  w1_wdb_r;
  logic                  w1_merge_r;
  logic                  w1_poison_r;
  rrb_idx_t              w1_rrb_slot_r;
  wdb_idx_t              w1_wdb_slot_r;
  logic                  w2_valid_r;
  wt_idx_t               w2_widx_r;
  logic     [HOST_W-1:0] w2_host_r;
  logic                  w2_full_r;
  logic                  w2_wdb_r;
  logic                  w2_merge_r;
  logic                  w2_poison_r;
  logic                  w2_zero_r;
  logic                  w3_valid_r;
  wt_idx_t               w3_widx_r;
  logic     [HOST_W-1:0] w3_host_r;
  logic                  w3_full_r;
  logic                  w3_wdb_r;

  logic                  w3_poison_r;
  logic                  w3_zero_r;
  dline_t                w2_dline_r;
  dline_t                w3_dline_r;
  line_t                 w3_old_r;
  logic                  w3_old_bad_r;
  wr_meta_t              issue_wr_meta;

  assign issue_wr_meta = '{trk: wr_pick.trk, zero: issue_scrub, dline: issue_dline};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
      w3_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= issue_write;
      w2_valid_r <= w1_valid_r;
      w3_valid_r <= w2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    w1_id_r       <= issue_id;
    w1_widx_r     <= wt_free_slot;
    w1_meta_r     <= issue_wr_meta;
    w1_host_r     <= HOST_W'(grant_index);
    w1_full_r     <= issue_scrub || wr_pick.kind == IK_WRITE;
    w1_wdb_r      <= !issue_scrub && grant_needs_wdb;
    w1_merge_r    <= !issue_scrub && wr_pick.kind == IK_PWRITE;
    w1_poison_r   <= !issue_scrub && wr_pick.poison;
    w1_rrb_slot_r <= wr_pick.rrb_slot;
    w1_wdb_slot_r <= wr_pick.wdb_slot;
    w2_widx_r     <= w1_widx_r;
    w2_host_r     <= w1_host_r;
    w2_full_r     <= w1_full_r;
    w2_wdb_r      <= w1_wdb_r;
    w2_merge_r    <= w1_merge_r;
    w2_poison_r   <= w1_poison_r;
    w2_zero_r     <= w1_meta_r.zero;
    w2_dline_r    <= w1_meta_r.dline;
    w3_widx_r     <= w2_widx_r;
    w3_host_r     <= w2_host_r;
    w3_full_r     <= w2_full_r;
    w3_wdb_r      <= w2_wdb_r;

    w3_poison_r   <= w2_poison_r;
    w3_zero_r     <= w2_zero_r;
    w3_dline_r    <= w2_dline_r;
  end

  // Fetch write data and the old line
  line_t rrb_rd_data;
  logic rrb_rd_sec;
  logic rrb_rd_ded;
  rrb_idx_t rrb_ded_slot;
  logic rrb_rd_valid;
  rrb_idx_t rrb_rd_slot;

  assign o_wdb_rd_valid = w1_valid_r && w1_wdb_r;
  assign o_wdb_rd_slot = w1_wdb_slot_r;
  assign o_rrb_busy = w1_valid_r && w1_merge_r;
  assign rrb_rd_valid = o_rrb_busy || i_egr_valid;
  assign rrb_rd_slot = o_rrb_busy ? w1_rrb_slot_r : i_egr_slot;
  assign o_egr_data = rrb_rd_data;
  assign o_egr_ded = rrb_rd_ded;

  always_ff @(posedge i_clk) begin
    w3_old_r     <= w2_merge_r ? rrb_rd_data : '0;
    w3_old_bad_r <= w2_merge_r && rrb_rd_ded;
  end

  // Merge and encode
  logic  w3_error;
  logic  enc_valid;
  line_t enc_data;
  ecc_t  enc_check;
  line_t w3_new;
  mask_t w3_mask;

  assign w3_error = w3_poison_r || (w3_wdb_r && i_wdb_rd_error[w3_host_r]) || w3_old_bad_r;
  assign w3_new   = w3_zero_r ? '0 : i_wdb_rd_data[w3_host_r];

  always_comb begin
    if (w3_full_r) w3_mask = '1;
    else if (w3_wdb_r) w3_mask = i_wdb_rd_mask[w3_host_r];
    else w3_mask = '0;
  end


  jpm_ecc u_ecc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enc_valid (w3_valid_r),
      .i_enc_new   (w3_new),
      .i_enc_mask  (w3_mask),
      .i_enc_old   (w3_old_r),
      .i_enc_poison(w3_error),
      .o_enc_valid (enc_valid),
      .o_enc_data  (enc_data),
      .o_enc_check (enc_check),
      .i_dec_valid (r0_valid),
      .i_dec_data  (r0_data),
      .i_dec_check (r0_check),
      .o_dec_valid (dec_valid),
      .o_dec_data  (dec_data),
      .o_dec_result(dec_result),
      .o_dec_device(dec_device)
  );

  // Write beats, counted from issue so the queue never overflows
  wbeat_t w_beat;
  wbeat_t w_head;
  logic   w_empty;

  assign w_beat = '{data: enc_data, check: enc_check};

  /* verilator lint_off PINCONNECTEMPTY */
  jpm_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (enc_valid),
      .i_data (w_beat),
      .o_full (),
      .i_pop  (o_wvalid && i_wready),
      .o_data (w_head),
      .o_empty(w_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_wvalid = !w_empty;
  assign o_wdata  = w_head.data;
  assign o_wuser  = w_head.check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_count_r <= '0;
    end else begin
      w_count_r <= w_count_r + W_CNT_W'(issue_write) - W_CNT_W'(o_wvalid && i_wready);
    end
  end

  // Zero the beat of an error response on its way in, so the decoder hands the RRB a clean
  // zero line and the write port needs no mux behind the decoder.
  assign r0_valid = i_rvalid && o_rready;
  assign r0_data  = i_rerror ? '0 : i_rdata;
  assign r0_check = i_rerror ? '0 : i_ruser;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid_r <= 1'b0;
      r3_valid_r <= 1'b0;
      r4_valid_r <= 1'b0;
    end else begin
      r2_valid_r <= r0_valid;
      r3_valid_r <= r2_valid_r;
      r4_valid_r <= r3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r2_id_r    <= i_rid;
    r2_error_r <= i_rerror;
    r3_slot_r  <= r2_slot;
    r3_error_r <= r2_error_r;
    r4_slot_r  <= r3_slot_r;
    r4_error_r <= r3_error_r;
  end

  jpm_mem_idlist #(
      .ENTRIES(RRB_SLOTS),
      .ID_W   (AXI_ID_W)
  ) u_rd_list (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (link_rd_valid_r),
      .i_push_id   (link_rd_id_r),
      .i_push_entry(link_rd_slot_r),
      .i_pop       (r2_valid_r),
      .i_pop_id    (r2_id_r),
      .o_pop_entry (r2_slot)
  );

  jpm_mem_rdtab u_rd_table (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_valid(link_rd_valid_r),
      .i_link_slot (link_rd_slot_r),
      .i_link_meta (link_rd_meta_r),
      .i_r2_valid  (r2_valid_r),
      .i_r2_slot   (r2_slot),
      .i_r3_valid  (r3_valid_r),
      .i_r3_slot   (r3_slot_r),
      .o_r4_trk    (r4_trk),
      .o_r4_kind   (r4_kind),
      .o_r4_dline  (r4_dline),
      .o_r4_sec    (r4_table_sec),
      .o_r4_ded    (r4_table_ded)
  );

  // Read responses. A table double-bit error ends the read as an AXI error does, and its
  // record takes the place of any other.
  logic r4_patrol;
  logic r4_error;
  logic r4_corrected;
  logic r4_poison;
  logic [1:0] r4_status;
  logic [1:0] r4_result;
  logic r_err_valid;
  err_rec_t r_err;

  assign r4_patrol = r4_kind == RK_PATROL;
  assign r4_error = r4_error_r || r4_table_ded;
  assign r4_corrected = !r4_error && dec_result == EC_CORRECTED;
  assign r4_poison = !r4_error && dec_result == EC_POISON;

  always_comb begin
    if (r4_error) begin
      r4_status = RSP_ERROR;
      r4_result = EC_AXI_ERROR;
    end else begin
      r4_status = r4_poison ? RSP_POISON : RSP_OK;
      r4_result = dec_result;
    end
    r_err_valid = r4_valid_r && (r4_error || r4_corrected || r4_poison);
    r_err.tag   = r4_corrected ? TAG_W'(dec_device) : '0;
    r_err.addr  = 40'(r4_dline);
    if (r4_table_ded) begin
      r_err.code = ER_RSP_ECC;
      r_err.addr = 40'({2'(PORT), 1'b0, r4_slot_r});
    end else if (r4_error_r) begin
      r_err.code = ER_AXI;
    end else if (r4_corrected) begin
      r_err.code = ER_CORRECTED;
    end else begin
      r_err.code = ER_POISON;
    end
  end

  jpm_mem_rrb u_rrb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (issue_read),
      .i_alloc_src    (SRC_W'(grant_index)),
      .o_free_valid   (rrb_free_valid),
      .o_free_slot    (rrb_free_slot),
      .o_src_room     (rrb_room),
      .i_wr_valid     (r4_valid_r && !r4_patrol),
      .i_wr_slot      (r4_slot_r),
      .i_wr_data      (dec_data),
      .i_rd_valid     (rrb_rd_valid),
      .i_rd_slot      (rrb_rd_slot),
      .o_rd_data      (rrb_rd_data),
      .o_rd_sec       (rrb_rd_sec),
      .o_rd_ded       (rrb_rd_ded),
      .o_rd_slot      (rrb_ded_slot),
      .i_release_valid(i_rrb_release_valid),
      .i_release_slot (i_rrb_release_slot),
      .i_drop_valid   (r4_valid_r && r4_patrol),
      .i_drop_slot    (r4_slot_r),
      .o_held         (o_rrb_held)
  );

  logic wt_sec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_done_valid <= 1'b0;
      o_wb_valid      <= 1'b0;
      o_sram_sec      <= '0;
    end else begin
      o_rd_done_valid <= r4_valid_r && !r4_patrol;
      o_wb_valid      <= r4_valid_r && r4_kind == RK_HOST && r4_corrected;
      o_sram_sec      <= {wt_sec, r4_valid_r && r4_table_sec, rrb_rd_sec};
    end
  end

  always_ff @(posedge i_clk) begin
    o_rd_done <= '{
        trk: r4_trk,
        rrb_slot: r4_slot_r,
        status: r4_status,
        corrected: r4_corrected
    };
    o_wb_dline <= r4_dline;
  end

  // Write responses and the outputs shared with the read side, which goes first
  logic zero_valid;
  scrub_rsp_t zero_head;
  logic zero_pop;
  logic b_err_valid;
  err_rec_t b_err;
  logic patrol_rsp_valid;

  assign patrol_rsp_valid = r4_valid_r && r4_patrol;
  assign zero_pop = !patrol_rsp_valid && zero_valid;

  jpm_mem_wrsp #(
      .PORT(PORT)
  ) u_wrsp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_alloc        (issue_write),
      .o_free_valid   (wt_free_valid),
      .o_free_slot    (wt_free_slot),
      .i_link_valid   (w1_valid_r),
      .i_link_id      (w1_id_r),
      .i_link_slot    (w1_widx_r),
      .i_link_meta    (w1_meta_r),
      .i_poison_valid (w3_valid_r),
      .i_poison_slot  (w3_widx_r),
      .i_poison       (w3_error),
      .i_bvalid       (i_bvalid && o_bready),
      .i_bid          (i_bid),
      .i_berror       (i_berror),
      .o_wr_done_valid(o_wr_done_valid),
      .o_wr_done      (o_wr_done),
      .o_zero_valid   (zero_valid),
      .o_zero_rsp     (zero_head),
      .i_zero_pop     (zero_pop),
      .o_err_valid    (b_err_valid),
      .o_err          (b_err),
      .o_sec          (wt_sec)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_count_r <= '0;
    end else begin
      zero_count_r <= zero_count_r + ZERO_CNT_W'(issue_write && issue_scrub) -
          ZERO_CNT_W'(zero_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_scr_rsp_valid <= 1'b0;
    end else begin
      o_scr_rsp_valid <= patrol_rsp_valid || zero_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    o_scr_rsp <= patrol_rsp_valid ?
    '{kind: SK_PATROL, dline: r4_dline, result: r4_result}
    : zero_head;
  end

  // Records of the read side, write side, RRB and WDB, in that order within a cycle
  logic [ERR_SOURCES-1:0] rec_valid;
  err_rec_t [ERR_SOURCES-1:0] rec;
  logic w3_wdb_bad;
  err_rec_t rec_head;
  logic [LOST_W-1:0] rec_count;
  logic [LOST_W-1:0] rec_dropped;

  assign w3_wdb_bad = w3_valid_r && w3_wdb_r && i_wdb_rd_error[w3_host_r];
  assign rec_valid = {w3_wdb_bad, rrb_rd_ded, b_err_valid, r_err_valid};
  assign rec = {
    err_rec_t'{code: ER_WDB_ECC, tag: '0, addr: 40'(w3_dline_r)},
    err_rec_t'{code: ER_RRB_ECC, tag: '0, addr: 40'({2'(PORT), 1'b0, rrb_ded_slot})},
    b_err,
    r_err
  };

  /* verilator lint_off PINCONNECTEMPTY */
  jpm_csr_errq #(
      .SOURCES(ERR_SOURCES),
      .DEPTH  (ERR_DEPTH)
  ) u_err_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (rec_valid),
      .i_rec     (rec),
      .i_lost    ('0),
      .i_pop     (1'b1),
      .i_clear   (1'b0),
      .o_head    (rec_head),
      .o_count   (rec_count),
      .o_overflow(),
      .o_drops   (),
      .o_dropped (rec_dropped)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
      o_err_lost  <= '0;
    end else begin
      o_err_valid <= rec_count != '0;
      o_err_lost  <= rec_dropped;
    end
  end

  always_ff @(posedge i_clk) begin
    o_err <= rec_head;
  end

  // Assertions
  a_decode_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_valid == r4_valid_r);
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
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      {o_wdata, o_wuser}
  ));
  a_w_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_count_r <= W_CNT_W'(W_DEPTH));
  a_zero_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero_count_r <= ZERO_CNT_W'(ZERO_MAX));
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {issue_read, issue_write}
  ) && $onehot0(
      o_rd_pop | o_wr_pop
  ));
  a_rrb_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rrb_busy && i_egr_valid));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((o_rd_pop & ~i_rd_valid) == '0) && ((o_wr_pop & ~i_wr_valid) == '0));
  a_scrub_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scr_ready |-> i_scr_valid);
  a_issue_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   grant_valid && !issue_scrub |-> issue_id == line_id(issue_dline));
  a_write_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_write && !issue_scrub |-> wr_pick.kind inside {IK_WRITE, IK_PWRITE});
  a_read_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_read && !issue_scrub |-> rd_pick.kind inside {IK_READ, IK_PREAD});
  a_table_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(r4_table_sec && r4_table_ded));
  a_table_flags_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r4_table_sec || r4_table_ded |-> r4_valid_r);
  a_ded_ends_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r4_valid_r && r4_table_ded |=> !o_wb_valid &&
                   (!o_rd_done_valid || o_rd_done.status == RSP_ERROR));
  a_wdb_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_write && !issue_scrub && grant_needs_wdb |->
                   grant_index < SRC_IDX_W'(NUM_HOSTS));

endmodule
