// Reference line code for the memory tests

package mem_ref_pkg;

  import jpm_pkg::line_t;
  import jpm_pkg::ecc_t;

  typedef logic [7:0] symbol_t;

  localparam int REF_CLEAN = 0;
  localparam int REF_CORRECTED = 1;
  localparam int REF_POISON = 2;

  class rs_ref;
    symbol_t exp_table[510];
    int      log_table[256];

    function new();
      int value = 1;
      for (int power = 0; power < 255; power++) begin
        exp_table[power] = symbol_t'(value);
        exp_table[power+255] = symbol_t'(value);
        log_table[value] = power;
        value = value << 1;
        if ((value & 'h100) != 0) value ^= 'h11D;
      end
    endfunction

    function symbol_t mul(symbol_t a, symbol_t b);
      if (a == 0 || b == 0) return 0;
      return exp_table[log_table[a]+log_table[b]];
    endfunction

    // Device d byte k, devices 8 and 9 from the check bits
    function symbol_t get(line_t data, ecc_t check, int device, int codeword);
      if (device < 8) return data[device*64+codeword*8+:8];
      return check[(device-8)*64+codeword*8+:8];
    endfunction

    // Divide m(x) x^2 by x^2 + 6x + 8, device 0 first
    function void encode_word(symbol_t word[10], output symbol_t high, output symbol_t low);
      high = 0;
      low  = 0;
      for (int device = 0; device < 8; device++) begin
        symbol_t feedback = word[device] ^ high;
        high = low ^ mul(feedback, 8'h06);
        low  = mul(feedback, 8'h08);
      end
    endfunction

    function ecc_t encode(line_t data);
      ecc_t check = '0;
      for (int codeword = 0; codeword < 8; codeword++) begin
        symbol_t word[10];
        for (int device = 0; device < 8; device++) word[device] = data[device*64+codeword*8+:8];
        encode_word(word, check[codeword*8+:8], check[64+codeword*8+:8]);
      end
      return check;
    endfunction

    function bit word_ok(symbol_t word[10]);
      symbol_t high, low;
      encode_word(word, high, low);
      return high == word[8] && low == word[9];
    endfunction

    // Find by search the one device whose byte fixes the codeword, or -1
    function int fixing_device(symbol_t word[10], output symbol_t fix);
      for (int device = 0; device < 10; device++) begin
        for (int value = 1; value < 256; value++) begin
          symbol_t trial[10] = word;
          trial[device] ^= symbol_t'(value);
          if (word_ok(trial)) begin
            fix = symbol_t'(value);
            return device;
          end
        end
      end
      fix = 0;
      return -1;
    endfunction

    // Line verdict, corrected data and device
    function int decode(line_t data, ecc_t check, output line_t fixed, output int device);
      int found = -1;
      fixed  = data;
      device = 0;
      for (int codeword = 0; codeword < 8; codeword++) begin
        symbol_t word[10];
        for (int index = 0; index < 10; index++) word[index] = get(data, check, index, codeword);
        if (!word_ok(word)) begin
          symbol_t fix;
          int at = fixing_device(word, fix);
          if (at < 0) return REF_POISON;
          if (found >= 0 && found != at) return REF_POISON;
          found = at;
          if (at < 8) fixed[at*64+codeword*8+:8] ^= fix;
        end
      end
      if (found < 0) return REF_CLEAN;
      device = found;
      return REF_CORRECTED;
    endfunction
  endclass

  function automatic line_t random_line();
    line_t value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

endpackage
