// Patrol scrub, write-back and zero-fill

module jpm_scrub
  import jpm_pkg::*;
#(
    parameter int EXTENT_LOG2  = 28,
    parameter int DEVICE_LOG2  = 39,
    parameter int INT_TRACKERS = SCRUB_TRK + COH_TRK
) (
    input logic i_clk,
    input logic i_rst_n,
    // The shared settings are read only for the patrol
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Zero-fill commands from jpm_dec
    input  logic     i_zero_valid,
    input  ext_idx_t i_zero_ext,
    output logic     o_zero_ready,
    output logic     o_zero_done_valid,
    output ext_idx_t o_zero_done_ext,

    // Owner lookup in jpm_dec, one cycle
    output ext_idx_t o_own_ext,
    // Only the state decides, whoever owns the extent
    /* verilator lint_off UNUSEDSIGNAL */
    input  owner_t   i_own,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests to the memory managers
    output logic       [NUM_AXI-1:0] o_scr_valid,
    output scrub_req_t [NUM_AXI-1:0] o_scr_req,
    input  logic       [NUM_AXI-1:0] i_scr_ready,
    input  logic       [NUM_AXI-1:0] i_scr_rsp_valid,
    input  scrub_rsp_t [NUM_AXI-1:0] i_scr_rsp,

    // Corrected host reads
    input logic   [NUM_AXI-1:0] i_wb_valid,
    input dline_t [NUM_AXI-1:0] i_wb_dline,

    // Write-backs on internal trackers
    output logic                      o_wb_valid,
    output dline_t                    o_wb_dline,
    input  logic                      i_wb_ready,
    input  logic   [INT_TRACKERS-1:0] i_int_busy,
    input  dline_t [INT_TRACKERS-1:0] i_int_dline,

    output logic     [31:0] o_patrol_count,
    output logic     [31:0] o_writeback_count,
    output logic     [31:0] o_drop_count,
    output logic            o_err_valid,
    output err_rec_t        o_err
);

  localparam int LINE_OFF_W = EXTENT_LOG2 - 6;
  localparam int DEV_EXT_W = DEVICE_LOG2 - EXTENT_LOG2;
  localparam ext_idx_t LAST_EXT = ext_idx_t'((32'd1 << DEV_EXT_W) - 1);
  localparam int PORT_W = $clog2(NUM_AXI);
  localparam int PORT_LINE_W = LINE_OFF_W - PORT_W;
  localparam int WB_SOURCES = NUM_AXI + 1;
  localparam int WB_DEPTH = 16;
  localparam int DROP_W = $clog2(WB_SOURCES + 1);
  localparam int RECENT = 8;
  localparam int ZERO_RSP_W = LINE_OFF_W + 1;
  localparam int RSP_CNT_W = $clog2(NUM_AXI + 1);

  typedef enum logic [1:0] {
    ZS_IDLE = 2'd0,
    ZS_WAIT = 2'd1,
    ZS_RUN  = 2'd2,
    ZS_DONE = 2'd3
  } zero_state_e;

  typedef enum logic [1:0] {
    LK_NONE   = 2'd0,
    LK_WB     = 2'd1,
    LK_PATROL = 2'd2
  } lookup_e;

  // Write-back queue
  logic [WB_SOURCES-1:0] wbq_in_valid;
  dline_t [WB_SOURCES-1:0] wbq_in_dline;
  logic wbq_valid;
  dline_t wbq_dline;
  logic wbq_pop;
  logic [DROP_W-1:0] wbq_dropped;
  dline_t wbq_drop_dline;

  // Owner check of a write-back
  logic check_valid_r;
  dline_t check_dline_r;
  lookup_e lookup_r;
  lookup_e lookup;
  logic last_patrol_r;
  logic patrol_wants;
  logic check_wants;
  logic own_ok;
  logic check_decide;
  logic check_pass;
  logic check_drop;
  logic out_valid_r;
  dline_t out_dline_r;
  logic out_free;
  logic handoff;
  logic [RECENT-1:0] recent_valid_r;
  ext_idx_t [RECENT-1:0] recent_ext_r;

  // Patrol
  logic [15:0] patrol_timer_r;
  logic patrol_due_r;
  logic patrol_busy_r;
  ext_idx_t patrol_ext_r;
  logic [LINE_OFF_W-1:0] patrol_off_r;
  logic patrol_issue_r;
  dline_t patrol_dline_r;
  logic [PORT_W-1:0] patrol_port;
  logic patrol_fire;
  logic patrol_rsp;
  logic patrol_corrected;
  dline_t patrol_rsp_dline;

  // Zero-fill
  zero_state_e zero_state_r;
  ext_idx_t zero_ext_r;
  logic zero_conflict;
  logic [NUM_AXI-1:0][PORT_LINE_W:0] zero_sent_r;
  logic [NUM_AXI-1:0] zero_load;
  logic [NUM_AXI-1:0] patrol_load;
  logic [NUM_AXI-1:0] port_free;
  logic [NUM_AXI-1:0] scr_valid_r;
  scrub_req_t [NUM_AXI-1:0] scr_req_r;
  logic [ZERO_RSP_W-1:0] zero_rsp_r;
  logic [RSP_CNT_W-1:0] zero_rsp_now;

  // Counters
  logic [31:0] patrol_count_r;
  logic [31:0] writeback_count_r;
  logic [31:0] drop_count_r;
  logic err_valid_r;
  err_rec_t err_r;

  function automatic ext_idx_t line_ext(dline_t dline);
    return ext_idx_t'(dline >> LINE_OFF_W);
  endfunction

  // Collect corrected reads: host reads from the managers and patrol results
  always_comb begin
    patrol_rsp       = 1'b0;
    patrol_corrected = 1'b0;
    patrol_rsp_dline = '0;
    zero_rsp_now     = '0;
    for (int port = 0; port < NUM_AXI; port++) begin
      if (i_scr_rsp_valid[port]) begin
        if (i_scr_rsp[port].kind == SK_PATROL) begin
          patrol_rsp       = 1'b1;
          patrol_corrected = i_scr_rsp[port].result == EC_CORRECTED;
          patrol_rsp_dline = i_scr_rsp[port].dline;
        end else begin
          zero_rsp_now = zero_rsp_now + 1'b1;
        end
      end
    end
  end

  assign wbq_in_valid = {patrol_corrected, i_wb_valid};
  assign wbq_in_dline = {patrol_rsp_dline, i_wb_dline};

  jpm_scrub_wbq #(
      .SOURCES(WB_SOURCES),
      .DEPTH  (WB_DEPTH)
  ) u_wbq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (wbq_in_valid),
      .i_dline     (wbq_in_dline),
      .i_held_valid({out_valid_r, check_valid_r}),
      .i_held_dline({out_dline_r, check_dline_r}),
      .o_valid     (wbq_valid),
      .o_dline     (wbq_dline),
      .i_pop       (wbq_pop),
      .o_dropped   (wbq_dropped),
      .o_drop_dline(wbq_drop_dline)
  );

  // Share the owner lookup, alternating when both the check and the patrol want it
  assign patrol_wants = patrol_due_r && !patrol_busy_r && lookup_r != LK_PATROL;
  assign check_wants  = check_valid_r && lookup_r != LK_WB;

  always_comb begin
    lookup = LK_NONE;
    if (patrol_wants && (!check_wants || !last_patrol_r)) begin
      lookup = LK_PATROL;
    end else if (check_wants) begin
      lookup = LK_WB;
    end
  end

  assign o_own_ext = lookup == LK_PATROL ? patrol_ext_r : line_ext(check_dline_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_r      <= LK_NONE;
      last_patrol_r <= 1'b0;
    end else begin
      lookup_r <= lookup;
      if (lookup != LK_NONE) begin
        last_patrol_r <= lookup == LK_PATROL;
      end
    end
  end

  assign own_ok = i_own.state inside {XS_OWNED, XS_CLEAN, XS_SHARED};

  // Check a write-back against the owner state of the previous cycle. A write-back
  // that passes stays visible to the zero-fill start until jpm_trk shows its tracker.
  assign out_free = !out_valid_r || i_wb_ready;
  assign check_decide = check_valid_r && lookup_r == LK_WB;
  assign check_pass = check_decide && own_ok && out_free;
  assign check_drop = check_decide && !own_ok;
  assign wbq_pop = wbq_valid && (!check_valid_r || check_pass || check_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
    end else if (!check_valid_r || check_pass || check_drop) begin
      check_valid_r <= wbq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wbq_pop) begin
      check_dline_r <= wbq_dline;
    end
  end

  assign handoff = o_wb_valid && i_wb_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (check_pass) begin
      out_valid_r <= 1'b1;
    end else if (handoff) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_pass) begin
      out_dline_r <= check_dline_r;
    end
  end

  // Handshakes stay quiet from the first cycle of a reset
  assign o_wb_valid = i_rst_n && out_valid_r;
  assign o_wb_dline = out_dline_r;

  // Remember recent hand-offs until their trackers show in i_int_busy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r <= '0;
      recent_ext_r   <= '0;
    end else begin
      recent_valid_r <= {recent_valid_r[RECENT-2:0], handoff};
      recent_ext_r   <= {recent_ext_r[RECENT-2:0], line_ext(out_dline_r)};
    end
  end

  // Start a zero-fill only when no write-back that passed its check can still write, and no
  // internal tracker of any pool holds a line of the extent
  always_comb begin
    zero_conflict = (check_valid_r && line_ext(check_dline_r) == zero_ext_r) ||
        (out_valid_r && line_ext(out_dline_r) == zero_ext_r);
    for (int tracker = 0; tracker < INT_TRACKERS; tracker++) begin
      if (i_int_busy[tracker] && line_ext(i_int_dline[tracker]) == zero_ext_r) begin
        zero_conflict = 1'b1;
      end
    end
    for (int slot = 0; slot < RECENT; slot++) begin
      if (recent_valid_r[slot] && recent_ext_r[slot] == zero_ext_r) begin
        zero_conflict = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_state_r <= ZS_IDLE;
      zero_ext_r   <= '0;
    end else begin
      case (zero_state_r)
        ZS_IDLE: begin
          if (i_zero_valid) begin
            zero_state_r <= ZS_WAIT;
            zero_ext_r   <= i_zero_ext;
          end
        end
        ZS_WAIT: begin
          if (!zero_conflict) begin
            zero_state_r <= ZS_RUN;
          end
        end
        ZS_RUN: begin
          if (zero_rsp_r + ZERO_RSP_W'(zero_rsp_now) == ZERO_RSP_W'(1 << LINE_OFF_W)) begin
            zero_state_r <= ZS_DONE;
          end
        end
        default: zero_state_r <= ZS_IDLE;
      endcase
    end
  end

  assign o_zero_ready = i_rst_n && zero_state_r == ZS_IDLE;
  assign o_zero_done_valid = i_rst_n && zero_state_r == ZS_DONE;
  assign o_zero_done_ext = zero_ext_r;

  // Load each port's request register, the patrol ahead of the zero-fill. Device
  // line bits 3:2 pick the port, so each port walks its own quarter of the extent.
  for (genvar p = 0; p < NUM_AXI; p++) begin : g_port
    assign port_free[p] = !scr_valid_r[p] || i_scr_ready[p];
    assign patrol_load[p] = patrol_issue_r && patrol_port == PORT_W'(p) && port_free[p];
    assign zero_load[p] = zero_state_r == ZS_RUN && !zero_sent_r[p][PORT_LINE_W] &&
        port_free[p] && !(patrol_issue_r && patrol_port == PORT_W'(p));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        scr_valid_r[p] <= 1'b0;
        scr_req_r[p]   <= '0;
        zero_sent_r[p] <= '0;
      end else begin
        if (patrol_load[p]) begin
          scr_valid_r[p]     <= 1'b1;
          scr_req_r[p].kind  <= SK_PATROL;
          scr_req_r[p].dline <= patrol_dline_r;
        end else if (zero_load[p]) begin
          scr_valid_r[p] <= 1'b1;
          scr_req_r[p].kind <= SK_ZERO;
          // Shifts rather than a part-select, so a 1 KiB extent (no chunk bits) elaborates
          scr_req_r[p].dline <= (dline_t'(zero_ext_r) << LINE_OFF_W) |
              ((dline_t'(zero_sent_r[p][PORT_LINE_W-1:0]) >> 2) << (PORT_W + 2)) |
              (dline_t'(p) << 2) |
              dline_t'(zero_sent_r[p][1:0]);
        end else if (i_scr_ready[p]) begin
          scr_valid_r[p] <= 1'b0;
        end

        if (zero_state_r == ZS_WAIT) begin
          zero_sent_r[p] <= '0;
        end else if (zero_load[p]) begin
          zero_sent_r[p] <= zero_sent_r[p] + 1'b1;
        end
      end
    end
  end

  assign o_scr_valid = i_rst_n ? scr_valid_r : '0;
  assign o_scr_req   = scr_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_rsp_r <= '0;
    end else if (zero_state_r == ZS_WAIT) begin
      zero_rsp_r <= '0;
    end else begin
      zero_rsp_r <= zero_rsp_r + ZERO_RSP_W'(zero_rsp_now);
    end
  end

  // Patrol one line every interval, walking the lines of OWNED, CLEAN and SHARED extents
  assign patrol_port = patrol_dline_r[PORT_W+1:2];
  assign patrol_fire = |patrol_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      patrol_timer_r <= '0;
      patrol_due_r   <= 1'b0;
      patrol_busy_r  <= 1'b0;
      patrol_issue_r <= 1'b0;
      patrol_ext_r   <= '0;
      patrol_off_r   <= '0;
      patrol_dline_r <= '0;
    end else begin
      if (!i_cfg.scrub_enable) begin
        patrol_timer_r <= '0;
      end else if (patrol_timer_r + 1'b1 >= i_cfg.scrub_interval) begin
        patrol_timer_r <= '0;
        patrol_due_r   <= 1'b1;
      end else begin
        patrol_timer_r <= patrol_timer_r + 1'b1;
      end

      // Take the owner state looked up in the previous cycle
      if (lookup_r == LK_PATROL) begin
        if (own_ok) begin
          patrol_due_r   <= 1'b0;
          patrol_busy_r  <= 1'b1;
          patrol_issue_r <= 1'b1;
          patrol_dline_r <= (dline_t'(patrol_ext_r) << LINE_OFF_W) | dline_t'(patrol_off_r);
          patrol_off_r   <= patrol_off_r + 1'b1;
          if (&patrol_off_r) begin
            patrol_ext_r <= patrol_ext_r == LAST_EXT ? '0 : patrol_ext_r + 1'b1;
          end
        end else begin
          patrol_off_r <= '0;
          patrol_ext_r <= patrol_ext_r == LAST_EXT ? '0 : patrol_ext_r + 1'b1;
        end
      end

      if (patrol_fire) begin
        patrol_issue_r <= 1'b0;
      end
      if (patrol_rsp) begin
        patrol_busy_r <= 1'b0;
      end
    end
  end

  // Counters and the drop record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      patrol_count_r    <= '0;
      writeback_count_r <= '0;
      drop_count_r      <= '0;
      err_valid_r       <= 1'b0;
      err_r             <= '0;
    end else begin
      patrol_count_r    <= patrol_count_r + 32'(patrol_fire);
      writeback_count_r <= writeback_count_r + 32'(handoff);
      drop_count_r      <= drop_count_r + 32'(wbq_dropped) + 32'(check_drop);
      err_valid_r       <= wbq_dropped != '0;
      if (wbq_dropped != '0) begin
        err_r.code <= ER_SCRUB_DROP;
        err_r.tag  <= '0;
        err_r.addr <= 40'(wbq_drop_dline);
      end
    end
  end

  assign o_patrol_count = patrol_count_r;
  assign o_writeback_count = writeback_count_r;
  assign o_drop_count = drop_count_r;
  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Assertions
  if (EXTENT_LOG2 < 10) begin : g_extent_check
    $error("EXTENT_LOG2 must be at least 10");
  end

  a_wb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb_valid && !i_wb_ready |=> o_wb_valid && $stable(
      o_wb_dline
  ));
  for (genvar p = 0; p < NUM_AXI; p++) begin : g_scr_assert
    a_scr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_scr_valid[p] && !i_scr_ready[p] |=> o_scr_valid[p] && $stable(
        o_scr_req[p]
    ));
  end
  a_zero_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zero_valid && o_zero_ready |=> zero_state_r == ZS_WAIT);
  a_one_patrol_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) patrol_rsp |-> patrol_busy_r);
  a_zero_rsp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      zero_state_r == ZS_RUN |-> zero_rsp_r <= ZERO_RSP_W'(1 << LINE_OFF_W));
  a_no_pass_while_zeroing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_pass |-> !(zero_state_r == ZS_RUN && line_ext(
      check_dline_r
  ) == zero_ext_r));

endmodule
