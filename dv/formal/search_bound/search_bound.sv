// =============================================================================
// search_bound.sv : search completion bound proof
// =============================================================================
`include "kme_defs.vh"

module search_bound (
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

  kme_search dut (.*);

  // ===========================================================================
  // Environment
  // ===========================================================================
  localparam int WIN_LAT = `KME_WIN_RD_LAT;
  localparam int CB_LAT = `KME_CB_RD_LAT;
  localparam int PRED_LAT = `KME_PRED_LAT;

  logic init = 1'b1;
  logic checking = 1'b0;

  always @(posedge clk) begin
    init     <= 1'b0;
    checking <= rst_n;
  end

  assume_reset :
  assume property (@(posedge clk) !init || !rst_n);
  assume_clear_idle :
  assume property (@(posedge clk) !job_clear || idle);

  // Blocks of 8x8 and 16x16 only, and a cap that holds for the whole job
  logic [`KME_CAP_W-1:0] cap_held;

  always @(posedge clk) cap_held <= prm_cap;

  assume_block :
  assume property (@(posedge clk) !prm_block[1]);
  assume_cap :
  assume property (@(posedge clk) job_clear || prm_cap == cap_held);

  // Every read port is ready, and each response returns after its fixed
  // latency with the tag of its read.
  assume_win0_ready :
  assume property (@(posedge clk) win0_rd_ready);
  assume_win1_ready :
  assume property (@(posedge clk) win1_rd_ready);
  assume_cb_ready :
  assume property (@(posedge clk) cb_rd_ready);
  assume_query_ready :
  assume property (@(posedge clk) pq_ready);

  logic [ WIN_LAT-1:0]         win0_due;
  logic [ WIN_LAT-1:0]         win1_due;
  logic [  CB_LAT-1:0]         cb_due;
  logic [PRED_LAT-1:0]         answer_due;
  logic [ WIN_LAT-1:0][TW-1:0] win0_tag;
  logic [ WIN_LAT-1:0][TW-1:0] win1_tag;
  logic [  CB_LAT-1:0][TW-1:0] cb_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      win0_due   <= '0;
      win1_due   <= '0;
      cb_due     <= '0;
      answer_due <= '0;
    end else begin
      win0_due   <= {win0_due[WIN_LAT-2:0], win0_rd_valid && win0_rd_ready};
      win1_due   <= {win1_due[WIN_LAT-2:0], win1_rd_valid && win1_rd_ready};
      cb_due     <= {cb_due[CB_LAT-2:0], cb_rd_valid && cb_rd_ready};
      answer_due <= {answer_due[PRED_LAT-2:0], pq_valid && pq_ready};
    end
    win0_tag <= {win0_tag[WIN_LAT-2:0], win0_rd_tag};
    win1_tag <= {win1_tag[WIN_LAT-2:0], win1_rd_tag};
    cb_tag   <= {cb_tag[CB_LAT-2:0], cb_rd_tag};
  end

  assume_win0_valid :
  assume property (@(posedge clk) win0_rs_valid == win0_due[WIN_LAT-1]);
  assume_win0_tag :
  assume property (@(posedge clk) !win0_due[WIN_LAT-1] || win0_rs_tag == win0_tag[WIN_LAT-1]);
  assume_win1_valid :
  assume property (@(posedge clk) win1_rs_valid == win1_due[WIN_LAT-1]);
  assume_win1_tag :
  assume property (@(posedge clk) !win1_due[WIN_LAT-1] || win1_rs_tag == win1_tag[WIN_LAT-1]);
  assume_cb_valid :
  assume property (@(posedge clk) cb_rs_valid == cb_due[CB_LAT-1]);
  assume_cb_tag :
  assume property (@(posedge clk) !cb_due[CB_LAT-1] || cb_rs_tag == cb_tag[CB_LAT-1]);
  assume_answer :
  assume property (@(posedge clk) pa_valid == answer_due[PRED_LAT-1]);

  // The SAD array's outputs are free. A result returns exactly SAD_LAT
  // cycles after the last tile of its point, with that tile's tag.
  logic [SAD_LAT-1:0]         sad_due;
  logic [SAD_LAT-1:0][TW-1:0] sad_tag;

  always @(posedge clk) begin
    if (!rst_n) sad_due <= '0;
    else sad_due <= {sad_due[SAD_LAT-2:0], dut.sad_in_valid && dut.sad_in_last};
    sad_tag <= {sad_tag[SAD_LAT-2:0], dut.sad_in_tag};
  end

  assume_sad_valid :
  assume property (@(posedge clk) dut.sad_out_valid == sad_due[SAD_LAT-1]);
  assume_sad_tag :
  assume property (@(posedge clk) !sad_due[SAD_LAT-1] || dut.sad_out_tag == sad_tag[SAD_LAT-1]);

  // ===========================================================================
  // Bound
  // ===========================================================================
  // A neighborhood read can lose its window port to the predictor points of
  // other contexts, which the rest of the proof does not bound. Each read is
  // therefore assumed granted within LOAD_WAIT cycles of its request.
  localparam int LOAD_WAIT = 12;
  localparam int CUR_CYCLES = 8;
  localparam int FIRST_CYCLES = 3;
  localparam int STEP_CYCLES = 4;
  localparam int DRAIN_CYCLES = 14;
  localparam int FINISH_CYCLES = 4;
  localparam int LOAD_CYCLES = 4 * (LOAD_WAIT + 1);
  localparam int PRED_ROUND = FIRST_CYCLES + 4 * STEP_CYCLES + DRAIN_CYCLES + 1;
  localparam int DIAMOND_ROUND = LOAD_CYCLES + FIRST_CYCLES + 7 * STEP_CYCLES + DRAIN_CYCLES + 1;

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_CUR = 3'd1;
  localparam logic [2:0] ST_ROUND = 3'd2;
  localparam logic [2:0] ST_DECIDE = 3'd3;
  localparam logic [2:0] ST_FINISH = 3'd4;
  localparam logic [1:0] KIND_PRED = 2'd0;

  localparam logic [2:0] PH_IDLE = 3'd0;
  localparam logic [2:0] PH_CUR = 3'd1;
  localparam logic [2:0] PH_LOAD = 3'd2;
  localparam logic [2:0] PH_FIRST = 3'd3;
  localparam logic [2:0] PH_STEP = 3'd4;
  localparam logic [2:0] PH_DRAIN = 3'd5;
  localparam logic [2:0] PH_DECIDE = 3'd6;
  localparam logic [2:0] PH_FINISH = 3'd7;

  wire [15:0] bound = 16'(CUR_CYCLES + PRED_ROUND + FINISH_CYCLES) +
      16'(prm_cap) * 16'(DIAMOND_ROUND);

  assert_stream_off :
  assert property (@(posedge clk) !checking || (!dut.mode_stream_reg && !dut.block_reg[1]));

  function automatic logic [CW-1:0] ring_distance(input logic [CW-1:0] from,
                                                  input logic [CW-1:0] to);
    ring_distance = to - from;
  endfunction

  for (genvar c = 0; c < N; c++) begin : g_ctx
    wire [2:0] st = dut.g_ctx[c].u_ctx.st_reg;
    wire [1:0] kind = dut.g_ctx[c].u_ctx.kind_reg;
    wire [2:0] k = dut.g_ctx[c].u_ctx.k_reg;
    wire [2:0] k_last = dut.g_ctx[c].u_ctx.k_last;
    wire scan_done = dut.g_ctx[c].u_ctx.scan_done_reg;
    wire [3:0] ld_mask = dut.g_ctx[c].u_ctx.ld_mask_reg;
    wire [2:0] ld_out = dut.g_ctx[c].u_ctx.ld_out_reg;
    wire [3:0] out = dut.g_ctx[c].u_ctx.out_reg;
    wire p_valid = dut.g_ctx[c].u_ctx.p_valid_reg;
    wire [`KME_CAP_W-1:0] iter = dut.g_ctx[c].u_ctx.iter_reg;
    wire cur_wait = dut.g_ctx[c].u_ctx.cur_wait_reg;
    wire answer_wait = dut.g_ctx[c].u_ctx.answer_wait_reg;
    wire ref_index = dut.g_ctx[c].u_ctx.ref_reg;
    wire [CW-1:0] id = CW'(c);

    // -------------------------------------------------------------------------
    // Phase of the search
    // -------------------------------------------------------------------------
    wire [2:0] ld_count = 3'(ld_mask[0]) + 3'(ld_mask[1]) + 3'(ld_mask[2]) + 3'(ld_mask[3]);
    logic [2:0] phase;
    logic [2:0] sub;

    always_comb begin
      sub = 3'd0;
      case (st)
        ST_CUR: phase = PH_CUR;
        ST_ROUND: begin
          if (scan_done) phase = PH_DRAIN;
          else if (k != 3'd0) begin
            phase = PH_STEP;
            sub   = k;
          end else if (ld_mask != 4'd0) begin
            phase = PH_LOAD;
            sub   = ld_count;
          end else phase = PH_FIRST;
        end
        ST_DECIDE: phase = PH_DECIDE;
        ST_FINISH: phase = PH_FINISH;
        default: phase = PH_IDLE;
      endcase
    end

    // Worst-case length of each phase
    function automatic logic [7:0] limit_of(input logic [2:0] of_phase);
      case (of_phase)
        PH_CUR: limit_of = 8'(CUR_CYCLES);
        PH_LOAD: limit_of = 8'(LOAD_WAIT + 1);
        PH_FIRST: limit_of = 8'(FIRST_CYCLES);
        PH_STEP: limit_of = 8'(STEP_CYCLES);
        PH_DRAIN: limit_of = 8'(DRAIN_CYCLES);
        PH_DECIDE: limit_of = 8'd1;
        PH_FINISH: limit_of = 8'(FINISH_CYCLES);
        default: limit_of = 8'd0;
      endcase
    endfunction

    // Limits of the phases already passed, at most, from the state
    logic [15:0] round_base;
    logic [15:0] round_part;
    wire  [15:0] load_part = (kind == KIND_PRED) ? 16'd0 : 16'(LOAD_CYCLES);

    always_comb begin
      if (kind == KIND_PRED) round_base = 16'(CUR_CYCLES);
      else round_base = 16'(CUR_CYCLES + PRED_ROUND) + 16'(iter - 1'b1) * 16'(DIAMOND_ROUND);
      case (phase)
        PH_LOAD: round_part = 16'(4 - sub) * 16'(LOAD_WAIT + 1);
        PH_FIRST: round_part = load_part;
        PH_STEP: round_part = load_part + 16'(FIRST_CYCLES) + 16'(sub - 1'b1) * 16'(STEP_CYCLES);
        PH_DRAIN: round_part = load_part + 16'(FIRST_CYCLES) + 16'(k_last) * 16'(STEP_CYCLES);
        PH_DECIDE:
        round_part = load_part + 16'(FIRST_CYCLES) + 16'(k_last) * 16'(STEP_CYCLES) +
            16'(DRAIN_CYCLES);
        PH_FINISH:
        round_part = load_part + 16'(FIRST_CYCLES) + 16'(k_last) * 16'(STEP_CYCLES) +
            16'(DRAIN_CYCLES + 1);
        default: round_part = 16'd0;
      endcase
    end

    wire  [15:0] passed_limit = (phase == PH_CUR) ? 16'd0 : round_base + round_part;

    // -------------------------------------------------------------------------
    // Counters
    // -------------------------------------------------------------------------
    // The registers hold the counts up to the previous cycle, and the
    // properties read the counts that include the current one.
    logic [15:0] age_reg;
    logic [15:0] passed_reg;
    logic [ 7:0] phase_age_reg;
    logic [ 2:0] phase_reg;
    logic [ 2:0] sub_reg;
    logic [ 3:0] point_wait;
    logic [ 3:0] read_wait;
    logic [ 3:0] load_wait;
    logic [ 2:0] finish_wait;

    wire         phase_change = (phase != phase_reg) || (sub != sub_reg);
    wire  [15:0] age = age_reg + 1'b1;
    wire  [15:0] passed = phase_change ? passed_reg + 16'(limit_of(phase_reg)) : passed_reg;
    wire  [ 7:0] phase_age = phase_change ? 8'd1 : phase_age_reg + 1'b1;

    always @(posedge clk) begin
      phase_reg <= phase;
      sub_reg   <= sub;
      if (!rst_n || job_clear || phase == PH_IDLE) begin
        age_reg       <= '0;
        passed_reg    <= '0;
        phase_age_reg <= '0;
      end else begin
        age_reg       <= age;
        passed_reg    <= passed;
        phase_age_reg <= phase_age;
      end
      if (!rst_n || !p_valid || dut.pt_grant[c]) point_wait <= '0;
      else point_wait <= point_wait + 1'b1;
      if (!rst_n || !dut.cbq_valid[c] || dut.cbq_grant[c]) read_wait <= '0;
      else read_wait <= read_wait + 1'b1;
      if (!rst_n || !dut.ld_valid[c] || dut.ld_grant[c]) load_wait <= '0;
      else load_wait <= load_wait + 1'b1;
      if (!rst_n || !dut.fin_valid[c] || dut.fin_grant[c]) finish_wait <= '0;
      else finish_wait <= finish_wait + 1'b1;
    end

    assume_load_wait :
    assume property (@(posedge clk) !checking || !dut.ld_valid[c] || dut.ld_grant[c] ||
                     load_wait < 4'(LOAD_WAIT));

    // -------------------------------------------------------------------------
    // Work in flight for this context
    // -------------------------------------------------------------------------
    wire [3:0] issue_flight =
        4'(dut.u_issue.s1_valid_reg && dut.u_issue.s1_ctx_reg == id) +
        4'(dut.u_issue.s2_valid_reg && dut.u_issue.s2_ctx_reg == id) +
        4'(dut.u_issue.s3_valid_reg && dut.u_issue.s3_ctx_reg == id) +
        4'(dut.u_issue.s4_valid_reg && dut.u_issue.s4_ctx_reg == id);
    logic [3:0] sad_flight;
    logic [2:0] load_flight;
    logic [2:0] other_flight;
    logic [1:0] tile_flight;
    logic [1:0] answer_flight;

    always_comb begin
      sad_flight = 4'd0;
      for (int s = 0; s < SAD_LAT; s++)
      sad_flight = sad_flight + 4'(sad_due[s] && sad_tag[s][CW-1:0] == id);
      load_flight  = 3'd0;
      other_flight = 3'd0;
      for (int s = 0; s < WIN_LAT; s++) begin
        load_flight = load_flight + 3'(ref_index ? (win1_due[s] && win1_tag[s][2] && win1_tag[s][CW-1:0] == id)
                                                 : (win0_due[s] && win0_tag[s][2] && win0_tag[s][CW-1:0] == id));
        other_flight = other_flight + 3'(ref_index ? (win0_due[s] && win0_tag[s][2] && win0_tag[s][CW-1:0] == id)
                                                   : (win1_due[s] && win1_tag[s][2] && win1_tag[s][CW-1:0] == id));
      end
      tile_flight = 2'(dut.cb_valid_reg && dut.cb_ctx_reg == id);
      for (int s = 0; s < CB_LAT; s++)
      tile_flight = tile_flight + 2'(cb_due[s] && cb_tag[s] == TW'(c));
      answer_flight = 2'(dut.query_valid_reg && dut.query_ctx_reg == id) +
          2'(dut.answer_due_reg[0] && dut.answer_ctx_reg[CW-1:0] == id) +
          2'(dut.answer_due_reg[1] && dut.answer_ctx_reg[2*CW-1:CW] == id);
    end

    // Cycles until the youngest result, neighborhood tile, current tile and
    // predictor answer of this context return
    logic [3:0] result_left;
    logic [1:0] load_left;
    logic [1:0] tile_left;
    logic [1:0] answer_left;

    always_comb begin
      result_left = 4'd0;
      for (int s = SAD_LAT - 1; s >= 0; s--)
      if (sad_due[s] && sad_tag[s][CW-1:0] == id) result_left = 4'(SAD_LAT - 1 - s);
      if (dut.u_issue.s4_valid_reg && dut.u_issue.s4_ctx_reg == id) result_left = 4'(SAD_LAT);
      if (dut.u_issue.s3_valid_reg && dut.u_issue.s3_ctx_reg == id) result_left = 4'(SAD_LAT + 1);
      if (dut.u_issue.s2_valid_reg && dut.u_issue.s2_ctx_reg == id) result_left = 4'(SAD_LAT + 2);
      if (dut.u_issue.s1_valid_reg && dut.u_issue.s1_ctx_reg == id) result_left = 4'(SAD_LAT + 3);
      load_left = 2'd0;
      for (int s = WIN_LAT - 1; s >= 0; s--)
      if (ref_index ? (win1_due[s] && win1_tag[s][2] && win1_tag[s][CW-1:0] == id)
                      : (win0_due[s] && win0_tag[s][2] && win0_tag[s][CW-1:0] == id))
        load_left = 2'(WIN_LAT - 1 - s);
      tile_left = 2'd0;
      for (int s = CB_LAT - 1; s >= 0; s--)
      if (cb_due[s] && cb_tag[s] == TW'(c)) tile_left = 2'(CB_LAT - 1 - s);
      if (dut.cb_valid_reg && dut.cb_ctx_reg == id) tile_left = 2'(CB_LAT);
      answer_left = 2'd0;
      if (dut.answer_due_reg[0] && dut.answer_ctx_reg[CW-1:0] == id) answer_left = 2'd1;
      if (dut.query_valid_reg && dut.query_ctx_reg == id) answer_left = 2'd2;
    end

    // -------------------------------------------------------------------------
    // Helper invariants
    // -------------------------------------------------------------------------
    results_in_flight :
    assert property (@(posedge clk) !checking || out == issue_flight + sad_flight);
    points_only_in_round :
    assert property (@(posedge clk) !checking || st == ST_ROUND || out == 4'd0);
    loads_in_flight :
    assert property (@(posedge clk) !checking || (ld_out == load_flight && other_flight == 3'd0));
    loads_only_in_round :
    assert property (@(posedge clk) !checking || st == ST_ROUND || (ld_out == 3'd0 && ld_mask == 4'd0));
    tile_in_flight :
    assert property (@(posedge clk) !checking || tile_flight == 2'(st == ST_CUR && cur_wait));
    answer_in_flight :
    assert property (@(posedge clk) !checking || answer_flight == 2'(st == ST_CUR && answer_wait));
    point_order :
    assert property (@(posedge clk) !checking || !p_valid || point_wait + 4'(ring_distance(
        dut.u_issue.issue_first_reg, id
    )) <= 4'd3);
    read_order :
    assert property (@(posedge clk) !checking || !dut.cbq_valid[c] || read_wait + 4'(ring_distance(
        dut.cb_first_reg, id
    )) <= 4'd3);
    iterations :
    assert property (@(posedge clk) !checking || st == ST_IDLE ||
                     (iter <= prm_cap && (kind == KIND_PRED) == (iter == '0) && kind != 2'd3 &&
                      k <= k_last && (!scan_done || k == k_last) &&
                      (kind != KIND_PRED || (ld_mask == 4'd0 && ld_out == 3'd0))));
    fresh_search :
    assert property (@(posedge clk) !checking || st != ST_CUR ||
                     (kind == KIND_PRED && k == 3'd0 && !scan_done && !p_valid &&
                      2'(dut.g_ctx[c].u_ctx.cbq_pend_reg) + 2'(cur_wait) +
                      2'(dut.g_ctx[c].u_ctx.cur_have_reg) == 2'd1 &&
                      (!dut.g_ctx[c].u_ctx.cur_have_reg || answer_wait)));

    // Progress inside each phase
    cur_progress :
    assert property (@(posedge clk) !checking || phase != PH_CUR ||
                     ((!dut.cbq_valid[c] || 4'(phase_age) == read_wait + 4'd1) &&
                      (!cur_wait || 4'(phase_age) + 4'(tile_left) <= 4'(CUR_CYCLES)) &&
                      (!answer_wait || 4'(phase_age) + 4'(answer_left) == 4'd3)));
    load_progress :
    assert property (@(posedge clk) !checking || phase != PH_LOAD ||
                     (4'(phase_age) == load_wait + 4'd1 && !p_valid && out == 4'd0));
    first_progress :
    assert property (@(posedge clk) !checking || phase != PH_FIRST ||
                     (!p_valid && out == 4'd0 &&
                      (ld_out == 3'd0 ? phase_age == 8'd1
                                      : 4'(phase_age) + 4'(load_left) <= 4'(FIRST_CYCLES))));
    step_progress :
    assert property (@(posedge clk) !checking || !(phase == PH_STEP || phase == PH_DRAIN) ||
                     (ld_out == 3'd0 && ld_mask == 4'd0 &&
                      (!p_valid || 4'(phase_age) == point_wait + 4'd1) &&
                      (phase != PH_STEP || p_valid || phase_age == 8'd1)));
    drain_progress :
    assert property (@(posedge clk) !checking || phase != PH_DRAIN || p_valid || out == 4'd0 ||
                     8'(phase_age) + 8'(result_left) <= 8'(DRAIN_CYCLES));
    finish_progress :
    assert property (@(posedge clk) !checking || phase != PH_FINISH || 3'(phase_age) == finish_wait + 3'd1);

    passed_phases :
    assert property (@(posedge clk) !checking || phase == PH_IDLE ||
                     (age <= passed + 16'(phase_age) && passed <= passed_limit &&
                      phase_age <= limit_of(
        phase
    )));
    finish_order :
    assert property (@(posedge clk) !checking || !dut.fin_valid[c] ||
                     finish_wait + 3'(ring_distance(
        dut.fin_first_reg, id
    )) <= 3'd3);

    // -------------------------------------------------------------------------
    // The search is reported within the bound
    // -------------------------------------------------------------------------
    finish_bound :
    assert property (@(posedge clk) !checking || phase == PH_IDLE || age <= bound);
  end

endmodule
