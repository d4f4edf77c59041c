// Round-robin pick of one request

module jpm_trk_pick #(
    parameter  int N     = 400,
    localparam int IDX_W = $clog2(N)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_index,
    output logic [    N-1:0] o_grant
);

  logic [N-1:0] above_r;
  logic [N-1:0] masked;
  logic [N-1:0] pool;

  // Prefer requests above the last grant
  assign masked = i_req & above_r;
  assign pool = (|masked) ? masked : i_req;
  assign o_grant = pool & (~pool + 1'b1);
  assign o_valid = |i_req;

  // Encode the grant
  always_comb begin
    o_index = '0;
    for (int i = 0; i < N; i++) begin
      if (o_grant[i]) o_index |= IDX_W'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
    end else if (i_advance && o_valid) begin
      above_r <= ~(o_grant | (o_grant - 1'b1));
    end
  end

  // Assertions
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

endmodule
