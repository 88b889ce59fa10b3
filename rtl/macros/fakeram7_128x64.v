// =============================================================================
// fakeram7_128x64.v : simulation model of the 128x64 ASAP7 RAM macro
// =============================================================================
// Simulation and lint only. Synthesis takes the macro from its Liberty file.

module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  reg [63:0] mem_reg[0:127];
  reg [63:0] rd_out_reg;

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_reg[addr_in] <= wd_in;
      end else begin
        rd_out_reg <= mem_reg[addr_in];
      end
    end
  end

  assign rd_out = rd_out_reg;

endmodule
