// Extent command registers

module jpm_csr_ext
  import jpm_pkg::*;
  import jpm_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decoded write
    input logic                  i_write,
    input logic [APB_ADDR_W-1:0] i_paddr,
    // No extent field lies above the extent index
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_DATA_W-1:0] i_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Extent commands to jpm_dec
    output logic           o_cmd_valid,
    output ext_cmd_t       o_cmd,
    input  logic           i_cmd_done,
    input  logic     [1:0] i_cmd_result,
    output ext_idx_t       o_state_sel,

    // Values read back
    output logic     [HOST_W-1:0] o_ext_host,
    output ext_idx_t              o_ext_index,
    output ext_idx_t              o_ext_dev,
    output logic                  o_ext_rw,
    output ext_idx_t              o_query,
    output logic                  o_cmd_busy,
    output logic     [       1:0] o_cmd_result,
    output logic     [       1:0] o_cmd_last_op,
    output logic                  o_cmd_last_shared
);

  // Command fields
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
  logic cmd_last_shared_r;

  // Take the command fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ext_host_r  <= '0;
      ext_index_r <= '0;
      ext_dev_r   <= '0;
      ext_rw_r    <= 1'b0;
      query_r     <= '0;
    end else if (i_write) begin
      case (i_paddr)
        A_EXT_HOST: ext_host_r <= i_pwdata[HOST_W-1:0];
        A_EXT_INDEX: ext_index_r <= i_pwdata[EXT_IDX_W-1:0];
        A_EXT_DEV: ext_dev_r <= i_pwdata[EXT_IDX_W-1:0];
        A_EXT_RW: ext_rw_r <= i_pwdata[0];
        A_EXT_QUERY: query_r <= i_pwdata[EXT_IDX_W-1:0];
        default: ;
      endcase
    end
  end

  assign o_state_sel = query_r;

  // Hold a command until jpm_dec reports it done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r       <= 1'b0;
      cmd_r             <= '0;
      cmd_result_r      <= XR_OK;
      cmd_last_op_r     <= XC_NONE;
      cmd_last_shared_r <= 1'b0;
    end else if (cmd_valid_r) begin
      if (i_cmd_done) begin
        cmd_valid_r  <= 1'b0;
        cmd_result_r <= i_cmd_result;
      end
    end else if (i_write && i_paddr == A_EXT_CMD && i_pwdata[1:0] != XC_NONE) begin
      cmd_valid_r       <= 1'b1;
      cmd_r.op          <= i_pwdata[1:0];
      cmd_r.host        <= ext_host_r;
      cmd_r.index       <= ext_index_r;
      cmd_r.dev         <= ext_dev_r;
      cmd_r.rw          <= ext_rw_r;
      cmd_r.shared      <= i_pwdata[2];
      cmd_last_op_r     <= i_pwdata[1:0];
      cmd_last_shared_r <= i_pwdata[2];
    end
  end

  assign o_cmd_valid       = i_rst_n && cmd_valid_r;
  assign o_cmd             = cmd_r;

  assign o_ext_host        = ext_host_r;
  assign o_ext_index       = ext_index_r;
  assign o_ext_dev         = ext_dev_r;
  assign o_ext_rw          = ext_rw_r;
  assign o_query           = query_r;
  assign o_cmd_busy        = cmd_valid_r;
  assign o_cmd_result      = cmd_result_r;
  assign o_cmd_last_op     = cmd_last_op_r;
  assign o_cmd_last_shared = cmd_last_shared_r;

  // Assertions
  a_cmd_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_done |-> cmd_valid_r);
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && !i_cmd_done |=> o_cmd_valid && $stable(
      o_cmd
  ));

endmodule
