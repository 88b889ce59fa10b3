// =============================================================================
// kme_reuse.v : 20x20 neighborhood registers of one search context
// =============================================================================
`include "kme_defs.vh"

module kme_reuse (
    input  wire                       clk,
    input  wire                       rst_n,

    input  wire                       shift_valid,
    input  wire signed [         2:0] shift_dx,
    input  wire signed [         2:0] shift_dy,

    input  wire                       load_valid,
    input  wire                       load_qx,
    input  wire                       load_qy,
    input  wire [`KME_TILE_BITS-1:0]  load_tile,

    input  wire [               2:0]  sel_x,
    input  wire [               2:0]  sel_y,
    output wire [`KME_TILE_BITS-1:0]  out_tile
);
endmodule
