// PHY and cable model of one direction

module jpm_tb_phy
  import jpm_tb_pkg::*;
#(
    parameter int LATENCY = TB_PHY_LATENCY,
    parameter int MAX_SKEW = TB_MAX_SKEW
) (
    input  logic                                 i_clk,
    input  logic [TB_LANES-1:0][TB_LANE_W-1:0] i_data,
    input  logic [TB_LANES-1:0]                  i_valid,
    output logic [TB_LANES-1:0][TB_LANE_W-1:0] o_data,
    output logic [TB_LANES-1:0]                  o_valid
);

  localparam int HISTORY = 2 + (MAX_SKEW - 1) / TB_LANE_W;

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

  // Latency stages held in a ring, stage 0 at slot front. The ring turns
  // instead of copying every stage on every cycle, which cost more than the
  // rest of the model.
  int front;
  bit [TB_LANES-1:0][TB_LANE_W-1:0] data_pipe[LATENCY];
  bit [TB_LANES-1:0] valid_pipe[LATENCY];
  bit word_pipe[LATENCY];
  bit [MAX_SKEW-1:0] tail_pipe[LATENCY][TB_LANES];
  int tail_ui_pipe[LATENCY][TB_LANES];

  // Bits of each lane that arrived behind the last word presented, bit 0
  // first. They leave only at the front of the lane's next word.
  bit [MAX_SKEW-1:0] tail[TB_LANES];
  int tail_ui[TB_LANES];

  initial begin
    for (int lane = 0; lane < TB_LANES; lane++) begin
      skew[lane] = 0;
      stuck[lane] = STUCK_NONE;
      ber[lane] = 0.0;
      bits_to_burst[lane] = 0;
      burst_left[lane] = 0;
      flip_pending[lane] = 1'b0;
      history[lane] = '0;
      tail[lane] = '0;
      tail_ui[lane] = 0;
    end
    for (int stage = 0; stage < LATENCY; stage++) begin
      data_pipe[stage] = '0;
      valid_pipe[stage] = '0;
      word_pipe[stage] = 1'b0;
      for (int lane = 0; lane < TB_LANES; lane++) begin
        tail_pipe[stage][lane] = '0;
        tail_ui_pipe[stage][lane] = 0;
      end
    end
    front = 0;
    bursts = 0;
    flipped_bits = 0;
  end

  function automatic void set_skew(input int lane, input int ui);
    if (ui < 0 || ui > MAX_SKEW) $fatal(1, "skew of %0d UI is outside 0 to %0d", ui, MAX_SKEW);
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

  // Bits a lane holds behind its newest word, with a stuck fault applied
  function automatic bit [MAX_SKEW-1:0] held_bits(input int lane);
    bit [MAX_SKEW-1:0] bits = MAX_SKEW'(history[lane] >> (HISTORY * TB_LANE_W - skew[lane]));
    case (stuck[lane])
      STUCK_ZERO, STUCK_INVALID: bits = '0;
      STUCK_ONE: bits = MAX_SKEW'((MAX_SKEW'(1) << skew[lane]) - 1);
      default: ;
    endcase
    return bits;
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
  // lane is a gap, which carries no word and leaves the skew history alone,
  // so a skewed lane keeps the end of its last word over a pause of any
  // length and sends it at the front of the next word.
  always @(posedge i_clk) begin
    bit [TB_LANES-1:0][TB_LANE_W-1:0] data;
    bit [TB_LANES-1:0] valid;
    bit gap;
    int last;
    int oldest;
    data = '0;
    valid = '0;
    gap = 1'b1;
    for (int lane = 0; lane < TB_LANES; lane++) if (i_valid[lane] === 1'b1) gap = 1'b0;

    // Turn the ring by one stage. The slot of the oldest stage becomes
    // stage 0, and a gap keeps the tail bits of the stage before it.
    last = front;
    front = front == 0 ? LATENCY - 1 : front - 1;
    oldest = front == 0 ? LATENCY - 1 : front - 1;
    if (gap) begin
      tail_pipe[front] = tail_pipe[last];
      tail_ui_pipe[front] = tail_ui_pipe[last];
    end
    for (int lane = 0; lane < TB_LANES && !gap; lane++) begin
      history[lane] = {i_data[lane], history[lane][HISTORY*TB_LANE_W-1:TB_LANE_W]};
      data[lane] = history[lane][(HISTORY-1)*TB_LANE_W-skew[lane]+:TB_LANE_W];
      valid[lane] = i_valid[lane] === 1'b1;
      impair(lane, data[lane], valid[lane]);
      tail_pipe[front][lane] = held_bits(lane);
      tail_ui_pipe[front][lane] = skew[lane];
    end
    data_pipe[front] = data;
    valid_pipe[front] = valid;
    word_pipe[front] = !gap;

    // Present the oldest stage, and the bits behind it if it carries a word
    o_data <= data_pipe[oldest];
    o_valid <= valid_pipe[oldest];
    if (word_pipe[oldest]) begin
      tail <= tail_pipe[oldest];
      tail_ui <= tail_ui_pipe[oldest];
    end
  end

endmodule
