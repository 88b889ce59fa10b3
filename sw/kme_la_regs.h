/* =============================================================================
 * kme_la_regs.h : lookahead engine registers, map and summary for software
 * =============================================================================
 */
#ifndef KME_LA_REGS_H
#define KME_LA_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets
 * -----------------------------------------------------------------------------
 */
#define KME_LA_REG_ID            0x000u
#define KME_LA_REG_VERSION       0x004u
#define KME_LA_REG_CTRL          0x008u
#define KME_LA_REG_STATUS        0x00Cu
#define KME_LA_REG_IRQ_STATUS    0x010u
#define KME_LA_REG_IRQ_ENABLE    0x014u
#define KME_LA_REG_ERR_ADDR_LO   0x018u
#define KME_LA_REG_ERR_ADDR_HI   0x01Cu
#define KME_LA_REG_ERR_INFO      0x020u
#define KME_LA_REG_LAST_JOB      0x024u
#define KME_LA_REG_CUR_BASE_LO   0x040u
#define KME_LA_REG_CUR_BASE_HI   0x044u
#define KME_LA_REG_REF0_BASE_LO  0x048u
#define KME_LA_REG_REF0_BASE_HI  0x04Cu
#define KME_LA_REG_REF1_BASE_LO  0x050u
#define KME_LA_REG_REF1_BASE_HI  0x054u
#define KME_LA_REG_PIC_PITCH     0x068u
#define KME_LA_REG_PIC_SIZE      0x070u
#define KME_LA_REG_MODE          0x074u
#define KME_LA_REG_RANGE         0x078u
#define KME_LA_REG_SEARCH        0x07Cu
#define KME_LA_REG_EARLY         0x080u
#define KME_LA_REG_TAG           0x084u
#define KME_LA_REG_AXI_CFG       0x088u
#define KME_LA_REG_REF_PITCH     0x08Cu
#define KME_LA_REG_OUT_BASE_LO   0x090u
#define KME_LA_REG_OUT_BASE_HI   0x094u
#define KME_LA_REG_MAP_BASE_LO   0x098u
#define KME_LA_REG_MAP_BASE_HI   0x09Cu
#define KME_LA_REG_SUM_ADDR_LO   0x0A0u
#define KME_LA_REG_SUM_ADDR_HI   0x0A4u
#define KME_LA_REG_OUT_PITCH     0x0A8u
#define KME_LA_REG_MAP_PITCH     0x0ACu
#define KME_LA_REG_COST_BASE     0x100u
#define KME_LA_REG_COST_LAST     0x17Cu
#define KME_LA_REG_COST(i)       (KME_LA_REG_COST_BASE + 4u * (unsigned)(i))
#define KME_LA_REG_RESULT_BASE   0x180u
#define KME_LA_REG_RESULT_LAST   0x19Cu
#define KME_LA_REG_RESULT(i)     (KME_LA_REG_RESULT_BASE + 4u * (unsigned)(i))

#define KME_LA_COST_WORDS        32u
#define KME_LA_TABLE_N           64u
#define KME_LA_RESULT_WORDS      8u

/* Fixed values */
#define KME_LA_ID_VALUE          0x4B4C4131u
#define KME_LA_VERSION_VALUE     0x00000001u
#define KME_LA_VERSION_MAJOR     0u
#define KME_LA_VERSION_MINOR     1u

/* Reset values */
#define KME_LA_MODE_RESET        0x00000000u
#define KME_LA_RANGE_RESET       0x00002040u
#define KME_LA_SEARCH_RESET      0x00000010u
#define KME_LA_AXI_CFG_RESET     0x00002020u

/* -----------------------------------------------------------------------------
 * Field access
 * -----------------------------------------------------------------------------
 * Each field has NAME_SHIFT and NAME_MASK, the mask already shifted.
 */
#define KME_LA_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define KME_LA_FIELD_SET(name, value) (((unsigned)(value) << name##_SHIFT) & name##_MASK)

/* VERSION */
#define KME_LA_VER_MAJOR_SHIFT       8
#define KME_LA_VER_MAJOR_MASK        0x0000FF00u
#define KME_LA_VER_MINOR_SHIFT       0
#define KME_LA_VER_MINOR_MASK        0x000000FFu

