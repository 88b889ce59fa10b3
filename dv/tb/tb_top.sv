// =============================================================================
// tb_top.sv : top-level testbench of the engine
// =============================================================================
`include "kme_defs.vh"

module tb_top;
  import kme_tb_pkg::*;
  import kme_tb_tests_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock, reset and agents
  // ---------------------------------------------------------------------------
  logic clk = 0;
  logic rst_n;
  logic irq;

  always #1.5 clk = ~clk;

  kme_tb_ctl ctl (.clk(clk));
  kme_tb_axil axil (
      .clk  (clk),
      .rst_n(rst_n)
  );
  kme_tb_axi_mem mem (
      .clk  (clk),
      .rst_n(rst_n)
  );
  kme_tb_stream sink (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kme_tb_cover cover_points (
      .clk  (clk),
      .rst_n(rst_n),
      .axil (axil),
      .mem  (mem),
      .sink (sink)
  );

  assign rst_n   = ctl.rst_n;
  assign ctl.irq = irq;

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  kme_tb_tests tests;
  longint      max_cycles = 20_000_000;
  longint      stall_cycles = 400_000;
  longint      progress = 0;
  longint      beats_seen = 0;
  longint      bursts_seen = 0;
  bit          rst_q = 0;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    tests = new(ctl, axil, sink);
    mem.attach(tests.memory);
    sink.attach(tests.sb);
    cover_points.attach(tests);
    tests.run();
    $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Watchdogs and reset outputs
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    kme_tb_job job;

    job = tests.sb.running();
    if (sink.accepted != beats_seen || tests.memory.bursts + tests.memory.writes != bursts_seen ||
        job == null)
      progress = ctl.cycle;
    beats_seen  = sink.accepted;
    bursts_seen = tests.memory.bursts + tests.memory.writes;
    if (ctl.cycle > max_cycles) fail($sformatf("watchdog: %0d cycles", max_cycles));
    if (ctl.cycle - progress > stall_cycles)
      fail($sformatf(
           "watchdog: %s made no progress in %0d cycles (%0d records received)",
           job.name,
           stall_cycles,
           job.received
           ));

    // Every valid and ready output is low in a cycle where rst_n is low and
    // was already sampled low at the edge before
    if (!rst_n && !rst_q && ctl.cycle > 1 &&
        (axil.awready !== 0 || axil.wready !== 0 || axil.bvalid !== 0 || axil.arready !== 0 ||
         axil.rvalid !== 0 || mem.arvalid !== 0 || mem.rready !== 0 || mem.awvalid !== 0 ||
         mem.wvalid !== 0 || mem.bready !== 0 || sink.tvalid !== 0 || irq !== 0))
      fail($sformatf(
           {
             "outputs in reset: awready %b wready %b bvalid %b arready %b rvalid %b ",
             "arvalid %b rready %b awvalid %b wvalid %b bready %b tvalid %b irq %b"
           },
           axil.awready,
           axil.wready,
           axil.bvalid,
           axil.arready,
           axil.rvalid,
           mem.arvalid,
           mem.rready,
           mem.awvalid,
           mem.wvalid,
           mem.bready,
           sink.tvalid,
           irq
           ));
    if (rst_q && $isunknown(irq)) fail("irq unknown");
    rst_q = rst_n;
  end

  // ---------------------------------------------------------------------------
  // No new AR or AW after a stop
  // ---------------------------------------------------------------------------
  // A stop is an abort accepted on CTRL, or an R beat or B response other
  // than OKAY, while a job is pending. From two cycles after it until the
  // next trailer no AR or AW may be raised. One raised earlier may wait for
  // its handshake. The job of a submit in the same CTRL write as the abort
  // is already pending in the scoreboard and is not stopped, so such an
  // abort counts only with another job pending.
  longint        stop_edge = 0;
  longint        stop_cycle = -1;
  bit            aw_lite = 0;
  bit            w_lite = 0;
  logic   [11:0] aw_lite_addr;
  logic   [31:0] w_lite_data;
  logic   [ 3:0] w_lite_strb;
  bit            ar_open = 0;
  bit            aw_open = 0;

  always @(posedge clk) begin
    bit abort_taken;

    abort_taken = 0;
    stop_edge++;
    if (!rst_n) begin
      stop_cycle = -1;
      aw_lite    = 0;
      w_lite     = 0;
      ar_open    = 0;
      aw_open    = 0;
    end else begin
      if (axil.awvalid === 1 && axil.awready === 1) begin
        aw_lite      = 1;
        aw_lite_addr = axil.awaddr;
      end
      if (axil.wvalid === 1 && axil.wready === 1) begin
        w_lite      = 1;
        w_lite_data = axil.wdata;
        w_lite_strb = axil.wstrb;
      end
      if (aw_lite && w_lite) begin
        abort_taken = aw_lite_addr[11:2] == `KME_REG_CTRL >> 2 && w_lite_strb[0] &&
                      w_lite_data[`KME_CTRL_ABORT] &&
                      tests.sb.pending.size() > (w_lite_data[`KME_CTRL_SUBMIT] ? 1 : 0);
        aw_lite = 0;
        w_lite = 0;
      end

      if (stop_cycle < 0 && tests.sb.running() != null &&
          (abort_taken || (mem.rvalid === 1 && mem.rready === 1 && mem.rresp != 2'b00) ||
           (mem.bvalid === 1 && mem.bready === 1 && mem.bresp != 2'b00)))
        stop_cycle = stop_edge;
      if (stop_cycle >= 0 && stop_edge > stop_cycle + 2) begin
        if (mem.arvalid === 1 && !ar_open)
          fail($sformatf(
               "AR at %h raised %0d cycles after the stop at cycle %0d",
               mem.araddr,
               stop_edge - stop_cycle,
               stop_cycle
               ));
        if (mem.awvalid === 1 && !aw_open)
          fail($sformatf(
               "AW at %h raised %0d cycles after the stop at cycle %0d",
               mem.awaddr,
               stop_edge - stop_cycle,
               stop_cycle
               ));
      end
      ar_open = mem.arvalid === 1 && mem.arready !== 1;
      aw_open = mem.awvalid === 1 && mem.awready !== 1;
      if (sink.tvalid === 1 && sink.tready === 1 && sink.tlast === 1) stop_cycle = -1;
    end
  end

  // ---------------------------------------------------------------------------
  // Predictor answers
  // ---------------------------------------------------------------------------
  // The gate-level netlist has no predictor unit to probe
`ifndef KME_TB_NETLIST
  // Probes the predictor unit inside the design. Each query transfer is
  // answered exactly KME_PRED_LAT cycles later, and the scoreboard checks the
  // co-located vector of the answer against the field in memory.
  longint probe_cycle = 0;
  bit     probe_armed = 0;
  longint query_cycle     [$];
  int     query_x         [$];
  int     query_y         [$];
  int     query_ref       [$];

  always @(posedge clk) begin
    probe_cycle++;
    if (!rst_n) begin
      probe_armed = 1;
      query_cycle.delete();
      query_x.delete();
      query_y.delete();
      query_ref.delete();
    end else if (probe_armed) begin
      if (dut.u_pred.a_valid === 1) begin
        if (query_cycle.size() == 0) fail("predictor answer with no query");
        if (probe_cycle - query_cycle[0] != `KME_PRED_LAT)
          fail($sformatf(
               "predictor answer %0d cycles after the query of block (%0d,%0d)",
               probe_cycle - query_cycle[0],
               query_x[0],
               query_y[0]
               ));
        tests.sb.check_coloc(query_x[0], query_y[0], query_ref[0], dut.u_pred.a_avail,
                             dut.u_pred.a_coloc_x, dut.u_pred.a_coloc_y);
        void'(query_cycle.pop_front());
        void'(query_x.pop_front());
        void'(query_y.pop_front());
        void'(query_ref.pop_front());
      end
      if (query_cycle.size() != 0 && probe_cycle - query_cycle[0] > `KME_PRED_LAT)
        fail($sformatf(
             "no predictor answer %0d cycles after the query of block (%0d,%0d)",
             `KME_PRED_LAT,
             query_x[0],
             query_y[0]
             ));
      if (dut.u_pred.q_valid === 1 && dut.u_pred.q_ready === 1) begin
        query_cycle.push_back(probe_cycle);
        query_x.push_back(int'(dut.u_pred.q_block_x));
        query_y.push_back(int'(dut.u_pred.q_block_y));
        query_ref.push_back(int'(dut.u_pred.q_ref));
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  kme_top dut (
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
      .m_axis_tvalid (sink.tvalid),
      .m_axis_tready (sink.tready),
      .m_axis_tdata  (sink.tdata),
      .m_axis_tlast  (sink.tlast),
      .irq           (irq)
  );

endmodule
