// Receive alignment and checks of one lane

module jpm_lane_rx
  import jpm_pkg::*;
  import jpm_lane_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Word pipeline
    input logic [LANE_W-1:0] i_data,
    input logic              i_load_in,
    input logic              i_load_align,
    input logic              i_load_desk,
    input logic              i_desk_fresh,

    // Alignment control
    input  logic                    i_clear,
    input  logic                    i_hold,
    input  logic [DESKEW_SEL_W-1:0] i_delay,
    output logic                    o_locked,
    output logic                    o_marker,

    // Deskewed word and its checks
    input  block_pos_t              i_pos,
    input  logic                    i_pos_jump,
    input  logic                    i_check,
    input  logic                    i_count,
    input  logic                    i_placed,
    output logic                    o_deskewed,
    output logic       [LANE_W-1:0] o_desk,
    output logic                    o_ctl_ok,
    output logic                    o_lane_ok,
    output logic                    o_prbs_error
);

  localparam int WINDOW_W = 2 * LANE_W;
  localparam int OFFSET_W = $clog2(LANE_W);
  localparam int MISS_W = 6;
  localparam int CLEAN_W = $clog2(GOOD_BLOCKS + 1);

  logic [LANE_W-1:0] in_r;
  logic [LANE_W-1:0] prev_r;
  logic [WINDOW_W-1:0] window;

  logic [LANE_W-1:0] match;
  logic [LANE_W-1:0] match_r;
  logic match_fresh_r;
  logic [OFFSET_W-1:0] match_offset;

  logic locked_r;
  logic locked_nxt;
  logic [OFFSET_W-1:0] offset_r;
  logic [OFFSET_W-1:0] offset_nxt;
  logic [MISS_W-1:0] miss_r;
  logic [MISS_W-1:0] miss_nxt;

  logic [LANE_W-1:0] aligned_r;
  logic [LANE_W-1:0] delay_r[1:DESKEW_DEPTH-1];
  logic [LANE_W-1:0] desk_r;
  logic [LANE_W-1:0] desk_nxt;

  logic [PRBS_W-1:0] prbs_r;
  logic [PRBS_W-1:0] prbs_nxt;
  logic [LANE_W-1:0] prbs_expect;
  logic ctl_crc_ok;
  logic word_error;
  logic prbs_mismatch;
  logic block_error_r;
  logic block_error_nxt;
  logic [CLEAN_W-1:0] clean_r;
  logic [CLEAN_W-1:0] clean_nxt;
  logic deskewed_r;
  logic deskewed_nxt;
  logic count_mismatch;
  logic count_any;
  logic prbs_error_nxt;
  logic prbs_error_r;
  logic [1:0] filled_r;

  // Register the input word
  always_ff @(posedge i_clk) begin
    if (i_load_in) begin
      in_r   <= i_data;
      prev_r <= in_r;
    end
  end

  // Note when both window words hold received data, because the words have no reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else if (i_load_in && filled_r != 2'd2) begin
      filled_r <= filled_r + 1'b1;
    end
  end

  assign window = {in_r, prev_r};

  // Search every offset of the window
  always_comb begin
    for (int s = 0; s < LANE_W; s++) begin
      match[s] = window[s+1+:LANE_W] == TRAIN_MARKER;
    end
  end

  always_comb begin
    match_offset = '0;
    for (int s = LANE_W - 1; s >= 0; s--) begin
      if (match_r[s]) begin
        match_offset = OFFSET_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r       <= '0;
      match_fresh_r <= 1'b0;
    end else begin
      match_fresh_r <= i_load_align && !locked_r && !i_hold && !i_clear;
      if (i_load_align) begin
        match_r <= filled_r == 2'd2 ? match : '0;
      end
    end
  end

  // Lock, and drop it after four blocks without a marker
  always_comb begin
    locked_nxt = locked_r;
    offset_nxt = offset_r;
    miss_nxt   = miss_r;
    if (i_clear) begin
      locked_nxt = 1'b0;
      miss_nxt   = '0;
    end else if (!locked_r) begin
      if (match_fresh_r && |match_r) begin
        locked_nxt = 1'b1;
        offset_nxt = match_offset;
        miss_nxt   = '0;
      end
    end else if (i_load_desk && !i_hold) begin
      if (o_marker) begin
        miss_nxt = '0;
      end else if (&miss_r) begin
        locked_nxt = 1'b0;
      end else begin
        miss_nxt = miss_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
      offset_r <= '0;
      miss_r   <= '0;
    end else begin
      locked_r <= locked_nxt;
      offset_r <= offset_nxt;
      miss_r   <= miss_nxt;
    end
  end

  // Align the word
  always_ff @(posedge i_clk) begin
    if (i_load_align) begin
      aligned_r <= window[offset_r+1+:LANE_W];
    end
  end

  assign o_marker = locked_r && (aligned_r == TRAIN_MARKER);
  assign o_locked = locked_r;

  // Delay the word for deskew
  always_comb begin
    case (i_delay)
      2'd0: desk_nxt = aligned_r;
      2'd1: desk_nxt = delay_r[1];
      2'd2: desk_nxt = delay_r[2];
      default: desk_nxt = delay_r[3];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_load_desk) begin
      delay_r[1] <= aligned_r;
      delay_r[2] <= delay_r[1];
      delay_r[3] <= delay_r[2];
      desk_r     <= desk_nxt;
    end
  end

  assign o_desk = desk_r;

  // Check the word at its block position
  assign prbs_expect = prbs_word(prbs_r);
  assign prbs_mismatch = desk_r != prbs_expect;
  // Take control words only from a locked lane. An all-zero word passes the CRC, which
  // starts from zero, so a lane 0 stuck at zero would otherwise send a valid TRAIN word.
  assign ctl_crc_ok = ctl_crc16(desk_r[CTL_DATA_W-1:0]) == desk_r[LANE_W-1:LANE_W-16];
  assign o_ctl_ok = i_desk_fresh && locked_r && i_pos == block_pos_t'(1) && ctl_crc_ok
      && desk_r[LANE_ID_W-1:0] == LANE_ID_W'(LANE);

  always_comb begin
    case (i_pos)
      block_pos_t'(0): word_error = desk_r != TRAIN_MARKER;
      block_pos_t'(1): word_error = !o_ctl_ok;
      default: word_error = prbs_mismatch;
    endcase
    word_error = word_error || !locked_r;
  end

  always_comb begin
    prbs_nxt = prbs_r;
    if (i_desk_fresh) begin
      if (i_pos == block_pos_t'(1)) begin
        prbs_nxt = prbs_seed(LANE);
      end else begin
        prbs_nxt = prbs_next(prbs_expect);
      end
    end
  end

  // Count clean blocks
  always_comb begin
    block_error_nxt = block_error_r;
    clean_nxt = clean_r;
    if (i_clear) begin
      block_error_nxt = 1'b0;
      clean_nxt = '0;
    end else if (i_desk_fresh && i_check) begin
      if (i_pos == '1) begin
        block_error_nxt = 1'b0;
        if (block_error_r || word_error) begin
          clean_nxt = '0;
        end else if (clean_r != CLEAN_W'(GOOD_BLOCKS)) begin
          clean_nxt = clean_r + 1'b1;
        end
      end else begin
        block_error_nxt = block_error_r || word_error;
      end
    end
  end

  // Take the lane as deskewed from a marker in place at block position 0 until the lock
  // drops or the block position jumps. Every delay follows a jump one cycle late, and the
  // word that shows the jump is not trusted either.
  always_comb begin
    deskewed_nxt = deskewed_r;
    if (i_clear || !locked_r || (i_desk_fresh && i_pos_jump)) begin
      deskewed_nxt = 1'b0;
    end else if (i_desk_fresh && i_pos == '0) begin
      deskewed_nxt = desk_r == TRAIN_MARKER;
    end
  end

  // Flag a PRBS error while training. A locked lane counts words that differ once it is
  // deskewed, and a lane without lock counts every PRBS position once another lane gives
  // the block position.
  assign count_mismatch = i_desk_fresh && i_count && i_pos > block_pos_t'(1) && !i_pos_jump
      && locked_r && deskewed_r;
  assign count_any = i_desk_fresh && i_count && i_pos > block_pos_t'(1) && !locked_r && i_placed;
  assign prbs_error_nxt = (count_mismatch && prbs_mismatch) || count_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prbs_r        <= '0;
      block_error_r <= 1'b0;
      clean_r       <= '0;
      deskewed_r    <= 1'b0;
      prbs_error_r  <= 1'b0;
    end else begin
      prbs_r        <= prbs_nxt;
      block_error_r <= block_error_nxt;
      clean_r       <= clean_nxt;
      deskewed_r    <= deskewed_nxt;
      prbs_error_r  <= prbs_error_nxt;
    end
  end

  assign o_lane_ok = clean_r == CLEAN_W'(GOOD_BLOCKS);
  assign o_deskewed = deskewed_r;
  assign o_prbs_error = prbs_error_r;

  // Assertions
  a_clean_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clean_r <= CLEAN_W'(GOOD_BLOCKS));
  a_lock_needs_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !locked_r && locked_nxt |-> match_fresh_r && |match_r);
  a_deskewed_needs_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deskewed_r |-> $past(locked_r));
  a_error_in_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prbs_error_r |-> $past(i_count));
  a_error_at_prbs_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prbs_error_r |-> $past(i_desk_fresh && i_pos > block_pos_t'(1)));

endmodule
