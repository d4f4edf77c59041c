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
    output logic [    N-1:0] o_grant,
    // Index of the last cycle's grant
    output logic [IDX_W-1:0] o_index
);

  typedef logic [IDX_W-1:0][N-1:0] index_masks_t;

  // Positions whose index has bit k set, for the encoder
  function automatic index_masks_t index_masks();
    index_masks_t masks;
    for (int k = 0; k < IDX_W; k++) begin
      for (int i = 0; i < N; i++) masks[k][i] = ((i >> k) & 1) == 1;
    end
    return masks;
  endfunction

  // Set every position at or above the lowest set one, in log depth
  function automatic logic [N-1:0] fill_up(input logic [N-1:0] bits);
    logic [N-1:0] filled;
    filled = bits;
    for (int step = 1; step < N; step = step * 2) filled = filled | (filled << step);
    return filled;
  endfunction

  localparam index_masks_t INDEX_MASKS = index_masks();

  logic [N-1:0] above_r;
  logic [N-1:0] masked;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic [N-1:0] grant_r;
  logic grant_valid_r;
  logic [IDX_W-1:0] index;

  // Prefer requests above the last grant. Both picks are made in parallel and
  // the pointer moves a cycle after the grant, which keeps it off the path.
  assign masked = i_req & above_r;
  assign masked_grant = masked & ~(fill_up(masked) << 1);
  assign plain_grant = i_req & ~(fill_up(i_req) << 1);
  assign o_grant = (|masked) ? masked_grant : plain_grant;
  assign o_valid = |i_req;

  // Encode the grant and register it. Every user reads the index a cycle
  // after the grant, and the encoder behind a 400-way pick is too long for a
  // path that leaves the module.
  for (genvar k = 0; k < IDX_W; k++) begin : g_index
    assign index[k] = |(o_grant & INDEX_MASKS[k]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
      grant_valid_r <= 1'b0;
    end else begin
      grant_valid_r <= i_advance && o_valid;
      if (grant_valid_r) above_r <= fill_up(grant_r) & ~grant_r;
    end
    grant_r <= o_grant;
    o_index <= index;
  end

  // Assertions
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_index_of_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_valid_r |-> grant_r[o_index]);
  a_grant_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_grant != '0);

endmodule
