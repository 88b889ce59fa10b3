// =============================================================================
// frac_input_fifo_sva.sv : record order and room checks of the record input
// =============================================================================
`include "kme_frac_defs.vh"

module frac_input_fifo_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        job_clear,
    input logic                        job_stop,
    input logic [                15:0] prm_in_tag,
    input logic                        prm_two_ref,
    input logic                        s_axis_tvalid,
    input logic                        s_axis_tready,
    input logic [`KME_AXIS_DATA_W-1:0] s_axis_tdata,
    input logic                        blk_valid,
    input logic                        blk_ready,
    input logic [                11:0] blk_x,
    input logic [                11:0] blk_y,
    input logic [  2*`KME_MV_X_W-1:0]  blk_mv_x,
    input logic [  2*`KME_MV_Y_W-1:0]  blk_mv_y,
    input logic [  2*`KME_MV_X_W-1:0]  blk_pmv_x,
    input logic [  2*`KME_MV_Y_W-1:0]  blk_pmv_y,
    input logic [  2*`KME_FLAG_W-1:0]  blk_flags,
    input logic                        push,
    input logic                        fail
);

  localparam int MXW = `KME_MV_X_W;
  localparam int MYW = `KME_MV_Y_W;
  localparam int FW = `KME_FLAG_W;
  localparam int DEPTH = `KME_FRAC_IN_DEPTH;
  localparam int SHADOW = 256;

  // Record fields kept per reference: mv_x, mv_y, pmv_x, pmv_y, flags
  localparam int REF_W = 2 * MXW + 2 * MYW + FW;

  bit past_rst_n = 1'b0;
  always @(posedge clk) past_rst_n <= rst_n;

  wire clear = !rst_n || job_clear;
  wire blk_take = blk_valid && blk_ready;
  wire [REF_W-1:0] beat_ref = {
    s_axis_tdata[63:56], s_axis_tdata[70:64], s_axis_tdata[127:120], s_axis_tdata[14:8], s_axis_tdata[7:5]
  };
  wire [REF_W-1:0] block_low = {
    blk_mv_x[MXW-1:0], blk_mv_y[MYW-1:0], blk_pmv_x[MXW-1:0], blk_pmv_y[MYW-1:0], blk_flags[FW-1:0]
  };
  wire [REF_W-1:0] block_high = {
    blk_mv_x[2*MXW-1:MXW], blk_mv_y[2*MYW-1:MYW], blk_pmv_x[2*MXW-1:MXW], blk_pmv_y[2*MYW-1:MYW],
    blk_flags[2*FW-1:FW]
  };

  // ---------------------------------------------------------------------------
  // Shadow of the records that passed their checks
  // ---------------------------------------------------------------------------
  logic [REF_W-1:0] shadow_ref[SHADOW];
  logic [     23:0] shadow_pos[SHADOW];
  int pushed;
  int handed;
  bit running;

  always @(posedge clk) begin
    if (clear) begin
      pushed <= 0;
      handed <= 0;
    end else begin
      if (push) begin
        shadow_ref[pushed%SHADOW] <= beat_ref;
        shadow_pos[pushed%SHADOW] <= s_axis_tdata[55:32];
        pushed <= pushed + 1;
      end
      if (blk_take) handed <= handed + (prm_two_ref ? 2 : 1);
    end
    if (!rst_n) running <= 1'b0;
    else if (job_clear) running <= !job_stop;
    else if (job_stop) running <= 1'b0;
    else if (s_axis_tvalid && s_axis_tready && s_axis_tdata[31:16] == prm_in_tag
             && (s_axis_tdata[1:0] == 2'd2 || fail))
      running <= 1'b0;
  end

  wire [REF_W-1:0] expect_low = shadow_ref[handed%SHADOW];
  wire [REF_W-1:0] expect_high = shadow_ref[(handed+1)%SHADOW];
  wire [     23:0] expect_pos = shadow_pos[handed%SHADOW];

  // ---------------------------------------------------------------------------
  // Records reach blk_* in order, none lost or duplicated
  // ---------------------------------------------------------------------------
  a_input_order :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      blk_take |-> pushed - handed >= (prm_two_ref ? 2 : 1) && block_low == expect_low
      && {blk_y, blk_x} == expect_pos && (!prm_two_ref || block_high == expect_high))
  else $error("block differs from the next records that passed their checks");

  a_input_upper_zero :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n)
      blk_valid && !prm_two_ref |-> block_high == '0)
  else $error("upper half not zero with one reference");

  // ---------------------------------------------------------------------------
  // FIFO never overflows, input ready only in a running job
  // ---------------------------------------------------------------------------
  a_input_room :
  assert property (@(posedge clk) disable iff (clear || !past_rst_n) pushed - handed <= DEPTH)
  else $error("more records held than the input FIFO has room for");

  a_input_tready :
  assert property (@(posedge clk) disable iff (!past_rst_n)
      s_axis_tready |-> rst_n && !job_clear && !job_stop && running)
  else $error("input ready outside a running job");

endmodule

bind kme_frac_input frac_input_fifo_sva u_fifo_sva (.*);
