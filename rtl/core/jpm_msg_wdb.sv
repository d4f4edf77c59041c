// Write data buffer and its free list

module jpm_msg_wdb
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Free list head and allocation
    output wdb_idx_t [LINES_PER_FLIT-1:0] o_free_slot,
    output logic     [     WDB_IDX_W-1:0] o_free_count,
    input  logic     [               1:0] i_alloc_count,

    // Line writes
    input logic     i_wr_valid,
    input wdb_idx_t i_wr_slot,
    input line_t    i_wr_line,
    input mask_t    i_wr_mask,

    // Snoop data slots, words WDB_SLOTS and up
    output snoop_slot_t [LINES_PER_FLIT-1:0] o_snoop_free_slot,
    input  logic        [               1:0] i_snoop_alloc_count,
    input  logic                             i_snoop_drop_valid,
    input  snoop_slot_t                      i_snoop_drop_slot,
    output logic        [               1:0] o_snoop_freed,
    output logic                             o_snoop_held,

    // Write slots freed without a read
    input logic     i_release_valid,
    input wdb_idx_t i_release_slot,

    // Reads, data WDB_READ_LAT cycles later
    input  logic     i_rd_valid,
    input  wdb_idx_t i_rd_slot,
    input  logic     i_rd_last,
    output line_t    o_rd_data,
    output mask_t    o_rd_mask,
    output logic     o_rd_error,
    output logic     o_sec,

    // Slots returned to the free list this cycle
    output logic [1:0] o_freed
);

  localparam int DATA_W = LINE_W + MASK_W;
  localparam int CHECK_W = secded_check_w(DATA_W);
  localparam int WORD_W = DATA_W + CHECK_W;

  wdb_idx_t list_r[WDB_SLOTS];
  wdb_idx_t head_r;
  wdb_idx_t tail_r;
  logic [WDB_IDX_W-1:0] count_r;
  logic [WDB_SLOTS-1:0] busy_r;
  logic [WDB_SNOOP_SLOTS-1:0] snoop_busy_r;
  logic [WDB_SNOOP_SLOTS-1:0] snoop_taken;
  logic [WDB_SNOOP_SLOTS-1:0] snoop_freed;
  logic rd_snoop;
  logic rd_snoop_last;
  logic [SNOOP_SLOT_W:0] snoop_free_count;
  logic [1:0] free_count;
  wdb_idx_t [1:0] free_slot;
  logic [CHECK_W-1:0] wr_check;
  logic [WORD_W-1:0] rd_word;
  logic rd_valid_r;
  logic [DATA_W-1:0] rd_fixed;
  logic rd_sec;
  logic rd_ded;

  // Step a pointer around the list
  function automatic wdb_idx_t list_step(input wdb_idx_t pointer, input int amount);
    int sum;
    sum = int'(pointer) + amount;
    return WDB_IDX_W'(sum >= WDB_SLOTS ? sum - WDB_SLOTS : sum);
  endfunction

  // Offer the three slots at the head
  always_comb begin
    wdb_idx_t position;
    for (int index = 0; index < LINES_PER_FLIT; index++) begin
      position = list_step(head_r, index);
      o_free_slot[index] = 32'(position) < WDB_SLOTS ? list_r[position] : '0;
    end
  end

  assign o_free_count = count_r;

  // Tell write slots from snoop data slots by the word
  assign rd_snoop = 32'(i_rd_slot) >= WDB_SLOTS;
  assign rd_snoop_last = i_rd_valid && i_rd_last && rd_snoop;

  // Collect the write slots freed this cycle, a last read and a release
  always_comb begin
    free_count = 2'd0;
    free_slot  = '0;
    if (i_rd_valid && i_rd_last && !rd_snoop) begin
      free_slot[0] = i_rd_slot;
      free_count   = 2'd1;
    end
    if (i_release_valid) begin
      free_slot[free_count[0]] = i_release_slot;
      free_count = free_count + 2'd1;
    end
  end

  assign o_freed = free_count;

  // Free list, full of every slot after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < WDB_SLOTS; index++) begin
        list_r[index] <= WDB_IDX_W'(index);
      end
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= WDB_IDX_W'(WDB_SLOTS);
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (free_count > 2'(index)) begin
          list_r[list_step(tail_r, index)] <= free_slot[index];
        end
      end
      head_r  <= list_step(head_r, int'(i_alloc_count));
      tail_r  <= list_step(tail_r, int'(free_count));
      count_r <= count_r + WDB_IDX_W'(free_count) - WDB_IDX_W'(i_alloc_count);
    end
  end

  // Track slots in use for the checks below
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int index = 0; index < LINES_PER_FLIT; index++) begin
        if (2'(index) < i_alloc_count) begin
          busy_r[o_free_slot[index]] <= 1'b1;
        end
      end
      for (int index = 0; index < 2; index++) begin
        if (free_count > 2'(index)) begin
          busy_r[free_slot[index]] <= 1'b0;
        end
      end
    end
  end

  // Buffer with SECDED over data and mask
  jpm_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data ({i_wr_mask, i_wr_line}),
      .o_check(wr_check)
  );

  // The read word is registered below, so the RAM need not hold it. Reads are held off
  // in reset, where a reader in its power-up state may present any word number.
  jpm_ram_1r1w #(
      .DEPTH(WDB_WORDS),
      .WIDTH(WORD_W),
      .HOLD (1'b0)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid),
      .i_waddr(i_wr_slot),
      .i_wdata({wr_check, i_wr_mask, i_wr_line}),
      .i_re   (i_rd_valid && i_rst_n),
      .i_raddr(i_rd_slot),
      .o_rdata(rd_word)
  );

  jpm_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data (rd_word[DATA_W-1:0]),
      .i_check(rd_word[WORD_W-1:DATA_W]),
      .o_data (rd_fixed),
      .o_sec  (rd_sec),
      .o_ded  (rd_ded)
  );

  // Register the corrected word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      o_sec <= 1'b0;
      o_rd_error <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_valid;
      o_sec <= rd_valid_r && rd_sec;
      o_rd_error <= rd_valid_r && rd_ded;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      {o_rd_mask, o_rd_data} <= rd_fixed;
    end
  end

  // Offer the lowest free snoop data slots
  always_comb begin
    int found;
    found = 0;
    o_snoop_free_slot = '0;
    for (int index = 0; index < WDB_SNOOP_SLOTS; index++) begin
      if (!snoop_busy_r[index] && found < LINES_PER_FLIT) begin
        o_snoop_free_slot[found] = SNOOP_SLOT_W'(index);
        found++;
      end
    end
  end

  assign snoop_free_count = (SNOOP_SLOT_W + 1)'(WDB_SNOOP_SLOTS - $countones(snoop_busy_r));

  // Take snoop data slots on allocation, free them on a last read or a drop
  always_comb begin
    snoop_taken = '0;
    for (int index = 0; index < LINES_PER_FLIT; index++) begin
      if (2'(index) < i_snoop_alloc_count) begin
        snoop_taken[o_snoop_free_slot[index]] = 1'b1;
      end
    end
    snoop_freed = '0;
    if (rd_snoop_last) begin
      snoop_freed[SNOOP_SLOT_W'(i_rd_slot - WDB_IDX_W'(WDB_SLOTS))] = 1'b1;
    end
    if (i_snoop_drop_valid) begin
      snoop_freed[i_snoop_drop_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snoop_busy_r <= '0;
    end else begin
      snoop_busy_r <= (snoop_busy_r & ~snoop_freed) | snoop_taken;
    end
  end

  assign o_snoop_freed = 2'(rd_snoop_last) + 2'(i_snoop_drop_valid);
  assign o_snoop_held = |snoop_busy_r;

  // Assertions
  a_alloc_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) WDB_IDX_W'(i_alloc_count) <= count_r);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= WDB_IDX_W'(WDB_SLOTS));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_count != '0 |-> !busy_r[o_free_slot[0]]);
  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> busy_r[i_release_slot]);
  a_no_double_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && i_rd_last && !rd_snoop |-> busy_r[i_rd_slot]);
  a_read_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && !rd_snoop |-> busy_r[i_rd_slot]);
  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> 32'(i_rd_slot) < WDB_WORDS);
  a_snoop_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid && rd_snoop |-> i_rd_last &&
      snoop_busy_r[SNOOP_SLOT_W'(i_rd_slot - WDB_IDX_W'(WDB_SLOTS))]);
  a_snoop_drop_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snoop_drop_valid |-> snoop_busy_r[i_snoop_drop_slot]);
  a_snoop_drop_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_snoop_drop_valid && rd_snoop_last |->
      i_snoop_drop_slot != SNOOP_SLOT_W'(i_rd_slot - WDB_IDX_W'(WDB_SLOTS)));
  a_snoop_alloc_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (SNOOP_SLOT_W + 1)'(i_snoop_alloc_count) <= snoop_free_count);
  a_release_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> 32'(i_release_slot) < WDB_SLOTS);
  a_release_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid && i_rd_valid && i_rd_last |-> i_release_slot != i_rd_slot);
  a_write_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && 32'(i_wr_slot) < WDB_SLOTS |->
      busy_r[i_wr_slot] || (i_alloc_count != '0 && i_wr_slot == o_free_slot[0]));
  a_write_snoop_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && 32'(i_wr_slot) >= WDB_SLOTS |->
      snoop_busy_r[SNOOP_SLOT_W'(i_wr_slot - WDB_IDX_W'(WDB_SLOTS))] ||
      snoop_taken[SNOOP_SLOT_W'(i_wr_slot - WDB_IDX_W'(WDB_SLOTS))]);
  a_flags_follow_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_error || o_sec |-> $past(
      rd_valid_r
  ));

endmodule
