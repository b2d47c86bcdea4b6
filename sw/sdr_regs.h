/* =============================================================================
 * sdr_regs.h : Schedar-TSN host register map
 * ============================================================================= */

#ifndef SDR_REGS_H
#define SDR_REGS_H

/* =============================================================================
 * Global registers
 * ============================================================================= */

#define SDR_ID                        0x00000u
#define SDR_BUILD                     0x00004u
#define SDR_STATUS                    0x00008u
#define SDR_COMMIT_CTRL               0x00010u
#define SDR_COMMIT_STATUS             0x00014u
#define SDR_CONFIG_VERSION            0x00018u
#define SDR_CONFIG_LEAD               0x0001Cu
#define SDR_IRQ_STATUS                0x00020u
#define SDR_IRQ_MASK                  0x00024u
#define SDR_ERR_STATUS                0x00028u
#define SDR_MAX_FRAME_LEN             0x00030u
#define SDR_RTAG_ETYPE                0x00034u
#define SDR_AGING_PERIOD              0x00038u
#define SDR_POOL_LIMIT                0x0003Cu
#define SDR_PCP_CLASS                 0x00040u
#define SDR_FREE_CELLS                0x00044u
#define SDR_TIME_INCR_FRAC            0x00050u
#define SDR_TIME_INCR_NS              0x00054u
#define SDR_TIME_NS                   0x00058u
#define SDR_TIME_SEC_LO               0x0005Cu
#define SDR_TIME_SEC_HI               0x00060u
#define SDR_SCHED_LO                  0x00064u
#define SDR_SCHED_HI                  0x00068u
#define SDR_ADJ_NS                    0x00070u
#define SDR_ADJ_SEC_LO                0x00074u
#define SDR_ADJ_SEC_HI                0x00078u
#define SDR_TIME_CMD                  0x0007Cu
#define SDR_MONO_LO                   0x00080u
#define SDR_MONO_HI                   0x00084u
#define SDR_COMMIT_TIME_LO            0x00088u
#define SDR_COMMIT_TIME_HI            0x0008Cu
#define SDR_LATENT_STATUS(k)          (0x00100u + 4u * (k))
#define SDR_LATENT_STATUS_WORDS       8u

/* reset values */
#define SDR_ID_VALUE                  0x53445254u
#define SDR_BUILD_ZONE                0x005815AAu
#define SDR_BUILD_BACKBONE            0x00280944u
#define SDR_CONFIG_LEAD_ZONE          40000u
#define SDR_CONFIG_LEAD_BACKBONE      10000u
#define SDR_MAX_FRAME_LEN_RESET       1522u
#define SDR_RTAG_ETYPE_RESET          0xF1C1u
#define SDR_AGING_PERIOD_RESET        0x01AC688Cu
#define SDR_POOL_LIMIT_RESET          8192u
#define SDR_PCP_CLASS_RESET           0x00FAC688u
#define SDR_FREE_CELLS_IDLE_ZONE      8171u
#define SDR_FREE_CELLS_IDLE_BACKBONE  8183u
#define SDR_TIME_INCR_FRAC_RESET      0xBD37A6F5u
#define SDR_TIME_INCR_NS_RESET        1u

/* BUILD */
#define SDR_BUILD_MAC_PORTS_SHIFT     0
#define SDR_BUILD_MAC_PORTS_MASK      0x0000000Fu
#define SDR_BUILD_CPU_PORT_SHIFT      4
#define SDR_BUILD_CPU_PORT_MASK       0x000000F0u
#define SDR_BUILD_CONTEXTS_SHIFT      8
#define SDR_BUILD_CONTEXTS_MASK       0x0000FF00u
#define SDR_BUILD_QUEUES_SHIFT        16
#define SDR_BUILD_QUEUES_MASK         0x00FF0000u

/* STATUS */
#define SDR_STATUS_READY              (1u << 0)
#define SDR_STATUS_COMMIT_BUSY        (1u << 1)
#define SDR_STATUS_PORT_REALIGN       (1u << 2)
#define SDR_STATUS_STREAM_REALIGN     (1u << 3)

