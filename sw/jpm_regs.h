/* Jinan-PMC register map */

#ifndef JPM_REGS_H
#define JPM_REGS_H

/* Identification and status */
#define JPM_ID                      0x000u
#define JPM_ID_VALUE                0x4A504D43u
#define JPM_VERSION                 0x004u
#define JPM_VERSION_VALUE           0x00010001u
#define JPM_VERSION_MINOR_MASK      0x0000FFFFu
#define JPM_VERSION_MINOR_SHIFT     0
#define JPM_VERSION_MAJOR_MASK      0xFFFF0000u
#define JPM_VERSION_MAJOR_SHIFT     16

#define JPM_STATUS                  0x008u
#define JPM_STATUS_INIT_DONE_MASK   0x00000001u
#define JPM_STATUS_INIT_DONE_SHIFT  0
#define JPM_STATUS_IRQ_HOST_MASK    0x000000F0u
#define JPM_STATUS_IRQ_HOST_SHIFT   4
#define JPM_STATUS_IRQ_GLOBAL_MASK  0x00000100u
#define JPM_STATUS_IRQ_GLOBAL_SHIFT 8

/* Extent command arguments */
#define JPM_EXT_HOST                0x010u
#define JPM_EXT_HOST_MASK           0x00000003u
#define JPM_EXT_HOST_SHIFT          0
#define JPM_EXT_INDEX               0x014u
#define JPM_EXT_INDEX_MASK          0x000007FFu
#define JPM_EXT_INDEX_SHIFT         0
#define JPM_EXT_DEV                 0x018u
#define JPM_EXT_DEV_MASK            0x000007FFu
#define JPM_EXT_DEV_SHIFT           0
#define JPM_EXT_RW                  0x01Cu
#define JPM_EXT_RW_MASK             0x00000001u
#define JPM_EXT_RW_SHIFT            0

/* Extent command and its result */
#define JPM_EXT_CMD                 0x020u
#define JPM_EXT_CMD_OP_MASK         0x00000003u
#define JPM_EXT_CMD_OP_SHIFT        0
#define JPM_EXT_OP_ZERO             1u
#define JPM_EXT_OP_MAP              2u
#define JPM_EXT_OP_UNMAP            3u

#define JPM_EXT_STATUS              0x024u
#define JPM_EXT_STATUS_BUSY_MASK    0x00000001u
#define JPM_EXT_STATUS_BUSY_SHIFT   0
#define JPM_EXT_STATUS_RESULT_MASK  0x00000006u
#define JPM_EXT_STATUS_RESULT_SHIFT 1
#define JPM_EXT_STATUS_OP_MASK      0x00000030u
#define JPM_EXT_STATUS_OP_SHIFT     4
#define JPM_EXT_RESULT_OK           0u
#define JPM_EXT_RESULT_REFUSED      1u
#define JPM_EXT_RESULT_BUSY         2u

/* Extent state query */
#define JPM_EXT_QUERY               0x028u
#define JPM_EXT_QUERY_DEV_MASK      0x000007FFu
#define JPM_EXT_QUERY_DEV_SHIFT     0
#define JPM_EXT_STATE               0x02Cu
#define JPM_EXT_STATE_STATE_MASK    0x00000007u
#define JPM_EXT_STATE_STATE_SHIFT   0
#define JPM_EXT_STATE_HOST_MASK     0x00000030u
#define JPM_EXT_STATE_HOST_SHIFT    4
#define JPM_EXT_STATE_INDEX_MASK    0x0007FF00u
#define JPM_EXT_STATE_INDEX_SHIFT   8
#define JPM_EXT_STATE_RW_MASK       0x00100000u
#define JPM_EXT_STATE_RW_SHIFT      20
#define JPM_XS_DIRTY                0u
#define JPM_XS_ZEROING              1u
#define JPM_XS_CLEAN                2u
#define JPM_XS_OWNED                3u
#define JPM_XS_DRAINING             4u

