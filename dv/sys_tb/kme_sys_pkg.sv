// =============================================================================
// kme_sys_pkg.sv : refinement jobs and scoreboard of the system testbench
// =============================================================================
`include "kme_frac_defs.vh"

package kme_sys_pkg;
  import kme_tb_pkg::*;

`include "kme_frac_model_dpi.svh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int FRAC_IRQ_FLUSHED = 1 << `KME_IRQ_FLUSHED;
  localparam int FRAC_IRQ_ALL     = 'h3F;
  localparam int INT_IRQ_ALL      = 'h1F;
  localparam int SOURCE_INPUT     = 5;

  // Integer engine trailer beat, as its record layout gives it
  function automatic bit [127:0] int_trailer(int tag, int status, int count);
    bit [127:0] beat = '0;
    beat[`KME_B_TYPE]   = `KME_TYPE_TRAILER;
    beat[`KME_B_STATUS] = 2'(status);
    beat[`KME_B_TAG]    = 16'(tag);
    beat[`KME_B_COUNT]  = 32'(count);
    return beat;
  endfunction

  function automatic int beat_pmv_x(bit [127:0] beat);
    return int'($signed(beat[`KME_B_PMV_X]));
  endfunction

  function automatic int beat_pmv_y(bit [127:0] beat);
    return int'($signed(beat[`KME_B_PMV_Y]));
  endfunction

  // ---------------------------------------------------------------------------
  // Refinement job
  // ---------------------------------------------------------------------------
  // A refinement job takes its geometry, bases and pictures from the integer
  // job whose records it refines, so that both engines read the same buffers.
  class kme_sys_frac_job;
    string      name;
    int         tag;
    int         in_tag;
    int         limit    = 32;
    int         cost[64];
    kme_tb_job  source;

    // Expectation
    int         allowed  = ALLOW_DONE;
    bit         flush_expected;
    int         code_expected;
    bit [127:0] expected[$];
    bit [127:0] expected_trailer;

    // Progress and results
    bit [128:0] taken[$];
    int         kept;
    bit [127:0] records[$];
    int         status   = -1;
    int         model_code;
    int         model_index;
    int         model_dropped;
    int         fedge_count;
    int         pmv_records;
    longint     submit_cycle;
    longint     start_cycle;
    longint     end_cycle;
    bit         started;

    function new(string name_in, kme_tb_job source_in);
      name   = name_in;
      source = source_in;
      in_tag = source_in.tag;
    endfunction

    function int block_code();
      return source.block_code();
    endfunction

    function int mode_value();
      return block_code() | source.two_ref << `KME_MODE_TWO_REF |
             source.ten_bit << `KME_MODE_TEN_BIT;
    endfunction

    function int per_block();
      return source.two_ref ? 3 : 1;
    endfunction

    function string describe();
      return $sformatf("%s tag %04h in %04h %0dx%0d block %0d refs %0d bits %0d rx %0d ry %0d limit %0d",
                       name, tag & 'hFFFF, in_tag & 'hFFFF, source.width, source.height,
                       source.block_size(), source.refs(), source.ten_bit ? 10 : 8, source.rx,
                       source.ry, limit);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Refinement model access
  // ---------------------------------------------------------------------------
  function automatic void frac_load_slot(int slot, kme_tb_picture picture, kme_tb_job source);
    int result;
    if (picture.stem != "")
      result = kme_frac_model_load(slot, picture.path(source.ten_bit), picture.frame,
                                   source.width, source.height, source.ten_bit);
    else
      result = kme_frac_model_synth(slot, picture.kind, picture.seed, source.width,
                                    source.height, source.ten_bit);
    if (result != 0)
      fail($sformatf("refinement model could not load %s at %0dx%0d", picture.describe(),
                     source.width, source.height));
  endfunction

  // Pictures, cost table and job parameters
  function automatic void frac_model_open(kme_sys_frac_job job);
    kme_tb_job source = job.source;
    frac_load_slot(KME_FRAC_PIC_CUR, source.cur, source);
    frac_load_slot(KME_FRAC_PIC_REF0, source.ref0, source);
    if (source.two_ref) frac_load_slot(KME_FRAC_PIC_REF1, source.ref1, source);
    for (int i = 0; i < 64; i++) kme_frac_model_set_cost(i, job.cost[i]);
    if (kme_frac_model_job(job.block_code(), source.two_ref, source.ten_bit, source.rx,
                           source.ry, job.in_tag, job.tag) != 0)
      fail($sformatf("refinement model refused %s", job.describe()));
  endfunction

  function automatic int frac_model_feed(bit [127:0] beat, bit last);
    return kme_frac_model_input(beat[31:0], beat[63:32], beat[95:64], beat[127:96], last);
  endfunction

  function automatic bit [127:0] frac_model_beat(int index, output bit last);
    int w0, w1, w2, w3, tlast;
    kme_frac_model_output(index, w0, w1, w2, w3, tlast);
    last = tlast != 0;
    return {w3, w2, w1, w0};
  endfunction

  // Integer model records into the refinement model
  function automatic void expect_chain(kme_sys_frac_job job);
    kme_tb_job  source = job.source;
    int         beats;
    int         nonzero_pmv = 0;
    bit         last;
    bit [127:0] trailer;

    if (source.records.size() == 0)
      fail($sformatf("%s: the integer model gave no records for %s", job.name, source.name));
    frac_model_open(job);
    foreach (source.records[i]) begin
      int result = frac_model_feed(source.records[i], 0);
      if (result != KME_FRAC_IN_KEPT)
        fail($sformatf("%s: refinement model answers %0d to integer record %0d %h", job.name,
                       result, i, source.records[i]));
      if (beat_pmv_x(source.records[i]) != 0 || beat_pmv_y(source.records[i]) != 0)
        nonzero_pmv++;
    end
    trailer = int_trailer(source.tag, ST_DONE, source.records.size());
    if (frac_model_feed(trailer, 1) != KME_FRAC_IN_DONE)
      fail($sformatf("%s: refinement model does not end on the integer trailer %h", job.name,
                     trailer));

    beats = kme_frac_model_finish(KME_FRAC_ST_MODEL);
    if (beats != source.records.size() / source.refs() * job.per_block() + 1)
      fail($sformatf("%s: refinement model gives %0d beats for %0d integer records", job.name,
                     beats, source.records.size()));
    job.expected.delete();
    for (int i = 0; i < beats - 1; i++) begin
      job.expected.push_back(frac_model_beat(i, last));
      if (last) fail($sformatf("%s: model record %0d has tlast", job.name, i));
    end
    job.expected_trailer = frac_model_beat(beats - 1, last);
    if (!last || job.expected_trailer[`KME_B_STATUS] != ST_DONE)
      fail($sformatf("%s: model trailer %h", job.name, job.expected_trailer));
    note($sformatf("%s: models in series give %0d records from %0d integer records, %0d with a non-zero pmv",
                   job.name, job.expected.size(), source.records.size(), nonzero_pmv));
    job.pmv_records = nonzero_pmv;
  endfunction

  // ---------------------------------------------------------------------------
  // Refinement scoreboard
  // ---------------------------------------------------------------------------
  class kme_sys_frac_board;
    kme_tb_memory    memory;
    kme_sys_frac_job pending[$];
    kme_sys_frac_job finished[$];
    int              irq_expect;
    int              trailers;
    int              records;
    int              inputs;
    int              last_tag;
    int              last_status = -1;

    // Registers the last started or failed job leaves behind
    int              dropped_expect;
    bit              error_seen;
    int              error_code;
    int              error_index;
    int              error_tag;

    function new(kme_tb_memory memory_in);
      memory = memory_in;
    endfunction

    function bit idle();
      return pending.size() == 0;
    endfunction

    function kme_sys_frac_job running();
      return pending.size() != 0 ? pending[0] : null;
    endfunction

    function void add(kme_sys_frac_job job, longint cycle);
      job.submit_cycle = cycle;
      job.status       = -1;
      job.kept         = 0;
      job.started      = 0;
      job.taken.delete();
      job.records.delete();
      pending.push_back(job);
      if (pending.size() == 1) start(job, cycle);
    endfunction

    // The port's legal buffers are those of the running job
    function void start(kme_sys_frac_job job, longint cycle);
      job.start_cycle = job.submit_cycle > cycle ? job.submit_cycle : cycle;
      memory.activate(job.source);
      memory.read_limit = job.limit;
    endfunction

    // Reset abandons every accepted job without a trailer
    function void drop_all();
      foreach (pending[i]) note($sformatf("%s: abandoned by reset with %0d records sent",
                                          pending[i].name, pending[i].records.size()));
      pending.delete();
      memory.activate(null);
      memory.read_limit    = 32;
      memory.max_in_flight = 0;
      irq_expect           = 0;
      last_status          = -1;
      dropped_expect       = 0;
      error_seen           = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Input beats taken from the integer engine
    // -------------------------------------------------------------------------
    function void on_input(bit [127:0] beat, bit last);
      kme_sys_frac_job job = running();

      if (job == null)
        fail($sformatf("refinement engine took input beat %h with no job running", beat));
      if (job.flush_expected)
        fail($sformatf("%s: input beat %h taken by a job that was to be flushed", job.name, beat));
      job.started = 1;
      job.taken.push_back({last, beat});
      if (beat[`KME_B_TAG] == job.in_tag[15:0] && beat[`KME_B_TYPE] == `KME_TYPE_RECORD)
        job.kept++;
      inputs++;
    endfunction

    // -------------------------------------------------------------------------
    // Output beats
    // -------------------------------------------------------------------------
    function void on_output(bit [127:0] beat, bit last, longint cycle);
      kme_sys_frac_job job = running();

      if (job == null)
        fail($sformatf("refinement output beat %h with no accepted job", beat));
      if (last != (beat[`KME_B_TYPE] == `KME_TYPE_TRAILER))
        fail($sformatf("%s: beat %h with tlast %0d", job.name, beat, last));
      if (!last) begin
        check_record(job, beat);
        return;
      end

      check_trailer(job, beat);
      job.end_cycle      = cycle;
      memory.quiet_cycle = cycle;
      trailers++;
      last_tag    = job.tag;
      last_status = job.status;
      if (job.status == ST_DONE) irq_expect |= IRQ_DONE;
      if (job.status == ST_ERROR) irq_expect |= IRQ_ERROR;
      if (job.status == ST_FLUSHED) irq_expect |= FRAC_IRQ_FLUSHED;
      finished.push_back(job);
      void'(pending.pop_front());
      if (pending.size() != 0) begin
        start(pending[0], cycle);
      end else begin
        memory.activate(null);
        memory.read_limit = 32;
      end
      note($sformatf("%s: %s, %0d of %0d records, %0d with FEDGE, %0d input beats, %0d dropped, code %0d, %0d cycles",
                     job.describe(), status_name(job.status), job.records.size(),
                     job.expected.size(), job.fedge_count, job.taken.size(), job.model_dropped,
                     job.model_code, job.end_cycle - job.start_cycle));
    endfunction

    // Record against the models in series
    function void check_record(kme_sys_frac_job job, bit [127:0] beat);
      int index = job.records.size();
      int block = index / job.per_block();

      if (job.flush_expected)
        fail($sformatf("%s: record %h from a job that was to be flushed", job.name, beat));
      if (index >= job.expected.size())
        fail($sformatf("%s: record %0d %h past the %0d of the complete job", job.name, index,
                       beat, job.expected.size()));
      if (job.kept < (block + 1) * job.source.refs())
        fail($sformatf("%s: record %0d %h for block %0d, whose input records were not all taken",
                       job.name, index, beat, block));
      if (beat !== job.expected[index])
        fail($sformatf("%s: record %0d\n  models %h\n  design %h", job.name, index,
                       job.expected[index], beat));
      if (beat[`KME_B_TYPE] == `KME_TYPE_RECORD && beat[`KME_FB_FEDGE]) job.fedge_count++;
      job.records.push_back(beat);
      records++;
    endfunction

    // The taken beats go through the model again, in the order the design
    // took them, and the design's status picks the ending: the model decides
    // every status but aborted, which the testbench caused.
    function void check_trailer(kme_sys_frac_job job, bit [127:0] beat);
      int         status = int'(beat[`KME_B_STATUS]);
      int         count  = int'(beat[`KME_B_COUNT]);
      int         beats;
      bit         last;
      bit [127:0] expected;

      if (beat[7:2] != 0 || beat[15:10] != 0 || beat[127:64] != 0)
        fail($sformatf("%s: trailer has non-zero unlisted bits: %h", job.name, beat));
      if (beat[`KME_B_TAG] != job.tag[15:0])
        fail($sformatf("%s: trailer tag %04h, expected %04h", job.name, beat[`KME_B_TAG],
                       job.tag & 'hFFFF));
      if (!job.allowed[status])
        fail($sformatf("%s: trailer status %s, allowed mask %b", job.name, status_name(status),
                       job.allowed[3:0]));
      if (count != job.records.size())
        fail($sformatf("%s: trailer count %0d, %0d records were sent", job.name, count,
                       job.records.size()));
      job.status = status;

      // A queued job flushed by an abort or a failure never starts
      if (job.flush_expected) begin
        if (status != ST_FLUSHED || count != 0 || job.taken.size() != 0)
          fail($sformatf("%s: %s trailer with %0d records and %0d input beats, expected flushed and empty",
                         job.name, status_name(status), count, job.taken.size()));
        return;
      end

      frac_model_open(job);
      foreach (job.taken[i]) begin
        int result = frac_model_feed(job.taken[i][127:0], job.taken[i][128]);
        if (result == KME_FRAC_IN_CLOSED)
          fail($sformatf("%s: input beat %0d %h taken after the job's input closed", job.name,
                         i, job.taken[i][127:0]));
      end
      beats = kme_frac_model_finish(status == ST_ABORTED ? KME_FRAC_ST_ABORTED : KME_FRAC_ST_MODEL);
      if (beats < 1)
        fail($sformatf("%s: the model has no ending for a %s trailer after %0d input beats",
                       job.name, status_name(status), job.taken.size()));
      job.model_code    = kme_frac_model_error_code();
      job.model_index   = kme_frac_model_error_index();
      job.model_dropped = kme_frac_model_dropped();

      expected = frac_model_beat(beats - 1, last);
      if (int'(expected[`KME_B_STATUS]) != status)
        fail($sformatf("%s: trailer status %s, the model ends the job %s (code %0d)", job.name,
                       status_name(status), status_name(int'(expected[`KME_B_STATUS])),
                       job.model_code));
      if (count > beats - 1)
        fail($sformatf("%s: %0d records sent, the model has %0d", job.name, count, beats - 1));
      for (int i = 0; i < count; i++)
        if (job.records[i] !== frac_model_beat(i, last))
          fail($sformatf("%s: record %0d\n  model  %h\n  design %h", job.name, i,
                         frac_model_beat(i, last), job.records[i]));
      if (status == ST_DONE && beat !== expected)
        fail($sformatf("%s: done trailer\n  model  %h\n  design %h", job.name, expected, beat));
      if (status == ST_DONE && count != job.expected.size())
        fail($sformatf("%s: done with %0d records, the models in series give %0d", job.name,
                       count, job.expected.size()));
      if (job.code_expected != 0 && job.model_code != job.code_expected)
        fail($sformatf("%s: input check code %0d, the scenario expects %0d", job.name,
                       job.model_code, job.code_expected));

      dropped_expect = job.model_dropped;
      if (status == ST_ERROR) begin
        error_seen  = 1;
        error_code  = job.model_code;
        error_index = job.model_index;
        error_tag   = job.tag;
      end
    endfunction
  endclass

endpackage
