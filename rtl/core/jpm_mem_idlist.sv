// Per-ID response order lists

module jpm_mem_idlist
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
#(
    parameter  int ENTRIES = 128,
    parameter  int ID_W    = AXI_ID_W,
    localparam int ENTRY_W = $clog2(ENTRIES),
    localparam int IDS     = 1 << ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Append an entry to the tail of an ID
    input logic               i_push,
    input logic [   ID_W-1:0] i_push_id,
    input logic [ENTRY_W-1:0] i_push_entry,

    // Take the head of an ID
    input  logic               i_pop,
    input  logic [   ID_W-1:0] i_pop_id,
    output logic [ENTRY_W-1:0] o_pop_entry
);

  logic [IDS-1:0] valid_r;
  logic [IDS-1:0] valid_nxt;
  logic [ENTRY_W-1:0] head_r[IDS];
  logic [ENTRY_W-1:0] head_nxt[IDS];
  logic [ENTRY_W-1:0] tail_r[IDS];
  logic [ENTRY_W-1:0] tail_nxt[IDS];
  logic [ENTRY_W-1:0] next_r[ENTRIES];
  logic pop_hit;
  logic pop_last;
  logic link;

  assign o_pop_entry = head_r[i_pop_id];
  assign pop_hit     = valid_r[i_pop_id];
  assign pop_last    = i_pop && pop_hit && head_r[i_pop_id] == tail_r[i_pop_id];

  // Link behind the tail unless the list is empty or loses its last entry now
  assign link        = i_push && valid_r[i_push_id] && !(pop_last && i_pop_id == i_push_id);

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      valid_nxt[id] = valid_r[id];
      head_nxt[id]  = head_r[id];
      tail_nxt[id]  = tail_r[id];
      if (i_pop && pop_hit && i_pop_id == ID_W'(id)) begin
        if (pop_last) valid_nxt[id] = 1'b0;
        else head_nxt[id] = next_r[head_r[id]];
      end
      if (i_push && i_push_id == ID_W'(id)) begin
        valid_nxt[id] = 1'b1;
        tail_nxt[id]  = i_push_entry;
        if (!link) head_nxt[id] = i_push_entry;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    tail_r <= tail_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (link) begin
      next_r[tail_r[i_push_id]] <= i_push_entry;
    end
  end

  // Assertions
  a_pop_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> pop_hit);
  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !$isunknown(
      {i_push_id, i_push_entry}
  ));

endmodule
