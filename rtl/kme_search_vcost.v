// =============================================================================
// kme_search_vcost.v : vector cost lookup over two operand cycles
// =============================================================================
`include "kme_defs.vh"

module kme_search_vcost (
    input  wire                       clk,
    input  wire [`KME_TABLE_BITS-1:0] prm_cost_table,
    input  wire [                5:0] in_abs_x,
    input  wire [                5:0] in_abs_y,
    output wire [   `KME_VCOST_W-1:0] out_vcost
);

  // ---------------------------------------------------------------------------
  // Table read and sum
  // ---------------------------------------------------------------------------
  // The magnitudes come from a register, so the two 64:1 selects and the
  // 16-bit add share one cycle and the sum leaves from a register.
  wire [`KME_TABLE_ENTRY_W-1:0] cost_x = prm_cost_table[`KME_TABLE_ENTRY_W*in_abs_x+:`KME_TABLE_ENTRY_W];
  wire [`KME_TABLE_ENTRY_W-1:0] cost_y = prm_cost_table[`KME_TABLE_ENTRY_W*in_abs_y+:`KME_TABLE_ENTRY_W];

  reg [`KME_VCOST_W-1:0] vcost_reg;

  always @(posedge clk) begin
    vcost_reg <= {1'b0, cost_x} + {1'b0, cost_y};
  end

  assign out_vcost = vcost_reg;

endmodule
