// =============================================================================
// tb_frac_results.sv : results unit testbench with beat and trailer model
// =============================================================================
`include "kme_frac_defs.vh"

module tb_frac_results;

  localparam DEPTH = `KME_FRAC_OUT_DEPTH;
  localparam WATCHDOG = 2000000;

  // ---------------------------------------------------------------------------
  // Clock, reset and design
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  reg          job_clear = 1'b0;
  reg  [ 15:0] prm_tag = '0;
  reg  [  1:0] prm_block = '0;
  reg          rec_valid = 1'b0;
  reg          rec_bi = 1'b0;
  reg          rec_ref = 1'b0;
  reg  [ 11:0] rec_block_x = '0;
  reg  [ 11:0] rec_block_y = '0;
  reg  [  9:0] rec_mv_x = '0;
  reg  [  8:0] rec_mv_y = '0;
  reg  [ 22:0] rec_satd = '0;
  reg  [ 23:0] rec_cost = '0;
  reg  [  2:0] rec_flags = '0;
  reg          rec_fedge = 1'b0;
  wire         rec_free;
  reg          trl_valid = 1'b0;
  wire         trl_ready;
  reg  [ 15:0] trl_tag = '0;
  reg  [  1:0] trl_status = '0;
  wire         trl_sent;
  wire         m_axis_tvalid;
  reg          m_axis_tready = 1'b0;
  wire [127:0] m_axis_tdata;
  wire         m_axis_tlast;
  wire         idle;

  kme_frac_results u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .prm_tag      (prm_tag),
      .prm_block    (prm_block),
      .rec_valid    (rec_valid),
      .rec_bi       (rec_bi),
      .rec_ref      (rec_ref),
      .rec_block_x  (rec_block_x),
      .rec_block_y  (rec_block_y),
      .rec_mv_x     (rec_mv_x),
      .rec_mv_y     (rec_mv_y),
      .rec_satd     (rec_satd),
      .rec_cost     (rec_cost),
      .rec_flags    (rec_flags),
      .rec_fedge    (rec_fedge),
      .rec_free     (rec_free),
      .trl_valid    (trl_valid),
      .trl_ready    (trl_ready),
      .trl_tag      (trl_tag),
      .trl_status   (trl_status),
      .trl_sent     (trl_sent),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .idle         (idle)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  bit [127:0] expected[$];
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned records_checked = 0;
  int unsigned trailers_checked[4] = '{0, 0, 0, 0};
  int unsigned queued_offers = 0;
  int unsigned full_seen = 0;
  int held;
  int sent;
  int pushed;
  int ready_pct;
  bit [127:0] data_prev;
  bit last_prev;
  bit stall_prev;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Beats from the interface document's Records tables
  function automatic bit [127:0] uni_beat(input bit ref_index, input int x, input int y,
                                          input int mvx, input int mvy, input int satd,
                                          input int cost, input int flags, input bit fedge);
    bit [127:0] beat;
    beat = '0;
    beat[1:0] = 2'd1;
    beat[2] = ref_index;
    beat[4:3] = prm_block;
    beat[5] = flags[0];
    beat[6] = flags[1];
    beat[7] = flags[2];
    beat[8] = fedge;
    beat[31:16] = prm_tag;
    beat[43:32] = x[11:0];
    beat[55:44] = y[11:0];
    beat[65:56] = mvx[9:0];
    beat[74:66] = mvy[8:0];
    beat[97:75] = satd[22:0];
    beat[121:98] = cost[23:0];
    return beat;
  endfunction

  function automatic bit [127:0] bi_beat(input int x, input int y, input int satd, input int cost);
    bit [127:0] beat;
    beat = '0;
    beat[1:0] = 2'd3;
    beat[4:3] = prm_block;
    beat[31:16] = prm_tag;
    beat[43:32] = x[11:0];
    beat[55:44] = y[11:0];
    beat[97:75] = satd[22:0];
    beat[121:98] = cost[23:0];
    return beat;
  endfunction

  function automatic bit [127:0] trailer_beat(input int status, input int tag, input int count);
    bit [127:0] beat;
    beat = '0;
    beat[1:0] = 2'd2;
    beat[9:8] = status[1:0];
    beat[31:16] = tag[15:0];
    beat[63:32] = count;
    return beat;
  endfunction

  // Stream side: every beat taken is checked in order, and a held beat stays
  always @(posedge clk) begin
    cycle <= cycle + 1;

    // A trailer is sent only when the stream takes it, in reset as well
    if (trl_sent !== (m_axis_tvalid && m_axis_tready && m_axis_tlast))
      fail($sformatf("trl_sent %b with tvalid %b tready %b tlast %b in reset %0d", trl_sent,
                     m_axis_tvalid, m_axis_tready, m_axis_tlast, !rst_n));
    if (rst_n) begin
      if (stall_prev && (!m_axis_tvalid || m_axis_tdata != data_prev || m_axis_tlast != last_prev))
        fail("beat changed while stalled");
      if (m_axis_tvalid && m_axis_tready) begin
        if (expected.size() == 0) fail("beat with nothing expected");
        else begin
          bit [127:0] want;
          want = expected.pop_front();
          if (m_axis_tdata != want || m_axis_tlast != (want[1:0] == 2'd2))
            fail($sformatf("beat %h last %0d expected %h", m_axis_tdata, m_axis_tlast, want));
          if (want[1:0] == 2'd2) trailers_checked[want[9:8]]++;
          else begin
            records_checked++;
            sent++;
          end
        end
      end
      if (rec_free) held--;
      if (held == DEPTH) full_seen++;
      if (trl_valid && !trl_ready && held != 0) queued_offers++;
      // The last record may leave in the cycle that the trailer is accepted,
      // and sent already counts it here
      if (trl_valid && trl_ready && pushed != sent) fail("trailer accepted with records queued");
      stall_prev <= m_axis_tvalid && !m_axis_tready;
      data_prev <= m_axis_tdata;
      last_prev <= m_axis_tlast;
      m_axis_tready <= ($urandom_range(1, 100) <= ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------
  task automatic push_records(input int count);
    int n;
    n = 0;
    while (n < count) begin
      @(posedge clk);
      rec_valid <= 1'b0;
      if (held < DEPTH && $urandom_range(0, 2) != 0) begin
        bit bi;
        int x, y, mvx, mvy, satd, cost, flags;
        bit ref_index, fedge;
        bi = ($urandom_range(0, 2) == 0);
        ref_index = $urandom_range(0, 1);
        x = $urandom;
        y = $urandom;
        mvx = $urandom;
        mvy = $urandom;
        satd = $urandom;
        cost = $urandom;
        flags = $urandom_range(0, 7);
        fedge = $urandom_range(0, 1);
        rec_valid   <= 1'b1;
        rec_bi      <= bi;
        rec_ref     <= ref_index;
        rec_block_x <= x[11:0];
        rec_block_y <= y[11:0];
        rec_mv_x    <= mvx[9:0];
        rec_mv_y    <= mvy[8:0];
        rec_satd    <= satd[22:0];
        rec_cost    <= cost[23:0];
        rec_flags   <= flags[2:0];
        rec_fedge   <= fedge;
        expected.push_back(bi ? bi_beat(x, y, satd, cost) : uni_beat(
                           ref_index, x, y, mvx, mvy, satd, cost, flags, fedge));
        held++;
        pushed++;
        n++;
      end
    end
    @(posedge clk);
    rec_valid <= 1'b0;
  endtask

  task automatic trailer(input int status, input int tag, input int count, input bit early);
    if (!early) wait (held == 0);
    @(posedge clk);
    trl_valid  <= 1'b1;
    trl_status <= status[1:0];
    trl_tag    <= tag[15:0];
    do @(posedge clk); while (!(trl_valid && trl_ready));
    expected.push_back(trailer_beat(status, tag, count));
    trl_valid <= 1'b0;
    while (!trl_sent) @(posedge clk);
  endtask

  // Reset falls in the cycle that the stream first takes a waiting trailer.
  // The trailer is then lost with the job, and a new job runs after it.
  task automatic reset_trailer();
    int count;
    ready_pct = 0;
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    repeat (2) @(posedge clk);
    trl_valid  <= 1'b1;
    trl_status <= 2'd0;
    trl_tag    <= 16'h5A5A;
    do @(posedge clk); while (!(trl_valid && trl_ready));
    trl_valid <= 1'b0;
    repeat (3) @(posedge clk);
    if (!m_axis_tvalid || !m_axis_tlast) fail("no trailer waits on the stream");
    @(negedge clk);
    rst_n         = 1'b0;
    m_axis_tready = 1'b1;
    stall_prev    = 1'b0;
    repeat (3) @(posedge clk);
    if (trl_sent !== 1'b0) fail("trl_sent in reset");
    rst_n <= 1'b1;
    held = 0;
    ready_pct = 100;
    @(posedge clk);
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    sent   = 0;
    pushed = 0;
    count  = 5;
    push_records(count);
    trailer(0, 16'h1234, count, 1'b0);
    if (sent != count) fail("records sent differ from records pushed after reset");
    repeat (2) @(posedge clk);
    if (!idle) fail("not idle after the trailer that follows reset");
  endtask

  int seed;
  int jobs;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 40;
    held = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int job = 0; job < jobs; job++) begin
      int count, status, flushes;
      prm_tag   <= $urandom;
      prm_block <= $urandom_range(0, 3);
      ready_pct = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(5, 90);
      if (job % 5 == 1) ready_pct = 3;
      @(posedge clk);
      job_clear <= 1'b1;
      @(posedge clk);
      job_clear <= 1'b0;
      sent   = 0;
      pushed = 0;
      count  = (job % 7 == 3) ? 0 : $urandom_range(1, 80);
      status = job % 4;
      push_records(count);
      // The running job's trailer, offered while records may still be queued
      trailer(status, $urandom, count, job % 2 == 0);
      if (sent != count) fail("records sent differ from records pushed");
      // Flushed trailers of queued jobs count no records
      flushes = (status != 0 && status != 3) ? $urandom_range(0, 2) : 0;
      for (int f = 0; f < flushes; f++) trailer(3, $urandom, 0, 1'b0);
      repeat (2) @(posedge clk);
      if (!idle) fail("not idle after the trailers");
      if (held != 0) fail("rec_free count differs from records sent");
    end
    if ($test$plusargs("reset_trailer")) reset_trailer();
    $display(
        "records %0d, trailers done %0d error %0d aborted %0d flushed %0d, trailers offered early %0d cycles, full FIFO %0d cycles",
        records_checked, trailers_checked[0], trailers_checked[1], trailers_checked[2],
        trailers_checked[3], queued_offers, full_seen);
    if (queued_offers == 0) fail("no trailer was offered while records were queued");
    if (errors == 0 && expected.size() == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
