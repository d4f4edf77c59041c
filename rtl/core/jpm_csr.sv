// Registers, extent commands, error queues and interrupts

module jpm_csr
  import jpm_pkg::*;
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
    input logic [31:0] i_patrol_count,
    input logic [31:0] i_writeback_count,
    input logic [31:0] i_drop_count,
    // Memory corrections, each bit one read. The replay buffers report in i_port_events.
    input logic [NUM_HOSTS-1:0]     i_dec_sec,
    input logic [NUM_HOSTS-1:0]     i_wdb_sec,
    input logic [NUM_HOSTS-1:0]     i_ingress_sec,
    input logic [  NUM_AXI-1:0][2:0] i_mem_sec,       // write table, read table, RRB

    output logic [NUM_HOSTS-1:0] o_irq_host,
    output logic                 o_irq_global
);

  localparam logic [31:0] ID_VALUE = 32'h4A50_4D43;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Word offsets
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_EXT_HOST = 12'h010;
  localparam logic [11:0] A_EXT_INDEX = 12'h014;
  localparam logic [11:0] A_EXT_DEV = 12'h018;
  localparam logic [11:0] A_EXT_RW = 12'h01C;
  localparam logic [11:0] A_EXT_CMD = 12'h020;
  localparam logic [11:0] A_EXT_STATUS = 12'h024;
  localparam logic [11:0] A_EXT_QUERY = 12'h028;
  localparam logic [11:0] A_EXT_STATE = 12'h02C;
  localparam logic [11:0] A_ARB_WEIGHT = 12'h040;
  localparam logic [11:0] A_TRK_TIMEOUT = 12'h044;
  localparam logic [11:0] A_STARVE_LIMIT = 12'h048;
  localparam logic [11:0] A_REPLAY_TIMEOUT = 12'h050;
  localparam logic [11:0] A_BUCKET_LEAK = 12'h054;
  localparam logic [11:0] A_BUCKET_THRESH = 12'h058;
  localparam logic [11:0] A_RETRAIN_LEAK = 12'h05C;
  localparam logic [11:0] A_RETRAIN_THRESH = 12'h060;
  localparam logic [11:0] A_TRAIN_TIMEOUT = 12'h064;
  localparam logic [11:0] A_SILENCE_TIMEOUT = 12'h068;
  localparam logic [11:0] A_SCRUB_CTRL = 12'h080;
  localparam logic [11:0] A_SCRUB_INTERVAL = 12'h084;
  localparam logic [11:0] A_SCRUB_PATROLS = 12'h088;
  localparam logic [11:0] A_SCRUB_WRITEBACKS = 12'h08C;
  localparam logic [11:0] A_SCRUB_DROPS = 12'h090;
  localparam logic [11:0] A_SRAM_SEC_DEC = 12'h0A0;
  localparam logic [11:0] A_SRAM_SEC_MEM = 12'h0A4;
  localparam logic [11:0] A_SRAM_SEC_PORT = 12'h0A8;
  localparam logic [11:0] A_SRAM_SEC_INGRESS = 12'h0AC;
  localparam logic [11:0] A_SRAM_SEC_RSP = 12'h0B0;

  // Port blocks at 0x100 + 0x40 p, queue blocks at 0x200 + 0x20 q
  localparam logic [3:0] PORT_PAGE = 4'h1;
  localparam logic [3:0] ERRQ_PAGE = 4'h2;
  localparam logic [5:0] P_STATUS = 6'h00;
  localparam logic [5:0] P_CTRL = 6'h04;
  localparam logic [5:0] P_RESTART = 6'h08;
  localparam logic [5:0] P_TRAIN_ATTEMPTS = 6'h0C;
  localparam logic [5:0] P_COUNTER = 6'h10;
  localparam logic [5:0] P_PRBS = 6'h2C;
  localparam int PRBS_REGS = (NUM_LANES + 1) / 2;
  localparam logic [4:0] Q_STATUS = 5'h00;
  localparam logic [4:0] Q_CTRL = 5'h04;
  localparam logic [4:0] Q_REC0 = 5'h08;
  localparam logic [4:0] Q_REC1 = 5'h0C;

  localparam int PORT_COUNTERS = 7;
  localparam int SRAM_COUNTERS = 5;
  localparam int SEC_SUM_W = 4;
  localparam int SRAM_DEC = 0;
  localparam int SRAM_MEM = 1;
  localparam int SRAM_PORT = 2;
  localparam int SRAM_INGRESS = 3;
  localparam int SRAM_RSP = 4;
  localparam int QUEUES = NUM_HOSTS + 1;
  localparam int QUEUE_DEPTH = 16;
  localparam int QCNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int RESTART_CYCLES = 4;
  localparam int RESTART_W = $clog2(RESTART_CYCLES + 1);

  localparam logic [1:0] RESTART_ACCEPTED = 2'd1;
  localparam logic [1:0] RESTART_REFUSED = 2'd2;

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

  // Settings
  cfg_t cfg_r;
  logic [HOST_W-1:0] ext_host_r;
  ext_idx_t ext_index_r;
  ext_idx_t ext_dev_r;
  logic ext_rw_r;
  ext_idx_t query_r;

  // Extent commands
  logic cmd_valid_r;
  ext_cmd_t cmd_r;
  logic [1:0] cmd_result_r;
  logic [1:0] cmd_last_op_r;

  // Counters
  port_events_t [NUM_HOSTS-1:0] events_r;
  logic [NUM_HOSTS-1:0][PORT_COUNTERS-1:0] event_bits;
  logic [NUM_HOSTS-1:0][PORT_COUNTERS-1:0][31:0] port_count_r;
  logic [NUM_HOSTS-1:0][31:0] attempt_count_r;
  logic [NUM_HOSTS-1:0] dec_sec_r;
  logic [NUM_HOSTS-1:0] replay_sec_r;
  logic [NUM_HOSTS-1:0] wdb_sec_r;
  logic [NUM_HOSTS-1:0] ingress_sec_r;
  logic [NUM_AXI-1:0][2:0] mem_sec_r;
  logic [SRAM_COUNTERS-1:0][SEC_SUM_W-1:0] sram_sum;
  logic [SRAM_COUNTERS-1:0][31:0] sram_count_r;

  // Global records registered at the border, and code 15 records
  logic [NUM_AXI:0] glob_err_valid_r;
  err_rec_t [NUM_AXI:0] glob_err_r;
  logic [NUM_HOSTS-1:0] host_sec_valid;
  err_rec_t [NUM_HOSTS-1:0] host_sec_rec;
  logic glob_sec_valid;
  err_rec_t glob_sec_rec;
  logic [QCNT_W-1:0] glob_lost;

  // Restarts
  logic [NUM_HOSTS-1:0][RESTART_W-1:0] restart_count_r;
  logic [NUM_HOSTS-1:0][1:0] restart_result_r;
  logic [NUM_HOSTS-1:0][2:0] restart_reason_r;
  logic [NUM_HOSTS-1:0][2:0] restart_reason;

  // Error queues
  err_rec_t [QUEUES-1:0] queue_head;
  logic [QUEUES-1:0][QCNT_W-1:0] queue_count;
  logic [QUEUES-1:0] queue_overflow;
  logic [QUEUES-1:0][15:0] queue_drops;
  logic [QUEUES-1:0] queue_pop;
  logic [QUEUES-1:0] queue_clear;
  logic [QUEUES-1:0] irq_enable_r;
  err_rec_t sel_head;
  logic [QCNT_W-1:0] sel_count;
  logic sel_overflow;
  logic [15:0] sel_drops;
  logic sel_irq_enable;
  logic [QUEUES-1:0] irq_r;

  // Decode the access. Every transfer takes one wait state, so registers see the
  // access in its first cycle and PREADY rises in the second.
  assign access = i_psel && i_penable && !resp_r;
  assign write = access && i_pwrite;
  assign read = access && !i_pwrite;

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

  // Select the addressed queue
  always_comb begin
    sel_head       = '0;
    sel_count      = '0;
    sel_overflow   = 1'b0;
    sel_drops      = '0;
    sel_irq_enable = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      if (queue_sel == 3'(q)) begin
        sel_head       = queue_head[q];
        sel_count      = queue_count[q];
        sel_overflow   = queue_overflow[q];
        sel_drops      = queue_drops[q];
        sel_irq_enable = irq_enable_r[q];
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
          rdata[1:0] = restart_result_r[port_sel];
          rdata[6:4] = restart_reason_r[port_sel];
        end
        P_TRAIN_ATTEMPTS: rdata = attempt_count_r[port_sel];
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
              rdata  = port_count_r[port_sel][counter];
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
    end else begin
      case (paddr_r)
        A_ID: rdata = ID_VALUE;
        A_VERSION: rdata = VERSION_VALUE;
        A_STATUS: begin
          rdata[0]   = i_init_done;
          rdata[7:4] = irq_r[NUM_HOSTS-1:0];
          rdata[8]   = irq_r[NUM_HOSTS];
        end
        A_EXT_HOST: rdata[HOST_W-1:0] = ext_host_r;
        A_EXT_INDEX: rdata[EXT_IDX_W-1:0] = ext_index_r;
        A_EXT_DEV: rdata[EXT_IDX_W-1:0] = ext_dev_r;
        A_EXT_RW: rdata[0] = ext_rw_r;
        A_EXT_CMD: rdata = '0;
        A_EXT_STATUS: begin
          rdata[0]   = cmd_valid_r;
          rdata[2:1] = cmd_valid_r ? XR_BUSY : cmd_result_r;
          rdata[5:4] = cmd_last_op_r;
        end
        A_EXT_QUERY: rdata[EXT_IDX_W-1:0] = query_r;
        A_EXT_STATE: begin
          rdata[2:0]  = i_state.state;
          rdata[5:4]  = i_state.host;
          rdata[18:8] = i_state.index;
          rdata[20]   = i_state.rw;
        end
        A_ARB_WEIGHT: rdata[4*NUM_SRC-1:0] = cfg_r.arb_weight;
        A_TRK_TIMEOUT: rdata[15:0] = cfg_r.trk_timeout;
        A_STARVE_LIMIT: rdata[15:0] = cfg_r.starve_limit;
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
        A_SRAM_SEC_DEC: rdata = sram_count_r[0];
        A_SRAM_SEC_MEM: rdata = sram_count_r[1];
        A_SRAM_SEC_PORT: rdata = sram_count_r[2];
        A_SRAM_SEC_INGRESS: rdata = sram_count_r[3];
        A_SRAM_SEC_RSP: rdata = sram_count_r[4];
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
      ext_host_r            <= '0;
      ext_index_r           <= '0;
      ext_dev_r             <= '0;
      ext_rw_r              <= 1'b0;
      query_r               <= '0;
    end else if (write) begin
      if (port_hit && port_offset == P_CTRL) begin
        cfg_r.port_enable[port_sel] <= i_pwdata[0];
      end
      case (paddr_r)
        A_EXT_HOST: ext_host_r <= i_pwdata[HOST_W-1:0];
        A_EXT_INDEX: ext_index_r <= i_pwdata[EXT_IDX_W-1:0];
        A_EXT_DEV: ext_dev_r <= i_pwdata[EXT_IDX_W-1:0];
        A_EXT_RW: ext_rw_r <= i_pwdata[0];
        A_EXT_QUERY: query_r <= i_pwdata[EXT_IDX_W-1:0];
        A_ARB_WEIGHT: cfg_r.arb_weight <= i_pwdata[4*NUM_SRC-1:0];
        A_TRK_TIMEOUT: cfg_r.trk_timeout <= i_pwdata[15:0];
        A_STARVE_LIMIT: cfg_r.starve_limit <= i_pwdata[15:0];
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
  assign o_state_sel = query_r;

  // Hold a command until jpm_dec reports it done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r   <= 1'b0;
      cmd_r         <= '0;
      cmd_result_r  <= XR_OK;
      cmd_last_op_r <= XC_NONE;
    end else if (cmd_valid_r) begin
      if (i_cmd_done) begin
        cmd_valid_r  <= 1'b0;
        cmd_result_r <= i_cmd_result;
      end
    end else if (write && paddr_r == A_EXT_CMD && i_pwdata[1:0] != XC_NONE) begin
      cmd_valid_r   <= 1'b1;
      cmd_r.op      <= i_pwdata[1:0];
      cmd_r.host    <= ext_host_r;
      cmd_r.index   <= ext_index_r;
      cmd_r.dev     <= ext_dev_r;
      cmd_r.rw      <= ext_rw_r;
      cmd_last_op_r <= i_pwdata[1:0];
    end
  end

  assign o_cmd_valid = i_rst_n && cmd_valid_r;
  assign o_cmd = cmd_r;

  // Restart a fail-stopped port whose host holds nothing
  for (genvar p = 0; p < NUM_HOSTS; p++) begin : g_restart
    assign restart_reason[p] = {i_rrb_held[p], i_host_busy[p], i_link_status[p].state != LS_FAILED};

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

  // Count port events
  for (genvar p = 0; p < NUM_HOSTS; p++) begin : g_port_count
    assign event_bits[p] = {
      events_r[p].fail_stop,
      events_r[p].retrain,
      events_r[p].replay,
      events_r[p].nak_sent,
      events_r[p].idle_crc_error,
      events_r[p].crc2_error,
      events_r[p].crc1_error
    };

    for (genvar c = 0; c < PORT_COUNTERS; c++) begin : g_counter
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          port_count_r[p][c] <= '0;
        end else if (event_bits[p][c]) begin
          port_count_r[p][c] <= port_count_r[p][c] + 1'b1;
        end
      end
    end
  end

  // Count training attempts apart, below the event counters
  for (genvar p = 0; p < NUM_HOSTS; p++) begin : g_attempt_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        attempt_count_r[p] <= '0;
      end else if (events_r[p].train_attempt) begin
        attempt_count_r[p] <= attempt_count_r[p] + 1'b1;
      end
    end
  end

  // Register the events and corrections
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r      <= '0;
      dec_sec_r     <= '0;
      wdb_sec_r     <= '0;
      ingress_sec_r <= '0;
      mem_sec_r     <= '0;
    end else begin
      events_r      <= i_port_events;
      dec_sec_r     <= i_dec_sec;
      wdb_sec_r     <= i_wdb_sec;
      ingress_sec_r <= i_ingress_sec;
      mem_sec_r     <= i_mem_sec;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_HOSTS; p++) replay_sec_r[p] = events_r[p].sram_sec;
  end

  // Count every correction of a counter's memories
  always_comb begin
    sram_sum = '0;
    for (int p = 0; p < NUM_HOSTS; p++) begin
      sram_sum[SRAM_DEC]     += SEC_SUM_W'(dec_sec_r[p]);
      sram_sum[SRAM_PORT]    += SEC_SUM_W'(replay_sec_r[p]) + SEC_SUM_W'(wdb_sec_r[p]);
      sram_sum[SRAM_INGRESS] += SEC_SUM_W'(ingress_sec_r[p]);
    end
    for (int p = 0; p < NUM_AXI; p++) begin
      sram_sum[SRAM_MEM] += SEC_SUM_W'(mem_sec_r[p][0]);
      sram_sum[SRAM_RSP] += SEC_SUM_W'(mem_sec_r[p][1]) + SEC_SUM_W'(mem_sec_r[p][2]);
    end
  end

  for (genvar c = 0; c < SRAM_COUNTERS; c++) begin : g_sram_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sram_count_r[c] <= '0;
      end else begin
        sram_count_r[c] <= sram_count_r[c] + 32'(sram_sum[c]);
      end
    end
  end

  // Register the global records on their way in, so the placement of its six sources
  // starts from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glob_err_valid_r <= '0;
    end else begin
      glob_err_valid_r <= i_glob_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    glob_err_r <= i_glob_err;
  end

  // Raise code 15 with one address bit per memory that corrected
  always_comb begin
    for (int p = 0; p < NUM_HOSTS; p++) begin
      host_sec_valid[p] = dec_sec_r[p] || replay_sec_r[p] || wdb_sec_r[p] || ingress_sec_r[p];
      host_sec_rec[p] = '{
          code: ER_SRAM_SEC,
          tag: '0,
          addr: 40'({ingress_sec_r[p], wdb_sec_r[p], replay_sec_r[p], dec_sec_r[p]})
      };
    end
    glob_sec_rec = '{code: ER_SRAM_SEC, tag: '0, addr: '0};
    for (int p = 0; p < NUM_AXI; p++) begin
      glob_sec_rec.addr[p]     = mem_sec_r[p][0];
      glob_sec_rec.addr[4+p]   = mem_sec_r[p][1];
      glob_sec_rec.addr[8+p]   = mem_sec_r[p][2];
    end
    glob_sec_valid = glob_sec_rec.addr != '0;
    glob_lost = '0;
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
          .SOURCES(NUM_AXI + 2),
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

  assign o_irq_host   = irq_r[NUM_HOSTS-1:0];
  assign o_irq_global = irq_r[NUM_HOSTS];

  // Assertions
  a_pready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);
  a_paddr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> i_paddr == paddr_r);
  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  a_cmd_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_done |-> cmd_valid_r);
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && !i_cmd_done |=> o_cmd_valid && $stable(
      o_cmd
  ));
  a_sec_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sram_sum[SRAM_PORT] <= SEC_SUM_W'(2 * NUM_HOSTS) && sram_sum[SRAM_RSP] <= SEC_SUM_W'(2 * NUM_AXI));
  a_code15_only_on_sec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      glob_sec_valid |-> $past(i_mem_sec) != '0);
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
    ));
  end

endmodule
