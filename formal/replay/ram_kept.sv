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

  function automatic logic [WIDTH-1:0] kept_bits();
    logic [WIDTH-1:0] mask;
    mask = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      mask[bit_index] = bit_index < 2 || bit_index == 64 || bit_index == 65 || bit_index >= BEAT_W;
    end
    return mask;
  endfunction

  localparam logic [WIDTH-1:0] KEPT = kept_bits();

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) mem_r[i_addr] <= i_wdata & KEPT;
    if (i_en && !i_we) o_rdata <= mem_r[i_addr] & KEPT;
  end

  // Flag a write of a bit that is not stored, which the proof asserts never happens outside reset
  logic write_outside;

  assign write_outside = i_en && i_we && (i_wdata & ~KEPT) != '0;

endmodule
