// =============================================================================
// kme_sys_sink.sv : refined record sink with random backpressure
// =============================================================================
`include "kme_defs.vh"

interface kme_sys_sink (
    input logic clk,
    input logic rst_n
);
  import kme_tb_pkg::*;
  import kme_sys_pkg::*;

  logic                        tvalid;
  logic                        tready;
  logic [`KME_AXIS_DATA_W-1:0] tdata;
  logic                        tlast;

  kme_sys_frac_board sb;
  int                ready_pct = 75;
  longint            cycle     = 0;
  longint            accepted  = 0;
  bit                stalled   = 0;
  bit [128:0]        held      = 0;

  initial begin
    void'($value$plusargs("ready_pct=%d", ready_pct));
    tready = 0;
  end

  function automatic void attach(kme_sys_frac_board board);
    sb = board;
  endfunction

  // Reset with the refinement engine, and ready in the first cycle after
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      stalled = 0;
      tready <= 1;
    end else begin
      if ($isunknown(tvalid))
        fail("refined stream tvalid unknown");
      if (stalled && (!tvalid || {tlast, tdata} !== held))
        fail($sformatf("refined beat changed while stalled: held %h, now valid %b %h", held,
                       tvalid, {tlast, tdata}));
      if (tvalid && tready) begin
        if ($isunknown({tlast, tdata}))
          fail($sformatf("refined beat with unknown bits: %h", {tlast, tdata}));
        accepted++;
        sb.on_output(tdata, tlast, cycle);
      end
      stalled = tvalid && !tready;
      held    = {tlast, tdata};
      tready <= $urandom_range(99) < ready_pct;
    end
  end

endinterface
