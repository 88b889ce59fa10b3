// =============================================================================
// kme_search_ctx.v : one search context, rounds, neighborhood and best point
// =============================================================================
`include "kme_defs.vh"

module kme_search_ctx #(
    parameter [`KME_CTX_W-1:0] CTX_ID = 0
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    // Job parameters
    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire [    `KME_RX_W-1:0] prm_range_x,
    input wire [    `KME_RY_W-1:0] prm_range_y,
    input wire [   `KME_CAP_W-1:0] prm_cap,
    input wire [  `KME_COST_W-1:0] prm_early,

    // Dispatch
    input  wire                      dsp_valid,
    input  wire [              11:0] dsp_block_x,
    input  wire [              11:0] dsp_block_y,
    input  wire                      dsp_ref,
    input  wire [`KME_REC_IDX_W-1:0] dsp_index,
    input  wire                      dsp_half,
    input  wire [               1:0] dsp_slot,
    output wire                      busy,

    // Predictor answer of the dispatched search
    input wire                   pa_valid,
    input wire [`KME_PRED_N-1:0] pa_avail,
    input wire [`KME_MV_X_W-1:0] pa_left_x,
    input wire [`KME_MV_Y_W-1:0] pa_left_y,
    input wire [`KME_MV_X_W-1:0] pa_above_x,
    input wire [`KME_MV_Y_W-1:0] pa_above_y,
    input wire [`KME_MV_X_W-1:0] pa_aright_x,
    input wire [`KME_MV_Y_W-1:0] pa_aright_y,
    input wire [  `KME_FV_W-1:0] pa_coloc_x,
    input wire [  `KME_FV_W-1:0] pa_coloc_y,
    input wire [`KME_MV_X_W-1:0] pa_pmv_x,
    input wire [`KME_MV_Y_W-1:0] pa_pmv_y,

    // Current tile read
    output wire                      cbq_valid,
    input  wire                      cbq_grant,
    output wire [               1:0] cbq_slot,
    output wire [               1:0] cbq_trow,
    output wire [               1:0] cbq_tcol,
    input  wire                      cb_rs_valid,
    input  wire [    `KME_TAG_W-1:0] cb_rs_tag,
    input  wire [`KME_TILE_BITS-1:0] cb_rs_tile,

    // Point offered to the issue stage
    output wire                 pt_valid,
    output wire                 pt_win,
    output wire                 pt_ref,
    output wire [`KME_XE_W-1:0] pt_x,
    output wire [`KME_YE_W-1:0] pt_y,
    output wire [          1:0] pt_use,
    output wire [          5:0] pt_abs_x,
    output wire [          5:0] pt_abs_y,
    output wire [          2:0] pt_k,
    output wire [          3:0] pt_tiles,
    output wire [          1:0] pt_quad,
    input  wire                 pt_grant,

    // Neighborhood window reads
    output wire                 ld_valid,
    output wire [`KME_XE_W-1:0] ld_x,
    output wire [`KME_YE_W-1:0] ld_y,
    output wire [          1:0] ld_use,
    output wire                 ld_qx,
    output wire                 ld_qy,
    input  wire                 ld_grant,
    input  wire                 ld_ret,

    // Reuse register control
    output wire       sh_valid,
    output wire [2:0] sh_dx,
    output wire [2:0] sh_dy,
    output wire [2:0] sel_x,
    output wire [2:0] sel_y,

    // Operands held for the SAD array
    output wire [`KME_TILE_BITS-1:0] cur_tile,
    output wire [              15:0] col_valid,
    output wire [              15:0] row_valid,

    // SAD results of this context
    input wire                   sr_valid,
    input wire [            2:0] sr_k,
    input wire [ `KME_SAD_W-1:0] sr_sad,
    input wire [`KME_COST_W-1:0] sr_cost,

    // Finished search
    output wire                      fin_valid,
    input  wire                      fin_grant,
    output wire                      fin_half,
    output wire [`KME_REC_IDX_W-1:0] fin_index,
    output wire [              11:0] fin_block_x,
    output wire [              11:0] fin_block_y,
    output wire                      fin_ref,
    output wire [   `KME_MV_X_W-1:0] fin_mv_x,
    output wire [   `KME_MV_Y_W-1:0] fin_mv_y,
    output wire [    `KME_SAD_W-1:0] fin_sad,
    output wire [   `KME_COST_W-1:0] fin_cost,
    output wire [   `KME_FLAG_W-1:0] fin_flags,
    output wire [   `KME_MV_X_W-1:0] fin_pmv_x,
    output wire [   `KME_MV_Y_W-1:0] fin_pmv_y
);

  // ---------------------------------------------------------------------------
  // States and round kinds
  // ---------------------------------------------------------------------------
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CUR = 3'd1;
  localparam [2:0] ST_ROUND = 3'd2;
  localparam [2:0] ST_DECIDE = 3'd3;
  localparam [2:0] ST_FINISH = 3'd4;

  localparam [1:0] KIND_PRED = 2'd0;
  localparam [1:0] KIND_LARGE = 2'd1;
  localparam [1:0] KIND_SMALL = 2'd2;

  localparam [2:0] LAST_PRED = 3'd4;
  localparam [2:0] LAST_LARGE = 3'd7;
  localparam [2:0] LAST_SMALL = 3'd3;

  localparam [2:0] OFS_0 = 3'b000;
  localparam [2:0] OFS_P1 = 3'b001;
  localparam [2:0] OFS_P2 = 3'b010;
  localparam [2:0] OFS_M1 = 3'b111;
  localparam [2:0] OFS_M2 = 3'b110;

  localparam XW = `KME_MV_X_W;
  localparam YW = `KME_MV_Y_W;
  localparam SW = 14;

  // Blocks of 32x32 and 64x64 stream their tiles from the window and the
  // current CTU buffer for every point, without the reuse registers.
  wire stream = prm_block[1];

  // ---------------------------------------------------------------------------
  // Diamond offsets in evaluation order
  // ---------------------------------------------------------------------------
  function [5:0] offset;
    input [1:0] kind;
    input [2:0] k;
    begin
      offset = 6'b000_000;
      if (kind == KIND_LARGE) begin
        case (k)
          3'd0:    offset = {OFS_0, OFS_M2};
          3'd1:    offset = {OFS_M1, OFS_M1};
          3'd2:    offset = {OFS_P1, OFS_M1};
          3'd3:    offset = {OFS_M2, OFS_0};
          3'd4:    offset = {OFS_P2, OFS_0};
          3'd5:    offset = {OFS_M1, OFS_P1};
          3'd6:    offset = {OFS_P1, OFS_P1};
          default: offset = {OFS_0, OFS_P2};
        endcase
      end else if (kind == KIND_SMALL) begin
        case (k[1:0])
          2'd0:    offset = {OFS_0, OFS_M1};
          2'd1:    offset = {OFS_M1, OFS_0};
          2'd2:    offset = {OFS_P1, OFS_0};
          default: offset = {OFS_0, OFS_P1};
        endcase
      end
    end
  endfunction

  // Words of the search window that a read may touch. A neighborhood read can
  // start up to two columns left of extended column 0, so x is taken as signed.
  function [1:0] word_use;
    input [SW-1:0] x;
    input [`KME_WORD_W-1:0] lo;
    input [`KME_WORD_W-1:0] hi;
    reg [SW-5:0] w0;
    reg [SW-5:0] w1;
    begin
      w0 = x[SW-1:4];
      w1 = w0 + 1'b1;
      word_use[0] = ($signed(w0) >= $signed({1'b0, lo})) && ($signed(w0) <= $signed({1'b0, hi}));
      word_use[1] = (x[3:0] != 4'd0) && ($signed(w1) >= $signed({1'b0, lo})) &&
          ($signed(w1) <= $signed({1'b0, hi}));
    end
  endfunction


  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  reg  [               2:0] st_reg;
  reg  [               2:0] st_next;
  reg                       cbq_pend_reg;
  reg                       cbq_pend_next;
  reg                       cur_wait_reg;
  reg                       cur_wait_next;
  reg                       cur_have_reg;
  reg                       cur_have_next;
  reg                       answer_wait_reg;
  reg                       answer_wait_next;
  reg  [               1:0] kind_reg;
  reg  [               1:0] kind_next;
  reg  [               2:0] k_reg;
  reg  [               2:0] k_next;
  reg                       scan_done_reg;
  reg                       scan_done_next;
  reg                       best_valid_reg;
  reg                       best_valid_next;
  reg                       improved_reg;
  reg                       improved_next;
  reg  [    `KME_CAP_W-1:0] iter_reg;
  reg  [    `KME_CAP_W-1:0] iter_next;
  reg                       cap_flag_reg;
  reg                       cap_flag_next;
  reg                       edge_flag_reg;
  reg                       edge_flag_next;
  reg                       early_flag_reg;
  reg                       early_flag_next;
  reg                       p_valid_reg;
  reg                       p_valid_next;
  reg  [               3:0] out_reg;
  reg  [               3:0] out_next;
  reg  [               3:0] ld_mask_reg;
  reg  [               3:0] ld_mask_next;
  reg  [               2:0] ld_out_reg;
  reg  [               2:0] ld_out_next;
  reg                       sh_valid_reg;
  reg                       sh_valid_next;

  // Search payload, written before use and guarded by the state
  reg  [              11:0] block_x_reg;
  reg  [              11:0] block_y_reg;
  reg                       ref_reg;
  reg  [`KME_REC_IDX_W-1:0] index_reg;
  reg                       half_reg;
  reg  [               1:0] slot_reg;
  reg  [`KME_TILE_BITS-1:0] cur_tile_reg;
  reg  [            XW-1:0] center_x_reg;
  reg  [            YW-1:0] center_y_reg;
  reg  [            XW-1:0] best_x_reg;
  reg  [            YW-1:0] best_y_reg;
  reg  [    `KME_SAD_W-1:0] best_sad_reg;
  reg  [   `KME_COST_W-1:0] best_cost_reg;
  reg                       p_win_reg;
  reg  [            SW-1:0] p_x_reg;
  reg  [     `KME_YE_W-1:0] p_y_reg;
  reg  [               5:0] p_abs_x_reg;
  reg  [               5:0] p_abs_y_reg;
  reg  [               2:0] p_k_reg;
  reg  [               2:0] p_sel_x_reg;
  reg  [               2:0] p_sel_y_reg;
  reg  [            SW-1:0] nb_x_reg;
  reg  [     `KME_YE_W-1:0] nb_y_reg;
  reg  [               2:0] grant_sel_x_reg;
  reg  [               2:0] grant_sel_y_reg;
  reg  [               2:0] sel_x_reg;
  reg  [               2:0] sel_y_reg;
  reg  [               2:0] sh_dx_reg;
  reg  [               2:0] sh_dy_reg;

  // ---------------------------------------------------------------------------
  // Predictor round points
  // ---------------------------------------------------------------------------
  wire [            XW-1:0] pmv_x;
  wire [            YW-1:0] pmv_y;
  wire [            XW-1:0] round_x;
  wire [            YW-1:0] round_y;
  wire                      round_keep;
  wire                      round_outside;
  wire [            XW-1:0] result_round_x;
  wire [            YW-1:0] result_round_y;

  kme_search_ctx_pred u_pred (
      .clk         (clk),
      .prm_range_x (prm_range_x),
      .prm_range_y (prm_range_y),
      .pa_valid    (pa_valid),
      .pa_avail    (pa_avail),
      .pa_left_x   (pa_left_x),
      .pa_left_y   (pa_left_y),
      .pa_above_x  (pa_above_x),
      .pa_above_y  (pa_above_y),
      .pa_aright_x (pa_aright_x),
      .pa_aright_y (pa_aright_y),
      .pa_coloc_x  (pa_coloc_x),
      .pa_coloc_y  (pa_coloc_y),
      .pa_pmv_x    (pa_pmv_x),
      .pa_pmv_y    (pa_pmv_y),
      .pmv_x       (pmv_x),
      .pmv_y       (pmv_y),
      .scan_k      (k_reg),
      .scan_x      (round_x),
      .scan_y      (round_y),
      .scan_keep   (round_keep),
      .scan_outside(round_outside),
      .result_k    (sr_k),
      .result_x    (result_round_x),
      .result_y    (result_round_y)
  );

  // ---------------------------------------------------------------------------
  // Candidate point of the scan
  // ---------------------------------------------------------------------------
  wire [5:0] scan_offset = offset(kind_reg, k_reg);
  wire [2:0] scan_off_x = scan_offset[5:3];
  wire [2:0] scan_off_y = scan_offset[2:0];
  wire in_pred_round = (kind_reg == KIND_PRED);
  wire [XW-1:0] diamond_x = center_x_reg + {{(XW - 3) {scan_off_x[2]}}, scan_off_x};
  wire [YW-1:0] diamond_y = center_y_reg + {{(YW - 3) {scan_off_y[2]}}, scan_off_y};
  wire [XW-1:0] cand_x = in_pred_round ? round_x : diamond_x;
  wire [YW-1:0] cand_y = in_pred_round ? round_y : diamond_y;

  wire [XW:0] diamond_x_wide = {diamond_x[XW-1], diamond_x};
  wire [YW:0] diamond_y_wide = {diamond_y[YW-1], diamond_y};
  wire [XW:0] limit_x_pos = {{(XW + 1 - `KME_RX_W) {1'b0}}, prm_range_x};
  wire [YW:0] limit_y_pos = {{(YW + 1 - `KME_RY_W) {1'b0}}, prm_range_y};
  wire [XW:0] limit_x_neg = ~limit_x_pos + 1'b1;
  wire [YW:0] limit_y_neg = ~limit_y_pos + 1'b1;
  wire diamond_right = $signed(diamond_x_wide) > $signed(limit_x_pos);
  wire diamond_left = $signed(diamond_x_wide) < $signed(limit_x_neg);
  wire diamond_below = $signed(diamond_y_wide) > $signed(limit_y_pos);
  wire diamond_above = $signed(diamond_y_wide) < $signed(limit_y_neg);
  wire diamond_outside = diamond_right || diamond_left || diamond_below || diamond_above;

  wire pred_skip = in_pred_round && !round_keep;
  wire cand_outside = in_pred_round ? round_outside : diamond_outside;

  // Vector cost indices are taken relative to the predicted vector
  wire [XW:0] cand_rel_x = {cand_x[XW-1], cand_x} - {pmv_x[XW-1], pmv_x};
  wire [YW:0] cand_rel_y = {cand_y[YW-1], cand_y} - {pmv_y[YW-1], pmv_y};
  wire [XW:0] cand_mag_x = cand_rel_x[XW] ? ~cand_rel_x + 1'b1 : cand_rel_x;
  wire [YW:0] cand_mag_y = cand_rel_y[YW] ? ~cand_rel_y + 1'b1 : cand_rel_y;
  wire [5:0] cand_abs_x = (cand_mag_x > 63) ? 6'd63 : cand_mag_x[5:0];
  wire [5:0] cand_abs_y = (cand_mag_y > 63) ? 6'd63 : cand_mag_y[5:0];

  wire cand_seen;
  wire loading = (ld_mask_reg != 4'd0) || (ld_out_reg != 3'd0);

  // The scan may fill its point register in the cycle that the last tile is
  // written, because the point issues a cycle later and the reuse registers
  // read it one more cycle after that.
  wire load_ending = (ld_mask_reg == 4'd0) && (ld_out_reg == {2'd0, ld_ret});
  wire        [        2:0] k_last = (kind_reg == KIND_LARGE) ? LAST_LARGE :
                                     (kind_reg == KIND_SMALL) ? LAST_SMALL : LAST_PRED;
  wire                      scan_en = (st_reg == ST_ROUND) && load_ending && !scan_done_reg &&
                                      (!p_valid_reg || pt_grant);
  wire scan_use = scan_en && !pred_skip;
  wire scan_take = scan_use && !cand_outside && !cand_seen;

  kme_search_visited u_visited (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (st_reg == ST_IDLE),
      .push   (scan_take),
      .push_x (cand_x),
      .push_y (cand_y),
      .check_x(cand_x),
      .check_y(cand_y),
      .hit    (cand_seen)
  );

  // ---------------------------------------------------------------------------
  // Returned SAD results
  // ---------------------------------------------------------------------------
  wire [5:0] result_offset = offset(kind_reg, sr_k);
  wire [2:0] result_off_x = result_offset[5:3];
  wire [2:0] result_off_y = result_offset[2:0];
  wire [XW-1:0] result_diamond_x = center_x_reg + {{(XW - 3) {result_off_x[2]}}, result_off_x};
  wire [YW-1:0] result_diamond_y = center_y_reg + {{(YW - 3) {result_off_y[2]}}, result_off_y};
  wire [XW-1:0] result_x = in_pred_round ? result_round_x : result_diamond_x;
  wire [YW-1:0] result_y = in_pred_round ? result_round_y : result_diamond_y;
  wire result_better = sr_valid && (!best_valid_reg || (sr_cost < best_cost_reg));

  // ---------------------------------------------------------------------------
  // Round decision
  // ---------------------------------------------------------------------------
  // The round ends with its last result, so the decision sees the updated
  // best point in the next cycle.
  wire                      round_end = (st_reg == ST_ROUND) && !loading && scan_done_reg &&
                                        !p_valid_reg && (out_reg == {3'd0, sr_valid});
  wire converged = (kind_reg == KIND_SMALL) && !improved_reg;
  wire early_hit = (prm_early != {`KME_COST_W{1'b0}}) && (best_cost_reg < prm_early);
  wire cap_hit = (iter_reg >= prm_cap);
  wire [XW-1:0] move_x = best_x_reg - center_x_reg;
  wire [YW-1:0] move_y = best_y_reg - center_y_reg;
  wire moved_x = (move_x != {XW{1'b0}});
  wire moved_y = (move_y != {YW{1'b0}});
  wire refill_qx = !move_x[XW-1];
  wire refill_qy = !move_y[YW-1];

  reg [3:0] refill;

  always @* begin
    refill = 4'd0;
    if (moved_x) begin
      refill[{1'b0, refill_qx}] = 1'b1;
      refill[{1'b1, refill_qx}] = 1'b1;
    end
    if (moved_y) begin
      refill[{refill_qy, 1'b0}] = 1'b1;
      refill[{refill_qy, 1'b1}] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Control next state
  // ---------------------------------------------------------------------------
  wire [`KME_TAG_W-1:0] own_tag = {{(`KME_TAG_W - `KME_CTX_W) {1'b0}}, CTX_ID};
  wire cur_arrive = (st_reg == ST_CUR) && cur_wait_reg && cb_rs_valid && (cb_rs_tag == own_tag);
  wire cur_ready = cur_have_reg || cur_arrive;
  wire answer_ready = !answer_wait_reg || pa_valid;

  always @* begin
    st_next          = st_reg;
    cbq_pend_next    = cbq_pend_reg;
    cur_wait_next    = cur_wait_reg;
    cur_have_next    = cur_have_reg;
    answer_wait_next = answer_wait_reg;
    kind_next        = kind_reg;
    k_next           = k_reg;
    scan_done_next   = scan_done_reg;
    best_valid_next  = best_valid_reg;
    improved_next    = improved_reg;
    iter_next        = iter_reg;
    cap_flag_next    = cap_flag_reg;
    edge_flag_next   = edge_flag_reg;
    early_flag_next  = early_flag_reg;
    p_valid_next     = p_valid_reg;
    out_next         = out_reg;
    ld_mask_next     = ld_mask_reg;
    ld_out_next      = ld_out_reg;
    sh_valid_next    = 1'b0;

    // Scan and issue
    if (pt_grant) p_valid_next = 1'b0;
    if (scan_en) begin
      if (scan_use && cand_outside) edge_flag_next = 1'b1;
      if (scan_take) p_valid_next = 1'b1;
      if (k_reg == k_last) scan_done_next = 1'b1;
      else k_next = k_reg + 3'd1;
    end
    out_next = out_reg + {3'd0, pt_grant} - {3'd0, sr_valid};
    if (result_better) begin
      best_valid_next = 1'b1;
      if (kind_reg != KIND_PRED) improved_next = 1'b1;
    end

    // Neighborhood reads
    if (ld_grant) ld_mask_next = ld_mask_reg & (ld_mask_reg - 4'd1);
    ld_out_next = ld_out_reg + {2'd0, ld_grant} - {2'd0, ld_ret};

    case (st_reg)
      ST_IDLE: begin
        if (dsp_valid) begin
          st_next          = ST_CUR;
          cbq_pend_next    = !stream;
          cur_wait_next    = 1'b0;
          cur_have_next    = stream;
          answer_wait_next = 1'b1;
          kind_next        = KIND_PRED;
          k_next           = 3'd0;
          scan_done_next   = 1'b0;
          best_valid_next  = 1'b0;
          improved_next    = 1'b0;
          iter_next        = {`KME_CAP_W{1'b0}};
          cap_flag_next    = 1'b0;
          edge_flag_next   = 1'b0;
          early_flag_next  = 1'b0;
          p_valid_next     = 1'b0;
          out_next         = 4'd0;
          ld_mask_next     = 4'd0;
          ld_out_next      = 3'd0;
        end
      end
      ST_CUR: begin
        if (cbq_grant) begin
          cbq_pend_next = 1'b0;
          cur_wait_next = 1'b1;
        end
        if (cur_arrive) begin
          cur_wait_next = 1'b0;
          cur_have_next = 1'b1;
        end
        if (pa_valid) answer_wait_next = 1'b0;
        if (cur_ready && answer_ready) st_next = ST_ROUND;
      end
      ST_ROUND: begin
        if (round_end) st_next = ST_DECIDE;
      end
      ST_DECIDE: begin
        if (converged) begin
          st_next = ST_FINISH;
        end else if (early_hit) begin
          cap_flag_next   = 1'b1;
          early_flag_next = 1'b1;
          st_next         = ST_FINISH;
        end else if (cap_hit) begin
          cap_flag_next = 1'b1;
          st_next       = ST_FINISH;
        end else begin
          st_next        = ST_ROUND;
          iter_next      = iter_reg + 1'b1;
          k_next         = 3'd0;
          scan_done_next = 1'b0;
          improved_next  = 1'b0;
          case (kind_reg)
            KIND_PRED: begin
              kind_next    = KIND_LARGE;
              ld_mask_next = stream ? 4'd0 : 4'b1111;
            end
            KIND_LARGE: begin
              kind_next     = improved_reg ? KIND_LARGE : KIND_SMALL;
              ld_mask_next  = (improved_reg && !stream) ? refill : 4'd0;
              sh_valid_next = improved_reg && !stream;
            end
            default: begin
              kind_next     = KIND_SMALL;
              ld_mask_next  = stream ? 4'd0 : refill;
              sh_valid_next = !stream;
            end
          endcase
        end
      end
      ST_FINISH: begin
        if (fin_grant) st_next = ST_IDLE;
      end
      default: st_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      st_reg          <= ST_IDLE;
      cbq_pend_reg    <= 1'b0;
      cur_wait_reg    <= 1'b0;
      cur_have_reg    <= 1'b0;
      answer_wait_reg <= 1'b0;
      kind_reg        <= KIND_PRED;
      k_reg           <= 3'd0;
      scan_done_reg   <= 1'b0;
      best_valid_reg  <= 1'b0;
      improved_reg    <= 1'b0;
      iter_reg        <= {`KME_CAP_W{1'b0}};
      cap_flag_reg    <= 1'b0;
      edge_flag_reg   <= 1'b0;
      early_flag_reg  <= 1'b0;
      p_valid_reg     <= 1'b0;
      out_reg         <= 4'd0;
      ld_mask_reg     <= 4'd0;
      ld_out_reg      <= 3'd0;
      sh_valid_reg    <= 1'b0;
    end else begin
      st_reg          <= st_next;
      cbq_pend_reg    <= cbq_pend_next;
      cur_wait_reg    <= cur_wait_next;
      cur_have_reg    <= cur_have_next;
      answer_wait_reg <= answer_wait_next;
      kind_reg        <= kind_next;
      k_reg           <= k_next;
      scan_done_reg   <= scan_done_next;
      best_valid_reg  <= best_valid_next;
      improved_reg    <= improved_next;
      iter_reg        <= iter_next;
      cap_flag_reg    <= cap_flag_next;
      edge_flag_reg   <= edge_flag_next;
      early_flag_reg  <= early_flag_next;
      p_valid_reg     <= p_valid_next;
      out_reg         <= out_next;
      ld_mask_reg     <= ld_mask_next;
      ld_out_reg      <= ld_out_next;
      sh_valid_reg    <= sh_valid_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Search payload
  // ---------------------------------------------------------------------------
  wire [         SW-1:0] base_x;
  wire [  `KME_YE_W-1:0] base_y;
  wire [`KME_WORD_W-1:0] word_lo;
  wire [`KME_WORD_W-1:0] word_hi;
  wire [           15:0] last_cols;
  wire [           15:0] last_rows;
  wire [            1:0] last_tile_x;
  wire [            1:0] last_tile_y;

  kme_search_ctx_geom #(
      .SW(SW)
  ) u_geom (
      .clk        (clk),
      .prm_width  (prm_width),
      .prm_height (prm_height),
      .prm_block  (prm_block),
      .prm_range_x(prm_range_x),
      .load       (st_reg == ST_CUR),
      .tile_col   (block_x_reg[11:4]),
      .tile_row   (block_y_reg[11:4]),
      .base_x     (base_x),
      .base_y     (base_y),
      .word_lo    (word_lo),
      .word_hi    (word_hi),
      .col_valid  (last_cols),
      .row_valid  (last_rows),
      .tiles_x    (last_tile_x),
      .tiles_y    (last_tile_y)
  );

  // The reference selects which window's responses this context sees, so it
  // is reset like control state even before the first search.
  always @(posedge clk) begin
    if (!rst_n) ref_reg <= 1'b0;
    else if (st_reg == ST_IDLE && dsp_valid) ref_reg <= dsp_ref;
  end

  always @(posedge clk) begin
    if (st_reg == ST_IDLE && dsp_valid) begin
      block_x_reg <= dsp_block_x;
      block_y_reg <= dsp_block_y;
      index_reg   <= dsp_index;
      half_reg    <= dsp_half;
      slot_reg    <= dsp_slot;
    end

    if (cur_arrive) cur_tile_reg <= cb_rs_tile;

    if (scan_take) begin
      p_win_reg   <= in_pred_round || stream;
      p_x_reg     <= base_x + {{(SW - XW) {cand_x[XW-1]}}, cand_x};
      p_y_reg     <= base_y + {{(`KME_YE_W - YW) {cand_y[YW-1]}}, cand_y};
      p_abs_x_reg <= cand_abs_x;
      p_abs_y_reg <= cand_abs_y;
      p_k_reg     <= k_reg;
      p_sel_x_reg <= scan_off_x + 3'd2;
      p_sel_y_reg <= scan_off_y + 3'd2;
    end

    // The reuse registers see the select two cycles after the grant, so
    // their tile reaches the issue stage with the window tiles.
    if (pt_grant) begin
      grant_sel_x_reg <= p_sel_x_reg;
      grant_sel_y_reg <= p_sel_y_reg;
    end
    sel_x_reg <= grant_sel_x_reg;
    sel_y_reg <= grant_sel_y_reg;

    if (result_better) begin
      best_x_reg    <= result_x;
      best_y_reg    <= result_y;
      best_sad_reg  <= sr_sad;
      best_cost_reg <= sr_cost;
    end

    // The center follows the best point, and the neighborhood origin sits
    // two samples up and left of it.
    if (st_reg == ST_DECIDE) begin
      center_x_reg <= best_x_reg;
      center_y_reg <= best_y_reg;
      nb_x_reg     <= base_x + {{(SW - XW) {best_x_reg[XW-1]}}, best_x_reg} - 14'd2;
      nb_y_reg     <= base_y + {{(`KME_YE_W - YW) {best_y_reg[YW-1]}}, best_y_reg} - 13'd2;
      sh_dx_reg    <= move_x[2:0];
      sh_dy_reg    <= move_y[2:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  wire          ld_pick_qx = !ld_mask_reg[0] && (ld_mask_reg[1] || !ld_mask_reg[2]);
  wire          ld_pick_qy = !ld_mask_reg[0] && !ld_mask_reg[1];
  wire [SW-1:0] ld_x_wide = nb_x_reg + {{(SW - 3) {1'b0}}, ld_pick_qx, 2'b00};

  assign busy        = (st_reg != ST_IDLE);

  assign cbq_valid   = (st_reg == ST_CUR) && cbq_pend_reg;
  assign cbq_slot    = slot_reg;
  assign cbq_trow    = block_y_reg[5:4];
  assign cbq_tcol    = block_x_reg[5:4];

  assign pt_valid    = p_valid_reg;
  assign pt_win      = p_win_reg;
  assign pt_ref      = ref_reg;
  assign pt_x        = p_x_reg[`KME_XE_W-1:0];
  assign pt_y        = p_y_reg;
  assign pt_use      = word_use(p_x_reg, word_lo, word_hi);
  assign pt_abs_x    = p_abs_x_reg;
  assign pt_abs_y    = p_abs_y_reg;
  assign pt_k        = p_k_reg;
  assign pt_tiles    = {last_tile_y, last_tile_x};
  assign pt_quad     = {block_y_reg[3], block_x_reg[3]};

  assign ld_valid    = (st_reg == ST_ROUND) && (ld_mask_reg != 4'd0);
  assign ld_qx       = ld_pick_qx;
  assign ld_qy       = ld_pick_qy;
  assign ld_x        = ld_x_wide[`KME_XE_W-1:0];
  assign ld_y        = nb_y_reg + {{(`KME_YE_W - 3) {1'b0}}, ld_pick_qy, 2'b00};
  assign ld_use      = word_use(ld_x_wide, word_lo, word_hi);

  assign sh_valid    = sh_valid_reg;
  assign sh_dx       = sh_dx_reg;
  assign sh_dy       = sh_dy_reg;
  assign sel_x       = sel_x_reg;
  assign sel_y       = sel_y_reg;

  assign cur_tile    = cur_tile_reg;
  assign col_valid   = last_cols;
  assign row_valid   = last_rows;

  assign fin_valid   = (st_reg == ST_FINISH);
  assign fin_half    = half_reg;
  assign fin_index   = index_reg;
  assign fin_block_x = block_x_reg;
  assign fin_block_y = block_y_reg;
  assign fin_ref     = ref_reg;
  assign fin_mv_x    = best_x_reg;
  assign fin_mv_y    = best_y_reg;
  assign fin_sad     = best_sad_reg;
  assign fin_cost    = best_cost_reg;
  assign fin_flags   = {early_flag_reg, edge_flag_reg, cap_flag_reg};
  assign fin_pmv_x   = pmv_x;
  assign fin_pmv_y   = pmv_y;

endmodule
