// =============================================================================
// kme_results_store.v : flop array of finished search results
// =============================================================================
`include "kme_defs.vh"

module kme_results_store #(
    parameter ENTRY_N = 256,
    parameter ENTRY_W = 88,
    parameter ADDR_W  = 8
) (
    input  wire               clk,
    input  wire               wr_en,
    input  wire [ ADDR_W-1:0] wr_addr,
    input  wire [ENTRY_W-1:0] wr_data,
    input  wire [ ADDR_W-1:0] rd_addr,
    output wire [ENTRY_W-1:0] rd_data
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // Built from flops with one register per entry so that synthesis never
  // infers a memory from it.
  wire [ENTRY_W-1:0] entry[0:ENTRY_N-1];

  genvar e;

  generate
    for (e = 0; e < ENTRY_N; e = e + 1) begin : g_entry
      reg [ENTRY_W-1:0] data_reg;

      always @(posedge clk) begin
        if (wr_en && wr_addr == e) begin
          data_reg <= wr_data;
        end
      end

      assign entry[e] = data_reg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  assign rd_data = entry[rd_addr];

endmodule
