// Memory read response path

module jpm_mem_rdata
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 read data
    input logic    i_rvalid,
    input logic    i_rready,
    input axi_id_t i_rid,
    input line_t   i_rdata,
    input logic    i_rerror,
    input ecc_t    i_ruser,

    // Decoder, which takes the beat from the pins and answers at R4
    output logic        o_dec_valid,
    output line_t       o_dec_data,
    output ecc_t        o_dec_check,
    input  logic        i_dec_valid,
    input  logic  [1:0] i_dec_result,
    input  logic  [3:0] i_dec_device,

    // Read issued in this cycle, and its RRB slot
    input logic     i_issue,
    input axi_id_t  i_id,
    input rrb_idx_t i_slot,
    input rd_meta_t i_meta,

    // Read table: entry one cycle after issue, lookup at R2 and R3, entry at R4
    output logic           o_table_link_valid,
    output rrb_idx_t       o_table_link_slot,
    output rd_meta_t       o_table_link_meta,
    output logic           o_table_r2_valid,
    output rrb_idx_t       o_table_r2_slot,
    output logic           o_table_r3_valid,
    output rrb_idx_t       o_table_r3_slot,
    input  trk_id_t        i_table_trk,
    input  logic     [1:0] i_table_kind,
    input  dline_t         i_table_dline,
    input  logic           i_table_sec,
    input  logic           i_table_ded,

    // RRB write of a host line, or release of a patrol read's slot
    output logic     o_rrb_write,
    output logic     o_rrb_drop,
    output rrb_idx_t o_rrb_slot,

    // Completions
    output logic     o_rd_done_valid,
    output rd_done_t o_rd_done,
    output logic     o_wb_valid,
    output dline_t   o_wb_dline,

    // Scrub answers: patrol reads go ahead of zero-fill writes
    input  logic       i_zero_valid,
    input  scrub_rsp_t i_zero_rsp,
    output logic       o_zero_pop,
    output logic       o_scr_rsp_valid,
    output scrub_rsp_t o_scr_rsp,

    // Record of this read, and the corrections of the write table, read table and RRB
    output logic           o_err_valid,
    output err_rec_t       o_err,
    input  logic           i_wt_sec,
    input  logic           i_rrb_sec,
    output logic     [2:0] o_sram_sec
);

  // Read response stages. The R beat enters the decoder straight from the pins, and its ID
  // list from flops at R2. The slot, error flag and tracker follow the decoder to R4.
  logic           r0_valid;
  logic           r2_valid_r;
  axi_id_t        r2_id_r;
  rrb_idx_t       r2_slot;
  logic           r2_error_r;
  logic           r3_valid_r;
  rrb_idx_t       r3_slot_r;
  logic           r3_error_r;
  logic           r4_valid_r;
  rrb_idx_t       r4_slot_r;
  logic           r4_error_r;
  trk_id_t        r4_trk;
  logic     [1:0] r4_kind;
  dline_t         r4_dline;
  logic           r4_table_sec;
  logic           r4_table_ded;
  logic     [1:0] dec_result;
  logic     [3:0] dec_device;

  assign r4_trk       = i_table_trk;
  assign r4_kind      = i_table_kind;
  assign r4_dline     = i_table_dline;
  assign r4_table_sec = i_table_sec;
  assign r4_table_ded = i_table_ded;
  assign dec_result   = i_dec_result;
  assign dec_device   = i_dec_device;

  // Register the new read for its ID list
  logic     link_rd_valid_r;
  axi_id_t  link_rd_id_r;
  rrb_idx_t link_rd_slot_r;
  rd_meta_t link_rd_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_rd_valid_r <= 1'b0;
    end else begin
      link_rd_valid_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    link_rd_id_r   <= i_id;
    link_rd_slot_r <= i_slot;
    link_rd_meta_r <= i_meta;
  end

  // Zero the beat of an error response on its way in, so the decoder hands the RRB a clean
  // zero line and the write port needs no mux behind the decoder.
  assign r0_valid    = i_rvalid && i_rready;
  assign o_dec_valid = r0_valid;
  assign o_dec_data  = i_rerror ? '0 : i_rdata;
  assign o_dec_check = i_rerror ? '0 : i_ruser;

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

  assign o_table_link_valid = link_rd_valid_r;
  assign o_table_link_slot  = link_rd_slot_r;
  assign o_table_link_meta  = link_rd_meta_r;
  assign o_table_r2_valid   = r2_valid_r;
  assign o_table_r2_slot    = r2_slot;
  assign o_table_r3_valid   = r3_valid_r;
  assign o_table_r3_slot    = r3_slot_r;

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

  assign o_err_valid = r_err_valid;
  assign o_err       = r_err;
  assign o_rrb_write = r4_valid_r && !r4_patrol;
  assign o_rrb_drop  = r4_valid_r && r4_patrol;
  assign o_rrb_slot  = r4_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_done_valid <= 1'b0;
      o_wb_valid      <= 1'b0;
      o_sram_sec      <= '0;
    end else begin
      o_rd_done_valid <= r4_valid_r && !r4_patrol;
      o_wb_valid      <= r4_valid_r && r4_kind == RK_HOST && r4_corrected;
      o_sram_sec      <= {i_wt_sec, r4_valid_r && r4_table_sec, i_rrb_sec};
    end
  end

  always_ff @(posedge i_clk) begin
    o_rd_done  <= '{trk: r4_trk, rrb_slot: r4_slot_r, status: r4_status, corrected: r4_corrected};
    o_wb_dline <= r4_dline;
  end

  // Answer the scrub engine, patrol reads first
  logic patrol_rsp_valid;

  assign patrol_rsp_valid = r4_valid_r && r4_patrol;
  assign o_zero_pop = !patrol_rsp_valid && i_zero_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_scr_rsp_valid <= 1'b0;
    end else begin
      o_scr_rsp_valid <= patrol_rsp_valid || o_zero_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    o_scr_rsp <= patrol_rsp_valid ?
    '{kind: SK_PATROL, dline: r4_dline, result: r4_result}
    : i_zero_rsp;
  end

  // Assertions
  a_decode_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid == r4_valid_r);
  a_table_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(r4_table_sec && r4_table_ded));
  a_table_flags_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r4_table_sec || r4_table_ded |-> r4_valid_r);
  a_ded_ends_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r4_valid_r && r4_table_ded |=> !o_wb_valid &&
                   (!o_rd_done_valid || o_rd_done.status == RSP_ERROR));

endmodule