/* CTRL */
#define KME_LA_CTRL_SUBMIT_SHIFT     0
#define KME_LA_CTRL_SUBMIT_MASK      0x00000001u
#define KME_LA_CTRL_ABORT_SHIFT      1
#define KME_LA_CTRL_ABORT_MASK       0x00000002u

/* STATUS */
#define KME_LA_STS_BUSY_SHIFT        0
#define KME_LA_STS_BUSY_MASK         0x00000001u
#define KME_LA_STS_QUEUE_SHIFT       1
#define KME_LA_STS_QUEUE_MASK        0x00000006u
#define KME_LA_STS_DRAINING_SHIFT    3
#define KME_LA_STS_DRAINING_MASK     0x00000008u

/* IRQ_STATUS and IRQ_ENABLE */
#define KME_LA_IRQ_DONE_SHIFT        0
#define KME_LA_IRQ_DONE_MASK         0x00000001u
#define KME_LA_IRQ_ERROR_SHIFT       1
#define KME_LA_IRQ_ERROR_MASK        0x00000002u
#define KME_LA_IRQ_ABORTED_SHIFT     2
#define KME_LA_IRQ_ABORTED_MASK      0x00000004u
#define KME_LA_IRQ_CFG_ERR_SHIFT     3
#define KME_LA_IRQ_CFG_ERR_MASK      0x00000008u
#define KME_LA_IRQ_OVERFLOW_SHIFT    4
#define KME_LA_IRQ_OVERFLOW_MASK     0x00000010u
#define KME_LA_IRQ_ALL_MASK          0x0000001Fu

/* ERR_ADDR_HI and the *_BASE_HI and SUM_ADDR_HI registers */
#define KME_LA_ADDR_HI_SHIFT         0
#define KME_LA_ADDR_HI_MASK          0x000000FFu

/* ERR_INFO */
#define KME_LA_EI_SRC_SHIFT          0
#define KME_LA_EI_SRC_MASK           0x00000007u
#define KME_LA_EI_RESP_SHIFT         4
#define KME_LA_EI_RESP_MASK          0x00000030u
#define KME_LA_EI_TAG_SHIFT          16
#define KME_LA_EI_TAG_MASK           0xFFFF0000u

/* LAST_JOB */
#define KME_LA_LJ_TAG_SHIFT          0
#define KME_LA_LJ_TAG_MASK           0x0000FFFFu
#define KME_LA_LJ_STATUS_SHIFT       16
#define KME_LA_LJ_STATUS_MASK        0x00030000u
#define KME_LA_LJ_VALID_SHIFT        31
#define KME_LA_LJ_VALID_MASK         0x80000000u

/* PIC_PITCH, REF_PITCH, OUT_PITCH and MAP_PITCH */
#define KME_LA_PITCH_SHIFT           0
#define KME_LA_PITCH_MASK            0x0000FFFFu

/* PIC_SIZE, full resolution */
#define KME_LA_PS_WIDTH_SHIFT        0
#define KME_LA_PS_WIDTH_MASK         0x00001FFFu
#define KME_LA_PS_HEIGHT_SHIFT       16
#define KME_LA_PS_HEIGHT_MASK        0x0FFF0000u

/* MODE */
#define KME_LA_MODE_TEN_BIT_SHIFT    3
#define KME_LA_MODE_TEN_BIT_MASK     0x00000008u
#define KME_LA_MODE_SPATIAL_SHIFT    4
#define KME_LA_MODE_SPATIAL_MASK     0x00000010u
#define KME_LA_MODE_REFS_SHIFT       8
#define KME_LA_MODE_REFS_MASK        0x00000300u

/* RANGE, in lowres samples */
#define KME_LA_RANGE_RX_SHIFT        0
#define KME_LA_RANGE_RX_MASK         0x0000007Fu
#define KME_LA_RANGE_RY_SHIFT        8
#define KME_LA_RANGE_RY_MASK         0x00003F00u

/* SEARCH */
#define KME_LA_SEARCH_CAP_SHIFT      0
#define KME_LA_SEARCH_CAP_MASK       0x0000003Fu

/* EARLY */
#define KME_LA_EARLY_SHIFT           0
#define KME_LA_EARLY_MASK            0x007FFFFFu

/* TAG */
#define KME_LA_TAG_SHIFT             0
#define KME_LA_TAG_MASK              0x0000FFFFu

