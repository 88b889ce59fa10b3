// =============================================================================
// frac_input_wait_sva.sv : record input latency check
// =============================================================================
`include "kme_frac_defs.vh"

module frac_input_wait_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       job_clear,
    input logic       prm_two_ref,
    input logic       blk_valid,
    input logic [7:0] occ_reg
);

  localparam int LATENCY = 3;

  bit past_rst_n = 1'b0;
  always @(posedge clk) past_rst_n <= rst_n;

  // ---------------------------------------------------------------------------
  // Wait of a complete block
  // ---------------------------------------------------------------------------
  wire waiting = !blk_valid && occ_reg >= (prm_two_ref ? 8'd2 : 8'd1);
  int  block_wait;

  always @(posedge clk) begin
    if (!rst_n || job_clear || !waiting) block_wait <= 0;
    else block_wait <= block_wait + 1;
  end

  a_input_latency :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear || !past_rst_n)
      waiting |-> block_wait < LATENCY)
  else $error("a held block waited more than %0d cycles for the block register", LATENCY);

endmodule

bind kme_frac_input frac_input_wait_sva u_latency_sva (.*);
