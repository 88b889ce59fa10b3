/* =============================================================================
 * regs_header.c : software register header values for the testbench
 * =============================================================================
 */
#include "../../../sw/kme_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Register offsets, in the order of the testbench table */
static const unsigned offsets[] = {
    KME_REG_ID,           KME_REG_VERSION,      KME_REG_CTRL,
    KME_REG_STATUS,       KME_REG_IRQ_STATUS,   KME_REG_IRQ_ENABLE,
    KME_REG_ERR_ADDR_LO,  KME_REG_ERR_ADDR_HI,  KME_REG_ERR_INFO,
    KME_REG_LAST_JOB,     KME_REG_CUR_BASE_LO,  KME_REG_CUR_BASE_HI,
    KME_REG_REF0_BASE_LO, KME_REG_REF0_BASE_HI, KME_REG_REF1_BASE_LO,
    KME_REG_REF1_BASE_HI, KME_REG_FRD_BASE_LO,  KME_REG_FRD_BASE_HI,
    KME_REG_FWR_BASE_LO,  KME_REG_FWR_BASE_HI,  KME_REG_PIC_PITCH,
    KME_REG_FIELD_PITCH,  KME_REG_PIC_SIZE,     KME_REG_MODE,
    KME_REG_RANGE,        KME_REG_SEARCH,       KME_REG_EARLY,
    KME_REG_TAG,          KME_REG_AXI_CFG,      KME_REG_COST_BASE,
    KME_REG_COST_LAST,    KME_REG_COST(31),     KME_ID_VALUE,
    KME_VERSION_VALUE,
};

/* Field masks, in the order of the testbench table */
static const unsigned masks[] = {
    KME_CTRL_SUBMIT_MASK,    KME_CTRL_ABORT_MASK,    KME_STS_BUSY_MASK,
    KME_STS_QUEUE_MASK,      KME_STS_DRAINING_MASK,  KME_IRQ_DONE_MASK,
    KME_IRQ_ERROR_MASK,      KME_IRQ_ABORTED_MASK,   KME_IRQ_CFG_ERR_MASK,
    KME_IRQ_OVERFLOW_MASK,   KME_EI_SRC_MASK,        KME_EI_RESP_MASK,
    KME_EI_TAG_MASK,         KME_LJ_TAG_MASK,        KME_LJ_STATUS_MASK,
    KME_LJ_VALID_MASK,       KME_PS_WIDTH_MASK,      KME_PS_HEIGHT_MASK,
    KME_MODE_BLOCK_MASK,     KME_MODE_TWO_REF_MASK,  KME_MODE_TEN_BIT_MASK,
    KME_MODE_SPATIAL_MASK,   KME_MODE_COLOC_MASK,    KME_MODE_FIELD_WR_MASK,
    KME_RANGE_RX_MASK,       KME_RANGE_RY_MASK,      KME_SEARCH_CAP_MASK,
    KME_AXI_CFG_LIMIT_MASK,
};

static const int shifts[] = {
    KME_CTRL_SUBMIT_SHIFT,    KME_CTRL_ABORT_SHIFT,    KME_STS_BUSY_SHIFT,
    KME_STS_QUEUE_SHIFT,      KME_STS_DRAINING_SHIFT,  KME_IRQ_DONE_SHIFT,
    KME_IRQ_ERROR_SHIFT,      KME_IRQ_ABORTED_SHIFT,   KME_IRQ_CFG_ERR_SHIFT,
    KME_IRQ_OVERFLOW_SHIFT,   KME_EI_SRC_SHIFT,        KME_EI_RESP_SHIFT,
    KME_EI_TAG_SHIFT,         KME_LJ_TAG_SHIFT,        KME_LJ_STATUS_SHIFT,
    KME_LJ_VALID_SHIFT,       KME_PS_WIDTH_SHIFT,      KME_PS_HEIGHT_SHIFT,
    KME_MODE_BLOCK_SHIFT,     KME_MODE_TWO_REF_SHIFT,  KME_MODE_TEN_BIT_SHIFT,
    KME_MODE_SPATIAL_SHIFT,   KME_MODE_COLOC_SHIFT,    KME_MODE_FIELD_WR_SHIFT,
    KME_RANGE_RX_SHIFT,       KME_RANGE_RY_SHIFT,      KME_SEARCH_CAP_SHIFT,
    KME_AXI_CFG_LIMIT_SHIFT,
};

int regs_header_offset_count(void) { return (int)(sizeof offsets / sizeof offsets[0]); }

int regs_header_field_count(void) { return (int)(sizeof masks / sizeof masks[0]); }

int regs_header_offset(int index) { return (int)offsets[index]; }

int regs_header_mask(int index) { return (int)masks[index]; }

int regs_header_shift(int index) { return shifts[index]; }

#ifdef __cplusplus
}
#endif
