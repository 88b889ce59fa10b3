// =============================================================================
// kme_frac_interp.v : quarter-sample luma interpolation of one 8x8 tile
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_interp (
    input wire clk,
    input wire rst_n,
    input wire prm_ten_bit,

    // Region and phase, one tile per cycle
    input wire                       in_valid,
    input wire [ `KME_TILE_BITS-1:0] in_region,
    input wire [`KME_FRAC_SEL_W-1:0] in_sel_x,
    input wire [`KME_FRAC_SEL_W-1:0] in_sel_y,
    input wire [                1:0] in_frac_x,
    input wire [                1:0] in_frac_y,

    // Prediction, KME_FRAC_INTERP_LAT cycles later
    output wire                          out_valid,
    output wire [`KME_FRAC_INT_BITS-1:0] out_int,
    output wire [`KME_FRAC_PIX_BITS-1:0] out_uni
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam SEL_W = `KME_FRAC_SEL_W;
  localparam INT_W = `KME_FRAC_INT_W;
  localparam TILE_DIM = `KME_FRAC_TILE_DIM;
  localparam REGION_DIM = 16;
  localparam WIN_DIM = TILE_DIM + 7;
  localparam PAD_TOP = 3;
  localparam PAD_DIM = 2 * REGION_DIM;
  localparam REGION_ROW_W = REGION_DIM * SAMPLE_W;
  localparam WIN_ROW_W = WIN_DIM * SAMPLE_W;
  localparam STAGE_N = 3;

  // Filter widths: horizontal taps are zero-extended samples, vertical taps
  // are the 16-bit intermediate values A
  localparam H_IN_W = SAMPLE_W + 1;
  localparam H_SUM_W = 18;
  localparam A_W = 16;
  localparam V_SUM_W = 23;
  localparam P_LSB = 6;

  // Rounding of the uni sample, 2^(5 + shift3) added before the shift
  localparam [V_SUM_W-1:0] ROUND_8 = 23'd2048;
  localparam [V_SUM_W-1:0] ROUND_10 = 23'd512;

  genvar r, c, i, j, k;

  function [V_SUM_W-1:0] csa_sum;
    input [V_SUM_W-1:0] a;
    input [V_SUM_W-1:0] b;
    input [V_SUM_W-1:0] d;
    csa_sum = a ^ b ^ d;
  endfunction

  function [V_SUM_W-1:0] csa_carry;
    input [V_SUM_W-1:0] a;
    input [V_SUM_W-1:0] b;
    input [V_SUM_W-1:0] d;
    csa_carry = ((a & b) | (a & d) | (b & d)) << 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  reg [STAGE_N-1:0] valid_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {STAGE_N{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[STAGE_N-2:0], in_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Phase decode
  // ---------------------------------------------------------------------------
  // Phase 3 is phase 1 mirrored. The region is flipped for it here and the
  // filtered tile is flipped back after each filter, so the filters hold only
  // the quarter and half forms.
  wire             flip_x;
  wire             flip_y;
  wire [SEL_W-1:0] shift_x;
  wire [SEL_W-1:0] shift_y;

  assign flip_x  = (in_frac_x == 2'd3);
  assign flip_y  = (in_frac_y == 2'd3);
  assign shift_x = flip_x ? (in_sel_x ^ 4'd7) : in_sel_x;
  assign shift_y = flip_y ? (in_sel_y ^ 4'd7) : in_sel_y;

  // ---------------------------------------------------------------------------
  // Stage 1: region flip and window alignment
  // ---------------------------------------------------------------------------
  // Window row r and column c hold region sample (shift - 3 + r, shift - 3 + c)
  // of the flipped region. Rows and columns 3 to 10 take any shift from 0 to
  // 15 with zero fill, for the integer phase. The others serve fractional
  // phases only, whose shift is 3 or 4, so they take a 2-way select.
  wire [`KME_TILE_BITS-1:0] flip_rows;
  wire [`KME_TILE_BITS-1:0] flipped;

  generate
    for (r = 0; r < REGION_DIM; r = r + 1) begin : g_flip_row
      assign flip_rows[REGION_ROW_W*r+:REGION_ROW_W] =
          flip_y ? in_region[REGION_ROW_W*(REGION_DIM-1-r)+:REGION_ROW_W] :
                   in_region[REGION_ROW_W*r+:REGION_ROW_W];
      for (c = 0; c < REGION_DIM; c = c + 1) begin : g_flip_col
        assign flipped[SAMPLE_W*(REGION_DIM*r+c)+:SAMPLE_W] =
            flip_x ? flip_rows[SAMPLE_W*(REGION_DIM*r+REGION_DIM-1-c)+:SAMPLE_W] :
                     flip_rows[SAMPLE_W*(REGION_DIM*r+c)+:SAMPLE_W];
      end
    end
  endgenerate

  // Row alignment, logarithmic shifter over the padded region
  localparam PAD_W = PAD_DIM * REGION_ROW_W;

  wire [               PAD_W-1:0] row_pad;
  wire [               PAD_W-1:0] row_shift1;
  wire [               PAD_W-1:0] row_shift2;
  wire [               PAD_W-1:0] row_shift4;
  // Only the centre rows of the last step are used
  // verilator lint_off UNUSEDSIGNAL
  wire [               PAD_W-1:0] row_shift8;
  // verilator lint_on UNUSEDSIGNAL
  wire [WIN_DIM*REGION_ROW_W-1:0] win_rows;

  assign row_pad = {
    {((PAD_DIM - REGION_DIM - PAD_TOP) * REGION_ROW_W) {1'b0}},
    flipped,
    {(PAD_TOP * REGION_ROW_W) {1'b0}}
  };
  assign row_shift1 = shift_y[0] ? (row_pad >> REGION_ROW_W) : row_pad;
  assign row_shift2 = shift_y[1] ? (row_shift1 >> (2 * REGION_ROW_W)) : row_shift1;
  assign row_shift4 = shift_y[2] ? (row_shift2 >> (4 * REGION_ROW_W)) : row_shift2;
  assign row_shift8 = shift_y[3] ? (row_shift4 >> (8 * REGION_ROW_W)) : row_shift4;

  generate
    for (r = 0; r < WIN_DIM; r = r + 1) begin : g_win_row
      if (r >= PAD_TOP && r < PAD_TOP + TILE_DIM) begin : g_centre
        assign win_rows[REGION_ROW_W*r+:REGION_ROW_W] = row_shift8[REGION_ROW_W*r+:REGION_ROW_W];
      end else begin : g_edge
        assign win_rows[REGION_ROW_W*r+:REGION_ROW_W] =
            shift_y[0] ? flipped[REGION_ROW_W*r+:REGION_ROW_W] :
                         flipped[REGION_ROW_W*(r+1)+:REGION_ROW_W];
      end
    end
  endgenerate

  // Column alignment, the same shifter on each window row
  localparam COL_PAD_W = PAD_DIM * SAMPLE_W;

  wire [WIN_DIM*WIN_ROW_W-1:0] win_next;

  generate
    for (r = 0; r < WIN_DIM; r = r + 1) begin : g_align
      wire [REGION_ROW_W-1:0] row;
      wire [   COL_PAD_W-1:0] col_pad;
      wire [   COL_PAD_W-1:0] col_shift1;
      wire [   COL_PAD_W-1:0] col_shift2;
      wire [   COL_PAD_W-1:0] col_shift4;
      // verilator lint_off UNUSEDSIGNAL
      wire [   COL_PAD_W-1:0] col_shift8;
      // verilator lint_on UNUSEDSIGNAL

      assign row = win_rows[REGION_ROW_W*r+:REGION_ROW_W];
      assign col_pad = {
        {((PAD_DIM - REGION_DIM - PAD_TOP) * SAMPLE_W) {1'b0}}, row, {(PAD_TOP * SAMPLE_W) {1'b0}}
      };
      assign col_shift1 = shift_x[0] ? (col_pad >> SAMPLE_W) : col_pad;
      assign col_shift2 = shift_x[1] ? (col_shift1 >> (2 * SAMPLE_W)) : col_shift1;
      assign col_shift4 = shift_x[2] ? (col_shift2 >> (4 * SAMPLE_W)) : col_shift2;
      assign col_shift8 = shift_x[3] ? (col_shift4 >> (8 * SAMPLE_W)) : col_shift4;

      for (c = 0; c < WIN_DIM; c = c + 1) begin : g_col
        if (c >= PAD_TOP && c < PAD_TOP + TILE_DIM) begin : g_centre
          assign win_next[SAMPLE_W*(WIN_DIM*r+c)+:SAMPLE_W] = col_shift8[SAMPLE_W*c+:SAMPLE_W];
        end else begin : g_edge
          assign win_next[SAMPLE_W*(WIN_DIM*r+c)+:SAMPLE_W] =
              shift_x[0] ? row[SAMPLE_W*c+:SAMPLE_W] : row[SAMPLE_W*(c+1)+:SAMPLE_W];
        end
      end
    end
  endgenerate

  reg [WIN_DIM*WIN_ROW_W-1:0] win_reg;
  reg                         ten_bit_s1_reg;
  reg                         half_x_s1_reg;
  reg                         copy_x_s1_reg;
  reg                         flip_x_s1_reg;
  reg                         half_y_s1_reg;
  reg                         copy_y_s1_reg;
  reg                         flip_y_s1_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      win_reg        <= win_next;
      ten_bit_s1_reg <= prm_ten_bit;
      half_x_s1_reg  <= (in_frac_x == 2'd2);
      copy_x_s1_reg  <= (in_frac_x == 2'd0);
      flip_x_s1_reg  <= flip_x;
      half_y_s1_reg  <= (in_frac_y == 2'd2);
      copy_y_s1_reg  <= (in_frac_y == 2'd0);
      flip_y_s1_reg  <= flip_y;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: horizontal filters, 15 rows by 8 columns
  // ---------------------------------------------------------------------------
  // A = filter >> shift1. The integer phase copies 64 times the sample, which
  // the same shift turns into the sample << shift3.
  wire [WIN_DIM*TILE_DIM*A_W-1:0] inter_next;

  generate
    for (r = 0; r < WIN_DIM; r = r + 1) begin : g_hrow
      wire [TILE_DIM*A_W-1:0] filtered;

      for (j = 0; j < TILE_DIM; j = j + 1) begin : g_hcol
        wire [TILE_DIM*H_IN_W-1:0] taps;
        wire [        H_SUM_W-1:0] part_sum;
        wire [        H_SUM_W-1:0] part_carry;
        wire [        H_SUM_W-1:0] total;

        for (k = 0; k < TILE_DIM; k = k + 1) begin : g_tap
          assign taps[H_IN_W*k+:H_IN_W] = {1'b0, win_reg[SAMPLE_W*(WIN_DIM*r+j+k)+:SAMPLE_W]};
        end

        kme_frac_interp_fir #(
            .IN_W (H_IN_W),
            .SUM_W(H_SUM_W)
        ) u_fir (
            .mode_half(half_x_s1_reg),
            .mode_copy(copy_x_s1_reg),
            .in_taps  (taps),
            .out_sum  (part_sum),
            .out_carry(part_carry)
        );

        assign total = part_sum + part_carry;
        assign filtered[A_W*j+:A_W] = ten_bit_s1_reg ? total[H_SUM_W-1:2] : total[A_W-1:0];
      end

      // Columns flipped back for phase 3
      for (j = 0; j < TILE_DIM; j = j + 1) begin : g_unflip
        assign inter_next[A_W*(TILE_DIM*r+j)+:A_W] =
            flip_x_s1_reg ? filtered[A_W*(TILE_DIM-1-j)+:A_W] : filtered[A_W*j+:A_W];
      end
    end
  endgenerate

  reg [WIN_DIM*TILE_DIM*A_W-1:0] inter_reg;
  reg                            ten_bit_s2_reg;
  reg                            half_y_s2_reg;
  reg                            copy_y_s2_reg;
  reg                            flip_y_s2_reg;

  always @(posedge clk) begin
    if (valid_pipe_reg[0]) begin
      inter_reg      <= inter_next;
      ten_bit_s2_reg <= ten_bit_s1_reg;
      half_y_s2_reg  <= half_y_s1_reg;
      copy_y_s2_reg  <= copy_y_s1_reg;
      flip_y_s2_reg  <= flip_y_s1_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: vertical filters, P and the uni sample
  // ---------------------------------------------------------------------------
  // P = filter >> 6. The uni sample is taken from the same carry-save sum with
  // its rounding constant, because ((x >> 6) + 2^(s-1)) >> s equals
  // (x + 2^(5+s)) >> (6+s).
  wire [V_SUM_W-1:0] round_const;

  assign round_const = ten_bit_s2_reg ? ROUND_10 : ROUND_8;

  wire [`KME_FRAC_INT_BITS-1:0] int_tile;
  wire [`KME_FRAC_PIX_BITS-1:0] uni_tile;

  generate
    for (i = 0; i < TILE_DIM; i = i + 1) begin : g_vrow
      for (j = 0; j < TILE_DIM; j = j + 1) begin : g_vcol
        wire [TILE_DIM*A_W-1:0] taps;
        wire [     V_SUM_W-1:0] part_sum;
        wire [     V_SUM_W-1:0] part_carry;
        wire [     V_SUM_W-1:0] round_sum;
        wire [     V_SUM_W-1:0] round_carry;
        // Bits below the shifts are dropped
        // verilator lint_off UNUSEDSIGNAL
        wire [     V_SUM_W-1:0] total;
        wire [     V_SUM_W-1:0] rounded;
        // verilator lint_on UNUSEDSIGNAL
        wire                    below;
        wire                    above;
        wire [    SAMPLE_W-1:0] value;

        for (k = 0; k < TILE_DIM; k = k + 1) begin : g_tap
          assign taps[A_W*k+:A_W] = inter_reg[A_W*(TILE_DIM*(i+k)+j)+:A_W];
        end

        kme_frac_interp_fir #(
            .IN_W (A_W),
            .SUM_W(V_SUM_W)
        ) u_fir (
            .mode_half(half_y_s2_reg),
            .mode_copy(copy_y_s2_reg),
            .in_taps  (taps),
            .out_sum  (part_sum),
            .out_carry(part_carry)
        );

        assign total = part_sum + part_carry;
        assign round_sum = csa_sum(part_sum, part_carry, round_const);
        assign round_carry = csa_carry(part_sum, part_carry, round_const);
        assign rounded = round_sum + round_carry;

        // Clamp to 0 .. 2^BD - 1. At either depth bits 21:20 carry the
        // value bits at and above 2^BD.
        assign below = rounded[V_SUM_W-1];
        assign above = !below && rounded[21:20] != 2'b00;
        assign value = ten_bit_s2_reg ? rounded[19:10] : {2'b00, rounded[19:12]};

        assign int_tile[INT_W*(TILE_DIM*i+j)+:INT_W] = total[V_SUM_W-1:P_LSB];
        assign uni_tile[SAMPLE_W*(TILE_DIM*i+j)+:SAMPLE_W] =
            below ? {SAMPLE_W{1'b0}} :
            above ? (ten_bit_s2_reg ? 10'd1023 : 10'd255) : value;
      end
    end
  endgenerate

  // Rows flipped back for phase 3
  reg  [`KME_FRAC_INT_BITS-1:0] int_reg;
  reg  [`KME_FRAC_PIX_BITS-1:0] uni_reg;
  wire [`KME_FRAC_INT_BITS-1:0] int_next;
  wire [`KME_FRAC_PIX_BITS-1:0] uni_next;

  generate
    for (i = 0; i < TILE_DIM; i = i + 1) begin : g_unflip_row
      assign int_next[INT_W*TILE_DIM*i+:INT_W*TILE_DIM] =
          flip_y_s2_reg ? int_tile[INT_W*TILE_DIM*(TILE_DIM-1-i)+:INT_W*TILE_DIM] :
                          int_tile[INT_W*TILE_DIM*i+:INT_W*TILE_DIM];
      assign uni_next[SAMPLE_W*TILE_DIM*i+:SAMPLE_W*TILE_DIM] =
          flip_y_s2_reg ? uni_tile[SAMPLE_W*TILE_DIM*(TILE_DIM-1-i)+:SAMPLE_W*TILE_DIM] :
                          uni_tile[SAMPLE_W*TILE_DIM*i+:SAMPLE_W*TILE_DIM];
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_pipe_reg[1]) begin
      int_reg <= int_next;
      uni_reg <= uni_next;
    end
  end

  assign out_valid = valid_pipe_reg[STAGE_N-1];
  assign out_int   = int_reg;
  assign out_uni   = uni_reg;

endmodule
