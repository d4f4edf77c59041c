// Replay delivery checker

module jpm_ftx_check
  import jpm_pkg::*;
#(
    // Named after the package sizes on purpose, so a reduced build reads the same
    /* verilator lint_off VARHIDDEN */
    parameter int REPLAY_FLITS = jpm_pkg::REPLAY_FLITS,
    parameter int SEQ_W = jpm_pkg::SEQ_W,
    /* verilator lint_on VARHIDDEN */
    parameter logic [FLIT_BODY_W-1:0] COMPARE_MASK = '1,
    parameter int REPLAY_BOUND = 8,
    parameter bit FORMAL = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_link_active,
    input logic i_link_fresh,
    input logic i_resume_valid,
    input seq_t i_resume_seq,

    input logic       i_flit_valid,
    input flit_body_t i_flit,
    input logic       o_flit_ready,

    input logic       i_ack_valid,
    input seq_t       i_ack_seq,
    input logic [1:0] i_ack_status,

    input logic [BEAT_W-1:0] o_tx_beat,
    input logic              o_tx_beat_valid,
    input logic              o_tx_beat_sof,
    input logic              i_tx_beat_ready,
    input logic              o_fail,

    // The transmitter's pointers, compared with the reference
    input logic [SEQ_W-1:0] ack_r,
    input logic [SEQ_W-1:0] tail_r
);

  localparam int FLIT_W = BEATS_PER_FLIT * BEAT_W;
  localparam int HEADER_W = 64;
  localparam int BEAT_INDEX_W = $clog2(BEATS_PER_FLIT);

  typedef logic [SEQ_W-1:0] ptr_t;

  // Reference pointers, kept by the rules of the specification
  ptr_t ref_ack_r;
  ptr_t ref_tail_r;
  ptr_t ack_offset;
  logic accept;
  logic ack_ok;
  logic ack_moves;
  logic resume_ok;

  assign accept     = o_flit_ready && i_flit_valid;
  assign ack_offset = ptr_t'(i_ack_seq) - ptr_t'(ref_ack_r - 1'b1);
  assign ack_ok     = i_ack_valid && ack_offset <= ptr_t'(ref_tail_r - ref_ack_r);
  assign ack_moves  = ack_ok && ack_offset != '0;
  assign resume_ok  = ptr_t'(ptr_t'(i_resume_seq) - ref_ack_r) <= ptr_t'(ref_tail_r - ref_ack_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_fresh) begin
      ref_ack_r  <= '0;
      ref_tail_r <= '0;
    end else if (i_resume_valid) begin
      if (resume_ok) ref_ack_r <= ptr_t'(i_resume_seq);
    end else begin
      if (accept) ref_tail_r <= ref_tail_r + 1'b1;
      if (ack_ok) ref_ack_r <= ptr_t'(i_ack_seq) + 1'b1;
    end
  end

  // Choose the watched flit, freely in a proof and each in turn in simulation
  logic pick;

  if (FORMAL) begin : g_free_pick
    (* anyseq *) logic free_pick;
    assign pick = free_pick;
  end else begin : g_each_pick
    assign pick = 1'b1;
  end

  logic watch_r;
  ptr_t watch_seq_r;
  flit_body_t watch_body_r;
  logic held;

  assign held = watch_r && ptr_t'(watch_seq_r - ref_ack_r) < ptr_t'(ref_tail_r - ref_ack_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_fresh) begin
      watch_r <= 1'b0;
    end else if (!held && accept && pick && !i_resume_valid) begin
      watch_r      <= 1'b1;
      watch_seq_r  <= ref_tail_r;
      watch_body_r <= i_flit;
    end
  end

  // Follow the beats that leave, one flit at a time
  logic take;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic [BEAT_INDEX_W-1:0] next_beat_r;
  logic flit_data_r;
  seq_t flit_seq_r;
  logic flit_data;
  seq_t flit_seq;
  logic flit_done;
  logic last_valid_r;
  seq_t last_seq_r;

  assign take       = o_tx_beat_valid && i_tx_beat_ready;
  assign beat_index = o_tx_beat_sof ? '0 : next_beat_r;
  assign flit_data  = o_tx_beat_sof ? o_tx_beat[1:0] == FT_DATA : flit_data_r;
  assign flit_seq   = o_tx_beat_sof ? o_tx_beat[9:2] : flit_seq_r;
  assign flit_done  = take && flit_data && beat_index == BEAT_INDEX_W'(BEATS_PER_FLIT - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_beat_r  <= '0;
      flit_data_r  <= 1'b0;
      flit_seq_r   <= '0;
      last_valid_r <= 1'b0;
      last_seq_r   <= '0;
    end else begin
      if (take) begin
        next_beat_r <= beat_index + 1'b1;
        flit_data_r <= flit_data;
        flit_seq_r  <= flit_seq;
      end
      if (flit_done) begin
        last_valid_r <= 1'b1;
        last_seq_r   <= flit_seq;
      end
    end
  end

  // Expected beat of the watched flit, header and CRC2 left out
  logic [FLIT_W-1:0] expected_flit;
  logic [FLIT_W-1:0] compared_flit;
  logic [BEAT_W-1:0] beat_diff;
  logic watched_beat;

  assign expected_flit = {
    {(FLIT_W - HEADER_W - FLIT_BODY_W) {1'b0}}, watch_body_r, {HEADER_W{1'b0}}
  };
  assign compared_flit = {
    {(FLIT_W - HEADER_W - FLIT_BODY_W) {1'b0}}, COMPARE_MASK, {HEADER_W{1'b0}}
  };
  assign beat_diff = (o_tx_beat ^ expected_flit[BEAT_W*beat_index+:BEAT_W])
      & compared_flit[BEAT_W*beat_index+:BEAT_W];
  assign watched_beat = take && held && flit_data && flit_seq == seq_t'(watch_seq_r) && !o_fail;

  // Time the replay that an accepted ERROR asks for, in beats taken by the lane
  logic replay_due_r;
  logic [4:0] replay_wait_r;
  logic replay_seen;
  logic error_ack;

  assign error_ack = !i_resume_valid && !i_link_fresh && ack_ok && i_ack_status == ACK_ERROR
      && ptr_t'(ptr_t'(i_ack_seq) + 1'b1) != ref_tail_r;
  assign replay_seen = take && o_tx_beat_sof && o_tx_beat[1:0] == FT_DATA
      && o_tx_beat[9:2] == seq_t'(ref_ack_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_due_r  <= 1'b0;
      replay_wait_r <= '0;
    end else if (error_ack) begin
      replay_due_r  <= 1'b1;
      replay_wait_r <= '0;
    end else if (i_link_fresh || i_resume_valid || !i_link_active || o_fail
                 || ref_ack_r == ref_tail_r || replay_seen) begin
      replay_due_r <= 1'b0;
    end else if (ack_moves) begin
      replay_wait_r <= '0;
    end else if (take && replay_wait_r != '1) begin
      replay_wait_r <= replay_wait_r + 1'b1;
    end
  end

  // The link comes back only through a resume or a fresh start, which arrive as it rises
  logic down_r;
  logic link_was_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_r     <= 1'b0;
      link_was_r <= 1'b0;
    end else begin
      link_was_r <= i_link_active;
      if (i_resume_valid || i_link_fresh) down_r <= 1'b0;
      else if (link_was_r && !i_link_active) down_r <= 1'b1;
    end
  end

  // Constrain the environment, or check it in simulation
  if (FORMAL) begin : g_assume
    logic started_r = 1'b0;

    always_ff @(posedge i_clk) begin
      started_r <= 1'b1;
    end

    always_comb begin
      if (!started_r) assume (!i_rst_n);
    end

    m_ack_alone :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_ack_valid && (i_resume_valid || i_link_fresh)));
    m_link_back :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_link_active || !down_r || i_resume_valid || i_link_fresh);
    m_reload_on_rise :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_resume_valid || i_link_fresh) || !link_was_r);
  end else begin : g_check_inputs
    a_ack_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_ack_valid && (i_resume_valid || i_link_fresh)));
    a_link_back :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_link_active || !down_r || i_resume_valid || i_link_fresh);
    a_reload_on_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_resume_valid || i_link_fresh) || !link_was_r);
  end

  // Pointers follow the specification, so a flit leaves the buffer only once acknowledged
  a_ack_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r == ref_ack_r);
  a_tail_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == ref_tail_r);
  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !accept || ptr_t'(ref_tail_r - ref_ack_r) < ptr_t'(REPLAY_FLITS));

  // The watched flit leaves with its own payload, and the next one never overtakes it
  a_watched_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !watched_beat || beat_diff == '0);
  a_watched_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(flit_done && held && flit_seq == seq_t'(ptr_t'(watch_seq_r + 1'b1)))
      || (last_valid_r && last_seq_r == seq_t'(watch_seq_r)));

  // A replay starts within the bound after an ERROR
  a_replay_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !replay_due_r || 32'(replay_wait_r) <= REPLAY_BOUND);

  // Reach a watched flit sent twice, and a replay after an ERROR
  c_watched_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      flit_done && held && flit_seq == seq_t'(watch_seq_r));
  c_replay_after_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replay_due_r && replay_seen);

endmodule
