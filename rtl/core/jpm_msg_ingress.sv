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
    input  logic     i_req_ready
);

  // Entries alternate between two banks so that two can be written per cycle
  localparam int BANK_DEPTH = 128;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int PTR_W = BANK_ADDR_W + 1;
  localparam int COUNT_W = PTR_W + 1;
  localparam int ENTRY_W = $bits(ing_req_t);

  typedef enum logic [1:0] {
    SRC_BANK0   = 2'd0,
    SRC_BANK1   = 2'd1,
    SRC_FORWARD = 2'd2
  } out_src_e;

  logic [PTR_W-1:0] write_ptr_r;
  logic [BANK_ADDR_W-1:0] next_bank_addr;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [1:0] push_count;
  logic read;
  logic forward;
  logic out_valid_r;
  out_src_e out_src_r;
  ing_req_t forward_r;
  logic [1:0] bank_we;
  logic [1:0][BANK_ADDR_W-1:0] bank_waddr;
  logic [1:0][ENTRY_W-1:0] bank_wdata;
  logic [1:0] bank_re;
  logic [1:0][ENTRY_W-1:0] bank_rdata;

  assign push_count = 2'(i_push[0]) + 2'(i_push[1]);
  assign next_bank_addr = BANK_ADDR_W'((write_ptr_r + 1'b1) >> 1);

  // Read the next entry when the output register frees up
  assign read = !i_drop && (count_r != '0 || i_push[0]) && (!out_valid_r || i_req_ready);

  // An entry written in the cycle it is read comes from the write data instead
  assign forward = read && count_r == '0;

  // Steer the writes and the read to the banks
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      if (write_ptr_r[0] == bank[0]) begin
        bank_we[bank] = i_push[0] && !i_drop;
        bank_waddr[bank] = write_ptr_r[PTR_W-1:1];
        bank_wdata[bank] = i_push_req[0];
      end else begin
        bank_we[bank] = i_push[1] && !i_drop;
        bank_waddr[bank] = next_bank_addr;
        bank_wdata[bank] = i_push_req[1];
      end
      bank_re[bank] = read && !forward && read_ptr_r[0] == bank[0];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    jpm_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ENTRY_W)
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

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_drop) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
      out_valid_r <= 1'b0;
      out_src_r <= SRC_BANK0;
    end else begin
      write_ptr_r <= write_ptr_r + PTR_W'(push_count);
      read_ptr_r <= read_ptr_r + PTR_W'(read);
      count_r <= count_r + COUNT_W'(push_count) - COUNT_W'(read);
      if (read) begin
        out_valid_r <= 1'b1;
        out_src_r   <= forward ? SRC_FORWARD : read_ptr_r[0] ? SRC_BANK1 : SRC_BANK0;
      end else if (i_req_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (forward) begin
      forward_r <= i_push_req[0];
    end
  end

  // Select the head
  always_comb begin
    case (out_src_r)
      SRC_BANK1: o_req = bank_rdata[1];
      SRC_FORWARD: o_req = forward_r;
      default: o_req = bank_rdata[0];
    endcase
  end

  assign o_req_valid = out_valid_r && !i_drop;

  // Assertions
  a_push_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push[1] |-> i_push[0]);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r + COUNT_W'(push_count) <= COUNT_W'(2 * BANK_DEPTH));
  a_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r + COUNT_W'(out_valid_r) <= COUNT_W'(INGRESS_DEPTH));
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_drop)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));

endmodule
