// =============================================================================
// kme_frac_seq.v : block sequencer, candidate issue and window release
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_seq (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    // Job parameters
    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire                     prm_two_ref,
    input wire [    `KME_RX_W-1:0] prm_range_x,
    input wire [    `KME_RY_W-1:0] prm_range_y,

    // CTU walk from job control
    input  wire                      ctu_valid,
    output wire                      ctu_ready,
    input  wire [`KME_CTU_IDX_W-1:0] ctu_col,
    input  wire [`KME_CTU_IDX_W-1:0] ctu_row,
    // The row start is implied by the band check
    // verilator lint_off UNUSEDSIGNAL
    input  wire                      ctu_row_first,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                      ctu_row_last,
    input  wire                      ctu_last,

    // Blocks from the record input
    input  wire                     blk_valid,
    output wire                     blk_ready,
    input  wire [             11:0] blk_x,
    input  wire [             11:0] blk_y,
    input  wire [2*`KME_MV_X_W-1:0] blk_mv_x,
    input  wire [2*`KME_MV_Y_W-1:0] blk_mv_y,
    input  wire [2*`KME_MV_X_W-1:0] blk_pmv_x,
    input  wire [2*`KME_MV_Y_W-1:0] blk_pmv_y,
    input  wire [2*`KME_FLAG_W-1:0] blk_flags,

    // Current CTU buffer
    input  wire [           3:0] cb_slot_full,
    output wire                  cb_release_valid,
    output wire [           1:0] cb_release_slot,
    output wire                  cb_rd_valid,
    input  wire                  cb_rd_ready,
    output wire [           1:0] cb_rd_slot,
    output wire [           1:0] cb_rd_trow,
    output wire [           1:0] cb_rd_tcol,
    output wire [`KME_TAG_W-1:0] cb_rd_tag,

    // Reference 0 window
    input  wire [`KME_CTU_IDX_W-1:0] win0_gd_band,
    input  wire [   `KME_WORD_W-1:0] win0_gd_mid,
    output wire                      win0_gd_release,
    output wire [   `KME_WORD_W-1:0] win0_gd_release_word,
    output wire                      win0_rd_valid,
    input  wire                      win0_rd_ready,
    output wire [     `KME_XE_W-1:0] win0_rd_x,
    output wire [     `KME_YE_W-1:0] win0_rd_y,
    output wire [               1:0] win0_rd_use,
    output wire [    `KME_TAG_W-1:0] win0_rd_tag,

    // Reference 1 window
    input  wire [`KME_CTU_IDX_W-1:0] win1_gd_band,
    input  wire [   `KME_WORD_W-1:0] win1_gd_mid,
    output wire                      win1_gd_release,
    output wire [   `KME_WORD_W-1:0] win1_gd_release_word,
    output wire                      win1_rd_valid,
    input  wire                      win1_rd_ready,
    output wire [     `KME_XE_W-1:0] win1_rd_x,
    output wire [     `KME_YE_W-1:0] win1_rd_y,
    output wire [               1:0] win1_rd_use,
    output wire [    `KME_TAG_W-1:0] win1_rd_tag,

    // Band progress to the fetch engine
    output wire row_release,

    // Issue slot to both lanes, KME_FRAC_RD_LAT cycles after the reads
    output wire                            ln_slot,
    output wire                            ln_first,
    output wire                            ln_last,
    output wire                            ln_round_end,
    output wire                            ln_final,
    output wire [    `KME_FRAC_CAND_W-1:0] ln_cand,
    output wire [                     1:0] ln_quad,
    output wire [                     7:0] ln_row_mask,
    output wire [                     1:0] ln_eval,
    output wire [   2*`KME_FRAC_OFS_W-1:0] ln_dx,
    output wire [   2*`KME_FRAC_OFS_W-1:0] ln_dy,
    output wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_x,
    output wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_y,
    output wire [2*`KME_FRAC_BASE_X_W-1:0] ln_base_x,
    output wire [2*`KME_FRAC_BASE_Y_W-1:0] ln_base_y,

    // Round decisions of both lanes, in the same cycle
    input wire [                    1:0] dec_valid,
    // The offsets name the best point, so the candidate number is not needed
    // verilator lint_off UNUSEDSIGNAL
    input wire [ 2*`KME_FRAC_CAND_W-1:0] dec_cand,
    // verilator lint_on UNUSEDSIGNAL
    input wire [  2*`KME_FRAC_OFS_W-1:0] dec_dx,
    input wire [  2*`KME_FRAC_OFS_W-1:0] dec_dy,
    input wire [ 2*`KME_FRAC_SATD_W-1:0] dec_satd,
    input wire [ 2*`KME_FRAC_COST_W-1:0] dec_cost,
    input wire [2*`KME_FRAC_VCOST_W-1:0] dec_vcost,

    // Bi-prediction
    output wire [`KME_FRAC_BVCOST_W-1:0] bi_vcost,
    input  wire                          bi_valid,
    input  wire [  `KME_FRAC_SATD_W-1:0] bi_satd,
    input  wire [  `KME_FRAC_COST_W-1:0] bi_cost,

    // Records to the results unit
    output wire                         rec_valid,
    output wire                         rec_bi,
    output wire                         rec_ref,
    output wire [                 11:0] rec_block_x,
    output wire [                 11:0] rec_block_y,
    output wire [`KME_FRAC_QMV_X_W-1:0] rec_mv_x,
    output wire [`KME_FRAC_QMV_Y_W-1:0] rec_mv_y,
    output wire [ `KME_FRAC_SATD_W-1:0] rec_satd,
    output wire [ `KME_FRAC_COST_W-1:0] rec_cost,
    output wire [      `KME_FLAG_W-1:0] rec_flags,
    output wire                         rec_fedge,
    input  wire                         rec_free,

    output wire idle,
    output wire done
);

  localparam IW = `KME_CTU_IDX_W;
  localparam WW = `KME_WORD_W;
  localparam MXW = `KME_MV_X_W;
  localparam MYW = `KME_MV_Y_W;
  localparam FW = `KME_FLAG_W;
  localparam OW = `KME_FRAC_OFS_W;
  localparam QXW = `KME_FRAC_QMV_X_W;
  localparam QYW = `KME_FRAC_QMV_Y_W;
  localparam SAW = `KME_FRAC_SATD_W;
  localparam COW = `KME_FRAC_COST_W;
  localparam VW = `KME_FRAC_VCOST_W;
  localparam BVW = `KME_FRAC_BVCOST_W;
  localparam RW = `KME_FRAC_OUT_ADDR_W + 1;

  localparam [RW-1:0] ROOM_FULL = `KME_FRAC_OUT_DEPTH;

  // ---------------------------------------------------------------------------
  // CTU under intake
  // ---------------------------------------------------------------------------
  reg           ctu_valid_reg;
  reg           ctu_open_reg;
  reg  [IW-1:0] ctu_col_reg;
  reg  [IW-1:0] ctu_row_reg;
  reg           ctu_row_last_reg;
  reg           ctu_last_reg;
  reg  [   1:0] ctu_slot_reg;
  reg  [   1:0] ctu_number_reg;
  reg  [   2:0] ctu_cols_last_reg;
  reg  [   2:0] ctu_rows_last_reg;
  reg  [   2:0] ctu_bcol_reg;
  reg  [   2:0] ctu_brow_reg;
  reg  [WW-1:0] ctu_ready_word_reg;
  reg  [WW-1:0] ctu_free_word_reg;

  wire          ctu_take = ctu_valid && ctu_ready;

  assign ctu_ready = !ctu_valid_reg && !job_stop && !job_clear;

  // Last block column and row of the CTU: (min(64, remain) - 1) >> log2(N)
  wire [`KME_WIDTH_W-1:0] remain_x = prm_width - {1'b0, ctu_col, 6'd0};
  wire [`KME_WIDTH_W-1:0] remain_y = {1'b0, prm_height} - {1'b0, ctu_row, 6'd0};
  // Only the 8-sample column of the span is kept
  // verilator lint_off UNUSEDSIGNAL
  wire [5:0] span_x = (remain_x[`KME_WIDTH_W-1:6] != 0) ? 6'd63 : remain_x[5:0] - 6'd1;
  wire [5:0] span_y = (remain_y[`KME_WIDTH_W-1:6] != 0) ? 6'd63 : remain_y[5:0] - 6'd1;
  // verilator lint_on UNUSEDSIGNAL
  wire [2:0] grid_x = span_x[5:3] >> prm_block;
  wire [2:0] grid_y = span_y[5:3] >> prm_block;

  // Only the word index of these two columns is kept
  // verilator lint_off UNUSEDSIGNAL
  wire [`KME_XE_W-1:0] take_ready_x = {1'b0, ctu_col, 6'd0} + 13'd127 + {6'd0, prm_range_x};
  wire [`KME_XE_W-1:0] take_free_x = {1'b0, ctu_col, 6'd0} + 13'd128 - {6'd0, prm_range_x};
  // verilator lint_on UNUSEDSIGNAL

  // Once open, a CTU stays open: mid only grows within a band and the band
  // moves on only after the row is released.
  wire win0_shows = (win0_gd_band == ctu_row_reg) && (win0_gd_mid > ctu_ready_word_reg);
  wire win1_shows = (win1_gd_band == ctu_row_reg) && (win1_gd_mid > ctu_ready_word_reg);
  wire ctu_opens = ctu_valid_reg && cb_slot_full[ctu_slot_reg] && win0_shows &&
      (win1_shows || !prm_two_ref);

  // ---------------------------------------------------------------------------
  // Block intake and output room
  // ---------------------------------------------------------------------------
  reg [RW-1:0] room_reg;
  reg stage_valid_reg;

  wire [RW-1:0] block_need = prm_two_ref ? 5'd3 : 5'd1;
  wire blk_take = blk_valid && blk_ready;
  wire ctu_blk_end = (ctu_bcol_reg == ctu_cols_last_reg) && (ctu_brow_reg == ctu_rows_last_reg);

  assign blk_ready = ctu_valid_reg && ctu_open_reg && !stage_valid_reg && (room_reg >= block_need) &&
      !job_stop && !job_clear;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ctu_valid_reg  <= 1'b0;
      ctu_open_reg   <= 1'b0;
      ctu_number_reg <= 2'd0;
      ctu_bcol_reg   <= 3'd0;
      ctu_brow_reg   <= 3'd0;
      room_reg       <= ROOM_FULL;
    end else begin
      room_reg <= room_reg + {{(RW - 1) {1'b0}}, rec_free} - (blk_take ? block_need : {RW{1'b0}});
      if (ctu_take) begin
        ctu_valid_reg  <= 1'b1;
        ctu_open_reg   <= 1'b0;
        ctu_number_reg <= ctu_number_reg + 2'd1;
        ctu_bcol_reg   <= 3'd0;
        ctu_brow_reg   <= 3'd0;
      end else begin
        if (ctu_opens) ctu_open_reg <= 1'b1;
        if (blk_take) begin
          if (ctu_bcol_reg != ctu_cols_last_reg) begin
            ctu_bcol_reg <= ctu_bcol_reg + 3'd1;
          end else begin
            ctu_bcol_reg <= 3'd0;
            ctu_brow_reg <= ctu_brow_reg + 3'd1;
          end
          if (ctu_blk_end) begin
            ctu_valid_reg <= 1'b0;
            ctu_open_reg  <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ctu_take) begin
      ctu_col_reg        <= ctu_col;
      ctu_row_reg        <= ctu_row;
      ctu_row_last_reg   <= ctu_row_last;
      ctu_last_reg       <= ctu_last;
      ctu_slot_reg       <= ctu_number_reg;
      ctu_cols_last_reg  <= grid_x;
      ctu_rows_last_reg  <= grid_y;
      ctu_ready_word_reg <= take_ready_x[`KME_XE_W-1:4];
      ctu_free_word_reg  <= take_free_x[`KME_XE_W-1:4];
    end
  end

  // ---------------------------------------------------------------------------
  // Staged block
  // ---------------------------------------------------------------------------
  reg  [     11:0] stage_x_reg;
  reg  [     11:0] stage_y_reg;
  reg  [2*MXW-1:0] stage_mv_x_reg;
  reg  [2*MYW-1:0] stage_mv_y_reg;
  reg  [2*MXW-1:0] stage_pmv_x_reg;
  reg  [2*MYW-1:0] stage_pmv_y_reg;
  reg  [ 2*FW-1:0] stage_flags_reg;
  reg  [      1:0] stage_slot_reg;
  reg  [   IW-1:0] stage_col_reg;
  reg  [   IW-1:0] stage_row_reg;
  reg              stage_ctu_end_reg;
  reg              stage_row_last_reg;
  reg              stage_last_reg;
  reg  [   WW-1:0] stage_free_word_reg;

  wire             stage_take;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      stage_valid_reg <= 1'b0;
    end else if (blk_take) begin
      stage_valid_reg <= 1'b1;
    end else if (stage_take) begin
      stage_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (blk_take) begin
      stage_x_reg         <= blk_x;
      stage_y_reg         <= blk_y;
      stage_mv_x_reg      <= blk_mv_x;
      stage_mv_y_reg      <= blk_mv_y;
      stage_pmv_x_reg     <= blk_pmv_x;
      stage_pmv_y_reg     <= blk_pmv_y;
      stage_flags_reg     <= blk_flags;
      stage_slot_reg      <= ctu_slot_reg;
      stage_col_reg       <= ctu_col_reg;
      stage_row_reg       <= ctu_row_reg;
      stage_ctu_end_reg   <= ctu_blk_end;
      stage_row_last_reg  <= ctu_row_last_reg;
      stage_last_reg      <= ctu_last_reg;
      stage_free_word_reg <= ctu_free_word_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Geometry and issue
  // ---------------------------------------------------------------------------
  wire [                     7:0] geo_ok;
  wire [         2*`KME_XE_W+1:0] geo_ux;
  wire [         2*`KME_YE_W-1:0] geo_uy;
  wire [           `KME_XE_W-1:0] geo_x_lo;
  wire [           `KME_XE_W-1:0] geo_x_hi;
  wire [           `KME_YE_W-1:0] geo_y_lo;
  wire [           `KME_YE_W-1:0] geo_y_hi;
  wire [                     2:0] geo_rel_x;
  wire [                     2:0] geo_rel_y;
  wire [                     2:0] geo_col_last;
  wire [                     2:0] geo_row_last;
  wire [                     7:0] geo_mask_last;
  wire [2*`KME_FRAC_BASE_X_W-1:0] geo_base_x;
  wire [2*`KME_FRAC_BASE_Y_W-1:0] geo_base_y;

  kme_frac_seq_geom u_geom (
      .prm_width    (prm_width),
      .prm_height   (prm_height),
      .prm_block    (prm_block),
      .prm_range_x  (prm_range_x),
      .prm_range_y  (prm_range_y),
      .blk_x        (stage_x_reg),
      .blk_y        (stage_y_reg),
      .blk_mv_x     (stage_mv_x_reg),
      .blk_mv_y     (stage_mv_y_reg),
      .blk_pmv_x    (stage_pmv_x_reg),
      .blk_pmv_y    (stage_pmv_y_reg),
      .ctu_col      (stage_col_reg),
      .ctu_row      (stage_row_reg),
      .geo_ok       (geo_ok),
      .geo_ux       (geo_ux),
      .geo_uy       (geo_uy),
      .geo_x_lo     (geo_x_lo),
      .geo_x_hi     (geo_x_hi),
      .geo_y_lo     (geo_y_lo),
      .geo_y_hi     (geo_y_hi),
      .geo_rel_x    (geo_rel_x),
      .geo_rel_y    (geo_rel_y),
      .geo_col_last (geo_col_last),
      .geo_row_last (geo_row_last),
      .geo_mask_last(geo_mask_last),
      .geo_base_x   (geo_base_x),
      .geo_base_y   (geo_base_y)
  );

  wire                   tail_busy;
  wire                   retire;
  wire [            1:0] retire_fedge;
  wire [            1:0] block_fedge;
  wire                   dec_final;
  wire [            1:0] win_rd_valid;
  wire [2*`KME_XE_W-1:0] win_rd_x;
  wire [2*`KME_YE_W-1:0] win_rd_y;
  wire [            3:0] win_rd_use;
  wire [ `KME_TAG_W-1:0] win_rd_tag;
  wire [            1:0] gd_release;
  wire [`KME_WORD_W-1:0] gd_release_word;
  wire                   last_release;
  wire                   issue_busy;

  kme_frac_seq_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_clear       (job_clear),
      .prm_two_ref     (prm_two_ref),
      .stage_valid     (stage_valid_reg),
      .stage_take      (stage_take),
      .geo_ok          (geo_ok),
      .geo_ux          (geo_ux),
      .geo_uy          (geo_uy),
      .geo_x_lo        (geo_x_lo),
      .geo_x_hi        (geo_x_hi),
      .geo_y_lo        (geo_y_lo),
      .geo_y_hi        (geo_y_hi),
      .geo_rel_x       (geo_rel_x),
      .geo_rel_y       (geo_rel_y),
      .geo_col_last    (geo_col_last),
      .geo_row_last    (geo_row_last),
      .geo_mask_last   (geo_mask_last),
      .geo_base_x      (geo_base_x),
      .geo_base_y      (geo_base_y),
      .stage_slot      (stage_slot_reg),
      .stage_ctu_end   (stage_ctu_end_reg),
      .stage_row_last  (stage_row_last_reg),
      .stage_last      (stage_last_reg),
      .stage_free_word (stage_free_word_reg),
      .tail_busy       (tail_busy),
      .retire          (retire),
      .retire_fedge    (retire_fedge),
      .block_fedge     (block_fedge),
      .dec_final       (dec_final),
      .cb_rd_valid     (cb_rd_valid),
      .cb_rd_ready     (cb_rd_ready),
      .cb_rd_slot      (cb_rd_slot),
      .cb_rd_trow      (cb_rd_trow),
      .cb_rd_tcol      (cb_rd_tcol),
      .cb_rd_tag       (cb_rd_tag),
      .win_rd_valid    (win_rd_valid),
      .win_rd_ready    ({win1_rd_ready, win0_rd_ready}),
      .win_rd_x        (win_rd_x),
      .win_rd_y        (win_rd_y),
      .win_rd_use      (win_rd_use),
      .win_rd_tag      (win_rd_tag),
      .cb_release_valid(cb_release_valid),
      .cb_release_slot (cb_release_slot),
      .gd_release      (gd_release),
      .gd_release_word (gd_release_word),
      .row_release     (row_release),
      .last_release    (last_release),
      .ln_slot         (ln_slot),
      .ln_first        (ln_first),
      .ln_last         (ln_last),
      .ln_round_end    (ln_round_end),
      .ln_final        (ln_final),
      .ln_cand         (ln_cand),
      .ln_quad         (ln_quad),
      .ln_row_mask     (ln_row_mask),
      .ln_eval         (ln_eval),
      .ln_dx           (ln_dx),
      .ln_dy           (ln_dy),
      .ln_sel_x        (ln_sel_x),
      .ln_sel_y        (ln_sel_y),
      .ln_base_x       (ln_base_x),
      .ln_base_y       (ln_base_y),
      .dec_valid       (dec_valid),
      .dec_dx          (dec_dx),
      .dec_dy          (dec_dy),
      .busy            (issue_busy)
  );

  assign win0_rd_valid        = win_rd_valid[0];
  assign win0_rd_x            = win_rd_x[`KME_XE_W-1:0];
  assign win0_rd_y            = win_rd_y[`KME_YE_W-1:0];
  assign win0_rd_use          = win_rd_use[1:0];
  assign win0_rd_tag          = win_rd_tag;
  assign win1_rd_valid        = win_rd_valid[1];
  assign win1_rd_x            = win_rd_x[2*`KME_XE_W-1:`KME_XE_W];
  assign win1_rd_y            = win_rd_y[2*`KME_YE_W-1:`KME_YE_W];
  assign win1_rd_use          = win_rd_use[3:2];
  assign win1_rd_tag          = win_rd_tag;
  assign win0_gd_release      = gd_release[0];
  assign win1_gd_release      = gd_release[1];
  assign win0_gd_release_word = gd_release_word;
  assign win1_gd_release_word = gd_release_word;

  // ---------------------------------------------------------------------------
  // Record fields of the block under issue and of the tail block
  // ---------------------------------------------------------------------------
  // The tail block has sent its last slot and waits for its round 2
  // decisions (one reference) or its bi result (two references).
  reg [     11:0] issue_x_reg;
  reg [     11:0] issue_y_reg;
  reg [2*MXW-1:0] issue_mv_x_reg;
  reg [2*MYW-1:0] issue_mv_y_reg;
  reg [ 2*FW-1:0] issue_flags_reg;
  reg             tail_busy_reg;
  reg [     11:0] tail_x_reg;
  reg [     11:0] tail_y_reg;
  reg [2*MXW-1:0] tail_mv_x_reg;
  reg [2*MYW-1:0] tail_mv_y_reg;
  reg [ 2*FW-1:0] tail_flags_reg;
  reg [      1:0] tail_fedge_reg;

  always @(posedge clk) begin
    if (stage_take) begin
      issue_x_reg     <= stage_x_reg;
      issue_y_reg     <= stage_y_reg;
      issue_mv_x_reg  <= stage_mv_x_reg;
      issue_mv_y_reg  <= stage_mv_y_reg;
      issue_flags_reg <= stage_flags_reg;
    end
    if (retire) begin
      tail_x_reg     <= issue_x_reg;
      tail_y_reg     <= issue_y_reg;
      tail_mv_x_reg  <= issue_mv_x_reg;
      tail_mv_y_reg  <= issue_mv_y_reg;
      tail_flags_reg <= issue_flags_reg;
      tail_fedge_reg <= retire_fedge;
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // Round 2 decisions push the uni records, reference 1 one cycle after
  // reference 0. The bi result waits behind them. The issue holds a block's
  // quarter round until the tail block is gone, so the next block's uni
  // records can never overtake a bi record.
  wire    [     11:0] src_x = prm_two_ref ? issue_x_reg : tail_x_reg;
  wire    [     11:0] src_y = prm_two_ref ? issue_y_reg : tail_y_reg;
  wire    [2*MXW-1:0] src_mv_x = prm_two_ref ? issue_mv_x_reg : tail_mv_x_reg;
  wire    [2*MYW-1:0] src_mv_y = prm_two_ref ? issue_mv_y_reg : tail_mv_y_reg;
  wire    [ 2*FW-1:0] src_flags = prm_two_ref ? issue_flags_reg : tail_flags_reg;
  wire    [      1:0] src_fedge = prm_two_ref ? block_fedge : tail_fedge_reg;

  reg     [2*QXW-1:0] uni_mv_x;
  reg     [2*QYW-1:0] uni_mv_y;
  integer             n;

  always @* begin
    for (n = 0; n < 2; n = n + 1) begin : refined
      reg [MXW-1:0] mv_x;
      reg [MYW-1:0] mv_y;
      reg [ OW-1:0] ofs_x;
      reg [ OW-1:0] ofs_y;
      mv_x = src_mv_x[MXW*n+:MXW];
      mv_y = src_mv_y[MYW*n+:MYW];
      ofs_x = dec_dx[OW*n+:OW];
      ofs_y = dec_dy[OW*n+:OW];
      uni_mv_x[QXW*n+:QXW] = {mv_x, 2'b00} + {{(QXW - OW) {ofs_x[OW-1]}}, ofs_x};
      uni_mv_y[QYW*n+:QYW] = {mv_y, 2'b00} + {{(QYW - OW) {ofs_y[OW-1]}}, ofs_y};
    end
  end

  reg            rec_valid_reg;
  reg            rec_bi_reg;
  reg            rec_ref_reg;
  reg  [   11:0] rec_x_reg;
  reg  [   11:0] rec_y_reg;
  reg  [QXW-1:0] rec_mv_x_reg;
  reg  [QYW-1:0] rec_mv_y_reg;
  reg  [SAW-1:0] rec_satd_reg;
  reg  [COW-1:0] rec_cost_reg;
  reg  [ FW-1:0] rec_flags_reg;
  reg            rec_fedge_reg;

  reg            hold_valid_reg;
  reg  [   11:0] hold_x_reg;
  reg  [   11:0] hold_y_reg;
  reg  [QXW-1:0] hold_mv_x_reg;
  reg  [QYW-1:0] hold_mv_y_reg;
  reg  [SAW-1:0] hold_satd_reg;
  reg  [COW-1:0] hold_cost_reg;
  reg  [ FW-1:0] hold_flags_reg;
  reg            hold_fedge_reg;

  reg            bi_pend_reg;
  reg  [SAW-1:0] bi_satd_reg;
  reg  [COW-1:0] bi_cost_reg;
  reg  [BVW-1:0] bi_vcost_reg;

  wire           push_hold = !dec_final && hold_valid_reg;
  wire           push_bi = !dec_final && !hold_valid_reg && bi_pend_reg;
  wire [ VW-1:0] vcost_1 = dec_vcost[2*VW-1:VW] & {VW{prm_two_ref}};

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      rec_valid_reg  <= 1'b0;
      hold_valid_reg <= 1'b0;
      bi_pend_reg    <= 1'b0;
      tail_busy_reg  <= 1'b0;
    end else begin
      rec_valid_reg <= dec_final || push_hold || push_bi;
      if (dec_final) hold_valid_reg <= prm_two_ref;
      else if (push_hold) hold_valid_reg <= 1'b0;
      if (bi_valid) bi_pend_reg <= 1'b1;
      else if (push_bi) bi_pend_reg <= 1'b0;
      if (retire) tail_busy_reg <= 1'b1;
      else if ((dec_final && !prm_two_ref) || push_bi) tail_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dec_final) begin
      rec_bi_reg     <= 1'b0;
      rec_ref_reg    <= 1'b0;
      rec_x_reg      <= src_x;
      rec_y_reg      <= src_y;
      rec_mv_x_reg   <= uni_mv_x[QXW-1:0];
      rec_mv_y_reg   <= uni_mv_y[QYW-1:0];
      rec_satd_reg   <= dec_satd[SAW-1:0];
      rec_cost_reg   <= dec_cost[COW-1:0];
      rec_flags_reg  <= src_flags[FW-1:0];
      rec_fedge_reg  <= src_fedge[0];
      hold_x_reg     <= src_x;
      hold_y_reg     <= src_y;
      hold_mv_x_reg  <= uni_mv_x[2*QXW-1:QXW];
      hold_mv_y_reg  <= uni_mv_y[2*QYW-1:QYW];
      hold_satd_reg  <= dec_satd[2*SAW-1:SAW];
      hold_cost_reg  <= dec_cost[2*COW-1:COW];
      hold_flags_reg <= src_flags[2*FW-1:FW];
      hold_fedge_reg <= src_fedge[1];
      bi_vcost_reg   <= {1'b0, dec_vcost[VW-1:0]} + {1'b0, vcost_1};
    end else if (push_hold) begin
      rec_bi_reg    <= 1'b0;
      rec_ref_reg   <= 1'b1;
      rec_x_reg     <= hold_x_reg;
      rec_y_reg     <= hold_y_reg;
      rec_mv_x_reg  <= hold_mv_x_reg;
      rec_mv_y_reg  <= hold_mv_y_reg;
      rec_satd_reg  <= hold_satd_reg;
      rec_cost_reg  <= hold_cost_reg;
      rec_flags_reg <= hold_flags_reg;
      rec_fedge_reg <= hold_fedge_reg;
    end else if (push_bi) begin
      rec_bi_reg    <= 1'b1;
      rec_ref_reg   <= 1'b0;
      rec_x_reg     <= tail_x_reg;
      rec_y_reg     <= tail_y_reg;
      rec_mv_x_reg  <= {QXW{1'b0}};
      rec_mv_y_reg  <= {QYW{1'b0}};
      rec_satd_reg  <= bi_satd_reg;
      rec_cost_reg  <= bi_cost_reg;
      rec_flags_reg <= {FW{1'b0}};
      rec_fedge_reg <= 1'b0;
    end
    if (bi_valid) begin
      bi_satd_reg <= bi_satd;
      bi_cost_reg <= bi_cost;
    end
  end

  assign tail_busy   = tail_busy_reg;
  assign rec_valid   = rec_valid_reg;
  assign rec_bi      = rec_bi_reg;
  assign rec_ref     = rec_ref_reg;
  assign rec_block_x = rec_x_reg;
  assign rec_block_y = rec_y_reg;
  assign rec_mv_x    = rec_mv_x_reg;
  assign rec_mv_y    = rec_mv_y_reg;
  assign rec_satd    = rec_satd_reg;
  assign rec_cost    = rec_cost_reg;
  assign rec_flags   = rec_flags_reg;
  assign rec_fedge   = rec_fedge_reg;
  assign bi_vcost    = bi_vcost_reg;

  // ---------------------------------------------------------------------------
  // Idle and done
  // ---------------------------------------------------------------------------
  reg last_release_reg;
  reg done_reg;

  wire quiet = !stage_valid_reg && !issue_busy && !tail_busy_reg && !rec_valid_reg &&
      !hold_valid_reg && !bi_pend_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      last_release_reg <= 1'b0;
      done_reg         <= 1'b0;
    end else begin
      if (last_release) last_release_reg <= 1'b1;
      if (last_release_reg && quiet) done_reg <= 1'b1;
    end
  end

  assign idle = quiet;
  assign done = done_reg;

endmodule
