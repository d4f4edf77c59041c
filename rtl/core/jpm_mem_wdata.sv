// Memory write data path

module jpm_mem_wdata
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Write issued in this cycle
    input logic                 i_issue,
    input logic                 i_scrub,
    input axi_id_t              i_id,
    input dline_t               i_dline,
    input logic                 i_needs_wdb,
    // The head's line and writeback flag are read at issue, and its buffer host
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t               i_pick,
    /* verilator lint_on UNUSEDSIGNAL */
    input wt_idx_t              i_wt_slot,

    // Room for one more beat, counted from issue
    output logic o_beat_room,

    // Write table entry, one cycle after issue
    output logic     o_link_valid,
    output axi_id_t  o_link_id,
    output wt_idx_t  o_link_slot,
    output wr_meta_t o_link_meta,

    // Write data fetch; the WDB of the write's host answers two cycles after the read
    output logic                     o_wdb_rd_valid,
    output wdb_idx_t                 o_wdb_rd_slot,
    input  line_t    [NUM_HOSTS-1:0] i_wdb_rd_data,
    input  mask_t    [NUM_HOSTS-1:0] i_wdb_rd_mask,
    input  logic     [NUM_HOSTS-1:0] i_wdb_rd_error,

    // RRB read port, shared with egress, for the old line of a partial write
    output logic     o_rrb_busy,
    input  logic     i_egr_valid,
    input  rrb_idx_t i_egr_slot,
    output logic     o_rrb_rd_valid,
    output rrb_idx_t o_rrb_rd_slot,
    input  line_t    i_rrb_rd_data,
    input  logic     i_rrb_rd_ded,

    // Merged line to the encoder, and its write table slot and line
    output logic    o_merge_valid,
    output line_t   o_merge_new,
    output mask_t   o_merge_mask,
    output line_t   o_merge_old,
    output logic    o_merge_poison,
    output logic    o_merge_failed,
    output wt_idx_t o_merge_slot,
    output dline_t  o_merge_dline,
    output logic    o_wdb_bad,

    // Encoded beat
    input logic  i_enc_valid,
    input line_t i_enc_data,
    input ecc_t  i_enc_check,

    // AXI4 write data
    output logic  o_wvalid,
    input  logic  i_wready,
    output line_t o_wdata,
    output ecc_t  o_wuser
);

  logic     [W_CNT_W-1:0] w_count_r;

  // Write pipeline: W1 fetches, W3 merges and encodes, W5 queues the beat
  logic                   w1_valid_r;
  axi_id_t                w1_id_r;
  wt_idx_t                w1_widx_r;
  wr_meta_t               w1_meta_r;
  logic     [ HOST_W-1:0] w1_host_r;
  logic                   w1_full_r;
  logic                   w1_wdb_r;
  logic                   w1_merge_r;
  logic                   w1_poison_r;
  logic                   w1_planned_r;
  rrb_idx_t               w1_rrb_slot_r;
  wdb_idx_t               w1_wdb_slot_r;
  logic                   w2_valid_r;
  wt_idx_t                w2_widx_r;
  logic     [ HOST_W-1:0] w2_host_r;
  logic                   w2_full_r;
  logic                   w2_wdb_r;
  logic                   w2_merge_r;
  logic                   w2_poison_r;
  logic                   w2_planned_r;
  logic                   w2_zero_r;
  logic                   w3_valid_r;
  wt_idx_t                w3_widx_r;
  logic     [ HOST_W-1:0] w3_host_r;
  logic                   w3_full_r;
  logic                   w3_wdb_r;

  logic                   w3_poison_r;
  logic                   w3_planned_r;
  logic                   w3_zero_r;
  dline_t                 w2_dline_r;
  dline_t                 w3_dline_r;
  line_t                  w3_old_r;
  logic                   w3_old_bad_r;
  wr_meta_t               issue_wr_meta;

  assign issue_wr_meta = '{trk: i_pick.trk, zero: i_scrub, dline: i_dline};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
      w3_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= i_issue;
      w2_valid_r <= w1_valid_r;
      w3_valid_r <= w2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    w1_id_r       <= i_id;
    w1_widx_r     <= i_wt_slot;
    w1_meta_r     <= issue_wr_meta;
    w1_host_r     <= i_pick.wdb_host;
    w1_full_r     <= i_scrub || i_pick.kind == IK_WRITE;
    w1_wdb_r      <= !i_scrub && i_needs_wdb;
    w1_merge_r    <= !i_scrub && i_pick.kind == IK_PWRITE;
    w1_poison_r   <= !i_scrub && i_pick.poison;
    w1_planned_r  <= !i_scrub && i_pick.poison && i_pick.kind == IK_WRITE;
    w1_rrb_slot_r <= i_pick.rrb_slot;
    w1_wdb_slot_r <= i_pick.wdb_slot;
    w2_widx_r     <= w1_widx_r;
    w2_host_r     <= w1_host_r;
    w2_full_r     <= w1_full_r;
    w2_wdb_r      <= w1_wdb_r;
    w2_merge_r    <= w1_merge_r;
    w2_poison_r   <= w1_poison_r;
    w2_planned_r  <= w1_planned_r;
    w2_zero_r     <= w1_meta_r.zero;
    w2_dline_r    <= w1_meta_r.dline;
    w3_widx_r     <= w2_widx_r;
    w3_host_r     <= w2_host_r;
    w3_full_r     <= w2_full_r;
    w3_wdb_r      <= w2_wdb_r;

    w3_poison_r   <= w2_poison_r;
    w3_planned_r  <= w2_planned_r;
    w3_zero_r     <= w2_zero_r;
    w3_dline_r    <= w2_dline_r;
  end

  assign o_link_valid = w1_valid_r;
  assign o_link_id    = w1_id_r;
  assign o_link_slot  = w1_widx_r;
  assign o_link_meta  = w1_meta_r;

  // Fetch write data and the old line
  assign o_wdb_rd_valid = w1_valid_r && w1_wdb_r;
  assign o_wdb_rd_slot = w1_wdb_slot_r;
  assign o_rrb_busy = w1_valid_r && w1_merge_r;
  assign o_rrb_rd_valid = o_rrb_busy || i_egr_valid;
  assign o_rrb_rd_slot = o_rrb_busy ? w1_rrb_slot_r : i_egr_slot;

  always_ff @(posedge i_clk) begin
    w3_old_r     <= w2_merge_r ? i_rrb_rd_data : '0;
    w3_old_bad_r <= w2_merge_r && i_rrb_rd_ded;
  end

  // Merge and encode
  logic  w3_error;
  line_t w3_new;
  mask_t w3_mask;

  assign w3_error = w3_poison_r || (w3_wdb_r && i_wdb_rd_error[w3_host_r]) || w3_old_bad_r;
  assign w3_new   = w3_zero_r ? '0 : i_wdb_rd_data[w3_host_r];

  always_comb begin
    if (w3_full_r) w3_mask = '1;
    else if (w3_wdb_r) w3_mask = i_wdb_rd_mask[w3_host_r];
    else w3_mask = '0;
  end

  assign o_merge_valid  = w3_valid_r;
  assign o_merge_new    = w3_new;
  assign o_merge_mask   = w3_mask;
  assign o_merge_old    = w3_old_r;
  assign o_merge_poison = w3_error;
  // A poison write asked for by the tracker reports only its own AXI outcome
  assign o_merge_failed = w3_error && !w3_planned_r;
  assign o_merge_slot   = w3_widx_r;
  assign o_merge_dline  = w3_dline_r;
  assign o_wdb_bad      = w3_valid_r && w3_wdb_r && i_wdb_rd_error[w3_host_r];

  // Write beats, counted from issue so the queue never overflows
  wbeat_t w_beat;
  wbeat_t w_head;
  logic   w_empty;

  assign w_beat = '{data: i_enc_data, check: i_enc_check};

  /* verilator lint_off PINCONNECTEMPTY */
  jpm_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_enc_valid),
      .i_data (w_beat),
      .o_full (),
      .i_pop  (o_wvalid && i_wready),
      .o_data (w_head),
      .o_empty(w_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Offer no beat from the first cycle of a reset, before any edge has seen it
  assign o_wvalid = !w_empty && i_rst_n;
  assign o_wdata  = w_head.data;
  assign o_wuser  = w_head.check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_count_r <= '0;
    end else begin
      w_count_r <= w_count_r + W_CNT_W'(i_issue) - W_CNT_W'(o_wvalid && i_wready);
    end
  end

  assign o_beat_room = w_count_r < W_CNT_W'(W_DEPTH);

  // Assertions
  a_no_beat_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_wvalid);
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      {o_wdata, o_wuser}
  ));
  a_w_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_count_r <= W_CNT_W'(W_DEPTH));
  a_rrb_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rrb_busy && i_egr_valid));

endmodule
