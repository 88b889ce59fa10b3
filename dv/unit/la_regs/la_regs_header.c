/* =============================================================================
 * la_regs_header.c : lookahead register header values for the testbench
 * =============================================================================
 */
#include "../../../sw/kme_la_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Register offsets and fixed values, in the order of the testbench table */
static const unsigned offsets[] = {
    KME_LA_REG_ID,           KME_LA_REG_VERSION,      KME_LA_REG_CTRL,
    KME_LA_REG_STATUS,       KME_LA_REG_IRQ_STATUS,   KME_LA_REG_IRQ_ENABLE,
    KME_LA_REG_ERR_ADDR_LO,  KME_LA_REG_ERR_ADDR_HI,  KME_LA_REG_ERR_INFO,
    KME_LA_REG_LAST_JOB,     KME_LA_REG_CUR_BASE_LO,  KME_LA_REG_CUR_BASE_HI,
    KME_LA_REG_REF0_BASE_LO, KME_LA_REG_REF0_BASE_HI, KME_LA_REG_REF1_BASE_LO,
    KME_LA_REG_REF1_BASE_HI, KME_LA_REG_PIC_PITCH,    KME_LA_REG_PIC_SIZE,
    KME_LA_REG_MODE,         KME_LA_REG_RANGE,        KME_LA_REG_SEARCH,
    KME_LA_REG_EARLY,        KME_LA_REG_TAG,          KME_LA_REG_AXI_CFG,
    KME_LA_REG_REF_PITCH,    KME_LA_REG_OUT_BASE_LO,  KME_LA_REG_OUT_BASE_HI,
    KME_LA_REG_MAP_BASE_LO,  KME_LA_REG_MAP_BASE_HI,  KME_LA_REG_SUM_ADDR_LO,
    KME_LA_REG_SUM_ADDR_HI,  KME_LA_REG_OUT_PITCH,    KME_LA_REG_MAP_PITCH,
    KME_LA_REG_COST_BASE,    KME_LA_REG_COST_LAST,    KME_LA_REG_COST(31),
    KME_LA_REG_RESULT_BASE,  KME_LA_REG_RESULT_LAST,  KME_LA_REG_RESULT(7),
    KME_LA_ID_VALUE,         KME_LA_VERSION_VALUE,    KME_LA_MODE_RESET,
    KME_LA_RANGE_RESET,      KME_LA_SEARCH_RESET,     KME_LA_AXI_CFG_RESET,
    KME_LA_COST_WORDS,       KME_LA_TABLE_N,          KME_LA_RESULT_WORDS,
};

/* Field masks and shifts, in the order of the testbench table */
static const unsigned masks[] = {
    KME_LA_CTRL_SUBMIT_MASK,      KME_LA_CTRL_ABORT_MASK,       KME_LA_STS_BUSY_MASK,
    KME_LA_STS_QUEUE_MASK,        KME_LA_STS_DRAINING_MASK,     KME_LA_IRQ_DONE_MASK,
    KME_LA_IRQ_ERROR_MASK,        KME_LA_IRQ_ABORTED_MASK,      KME_LA_IRQ_CFG_ERR_MASK,
    KME_LA_IRQ_OVERFLOW_MASK,     KME_LA_IRQ_ALL_MASK,          KME_LA_ADDR_HI_MASK,
    KME_LA_EI_SRC_MASK,           KME_LA_EI_RESP_MASK,          KME_LA_EI_TAG_MASK,
    KME_LA_LJ_TAG_MASK,           KME_LA_LJ_STATUS_MASK,        KME_LA_LJ_VALID_MASK,
    KME_LA_PITCH_MASK,            KME_LA_PS_WIDTH_MASK,         KME_LA_PS_HEIGHT_MASK,
    KME_LA_MODE_TEN_BIT_MASK,     KME_LA_MODE_SPATIAL_MASK,     KME_LA_MODE_REFS_MASK,
    KME_LA_RANGE_RX_MASK,         KME_LA_RANGE_RY_MASK,         KME_LA_SEARCH_CAP_MASK,
    KME_LA_EARLY_MASK,            KME_LA_TAG_MASK,              KME_LA_AXI_CFG_RD_LIMIT_MASK,
    KME_LA_AXI_CFG_WR_LIMIT_MASK, KME_LA_COST_EVEN_MASK,        KME_LA_COST_ODD_MASK,
    KME_LA_VER_MAJOR_MASK,        KME_LA_VER_MINOR_MASK,
};

