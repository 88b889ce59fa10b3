// =============================================================================
// kme_la_defs.vh : lookahead engine widths, fields and offsets
// =============================================================================
`ifndef KME_LA_DEFS_VH
`define KME_LA_DEFS_VH

`include "kme_defs.vh"

// -----------------------------------------------------------------------------
// Register offsets and values
// -----------------------------------------------------------------------------
// Offsets shared with the integer engine keep their KME_REG_ names.
`define KME_LA_REG_REF_PITCH    12'h08C
`define KME_LA_REG_OUT_BASE_LO  12'h090
`define KME_LA_REG_OUT_BASE_HI  12'h094
`define KME_LA_REG_MAP_BASE_LO  12'h098
`define KME_LA_REG_MAP_BASE_HI  12'h09C
`define KME_LA_REG_SUM_ADDR_LO  12'h0A0
`define KME_LA_REG_SUM_ADDR_HI  12'h0A4
`define KME_LA_REG_OUT_PITCH    12'h0A8
`define KME_LA_REG_MAP_PITCH    12'h0AC
`define KME_LA_REG_RESULT_BASE  12'h180
`define KME_LA_REG_RESULT_LAST  12'h19C

`define KME_LA_ID_VALUE         32'h4B4C_4131
`define KME_LA_VERSION_VALUE    32'h0000_0001

// -----------------------------------------------------------------------------
// Fields
// -----------------------------------------------------------------------------
// MODE keeps TEN_BIT and SPATIAL at the integer engine's bits.
`define KME_LA_MODE_REFS        9:8
`define KME_LA_MODE_W           10
`define KME_LA_REFS_W           2
`define KME_LA_AXI_CFG_RD_LIMIT 5:0
`define KME_LA_AXI_CFG_WR_LIMIT 13:8
`define KME_LA_PITCH_W          16
`define KME_LA_EARLY_W          23

// Error sources beyond the integer engine's reference and current reads
`define KME_LA_SRC_LOWRES       3'd3
`define KME_LA_SRC_MAP          3'd4
`define KME_LA_SRC_SUMMARY      3'd5

// -----------------------------------------------------------------------------
// Summary
// -----------------------------------------------------------------------------
`define KME_LA_SUM_BITS         256
`define KME_LA_RESULT_WORDS     8

// -----------------------------------------------------------------------------
// Writer
// -----------------------------------------------------------------------------
`define KME_LA_WR_KIND_W        2
`define KME_LA_WR_LOWRES        2'd0
`define KME_LA_WR_MAP           2'd1
`define KME_LA_WR_SUMMARY       2'd2
// Bursts awaiting a response, the largest write limit of the submit check
`define KME_LA_WR_RING          32
`define KME_LA_WR_RING_W        5
`define KME_LA_WR_LOW_DEPTH     8
`define KME_LA_WR_MAP_DEPTH     4

// Tag of a lowres tile read
`define KME_LA_WT_ROW           3:0
`define KME_LA_WT_HALF          4
`define KME_LA_WT_ROW_END       5
`define KME_LA_WT_SHORT         6
`define KME_LA_WT_CTU_END       7

// -----------------------------------------------------------------------------
// Packed job entry, as captured at submit
// -----------------------------------------------------------------------------
// WIDTH and HEIGHT are the full-resolution picture, LOW_WIDTH and LOW_HEIGHT
// the lowres picture that job control walks. The tag is JOB_TAG, because
// KME_LJ_TAG already names the tag field of LAST_JOB.
`define KME_LJ_CUR_BASE         39:0
`define KME_LJ_REF0_BASE        79:40
`define KME_LJ_REF1_BASE        119:80
`define KME_LJ_OUT_BASE         159:120
`define KME_LJ_MAP_BASE         199:160
`define KME_LJ_SUM_ADDR         239:200
`define KME_LJ_PIC_PITCH        255:240
`define KME_LJ_REF_PITCH        271:256
`define KME_LJ_OUT_PITCH        287:272
`define KME_LJ_MAP_PITCH        303:288
`define KME_LJ_WIDTH            316:304
`define KME_LJ_HEIGHT           328:317
`define KME_LJ_LOW_WIDTH        341:329
`define KME_LJ_LOW_HEIGHT       353:342
`define KME_LJ_TEN_BIT          354
`define KME_LJ_SPATIAL          355
`define KME_LJ_REFS             357:356
`define KME_LJ_RX               364:358
`define KME_LJ_RY               370:365
`define KME_LJ_CAP              376:371
`define KME_LJ_EARLY            399:377
`define KME_LJ_JOB_TAG          415:400
`define KME_LJ_RD_LIMIT         421:416
`define KME_LJ_WR_LIMIT         427:422
`define KME_LJ_COST             1451:428
`define KME_LJOB_W              1452
`define KME_LJ_JOB_TAG_LSB      400
`define KME_LJ_LOW_WIDTH_LSB    329
`define KME_LJ_LOW_HEIGHT_LSB   342

