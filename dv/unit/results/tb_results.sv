// =============================================================================
// tb_results.sv : results unit testbench with record and trailer model
// =============================================================================
`include "kme_defs.vh"

module tb_results;

  localparam MAX_CTU = 16;
  localparam DEPTH = 128;
  localparam JOB_N = 48;
  localparam WATCHDOG = 400000;
  localparam STALL_MAX = 20000;

  // A record finished this many cycles ago must be on the stream. Its bank
  // write can wait a cycle behind a read, and the read, the read data and
  // the output beat take one cycle each.
  localparam BUBBLE_LAT = 5;
  localparam FULL_RATE_JOB = 9;

  // Finish rates
  localparam R_PERCENT = 0;
  localparam R_BURST = 1;

  // Job kinds
  localparam K_DONE = 0;
  localparam K_ABORT = 1;
  localparam K_ERROR = 2;
  localparam K_FLUSH = 3;
  localparam K_RESET = 4;

  // Phases of a job
  localparam P_CLEAR = 0;
  localparam P_RUN = 1;
  localparam P_WAIT = 2;
  localparam P_TRAILER = 3;
  localparam P_SENT = 4;
  localparam P_RESET = 5;
  localparam P_END = 6;

  // Status codes as the interface document lists them
  localparam ST_DONE = 0;
  localparam ST_ERROR = 1;
  localparam ST_ABORTED = 2;
  localparam ST_FLUSHED = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                         job_clear;
  reg  [                15:0] prm_tag;
  reg  [                 1:0] prm_block;
  reg                         ctu_valid;
  wire                        ctu_ready;
  reg  [    `KME_REC_IDX_W:0] ctu_nrec;
  reg                         done_valid;
  reg                         done_half;
  reg  [  `KME_REC_IDX_W-1:0] done_index;
  reg  [                11:0] done_block_x;
  reg  [                11:0] done_block_y;
  reg                         done_ref;
  reg  [     `KME_MV_X_W-1:0] done_mv_x;
  reg  [     `KME_MV_Y_W-1:0] done_mv_y;
  reg  [      `KME_SAD_W-1:0] done_sad;
  reg  [     `KME_COST_W-1:0] done_cost;
  reg  [     `KME_FLAG_W-1:0] done_flags;
  reg  [     `KME_MV_X_W-1:0] done_pmv_x;
  reg  [     `KME_MV_Y_W-1:0] done_pmv_y;
  reg                         trl_valid;
  wire                        trl_ready;
  reg  [                15:0] trl_tag;
  reg  [   `KME_STATUS_W-1:0] trl_status;
  wire                        trl_sent;
  wire                        m_axis_tvalid;
  reg                         m_axis_tready;
  wire [`KME_AXIS_DATA_W-1:0] m_axis_tdata;
  wire                        m_axis_tlast;
  wire                        idle;

  kme_results u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .prm_tag      (prm_tag),
      .prm_block    (prm_block),
      .ctu_valid    (ctu_valid),
      .ctu_ready    (ctu_ready),
      .ctu_nrec     (ctu_nrec),
      .done_valid   (done_valid),
      .done_half    (done_half),
      .done_index   (done_index),
      .done_block_x (done_block_x),
      .done_block_y (done_block_y),
      .done_ref     (done_ref),
      .done_mv_x    (done_mv_x),
      .done_mv_y    (done_mv_y),
      .done_sad     (done_sad),
      .done_cost    (done_cost),
      .done_flags   (done_flags),
      .done_pmv_x   (done_pmv_x),
      .done_pmv_y   (done_pmv_y),
      .trl_valid    (trl_valid),
      .trl_ready    (trl_ready),
      .trl_tag      (trl_tag),
      .trl_status   (trl_status),
      .trl_sent     (trl_sent),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .idle         (idle)
  );

  // ---------------------------------------------------------------------------
  // Job plan
  // ---------------------------------------------------------------------------
  int                  job_now;
  int                  kind;
  int                  phase;
  int                  ctu_n;
  int                  nrec                      [MAX_CTU];
  bit          [ 11:0] rec_bx                    [MAX_CTU] [DEPTH];
  bit          [ 11:0] rec_by                    [MAX_CTU] [DEPTH];
  bit                  rec_ref                   [MAX_CTU] [DEPTH];
  bit          [  7:0] rec_mvx                   [MAX_CTU] [DEPTH];
  bit          [  6:0] rec_mvy                   [MAX_CTU] [DEPTH];
  bit          [ 21:0] rec_sad                   [MAX_CTU] [DEPTH];
  bit          [ 22:0] rec_cost                  [MAX_CTU] [DEPTH];
  bit          [  2:0] rec_flags                 [MAX_CTU] [DEPTH];
  bit          [  7:0] rec_pmvx                  [MAX_CTU] [DEPTH];
  bit          [  6:0] rec_pmvy                  [MAX_CTU] [DEPTH];
  bit                  written                   [MAX_CTU] [DEPTH];
  int unsigned         finished_at               [MAX_CTU] [DEPTH];
  int                  first_seq                 [MAX_CTU];
  int                  order                     [MAX_CTU] [DEPTH];
  int                  order_len                 [MAX_CTU];
  int                  order_pos                 [MAX_CTU];

  int                  ready_mode;
  int                  rate_mode;
  int                  burst_left;
  int                  gap_left;
  int                  write_pct;
  int                  keep_pct;
  int                  stop_at;
  int                  reset_at;
  int                  wait_left;
  int                  flush_left;
  int                  job_cycle;
  int                  stall_run;
  int                  job_status;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  int                  alloc_k;
  int                  held;
  bit                  closed;
  bit                  stop;
  int                  exp_k;
  int                  exp_i;
  int                  sent_job;
  bit                  trailer_due;
  int                  trailer_status;
  int                  trailer_tag;
  int                  trailer_count;
  bit                  stall_prev;
  int                  done_k;
  int                  done_i;
  bit                  ctu_taken;
  bit                  trl_taken;
  bit                  clear_taken;
  bit          [127:0] data_prev;
  bit                  last_prev;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  int unsigned         cycle = 0;
  int unsigned         errors = 0;
  int unsigned         records_checked = 0;
  int unsigned         trailers_checked          [      4];
  int unsigned         blocked_full = 0;
  int unsigned         dropped_records = 0;
  int unsigned         zero_count_aborts = 0;
  int unsigned         nrec_128 = 0;
  int unsigned         stalls = 0;
  int unsigned         resets = 0;
  int unsigned         last_progress = 0;
  int unsigned         bubbles_burst = 0;
  int unsigned         bubbles_percent = 0;
  int unsigned         beat_run = 0;
  int unsigned         longest_run = 0;
  int unsigned         full_rate_run = 0;
  int unsigned         finishes_in_run = 0;
  int unsigned         finishes_on_read_bank = 0;
  int unsigned         full_rate_finishes = 0;
  int unsigned         full_rate_read_bank = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------
  // Expected beats, bit positions from the interface document
  // ---------------------------------------------------------------------------
  function automatic bit [127:0] record_beat(input int k, input int i);
    bit [127:0] beat;
    beat          = '0;
    beat[1:0]     = 2'd1;
    beat[2]       = rec_ref[k][i];
    beat[4:3]     = prm_block;
    beat[5]       = rec_flags[k][i][`KME_FLAG_CAP];
    beat[6]       = rec_flags[k][i][`KME_FLAG_EDGE];
    beat[7]       = rec_flags[k][i][`KME_FLAG_EARLY];
    beat[31:16]   = prm_tag;
    beat[43:32]   = rec_bx[k][i];
    beat[55:44]   = rec_by[k][i];
    beat[63:56]   = rec_mvx[k][i];
    beat[71:64]   = {rec_mvy[k][i][6], rec_mvy[k][i]};
    beat[93:72]   = rec_sad[k][i];
    beat[118:96]  = rec_cost[k][i];
    beat[127:120] = rec_pmvx[k][i];
    beat[14:8]    = rec_pmvy[k][i];
    return beat;
  endfunction

  function automatic bit [127:0] trailer_beat(input int status, input int tag, input int count);
    bit [127:0] beat;
    beat        = '0;
    beat[1:0]   = 2'd2;
    beat[9:8]   = status[1:0];
    beat[31:16] = tag[15:0];
    beat[63:32] = count;
    return beat;
  endfunction

  // Records of the allocated CTUs that are written without a gap before them
  function automatic int written_prefix();
    int length;
    length = 0;
    for (int k = 0; k < alloc_k; k++) begin
      for (int i = 0; i < nrec[k]; i++) begin
        if (!written[k][i]) return length;
        length++;
      end
    end
    return length;
  endfunction

  function automatic int written_count(input int k);
    int count;
    count = 0;
    for (int i = 0; i < nrec[k]; i++) if (written[k][i]) count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Job set-up
  // ---------------------------------------------------------------------------
  function automatic int pick_nrec(input int style);
    int roll;
    roll = $urandom_range(0, 99);
    if (style == 1) return DEPTH;
    if (style == 2) return 1;
    if (roll < 60) return $urandom_range(1, 32);
    if (roll < 80) return DEPTH;
    return $urandom_range(1, 4);
  endfunction

  task automatic plan_job(input int job);
    int style;
    int roll;

    job_now = job;

    // the first jobs are directed, the rest random
    case (job)
      0: begin
        kind  = K_DONE;
        style = 0;
        ctu_n = 6;
      end
      1: begin
        kind  = K_DONE;
        style = 1;
        ctu_n = 5;
      end
      2: begin
        kind  = K_ABORT;
        style = 0;
        ctu_n = 10;
      end
      3: begin
        kind  = K_ERROR;
        style = 0;
        ctu_n = 8;
      end
      4: begin
        kind  = K_FLUSH;
        style = 0;
        ctu_n = 0;
      end
      5: begin
        kind  = K_DONE;
        style = 2;
        ctu_n = 16;
      end
      6: begin
        kind  = K_ABORT;
        style = 1;
        ctu_n = 6;
      end
      7: begin
        kind  = K_ERROR;
        style = 2;
        ctu_n = 12;
      end
      8: begin
        kind  = K_RESET;
        style = 0;
        ctu_n = 8;
      end
      FULL_RATE_JOB: begin
        kind  = K_DONE;
        style = 1;
        ctu_n = 6;
      end
      default: begin
        roll = $urandom_range(0, 99);
        kind = (roll < 40) ? K_DONE : (roll < 65) ? K_ABORT : (roll < 85) ? K_ERROR :
               (roll < 93) ? K_FLUSH : K_RESET;
        style = ($urandom_range(0, 5) == 0) ? $urandom_range(1, 2) : 0;
        ctu_n = $urandom_range(1, MAX_CTU);
      end
    endcase

    for (int k = 0; k < ctu_n; k++) begin
      nrec[k] = pick_nrec(style);
      first_seq[k] = (k == 0) ? 0 : first_seq[k-1] + nrec[k-1];
      if (nrec[k] == DEPTH) nrec_128++;
      for (int i = 0; i < nrec[k]; i++) begin
        rec_bx[k][i]    = 12'($urandom);
        rec_by[k][i]    = 12'($urandom);
        rec_ref[k][i]   = 1'($urandom);
        rec_mvx[k][i]   = 8'($urandom);
        rec_mvy[k][i]   = 7'($urandom);
        rec_sad[k][i]   = 22'($urandom);
        rec_cost[k][i]  = 23'($urandom);
        rec_flags[k][i] = 3'($urandom);
        rec_pmvx[k][i]  = 8'($urandom);
        rec_pmvy[k][i]  = 7'($urandom);
        written[k][i]   = 1'b0;
        order[k][i]     = i;
      end
      // completion order, a random permutation, or in the full-rate job even
      // indices before odd ones so that finishes meet the bank being read
      if (job == FULL_RATE_JOB && k > 0) begin
        for (int i = 0; i < nrec[k]; i++)
        order[k][i] = (i < (nrec[k] + 1) / 2) ? 2 * i : 2 * (i - (nrec[k] + 1) / 2) + 1;
      end else begin
        for (int i = nrec[k] - 1; i > 0; i--) begin
          int j, t;
          j = $urandom_range(0, i);
          t = order[k][i];
          order[k][i] = order[k][j];
          order[k][j] = t;
        end
      end
      order_len[k] = nrec[k];
      order_pos[k] = 0;
    end

    case ($urandom_range(
        0, 3
    ))
      0: ready_mode = 0;
      1: ready_mode = 1;
      2: ready_mode = 2;
      default: ready_mode = 3;
    endcase
    if (job == 1) ready_mode = 0;
    if (job == 5) ready_mode = 3;
    if (job == FULL_RATE_JOB) ready_mode = 4;

    // Bursts of up to four finishes, as four contexts give, or a percentage
    // of cycles, which can be one finish every cycle
    rate_mode  = (job == FULL_RATE_JOB || $urandom_range(0, 2) == 0) ? R_BURST : R_PERCENT;
    burst_left = 0;
    gap_left   = 0;
    case ($urandom_range(
        0, 2
    ))
      0: write_pct = 100;
      1: write_pct = 50;
      default: write_pct = 15;
    endcase

    // Abort and error jobs stop somewhere in the job; 0 keeps no
    // outstanding completion, 100 keeps them all so no gap is left.
    keep_pct = (job == 6) ? 100 : (job == 3) ? 0 : $urandom_range(0, 2) * 50;
    stop_at = (job == 3) ? 0 : $urandom_range(0, 60 * ctu_n);
    reset_at = $urandom_range(5, 40 * ctu_n + 5);
    job_status = (kind == K_DONE) ? ST_DONE : (kind == K_ABORT) ? ST_ABORTED :
                 (kind == K_ERROR) ? ST_ERROR : ST_FLUSHED;
    flush_left = (kind == K_ABORT || kind == K_ERROR) ? $urandom_range(0, 2) : 0;
    if (job == 2) flush_left = 2;
    phase     = (kind == K_FLUSH) ? P_TRAILER : P_CLEAR;
    job_cycle = 0;
    stop      = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle drive
  // ---------------------------------------------------------------------------
  function automatic bit next_ready_value();
    case (ready_mode)
      0: return 1'b1;
      1: return $urandom_range(0, 99) < 70;
      2: return $urandom_range(0, 99) < 30;
      // held low until the first CTU and part of the second have finished,
      // then always ready, so the stream runs back to back under finishes
      4: return alloc_k > 1 && written_count(0) == nrec[0] && written_count(1) >= 16;
      default: begin
        // long stalls alternating with open runs
        if (stall_run > 0) begin
          stall_run--;
          return 1'b0;
        end
        if ($urandom_range(0, 19) == 0) stall_run = $urandom_range(5, 60);
        return 1'b1;
      end
    endcase
  endfunction

  // Stops the job: no new CTU request, and each outstanding completion of an
  // allocated CTU is kept with keep_pct percent, so gaps stay behind.
  task automatic stop_job();
    stop = 1'b1;
    for (int k = 0; k < ctu_n; k++) begin
      int kept;
      kept = 0;
      if (k < alloc_k) begin
        for (int p = order_pos[k]; p < order_len[k]; p++) begin
          if ($urandom_range(0, 99) < keep_pct) begin
            order[k][order_pos[k]+kept] = order[k][p];
            kept++;
          end
        end
      end
      order_len[k] = order_pos[k] + kept;
    end
  endtask

  function automatic bit writes_left();
    for (int k = exp_k; k < alloc_k; k++) if (order_pos[k] < order_len[k]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit finish_now();
    if (rate_mode == R_PERCENT) return $urandom_range(0, 99) < write_pct;
    if (burst_left > 0) begin
      burst_left--;
      return 1'b1;
    end
    if (gap_left > 0) begin
      gap_left--;
      return 1'b0;
    end
    burst_left = (job_now == FULL_RATE_JOB) ? 3 : $urandom_range(0, 3);
    gap_left   = (job_now == FULL_RATE_JOB) ? 8 : $urandom_range(8, 16);
    return 1'b1;
  endfunction

  task automatic drive_inputs();
    // requests accepted at the last edge fall now
    if (ctu_taken || clear_taken) ctu_valid = 1'b0;
    if (trl_taken) trl_valid = 1'b0;
    ctu_taken = 1'b0;
    trl_taken = 1'b0;
    clear_taken = 1'b0;

    job_clear = 1'b0;
    done_valid = 1'b0;
    done_half = 1'($urandom);
    done_index = 7'($urandom);
    m_axis_tready = next_ready_value();

    case (phase)
      P_CLEAR: begin
        if (held == 0 && !m_axis_tvalid) begin
          job_clear = 1'b1;
          prm_tag   = 16'($urandom);
          prm_block = 2'($urandom);
        end
      end
      P_RUN: begin
        if (kind != K_DONE && kind != K_RESET && !stop && job_cycle >= stop_at) stop_job();

        // CTU request, held once raised
        if (!ctu_valid && !stop && alloc_k < ctu_n && $urandom_range(0, 4) != 0) begin
          ctu_valid = 1'b1;
          ctu_nrec  = 8'(nrec[alloc_k]);
        end

        // one completion of a held CTU
        if (finish_now()) begin
          int k;
          k = (alloc_k - exp_k > 1 && $urandom_range(0, 1) != 0) ? exp_k + 1 : exp_k;
          if (job_now == FULL_RATE_JOB)
            k = (order_pos[exp_k] < order_len[exp_k]) ? exp_k : exp_k + 1;
          if (k < alloc_k && order_pos[k] < order_len[k]) begin
            int i;
            i            = order[k][order_pos[k]];
            done_k       = k;
            done_i       = i;
            done_valid   = 1'b1;
            done_half    = k[0];
            done_index   = 7'(i);
            done_block_x = rec_bx[k][i];
            done_block_y = rec_by[k][i];
            done_ref     = rec_ref[k][i];
            done_mv_x    = rec_mvx[k][i];
            done_mv_y    = rec_mvy[k][i];
            done_sad     = rec_sad[k][i];
            done_cost    = rec_cost[k][i];
            done_flags   = rec_flags[k][i];
            done_pmv_x   = rec_pmvx[k][i];
            done_pmv_y   = rec_pmvy[k][i];
          end
        end
      end
      P_TRAILER: begin
        if (!trl_valid) begin
          trl_valid  = 1'b1;
          trl_tag    = 16'($urandom);
          trl_status = 2'(job_status);
        end
      end
      default: ;
    endcase

    if (!done_valid) begin
      done_block_x = 12'($urandom);
      done_sad     = 22'($urandom);
      done_pmv_x   = 8'($urandom);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle check and model update
  // ---------------------------------------------------------------------------
  task automatic check_and_update();
    bit ctu_fire, trl_fire, taken;
    bit expect_ready;

    // outputs against the state held since the last edge
    expect_ready = !closed && !trl_valid && held < 2;
    if (ctu_ready !== expect_ready)
      fail($sformatf(
           "ctu_ready %b, expected %b (held %0d, closed %b)", ctu_ready, expect_ready, held, closed
           ));
    if (idle !== (held == 0 && !m_axis_tvalid))
      fail($sformatf("idle %b with %0d halves held, tvalid %b", idle, held, m_axis_tvalid));
    if (ctu_valid && !ctu_ready && held == 2) blocked_full++;

    if (stall_prev) begin
      if (!m_axis_tvalid) fail("tvalid dropped before tready");
      else if (m_axis_tdata !== data_prev || m_axis_tlast !== last_prev)
        fail("beat changed while stalled");
    end
    taken = m_axis_tvalid && m_axis_tready;
    if (trl_sent !== (taken && m_axis_tlast)) fail("trl_sent differs from trailer acceptance");

    // Stream bubble: no beat although the next record in order finished
    // long enough ago
    if (!m_axis_tvalid && exp_k < alloc_k && written[exp_k][exp_i] &&
        cycle - finished_at[exp_k][exp_i] >= BUBBLE_LAT) begin
      if (rate_mode == R_BURST) begin
        bubbles_burst++;
        fail(
            $sformatf(
            "no beat, record %0d.%0d finished at cycle %0d", exp_k, exp_i, finished_at[exp_k][exp_i]
            ));
      end else begin
        bubbles_percent++;
      end
    end

    // Back-to-back record beats and the finishes that meet them
    if (taken && !m_axis_tlast) begin
      beat_run++;
      if (beat_run > longest_run) longest_run = beat_run;
      if (done_valid) begin
        finishes_in_run++;
        if (((first_seq[done_k] + done_i) % 2) == ((first_seq[exp_k] + exp_i) % 2))
          finishes_on_read_bank++;
      end
      if (ready_mode == 4 && beat_run > full_rate_run) begin
        full_rate_run       = beat_run;
        full_rate_finishes  = finishes_in_run;
        full_rate_read_bank = finishes_on_read_bank;
      end
    end else begin
      beat_run = 0;
      finishes_in_run = 0;
      finishes_on_read_bank = 0;
    end
    if (m_axis_tvalid && !m_axis_tready) stalls++;
    stall_prev = m_axis_tvalid && !m_axis_tready;
    data_prev  = m_axis_tdata;
    last_prev  = m_axis_tlast;

    ctu_fire   = ctu_valid && ctu_ready;
    trl_fire   = trl_valid && trl_ready;

    // beat taken by the sink
    if (taken) begin
      last_progress = cycle;
      if (m_axis_tlast) begin
        if (!trailer_due) begin
          fail("trailer without a command");
        end else begin
          bit [127:0] expected;
          expected = trailer_beat(trailer_status, trailer_tag, trailer_count);
          if (m_axis_tdata !== expected)
            fail($sformatf("trailer %h, expected %h", m_axis_tdata, expected));
          trailers_checked[trailer_status]++;
          trailer_due = 1'b0;
          if (phase == P_SENT) begin
            if (flush_left > 0) begin
              flush_left--;
              job_status = ST_FLUSHED;
              phase = P_TRAILER;
            end else begin
              phase = P_END;
            end
          end
        end
      end else if (trailer_due || exp_k >= alloc_k) begin
        fail("record beat with no record outstanding");
      end else begin
        bit [127:0] expected;
        expected = record_beat(exp_k, exp_i);
        if (!written[exp_k][exp_i])
          fail($sformatf("record %0d.%0d sent before it was written", exp_k, exp_i));
        if (m_axis_tdata !== expected)
          fail($sformatf("record %0d.%0d is %h, expected %h", exp_k, exp_i, m_axis_tdata, expected
               ));
        records_checked++;
        sent_job++;
        exp_i++;
        if (exp_i == nrec[exp_k]) begin
          exp_i = 0;
          exp_k++;
          held--;
        end
      end
    end

    // completion
    if (done_valid) begin
      written[done_k][done_i] = 1'b1;
      finished_at[done_k][done_i] = cycle;
      order_pos[done_k]++;
      last_progress = cycle;
    end

    // allocation
    if (ctu_fire) begin
      alloc_k++;
      held++;
      ctu_taken = 1'b1;
      last_progress = cycle;
    end

    // trailer command
    if (trl_fire) begin
      int prefix;
      if (phase != P_TRAILER) fail("trailer command accepted outside the trailer phase");
      prefix = (trl_status == ST_FLUSHED) ? 0 : written_prefix();
      if (trl_status != ST_FLUSHED && sent_job != prefix)
        fail($sformatf(
             "trailer accepted after %0d records, %0d were ready in order", sent_job, prefix));
      if (trl_status == ST_ABORTED || trl_status == ST_ERROR) begin
        for (int k = 0; k < alloc_k; k++)
        for (int i = 0; i < nrec[k]; i++) if (written[k][i]) dropped_records++;
        dropped_records -= sent_job;
        if (sent_job == 0) zero_count_aborts++;
      end
      trailer_due    = 1'b1;
      trailer_status = int'(trl_status);
      trailer_tag    = int'(trl_tag);
      trailer_count  = (trl_status == ST_FLUSHED) ? 0 : sent_job;
      trl_taken      = 1'b1;
      held           = 0;
      closed         = 1'b1;
      phase          = P_SENT;
      last_progress  = cycle;
    end

    // job clear
    if (job_clear) begin
      clear_taken = 1'b1;
      alloc_k  = 0;
      exp_k    = 0;
      exp_i    = 0;
      sent_job = 0;
      closed   = 1'b0;
      phase    = P_RUN;
    end

    // phase changes of the running job
    job_cycle++;
    case (phase)
      P_RUN: begin
        if (kind == K_RESET && job_cycle >= reset_at) begin
          phase = P_RESET;
        end else if (kind == K_DONE && alloc_k == ctu_n && !writes_left()) begin
          wait_left = $urandom_range(0, 10);
          phase = P_WAIT;
        end else if (stop && !ctu_valid && !writes_left()) begin
          wait_left = $urandom_range(0, 10);
          phase = P_WAIT;
        end else if (stop && ctu_valid && !writes_left() && held == 2) begin
          // the waiting request can only go after the trailer, so the
          // command comes with the request still raised
          wait_left = $urandom_range(0, 10);
          phase = P_WAIT;
        end
      end
      P_WAIT: begin
        if (wait_left == 0) phase = P_TRAILER;
        else wait_left--;
      end
      default: ;
    endcase
  endtask

  // Reset in the middle of a job: outputs must be quiet while rst_n is low,
  // and the unit starts again empty.
  task automatic reset_pulse();
    rst_n = 1'b0;
    ctu_valid = 1'b0;
    trl_valid = 1'b0;
    done_valid = 1'b0;
    job_clear = 1'b0;
    #1;
    if (m_axis_tvalid !== 1'b0) fail("tvalid high while rst_n is low");
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (m_axis_tvalid !== 1'b0) fail("tvalid high while rst_n is low");
    end
    rst_n = 1'b1;
    held = 0;
    closed = 1'b0;
    alloc_k = 0;
    exp_k = 0;
    exp_i = 0;
    sent_job = 0;
    trailer_due = 1'b0;
    stall_prev = 1'b0;
    ctu_taken = 1'b0;
    trl_taken = 1'b0;
    clear_taken = 1'b0;
    resets++;
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG || cycle - last_progress > STALL_MAX) begin
      $display("TEST FAILED");
      $error("no progress at cycle %0d (phase %0d, kind %0d)", cycle, phase, kind);
      $finish;
    end
    if (phase == P_RESET) begin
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
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    job_clear     = 1'b0;
    prm_tag       = '0;
    prm_block     = '0;
    ctu_valid     = 1'b0;
    ctu_nrec      = '0;
    done_valid    = 1'b0;
    trl_valid     = 1'b0;
    trl_tag       = '0;
    trl_status    = '0;
    m_axis_tready = 1'b0;
    held          = 0;
    closed        = 1'b0;
    alloc_k       = 0;
    exp_k         = 0;
    exp_i         = 0;
    sent_job      = 0;
    trailer_due   = 1'b0;
    stall_prev    = 1'b0;
    stall_run     = 0;
    ctu_taken     = 1'b0;
    trl_taken     = 1'b0;
    clear_taken   = 1'b0;

    repeat (3) begin
      @(negedge clk);
      if (m_axis_tvalid !== 1'b0) fail("tvalid high while rst_n is low");
    end
    rst_n = 1'b1;

    for (int job = 0; job < JOB_N; job++) begin
      plan_job(job);
      while (phase != P_END) step();
    end
    repeat (20) step();

    $display(
        "tb_results: %0d cycles, %0d records, trailers done %0d error %0d aborted %0d flushed %0d",
        cycle, records_checked, trailers_checked[0], trailers_checked[1], trailers_checked[2],
        trailers_checked[3]);
    $display(
        "tb_results: %0d cycles blocked on two held halves, %0d records dropped after gaps, %0d empty aborts, %0d CTUs of 128, %0d stalled cycles, %0d resets",
        blocked_full, dropped_records, zero_count_aborts, nrec_128, stalls, resets);

    $display(
        "tb_results: longest beat run %0d, full-rate job run %0d with %0d finishes, %0d aimed at the bank under read, %0d bubbles at one finish per cycle",
        longest_run, full_rate_run, full_rate_finishes, full_rate_read_bank, bubbles_percent);

    if (blocked_full == 0) fail("allocation never blocked on two held halves");
    if (full_rate_run < DEPTH) fail("full-rate job did not stream a whole CTU back to back");
    if (full_rate_finishes < 30) fail("too few finishes during the full-rate run");
    if (full_rate_read_bank == 0) fail("no finish aimed at the bank under read in the run");
    if (dropped_records == 0) fail("no record was dropped after a gap");
    if (zero_count_aborts == 0) fail("no abort with zero records");
    for (int s = 0; s < 4; s++)
    if (trailers_checked[s] == 0) fail($sformatf("no trailer of status %0d", s));

    if (errors == 0 && records_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
