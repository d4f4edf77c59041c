// Host link partner

module jpm_tb_host
  import jpm_tb_pkg::*;
  import jpm_tb_cache_pkg::*;
#(
    parameter int HOST = 0,
    parameter bit CHIP_SIDE = 1'b0
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic [TB_LANES-1:0][TB_LANE_W-1:0] i_dut_tx_data,
    input  logic [TB_LANES-1:0]                  i_dut_tx_valid,
    output logic                                 o_dut_tx_phy_ready,
    output logic [TB_LANES-1:0][TB_LANE_W-1:0] o_dut_rx_data,
    output logic [TB_LANES-1:0]                  o_dut_rx_valid,
    output logic                                 o_dut_rx_phy_ready
);

  // Receive and transmit modes
  localparam int MODE_TRAIN = 0;
  localparam int MODE_FLITS = 1;

  // Malformed flit kinds
  localparam int BAD_OPCODE = 0;
  localparam int BAD_SLOT_RESERVED = 1;
  localparam int BAD_AFTER_EMPTY = 2;
  localparam int BAD_PART_LAST = 3;
  localparam int BAD_FOUR_LINES = 4;
  localparam int BAD_FLIT_TYPE = 5;
  localparam int BAD_ACK_STATUS = 6;
  localparam int BAD_HDR_RESERVED = 7;
  localparam int BAD_EMPTY_BITS = 8;
  localparam int BAD_OPCODE_CPL = 9;
  localparam int BAD_OPCODE_SNP = 10;
  localparam int BAD_OPCODE_TOP = 11;
  localparam int BAD_ANSWER_ADDR = 12;
  localparam int BAD_FOUR_COH_LINES = 13;
  localparam int BAD_KINDS = 14;
  localparam bit [7:0] BAD_TAG = 8'hF8;

  localparam int DESKEW_SLACK = 2;
  localparam int DRAIN_QUIET = 4;
  localparam int QUIET_STOP = 16;
  localparam int SILENT_RETRAIN = 64;
  localparam int HISTORY_W = 512;
  localparam int SEARCH_LO = HISTORY_W - 2 * TB_LANE_W + 1;
  localparam int SEARCH_HI = HISTORY_W - TB_LANE_W;

  // Cable in each direction
  logic [TB_LANES-1:0][TB_LANE_W-1:0] tx_lane_data;
  logic [TB_LANES-1:0]                tx_lane_valid;
  logic [TB_LANES-1:0][TB_LANE_W-1:0] rx_lane_data;
  logic [TB_LANES-1:0]                rx_lane_valid;
  logic [TB_LANES-1:0]                dut_tx_taken;
  bit                                 dut_tx_ready;
  bit                                 dut_rx_ready;
  logic [TB_LANES-1:0]                dut_rx_valid;
  bit                                 dut_rx_down;

  jpm_tb_phy #(
      .MAX_SKEW(TB_MAX_DELAY)
  ) u_phy_to_dut (
      .i_clk  (i_clk),
      .i_data (tx_lane_data),
      .i_valid(tx_lane_valid),
      .o_data (o_dut_rx_data),
      .o_valid(dut_rx_valid)
  );

  jpm_tb_phy u_phy_from_dut (
      .i_clk  (i_clk),
      .i_data (i_dut_tx_data),
      .i_valid(dut_tx_taken),
      .o_data (rx_lane_data),
      .o_valid(rx_lane_valid)
  );

  // The transmit PHY takes words only while it is ready
  assign dut_tx_taken = dut_tx_ready ? i_dut_tx_valid : '0;
  assign o_dut_tx_phy_ready = dut_tx_ready;

  // A receive PHY that is down presents no words, so the words of those cycles are lost.
  // A PHY-ready dropped alone still presents them, as a PHY that reports itself down does.
  assign o_dut_rx_valid = dut_rx_down ? '0 : dut_rx_valid;
  assign o_dut_rx_phy_ready = dut_rx_ready && !dut_rx_down;

  // Status seen by the tests
  bit link_up;
  int width;
  int skip_lane;
  int half;
  bit [8:0] bad_lanes;
  bit session;
  int retrains;
  int train_failures;
  int crc_errors;
  int crc1_errors;
  int crc2_errors;
  int idle_crc_errors;
  int naks_sent;
  int naks_received;
  int replay_timeouts;
  longint flits_sent;
  longint flits_replayed;
  longint idle_sent;
  longint flits_received;
  longint rx_data_lines;
  longint flits_delivered;
  longint cycle;
  int errors;

  // Requests and responses
  tb_req_t req_q[$];
  tb_rsp_t rsp_q[$];
  tb_req_t lost_q[$];
  tb_req_t live_req[256];
  longint live_pin[256];
  int send_count[256];
  bit live[256];
  int live_count;

  // Fail-stop observation at the pins
  longint dut_tx_stop_cycle;
  longint bad_flit_pin;
  longint bad_flit_pins[$];
  bit mark_next_flit;
  bit tag_reused;
  bit bad_seq_pending;
  int resume_acked;
  bit [7:0] bad_seq_offset;
  bit corrupt_pending;
  longint corrupt_cycle;
  longint nak_cycle;
  bit lose_nak_pending;
  bit corrupt_rx_pending;
  longint lost_nak_cycle;
  longint discard_exit_cycle;
  longint credit_out_pin;
  bit dut_tx_active;
  int quiet_cycles;

  // Knobs
  int gap_percent;
  int host_limit_a;
  int host_limit_b;
  bit hold;
  bit acks_frozen;
  bit [7:0] frozen_ack;
  int malformed_pending;
  int malformed_kind;
  int malformed_sent;
  bit overrun_active;
  int overrun_extra;
  int overrun_sent;
  int replay_timeout;
  int bucket_leak;
  int bucket_thresh;
  int train_timeout;

  // Partner power and transmit silence
  bit powered_off;
  bit mute_pending;
  bit muted;
  longint mute_cycle;
  tb_flit_t fill_flit;
  int fill_word;
  int fill_left;
  bit fill_done;
  int pause_left;
  int stall_left;
  int rx_down_left;
  longint rx_down_from;
  longint rx_down_until;

  // IDLE flits sent with a CRC broken
  int idle_break_left;
  bit idle_break_header;
  int idle_breaks;
  longint idle_break_pin;

  // Faults aimed at replays, acks and credits
  int replay_corrupt_skip;
  bit replay_corrupt_header;
  longint replay_corrupt_cycle;
  int rx_replay_corrupt_skip;
  bit rx_replay_corrupt_header;
  longint rx_replay_corrupt_cycle;
  longint rx_replayed;
  bit [7:0] rx_next_new;
  bit rx_seen_any;
  int ack_loss_left;
  bit [7:0] ack_loss_seq;
  int ack_losses;
  longint ack_loss_cycle;
  int rx_ack_loss_left;
  bit [7:0] rx_ack_loss_seq;
  int rx_ack_losses;
  longint rx_ack_loss_cycle;
  int credit_break_left;
  int credit_break_gap;
  longint credit_break_last;
  int credit_breaks;
  bit [7:0] sent_field_a;
  bit [7:0] sent_field_b;
  int rx_credit_drop_left;
  int rx_credit_drop_gap;
  longint rx_credit_drop_last;
  int rx_credit_drops;
  int rx_error_drop_left;
  bit rx_error_dropping;
  int rx_error_drops;
  int naks_in_replay;

  // Training state
  int rx_mode;
  int tx_mode;
  bit [2:0] train_state;
  bit [2:0] block_state;
  bit [8:0] block_good;
  int tx_block_word;
  int rx_blocks;
  bit ctrl_heard;
  bit go_pending;
  bit go_seen;
  bit [8:0] rx_good;
  bit [8:0] rx_good_frozen;
  tb_ctrl_t peer_ctrl;
  bit peer_ctrl_valid;
  longint attempt_start;
  bit go_break_pending;
  bit block_go_broken;
  longint go_break_pin;
  bit ready_held;

  // Receive lanes
  bit [HISTORY_W-1:0] lane_history[TB_LANES];
  bit lane_locked[TB_LANES];
  int lane_pos[TB_LANES];
  int lane_count[TB_LANES];
  int lane_clean[TB_LANES];
  bit lane_block_ok[TB_LANES];
  int lane_misses[TB_LANES];
  bit reference_valid;
  int reference_count;
  int rx_pin_delay;

  // Flit receive
  tb_flit_t rx_flit;
  int rx_word;
  int rx_drained;
  longint rx_last_word_cycle;
  int silent_cycles;
  int crc1_run;
  bit [7:0] expected_seq;
  bit discard;
  bit error_pending;
  int bucket;
  int bucket_timer;

  // Flit transmit
  tb_flit_t tx_flit;
  int tx_word;
  bit tx_stop_pending;
  bit [7:0] tail_seq;
  bit [7:0] ack_ptr;
  bit [7:0] tx_ptr;
  tb_flit_t replay_body[256];
  int replay_bad[256];
  bit [7:0] replay_tags[256][$];
  int replay_timer;
  bit ignored_rewound;
  longint tx_flit_pin;

  // Credits: what this side sends, what the partner returned, and what this side returns
  longint sent_a;
  longint sent_b;
  longint peer_ret_a;
  longint peer_ret_b;
  bit [7:0] peer_field_a;
  bit [7:0] peer_field_b;
  int peer_limit_a;
  int peer_limit_b;
  longint recv_a;
  longint recv_b;
  longint my_ret_a;
  longint my_ret_b;

  // Shared extents: the cache, class C and snoop answers
  jpm_tb_cache cache = new(HOST);
  int snoop_limit;
  bit hold_c;
  bit expect_class_c;
  bit coh_live[256];
  int answer_overrun_left;
  longint sent_c;
  longint peer_ret_c;
  bit [7:0] peer_field_c;
  int peer_limit_c;
  longint recv_c;
  longint my_ret_c;
  longint snoops_received;
  longint answers_sent;
  longint answer_lines_sent;
  longint max_answer_wait;
  longint late_answers;

  // Chip side of the loopback self-test
  typedef struct {
    tb_msg_t   message;
    longint    ready;
    bit [39:0] addr;
  } pending_rsp_t;
  pending_rsp_t chip_rsp_q[$];
  bit [511:0] chip_memory[bit [39:0]];
  longint chip_req_pin[256];
  longint chip_rsp_pin[256];

  // Snoop directory of the chip side, one host, for the coherent self-test
  bit chip_coherent;
  int chip_snoop_per_mille;
  int chip_snoop_max;
  int chip_dir[bit [39:0]];
  bit [39:0] chip_lines[$];
  tb_msg_t chip_in_q[$];
  bit chip_snoop_busy[TB_SNOOP_IDS];
  bit [39:0] chip_snoop_addr[TB_SNOOP_IDS];
  bit chip_snoop_e[TB_SNOOP_IDS];
  longint chip_snoop_order[TB_SNOOP_IDS];
  longint chip_answers_overtaking;
  int chip_reads_open[bit [39:0]];
  int chip_snoops_out;
  longint chip_snoops_sent;
  longint chip_answers;
  longint chip_answer_lines;
  longint chip_stale_wbs;

  // Report a rule broken by the partner
  function automatic void fail(input string message);
    errors++;
