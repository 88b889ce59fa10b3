// =============================================================================
// kme_frac_top_sva.sv : lane lockstep and read alignment checks
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_top_sva (
    input wire       clk,
    input wire       rst_n,
    input wire       ln_slot,
    input wire [1:0] ln_eval,
    input wire [1:0] win_rs_valid,
    input wire       cb_rs_valid,
    input wire [1:0] dec_valid,
    input wire [1:0] fin_valid,
    input wire [1:0] fin_first,
    input wire [1:0] fin_last
);

  // ---------------------------------------------------------------------------
  // Slots meet their tiles
  // ---------------------------------------------------------------------------
  a_slot_with_current :
  assert property (@(posedge clk) disable iff (!rst_n) ln_slot == cb_rs_valid)
  else $error("slot descriptor and current tile out of step");

  a_lane0_region :
  assert property (@(posedge clk) disable iff (!rst_n) (ln_slot && ln_eval[0]) |-> win_rs_valid[0])
  else $error("lane 0 evaluates a slot without its region");

  a_lane1_region :
  assert property (@(posedge clk) disable iff (!rst_n) (ln_slot && ln_eval[1]) |-> win_rs_valid[1])
  else $error("lane 1 evaluates a slot without its region");

  // ---------------------------------------------------------------------------
  // Lane lockstep
  // ---------------------------------------------------------------------------
  a_decisions_together :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid[0] == dec_valid[1])
  else $error("lane decisions out of step");

  a_final_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid[0] == fin_valid[1] && (!fin_valid[0] ||
      (fin_first[0] == fin_first[1] && fin_last[0] == fin_last[1])))
  else $error("final passes of the lanes out of step");

endmodule

bind kme_frac_top kme_frac_top_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ln_slot     (ln_slot),
    .ln_eval     (ln_eval),
    .win_rs_valid(win_rs_valid),
    .cb_rs_valid (cb_rs_valid),
    .dec_valid   (dec_valid),
    .fin_valid   (fin_valid),
    .fin_first   (fin_first),
    .fin_last    (fin_last)
);
