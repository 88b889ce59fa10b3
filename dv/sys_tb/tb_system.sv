// =============================================================================
// tb_system.sv : both engines in series on one memory
// =============================================================================
`include "kme_frac_defs.vh"

module tb_system;
  import kme_tb_pkg::*;
  import kme_sys_pkg::*;
  import kme_sys_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, resets and agents
  // ---------------------------------------------------------------------------
  logic clk = 0;
  logic int_rst_n;
  logic frac_rst_n;
  logic int_irq;
  logic frac_irq;

  always #1.5 clk = ~clk;

  kme_tb_ctl     int_ctl   (.clk(clk));
  kme_tb_ctl     frac_ctl  (.clk(clk));
  kme_tb_axil    int_axil  (.clk(clk), .rst_n(int_rst_n));
  kme_tb_axil    frac_axil (.clk(clk), .rst_n(frac_rst_n));
  kme_tb_axi_mem int_mem   (.clk(clk), .rst_n(int_rst_n));
  kme_tb_axi_mem frac_mem  (.clk(clk), .rst_n(frac_rst_n));
  kme_sys_link   link      (.clk(clk), .int_rst_n(int_rst_n), .frac_rst_n(frac_rst_n));
  kme_sys_sink   sink      (.clk(clk), .rst_n(frac_rst_n));

  assign int_rst_n    = int_ctl.rst_n;
  assign frac_rst_n   = frac_ctl.rst_n;
  assign int_ctl.irq  = int_irq;
  assign frac_ctl.irq = frac_irq;

  // The refinement engine has no write channels
  assign frac_mem.awid    = '0;
  assign frac_mem.awaddr  = '0;
  assign frac_mem.awlen   = '0;
  assign frac_mem.awsize  = '0;
  assign frac_mem.awburst = '0;
  assign frac_mem.awlock  = '0;
  assign frac_mem.awcache = '0;
  assign frac_mem.awprot  = '0;
  assign frac_mem.awqos   = '0;
  assign frac_mem.awvalid = 1'b0;
  assign frac_mem.wdata   = '0;
  assign frac_mem.wstrb   = '0;
  assign frac_mem.wlast   = 1'b0;
  assign frac_mem.wvalid  = 1'b0;
  assign frac_mem.bready  = 1'b1;

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  kme_sys_tests tests;
  longint       max_cycles   = 30_000_000;
  longint       stall_cycles = 400_000;
  longint       progress     = 0;
  longint       activity     = 0;
  bit           int_rst_q    = 0;
  bit           frac_rst_q   = 0;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    tests = new(int_ctl, frac_ctl, int_axil, frac_axil, link, sink);
    int_mem.attach(tests.int_memory);
    frac_mem.attach(tests.frac_memory);
    link.attach(tests.int_sb, tests.frac_sb);
    sink.attach(tests.frac_sb);
    tests.run();
    check_input_wait();
    $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdogs and outputs in reset
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    longint now;

    now = link.taken + sink.accepted + tests.int_memory.bursts + tests.int_memory.writes +
          tests.frac_memory.bursts;
    if (now != activity || (tests.int_sb.idle() && tests.frac_sb.idle())) progress = int_ctl.cycle;
    activity = now;
    if (int_ctl.cycle > max_cycles)
      fail($sformatf("watchdog: %0d cycles", max_cycles));
    if (int_ctl.cycle - progress > stall_cycles)
      fail($sformatf("watchdog: no progress in %0d cycles, %0d integer and %0d refinement jobs pending",
                     stall_cycles, tests.int_sb.pending.size(), tests.frac_sb.pending.size()));

    // Every valid and ready output is low in a cycle where rst_n is low and
    // was already sampled low at the edge before
    if (!int_rst_n && !int_rst_q && int_ctl.cycle > 1 &&
        (int_axil.awready !== 0 || int_axil.wready !== 0 || int_axil.bvalid !== 0 ||
         int_axil.arready !== 0 || int_axil.rvalid !== 0 || int_mem.arvalid !== 0 ||
         int_mem.rready !== 0 || int_mem.awvalid !== 0 || int_mem.wvalid !== 0 ||
         int_mem.bready !== 0 || link.tvalid !== 0 || int_irq !== 0))
      fail("integer engine outputs not low in reset");
    if (!frac_rst_n && !frac_rst_q && int_ctl.cycle > 1 &&
        (frac_axil.awready !== 0 || frac_axil.wready !== 0 || frac_axil.bvalid !== 0 ||
         frac_axil.arready !== 0 || frac_axil.rvalid !== 0 || frac_mem.arvalid !== 0 ||
         frac_mem.rready !== 0 || link.tready !== 0 || sink.tvalid !== 0 || frac_irq !== 0))
      fail("refinement engine outputs not low in reset");
    // Read beats of each port
    if (int_mem.rvalid === 1 && int_mem.rready === 1) tests.int_read_beats++;
    if (frac_mem.rvalid === 1 && frac_mem.rready === 1) tests.frac_read_beats++;
    if (int_rst_q && $isunknown(int_irq)) fail("integer irq unknown");
    if (frac_rst_q && $isunknown(frac_irq)) fail("refinement irq unknown");
    int_rst_q  = int_rst_n;
    frac_rst_q = frac_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Designs
  // ---------------------------------------------------------------------------
  kme_top dut_int (
      .clk           (clk),
      .rst_n         (int_rst_n),
      .s_axil_awvalid(int_axil.awvalid),
      .s_axil_awready(int_axil.awready),
      .s_axil_awaddr (int_axil.awaddr),
      .s_axil_awprot (int_axil.awprot),
      .s_axil_wvalid (int_axil.wvalid),
      .s_axil_wready (int_axil.wready),
      .s_axil_wdata  (int_axil.wdata),
      .s_axil_wstrb  (int_axil.wstrb),
      .s_axil_bvalid (int_axil.bvalid),
      .s_axil_bready (int_axil.bready),
      .s_axil_bresp  (int_axil.bresp),
      .s_axil_arvalid(int_axil.arvalid),
      .s_axil_arready(int_axil.arready),
      .s_axil_araddr (int_axil.araddr),
      .s_axil_arprot (int_axil.arprot),
      .s_axil_rvalid (int_axil.rvalid),
      .s_axil_rready (int_axil.rready),
      .s_axil_rdata  (int_axil.rdata),
      .s_axil_rresp  (int_axil.rresp),
      .m_axi_arid    (int_mem.arid),
      .m_axi_araddr  (int_mem.araddr),
      .m_axi_arlen   (int_mem.arlen),
      .m_axi_arsize  (int_mem.arsize),
      .m_axi_arburst (int_mem.arburst),
      .m_axi_arlock  (int_mem.arlock),
      .m_axi_arcache (int_mem.arcache),
      .m_axi_arprot  (int_mem.arprot),
      .m_axi_arqos   (int_mem.arqos),
      .m_axi_arvalid (int_mem.arvalid),
      .m_axi_arready (int_mem.arready),
      .m_axi_rid     (int_mem.rid),
      .m_axi_rdata   (int_mem.rdata),
      .m_axi_rresp   (int_mem.rresp),
      .m_axi_rlast   (int_mem.rlast),
      .m_axi_rvalid  (int_mem.rvalid),
      .m_axi_rready  (int_mem.rready),
      .m_axi_awid    (int_mem.awid),
      .m_axi_awaddr  (int_mem.awaddr),
      .m_axi_awlen   (int_mem.awlen),
      .m_axi_awsize  (int_mem.awsize),
      .m_axi_awburst (int_mem.awburst),
      .m_axi_awlock  (int_mem.awlock),
      .m_axi_awcache (int_mem.awcache),
      .m_axi_awprot  (int_mem.awprot),
      .m_axi_awqos   (int_mem.awqos),
      .m_axi_awvalid (int_mem.awvalid),
      .m_axi_awready (int_mem.awready),
      .m_axi_wdata   (int_mem.wdata),
      .m_axi_wstrb   (int_mem.wstrb),
      .m_axi_wlast   (int_mem.wlast),
      .m_axi_wvalid  (int_mem.wvalid),
      .m_axi_wready  (int_mem.wready),
      .m_axi_bid     (int_mem.bid),
      .m_axi_bresp   (int_mem.bresp),
      .m_axi_bvalid  (int_mem.bvalid),
      .m_axi_bready  (int_mem.bready),
      .m_axis_tvalid (link.tvalid),
      .m_axis_tready (link.tready),
      .m_axis_tdata  (link.tdata),
      .m_axis_tlast  (link.tlast),
      .irq           (int_irq)
  );

  // ---------------------------------------------------------------------------
  // Input wait of the refinement engine
  // ---------------------------------------------------------------------------
  // The sequencer waits on the input while it would take a block, none is
  // offered and records lie in the FIFO memory. The count reads the design's
  // own state, so it is a figure and not an expected value.
  longint input_wait     = 0;
  longint input_wait_max = -1;

  always @(posedge clk) begin
    if (frac_rst_n && dut_frac.u_seq.blk_ready && !dut_frac.u_input.blk_valid &&
        dut_frac.u_input.ram_count_reg != 0)
      input_wait++;
  end

  // Beats on offer at the refinement input in a job_clear cycle and in the
  // first cycle after its reset, and any of them taken in that cycle
  longint offered_at_clear = 0;
  longint offered_at_reset = 0;
  longint taken_at_edge    = 0;
  bit     frac_rst_seen    = 0;

  always @(posedge clk) begin
    bit edge_cycle;
    edge_cycle = frac_rst_n && (dut_frac.job_clear || !frac_rst_seen);
    if (frac_rst_n && dut_frac.job_clear && link.tvalid === 1) offered_at_clear++;
    if (frac_rst_n && !frac_rst_seen && link.tvalid === 1) offered_at_reset++;
    if (edge_cycle && link.tvalid === 1 && link.tready === 1) taken_at_edge++;
    frac_rst_seen = frac_rst_n;
  end

  task automatic check_input_wait();
    void'($value$plusargs("input_wait_max=%d", input_wait_max));
    $display("FIGURE input_wait %0d cycles", input_wait);
    $display("NOTE beats offered at the refinement input: %0d in job_clear cycles, %0d in the first cycle after reset, %0d taken there",
             offered_at_clear, offered_at_reset, taken_at_edge);
    if (taken_at_edge != 0)
      fail($sformatf("%0d beats taken in a job_clear cycle or the first cycle after reset",
                     taken_at_edge));
    if (input_wait_max >= 0 && input_wait > input_wait_max)
      fail($sformatf("the sequencer waited on the input for %0d cycles, the limit is %0d",
                     input_wait, input_wait_max));
  endtask

  kme_frac_top dut_frac (
      .clk           (clk),
      .rst_n         (frac_rst_n),
      .s_axil_awvalid(frac_axil.awvalid),
      .s_axil_awready(frac_axil.awready),
      .s_axil_awaddr (frac_axil.awaddr),
      .s_axil_awprot (frac_axil.awprot),
      .s_axil_wvalid (frac_axil.wvalid),
      .s_axil_wready (frac_axil.wready),
      .s_axil_wdata  (frac_axil.wdata),
      .s_axil_wstrb  (frac_axil.wstrb),
      .s_axil_bvalid (frac_axil.bvalid),
      .s_axil_bready (frac_axil.bready),
      .s_axil_bresp  (frac_axil.bresp),
      .s_axil_arvalid(frac_axil.arvalid),
      .s_axil_arready(frac_axil.arready),
      .s_axil_araddr (frac_axil.araddr),
      .s_axil_arprot (frac_axil.arprot),
      .s_axil_rvalid (frac_axil.rvalid),
      .s_axil_rready (frac_axil.rready),
      .s_axil_rdata  (frac_axil.rdata),
      .s_axil_rresp  (frac_axil.rresp),
      .m_axi_arid    (frac_mem.arid),
      .m_axi_araddr  (frac_mem.araddr),
      .m_axi_arlen   (frac_mem.arlen),
      .m_axi_arsize  (frac_mem.arsize),
      .m_axi_arburst (frac_mem.arburst),
      .m_axi_arlock  (frac_mem.arlock),
      .m_axi_arcache (frac_mem.arcache),
      .m_axi_arprot  (frac_mem.arprot),
      .m_axi_arqos   (frac_mem.arqos),
      .m_axi_arvalid (frac_mem.arvalid),
      .m_axi_arready (frac_mem.arready),
      .m_axi_rid     (frac_mem.rid),
      .m_axi_rdata   (frac_mem.rdata),
      .m_axi_rresp   (frac_mem.rresp),
      .m_axi_rlast   (frac_mem.rlast),
      .m_axi_rvalid  (frac_mem.rvalid),
      .m_axi_rready  (frac_mem.rready),
      .s_axis_tvalid (link.tvalid),
      .s_axis_tready (link.tready),
      .s_axis_tdata  (link.tdata),
      .s_axis_tlast  (link.tlast),
      .m_axis_tvalid (sink.tvalid),
      .m_axis_tready (sink.tready),
      .m_axis_tdata  (sink.tdata),
      .m_axis_tlast  (sink.tlast),
      .irq           (frac_irq)
  );

endmodule
