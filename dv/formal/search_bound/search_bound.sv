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

  // Every job of these proofs has a reference
  wire                       prm_no_ref = 1'b0;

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

  // The cap holds while a context is busy
  logic [`KME_CAP_W-1:0] cap_held;

  always @(posedge clk) cap_held <= prm_cap;

  assume_cap :
  assume property (@(posedge clk) dut.ctx_busy == '0 || prm_cap == cap_held);

  // The read ports are free. Each response returns after its fixed latency
  // with the tag of its read.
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
  // Ages and waits count only the cycles in which both window ports, the
  // current CTU buffer and the query port are ready.
  localparam int LOAD_WAIT = 7;
  localparam int POINT_WAIT = 7;
  localparam int REUSE_WAIT = 3;
  localparam int STREAM_WAIT = 64;
  localparam int CUR_CYCLES = 8;
  localparam int FIRST_CYCLES = 3;
  localparam int DRAIN_REST = WIN_LAT + 1 + SAD_LAT + 1;
  localparam int FINISH_CYCLES = 4;
  localparam int LOAD_CYCLES = 4 * (LOAD_WAIT + 1);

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

  wire stream = dut.mode_stream_reg;
  wire counted = win0_rd_ready && win1_rd_ready && cb_rd_ready && pq_ready;

  // Waits of a point before its grant, in the predictor round and in the
  // diamond rounds, and the round limits of each mode. Products of two
  // signals are avoided, because they slow the solver.
  localparam int BLOCK_PRED_ROUND = FIRST_CYCLES + 4 * (POINT_WAIT + 1) + POINT_WAIT + DRAIN_REST + 1;
  localparam int BLOCK_DIAMOND_ROUND = LOAD_CYCLES + FIRST_CYCLES + 7 * (REUSE_WAIT + 1) +
      REUSE_WAIT + DRAIN_REST + 1;
  localparam int STREAM_PRED_ROUND = FIRST_CYCLES + 4 * (STREAM_WAIT + 1) + STREAM_WAIT +
      DRAIN_REST + 1;
  localparam int STREAM_DIAMOND_ROUND = FIRST_CYCLES + 7 * (STREAM_WAIT + 1) + STREAM_WAIT +
      DRAIN_REST + 1;

  wire [7:0] pred_wait = stream ? 8'(STREAM_WAIT) : 8'(POINT_WAIT);
  wire [7:0] diamond_wait = stream ? 8'(STREAM_WAIT) : 8'(REUSE_WAIT);
  wire [15:0] load_all = stream ? 16'd0 : 16'(LOAD_CYCLES);
  wire [15:0] bound = stream ?
      16'(CUR_CYCLES + FINISH_CYCLES + STREAM_PRED_ROUND) + 16'(prm_cap) * 16'(STREAM_DIAMOND_ROUND) :
      16'(CUR_CYCLES + FINISH_CYCLES + BLOCK_PRED_ROUND) + 16'(prm_cap) * 16'(BLOCK_DIAMOND_ROUND);

  initial assert (BLOCK_PRED_ROUND == 54 && BLOCK_DIAMOND_ROUND == 78 && STREAM_PRED_ROUND == 339 &&
                  STREAM_DIAMOND_ROUND == 534);

  function automatic logic [CW-1:0] ring_distance(input logic [CW-1:0] from,
                                                  input logic [CW-1:0] to);
    ring_distance = to - from;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------
  // The age order of the points is a strict total order.
  for (genvar i = 0; i < N; i++) begin : g_order
    for (genvar j = 0; j < N; j++) begin : g_pair
      if (i != j) begin : g_other
        order_antisymmetric :
        assert property (@(posedge clk) !checking ||
                         dut.u_issue.older_reg[i*N+j] != dut.u_issue.older_reg[j*N+i]);
        for (genvar m = 0; m < N; m++) begin : g_third
          if (m != i && m != j) begin : g_chain
            order_transitive :
            assert property (@(posedge clk) !checking || !dut.u_issue.older_reg[i*N+j] ||
                             !dut.u_issue.older_reg[j*N+m] || dut.u_issue.older_reg[i*N+m]);
          end
        end
      end
    end
  end

  wire [CW-1:0] owner = dut.u_issue.owner_reg;
  wire owner_valid = dut.u_issue.owner_valid_reg;
  wire [1:0] tile_x = dut.u_issue.tile_x_reg;
  wire [1:0] tile_y = dut.u_issue.tile_y_reg;

  function automatic logic [4:0] tiles_of(input logic [3:0] tiles);
    tiles_of = 5'(tiles[1:0] + 1'b1) * 5'(tiles[3:2] + 1'b1);
  endfunction

  wire [3:0] owner_tiles = dut.pt_tiles[owner*4+:4];
  wire [4:0] owner_left = tiles_of(owner_tiles) - 5'(tile_y) * 5'(owner_tiles[1:0] + 1'b1) - 5'(tile_x);

  stream_owner :
  assert property (@(posedge clk) !checking || !stream ||
                   (owner_valid ? (dut.pt_valid[owner] && tile_x <= owner_tiles[1:0] &&
                                   tile_y <= owner_tiles[3:2] &&
                                   dut.u_issue.issue_first_reg == owner + 1'b1)
                                : (tile_x == 2'd0 && tile_y == 2'd0)));

  // Points of 8x8 and 16x16 blocks are single tiles with no stream owner
  block_tiles :
  assert property (@(posedge clk) !checking || stream ||
                   (!owner_valid &&
                    (!dut.u_issue.s1_valid_reg || (dut.u_issue.s1_last_x_reg && dut.u_issue.s1_last_y_reg)) &&
                    (!dut.u_issue.s2_valid_reg || dut.u_issue.s2_last_reg) &&
                    (!dut.u_issue.s3_valid_reg || dut.u_issue.s3_last_reg) &&
                    (!dut.u_issue.s4_valid_reg || dut.u_issue.s4_last_reg)));

  // A port's turn passes to the neighborhood reads only while one waits
  turn_owed_0 :
  assert property (@(posedge clk) !checking || !dut.u_issue.load_turn_reg[0] ||
                   (dut.ld_valid & ~dut.ctx_ref) != '0);
  turn_owed_1 :
  assert property (@(posedge clk) !checking || !dut.u_issue.load_turn_reg[1] ||
                   (dut.ld_valid & dut.ctx_ref) != '0);

  mode_registers :
  assert property (@(posedge clk) !checking || dut.block_reg[1] == stream);

  stream_no_loads :
  assert property (@(posedge clk) !checking || !stream ||
                   (dut.ld_valid == '0 && !dut.u_issue.load_turn_reg[0] &&
                    !dut.u_issue.load_turn_reg[1]));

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
    wire p_win = dut.g_ctx[c].u_ctx.p_win_reg;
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
    wire [7:0] wait_now = (kind == KIND_PRED) ? pred_wait : diamond_wait;

    function automatic logic [7:0] limit_of(input logic [2:0] of_phase, input logic [7:0] of_wait);
      case (of_phase)
        PH_CUR: limit_of = 8'(CUR_CYCLES);
        PH_LOAD: limit_of = 8'(LOAD_WAIT + 1);
        PH_FIRST: limit_of = 8'(FIRST_CYCLES);
        PH_STEP: limit_of = of_wait + 8'd1;
        PH_DRAIN: limit_of = of_wait + 8'(DRAIN_REST);
        PH_DECIDE: limit_of = 8'd1;
        PH_FINISH: limit_of = 8'(FINISH_CYCLES);
        default: limit_of = 8'd0;
      endcase
    endfunction

    // Limits of the phases already passed, at most, from the state
    function automatic logic [15:0] steps(input logic [2:0] count, input logic [1:0] of_kind);
      if (stream) steps = 16'(count) * 16'(STREAM_WAIT + 1);
      else if (of_kind == KIND_PRED) steps = 16'(count) * 16'(POINT_WAIT + 1);
      else steps = 16'(count) * 16'(REUSE_WAIT + 1);
    endfunction

    logic [15:0] round_base;
    logic [15:0] round_part;
    wire  [15:0] load_part = (kind == KIND_PRED) ? 16'd0 : load_all;
    wire  [15:0] step_part = 16'(FIRST_CYCLES) + steps(k_last, kind);
    wire  [`KME_CAP_W-1:0] rounds_done = iter - 1'b1;

    always_comb begin
      if (kind == KIND_PRED) round_base = 16'(CUR_CYCLES);
      else if (stream)
        round_base = 16'(CUR_CYCLES + STREAM_PRED_ROUND) + 16'(rounds_done) * 16'(STREAM_DIAMOND_ROUND);
      else round_base = 16'(CUR_CYCLES + BLOCK_PRED_ROUND) + 16'(rounds_done) * 16'(BLOCK_DIAMOND_ROUND);
      case (phase)
        PH_LOAD: round_part = 16'(4 - sub) * 16'(LOAD_WAIT + 1);
        PH_FIRST: round_part = load_part;
        PH_STEP: round_part = load_part + 16'(FIRST_CYCLES) + steps(sub - 1'b1, kind);
        PH_DRAIN: round_part = load_part + step_part;
        PH_DECIDE: round_part = load_part + step_part + 16'(wait_now) + 16'(DRAIN_REST);
        PH_FINISH: round_part = load_part + step_part + 16'(wait_now) + 16'(DRAIN_REST + 1);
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
    logic [ 7:0] wait_reg;
    logic [ 7:0] point_wait;
    logic [ 3:0] read_wait;
    logic [ 3:0] load_wait;
    logic [ 2:0] finish_wait;

    wire         phase_change = (phase != phase_reg) || (sub != sub_reg);
    wire  [15:0] age = age_reg + 16'(counted);
    wire  [15:0] passed = phase_change ? passed_reg + 16'(limit_of(phase_reg, wait_reg)) : passed_reg;
    wire  [ 7:0] phase_age = phase_change ? 8'(counted) : phase_age_reg + 8'(counted);

    always @(posedge clk) begin
      phase_reg <= phase;
      sub_reg   <= sub;
      wait_reg  <= wait_now;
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
      else point_wait <= point_wait + 8'(counted);
      if (!rst_n || !dut.cbq_valid[c] || dut.cbq_grant[c]) read_wait <= '0;
      else read_wait <= read_wait + 4'(counted);
      if (!rst_n || !dut.ld_valid[c] || dut.ld_grant[c]) load_wait <= '0;
      else load_wait <= load_wait + 4'(counted);
      if (!rst_n || !dut.fin_valid[c] || dut.fin_grant[c]) finish_wait <= '0;
      else finish_wait <= finish_wait + 3'(counted);
    end

    // -------------------------------------------------------------------------
    // Work in flight for this context
    // -------------------------------------------------------------------------
    // Only the last tile of a point gives a result.
    wire s1_last = dut.u_issue.s1_last_x_reg && dut.u_issue.s1_last_y_reg;
    wire [3:0] issue_flight =
        4'(dut.u_issue.s1_valid_reg && s1_last && dut.u_issue.s1_ctx_reg == id) +
        4'(dut.u_issue.s2_valid_reg && dut.u_issue.s2_last_reg && dut.u_issue.s2_ctx_reg == id) +
        4'(dut.u_issue.s3_valid_reg && dut.u_issue.s3_last_reg && dut.u_issue.s3_ctx_reg == id) +
        4'(dut.u_issue.s4_valid_reg && dut.u_issue.s4_last_reg && dut.u_issue.s4_ctx_reg == id);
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
      tile_flight = 2'(dut.u_cur.cb_valid_reg && dut.u_cur.cb_ctx_reg == id);
      if (!stream)
        for (int s = 0; s < CB_LAT; s++)
        tile_flight = tile_flight + 2'(cb_due[s] && cb_tag[s] == TW'(c));
      answer_flight = 2'(dut.u_query.query_valid_reg && dut.u_query.query_ctx_reg == id) +
          2'(dut.u_query.answer_due_reg[0] && dut.u_query.answer_ctx_reg[CW-1:0] == id) +
          2'(dut.u_query.answer_due_reg[1] && dut.u_query.answer_ctx_reg[2*CW-1:CW] == id);
    end

    // Cycles after this one until the youngest result, neighborhood tile,
    // current tile and predictor answer of this context return. A read held
    // for a port that is not ready takes one more.
    logic [3:0] result_left;
    logic [1:0] load_left;
    logic [2:0] tile_left;
    logic [2:0] answer_left;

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
      tile_left = 3'd0;
      for (int s = CB_LAT - 1; s >= 0; s--)
      if (cb_due[s] && cb_tag[s] == TW'(c)) tile_left = 3'(CB_LAT - 1 - s);
      if (dut.u_cur.cb_valid_reg && dut.u_cur.cb_ctx_reg == id) tile_left = 3'(CB_LAT) + 3'(!cb_rd_ready);
      answer_left = 3'd0;
      if (dut.u_query.answer_due_reg[0] && dut.u_query.answer_ctx_reg[CW-1:0] == id) answer_left = 3'd1;
      if (dut.u_query.query_valid_reg && dut.u_query.query_ctx_reg == id) answer_left = 3'd2 + 3'(!pq_ready);
    end

    // Points older than this one, and the turn of its port
    logic [2:0] older_points;

    always_comb begin
      older_points = 3'd0;
      for (int j = 0; j < N; j++)
      if (j != c) older_points = older_points + 3'(dut.pt_valid[j] && dut.u_issue.older_reg[j*N+c]);
    end

    wire turn = dut.u_issue.load_turn_reg[ref_index];
    wire [CW-1:0] load_first = dut.u_issue.load_first_reg[ref_index*CW+:CW];

    // Tiles of the streams ahead of this point, its own tiles but the last
    // included
    wire [4:0] own_tiles = tiles_of(dut.pt_tiles[c*4+:4]);
    wire [7:0] stream_ahead = (owner_valid ? 8'(owner_left) : 8'd1) +
        8'd16 * 8'(ring_distance(dut.u_issue.issue_first_reg, id)) + 8'(own_tiles) - 8'd1;

    // -------------------------------------------------------------------------
    // Helper invariants
    // -------------------------------------------------------------------------
    wire in_issue = (dut.u_issue.s1_valid_reg && dut.u_issue.s1_ctx_reg == id) ||
        (dut.u_issue.s2_valid_reg && dut.u_issue.s2_ctx_reg == id) ||
        (dut.u_issue.s3_valid_reg && dut.u_issue.s3_ctx_reg == id) ||
        (dut.u_issue.s4_valid_reg && dut.u_issue.s4_ctx_reg == id);

    // A tile that is not the last of its point is followed by that point's
    // last tile, still to be issued by its owner or already in a younger
    // stage.
    wire s1_mine = dut.u_issue.s1_valid_reg && dut.u_issue.s1_ctx_reg == id;
    wire s2_mine = dut.u_issue.s2_valid_reg && dut.u_issue.s2_ctx_reg == id;
    wire s3_mine = dut.u_issue.s3_valid_reg && dut.u_issue.s3_ctx_reg == id;
    wire s4_mine = dut.u_issue.s4_valid_reg && dut.u_issue.s4_ctx_reg == id;
    wire owning = owner_valid && owner == id;
    wire s1_last_mine = s1_mine && s1_last;
    wire s2_last_mine = s2_mine && dut.u_issue.s2_last_reg;
    wire s3_last_mine = s3_mine && dut.u_issue.s3_last_reg;

    tiles_of_point :
    assert property (@(posedge clk) !checking ||
                     ((!s1_mine || s1_last || owning) &&
                      (!s2_mine || dut.u_issue.s2_last_reg || owning || s1_last_mine) &&
                      (!s3_mine || dut.u_issue.s3_last_reg || owning || s1_last_mine ||
                       s2_last_mine) &&
                      (!s4_mine || dut.u_issue.s4_last_reg || owning || s1_last_mine ||
                       s2_last_mine || s3_last_mine)));
    issue_only_in_round :
    assert property (@(posedge clk) !checking || !in_issue || st == ST_ROUND);
    results_in_flight :
    assert property (@(posedge clk) !checking || out == issue_flight + sad_flight);
    points_only_in_round :
    assert property (@(posedge clk) !checking || st == ST_ROUND || (out == 4'd0 && !p_valid));
    loads_in_flight :
    assert property (@(posedge clk) !checking || (ld_out == load_flight && other_flight == 3'd0));
    loads_only_in_round :
    assert property (@(posedge clk) !checking || st == ST_ROUND || (ld_out == 3'd0 && ld_mask == 4'd0));
    tile_in_flight :
    assert property (@(posedge clk) !checking || stream || tile_flight == 2'(st == ST_CUR && cur_wait));
    stream_tiles :
    assert property (@(posedge clk) !checking || !stream ||
                     cb_due == {dut.u_issue.s3_valid_reg, dut.u_issue.s2_valid_reg, dut.u_issue.s1_valid_reg});
    stream_no_tile_read :
    assert property (@(posedge clk) !checking || !stream || (!dut.u_cur.cb_valid_reg && !dut.cbq_valid[c] &&
                     !cur_wait));
    answer_in_flight :
    assert property (@(posedge clk) !checking || answer_flight == 2'(st == ST_CUR && answer_wait));
    point_source :
    assert property (@(posedge clk) !checking || !p_valid || p_win == (stream || kind == KIND_PRED));
    window_point_order :
    assert property (@(posedge clk) !checking || stream || !p_valid || !p_win ||
                     point_wait + 8'd2 * 8'(older_points) + 8'(turn) <= 8'(POINT_WAIT));
    reuse_point_order :
    assert property (@(posedge clk) !checking || stream || !p_valid || p_win ||
                     point_wait + 8'(older_points) <= 8'(REUSE_WAIT));
    stream_point_order :
    assert property (@(posedge clk) !checking || !stream || !p_valid ||
                     (owner_valid && owner == id ? point_wait + 8'(owner_left) <= 8'(STREAM_WAIT + 1)
                                                 : point_wait + stream_ahead <= 8'(STREAM_WAIT)));
    load_order :
    assert property (@(posedge clk) !checking || !dut.ld_valid[c] ||
                     8'(load_wait) + 8'd2 * 8'(ring_distance(load_first, id)) + 8'(!turn) <= 8'(LOAD_WAIT));
    read_order :
    assert property (@(posedge clk) !checking || !dut.cbq_valid[c] || read_wait + 4'(ring_distance(
        dut.u_cur.cb_first_reg, id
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
                      (!dut.g_ctx[c].u_ctx.cur_have_reg || answer_wait || stream)));

    // Progress inside each phase
    cur_progress :
    assert property (@(posedge clk) !checking || phase != PH_CUR ||
                     ((!dut.cbq_valid[c] || 4'(phase_age) == read_wait + 4'(counted)) &&
                      (!cur_wait || 4'(phase_age) + 4'(tile_left) <= 4'(CUR_CYCLES)) &&
                      (!answer_wait || 4'(phase_age) + 4'(answer_left) <= 4'd3)));
    load_progress :
    assert property (@(posedge clk) !checking || phase != PH_LOAD ||
                     (4'(phase_age) == load_wait + 4'(counted) && !p_valid && out == 4'd0));
    first_progress :
    assert property (@(posedge clk) !checking || phase != PH_FIRST ||
                     (!p_valid && out == 4'd0 &&
                      (ld_out == 3'd0 ? phase_age == 8'(counted)
                                      : 4'(phase_age) + 4'(load_left) <= 4'(FIRST_CYCLES))));
    step_progress :
    assert property (@(posedge clk) !checking || !(phase == PH_STEP || phase == PH_DRAIN) ||
                     (ld_out == 3'd0 && ld_mask == 4'd0 &&
                      (!p_valid || phase_age == point_wait + 8'(counted)) &&
                      (phase != PH_STEP || p_valid || phase_age == 8'(counted))));
    drain_progress :
    assert property (@(posedge clk) !checking || phase != PH_DRAIN || p_valid || out == 4'd0 ||
                     8'(phase_age) + 8'(result_left) <= wait_now + 8'(DRAIN_REST));
    finish_progress :
    assert property (@(posedge clk) !checking || phase != PH_FINISH ||
                     3'(phase_age) == finish_wait + 3'(counted));

    passed_phases :
    assert property (@(posedge clk) !checking || phase == PH_IDLE ||
                     (age <= passed + 16'(phase_age) && passed <= passed_limit &&
                      phase_age <= limit_of(
        phase, wait_now
    )));
    finish_order :
    assert property (@(posedge clk) !checking || !dut.fin_valid[c] ||
                     finish_wait + 3'(ring_distance(
        dut.u_finish.fin_first_reg, id
    )) <= 3'd3);

    // -------------------------------------------------------------------------
    // The search is reported within the bound
    // -------------------------------------------------------------------------
    finish_bound :
    assert property (@(posedge clk) !checking || phase == PH_IDLE || age <= bound);
  end

endmodule