/* Memory side and tracker settings */
#define JPM_ARB_WEIGHT              0x040u
#define JPM_ARB_WEIGHT_RESET        0x00044444u
#define JPM_ARB_WEIGHT_FIELD_MASK   0x0000000Fu
#define JPM_ARB_WEIGHT_SHIFT(s)     (4 * (s)) /* sources 0 to 3 are hosts, 4 is scrub */
#define JPM_TRK_TIMEOUT             0x044u
#define JPM_TRK_TIMEOUT_MASK        0x0000FFFFu
#define JPM_TRK_TIMEOUT_RESET       64u
#define JPM_STARVE_LIMIT            0x048u
#define JPM_STARVE_LIMIT_MASK       0x0000FFFFu
#define JPM_STARVE_LIMIT_RESET      64u

/* Link settings */
#define JPM_REPLAY_TIMEOUT          0x050u
#define JPM_REPLAY_TIMEOUT_MASK     0x0000FFFFu
#define JPM_REPLAY_TIMEOUT_RESET    512u
#define JPM_BUCKET_LEAK             0x054u
#define JPM_BUCKET_LEAK_MASK        0x0000FFFFu
#define JPM_BUCKET_LEAK_RESET       256u
#define JPM_BUCKET_THRESH           0x058u
#define JPM_BUCKET_THRESH_MASK      0x000000FFu
#define JPM_BUCKET_THRESH_RESET     8u
#define JPM_RETRAIN_LEAK            0x05Cu
#define JPM_RETRAIN_LEAK_MASK       0x00FFFFFFu
#define JPM_RETRAIN_LEAK_RESET      1048576u
#define JPM_RETRAIN_THRESH          0x060u
#define JPM_RETRAIN_THRESH_MASK     0x000000FFu
#define JPM_RETRAIN_THRESH_RESET    4u
#define JPM_TRAIN_TIMEOUT           0x064u
#define JPM_TRAIN_TIMEOUT_MASK      0x0000FFFFu
#define JPM_TRAIN_TIMEOUT_RESET     16384u
#define JPM_TRAIN_TIMEOUT_MIN       4096u
#define JPM_SILENCE_TIMEOUT         0x068u
#define JPM_SILENCE_TIMEOUT_MASK    0x0000FFFFu
#define JPM_SILENCE_TIMEOUT_RESET   1024u

/* Scrub engine */
#define JPM_SCRUB_CTRL              0x080u
#define JPM_SCRUB_CTRL_ENABLE_MASK  0x00000001u
#define JPM_SCRUB_CTRL_ENABLE_SHIFT 0
#define JPM_SCRUB_INTERVAL          0x084u
#define JPM_SCRUB_INTERVAL_MASK     0x0000FFFFu
#define JPM_SCRUB_INTERVAL_RESET    1024u
#define JPM_SCRUB_PATROLS           0x088u
#define JPM_SCRUB_WRITEBACKS        0x08Cu
#define JPM_SCRUB_DROPS             0x090u

/* Internal memory single-bit errors */
#define JPM_SRAM_SEC_DEC            0x0A0u
#define JPM_SRAM_SEC_MEM            0x0A4u
#define JPM_SRAM_SEC_PORT           0x0A8u
#define JPM_SRAM_SEC_INGRESS        0x0ACu
#define JPM_SRAM_SEC_RSP            0x0B0u

/* Host ports, one block of 0x40 each */
#define JPM_PORT_BASE(p)            (0x100u + 0x40u * (p))
#define JPM_PORT_STATUS(p)          (JPM_PORT_BASE(p) + 0x00u)
#define JPM_PORT_STATUS_STATE_MASK       0x0000000Fu
#define JPM_PORT_STATUS_STATE_SHIFT      0
#define JPM_PORT_STATUS_REASON_MASK      0x000000F0u
#define JPM_PORT_STATUS_REASON_SHIFT     4
#define JPM_PORT_STATUS_X4_MASK          0x00000100u
#define JPM_PORT_STATUS_X4_SHIFT         8
#define JPM_PORT_STATUS_X4_UPPER_MASK    0x00000200u
#define JPM_PORT_STATUS_X4_UPPER_SHIFT   9
#define JPM_PORT_STATUS_SKIP_VALID_MASK  0x00000400u
#define JPM_PORT_STATUS_SKIP_VALID_SHIFT 10
#define JPM_PORT_STATUS_SKIP_LANE_MASK   0x0000F000u
#define JPM_PORT_STATUS_SKIP_LANE_SHIFT  12
#define JPM_PORT_STATUS_BAD_LANES_MASK   0x01FF0000u
#define JPM_PORT_STATUS_BAD_LANES_SHIFT  16
#define JPM_PORT_STATUS_SESSION_MASK     0x02000000u
#define JPM_PORT_STATUS_SESSION_SHIFT    25

