// =============================================================================
// tb_search.sv : search controller unit test with port stand-ins
// =============================================================================
`include "kme_defs.vh"

module tb_search;
  import tb_search_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                       rst_n;
  logic                       job_clear;
  logic                       job_stop;
  logic [   `KME_WIDTH_W-1:0] prm_width;
  logic [  `KME_HEIGHT_W-1:0] prm_height;
  logic                       prm_two_ref;
  logic                       prm_no_ref;
  logic [                1:0] prm_block;
  logic [      `KME_RX_W-1:0] prm_range_x;
  logic [      `KME_RY_W-1:0] prm_range_y;
  logic [     `KME_CAP_W-1:0] prm_cap;
  logic [    `KME_COST_W-1:0] prm_early;
  logic [`KME_TABLE_BITS-1:0] prm_cost_table;

  logic                       ctu_valid;
  logic                       ctu_ready;
  logic [ `KME_CTU_IDX_W-1:0] ctu_col;
  logic [ `KME_CTU_IDX_W-1:0] ctu_row;
  logic                       ctu_row_first;
  logic                       ctu_row_last;
  logic                       ctu_last;

  logic [                3:0] cb_slot_full;
  logic                       cb_release_valid;
  logic [                1:0] cb_release_slot;
  logic                       cb_rd_valid;
  logic                       cb_rd_ready;
  logic [                1:0] cb_rd_slot;
  logic [                1:0] cb_rd_trow;
  logic [                1:0] cb_rd_tcol;
  logic [     `KME_TAG_W-1:0] cb_rd_tag;
  logic                       cb_rs_valid;
  logic [     `KME_TAG_W-1:0] cb_rs_tag;
  logic [ `KME_TILE_BITS-1:0] cb_rs_tile;

  logic [ `KME_CTU_IDX_W-1:0] gd_band          [2];
  logic [    `KME_WORD_W-1:0] gd_mid           [2];
  logic                       gd_release       [2];
  logic [    `KME_WORD_W-1:0] gd_word          [2];
  logic                       rd_valid         [2];
  logic                       rd_ready         [2];
  logic [      `KME_XE_W-1:0] rd_x             [2];
  logic [      `KME_YE_W-1:0] rd_y             [2];
  logic [                1:0] rd_use           [2];
  logic [     `KME_TAG_W-1:0] rd_tag           [2];
  logic                       rs_valid         [2];
  logic [     `KME_TAG_W-1:0] rs_tag           [2];
  logic [ `KME_TILE_BITS-1:0] rs_tile          [2];
  logic                       row_release;

  logic                       res_ctu_valid;
  logic                       res_ctu_ready;
  logic [   `KME_REC_IDX_W:0] res_ctu_nrec;
  logic                       res_done_valid;
  logic                       res_done_half;
  logic [ `KME_REC_IDX_W-1:0] res_done_index;
  logic [               11:0] res_done_block_x;
  logic [               11:0] res_done_block_y;
  logic                       res_done_ref;
  logic [    `KME_MV_X_W-1:0] res_done_mv_x;
  logic [    `KME_MV_Y_W-1:0] res_done_mv_y;
  logic [     `KME_SAD_W-1:0] res_done_sad;
  logic [    `KME_COST_W-1:0] res_done_cost;
  logic [    `KME_FLAG_W-1:0] res_done_flags;
  logic [    `KME_MV_X_W-1:0] res_done_pmv_x;
  logic [    `KME_MV_Y_W-1:0] res_done_pmv_y;
  logic                       idle;
  logic                       done;

  logic                       prm_spatial;
  logic                       prm_coloc;
  logic                       pctu_valid;
  logic                       pctu_ready;
  logic                       pctu_half;
  logic [ `KME_CTU_IDX_W-1:0] pctu_col;
  logic [ `KME_CTU_IDX_W-1:0] pctu_row;
  logic [                1:0] pctu_slot;
  logic                       pq_valid;
  logic                       pq_ready;
  logic                       pq_half;
  logic [                1:0] pq_slot;
  logic [               11:0] pq_block_x;
  logic [               11:0] pq_block_y;
  logic                       pq_ref;
  logic                       pa_valid;
  logic [    `KME_PRED_N-1:0] pa_avail;
  logic [    `KME_MV_X_W-1:0] pa_left_x;
  logic [    `KME_MV_Y_W-1:0] pa_left_y;
  logic [    `KME_MV_X_W-1:0] pa_above_x;
  logic [    `KME_MV_Y_W-1:0] pa_above_y;
  logic [    `KME_MV_X_W-1:0] pa_aright_x;
  logic [    `KME_MV_Y_W-1:0] pa_aright_y;
  logic [      `KME_FV_W-1:0] pa_coloc_x;
  logic [      `KME_FV_W-1:0] pa_coloc_y;
  logic [    `KME_MV_X_W-1:0] pa_pmv_x;
  logic [    `KME_MV_Y_W-1:0] pa_pmv_y;
  logic                       prt_valid;
  logic                       prt_ready;
  logic                       prt_half;
  logic                       prt_drop;

  kme_search dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .prm_width           (prm_width),
      .prm_height          (prm_height),
      .prm_block           (prm_block),
      .prm_two_ref         (prm_two_ref),
      .prm_no_ref          (prm_no_ref),
      .prm_spatial         (prm_spatial),
      .prm_coloc           (prm_coloc),
      .prm_range_x         (prm_range_x),
      .prm_range_y         (prm_range_y),
      .prm_cap             (prm_cap),
      .prm_early           (prm_early),
      .prm_cost_table      (prm_cost_table),
      .ctu_valid           (ctu_valid),
      .ctu_ready           (ctu_ready),
      .ctu_col             (ctu_col),
      .ctu_row             (ctu_row),
      .ctu_row_first       (ctu_row_first),
      .ctu_row_last        (ctu_row_last),
      .ctu_last            (ctu_last),
      .cb_slot_full        (cb_slot_full),
      .cb_release_valid    (cb_release_valid),
      .cb_release_slot     (cb_release_slot),
      .cb_rd_valid         (cb_rd_valid),
      .cb_rd_ready         (cb_rd_ready),
      .cb_rd_slot          (cb_rd_slot),
      .cb_rd_trow          (cb_rd_trow),
      .cb_rd_tcol          (cb_rd_tcol),
      .cb_rd_tag           (cb_rd_tag),
      .cb_rs_valid         (cb_rs_valid),
      .cb_rs_tag           (cb_rs_tag),
      .cb_rs_tile          (cb_rs_tile),
      .win0_gd_band        (gd_band[0]),
      .win0_gd_mid         (gd_mid[0]),
      .win0_gd_release     (gd_release[0]),
      .win0_gd_release_word(gd_word[0]),
      .win0_rd_valid       (rd_valid[0]),
      .win0_rd_ready       (rd_ready[0]),
      .win0_rd_x           (rd_x[0]),
      .win0_rd_y           (rd_y[0]),
      .win0_rd_use         (rd_use[0]),
      .win0_rd_tag         (rd_tag[0]),
      .win0_rs_valid       (rs_valid[0]),
      .win0_rs_tag         (rs_tag[0]),
      .win0_rs_tile        (rs_tile[0]),
      .win1_gd_band        (gd_band[1]),
      .win1_gd_mid         (gd_mid[1]),
      .win1_gd_release     (gd_release[1]),
      .win1_gd_release_word(gd_word[1]),
      .win1_rd_valid       (rd_valid[1]),
      .win1_rd_ready       (rd_ready[1]),
      .win1_rd_x           (rd_x[1]),
      .win1_rd_y           (rd_y[1]),
      .win1_rd_use         (rd_use[1]),
      .win1_rd_tag         (rd_tag[1]),
      .win1_rs_valid       (rs_valid[1]),
      .win1_rs_tag         (rs_tag[1]),
      .win1_rs_tile        (rs_tile[1]),
      .row_release         (row_release),
      .res_ctu_valid       (res_ctu_valid),
      .res_ctu_ready       (res_ctu_ready),
      .res_ctu_nrec        (res_ctu_nrec),
      .res_done_valid      (res_done_valid),
      .res_done_half       (res_done_half),
      .res_done_index      (res_done_index),
      .res_done_block_x    (res_done_block_x),
      .res_done_block_y    (res_done_block_y),
      .res_done_ref        (res_done_ref),
      .res_done_mv_x       (res_done_mv_x),
      .res_done_mv_y       (res_done_mv_y),
      .res_done_sad        (res_done_sad),
      .res_done_cost       (res_done_cost),
      .res_done_flags      (res_done_flags),
      .res_done_pmv_x      (res_done_pmv_x),
      .res_done_pmv_y      (res_done_pmv_y),
      .pctu_valid          (pctu_valid),
      .pctu_ready          (pctu_ready),
      .pctu_half           (pctu_half),
      .pctu_col            (pctu_col),
      .pctu_row            (pctu_row),
      .pctu_slot           (pctu_slot),
      .pq_valid            (pq_valid),
      .pq_ready            (pq_ready),
      .pq_half             (pq_half),
      .pq_slot             (pq_slot),
      .pq_block_x          (pq_block_x),
      .pq_block_y          (pq_block_y),
      .pq_ref              (pq_ref),
      .pa_valid            (pa_valid),
      .pa_avail            (pa_avail),
      .pa_left_x           (pa_left_x),
      .pa_left_y           (pa_left_y),
      .pa_above_x          (pa_above_x),
      .pa_above_y          (pa_above_y),
      .pa_aright_x         (pa_aright_x),
      .pa_aright_y         (pa_aright_y),
      .pa_coloc_x          (pa_coloc_x),
      .pa_coloc_y          (pa_coloc_y),
      .pa_pmv_x            (pa_pmv_x),
      .pa_pmv_y            (pa_pmv_y),
      .prt_valid           (prt_valid),
      .prt_ready           (prt_ready),
      .prt_half            (prt_half),
      .prt_drop            (prt_drop),
      .idle                (idle),
      .done                (done)
  );

  // ---------------------------------------------------------------------------
  // Window stand-ins
  // ---------------------------------------------------------------------------
  logic running;

  for (genvar r = 0; r < 2; r++) begin : g_win
    tb_search_win #(
        .REF(r)
    ) u_win (
        .clk            (clk),
        .rst_n          (rst_n),
        .job_clear      (job_clear),
        .active         (running && (r == 0 || TWO_REF != 0)),
        .freeze         (job_stop),
        .row_release    (row_release),
        .gd_release     (gd_release[r]),
        .gd_release_word(gd_word[r]),
        .gd_band        (gd_band[r]),
        .gd_mid         (gd_mid[r]),
        .rd_valid       (rd_valid[r]),
        .rd_ready       (rd_ready[r]),
        .rd_x           (rd_x[r]),
        .rd_y           (rd_y[r]),
        .rd_use         (rd_use[r]),
        .rd_tag         (rd_tag[r]),
        .rs_valid       (rs_valid[r]),
        .rs_tag         (rs_tag[r]),
        .rs_tile        (rs_tile[r])
    );
  end

  // ---------------------------------------------------------------------------
  // Job bookkeeping
  // ---------------------------------------------------------------------------
  int                     cycle;
  int                     walk_k;
  int                     accepted;
  int                     allocated;
  int                     released;
  int                     rows_released;
  int                     started;
  int                     finished;
  int                     fill_k;
  int                     fill_at;
  bit                     fill_wait;
  int                     slot_ctu              [ 4];
  bit                     half_busy             [ 2];
  int                     half_free_at          [ 2];
  bit                     got                   [];
  int                     stat_cap;
  int                     stat_edge;
  int                     stat_early;
  int                     stat_nonzero;
  int                     sad_cycles;
  int                     cover_finish_together;
  int                     job_cycles;
  int                     pred_taken;
  int                     retired;
  bit                     pred_half_busy        [ 2];
  int                     pred_half_free_at     [ 2];
  bit                     queried               [ 2] [];
  int                     report_cycle          [ 2] [];
  int                     query_order_max;
  int                     cover_reorder;
  int                     cover_coloc_outside;
  int                     cover_coloc_repeat;
  int                     cover_answer_wait;
  int                     cb_reads;
  int                     tile_reads;
  int                     expect_sad = -1;
  int                     NO_REF = 0;
  int                     alloc_cycle           [];
  int                     fill_cycle            [];
  int                     release_wait_max;
  logic                   pa_pipe_valid;
  logic [`KME_PRED_N-1:0] pa_pipe_avail;
  int                     pa_pipe_x             [ 4];
  int                     pa_pipe_y             [ 4];
  int                     pa_pipe_pmv_x;
  int                     pa_pipe_pmv_y;
  localparam int CB_LAT = `KME_CB_RD_LAT;
  logic                      cb_pipe_valid[CB_LAT-1];
  logic [    `KME_TAG_W-1:0] cb_pipe_tag  [CB_LAT-1];
  logic [`KME_TILE_BITS-1:0] cb_pipe_tile [CB_LAT-1];

  localparam int SLOTS = 128;

  function automatic int ctu_cols(int k);
    int rem = W - 64 * (k % cols);
    return (rem >= 64) ? 64 / N : (rem + N - 1) / N;
  endfunction

  function automatic int ctu_rows(int k);
    int rem = H - 64 * (k / cols);
    return (rem >= 64) ? 64 / N : (rem + N - 1) / N;
  endfunction

  // Blocks of 32x32 and 64x64 stream their tiles, so the stand-ins learn
  // the block of each context from the context itself
  function automatic bit streaming();
    return N >= 32;
  endfunction

  function automatic int span();
    return (N < 16) ? 16 : N;
  endfunction

  function automatic int ctu_nrec(int k);
    return NO_REF != 0 ? 0 : ctu_cols(k) * ctu_rows(k) * (TWO_REF + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // CTU walk, current CTU buffer and results stand-ins
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      ctu_valid     <= 1'b0;
      cb_slot_full  <= 4'd0;
      cb_rd_ready   <= 1'b0;
      cb_rs_valid   <= 1'b0;
      cb_pipe_valid <= '{default: 1'b0};
      res_ctu_ready <= 1'b0;
      pred_idle();
    end else if (job_clear || !running) begin
      ctu_valid     <= 1'b0;
      cb_slot_full  <= 4'd0;
      cb_rs_valid   <= 1'b0;
      cb_pipe_valid <= '{default: 1'b0};
      res_ctu_ready <= 1'b0;
      pred_idle();
    end else begin
      job_cycles++;
      if (dut.sad_in_valid) sad_cycles++;
      if (streaming()) begin
        ctx_bx[0] = dut.g_ctx[0].u_ctx.block_x_reg;
        ctx_by[0] = dut.g_ctx[0].u_ctx.block_y_reg;
        ctx_bx[1] = dut.g_ctx[1].u_ctx.block_x_reg;
        ctx_by[1] = dut.g_ctx[1].u_ctx.block_y_reg;
        ctx_bx[2] = dut.g_ctx[2].u_ctx.block_x_reg;
        ctx_by[2] = dut.g_ctx[2].u_ctx.block_y_reg;
        ctx_bx[3] = dut.g_ctx[3].u_ctx.block_x_reg;
        ctx_by[3] = dut.g_ctx[3].u_ctx.block_y_reg;
      end
      if ($countones(dut.fin_valid) > 1) cover_finish_together++;
      walk_step();
      cur_step();
      result_step();
      pred_step();
      release_step();
    end
  end

  // ---------------------------------------------------------------------------
  // Predictor unit stand-in
  // ---------------------------------------------------------------------------
  task automatic pred_idle();
    pctu_ready    <= 1'b0;
    pq_ready      <= 1'b0;
    prt_ready     <= 1'b0;
    pa_valid      <= 1'b0;
    pa_pipe_valid <= 1'b0;
  endtask

  function automatic int ctu_of_half(int half);
    int k = -1;
    for (int c = retired; c < pred_taken; c++) if (c % 2 == half) k = c;
    return k;
  endfunction

  // A co-located vector is drawn at the first query of its block: small
  // vectors, copies of a spatial predictor, zero, the window edge and
  // values far outside the window.
  function automatic void draw_coloc(int r, int bx, int by);
    int b = unit_at(bx, by);
    int pick = below(100);
    bit avail[4];
    int vx[4], vy[4];
    if (field_set[r][b]) return;
    field_set[r][b] = 1;
    model_predictors(r, bx, by, avail, vx, vy);
    if (pick < 40) begin
      field_x[r][b] = between(-RX - 2, RX + 2);
      field_y[r][b] = between(-RY - 2, RY + 2);
    end else if (pick < 60) begin
      int n = below(3);
      field_x[r][b] = vx[n];
      field_y[r][b] = vy[n];
    end else if (pick < 70) begin
      field_x[r][b] = 0;
      field_y[r][b] = 0;
    end else if (pick < 85) begin
      field_x[r][b] = chance(50) ? RX : -RX;
      field_y[r][b] = chance(50) ? RY : -RY;
    end else begin
      field_x[r][b] = between(-32768, 32767);
      field_y[r][b] = between(-32768, 32767);
      // A low byte inside the window catches a compare on fewer than 16 bits
      if (chance(50)) field_x[r][b] = (field_x[r][b] & 32'hFFFF_FF00) | (between(0, RX) & 8'hFF);
      if (field_x[r][b] == 0 && field_y[r][b] == 0) field_x[r][b] = 256;
    end
    if (!in_window(field_x[r][b], field_y[r][b])) cover_coloc_outside++;
    for (int n = 0; n < 3; n++)
    if (avail[n] && vx[n] == field_x[r][b] && vy[n] == field_y[r][b]) cover_coloc_repeat++;
  endfunction

  task automatic pred_step();
    bit avail[4];
    int vx[4], vy[4];

    // CTU entry in walk order, one CTU per half until it retires
    for (int h = 0; h < 2; h++) begin
      if (pred_half_busy[h] && pred_half_free_at[h] >= 0 && cycle >= pred_half_free_at[h])
        pred_half_busy[h] = 0;
    end
    if (pctu_valid && pctu_ready) begin
      int k = pred_taken;
      if (k >= accepted) fail($sformatf("predictor entry for CTU %0d before the walk gave it", k));
      if (int'(pctu_half) != k % 2 || int'(pctu_slot) != k % 4 || int'(pctu_col) != k % cols ||
          int'(pctu_row) != k / cols)
        fail($sformatf(
             "predictor entry %0d: half %0d slot %0d CTU (%0d, %0d), expected %0d %0d (%0d, %0d)",
             k,
             pctu_half,
             pctu_slot,
             pctu_col,
             pctu_row,
             k % 2,
             k % 4,
             k % cols,
             k / cols
             ));
      pred_half_busy[k%2]    = 1;
      pred_half_free_at[k%2] = -1;
      pred_taken++;
    end
    pctu_ready    <= chance(pctu_ready_pct) && !pred_half_busy[pred_taken%2];

    // Queries, answered two cycles after the transfer
    pa_valid      <= pa_pipe_valid;
    pa_avail      <= pa_pipe_avail;
    pa_left_x     <= 8'(pa_pipe_x[0]);
    pa_left_y     <= 7'(pa_pipe_y[0]);
    pa_above_x    <= 8'(pa_pipe_x[1]);
    pa_above_y    <= 7'(pa_pipe_y[1]);
    pa_aright_x   <= 8'(pa_pipe_x[2]);
    pa_aright_y   <= 7'(pa_pipe_y[2]);
    pa_coloc_x    <= 16'(pa_pipe_x[3]);
    pa_coloc_y    <= 16'(pa_pipe_y[3]);
    pa_pmv_x      <= 8'(pa_pipe_pmv_x);
    pa_pmv_y      <= 7'(pa_pipe_pmv_y);
    pa_pipe_valid <= 1'b0;
    if (pq_valid && pq_ready) begin
      int k = ctu_of_half(pq_half);
      int bx = pq_block_x;
      int by = pq_block_y;
      int r = pq_ref;
      int b = block_at(bx, by);
      int order;
      if (k < 0 || k >= allocated) begin
        fail($sformatf("query for half %0d, which holds no allocated CTU", pq_half));
      end else if (bx / 64 != k % cols || by / 64 != k / cols || bx % N != 0 || by % N != 0 ||
                   bx >= W || by >= H || r > TWO_REF || int'(pq_slot) != k % 4) begin
        fail($sformatf(
             "query of block (%0d, %0d) ref %0d slot %0d is not a search of CTU %0d",
             bx,
             by,
             r,
             pq_slot,
             k
             ));
      end else if (queried[r][b]) begin
        fail($sformatf("block (%0d, %0d) ref %0d queried twice", bx, by, r));
      end else begin
        int nx[3] = '{bx - N, bx, bx + N};
        int ny[3] = '{by, by - N, by - N};
        queried[r][b] = 1;
        started++;
        order = (k * 64 + (by % 64 / N) * (64 / N) + bx % 64 / N) * 2 + r;
        if (order < query_order_max) cover_reorder++;
        else query_order_max = order;
        if (COLOC != 0) draw_coloc(r, bx, by);
        model_predictors(r, bx, by, avail, vx, vy);
        for (int n = 0; n < 3; n++) begin
          if (avail[n]) begin
            int rc = report_cycle[r][block_at(nx[n], ny[n])];
            if (rc < 0 || rc >= cycle)
              fail($sformatf(
                   "block (%0d, %0d) ref %0d queried before its predictor %0d at (%0d, %0d) was reported",
                   bx,
                   by,
                   r,
                   n,
                   nx[n],
                   ny[n]
                   ));
          end
        end
        pa_pipe_valid <= 1'b1;
        pa_pipe_avail <= {avail[3], avail[2], avail[1], avail[0]};
        pa_pipe_x     <= vx;
        pa_pipe_y     <= vy;
        pa_pipe_pmv_x <= median3(vx[0], vx[1], vx[2]);
        pa_pipe_pmv_y <= median3(vy[0], vy[1], vy[2]);
      end
    end
    pq_ready <= chance(pq_ready_pct);
    if (pq_valid && !pq_ready) cover_answer_wait++;

    // Retire in walk order, finished or dropped
    if (prt_valid && prt_ready) begin
      int k = retired;
      bit complete = 1;
      for (int i = 0; i < ctu_nrec(k); i++) if (!got[k*SLOTS+i]) complete = 0;
      if (k >= pred_taken)
        fail($sformatf("retire of CTU %0d, which the predictor unit never took", k));
      if (int'(prt_half) != k % 2) fail($sformatf("retire of CTU %0d names half %0d", k, prt_half));
      if (!prt_drop && !complete)
        fail($sformatf("CTU %0d retired as finished with records missing", k));
      if (prt_drop && !job_stop) fail($sformatf("CTU %0d dropped without a stop", k));
      if (prt_drop && complete) fail($sformatf("CTU %0d dropped after every search finished", k));
      pred_half_free_at[k%2] = cycle + 1 + below(free_delay);
      retired++;
    end
    prt_ready <= chance(prt_ready_pct);
  endtask

  task automatic walk_step();
    int k = walk_k;
    if (ctu_valid && ctu_ready) begin
      accepted++;
      k++;
      walk_k = k;
    end
    if (job_stop) begin
      ctu_valid <= 1'b0;
    end else if ((!ctu_valid || ctu_ready) && k < nctu && chance(ctu_valid_pct)) begin
      ctu_valid     <= 1'b1;
      ctu_col       <= 6'(k % cols);
      ctu_row       <= 6'(k / cols);
      ctu_row_first <= (k % cols) == 0;
      ctu_row_last  <= (k % cols) == cols - 1;
      ctu_last      <= k == nctu - 1;
    end else if (ctu_valid && ctu_ready) begin
      ctu_valid <= 1'b0;
    end
  endtask

  task automatic cur_step();
    logic [`KME_TILE_BITS-1:0] tile;
    logic [               3:0] full = cb_slot_full;

    if (cb_release_valid) begin
      full[cb_release_slot]     = 1'b0;
      slot_ctu[cb_release_slot] = -1;
    end
    if (!job_stop && fill_k < nctu) begin
      int s = fill_k % 4;
      if (!fill_wait && slot_ctu[s] < 0 && !cb_slot_full[s]) begin
        fill_wait = 1;
        fill_at   = cycle + below(fill_delay);
      end else if (fill_wait && cycle >= fill_at) begin
        full[s]     = 1'b1;
        slot_ctu[s] = fill_k;
        fill_cycle[fill_k] = cycle;
        fill_k++;
        fill_wait = 0;
      end
    end
    cb_slot_full <= full;

    cb_rd_ready  <= chance(cb_ready_pct);
    cb_rs_valid  <= cb_pipe_valid[CB_LAT-2];
    cb_rs_tag    <= cb_pipe_tag[CB_LAT-2];
    cb_rs_tile   <= cb_pipe_tile[CB_LAT-2];
    for (int i = CB_LAT - 2; i > 0; i--) begin
      cb_pipe_valid[i] <= cb_pipe_valid[i-1];
      cb_pipe_tag[i]   <= cb_pipe_tag[i-1];
      cb_pipe_tile[i]  <= cb_pipe_tile[i-1];
    end
    cb_pipe_valid[0] <= 1'b0;
    if (cb_rd_valid && cb_rd_ready) begin
      int k = slot_ctu[cb_rd_slot];
      int ctx = cb_rd_tag[1:0];
      int x0 = 64 * (k % cols) + 16 * cb_rd_tcol;
      int y0 = 64 * (k / cols) + 16 * cb_rd_trow;
      if (!cb_slot_full[cb_rd_slot] || k < 0)
        fail($sformatf("current tile read of empty slot %0d", cb_rd_slot));
      else if (k < released || k >= accepted)
        fail($sformatf("current tile read of CTU %0d not in search", k));
      if (x0 >= W || y0 >= H)
        fail($sformatf("current tile read of block (%0d, %0d) outside the picture", x0, y0));
      if (cb_rd_tag[`KME_TAG_W-1:2] != 0) fail("current tile tag names no context");
      if (!streaming()) begin
        ctx_bx[ctx] = x0;
        ctx_by[ctx] = y0;
        cb_reads++;
      end else begin
        if (x0 < ctx_bx[ctx] || x0 >= ctx_bx[ctx] + N || y0 < ctx_by[ctx] || y0 >= ctx_by[ctx] + N)
          fail($sformatf(
               "tile (%0d, %0d) read for context %0d, whose block is at (%0d, %0d)",
               x0,
               y0,
               ctx,
               ctx_bx[ctx],
               ctx_by[ctx]
               ));
        tile_reads++;
      end
      for (int i = 0; i < 16; i++) begin
        for (int j = 0; j < 16; j++) begin
          tile[10*(16*i+j)+:10] = (x0 + j < W && y0 + i < H) ? 10'(cur_at(x0 + j, y0 + i)) :
              10'(below(1024));
        end
      end
      cb_pipe_valid[0] <= 1'b1;
      cb_pipe_tag[0]   <= cb_rd_tag;
      cb_pipe_tile[0]  <= tile;
    end
  endtask

  task automatic result_step();
    for (int h = 0; h < 2; h++) begin
      if (half_busy[h] && half_free_at[h] >= 0 && cycle >= half_free_at[h]) half_busy[h] = 0;
    end

    if (res_ctu_valid && res_ctu_ready) begin
      int a = allocated;
      if (a >= accepted)
        fail($sformatf("result half allocated for CTU %0d before it was accepted", a));
      else if (int'(res_ctu_nrec) != ctu_nrec(a))
        fail($sformatf("CTU %0d allocated %0d records, expected %0d", a, res_ctu_nrec, ctu_nrec(a)
             ));
      half_busy[a%2]    = 1;
      half_free_at[a%2] = -1;
      if (a < nctu) alloc_cycle[a] = cycle;
      allocated++;
    end
    res_ctu_ready <= chance(res_ready_pct) && !half_busy[allocated%2];

    if (res_done_valid) begin
      int k = -1;
      for (int c = released; c < allocated; c++) if (c % 2 == int'(res_done_half)) k = c;
      if (k < 0) begin
        fail($sformatf("result for half %0d, which holds no CTU in search", res_done_half));
      end else begin
        int nref = TWO_REF + 1;
        int index = res_done_index;
        int block = index / nref;
        int r = index % nref;
        int bx = 64 * (k % cols) + N * (block % ctu_cols(k));
        int by = 64 * (k / cols) + N * (block / ctu_cols(k));
        int mvx, mvy, sad, cost, flags;
        int got_x = $signed(res_done_mv_x);
        int got_y = $signed(res_done_mv_y);
        if (index >= ctu_nrec(k)) begin
          fail($sformatf("CTU %0d record index %0d past %0d", k, index, ctu_nrec(k)));
        end else if (got[k*SLOTS+index]) begin
          fail($sformatf("CTU %0d record %0d written twice", k, index));
        end else begin
          got[k*SLOTS+index] = 1;
          finished++;
          if (int'(res_done_block_x) != bx || int'(res_done_block_y) != by || int'(res_done_ref) != r)
            fail($sformatf(
                 "CTU %0d record %0d is block (%0d, %0d) ref %0d, expected (%0d, %0d) ref %0d",
                 k,
                 index,
                 res_done_block_x,
                 res_done_block_y,
                 res_done_ref,
                 bx,
                 by,
                 r
                 ));
          model_search(r, bx, by, mvx, mvy, sad, cost, flags);
          exp_have[r][block_at(bx, by)]     = 1;
          exp_x[r][block_at(bx, by)]        = mvx;
          exp_y[r][block_at(bx, by)]        = mvy;
          report_cycle[r][block_at(bx, by)] = cycle;
          if (got_x != mvx || got_y != mvy || int'(res_done_sad) != sad || int'(res_done_cost) != cost ||
              int'(res_done_flags) != flags)
            fail($sformatf(
                 "block (%0d, %0d) ref %0d: got mv (%0d, %0d) sad %0d cost %0d flags %0d, expected (%0d, %0d) %0d %0d %0d",
                 bx,
                 by,
                 r,
                 got_x,
                 got_y,
                 res_done_sad,
                 res_done_cost,
                 res_done_flags,
                 mvx,
                 mvy,
                 sad,
                 cost,
                 flags
                 ));
          begin
            bit pavail[4];
            int px[4], py[4], pmvx, pmvy;
            model_predictors(r, bx, by, pavail, px, py);
            pmvx = median3(px[0], px[1], px[2]);
            pmvy = median3(py[0], py[1], py[2]);
            if (int'($signed(res_done_pmv_x)) != pmvx || int'($signed(res_done_pmv_y)) != pmvy)
              fail($sformatf(
                   "block (%0d, %0d) ref %0d: pmv (%0d, %0d), expected (%0d, %0d)",
                   bx,
                   by,
                   r,
                   $signed(
                       res_done_pmv_x
                   ),
                   $signed(
                       res_done_pmv_y
                   ),
                   pmvx,
                   pmvy
                   ));
          end
          if (expect_sad >= 0 && sad != expect_sad)
            fail($sformatf("block (%0d, %0d): model SAD %0d, expected %0d", bx, by, sad, expect_sad
                 ));
          stat_cap += flags & 1;
          stat_edge += (flags >> 1) & 1;
          stat_early += (flags >> 2) & 1;
          if (mvx != 0 || mvy != 0) stat_nonzero++;
        end
      end
    end
  endtask

  task automatic release_step();
    if (cb_release_valid) begin
      int k = released;
      bit row_last = (k % cols) == cols - 1;
      int word = (64 * (k % cols + 1) + 64 - RX) >> 4;
      if (k >= accepted) fail("release with no CTU in search");
      if (int'(cb_release_slot) != k % 4)
        fail($sformatf("CTU %0d released slot %0d", k, cb_release_slot));
      for (int i = 0; i < ctu_nrec(k); i++)
      if (!got[k*SLOTS+i]) fail($sformatf("CTU %0d released without record %0d", k, i));
      if (NO_REF != 0 && k < nctu) begin
        // With no search the slot goes back a few cycles after the later of
        // the allocation and the fill
        int since = cycle - ((alloc_cycle[k] > fill_cycle[k]) ? alloc_cycle[k] : fill_cycle[k]);
        if (alloc_cycle[k] < 0 || fill_cycle[k] < 0)
          fail($sformatf("CTU %0d released before its allocation or fill", k));
        else if (since > 4) fail($sformatf("CTU %0d released %0d cycles after it was ready", k, since));
        if (since > release_wait_max) release_wait_max = since;
        if (row_release != row_last || gd_release[0] || gd_release[1])
          fail($sformatf("CTU %0d: expected no guard release and a row release only at a row end", k));
      end else if (row_last) begin
        if (!row_release || gd_release[0] || gd_release[1])
          fail($sformatf("CTU %0d ends its row: expected a row release alone", k));
      end else begin
        if (row_release || !gd_release[0] || gd_release[1] != (TWO_REF != 0))
          fail($sformatf("CTU %0d: expected guard releases and no row release", k));
        if (int'(gd_word[0]) != word || (TWO_REF != 0 && int'(gd_word[1]) != word))
          fail($sformatf("CTU %0d released word %0d, expected %0d", k, gd_word[0], word));
      end
      if (row_release) rows_released++;
      half_free_at[k%2] = cycle + 1 + below(free_delay);
      released++;
    end else if (row_release || gd_release[0] || gd_release[1]) begin
      fail("guard or row release without a CTU release");
    end
    if (done !== (released == nctu))
      fail($sformatf("done is %0b with %0d of %0d CTUs released", done, released, nctu));
    if (NO_REF != 0 && (cb_rd_valid || rd_valid[0] || rd_valid[1] || pq_valid || pctu_valid || prt_valid ||
                        res_done_valid))
      fail("activity of a search in a job with no reference");
  endtask

  // ---------------------------------------------------------------------------
  // Job runner
  // ---------------------------------------------------------------------------
  localparam int END_DONE = 0;
  localparam int END_STOP = 1;
  localparam int END_RESET = 2;

  task automatic run_job(input string name, input int pic_kind, input int table_kind,
                         input int pan_x, input int pan_y, input int end_mode, input int end_after);
    int limit;
    int quiet;
    cols = (W + 63) / 64;
    rows = (H + 63) / 64;
    nctu = cols * rows;
    // A stop or reset point past the job's searches is folded into the job
    if (end_mode != END_DONE && NO_REF == 0 && end_after >= ctu_nrec_total())
      end_after = 1 + end_after % (ctu_nrec_total() - 1);
    make_pictures(pic_kind, pan_x, pan_y);
    make_table(table_kind);

    running           = 0;
    walk_k            = 0;
    accepted          = 0;
    allocated         = 0;
    released          = 0;
    rows_released     = 0;
    started           = 0;
    finished          = 0;
    fill_k            = 0;
    fill_wait         = 0;
    stat_cap          = 0;
    stat_edge         = 0;
    stat_early        = 0;
    stat_nonzero      = 0;
    sad_cycles        = 0;
    job_cycles        = 0;
    slot_ctu          = '{-1, -1, -1, -1};
    half_busy         = '{0, 0};
    half_free_at      = '{-1, -1};
    got               = new[nctu * SLOTS];
    alloc_cycle       = new[nctu];
    fill_cycle        = new[nctu];
    foreach (alloc_cycle[k]) alloc_cycle[k] = -1;
    foreach (fill_cycle[k]) fill_cycle[k] = -1;
    cb_reads          = 0;
    tile_reads        = 0;
    pred_taken        = 0;
    retired           = 0;
    pred_half_busy    = '{0, 0};
    pred_half_free_at = '{-1, -1};
    query_order_max   = 0;
    model_clear();
    for (int r = 0; r < 2; r++) begin
      queried[r]      = new[bcols * brows];
      report_cycle[r] = new[bcols * brows];
      for (int i = 0; i < bcols * brows; i++) report_cycle[r][i] = -1;
    end
    win_reads = '{0, 0};

    prm_width   <= 13'(W);
    prm_height  <= 12'(H);
    prm_block   <= 2'(BLOCK);
    prm_two_ref <= TWO_REF != 0;
    prm_no_ref  <= NO_REF != 0;
    prm_spatial <= SPATIAL != 0;
    prm_coloc   <= COLOC != 0;
    prm_range_x <= 7'(RX);
    prm_range_y <= 6'(RY);
    prm_cap     <= 6'(CAP);
    prm_early   <= 23'(EARLY);
    for (int n = 0; n < 64; n++) prm_cost_table[16*n+:16] <= 16'(T[n]);

    @(posedge clk);
    job_clear <= 1'b1;
    job_stop  <= 1'b0;
    @(posedge clk);
    job_clear <= 1'b0;
    running = 1;

    limit   = 4000 + nctu * (64 / N) * (64 / N) * (TWO_REF + 1) * (300 + 40 * CAP) * ((N + 15) / 16) *
        ((N + 15) / 16);
    quiet = 0;
    forever begin
      @(posedge clk);
      if (end_mode == END_STOP && !job_stop && (NO_REF != 0 ? released : finished) >= end_after)
        job_stop <= 1'b1;
      if (end_mode == END_RESET && finished >= end_after) begin
        rst_n <= 1'b0;
        @(posedge clk);
        running = 0;
        repeat (2 + below(4)) @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
        $display("[%0d] %s: reset after %0d of %0d records", cycle, name, finished,
                 ctu_nrec_total());
        return;
      end
      if (end_mode == END_STOP && job_stop) begin
        quiet = idle ? quiet + 1 : 0;
        if (quiet >= 64) break;
      end
      if (end_mode == END_DONE && released == nctu && done && idle) break;
      if (job_cycles > limit) begin
        fail($sformatf(
             "%s: watchdog after %0d cycles, %0d of %0d CTUs released, %0d searches started, %0d finished",
             name,
             job_cycles,
             released,
             nctu,
             started,
             finished
             ));
        break;
      end
    end

    // Nothing may move once the job has ended
    repeat (20) begin
      @(posedge clk);
      if (!idle || rd_valid[0] || rd_valid[1] || cb_rd_valid || res_done_valid || res_ctu_valid ||
          pq_valid || pctu_valid || prt_valid)
        fail($sformatf("%s: activity after the end", name));
    end
    if (started != finished)
      fail($sformatf("%s: %0d searches started, %0d finished", name, started, finished));
    if (!streaming() && cb_reads != started)
      fail($sformatf("%s: %0d current tile reads for %0d searches", name, cb_reads, started));
    if (streaming() && started > 0 && tile_reads < started)
      fail($sformatf("%s: %0d tile reads for %0d searches", name, tile_reads, started));
    if (retired != pred_taken)
      fail($sformatf(
           "%s: %0d CTUs entered the predictor unit, %0d retired", name, pred_taken, retired));
    if (end_mode == END_DONE) begin
      if (retired != (NO_REF != 0 ? 0 : nctu))
        fail($sformatf("%s: %0d of %0d CTUs retired", name, retired, nctu));
      if (rows_released != rows)
        fail($sformatf("%s: %0d row releases for %0d rows", name, rows_released, rows));
      if (finished != ctu_nrec_total())
        fail($sformatf("%s: %0d records, expected %0d", name, finished, ctu_nrec_total()));
    end
    running = 0;
    $display(
        "[%0d] %s: %0dx%0d block %0d RX %0d RY %0d CAP %0d EARLY %0d refs %0d: %0d records, cap %0d edge %0d early %0d moved %0d, %0d cycles, SAD busy %0d%%",
        cycle, name, W, H, N, RX, RY, CAP, EARLY, TWO_REF + 1, finished, stat_cap, stat_edge,
        stat_early, stat_nonzero, job_cycles,
        (100 * sad_cycles) / (job_cycles > 0 ? job_cycles : 1));
  endtask

  function automatic int ctu_nrec_total();
    int sum = 0;
    for (int k = 0; k < nctu; k++) sum += ctu_nrec(k);
    return sum;
  endfunction

  task automatic set_job(int w, int h, int rx, int ry, int cap, int early, int two_ref);
    W     = w;
    H     = h;
    RX    = rx;
    RY    = ry;
    CAP   = cap;
    EARLY = early;
    // Thresholds are written for 16x16 blocks and follow the block area
    if (early > 1) EARLY = clampi(int'((longint'(early) * N * N) / 256), 2, 8388607);
    TWO_REF = two_ref;
    NO_REF  = 0;
    SPATIAL = 0;
    COLOC = 0;
    expect_sad = -1;
  endtask

  task automatic set_block(int code);
    BLOCK = code;
    N     = 8 << code;
  endtask

  task automatic set_pred(int spatial, int coloc);
    SPATIAL = spatial;
    COLOC   = coloc;
  endtask

  task automatic set_pressure(int win, int cb, int res, int ctu, int claim, int land, int fill,
                              int free_d);
    win_ready_pct = win;
    cb_ready_pct  = cb;
    res_ready_pct = res;
    ctu_valid_pct = ctu;
    claim_pct     = claim;
    land_delay    = land;
    fill_delay    = fill;
    free_delay    = free_d;
  endtask

  function automatic void expect_some(string what, int count);
    if (count == 0) fail($sformatf("no search ended with %s", what));
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  int pick_w [8] = '{64, 200, 136, 256, 128, 72, 320, 88};
  int pick_h [8] = '{64, 72, 128, 64, 136, 200, 64, 128};
  int pick_rx[5] = '{8, 16, 24, 40, 64};
  int pick_ry[4] = '{8, 12, 20, 32};

  initial begin
    string scenario;
    int    seed;
    int    jobs;
    int    block;

    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 6;
    if (!$value$plusargs("block=%d", block)) block = 1;
    rng_seed(seed);
    set_block(block);

    rst_n          = 1'b0;
    running        = 0;
    cycle          = 0;
    job_clear      = 1'b0;
    job_stop       = 1'b0;
    prm_width      = 13'd64;
    prm_height     = 12'd64;
    prm_block      = 2'(BLOCK);
    prm_two_ref    = 1'b0;
    prm_no_ref     = 1'b0;
    prm_spatial    = 1'b0;
    prm_coloc      = 1'b0;
    prm_range_x    = 7'd8;
    prm_range_y    = 6'd8;
    prm_cap        = 6'd1;
    prm_early      = 23'd0;
    prm_cost_table = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (scenario)
      "random": begin
        for (int j = 0; j < jobs; j++) begin
          automatic int s = below(8);
          set_job(pick_w[s], pick_h[s], pick_rx[below(5)], pick_ry[below(4)], between(1, 32), 0, 0);
          set_pressure(between(40, 100), between(40, 100), between(40, 100), between(30, 100),
                       between(30, 100), between(1, 20), between(1, 40), between(1, 20));
          run_job($sformatf("random %0d", j), chance(80) ? PIC_SMOOTH : PIC_NOISE, below(5), 0, 0,
                  END_DONE, 0);
        end
      end
      "flat": begin
        set_job(136, 72, 16, 8, 32, 0, 0);
        run_job("flat, zero table", PIC_FLAT, TABLE_ZERO, 0, 0, END_DONE, 0);
        if (stat_nonzero != 0 || stat_cap != 0 || stat_edge != 0)
          fail("flat picture with a zero table moved away from zero");
        run_job("flat, linear table", PIC_FLAT, TABLE_LINEAR, 0, 0, END_DONE, 0);
        run_job("flat, random table", PIC_FLAT, TABLE_RANDOM, 0, 0, END_DONE, 0);
      end
      "cap": begin
        set_job(128, 128, 64, 32, 1, 0, 0);
        run_job("cap 1", PIC_SMOOTH, TABLE_ZERO, 0, 0, END_DONE, 0);
        expect_some("the cap flag", stat_cap);
        set_job(128, 128, 64, 32, 32, 0, 0);
        run_job("cap 32", PIC_SMOOTH, TABLE_ZERO, 0, 0, END_DONE, 0);
        set_job(200, 72, 24, 16, 2, 0, 0);
        run_job("cap 2", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        expect_some("the cap flag", stat_cap);
      end
      "range": begin
        set_job(136, 128, 8, 8, 32, 0, 0);
        run_job("range 8/8", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        expect_some("the edge flag", stat_edge);
        set_job(136, 128, 64, 32, 32, 0, 0);
        run_job("range 64/32", PIC_SMOOTH, TABLE_ZERO, 0, 0, END_DONE, 0);
      end
      "edge": begin
        left_reads = 0;
        set_job(136, 72, 8, 8, 32, 0, 0);
        run_job("pan right by RX", PIC_PAN, TABLE_ZERO, 13, 3, END_DONE, 0);
        expect_some("the edge flag", stat_edge);
        set_job(256, 128, 24, 16, 32, 0, 0);
        run_job("pan left by RX", PIC_PAN, TABLE_ZERO, -29, -19, END_DONE, 0);
        expect_some("the edge flag", stat_edge);
        set_job(256, 128, 24, 16, 32, 0, 0);
        run_job("pan right by RX, wide", PIC_PAN, TABLE_SMALL, 29, 19, END_DONE, 0);
        expect_some("the edge flag", stat_edge);
        set_job(136, 72, 8, 8, 32, 0, 0);
        run_job("falling table, narrow", PIC_LOW, TABLE_FALLING, 0, 0, END_DONE, 0);
        expect_some("the edge flag", stat_edge);
        set_job(136, 72, 64, 32, 63, 0, 0);
        run_job("steep table to the corners", PIC_LOW, TABLE_STEEP, 0, 0, END_DONE, 0);
        expect_some("the edge flag", stat_edge);
        expect_some("a neighborhood read left of extended column 0", left_reads);

        // A window below the submit range puts most points near its edge
        set_job(136, 72, 3, 2, 32, 0, 0);
        run_job("tiny window", PIC_NOISE, TABLE_ZERO, 0, 0, END_DONE, 0);
        expect_some("the edge flag", stat_edge);
      end
      "partial": begin
        set_job(200, 72, 16, 16, 16, 0, 0);
        run_job("partial 200x72", PIC_SMOOTH, TABLE_LINEAR, 0, 0, END_DONE, 0);
        set_job(72, 200, 24, 12, 16, 0, 0);
        run_job("partial 72x200", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        set_job(88, 65, 8, 8, 8, 0, 0);
        run_job("partial 88x65", PIC_SMOOTH, TABLE_ZERO, 0, 0, END_DONE, 0);
      end
      "early": begin
        set_job(136, 128, 32, 16, 32, 2500, 0);
        run_job("early 2500", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        expect_some("the early flag", stat_early);
        set_job(136, 72, 16, 16, 32, 1, 0);
        run_job("early 1", PIC_SMOOTH, TABLE_ZERO, 0, 0, END_DONE, 0);
        set_job(136, 72, 16, 16, 32, 8000000, 0);
        run_job("early at every search", PIC_NOISE, TABLE_RANDOM, 0, 0, END_DONE, 0);
        expect_some("the early flag", stat_early);
        set_job(200, 72, 24, 16, 32, between(3000, 9000), 0);
        run_job("early random", PIC_SMOOTH, TABLE_LINEAR, 0, 0, END_DONE, 0);
        cover_early_at_cap = 0;
        // Large blocks give few searches, so they take a larger picture
        if (N >= 32) set_job(640, 256, 24, 16, 3, 9000, 1);
        else set_job(200, 136, 24, 16, 3, 5000, 0);
        run_job("early with cap 3", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        expect_some("the early flag on the round that reached the cap", cover_early_at_cap);
      end
      "stop": begin
        for (int j = 0; j < jobs; j++) begin
          set_job(256, 128, 32, 16, 16, 0, 0);
          run_job($sformatf("stop %0d", j), PIC_SMOOTH, TABLE_SMALL, 0, 0, END_STOP, between(1, 60
                  ));
        end
        set_job(200, 72, 16, 16, 16, 0, 0);
        run_job("after stop", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
      end
      "reset": begin
        for (int j = 0; j < jobs; j++) begin
          set_job(256, 128, 32, 16, 16, 0, j % 2);
          run_job($sformatf("reset %0d", j), PIC_SMOOTH, TABLE_SMALL, 0, 0, END_RESET, between(1, 60
                  ));
          set_job(136, 72, 16, 16, 16, 0, 0);
          run_job($sformatf("after reset %0d", j), PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        end
      end
      "tworef": begin
        set_job(200, 72, 24, 16, 16, 0, 1);
        run_job("two references", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        set_job(136, 128, 64, 32, 32, 0, 1);
        run_job("two references, wide", PIC_SMOOTH, TABLE_LINEAR, 0, 0, END_DONE, 0);
      end
      "wide": begin
        set_pressure(90, 90, 90, 90, 90, 4, 8, 4);
        set_job(4096, 64, 64, 32, 32, 0, 0);
        run_job("width 4096", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
      end
      "spatial": begin
        cover_reorder = 0;
        set_job(200, 136, 16, 16, 16, 0, 0);
        set_pred(1, 0);
        run_job("spatial, one reference", PIC_SMOOTH, TABLE_LINEAR, 0, 0, END_DONE, 0);
        set_job(136, 128, 24, 12, 16, 0, 1);
        set_pred(1, 0);
        run_job("spatial, two references", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        set_job(72, 200, 8, 8, 8, 0, 1);
        set_pred(1, 0);
        run_job("spatial, one CTU column", PIC_SMOOTH, TABLE_LINEAR, 0, 0, END_DONE, 0);
        set_job(256, 72, 24, 16, 32, 0, 0);
        set_pred(1, 0);
        run_job("spatial, pan", PIC_PAN, TABLE_LINEAR, 13, -7, END_DONE, 0);
        expect_some("a query out of record order", cover_reorder);
      end
      "coloc": begin
        cover_coloc_outside = 0;
        cover_coloc_repeat  = 0;
        set_job(200, 72, 8, 8, 16, 0, 0);
        set_pred(0, 1);
        run_job("co-located, narrow window", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        set_job(136, 128, 64, 32, 16, 0, 1);
        set_pred(0, 1);
        run_job("co-located, wide window", PIC_SMOOTH, TABLE_LINEAR, 0, 0, END_DONE, 0);
        expect_some("a co-located vector outside the window", cover_coloc_outside);
        expect_some("the edge flag", stat_edge);
      end
      "pred": begin
        cover_reorder       = 0;
        cover_coloc_repeat  = 0;
        cover_coloc_outside = 0;
        for (int j = 0; j < jobs; j++) begin
          automatic int s = below(8);
          set_job(pick_w[s], pick_h[s], pick_rx[below(5)], pick_ry[below(4)], between(1, 32), 0,
                  below(2));
          set_pred(1, 1);
          set_pressure(between(40, 100), between(40, 100), between(40, 100), between(30, 100),
                       between(30, 100), between(1, 20), between(1, 40), between(1, 20));
          pctu_ready_pct = between(20, 100);
          pq_ready_pct   = between(20, 100);
          prt_ready_pct  = between(20, 100);
          run_job($sformatf("predictors %0d", j), chance(80) ? PIC_SMOOTH : PIC_NOISE, below(5), 0,
                  0, END_DONE, 0);
        end
        expect_some("a query out of record order", cover_reorder);
        expect_some("a co-located vector equal to a spatial one", cover_coloc_repeat);
      end
      "noref": begin
        // Pictures of several CTUs with no reference, ended by done and by a stop
        release_wait_max = 0;
        for (int j = 0; j < jobs; j++) begin
          automatic int s = below(8);
          automatic bit stop = j == jobs - 1;
          set_job(stop ? 320 : pick_w[s] + 64 * below(3), stop ? 136 : pick_h[s] + 64 * below(2),
                  pick_rx[below(5)], pick_ry[below(4)], between(1, 32), 0, 0);
          NO_REF = 1;
          set_pressure(between(40, 100), between(40, 100), between(20, 100), between(30, 100),
                       between(30, 100), between(1, 20), between(1, 40), between(1, 20));
          run_job($sformatf("no reference %0d", j), PIC_NOISE, below(5), 0, 0, stop ? END_STOP : END_DONE,
                  stop ? 1 + below(3) : 0);
        end
        $display("longest release after allocation and fill %0d cycles", release_wait_max);
      end
      "pred_early": begin
        set_job(200, 136, 32, 16, 32, 3000, 1);
        set_pred(1, 1);
        run_job("predictors, early 3000", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        expect_some("the early flag", stat_early);
        set_job(136, 72, 16, 16, 32, 8000000, 0);
        set_pred(1, 1);
        run_job("predictors, early at every search", PIC_NOISE, TABLE_RANDOM, 0, 0, END_DONE, 0);
        expect_some("the early flag", stat_early);
      end
      "pred_stop": begin
        for (int j = 0; j < jobs; j++) begin
          set_job(256, 128, 32, 16, 16, 0, j % 2);
          set_pred(1, 1);
          run_job($sformatf("predictors, stop %0d", j), PIC_SMOOTH, TABLE_SMALL, 0, 0, END_STOP,
                  between(1, 60));
        end
        set_job(200, 72, 16, 16, 16, 0, 1);
        set_pred(1, 1);
        run_job("predictors after stop", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
      end
      "pred_reset": begin
        for (int j = 0; j < jobs; j++) begin
          set_job(256, 128, 32, 16, 16, 0, j % 2);
          set_pred(1, 1);
          run_job($sformatf("predictors, reset %0d", j), PIC_SMOOTH, TABLE_SMALL, 0, 0, END_RESET,
                  between(1, 60));
          set_job(136, 72, 16, 16, 16, 0, 1);
          set_pred(1, 1);
          run_job($sformatf("predictors after reset %0d", j), PIC_SMOOTH, TABLE_SMALL, 0, 0,
                  END_DONE, 0);
        end
      end
      "pred_wide": begin
        set_pressure(90, 90, 90, 90, 90, 4, 8, 4);
        set_job(1928, 72, 64, 32, 16, 0, 1);
        set_pred(1, 1);
        run_job("predictors, width 1928", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
      end
      "util": begin
        set_pressure(100, 100, 100, 100, 100, 1, 1, 1);
        set_job(256, 128, 32, 16, 32, 0, 0);
        run_job("utilization", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        $display("SAD array utilization with four contexts: %0d of %0d cycles (%0d%%)", sad_cycles,
                 job_cycles, (100 * sad_cycles) / job_cycles);
      end
      // One CTU row of the throughput case, with every stand-in always ready
      "rate": begin
        set_pressure(100, 100, 100, 100, 100, 1, 1, 1);
        pctu_ready_pct = 100;
        pq_ready_pct   = 100;
        prt_ready_pct  = 100;
        set_job(3840, 64, 64, 32, 16, 0, 1);
        set_pred(1, 0);
        run_job("rate", PIC_SMOOTH, TABLE_SMALL, 0, 0, END_DONE, 0);
        $display("Block %0d: %0d cycles per CTU, SAD array busy %0d of %0d cycles (%0d%%)", N,
                 job_cycles / nctu, sad_cycles, job_cycles, (100 * sad_cycles) / job_cycles);
      end
      "max": begin
        set_job(128, 64, 16, 8, 4, 0, 1);
        set_pred(1, 1);
        expect_sad = N * N * 1023;
        run_job("1023 against 0, zero table", PIC_MAX, TABLE_ZERO, 0, 0, END_DONE, 0);
        set_job(128, 64, 16, 8, 4, 0, 1);
        set_pred(1, 0);
        expect_sad = N * N * 1023;
        run_job("1023 against 0, steep table", PIC_MAX, TABLE_STEEP, 0, 0, END_DONE, 0);
        if (N == 64 && expect_sad != 4190208) fail("64x64 SAD bound is not 4190208");
      end
      "deep": begin
        set_job(200, 136, 24, 16, 16, 0, 1);
        set_pred(1, 1);
        run_job("10-bit samples", PIC_DEEP, TABLE_LINEAR, 5, -3, END_DONE, 0);
        set_job(136, 71, 16, 12, 16, 3000, 0);
        set_pred(1, 0);
        run_job("10-bit samples, early", PIC_DEEP, TABLE_SMALL, -2, 1, END_DONE, 0);
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    repeat (4) @(posedge clk);
    $display(
        "Coverage: %0d searches stopped early on the cap round, %0d cycles with two or more finished contexts",
        cover_early_at_cap, cover_finish_together);
    $display(
        "Coverage: %0d queries out of record order, %0d co-located outside the window, %0d co-located repeats, %0d query wait cycles",
        cover_reorder, cover_coloc_outside, cover_coloc_repeat, cover_answer_wait);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", error_count);
      $display("TEST FAILED");
      $error("search unit test failed");
    end
    $finish;
  end

  // Global watchdog
  initial begin
    #200000000;
    fail("global watchdog");
    $display("TEST FAILED");
    $error("global watchdog");
    $finish;
  end

endmodule
