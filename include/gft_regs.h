/* Greenfield-TSN register map */

#ifndef GFT_REGS_H
#define GFT_REGS_H

#include <stdint.h>

/* Identification and build */
#define GFT_ID                     0x0000u
#define GFT_ID_VALUE               0x47465453u
#define GFT_VERSION                0x0004u
#define GFT_VERSION_MINOR_SHIFT    0
#define GFT_VERSION_MINOR_MASK     0x000000FFu
#define GFT_VERSION_MAJOR_SHIFT    8
#define GFT_VERSION_MAJOR_MASK     0x0000FF00u
#define GFT_BUILD0                 0x0008u
#define GFT_BUILD0_PORTS_SHIFT     0
#define GFT_BUILD0_PORTS_MASK      0x0000001Fu
#define GFT_BUILD0_CLASSES_SHIFT   8
#define GFT_BUILD0_CLASSES_MASK    0x00000F00u
#define GFT_BUILD0_HISTORY_SHIFT   16
#define GFT_BUILD0_HISTORY_MASK    0x007F0000u
#define GFT_BUILD1                 0x000Cu
#define GFT_BUILD1_GCL_DEPTH_SHIFT 0
#define GFT_BUILD1_GCL_DEPTH_MASK  0x000007FFu
#define GFT_BUILD1_STREAMS_SHIFT   16
#define GFT_BUILD1_STREAMS_MASK    0x01FF0000u
#define GFT_BUILD2                 0x0010u
#define GFT_BUILD2_MERGE_SHIFT     0
#define GFT_BUILD2_MERGE_MASK      0x0000FFFFu
#define GFT_BUILD2_CELLS_SHIFT     16
#define GFT_BUILD2_CELLS_MASK      0x07FF0000u
#define GFT_BUILD3                 0x0014u
#define GFT_BUILD3_FDB_SHIFT       0
#define GFT_BUILD3_FDB_MASK        0x00001FFFu
#define GFT_BUILD3_FDB_WAYS_SHIFT  16
#define GFT_BUILD3_FDB_WAYS_MASK   0x000F0000u
#define GFT_BUILD3_RULES_SHIFT     24
#define GFT_BUILD3_RULES_MASK      0x1F000000u
#define GFT_SCRATCH                0x0018u

/* Switch configuration */
#define GFT_SW_TICK                   0x0040u
#define GFT_SW_TICK_DIV_SHIFT         0
#define GFT_SW_TICK_DIV_MASK          0x0000FFFFu
#define GFT_SW_TICK_AGE_SHIFT         16
#define GFT_SW_TICK_AGE_MASK          0xFFFF0000u
#define GFT_SW_RESIDENCE              0x0044u
#define GFT_SW_RESIDENCE_MAX_SHIFT    0
#define GFT_SW_RESIDENCE_MAX_MASK     0x0000FFFFu
#define GFT_SW_CELLS                  0x0048u
#define GFT_SW_CELLS_RESERVE_SHIFT    0
#define GFT_SW_CELLS_RESERVE_MASK     0x000007FFu
#define GFT_SW_CELLS_SHARED_SHIFT     16
#define GFT_SW_CELLS_SHARED_MASK      0x07FF0000u
#define GFT_SW_QUEUE                  0x004Cu
#define GFT_SW_QUEUE_LIMIT_SHIFT      0
#define GFT_SW_QUEUE_LIMIT_MASK       0x000000FFu
#define GFT_SW_FWD                    0x0050u
#define GFT_SW_FWD_CT_MASK_SHIFT      0
#define GFT_SW_FWD_CT_MASK_MASK       0x000000FFu
#define GFT_SW_FWD_CT_DELAY_SHIFT     8
#define GFT_SW_FWD_CT_DELAY_MASK      0x0000FF00u
#define GFT_SW_FWD_LEARN_EN           (1u << 16)
#define GFT_SW_FREE_CELLS             0x0060u
#define GFT_SW_FREE_CELLS_MASK        0x000007FFu
#define GFT_SW_LEARN_DROPS            0x0064u
#define GFT_SW_SPARE_CELLS            0x0068u
#define GFT_SW_SPARE_CELLS_MASK       0x0000003Fu

