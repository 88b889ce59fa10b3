// =============================================================================
// kme_results.v : record store, ordering and stream output
// =============================================================================
`include "kme_defs.vh"

module kme_results (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         job_clear,
    input  wire [                15:0]  prm_tag,
    input  wire [                 1:0]  prm_block,

    // CTU allocation from the search controller
    input  wire                         ctu_valid,
    output wire                         ctu_ready,
    input  wire [ `KME_REC_IDX_W:0]     ctu_nrec,

    // Finished searches
    input  wire                         done_valid,
    input  wire                         done_half,
    input  wire [ `KME_REC_IDX_W-1:0]   done_index,
    input  wire [                11:0]  done_block_x,
    input  wire [                11:0]  done_block_y,
    input  wire                         done_ref,
    input  wire [     `KME_MV_X_W-1:0]  done_mv_x,
    input  wire [     `KME_MV_Y_W-1:0]  done_mv_y,
    input  wire [       `KME_SAD_W-1:0] done_sad,
    input  wire [      `KME_COST_W-1:0] done_cost,
    input  wire [      `KME_FLAG_W-1:0] done_flags,

    // Trailer commands from job control
    input  wire                         trl_valid,
    output wire                         trl_ready,
    input  wire [                15:0]  trl_tag,
    input  wire [   `KME_STATUS_W-1:0]  trl_status,
    output wire                         trl_sent,

    // Result stream
    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    output wire [ `KME_AXIS_DATA_W-1:0] m_axis_tdata,
    output wire                         m_axis_tlast,

    output wire                         idle
);
endmodule
