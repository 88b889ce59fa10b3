/* =============================================================================
 * kme_regs.h : register offsets and fields for software
 * =============================================================================
 */
#ifndef KME_REGS_H
#define KME_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets
 * -----------------------------------------------------------------------------
 */
#define KME_REG_ID            0x000u
#define KME_REG_VERSION       0x004u
#define KME_REG_CTRL          0x008u
#define KME_REG_STATUS        0x00Cu
#define KME_REG_IRQ_STATUS    0x010u
#define KME_REG_IRQ_ENABLE    0x014u
#define KME_REG_ERR_ADDR_LO   0x018u
#define KME_REG_ERR_ADDR_HI   0x01Cu
#define KME_REG_ERR_INFO      0x020u
#define KME_REG_LAST_JOB      0x024u
#define KME_REG_CUR_BASE_LO   0x040u
#define KME_REG_CUR_BASE_HI   0x044u
#define KME_REG_REF0_BASE_LO  0x048u
#define KME_REG_REF0_BASE_HI  0x04Cu
#define KME_REG_REF1_BASE_LO  0x050u
#define KME_REG_REF1_BASE_HI  0x054u
#define KME_REG_FRD_BASE_LO   0x058u
#define KME_REG_FRD_BASE_HI   0x05Cu
#define KME_REG_FWR_BASE_LO   0x060u
#define KME_REG_FWR_BASE_HI   0x064u
#define KME_REG_PIC_PITCH     0x068u
#define KME_REG_FIELD_PITCH   0x06Cu
#define KME_REG_PIC_SIZE      0x070u
#define KME_REG_MODE          0x074u
#define KME_REG_RANGE         0x078u
#define KME_REG_SEARCH        0x07Cu
#define KME_REG_EARLY         0x080u
#define KME_REG_TAG           0x084u
#define KME_REG_AXI_CFG       0x088u
#define KME_REG_COST_BASE     0x100u
#define KME_REG_COST_LAST     0x17Cu
#define KME_REG_COST(i)       (KME_REG_COST_BASE + 4u * (unsigned)(i))

#define KME_COST_WORDS        32u
#define KME_TABLE_N           64u

/* Fixed values */
#define KME_ID_VALUE          0x4B4D4531u
#define KME_VERSION_VALUE     0x00000101u
#define KME_VERSION_MAJOR     1u
#define KME_VERSION_MINOR     1u

/* Reset values */
#define KME_MODE_RESET        0x00000001u
#define KME_RANGE_RESET       0x00002040u
#define KME_SEARCH_RESET      0x00000010u
#define KME_AXI_CFG_RESET     0x00000020u

/* -----------------------------------------------------------------------------
 * Field access
 * -----------------------------------------------------------------------------
 * Each field has NAME_SHIFT and NAME_MASK, the mask already shifted.
 */
#define KME_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define KME_FIELD_SET(name, value) (((unsigned)(value) << name##_SHIFT) & name##_MASK)

/* VERSION */
#define KME_VER_MAJOR_SHIFT       8
#define KME_VER_MAJOR_MASK        0x0000FF00u
#define KME_VER_MINOR_SHIFT       0
#define KME_VER_MINOR_MASK        0x000000FFu

/* CTRL */
#define KME_CTRL_SUBMIT_SHIFT     0
#define KME_CTRL_SUBMIT_MASK      0x00000001u
#define KME_CTRL_ABORT_SHIFT      1
#define KME_CTRL_ABORT_MASK       0x00000002u

/* STATUS */
#define KME_STS_BUSY_SHIFT        0
#define KME_STS_BUSY_MASK         0x00000001u
#define KME_STS_QUEUE_SHIFT       1
#define KME_STS_QUEUE_MASK        0x00000006u
#define KME_STS_DRAINING_SHIFT    3
#define KME_STS_DRAINING_MASK     0x00000008u

/* IRQ_STATUS and IRQ_ENABLE */
#define KME_IRQ_DONE_SHIFT        0
#define KME_IRQ_DONE_MASK         0x00000001u
#define KME_IRQ_ERROR_SHIFT       1
#define KME_IRQ_ERROR_MASK        0x00000002u
#define KME_IRQ_ABORTED_SHIFT     2
#define KME_IRQ_ABORTED_MASK      0x00000004u
#define KME_IRQ_CFG_ERR_SHIFT     3
#define KME_IRQ_CFG_ERR_MASK      0x00000008u
#define KME_IRQ_OVERFLOW_SHIFT    4
#define KME_IRQ_OVERFLOW_MASK     0x00000010u
#define KME_IRQ_ALL_MASK          0x0000001Fu

