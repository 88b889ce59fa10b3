// =============================================================================
// search_contexts.sv : search context hand-over and report proof
// =============================================================================
`include "kme_defs.vh"

module search_contexts (
    input logic clk,
    input logic rst_n,
    input logic job_clear,
    input logic job_stop,

    input logic [   `KME_WIDTH_W-1:0] prm_width,
    input logic [  `KME_HEIGHT_W-1:0] prm_height,
    input logic [                1:0] prm_block,
    input logic                       prm_two_ref,
    input logic                       prm_spatial,
    input logic                       prm_coloc,
    input logic [      `KME_RX_W-1:0] prm_range_x,
    input logic [      `KME_RY_W-1:0] prm_range_y,
    input logic [     `KME_CAP_W-1:0] prm_cap,
    input logic [    `KME_COST_W-1:0] prm_early,
    input logic [`KME_TABLE_BITS-1:0] prm_cost_table,

    input logic                      ctu_valid,
    input logic [`KME_CTU_IDX_W-1:0] ctu_col,
    input logic [`KME_CTU_IDX_W-1:0] ctu_row,
    input logic                      ctu_row_first,
    input logic                      ctu_row_last,
    input logic                      ctu_last,

    input logic [               3:0] cb_slot_full,
    input logic                      cb_rd_ready,
    input logic                      cb_rs_valid,
    input logic [    `KME_TAG_W-1:0] cb_rs_tag,
    input logic [`KME_TILE_BITS-1:0] cb_rs_tile,

    input logic [`KME_CTU_IDX_W-1:0] win0_gd_band,
    input logic [   `KME_WORD_W-1:0] win0_gd_mid,
    input logic                      win0_rd_ready,
    input logic                      win0_rs_valid,
    input logic [    `KME_TAG_W-1:0] win0_rs_tag,
    input logic [`KME_TILE_BITS-1:0] win0_rs_tile,
    input logic [`KME_CTU_IDX_W-1:0] win1_gd_band,
    input logic [   `KME_WORD_W-1:0] win1_gd_mid,
    input logic                      win1_rd_ready,
    input logic                      win1_rs_valid,
    input logic [    `KME_TAG_W-1:0] win1_rs_tag,
    input logic [`KME_TILE_BITS-1:0] win1_rs_tile,

    input logic res_ctu_ready,
    input logic pctu_ready,
    input logic pq_ready,

    input logic                   pa_valid,
    input logic [`KME_PRED_N-1:0] pa_avail,
    input logic [`KME_MV_X_W-1:0] pa_left_x,
    input logic [`KME_MV_Y_W-1:0] pa_left_y,
    input logic [`KME_MV_X_W-1:0] pa_above_x,
    input logic [`KME_MV_Y_W-1:0] pa_above_y,
    input logic [`KME_MV_X_W-1:0] pa_aright_x,
    input logic [`KME_MV_Y_W-1:0] pa_aright_y,
    input logic [  `KME_FV_W-1:0] pa_coloc_x,
    input logic [  `KME_FV_W-1:0] pa_coloc_y,
    input logic [`KME_MV_X_W-1:0] pa_pmv_x,
    input logic [`KME_MV_Y_W-1:0] pa_pmv_y,
    input logic                   prt_ready
);

  localparam int N = `KME_CTX_N;
  localparam int CW = `KME_CTX_W;
  localparam int TW = `KME_TAG_W;
  localparam int SAD_LAT = `KME_SAD_LAT;
  localparam int IW = `KME_REC_IDX_W;

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic                      ctu_ready;
  logic                      cb_release_valid;
  logic [               1:0] cb_release_slot;
  logic                      cb_rd_valid;
  logic [               1:0] cb_rd_slot;
  logic [               1:0] cb_rd_trow;
  logic [               1:0] cb_rd_tcol;
  logic [            TW-1:0] cb_rd_tag;
  logic                      win0_gd_release;
  logic [   `KME_WORD_W-1:0] win0_gd_release_word;
  logic                      win0_rd_valid;
  logic [     `KME_XE_W-1:0] win0_rd_x;
  logic [     `KME_YE_W-1:0] win0_rd_y;
  logic [               1:0] win0_rd_use;
  logic [            TW-1:0] win0_rd_tag;
  logic                      win1_gd_release;
  logic [   `KME_WORD_W-1:0] win1_gd_release_word;
  logic                      win1_rd_valid;
  logic [     `KME_XE_W-1:0] win1_rd_x;
  logic [     `KME_YE_W-1:0] win1_rd_y;
  logic [               1:0] win1_rd_use;
  logic [            TW-1:0] win1_rd_tag;
  logic                      row_release;
  logic                      res_ctu_valid;
  logic [              IW:0] res_ctu_nrec;
  logic                      res_done_valid;
  logic                      res_done_half;
  logic [            IW-1:0] res_done_index;
  logic [              11:0] res_done_block_x;
  logic [              11:0] res_done_block_y;
  logic                      res_done_ref;
  logic [   `KME_MV_X_W-1:0] res_done_mv_x;
  logic [   `KME_MV_Y_W-1:0] res_done_mv_y;
  logic [    `KME_SAD_W-1:0] res_done_sad;
  logic [   `KME_COST_W-1:0] res_done_cost;
  logic [   `KME_FLAG_W-1:0] res_done_flags;
  logic [   `KME_MV_X_W-1:0] res_done_pmv_x;
  logic [   `KME_MV_Y_W-1:0] res_done_pmv_y;
  logic                      pctu_valid;
  logic                      pctu_half;
  logic [`KME_CTU_IDX_W-1:0] pctu_col;
  logic [`KME_CTU_IDX_W-1:0] pctu_row;
  logic [               1:0] pctu_slot;
  logic                      pq_valid;
  logic                      pq_half;
  logic [               1:0] pq_slot;
  logic [              11:0] pq_block_x;
  logic [              11:0] pq_block_y;
  logic                      pq_ref;
  logic                      prt_valid;
  logic                      prt_half;
  logic                      prt_drop;
  logic                      idle;
  logic                      done;

  // Every job of these proofs has a reference
  wire                       prm_no_ref = 1'b0;

  kme_search dut (.*);

  // ===========================================================================
  // Reset and the SAD array cut
  // ===========================================================================
  logic init = 1'b1;
  logic checking = 1'b0;

  always @(posedge clk) begin
    init     <= 1'b0;
    checking <= rst_n;
  end

  assume_reset :
  assume property (@(posedge clk) !init || !rst_n);

  // The array's outputs are free. A result returns exactly SAD_LAT cycles
  // after the last tile of its point, with that tile's tag.
  logic [SAD_LAT-1:0] sad_due;
  logic [SAD_LAT-1:0][TW-1:0] sad_tag;

  always @(posedge clk) begin
    if (!rst_n) sad_due <= '0;
    else sad_due <= {sad_due[SAD_LAT-2:0], dut.sad_in_valid && dut.sad_in_last};
    sad_tag[0] <= dut.sad_in_tag;
    for (int s = 1; s < SAD_LAT; s++) sad_tag[s] <= sad_tag[s-1];
  end

  assume_sad_valid :
  assume property (@(posedge clk) dut.sad_out_valid == sad_due[SAD_LAT-1]);
  assume_sad_tag :
  assume property (@(posedge clk) !sad_due[SAD_LAT-1] || dut.sad_out_tag == sad_tag[SAD_LAT-1]);

  // Job control clears the search only while it is idle
  assume_clear_idle :
  assume property (@(posedge clk) !job_clear || idle);

  // ===========================================================================
  // Shadow of the searches held by the contexts
  // ===========================================================================
  logic [N-1:0] ctx_dispatch;
  logic [N-1:0] ctx_busy;
  logic [N-1:0] fin_valid;
  logic [N-1:0] fin_grant;

  assign ctx_dispatch = dut.ctx_dispatch;
  assign ctx_busy     = dut.ctx_busy;
  assign fin_valid    = dut.fin_valid;
  assign fin_grant    = dut.fin_grant;

  logic [N-1:0] held;
  logic [3:0] open_count;
  logic report_due;
  logic [CW-1:0] report_ctx;
  logic [N-1:0][IW+25:0] search_id;
  logic [N-1:0][2:0] finish_wait;

  wire [IW+25:0] dispatch_id = {
    dut.dsp_half, dut.dsp_index, dut.dsp_ref, dut.dsp_block_x, dut.dsp_block_y
  };
  wire [IW+25:0] report_id = {
    res_done_half, res_done_index, res_done_ref, res_done_block_x, res_done_block_y
  };

  function automatic logic [CW-1:0] encode(input logic [N-1:0] onehot);
    encode = '0;
    for (int c = 0; c < N; c++) if (onehot[c]) encode = encode | CW'(c);
  endfunction

  function automatic logic [2:0] count_ones(input logic [N-1:0] bits);
    count_ones = '0;
    for (int c = 0; c < N; c++) count_ones = count_ones + 3'(bits[c]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      held       <= '0;
      open_count <= '0;
      report_due <= 1'b0;
    end else begin
      held       <= (held | ctx_dispatch) & ~fin_grant;
      open_count <= open_count + 4'(dut.dsp_take) - 4'(res_done_valid);
      report_due <= (fin_grant != '0);
    end
    if (fin_grant != '0) report_ctx <= encode(fin_grant);
    for (int c = 0; c < N; c++) begin
      if (ctx_dispatch[c]) search_id[c] <= dispatch_id;
      if (!rst_n || job_clear || !fin_valid[c] || fin_grant[c]) finish_wait[c] <= '0;
      else finish_wait[c] <= finish_wait[c] + 3'd1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Hand-over to exactly one free context
  take_one :
  assert property (@(posedge clk) !checking ||
                   (dut.dsp_take ? (ctx_dispatch != '0 && (ctx_dispatch & (ctx_dispatch - 1'b1)) == '0)
                                 : ctx_dispatch == '0));
  take_free :
  assert property (@(posedge clk) !checking || (ctx_dispatch & (held | ctx_busy)) == '0);

  // A context is busy exactly from its hand-over to its report grant
  busy_held :
  assert property (@(posedge clk) !checking || ctx_busy == held);
  grant_one :
  assert property (@(posedge clk) !checking || (fin_grant & (fin_grant - 1'b1)) == '0);
  grant_finished :
  assert property (@(posedge clk) !checking || (fin_grant & ~(fin_valid & held)) == '0);

  // Every busy context still holds the search it took
  for (genvar c = 0; c < N; c++) begin : g_held
    wire [IW+25:0] held_id = {
      dut.fin_half[c],
      dut.u_finish.fin_index_of[c],
      dut.fin_ref[c],
      dut.u_finish.fin_block_x_of[c],
      dut.u_finish.fin_block_y_of[c]
    };

    search_held :
    assert property (@(posedge clk) !checking || !held[c] || held_id == search_id[c]);
  end

  // One report per search, to the results unit and to dispatch alike
  report_granted :
  assert property (@(posedge clk) !checking || res_done_valid == report_due);
  report_dispatch :
  assert property (@(posedge clk) !checking || dut.u_dispatch.fin_valid == res_done_valid);
  report_search :
  assert property (@(posedge clk) !checking || !res_done_valid || report_id == search_id[report_ctx]);
  open_searches :
  assert property (@(posedge clk) !checking || open_count == 4'(count_ones(
      ctx_busy
  )) + 4'(res_done_valid));

  // A finished search waits for at most three others
  for (genvar c = 0; c < N; c++) begin : g_ctx
    wire [CW-1:0] finish_distance = CW'(c) - dut.u_finish.fin_first_reg;

    finish_reported :
    assert property (@(posedge clk) !checking || finish_wait[c] <= 3'd3);

    // Every grant ahead of a waiting context moves the round-robin pointer
    // past the granted one, which makes the wait inductive.
    finish_order :
    assert property (@(posedge clk) !checking || !fin_valid[c] ||
                     finish_wait[c] + 3'(finish_distance) <= 3'd3);
  end

endmodule
