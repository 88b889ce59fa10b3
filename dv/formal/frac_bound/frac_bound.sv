// =============================================================================
// frac_bound.sv : formal wrapper for the sequencer's completion bound
// =============================================================================
`include "kme_frac_defs.vh"

// The bound tasks assume the invariants that the state tasks prove
`ifdef BOUND_ONLY
`define STATE assume
`else
`define STATE assert
`endif

module fv_frac_bound #(
    parameter TWO = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [ `KME_WIDTH_W-1:0] prm_width,
    input wire [`KME_HEIGHT_W-1:0] prm_height,
    input wire [              1:0] prm_block,
    input wire [    `KME_RX_W-1:0] prm_range_x,
    input wire [    `KME_RY_W-1:0] prm_range_y,
    input wire [             15:0] prm_tag,

    input wire                      ctu_valid,
    input wire [`KME_CTU_IDX_W-1:0] ctu_col,
    input wire [`KME_CTU_IDX_W-1:0] ctu_row,
    input wire                      ctu_row_first,
    input wire                      ctu_row_last,
    input wire                      ctu_last,

    input wire                     blk_valid,
    input wire [             11:0] blk_x,
    input wire [             11:0] blk_y,
    input wire [2*`KME_MV_X_W-1:0] blk_mv_x,
    input wire [2*`KME_MV_Y_W-1:0] blk_mv_y,
    input wire [2*`KME_MV_X_W-1:0] blk_pmv_x,
    input wire [2*`KME_MV_Y_W-1:0] blk_pmv_y,
    input wire [2*`KME_FLAG_W-1:0] blk_flags,

    input wire [3:0] cb_slot_full,
    input wire       cb_rd_ready,

    input wire [`KME_CTU_IDX_W-1:0] win0_gd_band,
    input wire [   `KME_WORD_W-1:0] win0_gd_mid,
    input wire                      win0_rd_ready,
    input wire [`KME_CTU_IDX_W-1:0] win1_gd_band,
    input wire [   `KME_WORD_W-1:0] win1_gd_mid,
    input wire                      win1_rd_ready,

    input wire [ 2*`KME_FRAC_CAND_W-1:0] dec_cand,
    input wire [  2*`KME_FRAC_OFS_W-1:0] dec_dx,
    input wire [  2*`KME_FRAC_OFS_W-1:0] dec_dy,
    input wire [ 2*`KME_FRAC_SATD_W-1:0] dec_satd,
    input wire [ 2*`KME_FRAC_COST_W-1:0] dec_cost,
    input wire [2*`KME_FRAC_VCOST_W-1:0] dec_vcost,
    input wire [  `KME_FRAC_SATD_W-1:0]  bi_satd,
    input wire [  `KME_FRAC_COST_W-1:0]  bi_cost,

    input wire                     trl_valid,
    input wire [             15:0] trl_tag,
    input wire [`KME_STATUS_W-1:0] trl_status,
    input wire                     m_axis_tready
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam W = TWO ? 3 : 5;
  localparam NB = 1 << W;
  localparam RPB = TWO ? 3 : 1;
  localparam VW = 20;
  localparam [VW-1:0] ONE = 1;
  localparam [VW-1:0] UNIS = 2;
  localparam [VW-1:0] SLACK_MAX = 1 << 16;
  localparam [VW-1:0] REM_MAX = 1 << 17;

  wire       job_clear = 1'b0;
  wire       job_stop = 1'b0;
  wire       prm_two_ref = (TWO != 0);

  // ---------------------------------------------------------------------------
  // Sequencer and results unit under proof
  // ---------------------------------------------------------------------------
  wire                            ctu_ready;
  wire                            blk_ready;
  wire                            cb_release_valid;
  wire [                     1:0] cb_release_slot;
  wire                            cb_rd_valid;
  wire [                     1:0] cb_rd_slot;
  wire [                     1:0] cb_rd_trow;
  wire [                     1:0] cb_rd_tcol;
  wire [          `KME_TAG_W-1:0] cb_rd_tag;
  wire                            win0_gd_release;
  wire [         `KME_WORD_W-1:0] win0_gd_release_word;
  wire                            win0_rd_valid;
  wire [           `KME_XE_W-1:0] win0_rd_x;
  wire [           `KME_YE_W-1:0] win0_rd_y;
  wire [                     1:0] win0_rd_use;
  wire [          `KME_TAG_W-1:0] win0_rd_tag;
  wire                            win1_gd_release;
  wire [         `KME_WORD_W-1:0] win1_gd_release_word;
  wire                            win1_rd_valid;
  wire [           `KME_XE_W-1:0] win1_rd_x;
  wire [           `KME_YE_W-1:0] win1_rd_y;
  wire [                     1:0] win1_rd_use;
  wire [          `KME_TAG_W-1:0] win1_rd_tag;
  wire                            row_release;
  wire                            ln_slot;
  wire                            ln_first;
  wire                            ln_last;
  wire                            ln_round_end;
  wire                            ln_final;
  wire [    `KME_FRAC_CAND_W-1:0] ln_cand;
  wire [                     1:0] ln_quad;
  wire [                     7:0] ln_row_mask;
  wire [                     1:0] ln_eval;
  wire [   2*`KME_FRAC_OFS_W-1:0] ln_dx;
  wire [   2*`KME_FRAC_OFS_W-1:0] ln_dy;
  wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_x;
  wire [   2*`KME_FRAC_SEL_W-1:0] ln_sel_y;
  wire [2*`KME_FRAC_BASE_X_W-1:0] ln_base_x;
  wire [2*`KME_FRAC_BASE_Y_W-1:0] ln_base_y;
  wire [                     1:0] dec_valid;
  wire [  `KME_FRAC_BVCOST_W-1:0] bi_vcost;
  wire                            bi_valid;
  wire                            rec_valid;
  wire                            rec_bi;
  wire                            rec_ref;
  wire [                    11:0] rec_block_x;
  wire [                    11:0] rec_block_y;
  wire [   `KME_FRAC_QMV_X_W-1:0] rec_mv_x;
  wire [   `KME_FRAC_QMV_Y_W-1:0] rec_mv_y;
  wire [    `KME_FRAC_SATD_W-1:0] rec_satd;
  wire [    `KME_FRAC_COST_W-1:0] rec_cost;
  wire [         `KME_FLAG_W-1:0] rec_flags;
  wire                            rec_fedge;
  wire                            rec_free;
  wire                            idle;
  wire                            done;

  kme_frac_seq u_seq (.*);

  wire                        trl_ready;
  wire                        trl_sent;
  wire                        m_axis_tvalid;
  wire [`KME_AXIS_DATA_W-1:0] m_axis_tdata;
  wire                        m_axis_tlast;
  wire                        results_idle;

  kme_frac_results u_results (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .prm_tag      (prm_tag),
      .prm_block    (prm_block),
      .rec_valid    (rec_valid),
      .rec_bi       (rec_bi),
      .rec_ref      (rec_ref),
      .rec_block_x  (rec_block_x),
      .rec_block_y  (rec_block_y),
      .rec_mv_x     (rec_mv_x),
      .rec_mv_y     (rec_mv_y),
      .rec_satd     (rec_satd),
      .rec_cost     (rec_cost),
      .rec_flags    (rec_flags),
      .rec_fedge    (rec_fedge),
      .rec_free     (rec_free),
      .trl_valid    (trl_valid),
      .trl_ready    (trl_ready),
      .trl_tag      (trl_tag),
      .trl_status   (trl_status),
      .trl_sent     (trl_sent),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .idle         (results_idle)
  );

  // ---------------------------------------------------------------------------
  // Lanes and bi unit by their latency contract
  // ---------------------------------------------------------------------------
  // A round end reaches both decisions 9 cycles after the slot is at the
  // lanes, and a final pass's last tile reaches the bi result 10 cycles after.
  reg [8:0] lane_end_reg;
  reg [9:0] bi_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_end_reg <= 9'd0;
      bi_end_reg   <= 10'd0;
    end else begin
      lane_end_reg <= {lane_end_reg[7:0], ln_slot && ln_round_end};
      bi_end_reg   <= {bi_end_reg[8:0], ln_slot && ln_final && ln_last};
    end
  end

  assign dec_valid = {2{lane_end_reg[8]}};
  assign bi_valid  = bi_end_reg[9];

  // ---------------------------------------------------------------------------
  // Reset, job parameters and the block input
  // ---------------------------------------------------------------------------
  reg armed_reg = 1'b0;

  always @(posedge clk) begin
    armed_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (!armed_reg) assume (!rst_n);
  end

  reg [ `KME_WIDTH_W-1:0] width_reg;
  reg [`KME_HEIGHT_W-1:0] height_reg;
  reg [              1:0] block_reg;
  reg [             11:0] blk_x_reg;
  reg [             11:0] blk_y_reg;
  reg                     waiting_reg;

  always @(posedge clk) begin
    width_reg   <= prm_width;
    height_reg  <= prm_height;
    block_reg   <= prm_block;
    blk_x_reg   <= blk_x;
    blk_y_reg   <= blk_y;
    waiting_reg <= rst_n && blk_valid && !blk_ready;
  end

  m_params_held: assume property (@(posedge clk)
      !armed_reg || (prm_width == width_reg && prm_height == height_reg && prm_block == block_reg));

  m_width: assume property (@(posedge clk) prm_width[2:0] == 3'd0);

  // A block stays offered, unchanged, until it is taken
  m_blk_held: assume property (@(posedge clk)
      !waiting_reg || (blk_valid && blk_x == blk_x_reg && blk_y == blk_y_reg));

  wire [6:0] size = 7'd8 << prm_block;

  m_blk_inside: assume property (@(posedge clk)
      !blk_valid
      || ({1'b0, blk_x} < prm_width && blk_y < prm_height
          && ({1'b0, blk_x} & {6'd0, size - 7'd1}) == 13'd0
          && ({1'b0, blk_y} & {6'd0, size - 7'd1}) == 13'd0));

`ifdef COVER_ENV
  // The cover task looks for a block's path through a ready environment
  m_cover_ready: assume property (@(posedge clk)
      m_axis_tready && win0_rd_ready && win1_rd_ready && cb_rd_ready);
`endif

  // ---------------------------------------------------------------------------
  // Stall cycles
  // ---------------------------------------------------------------------------
  wire ports_ready = win0_rd_ready && (win1_rd_ready || !prm_two_ref) && cb_rd_ready;
  wire slot_waiting = u_seq.u_issue.s_valid_reg;
  wire ctu_open = u_seq.ctu_valid_reg && u_seq.ctu_open_reg;
  wire room_short = u_seq.room_reg < u_seq.block_need;

  wire out_stall = m_axis_tvalid && !m_axis_tready;
  wire grant_stall = slot_waiting && !ports_ready;
  wire open_stall = blk_valid && !blk_ready && !ctu_open;
  wire room_stall = blk_valid && !blk_ready && room_short;
  wire stall = out_stall || grant_stall || open_stall || room_stall;

  // Sequencer state
  wire          issuing = u_seq.u_issue.blk_valid_reg;
  wire [   2:0] phase = u_seq.u_issue.phase_reg;
  wire [   4:0] cand = u_seq.u_issue.cand_reg;
  wire [   2:0] tcol = u_seq.u_issue.tcol_reg;
  wire [   2:0] trow = u_seq.u_issue.trow_reg;
  wire [   2:0] col_last = u_seq.u_issue.col_last_reg;
  wire [   2:0] row_last = u_seq.u_issue.row_last_reg;
  wire          staged = u_seq.stage_valid_reg;
  wire          tail = u_seq.tail_busy_reg;
  wire          hold = u_seq.hold_valid_reg;
  wire          bi_pend = u_seq.bi_pend_reg;
  wire          pend_half = u_seq.u_issue.pend_half_reg;
  wire          pend_quart = u_seq.u_issue.pend_quart_reg;
  wire          half_known = u_seq.u_issue.half_known_reg;

  // ---------------------------------------------------------------------------
  // Tiles and period of a block
  // ---------------------------------------------------------------------------
  function automatic [6:0] tiles_at(input [11:0] x, input [11:0] y);
    reg [12:0] span_x;
    reg [12:0] span_y;
    begin
      span_x = prm_width - {1'b0, x};
      span_y = {1'b0, prm_height} - {1'b0, y};
      if (span_x > {6'd0, size}) span_x = {6'd0, size};
      if (span_y > {6'd0, size}) span_y = {6'd0, size};
      tiles_at = {3'd0, span_x[6:3] + {3'd0, span_x[2:0] != 3'd0}}
          * {3'd0, span_y[6:3] + {3'd0, span_y[2:0] != 3'd0}};
    end
  endfunction

  function automatic [VW-1:0] period(input [6:0] tiles);
    period = TWO ? 18 * {11'd0, tiles} + 27 : 17 * {11'd0, tiles} + 14;
  endfunction

  // ---------------------------------------------------------------------------
  // Blocks in flight
  // ---------------------------------------------------------------------------
  // A block starts in the first cycle it is offered at the intake and is
  // counted until its last record beat leaves on the stream. Each block keeps
  // its tile count and its remaining budget, which every cycle without a
  // stall lowers by one.
  wire blk_new = rst_n && blk_valid && !waiting_reg;
  wire blk_take = blk_valid && blk_ready;
  wire load = u_seq.stage_take;
  wire retire = u_seq.retire;
  wire rec_out = m_axis_tvalid && m_axis_tready && !m_axis_tlast;

  reg  [    W-1:0] started_reg;
  reg  [    W-1:0] taken_reg;
  reg  [    W-1:0] loaded_reg;
  reg  [    W-1:0] retired_reg;
  reg  [    W-1:0] left_reg;
  reg  [      1:0] oidx_reg;
  reg  [    W-1:0] pblk_reg;
  reg  [      1:0] pidx_reg;

  // Blocks at the intake and staged are kept in their own registers, with
  // their budget less their period, and a block enters the arrays, indexed
  // by its number, when it is loaded.
  reg  [   VW-1:0] intake_slack_reg;
  reg  [      6:0] intake_tiles_reg;
  reg  [   VW-1:0] stage_slack_reg;
  reg  [      6:0] stage_tiles_reg;
  reg  [      6:0] issue_tiles_reg;
  reg  [ 7*NB-1:0] tiles_of_reg;
  reg  [VW*NB-1:0] rem_of_reg;

  wire [    W-1:0] count = started_reg - left_reg;
  wire [W-1:0] rel_taken = taken_reg - left_reg;
  wire [W-1:0] rel_loaded = loaded_reg - left_reg;
  wire [W-1:0] rel_retired = retired_reg - left_reg;
  wire [W-1:0] rel_pblk = pblk_reg - left_reg;
  wire [      6:0] old_tiles = tiles_of_reg[7*left_reg+:7];
  wire             leave = rec_out && oidx_reg == RPB - 1;
  wire [      6:0] new_tiles = tiles_at(blk_x, blk_y);
  wire [   VW-1:0] stage_period = period(stage_tiles_reg);
  wire [   VW-1:0] issue_period = period(issue_tiles_reg);
  wire [   VW-1:0] owed_back;
  wire [   VW-1:0] owed = (staged ? stage_period : {VW{1'b0}}) + (issuing ? issue_period : {VW{1'b0}})
      + owed_back;
  wire [   VW-1:0] new_slack = (TWO ? 19 : 17) + owed;
  wire [   VW-1:0] step = stall ? {VW{1'b0}} : ONE;

  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg   <= {W{1'b0}};
      taken_reg     <= {W{1'b0}};
      loaded_reg    <= {W{1'b0}};
      retired_reg   <= {W{1'b0}};
      left_reg      <= {W{1'b0}};
      oidx_reg      <= 2'd0;
      pblk_reg      <= {W{1'b0}};
      pidx_reg      <= 2'd0;
    end else begin
      if (blk_new) started_reg <= started_reg + 1'b1;
      if (blk_take) taken_reg <= taken_reg + 1'b1;
      if (load) loaded_reg <= loaded_reg + 1'b1;
      if (retire) retired_reg <= retired_reg + 1'b1;
      if (rec_out) begin
        if (leave) begin
          left_reg <= left_reg + 1'b1;
          oidx_reg <= 2'd0;
        end else begin
          oidx_reg <= oidx_reg + 2'd1;
        end
      end
      if (rec_valid) begin
        if (pidx_reg == RPB - 1) begin
          pblk_reg <= pblk_reg + 1'b1;
          pidx_reg <= 2'd0;
        end else begin
          pidx_reg <= pidx_reg + 2'd1;
        end
      end
    end

    intake_slack_reg <= intake_slack_reg - step;
    stage_slack_reg  <= stage_slack_reg - step;
    for (i = 0; i < NB; i = i + 1) begin
      rem_of_reg[VW*i+:VW] <= rem_of_reg[VW*i+:VW] - step;
    end

    if (blk_new && blk_take) begin
      stage_slack_reg <= new_slack - step;
      stage_tiles_reg <= new_tiles;
    end else if (blk_new) begin
      intake_slack_reg <= new_slack - step;
      intake_tiles_reg <= new_tiles;
    end else if (blk_take) begin
      stage_slack_reg <= intake_slack_reg - step;
      stage_tiles_reg <= intake_tiles_reg;
    end
    if (load) begin
      rem_of_reg[VW*loaded_reg+:VW] <= stage_slack_reg + stage_period - step;
      tiles_of_reg[7*loaded_reg+:7] <= stage_tiles_reg;
      issue_tiles_reg               <= stage_tiles_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion bound
  // ---------------------------------------------------------------------------
  wire check = armed_reg && rst_n;

  wire [VW-1:0] old_rem = rel_loaded != {W{1'b0}} ? rem_of_reg[VW*left_reg+:VW]
      : staged ? stage_slack_reg + stage_period : intake_slack_reg + period(intake_tiles_reg);

`ifndef STATE_ONLY
  a_block_bound: assert property (@(posedge clk)
      !check || count == {W{1'b0}} || !old_rem[VW-1]);
`endif

  // ---------------------------------------------------------------------------
  // Ages of the round ends and of the final pass's last slot
  // ---------------------------------------------------------------------------
  wire       fire = cb_rd_valid;
  wire       s_round_end = u_seq.u_issue.s_round_end_reg;
  wire       s_final = u_seq.u_issue.s_final_reg;
  wire       s_last = u_seq.u_issue.s_last_reg;
  wire [4:0] s_cand = u_seq.u_issue.s_cand_reg;

  reg  [3:0] half_age_reg;
  reg  [3:0] quart_age_reg;
  reg  [3:0] final_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      half_age_reg  <= 4'd0;
      quart_age_reg <= 4'd0;
      final_age_reg <= 4'd0;
    end else begin
      if (fire && s_round_end && s_cand == 5'd8) half_age_reg <= 4'd1;
      else if (half_age_reg == 4'd13) half_age_reg <= 4'd0;
      else if (half_age_reg != 4'd0) half_age_reg <= half_age_reg + 4'd1;
      if (fire && s_round_end && s_cand == 5'd16) quart_age_reg <= 4'd1;
      else if (quart_age_reg == 4'd12) quart_age_reg <= 4'd0;
      else if (quart_age_reg != 4'd0) quart_age_reg <= quart_age_reg + 4'd1;
      if (fire && s_final && s_last) final_age_reg <= 4'd1;
      else if (final_age_reg == 4'd14) final_age_reg <= 4'd0;
      else if (final_age_reg != 4'd0) final_age_reg <= final_age_reg + 4'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue state
  // ---------------------------------------------------------------------------
  localparam [2:0] PH_HALF = 3'd0;
  localparam [2:0] PH_WAIT_HALF = 3'd1;
  localparam [2:0] PH_QUART = 3'd2;
  localparam [2:0] PH_WAIT_QUART = 3'd3;
  localparam [2:0] PH_FINAL = 3'd4;

  wire [   3:0] cols = {1'b0, col_last} + 4'd1;
  wire [   3:0] rows = {1'b0, row_last} + 4'd1;
  wire [   6:0] tiles_narrow = cols * rows;
  wire [   5:0] index_narrow = trow * cols + {3'd0, tcol};
  wire [  11:0] half_narrow = cand * tiles_narrow + {6'd0, index_narrow};
  wire [  11:0] quart_narrow = (cand - 5'd9) * tiles_narrow + {6'd0, index_narrow};
  wire [VW-1:0] issue_tiles = {{(VW - 7) {1'b0}}, tiles_narrow};
  wire [VW-1:0] tile_index = {{(VW - 6) {1'b0}}, index_narrow};
  wire [VW-1:0] half_done = {{(VW - 12) {1'b0}}, half_narrow};
  wire [VW-1:0] quart_done = {{(VW - 12) {1'b0}}, quart_narrow};
  wire [VW-1:0] half_age = {{(VW - 4) {1'b0}}, half_age_reg};
  wire [VW-1:0] quart_age = {{(VW - 4) {1'b0}}, quart_age_reg};
  wire [VW-1:0] final_age = {{(VW - 4) {1'b0}}, final_age_reg};

  // Cycles without a read stall until the issue block's last slot is generated
  reg  [VW-1:0] to_retire;

  always @* begin
    case (phase)
      PH_HALF:
      to_retire = TWO ? 18 * issue_tiles + 26 - half_done : 17 * issue_tiles + 13 - half_done;
      PH_WAIT_HALF: to_retire = TWO ? 9 * issue_tiles + 26 - half_age : 8 * issue_tiles + 13 - half_age;
      PH_QUART: to_retire = TWO ? 9 * issue_tiles + 12 - quart_done : 8 * issue_tiles - 1 - quart_done;
      PH_WAIT_QUART: to_retire = issue_tiles + 12 - quart_age;
      default: to_retire = issue_tiles - 1 - tile_index;
    endcase
  end

  // The same count kept from the block's load, so that the budgets need no
  // product of the issue's counters
  reg [VW-1:0] retire_reg;

  always @(posedge clk) begin
    if (!rst_n) retire_reg <= {VW{1'b0}};
    else if (load) retire_reg <= stage_period - ONE;
    else if (issuing && !grant_stall && retire_reg != {VW{1'b0}}) retire_reg <= retire_reg - ONE;
  end

  // ---------------------------------------------------------------------------
  // Records on their way out
  // ---------------------------------------------------------------------------
  // Records from the oldest block on: in the results unit's FIFO and beat
  // register, and those that entered the record register up to this cycle.
  // A trailer in the beat register leaves it as an empty one would, because a
  // trailer is taken only while the FIFO is empty.
  wire          beat_valid = u_results.beat_valid_reg && !u_results.beat_last_reg;
  wire [VW-1:0] level = {{(VW - 5) {1'b0}}, u_results.level_reg};
  wire [VW-1:0] rel_pushed = RPB * {{(VW - W) {1'b0}}, pblk_reg - left_reg} + {{(VW - 2) {1'b0}}, pidx_reg}
      - {{(VW - 2) {1'b0}}, oidx_reg};
  wire [VW-1:0] entered = rel_pushed + {{(VW - 1) {1'b0}}, rec_valid};

  // Cycles until the record at position k leaves, with no stall from now on
  function automatic [VW-1:0] depart(input [VW-1:0] k);
    reg [VW-1:0] queued;
    begin
      queued = k + {{(VW - 1) {1'b0}}, !beat_valid};
      depart = (rec_valid && k + ONE == entered && queued < 2) ? 2 : queued;
    end
  endfunction

  wire [VW-1:0] front = entered == {VW{1'b0}} ? {VW{1'b0}} : depart(entered - ONE);

  // Cycles until the last record of the block in each place enters the
  // record register, with no stall from now on
  wire [VW-1:0] push_lat = TWO ? 16 : 14;
  wire [VW-1:0] stage_load = issuing ? retire_reg : {VW{1'b0}};
  wire [VW-1:0] intake_load = staged ? stage_load + stage_period
      : (issuing && retire_reg != {VW{1'b0}}) ? retire_reg : ONE;
  wire [VW-1:0] tail_push = TWO ? 15 - final_age : 13 - quart_age;
  wire [VW-1:0] issue_push = retire_reg + push_lat;

  wire          intake = started_reg != taken_reg;
  wire [W-1:0]  tail_no = retired_reg - 1'b1;

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
  a_count: `STATE property (@(posedge clk)
      !check || (count <= (TWO ? 7 : 17) && rel_taken <= count && rel_loaded <= rel_taken
          && rel_retired <= rel_loaded && rel_pblk <= rel_retired));

  a_places: `STATE property (@(posedge clk)
      !check || (started_reg == taken_reg + {{(W - 1) {1'b0}}, waiting_reg}
          && taken_reg == loaded_reg + {{(W - 1) {1'b0}}, staged}
          && loaded_reg == retired_reg + {{(W - 1) {1'b0}}, issuing}
          && (!tail || rel_retired != {W{1'b0}}) && oidx_reg < RPB && pidx_reg < RPB));

  a_path: `STATE property (@(posedge clk)
      !check || (level + {{(VW - 1) {1'b0}}, beat_valid} == rel_pushed
          && {{(VW - 5) {1'b0}}, u_seq.room_reg}
             == 16 - RPB * {{(VW - W) {1'b0}}, rel_taken} + {{(VW - 2) {1'b0}}, oidx_reg}
                - {{(VW - 1) {1'b0}}, u_results.rec_free_reg}));

  wire [VW-1:0] first_retired = RPB * {{(VW - W) {1'b0}}, rel_retired} - {{(VW - 2) {1'b0}}, oidx_reg};
  wire [VW-1:0] first_tail = first_retired - RPB;

  a_entered: `STATE property (@(posedge clk)
      !check
      || (TWO ? (tail ? entered == first_tail + UNIS
                 : (issuing && phase == PH_FINAL) ? entered + {{(VW - 1) {1'b0}}, hold} == first_retired + UNIS
                 : entered == first_retired)
          : (tail ? entered == first_tail : entered == first_retired)));

  // Tile counts of the blocks at the intake, staged and under issue
  wire [2:0] geo_col_last = u_seq.geo_col_last;
  wire [2:0] geo_row_last = u_seq.geo_row_last;

  a_tiles_known: `STATE property (@(posedge clk)
      !check
      || ((!intake || intake_tiles_reg == tiles_at(blk_x, blk_y))
          && (!staged || stage_tiles_reg == ({4'd0, geo_col_last} + 7'd1) * ({4'd0, geo_row_last} + 7'd1))
          && (!issuing || (issue_tiles_reg == tiles_narrow && tiles_of_reg[7*retired_reg+:7] == issue_tiles_reg))));

  // Issue rounds and the slot register
  a_issue_tiles: `STATE property (@(posedge clk)
      !check || !issuing || (tcol <= col_last && trow <= row_last));

  a_issue_phase: `STATE property (@(posedge clk)
      !check || !issuing
      || ((phase == PH_HALF && cand <= 5'd8 && !half_known)
          || (phase == PH_WAIT_HALF && cand == 5'd9 && tcol == 3'd0 && trow == 3'd0)
          || (phase == PH_QUART && cand >= 5'd9 && cand <= 5'd16 && (TWO || !tail))
          || (TWO && phase == PH_WAIT_QUART && cand == 5'd17 && tcol == 3'd0 && trow == 3'd0)
          || (TWO && phase == PH_FINAL && cand == 5'd17)));

  wire s_valid = slot_waiting;
  wire slot_half_end = s_valid && s_round_end && s_cand == 5'd8;
  wire slot_quart_end = s_valid && s_round_end && s_cand == 5'd16;
  wire slot_final_end = s_valid && s_final && s_last;
  wire tail_unfired = TWO ? final_age_reg == 4'd0 : quart_age_reg == 4'd0;

  a_slot: `STATE property (@(posedge clk)
      !check
      || (s_valid == ((issuing && ((phase == PH_HALF && half_done != {VW{1'b0}})
                                  || (phase == PH_WAIT_HALF && half_age_reg == 4'd0)
                                  || (phase == PH_QUART && quart_done != {VW{1'b0}})
                                  || (phase == PH_WAIT_QUART && quart_age_reg == 4'd0)
                                  || (phase == PH_FINAL && tile_index != {VW{1'b0}})))
                      || (tail && tail_unfired && (!issuing || (phase == PH_HALF && half_done == {VW{1'b0}}))))
          && (!s_valid || !s_round_end || slot_half_end || slot_quart_end)
          && (!(issuing && phase == PH_WAIT_HALF && half_age_reg == 4'd0) || slot_half_end)
          && (!(issuing && phase == PH_WAIT_QUART && quart_age_reg == 4'd0) || slot_quart_end)
          && (!slot_half_end || (issuing && phase == PH_WAIT_HALF))
          && (!slot_quart_end || (TWO ? (issuing && phase == PH_WAIT_QUART) : (tail && !issuing)
                                  || (tail && issuing && phase == PH_HALF && half_done == {VW{1'b0}})))
          && (!slot_final_end || (TWO && tail && final_age_reg == 4'd0))
          && (!(tail && tail_unfired) || (TWO ? slot_final_end : slot_quart_end))));

  // Round ends in flight
  a_half_age: `STATE property (@(posedge clk)
      !check
      || (half_age_reg <= 4'd13
          && (half_age_reg == 4'd0 || (issuing && phase == PH_WAIT_HALF))
          && pend_half == (half_age_reg >= 4'd1 && half_age_reg <= 4'd12)
          && (!(issuing && phase == PH_WAIT_HALF) || half_known == (half_age_reg == 4'd13))));

  a_quart_age: `STATE property (@(posedge clk)
      !check
      || (quart_age_reg <= 4'd12 && pend_quart == (quart_age_reg != 4'd0)
          && (quart_age_reg == 4'd0
              || (TWO ? (issuing && phase == PH_WAIT_QUART) : tail))));

  a_final_age: `STATE property (@(posedge clk)
      !check
      || (final_age_reg <= 4'd14 && (final_age_reg == 4'd0 || (TWO && tail))
          && bi_pend == (final_age_reg == 4'd14)));

  // The tail block is gone before the next block's quarter round
  wire [VW-1:0] tail_age = TWO ? final_age : quart_age;

  a_tail_first: `STATE property (@(posedge clk)
      !check || !tail || !issuing
      || (phase == PH_HALF && half_done <= tail_age)
      || (phase == PH_WAIT_HALF && 9 * issue_tiles + half_age <= tail_age));

  a_hold: `STATE property (@(posedge clk)
      !check
      || (!hold || (TWO && issuing && phase == PH_FINAL && tile_index == {VW{1'b0}} && rec_valid && !tail))
          && (!bi_pend || TWO));

  // Slots at the lanes and the lane model
  a_lanes: `STATE property (@(posedge clk)
      !check
      || ((ln_slot && ln_round_end) == (half_age_reg == 4'd3 || quart_age_reg == 4'd3)
          && (ln_slot && ln_final && ln_last) == (final_age_reg == 4'd3)));

  genvar j;
  generate
    for (j = 0; j < 9; j = j + 1) begin : g_lane_model
      a_lane_end: `STATE property (@(posedge clk)
          !check || lane_end_reg[j] == (half_age_reg == j + 4 || quart_age_reg == j + 4));
    end
    for (j = 0; j < 10; j = j + 1) begin : g_bi_model
      a_bi_end: `STATE property (@(posedge clk) !check || bi_end_reg[j] == (final_age_reg == j + 4));
    end
  endgenerate

  a_issue_count: `STATE property (@(posedge clk)
      !check || !issuing
      || (retire_reg == to_retire && retire_reg < issue_period));

  // ---------------------------------------------------------------------------
  // Each block's remaining budget covers its remaining time
  // ---------------------------------------------------------------------------
  function automatic [VW-1:0] last_of(input [W-1:0] seq);
    last_of = RPB * ({{(VW - W) {1'b0}}, seq - left_reg} + ONE) - ONE - {{(VW - 2) {1'b0}}, oidx_reg};
  endfunction

  // A record not yet entered leaves behind those ahead of it, and no earlier
  // than two cycles after it enters the record register
  function automatic [VW-1:0] behind(input [VW-1:0] last, input [VW-1:0] push);
    reg [VW-1:0] queued;
    begin
      queued = front + last + ONE - entered;
      behind = queued > push + 2 ? queued : push + 2;
    end
  endfunction

  // Before its load a block's own pushes bound it, because the records ahead
  // of it leave sooner (a_queue_short). Its period is left out on both sides.
  wire [VW-1:0] intake_est = intake_load + push_lat + 2;
  wire [VW-1:0] stage_est = stage_load + push_lat + 2;
  wire [VW-1:0] issue_est = behind(last_of(retired_reg), issue_push);
  wire [VW-1:0] tail_est = behind(last_of(tail_no), tail_push);

  a_queue_short: `STATE property (@(posedge clk)
      !check
      || (level <= 16 && entered <= 18
          && (!issuing || last_of(retired_reg) + ONE <= entered + 4)));

`ifndef STATE_ONLY
  a_intake_budget: assert property (@(posedge clk)
      !check || !intake || (intake_slack_reg < SLACK_MAX && intake_slack_reg >= intake_est));

  a_stage_budget: assert property (@(posedge clk)
      !check || !staged || (stage_slack_reg < SLACK_MAX && stage_slack_reg >= stage_est));

  a_issue_budget: assert property (@(posedge clk)
      !check || !issuing || rem_of_reg[VW*retired_reg+:VW] >= issue_est);

  a_tail_budget: assert property (@(posedge clk)
      !check || !tail || rem_of_reg[VW*tail_no+:VW] >= tail_est);
`endif

  // Blocks past the intake and the stage, the periods of those retired that
  // do not leave in this cycle
  wire [VW-1:0] owed_part[0:NB];

  assign owed_part[0] = {VW{1'b0}};

  generate
    for (j = 0; j < NB; j = j + 1) begin : g_block
      wire [W-1:0] seq = j;
      wire loaded = seq - left_reg < rel_loaded;
      wire retired = seq - left_reg < rel_retired;
      wire [6:0] tiles = tiles_of_reg[7*j+:7];
      wire [VW-1:0] rem = rem_of_reg[VW*j+:VW];
      wire [VW-1:0] last = last_of(seq);
      wire placed = (issuing && seq == retired_reg) || (tail && seq == tail_no);

      assign owed_part[j+1] = owed_part[j] + ((retired && !(leave && seq == left_reg)) ? period(tiles) : {VW{1'b0}});

      a_block: `STATE property (@(posedge clk)
          !check || !loaded || (tiles != 7'd0 && tiles <= 7'd64 && (last < entered || placed)));

`ifndef STATE_ONLY
      a_budget: assert property (@(posedge clk)
          !check || !loaded || (rem < REM_MAX && (!(last < entered) || rem >= depart(last))));
`endif
    end
  endgenerate

  assign owed_back = owed_part[NB];

  a_tile_counts: `STATE property (@(posedge clk)
      !check
      || ((!intake || (intake_tiles_reg != 7'd0 && intake_tiles_reg <= 7'd64))
          && (!staged || (stage_tiles_reg != 7'd0 && stage_tiles_reg <= 7'd64))
          && (!issuing || (issue_tiles_reg != 7'd0 && issue_tiles_reg <= 7'd64))));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_block_left: cover property (@(posedge clk) check && leave);

  c_block_exact: cover property (@(posedge clk) check && leave && old_rem == {VW{1'b0}});

  c_block_followed: cover property (@(posedge clk) check && leave && count >= 3'd2);

endmodule
