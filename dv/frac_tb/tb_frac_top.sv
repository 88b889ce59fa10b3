// =============================================================================
// tb_frac_top.sv : top-level testbench of the refinement engine
// =============================================================================
`include "kme_frac_defs.vh"

module tb_frac_top;
  import kme_tb_pkg::*;
  import kme_frac_tb_pkg::*;
  import kme_frac_tb_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and agents
  // ---------------------------------------------------------------------------
  logic clk = 0;
  logic rst_n;
  logic irq;

  always #1.5 clk = ~clk;

  kme_tb_ctl         ctl  (.clk(clk));
  kme_tb_axil        axil (.clk(clk), .rst_n(rst_n));
  kme_tb_axi_mem     mem  (.clk(clk), .rst_n(rst_n));
  kme_frac_tb_source src  (.clk(clk));
  kme_frac_tb_sink   sink (.clk(clk), .rst_n(rst_n));

  // A gate-level netlist has none of the probed ports, so its runs carry no
  // cover points
`ifndef KME_TB_NETLIST
  kme_frac_tb_cover cover_points (
      .clk         (clk),
      .rst_n       (rst_n),
      .src         (src),
      .sink        (sink),
      .job_clear   (dut.u_seq.job_clear),
      .job_stop    (dut.u_seq.job_stop),
      .in_tag      (dut.u_input.prm_in_tag),
      .two_ref     (dut.u_seq.prm_two_ref),
      .blk_valid   (dut.u_seq.blk_valid),
      .blk_ready   (dut.u_seq.blk_ready),
      .in_err_valid(dut.u_input.in_err_valid),
      .in_err_code (dut.u_input.in_err_code),
      .ln_slot     (dut.u_seq.ln_slot),
      .ln_round_end(dut.u_seq.ln_round_end),
      .ln_cand     (dut.u_seq.ln_cand),
      .dec_valid   (dut.u_seq.dec_valid),
      .rec_valid   (dut.u_seq.rec_valid)
  );
`endif

  assign rst_n   = ctl.rst_n;
  assign ctl.irq = irq;

  // The engine has no write channels
  assign mem.awid    = '0;
  assign mem.awaddr  = '0;
  assign mem.awlen   = '0;
  assign mem.awsize  = '0;
  assign mem.awburst = '0;
  assign mem.awlock  = '0;
  assign mem.awcache = '0;
  assign mem.awprot  = '0;
  assign mem.awqos   = '0;
  assign mem.awvalid = 1'b0;
  assign mem.wdata   = '0;
  assign mem.wstrb   = '0;
  assign mem.wlast   = 1'b0;
  assign mem.wvalid  = 1'b0;
  assign mem.bready  = 1'b1;

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  kme_frac_tb_tests tests;
  longint           max_cycles   = 30_000_000;
  longint           stall_cycles = 400_000;
  longint           progress     = 0;
  longint           activity     = 0;
  bit               rst_q        = 0;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    tests = new(ctl, axil, src, sink);
    mem.attach(tests.memory);
    sink.attach(tests.sb);
    src.attach(tests.sb);
`ifndef KME_TB_NETLIST
    cover_points.attach(tests);
`endif
    tests.run();
    check_input_wait();
    $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Input wait
  // ---------------------------------------------------------------------------
  // The sequencer waits on the input while it would take a block, none is
  // offered and records lie in the FIFO memory. The count reads the design's
  // own state, so it is a figure and not an expected value.
  longint input_wait     = 0;
  longint input_wait_max = -1;

  // A gate-level netlist has none of these nets, so a row that asks for the
  // figure fails there.
`ifndef KME_TB_NETLIST
  always @(posedge clk) begin
    if (rst_n && dut.u_seq.blk_ready && !dut.u_input.blk_valid &&
        dut.u_input.ram_count_reg != 0)
      input_wait++;
  end
`endif

  task automatic check_input_wait();
    void'($value$plusargs("input_wait_max=%d", input_wait_max));
`ifdef KME_TB_NETLIST
    if (input_wait_max >= 0) fail("the input wait cannot be counted on a netlist");
    return;
