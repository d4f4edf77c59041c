// Register map

package jpm_csr_pkg;

  import jpm_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h4A50_4D43;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;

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
  localparam logic [11:0] A_EXT_MEMBER0 = 12'h030;
  localparam logic [11:0] A_EXT_MEMBER1 = 12'h034;
  localparam logic [11:0] A_EXT_MEMBER2 = 12'h038;
  localparam logic [11:0] A_EXT_MEMBER3 = 12'h03C;
  localparam logic [11:0] A_ARB_WEIGHT = 12'h040;
  localparam logic [11:0] A_TRK_TIMEOUT = 12'h044;
  localparam logic [11:0] A_STARVE_LIMIT = 12'h048;
  localparam logic [11:0] A_SNOOP_TIMEOUT = 12'h04C;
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
  localparam logic [11:0] A_SRAM_SEC_FILTER = 12'h0B4;
  localparam logic [11:0] A_COH_STATUS = 12'h0C0;
  localparam logic [11:0] A_COH_EVICTIONS = 12'h0C4;
  localparam logic [11:0] A_COH_POISONS = 12'h0C8;

  // Port blocks at 0x100 + 0x40 p, queue blocks at 0x200 + 0x20 q, coherence blocks at
  // 0x300 + 0x10 h
  localparam logic [3:0] PORT_PAGE = 4'h1;
  localparam logic [3:0] ERRQ_PAGE = 4'h2;
  localparam logic [3:0] COH_PAGE = 4'h3;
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
  localparam logic [3:0] C_HOST_STATUS = 4'h0;
  localparam logic [3:0] C_SNOOPS = 4'h4;
  localparam logic [3:0] C_SNOOP_DATA = 4'h8;
  localparam logic [3:0] C_STALE_WBS = 4'hC;

  // Counters and queues
  localparam int PORT_COUNTERS = 7;
  localparam int SRAM_COUNTERS = 6;
  localparam int SEC_SUM_W = 4;
  localparam int SRAM_DEC = 0;
  localparam int SRAM_MEM = 1;
  localparam int SRAM_PORT = 2;
  localparam int SRAM_INGRESS = 3;
  localparam int SRAM_RSP = 4;
  localparam int SRAM_FILTER = 5;
  localparam int COH_COUNTERS = 3;
  localparam int COH_SNOOPS = 0;
  localparam int COH_SNOOP_DATA = 1;
  localparam int COH_STALE_WBS = 2;
  localparam int QUEUES = NUM_HOSTS + 1;
  localparam int QUEUE_DEPTH = 16;
  localparam int GLOB_SOURCES = NUM_AXI + 1 + NUM_AXI + 1;  // managers, scrub, slices, trackers
  localparam int QCNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [QCNT_W-1:0] qcnt_t;

endpackage
