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
    input logic [SEQ_W-1:0] tail_r,
    input logic [SEQ_W-1:0] tx_r,

    // The transmitter's pipeline, tied to the beats seen at the lane
    input logic [FLIT_BODY_W-1:BEAT_W-64] body_r,
    input logic                           link_active_r,
    input logic                           build_emit_r,
    input logic [                    1:0] build_index_r,
    input logic [                    1:0] build_kind_r,
    input logic [              SEQ_W-1:0] build_seq_r,
    input logic                           b_valid_r,
    input logic [                    1:0] b_index_r,
    input logic [                    1:0] b_kind_r,
    input logic [              SEQ_W-1:0] b_seq_r,
    input logic                           c_valid_r,
    input logic [                    1:0] c_index_r,
    input logic [                    1:0] c_kind_r,
    input logic [              SEQ_W-1:0] c_seq_r,
    input logic                           replay_bad_r,
    input logic                           d_ded_r,
    input logic                           flit_ded_r,
    input logic                           d_valid_r,
    input logic [                    1:0] d_index_r,
    input logic [                    1:0] d_kind_r,
    input logic [              SEQ_W-1:0] d_seq_r,
    input logic                           out_valid_r,
    input logic [                    1:0] out_index_r,
    input logic [                    1:0] out_kind_r,
    input logic [              SEQ_W-1:0] out_seq_r,
    input logic [                    1:0] crc_index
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
    end else if (!held) begin
      // Drop an acknowledged watch, or a later flit with its sequence number would be held
      watch_r <= 1'b0;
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
    end else if (i_link_fresh || i_resume_valid || !i_link_active || o_fail || replay_bad_r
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

  // Lemmas on the transmitter's pipeline, which make the delivery proof inductive.
  // Positions run from the output stage (0) to the build stage (4).
  localparam logic [1:0] KIND_IDLE = 2'd0;
  localparam logic [1:0] KIND_NEW = 2'd1;
  localparam logic [1:0] KIND_REPLAY = 2'd2;
  localparam int POSITIONS = 5;
  localparam int STAGES = 4;

  logic [POSITIONS-1:0] stage_valid;
  logic [1:0] stage_index[POSITIONS];
  logic [1:0] stage_kind[POSITIONS];
  ptr_t stage_seq[POSITIONS];

  assign stage_valid = {build_emit_r, b_valid_r, c_valid_r, d_valid_r, out_valid_r};
  assign stage_index = '{out_index_r, d_index_r, c_index_r, b_index_r, build_index_r};
  assign stage_kind  = '{out_kind_r, d_kind_r, c_kind_r, b_kind_r, build_kind_r};
  assign stage_seq   = '{out_seq_r, d_seq_r, c_seq_r, b_seq_r, build_seq_r};

  // Keep each flit whole and in index order from the build stage to the output, and
  // let only IDLE flits in between a flush and the return of the link
  logic [POSITIONS-1:0] kind_ok;
  logic [POSITIONS-1:0] down_idle;
  logic [STAGES-1:0] index_ok;
  logic [POSITIONS-1:0] ahead_ok;
  logic [STAGES-1:0] behind_ok;

  always_comb begin
    for (int position = 0; position < POSITIONS; position++) begin
      kind_ok[position] = stage_kind[position] != 2'd3;
      down_idle[position] = link_active_r || !stage_valid[position] ||
          stage_kind[position] == KIND_IDLE;
      ahead_ok[position] = position == 0 || !stage_valid[position] ||
          stage_index[position] == '0 || (stage_valid[position-1] &&
          stage_index[position-1] == stage_index[position] - 1'b1 &&
          stage_kind[position-1] == stage_kind[position] &&
          stage_seq[position-1] == stage_seq[position]);
    end
    for (int position = 0; position < STAGES; position++) begin
      index_ok[position] = !stage_valid[position] ||
          stage_index[position] == build_index_r - 2'(STAGES - position);
      behind_ok[position] = !stage_valid[position] || stage_index[position] == 2'd3 ||
          (stage_valid[position+1] && stage_index[position+1] == stage_index[position] + 1'b1 &&
           stage_kind[position+1] == stage_kind[position] &&
           stage_seq[position+1] == stage_seq[position]);
    end
  end

  // Tie the output stage to the beats that the lane took and to its header
  logic out_ok;
  logic header_ok;

  assign out_ok = !out_valid_r || out_index_r == '0 ||
      (next_beat_r == out_index_r && flit_data_r == (out_kind_r != KIND_IDLE) &&
       (out_kind_r == KIND_IDLE || flit_seq_r == seq_t'(out_seq_r)));
  assign header_ok = !out_valid_r || out_index_r != '0 ||
      ((o_tx_beat[1:0] == FT_DATA) == (out_kind_r != KIND_IDLE) &&
       (out_kind_r == KIND_IDLE || o_tx_beat[9:2] == seq_t'(out_seq_r)));

  // Place each DATA flit against the tail. A new one is one of the last two accepted,
  // the later nearer the build stage, and a replayed one was in the window as it started.
  logic [POSITIONS-1:0] new_ok;
  logic [POSITIONS-1:0] replay_ok;
  logic new_behind;
  logic build_slot_ok;

  always_comb begin
    new_behind = 1'b0;
    for (int position = POSITIONS - 1; position >= 0; position--) begin
      new_ok[position] = !stage_valid[position] || stage_kind[position] != KIND_NEW ||
          stage_seq[position] == ptr_t'(tail_r - 1'b1 - ptr_t'(new_behind));
      replay_ok[position] = !stage_valid[position] || stage_kind[position] != KIND_REPLAY ||
          (ptr_t'(tail_r - stage_seq[position]) != '0 &&
           32'(ptr_t'(tail_r - stage_seq[position])) <= REPLAY_FLITS + 32'(new_behind));
      if (position < STAGES && stage_valid[position] && stage_kind[position] == KIND_NEW &&
          stage_index[position] == '0) begin
        new_behind = 1'b1;
      end
    end
  end

  // A new flit that is still written keeps clear of the slots of flits still held. The
  // build stage goes on writing after a flush, so this holds whether or not it emits.
  assign build_slot_ok = build_kind_r != KIND_NEW || build_index_r == '0 ||
      ptr_t'(build_seq_r - ack_r) < ptr_t'(REPLAY_FLITS) ||
      ptr_t'(build_seq_r - ack_r - ptr_t'(REPLAY_FLITS)) >= ptr_t'(tail_r - ack_r);

  // Tie the watched flit to the body being built and to the flit sent after it
  logic body_ok;
  logic partial_order_ok;

  assign body_ok = !held || build_kind_r != KIND_NEW || build_index_r == '0 ||
      build_seq_r != watch_seq_r || ((body_r ^ watch_body_r[FLIT_BODY_W-1:BEAT_W-64]) &
      COMPARE_MASK[FLIT_BODY_W-1:BEAT_W-64]) == '0;
  assign partial_order_ok = !held || !out_valid_r || out_index_r == '0 ||
      out_kind_r == KIND_IDLE || out_seq_r != ptr_t'(watch_seq_r + 1'b1) ||
      (last_valid_r && last_seq_r == seq_t'(watch_seq_r));

  // Count the beats still to leave ahead of the first beat of the flit at A, which ends
  // a due replay. Where no stage holds that beat, the rest of the flit being built
  // comes first.
  logic [3:0] beats_ahead;
  logic replay_found;

  always_comb begin
    beats_ahead  = '0;
    replay_found = 1'b0;
    for (int position = 0; position < STAGES; position++) begin
      if (!replay_found && stage_valid[position]) begin
        if (stage_index[position] == '0 && stage_kind[position] != KIND_IDLE &&
            stage_seq[position] == ref_ack_r) begin
          replay_found = 1'b1;
        end else begin
          beats_ahead = beats_ahead + 1'b1;
        end
      end
    end
    if (!replay_found && build_index_r != '0) begin
      beats_ahead = beats_ahead + 4'(3'd4 - 3'(build_index_r));
    end
  end

  // While a replay is due, the flits from A up to the next to start have all started
  // since the ERROR, in order, and still have their first beat in the pipeline. So an
  // ack that moves A finds the new A in the pipeline or next in line.
  logic [2:0] start_count;
  ptr_t youngest_seq;
  ptr_t second_seq;
  ptr_t started;
  logic started_ok;
  logic replay_wait_ok;

  always_comb begin
    start_count  = '0;
    youngest_seq = '0;
    second_seq   = '0;
    for (int position = 0; position < STAGES; position++) begin
      if (stage_valid[position] && stage_index[position] == '0 &&
          stage_kind[position] != KIND_IDLE) begin
        start_count  = start_count + 1'b1;
        second_seq   = youngest_seq;
        youngest_seq = stage_seq[position];
      end
    end
  end

  assign started = ptr_t'(tx_r - ref_ack_r);
  assign started_ok = started == '0 ||
      (start_count >= 3'd1 && youngest_seq == ptr_t'(tx_r - 1'b1) &&
       (started == ptr_t'(1) || (started == ptr_t'(2) && start_count >= 3'd2 &&
                                  second_seq == ptr_t'(tx_r - ptr_t'(2)))));
  assign replay_wait_ok = !replay_due_r || ref_ack_r == ref_tail_r ||
      (5'(beats_ahead) + replay_wait_r <= 5'(REPLAY_BOUND) && started_ok);

  l_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &kind_ok);
  l_down_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &down_idle);
  l_stage_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &index_ok);
  l_stage_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &ahead_ok);
  l_stage_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &behind_ok);
  l_crc_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !d_valid_r || crc_index == d_index_r);
  l_out_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_ok);
  l_out_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_ok);
  l_seq_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (last_seq_r >> SEQ_W) == '0 && (flit_seq_r >> SEQ_W) == '0);
  l_new_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &new_ok);
  l_replay_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &replay_ok);
  l_build_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) build_slot_ok);
  l_body_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) body_ok);
  l_partial_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) partial_order_ok);
  l_replay_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_wait_ok);
  l_ded_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(d_ded_r || flit_ded_r) || replay_bad_r);

  // Reach a watched flit sent twice, and a replay after an ERROR
  c_watched_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      flit_done && held && flit_seq == seq_t'(watch_seq_r));
  c_replay_after_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) replay_due_r && replay_seen);

endmodule
