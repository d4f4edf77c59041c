// Round-robin pick of one request

module jpm_trk_pick #(
    parameter int N = 400
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_req,
    input  logic         i_advance,
    output logic         o_valid,
    output logic [N-1:0] o_grant
);

  // Set every position at or above the lowest set one, in log depth
  function automatic logic [N-1:0] fill_up(input logic [N-1:0] bits);
    logic [N-1:0] filled;
    filled = bits;
    for (int step = 1; step < N; step = step * 2) filled = filled | (filled << step);
    return filled;
  endfunction

  logic [N-1:0] above_r;
  logic [N-1:0] masked;
  logic [N-1:0] masked_fill;
  logic [N-1:0] plain_fill;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic [N-1:0] beyond_r;
  logic grant_valid_r;

  // Prefer requests above the last grant. Both picks are made in parallel and
  // the pointer moves a cycle after the grant, which keeps it off the path.
  assign masked = i_req & above_r;
  assign masked_fill = fill_up(masked) << 1;
  assign plain_fill = fill_up(i_req) << 1;
  assign masked_grant = masked & ~masked_fill;
  assign plain_grant = i_req & ~plain_fill;
  assign o_grant = (|masked) ? masked_grant : plain_grant;
  assign o_valid = |i_req;

  // Keep the positions above the grant from the fill of the pick itself, so
  // that no second fill runs between the grant register and the pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
      grant_valid_r <= 1'b0;
    end else begin
      grant_valid_r <= i_advance && o_valid;
      if (grant_valid_r) above_r <= beyond_r;
    end
    beyond_r <= (|masked) ? masked_fill : plain_fill;
  end

  // Assertions
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_grant_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_grant != '0);

endmodule
