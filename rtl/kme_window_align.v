// =============================================================================
// kme_window_align.v : word select, lane shift and row rotate
// =============================================================================
`include "kme_defs.vh"

module kme_window_align (
    // Container bits 15:10 and the last container of the second word are
    // never selected.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [`KME_TILE_DIM*`KME_WORD_BITS-1:0] even_data,
    input  wire [`KME_TILE_DIM*`KME_WORD_BITS-1:0] odd_data,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                                    word_odd,
    input  wire [                             1:0] word_use,
    input  wire [                             3:0] lane_shift,
    input  wire [                             3:0] row_rotate,
    output wire [              `KME_TILE_BITS-1:0] tile
);

  localparam DIM = `KME_TILE_DIM;
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam CONT_W = `KME_CONT_W;
  localparam WORD_W = `KME_WORD_BITS;
  localparam ROW_W = DIM * SAMPLE_W;
  localparam TILE_W = DIM * ROW_W;

  // Lanes still needed after each shift stage
  localparam LANES_0 = 2 * DIM - 1;
  localparam LANES_1 = LANES_0 - 1;
  localparam LANES_2 = LANES_1 - 2;
  localparam LANES_4 = LANES_2 - 4;
  localparam LANES_8 = LANES_4 - 8;

  // ---------------------------------------------------------------------------
  // Per bank row: order words, drop unused ones, shift lanes
  // ---------------------------------------------------------------------------
  wire [TILE_W-1:0] bank_rows;

  genvar b;
  genvar j;
  generate
    for (b = 0; b < DIM; b = b + 1) begin : g_row
      wire [LANES_0*SAMPLE_W-1:0] lanes;
      wire [LANES_1*SAMPLE_W-1:0] shift_1;
      wire [LANES_2*SAMPLE_W-1:0] shift_2;
      wire [LANES_4*SAMPLE_W-1:0] shift_4;
      wire [LANES_8*SAMPLE_W-1:0] shift_8;

      for (j = 0; j < LANES_0; j = j + 1) begin : g_lane
        localparam CONT_BIT = WORD_W * b + CONT_W * (j % DIM);

        // Lanes 0 to 15 come from word w, the rest from word w + 1
        wire from_odd = (j < DIM) ? word_odd : !word_odd;
        wire used = (j < DIM) ? word_use[0] : word_use[1];
        wire [SAMPLE_W-1:0] sample = from_odd ? odd_data[CONT_BIT+:SAMPLE_W] : even_data[CONT_BIT+:SAMPLE_W];

        assign lanes[SAMPLE_W*j+:SAMPLE_W] = sample & {SAMPLE_W{used}};
      end

      assign shift_1 = lane_shift[0] ? lanes[SAMPLE_W*1+:LANES_1*SAMPLE_W] : lanes[0+:LANES_1*SAMPLE_W];
      assign shift_2 = lane_shift[1] ? shift_1[SAMPLE_W*2+:LANES_2*SAMPLE_W] : shift_1[0+:LANES_2*SAMPLE_W];
      assign shift_4 = lane_shift[2] ? shift_2[SAMPLE_W*4+:LANES_4*SAMPLE_W] : shift_2[0+:LANES_4*SAMPLE_W];
      assign shift_8 = lane_shift[3] ? shift_4[SAMPLE_W*8+:LANES_8*SAMPLE_W] : shift_4[0+:LANES_8*SAMPLE_W];

      assign bank_rows[ROW_W*b+:ROW_W] = shift_8;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Row rotate: tile row i comes from bank (row_rotate + i) mod 16
  // ---------------------------------------------------------------------------
  wire [TILE_W-1:0] rotate_1;
  wire [TILE_W-1:0] rotate_2;
  wire [TILE_W-1:0] rotate_4;
  wire [TILE_W-1:0] rotate_8;

  assign rotate_1 = row_rotate[0] ? {bank_rows[1*ROW_W-1:0], bank_rows[TILE_W-1:1*ROW_W]} : bank_rows;
  assign rotate_2 = row_rotate[1] ? {rotate_1[2*ROW_W-1:0], rotate_1[TILE_W-1:2*ROW_W]} : rotate_1;
  assign rotate_4 = row_rotate[2] ? {rotate_2[4*ROW_W-1:0], rotate_2[TILE_W-1:4*ROW_W]} : rotate_2;
  assign rotate_8 = row_rotate[3] ? {rotate_4[8*ROW_W-1:0], rotate_4[TILE_W-1:8*ROW_W]} : rotate_4;

  assign tile = rotate_8;

endmodule
