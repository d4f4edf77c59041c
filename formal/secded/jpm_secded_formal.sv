// SECDED pair proof

module jpm_secded_formal
  import jpm_pkg::*;
#(
    parameter int DATA_W = 64,
    parameter bit ANY_DATA = 1,
    localparam int CHECK_W = secded_check_w(DATA_W),
    localparam int CODE_W = DATA_W + CHECK_W,
    localparam int POS_W = $clog2(CODE_W)
) (
    input logic [DATA_W-1:0] i_data,
    input logic              i_first_error,
    input logic [ POS_W-1:0] i_first_position,
    input logic              i_second_error,
    input logic [ POS_W-1:0] i_second_position
);

  logic [CHECK_W-1:0] check;
  logic [CODE_W-1:0] flips;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] corrected;
  logic sec;
  logic ded;
  logic [1:0] errors;

  jpm_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(check)
  );

  // Flip up to two distinct bits anywhere in the stored word, check bits included
  always_comb begin
    flips = '0;
    if (i_first_error) flips[i_first_position] = 1'b1;
    if (i_second_error) flips[i_second_position] = 1'b1;
    received = {check, i_data} ^ flips;
    errors   = 2'(i_first_error) + 2'(i_second_error);
  end

  jpm_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data (received[DATA_W-1:0]),
      .i_check(received[CODE_W-1:DATA_W]),
      .o_data (corrected),
      .o_sec  (sec),
      .o_ded  (ded)
  );

  // Check the decoder against the number of flipped bits. The code is linear, so at wide
  // words the data can be held at zero to keep the solver off the parity trees.
  always_comb begin
    if (!ANY_DATA) assume (i_data == '0);
    assume (32'(i_first_position) < CODE_W);
    assume (32'(i_second_position) < CODE_W);
    assume (!(i_first_error && i_second_error) || i_first_position != i_second_position);

    if (errors == 2'd0) assert (corrected == i_data && !sec && !ded);
    if (errors == 2'd1) assert (corrected == i_data && sec && !ded);
    if (errors == 2'd2) assert (ded && !sec);
  end

endmodule
