// Read response table of one port

module jpm_mem_rdtab
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entry of a new read, one cycle after issue
    input logic     i_link_valid,
    input rrb_idx_t i_link_slot,
    input rd_meta_t i_link_meta,

    // Lookup: the macro is read at R2 with the slot from the ID list, the flops at R3
    input logic     i_r2_valid,
    input rrb_idx_t i_r2_slot,
    input logic     i_r3_valid,
    input rrb_idx_t i_r3_slot,

    // Entry at R4, and whether the line needed a correction or could not be corrected
    output trk_id_t       o_r4_trk,
    output logic    [1:0] o_r4_kind,
    output dline_t        o_r4_dline,
    output logic          o_r4_sec,
    output logic          o_r4_ded
);

  localparam int CHECK_W = secded_check_w(DLINE_W);
  localparam int WORD_W = DLINE_W + CHECK_W;

  trk_id_t trk_r[RRB_SLOTS];
  logic [1:0] kind_r[RRB_SLOTS];
  logic [CHECK_W-1:0] link_check;
  logic [WORD_W-1:0] r3_word;
  dline_t r3_dline;
  logic r3_sec;
  logic r3_ded;

  // Keep the tracker and kind in flops, so a table error cannot change who is answered
  always_ff @(posedge i_clk) begin
    if (i_link_valid) begin
      trk_r[i_link_slot]  <= i_link_meta.trk;
      kind_r[i_link_slot] <= i_link_meta.kind;
    end
  end

  // Device line of each slot, with SECDED
  jpm_secded_enc #(
      .DATA_W(DLINE_W)
  ) u_enc (
      .i_data (i_link_meta.dline),
      .o_check(link_check)
  );

  jpm_ram_1r1w #(
      .DEPTH(RRB_SLOTS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_link_valid),
      .i_waddr(i_link_slot),
      .i_wdata({link_check, i_link_meta.dline}),
      .i_re   (i_r2_valid),
      .i_raddr(i_r2_slot),
      .o_rdata(r3_word)
  );

  // Correct the word and read the flops at R3, on their way to R4
  always_ff @(posedge i_clk) begin
    o_r4_trk   <= trk_r[i_r3_slot];
    o_r4_kind  <= kind_r[i_r3_slot];
    o_r4_dline <= r3_dline;
  end

  jpm_secded_dec #(
      .DATA_W(DLINE_W)
  ) u_dec (
      .i_data (r3_word[DLINE_W-1:0]),
      .i_check(r3_word[WORD_W-1:DLINE_W]),
      .o_data (r3_dline),
      .o_sec  (r3_sec),
      .o_ded  (r3_ded)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_r4_sec <= 1'b0;
      o_r4_ded <= 1'b0;
    end else begin
      o_r4_sec <= i_r3_valid && r3_sec;
      o_r4_ded <= i_r3_valid && r3_ded;
    end
  end

  // Assertions
  a_flags_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_r4_sec && o_r4_ded));
  a_link_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_valid |-> !$isunknown(
      {i_link_slot, i_link_meta.kind}
  ));
  a_lookup_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r2_valid |-> !$isunknown(i_r2_slot));

endmodule
