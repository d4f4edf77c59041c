// Flit receive

module jpm_frx
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_active,
    input logic i_link_fresh,

    // Beats from jpm_lane
    input logic [BEAT_W-1:0] i_rx_beat,
    input logic              i_rx_beat_valid,
    input logic              i_rx_beat_sof,

    // Released DATA flits to jpm_msg
    output logic       o_flit_valid,
    output flit_body_t o_flit,

    // Header fields of every flit whose CRC1 passed
    output logic  o_hdr_valid,
    output cred_t o_hdr_credit_a,
    output cred_t o_hdr_credit_b,
    output cred_t o_hdr_credit_c,

    // Acks received, to jpm_ftx
    output logic       o_ack_valid,
    output seq_t       o_ack_seq,
    output logic [1:0] o_ack_status,

    // Ack to send, to jpm_ftx
    output seq_t       o_ack_send_seq,
    output logic [1:0] o_ack_send_status,
    input  logic       i_ack_sent,

    // Status
    output seq_t               o_next_seq,
    output logic               o_flit_error,
    output logic               o_crc1_run,
    output logic               o_fail,
    output logic         [3:0] o_fail_reason,
    output port_events_t       o_events
);

  localparam int HEADER_W = 64;
  localparam int CRC_W = 64;
  localparam int LAST_BEAT = BEATS_PER_FLIT - 1;
  localparam int HELD_LOW = BEAT_W - HEADER_W;  // body bits in beat 0
  localparam int TAIL_W = BEAT_W - CRC_W;  // body bits in beat 3
  localparam int RUN_LIMIT = 4;
  localparam seq_t DUPLICATE_FROM = seq_t'(2 ** SEQ_W - REPLAY_FLITS);

  // Framing
  logic alive_r;
  logic beat_in;
  logic beat_take;
  logic [1:0] beat_index;
  logic in_flit_r;
  logic [1:0] in_index_r;

  // Header checks on beat 0
  flit_hdr_t header;
  logic [15:0] crc1_calc;
  logic crc1_ok;
  logic malformed;
  logic head_take;
  logic h_crc1_ok_r;
  logic h_malformed_r;
  logic h_data_r;
  seq_t h_seq_r;

  // Body and CRC2
  logic [HELD_LOW-1:0] hold0_r;
  logic [BEAT_W-1:0] hold1_r;
  logic [BEAT_W-1:0] hold2_r;
  flit_body_t flit_r;
  logic [CRC_W-1:0] crc_rx_r;
  logic check_r;
  logic crc_last;
  logic [CRC_W-1:0] crc_calc;

  // Verdict stage
  logic v_valid_r;
  logic v_crc1_ok_r;
  logic v_crc2_ok_r;
  logic v_malformed_r;
  logic v_data_r;
  seq_t v_seq_r;

  // Receive state
  seq_t expect_r;
  logic discard_r;
  logic pending_r;
  logic [2:0] run_r;
  logic fail_r;
  logic [3:0] reason_r;

  seq_t distance;
  logic good_data;
  logic in_order;
  logic duplicate;
  logic gap;
  logic deliver;
  logic error_again;
  logic error_plain;
  logic seq_fail;

  // Frame beats from the start-of-flit mark, never in the cycle reset rises
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alive_r <= 1'b0;
    else alive_r <= 1'b1;
  end

  assign beat_in = i_link_active && alive_r && i_rx_beat_valid;
  assign beat_take = beat_in && (i_rx_beat_sof || in_flit_r);
  assign beat_index = i_rx_beat_sof ? 2'd0 : in_index_r;
  assign head_take = beat_take && beat_index == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_active) begin
      in_flit_r  <= 1'b0;
      in_index_r <= '0;
    end else if (beat_take) begin
      in_flit_r  <= beat_index != 2'(LAST_BEAT);
      in_index_r <= beat_index + 2'd1;
    end
  end

  // Check the header on arrival
  assign header = i_rx_beat[HEADER_W-1:0];

  jpm_crc16 u_crc1 (
      .i_data(i_rx_beat[47:0]),
      .o_crc (crc1_calc)
  );

  assign crc1_ok = crc1_calc == header.crc1;
  assign malformed = header.ftype > FT_DATA || header.ack_status > ACK_IGNORED
      || header.reserved != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h_crc1_ok_r   <= 1'b0;
      h_malformed_r <= 1'b0;
      h_data_r      <= 1'b0;
      h_seq_r       <= '0;
    end else if (head_take) begin
      h_crc1_ok_r   <= crc1_ok;
      h_malformed_r <= malformed;
      h_data_r      <= header.ftype == FT_DATA;
      h_seq_r       <= header.seq;
    end
  end

  // Pass acks and credits on as soon as CRC1 passes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hdr_valid    <= 1'b0;
      o_ack_valid    <= 1'b0;
      o_hdr_credit_a <= '0;
      o_hdr_credit_b <= '0;
      o_hdr_credit_c <= '0;
      o_ack_seq      <= '0;
      o_ack_status   <= ACK_GOOD;
    end else begin
      o_hdr_valid <= head_take && crc1_ok && !malformed;
      o_ack_valid <= head_take && crc1_ok && !malformed;
      if (head_take) begin
        o_hdr_credit_a <= header.credit_a;
        o_hdr_credit_b <= header.credit_b;
        o_hdr_credit_c <= header.credit_c;
        o_ack_seq      <= header.ack_seq;
        o_ack_status   <= header.ack_status;
      end
    end
  end

  // Hold the body until the verdict
  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      case (beat_index)
        2'd0: hold0_r <= i_rx_beat[BEAT_W-1:HEADER_W];
        2'd1: hold1_r <= i_rx_beat;
        2'd2: hold2_r <= i_rx_beat;
        default: begin
          flit_r   <= {i_rx_beat[TAIL_W-1:0], hold2_r, hold1_r, hold0_r};
          crc_rx_r <= i_rx_beat[BEAT_W-1:TAIL_W];
        end
      endcase
    end
  end

  jpm_crc64 u_crc2 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (beat_take),
      .i_index (beat_index),
      .i_beat  (i_rx_beat),
      .i_header('0),
      .o_last  (crc_last),
      .o_crc   (crc_calc)
  );

  // Compare CRC2 the cycle after the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r       <= 1'b0;
      v_valid_r     <= 1'b0;
      v_crc1_ok_r   <= 1'b0;
      v_crc2_ok_r   <= 1'b0;
      v_malformed_r <= 1'b0;
      v_data_r      <= 1'b0;
      v_seq_r       <= '0;
    end else begin
      check_r   <= beat_take && beat_index == 2'(LAST_BEAT);
      v_valid_r <= check_r;
      if (check_r) begin
        v_crc1_ok_r   <= h_crc1_ok_r;
        v_crc2_ok_r   <= crc_calc == crc_rx_r;
        v_malformed_r <= h_malformed_r;
        v_data_r      <= h_data_r;
        v_seq_r       <= h_seq_r;
      end
    end
  end

  // Sort the flit by its distance from E
  assign distance = v_seq_r - expect_r;
  assign good_data = v_crc1_ok_r && !v_malformed_r && v_data_r;
  assign in_order = distance == '0;
  assign duplicate = distance >= DUPLICATE_FROM;
  assign gap = distance != '0 && distance < seq_t'(REPLAY_FLITS);
  assign deliver = v_valid_r && good_data && in_order && v_crc2_ok_r;
  assign error_again = v_valid_r && good_data && in_order && !v_crc2_ok_r;
  assign error_plain = v_valid_r && (!v_crc1_ok_r || (good_data && (gap || (duplicate && !v_crc2_ok_r))));
  assign seq_fail = v_valid_r && good_data && !in_order && !duplicate && !gap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_fresh) begin
      expect_r  <= '0;
      discard_r <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      if (deliver) expect_r <= expect_r + 1'b1;
      if (deliver) begin
        discard_r <= 1'b0;
      end else if (error_again || error_plain) begin
        discard_r <= 1'b1;
      end

      // An ERROR stays requested until a header carries it
      if (error_again || (error_plain && !discard_r)) begin
        pending_r <= 1'b1;
      end else if (i_ack_sent) begin
        pending_r <= 1'b0;
      end
    end
  end

  // Count consecutive CRC1 failures
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_active) begin
      run_r <= '0;
    end else if (v_valid_r) begin
      if (v_crc1_ok_r) begin
        run_r <= '0;
      end else if (run_r != 3'(RUN_LIMIT)) begin
        run_r <= run_r + 1'b1;
      end
    end
  end

  // Release, events and fail-stop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_flit_valid <= 1'b0;
      o_flit_error <= 1'b0;
      o_events     <= '0;
      fail_r       <= 1'b0;
      reason_r     <= FS_NONE;
    end else begin
      o_flit_valid <= deliver;
      o_flit_error <= v_valid_r && (!v_crc1_ok_r || !v_crc2_ok_r);
      o_events <= '0;
      o_events.crc1_error <= v_valid_r && !v_crc1_ok_r;
      o_events.crc2_error <= v_valid_r && good_data && !v_crc2_ok_r;
      o_events.idle_crc_error <= v_valid_r && v_crc1_ok_r && !v_malformed_r && !v_data_r
          && !v_crc2_ok_r;
      o_events.nak_sent <= i_ack_sent && pending_r;
      if (!fail_r && head_take && crc1_ok && malformed) begin
        fail_r   <= 1'b1;
        reason_r <= FS_MALFORMED;
      end else if (!fail_r && seq_fail) begin
        fail_r   <= 1'b1;
        reason_r <= FS_SEQUENCE;
      end
    end
  end

  assign o_flit = flit_r;
  assign o_ack_send_seq = expect_r - 1'b1;
  assign o_ack_send_status = pending_r ? ACK_ERROR : discard_r ? ACK_IGNORED : ACK_GOOD;
  assign o_next_seq = expect_r;
  assign o_crc1_run = run_r == 3'(RUN_LIMIT);
  assign o_fail = fail_r;
  assign o_fail_reason = reason_r;

  // Assertions
  a_crc_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !check_r || crc_last);
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(deliver && error_again) && !(deliver && seq_fail) && !(error_again && seq_fail));

`ifndef SYNTHESIS
  a_release_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flit_valid |=> !o_flit_valid);
  a_fail_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fail |=> o_fail);
`endif

endmodule
