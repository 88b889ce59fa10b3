// =============================================================================
// kme_regs.v : AXI4-Lite register block and submit check
// =============================================================================
`include "kme_defs.vh"

module kme_regs (
    input  wire                          clk,
    input  wire                          rst_n,

    // AXI4-Lite subordinate
    input  wire                          s_axil_awvalid,
    output wire                          s_axil_awready,
    input  wire [ `KME_AXIL_ADDR_W-1:0]  s_axil_awaddr,
    input  wire [                  2:0]  s_axil_awprot,
    input  wire                          s_axil_wvalid,
    output wire                          s_axil_wready,
    input  wire [ `KME_AXIL_DATA_W-1:0]  s_axil_wdata,
    input  wire [                  3:0]  s_axil_wstrb,
    output wire                          s_axil_bvalid,
    input  wire                          s_axil_bready,
    output wire [                  1:0]  s_axil_bresp,
    input  wire                          s_axil_arvalid,
    output wire                          s_axil_arready,
    input  wire [ `KME_AXIL_ADDR_W-1:0]  s_axil_araddr,
    input  wire [                  2:0]  s_axil_arprot,
    output wire                          s_axil_rvalid,
    input  wire                          s_axil_rready,
    output wire [ `KME_AXIL_DATA_W-1:0]  s_axil_rdata,
    output wire [                  1:0]  s_axil_rresp,

    // Job queue
    output wire                          job_push,
    output wire [        `KME_JOB_W-1:0] job_push_data,
    input  wire [                  1:0]  queue_level,
    output wire                          abort_req,

    // Status from job control
    input  wire                          sts_busy,
    input  wire                          sts_draining,
    input  wire                          ev_done,
    input  wire                          ev_error,
    input  wire                          ev_aborted,
    input  wire                          ev_err_capture,
    input  wire [  `KME_AXI_ADDR_W-1:0]  ev_err_addr,
    input  wire [       `KME_SRC_W-1:0]  ev_err_src,
    input  wire [                  1:0]  ev_err_resp,
    input  wire [                 15:0]  ev_err_tag,
    input  wire                          ev_job_end,
    input  wire [                 15:0]  ev_job_tag,
    input  wire [    `KME_STATUS_W-1:0]  ev_job_status,

    output wire                          irq
);
endmodule
