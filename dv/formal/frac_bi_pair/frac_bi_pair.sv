// =============================================================================
// frac_bi_pair.sv : formal wrapper for the lanes' final pass into the bi unit
// =============================================================================
`include "kme_frac_defs.vh"

module fv_frac_bi_pair (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire prm_ten_bit,

    // Slot to both lanes, as the sequencer drives it
    input wire                            ln_slot,
    input wire                            ln_first,
    input wire                            ln_last,
    input wire                            ln_round_end,
    input wire                            ln_final,
    input wire [    `KME_FRAC_CAND_W-1:0] ln_cand,
    input wire [                     1:0] ln_quad,
    input wire [                     7:0] ln_row_mask,
    input wire [                     1:0] ln_eval,
    input wire [   2*`KME_FRAC_OFS_W-1:0] ln_dx,
    input wire [   2*`KME_FRAC_OFS_W-1:0] ln_dy,
    input wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_x,
    input wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_y,
    input wire [2*`KME_FRAC_BASE_X_W-1:0] ln_base_x,
    input wire [2*`KME_FRAC_BASE_Y_W-1:0] ln_base_y,

    input wire [`KME_TILE_BITS-1:0] region0,
    input wire [`KME_TILE_BITS-1:0] region1,
    input wire [`KME_TILE_BITS-1:0] cur_tile,

    input wire [`KME_FRAC_BVCOST_W-1:0] bi_vcost
);

  localparam OW = `KME_FRAC_OFS_W;
  localparam SW = `KME_FRAC_SEL_W;
  localparam BXW = `KME_FRAC_BASE_X_W;
  localparam BYW = `KME_FRAC_BASE_Y_W;
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam SATD_W = `KME_FRAC_SATD_W;
  localparam COST_W = `KME_FRAC_COST_W;
  localparam BVW = `KME_FRAC_BVCOST_W;

  // Final outputs leave the lane IL + 1 cycles after the slot, and the bi
  // result follows the last of them by SATD_LAT + 2
  localparam FIN_LAT = `KME_FRAC_INTERP_LAT + 1;
  localparam BI_LAT = FIN_LAT + `KME_FRAC_SATD_LAT + 2;
  localparam ACC_LAT = BI_LAT - 1;

  // ---------------------------------------------------------------------------
  // Both lanes and the bi unit, wired as in the top level
  // ---------------------------------------------------------------------------
  wire [                    1:0] dec_valid;
  wire [                    1:0] fin_valid;
  wire [                    1:0] fin_first;
  wire [                    1:0] fin_last;
  wire [`KME_FRAC_INT_BITS-1:0] fin_int      [0:1];
  wire [`KME_FRAC_PIX_BITS-1:0] fin_cur      [0:1];
  wire [                   7:0] fin_row_mask [0:1];

  wire [`KME_TILE_BITS-1:0] region[0:1];

  assign region[0] = region0;
  assign region[1] = region1;

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < 2; lane_index = lane_index + 1) begin : g_lane
      wire [`KME_FRAC_CAND_W-1:0] dec_cand;
      wire [ `KME_FRAC_OFS_W-1:0] dec_dx;
      wire [ `KME_FRAC_OFS_W-1:0] dec_dy;
      wire [`KME_FRAC_SATD_W-1:0] dec_satd;
      wire [`KME_FRAC_COST_W-1:0] dec_cost;
      wire [`KME_FRAC_VCOST_W-1:0] dec_vcost;

      kme_frac_lane u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .job_clear     (job_clear),
          .prm_ten_bit   (prm_ten_bit),
          .prm_cost_table({`KME_TABLE_BITS{1'b0}}),
          .in_slot       (ln_slot),
          .in_eval       (ln_eval[lane_index]),
          .in_first      (ln_first),
          .in_last       (ln_last),
          .in_round_end  (ln_round_end),
          .in_final      (ln_final),
          .in_cand       (ln_cand),
          .in_dx         (ln_dx[lane_index*OW+:OW]),
          .in_dy         (ln_dy[lane_index*OW+:OW]),
          .in_sel_x      (ln_sel_x[lane_index*SW+:SW]),
          .in_sel_y      (ln_sel_y[lane_index*SW+:SW]),
          .in_base_x     (ln_base_x[lane_index*BXW+:BXW]),
          .in_base_y     (ln_base_y[lane_index*BYW+:BYW]),
          .in_quad       (ln_quad),
          .in_row_mask   (ln_row_mask),
          .in_region     (region[lane_index]),
          .in_cur        (cur_tile),
          .dec_valid     (dec_valid[lane_index]),
          .dec_cand      (dec_cand),
          .dec_dx        (dec_dx),
          .dec_dy        (dec_dy),
          .dec_satd      (dec_satd),
          .dec_cost      (dec_cost),
          .dec_vcost     (dec_vcost),
          .fin_valid     (fin_valid[lane_index]),
          .fin_first     (fin_first[lane_index]),
          .fin_last      (fin_last[lane_index]),
          .fin_int       (fin_int[lane_index]),
          .fin_cur       (fin_cur[lane_index]),
          .fin_row_mask  (fin_row_mask[lane_index])
      );
    end
  endgenerate

  wire              bi_valid;
  wire [SATD_W-1:0] bi_satd;
  wire [COST_W-1:0] bi_cost;

  kme_frac_bi u_bi (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_clear  (job_clear),
      .prm_ten_bit(prm_ten_bit),
      .in_valid   (fin_valid[0]),
      .in_first   (fin_first[0]),
      .in_last    (fin_last[0]),
      .in_int0    (fin_int[0]),
      .in_int1    (fin_int[1]),
      .in_cur     (fin_cur[0]),
      .in_row_mask(fin_row_mask[0]),
      .in_vcost   (bi_vcost),
      .out_valid  (bi_valid),
      .out_satd   (bi_satd),
      .out_cost   (bi_cost)
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  reg armed_reg = 1'b0;

  always @(posedge clk) begin
    armed_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (!armed_reg) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Slot numbers carried in the tiles
  // ---------------------------------------------------------------------------
  // Every slot at the lanes is numbered. The regions carry the number and the
  // lane, and every quadrant of the current tile carries the number.
  reg  [6:0] number_reg;

  always @(posedge clk) begin
    if (!rst_n) number_reg <= 7'd0;
    else if (ln_slot) number_reg <= number_reg + 7'd1;
  end

  m_region0: assume property (@(posedge clk) region0[7:0] == {1'b0, number_reg});
  m_region1: assume property (@(posedge clk) region1[7:0] == {1'b1, number_reg});

  m_current: assume property (@(posedge clk)
      cur_tile[0+:SAMPLE_W] == {3'd0, number_reg} && cur_tile[SAMPLE_W*8+:SAMPLE_W] == {3'd0, number_reg}
      && cur_tile[SAMPLE_W*128+:SAMPLE_W] == {3'd0, number_reg}
      && cur_tile[SAMPLE_W*136+:SAMPLE_W] == {3'd0, number_reg});

  // ---------------------------------------------------------------------------
  // Final passes of the sequencer: first tile, then the rest up to the last
  // ---------------------------------------------------------------------------
  // A first tile can start a pass at any time, because a frame start drops a
  // pass under way.
  reg pass_open_reg;

  wire final_slot = ln_slot && ln_final;

  always @(posedge clk) begin
    if (!rst_n) pass_open_reg <= 1'b0;
    else if (final_slot) pass_open_reg <= !ln_last;
  end

  m_pass_frame: assume property (@(posedge clk) !final_slot || ln_first || pass_open_reg);

  // ---------------------------------------------------------------------------
  // Expected final outputs and bi results, from the slots
  // ---------------------------------------------------------------------------
  reg [BI_LAT:1] exp_valid_reg;
  reg [BI_LAT:1] exp_first_reg;
  reg [BI_LAT:1] exp_last_reg;
  reg [     6:0] exp_number_reg [1:FIN_LAT];
  reg [     7:0] exp_mask_reg   [1:FIN_LAT];

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_valid_reg <= {BI_LAT{1'b0}};
    end else begin
      exp_valid_reg <= {exp_valid_reg[BI_LAT-1:1], final_slot};
    end
    exp_first_reg     <= {exp_first_reg[BI_LAT-1:1], ln_first};
    exp_last_reg      <= {exp_last_reg[BI_LAT-1:1], ln_last};
    exp_number_reg[1] <= number_reg;
    exp_mask_reg[1]   <= ln_row_mask;
    for (k = 2; k <= FIN_LAT; k = k + 1) begin
      exp_number_reg[k] <= exp_number_reg[k-1];
      exp_mask_reg[k]   <= exp_mask_reg[k-1];
    end
  end

  wire       fin_expect = exp_valid_reg[FIN_LAT];
  wire [6:0] fin_number = exp_number_reg[FIN_LAT];
  wire [7:0] fin_mask = exp_mask_reg[FIN_LAT];
  wire       out_expect = exp_valid_reg[BI_LAT] && exp_last_reg[BI_LAT];

  // Vector cost taken with the pass's last tile at the bi unit
  reg [BVW-1:0] vcost_pipe_reg[FIN_LAT:ACC_LAT-1];

  always @(posedge clk) begin
    if (fin_expect && exp_last_reg[FIN_LAT]) vcost_pipe_reg[FIN_LAT] <= bi_vcost;
    for (k = FIN_LAT + 1; k < ACC_LAT; k = k + 1) vcost_pipe_reg[k] <= vcost_pipe_reg[k-1];
  end

  // ---------------------------------------------------------------------------
  // Both lanes hand over the same slot's tiles in the same cycle
  // ---------------------------------------------------------------------------
  wire check = armed_reg && rst_n;

  a_fin_together: assert property (@(posedge clk)
      !check || (fin_valid[0] == fin_expect && fin_valid[1] == fin_expect));

  a_fin_frame: assert property (@(posedge clk)
      !check || !fin_expect
      || (fin_first[0] == exp_first_reg[FIN_LAT] && fin_first[1] == exp_first_reg[FIN_LAT]
          && fin_last[0] == exp_last_reg[FIN_LAT] && fin_last[1] == exp_last_reg[FIN_LAT]));

  a_fin_slot: assert property (@(posedge clk)
      !check || !fin_expect
      || (fin_int[0][7:0] == {1'b0, fin_number} && fin_int[1][7:0] == {1'b1, fin_number}
          && fin_cur[0][SAMPLE_W-1:0] == {3'd0, fin_number} && fin_cur[1] == fin_cur[0]));

  a_fin_mask: assert property (@(posedge clk)
      !check || !fin_expect || (fin_row_mask[0] == fin_mask && fin_row_mask[1] == fin_mask));

  // ---------------------------------------------------------------------------
  // One bi result per pass, over exactly the pass's tiles
  // ---------------------------------------------------------------------------
  // Tiles of the pass counted where the bi unit accumulates them
  reg              acc_open_reg;
  reg [SATD_W-1:0] acc_tiles_reg;

  wire acc_tile = exp_valid_reg[ACC_LAT];
  wire [SATD_W-1:0] acc_tiles_next = exp_first_reg[ACC_LAT] ? {{(SATD_W - 1) {1'b0}}, 1'b1}
                                                            : acc_tiles_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) acc_open_reg <= 1'b0;
    else if (acc_tile) acc_open_reg <= !exp_last_reg[ACC_LAT];
    if (acc_tile) acc_tiles_reg <= acc_tiles_next;
  end

  reg  [SATD_W-1:0] out_tiles_reg;
  reg  [   BVW-1:0] out_vcost_reg;

  always @(posedge clk) begin
    if (acc_tile && exp_last_reg[ACC_LAT]) begin
      out_tiles_reg <= acc_tiles_next;
      out_vcost_reg <= vcost_pipe_reg[ACC_LAT-1];
    end
  end

  a_bi_once: assert property (@(posedge clk) !check || bi_valid == out_expect);

  a_bi_tiles: assert property (@(posedge clk)
      !check || !bi_valid
      || (bi_satd == out_tiles_reg
          && bi_cost == {{(COST_W - SATD_W) {1'b0}}, out_tiles_reg} + {{(COST_W - BVW) {1'b0}}, out_vcost_reg}));

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  // A pass is open at the lanes' input exactly when it is open after the
  // newest final tile in flight, or at the accumulation when none is
  function automatic open_after(input [BI_LAT:1] valid, input [BI_LAT:1] last, input open_at_acc);
    integer j;
    reg     open;
    begin
      open = open_at_acc;
      for (j = ACC_LAT; j >= 1; j = j - 1) begin
        if (valid[j]) open = !last[j];
      end
      open_after = open;
    end
  endfunction

  a_pass_open: assert property (@(posedge clk)
      !check || pass_open_reg == open_after(exp_valid_reg, exp_last_reg, acc_open_reg));

  a_acc: assert property (@(posedge clk) !check || !acc_open_reg || u_bi.acc_reg == acc_tiles_reg);

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_pass: cover property (@(posedge clk) check && bi_valid && bi_satd == 23'd3);

  reg [1:0] results_reg;

  always @(posedge clk) begin
    if (!rst_n) results_reg <= 2'd0;
    else if (bi_valid && results_reg != 2'd3) results_reg <= results_reg + 2'd1;
  end

  c_two_passes: cover property (@(posedge clk) check && bi_valid && results_reg == 2'd1);

endmodule