/* COMMIT_CTRL, COMMIT_STATUS */
#define SDR_COMMIT_CTRL_REQUEST       (1u << 0)
#define SDR_COMMIT_STATUS_DONE        (1u << 0)
#define SDR_COMMIT_STATUS_ABORTED     (1u << 1)
#define SDR_COMMIT_STATUS_BUSY        (1u << 2)

/* IRQ_STATUS, IRQ_MASK */
#define SDR_IRQ_COMMIT_DONE           (1u << 0)
#define SDR_IRQ_COMMIT_ABORTED        (1u << 1)
#define SDR_IRQ_HOST_ERROR            (1u << 2)
#define SDR_IRQ_LEARN_FAIL            (1u << 3)
#define SDR_IRQ_LATENT_ERROR          (1u << 4)
#define SDR_IRQ_TS_READY              (1u << 5)
#define SDR_IRQ_TS_OVERFLOW           (1u << 6)
#define SDR_IRQ_GATE_CHANGE           (1u << 7)
#define SDR_IRQ_STREAM_BLOCKED        (1u << 8)

/* ERR_STATUS */
#define SDR_ERR_UNMAPPED              (1u << 0)
#define SDR_ERR_STAGE_FULL            (1u << 1)
#define SDR_ERR_BANK_LATCHED          (1u << 2)
#define SDR_ERR_NOT_READY             (1u << 3)
#define SDR_ERR_BAD_WRITE             (1u << 4)
#define SDR_ERR_BAD_VALUE             (1u << 5)
#define SDR_ERR_COMMIT_BUSY           (1u << 6)

/* single-field registers */
#define SDR_MAX_FRAME_LEN_MASK        0x00000FFFu
#define SDR_MAX_FRAME_LEN_LIMIT       2048u
#define SDR_RTAG_ETYPE_MASK           0x0000FFFFu
#define SDR_POOL_LIMIT_MASK           0x00003FFFu
#define SDR_FREE_CELLS_MASK           0x00003FFFu
#define SDR_PCP_CLASS_SHIFT(pcp)      (3 * (pcp))
#define SDR_PCP_CLASS_MASK(pcp)       (0x7u << (3 * (pcp)))
#define SDR_TIME_INCR_NS_MASK         0x000000FFu
#define SDR_TIME_NS_MASK              0x3FFFFFFFu
#define SDR_TIME_SEC_HI_MASK          0x0000FFFFu
#define SDR_ADJ_SEC_HI_MASK           0x0000FFFFu

/* TIME_CMD */
#define SDR_TIME_CMD_STEP             (1u << 0)
#define SDR_TIME_CMD_SET              (1u << 1)

/* =============================================================================
 * Port registers
 * ============================================================================= */

#define SDR_PORT_BASE(p)              (0x01000u + 0x40u * (p))
#define SDR_PORT_CTRL(p)              (SDR_PORT_BASE(p) + 0x00u)
#define SDR_PORT_LATENCY(p)           (SDR_PORT_BASE(p) + 0x04u)
#define SDR_PORT_INGRESS_LIMIT(p)     (SDR_PORT_BASE(p) + 0x08u)
#define SDR_PORT_EGRESS_LIMIT(p)      (SDR_PORT_BASE(p) + 0x0Cu)
#define SDR_PORT_CLASS_LIMIT(p, c)    (SDR_PORT_BASE(p) + 0x10u + 4u * (c))
#define SDR_PORT_PREEMPT_MAP(p)       (SDR_PORT_BASE(p) + 0x30u)
#define SDR_PORT_PREEMPT_MAP_OPER(p)  (SDR_PORT_BASE(p) + 0x34u)
#define SDR_PORT_PS_PER_BYTE(p)       (SDR_PORT_BASE(p) + 0x38u)

/* reset values */
#define SDR_PORT_CTRL_RESET           0x00010001u
#define SDR_PORT_LIMIT_RESET          8192u
#define SDR_PS_PER_BYTE_1G            8000u
#define SDR_PS_PER_BYTE_10G           800u

