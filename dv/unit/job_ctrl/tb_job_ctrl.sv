// =============================================================================
// tb_job_ctrl.sv : job control testbench with unit stubs
// =============================================================================
`include "kme_defs.vh"

module tb_job_ctrl;

  localparam longint WATCHDOG_CYCLES = 400000;
  localparam logic [1:0] DONE = 2'd0;
  localparam logic [1:0] ERROR = 2'd1;
  localparam logic [1:0] ABORTED = 2'd2;
  localparam logic [1:0] FLUSHED = 2'd3;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                       job_push = 1'b0;
  logic [     `KME_JOB_W-1:0] job_push_data = '0;
  wire  [                1:0] queue_level;
  logic                       abort_req = 1'b0;
  logic                       end_flush = 1'b0;
  wire                        job_clear;
  wire                        job_stop;
  wire  [     `KME_JOB_W-1:0] job_active;
  wire                        search_ctu_valid;
  logic                       search_ctu_ready = 1'b0;
  wire  [ `KME_CTU_IDX_W-1:0] search_ctu_col;
  wire  [ `KME_CTU_IDX_W-1:0] search_ctu_row;
  wire                        search_ctu_row_first;
  wire                        search_ctu_row_last;
  wire                        search_ctu_last;
  wire                        fetch_idle;
  logic                       fetch_err_valid = 1'b0;
  logic [`KME_AXI_ADDR_W-1:0] fetch_err_addr = '0;
  logic [     `KME_SRC_W-1:0] fetch_err_src = '0;
  logic [                1:0] fetch_err_resp = '0;
  wire                        search_idle;
  wire                        search_done;
  wire                        trl_valid;
  logic                       trl_ready = 1'b0;
  wire  [               15:0] trl_tag;
  wire  [  `KME_STATUS_W-1:0] trl_status;
  logic                       trl_sent = 1'b0;
  wire                        sts_busy;
  wire                        sts_draining;
  wire                        ev_done;
  wire                        ev_error;
  wire                        ev_aborted;
  wire                        ev_err_capture;
  wire  [`KME_AXI_ADDR_W-1:0] ev_err_addr;
  wire  [     `KME_SRC_W-1:0] ev_err_src;
  wire  [                1:0] ev_err_resp;
  wire  [               15:0] ev_err_tag;
  wire                        ev_job_end;
  wire  [               15:0] ev_job_tag;
  wire  [  `KME_STATUS_W-1:0] ev_job_status;

  kme_job_ctrl dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_push            (job_push),
      .job_push_data       (job_push_data),
      .queue_level         (queue_level),
      .abort_req           (abort_req),
      .end_flush           (end_flush),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .job_active          (job_active),
      .search_ctu_valid    (search_ctu_valid),
      .search_ctu_ready    (search_ctu_ready),
      .search_ctu_col      (search_ctu_col),
      .search_ctu_row      (search_ctu_row),
      .search_ctu_row_first(search_ctu_row_first),
      .search_ctu_row_last (search_ctu_row_last),
      .search_ctu_last     (search_ctu_last),
      .fetch_idle          (fetch_idle),
      .fetch_err_valid     (fetch_err_valid),
      .fetch_err_addr      (fetch_err_addr),
      .fetch_err_src       (fetch_err_src),
      .fetch_err_resp      (fetch_err_resp),
      .search_idle         (search_idle),
      .search_done         (search_done),
      .trl_valid           (trl_valid),
      .trl_ready           (trl_ready),
      .trl_tag             (trl_tag),
      .trl_status          (trl_status),
      .trl_sent            (trl_sent),
      .sts_busy            (sts_busy),
      .sts_draining        (sts_draining),
      .ev_done             (ev_done),
      .ev_error            (ev_error),
      .ev_aborted          (ev_aborted),
      .ev_err_capture      (ev_err_capture),
      .ev_err_addr         (ev_err_addr),
      .ev_err_src          (ev_err_src),
      .ev_err_resp         (ev_err_resp),
      .ev_err_tag          (ev_err_tag),
      .ev_job_end          (ev_job_end),
      .ev_job_tag          (ev_job_tag),
      .ev_job_status       (ev_job_status)
  );

  // ---------------------------------------------------------------------------
  // Failure reporting
  // ---------------------------------------------------------------------------
  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= 20) finish_test();
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      finish_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs pushed
  // ---------------------------------------------------------------------------
  logic [`KME_JOB_W-1:0] entries[int];

  function automatic logic [`KME_JOB_W-1:0] make_entry(input logic [15:0] tag, input int width,
                                                       input int height);
    logic [`KME_JOB_W-1:0] entry;
    for (int i = 0; i < `KME_JOB_W; i++) entry[i] = 1'($urandom);
    entry[`KME_J_TAG]    = tag;
    entry[`KME_J_WIDTH]  = 13'(width);
    entry[`KME_J_HEIGHT] = 12'(height);
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Event log and checks
  // ---------------------------------------------------------------------------
  string  log_text = "";
  int     push_total = 0;
  int     start_total = 0;
  int     flushed_total = 0;
  int     flushed_ends = 0;
  int     done_events = 0;
  int     error_events = 0;
  int     done_trailers = 0;
  int     error_trailers = 0;
  int     aborted_trailers = 0;
  longint abort_cycle = -1;
  longint aborted_cycle = -1;
  longint stop_cycle = -1;
  logic   stop_last = 1'b0;
  logic   trl_outstanding = 1'b0;
  logic   running_check = 1'b0;
  int     expect_order           [$];
  bit     started                [int];
  bit     flush_asked            [int];
  bit     order_check = 0;

  function automatic void add_log(input string item);
    log_text = (log_text.len() == 0) ? item : {log_text, " ", item};
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (job_clear) begin
        add_log($sformatf("S%0h", job_active[`KME_J_TAG]));
        start_total++;
        started[int'(job_active[`KME_J_TAG])] = 1;
        if (!entries.exists(int'(job_active[`KME_J_TAG]))) begin
          fail($sformatf("job %0h started but never pushed", job_active[`KME_J_TAG]));
        end else if (job_active !== entries[int'(job_active[`KME_J_TAG])]) begin
          fail($sformatf("job_active of %0h differs from the pushed entry", job_active[`KME_J_TAG]
               ));
        end
      end
      if (trl_valid && trl_ready) begin
        add_log($sformatf("T%0h:%0d", trl_tag, trl_status));
        if (trl_status == DONE) done_trailers++;
        if (trl_status == ERROR) error_trailers++;
        if (trl_status == ABORTED) aborted_trailers++;
        if (order_check) begin
          int expected;
          if (expect_order.size() == 0) begin
            fail($sformatf("trailer %0h with no job waiting", trl_tag));
          end else begin
            expected = expect_order.pop_front();
            if (int'(trl_tag) != expected) begin
              fail($sformatf("trailer %0h, expected job %0h", trl_tag, expected));
            end
          end
          // A started job ends flushed only after an end_flush in its run
          if ((trl_status == FLUSHED) == started.exists(
                  int'(trl_tag)
              ) && !(trl_status == FLUSHED && flush_asked.exists(
                  int'(trl_tag)
              ))) begin
            fail($sformatf(
                 "trailer %0h status %0d against start %0b",
                 trl_tag,
                 trl_status,
                 started.exists(
                     int'(trl_tag)
                 )
                 ));
          end
        end
      end
      if (ev_job_end) begin
        add_log($sformatf("E%0h:%0d", ev_job_tag, ev_job_status));
        if (ev_job_status == FLUSHED) begin
          if (started.exists(int'(ev_job_tag))) flushed_ends++;
          else flushed_total++;
        end
      end
      if (ev_done) begin
        add_log("D");
        done_events++;
      end
      if (ev_error) begin
        add_log("R");
        error_events++;
      end
      if (ev_aborted) begin
        add_log("A");
        aborted_cycle = cycle;
      end
      if (ev_err_capture) begin
        add_log($sformatf("C%0h@%0h/%0d/%0d", ev_err_tag, ev_err_addr, ev_err_src, ev_err_resp));
      end
      if (abort_req) abort_cycle = cycle;
      if (end_flush && sts_busy) flush_asked[int'(job_active[`KME_J_TAG])] = 1;
      if (job_stop && !stop_last) stop_cycle = cycle;
      stop_last = job_stop;

      // Queue level from pushes, starts and flushed trailers
      if (queue_level != 2'(push_total - start_total - flushed_total)) begin
        fail($sformatf(
             "queue_level %0d, expected %0d", queue_level, push_total - start_total - flushed_total
             ));
      end
      if (job_push) begin
        if (queue_level == 2'd2) fail("testbench pushed into a full queue");
        push_total++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Abort and error scope
  // ---------------------------------------------------------------------------
  // Every job queued in the cycle that an abort or error is accepted ends
  // flushed, and every job queued later starts. An error is seen one cycle
  // after its acceptance, so the queue of the cycle before is kept.
  int          queued_tags       [$];
  int          prior_queue       [$];
  bit          owned             [int];
  int          scope_flushed = 0;
  int          scope_started = 0;
  logic [15:0] sent_tag;
  logic [ 1:0] sent_status;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_tags.delete();
      prior_queue.delete();
    end else begin
      if (job_clear) begin
        int tag;
        tag = int'(job_active[`KME_J_TAG]);
        if (queued_tags.size() == 0 || queued_tags[0] != tag) begin
          fail($sformatf("job %0h started out of queue order", tag));
        end else begin
          void'(queued_tags.pop_front());
        end
        if (owned.exists(tag)) fail($sformatf("job %0h started although an abort owned it", tag));
        scope_started++;
      end
      if (ev_err_capture) foreach (prior_queue[i]) owned[prior_queue[i]] = 1;
      if (abort_req) foreach (queued_tags[i]) owned[queued_tags[i]] = 1;
      prior_queue = queued_tags;
      if (trl_valid && trl_ready) begin
        sent_tag    = trl_tag;
        sent_status = trl_status;
      end
      if (trl_sent && sent_status == FLUSHED && !started.exists(int'(sent_tag))) begin
        if (queued_tags.size() == 0 || queued_tags[0] != int'(sent_tag)) begin
          fail($sformatf("flushed job %0h is not the queue head", sent_tag));
        end else begin
          void'(queued_tags.pop_front());
        end
        if (!owned.exists(int'(sent_tag))) begin
          fail($sformatf("job %0h flushed although no abort or error owned it", sent_tag));
        end
        scope_flushed++;
      end
      if (job_push) queued_tags.push_back(int'(job_push_data[`KME_J_TAG]));
    end
  end

  // ---------------------------------------------------------------------------
  // Results stub
  // ---------------------------------------------------------------------------
  int trl_ready_percent = 50;
  int sent_delay = -1;

  always @(posedge clk) begin
    trl_sent <= 1'b0;
    if (!rst_n) begin
      sent_delay = -1;
      trl_ready <= 1'b0;
    end else begin
      trl_ready <= ($urandom_range(99, 0) < trl_ready_percent);
      if (sent_delay > 0) begin
        sent_delay--;
        if (sent_delay == 0) trl_sent <= 1'b1;
      end
      if (trl_valid && trl_ready) begin
        if (sent_delay > 0) fail("trailer command while the last one is unsent");
        sent_delay = $urandom_range(3, 0);
        if (sent_delay == 0) trl_sent <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Search stub: descriptor checks and, in auto mode, completion
  // ---------------------------------------------------------------------------
  bit auto_mode = 0;
  int ctu_ready_percent = 100;
  int walk_cols = 0;
  int walk_rows = 0;
  int walk_col = 0;
  int walk_row = 0;
  int walk_count = 0;
  bit walk_complete = 0;
  int search_timer = 0;
  int fetch_timer = 0;
  bit stop_seen = 0;
  int walk_counts[int];

  // Directed cases raise done and idle for the job number they name, so
  // that both fall at the end of the next job_clear cycle as in the units.
  int job_epoch = 0;
  logic auto_done = 1'b0;
  logic auto_search_idle = 1'b1;
  logic auto_fetch_idle = 1'b1;
  logic manual_done = 1'b0;
  int manual_done_epoch = 0;
  int manual_search_epoch = 0;
  int manual_fetch_epoch = 0;

  assign search_done = auto_mode ? auto_done : manual_done && manual_done_epoch == job_epoch;
  assign search_idle = auto_mode ? auto_search_idle : manual_search_epoch == job_epoch;
  assign fetch_idle  = auto_mode ? auto_fetch_idle : manual_fetch_epoch == job_epoch;

  always @(posedge clk) begin
    if (!rst_n) begin
      search_ctu_ready <= 1'b0;
      walk_complete = 0;
    end else begin
      search_ctu_ready <= ($urandom_range(99, 0) < ctu_ready_percent);

      if (search_ctu_valid && search_ctu_ready) begin
        if (stop_seen) fail("descriptor taken after job_stop");
        if (walk_complete) fail("descriptor after the last one");
        if (search_ctu_col != 6'(walk_col) || search_ctu_row != 6'(walk_row)) begin
          fail($sformatf(
               "descriptor (%0d, %0d), expected (%0d, %0d)",
               search_ctu_col,
               search_ctu_row,
               walk_col,
               walk_row
               ));
        end
        if (search_ctu_row_first != (walk_col == 0)) fail("row_first flag");
        if (search_ctu_row_last != (walk_col == walk_cols - 1)) fail("row_last flag");
        if (search_ctu_last != (walk_col == walk_cols - 1 && walk_row == walk_rows - 1)) begin
          fail("last flag");
        end
        walk_count++;
        if (search_ctu_last) walk_complete = 1;
        if (walk_col == walk_cols - 1) begin
          walk_col = 0;
          walk_row++;
        end else begin
          walk_col++;
        end
        if (auto_mode) search_timer = search_timer + $urandom_range(6, 1);
        walk_counts[int'(job_active[`KME_J_TAG])] = walk_count;
      end
      stop_seen = job_stop;

      if (job_clear) begin
        walk_cols     = (int'(job_active[`KME_J_WIDTH]) + 63) / 64;
        walk_rows     = (int'(job_active[`KME_J_HEIGHT]) + 63) / 64;
        walk_col      = 0;
        walk_row      = 0;
        walk_count    = 0;
        walk_complete = 0;
        stop_seen     = 0;
        job_epoch        <= job_epoch + 1;
        auto_done        <= 1'b0;
        auto_search_idle <= 1'b0;
        auto_fetch_idle  <= 1'b0;
        if (auto_mode) begin
          search_timer = $urandom_range(10, 1);
          fetch_timer  = $urandom_range(60, 1);
        end
      end else if (auto_mode) begin
        if (search_timer > 0) search_timer--;
        if (fetch_timer > 0) fetch_timer--;
        if (!job_stop && sts_busy && $urandom_range(99, 0) == 0) begin
          fetch_timer = fetch_timer + $urandom_range(30, 1);
        end
        auto_search_idle <= (search_timer == 0);
        auto_fetch_idle  <= (fetch_timer == 0);
        if (walk_complete && search_timer == 0 && !job_stop) auto_done <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drive tasks
  // ---------------------------------------------------------------------------
  task automatic idle_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic push(input logic [15:0] tag, input int width = 64, input int height = 64);
    logic [`KME_JOB_W-1:0] entry;
    entry = make_entry(tag, width, height);
    entries[int'(tag)] = entry;
    expect_order.push_back(int'(tag));
    job_push      <= 1'b1;
    job_push_data <= entry;
    @(posedge clk);
    job_push      <= 1'b0;
    job_push_data <= make_entry(16'hFFFF, 0, 0);
  endtask

  task automatic push_with_abort(input logic [15:0] tag);
    abort_req <= 1'b1;
    push(tag);
    abort_req <= 1'b0;
  endtask

  task automatic abort();
    abort_req <= 1'b1;
    @(posedge clk);
    abort_req <= 1'b0;
  endtask

  task automatic fetch_error(input logic [39:0] address, input logic [2:0] source,
                             input logic [1:0] response, input bit with_abort = 0,
                             input bit with_flush = 0);
    fetch_err_valid <= 1'b1;
    fetch_err_addr  <= address;
    fetch_err_src   <= source;
    fetch_err_resp  <= response;
    abort_req       <= with_abort;
    end_flush       <= with_flush;
    @(posedge clk);
    fetch_err_valid <= 1'b0;
    abort_req       <= 1'b0;
    end_flush       <= 1'b0;
  endtask

  task automatic flush_end(input bit with_abort = 0);
    end_flush <= 1'b1;
    abort_req <= with_abort;
    @(posedge clk);
    end_flush <= 1'b0;
    abort_req <= 1'b0;
  endtask

  task automatic wait_start(input logic [15:0] tag);
    int guard;
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
      if (guard > 1000) begin
        fail($sformatf("job %0h did not start", tag));
        return;
      end
    end while (!job_clear);
    #1;
    if (job_active[`KME_J_TAG] !== tag) begin
      fail($sformatf("started %0h, expected %0h", job_active[`KME_J_TAG], tag));
    end
  endtask

  // The running job's search and fetch finish
  task automatic complete(input bit with_abort = 0, input bit with_flush = 0);
    manual_done         <= 1'b1;
    manual_done_epoch   <= job_epoch;
    manual_search_epoch <= job_epoch;
    manual_fetch_epoch  <= job_epoch;
    abort_req           <= with_abort;
    end_flush           <= with_flush;
    @(posedge clk);
    abort_req <= 1'b0;
    end_flush <= 1'b0;
  endtask

  // Units go idle after a stop
  task automatic units_idle();
    manual_search_epoch <= job_epoch;
    manual_fetch_epoch  <= job_epoch;
    @(posedge clk);
  endtask

  task automatic wait_quiet();
    int quiet;
    int guard;
    quiet = 0;
    guard = 0;
    while (quiet < 8) begin
      @(posedge clk);
      guard++;
      if (!sts_busy && !trl_valid && sent_delay <= 0 && queue_level == 0 && !job_clear) quiet++;
      else quiet = 0;
      if (guard > 200000) begin
        fail("job control did not go quiet");
        return;
      end
    end
  endtask

  task automatic begin_case(input string name);
    $display("case: %s", name);
    log_text = "";
  endtask

  task automatic expect_log(input string expected);
    if (log_text.toupper() != expected.toupper()) begin
      fail($sformatf("event log\n  got      '%s'\n  expected '%s'", log_text, expected));
    end
    if (sts_busy || sts_draining || queue_level != 0) fail("not idle at the end of the case");
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic case_single();
    begin_case("single job done");
    push(16'h11);
    wait_start(16'h11);
    idle_cycles(5);
    if (!sts_busy || sts_draining) fail("status while running");
    complete();
    wait_quiet();
    expect_log("S11 T11:0 E11:0 D");
  endtask

  task automatic case_back_to_back();
    begin_case("two queued jobs back to back");
    push(16'h21);
    push(16'h22);
    wait_start(16'h21);
    idle_cycles(3);
    complete();
    wait_start(16'h22);
    idle_cycles(3);
    complete();
    wait_quiet();
    expect_log("S21 T21:0 E21:0 D S22 T22:0 E22:0 D");
  endtask

  task automatic case_abort_one();
    begin_case("abort with one queued");
    push(16'h31);
    wait_start(16'h31);
    push(16'h32);
    idle_cycles(3);
    abort();
    @(posedge clk);
    #1;
    if (stop_cycle != abort_cycle + 1) fail("job_stop did not rise the cycle after the abort");
    if (!sts_draining) fail("not draining after the abort");
    idle_cycles(6);
    if (trl_valid) fail("trailer before the units are idle");
    units_idle();
    wait_quiet();
    expect_log("S31 T31:2 E31:2 T32:3 E32:3 A");
  endtask

  task automatic case_abort_two();
    begin_case("abort with two queued");
    push(16'h41);
    wait_start(16'h41);
    push(16'h42);
    @(posedge clk);
    push(16'h43);
    idle_cycles(2);
    abort();
    idle_cycles(4);
    manual_fetch_epoch <= job_epoch;
    idle_cycles(4);
    if (trl_valid) fail("trailer with search still busy");
    units_idle();
    wait_quiet();
    expect_log("S41 T41:2 E41:2 T42:3 E42:3 T43:3 E43:3 A");
  endtask

  task automatic case_error_flush();
    begin_case("error then flush");
    push(16'h51);
    wait_start(16'h51);
    push(16'h52);
    idle_cycles(2);
    fetch_error(40'h12_3456_7800, 3'd2, 2'd2);
    #1;
    if (!job_stop || !sts_draining) fail("job_stop or draining low the cycle after the error");
    idle_cycles(3);
    units_idle();
    wait_quiet();
    expect_log("S51 C51@1234567800/2/2 T51:1 E51:1 R T52:3 E52:3");

    begin_case("error with nothing queued");
    push(16'h53);
    wait_start(16'h53);
    fetch_error(40'h00_0000_0040, 3'd0, 2'd3);
    fetch_error(40'h00_0000_0080, 3'd1, 2'd2);
    units_idle();
    wait_quiet();
    expect_log("S53 C53@40/0/3 T53:1 E53:1 R");
  endtask

  task automatic case_submit_in_drain();
    begin_case("submit during a drain");
    push(16'h61);
    wait_start(16'h61);
    push(16'h62);
    abort();
    idle_cycles(2);
    push(16'h63);
    idle_cycles(2);
    units_idle();
    wait_start(16'h63);
    idle_cycles(2);
    complete();
    wait_quiet();
    expect_log("S61 T61:2 E61:2 T62:3 E62:3 A S63 T63:0 E63:0 D");

    begin_case("submit in the abort cycle");
    push(16'h71);
    wait_start(16'h71);
    push(16'h72);
    push_with_abort(16'h73);
    idle_cycles(2);
    units_idle();
    wait_start(16'h73);
    complete();
    wait_quiet();
    expect_log("S71 T71:2 E71:2 T72:3 E72:3 A S73 T73:0 E73:0 D");
  endtask

  task automatic case_abort_at_completion();
    begin_case("abort in the completion cycle");
    push(16'h81);
    wait_start(16'h81);
    push(16'h82);
    idle_cycles(2);
    complete(1);
    wait_quiet();
    expect_log("S81 T81:0 E81:0 D T82:3 E82:3 A");

    begin_case("abort while the done trailer is pending");
    trl_ready_percent = 0;
    push(16'h83);
    wait_start(16'h83);
    push(16'h84);
    complete();
    idle_cycles(3);
    abort();
    idle_cycles(3);
    trl_ready_percent = 50;
    wait_quiet();
    expect_log("S83 T83:0 E83:0 D T84:3 E84:3 A");
  endtask

  task automatic case_abort_and_error();
    begin_case("abort and error in one cycle");
    push(16'h91);
    wait_start(16'h91);
    push(16'h92);
    idle_cycles(2);
    fetch_error(40'h00_0000_1000, 3'd2, 2'd2, 1);
    idle_cycles(3);
    units_idle();
    wait_quiet();
    expect_log("S91 T91:2 E91:2 T92:3 E92:3 A");

    begin_case("error during an abort drain");
    push(16'h93);
    wait_start(16'h93);
    abort();
    idle_cycles(2);
    fetch_error(40'h00_0000_2000, 3'd0, 2'd2);
    idle_cycles(2);
    units_idle();
    wait_quiet();
    expect_log("S93 T93:2 E93:2 A");
  endtask

  task automatic case_abort_idle();
    begin_case("abort while idle, nothing queued");
    abort();
    @(posedge clk);
    #1;
    if (aborted_cycle != abort_cycle + 1) fail("ABORTED not set the cycle after an idle abort");
    wait_quiet();
    expect_log("A");

    begin_case("abort while idle, one queued");
    push(16'hA1);
    abort();
    wait_quiet();
    expect_log("TA1:3 EA1:3 A");

    begin_case("abort while idle with a submit in the same cycle");
    push(16'hA2);
    push_with_abort(16'hA3);
    wait_start(16'hA3);
    complete();
    wait_quiet();
    expect_log("TA2:3 EA2:3 A SA3 TA3:0 EA3:0 D");

    begin_case("abort during an error drain, two queued after it");
    push(16'hB1);
    wait_start(16'hB1);
    fetch_error(40'h00_0000_3000, 3'd1, 2'd3);
    push(16'hB2);
    @(posedge clk);
    push(16'hB3);
    abort();
    idle_cycles(3);
    if (!sts_draining) fail("not draining with an abort pending");
    units_idle();
    wait_quiet();
    expect_log("SB1 CB1@3000/1/3 TB1:1 EB1:1 R TB2:3 EB2:3 TB3:3 EB3:3 A");

    begin_case("abort during an abort drain");
    push(16'hC1);
    wait_start(16'hC1);
    push(16'hC2);
    abort();
    push(16'hC3);
    abort();
    idle_cycles(2);
    units_idle();
    wait_quiet();
    expect_log("SC1 TC1:2 EC1:2 TC2:3 EC2:3 A TC3:3 EC3:3 A");

    // F2 belongs to the error drain, so the held abort owns no job, and F3,
    // submitted after it, starts once the flushed trailer is sent.
    begin_case("abort while an error trailer is pending, then submit");
    push(16'hF1);
    wait_start(16'hF1);
    push(16'hF2);
    trl_ready_percent = 0;
    fetch_error(40'h00_0000_4000, 3'd3, 2'd2);
    units_idle();
    idle_cycles(4);
    if (!trl_valid) fail("error trailer not offered");
    abort();
    push(16'hF3);
    idle_cycles(2);
    trl_ready_percent = 50;
    wait_start(16'hF3);
    complete();
    wait_quiet();
    expect_log("SF1 CF1@4000/3/2 TF1:1 EF1:1 R TF2:3 EF2:3 A SF3 TF3:0 EF3:0 D");
  endtask

  // ---------------------------------------------------------------------------
  // Abort scope fixed at acceptance
  // ---------------------------------------------------------------------------
  task automatic case_abort_scope();
    begin_case("done trailer stalled, abort, then submit");
    trl_ready_percent = 0;
    push(16'h111);
    wait_start(16'h111);
    complete();
    idle_cycles(4);
    if (!trl_valid) fail("done trailer not offered");
    abort();
    push(16'h113);
    idle_cycles(6);
    if (job_clear || queue_level != 2'd1) fail("submitted job left the queue before the trailer");
    trl_ready_percent = 50;
    wait_start(16'h113);
    complete();
    wait_quiet();
    expect_log("S111 T111:0 E111:0 D A S113 T113:0 E113:0 D");

    begin_case("done trailer stalled with one queued, abort, then submit");
    trl_ready_percent = 0;
    push(16'h121);
    wait_start(16'h121);
    push(16'h122);
    complete();
    idle_cycles(3);
    abort();
    idle_cycles(2);
    push(16'h123);
    idle_cycles(4);
    trl_ready_percent = 50;
    wait_start(16'h123);
    complete();
    wait_quiet();
    expect_log("S121 T121:0 E121:0 D T122:3 E122:3 A S123 T123:0 E123:0 D");

    begin_case("abort held during a drain, then submit");
    push(16'h131);
    wait_start(16'h131);
    abort();
    idle_cycles(2);
    push(16'h133);
    idle_cycles(2);
    abort();
    push(16'h134);
    idle_cycles(3);
    if (!sts_draining || queue_level != 2'd2) fail("drain state with the held abort");
    units_idle();
    wait_start(16'h134);
    complete();
    wait_quiet();
    expect_log("S131 T131:2 E131:2 A T133:3 E133:3 A S134 T134:0 E134:0 D");

    begin_case("abort held during a stalled drain trailer, then submit");
    trl_ready_percent = 0;
    push(16'h141);
    wait_start(16'h141);
    push(16'h142);
    abort();
    units_idle();
    idle_cycles(3);
    push(16'h143);
    abort();
    idle_cycles(3);
    trl_ready_percent = 50;
    while (queue_level == 2'd2) @(posedge clk);
    push(16'h145);
    wait_start(16'h145);
    complete();
    wait_quiet();
    expect_log("S141 T141:2 E141:2 T142:3 E142:3 A T143:3 E143:3 A S145 T145:0 E145:0 D");

    begin_case("error, then submit");
    push(16'h151);
    wait_start(16'h151);
    push(16'h152);
    idle_cycles(2);
    fetch_error(40'h00_0000_5000, 3'd4, 2'd2);
    push(16'h153);
    idle_cycles(3);
    units_idle();
    wait_start(16'h153);
    complete();
    wait_quiet();
    expect_log("S151 C151@5000/4/2 T151:1 E151:1 R T152:3 E152:3 S153 T153:0 E153:0 D");

    begin_case("error with a stalled trailer, submit, then abort");
    trl_ready_percent = 0;
    push(16'h161);
    wait_start(16'h161);
    fetch_error(40'h00_0000_6000, 3'd0, 2'd3);
    push(16'h162);
    units_idle();
    idle_cycles(3);
    abort();
    push(16'h163);
    idle_cycles(3);
    trl_ready_percent = 50;
    wait_start(16'h163);
    complete();
    wait_quiet();
    expect_log("S161 C161@6000/0/3 T161:1 E161:1 R T162:3 E162:3 A S163 T163:0 E163:0 D");
  endtask

  // ---------------------------------------------------------------------------
  // Flushed end of the running job
  // ---------------------------------------------------------------------------
  task automatic case_end_flush();
    longint flush_cycle;
    longint sent_cycle;
    begin_case("end flush with one queued");
    push(16'h171);
    wait_start(16'h171);
    push(16'h172);
    idle_cycles(2);
    flush_cycle = cycle;
    flush_end();
    #1;
    if (!job_stop || !sts_draining) fail("job_stop or draining low the cycle after end_flush");
    idle_cycles(6);
    if (trl_valid) fail("flushed trailer before the units are idle");
    if (queue_level != 2'd1) fail("end_flush took a queued job");
    units_idle();
    while (!trl_sent) @(posedge clk);
    #1;
    sent_cycle = cycle;
    wait_start(16'h172);
    if (cycle != sent_cycle + 2) begin
      fail($sformatf(
           "job_clear %0d cycles after the flushed trailer, expected 2", cycle - sent_cycle));
    end
    complete();
    wait_quiet();
    expect_log("S171 T171:3 E171:3 S172 T172:0 E172:0 D");

    begin_case("end flush with nothing queued");
    push(16'h173);
    wait_start(16'h173);
    flush_end();
    flush_end();
    units_idle();
    wait_quiet();
    expect_log("S173 T173:3 E173:3");

    begin_case("end flush and abort in one cycle");
    push(16'h181);
    wait_start(16'h181);
    push(16'h182);
    idle_cycles(2);
    flush_end(1);
    idle_cycles(3);
    units_idle();
    wait_quiet();
    expect_log("S181 T181:2 E181:2 T182:3 E182:3 A");

    begin_case("end flush and error in one cycle");
    push(16'h191);
    wait_start(16'h191);
    push(16'h192);
    idle_cycles(2);
    fetch_error(40'h00_0000_7000, 3'd1, 2'd2, 0, 1);
    idle_cycles(3);
    units_idle();
    wait_quiet();
    expect_log("S191 C191@7000/1/2 T191:1 E191:1 R T192:3 E192:3");

    begin_case("end flush in the completion cycle");
    push(16'h1A1);
    wait_start(16'h1A1);
    push(16'h1A2);
    idle_cycles(2);
    complete(0, 1);
    wait_start(16'h1A2);
    complete();
    wait_quiet();
    expect_log("S1A1 T1A1:0 E1A1:0 D S1A2 T1A2:0 E1A2:0 D");

    begin_case("end flush while a done trailer waits and while idle");
    trl_ready_percent = 0;
    push(16'h1B1);
    wait_start(16'h1B1);
    complete();
    idle_cycles(3);
    flush_end();
    idle_cycles(3);
    trl_ready_percent = 50;
    wait_quiet();
    flush_end();
    idle_cycles(3);
    expect_log("S1B1 T1B1:0 E1B1:0 D");

    begin_case("end flush during an abort drain");
    push(16'h1C1);
    wait_start(16'h1C1);
    push(16'h1C2);
    abort();
    idle_cycles(2);
    flush_end();
    units_idle();
    wait_quiet();
    expect_log("S1C1 T1C1:2 E1C1:2 T1C2:3 E1C2:3 A");

    // The drain of a flushed end owns no queued job, so an abort held in it
    // owns the whole queue level at its acceptance.
    begin_case("abort during the flushed drain, then submit");
    push(16'h1D1);
    wait_start(16'h1D1);
    push(16'h1D2);
    flush_end();
    idle_cycles(2);
    abort();
    push(16'h1D3);
    idle_cycles(3);
    if (!sts_draining || queue_level != 2'd2) fail("drain state with the abort held");
    units_idle();
    wait_start(16'h1D3);
    complete();
    wait_quiet();
    expect_log("S1D1 T1D1:3 E1D1:3 T1D2:3 E1D2:3 A S1D3 T1D3:0 E1D3:0 D");

    begin_case("abort during the flushed drain, nothing queued");
    push(16'h1E1);
    wait_start(16'h1E1);
    flush_end();
    idle_cycles(2);
    abort();
    idle_cycles(2);
    units_idle();
    wait_quiet();
    expect_log("S1E1 T1E1:3 E1E1:3 A");

    begin_case("error during the flushed drain");
    push(16'h1F1);
    wait_start(16'h1F1);
    push(16'h1F2);
    flush_end();
    idle_cycles(2);
    fetch_error(40'h00_0000_8000, 3'd0, 2'd2);
    units_idle();
    wait_start(16'h1F2);
    complete();
    wait_quiet();
    expect_log("S1F1 T1F1:3 E1F1:3 S1F2 T1F2:0 E1F2:0 D");
  endtask

  // ---------------------------------------------------------------------------
  // CTU walk through whole jobs
  // ---------------------------------------------------------------------------
  task automatic case_walk(input int width, input int height, input logic [15:0] tag);
    int expected;
    begin_case($sformatf("CTU walk %0dx%0d", width, height));
    expected = ((width + 63) / 64) * ((height + 63) / 64);
    push(tag, width, height);
    wait_quiet();
    expect_log($sformatf("S%0h T%0h:0 E%0h:0 D", tag, tag, tag));
    if (!walk_counts.exists(int'(tag)) || walk_counts[int'(tag)] != expected) begin
      fail($sformatf(
           "%0dx%0d gave %0d descriptors, expected %0d",
           width,
           height,
           walk_counts.exists(
               int'(tag)
           ) ? walk_counts[int'(tag)] : 0,
           expected
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random jobs, aborts and errors
  // ---------------------------------------------------------------------------
  task automatic random_soak(input int cycles, input int abort_period, input int ready_low,
                             input logic [15:0] first_tag, input int flush_period = 0);
    bit pushed_last;
    logic [15:0] tag;
    int done_before, error_before, aborted_before, flushed_before, ends_before;
    begin_case("random jobs, aborts and errors");
    done_before    = done_trailers;
    error_before   = error_trailers;
    aborted_before = aborted_trailers;
    flushed_before = flushed_total;
    ends_before    = flushed_ends;
    order_check = 1;
    expect_order.delete();
    pushed_last = 0;
    tag = first_tag;
    for (int i = 0; i < cycles; i++) begin
      bit do_push;
      do_push = !pushed_last && queue_level < 2 && $urandom_range(59, 0) == 0;
      job_push <= do_push;
      abort_req <= ($urandom_range(abort_period - 1, 0) == 0);
      fetch_err_valid <= job_clear ? 1'b0 : (sts_busy && !job_stop && $urandom_range(1999, 0) == 0);
      fetch_err_addr <= {8'($urandom), 32'($urandom)};
      fetch_err_src <= 3'($urandom_range(4, 0));
      fetch_err_resp <= 2'($urandom_range(3, 2));
      if (flush_period > 0) begin
        end_flush <= sts_busy && !job_stop && $urandom_range(flush_period - 1, 0) == 0;
      end
      if (do_push) begin
        logic [`KME_JOB_W-1:0] entry;
        int width, height;
        width = 8 * $urandom_range(128, 8);
        height = $urandom_range(320, 64);
        entry = make_entry(tag, width, height);
        entries[int'(tag)] = entry;
        expect_order.push_back(int'(tag));
        job_push_data <= entry;
        tag++;
      end
      pushed_last = do_push;
      trl_ready_percent = (i % 2000 < 1000) ? 70 : ready_low;
      ctu_ready_percent = (i % 3000 < 1500) ? 80 : 30;
      @(posedge clk);
    end
    job_push <= 1'b0;
    abort_req <= 1'b0;
    fetch_err_valid <= 1'b0;
    end_flush <= 1'b0;
    wait_quiet();
    if (expect_order.size() != 0)
      fail($sformatf("%0d jobs without a trailer", expect_order.size()));
    if (done_events != done_trailers) fail("ev_done count differs from done trailers");
    if (error_events != error_trailers) fail("ev_error count differs from error trailers");
    $display("random: %0d jobs, %0d done, %0d error, %0d aborted, %0d flushed, %0d flushed ends",
             tag - first_tag, done_trailers - done_before, error_trailers - error_before,
             aborted_trailers - aborted_before, flushed_total - flushed_before,
             flushed_ends - ends_before);
    if (flush_period > 0 && flushed_ends == ends_before) fail("no flushed end in the run");
    order_check = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    idle_cycles(4);
    rst_n <= 1'b1;
    idle_cycles(2);

    case_single();
    case_back_to_back();
    case_abort_one();
    case_abort_two();
    case_error_flush();
    case_submit_in_drain();
    case_abort_at_completion();
    case_abort_and_error();
    case_abort_idle();
    case_abort_scope();
    case_end_flush();

    auto_mode = 1;
    ctu_ready_percent = 50;
    case_walk(64, 64, 16'hD1);
    case_walk(352, 288, 16'hD2);
    case_walk(1928, 1080, 16'hD3);
    case_walk(4096, 2304, 16'hD4);
    ctu_ready_percent = 100;
    case_walk(352, 288, 16'hD5);
    ctu_ready_percent = 10;
    case_walk(1928, 1080, 16'hD6);

    random_soak(60000, 1500, 20, 16'h1000);

    // Frequent aborts against a slow stream, so that many are held
    random_soak(40000, 200, 3, 16'h4000);

    // Flushed ends among the aborts and errors
    random_soak(40000, 1500, 20, 16'h6000, 800);
    idle_cycles(5);
    $display("scope: %0d jobs started, %0d flushed, all as owned", scope_started, scope_flushed);
    finish_test();
  end

endmodule
