// Flit header CRC-16

module jpm_crc16 (
    input  logic [47:0] i_data,
    output logic [15:0] o_crc
);

  localparam logic [15:0] POLY = 16'h1021;
  localparam int DATA_W = 48;

  // Shift the header in from bit 0 upward, starting from all ones
  function automatic logic [15:0] header_crc(input logic [DATA_W-1:0] data);
    logic [15:0] state;
    state = '1;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      state = {state[14:0], 1'b0} ^ ({16{data[bit_index] ^ state[15]}} & POLY);
    end
    return state;
  endfunction

  assign o_crc = header_crc(i_data);

endmodule
