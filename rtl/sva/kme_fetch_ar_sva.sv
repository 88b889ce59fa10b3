// =============================================================================
// kme_fetch_ar_sva.sv : read address skid and issue checks
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_ar_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_clear,
    input logic                        halt,
    input logic [`KME_AXI_LIMIT_W-1:0] rd_limit,
    input logic [                 2:0] req_valid,
    input logic [                 2:0] req_ready,
    input logic                        ar_valid,
    input logic                        ar_ready,
    input logic [   `KME_AXI_ID_W-1:0] ar_id,
    input logic [ `KME_AXI_ADDR_W-1:0] ar_addr,
    input logic                        load,
    input logic                        ar_valid_reg,
    input logic                        skid_valid_reg,
    input logic [   `KME_AXI_ID_W-1:0] skid_id_reg,
    input logic [ `KME_AXI_ADDR_W-1:0] skid_addr_reg,
    input logic                        skid_drop,
    input logic                        issue_ok_reg,
    input logic [`KME_AXI_LIMIT_W-1:0] allocated_reg,
    input logic [`KME_AXI_LIMIT_W-1:0] free_count_reg
);

  // Properties that span a clock edge skip the first cycle after reset,
  // because a reset as short as one cycle changes state under them. The
  // guard takes two stages, because disable iff reads it after the clock
  // edge has updated it.
  bit rst_n_seen = 1'b0;
  bit past_rst_n = 1'b0;
  always @(posedge clk) begin
    rst_n_seen <= rst_n;
    past_rst_n <= rst_n && rst_n_seen;
  end

  // ---------------------------------------------------------------------------
  // Checker state
  // ---------------------------------------------------------------------------
  // The registered issue decision restarts from zero after a clear, misses
  // the next job's read limit in the job_clear cycle itself, and no longer
  // follows the count once a halt has dropped a skid entry.
  logic past_clear;
  logic dropped;

  always_ff @(posedge clk) begin
    past_clear <= !rst_n || job_clear;
    if (!rst_n || job_clear) begin
      dropped <= 1'b0;
    end else if (skid_drop) begin
      dropped <= 1'b1;
    end
  end

  logic [  `KME_AXI_ID_W-1:0] skid_id_seen;
  logic [`KME_AXI_ADDR_W-1:0] skid_addr_seen;

  always_ff @(posedge clk) begin
    skid_id_seen   <= skid_id_reg;
    skid_addr_seen <= skid_addr_reg;
  end

  wire grant_inside = $onehot0(req_ready) && (req_ready & ~req_valid) == 3'b000;
  wire skid_matches = ar_id == skid_id_seen && ar_addr == skid_addr_seen;
  wire skid_stable = skid_id_reg == skid_id_seen && skid_addr_reg == skid_addr_seen;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) grant_inside);

  a_grant_is_load :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) (req_ready != 3'b000) == load);

  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      load |-> issue_ok_reg && !skid_valid_reg && !halt);

  a_issue_ok :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      !job_clear && !past_clear && !dropped |->
      issue_ok_reg == (allocated_reg < rd_limit && free_count_reg != '0));

  // ---------------------------------------------------------------------------
  // Skid entry
  // ---------------------------------------------------------------------------
  a_skid_behind_ar :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) skid_valid_reg |-> ar_valid_reg);

  a_skid_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      allocated_reg >= {5'd0, ar_valid_reg} + {5'd0, skid_valid_reg});

  a_skid_next :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      skid_valid_reg && ar_ready && !halt && !job_clear |=> ar_valid && skid_matches);

  a_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n)
      skid_valid_reg && !ar_ready && !halt && !job_clear |=> skid_valid_reg && skid_stable);

  a_halt_drops :
  assert property (@(posedge clk) disable iff (!rst_n || !past_rst_n) halt |=> !skid_valid_reg);

endmodule

bind kme_fetch_ar kme_fetch_ar_sva u_sva (.*);
