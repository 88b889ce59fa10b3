// =============================================================================
// kme_la_regs_check.v : lookahead submit check and lowres size
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_regs_check (
    input wire [    `KME_WIDTH_W-1:0] width,
    input wire [   `KME_HEIGHT_W-1:0] height,
    input wire                        ten_bit,
    input wire [  `KME_LA_REFS_W-1:0] refs,
    input wire [       `KME_RX_W-1:0] range_x,
    input wire [       `KME_RY_W-1:0] range_y,
    input wire [      `KME_CAP_W-1:0] cap,
    input wire [`KME_AXI_LIMIT_W-1:0] rd_limit,
    input wire [`KME_AXI_LIMIT_W-1:0] wr_limit,
    input wire [                 6:0] cur_base_lsbs,
    input wire [                 6:0] ref0_base_lsbs,
    input wire [                 6:0] ref1_base_lsbs,
    input wire [                 6:0] out_base_lsbs,
    input wire [                 6:0] map_base_lsbs,
    input wire [                 4:0] sum_addr_lsbs,
    input wire [ `KME_LA_PITCH_W-1:0] pic_pitch,
    input wire [ `KME_LA_PITCH_W-1:0] ref_pitch,
    input wire [ `KME_LA_PITCH_W-1:0] out_pitch,
    input wire [ `KME_LA_PITCH_W-1:0] map_pitch,

    output wire                     cfg_ok,
    output wire [ `KME_WIDTH_W-1:0] low_width,
    output wire [`KME_HEIGHT_W-1:0] low_height
);

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam [`KME_WIDTH_W-1:0] WIDTH_MIN = 13'd128;
  localparam [`KME_WIDTH_W-1:0] WIDTH_MAX = 13'd4096;
  localparam [`KME_HEIGHT_W-1:0] HEIGHT_MIN = 12'd128;
  localparam [`KME_HEIGHT_W-1:0] HEIGHT_MAX = 12'd2304;
  localparam [`KME_LA_REFS_W-1:0] REFS_MAX = 2'd2;
  localparam [`KME_RX_W-1:0] RX_MIN = 7'd8;
  localparam [`KME_RX_W-1:0] RX_MAX = 7'd64;
  localparam [`KME_RY_W-1:0] RY_MIN = 6'd8;
  localparam [`KME_RY_W-1:0] RY_MAX = 6'd32;
  localparam [`KME_CAP_W-1:0] CAP_MIN = 6'd1;
  localparam [`KME_CAP_W-1:0] CAP_MAX = 6'd32;
  localparam [`KME_AXI_LIMIT_W-1:0] LIMIT_MIN = 6'd1;
  localparam [`KME_AXI_LIMIT_W-1:0] LIMIT_MAX = 6'd32;

  // ---------------------------------------------------------------------------
  // Lowres size
  // ---------------------------------------------------------------------------
  // WL = 8 x ceil(W / 16) and HL = ceil(H / 2), from the register fields as
  // they stand, so that the pitch rules below see any width.
  // verilator lint_off UNUSEDSIGNAL
  wire [ `KME_WIDTH_W:0] width_round;
  wire [`KME_HEIGHT_W:0] height_round;
  // verilator lint_on UNUSEDSIGNAL

  assign width_round  = {1'b0, width} + 14'd15;
  assign height_round = {1'b0, height} + 13'd1;
  assign low_width    = {width_round[`KME_WIDTH_W:4], 3'd0};
  assign low_height   = height_round[`KME_HEIGHT_W:1];

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------
  wire [`KME_LA_PITCH_W-1:0] pic_bytes;
  wire [`KME_LA_PITCH_W-1:0] low_bytes;
  wire [`KME_LA_PITCH_W-1:0] map_bytes;
  wire                       has_ref;
  wire                       size_ok;
  wire                       search_ok;
  wire                       limit_ok;
  wire                       cur_ok;
  wire                       out_ok;
  wire                       map_ok;
  wire                       sum_ok;
  wire                       ref_ok;

  assign pic_bytes = ten_bit ? {2'd0, width, 1'b0} : {3'd0, width};
  assign low_bytes = ten_bit ? {2'd0, low_width, 1'b0} : {3'd0, low_width};
  assign map_bytes = {2'd0, low_width, 1'b0};
  assign has_ref = refs != 2'd0;

  assign size_ok = (width >= WIDTH_MIN) & (width <= WIDTH_MAX) & (width[2:0] == 3'd0) &
      (height >= HEIGHT_MIN) & (height <= HEIGHT_MAX);

  assign search_ok = (refs <= REFS_MAX) & (range_x >= RX_MIN) & (range_x <= RX_MAX) &
      (range_y >= RY_MIN) & (range_y <= RY_MAX) & (cap >= CAP_MIN) & (cap <= CAP_MAX);

  assign limit_ok = (rd_limit >= LIMIT_MIN) & (rd_limit <= LIMIT_MAX) & (wr_limit >= LIMIT_MIN) &
      (wr_limit <= LIMIT_MAX);

  assign cur_ok = (cur_base_lsbs == 7'd0) & (pic_pitch[6:0] == 7'd0) & (pic_pitch >= pic_bytes);
  assign out_ok = (out_base_lsbs == 7'd0) & (out_pitch[6:0] == 7'd0) & (out_pitch >= low_bytes);
  assign map_ok = (map_base_lsbs == 7'd0) & (map_pitch[6:0] == 7'd0) & (map_pitch >= map_bytes);
  assign sum_ok = sum_addr_lsbs == 5'd0;

  assign ref_ok = ~has_ref | ((ref0_base_lsbs == 7'd0) & (ref_pitch[6:0] == 7'd0) &
      (ref_pitch >= low_bytes) & ((refs != REFS_MAX) | (ref1_base_lsbs == 7'd0)));

  assign cfg_ok = size_ok & search_ok & limit_ok & cur_ok & out_ok & map_ok & sum_ok & ref_ok;

endmodule
