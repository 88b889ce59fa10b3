/* =============================================================================
 * frac_regs_header.c : refinement register header values for the testbench
 * =============================================================================
 */
#include "../../../sw/kme_frac_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Register offsets and fixed values, in the order of the testbench table */
static const unsigned offsets[] = {
    KME_FRAC_REG_ID,           KME_FRAC_REG_VERSION,      KME_FRAC_REG_CTRL,
    KME_FRAC_REG_STATUS,       KME_FRAC_REG_IRQ_STATUS,   KME_FRAC_REG_IRQ_ENABLE,
    KME_FRAC_REG_ERR_ADDR_LO,  KME_FRAC_REG_ERR_ADDR_HI,  KME_FRAC_REG_ERR_INFO,
    KME_FRAC_REG_LAST_JOB,     KME_FRAC_REG_DROPPED,      KME_FRAC_REG_CUR_BASE_LO,
    KME_FRAC_REG_CUR_BASE_HI,  KME_FRAC_REG_REF0_BASE_LO, KME_FRAC_REG_REF0_BASE_HI,
    KME_FRAC_REG_REF1_BASE_LO, KME_FRAC_REG_REF1_BASE_HI, KME_FRAC_REG_PIC_PITCH,
    KME_FRAC_REG_PIC_SIZE,     KME_FRAC_REG_MODE,         KME_FRAC_REG_RANGE,
    KME_FRAC_REG_IN_TAG,       KME_FRAC_REG_TAG,          KME_FRAC_REG_AXI_CFG,
    KME_FRAC_REG_COST_BASE,    KME_FRAC_REG_COST_LAST,    KME_FRAC_REG_COST(31),
    KME_FRAC_ID_VALUE,         KME_FRAC_VERSION_VALUE,    KME_FRAC_MODE_RESET,
    KME_FRAC_RANGE_RESET,      KME_FRAC_AXI_CFG_RESET,
};

/* Field masks and shifts, in the order of the testbench table */
static const unsigned masks[] = {
    KME_FRAC_CTRL_SUBMIT_MASK,   KME_FRAC_CTRL_ABORT_MASK,    KME_FRAC_STS_BUSY_MASK,
    KME_FRAC_STS_QUEUE_MASK,     KME_FRAC_STS_DRAINING_MASK,  KME_FRAC_IRQ_DONE_MASK,
    KME_FRAC_IRQ_ERROR_MASK,     KME_FRAC_IRQ_ABORTED_MASK,   KME_FRAC_IRQ_CFG_ERR_MASK,
    KME_FRAC_IRQ_OVERFLOW_MASK,  KME_FRAC_IRQ_FLUSHED_MASK,   KME_FRAC_EI_SRC_MASK,
    KME_FRAC_EI_RESP_MASK,       KME_FRAC_EI_CODE_MASK,       KME_FRAC_EI_TAG_MASK,
    KME_FRAC_LJ_TAG_MASK,        KME_FRAC_LJ_STATUS_MASK,     KME_FRAC_LJ_VALID_MASK,
    KME_FRAC_PS_WIDTH_MASK,      KME_FRAC_PS_HEIGHT_MASK,     KME_FRAC_MODE_BLOCK_MASK,
    KME_FRAC_MODE_TWO_REF_MASK,  KME_FRAC_MODE_TEN_BIT_MASK,  KME_FRAC_RANGE_RX_MASK,
    KME_FRAC_RANGE_RY_MASK,      KME_FRAC_TAG_MASK,           KME_FRAC_AXI_CFG_LIMIT_MASK,
    KME_FRAC_PITCH_MASK,         KME_FRAC_VER_MAJOR_MASK,     KME_FRAC_VER_MINOR_MASK,
};

static const int shifts[] = {
    KME_FRAC_CTRL_SUBMIT_SHIFT,  KME_FRAC_CTRL_ABORT_SHIFT,   KME_FRAC_STS_BUSY_SHIFT,
    KME_FRAC_STS_QUEUE_SHIFT,    KME_FRAC_STS_DRAINING_SHIFT, KME_FRAC_IRQ_DONE_SHIFT,
    KME_FRAC_IRQ_ERROR_SHIFT,    KME_FRAC_IRQ_ABORTED_SHIFT,  KME_FRAC_IRQ_CFG_ERR_SHIFT,
    KME_FRAC_IRQ_OVERFLOW_SHIFT, KME_FRAC_IRQ_FLUSHED_SHIFT,  KME_FRAC_EI_SRC_SHIFT,
    KME_FRAC_EI_RESP_SHIFT,      KME_FRAC_EI_CODE_SHIFT,      KME_FRAC_EI_TAG_SHIFT,
    KME_FRAC_LJ_TAG_SHIFT,       KME_FRAC_LJ_STATUS_SHIFT,    KME_FRAC_LJ_VALID_SHIFT,
    KME_FRAC_PS_WIDTH_SHIFT,     KME_FRAC_PS_HEIGHT_SHIFT,    KME_FRAC_MODE_BLOCK_SHIFT,
    KME_FRAC_MODE_TWO_REF_SHIFT, KME_FRAC_MODE_TEN_BIT_SHIFT, KME_FRAC_RANGE_RX_SHIFT,
    KME_FRAC_RANGE_RY_SHIFT,     KME_FRAC_TAG_SHIFT,          KME_FRAC_AXI_CFG_LIMIT_SHIFT,
    KME_FRAC_PITCH_SHIFT,        KME_FRAC_VER_MAJOR_SHIFT,    KME_FRAC_VER_MINOR_SHIFT,
};

/* Codes: block sizes, statuses, sources and input checks */
static const unsigned codes[] = {
    KME_FRAC_BLK_8,       KME_FRAC_BLK_16,      KME_FRAC_BLK_32,       KME_FRAC_BLK_64,
    KME_FRAC_ST_DONE,     KME_FRAC_ST_ERROR,    KME_FRAC_ST_ABORTED,   KME_FRAC_ST_FLUSHED,
    KME_FRAC_SRC_REF0,    KME_FRAC_SRC_REF1,    KME_FRAC_SRC_CUR,      KME_FRAC_SRC_INPUT,
    KME_FRAC_CODE_NONE,   KME_FRAC_CODE_FORMAT, KME_FRAC_CODE_EXTRA,   KME_FRAC_CODE_BLOCK,
    KME_FRAC_CODE_POS,    KME_FRAC_CODE_REF,    KME_FRAC_CODE_VECTOR,  KME_FRAC_CODE_PMV,
    KME_FRAC_CODE_EARLY,  KME_FRAC_CODE_COUNT,  KME_FRAC_CODE_ERROR,   KME_FRAC_CODE_ABORTED,
};

int frac_header_offset_count(void) { return (int)(sizeof offsets / sizeof offsets[0]); }

int frac_header_field_count(void) { return (int)(sizeof masks / sizeof masks[0]); }

int frac_header_code_count(void) { return (int)(sizeof codes / sizeof codes[0]); }

int frac_header_offset(int index) { return (int)offsets[index]; }

int frac_header_mask(int index) { return (int)masks[index]; }

int frac_header_shift(int index) { return shifts[index]; }

int frac_header_code(int index) { return (int)codes[index]; }

#ifdef __cplusplus
}
#endif
