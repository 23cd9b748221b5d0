/* Winterthur-TSN register map */

#ifndef WTS_REGS_H
#define WTS_REGS_H

/* Address windows and strides */
#define WTS_WIN_GLOBAL         0x00000u
#define WTS_WIN_TABLE          0x01000u
#define WTS_WIN_PTP            0x02000u
#define WTS_WIN_TX             0x03000u
#define WTS_WIN_PORT           0x04000u
#define WTS_WIN_CLASS          0x08000u
#define WTS_WIN_TAS            0x10000u
#define WTS_WIN_PSFP           0x20000u
#define WTS_WIN_FRER           0x30000u
#define WTS_WIN_STAT_PORT      0x40000u
#define WTS_WIN_STAT_FILTER    0x60000u
#define WTS_WIN_STAT_FRER      0x70000u
#define WTS_WIN_STAT_GEN       0x78000u
#define WTS_WIN_SMALL_SIZE     0x01000u
#define WTS_WIN_UNIT_SIZE      0x10000u
#define WTS_PORT_STRIDE        0x100u
#define WTS_CLASS_STRIDE       0x10u
#define WTS_TAS_PORT_STRIDE    0x1000u
#define WTS_STAT_PORT_STRIDE   0x400u
#define WTS_STAT_FILTER_STRIDE 0x40u
#define WTS_STAT_FRER_STRIDE   0x80u
#define WTS_STAT_GEN_STRIDE    0x8u

/* Global registers */
#define WTS_REG_ID                 0x000u
#define WTS_REG_VERSION            0x004u
#define WTS_REG_CAPABILITY         0x008u
#define WTS_REG_STATUS             0x00Cu
#define WTS_REG_CTRL               0x010u
#define WTS_REG_AGING_TIME         0x014u
#define WTS_REG_RTAG_ETYPE         0x018u
#define WTS_REG_SCHED_CELL_RESERVE 0x01Cu
#define WTS_REG_SCHED_DESC_RESERVE 0x020u
#define WTS_REG_PORT_RESET         0x030u
#define WTS_REG_PORT_RESET_STATUS  0x034u
#define WTS_REG_IRQ_STATUS         0x040u
#define WTS_REG_IRQ_ENABLE         0x044u
#define WTS_REG_SCRATCH            0x060u
#define WTS_REG_BUF_FREE           0x050u
#define WTS_REG_BUF_USED           0x054u
#define WTS_REG_BUF_INFLIGHT       0x058u
#define WTS_REG_LEARN_FAIL_LO      0x070u
#define WTS_REG_LEARN_FAIL_HI      0x074u

/* Identification values */
#define WTS_ID_VALUE      0x5754534Eu
#define WTS_VERSION_VALUE 0x00010000u

/* CAPABILITY fields */
#define WTS_CAP_PORTS_LSB     0u
#define WTS_CAP_FAST_BASE_LSB 8u
#define WTS_CAP_CELLS_LSB     16u

/* STATUS fields */
#define WTS_STATUS_INIT_DONE 0u
#define WTS_STATUS_FDB_INIT  1u
#define WTS_STATUS_PRS_INIT  2u
#define WTS_STATUS_PSFP_INIT 3u
#define WTS_STATUS_FRER_INIT 4u
#define WTS_STATUS_BM_INIT   5u
#define WTS_STATUS_QM_INIT   6u
#define WTS_STATUS_TAS_INIT  7u
#define WTS_STATUS_CSR_INIT  8u

/* CTRL fields */
#define WTS_CTRL_LEARN_EN 0u
#define WTS_CTRL_AGING_EN 1u

/* Interrupt bits */
#define WTS_IRQ_TABLE_DONE      0u
#define WTS_IRQ_PTP_CAPTURE0    1u
#define WTS_IRQ_PTP_CAPTURE1    2u
#define WTS_IRQ_PTP_PPS         3u
#define WTS_IRQ_TAS_CHANGE      4u
#define WTS_IRQ_TAS_ERROR       5u
#define WTS_IRQ_PSFP_BLOCKED    6u
#define WTS_IRQ_FRER_LATENT     7u
#define WTS_IRQ_TWO_STEP        8u
#define WTS_IRQ_LEARN_FAIL      9u
#define WTS_IRQ_PORT_RESET_DONE 10u
#define WTS_NUM_IRQ             11u

/* Table access registers */
#define WTS_REG_TBL_CMD    0x000u
#define WTS_REG_TBL_INDEX  0x004u
#define WTS_REG_TBL_STATUS 0x008u
#define WTS_REG_TBL_DATA0  0x010u
#define WTS_REG_TBL_DATA1  0x014u
#define WTS_REG_TBL_DATA2  0x018u
#define WTS_REG_TBL_DATA3  0x01Cu

