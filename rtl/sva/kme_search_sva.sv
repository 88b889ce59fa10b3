// =============================================================================
// kme_search_sva.sv : search controller handshake and latency checks
// =============================================================================
`include "kme_defs.vh"

module kme_search_sva (
    input logic clk,
    input logic rst_n,
    input logic job_clear,
    input logic job_stop,
    input logic idle,
    input logic done,

    input logic                  cb_rd_valid,
    input logic                  cb_rd_ready,
    input logic [           1:0] cb_rd_slot,
    input logic [           1:0] cb_rd_trow,
    input logic [           1:0] cb_rd_tcol,
    input logic [`KME_TAG_W-1:0] cb_rd_tag,
    input logic                  cb_rs_valid,
    input logic [`KME_TAG_W-1:0] cb_rs_tag,

    input logic                      win0_rd_valid,
    input logic                      win0_rd_ready,
    input logic [     `KME_XE_W-1:0] win0_rd_x,
    input logic [     `KME_YE_W-1:0] win0_rd_y,
    input logic [               1:0] win0_rd_use,
    input logic [    `KME_TAG_W-1:0] win0_rd_tag,
    input logic                      win0_rs_valid,
    input logic [    `KME_TAG_W-1:0] win0_rs_tag,
    input logic [`KME_CTU_IDX_W-1:0] win0_gd_band,
    input logic [   `KME_WORD_W-1:0] win0_gd_mid,
    input logic                      win1_rd_valid,
    input logic                      win1_rd_ready,
    input logic [     `KME_XE_W-1:0] win1_rd_x,
    input logic [     `KME_YE_W-1:0] win1_rd_y,
    input logic [               1:0] win1_rd_use,
    input logic [    `KME_TAG_W-1:0] win1_rd_tag,
    input logic                      win1_rs_valid,
    input logic [    `KME_TAG_W-1:0] win1_rs_tag,
    input logic [`KME_CTU_IDX_W-1:0] win1_gd_band,
    input logic [   `KME_WORD_W-1:0] win1_gd_mid,

    input logic                    res_ctu_valid,
    input logic                    res_ctu_ready,
    input logic [`KME_REC_IDX_W:0] res_ctu_nrec,
    input logic                    res_done_valid,

    input logic        pq_valid,
    input logic        pq_ready,
    input logic        pq_half,
    input logic [ 1:0] pq_slot,
    input logic [11:0] pq_block_x,
    input logic [11:0] pq_block_y,
    input logic        pq_ref,
    input logic        pa_valid,
    input logic        prt_valid,
    input logic        prt_ready,
    input logic        prt_drop,

    input logic                      dsp_take,
    input logic                      dsp_half,
    input logic [`KME_REC_IDX_W-1:0] dsp_index,
    input logic                      dsp_ref,
    input logic [              11:0] dsp_block_x,
    input logic [              11:0] dsp_block_y,
    input logic                      res_done_half,
    input logic [`KME_REC_IDX_W-1:0] res_done_index,
    input logic                      res_done_ref,
    input logic [              11:0] res_done_block_x,
    input logic [              11:0] res_done_block_y,
    input logic                      mode_stream_reg,
    input logic [    `KME_CAP_W-1:0] prm_cap,
    input logic                      prm_no_ref,
    input logic                      cb_release_valid,
    input logic [    `KME_CTX_N-1:0] ld_valid,
    input logic [    `KME_CTX_N-1:0] ld_grant,
    input logic [    `KME_CTX_N-1:0] ctx_dispatch,
    input logic [    `KME_CTX_N-1:0] ctx_busy,
    input logic [    `KME_CTX_N-1:0] ctx_ref,
    input logic [    `KME_CTX_N-1:0] pt_grant,
    input logic [    `KME_CTX_N-1:0] pt_win,
    input logic [    `KME_CTX_N-1:0] fin_valid,
    input logic [    `KME_CTX_N-1:0] fin_grant,
    input logic [ `KME_CTX_N*12-1:0] fin_block_y,
    input logic                      sad_in_valid,
    input logic                      sad_in_first,
    input logic                      sad_in_last,
    input logic [    `KME_TAG_W-1:0] sad_in_tag,
    input logic                      sad_out_valid,
    input logic [    `KME_TAG_W-1:0] sad_out_tag
);

  // Properties that span a clock edge skip the first cycle after reset,
  // because a reset as short as one cycle changes state under them. The
  // guard takes two stages, because disable iff reads it after the clock
  // edge has updated it.
  bit rst_n_seen = 1'b0;
  bit past_rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    past_rst_n <= rst_n && rst_n_seen;
  end

  localparam int N = `KME_CTX_N;
  localparam int CB_LAT = `KME_CB_RD_LAT;
  localparam int WIN_LAT = `KME_WIN_RD_LAT;
  localparam int OPERAND_LAT = WIN_LAT + 1;
  localparam int ISSUE_TO_RESULT = OPERAND_LAT + `KME_SAD_LAT;
  localparam int PRED_LAT = `KME_PRED_LAT;
  localparam int CW_SVA = `KME_CTX_W;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_cb_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    cb_rd_valid && !cb_rd_ready |=> cb_rd_valid && $stable(
      {cb_rd_slot, cb_rd_trow, cb_rd_tcol, cb_rd_tag}
  ));

  a_win0_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    win0_rd_valid && !win0_rd_ready |=> win0_rd_valid && $stable(
      {win0_rd_x, win0_rd_y, win0_rd_use, win0_rd_tag}
  ));

  a_win1_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    win1_rd_valid && !win1_rd_ready |=> win1_rd_valid && $stable(
      {win1_rd_x, win1_rd_y, win1_rd_use, win1_rd_tag}
  ));

  a_res_ctu_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    rst_n && res_ctu_valid && !res_ctu_ready |=> res_ctu_valid && $stable(
      res_ctu_nrec
  ));

  a_query_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    pq_valid && !pq_ready |=> pq_valid && $stable(
      {pq_half, pq_slot, pq_block_x, pq_block_y, pq_ref}
  ));

  a_win0_upper_unaligned :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    win0_rd_valid && win0_rd_use[1] |-> win0_rd_x[3:0] != 4'd0);

  a_win1_upper_unaligned :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    win1_rd_valid && win1_rd_use[1] |-> win1_rd_x[3:0] != 4'd0);

  // ---------------------------------------------------------------------------
  // Response timing of the neighbours
  // ---------------------------------------------------------------------------
  a_cb_return :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    cb_rd_valid && cb_rd_ready |-> ##CB_LAT cb_rs_valid && cb_rs_tag == $past(
      cb_rd_tag, CB_LAT
  ));

  a_win0_return :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    win0_rd_valid && win0_rd_ready |-> ##WIN_LAT win0_rs_valid &&
                                       win0_rs_tag == $past(
      win0_rd_tag, WIN_LAT
  ));

  a_win1_return :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    win1_rd_valid && win1_rd_ready |-> ##WIN_LAT win1_rs_valid &&
                                       win1_rs_tag == $past(
      win1_rd_tag, WIN_LAT
  ));

  a_answer_return :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    pq_valid && pq_ready |-> ##PRED_LAT pa_valid);

  a_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    pa_valid |-> $past(
      pq_valid && pq_ready, PRED_LAT
  ));

  // ---------------------------------------------------------------------------
  // Window reads only of resident words of the searched CTU's band
  // ---------------------------------------------------------------------------
  wire [`KME_WORD_W-1:0] w0_lower = win0_rd_x[`KME_XE_W-1:4];
  wire [`KME_WORD_W-1:0] w0_upper = w0_lower + 1'b1;
  wire [`KME_WORD_W-1:0] w1_lower = win1_rd_x[`KME_XE_W-1:4];
  wire [`KME_WORD_W-1:0] w1_upper = w1_lower + 1'b1;
  wire [ `KME_CTX_W-1:0] w0_ctx = win0_rd_tag[`KME_CTX_W-1:0];
  wire [ `KME_CTX_W-1:0] w1_ctx = win1_rd_tag[`KME_CTX_W-1:0];

  a_win0_resident :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    win0_rd_valid |-> (!win0_rd_use[0] || w0_lower < win0_gd_mid) && (!win0_rd_use[1] || w0_upper < win0_gd_mid) &&
                      (win0_gd_band == fin_block_y[w0_ctx*12+6+:6]) && !ctx_ref[w0_ctx]);

  a_win1_resident :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    win1_rd_valid |-> (!win1_rd_use[0] || w1_lower < win1_gd_mid) && (!win1_rd_use[1] || w1_upper < win1_gd_mid) &&
                      (win1_gd_band == fin_block_y[w1_ctx*12+6+:6]) && ctx_ref[w1_ctx]);

  // ---------------------------------------------------------------------------
  // Issue and loop latency
  // ---------------------------------------------------------------------------
  a_issue_one :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) $onehot0(pt_grant));

  // A grant reaches the array only if reset stayed high on its way. The
  // grant of a streamed point comes with its last tile.
  logic [OPERAND_LAT-2:0] rst_n_hist = '0;

  always @(posedge clk) rst_n_hist <= {rst_n_hist[OPERAND_LAT-3:0], rst_n};

  a_operands_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    (sad_in_valid && sad_in_last) == ($past(
      pt_grant != '0 && rst_n, OPERAND_LAT
  ) && (&rst_n_hist)));

  // ---------------------------------------------------------------------------
  // Tiles of one point stay together in the accumulator
  // ---------------------------------------------------------------------------
  logic                  stream_open;
  logic [`KME_TAG_W-1:0] stream_tag;

  always @(posedge clk) begin
    if (!rst_n) stream_open <= 1'b0;
    else if (sad_in_valid) stream_open <= !sad_in_last;
    if (sad_in_valid && sad_in_first) stream_tag <= sad_in_tag;
  end

  a_stream_first :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    sad_in_valid |-> sad_in_first == !stream_open);

  a_stream_same_point :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    sad_in_valid && stream_open |-> sad_in_tag == stream_tag);

  for (genvar c = 0; c < N; c++) begin : g_loop
    a_result_returns :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      pt_grant[c] |-> ##ISSUE_TO_RESULT sad_out_valid && sad_out_tag[`KME_CTX_W-1:0] == c);

    a_window_operand :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      pt_grant[c] && pt_win[c] |-> ##WIN_LAT (ctx_ref[c] ? win1_rs_valid : win0_rs_valid));

    a_finish_held :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      fin_valid[c] && !fin_grant[c] |=> fin_valid[c]);

    a_dispatch_free :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) ctx_dispatch[c] |-> !ctx_busy[c]);

    a_free_after_report :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      ctx_busy[c] ##1 !ctx_busy[c] |-> $past(
        fin_grant[c]
    ));
  end

  // The issue-to-update loop is ISSUE_TO_RESULT cycles plus the update register
  initial assert (ISSUE_TO_RESULT + 1 <= 12);

  // ---------------------------------------------------------------------------
  // One report per dispatched search
  // ---------------------------------------------------------------------------
  int open_searches;

  always @(posedge clk) begin
    if (!rst_n || job_clear) open_searches <= 0;
    else open_searches <= open_searches + (dsp_take ? 1 : 0) - (res_done_valid ? 1 : 0);
  end

  a_report_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    res_done_valid |-> open_searches + (dsp_take ? 1 : 0) > 0);

  a_report_all :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) idle |-> open_searches == 0);

  a_report_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    (fin_grant != '0) |=> res_done_valid);

  // ---------------------------------------------------------------------------
  // Contexts neither lost nor shared
  // ---------------------------------------------------------------------------
  localparam int ID_W = `KME_REC_IDX_W + 26;

  logic [N-1:0] held;
  logic [N-1:0][ID_W-1:0] search_id;
  logic report_due;
  logic [CW_SVA-1:0] report_ctx;

  wire [ID_W-1:0] dispatch_id = {dsp_half, dsp_index, dsp_ref, dsp_block_x, dsp_block_y};
  wire [ID_W-1:0] report_id = {
    res_done_half, res_done_index, res_done_ref, res_done_block_x, res_done_block_y
  };

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      held       <= '0;
      report_due <= 1'b0;
    end else begin
      held       <= (held | ctx_dispatch) & ~fin_grant;
      report_due <= (fin_grant != '0);
    end
    for (int c = 0; c < N; c++) begin
      if (ctx_dispatch[c]) search_id[c] <= dispatch_id;
      if (fin_grant[c]) report_ctx <= CW_SVA'(c);
    end
  end

  a_dispatch_one_context :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) $onehot0(
      ctx_dispatch
  ) && ((ctx_dispatch != '0) == dsp_take));

  a_busy_until_report :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear) ctx_busy == held);

  a_report_one_context :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) $onehot0(
      fin_grant
  ) && (fin_grant & ~fin_valid) == '0);

  a_report_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    res_done_valid == report_due);

  a_report_own_search :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    res_done_valid |-> report_id == search_id[report_ctx]);

  a_open_per_context :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
    open_searches == $countones(
      ctx_busy
  ) + int'(res_done_valid));

  for (genvar c = 0; c < N; c++) begin : g_report
    a_finish_reported :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      fin_valid[c] |-> ##[0:N-1] fin_grant[c]);
  end

  // ---------------------------------------------------------------------------
  // Search completion bound
  // ---------------------------------------------------------------------------
  // A search's age counts the cycles in which both window ports, the current
  // CTU buffer and the query port are ready, from dispatch to report. Every
  // search of every block size is checked.
  localparam int LOAD_WAIT = 7;
  localparam int POINT_WAIT = 7;
  localparam int REUSE_WAIT = 3;
  localparam int STREAM_WAIT = 64;
  localparam int CUR_CYCLES = 8;
  localparam int FIRST_CYCLES = 3;
  localparam int DRAIN_REST = ISSUE_TO_RESULT + 1;
  localparam int FINISH_CYCLES = 4;
  localparam int PRED_ROUND = FIRST_CYCLES + 4 * (POINT_WAIT + 1) + POINT_WAIT + DRAIN_REST + 1;
  localparam int DIAMOND_ROUND = 4 * (LOAD_WAIT + 1) + FIRST_CYCLES + 7 * (REUSE_WAIT + 1) +
      REUSE_WAIT + DRAIN_REST + 1;
  localparam int STREAM_PRED_ROUND = FIRST_CYCLES + 4 * (STREAM_WAIT + 1) + STREAM_WAIT + DRAIN_REST + 1;
  localparam int STREAM_DIAMOND_ROUND = FIRST_CYCLES + 7 * (STREAM_WAIT + 1) + STREAM_WAIT + DRAIN_REST + 1;

  wire all_ready = win0_rd_ready && win1_rd_ready && cb_rd_ready && pq_ready;
  wire [31:0] bound = mode_stream_reg ?
      CUR_CYCLES + STREAM_PRED_ROUND + FINISH_CYCLES + int'(prm_cap) * STREAM_DIAMOND_ROUND :
      CUR_CYCLES + PRED_ROUND + FINISH_CYCLES + int'(prm_cap) * DIAMOND_ROUND;

  initial
    assert (PRED_ROUND == 54 && DIAMOND_ROUND == 78 && STREAM_PRED_ROUND == 339 &&
            STREAM_DIAMOND_ROUND == 534);

  // The cap that the bound reads holds while any search runs
  a_cap_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) ctx_busy != '0 |-> $stable(
      prm_cap
  ));

  for (genvar c = 0; c < N; c++) begin : g_bound
    int search_age;

    always @(posedge clk) begin
      if (!rst_n || ctx_dispatch[c]) search_age <= 0;
      else if (all_ready) search_age <= search_age + 1;
    end

    a_search_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear)
      fin_grant[c] |-> search_age + int'(all_ready) <= bound);
  end

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  a_no_dispatch_on_stop :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_stop |-> !dsp_take);

  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) job_clear |-> idle);

  a_done_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n || job_clear) done && !$past(
      done
  ) |-> $past(
      prt_valid && prt_ready && !prt_drop, 1
  ) || (prm_no_ref && cb_release_valid));

  a_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) rst_n && done && !job_clear |=> done);

endmodule

bind kme_search kme_search_sva u_sva (.*);
