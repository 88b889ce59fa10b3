// =============================================================================
// kme_sys_link.sv : monitor of the record stream between the engines
// =============================================================================
`include "kme_defs.vh"

interface kme_sys_link (
    input logic clk,
    input logic int_rst_n,
    input logic frac_rst_n
);
  import kme_tb_pkg::*;
  import kme_sys_pkg::*;

  logic                        tvalid;
  logic                        tready;
  logic [`KME_AXIS_DATA_W-1:0] tdata;
  logic                        tlast;

  kme_tb_scoreboard  int_sb;
  kme_sys_frac_board frac_sb;
  longint            cycle     = 0;
  longint            taken     = 0;
  longint            withdrawn = 0;
  longint            last_take = -1;
  bit                stalled   = 0;
  bit [128:0]        held      = 0;

  function automatic void attach(kme_tb_scoreboard int_board, kme_sys_frac_board frac_board);
    int_sb  = int_board;
    frac_sb = frac_board;
  endfunction

  // One handshake is a beat sent by the integer engine and taken by the
  // refinement engine, so it goes to both scoreboards. It counts in the edge
  // where either engine samples its reset low too, because the other engine
  // still sees it. A beat on offer may be withdrawn only by a reset of the
  // integer engine.
  always @(posedge clk) begin
    cycle++;
    if (int_rst_n && $isunknown(tvalid))
      fail("record stream tvalid unknown");
    if (frac_rst_n && $isunknown(tready))
      fail("record stream tready unknown");

    if (tvalid === 1 && tready === 1) begin
      if ($isunknown({tlast, tdata}))
        fail($sformatf("record stream beat with unknown bits: %h", {tlast, tdata}));
      taken++;
      last_take = cycle;
      void'(int_sb.on_beat(tdata, tlast, cycle));
      frac_sb.on_input(tdata, tlast);
    end

    if (!int_rst_n) begin
      if (stalled) withdrawn++;
      stalled = 0;
    end else begin
      if (stalled && (tvalid !== 1 || {tlast, tdata} !== held))
        fail($sformatf("integer engine changed a beat on offer: held %h, now valid %b %h",
                       held, tvalid, {tlast, tdata}));
      stalled = tvalid === 1 && tready !== 1;
      held    = {tlast, tdata};
    end
  end

endinterface