/* PORT_CTRL */
#define SDR_PORT_CTRL_PVID_SHIFT      0
#define SDR_PORT_CTRL_PVID_MASK       0x00000FFFu
#define SDR_PORT_CTRL_PCP_SHIFT       12
#define SDR_PORT_CTRL_PCP_MASK        0x00007000u
#define SDR_PORT_CTRL_LEARN_EN        (1u << 16)
#define SDR_PORT_CTRL_VLAN_STRIP      (1u << 17)

/* PORT_LATENCY */
#define SDR_PORT_RX_LATENCY_SHIFT     0
#define SDR_PORT_RX_LATENCY_MASK      0x0000FFFFu
#define SDR_PORT_TX_LATENCY_SHIFT     16
#define SDR_PORT_TX_LATENCY_MASK      0xFFFF0000u

#define SDR_PORT_LIMIT_MASK           0x00003FFFu
#define SDR_PORT_PREEMPT_MAP_MASK     0x000000FFu
#define SDR_PORT_PS_PER_BYTE_MASK     0x0000FFFFu

/* =============================================================================
 * Credit-based shapers
 * ============================================================================= */

#define SDR_CBS_CTRL(p, c)            (0x01800u + 0x40u * (p) + 8u * (c))
#define SDR_CBS_IDLE_SLOPE(p, c)      (0x01804u + 0x40u * (p) + 8u * (c))

#define SDR_CBS_CTRL_ENABLE           (1u << 0)
#define SDR_CBS_IDLE_SLOPE_MASK       0x00FFFFFFu

/* =============================================================================
 * Egress timestamp FIFOs
 * ============================================================================= */

#define SDR_TS_STATUS(p)              (0x01C00u + 0x10u * (p))
#define SDR_TS_POP(p)                 (0x01C04u + 0x10u * (p))
#define SDR_TS_NS(p)                  (0x01C08u + 0x10u * (p))
#define SDR_TS_SEC(p)                 (0x01C0Cu + 0x10u * (p))

#define SDR_TS_DEPTH                  16u
#define SDR_TS_STATUS_LEVEL_SHIFT     0
#define SDR_TS_STATUS_LEVEL_MASK      0x0000001Fu
#define SDR_TS_STATUS_OVERFLOW        (1u << 8)
#define SDR_TS_POP_VALID              (1u << 31)
#define SDR_TS_POP_COOKIE_MASK        0x0000FFFFu
#define SDR_TS_NS_MASK                0x3FFFFFFFu

/* =============================================================================
 * Counters, 64-bit: read LO first, it latches HI
 * ============================================================================= */

#define SDR_CNT_PORT(p, id)           (0x10000u + 0x100u * (p) + 8u * (id))
#define SDR_CNT_FRER(r, id)           (0x14000u + 0x40u * (r) + 8u * (id))
#define SDR_CNT_FILTER(f, id)         (0x18000u + 0x40u * (f) + 8u * (id))
#define SDR_CNT_LO                    0x0u
#define SDR_CNT_HI                    0x4u
#define SDR_CNT_TRAIL_CYCLES          256u

/* port counter ids */
#define SDR_CNT_RX_FRAMES             0u
#define SDR_CNT_RX_BYTES              1u
#define SDR_CNT_TX_FRAMES             2u
#define SDR_CNT_TX_BYTES              3u
#define SDR_CNT_LEARN_FAIL            4u
#define SDR_CNT_DROP(code)            (8u + (code))

/* drop codes */
#define SDR_DROP_MAC_ERR              1u
#define SDR_DROP_RUNT                 2u
#define SDR_DROP_OVERSIZE             3u
#define SDR_DROP_NO_CELL              4u
#define SDR_DROP_CUT                  5u
#define SDR_DROP_MAX_SDU              6u
#define SDR_DROP_BLOCKED              7u
#define SDR_DROP_GATE_CLOSED          8u
#define SDR_DROP_GATE_REALIGN         9u
#define SDR_DROP_METER                10u
#define SDR_DROP_FRER_DUP             11u
#define SDR_DROP_FRER_ROGUE           12u
#define SDR_DROP_NO_DEST              13u
#define SDR_DROP_POOL                 14u
#define SDR_DROP_PORT_LIMIT           15u
#define SDR_DROP_CLASS_LIMIT          16u
#define SDR_DROP_NO_QENTRY            17u
#define SDR_DROP_NO_WINDOW            18u

