// =============================================================================
// kme_frac_lane_sva.sv : lane framing, latency and cost checks
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_lane_sva (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             in_slot,
    input logic                                             in_eval,
    input logic                                             in_first,
    input logic                                             in_last,
    input logic                                             in_round_end,
    input logic                                             in_final,
    input logic [                     `KME_FRAC_CAND_W-1:0] in_cand,
    input logic [                      `KME_FRAC_OFS_W-1:0] in_dx,
    input logic [                      `KME_FRAC_OFS_W-1:0] in_dy,
    input logic [                   `KME_FRAC_BASE_X_W-1:0] in_base_x,
    input logic [                   `KME_FRAC_BASE_Y_W-1:0] in_base_y,
    input logic                                             dec_valid,
    input logic [                     `KME_FRAC_CAND_W-1:0] dec_cand,
    input logic [                      `KME_FRAC_OFS_W-1:0] dec_dx,
    input logic [                      `KME_FRAC_OFS_W-1:0] dec_dy,
    input logic [                     `KME_FRAC_SATD_W-1:0] dec_satd,
    input logic [                     `KME_FRAC_COST_W-1:0] dec_cost,
    input logic [                    `KME_FRAC_VCOST_W-1:0] dec_vcost,
    input logic                                             fin_valid,
    input logic                                             interp_valid,
    input logic                                             satd_valid,
    input logic [                    `KME_FRAC_TSATD_W-1:0] satd_tile,
    input logic [                     `KME_FRAC_SATD_W-1:0] satd_base,
    input logic [                     `KME_FRAC_COST_W-1:0] cost_base,
    input logic [                     `KME_FRAC_COST_W-1:0] cost_next,
    input logic                                             block_start,
    input logic                                             take,
    input logic                                             best_valid_reg,
    input logic [                     `KME_FRAC_COST_W-1:0] best_cost_reg,
    input logic [`KME_FRAC_INTERP_LAT+`KME_FRAC_SATD_LAT:0] slot_pipe_reg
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

  localparam int FIN_LAT = 1 + `KME_FRAC_INTERP_LAT;
  localparam int SATD_OUT_LAT = 1 + `KME_FRAC_INTERP_LAT + `KME_FRAC_SATD_LAT;
  localparam int DEC_LAT = SATD_OUT_LAT + 1;
  localparam logic [31:0] MAX_TILE = 32'd130944;
  localparam logic [31:0] MAX_SATD = 32'd8380416;
  localparam logic [31:0] MAX_COST = 32'd8642556;

  // ---------------------------------------------------------------------------
  // Open candidate
  // ---------------------------------------------------------------------------
  logic                          open_reg;
  logic [  `KME_FRAC_CAND_W-1:0] open_cand_reg;
  logic [   `KME_FRAC_OFS_W-1:0] open_dx_reg;
  logic [   `KME_FRAC_OFS_W-1:0] open_dy_reg;
  logic [`KME_FRAC_BASE_X_W-1:0] open_base_x_reg;
  logic [`KME_FRAC_BASE_Y_W-1:0] open_base_y_reg;
  logic                          open_eval_reg;
  logic                          open_final_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (in_slot) begin
      open_reg <= !in_last;
    end
  end

  always @(posedge clk) begin
    if (in_slot && in_first) begin
      open_cand_reg   <= in_cand;
      open_dx_reg     <= in_dx;
      open_dy_reg     <= in_dy;
      open_base_x_reg <= in_base_x;
      open_base_y_reg <= in_base_y;
      open_eval_reg   <= in_eval;
      open_final_reg  <= in_final;
    end
  end

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  a_first_needs_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_slot && in_first |-> !open_reg)
  else $error("in_first while the previous candidate is open");

  a_continue_needs_open :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_slot && !in_first |-> open_reg)
  else $error("slot without in_first outside a candidate");

  // The cost accumulator takes the vector cost at the first tile
  a_candidate_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_slot && !in_first |-> in_cand == open_cand_reg && in_dx == open_dx_reg &&
      in_dy == open_dy_reg && in_base_x == open_base_x_reg && in_base_y == open_base_y_reg &&
      in_eval == open_eval_reg && in_final == open_final_reg)
  else $error("candidate fields change between its tiles");

  a_round_end_on_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_slot && in_round_end |-> in_last)
  else $error("in_round_end on a slot that is not the last of its candidate");

  // ---------------------------------------------------------------------------
  // Latencies
  // ---------------------------------------------------------------------------
  a_round_end_to_decision :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_slot && in_round_end |-> ##DEC_LAT dec_valid)
  else $error("dec_valid missing after in_round_end");

  a_decision_from_round_end :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) dec_valid |-> $past(
      in_slot && in_round_end, DEC_LAT
  ))
  else $error("dec_valid without in_round_end");

  a_final_to_fin :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_slot && in_final |-> ##FIN_LAT fin_valid)
  else $error("fin_valid missing after a final slot");

  a_fin_from_final :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) fin_valid |-> $past(
      in_slot && in_final, FIN_LAT
  ))
  else $error("fin_valid without a final slot");

  // The interpolator and the SATD unit answer at their macro latencies
  a_interp_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_slot && (in_eval || in_final) |-> ##FIN_LAT interp_valid)
  else $error("interpolator output missing at KME_FRAC_INTERP_LAT");

  a_interp_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) interp_valid |-> $past(
      in_slot && (in_eval || in_final), FIN_LAT
  ))
  else $error("interpolator output without a slot");

  a_satd_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_slot && in_eval && !in_final |-> ##SATD_OUT_LAT satd_valid)
  else $error("SATD output missing at KME_FRAC_SATD_LAT");

  a_satd_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) satd_valid |-> $past(
      in_slot && in_eval && !in_final, SATD_OUT_LAT
  ))
  else $error("SATD output without an evaluated slot");

  // ---------------------------------------------------------------------------
  // Costs and the best point
  // ---------------------------------------------------------------------------
  a_tile_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) satd_valid |-> satd_tile <= MAX_TILE)
  else $error("tile SATD above 130,944");

  a_satd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      satd_valid |-> 32'(satd_base) + 32'(satd_tile) <= MAX_SATD)
  else $error("SATD accumulator above 8,380,416");

  a_cost_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      satd_valid |-> 32'(cost_base) + 32'(satd_tile) <= MAX_COST)
  else $error("cost accumulator above 8,642,556");

  a_take_lower :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      take && best_valid_reg && !block_start |-> cost_next < best_cost_reg)
  else $error("best point replaced without a strictly lower cost");

  a_best_never_rises :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) best_valid_reg && $past(
      best_valid_reg
  ) && !$past(
      block_start
  ) |-> best_cost_reg <= $past(
      best_cost_reg
  ))
  else $error("best cost increased within a block");

  a_decision_cost_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      dec_valid && best_valid_reg |-> 32'(dec_cost) == 32'(dec_satd) + 32'(dec_vcost))
  else $error("decision cost differs from its SATD plus vector cost");

  a_decision_known :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      dec_valid && best_valid_reg |-> !$isunknown(
      {dec_cand, dec_dx, dec_dy, dec_satd, dec_cost, dec_vcost}
  ))
  else $error("decision fields unknown");

  // ---------------------------------------------------------------------------
  // Reset state
  // ---------------------------------------------------------------------------
  // The first edge has no sampled reset behind it, so the check waits for it
  bit armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  a_pipe_empty_after_reset :
  assert property (@(posedge clk) armed && $past(
      !rst_n
  ) |-> slot_pipe_reg == '0 && !dec_valid && !best_valid_reg)
  else $error("slots left in the lane by reset");

endmodule

bind kme_frac_lane kme_frac_lane_sva u_sva (.*);