// -----------------------------------------------------------------------------
// Cost-map entry, intra estimate and best choice
// -----------------------------------------------------------------------------
`define KME_LA_ENTRY_BITS       128
`define KME_LA_ENTRY_COST_W     20
`define KME_LA_ENTRY_COST_NONE  20'hF_FFFF
`define KME_LA_INTRA_COST_W     16
`define KME_LA_INTRA_MODE_W     2
`define KME_LA_BEST_W           2
`define KME_LA_BLOCK_IDX_W      6
`define KME_LA_SUM_W            40

`define KME_LE_REF0_COST        19:0
`define KME_LE_REF0_CAP         20
`define KME_LE_REF0_EDGE        21
`define KME_LE_REF0_EARLY       22
`define KME_LE_REF0_MV_X        31:24
`define KME_LE_REF1_COST        51:32
`define KME_LE_REF1_CAP         52
`define KME_LE_REF1_EDGE        53
`define KME_LE_REF1_EARLY       54
`define KME_LE_REF0_MV_Y        63:56
`define KME_LE_INTRA_COST       83:64
`define KME_LE_INTRA_MODE       85:84
`define KME_LE_REF1_MV_X        95:88
`define KME_LE_BEST_COST        115:96
`define KME_LE_BEST             117:116
`define KME_LE_REF1_MV_Y        127:120

`define KME_LA_INTRA_DC         2'd0
`define KME_LA_INTRA_HOR        2'd1
`define KME_LA_INTRA_VER        2'd2
`define KME_LA_INTRA_PLANAR     2'd3

`define KME_LA_BEST_REF0        2'd0
`define KME_LA_BEST_REF1        2'd1
`define KME_LA_BEST_INTRA       2'd2

// -----------------------------------------------------------------------------
// Summary fields
// -----------------------------------------------------------------------------
`define KME_LS_INTRA_SUM        39:0
`define KME_LS_TAG              55:40
`define KME_LS_STATUS           57:56
`define KME_LS_REFS             59:58
`define KME_LS_VALID            63
`define KME_LS_REF0_SUM         103:64
`define KME_LS_BLOCKS           127:104
`define KME_LS_REF1_SUM         167:128
`define KME_LS_INTRA_BLOCKS     191:168
`define KME_LS_BEST_SUM         231:192

// -----------------------------------------------------------------------------
// Current buffer consumers
// -----------------------------------------------------------------------------
`define KME_LA_CONSUMERS        3
`define KME_LA_CB_SEARCH        0
`define KME_LA_CB_INTRA         1
`define KME_LA_CB_WRITE         2

// -----------------------------------------------------------------------------
// Intra estimate
// -----------------------------------------------------------------------------
// A tile read's tag holds the tile column and whether the tile is the next
// tile row, read only for the below-left samples of the lower block row.
`define KME_LA_IT_TCOL          1:0
`define KME_LA_IT_NEXT          2
`define KME_LA_INTRA_FIFO_DEPTH 4
`define KME_LA_INTRA_LB_WORDS   256
`define KME_LA_INTRA_LB_ADDR_W  8
`define KME_LA_INTRA_LB_BANKS   3
`define KME_LA_INTRA_LB_BANK_W  32
`define KME_LA_INTRA_PART_W     14
`define KME_LA_INTRA_DC_W       14
`define KME_LA_INTRA_RSUM_W     13

// -----------------------------------------------------------------------------
// Reducing current path of the fetch engine
// -----------------------------------------------------------------------------
// One partial-sum entry holds one burst of a row pair, 16 sums of two
// samples in each of its four words.
`define KME_RED_ENTRIES         16
`define KME_RED_ENTRY_W         4
`define KME_RED_SUM_W           11

`endif
