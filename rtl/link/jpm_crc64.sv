// Flit CRC-64, one beat per load

module jpm_crc64
  import jpm_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_load,
    input  logic [       1:0] i_index,
    input  logic [BEAT_W-1:0] i_beat,
    input  logic [      63:0] i_header,
    output logic              o_last,
    output logic [      63:0] o_crc
);

  localparam int CRC_W = 64;
  localparam logic [CRC_W-1:0] POLY = 64'h42F0_E1EB_A9EA_3693;
  localparam int COVER_BITS = FLIT_W - CRC_W;
  localparam int TAIL_BITS = COVER_BITS - (BEATS_PER_FLIT - 1) * BEAT_W;
  localparam int PAD_BITS = BEAT_W - TAIL_BITS;
  localparam int HEADER_W = 64;

  // Matrices are held as columns, the register image of each input bit
  typedef logic [CRC_W-1:0][CRC_W-1:0] square_t;
  typedef logic [BEAT_W-1:0][CRC_W-1:0] beat_matrix_t;
  typedef logic [HEADER_W-1:0][CRC_W-1:0] header_matrix_t;

  // One register step with a zero input bit, and its inverse
  function automatic logic [CRC_W-1:0] step(input logic [CRC_W-1:0] state);
    return {state[CRC_W-2:0], 1'b0} ^ ({CRC_W{state[CRC_W-1]}} & POLY);
  endfunction

  // The polynomial has bit 0 set, so bit 0 after a step is the top bit before it
  function automatic logic [CRC_W-1:0] unstep(input logic [CRC_W-1:0] state);
    logic [CRC_W-1:1] shifted;
    shifted = state[CRC_W-1:1] ^ ({(CRC_W - 1) {state[0]}} & POLY[CRC_W-1:1]);
    return {state[0], shifted};
  endfunction

  // Matrix of the register after a run of zero bits. Unit vector j
  // reaches bit 63 (forward) or bit 0 (backward) without feedback, so one run of the
  // register from there gives every column.
  function automatic square_t advance_matrix(input int bits, input bit backward);
    square_t matrix;
    logic [CRC_W-1:0] column;
    int col;
    column = '0;
    column[backward?0 : CRC_W-1] = 1'b1;
    for (int count = 0; count <= bits; count++) begin
      col = backward ? bits - count : count - bits + CRC_W - 1;
      if (col >= 0 && col < CRC_W) begin
        matrix[col] = column;
      end
      column = backward ? unstep(column) : step(column);
    end
    return matrix;
  endfunction

  // Data bit j of a beat lands in the register as POLY, then runs on through 511 - j steps
  function automatic beat_matrix_t data_matrix();
    beat_matrix_t matrix;
    logic [CRC_W-1:0] column;
    column = POLY;
    for (int col = BEAT_W - 1; col >= 0; col--) begin
      matrix[col] = column;
      column = step(column);
    end
    return matrix;
  endfunction

  function automatic header_matrix_t head_matrix();
    header_matrix_t matrix;
    logic [CRC_W-1:0] column;
    column = POLY;
    for (int count = 0; count < COVER_BITS - HEADER_W; count++) column = step(column);
    for (int col = HEADER_W - 1; col >= 0; col--) begin
      matrix[col] = column;
      column = step(column);
    end
    return matrix;
  endfunction

  function automatic logic [CRC_W-1:0] seed_term();
    logic [CRC_W-1:0] state;
    state = '1;
    for (int count = 0; count < COVER_BITS; count++) state = step(state);
    return state;
  endfunction

  localparam square_t ADVANCE_BEAT = advance_matrix(BEAT_W, 1'b0);
  localparam square_t ADVANCE_TAIL = advance_matrix(TAIL_BITS, 1'b0);
  localparam square_t RETREAT_PAD = advance_matrix(PAD_BITS, 1'b1);
  localparam beat_matrix_t DATA = data_matrix();
  localparam header_matrix_t HEAD = head_matrix();
  localparam logic [CRC_W-1:0] SEED = seed_term();

  function automatic logic [CRC_W-1:0] times_square(input square_t matrix,
                                                    input logic [CRC_W-1:0] vector);
    logic [CRC_W-1:0] result;
    result = '0;
    for (int col = 0; col < CRC_W; col++) result ^= {CRC_W{vector[col]}} & matrix[col];
    return result;
  endfunction

  function automatic logic [CRC_W-1:0] times_beat(input beat_matrix_t matrix,
                                                  input logic [BEAT_W-1:0] vector);
    logic [CRC_W-1:0] result;
    result = '0;
    for (int col = 0; col < BEAT_W; col++) result ^= {CRC_W{vector[col]}} & matrix[col];
    return result;
  endfunction

  function automatic logic [CRC_W-1:0] times_header(input header_matrix_t matrix,
                                                    input logic [HEADER_W-1:0] vector);
    logic [CRC_W-1:0] result;
    result = '0;
    for (int col = 0; col < HEADER_W; col++) result ^= {CRC_W{vector[col]}} & matrix[col];
    return result;
  endfunction

  logic [BEAT_W-1:0] covered;
  logic [CRC_W-1:0] beat_term_r;
  logic [CRC_W-1:0] sum_r;
  logic [1:0] index_r;

  // Clear the CRC field of the last beat
  always_comb begin
    covered = i_beat;
    if (i_index == 2'(BEATS_PER_FLIT - 1)) covered[BEAT_W-1-:PAD_BITS] = '0;
  end

  // Register one beat's term and fold in the one before
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      beat_term_r <= times_beat(DATA, covered);
      sum_r <= index_r == '0 ? beat_term_r : times_square(ADVANCE_BEAT, sum_r) ^ beat_term_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
    end else if (i_load) begin
      index_r <= i_index;
    end
  end

  // Finish the flit once its last beat is held
  assign o_last = index_r == 2'(BEATS_PER_FLIT - 1);
  assign o_crc = times_square(
      ADVANCE_TAIL, sum_r
  ) ^ times_square(
      RETREAT_PAD, beat_term_r
  ) ^ SEED ^ times_header(
      HEAD, i_header
  );

endmodule
