// =============================================================================
// kme_search.v : search dispatch, four contexts and SAD issue
// =============================================================================
`include "kme_defs.vh"

module kme_search (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire job_stop,

    // Job parameters
    input wire [   `KME_WIDTH_W-1:0] prm_width,
    input wire [  `KME_HEIGHT_W-1:0] prm_height,
    input wire [                1:0] prm_block,
    input wire                       prm_two_ref,
    input wire                       prm_spatial,
    input wire                       prm_coloc,
    input wire [      `KME_RX_W-1:0] prm_range_x,
    input wire [      `KME_RY_W-1:0] prm_range_y,
    input wire [     `KME_CAP_W-1:0] prm_cap,
    input wire [    `KME_COST_W-1:0] prm_early,
    input wire [`KME_TABLE_BITS-1:0] prm_cost_table,

    // CTU walk
    input  wire                      ctu_valid,
    output wire                      ctu_ready,
    input  wire [`KME_CTU_IDX_W-1:0] ctu_col,
    input  wire [`KME_CTU_IDX_W-1:0] ctu_row,
    // verilator lint_off UNUSEDSIGNAL
    input  wire                      ctu_row_first,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                      ctu_row_last,
    input  wire                      ctu_last,

    // Current CTU buffer
    input  wire [               3:0] cb_slot_full,
    output wire                      cb_release_valid,
    output wire [               1:0] cb_release_slot,
    output wire                      cb_rd_valid,
    input  wire                      cb_rd_ready,
    output wire [               1:0] cb_rd_slot,
    output wire [               1:0] cb_rd_trow,
    output wire [               1:0] cb_rd_tcol,
    output wire [    `KME_TAG_W-1:0] cb_rd_tag,
    input  wire                      cb_rs_valid,
    input  wire [    `KME_TAG_W-1:0] cb_rs_tag,
    input  wire [`KME_TILE_BITS-1:0] cb_rs_tile,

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
    input  wire                      win0_rs_valid,
    input  wire [    `KME_TAG_W-1:0] win0_rs_tag,
    input  wire [`KME_TILE_BITS-1:0] win0_rs_tile,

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
    input  wire                      win1_rs_valid,
    input  wire [    `KME_TAG_W-1:0] win1_rs_tag,
    input  wire [`KME_TILE_BITS-1:0] win1_rs_tile,

    // Band progress to the fetch engine
    output wire row_release,

    // Results
    output wire                      res_ctu_valid,
    input  wire                      res_ctu_ready,
    output wire [  `KME_REC_IDX_W:0] res_ctu_nrec,
    output wire                      res_done_valid,
    output wire                      res_done_half,
    output wire [`KME_REC_IDX_W-1:0] res_done_index,
    output wire [              11:0] res_done_block_x,
    output wire [              11:0] res_done_block_y,
    output wire                      res_done_ref,
    output wire [   `KME_MV_X_W-1:0] res_done_mv_x,
    output wire [   `KME_MV_Y_W-1:0] res_done_mv_y,
    output wire [    `KME_SAD_W-1:0] res_done_sad,
    output wire [   `KME_COST_W-1:0] res_done_cost,
    output wire [   `KME_FLAG_W-1:0] res_done_flags,
    output wire [   `KME_MV_X_W-1:0] res_done_pmv_x,
    output wire [   `KME_MV_Y_W-1:0] res_done_pmv_y,

    // Predictor unit
    output wire                      pctu_valid,
    input  wire                      pctu_ready,
    output wire                      pctu_half,
    output wire [`KME_CTU_IDX_W-1:0] pctu_col,
    output wire [`KME_CTU_IDX_W-1:0] pctu_row,
    output wire [               1:0] pctu_slot,
    output wire                      pq_valid,
    input  wire                      pq_ready,
    output wire                      pq_half,
    output wire [               1:0] pq_slot,
    output wire [              11:0] pq_block_x,
    output wire [              11:0] pq_block_y,
    output wire                      pq_ref,
    input  wire                      pa_valid,
    input  wire [   `KME_PRED_N-1:0] pa_avail,
    input  wire [   `KME_MV_X_W-1:0] pa_left_x,
    input  wire [   `KME_MV_Y_W-1:0] pa_left_y,
    input  wire [   `KME_MV_X_W-1:0] pa_above_x,
    input  wire [   `KME_MV_Y_W-1:0] pa_above_y,
    input  wire [   `KME_MV_X_W-1:0] pa_aright_x,
    input  wire [   `KME_MV_Y_W-1:0] pa_aright_y,
    input  wire [     `KME_FV_W-1:0] pa_coloc_x,
    input  wire [     `KME_FV_W-1:0] pa_coloc_y,
    input  wire [   `KME_MV_X_W-1:0] pa_pmv_x,
    input  wire [   `KME_MV_Y_W-1:0] pa_pmv_y,
    output wire                      prt_valid,
    input  wire                      prt_ready,
    output wire                      prt_half,
    output wire                      prt_drop,

    output wire idle,
    output wire done
);


  localparam N = `KME_CTX_N;
  localparam CW = `KME_CTX_W;
  localparam TB = `KME_TILE_BITS;
  localparam TW = `KME_TAG_W;
  localparam XW = `KME_XE_W;
  localparam YW = `KME_YE_W;

  // Window tags hold the context in bits 1:0, a neighborhood read flag in
  // bit 2 and its tile position (qx, qy) in bits 3 and 4. Current tile tags
  // and SAD tags hold the context in bits 1:0, SAD tags the point in 4:2.
  localparam TAG_LOAD = 2;
  localparam TAG_QX = 3;
  localparam TAG_QY = 4;

  function [N-1:0] rr_pick;
    input [N-1:0] request;
    input [CW-1:0] first;
    integer          step;
    reg     [CW-1:0] index;
    reg              found;
    begin
      rr_pick = {N{1'b0}};
      found   = 1'b0;
      for (step = 0; step < N; step = step + 1) begin
        index = first + step[CW-1:0];
        if (!found && request[index]) begin
          rr_pick[index] = 1'b1;
          found          = 1'b1;
        end
      end
    end
  endfunction

  function [CW-1:0] encode;
    input [N-1:0] onehot;
    integer c;
    begin
      encode = {CW{1'b0}};
      for (c = 0; c < N; c = c + 1) if (onehot[c]) encode = encode | c[CW-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Context buses
  // ---------------------------------------------------------------------------
  wire [               N-1:0] ctx_busy;
  wire [               N-1:0] ctx_dispatch;
  wire [               N-1:0] cbq_valid;
  wire [               N-1:0] cbq_grant;
  wire [             N*2-1:0] cbq_slot;
  wire [             N*2-1:0] cbq_trow;
  wire [             N*2-1:0] cbq_tcol;
  wire [               N-1:0] pt_valid;
  wire [               N-1:0] pt_win;
  wire [               N-1:0] ctx_ref;
  wire [            N*XW-1:0] pt_x;
  wire [            N*YW-1:0] pt_y;
  wire [             N*2-1:0] pt_use;
  wire [             N*6-1:0] pt_abs_x;
  wire [             N*6-1:0] pt_abs_y;
  wire [             N*3-1:0] pt_k;
  wire [             N*4-1:0] pt_tiles;
  wire [             N*2-1:0] pt_quad;
  wire [               N-1:0] pt_grant;
  wire [               N-1:0] ld_valid;
  wire [            N*XW-1:0] ld_x;
  wire [            N*YW-1:0] ld_y;
  wire [             N*2-1:0] ld_use;
  wire [               N-1:0] ld_qx;
  wire [               N-1:0] ld_qy;
  wire [               N-1:0] ld_grant;
  wire [               N-1:0] ld_ret;
  wire [               N-1:0] sh_valid;
  wire [             N*3-1:0] sh_dx;
  wire [             N*3-1:0] sh_dy;
  wire [             N*3-1:0] sel_x;
  wire [             N*3-1:0] sel_y;
  wire [            N*TB-1:0] cur_tile;
  wire [            N*TB-1:0] reuse_tile;
  wire [            N*16-1:0] col_valid;
  wire [            N*16-1:0] row_valid;
  wire [               N-1:0] sr_valid;
  wire [               N-1:0] fin_valid;
  wire [               N-1:0] fin_grant;
  wire [               N-1:0] fin_half;
  wire [N*`KME_REC_IDX_W-1:0] fin_index;
  wire [            N*12-1:0] fin_block_x;
  wire [            N*12-1:0] fin_block_y;
  wire [               N-1:0] fin_ref;
  wire [   N*`KME_MV_X_W-1:0] fin_mv_x;
  wire [   N*`KME_MV_Y_W-1:0] fin_mv_y;
  wire [    N*`KME_SAD_W-1:0] fin_sad;
  wire [   N*`KME_COST_W-1:0] fin_cost;
  wire [   N*`KME_FLAG_W-1:0] fin_flags;
  wire [   N*`KME_MV_X_W-1:0] fin_pmv_x;
  wire [   N*`KME_MV_Y_W-1:0] fin_pmv_y;

  // Per-context views for the output selects
  wire [                 1:0] cbq_slot_of     [0:N-1];
  wire [                 1:0] cbq_trow_of     [0:N-1];
  wire [                 1:0] cbq_tcol_of     [0:N-1];
  wire [  `KME_REC_IDX_W-1:0] fin_index_of    [0:N-1];
  wire [                11:0] fin_block_x_of  [0:N-1];
  wire [                11:0] fin_block_y_of  [0:N-1];
  wire [     `KME_MV_X_W-1:0] fin_mv_x_of     [0:N-1];
  wire [     `KME_MV_Y_W-1:0] fin_mv_y_of     [0:N-1];
  wire [      `KME_SAD_W-1:0] fin_sad_of      [0:N-1];
  wire [     `KME_COST_W-1:0] fin_cost_of     [0:N-1];
  wire [     `KME_FLAG_W-1:0] fin_flags_of    [0:N-1];
  wire [     `KME_MV_X_W-1:0] fin_pmv_x_of    [0:N-1];
  wire [     `KME_MV_Y_W-1:0] fin_pmv_y_of    [0:N-1];

  // ---------------------------------------------------------------------------
  // Block mode of the job
  // ---------------------------------------------------------------------------
  // The datapath takes its block mode from these registers, loaded with
  // job_clear, rather than from the job entry, which fans out far and arrives
  // late.
  reg  [                 1:0] block_reg;
  reg                         mode_stream_reg;
  reg                         mode_quad_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      block_reg       <= `KME_BLK_16;
      mode_stream_reg <= 1'b0;
      mode_quad_reg   <= 1'b0;
    end else if (job_clear) begin
      block_reg       <= prm_block;
      mode_stream_reg <= prm_block[1];
      mode_quad_reg   <= (prm_block == `KME_BLK_8);
    end
  end

  // ---------------------------------------------------------------------------
  // CTU tracking
  // ---------------------------------------------------------------------------
  wire                        dsp_valid;
  wire                        dsp_take;
  wire [                11:0] dsp_block_x;
  wire [                11:0] dsp_block_y;
  wire                        dsp_ref;
  wire [  `KME_REC_IDX_W-1:0] dsp_index;
  wire                        dsp_half;
  wire [                 1:0] dsp_slot;
  wire [                 1:0] gd_release;
  wire [     `KME_WORD_W-1:0] gd_release_word;
  wire                        ctu_empty;
  wire [                 1:0] half_start;
  wire [                 1:0] half_open;
  wire [                 1:0] half_chain;
  wire                        half_head;
  wire [                 7:0] half_cols;
  wire [                 7:0] half_rows;
  wire [2*`KME_CTU_IDX_W-1:0] half_col;
  wire [2*`KME_CTU_IDX_W-1:0] half_row;
  wire [                 3:0] half_slot;
  wire [                 1:0] half_all_sent;
  wire [                 1:0] half_quiet;

  kme_search_ctu u_ctu (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_clear       (job_clear),
      .job_stop        (job_stop),
      .prm_width       (prm_width),
      .prm_height      (prm_height),
      .prm_block       (prm_block),
      .prm_two_ref     (prm_two_ref),
      .prm_range_x     (prm_range_x),
      .ctu_valid       (ctu_valid),
      .ctu_ready       (ctu_ready),
      .ctu_col         (ctu_col),
      .ctu_row         (ctu_row),
      .ctu_row_last    (ctu_row_last),
      .ctu_last        (ctu_last),
      .cb_slot_full    (cb_slot_full),
      .win0_gd_band    (win0_gd_band),
      .win0_gd_mid     (win0_gd_mid),
      .win1_gd_band    (win1_gd_band),
      .win1_gd_mid     (win1_gd_mid),
      .cb_release_valid(cb_release_valid),
      .cb_release_slot (cb_release_slot),
      .gd_release      (gd_release),
      .gd_release_word (gd_release_word),
      .row_release     (row_release),
      .res_ctu_valid   (res_ctu_valid),
      .res_ctu_ready   (res_ctu_ready),
      .res_ctu_nrec    (res_ctu_nrec),
      .pctu_valid      (pctu_valid),
      .pctu_ready      (pctu_ready),
      .pctu_half       (pctu_half),
      .pctu_col        (pctu_col),
      .pctu_row        (pctu_row),
      .pctu_slot       (pctu_slot),
      .prt_valid       (prt_valid),
      .prt_ready       (prt_ready),
      .prt_half        (prt_half),
      .prt_drop        (prt_drop),
      .half_start      (half_start),
      .half_open       (half_open),
      .half_chain      (half_chain),
      .half_head       (half_head),
      .half_cols       (half_cols),
      .half_rows       (half_rows),
      .half_col        (half_col),
      .half_row        (half_row),
      .half_slot       (half_slot),
      .all_sent        (half_all_sent),
      .quiet           (half_quiet),
      .empty           (ctu_empty),
      .done            (done)
  );

  assign win0_gd_release      = gd_release[0];
  assign win1_gd_release      = gd_release[1];
  assign win0_gd_release_word = gd_release_word;
  assign win1_gd_release_word = gd_release_word;

  // ---------------------------------------------------------------------------
  // Dispatch by dependency
  // ---------------------------------------------------------------------------
  // A search counts as finished from its report to the results unit, which is
  // also the cycle that the predictor unit records its vector.
  reg        done_valid_reg;
  reg        done_half_reg;
  reg [11:0] done_block_x_reg;
  reg [11:0] done_block_y_reg;
  reg        done_ref_reg;
  reg [ 2:0] done_brow;
  reg [ 2:0] done_bcol;

  always @* begin
    case (block_reg)
      `KME_BLK_8: begin
        done_brow = done_block_y_reg[5:3];
        done_bcol = done_block_x_reg[5:3];
      end
      `KME_BLK_16: begin
        done_brow = {1'b0, done_block_y_reg[5:4]};
        done_bcol = {1'b0, done_block_x_reg[5:4]};
      end
      `KME_BLK_32: begin
        done_brow = {2'b00, done_block_y_reg[5]};
        done_bcol = {2'b00, done_block_x_reg[5]};
      end
      default: begin
        done_brow = 3'd0;
        done_bcol = 3'd0;
      end
    endcase
  end

  kme_search_dispatch u_dispatch (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_clear  (job_clear),
      .job_stop   (job_stop),
      .prm_block  (prm_block),
      .prm_two_ref(prm_two_ref),
      .prm_spatial(prm_spatial),
      .ctu_start  (half_start),
      .ctu_open   (half_open),
      .ctu_chain  (half_chain),
      .ctu_head   (half_head),
      .ctu_cols   (half_cols),
      .ctu_rows   (half_rows),
      .ctu_col    (half_col),
      .ctu_row    (half_row),
      .ctu_slot   (half_slot),
      .dsp_valid  (dsp_valid),
      .dsp_take   (dsp_take),
      .dsp_block_x(dsp_block_x),
      .dsp_block_y(dsp_block_y),
      .dsp_ref    (dsp_ref),
      .dsp_index  (dsp_index),
      .dsp_half   (dsp_half),
      .dsp_slot   (dsp_slot),
      .fin_valid  (done_valid_reg),
      .fin_half   (done_half_reg),
      .fin_brow   (done_brow),
      .fin_bcol   (done_bcol),
      .fin_ref    (done_ref_reg),
      .all_sent   (half_all_sent),
      .quiet      (half_quiet)
  );

  // ---------------------------------------------------------------------------
  // Context reservation and predictor query
  // ---------------------------------------------------------------------------
  // The lowest free context is reserved at dispatch and reads its current
  // tile while the query is out. The answer returns KME_PRED_LAT cycles after
  // the query transfer and is routed by the context number carried along.
  localparam PL = `KME_PRED_LAT;

  wire [    N-1:0] ctx_free = ~ctx_busy;
  wire [    N-1:0] free_pick = ctx_free & ~(ctx_free - 1'b1);
  wire [   CW-1:0] free_ctx = encode(free_pick);

  reg              query_valid_reg;
  reg              query_half_reg;
  reg  [      1:0] query_slot_reg;
  reg  [     11:0] query_block_x_reg;
  reg  [     11:0] query_block_y_reg;
  reg              query_ref_reg;
  reg  [   CW-1:0] query_ctx_reg;
  reg  [   PL-1:0] answer_due_reg;
  reg  [PL*CW-1:0] answer_ctx_reg;

  wire             query_done = query_valid_reg && pq_ready;
  wire             query_free = !query_valid_reg || pq_ready;

  assign dsp_take     = dsp_valid && (ctx_free != {N{1'b0}}) && query_free;
  assign ctx_dispatch = dsp_take ? free_pick : {N{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      query_valid_reg <= 1'b0;
      answer_due_reg  <= {PL{1'b0}};
    end else begin
      if (dsp_take) query_valid_reg <= 1'b1;
      else if (pq_ready) query_valid_reg <= 1'b0;
      answer_due_reg <= {answer_due_reg[PL-2:0], query_done};
    end
  end

  always @(posedge clk) begin
    if (dsp_take) begin
      query_half_reg    <= dsp_half;
      query_slot_reg    <= dsp_slot;
      query_block_x_reg <= dsp_block_x;
      query_block_y_reg <= dsp_block_y;
      query_ref_reg     <= dsp_ref;
      query_ctx_reg     <= free_ctx;
    end
    answer_ctx_reg <= {answer_ctx_reg[(PL-1)*CW-1:0], query_ctx_reg};
  end

  assign pq_valid   = query_valid_reg;
  assign pq_half    = query_half_reg;
  assign pq_slot    = query_slot_reg;
  assign pq_block_x = query_block_x_reg;
  assign pq_block_y = query_block_y_reg;
  assign pq_ref     = query_ref_reg;

  wire [         CW-1:0] answer_ctx = answer_ctx_reg[(PL-1)*CW+:CW];
  wire                   answer_valid = pa_valid && answer_due_reg[PL-1];

  // Predictors that the job leaves off are masked here as well
  wire [`KME_PRED_N-1:0] avail_mask;

  assign avail_mask[`KME_PRED_LEFT]   = prm_spatial;
  assign avail_mask[`KME_PRED_ABOVE]  = prm_spatial;
  assign avail_mask[`KME_PRED_ARIGHT] = prm_spatial;
  assign avail_mask[`KME_PRED_COLOC]  = prm_coloc;

  wire [`KME_PRED_N-1:0] answer_avail = pa_avail & avail_mask;

  // ---------------------------------------------------------------------------
  // Current tile reads
  // ---------------------------------------------------------------------------
  // Blocks up to 16x16 read one current tile per search, and the contexts
  // keep it. Larger blocks read the current tiles with every point, in the
  // issue stage, and the read port follows the job's block size.
  wire                   stream = mode_stream_reg;
  wire                   cbs_valid;
  wire [            1:0] cbs_slot;
  wire [            1:0] cbs_trow;
  wire [            1:0] cbs_tcol;
  wire [         TW-1:0] cbs_tag;

  reg                    cb_valid_reg;
  reg  [            1:0] cb_slot_reg;
  reg  [            1:0] cb_trow_reg;
  reg  [            1:0] cb_tcol_reg;
  reg  [         CW-1:0] cb_ctx_reg;
  reg  [         CW-1:0] cb_first_reg;

  wire                   cb_load = (!cb_valid_reg || cb_rd_ready) && (cbq_valid != {N{1'b0}});
  wire [          N-1:0] cb_pick = rr_pick(cbq_valid, cb_first_reg);
  wire [         CW-1:0] cb_pick_ctx = encode(cb_pick);

  assign cbq_grant = cb_load ? cb_pick : {N{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cb_valid_reg <= 1'b0;
      cb_first_reg <= {CW{1'b0}};
    end else if (cb_load) begin
      cb_valid_reg <= 1'b1;
      cb_first_reg <= cb_pick_ctx + 1'b1;
    end else if (cb_rd_ready) begin
      cb_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cb_load) begin
      cb_slot_reg <= cbq_slot_of[cb_pick_ctx];
      cb_trow_reg <= cbq_trow_of[cb_pick_ctx];
      cb_tcol_reg <= cbq_tcol_of[cb_pick_ctx];
      cb_ctx_reg  <= cb_pick_ctx;
    end
  end

  assign cb_rd_valid = stream ? cbs_valid : cb_valid_reg;
  assign cb_rd_slot  = stream ? cbs_slot : cb_slot_reg;
  assign cb_rd_trow  = stream ? cbs_trow : cb_trow_reg;
  assign cb_rd_tcol  = stream ? cbs_tcol : cb_tcol_reg;
  assign cb_rd_tag   = stream ? cbs_tag : {{(TW - CW) {1'b0}}, cb_ctx_reg};

  // ---------------------------------------------------------------------------
  // Contexts and their reuse registers
  // ---------------------------------------------------------------------------
  wire                   sad_out_valid;
  // The upper tag bits return as zero
  // verilator lint_off UNUSEDSIGNAL
  wire [         TW-1:0] sad_out_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire [ `KME_SAD_W-1:0] sad_out_sad;
  wire [`KME_COST_W-1:0] sad_out_cost;

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_ctx
      wire          rs_valid = ctx_ref[g] ? win1_rs_valid : win0_rs_valid;
      wire [TW-1:0] rs_tag = ctx_ref[g] ? win1_rs_tag : win0_rs_tag;
      wire [TB-1:0] rs_tile = ctx_ref[g] ? win1_rs_tile : win0_rs_tile;

      assign ld_ret[g]         = rs_valid && rs_tag[TAG_LOAD] && (rs_tag[CW-1:0] == g[CW-1:0]);
      assign cbq_slot_of[g]    = cbq_slot[g*2+:2];
      assign cbq_trow_of[g]    = cbq_trow[g*2+:2];
      assign cbq_tcol_of[g]    = cbq_tcol[g*2+:2];
      assign fin_index_of[g]   = fin_index[g*`KME_REC_IDX_W+:`KME_REC_IDX_W];
      assign fin_block_x_of[g] = fin_block_x[g*12+:12];
      assign fin_block_y_of[g] = fin_block_y[g*12+:12];
      assign fin_mv_x_of[g]    = fin_mv_x[g*`KME_MV_X_W+:`KME_MV_X_W];
      assign fin_mv_y_of[g]    = fin_mv_y[g*`KME_MV_Y_W+:`KME_MV_Y_W];
      assign fin_sad_of[g]     = fin_sad[g*`KME_SAD_W+:`KME_SAD_W];
      assign fin_cost_of[g]    = fin_cost[g*`KME_COST_W+:`KME_COST_W];
      assign fin_flags_of[g]   = fin_flags[g*`KME_FLAG_W+:`KME_FLAG_W];
      assign fin_pmv_x_of[g]   = fin_pmv_x[g*`KME_MV_X_W+:`KME_MV_X_W];
      assign fin_pmv_y_of[g]   = fin_pmv_y[g*`KME_MV_Y_W+:`KME_MV_Y_W];
      assign sr_valid[g]       = sad_out_valid && (sad_out_tag[CW-1:0] == g[CW-1:0]);

      kme_search_ctx #(
          .CTX_ID(g[CW-1:0])
      ) u_ctx (
          .clk        (clk),
          .rst_n      (rst_n),
          .job_clear  (job_clear),
          .prm_width  (prm_width),
          .prm_height (prm_height),
          .prm_block  (block_reg),
          .prm_range_x(prm_range_x),
          .prm_range_y(prm_range_y),
          .prm_cap    (prm_cap),
          .prm_early  (prm_early),
          .dsp_valid  (ctx_dispatch[g]),
          .dsp_block_x(dsp_block_x),
          .dsp_block_y(dsp_block_y),
          .dsp_ref    (dsp_ref),
          .dsp_index  (dsp_index),
          .dsp_half   (dsp_half),
          .dsp_slot   (dsp_slot),
          .busy       (ctx_busy[g]),
          .pa_valid   (answer_valid && (answer_ctx == g[CW-1:0])),
          .pa_avail   (answer_avail),
          .pa_left_x  (pa_left_x),
          .pa_left_y  (pa_left_y),
          .pa_above_x (pa_above_x),
          .pa_above_y (pa_above_y),
          .pa_aright_x(pa_aright_x),
          .pa_aright_y(pa_aright_y),
          .pa_coloc_x (pa_coloc_x),
          .pa_coloc_y (pa_coloc_y),
          .pa_pmv_x   (pa_pmv_x),
          .pa_pmv_y   (pa_pmv_y),
          .cbq_valid  (cbq_valid[g]),
          .cbq_grant  (cbq_grant[g]),
          .cbq_slot   (cbq_slot[g*2+:2]),
          .cbq_trow   (cbq_trow[g*2+:2]),
          .cbq_tcol   (cbq_tcol[g*2+:2]),
          .cb_rs_valid(cb_rs_valid),
          .cb_rs_tag  (cb_rs_tag),
          .cb_rs_tile (cb_rs_tile),
          .pt_valid   (pt_valid[g]),
          .pt_win     (pt_win[g]),
          .pt_ref     (ctx_ref[g]),
          .pt_x       (pt_x[g*XW+:XW]),
          .pt_y       (pt_y[g*YW+:YW]),
          .pt_use     (pt_use[g*2+:2]),
          .pt_abs_x   (pt_abs_x[g*6+:6]),
          .pt_abs_y   (pt_abs_y[g*6+:6]),
          .pt_k       (pt_k[g*3+:3]),
          .pt_tiles   (pt_tiles[g*4+:4]),
          .pt_quad    (pt_quad[g*2+:2]),
          .pt_grant   (pt_grant[g]),
          .ld_valid   (ld_valid[g]),
          .ld_x       (ld_x[g*XW+:XW]),
          .ld_y       (ld_y[g*YW+:YW]),
          .ld_use     (ld_use[g*2+:2]),
          .ld_qx      (ld_qx[g]),
          .ld_qy      (ld_qy[g]),
          .ld_grant   (ld_grant[g]),
          .ld_ret     (ld_ret[g]),
          .sh_valid   (sh_valid[g]),
          .sh_dx      (sh_dx[g*3+:3]),
          .sh_dy      (sh_dy[g*3+:3]),
          .sel_x      (sel_x[g*3+:3]),
          .sel_y      (sel_y[g*3+:3]),
          .cur_tile   (cur_tile[g*TB+:TB]),
          .col_valid  (col_valid[g*16+:16]),
          .row_valid  (row_valid[g*16+:16]),
          .sr_valid   (sr_valid[g]),
          .sr_k       (sad_out_tag[CW+2:CW]),
          .sr_sad     (sad_out_sad),
          .sr_cost    (sad_out_cost),
          .fin_valid  (fin_valid[g]),
          .fin_grant  (fin_grant[g]),
          .fin_half   (fin_half[g]),
          .fin_index  (fin_index[g*`KME_REC_IDX_W+:`KME_REC_IDX_W]),
          .fin_block_x(fin_block_x[g*12+:12]),
          .fin_block_y(fin_block_y[g*12+:12]),
          .fin_ref    (fin_ref[g]),
          .fin_mv_x   (fin_mv_x[g*`KME_MV_X_W+:`KME_MV_X_W]),
          .fin_mv_y   (fin_mv_y[g*`KME_MV_Y_W+:`KME_MV_Y_W]),
          .fin_sad    (fin_sad[g*`KME_SAD_W+:`KME_SAD_W]),
          .fin_cost   (fin_cost[g*`KME_COST_W+:`KME_COST_W]),
          .fin_flags  (fin_flags[g*`KME_FLAG_W+:`KME_FLAG_W]),
          .fin_pmv_x  (fin_pmv_x[g*`KME_MV_X_W+:`KME_MV_X_W]),
          .fin_pmv_y  (fin_pmv_y[g*`KME_MV_Y_W+:`KME_MV_Y_W])
      );

      kme_reuse u_reuse (
          .clk        (clk),
          .rst_n      (rst_n),
          .shift_valid(sh_valid[g]),
          .shift_dx   ($signed(sh_dx[g*3+:3])),
          .shift_dy   ($signed(sh_dy[g*3+:3])),
          .load_valid (ld_ret[g]),
          .load_qx    (rs_tag[TAG_QX]),
          .load_qy    (rs_tag[TAG_QY]),
          .load_tile  (rs_tile),
          .sel_x      (sel_x[g*3+:3]),
          .sel_y      (sel_y[g*3+:3]),
          .out_tile   (reuse_tile[g*TB+:TB])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Issue and SAD array
  // ---------------------------------------------------------------------------
  wire                    sad_in_valid;
  wire                    sad_in_first;
  wire                    sad_in_last;
  wire                    sad_in_quad_en;
  wire [             1:0] sad_in_quad;
  wire [          TB-1:0] sad_in_cur;
  wire [          TB-1:0] sad_in_ref;
  wire [ `KME_TILE_N-1:0] sad_in_mask;
  wire [`KME_VCOST_W-1:0] sad_in_vcost;
  wire [          TW-1:0] sad_in_tag;
  wire [             1:0] win_rd_valid;
  wire [        2*XW-1:0] win_rd_x;
  wire [        2*YW-1:0] win_rd_y;
  wire [             3:0] win_rd_use;
  wire [        2*TW-1:0] win_rd_tag;

  kme_search_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .mode_stream   (mode_stream_reg),
      .mode_quad     (mode_quad_reg),
      .prm_cost_table(prm_cost_table),
      .ctx_ref       (ctx_ref),
      .pt_valid      (pt_valid),
      .pt_win        (pt_win),
      .pt_x          (pt_x),
      .pt_y          (pt_y),
      .pt_use        (pt_use),
      .pt_abs_x      (pt_abs_x),
      .pt_abs_y      (pt_abs_y),
      .pt_k          (pt_k),
      .pt_tiles      (pt_tiles),
      .pt_quad       (pt_quad),
      .pt_slot       (cbq_slot),
      .pt_trow       (cbq_trow),
      .pt_tcol       (cbq_tcol),
      .pt_grant      (pt_grant),
      .ld_valid      (ld_valid),
      .ld_x          (ld_x),
      .ld_y          (ld_y),
      .ld_use        (ld_use),
      .ld_qx         (ld_qx),
      .ld_qy         (ld_qy),
      .ld_grant      (ld_grant),
      .win_rd_ready  ({win1_rd_ready, win0_rd_ready}),
      .win_rd_valid  (win_rd_valid),
      .win_rd_x      (win_rd_x),
      .win_rd_y      (win_rd_y),
      .win_rd_use    (win_rd_use),
      .win_rd_tag    (win_rd_tag),
      .win_rs_tile   ({win1_rs_tile, win0_rs_tile}),
      .cb_valid      (cbs_valid),
      .cb_ready      (cb_rd_ready),
      .cb_slot       (cbs_slot),
      .cb_trow       (cbs_trow),
      .cb_tcol       (cbs_tcol),
      .cb_tag        (cbs_tag),
      .cb_rs_tile    (cb_rs_tile),
      .cur_tile      (cur_tile),
      .reuse_tile    (reuse_tile),
      .col_valid     (col_valid),
      .row_valid     (row_valid),
      .sad_valid     (sad_in_valid),
      .sad_first     (sad_in_first),
      .sad_last      (sad_in_last),
      .sad_quad_en   (sad_in_quad_en),
      .sad_quad      (sad_in_quad),
      .sad_cur       (sad_in_cur),
      .sad_ref       (sad_in_ref),
      .sad_mask      (sad_in_mask),
      .sad_vcost     (sad_in_vcost),
      .sad_tag       (sad_in_tag)
  );

  assign win0_rd_valid = win_rd_valid[0];
  assign win0_rd_x     = win_rd_x[0+:XW];
  assign win0_rd_y     = win_rd_y[0+:YW];
  assign win0_rd_use   = win_rd_use[1:0];
  assign win0_rd_tag   = win_rd_tag[0+:TW];
  assign win1_rd_valid = win_rd_valid[1];
  assign win1_rd_x     = win_rd_x[XW+:XW];
  assign win1_rd_y     = win_rd_y[YW+:YW];
  assign win1_rd_use   = win_rd_use[3:2];
  assign win1_rd_tag   = win_rd_tag[TW+:TW];

  kme_sad_array u_sad (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (sad_in_valid),
      .in_first  (sad_in_first),
      .in_last   (sad_in_last),
      .in_cur    (sad_in_cur),
      .in_ref    (sad_in_ref),
      .in_mask   (sad_in_mask),
      .in_quad_en(sad_in_quad_en),
      .in_quad   (sad_in_quad),
      .in_vcost  (sad_in_vcost),
      .in_tag    (sad_in_tag),
      .out_valid (sad_out_valid),
      .out_tag   (sad_out_tag),
      .out_sad   (sad_out_sad),
      .out_cost  (sad_out_cost)
  );

  // ---------------------------------------------------------------------------
  // Finished searches to the results unit
  // ---------------------------------------------------------------------------
  // A finished context holds its result until it is picked, so searches that
  // end in the same cycle leave one per cycle in round-robin order.
  reg  [            CW-1:0] fin_first_reg;
  reg  [`KME_REC_IDX_W-1:0] done_index_reg;
  reg  [   `KME_MV_X_W-1:0] done_mv_x_reg;
  reg  [   `KME_MV_Y_W-1:0] done_mv_y_reg;
  reg  [    `KME_SAD_W-1:0] done_sad_reg;
  reg  [   `KME_COST_W-1:0] done_cost_reg;
  reg  [   `KME_FLAG_W-1:0] done_flags_reg;
  reg  [   `KME_MV_X_W-1:0] done_pmv_x_reg;
  reg  [   `KME_MV_Y_W-1:0] done_pmv_y_reg;

  wire [             N-1:0] fin_pick = rr_pick(fin_valid, fin_first_reg);
  wire [            CW-1:0] fin_ctx = encode(fin_pick);

  wire                      fin_take = (fin_valid != {N{1'b0}});

  assign fin_grant = fin_pick;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fin_first_reg  <= {CW{1'b0}};
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= fin_take;
      if (fin_take) fin_first_reg <= fin_ctx + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fin_take) begin
      done_half_reg    <= fin_half[fin_ctx];
      done_index_reg   <= fin_index_of[fin_ctx];
      done_block_x_reg <= fin_block_x_of[fin_ctx];
      done_block_y_reg <= fin_block_y_of[fin_ctx];
      done_ref_reg     <= fin_ref[fin_ctx];
      done_mv_x_reg    <= fin_mv_x_of[fin_ctx];
      done_mv_y_reg    <= fin_mv_y_of[fin_ctx];
      done_sad_reg     <= fin_sad_of[fin_ctx];
      done_cost_reg    <= fin_cost_of[fin_ctx];
      done_flags_reg   <= fin_flags_of[fin_ctx];
      done_pmv_x_reg   <= fin_pmv_x_of[fin_ctx];
      done_pmv_y_reg   <= fin_pmv_y_of[fin_ctx];
    end
  end

  assign res_done_valid   = done_valid_reg;
  assign res_done_half    = done_half_reg;
  assign res_done_index   = done_index_reg;
  assign res_done_block_x = done_block_x_reg;
  assign res_done_block_y = done_block_y_reg;
  assign res_done_ref     = done_ref_reg;
  assign res_done_mv_x    = done_mv_x_reg;
  assign res_done_mv_y    = done_mv_y_reg;
  assign res_done_sad     = done_sad_reg;
  assign res_done_cost    = done_cost_reg;
  assign res_done_flags   = done_flags_reg;
  assign res_done_pmv_x   = done_pmv_x_reg;
  assign res_done_pmv_y   = done_pmv_y_reg;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign idle             = ctu_empty && (ctx_busy == {N{1'b0}}) && !done_valid_reg;


endmodule
