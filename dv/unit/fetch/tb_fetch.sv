// =============================================================================
// tb_fetch.sv : fetch engine unit test
// =============================================================================
`include "kme_defs.vh"

// The file list of the rows without the field path sets this to 0
`ifndef TB_FETCH_FIELD
`define TB_FETCH_FIELD 1
`endif

module tb_fetch;
  import tb_fetch_pkg::*;

  localparam int FIELD = `TB_FETCH_FIELD;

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
  logic [ 12:0] prm_width;
  logic [ 11:0] prm_height;
  logic [  6:0] prm_range_x;
  logic [  5:0] prm_range_y;
  logic         prm_two_ref;
  logic         prm_ten_bit;
  logic [  5:0] prm_rd_limit;
  logic [ 39:0] prm_frd_base;
  logic [ 39:0] prm_fwr_base;
  logic [ 15:0] prm_field_pitch;
  logic         prm_coloc;
  logic         prm_field_wr;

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
  logic [  4:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awlock;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic [  3:0] awqos;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  4:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;

  logic         cl_wr_valid;
  logic [  1:0] cl_wr_slot;
  logic [  1:0] cl_wr_urow;
  logic [255:0] cl_wr_data;
  logic         fw_valid;
  logic         fw_ready;
  logic [  5:0] fw_col;
  logic [  5:0] fw_row;
  logic [  1:0] fw_urow;
  logic [ 31:0] fw_strb;
  logic [255:0] fw_data;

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

  kme_fetch #(
      .FIELD(FIELD)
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
      .prm_cur_width       (prm_width),
      .prm_cur_height      (prm_height),
      .prm_ref_pitch       (prm_pitch),
      .prm_no_ref          (1'b0),
      .prm_range_x         (prm_range_x),
      .prm_range_y         (prm_range_y),
      .prm_two_ref         (prm_two_ref),
      .prm_ten_bit         (prm_ten_bit),
      .prm_rd_limit        (prm_rd_limit),
      .prm_frd_base        (prm_frd_base),
      .prm_fwr_base        (prm_fwr_base),
      .prm_field_pitch     (prm_field_pitch),
      .prm_coloc           (prm_coloc),
      .prm_field_wr        (prm_field_wr),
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
      .m_axi_awid          (awid),
      .m_axi_awaddr        (awaddr),
      .m_axi_awlen         (awlen),
      .m_axi_awsize        (awsize),
      .m_axi_awburst       (awburst),
      .m_axi_awlock        (awlock),
      .m_axi_awcache       (awcache),
      .m_axi_awprot        (awprot),
      .m_axi_awqos         (awqos),
      .m_axi_awvalid       (awvalid),
      .m_axi_awready       (awready),
      .m_axi_wdata         (wdata),
      .m_axi_wstrb         (wstrb),
      .m_axi_wlast         (wlast),
      .m_axi_wvalid        (wvalid),
      .m_axi_wready        (wready),
      .m_axi_bid           (bid),
      .m_axi_bresp         (bresp),
      .m_axi_bvalid        (bvalid),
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
      .cl_wr_slot          (cl_wr_slot),
      .cl_wr_urow          (cl_wr_urow),
      .cl_wr_data          (cl_wr_data),
      .fw_valid            (fw_valid),
      .fw_ready            (fw_ready),
      .fw_col              (fw_col),
      .fw_row              (fw_row),
      .fw_urow             (fw_urow),
      .fw_strb             (fw_strb),
      .fw_data             (fw_data),
      .err_valid           (err_valid),
      .err_addr            (err_addr),
      .err_src             (err_src),
      .err_resp            (err_resp),
      .idle                (idle)
  );

  tb_fetch_axi u_mem (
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
      .rready (rready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .awcache(awcache),
      .awprot (awprot),
      .awqos  (awqos),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready)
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

  tb_fetch_cb u_cb (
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
      .slot_full    (cb_slot_full),
      .cl_valid     (cl_wr_valid),
      .cl_slot      (cl_wr_slot),
      .cl_urow      (cl_wr_urow),
      .cl_data      (cl_wr_data)
  );

  tb_fetch_fw u_fw (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_clear(job_clear),
      .fw_valid (fw_valid),
      .fw_ready (fw_ready),
      .fw_col   (fw_col),
      .fw_row   (fw_row),
      .fw_urow  (fw_urow),
      .fw_strb  (fw_strb),
      .fw_data  (fw_data)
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
  bit            halted;
  bit            ar_held_at_halt;
  int            ar_after_halt;
  bit            wr_held_at_halt;
  int            wr_after_halt;
  bit            aw_held_at_halt;
  int            aw_after_halt;
  logic          wr_fire;
  logic          wr_pending;
  int            err_pulses;
  logic   [39:0] err_addr_seen;
  logic   [ 2:0] err_src_seen;
  logic   [ 1:0] err_resp_seen;
  longint        failed_at;

  // The first failure of a job reaches job control one cycle after its R or
  // B handshake, the latency of an abort from CTRL. Any other latency lets
  // an abort in the neighboring cycle win over the error or lose to it.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !job_clear) begin
      if (err_valid) begin
        err_pulses++;
        err_addr_seen = err_addr;
        err_src_seen  = err_src;
        err_resp_seen = err_resp;
        if (err_pulses == 1 && cycle != failed_at + 1)
          fail($sformatf(
               "err_valid at cycle %0d, the failing response was taken at %0d", cycle, failed_at));
      end
      if (failed_at < 0 &&
          ((rvalid && rready && rresp != 2'b00) || (bvalid && bready && bresp != 2'b00)))
        failed_at = cycle;
      wr_fire = (win_wr_valid[0] && win_wr_ready[0]) || (win_wr_valid[1] && win_wr_ready[1]) ||
                (cb_wr_valid && cb_wr_ready);
      wr_pending = win_wr_valid[0] || win_wr_valid[1] || cb_wr_valid;
      if ((err_valid || job_stop) && !halted) begin
        halted          = 1;
        ar_held_at_halt = arvalid && !arready;
        wr_held_at_halt = wr_pending && !wr_fire;
        aw_held_at_halt = awvalid && !awready;
      end else if (halted) begin
        if (awvalid && awready) begin
          if (aw_held_at_halt) aw_held_at_halt = 0;
          else aw_after_halt++;
        end
        if (arvalid && arready) begin
          if (ar_held_at_halt) ar_held_at_halt = 0;
          else ar_after_halt++;
        end
        if (wr_fire) begin
          if (wr_held_at_halt) wr_held_at_halt = 0;
          else wr_after_halt++;
        end
      end
      if (halted || err_valid) begin
        if (win_gd_land[0] || win_gd_land[1]) fail("stripe landed after an error or stop");
        if (cb_fill_done) fail("slot filled after an error or stop");
      end
      // Field beats taken become expected writes, and under a halt every
      // beat must be taken at once
      if (fw_valid && fw_ready) begin
        int k;
        k = int'(fw_row) * ctu_cols + int'(fw_col);
        u_mem.exp_addr.push_back(field_addr(1, k, int'(fw_urow)));
        u_mem.exp_strb.push_back(fw_strb);
        u_mem.exp_data.push_back(fw_data);
      end
      if ((halted || job_stop) && fw_valid && !fw_ready) fail("field beat held under a halt");
      if (idle && u_mem.writes_outstanding() != 0) fail("idle with a field write outstanding");
      if (FIELD == 0 && (awvalid || wvalid || bready || fw_ready || cl_wr_valid)) begin
        fail("write channel or field port active without the field path");
      end
      if (!prm_two_ref && (win_wr_valid[1] || win_gd_restart[1] || win_gd_claim[1])) begin
        fail("reference 1 window used by a one-reference job");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  int jobs;
  int stop_at;
  int err_read;
  int watchdog;
  int seed;
  bit rate_test;
  logic [2:0] err_src_expected;
  real stripe_rate;
  real all_rate;
  real mean_inflight;
  real cycles_per_ctu;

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
    halted          = 0;
    ar_held_at_halt = 0;
    ar_after_halt   = 0;
    wr_held_at_halt = 0;
    wr_after_halt   = 0;
    aw_held_at_halt = 0;
    aw_after_halt   = 0;
    err_pulses      = 0;
    failed_at       = -1;
    u_mem.clear_stats();
    u_mem.err_read   = (inject && err_read >= 0) ? err_read : -1;
    u_mem.allow_skip = inject && (err_read >= 0 || stop_at >= 0);
    stopped_run      = inject && (err_read >= 0 || stop_at >= 0);
    start_cycle      = cycle;
    halt_cycle       = -1;
    idle_run         = 0;

    forever begin
      @(posedge clk);
      if (inject && stop_at >= 0 && cycle - start_cycle == stop_at) job_stop <= 1'b1;
      if (err_valid) job_stop <= 1'b1;
      if (halted && halt_cycle < 0) halt_cycle = cycle;
      if (!stopped_run && u_search.done() && u_fw.done() && idle) break;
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
    if (stopped_run) begin
      if (!halted) fail("the error or stop never took effect");
      if (ar_after_halt != 0) fail($sformatf("%0d reads issued after the halt", ar_after_halt));
      if (wr_after_halt != 0) fail($sformatf("%0d writes after the halt", wr_after_halt));
      if (aw_after_halt != 0) fail($sformatf("%0d field writes after the halt", aw_after_halt));
      if (u_mem.writes_outstanding() != 0) fail("field writes outstanding at the end");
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
      $display("job %0d: halted at cycle %0d of the job, idle again after %0d cycles", job,
               halt_cycle - start_cycle, cycle - halt_cycle);
    end else begin
      for (int p = 0; p < 4; p++) begin
        int expected = (p == PIC_REF1 && !two_ref) ? 0 : expected_reads(p);
        if (u_mem.reads[p] != expected) begin
          fail($sformatf("picture %0d: %0d reads, expected %0d", p, u_mem.reads[p], expected));
        end
      end
      if (u_cb.fills_total != ctu_cols * ctu_rows) begin
        fail($sformatf("%0d slot fills, expected %0d", u_cb.fills_total, ctu_cols * ctu_rows));
      end
      for (int w = 0; w < 1 + two_ref; w++) begin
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
      if (u_mem.writes_done != u_fw.total() || u_mem.exp_addr.size() != 0) begin
        fail($sformatf(
             "%0d field writes answered, expected %0d, %0d beats never written",
             u_mem.writes_done,
             u_fw.total(),
             u_mem.exp_addr.size()
             ));
      end
      if (coloc && u_cb.units_total != expected_reads(FIELD_RD)) begin
        fail($sformatf(
             "%0d co-located rows delivered, expected %0d",
             u_cb.units_total,
             expected_reads(
                 FIELD_RD
             )
             ));
      end
      begin
        longint span = u_mem.last_r - u_mem.first_ar + 1;
        stripe_rate = real'(u_mem.bytes[PIC_REF0] + u_mem.bytes[PIC_REF1]) / real'(span);
        all_rate    = real'(u_mem.bytes[0] + u_mem.bytes[1] + u_mem.bytes[2] + u_mem.bytes[3]) /
                      real'(span);
        mean_inflight = real'(u_mem.inflight_sum) / real'(cycle - start_cycle);
        cycles_per_ctu = real'(span) / real'(ctu_cols * ctu_rows);
        $display(
            "job %0d: %0d cycles, %0d reads, %0d field writes, stripe bytes per cycle %0.2f, all bytes %0.2f",
            job, span, u_mem.reads[0] + u_mem.reads[1] + u_mem.reads[2] + u_mem.reads[3],
            u_mem.writes_done, stripe_rate, all_rate);
      end
    end

    @(posedge clk);
  endtask

  initial begin
    int v;
    errors    = 0;
    cycle     = 0;
    width     = 352;
    height    = 288;
    range_x   = 64;
    range_y   = 32;
    rd_limit  = 32;
    two_ref   = 0;
    ten_bit   = 0;
    coloc     = 0;
    field_wr  = 0;
    jobs      = 1;
    stop_at   = -1;
    err_read  = -1;
    watchdog  = 2000000;
    seed      = 1;
    rate_test = 0;
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("rx=%d", range_x));
    void'($value$plusargs("ry=%d", range_y));
    void'($value$plusargs("limit=%d", rd_limit));
    void'($value$plusargs("two_ref=%d", two_ref));
    void'($value$plusargs("ten_bit=%d", ten_bit));
    void'($value$plusargs("coloc=%d", coloc));
    void'($value$plusargs("field_wr=%d", field_wr));
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("stop_at=%d", stop_at));
    void'($value$plusargs("err_read=%d", err_read));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("tb_seed=%d", seed));
    rate_test = $test$plusargs("rate");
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
    if ($value$plusargs("aw_ready=%d", v)) u_mem.aw_ready_pct = v;
    if ($value$plusargs("w_ready=%d", v)) u_mem.w_ready_pct = v;
    if ($value$plusargs("fw_gap=%d", v)) u_fw.gap_max = v;
    if ($value$plusargs("err_pic=%d", v)) u_mem.err_pic = v;
    err_src_expected = (u_mem.err_pic == PIC_CUR) ? `KME_SRC_CUR :
                       (u_mem.err_pic == PIC_REF1) ? `KME_SRC_REF1 :
                       (u_mem.err_pic == FIELD_RD) ? `KME_SRC_FIELD_RD :
                       (u_mem.err_pic == FIELD_WR) ? `KME_SRC_FIELD_WR : `KME_SRC_REF0;
    rng_state = 32'h9E37_79B9 ^ unsigned'(seed);
    if (FIELD == 0 && (coloc != 0 || field_wr != 0 || u_mem.err_pic >= FIELD_RD)) begin
      fail("co-located reads or field writes asked of a fetch without the field path");
    end

    // Pitch and bases are multiples of 128, ref 1 sits above 2^39. Field
    // pitches are multiples of 32 with a spare beat on odd seeds.
    pitch = ((width * (ten_bit ? 2 : 1) + 127) / 128) * 128 + 128 * (seed % 2);
    field_pitch = 8 * ((width + 63) / 64) * 4 + 32 * (seed % 2);
    field_base[0] = 40'h03_0000_0020;
    field_base[1] = 40'h04_0000_0fe0;
    base[0] = 40'h01_0000_0000 + 128 * 3;
    base[1] = 40'h02_0000_1080;
    base[2] = 40'h80_0000_0f00;
    setup_geometry();
    make_pictures();

    prm_cur_base    = 40'(base[0]);
    prm_ref0_base   = 40'(base[1]);
    prm_ref1_base   = 40'(base[2]);
    prm_pitch       = 16'(pitch);
    prm_width       = 13'(width);
    prm_height      = 12'(height);
    prm_range_x     = 7'(range_x);
    prm_range_y     = 6'(range_y);
    prm_two_ref     = two_ref != 0;
    prm_rd_limit    = 6'(rd_limit);
    prm_ten_bit     = ten_bit != 0;
    prm_frd_base    = 40'(field_base[0]);
    prm_fwr_base    = 40'(field_base[1]);
    prm_field_pitch = 16'(field_pitch);
    prm_coloc       = coloc != 0;
    prm_field_wr    = field_wr != 0;

    $display(
        "fetch test: %0dx%0d %0d-bit pitch %0d RX %0d RY %0d limit %0d refs %0d latency %0d..%0d coloc %0d field_wr %0d",
        width, height, ten_bit ? 10 : 8, pitch, range_x, range_y, rd_limit, 1 + two_ref,
        u_mem.lat_min, u_mem.lat_max, coloc, field_wr);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int job = 0; job < jobs && errors == 0; job++) begin
      run_job(job, job == 0);
    end

    if (rate_test) begin
      $display("stripe bytes per cycle at latency %0d..%0d with %0d reads in flight: %0.2f",
               u_mem.lat_min, u_mem.lat_max, rd_limit, stripe_rate);
      $display(
          "all read bytes per cycle %0.2f, bound by reads in flight %0.2f", all_rate,
          real'(rd_limit) * (ten_bit ? 128.0 : 64.0) / real'((u_mem.lat_min + u_mem.lat_max) / 2 + 2));
      $display("mean reads in flight %0.1f of %0d, %0.0f cycles per CTU", mean_inflight, rd_limit,
               cycles_per_ctu);
      if ($value$plusargs("rate_min=%d", v) && all_rate * 100.0 < real'(v)) begin
        fail($sformatf("read rate %0.2f below %0.2f bytes per cycle", all_rate, real'(v) / 100.0));
      end
    end

    if (errors != 0) begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $error("fetch test failed");
      $finish;
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
