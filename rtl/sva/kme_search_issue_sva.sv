// =============================================================================
// kme_search_issue_sva.sv : issue arbitration and window port checks
// =============================================================================
`include "kme_defs.vh"

module kme_search_issue_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`KME_CTX_N-1:0] pt_valid,
    input logic [`KME_CTX_N-1:0] pt_grant,
    input logic [`KME_CTX_N-1:0] ld_valid,
    input logic [`KME_CTX_N-1:0] ld_grant,
    input logic [           1:0] issue_port,
    input logic [`KME_CTX_N-1:0] load_grant_0,
    input logic [`KME_CTX_N-1:0] load_grant_1,
    input logic [           1:0] win_rd_ready,
    input logic [           1:0] win_rd_valid
);

  // Properties that span a clock edge skip the first cycle after reset,
  // because a reset as short as one cycle changes state under them.
  bit past_rst_n = 1'b0;
  always @(posedge clk) past_rst_n <= rst_n;

  a_issue_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) $onehot0(pt_grant));

  a_issue_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (pt_grant & ~pt_valid) == '0);

  a_load_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (ld_grant & ~ld_valid) == '0);

  wire load_onehot = $onehot0(load_grant_0) && $onehot0(load_grant_1);

  a_load_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) load_onehot);

  a_port_single_user :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
    !(issue_port[0] && load_grant_0 != '0) && !(issue_port[1] && load_grant_1 != '0));

  // Valid is raised only with ready, so every request transfers at once
  a_port_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (win_rd_valid & ~win_rd_ready) == 2'b00);

endmodule

bind kme_search_issue kme_search_issue_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .pt_valid    (pt_valid),
    .pt_grant    (pt_grant),
    .ld_valid    (ld_valid),
    .ld_grant    (ld_grant),
    .issue_port  (issue_port),
    .load_grant_0(load_grant[0]),
    .load_grant_1(load_grant[1]),
    .win_rd_ready(win_rd_ready),
    .win_rd_valid(win_rd_valid)
);
