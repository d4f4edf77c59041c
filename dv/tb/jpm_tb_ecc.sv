// Testbench line code and device faults

package jpm_tb_ecc_pkg;

  localparam int NUM_DEVICES = 10;
  localparam int NUM_CODEWORDS = 8;

  typedef bit [511:0] line_data_t;
  typedef bit [127:0] line_user_t;

  typedef enum int {
    DEC_CLEAN,
    DEC_CORRECTED,
    DEC_UNCORRECTABLE
  } dec_result_e;

  typedef enum int {
    FAULT_RANDOM,
    FAULT_ZEROS,
    FAULT_ONES
  } fault_kind_e;

  // Fault seen on every read of one device line
  typedef struct {
    int          devices;
    fault_kind_e kind;
    int          dev_a;
    int          dev_b;
    bit [63:0]   flip_a;
    bit [63:0]   flip_b;
    bit          axi_error;
  } line_fault_t;

  line_fault_t line_faults[longint];

  // Line code methods live in a class so that the simulator does not copy them into every caller
  class jpm_tb_line_code;

    static function bit [7:0] gf_mul(bit [7:0] a, bit [7:0] b);
      bit [7:0] product = 0;
      for (int i = 0; i < 8; i++) begin
        if (b[i]) product ^= a;
        a = {a[6:0], 1'b0} ^ (a[7] ? 8'h1D : 8'h00);
      end
      return product;
    endfunction

    static function bit [7:0] gf_pow2(int n);
      bit [7:0] value = 8'h01;
      for (int i = 0; i < n; i++) value = gf_mul(value, 8'h02);
      return value;
    endfunction

    // Invert as x^254
    static function bit [7:0] gf_inv(bit [7:0] x);
      bit [7:0] result = 8'h01;
      for (int i = 0; i < 254; i++) result = gf_mul(result, x);
      return result;
    endfunction

    static bit [7:0] alpha_power[NUM_DEVICES];
    static bit [7:0] alpha_inverse[NUM_DEVICES];
    static bit tables_ready = 0;

    static function void build_tables();
      for (int j = 0; j < NUM_DEVICES; j++) begin
        alpha_power[j]   = gf_pow2(j);
        alpha_inverse[j] = gf_inv(alpha_power[j]);
      end
      tables_ready = 1;
    endfunction

    static function bit [7:0] device_byte(line_data_t data, line_user_t user, int device, int k);
      if (device < 8) return data[64*device+8*k+:8];
      if (device == 8) return user[8*k+:8];
      return user[64+8*k+:8];
    endfunction

    static function void set_device_byte(ref line_data_t data, ref line_user_t user,
                                         input int device, input int k, input bit [7:0] value);
      if (device < 8) data[64*device+8*k+:8] = value;
      else if (device == 8) user[8*k+:8] = value;
      else user[64+8*k+:8] = value;
    endfunction

    static function bit [63:0] device_word(line_data_t data, line_user_t user, int device);
      if (device < 8) return data[64*device+:64];
      if (device == 8) return user[63:0];
      return user[127:64];
    endfunction

    static function void set_device_word(ref line_data_t data, ref line_user_t user,
                                         input int device, input bit [63:0] value);
      if (device < 8) data[64*device+:64] = value;
      else if (device == 8) user[63:0] = value;
      else user[127:64] = value;
    endfunction

    // Divide m(x) x^2 by x^2 + 6x + 8
    static function line_user_t encode_line(line_data_t data);
      line_user_t user = 0;
      for (int k = 0; k < NUM_CODEWORDS; k++) begin
        bit [7:0] r1 = 0;
        bit [7:0] r0 = 0;
        for (int d = 0; d < 8; d++) begin
          bit [7:0] feedback = data[64*d+8*k+:8] ^ r1;
          r1 = r0 ^ gf_mul(feedback, 8'h06);
          r0 = gf_mul(feedback, 8'h08);
        end
        user[8*k+:8] = r1;
        user[64+8*k+:8] = r0;
      end
      return user;
    endfunction

    // Classify a line by the agreement rule and return the corrected data
    static function dec_result_e decode_line(input line_data_t data, input line_user_t user,
                                             output line_data_t corrected, output int device);
      int agreed = -1;
      bit bad = 0;
      corrected = data;
      device = -1;
      if (!tables_ready) build_tables();
      for (int k = 0; k < NUM_CODEWORDS; k++) begin
        bit [7:0] s1 = 0;
        bit [7:0] s2 = 0;
        int found = -1;
        for (int d = 0; d < NUM_DEVICES; d++) begin
          bit [7:0] c = device_byte(data, user, d, k);
          s1 = gf_mul(s1, 8'h02) ^ c;
          s2 = gf_mul(s2, 8'h04) ^ c;
        end
        if (s1 == 0 && s2 == 0) continue;
        if (s1 != 0 && s2 != 0) begin
          for (int j = 0; j < NUM_DEVICES; j++) begin
            if (gf_mul(s1, alpha_power[j]) == s2) found = 9 - j;
          end
        end
        if (found < 0 || (agreed >= 0 && agreed != found)) begin
          bad = 1;
        end else begin
          bit [7:0] error_value = gf_mul(s1, alpha_inverse[9-found]);
          agreed = found;
          if (found < 8) corrected[64*found+8*k+:8] ^= error_value;
        end
      end
      if (bad) begin
        corrected = data;
        return DEC_UNCORRECTABLE;
      end
      device = agreed;
      return (agreed < 0) ? DEC_CLEAN : DEC_CORRECTED;
    endfunction

    // Poison must stay uncorrectable with any one device at all zeros or all ones
    static function bit poison_is_robust(line_data_t data, line_user_t user);
      line_data_t corrected;
      int device;
      if (decode_line(data, user, corrected, device) != DEC_UNCORRECTABLE) return 0;
      for (int d = 0; d < NUM_DEVICES; d++) begin
        for (int fill = 0; fill < 2; fill++) begin
          line_data_t test_data = data;
          line_user_t test_user = user;
          set_device_word(test_data, test_user, d, fill ? '1 : '0);
          if (decode_line(test_data, test_user, corrected, device) != DEC_UNCORRECTABLE) return 0;
        end
      end
      return 1;
    endfunction

  endclass

  function automatic line_user_t encode_line(line_data_t data);
    return jpm_tb_line_code::encode_line(data);
  endfunction

  function automatic dec_result_e decode_line(input line_data_t data, input line_user_t user,
                                              output line_data_t corrected, output int device);
    return jpm_tb_line_code::decode_line(data, user, corrected, device);
  endfunction

  function automatic bit poison_is_robust(line_data_t data, line_user_t user);
    return jpm_tb_line_code::poison_is_robust(data, user);
  endfunction

  function automatic bit [63:0] device_word(line_data_t data, line_user_t user, int device);
    return jpm_tb_line_code::device_word(data, user, device);
  endfunction

  function automatic void set_device_word(ref line_data_t data, ref line_user_t user,
                                          input int device, input bit [63:0] value);
    jpm_tb_line_code::set_device_word(data, user, device, value);
  endfunction

  function automatic void apply_device_fault(ref line_data_t data, ref line_user_t user,
                                             input int device, input fault_kind_e kind,
                                             input bit [63:0] flip);
    bit [63:0] word = device_word(data, user, device);
    case (kind)
      FAULT_ZEROS: word = '0;
      FAULT_ONES: word = '1;
      default: word ^= flip;
    endcase
    set_device_word(data, user, device, word);
  endfunction

  function automatic void apply_line_fault(ref line_data_t data, ref line_user_t user,
                                           input line_fault_t fault);
    if (fault.devices >= 1) apply_device_fault(data, user, fault.dev_a, fault.kind, fault.flip_a);
    if (fault.devices >= 2) apply_device_fault(data, user, fault.dev_b, fault.kind, fault.flip_b);
  endfunction

  function automatic bit [63:0] random_flip();
    bit [63:0] flip;
    do flip = {$urandom(), $urandom()}; while (flip == 0);
    return flip;
  endfunction

  // Check the code against vectors from an independent implementation
  function automatic int self_check();
    bit [79:0] vectors[3] = '{
        80'h44_20_82_3c_fd_e6_f1_c2_a3_43,
        80'h6b_30_f9_0e_c7_dd_01_e4_9f_16,
        80'h88_75_34_a2_0f_0b_0d_04_f7_87
    };
    int failures = 0;
    foreach (vectors[v]) begin
      line_data_t data = 0;
      line_user_t user;
      line_data_t corrected;
      int device;
      for (int d = 0; d < 8; d++) data[64*d+8*v+:8] = vectors[v][79-8*d-:8];
      user = encode_line(data);
      if (user[8*v+:8] != vectors[v][15:8] || user[64+8*v+:8] != vectors[v][7:0]) failures++;
      if (decode_line(data, user, corrected, device) != DEC_CLEAN) failures++;
      data[64*3+8*v+:8] ^= 8'h5C;
      if (decode_line(data, user, corrected, device) != DEC_CORRECTED || device != 3) failures++;
      data[64*3+8*v+:8] ^= 8'h5C;
      if (corrected != data) failures++;
    end
    return failures;
  endfunction

endpackage
