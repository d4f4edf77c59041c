// Write responses of one port

module jpm_mem_wrsp
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
#(
    parameter int PORT = 0
) (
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

    // The merge stage tells whether a fault poisoned the beat
    input logic    i_poison_valid,
    input wt_idx_t i_poison_slot,
    input logic    i_poison,

    // B channel, already qualified by BREADY
    input logic    i_bvalid,
    input axi_id_t i_bid,
    input logic    i_berror,

    output logic     o_wr_done_valid,
    output wr_done_t o_wr_done,

    // Zero-fill answers wait until the read side leaves the shared output free
    output logic       o_zero_valid,
    output scrub_rsp_t o_zero_rsp,
    input  logic       i_zero_pop,

    // AXI error or table double-bit error, one cycle after the answer
    output logic     o_err_valid,
    output err_rec_t o_err,
    output logic     o_sec
);

  localparam int CHECK_W = secded_check_w(DLINE_W);
  localparam int WORD_W = DLINE_W + CHECK_W;

  logic [WT_SLOTS-1:0] poisoned_r;
  trk_id_t wt_trk_r[WT_SLOTS];
  logic [WT_SLOTS-1:0] wt_zero_r;
  logic [CHECK_W-1:0] link_check;
  logic b0_valid_r;
  axi_id_t b0_id_r;
  logic b0_error_r;
  wt_idx_t b1_slot;
  logic b2_valid_r;
  wt_idx_t b2_slot_r;
  logic b2_error_r;
  logic [WORD_W-1:0] b2_word;
  dline_t b2_dline;
  logic b2_sec;
  logic b2_ded;
  trk_id_t b2_trk;
  logic b2_zero;
  scrub_rsp_t zero_rsp;
  logic zero_empty;

  // Keep the tracker and zero flag in flops, so a table error cannot change who is answered
  always_ff @(posedge i_clk) begin
    if (i_link_valid) begin
      wt_trk_r[i_link_slot]  <= i_link_meta.trk;
      wt_zero_r[i_link_slot] <= i_link_meta.zero;
    end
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

  // Device line of each slot, with SECDED
  jpm_secded_enc #(
      .DATA_W(DLINE_W)
  ) u_enc (
      .i_data (i_link_meta.dline),
      .o_check(link_check)
  );

  jpm_ram_1r1w #(
      .DEPTH(WT_SLOTS),
      .WIDTH(WORD_W)
  ) u_meta (
      .i_clk  (i_clk),
      .i_we   (i_link_valid),
      .i_waddr(i_link_slot),
      .i_wdata({link_check, i_link_meta.dline}),
      .i_re   (b0_valid_r),
      .i_raddr(b1_slot),
      .o_rdata(b2_word)
  );

  jpm_secded_dec #(
      .DATA_W(DLINE_W)
  ) u_dec (
      .i_data (b2_word[DLINE_W-1:0]),
      .i_check(b2_word[WORD_W-1:DLINE_W]),
      .o_data (b2_dline),
      .o_sec  (b2_sec),
      .o_ded  (b2_ded)
  );

  assign b2_trk  = wt_trk_r[b2_slot_r];
  assign b2_zero = wt_zero_r[b2_slot_r];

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

  // Answer the tracker as BRESP and the merge stage decide. A table error leaves the
  // tracker, data and write intact, so it changes only the record.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_done_valid <= 1'b0;
      o_err_valid     <= 1'b0;
      o_sec           <= 1'b0;
    end else begin
      o_wr_done_valid <= b2_valid_r && !b2_zero;
      o_err_valid     <= b2_valid_r && (b2_error_r || b2_ded);
      o_sec           <= b2_valid_r && b2_sec;
    end
  end

  always_ff @(posedge i_clk) begin
    o_wr_done <= '{trk: b2_trk, error: b2_error_r || poisoned_r[b2_slot_r]};
    if (b2_ded) begin
      o_err <= '{code: ER_RSP_ECC, tag: '0, addr: 40'({2'(PORT), 1'b1, b2_slot_r})};
    end else begin
      o_err <= '{code: ER_AXI, tag: '0, addr: 40'(b2_dline)};
    end
  end

  // Queue zero-fill answers. The scrub engine only counts them, so a wrong line after a
  // table error does no harm.
  assign zero_rsp = '{
          kind: SK_ZERO,
          dline: b2_dline,
          result: b2_error_r ? EC_AXI_ERROR : EC_CLEAN
      };

  // The issue side keeps at most ZERO_MAX zero-fills in flight, so this queue never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  jpm_fifo #(
      .WIDTH($bits(scrub_rsp_t)),
      .DEPTH(ZERO_MAX)
  ) u_zero_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (b2_valid_r && b2_zero),
      .i_data (zero_rsp),
      .o_full (),
      .i_pop  (i_zero_pop),
      .o_data (o_zero_rsp),
      .o_empty(zero_empty),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_zero_valid = !zero_empty;

  // Assertions
  a_zero_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zero_pop |-> o_zero_valid);
  a_link_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_valid |-> !$isunknown(
      {i_link_id, i_link_slot}
  ));
  a_answer_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b2_valid_r |-> !$isunknown(
      b2_zero
  ) && (b2_zero || !$isunknown(
      b2_trk
  )));
  a_flags_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b2_valid_r |-> $onehot0(
      {b2_sec, b2_ded}
  ));
  a_no_link_at_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_valid && b2_valid_r |-> i_link_slot != b2_slot_r);

endmodule
