// =============================================================================
// kme_la_tb_tests.sv : scenarios of the lookahead testbench
// =============================================================================
`include "kme_la_defs.vh"

package kme_la_tb_tests_pkg;
  import kme_tb_pkg::*;
  import kme_tb_env_pkg::*;
  import kme_la_tb_pkg::*;

  class kme_la_tb_tests;
    virtual kme_tb_ctl    ctl;
    virtual kme_la_tb_mem mem;
    kme_tb_axil_driver    axil;
    kme_la_memory         memory;
    kme_la_scoreboard     sb;

    string                test_name      = "chain";
    string                input_dir      = "build/inputs";
    string                generator      = "testsrc2";
    string                size           = "cif";
    string                kind           = "";
    bit                   ten_bit;
    int                   jobs           = 4;
    int                   read_limit     = 32;
    int                   write_limit    = 32;
    int                   next_tag       = 'h1A51;
    longint unsigned      next_base      = 64'h00_FFF8_0000;
    int                   irq_all;
    int                   cur_offset     = -1;
    int                   pitch_extra    = -1;
    bit                   random_params;
    bit                   two_refs;

    function new(virtual kme_tb_ctl ctl_in, virtual kme_tb_axil axil_in,
                 virtual kme_la_tb_mem mem_in);
      ctl    = ctl_in;
      mem    = mem_in;
      axil   = new(axil_in);
      memory = new();
      sb     = new(memory);
      void'($value$plusargs("test=%s", test_name));
      void'($value$plusargs("input_dir=%s", input_dir));
      void'($value$plusargs("gen=%s", generator));
      void'($value$plusargs("size=%s", size));
      void'($value$plusargs("kind=%s", kind));
      void'($value$plusargs("jobs=%d", jobs));
      void'($value$plusargs("read_limit=%d", read_limit));
      void'($value$plusargs("write_limit=%d", write_limit));
      void'($value$plusargs("cur_offset=%d", cur_offset));
      ten_bit       = $test$plusargs("ten_bit");
      random_params = $test$plusargs("random_params");
      two_refs      = $test$plusargs("two_refs");
      irq_all       = header("KME_LA_IRQ_ALL_MASK");
    endfunction

    task tick(int cycles = 1);
      repeat (cycles) @(posedge ctl.clk);
    endtask

    function longint cycle();
      return ctl.cycle;
    endfunction

    // -------------------------------------------------------------------------
    // Register access
    // -------------------------------------------------------------------------
    task reg_write(string name, logic [31:0] data, int gap = -1);
      axil.write(reg_addr(name), data, 4'hF, gap);
    endtask

    task reg_read(string name, output logic [31:0] data, input int gap = -1);
      axil.read(reg_addr(name), data, gap);
    endtask

    task reg_expect(string name, logic [31:0] expected, string what, logic [31:0] mask = '1);
      logic [31:0] value;
      reg_read(name, value);
      if ((value & mask) !== (expected & mask))
        fail($sformatf(
             "%s: %s reads %08h, expected %08h (mask %08h)", what, name, value, expected, mask));
    endtask

    task write_address(string name, longint unsigned address);
      reg_write({name, "_LO"}, address[31:0]);
      reg_write({name, "_HI"}, {24'd0, address[39:32]});
    endtask

    task program_job(kme_la_job job);
      write_address("CUR_BASE", job.cur_base);
      write_address("REF0_BASE", job.ref_base[0]);
      write_address("REF1_BASE", job.ref_base[1]);
      write_address("OUT_BASE", job.out_base);
      write_address("MAP_BASE", job.map_base);
      write_address("SUM_ADDR", job.sum_addr);
      reg_write("PIC_PITCH", job.pic_pitch);
      reg_write("REF_PITCH", job.ref_pitch);
      reg_write("OUT_PITCH", job.out_pitch);
      reg_write("MAP_PITCH", job.map_pitch);
      reg_write("PIC_SIZE", job.width << header("KME_LA_PS_WIDTH_SHIFT") | job.height << header(
                "KME_LA_PS_HEIGHT_SHIFT"));
      reg_write("MODE", job.mode_value());
      reg_write("RANGE", job.rx << header("KME_LA_RANGE_RX_SHIFT") | job.ry << header(
                "KME_LA_RANGE_RY_SHIFT"));
      reg_write("SEARCH", job.cap << header("KME_LA_SEARCH_CAP_SHIFT"));
      reg_write("EARLY", job.early);
      reg_write("TAG", job.tag);
      reg_write("AXI_CFG", job.read_limit << header("KME_LA_AXI_CFG_RD_LIMIT_SHIFT"
                ) | job.write_limit << header("KME_LA_AXI_CFG_WR_LIMIT_SHIFT"));
      for (int i = 0; i < 32; i++)
        axil.write(reg_addr("COST_BASE") + 12'(4 * i), job.cost[2*i] | job.cost[2*i+1] << header(
                   "KME_LA_COST_ODD_SHIFT"));
    endtask

    task submit_raw();
      reg_write("CTRL", header("KME_LA_CTRL_SUBMIT_MASK"));
    endtask

    // Waits for room in the queue, programs and submits a job that must pass
    task submit(kme_la_job job);
      logic [31:0] value;
      while (sb.pending() >= 3) tick();
      do reg_read("STATUS", value); while (field_get(value, "KME_LA_STS_QUEUE") >= 2);
      program_job(job);
      sb.add(job, cycle());
      submit_raw();
      reg_read("IRQ_STATUS", value);
      if (value & (header("KME_LA_IRQ_CFG_ERR_MASK") | header("KME_LA_IRQ_OVERFLOW_MASK")))
        fail($sformatf("%s: submit refused, IRQ_STATUS %h", job.describe(), value));
      note($sformatf("submitted %s", job.describe()));
    endtask

    // Software sees the end of the last job once STATUS reads idle
    task wait_status_idle();
      logic [31:0] value;
      do reg_read("STATUS", value); while (value != 0);
    endtask

    task wait_idle(longint limit = 50_000_000);
      longint start = cycle();
      while (sb.pending() != 0) begin
        tick();
        if (cycle() - start > limit) fail("jobs did not end");
      end
    endtask

    // A DONE that is not waited for means the event meant to stop the job
    // never happened
    task wait_irq(string bit_name);
      logic [31:0] value;
      int mask = header({"KME_LA_IRQ_", bit_name, "_MASK"});
      do begin
        tick(20);
        reg_read("IRQ_STATUS", value);
        if (bit_name != "DONE" && (value & header("KME_LA_IRQ_DONE_MASK")) && !(value & mask))
          fail($sformatf("IRQ_STATUS %h: a job was done while %s was awaited", value, bit_name));
      end while (!(value & mask));
    endtask

    task clear_irq();
      reg_write("IRQ_STATUS", irq_all);
    endtask

    task expect_last(kme_la_job job, int status, string what);
      reg_expect("LAST_JOB", header("KME_LA_LJ_VALID_MASK") | status << header(
                 "KME_LA_LJ_STATUS_SHIFT") | job.tag, what);
    endtask

    // The RESULT registers hold the summary of the last job done
    task expect_result(kme_la_job job, string what);
      for (int i = 0; i < 8; i++)
        axil_expect(reg_addr("RESULT_BASE") + 12'(4 * i), job.summary[32*i+:32], $sformatf(
                    "%s: RESULT[%0d]", what, i));
    endtask

    task axil_expect(logic [11:0] addr, logic [31:0] expected, string what);
      logic [31:0] value;
      axil.read(addr, value);
      if (value !== expected)
        fail($sformatf("%s reads %08h, expected %08h", what, value, expected));
    endtask

    // Nothing of the ended job may still be open
    function void check_quiet(string what);
      if (memory.in_flight != 0 || memory.writes_open != 0)
        fail($sformatf(
             "%s: %0d reads and %0d writes still open after the job ended",
             what,
             memory.in_flight,
             memory.writes_open
             ));
    endfunction

    // -------------------------------------------------------------------------
    // Jobs and pictures
    // -------------------------------------------------------------------------
    function longint unsigned allocate(longint unsigned bytes, longint unsigned align = 128);
      longint unsigned base = (next_base + align - 1) / align * align;
      next_base = base + bytes + 128 * $urandom_range(40, 1);
      return base;
    endfunction

    function int pitch_of(int row_bytes);
      return 128 * (ceil_div(row_bytes, 128) + ($urandom_range(3) == 0 ? $urandom_range(2, 1) : 0));
    endfunction

    // Lowres pictures share one pitch, because REF_PITCH serves both
    // references
    function int out_pitch_of(int row_bytes);
      if (pitch_extra < 0) pitch_extra = $urandom_range(2);
      return 128 * (ceil_div(row_bytes, 128) + pitch_extra);
    endfunction

    function void random_costs(kme_la_job job);
      job.cost[0] = $urandom_range(6);
      for (int i = 1; i < 64; i++) job.cost[i] = job.cost[i-1] + $urandom_range(8);
    endfunction

    function kme_la_job new_job(string name, kme_la_picture picture, int refs,
                                kme_la_job ref0 = null, kme_la_job ref1 = null);
      kme_la_job job = new(name);
      job.tag         = next_tag;
      next_tag        = (next_tag * 37 + 11) & 'hFFFF;
      job.cur         = picture;
      job.width       = picture.width;
      job.height      = picture.height;
      job.ten_bit     = ten_bit;
      job.high_bits   = ten_bit;
      job.refs        = refs;
      job.read_limit  = read_limit;
      job.write_limit = write_limit;
      random_costs(job);
      if (random_params) begin
        job.rx          = $urandom_range(64, 8);
        job.ry          = $urandom_range(32, 8);
        job.cap         = $urandom_range(32, 1);
        job.early       = $urandom_range(3) == 0 ? $urandom_range(3000) : 0;
        job.spatial     = $urandom_range(1);
        job.read_limit  = $urandom_range(32, 1);
        job.write_limit = $urandom_range(32, 1);
      end
      job.ref_job[0] = ref0;
      job.ref_job[1] = ref1;
      job.pic_pitch  = pitch_of(job.width * job.bytes());
      job.cur_base   = allocate(longint'(job.pic_pitch) * job.height);

      // Rows that start short of a 4 KB page and run across it
      if (cur_offset >= 0) begin
        job.pic_pitch = 128 * ceil_div(job.width * job.bytes(), 128);
        job.cur_base  = allocate(longint'(job.pic_pitch) * job.height + 8192, 4096) + cur_offset;
      end
      job.out_pitch = out_pitch_of(job.low_width() * job.bytes());
      job.out_base  = allocate(longint'(job.out_pitch) * job.low_height());
      job.map_pitch = pitch_of(16 * job.columns());
      job.map_base  = allocate(longint'(job.map_pitch) * job.rows());
      job.sum_addr  = allocate(128) + 32 * $urandom_range(3);
      job.ref_pitch = out_pitch_of(job.low_width() * job.bytes());
      for (int r = 0; r < 2; r++) begin
        kme_la_job source = r == 0 ? ref0 : ref1;
        job.ref_base[r] = 0;
        if (r < refs && source != null) job.ref_base[r] = source.out_base;
        else if (r < refs) job.ref_base[r] = allocate(longint'(job.ref_pitch) * job.low_height());
      end
      return job;
    endfunction

    // A lowres reference made by the model from a full-resolution picture
    function void preload_reference(kme_la_job job, int r, kme_la_picture picture);
      kme_la_job source = new("reference");
      source.cur     = picture;
      source.width   = picture.width;
      source.height  = picture.height;
      source.ten_bit = job.ten_bit;
      source.refs    = 0;
      expect_la_job(source);
      job.ref_low[r] = source.low;
      job.ref_job[r] = null;
    endfunction

    function void picture_size(output int width, output int height);
      case (size)
        "tiny": begin
          width  = 128;
          height = 128;
        end
        "wide": begin
          width  = 1928;
          height = 128;
        end
        "odd": begin
          width  = 352;
          height = 261;
        end
        "edges": begin
          width  = 264;
          height = 200;
        end
        "hd": begin
          width  = 1280;
          height = 720;
        end
        "perf": begin
          width  = 3840;
          height = 512;
        end
        default: begin
          width  = 352;
          height = 288;
        end
      endcase
    endfunction

    // Frame i of the chain: a clip frame with a pan, or a generated picture
    function kme_la_picture frame_picture(int index);
      int width, height;
      int max_value = ten_bit ? 1023 : 255;
      picture_size(width, height);
      case (generator)
        "flat":   return flat_picture(width, height, ten_bit ? 600 : 150);
        "white":  return flat_picture(width, height, max_value);
        "noise":  return noise_picture(width, height, 7 + index, max_value);
        "smooth": return noise_picture(width, height, 7, max_value, 5 * index, 3 * index, 1);
        default: begin
          string file_size = size == "perf" ? "3840x512" : size == "wide" ? "1928x128" :
                             size == "hd" ? "1280x720" : "352x288";
          int file_width = size == "perf" ? 3840 : size == "wide" ? 1928 : size == "hd" ? 1280 : 352;
          int file_height = size == "perf" ? 512 : size == "wide" ? 128 : size == "hd" ? 720 : 288;
          return clip_picture(
              $sformatf(
                  "%s/%s_%s_%0d.raw", input_dir, generator, file_size, ten_bit ? 10 : 8
              ),
              file_width,
              file_height,
              index % 3,
              width,
              height,
              ten_bit,
              2 * index,
              index
          );
        end
      endcase
    endfunction

    // Chain: job i has min(i, 2) references, the lowres outputs of jobs
    // i - 1 and i - 2
    function void make_chain(output kme_la_job chain[$], input int count, input string stem,
                             input int first_refs = 0);
      chain.delete();
      for (int i = 0; i < count; i++) begin
        int refs = i + first_refs < 2 ? i + first_refs : 2;
        kme_la_job ref0 = refs >= 1 && i >= 1 ? chain[i-1] : null;
        kme_la_job ref1 = refs >= 2 && i >= 2 ? chain[i-2] : null;
        kme_la_job job = new_job($sformatf("%s_%0d", stem, i), frame_picture(i), refs, ref0, ref1);
        for (int r = 0; r < refs; r++)
        if (job.ref_job[r] == null) preload_reference(job, r, frame_picture(i + 5 + r));
        if (i % 3 == 2 && !random_params) job.spatial = 0;
        chain.push_back(job);
      end
    endfunction

    task run_chain(kme_la_job chain[$], string what);
      logic [31:0] value;
      foreach (chain[i]) submit(chain[i]);
      wait_idle();
      wait_status_idle();
      expect_last(chain[chain.size()-1], ST_DONE, what);
      expect_result(chain[chain.size()-1], what);
      reg_read("IRQ_STATUS", value);
      if (value != header("KME_LA_IRQ_DONE_MASK"))
        fail($sformatf("%s: IRQ_STATUS %h after jobs done", what, value));
      reg_expect("STATUS", 0, {what, ": STATUS after the jobs"});
      clear_irq();
    endtask

    // -------------------------------------------------------------------------
    // Scenarios
    // -------------------------------------------------------------------------
    task test_chain();
      kme_la_job chain[$];
      make_chain(chain, jobs, $sformatf("%s_%s", size, generator));
      run_chain(chain, "chain");
    endtask

    // Two references preloaded, then cycles per lowres CTU over the interior
    // CTU rows and the traffic against the ideal
    task test_perf();
      kme_la_job job;
      real per_ctu, read_ratio;
      int rows;
      longint unsigned strobed;
      job = new_job("perf", frame_picture(2), 2);
      preload_reference(job, 0, frame_picture(1));
      preload_reference(job, 1, frame_picture(0));
      job.ref_base[0] = allocate(longint'(job.ref_pitch) * job.low_height());
      job.ref_base[1] = allocate(longint'(job.ref_pitch) * job.low_height());
      job.rx = 64;
      job.ry = 32;
      job.cap = 16;
      submit(job);
      wait_idle();
      rows = job.ctu_rows();
      if (rows < 3) fail("the throughput picture needs three lowres CTU rows");
      per_ctu = real'(job.row_end[rows-2] - job.row_end[0]) / real'((rows - 2) * job.ctu_columns());
      read_ratio = real'(job.read_bytes) / real'(job.ideal_read_bytes());
      strobed = job.written_bytes;
      $display("FIGURE cycles_per_lowres_ctu %0.1f over lowres CTU rows 1 to %0d", per_ctu,
               rows - 2);
      $display("FIGURE read_traffic %0.4f (%0d bytes, ideal %0d)", read_ratio, job.read_bytes,
               job.ideal_read_bytes());
      $display("FIGURE write_bytes %0d in %0d beats, the sets hold %0d bytes", strobed,
               job.write_beats, job.set_bytes());
      $display("FIGURE job_cycles %0d", job.end_cycle - job.start_cycle);
      if (per_ctu > 10880.0)
        fail($sformatf("%0.1f cycles per lowres CTU, the target is 10,880", per_ctu));
      if (read_ratio > 1.15) fail($sformatf("read traffic %0.4f, the target is 1.15", read_ratio));
      if (strobed != job.set_bytes()) fail("write traffic differs from the write sets");
    endtask

    // A write error on one kind, then a job that must match the model
    task test_slverr_write();
      kme_la_job chain[$];
      kme_la_job victim, after;
      logic [31:0] value;
      int source = kind == "map" ? KIND_MAP : kind == "summary" ? KIND_SUMMARY : KIND_LOWRES;
      make_chain(chain, 3, "slverr_write");
      run_chain(chain[0:0], "first job");
      victim = chain[1];
      memory.wr_err_kind = source;
      memory.wr_err_burst = source == KIND_SUMMARY ? 1 : $urandom_range(20, 5);
      memory.wr_err_count = 0;
      reg_write("IRQ_ENABLE", irq_all);
      submit(victim);
      wait_irq("ERROR");
      check_quiet("write error");
      expect_last(victim, ST_ERROR, "write error");
      axil_expect(reg_addr("ERR_ADDR_LO"), memory.wr_err_addr[31:0], "ERR_ADDR_LO");
      axil_expect(reg_addr("ERR_ADDR_HI"), memory.wr_err_addr[39:32], "ERR_ADDR_HI");
      axil_expect(reg_addr("ERR_INFO"), victim.tag << header("KME_LA_EI_TAG_SHIFT") | 2 << header(
                  "KME_LA_EI_RESP_SHIFT") | source, "ERR_INFO");
      sb.end_head(ST_ERROR, cycle());
      if (source == KIND_SUMMARY) sb.compare_sets(victim);
      memory.wr_err_kind = -1;
      clear_irq();
      reg_write("IRQ_ENABLE", 0);

      // The next job reads the first job's output
      after = new_job("slverr_write_after", frame_picture(2), 1, chain[0]);
      run_chain('{after}, "job after the write error");
    endtask

    // A read error in mid-stripe of one source
    task test_slverr_read();
      kme_la_job chain[$];
      kme_la_job victim, after;
      int source = kind == "cur" ? 2 : kind == "ref1" ? 1 : 0;
      make_chain(chain, 3, "slverr_read");
      run_chain(chain[0:1], "first jobs");
      victim = chain[2];
      memory.rd_err_source = source;
      memory.rd_err_burst = source == 2 ? 150 : 40;
      memory.rd_err_beat = 1;
      memory.rd_err_count = 0;
      reg_write("IRQ_ENABLE", irq_all);
      submit(victim);
      wait_irq("ERROR");
      check_quiet("read error");
      expect_last(victim, ST_ERROR, "read error");
      axil_expect(reg_addr("ERR_ADDR_LO"), memory.rd_err_addr[31:0], "ERR_ADDR_LO");
      axil_expect(reg_addr("ERR_ADDR_HI"), memory.rd_err_addr[39:32], "ERR_ADDR_HI");
      axil_expect(reg_addr("ERR_INFO"), victim.tag << header("KME_LA_EI_TAG_SHIFT") | 2 << header(
                  "KME_LA_EI_RESP_SHIFT") | source, "ERR_INFO");
      sb.end_head(ST_ERROR, cycle());
      memory.rd_err_source = -1;
      clear_irq();
      reg_write("IRQ_ENABLE", 0);
      after = new_job("slverr_read_after", frame_picture(3), 2, chain[1], chain[0]);
      run_chain('{after}, "job after the read error");
    endtask

    // An abort with the summary's response held, then an abort after a
    // job is done, which flushes nothing
    task test_abort_summary();
      kme_la_job chain[$];
      kme_la_job victim, after;
      logic [31:0] value;
      make_chain(chain, 2, "abort_summary");
      victim                  = chain[0];
      victim.end_at_summary   = 0;
      memory.hold_summary     = 1;
      memory.summary_aw_cycle = -1;
      reg_write("IRQ_ENABLE", irq_all);
      submit(victim);
      while (memory.summary_aw_cycle < 0) tick();
      tick($urandom_range(8));
      reg_write("CTRL", header("KME_LA_CTRL_ABORT_MASK"));
      tick(20);
      memory.hold_summary = 0;
      wait_irq("ABORTED");
      check_quiet("abort with the summary outstanding");
      expect_last(victim, ST_ABORTED, "abort with the summary outstanding");
      reg_read("IRQ_STATUS", value);
      if (value & header("KME_LA_IRQ_DONE_MASK")) fail("aborted job set DONE");
      sb.end_head(ST_ABORTED, cycle());
      clear_irq();

      // The same job again, and an abort once it is done
      after = new_job("abort_summary_again", victim.cur, 0);
      run_chain('{after}, "job after the abort");
      reg_write("CTRL", header("KME_LA_CTRL_ABORT_MASK"));
      wait_irq("ABORTED");
      expect_last(after, ST_DONE, "abort after a done job");
      expect_result(after, "abort after a done job");
      clear_irq();
      reg_write("IRQ_ENABLE", 0);
      run_chain('{new_job("abort_summary_next", chain[1].cur, 1, after)}, "job after both aborts");
    endtask

    // Write limit 1 under W backpressure, with an abort, a read error or a
    // write error while an AW waits, then a job that must match the model
    task test_stop_wait();
      kme_la_job chain[$];
      kme_la_job victim, after;
      string what = {"write limit 1, ", kind, " while an AW waits"};
      int status = kind == "abort" ? ST_ABORTED : ST_ERROR;
      int index = two_refs ? 2 : 1;
      make_chain(chain, index + 2, "stop_wait");
      run_chain(chain[0:index-1], "first jobs");
      victim = chain[index];
      victim.write_limit = 1;
      victim.end_at_summary = 0;
      memory.wready_pct = 25;
      memory.awready_pct = 30;
      reg_write("IRQ_ENABLE", irq_all);
      if (kind == "read") begin
        memory.rd_err_source        = 2;
        memory.rd_err_burst         = 1;
        memory.rd_err_beat          = 0;
        memory.rd_err_count         = 0;
        memory.rd_err_when_aw_waits = 1;
      end
      if (kind == "write") begin
        memory.wr_err_kind  = KIND_LOWRES;
        memory.wr_err_burst = 12;
        memory.wr_err_count = 0;
      end
      submit(victim);
      if (kind == "abort") begin
        while (victim.write_beats < 40) tick();
        while (!(mem.awvalid && !mem.awready)) tick();
        mem.aw_hold_until = cycle() + 400;
        reg_write("CTRL", header("KME_LA_CTRL_ABORT_MASK"), 0);
        note($sformatf("abort written at cycle %0d with an AW waiting", cycle()));
        wait_irq("ABORTED");
      end else wait_irq("ERROR");
      check_quiet(what);
      expect_last(victim, status, what);
      if (kind == "read")
        axil_expect(reg_addr("ERR_ADDR_LO"), memory.rd_err_addr[31:0], "ERR_ADDR_LO");
      sb.end_head(status, cycle());
      memory.rd_err_source        = -1;
      memory.rd_err_when_aw_waits = 0;
      memory.wr_err_kind          = -1;
      memory.wready_pct           = 70;
      memory.awready_pct          = 70;
      clear_irq();
      reg_write("IRQ_ENABLE", 0);
      after = new_job("stop_wait_after", chain[index+1].cur, 1, chain[0]);
      after.write_limit = 1;
      run_chain('{after}, "job after the stop");
    endtask

    // The held failing beats leave at a negedge where the R channel is quiet
    // and the design can take a beat, so their handshake falls in the cycle
    // after the release
    task release_held();
      while (!memory.held_ready) tick();
      repeat (30) @(negedge ctl.clk);
      while (mem.rvalid || !mem.rready) @(negedge ctl.clk);
      memory.release_held = 1;
      @(posedge ctl.clk);
    endtask

    // Register write accepted in the cycle that the failing R beat is taken
    task expect_write_with_beat(string what);
      fork
        begin
          @(negedge ctl.clk);
          if (!(mem.rvalid && mem.rready && mem.rresp != 2'b00))
            fail($sformatf("%s: the failing R beat is not taken in this cycle", what));
          if (!(axil.vif.awvalid && axil.vif.awready && axil.vif.wvalid && axil.vif.wready))
            fail($sformatf("%s: the register write is not accepted in this cycle", what));
        end
      join_none
    endtask

    task expect_read_error(kme_la_job job, string what);
      axil_expect(reg_addr("ERR_ADDR_LO"), memory.rd_err_addr[31:0], {what, ": ERR_ADDR_LO"});
      axil_expect(reg_addr("ERR_ADDR_HI"), memory.rd_err_addr[39:32], {what, ": ERR_ADDR_HI"});
      axil_expect(reg_addr("ERR_INFO"), job.tag << header("KME_LA_EI_TAG_SHIFT") | 2 << header(
                  "KME_LA_EI_RESP_SHIFT") | memory.rd_err_src, {what, ": ERR_INFO"});
    endtask

    // SLVERR on a read beat and DECERR on a write response taken in one
    // cycle. The read is captured.
    task test_error_pair();
      kme_la_job chain[$];
      kme_la_job victim, after;
      make_chain(chain, 3, "error_pair");
      run_chain(chain[0:0], "first job");
      victim              = chain[1];
      memory.wr_err_kind  = KIND_LOWRES;
      memory.wr_err_burst = 6;
      memory.wr_err_count = 0;
      memory.wr_err_resp  = 2'b11;
      memory.pair         = 1;
      memory.hold_errors  = 1;
      reg_write("IRQ_ENABLE", irq_all);
      submit(victim);
      release_held();
      wait_irq("ERROR");
      if (memory.rd_err_taken < 0 || memory.rd_err_taken != memory.wr_err_taken)
        fail($sformatf(
             "the failing R beat was taken at model cycle %0d and the failing B at %0d",
             memory.rd_err_taken,
             memory.wr_err_taken
             ));
      note($sformatf(
           "SLVERR read at %h and DECERR write at %h taken in cycle %0d",
           memory.rd_err_addr,
           memory.wr_err_addr,
           memory.rd_err_taken
           ));
      check_quiet("read and write error in one cycle");
      expect_last(victim, ST_ERROR, "read and write error in one cycle");
      expect_read_error(victim, "read and write error in one cycle");
      sb.end_head(ST_ERROR, cycle());
      memory.wr_err_kind = -1;
      memory.pair        = 0;
      memory.hold_errors = 0;
      clear_irq();
      reg_write("IRQ_ENABLE", 0);
      after = new_job("error_pair_after", chain[2].cur, 1, chain[0]);
      run_chain('{after}, "job after the two errors");
    endtask

    // An abort accepted in the cycle after a failing R handshake is held: the
    // job ends with error, the error flushes the queued job, and the abort
    // then finds nothing queued
    task test_abort_after_read_error();
      kme_la_job chain[$];
      kme_la_job victim, queued, after;
      logic [31:0] value;
      string what = "abort the cycle after a read error";
      make_chain(chain, 3, "abort_after_error");
      run_chain(chain[0:0], "first job");
      victim = chain[1];
      queued = new_job("abort_after_error_queued", chain[0].cur, 0);
      victim.declared = ST_ERROR;
      queued.declared = ST_FLUSHED;
      memory.rd_err_source = 2;
      memory.rd_err_burst = 60;
      memory.rd_err_beat = 0;
      memory.rd_err_count = 0;
      reg_write("IRQ_ENABLE", irq_all);
      submit(victim);
      submit(queued);
      do @(negedge ctl.clk); while (!(mem.rvalid && mem.rready && mem.rresp != 2'b00));
      @(posedge ctl.clk);
      fork
        begin
          @(negedge ctl.clk);
          if (!(axil.vif.awvalid && axil.vif.awready && axil.vif.wvalid && axil.vif.wready))
            fail($sformatf("%s: the abort is not accepted in the cycle after the R beat", what));
        end
      join_none
      reg_write("CTRL", header("KME_LA_CTRL_ABORT_MASK"), 0);
      wait_irq("ABORTED");
      reg_read("IRQ_STATUS", value);
      if (value != (header("KME_LA_IRQ_ERROR_MASK") | header("KME_LA_IRQ_ABORTED_MASK")))
        fail($sformatf("%s: IRQ_STATUS %h, expected ERROR and then ABORTED", what, value));
      expect_read_error(victim, what);
      expect_last(queued, ST_FLUSHED, what);
      reg_expect("STATUS", 0, {what, ": STATUS after the held abort"});
      check_quiet(what);
      sb.settle_declared(cycle());
      memory.rd_err_source = -1;
      clear_irq();
      reg_write("IRQ_ENABLE", 0);
      after = new_job("abort_after_error_next", chain[2].cur, 1, chain[0]);
      run_chain('{after}, "job after the held abort");
    endtask

    // A submit accepted in the cycle of a failing R handshake stays queued
    // and runs once the drain is over
    task test_submit_at_read_error();
      kme_la_job chain[$];
      kme_la_job victim, late;
      logic [31:0] value;
      string what = "submit in the cycle of a read error";
      make_chain(chain, 2, "submit_at_error");
      run_chain(chain[0:0], "first job");
      victim = chain[1];
      late = new_job("submit_at_error_late", chain[0].cur, 0);
      victim.declared = ST_ERROR;
      memory.rd_err_source = 2;
      memory.rd_err_burst = 60;
      memory.rd_err_beat = 0;
      memory.rd_err_count = 0;
      memory.hold_errors = 1;
      reg_write("IRQ_ENABLE", irq_all);
      submit(victim);
      program_job(late);
      sb.add(late, cycle());
      release_held();
      expect_write_with_beat(what);
      reg_write("CTRL", header("KME_LA_CTRL_SUBMIT_MASK"), 0);
      reg_read("IRQ_STATUS", value);
      if (value & (header("KME_LA_IRQ_CFG_ERR_MASK") | header("KME_LA_IRQ_OVERFLOW_MASK")))
        fail($sformatf("%s: submit refused, IRQ_STATUS %h", what, value));
      wait_irq("ERROR");
      expect_read_error(victim, what);
      wait_status_idle();
      expect_last(late, ST_DONE, what);
      wait_idle();
      expect_result(late, what);
      reg_expect("IRQ_STATUS", header("KME_LA_IRQ_ERROR_MASK") | header("KME_LA_IRQ_DONE_MASK"), {
                 what, ": IRQ_STATUS"});
      memory.rd_err_source = -1;
      memory.hold_errors   = 0;
      clear_irq();
      reg_write("IRQ_ENABLE", 0);
    endtask

    // An abort of a running job with one queued, and a submit during its
    // drain, which leaves the queue with room, that must start once the
    // queued job is flushed
    task test_abort_flush();
      kme_la_job chain[$];
      kme_la_job victim, queued, late;
      logic [31:0] value;
      make_chain(chain, 2, "abort_flush");
      run_chain(chain[0:0], "first job");
      victim = chain[1];
      queued = new_job("abort_flush_queued", chain[0].cur, 0);
      late = new_job("abort_flush_late", chain[1].cur, 1, chain[0]);
      victim.declared = ST_ABORTED;
      queued.declared = ST_FLUSHED;
      reg_write("IRQ_ENABLE", irq_all);
      submit(victim);
      submit(queued);
      while (victim.write_beats < 20) tick();
      reg_write("CTRL", header("KME_LA_CTRL_ABORT_MASK"));
      program_job(late);
      sb.add(late, cycle());
      submit_raw();
      reg_read("IRQ_STATUS", value);
      if (value & (header("KME_LA_IRQ_CFG_ERR_MASK") | header("KME_LA_IRQ_OVERFLOW_MASK")))
        fail($sformatf("submit during the drain refused, IRQ_STATUS %h", value));
      wait_irq("ABORTED");
      reg_read("LAST_JOB", value);
      if (late.status < 0 && value != (header(
              "KME_LA_LJ_VALID_MASK"
          ) | ST_FLUSHED << header(
              "KME_LA_LJ_STATUS_SHIFT"
          ) | queued.tag))
        fail($sformatf("LAST_JOB %h after the drain, expected the queued job flushed", value));
      sb.settle_declared(cycle());
      wait_idle();
      wait_status_idle();
      expect_last(late, ST_DONE, "job submitted during the drain");
      expect_result(late, "job submitted during the drain");
      clear_irq();
      reg_write("IRQ_ENABLE", 0);
    endtask

    // Reset in mid-traffic, accesses in the first cycle after it, then jobs
    task test_reset();
      kme_la_job chain[$];
      kme_la_job after[$];
      logic [31:0] id_value;
      make_chain(chain, 2, "reset_lost");
      submit(chain[0]);
      submit(chain[1]);
      while (chain[0].write_beats < 30 || memory.in_flight == 0) tick();
      note($sformatf(
           "reset at cycle %0d with %0d reads in flight and %0d writes open",
           cycle(),
           memory.in_flight,
           memory.writes_open
           ));

      // Reset while a register read waits for its response
      fork
        begin
          logic [31:0] status_value;
          reg_read("STATUS", status_value, 0);
        end
        begin
          tick();
          ctl.rst_n <= 0;
          tick(3);
          sb.drop_all();
          ctl.rst_n <= 1;
        end
      join
      fork
        reg_read("ID", id_value, 0);
        reg_write("IRQ_ENABLE", irq_all, 0);
      join
      if (id_value !== header("KME_LA_ID_VALUE"))
        fail($sformatf("ID read in the first cycle after reset gives %h", id_value));
      reg_expect("IRQ_ENABLE", irq_all, "IRQ_ENABLE written in the first cycle after reset");
      reg_write("IRQ_ENABLE", 0);
      reg_expect("STATUS", 0, "STATUS after reset");
      reg_expect("LAST_JOB", 0, "LAST_JOB after reset");
      reg_expect("IRQ_STATUS", 0, "IRQ_STATUS after reset");
      reg_expect("RANGE", header("KME_LA_RANGE_RESET"), "RANGE after reset");
      reg_expect("AXI_CFG", header("KME_LA_AXI_CFG_RESET"), "AXI_CFG after reset");
      make_chain(after, 2, "reset_after");
      run_chain(after, "jobs after reset");
    endtask

    // Queue, overflow and register writes while jobs run and wait
    task test_queue();
      kme_la_job chain[$];
      kme_la_job spare;
      logic [31:0] value;
      make_chain(chain, 3, "queue");
      foreach (chain[i]) begin
        program_job(chain[i]);
        sb.add(chain[i], cycle());
        submit_raw();
      end
      reg_read("STATUS", value);
      if (field_get(value, "KME_LA_STS_QUEUE") != 2 || !field_get(value, "KME_LA_STS_BUSY"))
        fail($sformatf("STATUS %h with one job running and two queued", value));

      // A fourth submit overflows, and the registers of the queued jobs are
      // overwritten while they wait
      spare = new_job("queue_overflow", chain[0].cur, 0);
      program_job(spare);
      submit_raw();
      reg_read("IRQ_STATUS", value);
      if (value != header("KME_LA_IRQ_OVERFLOW_MASK"))
        fail($sformatf("IRQ_STATUS %h after a submit to a full queue", value));
      clear_irq();
      for (int i = 0; i < 64; i++) spare.cost[i] = 'hFFFF - i;
      spare.tag = 'hDEAD;
      program_job(spare);
      wait_idle();
      wait_status_idle();
      expect_last(chain[2], ST_DONE, "queue");
      expect_result(chain[2], "queue");
      reg_expect("TAG", 'hDEAD, "TAG written while jobs ran");
      clear_irq();
    endtask

    // Each summary address that is not a multiple of 32 and other rules
    // refused at submit, then a job that passes
    task test_submit();
      kme_la_job job;
      logic [31:0] value;
      job = new_job("submit_ok", frame_picture(0), 0);
      program_job(job);
      for (int offset = 1; offset < 32; offset++) begin
        write_address("SUM_ADDR", job.sum_addr + offset);
        submit_raw();
        reg_read("IRQ_STATUS", value);
        if (value != header("KME_LA_IRQ_CFG_ERR_MASK"))
          fail($sformatf("summary address %h: IRQ_STATUS %h", job.sum_addr + offset, value));
        reg_expect("STATUS", 0, "STATUS after a refused submit");
        clear_irq();
      end
      write_address("SUM_ADDR", job.sum_addr);
      reg_write("MODE", 3 << header("KME_LA_MODE_REFS_SHIFT"));
      submit_raw();
      reg_expect("IRQ_STATUS", header("KME_LA_IRQ_CFG_ERR_MASK"), "REFS 3");
      clear_irq();
      reg_write("MODE", job.mode_value());
      reg_write("PIC_SIZE", (job.width + 4) | job.height << header("KME_LA_PS_HEIGHT_SHIFT"));
      submit_raw();
      reg_expect("IRQ_STATUS", header("KME_LA_IRQ_CFG_ERR_MASK"), "width not a multiple of 8");
      clear_irq();
      tick(200);
      if (sb.pending() != 0 || memory.read_bursts != 0) fail("a refused submit started a job");
      run_chain('{job}, "job after the refused submits");
    endtask

    // -------------------------------------------------------------------------
    // Main
    // -------------------------------------------------------------------------
    task run();
      tick();
      ctl.rst_n <= 0;
      tick(8);
      ctl.rst_n <= 1;
      tick(2);
      note($sformatf(
           "test %s, size %s, generator %s, %0d bits", test_name, size, generator, ten_bit ? 10 : 8
           ));
      reg_expect("ID", header("KME_LA_ID_VALUE"), "ID");
      reg_expect("VERSION", header("KME_LA_VERSION_VALUE"), "VERSION");
      case (test_name)
        "chain":                  test_chain();
        "perf":                   test_perf();
        "slverr_write":           test_slverr_write();
        "slverr_read":            test_slverr_read();
        "abort_summary":          test_abort_summary();
        "stop_wait":              test_stop_wait();
        "error_pair":             test_error_pair();
        "abort_after_read_error": test_abort_after_read_error();
        "submit_at_read_error":   test_submit_at_read_error();
        "reset":                  test_reset();
        "abort_flush":            test_abort_flush();
        "queue":                  test_queue();
        "submit":                 test_submit();
        default:                  fail($sformatf("unknown test %s", test_name));
      endcase
      note($sformatf(
           "%0d jobs ended, %0d entries checked, %0d read bursts, %0d write bursts",
           sb.ends_seen,
           sb.checked_entries,
           memory.read_bursts,
           memory.write_bursts
           ));
      note($sformatf(
           "at most %0d reads in flight and %0d writes open",
           memory.max_in_flight,
           memory.max_writes_open
           ));
    endtask
  endclass

endpackage