`endif
    $display("FIGURE input_wait %0d cycles", input_wait);
    if (input_wait_max >= 0 && input_wait > input_wait_max)
      fail($sformatf("the sequencer waited on the input for %0d cycles, the limit is %0d",
                     input_wait, input_wait_max));
  endtask

  // ---------------------------------------------------------------------------
  // Handshakes of the error and control tests
  // ---------------------------------------------------------------------------
  // Each edge is counted as the interfaces count it, so the tests can compare
  // these with the cycles they planned. After a read error is accepted the
  // input may take a beat in the next cycle at most, and s_axis_tready stays
  // low from then until the stream takes the running job's trailer.
  longint edge_count = 0;
  longint ready_low_from = -1;

  always @(posedge clk) begin
    edge_count++;
    if (!rst_n) begin
      ready_low_from = -1;
    end else begin
      if (ready_low_from >= 0 && edge_count >= ready_low_from && src.tready === 1)
        fail($sformatf(
             "s_axis_tready high %0d cycles after a read error was accepted",
             edge_count - ready_low_from + 2
             ));
      if (mem.rvalid === 1 && mem.rready === 1 && mem.rresp !== `KME_RESP_OKAY) begin
        tests.error_edge = edge_count;
        if (ready_low_from < 0) ready_low_from = edge_count + 2;
      end
      if (sink.tvalid === 1 && sink.tready === 1 && sink.tlast === 1) ready_low_from = -1;
      if (axil.awvalid === 1 && axil.awready === 1 && axil.awaddr[11:2] == `KME_REG_CTRL >> 2)
        tests.ctrl_aw_edge = edge_count;
      if (axil.wvalid === 1 && axil.wready === 1) tests.w_edge = edge_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdogs and outputs in reset
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    longint now;
    kme_frac_job job;

    job = tests.sb.running();
    now = sink.accepted + src.taken + tests.memory.bursts;
    if (now != activity || job == null) progress = ctl.cycle;
    activity = now;
    if (ctl.cycle > max_cycles)
      fail($sformatf("watchdog: %0d cycles", max_cycles));
    if (ctl.cycle - progress > stall_cycles)
      fail($sformatf("watchdog: %s made no progress in %0d cycles (%0d records sent, %0d input records taken)",
                     job.name, stall_cycles, job.records.size(), job.taken.size()));

    // Every valid and ready output is low in a cycle where rst_n is low and
    // was already sampled low at the edge before
    if (!rst_n && !rst_q && ctl.cycle > 1 &&
        (axil.awready !== 0 || axil.wready !== 0 || axil.bvalid !== 0 || axil.arready !== 0 ||
         axil.rvalid !== 0 || mem.arvalid !== 0 || mem.rready !== 0 || src.tready !== 0 ||
         sink.tvalid !== 0 || irq !== 0))
      fail($sformatf({"outputs in reset: awready %b wready %b bvalid %b arready %b rvalid %b ",
                      "arvalid %b rready %b s_tready %b m_tvalid %b irq %b"},
                     axil.awready, axil.wready, axil.bvalid, axil.arready, axil.rvalid,
                     mem.arvalid, mem.rready, src.tready, sink.tvalid, irq));
    if (rst_q && $isunknown({irq, src.tready}))
      fail($sformatf("irq %b or s_axis_tready %b unknown", irq, src.tready));

`ifndef KME_TB_NETLIST
    // Both lanes' decisions are known once reset has been seen, lane 1 in a
    // job with one reference as well
    if (rst_q && rst_n &&
        $isunknown({dut.dec_valid, dut.dec_cand, dut.dec_dx, dut.dec_dy, dut.dec_satd,
                    dut.dec_cost, dut.dec_vcost}))
      fail($sformatf("lane decision unknown: valid %b cand %h dx %h dy %h satd %h cost %h vcost %h",
                     dut.dec_valid, dut.dec_cand, dut.dec_dx, dut.dec_dy, dut.dec_satd,
                     dut.dec_cost, dut.dec_vcost));
`endif
    rst_q = rst_n;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  kme_frac_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .m_axi_arid    (mem.arid),
      .m_axi_araddr  (mem.araddr),
      .m_axi_arlen   (mem.arlen),
      .m_axi_arsize  (mem.arsize),
      .m_axi_arburst (mem.arburst),
      .m_axi_arlock  (mem.arlock),
      .m_axi_arcache (mem.arcache),
      .m_axi_arprot  (mem.arprot),
      .m_axi_arqos   (mem.arqos),
      .m_axi_arvalid (mem.arvalid),
      .m_axi_arready (mem.arready),
      .m_axi_rid     (mem.rid),
      .m_axi_rdata   (mem.rdata),
      .m_axi_rresp   (mem.rresp),
      .m_axi_rlast   (mem.rlast),
      .m_axi_rvalid  (mem.rvalid),
      .m_axi_rready  (mem.rready),
      .s_axis_tvalid (src.tvalid),
      .s_axis_tready (src.tready),
      .s_axis_tdata  (src.tdata),
      .s_axis_tlast  (src.tlast),
      .m_axis_tvalid (sink.tvalid),
      .m_axis_tready (sink.tready),
      .m_axis_tdata  (sink.tdata),
      .m_axis_tlast  (sink.tlast),
      .irq           (irq)
  );

endmodule
