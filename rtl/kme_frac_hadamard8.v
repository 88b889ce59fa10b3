// =============================================================================
// kme_frac_hadamard8.v : 8-point Walsh-Hadamard butterfly, natural order
// =============================================================================
module kme_frac_hadamard8 #(
    parameter IN_W = 11
) (
    input  wire [    8*IN_W-1:0] in_x,
    output wire [8*(IN_W+3)-1:0] out_y
);

  localparam POINT_N = 8;
  localparam W1 = IN_W + 1;
  localparam W2 = IN_W + 2;
  localparam W3 = IN_W + 3;

  genvar n;

  wire [POINT_N*W1-1:0] level1;
  wire [POINT_N*W2-1:0] level2;
  wire [POINT_N*W3-1:0] level3;

  // ---------------------------------------------------------------------------
  // Butterflies of stride 1, 2 and 4
  // ---------------------------------------------------------------------------
  // Point n pairs with n + stride when bit stride of n is clear, so output k
  // carries the sign (-1)^popcount(k & l) on input l.
  generate
    for (n = 0; n < POINT_N; n = n + 1) begin : g_level1
      wire [IN_W-1:0] low;
      wire [IN_W-1:0] high;

      assign low = in_x[IN_W*(n&~1)+:IN_W];
      assign high = in_x[IN_W*(n|1)+:IN_W];
      assign level1[W1*n+:W1] = ((n & 1) != 0) ? {low[IN_W-1], low} - {high[IN_W-1], high} :
                                                     {low[IN_W-1], low} + {high[IN_W-1], high};
    end

    for (n = 0; n < POINT_N; n = n + 1) begin : g_level2
      wire [W1-1:0] low;
      wire [W1-1:0] high;

      assign low = level1[W1*(n&~2)+:W1];
      assign high = level1[W1*(n|2)+:W1];
      assign level2[W2*n+:W2] = ((n & 2) != 0) ? {low[W1-1], low} - {high[W1-1], high} :
                                                     {low[W1-1], low} + {high[W1-1], high};
    end

    for (n = 0; n < POINT_N; n = n + 1) begin : g_level3
      wire [W2-1:0] low;
      wire [W2-1:0] high;

      assign low = level2[W2*(n&~4)+:W2];
      assign high = level2[W2*(n|4)+:W2];
      assign level3[W3*n+:W3] = ((n & 4) != 0) ? {low[W2-1], low} - {high[W2-1], high} :
                                                     {low[W2-1], low} + {high[W2-1], high};
    end
  endgenerate

  assign out_y = level3;

endmodule