/* Time base */
#define GFT_TB_INCR_FRAC          0x0080u
#define GFT_TB_INCR_NS            0x0084u
#define GFT_TB_INCR_NS_MASK       0x000000FFu
#define GFT_TB_INCR_RESET         0x0C80000000ull
#define GFT_TB_STEP_LO            0x0088u
#define GFT_TB_STEP_HI            0x008Cu
#define GFT_TB_LOAD_SEC_LO        0x0090u
#define GFT_TB_LOAD_SEC_HI        0x0094u
#define GFT_TB_LOAD_NS            0x0098u
#define GFT_TB_SLEW               0x009Cu
#define GFT_TB_CTRL               0x00A0u
#define GFT_TB_CTRL_STEP          (1u << 0)
#define GFT_TB_CTRL_LOAD          (1u << 1)
#define GFT_TB_CTRL_SLEW          (1u << 2)
#define GFT_TB_STATUS             0x00A4u
#define GFT_TB_STATUS_STEP_BUSY   (1u << 0)
#define GFT_TB_STATUS_SLEW_BUSY   (1u << 1)
#define GFT_TB_TIME_NS            0x00A8u
#define GFT_TB_TIME_SEC_LO        0x00ACu
#define GFT_TB_TIME_SEC_HI        0x00B0u
#define GFT_SEC_HI_MASK           0x0000FFFFu
#define GFT_NS_MASK               0x3FFFFFFFu

/* Interrupts */
#define GFT_IRQ_STATUS            0x00C0u
#define GFT_IRQ_ENABLE            0x00C4u
#define GFT_IRQ_TBL_DONE          (1u << 0)
#define GFT_IRQ_STEP_DONE         (1u << 1)
#define GFT_IRQ_FRER_LATENT       (1u << 2)
#define GFT_IRQ_SWAP              0x00C8u
#define GFT_IRQ_SWAP_ENABLE       0x00CCu
#define GFT_IRQ_TS                0x00D0u
#define GFT_IRQ_TS_ENABLE         0x00D4u
#define GFT_IRQ_TS_RX(p)          (1u << (p))
#define GFT_IRQ_TS_TX(p)          (1u << (16 + (p)))
#define GFT_IRQ_DROP              0x00D8u
#define GFT_IRQ_DROP_ENABLE       0x00DCu

/* Table commands */
#define GFT_TBL_CMD               0x0100u
#define GFT_TBL_CMD_OP_SHIFT      0
#define GFT_TBL_CMD_OP_MASK       0x00000007u
#define GFT_TBL_CMD_TABLE_SHIFT   4
#define GFT_TBL_CMD_TABLE_MASK    0x00000070u
#define GFT_TBL_CMD_INDEX_SHIFT   16
#define GFT_TBL_CMD_INDEX_MASK    0xFFFF0000u
#define GFT_TBL_CMD_VALUE(table, op, index) \
  ((((uint32_t)(index) & 0xFFFFu) << 16) | (((uint32_t)(table) & 0x7u) << 4) | ((uint32_t)(op) & 0x7u))
#define GFT_TBL_STATUS            0x0104u
#define GFT_TBL_STATUS_BUSY       (1u << 0)
#define GFT_TBL_STATUS_ERR        (1u << 1)
#define GFT_TBL_DATA(i)           (0x0110u + 4u * (i))
#define GFT_TBL_DATA_WORDS        6

#define GFT_TBL_FDB               0u
#define GFT_TBL_VLAN              1u
#define GFT_TBL_STREAM            2u
#define GFT_TBL_PSFP              3u
#define GFT_TBL_FRER              4u

#define GFT_OP_READ               0u
#define GFT_OP_WRITE              1u
#define GFT_OP_ADD                2u
#define GFT_OP_DELETE             3u
#define GFT_OP_FLUSH              4u

