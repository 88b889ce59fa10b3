// =============================================================================
// kme_fetch.v : AXI4 read engine for stripes and current CTUs
// =============================================================================
`include "kme_defs.vh"

module kme_fetch (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         job_clear,
    input  wire                         job_stop,

    // Job parameters
    input  wire [ `KME_AXI_ADDR_W-1:0]  prm_cur_base,
    input  wire [ `KME_AXI_ADDR_W-1:0]  prm_ref0_base,
    input  wire [ `KME_AXI_ADDR_W-1:0]  prm_ref1_base,
    input  wire [                15:0]  prm_pitch,
    input  wire [    `KME_WIDTH_W-1:0]  prm_width,
    input  wire [   `KME_HEIGHT_W-1:0]  prm_height,
    input  wire [       `KME_RX_W-1:0]  prm_range_x,
    input  wire [       `KME_RY_W-1:0]  prm_range_y,
    input  wire                         prm_two_ref,
    input  wire                         prm_ten_bit,
    input  wire [`KME_AXI_LIMIT_W-1:0]  prm_rd_limit,

    // Search progress
    input  wire                         row_release,

    // AXI4 read channels
    output wire [   `KME_AXI_ID_W-1:0]  m_axi_arid,
    output wire [ `KME_AXI_ADDR_W-1:0]  m_axi_araddr,
    output wire [                 7:0]  m_axi_arlen,
    output wire [                 2:0]  m_axi_arsize,
    output wire [                 1:0]  m_axi_arburst,
    output wire                         m_axi_arlock,
    output wire [                 3:0]  m_axi_arcache,
    output wire [                 2:0]  m_axi_arprot,
    output wire [                 3:0]  m_axi_arqos,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    input  wire [   `KME_AXI_ID_W-1:0]  m_axi_rid,
    input  wire [ `KME_AXI_DATA_W-1:0]  m_axi_rdata,
    input  wire [                 1:0]  m_axi_rresp,
    input  wire                         m_axi_rlast,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,

    // Reference 0 window
    output wire                         win0_wr_valid,
    input  wire                         win0_wr_ready,
    output wire [ `KME_RING_ROW_W-1:0]  win0_wr_row,
    output wire [ `KME_RING_ROW_W-1:0]  win0_wr_count,
    output wire [     `KME_WORD_W-1:0]  win0_wr_word,
    output wire [                 1:0]  win0_wr_en,
    output wire [  `KME_PAIR_BITS-1:0]  win0_wr_data,
    output wire                         win0_gd_restart,
    output wire [  `KME_CTU_IDX_W-1:0]  win0_gd_restart_band,
    output wire [     `KME_WORD_W-1:0]  win0_gd_restart_word,
    output wire                         win0_gd_claim,
    output wire                         win0_gd_land,
    input  wire [     `KME_WORD_W-1:0]  win0_gd_lo,
    input  wire [     `KME_WORD_W-1:0]  win0_gd_hi,

    // Reference 1 window
    output wire                         win1_wr_valid,
    input  wire                         win1_wr_ready,
    output wire [ `KME_RING_ROW_W-1:0]  win1_wr_row,
    output wire [ `KME_RING_ROW_W-1:0]  win1_wr_count,
    output wire [     `KME_WORD_W-1:0]  win1_wr_word,
    output wire [                 1:0]  win1_wr_en,
    output wire [  `KME_PAIR_BITS-1:0]  win1_wr_data,
    output wire                         win1_gd_restart,
    output wire [  `KME_CTU_IDX_W-1:0]  win1_gd_restart_band,
    output wire [     `KME_WORD_W-1:0]  win1_gd_restart_word,
    output wire                         win1_gd_claim,
    output wire                         win1_gd_land,
    input  wire [     `KME_WORD_W-1:0]  win1_gd_lo,
    input  wire [     `KME_WORD_W-1:0]  win1_gd_hi,

    // Current CTU buffer
    output wire                         cb_wr_valid,
    input  wire                         cb_wr_ready,
    output wire [                 1:0]  cb_wr_slot,
    output wire [                 5:0]  cb_wr_row,
    output wire [                 1:0]  cb_wr_tcol,
    output wire [                 1:0]  cb_wr_en,
    output wire [  `KME_PAIR_BITS-1:0]  cb_wr_data,
    output wire                         cb_fill_done,
    output wire [                 1:0]  cb_fill_slot,
    input  wire [                 3:0]  cb_slot_full,

    // Status
    output wire                         err_valid,
    output wire [ `KME_AXI_ADDR_W-1:0]  err_addr,
    output wire [      `KME_SRC_W-1:0]  err_src,
    output wire [                 1:0]  err_resp,
    output wire                         idle
);
endmodule
