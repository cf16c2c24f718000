/* Salween-HN register map */

#ifndef SHN_REGS_H
#define SHN_REGS_H

/* Register offsets */
#define SHN_STATUS                 0x000u
#define SHN_IRQ_STATUS             0x004u
#define SHN_IRQ_ENABLE             0x008u
#define SHN_ERR_CTRL               0x00Cu
#define SHN_ERR_LOG_INFO           0x010u
#define SHN_ERR_LOG_LINE_LO        0x014u
#define SHN_ERR_LOG_LINE_HI        0x018u
#define SHN_ERR_COUNT(n)           (0x020u + 4u * (unsigned)(n))
#define SHN_POISON_COUNT           0x03Cu
#define SHN_PART_MAP0              0x040u
#define SHN_PART_MAP1              0x044u
#define SHN_QOS_CTRL               0x048u
#define SHN_TRK_MIN(p)             (0x050u + 4u * (unsigned)(p))
#define SHN_WAY_MASK(p)            (0x060u + 4u * (unsigned)(p))
#define SHN_POOL_LIMIT(p)          (0x070u + 4u * (unsigned)(p))
#define SHN_FLUSH_BASE_LO          0x080u
#define SHN_FLUSH_BASE_HI          0x084u
#define SHN_FLUSH_LIMIT_LO         0x088u
#define SHN_FLUSH_LIMIT_HI         0x08Cu
#define SHN_FLUSH_CTRL             0x090u
#define SHN_SCRUB_CTRL             0x094u
#define SHN_POISON_CLEAR           0x098u
#define SHN_STASH_CTRL             0x0A0u
#define SHN_STASH_TAKEN            0x0A4u
#define SHN_STASH_DECLINED         0x0A8u
#define SHN_STASH_DROPPED          0x0ACu
#define SHN_STASH_CANCELLED        0x0B0u
#define SHN_OCC_TRK(p)             (0x100u + 16u * (unsigned)(p))
#define SHN_OCC_SF(p)              (0x104u + 16u * (unsigned)(p))
#define SHN_OCC_POOL(p)            (0x108u + 16u * (unsigned)(p))

/* Sizes */
#define SHN_NUM_PARTS              4u
#define SHN_NUM_AGENTS             20u
#define SHN_NUM_ERR_COUNTS         7u
#define SHN_TRK_MIN_SUM_MAX        108u

/* Reset values */
#define SHN_STATUS_RESET           0x00108000u
#define SHN_IRQ_STATUS_RESET       0x00000000u
#define SHN_IRQ_ENABLE_RESET       0x0000003Au
#define SHN_ERR_LOG_INFO_RESET     0x00000000u
#define SHN_ERR_LOG_LINE_LO_RESET  0x00000000u
#define SHN_ERR_LOG_LINE_HI_RESET  0x00000000u
#define SHN_ERR_COUNT_RESET        0x00000000u
#define SHN_POISON_COUNT_RESET     0x00000000u
#define SHN_PART_MAP0_RESET        0x00000000u
#define SHN_PART_MAP1_RESET        0x00000000u
#define SHN_QOS_CTRL_RESET         0x00800011u
#define SHN_TRK_MIN_RESET          0x00000000u
#define SHN_WAY_MASK_RESET         0x0000FFFFu
#define SHN_POOL_LIMIT_RESET       0x00000400u
#define SHN_FLUSH_RANGE_RESET      0x00000000u
#define SHN_SCRUB_CTRL_RESET       0x01000000u
#define SHN_STASH_CTRL_RESET       0x00000000u
#define SHN_STASH_TAKEN_RESET      0x00000000u
#define SHN_STASH_DECLINED_RESET   0x00000000u
#define SHN_STASH_DROPPED_RESET    0x00000000u
#define SHN_STASH_CANCELLED_RESET  0x00000000u
#define SHN_OCC_RESET              0x00000000u

/* STATUS fields */
#define SHN_STATUS_INIT_DONE_SHIFT          0u
#define SHN_STATUS_INIT_DONE_MASK           0x00000001u
#define SHN_STATUS_FLUSH_BUSY_SHIFT         1u
#define SHN_STATUS_FLUSH_BUSY_MASK          0x00000002u
#define SHN_STATUS_SCRUB_BUSY_SHIFT         2u
#define SHN_STATUS_SCRUB_BUSY_MASK          0x00000004u
#define SHN_STATUS_POISON_CLEAR_BUSY_SHIFT  3u
#define SHN_STATUS_POISON_CLEAR_BUSY_MASK   0x00000008u
#define SHN_STATUS_TRK_FREE_SHIFT           8u
#define SHN_STATUS_TRK_FREE_MASK            0x0000FF00u
#define SHN_STATUS_VIC_FREE_SHIFT           16u
#define SHN_STATUS_VIC_FREE_MASK            0x001F0000u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define SHN_IRQ_SF_SBE             0x00000001u
#define SHN_IRQ_SF_DBE             0x00000002u
#define SHN_IRQ_FMP_DBE            0x00000004u
#define SHN_IRQ_DBUF_DBE           0x00000008u
#define SHN_IRQ_AXI_ERR            0x00000010u
#define SHN_IRQ_PROTOCOL           0x00000020u
#define SHN_IRQ_FLUSH_DONE         0x00000040u
#define SHN_IRQ_POISON_CLEAR_DONE  0x00000080u

/* ERR_CTRL bits */
#define SHN_ERR_CTRL_CLEAR_LOG     0x00000001u
#define SHN_ERR_CTRL_CLEAR_COUNTS  0x00000002u