/* AXI_CFG */
#define KME_LA_AXI_CFG_RD_LIMIT_SHIFT  0
#define KME_LA_AXI_CFG_RD_LIMIT_MASK   0x0000003Fu
#define KME_LA_AXI_CFG_WR_LIMIT_SHIFT  8
#define KME_LA_AXI_CFG_WR_LIMIT_MASK   0x00003F00u

/* COST[i]: T[2i] low, T[2i+1] high */
#define KME_LA_COST_EVEN_SHIFT       0
#define KME_LA_COST_EVEN_MASK        0x0000FFFFu
#define KME_LA_COST_ODD_SHIFT        16
#define KME_LA_COST_ODD_MASK         0xFFFF0000u

/* -----------------------------------------------------------------------------
 * Submit limits
 * -----------------------------------------------------------------------------
 */
#define KME_LA_WIDTH_MIN             128u
#define KME_LA_WIDTH_MAX             4096u
#define KME_LA_WIDTH_STEP            8u
#define KME_LA_HEIGHT_MIN            128u
#define KME_LA_HEIGHT_MAX            2304u
#define KME_LA_REFS_MAX              2u
#define KME_LA_RX_MIN                8u
#define KME_LA_RX_MAX                64u
#define KME_LA_RY_MIN                8u
#define KME_LA_RY_MAX                32u
#define KME_LA_CAP_MIN               1u
#define KME_LA_CAP_MAX               32u
#define KME_LA_LIMIT_MIN             1u
#define KME_LA_LIMIT_MAX             32u
#define KME_LA_BASE_ALIGN            128u
#define KME_LA_PITCH_ALIGN           128u
#define KME_LA_SUM_ALIGN             32u

/* Lowres size from the full-resolution size */
#define KME_LA_LOW_WIDTH(w)          (8u * (((unsigned)(w) + 15u) / 16u))
#define KME_LA_LOW_HEIGHT(h)         (((unsigned)(h) + 1u) / 2u)
#define KME_LA_BLOCK_COLUMNS(w)      (KME_LA_LOW_WIDTH(w) / 8u)
#define KME_LA_BLOCK_ROWS(h)         ((KME_LA_LOW_HEIGHT(h) + 7u) / 8u)

/* -----------------------------------------------------------------------------
 * Cost-map entry, 16 bytes as four little-endian words
 * -----------------------------------------------------------------------------
 */
#define KME_LA_ENTRY_BYTES           16u
#define KME_LA_ENTRY_WORDS           4u
#define KME_LA_ENTRY_ADDR(base, pitch, column, row) \
    ((base) + (unsigned long long)(row) * (pitch) + 16u * (unsigned)(column))

/* Word 0 */
#define KME_LA_E0_REF0_COST_SHIFT    0
#define KME_LA_E0_REF0_COST_MASK     0x000FFFFFu
#define KME_LA_E0_REF0_CAP_SHIFT     20
#define KME_LA_E0_REF0_CAP_MASK      0x00100000u
#define KME_LA_E0_REF0_EDGE_SHIFT    21
#define KME_LA_E0_REF0_EDGE_MASK     0x00200000u
#define KME_LA_E0_REF0_EARLY_SHIFT   22
#define KME_LA_E0_REF0_EARLY_MASK    0x00400000u
#define KME_LA_E0_REF0_MV_X_SHIFT    24
#define KME_LA_E0_REF0_MV_X_MASK     0xFF000000u

/* Word 1 */
#define KME_LA_E1_REF1_COST_SHIFT    0
#define KME_LA_E1_REF1_COST_MASK     0x000FFFFFu
#define KME_LA_E1_REF1_CAP_SHIFT     20
#define KME_LA_E1_REF1_CAP_MASK      0x00100000u
#define KME_LA_E1_REF1_EDGE_SHIFT    21
#define KME_LA_E1_REF1_EDGE_MASK     0x00200000u
#define KME_LA_E1_REF1_EARLY_SHIFT   22
#define KME_LA_E1_REF1_EARLY_MASK    0x00400000u
#define KME_LA_E1_REF0_MV_Y_SHIFT    24
#define KME_LA_E1_REF0_MV_Y_MASK     0xFF000000u

