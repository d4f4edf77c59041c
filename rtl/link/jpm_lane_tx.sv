// Transmit training blocks and flit beats

module jpm_lane_tx
  import jpm_pkg::*;
  import jpm_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_mode,
    input train_ctl_t i_tx_ctl,
    input lane_cfg_t i_lane_cfg,

    // PHY transmit
    output logic [NUM_LANES-1:0][LANE_W-1:0] o_tx_data,
    output logic [NUM_LANES-1:0]             o_tx_valid,
    input  logic                             i_tx_phy_ready,

    // Beats from jpm_ftx
    input  logic [BEAT_W-1:0] i_tx_beat,
    input  logic              i_tx_beat_valid,
    input  logic              i_tx_beat_sof,
    output logic              o_tx_beat_ready,

    output logic o_tx_block_end,
    output logic o_tx_flit_start
);

  localparam int BEAT_LANES = BEAT_W / LANE_W;
  localparam int HALF_LANES = BEAT_LANES / 2;
  localparam int BEAT_CNT_W = $clog2(BEATS_PER_FLIT);

  typedef enum logic [1:0] {
    TX_OFF   = 2'd0,
    TX_BLOCK = 2'd1,
    TX_FLIT  = 2'd2
  } tx_state_e;

  tx_state_e state_r;
  tx_state_e state_nxt;
  block_pos_t word_r;
  block_pos_t word_nxt;
  logic go_block_r;
  logic go_block_nxt;
  train_ctl_t ctl_r;
  train_ctl_t ctl_nxt;
  logic [NUM_LANES-1:0][PRBS_W-1:0] prbs_r;
  logic [NUM_LANES-1:0][PRBS_W-1:0] prbs_nxt;
  logic half_r;
  logic half_nxt;
  logic [BEAT_CNT_W-1:0] beat_cnt_r;
  logic [BEAT_CNT_W-1:0] beat_cnt_nxt;

  logic [NUM_LANES-1:0][LANE_W-1:0] data_r;
  logic [NUM_LANES-1:0][LANE_W-1:0] data_nxt;
  logic [NUM_LANES-1:0] valid_r;
  logic [NUM_LANES-1:0] valid_nxt;
  logic block_end_nxt;
  logic block_end_r;
  logic flit_start_r;

  logic advance;
  logic marker_held;
  logic go_now;
  train_ctl_t ctl_now;
  logic leave_flits;
  logic enter_flits;
  logic flit_slot;
  logic beat_take;
  logic [BEAT_LANES-1:0][LANE_W-1:0] beat_lanes;
  logic [HALF_LANES-1:0][LANE_W-1:0] high_half_r;
  logic [HALF_LANES-1:0][LANE_W-1:0] half_lanes;
  logic [NUM_LANES-1:0][LANE_W-1:0] steered;
  logic [NUM_LANES-1:0] steered_used;
  logic [NUM_LANES-1:0][LANE_W-1:0] ctl_words;

  // Move the output register when the PHY takes the word or when it holds nothing
  assign advance = i_tx_phy_ready || !(|valid_r);
  assign leave_flits = state_r == TX_FLIT && i_mode != LM_FLITS && beat_cnt_r == '0 && !half_r;
  assign enter_flits = state_r == TX_BLOCK && word_r == '0 && go_block_r && i_mode == LM_FLITS;
  assign flit_slot = i_mode != LM_OFF && (enter_flits || (state_r == TX_FLIT && !leave_flits));
  assign o_tx_beat_ready = advance && flit_slot && !half_r;
  assign beat_take = o_tx_beat_ready && i_tx_beat_valid;
  assign beat_lanes = i_tx_beat;

  // Keep the control word open while the PHY holds the marker. It is fixed only once the
  // marker is taken, so a block held across a timeout in GO goes out as a TRAIN block.
  assign marker_held = state_r == TX_BLOCK && word_r == block_pos_t'(1) && |valid_r && !i_tx_phy_ready;

  // Form the control word of this cycle
  assign go_now = i_mode == LM_FLITS;

  always_comb begin
    ctl_now = i_tx_ctl;
    if (go_now) begin
      ctl_now.state = TS_GO;
    end
  end

  // Take an x4 beat whole in its first cycle and keep the high half. The beat can change
  // while it waits for the take, so both halves must come from the same cycle.
  assign half_lanes = half_r ? high_half_r : beat_lanes[HALF_LANES-1:0];

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      high_half_r <= beat_lanes[BEAT_LANES-1:HALF_LANES];
    end
  end

  // Steer beat lanes onto physical lanes
  always_comb begin
    int logical;
    logic [$clog2(BEAT_LANES)-1:0] source;
    for (int p = 0; p < NUM_LANES; p++) begin
      steered[p] = '0;
      steered_used[p] = 1'b0;
      logical = (i_lane_cfg.skip_valid && p > int'(i_lane_cfg.skip_lane)) ? p - 1 : p;
      source = 3'(logical);
      if (i_lane_cfg.x4) begin
        source = 3'(logical - (i_lane_cfg.x4_upper ? HALF_LANES : 0));
      end
      if (!(i_lane_cfg.skip_valid && p == int'(i_lane_cfg.skip_lane))
          && logical < BEAT_LANES
          && (!i_lane_cfg.x4 || (logical >= (i_lane_cfg.x4_upper ? HALF_LANES : 0)
                                 && logical < (i_lane_cfg.x4_upper ? BEAT_LANES : HALF_LANES)))) begin
        steered_used[p] = 1'b1;
        steered[p] = i_lane_cfg.x4 ? half_lanes[source[1:0]] : beat_lanes[source];
      end
    end
  end

  // Fill lane and CRC per lane
  always_comb begin
    train_ctl_t word;
    for (int l = 0; l < NUM_LANES; l++) begin
      word = ctl_r;
      word.lane = LANE_ID_W'(l);
      word.crc = ctl_crc16(word[CTL_DATA_W-1:0]);
      ctl_words[l] = word;
    end
  end

  // Choose the next word
  always_comb begin
    state_nxt = state_r;
    word_nxt = word_r;
    go_block_nxt = go_block_r;
    ctl_nxt = ctl_r;
    prbs_nxt = prbs_r;
    half_nxt = half_r;
    beat_cnt_nxt = beat_cnt_r;
    data_nxt = data_r;
    valid_nxt = valid_r;
    block_end_nxt = 1'b0;

    // Drop a word the PHY has not taken when the lanes are turned off, so the next attempt
    // starts with a block however long the PHY holds
    if (i_mode == LM_OFF) begin
      state_nxt = TX_OFF;
      word_nxt = '0;
      go_block_nxt = 1'b0;
      half_nxt = 1'b0;
      beat_cnt_nxt = '0;
      valid_nxt = '0;
    end else if (advance) begin
      if (flit_slot) begin
        state_nxt = TX_FLIT;
        go_block_nxt = 1'b0;
        if (half_r || beat_take) begin
          data_nxt  = steered;
          valid_nxt = steered_used;
          half_nxt  = i_lane_cfg.x4 && !half_r;
          if (beat_take) begin
            beat_cnt_nxt = beat_cnt_r + 1'b1;
          end
        end else begin
          valid_nxt = '0;
        end
      end else begin
        // Send a training block word
        state_nxt = TX_BLOCK;
        if (state_r != TX_BLOCK) begin
          word_nxt = '0;
        end
        valid_nxt = '1;
        half_nxt = 1'b0;
        beat_cnt_nxt = '0;
        if (state_r != TX_BLOCK || word_r == '0) begin
          go_block_nxt = go_now;
          ctl_nxt = ctl_now;
          for (int l = 0; l < NUM_LANES; l++) begin
            data_nxt[l] = TRAIN_MARKER;
          end
          word_nxt = block_pos_t'(1);
        end else begin
          if (word_r == block_pos_t'(1)) begin
            data_nxt = ctl_words;
            for (int l = 0; l < NUM_LANES; l++) begin
              prbs_nxt[l] = prbs_seed(l);
            end
          end else begin
            for (int l = 0; l < NUM_LANES; l++) begin
              data_nxt[l] = prbs_word(prbs_r[l]);
              prbs_nxt[l] = prbs_next(data_nxt[l]);
            end
          end
          block_end_nxt = word_r == '1;
          word_nxt = word_r + 1'b1;
        end
      end
    end else if (marker_held) begin
      // Retake the control word of a held marker
      go_block_nxt = go_now;
      ctl_nxt = ctl_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= TX_OFF;
      word_r       <= '0;
      go_block_r   <= 1'b0;
      ctl_r        <= '0;
      prbs_r       <= '0;
      half_r       <= 1'b0;
      beat_cnt_r   <= '0;
      valid_r      <= '0;
      block_end_r  <= 1'b0;
      flit_start_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      word_r       <= word_nxt;
      go_block_r   <= go_block_nxt;
      ctl_r        <= ctl_nxt;
      prbs_r       <= prbs_nxt;
      half_r       <= half_nxt;
      beat_cnt_r   <= beat_cnt_nxt;
      valid_r      <= valid_nxt;
      block_end_r  <= block_end_nxt;
      flit_start_r <= beat_take && beat_cnt_r == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= data_nxt;
  end

  // Hold the lanes quiet from the first cycle of a reset, before any edge has seen it
  assign o_tx_data = data_r;
  assign o_tx_valid = valid_r & {NUM_LANES{i_rst_n}};
  assign o_tx_block_end = block_end_r;
  assign o_tx_flit_start = flit_start_r;

  // Assertions
  a_sof_on_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take |-> i_tx_beat_sof == (beat_cnt_r == '0));
  a_x4_second_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take && i_lane_cfg.x4 |=> half_r && !o_tx_beat_ready);
  a_off_is_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mode == LM_OFF |=> valid_r == '0 && state_r == TX_OFF && beat_cnt_r == '0 && !half_r);
  a_off_state_holds_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == TX_OFF |-> valid_r == '0);
  a_block_after_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TX_OFF && i_mode != LM_OFF |-> !flit_slot && !o_tx_beat_ready);
  a_held_marker_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      marker_held && i_mode != LM_OFF |-> ctl_nxt == ctl_now && go_block_nxt == go_now);
  a_ctl_word_at_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TX_BLOCK && word_r == block_pos_t'(1) && i_tx_phy_ready && i_mode != LM_OFF
      |-> data_nxt == ctl_words && ctl_nxt == ctl_r && go_block_nxt == go_block_r);
  a_block_fixed_after_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TX_BLOCK && word_r > block_pos_t'(1) && i_mode != LM_OFF
      |-> ctl_nxt == ctl_r && go_block_nxt == go_block_r);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_tx_valid == '0);

endmodule
