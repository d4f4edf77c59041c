// Register file and APB access

module jpm_csr_regs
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

    // Decoded access, for the registers kept outside
    output logic                  o_write,
    output logic                  o_read,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic                  o_port_hit,
    output logic [           1:0] o_port_sel,
    output logic [           5:0] o_port_offset,
    output logic                  o_queue_hit,
    output logic [           2:0] o_queue_sel,
    output logic [           4:0] o_queue_offset,

    // Ports
    input link_status_t [NUM_HOSTS-1:0]                                      i_link_status,
    input logic         [NUM_HOSTS-1:0]                                      i_enable_hold,
    input logic         [NUM_HOSTS-1:0][    NUM_LANES-1:0][PRBS_COUNT_W-1:0] i_prbs_count,
    input logic         [NUM_HOSTS-1:0][              1:0]                   i_restart_result,
    input logic         [NUM_HOSTS-1:0][              3:0]                   i_restart_reason,
    input logic         [NUM_HOSTS-1:0][             31:0]                   i_attempt_count,
    input logic         [NUM_HOSTS-1:0][PORT_COUNTERS-1:0][            31:0] i_port_count,

    // Extent commands and the owner table entry asked for
    input logic                  i_init_done,
    input logic     [HOST_W-1:0] i_ext_host,
    input ext_idx_t              i_ext_index,
    input ext_idx_t              i_ext_dev,
    input logic                  i_ext_rw,
    input ext_idx_t              i_query,
    input logic                  i_cmd_busy,
    input logic     [       1:0] i_cmd_result,
    input logic     [       1:0] i_cmd_last_op,
    input logic                  i_cmd_last_shared,
    input owner_t                i_state,
    input shx_entry_t [SHX_ENTRIES-1:0] i_shx,

    // Coherence status
    input logic       [          6:0]      i_shx_used,
    input logic                            i_coh_clearing,
    input logic                            i_coh_lost,
    input logic       [NUM_HOSTS-1:0][5:0] i_snoops_out,
    input logic       [NUM_HOSTS-1:0]      i_snoop_data_held,
    input logic       [NUM_HOSTS-1:0]      i_sweep_busy,

    // Counters
    input logic [             31:0]       i_patrol_count,
    input logic [             31:0]       i_writeback_count,
    input logic [             31:0]       i_drop_count,
    input logic [SRAM_COUNTERS-1:0][31:0] i_sram_count,
    input logic [NUM_HOSTS-1:0][COH_COUNTERS-1:0][31:0] i_coh_count,
    input logic [             31:0]       i_evict_count,
    input logic [             31:0]       i_poison_count,

    // Error queues and interrupts
    input err_rec_t [QUEUES-1:0]       i_queue_head,
    input qcnt_t    [QUEUES-1:0]       i_queue_count,
    input logic     [QUEUES-1:0]       i_queue_overflow,
    input logic     [QUEUES-1:0][15:0] i_queue_drops,
    input logic     [QUEUES-1:0]       i_irq_enable,
    input logic     [QUEUES-1:0]       i_irq
);

  // Bus
  logic [APB_ADDR_W-1:0] paddr_r;
  logic access;
  logic write;
  logic read;
  logic resp_r;
  logic [31:0] rdata;
  logic [31:0] rdata_r;
  logic mapped;
  logic slverr_r;
  logic [3:0] page;
  logic [1:0] port_sel;
  logic [5:0] port_offset;
  logic [2:0] queue_sel;
  logic [4:0] queue_offset;
  logic port_hit;
  logic queue_hit;
  logic coh_hit;
  logic [1:0] coh_sel;
  logic [3:0] coh_offset;

  // Shared-extent entry of the extent queried
  logic query_shared;
  // The valid bit and the device extent are not shown
  /* verilator lint_off UNUSEDSIGNAL */
  shx_entry_t query_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] member_sel;

  // Settings
  cfg_t cfg_r;

  // Selected queue
  err_rec_t sel_head;
  qcnt_t sel_count;
  logic sel_overflow;
  logic [15:0] sel_drops;
  logic sel_irq_enable;

  // Decode the access. Every transfer takes one wait state, so registers see the
  // access in its first cycle and PREADY rises in the second.
  assign access = i_psel && i_penable && !resp_r;
  assign write  = access && i_pwrite;
  assign read   = access && !i_pwrite;

  // Decode from last cycle's address, which APB holds from the setup phase on. The address
  // is taken in every cycle, with no reset, so that an access held across a reset still
  // sees its own address.
  always_ff @(posedge i_clk) begin
    paddr_r <= i_paddr;
  end

  assign page = paddr_r[11:8];
  assign port_sel = paddr_r[7:6];
  assign port_offset = paddr_r[5:0];
  assign queue_sel = paddr_r[7:5];
  assign queue_offset = paddr_r[4:0];
  assign port_hit = page == PORT_PAGE;
  assign queue_hit = page == ERRQ_PAGE && queue_sel < 3'(QUEUES);
  assign coh_sel = paddr_r[5:4];
  assign coh_offset = paddr_r[3:0];
  assign coh_hit = page == COH_PAGE && paddr_r[7:6] == 2'b00;

  assign query_shared = i_state.state == XS_SHARED;
  assign query_entry = i_shx[i_state.index[SHX_IDX_W-1:0]];
  assign member_sel = paddr_r[3:2];

  // Hand the decoded access to the registers kept outside
  assign o_write = write;
  assign o_read = read;
  assign o_paddr = paddr_r;
  assign o_port_hit = port_hit;
  assign o_port_sel = port_sel;
  assign o_port_offset = port_offset;
  assign o_queue_hit = queue_hit;
  assign o_queue_sel = queue_sel;
  assign o_queue_offset = queue_offset;

  // Select the addressed queue
  always_comb begin
    sel_head       = '0;
    sel_count      = '0;
    sel_overflow   = 1'b0;
    sel_drops      = '0;
    sel_irq_enable = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      if (queue_sel == 3'(q)) begin
        sel_head       = i_queue_head[q];
        sel_count      = i_queue_count[q];
        sel_overflow   = i_queue_overflow[q];
        sel_drops      = i_queue_drops[q];
        sel_irq_enable = i_irq_enable[q];
      end
    end
  end

  // Select the read data and whether the address exists
  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    if (port_hit) begin
      case (port_offset)
        P_STATUS: begin
          rdata[3:0]   = i_link_status[port_sel].state;
          rdata[7:4]   = i_link_status[port_sel].reason;
          rdata[8]     = i_link_status[port_sel].lanes.x4;
          rdata[9]     = i_link_status[port_sel].lanes.x4_upper;
          rdata[10]    = i_link_status[port_sel].lanes.skip_valid;
          rdata[15:12] = i_link_status[port_sel].lanes.skip_lane;
          rdata[24:16] = i_link_status[port_sel].bad_lanes;
          rdata[25]    = i_link_status[port_sel].session;
        end
        P_CTRL: rdata[0] = cfg_r.port_enable[port_sel];
        P_RESTART: begin
          rdata[1:0] = i_restart_result[port_sel];
          rdata[7:4] = i_restart_reason[port_sel];
        end
        P_TRAIN_ATTEMPTS: rdata = i_attempt_count[port_sel];
        default: begin
          mapped = 1'b0;
          for (int pair = 0; pair < PRBS_REGS; pair++) begin
            if (port_offset == P_PRBS + 6'(4 * pair)) begin
              rdata[15:0] = i_prbs_count[port_sel][2*pair];
              if (2 * pair + 1 < NUM_LANES) begin
                rdata[31:16] = i_prbs_count[port_sel][2*pair+1];
              end
              mapped = 1'b1;
            end
          end
          for (int counter = 0; counter < PORT_COUNTERS; counter++) begin
            if (port_offset == P_COUNTER + 6'(4 * counter)) begin
              rdata  = i_port_count[port_sel][counter];
              mapped = 1'b1;
            end
          end
        end
      endcase
    end else if (queue_hit) begin
      case (queue_offset)
        Q_STATUS: begin
          rdata[QCNT_W-1:0] = sel_count;
          rdata[8]          = sel_overflow;
          rdata[31:16]      = sel_drops;
        end
        Q_CTRL:  rdata[0] = sel_irq_enable;
        Q_REC0:  rdata = sel_head.addr[31:0];
        Q_REC1: begin
          rdata[7:0]   = sel_head.addr[39:32];
          rdata[15:8]  = sel_head.tag;
          rdata[20:16] = sel_head.code;
          rdata[31]    = sel_count != '0;
        end
        default: mapped = 1'b0;
      endcase
    end else if (coh_hit) begin
      case (coh_offset)
        C_HOST_STATUS: begin
          rdata[5:0]  = i_snoops_out[coh_sel];
          rdata[15:8] = i_link_status[coh_sel].snoop_limit;
          rdata[16]   = i_sweep_busy[coh_sel];
          rdata[17]   = i_snoop_data_held[coh_sel];
        end
        C_SNOOPS: rdata = i_coh_count[coh_sel][COH_SNOOPS];
        C_SNOOP_DATA: rdata = i_coh_count[coh_sel][COH_SNOOP_DATA];
        C_STALE_WBS: rdata = i_coh_count[coh_sel][COH_STALE_WBS];
        default: mapped = 1'b0;
      endcase
    end else begin
      case (paddr_r)
        A_ID: rdata = ID_VALUE;
        A_VERSION: rdata = VERSION_VALUE;
        A_STATUS: begin
          rdata[0]   = i_init_done;
          rdata[7:4] = i_irq[NUM_HOSTS-1:0];
          rdata[8]   = i_irq[NUM_HOSTS];
        end
        A_EXT_HOST: rdata[HOST_W-1:0] = i_ext_host;
        A_EXT_INDEX: rdata[EXT_IDX_W-1:0] = i_ext_index;
        A_EXT_DEV: rdata[EXT_IDX_W-1:0] = i_ext_dev;
        A_EXT_RW: rdata[0] = i_ext_rw;
        A_EXT_CMD: rdata = '0;
        A_EXT_STATUS: begin
          rdata[0]   = i_cmd_busy;
          rdata[2:1] = i_cmd_busy ? XR_BUSY : i_cmd_result;
          rdata[5:4] = i_cmd_last_op;
          rdata[6]   = i_cmd_last_shared;
        end
        A_EXT_QUERY: rdata[EXT_IDX_W-1:0] = i_query;
        A_EXT_STATE: begin
          rdata[2:0] = i_state.state;
          if (query_shared) begin
            rdata[27:24] = query_entry.member;
            rdata[31:28] = query_entry.leaving;
          end else begin
            rdata[5:4]  = i_state.host;
            rdata[18:8] = i_state.index;
            rdata[20]   = i_state.rw;
          end
        end
        A_EXT_MEMBER0, A_EXT_MEMBER1, A_EXT_MEMBER2, A_EXT_MEMBER3: begin
          if (query_shared && query_entry.member[member_sel]) begin
            rdata[0]    = 1'b1;
            rdata[1]    = query_entry.leaving[member_sel];
            rdata[2]    = query_entry.rw[member_sel];
            rdata[18:8] = query_entry.index[member_sel];
          end
        end
        A_ARB_WEIGHT: rdata[4*NUM_SRC-1:0] = cfg_r.arb_weight;
        A_TRK_TIMEOUT: rdata[15:0] = cfg_r.trk_timeout;
        A_STARVE_LIMIT: rdata[15:0] = cfg_r.starve_limit;
        A_SNOOP_TIMEOUT: rdata[15:0] = cfg_r.snoop_timeout;
        A_REPLAY_TIMEOUT: rdata[15:0] = cfg_r.replay_timeout;
        A_BUCKET_LEAK: rdata[15:0] = cfg_r.bucket_leak;
        A_BUCKET_THRESH: rdata[7:0] = cfg_r.bucket_thresh;
        A_RETRAIN_LEAK: rdata[23:0] = cfg_r.retrain_leak;
        A_RETRAIN_THRESH: rdata[7:0] = cfg_r.retrain_thresh;
        A_TRAIN_TIMEOUT: rdata[15:0] = cfg_r.train_timeout;
        A_SILENCE_TIMEOUT: rdata[15:0] = cfg_r.silence_timeout;
        A_SCRUB_CTRL: rdata[0] = cfg_r.scrub_enable;
        A_SCRUB_INTERVAL: rdata[15:0] = cfg_r.scrub_interval;
        A_SCRUB_PATROLS: rdata = i_patrol_count;
        A_SCRUB_WRITEBACKS: rdata = i_writeback_count;
        A_SCRUB_DROPS: rdata = i_drop_count;
        A_SRAM_SEC_DEC: rdata = i_sram_count[0];
        A_SRAM_SEC_MEM: rdata = i_sram_count[1];
        A_SRAM_SEC_PORT: rdata = i_sram_count[2];
        A_SRAM_SEC_INGRESS: rdata = i_sram_count[3];
        A_SRAM_SEC_RSP: rdata = i_sram_count[4];
        A_SRAM_SEC_FILTER: rdata = i_sram_count[SRAM_FILTER];
        A_COH_STATUS: begin
          rdata[6:0] = i_shx_used;
          rdata[8]   = i_coh_lost;
          rdata[9]   = i_coh_clearing;
        end
        A_COH_EVICTIONS: rdata = i_evict_count;
        A_COH_POISONS: rdata = i_poison_count;
        default: mapped = 1'b0;
      endcase
    end
    if (!mapped) begin
      rdata = '0;
    end
  end

  // Answer in the second access cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_r   <= 1'b0;
      rdata_r  <= '0;
      slverr_r <= 1'b0;
    end else begin
      resp_r <= access;
      if (access) begin
        rdata_r  <= i_pwrite ? '0 : rdata;
        slverr_r <= !mapped;
      end
    end
  end

  // The bus answers nothing from the first cycle of a reset
  assign o_pready  = i_rst_n && resp_r;
  assign o_prdata  = resp_r ? rdata_r : '0;
  assign o_pslverr = o_pready && slverr_r;

  // Settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r                 <= '0;
      cfg_r.arb_weight      <= {NUM_SRC{4'd4}};
      cfg_r.trk_timeout     <= 16'd64;
      cfg_r.starve_limit    <= 16'd64;
      cfg_r.replay_timeout  <= 16'd512;
      cfg_r.bucket_leak     <= 16'd256;
      cfg_r.bucket_thresh   <= 8'd8;
      cfg_r.retrain_leak    <= 24'd1_048_576;
      cfg_r.retrain_thresh  <= 8'd4;
      cfg_r.train_timeout   <= 16'd16_384;
      cfg_r.silence_timeout <= 16'd1_024;
      cfg_r.scrub_interval  <= 16'd1024;
      cfg_r.port_enable     <= '1;
      cfg_r.snoop_timeout   <= 16'd16;
    end else if (write) begin
      if (port_hit && port_offset == P_CTRL) begin
        cfg_r.port_enable[port_sel] <= i_pwdata[0] ||
            (i_enable_hold[port_sel] && cfg_r.port_enable[port_sel]);
      end
      case (paddr_r)
        A_ARB_WEIGHT: cfg_r.arb_weight <= i_pwdata[4*NUM_SRC-1:0];
        A_TRK_TIMEOUT: cfg_r.trk_timeout <= i_pwdata[15:0];
        A_STARVE_LIMIT: cfg_r.starve_limit <= i_pwdata[15:0];
        A_SNOOP_TIMEOUT: cfg_r.snoop_timeout <= i_pwdata[15:0];
        A_REPLAY_TIMEOUT: cfg_r.replay_timeout <= i_pwdata[15:0];
        A_BUCKET_LEAK: cfg_r.bucket_leak <= i_pwdata[15:0];
        A_BUCKET_THRESH: cfg_r.bucket_thresh <= i_pwdata[7:0];
        A_RETRAIN_LEAK: cfg_r.retrain_leak <= i_pwdata[23:0];
        A_RETRAIN_THRESH: cfg_r.retrain_thresh <= i_pwdata[7:0];
        A_TRAIN_TIMEOUT: cfg_r.train_timeout <= i_pwdata[15:0];
        A_SILENCE_TIMEOUT: cfg_r.silence_timeout <= i_pwdata[15:0];
        A_SCRUB_CTRL: cfg_r.scrub_enable <= i_pwdata[0];
        A_SCRUB_INTERVAL: cfg_r.scrub_interval <= i_pwdata[15:0];
        default: ;
      endcase
    end
  end

  assign o_cfg = cfg_r;

  // Assertions
  a_no_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);
  a_pready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);
  a_paddr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> i_paddr == paddr_r);
  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  a_member_enable_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ($past(cfg_r.port_enable) & $past(i_enable_hold) & ~cfg_r.port_enable) == '0);

endmodule
