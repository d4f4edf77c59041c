// Link partner helpers from the interface specification

package tb_lane_pkg;

  localparam int LANES = 9;
  localparam int WORD = 64;
  localparam int BEAT_WORDS = 8;
  localparam int FLIT_WORDS = 32;
  localparam logic [63:0] MARKER = 64'h9E37_79B9_7F4A_7C15;
  localparam int SKEW_LIMIT = 96;

  // Control word states
  localparam int CS_TRAIN = 0;
  localparam int CS_MAP = 1;
  localparam int CS_CONFIG = 2;
  localparam int CS_READY = 3;
  localparam int CS_GO = 4;

  // Flit directions
  localparam int DIR_TO_HOST = 0;
  localparam int DIR_TO_CHIP = 1;

  typedef logic [FLIT_WORDS-1:0][WORD-1:0] flit_words_t;

  typedef struct {
    bit         valid;
    int         state;
    logic [8:0] rx_good;
    bit         resume;
    logic [7:0] next_seq;
    logic [7:0] credit_a;
    logic [7:0] credit_b;
    logic [6:0] credit_c;
  } ctl_fields_t;

  // Compute CRC-16 0x1021 from a start value, message bit 0 first. Flit headers start
  // from all ones and control words from zero.
  function automatic logic [15:0] crc16(input logic [47:0] message, input logic [15:0] start);
    logic [15:0] r;
    logic top;
    r = start;
    for (int i = 0; i < 48; i++) begin
      top = r[15];
      r   = r << 1;
      if (message[i] ^ top) r = r ^ 16'h1021;
    end
    return r;
  endfunction

  // Generate PRBS word k (0 to 13) of a training block
  function automatic logic [63:0] prbs_ref(input int lane, input int k);
    logic [22:0] r;
    logic n;
    logic [63:0] word;
    r = 23'h400000 | 23'(lane + 1);
    word = '0;
    for (int step = 0; step < (k + 1) * 64; step++) begin
      n = r[22] ^ r[17];
      r = {r[21:0], n};
      if (step >= k * 64) word[step-k*64] = n;
    end
    return word;
  endfunction

  function automatic logic [63:0] ctl_build(
      input int lane, input int state, input logic [8:0] rx_good, input bit resume,
      input logic [7:0] next_seq, input logic [7:0] credit_a, input logic [7:0] credit_b,
      input logic [6:0] credit_c);
    logic [63:0] word;
    word = '0;
    word[3:0] = 4'(lane);
    word[6:4] = 3'(state);
    word[15:7] = rx_good;
    word[16] = resume;
    word[24:17] = next_seq;
    word[32:25] = credit_a;
    word[40:33] = credit_b;
    word[47:41] = credit_c;
    word[63:48] = crc16(word[47:0], 16'h0000);
    return word;
  endfunction

  function automatic ctl_fields_t ctl_parse(input int lane, input logic [63:0] word);
    ctl_fields_t f;
    f.valid = crc16(word[47:0], 16'h0000) == word[63:48] && word[3:0] == 4'(lane);
    f.state = int'(word[6:4]);
    f.rx_good = word[15:7];
    f.resume = word[16];
    f.next_seq = word[24:17];
    f.credit_a = word[32:25];
    f.credit_b = word[40:33];
    f.credit_c = word[47:41];
    return f;
  endfunction

  // Derive a payload word from direction, sequence number and position
  function automatic logic [63:0] payload_word(input int dir, input logic [7:0] seq, input int w);
    logic [63:0] x;
    x = {32'(dir * 7 + 3), 16'(seq), 16'(w)};
    x = x * 64'h9E37_79B9_7F4A_7C15 + 64'h0123_4567_89AB_CDEF;
    x = x ^ (x >> 29);
    return x;
  endfunction

  // Build a test flit with a DATA header, a payload and an XOR of the rest in the CRC2 field
  function automatic flit_words_t make_flit(input int dir, input logic [7:0] seq,
                                            input bit marker_fill);
    flit_words_t f;
    logic [63:0] header;
    logic [63:0] fold;
    header = '0;
    header[1:0] = 2'd1;
    header[9:2] = seq;
    header[17:10] = 8'hFF;
    header[63:48] = crc16(header[47:0], 16'hFFFF);
    f[0] = header;
    fold = header;
    for (int w = 1; w < FLIT_WORDS - 1; w++) begin
      f[w] = payload_word(dir, seq, w);
      if (marker_fill && (w % 3) != 0) f[w] = MARKER;
      fold = fold ^ f[w];
    end
    f[FLIT_WORDS-1] = fold;
    return f;
  endfunction

  // Build an IDLE flit, which carries no sequence number
  function automatic flit_words_t make_idle(input int dir);
    flit_words_t f;
    logic [63:0] fold;
    f = make_flit(dir, 8'd0, 1'b0);
    f[0][1:0] = 2'd0;
    f[0][63:48] = crc16(f[0][47:0], 16'hFFFF);
    fold = '0;
    for (int w = 0; w < FLIT_WORDS - 1; w++) fold = fold ^ f[w];
    f[FLIT_WORDS-1] = fold;
    return f;
  endfunction

  function automatic bit is_idle(input logic [63:0] header);
    return header[1:0] == 2'd0;
  endfunction

  function automatic bit header_ok(input logic [63:0] header);
    return crc16(header[47:0], 16'hFFFF) == header[63:48];
  endfunction

  // Apply the width rule and return the number of bad lanes
  function automatic int width_rule(input logic [8:0] bad, output int skip, output bit x4,
                                    output bit upper);
    int count;
    int low;
    int high;
    count = 0;
    low   = -1;
    high  = -1;
    for (int l = 0; l < LANES; l++) begin
      if (bad[l]) begin
        count++;
        if (low < 0) low = l;
        high = l;
      end
    end
    x4 = 0;
    upper = 0;
    skip = 8;
    if (count == 1) skip = low;
    if (count == 2) begin
      skip = high;
      x4 = 1;
      upper = low < 4;
    end
    return count;
  endfunction

  // Find the physical lane of a logical lane
  function automatic int physical_of(input int logical, input int skip);
    return logical >= skip ? logical + 1 : logical;
  endfunction

  // Give the physical lanes that carry flit words when a set of lanes is bad
  function automatic logic [8:0] lanes_in_use(input logic [8:0] bad);
    int skip;
    bit x4;
    bit upper;
    logic [8:0] used;
    void'(width_rule(bad, skip, x4, upper));
    used = '0;
    for (int i = 0; i < BEAT_WORDS; i++) begin
      if (!x4 || (i >= BEAT_WORDS / 2) == upper) used[physical_of(i, skip)] = 1'b1;
    end
    return used;
  endfunction

endpackage
