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
  localparam int ST_DONE    = 0;
  localparam int ST_ERROR   = 1;
  localparam int ST_ABORTED = 2;
  localparam int ST_FLUSHED = 3;

  localparam int ALLOW_DONE    = 1 << ST_DONE;
  localparam int ALLOW_ERROR   = 1 << ST_ERROR;
  localparam int ALLOW_ABORTED = 1 << ST_ABORTED;
  localparam int ALLOW_FLUSHED = 1 << ST_FLUSHED;

  localparam int IRQ_DONE     = 1 << `KME_IRQ_DONE;
  localparam int IRQ_ERROR    = 1 << `KME_IRQ_ERROR;
  localparam int IRQ_ABORTED  = 1 << `KME_IRQ_ABORTED;
  localparam int IRQ_CFG_ERR  = 1 << `KME_IRQ_CFG_ERR;
  localparam int IRQ_OVERFLOW = 1 << `KME_IRQ_OVERFLOW;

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

  // ---------------------------------------------------------------------------
  // Picture source
  // ---------------------------------------------------------------------------
  class kme_tb_picture;
    string           path;       // raw file, or empty for a synthetic picture
    int              frame;
    int              kind;
    int              seed;
    longint unsigned base;

    function string describe();
      if (path != "")
        return $sformatf("%s frame %0d", path, frame);
      return $sformatf("synth kind %0d seed %0d", kind, seed);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  class kme_tb_job;
    string           name;
    int              tag;
    int              width;
    int              height;
    int              pitch;
    int              rx;
    int              ry;
    int              cap;
    int              limit;
    int              cost[64];
    kme_tb_picture   cur;
    kme_tb_picture   ref0;

    // Raw register overrides for submit-check cases
    int              mode        = 32'h1;
    int              early       = 0;
    longint unsigned ref1_base   = 0;
    longint unsigned frd_base    = 0;
    longint unsigned fwr_base    = 0;
    int              field_pitch = 0;

    // Expectation
    bit [127:0]      records[$];
    int              blocks_x[$];
    int              blocks_y[$];
    int              allowed     = ALLOW_DONE;

    // Progress and results
    int              received;
    int              status      = -1;
    int              count;
    int              cap_flags;
    int              edge_flags;
    int              zero_vectors;
    longint          submit_cycle;
    longint          start_cycle;
    longint          end_cycle;
    longint unsigned bytes_start;
    longint unsigned read_bytes;
    int              max_in_flight;

    function new(string name_in);
      name = name_in;
      cur  = new();
      ref0 = new();
    endfunction

    function int ctus();
      return ceil_div(width, 64) * ceil_div(height, 64);
    endfunction

    // One fetch of every band row per CTU row, plus the current picture once
    function longint unsigned ideal_bytes();
      int rows = 0;
      for (int r = 0; r < ceil_div(height, 64); r++) begin
        int top    = 64 * r - ry;
        int bottom = 64 * r + 63 + ry;
        if (top < 0) top = 0;
        if (bottom > height - 1) bottom = height - 1;
        rows += bottom - top + 1;
      end
      return (longint'(rows) + longint'(height)) * longint'(width);
    endfunction

    function string describe();
      return $sformatf("%s tag %0d %0dx%0d pitch %0d rx %0d ry %0d cap %0d limit %0d",
                       name, tag, width, height, pitch, rx, ry, cap, limit);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Model access
  // ---------------------------------------------------------------------------
  function automatic void load_picture(int slot, kme_tb_picture picture, int width, int height);
    int result;
    if (picture.path != "")
      result = kme_model_load(slot, picture.path, picture.frame, width, height, 0);
    else
      result = kme_model_synth(slot, picture.kind, picture.seed, width, height, 0);
    if (result != 0)
      fail($sformatf("model could not load %s at %0dx%0d", picture.describe(), width, height));
  endfunction

  function automatic void load_job(kme_tb_job job);
    load_picture(KME_PIC_CUR, job.cur, job.width, job.height);
    load_picture(KME_PIC_REF0, job.ref0, job.width, job.height);
    for (int i = 0; i < 64; i++)
      kme_model_set_cost(i, job.cost[i]);
  endfunction

  // Expected records from the model, and the block list from the walk rule
  function automatic void expect_job(kme_tb_job job);
    int count;
    int w0, w1, w2, w3;

    load_job(job);
    count = kme_model_run(int'(`KME_BLK_16), 0, job.rx, job.ry, job.cap, 0, 0, 0, job.tag);
    if (count < 0)
      fail($sformatf("model refused %s", job.describe()));
    job.records.delete();
    for (int i = 0; i < count; i++) begin
      kme_model_record(i, w0, w1, w2, w3);
      job.records.push_back({w3, w2, w1, w0});
    end

    job.blocks_x.delete();
    job.blocks_y.delete();
    for (int cy = 0; cy < ceil_div(job.height, 64); cy++)
      for (int cx = 0; cx < ceil_div(job.width, 64); cx++)
        for (int bi = 0; bi < 4; bi++)
          for (int bj = 0; bj < 4; bj++) begin
            int bx = 64 * cx + 16 * bj;
            int by = 64 * cy + 16 * bi;
            if (bx < job.width && by < job.height) begin
              job.blocks_x.push_back(bx);
              job.blocks_y.push_back(by);
            end
          end
    if (job.blocks_x.size() != count)
      fail($sformatf("model gives %0d records for %s, the walk gives %0d",
                     count, job.describe(), job.blocks_x.size()));
  endfunction

  // ---------------------------------------------------------------------------
  // Memory contents, legal areas, settings and statistics
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned base;
    longint unsigned pitch;
    longint unsigned height;
    longint unsigned row_bytes;
    int              source;
  } kme_tb_area;

  class kme_tb_memory;
    bit [255:0]      words[longint unsigned];
    kme_tb_area      areas[$];

    int              lat_min       = 100;
    int              lat_max       = 300;
    int              arready_pct   = 80;
    int              rvalid_pct    = 85;
    int              rready_bound  = 2000;
    int              slverr_burst  = 0;
    int              slverr_beat   = 0;
    int              slverr_source = -1;
    int              read_limit    = 32;
    bit              error_all     = 0;

    longint unsigned read_bytes    = 0;
    longint unsigned bursts        = 0;
    longint unsigned source_bursts[8];
    int              in_flight     = 0;
    int              max_in_flight = 0;
    int              slverr_count  = 0;
    bit              slverr_sent   = 0;
    longint unsigned slverr_addr   = 0;
    int              slverr_area   = -1;
    longint          slverr_cycle  = 0;
    int              error_beats   = 0;

    function new();
      string text;
      void'($value$plusargs("lat_min=%d", lat_min));
      void'($value$plusargs("lat_max=%d", lat_max));
      void'($value$plusargs("arready_pct=%d", arready_pct));
      void'($value$plusargs("rvalid_pct=%d", rvalid_pct));
      void'($value$plusargs("slverr_burst=%d", slverr_burst));
      void'($value$plusargs("slverr_beat=%d", slverr_beat));
      if ($value$plusargs("slverr_source=%s", text))
        slverr_source = text == "cur" ? int'(`KME_SRC_CUR) : text == "ref" ? int'(`KME_SRC_REF0) : -1;
    endfunction

    // Bytes past column W-1 in the last beat of a row hold noise, so a design
    // that uses them instead of replicating column W-1 fails the compare.
    function void fill(int slot, longint unsigned base, int pitch, int width, int height);
      for (int y = 0; y < height; y++)
        for (int c = 0; c < ceil_div(width, 32); c++) begin
          bit [255:0] word;
          for (int k = 0; k < 32; k++) begin
            int x = 32 * c + k;
            word[8*k+:8] = x < width ? 8'(kme_model_sample(slot, x, y)) : 8'($urandom);
          end
          words[((base + longint'(y) * pitch) >> 5) + longint'(c)] = word;
        end
    endfunction

    function void add_area(longint unsigned base, int pitch, int width, int height, int source);
      kme_tb_area area;
      area.base      = base;
      area.pitch     = longint'(pitch);
      area.height    = longint'(height);
      area.row_bytes = 32 * ceil_div(width, 32);
      area.source    = source;
      areas.push_back(area);
    endfunction

    // Legal area that holds a beat, or -1
    function int area_of(longint unsigned address);
      foreach (areas[i])
        if (address >= areas[i].base && address < areas[i].base + areas[i].height * areas[i].pitch &&
            (address - areas[i].base) % areas[i].pitch < areas[i].row_bytes)
          return i;
      return -1;
    endfunction

    function bit [255:0] beat(longint unsigned address);
      longint unsigned key = address >> 5;
      return words.exists(key) ? words[key] : {8{32'hDEAD_BEEF}};
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class kme_tb_scoreboard;
    kme_tb_memory    memory;
    kme_tb_job       pending[$];
    kme_tb_job       finished[$];
    kme_tb_job       loaded;
    int              irq_expect;
    int              trailers;
    int              records;
    longint          last_trailer_cycle;
    int              last_tag;
    int              last_status = -1;

    function new(kme_tb_memory memory_in);
      memory = memory_in;
    endfunction

    function void add(kme_tb_job job, longint cycle);
      job.submit_cycle = cycle;
      job.received     = 0;
      job.status       = -1;
      if (pending.size() == 0) begin
        job.start_cycle = cycle;
        job.bytes_start = memory.read_bytes;
      end
      pending.push_back(job);
      memory.read_limit = pending[0].limit;
    endfunction

    // Reset abandons every accepted job without a trailer
    function void drop_all();
      pending.delete();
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

      if (pending.size() == 0)
        fail($sformatf("stream beat %h with no accepted job", beat));
      job = pending[0];

      if (beat[`KME_B_TYPE] == `KME_TYPE_RECORD) begin
        if (last)
          fail($sformatf("%s: tlast set on a record", job.name));
        check_record(job, beat);
        job.received++;
        records++;
        return 0;
      end

      if (beat[`KME_B_TYPE] != `KME_TYPE_TRAILER || !last)
        fail($sformatf("%s: beat %h is neither a record nor a trailer with tlast", job.name, beat));
      check_trailer(job, beat);
      job.end_cycle        = cycle;
      job.read_bytes       = memory.read_bytes - job.bytes_start;
      job.max_in_flight    = memory.max_in_flight;
      memory.max_in_flight = memory.in_flight;
      trailers++;
      last_trailer_cycle = cycle;
      last_tag    = job.tag;
      last_status = job.status;
      if (job.status == ST_DONE)  irq_expect |= IRQ_DONE;
      if (job.status == ST_ERROR) irq_expect |= IRQ_ERROR;
      finished.push_back(job);
      void'(pending.pop_front());
      if (pending.size() != 0) begin
        pending[0].start_cycle = pending[0].submit_cycle > cycle ? pending[0].submit_cycle : cycle;
        pending[0].bytes_start = memory.read_bytes;
      end
      memory.read_limit = pending.size() != 0 ? pending[0].limit : 32;
      report(job);
      return 1;
    endfunction

    // The checks that need no search come first, so a mismatch with the
    // model shows whether the design or the model broke an invariant.
    function void check_record(kme_tb_job job, bit [127:0] beat);
      int index = job.received;
      int mvx, mvy, sad, cost, bx, by;

      if (index >= job.records.size())
        fail($sformatf("%s: record %0d past the %0d expected: %h",
                       job.name, index, job.records.size(), beat));

      // Fields and block position
      select(job);
      bx   = int'(beat[`KME_B_BLOCK_X]);
      by   = int'(beat[`KME_B_BLOCK_Y]);
      mvx  = int'($signed(beat[`KME_B_MV_X]));
      mvy  = int'($signed(beat[`KME_B_MV_Y]));
      sad  = int'(beat[`KME_B_SAD]);
      cost = int'(beat[`KME_B_COST]);
      if (beat[`KME_B_REF] != 0 || beat[`KME_B_BLOCK] != `KME_BLK_16 || beat[`KME_B_EARLY] ||
          beat[`KME_B_TAG] != job.tag[15:0] || beat[15:8] != 0 || beat[95:94] != 0 ||
          beat[127:119] != 0)
        fail($sformatf("%s: record %0d has a wrong fixed field: %h", job.name, index, beat));
      if (bx != job.blocks_x[index] || by != job.blocks_y[index])
        fail($sformatf("%s: record %0d is block (%0d,%0d), expected (%0d,%0d)",
                       job.name, index, bx, by, job.blocks_x[index], job.blocks_y[index]));

      // Window, SAD and cost at the reported vector
      if (abs_int(mvx) > job.rx || abs_int(mvy) > job.ry)
        fail($sformatf("%s: record %0d vector (%0d,%0d) outside the window", job.name, index,
                       mvx, mvy));
      if (sad != kme_model_direct_sad(0, bx, by, 16, mvx, mvy))
        fail($sformatf("%s: record %0d SAD %0d, direct SAD %0d", job.name, index, sad,
                       kme_model_direct_sad(0, bx, by, 16, mvx, mvy)));
      if (cost != kme_model_direct_cost(0, bx, by, 16, mvx, mvy, 0, 0))
        fail($sformatf("%s: record %0d cost %0d, direct cost %0d", job.name, index, cost,
                       kme_model_direct_cost(0, bx, by, 16, mvx, mvy, 0, 0)));

      // A converged search has seen every small-diamond neighbor in the
      // window, so this holds whenever CAP is clear, EDGE or not.
      if (!beat[`KME_B_CAP]) begin
        int dx[4] = '{0, -1, 1, 0};
        int dy[4] = '{-1, 0, 0, 1};
        for (int k = 0; k < 4; k++) begin
          int nx = mvx + dx[k];
          int ny = mvy + dy[k];
          if (abs_int(nx) <= job.rx && abs_int(ny) <= job.ry &&
              kme_model_direct_cost(0, bx, by, 16, nx, ny, 0, 0) < cost)
            fail($sformatf("%s: record %0d at (%0d,%0d) cost %0d, neighbor (%0d,%0d) costs less",
                           job.name, index, mvx, mvy, cost, nx, ny));
        end
      end

      // Model sequence
      if (beat !== job.records[index])
        fail($sformatf("%s: record %0d block (%0d,%0d)\n  expected %h\n  seen     %h",
                       job.name, index, job.blocks_x[index], job.blocks_y[index],
                       job.records[index], beat));

      if (beat[`KME_B_CAP])  job.cap_flags++;
      if (beat[`KME_B_EDGE]) job.edge_flags++;
      if (mvx == 0 && mvy == 0) job.zero_vectors++;
    endfunction

    function void check_trailer(kme_tb_job job, bit [127:0] beat);
      int status = int'(beat[`KME_B_STATUS]);
      int count  = int'(beat[`KME_B_COUNT]);

      if (beat[7:2] != 0 || beat[15:10] != 0 || beat[127:64] != 0)
        fail($sformatf("%s: trailer has non-zero unlisted bits: %h", job.name, beat));
      if (beat[`KME_B_TAG] != job.tag[15:0])
        fail($sformatf("%s: trailer tag %0d, expected %0d", job.name, beat[`KME_B_TAG], job.tag));
      if (!job.allowed[status])
        fail($sformatf("%s: trailer status %s, allowed mask %b", job.name, status_name(status),
                       job.allowed[3:0]));
      if (count != job.received)
        fail($sformatf("%s: trailer count %0d, %0d records were sent", job.name, count, job.received));
      if (status == ST_DONE && count != job.records.size())
        fail($sformatf("%s: done with %0d records of %0d", job.name, count, job.records.size()));
      if (status == ST_FLUSHED && count != 0)
        fail($sformatf("%s: flushed with %0d records", job.name, count));
      job.status = status;
      job.count  = count;
    endfunction

    function void report(kme_tb_job job);
      longint cycles = job.end_cycle - job.start_cycle;
      note($sformatf("%s: %s, %0d of %0d records, %0d cap %0d edge %0d zero vectors",
                     job.describe(), status_name(job.status), job.count, job.records.size(),
                     job.cap_flags, job.edge_flags, job.zero_vectors));
      note($sformatf("%s: %0d cycles, %.1f cycles per CTU, %0d bytes read, %.3f of ideal, %0d reads in flight at most",
                     job.name, cycles, real'(cycles) / real'(job.ctus()), job.read_bytes,
                     real'(job.read_bytes) / real'(job.ideal_bytes()), job.max_in_flight));
    endfunction
  endclass

endpackage
