// =============================================================================
// kme_frac_bi.v : bi-prediction SATD and cost
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_bi (
    input wire clk,
    input wire rst_n,
    // Every block opens with in_first, so frame start needs no action here
    // verilator lint_off UNUSEDSIGNAL
    (* maybe_unused *) input wire job_clear,
    // verilator lint_on UNUSEDSIGNAL
    input wire prm_ten_bit,

    // Final pass of both lanes, in lockstep
    input wire                          in_valid,
    input wire                          in_first,
    input wire                          in_last,
    input wire [`KME_FRAC_INT_BITS-1:0] in_int0,
    input wire [`KME_FRAC_INT_BITS-1:0] in_int1,
    input wire [`KME_FRAC_PIX_BITS-1:0] in_cur,
    input wire [                   7:0] in_row_mask,
    input wire [`KME_FRAC_BVCOST_W-1:0] in_vcost,

    // Result of the block
    output wire                        out_valid,
    output wire [`KME_FRAC_SATD_W-1:0] out_satd,
    output wire [`KME_FRAC_COST_W-1:0] out_cost
);

  // ---------------------------------------------------------------------------
  // Widths and stages
  // ---------------------------------------------------------------------------
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam TILE_N = `KME_FRAC_TILE_N;
  localparam PIX_BITS = `KME_FRAC_PIX_BITS;
  localparam INT_W = `KME_FRAC_INT_W;
  localparam TSATD_W = `KME_FRAC_TSATD_W;
  localparam SATD_W = `KME_FRAC_SATD_W;
  localparam COST_W = `KME_FRAC_COST_W;
  localparam BVCOST_W = `KME_FRAC_BVCOST_W;
  localparam MASK_W = 8;
  localparam SUM_W = INT_W + 2;

  // Stage 0 holds the bi samples, the SATD unit answers at stage SATD_LAT
  localparam SATD_LAT = `KME_FRAC_SATD_LAT;
  localparam STAGE_N = SATD_LAT + 1;

  // Rounding and shift of (P0 + P1 + 2^(14-BD)) >> (15-BD)
  localparam [SUM_W-1:0] ROUND_8 = 64;
  localparam [SUM_W-1:0] ROUND_10 = 16;
  localparam DEPTH_8 = 8;
  localparam SHIFT_8 = 7;
  localparam SHIFT_10 = 5;
  localparam [SAMPLE_W-1:0] MAX_8 = 255;
  localparam [SAMPLE_W-1:0] MAX_10 = 1023;

  genvar k, s;

  // ---------------------------------------------------------------------------
  // Stage 0: bi samples
  // ---------------------------------------------------------------------------
  reg  [PIX_BITS-1:0] bi_reg;
  reg  [PIX_BITS-1:0] cur_reg;
  reg  [  MASK_W-1:0] mask_reg;

  wire [PIX_BITS-1:0] bi_next;
  wire [   SUM_W-1:0] round;

  assign round = prm_ten_bit ? ROUND_10 : ROUND_8;

  generate
    for (k = 0; k < TILE_N; k = k + 1) begin : g_bi
      wire [   INT_W-1:0] int0;
      wire [   INT_W-1:0] int1;
      wire [   SUM_W-1:0] sum;
      wire [   SUM_W-1:0] scaled;
      wire                below;
      wire                above_8;
      wire                above_10;
      wire [SAMPLE_W-1:0] sample;

      assign int0 = in_int0[INT_W*k+:INT_W];
      assign int1 = in_int1[INT_W*k+:INT_W];
      assign sum = {{2{int0[INT_W-1]}}, int0} + {{2{int1[INT_W-1]}}, int1} + round;

      // Arithmetic shift, so a negative sum stays negative and clips to 0
      assign scaled = prm_ten_bit ? {{SHIFT_10{sum[SUM_W-1]}}, sum[SUM_W-1:SHIFT_10]} :
                                    {{SHIFT_8{sum[SUM_W-1]}}, sum[SUM_W-1:SHIFT_8]};
      assign below = scaled[SUM_W-1];
      assign above_8 = |scaled[SUM_W-2:DEPTH_8];
      assign above_10 = |scaled[SUM_W-2:SAMPLE_W];
      assign sample = below                     ? {SAMPLE_W{1'b0}} :
                      prm_ten_bit && above_10   ? MAX_10 :
                      !prm_ten_bit && above_8   ? MAX_8 :
                                                  scaled[SAMPLE_W-1:0];

      assign bi_next[SAMPLE_W*k+:SAMPLE_W] = sample;
    end
  endgenerate

  always @(posedge clk) begin
    if (in_valid) begin
      bi_reg   <= bi_next;
      cur_reg  <= in_cur;
      mask_reg <= in_row_mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Tile flags and vector cost, stages 0 to SATD_LAT
  // ---------------------------------------------------------------------------
  reg                        valid_reg;
  reg [         STAGE_N-1:0] first_pipe_reg;
  reg [         STAGE_N-1:0] last_pipe_reg;
  reg [STAGE_N*BVCOST_W-1:0] vcost_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= 1'b0;
      first_pipe_reg <= {STAGE_N{1'b0}};
      last_pipe_reg  <= {STAGE_N{1'b0}};
    end else begin
      valid_reg      <= in_valid;
      first_pipe_reg <= {first_pipe_reg[STAGE_N-2:0], in_valid && in_first};
      last_pipe_reg  <= {last_pipe_reg[STAGE_N-2:0], in_valid && in_last};
    end
  end

  // The vector cost is taken with the last tile only
  always @(posedge clk) begin
    if (in_valid && in_last) begin
      vcost_pipe_reg[0+:BVCOST_W] <= in_vcost;
    end
  end

  generate
    for (s = 1; s < STAGE_N; s = s + 1) begin : g_vcost
      always @(posedge clk) begin
        if (last_pipe_reg[s-1]) begin
          vcost_pipe_reg[BVCOST_W*s+:BVCOST_W] <= vcost_pipe_reg[BVCOST_W*(s-1)+:BVCOST_W];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // SATD of the bi prediction
  // ---------------------------------------------------------------------------
  wire               satd_valid;
  wire [TSATD_W-1:0] satd_tile;

  kme_frac_satd u_satd (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (valid_reg),
      .in_cur     (cur_reg),
      .in_pred    (bi_reg),
      .in_row_mask(mask_reg),
      .out_valid  (satd_valid),
      .out_satd   (satd_tile)
  );

  // ---------------------------------------------------------------------------
  // Accumulation and cost
  // ---------------------------------------------------------------------------
  reg                 out_valid_reg;
  reg  [  SATD_W-1:0] acc_reg;
  reg  [  SATD_W-1:0] out_satd_reg;
  reg  [  COST_W-1:0] out_cost_reg;

  wire                first_tail;
  wire                last_tail;
  wire [BVCOST_W-1:0] vcost_tail;
  wire [  SATD_W-1:0] acc_base;
  wire [  SATD_W-1:0] acc_next;
  wire [  COST_W-1:0] cost_next;

  assign first_tail = first_pipe_reg[SATD_LAT];
  assign last_tail = last_pipe_reg[SATD_LAT];
  assign vcost_tail = vcost_pipe_reg[BVCOST_W*SATD_LAT+:BVCOST_W];
  assign acc_base = first_tail ? {SATD_W{1'b0}} : acc_reg;
  assign acc_next = acc_base + {{(SATD_W - TSATD_W) {1'b0}}, satd_tile};
  assign cost_next = {{(COST_W - SATD_W) {1'b0}}, acc_next} +
                     {{(COST_W - BVCOST_W) {1'b0}}, vcost_tail};

  always @(posedge clk) begin
    if (satd_valid) begin
      acc_reg <= acc_next;
    end
    if (satd_valid && last_tail) begin
      out_satd_reg <= acc_next;
      out_cost_reg <= cost_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= satd_valid && last_tail;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_satd  = out_satd_reg;
  assign out_cost  = out_cost_reg;

endmodule
