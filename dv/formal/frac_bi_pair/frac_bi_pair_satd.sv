// =============================================================================
// frac_bi_pair_satd.sv : SATD unit stand-in for the pair proof
// =============================================================================
`include "kme_frac_defs.vh"

// The stand-in keeps the SATD unit's valid pipeline and latency, which its own
// checker asserts in every simulation run, and gives 1 for each tile.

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
