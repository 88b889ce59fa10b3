// =============================================================================
// kme_fetch_band_sva.sv : band walker reset state checks
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_band_sva (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       job_clear,
    input wire [                3:0] state_reg,
    input wire [                6:0] nbands_reg,
    input wire [               15:0] prm_pitch,
    input wire [`KME_AXI_ADDR_W-1:0] req_addr_reg,
    input wire [`KME_AXI_ADDR_W-1:0] step_addr_reg
);

  // ---------------------------------------------------------------------------
  // Reset and job start state
  // ---------------------------------------------------------------------------
  // The first edge has no sampled reset behind it, so the check waits for it
  bit armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  logic clear_seen;
  always @(posedge clk) clear_seen <= !rst_n || job_clear;

  a_idle_after_clear :
  assert property (@(posedge clk) armed && clear_seen |-> state_reg == 4'd0 && nbands_reg == 7'd0)
  else $error("band walker not cleared by reset or job_clear");

  // ---------------------------------------------------------------------------
  // Row address kept one read ahead
  // ---------------------------------------------------------------------------
  // The pitch of the next job arrives with job_clear, so that cycle is left out
  localparam [3:0] ST_ROWS = 4'd10;

  a_step_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && !job_clear && state_reg == ST_ROWS |-> step_addr_reg == req_addr_reg + {24'd0, prm_pitch});

endmodule

bind kme_fetch_band kme_fetch_band_sva u_sva (.*);
