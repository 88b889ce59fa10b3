// =============================================================================
// kme_fetch_band_sva.sv : band walker reset state checks
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_band_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       job_clear,
    input wire [3:0] state_reg,
    input wire [6:0] nbands_reg
);

  // ---------------------------------------------------------------------------
  // Reset and job start state
  // ---------------------------------------------------------------------------
  // The first edge has no sampled reset behind it, so the check waits for it
  bit armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  a_idle_after_clear :
  assert property (@(posedge clk) armed && $past(!rst_n || job_clear) |-> state_reg == 4'd0 && nbands_reg == 7'd0)
  else $error("band walker not cleared by reset or job_clear");

endmodule

bind kme_fetch_band kme_fetch_band_sva u_sva (.*);
