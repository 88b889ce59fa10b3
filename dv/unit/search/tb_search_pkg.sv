// =============================================================================
// tb_search_pkg.sv : pictures, job settings and reference search model
// =============================================================================
package tb_search_pkg;

  // ---------------------------------------------------------------------------
  // Job settings
  // ---------------------------------------------------------------------------
  int W = 64;
  int H = 64;
  int RX = 16;
  int RY = 16;
  int CAP = 16;
  int EARLY = 0;
  int TWO_REF = 0;
  int SPATIAL = 0;
  int COLOC = 0;
  int BLOCK = 1;
  int N = 16;
  int T[64];
  int cols;
  int rows;
  int nctu;

  bit [9:0] pic_cur[];
  bit [9:0] pic_ref0[];
  bit [9:0] pic_ref1[];

  // Expected final vectors, one entry per block and reference in raster
  // order of blocks, and the co-located field, one entry per 16x16 unit
  int bcols;
  int brows;
  int ucols;
  int urows;
  bit exp_have[2][];
  int exp_x[2][];
  int exp_y[2][];
  bit field_set[2][];
  int field_x[2][];
  int field_y[2][];

  // Stand-in pressure, percent of cycles
  int win_ready_pct = 80;
  int cb_ready_pct = 70;
  int res_ready_pct = 70;
  int ctu_valid_pct = 60;
  int claim_pct = 50;
  int pctu_ready_pct = 70;
  int pq_ready_pct = 80;
  int prt_ready_pct = 70;
  int land_delay = 12;
  int fill_delay = 20;
  int free_delay = 10;

  // Errors and counts
  int error_count = 0;
  int win_reads[2];
  int left_reads;
  int cover_early_at_cap;

  function automatic void fail(string text);
    error_count++;
    if (error_count <= 20) $display("ERROR: %s", text);
  endfunction

  // Block searched by each context, learned from its current tile read
  int ctx_bx[4];
  int ctx_by[4];

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  int unsigned rng_state = 32'h1234_5678;

  function automatic void rng_seed(int unsigned seed);
    rng_state = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
    if (rng_state == 0) rng_state = 1;
  endfunction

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

  // ---------------------------------------------------------------------------
  // Samples
  // ---------------------------------------------------------------------------
  function automatic int clampi(int v, int lo, int hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic int cur_at(int x, int y);
    return pic_cur[y*W+x];
  endfunction

  // Reference samples outside the picture repeat the nearest edge sample
  function automatic int ref_at(int r, int x, int y);
    int xc = clampi(x, 0, W - 1);
    int yc = clampi(y, 0, H - 1);
    return (r != 0) ? pic_ref1[yc*W+xc] : pic_ref0[yc*W+xc];
  endfunction

  // ---------------------------------------------------------------------------
  // Reference search, written from the interface description
  // ---------------------------------------------------------------------------
  function automatic int absi(int v);
    return (v < 0) ? -v : v;
  endfunction

  function automatic int point_sad(int r, int bx, int by, int px, int py);
    int sum = 0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (bx + j < W && by + i < H)
          sum += absi(cur_at(bx + j, by + i) - ref_at(r, bx + j + px, by + i + py));
      end
    end
    return sum;
  endfunction

  function automatic int vector_cost(int px, int py, int pmv_x, int pmv_y);
    int ix = absi(px - pmv_x);
    int iy = absi(py - pmv_y);
    return T[(ix>63)?63 : ix] + T[(iy>63)?63 : iy];
  endfunction

  function automatic bit in_window(int px, int py);
    return absi(px) <= RX && absi(py) <= RY;
  endfunction

  function automatic int median3(int a, int b, int c);
    if ((a <= b && b <= c) || (c <= b && b <= a)) return b;
    if ((b <= a && a <= c) || (c <= a && a <= b)) return a;
    return c;
  endfunction

  function automatic void model_clear();
    bcols = (W + N - 1) / N;
    brows = (H + N - 1) / N;
    ucols = (W + 15) / 16;
    urows = (H + 15) / 16;
    for (int r = 0; r < 2; r++) begin
      exp_have[r]  = new[bcols * brows];
      exp_x[r]     = new[bcols * brows];
      exp_y[r]     = new[bcols * brows];
      field_set[r] = new[ucols * urows];
      field_x[r]   = new[ucols * urows];
      field_y[r]   = new[ucols * urows];
    end
  endfunction

  function automatic int block_at(int bx, int by);
    return (by / N) * bcols + bx / N;
  endfunction

  // Field unit that holds the block's top-left sample
  function automatic int unit_at(int bx, int by);
    return (by / 16) * ucols + bx / 16;
  endfunction

  // Predictors of the block in round order (left, above, above-right,
  // co-located). An unavailable one reads as zero.
  function automatic void model_predictors(input int r, input int bx, input int by,
                                           output bit avail[4], output int vx[4], output int vy[4]);
    int nx[3] = '{bx - N, bx, bx + N};
    int ny[3] = '{by, by - N, by - N};
    avail[0] = SPATIAL != 0 && bx > 0;
    avail[1] = SPATIAL != 0 && by > 0;
    avail[2] = SPATIAL != 0 && by > 0 && bx + N < W && !((bx + N) % 64 == 0 && by % 64 != 0);
    avail[3] = COLOC != 0;
    for (int n = 0; n < 3; n++) begin
      vx[n] = 0;
      vy[n] = 0;
      if (avail[n]) begin
        int b = block_at(nx[n], ny[n]);
        if (!exp_have[r][b])
          fail($sformatf("model: predictor %0d of block (%0d, %0d) ref %0d not known", n, bx, by, r
               ));
        vx[n] = exp_x[r][b];
        vy[n] = exp_y[r][b];
      end
    end
    vx[3] = avail[3] ? field_x[r][unit_at(bx, by)] : 0;
    vy[3] = avail[3] ? field_y[r][unit_at(bx, by)] : 0;
  endfunction

  // Result fields: mv x, mv y, SAD, cost, flags (bit 0 cap, 1 edge, 2 early)
  function automatic void model_search(input int r, input int bx, input int by, output int mvx,
                                       output int mvy, output int sad, output int cost,
                                       output int flags);
    int large_x[8] = '{0, -1, 1, -2, 2, -1, 1, 0};
    int large_y[8] = '{-2, -1, -1, 0, 0, 1, 1, 2};
    int small_x[4] = '{0, -1, 1, 0};
    int small_y[4] = '{-1, 0, 0, 1};
    int best_x, best_y, best_sad, best_cost;
    int cx, cy, iter, points, px, py, s, c;
    int pmv_x, pmv_y;
    bit avail[4];
    int vx[4], vy[4];
    int seen_x[$], seen_y[$];
    bit in_large, improved, stop, cap_f, edge_f, early_f, repeated;

    model_predictors(r, bx, by, avail, vx, vy);
    pmv_x     = median3(vx[0], vx[1], vx[2]);
    pmv_y     = median3(vy[0], vy[1], vy[2]);

    // Predictor round, zero first
    best_x    = 0;
    best_y    = 0;
    best_sad  = point_sad(r, bx, by, 0, 0);
    best_cost = best_sad + vector_cost(0, 0, pmv_x, pmv_y);
    cap_f     = 0;
    edge_f    = 0;
    early_f   = 0;
    seen_x.push_back(0);
    seen_y.push_back(0);
    for (int n = 0; n < 4; n++) begin
      if (!avail[n]) continue;
      repeated = 0;
      foreach (seen_x[i]) if (seen_x[i] == vx[n] && seen_y[i] == vy[n]) repeated = 1;
      if (repeated) continue;
      seen_x.push_back(vx[n]);
      seen_y.push_back(vy[n]);
      if (!in_window(vx[n], vy[n])) begin
        edge_f = 1;
        continue;
      end
      s = point_sad(r, bx, by, vx[n], vy[n]);
      c = s + vector_cost(vx[n], vy[n], pmv_x, pmv_y);
      if (c < best_cost) begin
        best_cost = c;
        best_sad  = s;
        best_x    = vx[n];
        best_y    = vy[n];
      end
    end

    stop     = 0;
    iter     = 0;
    in_large = 1;
    cx       = best_x;
    cy       = best_y;
    if (EARLY != 0 && best_cost < EARLY) begin
      cap_f   = 1;
      early_f = 1;
      stop    = 1;
    end

    while (!stop) begin
      if (iter >= CAP) begin
        cap_f = 1;
        break;
      end
      iter++;
      improved = 0;
      points   = in_large ? 8 : 4;
      for (int k = 0; k < points; k++) begin
        px = cx + (in_large ? large_x[k] : small_x[k]);
        py = cy + (in_large ? large_y[k] : small_y[k]);
        if (!in_window(px, py)) begin
          edge_f = 1;
        end else begin
          s = point_sad(r, bx, by, px, py);
          c = s + vector_cost(px, py, pmv_x, pmv_y);
          if (c < best_cost) begin
            best_cost = c;
            best_sad  = s;
            best_x    = px;
            best_y    = py;
            improved  = 1;
          end
        end
      end
      if (!in_large && !improved) break;
      if (in_large && !improved) in_large = 0;
      cx = best_x;
      cy = best_y;
      if (EARLY != 0 && best_cost < EARLY) begin
        if (iter >= CAP) cover_early_at_cap++;
        cap_f   = 1;
        early_f = 1;
        break;
      end
    end

    mvx   = best_x;
    mvy   = best_y;
    sad   = best_sad;
    cost  = best_cost;
    flags = {early_f, edge_f, cap_f};
  endfunction

  // ---------------------------------------------------------------------------
  // Pictures
  // ---------------------------------------------------------------------------
  localparam int PIC_NOISE = 0;
  localparam int PIC_SMOOTH = 1;
  localparam int PIC_FLAT = 2;
  localparam int PIC_PAN = 3;
  localparam int PIC_LOW = 4;
  localparam int PIC_MAX = 5;
  localparam int PIC_DEEP = 6;

  // Two octaves of bilinear value noise give gradients everywhere and some
  // local minima in the cost landscape.
  function automatic void make_texture(ref bit [9:0] pic[], input int w, input int h,
                                       input bit smooth);
    int coarse          [];
    int fine            [];
    int cw = w / 16 + 2;
    int fw = w / 6 + 2;
    int ch = h / 16 + 2;
    int fh = h / 6 + 2;
    coarse = new[cw * ch];
    fine   = new[fw * fh];
    foreach (coarse[i]) coarse[i] = below(256);
    foreach (fine[i]) fine[i] = below(256);
    pic = new[w * h];
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        int gx = x / 16, gy = y / 16, fx = x % 16, fy = y % 16;
        int a = coarse[gy*cw+gx] * (16 - fx) + coarse[gy*cw+gx+1] * fx;
        int b = coarse[(gy+1)*cw+gx] * (16 - fx) + coarse[(gy+1)*cw+gx+1] * fx;
        int v1 = (a * (16 - fy) + b * fy) / 256;
        int hx = x / 6, hy = y / 6, ex = x % 6, ey = y % 6;
        int c = fine[hy*fw+hx] * (6 - ex) + fine[hy*fw+hx+1] * ex;
        int d = fine[(hy+1)*fw+hx] * (6 - ex) + fine[(hy+1)*fw+hx+1] * ex;
        int v2 = (c * (6 - ey) + d * ey) / 36;
        pic[y*w+x] = smooth ? 10'(v1) : 10'((3 * v1 + v2) / 4);
      end
    end
  endfunction

  // The current picture is the reference moved by a vector per 16x16 block,
  // plus a little noise. Motion up to spread beyond the window makes the
  // search run into its edge.
  function automatic void make_moved(ref bit [9:0] cur[], ref bit [9:0] refp[], input int spread_x,
                                     input int spread_y, input int pan_x, input int pan_y,
                                     input int noise, input int top = 255);
    cur = new[W * H];
    for (int by = 0; by < H; by += 16) begin
      for (int bx = 0; bx < W; bx += 16) begin
        int mx = pan_x + between(-spread_x, spread_x);
        int my = pan_y + between(-spread_y, spread_y);
        for (int y = by; y < by + 16 && y < H; y++) begin
          for (int x = bx; x < bx + 16 && x < W; x++) begin
            int v = refp[clampi(y+my, 0, H-1)*W+clampi(x+mx, 0, W-1)] + between(-noise, noise);
            cur[y*W+x] = 10'(clampi(v, 0, top));
          end
        end
      end
    end
  endfunction

  function automatic void make_pictures(int kind, int pan_x, int pan_y);
    case (kind)
      PIC_NOISE: begin
        pic_cur  = new[W * H];
        pic_ref0 = new[W * H];
        pic_ref1 = new[W * H];
        foreach (pic_cur[i]) pic_cur[i] = 10'(below(256));
        foreach (pic_ref0[i]) pic_ref0[i] = 10'(below(256));
        foreach (pic_ref1[i]) pic_ref1[i] = 10'(below(256));
      end
      // Every difference is 1023, the largest SAD a block can have
      PIC_MAX: begin
        pic_cur  = new[W * H];
        pic_ref0 = new[W * H];
        pic_ref1 = new[W * H];
        foreach (pic_cur[i]) pic_cur[i] = 10'd1023;
        foreach (pic_ref0[i]) pic_ref0[i] = 10'd0;
        foreach (pic_ref1[i]) pic_ref1[i] = 10'd0;
      end
      // Full 10-bit range, the reference moved by a small pan
      PIC_DEEP: begin
        make_texture(pic_ref0, W, H, 1);
        make_texture(pic_ref1, W, H, 1);
        foreach (pic_ref0[i]) pic_ref0[i] = 10'(4 * pic_ref0[i] + below(4));
        foreach (pic_ref1[i]) pic_ref1[i] = 10'(4 * pic_ref1[i] + below(4));
        make_moved(pic_cur, pic_ref0, 3, 2, pan_x, pan_y, 0, 1023);
        foreach (pic_cur[i]) pic_cur[i] = 10'(clampi(pic_cur[i] + between(-8, 8), 0, 1023));
      end
      PIC_LOW: begin
        pic_cur  = new[W * H];
        pic_ref0 = new[W * H];
        pic_ref1 = new[W * H];
        foreach (pic_cur[i]) pic_cur[i] = 10'(between(100, 107));
        foreach (pic_ref0[i]) pic_ref0[i] = 10'(between(100, 107));
        foreach (pic_ref1[i]) pic_ref1[i] = 10'(between(100, 107));
      end
      PIC_FLAT: begin
        int v = below(256);
        pic_cur  = new[W * H];
        pic_ref0 = new[W * H];
        pic_ref1 = new[W * H];
        foreach (pic_cur[i]) pic_cur[i] = 10'(v);
        foreach (pic_ref0[i]) pic_ref0[i] = 10'(v);
        foreach (pic_ref1[i]) pic_ref1[i] = 10'(v);
      end
      default: begin
        int sx = (kind == PIC_PAN) ? 3 : RX + 6;
        int sy = (kind == PIC_PAN) ? 2 : RY + 4;
        make_texture(pic_ref0, W, H, kind == PIC_PAN);
        make_texture(pic_ref1, W, H, kind == PIC_PAN);
        make_moved(pic_cur, pic_ref0, sx, sy, pan_x, pan_y, 3);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Cost tables
  // ---------------------------------------------------------------------------
  localparam int TABLE_ZERO = 0;
  localparam int TABLE_LINEAR = 1;
  localparam int TABLE_SMALL = 2;
  localparam int TABLE_RANDOM = 3;
  localparam int TABLE_FALLING = 4;
  localparam int TABLE_STEEP = 5;

  function automatic void make_table(int kind);
    int slope = between(1, 40);
    for (int n = 0; n < 64; n++) begin
      case (kind)
        TABLE_ZERO:    T[n] = 0;
        TABLE_LINEAR:  T[n] = slope * n;
        TABLE_SMALL:   T[n] = below(300);
        TABLE_FALLING: T[n] = 4000 - 50 * n;
        TABLE_STEEP:   T[n] = 65535 - 1000 * n;
        default:       T[n] = below(65536);
      endcase
    end
  endfunction

endpackage
