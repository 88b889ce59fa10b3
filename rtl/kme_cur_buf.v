// =============================================================================
// kme_cur_buf.v : current CTU buffer, four slots
// =============================================================================
`include "kme_defs.vh"

module kme_cur_buf (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      job_clear,

    // Landing writes from the fetch engine
    input  wire                      wr_valid,
    output wire                      wr_ready,
    input  wire [               1:0] wr_slot,
    input  wire [               5:0] wr_row,
    input  wire [               1:0] wr_tcol,
    input  wire [               1:0] wr_en,
    input  wire [ `KME_PAIR_BITS-1:0] wr_data,

    // Slot ownership
    input  wire                      fill_done,
    input  wire [               1:0] fill_slot,
    input  wire                      release_valid,
    input  wire [               1:0] release_slot,
    output wire [               3:0] slot_full,

    // Tile reads from the search controller
    input  wire                      rd_valid,
    output wire                      rd_ready,
    input  wire [               1:0] rd_slot,
    input  wire [               1:0] rd_trow,
    input  wire [               1:0] rd_tcol,
    input  wire [    `KME_TAG_W-1:0] rd_tag,
    output wire                      rs_valid,
    output wire [    `KME_TAG_W-1:0] rs_tag,
    output wire [ `KME_TILE_BITS-1:0] rs_tile
);
endmodule
