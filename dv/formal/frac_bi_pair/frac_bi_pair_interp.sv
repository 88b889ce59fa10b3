// =============================================================================
// frac_bi_pair_interp.sv : interpolator stand-in for the pair proof
// =============================================================================
`include "kme_frac_defs.vh"

// The stand-in keeps the interpolator's valid pipeline and latency, which its
// own checker asserts in every simulation run. It passes the low byte of the
// region through as its prediction, so that the proof can name the slot a
// prediction belongs to.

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
