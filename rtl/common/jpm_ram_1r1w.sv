// Two-port RAM wrapper, one read and one write port

module jpm_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // Synthesis maps this model onto the ASAP7 fakeregfile macros (one read, one write
  // port). Testbenches inject bit flips by writing mem_r directly, so keep the name.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Write port
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // Read port, old data on a same-address write
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= 32'(i_raddr) < DEPTH ? mem_r[i_raddr] : '0;
    end
  end

  assign o_rdata = rdata_r;

  // Assertions
  a_waddr_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));
  a_raddr_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr));
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> int'(i_waddr) < DEPTH);
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> int'(i_raddr) < DEPTH);

endmodule
