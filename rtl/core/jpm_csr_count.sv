// Event and correction counters

module jpm_csr_count
  import jpm_pkg::*;
  import jpm_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input port_events_t [NUM_HOSTS-1:0]      i_port_events,
    // Memory corrections, each bit one read. The replay buffers report in i_port_events.
    input logic         [NUM_HOSTS-1:0]      i_dec_sec,
    input logic         [NUM_HOSTS-1:0]      i_wdb_sec,
    input logic         [NUM_HOSTS-1:0]      i_ingress_sec,
    input logic         [  NUM_AXI-1:0][2:0] i_mem_sec,      // write table, read table, RRB
    input logic         [  NUM_AXI-1:0]      i_filter_sec,

    // Coherence events, each bit one event
    input logic [NUM_HOSTS-1:0] i_snoop_sent,
    input logic [NUM_HOSTS-1:0] i_snoop_data,
    input logic [NUM_HOSTS-1:0] i_stale_wb,
    input logic                 i_evict_taken,
    input logic                 i_coh_poison,

    output logic [    NUM_HOSTS-1:0][PORT_COUNTERS-1:0][31:0] o_port_count,
    output logic [    NUM_HOSTS-1:0][             31:0]       o_attempt_count,
    output logic [SRAM_COUNTERS-1:0][             31:0]       o_sram_count,
    output logic [    NUM_HOSTS-1:0][ COH_COUNTERS-1:0][31:0] o_coh_count,
    output logic [             31:0]                          o_evict_count,
    output logic [             31:0]                          o_poison_count,

    // Code 15 records, per host and global
    output logic     [NUM_HOSTS-1:0] o_host_sec_valid,
    output err_rec_t [NUM_HOSTS-1:0] o_host_sec_rec,
    output logic                     o_glob_sec_valid,
    output err_rec_t                 o_glob_sec_rec
);

  port_events_t [NUM_HOSTS-1:0] events_r;
  logic [NUM_HOSTS-1:0][PORT_COUNTERS-1:0] event_bits;
  logic [NUM_HOSTS-1:0][PORT_COUNTERS-1:0][31:0] port_count_r;
  logic [NUM_HOSTS-1:0][31:0] attempt_count_r;
  logic [NUM_HOSTS-1:0] dec_sec_r;
  logic [NUM_HOSTS-1:0] replay_sec_r;
  logic [NUM_HOSTS-1:0] wdb_sec_r;
  logic [NUM_HOSTS-1:0] ingress_sec_r;
  logic [NUM_AXI-1:0][2:0] mem_sec_r;
  logic [NUM_AXI-1:0] filter_sec_r;
  logic [NUM_HOSTS-1:0][COH_COUNTERS-1:0] coh_events_r;
  logic [NUM_HOSTS-1:0][COH_COUNTERS-1:0][31:0] coh_count_r;
  logic evict_taken_r;
  logic coh_poison_r;
  logic [31:0] evict_count_r;
  logic [31:0] poison_count_r;
  logic [SRAM_COUNTERS-1:0][SEC_SUM_W-1:0] sram_sum;
  logic [SRAM_COUNTERS-1:0][31:0] sram_count_r;
  logic [NUM_HOSTS-1:0] host_sec_valid;
  err_rec_t [NUM_HOSTS-1:0] host_sec_rec;
  logic glob_sec_valid;
  err_rec_t glob_sec_rec;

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
      filter_sec_r  <= '0;
      coh_events_r  <= '0;
      evict_taken_r <= 1'b0;
      coh_poison_r  <= 1'b0;
    end else begin
      events_r      <= i_port_events;
      dec_sec_r     <= i_dec_sec;
      wdb_sec_r     <= i_wdb_sec;
      ingress_sec_r <= i_ingress_sec;
      mem_sec_r     <= i_mem_sec;
      filter_sec_r  <= i_filter_sec;
      evict_taken_r <= i_evict_taken;
      coh_poison_r  <= i_coh_poison;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        coh_events_r[h] <= {i_stale_wb[h], i_snoop_data[h], i_snoop_sent[h]};
      end
    end
  end

  // Count coherence events
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_coh_count
    for (genvar c = 0; c < COH_COUNTERS; c++) begin : g_counter
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          coh_count_r[h][c] <= '0;
        end else if (coh_events_r[h][c]) begin
          coh_count_r[h][c] <= coh_count_r[h][c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_count_r  <= '0;
      poison_count_r <= '0;
    end else begin
      if (evict_taken_r) evict_count_r <= evict_count_r + 1'b1;
      if (coh_poison_r) poison_count_r <= poison_count_r + 1'b1;
    end
  end

  assign o_coh_count    = coh_count_r;
  assign o_evict_count  = evict_count_r;
  assign o_poison_count = poison_count_r;

  always_comb begin
    for (int p = 0; p < NUM_HOSTS; p++) replay_sec_r[p] = events_r[p].sram_sec;
  end

  // Count every correction of a counter's memories
  always_comb begin
    sram_sum = '0;
    for (int p = 0; p < NUM_HOSTS; p++) begin
      sram_sum[SRAM_DEC] += SEC_SUM_W'(dec_sec_r[p]);
      sram_sum[SRAM_PORT] += SEC_SUM_W'(replay_sec_r[p]) + SEC_SUM_W'(wdb_sec_r[p]);
      sram_sum[SRAM_INGRESS] += SEC_SUM_W'(ingress_sec_r[p]);
    end
    for (int p = 0; p < NUM_AXI; p++) begin
      sram_sum[SRAM_MEM] += SEC_SUM_W'(mem_sec_r[p][0]);
      sram_sum[SRAM_RSP] += SEC_SUM_W'(mem_sec_r[p][1]) + SEC_SUM_W'(mem_sec_r[p][2]);
      sram_sum[SRAM_FILTER] += SEC_SUM_W'(filter_sec_r[p]);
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

  assign o_port_count    = port_count_r;
  assign o_attempt_count = attempt_count_r;
  assign o_sram_count    = sram_count_r;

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
      glob_sec_rec.addr[p]   = mem_sec_r[p][0];
      glob_sec_rec.addr[4+p] = mem_sec_r[p][1];
      glob_sec_rec.addr[8+p] = mem_sec_r[p][2];
      glob_sec_rec.addr[12+p] = filter_sec_r[p];
    end
    glob_sec_valid = glob_sec_rec.addr != '0;
  end

  assign o_host_sec_valid = host_sec_valid;
  assign o_host_sec_rec   = host_sec_rec;
  assign o_glob_sec_valid = glob_sec_valid;
  assign o_glob_sec_rec   = glob_sec_rec;

  // Assertions
  a_sec_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sram_sum[SRAM_PORT] <= SEC_SUM_W'(2 * NUM_HOSTS) && sram_sum[SRAM_RSP] <= SEC_SUM_W'(2 * NUM_AXI));
  a_code15_only_on_sec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) glob_sec_valid |-> $past(
      i_mem_sec
  ) != '0 || $past(
      i_filter_sec
  ) != '0);

endmodule