#define JPM_LS_RESET                0u
#define JPM_LS_TRAIN                1u
#define JPM_LS_MAP                  2u
#define JPM_LS_CONFIG               3u
#define JPM_LS_READY                4u
#define JPM_LS_GO                   5u
#define JPM_LS_ACTIVE               6u
#define JPM_LS_RETRAIN              7u
#define JPM_LS_FAILED               8u
#define JPM_LS_DISABLED             9u

#define JPM_FS_NONE                 0u
#define JPM_FS_LANES                1u
#define JPM_FS_RETRAINS             2u
#define JPM_FS_TRAIN_TIMEOUT        3u
#define JPM_FS_MALFORMED            4u
#define JPM_FS_CREDIT               5u
#define JPM_FS_LIVE_TAG             6u
#define JPM_FS_STARVED              7u
#define JPM_FS_REPLAY_ECC           8u
#define JPM_FS_SEQUENCE             9u
#define JPM_FS_SESSION              10u
#define JPM_FS_INGRESS_ECC          11u

#define JPM_PORT_CTRL(p)            (JPM_PORT_BASE(p) + 0x04u)
#define JPM_PORT_CTRL_ENABLE_MASK   0x00000001u
#define JPM_PORT_CTRL_ENABLE_SHIFT  0
#define JPM_PORT_CTRL_RESTART_MASK  0x00000002u
#define JPM_PORT_CTRL_RESTART_SHIFT 1

#define JPM_PORT_RESTART(p)                   (JPM_PORT_BASE(p) + 0x08u)
#define JPM_PORT_RESTART_RESULT_MASK          0x00000003u
#define JPM_PORT_RESTART_RESULT_SHIFT         0
#define JPM_PORT_RESTART_NOT_FAILED_MASK      0x00000010u
#define JPM_PORT_RESTART_NOT_FAILED_SHIFT     4
#define JPM_PORT_RESTART_HOST_BUSY_MASK       0x00000020u
#define JPM_PORT_RESTART_HOST_BUSY_SHIFT      5
#define JPM_PORT_RESTART_RRB_HELD_MASK        0x00000040u
#define JPM_PORT_RESTART_RRB_HELD_SHIFT       6
#define JPM_RESTART_NONE            0u
#define JPM_RESTART_ACCEPTED        1u
#define JPM_RESTART_REFUSED         2u

#define JPM_PORT_TRAIN_ATTEMPTS(p)  (JPM_PORT_BASE(p) + 0x0Cu)

#define JPM_PORT_CRC1_ERRORS(p)     (JPM_PORT_BASE(p) + 0x10u)
#define JPM_PORT_CRC2_ERRORS(p)     (JPM_PORT_BASE(p) + 0x14u)
#define JPM_PORT_IDLE_CRC_ERRORS(p) (JPM_PORT_BASE(p) + 0x18u)
#define JPM_PORT_NAKS_SENT(p)       (JPM_PORT_BASE(p) + 0x1Cu)
#define JPM_PORT_REPLAYS(p)         (JPM_PORT_BASE(p) + 0x20u)
#define JPM_PORT_RETRAINS(p)        (JPM_PORT_BASE(p) + 0x24u)
#define JPM_PORT_FAIL_STOPS(p)      (JPM_PORT_BASE(p) + 0x28u)
#define JPM_PORT_PRBS_ERRORS(p, k)  (JPM_PORT_BASE(p) + 0x2Cu + 0x4u * (k))
#define JPM_PORT_PRBS_ERRORS_LOW_MASK   0x0000FFFFu
#define JPM_PORT_PRBS_ERRORS_LOW_SHIFT  0
#define JPM_PORT_PRBS_ERRORS_HIGH_MASK  0xFFFF0000u
#define JPM_PORT_PRBS_ERRORS_HIGH_SHIFT 16

