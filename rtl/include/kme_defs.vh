// =============================================================================
// kme_defs.vh : shared widths, fields and register offsets
// =============================================================================
`ifndef KME_DEFS_VH
`define KME_DEFS_VH

// -----------------------------------------------------------------------------
// Picture and coordinates
// -----------------------------------------------------------------------------
// Internal x and y are extended coordinates, picture coordinates plus
// KME_COORD_OFS, so that every window sample has a non-negative index.
`define KME_COORD_OFS      64
`define KME_XE_W           13
`define KME_YE_W           13
`define KME_WIDTH_W        13
`define KME_HEIGHT_W       12
`define KME_CTU_SIZE       64
`define KME_CTU_IDX_W      6
`define KME_WORD_W         9
`define KME_RING_WORDS     16
`define KME_RING_ROWS      128
`define KME_RING_ROW_W     7
`define KME_STRIPE_WORDS   4

// -----------------------------------------------------------------------------
// Samples and tiles
// -----------------------------------------------------------------------------
`define KME_SAMPLE_W       10
`define KME_CONT_W         16
`define KME_TILE_DIM       16
`define KME_TILE_N         256
`define KME_TILE_BITS      2560
`define KME_WORD_BITS      256
`define KME_PAIR_BITS      512
`define KME_NBHD_DIM       20
`define KME_NBHD_BITS      4000

// -----------------------------------------------------------------------------
// Search and costs
// -----------------------------------------------------------------------------
`define KME_CTX_N          4
`define KME_CTX_W          2
`define KME_MV_X_W         8
`define KME_MV_Y_W         7
`define KME_RX_W           7
`define KME_RY_W           6
`define KME_CAP_W          6
`define KME_SAD_W          22
`define KME_COST_W         23
`define KME_VCOST_W        17
`define KME_TABLE_N        64
`define KME_TABLE_ENTRY_W  16
`define KME_TABLE_BITS     1024
`define KME_TAG_W          8
`define KME_REC_IDX_W      7
`define KME_REC_COUNT_W    32
`define KME_WIN_RD_LAT     3
`define KME_CB_RD_LAT      3
`define KME_SAD_LAT        6

// Predictors and the vector field
`define KME_PRED_LAT       2
`define KME_PRED_N         4
`define KME_PRED_LEFT      0
`define KME_PRED_ABOVE     1
`define KME_PRED_ARIGHT    2
`define KME_PRED_COLOC     3
`define KME_FV_W           16
`define KME_FIELD_ENTRY_W  64
`define KME_FIELD_UNITS    4
`define KME_LINE_COLS      512

// Block size codes
`define KME_BLK_8          2'd0
`define KME_BLK_16         2'd1
`define KME_BLK_32         2'd2
`define KME_BLK_64         2'd3

// Search flags
`define KME_FLAG_W         3
`define KME_FLAG_CAP       0
`define KME_FLAG_EDGE      1
`define KME_FLAG_EARLY     2

// -----------------------------------------------------------------------------
// AXI
// -----------------------------------------------------------------------------
`define KME_AXI_ADDR_W     40
`define KME_AXI_DATA_W     256
`define KME_AXI_STRB_W     32
`define KME_AXI_ID_W       5
`define KME_AXI_MAX_RD     32
`define KME_AXI_LIMIT_W    6
`define KME_AXIL_ADDR_W    12
`define KME_AXIL_DATA_W    32
`define KME_AXIS_DATA_W    128
`define KME_AXI_SIZE_32B   3'd5
`define KME_AXI_BURST_INCR 2'b01
`define KME_AXI_CACHE      4'b0011
`define KME_AXI_PROT       3'b000
`define KME_RESP_OKAY      2'b00

// Error sources
`define KME_SRC_W          3
`define KME_SRC_REF0       3'd0
`define KME_SRC_REF1       3'd1
`define KME_SRC_CUR        3'd2
`define KME_SRC_FIELD_RD   3'd3
`define KME_SRC_FIELD_WR   3'd4

// -----------------------------------------------------------------------------
// Job status codes
// -----------------------------------------------------------------------------
`define KME_STATUS_W       2
`define KME_ST_DONE        2'd0
`define KME_ST_ERROR       2'd1
`define KME_ST_ABORTED     2'd2
`define KME_ST_FLUSHED     2'd3

// -----------------------------------------------------------------------------
// Stream beat layout
// -----------------------------------------------------------------------------
`define KME_TYPE_RECORD    2'd1
`define KME_TYPE_TRAILER   2'd2
`define KME_B_TYPE         1:0
`define KME_B_REF          2
`define KME_B_BLOCK        4:3
`define KME_B_CAP          5
`define KME_B_EDGE         6
`define KME_B_EARLY        7
`define KME_B_STATUS       9:8
`define KME_B_TAG          31:16
`define KME_B_BLOCK_X      43:32
`define KME_B_BLOCK_Y      55:44
`define KME_B_MV_X         63:56
`define KME_B_MV_Y         71:64
`define KME_B_SAD          93:72
`define KME_B_COST         118:96
`define KME_B_PMV_X        127:120
`define KME_B_PMV_Y        14:8
`define KME_B_COUNT        63:32