/* Table command and status fields */
#define WTS_TBL_CMD_ID_LSB      0u
#define WTS_TBL_CMD_OP_LSB      4u
#define WTS_TBL_STATUS_BUSY     0u
#define WTS_TBL_STATUS_OVERRUN  1u
#define WTS_TBL_STATUS_CODE_LSB 4u

/* Table ids */
#define WTS_TBL_MAC        0u
#define WTS_TBL_VLAN       1u
#define WTS_TBL_SID        2u
#define WTS_TBL_FILTER     3u
#define WTS_TBL_GEN        4u
#define WTS_TBL_GATE_LIST  5u
#define WTS_TBL_SGATE_LIST 6u
#define WTS_TBL_METER      7u
#define WTS_TBL_RECOVERY   8u

/* Table operations */
#define WTS_TBL_OP_W      4u
#define WTS_TBL_OP_READ   0u
#define WTS_TBL_OP_WRITE  1u
#define WTS_TBL_OP_INSERT 2u
#define WTS_TBL_OP_DELETE 3u
#define WTS_TBL_OP_FLUSH  4u
#define WTS_TBL_OP_LOOKUP 5u

/* Table status codes */
#define WTS_TBL_OK        0u
#define WTS_TBL_NOT_FOUND 1u
#define WTS_TBL_FULL      2u
#define WTS_TBL_BAD_INDEX 3u
#define WTS_TBL_BAD_OP    4u
#define WTS_TBL_BAD_TABLE 5u
#define WTS_TBL_STATIC    6u

/* Per-port registers */
#define WTS_REG_PORT_CTRL            0x00u
#define WTS_REG_PORT_VLAN            0x04u
#define WTS_REG_PORT_MAX_LEN         0x08u
#define WTS_REG_PORT_PCP_MAP         0x0Cu
#define WTS_REG_PORT_TX_LATENCY      0x10u
#define WTS_REG_PORT_RX_LATENCY      0x14u
#define WTS_REG_PORT_SCHED_TC        0x18u
#define WTS_REG_PORT_CELL_LIMIT      0x1Cu
#define WTS_REG_PORT_DESC_LIMIT      0x20u
#define WTS_REG_PORT_PREEMPT         0x24u
#define WTS_REG_PORT_HOLD_ADVANCE    0x28u
#define WTS_REG_PORT_RELEASE_ADVANCE 0x2Cu
#define WTS_REG_PORT_STATUS          0x30u

/* PORT_CTRL fields */
#define WTS_PORT_CTRL_RX_EN          0u
#define WTS_PORT_CTRL_TX_EN          1u
#define WTS_PORT_CTRL_CUT_THROUGH    2u
#define WTS_PORT_CTRL_PREEMPT_EN     3u
#define WTS_PORT_CTRL_ONE_STEP       4u
#define WTS_PORT_CTRL_STAG           5u
#define WTS_PORT_CTRL_LEARN_EN       6u
#define WTS_PORT_CTRL_INGRESS_FILTER 7u
#define WTS_PORT_CTRL_SPEED_LSB      8u

/* PORT_VLAN fields */
#define WTS_PORT_VLAN_PVID_LSB 0u
#define WTS_PORT_VLAN_PCP_LSB  13u

/* PORT_STATUS fields */
#define WTS_PORT_STATUS_IN_RESET       0u
#define WTS_PORT_STATUS_PREEMPT_ACTIVE 1u
#define WTS_PORT_STATUS_VERIFY_LSB     2u

/* Speed codes */
#define WTS_SPEED_1G  0u
#define WTS_SPEED_2G5 1u
#define WTS_SPEED_5G  2u
#define WTS_SPEED_10G 3u

/* Verify status codes */
#define WTS_VERIFY_DISABLED  0u
#define WTS_VERIFY_ACTIVE    1u
#define WTS_VERIFY_SUCCEEDED 2u
#define WTS_VERIFY_FAILED    3u

/* Per-class registers */
#define WTS_REG_CLASS_MAX_SDU    0x0u
#define WTS_REG_CLASS_CELL_LIMIT 0x4u
#define WTS_REG_CLASS_DESC_LIMIT 0x8u
#define WTS_REG_CLASS_IDLE_SLOPE 0xCu

