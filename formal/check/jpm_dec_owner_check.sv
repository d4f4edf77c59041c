// Owner table state rules

module jpm_dec_owner_check
  import jpm_pkg::*;
#(
    parameter int EXTENTS = EXT_NUM,
    parameter bit FORMAL  = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_cmd_valid,
    input ext_cmd_t                 i_cmd,
    input logic                     o_cmd_done,
    input logic     [          1:0] o_cmd_result,
    input logic     [NUM_HOSTS-1:0] i_drain_done,
    input logic                     o_zero_valid,
    input ext_idx_t                 o_zero_ext,
    input logic                     i_zero_ready,
    input logic                     i_zero_done_valid,
    input ext_idx_t                 i_zero_done_ext,

    input owner_t   [  EXTENTS-1:0] owner_r,
    input shx_entry_t [SHX_ENTRIES-1:0] o_shx,
    input logic     [NUM_HOSTS-1:0] drain_busy_r,
    input ext_idx_t [NUM_HOSTS-1:0] drain_ext_r,
    input logic     [  NUM_HOSTS:0] zero_pend_r,
    input ext_idx_t [  NUM_HOSTS:0] zero_ext_r,
    input logic     [  NUM_HOSTS:0] offer_slot_r,
    input logic     [          2:0] cmd_state_r,
    input logic                     cmd_dirty_r,
    input logic     [NUM_HOSTS-1:0] host_init_done,
    // Leaves: the drains that belong to one, and the end of a last member
    input logic     [NUM_HOSTS-1:0] leave_draining,
    input logic                     end_free,
    input ext_idx_t                 end_dev,
    input logic                     i_sweep_done,
    input logic                     sweep_run_r
);

  // Values one cycle old
  logic rst_n_prev_r;
  owner_t [EXTENTS-1:0] owner_prev_r;
  logic cmd_valid_prev_r;
  ext_cmd_t cmd_prev_r;
  logic zero_done_prev_r;
  ext_idx_t zero_done_ext_prev_r;
  logic [EXTENTS-1:0] drain_end_prev_r;
  logic end_free_prev_r;
  ext_idx_t end_dev_prev_r;

  // Commands and zero-fills in flight
  logic cmd_busy_r;
  logic [EXTENTS-1:0] zero_out_r;

  logic [EXTENTS-1:0] drain_end;
  logic [EXTENTS-1:0] reset_ok;
  logic [EXTENTS-1:0] dirty_ok;
  logic [EXTENTS-1:0] zeroing_ok;
  logic [EXTENTS-1:0] clean_ok;
  logic [EXTENTS-1:0] owned_ok;
  logic [EXTENTS-1:0] draining_ok;
  logic [EXTENTS-1:0] shared_ok;
  logic [EXTENTS-1:0] shared_entry_ok;
  logic [EXTENTS-1:0] state_ok;
  logic cmd_held;
  logic zero_done_known;
  logic drain_done_known;
  logic cmd_range_ok;

  // Find the extent that each ending drain releases
  always_comb begin
    drain_end = '0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (i_drain_done[host] && !leave_draining[host]) begin
        drain_end[drain_ext_r[host]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rst_n_prev_r         <= i_rst_n;
    owner_prev_r         <= owner_r;
    cmd_valid_prev_r     <= i_cmd_valid;
    cmd_prev_r           <= i_cmd;
    zero_done_prev_r     <= i_zero_done_valid;
    zero_done_ext_prev_r <= i_zero_done_ext;
    drain_end_prev_r     <= drain_end;
    end_free_prev_r      <= end_free;
    end_dev_prev_r       <= end_dev;
  end

  // Track the register block command and the zero-fills the scrub engine holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_busy_r <= 1'b0;
      zero_out_r <= '0;
    end else begin
      cmd_busy_r <= i_cmd_valid && !o_cmd_done;
      for (int extent = 0; extent < EXTENTS; extent++) begin
        if (o_zero_valid && i_zero_ready && o_zero_ext == ext_idx_t'(extent)) begin
          zero_out_r[extent] <= 1'b1;
        end else if (i_zero_done_valid && i_zero_done_ext == ext_idx_t'(extent)) begin
          zero_out_r[extent] <= 1'b0;
        end
      end
    end
  end

  // Check each extent against the command that may move it
  always_comb begin
    for (int extent = 0; extent < EXTENTS; extent++) begin
      automatic owner_t current = owner_r[extent];
      automatic owner_t previous = owner_prev_r[extent];
      automatic logic   changed = current != previous;
      automatic logic   cmd_here = cmd_valid_prev_r && cmd_prev_r.dev == ext_idx_t'(extent);
      automatic logic   done_ok = o_cmd_done && o_cmd_result == XR_OK;

      reset_ok[extent] = rst_n_prev_r || current == '0;
      dirty_ok[extent] = !rst_n_prev_r || current.state != XS_DIRTY || previous.state == XS_DIRTY;
      zeroing_ok[extent] = !rst_n_prev_r || current.state != XS_ZEROING ||
          previous.state == XS_ZEROING ||
          (previous.state == XS_DIRTY && cmd_here && cmd_prev_r.op == XC_ZERO) ||
          (previous.state == XS_DRAINING && drain_end_prev_r[extent]) ||
          (previous.state == XS_SHARED && end_free_prev_r && end_dev_prev_r == ext_idx_t'(extent));
      clean_ok[extent] = !rst_n_prev_r || current.state != XS_CLEAN || previous.state == XS_CLEAN ||
          (previous.state == XS_ZEROING && zero_done_prev_r &&
           zero_done_ext_prev_r == ext_idx_t'(extent));
      owned_ok[extent] = !rst_n_prev_r || current.state != XS_OWNED || !changed ||
          (previous.state == XS_CLEAN && cmd_here && cmd_prev_r.op == XC_MAP && done_ok &&
           current.host == cmd_prev_r.host && current.index == cmd_prev_r.index &&
           current.rw == cmd_prev_r.rw);
      draining_ok[extent] = !rst_n_prev_r || current.state != XS_DRAINING || !changed ||
          (previous.state == XS_OWNED && cmd_here && cmd_prev_r.op == XC_UNMAP && done_ok &&
           previous.host == cmd_prev_r.host && previous.index == cmd_prev_r.index);
      shared_ok[extent] = !rst_n_prev_r || current.state != XS_SHARED || !changed ||
          (previous.state == XS_CLEAN && cmd_here && cmd_prev_r.op == XC_MAP &&
           cmd_prev_r.shared && done_ok);
      state_ok[extent] = current.state <= XS_SHARED;
      shared_entry_ok[extent] = current.state != XS_SHARED ||
          (32'(current.index) < SHX_ENTRIES && current.host == '0 && !current.rw &&
           o_shx[current.index[SHX_IDX_W-1:0]].valid &&
           o_shx[current.index[SHX_IDX_W-1:0]].dev == ext_idx_t'(extent));
    end
  end

  // Input rules of the register block, the scrub engine and the trackers
  assign cmd_held = !cmd_busy_r || (i_cmd_valid && i_cmd == cmd_prev_r);
  assign cmd_range_ok = !i_cmd_valid || (32'(i_cmd.dev) < EXTENTS && 32'(i_cmd.index) < EXTENTS);
  assign zero_done_known = !i_zero_done_valid ||
      (32'(i_zero_done_ext) < EXTENTS && zero_out_r[i_zero_done_ext]);
  logic sweep_done_known;
  assign sweep_done_known = !i_sweep_done || sweep_run_r;
  assign drain_done_known =
      (i_drain_done & ~(drain_busy_r & ~zero_pend_r[NUM_HOSTS-1:0]) & ~leave_draining) == '0;

  if (FORMAL) begin : g_assume
    logic started_r = 1'b0;

    always_ff @(posedge i_clk) begin
      started_r <= 1'b1;
    end

    always_comb begin
      if (!started_r) assume (!i_rst_n);
    end

    m_cmd_held :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) cmd_held);
    m_cmd_range :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) cmd_range_ok);
    m_zero_done_known :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) zero_done_known);
    m_drain_done_known :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) drain_done_known);
    m_sweep_done_known :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) sweep_done_known);
  end else begin : g_check_inputs
    a_cmd_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_held);
    a_cmd_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_range_ok);
    a_zero_done_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) zero_done_known);
    a_drain_done_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_done_known);
  end

  // Owner state rules
  a_reset_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &reset_ok);
  a_dirty_at_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &dirty_ok);
  a_zeroing_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &zeroing_ok);
  a_clean_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &clean_ok);
  a_owned_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &owned_ok);
  a_draining_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &draining_ok);
  a_shared_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &shared_ok);
  a_shared_points :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &shared_entry_ok);
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &state_ok);

  // Lemmas that tie the command sequencer, the zero-fill slots and the drains to the owner
  // table, which make the rules inductive
  localparam logic [2:0] CS_IDLE = 3'd0;
  localparam logic [2:0] CS_ZERO_CHECK = 3'd1;
  localparam logic [2:0] CS_ZERO_HAND = 3'd2;
  localparam logic [2:0] CS_DRAIN_WAIT = 3'd3;
  localparam logic [2:0] CS_HOST = 3'd4;
  localparam logic [2:0] CS_DONE = 3'd5;
  localparam int ZERO_SLOTS = NUM_HOSTS + 1;
  localparam int ZERO_CMD = NUM_HOSTS;
  localparam int INDEX_W = $clog2(EXTENTS);

  logic sequencer_ok;
  logic zero_check_ok;
  logic unmap_free_ok;
  logic [ZERO_SLOTS-1:0] slot_ok;
  logic [EXTENTS-1:0] zero_out_ok;
  logic [NUM_HOSTS-1:0] drain_ok;
  logic offer_ok;

  // Keep a command in flight tied to the command held at the inputs
  assign sequencer_ok = cmd_state_r <= CS_DONE && (cmd_state_r == CS_IDLE ||
      (cmd_busy_r && rst_n_prev_r && cmd_valid_prev_r && 32'(cmd_prev_r.dev) < EXTENTS &&
       32'(cmd_prev_r.index) < EXTENTS &&
       (cmd_state_r != CS_ZERO_CHECK || cmd_prev_r.op == XC_ZERO) &&
       (cmd_state_r != CS_ZERO_HAND || cmd_prev_r.op == XC_ZERO) &&
       (cmd_state_r != CS_DRAIN_WAIT || cmd_prev_r.op == XC_UNMAP) &&
       (cmd_state_r != CS_HOST || cmd_prev_r.op == XC_MAP || cmd_prev_r.op == XC_UNMAP)));
  assign zero_check_ok = cmd_state_r != CS_ZERO_CHECK ||
      cmd_dirty_r == (owner_r[cmd_prev_r.dev[INDEX_W-1:0]].state == XS_DIRTY);
  assign unmap_free_ok = cmd_state_r != CS_HOST || cmd_prev_r.op != XC_UNMAP ||
      !drain_busy_r[cmd_prev_r.host];

  // Give every extent in ZEROING at most one holder, a pending slot or the scrub engine
  always_comb begin
    for (int slot = 0; slot < ZERO_SLOTS; slot++) begin
      slot_ok[slot] = !zero_pend_r[slot] || (32'(zero_ext_r[slot]) < EXTENTS &&
          owner_r[zero_ext_r[slot][INDEX_W-1:0]].state == XS_ZEROING &&
          !zero_out_r[zero_ext_r[slot][INDEX_W-1:0]]);
      for (int other = 0; other < ZERO_SLOTS; other++) begin
        if (other != slot && zero_pend_r[slot] && zero_pend_r[other] &&
            zero_ext_r[slot] == zero_ext_r[other]) begin
          slot_ok[slot] = 1'b0;
        end
      end
    end
    slot_ok[ZERO_CMD] &= !zero_pend_r[ZERO_CMD] || cmd_state_r == CS_ZERO_HAND;
    for (int extent = 0; extent < EXTENTS; extent++) begin
      zero_out_ok[extent] = !zero_out_r[extent] || owner_r[extent].state == XS_ZEROING;
    end
  end

  // Tie each drain to its extent, DRAINING until it ends and then in its host's slot
  always_comb begin
    for (int host = 0; host < NUM_HOSTS; host++) begin
      drain_ok[host] = !drain_busy_r[host] || (32'(drain_ext_r[host]) < EXTENTS &&
          (zero_pend_r[host] || owner_r[drain_ext_r[host][INDEX_W-1:0]].state == XS_DRAINING));
      drain_ok[host] &= !zero_pend_r[host] ||
          (drain_busy_r[host] && zero_ext_r[host] == drain_ext_r[host]);
      for (int other = 0; other < NUM_HOSTS; other++) begin
        if (other != host && drain_busy_r[host] && drain_busy_r[other] &&
            drain_ext_r[host] == drain_ext_r[other]) begin
          drain_ok[host] = 1'b0;
        end
      end
    end
  end

  // Leave everything at rest until every table is invalidated
  logic init_ok;

  always_comb begin
    init_ok = &host_init_done || (cmd_state_r == CS_IDLE && zero_pend_r == '0 &&
        drain_busy_r == '0 && zero_out_r == '0 && offer_slot_r == '0);
    for (int extent = 0; extent < EXTENTS; extent++) begin
      init_ok &= &host_init_done || owner_r[extent].state == XS_DIRTY;
    end
  end

  assign offer_ok = (offer_slot_r & ~zero_pend_r) == '0 &&
      (offer_slot_r & (offer_slot_r - 1'b1)) == '0;

  l_sequencer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sequencer_ok);
  l_zero_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zero_check_ok);
  l_unmap_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unmap_free_ok);
  l_zero_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &slot_ok);
  l_zero_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &zero_out_ok);
  l_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &drain_ok);
  l_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_ok);
  l_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_ok);

  // Show that an extent is mapped
  c_owned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owner_r[0].state == XS_OWNED);

endmodule
