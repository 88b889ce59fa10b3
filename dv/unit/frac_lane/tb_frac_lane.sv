// =============================================================================
// tb_frac_lane.sv : refinement lane testbench against the C model
// =============================================================================
`include "kme_frac_defs.vh"

module tb_frac_lane;

  import "DPI-C" function void fm_set_table(
    input int index,
    input int value
  );
  import "DPI-C" function void fm_set_region(
    input int tile,
    input int index,
    input int value
  );
  import "DPI-C" function void fm_set_cur(
    input int tile,
    input int index,
    input int value
  );
  import "DPI-C" function int fm_predict(
    input int tile,
    input int ten_bit,
    input int sel_x,
    input int sel_y,
    input int frac_x,
    input int frac_y,
    input int quad
  );
  import "DPI-C" function int fm_pred_int(input int index);
  import "DPI-C" function int fm_pred_uni(input int index);
  import "DPI-C" function int fm_cur8(input int index);
  import "DPI-C" function int fm_uni_satd(input int row_mask);
  import "DPI-C" function void fm_block_start();
  import "DPI-C" function void fm_cand_start();
  import "DPI-C" function void fm_cand_tile(input int satd);
  import "DPI-C" function int fm_cand_end(
    input int cand,
    input int dx,
    input int dy,
    input int base_x,
    input int base_y
  );
  import "DPI-C" function int fm_best_valid();
  import "DPI-C" function int fm_best_cand();
  import "DPI-C" function int fm_best_dx();
  import "DPI-C" function int fm_best_dy();
  import "DPI-C" function int fm_best_satd();
  import "DPI-C" function int fm_best_cost();
  import "DPI-C" function int fm_best_vcost();

  // ---------------------------------------------------------------------------
  // Latencies and limits
  // ---------------------------------------------------------------------------
  // Registers from the input port: the input register, the interpolator, the
  // SATD unit and the decision register.
  localparam INTERP_LAT = `KME_FRAC_INTERP_LAT;
  localparam SATD_LAT = `KME_FRAC_SATD_LAT;
  localparam FIN_LAT = 1 + INTERP_LAT;
  localparam DEC_LAT = 1 + INTERP_LAT + SATD_LAT + 1;
  localparam TILE_BITS = `KME_TILE_BITS;
  localparam PIX_BITS = `KME_FRAC_PIX_BITS;
  localparam INT_BITS = `KME_FRAC_INT_BITS;
  localparam TILES_MAX = 64;
  localparam WATCHDOG = 4000000;
  localparam MAX_SATD = 8380416;
  localparam MAX_UNI_COST = 8511486;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg                           job_clear;
  reg                           prm_ten_bit;
  reg  [   `KME_TABLE_BITS-1:0] prm_cost_table;
  reg                           in_slot;
  reg                           in_eval;
  reg                           in_first;
  reg                           in_last;
  reg                           in_round_end;
  reg                           in_final;
  reg  [  `KME_FRAC_CAND_W-1:0] in_cand;
  reg  [   `KME_FRAC_OFS_W-1:0] in_dx;
  reg  [   `KME_FRAC_OFS_W-1:0] in_dy;
  reg  [   `KME_FRAC_SEL_W-1:0] in_sel_x;
  reg  [   `KME_FRAC_SEL_W-1:0] in_sel_y;
  reg  [`KME_FRAC_BASE_X_W-1:0] in_base_x;
  reg  [`KME_FRAC_BASE_Y_W-1:0] in_base_y;
  reg  [                   1:0] in_quad;
  reg  [                   7:0] in_row_mask;
  reg  [         TILE_BITS-1:0] in_region;
  reg  [         TILE_BITS-1:0] in_cur;
  wire                          dec_valid;
  wire [  `KME_FRAC_CAND_W-1:0] dec_cand;
  wire [   `KME_FRAC_OFS_W-1:0] dec_dx;
  wire [   `KME_FRAC_OFS_W-1:0] dec_dy;
  wire [  `KME_FRAC_SATD_W-1:0] dec_satd;
  wire [  `KME_FRAC_COST_W-1:0] dec_cost;
  wire [ `KME_FRAC_VCOST_W-1:0] dec_vcost;
  wire                          fin_valid;
  wire                          fin_first;
  wire                          fin_last;
  wire [          INT_BITS-1:0] fin_int;
  wire [          PIX_BITS-1:0] fin_cur;
  wire [                   7:0] fin_row_mask;

  kme_frac_lane u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .prm_ten_bit   (prm_ten_bit),
      .prm_cost_table(prm_cost_table),
      .in_slot       (in_slot),
      .in_eval       (in_eval),
      .in_first      (in_first),
      .in_last       (in_last),
      .in_round_end  (in_round_end),
      .in_final      (in_final),
      .in_cand       (in_cand),
      .in_dx         (in_dx),
      .in_dy         (in_dy),
      .in_sel_x      (in_sel_x),
      .in_sel_y      (in_sel_y),
      .in_base_x     (in_base_x),
      .in_base_y     (in_base_y),
      .in_quad       (in_quad),
      .in_row_mask   (in_row_mask),
      .in_region     (in_region),
      .in_cur        (in_cur),
      .dec_valid     (dec_valid),
      .dec_cand      (dec_cand),
      .dec_dx        (dec_dx),
      .dec_dy        (dec_dy),
      .dec_satd      (dec_satd),
      .dec_cost      (dec_cost),
      .dec_vcost     (dec_vcost),
      .fin_valid     (fin_valid),
      .fin_first     (fin_first),
      .fin_last      (fin_last),
      .fin_int       (fin_int),
      .fin_cur       (fin_cur),
      .fin_row_mask  (fin_row_mask)
  );

  // ---------------------------------------------------------------------------
  // Expected outputs
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned cycle;
    bit          known;
    int          cand;
    int          dx;
    int          dy;
    int          satd;
    int          cost;
    int          vcost;
  } dec_t;

  typedef struct {
    int unsigned         cycle;
    bit                  first;
    bit                  last;
    logic [INT_BITS-1:0] int_bus;
    logic [PIX_BITS-1:0] cur_bus;
    logic [7:0]          mask;
  } fin_t;

  dec_t        dec_queue       [$];
  fin_t        fin_queue       [$];

  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned dec_checked = 0;
  int unsigned dec_timed = 0;
  int unsigned fin_checked = 0;
  int unsigned slots_sent = 0;
  int unsigned blocks_sent = 0;
  int unsigned moved = 0;
  int unsigned max_seen = 0;
  int unsigned end_bubbles = 0;
  int unsigned size_seen       [int];

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Outputs are sampled at the falling edge, after every update of the
  // rising edge has settled.
  task automatic check_outputs();
    bit due;
    due = dec_queue.size() != 0 && dec_queue[0].cycle == cycle;
    if (dec_valid !== due) begin
      fail($sformatf("dec_valid %b, expected %b", dec_valid, due));
    end else if (due) begin
      dec_t e;
      e = dec_queue[0];
      dec_timed++;
      if (e.known) begin
        if (dec_cand !== 5'(e.cand))
          fail($sformatf("dec_cand %0d, expected %0d", dec_cand, e.cand));
        if (dec_dx !== 3'(e.dx) || dec_dy !== 3'(e.dy))
          fail($sformatf(
               "dec offset (%0d, %0d), expected (%0d, %0d)",
               $signed(
                   dec_dx
               ),
               $signed(
                   dec_dy
               ),
               e.dx,
               e.dy
               ));
        if (dec_satd !== 23'(e.satd))
          fail($sformatf("dec_satd %0d, expected %0d", dec_satd, e.satd));
        if (dec_cost !== 24'(e.cost))
          fail($sformatf("dec_cost %0d, expected %0d", dec_cost, e.cost));
        if (dec_vcost !== 17'(e.vcost))
          fail($sformatf("dec_vcost %0d, expected %0d", dec_vcost, e.vcost));
        if (e.cand != 0) moved++;
        if (e.cost == MAX_UNI_COST && e.satd == MAX_SATD) max_seen++;
        dec_checked++;
      end
    end
    while (dec_queue.size() != 0 && dec_queue[0].cycle <= cycle) void'(dec_queue.pop_front());

    due = fin_queue.size() != 0 && fin_queue[0].cycle == cycle;
    if (fin_valid !== due) begin
      fail($sformatf("fin_valid %b, expected %b", fin_valid, due));
    end else if (due) begin
      fin_t e;
      e = fin_queue[0];
      if (fin_first !== e.first || fin_last !== e.last)
        fail($sformatf("fin first/last %b%b, expected %b%b", fin_first, fin_last, e.first, e.last));
      if (fin_int !== e.int_bus) fail("fin_int differs from the model");
      if (fin_cur !== e.cur_bus) fail("fin_cur differs from the model");
      if (fin_row_mask !== e.mask)
        fail($sformatf("fin_row_mask %h, expected %h", fin_row_mask, e.mask));
      fin_checked++;
    end
    while (fin_queue.size() != 0 && fin_queue[0].cycle <= cycle) void'(fin_queue.pop_front());
  endtask

  // The checker and the driver count the same falling edges. The driver
  // acts one time unit after the edge, so that a check never races a reset
  // that clears the expectations.
  int unsigned drive_cycle = 0;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED");
      $error("watchdog expired at cycle %0d", cycle);
      $finish;
    end
    check_outputs();
  end

  task automatic step();
    @(negedge clk);
    #1;
    drive_cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // Job and block state
  // ---------------------------------------------------------------------------
  string                 scenario;
  bit                    ten_bit;
  int                    gap_max;
  int                    table_q   [       64];

  int                    ntiles;
  int                    base_x;
  int                    base_y;
  int                    shift_x;
  int                    shift_y;
  int                    quad      [TILES_MAX];
  int                    mask      [TILES_MAX];
  logic  [TILE_BITS-1:0] region_bus[TILES_MAX];
  logic  [TILE_BITS-1:0] cur_bus   [TILES_MAX];

  typedef struct {
    bit   eval;
    bit   first;
    bit   last;
    bit   round_end;
    bit   final_pass;
    int   cand;
    int   dx;
    int   dy;
    int   tile;
    int   gap;
    bit   decide;
    dec_t decision;
  } slot_t;

  slot_t slots[$];

  function automatic int top_sample();
    return ten_bit ? 1023 : 255;
  endfunction

  function automatic int clip(input int value);
    if (value < 0) return 0;
    if (value > top_sample()) return top_sample();
    return value;
  endfunction

  // Position of the integer anchor in the region, and whether the phase's
  // reads stay inside it
  function automatic int sel_of(input int d, input int shift);
    return 4 + (d >>> 2) + shift;
  endfunction

  function automatic bit sel_ok(input int d, input int shift);
    int sel;
    sel = sel_of(d, shift);
    if ((d & 3) != 0) return sel >= 3 && sel <= 4;
    return sel >= 0 && sel <= 8;
  endfunction

  task automatic set_job(input bit ten, input int table_mode, input bit table_top);
    ten_bit = ten;
    prm_ten_bit = ten;
    for (int i = 0; i < 64; i++) begin
      case (table_mode)
        0: table_q[i] = $urandom_range(0, 65535);
        1: table_q[i] = 4 * i + $urandom_range(0, 3);
        2: table_q[i] = 16 * i;
        default: table_q[i] = 700;
      endcase
      if (table_top && i == 63) table_q[i] = 65535;
      prm_cost_table[16*i+:16] = 16'(table_q[i]);
      fm_set_table(i, table_q[i]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tile contents
  // ---------------------------------------------------------------------------
  task automatic put_region(input int t, input int i, input int value);
    region_bus[t][10*i+:10] = 10'(value);
    fm_set_region(t, i, value);
  endtask

  task automatic put_cur(input int t, input int i, input int value);
    cur_bus[t][10*i+:10] = 10'(value);
    fm_set_cur(t, i, value);
  endtask

  // Replaces the current 8x8 tile with the model's uni prediction at
  // offset d, plus noise
  task automatic match_current(input int t, input int dx, input int dy, input int noise);
    int sel_x, sel_y, status;
    sel_x  = sel_of(dx, shift_x);
    sel_y  = sel_of(dy, shift_y);
    status = fm_predict(t, ten_bit, sel_x, sel_y, dx & 3, dy & 3, quad[t]);
    if (status != 0) fail("matching offset reads outside the region");
    for (int k = 0; k < 64; k++) begin
      int y, x;
      y = k / 8 + 8 * (quad[t] >> 1);
      x = k % 8 + 8 * (quad[t] & 1);
      put_cur(t, 16 * y + x, clip(fm_pred_uni(k) + $urandom_range(0, 2 * noise) - noise));
    end
  endtask

  // mode 0 random, 1 smooth with the current tile matching a random
  // candidate, 2 flat, 3 the maximum SATD pattern at the center, 4 rows
  // that do not change along x and 5 columns that do not change along y,
  // each matching a half-sample step across them
  task automatic make_tile(input int t, input int mode);
    int gx, gy, level, noise, offset_x, offset_y, line[16];
    quad[t] = $urandom_range(0, 3);
    mask[t] = ($urandom_range(0, 5) == 0) ? (1 << $urandom_range(1, 7)) - 1 : 8'hFF;
    gx = $urandom_range(0, 12) - 6;
    gy = $urandom_range(0, 12) - 6;
    level = $urandom_range(0, top_sample());
    noise = $urandom_range(0, 3);
    foreach (line[n]) line[n] = $urandom_range(0, top_sample());
    for (int i = 0; i < 256; i++) begin
      int y, x, value;
      y = i / 16;
      x = i % 16;
      case (mode)
        1: value = clip(level + gx * x + gy * y + 3 * ((x * y) % 5) + $urandom_range(0, noise));
        2: value = 40;
        4: value = line[y];
        5: value = line[x];
        default: value = $urandom_range(0, top_sample());
      endcase
      put_region(t, i, value);
      put_cur(t, i, (mode == 2) ? 37 : $urandom_range(0, top_sample()));
    end

    case (mode)
      1: begin
        offset_x = $urandom_range(0, 6) - 3;
        offset_y = $urandom_range(0, 6) - 3;
        if (!sel_ok(offset_x, shift_x) || !sel_ok(offset_y, shift_y)) begin
          offset_x = 0;
          offset_y = 0;
        end
        match_current(t, offset_x, offset_y, noise);
      end
      4: match_current(t, 0, 2, 0);
      5: match_current(t, 2, 0, 0);
      default: ;
    endcase

    if (mode == 3) begin
      // Current 1023 where H is +1 and 0 elsewhere, the center's region
      // samples the complement, so d = 1023 H
      mask[t] = 8'hFF;
      for (int k = 0; k < 64; k++) begin
        int y, x, h;
        y = k / 8;
        x = k % 8;
        h = ($countones(y & x) % 2 == 0) ? 1023 : 0;
        put_cur(t, 16 * (y + 8 * (quad[t] >> 1)) + x + 8 * (quad[t] & 1), h);
        put_region(t, 16 * (y + sel_of(0, shift_y)) + x + sel_of(0, shift_x), 1023 - h);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Rounds in the model
  // ---------------------------------------------------------------------------
  // Appends the slots of one candidate and offers it to the model when it
  // is evaluated. A round end carries the model's best point after it.
  task automatic add_candidate(input int cand, input int dx, input int dy, input bit eval,
                               input bit final_pass, input bit round_end, input int gap);
    int sel_x, sel_y, status;
    sel_x = sel_of(dx, shift_x);
    sel_y = sel_of(dy, shift_y);
    if (eval) begin
      fm_cand_start();
      for (int t = 0; t < ntiles; t++) begin
        status = fm_predict(t, ten_bit, sel_x, sel_y, dx & 3, dy & 3, quad[t]);
        if (status != 0) fail($sformatf("candidate %0d reads outside the region", cand));
        fm_cand_tile(fm_uni_satd(mask[t]));
      end
      if (!final_pass) void'(fm_cand_end(cand, dx, dy, base_x, base_y));
    end
    if (round_end && !eval) end_bubbles++;
    for (int t = 0; t < ntiles; t++) begin
      slot_t s;
      s.eval = eval;
      s.first = (t == 0);
      s.last = (t == ntiles - 1);
      s.round_end = round_end && (t == ntiles - 1);
      s.final_pass = final_pass;
      s.cand = cand;
      s.dx = dx;
      s.dy = dy;
      s.tile = t;
      s.gap = (t == 0) ? gap : 0;
      s.decide = s.round_end;
      s.decision.cycle = 0;
      s.decision.known = fm_best_valid() != 0;
      s.decision.cand = fm_best_cand();
      s.decision.dx = fm_best_dx();
      s.decision.dy = fm_best_dy();
      s.decision.satd = fm_best_satd();
      s.decision.cost = fm_best_cost();
      s.decision.vcost = fm_best_vcost();
      slots.push_back(s);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic random_bus(output logic [TILE_BITS-1:0] bus);
    for (int w = 0; w < TILE_BITS / 32; w++) bus[32*w+:32] = $urandom;
  endtask

  // Random contents on an idle cycle, which the lane must ignore
  task automatic drive_idle();
    in_slot      = 1'b0;
    in_eval      = 1'($urandom_range(0, 1));
    in_first     = 1'($urandom_range(0, 1));
    in_last      = 1'($urandom_range(0, 1));
    in_round_end = 1'($urandom_range(0, 1));
    in_final     = 1'($urandom_range(0, 1));
    in_cand      = 5'($urandom);
    in_dx        = 3'($urandom);
    in_dy        = 3'($urandom);
    in_sel_x     = 4'($urandom);
    in_sel_y     = 4'($urandom);
    in_base_x    = 11'($urandom);
    in_base_y    = 10'($urandom);
    in_quad      = 2'($urandom);
    in_row_mask  = 8'($urandom);
    random_bus(in_region);
    random_bus(in_cur);
  endtask

  task automatic idle(input int n);
    repeat (n) begin
      drive_idle();
      step();
    end
  endtask

  task automatic drive_slot(input slot_t s);
    in_slot      = 1'b1;
    in_eval      = s.eval;
    in_first     = s.first;
    in_last      = s.last;
    in_round_end = s.round_end;
    in_final     = s.final_pass;
    in_cand      = 5'(s.cand);
    in_dx        = 3'(s.dx);
    in_dy        = 3'(s.dy);
    in_sel_x     = 4'(sel_of(s.dx, shift_x));
    in_sel_y     = 4'(sel_of(s.dy, shift_y));
    in_base_x    = 11'(base_x);
    in_base_y    = 10'(base_y);
    in_quad      = 2'(quad[s.tile]);
    in_row_mask  = 8'(mask[s.tile]);
    if (s.eval || s.final_pass || $urandom_range(0, 1) == 0) begin
      in_region = region_bus[s.tile];
      in_cur    = cur_bus[s.tile];
    end else begin
      random_bus(in_region);
      random_bus(in_cur);
    end
    slots_sent++;
  endtask

  // Sends the queued slots with their gaps and random ones, and queues the
  // expectations
  task automatic send_slots();
    while (slots.size() != 0) begin
      slot_t s;
      int pause, status;
      s = slots.pop_front();
      pause = s.gap;
      if (gap_max != 0 && $urandom_range(0, 3) == 0) pause += $urandom_range(1, gap_max);
      idle(pause);
      drive_slot(s);
      if (s.decide) begin
        s.decision.cycle = drive_cycle + DEC_LAT;
        dec_queue.push_back(s.decision);
      end
      if (s.final_pass) begin
        fin_t f;
        status = fm_predict(
            s.tile,
            ten_bit,
            sel_of(
                s.dx, shift_x
            ),
            sel_of(
                s.dy, shift_y
            ),
            s.dx & 3,
            s.dy & 3,
            quad[s.tile]
        );
        if (status != 0) fail("final pass reads outside the region");
        f.cycle = drive_cycle + FIN_LAT;
        f.first = s.first;
        f.last  = s.last;
        f.mask  = 8'(mask[s.tile]);
        for (int k = 0; k < 64; k++) begin
          f.int_bus[17*k+:17] = 17'(fm_pred_int(k));
          f.cur_bus[10*k+:10] = 10'(fm_cur8(k));
        end
        fin_queue.push_back(f);
      end
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // One block: center and half round, quarter round, final pass
  // ---------------------------------------------------------------------------
  // kind: 0 normal, 1 only the center is evaluated, 2 no slot is evaluated.
  // skip_rate: one candidate in skip_rate is a bubble, 0 for none. check: 0
  // none, 1 the center must win, 2 the maximum cost, 3 a stripe winner.
  typedef struct {
    bit new_job;
    bit ten;
    int table_mode;
    bit table_top;
    int tiles;
    int mode;
    int skip_rate;
    bit final_pass;
    int kind;
    bit wait_rounds;
    int base_x;
    int base_y;
    int shift_x;
    int shift_y;
    int check;
    int idle_after;
    bit reset_after;
  } block_t;

  block_t plan[$];

  int half_x[8] = '{-2, 0, 2, -2, 2, -2, 0, 2};
  int half_y[8] = '{-2, -2, -2, 0, 0, 2, 2, 2};
  int step_x[8] = '{-1, 0, 1, -1, 1, -1, 0, 1};
  int step_y[8] = '{-1, -1, -1, 0, 0, 1, 1, 1};
  int winners[int];

  task automatic build_block(input block_t b);
    int hx, hy;
    ntiles  = b.tiles;
    base_x  = b.base_x;
    base_y  = b.base_y;
    shift_x = b.shift_x;
    shift_y = b.shift_y;
    blocks_sent++;
    size_seen[b.tiles]++;
    for (int t = 0; t < ntiles; t++) make_tile(t, b.mode);
    fm_block_start();

    // Candidates 1 to 8 are the half round, 9 to 16 the quarter round
    // around the model's half-round winner, 17 the final pass
    hx = 0;
    hy = 0;
    for (int cand = 0; cand < (b.final_pass ? 18 : 17); cand++) begin
      int dx, dy, gap;
      bit eval;
      gap = 0;
      if (cand == 9 || cand == 17) begin
        hx  = fm_best_valid() ? fm_best_dx() : 0;
        hy  = fm_best_valid() ? fm_best_dy() : 0;
        gap = b.wait_rounds ? $urandom_range(1, DEC_LAT + 2) : 0;
      end
      if (cand == 0 || cand == 17) begin
        dx = hx;
        dy = hy;
      end else if (cand < 9) begin
        dx = half_x[cand-1];
        dy = half_y[cand-1];
      end else begin
        dx = hx + step_x[cand-9];
        dy = hy + step_y[cand-9];
      end
      eval = b.kind == 0 && sel_ok(dx, shift_x) && sel_ok(dy, shift_y) &&
          (b.skip_rate == 0 || $urandom_range(1, b.skip_rate) != 1);
      if (cand == 0 || cand == 17) eval = b.kind != 2;
      add_candidate(cand, dx, dy, eval, cand == 17, cand == 8 || cand == 16, gap);
    end
  endtask

  task automatic run_plan();
    while (plan.size() != 0) begin
      block_t b;
      b = plan.pop_front();
      if (b.new_job) begin
        idle(DEC_LAT + 2);
        set_job(b.ten, b.table_mode, b.table_top);
        job_clear = 1'b1;
        idle(1);
        job_clear = 1'b0;
      end
      build_block(b);
      send_slots();
      case (b.check)
        1: if (fm_best_cand() != 0) fail("flat block: the model did not keep the center");
        2: if (fm_best_cost() != MAX_UNI_COST) fail("max block: the model cost is not the maximum");
        3: begin
          winners[fm_best_cand()]++;
          if (fm_best_cand() == 0) fail("stripes block: the model kept the center");
        end
        default: ;
      endcase
      idle(b.idle_after);
      if (b.reset_after) begin
        // Reset with slots in flight: nothing of them may come out
        rst_n = 1'b0;
        dec_queue.delete();
        fin_queue.delete();
        idle($urandom_range(1, 2));
        rst_n = 1'b1;
        idle(1);
      end
    end
    idle(DEC_LAT + 2);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Every size first, then single tiles in a row, whose center must not
  // be measured against the previous block's best point
  function automatic int pick_size(input int n);
    int sizes[4] = '{1, 4, 16, 64};
    if (n < 4) return sizes[n];
    if (n < 8) return 1;
    if ($urandom_range(0, 4) == 0) return $urandom_range(1, 64);
    return sizes[$urandom_range(0, 3)];
  endfunction

  function automatic block_t plain_block(input int tiles, input int mode);
    block_t b;
    b.new_job     = 1'b0;
    b.ten         = 1'b0;
    b.table_mode  = 0;
    b.table_top   = 1'b0;
    b.tiles       = tiles;
    b.mode        = mode;
    b.skip_rate   = 0;
    b.final_pass  = 1'b1;
    b.kind        = 0;
    b.wait_rounds = 1'b0;
    b.base_x      = 0;
    b.base_y      = 0;
    b.shift_x     = 0;
    b.shift_y     = 0;
    b.check       = 0;
    b.idle_after  = 0;
    b.reset_after = 1'b0;
    return b;
  endfunction

  task automatic plan_random(input int blocks, input bit clamp, input bit resets);
    for (int job = 0; job < 2; job++) begin
      for (int n = 0; n < blocks; n++) begin
        block_t b;
        b = plain_block(pick_size(n), $urandom_range(0, 1));
        b.new_job = n == 0;
        b.ten = 1'(job);
        b.table_mode = $urandom_range(0, 2);
        b.skip_rate = (n % 3 == 0) ? 0 : 3;
        b.final_pass = 1'($urandom_range(0, 1));
        b.kind = ($urandom_range(0, 9) == 0) ? 2 : 0;
        b.wait_rounds = 1'($urandom_range(0, 1));
        case ($urandom_range(
            0, 3
        ))
          0, 1: begin
            b.base_x = $urandom_range(0, 16) - 8;
            b.base_y = $urandom_range(0, 16) - 8;
          end
          2: begin
            b.base_x = $urandom_range(0, 140) - 70;
            b.base_y = $urandom_range(0, 140) - 70;
          end
          default: begin
            b.base_x = 4 * ($urandom_range(0, 256) - 128);
            b.base_y = 4 * ($urandom_range(0, 128) - 64);
          end
        endcase
        if (clamp && $urandom_range(0, 1) == 0) begin
          b.shift_x = $urandom_range(0, 8) - 4;
          b.shift_y = $urandom_range(0, 8) - 4;
        end
        if (gap_max != 0 && $urandom_range(0, 2) == 0) b.idle_after = $urandom_range(1, 6);
        if (resets && $urandom_range(0, 3) == 0) begin
          b.idle_after  = $urandom_range(0, DEC_LAT);
          b.reset_after = 1'b1;
        end
        plan.push_back(b);
      end
    end
  endtask

  // Every candidate costs the same, so the center must win both rounds
  task automatic plan_flat();
    for (int job = 0; job < 2; job++) begin
      for (int n = 0; n < 4; n++) begin
        block_t b;
        b = plain_block(pick_size(n), 2);
        b.new_job = n == 0;
        b.ten = 1'(job);
        b.table_mode = 3;
        b.base_x = 400;
        b.base_y = -300;
        b.check = 1;
        plan.push_back(b);
      end
    end
  endtask

  // Stripes make three candidates of the matching step give the same
  // prediction, and a flat table and a zero base give them the same vector
  // cost, so the first of them in candidate order must win
  task automatic plan_stripes();
    for (int job = 0; job < 2; job++) begin
      for (int n = 0; n < 8; n++) begin
        block_t b;
        b = plain_block(pick_size(n % 4), 4 + n % 2);
        b.new_job = n == 0;
        b.ten = 1'(job);
        b.table_mode = 3;
        b.wait_rounds = 1'b1;
        b.check = 3;
        plan.push_back(b);
      end
    end
  endtask

  // 64 tiles at 10 bits with d = 1023 H at the center and both table
  // indices at 63: SATD 8,380,416 and cost 8,511,486. The last block
  // evaluates every candidate.
  task automatic plan_max();
    for (int n = 0; n < 4; n++) begin
      block_t b;
      b = plain_block(64, 3);
      b.new_job = n == 0;
      b.ten = 1'b1;
      b.table_top = 1'b1;
      b.kind = (n < 3) ? 1 : 0;
      b.wait_rounds = n == 3;
      b.base_x = (n == 1) ? -80 : 400;
      b.base_y = (n == 2) ? 252 : -256;
      b.check = (n < 3) ? 2 : 0;
      plan.push_back(b);
    end
  endtask

  initial begin
    int seed, blocks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 12;
    void'($urandom(seed));

    job_clear = 1'b0;
    gap_max   = 3;
    set_job(1'b0, 0, 1'b0);
    idle(4);
    if (dec_valid !== 1'b0 || fin_valid !== 1'b0) fail("valid output during reset");
    rst_n = 1'b1;
    idle(3);

    case (scenario)
      "random": plan_random(blocks, 1'b0, 1'b0);
      "clamp": plan_random(blocks, 1'b1, 1'b0);
      "b2b": begin
        gap_max = 0;
        plan_random(blocks, 1'b1, 1'b0);
      end
      "reset": plan_random(blocks, 1'b0, 1'b1);
      "flat": plan_flat();
      "stripes": plan_stripes();
      "max": plan_max();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
    run_plan();
    idle(4);

    if (dec_queue.size() != 0) fail($sformatf("%0d decisions never came out", dec_queue.size()));
    if (fin_queue.size() != 0) fail($sformatf("%0d final tiles never came out", fin_queue.size()));
    if (scenario == "max" && max_seen == 0) fail("the maximum cost decision was not seen");
    $display(
        "tb_frac_lane %s: %0d blocks, %0d slots, %0d decisions timed, %0d checked (%0d moved off the center, %0d at the maximum, %0d rounds ending on a bubble), %0d final tiles",
        scenario, blocks_sent, slots_sent, dec_timed, dec_checked, moved, max_seen, end_bubbles,
        fin_checked);
    foreach (size_seen[i]) $display("  blocks of %0d tiles: %0d", i, size_seen[i]);
    foreach (winners[i]) $display("  stripes won by candidate %0d: %0d", i, winners[i]);
    if (errors == 0 && dec_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors, %0d decisions checked", errors, dec_checked);
    end
    $finish;
  end

endmodule