static const int shifts[] = {
    KME_LA_CTRL_SUBMIT_SHIFT,      KME_LA_CTRL_ABORT_SHIFT,       KME_LA_STS_BUSY_SHIFT,
    KME_LA_STS_QUEUE_SHIFT,        KME_LA_STS_DRAINING_SHIFT,     KME_LA_IRQ_DONE_SHIFT,
    KME_LA_IRQ_ERROR_SHIFT,        KME_LA_IRQ_ABORTED_SHIFT,      KME_LA_IRQ_CFG_ERR_SHIFT,
    KME_LA_IRQ_OVERFLOW_SHIFT,     0,                             KME_LA_ADDR_HI_SHIFT,
    KME_LA_EI_SRC_SHIFT,           KME_LA_EI_RESP_SHIFT,          KME_LA_EI_TAG_SHIFT,
    KME_LA_LJ_TAG_SHIFT,           KME_LA_LJ_STATUS_SHIFT,        KME_LA_LJ_VALID_SHIFT,
    KME_LA_PITCH_SHIFT,            KME_LA_PS_WIDTH_SHIFT,         KME_LA_PS_HEIGHT_SHIFT,
    KME_LA_MODE_TEN_BIT_SHIFT,     KME_LA_MODE_SPATIAL_SHIFT,     KME_LA_MODE_REFS_SHIFT,
    KME_LA_RANGE_RX_SHIFT,         KME_LA_RANGE_RY_SHIFT,         KME_LA_SEARCH_CAP_SHIFT,
    KME_LA_EARLY_SHIFT,            KME_LA_TAG_SHIFT,              KME_LA_AXI_CFG_RD_LIMIT_SHIFT,
    KME_LA_AXI_CFG_WR_LIMIT_SHIFT, KME_LA_COST_EVEN_SHIFT,        KME_LA_COST_ODD_SHIFT,
    KME_LA_VER_MAJOR_SHIFT,        KME_LA_VER_MINOR_SHIFT,
};

/* Submit limits */
static const unsigned limits[] = {
    KME_LA_WIDTH_MIN, KME_LA_WIDTH_MAX,  KME_LA_WIDTH_STEP, KME_LA_HEIGHT_MIN,
    KME_LA_HEIGHT_MAX, KME_LA_REFS_MAX,  KME_LA_RX_MIN,     KME_LA_RX_MAX,
    KME_LA_RY_MIN,    KME_LA_RY_MAX,     KME_LA_CAP_MIN,    KME_LA_CAP_MAX,
    KME_LA_LIMIT_MIN, KME_LA_LIMIT_MAX,  KME_LA_BASE_ALIGN, KME_LA_PITCH_ALIGN,
    KME_LA_SUM_ALIGN,
};

/* Codes: statuses and error sources */
static const unsigned codes[] = {
    KME_LA_ST_DONE,     KME_LA_ST_ERROR,    KME_LA_ST_ABORTED,  KME_LA_ST_FLUSHED,
    KME_LA_SRC_REF0,    KME_LA_SRC_REF1,    KME_LA_SRC_CUR,     KME_LA_SRC_LOWRES,
    KME_LA_SRC_MAP,     KME_LA_SRC_SUMMARY,
};

int la_header_offset_count(void) { return (int)(sizeof offsets / sizeof offsets[0]); }

int la_header_field_count(void) { return (int)(sizeof masks / sizeof masks[0]); }

int la_header_limit_count(void) { return (int)(sizeof limits / sizeof limits[0]); }

int la_header_code_count(void) { return (int)(sizeof codes / sizeof codes[0]); }

int la_header_offset(int index) { return (int)offsets[index]; }

int la_header_mask(int index) { return (int)masks[index]; }

int la_header_shift(int index) { return shifts[index]; }

int la_header_limit(int index) { return (int)limits[index]; }

int la_header_code(int index) { return (int)codes[index]; }

int la_header_low_width(int width) { return (int)KME_LA_LOW_WIDTH(width); }

int la_header_low_height(int height) { return (int)KME_LA_LOW_HEIGHT(height); }

#ifdef __cplusplus
}
#endif
