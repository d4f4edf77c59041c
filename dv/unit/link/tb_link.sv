// Flit layer testbench

module tb_link;
  import jpm_pkg::*;

  localparam int LATENCY = 40;
  localparam int WINDOW = 64;
  // Three flights of the cable plus flit handling at both ends, far inside the replay timeout
  localparam int RECOVERY_LIMIT = 3 * LATENCY + 24;
  localparam int BODY_WORDS = FLIT_BODY_W / 32;
  localparam logic [15:0] REF_POLY16 = 16'h1021;
  localparam logic [63:0] REF_POLY64 = 64'h42F0_E1EB_A9EA_3693;

  typedef logic [FLIT_W-1:0] flit_bits_t;

  typedef struct packed {
    logic              valid;
    logic              sof;
    logic [BEAT_W-1:0] beat;
  } wire_beat_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Device under test
  cfg_t cfg;
  logic link_active;
  logic link_fresh;
  logic resume_valid;
  seq_t resume_seq;
  logic src_valid;
  flit_body_t src_flit;
  logic src_ready;
  cred_t dut_credit_a;
  cred_t dut_credit_b;
  cred_t dut_credit_c;
  logic ack_valid;
  seq_t ack_seq;
  logic [1:0] ack_status;
  seq_t ack_send_seq;
  logic [1:0] ack_send_status;
  logic ack_sent;
  logic [BEAT_W-1:0] tx_beat;
  logic tx_valid;
  logic tx_sof;
  logic tx_ready;
  logic [BEAT_W-1:0] rx_beat;
  logic rx_valid;
  logic rx_sof;
  logic rel_valid;
  flit_body_t rel_flit;
  logic hdr_valid;
  cred_t hdr_credit_a;
  cred_t hdr_credit_b;
  cred_t hdr_credit_c;
  seq_t next_seq;
  logic flit_error;
  logic crc1_run;
  logic frx_fail;
  logic [3:0] frx_reason;
  port_events_t frx_events;
  logic ftx_fail;
  logic [3:0] ftx_reason;
  port_events_t ftx_events;

  jpm_frx u_frx (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_link_active    (link_active),
      .i_link_fresh     (link_fresh),
      .i_rx_beat        (rx_beat),
      .i_rx_beat_valid  (rx_valid),
      .i_rx_beat_sof    (rx_sof),
      .o_flit_valid     (rel_valid),
      .o_flit           (rel_flit),
      .o_hdr_valid      (hdr_valid),
      .o_hdr_credit_a   (hdr_credit_a),
      .o_hdr_credit_b   (hdr_credit_b),
      .o_hdr_credit_c   (hdr_credit_c),
      .o_ack_valid      (ack_valid),
      .o_ack_seq        (ack_seq),
      .o_ack_status     (ack_status),
      .o_ack_send_seq   (ack_send_seq),
      .o_ack_send_status(ack_send_status),
      .i_ack_sent       (ack_sent),
      .o_next_seq       (next_seq),
      .o_flit_error     (flit_error),
      .o_crc1_run       (crc1_run),
      .o_fail           (frx_fail),
      .o_fail_reason    (frx_reason),
      .o_events         (frx_events)
  );

  jpm_ftx u_ftx (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_cfg            (cfg),
      .i_link_active    (link_active),
      .i_link_fresh     (link_fresh),
      .i_resume_valid   (resume_valid),
      .i_resume_seq     (resume_seq),
      .i_flit_valid     (src_valid),
      .i_flit           (src_flit),
      .o_flit_ready     (src_ready),
      .i_credit_a       (dut_credit_a),
      .i_credit_b       (dut_credit_b),
      .i_credit_c       (dut_credit_c),
      .i_ack_valid      (ack_valid),
      .i_ack_seq        (ack_seq),
      .i_ack_status     (ack_status),
      .i_ack_send_seq   (ack_send_seq),
      .i_ack_send_status(ack_send_status),
      .o_ack_sent       (ack_sent),
      .o_tx_beat        (tx_beat),
      .o_tx_beat_valid  (tx_valid),
      .o_tx_beat_sof    (tx_sof),
      .i_tx_beat_ready  (tx_ready),
      .o_fail           (ftx_fail),
      .o_fail_reason    (ftx_reason),
      .o_events         (ftx_events)
  );

  // Test settings
  string test_name;
  int num_msgs;
  int x4;
  int watchdog;
  int fwd_burst_ppm;  // per beat, chip to partner
  int rev_burst_ppm;  // per beat, partner to chip
  int rev_credit_kill_pct;  // partner headers that carry a new credit count
  int fwd_credit_kill_pct;
  int rev_wrap_kill_pct;  // partner headers whose ack is near the wrap
  int fwd_wrap_kill_pct;
  int kill_partner_error;  // lose the next partner header with ERROR, once
  int partner_timeout;
  int idle_kill_pct;  // partner IDLE flits with a broken payload
  int partner_pause;  // cycles the partner sends no new DATA at the start
  int expect_frx_fail;
  int expect_ftx_fail;
  int inject_malformed;
  int inject_seq_jump;
  int ram_flip_seq;
  int ram_flip_bits;
  longint blackout_start;  // every partner header lost in this span
  longint blackout_end;
  int window_stalls;

  // Chip flits to break, by sequence number and transmission count
  int target_seq[$];
  int target_nth[$];
  int target_hdr[$];  // 1 breaks CRC1, 0 breaks CRC2
  int sent_count[256];

  // Scoreboards
  flit_body_t expect_at_partner[$];
  flit_body_t expect_at_chip[$];
  int delivered_at_partner;
  int delivered_at_chip;
  int sent_by_chip;
  int sent_by_partner;
  int errors;
  longint cycle;

  // Partner transmitter
  seq_t p_ack;
  seq_t p_tx;
  seq_t p_tail;
  logic p_ignored_used;
  flit_body_t p_buffer[256];
  int p_timer;
  int p_beat;
  flit_bits_t p_flit;
  cred_t p_credit_a;
  cred_t p_credit_b;
  cred_t p_credit_c;
  cred_t p_last_sent_a;
  cred_t p_last_sent_b;
  cred_t p_last_sent_c;
  logic p_kill_this;
  int p_phase;

  // Partner receiver
  seq_t p_expect;
  logic p_discard;
  logic p_pending;
  flit_bits_t p_rx_flit;
  int p_rx_beat;
  cred_t seen_by_partner_a;
  cred_t seen_by_partner_b;
  cred_t seen_by_partner_c;
  cred_t seen_by_chip_a;
  cred_t seen_by_chip_b;
  cred_t seen_by_chip_c;
  int chip_errors_seen;

  // Channels
  wire_beat_t fwd_line[LATENCY];
  wire_beat_t rev_line[LATENCY];
  int line_pos;
  logic fwd_kill_flit;
  logic fwd_kill_header;

  // Measurements
  longint first_accept;
  longint last_accept;
  int accepts;
  longint rx_head_time[$];
  int verdict_max;
  seq_t wire_next;
  logic replay_seen;
  longint replay_first;
  longint replay_last;
  int replay_flits;
  longint kill_time;
  longint recovered_time;
  int kill_abs;
  logic finding7_seen;
  int ftx_replays;
  int ftx_timeouts;
  int errors_to_chip;
  int sram_sec_seen;
  int idle_errors_seen;
  int chip_error_acks;
  logic stream_started;
  int naks_reported;
  int crc1_runs_seen;
  int flit_errors_seen;
  logic retraining;
  int resume_offset;

  // Replayed flit that reads the double-bit word
  logic chip_flit_bad;
  int chip_flit_beat;
  logic bad_flit_sent;
  int bad_flits_at_partner;

  // Count link stops that follow the last beat of a flit, and flits released while stopped
  int cuts;
  int cut_after_last = 0;
  int released_while_down = 0;
  logic link_active_q = 1'b0;
  always @(posedge clk) begin
    if (link_active_q && !link_active && u_frx.check_r) cut_after_last++;
    if (!link_active && rel_valid) released_while_down++;
    link_active_q <= link_active;
  end
  logic credits_frozen;

  // Reference CRCs, bit 0 first
  function automatic logic [15:0] ref_crc16(input logic [47:0] data);
    logic [15:0] state = 16'hFFFF;
    for (int k = 0; k < 48; k++) begin
      if (data[k] ^ state[15]) state = {state[14:0], 1'b0} ^ REF_POLY16;
      else state = {state[14:0], 1'b0};
    end
    return state;
  endfunction

  function automatic logic [63:0] ref_crc64(input flit_bits_t flit);
    logic [63:0] state = '1;
    for (int k = 0; k < FLIT_W - 64; k++) begin
      if (flit[k] ^ state[63]) state = {state[62:0], 1'b0} ^ REF_POLY64;
      else state = {state[62:0], 1'b0};
    end
    return state;
  endfunction

  function automatic flit_body_t random_body();
    flit_body_t body;
    for (int w = 0; w < BODY_WORDS; w++) body[w*32+:32] = $urandom;
    return body;
  endfunction

  function automatic flit_bits_t make_flit(input logic [1:0] ftype, input seq_t seq,
                                           input seq_t ack, input logic [1:0] status,
                                           input cred_t credit_a, input cred_t credit_b,
                                           input cred_t credit_c, input flit_body_t body);
    flit_bits_t flit;
    flit = '0;
    flit[1:0] = ftype;
    flit[9:2] = seq;
    flit[17:10] = ack;
    flit[19:18] = status;
    flit[27:20] = credit_a;
    flit[35:28] = credit_b;
    flit[43:36] = credit_c;
    flit[63:48] = ref_crc16(flit[47:0]);
    flit[FLIT_W-65:64] = body;
    flit[FLIT_W-1:FLIT_W-64] = ref_crc64(flit);
    return flit;
  endfunction

  function automatic logic [BEAT_W-1:0] burst(input logic [BEAT_W-1:0] beat);
    int length;
    int position;
    length   = 1 + $urandom_range(15);
    position = $urandom_range(BEAT_W - length);
    for (int k = 0; k < length; k++) begin
      if (k == 0 || k == length - 1 || $urandom_range(1) == 1) beat[position+k] = !beat[position+k];
    end
    return beat;
  endfunction

  function automatic bit chance_ppm(input int ppm);
    return ppm > 0 && $urandom_range(999_999) < ppm;
  endfunction

  function automatic bit chance_pct(input int pct);
    return pct > 0 && $urandom_range(99) < pct;
  endfunction

  function automatic bit near_wrap(input seq_t seq);
    return seq >= 8'd248 || seq <= 8'd4;
  endfunction

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // Partner: take an ack from a chip header
  task automatic partner_ack(input seq_t ack, input logic [1:0] status);
    seq_t offset;
    offset = ack - seq_t'(p_ack - 8'd1);
    if (offset <= seq_t'(p_tail - p_ack)) begin
      if (offset != 0) begin
        p_timer = 0;
        p_ignored_used = 1'b0;
      end
      p_ack = ack + 8'd1;
      if (status == ACK_ERROR || seq_t'(p_tx - (p_ack - offset)) < offset) p_tx = p_ack;
      if (status == ACK_IGNORED && !p_ignored_used) begin
        p_tx = p_ack;
        p_ignored_used = 1'b1;
      end
      if (status == ACK_ERROR) chip_error_acks++;
    end else begin
      fail($sformatf("chip ack %0d outside the partner window %0d to %0d", ack, p_ack - 8'd1,
                     p_tail - 8'd1));
    end
  endtask

  task automatic partner_error();
    if (!p_discard) begin
      p_pending = 1'b1;
      p_discard = 1'b1;
    end
  endtask

  task automatic check_credit(input string name, input cred_t value, inout cred_t seen,
                              input cred_t limit);
    if (cred_t'(value - seen) > cred_t'(limit - seen)) begin
      fail($sformatf("%s credit %0d beyond %0d (last %0d)", name, value, limit, seen));
    end
    seen = value;
  endtask

  // Partner: a whole flit from the chip
  task automatic partner_receive(input flit_bits_t flit);
    logic crc1_good;
    logic crc2_good;
    seq_t seq;
    seq_t distance;
    crc1_good = ref_crc16(flit[47:0]) == flit[63:48];
    crc2_good = ref_crc64(flit) == flit[FLIT_W-1:FLIT_W-64];
    seq = flit[9:2];
    if (!crc1_good) begin
      partner_error();
      return;
    end
    if (flit[1:0] > 2'd1 || flit[19:18] == 2'd3 || flit[47:44] != '0) begin
      fail("chip sent a malformed header");
      return;
    end
    partner_ack(flit[17:10], flit[19:18]);
    check_credit("chip class A", flit[27:20], seen_by_partner_a, dut_credit_a);
    check_credit("chip class B", flit[35:28], seen_by_partner_b, dut_credit_b);
    check_credit("chip class C", flit[43:36], seen_by_partner_c, dut_credit_c);
    if (flit[1:0] == FT_IDLE) return;
    distance = seq - p_expect;
    if (distance == 0 && crc2_good) begin
      if (expect_at_partner.size() == 0) begin
        fail("partner received a flit that was never sent");
      end else if (flit[FLIT_W-65:64] !== expect_at_partner[0]) begin
        fail($sformatf("partner received wrong data for seq %0d", seq));
        for (int k = 0; k < expect_at_partner.size(); k++) begin
          if (flit[FLIT_W-65:64] === expect_at_partner[k]) $display("  it is expected entry %0d", k);
        end
        void'(expect_at_partner.pop_front());
      end else begin
        void'(expect_at_partner.pop_front());
      end
      delivered_at_partner++;
      if (kill_time >= 0 && recovered_time < 0 && delivered_at_partner > kill_abs) begin
        recovered_time = cycle;
      end
      p_expect  = p_expect + 8'd1;
      p_discard = 1'b0;
    end else if (distance == 0) begin
      if (int'(seq) == ram_flip_seq && ram_flip_bits < -1 && sent_count[seq] > 1) bad_flits_at_partner++;
      p_pending = 1'b1;
      p_discard = 1'b1;
    end else if (seq_t'(p_expect - seq) >= 1 && seq_t'(p_expect - seq) <= WINDOW) begin
      if (!crc2_good) partner_error();
    end else if (distance < WINDOW) begin
      partner_error();
    end else begin
      fail($sformatf("chip sent seq %0d outside the window of %0d", seq, p_expect));
    end
  endtask

  // Partner: next beat toward the chip
  task automatic partner_beat(output wire_beat_t out);
    logic [1:0] status;
    flit_body_t body;
    logic is_data;
    seq_t seq;
    if (p_beat == 0) begin
      is_data = 1'b0;
      if (p_tx != p_tail) begin
        seq = p_tx;
        body = p_buffer[p_tx];
        p_tx = p_tx + 8'd1;
        is_data = 1'b1;
      end else if (sent_by_partner < num_msgs && seq_t'(p_tail - p_ack) < WINDOW
                   && cycle > partner_pause) begin
        seq = p_tail;
        body = random_body();
        p_buffer[p_tail] = body;
        expect_at_chip.push_back(body);
        p_tail = p_tail + 8'd1;
        p_tx = p_tail;
        sent_by_partner++;
        is_data = 1'b1;
      end else begin
        seq  = p_tail;
        body = random_body();
      end
      if (inject_seq_jump > 0 && is_data && sent_by_partner == inject_seq_jump) begin
        seq = seq + 8'd100;
        inject_seq_jump = 0;
      end
      status = p_pending ? ACK_ERROR : p_discard ? ACK_IGNORED : ACK_GOOD;
      p_flit = make_flit(is_data ? FT_DATA : FT_IDLE, seq, p_expect - 8'd1, status, p_credit_a,
                         p_credit_b, p_credit_c, body);
      if (inject_malformed > 0 && sent_by_partner == inject_malformed) begin
        p_flit[44+$urandom_range(3)] = 1'b1;
        p_flit[63:48] = ref_crc16(p_flit[47:0]);
        p_flit[FLIT_W-1:FLIT_W-64] = ref_crc64(p_flit);
        inject_malformed = 0;
      end
      p_kill_this = 1'b0;
      if (p_pending && kill_partner_error > 0) begin
        p_kill_this = 1'b1;
        kill_partner_error = 0;
      end
      if ((p_credit_a != p_last_sent_a || p_credit_b != p_last_sent_b ||
           p_credit_c != p_last_sent_c) && chance_pct(rev_credit_kill_pct)) begin
        p_kill_this = 1'b1;
      end
      if (near_wrap(p_expect - 8'd1) && chance_pct(rev_wrap_kill_pct)) p_kill_this = 1'b1;
      if (cycle >= blackout_start && cycle < blackout_end) p_kill_this = 1'b1;
      if (!p_kill_this) begin
        p_last_sent_a = p_credit_a;
        p_last_sent_b = p_credit_b;
        p_last_sent_c = p_credit_c;
      end
      if (!is_data && chance_pct(idle_kill_pct)) p_flit[1000] = !p_flit[1000];
      p_pending = 1'b0;
    end
    out.valid = 1'b1;
    out.sof = p_beat == 0;
    out.beat = p_flit[p_beat*BEAT_W+:BEAT_W];
    if (p_beat == 0 && p_kill_this) out.beat[5] = !out.beat[5];
    if (chance_ppm(rev_burst_ppm)) out.beat = burst(out.beat);
    p_beat = (p_beat + 1) % BEATS_PER_FLIT;
  endtask

  // Chip beat onto the wire, with the planned faults
  task automatic chip_beat(output wire_beat_t out);
    seq_t seq;
    out.valid = tx_valid && tx_ready;
    out.sof = tx_sof;
    out.beat = tx_beat;
    if (!out.valid) return;
    if (!stream_started) stream_started = 1'b1;
    if (bad_flit_sent) fail("chip offered a beat after the flit with the broken CRC2");
    chip_flit_beat = tx_sof ? 0 : chip_flit_beat + 1;
    if (tx_sof) begin
      fwd_kill_flit   = 1'b0;
      fwd_kill_header = 1'b0;
      chip_flit_bad   = 1'b0;
      seq = tx_beat[9:2];
      if (tx_beat[19:18] == ACK_ERROR) chip_errors_seen++;
      if ((tx_beat[27:20] != seen_by_partner_a || tx_beat[35:28] != seen_by_partner_b ||
           tx_beat[43:36] != seen_by_partner_c) && chance_pct(fwd_credit_kill_pct)) begin
        fwd_kill_header = 1'b1;
      end
      if (near_wrap(tx_beat[17:10]) && chance_pct(fwd_wrap_kill_pct)) fwd_kill_header = 1'b1;
      if (tx_beat[1:0] == FT_DATA) begin
        if (seq == wire_next) begin
          sent_count[seq] = 1;
          wire_next = wire_next + 8'd1;
        end else begin
          sent_count[seq]++;
          if (!replay_seen) replay_first = cycle;
          replay_seen = 1'b1;
          replay_last = cycle;
          replay_flits++;
        end
        chip_flit_bad = ram_flip_bits < -1 && int'(seq) == ram_flip_seq && sent_count[seq] > 1;
        for (int k = 0; k < target_seq.size(); k++) begin
          if (target_seq[k] == int'(seq) && target_nth[k] == sent_count[seq]) begin
            if (target_hdr[k] == 1) fwd_kill_header = 1'b1;
            else fwd_kill_flit = 1'b1;
            if (kill_time < 0) begin
              kill_time = cycle;
              kill_abs  = delivered_at_partner + int'(seq_t'(seq - p_expect));
            end
            target_seq.delete(k);
            target_nth.delete(k);
            target_hdr.delete(k);
            break;
          end
        end
        if (ram_flip_seq >= 0 && int'(seq) == ram_flip_seq && sent_count[seq] == 1
            && ram_flip_bits > 0) begin
          fwd_kill_flit = 1'b1;
        end
      end
      if (fwd_kill_header) out.beat[3] = !out.beat[3];
    end else if (fwd_kill_flit) begin
      out.beat[100] = !out.beat[100];
      fwd_kill_flit = 1'b0;
    end
    if (chip_flit_bad && chip_flit_beat == BEATS_PER_FLIT - 1) bad_flit_sent = 1'b1;
    if (chance_ppm(fwd_burst_ppm)) out.beat = burst(out.beat);
  endtask

  // Flip bits in the replay buffer once the flit is written
  task automatic flip_ram();
    int address;
    logic [BEAT_W+secded_check_w(BEAT_W)-1:0] word;
    address = ram_flip_seq % REPLAY_FLITS * BEATS_PER_FLIT + 1;
    word = u_ftx.u_replay_ram.mem_r[address];
    word[77] = !word[77];
    if (ram_flip_bits > 1) word[301] = !word[301];
    u_ftx.u_replay_ram.mem_r[address] = word;
    $display("flipped %0d bit(s) of replay word %0d", ram_flip_bits, address);
  endtask

  // One clock of the testbench
  task automatic tick();
    wire_beat_t fwd_out;
    wire_beat_t rev_out;
    wire_beat_t chip_in;
    wire_beat_t partner_in;
    cycle++;

    // Source of chip flits
    if (src_valid && src_ready) begin
      expect_at_partner.push_back(src_flit);
      sent_by_chip++;
      if (accepts == 0) first_accept = cycle;
      last_accept = cycle;
      accepts++;
      if (sent_by_chip < num_msgs) src_flit <= random_body();
      else src_valid <= 1'b0;
    end

    // Credits counted up at random
    if (!credits_frozen && $urandom_range(9) == 0) dut_credit_a <= dut_credit_a + cred_t'($urandom_range(2));
    if (!credits_frozen && $urandom_range(9) == 0) dut_credit_b <= dut_credit_b + cred_t'($urandom_range(2));
    if (!credits_frozen && $urandom_range(9) == 0) p_credit_a = p_credit_a + cred_t'($urandom_range(2));
    if (!credits_frozen && $urandom_range(9) == 0) p_credit_b = p_credit_b + cred_t'($urandom_range(2));
    if (!credits_frozen && $urandom_range(9) == 0) begin
      dut_credit_c <= dut_credit_c + cred_t'($urandom_range(3));
    end
    if (!credits_frozen && $urandom_range(9) == 0) p_credit_c = p_credit_c + cred_t'($urandom_range(1));

    // Chip receive results
    if (hdr_valid) begin
      check_credit("partner class A", hdr_credit_a, seen_by_chip_a, p_credit_a);
      check_credit("partner class B", hdr_credit_b, seen_by_chip_b, p_credit_b);
      check_credit("partner class C", hdr_credit_c, seen_by_chip_c, p_credit_c);
    end
    if (ack_valid && ack_status == ACK_ERROR) begin
      errors_to_chip++;
      if (u_ftx.ack_r == ack_seq + 8'd1) finding7_seen = 1'b1;
    end
    if (u_ftx.timeout) ftx_timeouts++;
    if (rel_valid) begin
      if (expect_at_chip.size() == 0) begin
        fail("chip released a flit that was never sent");
      end else begin
        if (rel_flit !== expect_at_chip[0]) fail("chip released wrong data");
        void'(expect_at_chip.pop_front());
      end
      if (rx_head_time.size() > 0) begin
        if (int'(cycle - rx_head_time[0]) > verdict_max) verdict_max = int'(cycle - rx_head_time[0]);
        void'(rx_head_time.pop_front());
      end
      delivered_at_chip++;
    end
    if (ftx_events.replay) begin
      ftx_replays++;
      $display("cycle %0d: chip replays from %0d", cycle, u_ftx.tx_r);
    end
    if (ftx_events.sram_sec) sram_sec_seen++;
    if (frx_events.idle_crc_error) idle_errors_seen++;
    if (frx_events.nak_sent) naks_reported++;
    if (crc1_run) crc1_runs_seen++;
    if (flit_error) flit_errors_seen++;

    // Window full, the source waits although the link is up
    if (seq_t'(u_ftx.tail_r - u_ftx.ack_r) == WINDOW) window_stalls++;
    if (seq_t'(u_ftx.tail_r - u_ftx.ack_r) > WINDOW) fail("more than 64 flits unacknowledged");

    // Unbroken transmit stream
    if (stream_started && link_active && !tx_valid && !bad_flit_sent) fail("transmit stream has a bubble");

    // Channels
    chip_beat(fwd_out);
    partner_in = fwd_line[line_pos];
    if (retraining) rev_out = '0;
    else if (x4 == 0 || p_phase == 0) partner_beat(rev_out);
    else rev_out = '0;
    p_phase = x4 == 0 ? 0 : 1 - p_phase;
    chip_in = rev_line[line_pos];
    rev_line[line_pos] = rev_out;
    fwd_line[line_pos] = fwd_out;
    line_pos = (line_pos + 1) % LATENCY;

    rx_valid <= chip_in.valid;
    rx_sof   <= chip_in.sof;
    rx_beat  <= chip_in.beat;
    if (chip_in.valid && chip_in.sof && chip_in.beat[1:0] == FT_DATA
        && ref_crc16(chip_in.beat[47:0]) == chip_in.beat[63:48]) begin
      rx_head_time.push_back(cycle + 1);
    end

    // Partner receive
    if (partner_in.valid) begin
      if (partner_in.sof) p_rx_beat = 0;
      if (p_rx_beat < BEATS_PER_FLIT) begin
        p_rx_flit[p_rx_beat*BEAT_W+:BEAT_W] = partner_in.beat;
        p_rx_beat++;
        if (p_rx_beat == BEATS_PER_FLIT) partner_receive(p_rx_flit);
      end
    end

    // Partner replay timeout
    if (p_ack != p_tail) begin
      p_timer++;
      if (p_timer >= partner_timeout) begin
        p_tx = p_ack;
        p_timer = 0;
      end
    end else begin
      p_timer = 0;
    end

    // Lane takes a beat every cycle at x8 and every other at x4
    tx_ready <= x4 == 0 ? 1'b1 : !tx_ready;
  endtask

  // Partner, channels and scoreboards back to their start
  task automatic clear_state();
    expect_at_partner.delete();
    expect_at_chip.delete();
    rx_head_time.delete();
    rst_n = 1'b0;
    link_active = 1'b0;
    link_fresh = 1'b0;
    resume_valid = 1'b0;
    resume_seq = '0;
    src_valid = 1'b0;
    src_flit = random_body();
    dut_credit_a = '0;
    dut_credit_b = '0;
    dut_credit_c = '0;
    tx_ready = 1'b1;
    rx_beat = '0;
    rx_valid = 1'b0;
    rx_sof = 1'b0;
    p_ack = '0;
    p_tx = '0;
    p_tail = '0;
    p_ignored_used = 1'b0;
    p_timer = 0;
    p_beat = 0;
    p_credit_a = '0;
    p_credit_b = '0;
    p_credit_c = '0;
    p_last_sent_a = '0;
    p_last_sent_b = '0;
    p_last_sent_c = '0;
    p_phase = 0;
    p_expect = '0;
    p_discard = 1'b0;
    p_pending = 1'b0;
    p_rx_beat = BEATS_PER_FLIT;
    seen_by_partner_a = '0;
    seen_by_partner_b = '0;
    seen_by_partner_c = '0;
    seen_by_chip_a = '0;
    seen_by_chip_b = '0;
    seen_by_chip_c = '0;
    for (int k = 0; k < 256; k++) sent_count[k] = 0;
    for (int k = 0; k < LATENCY; k++) begin
      fwd_line[k] = '0;
      rev_line[k] = '0;
    end
    line_pos = 0;
    fwd_kill_flit = 1'b0;
    fwd_kill_header = 1'b0;
    accepts = 0;
    verdict_max = 0;
    wire_next = '0;
    replay_seen = 1'b0;
    replay_flits = 0;
    kill_time = -1;
    recovered_time = -1;
    finding7_seen = 1'b0;
    ftx_replays = 0;
    ftx_timeouts = 0;
    errors_to_chip = 0;
    sram_sec_seen = 0;
    idle_errors_seen = 0;
    chip_error_acks = 0;
    chip_errors_seen = 0;
    stream_started = 1'b0;
    retraining = 1'b0;
    naks_reported = 0;
    crc1_runs_seen = 0;
    flit_errors_seen = 0;
    credits_frozen = 1'b0;
    delivered_at_partner = 0;
    delivered_at_chip = 0;
    sent_by_chip = 0;
    sent_by_partner = 0;

  endtask

  // Reset in mid-traffic, then start afresh in the first cycle out of reset
  task automatic mid_reset();
    $display("cycle %0d: reset in mid-traffic", cycle);
    rst_n <= 1'b0;
    link_active <= 1'b0;
    src_valid <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      cycle++;
      if (tx_valid || src_ready || rel_valid) fail("transfer offered in reset");
    end
    clear_state();
    rst_n <= 1'b1;
    link_active <= 1'b1;
    link_fresh <= 1'b1;
    src_valid <= 1'b1;
    @(posedge clk);
    cycle++;
    if (tx_valid || src_ready || rel_valid) fail("transfer offered in the cycle reset rises");
    link_fresh <= 1'b0;
    $display("cycle %0d: out of reset, traffic restarted", cycle);
  endtask

  // Retrain at a partner flit boundary, then resume both sides from the other's E
  task automatic retrain();
    while (p_beat != 0) begin
      @(posedge clk);
      tick();
    end
    $display("cycle %0d: link down for retraining", cycle);
    link_active <= 1'b0;
    retraining = 1'b1;
    repeat (3 * LATENCY) begin
      @(posedge clk);
      tick();
    end
    p_rx_beat = BEATS_PER_FLIT;
    if (seq_t'(next_seq - p_ack) > seq_t'(p_tail - p_ack)) fail("chip next_seq outside the partner window");
    p_ack = next_seq;
    p_tx = next_seq;
    p_timer = 0;
    p_ignored_used = 1'b0;
    retraining = 1'b0;
    link_active <= 1'b1;
    resume_valid <= 1'b1;
    resume_seq <= p_expect + seq_t'(resume_offset);
    stream_started = 1'b0;
    @(posedge clk);
    tick();
    resume_valid <= 1'b0;
    $display("cycle %0d: resumed, chip from %0d, partner from %0d", cycle, p_expect, p_ack);
  endtask

  // Stop the link at any beat, as clearing ENABLE does, then resume both sides
  task automatic cut_link(input int offset);
    repeat (offset) begin
      @(posedge clk);
      tick();
    end
    $display("cycle %0d: link stopped at partner beat %0d", cycle, p_beat);
    link_active <= 1'b0;
    retraining = 1'b1;
    repeat (3 * LATENCY) begin
      @(posedge clk);
      tick();
    end
    p_rx_beat = BEATS_PER_FLIT;
    p_beat = 0;
    if (seq_t'(next_seq - p_ack) > seq_t'(p_tail - p_ack)) fail("chip next_seq outside the partner window");
    p_ack = next_seq;
    p_tx = next_seq;
    p_timer = 0;
    p_ignored_used = 1'b0;
    retraining = 1'b0;
    link_active <= 1'b1;
    resume_valid <= 1'b1;
    resume_seq <= p_expect;
    stream_started = 1'b0;
    @(posedge clk);
    tick();
    resume_valid <= 1'b0;
    $display("cycle %0d: resumed, chip from %0d, partner from %0d", cycle, p_expect, p_ack);
  endtask

  function automatic bit all_done();
    return delivered_at_partner >= num_msgs && delivered_at_chip >= num_msgs
        && u_ftx.ack_r == u_ftx.tail_r && p_ack == p_tail && expect_at_partner.size() == 0
        && expect_at_chip.size() == 0;
  endfunction

  task automatic setup();
    num_msgs = 1500;
    x4 = 0;
    watchdog = 200_000;
    fwd_burst_ppm = 0;
    rev_burst_ppm = 0;
    rev_credit_kill_pct = 0;
    fwd_credit_kill_pct = 0;
    rev_wrap_kill_pct = 0;
    fwd_wrap_kill_pct = 0;
    kill_partner_error = 0;
    partner_timeout = 512;
    idle_kill_pct = 0;
    partner_pause = 0;
    expect_frx_fail = 0;
    expect_ftx_fail = 0;
    inject_malformed = 0;
    inject_seq_jump = 0;
    ram_flip_seq = -1;
    ram_flip_bits = 1;
    chip_flit_bad = 1'b0;
    chip_flit_beat = 0;
    bad_flit_sent = 1'b0;
    bad_flits_at_partner = 0;
    resume_offset = 0;
    blackout_start = 0;
    blackout_end = 0;
    window_stalls = 0;
    cfg = '0;
    cfg.replay_timeout = 16'd512;
    case (test_name)
      "clean": num_msgs = 2500;
      "noisy": begin
        num_msgs = 3000;
        fwd_burst_ppm = 3000;
        rev_burst_ppm = 3000;
      end
      "credit_hdr": begin
        fwd_credit_kill_pct = 20;
        rev_credit_kill_pct = 20;
      end
      "ack_wrap": begin
        num_msgs = 800;
        fwd_wrap_kill_pct = 60;
        rev_wrap_kill_pct = 60;
      end
      "replay_rate": begin
        num_msgs = 400;
        target_seq.push_back(100);
        target_nth.push_back(1);
        target_hdr.push_back(0);
      end
      "replay_second": begin
        num_msgs = 400;
        target_seq.push_back(100);
        target_nth.push_back(1);
        target_hdr.push_back(0);
        target_seq.push_back(106);
        target_nth.push_back(2);
        target_hdr.push_back(0);
      end
      "finding7", "lost_flit": begin
        num_msgs = 300;
        cfg.replay_timeout = '0;
        partner_timeout = 1_000_000;
        target_seq.push_back(50);
        target_nth.push_back(1);
        target_hdr.push_back(test_name == "lost_flit" ? 1 : 0);
      end
      "lost_error", "lost_error_timer": begin
        num_msgs = 300;
        if (test_name == "lost_error") begin
          cfg.replay_timeout = '0;
          partner_timeout = 1_000_000;
        end else begin
          cfg.replay_timeout = 16'd300;
        end
        target_seq.push_back(50);
        target_nth.push_back(1);
        target_hdr.push_back(0);
        kill_partner_error = 1;
      end
      "sram_single": begin
        num_msgs = 300;
        ram_flip_seq = 60;
      end
      "sram_double", "sram_double_x4": begin
        num_msgs = 300;
        ram_flip_seq = 60;
        ram_flip_bits = 2;
        expect_ftx_fail = FS_REPLAY_ECC;
        x4 = test_name == "sram_double_x4";
      end
      "malformed": begin
        num_msgs = 300;
        inject_malformed = 40;
        expect_frx_fail = FS_MALFORMED;
      end
      "seq_window": begin
        num_msgs = 300;
        inject_seq_jump = 40;
        expect_frx_fail = FS_SEQUENCE;
      end
      "window_full": begin
        num_msgs = 600;
        blackout_start = 300;
        blackout_end = 1500;
      end
      "idle_crc": begin
        num_msgs = 300;
        idle_kill_pct = 30;
        partner_pause = 3000;
      end
      "x4": begin
        num_msgs = 1200;
        x4 = 1;
      end
      "resume": begin
        num_msgs = 1500;
        fwd_burst_ppm = 1500;
        rev_burst_ppm = 1500;
        resume_offset = 0;
      end
      "disable_cut": num_msgs = 2500;
      "resume_bad": begin
        num_msgs = 1500;
        resume_offset = 100;
        expect_ftx_fail = FS_SEQUENCE;
      end
      "reset_mid": begin
        num_msgs = 1000;
        fwd_burst_ppm = 1500;
        rev_burst_ppm = 1500;
      end
      "x4_noisy": begin
        num_msgs = 1200;
        x4 = 1;
        fwd_burst_ppm = 1500;
        rev_burst_ppm = 1500;
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    errors = 0;
    cycle = 0;
    cuts = 0;
    setup();
    $display("link test %s: %0d flits each way, x%0d", test_name, num_msgs, x4 ? 4 : 8);

    clear_state();
    rst_n = 1'b0;
    link_active = 1'b0;

    // Reset, then a fresh link
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (8) @(posedge clk);
    link_active <= 1'b1;
    link_fresh  <= 1'b1;
    @(posedge clk);
    link_fresh <= 1'b0;
    src_valid  <= 1'b1;
    $display("link active, traffic started");

    // Run to completion
    while (!all_done() && cycle < watchdog && errors < 10) begin
      @(posedge clk);
      tick();
      if (ram_flip_seq >= 0 && sent_count[ram_flip_seq] == 1 && ram_flip_bits > 0) begin
        flip_ram();
        ram_flip_bits = -ram_flip_bits;
      end
      if (test_name == "reset_mid" && cycle == 2000) mid_reset();
      if ((test_name == "resume" || test_name == "resume_bad") && cycle % 1500 == 0) retrain();
      if (test_name == "disable_cut" && cycle % 700 == 0) begin
        cut_link(cuts % 8);
        cuts++;
      end
      if (cycle % 2000 == 0) begin
        $display("cycle %0d: chip sent %0d, partner got %0d, partner sent %0d, chip got %0d",
                 cycle, sent_by_chip, delivered_at_partner, sent_by_partner, delivered_at_chip);
      end
      if (expect_frx_fail != 0 && frx_fail) break;
      if (expect_ftx_fail != 0 && ftx_fail) break;
    end

    // Let the flit with the broken CRC2 reach the partner, and watch that nothing follows it
    if (expect_ftx_fail == FS_REPLAY_ECC) begin
      if (ftx_fail && !bad_flit_sent) fail("fail-stop before the flit with the broken CRC2 left");
      repeat (2 * LATENCY) begin
        @(posedge clk);
        tick();
      end
      if (!bad_flit_sent) fail("the replayed flit that read the double-bit word never left whole");
      if (bad_flits_at_partner != 1) begin
        fail($sformatf("partner saw %0d flits %0d with CRC2 broken, expected 1", bad_flits_at_partner,
                       ram_flip_seq));
      end else begin
        $display("partner received flit %0d whole with CRC2 broken", ram_flip_seq);
      end
    end
    repeat (4) @(posedge clk);

    // Results
    if (expect_frx_fail != 0) begin
      if (!frx_fail) fail("receive side did not fail-stop");
      else if (int'(frx_reason) != expect_frx_fail) fail($sformatf("fail reason %0d", frx_reason));
      else $display("receive side fail-stopped with reason %0d", frx_reason);
    end else if (expect_ftx_fail != 0) begin
      if (!ftx_fail) fail("transmit side did not fail-stop");
      else if (int'(ftx_reason) != expect_ftx_fail) fail($sformatf("fail reason %0d", ftx_reason));
      else $display("transmit side fail-stopped with reason %0d", ftx_reason);
    end else begin
      if (!all_done()) fail("watchdog: traffic did not complete");
      if (frx_fail || ftx_fail) fail("unexpected fail-stop");
      if (ftx_reason != FS_NONE) begin
        fail($sformatf("transmit fail reason %0d without a fail-stop", ftx_reason));
      end
      credits_frozen = 1'b1;
      repeat (3 * LATENCY) begin
        @(posedge clk);
        tick();
      end
      if (seen_by_chip_a != p_credit_a || seen_by_chip_b != p_credit_b ||
          seen_by_chip_c != p_credit_c) begin
        fail("partner credits lost on the way to the chip");
      end
      if (seen_by_partner_a != dut_credit_a || seen_by_partner_b != dut_credit_b ||
          seen_by_partner_c != dut_credit_c) begin
        fail("chip credits lost on the way to the partner");
      end
      if (naks_reported != chip_errors_seen) begin
        fail($sformatf("%0d ERROR headers sent but %0d reported", chip_errors_seen, naks_reported));
      end
    end
    $display("delivered %0d to the partner and %0d to the chip in %0d cycles",
             delivered_at_partner, delivered_at_chip, cycle);
    $display("chip replays %0d, replay timeouts %0d, chip ERROR headers %0d",
             ftx_replays, ftx_timeouts, chip_errors_seen);
    $display("ERROR acks taken by the partner %0d and by the chip %0d", chip_error_acks,
             errors_to_chip);

    case (test_name)
      "clean": begin
        if (replay_flits != 0 || ftx_replays != 0) fail("replay on a clean link");
        if (flit_errors_seen != 0 || crc1_runs_seen != 0) fail("flit errors on a clean link");
        $display("MEASURE ftx_flit_interval %0.2f cycles target 4", real'(last_accept - first_accept)
                 / real'(accepts - 1));
        $display("MEASURE frx_first_beat_to_release %0d cycles target 6", verdict_max);
        if (real'(last_accept - first_accept) / real'(accepts - 1) > 4.01) fail("flit rate below one in four cycles");
        if (verdict_max > 6) fail("CRC2 verdict later than six cycles");
      end
      "replay_second": begin
        if (errors_to_chip != 2) fail("expected one ERROR for each broken flit");
        if (ftx_timeouts != 0) fail("the replay timeout fired");

        // Allow one more rewind on IGNORED after each ERROR
        if (ftx_replays < 2 || ftx_replays > 4) begin
          fail($sformatf("%0d rewinds for two errors", ftx_replays));
        end
      end
      "replay_rate": begin
        $display("MEASURE ftx_replay_flit_interval %0.2f cycles target 4",
                 real'(replay_last - replay_first) / real'(replay_flits - 1));
        if (replay_flits < 8) fail("replay too short to measure");
        else if (real'(replay_last - replay_first) / real'(replay_flits - 1) > 4.01) begin
          fail("replay rate below one flit in four cycles");
        end
      end
      "finding7", "lost_flit": begin
        $display("MEASURE %s_recovery %0d cycles target %0d", test_name, recovered_time - kill_time,
                 RECOVERY_LIMIT);
        if (test_name == "finding7" && !finding7_seen) fail("ERROR never named the flit before A");
        if (recovered_time < 0 || recovered_time - kill_time > RECOVERY_LIMIT) begin
          fail("recovery took longer than one round trip");
        end
      end
      "lost_error", "lost_error_timer": begin
        $display("MEASURE %s_recovery %0d cycles target %0d", test_name, recovered_time - kill_time,
                 RECOVERY_LIMIT);
        if (kill_partner_error != 0) fail("the partner sent no ERROR to lose");
        if (errors_to_chip != 0) fail("an ERROR reached the chip, so none was lost");
        if (ftx_timeouts != 0) fail("the replay timeout fired");
        if (recovered_time < 0 || recovered_time - kill_time > RECOVERY_LIMIT) begin
          fail("recovery took longer than one round trip");
        end
      end
      "sram_single": begin
        if (sram_sec_seen == 0) fail("no corrected replay word reported");
        else $display("corrected replay words %0d", sram_sec_seen);
      end
      "window_full": begin
        $display("cycles with a full window %0d", window_stalls);
        if (window_stalls < 100) fail("the window never filled");
        if (crc1_runs_seen == 0) fail("lost headers never raised the CRC1 run");
        $display("cycles with the CRC1 run raised %0d", crc1_runs_seen);
      end
      "idle_crc": begin
        if (idle_errors_seen == 0) fail("no IDLE CRC2 error counted");
        if (chip_errors_seen != 0) fail("IDLE CRC2 error answered with ERROR");
        $display("IDLE CRC2 errors counted %0d", idle_errors_seen);
      end
      "disable_cut": begin
        $display("%0d stops, %0d right after a last beat, %0d flits released while stopped", cuts,
                 cut_after_last, released_while_down);
        if (cut_after_last == 0) fail("no stop came right after the last beat of a flit");
        if (released_while_down == 0) fail("no accepted flit was released after the stop");
      end
      "x4": begin
        $display("MEASURE ftx_flit_interval_x4 %0.2f cycles target 8", real'(last_accept - first_accept)
                 / real'(accepts - 1));
        if (real'(last_accept - first_accept) / real'(accepts - 1) > 8.01) fail("x4 flit rate below one in eight cycles");
      end
      default: ;
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