/* Table indices */
#define GFT_STREAM_SLOT(bank, bucket, way) (0x1000u * (bank) + 4u * (bucket) + (way))
#define GFT_STREAM_STASH(i)       (0x4000u + (i))
#define GFT_STREAM_RULE(r)        (0x8000u + (r))
#define GFT_FRER_COUNTER(s, c)    (0x8000u + 8u * (s) + (c))

#define GFT_FRER_CNT_PASSED       0u
#define GFT_FRER_CNT_DISCARDED    1u
#define GFT_FRER_CNT_OUT_OF_ORDER 2u
#define GFT_FRER_CNT_ROGUE        3u
#define GFT_FRER_CNT_LOST         4u
#define GFT_FRER_CNT_RESETS       5u
#define GFT_FRER_CNT_LATENT       6u

#define GFT_FRER_MODE_OFF         0u
#define GFT_FRER_MODE_PASS        1u
#define GFT_FRER_MODE_SPLIT       2u
#define GFT_FRER_MODE_RECOVER     3u

/* FRER row fields of the latent error test, bit positions in the row */
#define GFT_FRER_LATENT_EN_BIT    43u
#define GFT_FRER_LATENT_PATHS_LSB 44u
#define GFT_FRER_LATENT_DIFF_LSB  47u
#define GFT_FRER_LATENT_PERIOD_LSB 63u
#define GFT_FRER_LATENT_RESET_LSB 79u

/* FRER row bit: a number L or more ahead of the window is rogue (IEEE 802.1CB) */
#define GFT_FRER_ROGUE_AHEAD_BIT  95u

/* Stream filter row fields of the meter, bit positions in the row */
#define GFT_PSFP_CIR_LSB          17u
#define GFT_PSFP_CBS_LSB          49u
#define GFT_PSFP_EIR_LSB          73u
#define GFT_PSFP_EBS_LSB          97u
#define GFT_PSFP_METER_USED_BIT   121u

/* Gate control list entry window */
#define GFT_GCL_SEL               0x0200u
#define GFT_GCL_SEL_MASK          0x0000001Fu
#define GFT_GCL_INDEX             0x0204u
#define GFT_GCL_INDEX_MASK        0x000003FFu
#define GFT_GCL_GATES             0x0208u
#define GFT_GCL_GATES_MASK        0x0000FFFFu
#define GFT_GCL_INTERVAL          0x020Cu
#define GFT_GCL_WRITE             0x0210u
#define GFT_GCL_READ              0x0214u
#define GFT_GCL_OP_SET            0u
#define GFT_GCL_OP_SET_AND_HOLD   1u
#define GFT_GCL_OP_SET_AND_RELEASE 2u

/* Gate engine e, e = N for the stream gate engine */
#define GFT_GATE_BASE(e)          (0x0400u + 0x40u * (e))
#define GFT_GCL_LEN               0x00u
#define GFT_GCL_LEN_MASK          0x000007FFu
#define GFT_GCL_BASE_SEC_LO       0x04u
#define GFT_GCL_BASE_SEC_HI       0x08u
#define GFT_GCL_BASE_NS           0x0Cu
#define GFT_GCL_CYCLE             0x10u
#define GFT_GCL_EXT               0x14u
#define GFT_GCL_COMMIT            0x18u
#define GFT_GCL_COMMIT_GO         (1u << 0)
#define GFT_GCL_STATUS            0x1Cu
#define GFT_GCL_STATUS_PENDING    (1u << 0)
#define GFT_GCL_STATUS_SWAPPED    (1u << 1)
#define GFT_GCL_STATUS_ACTIVE     (1u << 2)
#define GFT_GCL_SWAP_SEC_LO       0x20u
#define GFT_GCL_SWAP_SEC_HI       0x24u
#define GFT_GCL_SWAP_NS           0x28u
#define GFT_GCL_GATE_STATE        0x2Cu
#define GFT_GCL_GATE_STATE_MASK   0x0000FFFFu
#define GFT_GCL_GATE_STATE_HOLD   (1u << 16)

