// =============================================================================
// kme_reuse_sva.sv : reuse register command range checks
// =============================================================================
`include "kme_defs.vh"

module kme_reuse_sva (
    input wire              clk,
    input wire              rst_n,
    input wire              shift_valid,
    input wire signed [2:0] shift_dx,
    input wire signed [2:0] shift_dy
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

  // ---------------------------------------------------------------------------
  // Shift range
  // ---------------------------------------------------------------------------
  a_shift_dx_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      shift_valid |-> shift_dx >= -3'sd2 && shift_dx <= 3'sd2)
  else $error("shift_dx outside -2..2");

  a_shift_dy_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      shift_valid |-> shift_dy >= -3'sd2 && shift_dy <= 3'sd2)
  else $error("shift_dy outside -2..2");

endmodule

bind kme_reuse kme_reuse_sva u_sva (.*);
