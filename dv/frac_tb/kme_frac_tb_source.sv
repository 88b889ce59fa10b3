// =============================================================================
// kme_frac_tb_source.sv : input record stream driver and monitor
// =============================================================================
`include "kme_frac_defs.vh"

interface kme_frac_tb_source (
    input logic clk
);
  import kme_tb_pkg::*;
  import kme_frac_tb_pkg::*;

  logic                        tvalid;
  logic                        tready;
  logic [`KME_AXIS_DATA_W-1:0] tdata;
  logic                        tlast;

  // ---------------------------------------------------------------------------
  // Beats waiting at the source, {tlast, tdata}
  // ---------------------------------------------------------------------------
  kme_frac_scoreboard sb;
  bit [128:0]         queue[$];
  int                 gap_pct   = 20;
  bit                 hold      = 0;
  bit                 poison_on = 0;
  bit [128:0]         poison    = 0;
  longint             cycle     = 0;
  longint             taken     = 0;
  longint             low_run   = 0;
  int                 burst_beats = 0;
  int                 burst_gap   = 0;
  int                 burst_count = 0;
  int                 pause       = 0;
  longint             place_at    = -1;
  bit [128:0]         place_beat  = 0;
  bit                 placing     = 0;
  longint             place_taken = -1;

  initial begin
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("burst_beats=%d", burst_beats));
    void'($value$plusargs("burst_gap=%d", burst_gap));
    tvalid = 0;
    tdata  = 0;
    tlast  = 0;
  end

  function automatic void attach(kme_frac_scoreboard scoreboard);
    sb = scoreboard;
  endfunction

  // A beat on offer stays until it is taken, as an AXI source holds it. A
  // gap is drawn only between beats. Poison replaces the beat on offer while
  // it is set and is then withdrawn without a handshake, as a reset of the
  // integer engine would. With burst_beats set, the source pauses for
  // burst_gap cycles after each run of that many beats. A placed beat is
  // offered from the cycle place_at on, ahead of the queue, and place_taken
  // gives the edge of its handshake.
  always @(posedge clk) begin
    bit offered;

    cycle++;
    if (pause > 0) pause--;
    offered = tvalid === 1;
    if (offered && tready === 1) begin
      if (poison_on)
        fail($sformatf("withdrawn beat %h was taken", poison[127:0]));
      if (placing) place_taken = cycle;
      placing = 0;
      taken++;
      sb.on_input(tdata, tlast);
      void'(queue.pop_front());
      offered = 0;
      if (burst_beats > 0 && ++burst_count == burst_beats) begin
        burst_count = 0;
        pause       = burst_gap;
      end
    end
    low_run = tready === 1 ? 0 : low_run + 1;

    if (poison_on) begin
      tvalid <= 1;
      {tlast, tdata} <= poison;
    end else if (cycle == place_at) begin
      if (offered) fail("a beat was on offer when the placed beat was due");
      queue.push_front(place_beat);
      placing = 1;
      tvalid <= 1;
      {tlast, tdata} <= place_beat;
    end else if (offered && !hold && queue.size() != 0 && {tlast, tdata} === queue[0]) begin
      tvalid <= 1;
    end else if (hold || pause > 0 || queue.size() == 0 || $urandom_range(99) < gap_pct) begin
      tvalid <= 0;
    end else begin
      tvalid <= 1;
      {tlast, tdata} <= queue[0];
    end
  end

endinterface
