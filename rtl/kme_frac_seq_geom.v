// =============================================================================
// kme_frac_seq_geom.v : block geometry, skip margins and region bounds
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_seq_geom (
    // Job parameters
    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire [    `KME_RX_W-1:0] prm_range_x,
    input wire [    `KME_RY_W-1:0] prm_range_y,

    // Staged block and its CTU
    input wire [              11:0] blk_x,
    input wire [              11:0] blk_y,
    input wire [ 2*`KME_MV_X_W-1:0] blk_mv_x,
    input wire [ 2*`KME_MV_Y_W-1:0] blk_mv_y,
    input wire [ 2*`KME_MV_X_W-1:0] blk_pmv_x,
    input wire [ 2*`KME_MV_Y_W-1:0] blk_pmv_y,
    input wire [`KME_CTU_IDX_W-1:0] ctu_col,
    input wire [`KME_CTU_IDX_W-1:0] ctu_row,

    // Per-block values for the issue
    output wire [                     7:0] geo_ok,
    output wire [         2*`KME_XE_W+1:0] geo_ux,
    output wire [         2*`KME_YE_W-1:0] geo_uy,
    output wire [           `KME_XE_W-1:0] geo_x_lo,
    output wire [           `KME_XE_W-1:0] geo_x_hi,
    output wire [           `KME_YE_W-1:0] geo_y_lo,
    output wire [           `KME_YE_W-1:0] geo_y_hi,
    output wire [                     2:0] geo_rel_x,
    output wire [                     2:0] geo_rel_y,
    output wire [                     2:0] geo_col_last,
    output wire [                     2:0] geo_row_last,
    output wire [                     7:0] geo_mask_last,
    output wire [2*`KME_FRAC_BASE_X_W-1:0] geo_base_x,
    output wire [2*`KME_FRAC_BASE_Y_W-1:0] geo_base_y
);

  localparam XW = `KME_XE_W;
  localparam YW = `KME_YE_W;
  localparam MXW = `KME_MV_X_W;
  localparam MYW = `KME_MV_Y_W;
  localparam BXW = `KME_FRAC_BASE_X_W;
  localparam BYW = `KME_FRAC_BASE_Y_W;
  localparam MW = 10;

  // ---------------------------------------------------------------------------
  // Block size
  // ---------------------------------------------------------------------------
  reg [6:0] size;
  reg [6:0] size_last;

  always @* begin
    case (prm_block)
      `KME_BLK_8:  size = 7'd8;
      `KME_BLK_16: size = 7'd16;
      `KME_BLK_32: size = 7'd32;
      default:     size = 7'd64;
    endcase
    size_last = size - 7'd1;
  end

  // ---------------------------------------------------------------------------
  // Tiles inside the picture
  // ---------------------------------------------------------------------------
  // Width and block x are multiples of 8, so only the last tile row can be
  // cut, and it keeps height mod 8 rows.
  wire [XW-1:0] remain_x = prm_width - {1'b0, blk_x} - 1'b1;
  wire [XW-1:0] remain_y = {1'b0, prm_height} - {1'b0, blk_y} - 1'b1;
  wire          cut_x = remain_x < {6'd0, size_last};
  wire          cut_y = remain_y < {6'd0, size_last};
  wire [   2:0] span_x = cut_x ? remain_x[5:3] : size_last[5:3];
  wire [   2:0] span_y = cut_y ? remain_y[5:3] : size_last[5:3];

  assign geo_col_last  = span_x;
  assign geo_row_last  = span_y;
  assign geo_mask_last = (cut_y && prm_height[2:0] != 3'd0) ? ~(8'hFF << prm_height[2:0]) : 8'hFF;
  assign geo_rel_x     = blk_x[5:3];
  assign geo_rel_y     = blk_y[5:3];

  // ---------------------------------------------------------------------------
  // Window bounds of the region origin, extended coordinates
  // ---------------------------------------------------------------------------
  wire [XW-1:0] ctu_x = {1'b0, ctu_col, 6'd0};
  wire [YW-1:0] ctu_y = {1'b0, ctu_row, 6'd0};

  assign geo_x_lo = ctu_x + 13'd64 - {6'd0, prm_range_x};
  assign geo_x_hi = ctu_x + 13'd112 + {6'd0, prm_range_x};
  assign geo_y_lo = ctu_y + 13'd64 - {7'd0, prm_range_y};
  assign geo_y_hi = ctu_y + 13'd112 + {7'd0, prm_range_y};

  // ---------------------------------------------------------------------------
  // Per reference
  // ---------------------------------------------------------------------------
  // Room right of the block at v = 0: 64 + R - N - block offset in the CTU
  wire [MW-1:0] room_x = 10'd64 + {3'd0, prm_range_x} - {3'd0, size} - {4'd0, blk_x[5:0]};
  wire [MW-1:0] room_y = 10'd64 + {4'd0, prm_range_y} - {3'd0, size} - {4'd0, blk_y[5:0]};

  function at_least;
    input [MW-1:0] value;
    input [MW-1:0] bound;
    begin
      at_least = !value[MW-1] && (value >= bound);
    end
  endfunction

  genvar l;
  generate
    for (l = 0; l < 2; l = l + 1) begin : g_lane
      wire [MXW-1:0] mv_x = blk_mv_x[MXW*l+:MXW];
      wire [MYW-1:0] mv_y = blk_mv_y[MYW*l+:MYW];
      wire [MXW-1:0] pmv_x = blk_pmv_x[MXW*l+:MXW];
      wire [MYW-1:0] pmv_y = blk_pmv_y[MYW*l+:MYW];
      wire [ MW-1:0] wide_x = {{(MW - MXW) {mv_x[MXW-1]}}, mv_x};
      wire [ MW-1:0] wide_y = {{(MW - MYW) {mv_y[MYW-1]}}, mv_y};

      // Margins to the window edges for the whole block at the integer
      // vector. A negative offset reads 4 columns left and 3 right of the
      // integer block, a positive one 3 left and 4 right.
      wire [ MW-1:0] lo_x = {4'd0, blk_x[5:0]} + wide_x + {3'd0, prm_range_x};
      wire [ MW-1:0] hi_x = room_x - wide_x;
      wire [ MW-1:0] lo_y = {4'd0, blk_y[5:0]} + wide_y + {4'd0, prm_range_y};
      wire [ MW-1:0] hi_y = room_y - wide_y;

      // Skip margins: negative x, positive x, negative y, positive y
      assign geo_ok[4*l+0] = at_least(lo_x, 10'd4) && at_least(hi_x, 10'd3);
      assign geo_ok[4*l+1] = at_least(lo_x, 10'd3) && at_least(hi_x, 10'd4);
      assign geo_ok[4*l+2] = at_least(lo_y, 10'd4) && at_least(hi_y, 10'd3);
      assign geo_ok[4*l+3] = at_least(lo_y, 10'd3) && at_least(hi_y, 10'd4);

      // Region origin of tile 0 before the clamp: block + 64 + v - 4. In x it
      // can reach 4 columns left of extended 0, so it carries a sign bit.
      assign geo_ux[(XW+1)*l+:XW+1] = {2'b00, blk_x} + 14'd60 + {{(XW + 1 - MXW) {mv_x[MXW-1]}}, mv_x};
      assign geo_uy[YW*l+:YW] = {1'b0, blk_y} + 13'd60 + {{(YW - MYW) {mv_y[MYW-1]}}, mv_y};

      // Vector cost base, 4(v - pmv)
      wire [MXW:0] diff_x = {mv_x[MXW-1], mv_x} - {pmv_x[MXW-1], pmv_x};
      wire [MYW:0] diff_y = {mv_y[MYW-1], mv_y} - {pmv_y[MYW-1], pmv_y};
      assign geo_base_x[BXW*l+:BXW] = {diff_x, 2'b00};
      assign geo_base_y[BYW*l+:BYW] = {diff_y, 2'b00};
    end
  endgenerate

endmodule
