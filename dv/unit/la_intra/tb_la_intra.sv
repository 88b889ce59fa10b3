// =============================================================================
// tb_la_intra.sv : intra estimate testbench with buffer and results models
// =============================================================================
`include "kme_la_defs.vh"

module tb_la_intra;

  `include "kme_la_model_dpi.svh"

  localparam longint WATCHDOG_CYCLES = 2000000;
  localparam int CB_LATENCY = 3;
  localparam int STOP_DRAIN_LIMIT = 200;

  // Uniform integer from low to high, both included
  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(unsigned'(high - low), 32'd0));
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n = 1'b0;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                            job_clear = 1'b0;
  logic                            job_stop = 1'b0;
  wire                             idle;
  logic                            prm_ten_bit = 1'b0;
  logic [        `KME_WIDTH_W-1:0] prm_low_width = '0;
  logic [       `KME_HEIGHT_W-1:0] prm_low_height = '0;
  logic                            ia_valid = 1'b0;
  wire                             ia_ready;
  logic                            ia_half = 1'b0;
  logic [                     3:0] cb_slot_full = '0;
  wire                             cb_rd_valid;
  logic                            cb_rd_ready = 1'b0;
  wire  [                     1:0] cb_rd_slot;
  wire  [                     1:0] cb_rd_trow;
  wire  [                     1:0] cb_rd_tcol;
  wire  [          `KME_TAG_W-1:0] cb_rd_tag;
  logic                            cb_rs_valid = 1'b0;
  logic [          `KME_TAG_W-1:0] cb_rs_tag = '0;
  logic [      `KME_TILE_BITS-1:0] cb_rs_tile = '0;
  wire                             cb_release_valid;
  wire  [                     1:0] cb_release_slot;
  wire                             ir_valid;
  logic                            ir_ready = 1'b0;
  wire                             ir_half;
  wire  [ `KME_LA_BLOCK_IDX_W-1:0] ir_index;
  wire  [`KME_LA_INTRA_COST_W-1:0] ir_cost;
  wire  [`KME_LA_INTRA_MODE_W-1:0] ir_mode;

  kme_la_intra dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_clear       (job_clear),
      .job_stop        (job_stop),
      .idle            (idle),
      .prm_ten_bit     (prm_ten_bit),
      .prm_low_width   (prm_low_width),
      .prm_low_height  (prm_low_height),
      .ia_valid        (ia_valid),
      .ia_ready        (ia_ready),
      .ia_half         (ia_half),
      .cb_slot_full    (cb_slot_full),
      .cb_rd_valid     (cb_rd_valid),
      .cb_rd_ready     (cb_rd_ready),
      .cb_rd_slot      (cb_rd_slot),
      .cb_rd_trow      (cb_rd_trow),
      .cb_rd_tcol      (cb_rd_tcol),
      .cb_rd_tag       (cb_rd_tag),
      .cb_rs_valid     (cb_rs_valid),
      .cb_rs_tag       (cb_rs_tag),
      .cb_rs_tile      (cb_rs_tile),
      .cb_release_valid(cb_release_valid),
      .cb_release_slot (cb_release_slot),
      .ir_valid        (ir_valid),
      .ir_ready        (ir_ready),
      .ir_half         (ir_half),
      .ir_index        (ir_index),
      .ir_cost         (ir_cost),
      .ir_mode         (ir_mode)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int errors = 0;
  longint cycle = 0;

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  endtask

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= 20) finish_test();
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      finish_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Lowres picture of the running job
  // ---------------------------------------------------------------------------
  int wl;
  int hl;
  bit ten;
  int pic[];
  int ctu_cols;
  int ctu_rows;
  int ctu_count;

  function automatic int low(input int x, input int y);
    return pic[y*wl+x];
  endfunction

  function automatic int sample_max();
    return ten ? 1023 : 255;
  endfunction

  // Blocks of CTU k whose top-left sample lies inside the picture
  function automatic int ctu_blocks(input int k);
    int x0, y0, cols, rows;
    x0   = (k % ctu_cols) * 64;
    y0   = (k / ctu_cols) * 64;
    cols = (wl - x0 >= 64) ? 8 : (wl - x0) / 8;
    rows = (hl - y0 >= 64) ? 8 : (hl - y0 + 7) / 8;
    return cols * rows;
  endfunction

  // ---------------------------------------------------------------------------
  // Intra estimate written from the interface document
  // ---------------------------------------------------------------------------
  // Neighbors in the order of the substitution rule: BL, L[7] down to L[0],
  // A[0] up to A[7], AR.
  int below_left_exceptions;
  int above_right_exceptions;
  int mode_seen[4];

  task automatic intra_expect(input int bx, input int by, output int cost, output int mode,
                              output int sad[4]);
    int value[18];
    bit avail[18];
    bit any;
    int first;
    int left[8];
    int above[8];
    int above_right;
    int below_left;
    int dc_sum;
    int pred;

    avail[0] = bx > 0 && by + 8 < hl && (by + 8) % 64 != 0;
    value[0] = avail[0] ? low(bx - 1, by + 8) : 0;
    if (bx > 0 && by + 8 < hl && (by + 8) % 64 == 0) below_left_exceptions++;
    for (int i = 7; i >= 0; i--) begin
      avail[1+7-i] = bx > 0 && by + i < hl;
      value[1+7-i] = avail[1+7-i] ? low(bx - 1, by + i) : 0;
    end
    for (int j = 0; j < 8; j++) begin
      avail[9+j] = by > 0;
      value[9+j] = avail[9+j] ? low(bx + j, by - 1) : 0;
    end
    avail[17] = by > 0 && bx + 8 < wl && !((bx + 8) % 64 == 0 && by % 64 != 0);
    value[17] = avail[17] ? low(bx + 8, by - 1) : 0;
    if (by > 0 && bx + 8 < wl && (bx + 8) % 64 == 0 && by % 64 != 0) above_right_exceptions++;

    any = 1'b0;
    for (int n = 0; n < 18; n++) any |= avail[n];
    if (!any) begin
      for (int n = 0; n < 18; n++) value[n] = ten ? 512 : 128;
    end else begin
      if (!avail[0]) begin
        first = 1;
        while (!avail[first]) first++;
        value[0] = value[first];
      end
      for (int n = 1; n < 18; n++) begin
        if (!avail[n]) value[n] = value[n-1];
      end
    end

    below_left  = value[0];
    above_right = value[17];
    dc_sum      = 0;
    for (int i = 0; i < 8; i++) begin
      left[i]  = value[1+7-i];
      above[i] = value[9+i];
      dc_sum += left[i] + above[i];
    end

    for (int m = 0; m < 4; m++) sad[m] = 0;
    for (int i = 0; i < 8; i++) begin
      if (by + i >= hl) continue;
      for (int j = 0; j < 8; j++) begin
        int cur;
        cur = low(bx + j, by + i);
        for (int m = 0; m < 4; m++) begin
          case (m)
            0: pred = (dc_sum + 8) >> 4;
            1: pred = left[i];
            2: pred = above[j];
            default:
            pred = ((7 - j) * left[i] + (j + 1) * above_right + (7 - i) * above[j] +
                    (i + 1) * below_left + 8) >> 4;
          endcase
          sad[m] += (cur > pred) ? cur - pred : pred - cur;
        end
      end
    end

    cost = sad[0];
    mode = 0;
    for (int m = 1; m < 4; m++) begin
      if (sad[m] < cost) begin
        cost = sad[m];
        mode = m;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Second opinion of the reference model
  // ---------------------------------------------------------------------------
  // The model runs a job with no reference on a full-resolution picture whose
  // 2x2 groups each repeat one lowres sample, so its lowres picture is the
  // bench's own.
  bit use_model;

  task automatic model_job();
    int status;
    status = kme_la_model_picture(KME_LA_MODEL_CUR, 2 * wl, 2 * hl);
    for (int y = 0; y < 2 * hl; y++) begin
      for (int x = 0; x < 2 * wl; x++) begin
        status |= kme_la_model_set_sample(KME_LA_MODEL_CUR, x, y, low(x / 2, y / 2));
      end
    end
    if (status != 0) fail("model picture not taken");
    if (kme_la_model_job(2 * wl, 2 * hl, int'(ten), 0, 64, 32, 16, 0, 0, 0) < 0)
      fail("model job not taken");
  endtask

  task automatic model_compare(input int bx, input int by, input int cost, input int mode,
                               input int sad[4]);
    int word;
    for (int m = 0; m < 4; m++) begin
      if (kme_la_model_last_intra_sad(bx, by, m) != sad[m])
        fail($sformatf(
             "block (%0d, %0d): mode %0d SAD %0d here, %0d in the model",
             bx,
             by,
             m,
             sad[m],
             kme_la_model_last_intra_sad(
                 bx, by, m
             )
             ));
    end
    word = kme_la_model_entry_word(bx / 8, by / 8, 2);
    if (word[19:0] != 20'(cost) || word[21:20] != 2'(mode))
      fail($sformatf(
           "block (%0d, %0d): cost %0d mode %0d here, %0d mode %0d in the model",
           bx,
           by,
           cost,
           mode,
           word[19:0],
           word[21:20]
           ));
  endtask

  // ---------------------------------------------------------------------------
  // Environment: current buffer, results halves and intra results
  // ---------------------------------------------------------------------------
  // Knobs of the running scenario, in percent or cycles
  int rd_ready_pct = 100;
  int ir_ready_pct = 100;
  int ia_gap_max = 0;
  int fill_gap_max = 0;

  // Slots and tile returns
  bit slot_full_model[4];
  int slot_ctu[4];
  int fill_next;
  int fill_wait;
  longint rs_due[$];
  logic [`KME_TAG_W-1:0] rs_tag_queue[$];
  logic [`KME_TILE_BITS-1:0] rs_tile_queue[$];

  // Halves and results
  int ia_next;
  int ia_wait;
  int half_ctu[2];
  bit half_busy[2];
  int got_count[];
  bit got[][64];
  int ctus_done;
  int releases;
  int reads;
  longint ia_cycle[];
  bit stopping;
  bit live;

  function automatic logic [`KME_TILE_BITS-1:0] make_tile(input int k, input int trow,
                                                          input int tcol);
    logic [`KME_TILE_BITS-1:0] tile;
    int x0, y0, x, y, sample;
    x0 = (k % ctu_cols) * 64 + tcol * 16;
    y0 = (k / ctu_cols) * 64 + trow * 16;
    for (int r = 0; r < 16; r++) begin
      for (int c = 0; c < 16; c++) begin
        x = x0 + c;
        y = y0 + r;
        // Samples outside the picture are noise, so any use of them shows
        sample = (x < wl && y < hl) ? low(x, y) : pick(0, sample_max());
        tile[(16*r+c)*10+:10] = 10'(sample);
      end
    end
    return tile;
  endfunction

  task automatic env_clear();
    for (int s = 0; s < 4; s++) begin
      slot_full_model[s] = 1'b0;
      slot_ctu[s]        = -1;
    end
    fill_next = 0;
    fill_wait = pick(0, fill_gap_max);
    rs_due.delete();
    rs_tag_queue.delete();
    rs_tile_queue.delete();
    ia_next      = 0;
    ia_wait      = pick(0, ia_gap_max);
    half_busy[0] = 1'b0;
    half_busy[1] = 1'b0;
    ctus_done    = 0;
    releases     = 0;
    reads        = 0;
    stopping     = 1'b0;
    live         = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ia_valid    <= 1'b0;
      cb_rd_ready <= 1'b0;
      cb_rs_valid <= 1'b0;
      ir_ready    <= 1'b0;
      live = job_clear;
    end else if (live) begin
      // Checks of what the unit saw in the cycle that ends here
      if (ia_valid && ia_ready) begin
        int k;
        k = ia_next;
        if (!slot_full_model[k%4] || slot_ctu[k%4] != k)
          fail($sformatf("CTU %0d taken before its slot was full", k));
        if (stopping) fail("CTU taken under job_stop");
        half_ctu[ia_half]  = k;
        half_busy[ia_half] = 1'b1;
        ia_cycle[k]        = cycle;
        ia_next++;
      end

      if (cb_rd_valid && cb_rd_ready) begin
        int k;
        k = ia_next - 1;
        if (k < 0) fail("tile read with no CTU taken");
        else if (cb_rd_slot != k % 4)
          fail($sformatf("read of slot %0d for CTU %0d", cb_rd_slot, k));
        else if (!slot_full_model[cb_rd_slot]) fail("read of a slot that is not full");
        else begin
          rs_due.push_back(cycle + CB_LATENCY - 1);
          rs_tag_queue.push_back(cb_rd_tag);
          rs_tile_queue.push_back(make_tile(k, cb_rd_trow, cb_rd_tcol));
          reads++;
        end
      end

      if (cb_release_valid) begin
        int k;
        k = ia_next - 1;
        if (!slot_full_model[cb_release_slot] || slot_ctu[cb_release_slot] != k)
          fail($sformatf("release of slot %0d, not held by CTU %0d", cb_release_slot, k));
        if (rs_due.size() != 0) fail("slot released with a tile read in flight");
        slot_full_model[cb_release_slot] = 1'b0;
        releases++;
      end

      if (ir_valid && ir_ready) begin
        int k, bx, by, cost, mode;
        int sad[4];
        k = half_ctu[ir_half];
        if (!half_busy[ir_half]) begin
          fail($sformatf("result for half %0d, which holds no CTU", ir_half));
        end else begin
          bx = (k % ctu_cols) * 64 + (ir_index % 8) * 8;
          by = (k / ctu_cols) * 64 + (ir_index / 8) * 8;
          if (bx >= wl || by >= hl) begin
            fail($sformatf("result for block %0d of CTU %0d outside the picture", ir_index, k));
          end else if (got[k][ir_index]) begin
            fail($sformatf("second result for block %0d of CTU %0d", ir_index, k));
          end else begin
            intra_expect(bx, by, cost, mode, sad);
            if (use_model) model_compare(bx, by, cost, mode, sad);
            if (ir_cost != 16'(cost) || ir_mode != 2'(mode))
              fail($sformatf(
                   "block (%0d, %0d): cost %0d mode %0d, expected %0d mode %0d (SADs %0d %0d %0d %0d)",
                   bx,
                   by,
                   ir_cost,
                   ir_mode,
                   cost,
                   mode,
                   sad[0],
                   sad[1],
                   sad[2],
                   sad[3]
                   ));
            mode_seen[mode]++;
            got[k][ir_index] = 1'b1;
            got_count[k]++;
            if (got_count[k] == ctu_blocks(k)) begin
              half_busy[ir_half] = 1'b0;
              ctus_done++;
            end
          end
        end
      end

      if (stopping && ir_valid) fail("intra result offered under job_stop");

      // Slot fill, in walk order into slot k mod 4
      if (fill_next < ctu_count && !slot_full_model[fill_next%4]) begin
        if (fill_wait > 0) begin
          fill_wait--;
        end else begin
          slot_full_model[fill_next%4] = 1'b1;
          slot_ctu[fill_next%4]        = fill_next;
          fill_next++;
          fill_wait = pick(0, fill_gap_max);
        end
      end

      // Halves, in walk order, each free once its CTU has every result
      if (ia_valid && ia_ready) begin
        ia_valid <= 1'b0;
        ia_wait = pick(0, ia_gap_max);
      end else if (!ia_valid && ia_next < ctu_count && !half_busy[ia_next%2] && !stopping) begin
        if (ia_wait > 0) begin
          ia_wait--;
        end else begin
          ia_valid <= 1'b1;
          ia_half  <= 1'(ia_next % 2);
        end
      end

      // Tile returns a fixed latency after the request
      if (rs_due.size() != 0 && rs_due[0] == cycle) begin
        cb_rs_valid <= 1'b1;
        cb_rs_tag   <= rs_tag_queue.pop_front();
        cb_rs_tile  <= rs_tile_queue.pop_front();
        void'(rs_due.pop_front());
      end else begin
        cb_rs_valid <= 1'b0;
        cb_rs_tile  <= 'x;
      end

      cb_rd_ready <= pick(1, 100) <= rd_ready_pct;
      ir_ready    <= pick(1, 100) <= ir_ready_pct;
    end

    for (int s = 0; s < 4; s++) cb_slot_full[s] <= slot_full_model[s];
  end

  // ---------------------------------------------------------------------------
  // Pictures
  // ---------------------------------------------------------------------------
  typedef enum {
    PIC_RANDOM,
    PIC_MIXED,
    PIC_FLAT,
    PIC_MAX,
    PIC_LOW_RANGE
  } pic_kind_t;

  // Each 8x8 region takes its own pattern, so that every mode wins somewhere
  function automatic int mixed_sample(input int x, input int y, input int kind, input int base,
                                      input int slope_x, input int slope_y);
    int value;
    case (kind)
      0: value = pick(0, sample_max());
      1: value = base + slope_y * (y % 8) * 4;
      2: value = base + slope_x * (x % 8) * 4;
      3: value = base + slope_x * (x % 8) + slope_y * (y % 8);
      default: value = base + pick(-2, 2);
    endcase
    if (value < 0) value = 0;
    if (value > sample_max()) value = sample_max();
    return value;
  endfunction

  task automatic make_picture(input pic_kind_t kind);
    int flat_value;
    int regions_x;
    int region_kind[];
    int region_base[];
    int region_sx  [];
    int region_sy  [];
    pic         = new[wl * hl];
    flat_value  = pick(0, sample_max());
    regions_x   = (wl + 7) / 8;
    region_kind = new[regions_x * ((hl + 7) / 8)];
    region_base = new[region_kind.size()];
    region_sx   = new[region_kind.size()];
    region_sy   = new[region_kind.size()];
    foreach (region_kind[n]) begin
      region_kind[n] = pick(0, 4);
      region_base[n] = pick(0, sample_max());
      region_sx[n]   = pick(-8, 8);
      region_sy[n]   = pick(-8, 8);
    end
    for (int y = 0; y < hl; y++) begin
      for (int x = 0; x < wl; x++) begin
        int n;
        n = (y / 8) * regions_x + x / 8;
        case (kind)
          PIC_RANDOM: pic[y*wl+x] = pick(0, sample_max());
          PIC_FLAT: pic[y*wl+x] = flat_value;
          PIC_MAX: pic[y*wl+x] = sample_max();
          PIC_LOW_RANGE: pic[y*wl+x] = pick(0, 1);
          default:
          pic[y*wl+x] =
              mixed_sample(x, y, region_kind[n], region_base[n], region_sx[n], region_sy[n]);
        endcase
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  longint job_cycles;

  // Runs one job. A stop_after of zero or more raises job_stop that many
  // cycles after frame start and ends the job by the drain instead, or by a
  // reset when by_reset is set.
  task automatic run_job(input int width, input int height, input bit ten_bit,
                         input pic_kind_t kind, input int stop_after, input bit by_reset = 1'b0);
    longint start;
    wl = width;
    hl = height;
    ten = ten_bit;
    ctu_cols = (wl + 63) / 64;
    ctu_rows = (hl + 63) / 64;
    ctu_count = ctu_cols * ctu_rows;
    make_picture(kind);
    if (use_model) model_job();
    got_count = new[ctu_count];
    got = new[ctu_count];
    ia_cycle = new[ctu_count];
    foreach (got[k]) begin
      got_count[k] = 0;
      for (int b = 0; b < 64; b++) got[k][b] = 1'b0;
    end

    if (!idle) fail("unit not idle before frame start");
    env_clear();
    @(posedge clk);
    prm_low_width  <= 13'(wl);
    prm_low_height <= 12'(hl);
    prm_ten_bit    <= ten;
    job_clear      <= 1'b1;
    job_stop       <= 1'b0;
    @(posedge clk);
    job_clear <= 1'b0;
    start = cycle;

    if (stop_after >= 0 && by_reset) begin
      repeat (stop_after) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) begin
        @(posedge clk);
        if (ia_ready !== 1'b0 || cb_rd_valid !== 1'b0 || ir_valid !== 1'b0 ||
            cb_release_valid !== 1'b0)
          fail("handshake raised during reset");
      end
      if (idle !== 1'b1) fail("unit not idle at the end of reset");
      rst_n <= 1'b1;
      $display("job %0dx%0d reset after %0d cycles with %0d of %0d CTUs done", wl, hl, stop_after,
               ctus_done, ctu_count);
      return;
    end

    if (stop_after >= 0) begin
      repeat (stop_after) @(posedge clk);
      job_stop <= 1'b1;
      @(posedge clk);
      stopping = 1'b1;
      begin
        int waited;
        waited = 0;
        while (!idle || waited < 4) begin
          @(posedge clk);
          waited++;
          if (waited > STOP_DRAIN_LIMIT) begin
            fail("idle did not rise under job_stop");
            break;
          end
        end
      end
      if (rs_due.size() != 0) fail("tile read in flight when idle rose");
      repeat (pick(0, 5)) @(posedge clk);
      $display("job %0dx%0d stopped after %0d cycles with %0d of %0d CTUs done", wl, hl,
               stop_after, ctus_done, ctu_count);
      return;
    end

    while (ctus_done != ctu_count) @(posedge clk);
    job_cycles = cycle - start;
    repeat (12) @(posedge clk);
    if (!idle) fail("unit not idle after the last result");
    if (releases != ctu_count)
      fail($sformatf("%0d slot releases for %0d CTUs", releases, ctu_count));
    $display("job %0dx%0d at %0d bits: %0d CTUs, %0d tile reads, %0d cycles", wl, hl, ten ? 10 : 8,
             ctu_count, reads, job_cycles);
  endtask

  function automatic pic_kind_t random_kind();
    return pick(0, 3) == 0 ? PIC_RANDOM : PIC_MIXED;
  endfunction

  task automatic set_pressure(input bit on);
    rd_ready_pct = on ? pick(30, 90) : 100;
    ir_ready_pct = on ? pick(20, 90) : 100;
    ia_gap_max   = on ? pick(0, 40) : 0;
    fill_gap_max = on ? pick(0, 300) : 0;
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // The smallest picture, one CTU, at both depths
  task automatic scenario_first();
    set_pressure(1'b1);
    run_job(64, 64, 1'b1, PIC_MIXED, -1);
    run_job(64, 64, 1'b0, PIC_RANDOM, -1);
  endtask

  // Right edges with WL not a multiple of 64, bottoms with HL not a multiple
  // of 8 or of 64, bottoms that end a tile row or its upper block row, and
  // the CTU edges between them
  task automatic scenario_edges();
    set_pressure(1'b1);
    run_job(200, 133, 1'b1, PIC_MIXED, -1);
    run_job(136, 71, 1'b0, PIC_RANDOM, -1);
    run_job(72, 129, 1'b1, PIC_RANDOM, -1);
    run_job(128, 190, 1'b0, PIC_MIXED, -1);
    run_job(264, 65, 1'b1, PIC_MIXED, -1);
    run_job(192, 136, 1'b0, PIC_MIXED, -1);
    run_job(120, 112, 1'b1, PIC_RANDOM, -1);
    if (below_left_exceptions == 0) fail("no block met the below-left exception");
    if (above_right_exceptions == 0) fail("no block met the above-right exception");
  endtask

  // Bottom CTU rows of exactly one tile row, whose next tile row lies wholly
  // below the picture and must not be read
  task automatic scenario_tile_bottom();
    set_pressure(1'b1);
    run_job(136, 80, 1'b1, PIC_MIXED, -1);
    run_job(72, 144, 1'b0, PIC_RANDOM, -1);
    run_job(200, 208, 1'b1, PIC_RANDOM, -1);
  endtask

  // The widest lowres picture, whose last CTU reads the line buffer's last
  // word, and WL 968 from a width of 1928
  task automatic scenario_wide();
    set_pressure(1'b1);
    run_job(2048, 72, 1'b1, PIC_MIXED, -1);
    run_job(968, 135, 1'b0, PIC_MIXED, -1);
  endtask

  task automatic scenario_flat();
    set_pressure(1'b1);
    run_job(136, 100, 1'b0, PIC_FLAT, -1);
    run_job(136, 100, 1'b1, PIC_FLAT, -1);
    run_job(72, 77, 1'b0, PIC_LOW_RANGE, -1);
    run_job(72, 77, 1'b1, PIC_LOW_RANGE, -1);
  endtask

  task automatic scenario_max();
    set_pressure(1'b1);
    run_job(136, 130, 1'b1, PIC_MAX, -1);
    run_job(72, 70, 1'b0, PIC_MAX, -1);
  endtask

  task automatic scenario_random(input bit ten_bit, input int jobs);
    for (int n = 0; n < jobs; n++) begin
      set_pressure(pick(0, 3) != 0);
      run_job(8 * pick(8, 34), pick(64, 200), ten_bit, random_kind(), -1);
    end
  endtask

  // job_stop at random points, each stopped job followed by a whole one
  task automatic scenario_stop(input int jobs);
    for (int n = 0; n < jobs; n++) begin
      set_pressure(pick(0, 1) != 0);
      run_job(8 * pick(8, 34), pick(64, 200), pick(0, 1) != 0, PIC_MIXED, pick(0, 3000));
      run_job(8 * pick(8, 20), pick(64, 140), pick(0, 1) != 0, PIC_MIXED, -1);
    end
  endtask

  // Resets in mid-job, each followed by a job whose frame start is the first
  // cycle after the reset
  task automatic scenario_reset(input int jobs);
    for (int n = 0; n < jobs; n++) begin
      set_pressure(pick(0, 1) != 0);
      run_job(8 * pick(8, 34), pick(64, 200), pick(0, 1) != 0, PIC_MIXED, pick(0, 3000), 1'b1);
      run_job(8 * pick(8, 20), pick(64, 140), pick(0, 1) != 0, PIC_MIXED, -1);
    end
  endtask

  // Cycles per CTU of the interior CTU rows with no stall from outside
  task automatic scenario_rate();
    real per_ctu;
    set_pressure(1'b0);
    run_job(256, 192, 1'b1, PIC_RANDOM, -1);
    per_ctu = real'(ia_cycle[11] - ia_cycle[4]) / 7.0;
    $display("intra cycles per interior CTU: %0.1f", per_ctu);
    if (per_ctu > 600.0) fail("more than 600 cycles per CTU");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  string scenario;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random10";
    use_model = $test$plusargs("model");
    void'($urandom(seed));
    below_left_exceptions  = 0;
    above_right_exceptions = 0;
    for (int m = 0; m < 4; m++) mode_seen[m] = 0;
    env_clear();
    ctu_count = 0;

    repeat (4) @(posedge clk);
    if (ia_ready !== 1'b0 || cb_rd_valid !== 1'b0 || ir_valid !== 1'b0 || cb_release_valid !== 1'b0)
      fail("handshake raised during reset");
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (scenario)
      "first": scenario_first();
      "edges": scenario_edges();
      "wide": scenario_wide();
      "tile_bottom": scenario_tile_bottom();
      "flat": scenario_flat();
      "max": scenario_max();
      "random8": scenario_random(1'b0, 10);
      "random10": scenario_random(1'b1, 10);
      "stop": scenario_stop(4);
      "reset": scenario_reset(4);
      "rate": scenario_rate();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    $display("modes chosen: DC %0d, horizontal %0d, vertical %0d, planar %0d", mode_seen[0],
             mode_seen[1], mode_seen[2], mode_seen[3]);
    $display("below-left exceptions %0d, above-right exceptions %0d", below_left_exceptions,
             above_right_exceptions);
    finish_test();
  end

endmodule