/* Port p, p = N for the CPU port */
#define GFT_PORT_BASE(p)          (0x1000u + 0x200u * (p))
#define GFT_PORT_CTRL             0x000u
#define GFT_PORT_CTRL_ENABLE      (1u << 0)
#define GFT_PORT_CTRL_SOFT_RESET  (1u << 1)
#define GFT_PORT_CTRL_INGRESS_FILTER (1u << 2)
#define GFT_PORT_STATUS           0x004u
#define GFT_PORT_STATUS_IN_RESET  (1u << 0)
#define GFT_PORT_STATUS_MERGE     (1u << 1)
#define GFT_PORT_VLAN             0x008u
#define GFT_PORT_VLAN_PVID_SHIFT  0
#define GFT_PORT_VLAN_PVID_MASK   0x00000FFFu
#define GFT_PORT_VLAN_PCP_SHIFT   12
#define GFT_PORT_VLAN_PCP_MASK    0x00007000u
#define GFT_PORT_PCP_MAP          0x00Cu
#define GFT_PORT_PCP_MAP_SHIFT(pcp) (3 * (pcp))
#define GFT_PORT_PCP_MAP_FIELD    0x7u
#define GFT_PORT_LATENCY          0x010u
#define GFT_PORT_LATENCY_RX_SHIFT 0
#define GFT_PORT_LATENCY_RX_MASK  0x0000FFFFu
#define GFT_PORT_LATENCY_TX_SHIFT 16
#define GFT_PORT_LATENCY_TX_MASK  0xFFFF0000u
#define GFT_PORT_PREEMPT          0x014u
#define GFT_PORT_PREEMPT_EXPRESS_SHIFT 0
#define GFT_PORT_PREEMPT_EXPRESS_MASK  0x000000FFu
#define GFT_PORT_PREEMPT_EN       (1u << 8)
#define GFT_PORT_PREEMPT_FRAG_SHIFT 9
#define GFT_PORT_PREEMPT_FRAG_MASK  0x00000600u
#define GFT_PORT_CELL_LIMIT       0x018u
#define GFT_PORT_CELLS_USED       0x01Cu
#define GFT_PORT_CELLS_MASK       0x000007FFu
#define GFT_PORT_MAX_SDU(i)       (0x0E0u + 4u * (i))
#define GFT_PORT_MAX_SDU_FIELD    0x000007FFu
#define GFT_PORT_MAX_SDU_ODD_SHIFT 16

/* Timestamp FIFOs */
#define GFT_TS_RX_POP             0x020u
#define GFT_TS_RX_SEC_LO          0x024u
#define GFT_TS_RX_SEC_HI          0x028u
#define GFT_TS_RX_NS              0x02Cu
#define GFT_TS_TX_POP             0x030u
#define GFT_TS_TX_SEC_LO          0x034u
#define GFT_TS_TX_SEC_HI          0x038u
#define GFT_TS_TX_NS              0x03Cu
#define GFT_TS_POP_VALID          (1u << 31)
#define GFT_TS_POP_OVERFLOW       (1u << 30)
#define GFT_TS_POP_MSG_SHIFT      16
#define GFT_TS_POP_MSG_MASK       0x000F0000u
#define GFT_TS_POP_SEQ_SHIFT      0
#define GFT_TS_POP_SEQ_MASK       0x0000FFFFu

/* Credit-based shaper, per class */
#define GFT_CBS_SLOPE(c)          (0x040u + 4u * (c))
#define GFT_CBS_SLOPE_MAX         65536u
#define GFT_CBS_HI_CREDIT(c)      (0x060u + 4u * (c))
#define GFT_CBS_HI_CREDIT_MASK    0x0000FFFFu

