// Reed-Solomon line encode and decode

module jpm_ecc
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Merge enabled bytes of new data over the old line, then encode, ECC_ENC_LAT cycles
    input  logic  i_enc_valid,
    input  line_t i_enc_new,
    input  mask_t i_enc_mask,
    input  line_t i_enc_old,
    input  logic  i_enc_poison,
    output logic  o_enc_valid,
    output line_t o_enc_data,
    output ecc_t  o_enc_check,

    // Decode and correct, ECC_DEC_LAT cycles
    input  logic       i_dec_valid,
    input  line_t      i_dec_data,
    input  ecc_t       i_dec_check,
    output logic       o_dec_valid,
    output line_t      o_dec_data,
    output logic [1:0] o_dec_result,  // ecc_result_e, never EC_AXI_ERROR
    output logic [3:0] o_dec_device
);

endmodule
