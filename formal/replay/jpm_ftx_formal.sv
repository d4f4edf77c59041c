// Replay buffer proof at eight entries

module jpm_ftx_formal
  import jpm_pkg::*;
  import jpm_ftx_formal_pkg::*;
#(
    parameter bit KEPT_RAM = 0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input cfg_t             i_cfg,
    input logic             i_link_active,
    input logic             i_link_fresh,
    input logic             i_resume_valid,
    input seq_t             i_resume_seq,
    input logic             i_flit_valid,
    input flit_body_t       i_flit,
    input cred_t            i_credit_a,
    input cred_t            i_credit_b,
    input logic             i_ack_valid,
    input seq_t             i_ack_seq,
    input logic       [1:0] i_ack_status,
    input seq_t             i_ack_send_seq,
    input logic       [1:0] i_ack_send_status,
    input logic             i_tx_beat_ready
);

  // Drive only the payload bits that the delivery proof compares, the rest stay zero
  flit_body_t flit;
  logic flit_ready;
  logic ack_sent;
  logic [BEAT_W-1:0] tx_beat;
  logic tx_beat_valid;
  logic tx_beat_sof;
  logic fail;
  logic [3:0] fail_reason;
  port_events_t events;

  assign flit = i_flit & PAYLOAD;

  jpm_ftx #(
      .REPLAY_FLITS(8),
      .SEQ_W       (4)
  ) u_ftx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (i_cfg),
      .i_link_active    (i_link_active),
      .i_link_fresh     (i_link_fresh),
      .i_resume_valid   (i_resume_valid),
      .i_resume_seq     (i_resume_seq),
      .i_flit_valid     (i_flit_valid),
      .i_flit           (flit),
      .o_flit_ready     (flit_ready),
      .i_credit_a       (i_credit_a),
      .i_credit_b       (i_credit_b),
      .i_ack_valid      (i_ack_valid),
      .i_ack_seq        (i_ack_seq),
      .i_ack_status     (i_ack_status),
      .i_ack_send_seq   (i_ack_send_seq),
      .i_ack_send_status(i_ack_send_status),
      .o_ack_sent       (ack_sent),
      .o_tx_beat        (tx_beat),
      .o_tx_beat_valid  (tx_beat_valid),
      .o_tx_beat_sof    (tx_beat_sof),
      .i_tx_beat_ready  (i_tx_beat_ready),
      .o_fail           (fail),
      .o_fail_reason    (fail_reason),
      .o_events         (events)
  );

  // Start in reset, every input free after that
  logic started_r = 1'b0;
  logic [3:0] accepted_r = '0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) assume (!i_rst_n);
    if (!i_rst_n) accepted_r <= '0;
    else if (flit_ready && i_flit_valid && accepted_r != 4'd15) accepted_r <= accepted_r + 1'b1;
  end

  // Keep the reduced RAM exact when it stores real data
  if (KEPT_RAM) begin : g_kept
    localparam int CHECK_W = secded_check_w(BEAT_W);
    localparam logic [1:0] KIND_IDLE = 2'd0;
    localparam logic [1:0] KIND_NEW = 2'd1;
    localparam logic [1:0] KIND_REPLAY = 2'd2;
    localparam int HELD_LOW = BEAT_W - 64;

    logic held;
    logic [2:0] slot;
    logic [3:0] slot_seq;
    logic [BEAT_W-1:0] beat[BEATS_PER_FLIT];
    logic [BEAT_W-1:0] mask[BEATS_PER_FLIT];
    logic [CHECK_W-1:0] check[BEATS_PER_FLIT];
    logic [BEATS_PER_FLIT-1:0] stored_ok;
    logic building;
    logic stages_ok;

    a_zero_outside :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !u_ftx.u_replay_ram.write_outside);

    // Expected words of the watched flit
    assign held = u_ftx.u_check.held;
    assign slot = u_ftx.u_check.watch_seq_r[2:0];
    assign slot_seq = u_ftx.u_check.watch_seq_r;

    for (genvar index = 0; index < BEATS_PER_FLIT; index++) begin : g_beat
      assign mask[index] = u_ftx.u_check.compared_flit[BEAT_W*index+:BEAT_W];
      assign beat[index] = u_ftx.u_check.expected_flit[BEAT_W*index+:BEAT_W] & mask[index];

      jpm_secded_enc #(
          .DATA_W(BEAT_W)
      ) u_enc (
          .i_data (beat[index]),
          .o_check(check[index])
      );
    end

    // Tie the stored words and the pipeline stages to the watched flit, which makes the
    // delivery proof inductive. A beat of the flit still being built is not yet stored.
    assign building = u_ftx.build_kind_r == KIND_NEW && u_ftx.build_index_r != '0
        && u_ftx.build_seq_r == u_ftx.u_check.watch_seq_r;

    always_comb begin
      for (int index = 0; index < BEATS_PER_FLIT; index++) begin
        stored_ok[index] = !held || (building && 2'(index) >= u_ftx.build_index_r)
            || u_ftx.u_replay_ram.mem_r[{slot, 2'(index)}]
            == u_ftx.u_replay_ram.pack({check[index], beat[index]});
      end
      stages_ok = 1'b1;
      if (held && u_ftx.b_valid_r && u_ftx.b_seq_r == u_ftx.u_check.watch_seq_r) begin
        if (u_ftx.b_kind_r == KIND_NEW) begin
          stages_ok &= ((u_ftx.b_data_r ^ beat[u_ftx.b_index_r]) & mask[u_ftx.b_index_r]) == '0;
        end
        if (u_ftx.b_kind_r == KIND_REPLAY) begin
          stages_ok &= u_ftx.u_replay_ram.read_r ==
              u_ftx.u_replay_ram.pack({check[u_ftx.b_index_r], beat[u_ftx.b_index_r]});
        end
      end
      if (held && u_ftx.c_valid_r && u_ftx.c_kind_r != KIND_IDLE
          && u_ftx.c_seq_r == u_ftx.u_check.watch_seq_r) begin
        stages_ok &= ((u_ftx.c_data_r ^ beat[u_ftx.c_index_r]) & mask[u_ftx.c_index_r]) == '0;
      end
      if (held && u_ftx.d_valid_r && u_ftx.d_kind_r != KIND_IDLE
          && u_ftx.d_seq_r == u_ftx.u_check.watch_seq_r) begin
        stages_ok &= ((u_ftx.d_data_r ^ beat[u_ftx.d_index_r]) & mask[u_ftx.d_index_r]) == '0;
      end
      if (held && u_ftx.out_valid_r && u_ftx.out_kind_r != KIND_IDLE
          && u_ftx.out_seq_r == u_ftx.u_check.watch_seq_r) begin
        stages_ok &= ((u_ftx.out_data_r ^ beat[u_ftx.out_index_r]) & mask[u_ftx.out_index_r]) == '0;
      end
    end

    // Tie the order of the flits in flight to the watched flit. Positions run from the
    // output stage to the flit being built, and each DATA flit that starts with the next
    // sequence number must find the watched flit as the nearest DATA flit ahead of it.
    localparam int POSITIONS = 5;

    logic [POSITIONS-1:0] position_data;
    logic [POSITIONS-1:0] position_start;
    logic [3:0] position_seq[POSITIONS];
    logic [3:0] next_seq;
    logic [3:0] ahead_seq[POSITIONS+1];
    logic [POSITIONS:0] ahead_valid;
    logic order_ok;

    assign next_seq = u_ftx.u_check.watch_seq_r + 1'b1;

    always_comb begin
      position_data[0] = u_ftx.out_valid_r && u_ftx.out_kind_r != KIND_IDLE;
      position_data[1] = u_ftx.d_valid_r && u_ftx.d_kind_r != KIND_IDLE;
      position_data[2] = u_ftx.c_valid_r && u_ftx.c_kind_r != KIND_IDLE;
      position_data[3] = u_ftx.b_valid_r && u_ftx.b_kind_r != KIND_IDLE;
      position_data[4] = u_ftx.build_emit_r && u_ftx.build_index_r != '0
          && u_ftx.build_kind_r != KIND_IDLE;
      position_start[0] = u_ftx.out_index_r == '0;
      position_start[1] = u_ftx.d_index_r == '0;
      position_start[2] = u_ftx.c_index_r == '0;
      position_start[3] = u_ftx.b_index_r == '0;
      position_start[4] = 1'b0;
      position_seq[0] = u_ftx.out_seq_r;
      position_seq[1] = u_ftx.d_seq_r;
      position_seq[2] = u_ftx.c_seq_r;
      position_seq[3] = u_ftx.b_seq_r;
      position_seq[4] = u_ftx.build_seq_r;

      // Nearest DATA flit ahead of each position, the partly sent flit and the last
      // completed one included. A flit cut short by a flush is not ahead of anything.
      if (u_ftx.out_valid_r && u_ftx.out_index_r != '0 && u_ftx.u_check.flit_data_r) begin
        ahead_valid[0] = 1'b1;
        ahead_seq[0]   = u_ftx.u_check.flit_seq_r[3:0];
      end else begin
        ahead_valid[0] = u_ftx.u_check.last_valid_r;
        ahead_seq[0]   = u_ftx.u_check.last_seq_r[3:0];
      end
      for (int position = 0; position < POSITIONS; position++) begin
        ahead_valid[position+1] = position_data[position] || ahead_valid[position];
        ahead_seq[position+1] = position_data[position] ? position_seq[position]
            : ahead_seq[position];
      end

      order_ok = 1'b1;
      if (held) begin
        for (int position = 0; position < POSITIONS; position++) begin
          if (position_data[position] && position_start[position]
              && position_seq[position] == next_seq) begin
            order_ok &= ahead_valid[position] && ahead_seq[position] == slot_seq;
          end
        end
        if (!u_ftx.u_check.down_r && !u_ftx.fail_r && u_ftx.tx_r == next_seq) begin
          order_ok &= ahead_valid[POSITIONS] && ahead_seq[POSITIONS] == slot_seq;
        end
      end
    end

    l_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok);
    l_body :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_ftx.build_kind_r != KIND_NEW || (u_ftx.body_r & ~PAYLOAD[FLIT_BODY_W-1:HELD_LOW]) == '0);
    l_stored :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &stored_ok);
    l_stages :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stages_ok);
  end

  // Reach a full window, replays, a sent ERROR and both fail reasons
  c_window_full :
  cover property (@(posedge i_clk) i_rst_n && accepted_r == 4'd8);
  c_replay :
  cover property (@(posedge i_clk) i_rst_n && events.replay);
  c_error_sent :
  cover property (@(posedge i_clk) i_rst_n && ack_sent);
  c_ignored_rewind :
  cover property (@(posedge i_clk) i_rst_n && u_ftx.ignored_rewind);
  c_fail_replay_ecc :
  cover property (@(posedge i_clk) i_rst_n && fail_reason == FS_REPLAY_ECC);
  c_fail_sequence :
  cover property (@(posedge i_clk) i_rst_n && fail_reason == FS_SEQUENCE);

endmodule
