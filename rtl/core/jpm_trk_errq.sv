// Records of the tracker unit for the global queue

module jpm_trk_errq
  import jpm_pkg::*;
#(
    parameter  int NUM_IN = NUM_AXI,
    localparam int DEPTH  = 8,
    localparam int PTR_W  = $clog2(DEPTH),
    localparam int CNT_W  = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [NUM_IN-1:0] i_valid,
    input err_rec_t [NUM_IN-1:0] i_rec,

    output logic     o_valid,
    output err_rec_t o_rec,
    output logic     o_drop
);

  err_rec_t [DEPTH-1:0] entry_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic valid_r;
  err_rec_t rec_r;
  logic drop_r;
  logic pop;
  logic [NUM_IN-1:0] keep;
  logic [NUM_IN-1:0][PTR_W-1:0] slot;
  logic [CNT_W:0] kept;

  // Pass one record a cycle and keep as many of the new ones as fit
  assign pop = count_r != '0;

  always_comb begin
    kept = '0;
    for (int k = 0; k < NUM_IN; k++) begin
      slot[k] = wr_ptr_r + PTR_W'(kept);
      keep[k] = i_valid[k] && (32'(count_r) - 32'(pop) + 32'(kept) < DEPTH);
      kept += (CNT_W + 1)'(keep[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_IN; k++) begin
      if (keep[k]) entry_r[slot[k]] <= i_rec[k];
    end
    rec_r <= entry_r[rd_ptr_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
      valid_r  <= 1'b0;
      drop_r   <= 1'b0;
    end else begin
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      wr_ptr_r <= wr_ptr_r + PTR_W'(kept);
      count_r  <= count_r + CNT_W'(kept) - CNT_W'(pop);
      valid_r  <= pop;
      drop_r   <= (i_valid & ~keep) != '0;
    end
  end

  assign o_valid = i_rst_n && valid_r;
  assign o_rec   = rec_r;
  assign o_drop  = i_rst_n && drop_r;

endmodule
