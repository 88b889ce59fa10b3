// =============================================================================
// tb_la_top.sv : top-level testbench of the lookahead engine
// =============================================================================
`include "kme_la_defs.vh"

module tb_la_top;
  import kme_tb_pkg::*;
  import kme_la_tb_pkg::*;
  import kme_la_tb_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and agents
  // ---------------------------------------------------------------------------
  logic clk = 0;
  logic rst_n;
  logic irq;

  always #1.5 clk = ~clk;

  kme_tb_ctl    ctl  (.clk(clk));
  kme_tb_axil   axil (.clk(clk), .rst_n(rst_n));
  kme_la_tb_mem mem  (.clk(clk), .rst_n(rst_n));

  assign rst_n   = ctl.rst_n;
  assign ctl.irq = irq;

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  kme_la_tb_tests tests;
  longint         max_cycles   = 40_000_000;
  longint         stall_cycles = 200_000;
  longint         progress     = 0;
  longint         activity     = 0;
  bit             rst_q        = 0;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    tests = new(ctl, axil, mem);
    mem.attach(tests.memory, tests.sb);
    tests.run();
    $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdogs and outputs in reset
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    longint now;
    kme_la_job job;

    job = tests.sb.head();
    now = tests.memory.read_bursts + tests.memory.write_beats;
    if (now != activity || job == null) progress = ctl.cycle;
    activity = now;
    if (ctl.cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", max_cycles));
    if (ctl.cycle - progress > stall_cycles)
      fail($sformatf("watchdog: %s moved no memory in %0d cycles (%0d reads in flight, %0d writes open)",
                     job.name, stall_cycles, tests.memory.in_flight, tests.memory.writes_open));

    // Every valid and ready output is low in a cycle where rst_n is low and
    // was already sampled low at the edge before
    if (!rst_n && !rst_q && ctl.cycle > 1 &&
        (axil.awready !== 0 || axil.wready !== 0 || axil.bvalid !== 0 || axil.arready !== 0 ||
         axil.rvalid !== 0 || mem.arvalid !== 0 || mem.rready !== 0 || mem.awvalid !== 0 ||
         mem.wvalid !== 0 || mem.bready !== 0 || irq !== 0))
      fail($sformatf({"outputs in reset: awready %b wready %b bvalid %b arready %b rvalid %b ",
                      "arvalid %b rready %b awvalid %b wvalid %b bready %b irq %b"},
                     axil.awready, axil.wready, axil.bvalid, axil.arready, axil.rvalid,
                     mem.arvalid, mem.rready, mem.awvalid, mem.wvalid, mem.bready, irq));
    if (rst_q && $isunknown(irq)) fail("irq unknown");
    rst_q = rst_n;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  kme_la_top dut (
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
      .m_axi_awid    (mem.awid),
      .m_axi_awaddr  (mem.awaddr),
      .m_axi_awlen   (mem.awlen),
      .m_axi_awsize  (mem.awsize),
      .m_axi_awburst (mem.awburst),
      .m_axi_awlock  (mem.awlock),
      .m_axi_awcache (mem.awcache),
      .m_axi_awprot  (mem.awprot),
      .m_axi_awqos   (mem.awqos),
      .m_axi_awvalid (mem.awvalid),
      .m_axi_awready (mem.awready),
      .m_axi_wdata   (mem.wdata),
      .m_axi_wstrb   (mem.wstrb),
      .m_axi_wlast   (mem.wlast),
      .m_axi_wvalid  (mem.wvalid),
      .m_axi_wready  (mem.wready),
      .m_axi_bid     (mem.bid),
      .m_axi_bresp   (mem.bresp),
      .m_axi_bvalid  (mem.bvalid),
      .m_axi_bready  (mem.bready),
      .irq           (irq)
  );

endmodule
