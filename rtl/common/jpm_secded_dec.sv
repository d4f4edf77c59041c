// SECDED correction

module jpm_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = jpm_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_sec,
    output logic               o_ded
);

  localparam int HAM_W = CHECK_W - 1;
  localparam int CODE_W = DATA_W + HAM_W;

  // Codeword position of every data bit, the same layout as jpm_secded_enc. The table is
  // built at elaboration, so coverage leaves the function out.
  /* verilator coverage_off */
  function automatic logic [DATA_W*HAM_W-1:0] data_positions();
    logic [DATA_W*HAM_W-1:0] table_bits;
    int position;
    table_bits = '0;
    position   = 0;
    for (int index = 0; index < DATA_W; index++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      table_bits[index*HAM_W+:HAM_W] = position[HAM_W-1:0];
    end
    return table_bits;
  endfunction
  /* verilator coverage_on */

  localparam logic [DATA_W*HAM_W-1:0] POSITIONS = data_positions();

  logic [CHECK_W-1:0] check_calc;
  logic [HAM_W-1:0] syndrome;
  logic odd_parity;
  logic in_range;
  logic [DATA_W-1:0] flip;

  jpm_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(check_calc)
  );

  // Compare with the stored check bits
  assign syndrome   = check_calc[HAM_W-1:0] ^ i_check[HAM_W-1:0];
  assign odd_parity = check_calc[HAM_W] ^ i_check[HAM_W] ^ (^syndrome);
  assign in_range   = {1'b0, syndrome} <= (HAM_W + 1)'(CODE_W);

  // Flip the data bit the syndrome points at
  for (genvar index = 0; index < DATA_W; index++) begin : g_flip
    assign flip[index] = syndrome == POSITIONS[index*HAM_W+:HAM_W];
  end

  // An odd error count with a syndrome past the codeword is at least three bits wrong,
  // so it is reported as uncorrectable rather than left as a silent miscorrection.
  assign o_data = odd_parity && in_range ? i_data ^ flip : i_data;
  assign o_sec  = odd_parity && in_range;
  assign o_ded  = odd_parity ? !in_range : |syndrome;

endmodule
