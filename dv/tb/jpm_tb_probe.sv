// Queue occupancy probe

module jpm_tb_probe;

  localparam int HOSTS = 4;
  localparam int PORTS = 4;
  localparam int HOST_TRACKERS = 384;

  // Tracker memory states, in the order of the block's encoding
  localparam int STATE_CHAINED = 1;
  localparam int STATE_READY = 2;
  localparam int STATE_LISTED = 3;
  localparam int STATE_ISSUED = 4;
  localparam int STATE_DONE = 5;

  typedef struct {
    int     agent_queue;
    int     agent_credit_a;
    int     agent_credit_b;
    int     held_credit_a;
    int     held_credit_b;
    int     ingress;
    int     trackers;
    int     chained;
    int     ready;
    int     listed;
    int     issued;
    int     answered;
    int     lists;
    int     rrb[PORTS];
    longint stalls;
    longint allocations;
    longint reads;
    longint writes;
    longint responses_packed;
    longint received;
  } sample_t;

  int     interval = 0;
  longint stalls[HOSTS];
  longint allocations[HOSTS];
  longint reads[HOSTS];
  longint writes[HOSTS];
  longint responses_packed[HOSTS];
  longint received_before[HOSTS];

  // Count events between two prints
  always @(posedge tb_top.clk) begin
    for (int h = 0; h < HOSTS; h++) begin
      if (tb_top.u_dut.dec_valid[h] && !tb_top.u_dut.dec_ready[h]) stalls[h]++;
      if (tb_top.u_dut.dec_valid[h] && tb_top.u_dut.dec_ready[h]) allocations[h]++;
      if (tb_top.u_dut.rsp_valid[h] && tb_top.u_dut.rsp_ready[h]) responses_packed[h]++;
      for (int p = 0; p < PORTS; p++) begin
        if (tb_top.u_dut.rd_pop[p][h]) reads[h]++;
        if (tb_top.u_dut.wr_pop[p][h]) writes[h]++;
      end
    end
  end

  // The agents sit in a generate loop, so each is named by a constant
`define JPM_PROBE_AGENT(h) \
    h: begin \
      sample.agent_queue = tb_top.g_host[h].u_host.req_q.size(); \
      sample.agent_credit_a = int'(tb_top.g_host[h].u_host.sent_a - tb_top.g_host[h].u_host.peer_ret_a); \
      sample.agent_credit_b = int'(tb_top.g_host[h].u_host.sent_b - tb_top.g_host[h].u_host.peer_ret_b); \
      sample.held_credit_a = int'(tb_top.g_host[h].u_host.recv_a - tb_top.g_host[h].u_host.my_ret_a); \
      sample.held_credit_b = int'(tb_top.g_host[h].u_host.recv_b - tb_top.g_host[h].u_host.my_ret_b); \
      sample.ingress = int'(tb_top.u_dut.g_port[h].u_port.u_msg.u_ingress.count_r); \
    end

`define JPM_PROBE_PORT(p) \
    sample.rrb[p] = int'(tb_top.u_dut.u_mem.g_port[p].u_port.u_rrb.count_r[host]); \
    sample.lists += int'(tb_top.u_dut.u_trk.g_port[p].u_ready.count[host][0]) + \
        int'(tb_top.u_dut.u_trk.g_port[p].u_ready.count[host][1]);

  function automatic sample_t take(int host);
    sample_t sample;
    sample = '{default: 0, rrb: '{default: 0}};
    case (host)
      `JPM_PROBE_AGENT(0)
      `JPM_PROBE_AGENT(1)
      `JPM_PROBE_AGENT(2)
      `JPM_PROBE_AGENT(3)
      default: ;
    endcase
    `JPM_PROBE_PORT(0)
    `JPM_PROBE_PORT(1)
    `JPM_PROBE_PORT(2)
    `JPM_PROBE_PORT(3)
    sample.trackers = int'(tb_top.u_dut.u_trk.u_alloc.used_r[host]);

    // Walk the tracker table for the states of this host's trackers
    for (int i = 0; i < HOST_TRACKERS; i++) begin
      if (tb_top.u_dut.u_trk.valid_r[i] && int'(tb_top.u_dut.u_trk.host_r[i]) == host) begin
        case (int'(tb_top.u_dut.u_trk.mstate_r[i]))
          STATE_CHAINED: sample.chained++;
          STATE_READY: sample.ready++;
          STATE_LISTED: sample.listed++;
          STATE_ISSUED: sample.issued++;
          STATE_DONE: sample.answered++;
          default: ;
        endcase
      end
    end
    sample.stalls = stalls[host];
    sample.allocations = allocations[host];
    sample.reads = reads[host];
    sample.writes = writes[host];
    sample.responses_packed = responses_packed[host];
    sample.received = tb_top.model.received[host] - received_before[host];
    return sample;
  endfunction

`undef JPM_PROBE_AGENT
`undef JPM_PROBE_PORT

  function automatic void print(int host);
    sample_t s = take(host);
    $display("[%0d] probe host %0d: agent queue %0d, credits in use %0d/%0d, held back %0d/%0d; ingress %0d; %0d trackers: %0d chained, %0d ready, %0d listed, %0d issued, %0d done; lists %0d; RRB %0d/%0d/%0d/%0d; %0d allocated, %0d stalled; %0d reads and %0d writes issued; %0d packed, %0d received",
             tb_top.cycle, host, s.agent_queue, s.agent_credit_a, s.agent_credit_b, s.held_credit_a,
             s.held_credit_b, s.ingress, s.trackers, s.chained, s.ready, s.listed, s.issued, s.answered, s.lists,
             s.rrb[0], s.rrb[1], s.rrb[2], s.rrb[3], s.allocations, s.stalls, s.reads, s.writes, s.responses_packed,
             s.received);
  endfunction

  // Print every host and restart the event counts
  function automatic void print_all();
    for (int h = 0; h < HOSTS; h++) print(h);
    $display("[%0d] probe shared trackers free %0d", tb_top.cycle, tb_top.u_dut.u_trk.u_alloc.shared_free);
    for (int h = 0; h < HOSTS; h++) begin
      stalls[h] = 0;
      allocations[h] = 0;
      reads[h] = 0;
      writes[h] = 0;
      responses_packed[h] = 0;
      received_before[h] = tb_top.model.received[h];
    end
  endfunction

  // Turn the periodic print on (cycles) or off (0)
  function automatic void set_interval(int cycles);
    interval = cycles;
  endfunction

  initial begin
    void'($value$plusargs("probe=%d", interval));
    forever begin
      @(posedge tb_top.clk);
      if (interval > 0 && tb_top.cycle % interval == 0) print_all();
    end
  end

endmodule
