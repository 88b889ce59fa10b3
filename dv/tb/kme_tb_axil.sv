// =============================================================================
// kme_tb_axil.sv : AXI4-Lite register port signals and checks
// =============================================================================
`include "kme_defs.vh"

interface kme_tb_axil (
    input logic clk,
    input logic rst_n
);
  import kme_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  logic                          awvalid;
  logic                          awready;
  logic   [`KME_AXIL_ADDR_W-1:0] awaddr;
  logic   [                 2:0] awprot;
  logic                          wvalid;
  logic                          wready;
  logic   [`KME_AXIL_DATA_W-1:0] wdata;
  logic   [                 3:0] wstrb;
  logic                          bvalid;
  logic                          bready;
  logic   [                 1:0] bresp;
  logic                          arvalid;
  logic                          arready;
  logic   [`KME_AXIL_ADDR_W-1:0] araddr;
  logic   [                 2:0] arprot;
  logic                          rvalid;
  logic                          rready;
  logic   [`KME_AXIL_DATA_W-1:0] rdata;
  logic   [                 1:0] rresp;

  // ---------------------------------------------------------------------------
  // Driver handshake state
  // ---------------------------------------------------------------------------
  bit                            wait_b = 0;
  bit                            wait_r = 0;
  longint                        cycle = 0;
  bit                            b_stalled = 0;
  bit                            r_stalled = 0;
  bit     [                33:0] r_held = 0;
  longint                        aw_taken = -1;
  longint                        w_taken = -1;

  initial begin
    awvalid = 0;
    awaddr  = 0;
    awprot  = 0;
    wvalid  = 0;
    wdata   = 0;
    wstrb   = 0;
    bready  = 0;
    arvalid = 0;
    araddr  = 0;
    arprot  = 0;
    rready  = 0;
  end

  // ---------------------------------------------------------------------------
  // Response checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      b_stalled = 0;
      r_stalled = 0;
    end else begin
      if ($isunknown({awready, wready, bvalid, arready, rvalid}))
        fail("AXI4-Lite ready or valid unknown");
      if (bvalid && !wait_b) fail("AXI4-Lite bvalid with no write waiting");
      if (rvalid && !wait_r) fail("AXI4-Lite rvalid with no read waiting");
      if (b_stalled && !bvalid) fail("AXI4-Lite bvalid dropped before bready");
      if (r_stalled && (!rvalid || {rresp, rdata} !== r_held))
        fail("AXI4-Lite read response changed before rready");
      if (awvalid && awready) aw_taken = cycle;
      if (wvalid && wready) w_taken = cycle;
      b_stalled = bvalid && !bready;
      r_stalled = rvalid && !rready;
      r_held    = {rresp, rdata};
    end
  end

endinterface
