// =============================================================================
// kme_ram_sp.v : single-port RAM wrapper
// =============================================================================
`include "kme_defs.vh"

module kme_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 256,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);
  // rdata holds the word read by the last cycle with ce high and we low,
  // one cycle after it. Writes do not change rdata.
endmodule
