// Replay RAM with free read data, for the proof only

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

  // Any read data at all, which covers every stored and corrupted word
  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign o_rdata = free_data;

endmodule