// -----------------------------------------------------------------------------
// Register offsets
// -----------------------------------------------------------------------------
`define KME_REG_ID            12'h000
`define KME_REG_VERSION       12'h004
`define KME_REG_CTRL          12'h008
`define KME_REG_STATUS        12'h00C
`define KME_REG_IRQ_STATUS    12'h010
`define KME_REG_IRQ_ENABLE    12'h014
`define KME_REG_ERR_ADDR_LO   12'h018
`define KME_REG_ERR_ADDR_HI   12'h01C
`define KME_REG_ERR_INFO      12'h020
`define KME_REG_LAST_JOB      12'h024
`define KME_REG_CUR_BASE_LO   12'h040
`define KME_REG_CUR_BASE_HI   12'h044
`define KME_REG_REF0_BASE_LO  12'h048
`define KME_REG_REF0_BASE_HI  12'h04C
`define KME_REG_REF1_BASE_LO  12'h050
`define KME_REG_REF1_BASE_HI  12'h054
`define KME_REG_FRD_BASE_LO   12'h058
`define KME_REG_FRD_BASE_HI   12'h05C
`define KME_REG_FWR_BASE_LO   12'h060
`define KME_REG_FWR_BASE_HI   12'h064
`define KME_REG_PIC_PITCH     12'h068
`define KME_REG_FIELD_PITCH   12'h06C
`define KME_REG_PIC_SIZE      12'h070
`define KME_REG_MODE          12'h074
`define KME_REG_RANGE         12'h078
`define KME_REG_SEARCH        12'h07C
`define KME_REG_EARLY         12'h080
`define KME_REG_TAG           12'h084
`define KME_REG_AXI_CFG       12'h088
`define KME_REG_COST_BASE     12'h100
`define KME_REG_COST_LAST     12'h17C

`define KME_ID_VALUE          32'h4B4D_4531
`define KME_VERSION_VALUE     32'h0000_0101

// CTRL bits
`define KME_CTRL_SUBMIT       0
`define KME_CTRL_ABORT        1

// STATUS fields
`define KME_STS_BUSY          0
`define KME_STS_QUEUE         2:1
`define KME_STS_DRAINING      3

// IRQ_STATUS and IRQ_ENABLE bits
`define KME_IRQ_W             5
`define KME_IRQ_DONE          0
`define KME_IRQ_ERROR         1
`define KME_IRQ_ABORTED       2
`define KME_IRQ_CFG_ERR       3
`define KME_IRQ_OVERFLOW      4

// ERR_INFO fields
`define KME_EI_SRC            2:0
`define KME_EI_RESP           5:4
`define KME_EI_TAG            31:16

// LAST_JOB fields
`define KME_LJ_TAG            15:0
`define KME_LJ_STATUS         17:16
`define KME_LJ_VALID          31

// PIC_SIZE, MODE, RANGE, SEARCH, AXI_CFG fields
`define KME_PS_WIDTH          12:0
`define KME_PS_HEIGHT         27:16
`define KME_MODE_BLOCK        1:0
`define KME_MODE_TWO_REF      2
`define KME_MODE_TEN_BIT      3
`define KME_MODE_SPATIAL      4
`define KME_MODE_COLOC        5
`define KME_MODE_FIELD_WR     6
`define KME_RANGE_RX          6:0
`define KME_RANGE_RY          13:8
`define KME_SEARCH_CAP        5:0
`define KME_AXI_CFG_LIMIT     5:0

// -----------------------------------------------------------------------------
// Packed job entry, as captured at submit
// -----------------------------------------------------------------------------
`define KME_J_CUR_BASE        39:0
`define KME_J_REF0_BASE       79:40
`define KME_J_REF1_BASE       119:80
`define KME_J_FRD_BASE        159:120
`define KME_J_FWR_BASE        199:160
`define KME_J_PITCH           215:200
`define KME_J_FIELD_PITCH     231:216
`define KME_J_WIDTH           244:232
`define KME_J_HEIGHT          256:245
`define KME_J_BLOCK           258:257
`define KME_J_TWO_REF         259
`define KME_J_TEN_BIT         260
`define KME_J_SPATIAL         261
`define KME_J_COLOC           262
`define KME_J_FIELD_WR        263
`define KME_J_RX              270:264
`define KME_J_RY              276:271
`define KME_J_CAP             282:277
`define KME_J_EARLY           305:283
`define KME_J_TAG             321:306
`define KME_J_RD_LIMIT        327:322
`define KME_J_COST            1351:328
`define KME_JOB_W             1352
`define KME_J_TAG_LSB         306
`define KME_J_WIDTH_LSB       232
`define KME_J_HEIGHT_LSB      245

`endif