/* recovery function counter ids */
#define SDR_CNT_FRER_PASSED           0u
#define SDR_CNT_FRER_DISCARDED        1u
#define SDR_CNT_FRER_ROGUE            2u
#define SDR_CNT_FRER_LOST             3u
#define SDR_CNT_FRER_OUT_OF_ORDER     4u
#define SDR_CNT_FRER_TAGLESS          5u
#define SDR_CNT_FRER_RESETS           6u
#define SDR_CNT_FRER_LATENT_ERRORS    7u

/* stream filter counter ids */
#define SDR_CNT_FILTER_MATCHING       0u
#define SDR_CNT_FILTER_PASSING        1u
#define SDR_CNT_FILTER_SDU_DROPS      2u
#define SDR_CNT_FILTER_GATE_DROPS     3u
#define SDR_CNT_FILTER_METER_DROPS    4u
#define SDR_CNT_FILTER_YELLOW         5u

/* =============================================================================
 * Tables: 16-byte entries, words 1 to 3 to the holding register, then word 0
 * ============================================================================= */

#define SDR_TBL_WORD(base, i, w)      ((base) + 16u * (i) + 4u * (w))

#define SDR_FDB_BASE                  0x20000u
#define SDR_STREAM_ID_BASE            0x40000u
#define SDR_STREAM_FILTER_BASE        0x48000u
#define SDR_METER_BASE                0x4C000u
#define SDR_FRER_MAP_BASE             0x50000u
#define SDR_SEQGEN_BASE               0x52000u
#define SDR_RECOVERY_BASE             0x54000u

#define SDR_FDB_ENTRIES               8192u
#define SDR_FDB_WAYS                  4u
#define SDR_STREAM_ID_ENTRIES         1056u
#define SDR_STREAM_ID_CAM_FIRST       1024u
#define SDR_STREAM_ID_WAYS            4u
#define SDR_STREAM_FILTERS            512u
#define SDR_METERS                    512u
#define SDR_FRER_MAP_ENTRIES          512u
#define SDR_SEQGENS                   256u
#define SDR_RECOVERY_FUNCTIONS        256u

/* staging FIFO depth per unit, data entries */
#define SDR_STAGE_DEPTH               64u

/* FDB entry, 128-bit view: bit positions in the entry */
#define SDR_FDB_MASK_LSB              0
#define SDR_FDB_MASK_BITS             11
#define SDR_FDB_MAC_LSB               11
#define SDR_FDB_MAC_BITS              48
#define SDR_FDB_VID_LSB               59
#define SDR_FDB_VID_BITS              12
#define SDR_FDB_AGE_LSB               71
#define SDR_FDB_AGE_BITS              2
#define SDR_FDB_STATIC_BIT            73
#define SDR_FDB_VALID_BIT             74

/* stream identification entry */
#define SDR_SID_W1_MAC_HI_MASK        0x0000FFFFu
#define SDR_SID_W1_VID_SHIFT          16
#define SDR_SID_W1_VID_MASK           0x0FFF0000u
#define SDR_SID_W1_SOURCE             (1u << 28)
#define SDR_SID_W1_VALID              (1u << 31)
#define SDR_SID_W2_HANDLE_MASK        0x000001FFu

/* stream filter entry */
#define SDR_FLT_W0_MAX_SDU_MASK       0x00000FFFu
#define SDR_FLT_W0_BLOCK_OVERSIZE     (1u << 12)
#define SDR_FLT_W0_GATE_EN            (1u << 16)
#define SDR_FLT_W0_GATE_SHIFT         24
#define SDR_FLT_W0_GATE_MASK          0xFF000000u
#define SDR_FLT_W1_METER_MASK         0x000001FFu
#define SDR_FLT_W1_METER_EN           (1u << 12)
#define SDR_FLT_W1_VALID              (1u << 31)
#define SDR_FLT_W3_BLOCKED            (1u << 0)

