// =============================================================================
// frac_bi_pair_sva.sv : final pass pairing checks of the lanes and bi unit
// =============================================================================
`include "kme_frac_defs.vh"

module frac_bi_pair_sva (
    input logic                          clk,
    input logic                          rst_n,
    input logic [    `KME_FJOB_W-1:0]    job_active,
    input logic                          ln_slot,
    input logic                          ln_first,
    input logic                          ln_last,
    input logic                          ln_final,
    input logic [                   7:0] ln_row_mask,
    input logic [                   1:0] win_rs_valid,
    input logic [         `KME_TAG_W-1:0] win_rs_tag  [2],
    input logic                          cb_rs_valid,
    input logic [         `KME_TAG_W-1:0] cb_rs_tag,
    input logic [                   1:0] fin_valid,
    input logic [                   1:0] fin_first,
    input logic [                   1:0] fin_last,
    input logic [`KME_FRAC_PIX_BITS-1:0] fin_cur     [2],
    input logic [                   7:0] fin_row_mask[2],
    input logic [`KME_FRAC_BVCOST_W-1:0] bi_vcost,
    input logic                          bi_valid,
    input logic [  `KME_FRAC_SATD_W-1:0] bi_satd,
    input logic [  `KME_FRAC_COST_W-1:0] bi_cost
);

  localparam int FIN_LAT = `KME_FRAC_INTERP_LAT + 1;
  localparam int OUT_LAT = `KME_FRAC_SATD_LAT + 2;
  localparam int ACC_LAT = OUT_LAT - 1;

  // Properties that look back skip the cycles after reset that they reach
  int age = 0;
  always @(posedge clk) age <= !rst_n ? 0 : (age < 16 ? age + 1 : age);

  wire settled = age > FIN_LAT + OUT_LAT;

  wire two_ref = job_active[`KME_FJ_TWO_REF];
  wire final_slot = ln_slot && ln_final;

  // ---------------------------------------------------------------------------
  // Both lanes take the regions and current tile of one read in a final slot
  // ---------------------------------------------------------------------------
  a_fin_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !settled)
      final_slot && two_ref |-> win_rs_valid == 2'b11 && cb_rs_valid
      && win_rs_tag[0] == cb_rs_tag && win_rs_tag[1] == cb_rs_tag)
  else $error("final slot with tiles of different reads");

  // ---------------------------------------------------------------------------
  // Both lanes hand over the slot's tile IL + 1 cycles later, together
  // ---------------------------------------------------------------------------
  a_fin_together :
  assert property (@(posedge clk) disable iff (!rst_n || !settled)
      fin_valid[0] == $past(final_slot, FIN_LAT) && fin_valid[1] == fin_valid[0])
  else $error("final outputs of the lanes apart or away from their slot");

  a_fin_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !settled)
      fin_valid[0] |-> fin_first[0] == $past(ln_first, FIN_LAT) && fin_first[1] == fin_first[0]
      && fin_last[0] == $past(ln_last, FIN_LAT) && fin_last[1] == fin_last[0])
  else $error("final pass frame of a lane differs from its slot");

  a_fin_mask :
  assert property (@(posedge clk) disable iff (!rst_n || !settled)
      fin_valid[0] |-> fin_row_mask[0] == $past(ln_row_mask, FIN_LAT) && fin_row_mask[1] == fin_row_mask[0]
      && fin_cur[1] == fin_cur[0])
  else $error("row mask or current tile of the lanes differ");

  // ---------------------------------------------------------------------------
  // One bi result per pass, over exactly the pass's tiles
  // ---------------------------------------------------------------------------
  a_bi_once :
  assert property (@(posedge clk) disable iff (!rst_n || !settled)
      bi_valid == $past(fin_valid[0] && fin_last[0], OUT_LAT))
  else $error("bi result away from its pass's last tile");

  // The tile SATDs of the bi unit's own SATD unit, summed here from first to
  // last, and the vector cost taken with the last tile
  logic [`KME_FRAC_SATD_W-1:0] sum_reg;
  logic [`KME_FRAC_SATD_W-1:0] sum_out_reg;
  logic [`KME_FRAC_COST_W-1:0] cost_out_reg;

  wire                          acc_tile = u_bi.satd_valid;
  wire [  `KME_FRAC_SATD_W-1:0] sum_next = (u_bi.first_tail ? '0 : sum_reg) + u_bi.satd_tile;
  logic [`KME_FRAC_BVCOST_W-1:0] vcost_pipe[ACC_LAT];
  wire  [`KME_FRAC_BVCOST_W-1:0] vcost_last = vcost_pipe[ACC_LAT-1];

  always @(posedge clk) begin
    vcost_pipe[0] <= bi_vcost;
    for (int k = 1; k < ACC_LAT; k++) vcost_pipe[k] <= vcost_pipe[k-1];
  end

  always @(posedge clk) begin
    if (acc_tile) sum_reg <= sum_next;
    if (acc_tile && u_bi.last_tail) begin
      sum_out_reg  <= sum_next;
      cost_out_reg <= sum_next + vcost_last;
    end
  end

  a_bi_tiles :
  assert property (@(posedge clk) disable iff (!rst_n || !settled)
      bi_valid |-> bi_satd == sum_out_reg && bi_cost == cost_out_reg)
  else $error("bi result differs from the sum of its pass's tiles");

endmodule

bind kme_frac_top frac_bi_pair_sva u_pair_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_active  (job_active),
    .ln_slot     (ln_slot),
    .ln_first    (ln_first),
    .ln_last     (ln_last),
    .ln_final    (ln_final),
    .ln_row_mask (ln_row_mask),
    .win_rs_valid(win_rs_valid),
    .win_rs_tag  (win_rs_tag),
    .cb_rs_valid (cb_rs_valid),
    .cb_rs_tag   (cb_rs_tag),
    .fin_valid   (fin_valid),
    .fin_first   (fin_first),
    .fin_last    (fin_last),
    .fin_cur     (fin_cur),
    .fin_row_mask(fin_row_mask),
    .bi_vcost    (bi_vcost),
    .bi_valid    (bi_valid),
    .bi_satd     (bi_satd),
    .bi_cost     (bi_cost)
);
