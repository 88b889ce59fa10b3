// =============================================================================
// kme_fetch_cur_sva.sv : current CTU requester address checks
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_cur_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_clear,
    input logic [               15:0] prm_pitch,
    input logic [               15:0] prm_field_pitch,
    input logic [                2:0] state_reg,
    input logic                       req_valid_reg,
    input logic                       req_field_reg,
    input logic [`KME_AXI_ADDR_W-1:0] req_addr_reg,
    input logic [`KME_AXI_ADDR_W-1:0] step_addr_reg,
    input logic [`KME_AXI_ADDR_W-1:0] rows_addr_reg,
    input logic [`KME_AXI_ADDR_W-1:0] rows_step_reg
);

  // Properties that span a clock edge skip the first cycle after reset,
  // because a reset as short as one cycle changes state under them. The
  // guard takes two stages, because disable iff reads it after the clock
  // edge has updated it.
  bit rst_n_seen = 1'b0;
  bit past_rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    past_rst_n <= rst_n && rst_n_seen;
  end

  localparam logic [2:0] ST_FIELD = 3'd4;

  wire [`KME_AXI_ADDR_W-1:0] stride = {24'd0, req_field_reg ? prm_field_pitch : prm_pitch};

  // ---------------------------------------------------------------------------
  // Addresses kept one read ahead
  // ---------------------------------------------------------------------------
  // The pitches of the next job arrive with job_clear, so that cycle is left out
  a_step_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      !job_clear && req_valid_reg |-> step_addr_reg == req_addr_reg + stride);

  a_rows_step_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      !job_clear && state_reg == ST_FIELD |-> rows_step_reg == rows_addr_reg + {24'd0, prm_pitch});

endmodule

bind kme_fetch_cur kme_fetch_cur_sva u_sva (.*);
