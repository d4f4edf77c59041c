// Read return buffer of one port

module jpm_mem_rrb
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot allocation at read issue
    input  logic                   i_alloc,
    input  src_t                   i_alloc_src,
    output logic                   o_free_valid,
    output rrb_idx_t               o_free_slot,
    output logic     [NUM_SRC-1:0] o_src_room,

    // Line from the decoder
    input logic     i_wr_valid,
    input rrb_idx_t i_wr_slot,
    input line_t    i_wr_data,

    // One read per cycle, which frees the slot; data one cycle later
    input  logic     i_rd_valid,
    input  rrb_idx_t i_rd_slot,
    output line_t    o_rd_data,
    output logic     o_rd_sec,
    output logic     o_rd_ded,
    output rrb_idx_t o_rd_slot,

    // Slots dropped without a read
    input logic     i_release_valid,
    input rrb_idx_t i_release_slot,
    input logic     i_drop_valid,
    input rrb_idx_t i_drop_slot,

    output logic [NUM_HOSTS-1:0] o_held
);

  localparam int FREES = 3;
  localparam int WORD_W = LINE_W + RRB_CHECK_W;

  logic [FREES-1:0] free;
  rrb_idx_t [FREES-1:0] free_slot;
  src_t owner_r[RRB_SLOTS];
  logic [RRB_CNT_W-1:0] count_r[NUM_SRC];
  logic [FREES-1:0] free_q_r;
  rrb_idx_t [FREES-1:0] free_slot_r;
  logic [FREES-1:0] free_r;
  src_t [FREES-1:0] free_owner_r;
  logic [RRB_CNT_W-1:0] count_nxt[NUM_SRC];
  logic [RRB_CHECK_W-1:0] wr_check;
  logic [WORD_W-1:0] rd_word;
  logic rd_valid_r;
  rrb_idx_t rd_slot_r;
  logic sec;
  logic ded;

  // Slot map. The map takes the frees from their registers a cycle late, because an egress
  // read arrives late in the cycle from the packer and the egress arbitration.
  assign free      = {i_drop_valid, i_release_valid, i_rd_valid};
  assign free_slot = {i_drop_slot, i_release_slot, i_rd_slot};

  jpm_mem_alloc #(
      .ENTRIES(RRB_SLOTS),
      .FREES  (FREES)
  ) u_alloc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alloc    (i_alloc),
      .o_valid    (o_free_valid),
      .o_slot     (o_free_slot),
      .i_free     (free_q_r),
      .i_free_slot(free_slot_r)
  );

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      owner_r[o_free_slot] <= i_alloc_src;
    end
  end

  // Register the freed slots, look up their owners in the next cycle and count them in
  // the one after, to keep the packer's slot number and the 128-entry owner read off one
  // path. A count is then two cycles late on a free only, which can hold a source back
  // but never lets it past its cap. The owner entry cannot change before the lookup,
  // because the allocator offers a freed slot three cycles after the free at the earliest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_q_r <= '0;
      free_r   <= '0;
    end else begin
      free_q_r <= free;
      free_r   <= free_q_r;
    end
    free_slot_r <= free_slot;
    for (int port = 0; port < FREES; port++) begin
      free_owner_r[port] <= owner_r[free_slot_r[port]];
    end
  end

  // Count slots per source
  always_comb begin
    for (int source = 0; source < NUM_SRC; source++) begin
      count_nxt[source] = count_r[source];
      if (i_alloc && i_alloc_src == SRC_W'(source)) count_nxt[source] += 1'b1;
      for (int port = 0; port < FREES; port++) begin
        if (free_r[port] && free_owner_r[port] == SRC_W'(source)) begin
          count_nxt[source] -= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int source = 0; source < NUM_SRC; source++) count_r[source] <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // Hosts stop at their cap, the scrub source only at the end of the buffer
  always_comb begin
    for (int source = 0; source < NUM_SRC; source++) begin
      o_src_room[source] = source == SRC_INTERNAL || count_r[source] < RRB_CNT_W'(RRB_HOST_MAX);
    end
    for (int host = 0; host < NUM_HOSTS; host++) o_held[host] = count_r[host] != '0;
  end

  // Storage with SECDED
  jpm_secded_enc #(
      .DATA_W(LINE_W)
  ) u_enc (
      .i_data (i_wr_data),
      .o_check(wr_check)
  );

  jpm_ram_1r1w #(
      .DEPTH(RRB_SLOTS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_wr_valid),
      .i_waddr(i_wr_slot),
      .i_wdata({wr_check, i_wr_data}),
      .i_re   (i_rd_valid),
      .i_raddr(i_rd_slot),
      .o_rdata(rd_word)
  );

  jpm_secded_dec #(
      .DATA_W(LINE_W)
  ) u_dec (
      .i_data (rd_word[LINE_W-1:0]),
      .i_check(rd_word[WORD_W-1:LINE_W]),
      .o_data (o_rd_data),
      .o_sec  (sec),
      .o_ded  (ded)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_slot_r <= i_rd_slot;
    end
  end

  assign o_rd_sec  = rd_valid_r && sec;
  assign o_rd_ded  = rd_valid_r && ded;
  assign o_rd_slot = rd_slot_r;

  // Assertions
  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_valid);
  a_frees_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!(i_rd_valid && i_release_valid && i_rd_slot == i_release_slot)) &&
                   (!(i_rd_valid && i_drop_valid && i_rd_slot == i_drop_slot)) &&
                   (!(i_release_valid && i_drop_valid && i_release_slot == i_drop_slot)));
  a_host_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   count_r[0] <= RRB_CNT_W'(RRB_HOST_MAX) && count_r[1] <= RRB_CNT_W'(RRB_HOST_MAX) &&
                   count_r[2] <= RRB_CNT_W'(RRB_HOST_MAX) && count_r[3] <= RRB_CNT_W'(RRB_HOST_MAX));
  a_flags_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_rd_sec, o_rd_ded}));
  a_flags_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_sec || o_rd_ded |-> $past(
      i_rd_valid
  ));

endmodule
