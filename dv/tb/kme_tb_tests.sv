// =============================================================================
// kme_tb_tests.sv : top-level test scenarios
// =============================================================================
`include "kme_defs.vh"

package kme_tb_tests_pkg;
  import kme_tb_pkg::*;
  import kme_tb_env_pkg::*;

  class kme_tb_tests extends kme_tb_env;

    function new(virtual kme_tb_ctl ctl_in, virtual kme_tb_axil axil_in,
                 virtual kme_tb_stream sink_in);
      super.new(ctl_in, axil_in, sink_in);
    endfunction

    // Bit-exact frame pairs from one generator, queued back to back
    task test_pairs(int width, int height, int pairs);
      kme_tb_job jobs[$];
      for (int p = 0; p < pairs; p++) begin
        kme_tb_job job = new_job($sformatf("%s_%0dx%0d_pair%0d", generator, width, height, p),
                                 width, height);
        use_file(job, generator, p + 1, p);
        if (p == 1) job.pitch += 128 * $urandom_range(3, 1);
        prepare(job);
        jobs.push_back(job);
      end
      foreach (jobs[i]) run_job(jobs[i]);
      check_end("pairs");
    endtask

    // The ring range corner at 1928 wide and RX 64, then the testsrc2 clip
    task test_wide();
      kme_tb_job job;

      job = new_job("wide_gradient_right", 1928, 128);
      use_synth(job, KME_SYN_GRADIENT, 0, 60);
      job.cap = 32;
      prepare(job);
      run_job(job);
      check_end("wide gradient");

      job = new_job("wide_testsrc2", 1928, 128);
      use_file(job, "testsrc2", 1, 0);
      job.pitch += 256;
      prepare(job);
      run_job(job);
      check_end("wide testsrc2");

      job = new_job("wide_gradient_past_edge", 1928, 128);
      use_synth(job, KME_SYN_GRADIENT, 0, 44);
      job.rx  = 32;
      job.cap = 32;
      prepare(job);
      run_job(job);
      check_end("wide gradient past the window");
      if (job.edge_flags == 0)
        fail("wide_gradient_past_edge: no record has the edge flag");
    endtask

    // Flat pictures, where every cost ties and the zero vector wins
    task test_flat();
      kme_tb_job jobs[2];

      jobs[0] = new_job("flat_equal_zero_table", 200, 136);
      use_synth(jobs[0], KME_SYN_FLAT, 90, 90);
      foreach (jobs[0].cost[i]) jobs[0].cost[i] = 0;
      jobs[1] = new_job("flat_offset_constant_table", 200, 136);
      use_synth(jobs[1], KME_SYN_FLAT, 200, 37);
      jobs[1].pitch += 128;
      foreach (jobs[1].cost[i]) jobs[1].cost[i] = 7;
      foreach (jobs[i]) prepare(jobs[i]);
      foreach (jobs[i]) run_job(jobs[i]);
      check_end("flat");
      foreach (jobs[i])
        if (jobs[i].zero_vectors != jobs[i].count || jobs[i].cap_flags != 0 ||
            jobs[i].edge_flags != 0)
          fail($sformatf("%s: %0d of %0d vectors zero, %0d cap and %0d edge flags", jobs[i].name,
                         jobs[i].zero_vectors, jobs[i].count, jobs[i].cap_flags,
                         jobs[i].edge_flags));
    endtask

    // Window at its minimum, maximum and an odd size, on a panned gradient
    task test_window();
      kme_tb_job jobs[3];
      int ranges[3][2] = '{'{8, 8}, '{64, 32}, '{13, 9}};

      foreach (jobs[i]) begin
        jobs[i] = new_job($sformatf("window_%0dx%0d", ranges[i][0], ranges[i][1]), 256, 192);
        use_synth(jobs[i], KME_SYN_GRADIENT, 3, 27);
        jobs[i].rx = ranges[i][0];
        jobs[i].ry = ranges[i][1];
        if (i == 2) jobs[i].pitch += 384;
        prepare(jobs[i]);
      end
      foreach (jobs[i]) run_job(jobs[i]);
      check_end("window");
      if (jobs[0].edge_flags == 0 || jobs[2].edge_flags == 0)
        fail("window: the small windows show no edge flag");
    endtask

    // Cap at 1, where every search stops on the cap, and at 32
    task test_cap();
      kme_tb_job jobs[3];

      jobs[0] = new_job("cap1_mandelbrot", 352, 288);
      use_file(jobs[0], "mandelbrot", 1, 0);
      jobs[0].cap = 1;
      jobs[1] = new_job("cap32_mandelbrot", 352, 288);
      use_file(jobs[1], "mandelbrot", 2, 1);
      jobs[1].cap = 32;
      jobs[2] = new_job("cap1_gradient", 192, 64);
      use_synth(jobs[2], KME_SYN_GRADIENT, 0, 9);
      jobs[2].cap = 1;
      foreach (jobs[i]) prepare(jobs[i]);
      foreach (jobs[i]) run_job(jobs[i]);
      check_end("cap");
      if (jobs[0].cap_flags != jobs[0].count || jobs[2].cap_flags != jobs[2].count)
        fail("cap: a search at cap 1 ended without the cap flag");
    endtask

    // Jobs of different shapes queued two deep
    task test_queue();
      kme_tb_job jobs[4];
      int value;

      jobs[0] = new_job("queue_testsrc2", 352, 288);
      use_file(jobs[0], "testsrc2", 2, 1);
      jobs[1] = new_job("queue_noise_high_base", 200, 96);
      use_synth(jobs[1], KME_SYN_NOISE, 5, 6);
      jobs[1].rx    = 13;
      jobs[1].ry    = 9;
      jobs[1].cap   = 5;
      jobs[1].limit = 7;
      jobs[1].pitch = 512;
      foreach (jobs[1].cost[i]) jobs[1].cost[i] = $urandom_range('hFFFF);
      jobs[2] = new_job("queue_gradient_across_4g", 648, 72);
      use_synth(jobs[2], KME_SYN_GRADIENT, 11, 30);
      jobs[2].rx    = 32;
      jobs[2].ry    = 16;
      jobs[2].cap   = 32;
      jobs[2].limit = 20;
      jobs[3] = new_job("queue_mandelbrot", 352, 288);
      use_file(jobs[3], "mandelbrot", 1, 0);
      jobs[3].rx  = 24;
      jobs[3].ry  = 12;
      jobs[3].cap = 9;

      prepare(jobs[0]);
      next_base = 'h12_3400_0000;
      prepare(jobs[1]);
      next_base = 64'hFFFE_0000;
      prepare(jobs[2]);
      prepare(jobs[3]);

      for (int i = 0; i < 3; i++) run_job(jobs[i]);
      reg_read(`KME_REG_STATUS, value);
      if (jobs[0].status < 0 && (value[`KME_STS_QUEUE] != 2 || !value[`KME_STS_BUSY]))
        fail($sformatf("queue: STATUS %h with one job running and two queued", value));
      wait_jobs();
      run_job(jobs[3]);
      check_end("queue");
    endtask

    // Submit check by rule group, then overflow of the queue
    task test_reject();
      kme_tb_job good;
      kme_tb_job bad;
      kme_tb_job widest;
      kme_tb_job tallest;
      kme_tb_job jobs[$];
      string     names[$];
      int        trailers;

      good = new_job("reject_base", 64, 64);
      use_synth(good, KME_SYN_NOISE, 21, 22);
      prepare(good);
      names = '{"width 56", "width 4104", "width 100", "height 63", "height 2305",
                "rx 7", "rx 65", "ry 7", "ry 33", "cap 0", "cap 33", "limit 0", "limit 33",
                "cur base 64", "ref0 base 32", "pitch 192", "pitch below width",
                "block 8x8", "block 32x32", "block 64x64", "two refs", "ten bit", "spatial",
                "coloc", "field write", "early"};
      foreach (names[i]) begin
        bad = new_job({"reject ", names[i]}, 64, 64);
        bad.cur.base  = good.cur.base;
        bad.ref0.base = good.ref0.base;
        bad.ref1_base = good.ref0.base;
        bad.frd_base  = 'h40_0000;
        bad.fwr_base  = 'h50_0000;
        bad.field_pitch = 32;
        case (i)
          0:  bad.width  = 56;
          1:  begin bad.width = 4104; bad.pitch = 4224; end
          2:  bad.width  = 100;
          3:  bad.height = 63;
          4:  bad.height = 2305;
          5:  bad.rx     = 7;
          6:  bad.rx     = 65;
          7:  bad.ry     = 7;
          8:  bad.ry     = 33;
          9:  bad.cap    = 0;
          10: bad.cap    = 33;
          11: bad.limit  = 0;
          12: bad.limit  = 33;
          13: bad.cur.base  = good.cur.base + 64;
          14: bad.ref0.base = good.ref0.base + 32;
          15: bad.pitch  = 192;
          16: begin bad.width = 256; bad.pitch = 128; end
          17: bad.mode   = 0;
          18: bad.mode   = 2;
          19: bad.mode   = 3;
          20: bad.mode   = 32'h5;
          21: bad.mode   = 32'h9;
          22: bad.mode   = 32'h11;
          23: bad.mode   = 32'h21;
          24: bad.mode   = 32'h41;
          default: bad.early = 100;
        endcase
        write_job(bad, 0);
        submit(bad, 0);
        tick(4);
        reg_expect(`KME_REG_IRQ_STATUS, IRQ_CFG_ERR, {"submit of ", names[i]});
        reg_expect(`KME_REG_STATUS, 0, {"STATUS after the submit of ", names[i]});
        reg_write(`KME_REG_IRQ_STATUS, IRQ_CFG_ERR);
      end

      // Unused bases and field pitch are not checked, and the lower limits pass
      good.ref1_base   = good.ref0.base + 8;
      good.frd_base    = 'h77;
      good.fwr_base    = 'h13;
      good.field_pitch = 3;
      good.rx    = 8;
      good.ry    = 8;
      good.cap   = 1;
      good.limit = 1;
      prepare(good);
      run_job(good);
      check_end("reject, then a job at the lower limits");

      // The upper limits pass, at the widest and the tallest picture
      widest = new_job("accept_width_4096", 4096, 64);
      use_synth(widest, KME_SYN_GRADIENT, 0, 50);
      widest.cap = 32;
      tallest = new_job("accept_height_2304", 64, 2304);
      use_synth(tallest, KME_SYN_NOISE, 5, 6);
      tallest.cap = 32;
      prepare(widest);
      prepare(tallest);
      run_job(widest);
      run_job(tallest);
      check_end("jobs at the upper limits");
      trailers = sb.trailers;

      // Overflow: one job held running by the stream, two queued, then two more
      for (int i = 0; i < 3; i++) begin
        kme_tb_job job = new_job($sformatf("overflow_%0d", i), i != 0 ? 64 : 352,
                                 i != 0 ? 64 : 288);
        if (i == 0) use_file(job, "noise", 1, 0);
        else use_synth(job, KME_SYN_NOISE, 30 + i, 40 + i);
        prepare(job);
        jobs.push_back(job);
      end
      sink.pause = 1;
      foreach (jobs[i]) run_job(jobs[i]);
      reg_expect(`KME_REG_STATUS, 1 << `KME_STS_BUSY | 2 << 1, "STATUS with two jobs queued");
      bad = new_job("overflow_extra", 64, 64);
      bad.cur  = jobs[1].cur;
      bad.ref0 = jobs[1].ref0;
      write_job(bad, 0);
      submit(bad, 0);
      tick(4);
      reg_expect(`KME_REG_IRQ_STATUS, IRQ_OVERFLOW, "submit with a full queue");
      reg_write(`KME_REG_IRQ_STATUS, IRQ_OVERFLOW);
      bad.cap = 0;
      write_job(bad, 0);
      submit(bad, 0);
      tick(4);
      reg_expect(`KME_REG_IRQ_STATUS, IRQ_CFG_ERR, "failing submit with a full queue");
      reg_write(`KME_REG_IRQ_STATUS, IRQ_CFG_ERR);
      reg_expect(`KME_REG_STATUS, 1 << `KME_STS_BUSY | 2 << 1, "STATUS after the overflow");
      sink.pause = 0;
      check_end("overflow");
      if (sb.trailers != trailers + 3)
        fail($sformatf("overflow: %0d trailers, expected 3", sb.trailers - trailers));
    endtask

    // Abort in mid-frame, with a queued job, at completion, and when idle
    task test_abort();
      kme_tb_job first;
      kme_tb_job queued;
      kme_tb_job after;
      int        value;
      int        ready_pct = sink.ready_pct;

      // Mid-frame, held draining by the stream, with a submit during the drain
      first = new_job("abort_mid_frame", 352, 288);
      use_file(first, "noise", 2, 1);
      after = new_job("abort_submitted_in_drain", 128, 96);
      use_synth(after, KME_SYN_GRADIENT, 4, 10);
      prepare(first);
      prepare(after);
      run_job(first);
      write_job(after, 0);
      wait_records(first, 60);
      sink.pause = 1;
      first.allowed = ALLOW_ABORTED;
      abort();
      reg_read(`KME_REG_STATUS, value);
      if (!value[`KME_STS_BUSY] || !value[`KME_STS_DRAINING])
        fail($sformatf("abort: STATUS %h while the drain is held", value));
      submit(after);
      reg_read(`KME_REG_STATUS, value);
      if (value[`KME_STS_QUEUE] != 1 || !value[`KME_STS_DRAINING])
        fail($sformatf("abort: STATUS %h after a submit in the drain", value));
      tick(200);
      sink.pause = 0;
      check_end("abort in mid-frame", IRQ_ABORTED);
      if (after.status != ST_DONE) fail("abort: the job submitted in the drain did not finish");

      // Running job aborted, queued job flushed
      first = new_job("abort_with_queue", 352, 288);
      use_file(first, "testsrc2", 1, 0);
      queued = new_job("abort_queued", 96, 64);
      use_synth(queued, KME_SYN_NOISE, 7, 8);
      prepare(first);
      prepare(queued);
      run_job(first);
      run_job(queued);
      wait_records(first, 100);
      first.allowed  = ALLOW_ABORTED;
      queued.allowed = ALLOW_FLUSHED;
      abort();
      check_end("abort with a queued job", IRQ_ABORTED);

      // Abort near the completion cycle: one of the last records is offered,
      // then the abort follows, some of the time with a job queued
      for (int step = 0; step < 8; step++) begin
        int back  = 3 - step / 2;
        int delay = step % 2;
        bit with_queue = step == 1 || step == 2 || step == 5 || step == 6;

        first = new_job($sformatf("abort_at_end_%0d", step), 64 + 8 * step, 64);
        use_synth(first, KME_SYN_NOISE, 50 + step, 60 + step);
        prepare(first);
        queued = null;
        if (with_queue) begin
          queued = new_job($sformatf("abort_at_end_queued_%0d", step), 64, 64);
          use_synth(queued, KME_SYN_GRADIENT, step, 5);
          prepare(queued);
        end
        first.allowed = ALLOW_DONE | ALLOW_ABORTED;
        if (queued != null) queued.allowed = ALLOW_FLUSHED | ALLOW_ABORTED;
        sink.ready_pct = 100;
        run_job(first);
        if (queued != null) run_job(queued);
        wait_records(first, first.records.size() - 1 - back);
        while (sink.tvalid !== 1 && first.status < 0) tick();
        tick(delay);
        abort(0);
        check_end($sformatf("abort near completion, step %0d", step), IRQ_ABORTED);
        note($sformatf("abort %0d records before the end, %0d cycles later: %s, %0d of %0d records%s",
                       back, delay, status_name(first.status), first.count,
                       first.records.size(),
                       queued == null ? "" : {", queued job ", status_name(queued.status)}));
        if (queued != null && first.status == ST_ABORTED && queued.status != ST_FLUSHED)
          fail("abort near completion: the queued job ran after the running job was aborted");
      end
      sink.ready_pct = ready_pct;

      // Abort with nothing running
      abort();
      check_end("abort when idle", IRQ_ABORTED);
    endtask

    // AXI error in mid-picture, then a clean job
    task test_slverr();
      kme_tb_job failing;
      kme_tb_job queued;
      kme_tb_job clean;
      kme_tb_job drained;
      longint    queued_at;

      if (memory.slverr_burst == 0) memory.slverr_burst = 120;
      failing = new_job("slverr_failing", 352, 288);
      use_file(failing, "mandelbrot", 1, 0);
      failing.allowed = ALLOW_ERROR | ALLOW_DONE;
      queued = new_job("slverr_queued", 352, 288);
      use_synth(queued, KME_SYN_NOISE, 3, 4);
      queued.cost    = failing.cost;
      queued.allowed = ALLOW_FLUSHED | ALLOW_DONE | ALLOW_ERROR;
      clean = new_job("slverr_clean_after", 352, 288);
      use_file(clean, "mandelbrot", 2, 1);
      prepare(failing);
      prepare(queued);
      prepare(clean);

      // The queued job differs only in bases and tag, so it is queued well
      // before the failing read returns. The statuses are checked after both
      // trailers, because a burst number past the failing job's reads hits a
      // later job instead.
      run_job(failing);
      write_job(queued, 0, 1);
      submit(queued);
      queued_at = cycle();
      wait_jobs();
      if (!memory.slverr_sent)
        fail($sformatf("slverr: the job made fewer than %0d reads of the chosen picture",
                       memory.slverr_burst));
      if (memory.slverr_cycle <= queued_at)
        fail($sformatf("slverr: the error beat came at cycle %0d, before the queued submit at %0d",
                       memory.slverr_cycle, queued_at));
      if (failing.status != ST_ERROR || queued.status != ST_FLUSHED)
        fail($sformatf("slverr: the failing job ended %s and the queued job %s, error on burst %0d",
                       status_name(failing.status), status_name(queued.status),
                       memory.slverr_burst));
      check_end("slverr");
      reg_expect(`KME_REG_ERR_ADDR_LO, memory.slverr_addr[31:0], "ERR_ADDR_LO");
      reg_expect(`KME_REG_ERR_ADDR_HI, 32'(memory.slverr_addr[39:32]), "ERR_ADDR_HI");
      reg_expect(`KME_REG_ERR_INFO, (failing.tag & 'hFFFF) << 16 | 2 << 4 | memory.slverr_area,
                 "ERR_INFO");
      note($sformatf("slverr: error at %h, source %0d, after %0d of %0d records",
                     memory.slverr_addr, memory.slverr_area, failing.count, failing.records.size()));

      run_job(clean);
      check_end("clean job after slverr");
      reg_expect(`KME_REG_ERR_ADDR_LO, memory.slverr_addr[31:0], "ERR_ADDR_LO kept");
      reg_expect(`KME_REG_ERR_INFO, (failing.tag & 'hFFFF) << 16 | 2 << 4 | memory.slverr_area,
                 "ERR_INFO kept");

      // Every read returns SLVERR once an abort is accepted, and the job stays aborted
      drained = new_job("slverr_in_abort_drain", 352, 288);
      use_file(drained, "testsrc2", 2, 1);
      prepare(drained);
      run_job(drained);
      wait_records(drained, 40);
      drained.allowed = ALLOW_ABORTED;
      abort(0);
      memory.error_all = 1;
      wait_jobs();
      memory.error_all = 0;
      check_end("slverr in an abort drain", IRQ_ABORTED);
      note($sformatf("slverr in an abort drain: %0d error beats, %0d of %0d records",
                     memory.error_beats - 1, drained.count, drained.records.size()));
      if (memory.error_beats < 2)
        fail("slverr in an abort drain: no read was in flight after the abort");
    endtask

    // One frame pair with the stream ready as the plusarg sets
    task test_stream();
      kme_tb_job job = new_job("stream_backpressure", 352, 288);
      use_file(job, "testsrc2", 2, 1);
      job.pitch += 128;
      prepare(job);
      run_job(job);
      check_end("stream backpressure");
    endtask

    // Reset in mid-traffic, accesses in the first cycle after it, then a job
    task test_reset();
      kme_tb_job lost;
      kme_tb_job queued;
      kme_tb_job clean;
      int        id_value;
      longint    released;

      lost = new_job("reset_lost", 352, 288);
      use_file(lost, "testsrc2", 1, 0);
      queued = new_job("reset_lost_queued", 64, 64);
      use_synth(queued, KME_SYN_NOISE, 1, 2);
      clean = new_job("reset_clean_after", 352, 288);
      use_file(clean, "noise", 2, 1);
      prepare(lost);
      prepare(queued);
      prepare(clean);
      run_job(lost);
      run_job(queued);
      wait_records(lost, 150);
      note($sformatf("reset after %0d records of %s with %0d reads in flight", lost.received,
                     lost.name, memory.in_flight));

      // Reset while a register read is waiting for its response
      fork
        begin
          int value;
          reg_read(`KME_REG_STATUS, value, 0);
        end
        begin
          tick();
          reset_dut(6);
        end
      join

      // The register port offered a read and a write in the first cycle out of reset
      released = cycle();
      fork
        reg_read(`KME_REG_ID, id_value, 0);
        reg_write(`KME_REG_IRQ_ENABLE, 32'h1F, 0);
      join
      if (id_value !== `KME_ID_VALUE)
        fail($sformatf("reset: ID read in the first cycle gives %h", id_value));
      note($sformatf("first accesses after reset: AR accepted %0d, AW %0d and W %0d cycles after release",
                     axil.ar_cycle - released, axil.aw_cycle - released, axil.w_cycle - released));
      reg_expect(`KME_REG_IRQ_ENABLE, 32'h1F, "IRQ_ENABLE written in the first cycle");
      reg_write(`KME_REG_IRQ_ENABLE, 0);
      check_reset_values("after reset in mid-traffic");
      check_register_masks();

      run_job(clean);
      check_end("clean job after reset");
    endtask

    // From a random initial state: reset values and a small job
    task test_random_init();
      kme_tb_job job = new_job("random_init", 128, 96);
      use_synth(job, KME_SYN_GRADIENT, 2, 7);
      check_reset_values("after reset from a random state");
      prepare(job);
      run_job(job);
      check_end("random initial state");
    endtask

    // Read limit as the plusarg sets it
    task test_limit();
      kme_tb_job job;
      if (read_limit <= 4) begin
        job = new_job($sformatf("limit%0d", read_limit), 128, 128);
        use_synth(job, KME_SYN_NOISE, 9, 10);
      end else begin
        job = new_job($sformatf("limit%0d", read_limit), 352, 288);
        use_file(job, "testsrc2", 1, 0);
      end
      prepare(job);
      run_job(job);
      check_end("read limit");
      if (job.max_in_flight > read_limit || job.max_in_flight == 0)
        fail($sformatf("limit: %0d reads in flight at most, limit %0d", job.max_in_flight,
                       read_limit));
    endtask

    // Random shapes, windows, caps, limits, pitches and cost tables, queued
    // up to two deep, with the stream ready changed for every job
    task test_random();
      int jobs = 12;
      void'($value$plusargs("jobs=%d", jobs));

      for (int i = 0; i < jobs; i++) begin
        kme_tb_job job = new_job($sformatf("random_%0d", i), 64 + 8 * $urandom_range(56),
                                 64 + $urandom_range(160));
        case ($urandom_range(2))
          0: use_synth(job, KME_SYN_NOISE, $urandom_range(1000), $urandom_range(1000));
          1: use_synth(job, KME_SYN_GRADIENT, $urandom_range(100), $urandom_range(100));
          default: use_synth(job, KME_SYN_GRADIENT, 0, $urandom_range(20));
        endcase
        job.rx    = $urandom_range(64, 8);
        job.ry    = $urandom_range(32, 8);
        job.cap   = $urandom_range(32, 1);
        job.limit = $urandom_range(32, 6);
        job.pitch += 128 * $urandom_range(2);
        case ($urandom_range(3))
          0: foreach (job.cost[k]) job.cost[k] = 0;
          1: foreach (job.cost[k]) job.cost[k] = $urandom_range('hFFFF);
          default: random_costs(job, $urandom_range(40));
        endcase
        prepare(job);
        while (sb.pending.size() >= 3) tick();
        sink.ready_pct = $urandom_range(100, 5);
        run_job(job);
      end
      check_end("random jobs");
    endtask

    // Interrupt follows the enabled status bits
    task test_irq();
      kme_tb_job job;
      kme_tb_job bad;
      longint    ended;

      job = new_job("irq_done", 128, 64);
      use_synth(job, KME_SYN_NOISE, 12, 13);
      prepare(job);
      reg_write(`KME_REG_IRQ_ENABLE, IRQ_DONE);
      tick(4);
      if (ctl.irq !== 0) fail("irq: high before any event");
      ctl.irq_rise = -1;
      run_job(job);
      wait_jobs();
      ended = sb.last_trailer_cycle;
      tick(8);
      if (ctl.irq !== 1 || ctl.irq_rise < ended - 1 || ctl.irq_rise > ended + 3)
        fail($sformatf("irq: rose at cycle %0d, the done trailer was accepted at %0d", ctl.irq_rise,
                       ended));
      reg_expect(`KME_REG_IRQ_STATUS, IRQ_DONE, "irq: IRQ_STATUS after the job");
      ctl.irq_fall = -1;
      reg_write(`KME_REG_IRQ_STATUS, IRQ_DONE);
      sb.irq_expect = 0;
      ended = axil.write_cycle;
      tick(3);
      if (ctl.irq !== 0 || ctl.irq_fall < 0 || ctl.irq_fall > ended + 3)
        fail($sformatf("irq: fell at cycle %0d, the clear ended at %0d", ctl.irq_fall, ended));

      // A status bit that is not enabled keeps irq low until it is enabled
      bad = new_job("irq_cfg_err", 64, 64);
      bad.cur  = job.cur;
      bad.ref0 = job.ref0;
      bad.rx   = 100;
      write_job(bad, 0);
      submit(bad, 0);
      tick(8);
      if (ctl.irq !== 0) fail("irq: high for CFG_ERR while only DONE is enabled");
      reg_write(`KME_REG_IRQ_ENABLE, IRQ_DONE | IRQ_CFG_ERR);
      tick(4);
      if (ctl.irq !== 1) fail("irq: low with CFG_ERR set and enabled");
      reg_write(`KME_REG_IRQ_ENABLE, 0);
      tick(4);
      if (ctl.irq !== 0) fail("irq: high with every enable clear");
      reg_write(`KME_REG_IRQ_STATUS, IRQ_CFG_ERR);
      reg_write(`KME_REG_IRQ_ENABLE, 32'h1F);
      tick(4);
      if (ctl.irq !== 0) fail("irq: high after every status bit was cleared");
      reg_write(`KME_REG_IRQ_ENABLE, 0);
      check_end("irq");
    endtask

    // -------------------------------------------------------------------------
    // Main
    // -------------------------------------------------------------------------
    task run();
      tick();
      ctl.rst_n <= 0;
      tick(random_init ? 16 : 8);
      ctl.rst_n <= 1;
      tick(2);
      note($sformatf("test %s, input folder %s, read limit %0d", test_name, input_dir,
                     read_limit));

      case (test_name)
        "cif":         test_pairs(352, 288, 2);
        "hd":          test_pairs(1280, 720, 1);
        "wide":        test_wide();
        "flat":        test_flat();
        "window":      test_window();
        "cap":         test_cap();
        "queue":       test_queue();
        "reject":      test_reject();
        "abort":       test_abort();
        "slverr":      test_slverr();
        "stream":      test_stream();
        "reset":       test_reset();
        "random_init": test_random_init();
        "limit":       test_limit();
        "irq":         test_irq();
        "random":      test_random();
        default:       fail($sformatf("unknown test '%s'", test_name));
      endcase

      tick(20);
      if (!sb.idle()) fail("jobs still pending at the end");
      if (memory.in_flight != 0) fail($sformatf("%0d reads in flight at the end", memory.in_flight));
      if (sink.tvalid !== 0) fail("a stream beat is offered at the end");
      if (sink.accepted != longint'(sb.records) + longint'(sb.trailers))
        fail($sformatf("%0d stream beats accepted, %0d reached the scoreboard", sink.accepted,
                       sb.records + sb.trailers));
      note($sformatf("%0d jobs ended, %0d records, %0d trailers, %0d cycles", sb.finished.size(),
                     sb.records, sb.trailers, cycle()));
    endtask
  endclass

endpackage