/* Per-port statistics */
#define WTS_STAT_RX_FRAMES       0x000u
#define WTS_STAT_RX_OCTETS       0x008u
#define WTS_STAT_RX_FCS_ERRORS   0x010u
#define WTS_STAT_RX_RUNTS        0x018u
#define WTS_STAT_RX_OVERSIZE     0x020u
#define WTS_STAT_RX_MAC_ERRORS   0x028u
#define WTS_STAT_RX_OVERFLOW     0x030u
#define WTS_STAT_TX_FRAMES       0x038u
#define WTS_STAT_TX_OCTETS       0x040u
#define WTS_STAT_TX_ERRORS       0x048u
#define WTS_STAT_TX_DISCARDS     0x050u
#define WTS_STAT_DROP_BASE       0x080u
#define WTS_STAT_QUEUE_DROP_BASE 0x200u

/* Drop reasons */
#define WTS_DROP_NONE          0u
#define WTS_DROP_RX_ERROR      1u
#define WTS_DROP_PORT_DOWN     2u
#define WTS_DROP_VLAN_INGRESS  3u
#define WTS_DROP_LINK_LOCAL    4u
#define WTS_DROP_NO_DEST       5u
#define WTS_DROP_PSFP_GATE     6u
#define WTS_DROP_PSFP_SDU      7u
#define WTS_DROP_PSFP_BLOCKED  8u
#define WTS_DROP_PSFP_METER    9u
#define WTS_DROP_FRER_DISCARD  10u
#define WTS_DROP_ADMIT_CELLS   11u
#define WTS_DROP_ADMIT_DESC    12u
#define WTS_DROP_REPL_FULL     13u
#define WTS_DROP_BUFFER_FULL   14u
#define WTS_DROP_QUEUE_MAX_SDU 15u
#define WTS_DROP_PORT_FLUSH    16u
#define WTS_DROP_PARSE         17u
#define WTS_NUM_REASONS        18u

/* Per-filter statistics */
#define WTS_STAT_FILTER_MATCHING   0x00u
#define WTS_STAT_FILTER_PASSING    0x08u
#define WTS_STAT_FILTER_GATE_DROP  0x10u
#define WTS_STAT_FILTER_SDU_DROP   0x18u
#define WTS_STAT_FILTER_METER_DROP 0x20u

/* Replication and elimination statistics */
#define WTS_FRER_GEN_FRAME    0u
#define WTS_FRER_PASSED       1u
#define WTS_FRER_DISCARDED    2u
#define WTS_FRER_OUT_OF_ORDER 3u
#define WTS_FRER_ROGUE        4u
#define WTS_FRER_LOST         5u
#define WTS_FRER_TAGLESS      6u
#define WTS_FRER_RESET        7u
#define WTS_FRER_LATENT_ERROR 8u

/* Statistics sizes */
#define WTS_STAT_FILTERS      1024u
#define WTS_STAT_FRER_INDICES 256u
#define WTS_STAT_FRER_KINDS   9u

/* Reset values */
#define WTS_RTAG_ETYPE_DEFAULT 0xF1C1u
#define WTS_PCP_MAP_DEFAULT    0xFAC688u
#define WTS_AGING_TIME_DEFAULT 300000u
#define WTS_PVID_DEFAULT       1u

/* Register addresses */
#define WTS_PORT_REG(port, reg) (WTS_WIN_PORT + (port) * WTS_PORT_STRIDE + (reg))
#define WTS_CLASS_REG(port, tc, reg) \
  (WTS_WIN_CLASS + (port) * WTS_PORT_STRIDE + (tc) * WTS_CLASS_STRIDE + (reg))
#define WTS_TBL_REG(reg) (WTS_WIN_TABLE + (reg))
#define WTS_STAT_PORT(port, counter) (WTS_WIN_STAT_PORT + (port) * WTS_STAT_PORT_STRIDE + (counter))
#define WTS_STAT_DROP(port, reason) WTS_STAT_PORT((port), WTS_STAT_DROP_BASE + (reason) * 8u)
#define WTS_STAT_QUEUE_DROP(port, tc) WTS_STAT_PORT((port), WTS_STAT_QUEUE_DROP_BASE + (tc) * 8u)
#define WTS_STAT_FILTER(filter, counter) \
  (WTS_WIN_STAT_FILTER + (filter) * WTS_STAT_FILTER_STRIDE + (counter))
#define WTS_STAT_FRER(index, kind) (WTS_WIN_STAT_FRER + (index) * WTS_STAT_FRER_STRIDE + (kind) * 8u)
#define WTS_STAT_GEN(handle)       (WTS_WIN_STAT_GEN + (handle) * WTS_STAT_GEN_STRIDE)
#define WTS_TBL_CMD_VALUE(id, op) (((op) << WTS_TBL_CMD_OP_LSB) | ((id) << WTS_TBL_CMD_ID_LSB))

#endif
