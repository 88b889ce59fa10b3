// =============================================================================
// kme_window_guard.v : column guard registers and pending lands
// =============================================================================
`include "kme_defs.vh"

module kme_window_guard #(
    parameter LEVEL_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,

    // Commands
    input wire                      gd_restart,
    input wire [`KME_CTU_IDX_W-1:0] gd_restart_band,
    input wire [   `KME_WORD_W-1:0] gd_restart_word,
    input wire                      gd_claim,
    input wire                      gd_land,
    input wire                      gd_release,
    input wire [   `KME_WORD_W-1:0] gd_release_word,

    // Landing FIFO progress
    input wire               fifo_pop,
    input wire [LEVEL_W-1:0] fifo_level_next,

    // State
    output wire [`KME_CTU_IDX_W-1:0] gd_band,
    output wire [   `KME_WORD_W-1:0] gd_lo,
    output wire [   `KME_WORD_W-1:0] gd_mid,
    output wire [   `KME_WORD_W-1:0] gd_hi
);

  // Four lands can wait at most, because a claim needs hi - lo <= 12 and
  // every waiting land belongs to a claimed stripe.
  localparam LAND_DEPTH = 4;
  localparam LAND_CNT_W = 3;
  localparam [`KME_WORD_W-1:0] STRIPE_WORDS = `KME_STRIPE_WORDS;

  reg     [`KME_CTU_IDX_W-1:0] band_reg;
  reg     [`KME_CTU_IDX_W-1:0] band_next;
  reg     [   `KME_WORD_W-1:0] lo_reg;
  reg     [   `KME_WORD_W-1:0] lo_next;
  reg     [   `KME_WORD_W-1:0] mid_reg;
  reg     [   `KME_WORD_W-1:0] mid_next;
  reg     [   `KME_WORD_W-1:0] hi_reg;
  reg     [   `KME_WORD_W-1:0] hi_next;

  // ---------------------------------------------------------------------------
  // Pending lands
  // ---------------------------------------------------------------------------
  // Each pending land counts the FIFO entries still to be written before it
  // may take effect. The oldest one sits at index 0.
  reg     [       LEVEL_W-1:0] land_left_reg [0:LAND_DEPTH-1];
  reg     [       LEVEL_W-1:0] land_left_next[0:LAND_DEPTH-1];
  reg     [       LEVEL_W-1:0] land_left_dec [0:LAND_DEPTH-1];
  reg     [    LAND_CNT_W-1:0] land_cnt_reg;
  reg     [    LAND_CNT_W-1:0] land_cnt_next;
  reg     [    LAND_CNT_W-1:0] land_slot;
  wire                         land_done;

  integer                      k;

  assign land_done = (land_cnt_reg != {LAND_CNT_W{1'b0}}) && (land_left_reg[0] == {LEVEL_W{1'b0}});

  always @(*) begin
    for (k = 0; k < LAND_DEPTH; k = k + 1) begin
      if (fifo_pop && (land_left_reg[k] != {LEVEL_W{1'b0}})) begin
        land_left_dec[k] = land_left_reg[k] - 1'b1;
      end else begin
        land_left_dec[k] = land_left_reg[k];
      end
    end

    for (k = 0; k < LAND_DEPTH; k = k + 1) begin
      if (land_done) begin
        land_left_next[k] = (k == LAND_DEPTH - 1) ? {LEVEL_W{1'b0}} : land_left_dec[(k+1)%LAND_DEPTH];
      end else begin
        land_left_next[k] = land_left_dec[k];
      end
    end

    land_slot = land_cnt_reg - {{(LAND_CNT_W - 1) {1'b0}}, land_done};
    if (gd_land) begin
      for (k = 0; k < LAND_DEPTH; k = k + 1) begin
        if (land_slot == k[LAND_CNT_W-1:0]) begin
          land_left_next[k] = fifo_level_next;
        end
      end
    end

    land_cnt_next = land_slot + {{(LAND_CNT_W - 1) {1'b0}}, gd_land};
  end

  // ---------------------------------------------------------------------------
  // Guard words
  // ---------------------------------------------------------------------------
  always @(*) begin
    band_next = band_reg;
    lo_next   = lo_reg;
    mid_next  = mid_reg;
    hi_next   = hi_reg;
    if (gd_restart) begin
      band_next = gd_restart_band;
      lo_next   = gd_restart_word;
      mid_next  = gd_restart_word;
      hi_next   = gd_restart_word;
    end else begin
      if (gd_claim) begin
        hi_next = hi_reg + STRIPE_WORDS;
      end
      if (land_done) begin
        mid_next = mid_reg + STRIPE_WORDS;
      end
      if (gd_release) begin
        lo_next = gd_release_word;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      band_reg     <= {`KME_CTU_IDX_W{1'b0}};
      lo_reg       <= {`KME_WORD_W{1'b0}};
      mid_reg      <= {`KME_WORD_W{1'b0}};
      hi_reg       <= {`KME_WORD_W{1'b0}};
      land_cnt_reg <= {LAND_CNT_W{1'b0}};
      for (k = 0; k < LAND_DEPTH; k = k + 1) begin
        land_left_reg[k] <= {LEVEL_W{1'b0}};
      end
    end else begin
      band_reg     <= band_next;
      lo_reg       <= lo_next;
      mid_reg      <= mid_next;
      hi_reg       <= hi_next;
      land_cnt_reg <= land_cnt_next;
      for (k = 0; k < LAND_DEPTH; k = k + 1) begin
        land_left_reg[k] <= land_left_next[k];
      end
    end
  end

  assign gd_band = band_reg;
  assign gd_lo   = lo_reg;
  assign gd_mid  = mid_reg;
  assign gd_hi   = hi_reg;

endmodule
