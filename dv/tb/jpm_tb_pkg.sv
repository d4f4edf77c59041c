// Testbench formats and link functions

package jpm_tb_pkg;

  // Block and link sizes
  localparam int TB_HOSTS = 4;
  localparam int TB_LANES = 9;
  localparam int TB_SPARE_LANE = 8;
  localparam int TB_LANE_W = 64;
  localparam int TB_BEAT_W = 512;
  localparam int TB_FLIT_W = 2048;
  localparam int TB_FLIT_BEATS = 4;
  localparam int TB_HDR_SLOTS = 6;
  localparam int TB_DATA_SLOTS = 3;
  localparam int TB_CRC2_LO = 1984;
  localparam int TB_PHY_LATENCY = 40;
  localparam int TB_MAX_SKEW = 96;
  // A lane toward the block may arrive later than that, as long as every lane
  // stays within TB_MAX_SKEW of the earliest
  localparam int TB_MAX_DELAY = 192;

  // Flit types and ack statuses
  localparam bit [1:0] TB_FLIT_IDLE = 2'd0;
  localparam bit [1:0] TB_FLIT_DATA = 2'd1;
  localparam bit [1:0] TB_ACK_GOOD = 2'd0;
  localparam bit [1:0] TB_ACK_ERROR = 2'd1;
  localparam bit [1:0] TB_ACK_IGNORED = 2'd2;

  // Opcodes and response statuses
  localparam bit [3:0] TB_OP_EMPTY = 4'd0;
  localparam bit [3:0] TB_OP_RD_REQ = 4'd1;
  localparam bit [3:0] TB_OP_WR_FULL = 4'd2;
  localparam bit [3:0] TB_OP_WR_PART = 4'd3;
  localparam bit [3:0] TB_OP_RD_OWN = 4'd4;
  localparam bit [3:0] TB_OP_WB = 4'd5;
  localparam bit [3:0] TB_OP_BI_RSP = 4'd6;
  localparam bit [3:0] TB_OP_BI_RSP_DATA = 4'd7;
  localparam bit [3:0] TB_OP_CPL = 4'd8;
  localparam bit [3:0] TB_OP_RD_DATA = 4'd9;
  localparam bit [3:0] TB_OP_BI_SNP = 4'd10;
  localparam bit [1:0] TB_ST_OK = 2'd0;
  localparam bit [1:0] TB_ST_ERROR = 2'd1;
  localparam bit [1:0] TB_ST_POISON = 2'd2;

  // Training
  localparam bit [63:0] TB_MARKER = 64'h9E3779B97F4A7C15;
  localparam int TB_BLOCK_WORDS = 16;
  localparam int TB_PRBS_WORDS = 14;
  localparam int TB_CLEAN_BLOCKS = 4;
  localparam int TB_TRAIN_BLOCKS = 64;
  localparam bit [2:0] TB_TS_TRAIN = 3'd0;
  localparam bit [2:0] TB_TS_MAP = 3'd1;
  localparam bit [2:0] TB_TS_CONFIG = 3'd2;
  localparam bit [2:0] TB_TS_READY = 3'd3;
  localparam bit [2:0] TB_TS_GO = 3'd4;

  // Credits and link defaults
  localparam int TB_CHIP_CREDIT_A = 128;
  localparam int TB_CHIP_CREDIT_B = 96;
  localparam int TB_CHIP_CREDIT_C = 16;
  localparam int TB_SNOOP_IDS = 32;
  localparam int TB_HOST_CREDIT_MAX = 128;
  localparam int TB_REPLAY_WINDOW = 64;
  localparam int TB_BUCKET_LEAK = 256;
  localparam int TB_BUCKET_THRESH = 8;
  localparam int TB_RETRAIN_LEAK = 1048576;
  localparam int TB_RETRAIN_THRESH = 4;
  localparam int TB_TRAIN_TIMEOUT = 16384;
  localparam int TB_REPLAY_TIMEOUT = 512;
  localparam int TB_CRC1_FAIL_RETRAIN = 4;
  localparam int TB_FAIL_STOP_LIMIT = 64;
  localparam int TB_LATENCY_LIMIT = 48;

  // Polynomials
  localparam bit [15:0] TB_CRC16_POLY = 16'h1021;
  localparam bit [15:0] TB_CRC1_INIT = 16'hFFFF;
  localparam bit [15:0] TB_CTRL_CRC_INIT = 16'h0000;
  localparam bit [63:0] TB_CRC64_POLY = 64'h42F0E1EBA9EA3693;

  typedef bit [TB_FLIT_W-1:0] tb_flit_t;
  typedef bit [TB_LANES-1:0][TB_LANE_W-1:0] tb_lanes_t;

  typedef struct packed {
    bit [15:0] crc1;
    bit [3:0]  reserved;
    bit [7:0]  credit_c;
    bit [7:0]  credit_b;
    bit [7:0]  credit_a;
    bit [1:0]  ack_status;
    bit [7:0]  ack_seq;
    bit [7:0]  seq;
    bit [1:0]  kind;
  } tb_flit_hdr_t;

  typedef struct packed {
    bit [39:0] addr;
    bit [9:0]  reserved;
    bit [1:0]  status;
    bit [7:0]  tag;
    bit [3:0]  opcode;
  } tb_slot_t;

  typedef struct packed {
    bit [15:0] crc;
    bit [6:0]  credit_c;
    bit [7:0]  credit_b;
    bit [7:0]  credit_a;
    bit [7:0]  next_seq;
    bit        resume;
    bit [8:0]  rx_good;
    bit [2:0]  state;
    bit [3:0]  lane;
  } tb_ctrl_t;

  // Transactions
  typedef enum {
    TB_RD,
    TB_WR_FULL,
    TB_WR_PART,
    TB_RD_OWN,
    TB_WB
  } tb_req_op_e;

  typedef struct {
    tb_req_op_e op;
    bit [7:0]   tag;
    bit [39:0]  addr;
    bit [511:0] data;
    bit [63:0]  mask;
    longint     t_issue;
  } tb_req_t;

  typedef enum {
    TB_CPL,
    TB_RD_DATA
  } tb_rsp_op_e;

  typedef struct {
    tb_rsp_op_e op;
    bit [7:0]   tag;
    bit [1:0]   status;
    bit [511:0] data;
    longint     t_req_pin;
    longint     t_rsp_pin;
  } tb_rsp_t;

  // One message of a flit, the mask only for WR_PART
  typedef struct {
    bit [3:0]   opcode;
    bit [7:0]   tag;
    bit [1:0]   status;
    bit [39:0]  addr;
    bit [63:0]  mask;
    bit [511:0] data;
  } tb_msg_t;

  // Width and steering chosen from the bad lanes
  typedef struct {
    bit ok;
    int width;
    int skip;
    int half;
  } tb_steer_t;

  // CRC-16, bit-serial from bit 0 upward
  function automatic bit [15:0] tb_crc16(input bit [47:0] message, input bit [15:0] init = TB_CRC1_INIT);
    bit [15:0] crc = init;
    for (int i = 0; i < 48; i++) begin
      bit feedback = message[i] ^ crc[15];
      crc = crc << 1;
      if (feedback) crc ^= TB_CRC16_POLY;
    end
    return crc;
  endfunction

  // CRC-64, bit-serial reference
  function automatic bit [63:0] tb_crc64_serial(input bit [TB_CRC2_LO-1:0] message);
    bit [63:0] crc = '1;
    for (int i = 0; i < TB_CRC2_LO; i++) begin
      bit feedback = message[i] ^ crc[63];
      crc = crc << 1;
      if (feedback) crc ^= TB_CRC64_POLY;
    end
    return crc;
  endfunction

  bit [63:0] crc64_table[256];
  bit [7:0] byte_reverse[256];
  bit crc64_table_ready = 1'b0;

  // Build the byte table from the serial step
  function automatic void tb_crc64_init();
    for (int value = 0; value < 256; value++) begin
      bit [63:0] crc = 64'(value) << 56;
      bit [7:0] forward = 8'(value);
      for (int step = 0; step < 8; step++) begin
        bit feedback = crc[63];
        crc = crc << 1;
        if (feedback) crc ^= TB_CRC64_POLY;
      end
      crc64_table[value] = crc;
      for (int b = 0; b < 8; b++) byte_reverse[value][7-b] = forward[b];
    end
    crc64_table_ready = 1'b1;
  endfunction

  // CRC-64, a byte per step, equal to the serial form
  function automatic bit [63:0] tb_crc64(input bit [TB_CRC2_LO-1:0] message);
    bit [63:0] crc = '1;
    if (!crc64_table_ready) tb_crc64_init();
    for (int i = 0; i < TB_CRC2_LO / 8; i++) begin
      bit [7:0] index = crc[63:56] ^ byte_reverse[message[8*i+:8]];
      crc = (crc << 8) ^ crc64_table[index];
    end
    return crc;
  endfunction

  // Compare the two CRC-64 forms on random flits
  function automatic bit tb_crc_selftest(input int count);
    for (int n = 0; n < count; n++) begin
      bit [TB_CRC2_LO-1:0] message;
      for (int w = 0; w < TB_CRC2_LO / 32; w++) message[32*w+:32] = $urandom();
      if (n == 0) message = '0;
      if (tb_crc64(message) != tb_crc64_serial(message)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // PRBS-23 words of one lane
  bit [63:0] prbs_words[TB_LANES][TB_PRBS_WORDS];
  bit prbs_ready = 1'b0;

  function automatic void tb_prbs_init();
    for (int lane = 0; lane < TB_LANES; lane++) begin
      bit [22:0] state = 23'h400000 | 23'(lane + 1);
      for (int w = 0; w < TB_PRBS_WORDS; w++) begin
        for (int b = 0; b < 64; b++) begin
          bit next = state[22] ^ state[17];
          state = {state[21:0], next};
          prbs_words[lane][w][b] = next;
        end
      end
    end
    prbs_ready = 1'b1;
  endfunction

  function automatic bit [63:0] tb_prbs_word(input int lane, input int word);
    if (!prbs_ready) tb_prbs_init();
    return prbs_words[lane][word];
  endfunction

  // Training block word of a lane
  function automatic bit [63:0] tb_block_word(input int lane, input int word, input bit [63:0] control);
    if (word == 0) return TB_MARKER;
    if (word == 1) return control;
    return tb_prbs_word(lane, word - 2);
  endfunction

  // Control word with its CRC
  function automatic bit [63:0] tb_ctrl_word(input int lane, input bit [2:0] state,
                                             input bit [8:0] rx_good, input bit resume,
                                             input bit [7:0] next_seq, input bit [7:0] credit_a,
                                             input bit [7:0] credit_b, input bit [6:0] credit_c = '0);
    tb_ctrl_t control = '0;
    bit [63:0] raw;
    control.lane = 4'(lane);
    control.state = state;
    control.rx_good = rx_good;
    control.resume = resume;
    control.next_seq = next_seq;
    control.credit_a = credit_a;
    control.credit_b = credit_b;
    control.credit_c = credit_c;
    raw = 64'(control);
    control.crc = tb_crc16(raw[47:0], TB_CTRL_CRC_INIT);
    return 64'(control);
  endfunction

  function automatic bit tb_ctrl_valid(input bit [63:0] word, input int lane);
    tb_ctrl_t control = tb_ctrl_t'(word);
    return control.crc == tb_crc16(word[47:0], TB_CTRL_CRC_INIT) && control.lane == 4'(lane);
  endfunction

  // Width rule
  function automatic tb_steer_t tb_width_rule(input bit [8:0] bad);
    tb_steer_t steer;
    int count = $countones(bad);
    int lower = -1;
    int higher = -1;
    for (int lane = 0; lane < TB_LANES; lane++) begin
      if (bad[lane]) begin
        if (lower < 0) lower = lane;
        else if (higher < 0) higher = lane;
      end
    end
    steer.ok = count <= 2;
    steer.width = count == 2 ? 4 : 8;
    steer.skip = count == 0 ? TB_SPARE_LANE : count == 1 ? lower : higher;
    steer.half = count == 2 && lower < 4 ? 1 : 0;
    return steer;
  endfunction

  // Physical lane of a logical lane
  function automatic int tb_phys_lane(input int logical, input int skip);
    return logical < skip ? logical : logical + 1;
  endfunction

  function automatic bit tb_is_request(input bit [3:0] opcode);
    return opcode == TB_OP_RD_REQ || opcode == TB_OP_WR_FULL || opcode == TB_OP_WR_PART ||
        opcode == TB_OP_RD_OWN || opcode == TB_OP_WB;
  endfunction

  // Snoop answers, which take no tag and get no response
  function automatic bit tb_is_answer(input bit [3:0] opcode);
    return opcode == TB_OP_BI_RSP || opcode == TB_OP_BI_RSP_DATA;
  endfunction

  function automatic bit tb_has_data(input bit [3:0] opcode);
    return opcode == TB_OP_WR_FULL || opcode == TB_OP_WR_PART || opcode == TB_OP_RD_DATA ||
        opcode == TB_OP_WB || opcode == TB_OP_BI_RSP_DATA;
  endfunction

  function automatic int tb_msg_slots(input bit [3:0] opcode);
    return opcode == TB_OP_WR_PART ? 2 : 1;
  endfunction

  // Header with CRC1
  function automatic tb_flit_hdr_t tb_seal_header(input tb_flit_hdr_t header);
    bit [63:0] raw = 64'(header);
    header.crc1 = tb_crc16(raw[47:0]);
    return header;
  endfunction

  function automatic bit tb_crc1_good(input tb_flit_t flit);
    return flit[63:48] == tb_crc16(flit[47:0]);
  endfunction

  function automatic bit tb_crc2_good(input tb_flit_t flit);
    return flit[TB_FLIT_W-1:TB_CRC2_LO] == tb_crc64(flit[TB_CRC2_LO-1:0]);
  endfunction

  // Place a header and both CRCs into a flit body
  function automatic tb_flit_t tb_seal_flit(input tb_flit_t body, input tb_flit_hdr_t header);
    tb_flit_t flit = body;
    flit[63:0] = 64'(tb_seal_header(header));
    flit[TB_FLIT_W-1:TB_CRC2_LO] = tb_crc64(flit[TB_CRC2_LO-1:0]);
    return flit;
  endfunction

  // Message body of a flit, header and CRC2 left zero
  function automatic tb_flit_t tb_pack_body(input tb_msg_t messages[$]);
    tb_flit_t body = '0;
    int slot = 0;
    int data_slot = 0;
    foreach (messages[i]) begin
      tb_slot_t header = '0;
      header.opcode = messages[i].opcode;
      header.tag = messages[i].tag;
      header.status = messages[i].status;
      header.addr = messages[i].addr;
      body[64+64*slot+:64] = 64'(header);
      slot++;
      if (messages[i].opcode == TB_OP_WR_PART) begin
        body[64+64*slot+:64] = messages[i].mask;
        slot++;
      end
      // Leave out a data line past the third, which a malformed flit of four
      // data-bearing headers has no room for. Its write would run past the flit.
      if (tb_has_data(messages[i].opcode) && data_slot < TB_DATA_SLOTS) begin
        body[448+512*data_slot+:512] = messages[i].data;
        data_slot++;
      end
    end
    return body;
  endfunction

  // Unpack the slots of a flit and check the slot rules. Returns an empty
  // string when the flit is well formed.
  function automatic string tb_unpack_body(input tb_flit_t flit, input bit from_host,
                                           output tb_msg_t messages[$]);
    int slot = 0;
    int data_slot = 0;
    bit ended = 1'b0;
    messages = {};
    while (slot < TB_HDR_SLOTS) begin
      tb_slot_t header = tb_slot_t'(flit[64+64*slot+:64]);
      tb_msg_t message;
      if (header.opcode == TB_OP_EMPTY) begin
        if (64'(header) != '0) return $sformatf("EMPTY slot %0d has nonzero bits", slot);
        ended = 1'b1;
        slot++;
        continue;
      end
      if (ended) return $sformatf("slot %0d follows an EMPTY slot", slot);
      if (from_host && !tb_is_request(header.opcode) && !tb_is_answer(header.opcode))
        return $sformatf("opcode %0d in slot %0d", header.opcode, slot);
      if (!from_host && header.opcode != TB_OP_CPL && header.opcode != TB_OP_RD_DATA &&
          header.opcode != TB_OP_BI_SNP)
        return $sformatf("opcode %0d in slot %0d", header.opcode, slot);
      if (header.reserved != '0) return $sformatf("reserved bits in slot %0d", slot);
      if (from_host && header.status != '0) return $sformatf("status in request slot %0d", slot);
      if (from_host && tb_is_answer(header.opcode) && header.addr != '0)
        return $sformatf("address in snoop answer slot %0d", slot);
      if (!from_host && header.opcode == TB_OP_BI_SNP && header.status != '0)
        return $sformatf("status in BI_SNP slot %0d", slot);
      if (!from_host && header.status > TB_ST_POISON)
        return $sformatf("status %0d in slot %0d", header.status, slot);
      if (!from_host && header.opcode != TB_OP_BI_SNP && header.addr != '0)
        return $sformatf("address in response slot %0d", slot);
      message = '{
          opcode: header.opcode,
          tag: header.tag,
          status: header.status,
          addr: header.addr,
          mask: '1,
          data: '0
      };
      if (header.opcode == TB_OP_WR_PART) begin
        if (slot == TB_HDR_SLOTS - 1) return "WR_PART in the last slot";
        message.mask = flit[64+64*(slot+1)+:64];
        slot++;
      end
      if (tb_has_data(header.opcode)) begin
        if (data_slot == TB_DATA_SLOTS) return "more than three data-bearing messages";
        message.data = flit[448+512*data_slot+:512];
        data_slot++;
      end
      messages.push_back(message);
      slot++;
    end
    return "";
  endfunction

  // Header rules that make a flit malformed
  function automatic string tb_check_header(input tb_flit_hdr_t header);
    if (header.kind > TB_FLIT_DATA) return $sformatf("flit type %0d", header.kind);
    if (header.ack_status > TB_ACK_IGNORED) return "ack status 3";
    if (header.reserved != '0) return "reserved header bits";
    return "";
  endfunction

  // Modulo-256 distance from a to b
  function automatic int tb_seq_diff(input bit [7:0] b, input bit [7:0] a);
    return int'(8'(b - a));
  endfunction

  function automatic string tb_msg_name(input bit [3:0] opcode);
    case (opcode)
      TB_OP_EMPTY: return "EMPTY";
      TB_OP_RD_REQ: return "RD_REQ";
      TB_OP_WR_FULL: return "WR_FULL";
      TB_OP_WR_PART: return "WR_PART";
      TB_OP_RD_OWN: return "RD_OWN";
      TB_OP_WB: return "WB";
      TB_OP_BI_RSP: return "BI_RSP";
      TB_OP_BI_RSP_DATA: return "BI_RSP_DATA";
      TB_OP_CPL: return "CPL";
      TB_OP_RD_DATA: return "RD_DATA";
      TB_OP_BI_SNP: return "BI_SNP";
      default: return $sformatf("opcode%0d", opcode);
    endcase
  endfunction

endpackage
