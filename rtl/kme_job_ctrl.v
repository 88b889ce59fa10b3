// =============================================================================
// kme_job_ctrl.v : job queue, frame start, abort, error and trailers
// =============================================================================
`include "kme_defs.vh"

module kme_job_ctrl (
    input  wire                         clk,
    input  wire                         rst_n,

    // From the register block
    input  wire                         job_push,
    input  wire [       `KME_JOB_W-1:0] job_push_data,
    output wire [                 1:0]  queue_level,
    input  wire                         abort_req,

    // Running job
    output wire                         job_clear,
    output wire                         job_stop,
    output wire [       `KME_JOB_W-1:0] job_active,

    // Search CTU walk
    output wire                         search_ctu_valid,
    input  wire                         search_ctu_ready,
    output wire [  `KME_CTU_IDX_W-1:0]  search_ctu_col,
    output wire [  `KME_CTU_IDX_W-1:0]  search_ctu_row,
    output wire                         search_ctu_row_first,
    output wire                         search_ctu_row_last,
    output wire                         search_ctu_last,

    // Unit status
    input  wire                         fetch_idle,
    input  wire                         fetch_err_valid,
    input  wire [ `KME_AXI_ADDR_W-1:0]  fetch_err_addr,
    input  wire [      `KME_SRC_W-1:0]  fetch_err_src,
    input  wire [                 1:0]  fetch_err_resp,
    input  wire                         search_idle,
    input  wire                         search_done,

    // Trailers
    output wire                         trl_valid,
    input  wire                         trl_ready,
    output wire [                15:0]  trl_tag,
    output wire [   `KME_STATUS_W-1:0]  trl_status,
    input  wire                         trl_sent,

    // Status and events to the register block
    output wire                         sts_busy,
    output wire                         sts_draining,
    output wire                         ev_done,
    output wire                         ev_error,
    output wire                         ev_aborted,
    output wire                         ev_err_capture,
    output wire [ `KME_AXI_ADDR_W-1:0]  ev_err_addr,
    output wire [      `KME_SRC_W-1:0]  ev_err_src,
    output wire [                 1:0]  ev_err_resp,
    output wire [                15:0]  ev_err_tag,
    output wire                         ev_job_end,
    output wire [                15:0]  ev_job_tag,
    output wire [   `KME_STATUS_W-1:0]  ev_job_status
);
endmodule
