// =============================================================================
// kme_sad_array_sva.sv : SAD array latency and candidate framing checks
// =============================================================================
`include "kme_defs.vh"

module kme_sad_array_sva (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  in_valid,
    input wire                  in_first,
    input wire                  in_last,
    input wire                  in_quad_en,
    input wire [`KME_TAG_W-1:0] in_tag,
    input wire                  out_valid,
    input wire [`KME_TAG_W-1:0] out_tag,
    input wire [             4:0] valid_pipe_reg,
    input wire [             4:0] first_pipe_reg,
    input wire [             4:0] last_pipe_reg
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

  localparam LAT = `KME_SAD_LAT;

  // ---------------------------------------------------------------------------
  // Open candidate
  // ---------------------------------------------------------------------------
  reg open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (in_valid) begin
      open_reg <= !in_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  a_continue_needs_open :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_valid && !in_first |-> open_reg)
  else $error("tile without in_first outside a candidate");

  a_first_needs_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_valid && in_first |-> !open_reg)
  else $error("in_first while the previous candidate is open");

  a_quad_single_tile :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_valid && in_quad_en |-> in_first && in_last)
  else $error("quadrant mode on a multi-tile candidate");

  // ---------------------------------------------------------------------------
  // Latency and tag
  // ---------------------------------------------------------------------------
  a_last_to_out :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_valid && in_last |-> ##LAT out_valid)
  else $error("out_valid missing after in_last");

  a_out_from_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) out_valid |-> $past(
      in_valid && in_last, LAT
  ))
  else $error("out_valid without in_last");

  a_tag_travels :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_valid && in_last |-> ##LAT out_tag == $past(
      in_tag, LAT
  ))
  else $error("out_tag differs from in_tag");

  // ---------------------------------------------------------------------------
  // Reset state
  // ---------------------------------------------------------------------------
  // The first edge has no sampled reset behind it, so the check waits for it
  bit armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  a_pipe_empty_after_reset :
  assert property (@(posedge clk) armed && $past(!rst_n) |->
      valid_pipe_reg == 5'd0 && first_pipe_reg == 5'd0 && last_pipe_reg == 5'd0)
  else $error("candidate flags left in the pipeline by reset");

endmodule

bind kme_sad_array kme_sad_array_sva u_sva (.*);
