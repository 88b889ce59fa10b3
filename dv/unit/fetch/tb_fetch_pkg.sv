// =============================================================================
// tb_fetch_pkg.sv : pictures, job geometry and checks for fetch
// =============================================================================
package tb_fetch_pkg;

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  localparam int PIC_CUR = 0;
  localparam int PIC_REF0 = 1;
  localparam int PIC_REF1 = 2;

  int width;
  int height;
  int range_x;
  int range_y;
  int pitch;
  int rd_limit;
  int two_ref;
  longint unsigned base[3];
  byte unsigned pics[];
  int ctu_cols;
  int ctu_rows;
  int last_stripe;

  int errors;
  int unsigned rng_state = 32'h1234_5678;
  longint cycle;

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  // A private xorshift keeps every run repeatable on any simulator
  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rand32() % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit rand_pct(int pct);
    return int'(rand32() % 100) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Pictures
  // ---------------------------------------------------------------------------
  function automatic int clamp(int v, int lo, int hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic int sample (int p, int x, int y);
    return int'(pics[(p*height+y)*width+x]);
  endfunction

  // R(x, y) of the interface, nearest picture sample
  function automatic int ref_sample(int p, int x, int y);
    return sample (p, clamp(x, 0, width - 1), clamp(y, 0, height - 1));
  endfunction

  // Bytes past the row end follow a pattern of their own, so one that leaks
  // into a window or slot fails the sample checks
  function automatic byte unsigned pad_byte(int p, int y, int x);
    return byte'((x * 7 + y * 13 + p * 101) ^ 8'h5A);
  endfunction

  function automatic void make_pictures();
    pics = new[3 * width * height];
    foreach (pics[i]) pics[i] = byte'(rand32());
  endfunction

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  function automatic void setup_geometry();
    ctu_cols    = (width + 63) / 64;
    ctu_rows    = (height + 63) / 64;
    last_stripe = ((64 * (ctu_cols - 1) + 127 + range_x) / 16) / 4;
  endfunction

  function automatic int band_first_src(int r);
    return clamp(64 * r - range_y, 0, height - 1);
  endfunction

  function automatic int band_last_src(int r);
    return clamp(64 * r + 63 + range_y, 0, height - 1);
  endfunction

  function automatic int ctu_nrows(int k);
    return (height - 64 * (k / ctu_cols) >= 64) ? 64 : height - 64 * (k / ctu_cols);
  endfunction

  function automatic int ctu_ncols(int k);
    return (width - 64 * (k % ctu_cols) >= 64) ? 64 : width - 64 * (k % ctu_cols);
  endfunction

  // Reads of one job: one per stripe and source row, one per CTU row
  function automatic int expected_reads(int pic_index);
    int n = 0;
    if (pic_index == PIC_CUR) begin
      for (int k = 0; k < ctu_cols * ctu_rows; k++) n += ctu_nrows(k);
    end else begin
      for (int r = 0; r < ctu_rows; r++) begin
        n += (last_stripe + 1) * (band_last_src(r) - band_first_src(r) + 1);
      end
    end
    return n;
  endfunction

  // Picture and position of an address, -1 when it is in no picture
  function automatic int locate(longint unsigned addr, output int y, output int x);
    for (int p = 0; p < 3; p++) begin
      if (p == PIC_REF1 && !two_ref) continue;
      if (addr >= base[p] && addr < base[p] + longint'(height) * pitch) begin
        y = int'((addr - base[p]) / pitch);
        x = int'((addr - base[p]) % pitch);
        return p;
      end
    end
    y = 0;
    x = 0;
    return -1;
  endfunction

endpackage
