// =============================================================================
// tb_fetch_reduce.sv : fetch engine test with the reducing current path
// =============================================================================
`include "kme_defs.vh"

module tb_fetch_reduce;
  import tb_fetch_pkg::*;
  import tb_fetch_reduce_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and job control
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic job_clear = 1'b0;
  logic job_stop = 1'b0;

  always #1 clk = ~clk;

  logic [ 39:0] prm_cur_base;
  logic [ 39:0] prm_ref0_base;
  logic [ 39:0] prm_ref1_base;
  logic [ 15:0] prm_pitch;
  logic [ 15:0] prm_ref_pitch;
  logic [ 12:0] prm_width;
  logic [ 11:0] prm_height;
  logic [ 12:0] prm_cur_width;
  logic [ 11:0] prm_cur_height;
  logic [  6:0] prm_range_x;
  logic [  5:0] prm_range_y;
  logic         prm_two_ref;
  logic         prm_no_ref;
  logic         prm_ten_bit;
  logic [  5:0] prm_rd_limit;

  // ---------------------------------------------------------------------------
  // Design and stand-ins
  // ---------------------------------------------------------------------------
  logic [  4:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arlock;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic [  3:0] arqos;
  logic         arvalid;
  logic         arready;
  logic [  4:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
  logic         awvalid;
  logic         wvalid;
  logic         bready;
  logic         fw_ready;
  logic         cl_wr_valid;

  logic         win_wr_valid       [2];
  logic         win_wr_ready       [2];
  logic [  6:0] win_wr_row         [2];
  logic [  6:0] win_wr_count       [2];
  logic [  8:0] win_wr_word        [2];
  logic [  1:0] win_wr_en          [2];
  logic [511:0] win_wr_data        [2];
  logic         win_gd_restart     [2];
  logic [  5:0] win_gd_restart_band[2];
  logic [  8:0] win_gd_restart_word[2];
  logic         win_gd_claim       [2];
  logic         win_gd_land        [2];
  logic         win_gd_release     [2];
  logic [  8:0] win_gd_release_word[2];
  logic [  5:0] win_gd_band        [2];
  logic [  8:0] win_gd_lo          [2];
  logic [  8:0] win_gd_mid         [2];
  logic [  8:0] win_gd_hi          [2];

  logic         cb_wr_valid;
  logic         cb_wr_ready;
  logic [  1:0] cb_wr_slot;
  logic [  5:0] cb_wr_row;
  logic [  1:0] cb_wr_tcol;
  logic [  1:0] cb_wr_en;
  logic [511:0] cb_wr_data;
  logic         cb_fill_done;
  logic [  1:0] cb_fill_slot;
  logic         cb_release_valid;
  logic [  1:0] cb_release_slot;
  logic [  3:0] cb_slot_full;
  logic         row_release;

  logic         err_valid;
  logic [ 39:0] err_addr;
  logic [  2:0] err_src;
  logic [  1:0] err_resp;
  logic         idle;

  // The write channels and field ports of an engine without the field path
  // are left open or tied off
  kme_fetch #(
      .FIELD (0),
      .REDUCE(1)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_clear           (job_clear),
      .job_stop            (job_stop),
      .prm_cur_base        (prm_cur_base),
      .prm_ref0_base       (prm_ref0_base),
      .prm_ref1_base       (prm_ref1_base),
      .prm_pitch           (prm_pitch),
      .prm_width           (prm_width),
      .prm_height          (prm_height),
      .prm_cur_width       (prm_cur_width),
      .prm_cur_height      (prm_cur_height),
      .prm_ref_pitch       (prm_ref_pitch),
      .prm_no_ref          (prm_no_ref),
      .prm_range_x         (prm_range_x),
      .prm_range_y         (prm_range_y),
      .prm_two_ref         (prm_two_ref),
      .prm_ten_bit         (prm_ten_bit),
      .prm_rd_limit        (prm_rd_limit),
      .prm_frd_base        (40'd0),
      .prm_fwr_base        (40'd0),
      .prm_field_pitch     (16'd0),
      .prm_coloc           (1'b0),
      .prm_field_wr        (1'b0),
      .row_release         (row_release),
      .m_axi_arid          (arid),
      .m_axi_araddr        (araddr),
      .m_axi_arlen         (arlen),
      .m_axi_arsize        (arsize),
      .m_axi_arburst       (arburst),
      .m_axi_arlock        (arlock),
      .m_axi_arcache       (arcache),
      .m_axi_arprot        (arprot),
      .m_axi_arqos         (arqos),
      .m_axi_arvalid       (arvalid),
      .m_axi_arready       (arready),
      .m_axi_rid           (rid),
      .m_axi_rdata         (rdata),
      .m_axi_rresp         (rresp),
      .m_axi_rlast         (rlast),
      .m_axi_rvalid        (rvalid),
      .m_axi_rready        (rready),
      .m_axi_awid          (),
      .m_axi_awaddr        (),
      .m_axi_awlen         (),
      .m_axi_awsize        (),
      .m_axi_awburst       (),
      .m_axi_awlock        (),
      .m_axi_awcache       (),
      .m_axi_awprot        (),
      .m_axi_awqos         (),
      .m_axi_awvalid       (awvalid),
      .m_axi_awready       (1'b0),
      .m_axi_wdata         (),
      .m_axi_wstrb         (),
      .m_axi_wlast         (),
      .m_axi_wvalid        (wvalid),
      .m_axi_wready        (1'b0),
      .m_axi_bid           (5'd0),
      .m_axi_bresp         (2'd0),
      .m_axi_bvalid        (1'b0),
      .m_axi_bready        (bready),
      .win0_wr_valid       (win_wr_valid[0]),
      .win0_wr_ready       (win_wr_ready[0]),
      .win0_wr_row         (win_wr_row[0]),
      .win0_wr_count       (win_wr_count[0]),
      .win0_wr_word        (win_wr_word[0]),
      .win0_wr_en          (win_wr_en[0]),
      .win0_wr_data        (win_wr_data[0]),
      .win0_gd_restart     (win_gd_restart[0]),
      .win0_gd_restart_band(win_gd_restart_band[0]),
      .win0_gd_restart_word(win_gd_restart_word[0]),
      .win0_gd_claim       (win_gd_claim[0]),
      .win0_gd_land        (win_gd_land[0]),
      .win0_gd_lo          (win_gd_lo[0]),
      .win0_gd_hi          (win_gd_hi[0]),
      .win1_wr_valid       (win_wr_valid[1]),
      .win1_wr_ready       (win_wr_ready[1]),
      .win1_wr_row         (win_wr_row[1]),
      .win1_wr_count       (win_wr_count[1]),
      .win1_wr_word        (win_wr_word[1]),
      .win1_wr_en          (win_wr_en[1]),
      .win1_wr_data        (win_wr_data[1]),
      .win1_gd_restart     (win_gd_restart[1]),
      .win1_gd_restart_band(win_gd_restart_band[1]),
      .win1_gd_restart_word(win_gd_restart_word[1]),
      .win1_gd_claim       (win_gd_claim[1]),
      .win1_gd_land        (win_gd_land[1]),
      .win1_gd_lo          (win_gd_lo[1]),
      .win1_gd_hi          (win_gd_hi[1]),
      .cb_wr_valid         (cb_wr_valid),
      .cb_wr_ready         (cb_wr_ready),
      .cb_wr_slot          (cb_wr_slot),
      .cb_wr_row           (cb_wr_row),
      .cb_wr_tcol          (cb_wr_tcol),
      .cb_wr_en            (cb_wr_en),
      .cb_wr_data          (cb_wr_data),
      .cb_fill_done        (cb_fill_done),
      .cb_fill_slot        (cb_fill_slot),
      .cb_slot_full        (cb_slot_full),
      .cl_wr_valid         (cl_wr_valid),
      .cl_wr_slot          (),
      .cl_wr_urow          (),
      .cl_wr_data          (),
      .fw_valid            (1'b0),
      .fw_ready            (fw_ready),
      .fw_col              (6'd0),
      .fw_row              (6'd0),
      .fw_urow             (2'd0),
      .fw_strb             (32'd0),
      .fw_data             (256'd0),
      .err_valid           (err_valid),
      .err_addr            (err_addr),
      .err_src             (err_src),
      .err_resp            (err_resp),
      .idle                (idle)
  );

  tb_fetch_reduce_axi u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arqos  (arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  tb_fetch_win #(
      .PIC(PIC_REF0)
  ) u_win0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_clear      (job_clear),
      .wr_valid       (win_wr_valid[0]),
      .wr_ready       (win_wr_ready[0]),
      .wr_row         (win_wr_row[0]),
      .wr_count       (win_wr_count[0]),
      .wr_word        (win_wr_word[0]),
      .wr_en          (win_wr_en[0]),
      .wr_data        (win_wr_data[0]),
      .gd_restart     (win_gd_restart[0]),
      .gd_restart_band(win_gd_restart_band[0]),
      .gd_restart_word(win_gd_restart_word[0]),
      .gd_claim       (win_gd_claim[0]),
      .gd_land        (win_gd_land[0]),
      .gd_release     (win_gd_release[0]),
      .gd_release_word(win_gd_release_word[0]),
      .gd_band        (win_gd_band[0]),
      .gd_lo          (win_gd_lo[0]),
      .gd_mid         (win_gd_mid[0]),
      .gd_hi          (win_gd_hi[0])
  );

  tb_fetch_win #(
      .PIC(PIC_REF1)
  ) u_win1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_clear      (job_clear),
      .wr_valid       (win_wr_valid[1]),
      .wr_ready       (win_wr_ready[1]),
      .wr_row         (win_wr_row[1]),
      .wr_count       (win_wr_count[1]),
      .wr_word        (win_wr_word[1]),
      .wr_en          (win_wr_en[1]),
      .wr_data        (win_wr_data[1]),
      .gd_restart     (win_gd_restart[1]),
      .gd_restart_band(win_gd_restart_band[1]),
      .gd_restart_word(win_gd_restart_word[1]),
      .gd_claim       (win_gd_claim[1]),
      .gd_land        (win_gd_land[1]),
      .gd_release     (win_gd_release[1]),
      .gd_release_word(win_gd_release_word[1]),
      .gd_band        (win_gd_band[1]),
      .gd_lo          (win_gd_lo[1]),
      .gd_mid         (win_gd_mid[1]),
      .gd_hi          (win_gd_hi[1])
  );

  tb_fetch_reduce_cb u_cb (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .wr_valid     (cb_wr_valid),
      .wr_ready     (cb_wr_ready),
      .wr_slot      (cb_wr_slot),
      .wr_row       (cb_wr_row),
      .wr_tcol      (cb_wr_tcol),
      .wr_en        (cb_wr_en),
      .wr_data      (cb_wr_data),
      .fill_done    (cb_fill_done),
      .fill_slot    (cb_fill_slot),
      .release_valid(cb_release_valid),
      .release_slot (cb_release_slot),
      .slot_full    (cb_slot_full)
  );

  tb_fetch_search u_search (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_clear        (job_clear),
      .job_stop         (job_stop),
      .slot_full        (cb_slot_full),
      .cb_release_valid (cb_release_valid),
      .cb_release_slot  (cb_release_slot),
      .win0_band        (win_gd_band[0]),
      .win0_lo          (win_gd_lo[0]),
      .win0_mid         (win_gd_mid[0]),
      .win0_release     (win_gd_release[0]),
      .win0_release_word(win_gd_release_word[0]),
      .win1_band        (win_gd_band[1]),
      .win1_lo          (win_gd_lo[1]),
      .win1_mid         (win_gd_mid[1]),
      .win1_release     (win_gd_release[1]),
      .win1_release_word(win_gd_release_word[1]),
      .row_release      (row_release)
  );

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  // After an error or a stop no new read may start and nothing may land
  bit          halted;
  bit          ar_held_at_halt;
  int          ar_after_halt;
  int          err_pulses;
  int          unused_window_events;
  logic [39:0] err_addr_seen;
  logic [ 2:0] err_src_seen;
  logic [ 1:0] err_resp_seen;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !job_clear) begin
      if (err_valid) begin
        err_pulses++;
        err_addr_seen = err_addr;
        err_src_seen  = err_src;
        err_resp_seen = err_resp;
      end
      if ((err_valid || job_stop) && !halted) begin
        halted          = 1;
        ar_held_at_halt = arvalid && !arready;
      end else if (halted && arvalid && arready) begin
        if (ar_held_at_halt) ar_held_at_halt = 0;
        else ar_after_halt++;
      end
      if (halted || err_valid) begin
        if (win_gd_land[0] || win_gd_land[1]) fail("stripe landed after an error or stop");
        if (cb_fill_done) fail("slot filled after an error or stop");
      end
      if (awvalid || wvalid || bready || fw_ready || cl_wr_valid) begin
        fail("write channel or field port active without the field path");
      end
      for (int w = 0; w < 2; w++) begin
        if (w >= (no_ref ? 0 : 1 + two_ref) && (win_wr_valid[w] || win_gd_restart[w] ||
                                                 win_gd_claim[w] || win_gd_land[w])) begin
          unused_window_events++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  int         jobs;
  int         stop_at;
  int         err_read;
  int         watchdog;
  int         seed;
  int         refs;
  int         style;
  int         cur_offset;
  logic [2:0] err_src_expected;
  real        cycles_per_ctu;
  real        cur_rate;

  task automatic run_job(int job, bit inject);
    longint start_cycle;
    longint halt_cycle;
    int     idle_run;
    bit     stopped_run;

    @(posedge clk);
    while (!idle) @(posedge clk);

    // job_stop stays high from a stop or error until the next job_clear
    job_clear <= 1'b1;
    job_stop  <= 1'b0;
    @(posedge clk);
    job_clear <= 1'b0;
    halted               = 0;
    ar_held_at_halt      = 0;
    ar_after_halt        = 0;
    err_pulses           = 0;
    unused_window_events = 0;
    u_mem.clear_stats();
    u_mem.err_read = (inject && err_read >= 0) ? err_read : -1;
    stopped_run    = inject && (err_read >= 0 || stop_at >= 0);
    start_cycle    = cycle;
    halt_cycle     = -1;
    idle_run       = 0;

    forever begin
      @(posedge clk);
      if (inject && stop_at >= 0 && cycle - start_cycle == stop_at) job_stop <= 1'b1;
      if (err_valid) job_stop <= 1'b1;
      if (halted && halt_cycle < 0) halt_cycle = cycle;
      if (!stopped_run && u_search.done() && idle) break;
      if (halted) begin
        idle_run = (idle && !u_search.busy()) ? idle_run + 1 : 0;
        if (idle_run > 400) break;
        if (cycle - halt_cycle > 20000) begin
          fail("fetch not idle 20000 cycles after the stop");
          break;
        end
      end
      if (cycle - start_cycle > watchdog) begin
        fail($sformatf(
             "job %0d watchdog after %0d cycles, %0d of %0d CTUs searched",
             job,
             watchdog,
             u_search.finished,
             ctu_cols * ctu_rows
             ));
        break;
      end
      if (errors > 20) break;
    end

    // Job checks
    if (unused_window_events != 0) begin
      fail($sformatf(
           "%0d events on the window of a reference the job does not have", unused_window_events));
    end
    if (stopped_run) begin
      if (!halted) fail("the error or stop never took effect");
      if (ar_after_halt != 0) fail($sformatf("%0d reads issued after the halt", ar_after_halt));
      if (err_read >= 0) begin
        if (!u_mem.err_injected) fail("the failing read was never issued");
        if (err_pulses != 1) fail($sformatf("err_valid pulsed %0d times", err_pulses));
        if (err_addr_seen != u_mem.err_addr_expected || err_src_seen != err_src_expected ||
            err_resp_seen != 2'b10) begin
          fail($sformatf(
               "error report %h src %0d resp %0d, expected %h src %0d resp 2",
               err_addr_seen,
               err_src_seen,
               err_resp_seen,
               u_mem.err_addr_expected,
               err_src_expected
               ));
        end
      end else if (err_pulses != 0) begin
        fail("err_valid without an error response");
      end
      $display(
          "job %0d: halted at cycle %0d of the job after %0d slot fills, idle again after %0d cycles",
          job, halt_cycle - start_cycle, u_cb.fills_total, cycle - halt_cycle);
    end else begin
      longint span;
      if (u_mem.reads[PIC_CUR] != expected_cur_reads()) begin
        fail($sformatf("%0d current reads, expected %0d", u_mem.reads[PIC_CUR], expected_cur_reads()
             ));
      end
      for (int p = PIC_REF0; p <= PIC_REF1; p++) begin
        int expected = (p - PIC_REF0 < (no_ref ? 0 : 1 + two_ref)) ? expected_reads(p) : 0;
        if (u_mem.reads[p] != expected) begin
          fail($sformatf("reference %0d: %0d reads, expected %0d", p - 1, u_mem.reads[p], expected
               ));
        end
      end
      if (u_cb.fills_total != ctu_cols * ctu_rows) begin
        fail($sformatf("%0d slot fills, expected %0d", u_cb.fills_total, ctu_cols * ctu_rows));
      end
      for (int w = 0; w < (no_ref ? 0 : 1 + two_ref); w++) begin
        int restarts = (w == 0) ? u_win0.restarts : u_win1.restarts;
        int lands = (w == 0) ? u_win0.lands : u_win1.lands;
        if (restarts != ctu_rows || lands != ctu_rows * (last_stripe + 1)) begin
          fail($sformatf(
               "window %0d: %0d restarts and %0d lands, expected %0d and %0d",
               w,
               restarts,
               lands,
               ctu_rows,
               ctu_rows * (last_stripe + 1)
               ));
        end
      end
      if (err_pulses != 0) fail("err_valid in a clean job");
      if (rd_limit > 1 && u_mem.lat_max > u_mem.lat_min + 20 && u_mem.reads[PIC_CUR] > 64 &&
          (u_mem.interleaved == 0 || u_mem.overtaken == 0)) begin
        fail($sformatf(
             "memory returned %0d interleaved beats and %0d bursts out of order",
             u_mem.interleaved,
             u_mem.overtaken
             ));
      end
      span           = u_mem.last_r - u_mem.first_ar + 1;
      cycles_per_ctu = real'(span) / real'(ctu_cols * ctu_rows);
      cur_rate       = real'(u_mem.bytes[PIC_CUR]) / real'(span);
      $display(
          "job %0d: %0d cycles, %0d current reads, %0d reference reads, %0d lowres samples checked",
          job, span, u_mem.reads[PIC_CUR], u_mem.reads[PIC_REF0] + u_mem.reads[PIC_REF1],
          u_cb.samples_checked);
      $display(
          "job %0d: %0.0f cycles per lowres CTU, current bytes per cycle %0.2f, mean reads in flight %0.1f, %0d interleaved beats, %0d bursts out of order, longest R wait %0d cycles",
          job, cycles_per_ctu, cur_rate, real'(u_mem.inflight_sum) / real'(span),
          u_mem.interleaved, u_mem.overtaken, u_mem.stall_max);
    end

    @(posedge clk);
  endtask

  initial begin
    int v;
    errors      = 0;
    cycle       = 0;
    full_width  = 352;
    full_height = 288;
    range_x     = 64;
    range_y     = 32;
    rd_limit    = 32;
    refs        = 1;
    ten_bit     = 0;
    coloc       = 0;
    field_wr    = 0;
    jobs        = 1;
    stop_at     = -1;
    err_read    = -1;
    watchdog    = 4000000;
    seed        = 1;
    style       = 0;
    cur_offset  = 128 * 3;
    void'($value$plusargs("width=%d", full_width));
    void'($value$plusargs("height=%d", full_height));
    void'($value$plusargs("rx=%d", range_x));
    void'($value$plusargs("ry=%d", range_y));
    void'($value$plusargs("limit=%d", rd_limit));
    void'($value$plusargs("refs=%d", refs));
    void'($value$plusargs("ten_bit=%d", ten_bit));
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("stop_at=%d", stop_at));
    void'($value$plusargs("err_read=%d", err_read));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("tb_seed=%d", seed));
    void'($value$plusargs("style=%d", style));
    void'($value$plusargs("cur_offset=%d", cur_offset));
    if ($value$plusargs("lat_min=%d", v)) u_mem.lat_min = v;
    if ($value$plusargs("lat_max=%d", v)) u_mem.lat_max = v;
    if ($value$plusargs("ar_ready=%d", v)) u_mem.ar_ready_pct = v;
    if ($value$plusargs("r_gap=%d", v)) u_mem.r_gap_pct = v;
    if ($value$plusargs("wr_ready=%d", v)) begin
      u_win0.ready_pct = v;
      u_win1.ready_pct = v;
      u_cb.ready_pct   = v;
    end
    if ($value$plusargs("search_max=%d", v)) u_search.delay_max = v;
    if ($value$plusargs("err_pic=%d", v)) u_mem.err_pic = v;
    err_src_expected = (u_mem.err_pic == PIC_CUR) ? `KME_SRC_CUR :
                       (u_mem.err_pic == PIC_REF1) ? `KME_SRC_REF1 : `KME_SRC_REF0;
    rng_state = 32'h9E37_79B9 ^ unsigned'(seed);
    no_ref = refs == 0;
    two_ref = refs == 2;
    max_value = ten_bit ? 1023 : 255;

    // The references and the walk use the lowres size. Pitches and bases are
    // multiples of 128, with a spare 128 bytes on some seeds.
    width = 8 * ((full_width + 15) / 16);
    height = (full_height + 1) / 2;
    full_pitch = ((full_width * (ten_bit ? 2 : 1) + 127) / 128) * 128 + 128 * (seed % 2);
    pitch = ((width * (ten_bit ? 2 : 1) + 127) / 128) * 128 + 128 * ((seed / 2) % 2);
    full_base = 40'h01_0000_0000 + cur_offset;
    base[0] = 40'h7F_0000_0000;
    base[1] = 40'h02_0000_1080;
    base[2] = 40'h80_0000_0f00;
    setup_geometry();
    make_pictures();
    make_full_picture(style);

    prm_cur_base   = 40'(full_base);
    prm_ref0_base  = 40'(base[1]);
    prm_ref1_base  = 40'(base[2]);
    prm_pitch      = 16'(full_pitch);
    prm_ref_pitch  = 16'(pitch);
    prm_width      = 13'(width);
    prm_height     = 12'(height);
    prm_cur_width  = 13'(full_width);
    prm_cur_height = 12'(full_height);
    prm_range_x    = 7'(range_x);
    prm_range_y    = 6'(range_y);
    prm_two_ref    = two_ref != 0;
    prm_no_ref     = no_ref != 0;
    prm_rd_limit   = 6'(rd_limit);
    prm_ten_bit    = ten_bit != 0;

    $display(
        "fetch reduce test: %0dx%0d to %0dx%0d %0d-bit pitch %0d and %0d base %h RX %0d RY %0d limit %0d refs %0d latency %0d..%0d",
        full_width, full_height, width, height, ten_bit ? 10 : 8, full_pitch, pitch, full_base,
        range_x, range_y, rd_limit, refs, u_mem.lat_min, u_mem.lat_max);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int job = 0; job < jobs && errors == 0; job++) begin
      run_job(job, job == 0);
    end

    if (errors != 0) begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $error("fetch reduce test failed");
      $finish;
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
