// Ingress request queue of one host

module jpm_msg_ingress
  import jpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_drop,

    // Two pushes per cycle, lane 1 only with lane 0
    input logic     [1:0] i_push,
    input ing_req_t [1:0] i_push_req,

    // Head to jpm_dec
    output logic     o_req_valid,
    output ing_req_t o_req,
    input  logic     i_req_ready,

    // Bank reads that corrected one bit or found two wrong
    output logic o_sec,
    output logic o_ded
);

  // Entries alternate between two banks so that two can be written per cycle
  localparam int BANK_DEPTH = 128;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int PTR_W = BANK_ADDR_W + 1;
  localparam int COUNT_W = PTR_W + 1;
  localparam int ENTRY_W = $bits(ing_req_t);
  localparam int CHECK_W = secded_check_w(ENTRY_W);
  localparam int WORD_W = ENTRY_W + CHECK_W;

  logic [PTR_W-1:0] write_ptr_r;
  logic [BANK_ADDR_W-1:0] next_bank_addr;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [1:0] push_count;
  logic consume;
  logic head_take;
  logic read;
  logic forward;
  logic [1:0][CHECK_W-1:0] push_check;
  logic [1:0] bank_we;
  logic [1:0][BANK_ADDR_W-1:0] bank_waddr;
  logic [1:0][WORD_W-1:0] bank_wdata;
  logic [1:0] bank_re;
  logic [1:0][WORD_W-1:0] bank_rdata;

  // Bank read stage
  logic read_valid_r;
  logic read_fresh_r;
  logic read_bank_r;
  logic [WORD_W-1:0] read_word;
  logic [ENTRY_W-1:0] read_entry;
  logic read_sec;
  logic read_ded;
  logic read_move;

  // Head register
  logic head_valid_r;
  logic head_bad_r;
  ing_req_t head_r;

  assign push_count = 2'(i_push[0]) + 2'(i_push[1]);
  assign next_bank_addr = BANK_ADDR_W'((write_ptr_r + 1'b1) >> 1);

  // Move the pipeline along when the head leaves or is empty
  assign consume = o_req_valid && i_req_ready;
  assign head_take = !head_valid_r || consume;
  assign read_move = read_valid_r && head_take;

  // Read a bank when the read stage frees up. The bank path takes one cycle more than
  // the bypass, so a new entry bypasses only an empty read stage, to keep order.
  assign read = !i_drop && count_r != '0 && (!read_valid_r || read_move);
  assign forward = !i_drop && count_r == '0 && i_push[0] && !read_valid_r && head_take;

  // Add the check bits
  for (genvar lane = 0; lane < 2; lane++) begin : g_enc
    jpm_secded_enc #(
        .DATA_W(ENTRY_W)
    ) u_enc (
        .i_data (i_push_req[lane]),
        .o_check(push_check[lane])
    );
  end

  // Steer the writes and the read to the banks
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      if (write_ptr_r[0] == bank[0]) begin
        bank_we[bank] = i_push[0] && !i_drop;
        bank_waddr[bank] = write_ptr_r[PTR_W-1:1];
        bank_wdata[bank] = {push_check[0], i_push_req[0]};
      end else begin
        bank_we[bank] = i_push[1] && !i_drop;
        bank_waddr[bank] = next_bank_addr;
        bank_wdata[bank] = {push_check[1], i_push_req[1]};
      end
      bank_re[bank] = read && read_ptr_r[0] == bank[0];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    jpm_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (bank_we[bank]),
        .i_waddr(bank_waddr[bank]),
        .i_wdata(bank_wdata[bank]),
        .i_re   (bank_re[bank]),
        .i_raddr(read_ptr_r[PTR_W-1:1]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Correct the word read. The wrapper holds it while the read stage waits.
  assign read_word = read_bank_r ? bank_rdata[1] : bank_rdata[0];

  jpm_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_dec (
      .i_data (read_word[ENTRY_W-1:0]),
      .i_check(read_word[WORD_W-1:ENTRY_W]),
      .o_data (read_entry),
      .o_sec  (read_sec),
      .o_ded  (read_ded)
  );

  // Pointers, count and the two stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_drop) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      count_r      <= '0;
      read_valid_r <= 1'b0;
      read_fresh_r <= 1'b0;
      read_bank_r  <= 1'b0;
      head_valid_r <= 1'b0;
      head_bad_r   <= 1'b0;
    end else begin
      write_ptr_r  <= write_ptr_r + PTR_W'(push_count);
      read_ptr_r   <= read_ptr_r + PTR_W'(read || forward);
      count_r      <= count_r + COUNT_W'(push_count) - COUNT_W'(read || forward);
      read_fresh_r <= read;
      if (read) begin
        read_valid_r <= 1'b1;
        read_bank_r  <= read_ptr_r[0];
      end else if (read_move) begin
        read_valid_r <= 1'b0;
      end
      if (read_move) begin
        head_valid_r <= 1'b1;
        head_bad_r   <= read_ded;
      end else if (forward) begin
        head_valid_r <= 1'b1;
        head_bad_r   <= 1'b0;
      end else if (consume) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_move) begin
      head_r <= read_entry;
    end else if (forward) begin
      head_r <= i_push_req[0];
    end
  end

  // A head with a double-bit error is never offered, and the port fail-stops on o_ded
  assign o_req = head_r;
  assign o_req_valid = head_valid_r && !head_bad_r && !i_drop;

  // Report each bank read once, from a register to keep the decoder off the port outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_drop) begin
      o_sec <= 1'b0;
      o_ded <= 1'b0;
    end else begin
      o_sec <= read_fresh_r && read_sec;
      o_ded <= read_fresh_r && read_ded;
    end
  end

  // Assertions
  a_push_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push[1] |-> i_push[0]);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r + COUNT_W'(push_count) <= COUNT_W'(2 * BANK_DEPTH));
  a_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r + COUNT_W'(read_valid_r) + COUNT_W'(head_valid_r) <= COUNT_W'(INGRESS_DEPTH));
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_drop)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));
  a_read_or_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read && forward));
  a_move_or_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_move && forward));
  a_bad_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_drop)
      head_valid_r && head_bad_r |=> head_valid_r && head_bad_r);
  a_flags_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_sec, o_ded}));

endmodule
