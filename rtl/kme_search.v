// =============================================================================
// kme_search.v : search dispatch, four contexts and SAD issue
// =============================================================================
`include "kme_defs.vh"

module kme_search (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          job_clear,
    input  wire                          job_stop,

    // Job parameters
    input  wire [     `KME_WIDTH_W-1:0]  prm_width,
    input  wire [    `KME_HEIGHT_W-1:0]  prm_height,
    input  wire [                  1:0]  prm_block,
    input  wire                          prm_two_ref,
    input  wire [        `KME_RX_W-1:0]  prm_range_x,
    input  wire [        `KME_RY_W-1:0]  prm_range_y,
    input  wire [       `KME_CAP_W-1:0]  prm_cap,
    input  wire [      `KME_COST_W-1:0]  prm_early,
    input  wire [  `KME_TABLE_BITS-1:0]  prm_cost_table,

    // CTU walk
    input  wire                          ctu_valid,
    output wire                          ctu_ready,
    input  wire [   `KME_CTU_IDX_W-1:0]  ctu_col,
    input  wire [   `KME_CTU_IDX_W-1:0]  ctu_row,
    input  wire                          ctu_row_first,
    input  wire                          ctu_row_last,
    input  wire                          ctu_last,

    // Current CTU buffer
    input  wire [                  3:0]  cb_slot_full,
    output wire                          cb_release_valid,
    output wire [                  1:0]  cb_release_slot,
    output wire                          cb_rd_valid,
    input  wire                          cb_rd_ready,
    output wire [                  1:0]  cb_rd_slot,
    output wire [                  1:0]  cb_rd_trow,
    output wire [                  1:0]  cb_rd_tcol,
    output wire [       `KME_TAG_W-1:0]  cb_rd_tag,
    input  wire                          cb_rs_valid,
    input  wire [       `KME_TAG_W-1:0]  cb_rs_tag,
    input  wire [   `KME_TILE_BITS-1:0]  cb_rs_tile,

    // Reference 0 window
    input  wire [   `KME_CTU_IDX_W-1:0]  win0_gd_band,
    input  wire [      `KME_WORD_W-1:0]  win0_gd_mid,
    output wire                          win0_gd_release,
    output wire [      `KME_WORD_W-1:0]  win0_gd_release_word,
    output wire                          win0_rd_valid,
    input  wire                          win0_rd_ready,
    output wire [        `KME_XE_W-1:0]  win0_rd_x,
    output wire [        `KME_YE_W-1:0]  win0_rd_y,
    output wire [                  1:0]  win0_rd_use,
    output wire [       `KME_TAG_W-1:0]  win0_rd_tag,
    input  wire                          win0_rs_valid,
    input  wire [       `KME_TAG_W-1:0]  win0_rs_tag,
    input  wire [   `KME_TILE_BITS-1:0]  win0_rs_tile,

    // Reference 1 window
    input  wire [   `KME_CTU_IDX_W-1:0]  win1_gd_band,
    input  wire [      `KME_WORD_W-1:0]  win1_gd_mid,
    output wire                          win1_gd_release,
    output wire [      `KME_WORD_W-1:0]  win1_gd_release_word,
    output wire                          win1_rd_valid,
    input  wire                          win1_rd_ready,
    output wire [        `KME_XE_W-1:0]  win1_rd_x,
    output wire [        `KME_YE_W-1:0]  win1_rd_y,
    output wire [                  1:0]  win1_rd_use,
    output wire [       `KME_TAG_W-1:0]  win1_rd_tag,
    input  wire                          win1_rs_valid,
    input  wire [       `KME_TAG_W-1:0]  win1_rs_tag,
    input  wire [   `KME_TILE_BITS-1:0]  win1_rs_tile,

    // Band progress to the fetch engine
    output wire                          row_release,

    // Results
    output wire                          res_ctu_valid,
    input  wire                          res_ctu_ready,
    output wire [   `KME_REC_IDX_W:0]    res_ctu_nrec,
    output wire                          res_done_valid,
    output wire                          res_done_half,
    output wire [   `KME_REC_IDX_W-1:0]  res_done_index,
    output wire [                 11:0]  res_done_block_x,
    output wire [                 11:0]  res_done_block_y,
    output wire                          res_done_ref,
    output wire [      `KME_MV_X_W-1:0]  res_done_mv_x,
    output wire [      `KME_MV_Y_W-1:0]  res_done_mv_y,
    output wire [        `KME_SAD_W-1:0] res_done_sad,
    output wire [       `KME_COST_W-1:0] res_done_cost,
    output wire [       `KME_FLAG_W-1:0] res_done_flags,

    output wire                          idle,
    output wire                          done
);
endmodule
