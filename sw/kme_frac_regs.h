/* =============================================================================
 * kme_frac_regs.h : refinement engine registers and fields for software
 * =============================================================================
 */
#ifndef KME_FRAC_REGS_H
#define KME_FRAC_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets
 * -----------------------------------------------------------------------------
 */
#define KME_FRAC_REG_ID            0x000u
#define KME_FRAC_REG_VERSION       0x004u
#define KME_FRAC_REG_CTRL          0x008u
#define KME_FRAC_REG_STATUS        0x00Cu
#define KME_FRAC_REG_IRQ_STATUS    0x010u
#define KME_FRAC_REG_IRQ_ENABLE    0x014u
#define KME_FRAC_REG_ERR_ADDR_LO   0x018u
#define KME_FRAC_REG_ERR_ADDR_HI   0x01Cu
#define KME_FRAC_REG_ERR_INFO      0x020u
#define KME_FRAC_REG_LAST_JOB      0x024u
#define KME_FRAC_REG_DROPPED       0x028u
#define KME_FRAC_REG_CUR_BASE_LO   0x040u
#define KME_FRAC_REG_CUR_BASE_HI   0x044u
#define KME_FRAC_REG_REF0_BASE_LO  0x048u
#define KME_FRAC_REG_REF0_BASE_HI  0x04Cu
#define KME_FRAC_REG_REF1_BASE_LO  0x050u
#define KME_FRAC_REG_REF1_BASE_HI  0x054u
#define KME_FRAC_REG_PIC_PITCH     0x068u
#define KME_FRAC_REG_PIC_SIZE      0x070u
#define KME_FRAC_REG_MODE          0x074u
#define KME_FRAC_REG_RANGE         0x078u
#define KME_FRAC_REG_IN_TAG        0x080u
#define KME_FRAC_REG_TAG           0x084u
#define KME_FRAC_REG_AXI_CFG       0x088u
#define KME_FRAC_REG_COST_BASE     0x100u
#define KME_FRAC_REG_COST_LAST     0x17Cu
#define KME_FRAC_REG_COST(i)       (KME_FRAC_REG_COST_BASE + 4u * (unsigned)(i))

#define KME_FRAC_COST_WORDS        32u
#define KME_FRAC_TABLE_N           64u

/* Fixed values */
#define KME_FRAC_ID_VALUE          0x4B465231u
#define KME_FRAC_VERSION_VALUE     0x00000100u
#define KME_FRAC_VERSION_MAJOR     1u
#define KME_FRAC_VERSION_MINOR     0u

/* Reset values */
#define KME_FRAC_MODE_RESET        0x00000001u
#define KME_FRAC_RANGE_RESET       0x00002040u
#define KME_FRAC_AXI_CFG_RESET     0x00000020u

/* -----------------------------------------------------------------------------
 * Field access
 * -----------------------------------------------------------------------------
 * Each field has NAME_SHIFT and NAME_MASK, the mask already shifted.
 */
#define KME_FRAC_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define KME_FRAC_FIELD_SET(name, value) (((unsigned)(value) << name##_SHIFT) & name##_MASK)

/* VERSION */
#define KME_FRAC_VER_MAJOR_SHIFT       8
#define KME_FRAC_VER_MAJOR_MASK        0x0000FF00u
#define KME_FRAC_VER_MINOR_SHIFT       0
#define KME_FRAC_VER_MINOR_MASK        0x000000FFu

/* CTRL */
#define KME_FRAC_CTRL_SUBMIT_SHIFT     0
#define KME_FRAC_CTRL_SUBMIT_MASK      0x00000001u
#define KME_FRAC_CTRL_ABORT_SHIFT      1
#define KME_FRAC_CTRL_ABORT_MASK       0x00000002u

/* STATUS */
#define KME_FRAC_STS_BUSY_SHIFT        0
#define KME_FRAC_STS_BUSY_MASK         0x00000001u
#define KME_FRAC_STS_QUEUE_SHIFT       1
#define KME_FRAC_STS_QUEUE_MASK        0x00000006u
#define KME_FRAC_STS_DRAINING_SHIFT    3
#define KME_FRAC_STS_DRAINING_MASK     0x00000008u

/* IRQ_STATUS and IRQ_ENABLE */
#define KME_FRAC_IRQ_DONE_SHIFT        0
#define KME_FRAC_IRQ_DONE_MASK         0x00000001u
#define KME_FRAC_IRQ_ERROR_SHIFT       1
#define KME_FRAC_IRQ_ERROR_MASK        0x00000002u
#define KME_FRAC_IRQ_ABORTED_SHIFT     2
#define KME_FRAC_IRQ_ABORTED_MASK      0x00000004u
#define KME_FRAC_IRQ_CFG_ERR_SHIFT     3
#define KME_FRAC_IRQ_CFG_ERR_MASK      0x00000008u
#define KME_FRAC_IRQ_OVERFLOW_SHIFT    4
#define KME_FRAC_IRQ_OVERFLOW_MASK     0x00000010u
#define KME_FRAC_IRQ_FLUSHED_SHIFT     5
#define KME_FRAC_IRQ_FLUSHED_MASK      0x00000020u
#define KME_FRAC_IRQ_ALL_MASK          0x0000003Fu

