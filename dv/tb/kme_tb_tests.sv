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
                "ref1 base 64 with two refs",
                "10-bit pitch below twice the width", "field read base 16",
                "field read pitch 144", "field read pitch below the units",
                "field write base 8", "field write pitch below the units",
                "field read and write pitch below the units"};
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
          17: begin bad.two_ref = 1; bad.ref1_base = good.ref0.base + 64; end
          18: begin bad.ten_bit = 1; bad.width = 128; bad.pitch = 128; end
          19: begin bad.coloc = 1; bad.frd_base += 16; end
          20: begin bad.coloc = 1; bad.width = 256; bad.pitch = 256; bad.field_pitch = 144; end
          21: begin bad.coloc = 1; bad.width = 264; bad.pitch = 384; bad.field_pitch = 128; end
          22: begin bad.field_wr = 1; bad.fwr_base += 8; end
          23: begin bad.field_wr = 1; bad.width = 512; bad.pitch = 512; bad.field_pitch = 224; end
          default: begin
            bad.coloc       = 1;
            bad.field_wr    = 1;
            bad.width       = 4096;
            bad.pitch       = 4096;
            bad.field_pitch = 480;
          end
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

    // One abort in mid-job, then a new job from an idle engine
    task test_abort_restart();
      kme_tb_job first;
      kme_tb_job after;

      first = new_job("restart_aborted", 352, 288);
      use_file(first, generator, 2, 1);
      after = new_job("restart_after", 128, 96);
      use_synth(after, KME_SYN_GRADIENT, 4, 10);
      prepare(first);
      prepare(after);
      run_job(first);
      wait_records(first, 60);
      first.allowed = ALLOW_ABORTED;
      abort();
      check_end("abort in mid-job", IRQ_ABORTED);
      run_job(after);
      check_end("job after the abort");
      if (after.status != ST_DONE) fail("abort_restart: the job after the abort did not finish");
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

      // At 8x8 the first 40 records can arrive while no read is in flight,
      // so the abort also waits for one
      while (memory.in_flight == 0 && drained.status < 0) tick();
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
    // Helpers of the edge, sweep and stress scenarios
    // -------------------------------------------------------------------------
    // Same pictures and parameters with a tag of its own, so the memory is
    // filled once for a whole sweep
    function kme_tb_job clone_job(kme_tb_job source, string name);
      kme_tb_job job = new_job(name, source.width, source.height);
      job.pitch = source.pitch;
      job.rx    = source.rx;
      job.ry    = source.ry;
      job.cap   = source.cap;
      job.limit = source.limit;
      job.cost  = source.cost;
      job.cur   = source.cur;
      job.ref0  = source.ref0;
      job.ref1  = source.ref1;
      job.mode        = source.mode;
      job.two_ref     = source.two_ref;
      job.ten_bit     = source.ten_bit;
      job.spatial     = source.spatial;
      job.coloc       = source.coloc;
      job.field_wr    = source.field_wr;
      job.early       = source.early;
      job.ref1_base   = source.ref1_base;
      job.frd_base    = source.frd_base;
      job.fwr_base    = source.fwr_base;
      job.field_pitch = source.field_pitch;
      job.high_bits   = source.high_bits;
      job.in_place    = source.in_place;
      job.field_ready = source.field_ready;
      job.field_in    = source.field_in;
      expect_job(job);
      sb.loaded = job;
      return job;
    endfunction

    // Rows of a clip frame, read as frames of a shorter picture of the same width
    function void use_clip_rows(kme_tb_job job, string name, int clip_height, int frame_cur,
                                int frame_ref);
      int step = clip_height / job.height;
      if (clip_height % job.height != 0)
        fail($sformatf("clip height %0d is not a multiple of %0d", clip_height, job.height));
      use_file(job, name, frame_cur, frame_ref);
      job.cur.stem   = $sformatf("%s/%s_%0dx%0d", input_dir, name, job.width, clip_height);
      job.ref0.stem  = job.cur.stem;
      job.ref1.stem  = job.cur.stem;
      job.cur.frame  *= step;
      job.ref0.frame *= step;
      job.ref1.frame *= step;
    endfunction

    function void shape_costs(kme_tb_job job, int shape);
      for (int i = 0; i < 64; i++)
        case (shape)
          0:       job.cost[i] = 0;
          1:       job.cost[i] = 'hFFFF;
          2:       job.cost[i] = 1040 * i;
          3:       job.cost[i] = 'hFFFF - 1040 * i;
          4:       job.cost[i] = i == 0 ? 0 : 'hFFFF;
          5:       job.cost[i] = i == 0 ? 'hFFFF : 0;
          6:       job.cost[i] = i % 2 ? 'hFFFF : 0;
          7:       job.cost[i] = 16 * i * i < 'hFFFF ? 16 * i * i : 'hFFFF;
          default: job.cost[i] = 2 * i;
        endcase
    endfunction

    function string shape_name(int shape);
      case (shape)
        0:       return "zero";
        1:       return "all_ones";
        2:       return "rising";
        3:       return "falling";
        4:       return "wall_past_zero";
        5:       return "wall_at_zero";
        6:       return "alternating";
        7:       return "quadratic";
        default: return "gentle";
      endcase
    endfunction

    // Expected records with vector x equal to mvx and block x in [x_low, x_high]
    function int count_mv_x(kme_tb_job job, int mvx, int x_low, int x_high);
      int count = 0;
      foreach (job.records[i]) begin
        int bx = int'(job.records[i][`KME_B_BLOCK_X]);
        if (int'($signed(job.records[i][`KME_B_MV_X])) == mvx && bx >= x_low && bx <= x_high)
          count++;
      end
      return count;
    endfunction

    function int count_mv_y(kme_tb_job job, int mvy);
      int count = 0;
      foreach (job.records[i])
        if (int'($signed(job.records[i][`KME_B_MV_Y])) == mvy) count++;
      return count;
    endfunction

    function int count_mv(kme_tb_job job, int mvx, int mvy);
      int count = 0;
      foreach (job.records[i])
        if (int'($signed(job.records[i][`KME_B_MV_X])) == mvx &&
            int'($signed(job.records[i][`KME_B_MV_Y])) == mvy)
          count++;
      return count;
    endfunction

    // The noise generator steps its state by a fixed constant per sample, so
    // a seed advanced by k steps gives the same noise k samples later. The
    // reference then matches the current picture at vector (mvx, mvy), away
    // from the picture edges.
    function void use_shifted_noise(kme_tb_job job, int seed, int mvx, int mvy);
      bit [31:0] step = 32'h9E37_79B9;
      bit [31:0] skip = 32'(-mvy * job.width - mvx);
      use_synth(job, KME_SYN_NOISE, seed, int'(32'(seed) + skip * step));
    endfunction

    task run_checked(kme_tb_job job, string what, int irq_extra = 0);
      write_job(job, 0, 1);
      submit(job);
      check_end(what, irq_extra);
    endtask

    // No read is issued once an abort is accepted. An AR already offered may
    // still complete, so the count is taken a few cycles after the abort.
    task expect_no_reads(string what, int cycles);
      longint unsigned bursts;
      tick(24);
      bursts = memory.bursts;
      tick(cycles);
      if (memory.bursts != bursts)
        fail($sformatf("%s: %0d reads issued after the abort", what, memory.bursts - bursts));
    endtask

    // -------------------------------------------------------------------------
    // Smallest pictures
    // -------------------------------------------------------------------------
    task test_tiny();
      kme_tb_job jobs[$];
      int        sizes[10][2] = '{'{64, 64}, '{64, 64}, '{64, 64}, '{64, 64}, '{64, 72},
                                  '{72, 64}, '{72, 72}, '{64, 65}, '{80, 64}, '{64, 64}};

      foreach (sizes[i]) begin
        kme_tb_job job = new_job($sformatf("tiny_%0d_%0dx%0d", i, sizes[i][0], sizes[i][1]),
                                 sizes[i][0], sizes[i][1]);
        job.cap = 32;
        case (i)
          0: use_synth(job, KME_SYN_NOISE, 401, 402);
          1: begin
            use_synth(job, KME_SYN_GRADIENT, 0, 64);
            shape_costs(job, 0);
          end
          2: begin
            use_synth(job, KME_SYN_GRADIENT, 0, 2);
            shape_costs(job, 3);
          end
          3: begin
            use_synth(job, KME_SYN_NOISE, 403, 404);
            shape_costs(job, 3);
          end
          4: use_synth(job, KME_SYN_NOISE, 405, 406);
          5: begin
            use_synth(job, KME_SYN_GRADIENT, 0, -2);
            shape_costs(job, 3);
          end
          6: begin
            use_synth(job, KME_SYN_NOISE, 407, 408);
            shape_costs(job, 3);
          end
          7: begin
            use_synth(job, KME_SYN_GRADIENT, 7, 1);
            job.rx = 8;
            job.ry = 8;
          end
          8: begin
            use_synth(job, KME_SYN_NOISE, 409, 410);
            job.rx  = 17;
            job.ry  = 31;
            job.cap = 3;
          end
          default: begin
            use_synth(job, KME_SYN_NOISE, 411, 412);
            job.limit = 1;
            job.pitch = 65408;
          end
        endcase
        prepare(job);
        jobs.push_back(job);
      end
      foreach (jobs[i]) begin
        while (sb.pending.size() >= 3) tick();
        write_job(jobs[i], i % 3 == 0, 1);
        submit(jobs[i]);
      end
      check_end("tiny pictures");
    endtask

    // One CTU column of many bands, and one band of many CTUs
    task test_long();
      kme_tb_job jobs[5];

      jobs[0] = new_job("long_64x2304_noise", 64, 2304);
      use_synth(jobs[0], KME_SYN_NOISE, 501, 502);
      jobs[0].cap   = 32;
      jobs[0].pitch = 65408;
      jobs[1] = new_job("long_64x2304_falling", 64, 2304);
      use_synth(jobs[1], KME_SYN_GRADIENT, 0, 2);
      shape_costs(jobs[1], 3);
      jobs[1].rx  = 8;
      jobs[1].cap = 32;
      jobs[2] = new_job("long_4096x64_noise", 4096, 64);
      use_synth(jobs[2], KME_SYN_NOISE, 503, 504);
      jobs[2].pitch = 65408;
      jobs[3] = new_job("long_4096x64_right_edge", 4096, 64);
      use_synth(jobs[3], KME_SYN_GRADIENT, 0, 64);
      shape_costs(jobs[3], 8);
      jobs[3].cap = 32;
      jobs[4] = new_job("long_4096x72_rx8", 4096, 72);
      use_synth(jobs[4], KME_SYN_GRADIENT, 0, 8);
      jobs[4].rx    = 8;
      jobs[4].ry    = 8;
      jobs[4].pitch = 4224;

      for (int i = 0; i < 4; i++) prepare(jobs[i]);
      next_base = 64'hFF_FFC0_0000;
      prepare(jobs[4]);
      foreach (jobs[i]) begin
        while (sb.pending.size() >= 3) tick();
        write_job(jobs[i], 0, 1);
        submit(jobs[i]);
      end
      check_end("long pictures");
      if (count_mv_x(jobs[3], 64, 0, 4095) == 0 || count_mv_x(jobs[4], 8, 0, 4095) == 0)
        fail("long: no vector on the window edge");
    endtask

    // -------------------------------------------------------------------------
    // Vectors on the window edge in the first and last CTU of a row
    // -------------------------------------------------------------------------
    // A gradient reference shifted by the window range gives exact matches
    // inside the picture. A falling cost table pulls every vector to the
    // window edge, so the last CTU reads past the right edge and the first
    // CTU past the left.
    task test_edge_mv();
      kme_tb_job jobs[$];
      // width, height, rx, ry, cur seed, ref seed, cost shape
      int        cases[19][7] = '{
          '{  64, 64,  8,  8,    0,    8, 0}, '{  64, 64, 16,  8,    0,  -16, 0},
          '{ 256, 64, 48,  8,    0,   48, 0}, '{ 256, 64, 48,  8,    0,  -48, 0},
          '{1000, 64, 40, 16, -112, -152, 0}, '{1000, 64, 40, 16,  -56,  -16, 0},
          '{ 264, 72, 64, 32, -120,  -56, 8}, '{ 264, 72, 64, 32, -120, -184, 8},
          '{ 328, 64, 20,  8,    0,   23, 0}, '{ 328, 64, 20,  8,    0,  -23, 0},
          '{  72, 72, 13,  9,    0,    2, 3}, '{  72, 72, 13,  9,    0,   -2, 3},
          '{ 200, 64, 31, 16,    0,    2, 3}, '{ 200, 64, 31, 16,    0,   -2, 3},
          '{1000, 64, 40, 16,    0,    2, 3}, '{  64, 64, 48,  8,    0,    2, 3},
          '{  64, 64, 48,  8,    0,   -2, 3}, '{ 136, 72, 48,  8,    0,   -2, 3},
          '{ 200, 72, 24, 32,    0,    2, 3}};
      // width, height, rx, ry, vector x, vector y, cost shape
      int        shifts[6][7] = '{
          '{ 136, 72,  8,  8,   1,  1, 0}, '{ 136, 72,  8,  8,   8,  8, 3},
          '{ 136, 72,  8,  8,  -8,  8, 3}, '{ 200, 72, 13,  9,  13, -9, 3},
          '{ 200, 72, 13,  9, -13, -9, 3}, '{  72, 72,  8,  8,   2, -1, 0}};

      foreach (cases[i]) begin
        int        sign = cases[i][5] > cases[i][4] ? 1 : -1;
        int        last = 64 * (ceil_div(cases[i][0], 64) - 1);
        kme_tb_job job  = new_job($sformatf("edge_%0d_%0dx%0d_rx%0d_%s%s", i, cases[i][0],
                                            cases[i][1], cases[i][2], sign > 0 ? "plus" : "minus",
                                            cases[i][6] == 3 ? "_pulled" : ""),
                                  cases[i][0], cases[i][1]);
        use_synth(job, KME_SYN_GRADIENT, cases[i][4], cases[i][5]);
        job.rx  = cases[i][2];
        job.ry  = cases[i][3];
        job.cap = 32;
        shape_costs(job, cases[i][6]);
        if (i % 4 == 1) job.pitch += 128;
        prepare(job);
        note($sformatf("%s: %0d and %0d expected vectors at x %0d in the first and last CTU",
                       job.name, count_mv_x(job, sign * job.rx, 0, 63),
                       count_mv_x(job, sign * job.rx, last, job.width - 1), sign * job.rx));
        if (count_mv_x(job, sign * job.rx, 0, job.width - 1) == 0)
          fail($sformatf("%s: the model puts no vector on the window edge", job.name));
        jobs.push_back(job);
      end

      // Noise matched exactly at a vector on or inside the window edge
      foreach (shifts[i]) begin
        kme_tb_job job = new_job($sformatf("edge_noise_%0d_%0dx%0d_at_%0d_%0d", i, shifts[i][0],
                                           shifts[i][1], shifts[i][4], shifts[i][5]),
                                 shifts[i][0], shifts[i][1]);
        use_shifted_noise(job, 1500 + i, shifts[i][4], shifts[i][5]);
        job.rx  = shifts[i][2];
        job.ry  = shifts[i][3];
        job.cap = 32;
        shape_costs(job, shifts[i][6]);
        prepare(job);
        if (count_mv(job, shifts[i][4], shifts[i][5]) == 0)
          fail($sformatf("%s: the model finds the shift in no block", job.name));
        jobs.push_back(job);
      end

      foreach (jobs[i]) begin
        while (sb.pending.size() >= 3) tick();
        write_job(jobs[i], 0, 1);
        submit(jobs[i]);
      end
      check_end("window edge vectors");
    endtask

    // -------------------------------------------------------------------------
    // Heights that are not a multiple of 64, with RY 32
    // -------------------------------------------------------------------------
    task test_short_band();
      kme_tb_job jobs[$];
      kme_tb_job job;

      job = new_job("band_352x65_noise", 352, 65);
      use_synth(job, KME_SYN_NOISE, 601, 602);
      jobs.push_back(job);
      job = new_job("band_352x65_pulled", 352, 65);
      use_synth(job, KME_SYN_GRADIENT, 0, 2);
      shape_costs(job, 3);
      job.cap = 32;
      jobs.push_back(job);
      job = new_job("band_200x127_gradient", 200, 127);
      use_synth(job, KME_SYN_GRADIENT, 3, 23);
      job.cap = 32;
      jobs.push_back(job);
      job = new_job("band_200x127_pulled", 200, 127);
      use_synth(job, KME_SYN_NOISE, 603, 604);
      shape_costs(job, 3);
      job.cap = 32;
      jobs.push_back(job);
      job = new_job("band_352x72_mandelbrot", 352, 72);
      use_clip_rows(job, "mandelbrot", 288, 1, 0);
      jobs.push_back(job);
      job = new_job("band_352x96_testsrc2", 352, 96);
      use_clip_rows(job, "testsrc2", 288, 2, 1);
      job.pitch += 128;
      jobs.push_back(job);
      job = new_job("band_1280x80_noise", 1280, 80);
      use_clip_rows(job, "noise", 720, 1, 0);
      jobs.push_back(job);
      job = new_job("band_64x65_pulled", 64, 65);
      use_synth(job, KME_SYN_GRADIENT, 0, -2);
      shape_costs(job, 3);
      job.cap = 32;
      jobs.push_back(job);
      job = new_job("band_136x129_rising", 136, 129);
      use_synth(job, KME_SYN_NOISE, 605, 606);
      shape_costs(job, 7);
      jobs.push_back(job);

      foreach (jobs[i]) begin
        jobs[i].rx = i % 2 ? 64 : 24;
        jobs[i].ry = 32;
        prepare(jobs[i]);
      end
      foreach (jobs[i]) begin
        while (sb.pending.size() >= 3) tick();
        write_job(jobs[i], 0, 1);
        submit(jobs[i]);
      end
      check_end("short bands");
      if (count_mv_y(jobs[1], 32) + count_mv_y(jobs[1], -32) == 0 ||
          count_mv_y(jobs[3], 32) + count_mv_y(jobs[3], -32) == 0)
        fail("short bands: no pulled vector reaches RY");
    endtask

    // -------------------------------------------------------------------------
    // Cost tables at their extremes
    // -------------------------------------------------------------------------
    task test_cost_table();
      kme_tb_job jobs[$];
      int        caps[3] = '{1, 2, 32};

      for (int shape = 0; shape < 8; shape++)
        foreach (caps[c]) begin
          kme_tb_job job = new_job($sformatf("cost_%s_cap%0d", shape_name(shape), caps[c]),
                                   136, 72);
          case ((shape + c) % 3)
            0:       use_synth(job, KME_SYN_NOISE, 700 + shape, 710 + c);
            1:       use_synth(job, KME_SYN_GRADIENT, 0, 9);
            default: use_synth(job, KME_SYN_GRADIENT, 5, -20);
          endcase
          shape_costs(job, shape);
          job.cap = caps[c];
          job.rx  = shape == 3 || shape == 5 ? 64 : 24;
          job.ry  = shape == 3 || shape == 5 ? 32 : 12;
          prepare(job);
          jobs.push_back(job);
        end
      foreach (jobs[i]) begin
        while (sb.pending.size() >= 3) tick();
        write_job(jobs[i], 0, 1);
        submit(jobs[i]);
      end
      check_end("cost tables");
      foreach (jobs[i])
        if (jobs[i].cap == 1 && jobs[i].cap_flags != jobs[i].count)
          fail($sformatf("%s: a search at cap 1 ended without the cap flag", jobs[i].name));
    endtask

    // -------------------------------------------------------------------------
    // Job queue under random latency, limits, backpressure and overflow
    // -------------------------------------------------------------------------
    task test_storm();
      int jobs      = 40;
      int overflows = 0;
      bit done      = 0;

      void'($value$plusargs("jobs=%d", jobs));
      fork
        begin
          for (int i = 0; i < jobs; i++) begin
            kme_tb_job job;
            int        limit  = $urandom_range(32, 1);
            int        width  = 64 + 8 * $urandom_range(limit <= 2 ? 4 : 24);
            int        height = 64 + $urandom_range(limit <= 2 ? 8 : 96);

            job = new_job($sformatf("storm_%0d", i), width, height);
            case ($urandom_range(3))
              0: use_synth(job, KME_SYN_NOISE, $urandom_range(1000), $urandom_range(1000));
              1: use_synth(job, KME_SYN_GRADIENT, $urandom_range(100), $urandom_range(100));
              2: use_synth(job, KME_SYN_GRADIENT, 0, $urandom_range(40) - 20);
              default: use_synth(job, KME_SYN_FLAT, $urandom_range(255), $urandom_range(255));
            endcase
            job.rx    = $urandom_range(64, 8);
            job.ry    = $urandom_range(32, 8);
            job.cap   = $urandom_range(32, 1);
            job.limit = limit;
            job.pitch += 128 * $urandom_range(3);
            if ($urandom_range(2) == 0) shape_costs(job, $urandom_range(7));
            else random_costs(job, $urandom_range(60));
            prepare(job);

            // Full queue held by a paused stream, then one submit too many. A
            // trailer can still pass in the cycles before the pause acts, so
            // the queue is checked again after it.
            if (sb.pending.size() == 3 && $urandom_range(3) == 0) begin
              sink.pause = 1;
              tick(2);
              if (sb.pending.size() == 3) begin
                kme_tb_job extra = clone_job(job, $sformatf("storm_overflow_%0d", i));
                int        value;
                reg_read(`KME_REG_STATUS, value);
                if (value[`KME_STS_QUEUE] != 2 || !value[`KME_STS_BUSY])
                  fail($sformatf("storm: STATUS %h with three jobs accepted and the stream paused",
                                 value));
                write_job(extra, 0, 1);
                submit(extra, 0);
                tick(4);
                reg_expect(`KME_REG_IRQ_STATUS, IRQ_OVERFLOW, "storm: submit with a full queue",
                           IRQ_OVERFLOW);
                reg_write(`KME_REG_IRQ_STATUS, IRQ_OVERFLOW);
                overflows++;
              end
              sink.pause = 0;
            end

            // The queue frees a place some cycles after a trailer is accepted
            if (sb.pending.size() >= 3) begin
              while (sb.pending.size() >= 3) tick();
              tick(8);
            end
            if ($urandom_range(3) == 0) tick($urandom_range(300));
            write_job(job, $urandom_range(7) == 0, 1);
            submit(job);
            if ($urandom_range(5) == 0) begin
              sink.pause = 1;
              tick($urandom_range(3000));
              sink.pause = 0;
            end
          end
          check_end("storm");
          done = 1;
        end
        begin
          while (!done) begin
            int span = $urandom_range(3000, 50);
            sink.ready_pct     = $urandom_range(3) == 0 ? $urandom_range(10, 1) :
                                                              $urandom_range(100, 10);
            memory.rvalid_pct  = $urandom_range(100, 30);
            memory.arready_pct = $urandom_range(100, 20);
            for (int k = 0; k < span && !done; k++) tick();
          end
        end
      join
      note($sformatf("storm: %0d jobs, %0d overflow submits", jobs, overflows));
    endtask

    // -------------------------------------------------------------------------
    // Abort after a sweep of delays, each followed by a clean job
    // -------------------------------------------------------------------------
    task test_abort_sweep();
      kme_tb_job victim_base;
      kme_tb_job clean_base;
      int        delays[$];

      delays = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 13, 16, 20, 25, 32, 40, 50, 64, 80, 100, 128,
                 160, 200, 256, 320, 400, 512, 640, 800, 1024, 1300, 1600, 2048, 2600, 2900,
                 3100, 3300, 3500, 3700, 3900, 4096, 4300, 4600, 4900, 5200, 5500, 5800, 6100,
                 6500, 8192, 10400, 13000, 16384};
      victim_base = new_job("abort_sweep", 136, 72);
      use_synth(victim_base, KME_SYN_NOISE, 801, 802);
      victim_base.rx = 40;
      victim_base.ry = 24;
      clean_base = new_job("abort_sweep_clean", 72, 64);
      use_synth(clean_base, KME_SYN_GRADIENT, 5, 17);
      prepare(victim_base);
      prepare(clean_base);

      foreach (delays[i]) begin
        int        pattern = i % 4;
        kme_tb_job job     = clone_job(victim_base, $sformatf("abort_sweep_%0d", delays[i]));
        kme_tb_job queued  = null;
        kme_tb_job after   = null;
        kme_tb_job clean;

        job.allowed = ALLOW_ABORTED | ALLOW_DONE | (delays[i] == 0 ? ALLOW_FLUSHED : 0);
        write_job(job, 0, 1);
        submit(job);
        if (pattern == 1) begin
          queued = clone_job(clean_base, $sformatf("abort_sweep_queued_%0d", delays[i]));
          queued.allowed = ALLOW_FLUSHED | ALLOW_ABORTED | ALLOW_DONE;
          write_job(queued, 0, 1);
          submit(queued);
        end
        tick(delays[i]);
        abort(0);

        // A job submitted after the abort runs, held abort or not. A second
        // abort may hit it in any state.
        if (pattern >= 2) begin
          after = clone_job(clean_base, $sformatf("abort_sweep_after_%0d", delays[i]));
          after.allowed = ALLOW_DONE | (pattern == 3 ? ALLOW_FLUSHED | ALLOW_ABORTED : 0);
          write_job(after, 0, 1);
          submit(after);
          if (pattern == 3) abort(0);
        end
        check_end($sformatf("abort after %0d cycles", delays[i]), IRQ_ABORTED);

        if (queued != null && job.status == ST_ABORTED && queued.status != ST_FLUSHED)
          fail($sformatf("abort after %0d cycles: the queued job ended %s", delays[i],
                         status_name(queued.status)));
        if (after != null && pattern == 2 && after.status != ST_DONE)
          fail($sformatf("abort after %0d cycles: the job submitted after the abort ended %s",
                         delays[i], status_name(after.status)));
        note($sformatf("abort after %0d cycles: %s with %0d of %0d records%s%s", delays[i],
                       status_name(job.status), job.count, job.records.size(),
                       queued == null ? "" : {", queued job ", status_name(queued.status)},
                       after == null ? "" : {", later job ", status_name(after.status)}));

        clean = clone_job(clean_base, $sformatf("abort_sweep_clean_%0d", delays[i]));
        clean.limit = $urandom_range(32, 1);
        run_checked(clean, $sformatf("clean job after the abort at %0d cycles", delays[i]));
      end
    endtask

    // -------------------------------------------------------------------------
    // Abort while the stream is stalled
    // -------------------------------------------------------------------------
    task test_abort_stall();
      kme_tb_job victim_base;
      kme_tb_job clean_base;
      int        points[8][2] = '{'{0, 3000}, '{0, 30000}, '{1, 0}, '{1, 5000},
                                  '{7, 20000}, '{16, 60}, '{33, 12000}, '{100, 40000}};

      victim_base = new_job("abort_stall", 200, 136);
      use_synth(victim_base, KME_SYN_NOISE, 901, 902);
      clean_base = new_job("abort_stall_clean", 136, 72);
      use_synth(clean_base, KME_SYN_GRADIENT, 1, 30);
      prepare(victim_base);
      prepare(clean_base);

      foreach (points[i]) begin
        int        records = points[i][0];
        int        stall   = points[i][1];
        string     what    = $sformatf("abort after %0d records and a %0d-cycle stall", records,
                                       stall);
        kme_tb_job job     = clone_job(victim_base, $sformatf("abort_stall_%0d", i));
        kme_tb_job after   = null;
        kme_tb_job clean;
        int        value;
        int        held;

        job.allowed = ALLOW_ABORTED;
        if (records == 0) sink.pause = 1;
        write_job(job, 0, 1);
        submit(job);
        wait_records(job, records);
        sink.pause = 1;
        tick(stall);
        held = sink.tvalid === 1;
        abort(0);
        if (i % 2) begin
          after = clone_job(clean_base, $sformatf("abort_stall_after_%0d", i));
          write_job(after, 0, 1);
          submit(after);
        end

        // The drain cannot end while the stream holds its beats, yet every
        // read completes and no new read is issued
        expect_no_reads(what, 2000);
        for (int k = 0; k < 40000 && memory.in_flight != 0; k++) tick();
        if (memory.in_flight != 0)
          fail($sformatf("%s: %0d reads still in flight", what, memory.in_flight));
        reg_read(`KME_REG_STATUS, value);
        if (!value[`KME_STS_BUSY] || !value[`KME_STS_DRAINING] ||
            value[`KME_STS_QUEUE] != (after != null))
          fail($sformatf("%s: STATUS %h while the stream is paused", what, value));
        reg_expect(`KME_REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS before the trailer"});
        sink.pause = 0;
        check_end(what, IRQ_ABORTED);
        note($sformatf("%s: beat held at the abort %0d, %0d of %0d records sent%s", what, held,
                       job.count, job.records.size(),
                       after == null ? "" : {", later job ", status_name(after.status)}));

        clean = clone_job(clean_base, $sformatf("abort_stall_clean_%0d", i));
        run_checked(clean, {"clean job after the ", what});
      end
    endtask

    // -------------------------------------------------------------------------
    // SLVERR on chosen bursts, each placed by a clean run of the same job
    // -------------------------------------------------------------------------
    task test_slverr_place();
      string names[$];
      int    sources[9] = '{-1, -1, -1, int'(`KME_SRC_CUR), int'(`KME_SRC_REF0),
                            int'(`KME_SRC_CUR), -1, -1, -1};
      int    places[9]  = '{1, 1, -1, -1, -1, 1, -1, 0, 20};
      int    beats[9]   = '{0, 255, 255, 0, 0, 0, 0, 1, 0};
      int    sizes[4][2] = '{'{136, 72}, '{200, 64}, '{64, 64}, '{72, 136}};

      names = '{"first burst", "last beat of the first burst", "last burst",
                "last current picture burst", "last reference burst",
                "first current picture burst", "last burst with a queued job",
                "middle burst, then on every beat", "20th burst with the stream paused"};

      foreach (names[i]) begin
        kme_tb_job       base;
        kme_tb_job       failing;
        kme_tb_job       queued = null;
        longint unsigned start_count;
        longint unsigned count;
        longint          armed;
        int              source = sources[i];

        base = new_job($sformatf("slverr_place_%0d", i), sizes[i % 4][0], sizes[i % 4][1]);
        if (i % 2) use_synth(base, KME_SYN_GRADIENT, i, 10 + i);
        else use_synth(base, KME_SYN_NOISE, 1000 + i, 1010 + i);
        base.limit = i == 4 ? 3 : 32;
        prepare(base);
        start_count = source < 0 ? memory.bursts : memory.source_bursts[source];
        run_checked(base, {"clean run before the SLVERR on the ", names[i]});
        count = (source < 0 ? memory.bursts : memory.source_bursts[source]) - start_count;

        failing = clone_job(base, $sformatf("slverr_place_%0d_failing", i));
        failing.allowed      = ALLOW_ERROR;
        memory.slverr_burst  = places[i] < 0 ? int'(count) : places[i] == 0 ? int'(count) / 2 :
                               places[i];
        memory.slverr_source = source;
        memory.slverr_beat   = beats[i];
        memory.slverr_count  = 0;
        memory.slverr_sent   = 0;
        note($sformatf("SLVERR on burst %0d of %0d of source %0d, beat %0d", memory.slverr_burst,
                       count, source, beats[i]));
        write_job(failing, 0, 1);
        armed = cycle();
        if (i == 8) sink.pause = 1;
        submit(failing);
        if (i == 6) begin
          queued = clone_job(base, "slverr_place_queued");
          queued.allowed = ALLOW_FLUSHED;
          write_job(queued, 0, 1);
          submit(queued);
        end

        // Only the first error is captured, so every later beat fails as well
        if (i == 7) begin
          while (memory.slverr_cycle <= armed && failing.status < 0) tick();
          memory.error_all = 1;
        end

        // The error drain holds while the stream is paused
        if (i == 8) begin
          int value;
          for (int k = 0; k < 100000 && memory.slverr_cycle <= armed; k++) tick();
          if (memory.slverr_cycle <= armed)
            fail("SLVERR with the stream paused: the error beat never came");
          expect_no_reads(names[i], 3000);
          if (memory.in_flight != 0)
            fail($sformatf("SLVERR with the stream paused: %0d reads still in flight",
                           memory.in_flight));
          reg_read(`KME_REG_STATUS, value);
          if (!value[`KME_STS_BUSY] || !value[`KME_STS_DRAINING])
            fail($sformatf("SLVERR with the stream paused: STATUS %h", value));
          sink.pause = 0;
        end
        wait_jobs();
        memory.error_all = 0;
        if (!memory.slverr_sent)
          fail($sformatf("SLVERR on the %s: the job made fewer reads than its clean run", names[i]));
        memory.slverr_burst = 0;
        check_end({"SLVERR on the ", names[i]});
        reg_expect(`KME_REG_ERR_ADDR_LO, memory.slverr_addr[31:0], {names[i], ": ERR_ADDR_LO"});
        reg_expect(`KME_REG_ERR_ADDR_HI, 32'(memory.slverr_addr[39:32]),
                   {names[i], ": ERR_ADDR_HI"});
        reg_expect(`KME_REG_ERR_INFO, (failing.tag & 'hFFFF) << 16 | 2 << 4 | memory.slverr_area,
                   {names[i], ": ERR_INFO"});
        note($sformatf("SLVERR on the %s at %h: %0d of %0d records sent", names[i],
                       memory.slverr_addr, failing.count, failing.records.size()));
      end

      begin
        kme_tb_job clean = new_job("slverr_place_clean", 136, 72);
        use_synth(clean, KME_SYN_NOISE, 1100, 1101);
        prepare(clean);
        run_checked(clean, "clean job after the SLVERR placements");
      end
    endtask

    // -------------------------------------------------------------------------
    // Reset at a sweep of points, each followed by a clean job
    // -------------------------------------------------------------------------
    task test_reset_sweep();
      kme_tb_job victim_base;
      kme_tb_job queued_base;
      kme_tb_job clean_base;
      int        delays[$];
      int        reset_min = 1;
      int        reset_max = 6;

      void'($value$plusargs("reset_min=%d", reset_min));
      void'($value$plusargs("reset_max=%d", reset_max));

      delays = '{0, 1, 2, 3, 4, 6, 9, 13, 19, 28, 41, 60, 88, 130, 190, 280, 410, 600, 880,
                 1300, 1900, 2800, 4100, 6000, 8800, 13000, 19000};
      victim_base = new_job("reset_sweep", 136, 72);
      use_synth(victim_base, KME_SYN_NOISE, 1201, 1202);
      victim_base.rx = 40;
      victim_base.ry = 24;
      queued_base = new_job("reset_sweep_queued", 64, 64);
      use_synth(queued_base, KME_SYN_GRADIENT, 3, 11);
      clean_base = new_job("reset_sweep_clean", 72, 72);
      use_synth(clean_base, KME_SYN_NOISE, 1203, 1204);
      prepare(victim_base);
      prepare(queued_base);
      prepare(clean_base);

      // Shortest reset with no job
      note($sformatf("idle reset at cycle %0d for %0d cycles", cycle() + 1, reset_min));
      reset_dut(reset_min);
      check_reset_values("after an idle reset");

      foreach (delays[i]) begin
        kme_tb_job job    = clone_job(victim_base, $sformatf("reset_sweep_%0d", delays[i]));
        int        length = reset_min + i % (reset_max - reset_min + 1);
        kme_tb_job clean;
        string     what   = $sformatf("reset %0d cycles into a job", delays[i]);

        write_job(job, 0, 1);
        submit(job);
        if (i % 3 == 1) begin
          kme_tb_job queued = clone_job(queued_base, $sformatf("reset_sweep_queued_%0d", i));
          write_job(queued, 0, 1);
          submit(queued);
        end
        if (i % 4 == 2) sink.pause = 1;
        tick(delays[i]);
        note($sformatf("%s: reset at cycle %0d for %0d cycles, %0d records received, %0d reads in flight",
                       what, cycle() + 1, length, job.received, memory.in_flight));
        reset_dut(length);
        sink.pause = 0;
        reg_expect(`KME_REG_STATUS, 0, {what, ": STATUS"});
        reg_expect(`KME_REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS"});
        reg_expect(`KME_REG_LAST_JOB, 0, {what, ": LAST_JOB"});
        reg_expect(`KME_REG_AXI_CFG, 32'h20, {what, ": AXI_CFG"});

        clean = clone_job(clean_base, $sformatf("reset_sweep_clean_%0d", delays[i]));
        clean.limit = $urandom_range(32, 1);
        run_checked(clean, {"clean job after the ", what});
      end

      // Shortest reset once idle after traffic
      note($sformatf("idle reset after traffic at cycle %0d for %0d cycles", cycle() + 1, reset_min));
      reset_dut(reset_min);
      check_reset_values("after an idle reset that follows traffic");
    endtask

    // -------------------------------------------------------------------------
    // Submit swept across the frame start that frees a queue place
    // -------------------------------------------------------------------------
    // The running job's trailer is held on the stream and released at a
    // swept offset from a submit. Before the frame start the submit
    // overflows and after it it is accepted. Each outcome is read back from
    // IRQ_STATUS and STATUS, and the job list follows it.
    task test_queue_edge();
      kme_tb_job base;
      int        ready_pct = sink.ready_pct;
      string     outcomes  = "";

      base = new_job("queue_edge", 64, 64);
      use_synth(base, KME_SYN_NOISE, 1301, 1302);
      prepare(base);
      sink.ready_pct = 100;

      for (int delay = -8; delay <= 4; delay++) begin
        kme_tb_job jobs[3];
        kme_tb_job extra = clone_job(base, $sformatf("queue_edge_extra_%0d", delay));
        int        value;
        bit        accepted;

        foreach (jobs[i]) begin
          jobs[i] = clone_job(base, $sformatf("queue_edge_%0d_%0d", delay, i));
          write_job(jobs[i], 0, 1);
          submit(jobs[i]);
        end
        write_job(extra, 0, 1);

        // Every record of the first job in, its trailer held
        wait_records(jobs[0], jobs[0].records.size() - 1);
        sink.pause = 1;
        while (jobs[0].received < jobs[0].records.size()) begin
          sink.pause = 0;
          tick();
          sink.pause = 1;
          tick(2);
        end
        while (!(sink.tvalid === 1 && sink.tdata[`KME_B_TYPE] == `KME_TYPE_TRAILER)) tick();
        if (jobs[0].status >= 0) fail("queue edge: the trailer was not held");

        fork
          begin
            tick(delay < 0 ? 0 : delay);
            submit(extra, 0);
          end
          begin
            tick(delay < 0 ? -delay : 0);
            sink.pause = 0;
          end
        join
        while (jobs[0].status < 0) tick();
        tick(4);
        reg_read(`KME_REG_IRQ_STATUS, value);
        accepted = !value[`KME_IRQ_OVERFLOW];
        if (accepted) sb.add(extra, cycle());
        else reg_write(`KME_REG_IRQ_STATUS, IRQ_OVERFLOW);
        reg_read(`KME_REG_STATUS, value);
        if (jobs[0].status != ST_DONE || jobs[1].status >= 0 || value[`KME_STS_QUEUE] != 1 + accepted)
          fail($sformatf("queue edge, delay %0d: STATUS %h with the submit %s", delay, value,
                         accepted ? "accepted" : "dropped"));
        outcomes = {outcomes, accepted ? "A" : "O"};
        check_end($sformatf("queue edge, delay %0d", delay));
      end
      sink.ready_pct = ready_pct;
      note($sformatf("queue edge: submits by offset from -8, A accepted and O overflow: %s",
                     outcomes));
    endtask

    // -------------------------------------------------------------------------
    // Abort and submit in one CTRL write, and CTRL byte strobes
    // -------------------------------------------------------------------------
    task test_abort_submit();
      kme_tb_job running_base;
      kme_tb_job small_base;
      kme_tb_job job;
      longint    beats;

      running_base = new_job("abort_submit_running", 136, 72);
      use_synth(running_base, KME_SYN_NOISE, 1401, 1402);
      small_base = new_job("abort_submit_small", 64, 64);
      use_synth(small_base, KME_SYN_GRADIENT, 4, 13);
      prepare(running_base);
      prepare(small_base);

      // Running job with 0, 1 and 2 queued, idle, and a new job that fails the check
      for (int step = 0; step < 5; step++) begin
        int        queued_count = step == 3 ? 0 : step == 4 ? 1 : step;
        bit        running      = step != 3;
        bit        bad          = step == 4;
        bit        overflow     = step == 2;
        string     what         = $sformatf("abort and submit in one write, step %0d", step);
        kme_tb_job fresh        = clone_job(small_base, $sformatf("abort_submit_fresh_%0d", step));
        int        extra        = IRQ_ABORTED;

        if (running) begin
          job = clone_job(running_base, $sformatf("abort_submit_running_%0d", step));
          job.allowed = ALLOW_ABORTED;
          write_job(job, 0, 1);
          submit(job);
          for (int q = 0; q < queued_count; q++) begin
            kme_tb_job queued = clone_job(small_base, $sformatf("abort_submit_queued_%0d_%0d",
                                                                step, q));
            queued.allowed = ALLOW_FLUSHED;
            write_job(queued, 0, 1);
            submit(queued);
          end
          wait_records(job, 8);
        end

        if (bad) fresh.cap = 0;
        write_job(fresh, 0, 1);
        if (overflow) extra |= IRQ_OVERFLOW;
        else if (bad) extra |= IRQ_CFG_ERR;
        else sb.add(fresh, cycle());
        reg_write(`KME_REG_CTRL, 1 << `KME_CTRL_ABORT | 1 << `KME_CTRL_SUBMIT);
        check_end(what, extra);
        if (!overflow && !bad && fresh.status != ST_DONE)
          fail($sformatf("%s: the submitted job ended %s", what, status_name(fresh.status)));
      end

      // A CTRL write whose byte 0 strobe is clear changes nothing
      job = clone_job(small_base, "abort_submit_strobe");
      write_job(job, 0, 1);
      beats = sink.accepted;
      axil.write(`KME_REG_CTRL, 32'h3, 4'b1110);
      tick(300);
      reg_expect(`KME_REG_STATUS, 0, "CTRL write without the byte 0 strobe: STATUS");
      reg_expect(`KME_REG_IRQ_STATUS, 0, "CTRL write without the byte 0 strobe: IRQ_STATUS");
      if (sink.accepted != beats) fail("CTRL write without the byte 0 strobe started a job");

      // Submit at an address with bits 1:0 set, then a clear without strobes
      sb.add(job, cycle());
      axil.write(`KME_REG_CTRL + 3, 1 << `KME_CTRL_SUBMIT);
      wait_jobs();
      tick(8);
      axil.write(`KME_REG_IRQ_STATUS, 32'h1F, 4'b1110);
      reg_expect(`KME_REG_IRQ_STATUS, IRQ_DONE, "IRQ_STATUS clear without the byte 0 strobe");
      check_end("submit at an unaligned CTRL address");
    endtask

    // -------------------------------------------------------------------------
    // Aborts held behind a done trailer, an abort drain and an error drain
    // -------------------------------------------------------------------------
    // A held abort acts once the pending trailers are sent, as an abort with
    // no job running. It flushes only the jobs queued when it was accepted,
    // so a job submitted while it waits runs.
    task test_abort_held();
      kme_tb_job small_base;
      kme_tb_job large_base;
      kme_tb_job first;
      kme_tb_job queued;
      kme_tb_job later;
      kme_tb_job clean;
      int        value;
      int        ready_pct = sink.ready_pct;

      small_base = new_job("abort_held_small", 64, 64);
      use_synth(small_base, KME_SYN_NOISE, 1601, 1602);
      large_base = new_job("abort_held_large", 136, 72);
      use_synth(large_base, KME_SYN_GRADIENT, 2, 19);
      prepare(small_base);
      prepare(large_base);

      // Behind a done trailer, with the stream stalled
      first  = clone_job(small_base, "abort_held_done");
      queued = clone_job(small_base, "abort_held_done_queued");
      later  = clone_job(small_base, "abort_held_done_later");
      queued.allowed = ALLOW_FLUSHED;
      sink.ready_pct = 100;
      write_job(first, 0, 1);
      submit(first);
      write_job(queued, 0, 1);
      submit(queued);
      wait_records(first, first.records.size() - 1);
      sink.pause = 1;
      while (first.received < first.records.size()) begin
        sink.pause = 0;
        tick();
        sink.pause = 1;
        tick(2);
      end
      while (!(sink.tvalid === 1 && sink.tdata[`KME_B_TYPE] == `KME_TYPE_TRAILER)) tick();
      abort(0);
      write_job(later, 0, 1);
      submit(later);
      tick(50);
      reg_read(`KME_REG_STATUS, value);
      if (!value[`KME_STS_BUSY] || value[`KME_STS_QUEUE] != 2)
        fail($sformatf("abort behind a done trailer: STATUS %h", value));
      sink.pause = 0;
      check_end("abort behind a done trailer", IRQ_ABORTED);
      sink.ready_pct = ready_pct;
      if (first.status != ST_DONE) fail("abort behind a done trailer: the job was not done");
      if (later.status != ST_DONE)
        fail($sformatf("abort behind a done trailer: the later job ended %s",
                       status_name(later.status)));

      // During an abort drain, with the stream stalled
      first  = clone_job(large_base, "abort_held_drain");
      queued = clone_job(small_base, "abort_held_drain_queued");
      later  = clone_job(small_base, "abort_held_drain_later");
      first.allowed  = ALLOW_ABORTED;
      queued.allowed = ALLOW_FLUSHED;
      write_job(first, 0, 1);
      submit(first);
      wait_records(first, 5);
      sink.pause = 1;
      abort(0);
      write_job(queued, 0, 1);
      submit(queued);
      abort(0);
      write_job(later, 0, 1);
      submit(later);
      tick(2000);
      reg_read(`KME_REG_STATUS, value);
      if (!value[`KME_STS_BUSY] || !value[`KME_STS_DRAINING] || value[`KME_STS_QUEUE] != 2)
        fail($sformatf("abort during an abort drain: STATUS %h", value));
      sink.pause = 0;
      check_end("abort during an abort drain", IRQ_ABORTED);
      if (later.status != ST_DONE)
        fail($sformatf("abort during an abort drain: the later job ended %s",
                       status_name(later.status)));

      // During an error drain, then a submit
      first  = clone_job(large_base, "abort_held_error");
      queued = clone_job(small_base, "abort_held_error_queued");
      later  = clone_job(small_base, "abort_held_error_later");
      first.allowed  = ALLOW_ERROR;
      queued.allowed = ALLOW_FLUSHED;
      memory.arm_read_error(20, -1);
      sink.pause = 1;
      write_job(first, 0, 1);
      submit(first);
      for (int k = 0; k < 100000 && memory.slverr_cycle == 0; k++) tick();
      if (memory.slverr_cycle == 0) fail("abort during an error drain: the error beat never came");
      tick(20);
      write_job(queued, 0, 1);
      submit(queued);
      abort(0);
      write_job(later, 0, 1);
      submit(later);
      tick(2000);
      reg_read(`KME_REG_STATUS, value);
      if (!value[`KME_STS_BUSY] || !value[`KME_STS_DRAINING] || value[`KME_STS_QUEUE] != 2)
        fail($sformatf("abort during an error drain: STATUS %h", value));
      sink.pause = 0;
      check_end("abort during an error drain", IRQ_ABORTED);
      memory.slverr_burst = 0;
      reg_expect(`KME_REG_ERR_ADDR_LO, memory.slverr_addr[31:0], "error drain: ERR_ADDR_LO");
      reg_expect(`KME_REG_ERR_INFO, (first.tag & 'hFFFF) << 16 | 2 << 4 | memory.slverr_area,
                 "error drain: ERR_INFO");
      if (later.status != ST_DONE)
        fail($sformatf("abort during an error drain: the later job ended %s",
                       status_name(later.status)));

      // An error with the stream stalled, then a submit and no abort
      first  = clone_job(large_base, "abort_held_error_alone");
      queued = clone_job(small_base, "abort_held_error_alone_queued");
      later  = clone_job(small_base, "abort_held_error_alone_later");
      first.allowed  = ALLOW_ERROR;
      queued.allowed = ALLOW_FLUSHED;
      memory.arm_read_error(40, -1);
      sink.pause = 1;
      write_job(first, 0, 1);
      submit(first);
      write_job(queued, 0, 1);
      submit(queued);
      for (int k = 0; k < 100000 && memory.slverr_cycle == 0; k++) tick();
      if (memory.slverr_cycle == 0) fail("submit after an error: the error beat never came");
      tick(20);
      write_job(later, 0, 1);
      submit(later);
      tick(1000);
      sink.pause = 0;
      check_end("submit after an error");
      memory.slverr_burst = 0;
      if (later.status != ST_DONE)
        fail($sformatf("submit after an error: the later job ended %s", status_name(later.status)));

      clean = clone_job(large_base, "abort_held_clean");
      run_checked(clean, "clean job after the held aborts");
    endtask

    // -------------------------------------------------------------------------
    // Helpers of the predictor and field scenarios
    // -------------------------------------------------------------------------
    task run_queued(kme_tb_job jobs[$], string what);
      foreach (jobs[i]) begin
        while (sb.pending.size() >= 3) tick();
        write_job(jobs[i], i % 4 == 0, 1);
        submit(jobs[i]);
      end
      check_end(what);
    endtask

    function void use_features(kme_tb_job job, bit two_ref_in, bit spatial, bit coloc,
                               bit field_wr);
      job.two_ref  = two_ref_in;
      job.spatial  = spatial;
      job.coloc    = coloc;
      job.field_wr = field_wr;
    endfunction

    // Co-located entries just outside, on and far outside the window edge
    function void edge_field(kme_tb_job job);
      int xs[8];
      int ys[8];
      xs = '{job.rx + 1, 0, -job.rx - 1, job.rx, -32768, 32767, 1, -job.rx};
      ys = '{0, job.ry + 1, -job.ry - 1, job.ry, 32767, -32768, -1, job.ry + 1};
      job.field_in.delete();
      for (int i = 0; i < job.units_x() * job.units_y(); i++) begin
        int a = (i * 5 + 3) % 8;
        int b = (i * 3 + 1) % 8;
        job.field_in.push_back({16'(ys[b]), 16'(xs[b]), 16'(ys[a]), 16'(xs[a])});
      end
    endfunction

    // -------------------------------------------------------------------------
    // Two references with spatial and co-located predictors
    // -------------------------------------------------------------------------
    // The first job reads random co-located vectors and writes its field.
    // At CIF a second job reads that field and writes its own over it.
    task test_pred(int width, int height);
      kme_tb_job jobs[$];
      kme_tb_job first;
      kme_tb_job second;
      string     depth = ten_bit ? "10" : "8";

      first = new_job($sformatf("pred_%s_%0dx%0d_%s", generator, width, height, depth), width,
                      height);
      use_file(first, generator, 1, 0);
      use_features(first, 1, 1, 1, 1);
      random_costs(first, 4);
      prepare(first);
      jobs.push_back(first);
      if (width <= 352) begin
        second = new_job({first.name, "_chained_in_place"}, width, height);
        use_file(second, generator, 2, 1);
        use_features(second, 1, 1, 1, 1);
        chain_field(second, first);
        second.in_place = 1;
        second.pitch += 128;
        prepare(second);
        jobs.push_back(second);
      end
      run_queued(jobs, "two references with predictors");
      foreach (jobs[i])
        if (jobs[i].cap_flags == jobs[i].count || jobs[i].zero_vectors == jobs[i].count)
          fail($sformatf("%s: %0d cap flags and %0d zero vectors in %0d records", jobs[i].name,
                         jobs[i].cap_flags, jobs[i].zero_vectors, jobs[i].count));
    endtask

    // -------------------------------------------------------------------------
    // Predictor switches in every combination
    // -------------------------------------------------------------------------
    // A job without COLOC has its field base left misaligned, and any field
    // read fails the test. The same for FIELD_WR and writes.
    task test_coloc();
      kme_tb_job jobs[$];

      for (int combo = 0; combo < 8; combo++) begin
        kme_tb_job job = new_job($sformatf("coloc_%0d%0d%0d", combo[2], combo[1], combo[0]),
                                 combo % 2 ? 200 : 136, combo % 2 ? 136 : 72);
        if (combo < 4) use_synth(job, KME_SYN_NOISE, 2000 + combo, 2010 + combo);
        else use_synth(job, KME_SYN_GRADIENT, combo, 9 * combo - 50);
        use_features(job, combo[2], combo[1], combo[0], combo != 2 && combo != 5);
        if (!job.coloc) job.frd_base = 'h33;
        if (!job.field_wr) job.fwr_base = 'h5;
        if (!job.coloc && !job.field_wr) job.field_pitch = 7;
        job.rx  = 12 + 7 * combo;
        job.ry  = 8 + 3 * combo;
        job.cap = 4 + 4 * combo;
        random_costs(job, 2 + combo);
        prepare(job);
        jobs.push_back(job);
      end
      run_queued(jobs, "predictor switches");
    endtask

    // -------------------------------------------------------------------------
    // Co-located predictors outside the window
    // -------------------------------------------------------------------------
    task test_pred_outside();
      kme_tb_job jobs[$];
      int        ranges[3][2] = '{'{8, 8}, '{13, 9}, '{64, 32}};

      foreach (ranges[i]) begin
        kme_tb_job job = new_job($sformatf("pred_outside_rx%0d_ry%0d", ranges[i][0],
                                           ranges[i][1]), 200, 136);
        if (i == 1) use_synth(job, KME_SYN_GRADIENT, 3, 9);
        else use_shifted_noise(job, 2100 + i, 2, -1);
        use_features(job, i != 0, i != 2, 1, 1);
        job.rx = ranges[i][0];
        job.ry = ranges[i][1];
        edge_field(job);
        prepare(job);
        if (count_edge(job) == 0)
          fail($sformatf("%s: the model sets no edge flag", job.name));
        jobs.push_back(job);
      end
      run_queued(jobs, "predictors outside the window");
    endtask

    function int count_edge(kme_tb_job job);
      int count = 0;
      foreach (job.records[i])
        if (job.records[i][`KME_B_EDGE]) count++;
      return count;
    endfunction

    // -------------------------------------------------------------------------
    // Flat pictures with every predictor on, where every cost ties
    // -------------------------------------------------------------------------
    task test_flat_pred();
      kme_tb_job jobs[3];
      kme_tb_job queued[$];

      foreach (jobs[i]) begin
        jobs[i] = new_job($sformatf("flat_pred_%0d", i), 200 - 64 * i, 136);
        use_synth(jobs[i], KME_SYN_FLAT, 60 + 70 * i, 60 + 70 * i + 13 * i);
        use_features(jobs[i], 1, 1, 1, 1);
        jobs[i].ten_bit   = i == 1;
        jobs[i].high_bits = i == 1;
        foreach (jobs[i].cost[k]) jobs[i].cost[k] = i == 0 ? 0 : i == 1 ? 7 : k;
        random_field(jobs[i], 0);
        prepare(jobs[i]);
      end
      foreach (jobs[i]) queued.push_back(jobs[i]);
      run_queued(queued, "flat pictures with predictors");
      foreach (jobs[i])
        if (jobs[i].zero_vectors != jobs[i].count || jobs[i].cap_flags != 0)
          fail($sformatf("%s: %0d of %0d vectors zero, %0d cap flags", jobs[i].name,
                         jobs[i].zero_vectors, jobs[i].count, jobs[i].cap_flags));
    endtask

    // -------------------------------------------------------------------------
    // Widest SADs: every sample 1023 against 0, with noise in bits 15:10
    // -------------------------------------------------------------------------
    task test_sad_max();
      kme_tb_job jobs[2];
      kme_tb_job queued[$];
      int        size         = block_size();
      int        whole        = 1023 * size * size;
      int        whole_blocks = 0;

      foreach (jobs[i]) begin
        jobs[i] = new_job($sformatf("sad_max_%0d", i), i ? 72 : 136, i ? 136 : 72);
        use_synth(jobs[i], KME_SYN_FLAT, i ? 0 : 1023, i ? 1023 : 0);
        jobs[i].ref1.seed = jobs[i].ref0.seed;
        use_features(jobs[i], 1, 1, 1, 1);
        jobs[i].ten_bit   = 1;
        jobs[i].high_bits = 1;
        jobs[i].pitch     = 128 * ceil_div(2 * jobs[i].width, 128);
        foreach (jobs[i].cost[k]) jobs[i].cost[k] = 'hFFFF;
        random_field(jobs[i], 20);
        prepare(jobs[i]);
      end
      foreach (jobs[i]) queued.push_back(jobs[i]);
      run_queued(queued, "widest SADs");
      foreach (jobs[i])
        foreach (jobs[i].records[r]) begin
          int bx   = int'(jobs[i].records[r][`KME_B_BLOCK_X]);
          int by   = int'(jobs[i].records[r][`KME_B_BLOCK_Y]);
          int full = 1023 * (jobs[i].width - bx < size ? jobs[i].width - bx : size) *
                     (jobs[i].height - by < size ? jobs[i].height - by : size);
          if (int'(jobs[i].records[r][`KME_B_SAD]) != full)
            fail($sformatf("%s: record %0d SAD %0d, expected %0d", jobs[i].name, r,
                           jobs[i].records[r][`KME_B_SAD], full));
          if (full == whole) whole_blocks++;
        end
      $display("[tb] sad_max %0dx%0d: %0d records at SAD %0d", size, size, whole_blocks, whole);
      if (whole_blocks == 0) fail($sformatf("sad_max: no record reaches SAD %0d", whole));
    endtask

    // -------------------------------------------------------------------------
    // SLVERR on a field read and on a field write
    // -------------------------------------------------------------------------
    task test_slverr_field();
      kme_tb_job base;
      kme_tb_job failing;
      kme_tb_job queued;
      kme_tb_job clean;
      int        places[4] = '{1, 5, 0, -1};

      base = new_job("slverr_field", 200, 136);
      use_synth(base, KME_SYN_NOISE, 2201, 2202);
      use_features(base, 1, 1, 1, 1);
      prepare(base);
      run_checked(base, "clean run before the field errors");

      // Field reads: the first, the fifth with a queued job
      for (int i = 0; i < 2; i++) begin
        failing = clone_job(base, $sformatf("slverr_field_read_%0d", places[i]));
        failing.allowed = ALLOW_ERROR;
        queued = null;
        memory.arm_read_error(places[i], int'(`KME_SRC_FIELD_RD));
        write_job(failing, 0, 1);
        submit(failing);
        if (i == 1) begin
          queued = clone_job(base, "slverr_field_read_queued");
          queued.allowed = ALLOW_FLUSHED;
          write_job(queued, 0, 1);
          submit(queued);
        end
        wait_jobs();
        if (!memory.slverr_sent) fail("SLVERR on a field read: no field read reached the burst");
        memory.slverr_burst = 0;
        check_end($sformatf("SLVERR on field read %0d", places[i]));
        reg_expect(`KME_REG_ERR_ADDR_LO, memory.slverr_addr[31:0], "field read: ERR_ADDR_LO");
        reg_expect(`KME_REG_ERR_ADDR_HI, 32'(memory.slverr_addr[39:32]), "field read: ERR_ADDR_HI");
        reg_expect(`KME_REG_ERR_INFO, (failing.tag & 'hFFFF) << 16 | 2 << 4 | `KME_SRC_FIELD_RD,
                   "field read: ERR_INFO");
      end

      // Field writes: the first, the fifth and the last
      for (int i = 0; i < 3; i++) begin
        int write = i == 2 ? base.units_y() * base.field_beats() : i == 0 ? 1 : 5;
        failing = clone_job(base, $sformatf("slverr_field_write_%0d", write));
        failing.allowed = ALLOW_ERROR;
        memory.arm_write_error(write);
        write_job(failing, 0, 1);
        submit(failing);
        wait_jobs();
        if (!memory.wslverr_sent) fail("SLVERR on a field write: the job wrote too little");
        memory.wslverr_write = 0;
        check_end($sformatf("SLVERR on field write %0d", write));
        reg_expect(`KME_REG_ERR_ADDR_LO, memory.wslverr_addr[31:0], "field write: ERR_ADDR_LO");
        reg_expect(`KME_REG_ERR_ADDR_HI, 32'(memory.wslverr_addr[39:32]),
                   "field write: ERR_ADDR_HI");
        reg_expect(`KME_REG_ERR_INFO, (failing.tag & 'hFFFF) << 16 | 2 << 4 | `KME_SRC_FIELD_WR,
                   "field write: ERR_INFO");
        note($sformatf("SLVERR on field write %0d at %h: %0d of %0d records sent", write,
                       memory.wslverr_addr, failing.count, failing.records.size()));
      end

      clean = clone_job(base, "slverr_field_clean");
      run_checked(clean, "clean job after the field errors");
    endtask

    // -------------------------------------------------------------------------
    // Field read and written in place, partial CTUs
    // -------------------------------------------------------------------------
    task test_field_inplace();
      kme_tb_job jobs[$];
      kme_tb_job job;
      kme_tb_job previous;
      int        sizes[3][2] = '{'{200, 136}, '{1928, 128}, '{72, 200}};

      foreach (sizes[i]) begin
        previous = null;
        for (int k = 0; k < 3; k++) begin
          job = new_job($sformatf("inplace_%0dx%0d_%0d", sizes[i][0], sizes[i][1], k),
                        sizes[i][0], sizes[i][1]);
          if (i == 1) use_file(job, "testsrc2", (k + 1) % 3, k % 3);
          else use_synth(job, KME_SYN_NOISE, 2300 + 10 * i + k, 2301 + 10 * i + k);
          use_features(job, k != 1, 1, 1, 1);
          job.in_place = 1;
          if (i == 2) job.field_pitch = BEAT_BYTES * job.field_beats();
          if (previous != null) chain_field(job, previous);
          prepare(job);
          jobs.push_back(job);
          previous = job;
        end
      end
      run_queued(jobs, "field in place");
    endtask

    // -------------------------------------------------------------------------
    // Early exit that never, sometimes and always stops
    // -------------------------------------------------------------------------
    task test_early();
      kme_tb_job jobs[3];
      kme_tb_job queued[$];
      int        costs[$];

      foreach (jobs[i]) begin
        jobs[i] = new_job($sformatf("early_%s", i == 0 ? "never" : i == 1 ? "sometimes" :
                                    "always"), 352, 288);
        use_file(jobs[i], generator, 1, 0);
        use_features(jobs[i], 1, 1, i != 1, 0);
        random_costs(jobs[i], 3);
        prepare(jobs[i]);
      end
      foreach (jobs[1].records[r]) costs.push_back(int'(jobs[1].records[r][`KME_B_COST]));
      costs.sort();
      jobs[0].early = 1;
      jobs[1].early = costs[costs.size() / 2];
      jobs[2].early = 'h7F_FFFF;
      foreach (jobs[i]) begin
        expect_job(jobs[i]);
        sb.loaded = jobs[i];
      end
      foreach (jobs[i]) queued.push_back(jobs[i]);
      run_queued(queued, "early exit");
      if (jobs[0].early_flags != 0)
        fail($sformatf("early_never: %0d early flags", jobs[0].early_flags));
      if (jobs[1].early_flags == 0 || jobs[1].early_flags == jobs[1].count)
        fail($sformatf("early_sometimes: %0d early flags in %0d records", jobs[1].early_flags,
                       jobs[1].count));
      if (jobs[2].early_flags != jobs[2].count || jobs[2].cap_flags != jobs[2].count)
        fail($sformatf("early_always: %0d early and %0d cap flags in %0d records",
                       jobs[2].early_flags, jobs[2].cap_flags, jobs[2].count));
    endtask

    // -------------------------------------------------------------------------
    // Neighborhood reads among dense predictor rounds
    // -------------------------------------------------------------------------
    // The reference is the current picture shifted by (5, 3), so most
    // searches find that vector among their spatial predictors and stop after
    // the predictor round at EARLY. A random co-located field adds a window
    // point to every round. The other searches load their neighborhoods on
    // the one window port while the other contexts issue predictor points.
    task test_starve();
      kme_tb_job job;
      int        costs[$];

      job = new_job("starve", 352, 288);
      use_shifted_noise(job, 2711, 5, 3);
      use_features(job, 0, 1, 1, 0);
      random_field(job, 0);
      prepare(job);
      foreach (job.records[r]) costs.push_back(int'(job.records[r][`KME_B_COST]));
      costs.sort();
      job.early = costs[costs.size() * 3 / 4] + 1;
      expect_job(job);
      sb.loaded = job;
      run_job(job);
      check_end("dense predictor rounds");
      if (job.early_flags == 0 || job.early_flags == job.count)
        fail($sformatf("starve: %0d early flags in %0d records", job.early_flags, job.count));
      note($sformatf("starve: %0d of %0d searches stopped at EARLY", job.early_flags, job.count));
    endtask

    // -------------------------------------------------------------------------
    // Mode bits and bases that the submit check accepts
    // -------------------------------------------------------------------------
    // The base of a field that the mode does not use is never checked, a
    // 10-bit pitch of exactly twice the width and the smallest field pitch
    // pass, and so does a non-zero EARLY.
    task test_accept_modes();
      kme_tb_job jobs[$];

      for (int i = 0; i < 5; i++) begin
        kme_tb_job job = new_job($sformatf("accept_mode_%0d", i), i == 2 ? 256 : 72, 64 + 8 * i);
        use_synth(job, KME_SYN_NOISE, 2400 + i, 2410 + i);
        case (i)
          0: begin use_features(job, 0, 0, 0, 1); job.frd_base = 'h21; end
          1: begin use_features(job, 0, 1, 1, 0); job.fwr_base = 'h45; end
          2: begin
            use_features(job, 1, 0, 1, 1);
            job.ten_bit     = 1;
            job.pitch       = 512;
            job.field_pitch = BEAT_BYTES * job.field_beats();
          end
          3: begin
            use_features(job, 1, 1, 0, 0);
            job.early       = 'h40;
            job.frd_base    = 'h1;
            job.fwr_base    = 'h2;
            job.field_pitch = 1;
          end
          default: begin
            use_features(job, 0, 0, 0, 0);
            job.ten_bit   = 1;
            job.high_bits = 1;
            job.pitch     = 256;
            job.ref1_base = 'h11;
          end
        endcase
        prepare(job);
        jobs.push_back(job);
      end
      run_queued(jobs, "accepted modes");
    endtask

    // -------------------------------------------------------------------------
    // Random jobs over every parameter
    // -------------------------------------------------------------------------
    task test_random_full();
      int        jobs  = 10;
      kme_tb_job previous = null;

      void'($value$plusargs("jobs=%d", jobs));
      for (int i = 0; i < jobs; i++) begin
        kme_tb_job job;
        bit        clip = $urandom_range(5) == 0;
        int        width  = clip ? 352 : 64 + 8 * $urandom_range(48);
        int        height = clip ? 288 : 64 + $urandom_range(150);

        job = new_job($sformatf("random_full_%0d", i), width, height);
        if (clip) begin
          string names[3] = '{"testsrc2", "mandelbrot", "noise"};
          int    frame    = $urandom_range(2);
          use_file(job, names[$urandom_range(2)], frame, (frame + 1 + $urandom_range(1)) % 3);
        end else begin
          case ($urandom_range(3))
            0: use_synth(job, KME_SYN_NOISE, $urandom_range(1000), $urandom_range(1000));
            1: use_synth(job, KME_SYN_GRADIENT, $urandom_range(100), $urandom_range(100));
            2: use_shifted_noise(job, $urandom_range(1000), $urandom_range(16) - 8,
                                 $urandom_range(8) - 4);
            default: use_synth(job, KME_SYN_FLAT, $urandom_range(255), $urandom_range(255));
          endcase
        end
        use_features(job, $urandom_range(1), $urandom_range(1), $urandom_range(1),
                     $urandom_range(1));
        job.ten_bit   = $urandom_range(1);
        job.high_bits = job.ten_bit && $urandom_range(1);
        job.rx    = $urandom_range(64, 8);
        job.ry    = $urandom_range(32, 8);
        job.cap   = $urandom_range(32, 1);
        job.limit = $urandom_range(32, 4);
        job.pitch = 128 * ceil_div(job.width * job.sample_bytes(), 128) + 128 * $urandom_range(2);
        case ($urandom_range(3))
          0: foreach (job.cost[k]) job.cost[k] = 0;
          1: foreach (job.cost[k]) job.cost[k] = $urandom_range('hFFFF);
          default: random_costs(job, $urandom_range(40));
        endcase
        if (job.coloc) begin
          if (previous != null && previous.field_wr && previous.width == width &&
              previous.height == height)
            chain_field(job, previous);
          else
            random_field(job, $urandom_range(30));
        end
        job.in_place = job.coloc && job.field_wr && $urandom_range(1);
        prepare(job);
        if ($urandom_range(2) == 0) begin
          int costs[$];
          foreach (job.records[r]) costs.push_back(int'(job.records[r][`KME_B_COST]));
          costs.sort();
          job.early = costs[$urandom_range(costs.size() - 1)] + 1;
          expect_job(job);
          sb.loaded = job;
        end
        while (sb.pending.size() >= 3) tick();
        sink.ready_pct = $urandom_range(100, 5);
        write_job(job, $urandom_range(3) == 0, 1);
        submit(job);
        previous = job;
      end
      check_end("random jobs over every parameter");
    endtask

    // -------------------------------------------------------------------------
    // Throughput and read traffic at 3840x256
    // -------------------------------------------------------------------------
    // CTU rows 1 and 2 are timed from the last record of row 0 to the last
    // record of row 2, so the fill of row 0 and the tail of row 3 are left
    // out. Reads are counted over the whole job against ideal_bytes().
    task test_throughput();
      kme_tb_job job;
      real       per_ctu;
      real       traffic;
      string     depth  = ten_bit ? "10" : "8";
      real       target = block == `KME_BLK_8 ? 10880.0 : 2720.0;

      memory.lat_min     = 100;
      memory.lat_max     = 300;
      memory.arready_pct = 100;
      memory.rvalid_pct  = 100;
      memory.awready_pct = 100;
      memory.wready_pct  = 100;
      memory.bvalid_pct  = 100;
      sink.ready_pct     = 100;

      job = new_job($sformatf("throughput_%s_%s_%0d", generator, depth, block_size()), 3840, 256);
      use_file(job, generator, 1, 0);
      use_features(job, 1, 1, 1, 1);
      job.rx  = 64;
      job.ry  = 32;
      job.cap = 16;
      random_costs(job, 4);
      random_field(job, 0);
      prepare(job);
      run_job(job);
      check_end("throughput");

      per_ctu = real'(job.row_end[2] - job.row_end[0]) / real'(2 * ceil_div(job.width, 64));
      traffic = real'(job.read_bytes) / real'(job.ideal_bytes());
      $display("[tb] throughput %s %s-bit %0dx%0d: %.1f cycles per CTU over CTU rows 1 and 2 (target %.0f)",
               generator, depth, block_size(), block_size(), per_ctu, target);
      $display("[tb] traffic %s %s-bit: %0d bytes read, ideal %0d, %.3f of ideal (target 1.15)",
               generator, depth, job.read_bytes, job.ideal_bytes(), traffic);
      if (per_ctu > target)
        fail($sformatf("throughput: %.1f cycles per CTU, above %.0f", per_ctu, target));
      if (traffic > 1.15)
        fail($sformatf("traffic: %.3f of ideal, above 1.15", traffic));
    endtask

    // -------------------------------------------------------------------------
    // Search quality on panning and zoom sequences
    // -------------------------------------------------------------------------
    // Each frame is searched against the one before, and the co-located
    // field is the previous job's output. The figure is the engine's total
    // best cost over the exhaustive search's. With +coloc_off or +spatial_off
    // frames 2 on run without that predictor, and every frame still writes
    // its field.
    task test_quality();
      string     clip        = "pan";
      int        frames      = 6;
      bit        coloc_off   = $test$plusargs("coloc_off");
      bit        spatial_off = $test$plusargs("spatial_off");
      kme_tb_job jobs[$];
      kme_tb_job previous    = null;
      real       engine      = 0.0;
      real       best        = 0.0;
      real       figure;

      void'($value$plusargs("seq=%s", clip));
      for (int f = 1; f < frames; f++) begin
        kme_tb_job job = new_job($sformatf("quality_%s_%0d", clip, f), 352, 288);
        use_file(job, clip, f, f - 1);
        job.two_ref = 0;
        use_features(job, 0, 1, previous != null, 1);
        if (previous != null) chain_field(job, previous);
        if (previous != null && coloc_off) job.coloc = 0;
        if (previous != null && spatial_off) job.spatial = 0;
        job.rx  = 32;
        job.ry  = 16;
        job.cap = 16;
        job.keep_stats = 1;
        random_costs(job, 3);
        prepare(job);
        if (job.exhaustive_mean < 0.0)
          fail($sformatf("%s: no exhaustive cost from the model", job.name));
        jobs.push_back(job);
        previous = job;
      end
      run_queued(jobs, {"quality on ", clip});

      foreach (jobs[i]) begin
        real mean = real'(jobs[i].cost_sum) / real'(jobs[i].count);
        engine += real'(jobs[i].cost_sum);
        best   += jobs[i].exhaustive_mean * real'(jobs[i].count);
        note($sformatf("%s: mean best cost %.1f, exhaustive %.1f, %.3f, spatial %0d co-located %0d",
                       jobs[i].name, mean, jobs[i].exhaustive_mean,
                       mean / jobs[i].exhaustive_mean, jobs[i].spatial, jobs[i].coloc));
      end
      show_worst(jobs, 20);
      figure = engine / best;
      $display("[tb] quality %s%s%s: mean best cost %.3f of exhaustive search (target 1.05)",
               clip, coloc_off ? ", co-located off" : "", spatial_off ? ", spatial off" : "",
               figure);
      if (figure > 1.05)
        fail($sformatf("quality %s: %.3f of exhaustive search, above 1.05", clip, figure));
    endtask

    // The searches whose cost exceeds the exhaustive best the most, with the
    // predictor that won the predictor round. Job i is frame i + 1.
    function void show_worst(kme_tb_job jobs[$], int count);
      string names[5] = '{"zero", "left", "above", "aright", "coloc"};
      longint excess[$];
      int     job_index[$];
      int     record_index[$];
      int     order[$];

      foreach (jobs[i])
        foreach (jobs[i].records[k]) begin
          excess.push_back(longint'(jobs[i].records[k][`KME_B_COST]) -
                           jobs[i].exhaustive_costs[k]);
          job_index.push_back(i);
          record_index.push_back(k);
          order.push_back(order.size());
        end
      order.sort() with (-excess[item]);

      note("frame  block      co-located  winner  vector     cost   exhaustive  cost   excess");
      for (int n = 0; n < count && n < order.size(); n++) begin
        kme_tb_job  job   = jobs[job_index[order[n]]];
        int         k     = record_index[order[n]];
        bit [127:0] beat  = job.records[k];
        int         other = job.exhaustive_mv[k];
        int         coloc = job.model_coloc[k];
        note($sformatf("%-6d (%3d,%3d)  %-10s  %-6s  (%3d,%3d)  %5d  (%3d,%3d)   %5d  %5d",
                       job_index[order[n]] + 1, job.blocks_x[k], job.blocks_y[k],
                       job.coloc ? $sformatf("(%0d,%0d)", coloc >>> 16,
                                             int'($signed(16'(coloc)))) : "off",
                       names[job.winners[k]],
                       int'($signed(beat[`KME_B_MV_X])), int'($signed(beat[`KME_B_MV_Y])),
                       int'(beat[`KME_B_COST]), other >>> 16, int'($signed(16'(other))),
                       job.exhaustive_costs[k], excess[order[n]]));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Random parameter sets at small sizes, every block size
    // -------------------------------------------------------------------------
    function int pick_block();
      int index = $urandom_range(block_set.len() - 1);
      return block_set[index] - "0";
    endfunction

    // EARLY off, at one past a cost that the model reports, or anywhere
    function void pick_early(kme_tb_job job);
      int costs[$];
      int choice = $urandom_range(9);

      if (choice < 4) return;
      foreach (job.records[r]) costs.push_back(int'(job.records[r][`KME_B_COST]));
      costs.sort();
      case (choice)
        4, 5, 6: job.early = costs[$urandom_range(costs.size() - 1)] + 1;
        7:       job.early = $urandom_range('h7F_FFFF, 1);
        8:       job.early = 1;
        default: job.early = 'h7F_FFFF;
      endcase
      expect_job(job);
      sb.loaded = job;
    endfunction

    // A read limit of four bursts or fewer gets a picture of at most 160x128
    // to bound the run time.
    task test_sweep();
      int        jobs     = 12;
      int        shown[4] = '{0, 0, 0, 0};
      kme_tb_job previous = null;

      void'($value$plusargs("jobs=%d", jobs));
      for (int i = 0; i < jobs; i++) begin
        kme_tb_job job;
        int        limit  = $urandom_range(32, 1);
        bit        clip   = limit > 4 && $urandom_range(7) == 0;
        int        width  = clip ? 352 : 64 + 8 * $urandom_range(limit <= 4 ? 12 : 42);
        int        height = clip ? 288 : 64 + $urandom_range(limit <= 4 ? 64 : 236);

        job = new_job($sformatf("sweep_%0d", i), width, height);
        job.mode = pick_block();
        if (clip) begin
          string names[3] = '{"testsrc2", "mandelbrot", "noise"};
          int    frame    = $urandom_range(2);
          use_file(job, names[$urandom_range(2)], frame, (frame + 1 + $urandom_range(1)) % 3);
        end else begin
          case ($urandom_range(4))
            0: use_synth(job, KME_SYN_NOISE, $urandom_range(1000), $urandom_range(1000));
            1: use_synth(job, KME_SYN_GRADIENT, $urandom_range(100), $urandom_range(100));
            2: use_synth(job, KME_SYN_FLAT, $urandom_range(255), $urandom_range(255));
            default: use_shifted_noise(job, $urandom_range(1000), $urandom_range(24) - 12,
                                       $urandom_range(12) - 6);
          endcase
        end
        use_features(job, $urandom_range(1), $urandom_range(1), $urandom_range(1),
                     $urandom_range(1));
        job.ten_bit   = $urandom_range(1);
        job.high_bits = job.ten_bit && $urandom_range(1);
        job.rx    = $urandom_range(64, 8);
        job.ry    = $urandom_range(32, 8);
        job.cap   = $urandom_range(32, 1);
        job.limit = limit;
        job.pitch = 128 * ceil_div(job.width * job.sample_bytes(), 128) + 128 * $urandom_range(2);
        case ($urandom_range(3))
          0:       shape_costs(job, $urandom_range(8));
          1:       foreach (job.cost[k]) job.cost[k] = $urandom_range('hFFFF);
          default: random_costs(job, $urandom_range(40));
        endcase
        if (job.coloc) begin
          if (previous != null && previous.field_wr && previous.width == width &&
              previous.height == height)
            chain_field(job, previous);
          else
            random_field(job, $urandom_range(30));
        end
        job.in_place = job.coloc && job.field_wr && $urandom_range(1);
        prepare(job);
        pick_early(job);
        shown[job.block_code()]++;

        while (sb.pending.size() >= 3) tick();
        sink.ready_pct = $urandom_range(3) == 0 ? $urandom_range(20, 2) : $urandom_range(100, 20);
        write_job(job, $urandom_range(3) == 0, 1);
        submit(job);
        previous = job;
      end
      check_end("parameter sweep");
      note($sformatf("sweep: %0d jobs at 8x8, %0d at 16x16, %0d at 32x32, %0d at 64x64", shown[0],
                     shown[1], shown[2], shown[3]));
    endtask

    // -------------------------------------------------------------------------
    // Register rewrites while one job runs and another waits
    // -------------------------------------------------------------------------
    // Random values go to every parameter register and the cost table until
    // the running job ends. Each job is checked against its own parameters,
    // and any read of the scribbled bases fails in the memory model.
    task scribble(kme_tb_job running, kme_tb_job queued, output int rounds);
      logic [11:0] addrs[$];
      int          value;

      addrs = '{`KME_REG_CUR_BASE_LO, `KME_REG_CUR_BASE_HI, `KME_REG_REF0_BASE_LO,
                `KME_REG_REF0_BASE_HI, `KME_REG_REF1_BASE_LO, `KME_REG_REF1_BASE_HI,
                `KME_REG_FRD_BASE_LO, `KME_REG_FRD_BASE_HI, `KME_REG_FWR_BASE_LO,
                `KME_REG_FWR_BASE_HI, `KME_REG_PIC_PITCH, `KME_REG_FIELD_PITCH,
                `KME_REG_PIC_SIZE, `KME_REG_MODE, `KME_REG_RANGE, `KME_REG_SEARCH,
                `KME_REG_EARLY, `KME_REG_TAG, `KME_REG_AXI_CFG};
      for (int i = 0; i < 32; i++) addrs.push_back(`KME_REG_COST_BASE + 12'(4 * i));

      rounds = 0;
      while (running.status < 0) begin
        addrs.shuffle();
        foreach (addrs[i]) begin
          if (running.status >= 0) break;
          reg_write(addrs[i], $urandom, $urandom_range(2) == 0 ? 0 : -1);
        end
        reg_read(`KME_REG_STATUS, value);
        if (running.status < 0 && value[`KME_STS_QUEUE] != (queued != null ? 1 : 0))
          fail($sformatf("shadow: STATUS %h while %s runs", value, running.name));
        rounds++;
      end
      note($sformatf("shadow: %0d rounds of register writes while %s ran%s", rounds,
                     running.name, queued != null ? {" and ", queued.name, " waited"} : ""));
    endtask

    task test_shadow();
      kme_tb_job jobs[3];
      int        rounds[3];

      jobs[0] = new_job("shadow_running", 352, 288);
      use_file(jobs[0], generator, 1, 0);
      use_features(jobs[0], 1, 1, 1, 1);
      jobs[0].rx    = 40;
      jobs[0].ry    = 20;
      jobs[0].cap   = 12;
      jobs[0].limit = 24;

      jobs[1] = new_job("shadow_queued", 200, 136);
      use_shifted_noise(jobs[1], 2500, 3, -2);
      use_features(jobs[1], 0, 1, 0, 1);
      jobs[1].ten_bit   = 1;
      jobs[1].high_bits = 1;
      jobs[1].rx    = 13;
      jobs[1].ry    = 9;
      jobs[1].cap   = 5;
      jobs[1].limit = 7;

      jobs[2] = new_job("shadow_third", 264, 200);
      use_synth(jobs[2], KME_SYN_GRADIENT, 7, 29);
      use_features(jobs[2], 1, 0, 1, 1);
      jobs[2].in_place = 1;
      jobs[2].cap   = 32;
      jobs[2].limit = 6;

      foreach (jobs[i]) begin
        jobs[i].mode = block_set[i % block_set.len()] - "0";
        random_costs(jobs[i], 2 + 3 * i);
        prepare(jobs[i]);
      end
      jobs[1].early = int'(jobs[1].records[jobs[1].records.size() / 2][`KME_B_COST]);
      expect_job(jobs[1]);
      sb.loaded = jobs[1];

      // Running and queued, then running with the third queued, then alone
      run_job(jobs[0]);
      write_job(jobs[1], 0, 1);
      submit(jobs[1]);
      scribble(jobs[0], jobs[1], rounds[0]);
      write_job(jobs[2], 1, 1);
      submit(jobs[2]);
      scribble(jobs[1], jobs[2], rounds[1]);
      scribble(jobs[2], null, rounds[2]);
      check_end("shadow updates");
      if (rounds[0] == 0 || rounds[1] == 0)
        fail("shadow: no register was rewritten while a job was queued");
    endtask

    // -------------------------------------------------------------------------
    // Largest picture
    // -------------------------------------------------------------------------
    // Synthetic pictures keep the inputs small: reference 0 is the current
    // noise moved by (3, -2), reference 1 a gradient.
    task test_largest();
      kme_tb_job job = new_job($sformatf("largest_%0d", block_size()), 4096, 2304);

      use_shifted_noise(job, 4096, 3, -2);
      job.ref1.kind = KME_SYN_GRADIENT;
      job.ref1.seed = 17;
      use_features(job, 1, 1, 1, 1);
      random_costs(job, 3);
      random_field(job, 5);
      prepare(job);
      run_job(job);
      check_end("largest picture");
    endtask

    // -------------------------------------------------------------------------
    // Abort with a field write open, SLVERR with records stalled
    // -------------------------------------------------------------------------
    // Slow write responses hold each field write open for hundreds of cycles,
    // so the abort lands while one is in flight. A sink that is almost never
    // ready keeps records waiting when the failing read returns.
    task test_stop_phase();
      kme_tb_job base;
      kme_tb_job clean;
      int        writes[3]  = '{1, 6, 20};
      int        records[2] = '{2, 40};
      int        ready_pct  = sink.ready_pct;
      int        wlat_min   = memory.wlat_min;
      int        wlat_max   = memory.wlat_max;

      base = new_job("stop_phase", 200, 136);
      use_synth(base, KME_SYN_NOISE, 1301, 1302);
      use_features(base, two_ref, 1, 0, 1);
      prepare(base);

      // Abort at the first, sixth and twentieth field write
      memory.wlat_min = 200;
      memory.wlat_max = 400;
      foreach (writes[i]) begin
        kme_tb_job       job;
        longint unsigned first = memory.writes;

        job = clone_job(base, $sformatf("stop_phase_abort_write_%0d", writes[i]));
        job.allowed = ALLOW_ABORTED | ALLOW_DONE;
        write_job(job, 0, 1);
        submit(job);
        while (job.status < 0 && (memory.writes - first < writes[i] || memory.writes_open == 0))
          tick();
        if (job.status >= 0)
          fail($sformatf("stop_phase: the job ended before field write %0d", writes[i]));
        abort(0);
        check_end($sformatf("abort at field write %0d", writes[i]), IRQ_ABORTED);
        note($sformatf("abort at field write %0d: %s with %0d of %0d records", writes[i],
                       status_name(job.status), job.count, job.records.size()));
      end
      memory.wlat_min = wlat_min;
      memory.wlat_max = wlat_max;

      // SLVERR on the next burst once records wait on the stream
      foreach (records[i]) begin
        kme_tb_job job;

        job = clone_job(base, $sformatf("stop_phase_slverr_stalled_%0d", records[i]));
        job.allowed = ALLOW_ERROR;
        write_job(job, 0, 1);
        submit(job);
        wait_records(job, records[i]);
        sink.ready_pct = 3;
        while (job.status < 0 && !(sink.tvalid === 1 && sink.tready !== 1)) tick();
        memory.arm_read_error(1, -1);
        wait_jobs();
        sink.ready_pct = ready_pct;
        if (!memory.slverr_sent) fail("stop_phase: no read followed the stalled record");
        memory.slverr_burst = 0;
        check_end($sformatf("SLVERR after %0d records with the stream stalled", records[i]));
        note($sformatf("SLVERR after %0d records with the stream stalled: %0d of %0d records",
                       records[i], job.count, job.records.size()));
      end

      clean = clone_job(base, "stop_phase_clean");
      run_checked(clean, "clean job after the stops");
    endtask

    // -------------------------------------------------------------------------
    // Stops placed to the cycle
    // -------------------------------------------------------------------------
    task wait_due(string what, bit read, bit write);
      for (int k = 0; k < 200000; k++) begin
        if ((!read || memory.read_waiting) && (!write || memory.write_waiting)) return;
        tick();
      end
      fail($sformatf("%s: the held failure never came due", what));
    endtask

    task wait_failed(string what, bit read, bit write);
      for (int k = 0; k < 5000; k++) begin
        if ((!read || memory.slverr_cycle != 0) && (!write || memory.wslverr_cycle != 0)) return;
        tick();
      end
      fail($sformatf("%s: the released failure was never taken", what));
    endtask

    function longint failed_cycle(bit read);
      return read ? memory.slverr_cycle : memory.wslverr_cycle;
    endfunction

    // Releases one held failure and has a CTRL write accepted 'delay' cycles
    // after its handshake. For a delay of 1 or more the W beat waits until
    // the handshake is seen, so a late rready cannot shift the pair. The
    // cycles reached are checked, so a missed placement fails the test.
    task place_stop(string what, bit read, int ctrl, int delay);
      longint failed_at;
      longint accepted_at;

      wait_due(what, read, !read);
      fork
        axil.write_held(`KME_REG_CTRL, ctrl);
      join_none
      while (!axil.w_waiting) @(negedge ctl.clk);

      @(negedge ctl.clk);
      memory.release_read  = read;
      memory.release_write = !read;
      if (delay >= 0) @(negedge ctl.clk);
      while (delay > 0 && failed_cycle(read) == 0) @(negedge ctl.clk);
      repeat (delay > 1 ? delay - 1 : 0) @(negedge ctl.clk);
      axil.w_release = 1;
      while (axil.write_busy) tick();
      wait_failed(what, read, !read);

      failed_at   = failed_cycle(read);
      accepted_at = axil.vif.aw_taken > axil.vif.w_taken ? axil.vif.aw_taken : axil.vif.w_taken;
      if (accepted_at - failed_at != delay)
        fail($sformatf("%s: CTRL write accepted at cycle %0d, failure taken at %0d", what,
                       accepted_at, failed_at));
      note($sformatf("%s: failure taken at cycle %0d, CTRL %0d accepted at %0d", what, failed_at,
                     ctrl, accepted_at));
    endtask

    // Releases a held field read and a held field write so that the R
    // handshake falls 'offset' cycles after the B handshake
    task place_pair(string what, int offset);
      wait_due(what, 1, 1);
      @(negedge ctl.clk);
      memory.release_read  = offset <= 0;
      memory.release_write = offset >= 0;
      repeat (abs_int(offset)) @(negedge ctl.clk);
      if (offset > 0) memory.release_read = 1;
      if (offset < 0) memory.release_write = 1;
      wait_failed(what, 1, 1);
      if (memory.slverr_cycle - memory.wslverr_cycle != offset)
        fail($sformatf("%s: R failure taken at cycle %0d, B failure at %0d", what,
                       memory.slverr_cycle, memory.wslverr_cycle));
      note($sformatf("%s: R failure taken at cycle %0d, B failure at %0d", what,
                     memory.slverr_cycle, memory.wslverr_cycle));
    endtask

    task expect_error_regs(string what, longint unsigned address, int source, kme_tb_job job);
      reg_expect(`KME_REG_ERR_ADDR_LO, address[31:0], {what, ": ERR_ADDR_LO"});
      reg_expect(`KME_REG_ERR_ADDR_HI, 32'(address[39:32]), {what, ": ERR_ADDR_HI"});
      reg_expect(`KME_REG_ERR_INFO, (job.tag & 'hFFFF) << 16 | 2 << 4 | source,
                 {what, ": ERR_INFO"});
    endtask

    // -------------------------------------------------------------------------
    // Failure and abort in adjacent cycles
    // -------------------------------------------------------------------------
    // A failed read (or with +stop_source=write a failed field write) of a
    // running job with one job queued, and an abort accepted from one cycle
    // before to two cycles after it. An abort that comes first or in the
    // same cycle wins. A later one is held behind the error drain, which
    // flushes the queued job, and then sets ABORTED with nothing to flush.
    task test_stop_abort();
      kme_tb_job base;
      kme_tb_job small_base;
      kme_tb_job clean;
      string     source_name = "read";
      bit        write;
      int        delays[4]   = '{-1, 0, 1, 2};

      void'($value$plusargs("stop_source=%s", source_name));
      write = source_name == "write";
      base = new_job("stop_abort", 200, 136);
      use_synth(base, KME_SYN_NOISE, 2701, 2702);
      if (write) use_features(base, two_ref, 1, 0, 1);
      small_base = new_job("stop_abort_queued", 64, 64);
      use_synth(small_base, KME_SYN_GRADIENT, 6, 21);
      prepare(base);
      prepare(small_base);

      foreach (delays[i]) begin
        int          delay = delays[i];
        string       what  = $sformatf("%s failure, abort %0d cycles after it", source_name, delay);
        kme_tb_job   job   = clone_job(base, $sformatf("stop_abort_%s_%0d", source_name, i));
        kme_tb_job   queued = clone_job(small_base, $sformatf("stop_abort_queued_%0d", i));
        logic [31:0] kept[3];

        reg_read(`KME_REG_ERR_ADDR_LO, kept[0]);
        reg_read(`KME_REG_ERR_ADDR_HI, kept[1]);
        reg_read(`KME_REG_ERR_INFO, kept[2]);
        job.allowed    = delay > 0 ? ALLOW_ERROR : ALLOW_ABORTED;
        queued.allowed = ALLOW_FLUSHED;
        if (write) memory.arm_write_error(2 + i, 1);
        else memory.arm_read_error(30 + 11 * i, -1, 0, 1);
        write_job(job, 0, 1);
        submit(job);
        write_job(queued, 0, 1);
        submit(queued);
        place_stop(what, !write, 1 << `KME_CTRL_ABORT, delay);
        wait_jobs();
        memory.slverr_burst  = 0;
        memory.wslverr_write = 0;
        check_end(what, IRQ_ABORTED);

        // The error is captured when it wins. An error in the abort drain
        // is not, and for the same cycle the interface gives no rule.
        if (delay > 0)
          expect_error_regs(what, write ? memory.wslverr_addr : memory.slverr_addr,
                            write ? int'(`KME_SRC_FIELD_WR) : memory.slverr_area, job);
        if (delay < 0) begin
          reg_expect(`KME_REG_ERR_ADDR_LO, kept[0], {what, ": ERR_ADDR_LO kept"});
          reg_expect(`KME_REG_ERR_ADDR_HI, kept[1], {what, ": ERR_ADDR_HI kept"});
          reg_expect(`KME_REG_ERR_INFO, kept[2], {what, ": ERR_INFO kept"});
        end
        note($sformatf("%s: %s with %0d of %0d records, queued job %s", what,
                       status_name(job.status), job.count, job.records.size(),
                       status_name(queued.status)));
      end

      clean = clone_job(base, "stop_abort_clean");
      run_checked(clean, "clean job after the placed stops");
    endtask

    // -------------------------------------------------------------------------
    // Submit in the cycle of a failed read
    // -------------------------------------------------------------------------
    // The error owns the job queued in its cycle. A submit accepted one
    // cycle earlier is queued by then and flushed, and one accepted in the
    // same cycle or later stays queued and runs after the drain, as a
    // submit does that comes with an abort in one CTRL write.
    task test_stop_submit();
      kme_tb_job base;
      kme_tb_job small_base;
      kme_tb_job job;
      kme_tb_job queued;
      kme_tb_job fresh;
      kme_tb_job clean;
      int        delays[3] = '{-1, 0, 1};

      base = new_job("stop_submit", 200, 136);
      use_synth(base, KME_SYN_NOISE, 2801, 2802);
      small_base = new_job("stop_submit_small", 64, 64);
      use_synth(small_base, KME_SYN_GRADIENT, 8, 23);
      prepare(base);
      prepare(small_base);

      // Abort and submit in one CTRL write
      job    = clone_job(base, "stop_submit_aborted");
      queued = clone_job(small_base, "stop_submit_aborted_queued");
      fresh  = clone_job(small_base, "stop_submit_with_abort");
      job.allowed    = ALLOW_ABORTED;
      queued.allowed = ALLOW_FLUSHED;
      write_job(job, 0, 1);
      submit(job);
      write_job(queued, 0, 1);
      submit(queued);
      write_job(fresh, 0, 1);
      wait_records(job, 4);
      sb.add(fresh, cycle());
      reg_write(`KME_REG_CTRL, 1 << `KME_CTRL_ABORT | 1 << `KME_CTRL_SUBMIT);
      check_end("submit with an abort", IRQ_ABORTED);
      if (fresh.status != ST_DONE)
        fail($sformatf("submit with an abort: the new job ended %s", status_name(fresh.status)));

      foreach (delays[i]) begin
        int    delay = delays[i];
        string what  = $sformatf("submit %0d cycles after a failed read", delay);

        job    = clone_job(base, $sformatf("stop_submit_failing_%0d", i));
        queued = clone_job(small_base, $sformatf("stop_submit_queued_%0d", i));
        fresh  = clone_job(small_base, $sformatf("stop_submit_fresh_%0d", i));
        job.allowed    = ALLOW_ERROR;
        queued.allowed = ALLOW_FLUSHED;
        fresh.allowed  = delay < 0 ? ALLOW_FLUSHED : ALLOW_DONE;
        memory.arm_read_error(25 + 9 * i, -1, 0, 1);
        write_job(job, 0, 1);
        submit(job);
        write_job(queued, 0, 1);
        submit(queued);
        write_job(fresh, 0, 1);
        sb.add(fresh, cycle());
        place_stop(what, 1, 1 << `KME_CTRL_SUBMIT, delay);
        wait_jobs();
        memory.slverr_burst = 0;
        check_end(what);
        expect_error_regs(what, memory.slverr_addr, memory.slverr_area, job);
        note($sformatf("%s: the new job ended %s", what, status_name(fresh.status)));
      end

      clean = clone_job(base, "stop_submit_clean");
      run_checked(clean, "clean job after the placed submits");
    endtask

    // -------------------------------------------------------------------------
    // Failed field read and failed field write in adjacent cycles
    // -------------------------------------------------------------------------
    // The first failure is captured, and of two in one cycle the read
    task test_stop_read_write();
      kme_tb_job base;
      kme_tb_job clean;
      int        offsets[3] = '{-1, 0, 1};

      base = new_job("stop_read_write", 200, 136);
      use_synth(base, KME_SYN_NOISE, 2901, 2902);
      use_features(base, two_ref, 1, 1, 1);
      prepare(base);

      foreach (offsets[i]) begin
        int        offset = offsets[i];
        string     what   = $sformatf("field read failing %0d cycles after a field write", offset);
        kme_tb_job job    = clone_job(base, $sformatf("stop_read_write_%0d", i));

        job.allowed = ALLOW_ERROR;
        memory.arm_read_error(9, int'(`KME_SRC_FIELD_RD), 0, 1);
        memory.arm_write_error(1, 1);
        write_job(job, 0, 1);
        submit(job);
        place_pair(what, offset);
        wait_jobs();
        memory.slverr_burst  = 0;
        memory.wslverr_write = 0;
        check_end(what);
        if (offset > 0) expect_error_regs(what, memory.wslverr_addr, int'(`KME_SRC_FIELD_WR), job);
        else expect_error_regs(what, memory.slverr_addr, int'(`KME_SRC_FIELD_RD), job);
      end

      clean = clone_job(base, "stop_read_write_clean");
      run_checked(clean, "clean job after the field failures");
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
        "cif":          test_pairs(352, 288, pairs);
        "hd":           test_pairs(1280, 720, 1);
        "wide":         test_wide();
        "flat":         test_flat();
        "window":       test_window();
        "cap":          test_cap();
        "queue":        test_queue();
        "reject":       test_reject();
        "abort":        test_abort();
        "slverr":       test_slverr();
        "stream":       test_stream();
        "reset":        test_reset();
        "random_init":  test_random_init();
        "limit":        test_limit();
        "irq":          test_irq();
        "random":       test_random();
        "tiny":         test_tiny();
        "long":         test_long();
        "edge_mv":      test_edge_mv();
        "short_band":   test_short_band();
        "cost_table":   test_cost_table();
        "storm":        test_storm();
        "abort_sweep":  test_abort_sweep();
        "abort_restart": test_abort_restart();
        "abort_stall":  test_abort_stall();
        "slverr_place": test_slverr_place();
        "reset_sweep":  test_reset_sweep();
        "queue_edge":   test_queue_edge();
        "abort_submit": test_abort_submit();
        "abort_held":   test_abort_held();
        "pred_cif":     test_pred(352, 288);
        "pred_hd":      test_pred(1280, 720);
        "coloc":        test_coloc();
        "pred_outside": test_pred_outside();
        "flat_pred":    test_flat_pred();
        "sad_max":      test_sad_max();
        "slverr_field": test_slverr_field();
        "field_inplace": test_field_inplace();
        "early":        test_early();
        "starve":       test_starve();
        "accept_modes": test_accept_modes();
        "random_full":  test_random_full();
        "throughput":   test_throughput();
        "quality":      test_quality();
        "sweep":        test_sweep();
        "shadow":       test_shadow();
        "largest":      test_largest();
        "stop_phase":   test_stop_phase();
        "stop_abort":   test_stop_abort();
        "stop_submit":  test_stop_submit();
        "stop_read_write": test_stop_read_write();
        default:        fail($sformatf("unknown test '%s'", test_name));
      endcase

      tick(20);
      if (!sb.idle()) fail("jobs still pending at the end");
      if (memory.in_flight != 0) fail($sformatf("%0d reads in flight at the end", memory.in_flight));
      if (memory.writes_open != 0)
        fail($sformatf("%0d writes open at the end", memory.writes_open));
      if (sink.tvalid !== 0) fail("a stream beat is offered at the end");
      if (sink.accepted != longint'(sb.records) + longint'(sb.trailers))
        fail($sformatf("%0d stream beats accepted, %0d reached the scoreboard", sink.accepted,
                       sb.records + sb.trailers));
      note($sformatf("%0d jobs ended, %0d records, %0d trailers, %0d cycles", sb.finished.size(),
                     sb.records, sb.trailers, cycle()));
    endtask
  endclass

endpackage
