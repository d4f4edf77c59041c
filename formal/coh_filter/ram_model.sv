// Filter RAM model for the proof

module jpm_ram_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    parameter  bit HOLD   = 1'b1,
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

  // Keep the words as plain registers, so the checker can read every set at once
  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [WIDTH-1:0] rdata_r;

  // Write, and read with one cycle of latency, old data on a same-address write
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  // Hold the last word read, as the wrapper does with HOLD set
  assign o_rdata = rdata_r;

  logic unused;
  assign unused = HOLD;

endmodule
