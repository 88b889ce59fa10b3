// =============================================================================
// kme_frac_lane.v : refinement lane of one reference
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_lane (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    // Job parameters
    input wire                       prm_ten_bit,
    input wire [`KME_TABLE_BITS-1:0] prm_cost_table,

    // Issue slot, aligned with the region and current tiles
    input wire                          in_slot,
    input wire                          in_eval,
    input wire                          in_first,
    input wire                          in_last,
    input wire                          in_round_end,
    input wire                          in_final,
    input wire [  `KME_FRAC_CAND_W-1:0] in_cand,
    input wire [   `KME_FRAC_OFS_W-1:0] in_dx,
    input wire [   `KME_FRAC_OFS_W-1:0] in_dy,
    input wire [   `KME_FRAC_SEL_W-1:0] in_sel_x,
    input wire [   `KME_FRAC_SEL_W-1:0] in_sel_y,
    input wire [`KME_FRAC_BASE_X_W-1:0] in_base_x,
    input wire [`KME_FRAC_BASE_Y_W-1:0] in_base_y,
    input wire [                   1:0] in_quad,
    input wire [                   7:0] in_row_mask,
    input wire [    `KME_TILE_BITS-1:0] in_region,
    input wire [    `KME_TILE_BITS-1:0] in_cur,

    // Round decision
    output wire                         dec_valid,
    output wire [ `KME_FRAC_CAND_W-1:0] dec_cand,
    output wire [  `KME_FRAC_OFS_W-1:0] dec_dx,
    output wire [  `KME_FRAC_OFS_W-1:0] dec_dy,
    output wire [ `KME_FRAC_SATD_W-1:0] dec_satd,
    output wire [ `KME_FRAC_COST_W-1:0] dec_cost,
    output wire [`KME_FRAC_VCOST_W-1:0] dec_vcost,

    // Final pass to the bi unit
    output wire                          fin_valid,
    output wire                          fin_first,
    output wire                          fin_last,
    output wire [`KME_FRAC_INT_BITS-1:0] fin_int,
    output wire [`KME_FRAC_PIX_BITS-1:0] fin_cur,
    output wire [                   7:0] fin_row_mask
);

  // ---------------------------------------------------------------------------
  // Widths and stages
  // ---------------------------------------------------------------------------
  localparam SAMPLE_W = `KME_SAMPLE_W;
  localparam TILE_DIM = `KME_TILE_DIM;
  localparam SUB_DIM = `KME_FRAC_TILE_DIM;
  localparam PIX_BITS = `KME_FRAC_PIX_BITS;
  localparam INT_BITS = `KME_FRAC_INT_BITS;
  localparam TSATD_W = `KME_FRAC_TSATD_W;
  localparam SATD_W = `KME_FRAC_SATD_W;
  localparam COST_W = `KME_FRAC_COST_W;
  localparam VCOST_W = `KME_FRAC_VCOST_W;
  localparam CAND_W = `KME_FRAC_CAND_W;
  localparam OFS_W = `KME_FRAC_OFS_W;
  localparam SEL_W = `KME_FRAC_SEL_W;
  localparam BASE_X_W = `KME_FRAC_BASE_X_W;
  localparam BASE_Y_W = `KME_FRAC_BASE_Y_W;
  localparam ENTRY_W = `KME_TABLE_ENTRY_W;
  localparam INDEX_W = 6;
  localparam DIST_X_W = BASE_X_W + 1;
  localparam DIST_Y_W = BASE_Y_W + 1;
  localparam MASK_W = 8;

  // Stage 0 is the input register. The interpolator takes stage 0 and
  // answers at stage INTERP_LAT, where the SATD unit takes over and answers
  // at stage LAST_STAGE. Stage 1 holds the table indices and stages 2 and
  // later the vector cost.
  localparam INTERP_LAT = `KME_FRAC_INTERP_LAT;
  localparam SATD_LAT = `KME_FRAC_SATD_LAT;
  localparam LAST_STAGE = INTERP_LAT + SATD_LAT;
  localparam STAGE_N = LAST_STAGE + 1;
  localparam VCOST_N = LAST_STAGE - 1;

  // Side fields travelling with a slot: cand, dx, dy
  localparam SIDE_W = CAND_W + 2 * OFS_W;
  localparam SIDE_DY = 0;
  localparam SIDE_DX = OFS_W;
  localparam SIDE_CAND = 2 * OFS_W;

  genvar r, c, s;

  // ---------------------------------------------------------------------------
  // Current 8x8 tile of the quadrant
  // ---------------------------------------------------------------------------
  wire [PIX_BITS-1:0] cur_quad;

  generate
    for (r = 0; r < SUB_DIM; r = r + 1) begin : g_cur_row
      for (c = 0; c < SUB_DIM; c = c + 1) begin : g_cur_col
        localparam TOP_LEFT = TILE_DIM * r + c;
        localparam TOP_RIGHT = TOP_LEFT + SUB_DIM;
        localparam BOTTOM_LEFT = TOP_LEFT + TILE_DIM * SUB_DIM;
        localparam BOTTOM_RIGHT = BOTTOM_LEFT + SUB_DIM;

        wire [SAMPLE_W-1:0] top_sample;
        wire [SAMPLE_W-1:0] bottom_sample;

        assign top_sample = in_quad[0] ? in_cur[SAMPLE_W*TOP_RIGHT+:SAMPLE_W] :
                                         in_cur[SAMPLE_W*TOP_LEFT+:SAMPLE_W];
        assign bottom_sample = in_quad[0] ? in_cur[SAMPLE_W*BOTTOM_RIGHT+:SAMPLE_W] :
                                            in_cur[SAMPLE_W*BOTTOM_LEFT+:SAMPLE_W];
        assign cur_quad[SAMPLE_W*(SUB_DIM*r+c)+:SAMPLE_W] = in_quad[1] ? bottom_sample : top_sample;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Slot flags, stages 0 to LAST_STAGE
  // ---------------------------------------------------------------------------
  // A slot that is neither evaluated nor final still travels, because its
  // in_round_end must reach the decision. Work marks the slots that the
  // interpolator runs for.
  reg  [       STAGE_N-1:0] slot_pipe_reg;
  reg  [    INTERP_LAT-1:0] work_pipe_reg;
  reg  [      INTERP_LAT:0] eval_pipe_reg;
  reg  [       STAGE_N-1:0] first_pipe_reg;
  reg  [       STAGE_N-1:0] last_pipe_reg;
  reg  [       STAGE_N-1:0] end_pipe_reg;
  reg  [       STAGE_N-1:0] final_pipe_reg;
  reg  [STAGE_N*SIDE_W-1:0] side_pipe_reg;

  wire                      in_work;
  wire [        SIDE_W-1:0] side_in;

  assign in_work = in_slot && (in_eval || in_final);
  assign side_in = {in_cand, in_dx, in_dy};

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_pipe_reg  <= {STAGE_N{1'b0}};
      work_pipe_reg  <= {INTERP_LAT{1'b0}};
      eval_pipe_reg  <= {(INTERP_LAT + 1) {1'b0}};
      first_pipe_reg <= {STAGE_N{1'b0}};
      last_pipe_reg  <= {STAGE_N{1'b0}};
      end_pipe_reg   <= {STAGE_N{1'b0}};
      final_pipe_reg <= {STAGE_N{1'b0}};
    end else begin
      slot_pipe_reg  <= {slot_pipe_reg[STAGE_N-2:0], in_slot};
      work_pipe_reg  <= {work_pipe_reg[INTERP_LAT-2:0], in_work};
      eval_pipe_reg  <= {eval_pipe_reg[INTERP_LAT-1:0], in_slot && in_eval};
      first_pipe_reg <= {first_pipe_reg[STAGE_N-2:0], in_slot && in_first};
      last_pipe_reg  <= {last_pipe_reg[STAGE_N-2:0], in_slot && in_last};
      end_pipe_reg   <= {end_pipe_reg[STAGE_N-2:0], in_slot && in_round_end};
      final_pipe_reg <= {final_pipe_reg[STAGE_N-2:0], in_slot && in_final};
    end
  end

  // Stage s holds its side fields at bits SIDE_W*s
  always @(posedge clk) begin
    if (in_slot) begin
      side_pipe_reg[0+:SIDE_W] <= side_in;
    end
  end

  generate
    for (s = 1; s < STAGE_N; s = s + 1) begin : g_side
      always @(posedge clk) begin
        if (slot_pipe_reg[s-1]) begin
          side_pipe_reg[SIDE_W*s+:SIDE_W] <= side_pipe_reg[SIDE_W*(s-1)+:SIDE_W];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 0: region, selects and vector base
  // ---------------------------------------------------------------------------
  reg [`KME_TILE_BITS-1:0] region_reg;
  reg [         SEL_W-1:0] sel_x_reg;
  reg [         SEL_W-1:0] sel_y_reg;
  reg [      BASE_X_W-1:0] base_x_reg;
  reg [      BASE_Y_W-1:0] base_y_reg;

  always @(posedge clk) begin
    if (in_work) begin
      region_reg <= in_region;
      sel_x_reg  <= in_sel_x;
      sel_y_reg  <= in_sel_y;
    end
    if (in_slot) begin
      base_x_reg <= in_base_x;
      base_y_reg <= in_base_y;
    end
  end

  // ---------------------------------------------------------------------------
  // Current tile and row mask, stages 0 to INTERP_LAT
  // ---------------------------------------------------------------------------
  reg [(INTERP_LAT+1)*PIX_BITS-1:0] cur_pipe_reg;
  reg [  (INTERP_LAT+1)*MASK_W-1:0] mask_pipe_reg;

  always @(posedge clk) begin
    if (in_work) begin
      cur_pipe_reg[0+:PIX_BITS] <= cur_quad;
      mask_pipe_reg[0+:MASK_W]  <= in_row_mask;
    end
  end

  generate
    for (s = 1; s <= INTERP_LAT; s = s + 1) begin : g_cur
      always @(posedge clk) begin
        if (work_pipe_reg[s-1]) begin
          cur_pipe_reg[PIX_BITS*s+:PIX_BITS] <= cur_pipe_reg[PIX_BITS*(s-1)+:PIX_BITS];
          mask_pipe_reg[MASK_W*s+:MASK_W]    <= mask_pipe_reg[MASK_W*(s-1)+:MASK_W];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 1: vector cost table indices
  // ---------------------------------------------------------------------------
  // base + d = q - 4 pmv, so its magnitude, clipped to 63, indexes the table
  reg  [ INDEX_W-1:0] index_x_reg;
  reg  [ INDEX_W-1:0] index_y_reg;

  wire [   OFS_W-1:0] dx_head;
  wire [   OFS_W-1:0] dy_head;
  wire [DIST_X_W-1:0] dist_x;
  wire [DIST_Y_W-1:0] dist_y;
  wire [DIST_X_W-1:0] size_x;
  wire [DIST_Y_W-1:0] size_y;
  wire [ INDEX_W-1:0] index_x_next;
  wire [ INDEX_W-1:0] index_y_next;

  assign dx_head = side_pipe_reg[SIDE_DX+:OFS_W];
  assign dy_head = side_pipe_reg[SIDE_DY+:OFS_W];
  assign dist_x = {base_x_reg[BASE_X_W-1], base_x_reg} +
                  {{(DIST_X_W - OFS_W) {dx_head[OFS_W-1]}}, dx_head};
  assign dist_y = {base_y_reg[BASE_Y_W-1], base_y_reg} +
                  {{(DIST_Y_W - OFS_W) {dy_head[OFS_W-1]}}, dy_head};
  assign size_x = dist_x[DIST_X_W-1] ? (~dist_x + 1'b1) : dist_x;
  assign size_y = dist_y[DIST_Y_W-1] ? (~dist_y + 1'b1) : dist_y;
  assign index_x_next = (|size_x[DIST_X_W-1:INDEX_W]) ? {INDEX_W{1'b1}} : size_x[INDEX_W-1:0];
  assign index_y_next = (|size_y[DIST_Y_W-1:INDEX_W]) ? {INDEX_W{1'b1}} : size_y[INDEX_W-1:0];

  always @(posedge clk) begin
    if (slot_pipe_reg[0]) begin
      index_x_reg <= index_x_next;
      index_y_reg <= index_y_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: vector cost, carried to LAST_STAGE
  // ---------------------------------------------------------------------------
  // Entry k of the vector cost pipe belongs to stage k + 2
  reg  [VCOST_N*VCOST_W-1:0] vcost_pipe_reg;

  wire [        ENTRY_W-1:0] cost_x;
  wire [        ENTRY_W-1:0] cost_y;

  assign cost_x = prm_cost_table[`KME_TABLE_ENTRY_W*index_x_reg+:`KME_TABLE_ENTRY_W];
  assign cost_y = prm_cost_table[`KME_TABLE_ENTRY_W*index_y_reg+:`KME_TABLE_ENTRY_W];

  always @(posedge clk) begin
    if (slot_pipe_reg[1]) begin
      vcost_pipe_reg[0+:VCOST_W] <= {1'b0, cost_x} + {1'b0, cost_y};
    end
  end

  generate
    for (s = 1; s < VCOST_N; s = s + 1) begin : g_vcost
      always @(posedge clk) begin
        if (slot_pipe_reg[s+1]) begin
          vcost_pipe_reg[VCOST_W*s+:VCOST_W] <= vcost_pipe_reg[VCOST_W*(s-1)+:VCOST_W];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Interpolation
  // ---------------------------------------------------------------------------
  wire                interp_valid;
  wire [INT_BITS-1:0] interp_int;
  wire [PIX_BITS-1:0] interp_uni;

  kme_frac_interp u_interp (
      .clk        (clk),
      .rst_n      (rst_n),
      .prm_ten_bit(prm_ten_bit),
      .in_valid   (work_pipe_reg[0]),
      .in_region  (region_reg),
      .in_sel_x   (sel_x_reg),
      .in_sel_y   (sel_y_reg),
      .in_frac_x  (dx_head[1:0]),
      .in_frac_y  (dy_head[1:0]),
      .out_valid  (interp_valid),
      .out_int    (interp_int),
      .out_uni    (interp_uni)
  );

  // ---------------------------------------------------------------------------
  // SATD of the uni prediction
  // ---------------------------------------------------------------------------
  // Final slots skip the SATD, because the bi unit measures that pass.
  wire               satd_in_valid;
  wire               satd_valid;
  wire [TSATD_W-1:0] satd_tile;

  assign satd_in_valid = interp_valid && eval_pipe_reg[INTERP_LAT] && !final_pipe_reg[INTERP_LAT];

  kme_frac_satd u_satd (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (satd_in_valid),
      .in_cur     (cur_pipe_reg[PIX_BITS*INTERP_LAT+:PIX_BITS]),
      .in_pred    (interp_uni),
      .in_row_mask(mask_pipe_reg[MASK_W*INTERP_LAT+:MASK_W]),
      .out_valid  (satd_valid),
      .out_satd   (satd_tile)
  );

  // ---------------------------------------------------------------------------
  // Final pass outputs, at the interpolator's output
  // ---------------------------------------------------------------------------
  assign fin_valid    = final_pipe_reg[INTERP_LAT];
  assign fin_first    = final_pipe_reg[INTERP_LAT] && first_pipe_reg[INTERP_LAT];
  assign fin_last     = final_pipe_reg[INTERP_LAT] && last_pipe_reg[INTERP_LAT];
  assign fin_int      = interp_int;
  assign fin_cur      = cur_pipe_reg[PIX_BITS*INTERP_LAT+:PIX_BITS];
  assign fin_row_mask = mask_pipe_reg[MASK_W*INTERP_LAT+:MASK_W];

  // ---------------------------------------------------------------------------
  // LAST_STAGE: accumulation, cost and compare
  // ---------------------------------------------------------------------------
  // The cost accumulator starts from the vector cost at the first tile, so
  // that the cost of a candidate is ready with its last tile SATD and the
  // compare fits the same cycle: one add and one compare. The sequencer
  // holds d and the vector base across the tiles of a candidate.
  reg  [ SATD_W-1:0] acc_satd_reg;
  reg  [ COST_W-1:0] acc_cost_reg;
  reg                best_valid_reg;
  reg  [ CAND_W-1:0] best_cand_reg;
  reg  [  OFS_W-1:0] best_dx_reg;
  reg  [  OFS_W-1:0] best_dy_reg;
  reg  [ SATD_W-1:0] best_satd_reg;
  reg  [ COST_W-1:0] best_cost_reg;
  reg  [VCOST_W-1:0] best_vcost_reg;
  reg                dec_valid_reg;

  wire               slot_tail;
  wire               first_tail;
  wire               last_tail;
  wire               end_tail;
  wire               final_tail;
  wire [ CAND_W-1:0] cand_tail;
  wire [  OFS_W-1:0] dx_tail;
  wire [  OFS_W-1:0] dy_tail;
  wire [VCOST_W-1:0] vcost_tail;
  wire [ SATD_W-1:0] satd_base;
  wire [ COST_W-1:0] cost_base;
  wire [ SATD_W-1:0] satd_next;
  wire [ COST_W-1:0] cost_next;
  wire               block_start;
  wire               best_held;
  wire               take;

  assign slot_tail = slot_pipe_reg[LAST_STAGE];
  assign first_tail = first_pipe_reg[LAST_STAGE];
  assign last_tail = last_pipe_reg[LAST_STAGE];
  assign end_tail = end_pipe_reg[LAST_STAGE];
  assign final_tail = final_pipe_reg[LAST_STAGE];
  assign cand_tail = side_pipe_reg[SIDE_W*LAST_STAGE+SIDE_CAND+:CAND_W];
  assign dx_tail = side_pipe_reg[SIDE_W*LAST_STAGE+SIDE_DX+:OFS_W];
  assign dy_tail = side_pipe_reg[SIDE_W*LAST_STAGE+SIDE_DY+:OFS_W];
  assign vcost_tail = vcost_pipe_reg[VCOST_W*(VCOST_N-1)+:VCOST_W];

  assign satd_base = first_tail ? {SATD_W{1'b0}} : acc_satd_reg;
  assign cost_base = first_tail ? {{(COST_W - VCOST_W) {1'b0}}, vcost_tail} : acc_cost_reg;
  assign satd_next = satd_base + {{(SATD_W - TSATD_W) {1'b0}}, satd_tile};
  assign cost_next = cost_base + {{(COST_W - TSATD_W) {1'b0}}, satd_tile};

  // The center's first slot opens a block whether or not it is evaluated
  assign block_start = slot_tail && first_tail && !final_tail && (cand_tail == `KME_FRAC_CAND_CENTER);
  assign best_held = best_valid_reg && !block_start;
  assign take = satd_valid && last_tail && (!best_held || (cost_next < best_cost_reg));

  always @(posedge clk) begin
    if (satd_valid) begin
      acc_satd_reg <= satd_next;
      acc_cost_reg <= cost_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      best_valid_reg <= 1'b0;
    end else if (take) begin
      best_valid_reg <= 1'b1;
    end else if (block_start) begin
      best_valid_reg <= 1'b0;
    end
  end

  // The best point is reset so that lane 1, which takes no point in a job
  // with one reference, never shows an unknown decision.
  always @(posedge clk) begin
    if (!rst_n) begin
      best_cand_reg  <= {CAND_W{1'b0}};
      best_dx_reg    <= {OFS_W{1'b0}};
      best_dy_reg    <= {OFS_W{1'b0}};
      best_satd_reg  <= {SATD_W{1'b0}};
      best_cost_reg  <= {COST_W{1'b0}};
      best_vcost_reg <= {VCOST_W{1'b0}};
    end else if (take) begin
      best_cand_reg  <= cand_tail;
      best_dx_reg    <= dx_tail;
      best_dy_reg    <= dy_tail;
      best_satd_reg  <= satd_next;
      best_cost_reg  <= cost_next;
      best_vcost_reg <= vcost_tail;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_valid_reg <= 1'b0;
    end else begin
      dec_valid_reg <= slot_tail && end_tail;
    end
  end

  assign dec_valid = dec_valid_reg;
  assign dec_cand  = best_cand_reg;
  assign dec_dx    = best_dx_reg;
  assign dec_dy    = best_dy_reg;
  assign dec_satd  = best_satd_reg;
  assign dec_cost  = best_cost_reg;
  assign dec_vcost = best_vcost_reg;

endmodule
