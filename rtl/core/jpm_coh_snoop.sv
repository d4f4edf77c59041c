// Snoop queue and snoop table of one host

module jpm_coh_snoop
  import jpm_pkg::*;
  import jpm_coh_pkg::*;
#(
    parameter int HOST        = 0,
    parameter int EXTENT_LOG2 = 28,
    parameter int TRACKERS    = HOST_TRK + SCRUB_TRK + COH_TRK
) (
    input logic i_clk,
    input logic i_rst_n,

    // Snoops decided by the slices this cycle, taken in slice order
    input logic    [NUM_AXI-1:0] i_push,
    input logic    [NUM_AXI-1:0] i_push_excl,
    input trk_id_t [NUM_AXI-1:0] i_push_trk,
    input dline_t  [NUM_AXI-1:0] i_push_dline,

    // Shared-extent table, for the host's own address
    input shx_entry_t [SHX_ENTRIES-1:0] i_shx,

    // Port
    output logic               o_snoop_valid,
    output snoop_t             o_snoop,
    input  logic               i_snoop_ready,
    input  logic               i_snoop_ans_valid,
    input  snoop_ans_t         i_snoop_ans,
    output logic               o_snoop_drop_valid,
    output snoop_slot_t        o_snoop_drop_slot,
    output logic               o_coh_fail,
    output logic        [ 3:0] o_coh_reason,
    input  logic               i_fail_stop,
    input  logic               i_snoop_ans_pending,
    input  logic               i_flit_running,
    input  logic               i_snoop_credit_full,
    input  logic               i_tick,
    input  logic        [15:0] i_snoop_timeout,

    // Answered snoops
    output logic        o_done_valid,
    output snoop_done_t o_done,

    // Status
    output logic [5:0] o_snoops_out,
    output logic       o_snoop_sent,
    output logic       o_snoop_data
);

  localparam int BANKS = COH_SNOOP_BANKS;
  localparam int BANK_DEPTH = TRACKERS / BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int BANK_SEL_W = $clog2(BANKS);
  localparam int POS_W = $clog2(TRACKERS + 1);
  localparam int ENTRY_W = $bits(coh_snoop_entry_t);
  localparam int LINE_OFF_W = EXTENT_LOG2 - 6;
  localparam logic [POS_W-1:0] LAST_POS = POS_W'(TRACKERS - 1);

  // Position after a step through the ring
  function automatic logic [POS_W-1:0] advance(input logic [POS_W-1:0] pos, input logic [2:0] step);
    logic [POS_W:0] sum;
    sum = (POS_W + 1)'(pos) + (POS_W + 1)'(step);
    return sum > (POS_W + 1)'(LAST_POS) ? POS_W'(sum - (POS_W + 1)'(TRACKERS)) : POS_W'(sum);
  endfunction

  // Queue state
  logic [POS_W-1:0] tail_r;
  logic [POS_W-1:0] head_r;
  logic [POS_W-1:0] count_r;
  logic [POS_W-1:0] count_nxt;
  logic [2:0] push_count;
  logic read_go;
  logic read_pending_r;
  logic [$clog2(BANKS)-1:0] read_bank_r;
  logic front_valid_r;
  coh_snoop_entry_t front_r;
  logic front_take;
  logic front_free;
  logic direct_valid;
  coh_snoop_entry_t direct_entry;

  // Bank ports
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_waddr;
  coh_snoop_entry_t [BANKS-1:0] bank_wdata;
  logic [BANKS-1:0][ENTRY_W-1:0] bank_rdata;

  // Snoop table
  logic [SNOOP_IDS-1:0] busy_r;
  logic [SNOOP_IDS-1:0] excl_r;
  trk_id_t trk_r[SNOOP_IDS];
  logic free_any;
  snoop_id_t free_id;
  logic send;
  haddr_t snoop_addr;
  logic mapped;
  logic hold_r;
  snoop_id_t hold_id_r;
  snoop_id_t send_id;

  // Answers and completions
  logic ans_known;
  snoop_id_t ans_id;
  logic ans_bad_data;
  logic flushing;
  logic tick_counts;
  logic timed_out;
  logic [15:0] ticks_r[SNOOP_IDS];
  logic flush_table;
  snoop_id_t flush_id;
  logic flush_front;
  logic [SNOOP_IDS-1:0] clear_mask;
  logic [5:0] busy_count;

  // Hand the first snoop straight to the free front register, and place the rest at
  // consecutive positions, so each bank takes one at most
  assign front_free = count_r == '0 && !read_pending_r && (!front_valid_r || front_take);

  always_comb begin
    logic [2:0] offset;
    logic [POS_W-1:0] pos;
    coh_snoop_entry_t entry;
    pos          = '0;
    entry        = '0;
    bank_we      = '0;
    bank_waddr   = '0;
    bank_wdata   = '0;
    direct_valid = 1'b0;
    direct_entry = '0;
    offset       = 0;
    for (int slice = 0; slice < NUM_AXI; slice++) begin
      if (i_push[slice]) begin
        entry.trk   = i_push_trk[slice];
        entry.excl  = i_push_excl[slice];
        entry.dline = i_push_dline[slice];
        if (front_free && !direct_valid) begin
          direct_valid = 1'b1;
          direct_entry = entry;
        end else begin
          pos                             = advance(tail_r, offset);
          bank_we[pos[BANK_SEL_W-1:0]]    = 1'b1;
          bank_waddr[pos[BANK_SEL_W-1:0]] = BANK_ADDR_W'(pos >> BANK_SEL_W);
          bank_wdata[pos[BANK_SEL_W-1:0]] = entry;
          offset                          = offset + 1'b1;
        end
      end
    end
    push_count = offset;
  end

  // Read the front entry when the front register is free
  assign read_go = count_r != '0 && !read_pending_r && (!front_valid_r || front_take);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    jpm_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (bank_we[bank]),
        .i_waddr(bank_waddr[bank]),
        .i_wdata(bank_wdata[bank]),
        .i_re   (read_go && int'(head_r[BANK_SEL_W-1:0]) == bank),
        .i_raddr(BANK_ADDR_W'(head_r >> BANK_SEL_W)),
        .o_rdata(bank_rdata[bank])
    );
  end

  assign count_nxt = count_r + POS_W'(push_count) - POS_W'(read_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r         <= '0;
      head_r         <= '0;
      count_r        <= '0;
      read_pending_r <= 1'b0;
      front_valid_r  <= 1'b0;
    end else begin
      tail_r         <= advance(tail_r, push_count);
      count_r        <= count_nxt;
      read_pending_r <= read_go;
      if (read_go) begin
        head_r <= advance(head_r, 3'd1);
      end
      if (read_pending_r || direct_valid) begin
        front_valid_r <= 1'b1;
      end else if (front_take) begin
        front_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_go) begin
      read_bank_r <= head_r[BANK_SEL_W-1:0];
    end
    if (direct_valid) begin
      front_r <= direct_entry;
    end else if (read_pending_r) begin
      front_r <= bank_rdata[read_bank_r];
    end
  end

  // Find the lowest free snoop id
  always_comb begin
    free_any = 1'b0;
    free_id  = '0;
    for (int id = SNOOP_IDS - 1; id >= 0; id--) begin
      if (!busy_r[id]) begin
        free_any = 1'b1;
        free_id  = SNOOP_ID_W'(id);
      end
    end
  end

  // Address the line at the host's own extent index
  always_comb begin
    ext_idx_t device_extent;
    ext_idx_t host_index;
    device_extent = ext_idx_t'(front_r.dline >> LINE_OFF_W);
    host_index = '0;
    mapped = 1'b0;
    for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
      if (i_shx[entry].valid && i_shx[entry].dev == device_extent) begin
        host_index = i_shx[entry].index[HOST];
        mapped = i_shx[entry].member[HOST];
      end
    end
    snoop_addr = haddr_t'({host_index, front_r.dline[LINE_OFF_W-1:0]});
  end

  // Send the front snoop when an id is free, keeping the id while the port waits
  assign send_id       = hold_r ? hold_id_r : free_id;
  assign o_snoop_valid = front_valid_r && (free_any || hold_r) && !i_fail_stop;
  assign o_snoop.id    = send_id;
  assign o_snoop.addr  = snoop_addr;
  assign send          = o_snoop_valid && i_snoop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= o_snoop_valid && !i_snoop_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_id_r <= send_id;
  end

  // Judge the answer against the table
  assign ans_id       = i_snoop_ans.id[SNOOP_ID_W-1:0];
  assign ans_known    = i_snoop_ans.id < TAG_W'(SNOOP_IDS) && busy_r[ans_id];
  assign ans_bad_data = ans_known && i_snoop_ans.data && !excl_r[ans_id];

  // Complete a fail-stopped host's snoops without data, one a cycle, once the answers
  // of flits accepted before the fail-stop have been presented
  assign flushing     = i_fail_stop && !i_snoop_ans_pending && !i_snoop_ans_valid;

  always_comb begin
    flush_table = 1'b0;
    flush_id    = '0;
    for (int id = SNOOP_IDS - 1; id >= 0; id--) begin
      if (busy_r[id]) begin
        flush_table = flushing;
        flush_id    = SNOOP_ID_W'(id);
      end
    end
  end

  assign flush_front = flushing && !flush_table && front_valid_r;
  assign front_take  = send || flush_front;

  always_comb begin
    clear_mask = '0;
    if (i_snoop_ans_valid && ans_known) begin
      clear_mask[ans_id] = 1'b1;
    end
    if (flush_table) begin
      clear_mask[flush_id] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= (busy_r & ~clear_mask) | (send ? SNOOP_IDS'(1) << send_id : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      trk_r[send_id]  <= front_r.trk;
      excl_r[send_id] <= front_r.excl;
    end
  end

  // Name the tracker of each completion
  always_comb begin
    o_done_valid = 1'b0;
    o_done       = '0;
    o_done.host  = HOST_W'(HOST);
    if (i_snoop_ans_valid && ans_known) begin
      o_done_valid = 1'b1;
      o_done.trk   = trk_r[ans_id];
      o_done.data  = i_snoop_ans.data && !ans_bad_data;
      o_done.slot  = i_snoop_ans.slot;
    end else if (flush_table) begin
      o_done_valid = 1'b1;
      o_done.trk = trk_r[flush_id];
      o_done.poison = excl_r[flush_id];
    end else if (flush_front) begin
      o_done_valid = 1'b1;
      o_done.trk = front_r.trk;
      o_done.poison = front_r.excl;
    end
  end

  // Count ticks of each outstanding snoop while the port runs and has chip class-C credit
  assign tick_counts = i_tick && i_flit_running && !i_snoop_credit_full;

  always_ff @(posedge i_clk) begin
    for (int id = 0; id < SNOOP_IDS; id++) begin
      if (send && send_id == SNOOP_ID_W'(id)) begin
        ticks_r[id] <= 16'(tick_counts);
      end else if (busy_r[id] && tick_counts && ticks_r[id] != '1) begin
        ticks_r[id] <= ticks_r[id] + 1'b1;
      end
    end
  end

  // Time out in the tick that reaches the limit, so the port stops within the bound a cycle later
  always_comb begin
    timed_out = 1'b0;
    for (int id = 0; id < SNOOP_IDS; id++) begin
      if (busy_r[id] && i_snoop_timeout != '0 &&
          17'(ticks_r[id]) + 17'(tick_counts) >= 17'(i_snoop_timeout)) begin
        timed_out = !i_fail_stop;
      end
    end
  end

  // Drop unexpected data and ask for the fail-stop
  always_comb begin
    o_snoop_drop_valid = 1'b0;
    o_snoop_drop_slot  = i_snoop_ans.slot;
    o_coh_fail         = 1'b0;
    o_coh_reason       = FS_NONE;
    if (i_snoop_ans_valid) begin
      if (!ans_known) begin
        o_snoop_drop_valid = i_snoop_ans.data;
        o_coh_fail         = 1'b1;
        o_coh_reason       = FS_SNOOP_ID;
      end else if (ans_bad_data) begin
        o_snoop_drop_valid = 1'b1;
        o_coh_fail         = 1'b1;
        o_coh_reason       = FS_SNOOP_DATA;
      end
    end
    if (!o_coh_fail && timed_out) begin
      o_coh_fail   = 1'b1;
      o_coh_reason = FS_SNOOP_TIMEOUT;
    end
  end

  // Count the table and the messages
  always_comb begin
    busy_count = '0;
    for (int id = 0; id < SNOOP_IDS; id++) begin
      busy_count += 6'(busy_r[id]);
    end
  end

  assign o_snoops_out = busy_count;
  assign o_snoop_sent = send;
  assign o_snoop_data = i_snoop_ans_valid && i_snoop_ans.data;

  // Assertions
  a_snoop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snoop_valid && !i_snoop_ready |=> i_fail_stop || (o_snoop_valid && $stable(
      o_snoop
  )));
  a_snoop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snoop_valid |-> !$isunknown(o_snoop));
  a_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> !$isunknown(o_done));
  a_fail_with_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_coh_fail |-> o_coh_reason inside {FS_SNOOP_ID, FS_SNOOP_DATA, FS_SNOOP_TIMEOUT});
  a_no_snoop_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fail_stop |-> !o_snoop_valid);
  a_answer_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snoop_ans_valid |-> !$isunknown(
      i_snoop_ans
  ));
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(push_count) + 32'(busy_count) <= TRACKERS);
  a_banks_divide :
  assert property (@(posedge i_clk) TRACKERS % BANKS == 0);
  a_line_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snoop_valid |-> mapped);

endmodule
