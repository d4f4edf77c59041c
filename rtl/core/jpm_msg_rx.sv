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

    // Read-request credits returned so far
    input cred_t i_credit_a,

    // Tags whose response was packed
    input logic i_tag_clear_valid,
    input tag_t i_tag_clear,

    // WDB free list, entries from its head
    input  wdb_idx_t [LINES_PER_FLIT-1:0] i_free_slot,
    input  logic     [     WDB_IDX_W-1:0] i_free_count,
    output logic     [               1:0] o_alloc_count,

    // WDB writes
    output logic     o_wdb_we,
    output wdb_idx_t o_wdb_slot,
    output line_t    o_wdb_line,
    output mask_t    o_wdb_mask,

    // Ingress pushes, two per cycle in order
    output logic     [1:0] o_push,
    output ing_req_t [1:0] o_push_req,

    // Failures
    output logic o_malformed,
    output logic o_credit_overrun,
    output logic o_live_tag
);

  localparam int REQ_CNT_W = $clog2(SLOTS_PER_FLIT + 1);
  localparam int DATA_IDX_W = $clog2(LINES_PER_FLIT);
  localparam int DATA_CNT_W = $clog2(LINES_PER_FLIT + 1);
  localparam int NUM_TAGS = 1 << TAG_W;

  typedef struct packed {
    req_op_e               op;
    tag_t                  tag;
    haddr_t                addr;
    logic [DATA_IDX_W-1:0] data_index;
  } stage_req_t;

  // Decoded flit
  logic [SLOTS_PER_FLIT-1:0] is_start;
  logic [SLOTS_PER_FLIT-1:0] is_write;
  logic [SLOTS_PER_FLIT-1:0] is_live;
  logic [SLOTS_PER_FLIT-1:0][REQ_CNT_W-1:0] req_index;
  logic [SLOTS_PER_FLIT-1:0][DATA_CNT_W-1:0] data_index;
  logic decode_malformed;
  logic [REQ_CNT_W-1:0] decode_reqs;
  logic [REQ_CNT_W-1:0] decode_reads;
  logic [DATA_CNT_W-1:0] decode_writes;
  stage_req_t [SLOTS_PER_FLIT-1:0] decode_req;
  mask_t [LINES_PER_FLIT-1:0] decode_mask;

  // Staged flit
  logic stage_valid_r;
  logic stage_malformed_r;
  logic stage_live_r;
  logic [REQ_CNT_W-1:0] stage_reqs_r;
  logic [REQ_CNT_W-1:0] stage_reads_r;
  logic [DATA_CNT_W-1:0] stage_writes_r;
  stage_req_t [SLOTS_PER_FLIT-1:0] stage_req_r;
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
  logic [REQ_CNT_W-1:0] drain_base;
  logic [REQ_CNT_W-1:0] drain_left;
  logic [REQ_CNT_W-1:0] drain_base_r;
  logic [REQ_CNT_W-1:0] drain_left_r;
  logic [DATA_CNT_W-1:0] write_base;
  logic [DATA_CNT_W-1:0] write_left;
  logic [DATA_CNT_W-1:0] write_base_r;
  logic [DATA_CNT_W-1:0] write_left_r;
  logic write_index;

  // Walk the header slots
  always_comb begin
    logic after_empty;
    logic mask_next;
    logic [REQ_CNT_W-1:0] starts;
    logic [REQ_CNT_W-1:0] reads;
    logic [REQ_CNT_W-1:0] writes;
    msg_hdr_t slot;

    after_empty = 1'b0;
    mask_next = 1'b0;
    starts = '0;
    reads = '0;
    writes = '0;
    decode_malformed = 1'b0;
    is_start = '0;
    is_write = '0;
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      slot = i_flit.hdr[index];
      req_index[index] = starts;
      data_index[index] = DATA_CNT_W'(writes);
      if (mask_next) begin
        mask_next = 1'b0;
      end else if (slot == '0) begin
        after_empty = 1'b1;
      end else begin
        if (after_empty || slot.status != '0 || slot.reserved != '0) begin
          decode_malformed = 1'b1;
        end
        case (slot.opcode)
          OP_RD_REQ: begin
            is_start[index] = 1'b1;
            reads++;
          end
          OP_WR_FULL: begin
            is_start[index] = 1'b1;
            is_write[index] = 1'b1;
            writes++;
          end
          OP_WR_PART: begin
            is_start[index] = 1'b1;
            is_write[index] = 1'b1;
            writes++;
            mask_next = 1'b1;
            if (index == SLOTS_PER_FLIT - 1) begin
              decode_malformed = 1'b1;
            end
          end
          default: decode_malformed = 1'b1;
        endcase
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
  end

  // Compact requests and masks into arrival order
  always_comb begin
    decode_req  = '0;
    decode_mask = '1;
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      if (is_start[index]) begin
        decode_req[req_index[index]].tag = i_flit.hdr[index].tag;
        decode_req[req_index[index]].addr = i_flit.hdr[index].addr;
        decode_req[req_index[index]].data_index = DATA_IDX_W'(data_index[index]);
        case (i_flit.hdr[index].opcode)
          OP_WR_FULL: decode_req[req_index[index]].op = REQ_WR_FULL;
          OP_WR_PART: decode_req[req_index[index]].op = REQ_WR_PART;
          default: decode_req[req_index[index]].op = REQ_RD;
        endcase
      end
      if (is_write[index] && i_flit.hdr[index].opcode == OP_WR_PART &&
          index < SLOTS_PER_FLIT - 1 && data_index[index] < DATA_CNT_W'(LINES_PER_FLIT)) begin
        decode_mask[DATA_IDX_W'(data_index[index])] = i_flit.hdr[(index+1)%SLOTS_PER_FLIT];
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
      stage_req_r <= decode_req;
      stage_line_r <= i_flit.data;
      stage_mask_r <= decode_mask;
    end
  end

  // Check credits and tags of the staged flit
  assign reads_outstanding = reads_received_r - i_credit_a;
  assign credit_over = (9'(reads_outstanding) + 9'(stage_reads_r) > 9'(RDREQ_CREDITS)) ||
      (WDB_IDX_W'(stage_writes_r) > i_free_count);

  assign o_malformed = stage_valid_r && stage_malformed_r;
  assign o_credit_overrun = stage_valid_r && !stage_malformed_r && credit_over;
  assign o_live_tag = stage_valid_r && !stage_malformed_r && !credit_over && stage_live_r;
  assign commit = stage_valid_r && !stage_malformed_r && !credit_over && !stage_live_r && !i_stop;
  assign o_alloc_count = commit ? 2'(stage_writes_r) : 2'd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_received_r <= '0;
    end else if (i_fresh) begin
      reads_received_r <= '0;
    end else if (commit) begin
      reads_received_r <= reads_received_r + CRED_W'(stage_reads_r);
    end
  end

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

  always_ff @(posedge i_clk) begin
    if (commit) begin
      slot_r <= i_free_slot;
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
      if (entry.op == REQ_RD) begin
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
  assign write_base = write_base_r;
  assign write_left = commit ? stage_writes_r : write_left_r;
  // Hold the write enable low in reset, because in the first cycle of reset
  // the counts still hold the values of the power-up state
  assign o_wdb_we = i_rst_n && write_left != '0 && !i_stop;
  assign write_index = write_base < DATA_CNT_W'(LINES_PER_FLIT);

  always_comb begin
    case (write_base)
      DATA_CNT_W'(0): begin
        o_wdb_slot = slot_now[0];
        o_wdb_line = stage_line_r[0];
        o_wdb_mask = stage_mask_r[0];
      end
      DATA_CNT_W'(1): begin
        o_wdb_slot = slot_now[1];
        o_wdb_line = stage_line_r[1];
        o_wdb_mask = stage_mask_r[1];
      end
      default: begin
        o_wdb_slot = slot_now[2];
        o_wdb_line = stage_line_r[2];
        o_wdb_mask = stage_mask_r[2];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_base_r <= '0;
      write_left_r <= '0;
    end else if (i_stop) begin
      write_base_r <= '0;
      write_left_r <= '0;
    end else begin
      write_base_r <= write_left > DATA_CNT_W'(1) ? write_base + 1'b1 : '0;
      write_left_r <= write_left != '0 ? write_left - 1'b1 : '0;
    end
  end

  // Assertions
  a_flit_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flit_valid |-> !stage_valid_r && drain_left_r == '0 && write_left_r == '0);
  a_commit_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> write_left_r == '0);
  a_write_base_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_left_r == '0 |-> write_base_r == '0);
  a_write_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wdb_we |-> write_index);
  a_reads_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      9'(reads_outstanding) <= 9'(RDREQ_CREDITS));

endmodule
