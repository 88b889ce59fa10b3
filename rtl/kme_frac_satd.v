// =============================================================================
// kme_frac_satd.v : 8x8 Hadamard SATD of one tile
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_satd (
    input wire clk,
    input wire rst_n,

    // Current and predicted tile, one per cycle
    input wire                          in_valid,
    input wire [`KME_FRAC_PIX_BITS-1:0] in_cur,
    input wire [`KME_FRAC_PIX_BITS-1:0] in_pred,
    input wire [                   7:0] in_row_mask,

    // (S + 2) >> 2 of the tile, KME_FRAC_SATD_LAT cycles later
    output wire                         out_valid,
    output wire [`KME_FRAC_TSATD_W-1:0] out_satd
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam TILE_DIM = `KME_FRAC_TILE_DIM;
  localparam TILE_N = `KME_FRAC_TILE_N;
  localparam TSATD_W = `KME_FRAC_TSATD_W;
  localparam DIFF_W = SAMPLE_W + 1;
  localparam ROW_W = DIFF_W + 3;
  localparam COEF_W = ROW_W + 3;
  localparam MAG_W = COEF_W - 1;
  localparam SUM_W = 19;
  localparam PART_N = 16;
  localparam STAGE_N = 4;

  // Rounding of (S + 2) >> 2
  localparam [SUM_W-1:0] ROUND = 19'd2;

  genvar i, j, n;

  // Two 3:2 layers, four rows in and {carry, sum} out
  function [2*SUM_W-1:0] compress;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] e;
    input [SUM_W-1:0] d;
    reg [SUM_W-1:0] part_sum;
    reg [SUM_W-1:0] part_carry;
    begin
      part_sum = a ^ b ^ e;
      part_carry = ((a & b) | (a & e) | (b & e)) << 1;
      compress = {
        ((part_sum & part_carry) | (part_sum & d) | (part_carry & d)) << 1,
        part_sum ^ part_carry ^ d
      };
    end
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
  // Stage 1: masked differences and row transforms
  // ---------------------------------------------------------------------------
  reg  [TILE_N*ROW_W-1:0] row_reg;
  wire [TILE_N*ROW_W-1:0] row_next;

  generate
    for (i = 0; i < TILE_DIM; i = i + 1) begin : g_row
      wire [TILE_DIM*DIFF_W-1:0] diff;

      for (j = 0; j < TILE_DIM; j = j + 1) begin : g_diff
        wire [SAMPLE_W-1:0] cur_sample;
        wire [SAMPLE_W-1:0] pred_sample;

        assign cur_sample = in_cur[SAMPLE_W*(TILE_DIM*i+j)+:SAMPLE_W];
        assign pred_sample = in_pred[SAMPLE_W*(TILE_DIM*i+j)+:SAMPLE_W];
        assign diff[DIFF_W*j+:DIFF_W] = in_row_mask[i] ?
            {1'b0, cur_sample} - {1'b0, pred_sample} : {DIFF_W{1'b0}};
      end

      kme_frac_hadamard8 #(
          .IN_W(DIFF_W)
      ) u_row (
          .in_x (diff),
          .out_y(row_next[ROW_W*TILE_DIM*i+:ROW_W*TILE_DIM])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (in_valid) begin
      row_reg <= row_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: column transforms
  // ---------------------------------------------------------------------------
  reg  [TILE_N*COEF_W-1:0] coef_reg;
  wire [TILE_N*COEF_W-1:0] coef_next;

  generate
    for (j = 0; j < TILE_DIM; j = j + 1) begin : g_col
      wire [ TILE_DIM*ROW_W-1:0] column;
      wire [TILE_DIM*COEF_W-1:0] result;

      for (i = 0; i < TILE_DIM; i = i + 1) begin : g_pick
        assign column[ROW_W*i+:ROW_W] = row_reg[ROW_W*(TILE_DIM*i+j)+:ROW_W];
        assign coef_next[COEF_W*(TILE_DIM*i+j)+:COEF_W] = result[COEF_W*i+:COEF_W];
      end

      kme_frac_hadamard8 #(
          .IN_W(ROW_W)
      ) u_col (
          .in_x (column),
          .out_y(result)
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_pipe_reg[0]) begin
      coef_reg <= coef_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: magnitudes and two compressor levels, 64 rows to 16
  // ---------------------------------------------------------------------------
  // A magnitude is at most 64 * 1023 = 65472, so it fits 16 bits.
  wire [TILE_N*SUM_W-1:0] magnitude;
  wire [(TILE_N/2)*SUM_W-1:0] level1;
  wire [PART_N*SUM_W-1:0] part_next;

  generate
    for (n = 0; n < TILE_N; n = n + 1) begin : g_mag
      wire [COEF_W-1:0] coef;
      wire [COEF_W-1:0] flipped;
      // verilator lint_off UNUSEDSIGNAL
      wire [COEF_W-1:0] absolute;
      // verilator lint_on UNUSEDSIGNAL

      assign coef = coef_reg[COEF_W*n+:COEF_W];
      assign flipped = coef ^ {COEF_W{coef[COEF_W-1]}};
      assign absolute = flipped + {{(COEF_W - 1) {1'b0}}, coef[COEF_W-1]};
      assign magnitude[SUM_W*n+:SUM_W] = {{(SUM_W - MAG_W) {1'b0}}, absolute[MAG_W-1:0]};
    end

    for (n = 0; n < TILE_N / 4; n = n + 1) begin : g_level1
      assign level1[2*SUM_W*n+:2*SUM_W] = compress(
          magnitude[SUM_W*(4*n)+:SUM_W],
          magnitude[SUM_W*(4*n+1)+:SUM_W],
          magnitude[SUM_W*(4*n+2)+:SUM_W],
          magnitude[SUM_W*(4*n+3)+:SUM_W]
      );
    end

    for (n = 0; n < TILE_N / 8; n = n + 1) begin : g_level2
      assign part_next[2*SUM_W*n+:2*SUM_W] = compress(
          level1[SUM_W*(4*n)+:SUM_W],
          level1[SUM_W*(4*n+1)+:SUM_W],
          level1[SUM_W*(4*n+2)+:SUM_W],
          level1[SUM_W*(4*n+3)+:SUM_W]
      );
    end
  endgenerate

  reg [PART_N*SUM_W-1:0] part_reg;

  always @(posedge clk) begin
    if (valid_pipe_reg[1]) begin
      part_reg <= part_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: last compressor levels, rounding and the final add
  // ---------------------------------------------------------------------------
  // S is at most 523,776, so 19 bits hold every partial sum.
  wire [8*SUM_W-1:0] level3;
  wire [4*SUM_W-1:0] level4;
  wire [2*SUM_W-1:0] level5;
  wire [  SUM_W-1:0] round_sum;
  wire [  SUM_W-1:0] round_carry;
  // verilator lint_off UNUSEDSIGNAL
  wire [  SUM_W-1:0] total;
  // verilator lint_on UNUSEDSIGNAL

  generate
    for (n = 0; n < 4; n = n + 1) begin : g_level3
      assign level3[2*SUM_W*n+:2*SUM_W] = compress(
          part_reg[SUM_W*(4*n)+:SUM_W],
          part_reg[SUM_W*(4*n+1)+:SUM_W],
          part_reg[SUM_W*(4*n+2)+:SUM_W],
          part_reg[SUM_W*(4*n+3)+:SUM_W]
      );
    end

    for (n = 0; n < 2; n = n + 1) begin : g_level4
      assign level4[2*SUM_W*n+:2*SUM_W] = compress(
          level3[SUM_W*(4*n)+:SUM_W],
          level3[SUM_W*(4*n+1)+:SUM_W],
          level3[SUM_W*(4*n+2)+:SUM_W],
          level3[SUM_W*(4*n+3)+:SUM_W]
      );
    end
  endgenerate

  assign level5 = compress(
      level4[0+:SUM_W], level4[SUM_W+:SUM_W], level4[2*SUM_W+:SUM_W], level4[3*SUM_W+:SUM_W]
  );
  assign round_sum = level5[0+:SUM_W] ^ level5[SUM_W+:SUM_W] ^ ROUND;
  assign round_carry = ((level5[0+:SUM_W] & level5[SUM_W+:SUM_W]) |
                        (level5[0+:SUM_W] & ROUND) |
                        (level5[SUM_W+:SUM_W] & ROUND)) << 1;
  assign total = round_sum + round_carry;

  reg [TSATD_W-1:0] satd_reg;

  always @(posedge clk) begin
    if (valid_pipe_reg[2]) begin
      satd_reg <= total[SUM_W-1:2];
    end
  end

  assign out_valid = valid_pipe_reg[STAGE_N-1];
  assign out_satd  = satd_reg;

endmodule
