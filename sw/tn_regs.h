#ifndef TN_REGS_H
#define TN_REGS_H

/* global */
#define TN_ID                         0x0000u
#define TN_PARAMS                     0x0004u
#define TN_STATUS                     0x0008u
#define TN_CTRL                       0x000Cu
#define TN_IRQ_STATUS                 0x0010u
#define TN_IRQ_MASK                   0x0014u
#define TN_FLUSH                      0x0018u
#define TN_FLUSH_DONE                 0x001Cu
#define TN_SHARED_SIZE                0x0020u
#define TN_DESC_RESERVE               0x0024u
#define TN_PEND_RESERVE               0x0028u
#define TN_PEND_USED                  0x002Cu
#define TN_FREE_COUNT                 0x0030u
#define TN_SHARED_USED                0x0034u
#define TN_HEADROOM_USED              0x0038u
#define TN_DESC_USED                  0x003Cu
#define TN_PEND_WATERMARK             0x0080u
#define TN_GRP_INDEX                  0x0084u
#define TN_GRP_PORTS                  0x0088u
#define TN_GRP_CMD                    0x008Cu
#define TN_GRP_RD_DATA                0x0090u
#define TN_WD_PRESCALE                0x0094u
#define TN_WD_STORM_COUNT             0x0098u
#define TN_ERROR_STATUS               0x009Cu

#define TN_ID_RESET                   0x544E0100u
#define TN_ID_CODE_SHIFT              16u
#define TN_ID_CODE_MASK               0xFFFF0000u
#define TN_ID_MAJOR_SHIFT             8u
#define TN_ID_MAJOR_MASK              0x0000FF00u
#define TN_ID_MINOR_SHIFT             0u
#define TN_ID_MINOR_MASK              0x000000FFu

#define TN_PARAMS_PORTS_SHIFT         0u
#define TN_PARAMS_PORTS_MASK          0x0000001Fu
#define TN_PARAMS_CLASSES_SHIFT       8u
#define TN_PARAMS_CLASSES_MASK        0x00000F00u
#define TN_PARAMS_CELLS_LOG2_SHIFT    16u
#define TN_PARAMS_CELLS_LOG2_MASK     0x000F0000u
#define TN_PARAMS_GROUPS_LOG2_SHIFT   24u
#define TN_PARAMS_GROUPS_LOG2_MASK    0x0F000000u

#define TN_STATUS_INIT_DONE           0x00000001u
#define TN_CTRL_COMMIT                0x00000001u

#define TN_IRQ_INIT_DONE              0x00000001u
#define TN_IRQ_FLUSH_DONE             0x00000002u
#define TN_IRQ_HEADROOM_DROP          0x00000004u
#define TN_IRQ_PENDING_FULL           0x00000008u
#define TN_IRQ_WD_STORM               0x00000010u
#define TN_IRQ_WD_RESTORE             0x00000020u
#define TN_IRQ_COUNTER_SAT            0x00000040u
#define TN_IRQ_ERROR                  0x00000080u
#define TN_IRQ_ALL                    0x000000FFu

#define TN_ERR_ADM_COUNT              0x00000001u
#define TN_ERR_FL                     0x00000002u
#define TN_ERR_BUF_LINK               0x00000004u
#define TN_ERR_QM                     0x00000008u
#define TN_ERR_MCR                    0x00000010u
#define TN_ERR_EGR                    0x00000020u

#define TN_FLUSH_PORT(p)              (1u << (p))
#define TN_COUNT_MASK                 0x0000FFFFu
#define TN_PEND_MASK                  0x000007FFu
#define TN_COUNTER_MAX                0xFFFFFFFFu

/* multicast group table */
#define TN_GRP_CMD_WRITE              1u
#define TN_GRP_CMD_READ               2u
#define TN_GRP_RD_DATA_PORTS_MASK     0x0000FFFFu
#define TN_GRP_RD_DATA_VALID          0x80000000u

