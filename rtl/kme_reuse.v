// =============================================================================
// kme_reuse.v : 20x20 neighborhood registers of one search context
// =============================================================================
`include "kme_defs.vh"

module kme_reuse (
    input wire clk,
    // The array holds data only and is never read before a load, so it has
    // no reset.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire              shift_valid,
    input wire signed [2:0] shift_dx,
    input wire signed [2:0] shift_dy,

    input wire                      load_valid,
    input wire                      load_qx,
    input wire                      load_qy,
    input wire [`KME_TILE_BITS-1:0] load_tile,

    input  wire [               2:0] sel_x,
    input  wire [               2:0] sel_y,
    output wire [`KME_TILE_BITS-1:0] out_tile
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam TILE_DIM = `KME_TILE_DIM;
  localparam NBHD_DIM = `KME_NBHD_DIM;
  localparam NBHD_BITS = `KME_NBHD_BITS;
  localparam TILE_BITS = `KME_TILE_BITS;
  localparam ROW_BITS = SAMPLE_W * NBHD_DIM;
  localparam TROW_BITS = SAMPLE_W * TILE_DIM;
  localparam QUAD_STEP = 4;
  localparam SPAN = 5;
  localparam REACH = 2;
  localparam CHOICE_N = 8;

  genvar r, k, qy, qx;

  // ---------------------------------------------------------------------------
  // Offsets
  // ---------------------------------------------------------------------------
  // Offsets run 0..4 for -2..2, and a shift outside -2..2 is taken as no
  // shift. Each select has eight entries, and entries past 4 repeat the
  // no-move or zero entry, so no offset reads outside the array.
  wire       shift_legal;
  wire [2:0] dx_offset;
  wire [2:0] dy_offset;

  assign shift_legal = shift_valid && (shift_dx >= -3'sd2) && (shift_dx <= 3'sd2) &&
                       (shift_dy >= -3'sd2) && (shift_dy <= 3'sd2);
  assign dx_offset = shift_legal ? $unsigned(shift_dx) + 3'd2 : 3'd2;
  assign dy_offset = shift_legal ? $unsigned(shift_dy) + 3'd2 : 3'd2;

  // ---------------------------------------------------------------------------
  // Constant masks
  // ---------------------------------------------------------------------------
  // Samples of N whose column c + dx lies inside the array
  function automatic [NBHD_BITS-1:0] column_mask;
    input integer dx;
    integer row, col;
    begin
      column_mask = {NBHD_BITS{1'b0}};
      for (row = 0; row < NBHD_DIM; row = row + 1) begin
        for (col = 0; col < NBHD_DIM; col = col + 1) begin
          if (col + dx >= 0 && col + dx < NBHD_DIM) begin
            column_mask[SAMPLE_W*(NBHD_DIM*row+col)+:SAMPLE_W] = {SAMPLE_W{1'b1}};
          end
        end
      end
    end
  endfunction

  // Samples of N whose row r + dy lies inside the array
  function automatic [NBHD_BITS-1:0] row_mask;
    input integer dy;
    integer row;
    begin
      row_mask = {NBHD_BITS{1'b0}};
      for (row = 0; row < NBHD_DIM; row = row + 1) begin
        if (row + dy >= 0 && row + dy < NBHD_DIM) begin
          row_mask[ROW_BITS*row+:ROW_BITS] = {ROW_BITS{1'b1}};
        end
      end
    end
  endfunction

  // Samples of N covered by a tile loaded at (4*qx, 4*qy)
  function automatic [NBHD_BITS-1:0] load_mask;
    input integer quarter_y;
    input integer quarter_x;
    integer row, col;
    begin
      load_mask = {NBHD_BITS{1'b0}};
      for (row = 0; row < TILE_DIM; row = row + 1) begin
        for (col = 0; col < TILE_DIM; col = col + 1) begin
          load_mask[SAMPLE_W*(NBHD_DIM*(QUAD_STEP*quarter_y+row)+QUAD_STEP*quarter_x+col)+:SAMPLE_W] =
              {SAMPLE_W{1'b1}};
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Shift
  // ---------------------------------------------------------------------------
  // Sample (r, c) sits at flat index 20*r + c. The move is done as a column
  // step by dx samples and a row step by 20*dy samples, each a 5-way select.
  // Samples whose source row or column lies outside the array, including
  // column steps that wrap across a row end, keep their old value.
  reg  [NBHD_BITS-1:0] nbhd_reg;
  wire [NBHD_BITS-1:0] column_step[0:CHOICE_N-1];
  wire [NBHD_BITS-1:0] column_keep[0:CHOICE_N-1];
  wire [NBHD_BITS-1:0] row_step   [0:CHOICE_N-1];
  wire [NBHD_BITS-1:0] row_keep   [0:CHOICE_N-1];
  wire [NBHD_BITS-1:0] across;
  wire [NBHD_BITS-1:0] moved;
  wire [NBHD_BITS-1:0] keep;
  wire [NBHD_BITS-1:0] shifted;

  generate
    for (k = 0; k < CHOICE_N; k = k + 1) begin : g_step
      if (k >= SPAN) begin : g_still
        assign column_step[k] = nbhd_reg;
        assign row_step[k]    = across;
        assign column_keep[k] = {NBHD_BITS{1'b1}};
        assign row_keep[k]    = {NBHD_BITS{1'b1}};
      end else begin : g_move
        if (k >= REACH) begin : g_ahead
          assign column_step[k] = nbhd_reg >> (SAMPLE_W * (k - REACH));
          assign row_step[k]    = across >> (ROW_BITS * (k - REACH));
        end else begin : g_behind
          assign column_step[k] = nbhd_reg << (SAMPLE_W * (REACH - k));
          assign row_step[k]    = across << (ROW_BITS * (REACH - k));
        end
        assign column_keep[k] = column_mask(k - REACH);
        assign row_keep[k]    = row_mask(k - REACH);
      end
    end
  endgenerate

  assign across  = column_step[dx_offset];
  assign moved   = row_step[dy_offset];
  assign keep    = column_keep[dx_offset] & row_keep[dy_offset];
  assign shifted = (moved & keep) | (nbhd_reg & ~keep);

  // ---------------------------------------------------------------------------
  // Load
  // ---------------------------------------------------------------------------
  // The tile is spread to the array's row pitch at the origin, then moved to
  // one of the four load positions.
  wire [NBHD_BITS-1:0] spread;
  wire [NBHD_BITS-1:0] placed    [0:3];
  wire [NBHD_BITS-1:0] load_cover[0:3];
  wire [          1:0] load_code;
  wire [NBHD_BITS-1:0] nbhd_next;

  generate
    for (r = 0; r < TILE_DIM; r = r + 1) begin : g_spread
      assign spread[ROW_BITS*r+:TROW_BITS] = load_tile[TROW_BITS*r+:TROW_BITS];
      assign spread[ROW_BITS*r+TROW_BITS+:ROW_BITS-TROW_BITS] = {(ROW_BITS - TROW_BITS) {1'b0}};
    end

    assign spread[NBHD_BITS-1:ROW_BITS*TILE_DIM] = {(NBHD_BITS - ROW_BITS * TILE_DIM) {1'b0}};

    for (qy = 0; qy < 2; qy = qy + 1) begin : g_load_y
      for (qx = 0; qx < 2; qx = qx + 1) begin : g_load_x
        assign placed[2*qy+qx] = spread << (SAMPLE_W * (NBHD_DIM * QUAD_STEP * qy + QUAD_STEP * qx));
        assign load_cover[2*qy+qx] = load_mask(qy, qx);
      end
    end
  endgenerate

  assign load_code = {load_qy, load_qx};
  assign nbhd_next = load_valid ? (placed[load_code] | (shifted & ~load_cover[load_code])) : shifted;

  always @(posedge clk) begin
    nbhd_reg <= nbhd_next;
  end

  // ---------------------------------------------------------------------------
  // Output window
  // ---------------------------------------------------------------------------
  // A 5-way column select of 16 samples in every row, then a 5-way row select
  // of the tile rows.
  localparam STRIP_BITS = TROW_BITS * NBHD_DIM;

  reg  [ TILE_BITS-1:0] out_tile_reg;
  wire [STRIP_BITS-1:0] column_view  [0:CHOICE_N-1];
  wire [STRIP_BITS-1:0] columns;
  wire [ TILE_BITS-1:0] row_view     [0:CHOICE_N-1];

  generate
    for (k = 0; k < CHOICE_N; k = k + 1) begin : g_view
      localparam integer ORIGIN = (k < SPAN) ? k : 0;

      for (r = 0; r < NBHD_DIM; r = r + 1) begin : g_strip
        assign column_view[k][TROW_BITS*r+:TROW_BITS] = nbhd_reg[ROW_BITS*r+SAMPLE_W*ORIGIN+:TROW_BITS];
      end
      for (r = 0; r < TILE_DIM; r = r + 1) begin : g_row
        assign row_view[k][TROW_BITS*r+:TROW_BITS] = columns[TROW_BITS*(r+ORIGIN)+:TROW_BITS];
      end
    end
  endgenerate

  assign columns = column_view[sel_x];

  always @(posedge clk) begin
    out_tile_reg <= row_view[sel_y];
  end

  assign out_tile = out_tile_reg;

endmodule
