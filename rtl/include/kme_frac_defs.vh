// =============================================================================
// kme_frac_defs.vh : fractional refinement widths, fields and offsets
// =============================================================================
`ifndef KME_FRAC_DEFS_VH
`define KME_FRAC_DEFS_VH

`include "kme_defs.vh"

// -----------------------------------------------------------------------------
// Tiles, predictions and costs
// -----------------------------------------------------------------------------
// An 8x8 bus holds sample (i, j), row i and column j, at index 8*i+j.
`define KME_FRAC_TILE_DIM     8
`define KME_FRAC_TILE_N       64
`define KME_FRAC_PIX_BITS     640
`define KME_FRAC_INT_W        17
`define KME_FRAC_INT_BITS     1088
`define KME_FRAC_TSATD_W      17
`define KME_FRAC_SATD_W       23
`define KME_FRAC_COST_W       24
`define KME_FRAC_VCOST_W      17
`define KME_FRAC_BVCOST_W     18
`define KME_FRAC_OFS_W        3
`define KME_FRAC_SEL_W        4
`define KME_FRAC_CAND_W       5
`define KME_FRAC_BASE_X_W     11
`define KME_FRAC_BASE_Y_W     10
`define KME_FRAC_QMV_X_W      10
`define KME_FRAC_QMV_Y_W      9

// Candidate numbers: center, half round, quarter round, final pass
`define KME_FRAC_CAND_CENTER  5'd0
`define KME_FRAC_CAND_HALF0   5'd1
`define KME_FRAC_CAND_QUART0  5'd9
`define KME_FRAC_CAND_FINAL   5'd17

// Pipeline latencies, in cycles from the input register to the output
`define KME_FRAC_RD_LAT       3
`define KME_FRAC_INTERP_LAT   3
`define KME_FRAC_SATD_LAT     4

// Record input FIFO and output FIFO depths
`define KME_FRAC_IN_DEPTH     128
`define KME_FRAC_IN_ADDR_W    7
`define KME_FRAC_OUT_DEPTH    16
`define KME_FRAC_OUT_ADDR_W   4

// -----------------------------------------------------------------------------
// Error source and input check codes
// -----------------------------------------------------------------------------
`define KME_SRC_INPUT         3'd5
`define KME_FRAC_CODE_W       4
`define KME_FRAC_CODE_NONE    4'd0
`define KME_FRAC_CODE_FORMAT  4'd1
`define KME_FRAC_CODE_EXTRA   4'd2
`define KME_FRAC_CODE_BLOCK   4'd3
`define KME_FRAC_CODE_POS     4'd4
`define KME_FRAC_CODE_REF     4'd5
`define KME_FRAC_CODE_VECTOR  4'd6
`define KME_FRAC_CODE_PMV     4'd7
`define KME_FRAC_CODE_EARLY   4'd8
`define KME_FRAC_CODE_COUNT   4'd9
`define KME_FRAC_CODE_ERROR   4'd10
`define KME_FRAC_CODE_ABORTED 4'd11

// -----------------------------------------------------------------------------
// Output stream beat layout
// -----------------------------------------------------------------------------
`define KME_TYPE_BI           2'd3
`define KME_FB_FEDGE          8
`define KME_FB_MV_X           65:56
`define KME_FB_MV_Y           74:66
`define KME_FB_SATD           97:75
`define KME_FB_COST           121:98

// -----------------------------------------------------------------------------
// Register offsets and values
// -----------------------------------------------------------------------------
`define KME_FREG_DROPPED      12'h028
`define KME_FREG_IN_TAG       12'h080
`define KME_FRAC_ID_VALUE     32'h4B46_5231
`define KME_FRAC_VERSION_VALUE 32'h0000_0100

`define KME_FRAC_IRQ_W        6
`define KME_IRQ_FLUSHED       5
`define KME_EI_CODE           11:8
`define KME_FMODE_W           4

// -----------------------------------------------------------------------------
// Packed job entry, as captured at submit
// -----------------------------------------------------------------------------
`define KME_FJ_CUR_BASE       39:0
`define KME_FJ_REF0_BASE      79:40
`define KME_FJ_REF1_BASE      119:80
`define KME_FJ_PITCH          135:120
`define KME_FJ_WIDTH          148:136
`define KME_FJ_HEIGHT         160:149
`define KME_FJ_BLOCK          162:161
`define KME_FJ_TWO_REF        163
`define KME_FJ_TEN_BIT        164
`define KME_FJ_RX             171:165
`define KME_FJ_RY             177:172
`define KME_FJ_IN_TAG         193:178
`define KME_FJ_TAG            209:194
`define KME_FJ_RD_LIMIT       215:210
`define KME_FJ_COST           1239:216
`define KME_FJOB_W            1240
`define KME_FJ_TAG_LSB        194
`define KME_FJ_WIDTH_LSB      136
`define KME_FJ_HEIGHT_LSB     149

`endif