/* Error-record queues: hosts 0 to 3, then the global queue */
#define JPM_ERRQ_BASE(q)            (0x200u + 0x20u * (q))
#define JPM_ERRQ_GLOBAL             4u
#define JPM_ERRQ_DEPTH              16u
#define JPM_ERRQ_STATUS(q)          (JPM_ERRQ_BASE(q) + 0x00u)
#define JPM_ERRQ_STATUS_COUNT_MASK      0x0000001Fu
#define JPM_ERRQ_STATUS_COUNT_SHIFT     0
#define JPM_ERRQ_STATUS_OVERFLOW_MASK   0x00000100u
#define JPM_ERRQ_STATUS_OVERFLOW_SHIFT  8
#define JPM_ERRQ_STATUS_DROPS_MASK      0xFFFF0000u
#define JPM_ERRQ_STATUS_DROPS_SHIFT     16
#define JPM_ERRQ_CTRL(q)            (JPM_ERRQ_BASE(q) + 0x04u)
#define JPM_ERRQ_CTRL_IRQ_EN_MASK   0x00000001u
#define JPM_ERRQ_CTRL_IRQ_EN_SHIFT  0
#define JPM_ERRQ_REC0(q)            (JPM_ERRQ_BASE(q) + 0x08u)
#define JPM_ERRQ_REC1(q)            (JPM_ERRQ_BASE(q) + 0x0Cu)
#define JPM_ERRQ_REC1_ADDR_HI_MASK  0x000000FFu
#define JPM_ERRQ_REC1_ADDR_HI_SHIFT 0
#define JPM_ERRQ_REC1_TAG_MASK      0x0000FF00u
#define JPM_ERRQ_REC1_TAG_SHIFT     8
#define JPM_ERRQ_REC1_CODE_MASK     0x001F0000u
#define JPM_ERRQ_REC1_CODE_SHIFT    16
#define JPM_ERRQ_REC1_VALID_MASK    0x80000000u
#define JPM_ERRQ_REC1_VALID_SHIFT   31

#define JPM_ER_NONE                 0u
#define JPM_ER_RANGE                1u
#define JPM_ER_UNMAPPED             2u
#define JPM_ER_READONLY             3u
#define JPM_ER_OWNER                4u
#define JPM_ER_TABLE_ECC            5u
#define JPM_ER_TIMEOUT              6u
#define JPM_ER_AXI                  7u
#define JPM_ER_CORRECTED            8u
#define JPM_ER_POISON               9u
#define JPM_ER_WDB_ECC              10u
#define JPM_ER_FAIL_STOP            11u
#define JPM_ER_LANE                 12u
#define JPM_ER_RETRAIN              13u
#define JPM_ER_SCRUB_DROP           14u
#define JPM_ER_SRAM_SEC             15u
#define JPM_ER_RSP_ECC              16u
#define JPM_ER_RRB_ECC              17u

/* Address fields of codes 15, 16 and 17 */
#define JPM_ER_SEC_HOST_TABLE       0x001u
#define JPM_ER_SEC_HOST_REPLAY      0x002u
#define JPM_ER_SEC_HOST_WDB         0x004u
#define JPM_ER_SEC_HOST_INGRESS     0x008u
#define JPM_ER_SEC_GLOB_RRB(p)      (0x001u << (p))
#define JPM_ER_SEC_GLOB_RD_TABLE(p) (0x010u << (p))
#define JPM_ER_SEC_GLOB_WR_TABLE(p) (0x100u << (p))
#define JPM_ER_SLOT_MASK            0x0000007Fu
#define JPM_ER_SLOT_SHIFT           0
#define JPM_ER_WRITE_TABLE_MASK     0x00000080u
#define JPM_ER_WRITE_TABLE_SHIFT    7
#define JPM_ER_AXI_PORT_MASK        0x00000300u
#define JPM_ER_AXI_PORT_SHIFT       8

/* Causes in the address of a retrain record */
#define JPM_RETRAIN_CAUSE_BUCKET    1u
#define JPM_RETRAIN_CAUSE_CRC1      2u
#define JPM_RETRAIN_CAUSE_TIMEOUT   3u
#define JPM_RETRAIN_CAUSE_SILENCE   4u

