// =============================================================================
// kme_la_intra_pred.v : intra predictions, SADs and mode choice
// =============================================================================
`include "kme_la_defs.vh"

module kme_la_intra_pred (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire prm_ten_bit,

    // One block row a cycle
    input wire                           in_valid,
    input wire                           in_first,
    input wire                           in_last,
    input wire                           in_inside,
    input wire [                    2:0] in_row,
    input wire                           in_half,
    input wire [`KME_LA_BLOCK_IDX_W-1:0] in_index,
    input wire [    8*`KME_SAMPLE_W-1:0] in_cur,
    input wire [    8*`KME_SAMPLE_W-1:0] in_left,
    input wire [    8*`KME_SAMPLE_W-1:0] in_above,
    input wire [      `KME_SAMPLE_W-1:0] in_above_right,
    input wire [      `KME_SAMPLE_W-1:0] in_below_left,
    input wire                           in_left_avail,
    input wire                           in_above_avail,
    input wire                           in_ar_avail,
    input wire                           in_bl_avail,
    input wire [                    2:0] in_left_last,

    // Result of each block
    output wire                            out_valid,
    output wire                            out_half,
    output wire [ `KME_LA_BLOCK_IDX_W-1:0] out_index,
    output wire [`KME_LA_INTRA_COST_W-1:0] out_cost,
    output wire [`KME_LA_INTRA_MODE_W-1:0] out_mode
);

  localparam SW = `KME_SAMPLE_W;
  localparam ROW_BITS = 8 * SW;
  localparam IDX_W = `KME_LA_BLOCK_IDX_W;
  localparam COST_W = `KME_LA_INTRA_COST_W;
  localparam MODE_W = `KME_LA_INTRA_MODE_W;
  localparam PART_W = `KME_LA_INTRA_PART_W;
  localparam DC_W = `KME_LA_INTRA_DC_W;
  localparam RSUM_W = `KME_LA_INTRA_RSUM_W;

  localparam [SW-1:0] MID_8 = 10'd128;
  localparam [SW-1:0] MID_10 = 10'd512;

  genvar j;

  // ---------------------------------------------------------------------------
  // Stage 1: substitution
  // ---------------------------------------------------------------------------
  // Availability leaves few patterns: the left samples are available from
  // the top down to a last row, the above row is whole or absent, and the
  // substitution order fills every gap from its nearest available sample.
  wire [      SW-1:0] mid = prm_ten_bit ? MID_10 : MID_8;
  wire [      SW-1:0] first_above = in_above[SW-1:0];
  wire [      SW-1:0] first_left = in_left[SW-1:0];
  wire [      SW-1:0] left_samples                           [0:7];
  wire [      SW-1:0] last_left = left_samples[in_left_last];
  wire [ROW_BITS-1:0] left_sub;
  wire [ROW_BITS-1:0] above_sub;
  wire [      SW-1:0] below_left_sub;
  wire [      SW-1:0] above_right_sub;

  generate
    for (j = 0; j < 8; j = j + 1) begin : g_sub
      assign left_samples[j] = in_left[j*SW+:SW];
      localparam [2:0] ROW = j;
      wire [2:0] row_clamped;
      if (j == 0) begin : g_top
        assign row_clamped = ROW;
      end else begin : g_below
        assign row_clamped = (ROW > in_left_last) ? in_left_last : ROW;
      end
      assign left_sub[j*SW+:SW] = in_left_avail ? left_samples[row_clamped] :
          in_above_avail ? first_above : mid;
      assign above_sub[j*SW+:SW] = in_above_avail ? in_above[j*SW+:SW] :
          in_left_avail ? first_left : mid;
    end
  endgenerate

  assign below_left_sub = in_bl_avail ? in_below_left : in_left_avail ? last_left :
      in_above_avail ? first_above : mid;
  assign above_right_sub = in_ar_avail ? in_above_right : above_sub[7*SW+:SW];

  reg                s1_valid_reg;
  reg                s1_first_reg;
  reg                s1_last_reg;
  reg                s1_inside_reg;
  reg [         2:0] s1_row_reg;
  reg                s1_half_reg;
  reg [   IDX_W-1:0] s1_index_reg;
  reg [ROW_BITS-1:0] s1_cur_reg;
  reg [ROW_BITS-1:0] s1_left_reg;
  reg [ROW_BITS-1:0] s1_above_reg;
  reg [      SW-1:0] s1_ar_reg;
  reg [      SW-1:0] s1_bl_reg;

  always @(posedge clk) begin
    s1_first_reg  <= in_first;
    s1_last_reg   <= in_last;
    s1_inside_reg <= in_inside;
    s1_row_reg    <= in_row;
    s1_half_reg   <= in_half;
    s1_index_reg  <= in_index;
    s1_cur_reg    <= in_cur;
    s1_left_reg   <= left_sub;
    s1_above_reg  <= above_sub;
    s1_ar_reg     <= above_right_sub;
    s1_bl_reg     <= below_left_sub;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: DC sum and planar terms
  // ---------------------------------------------------------------------------
  // Planar of row i, column j is (h_j + v_j + 8) >> 4 with
  // h_j = (7 - j) L[i] + (j + 1) AR and v_j = (7 - i) A[j] + (i + 1) BL.
  // The weights of h_j are constants and those of v_j take three bits of the
  // row, so each product is a few shifted adds.
  wire [  SW-1:0] held_left                                [0:7];
  wire [  SW-1:0] hor = held_left[s1_row_reg];
  wire [     2:0] above_weight = 3'd7 - s1_row_reg;
  wire [     3:0] below_weight = {1'b0, s1_row_reg} + 4'd1;
  wire [DC_W-1:0] dc_sum;

  function automatic [PART_W-1:0] times3(input [SW-1:0] value, input [2:0] weight);
    times3 = (weight[0] ? {{(PART_W - SW) {1'b0}}, value} : {PART_W{1'b0}}) +
        (weight[1] ? {{(PART_W - SW - 1) {1'b0}}, value, 1'b0} : {PART_W{1'b0}}) +
        (weight[2] ? {{(PART_W - SW - 2) {1'b0}}, value, 2'b0} : {PART_W{1'b0}});
  endfunction

  function automatic [PART_W-1:0] times4(input [SW-1:0] value, input [3:0] weight);
    times4 = times3(value, weight[2:0]) +
        (weight[3] ? {{(PART_W - SW - 3) {1'b0}}, value, 3'b0} : {PART_W{1'b0}});
  endfunction

  function automatic [DC_W-1:0] sum16(input [ROW_BITS-1:0] left, input [ROW_BITS-1:0] above);
    integer n;
    begin
      sum16 = {DC_W{1'b0}};
      for (n = 0; n < 8; n = n + 1) begin
        sum16 = sum16 + {{(DC_W - SW) {1'b0}}, left[n*SW+:SW]} +
            {{(DC_W - SW) {1'b0}}, above[n*SW+:SW]};
      end
    end
  endfunction

  assign dc_sum = sum16(s1_left_reg, s1_above_reg);

  reg                s2_valid_reg;
  reg                s2_first_reg;
  reg                s2_last_reg;
  reg                s2_inside_reg;
  reg                s2_half_reg;
  reg [   IDX_W-1:0] s2_index_reg;
  reg [ROW_BITS-1:0] s2_cur_reg;
  reg [    DC_W-1:0] s2_dc_sum_reg;
  reg [      SW-1:0] s2_hor_reg;
  reg [ROW_BITS-1:0] s2_ver_reg;
  reg [8*PART_W-1:0] s2_h_reg;
  reg [8*PART_W-1:0] s2_v_reg;

  generate
    for (j = 0; j < 8; j = j + 1) begin : g_held_left
      assign held_left[j] = s1_left_reg[j*SW+:SW];
    end
    for (j = 0; j < 8; j = j + 1) begin : g_planar_terms
      localparam [3:0] LEFT_WEIGHT = 4'd7 - j;
      localparam [3:0] RIGHT_WEIGHT = 4'd1 + j;
      always @(posedge clk) begin
        s2_h_reg[j*PART_W+:PART_W] <= times4(hor, LEFT_WEIGHT) + times4(s1_ar_reg, RIGHT_WEIGHT);
        s2_v_reg[j*PART_W+:PART_W] <= times3(
            s1_above_reg[j*SW+:SW], above_weight
        ) + times4(
            s1_bl_reg, below_weight
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    s2_first_reg  <= s1_first_reg;
    s2_last_reg   <= s1_last_reg;
    s2_inside_reg <= s1_inside_reg;
    s2_half_reg   <= s1_half_reg;
    s2_index_reg  <= s1_index_reg;
    s2_cur_reg    <= s1_cur_reg;
    s2_dc_sum_reg <= dc_sum;
    s2_hor_reg    <= hor;
    s2_ver_reg    <= s1_above_reg;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: the four predictions
  // ---------------------------------------------------------------------------
  // The rounding bits below the shift are dropped
  // verilator lint_off UNUSEDSIGNAL
  wire [DC_W-1:0] dc_round = s2_dc_sum_reg + 14'd8;
  // verilator lint_on UNUSEDSIGNAL
  wire [ROW_BITS-1:0] planar;

  generate
    for (j = 0; j < 8; j = j + 1) begin : g_planar
      // verilator lint_off UNUSEDSIGNAL
      wire [PART_W-1:0] total = s2_h_reg[j*PART_W+:PART_W] + s2_v_reg[j*PART_W+:PART_W] +
          {{(PART_W - 4) {1'b0}}, 4'd8};
      // verilator lint_on UNUSEDSIGNAL
      assign planar[j*SW+:SW] = total[SW+3:4];
    end
  endgenerate

  reg                s3_valid_reg;
  reg                s3_first_reg;
  reg                s3_last_reg;
  reg                s3_inside_reg;
  reg                s3_half_reg;
  reg [   IDX_W-1:0] s3_index_reg;
  reg [ROW_BITS-1:0] s3_cur_reg;
  reg [      SW-1:0] s3_dc_reg;
  reg [      SW-1:0] s3_hor_reg;
  reg [ROW_BITS-1:0] s3_ver_reg;
  reg [ROW_BITS-1:0] s3_planar_reg;

  always @(posedge clk) begin
    s3_first_reg  <= s2_first_reg;
    s3_last_reg   <= s2_last_reg;
    s3_inside_reg <= s2_inside_reg;
    s3_half_reg   <= s2_half_reg;
    s3_index_reg  <= s2_index_reg;
    s3_cur_reg    <= s2_cur_reg;
    s3_dc_reg     <= dc_round[SW+3:4];
    s3_hor_reg    <= s2_hor_reg;
    s3_ver_reg    <= s2_ver_reg;
    s3_planar_reg <= planar;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: absolute differences, mode m of column j at 8m + j
  // ---------------------------------------------------------------------------
  function automatic [SW-1:0] absdiff(input [SW-1:0] a, input [SW-1:0] b);
    absdiff = (a > b) ? a - b : b - a;
  endfunction

  reg             s4_valid_reg;
  reg             s4_first_reg;
  reg             s4_last_reg;
  reg             s4_inside_reg;
  reg             s4_half_reg;
  reg [IDX_W-1:0] s4_index_reg;
  reg [32*SW-1:0] s4_diff_reg;

  generate
    for (j = 0; j < 8; j = j + 1) begin : g_diff
      wire [SW-1:0] cur = s3_cur_reg[j*SW+:SW];
      always @(posedge clk) begin
        s4_diff_reg[(0+j)*SW+:SW]  <= absdiff(cur, s3_dc_reg);
        s4_diff_reg[(8+j)*SW+:SW]  <= absdiff(cur, s3_hor_reg);
        s4_diff_reg[(16+j)*SW+:SW] <= absdiff(cur, s3_ver_reg[j*SW+:SW]);
        s4_diff_reg[(24+j)*SW+:SW] <= absdiff(cur, s3_planar_reg[j*SW+:SW]);
      end
    end
  endgenerate

  always @(posedge clk) begin
    s4_first_reg  <= s3_first_reg;
    s4_last_reg   <= s3_last_reg;
    s4_inside_reg <= s3_inside_reg;
    s4_half_reg   <= s3_half_reg;
    s4_index_reg  <= s3_index_reg;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: row sums, rows below the picture counted as zero
  // ---------------------------------------------------------------------------
  function automatic [RSUM_W-1:0] sum8(input [8*SW-1:0] diffs);
    integer n;
    begin
      sum8 = {RSUM_W{1'b0}};
      for (n = 0; n < 8; n = n + 1) begin
        sum8 = sum8 + {{(RSUM_W - SW) {1'b0}}, diffs[n*SW+:SW]};
      end
    end
  endfunction

  reg                s5_valid_reg;
  reg                s5_first_reg;
  reg                s5_last_reg;
  reg                s5_half_reg;
  reg [   IDX_W-1:0] s5_index_reg;
  reg [4*RSUM_W-1:0] s5_sum_reg;

  generate
    for (j = 0; j < 4; j = j + 1) begin : g_row_sum
      always @(posedge clk) begin
        s5_sum_reg[j*RSUM_W+:RSUM_W] <= s4_inside_reg ?
            sum8(s4_diff_reg[j*8*SW+:8*SW]) : {RSUM_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    s5_first_reg <= s4_first_reg;
    s5_last_reg  <= s4_last_reg;
    s5_half_reg  <= s4_half_reg;
    s5_index_reg <= s4_index_reg;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: block SADs
  // ---------------------------------------------------------------------------
  reg                s6_done_reg;
  reg                s6_half_reg;
  reg [   IDX_W-1:0] s6_index_reg;
  reg [4*COST_W-1:0] s6_sad_reg;

  generate
    for (j = 0; j < 4; j = j + 1) begin : g_acc
      wire [COST_W-1:0] row_sum = {{(COST_W - RSUM_W) {1'b0}}, s5_sum_reg[j*RSUM_W+:RSUM_W]};
      always @(posedge clk) begin
        if (s5_valid_reg) begin
          s6_sad_reg[j*COST_W+:COST_W] <= s5_first_reg ? row_sum :
              s6_sad_reg[j*COST_W+:COST_W] + row_sum;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s5_valid_reg && s5_last_reg) begin
      s6_half_reg  <= s5_half_reg;
      s6_index_reg <= s5_index_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: lowest SAD, the lower code on a tie
  // ---------------------------------------------------------------------------
  wire [COST_W-1:0] sad_dc = s6_sad_reg[0*COST_W+:COST_W];
  wire [COST_W-1:0] sad_hor = s6_sad_reg[1*COST_W+:COST_W];
  wire [COST_W-1:0] sad_ver = s6_sad_reg[2*COST_W+:COST_W];
  wire [COST_W-1:0] sad_planar = s6_sad_reg[3*COST_W+:COST_W];
  wire              pick_hor_first = sad_hor < sad_dc;
  wire [COST_W-1:0] best_first = pick_hor_first ? sad_hor : sad_dc;
  wire [MODE_W-1:0] mode_first = pick_hor_first ? `KME_LA_INTRA_HOR : `KME_LA_INTRA_DC;
  wire              pick_planar_second = sad_planar < sad_ver;
  wire [COST_W-1:0] best_second = pick_planar_second ? sad_planar : sad_ver;
  wire [MODE_W-1:0] mode_second = pick_planar_second ? `KME_LA_INTRA_PLANAR : `KME_LA_INTRA_VER;
  wire              pick_second = best_second < best_first;

  reg               s7_valid_reg;
  reg               s7_half_reg;
  reg  [ IDX_W-1:0] s7_index_reg;
  reg  [COST_W-1:0] s7_cost_reg;
  reg  [MODE_W-1:0] s7_mode_reg;

  always @(posedge clk) begin
    if (s6_done_reg) begin
      s7_half_reg  <= s6_half_reg;
      s7_index_reg <= s6_index_reg;
      s7_cost_reg  <= pick_second ? best_second : best_first;
      s7_mode_reg  <= pick_second ? mode_second : mode_first;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid chain
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
      s6_done_reg  <= 1'b0;
      s7_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s5_valid_reg <= s4_valid_reg;
      s6_done_reg  <= s5_valid_reg && s5_last_reg;
      s7_valid_reg <= s6_done_reg;
    end
  end

  assign out_valid = s7_valid_reg;
  assign out_half  = s7_half_reg;
  assign out_index = s7_index_reg;
  assign out_cost  = s7_cost_reg;
  assign out_mode  = s7_mode_reg;

endmodule
