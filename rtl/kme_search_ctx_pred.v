// =============================================================================
// kme_search_ctx_pred.v : predictor answer and predictor round points
// =============================================================================
`include "kme_defs.vh"

module kme_search_ctx_pred (
    input wire clk,

    // Job parameters
    input wire [`KME_RX_W-1:0] prm_range_x,
    input wire [`KME_RY_W-1:0] prm_range_y,

    // Predictor answer of the dispatched search
    input wire                   pa_valid,
    input wire [`KME_PRED_N-1:0] pa_avail,
    input wire [`KME_MV_X_W-1:0] pa_left_x,
    input wire [`KME_MV_Y_W-1:0] pa_left_y,
    input wire [`KME_MV_X_W-1:0] pa_above_x,
    input wire [`KME_MV_Y_W-1:0] pa_above_y,
    input wire [`KME_MV_X_W-1:0] pa_aright_x,
    input wire [`KME_MV_Y_W-1:0] pa_aright_y,
    input wire [  `KME_FV_W-1:0] pa_coloc_x,
    input wire [  `KME_FV_W-1:0] pa_coloc_y,
    input wire [`KME_MV_X_W-1:0] pa_pmv_x,
    input wire [`KME_MV_Y_W-1:0] pa_pmv_y,

    // Predicted vector of the search
    output wire [`KME_MV_X_W-1:0] pmv_x,
    output wire [`KME_MV_Y_W-1:0] pmv_y,

    // Round point of the scan
    input  wire [            2:0] scan_k,
    output reg  [`KME_MV_X_W-1:0] scan_x,
    output reg  [`KME_MV_Y_W-1:0] scan_y,
    output reg                    scan_keep,
    output reg                    scan_outside,

    // Round point of a returned result
    input  wire [            2:0] result_k,
    output reg  [`KME_MV_X_W-1:0] result_x,
    output reg  [`KME_MV_Y_W-1:0] result_y
);

  localparam XW = `KME_MV_X_W;
  localparam YW = `KME_MV_Y_W;
  localparam FW = `KME_FV_W;
  localparam PN = `KME_PRED_N;

  // ---------------------------------------------------------------------------
  // Keep and outside bits
  // ---------------------------------------------------------------------------
  // Predictors 1 to 4 of the round (left, above, above-right, co-located) are
  // compared as 16-bit vectors, zero when unavailable. Only a kept predictor
  // inside the window is evaluated, and then it fits the vector width.
  wire [PN*FW-1:0] answer_x;
  wire [PN*FW-1:0] answer_y;
  wire [   PN-1:0] answer_keep;
  wire [   PN-1:0] answer_outside;

  assign answer_x[`KME_PRED_LEFT*FW+:FW]   = {{(FW - XW) {pa_left_x[XW-1]}}, pa_left_x};
  assign answer_y[`KME_PRED_LEFT*FW+:FW]   = {{(FW - YW) {pa_left_y[YW-1]}}, pa_left_y};
  assign answer_x[`KME_PRED_ABOVE*FW+:FW]  = {{(FW - XW) {pa_above_x[XW-1]}}, pa_above_x};
  assign answer_y[`KME_PRED_ABOVE*FW+:FW]  = {{(FW - YW) {pa_above_y[YW-1]}}, pa_above_y};
  assign answer_x[`KME_PRED_ARIGHT*FW+:FW] = {{(FW - XW) {pa_aright_x[XW-1]}}, pa_aright_x};
  assign answer_y[`KME_PRED_ARIGHT*FW+:FW] = {{(FW - YW) {pa_aright_y[YW-1]}}, pa_aright_y};
  assign answer_x[`KME_PRED_COLOC*FW+:FW]  = pa_coloc_x;
  assign answer_y[`KME_PRED_COLOC*FW+:FW]  = pa_coloc_y;

  wire [FW-1:0] range_x_pos = {{(FW - `KME_RX_W) {1'b0}}, prm_range_x};
  wire [FW-1:0] range_y_pos = {{(FW - `KME_RY_W) {1'b0}}, prm_range_y};
  wire [FW-1:0] range_x_neg = ~range_x_pos + 1'b1;
  wire [FW-1:0] range_y_neg = ~range_y_pos + 1'b1;

  genvar n;
  genvar m;
  generate
    for (n = 0; n < PN; n = n + 1) begin : g_answer
      wire [FW-1:0] vec_x = pa_avail[n] ? answer_x[n*FW+:FW] : {FW{1'b0}};
      wire [FW-1:0] vec_y = pa_avail[n] ? answer_y[n*FW+:FW] : {FW{1'b0}};
      wire          is_zero = (vec_x == {FW{1'b0}}) && (vec_y == {FW{1'b0}});
      wire [PN-1:0] same_as;

      for (m = 0; m < PN; m = m + 1) begin : g_earlier
        if (m < n) begin : g_compare
          wire [FW-1:0] earlier_x = pa_avail[m] ? answer_x[m*FW+:FW] : {FW{1'b0}};
          wire [FW-1:0] earlier_y = pa_avail[m] ? answer_y[m*FW+:FW] : {FW{1'b0}};
          assign same_as[m] = (vec_x == earlier_x) && (vec_y == earlier_y);
        end else begin : g_later
          assign same_as[m] = 1'b0;
        end
      end

      wire right_of_window = $signed(vec_x) > $signed(range_x_pos);
      wire left_of_window = $signed(vec_x) < $signed(range_x_neg);
      wire below_window = $signed(vec_y) > $signed(range_y_pos);
      wire above_window = $signed(vec_y) < $signed(range_y_neg);

      assign answer_keep[n]    = pa_avail[n] && !is_zero && (same_as == {PN{1'b0}});
      assign answer_outside[n] = right_of_window || left_of_window || below_window || above_window;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Answer registers
  // ---------------------------------------------------------------------------
  reg     [XW-1:0] pred_x_reg       [0:PN-1];
  reg     [YW-1:0] pred_y_reg       [0:PN-1];
  reg     [PN-1:0] pred_keep_reg;
  reg     [PN-1:0] pred_outside_reg;
  reg     [XW-1:0] pmv_x_reg;
  reg     [YW-1:0] pmv_y_reg;

  integer          p;

  always @(posedge clk) begin
    if (pa_valid) begin
      for (p = 0; p < PN; p = p + 1) begin
        pred_x_reg[p] <= answer_x[p*FW+:XW];
        pred_y_reg[p] <= answer_y[p*FW+:YW];
      end
      pred_keep_reg    <= answer_keep;
      pred_outside_reg <= answer_outside;
      pmv_x_reg        <= pa_pmv_x;
      pmv_y_reg        <= pa_pmv_y;
    end
  end

  assign pmv_x = pmv_x_reg;
  assign pmv_y = pmv_y_reg;

  // ---------------------------------------------------------------------------
  // Round points
  // ---------------------------------------------------------------------------
  // Point 0 is zero and point k is predictor k - 1. The round ends at point 4,
  // and the later indices read as a zero point that is not kept.
  always @* begin
    scan_x       = {XW{1'b0}};
    scan_y       = {YW{1'b0}};
    scan_keep    = (scan_k == 3'd0);
    scan_outside = 1'b0;
    if (scan_k >= 3'd1 && scan_k <= 3'd4) begin
      scan_x       = pred_x_reg[scan_k[1:0]-2'd1];
      scan_y       = pred_y_reg[scan_k[1:0]-2'd1];
      scan_keep    = pred_keep_reg[scan_k[1:0]-2'd1];
      scan_outside = pred_outside_reg[scan_k[1:0]-2'd1];
    end
  end

  always @* begin
    result_x = {XW{1'b0}};
    result_y = {YW{1'b0}};
    if (result_k >= 3'd1 && result_k <= 3'd4) begin
      result_x = pred_x_reg[result_k[1:0]-2'd1];
      result_y = pred_y_reg[result_k[1:0]-2'd1];
    end
  end

endmodule
