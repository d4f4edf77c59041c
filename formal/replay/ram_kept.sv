// Replay RAM that stores the payload bits under proof, for the proof only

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

  // Store beat bits 1:0 and 65:64 and the check bits above the 512-bit beat
  localparam int BEAT_W = 512;
  localparam int CHECK_W = WIDTH - BEAT_W;
  localparam int STORED_W = CHECK_W + 4;

  logic [STORED_W-1:0] mem_r  [DEPTH];
  logic [STORED_W-1:0] read_r;

  function automatic logic [STORED_W-1:0] pack(input logic [WIDTH-1:0] word);
    return {word[WIDTH-1:BEAT_W], word[65:64], word[1:0]};
  endfunction

  function automatic logic [WIDTH-1:0] unpack(input logic [STORED_W-1:0] stored);
    logic [WIDTH-1:0] word;
    word = '0;
    word[WIDTH-1:BEAT_W] = stored[STORED_W-1:4];
    word[65:64] = stored[3:2];
    word[1:0] = stored[1:0];
    return word;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) mem_r[i_addr] <= pack(i_wdata);
    if (i_en && !i_we) read_r <= mem_r[i_addr];
  end

  assign o_rdata = unpack(read_r);

  // Flag a write of a bit that is not stored, which the proof asserts never happens outside reset
  logic write_outside;

  assign write_outside = i_en && i_we && i_wdata != unpack(pack(i_wdata));

endmodule