/* meter entry */
#define SDR_MTR_RATE_MASK             0x00FFFFFFu
#define SDR_MTR_W0_COUPLING           (1u << 24)
#define SDR_MTR_W0_DROP_YELLOW        (1u << 25)
#define SDR_MTR_W0_MARK_RED_EN        (1u << 26)
#define SDR_MTR_W0_VALID              (1u << 31)
#define SDR_MTR_BURST_MASK            0x00FFFFFFu
#define SDR_MTR_W3_MARK_RED           (1u << 31)

/* FRER map entry */
#define SDR_FMAP_W0_GEN_EN            (1u << 0)
#define SDR_FMAP_W0_GEN_SHIFT         8
#define SDR_FMAP_W0_GEN_MASK          0x0000FF00u
#define SDR_FMAP_W0_POP               (1u << 16)
#define SDR_FMAP_W1_IND_EN            (1u << 0)
#define SDR_FMAP_W1_IND_SHIFT         8
#define SDR_FMAP_W1_IND_MASK          0x0000FF00u
#define SDR_FMAP_W1_RCVY_EN           (1u << 16)
#define SDR_FMAP_W1_RCVY_SHIFT        24
#define SDR_FMAP_W1_RCVY_MASK         0xFF000000u
#define SDR_FMAP_W2_SPLIT_MASK        0x000007FFu
#define SDR_FMAP_W2_SPLIT_EN          (1u << 31)

/* sequence generator entry */
#define SDR_SEQGEN_W0_NEXT_SEQ_MASK   0x0000FFFFu

/* recovery function entry */
#define SDR_RCVY_W0_VALID             (1u << 0)
#define SDR_RCVY_W0_MATCH             (1u << 1)
#define SDR_RCVY_W0_LATENT_EN         (1u << 2)
#define SDR_RCVY_W0_HISTORY_SHIFT     8
#define SDR_RCVY_W0_HISTORY_MASK      0x00003F00u
#define SDR_RCVY_W0_PATHS_SHIFT       16
#define SDR_RCVY_W0_PATHS_MASK        0x000F0000u
#define SDR_RCVY_W1_TIMEOUT_MASK      0x00FFFFFFu
#define SDR_RCVY_W2_LATENT_DIFF_MASK  0x0000FFFFu
#define SDR_RCVY_W2_PERIOD_SHIFT      16
#define SDR_RCVY_W2_PERIOD_MASK       0xFFFF0000u
#define SDR_RCVY_W3_RECOV_SEQ_MASK    0x0000FFFFu
#define SDR_RCVY_W3_TAKE_ANY          (1u << 16)
#define SDR_RCVY_HISTORY_MIN          1u
#define SDR_RCVY_HISTORY_MAX          32u

/* =============================================================================
 * Stream gates
 * ============================================================================= */

