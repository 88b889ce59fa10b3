// =============================================================================
// kme_ctu_walk.v : raster walk over the CTUs of a picture
// =============================================================================
`include "kme_defs.vh"

module kme_ctu_walk (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire                       stop,
    input  wire [  `KME_WIDTH_W-1:0]  width,
    input  wire [ `KME_HEIGHT_W-1:0]  height,

    output wire                       desc_valid,
    input  wire                       desc_ready,
    output wire [ `KME_CTU_IDX_W-1:0] desc_col,
    output wire [ `KME_CTU_IDX_W-1:0] desc_row,
    output wire                       desc_row_first,
    output wire                       desc_row_last,
    output wire                       desc_last
);
endmodule
