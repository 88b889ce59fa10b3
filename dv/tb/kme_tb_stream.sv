// =============================================================================
// kme_tb_stream.sv : result stream sink with random backpressure
// =============================================================================
`include "kme_defs.vh"

interface kme_tb_stream (
    input logic clk,
    input logic rst_n
);
  import kme_tb_pkg::*;

  logic                        tvalid;
  logic                        tready;
  logic [`KME_AXIS_DATA_W-1:0] tdata;
  logic                        tlast;

  kme_tb_scoreboard sb;
  int               ready_pct = 75;
  bit               pause     = 0;
  longint           cycle     = 0;
  longint           accepted  = 0;
  bit               stalled   = 0;
  bit [128:0]       held      = 0;

  initial begin
    void'($value$plusargs("ready_pct=%d", ready_pct));
    tready = 0;
  end

  function automatic void attach(kme_tb_scoreboard scoreboard);
    sb = scoreboard;
  endfunction

  // Ready is high in the first cycle after reset, and random from then on
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      stalled = 0;
      tready <= !pause;
    end else begin
      if ($isunknown(tvalid))
        fail("stream tvalid unknown");
      if (stalled && (!tvalid || {tlast, tdata} !== held))
        fail($sformatf("stream beat changed while stalled: held %h, now valid %b %h",
                       held, tvalid, {tlast, tdata}));
      if (tvalid && tready) begin
        if ($isunknown({tlast, tdata}))
          fail($sformatf("stream beat with unknown bits: %h", {tlast, tdata}));
        accepted++;
        void'(sb.on_beat(tdata, tlast, cycle));
      end
      stalled = tvalid && !tready;
      held    = {tlast, tdata};
      tready <= !pause && $urandom_range(99) < ready_pct;
    end
  end

endinterface
