// SECDED check bits

module jpm_secded_enc #(
    parameter int DATA_W = 64,
    localparam int CHECK_W = jpm_pkg::secded_check_w(DATA_W)
) (
    input  logic [DATA_W-1:0]  i_data,
    output logic [CHECK_W-1:0] o_check
);

endmodule