/* Word 2 */
#define KME_LA_E2_INTRA_COST_SHIFT   0
#define KME_LA_E2_INTRA_COST_MASK    0x000FFFFFu
#define KME_LA_E2_INTRA_MODE_SHIFT   20
#define KME_LA_E2_INTRA_MODE_MASK    0x00300000u
#define KME_LA_E2_REF1_MV_X_SHIFT    24
#define KME_LA_E2_REF1_MV_X_MASK     0xFF000000u

/* Word 3 */
#define KME_LA_E3_BEST_COST_SHIFT    0
#define KME_LA_E3_BEST_COST_MASK     0x000FFFFFu
#define KME_LA_E3_BEST_SHIFT         20
#define KME_LA_E3_BEST_MASK          0x00300000u
#define KME_LA_E3_REF1_MV_Y_SHIFT    24
#define KME_LA_E3_REF1_MV_Y_MASK     0xFF000000u

/* Cost of a reference that the job does not have */
#define KME_LA_COST_ABSENT           0x000FFFFFu

/* Vector components are signed bytes */
#define KME_LA_MV(word, name) \
    ((int)(signed char)(unsigned char)KME_LA_FIELD_GET(word, name))

/* -----------------------------------------------------------------------------
 * Summary, 32 bytes as four little-endian 64-bit words
 * -----------------------------------------------------------------------------
 * Every 64-bit word holds a 40-bit sum in bits 39:0. RESULT[2k] and
 * RESULT[2k+1] read word k.
 */
#define KME_LA_SUMMARY_BYTES         32u
#define KME_LA_SUMMARY_WORDS         4u
#define KME_LA_SUM_SHIFT             0
#define KME_LA_SUM_MASK              0x000000FFFFFFFFFFull

/* Word 0 */
#define KME_LA_S0_INTRA_SUM_SHIFT    0
#define KME_LA_S0_INTRA_SUM_MASK     0x000000FFFFFFFFFFull
#define KME_LA_S0_TAG_SHIFT          40
#define KME_LA_S0_TAG_MASK           0x00FFFF0000000000ull
#define KME_LA_S0_STATUS_SHIFT       56
#define KME_LA_S0_STATUS_MASK        0x0300000000000000ull
#define KME_LA_S0_REFS_SHIFT         58
#define KME_LA_S0_REFS_MASK          0x0C00000000000000ull
#define KME_LA_S0_VALID_SHIFT        63
#define KME_LA_S0_VALID_MASK         0x8000000000000000ull

/* Word 1 */
#define KME_LA_S1_REF0_SUM_SHIFT     0
#define KME_LA_S1_REF0_SUM_MASK      0x000000FFFFFFFFFFull
#define KME_LA_S1_BLOCKS_SHIFT       40
#define KME_LA_S1_BLOCKS_MASK        0xFFFFFF0000000000ull

/* Word 2 */
#define KME_LA_S2_REF1_SUM_SHIFT     0
#define KME_LA_S2_REF1_SUM_MASK      0x000000FFFFFFFFFFull
#define KME_LA_S2_INTRA_BLOCKS_SHIFT 40
#define KME_LA_S2_INTRA_BLOCKS_MASK  0xFFFFFF0000000000ull

/* Word 3 */
#define KME_LA_S3_BEST_SUM_SHIFT     0
#define KME_LA_S3_BEST_SUM_MASK      0x000000FFFFFFFFFFull

#define KME_LA_FIELD_GET64(word, name) \
    (((unsigned long long)(word) & name##_MASK) >> name##_SHIFT)

/* -----------------------------------------------------------------------------
 * Codes
 * -----------------------------------------------------------------------------
 */
#define KME_LA_ST_DONE               0u
#define KME_LA_ST_ERROR              1u
#define KME_LA_ST_ABORTED            2u
#define KME_LA_ST_FLUSHED            3u

#define KME_LA_SRC_REF0              0u
#define KME_LA_SRC_REF1              1u
#define KME_LA_SRC_CUR               2u
#define KME_LA_SRC_LOWRES            3u
#define KME_LA_SRC_MAP               4u
#define KME_LA_SRC_SUMMARY           5u

#define KME_LA_MODE_DC               0u
#define KME_LA_MODE_HORIZONTAL       1u
#define KME_LA_MODE_VERTICAL         2u
#define KME_LA_MODE_PLANAR           3u

#define KME_LA_BEST_REF0             0u
#define KME_LA_BEST_REF1             1u
#define KME_LA_BEST_INTRA            2u

#endif
