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
  localparam int FIELD_RD = 3;
  localparam int FIELD_WR = 4;

  int width;
  int height;
  int range_x;
  int range_y;
  int pitch;
  int rd_limit;
  int two_ref;
  int no_ref;
  int ten_bit;
  int coloc;
  int field_wr;
  int field_pitch;
  longint unsigned base[3];
  longint unsigned field_base[2];
  shortint unsigned pics[];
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

  function automatic int sample_bytes();
    return ten_bit ? 2 : 1;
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

  // Container bits 15:10 hold a pattern of their own, which must never
  // reach a sample
  function automatic byte unsigned upper_bits(int p, int y, int x);
    return byte'(((x * 5 + y * 3 + p * 29) % 63 + 1) << 2);
  endfunction

  // Byte at offset x of row y of picture p, as memory holds it
  function automatic byte unsigned picture_byte(int p, int y, int x);
    int s;
    if (x >= width * sample_bytes()) return pad_byte(p, y, x);
    if (!ten_bit) return byte'(sample (p, x, y));
    s = sample (p, x / 2, y);
    return (x % 2 == 0) ? byte'(s) : byte'(s >> 8) | upper_bits(p, y, x / 2);
  endfunction

  function automatic void make_pictures();
    pics = new[3 * width * height];
    foreach (pics[i]) pics[i] = shortint'(rand32() & (ten_bit ? 32'h3FF : 32'hFF));
  endfunction

  // Field memory holds a pattern of the address, so any read can be checked
  function automatic byte unsigned field_byte(longint unsigned addr);
    return byte'((addr * 32'h9E37_79B1) >> 11);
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

  // Unit rows of CTU k inside the picture
  function automatic int ctu_units(int k);
    return (ctu_nrows(k) + 15) / 16;
  endfunction

  // Field address of unit row urow of CTU k
  function automatic longint unsigned field_addr(int which, int k, int urow);
    int v = 4 * (k / ctu_cols) + urow;
    int u = 4 * (k % ctu_cols);
    return field_base[which] + longint'(v) * field_pitch + 8 * u;
  endfunction

  // Reads of one job: one per stripe and source row, one per CTU row
  function automatic int expected_reads(int pic_index);
    int n = 0;
    if (pic_index == PIC_CUR) begin
      for (int k = 0; k < ctu_cols * ctu_rows; k++) n += ctu_nrows(k);
    end else if (pic_index == FIELD_RD) begin
      if (coloc) for (int k = 0; k < ctu_cols * ctu_rows; k++) n += ctu_units(k);
    end else begin
      for (int r = 0; r < ctu_rows; r++) begin
        n += (last_stripe + 1) * (band_last_src(r) - band_first_src(r) + 1);
      end
    end
    return n;
  endfunction

  // Picture and position of an address, -1 when it is in no picture. x is
  // the byte offset in the row. The read field counts as picture FIELD_RD.
  function automatic int locate(longint unsigned addr, output int y, output int x);
    if (coloc && addr >= field_base[0] &&
        addr < field_base[0] + longint'(4 * ctu_rows) * field_pitch) begin
      y = int'((addr - field_base[0]) / field_pitch);
      x = int'((addr - field_base[0]) % field_pitch);
      return FIELD_RD;
    end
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
