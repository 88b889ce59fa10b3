// =============================================================================
// kme_frac_tb_sink.sv : refined record sink with random backpressure
// =============================================================================
`include "kme_frac_defs.vh"

interface kme_frac_tb_sink (
    input logic clk,
    input logic rst_n
);
  import kme_tb_pkg::*;
  import kme_frac_tb_pkg::*;

  logic                        tvalid;
  logic                        tready;
  logic [`KME_AXIS_DATA_W-1:0] tdata;
  logic                        tlast;

  kme_frac_scoreboard sb;
  int                 ready_pct = 75;
  bit                 pause     = 0;
  longint             cycle     = 0;
  longint             accepted  = 0;
  bit                 stalled   = 0;
  bit [128:0]         held      = 0;
  longint             hold_cycles = 0;
  longint             released  = 0;

  initial begin
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("ready_hold=%d", hold_cycles));
    tready = 0;
  end

  function automatic void attach(kme_frac_scoreboard scoreboard);
    sb = scoreboard;
  endfunction

  // Reset with the engine: ready in the first cycle after reset. With
  // +ready_hold=N, ready stays low for the first N cycles after the first
  // reset instead.
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      stalled = 0;
      tready <= !pause && released >= hold_cycles;
    end else begin
      released++;
      if ($isunknown(tvalid))
        fail("output tvalid unknown");
      if (stalled && (!tvalid || {tlast, tdata} !== held))
        fail($sformatf("output beat changed while stalled: held %h, now valid %b %h", held,
                       tvalid, {tlast, tdata}));
      if (tvalid && tready) begin
        if ($isunknown({tlast, tdata}))
          fail($sformatf("output beat with unknown bits: %h", {tlast, tdata}));
        accepted++;
        sb.on_output(tdata, tlast, cycle);
      end
      stalled = tvalid && !tready;
      held    = {tlast, tdata};
      tready <= !pause && released >= hold_cycles && $urandom_range(99) < ready_pct;
    end
  end

endinterface