/* drop counters by reason */
#define TN_DROP_COUNT_BASE            0x0040u
#define TN_DROP_COUNT(r)              (TN_DROP_COUNT_BASE + 4u * (r))
#define TN_NUM_DROP_REASONS           16u

#define TN_DROP_NONE                  0u
#define TN_DROP_ERROR                 1u
#define TN_DROP_OVERSIZE              2u
#define TN_DROP_INGRESS               3u
#define TN_DROP_HEADROOM              4u
#define TN_DROP_QUEUE_CELLS           5u
#define TN_DROP_QUEUE_DESC            6u
#define TN_DROP_DESC_POOL             7u
#define TN_DROP_FLUSH                 8u
#define TN_DROP_PENDING_FULL          10u
#define TN_DROP_BAD_DEST              11u
#define TN_DROP_WATCHDOG              12u

/* ingress profiles, the former priority group blocks */
#define TN_PG_BASE                    0x0100u
#define TN_PG_STRIDE                  0x20u
#define TN_PG(g, offset)              (TN_PG_BASE + TN_PG_STRIDE * (g) + (offset))
#define TN_PG_LOSSLESS                0x00u
#define TN_PG_MIN                     0x04u
#define TN_PG_HEADROOM                0x08u
#define TN_PG_XOFF                    0x0Cu
#define TN_PG_XON                     0x10u
#define TN_PG_ALPHA                   0x14u
#define TN_PG_DESC_XOFF               0x18u
#define TN_PG_DESC_XON                0x1Cu
#define TN_PG_PEND_XOFF               0x200u
#define TN_PG_PEND_XON                0x204u

#define TN_PG_LOSSLESS_RESET          0u
#define TN_PG_MIN_RESET               16u
#define TN_PG_HEADROOM_RESET          0u
#define TN_PG_XOFF_RESET              0xFFFFu
#define TN_PG_XON_RESET               0xFFFFu
#define TN_PG_ALPHA_RESET             7u
#define TN_PG_DESC_XOFF_RESET         0xFFFFu
#define TN_PG_DESC_XON_RESET          0xFFFFu
#define TN_PG_PEND_XOFF_RESET         0x7FFu
#define TN_PG_PEND_XON_RESET          0x7FFu

/* egress profiles, the former queue class blocks */
#define TN_QC_BASE                    0x0200u
#define TN_QC_STRIDE                  0x20u
#define TN_QC(c, offset)              (TN_QC_BASE + TN_QC_STRIDE * (c) + (offset))
#define TN_Q_LOSSLESS                 0x00u
#define TN_Q_MIN                      0x04u
#define TN_Q_ALPHA_GREEN              0x08u
#define TN_Q_ALPHA_YELLOW             0x0Cu
#define TN_Q_ALPHA_RED                0x10u
#define TN_Q_DESC_MIN                 0x14u
#define TN_Q_DESC_ALPHA               0x18u
#define TN_Q_MARK                     0x1Cu

#define TN_Q_LOSSLESS_RESET           0u
#define TN_Q_MIN_RESET                16u
#define TN_Q_ALPHA_GREEN_RESET        7u
#define TN_Q_ALPHA_YELLOW_RESET       6u
#define TN_Q_ALPHA_RED_RESET          5u
#define TN_Q_DESC_MIN_RESET           16u
#define TN_Q_DESC_ALPHA_RESET         7u
#define TN_Q_MARK_RESET               0xFFFFu

/* alpha codes, alpha = 2^(code - 7) */
#define TN_ALPHA_MASK                 0x0000000Fu
#define TN_ALPHA_ONE                  7u
#define TN_ALPHA_MAX                  10u

/* scheduler configuration */
#define TN_SCH_BASE                   0x0400u
#define TN_SCH(p, c, offset)          (TN_SCH_BASE + 8u * (8u * (p) + (c)) + (offset))
#define TN_SCH_QUANTUM                0x00u
#define TN_SCH_GROUP                  0x04u
#define TN_SCH_QUANTUM_MASK           0x0000FFFFu
#define TN_SCH_GROUP_MASK             0x00000007u
#define TN_SCH_QUANTUM_RESET          1536u
#define TN_SCH_GROUP_RESET            0u

