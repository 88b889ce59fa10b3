// =============================================================================
// kme_fetch_span.v : stripe span in bytes and row releases
// =============================================================================
`include "kme_defs.vh"

module kme_fetch_span (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 job_clear,
    input wire                 start,
    input wire [         15:0] prm_pitch,
    input wire [`KME_RY_W-1:0] prm_range_y,
    input wire                 row_release,

    output wire [`KME_CTU_IDX_W:0] releases,
    output wire [            21:0] ry_pitch,
    output wire                    ry_pitch_valid
);

  reg [`KME_CTU_IDX_W:0] releases_reg;
  reg [`KME_CTU_IDX_W:0] releases_next;
  reg [            21:0] rp_acc_reg;
  reg [            21:0] rp_acc_next;
  reg [            21:0] rp_mcand_reg;
  reg [            21:0] rp_mcand_next;
  reg [   `KME_RY_W-1:0] rp_mplier_reg;
  reg [   `KME_RY_W-1:0] rp_mplier_next;
  reg                    rp_run_reg;
  reg                    rp_run_next;
  reg                    rp_valid_reg;
  reg                    rp_valid_next;

  // RY times the pitch, by shift and add over the bits of RY. Band 0 does
  // not need it, so the few cycles it takes are hidden.
  always @(*) begin
    releases_next  = releases_reg;
    rp_acc_next    = rp_acc_reg;
    rp_mcand_next  = rp_mcand_reg;
    rp_mplier_next = rp_mplier_reg;
    rp_run_next    = rp_run_reg;
    rp_valid_next  = rp_valid_reg;

    if (row_release && (releases_reg != {(`KME_CTU_IDX_W + 1) {1'b1}})) begin
      releases_next = releases_reg + {{`KME_CTU_IDX_W{1'b0}}, 1'b1};
    end

    if (start) begin
      rp_acc_next    = 22'd0;
      rp_mcand_next  = {6'd0, prm_pitch};
      rp_mplier_next = prm_range_y;
      rp_run_next    = 1'b1;
    end else if (rp_run_reg) begin
      if (rp_mplier_reg == {`KME_RY_W{1'b0}}) begin
        rp_run_next   = 1'b0;
        rp_valid_next = 1'b1;
      end else begin
        if (rp_mplier_reg[0]) begin
          rp_acc_next = rp_acc_reg + rp_mcand_reg;
        end
        rp_mcand_next  = {rp_mcand_reg[20:0], 1'b0};
        rp_mplier_next = {1'b0, rp_mplier_reg[`KME_RY_W-1:1]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      releases_reg  <= {(`KME_CTU_IDX_W + 1) {1'b0}};
      rp_acc_reg    <= 22'd0;
      rp_mcand_reg  <= 22'd0;
      rp_mplier_reg <= {`KME_RY_W{1'b0}};
      rp_run_reg    <= 1'b0;
      rp_valid_reg  <= 1'b0;
    end else begin
      releases_reg  <= releases_next;
      rp_acc_reg    <= rp_acc_next;
      rp_mcand_reg  <= rp_mcand_next;
      rp_mplier_reg <= rp_mplier_next;
      rp_run_reg    <= rp_run_next;
      rp_valid_reg  <= rp_valid_next;
    end
  end

  assign releases       = releases_reg;
  assign ry_pitch       = rp_acc_reg;
  assign ry_pitch_valid = rp_valid_reg;

endmodule
