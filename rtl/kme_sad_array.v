// =============================================================================
// kme_sad_array.v : 16x16 SAD tree with accumulation and cost add
// =============================================================================
`include "kme_defs.vh"

module kme_sad_array (
    input wire clk,
    input wire rst_n,

    input wire                      in_valid,
    input wire                      in_first,
    input wire                      in_last,
    input wire [`KME_TILE_BITS-1:0] in_cur,
    input wire [`KME_TILE_BITS-1:0] in_ref,
    input wire [   `KME_TILE_N-1:0] in_mask,
    input wire                      in_quad_en,
    input wire [               1:0] in_quad,
    input wire [  `KME_VCOST_W-1:0] in_vcost,
    input wire [    `KME_TAG_W-1:0] in_tag,

    output wire                   out_valid,
    output wire [ `KME_TAG_W-1:0] out_tag,
    output wire [ `KME_SAD_W-1:0] out_sad,
    output wire [`KME_COST_W-1:0] out_cost
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam TILE_DIM = `KME_TILE_DIM;
  localparam TILE_N = `KME_TILE_N;
  localparam GROUP_DIM = 4;
  localparam GROUP_ROWS = TILE_DIM / GROUP_DIM;
  localparam GROUP_N = GROUP_ROWS * GROUP_ROWS;
  localparam ROW_N = GROUP_N * GROUP_DIM;
  localparam QUAD_N = 4;
  localparam ROW_SUM_W = SAMPLE_W + 2;
  localparam GROUP_SUM_W = SAMPLE_W + 4;
  localparam QUAD_SUM_W = SAMPLE_W + 6;
  localparam TILE_SUM_W = SAMPLE_W + 8;
  localparam SAD_W = `KME_SAD_W;
  localparam COST_W = `KME_COST_W;
  localparam VCOST_W = `KME_VCOST_W;
  localparam TAG_W = `KME_TAG_W;
  localparam STAGE_N = 5;

  // Side information travelling with a tile: quad_en, quad, vcost, tag
  localparam SIDE_W = 1 + 2 + VCOST_W + TAG_W;
  localparam SIDE_TAG = 0;
  localparam SIDE_VCOST = TAG_W;
  localparam SIDE_QUAD = TAG_W + VCOST_W;
  localparam SIDE_QUAD_EN = TAG_W + VCOST_W + 2;

  genvar gy, gx, k, s, q;

  // ---------------------------------------------------------------------------
  // Control pipeline, stages 1 to 5
  // ---------------------------------------------------------------------------
  reg  [       STAGE_N-1:0] valid_pipe_reg;
  reg  [       STAGE_N-1:0] first_pipe_reg;
  reg  [       STAGE_N-1:0] last_pipe_reg;
  reg  [STAGE_N*SIDE_W-1:0] side_pipe_reg;

  wire [        SIDE_W-1:0] side_in;

  assign side_in = {in_quad_en, in_quad, in_vcost, in_tag};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {STAGE_N{1'b0}};
      first_pipe_reg <= {STAGE_N{1'b0}};
      last_pipe_reg  <= {STAGE_N{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[STAGE_N-2:0], in_valid};
      first_pipe_reg <= {first_pipe_reg[STAGE_N-2:0], in_valid & in_first};
      last_pipe_reg  <= {last_pipe_reg[STAGE_N-2:0], in_valid & in_last};
    end
  end

  // Stage s holds its side information at bits SIDE_W*(s-1)
  always @(posedge clk) begin
    if (in_valid) begin
      side_pipe_reg[0+:SIDE_W] <= side_in;
    end
  end

  generate
    for (s = 1; s < STAGE_N; s = s + 1) begin : g_side
      always @(posedge clk) begin
        if (valid_pipe_reg[s-1]) begin
          side_pipe_reg[SIDE_W*s+:SIDE_W] <= side_pipe_reg[SIDE_W*(s-1)+:SIDE_W];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 1: masked absolute differences
  // ---------------------------------------------------------------------------
  reg  [TILE_N*SAMPLE_W-1:0] diff_reg;
  wire [TILE_N*SAMPLE_W-1:0] diff_next;

  generate
    for (s = 0; s < TILE_N; s = s + 1) begin : g_diff
      wire [SAMPLE_W-1:0] cur_sample;
      wire [SAMPLE_W-1:0] ref_sample;
      wire [  SAMPLE_W:0] forward;
      wire [SAMPLE_W-1:0] backward;

      assign cur_sample = in_cur[SAMPLE_W*s+:SAMPLE_W];
      assign ref_sample = in_ref[SAMPLE_W*s+:SAMPLE_W];
      assign forward = {1'b0, cur_sample} - {1'b0, ref_sample};
      assign backward = ref_sample - cur_sample;

      assign diff_next[SAMPLE_W*s+:SAMPLE_W] = !in_mask[s]       ? {SAMPLE_W{1'b0}} :
                                               forward[SAMPLE_W] ? backward :
                                                                   forward[SAMPLE_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    if (in_valid) begin
      diff_reg <= diff_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: row sums of four inside each 4x4 group
  // ---------------------------------------------------------------------------
  // Row sum index is 4*group + row, group index is 4*gy + gx.
  reg  [ROW_N*ROW_SUM_W-1:0] row_sum_reg;
  wire [ROW_N*ROW_SUM_W-1:0] row_sum_next;

  generate
    for (gy = 0; gy < GROUP_ROWS; gy = gy + 1) begin : g_row_y
      for (gx = 0; gx < GROUP_ROWS; gx = gx + 1) begin : g_row_x
        for (k = 0; k < GROUP_DIM; k = k + 1) begin : g_row
          localparam BASE = TILE_DIM * (GROUP_DIM * gy + k) + GROUP_DIM * gx;
          localparam SLOT = GROUP_DIM * (GROUP_ROWS * gy + gx) + k;

          wire [SAMPLE_W:0] pair_left;
          wire [SAMPLE_W:0] pair_right;

          assign pair_left = diff_reg[SAMPLE_W*BASE+:SAMPLE_W] +
                             diff_reg[SAMPLE_W*(BASE+1)+:SAMPLE_W];
          assign pair_right = diff_reg[SAMPLE_W*(BASE+2)+:SAMPLE_W] +
                              diff_reg[SAMPLE_W*(BASE+3)+:SAMPLE_W];
          assign row_sum_next[ROW_SUM_W*SLOT+:ROW_SUM_W] = pair_left + pair_right;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_pipe_reg[0]) begin
      row_sum_reg <= row_sum_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: 4x4 group sums
  // ---------------------------------------------------------------------------
  reg  [GROUP_N*GROUP_SUM_W-1:0] group_sum_reg;
  wire [GROUP_N*GROUP_SUM_W-1:0] group_sum_next;

  generate
    for (k = 0; k < GROUP_N; k = k + 1) begin : g_group
      wire [ROW_SUM_W:0] rows_top;
      wire [ROW_SUM_W:0] rows_bottom;

      assign rows_top = row_sum_reg[ROW_SUM_W*(4*k)+:ROW_SUM_W] +
                        row_sum_reg[ROW_SUM_W*(4*k+1)+:ROW_SUM_W];
      assign rows_bottom = row_sum_reg[ROW_SUM_W*(4*k+2)+:ROW_SUM_W] +
                           row_sum_reg[ROW_SUM_W*(4*k+3)+:ROW_SUM_W];
      assign group_sum_next[GROUP_SUM_W*k+:GROUP_SUM_W] = rows_top + rows_bottom;
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_pipe_reg[1]) begin
      group_sum_reg <= group_sum_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: 8x8 quadrant sums
  // ---------------------------------------------------------------------------
  // Quadrant q covers groups (2*(q>>1) + a, 2*(q&1) + b) for a, b in 0 and 1.
  reg  [QUAD_N*QUAD_SUM_W-1:0] quad_sum_reg;
  wire [QUAD_N*QUAD_SUM_W-1:0] quad_sum_next;

  generate
    for (q = 0; q < QUAD_N; q = q + 1) begin : g_quad
      localparam TOP = GROUP_ROWS * (2 * (q / 2)) + 2 * (q % 2);
      localparam BOTTOM = TOP + GROUP_ROWS;

      wire [GROUP_SUM_W:0] groups_top;
      wire [GROUP_SUM_W:0] groups_bottom;

      assign groups_top = group_sum_reg[GROUP_SUM_W*TOP+:GROUP_SUM_W] +
                          group_sum_reg[GROUP_SUM_W*(TOP+1)+:GROUP_SUM_W];
      assign groups_bottom = group_sum_reg[GROUP_SUM_W*BOTTOM+:GROUP_SUM_W] +
                             group_sum_reg[GROUP_SUM_W*(BOTTOM+1)+:GROUP_SUM_W];
      assign quad_sum_next[QUAD_SUM_W*q+:QUAD_SUM_W] = groups_top + groups_bottom;
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_pipe_reg[2]) begin
      quad_sum_reg <= quad_sum_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: tile sum and quadrant select
  // ---------------------------------------------------------------------------
  reg  [TILE_SUM_W-1:0] tile_sum_reg;
  reg  [TILE_SUM_W-1:0] tile_sum_next;

  wire [  QUAD_SUM_W:0] quads_top;
  wire [  QUAD_SUM_W:0] quads_bottom;
  wire [TILE_SUM_W-1:0] tile_total;
  wire                  quad_en_s4;
  wire [           1:0] quad_s4;

  assign quads_top = quad_sum_reg[0+:QUAD_SUM_W] + quad_sum_reg[QUAD_SUM_W+:QUAD_SUM_W];
  assign quads_bottom = quad_sum_reg[2*QUAD_SUM_W+:QUAD_SUM_W] +
                        quad_sum_reg[3*QUAD_SUM_W+:QUAD_SUM_W];
  assign tile_total = quads_top + quads_bottom;
  assign quad_en_s4 = side_pipe_reg[SIDE_W*3+SIDE_QUAD_EN];
  assign quad_s4 = side_pipe_reg[SIDE_W*3+SIDE_QUAD+:2];

  always @(*) begin
    if (quad_en_s4) begin
      case (quad_s4)
        2'd0:    tile_sum_next = {2'b00, quad_sum_reg[0+:QUAD_SUM_W]};
        2'd1:    tile_sum_next = {2'b00, quad_sum_reg[QUAD_SUM_W+:QUAD_SUM_W]};
        2'd2:    tile_sum_next = {2'b00, quad_sum_reg[2*QUAD_SUM_W+:QUAD_SUM_W]};
        default: tile_sum_next = {2'b00, quad_sum_reg[3*QUAD_SUM_W+:QUAD_SUM_W]};
      endcase
    end else begin
      tile_sum_next = tile_total;
    end
  end

  always @(posedge clk) begin
    if (valid_pipe_reg[3]) begin
      tile_sum_reg <= tile_sum_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: accumulation and cost
  // ---------------------------------------------------------------------------
  reg                out_valid_reg;
  reg  [  TAG_W-1:0] out_tag_reg;
  reg  [  SAD_W-1:0] acc_reg;
  reg  [ COST_W-1:0] cost_reg;

  wire               valid_s5;
  wire               first_s5;
  wire               last_s5;
  wire [  SAD_W-1:0] acc_base;
  wire [  SAD_W-1:0] acc_next;
  wire [ COST_W-1:0] cost_next;
  wire [VCOST_W-1:0] vcost_s5;
  wire [  TAG_W-1:0] tag_s5;

  assign valid_s5  = valid_pipe_reg[4];
  assign first_s5  = first_pipe_reg[4];
  assign last_s5   = last_pipe_reg[4];
  assign vcost_s5  = side_pipe_reg[SIDE_W*4+SIDE_VCOST+:VCOST_W];
  assign tag_s5    = side_pipe_reg[SIDE_W*4+SIDE_TAG+:TAG_W];
  assign acc_base  = first_s5 ? {SAD_W{1'b0}} : acc_reg;
  assign acc_next  = acc_base + {{(SAD_W - TILE_SUM_W) {1'b0}}, tile_sum_reg};
  assign cost_next = {1'b0, acc_next} + {{(COST_W - VCOST_W) {1'b0}}, vcost_s5};

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= last_s5;
    end
  end

  always @(posedge clk) begin
    if (valid_s5) begin
      acc_reg <= acc_next;
    end
    if (last_s5) begin
      cost_reg    <= cost_next;
      out_tag_reg <= tag_s5;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_tag   = out_tag_reg;
  assign out_sad   = acc_reg;
  assign out_cost  = cost_reg;

endmodule
