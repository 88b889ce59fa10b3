// =============================================================================
// kme_ram_sp.v : single-port RAM wrapper
// =============================================================================
`include "kme_defs.vh"

module kme_ram_sp #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 256,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  generate
    if (DEPTH == 64 && WIDTH == 256) begin : g_macro

      // -----------------------------------------------------------------------
      // ASAP7 macro
      // -----------------------------------------------------------------------
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );

    end else if (DEPTH == 256 && WIDTH == 32) begin : g_macro_256x32

      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );

    end else if (DEPTH == 128 && WIDTH == 64) begin : g_macro_128x64

      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );

    end else if (DEPTH * WIDTH <= 4096) begin : g_flops

      // -----------------------------------------------------------------------
      // Flop array
      // -----------------------------------------------------------------------
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_no_macro_for_size

      // No macro exists for this shape and it is too large for flops, so the
      // missing module stops elaboration.
      kme_ram_sp_no_macro_for_size u_no_macro_for_size ();

    end
  endgenerate

endmodule