/* ERR_ADDR_HI and the other *_BASE_HI registers */
#define KME_ADDR_HI_SHIFT         0
#define KME_ADDR_HI_MASK          0x000000FFu

/* ERR_INFO */
#define KME_EI_SRC_SHIFT          0
#define KME_EI_SRC_MASK           0x00000007u
#define KME_EI_RESP_SHIFT         4
#define KME_EI_RESP_MASK          0x00000030u
#define KME_EI_TAG_SHIFT          16
#define KME_EI_TAG_MASK           0xFFFF0000u

/* LAST_JOB */
#define KME_LJ_TAG_SHIFT          0
#define KME_LJ_TAG_MASK           0x0000FFFFu
#define KME_LJ_STATUS_SHIFT       16
#define KME_LJ_STATUS_MASK        0x00030000u
#define KME_LJ_VALID_SHIFT        31
#define KME_LJ_VALID_MASK         0x80000000u

/* PIC_PITCH and FIELD_PITCH */
#define KME_PITCH_SHIFT           0
#define KME_PITCH_MASK            0x0000FFFFu

/* PIC_SIZE */
#define KME_PS_WIDTH_SHIFT        0
#define KME_PS_WIDTH_MASK         0x00001FFFu
#define KME_PS_HEIGHT_SHIFT       16
#define KME_PS_HEIGHT_MASK        0x0FFF0000u

/* MODE */
#define KME_MODE_BLOCK_SHIFT      0
#define KME_MODE_BLOCK_MASK       0x00000003u
#define KME_MODE_TWO_REF_SHIFT    2
#define KME_MODE_TWO_REF_MASK     0x00000004u
#define KME_MODE_TEN_BIT_SHIFT    3
#define KME_MODE_TEN_BIT_MASK     0x00000008u
#define KME_MODE_SPATIAL_SHIFT    4
#define KME_MODE_SPATIAL_MASK     0x00000010u
#define KME_MODE_COLOC_SHIFT      5
#define KME_MODE_COLOC_MASK       0x00000020u
#define KME_MODE_FIELD_WR_SHIFT   6
#define KME_MODE_FIELD_WR_MASK    0x00000040u

/* RANGE */
#define KME_RANGE_RX_SHIFT        0
#define KME_RANGE_RX_MASK         0x0000007Fu
#define KME_RANGE_RY_SHIFT        8
#define KME_RANGE_RY_MASK         0x00003F00u

/* SEARCH */
#define KME_SEARCH_CAP_SHIFT      0
#define KME_SEARCH_CAP_MASK       0x0000003Fu

/* EARLY */
#define KME_EARLY_SHIFT           0
#define KME_EARLY_MASK            0x007FFFFFu

/* TAG */
#define KME_TAG_SHIFT             0
#define KME_TAG_MASK              0x0000FFFFu

/* AXI_CFG */
#define KME_AXI_CFG_LIMIT_SHIFT   0
#define KME_AXI_CFG_LIMIT_MASK    0x0000003Fu

/* COST[i]: T[2i] low, T[2i+1] high */
#define KME_COST_EVEN_SHIFT       0
#define KME_COST_EVEN_MASK        0x0000FFFFu
#define KME_COST_ODD_SHIFT        16
#define KME_COST_ODD_MASK         0xFFFF0000u

/* -----------------------------------------------------------------------------
 * Codes
 * -----------------------------------------------------------------------------
 */
#define KME_BLK_8                 0u
#define KME_BLK_16                1u
#define KME_BLK_32                2u
#define KME_BLK_64                3u

#define KME_ST_DONE               0u
#define KME_ST_ERROR              1u
#define KME_ST_ABORTED            2u
#define KME_ST_FLUSHED            3u

#define KME_SRC_REF0              0u
#define KME_SRC_REF1              1u
#define KME_SRC_CUR               2u
#define KME_SRC_FIELD_RD          3u
#define KME_SRC_FIELD_WR          4u

#endif
