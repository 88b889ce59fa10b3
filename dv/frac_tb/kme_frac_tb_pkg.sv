// =============================================================================
// kme_frac_tb_pkg.sv : refinement jobs, model access and scoreboard
// =============================================================================
`include "kme_frac_defs.vh"

package kme_frac_tb_pkg;
  import kme_tb_pkg::*;

`include "kme_frac_model_dpi.svh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int IRQ_FLUSHED = 1 << `KME_IRQ_FLUSHED;
  localparam int IRQ_ALL     = 'h3F;
  localparam int SRC_INPUT   = 5;

  // Input stream of a job
  localparam int FEED_INTEGER = 0;
  localparam int FEED_RANDOM  = 1;
  localparam int FEED_CUSTOM  = 2;

  // Pictures changed after loading
  localparam int CRAFT_NONE    = 0;
  localparam int CRAFT_WHITE   = 1;
  localparam int CRAFT_PEAK    = 2;
  localparam int CRAFT_STRIPES = 3;

  // Peak block of the crafted picture, and the figures the interface gives for it
  localparam int PEAK_BX        = 64;
  localparam int PEAK_BY        = 64;
  localparam int PEAK_VX        = -64;
  localparam int PEAK_VY        = -32;
  localparam int PEAK_SATD      = 8_380_416;
  localparam int PEAK_UNI_COST  = 8_511_486;
  localparam int PEAK_BI_COST   = 8_642_556;
  localparam int PEAK_TABLE_END = 65_535;

  // Candidate offsets of the half and quarter rounds, in evaluation order
  localparam int HALF_X[8]    = '{-2, 0, 2, -2, 2, -2, 0, 2};
  localparam int HALF_Y[8]    = '{-2, -2, -2, 0, 0, 2, 2, 2};
  localparam int QUARTER_X[8] = '{-1, 0, 1, -1, 1, -1, 0, 1};
  localparam int QUARTER_Y[8] = '{-1, -1, -1, 0, 0, 1, 1, 1};

  // Search facts of a uni record for the cover points: the winning
  // candidate, ties kept by an earlier point and the blocked directions
  localparam int TIE_CENTER_HALF     = 0;
  localparam int TIE_CENTER_QUARTER  = 1;
  localparam int TIE_HALF_HALF       = 2;
  localparam int TIE_HALF_QUARTER    = 3;
  localparam int TIE_QUARTER_QUARTER = 4;

  localparam int BLOCKED_LEFT  = 0;
  localparam int BLOCKED_RIGHT = 1;
  localparam int BLOCKED_UP    = 2;
  localparam int BLOCKED_DOWN  = 3;

  function automatic int round_of(int candidate);
    return candidate == 0 ? 0 : candidate < 9 ? 1 : 2;
  endfunction

  function automatic int sign_of(bit [31:0] value, int bits);
    return int'(value << (32 - bits)) >>> (32 - bits);
  endfunction

  function automatic int hadamard_sign(int i, int j);
    return $countones(i & j) % 2 ? -1 : 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Input record fields
  // ---------------------------------------------------------------------------
  function automatic int in_mvx(bit [127:0] beat);
    return sign_of(beat[`KME_B_MV_X], 8);
  endfunction

  function automatic int in_mvy(bit [127:0] beat);
    return sign_of(beat[`KME_B_MV_Y], 8);
  endfunction

  function automatic int in_pmvx(bit [127:0] beat);
    return sign_of(beat[`KME_B_PMV_X], 8);
  endfunction

  function automatic int in_pmvy(bit [127:0] beat);
    return sign_of(beat[`KME_B_PMV_Y], 7);
  endfunction

  // ---------------------------------------------------------------------------
  // Job
  // ---------------------------------------------------------------------------
  class kme_frac_job;
    string           name;
    int              tag;
    int              in_tag;
    int              width;
    int              height;
    int              pitch;
    int              block        = 1;
    bit              two_ref;
    bit              ten_bit;
    bit              high_bits;
    int              rx           = 64;
    int              ry           = 32;
    int              limit        = 32;
    int              cost[64];
    kme_tb_picture   cur;
    kme_tb_picture   ref0;
    kme_tb_picture   ref1;
    int              craft        = CRAFT_NONE;
    int              feed         = FEED_INTEGER;

    // Buffers as the memory model checks them, and the integer job behind
    // the input records
    kme_tb_job       region;
    int              int_cost[64];
    int              int_cap      = 16;

    // Input beats, {tlast, tdata}, and the walk of the job
    bit [128:0]      beats[$];
    int              walk_x[$];
    int              walk_y[$];

    // Expectation
    int              allowed      = ALLOW_DONE;
    bit              flush_expected;
    bit              read_error;
    bit              keep_quality;
    bit              flat_costs;
    bit              peak;

    // Progress and results
    bit [127:0]      taken[$];
    bit [127:0]      records[$];
    int              status       = -1;
    int              model_code;
    int              model_index;
    int              model_dropped;
    int              fedge_count;
    int              winner[$];
    int              ties[$];
    int              blocked[$];
    longint          submit_cycle;
    longint          start_cycle;
    longint          end_cycle;
    longint          row_end[64];
    longint unsigned bytes_start;
    longint unsigned read_bytes;
    real             refined_sum;
    real             exhaustive_sum;
    int              quality_records;

    function new(string name_in);
      name = name_in;
      cur  = new();
      ref0 = new();
      ref1 = new();
    endfunction

    function int size();
      return 8 << block;
    endfunction

    function int refs();
      return two_ref ? 2 : 1;
    endfunction

    function int per_block();
      return two_ref ? 3 : 1;
    endfunction

    function int sample_bytes();
      return ten_bit ? 2 : 1;
    endfunction

    function int ctus_x();
      return ceil_div(width, 64);
    endfunction

    function int ctus();
      return ceil_div(width, 64) * ceil_div(height, 64);
    endfunction

    function int mode_value();
      return block | two_ref << `KME_MODE_TWO_REF | ten_bit << `KME_MODE_TEN_BIT;
    endfunction

    function int blocks();
      return walk_x.size();
    endfunction

    // CTU raster, then block raster inside the CTU
    function void make_walk();
      walk_x.delete();
      walk_y.delete();
      for (int cy = 0; cy < ceil_div(height, 64); cy++)
        for (int cx = 0; cx < ctus_x(); cx++)
          for (int i = 0; i < 64 / size(); i++)
            for (int j = 0; j < 64 / size(); j++) begin
              int bx = 64 * cx + size() * j;
              int by = 64 * cy + size() * i;
              if (bx < width && by < height) begin
                walk_x.push_back(bx);
                walk_y.push_back(by);
              end
            end
    endfunction

    function string describe();
      return $sformatf("%s tag %04h in %04h %0dx%0d block %0d refs %0d bits %0d rx %0d ry %0d limit %0d",
                       name, tag, in_tag, width, height, size(), refs(), ten_bit ? 10 : 8, rx,
                       ry, limit);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Model pictures
  // ---------------------------------------------------------------------------
  function automatic void load_slot(int slot, kme_tb_picture picture, kme_frac_job job);
    int result;
    if (picture.stem != "")
      result = kme_frac_model_load(slot, picture.path(job.ten_bit), picture.frame, job.width,
                                   job.height, job.ten_bit);
    else
      result = kme_frac_model_synth(slot, picture.kind, picture.seed, job.width, job.height,
                                    job.ten_bit);
    if (result != 0)
      fail($sformatf("%s: model could not load %s at %0dx%0d", job.name, picture.describe(),
                     job.width, job.height));
  endfunction

  function automatic void set_sample(int slot, int x, int y, int value);
    if (kme_frac_model_set_sample(slot, x, y, value) != 0)
      fail($sformatf("model refused sample %0d at (%0d,%0d) of slot %0d", value, x, y, slot));
  endfunction

  // The peak block's current tiles hold 1023 where the 8x8 Hadamard pattern
  // is +1 and 0 elsewhere, and the reference at the vector holds their
  // complement, so every tile difference is 1023 times the pattern.
  function automatic void craft_pictures(kme_frac_job job);
    int top = job.ten_bit ? 1023 : 255;
    case (job.craft)
      CRAFT_WHITE:
        for (int slot = 0; slot <= job.refs(); slot++)
          for (int y = 0; y < job.height; y++)
            for (int x = 0; x < job.width; x++) set_sample(slot, x, y, top);
      CRAFT_PEAK:
        for (int i = 0; i < 64; i++)
          for (int j = 0; j < 64; j++) begin
            int value = hadamard_sign(i % 8, j % 8) > 0 ? top : 0;
            set_sample(KME_FRAC_PIC_CUR, PEAK_BX + j, PEAK_BY + i, value);
            for (int slot = 1; slot <= job.refs(); slot++)
              set_sample(slot, PEAK_BX + PEAK_VX + j, PEAK_BY + PEAK_VY + i, top - value);
          end
      CRAFT_STRIPES:
        for (int slot = 0; slot <= job.refs(); slot++)
          for (int y = 1; y < job.height; y++)
            for (int x = 0; x < job.width; x++)
              set_sample(slot, x, y, kme_frac_model_sample(slot, x, 0));
      default: ;
    endcase
  endfunction

  function automatic void load_pictures(kme_frac_job job);
    load_slot(KME_FRAC_PIC_CUR, job.cur, job);
    load_slot(KME_FRAC_PIC_REF0, job.ref0, job);
    if (job.two_ref) load_slot(KME_FRAC_PIC_REF1, job.ref1, job);
    craft_pictures(job);
    for (int i = 0; i < 64; i++) kme_frac_model_set_cost(i, job.cost[i]);
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class kme_frac_scoreboard;
    kme_tb_memory    memory;
    kme_frac_job     pending[$];
    kme_frac_job     finished[$];
    kme_frac_job     shown;
    int              irq_expect;
    int              trailers;
    int              records;
    int              inputs;
    int              last_tag;
    int              last_status  = -1;

    function new(kme_tb_memory memory_in);
      memory = memory_in;
    endfunction

    function bit idle();
      return pending.size() == 0;
    endfunction

    function kme_frac_job running();
      return pending.size() != 0 ? pending[0] : null;
    endfunction

    // The model holds one job's pictures, so switch them when the job changes
    function void select(kme_frac_job job);
      if (shown != job) begin
        load_pictures(job);
        shown = job;
      end
    endfunction

    function void add(kme_frac_job job, longint cycle);
      job.submit_cycle = cycle;
      job.status       = -1;
      job.taken.delete();
      job.records.delete();
      job.winner.delete();
      job.ties.delete();
      job.blocked.delete();
      foreach (job.row_end[i]) job.row_end[i] = -1;
      pending.push_back(job);
      if (pending.size() == 1) start(job, cycle);
    endfunction

    function void start(kme_frac_job job, longint cycle);
      job.start_cycle = job.submit_cycle > cycle ? job.submit_cycle : cycle;
      job.bytes_start = memory.read_bytes;
      memory.activate(job.region);
      memory.read_limit = job.limit;
      select(job);
      if (kme_frac_model_job(job.block, job.two_ref, job.ten_bit, job.rx, job.ry, job.in_tag,
                             job.tag) != 0)
        fail($sformatf("model refused %s", job.describe()));
    endfunction

    // Reset abandons every accepted job without a trailer
    function void drop_all();
      pending.delete();
      memory.activate(null);
      memory.read_limit    = 32;
      memory.max_in_flight = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Input beats taken by the design
    // -------------------------------------------------------------------------
    function void on_input(bit [127:0] beat, bit last);
      kme_frac_job job = running();
      int          result;

      if (job == null)
        fail($sformatf("input beat %h taken with no job running", beat));
      inputs++;
      result = kme_frac_model_input(beat[31:0], beat[63:32], beat[95:64], beat[127:96], last);
      if (result == KME_FRAC_IN_CLOSED)
        fail($sformatf("%s: input beat %h taken after the job's input closed", job.name, beat));
      if (result == KME_FRAC_IN_KEPT) job.taken.push_back(beat);
    endfunction

    // -------------------------------------------------------------------------
    // Output beats
    // -------------------------------------------------------------------------
    function void on_output(bit [127:0] beat, bit last, longint cycle);
      kme_frac_job job = running();

      if (job == null)
        fail($sformatf("output beat %h with no accepted job", beat));
      if (last != (beat[`KME_B_TYPE] == `KME_TYPE_TRAILER))
        fail($sformatf("%s: beat %h with tlast %0d", job.name, beat, last));
      if (!last) begin
        check_record(job, beat);
        job.records.push_back(beat);
        job.row_end[int'(beat[`KME_B_BLOCK_Y]) / 64] = cycle;
        records++;
        return;
      end

      check_trailer(job, beat);
      job.end_cycle  = cycle;
      job.read_bytes = memory.read_bytes - job.bytes_start;
      memory.quiet_cycle = cycle;
      trailers++;
      last_tag    = job.tag;
      last_status = job.status;
      if (job.status == ST_DONE)    irq_expect |= IRQ_DONE;
      if (job.status == ST_ERROR)   irq_expect |= IRQ_ERROR;
      if (job.status == ST_FLUSHED) irq_expect |= IRQ_FLUSHED;
      finished.push_back(job);
      void'(pending.pop_front());
      if (pending.size() != 0) begin
        start(pending[0], cycle);
      end else begin
        memory.activate(null);
        memory.read_limit = 32;
      end
      report(job);
    endfunction

    // Output record k belongs to block k / P, where P is the number of
    // records per block, and its input records must all have been taken.
    function void check_record(kme_frac_job job, bit [127:0] beat);
      int index = job.records.size();
      int block = index / job.per_block();
      int slot  = index % job.per_block();

      if (job.taken.size() < (block + 1) * job.refs())
        fail($sformatf("%s: record %0d %h for block %0d, whose input records were not all taken",
                       job.name, index, beat, block));
      select(job);
      if (slot < job.refs()) check_uni(job, index, slot, beat, job.taken[block*job.refs()+slot]);
      else check_bi(job, index, beat, job.taken[block*2], job.taken[block*2+1],
                    job.records[index-2], job.records[index-1]);
    endfunction

    function int vector_cost(int qx, int qy, bit [127:0] source);
      return kme_frac_model_vcost(qx, qy, in_pmvx(source), in_pmvy(source));
    endfunction

    // Center, half round and quarter round from the direct functions, so
    // that the search result does not rest on the model's own search
    function void search(kme_frac_job job, int ref_index, bit [127:0] source, output int best_x,
                         output int best_y, output int best_cost, output bit skipped,
                         output int best_k, output int tie_mask);
      int bx = int'(source[`KME_B_BLOCK_X]);
      int by = int'(source[`KME_B_BLOCK_Y]);
      int cx = 4 * in_mvx(source);
      int cy = 4 * in_mvy(source);
      int half_x, half_y;

      skipped   = 0;
      best_cost = -1;
      best_k    = 0;
      tie_mask  = 0;
      for (int k = 0; k < 17; k++) begin
        int qx, qy, cost;
        if (k == 0) begin
          qx = cx;
          qy = cy;
        end else if (k < 9) begin
          qx = cx + HALF_X[k-1];
          qy = cy + HALF_Y[k-1];
        end else begin
          if (k == 9) begin
            half_x = best_x;
            half_y = best_y;
          end
          qx = half_x + QUARTER_X[k-9];
          qy = half_y + QUARTER_Y[k-9];
        end
        if (kme_frac_model_skipped(bx, by, job.size(), job.rx, job.ry, qx, qy)) begin
          if (k == 0)
            fail($sformatf("%s: block (%0d,%0d) center (%0d,%0d) skipped by the window rule",
                           job.name, bx, by, qx, qy));
          skipped = 1;
          continue;
        end
        cost = kme_frac_model_direct_satd(ref_index, bx, by, job.size(), qx, qy) +
               vector_cost(qx, qy, source);
        if (best_cost < 0 || cost < best_cost) begin
          best_cost = cost;
          best_x    = qx;
          best_y    = qy;
          best_k    = k;
          tie_mask  = 0;
        end else if (cost == best_cost) begin
          tie_mask |= 1 << tie_kind(best_k, k);
        end
      end
    endfunction

    // Rounds of the kept point and of the later candidate of equal cost
    function int tie_kind(int kept, int later);
      if (round_of(kept) == 0) return round_of(later) == 1 ? TIE_CENTER_HALF : TIE_CENTER_QUARTER;
      if (round_of(kept) == 1) return round_of(later) == 1 ? TIE_HALF_HALF : TIE_HALF_QUARTER;
      return TIE_QUARTER_QUARTER;
    endfunction

    // A skip direction is blocked when the axis step of that sign fails the
    // window rule, because the rule has one margin per sign and axis
    function int blocked_directions(kme_frac_job job, bit [127:0] source);
      int bx = int'(source[`KME_B_BLOCK_X]);
      int by = int'(source[`KME_B_BLOCK_Y]);
      int cx = 4 * in_mvx(source);
      int cy = 4 * in_mvy(source);
      int steps_x[4] = '{-2, 2, 0, 0};
      int steps_y[4] = '{0, 0, -2, 2};
      int mask = 0;

      for (int d = 0; d < 4; d++)
        if (kme_frac_model_skipped(bx, by, job.size(), job.rx, job.ry, cx + steps_x[d],
                                   cy + steps_y[d]))
          mask |= 1 << d;
      return mask;
    endfunction

    function void check_uni(kme_frac_job job, int index, int ref_index, bit [127:0] beat,
                            bit [127:0] source);
      int    bx    = int'(source[`KME_B_BLOCK_X]);
      int    by    = int'(source[`KME_B_BLOCK_Y]);
      int    vx    = in_mvx(source);
      int    vy    = in_mvy(source);
      int    qx    = sign_of(beat[`KME_FB_MV_X], 10);
      int    qy    = sign_of(beat[`KME_FB_MV_Y], 9);
      int    satd  = int'(beat[`KME_FB_SATD]);
      int    cost  = int'(beat[`KME_FB_COST]);
      int    direct, best_x, best_y, best_cost, best_k, tie_mask, ex, ey, exhaustive;
      bit    skipped;
      string where = $sformatf("%s: record %0d block (%0d,%0d) ref %0d", job.name, index, bx, by,
                               ref_index);

      // Fixed fields
      if (beat[`KME_B_TYPE] != `KME_TYPE_RECORD || beat[`KME_B_REF] != ref_index ||
          beat[`KME_B_BLOCK] != job.block || beat[7:5] != source[7:5] ||
          beat[`KME_B_TAG] != job.tag[15:0] || beat[`KME_B_BLOCK_X] != bx ||
          beat[`KME_B_BLOCK_Y] != by || beat[15:9] != 0 || beat[127:122] != 0)
        fail($sformatf("%s: wrong fixed field in %h, input %h", where, beat, source));

      // SATD and cost at the reported vector
      direct = kme_frac_model_direct_satd(ref_index, bx, by, job.size(), qx, qy);
      if (satd != direct)
        fail($sformatf("%s: SATD %0d at (%0d,%0d), direct SATD %0d", where, satd, qx, qy, direct));
      if (cost != satd + vector_cost(qx, qy, source))
        fail($sformatf("%s: cost %0d, SATD %0d plus vector cost %0d with pmv (%0d,%0d)", where,
                       cost, satd, vector_cost(qx, qy, source), in_pmvx(source),
                       in_pmvy(source)));

      // Range and window rule
      if (abs_int(qx - 4 * vx) > 3 || abs_int(qy - 4 * vy) > 3)
        fail($sformatf("%s: vector (%0d,%0d) more than 3 from 4v = (%0d,%0d)", where, qx, qy,
                       4 * vx, 4 * vy));
      if (kme_frac_model_skipped(bx, by, job.size(), job.rx, job.ry, qx, qy))
        fail($sformatf("%s: vector (%0d,%0d) is skipped by the window rule", where, qx, qy));

      // Candidate order, ties and FEDGE
      search(job, ref_index, source, best_x, best_y, best_cost, skipped, best_k, tie_mask);
      if (qx != best_x || qy != best_y || cost != best_cost)
        fail($sformatf("%s: vector (%0d,%0d) cost %0d, the candidate order gives (%0d,%0d) cost %0d",
                       where, qx, qy, cost, best_x, best_y, best_cost));
      if (beat[`KME_FB_FEDGE] != skipped)
        fail($sformatf("%s: FEDGE %0d, a candidate was %0sskipped", where, beat[`KME_FB_FEDGE],
                       skipped ? "" : "not "));
      if (beat[`KME_FB_FEDGE]) job.fedge_count++;
      job.winner.push_back(best_k);
      job.ties.push_back(tie_mask);
      job.blocked.push_back(blocked_directions(job, source));

      // Corner expectations that need no model
      if (job.flat_costs && (qx != 4 * vx || qy != 4 * vy || satd != 0 || cost != 0))
        fail($sformatf("%s: flat pictures and a zero table give (%0d,%0d) SATD %0d cost %0d, expected 4v = (%0d,%0d) and zeros",
                       where, qx, qy, satd, cost, 4 * vx, 4 * vy));
      if (job.craft == CRAFT_WHITE && satd != 0)
        fail($sformatf("%s: SATD %0d on pictures of one value", where, satd));
      if (job.peak && bx == PEAK_BX && by == PEAK_BY &&
          (qx != 4 * PEAK_VX || qy != 4 * PEAK_VY || satd != PEAK_SATD ||
           cost != PEAK_UNI_COST || !beat[`KME_FB_FEDGE]))
        fail($sformatf("%s: peak block gives (%0d,%0d) SATD %0d cost %0d FEDGE %0d, expected (%0d,%0d) SATD %0d cost %0d FEDGE 1",
                       where, qx, qy, satd, cost, beat[`KME_FB_FEDGE], 4 * PEAK_VX, 4 * PEAK_VY,
                       PEAK_SATD, PEAK_UNI_COST));

      // Quality against the best of the 49 points
      if (job.keep_quality) begin
        exhaustive = kme_frac_model_exhaustive(ref_index, bx, by, job.size(), vx, vy,
                                               in_pmvx(source), in_pmvy(source), ex, ey);
        if (exhaustive < 0 || exhaustive > cost)
          fail($sformatf("%s: cost %0d, exhaustive best %0d at (%0d,%0d)", where, cost,
                         exhaustive, ex, ey));
        job.refined_sum    += real'(cost);
        job.exhaustive_sum += real'(exhaustive);
        job.quality_records++;
      end
    endfunction

    function void check_bi(kme_frac_job job, int index, bit [127:0] beat, bit [127:0] source0,
                           bit [127:0] source1, bit [127:0] uni0, bit [127:0] uni1);
      int    bx   = int'(source0[`KME_B_BLOCK_X]);
      int    by   = int'(source0[`KME_B_BLOCK_Y]);
      int    q0x  = sign_of(uni0[`KME_FB_MV_X], 10);
      int    q0y  = sign_of(uni0[`KME_FB_MV_Y], 9);
      int    q1x  = sign_of(uni1[`KME_FB_MV_X], 10);
      int    q1y  = sign_of(uni1[`KME_FB_MV_Y], 9);
      int    satd = int'(beat[`KME_FB_SATD]);
      int    cost = int'(beat[`KME_FB_COST]);
      int    direct, vcost;
      string where = $sformatf("%s: bi record %0d block (%0d,%0d)", job.name, index, bx, by);

      if (beat[`KME_B_TYPE] != `KME_TYPE_BI || beat[2] != 0 || beat[`KME_B_BLOCK] != job.block ||
          beat[15:5] != 0 || beat[`KME_B_TAG] != job.tag[15:0] || beat[`KME_B_BLOCK_X] != bx ||
          beat[`KME_B_BLOCK_Y] != by || beat[74:56] != 0 || beat[127:122] != 0)
        fail($sformatf("%s: wrong fixed field in %h", where, beat));
      job.winner.push_back(-1);
      job.ties.push_back(0);
      job.blocked.push_back(0);
      direct = kme_frac_model_direct_bi_satd(bx, by, job.size(), q0x, q0y, q1x, q1y);
      if (satd != direct)
        fail($sformatf("%s: SATD %0d at (%0d,%0d) and (%0d,%0d), direct SATD %0d", where, satd,
                       q0x, q0y, q1x, q1y, direct));
      vcost = vector_cost(q0x, q0y, source0) + vector_cost(q1x, q1y, source1);
      if (cost != satd + vcost)
        fail($sformatf("%s: cost %0d, SATD %0d plus vector costs %0d", where, cost, satd, vcost));
      if (job.flat_costs && (satd != 0 || cost != 0))
        fail($sformatf("%s: SATD %0d cost %0d on flat pictures with a zero table", where, satd,
                       cost));
      if (job.peak && bx == PEAK_BX && by == PEAK_BY &&
          (satd != PEAK_SATD || cost != PEAK_BI_COST))
        fail($sformatf("%s: peak block gives SATD %0d cost %0d, expected %0d and %0d", where,
                       satd, cost, PEAK_SATD, PEAK_BI_COST));
    endfunction

    // -------------------------------------------------------------------------
    // Trailer and the model's sequence
    // -------------------------------------------------------------------------
    // The design's status picks the model's ending: done, flushed and input
    // failures are the model's own decision, and an abort or a read error
    // that the testbench caused is forced.
    function void check_trailer(kme_frac_job job, bit [127:0] beat);
      int         status = int'(beat[`KME_B_STATUS]);
      int         count  = int'(beat[`KME_B_COUNT]);
      int         beats, force_status;
      int         w0, w1, w2, w3, last;
      bit [127:0] expected;

      if (beat[7:2] != 0 || beat[15:10] != 0 || beat[127:64] != 0)
        fail($sformatf("%s: trailer has non-zero unlisted bits: %h", job.name, beat));
      if (beat[`KME_B_TAG] != job.tag[15:0])
        fail($sformatf("%s: trailer tag %04h, expected %04h", job.name, beat[`KME_B_TAG],
                       job.tag[15:0]));
      if (!job.allowed[status])
        fail($sformatf("%s: trailer status %s, allowed mask %b", job.name, status_name(status),
                       job.allowed[3:0]));
      if (count != job.records.size())
        fail($sformatf("%s: trailer count %0d, %0d records were sent", job.name, count,
                       job.records.size()));
      job.status = status;

      // A queued job flushed by an abort or error has no input and no records
      if (status == ST_FLUSHED && job.flush_expected) begin
        if (count != 0) fail($sformatf("%s: flushed with %0d records", job.name, count));
        job.model_dropped = kme_frac_model_dropped();
        return;
      end

      select(job);
      force_status = KME_FRAC_ST_MODEL;
      if (status == ST_ABORTED) force_status = KME_FRAC_ST_ABORTED;
      if (status == ST_ERROR && kme_frac_model_error_code() == 0) begin
        if (!job.read_error)
          fail($sformatf("%s: error trailer with no input failure and no read error", job.name));
        force_status = KME_FRAC_ST_ERROR;
      end
      beats = kme_frac_model_finish(force_status);
      if (beats < 1)
        fail($sformatf("%s: the model has no ending for a %s trailer after %0d input records",
                       job.name, status_name(status), job.taken.size()));
      job.model_code    = kme_frac_model_error_code();
      job.model_index   = kme_frac_model_error_index();
      job.model_dropped = kme_frac_model_dropped();

      kme_frac_model_output(beats - 1, w0, w1, w2, w3, last);
      expected = {w3, w2, w1, w0};
      if (int'(expected[`KME_B_STATUS]) != status)
        fail($sformatf("%s: trailer status %s, the model ends the job %s", job.name,
                       status_name(status), status_name(int'(expected[`KME_B_STATUS]))));
      if (status == ST_DONE && count != beats - 1)
        fail($sformatf("%s: done with %0d records, the model has %0d", job.name, count, beats - 1));
      if (count > beats - 1)
        fail($sformatf("%s: %0d records sent, the model has %0d", job.name, count, beats - 1));
      for (int i = 0; i < count; i++) begin
        kme_frac_model_output(i, w0, w1, w2, w3, last);
        if (job.records[i] !== {w3, w2, w1, w0} || last != 0)
          fail($sformatf("%s: record %0d\n  model  %h\n  design %h", job.name, i,
                         {w3, w2, w1, w0}, job.records[i]));
      end
      if (status == ST_DONE && job.two_ref && count != 3 * job.blocks())
        fail($sformatf("%s: %0d records for %0d blocks", job.name, count, job.blocks()));
      if (status == ST_DONE && !job.two_ref && count != job.blocks())
        fail($sformatf("%s: %0d records for %0d blocks", job.name, count, job.blocks()));
    endfunction

    function real cycles_per_ctu(kme_frac_job job);
      if (ceil_div(job.height, 64) < 3 || job.row_end[0] < 0 || job.row_end[2] < 0) return -1.0;
      return real'(job.row_end[2] - job.row_end[0]) / real'(2 * job.ctus_x());
    endfunction

    function void report(kme_frac_job job);
      longint cycles = job.end_cycle - job.start_cycle;
      note($sformatf("%s: %s, %0d records, %0d with FEDGE, %0d input records, %0d dropped, code %0d",
                     job.describe(), status_name(job.status), job.records.size(),
                     job.fedge_count, job.taken.size(), job.model_dropped, job.model_code));
      note($sformatf("%s: %0d cycles, %.1f per CTU, %0d bytes read, %.3f of one fetch per sample",
                     job.name, cycles, real'(cycles) / real'(job.ctus()), job.read_bytes,
                     real'(job.read_bytes) / real'(job.region.ideal_bytes())));
    endfunction
  endclass

endpackage
