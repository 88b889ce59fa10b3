// =============================================================================
// kme_sys_tests.sv : system scenarios of the two engines in series
// =============================================================================
`include "kme_frac_defs.vh"

package kme_sys_tests_pkg;
  import kme_tb_pkg::*;
  import kme_tb_env_pkg::*;
  import kme_sys_pkg::*;

  class kme_sys_tests;
    virtual kme_tb_ctl   int_ctl;
    virtual kme_tb_ctl   frac_ctl;
    virtual kme_sys_link link;
    virtual kme_sys_sink sink;
    kme_tb_axil_driver   int_axil;
    kme_tb_axil_driver   frac_axil;
    kme_tb_memory        int_memory;
    kme_tb_memory        frac_memory;
    kme_tb_scoreboard    int_sb;
    kme_sys_frac_board   frac_sb;

    string               test_name       = "";
    string               input_dir       = "build/inputs";
    string               generator       = "testsrc2";
    string               size_name       = "cif";
    int                  block           = `KME_BLK_16;
    int                  jobs            = 2;
    int                  read_limit      = 32;
    int                  int_error_burst = 4;
    int                  early           = 0;
    int                  ready_pct       = 75;
    bit                  two_ref;
    bit                  ten_bit;
    longint unsigned     next_base       = 'h1_0000;
    int                  next_tag        = 'h0A31;
    int                  int_irq_extra;
    int                  frac_irq_extra;
    longint              int_read_beats;
    longint              frac_read_beats;

    function new(virtual kme_tb_ctl int_ctl_in, virtual kme_tb_ctl frac_ctl_in,
                 virtual kme_tb_axil int_axil_in, virtual kme_tb_axil frac_axil_in,
                 virtual kme_sys_link link_in, virtual kme_sys_sink sink_in);
      int_ctl     = int_ctl_in;
      frac_ctl    = frac_ctl_in;
      link        = link_in;
      sink        = sink_in;
      int_axil    = new(int_axil_in);
      frac_axil   = new(frac_axil_in);
      int_memory  = new();
      frac_memory = new();
      int_memory.arm_read_error(0, -1);
      frac_memory.arm_read_error(0, -1);
      int_sb      = new(int_memory);
      frac_sb     = new(frac_memory);
      void'($value$plusargs("test=%s", test_name));
      void'($value$plusargs("input_dir=%s", input_dir));
      void'($value$plusargs("gen=%s", generator));
      void'($value$plusargs("size=%s", size_name));
      void'($value$plusargs("block=%d", block));
      void'($value$plusargs("jobs=%d", jobs));
      void'($value$plusargs("limit=%d", read_limit));
      void'($value$plusargs("int_error_burst=%d", int_error_burst));
      void'($value$plusargs("early=%d", early));
      void'($value$plusargs("ready_pct=%d", ready_pct));
      two_ref = $test$plusargs("two_ref");
      ten_bit = $test$plusargs("ten_bit");
    endfunction

    // =========================================================================
    // Basic steps
    // =========================================================================
    task tick(int cycles = 1);
      repeat (cycles) @(posedge int_ctl.clk);
    endtask

    function longint cycle();
      return int_ctl.cycle;
    endfunction

    function int take_tag();
      int tag = next_tag;
      next_tag = (next_tag * 37 + 11) & 'hFFFF;
      return tag;
    endfunction

    function int picture_width();
      return size_name == "hd" ? 1280 : 352;
    endfunction

    function int picture_height();
      return size_name == "hd" ? 720 : 288;
    endfunction

    task reg_expect(kme_tb_axil_driver axil, input logic [11:0] addr,
                    input logic [31:0] expected, input string what);
      logic [31:0] value;
      axil.read(addr, value);
      if (value !== expected)
        fail($sformatf("%s: register %03h reads %08h, expected %08h", what, addr, value,
                       expected));
    endtask

    // Parameter registers in random order
    task write_all(kme_tb_axil_driver axil, logic [11:0] addrs[$], logic [31:0] values[$]);
      int order[$];
      for (int i = 0; i < addrs.size(); i++) order.push_back(i);
      order.shuffle();
      foreach (order[i]) axil.write(addrs[order[i]], values[order[i]]);
    endtask

    // =========================================================================
    // Jobs
    // =========================================================================
    function longint unsigned allocate(longint unsigned size);
      longint unsigned base = next_base;
      next_base = base + size + 128 * $urandom_range(64, 1);
      next_base = (next_base + 127) & ~longint'(127);
      return base;
    endfunction

    function void random_costs(ref int cost[64]);
      cost[0] = $urandom_range(8, 1);
      for (int i = 1; i < 64; i++) cost[i] = cost[i-1] + $urandom_range(6);
    endfunction

    // Integer job with spatial predictors and its refinement job
    function kme_sys_frac_job new_pair(string name, int width, int height, int block_code,
                                       bit two_ref_in, bit ten_bit_in);
      kme_tb_job       source = new({name, "_int"});
      kme_sys_frac_job job;
      int              rx_set[4] = '{16, 24, 32, 64};
      int              ry_set[3] = '{8, 16, 32};
      string           stem = $sformatf("%s/%s_%0dx%0d", input_dir, generator, width, height);

      source.tag       = take_tag();
      source.width     = width;
      source.height    = height;
      source.pitch     = 128 * (ceil_div(width * (ten_bit_in ? 2 : 1), 128) + $urandom_range(1));
      source.rx        = rx_set[$urandom_range(3)];
      source.ry        = ry_set[$urandom_range(2)];
      source.cap       = 16;
      source.limit     = read_limit;
      source.mode      = block_code;
      source.two_ref   = two_ref_in;
      source.ten_bit   = ten_bit_in;
      source.high_bits = ten_bit_in;
      source.spatial   = 1;
      random_costs(source.cost);
      source.cur.stem   = stem;
      source.cur.frame  = 1;
      source.ref0.stem  = stem;
      source.ref0.frame = 0;
      source.ref1.stem  = stem;
      source.ref1.frame = 2;

      job       = new({name, "_frac"}, source);
      job.tag   = take_tag();
      job.limit = read_limit;
      random_costs(job.cost);
      return job;
    endfunction

    // Both ports see one memory: the pictures are written for the integer
    // port and copied to the refinement port, noise bytes included.
    function void prepare(kme_sys_frac_job job);
      kme_tb_job       source = job.source;
      longint unsigned size   = longint'(source.pitch) * source.height;

      source.cur.base  = allocate(size);
      source.ref0.base = allocate(size);
      if (source.two_ref) begin
        source.ref1.base = allocate(size);
        source.ref1_base = source.ref1.base;
      end

      expect_job(source);
      int_sb.loaded = source;
      int_sb.check_model(source);
      int_memory.fill(KME_PIC_CUR, source.cur.base, source.pitch, source.width, source.height,
                      source.ten_bit, source.high_bits);
      int_memory.fill(KME_PIC_REF0, source.ref0.base, source.pitch, source.width,
                      source.height, source.ten_bit, source.high_bits);
      if (source.two_ref)
        int_memory.fill(KME_PIC_REF1, source.ref1.base, source.pitch, source.width,
                        source.height, source.ten_bit, source.high_bits);
      frac_memory.words = int_memory.words;

      expect_chain(job);
      note($sformatf("prepared %s and %s: cur %s at %h, ref0 at %h, ref1 at %h",
                     source.describe(), job.describe(), source.cur.describe(), source.cur.base,
                     source.ref0.base, source.ref1_base));
    endfunction

    // An integer job with no refinement partner
    function kme_tb_job prepare_alone(string name, int width, int height, int block_code);
      kme_sys_frac_job holder = new_pair(name, width, height, block_code, 0, 0);
      kme_tb_job       source = holder.source;
      longint unsigned size   = longint'(source.pitch) * source.height;

      source.cur.base  = allocate(size);
      source.ref0.base = allocate(size);
      expect_job(source);
      int_sb.loaded = source;
      int_sb.check_model(source);
      int_memory.fill(KME_PIC_CUR, source.cur.base, source.pitch, source.width, source.height,
                      0, 0);
      int_memory.fill(KME_PIC_REF0, source.ref0.base, source.pitch, source.width,
                      source.height, 0, 0);
      frac_memory.words = int_memory.words;
      note($sformatf("prepared %s with no refinement job", source.describe()));
      return source;
    endfunction

    task int_submit(kme_tb_job job);
      logic [11:0] addrs[$];
      logic [31:0] values[$];

      addrs = '{`KME_REG_CUR_BASE_LO, `KME_REG_CUR_BASE_HI, `KME_REG_REF0_BASE_LO,
                `KME_REG_REF0_BASE_HI, `KME_REG_REF1_BASE_LO, `KME_REG_REF1_BASE_HI,
                `KME_REG_FRD_BASE_LO, `KME_REG_FRD_BASE_HI, `KME_REG_FWR_BASE_LO,
                `KME_REG_FWR_BASE_HI, `KME_REG_PIC_PITCH, `KME_REG_FIELD_PITCH,
                `KME_REG_PIC_SIZE, `KME_REG_MODE, `KME_REG_RANGE, `KME_REG_SEARCH,
                `KME_REG_EARLY, `KME_REG_TAG, `KME_REG_AXI_CFG};
      values = '{job.cur.base[31:0], 32'(job.cur.base[39:32]),
                 job.ref0.base[31:0], 32'(job.ref0.base[39:32]),
                 job.ref1_base[31:0], 32'(job.ref1_base[39:32]), 0, 0, 0, 0,
                 job.pitch & 'hFFFF, 0, (job.height & 'hFFF) << 16 | (job.width & 'h1FFF),
                 job.mode_value() & 'h7F, (job.ry & 'h3F) << 8 | (job.rx & 'h7F),
                 job.cap & 'h3F, job.early & 'h7FFFFF, job.tag & 'hFFFF, job.limit & 'h3F};
      for (int i = 0; i < 32; i++) begin
        addrs.push_back(`KME_REG_COST_BASE + 12'(4 * i));
        values.push_back((job.cost[2*i+1] & 'hFFFF) << 16 | (job.cost[2*i] & 'hFFFF));
      end
      write_all(int_axil, addrs, values);
      int_sb.add(job, cycle());
      int_axil.write(`KME_REG_CTRL, 1 << `KME_CTRL_SUBMIT);
    endtask

    task frac_submit(kme_sys_frac_job job);
      kme_tb_job   source = job.source;
      logic [11:0] addrs[$];
      logic [31:0] values[$];

      addrs = '{`KME_REG_CUR_BASE_LO, `KME_REG_CUR_BASE_HI, `KME_REG_REF0_BASE_LO,
                `KME_REG_REF0_BASE_HI, `KME_REG_REF1_BASE_LO, `KME_REG_REF1_BASE_HI,
                `KME_REG_PIC_PITCH, `KME_REG_PIC_SIZE, `KME_REG_MODE, `KME_REG_RANGE,
                `KME_FREG_IN_TAG, `KME_REG_TAG, `KME_REG_AXI_CFG};
      values = '{source.cur.base[31:0], 32'(source.cur.base[39:32]),
                 source.ref0.base[31:0], 32'(source.ref0.base[39:32]),
                 source.ref1_base[31:0], 32'(source.ref1_base[39:32]),
                 source.pitch & 'hFFFF,
                 (source.height & 'hFFF) << 16 | (source.width & 'h1FFF),
                 job.mode_value() & 'hF, (source.ry & 'h3F) << 8 | (source.rx & 'h7F),
                 job.in_tag & 'hFFFF, job.tag & 'hFFFF, job.limit & 'h3F};
      for (int i = 0; i < 32; i++) begin
        addrs.push_back(`KME_REG_COST_BASE + 12'(4 * i));
        values.push_back((job.cost[2*i+1] & 'hFFFF) << 16 | (job.cost[2*i] & 'hFFFF));
      end
      write_all(frac_axil, addrs, values);
      frac_sb.add(job, cycle());
      frac_axil.write(`KME_REG_CTRL, 1 << `KME_CTRL_SUBMIT);
    endtask

    // Either engine may be given its job first
    task submit_pair(kme_sys_frac_job job);
      if ($urandom_range(1)) begin
        frac_submit(job);
        int_submit(job.source);
      end else begin
        int_submit(job.source);
        frac_submit(job);
      end
    endtask

    task wait_idle();
      while (!int_sb.idle() || !frac_sb.idle()) tick();
    endtask

    task wait_int_records(kme_tb_job job, int count);
      while (job.received < count && job.status < 0) tick();
      if (job.status >= 0)
        fail($sformatf("%s ended before %0d records were sent", job.name, count));
    endtask

    task wait_frac_records(kme_sys_frac_job job, int count);
      while (job.records.size() < count && job.status < 0) tick();
      if (job.status >= 0)
        fail($sformatf("%s ended before %0d records were sent", job.name, count));
    endtask

    // =========================================================================
    // Resets
    // =========================================================================
    // The other engine and its port run on. In the first cycle after the
    // reset a register read and a submit are offered together, and both must
    // be accepted in that cycle. The submit meets the reset parameters, so it
    // fails the check and sets CFG_ERR.
    task reset_engine(bit frac, int cycles, string what);
      virtual kme_tb_ctl ctl;
      kme_tb_axil_driver axil  = frac ? frac_axil : int_axil;
      kme_tb_memory      other = frac ? int_memory : frac_memory;
      longint            bursts_before = other.bursts;
      longint            beats_before  = frac ? int_read_beats : frac_read_beats;
      longint            released;
      logic [31:0]       id;

      // Chosen by if, because Verilator takes no conditional operator
      // between two virtual interfaces
      if (frac) ctl = frac_ctl;
      else ctl = int_ctl;

      ctl.rst_n <= 0;
      tick(cycles);
      if (frac) begin
        frac_sb.drop_all();
        frac_irq_extra = 0;
      end else begin
        int_sb.drop_all();
        int_sb.irq_expect  = 0;
        int_sb.last_status = -1;
        int_irq_extra      = 0;
      end
      ctl.rst_n <= 1;
      released = axil.vif.cycle;
      fork
        axil.read(`KME_REG_ID, id, 0);
        axil.write(`KME_REG_CTRL, 1 << `KME_CTRL_SUBMIT, 4'hF, 0);
      join
      if (id !== (frac ? `KME_FRAC_ID_VALUE : `KME_ID_VALUE))
        fail($sformatf("%s: ID reads %08h in the first cycle after reset", what, id));
      if (axil.ar_cycle != released + 1 || axil.aw_cycle != released + 1 ||
          axil.w_cycle != released + 1)
        fail($sformatf("%s: reset released at cycle %0d, read accepted at %0d, write address at %0d, data at %0d",
                       what, released, axil.ar_cycle, axil.aw_cycle, axil.w_cycle));
      note($sformatf("%s: %0d-cycle reset, %0d bursts and %0d read beats on the other port meanwhile",
                     what, cycles, other.bursts - bursts_before,
                     (frac ? int_read_beats : frac_read_beats) - beats_before));
      reg_expect(axil, `KME_REG_IRQ_STATUS, IRQ_CFG_ERR, {what, ": IRQ_STATUS after the first submit"});
      axil.write(`KME_REG_IRQ_STATUS, 'h3F);
      axil.write(`KME_REG_IRQ_ENABLE, 'h3F);
    endtask

    // =========================================================================
    // End of a scenario
    // =========================================================================
    task check_end(string what);
      wait_idle();
      tick(8);

      // Integer engine
      reg_expect(int_axil, `KME_REG_STATUS, 0, {what, ": integer STATUS when idle"});
      if (int_sb.last_status >= 0)
        reg_expect(int_axil, `KME_REG_LAST_JOB,
                   1 << 31 | int_sb.last_status << 16 | (int_sb.last_tag & 'hFFFF),
                   {what, ": integer LAST_JOB"});
      reg_expect(int_axil, `KME_REG_IRQ_STATUS, int_sb.irq_expect | int_irq_extra,
                 {what, ": integer IRQ_STATUS"});
      if (int_ctl.irq !== ((int_sb.irq_expect | int_irq_extra) != 0))
        fail($sformatf("%s: integer irq %b with every bit enabled", what, int_ctl.irq));

      // Refinement engine
      reg_expect(frac_axil, `KME_REG_STATUS, 0, {what, ": refinement STATUS when idle"});
      if (frac_sb.last_status >= 0)
        reg_expect(frac_axil, `KME_REG_LAST_JOB,
                   1 << 31 | frac_sb.last_status << 16 | (frac_sb.last_tag & 'hFFFF),
                   {what, ": refinement LAST_JOB"});
      reg_expect(frac_axil, `KME_FREG_DROPPED, frac_sb.dropped_expect,
                 {what, ": refinement DROPPED"});
      if (frac_sb.error_seen) begin
        reg_expect(frac_axil, `KME_REG_ERR_INFO,
                   (frac_sb.error_tag & 'hFFFF) << 16 | frac_sb.error_code << 8 | SOURCE_INPUT,
                   {what, ": refinement ERR_INFO"});
        reg_expect(frac_axil, `KME_REG_ERR_ADDR_LO, frac_sb.error_index,
                   {what, ": refinement ERR_ADDR_LO"});
        reg_expect(frac_axil, `KME_REG_ERR_ADDR_HI, 0, {what, ": refinement ERR_ADDR_HI"});
      end
      reg_expect(frac_axil, `KME_REG_IRQ_STATUS, frac_sb.irq_expect | frac_irq_extra,
                 {what, ": refinement IRQ_STATUS"});
      if (frac_ctl.irq !== ((frac_sb.irq_expect | frac_irq_extra) != 0))
        fail($sformatf("%s: refinement irq %b with every bit enabled", what, frac_ctl.irq));

      // Clear both
      int_axil.write(`KME_REG_IRQ_STATUS, INT_IRQ_ALL);
      frac_axil.write(`KME_REG_IRQ_STATUS, FRAC_IRQ_ALL);
      reg_expect(int_axil, `KME_REG_IRQ_STATUS, 0, {what, ": integer IRQ_STATUS after clear"});
      reg_expect(frac_axil, `KME_REG_IRQ_STATUS, 0,
                 {what, ": refinement IRQ_STATUS after clear"});
      tick(2);
      if (int_ctl.irq !== 0 || frac_ctl.irq !== 0)
        fail($sformatf("%s: irq %b and %b after the clear", what, int_ctl.irq, frac_ctl.irq));
      int_sb.irq_expect  = 0;
      frac_sb.irq_expect = 0;
      int_irq_extra      = 0;
      frac_irq_extra     = 0;
    endtask

    function void expect_done(kme_sys_frac_job job);
      if (job.source.status != ST_DONE || job.status != ST_DONE ||
          job.records.size() != job.expected.size())
        fail($sformatf("%s: integer job %s, refinement job %s with %0d of %0d records", job.name,
                       status_name(job.source.status), status_name(job.status),
                       job.records.size(), job.expected.size()));
    endfunction

    // =========================================================================
    // Scenarios
    // =========================================================================
    // Bit-exact pairs, all queued
    task test_exact();
      kme_sys_frac_job pairs[$];

      for (int p = 0; p < jobs; p++)
        pairs.push_back(new_pair($sformatf("exact%0d", p), picture_width(), picture_height(),
                                 block, two_ref, ten_bit));
      if (jobs > 1) pairs[jobs-1].source.early = early;
      foreach (pairs[p]) begin
        prepare(pairs[p]);
        if (pairs[p].pmv_records == 0)
          fail($sformatf("%s: every integer record has a zero pmv", pairs[p].name));
      end
      foreach (pairs[p]) submit_pair(pairs[p]);
      check_end("exact");
      foreach (pairs[p]) expect_done(pairs[p]);
    endtask

    // Integer engine reset alone
    task test_reset_int();
      kme_sys_frac_job first = new_pair("before", picture_width(), picture_height(), block,
                                        two_ref, ten_bit);
      kme_sys_frac_job next = new_pair("after", picture_width(), picture_height(), block,
                                       two_ref, ten_bit);

      prepare(first);
      prepare(next);
      submit_pair(first);
      wait_int_records(first.source, first.source.records.size() / 4);

      // Output is held off until the refinement input is full and the
      // integer engine has a beat on offer, which the reset then withdraws.
      // It is let go while the beat waits, so that the refinement engine
      // has reads in flight too.
      for (int i = 0; !(link.stalled && int_memory.in_flight != 0 && frac_memory.in_flight != 0);
           i++) begin
        if (i == 200_000)
          fail("no cycle with a beat on offer and reads in flight on both ports");
        sink.ready_pct = link.stalled ? 100 : 0;
        tick();
      end
      sink.ready_pct = ready_pct;
      reset_engine(0, $urandom_range(40, 1), "integer reset");
      if (link.withdrawn == 0) fail("the integer reset withdrew no beat");
      if (first.status >= 0) fail($sformatf("%s ended on an integer reset", first.name));

      // The refinement job has taken a prefix and waits
      tick(200);
      if (first.status >= 0) fail($sformatf("%s ended with no integer trailer", first.name));
      first.allowed = ALLOW_ABORTED;
      frac_irq_extra |= IRQ_ABORTED;
      frac_axil.write(`KME_REG_CTRL, 1 << `KME_CTRL_ABORT);
      while (!frac_sb.idle()) tick();
      check_end("integer reset");

      submit_pair(next);
      check_end("pair after the integer reset");
      expect_done(next);
      if (next.model_dropped != 0)
        fail($sformatf("%s dropped %0d beats after the integer reset", next.name,
                       next.model_dropped));
    endtask

    // Refinement engine reset alone
    task test_reset_frac();
      kme_sys_frac_job first = new_pair("before", picture_width(), picture_height(), block,
                                        two_ref, ten_bit);
      kme_sys_frac_job next = new_pair("after", picture_width(), picture_height(), block,
                                       two_ref, ten_bit);
      longint          taken_before;
      int              sent_at_reset;

      prepare(first);
      prepare(next);
      frac_submit(first);
      int_submit(first.source);
      int_submit(next.source);
      wait_frac_records(first, 4);
      while (frac_memory.in_flight == 0 || int_memory.in_flight == 0) tick();

      // The reset then falls while an integer beat is on offer, which stays
      // on offer in the first cycle after the reset and the next job_clear
      if ($test$plusargs("reset_on_offer"))
        while (link.tvalid !== 1 || frac_memory.in_flight == 0 || int_memory.in_flight == 0) tick();
      reset_engine(1, $urandom_range(40, 1), "refinement reset");
      sent_at_reset = first.source.received;

      taken_before = link.taken;
      tick(300);
      if (link.taken != taken_before)
        fail($sformatf("%0d beats taken while no refinement job ran", link.taken - taken_before));
      note($sformatf("%0d of %0d records of %s sent before the reset", sent_at_reset,
                     first.source.records.size(), first.source.name));

      frac_submit(next);
      check_end("refinement reset");
      expect_done(next);
      if (first.source.status != ST_DONE)
        fail($sformatf("%s ended %s", first.source.name, status_name(first.source.status)));
      if (sent_at_reset < first.source.records.size() && next.model_dropped == 0)
        fail($sformatf("%s dropped nothing of %s", next.name, first.source.name));
    endtask

    // Integer abort with a job queued
    task test_int_abort();
      kme_sys_frac_job first = new_pair("aborted", picture_width(), picture_height(), block,
                                        two_ref, ten_bit);
      kme_sys_frac_job queued = new_pair("queued", picture_width(), picture_height(), block,
                                         two_ref, ten_bit);
      kme_sys_frac_job next = new_pair("after", picture_width(), picture_height(), block,
                                       two_ref, ten_bit);
      logic [31:0]     status;

      prepare(first);
      prepare(queued);
      prepare(next);
      first.source.allowed  = ALLOW_ABORTED;
      queued.source.allowed = ALLOW_FLUSHED;
      first.allowed         = ALLOW_ERROR;
      first.code_expected   = `KME_FRAC_CODE_ABORTED;
      queued.allowed        = ALLOW_FLUSHED;
      queued.flush_expected = 1;

      int_submit(first.source);
      int_submit(queued.source);
      frac_submit(first);
      frac_submit(queued);
      wait_int_records(first.source, first.source.records.size() / 4);
      int_irq_extra |= IRQ_ABORTED;
      int_axil.write(`KME_REG_CTRL, 1 << `KME_CTRL_ABORT);

      // The flushed integer trailer then waits at the input
      while (!frac_sb.idle()) tick();
      tick(100);
      if (queued.source.status >= 0 || link.stalled == 0)
        fail($sformatf("%s: flushed trailer %0staken with no refinement job running",
                       queued.source.name, queued.source.status >= 0 ? "" : "not offered or "));

      // The integer drain is not over until that trailer is sent, so software
      // must not wait for ABORTED before it starts the next refinement job
      int_axil.read(`KME_REG_STATUS, status);
      if (status[`KME_STS_BUSY] !== 1 || status[`KME_STS_DRAINING] !== 1)
        fail($sformatf("integer STATUS %08h while its flushed trailer waits", status));
      reg_expect(int_axil, `KME_REG_IRQ_STATUS, 0, "integer IRQ_STATUS while its flushed trailer waits");

      submit_pair(next);
      check_end("integer abort");
      expect_done(next);
      if (next.model_dropped != 1)
        fail($sformatf("%s dropped %0d beats, expected the flushed trailer alone", next.name,
                       next.model_dropped));
    endtask

    // Integer read error
    task test_int_error();
      kme_sys_frac_job first = new_pair("failed", picture_width(), picture_height(), block,
                                        two_ref, ten_bit);
      kme_sys_frac_job next = new_pair("after", picture_width(), picture_height(), block,
                                       two_ref, ten_bit);

      prepare(first);
      prepare(next);
      first.source.allowed = ALLOW_ERROR;
      first.allowed        = ALLOW_ERROR;
      first.code_expected  = `KME_FRAC_CODE_ERROR;
      submit_pair(first);
      wait_int_records(first.source, first.source.records.size() / 4);
      int_memory.arm_read_error(int_error_burst, -1, $urandom_range(3));
      while (!int_sb.idle() || !frac_sb.idle()) tick();
      if (!int_memory.slverr_sent)
        fail($sformatf("read %0d after the arming was never issued, so no error was injected",
                       int_error_burst));
      reg_expect(int_axil, `KME_REG_ERR_INFO,
                 (first.source.tag & 'hFFFF) << 16 | 2 << 4 | int_memory.slverr_area,
                 "integer ERR_INFO");
      reg_expect(int_axil, `KME_REG_ERR_ADDR_LO, int_memory.slverr_addr[31:0],
                 "integer ERR_ADDR_LO");
      check_end("integer read error");

      int_memory.arm_read_error(0, -1);
      submit_pair(next);
      check_end("pair after the integer read error");
      expect_done(next);
    endtask

    // Integer job of another tag first
    task test_tags();
      kme_tb_job       other;
      kme_sys_frac_job job = new_pair("tagged", picture_width(), picture_height(), block,
                                      two_ref, ten_bit);

      other = prepare_alone("other", picture_width(), picture_height(), `KME_BLK_32);
      prepare(job);
      frac_submit(job);
      int_submit(other);
      int_submit(job.source);
      check_end("other tags");
      expect_done(job);
      if (other.status != ST_DONE)
        fail($sformatf("%s ended %s", other.name, status_name(other.status)));
      if (job.model_dropped != other.records.size() + 1)
        fail($sformatf("%s dropped %0d beats, %s sent %0d records and a trailer", job.name,
                       job.model_dropped, other.name, other.records.size()));
    endtask

    // Refinement abort while the integer engine sends
    task test_frac_abort();
      kme_sys_frac_job first = new_pair("aborted", picture_width(), picture_height(), block,
                                        two_ref, ten_bit);
      kme_sys_frac_job next = new_pair("after", picture_width(), picture_height(), block,
                                       two_ref, ten_bit);
      longint          taken_before;
      int              sent_at_abort;

      prepare(first);
      prepare(next);
      first.allowed = ALLOW_ABORTED;
      int_submit(first.source);
      int_submit(next.source);
      frac_submit(first);
      wait_frac_records(first, 8);
      frac_irq_extra |= IRQ_ABORTED;
      frac_axil.write(`KME_REG_CTRL, 1 << `KME_CTRL_ABORT);
      while (!frac_sb.idle()) tick();
      sent_at_abort = first.source.received;

      taken_before = link.taken;
      tick(300);
      if (link.taken != taken_before)
        fail($sformatf("%0d beats taken while no refinement job ran", link.taken - taken_before));
      if (sent_at_abort >= first.source.records.size())
        fail($sformatf("%s had sent every record before the refinement job stopped",
                       first.source.name));

      frac_submit(next);
      check_end("refinement abort");
      expect_done(next);
      if (first.source.status != ST_DONE)
        fail($sformatf("%s ended %s", first.source.name, status_name(first.source.status)));
      if (next.model_dropped != first.source.records.size() - sent_at_abort + 1)
        fail($sformatf("%s dropped %0d beats, %0d records and the trailer of %s were left",
                       next.name, next.model_dropped, first.source.records.size() - sent_at_abort,
                       first.source.name));
    endtask

    // =========================================================================
    // Entry
    // =========================================================================
    task run();
      note($sformatf("test %s, %s pictures, input folder %s, read limit %0d", test_name,
                     size_name, input_dir, read_limit));
      int_ctl.rst_n  <= 0;
      frac_ctl.rst_n <= 0;
      tick(4);
      int_ctl.rst_n  <= 1;
      frac_ctl.rst_n <= 1;
      tick(2);
      reg_expect(int_axil, `KME_REG_ID, `KME_ID_VALUE, "integer ID");
      reg_expect(int_axil, `KME_REG_VERSION, `KME_VERSION_VALUE, "integer VERSION");
      reg_expect(frac_axil, `KME_REG_ID, `KME_FRAC_ID_VALUE, "refinement ID");
      reg_expect(frac_axil, `KME_REG_VERSION, `KME_FRAC_VERSION_VALUE, "refinement VERSION");
      int_axil.write(`KME_REG_IRQ_ENABLE, INT_IRQ_ALL);
      frac_axil.write(`KME_REG_IRQ_ENABLE, FRAC_IRQ_ALL);

      case (test_name)
        "exact":      test_exact();
        "reset_int":  test_reset_int();
        "reset_frac": test_reset_frac();
        "int_abort":  test_int_abort();
        "int_error":  test_int_error();
        "tags":       test_tags();
        "frac_abort": test_frac_abort();
        default:      fail($sformatf("unknown test '%s'", test_name));
      endcase

      note($sformatf("%0d integer records and %0d trailers, %0d refined records and %0d trailers, %0d beats between the engines, %0d withdrawn, %0d cycles",
                     int_sb.records, int_sb.trailers, frac_sb.records, frac_sb.trailers,
                     link.taken, link.withdrawn, cycle()));
    endtask
  endclass

endpackage
