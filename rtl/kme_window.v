// =============================================================================
// kme_window.v : reference window ring with column guard
// =============================================================================
`include "kme_defs.vh"

module kme_window (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        job_clear,

    // Landing writes from the fetch engine
    input  wire                        wr_valid,
    output wire                        wr_ready,
    input  wire [  `KME_RING_ROW_W-1:0] wr_row,
    input  wire [  `KME_RING_ROW_W-1:0] wr_count,
    input  wire [     `KME_WORD_W-1:0] wr_word,
    input  wire [                 1:0] wr_en,
    input  wire [   `KME_PAIR_BITS-1:0] wr_data,

    // Guard commands
    input  wire                        gd_restart,
    input  wire [  `KME_CTU_IDX_W-1:0] gd_restart_band,
    input  wire [     `KME_WORD_W-1:0] gd_restart_word,
    input  wire                        gd_claim,
    input  wire                        gd_land,
    input  wire                        gd_release,
    input  wire [     `KME_WORD_W-1:0] gd_release_word,

    // Guard state
    output wire [  `KME_CTU_IDX_W-1:0] gd_band,
    output wire [     `KME_WORD_W-1:0] gd_lo,
    output wire [     `KME_WORD_W-1:0] gd_mid,
    output wire [     `KME_WORD_W-1:0] gd_hi,

    // Tile reads from the search controller
    input  wire                        rd_valid,
    output wire                        rd_ready,
    input  wire [      `KME_XE_W-1:0] rd_x,
    input  wire [      `KME_YE_W-1:0] rd_y,
    input  wire [                 1:0] rd_use,
    input  wire [      `KME_TAG_W-1:0] rd_tag,
    output wire                        rs_valid,
    output wire [      `KME_TAG_W-1:0] rs_tag,
    output wire [   `KME_TILE_BITS-1:0] rs_tile
);
endmodule
