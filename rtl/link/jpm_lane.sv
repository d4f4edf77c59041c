// Lane alignment, deskew and steering

module jpm_lane
  import jpm_pkg::*;
  import jpm_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // PHY receive
    input logic [NUM_LANES-1:0][LANE_W-1:0] i_rx_data,
    input logic [NUM_LANES-1:0]             i_rx_valid,
    input logic                             i_rx_phy_ready,

    // PHY transmit
    output logic [NUM_LANES-1:0][LANE_W-1:0] o_tx_data,
    output logic [NUM_LANES-1:0]             o_tx_valid,
    input  logic                             i_tx_phy_ready,

    // Training control from jpm_ltsm
    input logic [1:0] i_mode,  // 0 off, 1 training blocks, 2 flits after GO
    input train_ctl_t i_tx_ctl,  // lane and crc fields filled here
    input lane_cfg_t i_lane_cfg,
    input logic i_lane_map_set,
    input logic i_rx_realign,
    output logic [NUM_LANES-1:0] o_rx_locked,
    output logic [NUM_LANES-1:0] o_rx_lane_ok,
    output logic o_rx_ctl_valid,
    output train_ctl_t o_rx_ctl,
    output logic o_tx_block_end,
    output logic o_rx_flit_start,
    output logic o_tx_flit_start,
    output logic [NUM_LANES-1:0] o_prbs_error,
    output logic [NUM_LANES-1:0][PRBS_COUNT_W-1:0] o_prbs_count,

    // Beats to jpm_frx
    output logic [BEAT_W-1:0] o_rx_beat,
    output logic              o_rx_beat_valid,
    output logic              o_rx_beat_sof,

    // Beats from jpm_ftx
    input  logic [BEAT_W-1:0] i_tx_beat,
    input  logic              i_tx_beat_valid,
    input  logic              i_tx_beat_sof,
    output logic              o_tx_beat_ready
);

  localparam int BEAT_LANES = BEAT_W / LANE_W;
  localparam int HALF_LANES = BEAT_LANES / 2;
  localparam int BEAT_CNT_W = $clog2(BEATS_PER_FLIT);

  // Receive word pipeline
  logic rx_step;
  logic load_align_r;
  logic load_desk_r;
  logic desk_fresh_r;

  // Lane alignment and deskew
  logic rx_flit_r;
  logic freeze;
  logic rx_flit_nxt;
  logic [NUM_LANES-1:0] marker;
  logic [NUM_LANES-1:0] locked;
  logic [NUM_LANES-1:0] ref_lanes;
  block_pos_t index_r;
  block_pos_t phase_r[NUM_LANES];
  logic [NUM_LANES-1:0] phase_valid_r;
  logic [NUM_LANES-1:0] candidate;
  block_pos_t ref_r;
  logic [DESKEW_SEL_W-1:0] delay_r[NUM_LANES];
  block_pos_t pos_nxt;
  block_pos_t pos_r;
  logic pos_jump_r;

  // PRBS error counting
  logic rx_training;
  logic [NUM_LANES-1:0] deskewed;
  logic placed;

  // Deskewed words and control words
  logic [NUM_LANES-1:0][LANE_W-1:0] desk;
  logic [NUM_LANES-1:0] ctl_ok;
  logic ctl_valid_r;
  train_ctl_t ctl_r;
  train_ctl_t ctl_pick;
  logic go_armed_r;
  logic go_armed_nxt;

  // Receive beats
  logic [BEAT_LANES-1:0][LANE_W-1:0] logical;
  logic [HALF_LANES-1:0][LANE_W-1:0] low_half_r;
  logic rx_half_r;
  logic [BEAT_CNT_W-1:0] rx_beat_cnt_r;
  logic rx_word;

  // Take a word on every lane when any lane brings one, because the PHY presents all lanes together
  assign rx_step = i_rx_phy_ready && |i_rx_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_align_r <= 1'b0;
      load_desk_r  <= 1'b0;
      desk_fresh_r <= 1'b0;
    end else begin
      load_align_r <= rx_step;
      load_desk_r  <= load_align_r;
      desk_fresh_r <= load_desk_r;
    end
  end

  // Count PRBS errors only while the receiver takes training blocks, and on a lane without
  // lock only once some lane holds the block position
  assign rx_training = i_mode == LM_TRAIN && !rx_flit_r;
  assign placed = |deskewed;

  // Receive each lane
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_rx
    jpm_lane_rx #(
        .LANE(l)
    ) u_rx (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_data      (i_rx_data[l]),
        .i_load_in   (rx_step),
        .i_load_align(load_align_r),
        .i_load_desk (load_desk_r),
        .i_desk_fresh(desk_fresh_r),
        .i_clear     (i_rx_realign),
        .i_hold      (freeze),
        .i_delay     (delay_r[l]),
        .o_locked    (locked[l]),
        .o_marker    (marker[l]),
        .i_pos       (pos_r),
        .i_pos_jump  (pos_jump_r),
        .i_check     (!rx_flit_r),
        .i_count     (rx_training),
        .i_placed    (placed),
        .o_deskewed  (deskewed[l]),
        .o_desk      (desk[l]),
        .o_ctl_ok    (ctl_ok[l]),
        .o_lane_ok   (o_rx_lane_ok[l]),
        .o_prbs_error(o_prbs_error[l])
    );
  end

  assign o_rx_locked = locked;

  // Freeze alignment from the partner's GO onwards. Lanes that run ahead in the deskew
  // line already hold flit words, and user data equal to the marker must not move them.
  assign freeze = go_armed_r || rx_flit_r;

  // Choose the reference among all lanes until the lane map is set, because training judges
  // every lane, and among the lanes in use from then on, so that flits never wait in the
  // deskew line for a lane that carries none
  always_comb begin
    int logical_lane;
    logic in_map;
    for (int l = 0; l < NUM_LANES; l++) begin
      logical_lane = i_lane_cfg.skip_valid && l > int'(i_lane_cfg.skip_lane) ? l - 1 : l;
      in_map = !(i_lane_cfg.skip_valid && l == int'(i_lane_cfg.skip_lane))
          && logical_lane < BEAT_LANES
          && (!i_lane_cfg.x4 || (logical_lane >= HALF_LANES) == i_lane_cfg.x4_upper);
      ref_lanes[l] = !i_lane_map_set || in_map;
    end
  end

  // Record where each lane sees its marker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      phase_valid_r <= '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        phase_r[l] <= '0;
      end
    end else begin
      if (load_align_r) begin
        index_r <= index_r + 1'b1;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (i_rx_realign || !locked[l] || !ref_lanes[l]) begin
          phase_valid_r[l] <= 1'b0;
        end else if (load_desk_r && marker[l] && !freeze) begin
          phase_valid_r[l] <= 1'b1;
          phase_r[l] <= index_r;
        end
      end
    end
  end

  // Take as reference a lane that no other lane follows by one to three words
  always_comb begin
    block_pos_t lag;
    for (int l = 0; l < NUM_LANES; l++) begin
      candidate[l] = phase_valid_r[l];
      for (int k = 0; k < NUM_LANES; k++) begin
        lag = phase_r[k] - phase_r[l];
        if (phase_valid_r[k] && lag != '0 && lag < block_pos_t'(DESKEW_DEPTH)) begin
          candidate[l] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_r <= '0;
    end else if (!freeze) begin
      for (int l = NUM_LANES - 1; l >= 0; l--) begin
        if (candidate[l]) begin
          ref_r <= phase_r[l];
        end
      end
    end
  end

  // Delay each lane by its lag behind the reference. A lane that lags by more than the
  // delay line holds fails the marker check at position 0 and is never good. A lane outside
  // the lane map that lags the reference wraps to four words less its lag, so its words show
  // four positions late, and it is never deskewed and gives no control word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        delay_r[l] <= '0;
      end
    end else if (!freeze) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        delay_r[l] <= DESKEW_SEL_W'(ref_r - phase_r[l]);
      end
    end
  end

  // Track the block position of deskewed words, and note where it does not follow on
  assign pos_nxt = index_r - ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
      pos_jump_r <= 1'b1;
    end else if (load_desk_r && !rx_flit_r) begin
      pos_r <= pos_nxt;
      pos_jump_r <= pos_nxt != pos_r + 1'b1;
    end
  end

  // Take the control word from the lowest valid lane
  always_comb begin
    ctl_pick = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (ctl_ok[l]) begin
        ctl_pick = desk[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_valid_r <= 1'b0;
      ctl_r <= '0;
    end else begin
      ctl_valid_r <= |ctl_ok && !rx_flit_r;
      if (|ctl_ok) begin
        ctl_r <= ctl_pick;
      end
    end
  end

  assign o_rx_ctl_valid = ctl_valid_r;
  assign o_rx_ctl = ctl_r;

  // Start flits after the block that carried the partner's GO
  always_comb begin
    go_armed_nxt = go_armed_r;
    rx_flit_nxt  = rx_flit_r;
    if (i_rx_realign || i_mode == LM_OFF) begin
      go_armed_nxt = 1'b0;
      rx_flit_nxt  = 1'b0;
    end else if (!rx_flit_r && desk_fresh_r) begin
      if (pos_r == block_pos_t'(1)) begin
        go_armed_nxt = |ctl_ok && ctl_pick.state == TS_GO;
      end else if (pos_r == '1 && go_armed_r) begin
        go_armed_nxt = 1'b0;
        rx_flit_nxt  = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_armed_r <= 1'b0;
      rx_flit_r  <= 1'b0;
    end else begin
      go_armed_r <= go_armed_nxt;
      rx_flit_r  <= rx_flit_nxt;
    end
  end

  // Steer physical lanes onto logical lanes
  always_comb begin
    for (int i = 0; i < BEAT_LANES; i++) begin
      if (i_lane_cfg.skip_valid && i >= int'(i_lane_cfg.skip_lane)) begin
        logical[i] = desk[i+1];
      end else begin
        logical[i] = desk[i];
      end
    end
  end

  // Assemble beats, at x4 from two words. A realign ends every receive drain, and in RETRAIN
  // the flit layer still runs, so the word of the realign cycle is not passed on.
  assign rx_word = rx_flit_r && desk_fresh_r && !i_rx_realign;

  always_comb begin
    for (int j = 0; j < HALF_LANES; j++) begin
      if (i_lane_cfg.x4) begin
        o_rx_beat[LANE_W*j+:LANE_W] = low_half_r[j];
        o_rx_beat[LANE_W*(j+HALF_LANES)+:LANE_W] = logical[j+(i_lane_cfg.x4_upper?HALF_LANES : 0)];
      end else begin
        o_rx_beat[LANE_W*j+:LANE_W] = logical[j];
        o_rx_beat[LANE_W*(j+HALF_LANES)+:LANE_W] = logical[j+HALF_LANES];
      end
    end
  end

  assign o_rx_beat_valid = rx_word && (!i_lane_cfg.x4 || rx_half_r);
  assign o_rx_beat_sof   = rx_beat_cnt_r == '0;
  assign o_rx_flit_start = o_rx_beat_valid && o_rx_beat_sof;

  always_ff @(posedge i_clk) begin
    if (rx_word && !rx_half_r) begin
      for (int j = 0; j < HALF_LANES; j++) begin
        low_half_r[j] <= logical[j+(i_lane_cfg.x4_upper?HALF_LANES : 0)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !rx_flit_r) begin
      rx_half_r <= 1'b0;
      rx_beat_cnt_r <= '0;
    end else begin
      if (rx_word && i_lane_cfg.x4) begin
        rx_half_r <= !rx_half_r;
      end
      if (o_rx_beat_valid) begin
        rx_beat_cnt_r <= rx_beat_cnt_r + 1'b1;
      end
    end
  end

  // Transmit blocks and beats
  jpm_lane_tx u_tx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mode         (i_mode),
      .i_tx_ctl       (i_tx_ctl),
      .i_lane_cfg     (i_lane_cfg),
      .o_tx_data      (o_tx_data),
      .o_tx_valid     (o_tx_valid),
      .i_tx_phy_ready (i_tx_phy_ready),
      .i_tx_beat      (i_tx_beat),
      .i_tx_beat_valid(i_tx_beat_valid),
      .i_tx_beat_sof  (i_tx_beat_sof),
      .o_tx_beat_ready(o_tx_beat_ready),
      .o_tx_block_end (o_tx_block_end),
      .o_tx_flit_start(o_tx_flit_start)
  );

  // Count PRBS errors per physical lane, holding at the top
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_prbs_count <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (o_prbs_error[lane] && o_prbs_count[lane] != '1) begin
          o_prbs_count[lane] <= o_prbs_count[lane] + 1'b1;
        end
      end
    end
  end

  // Assertions
  a_go_only_in_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rx_flit_r && rx_flit_nxt |-> i_mode != LM_OFF);
  a_beat_in_flit_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_beat_valid |-> rx_flit_r);
  a_no_ctl_in_flit_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_flit_r |=> !o_rx_ctl_valid);
  a_prbs_error_in_training :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_prbs_error |-> $past(rx_training));
  a_reference_in_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_valid_r & ~$past(ref_lanes)) == '0);
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_count_assert
    a_count_from_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_prbs_count[l] != $past(o_prbs_count[l]) |-> $past(o_prbs_error[l]));
  end

endmodule
