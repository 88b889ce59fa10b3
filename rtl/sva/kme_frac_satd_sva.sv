// =============================================================================
// kme_frac_satd_sva.sv : SATD latency and range checks
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_satd_sva (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          in_valid,
    input wire [`KME_FRAC_PIX_BITS-1:0] in_cur,
    input wire [`KME_FRAC_PIX_BITS-1:0] in_pred,
    input wire [                   7:0] in_row_mask,
    input wire                          out_valid,
    input wire [ `KME_FRAC_TSATD_W-1:0] out_satd,
    input wire [`KME_FRAC_SATD_LAT-1:0] valid_pipe_reg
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

  localparam LAT = `KME_FRAC_SATD_LAT;
  localparam [`KME_FRAC_TSATD_W-1:0] MAX_SATD = 17'd130944;

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_cur, in_pred, in_row_mask}
  ))
  else $error("unknown samples or row mask on a valid tile");

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  a_in_to_out :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_valid |-> ##LAT out_valid)
  else $error("out_valid missing %0d cycles after in_valid", LAT);

  a_out_from_in :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) out_valid |-> $past(
      in_valid, LAT
  ))
  else $error("out_valid without in_valid %0d cycles before", LAT);

  // ---------------------------------------------------------------------------
  // Output range
  // ---------------------------------------------------------------------------
  a_satd_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      out_satd
  ) && out_satd <= MAX_SATD)
  else $error("tile SATD %0d above %0d", out_satd, MAX_SATD);

  a_masked_tile_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_valid && in_row_mask == 8'd0 |-> ##LAT out_satd == '0)
  else $error("tile with no rows inside the picture has a non-zero SATD");

  // ---------------------------------------------------------------------------
  // Reset state
  // ---------------------------------------------------------------------------
  bit armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  a_pipe_empty_after_reset :
  assert property (@(posedge clk) armed && $past(!rst_n) |-> valid_pipe_reg == '0)
  else $error("valid bits left in the pipeline by reset");

endmodule

bind kme_frac_satd kme_frac_satd_sva u_sva (.*);
