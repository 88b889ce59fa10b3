// =============================================================================
// tb_frac_seq.sv : sequencer testbench with slot, record and release model
// =============================================================================
`include "kme_frac_defs.vh"

module tb_frac_seq;

  localparam WATCHDOG = 4000000;
  localparam JOB_CYCLES = 600000;
  localparam DEPTH = `KME_FRAC_OUT_DEPTH;
  localparam LAT = `KME_FRAC_RD_LAT;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg job_clear = 1'b0;
  reg job_stop = 1'b0;
  reg [12:0] prm_width = 13'd64;
  reg [11:0] prm_height = 12'd64;
  reg [1:0] prm_block = 2'd0;
  reg prm_two_ref = 1'b0;
  reg [6:0] prm_range_x = 7'd8;
  reg [5:0] prm_range_y = 6'd8;

  reg ctu_valid = 1'b0;
  wire ctu_ready;
  reg [5:0] ctu_col, ctu_row;
  reg ctu_row_first, ctu_row_last, ctu_last;

  reg  blk_valid = 1'b0;
  wire blk_ready;
  reg [11:0] blk_x, blk_y;
  reg [15:0] blk_mv_x, blk_pmv_x;
  reg [13:0] blk_mv_y, blk_pmv_y;
  reg [5:0] blk_flags;

  reg [3:0] cb_slot_full = 4'd0;
  wire cb_release_valid;
  wire [1:0] cb_release_slot;
  wire cb_rd_valid;
  reg cb_rd_ready = 1'b0;
  wire [1:0] cb_rd_slot, cb_rd_trow, cb_rd_tcol;
  wire [7:0] cb_rd_tag;

  reg [5:0] gd_band[2];
  reg [8:0] gd_mid[2];
  wire [1:0] gd_release;
  wire [8:0] gd_release_word[2];
  wire [1:0] rd_valid;
  reg [1:0] rd_ready = 2'b00;
  wire [12:0] rd_x[2];
  wire [12:0] rd_y[2];
  wire [1:0] rd_use[2];
  wire [7:0] rd_tag[2];
  wire row_release;

  wire ln_slot, ln_first, ln_last, ln_round_end, ln_final;
  wire [4:0] ln_cand;
  wire [1:0] ln_quad;
  wire [7:0] ln_row_mask;
  wire [1:0] ln_eval;
  wire [5:0] ln_dx, ln_dy;
  wire [7:0] ln_sel_x, ln_sel_y;
  wire [21:0] ln_base_x;
  wire [19:0] ln_base_y;

  reg  [ 1:0] dec_valid = 2'b00;
  reg  [ 9:0] dec_cand = '0;
  reg [5:0] dec_dx = '0, dec_dy = '0;
  reg [45:0] dec_satd = '0;
  reg [47:0] dec_cost = '0;
  reg [33:0] dec_vcost = '0;
  wire [17:0] bi_vcost;
  reg bi_valid = 1'b0;
  reg [22:0] bi_satd = '0;
  reg [23:0] bi_cost = '0;

  wire rec_valid, rec_bi, rec_ref, rec_fedge;
  wire [11:0] rec_block_x, rec_block_y;
  wire [9:0] rec_mv_x;
  wire [8:0] rec_mv_y;
  wire [22:0] rec_satd;
  wire [23:0] rec_cost;
  wire [2:0] rec_flags;
  reg rec_free = 1'b0;
  wire idle, done;

  kme_frac_seq u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .prm_width           (prm_width),
      .prm_height          (prm_height),
      .prm_block           (prm_block),
      .prm_two_ref         (prm_two_ref),
      .prm_range_x         (prm_range_x),
      .prm_range_y         (prm_range_y),
      .ctu_valid           (ctu_valid),
      .ctu_ready           (ctu_ready),
      .ctu_col             (ctu_col),
      .ctu_row             (ctu_row),
      .ctu_row_first       (ctu_row_first),
      .ctu_row_last        (ctu_row_last),
      .ctu_last            (ctu_last),
      .blk_valid           (blk_valid),
      .blk_ready           (blk_ready),
      .blk_x               (blk_x),
      .blk_y               (blk_y),
      .blk_mv_x            (blk_mv_x),
      .blk_mv_y            (blk_mv_y),
      .blk_pmv_x           (blk_pmv_x),
      .blk_pmv_y           (blk_pmv_y),
      .blk_flags           (blk_flags),
      .cb_slot_full        (cb_slot_full),
      .cb_release_valid    (cb_release_valid),
      .cb_release_slot     (cb_release_slot),
      .cb_rd_valid         (cb_rd_valid),
      .cb_rd_ready         (cb_rd_ready),
      .cb_rd_slot          (cb_rd_slot),
      .cb_rd_trow          (cb_rd_trow),
      .cb_rd_tcol          (cb_rd_tcol),
      .cb_rd_tag           (cb_rd_tag),
      .win0_gd_band        (gd_band[0]),
      .win0_gd_mid         (gd_mid[0]),
      .win0_gd_release     (gd_release[0]),
      .win0_gd_release_word(gd_release_word[0]),
      .win0_rd_valid       (rd_valid[0]),
      .win0_rd_ready       (rd_ready[0]),
      .win0_rd_x           (rd_x[0]),
      .win0_rd_y           (rd_y[0]),
      .win0_rd_use         (rd_use[0]),
      .win0_rd_tag         (rd_tag[0]),
      .win1_gd_band        (gd_band[1]),
      .win1_gd_mid         (gd_mid[1]),
      .win1_gd_release     (gd_release[1]),
      .win1_gd_release_word(gd_release_word[1]),
      .win1_rd_valid       (rd_valid[1]),
      .win1_rd_ready       (rd_ready[1]),
      .win1_rd_x           (rd_x[1]),
      .win1_rd_y           (rd_y[1]),
      .win1_rd_use         (rd_use[1]),
      .win1_rd_tag         (rd_tag[1]),
      .row_release         (row_release),
      .ln_slot             (ln_slot),
      .ln_first            (ln_first),
      .ln_last             (ln_last),
      .ln_round_end        (ln_round_end),
      .ln_final            (ln_final),
      .ln_cand             (ln_cand),
      .ln_quad             (ln_quad),
      .ln_row_mask         (ln_row_mask),
      .ln_eval             (ln_eval),
      .ln_dx               (ln_dx),
      .ln_dy               (ln_dy),
      .ln_sel_x            (ln_sel_x),
      .ln_sel_y            (ln_sel_y),
      .ln_base_x           (ln_base_x),
      .ln_base_y           (ln_base_y),
      .dec_valid           (dec_valid),
      .dec_cand            (dec_cand),
      .dec_dx              (dec_dx),
      .dec_dy              (dec_dy),
      .dec_satd            (dec_satd),
      .dec_cost            (dec_cost),
      .dec_vcost           (dec_vcost),
      .bi_vcost            (bi_vcost),
      .bi_valid            (bi_valid),
      .bi_satd             (bi_satd),
      .bi_cost             (bi_cost),
      .rec_valid           (rec_valid),
      .rec_bi              (rec_bi),
      .rec_ref             (rec_ref),
      .rec_block_x         (rec_block_x),
      .rec_block_y         (rec_block_y),
      .rec_mv_x            (rec_mv_x),
      .rec_mv_y            (rec_mv_y),
      .rec_satd            (rec_satd),
      .rec_cost            (rec_cost),
      .rec_flags           (rec_flags),
      .rec_fedge           (rec_fedge),
      .rec_free            (rec_free),
      .idle                (idle),
      .done                (done)
  );

  // ---------------------------------------------------------------------------
  // Model of a block, from the interface document's Refinement section
  // ---------------------------------------------------------------------------
  typedef struct {
    int x, y;
    int ctu_k, col, row;
    bit ctu_end;
    int mv_x[2], mv_y[2], pmv_x[2], pmv_y[2];
    int flags[2];
    int ncol, nrow;
    // Decisions given by the stub lanes, and the offsets they name
    int half_x[2], half_y[2];
    int best_x[2], best_y[2];
    int satd[2], cost[2], vcost[2];
    int bi_satd, bi_cost;
    bit fedge[2];
  } block_t;

  typedef struct {
    int ctu_k;
    int col, row;
    bit row_last, last;
  } ctu_t;

  block_t blocks[$];  // every block of the job, in record order
  ctu_t ctus[$];
  int taken_n;  // blocks handed to the sequencer
  int ctu_taken_n;

  int step_x[8] = '{-1, 0, 1, -1, 1, -1, 0, 1};
  int step_y[8] = '{-1, -1, -1, 0, 0, 1, 1, 1};

  int size;
  int width;
  int height;
  int rx;
  int ry;
  bit two;

  function automatic int slots_of(input int b);
    return blocks[b].ncol * blocks[b].nrow * (two ? 18 : 17);
  endfunction

  function automatic int floor_div4(input int q);
    return (q >= 0) ? q / 4 : -((-q + 3) / 4);
  endfunction

  function automatic void offset(input int b, input int cand, input int lane, output int dx,
                                 output int dy);
    if (cand == 0) begin
      dx = 0;
      dy = 0;
    end else if (cand <= 8) begin
      dx = 2 * step_x[cand-1];
      dy = 2 * step_y[cand-1];
    end else if (cand <= 16) begin
      dx = blocks[b].half_x[lane] + step_x[cand-9];
      dy = blocks[b].half_y[lane] + step_y[cand-9];
    end else begin
      dx = blocks[b].best_x[lane];
      dy = blocks[b].best_y[lane];
    end
  endfunction

  // The window rule over the whole block, written from its column ranges
  function automatic bit passes(input int b, input int lane, input int dx, input int dy);
    int qx, qy, ix, iy, c0, c1, r0, r1, x0, y0;
    qx = 4 * blocks[b].mv_x[lane] + dx;
    qy = 4 * blocks[b].mv_y[lane] + dy;
    ix = floor_div4(qx);
    iy = floor_div4(qy);
    c0 = blocks[b].x + ix - ((qx & 3) != 0 ? 3 : 0);
    c1 = blocks[b].x + ix + size - 1 + ((qx & 3) != 0 ? 4 : 0);
    r0 = blocks[b].y + iy - ((qy & 3) != 0 ? 3 : 0);
    r1 = blocks[b].y + iy + size - 1 + ((qy & 3) != 0 ? 4 : 0);
    x0 = 64 * blocks[b].col;
    y0 = 64 * blocks[b].row;
    return c0 >= x0 - rx && c1 <= x0 + 63 + rx && r0 >= y0 - ry && r1 <= y0 + 63 + ry;
  endfunction

  function automatic int clamp(input int value, input int lo, input int hi);
    return (value < lo) ? lo : (value > hi) ? hi : value;
  endfunction

  typedef struct {
    bit first, last, round_end, final_pass;
    int cand, quad, mask;
    bit eval[2];
    int dx[2], dy[2], sel_x[2], sel_y[2], base_x[2], base_y[2];
    int rd_x[2], rd_y[2], use_hi[2];
    int slot, trow, tcol;
    bit clamped;
  } slot_t;

  function automatic slot_t expect_slot(input int b, input int pos);
    slot_t s;
    int tiles, t, c, tc, tr, tx, ty, x0, y0, ox, oy;
    tiles = blocks[b].ncol * blocks[b].nrow;
    c = pos / tiles;
    t = pos % tiles;
    tr = t / blocks[b].ncol;
    tc = t % blocks[b].ncol;
    tx = blocks[b].x + 8 * tc;
    ty = blocks[b].y + 8 * tr;
    x0 = 64 * blocks[b].col;
    y0 = 64 * blocks[b].row;
    s.first = (t == 0);
    s.last = (t == tiles - 1);
    s.round_end = s.last && (c == 8 || c == 16);
    s.final_pass = (c == 17);
    s.cand = c;
    s.quad = ((ty % 16 >= 8) ? 2 : 0) + ((tx % 16 >= 8) ? 1 : 0);
    s.mask = 0;
    for (int i = 0; i < 8; i++) if (ty + i < height) s.mask |= 1 << i;
    s.slot = blocks[b].ctu_k % 4;
    s.trow = (ty % 64) / 16;
    s.tcol = (tx % 64) / 16;
    s.clamped = 1'b0;
    for (int l = 0; l < 2; l++) begin
      int dx, dy;
      offset(b, c, l, dx, dy);
      s.dx[l] = dx;
      s.dy[l] = dy;
      s.eval[l] = (l == 0 || two) && passes(b, l, dx, dy);
      ox = clamp(tx + blocks[b].mv_x[l] - 4, x0 - rx, x0 + 48 + rx);
      oy = clamp(ty + blocks[b].mv_y[l] - 4, y0 - ry, y0 + 48 + ry);
      s.rd_x[l] = ox + 64;
      s.rd_y[l] = oy + 64;
      s.use_hi[l] = (ox % 16) != 0;
      if (ox != tx + blocks[b].mv_x[l] - 4 || oy != ty + blocks[b].mv_y[l] - 4) s.clamped = 1'b1;
      s.sel_x[l]  = s.eval[l] ? tx + blocks[b].mv_x[l] + floor_div4(dx) - ox : 0;
      s.sel_y[l]  = s.eval[l] ? ty + blocks[b].mv_y[l] + floor_div4(dy) - oy : 0;
      s.base_x[l] = 4 * (blocks[b].mv_x[l] - blocks[b].pmv_x[l]);
      s.base_y[l] = 4 * (blocks[b].mv_y[l] - blocks[b].pmv_y[l]);
    end
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Counters and failure report
  // ---------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned slots_checked = 0;
  int unsigned reads_checked = 0;
  int unsigned records_checked = 0;
  int unsigned releases_checked = 0;
  int unsigned skips_seen = 0;
  int unsigned clamps_seen = 0;
  int unsigned masks_seen = 0;
  int unsigned room_waits = 0;
  int unsigned stops = 0;
  int unsigned jobs_done = 0;
  int unsigned round_slots = 0;
  int unsigned round_cycles = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------
  // Job plan
  // ---------------------------------------------------------------------------
  string scenario;
  int ready_pct;
  int blk_pct;
  int drain_pct;
  int dec_lat_max;
  int bi_lat_max;
  int stop_at;
  bit limit_vectors;

  function automatic int pick_mv(input int range);
    int roll;
    roll = $urandom_range(0, 99);
    if (limit_vectors || roll < 25) return ($urandom_range(0, 1) == 0) ? -range : range;
    if (roll < 40) return ($urandom_range(0, 1) == 0) ? -range + 1 : range - 1;
    return $urandom_range(0, 2 * range) - range;
  endfunction

  task automatic plan_job(input int job);
    int ncx, ncy, k;
    prm_block = $urandom_range(0, 3);
    size = 8 << prm_block;
    two = $urandom_range(0, 1);
    rx = $urandom_range(8, 64);
    ry = $urandom_range(8, 32);
    if ($urandom_range(0, 3) == 0) rx = ($urandom_range(0, 1) == 0) ? 8 : 64;
    if ($urandom_range(0, 3) == 0) ry = ($urandom_range(0, 1) == 0) ? 8 : 32;
    if (prm_block == 0) begin
      width  = 8 * $urandom_range(8, 20);
      height = $urandom_range(64, 136);
    end else begin
      width  = 8 * $urandom_range(8, 40);
      height = $urandom_range(64, 200);
    end
    if (job == 0) begin
      width  = 136;
      height = 70;
    end
    limit_vectors = ($urandom_range(0, 4) == 0);
    ready_pct = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(40, 95);
    blk_pct = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(20, 95);
    drain_pct = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(2, 60);
    dec_lat_max = $urandom_range(1, 30);
    bi_lat_max = ($urandom_range(0, 3) == 0) ? 400 : 40;
    stop_at = 0;
    if (scenario == "rate") begin
      ready_pct = 100;
      blk_pct   = 100;
      drain_pct = 100;
    end
    if (scenario == "stop" || (scenario == "random" && $urandom_range(0, 4) == 0))
      stop_at = $urandom_range(50, 4000);
    prm_width   = width;
    prm_height  = height;
    prm_two_ref = two;
    prm_range_x = rx;
    prm_range_y = ry;

    blocks.delete();
    ctus.delete();
    ncx = (width + 63) / 64;
    ncy = (height + 63) / 64;
    k   = 0;
    for (int cy = 0; cy < ncy; cy++) begin
      for (int cx = 0; cx < ncx; cx++) begin
        ctu_t c;
        int last_bx, last_by;
        c.ctu_k = k;
        c.col = cx;
        c.row = cy;
        c.row_last = (cx == ncx - 1);
        c.last = (cx == ncx - 1) && (cy == ncy - 1);
        ctus.push_back(c);
        last_bx = -1;
        last_by = -1;
        for (int by = 64 * cy; by < 64 * cy + 64 && by < height; by += size) begin
          for (int bx = 64 * cx; bx < 64 * cx + 64 && bx < width; bx += size) begin
            block_t b;
            b.x = bx;
            b.y = by;
            b.ctu_k = k;
            b.col = cx;
            b.row = cy;
            b.ctu_end = 1'b0;
            for (int l = 0; l < 2; l++) begin
              b.mv_x[l]  = (l == 0 || two) ? pick_mv(rx) : 0;
              b.mv_y[l]  = (l == 0 || two) ? pick_mv(ry) : 0;
              b.pmv_x[l] = (l == 0 || two) ? $urandom_range(0, 2 * rx) - rx : 0;
              b.pmv_y[l] = (l == 0 || two) ? $urandom_range(0, 2 * ry) - ry : 0;
              b.flags[l] = (l == 0 || two) ? $urandom_range(0, 7) : 0;
              b.fedge[l] = 1'b0;
            end
            b.ncol = (((width - bx < size) ? width - bx : size) + 7) / 8;
            b.nrow = (((height - by < size) ? height - by : size) + 7) / 8;
            blocks.push_back(b);
          end
        end
        blocks[blocks.size()-1].ctu_end = 1'b1;
        k++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stub state
  // ---------------------------------------------------------------------------
  // Fetch of current CTUs and reference bands, with the guard's words
  int fill_k;
  int slot_owner[4];
  int slot_wait [4];
  int lo[2], mid[2], hi[2], band[2];
  int land_due[2][$];
  int restart_wait;
  bit restart_pend;

  // Read responses, KME_FRAC_RD_LAT cycles after the request
  int resp_tag[$];
  int resp_due[$];
  int read_seq;
  int ln_seq;

  // Model pointers: reads and lane slots walk the same sequence
  int rd_b, rd_pos, ln_b, ln_pos;

  // Decisions and bi results waiting for their cycle
  typedef struct {
    int due;
    int b;
    int round;
  } event_t;
  event_t decs[$];
  event_t bis[$];
  int last_dec_due;

  // Records
  int rec_b, rec_step, held;
  int release_due;
  int release_ctu;
  bit last_released;
  int round_start;
  bit round_open;

  // Output of the lanes' choice among evaluated candidates
  function automatic void choose(input int b, input int round, input int lane, output int dx,
                                 output int dy);
    int pick[$];
    int c0, c1;
    c0 = (round == 1) ? 0 : 9;
    c1 = (round == 1) ? 8 : 16;
    for (int c = c0; c <= c1; c++) begin
      int ox, oy;
      offset(b, c, lane, ox, oy);
      if (passes(b, lane, ox, oy)) pick.push_back(c);
    end
    if (round == 2 && (pick.size() == 0 || $urandom_range(0, 2) == 0)) begin
      dx = blocks[b].half_x[lane];
      dy = blocks[b].half_y[lane];
    end else begin
      int c;
      c = pick[$urandom_range(0, pick.size()-1)];
      offset(b, c, lane, dx, dy);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle model
  // ---------------------------------------------------------------------------
  int phase;  // 0 idle, 1 running, 2 stopping

  task automatic start_job();
    fill_k = 0;
    for (int s = 0; s < 4; s++) begin
      slot_owner[s] = -1;
      slot_wait[s]  = $urandom_range(0, 30);
    end
    for (int w = 0; w < 2; w++) begin
      lo[w]   = 0;
      mid[w]  = 0;
      hi[w]   = 0;
      band[w] = 0;
      land_due[w].delete();
    end
    restart_pend = 0;
    resp_tag.delete();
    resp_due.delete();
    decs.delete();
    bis.delete();
    read_seq = 0;
    ln_seq = 0;
    rd_b = 0;
    rd_pos = 0;
    ln_b = 0;
    ln_pos = 0;
    taken_n = 0;
    ctu_taken_n = 0;
    rec_b = 0;
    rec_step = 0;
    held = 0;
    release_due = -1;
    last_released = 0;
    last_dec_due = 0;
    round_open = 0;
  endtask

  function automatic int max_word();
    return ((64 * ((width + 63) / 64 - 1) + 127 + rx) >> 4);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !job_clear && phase != 0) model_cycle();
  end

  task automatic model_cycle();
    // --- Reads leaving now, checked against the model
    if (cb_rd_valid) begin
      slot_t s;
      if (rd_b >= taken_n) fail("read with no block taken");
      else begin
        s = expect_slot(rd_b, rd_pos);
        if (cb_rd_slot != s.slot || cb_rd_trow != s.trow || cb_rd_tcol != s.tcol)
          fail($sformatf(
               "block %0d pos %0d current read slot/trow/tcol %0d/%0d/%0d expected %0d/%0d/%0d",
               rd_b,
               rd_pos,
               cb_rd_slot,
               cb_rd_trow,
               cb_rd_tcol,
               s.slot,
               s.trow,
               s.tcol
               ));
        for (int l = 0; l < 2; l++) begin
          if (l == 1 && !two) begin
            if (rd_valid[1]) fail("reference 1 read with one reference");
          end else begin
            if (!rd_valid[l]) fail("window read missing");
            if (rd_x[l] != s.rd_x[l] || rd_y[l] != s.rd_y[l] || rd_use[l] != {s.use_hi[l][0], 1'b1})
              fail($sformatf(
                   "block %0d pos %0d lane %0d read %0d,%0d use %b expected %0d,%0d use %0d",
                   rd_b,
                   rd_pos,
                   l,
                   rd_x[l],
                   rd_y[l],
                   rd_use[l],
                   s.rd_x[l],
                   s.rd_y[l],
                   s.use_hi[l]
                   ));
            // The window's hazard rule: words in [lo, mid) of the current band
            if (band[l] != blocks[rd_b].row || (rd_x[l] >> 4) < lo[l] ||
                (rd_x[l] >> 4) + rd_use[l][1] >= mid[l])
              fail($sformatf(
                   "lane %0d read word %0d outside lo %0d mid %0d band %0d",
                   l,
                   rd_x[l] >> 4,
                   lo[l],
                   mid[l],
                   band[l]
                   ));
          end
        end
        if (cb_slot_full[cb_rd_slot] == 1'b0) fail("current read of a slot that is not full");
        if (s.clamped) clamps_seen++;
        if (cb_rd_tag != read_seq[7:0] || rd_tag[0] != read_seq[7:0]) fail("read tag out of order");
        resp_tag.push_back(read_seq);
        resp_due.push_back(cycle + LAT);
        read_seq++;
        reads_checked++;

        // Round span for the rate
        if (s.first && (s.cand == 0 || s.cand == 9 || s.cand == 17)) begin
          round_start = cycle;
          round_open  = 1;
        end
        round_slots++;
        if (s.last && (s.cand == 8 || s.cand == 16 || s.cand == 17) && round_open) begin
          round_cycles += cycle - round_start + 1;
          round_open = 0;
        end

        rd_pos++;
        if (rd_pos == slots_of(rd_b)) begin
          if (blocks[rd_b].ctu_end) begin
            release_due = cycle + 1;
            release_ctu = blocks[rd_b].ctu_k;
          end
          rd_b++;
          rd_pos = 0;
        end
      end
    end else if (rd_valid != 2'b00) begin
      fail("window read without the current buffer read");
    end
    if (cb_rd_valid && !(cb_rd_ready && rd_ready[0] && (rd_ready[1] || !two)))
      fail("read while a port is not ready");

    // --- Slot descriptors, with the read responses of the same cycle
    if (resp_due.size() != 0 && resp_due[0] == cycle) begin
      if (!ln_slot) fail("read data arrived without its slot");
      else if (resp_tag[0] != ln_seq) fail("slot and read data out of step");
      void'(resp_due.pop_front());
      void'(resp_tag.pop_front());
    end else if (ln_slot) begin
      fail("slot without its read data");
    end
    if (ln_slot) begin
      slot_t s;
      s = expect_slot(ln_b, ln_pos);
      if (ln_first != s.first || ln_last != s.last || ln_round_end != s.round_end ||
          ln_final != s.final_pass || ln_cand != s.cand || ln_quad != s.quad ||
          ln_row_mask != s.mask[7:0])
        fail($sformatf(
             "block %0d pos %0d framing f%0d l%0d e%0d F%0d c%0d q%0d m%h expected f%0d l%0d e%0d F%0d c%0d q%0d m%h",
             ln_b,
             ln_pos,
             ln_first,
             ln_last,
             ln_round_end,
             ln_final,
             ln_cand,
             ln_quad,
             ln_row_mask,
             s.first,
             s.last,
             s.round_end,
             s.final_pass,
             s.cand,
             s.quad,
             s.mask[7:0]
             ));
      if (s.mask != 255) masks_seen++;
      for (int l = 0; l < (two ? 2 : 1); l++) begin
        if (ln_eval[l] != s.eval[l] || $signed(
                ln_dx[3*l+:3]
            ) != s.dx[l] || $signed(
                ln_dy[3*l+:3]
            ) != s.dy[l] || ln_sel_x[4*l+:4] != s.sel_x[l] || ln_sel_y[4*l+:4] != s.sel_y[l] ||
                $signed(
                ln_base_x[11*l+:11]
            ) != s.base_x[l] || $signed(
                ln_base_y[10*l+:10]
            ) != s.base_y[l])
          fail($sformatf(
               "block %0d pos %0d lane %0d eval %0d d %0d,%0d sel %0d,%0d base %0d,%0d expected eval %0d d %0d,%0d sel %0d,%0d base %0d,%0d",
               ln_b,
               ln_pos,
               l,
               ln_eval[l],
               $signed(
                   ln_dx[3*l+:3]
               ),
               $signed(
                   ln_dy[3*l+:3]
               ),
               ln_sel_x[4*l+:4],
               ln_sel_y[4*l+:4],
               $signed(
                   ln_base_x[11*l+:11]
               ),
               $signed(
                   ln_base_y[10*l+:10]
               ),
               s.eval[l],
               s.dx[l],
               s.dy[l],
               s.sel_x[l],
               s.sel_y[l],
               s.base_x[l],
               s.base_y[l]
               ));
        // Every evaluated slot stays inside its 16x16 region
        if (s.eval[l]) begin
          int fx, fy;
          fx = s.dx[l] & 3;
          fy = s.dy[l] & 3;
          if ((fx != 0 && (s.sel_x[l] < 3 || s.sel_x[l] + 11 > 15)) || (fx == 0 && s.sel_x[l] + 7 > 15) ||
              (fy != 0 && (s.sel_y[l] < 3 || s.sel_y[l] + 11 > 15)) || (fy == 0 && s.sel_y[l] + 7 > 15))
            fail($sformatf(
                 "block %0d pos %0d lane %0d region select %0d,%0d out of the region",
                 ln_b,
                 ln_pos,
                 l,
                 s.sel_x[l],
                 s.sel_y[l]
                 ));
        end else if (s.cand >= 1 && s.cand <= 16 && (l == 0 || two)) begin
          blocks[ln_b].fedge[l] = 1'b1;
          skips_seen++;
        end
      end
      if (!two && ln_eval[1]) fail("lane 1 evaluates with one reference");

      // Stub lanes and bi unit answer after their latency
      if (ln_round_end) begin
        event_t e;
        e.due = cycle + $urandom_range(1, dec_lat_max);
        if (e.due <= last_dec_due) e.due = last_dec_due + 1;
        last_dec_due = e.due;
        e.b = ln_b;
        e.round = (ln_cand == 8) ? 1 : 2;
        decs.push_back(e);
      end
      if (ln_final && ln_last) begin
        event_t e;
        e.due = cycle + $urandom_range(2, bi_lat_max);
        e.b = ln_b;
        e.round = 3;
        bis.push_back(e);
      end
      ln_seq++;
      slots_checked++;
      ln_pos++;
      if (ln_pos == slots_of(ln_b)) begin
        ln_b++;
        ln_pos = 0;
      end
    end

    // --- Releases
    if (release_due >= 0 && cycle > release_due) begin
      fail($sformatf("release of CTU %0d missing", release_ctu));
      release_due = -1;
    end
    if (cb_release_valid) begin
      ctu_t c;
      if (release_due != cycle) fail("release without the CTU's last read before it");
      else begin
        c = ctus[release_ctu];
        if (cb_release_slot != release_ctu % 4) fail("release of the wrong slot");
        if (row_release != c.row_last) fail("row release does not follow the row end");
        if (gd_release != (c.row_last ? 2'b00 : {two, 1'b1})) fail("guard release ports wrong");
        if (!c.row_last && (gd_release_word[0] != ((64 * (c.col + 1) + 64 - rx) >> 4) ||
                            (two && gd_release_word[1] != gd_release_word[0])))
          fail($sformatf(
               "guard release word %0d expected %0d",
               gd_release_word[0],
               (64 * (c.col + 1) + 64 - rx) >> 4
               ));
        if (c.last) last_released = 1;
        releases_checked++;
      end
      release_due = -1;
      // Fetch side: the slot empties and the guards move on
      slot_owner[cb_release_slot] = -1;
      slot_wait[cb_release_slot] = $urandom_range(1, 30);
      for (int w = 0; w < 2; w++) begin
        if (gd_release[w]) begin
          if (gd_release_word[w] < lo[w] || gd_release_word[w] > mid[w])
            fail("guard release outside [lo, mid]");
          lo[w] = gd_release_word[w];
        end
      end
      if (row_release) begin
        restart_pend = 1;
        restart_wait = $urandom_range(1, 20);
      end
    end else if (row_release || gd_release != 2'b00) begin
      fail("guard or row release without a slot release");
    end

    // --- Decisions and bi results due now
    dec_valid <= 2'b00;
    if (decs.size() != 0 && decs[0].due == cycle) begin
      event_t e;
      int dx, dy;
      e = decs.pop_front();
      for (int l = 0; l < 2; l++) begin
        if (l == 1 && !two) begin
          dx = $urandom_range(0, 6) - 3;
          dy = $urandom_range(0, 6) - 3;
        end else begin
          choose(e.b, e.round, l, dx, dy);
        end
        if (e.round == 1) begin
          blocks[e.b].half_x[l] = (l == 1 && !two) ? 0 : dx;
          blocks[e.b].half_y[l] = (l == 1 && !two) ? 0 : dy;
        end else begin
          blocks[e.b].best_x[l] = dx;
          blocks[e.b].best_y[l] = dy;
          blocks[e.b].satd[l]   = $urandom_range(0, (1 << 23) - 1);
          blocks[e.b].cost[l]   = $urandom_range(0, (1 << 24) - 1);
          blocks[e.b].vcost[l]  = $urandom_range(0, (1 << 17) - 1);
        end
        dec_dx[3*l+:3] <= dx[2:0];
        dec_dy[3*l+:3] <= dy[2:0];
        dec_cand[5*l+:5] <= $urandom_range(0, 17);
        dec_satd[23*l+:23] <= blocks[e.b].satd[l][22:0];
        dec_cost[24*l+:24] <= blocks[e.b].cost[l][23:0];
        dec_vcost[17*l+:17] <= blocks[e.b].vcost[l][16:0];
      end
      dec_valid <= 2'b11;
    end
    bi_valid <= 1'b0;
    if (bis.size() != 0 && bis[0].due <= cycle) begin
      event_t e;
      e = bis.pop_front();
      if (bi_vcost != blocks[e.b].vcost[0] + blocks[e.b].vcost[1])
        fail($sformatf(
             "bi_vcost %0d expected %0d", bi_vcost, blocks[e.b].vcost[0] + blocks[e.b].vcost[1]));
      blocks[e.b].bi_satd = $urandom_range(0, (1 << 23) - 1);
      blocks[e.b].bi_cost = $urandom_range(0, (1 << 24) - 1);
      bi_satd  <= blocks[e.b].bi_satd[22:0];
      bi_cost  <= blocks[e.b].bi_cost[23:0];
      bi_valid <= 1'b1;
    end

    // --- Records, in output order, and the room they take
    if (rec_valid) begin
      if (rec_b >= taken_n) fail("record of a block not taken");
      else begin
        block_t b;
        b = blocks[rec_b];
        if (rec_step < 2) begin
          int l, mvx, mvy;
          l   = rec_step;
          mvx = 4 * b.mv_x[l] + b.best_x[l];
          mvy = 4 * b.mv_y[l] + b.best_y[l];
          if (rec_bi || rec_ref != l || rec_block_x != b.x || rec_block_y != b.y ||
              rec_mv_x != mvx[9:0] || rec_mv_y != mvy[8:0] || rec_satd != b.satd[l][22:0] ||
              rec_cost != b.cost[l][23:0] || rec_flags != b.flags[l][2:0] || rec_fedge != b.fedge[l])
            fail($sformatf(
                 "block %0d uni record %0d: bi %0d ref %0d at %0d,%0d mv %0d,%0d fedge %0d, expected ref %0d at %0d,%0d mv %0d,%0d fedge %0d",
                 rec_b,
                 l,
                 rec_bi,
                 rec_ref,
                 rec_block_x,
                 rec_block_y,
                 $signed(
                     rec_mv_x
                 ),
                 $signed(
                     rec_mv_y
                 ),
                 rec_fedge,
                 l,
                 b.x,
                 b.y,
                 mvx,
                 mvy,
                 b.fedge[l]
                 ));
        end else begin
          if (!rec_bi || rec_block_x != b.x || rec_block_y != b.y || rec_satd != b.bi_satd[22:0] ||
              rec_cost != b.bi_cost[23:0])
            fail($sformatf("block %0d bi record wrong", rec_b));
        end
        records_checked++;
        rec_step++;
        if (rec_step == (two ? 3 : 1)) begin
          rec_step = 0;
          rec_b++;
        end
      end
      held++;
      if (held > DEPTH) fail("more records held than the output FIFO has");
    end
    rec_free <= 1'b0;
    if (held > 0 && $urandom_range(1, 100) <= drain_pct) begin
      held--;
      rec_free <= 1'b1;
    end

    // --- Block and CTU intake
    if (blk_valid && blk_ready) begin
      if (job_stop) fail("block taken under stop");
      taken_n++;
    end
    if (blk_valid && !blk_ready && u_dut.room_reg < (two ? 3 : 1)) room_waits++;
    if (ctu_valid && ctu_ready) begin
      if (job_stop) fail("CTU taken under stop");
      ctu_taken_n++;
    end
    drive_inputs();
    fetch_model();
  endtask

  task automatic drive_inputs();
    bit blk_hold;
    // Blocks in record order, held once offered
    blk_hold = blk_valid && !blk_ready;
    if (!blk_hold) begin
      if (taken_n < blocks.size() && $urandom_range(1, 100) <= blk_pct) begin
        block_t b;
        b = blocks[taken_n];
        blk_valid <= 1'b1;
        blk_x     <= b.x;
        blk_y     <= b.y;
        blk_mv_x  <= {b.mv_x[1][7:0], b.mv_x[0][7:0]};
        blk_mv_y  <= {b.mv_y[1][6:0], b.mv_y[0][6:0]};
        blk_pmv_x <= {b.pmv_x[1][7:0], b.pmv_x[0][7:0]};
        blk_pmv_y <= {b.pmv_y[1][6:0], b.pmv_y[0][6:0]};
        blk_flags <= {b.flags[1][2:0], b.flags[0][2:0]};
      end else begin
        blk_valid <= 1'b0;
      end
    end
    // The walk stops under job_stop
    if (!(ctu_valid && !ctu_ready)) begin
      if (!job_stop && ctu_taken_n < ctus.size()) begin
        ctu_t c;
        c = ctus[ctu_taken_n];
        ctu_valid     <= 1'b1;
        ctu_col       <= c.col;
        ctu_row       <= c.row;
        ctu_row_first <= (c.col == 0);
        ctu_row_last  <= c.row_last;
        ctu_last      <= c.last;
      end else begin
        ctu_valid <= 1'b0;
      end
    end
    if (job_stop) ctu_valid <= 1'b0;
    cb_rd_ready <= ($urandom_range(1, 100) <= ready_pct);
    rd_ready[0] <= ($urandom_range(1, 100) <= ready_pct);
    rd_ready[1] <= ($urandom_range(1, 100) <= ready_pct);
  endtask

  task automatic fetch_model();
    // Current CTUs fill their slots in walk order
    for (int s = 0; s < 4; s++) begin
      if (slot_owner[s] < 0 && fill_k < ctus.size() && fill_k % 4 == s) begin
        if (slot_wait[s] > 0) slot_wait[s]--;
        else begin
          slot_owner[s] = fill_k;
          fill_k++;
        end
      end
    end
    for (int s = 0; s < 4; s++) cb_slot_full[s] <= (slot_owner[s] >= 0);

    // Reference bands: claim four words at a time, land them later
    if (restart_pend) begin
      if (restart_wait > 0) restart_wait--;
      else begin
        restart_pend = 0;
        for (int w = 0; w < 2; w++) begin
          band[w] = band[w] + 1;
          lo[w]   = 0;
          mid[w]  = 0;
          hi[w]   = 0;
          land_due[w].delete();
        end
      end
    end
    for (int w = 0; w < 2; w++) begin
      if (!restart_pend && hi[w] + 4 - lo[w] <= 16 && hi[w] <= max_word() && $urandom_range(
              0, 3
          ) == 0) begin
        hi[w] += 4;
        land_due[w].push_back(cycle + $urandom_range(2, 12));
      end
      if (land_due[w].size() != 0 && land_due[w][0] <= cycle) begin
        void'(land_due[w].pop_front());
        mid[w] += 4;
      end
      gd_band[w] <= band[w];
      gd_mid[w]  <= mid[w];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  int jobs;
  int seed;

  initial begin
    int job_start;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 4;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    phase = 0;
    gd_band[0] = 0;
    gd_band[1] = 0;
    gd_mid[0] = 0;
    gd_mid[1] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int job = 0; job < jobs; job++) begin
      plan_job(job);
      start_job();
      job_stop  <= 1'b0;
      job_clear <= 1'b1;
      @(posedge clk);
      job_clear <= 1'b0;
      phase = 1;
      job_start = cycle;
      $display(
          "job %0d: %0dx%0d block %0d refs %0d RX %0d RY %0d blocks %0d ready %0d%% drain %0d%% stop %0d",
          job, width, height, size, two ? 2 : 1, rx, ry, blocks.size(), ready_pct, drain_pct,
          stop_at);
      while (1) begin
        @(posedge clk);
        if (stop_at != 0 && cycle - job_start == stop_at && !done) begin
          job_stop <= 1'b1;
          stops++;
        end
        if (done && !job_stop) break;
        if (job_stop && idle && decs.size() == 0 && bis.size() == 0 && cycle - job_start > stop_at + 4)
          break;
        if (cycle - job_start > JOB_CYCLES) begin
          fail($sformatf(
               "job %0d did not end: read block %0d, lane block %0d, taken %0d",
               job,
               rd_b,
               ln_b,
               taken_n
               ));
          break;
        end
      end
      // Every block taken has pushed its records, and the output FIFO
      // drains before the next job_clear as the trailer requires
      repeat (4) @(posedge clk);
      while (held != 0) @(posedge clk);
      if (rec_b != taken_n) fail($sformatf("records of %0d blocks for %0d taken", rec_b, taken_n));
      if (!job_stop && (taken_n != blocks.size() || !last_released))
        fail("job done before every block and release");
      if (!idle) fail("not idle at the end of the job");
      if (job_stop && done && taken_n != blocks.size()) fail("done after a stop with blocks left");
      if (!job_stop) jobs_done++;
      phase = 0;
      rec_free  <= 1'b0;
      job_stop  <= 1'b0;
      blk_valid <= 1'b0;
      ctu_valid <= 1'b0;
      repeat (3) @(posedge clk);
    end

    $display(
        "slots %0d, reads %0d, records %0d, releases %0d, skips %0d, clamped reads %0d, cut masks %0d, room waits %0d, stops %0d, done jobs %0d",
        slots_checked, reads_checked, records_checked, releases_checked, skips_seen, clamps_seen,
        masks_seen, room_waits, stops, jobs_done);
    if (round_cycles != 0)
      $display(
          "slot rate inside rounds: %0d slots in %0d cycles (%0.3f per cycle)",
          round_slots,
          round_cycles,
          real'(round_slots) / real'(round_cycles)
      );
    if (scenario == "rate" && round_slots != round_cycles)
      fail("rounds did not issue one slot per cycle");
    if (errors == 0 && slots_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