/* Counters, low word first */
#define GFT_COUNTER_LO(k)         (0x100u + 8u * (k))
#define GFT_COUNTER_HI(k)         (0x104u + 8u * (k))
#define GFT_CNT_RX_FRAMES         0u
#define GFT_CNT_RX_OCTETS         1u
#define GFT_CNT_TX_FRAMES         2u
#define GFT_CNT_TX_OCTETS         3u
#define GFT_CNT_RX_FCS            9u
#define GFT_CNT_RX_RUNT           10u
#define GFT_CNT_RX_OVERSIZE       11u
#define GFT_CNT_RX_CODE           12u
#define GFT_CNT_RX_FRAGMENT       13u
#define GFT_CNT_RX_ABORT          14u
#define GFT_CNT_DROP(reason)      (16u + (reason))

/* Port statistics, low word first */
#define GFT_STAT_BASE(p)          (0x8000u + 0x200u * (p))
#define GFT_STAT_LO(k)            (8u * (k))
#define GFT_STAT_HI(k)            (8u * (k) + 4u)
#define GFT_STAT_RX_BCAST         0u
#define GFT_STAT_RX_MCAST         1u
#define GFT_STAT_RX_UNDERSIZE     2u
#define GFT_STAT_RX_FRAGMENTS     3u
#define GFT_STAT_RX_LONG          4u
#define GFT_STAT_RX_JABBER        5u
#define GFT_STAT_RX_BAND(b)       (8u + (b))
#define GFT_STAT_TX_BCAST         16u
#define GFT_STAT_TX_MCAST         17u
#define GFT_STAT_TX_BAND(b)       (24u + (b))
#define GFT_STAT_TX_CLASS(c)      (32u + (c))
#define GFT_STAT_MM_TX_FRAGMENTS  40u
#define GFT_STAT_MM_TX_HOLDS      41u
#define GFT_STAT_MM_TX_ABANDONED  42u
#define GFT_STAT_MM_RX_FRAGMENTS  44u
#define GFT_STAT_MM_RX_REASSEMBLED 45u
#define GFT_STAT_MM_RX_DELIMITER  46u
#define GFT_STAT_MM_RX_COUNT      47u
#define GFT_STAT_MM_RX_LOST_END   48u
#define GFT_STAT_MM_RX_BAD_MPACKET 49u
#define GFT_STAT_CT_SENT          56u
#define GFT_STAT_CT_STOMPED       57u
#define GFT_STAT_CT_TRUNCATED     58u
#define GFT_STAT_CT_STORED        59u

/* Drop reasons, as counted */
#define GFT_DROP_RX_ERROR         1u
#define GFT_DROP_VLAN             2u
#define GFT_DROP_NO_DEST          3u
#define GFT_DROP_STREAM_GATE      4u
#define GFT_DROP_MAX_SDU          5u
#define GFT_DROP_METER            6u
#define GFT_DROP_FRER_DUPLICATE   7u
#define GFT_DROP_FRER_ROGUE       8u
#define GFT_DROP_PORT_CELLS       9u
#define GFT_DROP_CLASS_CELLS      10u
#define GFT_DROP_QUEUE_FULL       11u
#define GFT_DROP_RESIDENCE        12u
#define GFT_DROP_TRUNCATED        13u
#define GFT_DROP_SOFT_RESET       14u
#define GFT_DROP_SHORT            15u

/* CPU port metadata */
#define GFT_INJ_DIRECTED          (1u << 31)
#define GFT_INJ_TS_REQ            (1u << 24)
#define GFT_INJ_TC_SHIFT          20
#define GFT_INJ_TC_MASK           0x00700000u
#define GFT_INJ_DEST_MASK         0x0001FFFFu
#define GFT_EXT_LEN_MASK          0x000007FFu
#define GFT_EXT_PORT_SHIFT        16
#define GFT_EXT_PORT_MASK         0x001F0000u
#define GFT_EXT_TRAP_SHIFT        24
#define GFT_EXT_TRAP_MASK         0x03000000u
#define GFT_TRAP_NONE             0u
#define GFT_TRAP_LINK_LOCAL       1u
#define GFT_TRAP_PTP              2u
#define GFT_TRAP_LEARN_MISS       3u

#endif
