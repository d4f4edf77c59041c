// Flit transmit and replay

module jpm_ftx
  import jpm_pkg::*;
#(
    // Named after the package sizes on purpose, so a reduced build reads the same
    /* verilator lint_off VARHIDDEN */
    parameter int REPLAY_FLITS = jpm_pkg::REPLAY_FLITS,
    parameter int SEQ_W = jpm_pkg::SEQ_W
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,
    // Only the replay timeout is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_link_active,
    input logic i_link_fresh,
    input logic i_resume_valid,
    input seq_t i_resume_seq,

    // Flit bodies from jpm_msg
    input  logic       i_flit_valid,
    input  flit_body_t i_flit,
    output logic       o_flit_ready,
    input  cred_t      i_credit_a,
    input  cred_t      i_credit_b,
    input  cred_t      i_credit_c = '0,

    // Acks received, from jpm_frx
    input logic       i_ack_valid,
    input seq_t       i_ack_seq,
    input logic [1:0] i_ack_status,

    // Ack to send, from jpm_frx
    input  seq_t       i_ack_send_seq,
    input  logic [1:0] i_ack_send_status,
    output logic       o_ack_sent,

    // Beats to jpm_lane
    output logic [BEAT_W-1:0] o_tx_beat,
    output logic              o_tx_beat_valid,
    output logic              o_tx_beat_sof,
    input  logic              i_tx_beat_ready,

    output logic               o_fail,
    output logic         [3:0] o_fail_reason,
    output port_events_t       o_events
);

  localparam int SLOT_W = $clog2(REPLAY_FLITS);
  localparam int WORDS = REPLAY_FLITS * BEATS_PER_FLIT;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int CHECK_W = secded_check_w(BEAT_W);
  localparam int WORD_W = BEAT_W + CHECK_W;
  localparam int HEADER_W = 64;
  localparam int CRC_W = 64;
  localparam int LAST_BEAT = BEATS_PER_FLIT - 1;
  localparam int HELD_LOW = BEAT_W - HEADER_W;  // body bits sent in beat 0
  localparam int TAIL_W = BEAT_W - CRC_W;  // body bits sent in beat 3
  localparam logic [63:0] LFSR_POLY = 64'h1B;
  localparam logic [63:0] LFSR_SEED = 64'hC3A5_0F96_5A3C_E187;

  typedef logic [SEQ_W-1:0] ptr_t;

  typedef enum logic [1:0] {
    BK_IDLE   = 2'd0,
    BK_NEW    = 2'd1,
    BK_REPLAY = 2'd2
  } build_kind_e;

  // Pointers and replay timer
  ptr_t ack_r;
  ptr_t ack_nxt;
  ptr_t tx_r;
  ptr_t tx_nxt;
  ptr_t tail_r;
  ptr_t tail_nxt;
  logic [15:0] timer_r;
  logic [15:0] timer_nxt;
  logic ignored_used_r;
  logic ignored_used_nxt;
  logic link_active_r;
  logic alive_r;
  logic active;
  logic fail_r;
  fail_reason_e reason_r;
  port_events_t events_r;

  // Build stage
  logic [1:0] build_index_r;
  build_kind_e build_kind_r;
  ptr_t build_seq_r;
  logic build_emit_r;
  logic [FLIT_BODY_W-1:HELD_LOW] body_r;
  logic [63:0] lfsr_r;

  // Pipeline stages
  logic b_valid_r;
  build_kind_e b_kind_r;
  logic [1:0] b_index_r;
  ptr_t b_seq_r;
  logic [BEAT_W-1:0] b_data_r;
  logic c_valid_r;
  build_kind_e c_kind_r;
  logic [1:0] c_index_r;
  ptr_t c_seq_r;
  logic [BEAT_W-1:0] c_data_r;
  logic d_valid_r;
  build_kind_e d_kind_r;
  logic [1:0] d_index_r;
  ptr_t d_seq_r;
  logic [BEAT_W-1:0] d_data_r;
  logic out_valid_r;
  build_kind_e out_kind_r;
  logic [1:0] out_index_r;
  ptr_t out_seq_r;
  logic [BEAT_W-1:0] out_data_r;
  logic [HEADER_W-1:0] hdr_r;
  logic c_ded_r;
  logic d_ded_r;
  logic flit_ded_r;

  // Stop after a replayed flit that read an uncorrectable word
  logic replay_bad_r;
  logic out_bad_r;
  logic bad_sent_r;
  logic bad_done;

  logic advance;
  logic take;
  logic flush;
  logic start;
  logic ready;
  logic replay_go;
  logic new_go;
  logic window_open;
  build_kind_e build_kind;
  ptr_t build_seq;
  logic build_emit;
  logic [BEAT_W-1:0] build_data;
  logic [BEAT_W-1:0] new_data;
  logic [BEAT_W-1:0] idle_data;

  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [CHECK_W-1:0] ram_check;
  logic [WORD_W-1:0] ram_rdata;
  logic [BEAT_W-1:0] replay_data;
  logic replay_sec;
  logic replay_ded;

  logic crc_last;
  logic [CRC_W-1:0] crc_value;
  logic [HEADER_W-1:0] d_header;
  logic [HEADER_W-1:0] out_header;

  logic ack_accept;
  logic ack_moves;
  ptr_t ack_offset;
  ptr_t ack_next;
  logic ignored_rewind;
  logic error_rewind;
  logic rewind;
  logic timeout;
  logic resume_bad;

  // Nothing is offered in the cycle reset rises
  assign active = i_link_active && alive_r;

  // Pipeline moves together, and fills while the lane takes nothing. Nothing is offered
  // once the flit with the broken CRC2 has been taken.
  assign o_tx_beat_valid = active && out_valid_r && !bad_sent_r;
  assign take = o_tx_beat_valid && i_tx_beat_ready;
  assign advance = !out_valid_r || take;
  assign flush = link_active_r && !active;

  // Choose the next flit at beat 0
  assign start = build_index_r == '0;
  assign window_open = ptr_t'(tail_r - ack_r) < ptr_t'(REPLAY_FLITS);

  // Pointers are loaded afresh on a fresh link or a resume, so no flit starts then
  assign ready = active && !fail_r && !replay_bad_r && !i_link_fresh && !i_resume_valid;
  assign replay_go = ready && tx_r != tail_r;
  assign new_go = ready && !replay_go && window_open && i_flit_valid;
  assign o_flit_ready = advance && start && ready && !replay_go && window_open;

  always_comb begin
    if (start) begin
      build_kind = replay_go ? BK_REPLAY : new_go ? BK_NEW : BK_IDLE;
      build_seq  = replay_go ? tx_r : tail_r;
      build_emit = 1'b1;
    end else begin
      build_kind = build_kind_r;
      build_seq  = build_seq_r;
      build_emit = build_emit_r;
    end
  end

  // Spread the LFSR over the beat, header and CRC fields left clear
  always_comb begin
    for (int lane = 0; lane < NUM_LOGICAL_LANES; lane++) begin
      idle_data[lane*LANE_W+:LANE_W] = (lfsr_r << (8 * lane)) | (lfsr_r >> (64 - 8 * lane));
    end
    if (build_index_r == '0) idle_data[HEADER_W-1:0] = '0;
    if (build_index_r == 2'(LAST_BEAT)) idle_data[BEAT_W-1-:CRC_W] = '0;
  end

  // Beat of a new flit, beat 0 straight from jpm_msg. The check bits are built from this
  // beat alone, so the RAM write path does not wait for the choice of flit.
  always_comb begin
    case (build_index_r)
      2'd0: new_data = {i_flit[HELD_LOW-1:0], {HEADER_W{1'b0}}};
      2'd1: new_data = body_r[HELD_LOW+:BEAT_W];
      2'd2: new_data = body_r[HELD_LOW+BEAT_W+:BEAT_W];
      default: new_data = {{CRC_W{1'b0}}, body_r[HELD_LOW+2*BEAT_W+:TAIL_W]};
    endcase
  end

  assign build_data = build_kind == BK_NEW ? new_data : idle_data;

  // Write new beats through, read replayed ones
  assign ram_en = advance && (build_kind == BK_NEW || build_kind == BK_REPLAY);
  assign ram_we = build_kind == BK_NEW;
  assign ram_addr = {build_seq[SLOT_W-1:0], build_index_r};

  jpm_secded_enc #(
      .DATA_W(BEAT_W)
  ) u_enc (
      .i_data (new_data),
      .o_check(ram_check)
  );

  jpm_ram_1rw #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_replay_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata({ram_check, new_data}),
      .o_rdata(ram_rdata)
  );

  jpm_secded_dec #(
      .DATA_W(BEAT_W)
  ) u_dec (
      .i_data (ram_rdata[BEAT_W-1:0]),
      .i_check(ram_rdata[WORD_W-1:BEAT_W]),
      .o_data (replay_data),
      .o_sec  (replay_sec),
      .o_ded  (replay_ded)
  );

  // Build stage state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_index_r <= '0;
      build_kind_r  <= BK_IDLE;
      build_seq_r   <= '0;
      build_emit_r  <= 1'b0;
      lfsr_r        <= LFSR_SEED;
    end else begin
      if (advance) begin
        build_index_r <= build_index_r + 2'd1;
        build_kind_r  <= build_kind;
        build_seq_r   <= build_seq;
        build_emit_r  <= build_emit;
        lfsr_r        <= {lfsr_r[62:0], 1'b0} ^ ({64{lfsr_r[63]}} & LFSR_POLY);
      end
      if (flush) build_emit_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && start && new_go) body_r <= i_flit[FLIT_BODY_W-1:HELD_LOW];
  end

  // Stage valids and meta
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r   <= 1'b0;
      c_valid_r   <= 1'b0;
      d_valid_r   <= 1'b0;
      out_valid_r <= 1'b0;
      b_kind_r    <= BK_IDLE;
      c_kind_r    <= BK_IDLE;
      d_kind_r    <= BK_IDLE;
      out_kind_r  <= BK_IDLE;
      b_index_r   <= '0;
      c_index_r   <= '0;
      d_index_r   <= '0;
      out_index_r <= '0;
      b_seq_r     <= '0;
      c_seq_r     <= '0;
      d_seq_r     <= '0;
      out_seq_r   <= '0;
    end else if (flush) begin
      b_valid_r   <= 1'b0;
      c_valid_r   <= 1'b0;
      d_valid_r   <= 1'b0;
      out_valid_r <= 1'b0;
    end else if (advance) begin
      b_valid_r   <= build_emit;
      c_valid_r   <= b_valid_r;
      d_valid_r   <= c_valid_r;
      out_valid_r <= d_valid_r;
      b_kind_r    <= build_kind;
      c_kind_r    <= b_kind_r;
      d_kind_r    <= c_kind_r;
      out_kind_r  <= d_kind_r;
      b_index_r   <= build_index_r;
      c_index_r   <= b_index_r;
      d_index_r   <= c_index_r;
      out_index_r <= d_index_r;
      b_seq_r     <= build_seq;
      c_seq_r     <= b_seq_r;
      d_seq_r     <= c_seq_r;
      out_seq_r   <= d_seq_r;
    end
  end

  // Stage data, a replayed beat is corrected on its way into stage C
  always_ff @(posedge i_clk) begin
    if (advance) begin
      b_data_r <= build_data;
      c_data_r <= b_kind_r == BK_REPLAY ? replay_data : b_data_r;
      d_data_r <= c_data_r;
    end
  end

  // Track an uncorrectable replay word to the end of its flit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_ded_r    <= 1'b0;
      d_ded_r    <= 1'b0;
      flit_ded_r <= 1'b0;
    end else if (advance) begin
      c_ded_r    <= b_valid_r && b_kind_r == BK_REPLAY && replay_ded;
      d_ded_r    <= c_ded_r;
      flit_ded_r <= (d_index_r != '0 && flit_ded_r) || d_ded_r;
    end
  end

  // Mark the last beat of that flit and hold the stream once the lane has it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_bad_r <= 1'b0;
      out_bad_r    <= 1'b0;
      bad_sent_r   <= 1'b0;
    end else begin
      if (c_ded_r) begin
        replay_bad_r <= 1'b1;
      end
      if (flush) begin
        out_bad_r <= 1'b0;
      end else if (advance) begin
        out_bad_r <= d_valid_r && d_index_r == 2'(LAST_BEAT) && (flit_ded_r || d_ded_r);
      end
      if (take && out_bad_r) begin
        bad_sent_r <= 1'b1;
      end
    end
  end

  // Fail-stop once the lane asks for the next beat, so that an x4 lane has sent both halves
  // of the last beat before the lanes are turned off. A link that drops first stops at once.
  assign bad_done = replay_bad_r && (!active || (bad_sent_r && i_tx_beat_ready));

  jpm_crc64 u_crc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (advance && c_valid_r),
      .i_index (c_index_r),
      .i_beat  (c_data_r),
      .i_header(hdr_r),
      .o_last  (crc_last),
      .o_crc   (crc_value)
  );

  // Header from the live acks and credits
  localparam int LIVE_W = 38;

  logic [LIVE_W-1:0] live_fields;

  assign live_fields = {
      4'h0, i_credit_c, i_credit_b, i_credit_a, i_ack_send_status, i_ack_send_seq
  };

  function automatic logic [47:0] header_fields(input build_kind_e kind, input ptr_t seq,
                                                input ptr_t next_new,
                                                input logic [LIVE_W-1:0] live);
    flit_type_e ftype;
    ftype = kind == BK_IDLE ? FT_IDLE : FT_DATA;
    return {live, seq_t'(kind == BK_IDLE ? next_new : seq), ftype};
  endfunction

  logic [47:0] d_fields;
  logic [47:0] out_fields;
  logic [15:0] d_crc1;
  logic [15:0] out_crc1;

  assign d_fields   = header_fields(d_kind_r, d_seq_r, tail_r, live_fields);
  assign out_fields = header_fields(out_kind_r, out_seq_r, tail_r, live_fields);

  jpm_crc16 u_crc1_load (
      .i_data(d_fields),
      .o_crc (d_crc1)
  );

  jpm_crc16 u_crc1_hold (
      .i_data(out_fields),
      .o_crc (out_crc1)
  );

  assign d_header   = {d_crc1, d_fields};
  assign out_header = {out_crc1, out_fields};

  // Output beat, with the header refreshed while beat 0 waits
  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_data_r <= d_data_r;
      if (d_index_r == '0) begin
        out_data_r[HEADER_W-1:0] <= d_header;
        hdr_r <= d_header;
      end
      // Send a flit that read an uncorrectable word with a broken CRC2, so the partner
      // drops it while the port fail-stops
      if (d_index_r == 2'(LAST_BEAT)) begin
        out_data_r[BEAT_W-1-:CRC_W] <= crc_value ^ {CRC_W{flit_ded_r || d_ded_r}};
      end
    end else if (out_index_r == '0) begin
      out_data_r[HEADER_W-1:0] <= out_header;
      hdr_r <= out_header;
    end
  end

  assign o_tx_beat = out_data_r;
  assign o_tx_beat_sof = out_index_r == '0;
  assign o_ack_sent = take && out_index_r == '0 && hdr_r[19:18] == ACK_ERROR;

  // Ack window runs from A - 1 to tail - 1
  assign ack_offset = ptr_t'(i_ack_seq) - ptr_t'(ack_r - 1'b1);
  assign ack_accept = i_ack_valid && ack_offset <= ptr_t'(tail_r - ack_r);
  assign ack_moves = ack_accept && ack_offset != '0;
  assign ack_next = ptr_t'(i_ack_seq) + 1'b1;
  assign timeout = i_cfg.replay_timeout != '0 && timer_r >= i_cfg.replay_timeout
      && tail_r != ack_r && active;

  // Rewind on the first IGNORED at each position of A, unless an ERROR already did. The
  // partner sends IGNORED on every header while it discards, so this recovers a lost ERROR
  // within a round trip without replaying twice after an ERROR that arrived.
  assign error_rewind = ack_accept && i_ack_status == ACK_ERROR;
  assign ignored_rewind = ack_accept && i_ack_status == ACK_IGNORED
      && (ack_moves || !ignored_used_r);
  assign ignored_used_nxt = ignored_rewind || error_rewind || (ignored_used_r && !ack_moves);
  assign rewind = error_rewind || ignored_rewind || timeout;
  assign resume_bad = ptr_t'(ptr_t'(i_resume_seq) - ack_r) > ptr_t'(tail_r - ack_r);

  always_comb begin
    ack_nxt  = ack_r;
    tx_nxt   = tx_r;
    tail_nxt = tail_r;
    if (advance && start && replay_go) tx_nxt = tx_r + 1'b1;
    if (advance && start && new_go) begin
      tx_nxt   = tx_r + 1'b1;
      tail_nxt = tail_r + 1'b1;
    end
    if (ack_accept) begin
      ack_nxt = ack_next;
      if (ptr_t'(tx_nxt - ack_r) < ptr_t'(ack_offset)) tx_nxt = ack_next;
    end
    if (rewind) tx_nxt = ack_nxt;
  end

  // Count cycles that A stands still with flits outstanding
  always_comb begin
    if (rewind || tail_r == ack_r || ack_moves) begin
      timer_nxt = '0;
    end else if (active && timer_r != '1) begin
      timer_nxt = timer_r + 1'b1;
    end else begin
      timer_nxt = timer_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_fresh) begin
      ack_r          <= '0;
      tx_r           <= '0;
      tail_r         <= '0;
      timer_r        <= '0;
      ignored_used_r <= 1'b0;
    end else if (i_resume_valid && !resume_bad) begin
      ack_r          <= ptr_t'(i_resume_seq);
      tx_r           <= ptr_t'(i_resume_seq);
      timer_r        <= '0;
      ignored_used_r <= 1'b0;
    end else begin
      ack_r          <= ack_nxt;
      tx_r           <= tx_nxt;
      tail_r         <= tail_nxt;
      timer_r        <= timer_nxt;
      ignored_used_r <= ignored_used_nxt;
    end
  end

  // Fail-stop and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_active_r <= 1'b0;
      alive_r       <= 1'b0;
      fail_r        <= 1'b0;
      reason_r      <= FS_NONE;
      events_r      <= '0;
    end else begin
      link_active_r <= active;
      alive_r       <= 1'b1;
      if (!fail_r && bad_done) begin
        fail_r   <= 1'b1;
        reason_r <= FS_REPLAY_ECC;
      end else if (!fail_r && i_resume_valid && resume_bad) begin
        fail_r   <= 1'b1;
        reason_r <= FS_SEQUENCE;
      end
      events_r          <= '0;
      events_r.replay   <= rewind;
      events_r.sram_sec <= advance && b_valid_r && b_kind_r == BK_REPLAY && replay_sec;
    end
  end

  assign o_fail        = fail_r;
  assign o_fail_reason = reason_r;
  assign o_events      = events_r;

  // Assertions
  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ptr_t'(tx_r - ack_r) <= ptr_t'(tail_r - ack_r));
  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ptr_t'(tail_r - ack_r) <= ptr_t'(REPLAY_FLITS));
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ram_en && ram_we) || ptr_t'(build_seq - ack_r) < ptr_t'(REPLAY_FLITS)
      || ptr_t'(build_seq - ack_r - ptr_t'(REPLAY_FLITS)) >= ptr_t'(tail_r - ack_r));
  a_replay_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ram_en && !ram_we && start) || ptr_t'(build_seq - ack_r) < ptr_t'(tail_r - ack_r));
  a_new_at_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_flit_ready && i_flit_valid) || (start && new_go && build_seq == tail_r));
  a_no_start_on_reload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(start && advance && (i_link_fresh || i_resume_valid)) || build_kind == BK_IDLE);
  a_replay_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ram_en && !ram_we) || build_kind == BK_REPLAY);
  a_crc_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(advance && d_valid_r && d_index_r == 2'(LAST_BEAT)) || crc_last);
  a_fail_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_r == (reason_r != FS_NONE));
  a_bad_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !out_bad_r || (out_valid_r && out_index_r == 2'(LAST_BEAT) && replay_bad_r));
  a_no_flit_after_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(replay_bad_r && advance && start) || build_kind == BK_IDLE);

`ifndef SYNTHESIS
  a_stream_unbroken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active && out_valid_r |=> out_valid_r || !active);
  a_fail_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fail |=> o_fail && $stable(
      o_fail_reason
  ));
  a_ecc_fail_after_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      fail_r
  ) && reason_r == FS_REPLAY_ECC |-> $past(
      bad_sent_r || !active
  ));
  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |=> !take || out_index_r == $past(
      out_index_r
  ) + 2'd1);
`endif

endmodule
