// Replay buffer proof at eight entries

module jpm_ftx_formal
  import jpm_pkg::*;
(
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

  logic flit_ready;
  logic ack_sent;
  logic [BEAT_W-1:0] tx_beat;
  logic tx_beat_valid;
  logic tx_beat_sof;
  logic fail;
  logic [3:0] fail_reason;
  port_events_t events;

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
      .i_flit           (i_flit),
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
