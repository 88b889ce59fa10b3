// =============================================================================
// kme_search_ctx_geom.v : block origin, window words and edge masks
// =============================================================================
`include "kme_defs.vh"

module kme_search_ctx_geom #(
    parameter SW = 14
) (
    input wire clk,

    // Job parameters
    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire [    `KME_RX_W-1:0] prm_range_x,

    // Block of the search
    input wire       load,
    input wire [7:0] tile_col,
    input wire [7:0] tile_row,

    output wire [         SW-1:0] base_x,
    output wire [  `KME_YE_W-1:0] base_y,
    output wire [`KME_WORD_W-1:0] word_lo,
    output wire [`KME_WORD_W-1:0] word_hi,
    output wire [           15:0] col_valid,
    output wire [           15:0] row_valid,
    output wire [            1:0] tiles_x,
    output wire [            1:0] tiles_y
);

  function [15:0] thermometer;
    input [3:0] remain;
    begin
      thermometer = ~(16'hFFFF << remain);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Block span
  // ---------------------------------------------------------------------------
  // An 8x8 block is searched as the aligned 16x16 tile that holds it, so the
  // window and the masks are taken from the tile origin.
  wire [            11:0] tile_x = {tile_col, 4'd0};
  wire [            11:0] tile_y = {tile_row, 4'd0};
  wire [`KME_WIDTH_W-1:0] remain_x = prm_width - {1'b0, tile_x};
  wire [`KME_WIDTH_W-1:0] remain_y = {1'b0, prm_height} - {1'b0, tile_y};
  reg  [             1:0] span_tiles;
  reg  [             5:0] span_last;

  always @* begin
    case (prm_block)
      `KME_BLK_32: begin
        span_tiles = 2'd1;
        span_last  = 6'd31;
      end
      `KME_BLK_64: begin
        span_tiles = 2'd3;
        span_last  = 6'd63;
      end
      default: begin
        span_tiles = 2'd0;
        span_last  = 6'd15;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // These load in every cycle while the context waits for its current tile
  // and predictor answer, which takes at least three cycles after dispatch.
  // Values built on the origin and the remainders settle one cycle later.
  reg  [          SW-1:0] base_x_reg;
  reg  [   `KME_YE_W-1:0] base_y_reg;
  reg  [`KME_WIDTH_W-1:0] remain_x_reg;
  reg  [`KME_WIDTH_W-1:0] remain_y_reg;
  reg  [ `KME_WORD_W-1:0] word_lo_reg;
  reg  [ `KME_WORD_W-1:0] word_hi_reg;
  reg  [            15:0] col_valid_reg;
  reg  [            15:0] row_valid_reg;
  reg  [             1:0] tiles_x_reg;
  reg  [             1:0] tiles_y_reg;

  // Only the word index of the window edges is kept
  // verilator lint_off UNUSEDSIGNAL
  wire [          SW-1:0] range_x_wide = {{(SW - `KME_RX_W) {1'b0}}, prm_range_x};
  wire [          SW-1:0] span_last_wide = {{(SW - 6) {1'b0}}, span_last};
  wire [          SW-1:0] window_lo_x = base_x_reg - range_x_wide;
  wire [          SW-1:0] window_hi_x = base_x_reg + range_x_wide + span_last_wide;
  // verilator lint_on UNUSEDSIGNAL

  // Last tile column and row of the block inside the picture, and the
  // sample masks of that tile. Every earlier tile is wholly inside.
  wire                    span_x_inside = (remain_x_reg > {{(`KME_WIDTH_W - 6) {1'b0}}, span_last});
  wire                    span_y_inside = (remain_y_reg > {{(`KME_WIDTH_W - 6) {1'b0}}, span_last});
  // Only the tile index of the last sample is kept
  // verilator lint_off UNUSEDSIGNAL
  wire [             5:0] remain_x_less = remain_x_reg[5:0] - 6'd1;
  wire [             5:0] remain_y_less = remain_y_reg[5:0] - 6'd1;
  // verilator lint_on UNUSEDSIGNAL
  wire [             1:0] last_tile_x = span_x_inside ? span_tiles : remain_x_less[5:4];
  wire [             1:0] last_tile_y = span_y_inside ? span_tiles : remain_y_less[5:4];
  wire                    cols_full = span_x_inside || (remain_x_reg[3:0] == 4'd0);
  wire                    rows_full = span_y_inside || (remain_y_reg[3:0] == 4'd0);
  wire [            15:0] last_cols = cols_full ? 16'hFFFF : thermometer(remain_x_reg[3:0]);
  wire [            15:0] last_rows = rows_full ? 16'hFFFF : thermometer(remain_y_reg[3:0]);

  always @(posedge clk) begin
    if (load) begin
      base_x_reg    <= {2'b00, tile_x} + `KME_COORD_OFS;
      base_y_reg    <= {1'b0, tile_y} + `KME_COORD_OFS;
      remain_x_reg  <= remain_x;
      remain_y_reg  <= remain_y;
      word_lo_reg   <= window_lo_x[SW-2:4];
      word_hi_reg   <= window_hi_x[SW-2:4];
      col_valid_reg <= last_cols;
      row_valid_reg <= last_rows;
      tiles_x_reg   <= last_tile_x;
      tiles_y_reg   <= last_tile_y;
    end
  end

  assign base_x    = base_x_reg;
  assign base_y    = base_y_reg;
  assign word_lo   = word_lo_reg;
  assign word_hi   = word_hi_reg;
  assign col_valid = col_valid_reg;
  assign row_valid = row_valid_reg;
  assign tiles_x   = tiles_x_reg;
  assign tiles_y   = tiles_y_reg;

endmodule
