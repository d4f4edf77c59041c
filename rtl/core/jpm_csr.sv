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
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output cfg_t o_cfg,

    // Extent commands to jpm_dec
    output logic       o_cmd_valid,
    output ext_cmd_t   o_cmd,
    input  logic       i_cmd_done,
    input  logic [1:0] i_cmd_result,
    output ext_idx_t   o_state_sel,
    input  owner_t     i_state,
    input  logic       i_init_done,

    // Ports
    input  link_status_t [NUM_HOSTS-1:0] i_link_status,
    input  port_events_t [NUM_HOSTS-1:0] i_port_events,
    output logic         [NUM_HOSTS-1:0] o_port_rst_n,
    input  logic         [NUM_HOSTS-1:0] i_host_busy,
    input  logic         [NUM_HOSTS-1:0] i_rrb_held,

    // Error records: per host from the port, jpm_dec and jpm_trk
    input logic     [NUM_HOSTS-1:0][2:0] i_host_err_valid,
    input err_rec_t [NUM_HOSTS-1:0][2:0] i_host_err,

    // Global error records: four memory managers and the scrub engine
    input logic     [NUM_AXI:0] i_glob_err_valid,
    input err_rec_t [NUM_AXI:0] i_glob_err,

    // Counters
    input logic [31:0] i_patrol_count,
    input logic [31:0] i_writeback_count,
    input logic [31:0] i_drop_count,
    input logic [2:0]  i_sram_sec,  // dec, mem, msg of any port

    output logic [NUM_HOSTS-1:0] o_irq_host,
    output logic                 o_irq_global
);

endmodule
