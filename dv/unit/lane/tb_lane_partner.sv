// Host link partner from the interface specification

module tb_lane_partner
  import tb_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Transmit towards the chip
    output logic [LANES-1:0][WORD-1:0] o_tx_data,
    output logic [LANES-1:0]           o_tx_valid,
    input  logic                       i_tx_ready,

    // Receive from the chip
    input logic [LANES-1:0][WORD-1:0] i_rx_data,
    input logic [LANES-1:0]           i_rx_valid,

    // Test controls
    input bit marker_fill,
    input bit lenient,
    input bit force_retrain,
    input bit forget_session,
    input bit bogus_map,
    input bit stall_map,
    input bit late_go,
    input bit idle_flits,
    input int train_timeout,
    input bit hold
);

  localparam int P_TRAIN = 0;
  localparam int P_MAP = 1;
  localparam int P_CONFIG = 2;
  localparam int P_READY = 3;
  localparam int P_GOING = 4;
  localparam int P_ACTIVE = 5;
  localparam int P_FAILED = 6;
  localparam int BUCKET_LEAK = 256;
  localparam int BUCKET_THRESH = 8;
  localparam logic [6:0] SNOOP_LIMIT_CODE = 7'd31;  // a snoop limit of 32

  logic [63:0] prbs_tab[LANES][14];

  // Link state
  int st;
  bit session;
  bit resumed;
  int attempt;
  int train_blocks;
  int skip;
  bit x4;
  bit upper;
  logic [8:0] good_frozen;
  ctl_fields_t chip;

  // Transmit side
  bit tx_flits;
  bit tx_go_block;
  bit stop_req;
  int tx_pos;
  int tx_beat;
  bit tx_half;
  bit tx_idle;
  logic [7:0] tx_seq;
  int last_ctl_cycle;
  bit locked_once;

  // Receive side
  bit rx_flits;
  bit sync[LANES];
  int pos[LANES];
  int clean[LANES];
  bit blk_err[LANES];
  bit go_armed;
  int go_lane;
  flit_words_t rx_buf;
  int rx_beat;
  bit rx_half;
  logic [3:0][63:0] rx_low;
  bit hdr_good;
  logic [7:0] next_seq;
  int crc1_fails;
  int bucket;
  int leak_count;

  // Results read by the testbench
  int good_flits;
  int bad_flits;
  int order_errors;
  int retrains;
  int sent_flits;
  bit active;
  bit retrain_pending;
  int protocol_errors;
  int map_blocks;
  int real_map_cycle;
  int cycle;
  int config_resume;
  int map_retries;
  int map_sent;
  bit map_retry;

  initial begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < 14; k++) prbs_tab[l][k] = prbs_ref(l, k);
    end
  end

  function automatic logic [8:0] good_mask();
    logic [8:0] m;
    for (int l = 0; l < LANES; l++) m[l] = clean[l] >= 4;
    return m;
  endfunction

  function automatic int ctl_state_code();
    case (st)
      P_TRAIN: return CS_TRAIN;
      P_MAP: return CS_MAP;
      P_CONFIG: return CS_CONFIG;
      default: return CS_READY;
    endcase
  endfunction

  task automatic realign();
    rx_flits = 0;
    go_armed = 0;
    for (int l = 0; l < LANES; l++) begin
      sync[l] = 0;
      pos[l] = 0;
      clean[l] = 0;
      blk_err[l] = 0;
    end
  endtask

  task automatic start_training();
    st = P_TRAIN;
    attempt = 0;
    train_blocks = 0;
    map_sent = 0;
    map_retry = 0;
    locked_once = 0;
    active = 0;
    bucket = 0;
    crc1_fails = 0;
    if (tx_flits) stop_req = 1;
    realign();
  endtask

  // Check a whole flit from the chip
  task automatic flit_done();
    flit_words_t expect_flit;
    logic [7:0] seq;
    if (!hdr_good || is_idle(rx_buf[0])) return;
    seq = rx_buf[0][9:2];
    expect_flit = make_flit(DIR_TO_HOST, seq, marker_fill);
    if (expect_flit != rx_buf) begin
      bad_flits++;
      bucket++;
    end else if (seq == next_seq) begin
      next_seq++;
      good_flits++;
      session = 1;
    end else if (lenient) begin
      next_seq = seq + 1;
      good_flits++;
      session = 1;
    end else begin
      order_errors++;
      $display("%t partner: flit %0d from the chip, expected %0d", $time, seq, next_seq);
    end
  endtask

  task automatic take_beat(input logic [7:0][63:0] beat);
    rx_buf[rx_beat*8+:8] = beat;
    if (rx_beat == 0) begin
      hdr_good = header_ok(beat[0]);
      if (hdr_good) begin
        crc1_fails = 0;
      end else begin
        crc1_fails++;
        bad_flits++;
        bucket++;
      end
    end
    rx_beat++;
    if (rx_beat == 4) begin
      rx_beat = 0;
      flit_done();
    end
  endtask

  // Receive one cycle
  task automatic receive(output bit ctl_seen, output ctl_fields_t ctl);
    logic [63:0] w;
    logic [7:0][63:0] lw;
    ctl_fields_t f;
    int p;
    int base;
    bit start;
    ctl_seen = 0;
    ctl = '{default: 0};
    start = 0;
    if (!rx_flits) begin
      for (int l = 0; l < LANES; l++) begin
        if (!i_rx_valid[l]) continue;
        w = i_rx_data[l];
        if (!sync[l]) begin
          if (w == MARKER) begin
            // Time the attempt again from the first lock, as the chip does
            if (!locked_once && st == P_TRAIN) attempt = 0;
            locked_once = 1;
            sync[l] = 1;
            pos[l] = 1;
            blk_err[l] = 0;
          end
          continue;
        end
        p = pos[l];
        if (p == 0) begin
          if (w != MARKER) begin
            sync[l]  = 0;
            clean[l] = 0;
            continue;
          end
          blk_err[l] = 0;
        end else if (p == 1) begin
          f = ctl_parse(l, w);
          if (f.valid && f.state > CS_GO) begin
            protocol_errors++;
            $display("%t partner: control word with state %0d", $time, f.state);
          end
          if (!f.valid) begin
            blk_err[l] = 1;
          end else if (!ctl_seen) begin
            ctl_seen = 1;
            ctl = f;
            if (f.state == CS_CONFIG) config_resume = f.resume;
            if (f.state == CS_GO && st >= P_READY && st <= P_GOING) begin
              go_armed = 1;
              go_lane  = l;
            end
          end
        end else if (w != prbs_tab[l][p-2]) begin
          blk_err[l] = 1;
        end
        if (p == 15) begin
          if (blk_err[l]) clean[l] = 0;
          else if (clean[l] < 4) clean[l]++;
          if (go_armed && go_lane == l) start = 1;
        end
        pos[l] = (p + 1) % 16;
      end
      // Receive flits after the block that carried the chip's GO
      if (start) begin
        rx_flits = 1;
        go_armed = 0;
        rx_beat  = 0;
        rx_half  = 0;
      end
    end else begin
      for (int i = 0; i < 8; i++) lw[i] = i_rx_data[physical_of(i, skip)];
      base = upper ? 4 : 0;
      if (i_rx_valid[physical_of(x4?base : 0, skip)]) begin
        if (!x4) begin
          take_beat(lw);
        end else if (!rx_half) begin
          for (int j = 0; j < 4; j++) rx_low[j] = lw[base+j];
          rx_half = 1;
        end else begin
          take_beat({
                    lw[base+3],
                    lw[base+2],
                    lw[base+1],
                    lw[base],
                    rx_low[3],
                    rx_low[2],
                    rx_low[1],
                    rx_low[0]
                    });
          rx_half = 0;
        end
      end
    end
  endtask

  // Transmit one word on every lane
  task automatic transmit();
    flit_words_t f;
    int lp;
    int base;
    logic [8:0] good_field;
    int code;
    if (st == P_FAILED) begin
      o_tx_valid <= '0;
      return;
    end
    if (tx_flits && stop_req && tx_beat == 0 && !tx_half) begin
      tx_flits = 0;
      stop_req = 0;
      tx_pos   = 0;
    end
    if (tx_flits) begin
      // Send IDLE flits until ACTIVE when asked, and take the session with the first DATA flit
      if (tx_beat == 0 && !tx_half) begin
        tx_idle = idle_flits && !active;
        if (!tx_idle) session = 1;
      end
      f = tx_idle ? make_idle(DIR_TO_CHIP) : make_flit(DIR_TO_CHIP, tx_seq, marker_fill);
      base = upper ? 4 : 0;
      for (int p = 0; p < LANES; p++) begin
        lp = p < skip ? p : p - 1;
        // Lanes out of use carry junk that may look like the marker, with valid low
        o_tx_valid[p] <= 1'b0;
        o_tx_data[p]  <= f[tx_beat*8+1];
        if (p == skip) continue;
        if (!x4) begin
          o_tx_data[p]  <= f[tx_beat*8+lp];
          o_tx_valid[p] <= 1'b1;
        end else if (lp >= base && lp < base + 4) begin
          o_tx_data[p]  <= f[tx_beat*8+lp-base+(tx_half?4 : 0)];
          o_tx_valid[p] <= 1'b1;
        end
      end
      if (x4 && !tx_half) begin
        tx_half = 1;
      end else begin
        tx_half = 0;
        tx_beat++;
        if (tx_beat == 4) begin
          tx_beat = 0;
          if (!tx_idle) begin
            tx_seq++;
            sent_flits++;
          end
        end
      end
      return;
    end
    if (tx_pos == 0) tx_go_block = st == P_GOING;
    good_field = st == P_TRAIN ? good_mask() : good_frozen;
    code = tx_go_block ? CS_GO : ctl_state_code();
    if (st == P_READY && late_go) code = CS_CONFIG;
    if (st == P_MAP && bogus_map && map_blocks < 4) code = 7;
    if (tx_pos == 1 && code >= CS_MAP && code <= CS_GO && real_map_cycle == 0)
      real_map_cycle = cycle;
    for (int l = 0; l < LANES; l++) begin
      o_tx_valid[l] <= 1'b1;
      if (tx_pos == 0) o_tx_data[l] <= MARKER;
      else if (tx_pos == 1)
        o_tx_data[l] <= ctl_build(l, code, good_field, session, next_seq, 8'd128, 8'd128,
                                    SNOOP_LIMIT_CODE);
      else o_tx_data[l] <= prbs_tab[l][tx_pos-2];
    end
    tx_pos = (tx_pos + 1) % 16;
    if (tx_pos == 0) begin
      if (st == P_MAP) begin
        map_blocks++;
        map_sent++;
      end
      if (tx_go_block) begin
        tx_flits = 1;
        tx_go_block = 0;
        tx_beat = 0;
        tx_half = 0;
      end
    end
  endtask

  always @(posedge clk) begin
    bit ctl_seen;
    ctl_fields_t ctl;
    int count;
    // Hold the partner in reset, silent on every lane, while asked
    if (!rst_n || hold) begin
      st = P_TRAIN;
      session = 0;
      resumed = 0;
      attempt = 0;
      train_blocks = 0;
      skip = 8;
      x4 = 0;
      upper = 0;
      good_frozen = '0;
      tx_flits = 0;
      tx_go_block = 0;
      stop_req = 0;
      tx_pos = 0;
      tx_beat = 0;
      tx_half = 0;
      tx_idle = 0;
      locked_once = 0;
      tx_seq = 0;
      last_ctl_cycle = 0;
      next_seq = 0;
      rx_beat = 0;
      rx_half = 0;
      hdr_good = 0;
      crc1_fails = 0;
      bucket = 0;
      leak_count = 0;
      good_flits = 0;
      bad_flits = 0;
      order_errors = 0;
      retrains = 0;
      sent_flits = 0;
      active = 0;
      retrain_pending = 0;
      protocol_errors = 0;
      map_blocks = 0;
      real_map_cycle = 0;
      cycle = 0;
      config_resume = -1;
      map_retries = 0;
      map_sent = 0;
      map_retry = 0;
      realign();
      o_tx_valid <= '0;
      o_tx_data  <= '0;
    end else begin
      cycle++;
      receive(ctl_seen, ctl);

      // Count TRAIN blocks as their control words arrive, once per block over the skew
      if (st == P_TRAIN && ctl_seen && cycle - last_ctl_cycle > 4) begin
        train_blocks++;
        last_ctl_cycle = cycle;
      end
      if (force_retrain) retrain_pending = 1;
      if (forget_session) begin
        session = 0;
        retrain_pending = 1;
      end

      // Step the training states
      attempt++;
      case (st)
        P_TRAIN: begin
          if (good_mask() == 9'h1FF || train_blocks >= 64) begin
            good_frozen = good_mask();
            st = P_MAP;
          end
        end
        P_MAP: begin
          if (ctl_seen && ctl.state >= CS_MAP && !stall_map && !map_retry) begin
            count = width_rule(~(good_frozen & ctl.rx_good), skip, x4, upper);
            if (count < 3) begin
              st = P_CONFIG;
            end else if (session) begin
              st = P_FAILED;
            end else begin
              map_retry = 1;
            end
          end
          // Without a session, start again once a whole MAP block has gone out
          if (map_retry && map_sent >= 2) begin
            map_retries++;
            start_training();
          end
        end
        P_CONFIG: begin
          if (ctl_seen && ctl.state >= CS_CONFIG) begin
            chip = ctl;
            st   = P_READY;
          end
        end
        P_READY: begin
          if (ctl_seen && ctl.state >= CS_READY) begin
            st = P_GOING;
            resumed = session && chip.resume;
            if (resumed) begin
              tx_seq = chip.next_seq;
            end else begin
              session  = 0;
              tx_seq   = 0;
              next_seq = 0;
            end
          end
        end
        P_GOING: begin
          if (tx_flits && rx_flits) begin
            st = P_ACTIVE;
            active = 1;
          end
        end
        P_ACTIVE: begin
          leak_count++;
          if (leak_count == BUCKET_LEAK) begin
            leak_count = 0;
            if (bucket > 0) bucket--;
          end
          if (crc1_fails >= 4 || bucket > BUCKET_THRESH || retrain_pending) begin
            retrains++;
            retrain_pending = 0;
            start_training();
          end
        end
        default: ;
      endcase
      if (st >= P_TRAIN && st <= P_GOING && attempt > train_timeout) begin
        retrains++;
        start_training();
      end

      if (i_tx_ready || !(|o_tx_valid)) transmit();
    end
  end

endmodule
