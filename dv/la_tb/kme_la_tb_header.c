/* =============================================================================
 * kme_la_tb_header.c : register header values by name for the testbench
 * =============================================================================
 */
#include <string.h>

#include "../../sw/kme_la_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ENTRY(name) { #name, (long long)(name) }

typedef struct {
    const char *name;
    long long   value;
} header_entry_t;

static const header_entry_t entries[] = {
    ENTRY(KME_LA_REG_ID),
    ENTRY(KME_LA_REG_VERSION),
    ENTRY(KME_LA_REG_CTRL),
    ENTRY(KME_LA_REG_STATUS),
    ENTRY(KME_LA_REG_IRQ_STATUS),
    ENTRY(KME_LA_REG_IRQ_ENABLE),
    ENTRY(KME_LA_REG_ERR_ADDR_LO),
    ENTRY(KME_LA_REG_ERR_ADDR_HI),
    ENTRY(KME_LA_REG_ERR_INFO),
    ENTRY(KME_LA_REG_LAST_JOB),
    ENTRY(KME_LA_REG_CUR_BASE_LO),
    ENTRY(KME_LA_REG_CUR_BASE_HI),
    ENTRY(KME_LA_REG_REF0_BASE_LO),
    ENTRY(KME_LA_REG_REF0_BASE_HI),
    ENTRY(KME_LA_REG_REF1_BASE_LO),
    ENTRY(KME_LA_REG_REF1_BASE_HI),
    ENTRY(KME_LA_REG_PIC_PITCH),
    ENTRY(KME_LA_REG_PIC_SIZE),
    ENTRY(KME_LA_REG_MODE),
    ENTRY(KME_LA_REG_RANGE),
    ENTRY(KME_LA_REG_SEARCH),
    ENTRY(KME_LA_REG_EARLY),
    ENTRY(KME_LA_REG_TAG),
    ENTRY(KME_LA_REG_AXI_CFG),
    ENTRY(KME_LA_REG_REF_PITCH),
    ENTRY(KME_LA_REG_OUT_BASE_LO),
    ENTRY(KME_LA_REG_OUT_BASE_HI),
    ENTRY(KME_LA_REG_MAP_BASE_LO),
    ENTRY(KME_LA_REG_MAP_BASE_HI),
    ENTRY(KME_LA_REG_SUM_ADDR_LO),
    ENTRY(KME_LA_REG_SUM_ADDR_HI),
    ENTRY(KME_LA_REG_OUT_PITCH),
    ENTRY(KME_LA_REG_MAP_PITCH),
    ENTRY(KME_LA_REG_COST_BASE),
    ENTRY(KME_LA_REG_RESULT_BASE),
    ENTRY(KME_LA_ID_VALUE),
    ENTRY(KME_LA_VERSION_VALUE),
    ENTRY(KME_LA_MODE_RESET),
    ENTRY(KME_LA_RANGE_RESET),
    ENTRY(KME_LA_SEARCH_RESET),
    ENTRY(KME_LA_AXI_CFG_RESET),
    ENTRY(KME_LA_CTRL_SUBMIT_MASK),
    ENTRY(KME_LA_CTRL_ABORT_MASK),
    ENTRY(KME_LA_STS_BUSY_MASK),
    ENTRY(KME_LA_STS_QUEUE_MASK),
    ENTRY(KME_LA_STS_QUEUE_SHIFT),
    ENTRY(KME_LA_STS_DRAINING_MASK),
    ENTRY(KME_LA_IRQ_DONE_MASK),
    ENTRY(KME_LA_IRQ_ERROR_MASK),
    ENTRY(KME_LA_IRQ_ABORTED_MASK),
    ENTRY(KME_LA_IRQ_CFG_ERR_MASK),
    ENTRY(KME_LA_IRQ_OVERFLOW_MASK),
    ENTRY(KME_LA_IRQ_ALL_MASK),
    ENTRY(KME_LA_EI_SRC_MASK),
    ENTRY(KME_LA_EI_SRC_SHIFT),
    ENTRY(KME_LA_EI_RESP_MASK),
    ENTRY(KME_LA_EI_RESP_SHIFT),
    ENTRY(KME_LA_EI_TAG_MASK),
    ENTRY(KME_LA_EI_TAG_SHIFT),
    ENTRY(KME_LA_LJ_TAG_MASK),
    ENTRY(KME_LA_LJ_STATUS_MASK),
    ENTRY(KME_LA_LJ_STATUS_SHIFT),
    ENTRY(KME_LA_LJ_VALID_MASK),
    ENTRY(KME_LA_PS_WIDTH_SHIFT),
    ENTRY(KME_LA_PS_HEIGHT_SHIFT),
    ENTRY(KME_LA_MODE_TEN_BIT_SHIFT),
    ENTRY(KME_LA_MODE_SPATIAL_SHIFT),
    ENTRY(KME_LA_MODE_REFS_SHIFT),
    ENTRY(KME_LA_RANGE_RX_SHIFT),
    ENTRY(KME_LA_RANGE_RY_SHIFT),
    ENTRY(KME_LA_SEARCH_CAP_SHIFT),
    ENTRY(KME_LA_AXI_CFG_RD_LIMIT_SHIFT),
    ENTRY(KME_LA_AXI_CFG_WR_LIMIT_SHIFT),
    ENTRY(KME_LA_COST_ODD_SHIFT),
    ENTRY(KME_LA_ST_DONE),
    ENTRY(KME_LA_ST_ERROR),
    ENTRY(KME_LA_ST_ABORTED),
    ENTRY(KME_LA_ST_FLUSHED),
    ENTRY(KME_LA_SRC_REF0),
    ENTRY(KME_LA_SRC_REF1),
    ENTRY(KME_LA_SRC_CUR),
    ENTRY(KME_LA_SRC_LOWRES),
    ENTRY(KME_LA_SRC_MAP),
    ENTRY(KME_LA_SRC_SUMMARY),
};

/* Value of a header macro, or -1 for a name the table does not hold */
long long kme_la_tb_header(const char *name)
{
    size_t i;

    for (i = 0; i < sizeof entries / sizeof entries[0]; i++) {
        if (strcmp(entries[i].name, name) == 0)
            return entries[i].value;
    }
    return -1;
}

#ifdef __cplusplus
}
#endif
