// PHY and cable model of one direction

module jpm_tb_phy
  import jpm_tb_pkg::*;
#(
    parameter int LATENCY = TB_PHY_LATENCY
) (
    input  logic                                 i_clk,
    input  logic [TB_LANES-1:0][TB_LANE_W-1:0] i_data,
    input  logic [TB_LANES-1:0]                  i_valid,
    output logic [TB_LANES-1:0][TB_LANE_W-1:0] o_data,
    output logic [TB_LANES-1:0]                  o_valid
);

  localparam int HISTORY = 3;

  // Lane faults
  localparam int STUCK_NONE = 0;
  localparam int STUCK_ZERO = 1;
  localparam int STUCK_ONE = 2;
  localparam int STUCK_INVALID = 3;

  int skew[TB_LANES];
  int stuck[TB_LANES];
  real ber[TB_LANES];
  int max_burst = 16;
  longint bits_to_burst[TB_LANES];
  int burst_left[TB_LANES];
  bit flip_pending[TB_LANES];
  longint bursts;
  longint flipped_bits;

  bit [HISTORY*TB_LANE_W-1:0] history[TB_LANES];
  bit [TB_LANES-1:0] last_lanes;
  int quiet;
  bit [TB_LANES-1:0][TB_LANE_W-1:0] data_pipe[LATENCY];
  bit [TB_LANES-1:0] valid_pipe[LATENCY];

  initial begin
    for (int lane = 0; lane < TB_LANES; lane++) begin
      skew[lane] = 0;
      stuck[lane] = STUCK_NONE;
      ber[lane] = 0.0;
      bits_to_burst[lane] = 0;
      burst_left[lane] = 0;
      flip_pending[lane] = 1'b0;
      history[lane] = '0;
    end
    for (int stage = 0; stage < LATENCY; stage++) begin
      data_pipe[stage] = '0;
      valid_pipe[stage] = '0;
    end
    bursts = 0;
    flipped_bits = 0;
    last_lanes = '0;
    quiet = LATENCY;
  end

  function automatic void set_skew(input int lane, input int ui);
    if (ui < 0 || ui > TB_MAX_SKEW) $fatal(1, "skew of %0d UI is outside 0 to %0d", ui, TB_MAX_SKEW);
    skew[lane] = ui;
  endfunction

  // Flip bit 5 of the next valid word of a lane
  function automatic void flip_next(input int lane);
    flip_pending[lane] = 1'b1;
  endfunction

  function automatic void set_stuck(input int lane, input int mode);
    stuck[lane] = mode;
  endfunction

  // Geometric gap to the next burst
  function automatic longint draw_gap(input real rate);
    real uniform = (real'($urandom_range(32'hFFFF_FFFE, 0)) + 1.0) / 4294967296.0;
    return longint'($ln(uniform) / $ln(1.0 - rate));
  endfunction

  function automatic void set_ber(input int lane, input real rate, input int burst);
    ber[lane] = rate;
    max_burst = burst < 1 ? 1 : burst;
    burst_left[lane] = 0;
    bits_to_burst[lane] = rate > 0.0 ? draw_gap(rate) : 0;
  endfunction

  // Error pattern of one lane word
  function automatic bit [TB_LANE_W-1:0] error_mask(input int lane);
    bit [TB_LANE_W-1:0] mask = '0;
    int position = 0;
    if (ber[lane] <= 0.0) return mask;
    if (burst_left[lane] == 0 && bits_to_burst[lane] >= TB_LANE_W) begin
      bits_to_burst[lane] -= TB_LANE_W;
      return mask;
    end
    while (position < TB_LANE_W) begin
      if (burst_left[lane] > 0) begin
        mask[position] = burst_left[lane] == 1 ? 1'b1 : 1'($urandom_range(1, 0));
        flipped_bits += mask[position];
        burst_left[lane]--;
        if (burst_left[lane] == 0) bits_to_burst[lane] = draw_gap(ber[lane]);
        position++;
      end else if (bits_to_burst[lane] > 0) begin
        longint step = bits_to_burst[lane];
        if (step > TB_LANE_W - position) step = TB_LANE_W - position;
        bits_to_burst[lane] -= step;
        position += int'(step);
      end else begin
        burst_left[lane] = $urandom_range(max_burst, 1);
        bursts++;
        mask[position] = 1'b1;
        flipped_bits++;
        burst_left[lane]--;
        if (burst_left[lane] == 0) bits_to_burst[lane] = draw_gap(ber[lane]);
        position++;
      end
    end
    return mask;
  endfunction

  // Send the bits that skewed lanes still hold once the input has been silent
  // for as long as the cable is. The words that carry them go into the gap
  // slots right behind the last word, which are still in the cable, so every
  // bit arrives after its own skew. Each lane is filled up with zeros, as if
  // one or two more words had been sent, and the most skewed lane in use ends
  // short of a whole zero word, so a receiver never reads one.
  function automatic void flush_tail();
    int most = 0;
    int words;
    for (int lane = 0; lane < TB_LANES; lane++) if (last_lanes[lane] && skew[lane] > most) most = skew[lane];
    words = (most + TB_LANE_W - 1) / TB_LANE_W;
    for (int word = 0; word < words; word++) begin
      int stage = LATENCY - 1 - word;
      data_pipe[stage] = '0;
      valid_pipe[stage] = '0;
      for (int lane = 0; lane < TB_LANES; lane++) begin
        history[lane] = {TB_LANE_W'(0), history[lane][HISTORY*TB_LANE_W-1:TB_LANE_W]};
        if (!last_lanes[lane]) continue;
        data_pipe[stage][lane] = history[lane][(HISTORY-1)*TB_LANE_W-skew[lane]+:TB_LANE_W];
        valid_pipe[stage][lane] = 1'b1;
        impair(lane, data_pipe[stage][lane], valid_pipe[stage][lane]);
      end
    end
  endfunction

  // Stuck lanes, bit errors and a pending flip on one presented lane word
  function automatic void impair(input int lane, inout bit [TB_LANE_W-1:0] word, inout bit valid);
    case (stuck[lane])
      STUCK_ZERO: word = '0;
      STUCK_ONE: word = '1;
      STUCK_INVALID: begin
        word = '0;
        valid = 1'b0;
      end
      default: ;
    endcase
    word ^= error_mask(lane);
    if (flip_pending[lane] && valid) begin
      flip_pending[lane] = 1'b0;
      word[5] = ~word[5];
    end
  endfunction

  // Skew, faults and errors, then the fixed latency. A cycle with no valid
  // lane is a gap, which carries no word and leaves the skew history alone.
  // A pause shorter than the cable therefore holds the tail of a skewed
  // lane's last word until the next word, and a longer one flushes it.
  always @(posedge i_clk) begin
    bit [TB_LANES-1:0][TB_LANE_W-1:0] data;
    bit [TB_LANES-1:0] valid;
    bit gap;
    data = '0;
    valid = '0;
    gap = 1'b1;
    for (int lane = 0; lane < TB_LANES; lane++) if (i_valid[lane] === 1'b1) gap = 1'b0;
    for (int lane = 0; lane < TB_LANES && !gap; lane++) begin
      history[lane] = {i_data[lane], history[lane][HISTORY*TB_LANE_W-1:TB_LANE_W]};
      data[lane] = history[lane][(HISTORY-1)*TB_LANE_W-skew[lane]+:TB_LANE_W];
      valid[lane] = i_valid[lane] === 1'b1;
      impair(lane, data[lane], valid[lane]);
    end
    for (int stage = LATENCY - 1; stage > 0; stage--) begin
      data_pipe[stage] = data_pipe[stage-1];
      valid_pipe[stage] = valid_pipe[stage-1];
    end
    data_pipe[0] = data;
    valid_pipe[0] = valid;

    // Track the run of gaps since the last word and the lanes it was sent on
    if (!gap) begin
      quiet = 0;
      last_lanes = i_valid;
    end else if (quiet < LATENCY) begin
      quiet++;
      if (quiet == LATENCY) flush_tail();
    end

    o_data <= data_pipe[LATENCY-1];
    o_valid <= valid_pipe[LATENCY-1];
  end

endmodule
