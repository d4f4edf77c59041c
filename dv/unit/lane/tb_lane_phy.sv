// PHY and cable model of one direction

module tb_lane_phy
  import tb_lane_pkg::*;
#(
    parameter int LATENCY = 40
) (
    input logic clk,
    input logic rst_n,

    input logic [LANES-1:0][WORD-1:0] i_data,
    input logic [LANES-1:0]           i_valid,
    input logic                       i_ready,

    output logic [LANES-1:0][WORD-1:0] o_data,
    output logic [LANES-1:0]           o_valid,

    // Impairments
    input  int                      skew           [LANES],
    input  logic        [LANES-1:0] stuck,
    input  int unsigned             burst_threshold,
    output int                      bursts
);

  logic [LANES-1:0][4*WORD-1:0] history;
  logic [LANES-1:0][WORD-1:0] line_data[LATENCY];
  logic line_valid[LATENCY];
  logic [LANES-1:0] line_lanes[LATENCY];

  // Shift taken words into the bit history and down the cable, then impair them. A cycle
  // in which nothing is taken leaves the history alone, so a skewed lane holds the end of
  // its last word over a pause of any length and sends it at the front of its next word.
  always @(posedge clk) begin
    logic taken;
    logic [LANES-1:0][WORD-1:0] skewed;
    logic [WORD-1:0] word;
    logic [15:0] pattern;
    int at;
    int hits;
    if (!rst_n) begin
      history = '0;
      for (int i = 0; i < LATENCY; i++) begin
        line_valid[i] = 1'b0;
        line_lanes[i] = '0;
        line_data[i]  = '0;
      end
      bursts  <= 0;
      o_valid <= '0;
      o_data  <= '0;
    end else begin
      taken = i_ready && |i_valid;
      for (int l = 0; l < LANES; l++) begin
        if (taken) history[l] = {i_data[l], history[l][4*WORD-1:WORD]};
        skewed[l] = history[l][3*WORD-skew[l]+:WORD];
      end
      for (int i = LATENCY - 1; i > 0; i--) begin
        line_data[i]  = line_data[i-1];
        line_valid[i] = line_valid[i-1];
        line_lanes[i] = line_lanes[i-1];
      end
      line_data[0] = skewed;
      line_valid[0] = taken;
      line_lanes[0] = i_valid;

      hits = 0;
      for (int l = 0; l < LANES; l++) begin
        word = line_data[LATENCY-1][l];
        if (stuck[l]) begin
          word = '0;
        end else if (burst_threshold != 0 && $urandom < burst_threshold) begin
          pattern = 16'($urandom) | 16'h0001;
          at = $urandom_range(0, WORD - 1);
          for (int b = 0; b < 16; b++) begin
            if (at + b < WORD && pattern[b]) word[at+b] = !word[at+b];
          end
          hits++;
        end
        o_data[l]  <= word;
        o_valid[l] <= line_valid[LATENCY-1] && line_lanes[LATENCY-1][l];
      end
      bursts <= bursts + hits;
    end
  end

endmodule
