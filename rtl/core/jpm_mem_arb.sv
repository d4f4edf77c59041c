// Weighted round-robin over the sources

module jpm_mem_arb
  import jpm_pkg::*;
#(
    parameter  int SOURCES = NUM_SRC,
    localparam int INDEX_W = $clog2(SOURCES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SOURCES-1:0][3:0] i_weight,
    input logic [SOURCES-1:0]      i_request,
    input logic                    i_advance,

    output logic [SOURCES-1:0] o_grant,
    output logic [INDEX_W-1:0] o_index,
    output logic               o_valid
);

  logic [SOURCES-1:0][3:0] credit_r;
  logic [SOURCES-1:0][3:0] credit_nxt;
  logic [INDEX_W-1:0]      last_r;
  logic [SOURCES-1:0]      funded;
  logic [SOURCES-1:0]      pool;
  logic                    reload;
  logic [SOURCES-1:0]      upper;

  // Serve sources with credit left, and start a new round when none has any
  assign funded = i_request & credit_nonzero(credit_r);
  assign reload = funded == '0;
  assign pool   = reload ? i_request : funded;

  function automatic logic [SOURCES-1:0] credit_nonzero(input logic [SOURCES-1:0][3:0] credit);
    for (int index = 0; index < SOURCES; index++) begin
      credit_nonzero[index] = credit[index] != '0;
    end
  endfunction

  // Pick the lowest source above the last one served, else the lowest in the pool
  always_comb begin
    for (int index = 0; index < SOURCES; index++) upper[index] = INDEX_W'(index) > last_r;
    o_valid = pool != '0;
    o_index = '0;
    for (int index = SOURCES - 1; index >= 0; index--) begin
      if (pool[index]) o_index = INDEX_W'(index);
    end
    if ((pool & upper) != '0) begin
      for (int index = SOURCES - 1; index >= 0; index--) begin
        if (pool[index] && upper[index]) o_index = INDEX_W'(index);
      end
    end
    for (int index = 0; index < SOURCES; index++) begin
      o_grant[index] = o_valid && o_index == INDEX_W'(index);
    end
  end

  // Charge the source served
  always_comb begin
    credit_nxt = credit_r;
    if (i_advance && o_valid) begin
      for (int index = 0; index < SOURCES; index++) begin
        if (reload) credit_nxt[index] = i_weight[index] == '0 ? 4'd1 : i_weight[index];
        if (o_grant[index]) credit_nxt[index] = credit_nxt[index] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
      last_r   <= INDEX_W'(SOURCES - 1);
    end else begin
      credit_r <= credit_nxt;
      if (i_advance && o_valid) last_r <= o_index;
    end
  end

  // Assertions
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_request_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request != '0 |-> o_valid);

endmodule