#define SDR_SGATE_BASE(g)             (0x60000u + 0x80u * (g))
#define SDR_SGATE_ADMIN_CTRL(g)       (SDR_SGATE_BASE(g) + 0x00u)
#define SDR_SGATE_ADMIN_LIST_LEN(g)   (SDR_SGATE_BASE(g) + 0x04u)
#define SDR_SGATE_ADMIN_CYCLE(g)      (SDR_SGATE_BASE(g) + 0x08u)
#define SDR_SGATE_ADMIN_CYCLE_EXT(g)  (SDR_SGATE_BASE(g) + 0x0Cu)
#define SDR_SGATE_ADMIN_BASE_NS(g)    (SDR_SGATE_BASE(g) + 0x10u)
#define SDR_SGATE_ADMIN_BASE_SL(g)    (SDR_SGATE_BASE(g) + 0x14u)
#define SDR_SGATE_ADMIN_BASE_SH(g)    (SDR_SGATE_BASE(g) + 0x18u)
#define SDR_SGATE_OPER_CTRL(g)        (SDR_SGATE_BASE(g) + 0x20u)
#define SDR_SGATE_OPER_LIST_LEN(g)    (SDR_SGATE_BASE(g) + 0x24u)
#define SDR_SGATE_OPER_CYCLE(g)       (SDR_SGATE_BASE(g) + 0x28u)
#define SDR_SGATE_OPER_CYCLE_EXT(g)   (SDR_SGATE_BASE(g) + 0x2Cu)
#define SDR_SGATE_OPER_BASE_NS(g)     (SDR_SGATE_BASE(g) + 0x30u)
#define SDR_SGATE_OPER_BASE_SL(g)     (SDR_SGATE_BASE(g) + 0x34u)
#define SDR_SGATE_OPER_BASE_SH(g)     (SDR_SGATE_BASE(g) + 0x38u)
#define SDR_SGATE_STATUS(g)           (SDR_SGATE_BASE(g) + 0x40u)
#define SDR_SGATE_CHANGE_LO(g)        (SDR_SGATE_BASE(g) + 0x44u)
#define SDR_SGATE_CHANGE_HI(g)        (SDR_SGATE_BASE(g) + 0x48u)
#define SDR_SGATE_CMD(g)              (SDR_SGATE_BASE(g) + 0x4Cu)
#define SDR_SGATE_ADMIN_ENTRY(g, i)   (0xC0000u + 0x200u * (g) + 8u * (i))
#define SDR_SGATE_OPER_ENTRY(g, i)    (0xE0000u + 0x200u * (g) + 8u * (i))

#define SDR_SGATES                    256u
#define SDR_SGATE_LIST_MAX            64u
#define SDR_SGATE_INTERVAL_MIN        10000u
#define SDR_SGATE_CYCLE_MIN           10000u
#define SDR_SGATE_CTRL_RESET          0x00000002u

/* stream gate CTRL and list entry word 0 */
#define SDR_SGATE_CTRL_ENABLE         (1u << 0)
#define SDR_SGATE_CTRL_OPEN           (1u << 1)
#define SDR_SGATE_ENTRY_OPEN          (1u << 0)
#define SDR_SGATE_IPV_VALID           (1u << 4)
#define SDR_SGATE_IPV_SHIFT           5
#define SDR_SGATE_IPV_MASK            0x000000E0u

/* stream gate STATUS */
#define SDR_SGATE_STATUS_PENDING      (1u << 0)
#define SDR_SGATE_STATUS_STALE        (1u << 1)
#define SDR_SGATE_STATUS_WRITTEN      (1u << 2)
#define SDR_SGATE_STATUS_OPEN         (1u << 8)
#define SDR_SGATE_STATUS_IPV_VALID    (1u << 12)
#define SDR_SGATE_STATUS_IPV_SHIFT    13
#define SDR_SGATE_STATUS_IPV_MASK     0x0000E000u
#define SDR_SGATE_STATUS_ENTRY_SHIFT  24
#define SDR_SGATE_STATUS_ENTRY_MASK   0x3F000000u

#define SDR_GATE_CMD_CANCEL           (1u << 0)

/* =============================================================================
 * Port gates
 * ============================================================================= */

