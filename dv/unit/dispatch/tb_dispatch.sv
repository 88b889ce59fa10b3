// =============================================================================
// tb_dispatch.sv : dependency dispatch unit test with its own model
// =============================================================================
`include "kme_defs.vh"

module tb_dispatch;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                        rst_n;
  logic                        job_clear;
  logic                        job_stop;
  logic [                 1:0] prm_block;
  logic                        prm_two_ref;
  logic                        prm_spatial;
  logic [                 1:0] ctu_start;
  logic [                 1:0] ctu_open;
  logic [                 1:0] ctu_chain;
  logic                        ctu_head;
  logic [                 7:0] ctu_cols;
  logic [                 7:0] ctu_rows;
  logic [2*`KME_CTU_IDX_W-1:0] ctu_col;
  logic [2*`KME_CTU_IDX_W-1:0] ctu_row;
  logic [                 3:0] ctu_slot;
  logic                        dsp_valid;
  logic                        dsp_take;
  logic [                11:0] dsp_block_x;
  logic [                11:0] dsp_block_y;
  logic                        dsp_ref;
  logic [  `KME_REC_IDX_W-1:0] dsp_index;
  logic                        dsp_half;
  logic [                 1:0] dsp_slot;
  logic                        fin_valid;
  logic                        fin_half;
  logic [                 2:0] fin_brow;
  logic [                 2:0] fin_bcol;
  logic                        fin_ref;
  logic [                 1:0] all_sent;
  logic [                 1:0] quiet;
  logic                        take_enable;

  assign dsp_take = dsp_valid && take_enable;

  kme_search_dispatch dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_clear  (job_clear),
      .job_stop   (job_stop),
      .prm_block  (prm_block),
      .prm_two_ref(prm_two_ref),
      .prm_spatial(prm_spatial),
      .ctu_start  (ctu_start),
      .ctu_open   (ctu_open),
      .ctu_chain  (ctu_chain),
      .ctu_head   (ctu_head),
      .ctu_cols   (ctu_cols),
      .ctu_rows   (ctu_rows),
      .ctu_col    (ctu_col),
      .ctu_row    (ctu_row),
      .ctu_slot   (ctu_slot),
      .dsp_valid  (dsp_valid),
      .dsp_take   (dsp_take),
      .dsp_block_x(dsp_block_x),
      .dsp_block_y(dsp_block_y),
      .dsp_ref    (dsp_ref),
      .dsp_index  (dsp_index),
      .dsp_half   (dsp_half),
      .dsp_slot   (dsp_slot),
      .fin_valid  (fin_valid),
      .fin_half   (fin_half),
      .fin_brow   (fin_brow),
      .fin_bcol   (fin_bcol),
      .fin_ref    (fin_ref),
      .all_sent   (all_sent),
      .quiet      (quiet)
  );

  // ---------------------------------------------------------------------------
  // Random numbers and errors
  // ---------------------------------------------------------------------------
  int unsigned rng_state = 32'h1234_5678;
  int          error_count = 0;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(int n);
    return (n <= 1) ? 0 : int'(rnd() % n);
  endfunction

  function automatic int between(int lo, int hi);
    return lo + below(hi - lo + 1);
  endfunction

  function automatic bit chance(int pct);
    return below(100) < pct;
  endfunction

  function automatic void fail(string text);
    error_count++;
    if (error_count <= 20) $display("ERROR: [%0d] %s", cycle, text);
  endfunction

  // ---------------------------------------------------------------------------
  // Job, picture and search state
  // ---------------------------------------------------------------------------
  int W;
  int H;
  int TWO_REF;
  int SPATIAL;
  int cols;
  int rows;
  int nctu;
  int bcols;
  int brows;
  int nref;
  int N = 16;

  // Pressure, percent of cycles
  int take_pct;
  int open_pct;
  int report_delay;
  int retire_pct;
  int start_pct;

  int cycle;
  int head_k;
  int next_k;
  bit stopped;
  int stop_at;
  int open_at          [];
  bit opened           [];
  int sent_count       [];
  int sent_cycle       [2 ] [];
  int report_cycle     [2 ] [];
  int due_block        [$ ];
  int due_ref          [$ ];
  int due_cycle        [$ ];

  // The pick register of the design, modelled one cycle behind the
  // earliest ready search
  bit model_valid;
  int model_pick       [5 ];
  bit last_any;
  int last_pick        [5 ];

  // Coverage
  int cover_reorder;
  int cover_tail_first;
  int cover_blocked;
  int cover_chain_wait;

  function automatic int ctu_cols_of(int k);
    int rem = W - 64 * (k % cols);
    return (rem >= 64) ? 64 / N : (rem + N - 1) / N;
  endfunction

  function automatic int ctu_rows_of(int k);
    int rem = H - 64 * (k / cols);
    return (rem >= 64) ? 64 / N : (rem + N - 1) / N;
  endfunction

  function automatic int block_of(int bx, int by);
    return (by / N) * bcols + bx / N;
  endfunction

  function automatic bit reported_before(int r, int bx, int by, int c);
    int rc = report_cycle[r][block_of(bx, by)];
    return rc >= 0 && rc < c;
  endfunction

  // ---------------------------------------------------------------------------
  // Dependency rule, from the availability of the spatial predictors
  // ---------------------------------------------------------------------------
  function automatic bit predictors_reported(int r, int bx, int by, int c);
    bit ok = 1;
    if (bx > 0) ok &= reported_before(r, bx - N, by, c);
    if (by > 0) ok &= reported_before(r, bx, by - N, c);
    if (by > 0 && bx + N < W && !((bx + N) % 64 == 0 && by % 64 != 0))
      ok &= reported_before(r, bx + N, by - N, c);
    return ok;
  endfunction

  // Earliest ready search of the CTUs in flight during cycle c, head first.
  // Returns 0 when none is ready.
  function automatic bit expected_pick(input int c, output int k_out, output int bx_out,
                                       output int by_out, output int r_out, output int index_out);
    for (int k = head_k; k < next_k; k++) begin
      int nc = ctu_cols_of(k);
      int nr = ctu_rows_of(k);
      if (!opened[k] || open_at[k] >= c) continue;
      for (int index = 0; index < nc * nr * nref; index++) begin
        int block = index / nref;
        int r = index % nref;
        int bx = 64 * (k % cols) + N * (block % nc);
        int by = 64 * (k / cols) + N * (block / nc);
        if (sent_cycle[r][block_of(bx, by)] >= 0) continue;
        if (SPATIAL != 0 && !predictors_reported(r, bx, by, c)) continue;
        k_out     = k;
        bx_out    = bx;
        by_out    = by;
        r_out     = r;
        index_out = index;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit ctu_all_sent(int k);
    for (int i = 0; i < ctu_rows_of(k); i++)
    for (int j = 0; j < ctu_cols_of(k); j++)
    for (int r = 0; r < nref; r++)
    if (sent_cycle[r][block_of(64*(k%cols)+N*j, 64*(k/cols)+N*i)] < 0) return 0;
    return 1;
  endfunction

  function automatic bit ctu_quiet(int k, int c);
    for (int i = 0; i < ctu_rows_of(k); i++)
    for (int j = 0; j < ctu_cols_of(k); j++)
    for (int r = 0; r < nref; r++) begin
      int b = block_of(64 * (k % cols) + N * j, 64 * (k / cols) + N * i);
      if (sent_cycle[r][b] >= 0 && !(report_cycle[r][b] >= 0 && report_cycle[r][b] < c)) return 0;
    end
    return 1;
  endfunction

  function automatic bit row_above_retired(int k);
    return (k / cols == 0) || (head_k >= (k / cols) * cols);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle check and stimulus
  // ---------------------------------------------------------------------------
  bit running;
  bit start_cycle[2];

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      take_enable <= 1'b0;
      fin_valid   <= 1'b0;
      ctu_start   <= 2'b00;
      ctu_open    <= 2'b00;
    end else begin
      check_cycle(cycle);
      cycle++;
      drive_cycle();
    end
  end

  task automatic check_cycle(int c);
    int k, bx, by, r, index;
    bit any;

    if (dsp_valid !== (model_valid && !stopped))
      fail($sformatf("dsp_valid %b, expected %b", dsp_valid, model_valid && !stopped));
    if (model_valid && !stopped && dsp_valid) begin
      k     = model_pick[0];
      bx    = model_pick[1];
      by    = model_pick[2];
      r     = model_pick[3];
      index = model_pick[4];
      if (int'(dsp_block_x) != bx || int'(dsp_block_y) != by || int'(dsp_ref) != r ||
          int'(dsp_index) != index || int'(dsp_half) != k % 2 || int'(dsp_slot) != k % 4)
        fail($sformatf(
             "picked (%0d, %0d) ref %0d index %0d half %0d slot %0d, expected (%0d, %0d) ref %0d index %0d of CTU %0d",
             dsp_block_x,
             dsp_block_y,
             dsp_ref,
             dsp_index,
             dsp_half,
             dsp_slot,
             bx,
             by,
             r,
             index,
             k
             ));
    end

    for (int n = head_k; n < next_k; n++) begin
      if (start_cycle[n%2]) continue;
      if (all_sent[n%2] !== ctu_all_sent(n))
        fail($sformatf("CTU %0d all_sent %b, expected %b", n, all_sent[n%2], ctu_all_sent(n)));
      if (quiet[n%2] !== ctu_quiet(n, c))
        fail($sformatf("CTU %0d quiet %b, expected %b", n, quiet[n%2], ctu_quiet(n, c)));
    end

    // Transfer of the pick
    if (dsp_take) begin
      int b = block_of(dsp_block_x, dsp_block_y);
      int rr = dsp_ref;
      k     = model_pick[0];
      index = model_pick[4];
      if (sent_cycle[rr][b] >= 0)
        fail($sformatf("block (%0d, %0d) ref %0d dispatched twice", dsp_block_x, dsp_block_y, rr));
      sent_cycle[rr][b] = c;
      sent_count[k]++;
      if (index != 0 || k != head_k) begin
        // A search handed out while an earlier one of the same CTUs waits
        for (int n = head_k; n <= k; n++)
        for (int i = 0; i < ctu_rows_of(n) * ctu_cols_of(n) * nref; i++) begin
          int blk = i / nref;
          int bb = block_of(
              64 * (n % cols) + N * (blk % ctu_cols_of(
                  n
              )),
              64 * (n / cols) + N * (blk / ctu_cols_of(
                  n))
          );
          if ((n < k || i < index) && sent_cycle[i%nref][bb] < 0) begin
            cover_reorder++;
            if (n < k) cover_tail_first++;
            i = 1 << 20;
            n = 1 << 20;
          end
        end
      end
      due_block.push_back(b);
      due_ref.push_back(rr);
      due_cycle.push_back(c + between(1, report_delay));
    end
    if (dsp_valid && !take_enable) cover_blocked++;

    // The pick register loads only while empty, from the ready vector of the
    // cycle before
    any = expected_pick(c, k, bx, by, r, index);
    if (model_valid) begin
      model_valid = !dsp_take;
    end else begin
      model_valid = last_any;
      model_pick  = last_pick;
    end
    last_any  = any;
    last_pick = '{k, bx, by, r, index};
  endtask

  task automatic drive_cycle();
    int pick = -1;

    if (stop_at >= 0 && !stopped && cycle >= stop_at) begin
      stopped = 1;
      job_stop <= 1'b1;
    end

    // One report per cycle, any due one in any order
    for (int i = 0; i < due_cycle.size(); i++) begin
      if (due_cycle[i] <= cycle && (pick < 0 || chance(30))) pick = i;
    end
    fin_valid <= 1'b0;
    if (pick >= 0) begin
      int b = due_block[pick];
      int r = due_ref[pick];
      int bx = N * (b % bcols);
      int by = N * (b / bcols);
      int k = (by / 64) * cols + bx / 64;
      fin_valid <= 1'b1;
      fin_half  <= 1'(k % 2);
      fin_brow  <= 3'((by % 64) / N);
      fin_bcol  <= 3'((bx % 64) / N);
      fin_ref   <= 1'(r);
      report_cycle[r][b] = cycle;
      due_block.delete(pick);
      due_ref.delete(pick);
      due_cycle.delete(pick);
    end

    // Retire the head once every search has been reported
    start_cycle = '{0, 0};
    if (head_k < next_k && ctu_all_sent(head_k) && ctu_quiet(head_k, cycle) && chance(retire_pct))
      head_k++;

    // Under a stop nothing new starts and the unfinished CTUs are dropped
    if (stopped && head_k < next_k && !ctu_all_sent(head_k) && ctu_quiet(head_k, cycle)) head_k++;

    ctu_start <= 2'b00;
    if (!stopped && next_k < nctu && next_k - head_k < 2 && chance(start_pct)) begin
      int k = next_k;
      int h = k % 2;
      ctu_start[h] <= 1'b1;
      start_cycle[h] = 1;
      ctu_cols[4*h+:4] <= 4'(ctu_cols_of(k));
      ctu_rows[4*h+:4] <= 4'(ctu_rows_of(k));
      ctu_col[6*h+:6]  <= 6'(k % cols);
      ctu_row[6*h+:6]  <= 6'(k / cols);
      ctu_slot[2*h+:2] <= 2'(k % 4);
      opened[k]  = 0;
      open_at[k] = -1;
      next_k++;
    end

    // Opening waits for the row above, as the band of the row does
    for (int k = head_k; k < next_k; k++) begin
      if (!opened[k] && !start_cycle[k%2] && row_above_retired(k) && chance(open_pct)) begin
        opened[k]  = 1;
        open_at[k] = cycle - 1;
      end
      if (!opened[k] && !row_above_retired(k) && k > head_k) cover_chain_wait++;
    end
    for (int h = 0; h < 2; h++) begin
      bit open_h = 0;
      bit chain_h = 0;
      for (int k = head_k; k < next_k; k++) begin
        if (k % 2 == h) begin
          open_h  = opened[k];
          chain_h = (k > head_k) && (k % cols != 0);
        end
      end
      ctu_open[h]  <= open_h;
      ctu_chain[h] <= chain_h;
    end
    ctu_head    <= 1'(head_k % 2);
    take_enable <= chance(take_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Job runner
  // ---------------------------------------------------------------------------
  task automatic run_job(string name, int w, int h, int two_ref, int spatial, int stop_after);
    int limit;
    W           = w;
    H           = h;
    TWO_REF     = two_ref;
    SPATIAL     = spatial;
    nref        = two_ref + 1;
    cols        = (W + 63) / 64;
    rows        = (H + 63) / 64;
    nctu        = cols * rows;
    bcols       = (W + N - 1) / N;
    brows       = (H + N - 1) / N;
    head_k      = 0;
    model_valid = 0;
    last_any    = 0;
    next_k      = 0;
    stopped     = 0;
    stop_at     = stop_after;
    open_at     = new[nctu];
    opened      = new[nctu];
    sent_count  = new[nctu];
    for (int r = 0; r < 2; r++) begin
      sent_cycle[r]   = new[bcols * brows];
      report_cycle[r] = new[bcols * brows];
      for (int i = 0; i < bcols * brows; i++) begin
        sent_cycle[r][i]   = -1;
        report_cycle[r][i] = -1;
      end
    end
    due_block.delete();
    due_ref.delete();
    due_cycle.delete();

    prm_two_ref <= two_ref != 0;
    prm_spatial <= spatial != 0;
    job_stop    <= 1'b0;
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    cycle   = 0;
    running = 1;

    limit   = 2000 + nctu * (64 / N) * (64 / N) * 2 * (report_delay + 20);
    while (head_k < nctu) begin
      @(posedge clk);
      if (stopped && head_k == next_k && due_cycle.size() == 0) break;
      if (cycle > limit) begin
        fail($sformatf("%s: watchdog, %0d of %0d CTUs retired", name, head_k, nctu));
        break;
      end
    end
    repeat (4) @(posedge clk);
    running = 0;
    @(posedge clk);
    if (stop_after < 0) begin
      for (int r = 0; r < nref; r++)
      for (int i = 0; i < bcols * brows; i++) begin
        if (sent_cycle[r][i] < 0)
          fail($sformatf("%s: block %0d ref %0d never dispatched", name, i, r));
      end
    end
    $display("[%0d] %s: %0dx%0d block %0d refs %0d spatial %0d: %0d CTUs, %0d cycles", cycle, name,
             W, H, N, nref, SPATIAL, head_k, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  int pick_w[8] = '{64, 200, 136, 256, 128, 72, 320, 88};
  int pick_h[8] = '{64, 72, 128, 64, 136, 200, 200, 128};

  task automatic set_pressure(int take, int open, int delay, int retire, int start);
    take_pct     = take;
    open_pct     = open;
    report_delay = delay;
    retire_pct   = retire;
    start_pct    = start;
  endtask

  initial begin
    string scenario;
    int    seed;
    int    jobs;
    int    block;

    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 8;
    if (!$value$plusargs("block=%d", block)) block = 1;
    N         = 8 << block;
    prm_block = 2'(block);
    rng_state = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
    if (rng_state == 0) rng_state = 1;

    rst_n       = 1'b0;
    running     = 0;
    job_clear   = 1'b0;
    job_stop    = 1'b0;
    prm_two_ref = 1'b0;
    prm_spatial = 1'b0;
    ctu_chain   = 2'b00;
    ctu_head    = 1'b0;
    ctu_cols    = '0;
    ctu_rows    = '0;
    ctu_col     = '0;
    ctu_row     = '0;
    ctu_slot    = '0;
    fin_half    = 1'b0;
    fin_brow    = 3'd0;
    fin_bcol    = 3'd0;
    fin_ref     = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (scenario)
      "random": begin
        for (int j = 0; j < jobs; j++) begin
          automatic int s = below(8);
          set_pressure(between(20, 100), between(10, 100), between(1, 60), between(20, 100),
                       between(20, 100));
          run_job($sformatf("random %0d", j), pick_w[s], pick_h[s], below(2), chance(75) ? 1 : 0,
                  -1);
        end
      end
      "spatial": begin
        set_pressure(100, 100, 40, 100, 100);
        run_job("fast takes, slow reports", 256, 136, 1, 1, -1);
        set_pressure(30, 20, 8, 30, 30);
        run_job("slow takes, fast reports", 200, 200, 0, 1, -1);
        set_pressure(100, 100, 1, 100, 100);
        run_job("one-cycle reports", 320, 72, 1, 1, -1);
        set_pressure(70, 50, 30, 70, 70);
        run_job("one CTU column", 72, 200, 1, 1, -1);
        if (cover_reorder == 0) fail("no search was handed out ahead of an earlier one");
        // A 64x64 block waits for the older CTU's block of its reference, and
        // the older CTU's other reference is ready no later, so it never falls behind
        if (cover_tail_first == 0 && N < 64)
          fail("no search of the younger CTU went ahead of the older one");
      end
      "flat": begin
        set_pressure(100, 100, 30, 100, 100);
        run_job("no dependencies", 256, 136, 1, 0, -1);
        set_pressure(40, 30, 10, 60, 60);
        run_job("no dependencies, slow", 200, 72, 0, 0, -1);
      end
      "stop": begin
        for (int j = 0; j < jobs; j++) begin
          set_pressure(between(30, 100), between(30, 100), between(1, 40), between(30, 100),
                       between(30, 100));
          run_job($sformatf("stop %0d", j), 256, 136, j % 2, 1, between(5, 400));
        end
        set_pressure(80, 80, 20, 80, 80);
        run_job("after stop", 200, 72, 1, 1, -1);
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    $display(
        "Coverage: %0d out-of-order picks, %0d ahead of the older CTU, %0d held picks, %0d cycles waiting on the row above",
        cover_reorder, cover_tail_first, cover_blocked, cover_chain_wait);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", error_count);
      $display("TEST FAILED");
      $error("dispatch unit test failed");
    end
    $finish;
  end

  initial begin
    #100000000;
    fail("global watchdog");
    $display("TEST FAILED");
    $error("global watchdog");
    $finish;
  end

endmodule
