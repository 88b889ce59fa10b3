// =============================================================================
// frac_bi_pair_stubs.sv : interpolator and SATD stand-ins for the pair proof
// =============================================================================
`include "kme_frac_defs.vh"

// The stand-ins keep the units' valid pipelines and latencies, which the
// units' own checkers assert in every simulation run. The interpolator passes
// the low byte of the region through as its prediction, so that the proof can
// name the slot a prediction belongs to, and the SATD unit gives 1 per tile.

module kme_frac_interp (
    input wire clk,
    input wire rst_n,
    input wire prm_ten_bit,

    input wire                       in_valid,
    input wire [ `KME_TILE_BITS-1:0] in_region,
    input wire [`KME_FRAC_SEL_W-1:0] in_sel_x,
    input wire [`KME_FRAC_SEL_W-1:0] in_sel_y,
    input wire [                1:0] in_frac_x,
    input wire [                1:0] in_frac_y,

    output wire                          out_valid,
    output wire [`KME_FRAC_INT_BITS-1:0] out_int,
    output wire [`KME_FRAC_PIX_BITS-1:0] out_uni
);

  localparam LAT = `KME_FRAC_INTERP_LAT;

  reg [LAT-1:0] valid_pipe_reg;
  reg [    7:0] tag_pipe_reg[0:LAT-1];

  integer k;

  always @(posedge clk) begin
    if (!rst_n) valid_pipe_reg <= {LAT{1'b0}};
    else valid_pipe_reg <= {valid_pipe_reg[LAT-2:0], in_valid};
  end

  always @(posedge clk) begin
    if (in_valid) tag_pipe_reg[0] <= in_region[7:0];
    for (k = 1; k < LAT; k = k + 1) begin
      if (valid_pipe_reg[k-1]) tag_pipe_reg[k] <= tag_pipe_reg[k-1];
    end
  end

  assign out_valid = valid_pipe_reg[LAT-1];
  assign out_int   = {{(`KME_FRAC_INT_BITS - 8) {1'b0}}, tag_pipe_reg[LAT-1]};
  assign out_uni   = {`KME_FRAC_PIX_BITS{1'b0}};

endmodule

module kme_frac_satd (
    input wire clk,
    input wire rst_n,

    input wire                          in_valid,
    input wire [`KME_FRAC_PIX_BITS-1:0] in_cur,
    input wire [`KME_FRAC_PIX_BITS-1:0] in_pred,
    input wire [                   7:0] in_row_mask,

    output wire                         out_valid,
    output wire [`KME_FRAC_TSATD_W-1:0] out_satd
);

  localparam LAT = `KME_FRAC_SATD_LAT;

  reg [LAT-1:0] valid_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) valid_pipe_reg <= {LAT{1'b0}};
    else valid_pipe_reg <= {valid_pipe_reg[LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe_reg[LAT-1];
  assign out_satd  = {{(`KME_FRAC_TSATD_W - 1) {1'b0}}, 1'b1};

endmodule