/* Shared extents: fields of existing registers */
#define JPM_EXT_CMD_SHARED_MASK         0x00000004u
#define JPM_EXT_CMD_SHARED_SHIFT        2
#define JPM_EXT_STATUS_SHARED_MASK      0x00000040u
#define JPM_EXT_STATUS_SHARED_SHIFT     6
#define JPM_EXT_STATE_MEMBERS_MASK      0x0F000000u
#define JPM_EXT_STATE_MEMBERS_SHIFT     24
#define JPM_EXT_STATE_LEAVING_MASK      0xF0000000u
#define JPM_EXT_STATE_LEAVING_SHIFT     28
#define JPM_XS_SHARED                   5u
#define JPM_PORT_RESTART_COH_BUSY_MASK  0x00000080u
#define JPM_PORT_RESTART_COH_BUSY_SHIFT 7
#define JPM_FS_SNOOP_ID                 12u
#define JPM_FS_SNOOP_DATA               13u
#define JPM_FS_SNOOP_TIMEOUT            14u
#define JPM_VERSION_MINOR_SHARED        1u /* first minor version with shared extents */

/* Shared extents: members of the queried extent */
#define JPM_EXT_MEMBER(h)               (0x030u + 0x4u * (h))
#define JPM_EXT_MEMBER_MEMBER_MASK      0x00000001u
#define JPM_EXT_MEMBER_MEMBER_SHIFT     0
#define JPM_EXT_MEMBER_LEAVING_MASK     0x00000002u
#define JPM_EXT_MEMBER_LEAVING_SHIFT    1
#define JPM_EXT_MEMBER_RW_MASK          0x00000004u
#define JPM_EXT_MEMBER_RW_SHIFT         2
#define JPM_EXT_MEMBER_INDEX_MASK       0x0007FF00u
#define JPM_EXT_MEMBER_INDEX_SHIFT      8

/* Shared extents: settings, status and counters */
#define JPM_SNOOP_TIMEOUT               0x04Cu
#define JPM_SNOOP_TIMEOUT_MASK          0x0000FFFFu
#define JPM_SNOOP_TIMEOUT_RESET         16u
#define JPM_SRAM_SEC_FILTER             0x0B4u
#define JPM_COH_STATUS                  0x0C0u
#define JPM_COH_STATUS_SHARED_ENTRIES_MASK  0x0000007Fu
#define JPM_COH_STATUS_SHARED_ENTRIES_SHIFT 0
#define JPM_COH_STATUS_LOST_MASK        0x00000100u
#define JPM_COH_STATUS_LOST_SHIFT       8
#define JPM_COH_STATUS_CLEARING_MASK    0x00000200u
#define JPM_COH_STATUS_CLEARING_SHIFT   9
#define JPM_COH_EVICTIONS               0x0C4u
#define JPM_COH_POISONS                 0x0C8u

/* Shared extents: one block of 0x10 per host */
#define JPM_COH_HOST_BASE(h)            (0x300u + 0x10u * (h))
#define JPM_COH_HOST_STATUS(h)          (JPM_COH_HOST_BASE(h) + 0x0u)
#define JPM_COH_HOST_STATUS_SNOOPS_MASK       0x0000003Fu
#define JPM_COH_HOST_STATUS_SNOOPS_SHIFT      0
#define JPM_COH_HOST_STATUS_SNOOP_LIMIT_MASK  0x0000FF00u
#define JPM_COH_HOST_STATUS_SNOOP_LIMIT_SHIFT 8
#define JPM_COH_HOST_STATUS_SWEEP_MASK        0x00010000u
#define JPM_COH_HOST_STATUS_SWEEP_SHIFT       16
#define JPM_COH_HOST_STATUS_SNOOP_DATA_MASK   0x00020000u
#define JPM_COH_HOST_STATUS_SNOOP_DATA_SHIFT  17
#define JPM_COH_SNOOPS(h)               (JPM_COH_HOST_BASE(h) + 0x4u)
#define JPM_COH_SNOOP_DATA(h)           (JPM_COH_HOST_BASE(h) + 0x8u)
#define JPM_COH_STALE_WBS(h)            (JPM_COH_HOST_BASE(h) + 0xCu)

/* Shared extents: record codes and their address fields */
#define JPM_ER_LEAVING              18u
#define JPM_ER_COH_POISON           19u
#define JPM_ER_FILTER_ECC           20u
#define JPM_ER_SEC_GLOB_FILTER(p)   (0x1000u << (p))
#define JPM_ER_SET_MASK             0x000001FFu
#define JPM_ER_SET_SHIFT            0
#define JPM_ER_SLICE_MASK           0x00000C00u
#define JPM_ER_SLICE_SHIFT          10

#endif
