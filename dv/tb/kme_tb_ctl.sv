// =============================================================================
// kme_tb_ctl.sv : clock, reset and interrupt of the testbench
// =============================================================================
interface kme_tb_ctl (
    input logic clk
);
  logic   rst_n    = 0;
  logic   irq;
  longint cycle    = 0;
  longint irq_rise = -1;
  longint irq_fall = -1;
  bit     irq_q    = 0;

  always @(posedge clk) begin
    cycle++;
    if (irq === 1 && !irq_q) irq_rise = cycle;
    if (irq === 0 && irq_q) irq_fall = cycle;
    irq_q = irq === 1;
  end

endinterface
