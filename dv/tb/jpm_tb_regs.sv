// Register offsets and fields

package jpm_tb_regs_pkg;

  // Identification and status
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [31:0] ID_VALUE = 32'h4A50_4D43;
  localparam bit [11:0] REG_VERSION = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [31:0] STATUS_INIT_DONE = 32'h0000_0001;

  // Extent commands
  localparam bit [11:0] REG_EXT_HOST = 12'h010;
  localparam bit [11:0] REG_EXT_INDEX = 12'h014;
  localparam bit [11:0] REG_EXT_DEV = 12'h018;
  localparam bit [11:0] REG_EXT_RW = 12'h01C;
  localparam bit [11:0] REG_EXT_CMD = 12'h020;
  localparam bit [11:0] REG_EXT_STATUS = 12'h024;
  localparam bit [31:0] EXT_STATUS_BUSY = 32'h0000_0001;
  localparam int EXT_STATUS_RESULT_SHIFT = 1;
  localparam int EXT_RESULT_OK = 0;
  localparam int EXT_RESULT_REFUSED = 1;
  localparam bit [11:0] REG_EXT_QUERY = 12'h028;
  localparam bit [11:0] REG_EXT_STATE = 12'h02C;
  localparam int EXT_STATE_HOST_SHIFT = 4;
  localparam int EXT_STATE_INDEX_SHIFT = 8;
  localparam int EXT_STATE_RW_SHIFT = 20;

  // Settings
  localparam bit [11:0] REG_ARB_WEIGHT = 12'h040;
  localparam bit [11:0] REG_TRK_TIMEOUT = 12'h044;
  localparam bit [11:0] REG_STARVE_LIMIT = 12'h048;
  localparam bit [11:0] REG_REPLAY_TIMEOUT = 12'h050;
  localparam bit [11:0] REG_SCRUB_CTRL = 12'h080;
  localparam bit [11:0] REG_SCRUB_INTERVAL = 12'h084;
  localparam bit [11:0] REG_SCRUB_PATROLS = 12'h088;
  localparam bit [11:0] REG_SCRUB_WRITEBACKS = 12'h08C;
  localparam bit [11:0] REG_SCRUB_DROPS = 12'h090;

  // Host ports
  localparam int PORT_STATE_ACTIVE = 6;
  localparam int PORT_STATE_FAILED = 8;

  function automatic bit [11:0] reg_port_status(int port);
    return 12'h100 + 12'(port) * 12'h040;
  endfunction

  function automatic bit [11:0] reg_port_crc_errors(int port, int which);
    return 12'h110 + 12'(port) * 12'h040 + 12'(which) * 12'h004;
  endfunction

  function automatic bit [11:0] reg_port_replays(int port);
    return 12'h120 + 12'(port) * 12'h040;
  endfunction

  function automatic bit [11:0] reg_port_retrains(int port);
    return 12'h124 + 12'(port) * 12'h040;
  endfunction

  // Error-record queues, hosts 0 to 3 then global
  localparam int ERRQ_GLOBAL = 4;
  localparam int ERRQ_OVERFLOW_BIT = 8;
  localparam int ERRQ_DROPS_SHIFT = 16;
  localparam int REC1_TAG_SHIFT = 8;
  localparam int REC1_CODE_SHIFT = 16;
  localparam int REC1_VALID_BIT = 31;

  function automatic bit [11:0] reg_errq_status(int queue);
    return 12'h200 + 12'(queue) * 12'h020;
  endfunction

  function automatic bit [11:0] reg_errq_rec0(int queue);
    return 12'h208 + 12'(queue) * 12'h020;
  endfunction

  function automatic bit [11:0] reg_errq_rec1(int queue);
    return 12'h20C + 12'(queue) * 12'h020;
  endfunction

  // Record codes
  localparam int ER_RANGE = 1;
  localparam int ER_UNMAPPED = 2;
  localparam int ER_READONLY = 3;
  localparam int ER_OWNER = 4;
  localparam int ER_AXI = 7;
  localparam int ER_CORRECTED = 8;
  localparam int ER_POISON = 9;
  localparam int ER_SCRUB_DROP = 14;

endpackage