#define SDR_PGATE_BASE(p)             (0x80000u + 0x4000u * (p))
#define SDR_PGATE_ADMIN_CTRL(p)       (SDR_PGATE_BASE(p) + 0x000u)
#define SDR_PGATE_ADMIN_LIST_LEN(p)   (SDR_PGATE_BASE(p) + 0x004u)
#define SDR_PGATE_ADMIN_CYCLE(p)      (SDR_PGATE_BASE(p) + 0x008u)
#define SDR_PGATE_ADMIN_CYCLE_EXT(p)  (SDR_PGATE_BASE(p) + 0x00Cu)
#define SDR_PGATE_ADMIN_BASE_NS(p)    (SDR_PGATE_BASE(p) + 0x010u)
#define SDR_PGATE_ADMIN_BASE_SL(p)    (SDR_PGATE_BASE(p) + 0x014u)
#define SDR_PGATE_ADMIN_BASE_SH(p)    (SDR_PGATE_BASE(p) + 0x018u)
#define SDR_PGATE_ADMIN_HOLD_ADV(p)   (SDR_PGATE_BASE(p) + 0x01Cu)
#define SDR_PGATE_ADMIN_REL_ADV(p)    (SDR_PGATE_BASE(p) + 0x020u)
#define SDR_PGATE_OPER_CTRL(p)        (SDR_PGATE_BASE(p) + 0x040u)
#define SDR_PGATE_OPER_LIST_LEN(p)    (SDR_PGATE_BASE(p) + 0x044u)
#define SDR_PGATE_OPER_CYCLE(p)       (SDR_PGATE_BASE(p) + 0x048u)
#define SDR_PGATE_OPER_CYCLE_EXT(p)   (SDR_PGATE_BASE(p) + 0x04Cu)
#define SDR_PGATE_OPER_BASE_NS(p)     (SDR_PGATE_BASE(p) + 0x050u)
#define SDR_PGATE_OPER_BASE_SL(p)     (SDR_PGATE_BASE(p) + 0x054u)
#define SDR_PGATE_OPER_BASE_SH(p)     (SDR_PGATE_BASE(p) + 0x058u)
#define SDR_PGATE_OPER_HOLD_ADV(p)    (SDR_PGATE_BASE(p) + 0x05Cu)
#define SDR_PGATE_OPER_REL_ADV(p)     (SDR_PGATE_BASE(p) + 0x060u)
#define SDR_PGATE_STATUS(p)           (SDR_PGATE_BASE(p) + 0x080u)
#define SDR_PGATE_CHANGE_LO(p)        (SDR_PGATE_BASE(p) + 0x084u)
#define SDR_PGATE_CHANGE_HI(p)        (SDR_PGATE_BASE(p) + 0x088u)
#define SDR_PGATE_CMD(p)              (SDR_PGATE_BASE(p) + 0x08Cu)
#define SDR_PGATE_ADMIN_ENTRY(p, i)   (SDR_PGATE_BASE(p) + 0x1000u + 8u * (i))
#define SDR_PGATE_OPER_ENTRY(p, i)    (SDR_PGATE_BASE(p) + 0x2000u + 8u * (i))

#define SDR_PGATE_LIST_MAX            256u
#define SDR_PGATE_INTERVAL_MIN        32u
#define SDR_PGATE_CYCLE_MIN           1000u
#define SDR_PGATE_ADVANCE_MAX         5000u
#define SDR_PGATE_CTRL_RESET          0x0000FF00u

/* port gate CTRL and list entry word 0 */
#define SDR_PGATE_CTRL_ENABLE         (1u << 0)
#define SDR_PGATE_CTRL_GATES_SHIFT    8
#define SDR_PGATE_CTRL_GATES_MASK     0x0000FF00u
#define SDR_PGATE_ENTRY_GATES_MASK    0x000000FFu
#define SDR_PGATE_ENTRY_OP_SHIFT      8
#define SDR_PGATE_ENTRY_OP_MASK       0x00000300u
#define SDR_PGATE_OP_SET              0u
#define SDR_PGATE_OP_SET_HOLD         1u
#define SDR_PGATE_OP_SET_RELEASE      2u

/* port gate STATUS */
#define SDR_PGATE_STATUS_PENDING      (1u << 0)
#define SDR_PGATE_STATUS_REALIGNING   (1u << 1)
#define SDR_PGATE_STATUS_WRITTEN      (1u << 2)
#define SDR_PGATE_STATUS_HOLD         (1u << 3)
#define SDR_PGATE_STATUS_GATES_SHIFT  8
#define SDR_PGATE_STATUS_GATES_MASK   0x0000FF00u
#define SDR_PGATE_STATUS_ENTRY_SHIFT  24
#define SDR_PGATE_STATUS_ENTRY_MASK   0xFF000000u

#endif
