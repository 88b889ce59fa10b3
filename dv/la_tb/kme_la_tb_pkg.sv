// =============================================================================
// kme_la_tb_pkg.sv : jobs, memory and checks of the lookahead testbench
// =============================================================================
`include "kme_la_defs.vh"

package kme_la_tb_pkg;
  import kme_tb_pkg::*;

  `include "kme_la_model_dpi.svh"

  import "DPI-C" function longint kme_la_tb_header(input string name);

  // ---------------------------------------------------------------------------
  // Register header
  // ---------------------------------------------------------------------------
  // Every offset, field and code comes from sw/kme_la_regs.h by name
  function automatic int header(string name);
    longint value = kme_la_tb_header(name);
    if (value < 0) fail($sformatf("register header has no %s", name));
    return int'(value);
  endfunction

  function automatic logic [11:0] reg_addr(string name);
    return 12'(header({"KME_LA_REG_", name}));
  endfunction

  function automatic int field_get(int value, string name);
    int mask = header({name, "_MASK"});
    int shift = 0;
    while (shift < 31 && !mask[shift]) shift++;
    return (value & mask) >> shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int LA_BLOCK = 8;
  localparam int LA_CTU = 64;
  localparam int LA_BEAT = 32;

  // Write kinds, numbered as the error sources
  localparam int KIND_LOWRES = 3;
  localparam int KIND_MAP = 4;
  localparam int KIND_SUMMARY = 5;

  function automatic string source_name(int source);
    case (source)
      0: return "reference 0";
      1: return "reference 1";
      2: return "current picture";
      3: return "lowres output";
      4: return "cost map";
      5: return "summary";
      default: return "none";
    endcase
  endfunction

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic bit [31:0] mix(bit [31:0] x, bit [31:0] y, bit [31:0] seed);
    bit [31:0] h = x * 32'd374761393 + y * 32'd668265263 + seed * 32'd2246822519;
    h = (h ^ (h >> 13)) * 32'd1274126177;
    return h ^ (h >> 16);
  endfunction

  // ---------------------------------------------------------------------------
  // Picture
  // ---------------------------------------------------------------------------
  class kme_la_picture;
    int    width;
    int    height;
    int    sample[];
    string origin;

    function new(int width_in, int height_in, string origin_in);
      width  = width_in;
      height = height_in;
      origin = origin_in;
      sample = new[width * height];
    endfunction

    function int at(int x, int y);
      return sample[clamp(y, 0, height-1)*width+clamp(x, 0, width-1)];
    endfunction
  endclass

  // A frame of a raw clip, cropped or extended by replication to the size
  function automatic kme_la_picture clip_picture(string path, int file_width, int file_height,
                                                 int frame, int width, int height, bit ten_bit,
                                                 int shift_x = 0, int shift_y = 0);
    kme_la_picture picture = new(width, height, $sformatf("%s frame %0d", path, frame));
    if (kme_model_load(KME_PIC_CUR, path, frame, file_width, file_height, ten_bit) != 0)
      fail($sformatf("cannot load %s frame %0d at %0dx%0d", path, frame, file_width, file_height));
    for (int y = 0; y < height; y++)
    for (int x = 0; x < width; x++)
    picture.sample[y*width+x] = kme_model_sample(KME_PIC_CUR, clamp(x + shift_x, 0, file_width - 1),
                                                 clamp(y + shift_y, 0, file_height - 1));
    return picture;
  endfunction

  function automatic kme_la_picture flat_picture(int width, int height, int value);
    kme_la_picture picture = new(width, height, $sformatf("flat %0d", value));
    foreach (picture.sample[i]) picture.sample[i] = value;
    return picture;
  endfunction

  // Noise of the given range, or smooth noise that a search can follow when
  // a shift is given
  function automatic kme_la_picture noise_picture(int width, int height, int seed, int max_value,
                                                  int shift_x = 0, int shift_y = 0, bit smooth = 0);
    kme_la_picture picture = new(width, height, $sformatf("noise seed %0d", seed));
    for (int y = 0; y < height; y++)
    for (int x = 0; x < width; x++) begin
      int sx = x + shift_x;
      int sy = y + shift_y;
      int value;
      if (smooth)
        value = int'(mix(
            sx / 6, sy / 5, seed
        ) % (max_value + 1)) / 2 + int'(mix(
            sx / 3, sy / 3, seed + 1
        ) % (max_value + 1)) / 4 + int'(mix(
            sx, sy, seed + 2
        ) % (max_value / 4 + 1));
      else value = int'(mix(sx, sy, seed) % (max_value + 1));
      picture.sample[y*width+x] = clamp(value, 0, max_value);
    end
    return picture;
  endfunction

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  class kme_la_job;
    string                   name;
    int                      tag;
    int                      width;
    int                      height;
    bit                      ten_bit;
    int                      refs;
    bit                      spatial                            = 1;
    int                      rx                                 = 64;
    int                      ry                                 = 32;
    int                      cap                                = 16;
    int                      early                              = 0;
    int                      read_limit                         = 32;
    int                      write_limit                        = 32;
    int                      cost                      [64];

    longint unsigned         cur_base;
    longint unsigned         ref_base                  [ 2];
    longint unsigned         out_base;
    longint unsigned         map_base;
    longint unsigned         sum_addr;
    int                      pic_pitch;
    int                      ref_pitch;
    int                      out_pitch;
    int                      map_pitch;

    kme_la_picture           cur;
    kme_la_job               ref_job                   [ 2];
    int                      ref_low                   [ 2] [];
    bit                      high_bits                          = 0;

    // Expectation from the model
    int                      low                       [];
    bit              [127:0] entries                   [];
    bit              [255:0] summary;

    // Contents of the write sets before the job, and the bytes written
    bit              [255:0] earlier[longint unsigned];
    bit              [ 31:0] written[longint unsigned];
    longint                  written_bytes;
    longint unsigned         failed_write                       = 0;
    int                      failed_beats                       = 0;

    // End and figures
    bit                      end_at_summary                     = 1;
    int                      declared                           = -1;
    int                      status                             = -1;
    bit                      summary_sent                       = 0;
    bit                      started                            = 0;
    longint                  submit_cycle;
    longint                  start_cycle                        = -1;
    longint                  end_cycle;
    longint unsigned         read_bytes;
    longint unsigned         write_beats;
    longint                  row_end                   [];

    function new(string name_in);
      name = name_in;
      for (int i = 0; i < 64; i++) cost[i] = 0;
    endfunction

    function int bytes();
      return ten_bit ? 2 : 1;
    endfunction

    function int low_width();
      return LA_BLOCK * ceil_div(width, 16);
    endfunction

    function int low_height();
      return ceil_div(height, 2);
    endfunction

    function int columns();
      return low_width() / LA_BLOCK;
    endfunction

    function int rows();
      return ceil_div(low_height(), LA_BLOCK);
    endfunction

    function int ctu_columns();
      return ceil_div(low_width(), LA_CTU);
    endfunction

    function int ctu_rows();
      return ceil_div(low_height(), LA_CTU);
    endfunction

    function int mode_value();
      return ten_bit << header("KME_LA_MODE_TEN_BIT_SHIFT") |
          spatial << header("KME_LA_MODE_SPATIAL_SHIFT") | refs << header("KME_LA_MODE_REFS_SHIFT");
    endfunction

    function int max_sample();
      return ten_bit ? 1023 : 255;
    endfunction

    // Reads of the ideal: the current picture once, and each reference row
    // of each lowres CTU row's band, 64r - RY to 64r + 63 + RY clamped to
    // the picture, in whole 32-byte beats
    function longint unsigned ideal_read_bytes();
      longint unsigned band_rows = 0;
      longint unsigned cur_row = LA_BEAT * ceil_div(width * bytes(), LA_BEAT);
      longint unsigned ref_row = LA_BEAT * ceil_div(low_width() * bytes(), LA_BEAT);
      for (int r = 0; r < ctu_rows(); r++) begin
        int top = clamp(LA_CTU * r - ry, 0, low_height() - 1);
        int bottom = clamp(LA_CTU * r + LA_CTU - 1 + ry, 0, low_height() - 1);
        band_rows += bottom - top + 1;
      end
      return longint'(height) * cur_row + longint'(refs) * band_rows * ref_row;
    endfunction

    function longint unsigned set_bytes();
      return longint'(low_height()) * low_width() * bytes() + longint'(rows()) * 16 * columns() +
             LA_BEAT;
    endfunction

    function string describe();
      return $sformatf(
          "%s tag %04h %0dx%0d %0d bits refs %0d rx %0d ry %0d cap %0d early %0d spatial %0d limits %0d/%0d",
          name,
          tag,
          width,
          height,
          ten_bit ? 10 : 8,
          refs,
          rx,
          ry,
          cap,
          early,
          spatial,
          read_limit,
          write_limit
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Memory contents, settings and statistics
  // ---------------------------------------------------------------------------
  class kme_la_memory;
    bit              [255:0] words[longint unsigned];
    kme_la_job               jobs                    [$];

    int                      lat_min                      = 20;
    int                      lat_max                      = 300;
    int                      arready_pct                  = 80;
    int                      rvalid_pct                   = 85;
    int                      awready_pct                  = 70;
    int                      wready_pct                   = 70;
    int                      bvalid_pct                   = 80;
    int                      wlat_min                     = 1;
    int                      wlat_max                     = 80;
    int                      accept_bound                 = 2000;

    // Read error: the nth burst of a source from the arm, at one beat
    int                      rd_err_source                = -1;
    int                      rd_err_burst                 = 0;
    int                      rd_err_beat                  = 0;
    bit                      rd_err_when_aw_waits         = 0;
    int                      rd_err_count                 = 0;
    bit                      rd_err_sent                  = 0;
    longint unsigned         rd_err_addr                  = 0;
    int                      rd_err_src                   = -1;

    // Write error: the nth burst of a kind from the arm
    int                      wr_err_kind                  = -1;
    int                      wr_err_burst                 = 0;
    int                      wr_err_count                 = 0;
    bit                      wr_err_sent                  = 0;
    longint unsigned         wr_err_addr                  = 0;
    bit              [  1:0] wr_err_resp                  = 2'b10;

    // Held errors: the failing R beat, and with pair set the failing B as
    // well, wait until the test releases them in one cycle. With pair set
    // the failing read is the first read accepted after the failing write's
    // last W beat.
    bit                      hold_errors                  = 0;
    bit                      pair                         = 0;
    bit                      held_ready                   = 0;
    bit                      release_held                 = 0;

    // Model cycles of the failing R and B handshakes
    longint                  rd_err_taken                 = -1;
    longint                  wr_err_taken                 = -1;

    // AWREADY only in cycles with WVALID high
    bit                      aw_after_w                   = 0;

    // The summary response can be held for an abort
    bit                      hold_summary                 = 0;
    longint                  summary_aw_cycle             = -1;

    longint unsigned         read_bytes                   = 0;
    longint unsigned         read_bursts                  = 0;
    longint unsigned         write_bursts                 = 0;
    longint unsigned         write_beats                  = 0;
    int                      in_flight                    = 0;
    int                      max_in_flight                = 0;
    int                      writes_open                  = 0;
    int                      max_writes_open              = 0;

    function new();
      void'($value$plusargs("lat_min=%d", lat_min));
      void'($value$plusargs("lat_max=%d", lat_max));
      void'($value$plusargs("arready_pct=%d", arready_pct));
      void'($value$plusargs("rvalid_pct=%d", rvalid_pct));
      void'($value$plusargs("awready_pct=%d", awready_pct));
      void'($value$plusargs("wready_pct=%d", wready_pct));
      void'($value$plusargs("bvalid_pct=%d", bvalid_pct));
      void'($value$plusargs("wlat_max=%d", wlat_max));
      aw_after_w = $test$plusargs("aw_after_w");
    endfunction

    function bit [255:0] beat(longint unsigned address);
      longint unsigned key = address >> 5;
      return words.exists(key) ? words[key] : {8{32'hDEAD_BEEF}};
    endfunction

    function bit [7:0] read_byte(longint unsigned address);
      bit [255:0] word = beat(address);
      return word[8*(address%32)+:8];
    endfunction

    function void write_byte(longint unsigned address, bit [7:0] value);
      bit [255:0] word = beat(address);
      word[8*(address%32)+:8] = value;
      words[address>>5] = word;
    endfunction

    function int sample (longint unsigned base, int pitch, int x, int y, bit ten_bit);
      longint unsigned address = base + longint'(y) * pitch + x * (ten_bit ? 2 : 1);
      if (!ten_bit) return read_byte(address);
      return {read_byte(address + 1), read_byte(address)};
    endfunction

    // Rows of a picture with noise past the last sample of each row, and in
    // the unused container bits when asked
    function void fill_picture(longint unsigned base, int pitch, int width, int height, bit ten_bit,
                               bit high_bits, ref int samples[]);
      int sample_bytes = ten_bit ? 2 : 1;
      for (int y = 0; y < height; y++)
      for (int c = 0; c < ceil_div(width * sample_bytes, LA_BEAT); c++) begin
        bit [255:0] word;
        for (int k = 0; k < LA_BEAT / sample_bytes; k++) begin
          int x = c * LA_BEAT / sample_bytes + k;
          if (!ten_bit) word[8*k+:8] = x < width ? 8'(samples[y*width+x]) : 8'($urandom);
          else if (x >= width) word[16*k+:16] = 16'($urandom);
          else word[16*k+:16] = {high_bits ? 6'($urandom) : 6'd0, 10'(samples[y*width+x])};
        end
        words[((base+longint'(y)*pitch)>>5)+longint'(c)] = word;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Regions of the jobs not yet ended
    // -------------------------------------------------------------------------
    function bit in_rows(longint unsigned address, longint unsigned base, int pitch, int rows,
                         int row_bytes);
      longint unsigned offset;
      if (address < base || pitch <= 0) return 0;
      offset = address - base;
      return offset < longint'(rows) * pitch && offset % pitch < row_bytes;
    endfunction

    function int read_source(longint unsigned address, output kme_la_job owner);
      foreach (jobs[i]) begin
        kme_la_job job = jobs[i];
        int ref_row = LA_BEAT * ceil_div(job.low_width() * job.bytes(), LA_BEAT);
        owner = job;
        if (in_rows(
                address,
                job.cur_base,
                job.pic_pitch,
                job.height,
                LA_BEAT * ceil_div(
                    job.width * job.bytes(), LA_BEAT)
            ))
          return 2;
        for (int r = 0; r < job.refs; r++)
        if (in_rows(address, job.ref_base[r], job.ref_pitch, job.low_height(), ref_row)) return r;
      end
      owner = null;
      return -1;
    endfunction

    function int write_kind(longint unsigned address, output kme_la_job owner);
      foreach (jobs[i]) begin
        kme_la_job job = jobs[i];
        owner = job;
        if (in_rows(
                address,
                job.out_base,
                job.out_pitch,
                job.low_height(),
                LA_BEAT * ceil_div(
                    job.low_width() * job.bytes(), LA_BEAT)
            ))
          return KIND_LOWRES;
        if (in_rows(
                address,
                job.map_base,
                job.map_pitch,
                job.rows(),
                LA_BEAT * ceil_div(
                    16 * job.columns(), LA_BEAT)
            ))
          return KIND_MAP;
        if (address >> 5 == job.sum_addr >> 5) return KIND_SUMMARY;
      end
      owner = null;
      return -1;
    endfunction

    // Bytes of a set inside a beat
    function bit [31:0] set_strobes(kme_la_job job, int kind, longint unsigned address);
      bit [31:0] strobes = 0;
      longint unsigned offset;
      int row_bytes;
      case (kind)
        KIND_LOWRES: begin
          offset    = (address - job.out_base) % job.out_pitch;
          row_bytes = job.low_width() * job.bytes();
        end
        KIND_MAP: begin
          offset    = (address - job.map_base) % job.map_pitch;
          row_bytes = 16 * job.columns();
        end
        default: return '1;
      endcase
      for (int k = 0; k < LA_BEAT; k++) strobes[k] = offset + k < row_bytes;
      return strobes;
    endfunction

    // Start address and beats of the burst that covers an address, by the
    // burst rules of the interface
    function void burst_shape(kme_la_job job, int kind, longint unsigned address,
                              output longint unsigned start, output int beats);
      longint unsigned offset;
      int column;
      case (kind)
        KIND_LOWRES: begin
          offset = (address - job.out_base) % job.out_pitch;
          column = int'(offset / job.bytes()) / LA_CTU * LA_CTU;
          start = address - offset + column * job.bytes();
          beats = ceil_div(
              (job.low_width() - column < LA_CTU ? job.low_width() - column : LA_CTU) * job.bytes(),
              LA_BEAT
          );
        end
        KIND_MAP: begin
          offset = (address - job.map_base) % job.map_pitch;
          column = int'(offset / 16) / 8 * 8;
          start = address - offset + 16 * column;
          beats = ceil_div(16 * (job.columns() - column < 8 ? job.columns() - column : 8), LA_BEAT);
        end
        default: begin
          start = job.sum_addr;
          beats = 1;
        end
      endcase
    endfunction

    // Random earlier contents of a job's write sets, kept for the checks
    // after an error or an abort
    function void snapshot(kme_la_job job);
      job.earlier.delete();
      job.written.delete();
      job.written_bytes = 0;
      for (int y = 0; y < job.low_height(); y++)
      for (int c = 0; c < ceil_div(job.low_width() * job.bytes(), LA_BEAT); c++) begin
        longint unsigned address = job.out_base + longint'(y) * job.out_pitch + LA_BEAT * c;
        words[address>>5] = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        job.earlier[address>>5] = words[address>>5];
      end
      for (int r = 0; r < job.rows(); r++)
      for (int c = 0; c < ceil_div(16 * job.columns(), LA_BEAT); c++) begin
        longint unsigned address = job.map_base + longint'(r) * job.map_pitch + LA_BEAT * c;
        words[address>>5] = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        job.earlier[address>>5] = words[address>>5];
      end
      words[job.sum_addr>>5] = {8{32'h5A5A_A5A5}} ^ {$urandom, $urandom};
      job.earlier[job.sum_addr>>5] = words[job.sum_addr>>5];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Expected values from the model
  // ---------------------------------------------------------------------------
  function automatic void expect_la_job(kme_la_job job);
    int count;

    if (kme_la_model_picture(KME_LA_MODEL_CUR, job.width, job.height) != 0)
      fail($sformatf("%s: model refused the picture size", job.name));
    for (int y = 0; y < job.height; y++)
    for (int x = 0; x < job.width; x++)
    void'(kme_la_model_set_sample(KME_LA_MODEL_CUR, x, y, job.cur.sample[y*job.width+x]));
    for (int r = 0; r < job.refs; r++) begin
      void'(kme_la_model_picture(KME_LA_MODEL_REF0 + r, job.low_width(), job.low_height()));
      for (int y = 0; y < job.low_height(); y++)
      for (int x = 0; x < job.low_width(); x++)
      void'(kme_la_model_set_sample(
          KME_LA_MODEL_REF0 + r, x, y, job.ref_low[r][y*job.low_width()+x]
      ));
    end
    for (int i = 0; i < 64; i++) kme_la_model_set_cost(i, job.cost[i]);
    count = kme_la_model_job(
        job.width,
        job.height,
        job.ten_bit,
        job.refs,
        job.rx,
        job.ry,
        job.cap,
        job.early,
        job.spatial,
        job.tag
    );
    if (count != job.columns() * job.rows())
      fail($sformatf("model gave %0d entries for %s", count, job.describe()));

    job.low = new[job.low_width() * job.low_height()];
    for (int y = 0; y < job.low_height(); y++)
    for (int x = 0; x < job.low_width(); x++)
    job.low[y*job.low_width()+x] = kme_la_model_lowres(x, y);
    job.entries = new[count];
    for (int r = 0; r < job.rows(); r++)
    for (int c = 0; c < job.columns(); c++)
    for (int w = 0; w < 4; w++)
    job.entries[r*job.columns()+c][32*w+:32] = kme_la_model_entry_word(c, r, w);
    for (int w = 0; w < 8; w++) job.summary[32*w+:32] = kme_la_model_summary_word(w);
  endfunction

  // ---------------------------------------------------------------------------
  // Independent checks
  // ---------------------------------------------------------------------------
  // Intra SAD of one mode, from the neighbor and substitution rules
  function automatic void intra_sads(const ref int low[], input int lw, input int lh,
                                     input bit ten_bit, input int bx, input int by,
                                     output int sad[4]);
    int value[18];
    bit available[18];
    int px[18];
    int py[18];
    int dc;
    bit any = 0;
    int first;

    // Substitution order BL, L7..L0, A0..A7, AR
    px[0] = bx - 1;
    py[0] = by + 8;
    available[0] = bx > 0 && by + 8 < lh && (by + 8) % LA_CTU != 0;
    for (int i = 0; i < 8; i++) begin
      px[8-i] = bx - 1;
      py[8-i] = by + i;
      available[8-i] = bx > 0 && by + i < lh;
      px[9+i] = bx + i;
      py[9+i] = by - 1;
      available[9+i] = by > 0;
    end
    px[17] = bx + 8;
    py[17] = by - 1;
    available[17] = by > 0 && bx + 8 < lw && !((bx + 8) % LA_CTU == 0 && by % LA_CTU != 0);

    for (int k = 0; k < 18; k++) begin
      value[k] = available[k] ? low[py[k]*lw+px[k]] : -1;
      any |= available[k];
    end
    if (!any) foreach (value[k]) value[k] = ten_bit ? 512 : 128;
    else begin
      first = 0;
      while (!available[first]) first++;
      if (!available[0]) value[0] = value[first];
      for (int k = 1; k < 18; k++) if (!available[k]) value[k] = value[k-1];
    end

    dc = 8;
    for (int i = 0; i < 8; i++) dc += value[8-i] + value[9+i];
    dc = dc >> 4;
    foreach (sad[m]) sad[m] = 0;
    for (int i = 0; i < 8; i++) begin
      if (by + i >= lh) break;
      for (int j = 0; j < 8; j++) begin
        int s = low[(by+i)*lw+bx+j];
        int left = value[8-i];
        int above = value[9+j];
        int planar = ((7 - j) * left + (j + 1) * value[17] + (7 - i) * above +
                      (i + 1) * value[0] + 8) >> 4;
        sad[0] += abs_int(s - dc);
        sad[1] += abs_int(s - left);
        sad[2] += abs_int(s - above);
        sad[3] += abs_int(s - planar);
      end
    end
  endfunction

  function automatic int signed_byte(bit [7:0] value);
    return int'($signed(value));
  endfunction

  function automatic int entry_cost(bit [127:0] entry, int r);
    return r == 0 ? int'(entry[`KME_LE_REF0_COST]) : int'(entry[`KME_LE_REF1_COST]);
  endfunction

  function automatic int entry_mvx(bit [127:0] entry, int r);
    return signed_byte(r == 0 ? entry[`KME_LE_REF0_MV_X] : entry[`KME_LE_REF1_MV_X]);
  endfunction

  function automatic int entry_mvy(bit [127:0] entry, int r);
    return signed_byte(r == 0 ? entry[`KME_LE_REF0_MV_Y] : entry[`KME_LE_REF1_MV_Y]);
  endfunction

  function automatic int entry_flags(bit [127:0] entry, int r);
    return r == 0 ? int'({entry[`KME_LE_REF0_EARLY], entry[`KME_LE_REF0_EDGE],
                          entry[`KME_LE_REF0_CAP]}) :
                    int'({entry[`KME_LE_REF1_EARLY], entry[`KME_LE_REF1_EDGE],
                          entry[`KME_LE_REF1_CAP]});
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class kme_la_scoreboard;
    kme_la_memory memory;
    kme_la_job    ended          [$];
    int           checked_entries     = 0;
    int           ends_seen           = 0;

    function new(kme_la_memory memory_in);
      memory = memory_in;
    endfunction

    // Expectation, pictures in memory and the write sets' earlier contents
    function void add(kme_la_job job, longint cycle);
      for (int r = 0; r < job.refs; r++)
      if (job.ref_job[r] != null) job.ref_low[r] = job.ref_job[r].low;
      expect_la_job(job);
      memory.fill_picture(job.cur_base, job.pic_pitch, job.width, job.height, job.ten_bit,
                          job.high_bits, job.cur.sample);
      for (int r = 0; r < job.refs; r++)
      if (job.ref_job[r] == null)
        memory.fill_picture(job.ref_base[r], job.ref_pitch, job.low_width(), job.low_height(),
                            job.ten_bit, job.high_bits, job.ref_low[r]);
      memory.snapshot(job);
      job.submit_cycle = cycle;
      job.row_end = new[job.ctu_rows()];
      foreach (job.row_end[i]) job.row_end[i] = -1;
      memory.jobs.push_back(job);
    endfunction

    function kme_la_job head();
      return memory.jobs.size() != 0 ? memory.jobs[0] : null;
    endfunction

    function int pending();
      return memory.jobs.size();
    endfunction

    // The head job ends, with its memory checked by its status
    function void end_head(int status, longint cycle);
      kme_la_job job = head();
      if (job == null) fail($sformatf("a job ended as %s with none accepted", status_name(status)));
      void'(memory.jobs.pop_front());
      job.status    = status;
      job.end_cycle = cycle;
      ends_seen++;
      note($sformatf(
           "%s ended %s at cycle %0d (%0d cycles)",
           job.name,
           status_name(
               status
           ),
           cycle,
           job.start_cycle < 0 ? 0 : cycle - job.start_cycle
           ));
      if (status == ST_DONE) check_done(job);
      else if (status != ST_FLUSHED) check_partial(job);
      else check_untouched(job);
      ended.push_back(job);
    endfunction

    // A job that moves memory ends the jobs ahead of it, whose ends the test
    // has declared, and nothing of theirs may still be open
    function void settle(kme_la_job job, longint cycle);
      while (head() != null && head() != job) begin
        if (head().declared < 0)
          fail($sformatf("%s moved memory before %s ended", job.name, head().name));
        if (memory.in_flight != 0 || memory.writes_open != 0)
          fail($sformatf(
               "%s moved memory with %0d reads and %0d writes of earlier jobs open",
               job.name,
               memory.in_flight,
               memory.writes_open
               ));
        end_head(head().declared, cycle);
      end
    endfunction

    function void settle_declared(longint cycle);
      while (head() != null && head().declared >= 0) end_head(head().declared, cycle);
    endfunction

    // Reset abandons every accepted job
    function void drop_all();
      memory.jobs.delete();
    endfunction

    // -------------------------------------------------------------------------
    // Memory against the model
    // -------------------------------------------------------------------------
    function bit [7:0] expected_byte(kme_la_job job, int kind, longint unsigned address);
      longint unsigned offset;
      case (kind)
        KIND_LOWRES: begin
          int y, x, value;
          offset = address - job.out_base;
          y      = int'(offset / job.out_pitch);
          x      = int'((offset % job.out_pitch) / job.bytes());
          value  = job.low[y*job.low_width()+x];
          return job.ten_bit ? (offset % 2 == 0 ? value[7:0] : value[15:8]) : value[7:0];
        end
        KIND_MAP: begin
          int r, c, k;
          offset = address - job.map_base;
          r      = int'(offset / job.map_pitch);
          c      = int'((offset % job.map_pitch) / 16);
          k      = int'(offset % 16);
          return job.entries[r*job.columns()+c][8*k+:8];
        end
        default: return job.summary[8*(address-job.sum_addr)+:8];
      endcase
    endfunction

    function void compare_byte(kme_la_job job, int kind, longint unsigned address, string what);
      bit [7:0] expected = expected_byte(job, kind, address);
      bit [7:0] got = memory.read_byte(address);
      if (got !== expected)
        fail($sformatf(
             "%s: %s byte at %h is %02h, the model gives %02h (%s)",
             job.name,
             source_name(
                 kind
             ),
             address,
             got,
             expected,
             what
             ));
    endfunction

    function void check_done(kme_la_job job);
      compare_sets(job);
      for (int k = 0; k < LA_BEAT; k++)
      compare_byte(job, KIND_SUMMARY, job.sum_addr + k, $sformatf("summary byte %0d", k));
      if (job.written_bytes != job.set_bytes())
        fail($sformatf(
             "%s: %0d bytes written, the write sets hold %0d",
             job.name,
             job.written_bytes,
             job.set_bytes()
             ));
      check_independent(job);
    endfunction

    // Every byte of the lowres and map sets
    function void compare_sets(kme_la_job job);
      longint unsigned address;
      for (int y = 0; y < job.low_height(); y++)
      for (int k = 0; k < job.low_width() * job.bytes(); k++) begin
        address = job.out_base + longint'(y) * job.out_pitch + k;
        compare_byte(job, KIND_LOWRES, address, $sformatf("lowres (%0d, %0d)", k / job.bytes(), y));
      end
      for (int r = 0; r < job.rows(); r++)
      for (int k = 0; k < 16 * job.columns(); k++) begin
        address = job.map_base + longint'(r) * job.map_pitch + k;
        compare_byte(job, KIND_MAP, address, $sformatf(
                     "entry column %0d row %0d byte %0d", k / 16, r, k % 16));
      end
    endfunction

    // Error or abort: each byte of the lowres and map sets holds its
    // earlier or its final value, except the bytes of the failing write
    function void check_partial(kme_la_job job);
      longint unsigned address;
      for (int y = 0; y < job.low_height(); y++)
      for (int k = 0; k < job.low_width() * job.bytes(); k++) begin
        address = job.out_base + longint'(y) * job.out_pitch + k;
        check_old_or_new(job, KIND_LOWRES, address);
      end
      for (int r = 0; r < job.rows(); r++)
      for (int k = 0; k < 16 * job.columns(); k++) begin
        address = job.map_base + longint'(r) * job.map_pitch + k;
        check_old_or_new(job, KIND_MAP, address);
      end
      if (!job.summary_sent)
        for (int k = 0; k < LA_BEAT; k++) begin
          bit [255:0] old = job.earlier[job.sum_addr>>5];
          if (memory.read_byte(job.sum_addr + k) !== old[8*k+:8])
            fail($sformatf(
                 "%s ended %s and its summary byte %0d was written",
                 job.name,
                 status_name(
                     job.status
                 ),
                 k
                 ));
        end
    endfunction

    function void check_old_or_new(kme_la_job job, int kind, longint unsigned address);
      bit [255:0] old = job.earlier[address>>5];
      bit [  7:0] got = memory.read_byte(address);
      if (job.failed_beats != 0 && address >= job.failed_write &&
          address < job.failed_write + LA_BEAT * job.failed_beats)
        return;
      if (got !== old[8*(address%32)+:8] && got !== expected_byte(job, kind, address))
        fail($sformatf(
             "%s ended %s: %s byte at %h is %02h, neither the earlier %02h nor the model's %02h",
             job.name,
             status_name(
                 job.status
             ),
             source_name(
                 kind
             ),
             address,
             got,
             old[8*(address%32)+:8],
             expected_byte(
                 job, kind, address
             )
             ));
    endfunction

    function void check_untouched(kme_la_job job);
      if (job.written_bytes != 0)
        fail($sformatf(
             "%s was flushed and %0d of its bytes were written", job.name, job.written_bytes));
    endfunction

    // -------------------------------------------------------------------------
    // Checks computed here from the pictures
    // -------------------------------------------------------------------------
    function void check_independent(kme_la_job job);
      int lw = job.low_width();
      int lh = job.low_height();
      int low[];
      bit [127:0] entry[];
      longint unsigned intra_sum = 0;
      longint unsigned best_sum = 0;
      longint unsigned ref_sum[2] = '{0, 0};
      int intra_blocks = 0;
      bit [255:0] summary;

      // Lowres samples as written, against the reduction of the input
      low = new[lw * lh];
      for (int y = 0; y < lh; y++)
      for (int x = 0; x < lw; x++) begin
        int got = memory.sample(job.out_base, job.out_pitch, x, y, job.ten_bit);
        int sum = job.cur.at(
            2 * x, 2 * y
        ) + job.cur.at(
            2 * x + 1, 2 * y
        ) + job.cur.at(
            2 * x, 2 * y + 1
        ) + job.cur.at(
            2 * x + 1, 2 * y + 1
        );
        if (got != (sum + 2) >> 2)
          fail($sformatf(
               "%s: lowres sample (%0d, %0d) is %0d, the reduction of the input gives %0d",
               job.name,
               x,
               y,
               got,
               (sum + 2) >> 2
               ));
        low[y*lw+x] = got;
      end

      // Entries as written
      entry = new[job.columns() * job.rows()];
      for (int r = 0; r < job.rows(); r++)
      for (int c = 0; c < job.columns(); c++)
      for (int k = 0; k < 16; k++)
      entry[r*job.columns()+c][8*k+:8] =
          memory.read_byte(job.map_base + longint'(r) * job.map_pitch + 16 * c + k);

      for (int r = 0; r < job.rows(); r++)
      for (int c = 0; c < job.columns(); c++) begin
        bit [127:0] e = entry[r*job.columns()+c];
        int bx = 8 * c;
        int by = 8 * r;
        int sad[4];
        int intra = int'(e[`KME_LE_INTRA_COST]);
        int mode = int'(e[`KME_LE_INTRA_MODE]);
        int best_code = 2;
        int best_cost;
        string where = $sformatf("%s: block (%0d, %0d)", job.name, bx, by);

        if (e[87:86] != 0 || e[119:118] != 0 || e[23] != 0 || e[55] != 0)
          fail($sformatf("%s: unlisted entry bits set in %h", where, e));

        // Intra cost as the least of four predictions made here
        begin
          int least = 0;
          intra_sads(low, lw, lh, job.ten_bit, bx, by, sad);
          for (int m = 1; m < 4; m++) if (sad[m] < sad[least]) least = m;
          if (intra != sad[least] || mode != least)
            fail($sformatf(
                 "%s: intra cost %0d mode %0d, direct SADs %0d %0d %0d %0d",
                 where,
                 intra,
                 mode,
                 sad[0],
                 sad[1],
                 sad[2],
                 sad[3]
                 ));
        end

        // Each reference's cost as the SAD at its vector plus the vector cost
        best_cost = intra;
        for (int ref_index = 0; ref_index < 2; ref_index++) begin
          int cost = entry_cost(e, ref_index);
          int mvx = entry_mvx(e, ref_index);
          int mvy = entry_mvy(e, ref_index);
          if (ref_index >= job.refs) begin
            if (cost != 'hFFFFF || mvx != 0 || mvy != 0 || entry_flags(e, ref_index) != 0)
              fail($sformatf("%s: reference %0d is absent, entry %h", where, ref_index, e));
            continue;
          end
          if (mvx < -job.rx || mvx > job.rx || mvy < -job.ry || mvy > job.ry)
            fail($sformatf(
                 "%s: vector (%0d, %0d) of reference %0d outside RX %0d RY %0d",
                 where,
                 mvx,
                 mvy,
                 ref_index,
                 job.rx,
                 job.ry
                 ));
          begin
            int pmvx, pmvy, sad_ref;
            predicted(job, entry, ref_index, c, r, pmvx, pmvy);
            sad_ref = 0;
            for (int i = 0; i < 8 && by + i < lh; i++)
            for (int j = 0; j < 8; j++)
            sad_ref += abs_int(
                low[(by+i)*lw+bx+j] - job.ref_low[ref_index][clamp(
                    by+i+mvy, 0, lh-1
                )*lw+clamp(
                    bx+j+mvx, 0, lw-1)]
            );
            if (cost != sad_ref + job.cost[clamp(
                    abs_int(mvx-pmvx), 0, 63
                )] + job.cost[clamp(
                    abs_int(mvy-pmvy), 0, 63
                )])
              fail($sformatf(
                   "%s: reference %0d cost %0d at (%0d, %0d), direct SAD %0d, pmv (%0d, %0d)",
                   where,
                   ref_index,
                   cost,
                   mvx,
                   mvy,
                   sad_ref,
                   pmvx,
                   pmvy
                   ));
          end
          ref_sum[ref_index] += cost;
        end

        // Best choice by the tie order reference 0, reference 1, intra
        if (job.refs > 0) begin
          best_code = 0;
          best_cost = entry_cost(e, 0);
          if (job.refs == 2 && entry_cost(e, 1) < best_cost) begin
            best_code = 1;
            best_cost = entry_cost(e, 1);
          end
          if (intra < best_cost) begin
            best_code = 2;
            best_cost = intra;
          end
        end
        if (int'(e[`KME_LE_BEST]) != best_code || int'(e[`KME_LE_BEST_COST]) != best_cost)
          fail($sformatf(
               "%s: best %0d cost %0d, the entry's costs give %0d cost %0d",
               where,
               e[`KME_LE_BEST],
               e[`KME_LE_BEST_COST],
               best_code,
               best_cost
               ));
        intra_sum += intra;
        best_sum += best_cost;
        intra_blocks += best_code == 2;
        checked_entries++;
      end

      // Summary as the sums of the entries
      for (int k = 0; k < LA_BEAT; k++) summary[8*k+:8] = memory.read_byte(job.sum_addr + k);
      if (summary[`KME_LS_INTRA_SUM] != intra_sum || summary[`KME_LS_TAG] != job.tag ||
          summary[`KME_LS_STATUS] != 0 || summary[`KME_LS_REFS] != job.refs ||
          summary[`KME_LS_VALID] != 1 || summary[`KME_LS_REF0_SUM] != ref_sum[0] ||
          summary[`KME_LS_BLOCKS] != job.columns() * job.rows() ||
          summary[`KME_LS_REF1_SUM] != ref_sum[1] ||
          summary[`KME_LS_INTRA_BLOCKS] != intra_blocks || summary[`KME_LS_BEST_SUM] != best_sum)
        fail($sformatf(
             {
               "%s: summary %h against sums of the entries: intra %0d ref0 %0d ref1 %0d ",
               "best %0d intra blocks %0d blocks %0d"
             },
             job.name,
             summary,
             intra_sum,
             ref_sum[0],
             ref_sum[1],
             best_sum,
             intra_blocks,
             job.columns() * job.rows()
             ));
    endfunction

    // Predicted vector: the median of the left, above and above-right
    // blocks' vectors of the same reference, unavailable ones as zero
    function automatic void predicted(kme_la_job job, const ref bit [127:0] entry[],
                                      input int ref_index, input int c, input int r,
                                      output int pmvx, output int pmvy);
      int x[3] = '{0, 0, 0};
      int y[3] = '{0, 0, 0};
      int n = job.columns();
      pmvx = 0;
      pmvy = 0;
      if (!job.spatial) return;
      if (c > 0) begin
        x[0] = entry_mvx(entry[r*n+c-1], ref_index);
        y[0] = entry_mvy(entry[r*n+c-1], ref_index);
      end
      if (r > 0) begin
        x[1] = entry_mvx(entry[(r-1)*n+c], ref_index);
        y[1] = entry_mvy(entry[(r-1)*n+c], ref_index);
      end
      if (r > 0 && c + 1 < n && !((8 * (c + 1)) % LA_CTU == 0 && (8 * r) % LA_CTU != 0)) begin
        x[2] = entry_mvx(entry[(r-1)*n+c+1], ref_index);
        y[2] = entry_mvy(entry[(r-1)*n+c+1], ref_index);
      end
      pmvx = median3(x[0], x[1], x[2]);
      pmvy = median3(y[0], y[1], y[2]);
    endfunction
  endclass

endpackage
