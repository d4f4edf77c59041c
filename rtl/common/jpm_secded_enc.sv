// SECDED check bits

module jpm_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = jpm_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam int HAM_W = CHECK_W - 1;

  // Extended Hamming code. Data bits fill the codeword positions that are not powers
  // of two, in order from position 3. Hamming bit j sits at position 2^j, and the top
  // check bit is the parity of the whole word. The table is built at elaboration, so
  // coverage leaves the function out.
  /* verilator coverage_off */
  function automatic logic [HAM_W*DATA_W-1:0] parity_masks();
    logic [HAM_W*DATA_W-1:0] masks;
    int position;
    masks = '0;
    position = 0;
    for (int index = 0; index < DATA_W; index++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int bit_index = 0; bit_index < HAM_W; bit_index++) begin
        masks[bit_index*DATA_W+index] = position[bit_index];
      end
    end
    return masks;
  endfunction
  /* verilator coverage_on */

  localparam logic [HAM_W*DATA_W-1:0] MASKS = parity_masks();

  logic [HAM_W-1:0] hamming;

  // Form the Hamming bits
  always_comb begin
    for (int bit_index = 0; bit_index < HAM_W; bit_index++) begin
      hamming[bit_index] = ^(i_data & MASKS[bit_index*DATA_W+:DATA_W]);
    end
  end

  // Add the overall parity
  assign o_check = {^{i_data, hamming}, hamming};

endmodule
