// ID list reference checker

module jpm_mem_idlist_check
  import jpm_pkg::*;
  import jpm_mem_pkg::*;
#(
    parameter  int ENTRIES = 128,
    parameter  int ID_W    = AXI_ID_W,
    parameter  bit FORMAL  = 0,
    parameter  bit LEMMAS  = FORMAL,
    localparam int ENTRY_W = $clog2(ENTRIES),
    localparam int CNT_W   = $clog2(ENTRIES + 1),
    localparam int IDS     = 1 << ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_push,
    input logic [   ID_W-1:0] i_push_id,
    input logic [ENTRY_W-1:0] i_push_entry,
    input logic               i_pop,
    input logic [   ID_W-1:0] i_pop_id,
    input logic [ENTRY_W-1:0] o_pop_entry,

    input logic [IDS-1:0] valid_r,

    // Only the proof lemmas read these registers
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ENTRY_W-1:0] head_r[IDS],
    input logic [ENTRY_W-1:0] tail_r[IDS],
    input logic [ENTRY_W-1:0] next_r[ENTRIES]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Reference: every live entry knows its ID and its place in that ID's queue
  logic [ENTRIES-1:0] live_r;
  logic [ENTRIES-1:0][ID_W-1:0] owner_r;
  logic [ENTRIES-1:0][ENTRY_W-1:0] place_r;
  logic [IDS-1:0][CNT_W-1:0] count_r;

  logic [ENTRY_W-1:0] expected;
  logic expected_found;
  logic [IDS-1:0] nonempty;
  logic push_free;

  // Find the entry at the front of the popped ID
  always_comb begin
    expected = '0;
    expected_found = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (live_r[entry] && owner_r[entry] == i_pop_id && place_r[entry] == '0) begin
        expected = ENTRY_W'(entry);
        expected_found = 1'b1;
      end
    end
  end

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      nonempty[id] = count_r[id] != '0;
    end
  end

  // A pushed entry must be free, or be the one that leaves in the same cycle
  assign push_free = !live_r[i_push_entry] || (i_pop && i_push_entry == expected);

  // Advance the reference
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r  <= '0;
      count_r <= '0;
    end else begin
      logic [CNT_W-1:0] push_place;
      push_place = count_r[i_push_id];
      if (i_pop && expected_found) begin
        live_r[expected]  <= 1'b0;
        count_r[i_pop_id] <= count_r[i_pop_id] - 1'b1;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (live_r[entry] && owner_r[entry] == i_pop_id) begin
            place_r[entry] <= place_r[entry] - 1'b1;
          end
        end
        if (i_push_id == i_pop_id) begin
          push_place = push_place - 1'b1;
        end
      end
      if (i_push) begin
        live_r[i_push_entry] <= 1'b1;
        owner_r[i_push_entry] <= i_push_id;
        place_r[i_push_entry] <= ENTRY_W'(push_place);
        count_r[i_push_id] <= push_place + 1'b1;
      end
    end
  end

  // Constrain the environment, or check it in simulation
  if (FORMAL) begin : g_assume
    logic started_r = 1'b0;

    always_ff @(posedge i_clk) begin
      started_r <= 1'b1;
    end

    always_comb begin
      if (!started_r) assume (!i_rst_n);
    end

    m_push_free :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_push || push_free);
    m_pop_nonempty :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || nonempty[i_pop_id]);
  end else begin : g_check_inputs
    a_push_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_push || push_free);
    a_pop_nonempty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || nonempty[i_pop_id]);
  end

  // Tie heads, tails and links to the reference, which makes the proof inductive
  if (LEMMAS) begin : g_lemmas
    logic [IDS-1:0] id_ok;
    logic [ENTRIES-1:0] entry_ok;

    always_comb begin
      for (int id = 0; id < IDS; id++) begin
        logic [CNT_W-1:0] members;
        members = '0;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (live_r[entry] && owner_r[entry] == ID_W'(id)) members = members + 1'b1;
        end
        id_ok[id] = members == count_r[id];
        if (valid_r[id]) begin
          id_ok[id] &= live_r[head_r[id]] && owner_r[head_r[id]] == ID_W'(id);
          id_ok[id] &= place_r[head_r[id]] == '0;
          id_ok[id] &= live_r[tail_r[id]] && owner_r[tail_r[id]] == ID_W'(id);
          id_ok[id] &= CNT_W'(place_r[tail_r[id]]) == count_r[id] - 1'b1;
        end
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic [ENTRY_W-1:0] next;
        next = next_r[entry];
        entry_ok[entry] = 1'b1;
        if (live_r[entry]) begin
          entry_ok[entry] = CNT_W'(place_r[entry]) < count_r[owner_r[entry]];
          for (int other = 0; other < ENTRIES; other++) begin
            if (other != entry && live_r[other] && owner_r[other] == owner_r[entry]) begin
              entry_ok[entry] &= place_r[other] != place_r[entry];
            end
          end
          if (CNT_W'(place_r[entry]) != count_r[owner_r[entry]] - 1'b1) begin
            entry_ok[entry] &= live_r[next] && owner_r[next] == owner_r[entry];
            entry_ok[entry] &= place_r[next] == place_r[entry] + 1'b1;
          end
        end
      end
    end

    l_lists :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &id_ok);
    l_links :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) &entry_ok);
  end

  // Check order, loss and duplication
  a_pop_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || o_pop_entry == expected);
  a_valid_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == nonempty);

  // Reach a three-deep list, and a push and last pop of one ID in the same cycle
  c_deep_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && count_r[i_pop_id] >= 3);
  c_push_last_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && i_pop && i_push_id == i_pop_id && count_r[i_pop_id] == 1);

endmodule
