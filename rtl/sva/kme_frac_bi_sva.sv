// =============================================================================
// kme_frac_bi_sva.sv : bi unit framing, latency and cost checks
// =============================================================================
`include "kme_frac_defs.vh"

module kme_frac_bi_sva (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          prm_ten_bit,
    input logic                          in_valid,
    input logic                          in_first,
    input logic                          in_last,
    input logic [`KME_FRAC_BVCOST_W-1:0] in_vcost,
    input logic                          out_valid,
    input logic [  `KME_FRAC_SATD_W-1:0] out_satd,
    input logic [  `KME_FRAC_COST_W-1:0] out_cost,
    input logic                          valid_reg,
    input logic [`KME_FRAC_PIX_BITS-1:0] bi_reg,
    input logic                          satd_valid,
    input logic [ `KME_FRAC_TSATD_W-1:0] satd_tile,
    input logic [  `KME_FRAC_SATD_W-1:0] acc_base,
    input logic [  `KME_FRAC_SATD_W-1:0] acc_next,
    input logic [`KME_FRAC_BVCOST_W-1:0] vcost_tail,
    input logic                          last_tail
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

  localparam int SATD_OUT_LAT = 1 + `KME_FRAC_SATD_LAT;
  localparam int OUT_LAT = SATD_OUT_LAT + 1;
  localparam logic [31:0] MAX_VCOST = 32'd262140;
  localparam logic [31:0] MAX_TILE = 32'd130944;
  localparam logic [31:0] MAX_SATD = 32'd8380416;
  localparam logic [31:0] MAX_COST = 32'd8642556;

  function automatic bit eight_bit_samples(input logic [`KME_FRAC_PIX_BITS-1:0] bus);
    for (int k = 0; k < `KME_FRAC_TILE_N; k++) begin
      if (bus[`KME_SAMPLE_W*k+8+:2] != 2'b00) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Framing
  // ---------------------------------------------------------------------------
  logic open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (in_valid) begin
      open_reg <= !in_last;
    end
  end

  a_first_needs_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_valid && in_first |-> !open_reg)
  else $error("in_first while the previous block is open");

  a_continue_needs_open :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) in_valid && !in_first |-> open_reg)
  else $error("tile without in_first outside a block");

  a_vcost_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_valid && in_last |-> in_vcost <= MAX_VCOST)
  else $error("bi vector cost above twice the largest uni vector cost");

  // ---------------------------------------------------------------------------
  // Latencies
  // ---------------------------------------------------------------------------
  a_last_to_out :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_valid && in_last |-> ##OUT_LAT out_valid)
  else $error("out_valid missing after in_last");

  a_out_from_last :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) out_valid |-> $past(
      in_valid && in_last, OUT_LAT
  ))
  else $error("out_valid without in_last");

  a_satd_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      in_valid |-> ##SATD_OUT_LAT satd_valid)
  else $error("SATD output missing at KME_FRAC_SATD_LAT");

  a_satd_from_tile :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) satd_valid |-> $past(
      in_valid, SATD_OUT_LAT
  ))
  else $error("SATD output without a tile");

  // ---------------------------------------------------------------------------
  // Samples and costs
  // ---------------------------------------------------------------------------
  a_sample_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      valid_reg && !prm_ten_bit |-> eight_bit_samples(
      bi_reg
  ))
  else $error("bi sample above 255 at 8 bits");

  a_tile_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) satd_valid |-> satd_tile <= MAX_TILE)
  else $error("tile SATD above 130,944");

  a_satd_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      satd_valid |-> 32'(acc_base) + 32'(satd_tile) <= MAX_SATD)
  else $error("bi SATD accumulator above 8,380,416");

  a_cost_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      satd_valid && last_tail |-> 32'(acc_next) + 32'(vcost_tail) <= MAX_COST)
  else $error("bi cost above 8,642,556");

  a_cost_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) out_valid |->
      32'(out_cost) == 32'(out_satd) + 32'($past(
      in_vcost, OUT_LAT
  )))
  else $error("bi cost differs from its SATD plus the vector cost of the last tile");

  // ---------------------------------------------------------------------------
  // Reset state
  // ---------------------------------------------------------------------------
  bit armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  a_empty_after_reset :
  assert property (@(posedge clk) armed && $past(!rst_n) |-> !valid_reg && !out_valid)
  else $error("tiles left in the bi unit by reset");

endmodule

bind kme_frac_bi kme_frac_bi_sva u_sva (.*);
