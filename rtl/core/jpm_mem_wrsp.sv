// Write responses of one port

module jpm_mem_wrsp
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Write table entry for a new write
    input  logic    i_alloc,
    output logic    o_free_valid,
    output wt_idx_t o_free_slot,

    // The write joins its ID list one cycle after issue
    input logic     i_link_valid,
    input axi_id_t  i_link_id,
    input wt_idx_t  i_link_slot,
    input wr_meta_t i_link_meta,

    // The merge stage tells whether the beat went out poisoned
    input logic    i_poison_valid,
    input wt_idx_t i_poison_slot,
    input logic    i_poison,

    // B channel, already qualified by BREADY
    input logic    i_bvalid,
    input axi_id_t i_bid,
    input logic    i_berror,

    output logic     o_wr_done_valid,
    output wr_done_t o_wr_done,

    // Answers that wait until the read side leaves the shared outputs free
    output logic       o_zero_valid,
    output scrub_rsp_t o_zero_rsp,
    input  logic       i_zero_pop,
    output logic       o_err_valid,
    output err_rec_t   o_err,
    input  logic       i_err_pop
);

  logic [WT_SLOTS-1:0] poisoned_r;
  logic b0_valid_r;
  axi_id_t b0_id_r;
  logic b0_error_r;
  wt_idx_t b1_slot;
  logic b2_valid_r;
  wt_idx_t b2_slot_r;
  logic b2_error_r;
  wr_meta_t b2_meta;
  scrub_rsp_t zero_rsp;
  err_rec_t b_err;
  logic zero_empty;
  logic err_empty;
  logic err_full;

  always_ff @(posedge i_clk) begin
    if (i_poison_valid) begin
      poisoned_r[i_poison_slot] <= i_poison;
    end
  end

  // B0 registers the channel, B1 finds the entry, B2 answers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b0_valid_r <= 1'b0;
      b2_valid_r <= 1'b0;
    end else begin
      b0_valid_r <= i_bvalid;
      b2_valid_r <= b0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b0_id_r    <= i_bid;
    b0_error_r <= i_berror;
    b2_slot_r  <= b1_slot;
    b2_error_r <= b0_error_r;
  end

  jpm_mem_idlist #(
      .ENTRIES(WT_SLOTS)
  ) u_list (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_link_valid),
      .i_push_id   (i_link_id),
      .i_push_entry(i_link_slot),
      .i_pop       (b0_valid_r),
      .i_pop_id    (b0_id_r),
      .o_pop_entry (b1_slot)
  );

  jpm_ram_1r1w #(
      .DEPTH(WT_SLOTS),
      .WIDTH($bits(wr_meta_t))
  ) u_meta (
      .i_clk  (i_clk),
      .i_we   (i_link_valid),
      .i_waddr(i_link_slot),
      .i_wdata(i_link_meta),
      .i_re   (b0_valid_r),
      .i_raddr(b1_slot),
      .o_rdata(b2_meta)
  );

  jpm_mem_alloc #(
      .ENTRIES(WT_SLOTS),
      .FREES  (1)
  ) u_alloc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alloc    (i_alloc),
      .o_valid    (o_free_valid),
      .o_slot     (o_free_slot),
      .i_free     (b2_valid_r),
      .i_free_slot(b2_slot_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_done_valid <= 1'b0;
    end else begin
      o_wr_done_valid <= b2_valid_r && !b2_meta.zero;
    end
  end

  always_ff @(posedge i_clk) begin
    o_wr_done <= '{trk: b2_meta.trk, error: b2_error_r || poisoned_r[b2_slot_r]};
  end

  // Queue zero-fill answers and AXI error records
  assign zero_rsp = '{
          kind: SK_ZERO,
          dline: b2_meta.dline,
          result: b2_error_r ? EC_AXI_ERROR : EC_CLEAN
      };
  assign b_err = '{code: ER_AXI, tag: '0, addr: 40'(b2_meta.dline)};

  // The issue side keeps at most ZERO_MAX zero-fills in flight, so this queue never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  jpm_fifo #(
      .WIDTH($bits(scrub_rsp_t)),
      .DEPTH(ZERO_MAX)
  ) u_zero_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (b2_valid_r && b2_meta.zero),
      .i_data (zero_rsp),
      .o_full (),
      .i_pop  (i_zero_pop),
      .o_data (o_zero_rsp),
      .o_empty(zero_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Drop an AXI write error record when its queue is full; the write still reports ERROR.
  /* verilator lint_off PINCONNECTEMPTY */
  jpm_fifo #(
      .WIDTH($bits(err_rec_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (b2_valid_r && b2_error_r && !err_full),
      .i_data (b_err),
      .o_full (err_full),
      .i_pop  (i_err_pop),
      .o_data (o_err),
      .o_empty(err_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_zero_valid = !zero_empty;
  assign o_err_valid  = !err_empty;

  // Assertions
  a_zero_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero_pop |-> o_zero_valid);
  a_err_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_pop |-> o_err_valid);
  a_link_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_valid |-> !$isunknown(
      {i_link_id, i_link_slot}
  ));

endmodule
