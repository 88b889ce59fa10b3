// =============================================================================
// kme_tb_pkg.sv : jobs, scoreboard and model access of the testbench
// =============================================================================
`include "kme_defs.vh"

package kme_tb_pkg;

  `include "kme_model_dpi.svh"

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  // Every check ends the run at its first failure, so the log ends on the
  // first fault and the simulator exits non-zero in every tool.
  function automatic void fail(string message);
    $display("ERROR: %s", message);
    $display("TEST FAILED");
    $error("%s", message);
    $finish;
  endfunction

  function automatic void note(string message);
    $display("[tb] %s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // Status codes and masks
  // ---------------------------------------------------------------------------
  localparam int ST_DONE = 0;
  localparam int ST_ERROR = 1;
  localparam int ST_ABORTED = 2;
  localparam int ST_FLUSHED = 3;

  localparam int ALLOW_DONE = 1 << ST_DONE;
  localparam int ALLOW_ERROR = 1 << ST_ERROR;
  localparam int ALLOW_ABORTED = 1 << ST_ABORTED;
  localparam int ALLOW_FLUSHED = 1 << ST_FLUSHED;

  localparam int IRQ_DONE = 1 << `KME_IRQ_DONE;
  localparam int IRQ_ERROR = 1 << `KME_IRQ_ERROR;
  localparam int IRQ_ABORTED = 1 << `KME_IRQ_ABORTED;
  localparam int IRQ_CFG_ERR = 1 << `KME_IRQ_CFG_ERR;
  localparam int IRQ_OVERFLOW = 1 << `KME_IRQ_OVERFLOW;

  localparam int UNIT = 16;
  localparam int BEAT_BYTES = 32;
  localparam int ENTRY_BYTES = 8;

  function automatic string status_name(int status);
    case (status)
      ST_DONE:    return "done";
      ST_ERROR:   return "error";
      ST_ABORTED: return "aborted";
      default:    return "flushed";
    endcase
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int abs_int(int a);
    return a < 0 ? -a : a;
  endfunction

  function automatic int median3(int a, int b, int c);
    if ((a <= b && b <= c) || (c <= b && b <= a)) return b;
    if ((b <= a && a <= c) || (c <= a && a <= b)) return a;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Picture source
  // ---------------------------------------------------------------------------
  class kme_tb_picture;
    string           stem;  // raw file without its depth suffix, or empty
    int              frame;
    int              kind;
    int              seed;
    longint unsigned base;

    function string path(bit ten_bit);
      return {stem, ten_bit ? "_10.raw" : "_8.raw"};
    endfunction

    function string describe();
      if (stem != "") return $sformatf("%s frame %0d", stem, frame);
      return $sformatf("synth kind %0d seed %0d", kind, seed);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  class kme_tb_job;
    string                   name;
    int                      tag;
    int                      width;
    int                      height;
    int                      pitch;
    int                      rx;
    int                      ry;
    int                      cap;
    int                      limit;
    int                      cost                           [64];
    kme_tb_picture           cur;
    kme_tb_picture           ref0;
    kme_tb_picture           ref1;

    // Mode bits, and raw register overrides for submit-check cases
    int                      mode                                 = 32'h1;
    bit                      two_ref                              = 0;
    bit                      ten_bit                              = 0;
    bit                      spatial                              = 0;
    bit                      coloc                                = 0;
    bit                      field_wr                             = 0;
    int                      early                                = 0;
    longint unsigned         ref1_base                            = 0;
    longint unsigned         frd_base                             = 0;
    longint unsigned         fwr_base                             = 0;
    int                      field_pitch                          = 0;

    // Memory set-up: random container bits 15:10, a field read in place, a
    // co-located field left in memory by an earlier job
    bit                      high_bits                            = 0;
    bit                      in_place                             = 0;
    bit                      field_ready                          = 0;

    // Co-located input and expected output field, one entry per unit in
    // raster order: reference 0 x, 0 y, 1 x, 1 y from bit 0 up
    bit              [ 63:0] field_in                       [ $];
    bit              [ 63:0] field_out                      [ $];
    bit              [255:0] field_before[longint unsigned];

    // Expectation
    bit              [127:0] records                        [ $];
    int                      predictors                     [ $];
    int                      blocks_x                       [ $];
    int                      blocks_y                       [ $];
    int                      blocks_ref                     [ $];
    int                      record_of[int];
    int                      model_coloc                    [ $];
    int                      allowed                              = ALLOW_DONE;
    bit                      keep_stats                           = 0;
    real                     exhaustive_mean                      = -1.0;

    // Model trace of each record, kept with keep_stats: the predictor that
    // won the predictor round, and the exhaustive best point and cost
    int                      winners                        [ $];
    int                      exhaustive_mv                  [ $];
    int                      exhaustive_costs               [ $];

    // Progress and results
    int                      received;
    int                      status                               = -1;
    int                      count;
    int                      cap_flags;
    int                      edge_flags;
    int                      early_flags;
    int                      zero_vectors;
    longint                  cost_sum;
    int                      seen_mv[int];
    bit                      coloc_checked[int];
    longint                  row_end                        [64];
    longint                  submit_cycle;
    longint                  start_cycle;
    longint                  end_cycle;
    longint unsigned         bytes_start;
    longint unsigned         read_bytes;
    int                      max_in_flight;

    function new(string name_in);
      name = name_in;
      cur  = new();
      ref0 = new();
      ref1 = new();
    endfunction

    function int mode_value();
      return mode | two_ref << `KME_MODE_TWO_REF | ten_bit << `KME_MODE_TEN_BIT |
             spatial << `KME_MODE_SPATIAL | coloc << `KME_MODE_COLOC |
             field_wr << `KME_MODE_FIELD_WR;
    endfunction

    function int refs();
      return two_ref ? 2 : 1;
    endfunction

    function int search_key(int ref_index, int bx, int by);
      return ref_index << 24 | by << 12 | bx;
    endfunction

    function int block_code();
      return mode & 3;
    endfunction

    function int block_size();
      return 8 << block_code();
    endfunction

    function int sample_bytes();
      return ten_bit ? 2 : 1;
    endfunction

    function int row_bytes();
      return BEAT_BYTES * ceil_div(width * sample_bytes(), BEAT_BYTES);
    endfunction

    function int ctus();
      return ceil_div(width, 64) * ceil_div(height, 64);
    endfunction

    function int units_x();
      return ceil_div(width, UNIT);
    endfunction

    function int units_y();
      return ceil_div(height, UNIT);
    endfunction

    function int field_beats();
      return ceil_div(width, 64);
    endfunction

    // The ideal reads every reference row of each CTU row's band, from
    // 64r - RY to 64r + 63 + RY clamped to the picture, once per CTU row
    // and reference, the current picture once, and each co-located field
    // beat once. Rows are counted in whole 32-byte beats.
    function longint unsigned ideal_bytes();
      longint unsigned rows = 0;
      longint unsigned total;
      for (int r = 0; r < ceil_div(height, 64); r++) begin
        int top = 64 * r - ry;
        int bottom = 64 * r + 63 + ry;
        if (top < 0) top = 0;
        if (bottom > height - 1) bottom = height - 1;
        rows += bottom - top + 1;
      end
      total = (rows * refs() + longint'(height)) * longint'(row_bytes());
      if (coloc) total += longint'(units_y()) * field_beats() * BEAT_BYTES;
      return total;
    endfunction

    function string describe();
      return $sformatf(
          "%s tag %0d %0dx%0d block %0d pitch %0d rx %0d ry %0d cap %0d limit %0d mode %02h early %0d",
          name,
          tag,
          width,
          height,
          block_size(),
          pitch,
          rx,
          ry,
          cap,
          limit,
          mode_value(),
          early
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Model access
  // ---------------------------------------------------------------------------
  function automatic void load_picture(int slot, kme_tb_picture picture, int width, int height,
                                       bit ten_bit);
    int result;
    if (picture.stem != "")
      result = kme_model_load(slot, picture.path(ten_bit), picture.frame, width, height, ten_bit);
    else result = kme_model_synth(slot, picture.kind, picture.seed, width, height, ten_bit);
    if (result != 0)
      fail($sformatf(
           "model could not load %s at %0dx%0d, %0d bits",
           picture.describe(),
           width,
           height,
           ten_bit ? 10 : 8
           ));
  endfunction

  function automatic void load_job(kme_tb_job job);
    load_picture(KME_PIC_CUR, job.cur, job.width, job.height, job.ten_bit);
    load_picture(KME_PIC_REF0, job.ref0, job.width, job.height, job.ten_bit);
    if (job.two_ref) load_picture(KME_PIC_REF1, job.ref1, job.width, job.height, job.ten_bit);
    for (int i = 0; i < 64; i++) kme_model_set_cost(i, job.cost[i]);
  endfunction

  function automatic void load_field(kme_tb_job job);
    kme_model_clear_field();
    if (!job.coloc) return;
    if (job.field_in.size() != job.units_x() * job.units_y())
      fail($sformatf(
           "%s: %0d co-located entries for %0d units",
           job.name,
           job.field_in.size(),
           job.units_x() * job.units_y()
           ));
    for (int v = 0; v < job.units_y(); v++)
    for (int u = 0; u < job.units_x(); u++) begin
      bit [63:0] entry = job.field_in[v*job.units_x()+u];
      kme_model_set_field(u, v, 0, int'($signed(entry[15:0])), int'($signed(entry[31:16])));
      kme_model_set_field(u, v, 1, int'($signed(entry[47:32])), int'($signed(entry[63:48])));
    end
  endfunction

  // Expected records and output field from the model, and the block list
  // from the walk rule
  function automatic void expect_job(kme_tb_job job);
    int count;
    int w0, w1, w2, w3;
    int size = job.block_size();

    load_job(job);
    if (job.coloc) load_field(job);
    count = kme_model_run(
        job.block_code(),
        job.two_ref,
        job.rx,
        job.ry,
        job.cap,
        job.early,
        job.spatial,
        job.coloc,
        job.tag
    );
    if (count < 0) fail($sformatf("model refused %s", job.describe()));
    job.records.delete();
    job.predictors.delete();
    for (int i = 0; i < count; i++) begin
      kme_model_record(i, w0, w1, w2, w3);
      job.records.push_back({w3, w2, w1, w0});
      job.predictors.push_back(kme_model_predictors(i));
    end
    if (job.keep_stats) job.exhaustive_mean = kme_model_exhaustive_mean_cost();

    job.model_coloc.delete();
    job.winners.delete();
    job.exhaustive_mv.delete();
    job.exhaustive_costs.delete();
    for (int i = 0; i < count; i++) begin
      int winner, round_cost, pmvx, pmvy, coloc_x, coloc_y, mvx, mvy, cost;
      if (kme_model_trace(i, winner, round_cost, pmvx, pmvy, coloc_x, coloc_y) != 0)
        fail($sformatf("%s: no model trace for record %0d", job.name, i));
      job.model_coloc.push_back(coloc_x << 16 | (coloc_y & 'hFFFF));
      if (job.keep_stats) begin
        if (kme_model_exhaustive_point(i, mvx, mvy, cost) != 0)
          fail($sformatf("%s: no exhaustive point for record %0d", job.name, i));
        job.winners.push_back(winner);
        job.exhaustive_mv.push_back(mvx << 16 | (mvy & 'hFFFF));
        job.exhaustive_costs.push_back(cost);
      end
    end

    job.field_out.delete();
    if (job.field_wr)
      for (int v = 0; v < job.units_y(); v++)
      for (int u = 0; u < job.units_x(); u++) begin
        bit [63:0] entry;
        for (int c = 0; c < 4; c++) entry[16*c+:16] = 16'(kme_model_field_out(u, v, c / 2, c % 2));
        job.field_out.push_back(entry);
      end

    job.blocks_x.delete();
    job.blocks_y.delete();
    job.blocks_ref.delete();
    job.record_of.delete();
    for (int cy = 0; cy < ceil_div(job.height, 64); cy++)
    for (int cx = 0; cx < ceil_div(job.width, 64); cx++)
    for (int bi = 0; bi < 64 / size; bi++)
    for (int bj = 0; bj < 64 / size; bj++)
    for (int r = 0; r < job.refs(); r++) begin
      int bx = 64 * cx + size * bj;
      int by = 64 * cy + size * bi;
      if (bx < job.width && by < job.height) begin
        job.record_of[job.search_key(r, bx, by)] = job.blocks_x.size();
        job.blocks_x.push_back(bx);
        job.blocks_y.push_back(by);
        job.blocks_ref.push_back(r);
      end
    end
    if (job.blocks_x.size() != count)
      fail($sformatf(
           "model gives %0d records for %s, the walk gives %0d",
           count,
           job.describe(),
           job.blocks_x.size()
           ));
  endfunction

  // ---------------------------------------------------------------------------
  // Memory contents, settings and statistics
  // ---------------------------------------------------------------------------
  class kme_tb_memory;
    bit              [255:0] words[longint unsigned];
    kme_tb_job               active;

    int                      lat_min                                = 100;
    int                      lat_max                                = 300;
    int                      arready_pct                            = 80;
    int                      rvalid_pct                             = 85;
    int                      rready_bound                           = 2000;
    int                      awready_pct                            = 80;
    int                      wready_pct                             = 80;
    int                      bvalid_pct                             = 85;
    int                      wlat_min                               = 2;
    int                      wlat_max                               = 60;
    int                      slverr_burst                           = 0;
    int                      slverr_beat                            = 0;
    int                      slverr_source                          = -1;
    int                      wslverr_write                          = 0;
    int                      read_limit                             = 32;
    bit                      error_all                              = 0;
    bit                      r_hold                                 = 0;
    longint                  r_hold_until                           = 0;
    longint                  slverr_release                         = -1;

    longint unsigned         read_bytes                             = 0;
    longint unsigned         bursts                                 = 0;
    longint unsigned         writes                                 = 0;
    longint unsigned         source_bursts                     [8];
    int                      in_flight                              = 0;
    int                      max_in_flight                          = 0;
    int                      slverr_count                           = 0;
    bit                      slverr_sent                            = 0;
    longint unsigned         slverr_addr                            = 0;
    int                      slverr_area                            = -1;
    longint                  slverr_cycle                           = 0;
    int                      error_beats                            = 0;
    int                      wslverr_count                          = 0;
    bit                      wslverr_sent                           = 0;
    longint unsigned         wslverr_addr                           = 0;
    longint                  quiet_cycle                            = -1;
    int                      writes_open                            = 0;
    longint                  wslverr_cycle                          = 0;

    // Held failures, each kept back once due until the test releases it.
    // Other R beats go on meanwhile. A released beat or response is shown
    // next without the random valid gaps, so a release at a falling edge
    // gives the handshake on the second rising edge after it, unless an
    // earlier R beat is still stalled or the design holds its ready low.
    bit                      hold_read                              = 0;
    bit                      hold_write                             = 0;
    bit                      release_read                           = 0;
    bit                      release_write                          = 0;
    bit                      read_waiting                           = 0;
    bit                      write_waiting                          = 0;

    // Field beats touched by the running job, and each read beat as the
    // memory held it when its read was accepted
    bit                      field_reads[longint unsigned];
    bit                      field_writes[longint unsigned];
    bit              [255:0] field_read_data[longint unsigned];

    function new();
      string text;
      void'($value$plusargs("lat_min=%d", lat_min));
      void'($value$plusargs("lat_max=%d", lat_max));
      void'($value$plusargs("arready_pct=%d", arready_pct));
      void'($value$plusargs("rvalid_pct=%d", rvalid_pct));
      void'($value$plusargs("awready_pct=%d", awready_pct));
      void'($value$plusargs("wready_pct=%d", wready_pct));
      void'($value$plusargs("wlat_max=%d", wlat_max));
      void'($value$plusargs("slverr_burst=%d", slverr_burst));
      void'($value$plusargs("slverr_beat=%d", slverr_beat));
      void'($value$plusargs("r_hold=%d", r_hold_until));
      if ($value$plusargs("slverr_source=%s", text))
        slverr_source = text == "cur" ? int'(`KME_SRC_CUR) :
                        text == "ref" ? int'(`KME_SRC_REF0) :
                        text == "ref1" ? int'(`KME_SRC_REF1) :
                        text == "frd" ? int'(`KME_SRC_FIELD_RD) : -1;
    endfunction

    function void arm_read_error(int burst, int source, int beat = 0, bit hold = 0);
      slverr_burst  = burst;
      slverr_source = source;
      slverr_beat   = beat;
      slverr_count  = 0;
      slverr_sent   = 0;
      slverr_cycle  = 0;
      hold_read     = hold;
      release_read  = 0;
      read_waiting  = 0;
    endfunction

    function void arm_write_error(int write, bit hold = 0);
      wslverr_write = write;
      wslverr_count = 0;
      wslverr_sent  = 0;
      wslverr_cycle = 0;
      hold_write    = hold;
      release_write = 0;
      write_waiting = 0;
    endfunction

    // Bytes past column W-1 in the last beat of a row hold noise, so a design
    // that uses them instead of replicating column W-1 fails the compare.
    // With high_bits the unused bits of 10-bit containers hold noise too.
    function void fill(int slot, longint unsigned base, int pitch, int width, int height,
                       bit ten_bit, bit high_bits);
      int per_beat = ten_bit ? 16 : 32;
      for (int y = 0; y < height; y++)
      for (int c = 0; c < ceil_div(width, per_beat); c++) begin
        bit [255:0] word;
        for (int k = 0; k < per_beat; k++) begin
          int x = per_beat * c + k;
          if (!ten_bit) word[8*k+:8] = x < width ? 8'(kme_model_sample(slot, x, y)) : 8'($urandom);
          else if (x >= width) word[16*k+:16] = 16'($urandom);
          else
            word[16*k+:16] = {high_bits ? 6'($urandom) : 6'd0, 10'(kme_model_sample(slot, x, y))};
        end
        words[((base+longint'(y)*pitch)>>5)+longint'(c)] = word;
      end
    endfunction

    // Field rows as the engine sees them: the job's entries where given,
    // noise in the units past the right edge and everywhere else
    function void fill_field(longint unsigned base, kme_tb_job job, bit [63:0] entries[$]);
      for (int v = 0; v < job.units_y(); v++)
      for (int c = 0; c < job.field_beats(); c++) begin
        bit [255:0] word;
        for (int k = 0; k < 4; k++) begin
          int u = 4 * c + k;
          word[64*k+:64] = u < job.units_x() && entries.size() != 0 ?
                             entries[v*job.units_x()+u] : {$urandom, $urandom};
        end
        words[((base+longint'(v)*job.field_pitch)>>5)+longint'(c)] = word;
      end
    endfunction

    function bit [255:0] beat(longint unsigned address);
      longint unsigned key = address >> 5;
      return words.exists(key) ? words[key] : {8{32'hDEAD_BEEF}};
    endfunction

    // -------------------------------------------------------------------------
    // Legal regions of the running job
    // -------------------------------------------------------------------------
    // Everything outside these regions is guard space: the gaps between
    // buffers, the rows past the bottom, and the pitch padding past each
    // row's last beat. Any read or write there fails the test.
    function bit in_rows(longint unsigned address, longint unsigned base, int pitch, int rows,
                         int row_bytes);
      longint unsigned offset;
      if (address < base || pitch <= 0) return 0;
      offset = address - base;
      return offset < longint'(rows) * pitch && offset % pitch < row_bytes;
    endfunction

    function int read_source(longint unsigned address);
      kme_tb_job job = active;
      if (job == null) return -1;
      if (in_rows(address, job.cur.base, job.pitch, job.height, job.row_bytes()))
        return int'(`KME_SRC_CUR);
      if (in_rows(address, job.ref0.base, job.pitch, job.height, job.row_bytes()))
        return int'(`KME_SRC_REF0);
      if (job.two_ref && in_rows(address, job.ref1_base, job.pitch, job.height, job.row_bytes()))
        return int'(`KME_SRC_REF1);
      if (job.coloc && in_rows(
              address, job.frd_base, job.field_pitch, job.units_y(), BEAT_BYTES * job.field_beats()
          ))
        return int'(`KME_SRC_FIELD_RD);
      return -1;
    endfunction

    // Strobes of a field beat: every byte of the units inside the picture
    function bit [31:0] field_strobes(longint unsigned address);
      int column = int'(((address - active.fwr_base) % active.field_pitch) / BEAT_BYTES);
      bit [31:0] strobes = 0;
      for (int k = 0; k < 4; k++) if (4 * column + k < active.units_x()) strobes[8*k+:8] = 8'hFF;
      return strobes;
    endfunction

    function void check_write(longint unsigned address, bit [31:0] strobes);
      longint unsigned key = address >> 5;
      if (active == null) fail($sformatf("AXI write at %h with no job running", address));
      if (!active.field_wr)
        fail($sformatf("%s: AXI write at %h, FIELD_WR is clear", active.name, address));
      if (!in_rows(
              address,
              active.fwr_base,
              active.field_pitch,
              active.units_y(),
              BEAT_BYTES * active.field_beats()
          ))
        fail($sformatf(
             "%s: AXI write at %h outside the output field at %h (pitch %0d, %0d rows)",
             active.name,
             address,
             active.fwr_base,
             active.field_pitch,
             active.units_y()
             ));
      if (strobes != field_strobes(address))
        fail($sformatf(
             "%s: field write at %h with WSTRB %h, expected %h",
             active.name,
             address,
             strobes,
             field_strobes(
                 address
             )
             ));
      if (field_writes.exists(key))
        fail($sformatf("%s: field beat at %h written twice", active.name, address));
      if (active.coloc && active.in_place && !field_reads.exists(key))
        fail($sformatf("%s: field beat at %h written before it was read", active.name, address));
      field_writes[key] = 1;
    endfunction

    function void write_beat(longint unsigned address, bit [255:0] data, bit [31:0] strobes);
      longint unsigned key = address >> 5;
      bit [255:0] word = beat(address);
      for (int k = 0; k < 32; k++) if (strobes[k]) word[8*k+:8] = data[8*k+:8];
      words[key] = word;
    endfunction

    // The running job changes at a trailer, when its transactions are over
    function void activate(kme_tb_job job);
      active = job;
      field_reads.delete();
      field_writes.delete();
      field_read_data.delete();
      if (job == null || !job.field_wr) return;
      job.field_before.delete();
      for (int v = 0; v < job.units_y(); v++)
      for (int c = 0; c < job.field_beats(); c++) begin
        longint unsigned address = job.fwr_base + longint'(v) * job.field_pitch + BEAT_BYTES * c;
        job.field_before[address>>5] = beat(address);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class kme_tb_scoreboard;
    kme_tb_memory memory;
    kme_tb_job    pending            [$];
    kme_tb_job    finished           [$];
    kme_tb_job    loaded;
    int           irq_expect;
    int           trailers;
    int           records;
    longint       last_trailer_cycle;
    int           last_tag;
    int           last_status             = -1;

    function new(kme_tb_memory memory_in);
      memory = memory_in;
    endfunction

    function void add(kme_tb_job job, longint cycle);
      job.submit_cycle = cycle;
      job.received     = 0;
      job.status       = -1;
      job.cost_sum     = 0;
      job.seen_mv.delete();
      job.coloc_checked.delete();
      foreach (job.row_end[i]) job.row_end[i] = -1;
      if (pending.size() == 0) begin
        job.start_cycle = cycle;
        job.bytes_start = memory.read_bytes;
        memory.activate(job);
      end
      pending.push_back(job);
      memory.read_limit = pending[0].limit;
    endfunction

    // Reset abandons every accepted job without a trailer
    function void drop_all();
      pending.delete();
      memory.activate(null);
      memory.read_limit    = 32;
      memory.max_in_flight = 0;
    endfunction

    function bit idle();
      return pending.size() == 0;
    endfunction

    function kme_tb_job running();
      return pending.size() != 0 ? pending[0] : null;
    endfunction

    // The model holds one job's pictures, so switch them when the job changes
    function void select(kme_tb_job job);
      if (loaded != job) begin
        load_job(job);
        loaded = job;
      end
    endfunction

    // Returns 1 on a trailer
    function bit on_beat(bit [127:0] beat, bit last, longint cycle);
      kme_tb_job job;

      if (pending.size() == 0) fail($sformatf("stream beat %h with no accepted job", beat));
      job = pending[0];

      if (beat[`KME_B_TYPE] == `KME_TYPE_RECORD) begin
        if (last) fail($sformatf("%s: tlast set on a record", job.name));
        check_record(job, beat);
        job.row_end[int'(beat[`KME_B_BLOCK_Y])/64] = cycle;
        job.received++;
        records++;
        return 0;
      end

      if (beat[`KME_B_TYPE] != `KME_TYPE_TRAILER || !last)
        fail($sformatf("%s: beat %h is neither a record nor a trailer with tlast", job.name, beat));
      check_trailer(job, beat);
      if (job.status == ST_DONE && job.field_wr) check_field(job);
      if (job.status == ST_DONE && job.coloc && memory.field_reads.size() !=
          job.units_y() * job.field_beats())
        fail($sformatf(
             "%s: %0d co-located beats read, the field has %0d",
             job.name,
             memory.field_reads.size(),
             job.units_y() * job.field_beats()
             ));
      if (job.status == ST_DONE && job.coloc && job.coloc_checked.size() != job.records.size())
        fail($sformatf(
             "%s: co-located answers of %0d searches checked, the job has %0d",
             job.name,
             job.coloc_checked.size(),
             job.records.size()
             ));
      if (job.coloc)
        note($sformatf(
             "%s: co-located answers of %0d searches match the field in memory",
             job.name,
             job.coloc_checked.size()
             ));
      job.end_cycle        = cycle;
      job.read_bytes       = memory.read_bytes - job.bytes_start;
      job.max_in_flight    = memory.max_in_flight;
      memory.max_in_flight = memory.in_flight;
      memory.quiet_cycle   = cycle;
      trailers++;
      last_trailer_cycle = cycle;
      last_tag    = job.tag;
      last_status = job.status;
      if (job.status == ST_DONE) irq_expect |= IRQ_DONE;
      if (job.status == ST_ERROR) irq_expect |= IRQ_ERROR;
      finished.push_back(job);
      void'(pending.pop_front());
      if (pending.size() != 0) begin
        pending[0].start_cycle = pending[0].submit_cycle > cycle ? pending[0].submit_cycle : cycle;
        pending[0].bytes_start = memory.read_bytes;
        memory.activate(pending[0]);
      end else begin
        memory.activate(null);
      end
      memory.read_limit = pending.size() != 0 ? pending[0].limit : 32;
      report(job);
      return 1;
    endfunction

    // A predictor answer of the design for one search of the running job.
    // The co-located vector must equal the entry of unit (bx >> 4, by >> 4)
    // at FRD_BASE + v * FIELD_PITCH + 8u, as memory held it when the design
    // read that beat, and also the model's value for the same search.
    function void check_coloc(int bx, int by, int ref_index, bit [`KME_PRED_N-1:0] avail,
                              bit [`KME_FV_W-1:0] coloc_x, bit [`KME_FV_W-1:0] coloc_y);
      kme_tb_job              job = running();
      longint unsigned        address;
      bit              [63:0] entry;
      bit              [15:0] field_x;
      bit              [15:0] field_y;
      int                     key;
      int                     index;
      string                  where;

      if (job == null)
        fail($sformatf("predictor query for block (%0d,%0d) with no job running", bx, by));
      where = $sformatf("%s: block (%0d,%0d) reference %0d", job.name, bx, by, ref_index);
      key   = job.search_key(ref_index, bx, by);
      if (!job.record_of.exists(key))
        fail($sformatf("%s: predictor query for a search the job does not have", where));
      index = job.record_of[key];
      if (avail[`KME_PRED_COLOC] !== job.coloc)
        fail($sformatf(
             "%s: co-located predictor available %b with COLOC %0d",
             where,
             avail[`KME_PRED_COLOC],
             job.coloc
             ));
      if (!job.coloc) return;

      address = job.frd_base + longint'(by >> 4) * job.field_pitch +
                ENTRY_BYTES * longint'(bx >> 4);
      if (!memory.field_read_data.exists(address >> 5))
        fail($sformatf("%s: co-located answer before the field beat at %h was read", where, address
             ));
      entry   = memory.field_read_data[address>>5][64*((address>>3)&3)+:64];
      field_x = entry[32*ref_index+:16];
      field_y = entry[32*ref_index+16+:16];
      if (coloc_x !== field_x || coloc_y !== field_y)
        fail($sformatf(
             "%s: co-located vector (%0d,%0d), field entry at %h holds (%0d,%0d)",
             where,
             $signed(
                 coloc_x
             ),
             $signed(
                 coloc_y
             ),
             address,
             $signed(
                 field_x
             ),
             $signed(
                 field_y
             )
             ));
      if (int'($signed(
              field_x
          )) != job.model_coloc[index] >>> 16 || int'($signed(
              field_y
          )) != int'($signed(
              16'(job.model_coloc[index])
          )))
        fail($sformatf(
             "%s: field entry at %h holds (%0d,%0d), the model used (%0d,%0d)",
             where,
             address,
             $signed(
                 field_x
             ),
             $signed(
                 field_y
             ),
             job.model_coloc[index] >>> 16,
             int'($signed(
                 16'(job.model_coloc[index])
             ))
             ));
      job.coloc_checked[key] = 1;
    endfunction

    // Predicted vector from the records already received, so that the cost
    // check does not lean on the model's predictor rules
    function void predict(kme_tb_job job, int ref_index, int bx, int by, output int pmvx,
                          output int pmvy);
      int size = job.block_size();
      int places[3][2] = '{'{-1, 0}, '{0, -1}, '{1, -1}};
      int xs[3] = '{0, 0, 0};
      int ys[3] = '{0, 0, 0};

      pmvx = 0;
      pmvy = 0;
      if (!job.spatial) return;
      foreach (places[k]) begin
        int nx = bx + size * places[k][0];
        int ny = by + size * places[k][1];
        int key = mv_key(job, ref_index, nx, ny);
        if (nx >= 0 && ny >= 0 && nx < job.width && job.seen_mv.exists(key)) begin
          xs[k] = job.seen_mv[key] >>> 16;
          ys[k] = int'($signed(16'(job.seen_mv[key])));
        end
      end
      pmvx = median3(xs[0], xs[1], xs[2]);
      pmvy = median3(ys[0], ys[1], ys[2]);
    endfunction

    function int mv_key(kme_tb_job job, int ref_index, int bx, int by);
      return ref_index << 24 | (by / job.block_size()) << 12 | bx / job.block_size();
    endfunction

    // The checks that need no search come first, so a mismatch with the
    // model shows whether the design or the model broke an invariant.
    function void check_record(kme_tb_job job, bit [127:0] beat);
      int index = job.received;
      int mvx = int'($signed(beat[`KME_B_MV_X]));
      int mvy = int'($signed(beat[`KME_B_MV_Y]));

      if (index >= job.records.size())
        fail($sformatf(
             "%s: record %0d past the %0d expected: %h", job.name, index, job.records.size(), beat
             ));
      select(job);
      check_invariants(job, index, beat);

      // Model sequence
      if (beat !== job.records[index])
        fail($sformatf(
             "%s: record %0d block (%0d,%0d) reference %0d\n  expected %h\n  seen     %h",
             job.name,
             index,
             job.blocks_x[index],
             job.blocks_y[index],
             job.blocks_ref[index],
             job.records[index],
             beat
             ));

      job.cost_sum += int'(beat[`KME_B_COST]);
      if (beat[`KME_B_CAP]) job.cap_flags++;
      if (beat[`KME_B_EDGE]) job.edge_flags++;
      if (beat[`KME_B_EARLY]) job.early_flags++;
      if (mvx == 0 && mvy == 0) job.zero_vectors++;
    endfunction

    // The model's own records go through the same checks when a job is
    // prepared, so a fault of the model shows before the design runs.
    function void check_model(kme_tb_job job);
      job.seen_mv.delete();
      foreach (job.records[i]) check_invariants(job, i, job.records[i]);
      job.seen_mv.delete();
    endfunction

    // Record fields, position, flags, window, SAD, cost and convergence
    function void check_invariants(kme_tb_job job, int index, bit [127:0] beat);
      int size = job.block_size();
      int ref_index, mvx, mvy, sad, cost, bx, by, pmvx, pmvy;

      // Fields and block position
      ref_index = int'(beat[`KME_B_REF]);
      bx = int'(beat[`KME_B_BLOCK_X]);
      by = int'(beat[`KME_B_BLOCK_Y]);
      mvx = int'($signed(beat[`KME_B_MV_X]));
      mvy = int'($signed(beat[`KME_B_MV_Y]));
      sad = int'(beat[`KME_B_SAD]);
      cost = int'(beat[`KME_B_COST]);
      if (beat[`KME_B_TYPE] != `KME_TYPE_RECORD || beat[`KME_B_BLOCK] != job.block_code() ||
          beat[`KME_B_TAG] != job.tag[15:0] || beat[15] != 0 || beat[95:94] != 0 ||
          beat[119] != 0)
        fail($sformatf("%s: record %0d has a wrong fixed field: %h", job.name, index, beat));
      if (bx != job.blocks_x[index] || by != job.blocks_y[index] ||
          ref_index != job.blocks_ref[index])
        fail($sformatf(
             "%s: record %0d is block (%0d,%0d) reference %0d, expected (%0d,%0d) reference %0d",
             job.name,
             index,
             bx,
             by,
             ref_index,
             job.blocks_x[index],
             job.blocks_y[index],
             job.blocks_ref[index]
             ));

      // Flags
      if (beat[`KME_B_EARLY] && (!beat[`KME_B_CAP] || job.early == 0 || cost >= job.early))
        fail($sformatf(
             "%s: record %0d early flag with cap %0d, cost %0d, EARLY %0d",
             job.name,
             index,
             beat[`KME_B_CAP],
             cost,
             job.early
             ));

      // Window, SAD and cost at the reported vector
      predict(job, ref_index, bx, by, pmvx, pmvy);
      if (int'($signed(beat[`KME_B_PMV_X])) != pmvx || int'($signed(beat[`KME_B_PMV_Y])) != pmvy)
        fail($sformatf(
             "%s: record %0d pmv (%0d,%0d), expected (%0d,%0d)",
             job.name,
             index,
             $signed(
                 beat[`KME_B_PMV_X]
             ),
             $signed(
                 beat[`KME_B_PMV_Y]
             ),
             pmvx,
             pmvy
             ));
      if (abs_int(mvx) > job.rx || abs_int(mvy) > job.ry)
        fail($sformatf(
             "%s: record %0d vector (%0d,%0d) outside the window", job.name, index, mvx, mvy));
      if (sad != kme_model_direct_sad(ref_index, bx, by, size, mvx, mvy))
        fail($sformatf(
             "%s: record %0d SAD %0d, direct SAD %0d",
             job.name,
             index,
             sad,
             kme_model_direct_sad(
                 ref_index, bx, by, size, mvx, mvy
             )
             ));
      if (cost != kme_model_direct_cost(ref_index, bx, by, size, mvx, mvy, pmvx, pmvy))
        fail($sformatf(
             "%s: record %0d cost %0d, direct cost %0d with pmv (%0d,%0d)",
             job.name,
             index,
             cost,
             kme_model_direct_cost(
                 ref_index, bx, by, size, mvx, mvy, pmvx, pmvy
             ),
             pmvx,
             pmvy
             ));

      // A converged search has seen every small-diamond neighbor in the
      // window, so this holds whenever CAP is clear, EDGE or not.
      if (!beat[`KME_B_CAP]) begin
        int dx[4] = '{0, -1, 1, 0};
        int dy[4] = '{-1, 0, 0, 1};
        for (int k = 0; k < 4; k++) begin
          int nx = mvx + dx[k];
          int ny = mvy + dy[k];
          if (abs_int(
                  nx
              ) <= job.rx && abs_int(
                  ny
              ) <= job.ry && kme_model_direct_cost(
                  ref_index, bx, by, size, nx, ny, pmvx, pmvy
              ) < cost)
            fail($sformatf(
                 "%s: record %0d at (%0d,%0d) cost %0d, neighbor (%0d,%0d) costs less",
                 job.name,
                 index,
                 mvx,
                 mvy,
                 cost,
                 nx,
                 ny
                 ));
        end
      end

      job.seen_mv[mv_key(job, ref_index, bx, by)] = mvx << 16 | (mvy & 'hFFFF);
    endfunction

    function void check_trailer(kme_tb_job job, bit [127:0] beat);
      int status = int'(beat[`KME_B_STATUS]);
      int count = int'(beat[`KME_B_COUNT]);

      if (beat[7:2] != 0 || beat[15:10] != 0 || beat[127:64] != 0)
        fail($sformatf("%s: trailer has non-zero unlisted bits: %h", job.name, beat));
      if (beat[`KME_B_TAG] != job.tag[15:0])
        fail($sformatf("%s: trailer tag %0d, expected %0d", job.name, beat[`KME_B_TAG], job.tag));
      if (!job.allowed[status])
        fail($sformatf(
             "%s: trailer status %s, allowed mask %b",
             job.name,
             status_name(
                 status
             ),
             job.allowed[3:0]
             ));
      if (count != job.received)
        fail($sformatf("%s: trailer count %0d, %0d records were sent", job.name, count, job.received
             ));
      if (status == ST_DONE && count != job.records.size())
        fail($sformatf("%s: done with %0d records of %0d", job.name, count, job.records.size()));
      if (status == ST_FLUSHED && count != 0)
        fail($sformatf("%s: flushed with %0d records", job.name, count));
      if (status == ST_FLUSHED && (memory.field_reads.size() != 0 || memory.field_writes.size() != 0))
        fail($sformatf("%s: flushed after field traffic", job.name));
      job.status = status;
      job.count  = count;
    endfunction

    // Every unit inside the picture holds the model's entry, and the bytes
    // of the units past the right edge are as they were before the job
    function void check_field(kme_tb_job job);
      if (memory.field_writes.size() != job.units_y() * job.field_beats())
        fail($sformatf(
             "%s: %0d field beats written, the field has %0d",
             job.name,
             memory.field_writes.size(),
             job.units_y() * job.field_beats()
             ));
      for (int v = 0; v < job.units_y(); v++)
      for (int c = 0; c < job.field_beats(); c++) begin
        longint unsigned address = job.fwr_base + longint'(v) * job.field_pitch + BEAT_BYTES * c;
        bit [255:0] seen = memory.beat(address);
        bit [255:0] original = job.field_before[address>>5];
        for (int k = 0; k < 4; k++) begin
          int u = 4 * c + k;
          if (u < job.units_x() && seen[64*k+:64] !== job.field_out[v*job.units_x()+u])
            fail($sformatf(
                 "%s: field unit (%0d,%0d) at %h holds %h, expected %h",
                 job.name,
                 u,
                 v,
                 address + ENTRY_BYTES * k,
                 seen[64*k+:64],
                 job.field_out[v*job.units_x()+u]
                 ));
          if (u >= job.units_x() && seen[64*k+:64] !== original[64*k+:64])
            fail($sformatf(
                 "%s: field unit (%0d,%0d) past the right edge changed from %h to %h",
                 job.name,
                 u,
                 v,
                 original[64*k+:64],
                 seen[64*k+:64]
                 ));
        end
      end
      note($sformatf(
           "%s: %0d field beats written and checked at %h",
           job.name,
           memory.field_writes.size(),
           job.fwr_base
           ));
    endfunction

    function void report(kme_tb_job job);
      longint cycles = job.end_cycle - job.start_cycle;
      note($sformatf(
           "%s: %s, %0d of %0d records, %0d cap %0d edge %0d early %0d zero vectors",
           job.describe(),
           status_name(
               job.status
           ),
           job.count,
           job.records.size(),
           job.cap_flags,
           job.edge_flags,
           job.early_flags,
           job.zero_vectors
           ));
      note($sformatf(
           "%s: %0d cycles, %.1f cycles per CTU, %0d bytes read, %.3f of ideal, %0d reads in flight at most",
           job.name,
           cycles,
           real'(cycles) / real'(job.ctus()),
           job.read_bytes,
           real'(job.read_bytes) / real'(job.ideal_bytes()),
           job.max_in_flight
           ));
    endfunction
  endclass

endpackage
