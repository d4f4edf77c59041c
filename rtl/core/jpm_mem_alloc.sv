// Free-slot allocator

module jpm_mem_alloc #(
    parameter  int ENTRIES = 128,
    parameter  int FREES   = 1,
    localparam int ENTRY_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Take the offered slot
    input  logic               i_alloc,
    output logic               o_valid,
    output logic [ENTRY_W-1:0] o_slot,

    // Return slots, each port a different slot
    input logic [FREES-1:0]              i_free,
    input logic [FREES-1:0][ENTRY_W-1:0] i_free_slot
);

  logic [ENTRIES-1:0] free_r;
  logic [ENTRIES-1:0] free_nxt;
  logic               offer_valid_nxt;
  logic [ENTRY_W-1:0] offer_slot_nxt;

  // Update the map
  always_comb begin
    free_nxt = free_r;
    if (i_alloc) free_nxt[o_slot] = 1'b0;
    for (int port = 0; port < FREES; port++) begin
      if (i_free[port]) free_nxt[i_free_slot[port]] = 1'b1;
    end
  end

  // Offer the lowest free slot next cycle
  always_comb begin
    offer_valid_nxt = 1'b0;
    offer_slot_nxt  = '0;
    for (int slot = ENTRIES - 1; slot >= 0; slot--) begin
      if (free_nxt[slot]) begin
        offer_valid_nxt = 1'b1;
        offer_slot_nxt  = ENTRY_W'(slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r  <= '1;
      o_valid <= 1'b1;
      o_slot  <= '0;
    end else begin
      free_r  <= free_nxt;
      o_valid <= offer_valid_nxt;
      o_slot  <= offer_slot_nxt;
    end
  end



  // Assertions
  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_valid && free_r[o_slot]);
  for (genvar port = 0; port < FREES; port++) begin : g_free_check
    a_free_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_free[port] |-> !free_r[i_free_slot[port]]);
  end

endmodule