/* queue shapers, rates in bytes per cycle with 16 fraction bits */
#define TN_SHP_BASE                   0x3000u
#define TN_SHP(p, c, offset)          (TN_SHP_BASE + 16u * (8u * (p) + (c)) + (offset))
#define TN_SHP_MIN_RATE               0x00u
#define TN_SHP_MIN_BURST              0x04u
#define TN_SHP_MAX_RATE               0x08u
#define TN_SHP_MAX_BURST              0x0Cu
#define TN_RATE_MASK                  0x000FFFFFu
#define TN_BURST_MASK                 0x000FFFFFu
#define TN_RATE_FRAC_BITS             16u
#define TN_RATE_ONE_BYTE              0x10000u

/* port shapers */
#define TN_PORT_SHP_BASE              0x0C80u
#define TN_PORT_SHP(p, offset)        (TN_PORT_SHP_BASE + 8u * (p) + (offset))
#define TN_PORT_RATE                  0x00u
#define TN_PORT_BURST                 0x04u

/* profile selects */
#define TN_PG_PROFILE_BASE            0x0800u
#define TN_Q_PROFILE_BASE             0x0A00u
#define TN_PG_PROFILE(p, g)           (TN_PG_PROFILE_BASE + 4u * (8u * (p) + (g)))
#define TN_Q_PROFILE(p, c)            (TN_Q_PROFILE_BASE + 4u * (8u * (p) + (c)))
#define TN_PROFILE_MASK               0x00000007u
#define TN_NUM_PROFILES               8u

/* watchdog */
#define TN_WD_BASE                    0x0C00u
#define TN_WD(c, offset)              (TN_WD_BASE + 16u * (c) + (offset))
#define TN_WD_CTRL                    0x00u
#define TN_WD_TIME                    0x04u
#define TN_WD_RECOVERY                0x08u
#define TN_WD_CTRL_ENABLE             0x00000001u
#define TN_WD_CTRL_DROP               0x00000002u
#define TN_WD_TIME_MASK               0x0000FFFFu
#define TN_WD_PRESCALE_MASK           0x0000FFFFu
#define TN_WD_STATE_BASE              0x00C0u
#define TN_WD_STATE(p)                (TN_WD_STATE_BASE + 4u * (p))

/* per (port, group) and per queue arrays */
#define TN_INDEX(p, c)                (8u * (p) + (c))
#define TN_ING_CELLS_BASE             0x1000u
#define TN_ING_DESC_BASE              0x1200u
#define TN_Q_CELLS_BASE               0x2000u
#define TN_Q_DESC_BASE                0x2200u
#define TN_Q_DROP_COUNT_BASE          0x2400u
#define TN_Q_MARK_COUNT_BASE          0x2600u
#define TN_Q_WATERMARK_BASE           0x2800u
#define TN_ING_CELLS(p, g)            (TN_ING_CELLS_BASE + 4u * TN_INDEX(p, g))
#define TN_ING_DESC(p, g)             (TN_ING_DESC_BASE + 4u * TN_INDEX(p, g))
#define TN_Q_CELLS(p, c)              (TN_Q_CELLS_BASE + 4u * TN_INDEX(p, c))
#define TN_Q_DESC(p, c)               (TN_Q_DESC_BASE + 4u * TN_INDEX(p, c))
#define TN_Q_DROP_COUNT(p, c)         (TN_Q_DROP_COUNT_BASE + 4u * TN_INDEX(p, c))
#define TN_Q_MARK_COUNT(p, c)         (TN_Q_MARK_COUNT_BASE + 4u * TN_INDEX(p, c))
#define TN_Q_WATERMARK(p, c)          (TN_Q_WATERMARK_BASE + 4u * TN_INDEX(p, c))

/* reset value of SHARED_SIZE in a build */
#define TN_SHARED_SIZE_RESET(cells, ports, classes) \
  ((cells) - 16u * (ports) * (classes) - 72u * (ports))

#endif
