// Reed-Solomon line encode and decode

module jpm_ecc
  import jpm_pkg::*;
  import jpm_ecc_pkg::*;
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
    input  logic        i_dec_valid,
    input  line_t       i_dec_data,
    input  ecc_t        i_dec_check,
    output logic        o_dec_valid,
    output line_t       o_dec_data,
    output logic  [1:0] o_dec_result,  // ecc_result_e, never EC_AXI_ERROR
    output logic  [3:0] o_dec_device
);

  localparam int DEVICES = 10;
  localparam int DATA_DEVICES = 8;
  localparam int CODEWORDS = 8;
  localparam int DEVICE_W = 64;

  typedef logic [7:0] symbol_t;
  typedef logic [DEVICES-1:0] device_set_t;

  // Multiply in GF(2^8) modulo x^8 + x^4 + x^3 + x^2 + 1
  function automatic symbol_t gf_mul(input symbol_t value, input symbol_t factor);
    symbol_t product;
    symbol_t shifted;
    product = '0;
    shifted = value;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (factor[bit_index]) product ^= shifted;
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? 8'h1D : 8'h00);
    end
    return product;
  endfunction

  // Byte k of device d from a line and its check bits
  function automatic symbol_t symbol_of(input line_t data, input ecc_t check, input int device,
                                        input int codeword);
    if (device < DATA_DEVICES) return data[device*DEVICE_W+codeword*8+:8];
    return check[(device-DATA_DEVICES)*DEVICE_W+codeword*8+:8];
  endfunction

  // Encoder stage 1: merge
  logic  enc_valid_r;
  logic  enc_poison_r;
  line_t enc_merged_r;
  line_t enc_merged_nxt;

  always_comb begin
    for (int byte_index = 0; byte_index < MASK_W; byte_index++) begin
      enc_merged_nxt[byte_index*8+:8] = i_enc_mask[byte_index] ? i_enc_new[byte_index*8+:8] :
          i_enc_old[byte_index*8+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_valid_r <= 1'b0;
    end else begin
      enc_valid_r <= i_enc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    enc_poison_r <= i_enc_poison;
    enc_merged_r <= enc_merged_nxt;
  end

  // Encoder stage 2: check bytes
  ecc_t enc_check_nxt;

  always_comb begin
    enc_check_nxt = '0;
    for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
      for (int device = 0; device < DATA_DEVICES; device++) begin
        enc_check_nxt[codeword*8+:8] ^= gf_mul(
            enc_merged_r[device*DEVICE_W+codeword*8+:8], ECC_CHECK_HI[device]
        );
        enc_check_nxt[DEVICE_W+codeword*8+:8] ^= gf_mul(
            enc_merged_r[device*DEVICE_W+codeword*8+:8], ECC_CHECK_LO[device]
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_enc_valid <= 1'b0;
    end else begin
      o_enc_valid <= enc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_enc_data  <= enc_poison_r ? ECC_POISON_DATA : enc_merged_r;
    o_enc_check <= enc_poison_r ? ECC_POISON_CHECK : enc_check_nxt;
  end

  // Decoder stage 1: syndromes
  logic                    syn_valid_r;
  line_t                   syn_data_r;
  symbol_t [CODEWORDS-1:0] syn1_r;
  symbol_t [CODEWORDS-1:0] syn2_r;
  symbol_t [CODEWORDS-1:0] syn1_nxt;
  symbol_t [CODEWORDS-1:0] syn2_nxt;

  always_comb begin
    for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
      syn1_nxt[codeword] = '0;
      syn2_nxt[codeword] = '0;
      for (int device = 0; device < DEVICES; device++) begin
        syn1_nxt[codeword] ^= gf_mul(
            symbol_of(i_dec_data, i_dec_check, device, codeword), ECC_SYN1[device]
        );
        syn2_nxt[codeword] ^= gf_mul(
            symbol_of(i_dec_data, i_dec_check, device, codeword), ECC_SYN2[device]
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syn_valid_r <= 1'b0;
    end else begin
      syn_valid_r <= i_dec_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    syn_data_r <= i_dec_data;
    syn1_r     <= syn1_nxt;
    syn2_r     <= syn2_nxt;
  end

  // Decoder stage 2: locate a single error in each codeword
  // A single error e at position p gives S1 = e a^p and S2 = e a^2p, so S2 = S1 a^p.
  logic                        loc_valid_r;
  line_t                       loc_data_r;
  logic        [CODEWORDS-1:0] loc_nonzero_r;
  logic        [CODEWORDS-1:0] loc_nonzero_nxt;
  device_set_t [CODEWORDS-1:0] loc_match_r;
  device_set_t [CODEWORDS-1:0] loc_match_nxt;
  symbol_t     [CODEWORDS-1:0] loc_value_r;
  symbol_t     [CODEWORDS-1:0] loc_value_nxt;

  always_comb begin
    for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
      loc_nonzero_nxt[codeword] = (syn1_r[codeword] != '0) || (syn2_r[codeword] != '0);
      loc_value_nxt[codeword]   = '0;
      for (int device = 0; device < DEVICES; device++) begin
        loc_match_nxt[codeword][device] = (syn1_r[codeword] != '0) &&
            (syn2_r[codeword] == gf_mul(syn1_r[codeword], ECC_SYN1[device]));
        if (loc_match_nxt[codeword][device]) begin
          loc_value_nxt[codeword] |= gf_mul(syn1_r[codeword], ECC_VALUE[device]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loc_valid_r <= 1'b0;
    end else begin
      loc_valid_r <= syn_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    loc_data_r    <= syn_data_r;
    loc_nonzero_r <= loc_nonzero_nxt;
    loc_match_r   <= loc_match_nxt;
    loc_value_r   <= loc_value_nxt;
  end

  // Decoder stage 3: agreement and correction
  logic              any_error;
  logic              any_unlocated;
  device_set_t       located;
  logic              one_device;
  logic        [1:0] result_nxt;
  logic        [3:0] device_nxt;
  line_t             corrected_nxt;

  always_comb begin
    any_error     = |loc_nonzero_r;
    any_unlocated = 1'b0;
    located       = '0;
    for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
      if (loc_nonzero_r[codeword] && loc_match_r[codeword] == '0) any_unlocated = 1'b1;
      located |= loc_match_r[codeword];
    end
    one_device = located != '0 && (located & (located - 1'b1)) == '0;

    if (!any_error) begin
      result_nxt = EC_CLEAN;
    end else if (!any_unlocated && one_device) begin
      result_nxt = EC_CORRECTED;
    end else begin
      result_nxt = EC_POISON;
    end

    device_nxt = '0;
    for (int device = 0; device < DEVICES; device++) begin
      if (result_nxt == EC_CORRECTED && located[device]) device_nxt = 4'(device);
    end

    corrected_nxt = loc_data_r;
    for (int device = 0; device < DATA_DEVICES; device++) begin
      for (int codeword = 0; codeword < CODEWORDS; codeword++) begin
        if (result_nxt == EC_CORRECTED && located[device]) begin
          corrected_nxt[device*DEVICE_W+codeword*8+:8] ^= loc_value_r[codeword];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_valid <= 1'b0;
    end else begin
      o_dec_valid <= loc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_dec_data   <= corrected_nxt;
    o_dec_result <= result_nxt;
    o_dec_device <= device_nxt;
  end

  // Latency check
  if (ECC_ENC_LAT != 2 || ECC_DEC_LAT != 3) begin : g_latency_mismatch
    $error("jpm_ecc has two encode and three decode stages");
  end

  // Assertions
  a_enc_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_enc_valid |-> ##ECC_ENC_LAT o_enc_valid);
  a_dec_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dec_valid |-> ##ECC_DEC_LAT o_dec_valid);
  a_dec_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dec_valid |-> o_dec_result != EC_AXI_ERROR);
  a_dec_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dec_valid && o_dec_result == EC_CORRECTED |-> o_dec_device < 4'(DEVICES));
  a_one_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loc_valid_r |-> $countones(
      loc_match_r[0]
  ) <= 1);

endmodule
