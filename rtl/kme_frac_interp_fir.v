// =============================================================================
// kme_frac_interp_fir.v : 8-tap luma filter to carry-save form
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_interp_fir #(
    parameter IN_W  = 11,
    parameter SUM_W = 18
) (
    input wire              mode_half,
    input wire              mode_copy,
    input wire [8*IN_W-1:0] in_taps,

    output wire [SUM_W-1:0] out_sum,
    output wire [SUM_W-1:0] out_carry
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam TAP_N = `KME_FRAC_TILE_DIM;
  localparam ROW_N = 16;
  localparam EXT_W = SUM_W - IN_W;

  genvar k;

  // Every inverted row owes a +1, collected in one constant row. The quarter
  // phase inverts row 6 as well, the half phase does not.
  localparam [SUM_W-1:0] OWED_QUARTER = 10;
  localparam [SUM_W-1:0] OWED_HALF = 9;

  function [SUM_W-1:0] csa_sum;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    csa_sum = a ^ b ^ c;
  endfunction

  function [SUM_W-1:0] csa_carry;
    input [SUM_W-1:0] a;
    input [SUM_W-1:0] b;
    input [SUM_W-1:0] c;
    csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Taps, sign extended
  // ---------------------------------------------------------------------------
  // In copy mode every tap but the centre is forced to zero, so the sum is
  // 64 times tap 3.
  wire [TAP_N*SUM_W-1:0] tap;
  wire [TAP_N*SUM_W-1:0] gated;

  generate
    for (k = 0; k < TAP_N; k = k + 1) begin : g_tap
      wire [IN_W-1:0] sample;

      assign sample = in_taps[IN_W*k+:IN_W];
      assign tap[SUM_W*k+:SUM_W] = {{EXT_W{sample[IN_W-1]}}, sample};
      assign gated[SUM_W*k+:SUM_W] = (mode_copy && k != 3) ? {SUM_W{1'b0}} : tap[SUM_W*k+:SUM_W];
    end
  endgenerate

  wire [      SUM_W-1:0] x0 = gated[0*SUM_W+:SUM_W];
  wire [      SUM_W-1:0] x1 = gated[1*SUM_W+:SUM_W];
  wire [      SUM_W-1:0] x2 = gated[2*SUM_W+:SUM_W];
  wire [      SUM_W-1:0] x3 = gated[3*SUM_W+:SUM_W];
  wire [      SUM_W-1:0] x4 = gated[4*SUM_W+:SUM_W];
  wire [      SUM_W-1:0] x5 = gated[5*SUM_W+:SUM_W];
  wire [      SUM_W-1:0] x6 = gated[6*SUM_W+:SUM_W];
  wire [      SUM_W-1:0] x7 = gated[7*SUM_W+:SUM_W];
  wire [      SUM_W-1:0] zero = {SUM_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Shift-add terms
  // ---------------------------------------------------------------------------
  // Quarter phase: -1, 4, -10, 58, 17, -5, 1, 0 as
  //   -x0 + 4x1 - 8x2 - 2x2 + 64x3 - 4x3 - 2x3 + 16x4 + x4 - 4x5 - x5 + x6
  // Half phase: -1, 4, -11, 40, 40, -11, 4, -1 as
  //   -x0 + 4x1 - 8x2 - 2x2 - x2 + 32x3 + 8x3 + 32x4 + 8x4 - 8x5 - x5 - 2x5
  //   + 4x6 - x7
  // A negative term is the inverted value; its +1 is in the constant row.
  wire [ROW_N*SUM_W-1:0] rows;
  wire [      SUM_W-1:0] term_x3_mid;

  assign term_x3_mid = mode_half ? (x3 << 3) : mode_copy ? {SUM_W{1'b1}} : ~(x3 << 2);

  assign rows[0*SUM_W+:SUM_W] = ~x0;
  assign rows[1*SUM_W+:SUM_W] = x1 << 2;
  assign rows[2*SUM_W+:SUM_W] = ~(x2 << 3);
  assign rows[3*SUM_W+:SUM_W] = ~(x2 << 1);
  assign rows[4*SUM_W+:SUM_W] = ~(mode_half ? x2 : zero);
  assign rows[5*SUM_W+:SUM_W] = mode_half ? (x3 << 5) : (x3 << 6);
  assign rows[6*SUM_W+:SUM_W] = term_x3_mid;
  assign rows[7*SUM_W+:SUM_W] = ~((mode_half || mode_copy) ? zero : (x3 << 1));
  assign rows[8*SUM_W+:SUM_W] = mode_half ? (x4 << 5) : (x4 << 4);
  assign rows[9*SUM_W+:SUM_W] = mode_half ? (x4 << 3) : x4;
  assign rows[10*SUM_W+:SUM_W] = ~(mode_half ? (x5 << 3) : (x5 << 2));
  assign rows[11*SUM_W+:SUM_W] = ~x5;
  assign rows[12*SUM_W+:SUM_W] = ~(mode_half ? (x5 << 1) : zero);
  assign rows[13*SUM_W+:SUM_W] = mode_half ? (x6 << 2) : x6;
  assign rows[14*SUM_W+:SUM_W] = ~(mode_half ? x7 : zero);
  assign rows[15*SUM_W+:SUM_W] = mode_half ? OWED_HALF : OWED_QUARTER;

  // ---------------------------------------------------------------------------
  // 4:2 compressor tree, 16 rows to 2
  // ---------------------------------------------------------------------------
  wire [8*SUM_W-1:0] level1;
  wire [4*SUM_W-1:0] level2;

  generate
    for (k = 0; k < 4; k = k + 1) begin : g_level1
      wire [SUM_W-1:0] part_sum;
      wire [SUM_W-1:0] part_carry;

      assign part_sum = csa_sum(
          rows[SUM_W*(4*k)+:SUM_W], rows[SUM_W*(4*k+1)+:SUM_W], rows[SUM_W*(4*k+2)+:SUM_W]
      );
      assign part_carry = csa_carry(
          rows[SUM_W*(4*k)+:SUM_W], rows[SUM_W*(4*k+1)+:SUM_W], rows[SUM_W*(4*k+2)+:SUM_W]
      );
      assign level1[SUM_W*(2*k)+:SUM_W] = csa_sum(part_sum, part_carry, rows[SUM_W*(4*k+3)+:SUM_W]);
      assign level1[SUM_W*(2*k+1)+:SUM_W] = csa_carry(
          part_sum, part_carry, rows[SUM_W*(4*k+3)+:SUM_W]
      );
    end

    for (k = 0; k < 2; k = k + 1) begin : g_level2
      wire [SUM_W-1:0] part_sum;
      wire [SUM_W-1:0] part_carry;

      assign part_sum = csa_sum(
          level1[SUM_W*(4*k)+:SUM_W], level1[SUM_W*(4*k+1)+:SUM_W], level1[SUM_W*(4*k+2)+:SUM_W]
      );
      assign part_carry = csa_carry(
          level1[SUM_W*(4*k)+:SUM_W], level1[SUM_W*(4*k+1)+:SUM_W], level1[SUM_W*(4*k+2)+:SUM_W]
      );
      assign level2[SUM_W*(2*k)+:SUM_W] = csa_sum(
          part_sum, part_carry, level1[SUM_W*(4*k+3)+:SUM_W]
      );
      assign level2[SUM_W*(2*k+1)+:SUM_W] = csa_carry(
          part_sum, part_carry, level1[SUM_W*(4*k+3)+:SUM_W]
      );
    end
  endgenerate

  wire [SUM_W-1:0] last_sum;
  wire [SUM_W-1:0] last_carry;

  assign last_sum = csa_sum(level2[0+:SUM_W], level2[SUM_W+:SUM_W], level2[2*SUM_W+:SUM_W]);
  assign last_carry = csa_carry(level2[0+:SUM_W], level2[SUM_W+:SUM_W], level2[2*SUM_W+:SUM_W]);
  assign out_sum = csa_sum(last_sum, last_carry, level2[3*SUM_W+:SUM_W]);
  assign out_carry = csa_carry(last_sum, last_carry, level2[3*SUM_W+:SUM_W]);

endmodule
