// Response packer

module jpm_msg_tx
  import jpm_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic  [15:0] i_starve_limit,
    input logic         i_stop,
    input logic         i_fresh,
    input logic         i_link_active,
    input cred_t        i_partner_credit_a,
    input cred_t        i_partner_credit_b,
    input cred_t        i_partner_credit_c,  // snoop limit, 1 to 128

    // Credits the host returns
    input logic  i_hdr_valid,
    input cred_t i_hdr_credit_a,
    input cred_t i_hdr_credit_b,
    input cred_t i_hdr_credit_c,

    // Flit bodies
    output logic       o_flit_valid,
    output flit_body_t o_flit,
    input  logic       i_flit_ready,

    // Responses
    input  logic i_rsp_valid,
    // The tracker number is for jpm_trk alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  rsp_t i_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_rsp_ready,

    // BI_SNP from jpm_coh
    input  logic   i_snoop_valid,
    input  snoop_t i_snoop,
    output logic   o_snoop_ready,

    // Egress reads
    output logic           o_egr_valid,
    output logic     [1:0] o_egr_port,
    output rrb_idx_t       o_egr_slot,
    input  logic           i_egr_ready,
    input  logic           i_egr_data_valid,
    input  line_t          i_egr_data,
    input  logic           i_egr_poison,

    // Packed tags
    output logic o_tag_clear_valid,
    output tag_t o_tag_clear,

    // Failures
    output logic  o_credit_return,
    output logic  o_starved,
    output cred_t o_credit_room
);

  localparam int HDR_CNT_W = $clog2(SLOTS_PER_FLIT + 1);
  localparam int HDR_IDX_W = $clog2(SLOTS_PER_FLIT);
  localparam int LINE_CNT_W = $clog2(LINES_PER_FLIT + 1);
  localparam int LINE_IDX_W = $clog2(LINES_PER_FLIT);
  localparam int TICK_W = $clog2(TIMEOUT_TICK);
  localparam int BUFFERS = 4;
  localparam int BUF_W = $clog2(BUFFERS);
  localparam int SEALED_W = $clog2(BUFFERS);
  localparam int EGR_DEPTH = BUFFERS * LINES_PER_FLIT;
  localparam int EGR_CNT_W = $clog2(EGR_DEPTH + 1);
  localparam int EGR_SEL_W = $clog2(EGR_DEPTH + 1);

  typedef struct packed {
    logic [1:0]            port;
    rrb_idx_t              slot;
    logic [BUF_W-1:0]      buffer;
    logic [LINE_IDX_W-1:0] line;
    logic [HDR_IDX_W-1:0]  hdr;
  } egr_req_t;

  typedef struct packed {
    logic                  valid;
    logic [BUF_W-1:0]      buffer;
    logic [LINE_IDX_W-1:0] line;
    logic [HDR_IDX_W-1:0]  hdr;
  } egr_wait_t;

  // Flit buffers in a ring: one takes responses, the sealed ones wait in order
  // for their lines and for the transmitter
  msg_hdr_t [BUFFERS-1:0][SLOTS_PER_FLIT-1:0] hdr_r;
  line_t [BUFFERS-1:0][LINES_PER_FLIT-1:0] line_r;
  logic [BUFFERS-1:0][HDR_CNT_W-1:0] hdr_count_r;
  logic [BUFFERS-1:0][LINE_CNT_W-1:0] line_count_r;
  logic [BUFFERS-1:0][LINE_CNT_W-1:0] pending_r;
  logic [BUF_W-1:0] fill_r;
  logic [HDR_CNT_W-1:0] fill_hdr_count_r;
  logic [LINE_CNT_W-1:0] fill_line_count_r;
  logic [BUF_W-1:0] head_r;
  logic [BUFFERS-1:0] head_sel_r;
  logic [BUFFERS-1:0][LINES_PER_FLIT-1:0] line_used_r;
  logic [SEALED_W-1:0] sealed_r;
  logic [SEALED_W-1:0] sealed_left;
  logic fill_full;
  logic pending_over;
  logic head_mismatch;
  logic [EGR_CNT_W-1:0] pending_total;

  // Credits
  cred_t cpl_sent_r;
  cred_t data_sent_r;
  cred_t cpl_returned_r;
  cred_t data_returned_r;
  cred_t snoop_sent_r;
  cred_t snoop_returned_r;
  logic credit_ok;
  logic over_a;
  logic over_b;
  logic over_c;

  // Packing
  logic room;
  logic pack;
  logic pack_line;
  logic snoop_take;
  logic snoop_pack;
  logic [HDR_IDX_W-1:0] snoop_hdr;
  msg_hdr_t snoop_msg;
  logic send;
  logic seal;
  logic [HDR_IDX_W-1:0] pack_hdr;
  logic [LINE_IDX_W-1:0] pack_index;
  msg_hdr_t pack_msg;

  // Egress
  egr_req_t egr_new;
  egr_req_t egr_issue;
  egr_req_t [EGR_DEPTH-1:0] egr_queue_r;
  egr_req_t [EGR_DEPTH:0] egr_cand;
  logic [EGR_DEPTH:0] egr_cand_valid;
  logic [EGR_SEL_W-1:0] egr_sel;
  logic egr_take;
  logic egr_shift;
  logic egr_push;
  logic egr_full;
  logic [EGR_CNT_W-1:0] egr_count_r;
  logic [1:0] egr_turn_r;
  logic [1:0] egr_phase_r;
  logic [1:0] egr_want;
  logic egr_preferred;
  egr_wait_t [RRB_READ_LAT-1:0] egr_wait_r;
  egr_wait_t egr_arrive;

  // Starvation
  logic [TICK_W-1:0] tick_r;
  logic [15:0] starve_r;
  logic [15:0] snoop_starve_r;
  logic rsp_wait;
  logic snoop_wait;
  cred_t data_owed;
  cred_t cpl_owed;
  cred_t credit_room_r;

  // Check the host credit of the offered response
  always_comb begin
    if (i_rsp.is_data) begin
      credit_ok = cred_t'(data_sent_r - data_returned_r) < i_partner_credit_b;
    end else begin
      credit_ok = cred_t'(cpl_sent_r - cpl_returned_r) < i_partner_credit_a;
    end
  end

  // Pack a snoop whenever the host holds a class-C credit and a header slot is free.
  // It never waits for a response, and takes the last free slot before one.
  assign o_snoop_ready = i_rst_n && i_link_active && !i_stop &&
      cred_t'(snoop_sent_r - snoop_returned_r) < i_partner_credit_c &&
      fill_hdr_count_r < HDR_CNT_W'(SLOTS_PER_FLIT);
  assign snoop_take = i_snoop_valid && o_snoop_ready;

  // Pack one response per cycle into the filling buffer, ahead of a snoop of the same cycle.
  // Ready means the response is in the buffer, so every snoop handed over later lands
  // in a later slot of this flit or in a later flit. The counts of the filling buffer
  // are kept in registers of their own, because the ready goes on to the tracker
  // unit in the same cycle.
  assign room = HDR_CNT_W'(fill_hdr_count_r + HDR_CNT_W'(snoop_take)) <
      HDR_CNT_W'(SLOTS_PER_FLIT) &&
      (!i_rsp.is_data || fill_line_count_r < LINE_CNT_W'(LINES_PER_FLIT));
  assign o_rsp_ready = i_rst_n && i_link_active && !i_stop && credit_ok && room;
  assign pack = i_rsp_valid && o_rsp_ready;
  assign snoop_pack = snoop_take;
  assign snoop_hdr = HDR_IDX_W'(fill_hdr_count_r + HDR_CNT_W'(pack));
  assign pack_line = pack && i_rsp.is_data && i_rsp.has_line;
  assign pack_hdr = HDR_IDX_W'(fill_hdr_count_r);
  assign pack_index = LINE_IDX_W'(fill_line_count_r);
  assign o_tag_clear_valid = pack;
  assign o_tag_clear = i_rsp.tag;

  always_comb begin
    pack_msg = '0;
    pack_msg.opcode = i_rsp.is_data ? OP_RD_DATA : OP_CPL;
    pack_msg.tag = i_rsp.tag;
    pack_msg.status = i_rsp.status;
  end

  always_comb begin
    snoop_msg = '0;
    snoop_msg.opcode = OP_BI_SNP;
    snoop_msg.tag = tag_t'(i_snoop.id);
    snoop_msg.addr = i_snoop.addr;
  end

  function automatic logic [BUF_W-1:0] next_buffer(input logic [BUF_W-1:0] buffer);
    return buffer == BUF_W'(BUFFERS - 1) ? '0 : buffer + 1'b1;
  endfunction

  // Hand the oldest sealed buffer over once its lines are in
  assign o_flit_valid = sealed_r != '0 && pending_r[head_r] == '0 && !i_stop;
  assign send = o_flit_valid && i_flit_ready;

  // Send zeros in unused line slots, so no stale line is sent again. The
  // head is selected by a one-hot register and the used slots by a mask kept
  // beside the line counts, because this select feeds the SECDED encoder of
  // the replay buffer in the same cycle.
  always_comb begin
    o_flit = '0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (head_sel_r[buffer]) o_flit.hdr |= hdr_r[buffer];
      for (int line = 0; line < LINES_PER_FLIT; line++) begin
        if (head_sel_r[buffer] && line_used_r[buffer][line]) o_flit.data[line] |= line_r[buffer][line];
      end
    end
  end

  // Seal the filling buffer as soon as no sealed one waits, so a lone response
  // leaves without waiting. A full buffer is also sealed behind those that
  // wait, so that its lines have one or more flit times to come from the read
  // return buffers. Sealed only at the send, lines packed in the last cycles
  // often missed the next flit start, which then went out IDLE.
  assign sealed_left = sealed_r - SEALED_W'(send);
  assign fill_full = HDR_CNT_W'(fill_hdr_count_r + HDR_CNT_W'(pack) + HDR_CNT_W'(snoop_pack)) ==
      HDR_CNT_W'(SLOTS_PER_FLIT) ||
      LINE_CNT_W'(fill_line_count_r + LINE_CNT_W'(pack && i_rsp.is_data)) == LINE_CNT_W'(LINES_PER_FLIT);
  assign seal = !i_stop && (fill_hdr_count_r != '0 || pack || snoop_pack) &&
      (sealed_left == '0 || (fill_full && sealed_left < SEALED_W'(BUFFERS - 1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      fill_r <= '0;
      fill_hdr_count_r <= '0;
      fill_line_count_r <= '0;
      head_r <= '0;
      head_sel_r <= BUFFERS'(1);
      line_used_r <= '0;
      sealed_r <= '0;
      hdr_r <= '0;
      hdr_count_r <= '0;
      line_count_r <= '0;
      pending_r <= '0;
    end else begin
      // Empty the buffer just sent
      if (send) begin
        hdr_r[head_r] <= '0;
        hdr_count_r[head_r] <= '0;
        line_count_r[head_r] <= '0;
        line_used_r[head_r] <= '0;
        head_r <= next_buffer(head_r);
        head_sel_r <= {head_sel_r[BUFFERS-2:0], head_sel_r[BUFFERS-1]};
      end

      // Add the response, then the snoop
      if (pack) begin
        hdr_r[fill_r][pack_hdr] <= pack_msg;
        if (i_rsp.is_data) begin
          line_count_r[fill_r] <= fill_line_count_r + 1'b1;
          line_used_r[fill_r][pack_index] <= 1'b1;
        end
      end
      if (snoop_pack) begin
        hdr_r[fill_r][snoop_hdr] <= snoop_msg;
      end
      if (pack || snoop_pack) begin
        hdr_count_r[fill_r] <= fill_hdr_count_r + HDR_CNT_W'(pack) + HDR_CNT_W'(snoop_pack);
      end

      // Take arriving lines, poison changes the status
      if (egr_arrive.valid && i_egr_poison) begin
        hdr_r[egr_arrive.buffer][egr_arrive.hdr].status <= RSP_POISON;
      end
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        pending_r[buffer] <= pending_r[buffer] +
            LINE_CNT_W'(pack_line && fill_r == BUF_W'(buffer)) -
            LINE_CNT_W'(egr_arrive.valid && egr_arrive.buffer == BUF_W'(buffer));
      end

      // The next buffer is empty at a seal, or is emptied by this cycle's send
      if (seal) begin
        fill_r <= next_buffer(fill_r);
        fill_hdr_count_r <= '0;
        fill_line_count_r <= '0;
      end else begin
        fill_hdr_count_r <= fill_hdr_count_r + HDR_CNT_W'(pack) + HDR_CNT_W'(snoop_pack);
        fill_line_count_r <= fill_line_count_r + LINE_CNT_W'(pack && i_rsp.is_data);
      end
      sealed_r <= sealed_left + SEALED_W'(seal);
    end
  end

  // Line slots: zeros for a response without a line, egress data otherwise
  always_ff @(posedge i_clk) begin
    if (pack && i_rsp.is_data && !i_rsp.has_line) begin
      line_r[fill_r][pack_index] <= '0;
    end
    if (egr_arrive.valid) begin
      line_r[egr_arrive.buffer][egr_arrive.line] <= i_egr_data;
    end
  end

  // Describe the egress read of the line being packed
  always_comb begin
    egr_new.port = i_rsp.axi_port;
    egr_new.slot = i_rsp.rrb_slot;
    egr_new.buffer = fill_r;
    egr_new.line = pack_index;
    egr_new.hdr = pack_hdr;
  end

  // List the queued reads oldest first, then the new one
  always_comb begin
    for (int entry = 0; entry <= EGR_DEPTH; entry++) begin
      if (entry < EGR_DEPTH && EGR_CNT_W'(entry) < egr_count_r) begin
        egr_cand[entry] = egr_queue_r[entry];
        egr_cand_valid[entry] = 1'b1;
      end else begin
        egr_cand[entry] = egr_new;
        egr_cand_valid[entry] = pack_line && EGR_CNT_W'(entry) == egr_count_r;
      end
    end
  end

  // Offer the oldest read of this cycle's port, else the oldest read. The
  // four packers share the read ports of the four read return buffers, and
  // in order they collide so often that a packer gets about two reads in
  // three cycles, less than a full flit of lines needs. Each packer turns
  // its port every cycle and moves its phase when a read of its own port is
  // refused, so the packers settle on different ports.
  assign egr_want = egr_turn_r + egr_phase_r;

  always_comb begin
    egr_sel = '0;
    egr_preferred = 1'b0;
    for (int entry = EGR_DEPTH; entry >= 0; entry--) begin
      if (egr_cand_valid[entry] && egr_cand[entry].port == egr_want) begin
        egr_sel = EGR_SEL_W'(entry);
        egr_preferred = 1'b1;
      end
    end
  end

  // Keep reading the queued lines after a stop and drop their data, because
  // the read is what frees the read buffer slot of a response already packed
  assign egr_issue = egr_cand[egr_sel];
  assign o_egr_valid = egr_count_r != '0 || pack_line;
  assign o_egr_port = egr_issue.port;
  assign o_egr_slot = egr_issue.slot;
  assign egr_take = o_egr_valid && i_egr_ready;
  assign egr_shift = egr_take && EGR_CNT_W'(egr_sel) != egr_count_r;
  assign egr_push = pack_line && !(egr_take && !egr_shift);
  assign egr_full = egr_count_r == EGR_CNT_W'(EGR_DEPTH);

  // Close the gap of the read taken and append the new one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egr_count_r <= '0;
    end else begin
      egr_count_r <= egr_count_r + EGR_CNT_W'(egr_push) - EGR_CNT_W'(egr_shift);
    end
    for (int entry = 0; entry < EGR_DEPTH; entry++) begin
      if (egr_shift && EGR_SEL_W'(entry) >= egr_sel) begin
        egr_queue_r[entry] <= egr_cand[entry+1];
      end else if (!egr_shift && egr_push && EGR_CNT_W'(entry) == egr_count_r) begin
        egr_queue_r[entry] <= egr_new;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      egr_turn_r <= '0;
      egr_phase_r <= '0;
    end else begin
      egr_turn_r <= egr_turn_r + 1'b1;
      if (o_egr_valid && !i_egr_ready && egr_preferred) egr_phase_r <= egr_phase_r + 1'b1;
    end
  end

  // Follow each egress read to its data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      egr_wait_r <= '0;
    end else begin
      egr_wait_r[0].valid <= o_egr_valid && i_egr_ready;
      egr_wait_r[0].buffer <= egr_issue.buffer;
      egr_wait_r[0].line <= egr_issue.line;
      egr_wait_r[0].hdr <= egr_issue.hdr;
      for (int stage = 1; stage < RRB_READ_LAT; stage++) begin
        egr_wait_r[stage] <= egr_wait_r[stage-1];
      end
    end
  end

  assign egr_arrive = egr_wait_r[RRB_READ_LAT-1];

  // Count what was packed, and check what the host returns
  assign over_a = i_hdr_valid &&
      cred_t'(i_hdr_credit_a - cpl_returned_r) > cred_t'(cpl_sent_r - cpl_returned_r);
  assign over_b = i_hdr_valid &&
      cred_t'(i_hdr_credit_b - data_returned_r) > cred_t'(data_sent_r - data_returned_r);
  assign over_c = i_hdr_valid &&
      cred_t'(i_hdr_credit_c - snoop_returned_r) > cred_t'(snoop_sent_r - snoop_returned_r);
  assign o_credit_return = over_a || over_b || over_c;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_fresh) begin
      cpl_sent_r <= '0;
      data_sent_r <= '0;
      cpl_returned_r <= '0;
      data_returned_r <= '0;
      snoop_sent_r <= '0;
      snoop_returned_r <= '0;
    end else begin
      if (snoop_pack) begin
        snoop_sent_r <= snoop_sent_r + 1'b1;
      end
      if (i_hdr_valid && !over_c) begin
        snoop_returned_r <= i_hdr_credit_c;
      end
      if (pack && i_rsp.is_data) begin
        data_sent_r <= data_sent_r + 1'b1;
      end
      if (pack && !i_rsp.is_data) begin
        cpl_sent_r <= cpl_sent_r + 1'b1;
      end
      if (i_hdr_valid && !over_a) begin
        cpl_returned_r <= i_hdr_credit_a;
      end
      if (i_hdr_valid && !over_b) begin
        data_returned_r <= i_hdr_credit_b;
      end
    end
  end

  // Count coarse ticks while the offered response waits to be packed. A host
  // that stops acknowledging fills the replay buffer and stops the flit layer,
  // so waiting on room counts as well as waiting on credits.
  assign rsp_wait = i_rsp_valid && i_link_active && !(credit_ok && room);
  assign snoop_wait = i_snoop_valid && i_link_active && !o_snoop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r   <= '0;
      starve_r <= '0;
      snoop_starve_r <= '0;
    end else begin
      tick_r <= tick_r + 1'b1;
      if (!rsp_wait || i_stop) begin
        starve_r <= '0;
      end else if (tick_r == '1 && starve_r != '1) begin
        starve_r <= starve_r + 1'b1;
      end
      if (!snoop_wait || i_stop) begin
        snoop_starve_r <= '0;
      end else if (tick_r == '1 && snoop_starve_r != '1) begin
        snoop_starve_r <= snoop_starve_r + 1'b1;
      end
    end
  end

  assign o_starved = i_starve_limit != '0 &&
      (starve_r >= i_starve_limit || snoop_starve_r >= i_starve_limit);

  // Report the smaller of the unused read-data and completion credits, and
  // none while the link is down
  assign data_owed = cred_t'(data_sent_r - data_returned_r);
  assign cpl_owed  = cred_t'(cpl_sent_r - cpl_returned_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_room_r <= '0;
    end else if (!i_link_active || i_stop || data_owed >= i_partner_credit_b ||
                 cpl_owed >= i_partner_credit_a) begin
      credit_room_r <= '0;
    end else if (i_partner_credit_b - data_owed < i_partner_credit_a - cpl_owed) begin
      credit_room_r <= i_partner_credit_b - data_owed;
    end else begin
      credit_room_r <= i_partner_credit_a - cpl_owed;
    end
  end

  assign o_credit_room = credit_room_r;

  // Assertions
  a_egr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop) egr_push && egr_full |-> egr_shift);
  a_egr_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      egr_arrive.valid == i_egr_data_valid);
  a_egr_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_egr_valid && !i_egr_ready |=> o_egr_valid);
  a_flit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      o_flit_valid && !i_flit_ready |=> o_flit_valid && $stable(
      o_flit
  ));
  always_comb begin
    pending_over = 1'b0;
    pending_total = '0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      if (pending_r[buffer] > line_count_r[buffer]) pending_over = 1'b1;
      pending_total += EGR_CNT_W'(pending_r[buffer]);
    end
  end

  a_pending_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pending_over);
  a_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(sealed_r) < BUFFERS && 32'(fill_r) < BUFFERS && 32'(head_r) < BUFFERS);
  a_egr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_stop)
      egr_count_r <= pending_total);
  a_two_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pack && snoop_pack |-> 32'(hdr_count_r[fill_r]) + 2 <= SLOTS_PER_FLIT);
  always_comb begin
    head_mismatch = head_sel_r != BUFFERS'(1) << head_r || fill_hdr_count_r != hdr_count_r[fill_r] ||
        fill_line_count_r != line_count_r[fill_r];
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int line = 0; line < LINES_PER_FLIT; line++) begin
        if (line_used_r[buffer][line] != (LINE_CNT_W'(line) < line_count_r[buffer])) head_mismatch = 1'b1;
      end
    end
  end

  a_head_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_mismatch);
  a_rsp_has_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_valid && i_rsp.has_line |-> i_rsp.is_data);

endmodule
