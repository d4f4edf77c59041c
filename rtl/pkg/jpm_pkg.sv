// Jinan-PMC shared types

package jpm_pkg;

  // Block sizes
  localparam int NUM_HOSTS = 4;
  localparam int NUM_AXI = 4;
  localparam int NUM_SRC = NUM_HOSTS + 1;  // four hosts and the scrub engine
  localparam int HOST_W = 2;
  localparam int SRC_W = 3;
  localparam int SRC_INTERNAL = NUM_HOSTS;

  // PHY and link
  localparam int NUM_LANES = 9;
  localparam int NUM_LOGICAL_LANES = 8;
  localparam int LANE_ID_W = 4;
  localparam int LANE_W = 64;
  localparam int BEAT_W = 512;
  localparam int BEATS_PER_FLIT = 4;
  localparam int FLIT_W = 2048;
  localparam int SEQ_W = 8;
  localparam int CRED_W = 8;
  localparam int REPLAY_FLITS = 64;
  localparam int REPLAY_WORDS = REPLAY_FLITS * BEATS_PER_FLIT;
  localparam int MAX_SKEW_UI = 96;

  // Training block
  localparam int TRAIN_BLOCK_WORDS = 16;
  localparam logic [63:0] TRAIN_MARKER = 64'h9E37_79B9_7F4A_7C15;
  localparam int PRBS_W = 23;
  localparam int PRBS_COUNT_W = 16;

  // Messages
  localparam int SLOTS_PER_FLIT = 6;
  localparam int LINES_PER_FLIT = 3;
  localparam int TAG_W = 8;
  localparam int HADDR_W = 40;  // host line address field
  localparam int LINE_W = 512;
  localparam int MASK_W = 64;
  localparam int ECC_W = 128;

  // Credits the chip grants each host
  localparam int RDREQ_CREDITS = 128;
  localparam int WRREQ_CREDITS = 96;
  localparam int SNOOP_CREDITS = 16;  // class C, one per snoop data slot

  // Request path
  localparam int WDB_SLOTS = WRREQ_CREDITS;
  localparam int WDB_SNOOP_SLOTS = SNOOP_CREDITS;
  localparam int WDB_WORDS = WDB_SLOTS + WDB_SNOOP_SLOTS;  // snoop data in words 96 to 111
  localparam int WDB_IDX_W = 7;
  localparam int SNOOP_SLOT_W = 4;
  localparam int INGRESS_DEPTH = RDREQ_CREDITS + WRREQ_CREDITS;
  localparam int EXT_NUM = 2048;
  localparam int EXT_IDX_W = 11;
  localparam int DLINE_W = 33;  // device line address, 512 GiB of 64-byte lines

  // Trackers
  localparam int HOST_TRK = 384;
  localparam int SCRUB_TRK = 16;
  localparam int EVICT_TRK = 8;
  localparam int SWEEP_TRK = 8;
  localparam int COH_TRK = EVICT_TRK + SWEEP_TRK;
  localparam int INT_TRK = SCRUB_TRK + COH_TRK;  // scrub, eviction, then sweep trackers
  localparam int NUM_TRK = HOST_TRK + INT_TRK;
  localparam int TRK_ID_W = 9;
  localparam int TRK_RESERVED = 12;
  localparam int TRK_HOST_MAX = 192;
  localparam int TIMEOUT_TICK = 256;  // cycles per coarse timeout tick

  // Memory side
  localparam int RRB_SLOTS = 128;
  localparam int RRB_IDX_W = 7;
  localparam int RRB_HOST_MAX = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_ID_W = 6;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_USER_W = 128;
  localparam int WDB_READ_LAT = 2;  // WDB read request to data at jpm_mem
  localparam int RRB_READ_LAT = 2;  // egress request to data at the packer
  localparam int ECC_ENC_LAT = 2;
  localparam int ECC_DEC_LAT = 3;

  // Shared extents
  localparam int SHX_ENTRIES = 64;
  localparam int SHX_IDX_W = 6;
  localparam int SNOOP_IDS = 32;  // snoop table entries per host
  localparam int SNOOP_ID_W = 5;
  localparam int FILTER_SETS_MAX = 512;
  localparam int FILTER_WAYS_MAX = 8;
  localparam int FILTER_WAY_W = 3;
  localparam int PLINE_W = DLINE_W - 2;  // port line address, device line bits 3:2 removed

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [MASK_W-1:0] mask_t;
  typedef logic [ECC_W-1:0] ecc_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [CRED_W-1:0] cred_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [HADDR_W-1:0] haddr_t;
  typedef logic [DLINE_W-1:0] dline_t;
  typedef logic [TRK_ID_W-1:0] trk_id_t;
  typedef logic [WDB_IDX_W-1:0] wdb_idx_t;
  typedef logic [RRB_IDX_W-1:0] rrb_idx_t;
  typedef logic [EXT_IDX_W-1:0] ext_idx_t;
  typedef logic [SHX_IDX_W-1:0] shx_idx_t;
  typedef logic [SNOOP_ID_W-1:0] snoop_id_t;
  typedef logic [SNOOP_SLOT_W-1:0] snoop_slot_t;
  typedef logic [NUM_HOSTS-1:0] host_mask_t;

  // Flit header, flit bits 63:0
  typedef enum logic [1:0] {
    FT_IDLE = 2'd0,
    FT_DATA = 2'd1
  } flit_type_e;

  typedef enum logic [1:0] {
    ACK_GOOD    = 2'd0,
    ACK_ERROR   = 2'd1,
    ACK_IGNORED = 2'd2
  } ack_status_e;

  typedef struct packed {
    logic [15:0] crc1;
    logic [3:0]  reserved;
    cred_t       credit_c;
    cred_t       credit_b;
    cred_t       credit_a;
    logic [1:0]  ack_status;
    seq_t        ack_seq;
    seq_t        seq;
    logic [1:0]  ftype;
  } flit_hdr_t;

  // Message header slot
  typedef enum logic [3:0] {
    OP_EMPTY   = 4'd0,
    OP_RD_REQ  = 4'd1,
    OP_WR_FULL = 4'd2,
    OP_WR_PART = 4'd3,
    OP_RD_OWN  = 4'd4,
    OP_WB      = 4'd5,
    OP_BI_RSP  = 4'd6,
    OP_BI_RSP_DATA = 4'd7,
    OP_CPL     = 4'd8,
    OP_RD_DATA = 4'd9,
    OP_BI_SNP  = 4'd10
  } msg_op_e;

  typedef enum logic [1:0] {
    RSP_OK     = 2'd0,
    RSP_ERROR  = 2'd1,
    RSP_POISON = 2'd2
  } rsp_status_e;

  typedef struct packed {
    haddr_t     addr;
    logic [9:0] reserved;
    logic [1:0] status;
    tag_t       tag;
    logic [3:0] opcode;
  } msg_hdr_t;

  // Flit bits 1983:64, header slot 0 in the low bits
  typedef struct packed {
    line_t [LINES_PER_FLIT-1:0]    data;
    msg_hdr_t [SLOTS_PER_FLIT-1:0] hdr;
  } flit_body_t;

  localparam int FLIT_BODY_W = $bits(flit_body_t);

  // Training control word, lane word 1 of every training block
  typedef enum logic [2:0] {
    TS_TRAIN  = 3'd0,
    TS_MAP    = 3'd1,
    TS_CONFIG = 3'd2,
    TS_READY  = 3'd3,
    TS_GO     = 3'd4
  } train_state_e;

  typedef struct packed {
    logic [15:0]          crc;
    logic [6:0]           credit_c;  // class C limit less one
    cred_t                credit_b;
    cred_t                credit_a;
    seq_t                 next_seq;
    logic                 resume;
    logic [NUM_LANES-1:0] rx_good;
    logic [2:0]           state;
    logic [LANE_ID_W-1:0] lane;
  } train_ctl_t;

  // Link width chosen at bring-up
  typedef struct packed {
    logic                 x4;
    logic                 x4_upper;  // x4 runs on logical lanes 4 to 7
    logic                 skip_valid;
    logic [LANE_ID_W-1:0] skip_lane;  // physical lane left out of the 9-to-8 steering
  } lane_cfg_t;

  typedef enum logic [3:0] {
    LS_RESET    = 4'd0,
    LS_TRAIN    = 4'd1,
    LS_MAP      = 4'd2,
    LS_CONFIG   = 4'd3,
    LS_READY    = 4'd4,
    LS_GO       = 4'd5,
    LS_ACTIVE   = 4'd6,
    LS_RETRAIN  = 4'd7,
    LS_FAILED   = 4'd8,
    LS_DISABLED = 4'd9
  } link_state_e;

  typedef enum logic [3:0] {
    FS_NONE          = 4'd0,
    FS_LANES         = 4'd1,
    FS_RETRAINS      = 4'd2,
    FS_TRAIN_TIMEOUT = 4'd3,
    FS_MALFORMED     = 4'd4,
    FS_CREDIT        = 4'd5,
    FS_LIVE_TAG      = 4'd6,
    FS_STARVED       = 4'd7,
    FS_REPLAY_ECC    = 4'd8,
    FS_SEQUENCE      = 4'd9,
    FS_SESSION       = 4'd10,
    FS_INGRESS_ECC   = 4'd11,
    FS_SNOOP_ID      = 4'd12,
    FS_SNOOP_DATA    = 4'd13,
    FS_SNOOP_TIMEOUT = 4'd14
  } fail_reason_e;

  // Request kinds after unpacking
  typedef enum logic [2:0] {
    REQ_RD      = 3'd0,
    REQ_WR_FULL = 3'd1,
    REQ_WR_PART = 3'd2,
    REQ_RD_OWN  = 3'd3,
    REQ_WB      = 3'd4
  } req_op_e;

  // jpm_msg RX to jpm_dec, one host
  typedef struct packed {
    req_op_e  op;
    tag_t     tag;
    haddr_t   addr;
    wdb_idx_t wdb_slot;
  } ing_req_t;

  typedef enum logic [2:0] {
    DE_NONE      = 3'd0,
    DE_RANGE     = 3'd1,
    DE_UNMAPPED  = 3'd2,
    DE_READONLY  = 3'd3,
    DE_OWNER     = 3'd4,
    DE_TABLE_ECC = 3'd5,
    DE_LEAVING   = 3'd6
  } dec_err_e;

  // jpm_dec to jpm_trk, one host. A drain marker carries the extent in dline's upper bits.
  // RD_OWN and WB reach the trackers only on a shared line, and shx names its
  // shared-extent entry.
  typedef struct packed {
    logic     drain;
    logic     shared;
    shx_idx_t shx;
    req_op_e  op;
    tag_t     tag;
    dline_t   dline;
    wdb_idx_t wdb_slot;
    dec_err_e err;
  } trk_req_t;

  // jpm_trk ready lists to jpm_mem
  typedef enum logic [1:0] {
    IK_READ   = 2'd0,  // host read, data goes to the host
    IK_WRITE  = 2'd1,  // full write from the WDB
    IK_PREAD  = 2'd2,  // read phase of a partial write or write-back
    IK_PWRITE = 2'd3   // write phase of a partial write or write-back
  } issue_kind_e;

  typedef struct packed {
    trk_id_t     trk;
    issue_kind_e kind;
    dline_t      dline;
    wdb_idx_t    wdb_slot;
    rrb_idx_t    rrb_slot;  // IK_PWRITE: where the old line waits
    logic        poison;    // IK_PWRITE: the read was uncorrectable. IK_WRITE: write poison, no data
    logic        writeback; // no host data, the mask is empty
    logic [HOST_W-1:0] wdb_host;  // IK_WRITE: write data buffer to fetch from
  } issue_t;

  // jpm_mem completions to jpm_trk
  typedef struct packed {
    trk_id_t  trk;
    rrb_idx_t rrb_slot;
    logic [1:0] status;  // rsp_status_e
    logic     corrected;
  } rd_done_t;

  typedef struct packed {
    trk_id_t trk;
    logic    error;
  } wr_done_t;

  // jpm_trk to the jpm_msg packer, one host
  typedef struct packed {
    logic       is_data;  // RD_DATA, else CPL
    tag_t       tag;
    logic [1:0] status;   // rsp_status_e
    trk_id_t    trk;
    logic       has_line; // line waits in an RRB
    logic [1:0] axi_port;
    rrb_idx_t   rrb_slot;
  } rsp_t;

  // Scrub engine requests to one memory manager
  typedef enum logic [0:0] {
    SK_PATROL = 1'b0,
    SK_ZERO   = 1'b1
  } scrub_kind_e;

  typedef struct packed {
    scrub_kind_e kind;
    dline_t      dline;
  } scrub_req_t;

  typedef enum logic [1:0] {
    EC_CLEAN     = 2'd0,
    EC_CORRECTED = 2'd1,
    EC_POISON    = 2'd2,  // uncorrectable or stored poison
    EC_AXI_ERROR = 2'd3
  } ecc_result_e;

  typedef struct packed {
    scrub_kind_e kind;
    dline_t      dline;
    logic [1:0]  result;  // ecc_result_e
  } scrub_rsp_t;

  // Owner table
  typedef enum logic [2:0] {
    XS_DIRTY    = 3'd0,
    XS_ZEROING  = 3'd1,
    XS_CLEAN    = 3'd2,
    XS_OWNED    = 3'd3,
    XS_DRAINING = 3'd4,
    XS_SHARED   = 3'd5   // index holds the shared-extent entry
  } ext_state_e;

  typedef struct packed {
    logic [2:0]      state;  // ext_state_e
    logic [HOST_W-1:0] host;
    ext_idx_t        index;
    logic            rw;
  } owner_t;

  typedef enum logic [1:0] {
    XC_NONE  = 2'd0,
    XC_ZERO  = 2'd1,
    XC_MAP   = 2'd2,
    XC_UNMAP = 2'd3
  } ext_cmd_op_e;

  typedef struct packed {
    logic [1:0]        op;  // ext_cmd_op_e
    logic [HOST_W-1:0] host;
    ext_idx_t          index;
    ext_idx_t          dev;
    logic              rw;
    logic              shared;
  } ext_cmd_t;

  typedef enum logic [1:0] {
    XR_OK      = 2'd0,
    XR_REFUSED = 2'd1,
    XR_BUSY    = 2'd2
  } ext_cmd_result_e;

  // Error records
  typedef enum logic [4:0] {
    ER_NONE         = 5'd0,
    ER_RANGE        = 5'd1,
    ER_UNMAPPED     = 5'd2,
    ER_READONLY     = 5'd3,
    ER_OWNER        = 5'd4,
    ER_TABLE_ECC    = 5'd5,
    ER_TIMEOUT      = 5'd6,
    ER_AXI          = 5'd7,
    ER_CORRECTED    = 5'd8,
    ER_POISON       = 5'd9,
    ER_WDB_ECC      = 5'd10,
    ER_FAIL_STOP    = 5'd11,
    ER_LANE         = 5'd12,
    ER_RETRAIN      = 5'd13,
    ER_SCRUB_DROP   = 5'd14,
    ER_SRAM_SEC     = 5'd15,
    ER_RSP_ECC      = 5'd16,
    ER_RRB_ECC      = 5'd17,
    ER_LEAVING      = 5'd18,
    ER_COH_POISON   = 5'd19,
    ER_FILTER_ECC   = 5'd20
  } err_code_e;

  typedef struct packed {
    logic [4:0]  code;   // err_code_e
    tag_t        tag;
    logic [39:0] addr;   // host line address, device line address or reason
  } err_rec_t;

  // Link status and events of one port, for jpm_csr
  typedef struct packed {
    logic [3:0]           state;   // link_state_e
    logic [3:0]           reason;  // fail_reason_e
    lane_cfg_t            lanes;
    logic [NUM_LANES-1:0] bad_lanes;
    logic                 session; // holds link-layer state
    logic [7:0]           snoop_limit;  // host class C limit, 0 before the first bring-up
  } link_status_t;

  typedef struct packed {
    logic crc1_error;
    logic crc2_error;
    logic idle_crc_error;
    logic nak_sent;
    logic replay;
    logic retrain;
    logic fail_stop;
    logic sram_sec;
    logic train_attempt;
  } port_events_t;

  // Configuration from jpm_csr
  typedef struct packed {
    logic [NUM_SRC-1:0][3:0] arb_weight;
    logic [15:0] trk_timeout;     // coarse ticks, 0 turns it off
    logic [15:0] starve_limit;    // coarse ticks, 0 turns it off
    logic [15:0] replay_timeout;  // cycles
    logic [15:0] bucket_leak;     // cycles per leak of the error bucket
    logic [7:0]  bucket_thresh;
    logic [23:0] retrain_leak;    // cycles per leak of the retrain bucket
    logic [7:0]  retrain_thresh;
    logic [15:0] train_timeout;   // cycles per training attempt
    logic [15:0] silence_timeout; // cycles without a flit before an active port retrains
    logic        scrub_enable;
    logic [15:0] scrub_interval;  // cycles between patrol reads
    logic [NUM_HOSTS-1:0] port_enable;
    logic [15:0] snoop_timeout;   // coarse ticks, 0 turns it off
  } cfg_t;

  // Shared-extent table entry, held in jpm_dec
  typedef struct packed {
    logic                            valid;
    ext_idx_t                        dev;
    host_mask_t                      member;
    host_mask_t                      leaving;
    host_mask_t                      rw;
    ext_idx_t [NUM_HOSTS-1:0]        index;  // each member's host extent index
  } shx_entry_t;

  // Coherence lookups, jpm_trk to one filter slice of jpm_coh
  typedef enum logic [2:0] {
    CK_RD_REQ  = 3'd0,
    CK_RD_OWN  = 3'd1,
    CK_WRITE   = 3'd2,  // WR_FULL or WR_PART
    CK_WB      = 3'd3,
    CK_EVICT1  = 3'd4,  // eviction tracker, first pass on the victim line
    CK_EVICT2  = 3'd5,  // eviction tracker, second pass installs the waiting line
    CK_SWEEP   = 3'd6,
    CK_UNGRANT = 3'd7   // cancelled requester removes its own grant
  } coh_kind_e;

  typedef struct packed {
    trk_id_t                 trk;
    coh_kind_e               kind;
    logic [HOST_W-1:0]       host;       // requester, or the swept host
    dline_t                  dline;      // the line looked up, the victim for CK_EVICT*
    shx_idx_t                shx;        // shared-extent entry of dline
    logic [FILTER_WAY_W-1:0] way;        // CK_EVICT*: the reserved way
    trk_id_t                 wait_trk;   // CK_EVICT2: the tracker that waits for the way
    logic [HOST_W-1:0]       wait_host;
    logic                    wait_own;   // the waiting tracker asked for E
    logic                    wait_cancel; // its host has fail-stopped, free the way
    dline_t                  wait_dline;
  } coh_req_t;

  typedef enum logic [2:0] {
    CR_GO     = 3'd0,  // no snoop, go on with the memory operation
    CR_SNOOP  = 3'd1,  // snoops sent, wait for every answer
    CR_STALE  = 3'd2,  // stale WB, CPL with OK and nothing written
    CR_VICTIM = 3'd3,  // victim way reserved, ask for an eviction tracker
    CR_FULL   = 3'd4,  // every way evicting, look up again after an eviction ends
    CR_ERROR  = 3'd5   // coherence lost, ERROR response
  } coh_res_e;

  typedef struct packed {
    trk_id_t                 trk;
    coh_res_e                res;
    host_mask_t              snoop;      // hosts snooped
    host_mask_t              poison;     // snooped hosts already fail-stopped while E
    dline_t                  victim;     // CR_VICTIM
    logic [FILTER_WAY_W-1:0] way;        // CR_VICTIM
  } coh_rsp_t;

  // Snoop answers, jpm_coh to jpm_trk
  typedef struct packed {
    trk_id_t           trk;
    logic              data;    // BI_RSP_DATA, the line waits in a snoop data slot
    logic [HOST_W-1:0] host;
    snoop_slot_t       slot;
    logic              poison;  // answered for a fail-stopped E holder, write poison
  } snoop_done_t;

  // BI_SNP, jpm_coh to one packer
  typedef struct packed {
    snoop_id_t id;
    haddr_t    addr;
  } snoop_t;

  // BI_RSP and BI_RSP_DATA, one unpacker to jpm_coh
  typedef struct packed {
    tag_t        id;
    logic        data;
    snoop_slot_t slot;
  } snoop_ans_t;

  // SECDED check width for a data width: Hamming bits plus overall parity
  function automatic int secded_check_w(input int data_w);
    int r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // Host line address from a haddr and the extent size
  function automatic int ext_line_w(input int extent_log2);
    return extent_log2 - 6;
  endfunction

  // Low extent bits that pick an owner within a group, at least two groups
  function automatic int ext_group_w(input int extents);
    int index_w;
    index_w = $clog2(extents);
    return index_w > 6 ? 6 : index_w - 1;
  endfunction

endpackage
