// SECDED correction

module jpm_secded_dec #(
    parameter int DATA_W = 64,
    localparam int CHECK_W = jpm_pkg::secded_check_w(DATA_W)
) (
    input  logic [DATA_W-1:0]  i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [DATA_W-1:0]  o_data,
    output logic               o_sec,
    output logic               o_ded
);

endmodule
