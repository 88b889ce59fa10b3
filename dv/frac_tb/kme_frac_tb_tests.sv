// =============================================================================
// kme_frac_tb_tests.sv : refinement engine test scenarios
// =============================================================================
`include "kme_frac_defs.vh"

package kme_frac_tb_tests_pkg;
  import kme_tb_pkg::*;
  import kme_tb_env_pkg::*;
  import kme_frac_tb_pkg::*;

  class kme_frac_tb_tests;
    virtual kme_tb_ctl         ctl;
    virtual kme_frac_tb_source src;
    virtual kme_frac_tb_sink   sink;
    kme_tb_axil_driver         axil;
    kme_tb_memory              memory;
    kme_frac_scoreboard        sb;

    string                     test_name = "";
    string                     input_dir = "build/inputs";
    string                     generator = "testsrc2";
    string                     size_name = "cif";
    int                        block     = 1;
    int                        jobs      = 4;
    bit                        two_ref;
    bit                        ten_bit;
    longint unsigned           next_base = 'h10_0000;
    int                        next_tag  = 'h5A31;
    bit                        loopback;

    // Edges of the last failed R handshake and of the last CTRL address and
    // write data handshakes, counted by the testbench top
    longint                    error_edge   = -1;
    longint                    ctrl_aw_edge = -1;
    longint                    w_edge       = -1;

    function new(virtual kme_tb_ctl ctl_in, virtual kme_tb_axil axil_in,
                 virtual kme_frac_tb_source src_in, virtual kme_frac_tb_sink sink_in);
      ctl    = ctl_in;
      src    = src_in;
      sink   = sink_in;
      axil   = new(axil_in);
      memory = new();
      sb     = new(memory);
      void'($value$plusargs("test=%s", test_name));
      void'($value$plusargs("input_dir=%s", input_dir));
      void'($value$plusargs("gen=%s", generator));
      void'($value$plusargs("size=%s", size_name));
      void'($value$plusargs("block=%d", block));
      void'($value$plusargs("jobs=%d", jobs));
      two_ref = $test$plusargs("two_ref");
      ten_bit = $test$plusargs("ten_bit");
      loopback = $test$plusargs("loopback");
    endfunction

    // =========================================================================
    // Basic steps
    // =========================================================================
    task tick(int cycles = 1);
      repeat (cycles) @(posedge ctl.clk);
    endtask

    function longint cycle();
      return ctl.cycle;
    endfunction

    // Loopback runs have no register port
    task reg_write(input logic [11:0] addr, input logic [31:0] data, input int gap = -1);
      if (loopback) return;
      axil.write(addr, data, 4'hF, gap);
    endtask

    task reg_read(input logic [11:0] addr, output logic [31:0] data, input int gap = -1);
      data = 'x;
      if (loopback) return;
      axil.read(addr, data, gap);
    endtask

    task reg_expect(input logic [11:0] addr, input logic [31:0] expected, input string what,
                    input logic [31:0] mask = '1);
      logic [31:0] value;
      if (loopback) return;
      reg_read(addr, value);
      if ((value & mask) !== (expected & mask))
        fail($sformatf("%s: register %03h reads %08h, expected %08h (mask %08h)", what, addr,
                       value, expected, mask));
    endtask

    // =========================================================================
    // Jobs
    // =========================================================================
    function int new_tag();
      next_tag = (next_tag * 37 + 11) & 'hFFFF;
      return next_tag;
    endfunction

    function void random_costs(kme_frac_job job, int step_max = 6);
      job.cost[0] = $urandom_range(8, 1);
      for (int i = 1; i < 64; i++) job.cost[i] = job.cost[i-1] + $urandom_range(step_max);
      for (int i = 0; i < 64; i++) job.int_cost[i] = job.cost[(4 * i) % 64] / 2 + i;
    endfunction

    function kme_frac_job new_job(string name, int width, int height, int block_code,
                                  bit two, bit ten);
      kme_frac_job job = new(name);
      job.tag     = new_tag();
      job.in_tag  = new_tag();
      job.width   = width;
      job.height  = height;
      job.block   = block_code;
      job.two_ref = two;
      job.ten_bit = ten;
      job.high_bits = ten;
      job.pitch   = 128 * ceil_div(width * (ten ? 2 : 1), 128);
      random_costs(job);
      return job;
    endfunction

    function string stem(string name, int width, int height);
      return $sformatf("%s/%s_%0dx%0d", input_dir, name, width, height);
    endfunction

    function void use_file(kme_frac_job job, string name, int frame_cur, int frame_ref0,
                           int frame_ref1);
      job.cur.stem   = stem(name, job.width, job.height);
      job.cur.frame  = frame_cur;
      job.ref0.stem  = job.cur.stem;
      job.ref0.frame = frame_ref0;
      job.ref1.stem  = job.cur.stem;
      job.ref1.frame = frame_ref1;
    endfunction

    function void use_synth(kme_frac_job job, int kind, int seed_cur, int seed_ref);
      job.cur.stem  = "";
      job.ref0.stem = "";
      job.ref1.stem = "";
      job.cur.kind  = kind;
      job.cur.seed  = seed_cur;
      job.ref0.kind = kind;
      job.ref0.seed = seed_ref;
      job.ref1.kind = kind;
      job.ref1.seed = kind == KME_FRAC_SYN_FLAT ? seed_ref : seed_ref + 101;
    endfunction

    // Pictures go at separate 128-byte aligned bases with guard gaps between
    function longint unsigned allocate(longint unsigned size);
      longint unsigned base = next_base;
      next_base = base + size + 128 * $urandom_range(64, 1);
      next_base = (next_base + 127) & ~longint'(127);
      return base;
    endfunction

    // Bytes past column W-1 hold noise, and so do bits 15:10 of 10-bit
    // containers when high_bits is set
    function void fill(int slot, longint unsigned base, kme_frac_job job);
      int per_beat = job.ten_bit ? 16 : 32;
      for (int y = 0; y < job.height; y++)
        for (int c = 0; c < ceil_div(job.width, per_beat); c++) begin
          bit [255:0] word;
          for (int k = 0; k < per_beat; k++) begin
            int x = per_beat * c + k;
            if (!job.ten_bit)
              word[8*k+:8] = x < job.width ? 8'(kme_frac_model_sample(slot, x, y)) : 8'($urandom);
            else if (x >= job.width)
              word[16*k+:16] = 16'($urandom);
            else
              word[16*k+:16] = {job.high_bits ? 6'($urandom) : 6'd0,
                                10'(kme_frac_model_sample(slot, x, y))};
          end
          memory.words[((base + longint'(y) * job.pitch) >> 5) + longint'(c)] = word;
        end
    endfunction

    // -------------------------------------------------------------------------
    // Input streams
    // -------------------------------------------------------------------------
    function bit [128:0] record_beat(int tag, int block_code, int bx, int by, int ref_index,
                                     int mvx, int mvy, int pmvx, int pmvy, int flags);
      int w0, w1, w2, w3;
      kme_frac_model_make_record(tag, block_code, bx, by, ref_index, mvx, mvy, pmvx, pmvy, flags,
                                 w0, w1, w2, w3);
      return {1'b0, w3, w2, w1, w0};
    endfunction

    function bit [128:0] trailer_beat(int tag, int status, int count);
      int w0, w1, w2, w3;
      kme_frac_model_make_trailer(tag, status, count, w0, w1, w2, w3);
      return {1'b1, w3, w2, w1, w0};
    endfunction

    // The integer model searches the same pictures, with spatial prediction
    // so that its records carry predicted vectors
    function void integer_records(kme_frac_job job);
      int count;
      int w0, w1, w2, w3;
      int slots[3] = '{KME_PIC_CUR, KME_PIC_REF0, KME_PIC_REF1};
      kme_tb_picture pictures[3] = '{job.cur, job.ref0, job.ref1};

      for (int s = 0; s <= job.refs(); s++) begin
        int result;
        if (pictures[s].stem != "")
          result = kme_model_load(slots[s], pictures[s].path(job.ten_bit), pictures[s].frame,
                                  job.width, job.height, job.ten_bit);
        else begin
          result = kme_model_synth(slots[s], KME_SYN_FLAT, 0, job.width, job.height,
                                   job.ten_bit);
          for (int y = 0; y < job.height && result == 0; y++)
            for (int x = 0; x < job.width; x++)
              void'(kme_model_set_sample(slots[s], x, y, kme_frac_model_sample(s, x, y)));
        end
        if (result != 0)
          fail($sformatf("%s: integer model could not load %s", job.name, pictures[s].describe()));
      end
      for (int i = 0; i < 64; i++) kme_model_set_cost(i, job.int_cost[i]);
      count = kme_model_run(job.block, job.two_ref, job.rx, job.ry, job.int_cap, 0, 1, 0,
                            job.in_tag);
      if (count != job.blocks() * job.refs())
        fail($sformatf("%s: integer model gives %0d records, the walk has %0d", job.name, count,
                       job.blocks() * job.refs()));
      for (int i = 0; i < count; i++) begin
        kme_model_record(i, w0, w1, w2, w3);
        job.beats.push_back({1'b0, w3, w2, w1, w0});
      end
      job.beats.push_back(trailer_beat(job.in_tag, ST_DONE, count));
    endfunction

    function int random_component(int range);
      case ($urandom_range(9))
        0:       return range;
        1:       return -range;
        2:       return 0;
        default: return int'($urandom_range(2 * range)) - range;
      endcase
    endfunction

    // Random vectors and predicted vectors anywhere inside the window, some
    // on its limits
    function void random_records(kme_frac_job job);
      foreach (job.walk_x[b])
        for (int r = 0; r < job.refs(); r++)
          job.beats.push_back(record_beat(job.in_tag, job.block, job.walk_x[b], job.walk_y[b], r,
                                          random_component(job.rx), random_component(job.ry),
                                          random_component(job.rx), random_component(job.ry),
                                          $urandom_range(7)));
      job.beats.push_back(trailer_beat(job.in_tag, ST_DONE, job.blocks() * job.refs()));
    endfunction

    function void prepare(kme_frac_job job);
      longint unsigned size;
      int              expected;

      if (job.pitch < job.width * job.sample_bytes())
        job.pitch = 128 * ceil_div(job.width * job.sample_bytes(), 128);
      size = longint'(job.pitch) * job.height;
      job.cur.base  = allocate(size);
      job.ref0.base = allocate(size);
      job.ref1.base = job.two_ref ? allocate(size) : 0;

      job.region         = new(job.name);
      job.region.width   = job.width;
      job.region.height  = job.height;
      job.region.pitch   = job.pitch;
      job.region.ry      = job.ry;
      job.region.two_ref = job.two_ref;
      job.region.ten_bit = job.ten_bit;
      job.region.cur.base  = job.cur.base;
      job.region.ref0.base = job.ref0.base;
      job.region.ref1_base = job.ref1.base;
      job.region.limit   = job.limit;

      load_pictures(job);
      sb.shown = job;
      fill(KME_FRAC_PIC_CUR, job.cur.base, job);
      fill(KME_FRAC_PIC_REF0, job.ref0.base, job);
      if (job.two_ref) fill(KME_FRAC_PIC_REF1, job.ref1.base, job);

      job.make_walk();
      expected = kme_frac_model_expected_records(job.width, job.height, job.block, job.two_ref);
      if (expected != job.blocks() * job.refs())
        fail($sformatf("%s: the model expects %0d input records, the walk has %0d", job.name,
                       expected, job.blocks() * job.refs()));
      job.beats.delete();
      if (job.feed == FEED_INTEGER) integer_records(job);
      if (job.feed == FEED_RANDOM) random_records(job);
      note($sformatf("prepared %s: cur %s at %h, ref0 %s at %h, ref1 %s at %h, pitch %0d, %0d input beats",
                     job.describe(), job.cur.describe(), job.cur.base, job.ref0.describe(),
                     job.ref0.base, job.two_ref ? job.ref1.describe() : "none", job.ref1.base,
                     job.pitch, job.beats.size()));
    endfunction

    // Every parameter register and the cost table in random order
    task write_job(kme_frac_job job, bit readback = 0);
      logic [11:0] addrs[$];
      logic [31:0] values[$];
      int          order[$];

      addrs = '{`KME_REG_CUR_BASE_LO, `KME_REG_CUR_BASE_HI, `KME_REG_REF0_BASE_LO,
                `KME_REG_REF0_BASE_HI, `KME_REG_REF1_BASE_LO, `KME_REG_REF1_BASE_HI,
                `KME_REG_PIC_PITCH, `KME_REG_PIC_SIZE, `KME_REG_MODE, `KME_REG_RANGE,
                `KME_FREG_IN_TAG, `KME_REG_TAG, `KME_REG_AXI_CFG};
      values = '{job.cur.base[31:0], 32'(job.cur.base[39:32]), job.ref0.base[31:0],
                 32'(job.ref0.base[39:32]), job.ref1.base[31:0], 32'(job.ref1.base[39:32]),
                 job.pitch & 'hFFFF, (job.height & 'hFFF) << 16 | (job.width & 'h1FFF),
                 job.mode_value() & 'hF, (job.ry & 'h3F) << 8 | (job.rx & 'h7F),
                 job.in_tag & 'hFFFF, job.tag & 'hFFFF, job.limit & 'h3F};
      for (int i = 0; i < 32; i++) begin
        addrs.push_back(`KME_REG_COST_BASE + 12'(4 * i));
        values.push_back((job.cost[2*i+1] & 'hFFFF) << 16 | (job.cost[2*i] & 'hFFFF));
      end
      foreach (addrs[i]) order.push_back(i);
      order.shuffle();
      foreach (order[i]) reg_write(addrs[order[i]], values[order[i]]);
      if (readback)
        foreach (order[i]) reg_expect(addrs[order[i]], values[order[i]], "parameter readback");
    endtask

    // The scoreboard learns of the job before the submit can start it
    task submit(kme_frac_job job, bit accepted = 1);
      if (accepted) sb.add(job, cycle());
      reg_write(`KME_REG_CTRL, 1 << `KME_CTRL_SUBMIT);
    endtask

    task feed(kme_frac_job job);
      foreach (job.beats[i]) src.queue.push_back(job.beats[i]);
    endtask

    // Loopback hands the model's own output beats to the scoreboard in place
    // of the design's, which proves the testbench and the model calls while
    // no design is present.
    task loop_job(kme_frac_job job);
      bit [128:0] outputs[$];
      bit [128:0] stream[$];
      int         kept = 0;
      int         beats, w0, w1, w2, w3, last;

      // Beats left at the source come first, and what the job does not take stays there
      foreach (src.queue[i]) stream.push_back(src.queue[i]);
      foreach (job.beats[i]) stream.push_back(job.beats[i]);
      src.queue.delete();
      if (job.flush_expected) begin
        foreach (stream[i]) src.queue.push_back(stream[i]);
        sb.add(job, cycle());
        sb.on_output(trailer_beat(job.tag, ST_FLUSHED, 0), 1, cycle());
        return;
      end

      sb.select(job);
      if (kme_frac_model_job(job.block, job.two_ref, job.ten_bit, job.rx, job.ry, job.in_tag,
                             job.tag) != 0)
        fail($sformatf("model refused %s", job.describe()));
      foreach (stream[i]) begin
        if (kme_frac_model_input(stream[i][31:0], stream[i][63:32], stream[i][95:64],
                                 stream[i][127:96], stream[i][128]) < 0)
          break;
        kept++;
      end
      beats = kme_frac_model_finish(job.allowed == ALLOW_ABORTED ? KME_FRAC_ST_ABORTED :
                                    job.read_error ? KME_FRAC_ST_ERROR : KME_FRAC_ST_MODEL);
      for (int i = 0; i < beats; i++) begin
        kme_frac_model_output(i, w0, w1, w2, w3, last);
        outputs.push_back({last[0], w3, w2, w1, w0});
      end

      sb.add(job, cycle());
      for (int i = 0; i < kept; i++) sb.on_input(stream[i][127:0], stream[i][128]);
      for (int i = kept; i < stream.size(); i++) src.queue.push_back(stream[i]);
      foreach (outputs[i]) sb.on_output(outputs[i][127:0], outputs[i][128], cycle() + i);
      if (beats < 1 || job.status < 0)
        fail($sformatf("%s: loopback ended without a trailer (%0d beats)", job.name, beats));
    endtask

    task run_job(kme_frac_job job, bit readback = 0);
      if (loopback) begin
        loop_job(job);
        return;
      end
      write_job(job, readback);
      submit(job);
      feed(job);
    endtask

    task abort(input int gap = -1);
      reg_write(`KME_REG_CTRL, 1 << `KME_CTRL_ABORT, gap);
    endtask

    task wait_jobs();
      while (!sb.idle()) tick();
    endtask

    task wait_records(kme_frac_job job, int count);
      while (job.records.size() < count && job.status < 0) tick();
    endtask

    // Idle status, the last trailer, DROPPED and the interrupt, then clear
    task check_end(input string what, input int irq_extra = 0);
      kme_frac_job last_job;

      if (loopback) begin
        if (!sb.idle()) fail($sformatf("%s: loopback left a job pending", what));
        sb.irq_expect = 0;
        return;
      end
      wait_jobs();
      tick(8);
      reg_expect(`KME_REG_STATUS, 0, {what, ": STATUS when idle"});
      if (sb.last_status >= 0)
        reg_expect(`KME_REG_LAST_JOB, 1 << 31 | sb.last_status << 16 | (sb.last_tag & 'hFFFF),
                   {what, ": LAST_JOB"});
      if (sb.finished.size() != 0) begin
        last_job = sb.finished[$];
        if (!last_job.flush_expected)
          reg_expect(`KME_FREG_DROPPED, last_job.model_dropped, {what, ": DROPPED"});
      end
      reg_expect(`KME_REG_IRQ_STATUS, sb.irq_expect | irq_extra, {what, ": IRQ_STATUS"});
      if (ctl.irq !== ((sb.irq_expect | irq_extra) != 0))
        fail($sformatf("%s: irq %b with IRQ_STATUS %02h and every bit enabled", what, ctl.irq,
                       sb.irq_expect | irq_extra));
      reg_write(`KME_REG_IRQ_STATUS, IRQ_ALL);
      reg_expect(`KME_REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS after clear"});
      tick(2);
      if (ctl.irq !== 0) fail($sformatf("%s: irq still high after the clear", what));
      sb.irq_expect = 0;
    endtask

    task check_error(string what, int source, int response, int code, longint unsigned address,
                     int tag);
      reg_expect(`KME_REG_ERR_INFO, tag << 16 | code << 8 | response << 4 | source,
                 {what, ": ERR_INFO"});
      reg_expect(`KME_REG_ERR_ADDR_LO, address[31:0], {what, ": ERR_ADDR_LO"});
      reg_expect(`KME_REG_ERR_ADDR_HI, 32'(address[39:32]), {what, ": ERR_ADDR_HI"});
    endtask

    // Beats accepted before reset still reach the scoreboard, so the jobs
    // are dropped only at the end of reset
    task reset_dut(int cycles);
      tick();
      ctl.rst_n <= 0;
      tick(cycles);
      sb.drop_all();
      sb.irq_expect  = 0;
      sb.last_status = -1;
      ctl.rst_n <= 1;
    endtask

    task check_reset_values(string what);
      logic [11:0] addrs[$];
      logic [31:0] values[$];

      addrs  = '{`KME_REG_ID, `KME_REG_VERSION, `KME_REG_STATUS, `KME_REG_IRQ_STATUS,
                 `KME_REG_IRQ_ENABLE, `KME_REG_ERR_ADDR_LO, `KME_REG_ERR_ADDR_HI,
                 `KME_REG_ERR_INFO, `KME_REG_LAST_JOB, `KME_FREG_DROPPED,
                 `KME_REG_CUR_BASE_LO, `KME_REG_CUR_BASE_HI, `KME_REG_REF0_BASE_LO,
                 `KME_REG_REF0_BASE_HI, `KME_REG_REF1_BASE_LO, `KME_REG_REF1_BASE_HI,
                 `KME_REG_PIC_PITCH, `KME_REG_PIC_SIZE, `KME_REG_MODE, `KME_REG_RANGE,
                 `KME_FREG_IN_TAG, `KME_REG_TAG, `KME_REG_AXI_CFG};
      values = '{`KME_FRAC_ID_VALUE, `KME_FRAC_VERSION_VALUE, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
                 0, 0, 0, 0, 0, 0, 32'h1, 32'h2040, 0, 0, 32'h20};
      foreach (addrs[i]) reg_expect(addrs[i], values[i], {what, ": reset value"});
      for (int i = 0; i < 32; i++)
        reg_expect(`KME_REG_COST_BASE + 12'(4 * i), 0, {what, ": cost reset value"});
    endtask

    // Writable bits of each RW register, unmapped offsets and RO registers
    task check_register_masks();
      logic [11:0] addrs[$];
      logic [31:0] masks[$];
      logic [11:0] unmapped[$];

      addrs = '{`KME_REG_IRQ_ENABLE, `KME_REG_CUR_BASE_LO, `KME_REG_CUR_BASE_HI,
                `KME_REG_REF0_BASE_LO, `KME_REG_REF0_BASE_HI, `KME_REG_REF1_BASE_LO,
                `KME_REG_REF1_BASE_HI, `KME_REG_PIC_PITCH, `KME_REG_PIC_SIZE, `KME_REG_MODE,
                `KME_REG_RANGE, `KME_FREG_IN_TAG, `KME_REG_TAG, `KME_REG_AXI_CFG,
                `KME_REG_COST_BASE, `KME_REG_COST_LAST};
      masks = '{32'h3F, '1, 32'hFF, '1, 32'hFF, '1, 32'hFF, 32'hFFFF, 32'h0FFF_1FFF, 32'hF,
                32'h3F7F, 32'hFFFF, 32'hFFFF, 32'h3F, '1, '1};
      foreach (addrs[i]) begin
        reg_write(addrs[i], '1);
        reg_expect(addrs[i], masks[i], "all ones written");
        reg_write(addrs[i], 0);
        reg_expect(addrs[i], 0, "zero written");
      end
      unmapped = '{12'h02C, 12'h058, 12'h05C, 12'h060, 12'h06C, 12'h07C, 12'h08C, 12'h0FC,
                   12'h180, 12'hFFC};
      foreach (unmapped[i]) begin
        reg_write(unmapped[i], '1);
        reg_expect(unmapped[i], 0, "unmapped offset");
      end
      reg_write(`KME_REG_ID, 0);
      reg_expect(`KME_REG_ID, `KME_FRAC_ID_VALUE, "ID after a write");
      reg_expect(`KME_REG_ID + 12'd3, `KME_FRAC_ID_VALUE, "ID with address bits 1:0 set");
      reg_write(`KME_REG_MODE, 32'h1);
      reg_write(`KME_REG_RANGE, 32'h2040);
      reg_write(`KME_REG_AXI_CFG, 32'h20);
    endtask

    // =========================================================================
    // Scenarios
    // =========================================================================
    function void picture_size(string name, output int width, output int height);
      case (name)
        "hd":    begin width = 1280; height = 720; end
        "wide":  begin width = 1928; height = 128; end
        "strip": begin width = 3840; height = 256; end
        default: begin width = 352;  height = 288; end
      endcase
    endfunction

    // Bit-exact jobs on clip frames with integer model records, two queued
    // back to back
    task test_exact();
      kme_frac_job queue[$];
      int          width, height;

      picture_size(size_name, width, height);
      for (int p = 0; p < jobs; p++) begin
        kme_frac_job job = new_job($sformatf("exact_%s_%s_%0d", generator, size_name, p), width,
                                   height, block, two_ref, ten_bit);
        use_file(job, generator, 2 - p % 3, (3 - p) % 3, (4 - p) % 3);
        job.rx = p % 2 ? 32 : 64;
        job.ry = p % 2 ? 16 : 32;
        if (p == 1) job.pitch += 128 * $urandom_range(3, 1);
        prepare(job);
        queue.push_back(job);
      end
      foreach (queue[i]) run_job(queue[i], i == 0);
      check_end("exact");
    endtask

    // Random vectors, predicted vectors, sizes, block sizes, depths and ranges
    task test_random();
      int sizes[6][2] = '{'{192, 128}, '{128, 64}, '{200, 100}, '{64, 64}, '{136, 72},
                          '{256, 136}};
      for (int n = 0; n < jobs; n += 2) begin
        kme_frac_job pair[$];
        for (int k = 0; k < 2 && n + k < jobs; k++) begin
          int          pick = $urandom_range(5);
          kme_frac_job job  = new_job($sformatf("random_%0d", n + k), sizes[pick][0],
                                      sizes[pick][1], $urandom_range(3), $urandom_range(1),
                                      $urandom_range(1));
          use_synth(job, $urandom_range(1) ? KME_FRAC_SYN_NOISE : KME_FRAC_SYN_GRADIENT,
                    $urandom_range(999), $urandom_range(999));
          job.feed  = FEED_RANDOM;
          job.rx    = $urandom_range(64, 8);
          job.ry    = $urandom_range(32, 8);
          job.limit = $urandom_range(32, 1);
          if ($urandom_range(3) == 0)
            for (int i = 0; i < 64; i++) job.cost[i] = $urandom_range(65535);
          prepare(job);
          pair.push_back(job);
        end
        foreach (pair[i]) run_job(pair[i]);
        check_end("random");
      end
    endtask

    // Vectors and predicted vectors on the corners and edges of the window
    task test_limits();
      int ranges[4][2] = '{'{8, 8}, '{64, 32}, '{17, 9}, '{64, 8}};
      foreach (ranges[n]) begin
        kme_frac_job job = new_job($sformatf("limits_%0d_%0d", ranges[n][0], ranges[n][1]), 192,
                                   128, n, n != 2, n % 2);
        use_synth(job, n % 2 ? KME_FRAC_SYN_NOISE : KME_FRAC_SYN_GRADIENT, 7 * n, 11 * n + 3);
        job.feed = FEED_CUSTOM;
        job.rx   = ranges[n][0];
        job.ry   = ranges[n][1];
        prepare(job);
        foreach (job.walk_x[b])
          for (int r = 0; r < job.refs(); r++) begin
            int sx = (b + r) % 2 ? 1 : -1;
            int sy = (b / 2 + r) % 2 ? 1 : -1;
            int vy = b % 3 == 2 ? random_component(job.ry) : sy * job.ry;
            job.beats.push_back(record_beat(job.in_tag, job.block, job.walk_x[b], job.walk_y[b],
                                            r, sx * job.rx, vy, -sx * job.rx, -sy * job.ry,
                                            b % 8));
          end
        job.beats.push_back(trailer_beat(job.in_tag, ST_DONE, job.blocks() * job.refs()));
        run_job(job);
        check_end("window limits");
      end
    endtask

    // Flat pictures with a zero table tie every cost, so the center wins
    task test_flat();
      for (int n = 0; n < 2; n++) begin
        kme_frac_job job = new_job($sformatf("flat_%0d", n), 192, 128, n == 0 ? 1 : 3, 1, n);
        use_synth(job, KME_FRAC_SYN_FLAT, 100, 100);
        job.feed = FEED_RANDOM;
        job.flat_costs = 1;
        foreach (job.cost[i]) job.cost[i] = 0;
        prepare(job);
        run_job(job);
        check_end("flat");
      end
    endtask

    // Stripes that are constant down each column and a flat table tie every
    // candidate with the others of its column offset, so the earlier one wins
    task test_ties();
      for (int n = 0; n < 2; n++) begin
        kme_frac_job job = new_job($sformatf("ties_%0d", n), 192, 128, n, 1, n);
        use_synth(job, KME_FRAC_SYN_NOISE, 140 + n, 150 + n);
        job.craft = CRAFT_STRIPES;
        job.feed  = FEED_RANDOM;
        foreach (job.cost[i]) job.cost[i] = n == 0 ? 0 : 37;
        prepare(job);
        run_job(job);
        check_end("ties");
      end
    endtask

    // Every sample at 1023 with 64x64 blocks
    task test_white();
      kme_frac_job job = new_job("white", 256, 192, 3, 1, 1);
      use_synth(job, KME_FRAC_SYN_FLAT, 0, 0);
      job.craft = CRAFT_WHITE;
      job.feed  = FEED_RANDOM;
      for (int i = 0; i < 64; i++) job.cost[i] = i == 63 ? 65535 : $urandom_range(65535);
      prepare(job);
      run_job(job);
      check_end("all samples 1023");
    endtask

    // The largest SATD and costs: every fractional candidate of the peak
    // block is skipped, and pmv puts both table indices at 63
    task test_peak();
      kme_frac_job job = new_job("peak", 192, 192, 3, 1, 1);
      use_synth(job, KME_FRAC_SYN_FLAT, 512, 512);
      job.craft = CRAFT_PEAK;
      job.feed  = FEED_CUSTOM;
      job.peak  = 1;
      job.rx    = 64;
      job.ry    = 32;
      for (int i = 0; i < 63; i++) job.cost[i] = $urandom_range(200);
      job.cost[63] = PEAK_TABLE_END;
      prepare(job);
      foreach (job.walk_x[b])
        for (int r = 0; r < 2; r++) begin
          bit center = job.walk_x[b] == PEAK_BX && job.walk_y[b] == PEAK_BY;
          job.beats.push_back(record_beat(job.in_tag, 3, job.walk_x[b], job.walk_y[b], r,
                                          center ? PEAK_VX : 0, center ? PEAK_VY : 0,
                                          center ? 64 : 0, center ? 32 : 0, 0));
        end
      job.beats.push_back(trailer_beat(job.in_tag, ST_DONE, 2 * job.blocks()));
      run_job(job);
      check_end("peak SATD and costs");
    endtask

    // -------------------------------------------------------------------------
    // Faulty input streams
    // -------------------------------------------------------------------------
    // A stream of records that passes, with the fault of one check code
    // placed after 'at' good records. Returns the expected ERR_ADDR.
    function int faulty_stream(kme_frac_job job, int code, int at);
      int total = job.blocks() * job.refs();
      int b     = at / job.refs();
      int r     = at % job.refs();
      int w0, w1, w2, w3;
      bit [128:0] beat;

      job.beats.delete();
      for (int i = 0; i < total; i++)
        job.beats.push_back(record_beat(job.in_tag, job.block, job.walk_x[i/job.refs()],
                                        job.walk_y[i/job.refs()], i % job.refs(),
                                        random_component(job.rx), random_component(job.ry),
                                        random_component(job.rx), random_component(job.ry), 0));
      job.beats.push_back(trailer_beat(job.in_tag, ST_DONE, total));
      if (code == 2 || code == 9) at = total;

      case (code)
        1: case ($urandom_range(2))
             0: begin
               beat = job.beats[at];
               beat[1:0] = $urandom_range(1) ? 2'd0 : 2'd3;
               job.beats[at] = beat;
             end
             1: job.beats[at][128] = 1;
             default: begin
               beat = trailer_beat(job.in_tag, $urandom_range(3), at);
               beat[128] = 0;
               job.beats.insert(at, beat);
             end
           endcase
        2: job.beats.insert(at, record_beat(job.in_tag, job.block, 0, 0, 0, 0, 0, 0, 0, 0));
        3: begin
          beat = record_beat(job.in_tag, (job.block + 1) % 4, job.walk_x[b], job.walk_y[b] + 8,
                             r, job.rx + 1, 0, 0, 0, 0);
          job.beats[at] = beat;
        end
        4: begin
          int bx = job.walk_x[b] + ($urandom_range(1) ? job.size() : 0);
          int by = bx == job.walk_x[b] ? job.walk_y[b] + 8 : job.walk_y[b];
          job.beats[at] = record_beat(job.in_tag, job.block, bx, by, 1 - r, 0, job.ry + 1, 0, 0,
                                      0);
        end
        5: job.beats[at] = record_beat(job.in_tag, job.block, job.walk_x[b], job.walk_y[b],
                                       job.two_ref ? 1 - r : 1, 0, 0, job.rx + 1, 0, 0);
        6: job.beats[at] = record_beat(job.in_tag, job.block, job.walk_x[b], job.walk_y[b], r,
                                       $urandom_range(1) ? job.rx + 1 : -job.rx - 1, 0,
                                       0, -job.ry - 1, 0);
        7: job.beats[at] = record_beat(job.in_tag, job.block, job.walk_x[b], job.walk_y[b], r,
                                       job.rx, -job.ry, 0,
                                       $urandom_range(1) ? job.ry + 1 : -job.ry - 1, 0);
        8: job.beats.insert(at, trailer_beat(job.in_tag, ST_DONE, at));
        9: job.beats[at] = trailer_beat(job.in_tag, ST_DONE,
                                        $urandom_range(1) ? total + 1 : total - 1);
        10: job.beats.insert(at, trailer_beat(job.in_tag, ST_ERROR, at));
        11: job.beats.insert(at, trailer_beat(job.in_tag, ST_ABORTED, at));
        default: fail($sformatf("no fault for check code %0d", code));
      endcase
      return at;
    endfunction

    // Each check code fails a job with two jobs queued behind it. The
    // queued jobs are flushed, and their beats wait at the source until a
    // later job drops them by tag.
    task test_codes();
      string text  = "1_2_3_4_5_6_7_8_9_10_11";
      int    codes[$];
      int    value = 0;

      void'($value$plusargs("codes=%s", text));
      for (int i = 0; i <= text.len(); i++)
        if (i == text.len() || text[i] == "_") begin
          codes.push_back(value);
          value = 0;
        end else value = value * 10 + (text[i] - "0");

      foreach (codes[c]) begin
        kme_frac_job failing = new_job($sformatf("code_%0d", codes[c]), 128, 64,
                                       $urandom_range(2), $urandom_range(1), $urandom_range(1));
        kme_frac_job queued[2];
        int          index, at;

        use_synth(failing, KME_FRAC_SYN_NOISE, 10 + c, 20 + c);
        failing.feed    = FEED_CUSTOM;
        failing.allowed = ALLOW_ERROR;
        prepare(failing);
        at    = $urandom_range(failing.blocks() * failing.refs() - 1, 0);
        index = faulty_stream(failing, codes[c], at);
        foreach (queued[q]) begin
          queued[q] = new_job($sformatf("code_%0d_queued_%0d", codes[c], q), 64, 64, 1, 0, 0);
          use_synth(queued[q], KME_FRAC_SYN_GRADIENT, q, q + 3);
          queued[q].feed = FEED_RANDOM;
          queued[q].allowed = ALLOW_FLUSHED;
          queued[q].flush_expected = 1;
          prepare(queued[q]);
        end
        src.hold = 1;
        run_job(failing);
        foreach (queued[q]) run_job(queued[q]);
        reg_expect(`KME_REG_STATUS, 5, "two jobs queued behind the failing one");
        src.hold = 0;
        wait_jobs();
        if (failing.model_code != codes[c] || failing.model_index != index)
          fail($sformatf("%s: the model fails code %0d at beat %0d, the stream was built for code %0d at %0d",
                         failing.name, failing.model_code, failing.model_index, codes[c], index));
        check_error(failing.name, SRC_INPUT, 0, codes[c], index, failing.tag);
        note($sformatf("%s: %0d records before the failure at input beat %0d", failing.name,
                       failing.records.size(), index));
        check_end("input check code", 0);
      end

      // A clean job drops what is left at the source
      begin
        kme_frac_job clean = new_job("codes_clean", 128, 64, 1, 1, 0);
        use_synth(clean, KME_FRAC_SYN_NOISE, 5, 6);
        clean.feed = FEED_RANDOM;
        prepare(clean);
        run_job(clean);
        check_end("clean job after the failures");
        if (clean.model_dropped == 0) fail("no beat of the failed jobs was dropped");
      end
    endtask

    // Beats of other tags before, inside and after a job
    function bit [128:0] stranger(int tag, int kind = -1);
      case (kind >= 0 ? kind : $urandom_range(3))
        0:       return trailer_beat(tag, $urandom_range(3), $urandom);
        1:       return {1'b0, 96'($urandom), 16'(tag), 16'($urandom)};
        default: return record_beat(tag, $urandom_range(3), 8 * $urandom_range(100),
                                    8 * $urandom_range(100), $urandom_range(1),
                                    $urandom_range(255), $urandom_range(255), $urandom_range(255),
                                    $urandom_range(127), 0);
      endcase
    endfunction

    task test_tags();
      kme_frac_job first  = new_job("tags_first", 192, 128, 1, 1, 0);
      kme_frac_job second = new_job("tags_second", 128, 64, 2, 0, 1);
      int          leading, mixed, trailing;

      use_synth(first, KME_FRAC_SYN_NOISE, 31, 32);
      use_synth(second, KME_FRAC_SYN_GRADIENT, 3, 9);
      first.feed  = FEED_RANDOM;
      second.feed = FEED_RANDOM;
      prepare(first);
      prepare(second);

      leading = $urandom_range(12, 3);
      mixed = $urandom_range(40, 10);
      trailing  = $urandom_range(12, 3);
      for (int i = 0; i < leading; i++) src.queue.push_back(stranger(first.in_tag ^ (i + 1)));
      for (int i = 0; i < mixed; i++)
        first.beats.insert($urandom_range(first.beats.size() - 1),
                           stranger(second.in_tag ^ ($urandom_range(1) ? 0 : 'h100)));
      for (int i = 0; i < trailing; i++) first.beats.push_back(stranger(first.in_tag ^ 'h8000));

      // With +tags_edges, one stranger of each kind comes right before the
      // first job's trailer and right after it
      if ($test$plusargs("tags_edges"))
        for (int kind = 0; kind < 3; kind++) begin
          bit [128:0] ahead  = stranger(second.in_tag ^ 'h40, kind);
          bit [128:0] behind = stranger(first.in_tag ^ 'h4000, kind);
          if (kind == 1) begin
            ahead[1:0]  = 2'd3;
            behind[1:0] = 2'd0;
          end
          first.beats.insert(first.beats.size() - trailing - 1, ahead);
          first.beats.insert(first.beats.size() - trailing, behind);
          mixed++;
          trailing++;
        end

      // Strangers wait at the source while no job runs
      tick(200);
      if (src.taken != 0) fail("input beats taken while no job runs");
      run_job(first);
      check_end("other tags inside a job");
      if (first.model_dropped != leading + mixed)
        fail($sformatf("%s: model dropped %0d, %0d strangers came before the trailer", first.name,
                       first.model_dropped, leading + mixed));

      tick(200);
      if (src.queue.size() != trailing)
        fail($sformatf("%0d beats left at the source, %0d expected", src.queue.size(), trailing));
      run_job(second);
      check_end("other tags before a job");
      if (second.model_dropped != trailing)
        fail($sformatf("%s: model dropped %0d, %0d strangers were waiting", second.name,
                       second.model_dropped, trailing));
    endtask

    // Integer trailers of each status
    task test_trailers();
      kme_frac_job job;
      kme_frac_job queued;
      kme_frac_job behind;
      int          statuses[3] = '{ST_ERROR, ST_ABORTED, ST_FLUSHED};

      foreach (statuses[s]) begin
        int at;
        job = new_job($sformatf("trailer_%s", status_name(statuses[s])), 192, 128, 1, 1, s % 2);
        use_synth(job, KME_FRAC_SYN_NOISE, 40 + s, 50 + s);
        job.feed = FEED_RANDOM;
        prepare(job);
        at = $urandom_range(job.blocks() * 2 - 1, 5);
        while (job.beats.size() > at) void'(job.beats.pop_back());
        job.beats.push_back(trailer_beat(job.in_tag, statuses[s], at));
        job.allowed = 1 << (statuses[s] == ST_FLUSHED ? ST_FLUSHED : ST_ERROR);

        queued = new_job($sformatf("trailer_%s_queued", status_name(statuses[s])), 128, 64, 0, 0,
                         0);
        use_synth(queued, KME_FRAC_SYN_GRADIENT, s, 2 + s);
        queued.feed = FEED_RANDOM;
        if (statuses[s] != ST_FLUSHED) begin
          queued.allowed        = ALLOW_FLUSHED;
          queued.flush_expected = 1;
        end
        prepare(queued);

        src.hold = 1;
        run_job(job);
        run_job(queued);
        src.hold = 0;
        wait_jobs();
        if (statuses[s] != ST_FLUSHED) begin
          check_error(job.name, SRC_INPUT, 0, statuses[s] == ST_ERROR ? 10 : 11, at, job.tag);
          check_end("integer trailer", 0);
        end else begin
          if (queued.status != ST_DONE) fail("the job queued behind a flushed input did not run");
          check_end("integer trailer flushed", 0);
        end
      end

      behind = new_job("trailer_done", 192, 128, 0, 1, 1);
      use_synth(behind, KME_FRAC_SYN_NOISE, 60, 61);
      behind.feed = FEED_RANDOM;
      prepare(behind);
      run_job(behind);
      check_end("integer trailer done");
    endtask

    // SLVERR on one burst of a chosen source in mid-picture
    task test_slverr();
      kme_frac_job job = new_job("slverr", 352, 288, 1, 1, ten_bit);
      kme_frac_job queued = new_job("slverr_queued", 128, 64, 1, 0, 0);
      kme_frac_job next_job = new_job("slverr_after", 192, 128, 2, 1, 0);

      use_file(job, "mandelbrot", 2, 1, 0);
      use_synth(queued, KME_FRAC_SYN_NOISE, 1, 2);
      use_synth(next_job, KME_FRAC_SYN_NOISE, 3, 4);
      queued.feed = FEED_RANDOM;
      next_job.feed  = FEED_RANDOM;
      queued.allowed        = ALLOW_FLUSHED;
      queued.flush_expected = 1;
      job.allowed    = ALLOW_ERROR;
      job.read_error = 1;
      prepare(job);
      prepare(queued);
      prepare(next_job);

      memory.slverr_count = 0;
      memory.slverr_sent  = 0;
      src.hold = 1;
      run_job(job);
      run_job(queued);
      src.hold = 0;
      wait_jobs();
      if (!loopback && !memory.slverr_sent) fail("the chosen burst was never read");
      check_error(job.name, memory.slverr_area, 2, 0, memory.slverr_addr, job.tag);
      note($sformatf("%s: read error at %h, source %0d, after %0d records", job.name,
                     memory.slverr_addr, memory.slverr_area, job.records.size()));
      check_end("read error", 0);
      memory.slverr_burst = 0;

      run_job(next_job);
      check_end("job after the read error");
    endtask

    // A read error whose R handshake falls in a planned cycle t, with one
    // event placed against it: a record with the wrong BLOCK at t (input), a
    // flushed input trailer at t (flush), an abort accepted at t+1 (abort), a
    // submit accepted at t (submit), or nothing, so that the input stays open
    // (ready). Every R beat is held until the failing one is released alone,
    // so the R and input ports are ready in cycle t.
    task test_errlat();
      string       event_name = "ready";
      kme_frac_job job;
      kme_frac_job queued;
      int          taken = 4;
      int          irq_extra = 0;
      longint      plan;

      void'($value$plusargs("errlat=%s", event_name));
      job = new_job({"errlat_", event_name}, 128, 64, 1, 0, 0);
      use_synth(job, KME_FRAC_SYN_NOISE, 44, 45);
      job.feed       = FEED_RANDOM;
      job.allowed    = ALLOW_ERROR;
      job.read_error = 1;
      prepare(job);
      queued = new_job({"errlat_", event_name, "_queued"}, 64, 64, 1, 0, 0);
      use_synth(queued, KME_FRAC_SYN_GRADIENT, 46, 47);
      queued.feed = FEED_RANDOM;
      prepare(queued);

      memory.arm_read_error(1, -1, 0);
      memory.r_hold = 1;
      write_job(job);
      submit(job);
      for (int i = 0; i < taken; i++) src.queue.push_back(job.beats[i]);
      if (event_name == "flush") begin
        queued.allowed        = ALLOW_FLUSHED;
        queued.flush_expected = 1;
        write_job(queued);
        submit(queued);
      end
      if (event_name == "submit") write_job(queued);
      while (!memory.slverr_sent || src.queue.size() != 0 || src.tvalid === 1) tick();
      tick(50);

      // The failing beat is shown in cycle plan, so its handshake and the
      // placed beat's are at edge plan + 1
      @(negedge ctl.clk);
      if (src.tready !== 1 || src.tvalid !== 0)
        fail($sformatf(
             "input not open and idle before the planned cycle: tready %b tvalid %b",
             src.tready,
             src.tvalid
             ));
      plan = ctl.cycle + 2;
      memory.slverr_release = plan;
      case (event_name)
        "input": begin
          src.place_beat = record_beat(
              job.in_tag,
              (job.block + 1) % 4,
              job.walk_x[taken],
              job.walk_y[taken],
              0,
              0,
              0,
              0,
              0,
              0
          );
          src.place_at = plan;
        end
        "flush": begin
          src.place_beat = trailer_beat(job.in_tag, ST_FLUSHED, taken);
          src.place_at   = plan;
        end
        "submit": begin
          tick(2);
          sb.add(queued, cycle());
          reg_write(`KME_REG_CTRL, 1 << `KME_CTRL_SUBMIT, 0);
          feed(queued);
        end
        "abort": begin
          tick(3);
          abort(0);
          irq_extra = IRQ_ABORTED;
        end
        "ready": ;
        default: fail($sformatf("unknown errlat event '%s'", event_name));
      endcase

      while (error_edge < 0) tick();
      tick(4);
      memory.r_hold = 0;
      if (error_edge != plan + 1)
        fail($sformatf("the failing R beat was taken at edge %0d, planned %0d", error_edge, plan + 1
             ));
      if ((event_name == "input" || event_name == "flush") && src.place_taken != plan + 1)
        fail($sformatf(
             "the placed beat was taken at edge %0d, planned %0d", src.place_taken, plan + 1));
      if (event_name == "submit" && (ctrl_aw_edge != plan + 1 || w_edge != plan + 1))
        fail($sformatf(
             "submit accepted at edges %0d and %0d, planned %0d", ctrl_aw_edge, w_edge, plan + 1));
      if (event_name == "abort" && (ctrl_aw_edge != plan + 2 || w_edge != plan + 2))
        fail($sformatf(
             "abort accepted at edges %0d and %0d, planned %0d", ctrl_aw_edge, w_edge, plan + 2));
      note($sformatf(
           "read error of source %0d at %h taken at edge %0d with event %s",
           memory.slverr_area,
           memory.slverr_addr,
           error_edge,
           event_name
           ));

      wait_jobs();
      check_error(job.name, memory.slverr_area, 2, 0, memory.slverr_addr, job.tag);
      if (event_name == "submit" && queued.status != ST_DONE)
        fail("the job submitted with the read error did not run after the drain");
      check_end({"read error with event ", event_name}, irq_extra);
    endtask

    // One small job while the sink holds m_axis_tready low (+ready_hold) or
    // the memory holds every R beat (+r_hold) from the start
    task test_hold();
      kme_frac_job job = new_job("hold", 64, 64, 1, 0, 0);

      use_synth(job, KME_FRAC_SYN_NOISE, 52, 53);
      job.feed = FEED_RANDOM;
      prepare(job);
      run_job(job);
      check_end("held stream");
    endtask

    // Abort in mid-traffic with two jobs queued
    task test_abort();
      kme_frac_job job = new_job("abort", 352, 288, 1, 1, 0);
      kme_frac_job queued[2];
      kme_frac_job next_job = new_job("abort_after", 192, 128, 0, 1, 1);
      int          wait_for;

      use_file(job, "testsrc2", 2, 1, 0);
      job.allowed = ALLOW_ABORTED;
      prepare(job);
      foreach (queued[q]) begin
        queued[q] = new_job($sformatf("abort_queued_%0d", q), 64, 64, 0, 1, 0);
        use_synth(queued[q], KME_FRAC_SYN_NOISE, q, q + 1);
        queued[q].feed           = FEED_RANDOM;
        queued[q].allowed        = ALLOW_FLUSHED;
        queued[q].flush_expected = 1;
        prepare(queued[q]);
      end
      use_synth(next_job, KME_FRAC_SYN_GRADIENT, 7, 19);
      next_job.feed = FEED_RANDOM;
      prepare(next_job);

      run_job(job);
      foreach (queued[q]) run_job(queued[q]);
      wait_for = $urandom_range(3 * job.blocks() * 6 / 10, 3 * job.blocks() / 10);
      wait_records(job, wait_for);
      abort();
      note($sformatf("abort after %0d records of %0d", job.records.size(), 3 * job.blocks()));
      wait_jobs();
      check_end("abort", IRQ_ABORTED);

      run_job(next_job);
      check_end("job after the abort");
    endtask

    // Reset in mid-traffic, accesses in the first cycle after it, then a job
    task test_reset();
      kme_frac_job lost  = new_job("reset_lost", 352, 288, 1, 1, 0);
      kme_frac_job clean = new_job("reset_clean", 192, 128, 2, 1, 1);
      logic [31:0] id_value;
      longint      released;

      use_file(lost, "testsrc2", 2, 1, 0);
      use_synth(clean, KME_FRAC_SYN_NOISE, 12, 13);
      clean.feed = FEED_RANDOM;
      prepare(lost);
      prepare(clean);
      run_job(lost);
      wait_records(lost, 150);
      note($sformatf("reset after %0d records of %s with %0d reads in flight",
                     lost.records.size(), lost.name, memory.in_flight));
      reset_dut(1);

      released = cycle();
      fork
        reg_read(`KME_REG_ID, id_value, 0);
        reg_write(`KME_REG_IRQ_ENABLE, IRQ_ALL, 0);
      join
      if (id_value !== `KME_FRAC_ID_VALUE)
        fail($sformatf("reset: ID read in the first cycle gives %h", id_value));
      if (axil.ar_cycle - released != 1 || axil.aw_cycle - released != 1 ||
          axil.w_cycle - released != 1)
        fail($sformatf("first accesses after reset: AR accepted %0d, AW %0d and W %0d cycles after release",
                       axil.ar_cycle - released, axil.aw_cycle - released,
                       axil.w_cycle - released));
      reg_expect(`KME_REG_IRQ_ENABLE, IRQ_ALL, "IRQ_ENABLE written in the first cycle");
      reg_write(`KME_REG_IRQ_ENABLE, 0);
      check_reset_values("after reset in mid-traffic");
      check_register_masks();
      reg_write(`KME_REG_IRQ_ENABLE, IRQ_ALL);

      run_job(clean);
      check_end("clean job after reset");
      if (clean.model_dropped == 0) fail("the remains of the lost job were not dropped");
    endtask

    // Reset in each phase of a job, with none, one or two jobs queued, each
    // followed by a clean job that drops what the lost jobs left at the source.
    // +reset_cycles holds reset low for more than one cycle.
    task test_reset_phases();
      string text = "start-refine-input_done-drain-trailer";

      // Phases named by +reset_phases, separated by '-'
      void'($value$plusargs("reset_phases=%s", text));
      for (int p = 0; p < 5; p++)
        if (has_word({"-", text, "-"}, {"-", reset_phase_name(p), "-"})) reset_in_phase(p);
    endtask

    function string reset_phase_name(int p);
      case (p)
        0:       return "start";
        1:       return "refine";
        2:       return "input_done";
        3:       return "drain";
        default: return "trailer";
      endcase
    endfunction

    function bit has_word(string text, string word);
      for (int i = 0; i + word.len() <= text.len(); i++)
        if (text.substr(i, i + word.len() - 1) == word) return 1;
      return 0;
    endfunction

    // Jobs queued behind the lost one: two, one, none, two, one
    task reset_in_phase(int p);
      string       phase = reset_phase_name(p);
      int          queued_count = p == 2 ? 0 : p == 1 || p == 4 ? 1 : 2;
      kme_frac_job lost = new_job($sformatf("reset_%s", phase), 192, 128, 1, p != 2, p % 2);
      kme_frac_job queued[$];
      kme_frac_job clean = new_job($sformatf("reset_%s_clean", phase), 128, 64, 0, 1, 0);
      int          total, ready_saved;
      int          reset_cycles = 1;

      void'($value$plusargs("reset_cycles=%d", reset_cycles));
      use_synth(lost, KME_FRAC_SYN_NOISE, 160 + p, 170 + p);
      lost.feed = FEED_RANDOM;
      prepare(lost);
      for (int q = 0; q < queued_count; q++) begin
        kme_frac_job job = new_job($sformatf("reset_%s_queued_%0d", phase, q), 64, 64, 1,
                                   0, 0);
        use_synth(job, KME_FRAC_SYN_GRADIENT, q, q + 5);
        job.feed = FEED_RANDOM;
        prepare(job);
        queued.push_back(job);
      end
      use_synth(clean, KME_FRAC_SYN_NOISE, 180 + p, 190 + p);
      clean.feed = FEED_RANDOM;
      prepare(clean);
      total = lost.blocks() * lost.per_block();

      if (p == 2 || p == 3) sink.pause = 1;
      run_job(lost);
      foreach (queued[q]) run_job(queued[q]);
      case (phase)
        "start":
          while (memory.in_flight == 0 && lost.records.size() == 0) tick();
        "refine":
          wait_records(lost, total / 3);
        "input_done":
          while (lost.taken.size() < lost.blocks() * lost.refs() ||
                 src.queue.size() > queued_beats(queued)) tick();
        "drain": begin
          while (lost.taken.size() < 20) tick();
          abort();
          tick(30);
        end
        default: begin
          // One record at a time, so that the sink is stopped when the
          // trailer comes
          ready_saved    = sink.ready_pct;
          sink.ready_pct = 100;
          while (lost.records.size() < total && lost.status < 0) begin
            sink.pause = 0;
            tick();
            sink.pause = 1;
            tick();
          end
          while (!(sink.tvalid === 1 && sink.tlast === 1) && lost.status < 0) tick();
          sink.ready_pct = ready_saved;
        end
      endcase
      if (lost.status >= 0)
        fail($sformatf("%s ended before the reset in phase %s", lost.name, phase));
      tick(3);
      note($sformatf("reset in phase %s after %0d records of %0d, %0d input records taken, %0d reads in flight, %0d jobs queued",
                     phase, lost.records.size(), total, lost.taken.size(),
                     memory.in_flight, queued.size()));
      reset_dut(reset_cycles);
      sink.pause = 0;
      tick(2);
      reg_expect(`KME_REG_STATUS, 0, "STATUS after the reset");
      reg_expect(`KME_REG_LAST_JOB, 0, "LAST_JOB after the reset");
      reg_write(`KME_REG_IRQ_ENABLE, IRQ_ALL);
      run_job(clean);
      check_end("clean job after a reset in mid-job");
    endtask

    function int queued_beats(kme_frac_job queued[$]);
      int beats = 0;
      foreach (queued[q]) beats += queued[q].beats.size();
      return beats;
    endfunction

    // A beat offered and withdrawn while no job runs, and while the running
    // job's input is closed after its trailer
    task test_withdraw_states();
      kme_frac_job job = new_job("withdraw_closed", 64, 64, 1, 0, 0);
      bit [128:0]  poison;

      use_synth(job, KME_FRAC_SYN_NOISE, 72, 73);
      job.feed = FEED_RANDOM;
      prepare(job);
      poison = record_beat(job.in_tag, 0, 0, 0, 0, 0, 0, 0, 0, 0);
      poison[1:0] = 2'd0;

      src.poison    = poison;
      src.poison_on = 1;
      tick(20);
      src.poison_on = 0;
      tick(5);

      sink.pause = 1;
      run_job(job);
      while (src.queue.size() != 0) tick();
      tick(10);
      if (job.status >= 0) fail("the job ended before the withdrawn beat");
      src.poison_on = 1;
      tick(20);
      src.poison_on = 0;
      tick(5);
      sink.pause = 0;
      check_end("withdrawn beats while idle and closed");
    endtask

    // A beat with the job's tag that would fail FORMAT is offered while the
    // input is full and withdrawn, as by a reset of the integer engine
    task test_withdraw();
      kme_frac_job job = new_job("withdraw", 192, 128, 0, 1, 0);
      bit [128:0]  poison;

      use_synth(job, KME_FRAC_SYN_NOISE, 70, 71);
      job.feed = FEED_RANDOM;
      prepare(job);
      poison = record_beat(job.in_tag, 0, 0, 0, 0, 0, 0, 0, 0, 0);
      poison[1:0] = 2'd0;
      sink.pause = 1;
      run_job(job);
      while (src.taken < 100 || src.low_run < 100 || src.queue.size() == 0) tick();
      note($sformatf("input stalled after %0d beats, offering a beat to withdraw", src.taken));
      src.poison    = poison;
      src.poison_on = 1;
      tick(20);
      src.poison_on = 0;
      tick(5);
      sink.pause = 0;
      check_end("withdrawn beat");
    endtask

    // From a random initial state: reset values, then a small job
    task test_random_init();
      kme_frac_job job = new_job("random_init", 192, 128, 1, 1, 1);

      use_synth(job, KME_FRAC_SYN_NOISE, 21, 22);
      job.feed = FEED_RANDOM;
      prepare(job);
      reg_write(`KME_REG_IRQ_ENABLE, 0);
      check_reset_values("reset from a random state");
      reg_write(`KME_REG_IRQ_ENABLE, IRQ_ALL);
      run_job(job);
      check_end("job from a random state");
    endtask

    // Two jobs queued, then a submit that overflows
    task test_queue();
      kme_frac_job queue[3];
      kme_frac_job extra = new_job("queue_overflow", 64, 64, 1, 0, 0);

      foreach (queue[i]) begin
        queue[i] = new_job($sformatf("queue_%0d", i), 128, 64, i, i != 1, i == 2);
        use_synth(queue[i], KME_FRAC_SYN_NOISE, 80 + i, 90 + i);
        queue[i].feed = FEED_RANDOM;
        prepare(queue[i]);
      end
      use_synth(extra, KME_FRAC_SYN_NOISE, 1, 1);
      extra.feed = FEED_RANDOM;
      prepare(extra);

      src.hold = 1;
      foreach (queue[i]) run_job(queue[i], i == 1);
      reg_expect(`KME_REG_STATUS, 5, "one job running and two queued");
      write_job(extra);
      submit(extra, 0);
      reg_expect(`KME_REG_IRQ_STATUS, IRQ_OVERFLOW, "overflow", IRQ_OVERFLOW);
      reg_expect(`KME_REG_STATUS, 5, "queue after the overflow");
      src.hold = 0;
      check_end("queue", IRQ_OVERFLOW);
      if (sb.trailers != 3) fail($sformatf("%0d trailers for three accepted jobs", sb.trailers));
    endtask

    // Each rule of the submit check, then the smallest legal job
    task test_submit();
      kme_frac_job legal = new_job("submit_smallest", 64, 64, 0, 0, 1);
      int          fields[$];
      int          values[$];
      string       names[$];

      reg_write(`KME_REG_IRQ_ENABLE, 0);
      check_reset_values("reset values");
      check_register_masks();
      reg_write(`KME_REG_IRQ_ENABLE, IRQ_ALL);

      use_synth(legal, KME_FRAC_SYN_NOISE, 5, 9);
      legal.feed  = FEED_RANDOM;
      legal.rx    = 8;
      legal.ry    = 8;
      legal.limit = 1;
      prepare(legal);

      // Register, value and name of each broken rule
      fields = '{`KME_REG_PIC_SIZE, `KME_REG_PIC_SIZE, `KME_REG_PIC_SIZE, `KME_REG_PIC_SIZE,
                 `KME_REG_PIC_SIZE, `KME_REG_RANGE, `KME_REG_RANGE, `KME_REG_RANGE,
                 `KME_REG_RANGE, `KME_REG_AXI_CFG, `KME_REG_AXI_CFG, `KME_REG_CUR_BASE_LO,
                 `KME_REG_REF0_BASE_LO, `KME_REG_REF1_BASE_LO, `KME_REG_PIC_PITCH,
                 `KME_REG_PIC_PITCH};
      values = '{64 << 16 | 56, 64 << 16 | 68, 64 << 16 | 4104, 63 << 16 | 64,
                 2305 << 16 | 64, 8 << 8 | 7, 8 << 8 | 65, 7 << 8 | 8, 33 << 8 | 8, 0, 33,
                 32'(legal.cur.base) + 64, 32'(legal.ref0.base) + 32, 'h40, 192, 0};
      names  = '{"width 56", "width 68", "width 4104", "height 63", "height 2305", "RX 7",
                 "RX 65", "RY 7", "RY 33", "read limit 0", "read limit 33", "CUR_BASE",
                 "REF0_BASE", "REF1_BASE with TWO_REF", "PIC_PITCH 192",
                 "PIC_PITCH 0, below two bytes a sample"};
      foreach (fields[i]) begin
        write_job(legal);
        if (names[i] == "REF1_BASE with TWO_REF")
          reg_write(`KME_REG_MODE, legal.mode_value() | 1 << `KME_MODE_TWO_REF);
        reg_write(fields[i], values[i]);
        submit(legal, 0);
        tick(4);
        reg_expect(`KME_REG_IRQ_STATUS, IRQ_CFG_ERR, {"submit check: ", names[i]});
        reg_expect(`KME_REG_STATUS, 0, {"no job after a failed submit: ", names[i]});
        reg_write(`KME_REG_IRQ_STATUS, IRQ_ALL);
      end
      if (sb.trailers != 0) fail("a trailer after failed submits");

      // REF1_BASE is not checked with one reference
      write_job(legal, 1);
      reg_write(`KME_REG_REF1_BASE_LO, 'h40);
      submit(legal);
      feed(legal);
      check_end("smallest legal job");
    endtask

    // -------------------------------------------------------------------------
    // Figures
    // -------------------------------------------------------------------------
    // Cycles per CTU over CTU rows 1 and 2, and read traffic against one
    // fetch per sample per CTU row
    task test_perf();
      kme_frac_job job = new_job($sformatf("perf_b%0d_%0dbit", 8 << block, ten_bit ? 10 : 8),
                                 3840, 256, block, 1, ten_bit);
      real         limit = block == 0 ? 10880.0 : 2720.0;
      real         per_ctu, traffic;

      use_file(job, generator, 2, 1, 0);
      prepare(job);
      run_job(job);
      check_end("throughput");
      per_ctu = sb.cycles_per_ctu(job);
      traffic = real'(job.read_bytes) / real'(job.region.ideal_bytes());
      $display("FIGURE %s cycles_per_ctu %.1f limit %.1f", job.name, per_ctu, limit);
      $display("FIGURE %s read_traffic %.4f limit 1.15 (%0d bytes, ideal %0d)", job.name, traffic,
               job.read_bytes, job.region.ideal_bytes());
      if (loopback) begin
        note("loopback has no cycle or traffic figures");
        return;
      end
      if (per_ctu < 0) fail("no cycle count over CTU rows 1 and 2");
      if (per_ctu > limit)
        fail($sformatf("%s: %.1f cycles per CTU, the limit is %.0f", job.name, per_ctu, limit));
      if (traffic > 1.15)
        fail($sformatf("%s: read traffic %.4f of the ideal, the limit is 1.15", job.name, traffic));
    endtask

    // Mean refined cost against the mean of the 49-point search over the
    // same records
    task test_quality();
      real         refined    = 0.0;
      real         exhaustive = 0.0;
      int          count      = 0;
      real         ratio;
      kme_frac_job queue[$];

      for (int f = 2; f < 2 + jobs; f++) begin
        kme_frac_job job = new_job($sformatf("quality_%s_%0d", generator, f), 352, 288, block,
                                   1, 0);
        use_file(job, generator, f, f - 1, f - 2);
        job.keep_quality = 1;
        prepare(job);
        queue.push_back(job);
      end
      foreach (queue[i]) begin
        run_job(queue[i]);
        check_end("quality");
        refined    += queue[i].refined_sum;
        exhaustive += queue[i].exhaustive_sum;
        count      += queue[i].quality_records;
      end
      if (count == 0 || exhaustive <= 0.0) fail("no uni record for the quality figure");
      ratio = refined / exhaustive;
      $display("FIGURE quality_%s mean_cost_ratio %.4f limit 1.02 (%0d uni records, mean %.1f against %.1f)",
               generator, ratio, count, refined / count, exhaustive / count);
      if (ratio > 1.02)
        fail($sformatf("quality %s: mean cost %.4f of the exhaustive mean, the limit is 1.02",
                       generator, ratio));
    endtask

    // =========================================================================
    // Entry
    // =========================================================================
    task run();
      ctl.rst_n <= 0;
      tick(5);
      ctl.rst_n <= 1;
      tick(2);
      if (!loopback) reg_write(`KME_REG_IRQ_ENABLE, IRQ_ALL);
      note($sformatf("test %s%s", test_name, loopback ? " in loopback" : ""));
      case (test_name)
        "exact":    test_exact();
        "random":   test_random();
        "limits":   test_limits();
        "flat":     test_flat();
        "white":    test_white();
        "peak":     test_peak();
        "codes":    test_codes();
        "tags":     test_tags();
        "trailers": test_trailers();
        "slverr":   test_slverr();
        "abort":    test_abort();
        "reset":    test_reset();
        "withdraw": test_withdraw();
        "withdraw_states": test_withdraw_states();
        "reset_phases": test_reset_phases();
        "ties":     test_ties();
        "queue":    test_queue();
        "random_init": test_random_init();
        "submit":   test_submit();
        "perf":     test_perf();
        "quality":  test_quality();
        "errlat":   test_errlat();
        "hold":     test_hold();
        default:    fail($sformatf("unknown test '%s'", test_name));
      endcase
      note($sformatf("%0d trailers, %0d records, %0d input beats taken", sb.trailers, sb.records,
                     sb.inputs));
    endtask
  endclass

endpackage
