// Message unpack and request checks

module jpm_msg_rx
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,
    input logic i_fresh,

    // Released flits
    input logic       i_flit_valid,
    input flit_body_t i_flit,

    // Read-request and chip class-C credits returned so far
    input cred_t i_credit_a,
    input cred_t i_credit_c,

    // Tags whose response was packed
    input logic i_tag_clear_valid,
    input tag_t i_tag_clear,

    // WDB free list, entries from its head
    input  wdb_idx_t [LINES_PER_FLIT-1:0] i_free_slot,
    input  logic     [     WDB_IDX_W-1:0] i_free_count,
    output logic     [               1:0] o_alloc_count,

    // Snoop data slots, lowest free first
    input  snoop_slot_t [LINES_PER_FLIT-1:0] i_snoop_free_slot,
    output logic        [               1:0] o_snoop_alloc_count,

    // WDB writes
    output logic     o_wdb_we,
    output wdb_idx_t o_wdb_slot,
    output line_t    o_wdb_line,
    output mask_t    o_wdb_mask,

    // Ingress pushes, two per cycle in order
    output logic     [1:0] o_push,
    output ing_req_t [1:0] o_push_req,

    // Snoop answers, after their line is in the WDB
    output logic       o_ans_valid,
    output snoop_ans_t o_ans,
    output logic       o_ans_pending,
    output logic       o_credit_c_full,

    // Failures
    output logic o_malformed,
    output logic o_credit_overrun,
    output logic o_live_tag
);

  localparam int REQ_CNT_W = $clog2(SLOTS_PER_FLIT + 1);
  localparam int DATA_IDX_W = $clog2(LINES_PER_FLIT);
  localparam int DATA_CNT_W = $clog2(LINES_PER_FLIT + 1);
  localparam int NUM_TAGS = 1 << TAG_W;
  localparam int ANS_DEPTH = SNOOP_CREDITS;
  localparam int ANS_PTR_W = $clog2(ANS_DEPTH);

  typedef struct packed {
    req_op_e               op;
    tag_t                  tag;
    haddr_t                addr;
    logic [DATA_IDX_W-1:0] data_index;  // write slot among the flit's write requests
  } stage_req_t;

  typedef struct packed {
    tag_t                  id;
    logic                  data;
    logic [DATA_IDX_W-1:0] data_index;  // snoop data slot among the flit's BI_RSP_DATA
  } stage_ans_t;

  // Where a staged line goes
  typedef struct packed {
    logic                  snoop;
    logic [DATA_IDX_W-1:0] index;
  } line_dst_t;

  // Decoded flit
  logic [SLOTS_PER_FLIT-1:0] is_start;
  logic [SLOTS_PER_FLIT-1:0] is_write;
  logic [SLOTS_PER_FLIT-1:0] is_answer;
  logic [SLOTS_PER_FLIT-1:0][REQ_CNT_W-1:0] ans_index;
  logic [SLOTS_PER_FLIT-1:0][DATA_CNT_W-1:0] wreq_index;
  logic [SLOTS_PER_FLIT-1:0][DATA_CNT_W-1:0] sdata_index;
  logic [SLOTS_PER_FLIT-1:0] is_live;
  logic [SLOTS_PER_FLIT-1:0][REQ_CNT_W-1:0] req_index;
  logic [SLOTS_PER_FLIT-1:0][DATA_CNT_W-1:0] data_index;
  logic decode_malformed;
  logic [REQ_CNT_W-1:0] decode_reqs;
  logic [REQ_CNT_W-1:0] decode_reads;
  logic [DATA_CNT_W-1:0] decode_writes;
  logic [DATA_CNT_W-1:0] decode_wreqs;
  logic [DATA_CNT_W-1:0] decode_sdata;
  logic [REQ_CNT_W-1:0] decode_answers;
  stage_req_t [SLOTS_PER_FLIT-1:0] decode_req;
  stage_ans_t [SLOTS_PER_FLIT-1:0] decode_ans;
  logic [LINES_PER_FLIT-1:0][DATA_IDX_W-1:0] line_of_wreq;
  logic [LINES_PER_FLIT-1:0][DATA_IDX_W-1:0] line_of_sdata;
  logic [LINES_PER_FLIT-1:0][DATA_IDX_W-1:0] decode_order;
  mask_t [LINES_PER_FLIT-1:0] decode_mask;

  // Staged flit
  logic stage_valid_r;
  logic stage_malformed_r;
  logic stage_live_r;
  logic [REQ_CNT_W-1:0] stage_reqs_r;
  logic [REQ_CNT_W-1:0] stage_reads_r;
  logic [DATA_CNT_W-1:0] stage_writes_r;
  logic [DATA_CNT_W-1:0] stage_wreqs_r;
  logic [DATA_CNT_W-1:0] stage_sdata_r;
  logic [REQ_CNT_W-1:0] stage_answers_r;
  stage_req_t [SLOTS_PER_FLIT-1:0] stage_req_r;
  stage_ans_t [SLOTS_PER_FLIT-1:0] stage_ans_r;
  line_t [LINES_PER_FLIT-1:0] stage_line_r;
  mask_t [LINES_PER_FLIT-1:0] stage_mask_r;

  // Commit and drain
  logic commit;
  logic credit_over;
  cred_t reads_outstanding;
  cred_t reads_received_r;
  logic [NUM_TAGS-1:0] tag_live_r;
  logic [NUM_TAGS-1:0] tag_live_nxt;
  wdb_idx_t [LINES_PER_FLIT-1:0] slot_r;
  wdb_idx_t [LINES_PER_FLIT-1:0] slot_now;
  snoop_slot_t [LINES_PER_FLIT-1:0] snoop_slot_r;
  snoop_slot_t [LINES_PER_FLIT-1:0] snoop_slot_now;
  line_dst_t write_dst;

  // Chip class C
  logic credit_c_over;
  cred_t answers_outstanding;
  cred_t answers_received_r;

  // Answer queue
  snoop_ans_t [SLOTS_PER_FLIT-1:0] ans_new;
  snoop_ans_t [ANS_DEPTH-1:0] ans_q_r;
  logic [ANS_PTR_W-1:0] ans_head_r;
  logic [ANS_PTR_W-1:0] ans_tail_r;
  logic [ANS_PTR_W:0] ans_count_r;
  logic [REQ_CNT_W-1:0] ans_push;
  logic ans_pop;
  logic [WDB_SNOOP_SLOTS-1:0] unwritten_r;
  logic [WDB_SNOOP_SLOTS-1:0] unwritten_set;
  logic [WDB_SNOOP_SLOTS-1:0] unwritten_clear;
  logic [REQ_CNT_W-1:0] drain_base;
  logic [REQ_CNT_W-1:0] drain_left;
  logic [REQ_CNT_W-1:0] drain_base_r;
  logic [REQ_CNT_W-1:0] drain_left_r;
  logic [DATA_CNT_W-1:0] write_base;
  logic [DATA_CNT_W-1:0] write_left;
  logic [DATA_CNT_W-1:0] write_base_r;
  logic [LINES_PER_FLIT-1:0] write_sel_r;
  logic [DATA_CNT_W-1:0] write_left_r;
  logic write_index;

  // Walk the header slots
  always_comb begin
    logic after_empty;
    logic mask_next;
    logic [REQ_CNT_W-1:0] starts;
    logic [REQ_CNT_W-1:0] reads;
    logic [REQ_CNT_W-1:0] writes;
    logic [REQ_CNT_W-1:0] wreqs;
    logic [REQ_CNT_W-1:0] sdata;
    logic [REQ_CNT_W-1:0] answers;
    msg_hdr_t slot;

    after_empty = 1'b0;
    mask_next = 1'b0;
    starts = '0;
    reads = '0;
    writes = '0;
    wreqs = '0;
    sdata = '0;
    answers = '0;
    decode_malformed = 1'b0;
    is_start = '0;
    is_write = '0;
    is_answer = '0;
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      slot = i_flit.hdr[index];
      req_index[index] = starts;
      data_index[index] = DATA_CNT_W'(writes);
      ans_index[index] = answers;
      wreq_index[index] = DATA_CNT_W'(wreqs);
      sdata_index[index] = DATA_CNT_W'(sdata);
      if (mask_next) begin
        mask_next = 1'b0;
      end else if (slot == '0) begin
        after_empty = 1'b1;
      end else begin
        if (after_empty || slot.status != '0 || slot.reserved != '0) begin
          decode_malformed = 1'b1;
        end
        case (slot.opcode)
          OP_RD_REQ, OP_RD_OWN: begin
            is_start[index] = 1'b1;
            reads++;
          end
          OP_WR_FULL, OP_WB: begin
            is_start[index] = 1'b1;
            is_write[index] = 1'b1;
            writes++;
            wreqs++;
          end
          OP_WR_PART: begin
            is_start[index] = 1'b1;
            is_write[index] = 1'b1;
            writes++;
            wreqs++;
            mask_next = 1'b1;
            if (index == SLOTS_PER_FLIT - 1) begin
              decode_malformed = 1'b1;
            end
          end
          OP_BI_RSP: begin
            is_answer[index] = 1'b1;
            answers++;
          end
          OP_BI_RSP_DATA: begin
            is_answer[index] = 1'b1;
            answers++;
            writes++;
            sdata++;
          end
          default: decode_malformed = 1'b1;
        endcase
        if (is_answer[index] && slot.addr != '0) begin
          decode_malformed = 1'b1;
        end
        if (is_start[index]) begin
          starts++;
        end
      end
    end
    if (writes > REQ_CNT_W'(LINES_PER_FLIT)) begin
      decode_malformed = 1'b1;
    end
    decode_reqs   = starts;
    decode_reads  = reads;
    decode_writes = DATA_CNT_W'(writes);
    decode_wreqs = DATA_CNT_W'(wreqs);
    decode_sdata = DATA_CNT_W'(sdata);
    decode_answers = answers;
  end

  // Compact requests and masks into arrival order
  always_comb begin
    decode_req  = '0;
    decode_ans  = '0;
    line_of_wreq = '0;
    line_of_sdata = '0;
    decode_mask = '1;
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      if (is_start[index]) begin
        decode_req[req_index[index]].tag = i_flit.hdr[index].tag;
        decode_req[req_index[index]].addr = i_flit.hdr[index].addr;
        decode_req[req_index[index]].data_index = DATA_IDX_W'(wreq_index[index]);
        case (i_flit.hdr[index].opcode)
          OP_WR_FULL: decode_req[req_index[index]].op = REQ_WR_FULL;
          OP_WR_PART: decode_req[req_index[index]].op = REQ_WR_PART;
          OP_RD_OWN: decode_req[req_index[index]].op = REQ_RD_OWN;
          OP_WB: decode_req[req_index[index]].op = REQ_WB;
          default: decode_req[req_index[index]].op = REQ_RD;
        endcase
      end
      if (is_answer[index]) begin
        decode_ans[ans_index[index]].id = i_flit.hdr[index].tag;
        decode_ans[ans_index[index]].data = i_flit.hdr[index].opcode == OP_BI_RSP_DATA;
        decode_ans[ans_index[index]].data_index = DATA_IDX_W'(sdata_index[index]);
      end
      if (is_write[index] && wreq_index[index] < DATA_CNT_W'(LINES_PER_FLIT)) begin
        line_of_wreq[DATA_IDX_W'(wreq_index[index])] = DATA_IDX_W'(data_index[index]);
      end
      if (is_answer[index] && i_flit.hdr[index].opcode == OP_BI_RSP_DATA &&
          sdata_index[index] < DATA_CNT_W'(LINES_PER_FLIT)) begin
        line_of_sdata[DATA_IDX_W'(sdata_index[index])] = DATA_IDX_W'(data_index[index]);
      end
      if (is_write[index] && i_flit.hdr[index].opcode == OP_WR_PART &&
          index < SLOTS_PER_FLIT - 1 && data_index[index] < DATA_CNT_W'(LINES_PER_FLIT)) begin
        decode_mask[DATA_IDX_W'(data_index[index])] = i_flit.hdr[(index+1)%SLOTS_PER_FLIT];
      end
    end
  end

  // Stage the lines of write requests first, then the snoop data. A write request then
  // never has its line written later than the cycle it leaves for translation, as
  // without snoop data, and each answer waits for its own line.
  always_comb begin
    logic [DATA_CNT_W-1:0] snoop_index;
    for (int position = 0; position < LINES_PER_FLIT; position++) begin
      snoop_index = DATA_CNT_W'(position) - decode_wreqs;
      if (DATA_CNT_W'(position) < decode_wreqs) begin
        decode_order[position] = line_of_wreq[position];
      end else begin
        case (snoop_index)
          DATA_CNT_W'(0): decode_order[position] = line_of_sdata[0];
          DATA_CNT_W'(1): decode_order[position] = line_of_sdata[1];
          default: decode_order[position] = line_of_sdata[2];
        endcase
      end
    end
  end

  // Look up live tags, including earlier requests of the same flit
  always_comb begin
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      is_live[index] = is_start[index] && tag_live_r[i_flit.hdr[index].tag];
      for (int earlier = 0; earlier < index; earlier++) begin
        if (is_start[index] && is_start[earlier] &&
            i_flit.hdr[earlier].tag == i_flit.hdr[index].tag) begin
          is_live[index] = 1'b1;
        end
      end
    end
  end

  // Stage the decoded flit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= i_flit_valid && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_flit_valid) begin
      stage_malformed_r <= decode_malformed;
      stage_live_r <= |is_live;
      stage_reqs_r <= decode_reqs;
      stage_reads_r <= decode_reads;
      stage_writes_r <= decode_writes;
      stage_wreqs_r <= decode_wreqs;
      stage_sdata_r <= decode_sdata;
      stage_answers_r <= decode_answers;
      stage_req_r <= decode_req;
      stage_ans_r <= decode_ans;
      for (int position = 0; position < LINES_PER_FLIT; position++) begin
        case (decode_order[position])
          DATA_IDX_W'(0): begin
            stage_line_r[position] <= i_flit.data[0];
            stage_mask_r[position] <= decode_mask[0];
          end
          DATA_IDX_W'(1): begin
            stage_line_r[position] <= i_flit.data[1];
            stage_mask_r[position] <= decode_mask[1];
          end
          default: begin
            stage_line_r[position] <= i_flit.data[2];
            stage_mask_r[position] <= decode_mask[2];
          end
        endcase
      end
    end
  end

  // Check credits and tags of the staged flit
  assign reads_outstanding = reads_received_r - i_credit_a;
  assign answers_outstanding = answers_received_r - i_credit_c;
  assign credit_c_over = 9'(answers_outstanding) + 9'(stage_answers_r) > 9'(SNOOP_CREDITS);
  assign credit_over = (9'(reads_outstanding) + 9'(stage_reads_r) > 9'(RDREQ_CREDITS)) ||
      (WDB_IDX_W'(stage_wreqs_r) > i_free_count) || credit_c_over;

  assign o_malformed = stage_valid_r && stage_malformed_r;
  assign o_credit_overrun = stage_valid_r && !stage_malformed_r && credit_over;
  assign o_live_tag = stage_valid_r && !stage_malformed_r && !credit_over && stage_live_r;
  assign commit = stage_valid_r && !stage_malformed_r && !credit_over && !stage_live_r && !i_stop;
  assign o_alloc_count = commit ? 2'(stage_wreqs_r) : 2'd0;
  assign o_snoop_alloc_count = commit ? 2'(stage_sdata_r) : 2'd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_received_r <= '0;
      answers_received_r <= '0;
    end else if (i_fresh) begin
      reads_received_r <= '0;
      answers_received_r <= '0;
    end else if (commit) begin
      reads_received_r <= reads_received_r + CRED_W'(stage_reads_r);
      answers_received_r <= answers_received_r + CRED_W'(stage_answers_r);
    end
  end

  assign o_credit_c_full = 32'(answers_outstanding) == SNOOP_CREDITS;

  // Mark tags live on commit, clear them as responses are packed
  always_comb begin
    tag_live_nxt = tag_live_r;
    if (i_tag_clear_valid) begin
      tag_live_nxt[i_tag_clear] = 1'b0;
    end
    if (commit) begin
      for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
        if (REQ_CNT_W'(index) < stage_reqs_r) begin
          tag_live_nxt[stage_req_r[index].tag] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_live_r <= '0;
    end else begin
      tag_live_r <= tag_live_nxt;
    end
  end

  // Take the WDB slots from the free list head on commit
  assign slot_now = commit ? i_free_slot : slot_r;

  assign snoop_slot_now = commit ? i_snoop_free_slot : snoop_slot_r;

  always_ff @(posedge i_clk) begin
    if (commit) begin
      slot_r <= i_free_slot;
      snoop_slot_r <= i_snoop_free_slot;
    end
  end

  // Drain two requests per cycle into the ingress queue
  assign drain_base = commit ? '0 : drain_base_r;
  assign drain_left = commit ? stage_reqs_r : drain_left_r;

  always_comb begin
    stage_req_t entry;
    for (int lane = 0; lane < 2; lane++) begin
      entry = stage_req_r[(32'(drain_base)+lane)%SLOTS_PER_FLIT];
      o_push[lane] = drain_left > REQ_CNT_W'(lane) && !i_stop;
      o_push_req[lane].op = entry.op;
      o_push_req[lane].tag = entry.tag;
      o_push_req[lane].addr = entry.addr;
      case (entry.data_index)
        DATA_IDX_W'(0): o_push_req[lane].wdb_slot = slot_now[0];
        DATA_IDX_W'(1): o_push_req[lane].wdb_slot = slot_now[1];
        default: o_push_req[lane].wdb_slot = slot_now[2];
      endcase
      if (entry.op == REQ_RD || entry.op == REQ_RD_OWN) begin
        o_push_req[lane].wdb_slot = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_base_r <= '0;
      drain_left_r <= '0;
    end else if (i_stop) begin
      drain_left_r <= '0;
    end else begin
      drain_base_r <= drain_base + REQ_CNT_W'(2);
      drain_left_r <= drain_left > REQ_CNT_W'(2) ? drain_left - REQ_CNT_W'(2) : '0;
    end
  end

  // Write one line per cycle into the WDB
  // Select the line from the registers alone, so the credit check stays off the write data.
  // The base register returns to zero with the last line of a flit, so the select needs
  // no compare on the write count ahead of the SECDED encoder of the buffer.
  // A flit commits only once the last one has written all its lines.
  // The lines of a committed flit are written even after a stop, because the snoop data
  // of a flit accepted before the fail-stop is still used.
  assign write_base = write_base_r;
  assign write_left = commit ? stage_writes_r : write_left_r;
  // Hold the write enable low in reset, because in the first cycle of reset
  // the counts still hold the values of the power-up state
  assign o_wdb_we = i_rst_n && write_left != '0;
  assign write_index = write_base < DATA_CNT_W'(LINES_PER_FLIT);

  // Select the line by a one-hot copy of the base, which spares the decode
  // ahead of the fan-out to every data and mask bit
  always_comb begin
    o_wdb_line = '0;
    o_wdb_mask = '0;
    for (int line = 0; line < LINES_PER_FLIT; line++) begin
      if (write_sel_r[line]) begin
        o_wdb_line |= stage_line_r[line];
        o_wdb_mask |= stage_mask_r[line];
      end
    end
  end

  assign write_dst.snoop = write_base >= stage_wreqs_r;
  assign write_dst.index = DATA_IDX_W'(write_dst.snoop ? write_base - stage_wreqs_r : write_base);

  always_comb begin
    case (write_dst.index)
      DATA_IDX_W'(0): o_wdb_slot = slot_now[0];
      DATA_IDX_W'(1): o_wdb_slot = slot_now[1];
      default: o_wdb_slot = slot_now[2];
    endcase
    if (write_dst.snoop) begin
      case (write_dst.index)
        DATA_IDX_W'(0): o_wdb_slot = WDB_IDX_W'(WDB_SLOTS) + WDB_IDX_W'(snoop_slot_now[0]);
        DATA_IDX_W'(1): o_wdb_slot = WDB_IDX_W'(WDB_SLOTS) + WDB_IDX_W'(snoop_slot_now[1]);
        default: o_wdb_slot = WDB_IDX_W'(WDB_SLOTS) + WDB_IDX_W'(snoop_slot_now[2]);
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_base_r <= '0;
      write_sel_r  <= LINES_PER_FLIT'(1);
      write_left_r <= '0;
    end else begin
      write_base_r <= write_left > DATA_CNT_W'(1) ? write_base + 1'b1 : '0;
      if (write_left > DATA_CNT_W'(1)) begin
        write_sel_r <= {write_sel_r[LINES_PER_FLIT-2:0], 1'b0} |
            {write_sel_r[LINES_PER_FLIT-1], {(LINES_PER_FLIT - 1){1'b0}}};
      end else begin
        write_sel_r <= LINES_PER_FLIT'(1);
      end
      write_left_r <= write_left != '0 ? write_left - 1'b1 : '0;
    end
  end

  // Queue the answers of a committed flit in slot order
  always_comb begin
    ans_push = commit ? stage_answers_r : '0;
    unwritten_set = '0;
    if (commit) begin
      for (int index = 0; index < LINES_PER_FLIT; index++) begin
        if (DATA_CNT_W'(index) < stage_sdata_r) begin
          unwritten_set[i_snoop_free_slot[index]] = 1'b1;
        end
      end
    end
    unwritten_clear = '0;
    if (o_wdb_we && write_dst.snoop) begin
      unwritten_clear[SNOOP_SLOT_W'(o_wdb_slot - WDB_IDX_W'(WDB_SLOTS))] = 1'b1;
    end
  end

  always_comb begin
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      ans_new[index].id = stage_ans_r[index].id;
      ans_new[index].data = stage_ans_r[index].data;
      case (stage_ans_r[index].data_index)
        DATA_IDX_W'(0): ans_new[index].slot = i_snoop_free_slot[0];
        DATA_IDX_W'(1): ans_new[index].slot = i_snoop_free_slot[1];
        default: ans_new[index].slot = i_snoop_free_slot[2];
      endcase
      if (!stage_ans_r[index].data) begin
        ans_new[index].slot = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      if (REQ_CNT_W'(index) < ans_push) begin
        ans_q_r[ANS_PTR_W'(32'(ans_tail_r) + index)] <= ans_new[index];
      end
    end
  end

  // Present the head once its line is in the buffer, also after a stop
  assign o_ans = ans_q_r[ans_head_r];
  assign o_ans_valid = ans_count_r != '0 && !(o_ans.data && unwritten_r[o_ans.slot]);
  assign ans_pop = o_ans_valid;
  assign o_ans_pending = ans_count_r != '0 || write_left_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_head_r <= '0;
      ans_tail_r <= '0;
      ans_count_r <= '0;
      unwritten_r <= '0;
    end else begin
      ans_head_r <= ans_head_r + ANS_PTR_W'(ans_pop);
      ans_tail_r <= ans_tail_r + ANS_PTR_W'(ans_push);
      ans_count_r <= ans_count_r + (ANS_PTR_W + 1)'(ans_push) - (ANS_PTR_W + 1)'(ans_pop);
      unwritten_r <= (unwritten_r | unwritten_set) & ~unwritten_clear;
    end
  end

  // Assertions
  a_answer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(ans_count_r) + 32'(ans_push) <= ANS_DEPTH + 32'(ans_pop));
  a_answers_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(answers_outstanding) <= SNOOP_CREDITS);
  a_flit_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flit_valid |-> !stage_valid_r && drain_left_r == '0 && write_left_r == '0);
  a_commit_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> write_left_r == '0);
  a_write_base_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_left_r == '0 |-> write_base_r == '0);
  a_write_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_sel_r == LINES_PER_FLIT'(1) << (write_base_r < DATA_CNT_W'(LINES_PER_FLIT) ? write_base_r :
      DATA_CNT_W'(LINES_PER_FLIT - 1)));
  a_write_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wdb_we |-> write_index);
  a_reads_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      9'(reads_outstanding) <= 9'(RDREQ_CREDITS));

endmodule
