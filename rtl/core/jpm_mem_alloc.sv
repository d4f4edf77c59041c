// Free-slot allocator

module jpm_mem_alloc #(
    parameter  int ENTRIES = 128,
    parameter  int FREES   = 1,
    localparam int ENTRY_W = $clog2(ENTRIES),
    localparam int GROUP   = 8,
    localparam int GROUP_W = $clog2(GROUP),
    localparam int GROUPS  = ENTRIES / GROUP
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
  logic [ENTRIES-1:0] candidates;
  logic               next_valid;
  logic [ENTRY_W-1:0] next_slot;
  logic [GROUPS-1:0]  group_any;
  logic [GROUPS-1:0][GROUP_W-1:0] group_low;
  logic [ENTRY_W-GROUP_W-1:0] first_group;

  // Update the map
  always_comb begin
    free_nxt = free_r;
    if (i_alloc) free_nxt[o_slot] = 1'b0;
    for (int port = 0; port < FREES; port++) begin
      if (i_free[port]) free_nxt[i_free_slot[port]] = 1'b1;
    end
  end

  // Search the registered map without the slot on offer, so the search does not wait for
  // this cycle's allocation and frees. A slot freed now is offered a cycle later.
  always_comb begin
    candidates = free_r;
    if (o_valid) candidates[o_slot] = 1'b0;
  end

  // Find the lowest free slot of every group of eight side by side, then the lowest group
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = candidates[group*GROUP+:GROUP] != '0;
      group_low[group] = '0;
      for (int slot = GROUP - 1; slot >= 0; slot--) begin
        if (candidates[group*GROUP+slot]) group_low[group] = GROUP_W'(slot);
      end
    end
    first_group = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) first_group = (ENTRY_W - GROUP_W)'(group);
    end
    next_valid = group_any != '0;
    next_slot  = {first_group, group_low[first_group]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r  <= '1;
      o_valid <= 1'b1;
      o_slot  <= '0;
    end else begin
      free_r <= free_nxt;
      if (i_alloc || !o_valid) begin
        o_valid <= next_valid;
        o_slot  <= next_slot;
      end
    end
  end

  if (ENTRIES % GROUP != 0 || ENTRIES <= GROUP) begin : g_size_check
    $error("jpm_mem_alloc searches whole groups of eight and needs at least two");
  end

  // Assertions
  a_lowest_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   next_valid == (candidates != '0) && (!next_valid || candidates[next_slot] &&
                   (candidates & ((ENTRIES'(1) << next_slot) - ENTRIES'(1))) == '0));
  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_valid && free_r[o_slot]);
  for (genvar port = 0; port < FREES; port++) begin : g_free_check
    a_free_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_free[port] |-> !free_r[i_free_slot[port]]);
  end

endmodule
