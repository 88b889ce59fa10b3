// =============================================================================
// tb_fetch_reduce_pkg.sv : full-resolution picture and lowres reference
// =============================================================================
package tb_fetch_reduce_pkg;
  import tb_fetch_pkg::*;

  // ---------------------------------------------------------------------------
  // Full-resolution current picture
  // ---------------------------------------------------------------------------
  // The lowres geometry of tb_fetch_pkg (width, height, pitch) describes the
  // references and the walk. The current picture has its own.
  int full_width;
  int full_height;
  int full_pitch;
  longint unsigned full_base;
  shortint unsigned full_pic[];
  int max_value;

  function automatic void make_full_picture(int style);
    full_pic = new[full_width * full_height];
    foreach (full_pic[i]) begin
      case (style)
        1: full_pic[i] = shortint'(max_value);
        2: full_pic[i] = shortint'((i % full_width) * 3 + (i / full_width)) & shortint'(max_value);
        default: full_pic[i] = shortint'(rand32() & unsigned'(max_value));
      endcase
    end
  endfunction

  // F(x, y) of the interface, coordinates clamped into the picture
  function automatic int full_sample(int x, int y);
    return int'(full_pic[clamp(y, 0, full_height-1)*full_width+clamp(x, 0, full_width-1)]);
  endfunction

  // The lowres sample by its definition
  function automatic int low_expected(int x, int y);
    return (full_sample(2 * x, 2 * y) + full_sample(2 * x + 1, 2 * y) +
            full_sample(2 * x, 2 * y + 1) + full_sample(2 * x + 1, 2 * y + 1) + 2) >> 2;
  endfunction

  // Byte at offset x of row y, as memory holds it. Bytes past the row and
  // container bits 15:10 hold patterns that must never reach a sample.
  function automatic byte unsigned full_byte(int y, int x);
    int s;
    if (x >= full_width * sample_bytes()) return pad_byte(PIC_CUR, y, x);
    if (!ten_bit) return byte'(full_pic[y*full_width+x]);
    s = int'(full_pic[y*full_width+x/2]);
    return (x % 2 == 0) ? byte'(s) : byte'(s >> 8) | upper_bits(PIC_CUR, y, x / 2);
  endfunction

  // ---------------------------------------------------------------------------
  // Reads of the current region
  // ---------------------------------------------------------------------------
  // Each lowres row of a CTU reads two full-resolution rows, one burst per
  // 128 bytes of the row inside the picture
  function automatic int cur_bursts(int k);
    int cols = full_width - 128 * (k % ctu_cols);
    if (cols > 128) cols = 128;
    return (cols * sample_bytes() + 127) / 128;
  endfunction

  function automatic int expected_cur_reads();
    int n = 0;
    for (int k = 0; k < ctu_cols * ctu_rows; k++) n += 2 * ctu_nrows(k) * cur_bursts(k);
    return n;
  endfunction

  function automatic bit in_full(longint unsigned addr, output int y, output int x);
    if (addr >= full_base && addr < full_base + longint'(full_height) * full_pitch) begin
      y = int'((addr - full_base) / full_pitch);
      x = int'((addr - full_base) % full_pitch);
      return 1;
    end
    y = 0;
    x = 0;
    return 0;
  endfunction

endpackage
