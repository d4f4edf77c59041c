// Single-port RAM wrapper

module jpm_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Synthesis maps this model onto the ASAP7 single-port fakeram macros. Testbenches
  // inject bit flips by writing mem_r directly, so keep the name.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Write or read, one per cycle
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= 32'(i_addr) < DEPTH ? mem_r[i_addr] : '0;
      end
    end
  end

  assign o_rdata = rdata_r;

  // Assertions
  a_addr_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH);

endmodule
