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
    input wire                       prm_no_ref,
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
      .prm_no_ref      (prm_no_ref),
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
      .gd_release      ({win1_gd_release, win0_gd_release}),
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

  assign win0_gd_release_word = gd_release_word;
  assign win1_gd_release_word = gd_release_word;

  // ---------------------------------------------------------------------------
  // Dispatch by dependency
  // ---------------------------------------------------------------------------
  // A search counts as finished from its report to the results unit, which is
  // also the cycle that the predictor unit records its vector.
  wire [2:0] done_brow;
  wire [2:0] done_bcol;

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
      .fin_valid  (res_done_valid),
      .fin_half   (res_done_half),
      .fin_brow   (done_brow),
      .fin_bcol   (done_bcol),
      .fin_ref    (res_done_ref),
      .all_sent   (half_all_sent),
      .quiet      (half_quiet)
  );

  // ---------------------------------------------------------------------------
  // Context reservation and predictor query
  // ---------------------------------------------------------------------------
  wire                   answer_valid;
  wire [         CW-1:0] answer_ctx;
  wire [`KME_PRED_N-1:0] answer_avail;

  kme_search_query u_query (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_clear   (job_clear),
      .prm_spatial (prm_spatial),
      .prm_coloc   (prm_coloc),
      .ctx_busy    (ctx_busy),
      .ctx_dispatch(ctx_dispatch),
      .dsp_valid   (dsp_valid),
      .dsp_take    (dsp_take),
      .dsp_block_x (dsp_block_x),
      .dsp_block_y (dsp_block_y),
      .dsp_ref     (dsp_ref),
      .dsp_half    (dsp_half),
      .dsp_slot    (dsp_slot),
      .pq_valid    (pq_valid),
      .pq_ready    (pq_ready),
      .pq_half     (pq_half),
      .pq_slot     (pq_slot),
      .pq_block_x  (pq_block_x),
      .pq_block_y  (pq_block_y),
      .pq_ref      (pq_ref),
      .pa_valid    (pa_valid),
      .pa_avail    (pa_avail),
      .answer_valid(answer_valid),
      .answer_ctx  (answer_ctx),
      .answer_avail(answer_avail)
  );

  // ---------------------------------------------------------------------------
  // Current tile reads
  // ---------------------------------------------------------------------------
  wire          cbs_valid;
  wire [   1:0] cbs_slot;
  wire [   1:0] cbs_trow;
  wire [   1:0] cbs_tcol;
  wire [TW-1:0] cbs_tag;

  kme_search_cur u_cur (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_clear  (job_clear),
      .mode_stream(mode_stream_reg),
      .cbq_valid  (cbq_valid),
      .cbq_grant  (cbq_grant),
      .cbq_slot   (cbq_slot),
      .cbq_trow   (cbq_trow),
      .cbq_tcol   (cbq_tcol),
      .cbs_valid  (cbs_valid),
      .cbs_slot   (cbs_slot),
      .cbs_trow   (cbs_trow),
      .cbs_tcol   (cbs_tcol),
      .cbs_tag    (cbs_tag),
      .cb_rd_valid(cb_rd_valid),
      .cb_rd_ready(cb_rd_ready),
      .cb_rd_slot (cb_rd_slot),
      .cb_rd_trow (cb_rd_trow),
      .cb_rd_tcol (cb_rd_tcol),
      .cb_rd_tag  (cb_rd_tag)
  );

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

      assign ld_ret[g]   = rs_valid && rs_tag[TAG_LOAD] && (rs_tag[CW-1:0] == g[CW-1:0]);
      assign sr_valid[g] = sad_out_valid && (sad_out_tag[CW-1:0] == g[CW-1:0]);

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
      .win_rd_valid  ({win1_rd_valid, win0_rd_valid}),
      .win_rd_x      ({win1_rd_x, win0_rd_x}),
      .win_rd_y      ({win1_rd_y, win0_rd_y}),
      .win_rd_use    ({win1_rd_use, win0_rd_use}),
      .win_rd_tag    ({win1_rd_tag, win0_rd_tag}),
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
  kme_search_finish u_finish (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_clear       (job_clear),
      .block           (block_reg),
      .fin_valid       (fin_valid),
      .fin_grant       (fin_grant),
      .fin_half        (fin_half),
      .fin_index       (fin_index),
      .fin_block_x     (fin_block_x),
      .fin_block_y     (fin_block_y),
      .fin_ref         (fin_ref),
      .fin_mv_x        (fin_mv_x),
      .fin_mv_y        (fin_mv_y),
      .fin_sad         (fin_sad),
      .fin_cost        (fin_cost),
      .fin_flags       (fin_flags),
      .fin_pmv_x       (fin_pmv_x),
      .fin_pmv_y       (fin_pmv_y),
      .res_done_valid  (res_done_valid),
      .res_done_half   (res_done_half),
      .res_done_index  (res_done_index),
      .res_done_block_x(res_done_block_x),
      .res_done_block_y(res_done_block_y),
      .res_done_ref    (res_done_ref),
      .res_done_mv_x   (res_done_mv_x),
      .res_done_mv_y   (res_done_mv_y),
      .res_done_sad    (res_done_sad),
      .res_done_cost   (res_done_cost),
      .res_done_flags  (res_done_flags),
      .res_done_pmv_x  (res_done_pmv_x),
      .res_done_pmv_y  (res_done_pmv_y),
      .done_brow       (done_brow),
      .done_bcol       (done_bcol)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign idle = ctu_empty && (ctx_busy == {N{1'b0}}) && !res_done_valid;

endmodule