`ifdef JPM_TB_STANDALONE
    $error("host %0d cycle %0d: %s", HOST, cycle, message);
`else
    tb_top.fail($sformatf("host %0d cycle %0d: %s", HOST, cycle, message));
`endif
  endfunction

  // Knobs on both directions
  function automatic void set_skew(input int lane, input int ui);
    u_phy_to_dut.set_skew(lane, ui);
    u_phy_from_dut.set_skew(lane, ui);
  endfunction

  function automatic void set_ber(input real rate, input int max_burst);
    for (int lane = 0; lane < TB_LANES; lane++) begin
      u_phy_to_dut.set_ber(lane, rate, max_burst);
      u_phy_from_dut.set_ber(lane, rate, max_burst);
    end
  endfunction

  function automatic void set_lane_ber(input int lane, input real rate, input int max_burst);
    u_phy_to_dut.set_ber(lane, rate, max_burst);
    u_phy_from_dut.set_ber(lane, rate, max_burst);
  endfunction

  function automatic void set_stuck(input int lane, input int mode);
    u_phy_to_dut.set_stuck(lane, mode);
    u_phy_from_dut.set_stuck(lane, mode);
  endfunction

  function automatic void set_credit_limits(input int limit_a, input int limit_b);
    host_limit_a = limit_a;
    host_limit_b = limit_b;
  endfunction

  // Leave a share of cycles empty on every lane, which the receiver skips
  function automatic void set_gaps(input int percent);
    gap_percent = percent;
  endfunction

  // Snoop limit sent in the next training word, 1 to 128
  function automatic void set_snoop_limit(input int limit);
    if (limit < 1 || limit > TB_SNOOP_LIMIT_MAX) fail($sformatf("snoop limit %0d outside 1 to 128", limit));
    else snoop_limit = limit;
  endfunction

  // Stop returning host class-C credits, and return the backlog when released
  function automatic void hold_snoop_credits(input bit on);
    hold_c = on;
  endfunction

  function automatic void hold_credits(input bit on);
    hold = on;
    credit_out_pin = -1;
  endfunction

  // Keep sending the last ack from now on, as a host whose receiver has hung
  function automatic void freeze_acks(input bit on);
    acks_frozen = on;
    frozen_ack = expected_seq - 8'd1;
  endfunction

  // Queue a request, tags are managed by the caller
  function automatic void send(input tb_req_t request);
    request.t_issue = cycle;
    req_q.push_back(request);
  endfunction

  // Break the control-word CRC of the next GO block on every lane
  function automatic void corrupt_next_go();
    go_break_pending = 1'b1;
  endfunction

  // Stay in READY and send no GO block while on
  function automatic void hold_ready(input bit on);
    ready_held = on;
  endfunction

  function automatic bit sending_blocks();
    return tx_mode == MODE_TRAIN;
  endfunction

  // Flip one payload bit of the next new DATA flit after its CRCs are built
  function automatic void corrupt_next_flit();
    corrupt_pending = 1'b1;
  endfunction

  // Take the next good DATA flit from the block as if a payload bit had flipped on the way
  function automatic void corrupt_next_rx();
    corrupt_rx_pending = 1'b1;
  endfunction

  // Break CRC1 of the next header that carries ERROR, so the block never sees it
  function automatic void lose_next_nak();
    lose_nak_pending = 1'b1;
  endfunction

  // Corrupt a replayed DATA flit after skipping some, in its header (CRC1) or payload (CRC2)
  function automatic void corrupt_replay(input int skip, input bit header);
    replay_corrupt_skip = skip;
    replay_corrupt_header = header;
  endfunction

  // Take a replayed DATA flit from the block as corrupted after skipping some
  function automatic void corrupt_rx_replay(input int skip, input bit header);
    rx_replay_corrupt_skip = skip;
    rx_replay_corrupt_header = header;
  endfunction

  // Break CRC1 of headers whose ack lies in the four sequence numbers from seq
  function automatic void lose_acks_near(input bit [7:0] seq, input int count);
    ack_loss_seq = seq;
    ack_loss_left = count;
  endfunction

  // Take headers from the block whose ack lies in the four sequence numbers from seq as CRC1 failures
  function automatic void drop_rx_acks_near(input bit [7:0] seq, input int count);
    rx_ack_loss_seq = seq;
    rx_ack_loss_left = count;
  endfunction

  // Take the block's next ERROR header and the ones right after it, count in
  // all, as CRC1 failures, so the agent rewinds on a later IGNORED
  function automatic void drop_rx_error(input int count);
    rx_error_drop_left = count;
    rx_error_dropping = 1'b0;
  endfunction

  // Break CRC1 of headers that return new credits, at least gap cycles apart
  function automatic void break_credit_headers(input int count, input int gap);
    credit_break_left = count;
    credit_break_gap = gap;
    credit_break_last = -gap;
  endfunction

  // Take headers from the block that return new credits as CRC1 failures, at least gap cycles apart
  function automatic void drop_rx_credit_headers(input int count, input int gap);
    rx_credit_drop_left = count;
    rx_credit_drop_gap = gap;
    rx_credit_drop_last = -gap;
  endfunction

  function automatic void reset_fault_knobs();
    replay_corrupt_skip = -1;
    replay_corrupt_header = 1'b0;
    replay_corrupt_cycle = -1;
    rx_replay_corrupt_skip = -1;
    rx_replay_corrupt_header = 1'b0;
    rx_replay_corrupt_cycle = -1;
    rx_replayed = 0;
    ack_loss_left = 0;
    ack_losses = 0;
    ack_loss_cycle = -1;
    rx_ack_loss_left = 0;
    rx_ack_losses = 0;
    rx_ack_loss_cycle = -1;
    credit_break_left = 0;
    credit_breaks = 0;
    rx_credit_drop_left = 0;
    rx_credit_drops = 0;
    rx_error_drop_left = 0;
    rx_error_dropping = 1'b0;
    rx_error_drops = 0;
  endfunction

  // Keep the partner off the link, sending and hearing nothing, as before it is powered
  function automatic void power_off();
    powered_off = 1'b1;
  endfunction

  // Start as a partner that has just come up, with no session
  function automatic void power_on();
    powered_off = 1'b0;
    reset_agent();
    $display("[%0d] host %0d: powered on", cycle, HOST);
  endfunction

  // Stop sending at the next flit boundary, with valid low on every lane, and keep receiving
  function automatic void go_silent();
    mute_pending = 1'b1;
  endfunction

  // Send gaps for a number of cycles from now on, inside a flit too
  function automatic void pause(input int cycles);
    pause_left = cycles;
  endfunction

  // Hold the block's transmit PHY-ready low for a number of cycles from the next cycle on
  function automatic void stall_block(input int cycles);
    stall_left = cycles;
  endfunction

  // Hold the block's receive PHY-ready low for a number of cycles from the next cycle on
  function automatic void drop_rx_phy_ready(input int cycles);
    rx_down_left = cycles;
  endfunction

  // Take the block's receive PHY down for a number of pin cycles from a pin cycle on
  function automatic void drop_rx_ready(input longint from, input int cycles);
    rx_down_from = from;
    rx_down_until = from + cycles;
  endfunction

  // Break CRC1 (header) or CRC2 (payload) of the next IDLE flits sent
  function automatic void break_idle(input int count, input bit header);
    idle_break_left = count;
    idle_break_header = header;
  endfunction

  // Send again, starting with training blocks
  function automatic void speak_again();
    mute_pending = 1'b0;
    muted = 1'b0;
    fill_left = 0;
    fill_done = 1'b0;
    start_training();
    $display("[%0d] host %0d: sends again, training", cycle, HOST);
  endfunction

  function automatic void inject_malformed(input int kind);
    malformed_pending = kind % BAD_KINDS;
  endfunction

  // Send the next new DATA flit with its sequence number moved on by offset, CRCs good
  function automatic void inject_bad_seq(input bit [7:0] offset);
    bad_seq_pending = 1'b1;
    bad_seq_offset = offset;
  endfunction

  // Send write requests or snoop answers past their limits, or return more
  // read-data or class-C credits than were received
  function automatic void overrun_credits(input int kind = 0, input int extra = 4);
    case (kind)
      0: begin
        overrun_active = 1'b1;
        overrun_extra = extra;
        overrun_sent = 0;
      end
      1: begin
        my_ret_b += TB_HOST_CREDIT_MAX + 1;
        mark_next_flit = 1'b1;
      end
      2: answer_overrun_left = extra;
      default: begin
        my_ret_c += 1;
        mark_next_flit = 1'b1;
      end
    endcase
  endfunction

  // Two reads with one tag in one flit, or one more if the tag is live
  function automatic void reuse_live_tag(input bit [7:0] tag);
    tb_req_t request;
    request.op = TB_RD;
    request.tag = tag;
    request.addr = '0;
    request.data = '0;
    request.mask = '1;
    request.t_issue = cycle;
    if (!live[tag]) req_q.push_back(request);
    req_q.push_back(request);
  endfunction

  // Give up every queued request that has not been sent
  function automatic void flush_requests();
    while (req_q.size() > 0) lost_q.push_back(req_q.pop_front());
  endfunction

  function automatic void drop_session();
    flush_requests();
    lose_outstanding();
    cache.lose_all();
    session = 1'b0;
    fresh_link_state();
    train_after_flit();
  endfunction

  function automatic void lose_outstanding();
    for (int tag = 0; tag < 256; tag++) begin
      if (live[tag]) lost_q.push_back(live_req[tag]);
      live[tag] = 1'b0;
    end
    live_count = 0;
  endfunction

  function automatic void fresh_link_state();
    tail_seq = '0;
    ack_ptr = '0;
    tx_ptr = '0;
    expected_seq = '0;
    discard = 1'b0;
    error_pending = 1'b0;
    sent_a = 0;
    sent_b = 0;
    peer_ret_a = 0;
    peer_ret_b = 0;
    peer_field_a = '0;
    peer_field_b = '0;
    recv_a = 0;
    recv_b = 0;
    my_ret_a = 0;
    my_ret_b = 0;
    replay_timer = 0;
    ignored_rewound = 1'b0;
    chip_rsp_q.delete();
    rx_seen_any = 1'b0;
    rx_next_new = '0;
    sent_field_a = '0;
    sent_field_b = '0;
    sent_c = 0;
    peer_ret_c = 0;
    peer_field_c = '0;
    recv_c = 0;
    my_ret_c = 0;
    for (int tag = 0; tag < 256; tag++) coh_live[tag] = 1'b0;
    chip_in_q.delete();
    for (int id = 0; id < TB_SNOOP_IDS; id++) chip_snoop_busy[id] = 1'b0;
    chip_snoops_out = 0;
    chip_reads_open.delete();
  endfunction

  function automatic void reset_agent();
    link_up = 1'b0;
    width = 8;
    skip_lane = TB_SPARE_LANE;
    half = 0;
    bad_lanes = '0;
    session = 1'b0;
    retrains = 0;
    train_failures = 0;
    crc_errors = 0;
    crc1_errors = 0;
    crc2_errors = 0;
    idle_crc_errors = 0;
    naks_sent = 0;
    naks_received = 0;
    naks_in_replay = 0;
    replay_timeouts = 0;
    resume_acked = 0;
    flits_sent = 0;
    flits_replayed = 0;
    idle_sent = 0;
    flits_received = 0;
    rx_data_lines = 0;
    flits_delivered = 0;
    req_q.delete();
    lose_outstanding();
    cache.lose_all();
    dut_tx_stop_cycle = -1;
    bad_flit_pin = -1;
    bad_flit_pins.delete();
    mark_next_flit = 1'b0;
    credit_out_pin = -1;
    corrupt_pending = 1'b0;
    corrupt_cycle = -1;
    nak_cycle = -1;
    lose_nak_pending = 1'b0;
    corrupt_rx_pending = 1'b0;
    lost_nak_cycle = -1;
    discard_exit_cycle = -1;
    dut_tx_active = 1'b0;
    quiet_cycles = 0;
    malformed_pending = -1;
    bad_seq_pending = 1'b0;
    overrun_active = 1'b0;
    answer_overrun_left = 0;
    bucket = 0;
    bucket_timer = 0;
    crc1_run = 0;
    peer_limit_a = 0;
    peer_limit_b = 0;
    peer_limit_c = 0;
    snoops_received = 0;
    answers_sent = 0;
    answer_lines_sent = 0;
    max_answer_wait = 0;
    late_answers = 0;
    fill_left = 0;
    fill_done = 1'b0;
    go_break_pending = 1'b0;
    block_go_broken = 1'b0;
    go_break_pin = -1;
    ready_held = 1'b0;
    reset_fault_knobs();
    fresh_link_state();
    start_training();
  endfunction

  initial begin
    cycle = 0;
    errors = 0;
    host_limit_a = TB_HOST_CREDIT_MAX;
    host_limit_b = TB_HOST_CREDIT_MAX;
    hold = 1'b0;
    acks_frozen = 1'b0;
    frozen_ack = '0;
    gap_percent = 0;
    replay_timeout = TB_REPLAY_TIMEOUT;
    bucket_leak = TB_BUCKET_LEAK;
    bucket_thresh = TB_BUCKET_THRESH;
    train_timeout = TB_TRAIN_TIMEOUT;
    snoop_limit = TB_SNOOP_LIMIT;
    hold_c = 1'b0;
    expect_class_c = 1'b0;
    chip_coherent = 1'b0;
    chip_snoop_per_mille = 0;
    chip_snoop_max = 4;
    chip_snoops_sent = 0;
    chip_answers = 0;
    chip_answer_lines = 0;
    chip_stale_wbs = 0;
    chip_answers_overtaking = 0;
    powered_off = 1'b0;
    mute_pending = 1'b0;
    muted = 1'b0;
    mute_cycle = -1;
    pause_left = 0;
    stall_left = 0;
    dut_tx_ready = 1'b1;
    rx_down_left = 0;
    dut_rx_ready = 1'b1;
    rx_down_from = -1;
    rx_down_until = -1;
    dut_rx_down = 1'b0;
    idle_break_left = 0;
    idle_break_header = 1'b0;
    idle_breaks = 0;
    idle_break_pin = -1;
    malformed_kind = -1;
    malformed_sent = 0;
    if (!tb_crc_selftest(4)) $fatal(1, "table CRC-64 differs from the serial form");
    reset_agent();
    tx_lane_data = '0;
    tx_lane_valid = '0;
  end

  // Training start, afresh or as a retrain
  function automatic void start_training();
    link_up = 1'b0;
    rx_mode = MODE_TRAIN;
    tx_mode = MODE_TRAIN;
    train_state = TB_TS_TRAIN;
    tx_block_word = 0;
    rx_blocks = 0;
    go_pending = 1'b0;
    go_seen = 1'b0;
    rx_good = '0;
    rx_good_frozen = '0;
    peer_ctrl_valid = 1'b0;
    attempt_start = cycle;
    reference_valid = 1'b0;
    rx_word = 0;
    rx_drained = 0;
    rx_last_word_cycle = cycle;
    silent_cycles = 0;
    tx_word = 0;
    tx_stop_pending = 1'b0;
    crc1_run = 0;
    for (int lane = 0; lane < TB_LANES; lane++) begin
      lane_locked[lane] = 1'b0;
      lane_clean[lane] = 0;
      lane_misses[lane] = 0;
    end
  endfunction

  // Receive turns to training at once, transmit at the next flit boundary
  function automatic void retrain(input string reason);
    $display("[%0d] host %0d: retrain, %s", cycle, HOST, reason);
    retrains++;
    train_after_flit();
  endfunction

  // A training control word on lane 0 in a header position passes CRC1, so
  // training must never start in the middle of a flit.
  function automatic void train_after_flit();
    int mode = tx_mode;
    int word = tx_word;
    start_training();
    if (mode == MODE_FLITS && word != 0) begin
      tx_mode = MODE_FLITS;
      tx_word = word;
      tx_stop_pending = 1'b1;
    end
  endfunction

  // Credit class of a message
  function automatic bit class_b(input bit [3:0] opcode);
    return tb_coh_class(opcode) == 1;
  endfunction

  // Receive lanes in training: align, deskew and check blocks
  function automatic void train_lane(input int lane);
    bit [63:0] word;
    if (!lane_locked[lane]) begin
      for (int position = SEARCH_LO; position <= SEARCH_HI; position++) begin
        if (lane_history[lane][position+:TB_LANE_W] == TB_MARKER) begin
          int lead;
          int extra;
          if (!reference_valid) begin
            reference_valid = 1'b1;
            reference_count = 0;
          end
          lead = reference_count >= 8 ? 16 - reference_count : -reference_count;
          extra = DESKEW_SLACK + lead;
          if (extra < 0 || extra > 2 * DESKEW_SLACK) return;
          lane_locked[lane] = 1'b1;
          lane_pos[lane] = position - TB_LANE_W * extra;
          lane_count[lane] = (TB_BLOCK_WORDS + 1 - extra) % TB_BLOCK_WORDS;
          lane_block_ok[lane] = 1'b0;
          lane_clean[lane] = 0;
          lane_misses[lane] = 0;
          return;
        end
      end
      return;
    end

    word = lane_history[lane][lane_pos[lane]+:TB_LANE_W];
    case (lane_count[lane])
      0: begin
        lane_block_ok[lane] = word == TB_MARKER;
        if (word == TB_MARKER) lane_misses[lane] = 0;
        else if (++lane_misses[lane] >= 2) begin
          lane_locked[lane] = 1'b0;
          lane_clean[lane] = 0;
          return;
        end
      end
      1: begin
        if (tb_ctrl_valid(word, lane)) begin
          tb_ctrl_t control = tb_ctrl_t'(word);
          peer_ctrl = control;
          peer_ctrl_valid = 1'b1;
          ctrl_heard = 1'b1;
          // A later block below GO means the partner started a new attempt
          go_seen = control.state == TB_TS_GO;
        end else begin
          lane_block_ok[lane] = 1'b0;
        end
      end
      default: begin
        if (word != tb_prbs_word(lane, lane_count[lane] - 2)) lane_block_ok[lane] = 1'b0;
      end
    endcase
    if (lane_count[lane] == TB_BLOCK_WORDS - 1) begin
      if (lane_block_ok[lane]) lane_clean[lane]++;
      else lane_clean[lane] = 0;
    end
    lane_count[lane] = (lane_count[lane] + 1) % TB_BLOCK_WORDS;
  endfunction

  // Receive one cycle of lane words
  function automatic void receive_cycle();
    bit gap = 1'b1;
    int silent_cycles_before;
    for (int lane = 0; lane < TB_LANES; lane++) if (rx_lane_valid[lane] === 1'b1) gap = 1'b0;

    // A partner that stops sending while ACTIVE has stopped for good
    if (gap) begin
      if (rx_mode != MODE_FLITS) return;
      silent_cycles++;
      if (silent_cycles == DRAIN_QUIET) drain_lanes();
      if (silent_cycles == SILENT_RETRAIN) begin
        if (rx_word != 0)
          $display("[%0d] host %0d: partial flit of %0d words per lane dropped at the silence", cycle, HOST,
                   rx_word);
        retrain("the block went silent");
      end
      return;
    end
    silent_cycles_before = silent_cycles;
    silent_cycles = 0;
    rx_last_word_cycle = cycle;
    for (int lane = 0; lane < TB_LANES; lane++) begin
      bit [63:0] word = rx_lane_valid[lane] === 1'b1 ? rx_lane_data[lane] : '0;
      lane_history[lane] = {word, lane_history[lane][HISTORY_W-1:TB_LANE_W]};
    end

    if (rx_mode == MODE_TRAIN) begin
      bit any_locked = 1'b0;
      ctrl_heard = 1'b0;
      for (int lane = 0; lane < TB_LANES; lane++) begin
        train_lane(lane);
        rx_good[lane] = lane_locked[lane] && lane_clean[lane] >= TB_CLEAN_BLOCKS;
        any_locked |= lane_locked[lane];
      end

      // Count a block when its control word arrives valid on a locked lane, as the specification asks
      if (ctrl_heard) rx_blocks++;

      // Forget the block phase once every lane has lost its marker
      if (!any_locked) reference_valid = 1'b0;
      if (reference_valid) reference_count = (reference_count + 1) % TB_BLOCK_WORDS;

      // Switch to flits after the block that carried GO
      if (go_seen && train_state >= TB_TS_READY) begin
        int lane = tb_phys_lane(half * 4, skip_lane);
        if (lane_locked[lane] && lane_count[lane] == 0) begin
          rx_mode = MODE_FLITS;
          rx_word = 0;
          rx_pin_delay = TB_PHY_LATENCY + HISTORY_W / TB_LANE_W
              - (lane_pos[lane] - u_phy_from_dut.skew[lane]) / TB_LANE_W;
          if ((lane_pos[lane] - u_phy_from_dut.skew[lane]) % TB_LANE_W != 0)
            fail("training marker not on a word boundary at the transmit pins");
          for (int logical = 0; logical < TB_LANES - 1; logical++) begin
            int used = tb_phys_lane(logical, skip_lane);
            if ((width == 8 || logical / 4 == half) && !lane_locked[used])
              fail($sformatf("flits start on lane %0d, which is not aligned", used));
          end
        end
      end
      return;
    end

    // Skip the words that a drain already read
    if (rx_drained > 0) begin
      if (silent_cycles_before >= DRAIN_QUIET)
        $display("[%0d] host %0d: words again after a drain, %0d read ones to skip", cycle, HOST, rx_drained);
      rx_drained--;
      return;
    end
    gather_beat(0, cycle - rx_pin_delay);
  endfunction

  // Word of a lane at a bit position of its history, read on into the bits
  // that arrived behind the newest word and wait in the PHY for the next one
  function automatic bit [63:0] lane_word(input int lane, input int position);
    bit [HISTORY_W+TB_MAX_SKEW-1:0] bits = {u_phy_from_dut.tail[lane], lane_history[lane]};
    return bits[position+:TB_LANE_W];
  endfunction

  // Gather a beat or half a beat from the lanes in use, reading ahead words past each read position
  function automatic void gather_beat(input int ahead, input longint pin_cycle);
    int logical_lanes = width == 8 ? 8 : 4;
    for (int logical = 0; logical < logical_lanes; logical++) begin
      int lane = tb_phys_lane(width == 8 ? logical : half * 4 + logical, skip_lane);
      bit [63:0] word = lane_word(lane, lane_pos[lane] + TB_LANE_W * ahead);
      if (width == 8) rx_flit[512*rx_word+64*logical+:64] = word;
      else rx_flit[256*rx_word+64*logical+:64] = word;
    end
    rx_word++;
    if (rx_word == (width == 8 ? 4 : 8)) begin
      rx_word = 0;
      receive_flit(rx_flit, pin_cycle);
    end
  endfunction

  // Read the whole words that every lane in use already holds past its read
  // position, counting the bits that its PHY holds behind the newest word.
  // The reads stay counted in rx_drained, so that the same words are skipped
  // if the lanes come back, and a flit they leave incomplete waits for more
  // words or is dropped by the retrain on the silence.
  function automatic void drain_lanes();
    int logical_lanes = width == 8 ? 8 : 4;
    int held = HISTORY_W / TB_LANE_W;
    int start = rx_drained;
    for (int logical = 0; logical < logical_lanes; logical++) begin
      int lane = tb_phys_lane(width == 8 ? logical : half * 4 + logical, skip_lane);
      int words = (HISTORY_W + u_phy_from_dut.tail_ui[lane] - TB_LANE_W - lane_pos[lane]) / TB_LANE_W;
      if (words < held) held = words;
    end
    while (rx_drained < held) begin
      rx_drained++;
      gather_beat(rx_drained, rx_last_word_cycle + rx_drained - rx_pin_delay);
      if (rx_mode != MODE_FLITS) return;
    end
    if (rx_drained > start)
      $display("[%0d] host %0d: %0d words per lane read after %0d silent cycles, %0d of a flit left", cycle, HOST,
               rx_drained - start, DRAIN_QUIET, rx_word);
  endfunction

  // Handle an error outside and inside discard mode
  function automatic void flit_error();
    if (!discard) begin
      discard = 1'b1;
      error_pending = 1'b1;
    end
  endfunction

  function automatic void bucket_add();
    bucket++;
    if (bucket > bucket_thresh) begin
      bucket = 0;
      retrain("error bucket over its threshold");
    end
  endfunction

  function automatic void receive_flit(input tb_flit_t flit, input longint pin_cycle);
    tb_flit_hdr_t header = tb_flit_hdr_t'(flit[63:0]);
    string problem;
    bit crc2_ok;
    flits_received++;
    if (corrupt_rx_pending && header.kind == TB_FLIT_DATA && tb_crc1_good(flit) && tb_crc2_good(flit)) begin
      corrupt_rx_pending = 1'b0;
      flit[1000] = ~flit[1000];
      $display("[%0d] host %0d: DATA flit %0d from the block taken with a payload bit flipped", cycle, HOST,
               header.seq);
    end
    take_rx_faults(flit, header);
    if (!tb_crc1_good(flit)) begin
      crc_errors++;
      crc1_errors++;
      crc1_run++;
      flit_error();
      if (crc1_run >= TB_CRC1_FAIL_RETRAIN) retrain("four flits in a row failed CRC1");
      else bucket_add();
      return;
    end
    crc1_run = 0;
    problem = tb_check_header(header);
    if (problem != "") begin
      fail({"malformed flit header: ", problem});
      return;
    end

    take_ack(header.ack_seq, header.ack_status);
    take_credits(header.credit_a, header.credit_b, header.credit_c);
    if (header.kind == TB_FLIT_DATA && (!rx_seen_any || tb_seq_diff(header.seq, rx_next_new) < 128)) begin
      rx_seen_any = 1'b1;
      rx_next_new = header.seq + 8'd1;
    end

    crc2_ok = tb_crc2_good(flit);
    if (header.kind == TB_FLIT_IDLE) begin
      if (!crc2_ok) begin
        crc_errors++;
        idle_crc_errors++;
        bucket_add();
      end
      return;
    end
    if (!crc2_ok) begin
      crc_errors++;
      crc2_errors++;
      if (discard && header.seq == expected_seq) error_pending = 1'b1;
      flit_error();
      bucket_add();
      return;
    end

    // Sequence rules
    begin
      int ahead = tb_seq_diff(header.seq, expected_seq);
      if (ahead == 0) begin
        if (discard) discard_exit_cycle = cycle;
        discard = 1'b0;
        expected_seq++;
        session = 1'b1;
        deliver_flit(flit, pin_cycle);
      end else if (ahead >= 256 - TB_REPLAY_WINDOW) begin
        return;
      end else if (ahead < TB_REPLAY_WINDOW) begin
        flit_error();
      end else begin
        fail($sformatf("sequence number %0d with %0d expected", header.seq, expected_seq));
      end
    end
  endfunction

  // Faults applied to a received flit whose CRCs were good. A DATA flit
  // whose sequence number was seen before is a replayed one.
  function automatic void take_rx_faults(inout tb_flit_t flit, input tb_flit_hdr_t header);
    if (!tb_crc1_good(flit)) return;
    if (header.kind == TB_FLIT_DATA && tb_crc2_good(flit) && rx_seen_any &&
        tb_seq_diff(rx_next_new, header.seq) >= 1 && tb_seq_diff(rx_next_new, header.seq) <= TB_REPLAY_WINDOW) begin
      rx_replayed++;
      if (rx_replay_corrupt_skip == 0) begin
        rx_replay_corrupt_skip = -1;
        rx_replay_corrupt_cycle = cycle;
        if (rx_replay_corrupt_header) flit[6] = ~flit[6];
        else flit[1000] = ~flit[1000];
        $display("[%0d] host %0d: replayed flit %0d from the block taken with its %s broken", cycle, HOST,
                 header.seq, rx_replay_corrupt_header ? "header" : "payload");
        return;
      end
      if (rx_replay_corrupt_skip > 0) rx_replay_corrupt_skip--;
    end
    if (rx_error_drop_left > 0 && (rx_error_dropping || header.ack_status == TB_ACK_ERROR)) begin
      rx_error_drop_left--;
      rx_error_dropping = rx_error_drop_left > 0;
      rx_error_drops++;
      flit[30] = ~flit[30];
      $display("[%0d] host %0d: header from the block with ack %0d and status %0d taken as a CRC1 failure", cycle,
               HOST, header.ack_seq, header.ack_status);
      return;
    end
    if (rx_ack_loss_left > 0 && tb_seq_diff(header.ack_seq, rx_ack_loss_seq) < 4) begin
      rx_ack_loss_left--;
      rx_ack_losses++;
      rx_ack_loss_cycle = cycle;
      flit[30] = ~flit[30];
      $display("[%0d] host %0d: header from the block with ack %0d taken as a CRC1 failure", cycle, HOST,
               header.ack_seq);
      return;
    end
    if (rx_credit_drop_left > 0 && cycle - rx_credit_drop_last >= rx_credit_drop_gap &&
        (header.credit_a != peer_field_a || header.credit_b != peer_field_b)) begin
      rx_credit_drop_left--;
      rx_credit_drops++;
      rx_credit_drop_last = cycle;
      flit[24] = ~flit[24];
      $display("[%0d] host %0d: header from the block returning credits %0d and %0d taken as a CRC1 failure",
               cycle, HOST, header.credit_a, header.credit_b);
    end
  endfunction

  // Acks from the partner
  function automatic void take_ack(input bit [7:0] ack_seq, input bit [1:0] status);
    int outstanding = tb_seq_diff(tail_seq, ack_ptr);
    int offset = tb_seq_diff(ack_seq, ack_ptr - 8'd1);
    if (offset > outstanding) begin
      if (offset <= 128)
        fail($sformatf("ack of %0d, only up to %0d sent", ack_seq, tail_seq - 8'd1));
      return;
    end
    if (ack_seq + 8'd1 != ack_ptr) begin
      replay_timer = 0;
      ignored_rewound = 1'b0;
    end
    ack_ptr = ack_seq + 8'd1;
    if (tb_seq_diff(tx_ptr, ack_ptr) > tb_seq_diff(tail_seq, ack_ptr)) tx_ptr = ack_ptr;
    if (status == TB_ACK_ERROR) begin
      if (tx_ptr != tail_seq) naks_in_replay++;
      naks_received++;
      nak_cycle = cycle;
      tx_ptr = ack_ptr;
      ignored_rewound = 1'b1;
    end

    // An IGNORED rewinds too, once per ack position and not after an ERROR, which recovers a lost ERROR
    if (status == TB_ACK_IGNORED && !ignored_rewound) begin
      ignored_rewound = 1'b1;
      tx_ptr = ack_ptr;
    end
  endfunction

  // Credits returned by the partner, cumulative modulo 256
  function automatic void take_credits(input bit [7:0] field_a, input bit [7:0] field_b, input bit [7:0] field_c);
    int delta_a = tb_seq_diff(field_a, peer_field_a);
    int delta_b = tb_seq_diff(field_b, peer_field_b);
    int delta_c = tb_seq_diff(field_c, peer_field_c);
    if (delta_c > sent_c - peer_ret_c)
      fail($sformatf("%0d class C credits returned with %0d outstanding", delta_c, sent_c - peer_ret_c));
    peer_field_c = field_c;
    peer_ret_c += delta_c;
    if (delta_a > sent_a - peer_ret_a)
      fail($sformatf("%0d class A credits returned with %0d outstanding", delta_a, sent_a - peer_ret_a));
    if (delta_b > sent_b - peer_ret_b)
      fail($sformatf("%0d class B credits returned with %0d outstanding", delta_b, sent_b - peer_ret_b));
    peer_field_a = field_a;
    peer_field_b = field_b;
    peer_ret_a += delta_a;
    peer_ret_b += delta_b;
  endfunction

  // Release the messages of an in-order flit
  function automatic void deliver_flit(input tb_flit_t flit, input longint pin_cycle);
    tb_msg_t messages[$];
    string problem = tb_unpack_body(flit, CHIP_SIDE, messages);
    if (problem != "") begin
      fail({"malformed flit: ", problem});
      return;
    end
    flits_delivered++;
    foreach (messages[i]) begin
      if (tb_coh_class(messages[i].opcode) == 2) begin
        recv_c++;
        if (recv_c - my_ret_c > (CHIP_SIDE ? TB_CHIP_CREDIT_C : snoop_limit))
          fail($sformatf("%s beyond the class C limit", tb_msg_name(messages[i].opcode)));
        if (CHIP_SIDE) chip_take_answer(messages[i]);
        else take_snoop(messages[i], pin_cycle);
        continue;
      end
      if (class_b(messages[i].opcode)) begin
        recv_b++;
        if (recv_b - my_ret_b > (CHIP_SIDE ? TB_CHIP_CREDIT_B : host_limit_b))
          fail($sformatf("%s beyond the class B limit", tb_msg_name(messages[i].opcode)));
      end else begin
        recv_a++;
        if (recv_a - my_ret_a > (CHIP_SIDE ? TB_CHIP_CREDIT_A : host_limit_a))
          fail($sformatf("%s beyond the class A limit", tb_msg_name(messages[i].opcode)));
      end
      if (hold && credit_out_pin < 0 && !CHIP_SIDE &&
          (recv_a - my_ret_a >= host_limit_a || recv_b - my_ret_b >= host_limit_b)) begin
        credit_out_pin = pin_cycle;
        $display("[%0d] host %0d: credits used up while held, flit at the pins in cycle %0d", cycle, HOST, pin_cycle);
      end
      if (CHIP_SIDE) begin
        chip_req_pin[messages[i].tag] = pin_cycle;
        chip_take_request(messages[i]);
      end else if (coh_live[messages[i].tag]) begin
        coh_live[messages[i].tag] = 1'b0;
        if (messages[i].opcode == TB_OP_RD_DATA) begin
          if (messages[i].status == TB_ST_ERROR && messages[i].data != '0)
            fail($sformatf("RD_DATA with ERROR for cache tag %0d carries data", messages[i].tag));
          rx_data_lines++;
          cache.take_read_data(messages[i].tag, messages[i].status, messages[i].data, pin_cycle);
        end else begin
          if (messages[i].status == TB_ST_POISON) fail($sformatf("CPL with POISON for cache tag %0d", messages[i].tag));
          cache.take_cpl(messages[i].tag, messages[i].status, pin_cycle);
        end
      end
      else take_response(messages[i], pin_cycle);
    end
  endfunction

  function automatic void take_response(input tb_msg_t message, input longint pin_cycle);
    tb_rsp_t response;
    bit read = message.opcode == TB_OP_RD_DATA;
    if (!live[message.tag]) begin
      fail($sformatf("%s for tag %0d, which is not live", tb_msg_name(message.opcode), message.tag));
      return;
    end
    if (read != (live_req[message.tag].op inside {TB_RD, TB_RD_OWN})) begin
      fail($sformatf("%s for tag %0d, a %s", tb_msg_name(message.opcode), message.tag,
                     live_req[message.tag].op.name()));
      return;
    end
    if (read && message.status == TB_ST_ERROR && message.data != '0)
      fail($sformatf("RD_DATA with ERROR for tag %0d carries data", message.tag));
    if (!read && message.status == TB_ST_POISON) fail($sformatf("CPL with POISON for tag %0d", message.tag));
    if (read) rx_data_lines++;
    response.op = read ? TB_RD_DATA : TB_CPL;
    response.tag = message.tag;
    response.status = message.status;
    response.data = message.data;
    response.t_req_pin = live_pin[message.tag];
    response.t_rsp_pin = pin_cycle;
    rsp_q.push_back(response);
    live[message.tag] = 1'b0;
    live_count--;
  endfunction

  // Chip side: take a request, at once or behind the snoops of the directory.
  // A host sends no request of a line while its read of the line waits for
  // RD_DATA, which the chip side sees as a read whose RD_DATA is not yet packed.
  function automatic void chip_take_request(input tb_msg_t message);
    if (chip_coherent) begin
      if (chip_reads_open.exists(message.addr) && chip_reads_open[message.addr] > 0)
        fail($sformatf("%s of line %h while a read of it waits for RD_DATA", tb_msg_name(message.opcode),
                       message.addr));
      if (message.opcode == TB_OP_RD_REQ || message.opcode == TB_OP_RD_OWN) chip_reads_open[message.addr]++;
      chip_in_q.push_back(message);
    end else begin
      chip_answer_request(message);
    end
    if (class_b(message.opcode)) my_ret_b++;
    else my_ret_a++;
  endfunction

  // Chip side: store writes and answer after a short delay
  function automatic void chip_answer_request(input tb_msg_t message);
    pending_rsp_t pending;
    bit [511:0] line = chip_memory.exists(message.addr) ? chip_memory[message.addr] : '0;
    bit stale = chip_coherent && message.opcode == TB_OP_WB && chip_state(message.addr) != TB_LS_E;
    pending.message = message;
    pending.message.addr = '0;
    pending.message.mask = '1;
    pending.message.status = TB_ST_OK;
    pending.ready = cycle + $urandom_range(60, 10);
    if (message.opcode == TB_OP_RD_REQ || message.opcode == TB_OP_RD_OWN) begin
      pending.message.opcode = TB_OP_RD_DATA;
      pending.message.data = line;
    end else begin
      for (int i = 0; i < 64; i++) if (message.mask[i]) line[8*i+:8] = message.data[8*i+:8];
      if (stale) chip_stale_wbs++;
      else chip_memory[message.addr] = line;
      pending.message.opcode = TB_OP_CPL;
      pending.message.data = '0;
    end
    if (chip_coherent) begin
      if (!chip_dir.exists(message.addr)) chip_lines.push_back(message.addr);
      case (message.opcode)
        TB_OP_RD_REQ: chip_dir[message.addr] = TB_LS_S;
        TB_OP_RD_OWN: chip_dir[message.addr] = TB_LS_E;
        default: if (!stale) chip_dir[message.addr] = TB_LS_I;
      endcase
    end
    pending.addr = message.addr;
    chip_rsp_q.push_back(pending);
  endfunction

  function automatic int chip_state(input bit [39:0] addr);
    return chip_dir.exists(addr) ? chip_dir[addr] : TB_LS_I;
  endfunction

  function automatic bit chip_snooping(input bit [39:0] addr);
    for (int id = 0; id < TB_SNOOP_IDS; id++) if (chip_snoop_busy[id] && chip_snoop_addr[id] == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Chip side: free the entry and send BI_SNP behind every response queued before it
  function automatic void chip_send_snoop(input bit [39:0] addr);
    pending_rsp_t pending;
    int id = 0;
    while (chip_snoop_busy[id]) id++;
    chip_snoop_busy[id] = 1'b1;
    chip_snoop_addr[id] = addr;
    chip_snoop_e[id] = chip_state(addr) == TB_LS_E;
    chip_snoop_order[id] = chip_snoops_sent;
    chip_dir[addr] = TB_LS_I;
    chip_snoops_out++;
    chip_snoops_sent++;
    pending.message = '{opcode: TB_OP_BI_SNP, tag: 8'(id), status: TB_ST_OK, addr: addr, mask: '1, data: '0};
    pending.ready = cycle;
    chip_rsp_q.push_back(pending);
  endfunction

  // Chip side: an answer writes its data and frees the snoop at once
  function automatic void chip_take_answer(input tb_msg_t message);
    int id = message.tag;
    my_ret_c = recv_c;
    if (id >= TB_SNOOP_IDS || !chip_snoop_busy[id]) begin
      fail($sformatf("%s for snoop id %0d, which is not outstanding", tb_msg_name(message.opcode), id));
      return;
    end
    chip_answers++;
    for (int other = 0; other < TB_SNOOP_IDS; other++)
      if (chip_snoop_busy[other] && chip_snoop_order[other] < chip_snoop_order[id]) begin
        chip_answers_overtaking++;
        break;
      end
    if (message.opcode == TB_OP_BI_RSP_DATA) begin
      chip_answer_lines++;
      if (!chip_snoop_e[id]) fail($sformatf("BI_RSP_DATA for snoop id %0d of line %h, which the host held S", id,
                                            chip_snoop_addr[id]));
      else chip_memory[chip_snoop_addr[id]] = message.data;
    end
    chip_snoop_busy[id] = 1'b0;
    chip_snoops_out--;
  endfunction

  // Chip side: random snoops of held lines, and requests in order, each
  // waiting for the snoops of its line. An uncached write of a held line
  // snoops it first.
  function automatic void chip_step();
    if (chip_snoop_per_mille > 0 && chip_snoops_out < chip_snoop_max && chip_lines.size() > 0 &&
        $urandom_range(999) < chip_snoop_per_mille) begin
      bit [39:0] addr = chip_lines[$urandom_range(chip_lines.size() - 1)];
      if (chip_state(addr) != TB_LS_I && !chip_snooping(addr)) chip_send_snoop(addr);
    end
    while (chip_in_q.size() > 0) begin
      tb_msg_t message = chip_in_q[0];
      if (chip_snooping(message.addr)) return;
      if ((message.opcode == TB_OP_WR_FULL || message.opcode == TB_OP_WR_PART) && chip_state(message.addr) != TB_LS_I)
      begin
        if (chip_snoops_out < TB_SNOOP_IDS) chip_send_snoop(message.addr);
        return;
      end
      void'(chip_in_q.pop_front());
      chip_answer_request(message);
    end
  endfunction

  // Host side: a BI_SNP goes to the cache, after every message before it
  function automatic void take_snoop(input tb_msg_t message, input longint pin_cycle);
    snoops_received++;
    cache.take_snoop(message.tag, message.addr, pin_cycle);
  endfunction

  // Messages for a new flit, in queue order, within credits
  function automatic void take_messages(output tb_msg_t messages[$]);
    int slots = 0;
    int lines = 0;
    messages = {};
    if (CHIP_SIDE) begin
      while (chip_rsp_q.size() > 0 && chip_rsp_q[0].ready <= cycle && slots < TB_HDR_SLOTS) begin
        tb_msg_t message = chip_rsp_q[0].message;
        bit [39:0] addr = chip_rsp_q[0].addr;
        bit data = message.opcode == TB_OP_RD_DATA;
        bit snoop = message.opcode == TB_OP_BI_SNP;
        if (data && lines == TB_DATA_SLOTS) break;
        if (snoop ? sent_c - peer_ret_c >= peer_limit_c
                  : data ? sent_b - peer_ret_b >= peer_limit_b : sent_a - peer_ret_a >= peer_limit_a) break;
        void'(chip_rsp_q.pop_front());
        if (snoop) sent_c++;
        else if (data) sent_b++;
        else sent_a++;
        lines += data;
        slots++;
        messages.push_back(message);
        if (!snoop) begin
          chip_rsp_pin[message.tag] = last_beat_pin();
          send_count[message.tag] = 1;
        end
        if (chip_coherent && data) chip_reads_open[addr]--;
      end
      return;
    end

    // Snoop answers go first, so no request that waits for credits holds them up.
    // Each leaves once its delay is over, so with delays they leave out of order.
    for (int n = 0; n < cache.ans_q.size() && slots < TB_HDR_SLOTS;) begin
      tb_answer_t answer = cache.ans_q[n];
      bit data = answer.message.opcode == TB_OP_BI_RSP_DATA;
      longint waited = cycle - answer.taken;
      if (answer.ready > cycle || (data && lines == TB_DATA_SLOTS)) begin
        n++;
        continue;
      end
      if (sent_c - peer_ret_c >= peer_limit_c) begin
        if (answer_overrun_left == 0) break;
        answer_overrun_left--;
        overrun_sent++;
      end
      cache.ans_q.delete(n);
      sent_c++;
      lines += data;
      slots++;
      messages.push_back(answer.message);
      answers_sent++;
      answer_lines_sent += data;
      if (waited > max_answer_wait) max_answer_wait = waited;
      if (waited > TB_ANSWER_BOUND) begin
        late_answers++;
        $display("[%0d] host %0d: answer to snoop id %0d packed %0d cycles after its BI_SNP", cycle, HOST,
                 answer.message.tag, waited);
      end
      cache.answered(answer, tx_flit_pin);
      if (answer.bad) bad_flit_pin = last_beat_pin();
    end

    // Requests of the cache
    while (cache.out_q.size() > 0) begin
      tb_msg_t message = cache.out_q[0];
      bit data = tb_has_data(message.opcode);
      int need = message.opcode == TB_OP_WR_PART ? 2 : 1;
      if (slots + need > TB_HDR_SLOTS || (data && lines == TB_DATA_SLOTS)) break;
      if (data ? sent_b - peer_ret_b >= peer_limit_b : sent_a - peer_ret_a >= peer_limit_a) break;
      void'(cache.out_q.pop_front());
      if (live[message.tag]) fail($sformatf("cache tag %0d is live for a private request", message.tag));
      if (data) sent_b++;
      else sent_a++;
      lines += data;
      slots += need;
      messages.push_back(message);
      coh_live[message.tag] = 1'b1;
      cache.sent(message, tx_flit_pin);
    end

    while (req_q.size() > 0) begin
      tb_req_t request = req_q[0];
      tb_msg_t message;
      bit data = !(request.op inside {TB_RD, TB_RD_OWN});
      int need = request.op == TB_WR_PART ? 2 : 1;
      bit over = overrun_active && data && overrun_sent < overrun_extra;
      if (slots + need > TB_HDR_SLOTS || (data && lines == TB_DATA_SLOTS)) break;
      if (data ? sent_b - peer_ret_b >= peer_limit_b && !over : sent_a - peer_ret_a >= peer_limit_a) break;
      if (data && sent_b - peer_ret_b >= peer_limit_b) overrun_sent++;
      void'(req_q.pop_front());
      if (coh_live[request.tag] || cache.owns(request.tag))
        fail($sformatf("private request on tag %0d, which the cache holds", request.tag));
      case (request.op)
        TB_RD: message.opcode = TB_OP_RD_REQ;
        TB_RD_OWN: message.opcode = TB_OP_RD_OWN;
        TB_WR_FULL: message.opcode = TB_OP_WR_FULL;
        TB_WB: message.opcode = TB_OP_WB;
        default: message.opcode = TB_OP_WR_PART;
      endcase
      message.tag = request.tag;
      message.status = TB_ST_OK;
      message.addr = request.addr;
      message.mask = request.mask;
      message.data = request.data;
      if (data) sent_b++;
      else sent_a++;
      lines += data;
      slots += need;
      messages.push_back(message);
      if (live[request.tag]) tag_reused = 1'b1;
      else live_count++;
      live[request.tag] = 1'b1;
      live_req[request.tag] = request;
      live_pin[request.tag] = tx_flit_pin;
      send_count[request.tag] = 1;
    end
  endfunction

  // Malformed flit body
  function automatic tb_flit_t malformed_body(input int kind);
    tb_msg_t messages[$];
    tb_msg_t message = '{opcode: TB_OP_RD_REQ, tag: BAD_TAG, status: 0, addr: 0, mask: '1, data: '0};
    tb_flit_t body;
    case (kind)
      BAD_PART_LAST: begin
        for (int i = 0; i < 5; i++) begin
          messages.push_back(message);
          message.tag++;
        end
      end
      BAD_FOUR_LINES: begin
        message.opcode = TB_OP_WR_FULL;
        for (int i = 0; i < 4; i++) begin
          messages.push_back(message);
          message.tag++;
        end
      end
      BAD_ANSWER_ADDR: begin
        message.opcode = TB_OP_BI_RSP;
        message.tag = '0;
        message.addr = 40'h1;
        messages.push_back(message);
      end
      BAD_FOUR_COH_LINES: begin
        message.opcode = TB_OP_WB;
        messages.push_back(message);
        message.opcode = TB_OP_BI_RSP_DATA;
        message.tag = '0;
        messages.push_back(message);
        message.opcode = TB_OP_WR_FULL;
        message.tag = BAD_TAG + 8'd1;
        messages.push_back(message);
        message.tag++;
        messages.push_back(message);
      end
      default: messages.push_back(message);
    endcase
    body = tb_pack_body(messages);
    case (kind)
      BAD_OPCODE: body[64+:4] = 4'd11;
      BAD_SLOT_RESERVED: body[64+14] = 1'b1;
      BAD_AFTER_EMPTY: begin
        body[128+:64] = body[64+:64];
        body[64+:64] = '0;
      end
      BAD_PART_LAST: body[64+64*5+:64] = {40'd0, 10'd0, 2'd0, BAD_TAG + 8'd5, TB_OP_WR_PART};
      BAD_EMPTY_BITS: body[128+:64] = 64'h100;
      BAD_OPCODE_CPL: body[64+:4] = TB_OP_CPL;
      BAD_OPCODE_SNP: body[64+:4] = TB_OP_BI_SNP;
      BAD_OPCODE_TOP: body[64+:4] = 4'd15;
      default: ;
    endcase
    return body;
  endfunction

  function automatic void count_overrun_flit(input bit over);
    if (over) begin
      bad_flit_pin = last_beat_pin();
      bad_flit_pins.push_back(bad_flit_pin);
    end
  endfunction

  // Build the next flit at a flit boundary
  function automatic void build_flit();
    tb_flit_hdr_t header = '0;
    tb_flit_t body;
    int bad = -1;
    bit fresh = 1'b0;
    bit replayed = 1'b0;
    tx_flit_pin = cycle + TB_PHY_LATENCY + pin_skew_cycles();
    header.ack_seq = expected_seq - 8'd1;
    header.ack_status = error_pending ? TB_ACK_ERROR : discard ? TB_ACK_IGNORED : TB_ACK_GOOD;
    if (acks_frozen) begin
      header.ack_seq = frozen_ack;
      header.ack_status = TB_ACK_GOOD;
    end
    if (error_pending) naks_sent++;
    error_pending = 1'b0;
    if (mark_next_flit) begin
      mark_next_flit = 1'b0;
      bad_flit_pin = last_beat_pin();
      $display("[%0d] host %0d: credits returned beyond those used, last beat at the pins in cycle %0d", cycle,
               HOST, bad_flit_pin);
    end

    // Return credits unless held
    if (!hold) begin
      my_ret_a = recv_a > my_ret_a ? recv_a : my_ret_a;
      my_ret_b = recv_b > my_ret_b ? recv_b : my_ret_b;
    end
    header.credit_a = 8'(my_ret_a);
    header.credit_b = 8'(my_ret_b);
    if (!hold_c || CHIP_SIDE) my_ret_c = recv_c > my_ret_c ? recv_c : my_ret_c;
    header.credit_c = 8'(my_ret_c);

    if (tx_ptr != tail_seq) begin
      header.kind = TB_FLIT_DATA;
      header.seq = tx_ptr;
      body = replay_body[tx_ptr];
      bad = replay_bad[tx_ptr];
      foreach (replay_tags[tx_ptr][i]) begin
        send_count[replay_tags[tx_ptr][i]]++;
        if (CHIP_SIDE) chip_rsp_pin[replay_tags[tx_ptr][i]] = last_beat_pin();
      end
      tx_ptr++;
      flits_replayed++;
      replayed = 1'b1;
    end else begin
      tb_msg_t messages[$];
      int overrun_before = overrun_sent;
      bit new_data = 1'b0;
      if (tb_seq_diff(tail_seq, ack_ptr) < TB_REPLAY_WINDOW) begin
        if (malformed_pending >= 0) begin
          bad = malformed_pending;
          malformed_pending = -1;
          malformed_kind = bad;
          malformed_sent++;
          body = malformed_body(bad);
          new_data = 1'b1;
          bad_flit_pin = last_beat_pin();
          $display("[%0d] host %0d: malformed flit of kind %0d, last beat at the pins in cycle %0d",
                   cycle, HOST, bad, bad_flit_pin);
        end else begin
          tag_reused = 1'b0;
          take_messages(messages);
          new_data = messages.size() > 0;
          if (tag_reused) begin
            bad_flit_pin = last_beat_pin();
            $display("[%0d] host %0d: request with a live tag, last beat at the pins in cycle %0d", cycle, HOST,
                     bad_flit_pin);
          end
          if (new_data) body = tb_pack_body(messages);
        end
      end
      if (new_data) begin
        fresh = 1'b1;
        header.kind = TB_FLIT_DATA;
        header.seq = tail_seq;
        if (bad_seq_pending) begin
          bad_seq_pending = 1'b0;
          header.seq = tail_seq + bad_seq_offset;
          bad_flit_pin = last_beat_pin();
          $display("[%0d] host %0d: DATA flit %0d sent as %0d, last beat at the pins in cycle %0d", cycle, HOST,
                   tail_seq, header.seq, bad_flit_pin);
        end
        replay_body[tail_seq] = body;
        replay_bad[tail_seq] = bad;
        replay_tags[tail_seq].delete();
        foreach (messages[i])
          if (tb_coh_class(messages[i].opcode) != 2 && !coh_live[messages[i].tag])
            replay_tags[tail_seq].push_back(messages[i].tag);
        tail_seq++;
        tx_ptr = tail_seq;
        flits_sent++;
        session = 1'b1;
        count_overrun_flit(overrun_sent != overrun_before);
      end else begin
        header.kind = TB_FLIT_IDLE;
        header.seq = tail_seq;
        for (int i = 2; i < TB_CRC2_LO / 32; i++) body[32*i+:32] = $urandom();
        idle_sent++;
      end
    end

    case (bad)
      BAD_FLIT_TYPE: header.kind = 2'd3;
      BAD_ACK_STATUS: header.ack_status = 2'd3;
      BAD_HDR_RESERVED: header.reserved = 4'h1;
      default: ;
    endcase
    tx_flit = tb_seal_flit(body, header);
    if (lose_nak_pending && header.ack_status == TB_ACK_ERROR) begin
      lose_nak_pending = 1'b0;
      lost_nak_cycle = cycle;
      tx_flit[20] = ~tx_flit[20];
      $display("[%0d] host %0d: ERROR ack sent with CRC1 broken", cycle, HOST);
    end
    if (corrupt_pending && fresh) begin
      corrupt_pending = 1'b0;
      corrupt_cycle = cycle;
      tx_flit[1000] = ~tx_flit[1000];
      $display("[%0d] host %0d: flit %0d sent with a payload bit flipped", cycle, HOST, header.seq);
    end
    apply_tx_faults(header, replayed);
    if (header.kind == TB_FLIT_IDLE && idle_break_left > 0) begin
      idle_break_left--;
      idle_breaks++;
      idle_break_pin = last_beat_pin();
      if (idle_break_header) tx_flit[6] = ~tx_flit[6];
      else tx_flit[1000] = ~tx_flit[1000];
      $display("[%0d] host %0d: IDLE flit sent with its %s broken, last beat at the pins in cycle %0d", cycle, HOST,
               idle_break_header ? "header" : "payload", idle_break_pin);
    end
  endfunction

  // Faults on the flit just built, each breaking one header bit or one payload bit
  function automatic void apply_tx_faults(input tb_flit_hdr_t header, input bit replayed);
    bit new_credits = header.credit_a != sent_field_a || header.credit_b != sent_field_b;
    sent_field_a = header.credit_a;
    sent_field_b = header.credit_b;
    if (replayed && replay_corrupt_skip == 0) begin
      replay_corrupt_skip = -1;
      replay_corrupt_cycle = cycle;
      if (replay_corrupt_header) tx_flit[6] = ~tx_flit[6];
      else tx_flit[1000] = ~tx_flit[1000];
      $display("[%0d] host %0d: replayed flit %0d sent with its %s broken", cycle, HOST, header.seq,
               replay_corrupt_header ? "header" : "payload");
      return;
    end
    if (replayed && replay_corrupt_skip > 0) replay_corrupt_skip--;
    if (ack_loss_left > 0 && tb_seq_diff(header.ack_seq, ack_loss_seq) < 4) begin
      ack_loss_left--;
      ack_losses++;
      ack_loss_cycle = cycle;
      tx_flit[30] = ~tx_flit[30];
      $display("[%0d] host %0d: header with ack %0d sent with CRC1 broken", cycle, HOST, header.ack_seq);
      return;
    end
    if (credit_break_left > 0 && new_credits && cycle - credit_break_last >= credit_break_gap) begin
      credit_break_left--;
      credit_breaks++;
      credit_break_last = cycle;
      tx_flit[24] = ~tx_flit[24];
      $display("[%0d] host %0d: header returning credits %0d and %0d sent with CRC1 broken", cycle, HOST,
               header.credit_a, header.credit_b);
    end
  endfunction

  function automatic longint last_beat_pin();
    return tx_flit_pin + (width == 8 ? TB_FLIT_BEATS - 1 : 2 * TB_FLIT_BEATS - 1);
  endfunction

  // Whole cycles of skew on the lanes toward the block
  function automatic int pin_skew_cycles();
    int most = 0;
    for (int logical = 0; logical < 8; logical++) begin
      int lane = tb_phys_lane(logical, skip_lane);
      if ((width == 8 || logical / 4 == half) && u_phy_to_dut.skew[lane] > most) most = u_phy_to_dut.skew[lane];
    end
    return (most + TB_LANE_W - 1) / TB_LANE_W;
  endfunction

  // Training transmit state, checked at each block boundary
  function automatic void advance_training();
    if (train_state == TB_TS_TRAIN) begin
      if (rx_good == 9'h1FF || rx_blocks >= TB_TRAIN_BLOCKS) begin
        rx_good_frozen = rx_good;
        train_state = TB_TS_MAP;
      end
    end
    if (!peer_ctrl_valid) return;
    if (train_state == TB_TS_MAP && peer_ctrl.state >= TB_TS_MAP && peer_ctrl.state <= TB_TS_GO) begin
      tb_steer_t steer;
      bad_lanes = ~(rx_good_frozen & peer_ctrl.rx_good);
      steer = tb_width_rule(bad_lanes);
      if (!steer.ok) begin
        $display("[%0d] host %0d: %0d bad lanes (%b), the link cannot come up", cycle, HOST,
                 $countones(bad_lanes), bad_lanes);
        train_failures++;
        start_training();
        attempt_start = cycle;
        return;
      end
      width = steer.width;
      skip_lane = steer.skip;
      half = steer.half;
      train_state = TB_TS_CONFIG;
    end else if (train_state == TB_TS_CONFIG && peer_ctrl.state >= TB_TS_CONFIG && peer_ctrl.state <= TB_TS_GO) begin
      take_config(peer_ctrl);
      train_state = TB_TS_READY;
    end else if (train_state == TB_TS_READY && !ready_held && peer_ctrl.state >= TB_TS_READY &&
                 peer_ctrl.state <= TB_TS_GO) begin
      go_pending = 1'b1;
    end
  endfunction

  // Partner's CONFIG values and the session outcome
  function automatic void take_config(input tb_ctrl_t control);
    peer_limit_a = control.credit_a;
    peer_limit_b = control.credit_b;
    peer_limit_c = int'(control.credit_c) + 1;
    if (!CHIP_SIDE && (control.credit_a != TB_CHIP_CREDIT_A || control.credit_b != TB_CHIP_CREDIT_B))
      fail($sformatf("the block grants %0d and %0d credits", control.credit_a, control.credit_b));

    // A block without shared extents sends zero, which reads as a limit of one.
    // Once the block has granted 16, it must keep doing so.
    if (!CHIP_SIDE && peer_limit_c != TB_CHIP_CREDIT_C && (expect_class_c || peer_limit_c != 1))
      fail($sformatf("the block grants %0d class C credits", peer_limit_c));
    if (!CHIP_SIDE && peer_limit_c == TB_CHIP_CREDIT_C) expect_class_c = 1'b1;
    if (session && control.resume) begin
      int span = tb_seq_diff(tail_seq, ack_ptr);
      if (tb_seq_diff(control.next_seq, ack_ptr) > span)
        fail($sformatf("resume at %0d outside %0d to %0d", control.next_seq, ack_ptr, tail_seq));
      resume_acked += tb_seq_diff(control.next_seq, ack_ptr);
      ack_ptr = control.next_seq;
      tx_ptr = control.next_seq;
      ignored_rewound = 1'b0;
      discard = 1'b0;
      error_pending = 1'b0;
      replay_timer = 0;
    end else if (session && !control.resume) begin
      $display("[%0d] host %0d: partner started afresh, session dropped with %0d requests outstanding",
               cycle, HOST, live_count);
      lose_outstanding();
      cache.lose_all();
      fresh_link_state();
      session = 1'b0;
    end else if (!session && !control.resume) begin
      fresh_link_state();
    end
  endfunction

  // Lane words of the next cycle
  function automatic void transmit_cycle(output bit [TB_LANES-1:0][63:0] data, output bit [TB_LANES-1:0] valid);
    data = '0;
    valid = '0;
    if (tx_mode == MODE_TRAIN) begin
      advance_training();

      // Fix the control word of the block at its marker word
      if (tx_block_word == 0) begin
        if (go_pending) train_state = TB_TS_GO;
        block_state = train_state;
        block_good = train_state == TB_TS_TRAIN ? rx_good : rx_good_frozen;
        block_go_broken = go_break_pending && block_state == TB_TS_GO;
        if (block_go_broken) begin
          go_break_pending = 1'b0;
          go_break_pin = cycle + TB_PHY_LATENCY + 1 + pin_skew_cycles();
          $display("[%0d] host %0d: GO block sent with its control-word CRC broken on every lane, at the pins in cycle %0d",
                   cycle, HOST, go_break_pin);
        end
      end
      for (int lane = 0; lane < TB_LANES; lane++) begin
        bit [63:0] control = '0;
        if (tx_block_word == 1) begin
          control = tb_ctrl_word(lane, block_state, block_good, session, expected_seq,
                                 8'(CHIP_SIDE ? TB_CHIP_CREDIT_A : host_limit_a),
                                 8'(CHIP_SIDE ? TB_CHIP_CREDIT_B : host_limit_b),
                                 7'(CHIP_SIDE ? TB_CHIP_CREDIT_C - 1 : snoop_limit - 1));
          if (block_go_broken) control[48] = ~control[48];
        end
        data[lane] = tb_block_word(lane, tx_block_word, control);
        valid[lane] = 1'b1;
      end
      tx_block_word++;
      if (tx_block_word == TB_BLOCK_WORDS) begin
        tx_block_word = 0;
        if (train_state == TB_TS_GO) begin
          tx_mode = MODE_FLITS;
          tx_word = 0;
        end
      end
      return;
    end

    if (tx_word == 0 && tx_stop_pending) begin
      tx_stop_pending = 1'b0;
      tx_mode = MODE_TRAIN;
      transmit_cycle(data, valid);
      return;
    end
    if (tx_word == 0) build_flit();
    flit_words(tx_flit, tx_word, data, valid);
    tx_word = (tx_word + 1) % (width == 8 ? 4 : 8);
  endfunction

  // Lane words of one cycle of a flit, a beat at x8 and half a beat at x4
  function automatic void flit_words(input tb_flit_t flit, input int word, output bit [TB_LANES-1:0][63:0] data,
                                     output bit [TB_LANES-1:0] valid);
    data = '0;
    valid = '0;
    if (width == 8) begin
      for (int logical = 0; logical < 8; logical++) begin
        int lane = tb_phys_lane(logical, skip_lane);
        data[lane] = flit[512*word+64*logical+:64];
        valid[lane] = 1'b1;
      end
    end else begin
      for (int logical = 0; logical < 4; logical++) begin
        int lane = tb_phys_lane(half * 4 + logical, skip_lane);
        data[lane] = flit[256*word+64*logical+:64];
        valid[lane] = 1'b1;
      end
    end
  endfunction

  // IDLE flit with the current acks and credits, leaving every count and pending ack alone
  function automatic tb_flit_t idle_flit();
    tb_flit_hdr_t header = '0;
    tb_flit_t body = '0;
    header.kind = TB_FLIT_IDLE;
    header.seq = tail_seq;
    header.ack_seq = acks_frozen ? frozen_ack : expected_seq - 8'd1;
    header.ack_status = discard && !acks_frozen ? TB_ACK_IGNORED : TB_ACK_GOOD;
    header.credit_a = 8'(my_ret_a);
    header.credit_b = 8'(my_ret_b);
    header.credit_c = 8'(my_ret_c);
    for (int i = 2; i < TB_CRC2_LO / 32; i++) body[32*i+:32] = $urandom();
    return tb_seal_flit(body, header);
  endfunction

  // Timers of the link layer
  function automatic void run_timers();
    if (tx_mode == MODE_FLITS && tail_seq != ack_ptr) begin
      replay_timer++;
      if (replay_timer >= replay_timeout) begin
        replay_timer = 0;
        replay_timeouts++;
        tx_ptr = ack_ptr;
      end
    end else begin
      replay_timer = 0;
    end
    if (bucket > 0 && ++bucket_timer >= bucket_leak) begin
      bucket_timer = 0;
      bucket--;
    end
    if (!link_up && cycle - attempt_start >= train_timeout) begin
      $display("[%0d] host %0d: training attempt timed out in state %0d", cycle, HOST, train_state);
      train_failures++;
      retrains++;
      train_after_flit();
    end
  endfunction

  // Pins of the block's transmitter
  function automatic void watch_pins();
    bit active = |i_dut_tx_valid;
    bit [8:0] used = '0;
    for (int logical = 0; logical < 8; logical++)
      if (width == 8 || logical / 4 == half) used[tb_phys_lane(logical, skip_lane)] = 1'b1;
    if (rx_mode == MODE_FLITS && active && (i_dut_tx_valid & used) != used)
      fail($sformatf("valid lanes %b at the transmit pins while lanes %b carry flits", i_dut_tx_valid, used));
    if (active) begin
      dut_tx_active = 1'b1;
      quiet_cycles = 0;
    end else if (dut_tx_active && dut_tx_ready && ++quiet_cycles == QUIET_STOP) begin
      dut_tx_active = 1'b0;
      dut_tx_stop_cycle = cycle - QUIET_STOP;
      $display("[%0d] host %0d: the block stopped transmitting in cycle %0d", cycle, HOST, dut_tx_stop_cycle);
    end
  endfunction

  always @(posedge i_clk) begin
    bit [TB_LANES-1:0][63:0] data;
    bit [TB_LANES-1:0] valid;
    cycle++;
    dut_rx_down <= cycle >= rx_down_from && cycle < rx_down_until;
    if (!i_rst_n) begin
      reset_agent();
      stall_left = 0;
      rx_down_until = -1;
      idle_break_left = 0;
      dut_tx_ready <= 1'b1;
      tx_lane_data <= '0;
      tx_lane_valid <= '0;
    end else if (powered_off) begin
      tx_lane_data <= '0;
      tx_lane_valid <= '0;
    end else begin
      cache.tick(cycle);
      watch_pins();
      receive_cycle();
      if (CHIP_SIDE && chip_coherent) chip_step();
      while (cache.problems.size() > 0) fail(cache.problems.pop_front());

      // Fall silent only between flits, so the last flit sent is whole. A
      // lane skewed toward the block holds the end of that flit in the cable
      // until later bits push it out, so first send a word of an IDLE flit for
      // each whole cycle of skew. That leaves the IDLE flit's first beat short
      // on the most skewed lane, and the block never receives any of it.
      if (mute_pending && fill_left == 0 && (tx_mode == MODE_TRAIN || tx_word == 0)) begin
        if (tx_mode == MODE_FLITS && !fill_done && pin_skew_cycles() > 0) begin
          fill_flit = idle_flit();
          fill_word = 0;
          fill_left = pin_skew_cycles();
          $display("[%0d] host %0d: %0d words of an IDLE flit carry the skewed lanes' last bits before the silence",
                   cycle, HOST, fill_left);
        end else begin
          mute_pending = 1'b0;
          fill_done = 1'b0;
          muted = 1'b1;
          mute_cycle = cycle;
          $display("[%0d] host %0d: silent from now on", cycle, HOST);
        end
      end
      if (muted) begin
        data = '0;
        valid = '0;
      end else if (pause_left > 0) begin
        pause_left--;
        data = '0;
        valid = '0;
      end else if (gap_percent > 0 && $urandom_range(99) < gap_percent) begin
        data = '0;
        valid = '0;
      end else if (fill_left > 0) begin
        flit_words(fill_flit, fill_word, data, valid);
        fill_word++;
        fill_left--;
        fill_done = fill_left == 0;
      end else begin
        transmit_cycle(data, valid);
      end
      run_timers();
      if (stall_left > 0) begin
        stall_left--;
        dut_tx_ready <= 1'b0;
      end else begin
        dut_tx_ready <= 1'b1;
      end
      if (!link_up && rx_mode == MODE_FLITS && tx_mode == MODE_FLITS) begin
        link_up = 1'b1;
        $display("[%0d] host %0d: link up at x%0d, lane %0d skipped, bad lanes %b", cycle, HOST, width,
                 skip_lane, bad_lanes);
      end
      tx_lane_data <= data;
      tx_lane_valid <= valid;
    end

    // Receive PHY-ready of the block, which only a test drops
    if (i_rst_n && rx_down_left > 0) begin
      rx_down_left--;
      dut_rx_ready <= 1'b0;
    end else begin
      rx_down_left = 0;
      dut_rx_ready <= 1'b1;
    end
  end

endmodule
