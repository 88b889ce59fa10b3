// =============================================================================
// tb_la_results.sv : lookahead results unit testbench
// =============================================================================
`include "kme_la_defs.vh"

module tb_la_results;

  localparam MAX_CTU = 30;
  localparam WATCHDOG = 3000000;
  localparam STALL_MAX = 20000;
  localparam SUM_LAT = 3;
  localparam IDLE_LAT = 8;
  localparam COST_MAX = 196542;
  localparam INTRA_MAX = 65472;

  // Job kinds
  localparam K_DONE = 0;
  localparam K_STOP = 1;
  localparam K_RESET = 2;

  // Writer readiness
  localparam W_ALWAYS = 0;
  localparam W_HALF = 1;
  localparam W_RARE = 2;
  localparam W_BURST = 3;

  // Phases of a job
  localparam P_RUN = 0;
  localparam P_SUMMARY = 1;
  localparam P_STOPPED = 2;
  localparam P_END = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                             job_clear;
  reg                             job_stop;
  reg  [      `KME_LA_REFS_W-1:0] prm_refs;
  reg  [        `KME_WIDTH_W-1:0] prm_low_width;
  reg  [       `KME_HEIGHT_W-1:0] prm_low_height;
  reg  [                    15:0] prm_tag;
  reg                             ctu_valid;
  wire                            ctu_ready;
  reg  [        `KME_REC_IDX_W:0] ctu_nrec;
  reg                             done_valid;
  reg                             done_half;
  reg  [      `KME_REC_IDX_W-1:0] done_index;
  reg  [                    11:0] done_block_x;
  reg  [                    11:0] done_block_y;
  reg                             done_ref;
  reg  [         `KME_MV_X_W-1:0] done_mv_x;
  reg  [         `KME_MV_Y_W-1:0] done_mv_y;
  reg  [          `KME_SAD_W-1:0] done_sad;
  reg  [         `KME_COST_W-1:0] done_cost;
  reg  [         `KME_FLAG_W-1:0] done_flags;
  reg  [         `KME_MV_X_W-1:0] done_pmv_x;
  reg  [         `KME_MV_Y_W-1:0] done_pmv_y;
  wire                            ia_valid;
  reg                             ia_ready;
  wire                            ia_half;
  reg                             ir_valid;
  wire                            ir_ready;
  reg                             ir_half;
  reg  [ `KME_LA_BLOCK_IDX_W-1:0] ir_index;
  reg  [`KME_LA_INTRA_COST_W-1:0] ir_cost;
  reg  [`KME_LA_INTRA_MODE_W-1:0] ir_mode;
  wire                            mw_valid;
  reg                             mw_ready;
  wire [      `KME_CTU_IDX_W-1:0] mw_col;
  wire [      `KME_CTU_IDX_W-1:0] mw_row;
  wire [                     2:0] mw_brow;
  wire [                     2:0] mw_beats;
  wire [     `KME_AXI_DATA_W-1:0] mw_data;
  wire [     `KME_AXI_STRB_W-1:0] mw_strb;
  wire                            mw_last;
  wire                            sum_valid;
  wire [    `KME_LA_SUM_BITS-1:0] sum_data;
  wire                            idle;

  kme_la_results u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .job_stop      (job_stop),
      .prm_refs      (prm_refs),
      .prm_low_width (prm_low_width),
      .prm_low_height(prm_low_height),
      .prm_tag       (prm_tag),
      .ctu_valid     (ctu_valid),
      .ctu_ready     (ctu_ready),
      .ctu_nrec      (ctu_nrec),
      .done_valid    (done_valid),
      .done_half     (done_half),
      .done_index    (done_index),
      .done_block_x  (done_block_x),
      .done_block_y  (done_block_y),
      .done_ref      (done_ref),
      .done_mv_x     (done_mv_x),
      .done_mv_y     (done_mv_y),
      .done_sad      (done_sad),
      .done_cost     (done_cost),
      .done_flags    (done_flags),
      .done_pmv_x    (done_pmv_x),
      .done_pmv_y    (done_pmv_y),
      .ia_valid      (ia_valid),
      .ia_ready      (ia_ready),
      .ia_half       (ia_half),
      .ir_valid      (ir_valid),
      .ir_ready      (ir_ready),
      .ir_half       (ir_half),
      .ir_index      (ir_index),
      .ir_cost       (ir_cost),
      .ir_mode       (ir_mode),
      .mw_valid      (mw_valid),
      .mw_ready      (mw_ready),
      .mw_col        (mw_col),
      .mw_row        (mw_row),
      .mw_brow       (mw_brow),
      .mw_beats      (mw_beats),
      .mw_data       (mw_data),
      .mw_strb       (mw_strb),
      .mw_last       (mw_last),
      .sum_valid     (sum_valid),
      .sum_data      (sum_data),
      .idle          (idle)
  );

  // ---------------------------------------------------------------------------
  // Job plan
  // ---------------------------------------------------------------------------
  int                  kind;
  int                  phase;
  int                  refs;
  int                  wl;
  int                  hl;
  int                  tag;
  int                  ctu_cols;
  int                  ctu_n;
  int                  ctu_x0                  [MAX_CTU];
  int                  ctu_y0                  [MAX_CTU];
  int                  ctu_bcols               [MAX_CTU];
  int                  ctu_brows               [MAX_CTU];

  int                  r0_cost                 [MAX_CTU] [64];
  bit          [  2:0] r0_flags                [MAX_CTU] [64];
  bit          [  7:0] r0_mvx                  [MAX_CTU] [64];
  bit          [  6:0] r0_mvy                  [MAX_CTU] [64];
  int                  r1_cost                 [MAX_CTU] [64];
  bit          [  2:0] r1_flags                [MAX_CTU] [64];
  bit          [  7:0] r1_mvx                  [MAX_CTU] [64];
  bit          [  6:0] r1_mvy                  [MAX_CTU] [64];
  int                  i_cost                  [MAX_CTU] [64];
  bit          [  1:0] i_mode                  [MAX_CTU] [64];

  // Expected beats in order, and the summary
  bit          [255:0] exp_data                [      $];
  bit          [ 31:0] exp_strb                [      $];
  bit                  exp_last                [      $];
  int                  exp_col                 [      $];
  int                  exp_row                 [      $];
  int                  exp_brow                [      $];
  int                  exp_beats               [      $];
  int                  exp_ctu                 [      $];
  bit          [255:0] exp_summary;

  int                  ready_mode;
  int                  search_pct;
  int                  intra_pct;
  int                  offer_pct;
  int                  ia_pct;
  int                  burst_left;
  int                  stop_at;
  int                  reset_at;
  int                  job_cycle;
  int                  quiet_cycles;
  int                  sum_wait;
  int                  hold_left;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  int                  search_k;
  int                  intra_k;
  int                  beat_pos;
  int                  ctus_out;
  int                  search_pool             [      $];
  int                  intra_pool              [      $];
  bit                  ctu_pending;
  bit                  ir_pending;
  bit                  stopping;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  int unsigned         cycle = 0;
  int unsigned         errors = 0;
  int unsigned         last_progress = 0;
  int unsigned         beats_checked = 0;
  int unsigned         entries_checked = 0;
  int unsigned         lone_beats = 0;
  int unsigned         summaries = 0;
  int unsigned         alloc_stalls = 0;
  int unsigned         intra_stalls = 0;
  int unsigned         ir_stalls = 0;
  int unsigned         done_runs = 0;
  int unsigned         done_prev = 0;
  int unsigned         ties_all = 0;
  int unsigned         ties_r0_r1 = 0;
  int unsigned         ties_r1_i = 0;
  int unsigned         ties_r0_i = 0;
  int unsigned         best_seen               [      3];
  int unsigned         jobs_refs               [      3];
  int unsigned         stops = 0;
  int unsigned         resets = 0;
  int unsigned         short_rows = 0;
  int unsigned         short_cols = 0;
  int unsigned         both_halves_results = 0;
  int unsigned         mixed_order = 0;
  int unsigned         stop_offers = 0;

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Expected entry, written from the cost-map section of the interface
  // ---------------------------------------------------------------------------
  // Bit positions are those of the entry table, typed in here so that the
  // design's own field macros are not reused for the expectation.
  function automatic bit [127:0] expect_entry(input int k, input int index);
    bit [127:0] entry;
    int c0, c1, ci, low, best;
    entry = '0;
    c0 = (refs >= 1) ? r0_cost[k][index] : 'hFFFFF;
    c1 = (refs == 2) ? r1_cost[k][index] : 'hFFFFF;
    ci = i_cost[k][index];
    entry[19:0] = c0[19:0];
    entry[51:32] = c1[19:0];
    entry[83:64] = ci[19:0];
    entry[85:84] = i_mode[k][index];
    if (refs >= 1) begin
      entry[20] = r0_flags[k][index][0];
      entry[21] = r0_flags[k][index][1];
      entry[22] = r0_flags[k][index][2];
      entry[31:24] = r0_mvx[k][index];
      entry[63:56] = {r0_mvy[k][index][6], r0_mvy[k][index]};
    end
    if (refs == 2) begin
      entry[52] = r1_flags[k][index][0];
      entry[53] = r1_flags[k][index][1];
      entry[54] = r1_flags[k][index][2];
      entry[95:88] = r1_mvx[k][index];
      entry[127:120] = {r1_mvy[k][index][6], r1_mvy[k][index]};
    end

    // lowest cost, first in the order reference 0, reference 1, intra
    low = c0;
    if (c1 < low) low = c1;
    if (ci < low) low = ci;
    if (c0 == low) best = 0;
    else if (c1 == low) best = 1;
    else best = 2;
    entry[115:96]  = low[19:0];
    entry[117:116] = best[1:0];
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Result values with chosen ties
  // ---------------------------------------------------------------------------
  task automatic make_block(input int k, input int index);
    int mode;
    int c;
    mode = $urandom_range(0, 9);
    r0_cost[k][index] = $urandom_range(0, COST_MAX);
    r1_cost[k][index] = $urandom_range(0, COST_MAX);
    i_cost[k][index] = $urandom_range(0, INTRA_MAX);
    c = $urandom_range(0, INTRA_MAX);
    case (mode)
      0: begin
        r0_cost[k][index] = c;
        r1_cost[k][index] = c;
        i_cost[k][index]  = c;
      end
      1: begin
        r0_cost[k][index] = c;
        r1_cost[k][index] = c;
        i_cost[k][index]  = (c < INTRA_MAX) ? c + 1 : c;
      end
      2: begin
        r1_cost[k][index] = c;
        i_cost[k][index]  = c;
        r0_cost[k][index] = c + $urandom_range(1, 1000);
      end
      3: begin
        r0_cost[k][index] = c;
        i_cost[k][index]  = c;
        r1_cost[k][index] = c + $urandom_range(1, 1000);
      end
      4: begin
        r0_cost[k][index] = $urandom_range(0, 3);
        r1_cost[k][index] = $urandom_range(0, 3);
        i_cost[k][index]  = $urandom_range(0, 3);
      end
      5: begin
        r0_cost[k][index] = COST_MAX;
        r1_cost[k][index] = COST_MAX;
        i_cost[k][index]  = INTRA_MAX;
      end
      default: ;
    endcase
    r0_flags[k][index] = $urandom();
    r1_flags[k][index] = $urandom();
    r0_mvx[k][index]   = $urandom();
    r0_mvy[k][index]   = $urandom();
    r1_mvx[k][index]   = $urandom();
    r1_mvy[k][index]   = $urandom();
    i_mode[k][index]   = $urandom();
  endtask

  // ---------------------------------------------------------------------------
  // Job plan and expected output
  // ---------------------------------------------------------------------------
  task automatic plan_job(input int job);
    bit [255:0] beat;
    bit [127:0] entry;
    bit [39:0] intra_sum, ref0_sum, ref1_sum, best_sum;
    int blocks, intra_blocks, beats;

    // sizes: lowres pictures are at least 64 by 64, and the list of
    // chosen ones gives short rows, short columns and six or more CTUs
    case (job % 8)
      0: begin
        wl = 200;
        hl = 70;
      end
      1: begin
        wl = 64;
        hl = 64;
      end
      2: begin
        wl = 136;
        hl = 129;
      end
      3: begin
        wl = 192;
        hl = 135;
      end
      default: begin
        wl = 8 * $urandom_range(8, 48);
        hl = $urandom_range(64, 260);
      end
    endcase
    refs = (job < 6) ? job % 3 : $urandom_range(0, 2);
    tag  = $urandom_range(0, 65535);
    kind = K_DONE;
    if (job >= 6 && $urandom_range(0, 99) < 25) kind = K_STOP;
    if (job >= 6 && $urandom_range(0, 99) < 6) kind = K_RESET;
    ready_mode = (job < 6) ? W_RARE : $urandom_range(0, 3);
    search_pct = (job % 5 == 1) ? 100 : $urandom_range(5, 100);
    intra_pct = $urandom_range(5, 100);
    offer_pct = $urandom_range(5, 100);
    ia_pct = $urandom_range(5, 100);
    stop_at = $urandom_range(20, 3000);
    reset_at = $urandom_range(20, 3000);
    jobs_refs[refs]++;

    // CTU walk in raster order over WL x HL
    ctu_cols = (wl + 63) / 64;
    ctu_n = ctu_cols * ((hl + 63) / 64);
    if (ctu_n > MAX_CTU) begin
      hl = 64 * (MAX_CTU / ctu_cols);
      ctu_n = ctu_cols * ((hl + 63) / 64);
    end
    if (wl % 64 != 0) short_cols++;
    if (hl % 8 != 0) short_rows++;
    for (int k = 0; k < ctu_n; k++) begin
      ctu_x0[k] = 64 * (k % ctu_cols);
      ctu_y0[k] = 64 * (k / ctu_cols);
      ctu_bcols[k] = (wl - ctu_x0[k]) / 8;
      if (ctu_bcols[k] > 8) ctu_bcols[k] = 8;
      ctu_brows[k] = (hl - ctu_y0[k] + 7) / 8;
      if (ctu_brows[k] > 8) ctu_brows[k] = 8;
      for (int i = 0; i < 64; i++) make_block(k, i);
    end

    // beats and sums
    exp_data.delete();
    exp_strb.delete();
    exp_last.delete();
    exp_col.delete();
    exp_row.delete();
    exp_brow.delete();
    exp_beats.delete();
    exp_ctu.delete();
    intra_sum = 0;
    ref0_sum = 0;
    ref1_sum = 0;
    best_sum = 0;
    blocks = 0;
    intra_blocks = 0;
    for (int k = 0; k < ctu_n; k++) begin
      beats = (ctu_bcols[k] + 1) / 2;
      for (int r = 0; r < ctu_brows[k]; r++) begin
        for (int b = 0; b < beats; b++) begin
          beat = '0;
          for (int half = 0; half < 2; half++) begin
            if (2 * b + half < ctu_bcols[k]) begin
              entry = expect_entry(k, 8 * r + 2 * b + half);
              beat[128*half+:128] = entry;
              intra_sum += entry[83:64];
              if (refs >= 1) ref0_sum += entry[19:0];
              if (refs == 2) ref1_sum += entry[51:32];
              best_sum += entry[115:96];
              blocks++;
              if (entry[117:116] == 2) intra_blocks++;
              if (entry[117:116] == 0 && refs == 2 && entry[19:0] == entry[51:32] &&
                  entry[19:0] == entry[83:64])
                ties_all++;
              if (entry[117:116] == 0 && refs == 2 && entry[19:0] == entry[51:32]) ties_r0_r1++;
              if (entry[117:116] == 1 && entry[51:32] == entry[83:64]) ties_r1_i++;
              if (entry[117:116] == 0 && entry[19:0] == entry[83:64]) ties_r0_i++;
              best_seen[entry[117:116]]++;
            end
          end
          exp_data.push_back(beat);
          exp_strb.push_back((2 * b + 1 < ctu_bcols[k]) ? 32'hFFFF_FFFF : 32'h0000_FFFF);
          exp_last.push_back(b == beats - 1);
          exp_col.push_back(k % ctu_cols);
          exp_row.push_back(k / ctu_cols);
          exp_brow.push_back(r);
          exp_beats.push_back(beats);
          exp_ctu.push_back(k);
        end
      end
    end
    if (blocks != (wl / 8) * ((hl + 7) / 8)) fail("plan: block count differs from the picture");

    exp_summary = '0;
    exp_summary[39:0] = intra_sum;
    exp_summary[55:40] = tag[15:0];
    exp_summary[57:56] = 2'd0;
    exp_summary[59:58] = refs[1:0];
    exp_summary[63] = 1'b1;
    exp_summary[103:64] = ref0_sum;
    exp_summary[127:104] = (wl / 8) * ((hl + 7) / 8);
    exp_summary[167:128] = ref1_sum;
    exp_summary[191:168] = intra_blocks;
    exp_summary[231:192] = best_sum;

    // job start: parameters are in place in the job_clear cycle
    prm_refs = refs[1:0];
    prm_low_width = wl[12:0];
    prm_low_height = hl[11:0];
    prm_tag = tag[15:0];
    search_k = 0;
    intra_k = 0;
    beat_pos = 0;
    ctus_out = 0;
    search_pool.delete();
    intra_pool.delete();
    ctu_pending = 1'b0;
    ir_pending = 1'b0;
    stopping = 1'b0;
    job_cycle = 0;
    quiet_cycles = 0;
    sum_wait = 0;
    phase = P_RUN;
    job_clear = 1'b1;
    job_stop = 1'b0;
    @(negedge clk);
    cycle++;
    job_clear = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  task automatic drive_inputs();
    int pick, item, k, index;

    // job stop at a random cycle of a stopped job
    if (kind == K_STOP && phase == P_RUN && job_cycle >= stop_at) begin
      job_stop = 1'b1;
      stopping = 1'b1;
      phase = P_STOPPED;
      stops++;
    end

    // the search offers each CTU in walk order, one with no search too
    ctu_valid = ctu_pending;
    if (!ctu_pending && !stopping && search_k < ctu_n && $urandom_range(0, 99) < offer_pct) begin
      ctu_pending = 1'b1;
      ctu_valid = 1'b1;
      ctu_nrec = (refs == 2) ? 2 * ctu_bcols[search_k] * ctu_brows[search_k] :
          ctu_bcols[search_k] * ctu_brows[search_k];
    end

    // finished searches in any order, at most one a cycle, never held back;
    // after a stop a few still arrive
    done_valid = 1'b0;
    if (search_pool.size() > 0 && $urandom_range(
            0, 99
        ) < search_pct && (!stopping || $urandom_range(
            0, 99
        ) < 30)) begin
      pick = $urandom_range(0, search_pool.size() - 1);
      item = search_pool[pick];
      search_pool.delete(pick);
      k = item / 128;
      index = (item % 128) / 2;
      done_valid = 1'b1;
      done_half = k % 2;
      done_ref = item % 2;
      done_index = $urandom();
      done_block_x = ctu_x0[k] + 8 * (index % 8) + $urandom_range(0, 7);
      done_block_y = ctu_y0[k] + 8 * (index / 8) + $urandom_range(0, 7);
      done_sad = $urandom();
      done_pmv_x = $urandom();
      done_pmv_y = $urandom();
      if (done_ref) begin
        done_cost  = r1_cost[k][index];
        done_flags = r1_flags[k][index];
        done_mv_x  = r1_mvx[k][index];
        done_mv_y  = r1_mvy[k][index];
      end else begin
        done_cost  = r0_cost[k][index];
        done_flags = r0_flags[k][index];
        done_mv_x  = r0_mvx[k][index];
        done_mv_y  = r0_mvy[k][index];
      end
      if (search_pool.size() > 0 && search_pool[0] / 128 != k) both_halves_results++;
    end else begin
      done_half = $urandom();
      done_block_x = $urandom();
      done_block_y = $urandom();
      done_cost = $urandom();
    end

    // intra results in any order, held while not taken
    if (!ir_pending && intra_pool.size() > 0 && !stopping && $urandom_range(
            0, 99
        ) < intra_pct) begin
      pick = $urandom_range(0, intra_pool.size() - 1);
      item = intra_pool[pick];
      intra_pool.delete(pick);
      if (pick != 0) mixed_order++;
      k = item / 64;
      index = item % 64;
      ir_pending = 1'b1;
      ir_half = k % 2;
      ir_index = index[5:0];
      ir_cost = i_cost[k][index][15:0];
      ir_mode = i_mode[k][index];
    end
    ir_valid = ir_pending;

    ia_ready = !stopping && $urandom_range(0, 99) < ia_pct;

    // writer
    case (ready_mode)
      W_ALWAYS: mw_ready = 1'b1;
      W_HALF:   mw_ready = $urandom_range(0, 1);
      W_RARE:   mw_ready = $urandom_range(0, 99) < 4;
      default: begin
        if (burst_left == 0) begin
          burst_left = $urandom_range(1, 300);
          mw_ready   = !mw_ready;
        end
        burst_left--;
      end
    endcase
    if (stopping) mw_ready = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Handshakes and checks, just before the clock edge
  // ---------------------------------------------------------------------------
  task automatic check_and_update();
    int k;

    if (ctu_valid && !ctu_ready && search_k >= ctus_out + 2) alloc_stalls++;
    if (ia_valid && !ia_ready) intra_stalls++;
    if (ir_valid && !ir_ready) ir_stalls++;
    if (done_valid && done_prev == cycle - 1) done_runs++;
    if (done_valid) done_prev = cycle;

    // the search takes CTU search_k in its half
    if (ctu_valid && ctu_ready && !stopping) begin
      if (search_k >= ctus_out + 2)
        fail($sformatf("CTU %0d allocated while two are held", search_k));
      for (int i = 0; i < 64; i++) begin
        if (i % 8 < ctu_bcols[search_k] && i / 8 < ctu_brows[search_k]) begin
          if (refs >= 1) search_pool.push_back(search_k * 128 + 2 * i);
          if (refs == 2) search_pool.push_back(search_k * 128 + 2 * i + 1);
        end
      end
      search_k++;
      ctu_pending   = 1'b0;
      last_progress = cycle;
    end else if (ctu_valid && ctu_ready) begin
      ctu_pending = 1'b0;
      stop_offers++;
    end

    // the intra estimate takes CTU intra_k
    if (ia_valid && ia_ready) begin
      if (intra_k >= ctu_n) fail("half offered to the intra estimate past the last CTU");
      else begin
        if (ia_half !== intra_k[0])
          fail($sformatf("CTU %0d offered in half %0d", intra_k, ia_half));
        if (intra_k >= ctus_out + 2) fail($sformatf("CTU %0d offered while two are held", intra_k));
        for (int i = 0; i < 64; i++)
        if (i % 8 < ctu_bcols[intra_k] && i / 8 < ctu_brows[intra_k])
          intra_pool.push_back(intra_k * 64 + i);
      end
      intra_k++;
      last_progress = cycle;
    end

    if (ir_valid && ir_ready) ir_pending = 1'b0;

    // map beats against the expected order
    if (mw_valid && mw_ready) begin
      last_progress = cycle;
      if (beat_pos >= exp_data.size()) begin
        fail("map beat past the job's last");
      end else begin
        k = exp_ctu[beat_pos];
        if (mw_col !== exp_col[beat_pos][5:0] || mw_row !== exp_row[beat_pos][5:0] ||
            mw_brow !== exp_brow[beat_pos][2:0] || mw_beats !== exp_beats[beat_pos][2:0])
          fail($sformatf(
               "beat %0d at CTU (%0d, %0d) row %0d of %0d beats, expected (%0d, %0d) row %0d of %0d",
               beat_pos,
               mw_col,
               mw_row,
               mw_brow,
               mw_beats,
               exp_col[beat_pos],
               exp_row[beat_pos],
               exp_brow[beat_pos],
               exp_beats[beat_pos]
               ));
        if (mw_strb !== exp_strb[beat_pos] || mw_last !== exp_last[beat_pos])
          fail($sformatf(
               "beat %0d strobes %h last %0d, expected %h %0d",
               beat_pos,
               mw_strb,
               mw_last,
               exp_strb[beat_pos],
               exp_last[beat_pos]
               ));
        if (mw_data[127:0] !== exp_data[beat_pos][127:0])
          fail($sformatf(
               "beat %0d lower entry %h, expected %h",
               beat_pos,
               mw_data[127:0],
               exp_data[beat_pos][127:0]
               ));
        if (mw_data[255:128] !== exp_data[beat_pos][255:128])
          fail($sformatf(
               "beat %0d upper entry %h, expected %h",
               beat_pos,
               mw_data[255:128],
               exp_data[beat_pos][255:128]
               ));
        entries_checked += (exp_strb[beat_pos][31]) ? 2 : 1;
        if (!exp_strb[beat_pos][31]) lone_beats++;
        beats_checked++;
        if (beat_pos + 1 == exp_data.size() || exp_ctu[beat_pos+1] != k) ctus_out++;
        beat_pos++;
        if (beat_pos == exp_data.size() && phase == P_RUN) phase = P_SUMMARY;
      end
    end

    // summary only after the last beat, then held until job_clear
    if (sum_valid && phase == P_RUN) fail("summary before the last map beat");
    if (phase == P_SUMMARY) begin
      if (sum_valid) begin
        if (sum_wait == 0) begin
          if (sum_data !== exp_summary)
            fail($sformatf("summary %h, expected %h", sum_data, exp_summary));
          summaries++;
          hold_left = $urandom_range(1, 40);
        end
        sum_wait++;
        if (sum_data !== exp_summary) fail("summary changed while held");
        if (!idle) fail("unit not idle with the summary out");
        if (ia_valid) fail("half offered after the last CTU");
        if (hold_left == 0) phase = P_END;
        else hold_left--;
      end else if (sum_wait > 0) begin
        fail("summary dropped before job_clear");
      end else if (quiet_cycles++ > SUM_LAT) begin
        fail("no summary after the last map beat");
        phase = P_END;
      end
    end

    // a stopped unit is idle soon after its inputs fall quiet
    if (phase == P_STOPPED) begin
      if (done_valid || ir_valid) quiet_cycles = 0;
      else quiet_cycles++;
      if (quiet_cycles > IDLE_LAT) begin
        if (!idle) fail("stopped unit not idle after its inputs fell quiet");
        if (ctu_pending) fail("CTU offer not taken while stopped");
        if (search_pool.size() == 0 || quiet_cycles > IDLE_LAT + 20) phase = P_END;
      end
    end
  endtask

  // Reset in the middle of a job: outputs are quiet while rst_n is low
  task automatic reset_pulse();
    rst_n = 1'b0;
    ctu_valid = 1'b0;
    done_valid = 1'b0;
    ir_valid = 1'b0;
    job_stop = 1'b0;
    repeat (3) begin
      #1;
      if (mw_valid !== 1'b0 || ia_valid !== 1'b0 || ctu_ready !== 1'b0 || ir_ready !== 1'b0)
        fail("valid or ready high while rst_n is low");
      @(negedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    job_cycle++;
    if (cycle > WATCHDOG || cycle - last_progress > STALL_MAX) begin
      $display("TEST FAILED");
      $error("no progress at cycle %0d (phase %0d, beat %0d of %0d)", cycle, phase, beat_pos,
             exp_data.size());
      $finish;
    end
    if (kind == K_RESET && phase == P_RUN && job_cycle >= reset_at) begin
      reset_pulse();
      phase = P_END;
    end else begin
      drive_inputs();
      #1;
      check_and_update();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int jobs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 40;
    void'($urandom(seed));

    job_clear      = 1'b0;
    job_stop       = 1'b0;
    prm_refs       = '0;
    prm_low_width  = '0;
    prm_low_height = '0;
    prm_tag        = '0;
    ctu_valid      = 1'b0;
    ctu_nrec       = '0;
    done_valid     = 1'b0;
    done_half      = 1'b0;
    done_index     = '0;
    done_block_x   = '0;
    done_block_y   = '0;
    done_ref       = 1'b0;
    done_mv_x      = '0;
    done_mv_y      = '0;
    done_sad       = '0;
    done_cost      = '0;
    done_flags     = '0;
    done_pmv_x     = '0;
    done_pmv_y     = '0;
    ia_ready       = 1'b0;
    ir_valid       = 1'b0;
    ir_half        = 1'b0;
    ir_index       = '0;
    ir_cost        = '0;
    ir_mode        = '0;
    mw_ready       = 1'b0;
    burst_left     = 0;

    repeat (3) begin
      @(negedge clk);
      if (mw_valid !== 1'b0 || ia_valid !== 1'b0 || ctu_ready !== 1'b0 || ir_ready !== 1'b0)
        fail("valid or ready high while rst_n is low");
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (!idle) fail("unit not idle after reset");

    for (int job = 0; job < jobs; job++) begin
      plan_job(job);
      while (phase != P_END) step();
      ctu_valid  = 1'b0;
      done_valid = 1'b0;
      ir_valid   = 1'b0;
      mw_ready   = 1'b0;
      repeat ($urandom_range(
          0, 3
      )) begin
        @(negedge clk);
        cycle++;
      end
    end

    $display(
        "tb_la_results: %0d cycles, %0d jobs (refs 0/1/2: %0d/%0d/%0d), %0d summaries, %0d stops, %0d resets",
        cycle, jobs, jobs_refs[0], jobs_refs[1], jobs_refs[2], summaries, stops, resets);
    $display(
        "tb_la_results: %0d beats, %0d entries, %0d lone entries, best ref0/ref1/intra %0d/%0d/%0d",
        beats_checked, entries_checked, lone_beats, best_seen[0], best_seen[1], best_seen[2]);
    $display("tb_la_results: ties all three %0d, ref0-ref1 %0d, ref1-intra %0d, ref0-intra %0d",
             ties_all, ties_r0_r1, ties_r1_i, ties_r0_i);
    $display(
        "tb_la_results: allocation stalls %0d, intra offer waits %0d, intra result waits %0d, back-to-back results %0d, results of both halves pending %0d, out-of-order intra %0d",
        alloc_stalls, intra_stalls, ir_stalls, done_runs, both_halves_results, mixed_order);
    $display(
        "tb_la_results: %0d jobs with short map rows, %0d with a partial block row, %0d offers taken while stopped",
        short_cols, short_rows, stop_offers);

    if (alloc_stalls == 0) fail("allocation never stalled on two held halves");
    if (ir_stalls == 0) fail("an intra result never waited");
    if (ties_all == 0 || ties_r1_i == 0 || ties_r0_i == 0 || ties_r0_r1 == 0)
      fail("a tie case never occurred");
    if (lone_beats == 0) fail("no lone entry beat");
    if (done_runs == 0) fail("no back-to-back search results");
    for (int r = 0; r < 3; r++)
    if (jobs_refs[r] == 0) fail($sformatf("no job with %0d references", r));
    if (summaries == 0) fail("no summary");

    if (errors == 0 && entries_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
