// =============================================================================
// kme_macro_xcheck.sv : control pins of one RAM macro after reset
// =============================================================================
// The macro models take an unknown chip enable as low, so an unknown enable
// or address is caught here at the pins instead.
module kme_macro_xcheck #(
    parameter ADDR_WIDTH = 6
) (
    input wire                  clk,
    input wire                  ce_in,
    input wire                  we_in,
    input wire [ADDR_WIDTH-1:0] addr_in
);

  always @(negedge clk) begin
    if (kme_netsim_pkg::reset_seen) begin
      if ($isunknown(ce_in)) kme_tb_pkg::fail($sformatf("%m: chip enable unknown after reset"));
      else if (ce_in && $isunknown({we_in, addr_in}))
        kme_tb_pkg::fail($sformatf("%m: enabled with we %b addr %b", we_in, addr_in));
    end
  end

endmodule