/* ERR_LOG_INFO fields */
#define SHN_ERR_LOG_CODE_SHIFT     0u
#define SHN_ERR_LOG_CODE_MASK      0x0000000Fu
#define SHN_ERR_LOG_AGENT_SHIFT    4u
#define SHN_ERR_LOG_AGENT_MASK     0x000001F0u
#define SHN_ERR_LOG_WAY_SHIFT      9u
#define SHN_ERR_LOG_WAY_MASK       0x00001E00u
#define SHN_ERR_LOG_SET_SHIFT      13u
#define SHN_ERR_LOG_SET_MASK       0x00FFE000u
#define SHN_ERR_LOG_SOURCE_SHIFT   24u
#define SHN_ERR_LOG_SOURCE_MASK    0x07000000u
#define SHN_ERR_LOG_STASH_SHIFT    27u
#define SHN_ERR_LOG_STASH_MASK     0x08000000u
#define SHN_ERR_LOG_OVERFLOW_SHIFT 30u
#define SHN_ERR_LOG_OVERFLOW_MASK  0x40000000u
#define SHN_ERR_LOG_VALID_SHIFT    31u
#define SHN_ERR_LOG_VALID_MASK     0x80000000u
#define SHN_ERR_LOG_LINE_HI_MASK   0x000003FFu

/* Error codes */
#define SHN_ERR_SF_SBE             1u
#define SHN_ERR_SF_DBE_STATE       2u
#define SHN_ERR_SF_DBE_TAG         3u
#define SHN_ERR_SF_POISON          4u
#define SHN_ERR_FMP_DBE            5u
#define SHN_ERR_DBUF_DBE           6u
#define SHN_ERR_AXI_READ           7u
#define SHN_ERR_AXI_WRITE          8u
#define SHN_ERR_AXI_UNEXPECTED     9u
#define SHN_ERR_PROT_CREDIT        10u
#define SHN_ERR_PROT_REQUEST       11u
#define SHN_ERR_PROT_NO_GRANT      12u
#define SHN_ERR_PROT_RSP           13u
#define SHN_ERR_PROT_DATA          14u
#define SHN_ERR_DBUF_SBE           15u

/* Error sources in ERR_LOG_INFO.SOURCE */
#define SHN_ERR_SRC_INGRESS        0u
#define SHN_ERR_SRC_TRACKER        1u
#define SHN_ERR_SRC_RETRY          2u
#define SHN_ERR_SRC_FILTER         3u
#define SHN_ERR_SRC_POOL           4u
#define SHN_ERR_SRC_SNOOP          5u
#define SHN_ERR_SRC_DATA_BUFFER    6u
#define SHN_ERR_SRC_MEMORY         7u

/* Error count classes */
#define SHN_ERR_COUNT_SF_SBE       0u
#define SHN_ERR_COUNT_SF_DBE       1u
#define SHN_ERR_COUNT_FMP_DBE      2u
#define SHN_ERR_COUNT_DBUF_SBE     3u
#define SHN_ERR_COUNT_DBUF_DBE     4u
#define SHN_ERR_COUNT_AXI          5u
#define SHN_ERR_COUNT_PROTOCOL     6u

/* POISON_COUNT field */
#define SHN_POISON_COUNT_MASK      0x0000FFFFu

/* PART_MAP fields, agent 0 to 15 in PART_MAP0, 16 to 19 in PART_MAP1 */
#define SHN_PART_MAP_WIDTH         2u
#define SHN_PART_MAP_FIELD_MASK    0x3u
#define SHN_PART_MAP_REG(agent)    ((agent) < 16u ? SHN_PART_MAP0 : SHN_PART_MAP1)
#define SHN_PART_MAP_SHIFT(agent)  (2u * ((unsigned)(agent) % 16u))

/* QOS_CTRL fields */
#define SHN_QOS_WEIGHT0_SHIFT      0u
#define SHN_QOS_WEIGHT0_MASK       0x0000000Fu
#define SHN_QOS_WEIGHT1_SHIFT      4u
#define SHN_QOS_WEIGHT1_MASK       0x000000F0u
#define SHN_QOS_AGING_LIMIT_SHIFT  16u
#define SHN_QOS_AGING_LIMIT_MASK   0x03FF0000u

/* Partition limits */
#define SHN_TRK_MIN_MASK           0x000000FFu
#define SHN_WAY_MASK_MASK          0x0000FFFFu
#define SHN_POOL_LIMIT_MASK        0x000007FFu

/* Flush range, line address bits 41:32 in the HI registers */
#define SHN_FLUSH_BASE_HI_MASK     0x000003FFu
#define SHN_FLUSH_LIMIT_HI_MASK    0x000003FFu
#define SHN_FLUSH_HI_MASK          SHN_FLUSH_BASE_HI_MASK
#define SHN_FLUSH_CTRL_START       0x00000001u

/* SCRUB_CTRL fields */
#define SHN_SCRUB_ENABLE_SHIFT     0u
#define SHN_SCRUB_ENABLE_MASK      0x00000001u
#define SHN_SCRUB_INTERVAL_SHIFT   16u
#define SHN_SCRUB_INTERVAL_MASK    0xFFFF0000u

/* POISON_CLEAR bits */
#define SHN_POISON_CLEAR_START     0x00000001u

/* STASH_CTRL fields, ENABLE bit p for partition p */
#define SHN_STASH_CTRL_ENABLE_SHIFT   0u
#define SHN_STASH_CTRL_ENABLE_MASK    0x0000000Fu
#define SHN_STASH_CTRL_CLEAR_COUNTS   0x80000000u

/* Occupancy fields */
#define SHN_OCC_TRK_MASK           0x000000FFu
#define SHN_OCC_SF_MASK            0x0000FFFFu
#define SHN_OCC_POOL_MASK          0x000007FFu

#endif
