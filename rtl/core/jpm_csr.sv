// Registers, extent commands, error queues and interrupts

module jpm_csr
  import jpm_pkg::*;
  import jpm_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    // No writable field lies above bit 23
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] i_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output cfg_t o_cfg,

    // Extent commands to jpm_dec
    output logic           o_cmd_valid,
    output ext_cmd_t       o_cmd,
    input  logic           i_cmd_done,
    input  logic     [1:0] i_cmd_result,
    output ext_idx_t       o_state_sel,
    input  owner_t         i_state,
    input  logic           i_init_done,

    // Ports
    input  link_status_t [NUM_HOSTS-1:0]                                  i_link_status,
    input  logic         [NUM_HOSTS-1:0][NUM_LANES-1:0][PRBS_COUNT_W-1:0] i_prbs_count,
    input  port_events_t [NUM_HOSTS-1:0]                                  i_port_events,
    output logic         [NUM_HOSTS-1:0]                                  o_port_rst_n,
    input  logic         [NUM_HOSTS-1:0]                                  i_host_busy,
    input  logic         [NUM_HOSTS-1:0]                                  i_rrb_held,

    // Error records: per host from the port, jpm_dec and jpm_trk
    input logic     [NUM_HOSTS-1:0][2:0] i_host_err_valid,
    input err_rec_t [NUM_HOSTS-1:0][2:0] i_host_err,

    // Global error records: four memory managers and the scrub engine, and the records
    // each manager lost to its own full queue
    input logic     [  NUM_AXI:0]      i_glob_err_valid,
    input err_rec_t [  NUM_AXI:0]      i_glob_err,
    input logic     [NUM_AXI-1:0][3:0] i_glob_err_lost,

    // Counters
    input logic [         31:0]      i_patrol_count,
    input logic [         31:0]      i_writeback_count,
    input logic [         31:0]      i_drop_count,
    // Memory corrections, each bit one read. The replay buffers report in i_port_events.
    input logic [NUM_HOSTS-1:0]      i_dec_sec,
    input logic [NUM_HOSTS-1:0]      i_wdb_sec,
    input logic [NUM_HOSTS-1:0]      i_ingress_sec,
    input logic [  NUM_AXI-1:0][2:0] i_mem_sec,          // write table, read table, RRB

    output logic [NUM_HOSTS-1:0] o_irq_host,
    output logic                 o_irq_global,

    // Shared-extent table and its use, from jpm_dec
    input shx_entry_t [SHX_ENTRIES-1:0] i_shx      = '0,
    input logic       [            6:0] i_shx_used = '0,

    // Snoop filter status, events and records
    input logic                          i_coh_clearing  = 1'b0,
    input logic                          i_coh_lost      = 1'b0,
    input logic     [NUM_HOSTS-1:0][5:0] i_snoops_out    = '0,
    input logic     [NUM_HOSTS-1:0]      i_snoop_sent    = '0,
    input logic     [NUM_HOSTS-1:0]      i_snoop_data    = '0,
    input logic     [  NUM_AXI-1:0]      i_filter_sec    = '0,
    input logic     [  NUM_AXI-1:0]      i_coh_err_valid = '0,
    input err_rec_t [  NUM_AXI-1:0]      i_coh_err       = '0,

    // Tracker events and the records of internal trackers
    input logic     [NUM_HOSTS-1:0] i_stale_wb      = '0,
    input logic                     i_evict_taken   = 1'b0,
    input logic                     i_trk_err_valid = 1'b0,
    input err_rec_t                 i_trk_err       = '0,
    input logic                     i_trk_err_drop  = 1'b0,

    // Snoop data waiting in each port's write data buffer, and sweeps of each host waiting
    // or running
    input logic [NUM_HOSTS-1:0] i_snoop_data_held = '0,
    input logic [NUM_HOSTS-1:0] i_sweep_busy      = '0
);

  localparam int RESTART_CYCLES = 4;
  localparam int RESTART_W = $clog2(RESTART_CYCLES + 1);

  localparam logic [1:0] RESTART_ACCEPTED = 2'd1;
  localparam logic [1:0] RESTART_REFUSED = 2'd2;

  // Decoded access
  logic write;
  logic read;
  logic [APB_ADDR_W-1:0] paddr;
  logic port_hit;
  logic [1:0] port_sel;
  logic [5:0] port_offset;
  logic queue_hit;
  logic [2:0] queue_sel;
  logic [4:0] queue_offset;

  // Extent command fields read back
  logic [HOST_W-1:0] ext_host;
  ext_idx_t ext_index;
  ext_idx_t ext_dev;
  logic ext_rw;
  ext_idx_t query;
  logic cmd_busy;
  logic [1:0] cmd_result;
  logic [1:0] cmd_last_op;
  logic cmd_last_shared;

  // Counters
  logic [NUM_HOSTS-1:0][PORT_COUNTERS-1:0][31:0] port_count;
  logic [NUM_HOSTS-1:0][31:0] attempt_count;
  logic [SRAM_COUNTERS-1:0][31:0] sram_count;
  logic [NUM_HOSTS-1:0][COH_COUNTERS-1:0][31:0] coh_count;
  logic [31:0] evict_count;
  logic [31:0] poison_count;
  logic coh_poison;

  // Global records registered at the border, and code 15 records
  logic [GLOB_SOURCES-1:0] glob_err_valid_r;
  err_rec_t [GLOB_SOURCES-1:0] glob_err_r;
  logic [NUM_HOSTS-1:0] host_sec_valid;
  err_rec_t [NUM_HOSTS-1:0] host_sec_rec;
  logic glob_sec_valid;
  err_rec_t glob_sec_rec;
  qcnt_t glob_lost;

  // Restarts
  logic [NUM_HOSTS-1:0][RESTART_W-1:0] restart_count_r;
  logic [NUM_HOSTS-1:0][1:0] restart_result_r;
  logic [NUM_HOSTS-1:0][3:0] restart_reason_r;
  logic [NUM_HOSTS-1:0][3:0] restart_reason;
  logic [NUM_HOSTS-1:0] coh_busy;

  // Ports whose ENABLE may not be cleared
  host_mask_t member_any;
  logic [NUM_HOSTS-1:0] enable_hold;

  // Error queues
  err_rec_t [QUEUES-1:0] queue_head;
  qcnt_t [QUEUES-1:0] queue_count;
  logic [QUEUES-1:0] queue_overflow;
  logic [QUEUES-1:0][15:0] queue_drops;
  logic [QUEUES-1:0] queue_pop;
  logic [QUEUES-1:0] queue_clear;
  logic [QUEUES-1:0] irq_enable_r;
  logic [QUEUES-1:0] irq_r;

  // Registers and bus
  jpm_csr_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_cfg            (o_cfg),
      .o_write          (write),
      .o_read           (read),
      .o_paddr          (paddr),
      .o_port_hit       (port_hit),
      .o_port_sel       (port_sel),
      .o_port_offset    (port_offset),
      .o_queue_hit      (queue_hit),
      .o_queue_sel      (queue_sel),
      .o_queue_offset   (queue_offset),
      .i_link_status    (i_link_status),
      .i_enable_hold    (enable_hold),
      .i_prbs_count     (i_prbs_count),
      .i_restart_result (restart_result_r),
      .i_restart_reason (restart_reason_r),
      .i_attempt_count  (attempt_count),
      .i_port_count     (port_count),
      .i_init_done      (i_init_done),
      .i_ext_host       (ext_host),
      .i_ext_index      (ext_index),
      .i_ext_dev        (ext_dev),
      .i_ext_rw         (ext_rw),
      .i_query          (query),
      .i_cmd_busy       (cmd_busy),
      .i_cmd_result     (cmd_result),
      .i_cmd_last_op    (cmd_last_op),
      .i_cmd_last_shared(cmd_last_shared),
      .i_state          (i_state),
      .i_shx            (i_shx),
      .i_shx_used       (i_shx_used),
      .i_coh_clearing   (i_coh_clearing),
      .i_coh_lost       (i_coh_lost),
      .i_snoops_out     (i_snoops_out),
      .i_snoop_data_held(i_snoop_data_held),
      .i_sweep_busy     (i_sweep_busy),
      .i_patrol_count   (i_patrol_count),
      .i_writeback_count(i_writeback_count),
      .i_drop_count     (i_drop_count),
      .i_sram_count     (sram_count),
      .i_coh_count      (coh_count),
      .i_evict_count    (evict_count),
      .i_poison_count   (poison_count),
      .i_queue_head     (queue_head),
      .i_queue_count    (queue_count),
      .i_queue_overflow (queue_overflow),
      .i_queue_drops    (queue_drops),
      .i_irq_enable     (irq_enable_r),
      .i_irq            (irq_r)
  );

  // Extent commands
  jpm_csr_ext u_ext (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_write          (write),
      .i_paddr          (paddr),
      .i_pwdata         (i_pwdata),
      .o_cmd_valid      (o_cmd_valid),
      .o_cmd            (o_cmd),
      .i_cmd_done       (i_cmd_done),
      .i_cmd_result     (i_cmd_result),
      .o_state_sel      (o_state_sel),
      .o_ext_host       (ext_host),
      .o_ext_index      (ext_index),
      .o_ext_dev        (ext_dev),
      .o_ext_rw         (ext_rw),
      .o_query          (query),
      .o_cmd_busy       (cmd_busy),
      .o_cmd_result     (cmd_result),
      .o_cmd_last_op    (cmd_last_op),
      .o_cmd_last_shared(cmd_last_shared)
  );

  // Keep the port of a member enabled unless it has failed. A MAP with SHARED that is still
  // busy counts, because it checks ENABLE before it makes the host a member.
  always_comb begin
    member_any = '0;
    for (int entry = 0; entry < SHX_ENTRIES; entry++) begin
      if (i_shx[entry].valid) member_any |= i_shx[entry].member;
    end
  end

  for (genvar p = 0; p < NUM_HOSTS; p++) begin : g_enable_hold
    assign enable_hold[p] = i_link_status[p].state != LS_FAILED && (member_any[p] ||
        (o_cmd_valid && o_cmd.op == XC_MAP && o_cmd.shared && o_cmd.host == HOST_W'(p)));
  end

  // Restart a fail-stopped port whose host holds nothing, snoop data included. A member's
  // port also waits for its fail-stop sweep, so that the filter no longer names it.
  for (genvar p = 0; p < NUM_HOSTS; p++) begin : g_restart
    assign coh_busy[p] = i_snoop_data_held[p] || i_sweep_busy[p];
    assign restart_reason[p] = {
      coh_busy[p], i_rrb_held[p], i_host_busy[p], i_link_status[p].state != LS_FAILED
    };

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        restart_count_r[p]  <= '0;
        restart_result_r[p] <= '0;
        restart_reason_r[p] <= '0;
      end else if (write && port_hit && port_sel == 2'(p) && port_offset == P_CTRL &&
                   i_pwdata[1]) begin
        restart_reason_r[p] <= restart_reason[p];
        if (restart_reason[p] == '0 && restart_count_r[p] == '0) begin
          restart_result_r[p] <= RESTART_ACCEPTED;
          restart_count_r[p]  <= RESTART_W'(RESTART_CYCLES);
        end else begin
          restart_result_r[p] <= RESTART_REFUSED;
        end
      end else if (restart_count_r[p] != '0) begin
        restart_count_r[p] <= restart_count_r[p] - 1'b1;
      end
    end

    assign o_port_rst_n[p] = restart_count_r[p] == '0;
  end

  // Counters
  jpm_csr_count u_count (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_port_events   (i_port_events),
      .i_dec_sec       (i_dec_sec),
      .i_wdb_sec       (i_wdb_sec),
      .i_ingress_sec   (i_ingress_sec),
      .i_mem_sec       (i_mem_sec),
      .i_filter_sec    (i_filter_sec),
      .i_snoop_sent    (i_snoop_sent),
      .i_snoop_data    (i_snoop_data),
      .i_stale_wb      (i_stale_wb),
      .i_evict_taken   (i_evict_taken),
      .i_coh_poison    (coh_poison),
      .o_port_count    (port_count),
      .o_attempt_count (attempt_count),
      .o_sram_count    (sram_count),
      .o_coh_count     (coh_count),
      .o_evict_count   (evict_count),
      .o_poison_count  (poison_count),
      .o_host_sec_valid(host_sec_valid),
      .o_host_sec_rec  (host_sec_rec),
      .o_glob_sec_valid(glob_sec_valid),
      .o_glob_sec_rec  (glob_sec_rec)
  );

  // Count lines written poisoned by their records
  assign coh_poison = i_trk_err_valid && i_trk_err.code == ER_COH_POISON;

  // Register the global records on their way in, so the placement of its sources starts
  // from flops. The filter slices follow the scrub engine and the trackers come last.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glob_err_valid_r <= '0;
    end else begin
      glob_err_valid_r <= {i_trk_err_valid, i_coh_err_valid, i_glob_err_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    glob_err_r <= {i_trk_err, i_coh_err, i_glob_err};
  end

  // Sum the records that each manager and the tracker unit lost
  always_comb begin
    glob_lost = QCNT_W'(i_trk_err_drop);
    for (int p = 0; p < NUM_AXI; p++) glob_lost += QCNT_W'(i_glob_err_lost[p]);
  end

  // Error queues
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    assign queue_pop[q] = read && queue_hit && queue_sel == 3'(q) && queue_offset == Q_REC1;
    assign queue_clear[q] = write && queue_hit && queue_sel == 3'(q) &&
        queue_offset == Q_STATUS && i_pwdata[8];

    if (q < NUM_HOSTS) begin : g_host
      /* verilator lint_off PINCONNECTEMPTY */
      jpm_csr_errq #(
          .SOURCES(4),
          .DEPTH  (QUEUE_DEPTH)
      ) u_queue (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_valid   ({host_sec_valid[q], i_host_err_valid[q]}),
          .i_rec     ({host_sec_rec[q], i_host_err[q]}),
          .i_lost    ('0),
          .i_pop     (queue_pop[q]),
          .i_clear   (queue_clear[q]),
          .o_head    (queue_head[q]),
          .o_count   (queue_count[q]),
          .o_overflow(queue_overflow[q]),
          .o_drops   (queue_drops[q]),
          .o_dropped ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end else begin : g_global
      /* verilator lint_off PINCONNECTEMPTY */
      jpm_csr_errq #(
          .SOURCES(GLOB_SOURCES + 1),
          .DEPTH  (QUEUE_DEPTH)
      ) u_queue (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_valid   ({glob_sec_valid, glob_err_valid_r}),
          .i_rec     ({glob_sec_rec, glob_err_r}),
          .i_lost    (glob_lost),
          .i_pop     (queue_pop[q]),
          .i_clear   (queue_clear[q]),
          .o_head    (queue_head[q]),
          .o_count   (queue_count[q]),
          .o_overflow(queue_overflow[q]),
          .o_drops   (queue_drops[q]),
          .o_dropped ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end

  // Interrupt enables and levels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r <= '0;
      irq_r        <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (write && queue_hit && queue_sel == 3'(q) && queue_offset == Q_CTRL) begin
          irq_enable_r[q] <= i_pwdata[0];
        end
        irq_r[q] <= irq_enable_r[q] && queue_count[q] != '0;
      end
    end
  end

  // Drop the interrupts from the first cycle of a reset, before any edge has seen it
  assign o_irq_host   = irq_r[NUM_HOSTS-1:0] & {NUM_HOSTS{i_rst_n}};
  assign o_irq_global = irq_r[NUM_HOSTS] && i_rst_n;

  // Assertions
  a_no_irq_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_irq_host == '0 && !o_irq_global);
  for (genvar p = 0; p < NUM_HOSTS; p++) begin : g_restart_assert
    a_restart_only_failed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
        o_port_rst_n[p]
    ) |-> $past(
        i_link_status[p].state
    ) == LS_FAILED && !$past(
        i_host_busy[p]
    ) && !$past(
        i_rrb_held[p]
    ) && !$past(
        coh_busy[p]
    ));
  end

endmodule