/* ERR_ADDR_HI and the *_BASE_HI registers */
#define KME_FRAC_ADDR_HI_SHIFT         0
#define KME_FRAC_ADDR_HI_MASK          0x000000FFu

/* ERR_INFO */
#define KME_FRAC_EI_SRC_SHIFT          0
#define KME_FRAC_EI_SRC_MASK           0x00000007u
#define KME_FRAC_EI_RESP_SHIFT         4
#define KME_FRAC_EI_RESP_MASK          0x00000030u
#define KME_FRAC_EI_CODE_SHIFT         8
#define KME_FRAC_EI_CODE_MASK          0x00000F00u
#define KME_FRAC_EI_TAG_SHIFT          16
#define KME_FRAC_EI_TAG_MASK           0xFFFF0000u

/* LAST_JOB */
#define KME_FRAC_LJ_TAG_SHIFT          0
#define KME_FRAC_LJ_TAG_MASK           0x0000FFFFu
#define KME_FRAC_LJ_STATUS_SHIFT       16
#define KME_FRAC_LJ_STATUS_MASK        0x00030000u
#define KME_FRAC_LJ_VALID_SHIFT        31
#define KME_FRAC_LJ_VALID_MASK         0x80000000u

/* PIC_PITCH */
#define KME_FRAC_PITCH_SHIFT           0
#define KME_FRAC_PITCH_MASK            0x0000FFFFu

/* PIC_SIZE */
#define KME_FRAC_PS_WIDTH_SHIFT        0
#define KME_FRAC_PS_WIDTH_MASK         0x00001FFFu
#define KME_FRAC_PS_HEIGHT_SHIFT       16
#define KME_FRAC_PS_HEIGHT_MASK        0x0FFF0000u

/* MODE */
#define KME_FRAC_MODE_BLOCK_SHIFT      0
#define KME_FRAC_MODE_BLOCK_MASK       0x00000003u
#define KME_FRAC_MODE_TWO_REF_SHIFT    2
#define KME_FRAC_MODE_TWO_REF_MASK     0x00000004u
#define KME_FRAC_MODE_TEN_BIT_SHIFT    3
#define KME_FRAC_MODE_TEN_BIT_MASK     0x00000008u

/* RANGE */
#define KME_FRAC_RANGE_RX_SHIFT        0
#define KME_FRAC_RANGE_RX_MASK         0x0000007Fu
#define KME_FRAC_RANGE_RY_SHIFT        8
#define KME_FRAC_RANGE_RY_MASK         0x00003F00u

/* IN_TAG and TAG */
#define KME_FRAC_TAG_SHIFT             0
#define KME_FRAC_TAG_MASK              0x0000FFFFu

/* AXI_CFG */
#define KME_FRAC_AXI_CFG_LIMIT_SHIFT   0
#define KME_FRAC_AXI_CFG_LIMIT_MASK    0x0000003Fu

/* COST[i]: Tq[2i] low, Tq[2i+1] high */
#define KME_FRAC_COST_EVEN_SHIFT       0
#define KME_FRAC_COST_EVEN_MASK        0x0000FFFFu
#define KME_FRAC_COST_ODD_SHIFT        16
#define KME_FRAC_COST_ODD_MASK         0xFFFF0000u

/* -----------------------------------------------------------------------------
 * Codes
 * -----------------------------------------------------------------------------
 */
#define KME_FRAC_BLK_8                 0u
#define KME_FRAC_BLK_16                1u
#define KME_FRAC_BLK_32                2u
#define KME_FRAC_BLK_64                3u

#define KME_FRAC_ST_DONE               0u
#define KME_FRAC_ST_ERROR              1u
#define KME_FRAC_ST_ABORTED            2u
#define KME_FRAC_ST_FLUSHED            3u

#define KME_FRAC_SRC_REF0              0u
#define KME_FRAC_SRC_REF1              1u
#define KME_FRAC_SRC_CUR               2u
#define KME_FRAC_SRC_INPUT             5u

/* Input check codes in ERR_INFO */
#define KME_FRAC_CODE_NONE             0u
#define KME_FRAC_CODE_FORMAT           1u
#define KME_FRAC_CODE_EXTRA            2u
#define KME_FRAC_CODE_BLOCK            3u
#define KME_FRAC_CODE_POS              4u
#define KME_FRAC_CODE_REF              5u
#define KME_FRAC_CODE_VECTOR           6u
#define KME_FRAC_CODE_PMV              7u
#define KME_FRAC_CODE_EARLY            8u
#define KME_FRAC_CODE_COUNT            9u
#define KME_FRAC_CODE_ERROR            10u
#define KME_FRAC_CODE_ABORTED          11u

#endif
