// Message unit testbench

module tb_msg;
  import jpm_pkg::*;

  // Message fields as the specification places them in a header slot
  localparam int OPC_RD_REQ = 1;
  localparam int OPC_WR_FULL = 2;
  localparam int OPC_WR_PART = 3;
  localparam int OPC_RD_OWN = 4;
  localparam int OPC_WB = 5;
  localparam int OPC_BI_RSP = 6;
  localparam int OPC_BI_RSP_DATA = 7;
  localparam int OPC_BI_SNP = 10;
  localparam int SNOOP_BASE = 96;  // write data buffer word of snoop data slot 0
  localparam int SNOOP_SLOTS = 16;
  localparam int OPC_CPL = 8;
  localparam int OPC_RD_DATA = 9;
  localparam int BODY_W = 1920;
  localparam int DATA_BASE = 384;
  localparam int WATCHDOG = 400000;

  typedef struct {
    int op;
    bit [7:0] tag;
    bit [39:0] addr;
    bit [511:0] line;
    bit [63:0] mask;
  } host_msg_t;

  typedef struct {
    bit [BODY_W-1:0] body;
    bit accept;
    host_msg_t msgs[$];
  } host_flit_t;

  typedef struct {
    bit [6:0] slot;
    bit [511:0] line;
    bit [63:0] mask;
    bit [7:0] tag;
    int reads;
    bit release_slot;
    bit snoop;
  } wdb_job_t;

  typedef struct {
    bit [4:0] id;
    bit [39:0] addr;
    int need;  // responses the host must have seen before this snoop
  } snoop_expect_t;

  typedef struct {
    bit valid;
    bit [511:0] line;
    bit [63:0] mask;
    bit flip_one;
    bit flip_two;
    int slot;
  } wdb_check_t;

  typedef struct {
    bit is_data;
    bit [1:0] status;
    bit [511:0] line;
  } expect_rsp_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // Ports
  cfg_t cfg;
  logic fail_stop;
  logic link_active;
  logic link_fresh;
  cred_t partner_credit_a;
  cred_t partner_credit_b;
  cred_t partner_credit_c;
  logic flit_in_valid;
  flit_body_t flit_in;
  logic hdr_valid;
  cred_t hdr_credit_a;
  cred_t hdr_credit_b;
  cred_t hdr_credit_c;
  logic flit_out_valid;
  flit_body_t flit_out;
  logic flit_out_ready;
  cred_t credit_a;
  cred_t credit_b;
  cred_t credit_c;
  logic req_valid;
  ing_req_t req;
  logic req_ready;
  logic release_valid;
  wdb_idx_t release_slot;
  logic wdb_rd_valid;
  wdb_idx_t wdb_rd_slot;
  logic wdb_rd_last;
  line_t wdb_rd_data;
  mask_t wdb_rd_mask;
  logic wdb_rd_error;
  logic rsp_valid;
  rsp_t rsp;
  logic rsp_ready;
  logic egr_valid;
  logic [1:0] egr_port;
  rrb_idx_t egr_slot;
  logic egr_ready;
  logic egr_data_valid;
  line_t egr_data;
  logic egr_poison;
  logic fail;
  logic [3:0] fail_reason;
  logic sram_sec;
  logic ingress_sec;
  logic ans_valid;
  snoop_ans_t ans;
  logic ans_pending;
  logic snoop_valid;
  snoop_t snoop;
  logic snoop_ready;
  logic drop_valid;
  snoop_slot_t drop_slot;
  logic coh_fail;
  logic [3:0] coh_reason;
  logic flit_running;
  logic snoop_credit_full;
  logic snoop_data_held;
  logic imm_valid;
  logic noise_valid = 1'b0;
  wdb_idx_t noise_slot = '0;
  logic dut_rd_valid;
  wdb_idx_t dut_rd_slot;
  logic dut_rd_last;

  jpm_msg u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_fail_stop        (fail_stop),
      .i_link_active      (link_active),
      .i_link_fresh       (link_fresh),
      .i_partner_credit_a (partner_credit_a),
      .i_partner_credit_b (partner_credit_b),
      .i_partner_credit_c (partner_credit_c),
      .i_flit_valid       (flit_in_valid),
      .i_flit             (flit_in),
      .i_hdr_valid        (hdr_valid),
      .i_hdr_credit_a     (hdr_credit_a),
      .i_hdr_credit_b     (hdr_credit_b),
      .i_hdr_credit_c     (hdr_credit_c),
      .o_flit_valid       (flit_out_valid),
      .o_flit             (flit_out),
      .i_flit_ready       (flit_out_ready),
      .o_credit_a         (credit_a),
      .o_credit_b         (credit_b),
      .o_credit_c         (credit_c),
      .o_req_valid        (req_valid),
      .o_req              (req),
      .i_req_ready        (req_ready),
      .i_wdb_release_valid(release_valid),
      .i_wdb_release_slot (release_slot),
      .i_wdb_rd_valid     (dut_rd_valid),
      .i_wdb_rd_slot      (dut_rd_slot),
      .i_wdb_rd_last      (dut_rd_last),
      .o_wdb_rd_data      (wdb_rd_data),
      .o_wdb_rd_mask      (wdb_rd_mask),
      .o_wdb_rd_error     (wdb_rd_error),
      .i_rsp_valid        (rsp_valid),
      .i_rsp              (rsp),
      .o_rsp_ready        (rsp_ready),
      .o_egr_valid        (egr_valid),
      .o_egr_port         (egr_port),
      .o_egr_slot         (egr_slot),
      .i_egr_ready        (egr_ready),
      .i_egr_data_valid   (egr_data_valid),
      .i_egr_data         (egr_data),
      .i_egr_poison       (egr_poison),
      .o_snoop_ans_valid  (ans_valid),
      .o_snoop_ans        (ans),
      .o_snoop_ans_pending(ans_pending),
      .i_snoop_valid      (snoop_valid),
      .i_snoop            (snoop),
      .o_snoop_ready      (snoop_ready),
      .i_snoop_drop_valid (drop_valid),
      .i_snoop_drop_slot  (drop_slot),
      .i_coh_fail         (coh_fail),
      .i_coh_reason       (coh_reason),
      .o_fail             (fail),
      .o_fail_reason      (fail_reason),
      .o_sram_sec         (sram_sec),
      .o_ingress_sec      (ingress_sec),
      .o_flit_running     (flit_running),
      .o_snoop_credit_full(snoop_credit_full),
      .o_snoop_data_held  (snoop_data_held)
  );

  // Test state
  string test_name;
  int errors = 0;
  int cycle = 0;

  // Knobs the tests set
  int auto_left = 0;
  int pct_read = 50;
  int pct_partial = 50;
  int pct_gap = 30;
  int pct_req_ready = 80;
  int pct_egr_ready = 80;
  int pct_error_write = 0;
  int pct_error_read = 10;
  int pct_poison = 10;
  int pct_wdb_act = 70;
  int return_delay = 40;
  bit hold_sender = 0;
  bit hold_dec = 0;
  bit hold_returns = 0;
  bit ftx_every_four = 1;
  bit auto_fail_stop = 1;
  bit flip_next_one = 0;
  bit flip_next_two = 0;
  bit in_reset = 0;
  int over_return_a = 0;
  int over_return_c = 0;
  int pct_own = 0;
  int pct_answer = 0;
  int pct_answer_data = 50;
  int pct_drop = 30;
  int pct_snoop = 0;
  int snoops_left = 0;
  bit imm_reads = 0;
  bit hold_snoop_returns = 0;
  bit hdr_noise = 0;
  bit reset_noise = 0;

  // Host view
  host_flit_t flit_q[$];
  bit tag_busy[256];
  int tags_busy = 0;
  int host_reads_sent = 0;
  int host_writes_sent = 0;
  int msgs_sent = 0;
  int msgs_done = 0;
  int cpl_received = 0;
  int data_received = 0;
  int lines_received = 0;
  int flits_received = 0;
  int full_line_flits = 0;
  cred_t cpl_returned = 0;
  cred_t data_returned = 0;
  int return_log_cpl[$];
  int return_log_data[$];
  int return_log_snoop[$];

  // Snoop answers and snoops
  host_msg_t ans_expect[$];
  int ans_sent = 0;
  int ans_done = 0;
  bit tb_snoop_busy[SNOOP_SLOTS];
  int c_now = 0;
  int c_next = 0;
  int c_next_prev = 0;
  int imm_read_count = 0;
  int answer_cycle[$];
  snoop_expect_t snoop_expect[$];
  int rsp_handed = 0;
  int rsp_got = 0;
  int snoops_packed = 0;
  int snoops_received = 0;
  cred_t snoops_returned = 0;
  int snoop_ready_seen = 0;

  // Chip side views
  host_msg_t ing_expect[$];
  wdb_job_t wdb_jobs[$];
  wdb_check_t wdb_pipe[3];
  int reads_popped = 0;
  int slots_freed = 0;
  int slots_freed_prev = 0;
  int sec_seen = 0;
  int ded_seen = 0;
  int ingress_sec_seen = 0;
  int ingress_flip_cycle = -1;
  rsp_t rsp_pool[$];
  expect_rsp_t expect_rsp[256];
  bit expect_packed[256];
  bit [511:0] rrb_line[4][128];
  bit rrb_poison[4][128];
  bit rrb_busy[4][128];
  bit egr_wait;
  bit [1:0] egr_wait_port;
  bit [6:0] egr_wait_slot;

  // Measures
  int first_flit_cycle = -1;
  int first_req_cycle = -1;
  int rsp_offer_cycle = -1;
  int rsp_flit_cycle = -1;
  int fail_cycle = -1;
  int offend_cycle = -1;
  int worst_fail_latency = 0;

  function automatic void report_error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit [511:0] random_line();
    bit [511:0] value;
    for (int word = 0; word < 16; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  function automatic bit op_has_line(input int op);
    return op == OPC_WR_FULL || op == OPC_WR_PART || op == OPC_WB || op == OPC_BI_RSP_DATA;
  endfunction

  function automatic bit op_is_read(input int op);
    return op == OPC_RD_REQ || op == OPC_RD_OWN;
  endfunction

  function automatic bit op_is_answer(input int op);
    return op == OPC_BI_RSP || op == OPC_BI_RSP_DATA;
  endfunction

  // Build a flit body from messages, with random content in unused data slots
  function automatic bit [BODY_W-1:0] pack_body(input host_msg_t msgs[$]);
    bit [BODY_W-1:0] body;
    int slot;
    int data;
    body = '0;
    for (int line = 0; line < 3; line++) body[DATA_BASE+512*line+:512] = random_line();
    slot = 0;
    data = 0;
    foreach (msgs[index]) begin
      body[64*slot+:64] = {msgs[index].addr, 10'd0, 2'd0, msgs[index].tag, 4'(msgs[index].op)};
      slot++;
      if (msgs[index].op == OPC_WR_PART) begin
        body[64*slot+:64] = msgs[index].mask;
        slot++;
      end
      if (op_has_line(msgs[index].op)) begin
        body[DATA_BASE+512*data+:512] = msgs[index].line;
        data++;
      end
    end
    return body;
  endfunction

  function automatic int take_tag();
    int start;
    start = $urandom_range(255);
    for (int offset = 0; offset < 256; offset++) begin
      if (!tag_busy[(start+offset)%256]) begin
        tag_busy[(start+offset)%256] = 1;
        tags_busy++;
        return (start + offset) % 256;
      end
    end
    return -1;
  endfunction

  function automatic host_msg_t make_msg(input int op, input int tag);
    host_msg_t message;
    message.op   = op;
    message.tag  = 8'(tag);
    message.addr = {$urandom(), 8'($urandom())};
    message.line = random_line();
    message.mask = op == OPC_WR_PART ? {$urandom(), $urandom()} : '1;
    if (!op_has_line(op)) begin
      message.line = '0;
      message.mask = '0;
    end
    if (op_is_answer(op)) message.addr = '0;
    return message;
  endfunction

  // Fill one flit from random traffic within the chip's credits and free tags
  function automatic bit build_auto(output host_flit_t flit);
    int slots;
    int lines;
    int want;
    int op;
    int tag;
    int reads_out;
    int writes_out;
    int answers_out;
    flit.msgs.delete();
    flit.accept = 1;
    slots = 0;
    lines = 0;
    want = $urandom_range(1, 6);
    reads_out = int'(cred_t'(host_reads_sent - int'(credit_a)));
    writes_out = int'(cred_t'(host_writes_sent - int'(credit_b)));
    answers_out = int'(cred_t'(ans_sent - int'(credit_c)));
    while (auto_left > 0 && flit.msgs.size() < want) begin
      if ($urandom_range(99) < pct_answer) begin
        op = $urandom_range(99) < pct_answer_data ? OPC_BI_RSP_DATA : OPC_BI_RSP;
        if (answers_out >= SNOOP_SLOTS) break;
      end else if ($urandom_range(99) < pct_read) begin
        op = $urandom_range(99) < pct_own ? OPC_RD_OWN : OPC_RD_REQ;
      end else begin
        op = $urandom_range(99) < pct_own ? OPC_WB :
            $urandom_range(99) < pct_partial ? OPC_WR_PART : OPC_WR_FULL;
      end
      if (op_is_read(op) && reads_out >= RDREQ_CREDITS) break;
      if (!op_is_read(op) && !op_is_answer(op) && writes_out >= WRREQ_CREDITS) break;
      if (slots + (op == OPC_WR_PART ? 2 : 1) > 6) break;
      if (op_has_line(op) && lines == 3) break;
      if (op_is_answer(op)) begin
        tag = $urandom_range(255);
      end else begin
        tag = take_tag();
        if (tag < 0) break;
      end
      flit.msgs.push_back(make_msg(op, tag));
      slots += op == OPC_WR_PART ? 2 : 1;
      if (op_has_line(op)) lines++;
      if (op_is_answer(op)) begin
        answers_out++;
        ans_sent++;
      end else if (!op_is_read(op)) begin
        writes_out++;
        host_writes_sent++;
        msgs_sent++;
      end else begin
        reads_out++;
        host_reads_sent++;
        msgs_sent++;
      end
      auto_left--;
    end
    flit.body = pack_body(flit.msgs);
    return flit.msgs.size() != 0;
  endfunction

  // Host sender, at most one flit every four cycles
  int sender_gap = 0;
  always @(posedge clk) begin
    host_flit_t flit;
    bit have;
    flit_in_valid <= 1'b0;
    if (rst_n && !in_reset && !hold_sender) begin
      if (sender_gap > 0) begin
        sender_gap--;
      end else begin
        have = 0;
        if (flit_q.size() != 0) begin
          flit = flit_q.pop_front();
          have = 1;
        end else if (auto_left > 0) begin
          have = build_auto(flit);
        end
        if (have) begin
          flit_in_valid <= 1'b1;
          flit_in <= flit.body;
          if (flit.accept) begin
            foreach (flit.msgs[index]) begin
              if (op_is_answer(flit.msgs[index].op)) ans_expect.push_back(flit.msgs[index]);
              else ing_expect.push_back(flit.msgs[index]);
            end
          end else begin
            offend_cycle = cycle;
          end
          if (first_flit_cycle < 0 && flit.msgs.size() != 0) first_flit_cycle = cycle;
          sender_gap = 3 + ($urandom_range(99) < pct_gap ? $urandom_range(6) : 0);
        end
      end
    end
  end

  // Translation stand-in: check arrival order, then hand on each request
  always @(posedge clk) begin
    host_msg_t expected;
    wdb_job_t job;
    rsp_t response;
    if (rst_n && !in_reset && !fail_stop && credit_a !== cred_t'(reads_popped)) begin
      report_error($sformatf("credit_a %0d, expected %0d", credit_a, cred_t'(reads_popped)));
    end
    if (rst_n && !in_reset && req_valid && req_ready) begin
      if (first_req_cycle < 0) first_req_cycle = cycle;
      if (ing_expect.size() == 0) begin
        report_error($sformatf("request tag %0d with none expected", req.tag));
      end else begin
        expected = ing_expect.pop_front();
        if (req.tag !== expected.tag || req.addr !== expected.addr ||
            req.op !== (expected.op == OPC_RD_REQ ? REQ_RD :
                        expected.op == OPC_RD_OWN ? REQ_RD_OWN :
                        expected.op == OPC_WB ? REQ_WB :
                        expected.op == OPC_WR_FULL ? REQ_WR_FULL : REQ_WR_PART)) begin
          report_error($sformatf(
                       "request op %0d tag %0d addr %h, expected op %0d tag %0d addr %h",
                       req.op,
                       req.tag,
                       req.addr,
                       expected.op,
                       expected.tag,
                       expected.addr
                       ));
        end
        if (op_is_read(expected.op)) begin
          if (req.wdb_slot !== '0) report_error("read request with a write slot");
          reads_popped++;
          response = '0;
          response.is_data = 1'b1;
          response.tag = expected.tag;
          if ($urandom_range(99) < pct_error_read) begin
            response.status = RSP_ERROR;
          end else begin
            response.status   = RSP_OK;
            response.has_line = 1'b1;
          end
          rsp_pool.push_back(response);
        end else begin
          job.slot = req.wdb_slot;
          job.line = expected.line;
          job.mask = expected.mask;
          job.tag = expected.tag;
          job.reads = expected.op == OPC_WR_PART ? 2 : 1;
          job.release_slot = $urandom_range(99) < pct_error_write;
          job.snoop = 0;
          if (req.wdb_slot >= SNOOP_BASE) report_error("write request given a snoop data slot");
          wdb_jobs.push_back(job);
        end
      end
    end
    req_ready <= !hold_dec && $urandom_range(99) < pct_req_ready;
  end

  // Read a snoop data slot in the cycle its answer is presented, to show the line is there
  assign imm_valid = imm_reads && ans_valid && ans.data;
  assign dut_rd_valid = noise_valid || imm_valid || wdb_rd_valid;
  assign dut_rd_slot = noise_valid ? noise_slot :
      imm_valid ? wdb_idx_t'(SNOOP_BASE + int'(ans.slot)) : wdb_rd_slot;
  assign dut_rd_last = noise_valid || imm_valid || wdb_rd_last;

  // Write data reads and releases, one per cycle, checked two cycles later. Snoop
  // answers are checked here too, so their data slots join the same jobs.
  always @(posedge clk) begin
    wdb_job_t job;
    int pick;
    rsp_t response;
    wdb_check_t check;
    bit [586:0] word;
    int flip_bit;
    host_msg_t answer;

    if (rst_n && !in_reset && !fail_stop && credit_b !== cred_t'(slots_freed_prev)) begin
      report_error($sformatf("credit_b %0d, expected %0d", credit_b, cred_t'(slots_freed_prev)));
    end
    slots_freed_prev = slots_freed;

    check = wdb_pipe[2];
    if (rst_n && !in_reset && check.valid) begin
      if (check.flip_two) begin
        if (wdb_rd_error !== 1'b1) report_error("double flip not flagged");
        else ded_seen++;
      end else begin
        if (wdb_rd_data !== check.line || wdb_rd_mask !== check.mask || wdb_rd_error !== 1'b0) begin
          report_error($sformatf("WDB read of slot %0d: mask %h error %b, expected mask %h",
                                 check.slot, wdb_rd_mask, wdb_rd_error, check.mask));
        end
        if (sram_sec !== check.flip_one) begin
          report_error($sformatf("sram_sec %b, expected %b", sram_sec, check.flip_one));
        end
        if (sram_sec) sec_seen++;
      end
    end
    wdb_pipe[2] = wdb_pipe[1];
    wdb_pipe[1] = wdb_pipe[0];
    wdb_pipe[0] = '{default: 0};

    // Answers in the order the host sent them
    if (rst_n && !in_reset && ans_valid) begin
      answer_cycle.push_back(cycle);
      if (ans_expect.size() == 0) begin
        report_error($sformatf("answer id %0d with none expected", ans.id));
      end else begin
        answer = ans_expect.pop_front();
        if (ans.id !== answer.tag || ans.data !== (answer.op == OPC_BI_RSP_DATA)) begin
          report_error($sformatf("answer id %0d data %b, expected id %0d data %b", ans.id, ans.data,
                                 answer.tag, answer.op == OPC_BI_RSP_DATA));
        end
        ans_done++;
        if (!ans.data) begin
          c_now++;
        end else if (tb_snoop_busy[ans.slot]) begin
          report_error($sformatf("snoop data slot %0d given twice", ans.slot));
        end else if (imm_valid) begin
          if (wdb_rd_valid) report_error("testbench read collides with an answer read");
          wdb_pipe[1].valid = 1;
          wdb_pipe[1].line = answer.line;
          wdb_pipe[1].mask = '1;
          wdb_pipe[1].slot = SNOOP_BASE + int'(ans.slot);
          imm_read_count++;
          c_now++;
        end else begin
          tb_snoop_busy[ans.slot] = 1;
          job = '{default: 0};
          job.slot = 7'(SNOOP_BASE + int'(ans.slot));
          job.line = answer.line;
          job.mask = '1;
          job.reads = 1;
          job.snoop = 1;
          wdb_jobs.push_back(job);
        end
      end
    end

    wdb_rd_valid  <= 1'b0;
    release_valid <= 1'b0;
    drop_valid    <= 1'b0;
    // Only snoop data is still read after a fail-stop
    job = '{default: 0};
    pick = -1;
    if (rst_n && !in_reset && wdb_jobs.size() != 0 && $urandom_range(99) < pct_wdb_act) begin
      pick = $urandom_range(wdb_jobs.size() - 1);
      job = wdb_jobs[pick];
      if (fail_stop && !job.snoop) pick = -1;
    end
    if (pick >= 0) begin
      response = '0;
      response.tag = job.tag;
      if (job.snoop) begin
        // Snoop data is read once or dropped, and gets no response
        tb_snoop_busy[job.slot-SNOOP_BASE] = 0;
        wdb_jobs.delete(pick);
        c_next++;
        if ($urandom_range(99) < pct_drop) begin
          drop_valid <= 1'b1;
          drop_slot  <= snoop_slot_t'(job.slot - SNOOP_BASE);
        end else begin
          wdb_rd_valid <= 1'b1;
          wdb_rd_slot  <= job.slot;
          wdb_rd_last  <= 1'b1;
          wdb_pipe[0].valid = 1;
          wdb_pipe[0].line  = job.line;
          wdb_pipe[0].mask  = job.mask;
          wdb_pipe[0].slot  = job.slot;
        end
      end else if (job.release_slot) begin
        release_valid <= 1'b1;
        release_slot  <= job.slot;
        wdb_jobs.delete(pick);
        slots_freed++;
        response.status = RSP_ERROR;
        rsp_pool.push_back(response);
      end else begin
        wdb_rd_valid <= 1'b1;
        wdb_rd_slot  <= job.slot;
        wdb_rd_last  <= job.reads == 1;
        wdb_pipe[0].valid = 1;
        wdb_pipe[0].line  = job.line;
        wdb_pipe[0].mask  = job.mask;
        wdb_pipe[0].slot  = job.slot;
        if ((flip_next_one || flip_next_two) && job.reads == 1) begin
          word = '0;
          flip_bit = $urandom_range(575);
          word[flip_bit] = 1'b1;
          if (flip_next_two) begin
            flip_bit = 576 + $urandom_range(10);
            word[flip_bit] = 1'b1;
          end
          u_dut.u_wdb.u_ram.flip_next_read(word, int'(job.slot));
          wdb_pipe[0].flip_one = flip_next_one;
          wdb_pipe[0].flip_two = flip_next_two;
          flip_next_one = 0;
          flip_next_two = 0;
        end
        if (job.reads == 1) begin
          wdb_jobs.delete(pick);
          slots_freed++;
          response.status = RSP_OK;
          rsp_pool.push_back(response);
        end else begin
          wdb_jobs[pick].reads--;
        end
      end
    end
  end

  // Tracker stand-in: offer pooled responses in random order
  always @(posedge clk) begin
    int   pick;
    rsp_t response;
    if (!rst_n || in_reset) begin
      rsp_valid <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ready) begin
        expect_packed[rsp.tag] = 1;
      end
      if ((!rsp_valid || rsp_ready) && rsp_pool.size() != 0 && !fail_stop) begin
        pick = $urandom_range(rsp_pool.size() - 1);
        response = rsp_pool[pick];
        rsp_pool.delete(pick);
        expect_rsp[response.tag].is_data = response.is_data;
        expect_rsp[response.tag].status = response.status;
        expect_rsp[response.tag].line = '0;
        if (response.has_line) begin
          do begin
            response.axi_port = 2'($urandom_range(3));
            response.rrb_slot = 7'($urandom_range(127));
          end while (rrb_busy[response.axi_port][response.rrb_slot]);
          rrb_busy[response.axi_port][response.rrb_slot] = 1;
          rrb_line[response.axi_port][response.rrb_slot] = random_line();
          rrb_poison[response.axi_port][response.rrb_slot] = $urandom_range(99) < pct_poison;
          expect_rsp[response.tag].line = rrb_line[response.axi_port][response.rrb_slot];
          if (rrb_poison[response.axi_port][response.rrb_slot]) begin
            expect_rsp[response.tag].status = RSP_POISON;
          end
        end
        response.trk = 9'($urandom());
        rsp_valid <= 1'b1;
        rsp <= response;
        if (rsp_offer_cycle < 0) rsp_offer_cycle = cycle;
      end else if (rsp_valid && rsp_ready) begin
        rsp_valid <= 1'b0;
      end
    end
  end

  // Read return buffers: data two cycles after the egress handshake
  always @(posedge clk) begin
    egr_data_valid <= 1'b0;
    egr_poison <= 1'b0;
    if (egr_wait && !fail_stop) begin
      egr_data_valid <= 1'b1;
      egr_data <= rrb_line[egr_wait_port][egr_wait_slot];
      egr_poison <= rrb_poison[egr_wait_port][egr_wait_slot];
      rrb_busy[egr_wait_port][egr_wait_slot] = 0;
    end
    egr_wait = 0;
    if (rst_n && !in_reset && egr_valid && egr_ready) begin
      if (!rrb_busy[egr_port][egr_slot]) begin
        report_error($sformatf("egress read of idle slot %0d.%0d", egr_port, egr_slot));
      end
      egr_wait = 1;
      egr_wait_port = egr_port;
      egr_wait_slot = egr_slot;
    end
    egr_ready <= $urandom_range(99) < pct_egr_ready;
  end

  // Host view of a BI_SNP: in the order packed, after every response handed over before it
  task automatic check_snoop(input bit [63:0] slot);
    snoop_expect_t expected;
    snoops_received++;
    if (slot[23:12] != '0 || slot[11:9] != '0) begin
      report_error("BI_SNP with nonzero status, reserved or high id bits");
    end
    if (cred_t'(snoops_received - int'(snoops_returned)) > partner_credit_c) begin
      report_error("host class-C limit exceeded");
    end
    if (snoop_expect.size() == 0) begin
      report_error("BI_SNP that was never handed over");
      return;
    end
    expected = snoop_expect.pop_front();
    if (slot[8:4] != expected.id || slot[63:24] != expected.addr) begin
      report_error($sformatf("BI_SNP id %0d addr %h, expected id %0d addr %h", slot[8:4],
                             slot[63:24], expected.id, expected.addr));
    end
    if (rsp_got < expected.need) begin
      report_error($sformatf("BI_SNP id %0d ahead of %0d responses handed over before it",
                             expected.id, expected.need - rsp_got));
    end
  endtask

  // Transmitter stand-in and host receiver: parse every flit handed over
  always @(posedge clk) begin
    bit [BODY_W-1:0] body;
    bit [63:0] slot;
    bit seen_empty;
    int lines;
    int tag;
    if (rst_n && !in_reset && flit_out_valid && flit_out_ready) begin
      body = flit_out;
      seen_empty = 0;
      lines = 0;
      flits_received++;
      if (rsp_flit_cycle < 0) rsp_flit_cycle = cycle;
      for (int index = 0; index < 6; index++) begin
        slot = body[64*index+:64];
        if (slot == '0) begin
          seen_empty = 1;
          continue;
        end
        if (seen_empty) report_error($sformatf("message in slot %0d after an empty slot", index));
        if (slot[3:0] == OPC_BI_SNP) begin
          check_snoop(slot);
          continue;
        end
        if (slot[3:0] != OPC_CPL && slot[3:0] != OPC_RD_DATA) begin
          report_error($sformatf("opcode %0d in slot %0d", slot[3:0], index));
          continue;
        end
        if (slot[63:14] != '0)
          report_error($sformatf("nonzero address or reserved, slot %0d", index));
        tag = slot[11:4];
        if (!expect_packed[tag]) begin
          report_error($sformatf("response for tag %0d that was not handed over", tag));
          continue;
        end
        if (slot[3:0] == OPC_RD_DATA) begin
          if (lines == 3) begin
            report_error("more than three data messages");
            continue;
          end
          if (!expect_rsp[tag].is_data || slot[13:12] != expect_rsp[tag].status) begin
            report_error($sformatf(
                         "tag %0d RD_DATA status %0d, expected data %b status %0d",
                         tag,
                         slot[13:12],
                         expect_rsp[tag].is_data,
                         expect_rsp[tag].status
                         ));
          end else if (expect_rsp[tag].status != RSP_POISON &&
                       body[DATA_BASE+512*lines+:512] != expect_rsp[tag].line) begin
            report_error($sformatf("tag %0d data slot %0d wrong", tag, lines));
          end
          lines++;
          data_received++;
        end else begin
          if (expect_rsp[tag].is_data || slot[13:12] != expect_rsp[tag].status) begin
            report_error($sformatf(
                         "tag %0d CPL status %0d, expected data %b status %0d",
                         tag,
                         slot[13:12],
                         expect_rsp[tag].is_data,
                         expect_rsp[tag].status
                         ));
          end
          cpl_received++;
        end
        expect_packed[tag] = 0;
        rsp_got++;
        if (!tag_busy[tag]) report_error($sformatf("tag %0d answered twice", tag));
        tag_busy[tag] = 0;
        tags_busy--;
        msgs_done++;
      end
      lines_received += lines;
      if (lines == 3) full_line_flits++;
      if (cred_t'(cpl_received - int'(cpl_returned)) > partner_credit_a) begin
        report_error("completion credit limit exceeded");
      end
      if (cred_t'(data_received - int'(data_returned)) > partner_credit_b) begin
        report_error("read-data credit limit exceeded");
      end
    end
    if (ftx_every_four) flit_out_ready <= cycle % 4 == 3;
    else flit_out_ready <= $urandom_range(99) < 50;
  end

  // Host credit returns, delayed, in every fourth header
  always @(posedge clk) begin
    return_log_cpl.push_back(cpl_received);
    return_log_data.push_back(data_received);
    return_log_snoop.push_back(snoops_received);
    while (return_log_cpl.size() > return_delay) begin
      void'(return_log_cpl.pop_front());
      void'(return_log_data.pop_front());
      void'(return_log_snoop.pop_front());
    end
    hdr_valid <= 1'b0;
    // Fill the credit fields between headers, as the link receiver leaves them after a
    // header that fails its check
    if (hdr_noise) begin
      hdr_credit_a <= cred_t'($urandom);
      hdr_credit_b <= cred_t'($urandom);
      hdr_credit_c <= cred_t'($urandom);
    end
    // Class-C returns never wait for those of classes A and B
    if (rst_n && cycle % 4 == 0 && (!hold_returns || !hold_snoop_returns)) begin
      if (!hold_returns) begin
        cpl_returned  = cred_t'(return_log_cpl[0]);
        data_returned = cred_t'(return_log_data[0]);
      end
      hdr_valid <= 1'b1;
      hdr_credit_a <= cred_t'(cpl_returned + over_return_a);
      hdr_credit_b <= data_returned;
      if (!hold_snoop_returns) snoops_returned = cred_t'(return_log_snoop[0]);
      hdr_credit_c <= cred_t'(snoops_returned + over_return_c);
    end
  end

  // Coherence stand-in: offer snoops, and note the responses handed over before each
  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      snoop_valid <= 1'b0;
    end else begin
      if (rsp_valid && rsp_ready) rsp_handed++;
      if (snoop_ready) snoop_ready_seen++;
      if (snoop_valid && snoop_ready) begin
        snoop_expect.push_back('{id: snoop.id, addr: snoop.addr, need: rsp_handed});
        snoops_packed++;
      end
      if ((!snoop_valid || snoop_ready) && snoops_left > 0 && !fail_stop &&
          $urandom_range(99) < pct_snoop) begin
        snoop_valid <= 1'b1;
        snoop.id <= 5'($urandom());
        snoop.addr <= {$urandom(), 8'($urandom())};
        snoops_left--;
      end else if (snoop_valid && snoop_ready) begin
        snoop_valid <= 1'b0;
      end
    end
  end

  // Chip class-C credits: a BI_RSP counts when presented, a snoop data slot when freed
  always @(negedge clk) begin
    bit held;
    if (rst_n && !in_reset && !fail_stop) begin
      if (credit_c !== cred_t'(c_now + c_next_prev)) begin
        report_error($sformatf("credit_c %0d, expected %0d", credit_c,
                               cred_t'(c_now + c_next_prev)));
      end
      held = 0;
      foreach (tb_snoop_busy[slot]) held |= tb_snoop_busy[slot];
      if (held && !snoop_data_held) report_error("snoop data held but not flagged");
      if (flit_running !== link_active) report_error("flit_running does not follow the link");
    end
    c_next_prev = c_next;
  end

  // Link control stand-in: fail-stop a few cycles after a failure
  always @(negedge clk) cycle++;

  // Retraining stand-in: the link drops for a while now and then
  bit link_drops = 0;
  int link_drop_count = 0;
  always @(posedge clk) begin
    if (link_drops && rst_n && !in_reset && cycle % 600 == 300) begin
      link_active <= 1'b0;
      link_drop_count++;
    end
    if (link_drops && rst_n && !in_reset && cycle % 600 == 360) link_active <= 1'b1;
  end

  // Report progress
  always @(posedge clk) begin
    if (cycle % 2000 == 0 && cycle != 0) begin
      $display("cycle %0d: %0d of %0d messages answered, %0d flits received", cycle, msgs_done,
               msgs_sent, flits_received);
    end
  end

  // Count ingress corrections and note the bank read that takes a forced flip
  always @(posedge clk) begin
    if (rst_n && ingress_sec) ingress_sec_seen++;
    if (rst_n && (u_dut.u_ingress.g_bank[0].u_ram.read_flip ||
                  u_dut.u_ingress.g_bank[1].u_ram.read_flip)) begin
      ingress_flip_cycle = cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && fail && fail_cycle < 0) fail_cycle = cycle;
    if (rst_n && auto_fail_stop && fail && cycle >= fail_cycle + 4) fail_stop <= 1'b1;
  end

  // Test helpers
  task automatic reset_dut(input bit quick = 0);
    in_reset = 1;
    rst_n <= 1'b0;
    fail_stop <= 1'b0;
    link_active <= 1'b0;
    link_fresh <= 1'b0;
    flit_q.delete();
    ing_expect.delete();
    wdb_jobs.delete();
    rsp_pool.delete();
    auto_left = 0;
    for (int tag = 0; tag < 256; tag++) begin
      tag_busy[tag] = 0;
      expect_packed[tag] = 0;
    end
    for (int port = 0; port < 4; port++) begin
      for (int slot = 0; slot < 128; slot++) rrb_busy[port][slot] = 0;
    end
    tags_busy = 0;
    host_reads_sent = 0;
    host_writes_sent = 0;
    msgs_sent = 0;
    msgs_done = 0;
    cpl_received = 0;
    data_received = 0;
    cpl_returned = 0;
    data_returned = 0;
    return_log_cpl.delete();
    return_log_data.delete();
    reads_popped = 0;
    slots_freed = 0;
    slots_freed_prev = 0;
    fail_cycle = -1;
    offend_cycle = -1;
    for (int stage = 0; stage < 3; stage++) wdb_pipe[stage] = '{default: 0};
    ans_expect.delete();
    snoop_expect.delete();
    answer_cycle.delete();
    return_log_snoop.delete();
    foreach (tb_snoop_busy[slot]) tb_snoop_busy[slot] = 0;
    ans_sent = 0;
    ans_done = 0;
    c_now = 0;
    c_next = 0;
    c_next_prev = 0;
    imm_read_count = 0;
    rsp_handed = 0;
    rsp_got = 0;
    snoops_left = 0;
    snoops_packed = 0;
    snoops_received = 0;
    snoops_returned = 0;
    snoop_ready_seen = 0;
    egr_wait   = 0;
    sender_gap = 0;
    // A reader left in a random state may present a read beyond the buffer in reset
    for (int index = 0; index < 4; index++) begin
      noise_valid <= reset_noise && index < 3;
      noise_slot  <= wdb_idx_t'($urandom_range(127, WDB_WORDS));
      @(posedge clk);
    end
    noise_valid <= 1'b0;
    rst_n <= 1'b1;
    in_reset = 0;
    if (quick) begin
      // Leave the link up from the first cycle out of reset
      link_active <= 1'b1;
      return;
    end
    @(posedge clk);
    link_fresh <= 1'b1;
    @(posedge clk);
    link_fresh  <= 1'b0;
    link_active <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_quiet(input int limit);
    int start;
    start = cycle;
    while ((msgs_done < msgs_sent || auto_left > 0 || flit_q.size() != 0 ||
            ans_done < ans_sent || snoops_left > 0 || snoop_expect.size() != 0 ||
            (pct_wdb_act > 0 && wdb_jobs.size() != 0)) &&
           cycle - start < limit && !fail) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (msgs_done != msgs_sent) begin
      report_error($sformatf("%0d of %0d messages answered", msgs_done, msgs_sent));
    end
    if (ans_done != ans_sent) begin
      report_error($sformatf("%0d of %0d snoop answers presented", ans_done, ans_sent));
    end
    if (snoop_expect.size() != 0 || snoops_left != 0) begin
      report_error($sformatf("%0d snoops handed over but not received", snoop_expect.size()));
    end
    if (fail) report_error($sformatf("unexpected failure, reason %0d", fail_reason));
  endtask

  task automatic check_totals();
    if (credit_a !== cred_t'(host_reads_sent)) begin
      report_error($sformatf("credit_a %0d after %0d reads", credit_a, host_reads_sent));
    end
    if (credit_b !== cred_t'(host_writes_sent)) begin
      report_error($sformatf("credit_b %0d after %0d writes", credit_b, host_writes_sent));
    end
    if (u_dut.u_wdb.count_r != WDB_SLOTS) begin
      report_error($sformatf("%0d WDB slots free at the end", u_dut.u_wdb.count_r));
    end
    if (credit_c !== cred_t'(ans_sent)) begin
      report_error($sformatf("credit_c %0d after %0d snoop answers", credit_c, ans_sent));
    end
    if (snoop_data_held || ans_pending || snoop_credit_full) begin
      report_error("snoop data or answers still held at the end");
    end
  endtask

  // Queue a flit of messages, tags taken here
  task automatic queue_flit(input int ops[$], input bit accept);
    host_flit_t flit;
    int tag;
    flit.accept = accept;
    foreach (ops[index]) begin
      tag = op_is_answer(ops[index]) ? $urandom_range(255) : take_tag();
      flit.msgs.push_back(make_msg(ops[index], tag));
      if (accept && op_is_answer(ops[index])) begin
        ans_sent++;
      end else if (accept) begin
        msgs_sent++;
        if (op_is_read(ops[index])) host_reads_sent++;
        else host_writes_sent++;
      end
    end
    flit.body = pack_body(flit.msgs);
    flit_q.push_back(flit);
  endtask

  task automatic queue_raw(input bit [BODY_W-1:0] body);
    host_flit_t flit;
    flit.accept = 0;
    flit.body   = body;
    flit_q.push_back(flit);
  endtask

  task automatic expect_fail(input fail_reason_e reason, input string what);
    int start;
    int seen;
    start = cycle;
    while (!fail && cycle - start < 200) @(posedge clk);
    seen = cycle;
    if (!fail) begin
      report_error($sformatf("%s: no failure", what));
    end else begin
      if (fail_reason !== reason) begin
        report_error($sformatf("%s: reason %0d, expected %0d", what, fail_reason, reason));
      end
      if (offend_cycle < 0 || seen - offend_cycle > 8) begin
        report_error($sformatf("%s: failure %0d cycles after the flit", what, seen - offend_cycle));
      end
      if (seen - offend_cycle > worst_fail_latency) worst_fail_latency = seen - offend_cycle;
      $display("cycle %0d: %s fails the port with reason %0d, %0d cycles after the flit", cycle,
               what, fail_reason, seen - offend_cycle);
    end
    repeat (10) @(posedge clk);
    if (!fail_stop) report_error("fail-stop not applied");
    if (req_valid || rsp_ready || flit_out_valid || egr_valid) begin
      report_error($sformatf("%s: port still active after fail-stop", what));
    end
    if (ing_expect.size() != 0 && what != "") begin
      // Requests queued before the failure may or may not have left; none of the
      // offending flit can follow
      ing_expect.delete();
    end
  endtask

  // Tests
  task automatic test_random(input int count);
    auto_left = count;
    wait_quiet(WATCHDOG / 2);
    check_totals();
    $display("cycle %0d: %0d messages, %0d CPL, %0d RD_DATA in %0d flits, %0d link drops", cycle,
             msgs_sent, cpl_received, data_received, flits_received, link_drop_count);
  endtask

  task automatic test_malformed();
    bit [BODY_W-1:0] body;
    host_msg_t msgs[$];
    int tag;
    for (int kind = 0; kind < 8; kind++) begin
      reset_dut();
      auto_left = 30;
      repeat (60) @(posedge clk);
      msgs.delete();
      tag = take_tag();
      msgs.push_back(make_msg(OPC_RD_REQ, tag));
      tag = take_tag();
      msgs.push_back(make_msg(OPC_WR_FULL, tag));
      body = pack_body(msgs);
      case (kind)
        0: body[64*1+:4] = 4'(OPC_CPL);
        1: body[64*1+14+:10] = 10'h200;
        2: body[64*0+12+:2] = 2'd1;
        3: body[64*3+:64] = {40'h1234, 10'd0, 2'd0, 8'd77, 4'(OPC_RD_REQ)};
        4: body[64*2+:64] = {40'h0, 10'd0, 2'd0, 8'd5, 4'd0};
        5: begin
          msgs.delete();
          for (int index = 0; index < 5; index++) begin
            tag = take_tag();
            msgs.push_back(make_msg(OPC_RD_REQ, tag));
          end
          body = pack_body(msgs);
          body[64*5+:64] = {40'h55, 10'd0, 2'd0, 8'd99, 4'(OPC_WR_PART)};
        end
        6: begin
          msgs.delete();
          for (int index = 0; index < 4; index++) begin
            tag = take_tag();
            msgs.push_back(make_msg(OPC_WR_FULL, tag));
          end
          body = pack_body(msgs);
        end
        default: body[64*2+:64] = {40'h0, 10'd0, 2'd0, 8'd0, 4'd11};
      endcase
      while (auto_left > 0) @(posedge clk);
      queue_raw(body);
      expect_fail(FS_MALFORMED, $sformatf("malformed layout %0d", kind));
    end
  endtask

  task automatic test_layouts();
    int ops[$];
    // Partial write ending in slot 5, empty flit, mask of zeros, three lines
    ops = '{OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_WR_PART};
    queue_flit(ops, 1);
    queue_raw('0);
    ops = '{OPC_WR_PART, OPC_WR_PART, OPC_WR_PART};
    queue_flit(ops, 1);
    flit_q[$].msgs[1].mask = '0;
    flit_q[$].body = pack_body(flit_q[$].msgs);
    ops = '{OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ};
    queue_flit(ops, 1);
    ops = '{OPC_WR_FULL, OPC_RD_REQ, OPC_WR_PART, OPC_WR_FULL, OPC_RD_REQ};
    queue_flit(ops, 1);
    wait_quiet(5000);
    check_totals();
  endtask

  task automatic test_live_tag();
    int ops[$];
    host_flit_t flit;
    // A second request on a tag still outstanding
    hold_dec = 1;
    ops = '{OPC_RD_REQ, OPC_WR_FULL};
    queue_flit(ops, 1);
    repeat (20) @(posedge clk);
    flit.accept = 0;
    flit.msgs.push_back(make_msg(OPC_RD_REQ, ing_expect[0].tag));
    flit.body = pack_body(flit.msgs);
    flit_q.push_back(flit);
    expect_fail(FS_LIVE_TAG, "live tag");
    hold_dec = 0;

    // Two requests on one tag in the same flit
    reset_dut();
    flit.msgs.delete();
    flit.msgs.push_back(make_msg(OPC_RD_REQ, 33));
    flit.msgs.push_back(make_msg(OPC_WR_PART, 34));
    flit.msgs.push_back(make_msg(OPC_RD_REQ, 33));
    flit.body = pack_body(flit.msgs);
    flit_q.push_back(flit);
    expect_fail(FS_LIVE_TAG, "tag twice in a flit");
  endtask

  task automatic test_credit_overrun();
    int ops[$];
    // One read beyond the 128 credits
    hold_dec = 1;
    for (int index = 0; index < RDREQ_CREDITS / 4; index++) begin
      ops = '{OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ};
      queue_flit(ops, 1);
    end
    while (flit_q.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (fail) report_error("failure with every read within its credit");
    ops = '{OPC_RD_REQ};
    queue_flit(ops, 0);
    expect_fail(FS_CREDIT, "read credit overrun");

    // One write beyond the 96 credits
    reset_dut();
    hold_dec = 1;
    for (int index = 0; index < WRREQ_CREDITS / 3; index++) begin
      ops = '{OPC_WR_FULL, OPC_WR_PART, OPC_WR_FULL};
      queue_flit(ops, 1);
    end
    while (flit_q.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (fail) report_error("failure with every write within its credit");
    ops = '{OPC_WR_FULL};
    queue_flit(ops, 0);
    expect_fail(FS_CREDIT, "write credit overrun");
    hold_dec = 0;

    // Host returns a completion credit it never received
    reset_dut();
    auto_left = 20;
    wait_quiet(5000);
    repeat (50) @(posedge clk);
    over_return_a = 1;
    offend_cycle  = cycle;
    expect_fail(FS_CREDIT, "completion credit over-return");
    over_return_a = 0;
  endtask

  task automatic test_release(input int count);
    int start;
    pct_error_write = 100;
    pct_read = 0;
    auto_left = count;
    start = cycle;
    wait_quiet(WATCHDOG / 2);
    check_totals();
    $display("cycle %0d: %0d error writes released, credit_b %0d", cycle, host_writes_sent,
             credit_b);
    if (host_writes_sent != count) report_error("not every error write was sent");
    pct_error_write = 0;
    pct_read = 30;
    auto_left = 100;
    wait_quiet(WATCHDOG / 4);
    check_totals();
  endtask

  task automatic test_throughput();
    int  start_lines;
    int  start_flits;
    int  start_cycle;
    int  offer;
    real lines_per_flit;
    // Host reads only, never waiting, with prompt credit returns
    pct_read = 100;
    pct_gap = 0;
    pct_req_ready = 100;
    pct_egr_ready = 100;
    pct_error_read = 0;
    pct_poison = 0;
    return_delay = 8;
    auto_left = 3000;
    repeat (400) @(posedge clk);
    start_lines = lines_received;
    start_flits = flits_received;
    start_cycle = cycle;
    repeat (400) @(posedge clk);
    offer = (cycle - start_cycle) / 4;
    lines_per_flit = real'(lines_received - start_lines) / real'(offer);
    $display("MEASURE rx_lines_per_flit %0.2f lines target 3", lines_per_flit);
    if (lines_per_flit < 2.9) report_error("read data does not fill three lines per flit");
    wait_quiet(WATCHDOG / 2);
    check_totals();
  endtask

  task automatic test_intake();
    int ops[$];
    int start;
    real rate;
    // Six requests in every flit at full rate, drained at one per cycle
    pct_req_ready = 100;
    for (int index = 0; index < 20; index++) begin
      ops = '{OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ};
      queue_flit(ops, 1);
    end
    pct_gap = 0;
    start   = cycle;
    while (reads_popped < 120 && cycle - start < 2000) @(posedge clk);
    rate = 120.0 / real'(cycle - start);
    $display("MEASURE ingress_rate %0.2f requests_per_cycle target 1", rate);
    if (rate < 0.95) report_error("the ingress queue does not drain at one per cycle");
    $display("MEASURE unpack_latency %0d cycles target 2", first_req_cycle - first_flit_cycle - 1);
    if (first_req_cycle - first_flit_cycle - 1 > 2) report_error("unpack takes over two cycles");
    wait_quiet(5000);
    check_totals();
  endtask

  task automatic test_pack_latency();
    int ops[$];
    int start;
    int ready_seen;
    // One write, answered once its data is read; time the CPL into a flit
    ftx_every_four = 0;
    pct_wdb_act = 100;
    ops = '{OPC_WR_FULL};
    queue_flit(ops, 1);
    rsp_offer_cycle = -1;
    while (rsp_offer_cycle < 0) @(posedge clk);
    ready_seen = -1;
    start = rsp_offer_cycle;
    while (flits_received == 0 && cycle - start < 100) begin
      @(posedge clk);
      if (flit_out_valid && ready_seen < 0) ready_seen = cycle;
    end
    $display("MEASURE pack_latency %0d cycles target 2", ready_seen - start - 1);
    if (ready_seen < 0 || ready_seen - start - 1 > 2) report_error("packing takes over two cycles");
    wait_quiet(5000);
  endtask

  task automatic test_starve();
    int start;
    int waited;
    // The host grants two read-data credits and returns none
    partner_credit_b = 2;
    hold_returns = 1;
    cfg.starve_limit = 16'd3;
    pct_read = 100;
    pct_error_read = 0;
    auto_left = 8;
    while (data_received < 2) @(posedge clk);
    start = cycle;
    while (!fail && cycle - start < 20 * TIMEOUT_TICK) @(posedge clk);
    waited = cycle - start;
    $display("cycle %0d: starved after %0d cycles, limit %0d", cycle, waited, 3 * TIMEOUT_TICK);
    if (!fail || fail_reason !== FS_STARVED) report_error("no starvation fail-stop");
    if (waited < 2 * TIMEOUT_TICK || waited > 4 * TIMEOUT_TICK + 20) begin
      report_error("starvation limit not kept");
    end
    repeat (10) @(posedge clk);
    if (rsp_ready || req_valid || flit_out_valid) report_error("port active after fail-stop");
  endtask

  task automatic test_sram_flip();
    int ops[$];
    // Two single-bit flips and one double-bit flip, each forced into a waiting write
    for (int trial = 0; trial < 3; trial++) begin
      pct_wdb_act = 0;
      ops = '{OPC_WR_FULL, OPC_WR_PART};
      queue_flit(ops, 1);
      while (wdb_jobs.size() < 2) @(posedge clk);
      $display("cycle %0d: flip %0d forced into a waiting write", cycle, trial);
      if (trial < 2) flip_next_one = 1;
      else flip_next_two = 1;
      pct_wdb_act = 100;
      while (flip_next_one || flip_next_two) @(posedge clk);
      while (wdb_jobs.size() != 0) @(posedge clk);
    end
    wait_quiet(5000);
    $display("cycle %0d: %0d corrections, %0d double-bit errors flagged", cycle, sec_seen,
             ded_seen);
    if (sec_seen != 2 || ded_seen != 1) report_error("forced WDB flips not all seen");
  endtask

  // Queue six reads behind a stalled translation, so all but the first sit in the banks
  task automatic queue_behind_stall();
    int ops[$];
    hold_dec = 1;
    ops = '{OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ, OPC_RD_REQ};
    queue_flit(ops, 1);
    repeat (30) @(posedge clk);
    if (u_dut.u_ingress.count_r < 4) report_error("reads did not queue in the banks");
  endtask

  function automatic logic [63:0] ingress_pattern(input int bits);
    int first;
    int second;
    logic [63:0] pattern;
    first = $urandom_range(63);
    second = (first + $urandom_range(62, 1)) % 64;
    pattern = '0;
    pattern[first] = 1'b1;
    if (bits == 2) pattern[second] = 1'b1;
    return pattern;
  endfunction

  task automatic test_ingress_flip();
    int start;
    // A single-bit flip in each bank is corrected and counted once
    queue_behind_stall();
    $display("cycle %0d: one bit flipped in the next read of each ingress bank", cycle);
    u_dut.u_ingress.g_bank[0].u_ram.flip_next_read(ingress_pattern(1));
    u_dut.u_ingress.g_bank[1].u_ram.flip_next_read(ingress_pattern(1));
    hold_dec = 0;
    wait_quiet(5000);
    check_totals();
    $display("cycle %0d: %0d ingress corrections", cycle, ingress_sec_seen);
    if (ingress_sec_seen != 2) report_error("ingress corrections not counted exactly");

    // A double-bit flip in bank 0 stops the queue at the third read, which is the first
    // read of bank 0 because the first read bypassed the banks
    reset_dut();
    ingress_sec_seen = 0;
    ingress_flip_cycle = -1;
    queue_behind_stall();
    $display("cycle %0d: two bits flipped in the next read of ingress bank 0", cycle);
    u_dut.u_ingress.g_bank[0].u_ram.flip_next_read(ingress_pattern(2));
    hold_dec = 0;
    start = cycle;
    while (!fail && cycle - start < 200) @(posedge clk);
    if (!fail) begin
      report_error("ingress double-bit error did not fail the port");
    end else begin
      $display("cycle %0d: reason %0d, %0d cycles after the bank read, %0d reads passed on",
               cycle, fail_reason, cycle - ingress_flip_cycle, reads_popped);
      if (fail_reason !== FS_INGRESS_ECC) report_error("fail-stop reason not ingress queue ECC");
      if (ingress_flip_cycle < 0 || cycle - ingress_flip_cycle > 8) begin
        report_error("ingress fail-stop more than 8 cycles after the read");
      end
      if (reads_popped != 2) report_error("requests other than the two ahead were passed on");
      if (cycle - ingress_flip_cycle > worst_fail_latency) begin
        worst_fail_latency = cycle - ingress_flip_cycle;
      end
    end
    repeat (10) @(posedge clk);
    if (!fail_stop || req_valid) report_error("ingress queue still offers after the fail-stop");
    if (ingress_sec_seen != 0) report_error("double-bit error counted as a correction");
    reset_dut();
  endtask

  task automatic test_fail_stop();
    int ops[$];
    // Fail-stop in mid-traffic drops queued requests and responses
    hold_dec  = 1;
    auto_left = 200;
    repeat (300) @(posedge clk);
    fail_stop <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (req_valid || rsp_ready || flit_out_valid || egr_valid) begin
      report_error("port active after fail-stop");
    end
    auto_left = 0;
    hold_dec  = 0;
    repeat (20) @(posedge clk);
    if (req_valid) report_error("dropped requests still offered");

    // An access in the first cycle after reset
    reset_dut(1);
    ops = '{OPC_RD_REQ, OPC_WR_PART};
    queue_flit(ops, 1);
    repeat (2) @(posedge clk);
    if (!flit_in_valid) report_error("first flit not sent right after reset");
    wait_quiet(2000);
    check_totals();

    // Reset in mid-traffic, then traffic again
    pct_req_ready = 20;
    auto_left = 400;
    repeat (150) @(posedge clk);
    pct_req_ready = 80;
    $display("cycle %0d: reset with %0d of %0d messages answered", cycle, msgs_done, msgs_sent);
    reset_dut();
    auto_left = 300;
    wait_quiet(WATCHDOG / 4);
    check_totals();
    $display("cycle %0d: %0d messages answered after the reset", cycle, msgs_done);
  endtask


  // Shared-extent tests

  task automatic test_random_coh(input int count);
    pct_own = 30;
    pct_answer = 25;
    pct_snoop = 30;
    snoops_left = count / 2;
    test_random(count);
    $display("cycle %0d: %0d snoop answers, %0d BI_SNP received", cycle, ans_sent, snoops_received);
    if (ans_sent < count / 10 || snoops_received != count / 2) begin
      report_error("too little coherence traffic");
    end
  endtask

  task automatic test_snoop_answers();
    int ops[$];
    int start;
    // Answers beside requests, each line read in the cycle its answer is presented
    pct_wdb_act = 0;
    imm_reads = 1;
    ops = '{OPC_BI_RSP, OPC_BI_RSP_DATA, OPC_RD_OWN, OPC_WB, OPC_BI_RSP_DATA, OPC_BI_RSP};
    queue_flit(ops, 1);
    // The snoop line is the last line of the flit but its answer comes first
    ops = '{OPC_WR_FULL, OPC_WR_PART, OPC_BI_RSP_DATA, OPC_BI_RSP};
    queue_flit(ops, 1);
    ops = '{OPC_BI_RSP_DATA, OPC_BI_RSP_DATA, OPC_BI_RSP_DATA, OPC_BI_RSP, OPC_BI_RSP, OPC_BI_RSP};
    queue_flit(ops, 1);
    ops = '{OPC_BI_RSP, OPC_BI_RSP, OPC_BI_RSP, OPC_BI_RSP, OPC_BI_RSP, OPC_BI_RSP};
    queue_flit(ops, 1);
    ops = '{OPC_RD_REQ, OPC_BI_RSP_DATA, OPC_RD_OWN, OPC_WB, OPC_WB};
    queue_flit(ops, 1);
    start = cycle;
    while (ans_done < ans_sent && cycle - start < 500) @(posedge clk);
    $display("cycle %0d: %0d answers presented, %0d snoop lines read at presentation", cycle,
             ans_done, imm_read_count);
    if (imm_read_count != 7) report_error("not every snoop line was read at its answer");
    imm_reads = 0;
    pct_wdb_act = 70;
    wait_quiet(5000);
    check_totals();

    // One answer a cycle at most, and the queue keeps up with six answers a flit
    pct_gap = 0;
    for (int index = 0; index < 12; index++) begin
      ops = '{OPC_BI_RSP, OPC_BI_RSP, OPC_BI_RSP, OPC_BI_RSP, OPC_BI_RSP_DATA, OPC_BI_RSP};
      queue_flit(ops, 1);
      while (int'(cred_t'(ans_sent - int'(credit_c))) > 6) @(posedge clk);
    end
    wait_quiet(5000);
    check_totals();
    for (int index = 1; index < answer_cycle.size(); index++) begin
      if (answer_cycle[index] == answer_cycle[index-1]) report_error("two answers in one cycle");
    end

    // Sixteen snoop lines held fill the class; the seventeenth message overruns it
    reset_dut();
    pct_wdb_act = 0;
    for (int index = 0; index < 5; index++) begin
      ops = '{OPC_BI_RSP_DATA, OPC_BI_RSP_DATA, OPC_BI_RSP_DATA};
      queue_flit(ops, 1);
    end
    ops = '{OPC_BI_RSP_DATA, OPC_RD_REQ};
    queue_flit(ops, 1);
    start = cycle;
    while (ans_done < 16 && cycle - start < 500) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!snoop_credit_full || !snoop_data_held) report_error("sixteen held lines not flagged full");
    if (credit_c !== 8'd0) report_error("class-C credit returned for held data");
    $display("cycle %0d: sixteen snoop lines held, class C full", cycle);
    pct_wdb_act = 100;
    pct_drop = 100;
    while (c_next == 0) @(posedge clk);
    pct_wdb_act = 0;
    repeat (4) @(posedge clk);
    if (snoop_credit_full) report_error("class C still full after a drop");
    if (credit_c !== 8'd1) report_error("drop did not return its class-C credit");
    ops = '{OPC_BI_RSP_DATA};
    queue_flit(ops, 1);
    while (ans_done < 17) @(posedge clk);
    repeat (4) @(posedge clk);
    ops = '{OPC_BI_RSP};
    queue_flit(ops, 0);
    expect_fail(FS_CREDIT, "class-C overrun");
    pct_drop = 30;
  endtask

  task automatic test_snoop_malformed();
    bit [BODY_W-1:0] body;
    host_msg_t msgs[$];
    for (int kind = 0; kind < 5; kind++) begin
      reset_dut();
      pct_own = 30;
      pct_answer = 20;
      auto_left = 30;
      while (auto_left > 0) @(posedge clk);
      repeat (30) @(posedge clk);
      msgs.delete();
      case (kind)
        0: begin
          msgs.push_back(make_msg(OPC_BI_RSP, 3));
          body = pack_body(msgs);
          body[64*0+24+:40] = 40'h1;
        end
        1: begin
          msgs.push_back(make_msg(OPC_RD_OWN, take_tag()));
          msgs.push_back(make_msg(OPC_BI_RSP_DATA, 4));
          body = pack_body(msgs);
          body[64*1+63] = 1'b1;
        end
        2: begin
          msgs.push_back(make_msg(OPC_WB, take_tag()));
          msgs.push_back(make_msg(OPC_BI_RSP_DATA, 5));
          msgs.push_back(make_msg(OPC_WR_FULL, take_tag()));
          msgs.push_back(make_msg(OPC_BI_RSP_DATA, 6));
          body = pack_body(msgs);
        end
        3: begin
          msgs.push_back(make_msg(OPC_BI_RSP, 7));
          body = pack_body(msgs);
          body[64*1+:64] = {40'h0, 10'd0, 2'd0, 8'd7, 4'd12};
        end
        default: begin
          msgs.push_back(make_msg(OPC_WB, take_tag()));
          msgs.push_back(make_msg(OPC_BI_RSP, 8));
          body = pack_body(msgs);
          body[64*1+12+:2] = 2'd2;
        end
      endcase
      queue_raw(body);
      expect_fail(FS_MALFORMED, $sformatf("shared-extent malformed layout %0d", kind));
    end
  endtask

  task automatic test_snoop_pack();
    int start;
    // A limit of four: four BI_SNP go out and the fifth waits for a return
    partner_credit_c = 8'd4;
    hold_snoop_returns = 1;
    pct_snoop = 100;
    snoops_left = 10;
    start = cycle;
    while (snoops_received < 4 && cycle - start < 300) @(posedge clk);
    repeat (100) @(posedge clk);
    $display("cycle %0d: %0d BI_SNP received with a limit of 4 and no returns", cycle,
             snoops_received);
    if (snoops_received != 4 || snoops_packed != 4) report_error("snoop limit not kept");
    if (snoop_ready) report_error("snoop ready without a class-C credit");
    hold_snoop_returns = 0;
    wait_quiet(3000);
    check_totals();
    if (snoops_received != 10) report_error("snoops lost");

    // Returning a credit for a snoop never sent
    repeat (50) @(posedge clk);
    over_return_c = 1;
    offend_cycle  = cycle;
    expect_fail(FS_CREDIT, "class-C over-return");
    over_return_c = 0;

    // The limit comes from the training word, less one, and is 1 at least
    reset_dut();
    partner_credit_c = 8'd1;
    hold_snoop_returns = 1;
    pct_snoop = 100;
    snoops_left = 3;
    repeat (200) @(posedge clk);
    if (snoops_received != 1) report_error("a limit of one let more than one snoop out");
    hold_snoop_returns = 0;
    wait_quiet(3000);
    check_totals();
    partner_credit_c = 8'd8;
  endtask

  task automatic test_snoop_starve();
    int start;
    int waited;
    // A BI_SNP that waits for a host class-C credit starves like a response
    partner_credit_c = 8'd2;
    hold_snoop_returns = 1;
    cfg.starve_limit = 16'd3;
    pct_snoop = 100;
    snoops_left = 3;
    auto_left = 40;
    while (snoops_received < 2) @(posedge clk);
    start = cycle;
    while (!fail && cycle - start < 20 * TIMEOUT_TICK) @(posedge clk);
    waited = cycle - start;
    $display("cycle %0d: snoop starved after %0d cycles, limit %0d", cycle, waited,
             3 * TIMEOUT_TICK);
    if (!fail || fail_reason !== FS_STARVED) report_error("no starvation fail-stop for a snoop");
    if (waited < 2 * TIMEOUT_TICK || waited > 4 * TIMEOUT_TICK + 20) begin
      report_error("starvation limit not kept for a snoop");
    end

    // A snoop that waits while the link is down does not starve
    reset_dut();
    hold_snoop_returns = 0;
    partner_credit_c = 8'd8;
    link_active <= 1'b0;
    pct_snoop = 100;
    snoops_left = 1;
    repeat (6 * TIMEOUT_TICK) @(posedge clk);
    if (fail) report_error("a snoop starved while the link was down");
    if (snoops_packed != 0) report_error("a snoop packed while the link was down");
    link_active <= 1'b1;
    wait_quiet(2000);
    check_totals();
    if (snoops_received != 1) report_error("the waiting snoop was not sent once the link ran");
    cfg.starve_limit = 16'd0;
  endtask

  task automatic test_snoop_order();
    int start;
    int received_before;
    // Responses and snoops at full rate, the host checks the order of every snoop
    pct_read = 60;
    pct_own = 30;
    pct_req_ready = 100;
    pct_wdb_act = 100;
    pct_egr_ready = 50;
    pct_snoop = 60;
    snoops_left = 2000;
    ftx_every_four = 0;
    auto_left = 3000;
    wait_quiet(WATCHDOG / 2);
    check_totals();
    $display("cycle %0d: %0d responses and %0d BI_SNP in order", cycle, rsp_got, snoops_received);

    // Responses stuck on host credits hold no snoop back
    partner_credit_a = 8'd1;
    partner_credit_b = 8'd1;
    hold_returns = 1;
    pct_snoop = 0;
    auto_left = 40;
    start = cycle;
    while (!(rsp_valid && !rsp_ready && rsp_pool.size() > 4) && cycle - start < 3000) begin
      @(posedge clk);
    end
    if (!(rsp_valid && !rsp_ready)) report_error("responses never waited for credits");
    received_before = snoops_received;
    snoops_left = 20;
    pct_snoop = 100;
    start = cycle;
    while (snoops_received < received_before + 8 && cycle - start < 400) @(posedge clk);
    $display("cycle %0d: 8 BI_SNP sent in %0d cycles while a response waits for credits", cycle,
             cycle - start);
    if (snoops_received < received_before + 8) report_error("BI_SNP waits behind a response short of credits");
    if (!(rsp_valid && !rsp_ready)) report_error("the response stopped waiting");
    hold_returns = 0;
    wait_quiet(WATCHDOG / 4);
    check_totals();
  endtask

  task automatic test_coh_fail();
    fail_reason_e reasons[3] = '{FS_SNOOP_ID, FS_SNOOP_DATA, FS_SNOOP_TIMEOUT};
    foreach (reasons[index]) begin
      reset_dut();
      auto_left = 50;
      repeat (100) @(posedge clk);
      coh_fail <= 1'b1;
      coh_reason <= reasons[index];
      offend_cycle = cycle;
      @(posedge clk);
      coh_fail <= 1'b0;
      coh_reason <= '0;
      expect_fail(reasons[index], $sformatf("coherence fail-stop %0d", reasons[index]));
      if (snoop_ready) report_error("snoop ready after fail-stop");
    end
  endtask

  task automatic test_answers_after_stop();
    int ops[$];
    int start;
    // Answers of a flit accepted before the fail-stop are still presented with their data
    auto_fail_stop = 0;
    pct_wdb_act = 0;
    ops = '{OPC_BI_RSP_DATA, OPC_BI_RSP, OPC_BI_RSP_DATA, OPC_BI_RSP, OPC_BI_RSP_DATA, OPC_BI_RSP};
    queue_flit(ops, 1);
    while (!flit_in_valid) @(posedge clk);
    repeat (2) @(posedge clk);
    fail_stop <= 1'b1;
    start = cycle;
    while (ans_pending && cycle - start < 100) @(posedge clk);
    $display("cycle %0d: %0d of 6 answers presented after the fail-stop, pending cleared after %0d cycles",
             cycle, ans_done, cycle - start);
    if (ans_done != 6) report_error("answers of an accepted flit lost at the fail-stop");
    if (cycle - start > 24) report_error("answers still pending over 24 cycles after the fail-stop");
    if (!snoop_data_held) report_error("snoop data not held after the fail-stop");
    // Snoop data slots are still read and dropped after the fail-stop
    pct_drop = 50;
    pct_wdb_act = 100;
    start = cycle;
    while (wdb_jobs.size() != 0 && cycle - start < 100) @(posedge clk);
    repeat (6) @(posedge clk);
    if (snoop_data_held) report_error("snoop data still held after every slot was read or dropped");

    // A flit that arrives after the fail-stop gives no answer
    ops = '{OPC_BI_RSP};
    queue_flit(ops, 0);
    repeat (30) @(posedge clk);
    if (ans_done != 6) report_error("answer taken from a flit after the fail-stop");
    auto_fail_stop = 1;
  endtask


  initial begin
    cfg = '0;
    cfg.starve_limit = 16'd0;
    partner_credit_a = 8'd16;
    partner_credit_b = 8'd24;
    partner_credit_c = 8'd8;
    hdr_credit_c = '0;
    snoop_valid = 1'b0;
    snoop = '0;
    drop_valid = 1'b0;
    drop_slot = '0;
    coh_fail = 1'b0;
    coh_reason = '0;
    flit_out_ready = 1'b0;
    egr_ready = 1'b0;
    req_ready = 1'b0;
    hdr_valid = 1'b0;
    hdr_credit_a = '0;
    hdr_credit_b = '0;
    rsp = '0;
    egr_data = '0;
    release_slot = '0;
    wdb_rd_slot = '0;
    wdb_rd_last = 1'b0;
    flit_in = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($test$plusargs("ftx_random")) ftx_every_four = 0;
    if ($test$plusargs("link_drops")) link_drops = 1;
    if ($test$plusargs("hdr_noise")) hdr_noise = 1;
    if ($test$plusargs("reset_noise")) reset_noise = 1;
    $display("test %s", test_name);
    reset_dut();
    case (test_name)
      "random": test_random(3000);
      "credits_low": begin
        partner_credit_a = 8'd2;
        partner_credit_b = 8'd3;
        return_delay = 90;
        test_random(1000);
      end
      "malformed": test_malformed();
      "layouts": test_layouts();
      "live_tag": test_live_tag();
      "credit_overrun": test_credit_overrun();
      "release": test_release(600);
      "throughput": begin
        partner_credit_a = 8'd128;
        partner_credit_b = 8'd128;
        test_throughput();
      end
      "intake": test_intake();
      "pack_latency": test_pack_latency();
      "starve": test_starve();
      "sram_flip": test_sram_flip();
      "ingress_flip": test_ingress_flip();
      "fail_stop": test_fail_stop();
      "random_coh": test_random_coh(3000);
      "snoop_answers": test_snoop_answers();
      "snoop_malformed": test_snoop_malformed();
      "snoop_pack": test_snoop_pack();
      "snoop_order": test_snoop_order();
      "snoop_starve": test_snoop_starve();
      "coh_fail": test_coh_fail();
      "answers_after_stop": test_answers_after_stop();
      default: report_error($sformatf("unknown test %s", test_name));
    endcase
    if (worst_fail_latency > 0) begin
      $display("MEASURE msg_fail_latency %0d cycles target 64", worst_fail_latency);
    end
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("test failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $error("watchdog");
    $finish;
  end

endmodule
