// =============================================================================
// kme_sad_array.v : 16x16 SAD tree with accumulation and cost add
// =============================================================================
`include "kme_defs.vh"

module kme_sad_array (
    input  wire                       clk,
    input  wire                       rst_n,

    input  wire                       in_valid,
    input  wire                       in_first,
    input  wire                       in_last,
    input  wire [`KME_TILE_BITS-1:0]  in_cur,
    input  wire [`KME_TILE_BITS-1:0]  in_ref,
    input  wire [  `KME_TILE_N-1:0]   in_mask,
    input  wire                       in_quad_en,
    input  wire [               1:0]  in_quad,
    input  wire [  `KME_VCOST_W-1:0]  in_vcost,
    input  wire [    `KME_TAG_W-1:0]  in_tag,

    output wire                       out_valid,
    output wire [    `KME_TAG_W-1:0]  out_tag,
    output wire [    `KME_SAD_W-1:0]  out_sad,
    output wire [   `KME_COST_W-1:0]  out_cost
);
endmodule
